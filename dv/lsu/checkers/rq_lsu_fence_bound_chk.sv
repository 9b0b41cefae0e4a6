// Fence clear bound
// The oldest fence that has not cleared, with its older loads committed and
// its older stores taken by the end of a cycle, completes in the next cycle.
module rq_lsu_fence_bound_chk #(
    parameter LQ_ENTRIES = 32,
    parameter SQ_ENTRIES = 32,
    parameter FENCES = 8,
    parameter ROB_ID_W = 7
) (
    input logic clk,
    input logic rst_n,
    input logic rq_lsu_br_valid,
    input logic rq_lsu_br_mispredict,
    input logic [3:0] rq_lsu_br_tag,
    input logic rq_lsu_flush,
    input logic [3:0] rq_lsu_alloc_valid,
    input logic [4*2-1:0] rq_lsu_alloc_kind,
    input logic [4*4-1:0] rq_lsu_alloc_fence,
    input logic [4*ROB_ID_W-1:0] rq_lsu_alloc_rob_id,
    input logic [4*16-1:0] rq_lsu_alloc_mask,
    input logic [$clog2(LQ_ENTRIES):0] rq_lq_tail,
    input logic [$clog2(SQ_ENTRIES):0] rq_sq_tail,
    input logic [$clog2(LQ_ENTRIES):0] rq_lq_head,
    input logic [$clog2(SQ_ENTRIES):0] rq_sq_drain_ptr,
    input logic [2:0] rq_lsu_cmt_loads,
    input logic rq_lsu_dc_st_valid,
    input logic rq_lsu_dc_st_ready,
    input logic rq_lsu_fn_cmp_valid,
    input logic [ROB_ID_W-1:0] rq_lsu_fn_cmp_rob_id
);

  `include "rq_lsu_defs.vh"

  localparam LQ_PTR_W = $clog2(LQ_ENTRIES) + 1;
  localparam SQ_PTR_W = $clog2(SQ_ENTRIES) + 1;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam MASK_W = RQ_LSU_NUM_CKPT;

  typedef struct packed {
    logic [ROB_ID_W-1:0] rob_id;
    logic [LQ_PTR_W-1:0] lq_ptr;
    logic [SQ_PTR_W-1:0] sq_ptr;
    logic pred_read;
    logic pred_write;
    logic [MASK_W-1:0] mask;
  } fence_t;

  // fences placed and not yet completed or killed, oldest first
  fence_t fences[$];

  logic [MASK_W-1:0] br_bit;
  logic mispredict;
  logic resolve;
  assign br_bit = MASK_W'(1) << rq_lsu_br_tag;
  assign mispredict = rq_lsu_br_valid && rq_lsu_br_mispredict;
  assign resolve = rq_lsu_br_valid && !rq_lsu_br_mispredict;

  logic due_q;
  logic [ROB_ID_W-1:0] due_rob_q;
  int unsigned due_count;
  int unsigned cleared_count;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      fences.delete();
      due_q <= 1'b0;
      due_rob_q <= '0;
    end else begin
      logic [LQ_PTR_W-1:0] lq_slot;
      logic [SQ_PTR_W-1:0] sq_slot;
      fence_t f;
      fence_t cand;
      int index;
      logic [LQ_PTR_W-1:0] loads_left;
      logic [SQ_PTR_W-1:0] stores_left;
      logic due;

      // The fence that may clear now is the one behind a completion of this
      // cycle, because that completion's fence cleared in the last cycle.
      due = 1'b0;
      index = rq_lsu_fn_cmp_valid ? 1 : 0;
      if (fences.size() > index) begin
        cand = fences[index];
        loads_left = cand.lq_ptr - rq_lq_head;
        stores_left = cand.sq_ptr - rq_sq_drain_ptr;
        due = !rq_lsu_flush && !(mispredict && (cand.mask & br_bit) != '0) &&
            (!cand.pred_read || loads_left <= LQ_PTR_W'(rq_lsu_cmt_loads)) &&
            (!cand.pred_write || stores_left <= SQ_PTR_W'(rq_lsu_dc_st_valid && rq_lsu_dc_st_ready));
        due_rob_q <= cand.rob_id;
      end
      due_q <= due;
      if (due) due_count <= due_count + 1;
      if (due_q && rq_lsu_fn_cmp_valid && rq_lsu_fn_cmp_rob_id == due_rob_q) cleared_count <= cleared_count + 1;

      // completion, kills and resolves
      if (rq_lsu_fn_cmp_valid && fences.size() != 0) void'(fences.pop_front());
      if (rq_lsu_flush) fences.delete();
      else if (mispredict)
        while (fences.size() != 0 && (fences[$].mask & br_bit) != '0) void'(fences.pop_back());
      if (resolve) foreach (fences[i]) fences[i].mask &= ~br_bit;

      // new fences
      lq_slot = rq_lq_tail;
      sq_slot = rq_sq_tail;
      for (int i = 0; i < SLOTS; i++) begin
        logic [MASK_W-1:0] slot_mask;
        logic [1:0] kind;
        slot_mask = rq_lsu_alloc_mask[i*MASK_W+:MASK_W];
        kind = rq_lsu_alloc_kind[i*2+:2];
        if (rq_lsu_alloc_valid[i] && kind == RQ_LSU_KIND_FENCE && !rq_lsu_flush &&
            !(mispredict && (slot_mask & br_bit) != '0)) begin
          f.rob_id = rq_lsu_alloc_rob_id[i*ROB_ID_W+:ROB_ID_W];
          f.lq_ptr = lq_slot;
          f.sq_ptr = sq_slot;
          f.pred_read = rq_lsu_alloc_fence[i*4+RQ_LSU_FENCE_PR];
          f.pred_write = rq_lsu_alloc_fence[i*4+RQ_LSU_FENCE_PW];
          f.mask = resolve ? slot_mask & ~br_bit : slot_mask;
          fences.push_back(f);
        end
        if (rq_lsu_alloc_valid[i] && kind == RQ_LSU_KIND_LOAD) lq_slot++;
        if (rq_lsu_alloc_valid[i] && kind == RQ_LSU_KIND_STORE) sq_slot++;
      end
    end

  a_fence_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      due_q |-> rq_lsu_fn_cmp_valid && rq_lsu_fn_cmp_rob_id == due_rob_q)
  else $error("fence %0d could clear in the last cycle but did not complete", due_rob_q);

  final $display("BOUND fence_clear started %0d completed %0d", due_count, cleared_count);

endmodule

bind rq_lsu rq_lsu_fence_bound_chk #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .SQ_ENTRIES(SQ_ENTRIES),
    .FENCES(FENCES),
    .ROB_ID_W(ROB_ID_W)
) u_fence_bound_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_lsu_br_valid(rq_lsu_br_valid),
    .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
    .rq_lsu_br_tag(rq_lsu_br_tag),
    .rq_lsu_flush(rq_lsu_flush),
    .rq_lsu_alloc_valid(rq_lsu_alloc_valid & {4{rq_lsu_alloc_ready}}),
    .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
    .rq_lsu_alloc_fence(rq_lsu_alloc_fence),
    .rq_lsu_alloc_rob_id(rq_lsu_alloc_rob_id),
    .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
    .rq_lq_tail(rq_lq_tail),
    .rq_sq_tail(rq_sq_tail),
    .rq_lq_head(rq_lq_head),
    .rq_sq_drain_ptr(rq_sq_drain_ptr),
    .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
    .rq_lsu_dc_st_valid(rq_lsu_dc_st_valid),
    .rq_lsu_dc_st_ready(rq_lsu_dc_st_ready),
    .rq_lsu_fn_cmp_valid(rq_lsu_fn_cmp_valid),
    .rq_lsu_fn_cmp_rob_id(rq_lsu_fn_cmp_rob_id)
);
