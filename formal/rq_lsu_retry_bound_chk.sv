// Retry bound: a load that is ready to retry in cycle N enters A by N+2+K,
// where K counts the retries of older loads that enter A from N+2 on
module rq_lsu_retry_bound_chk #(
    parameter LQ_ENTRIES = 32,
    parameter SQ_ENTRIES = 32,
    parameter PADDR_W = 40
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
    rq_slot_lq_ptr,
    rq_lsu_cmt_loads,
    rq_ld_m_valid,
    rq_ld_m_idx,
    rq_ld_m_addr,
    rq_ld_w_valid,
    rq_ld_w_idx,
    rq_ld_w_cancel,
    rq_ld_w_reason,
    rq_ld_w_wait_ptr,
    rq_sq_drain_ptr,
    rq_drn_sr_pending,
    rq_drn_sr_bound,
    rq_lsu_dc_refill_valid,
    rq_lsu_dc_refill_line,
    rq_lq_retry_valid,
    rq_lq_retry_idx
);

  `include "rq_lsu_defs.vh"

  localparam N = LQ_ENTRIES;
  localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = $clog2(SQ_ENTRIES) + 1;
  localparam LINE_W = PADDR_W - RQ_LSU_LINE_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam CNT_W = $clog2(LQ_ENTRIES + 3);
  localparam [CNT_W-1:0] QUEUE_BOUND = LQ_ENTRIES + 1;
  localparam [CNT_W-1:0] CNT_MAX = QUEUE_BOUND + 1;

  input wire clk;
  input wire rst_n;
  input wire rq_lsu_br_valid;
  input wire rq_lsu_br_mispredict;
  input wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input wire rq_lsu_flush;
  input wire [SLOTS-1:0] rq_lsu_alloc_valid;
  input wire [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input wire [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  input wire [SLOTS*LQ_PTR_W-1:0] rq_slot_lq_ptr;
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_loads;
  input wire rq_ld_m_valid;
  input wire [LQ_IDX_W-1:0] rq_ld_m_idx;
  input wire [PADDR_W-1:0] rq_ld_m_addr;
  input wire rq_ld_w_valid;
  input wire [LQ_IDX_W-1:0] rq_ld_w_idx;
  input wire rq_ld_w_cancel;
  input wire [RQ_LSU_WAIT_W-1:0] rq_ld_w_reason;
  input wire [SQ_PTR_W-1:0] rq_ld_w_wait_ptr;
  input wire [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  input wire rq_drn_sr_pending;
  input wire [LQ_PTR_W-1:0] rq_drn_sr_bound;
  input wire rq_lsu_dc_refill_valid;
  input wire [LINE_W-1:0] rq_lsu_dc_refill_line;
  input wire rq_lq_retry_valid;
  input wire [LQ_IDX_W-1:0] rq_lq_retry_idx;

  integer e;
  integer x;
  integer i;

  // loads placed and neither committed nor killed
  reg [N-1:0] live_q;
  reg [N*LQ_PTR_W-1:0] ptr_q;
  reg [N*MASK_W-1:0] mask_q;
  reg [LQ_PTR_W-1:0] head_q;

  // wait after a cancelled pass, and what it waits for
  reg [N-1:0] wait_q;
  reg [N*RQ_LSU_WAIT_W-1:0] reason_q;
  reg [N*LINE_W-1:0] line_q;
  reg [N*SQ_PTR_W-1:0] store_q;
  reg [N-1:0] refilled_q;

  // cycles since the load became ready, and the older loads that entered A
  // from the third cycle of that wait on
  reg [N*CNT_W-1:0] cnt_q;
  reg [N*N-1:0] seen_q;
  reg [N-1:0] repeat_q;

  wire [MASK_W-1:0] br_bit = {{(MASK_W - 1) {1'b0}}, 1'b1} << rq_lsu_br_tag;
  wire mispredict = rq_lsu_br_valid && rq_lsu_br_mispredict;
  wire resolve = rq_lsu_br_valid && !rq_lsu_br_mispredict;

  // a before b, for pointers at most one ring apart
  function automatic before_lq(input [LQ_PTR_W-1:0] a, input [LQ_PTR_W-1:0] b);
    reg [LQ_PTR_W-1:0] diff;
    begin
      diff = b - a;
      before_lq = diff != {LQ_PTR_W{1'b0}} && diff <= N;
    end
  endfunction

  function automatic before_sq(input [SQ_PTR_W-1:0] a, input [SQ_PTR_W-1:0] b);
    reg [SQ_PTR_W-1:0] diff;
    begin
      diff = b - a;
      before_sq = diff != {SQ_PTR_W{1'b0}} && diff <= SQ_ENTRIES;
    end
  endfunction

  // ready to retry, by wait reason
  reg [N-1:0] ready;
  reg [N-1:0] killed;
  reg [N-1:0] entering;
  reg [N-1:0] older_entering;
  reg [LQ_PTR_W-1:0] retry_ptr;
  always @* begin
    retry_ptr = ptr_q[rq_lq_retry_idx*LQ_PTR_W+:LQ_PTR_W];
    for (e = 0; e < N; e = e + 1) begin
      case (reason_q[e*RQ_LSU_WAIT_W+:RQ_LSU_WAIT_W])
        RQ_LSU_WAIT_LINE: ready[e] = refilled_q[e];
        RQ_LSU_WAIT_ANY: ready[e] = 1'b1;
        RQ_LSU_WAIT_STORE: ready[e] = before_sq(store_q[e*SQ_PTR_W+:SQ_PTR_W], rq_sq_drain_ptr);
        default: ready[e] = !rq_drn_sr_pending || before_lq(ptr_q[e*LQ_PTR_W+:LQ_PTR_W], rq_drn_sr_bound);
      endcase
      ready[e] = ready[e] && wait_q[e] && live_q[e];
      killed[e] = rq_lsu_flush || (mispredict && (mask_q[e*MASK_W+:MASK_W] & br_bit) != {MASK_W{1'b0}});
      entering[e] = rq_lq_retry_valid && rq_lq_retry_idx == e;
      older_entering[e] = rq_lq_retry_valid && live_q[rq_lq_retry_idx] &&
          before_lq(retry_ptr, ptr_q[e*LQ_PTR_W+:LQ_PTR_W]);
    end
  end

  // next state
  reg [N-1:0] live_next;
  reg [N*LQ_PTR_W-1:0] ptr_next;
  reg [N*MASK_W-1:0] mask_next;
  reg [LQ_PTR_W-1:0] head_next;
  reg [N-1:0] wait_next;
  reg [N*RQ_LSU_WAIT_W-1:0] reason_next;
  reg [N*LINE_W-1:0] line_next;
  reg [N*SQ_PTR_W-1:0] store_next;
  reg [N-1:0] refilled_next;
  reg [N*CNT_W-1:0] cnt_next;
  reg [N*N-1:0] seen_next;
  reg [N-1:0] repeat_next;
  reg [LQ_PTR_W-1:0] cmt_ptr;
  reg [LQ_IDX_W-1:0] slot_idx;
  reg [MASK_W-1:0] slot_mask;
  always @* begin
    live_next = live_q;
    ptr_next = ptr_q;
    mask_next = mask_q;
    wait_next = wait_q;
    reason_next = reason_q;
    line_next = line_q;
    store_next = store_q;
    refilled_next = refilled_q;
    cnt_next = cnt_q;
    seen_next = seen_q;
    repeat_next = repeat_q;

    for (e = 0; e < N; e = e + 1) begin
      // wait bookkeeping
      if (ready[e] && !entering[e]) begin
        if (cnt_q[e*CNT_W+:CNT_W] != CNT_MAX) cnt_next[e*CNT_W+:CNT_W] = cnt_q[e*CNT_W+:CNT_W] + 1'b1;
      end else cnt_next[e*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      if (ready[e] && !entering[e] && cnt_q[e*CNT_W+:CNT_W] >= 2 && older_entering[e]) begin
        if (seen_q[e*N+rq_lq_retry_idx]) repeat_next[e] = 1'b1;
        seen_next[e*N+rq_lq_retry_idx] = 1'b1;
      end
      if (!ready[e] || entering[e]) begin
        seen_next[e*N+:N] = {N{1'b0}};
        repeat_next[e] = 1'b0;
      end
      if (entering[e]) wait_next[e] = 1'b0;
      if (rq_lsu_dc_refill_valid && rq_lsu_dc_refill_line == line_q[e*LINE_W+:LINE_W]) refilled_next[e] = 1'b1;
    end

    // address of the pass in M, then the outcome of the pass in W
    if (rq_ld_m_valid) line_next[rq_ld_m_idx*LINE_W+:LINE_W] = rq_ld_m_addr[PADDR_W-1:RQ_LSU_LINE_OFF_W];
    if (rq_ld_w_valid && rq_ld_w_cancel) begin
      wait_next[rq_ld_w_idx] = 1'b1;
      reason_next[rq_ld_w_idx*RQ_LSU_WAIT_W+:RQ_LSU_WAIT_W] = rq_ld_w_reason;
      store_next[rq_ld_w_idx*SQ_PTR_W+:SQ_PTR_W] = rq_ld_w_wait_ptr;
      refilled_next[rq_ld_w_idx] = rq_lsu_dc_refill_valid &&
          rq_lsu_dc_refill_line == line_q[rq_ld_w_idx*LINE_W+:LINE_W];
    end

    // commits free the oldest loads
    head_next = head_q + rq_lsu_cmt_loads;
    cmt_ptr = head_q;
    for (i = 0; i < SLOTS; i = i + 1)
      if (i < rq_lsu_cmt_loads) begin
        live_next[cmt_ptr[LQ_IDX_W-1:0]] = 1'b0;
        cmt_ptr = cmt_ptr + 1'b1;
      end

    // kills, resolves and new loads
    for (e = 0; e < N; e = e + 1) begin
      if (killed[e]) live_next[e] = 1'b0;
      if (resolve) mask_next[e*MASK_W+:MASK_W] = mask_q[e*MASK_W+:MASK_W] & ~br_bit;
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_idx = rq_slot_lq_ptr[i*LQ_PTR_W+:LQ_IDX_W];
      slot_mask = rq_lsu_alloc_mask[i*MASK_W+:MASK_W];
      if (rq_lsu_alloc_valid[i] && rq_lsu_alloc_kind[i*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_LOAD &&
          !rq_lsu_flush && !(mispredict && (slot_mask & br_bit) != {MASK_W{1'b0}})) begin
        live_next[slot_idx] = 1'b1;
        ptr_next[slot_idx*LQ_PTR_W+:LQ_PTR_W] = rq_slot_lq_ptr[i*LQ_PTR_W+:LQ_PTR_W];
        mask_next[slot_idx*MASK_W+:MASK_W] = resolve ? slot_mask & ~br_bit : slot_mask;
        wait_next[slot_idx] = 1'b0;
        for (e = 0; e < N; e = e + 1) seen_next[e*N+slot_idx] = 1'b0;
      end
    end

    // a load that has left the queue waits for nothing
    for (e = 0; e < N; e = e + 1)
      if (!live_next[e] || !live_q[e]) begin
        if (!live_next[e]) wait_next[e] = 1'b0;
        if (!live_q[e] || killed[e]) begin
          cnt_next[e*CNT_W+:CNT_W] = {CNT_W{1'b0}};
          seen_next[e*N+:N] = {N{1'b0}};
          repeat_next[e] = 1'b0;
        end
      end
  end

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      live_q <= {N{1'b0}};
      ptr_q <= {N * LQ_PTR_W{1'b0}};
      mask_q <= {N * MASK_W{1'b0}};
      head_q <= {LQ_PTR_W{1'b0}};
      wait_q <= {N{1'b0}};
      reason_q <= {N * RQ_LSU_WAIT_W{1'b0}};
      line_q <= {N * LINE_W{1'b0}};
      store_q <= {N * SQ_PTR_W{1'b0}};
      refilled_q <= {N{1'b0}};
      cnt_q <= {N * CNT_W{1'b0}};
      seen_q <= {N * N{1'b0}};
      repeat_q <= {N{1'b0}};
    end else begin
      live_q <= live_next;
      ptr_q <= ptr_next;
      mask_q <= mask_next;
      head_q <= head_next;
      wait_q <= wait_next;
      reason_q <= reason_next;
      line_q <= line_next;
      store_q <= store_next;
      refilled_q <= refilled_next;
      cnt_q <= cnt_next;
      seen_q <= seen_next;
      repeat_q <= repeat_next;
    end

  // From the third cycle of a wait on, every slot is reserved, so it takes
  // this load or an older one unless a kill or flush takes this load. With
  // no older load retried twice that is at most one slot for each other
  // entry of the queue.
  reg slot_taken;
  reg in_queue_bound;
  reg longest;
  always @* begin
    slot_taken = 1'b1;
    in_queue_bound = 1'b1;
    longest = 1'b0;
    for (e = 0; e < N; e = e + 1) begin
      if (ready[e] && cnt_q[e*CNT_W+:CNT_W] >= 2 && !killed[e] && !entering[e] && !older_entering[e]) slot_taken = 1'b0;
      if (ready[e] && !repeat_q[e] && cnt_q[e*CNT_W+:CNT_W] > QUEUE_BOUND) in_queue_bound = 1'b0;
      if (entering[e] && cnt_q[e*CNT_W+:CNT_W] == QUEUE_BOUND) longest = 1'b1;
    end
  end

  retry_bound :
  assert property (@(posedge clk) disable iff (!rst_n) slot_taken);
  retry_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_queue_bound);
  longest_wait :
  cover property (@(posedge clk) disable iff (!rst_n) longest);

endmodule
