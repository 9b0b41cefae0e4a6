// Issue queue and select wrapper with free inputs under the contract
module iqsel_harness #(
    parameter NUM_ENTRIES = 8,
    parameter SPLIT = 0,
    parameter R5_SIZE = 2,
    parameter R6_SIZE = 2
) (
    input wire clk,
    input wire rq_flush,
    input wire [15:0] kill_vec,
    input wire [15:0] clear_vec,
    input wire [3:0] rq_rpl_cancel_vec,
    input wire [3:0] rq_rpl_confirm_vec,
    input wire [3:0] rq_stq_wr_valid,
    input wire [4*$clog2(NUM_ENTRIES)-1:0] rq_stq_wr_entry,
    input wire [4*3-1:0] rq_stq_wr_port,
    input wire [4*3-1:0] rq_stq_wr_class,
    input wire [2*4*7-1:0] wr_src_tag,
    input wire [2*4-1:0] rq_stq_wr_src_rdy,
    input wire [2*4*4-1:0] rq_stq_wr_src_vec,
    input wire [4*7-1:0] wr_dst_tag,
    input wire [4*16-1:0] wr_mask,
    input wire [5:0] rq_iss_ready,
    input wire rq_div_wb_valid,
    input wire [6:0] div_wb_tag,
    input wire rq_refill_valid,
    input wire [6:0] refill_tag
);

  `include "rq_defs.vh"

  localparam N = NUM_ENTRIES;
  localparam EW = $clog2(N);
  localparam TW = RQ_TAG_W;
  localparam VW = RQ_NUM_SHADOW;
  localparam NP = RQ_NUM_PORTS;

  // Tags keep TAG_BITS low bits and masks CKPT_BITS checkpoints, and the
  // payload and checkpoint fields are tied, to keep the proof small. Select
  // reads none of these bits beyond equality and overlap.
  localparam TAG_BITS = 3;
  localparam CKPT_BITS = 2;
  localparam [TW-1:0] TAG_KEEP = (1 << TAG_BITS) - 1;
  localparam [RQ_NUM_CKPT-1:0] CKPT_KEEP = (1 << CKPT_BITS) - 1;

  wire [RQ_NUM_CKPT-1:0] rq_ren_kill_vec = kill_vec & CKPT_KEEP;
  wire [RQ_NUM_CKPT-1:0] rq_ren_clear_vec = clear_vec & CKPT_KEEP;
  wire [TW-1:0] rq_div_wb_tag = div_wb_tag & TAG_KEEP;
  wire [TW-1:0] rq_refill_tag = refill_tag & TAG_KEEP;
  wire [RQ_SLOTS*RQ_CKPT_W-1:0] rq_stq_wr_ckpt = {RQ_SLOTS * RQ_CKPT_W{1'b0}};
  wire [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_stq_wr_payload = {RQ_SLOTS * RQ_PAYLOAD_W{1'b0}};
  reg [2*RQ_SLOTS*TW-1:0] rq_stq_wr_src_tag;
  reg [RQ_SLOTS*TW-1:0] rq_stq_wr_dst_tag;
  reg [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_stq_wr_mask;
  integer t;
  always @* begin
    for (t = 0; t < 2 * RQ_SLOTS; t = t + 1) rq_stq_wr_src_tag[t*TW+:TW] = wr_src_tag[t*TW+:TW] & TAG_KEEP;
    for (t = 0; t < RQ_SLOTS; t = t + 1) begin
      rq_stq_wr_dst_tag[t*TW+:TW] = wr_dst_tag[t*TW+:TW] & TAG_KEEP;
      rq_stq_wr_mask[t*RQ_NUM_CKPT+:RQ_NUM_CKPT] = wr_mask[t*RQ_NUM_CKPT+:RQ_NUM_CKPT] & CKPT_KEEP;
    end
  end

  // reset in the first cycle only, shadow slot counts freely
  reg started = 1'b0;
  reg [1:0] rq_rpl_slot = 2'd0;
  always @(posedge clk) begin
    started <= 1'b1;
    rq_rpl_slot <= rq_rpl_slot + 2'd1;
  end
  wire rst_n = started;

  wire [RQ_NUM_BUSES-1:0] rq_sel_wk_valid;
  wire [RQ_NUM_BUSES*TW-1:0] rq_sel_wk_tag;
  wire [RQ_NUM_BUSES*VW-1:0] rq_sel_wk_vec;
  wire [RQ_NUM_LATE_BUSES-1:0] rq_sel_ewk_valid;
  wire [RQ_NUM_LATE_BUSES*TW-1:0] rq_sel_ewk_tag;
  wire [N-1:0] rq_iq_free_vec;
  wire [NP*RQ_CNT_W-1:0] rq_iq_port_cnt;
  wire [NP-1:0] rq_sel_is_valid;
  wire [NP*VW-1:0] rq_sel_is_vec;
  wire [NP*RQ_CLASS_W-1:0] rq_iq_is_class;
  wire [NP*TW-1:0] rq_iq_is_rd_tag;
  wire [NP*TW-1:0] rq_iq_is_rs1_tag;
  wire [NP*TW-1:0] rq_iq_is_rs2_tag;
  wire [NP*RQ_NUM_CKPT-1:0] rq_iq_is_mask;
  wire [NP*RQ_CKPT_W-1:0] rq_iq_is_ckpt;
  wire [NP*RQ_PAYLOAD_W-1:0] rq_iq_is_payload;
  wire [NP-1:0] rq_evt_issued;

  // early compare in DS, as the queue makes it
  reg [2*RQ_SLOTS*RQ_NUM_LATE_BUSES-1:0] rq_stq_wr_src_ematch;
  integer s;
  integer b;
  always @*
    for (s = 0; s < 2 * RQ_SLOTS; s = s + 1)
      for (b = 0; b < RQ_NUM_LATE_BUSES; b = b + 1)
        rq_stq_wr_src_ematch[s*RQ_NUM_LATE_BUSES+b] = rq_sel_ewk_valid[b] &&
            rq_sel_ewk_tag[b*TW+:TW] == rq_stq_wr_src_tag[s*TW+:TW];

  // one-hot write vector, as DS drives it
  reg [RQ_SLOTS*N-1:0] rq_stq_wr_hot;
  integer h;
  always @*
    for (h = 0; h < RQ_SLOTS; h = h + 1)
      rq_stq_wr_hot[h*N+:N] = {{(N - 1) {1'b0}}, rq_stq_wr_valid[h]} << rq_stq_wr_entry[h*EW+:EW];

  rq_iqsel #(
      .NUM_ENTRIES(N),
      .SPLIT(SPLIT),
      .R5_SIZE(R5_SIZE),
      .R6_SIZE(R6_SIZE)
  ) u_iqsel (
      .clk(clk),
      .rst_n(rst_n),
      .rq_flush(rq_flush),
      .rq_ren_kill_vec(rq_ren_kill_vec),
      .rq_ren_clear_vec(rq_ren_clear_vec),
      .rq_rpl_cancel_vec(rq_rpl_cancel_vec),
      .rq_rpl_confirm_vec(rq_rpl_confirm_vec),
      .rq_rpl_slot(rq_rpl_slot),
      .rq_stq_wr_valid(rq_stq_wr_valid),
      .rq_stq_wr_entry(rq_stq_wr_entry),
      .rq_stq_wr_hot(rq_stq_wr_hot),
      .rq_stq_wr_port(rq_stq_wr_port),
      .rq_stq_wr_class(rq_stq_wr_class),
      .rq_stq_wr_src_tag(rq_stq_wr_src_tag),
      .rq_stq_wr_src_rdy(rq_stq_wr_src_rdy),
      .rq_stq_wr_src_vec(rq_stq_wr_src_vec),
      .rq_stq_wr_src_ematch(rq_stq_wr_src_ematch),
      .rq_stq_wr_dst_tag(rq_stq_wr_dst_tag),
      .rq_stq_wr_mask(rq_stq_wr_mask),
      .rq_stq_wr_ckpt(rq_stq_wr_ckpt),
      .rq_stq_wr_payload(rq_stq_wr_payload),
      .rq_iss_ready(rq_iss_ready),
      .rq_div_wb_valid(rq_div_wb_valid),
      .rq_div_wb_tag(rq_div_wb_tag),
      .rq_refill_valid(rq_refill_valid),
      .rq_refill_tag(rq_refill_tag),
      .rq_iq_free_vec(rq_iq_free_vec),
      .rq_iq_port_cnt(rq_iq_port_cnt),
      .rq_sel_is_valid(rq_sel_is_valid),
      .rq_sel_is_vec(rq_sel_is_vec),
      .rq_iq_is_class(rq_iq_is_class),
      .rq_iq_is_rd_tag(rq_iq_is_rd_tag),
      .rq_iq_is_rs1_tag(rq_iq_is_rs1_tag),
      .rq_iq_is_rs2_tag(rq_iq_is_rs2_tag),
      .rq_iq_is_mask(rq_iq_is_mask),
      .rq_iq_is_ckpt(rq_iq_is_ckpt),
      .rq_iq_is_payload(rq_iq_is_payload),
      .rq_sel_wk_valid(rq_sel_wk_valid),
      .rq_sel_wk_tag(rq_sel_wk_tag),
      .rq_sel_wk_vec(rq_sel_wk_vec),
      .rq_sel_ewk_valid(rq_sel_ewk_valid),
      .rq_sel_ewk_tag(rq_sel_ewk_tag),
      .rq_evt_issued(rq_evt_issued)
  );

  // wakeup-select loop inside the wrapper
  wire [NP*N-1:0] rq_iq_req = u_iqsel.rq_iq_req;
  wire [N-1:0] rq_iq_block = u_iqsel.rq_iq_block;
  wire [N-1:0] rq_sel_take = u_iqsel.rq_sel_take;
  wire [NP*EW-1:0] rq_sel_is_entry = u_iqsel.rq_sel_is_entry;

  rq_iqsel_age_chk #(
      .NUM_ENTRIES(N)
  ) chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_flush(rq_flush),
      .rq_ren_kill_vec(rq_ren_kill_vec),
      .rq_ren_clear_vec(rq_ren_clear_vec),
      .rq_rpl_cancel_vec(rq_rpl_cancel_vec),
      .rq_stq_wr_valid(rq_stq_wr_valid),
      .rq_stq_wr_entry(rq_stq_wr_entry),
      .rq_stq_wr_port(rq_stq_wr_port),
      .rq_stq_wr_src_rdy(rq_stq_wr_src_rdy),
      .rq_stq_wr_src_vec(rq_stq_wr_src_vec),
      .rq_stq_wr_mask(rq_stq_wr_mask),
      .rq_iq_free_vec(rq_iq_free_vec),
      .rq_iq_req(rq_iq_req),
      .rq_iq_block(rq_iq_block),
      .rq_sel_take(rq_sel_take),
      .rq_iss_ready(rq_iss_ready),
      .rq_sel_is_valid(rq_sel_is_valid),
      .rq_sel_is_entry(rq_sel_is_entry)
  );

  integer i;
  integer j;

  // writes: free and distinct entries, port by class, masks already cleared,
  // source vectors already cancelled and confirmed
  reg write_ok;
  reg [RQ_CLASS_W-1:0] cls;
  reg [RQ_PORT_W-1:0] port;
  always @* begin
    write_ok = 1'b1;
    for (i = 0; i < RQ_SLOTS; i = i + 1)
      if (rq_stq_wr_valid[i]) begin
        cls = rq_stq_wr_class[i*RQ_CLASS_W+:RQ_CLASS_W];
        port = rq_stq_wr_port[i*RQ_PORT_W+:RQ_PORT_W];
        if (!rq_iq_free_vec[rq_stq_wr_entry[i*EW+:EW]]) write_ok = 1'b0;
        for (j = 0; j < i; j = j + 1)
          if (rq_stq_wr_valid[j] && rq_stq_wr_entry[j*EW+:EW] == rq_stq_wr_entry[i*EW+:EW]) write_ok = 1'b0;
        case (cls)
          RQ_CLASS_ALU: if (port > RQ_PORT_ALUBR + 1) write_ok = 1'b0;
          RQ_CLASS_BRANCH: if (port != RQ_PORT_ALUBR) write_ok = 1'b0;
          RQ_CLASS_MUL, RQ_CLASS_DIV: if (port != RQ_PORT_MULDIV) write_ok = 1'b0;
          RQ_CLASS_LOAD: if (port != RQ_PORT_LOAD) write_ok = 1'b0;
          RQ_CLASS_STORE: if (port != RQ_PORT_STA) write_ok = 1'b0;
          default: write_ok = 1'b0;
        endcase
        if ((rq_stq_wr_mask[i*RQ_NUM_CKPT+:RQ_NUM_CKPT] & rq_ren_clear_vec) != {RQ_NUM_CKPT{1'b0}})
          write_ok = 1'b0;
        for (j = 2 * i; j < 2 * i + 2; j = j + 1) begin
          if (!rq_stq_wr_src_rdy[j] && rq_stq_wr_src_vec[j*VW+:VW] != {VW{1'b0}}) write_ok = 1'b0;
          if ((rq_stq_wr_src_vec[j*VW+:VW] & (rq_rpl_cancel_vec | rq_rpl_confirm_vec)) != {VW{1'b0}}) write_ok = 1'b0;
        end
      end
  end

  // at most one branch resolves, no kill in a flush, tag 0 never broadcast
  wire kill_ok = (rq_ren_kill_vec & (rq_ren_kill_vec - 1'b1)) == 16'd0 && !(rq_flush && rq_ren_kill_vec != 16'd0);
  wire clear_ok = (rq_ren_clear_vec & (rq_ren_clear_vec - 1'b1)) == 16'd0 &&
      !(rq_ren_kill_vec != 16'd0 && rq_ren_clear_vec != 16'd0);
  wire shadow_ok = (rq_rpl_cancel_vec & rq_rpl_confirm_vec) == 4'd0;
  wire ext_ok = !(rq_div_wb_valid && rq_div_wb_tag == 7'd0) && !(rq_refill_valid && rq_refill_tag == 7'd0);

  always @* begin
    assume (write_ok);
    assume (kill_ok);
    assume (clear_ok);
    assume (shadow_ok);
    assume (ext_ok);
  end

endmodule
