// Global history rules: zero through the walk, one bit per BTB-known cond
// slot of each block leaving P1, and the repair of every redirect and flush
module rq_fe_hist_chk (
    clk,
    rst_n,
    rq_fe_walk_active,
    rq_ftq_p1_valid,
    rq_ftq_p1_start,
    rq_ftq_p1_end,
    rq_ftq_p1_taken,
    rq_ftq_p1_hist_before,
    rq_ftq_p1_btb_hit,
    rq_ftq_p1_btb_type,
    rq_bpu_fix_valid,
    rq_bpu_fix_flush,
    rq_bpu_fix_early,
    rq_bpu_fix_slot,
    rq_bpu_fix_taken,
    rq_ftq_fix_start,
    rq_ftq_fix_hist_before,
    rq_ftq_fix_btb_hit,
    rq_ftq_fix_btb_type,
    rq_ftq_fix_pd_type,
    rq_ifu_er_type,
    rq_bpu_hist_g,
    rq_bpu_hist_gp
);

  `include "rq_fe_defs.vh"

  parameter PC_W = 40;

  localparam VPC_W = PC_W - 2;
  localparam SLOTS = RQ_FE_SLOTS;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam TYPE_W = RQ_FE_TYPE_W;
  localparam HIST_W = RQ_FE_HIST_W;

  input logic clk;
  input logic rst_n;
  input logic rq_fe_walk_active;
  input logic rq_ftq_p1_valid;
  input logic [VPC_W-1:0] rq_ftq_p1_start;
  input logic [SLOT_W-1:0] rq_ftq_p1_end;
  input logic rq_ftq_p1_taken;
  input logic [HIST_W-1:0] rq_ftq_p1_hist_before;
  input logic [SLOTS-1:0] rq_ftq_p1_btb_hit;
  input logic [SLOTS*TYPE_W-1:0] rq_ftq_p1_btb_type;
  input logic rq_bpu_fix_valid;
  input logic rq_bpu_fix_flush;
  input logic rq_bpu_fix_early;
  input logic [SLOT_W-1:0] rq_bpu_fix_slot;
  input logic rq_bpu_fix_taken;
  input logic [VPC_W-1:0] rq_ftq_fix_start;
  input logic [HIST_W-1:0] rq_ftq_fix_hist_before;
  input logic [SLOTS-1:0] rq_ftq_fix_btb_hit;
  input logic [SLOTS*TYPE_W-1:0] rq_ftq_fix_btb_type;
  input logic [SLOTS*TYPE_W-1:0] rq_ftq_fix_pd_type;
  input logic [TYPE_W-1:0] rq_ifu_er_type;
  input logic [HIST_W-1:0] rq_bpu_hist_g;
  input logic [HIST_W-1:0] rq_bpu_hist_gp;

  // history after a block predicted in P1
  function automatic logic [HIST_W-1:0] after_block(
      input logic [HIST_W-1:0] hist, input logic [SLOT_W-1:0] start, input logic [SLOT_W-1:0] last,
      input logic taken, input logic [SLOTS-1:0] hit, input logic [SLOTS*TYPE_W-1:0] types);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot >= start && slot <= last && hit[slot] && types[slot*TYPE_W+:TYPE_W] == RQ_FE_TYPE_COND)
        hist = {hist[HIST_W-2:0], slot == last && taken};
    end
    return hist;
  endfunction

  // history after a redirect or flush
  function automatic logic [HIST_W-1:0] after_fix(
      input logic [HIST_W-1:0] hist, input logic [SLOT_W-1:0] start, input logic [SLOT_W-1:0] fixed,
      input logic [SLOTS-1:0] hit, input logic [SLOTS*TYPE_W-1:0] types, input logic [TYPE_W-1:0] fixed_type,
      input logic taken);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot >= start && slot < fixed && hit[slot] && types[slot*TYPE_W+:TYPE_W] == RQ_FE_TYPE_COND)
        hist = {hist[HIST_W-2:0], 1'b0};
    end
    if (fixed_type == RQ_FE_TYPE_COND) hist = {hist[HIST_W-2:0], taken};
    return hist;
  endfunction

  wire [TYPE_W-1:0] rq_chk_fix_type = rq_bpu_fix_flush ? RQ_FE_TYPE_NONE :
      rq_bpu_fix_early ? rq_ifu_er_type : rq_ftq_fix_pd_type[rq_bpu_fix_slot*TYPE_W+:TYPE_W];

  wire [HIST_W-1:0] rq_chk_block_hist = after_block(
      rq_bpu_hist_g,
      rq_ftq_p1_start[SLOT_W-1:0],
      rq_ftq_p1_end,
      rq_ftq_p1_taken,
      rq_ftq_p1_btb_hit,
      rq_ftq_p1_btb_type
  );

  wire [HIST_W-1:0] rq_chk_fix_hist = after_fix(
      rq_ftq_fix_hist_before,
      rq_ftq_fix_start[SLOT_W-1:0],
      rq_bpu_fix_slot,
      rq_ftq_fix_btb_hit,
      rq_ftq_fix_btb_type,
      rq_chk_fix_type,
      rq_bpu_fix_taken
  );

  a_walk_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_fe_walk_active |-> rq_bpu_hist_g == '0 && rq_bpu_hist_gp == '0)
  else $error("history not zero during the walk");

  a_p1_before :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_p1_valid |-> rq_ftq_p1_hist_before == rq_bpu_hist_g)
  else $error("block written with a history before it that is not G");

  a_p1_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_p1_valid && !rq_bpu_fix_valid |=>
      rq_bpu_hist_gp == $past(rq_bpu_hist_g) && rq_bpu_hist_g == $past(rq_chk_block_hist))
  else $error("history after a block leaving P1 does not follow its BTB-known cond slots");

  a_fix_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_bpu_fix_valid |=>
      rq_bpu_hist_gp == $past(rq_ftq_fix_hist_before) && rq_bpu_hist_g == $past(rq_chk_fix_hist))
  else $error("history after a redirect or flush does not follow the repair rule");

endmodule

bind rq_fe_bpu rq_fe_hist_chk #(
    .PC_W(PC_W)
) u_hist_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_fe_walk_active(rq_fe_walk_active),
    .rq_ftq_p1_valid(rq_ftq_p1_valid),
    .rq_ftq_p1_start(rq_ftq_p1_start),
    .rq_ftq_p1_end(rq_ftq_p1_end),
    .rq_ftq_p1_taken(rq_ftq_p1_taken),
    .rq_ftq_p1_hist_before(rq_ftq_p1_hist_before),
    .rq_ftq_p1_btb_hit(rq_ftq_p1_btb_hit),
    .rq_ftq_p1_btb_type(rq_ftq_p1_btb_type),
    .rq_bpu_fix_valid(rq_bpu_fix_valid),
    .rq_bpu_fix_flush(rq_bpu_fix_flush),
    .rq_bpu_fix_early(rq_bpu_fix_early),
    .rq_bpu_fix_slot(rq_bpu_fix_slot),
    .rq_bpu_fix_taken(rq_bpu_fix_taken),
    .rq_ftq_fix_start(rq_ftq_fix_start),
    .rq_ftq_fix_hist_before(rq_ftq_fix_hist_before),
    .rq_ftq_fix_btb_hit(rq_ftq_fix_btb_hit),
    .rq_ftq_fix_btb_type(rq_ftq_fix_btb_type),
    .rq_ftq_fix_pd_type(rq_ftq_fix_pd_type),
    .rq_ifu_er_type(rq_ifu_er_type),
    .rq_bpu_hist_g(rq_bpu_hist_g_q),
    .rq_bpu_hist_gp(rq_bpu_hist_gp_q)
);
