// Fence clear bound: the oldest uncleared fence completes in the cycle after
// its older fences have cleared, its older loads have committed and its older
// stores have been taken
module rq_lsu_fence_bound_chk #(
    parameter LQ_ENTRIES = 32,
    parameter SQ_ENTRIES = 32,
    parameter FENCES = 8,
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
    rq_lsu_alloc_fence,
    rq_lsu_alloc_rob_id,
    rq_lsu_alloc_mask,
    rq_lq_tail,
    rq_sq_tail,
    rq_lq_head,
    rq_sq_drain_ptr,
    rq_lsu_cmt_loads,
    rq_lsu_dc_st_valid,
    rq_lsu_dc_st_ready,
    rq_lsu_fn_cmp_valid,
    rq_lsu_fn_cmp_rob_id,
    oldest_valid,
    oldest_lq_ptr,
    oldest_sq_ptr
);

  `include "rq_lsu_defs.vh"

  localparam LQ_PTR_W = $clog2(LQ_ENTRIES) + 1;
  localparam SQ_PTR_W = $clog2(SQ_ENTRIES) + 1;
  localparam FQ_IDX_W = $clog2(FENCES);
  localparam FQ_PTR_W = FQ_IDX_W + 1;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam MASK_W = RQ_LSU_NUM_CKPT;

  input wire clk;
  input wire rst_n;
  input wire rq_lsu_br_valid;
  input wire rq_lsu_br_mispredict;
  input wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input wire rq_lsu_flush;
  input wire [SLOTS-1:0] rq_lsu_alloc_valid;
  input wire [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input wire [SLOTS*RQ_LSU_FENCE_W-1:0] rq_lsu_alloc_fence;
  input wire [SLOTS*ROB_ID_W-1:0] rq_lsu_alloc_rob_id;
  input wire [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  input wire [LQ_PTR_W-1:0] rq_lq_tail;
  input wire [SQ_PTR_W-1:0] rq_sq_tail;
  input wire [LQ_PTR_W-1:0] rq_lq_head;
  input wire [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_loads;
  input wire rq_lsu_dc_st_valid;
  input wire rq_lsu_dc_st_ready;
  input wire rq_lsu_fn_cmp_valid;
  input wire [ROB_ID_W-1:0] rq_lsu_fn_cmp_rob_id;

  // oldest fence that has not completed in an earlier cycle, for a harness
  output wire oldest_valid;
  output wire [LQ_PTR_W-1:0] oldest_lq_ptr;
  output wire [SQ_PTR_W-1:0] oldest_sq_ptr;

  integer i;
  integer f;

  // fences placed and not yet completed or killed, in program order
  reg [FENCES*ROB_ID_W-1:0] rob_q;
  reg [FENCES*LQ_PTR_W-1:0] lq_ptr_q;
  reg [FENCES*SQ_PTR_W-1:0] sq_ptr_q;
  reg [FENCES-1:0] pred_read_q;
  reg [FENCES-1:0] pred_write_q;
  reg [FENCES*MASK_W-1:0] mask_q;
  reg [FQ_PTR_W-1:0] head_q;
  reg [FQ_PTR_W-1:0] tail_q;

  wire [MASK_W-1:0] br_bit = {{(MASK_W - 1) {1'b0}}, 1'b1} << rq_lsu_br_tag;
  wire mispredict = rq_lsu_br_valid && rq_lsu_br_mispredict;
  wire resolve = rq_lsu_br_valid && !rq_lsu_br_mispredict;
  wire [FQ_PTR_W-1:0] count = tail_q - head_q;
  wire store_taken = rq_lsu_dc_st_valid && rq_lsu_dc_st_ready;

  assign oldest_valid = count != {FQ_PTR_W{1'b0}};
  assign oldest_lq_ptr = lq_ptr_q[head_q[FQ_IDX_W-1:0]*LQ_PTR_W+:LQ_PTR_W];
  assign oldest_sq_ptr = sq_ptr_q[head_q[FQ_IDX_W-1:0]*SQ_PTR_W+:SQ_PTR_W];

  // Oldest fence not cleared by the end of the last cycle. A completion in
  // this cycle belongs to a fence that cleared in the last one, so the fence
  // behind it is the one that may clear now.
  wire [FQ_PTR_W-1:0] cand_ptr = rq_lsu_fn_cmp_valid ? head_q + 1'b1 : head_q;
  wire [FQ_IDX_W-1:0] cand = cand_ptr[FQ_IDX_W-1:0];
  wire cand_valid = count > (rq_lsu_fn_cmp_valid ? 1 : 0);

  // its older loads and stores gone by the end of this cycle
  wire [LQ_PTR_W-1:0] loads_left = lq_ptr_q[cand*LQ_PTR_W+:LQ_PTR_W] - rq_lq_head;
  wire [SQ_PTR_W-1:0] stores_left = sq_ptr_q[cand*SQ_PTR_W+:SQ_PTR_W] - rq_sq_drain_ptr;
  wire loads_done = !pred_read_q[cand] || loads_left <= rq_lsu_cmt_loads;
  wire stores_done = !pred_write_q[cand] || stores_left <= {{(SQ_PTR_W - 1) {1'b0}}, store_taken};
  wire cand_killed = rq_lsu_flush || (mispredict && (mask_q[cand*MASK_W+:MASK_W] & br_bit) != {MASK_W{1'b0}});
  wire due = cand_valid && !cand_killed && loads_done && stores_done;

  reg due_q;
  reg [ROB_ID_W-1:0] due_rob_q;

  // next state of the shadow queue
  reg [FENCES*ROB_ID_W-1:0] rob_next;
  reg [FENCES*LQ_PTR_W-1:0] lq_ptr_next;
  reg [FENCES*SQ_PTR_W-1:0] sq_ptr_next;
  reg [FENCES-1:0] pred_read_next;
  reg [FENCES-1:0] pred_write_next;
  reg [FENCES*MASK_W-1:0] mask_next;
  reg [FQ_PTR_W-1:0] head_next;
  reg [FQ_PTR_W-1:0] tail_next;
  reg [FQ_PTR_W-1:0] scan;
  reg [LQ_PTR_W-1:0] lq_slot;
  reg [SQ_PTR_W-1:0] sq_slot;
  reg [MASK_W-1:0] slot_mask;
  reg slot_killed;
  always @* begin
    rob_next = rob_q;
    lq_ptr_next = lq_ptr_q;
    sq_ptr_next = sq_ptr_q;
    pred_read_next = pred_read_q;
    pred_write_next = pred_write_q;
    mask_next = mask_q;
    head_next = head_q;
    tail_next = tail_q;
    if (rq_lsu_fn_cmp_valid && count != {FQ_PTR_W{1'b0}}) head_next = head_q + 1'b1;

    // killed fences are the youngest, so the tail goes back to the first
    if (rq_lsu_flush) tail_next = head_next;
    else if (mispredict)
      for (f = FENCES - 1; f >= 0; f = f - 1) begin
        scan = head_next + f[FQ_PTR_W-1:0];
        if (scan - head_next < tail_q - head_next && (mask_q[scan[FQ_IDX_W-1:0]*MASK_W+:MASK_W] & br_bit) != {MASK_W{1'b0}})
          tail_next = scan;
      end
    if (resolve)
      for (f = 0; f < FENCES; f = f + 1) mask_next[f*MASK_W+:MASK_W] = mask_q[f*MASK_W+:MASK_W] & ~br_bit;

    // new fences behind them
    lq_slot = rq_lq_tail;
    sq_slot = rq_sq_tail;
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_mask = rq_lsu_alloc_mask[i*MASK_W+:MASK_W];
      slot_killed = rq_lsu_flush || (mispredict && (slot_mask & br_bit) != {MASK_W{1'b0}});
      if (rq_lsu_alloc_valid[i] && !slot_killed && rq_lsu_alloc_kind[i*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_FENCE) begin
        rob_next[tail_next[FQ_IDX_W-1:0]*ROB_ID_W+:ROB_ID_W] = rq_lsu_alloc_rob_id[i*ROB_ID_W+:ROB_ID_W];
        lq_ptr_next[tail_next[FQ_IDX_W-1:0]*LQ_PTR_W+:LQ_PTR_W] = lq_slot;
        sq_ptr_next[tail_next[FQ_IDX_W-1:0]*SQ_PTR_W+:SQ_PTR_W] = sq_slot;
        pred_read_next[tail_next[FQ_IDX_W-1:0]] = rq_lsu_alloc_fence[i*RQ_LSU_FENCE_W+RQ_LSU_FENCE_PR];
        pred_write_next[tail_next[FQ_IDX_W-1:0]] = rq_lsu_alloc_fence[i*RQ_LSU_FENCE_W+RQ_LSU_FENCE_PW];
        mask_next[tail_next[FQ_IDX_W-1:0]*MASK_W+:MASK_W] = resolve ? slot_mask & ~br_bit : slot_mask;
        tail_next = tail_next + 1'b1;
      end
      if (rq_lsu_alloc_valid[i] && rq_lsu_alloc_kind[i*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_LOAD)
        lq_slot = lq_slot + 1'b1;
      if (rq_lsu_alloc_valid[i] && rq_lsu_alloc_kind[i*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_STORE)
        sq_slot = sq_slot + 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      rob_q <= {FENCES * ROB_ID_W{1'b0}};
      lq_ptr_q <= {FENCES * LQ_PTR_W{1'b0}};
      sq_ptr_q <= {FENCES * SQ_PTR_W{1'b0}};
      pred_read_q <= {FENCES{1'b0}};
      pred_write_q <= {FENCES{1'b0}};
      mask_q <= {FENCES * MASK_W{1'b0}};
      head_q <= {FQ_PTR_W{1'b0}};
      tail_q <= {FQ_PTR_W{1'b0}};
      due_q <= 1'b0;
      due_rob_q <= {ROB_ID_W{1'b0}};
    end else begin
      rob_q <= rob_next;
      lq_ptr_q <= lq_ptr_next;
      sq_ptr_q <= sq_ptr_next;
      pred_read_q <= pred_read_next;
      pred_write_q <= pred_write_next;
      mask_q <= mask_next;
      head_q <= head_next;
      tail_q <= tail_next;
      due_q <= due;
      due_rob_q <= rob_q[cand*ROB_ID_W+:ROB_ID_W];
    end

  // a fence that could clear in the last cycle completes in this one
  wire cleared_in_time = !due_q || (rq_lsu_fn_cmp_valid && rq_lsu_fn_cmp_rob_id == due_rob_q);

  fence_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cleared_in_time);
  fence_due :
  cover property (@(posedge clk) disable iff (!rst_n) due_q);

endmodule
