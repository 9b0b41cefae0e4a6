// One tagged table of the TAGE predictor, with the tag compare of the four
// entries of the row read and the row update of a training write. The tag and
// row of each read are registered with it, so the hits in the next cycle and
// a training write in the cycle after the training read both use them. A
// write replaces the trained and allocated entries of the row read and goes
// to the array only when the row differs from it.
module rq_fe_tage_table (
    clk,
    rst_n,
    rq_tage_rd_en,
    rq_tage_rd_idx,
    rq_tage_rd_tag,
    rq_tage_walk_en,
    rq_tage_walk_idx,
    rq_tage_wr_en,
    rq_tage_wr_step,
    rq_tage_wr_alloc,
    rq_tage_wr_taken,
    rq_tage_hit,
    rq_tage_ctr,
    rq_tage_written
);

  `include "rq_fe_defs.vh"

  parameter ROWS = 256;
  parameter TAG_W = 8;

  localparam IDX_W = $clog2(ROWS);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam CTR_W = RQ_FE_CTR_W;
  localparam ENTRY_W = TAG_W + CTR_W;
  localparam ROW_W = SLOTS * ENTRY_W;
  localparam [CTR_W-1:0] CTR_MAX = {CTR_W{1'b1}};
  localparam [CTR_W-1:0] CTR_WEAK_TAKEN = 3'd4;
  localparam [CTR_W-1:0] CTR_WEAK_NOT_TAKEN = 3'd3;

  input wire clk;
  input wire rst_n;

  // read
  input wire rq_tage_rd_en;
  input wire [IDX_W-1:0] rq_tage_rd_idx;
  input wire [TAG_W-1:0] rq_tage_rd_tag;

  // walk
  input wire rq_tage_walk_en;
  input wire [IDX_W-1:0] rq_tage_walk_idx;

  // training write
  input wire rq_tage_wr_en;
  input wire [SLOTS-1:0] rq_tage_wr_step;
  input wire [SLOTS-1:0] rq_tage_wr_alloc;
  input wire [SLOTS-1:0] rq_tage_wr_taken;

  // entries of the row read
  output reg [SLOTS-1:0] rq_tage_hit;
  output reg [SLOTS*CTR_W-1:0] rq_tage_ctr;
  output wire rq_tage_written;

  integer slot;

  // tag and row of the read
  reg [IDX_W-1:0] rq_tage_idx_q;
  reg [TAG_W-1:0] rq_tage_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_tage_idx_q <= {IDX_W{1'b0}};
      rq_tage_tag_q <= {TAG_W{1'b0}};
    end else if (rq_tage_rd_en) begin
      rq_tage_idx_q <= rq_tage_rd_idx;
      rq_tage_tag_q <= rq_tage_rd_tag;
    end
  end

  // entry hits
  wire [ROW_W-1:0] rq_tage_rdata;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_tage_hit[slot] = rq_tage_rdata[slot*ENTRY_W+CTR_W+:TAG_W] == rq_tage_tag_q;
      rq_tage_ctr[slot*CTR_W+:CTR_W] = rq_tage_rdata[slot*ENTRY_W+:CTR_W];
    end
  end

  // row update
  // A counter steps only while its entry still holds the block's tag, because
  // another block may have taken the entry since the prediction.
  reg [ROW_W-1:0] rq_tage_new_row;
  reg [CTR_W-1:0] rq_tage_old_ctr;

  always @(*) begin
    rq_tage_new_row = rq_tage_rdata;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_tage_old_ctr = rq_tage_rdata[slot*ENTRY_W+:CTR_W];
      if (rq_tage_wr_alloc[slot]) begin
        rq_tage_new_row[slot*ENTRY_W+:ENTRY_W] = {
          rq_tage_tag_q, rq_tage_wr_taken[slot] ? CTR_WEAK_TAKEN : CTR_WEAK_NOT_TAKEN
        };
      end else if (rq_tage_wr_step[slot] && rq_tage_hit[slot]) begin
        if (rq_tage_wr_taken[slot] && rq_tage_old_ctr != CTR_MAX) begin
          rq_tage_new_row[slot*ENTRY_W+:CTR_W] = rq_tage_old_ctr + 3'd1;
        end else if (!rq_tage_wr_taken[slot] && rq_tage_old_ctr != {CTR_W{1'b0}}) begin
          rq_tage_new_row[slot*ENTRY_W+:CTR_W] = rq_tage_old_ctr - 3'd1;
        end
      end
    end
  end

  assign rq_tage_written = rq_tage_wr_en && rq_tage_new_row != rq_tage_rdata;

  // array port
  wire rq_tage_ram_we = rq_tage_walk_en | rq_tage_written;
  wire rq_tage_ram_en = rq_tage_rd_en | rq_tage_ram_we;
  wire [IDX_W-1:0] rq_tage_ram_addr = rq_tage_walk_en ? rq_tage_walk_idx
                                    : rq_tage_wr_en ? rq_tage_idx_q
                                    : rq_tage_rd_idx;
  wire [ROW_W-1:0] rq_tage_ram_wdata = rq_tage_new_row & {ROW_W{~rq_tage_walk_en}};

  rq_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(ROW_W)
  ) u_ram (
      .clk(clk),
      .rq_ram_en(rq_tage_ram_en),
      .rq_ram_we(rq_tage_ram_we),
      .rq_ram_addr(rq_tage_ram_addr),
      .rq_ram_wdata(rq_tage_ram_wdata),
      .rq_ram_rdata(rq_tage_rdata)
  );

endmodule
