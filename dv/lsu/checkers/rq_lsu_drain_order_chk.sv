// Store drain order as concurrent assertions, bound into rq_lsu together with
// the shadow checker of the proof
module rq_lsu_drain_order_sva #(
    parameter SQ_ENTRIES = 32,
    parameter PADDR_W = 40
) (
    clk,
    rst_n,
    rq_lsu_br_valid,
    rq_lsu_br_mispredict,
    rq_lsu_flush,
    rq_lsu_cmt_stores,
    rq_sq_drain_ptr,
    rq_lsu_dc_st_valid,
    rq_lsu_dc_st_ready,
    rq_lsu_dc_st_addr,
    rq_lsu_dc_st_mask,
    rq_lsu_dc_st_data
);

  `include "rq_lsu_defs.vh"

  localparam SQ_PTR_W = $clog2(SQ_ENTRIES) + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam XLEN = RQ_LSU_XLEN;
  localparam BYTES = RQ_LSU_DW_BYTES;

  input logic clk;
  input logic rst_n;
  input logic rq_lsu_br_valid;
  input logic rq_lsu_br_mispredict;
  input logic rq_lsu_flush;
  input logic [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_stores;
  input logic [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  input logic rq_lsu_dc_st_valid;
  input logic rq_lsu_dc_st_ready;
  input logic [DW_ADDR_W-1:0] rq_lsu_dc_st_addr;
  input logic [BYTES-1:0] rq_lsu_dc_st_mask;
  input logic [XLEN-1:0] rq_lsu_dc_st_data;

  logic [XLEN-1:0] lanes;
  always_comb
    for (int i = 0; i < BYTES; i++) lanes[i*8+:8] = {8{rq_lsu_dc_st_mask[i]}};

  wire accept = rq_lsu_dc_st_valid && rq_lsu_dc_st_ready;
  wire waiting = rq_lsu_dc_st_valid && !rq_lsu_dc_st_ready;
  wire [XLEN-1:0] written_lanes = rq_lsu_dc_st_data & lanes;

  // an offered write stays offered and unchanged, through kills and flushes
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting |=> rq_lsu_dc_st_valid && $stable(rq_lsu_dc_st_addr) && $stable(rq_lsu_dc_st_mask) &&
      $stable(written_lanes))
  else $error("store write dropped or changed before the cache took it");

  a_offer_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lsu_cmt_stores != '0 |=> rq_lsu_dc_st_valid)
  else $error("a committed store is not offered in the next cycle");

  a_kept_through_kill :
  assert property (@(posedge clk) disable iff (!rst_n)
      waiting && (rq_lsu_flush || (rq_lsu_br_valid && rq_lsu_br_mispredict)) |=> rq_lsu_dc_st_valid)
  else $error("a kill or flush dropped a committed store");

  // each acceptance takes exactly one store from the head
  a_drain_step :
  assert property (@(posedge clk) disable iff (!rst_n) accept |=> rq_sq_drain_ptr == $past(rq_sq_drain_ptr) + 1'b1)
  else $error("drain pointer did not move by one on an acceptance");

  a_drain_still :
  assert property (@(posedge clk) disable iff (!rst_n) !accept |=> $stable(rq_sq_drain_ptr))
  else $error("drain pointer moved without an acceptance");

endmodule

bind rq_lsu rq_lsu_drain_order_sva #(
    .SQ_ENTRIES(SQ_ENTRIES),
    .PADDR_W(PADDR_W)
) u_drain_order_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rq_lsu_br_valid(rq_lsu_br_valid),
    .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
    .rq_lsu_flush(rq_lsu_flush),
    .rq_lsu_cmt_stores(rq_lsu_cmt_stores),
    .rq_sq_drain_ptr(rq_sq_drain_ptr),
    .rq_lsu_dc_st_valid(rq_lsu_dc_st_valid),
    .rq_lsu_dc_st_ready(rq_lsu_dc_st_ready),
    .rq_lsu_dc_st_addr(rq_lsu_dc_st_addr),
    .rq_lsu_dc_st_mask(rq_lsu_dc_st_mask),
    .rq_lsu_dc_st_data(rq_lsu_dc_st_data)
);

bind rq_lsu rq_lsu_drain_order_chk #(
    .SQ_ENTRIES(SQ_ENTRIES),
    .PADDR_W(PADDR_W)
) u_drain_order_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_lsu_br_valid(rq_lsu_br_valid),
    .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
    .rq_lsu_br_tag(rq_lsu_br_tag),
    .rq_lsu_flush(rq_lsu_flush),
    .rq_lsu_alloc_valid(rq_lsu_alloc_valid),
    .rq_lsu_alloc_ready(rq_lsu_alloc_ready),
    .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
    .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
    .rq_lsu_alloc_sq_idx(rq_lsu_alloc_sq_idx),
    .rq_lsu_cmt_stores(rq_lsu_cmt_stores),
    .rq_st_a_idx(rq_st_a_idx),
    .rq_st_a_wr_valid(rq_st_a_wr_valid),
    .rq_st_a_wr_addr(rq_st_a_wr_addr),
    .rq_st_a_wr_bytes(rq_st_a_wr_bytes),
    .rq_st_a_wr_data(rq_st_a_wr_data),
    .rq_sq_tail(rq_sq_tail),
    .rq_sq_drain_ptr(rq_sq_drain_ptr),
    .rq_sq_alloc_ok(rq_sq_alloc_ok),
    .rq_sq_head_valid(rq_sq_head_valid),
    .rq_sq_addr_valid(rq_sq_addr_valid),
    .rq_sq_addr(rq_sq_addr),
    .rq_sq_bytes(rq_sq_bytes),
    .rq_sq_data(rq_sq_data),
    .rq_sq_commit(u_sq.rq_sq_commit_q),
    .rq_sq_mask(u_sq.rq_sq_mask_q),
    .rq_drn_accept(rq_drn_accept),
    .rq_lsu_dc_st_valid(rq_lsu_dc_st_valid),
    .rq_lsu_dc_st_ready(rq_lsu_dc_st_ready),
    .rq_lsu_dc_st_addr(rq_lsu_dc_st_addr),
    .rq_lsu_dc_st_mask(rq_lsu_dc_st_mask),
    .rq_lsu_dc_st_data(rq_lsu_dc_st_data),
    .tail_q(),
    .commit_q(),
    .head_q(),
    .written_q(),
    .mask_q()
);
