// Retry bound
// A load that is ready to retry in cycle N enters A by N+2+K, where K counts
// the retries of older loads that enter A from N+2 on. Readiness is rebuilt
// from the wait reason of each cancelled pass, as the interface gives it.
module rq_lsu_retry_bound_chk #(
    parameter LQ_ENTRIES = 32,
    parameter SQ_ENTRIES = 32,
    parameter PADDR_W = 40
) (
    input logic clk,
    input logic rst_n,
    input logic rq_lsu_br_valid,
    input logic rq_lsu_br_mispredict,
    input logic [3:0] rq_lsu_br_tag,
    input logic rq_lsu_flush,
    input logic [3:0] rq_lsu_alloc_valid,
    input logic [4*2-1:0] rq_lsu_alloc_kind,
    input logic [4*16-1:0] rq_lsu_alloc_mask,
    input logic [4*($clog2(LQ_ENTRIES)+1)-1:0] rq_slot_lq_ptr,
    input logic [2:0] rq_lsu_cmt_loads,
    input logic rq_ld_m_valid,
    input logic [$clog2(LQ_ENTRIES)-1:0] rq_ld_m_idx,
    input logic [PADDR_W-1:0] rq_ld_m_addr,
    input logic rq_ld_w_valid,
    input logic [$clog2(LQ_ENTRIES)-1:0] rq_ld_w_idx,
    input logic rq_ld_w_cancel,
    input logic [1:0] rq_ld_w_reason,
    input logic [$clog2(SQ_ENTRIES):0] rq_ld_w_wait_ptr,
    input logic [$clog2(SQ_ENTRIES):0] rq_sq_drain_ptr,
    input logic rq_drn_sr_pending,
    input logic [$clog2(LQ_ENTRIES):0] rq_drn_sr_bound,
    input logic rq_lsu_dc_refill_valid,
    input logic [PADDR_W-7:0] rq_lsu_dc_refill_line,
    input logic rq_lq_retry_valid,
    input logic [$clog2(LQ_ENTRIES)-1:0] rq_lq_retry_idx
);

  `include "rq_lsu_defs.vh"

  localparam N = LQ_ENTRIES;
  localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = $clog2(SQ_ENTRIES) + 1;
  localparam LINE_W = PADDR_W - RQ_LSU_LINE_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam int QUEUE_BOUND = LQ_ENTRIES + 1;

  // loads placed and neither committed nor killed
  logic [N-1:0] live_q;
  logic [LQ_PTR_W-1:0] ptr_q[N];
  logic [MASK_W-1:0] mask_q[N];
  logic [LQ_PTR_W-1:0] head_q;

  // wait after a cancelled pass, and what it waits for
  logic [N-1:0] wait_q;
  logic [RQ_LSU_WAIT_W-1:0] reason_q[N];
  logic [LINE_W-1:0] line_q[N];
  logic [SQ_PTR_W-1:0] store_q[N];
  logic [N-1:0] refilled_q;

  // cycles since the load became ready, and the older loads that entered A
  // from the third cycle of that wait on
  int cnt_q[N];
  logic [N-1:0] seen_q[N];
  logic [N-1:0] repeat_q;

  logic [MASK_W-1:0] br_bit;
  logic mispredict;
  logic resolve;
  assign br_bit = MASK_W'(1) << rq_lsu_br_tag;
  assign mispredict = rq_lsu_br_valid && rq_lsu_br_mispredict;
  assign resolve = rq_lsu_br_valid && !rq_lsu_br_mispredict;

  function automatic logic before_lq(logic [LQ_PTR_W-1:0] a, logic [LQ_PTR_W-1:0] b);
    logic [LQ_PTR_W-1:0] diff = b - a;
    return diff != '0 && diff <= N;
  endfunction

  function automatic logic before_sq(logic [SQ_PTR_W-1:0] a, logic [SQ_PTR_W-1:0] b);
    logic [SQ_PTR_W-1:0] diff = b - a;
    return diff != '0 && diff <= SQ_ENTRIES;
  endfunction

  // ready to retry, by wait reason
  logic [N-1:0] ready;
  logic [N-1:0] killed;
  logic [N-1:0] entering;
  logic [N-1:0] older_entering;
  always_comb
    for (int e = 0; e < N; e++) begin
      case (reason_q[e])
        RQ_LSU_WAIT_LINE: ready[e] = refilled_q[e];
        RQ_LSU_WAIT_ANY: ready[e] = 1'b1;
        RQ_LSU_WAIT_STORE: ready[e] = before_sq(store_q[e], rq_sq_drain_ptr);
        default: ready[e] = !rq_drn_sr_pending || before_lq(ptr_q[e], rq_drn_sr_bound);
      endcase
      ready[e] = ready[e] && wait_q[e] && live_q[e];
      killed[e] = rq_lsu_flush || (mispredict && (mask_q[e] & br_bit) != '0);
      entering[e] = rq_lq_retry_valid && rq_lq_retry_idx == LQ_IDX_W'(e);
      older_entering[e] = rq_lq_retry_valid && live_q[rq_lq_retry_idx] &&
          before_lq(ptr_q[rq_lq_retry_idx], ptr_q[e]);
    end

  int unsigned ready_count;
  int unsigned entered_count;
  int unsigned reserved_count;
  int unsigned dropped_count;
  int unsigned repeat_count;
  int longest;

  always_ff @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      live_q <= '0;
      head_q <= '0;
      wait_q <= '0;
      refilled_q <= '0;
      repeat_q <= '0;
      for (int e = 0; e < N; e++) begin
        cnt_q[e] <= 0;
        seen_q[e] <= '0;
      end
    end else begin
      logic [N-1:0] live;
      logic [N-1:0] waiting;
      logic [LQ_PTR_W-1:0] cmt_ptr;
      logic [LQ_IDX_W-1:0] slot_idx;
      logic [MASK_W-1:0] slot_mask;
      int unsigned became_ready;
      int unsigned entered;
      int unsigned reserved;
      int unsigned dropped;
      int unsigned repeated;
      int wait_max;
      live = live_q;
      waiting = wait_q;
      became_ready = 0;
      entered = 0;
      reserved = 0;
      dropped = 0;
      repeated = 0;
      wait_max = longest;

      // wait bookkeeping and counts
      for (int e = 0; e < N; e++) begin
        if (ready[e] && cnt_q[e] == 0) became_ready++;
        if (ready[e] && entering[e]) begin
          entered++;
          if (cnt_q[e] > wait_max) wait_max = cnt_q[e];
        end
        if (ready[e] && cnt_q[e] >= 2 && !killed[e]) reserved++;
        if (ready[e] && killed[e]) dropped++;
        if (ready[e] && !entering[e] && cnt_q[e] >= 2 && older_entering[e] && seen_q[e][rq_lq_retry_idx] && !repeat_q[e])
          repeated++;

        cnt_q[e] <= ready[e] && !entering[e] && !killed[e] ? cnt_q[e] + 1 : 0;
        if (ready[e] && !entering[e] && cnt_q[e] >= 2 && older_entering[e]) begin
          if (seen_q[e][rq_lq_retry_idx]) repeat_q[e] <= 1'b1;
          seen_q[e][rq_lq_retry_idx] <= 1'b1;
        end
        if (!ready[e] || entering[e] || killed[e]) begin
          seen_q[e] <= '0;
          repeat_q[e] <= 1'b0;
        end
        if (entering[e]) waiting[e] = 1'b0;
        if (rq_lsu_dc_refill_valid && rq_lsu_dc_refill_line == line_q[e]) refilled_q[e] <= 1'b1;
      end

      // address of the pass in M, then the outcome of the pass in W
      if (rq_ld_m_valid) line_q[rq_ld_m_idx] <= rq_ld_m_addr[PADDR_W-1:RQ_LSU_LINE_OFF_W];
      if (rq_ld_w_valid && rq_ld_w_cancel) begin
        waiting[rq_ld_w_idx] = 1'b1;
        reason_q[rq_ld_w_idx] <= rq_ld_w_reason;
        store_q[rq_ld_w_idx] <= rq_ld_w_wait_ptr;
        refilled_q[rq_ld_w_idx] <= rq_lsu_dc_refill_valid && rq_lsu_dc_refill_line == line_q[rq_ld_w_idx];
      end

      // commits free the oldest loads
      cmt_ptr = head_q;
      for (int i = 0; i < int'(rq_lsu_cmt_loads); i++) begin
        live[cmt_ptr[LQ_IDX_W-1:0]] = 1'b0;
        cmt_ptr++;
      end
      head_q <= cmt_ptr;

      // kills, resolves and new loads
      for (int e = 0; e < N; e++) begin
        if (killed[e]) live[e] = 1'b0;
        if (resolve) mask_q[e] <= mask_q[e] & ~br_bit;
      end
      for (int i = 0; i < SLOTS; i++) begin
        slot_idx = rq_slot_lq_ptr[i*LQ_PTR_W+:LQ_IDX_W];
        slot_mask = rq_lsu_alloc_mask[i*MASK_W+:MASK_W];
        if (rq_lsu_alloc_valid[i] && rq_lsu_alloc_kind[i*2+:2] == RQ_LSU_KIND_LOAD && !rq_lsu_flush &&
            !(mispredict && (slot_mask & br_bit) != '0)) begin
          live[slot_idx] = 1'b1;
          ptr_q[slot_idx] <= rq_slot_lq_ptr[i*LQ_PTR_W+:LQ_PTR_W];
          mask_q[slot_idx] <= resolve ? slot_mask & ~br_bit : slot_mask;
          waiting[slot_idx] = 1'b0;
          for (int e = 0; e < N; e++) seen_q[e][slot_idx] <= 1'b0;
        end
      end

      live_q <= live;
      wait_q <= waiting & live;
      ready_count <= ready_count + became_ready;
      entered_count <= entered_count + entered;
      reserved_count <= reserved_count + reserved;
      dropped_count <= dropped_count + dropped;
      repeat_count <= repeat_count + repeated;
      longest <= wait_max;
    end

  // From the third cycle of a wait on, every A slot is reserved and takes
  // this load or an older one, unless a kill or flush takes this load. With
  // no older load retried twice, that is at most one slot for each other
  // entry of the queue.
  for (genvar g = 0; g < N; g++) begin : g_entry
    a_retry_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        ready[g] && cnt_q[g] >= 2 && !killed[g] |-> entering[g] || older_entering[g])
    else $error("entry %0d ready for %0d cycles, but the reserved slot went to entry %0d (valid %0d)",
                g, cnt_q[g], rq_lq_retry_idx, rq_lq_retry_valid);

    a_retry_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) ready[g] && !repeat_q[g] |-> cnt_q[g] <= QUEUE_BOUND)
    else $error("entry %0d ready for %0d cycles with no older load retried twice", g, cnt_q[g]);
  end

  final
    $display("BOUND retry ready %0d entered %0d reserved_slot_checks %0d killed_while_ready %0d older_retried_twice %0d longest_wait %0d",
             ready_count, entered_count, reserved_count, dropped_count, repeat_count, longest);

endmodule

bind rq_lsu rq_lsu_retry_bound_chk #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .SQ_ENTRIES(SQ_ENTRIES),
    .PADDR_W(PADDR_W)
) u_retry_bound_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_lsu_br_valid(rq_lsu_br_valid),
    .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
    .rq_lsu_br_tag(rq_lsu_br_tag),
    .rq_lsu_flush(rq_lsu_flush),
    .rq_lsu_alloc_valid(rq_lsu_alloc_valid & {4{rq_lsu_alloc_ready}}),
    .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
    .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
    .rq_slot_lq_ptr(rq_slot_lq_ptr),
    .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
    .rq_ld_m_valid(rq_ld_m_valid),
    .rq_ld_m_idx(rq_ld_m_idx),
    .rq_ld_m_addr(rq_ld_m_addr),
    .rq_ld_w_valid(rq_ld_w_valid),
    .rq_ld_w_idx(rq_ld_w_idx),
    .rq_ld_w_cancel(rq_ld_w_cancel),
    .rq_ld_w_reason(rq_ld_w_reason),
    .rq_ld_w_wait_ptr(rq_ld_w_wait_ptr),
    .rq_sq_drain_ptr(rq_sq_drain_ptr),
    .rq_drn_sr_pending(rq_drn_sr_pending),
    .rq_drn_sr_bound(rq_drn_sr_bound),
    .rq_lsu_dc_refill_valid(rq_lsu_dc_refill_valid),
    .rq_lsu_dc_refill_line(rq_lsu_dc_refill_line),
    .rq_lq_retry_valid(rq_lq_retry_valid),
    .rq_lq_retry_idx(rq_lq_retry_idx)
);
