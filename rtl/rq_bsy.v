// Busy table: a ready bit and a shadow vector per tag.
// Each entry follows the eight effective tag buses with the same rule as every
// other snoop point, and RN2 reads eight sources with the buses, cancel and
// confirm of the same cycle bypassed in. Tag 0 is not stored and reads ready.
module rq_bsy (
    clk,
    rst_n,
    rq_flush,
    rq_ren_alloc_valid,
    rq_ren_alloc_tag,
    rq_sel_wk_valid,
    rq_sel_wk_tag,
    rq_sel_wk_vec,
    rq_rpl_cancel_vec,
    rq_rpl_confirm_vec,
    rq_ren_rn2_src_tag,
    rq_bsy_rn2_rdy,
    rq_bsy_rn2_vec
);

  `include "rq_defs.vh"

  parameter NUM_PREGS = 128;
  parameter TAG_W = 7;

  localparam NUM_READS = 2 * RQ_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire rq_flush;

  input wire [RQ_SLOTS-1:0] rq_ren_alloc_valid;
  input wire [RQ_SLOTS*TAG_W-1:0] rq_ren_alloc_tag;

  input wire [RQ_NUM_BUSES-1:0] rq_sel_wk_valid;
  input wire [RQ_NUM_BUSES*TAG_W-1:0] rq_sel_wk_tag;
  input wire [RQ_NUM_BUSES*RQ_NUM_SHADOW-1:0] rq_sel_wk_vec;
  input wire [RQ_NUM_SHADOW-1:0] rq_rpl_cancel_vec;
  input wire [RQ_NUM_SHADOW-1:0] rq_rpl_confirm_vec;

  input wire [NUM_READS*TAG_W-1:0] rq_ren_rn2_src_tag;
  output reg [NUM_READS-1:0] rq_bsy_rn2_rdy;
  output reg [NUM_READS*RQ_NUM_SHADOW-1:0] rq_bsy_rn2_vec;

  reg [NUM_PREGS-1:0] rq_bsy_rdy_q;
  reg [NUM_PREGS*RQ_NUM_SHADOW-1:0] rq_bsy_vec_q;

  wire [NUM_PREGS-1:0] rq_bsy_rdy_next;
  wire [NUM_PREGS*RQ_NUM_SHADOW-1:0] rq_bsy_vec_next;

  // entry update
  genvar tag;
  generate
    for (tag = 0; tag < NUM_PREGS; tag = tag + 1) begin : g_entry
      if (tag == 0) begin : g_zero
        assign rq_bsy_rdy_next[tag] = 1'b1;
        assign rq_bsy_vec_next[tag*RQ_NUM_SHADOW+:RQ_NUM_SHADOW] = {RQ_NUM_SHADOW{1'b0}};
      end else begin : g_tag
        localparam [TAG_W-1:0] THIS_TAG = tag;

        reg hit;
        reg [RQ_NUM_SHADOW-1:0] hit_vec;
        reg alloc;
        reg rdy_bus;
        reg [RQ_NUM_SHADOW-1:0] vec_bus;
        reg rdy_next;
        reg [RQ_NUM_SHADOW-1:0] vec_next;
        integer bus;
        integer slot;

        always @* begin
          hit = 1'b0;
          hit_vec = {RQ_NUM_SHADOW{1'b0}};
          for (bus = 0; bus < RQ_NUM_BUSES; bus = bus + 1) begin
            if (rq_sel_wk_valid[bus] && rq_sel_wk_tag[bus*TAG_W+:TAG_W] == THIS_TAG) begin
              hit = 1'b1;
              hit_vec = hit_vec | rq_sel_wk_vec[bus*RQ_NUM_SHADOW+:RQ_NUM_SHADOW];
            end
          end

          alloc = 1'b0;
          for (slot = 0; slot < RQ_SLOTS; slot = slot + 1) begin
            if (rq_ren_alloc_valid[slot] && rq_ren_alloc_tag[slot*TAG_W+:TAG_W] == THIS_TAG) begin
              alloc = 1'b1;
            end
          end

          rdy_bus = hit | rq_bsy_rdy_q[tag];
          vec_bus = hit ? hit_vec : rq_bsy_vec_q[tag*RQ_NUM_SHADOW+:RQ_NUM_SHADOW];

          if (|(vec_bus & rq_rpl_cancel_vec)) begin
            rdy_next = 1'b0;
            vec_next = {RQ_NUM_SHADOW{1'b0}};
          end else begin
            rdy_next = rdy_bus;
            vec_next = vec_bus & ~rq_rpl_confirm_vec;
          end

          // new tags start busy
          if (alloc) begin
            rdy_next = 1'b0;
            vec_next = {RQ_NUM_SHADOW{1'b0}};
          end
        end

        assign rq_bsy_rdy_next[tag] = rdy_next;
        assign rq_bsy_vec_next[tag*RQ_NUM_SHADOW+:RQ_NUM_SHADOW] = vec_next;
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_bsy_rdy_q <= {NUM_PREGS{1'b1}};
      rq_bsy_vec_q <= {NUM_PREGS * RQ_NUM_SHADOW{1'b0}};
    end else if (rq_flush) begin
      rq_bsy_rdy_q <= {NUM_PREGS{1'b1}};
      rq_bsy_vec_q <= {NUM_PREGS * RQ_NUM_SHADOW{1'b0}};
    end else begin
      rq_bsy_rdy_q <= rq_bsy_rdy_next;
      rq_bsy_vec_q <= rq_bsy_vec_next;
    end
  end

  // RN2 read with bus bypass
  reg [TAG_W-1:0] read_tag;
  reg read_hit;
  reg [RQ_NUM_SHADOW-1:0] read_hit_vec;
  reg read_rdy;
  reg [RQ_NUM_SHADOW-1:0] read_vec;
  integer read;
  integer read_bus;

  always @* begin
    rq_bsy_rn2_rdy = {NUM_READS{1'b0}};
    rq_bsy_rn2_vec = {NUM_READS * RQ_NUM_SHADOW{1'b0}};
    for (read = 0; read < NUM_READS; read = read + 1) begin
      read_tag = rq_ren_rn2_src_tag[read*TAG_W+:TAG_W];

      read_hit = 1'b0;
      read_hit_vec = {RQ_NUM_SHADOW{1'b0}};
      for (read_bus = 0; read_bus < RQ_NUM_BUSES; read_bus = read_bus + 1) begin
        if (rq_sel_wk_valid[read_bus] && rq_sel_wk_tag[read_bus*TAG_W+:TAG_W] == read_tag) begin
          read_hit = 1'b1;
          read_hit_vec = read_hit_vec | rq_sel_wk_vec[read_bus*RQ_NUM_SHADOW+:RQ_NUM_SHADOW];
        end
      end

      read_rdy = read_hit | rq_bsy_rdy_q[read_tag];
      read_vec = read_hit ? read_hit_vec : rq_bsy_vec_q[read_tag*RQ_NUM_SHADOW+:RQ_NUM_SHADOW];
      if (|(read_vec & rq_rpl_cancel_vec)) begin
        read_rdy = 1'b0;
        read_vec = {RQ_NUM_SHADOW{1'b0}};
      end else begin
        read_vec = read_vec & ~rq_rpl_confirm_vec;
      end

      if (read_tag == {TAG_W{1'b0}}) begin
        read_rdy = 1'b1;
        read_vec = {RQ_NUM_SHADOW{1'b0}};
      end

      rq_bsy_rn2_rdy[read] = read_rdy;
      rq_bsy_rn2_vec[read*RQ_NUM_SHADOW+:RQ_NUM_SHADOW] = read_vec;
    end
  end

endmodule
