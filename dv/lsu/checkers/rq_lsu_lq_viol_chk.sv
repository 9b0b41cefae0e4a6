// Violation report as concurrent assertions, bound into rq_lsu
module rq_lsu_lq_viol_sva #(
    parameter LQ_ENTRIES = 32,
    parameter SQ_ENTRIES = 32,
    parameter PADDR_W = 40,
    parameter ROB_ID_W = 7
) (
    clk,
    rst_n,
    rq_lsu_br_valid,
    rq_lsu_br_mispredict,
    rq_lsu_br_tag,
    rq_lsu_flush,
    rq_lsu_alloc_valid,
    rq_lsu_alloc_kind,
    rq_lsu_alloc_rob_id,
    rq_lsu_alloc_mask,
    rq_lsu_cmt_loads,
    rq_lq_head,
    rq_lq_tail,
    rq_lq_alloc_ok,
    rq_lq_valid,
    rq_lq_started,
    rq_lq_mask,
    rq_lq_rob_id,
    rq_lq_searched,
    rq_lq_observed,
    rq_lq_addr,
    rq_lq_bytes,
    rq_lq_fwd_valid,
    rq_lq_fwd_ptr,
    rq_ld_m_valid,
    rq_ld_m_idx,
    rq_ld_m_addr,
    rq_ld_m_bytes,
    rq_ld_m_fwd_valid,
    rq_ld_m_fwd_ptr,
    rq_ld_w_valid,
    rq_ld_w_idx,
    rq_ld_w_cancel,
    rq_st_m_valid,
    rq_st_m_addr,
    rq_st_m_bytes,
    rq_st_m_ptr,
    rq_st_m_lb,
    rq_lsu_dc_inv_valid,
    rq_lsu_dc_inv_line,
    rq_lq_viol_valid,
    rq_lq_viol_rob_id,
    rq_lq_viol_st,
    rq_lq_viol_ld
);

  `include "rq_lsu_defs.vh"

  localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = $clog2(SQ_ENTRIES) + 1;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam BYTES = RQ_LSU_DW_BYTES;

  input logic clk;
  input logic rst_n;
  input logic rq_lsu_br_valid;
  input logic rq_lsu_br_mispredict;
  input logic [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input logic rq_lsu_flush;
  input logic [SLOTS-1:0] rq_lsu_alloc_valid;
  input logic [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input logic [SLOTS*ROB_ID_W-1:0] rq_lsu_alloc_rob_id;
  input logic [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  input logic [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_loads;
  input logic [LQ_PTR_W-1:0] rq_lq_head;
  input logic [LQ_PTR_W-1:0] rq_lq_tail;
  input logic rq_lq_alloc_ok;
  input logic [LQ_ENTRIES-1:0] rq_lq_valid;
  input logic rq_lq_started;
  input logic [LQ_ENTRIES*MASK_W-1:0] rq_lq_mask;
  input logic [LQ_ENTRIES*ROB_ID_W-1:0] rq_lq_rob_id;
  input logic [LQ_ENTRIES-1:0] rq_lq_searched;
  input logic [LQ_ENTRIES-1:0] rq_lq_observed;
  input logic [LQ_ENTRIES*PADDR_W-1:0] rq_lq_addr;
  input logic [LQ_ENTRIES*BYTES-1:0] rq_lq_bytes;
  input logic [LQ_ENTRIES-1:0] rq_lq_fwd_valid;
  input logic [LQ_ENTRIES*SQ_PTR_W-1:0] rq_lq_fwd_ptr;
  input logic rq_ld_m_valid;
  input logic [LQ_IDX_W-1:0] rq_ld_m_idx;
  input logic [PADDR_W-1:0] rq_ld_m_addr;
  input logic [BYTES-1:0] rq_ld_m_bytes;
  input logic rq_ld_m_fwd_valid;
  input logic [SQ_PTR_W-1:0] rq_ld_m_fwd_ptr;
  input logic rq_ld_w_valid;
  input logic [LQ_IDX_W-1:0] rq_ld_w_idx;
  input logic rq_ld_w_cancel;
  input logic rq_st_m_valid;
  input logic [PADDR_W-RQ_LSU_DW_OFF_W-1:0] rq_st_m_addr;
  input logic [BYTES-1:0] rq_st_m_bytes;
  input logic [SQ_PTR_W-1:0] rq_st_m_ptr;
  input logic [LQ_PTR_W-1:0] rq_st_m_lb;
  input logic rq_lsu_dc_inv_valid;
  input logic [PADDR_W-RQ_LSU_LINE_OFF_W-1:0] rq_lsu_dc_inv_line;
  input logic rq_lq_viol_valid;
  input logic [ROB_ID_W-1:0] rq_lq_viol_rob_id;
  input logic rq_lq_viol_st;
  input logic rq_lq_viol_ld;

  // ring from the occupancy reference
  logic [LQ_PTR_W-1:0] head_q;
  logic [LQ_PTR_W-1:0] tail_q;
  logic [LQ_ENTRIES*MASK_W-1:0] mask_q;
  logic [LQ_ENTRIES-1:0] live;
  logic [LQ_ENTRIES-1:0] kill;
  logic [SLOTS-1:0] slot_take;
  logic [LQ_PTR_W-1:0] head_next;
  logic [LQ_PTR_W-1:0] tail_next;
  logic ready_next;

  rq_lsu_lq_valid_chk #(
      .LQ_ENTRIES(LQ_ENTRIES)
  ) u_ring (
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

  // searches of this cycle
  logic [LQ_ENTRIES*ROB_ID_W-1:0] rob_q;
  logic [LQ_ENTRIES-1:0] searched_q;
  logic [LQ_ENTRIES-1:0] observed_q;
  logic [LQ_ENTRIES-1:0] fwd_valid_q;
  logic [LQ_ENTRIES*SQ_PTR_W-1:0] fwd_ptr_q;
  logic found_valid;
  logic [ROB_ID_W-1:0] found_rob_id;
  logic found_st;

  rq_lsu_lq_viol_chk #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .PADDR_W(PADDR_W),
      .ROB_ID_W(ROB_ID_W)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_alloc_valid(rq_lsu_alloc_valid),
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lsu_alloc_rob_id(rq_lsu_alloc_rob_id),
      .head_q(head_q),
      .tail_q(tail_q),
      .live(live),
      .kill(kill),
      .slot_take(slot_take),
      .rq_ld_m_valid(rq_ld_m_valid),
      .rq_ld_m_idx(rq_ld_m_idx),
      .rq_ld_m_addr(rq_ld_m_addr),
      .rq_ld_m_bytes(rq_ld_m_bytes),
      .rq_ld_m_fwd_valid(rq_ld_m_fwd_valid),
      .rq_ld_m_fwd_ptr(rq_ld_m_fwd_ptr),
      .rq_ld_w_valid(rq_ld_w_valid),
      .rq_ld_w_idx(rq_ld_w_idx),
      .rq_ld_w_cancel(rq_ld_w_cancel),
      .rq_st_m_valid(rq_st_m_valid),
      .rq_st_m_addr(rq_st_m_addr),
      .rq_st_m_bytes(rq_st_m_bytes),
      .rq_st_m_ptr(rq_st_m_ptr),
      .rq_st_m_lb(rq_st_m_lb),
      .rq_lsu_dc_inv_valid(rq_lsu_dc_inv_valid),
      .rq_lsu_dc_inv_line(rq_lsu_dc_inv_line),
      .rq_lq_viol_valid(rq_lq_viol_valid),
      .rq_lq_viol_rob_id(rq_lq_viol_rob_id),
      .rq_lq_viol_st(rq_lq_viol_st),
      .rq_lq_viol_ld(rq_lq_viol_ld),
      .rq_lq_rob_id(rq_lq_rob_id),
      .rq_lq_searched(rq_lq_searched),
      .rq_lq_observed(rq_lq_observed),
      .rq_lq_addr(rq_lq_addr),
      .rq_lq_bytes(rq_lq_bytes),
      .rq_lq_fwd_valid(rq_lq_fwd_valid),
      .rq_lq_fwd_ptr(rq_lq_fwd_ptr),
      .rob_q(rob_q),
      .searched_q(searched_q),
      .observed_q(observed_q),
      .fwd_valid_q(fwd_valid_q),
      .fwd_ptr_q(fwd_ptr_q),
      .found_valid(found_valid),
      .found_rob_id(found_rob_id),
      .found_st(found_st)
  );

  a_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      found_valid |=> rq_lq_viol_valid && rq_lq_viol_rob_id == $past(found_rob_id) &&
      rq_lq_viol_st == $past(found_st) && rq_lq_viol_ld == !$past(found_st))
  else
    $error(
        "report %0d of id %h (store %0d, load %0d), expected id %h found by the %s search",
        rq_lq_viol_valid,
        rq_lq_viol_rob_id,
        rq_lq_viol_st,
        rq_lq_viol_ld,
        $past(found_rob_id),
        $past(found_st) ? "store" : "load"
    );

  a_no_report :
  assert property (@(posedge clk) disable iff (!rst_n)
      !found_valid |=> !rq_lq_viol_valid && !rq_lq_viol_st && !rq_lq_viol_ld)
  else $error("report of id %h with no live load found in the cycle before", rq_lq_viol_rob_id);

endmodule

bind rq_lsu rq_lsu_lq_viol_sva #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .SQ_ENTRIES(SQ_ENTRIES),
    .PADDR_W(PADDR_W),
    .ROB_ID_W(ROB_ID_W)
) u_lq_viol_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rq_lsu_br_valid(rq_lsu_br_valid),
    .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
    .rq_lsu_br_tag(rq_lsu_br_tag),
    .rq_lsu_flush(rq_lsu_flush),
    .rq_lsu_alloc_valid(u_lq.rq_lsu_alloc_valid),
    .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
    .rq_lsu_alloc_rob_id(rq_lsu_alloc_rob_id),
    .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
    .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
    .rq_lq_head(rq_lq_head),
    .rq_lq_tail(rq_lq_tail),
    .rq_lq_alloc_ok(rq_lq_alloc_ok),
    .rq_lq_valid(u_lq.rq_lq_valid_q),
    .rq_lq_started(u_lq.rq_lq_started_q),
    .rq_lq_mask(u_lq.rq_lq_mask_q),
    .rq_lq_rob_id(u_lq.rq_lq_rob_id_q),
    .rq_lq_searched(u_lq.rq_lq_searched_q),
    .rq_lq_observed(u_lq.rq_lq_observed_q),
    .rq_lq_addr(u_lq.rq_lq_addr_q),
    .rq_lq_bytes(u_lq.rq_lq_bytes_q),
    .rq_lq_fwd_valid(u_lq.rq_lq_fwd_valid_q),
    .rq_lq_fwd_ptr(u_lq.rq_lq_fwd_ptr_q),
    .rq_ld_m_valid(rq_ld_m_valid),
    .rq_ld_m_idx(rq_ld_m_idx),
    .rq_ld_m_addr(rq_ld_m_addr),
    .rq_ld_m_bytes(rq_ld_m_bytes),
    .rq_ld_m_fwd_valid(rq_ld_m_fwd_valid),
    .rq_ld_m_fwd_ptr(rq_ld_m_fwd_ptr),
    .rq_ld_w_valid(rq_ld_w_valid),
    .rq_ld_w_idx(rq_ld_w_idx),
    .rq_ld_w_cancel(rq_ld_w_cancel),
    .rq_st_m_valid(rq_st_m_valid),
    .rq_st_m_addr(rq_st_m_addr),
    .rq_st_m_bytes(rq_st_m_bytes),
    .rq_st_m_ptr(rq_st_m_ptr),
    .rq_st_m_lb(rq_st_m_lb),
    .rq_lsu_dc_inv_valid(rq_lsu_dc_inv_valid),
    .rq_lsu_dc_inv_line(rq_lsu_dc_inv_line),
    .rq_lq_viol_valid(rq_lq_viol_valid),
    .rq_lq_viol_rob_id(rq_lq_viol_rob_id),
    .rq_lq_viol_st(rq_lq_viol_st),
    .rq_lq_viol_ld(rq_lq_viol_ld)
);
