// Load-queue occupancy as concurrent assertions, bound into rq_lsu
module rq_lsu_lq_valid_sva #(
    parameter LQ_ENTRIES = 32
) (
    clk,
    rst_n,
    rq_lsu_br_valid,
    rq_lsu_br_mispredict,
    rq_lsu_br_tag,
    rq_lsu_flush,
    rq_lsu_alloc_valid,
    rq_lsu_alloc_kind,
    rq_lsu_alloc_mask,
    rq_lsu_cmt_loads,
    rq_lq_head,
    rq_lq_tail,
    rq_lq_alloc_ok,
    rq_lq_valid,
    rq_lq_started,
    rq_lq_mask
);

  `include "rq_lsu_defs.vh"

  localparam LQ_PTR_W = $clog2(LQ_ENTRIES) + 1;
  localparam SLOTS = RQ_LSU_SLOTS;

  input logic clk;
  input logic rst_n;
  input logic rq_lsu_br_valid;
  input logic rq_lsu_br_mispredict;
  input logic [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input logic rq_lsu_flush;
  input logic [SLOTS-1:0] rq_lsu_alloc_valid;
  input logic [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input logic [SLOTS*RQ_LSU_NUM_CKPT-1:0] rq_lsu_alloc_mask;
  input logic [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_loads;
  input logic [LQ_PTR_W-1:0] rq_lq_head;
  input logic [LQ_PTR_W-1:0] rq_lq_tail;
  input logic rq_lq_alloc_ok;
  input logic [LQ_ENTRIES-1:0] rq_lq_valid;
  input logic rq_lq_started;
  input logic [LQ_ENTRIES*RQ_LSU_NUM_CKPT-1:0] rq_lq_mask;

  logic [LQ_PTR_W-1:0] head_q;
  logic [LQ_PTR_W-1:0] tail_q;
  logic [LQ_ENTRIES*RQ_LSU_NUM_CKPT-1:0] mask_q;
  logic [LQ_ENTRIES-1:0] live;
  logic [LQ_ENTRIES-1:0] kill;
  logic [SLOTS-1:0] slot_take;
  logic [LQ_PTR_W-1:0] head_next;
  logic [LQ_PTR_W-1:0] tail_next;
  logic ready_next;

  rq_lsu_lq_valid_chk #(
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_br_valid(rq_lsu_br_valid),
      .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
      .rq_lsu_br_tag(rq_lsu_br_tag),
      .rq_lsu_flush(rq_lsu_flush),
      .rq_lsu_alloc_valid(rq_lsu_alloc_valid),
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
      .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
      .rq_lq_head(rq_lq_head),
      .rq_lq_tail(rq_lq_tail),
      .rq_lq_alloc_ok(rq_lq_alloc_ok),
      .rq_lq_valid(rq_lq_valid),
      .rq_lq_started(rq_lq_started),
      .rq_lq_mask(rq_lq_mask),
      .head_q(head_q),
      .tail_q(tail_q),
      .mask_q(mask_q),
      .live(live),
      .kill(kill),
      .slot_take(slot_take),
      .head_next(head_next),
      .tail_next(tail_next),
      .ready_next(ready_next)
  );

  // pointers one cycle on from the commits, kills and allocation
  a_head_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> rq_lq_head == $past(head_next))
  else $error("load-queue head %h, expected %h", rq_lq_head, $past(head_next));

  a_tail_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> rq_lq_tail == $past(tail_next))
  else $error("load-queue tail %h, expected %h", rq_lq_tail, $past(tail_next));

  a_ready_step :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> rq_lq_alloc_ok == $past(ready_next))
  else $error("load-queue ready %0d, expected %0d", rq_lq_alloc_ok, $past(ready_next));

  a_valid_ring :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lq_valid == live)
  else $error("valid entries %h, expected %h from head %h to tail %h", rq_lq_valid, live, head_q, tail_q);

endmodule

bind rq_lsu rq_lsu_lq_valid_sva #(
    .LQ_ENTRIES(LQ_ENTRIES)
) u_lq_valid_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rq_lsu_br_valid(rq_lsu_br_valid),
    .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
    .rq_lsu_br_tag(rq_lsu_br_tag),
    .rq_lsu_flush(rq_lsu_flush),
    .rq_lsu_alloc_valid(u_lq.rq_lsu_alloc_valid),
    .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
    .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
    .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
    .rq_lq_head(rq_lq_head),
    .rq_lq_tail(rq_lq_tail),
    .rq_lq_alloc_ok(rq_lq_alloc_ok),
    .rq_lq_valid(u_lq.rq_lq_valid_q),
    .rq_lq_started(u_lq.rq_lq_started_q),
    .rq_lq_mask(u_lq.rq_lq_mask_q)
);
