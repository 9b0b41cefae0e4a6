// Load queue: one entry per load from allocation to commit, in a ring between
// the head (oldest uncommitted load) and the tail. An entry follows its load
// through its passes and records why a cancelled pass waits. Every cycle the
// queue offers the oldest load that is ready to retry to an A slot reserved two
// cycles before, and runs the store's and the load's ordering searches, whose
// oldest find is reported in the next cycle.
module rq_lsu_lq (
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
    rq_slot_lq_ptr,
    rq_slot_sq_ptr,
    rq_lsu_cmt_loads,
    rq_sq_drain_ptr,
    rq_lq_tail,
    rq_lq_head,
    rq_lq_alloc_ok,
    rq_lq_slot_free,
    rq_lq_retry_valid,
    rq_lq_retry_idx,
    rq_ld_a_idx,
    rq_lsu_ld_valid,
    rq_lsu_ld_tag,
    rq_lsu_ld_signed,
    rq_lq_a_rob_id,
    rq_lq_a_sb,
    rq_lq_a_addr,
    rq_lq_a_size,
    rq_lq_a_signed,
    rq_lq_a_tag,
    rq_lq_a_mask,
    rq_ld_m_valid,
    rq_ld_m_idx,
    rq_ld_m_addr,
    rq_ld_m_bytes,
    rq_ld_m_fwd_valid,
    rq_ld_m_fwd_ptr,
    rq_ld_w_valid,
    rq_ld_w_idx,
    rq_ld_w_cancel,
    rq_ld_w_done,
    rq_ld_w_reason,
    rq_ld_w_wait_ptr,
    rq_st_m_valid,
    rq_st_m_addr,
    rq_st_m_bytes,
    rq_st_m_ptr,
    rq_st_m_lb,
    rq_drn_sr_pending,
    rq_drn_sr_bound,
    rq_lsu_dc_refill_valid,
    rq_lsu_dc_refill_line,
    rq_lsu_dc_inv_valid,
    rq_lsu_dc_inv_line,
    rq_lq_viol_valid,
    rq_lq_viol_rob_id,
    rq_lq_viol_st,
    rq_lq_viol_ld,
    rq_lq_evt_retry,
    rq_lq_evt_fence_hold
);

  `include "rq_lsu_defs.vh"

  parameter LQ_ENTRIES = 32;
  parameter SQ_ENTRIES = 32;
  parameter PADDR_W = 40;
  parameter ROB_ID_W = 7;

  localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam LINE_W = PADDR_W - RQ_LSU_LINE_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam TAG_W = RQ_LSU_TAG_W;
  localparam BYTES = RQ_LSU_DW_BYTES;
  localparam STATE_W = 2;

  localparam [MASK_W-1:0] MASK_ONE = 1;
  localparam integer FREE_AFTER_BUNDLE = LQ_ENTRIES - SLOTS;
  localparam [LQ_PTR_W-1:0] ALLOC_LIMIT = FREE_AFTER_BUNDLE[LQ_PTR_W-1:0];

  // entry states
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_PIPE = 2'd1;
  localparam [STATE_W-1:0] ST_WAIT = 2'd2;
  localparam [STATE_W-1:0] ST_DONE = 2'd3;

  input wire clk;
  input wire rst_n;

  // branch and flush
  input wire rq_lsu_br_valid;
  input wire rq_lsu_br_mispredict;
  input wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input wire rq_lsu_flush;

  // allocation and commit
  input wire [SLOTS-1:0] rq_lsu_alloc_valid;
  input wire [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input wire [SLOTS*ROB_ID_W-1:0] rq_lsu_alloc_rob_id;
  input wire [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  input wire [SLOTS*LQ_PTR_W-1:0] rq_slot_lq_ptr;
  input wire [SLOTS*SQ_PTR_W-1:0] rq_slot_sq_ptr;
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_loads;
  input wire [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  output wire [LQ_PTR_W-1:0] rq_lq_tail;
  output wire [LQ_PTR_W-1:0] rq_lq_head;
  output wire rq_lq_alloc_ok;

  // retry and entry read in A
  output wire rq_lq_slot_free;
  output wire rq_lq_retry_valid;
  output wire [LQ_IDX_W-1:0] rq_lq_retry_idx;
  input wire [LQ_IDX_W-1:0] rq_ld_a_idx;
  input wire rq_lsu_ld_valid;
  input wire [TAG_W-1:0] rq_lsu_ld_tag;
  input wire rq_lsu_ld_signed;
  output wire [ROB_ID_W-1:0] rq_lq_a_rob_id;
  output wire [SQ_PTR_W-1:0] rq_lq_a_sb;
  output wire [PADDR_W-1:0] rq_lq_a_addr;
  output reg [RQ_LSU_SIZE_W-1:0] rq_lq_a_size;
  output wire rq_lq_a_signed;
  output wire [TAG_W-1:0] rq_lq_a_tag;
  output wire [MASK_W-1:0] rq_lq_a_mask;

  // load pipe M and W
  input wire rq_ld_m_valid;
  input wire [LQ_IDX_W-1:0] rq_ld_m_idx;
  input wire [PADDR_W-1:0] rq_ld_m_addr;
  input wire [BYTES-1:0] rq_ld_m_bytes;
  input wire rq_ld_m_fwd_valid;
  input wire [SQ_PTR_W-1:0] rq_ld_m_fwd_ptr;
  input wire rq_ld_w_valid;
  input wire [LQ_IDX_W-1:0] rq_ld_w_idx;
  input wire rq_ld_w_cancel;
  input wire rq_ld_w_done;
  input wire [RQ_LSU_WAIT_W-1:0] rq_ld_w_reason;
  input wire [SQ_PTR_W-1:0] rq_ld_w_wait_ptr;

  // store pipe M
  input wire rq_st_m_valid;
  input wire [DW_ADDR_W-1:0] rq_st_m_addr;
  input wire [BYTES-1:0] rq_st_m_bytes;
  input wire [SQ_PTR_W-1:0] rq_st_m_ptr;
  input wire [LQ_PTR_W-1:0] rq_st_m_lb;

  // fences
  input wire rq_drn_sr_pending;
  input wire [LQ_PTR_W-1:0] rq_drn_sr_bound;

  // cache line events
  input wire rq_lsu_dc_refill_valid;
  input wire [LINE_W-1:0] rq_lsu_dc_refill_line;
  input wire rq_lsu_dc_inv_valid;
  input wire [LINE_W-1:0] rq_lsu_dc_inv_line;

  // violation report and events
  output wire rq_lq_viol_valid;
  output reg [ROB_ID_W-1:0] rq_lq_viol_rob_id;
  output wire rq_lq_viol_st;
  output wire rq_lq_viol_ld;
  output wire rq_lq_evt_retry;
  output wire rq_lq_evt_fence_hold;

  integer slot;
  integer entry;
  integer found;

  // oldest set bit in ring order from the head
  // Entries at or above the head index are older than those below it, so the
  // lowest set bit of the upper part wins and the lower part is the fallback.
  // Both lowest-bit finds are prefix trees and run side by side.
  function [LQ_ENTRIES-1:0] oldest;
    input [LQ_ENTRIES-1:0] request;
    input [LQ_ENTRIES-1:0] upper;
    reg [LQ_ENTRIES-1:0] high;
    reg [LQ_ENTRIES-1:0] high_below;
    reg [LQ_ENTRIES-1:0] all_below;
    integer shift;
    begin
      high = request & upper;
      high_below = high << 1;
      all_below = request << 1;
      for (shift = 1; shift < LQ_ENTRIES; shift = shift * 2) begin
        high_below = high_below | (high_below << shift);
        all_below  = all_below | (all_below << shift);
      end
      oldest = (|high) ? (high & ~high_below) : (request & ~all_below);
    end
  endfunction

  function [LQ_IDX_W-1:0] encode;
    input [LQ_ENTRIES-1:0] hot;
    integer bit_index;
    begin
      encode = {LQ_IDX_W{1'b0}};
      for (bit_index = 0; bit_index < LQ_ENTRIES; bit_index = bit_index + 1) begin
        encode = encode | (bit_index[LQ_IDX_W-1:0] & {LQ_IDX_W{hot[bit_index]}});
      end
    end
  endfunction

  // queue state
  reg [LQ_PTR_W-1:0] rq_lq_head_q;
  reg [LQ_PTR_W-1:0] rq_lq_tail_q;
  reg rq_lq_alloc_ok_q;
  reg rq_lq_started_q;
  reg [1:0] rq_lq_resv_q;

  // entry control
  reg [LQ_ENTRIES-1:0] rq_lq_valid_q;
  reg [LQ_ENTRIES*STATE_W-1:0] rq_lq_state_q;
  reg [LQ_ENTRIES*RQ_LSU_WAIT_W-1:0] rq_lq_reason_q;
  reg [LQ_ENTRIES-1:0] rq_lq_refilled_q;
  reg [LQ_ENTRIES-1:0] rq_lq_searched_q;
  reg [LQ_ENTRIES-1:0] rq_lq_observed_q;
  reg [LQ_ENTRIES-1:0] rq_lq_fwd_valid_q;

  // entry payload
  reg [LQ_ENTRIES*SQ_PTR_W-1:0] rq_lq_wait_ptr_q;
  reg [LQ_ENTRIES*SQ_PTR_W-1:0] rq_lq_fwd_ptr_q;
  reg [LQ_ENTRIES*ROB_ID_W-1:0] rq_lq_rob_id_q;
  reg [LQ_ENTRIES*MASK_W-1:0] rq_lq_mask_q;
  reg [LQ_ENTRIES*SQ_PTR_W-1:0] rq_lq_sb_q;
  reg [LQ_ENTRIES*PADDR_W-1:0] rq_lq_addr_q;
  reg [LQ_ENTRIES*BYTES-1:0] rq_lq_bytes_q;
  reg [LQ_ENTRIES*TAG_W-1:0] rq_lq_tag_q;
  reg [LQ_ENTRIES-1:0] rq_lq_signed_q;

  // report
  reg rq_lq_viol_valid_q;
  reg [LQ_ENTRIES-1:0] rq_lq_viol_st_hot_q;
  reg [LQ_ENTRIES-1:0] rq_lq_viol_ld_hot_q;

  // clear and kill vectors
  wire [MASK_W-1:0] rq_lq_tag_hot = MASK_ONE << rq_lsu_br_tag;
  wire [MASK_W-1:0] rq_lq_clear_vec = {MASK_W{rq_lsu_br_valid}} & rq_lq_tag_hot;
  wire [MASK_W-1:0] rq_lq_kill_vec = {MASK_W{rq_lsu_br_valid & rq_lsu_br_mispredict}} &
      rq_lq_tag_hot;

  // ring position of every entry
  // An entry's pointer carries the head's wrap bit at or above the head index
  // and the inverse below it. Against any pointer x within one queue length,
  // the entry is at or after x when its index compares the same way as its
  // wrap bit does, so no subtract sits in front of the 32 compares.
  wire [LQ_IDX_W-1:0] rq_lq_head_idx = rq_lq_head_q[LQ_IDX_W-1:0];
  wire rq_lq_head_wrap = rq_lq_head_q[LQ_IDX_W];
  reg [LQ_ENTRIES-1:0] rq_lq_upper;
  reg [LQ_ENTRIES-1:0] rq_lq_wrap;

  always @(*) begin
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      rq_lq_upper[entry] = entry[LQ_IDX_W-1:0] >= rq_lq_head_idx;
      rq_lq_wrap[entry]  = rq_lq_upper[entry] ? rq_lq_head_wrap : ~rq_lq_head_wrap;
    end
  end

  // allocation slots
  // A load slot takes its entry at its pointer from the slot positions,
  // unless a flush or a mispredict of one of its branches drops it.
  reg [SLOTS-1:0] rq_lq_slot_take;
  reg [LQ_PTR_W-1:0] rq_lq_alloc_count;

  always @(*) begin
    rq_lq_alloc_count = {LQ_PTR_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_lq_slot_take[slot] = rq_lsu_alloc_valid[slot] &
          (rq_lsu_alloc_kind[slot*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_LOAD) &
          ~rq_lsu_flush & ~(|(rq_lsu_alloc_mask[slot*MASK_W+:MASK_W] & rq_lq_kill_vec));
      rq_lq_alloc_count = rq_lq_alloc_count + {{(LQ_PTR_W - 1) {1'b0}}, rq_lq_slot_take[slot]};
    end
  end

  // entry writes from allocation
  reg [LQ_ENTRIES-1:0] rq_lq_alloc_write;
  reg [LQ_ENTRIES*ROB_ID_W-1:0] rq_lq_alloc_rob_id;
  reg [LQ_ENTRIES*MASK_W-1:0] rq_lq_alloc_mask;
  reg [LQ_ENTRIES*SQ_PTR_W-1:0] rq_lq_alloc_sb;

  always @(*) begin
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      rq_lq_alloc_write[entry] = 1'b0;
      rq_lq_alloc_rob_id[entry*ROB_ID_W+:ROB_ID_W] = {ROB_ID_W{1'b0}};
      rq_lq_alloc_mask[entry*MASK_W+:MASK_W] = {MASK_W{1'b0}};
      rq_lq_alloc_sb[entry*SQ_PTR_W+:SQ_PTR_W] = {SQ_PTR_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (rq_lq_slot_take[slot] &&
            rq_slot_lq_ptr[slot*LQ_PTR_W+:LQ_IDX_W] == entry[LQ_IDX_W-1:0]) begin
          rq_lq_alloc_write[entry] = 1'b1;
          rq_lq_alloc_rob_id[entry*ROB_ID_W+:ROB_ID_W] =
              rq_lsu_alloc_rob_id[slot*ROB_ID_W+:ROB_ID_W];
          rq_lq_alloc_mask[entry*MASK_W+:MASK_W] = rq_lsu_alloc_mask[slot*MASK_W+:MASK_W];
          rq_lq_alloc_sb[entry*SQ_PTR_W+:SQ_PTR_W] = rq_slot_sq_ptr[slot*SQ_PTR_W+:SQ_PTR_W];
        end
      end
    end
  end

  // commit and kill
  wire [LQ_PTR_W-1:0] rq_lq_head_next = rq_lq_head_q +
      {{(LQ_PTR_W - RQ_LSU_CMT_W) {1'b0}}, rq_lsu_cmt_loads};
  reg [LQ_ENTRIES-1:0] rq_lq_commit;
  reg [LQ_ENTRIES-1:0] rq_lq_killed;

  always @(*) begin
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      rq_lq_commit[entry] = (entry[LQ_IDX_W-1:0] >= rq_lq_head_next[LQ_IDX_W-1:0]) ^
          (rq_lq_wrap[entry] == rq_lq_head_next[LQ_IDX_W]);
      rq_lq_killed[entry] = rq_lq_valid_q[entry] &
          (|(rq_lq_mask_q[entry*MASK_W+:MASK_W] & rq_lq_kill_vec));
    end
  end

  // Killed entries are the youngest, so the tail goes back to the oldest of
  // them, the one whose neighbour below is not killed or which is the head.
  // The core sends no allocation that survives such a cycle.
  reg [LQ_ENTRIES-1:0] rq_lq_kill_hot;

  always @(*) begin
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      rq_lq_kill_hot[entry] = rq_lq_killed[entry] &
          (~rq_lq_killed[(entry+LQ_ENTRIES-1)%LQ_ENTRIES] |
           (entry[LQ_IDX_W-1:0] == rq_lq_head_idx));
    end
  end

  wire rq_lq_any_killed = |rq_lq_killed;
  wire [LQ_IDX_W-1:0] rq_lq_kill_idx = encode(rq_lq_kill_hot);
  wire rq_lq_kill_wrap = rq_lq_head_wrap ^ (|(rq_lq_kill_hot & ~rq_lq_upper));
  wire [LQ_PTR_W-1:0] rq_lq_tail_next = rq_lsu_flush ? rq_lq_head_next :
      rq_lq_any_killed ? {rq_lq_kill_wrap, rq_lq_kill_idx} : rq_lq_tail_q + rq_lq_alloc_count;

  // allocation ready
  // After a kill the survivors run from the new head without a gap, so four
  // entries are free exactly when the entry four places before the new head
  // does not survive. That avoids counting the killed entries.
  wire [LQ_IDX_W-1:0] rq_lq_fourth_free = rq_lq_head_next[LQ_IDX_W-1:0] + ALLOC_LIMIT[LQ_IDX_W-1:0];
  wire [LQ_PTR_W-1:0] rq_lq_used_next = rq_lq_tail_q + rq_lq_alloc_count - rq_lq_head_next;
  wire rq_lq_ok_after_kill = ~rq_lq_valid_q[rq_lq_fourth_free] | rq_lq_killed[rq_lq_fourth_free] |
      rq_lq_commit[rq_lq_fourth_free];
  wire rq_lq_alloc_ok_next = rq_lsu_flush | (rq_lq_any_killed ? rq_lq_ok_after_kill :
      (rq_lq_used_next <= ALLOC_LIMIT));

  // cache line compares
  reg [LQ_ENTRIES-1:0] rq_lq_refill_hit;
  reg [LQ_ENTRIES-1:0] rq_lq_inv_hit;

  always @(*) begin
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      rq_lq_refill_hit[entry] = rq_lsu_dc_refill_valid &
          (rq_lq_addr_q[entry*PADDR_W+RQ_LSU_LINE_OFF_W+:LINE_W] == rq_lsu_dc_refill_line);
      rq_lq_inv_hit[entry] = rq_lsu_dc_inv_valid &
          (rq_lq_addr_q[entry*PADDR_W+RQ_LSU_LINE_OFF_W+:LINE_W] == rq_lsu_dc_inv_line);
    end
  end

  wire rq_lq_m_inv_hit = rq_lsu_dc_inv_valid &
      (rq_ld_m_addr[PADDR_W-1:RQ_LSU_LINE_OFF_W] == rq_lsu_dc_inv_line);

  // readiness to retry
  // Store and fence waits are level compares of registered pointers, so a
  // store written or a fence cleared while the load was still in M or W is
  // seen as soon as the load waits. A waited store is pending while the drain
  // pointer has not passed it, which is the sign of their difference, because
  // both lie within one queue length of the load's store boundary.
  reg [LQ_ENTRIES-1:0] rq_lq_ready;
  reg [LQ_ENTRIES-1:0] rq_lq_fence_wait;
  reg [SQ_PTR_W-1:0] rq_lq_store_gap;
  reg rq_lq_held;

  always @(*) begin
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      rq_lq_store_gap = rq_lq_wait_ptr_q[entry*SQ_PTR_W+:SQ_PTR_W] - rq_sq_drain_ptr;
      rq_lq_held = rq_drn_sr_pending &
          ((entry[LQ_IDX_W-1:0] >= rq_drn_sr_bound[LQ_IDX_W-1:0]) ~^
           (rq_lq_wrap[entry] == rq_drn_sr_bound[LQ_IDX_W]));
      rq_lq_fence_wait[entry] = rq_lq_valid_q[entry] &
          (rq_lq_state_q[entry*STATE_W+:STATE_W] == ST_WAIT) &
          (rq_lq_reason_q[entry*RQ_LSU_WAIT_W+:RQ_LSU_WAIT_W] == RQ_LSU_WAIT_FENCE) & rq_lq_held;
      case (rq_lq_reason_q[entry*RQ_LSU_WAIT_W+:RQ_LSU_WAIT_W])
        RQ_LSU_WAIT_LINE:  rq_lq_ready[entry] = rq_lq_refilled_q[entry];
        RQ_LSU_WAIT_ANY:   rq_lq_ready[entry] = 1'b1;
        RQ_LSU_WAIT_STORE: rq_lq_ready[entry] = rq_lq_store_gap[SQ_PTR_W-1];
        default:           rq_lq_ready[entry] = ~rq_lq_held;
      endcase
      rq_lq_ready[entry] = rq_lq_ready[entry] & rq_lq_valid_q[entry] &
          (rq_lq_state_q[entry*STATE_W+:STATE_W] == ST_WAIT);
    end
  end

  // slot reservation and retry pick
  // Low slot free in N reserves the A slot of N+2, and the oldest load ready
  // in N+2 takes it. A load ready in N may therefore enter in N+2 behind an
  // older one that became ready since, and it keeps its own slot free low.
  wire rq_lq_any_ready = |rq_lq_ready;
  wire [LQ_ENTRIES-1:0] rq_lq_pick_hot = oldest(rq_lq_ready, rq_lq_upper);

  assign rq_lq_slot_free = rq_lq_started_q & ~rq_lq_any_ready;
  assign rq_lq_retry_valid = rq_lq_resv_q[0] & rq_lq_any_ready;
  assign rq_lq_retry_idx = encode(rq_lq_pick_hot);
  assign rq_lq_evt_retry = rq_lq_retry_valid;
  assign rq_lq_evt_fence_hold = |rq_lq_fence_wait;

  // read port A
  assign rq_lq_a_rob_id = rq_lq_rob_id_q[rq_ld_a_idx*ROB_ID_W+:ROB_ID_W];
  assign rq_lq_a_sb = rq_lq_sb_q[rq_ld_a_idx*SQ_PTR_W+:SQ_PTR_W];
  assign rq_lq_a_addr = rq_lq_addr_q[rq_ld_a_idx*PADDR_W+:PADDR_W];
  assign rq_lq_a_signed = rq_lq_signed_q[rq_ld_a_idx];
  assign rq_lq_a_tag = rq_lq_tag_q[rq_ld_a_idx*TAG_W+:TAG_W];
  assign rq_lq_a_mask = rq_lq_mask_q[rq_ld_a_idx*MASK_W+:MASK_W];

  // The size is not stored. A retried pass is naturally aligned, so its byte
  // mask gives it back. Every entry decodes its own, which keeps the decode
  // off the path from the retry pick through the read to the M registers.
  reg [LQ_ENTRIES*RQ_LSU_SIZE_W-1:0] rq_lq_size;
  reg [BYTES-1:0] rq_lq_entry_bytes;

  always @(*) begin
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      rq_lq_entry_bytes = rq_lq_bytes_q[entry*BYTES+:BYTES];
      if (&rq_lq_entry_bytes) rq_lq_size[entry*RQ_LSU_SIZE_W+:RQ_LSU_SIZE_W] = RQ_LSU_SIZE_D;
      else if ((rq_lq_entry_bytes == 8'h0f) || (rq_lq_entry_bytes == 8'hf0))
        rq_lq_size[entry*RQ_LSU_SIZE_W+:RQ_LSU_SIZE_W] = RQ_LSU_SIZE_W4;
      else if ((rq_lq_entry_bytes == 8'h03) || (rq_lq_entry_bytes == 8'h0c) ||
               (rq_lq_entry_bytes == 8'h30) || (rq_lq_entry_bytes == 8'hc0))
        rq_lq_size[entry*RQ_LSU_SIZE_W+:RQ_LSU_SIZE_W] = RQ_LSU_SIZE_H;
      else rq_lq_size[entry*RQ_LSU_SIZE_W+:RQ_LSU_SIZE_W] = RQ_LSU_SIZE_B;
    end
    rq_lq_a_size = rq_lq_size[rq_ld_a_idx*RQ_LSU_SIZE_W+:RQ_LSU_SIZE_W];
  end

  // new load's destination and sign
  // They are written in A of every first pass, since only the issue port
  // carries them. A load that a flush or mispredict drops in A may write an
  // entry that is being allocated again, but that entry's own first pass comes
  // later and writes it over.
  wire rq_lq_a_new = rq_lsu_ld_valid & ~rq_lq_retry_valid;

  // store's search
  // Candidates are loads from the store's load boundary on that have searched
  // and share a byte with it. A load that forwarded from this store or a
  // younger one read the newer value. Both stores lie in the queue length
  // below the load's store boundary, so the same wrap-bit compare orders them
  // even after the forwarding store has drained.
  wire rq_lq_m_wrap = (rq_ld_m_idx >= rq_lq_head_idx) ? rq_lq_head_wrap : ~rq_lq_head_wrap;
  reg [LQ_ENTRIES-1:0] rq_lq_w_cancel_hot;
  reg [LQ_ENTRIES-1:0] rq_lq_st_cand;
  reg [LQ_ENTRIES-1:0] rq_lq_ld_cand;
  reg rq_lq_src_newer;
  reg rq_lq_st_dw_hit;
  reg rq_lq_ld_dw_hit;

  always @(*) begin
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      rq_lq_w_cancel_hot[entry] = rq_ld_w_valid & rq_ld_w_cancel &
          (rq_ld_w_idx == entry[LQ_IDX_W-1:0]);

      rq_lq_src_newer = rq_lq_fwd_valid_q[entry] &
          ((rq_lq_fwd_ptr_q[entry*SQ_PTR_W+:SQ_IDX_W] >= rq_st_m_ptr[SQ_IDX_W-1:0]) ~^
           (rq_lq_fwd_ptr_q[entry*SQ_PTR_W+SQ_IDX_W] == rq_st_m_ptr[SQ_IDX_W]));
      rq_lq_st_dw_hit = rq_lq_addr_q[entry*PADDR_W+RQ_LSU_DW_OFF_W+:DW_ADDR_W] == rq_st_m_addr;
      rq_lq_st_cand[entry] = rq_st_m_valid & rq_lq_valid_q[entry] & rq_lq_searched_q[entry] &
          ((entry[LQ_IDX_W-1:0] >= rq_st_m_lb[LQ_IDX_W-1:0]) ~^
           (rq_lq_wrap[entry] == rq_st_m_lb[LQ_IDX_W])) & rq_lq_st_dw_hit &
          (|(rq_lq_bytes_q[entry*BYTES+:BYTES] & rq_st_m_bytes)) & ~rq_lq_src_newer &
          ~rq_lq_w_cancel_hot[entry];

      // load's search of younger observed loads
      rq_lq_ld_dw_hit = rq_lq_addr_q[entry*PADDR_W+RQ_LSU_DW_OFF_W+:DW_ADDR_W] ==
          rq_ld_m_addr[PADDR_W-1:RQ_LSU_DW_OFF_W];
      rq_lq_ld_cand[entry] = rq_ld_m_valid & rq_lq_valid_q[entry] & rq_lq_searched_q[entry] &
          rq_lq_observed_q[entry] &
          ((entry[LQ_IDX_W-1:0] > rq_ld_m_idx) ~^ (rq_lq_wrap[entry] == rq_lq_m_wrap)) &
          rq_lq_ld_dw_hit & (|(rq_lq_bytes_q[entry*BYTES+:BYTES] & rq_ld_m_bytes)) &
          ~rq_lq_w_cancel_hot[entry];
    end
  end

  // older of the two finds
  // Each search's own oldest lies in the union, so the oldest of the union is
  // the older of the two, and a load both found counts for the store. Kills
  // stay out of the pick to keep the branch inputs off it. Killed loads are
  // the youngest, so when the pick is killed every find is, and the report is
  // dropped.
  wire [LQ_ENTRIES-1:0] rq_lq_found = rq_lq_st_cand | rq_lq_ld_cand;
  wire [LQ_ENTRIES-1:0] rq_lq_found_hot = oldest(rq_lq_found, rq_lq_upper);
  wire rq_lq_found_live = ~rq_lsu_flush & (|(rq_lq_found & ~rq_lq_killed));

  // entry next state
  reg [LQ_ENTRIES-1:0] rq_lq_valid_next;
  reg [LQ_ENTRIES*STATE_W-1:0] rq_lq_state_next;
  reg [LQ_ENTRIES*RQ_LSU_WAIT_W-1:0] rq_lq_reason_next;
  reg [LQ_ENTRIES-1:0] rq_lq_refilled_next;
  reg [LQ_ENTRIES-1:0] rq_lq_searched_next;
  reg [LQ_ENTRIES-1:0] rq_lq_observed_next;
  reg [LQ_ENTRIES-1:0] rq_lq_fwd_valid_next;
  reg [LQ_ENTRIES*MASK_W-1:0] rq_lq_mask_next;
  reg rq_lq_m_write;
  reg rq_lq_w_write;
  reg rq_lq_pick_write;

  always @(*) begin
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      rq_lq_m_write = rq_ld_m_valid & (rq_ld_m_idx == entry[LQ_IDX_W-1:0]);
      rq_lq_w_write = rq_ld_w_valid & (rq_ld_w_idx == entry[LQ_IDX_W-1:0]);
      rq_lq_pick_write = rq_lq_retry_valid & rq_lq_pick_hot[entry];

      rq_lq_valid_next[entry] = ~rq_lsu_flush & (rq_lq_alloc_write[entry] |
          (rq_lq_valid_q[entry] & ~rq_lq_commit[entry] & ~rq_lq_killed[entry]));

      rq_lq_state_next[entry*STATE_W+:STATE_W] = rq_lq_state_q[entry*STATE_W+:STATE_W];
      rq_lq_reason_next[entry*RQ_LSU_WAIT_W+:RQ_LSU_WAIT_W] =
          rq_lq_reason_q[entry*RQ_LSU_WAIT_W+:RQ_LSU_WAIT_W];
      rq_lq_refilled_next[entry] = rq_lq_refilled_q[entry] | rq_lq_refill_hit[entry];
      rq_lq_searched_next[entry] = rq_lq_searched_q[entry];
      rq_lq_observed_next[entry] = rq_lq_observed_q[entry] |
          (rq_lq_searched_q[entry] & rq_lq_inv_hit[entry]);
      rq_lq_fwd_valid_next[entry] = rq_lq_fwd_valid_q[entry];

      if (rq_lq_alloc_write[entry]) begin
        rq_lq_state_next[entry*STATE_W+:STATE_W] = ST_IDLE;
        rq_lq_searched_next[entry] = 1'b0;
        rq_lq_observed_next[entry] = 1'b0;
        rq_lq_fwd_valid_next[entry] = 1'b0;
      end else if (rq_lq_w_write && rq_ld_w_done) begin
        rq_lq_state_next[entry*STATE_W+:STATE_W] = ST_DONE;
      end else if (rq_lq_w_write && rq_ld_w_cancel) begin
        rq_lq_state_next[entry*STATE_W+:STATE_W] = ST_WAIT;
        rq_lq_reason_next[entry*RQ_LSU_WAIT_W+:RQ_LSU_WAIT_W] = rq_ld_w_reason;
        rq_lq_refilled_next[entry] = rq_lq_refill_hit[entry];
        rq_lq_searched_next[entry] = 1'b0;
        rq_lq_observed_next[entry] = 1'b0;
      end else if (rq_lq_m_write) begin
        rq_lq_state_next[entry*STATE_W+:STATE_W] = ST_PIPE;
        rq_lq_searched_next[entry] = 1'b1;
        rq_lq_observed_next[entry] = rq_lq_m_inv_hit;
        rq_lq_fwd_valid_next[entry] = rq_ld_m_fwd_valid;
      end else if (rq_lq_pick_write) begin
        rq_lq_state_next[entry*STATE_W+:STATE_W] = ST_PIPE;
      end

      rq_lq_mask_next[entry*MASK_W+:MASK_W] = (rq_lq_alloc_write[entry] ?
          rq_lq_alloc_mask[entry*MASK_W+:MASK_W] : rq_lq_mask_q[entry*MASK_W+:MASK_W]) &
          ~rq_lq_clear_vec;
    end
  end

  // control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_lq_head_q        <= {LQ_PTR_W{1'b0}};
      rq_lq_tail_q        <= {LQ_PTR_W{1'b0}};
      rq_lq_alloc_ok_q    <= 1'b0;
      rq_lq_started_q     <= 1'b0;
      rq_lq_resv_q        <= 2'b11;
      rq_lq_valid_q       <= {LQ_ENTRIES{1'b0}};
      rq_lq_state_q       <= {LQ_ENTRIES * STATE_W{1'b0}};
      rq_lq_reason_q      <= {LQ_ENTRIES * RQ_LSU_WAIT_W{1'b0}};
      rq_lq_refilled_q    <= {LQ_ENTRIES{1'b0}};
      rq_lq_searched_q    <= {LQ_ENTRIES{1'b0}};
      rq_lq_observed_q    <= {LQ_ENTRIES{1'b0}};
      rq_lq_fwd_valid_q   <= {LQ_ENTRIES{1'b0}};
      rq_lq_mask_q        <= {LQ_ENTRIES * MASK_W{1'b0}};
      rq_lq_viol_valid_q  <= 1'b0;
      rq_lq_viol_st_hot_q <= {LQ_ENTRIES{1'b0}};
      rq_lq_viol_ld_hot_q <= {LQ_ENTRIES{1'b0}};
    end else begin
      rq_lq_head_q        <= rq_lq_head_next;
      rq_lq_tail_q        <= rq_lq_tail_next;
      rq_lq_alloc_ok_q    <= rq_lq_alloc_ok_next;
      rq_lq_started_q     <= 1'b1;
      rq_lq_resv_q        <= {~rq_lq_slot_free, rq_lq_resv_q[1]};
      rq_lq_valid_q       <= rq_lq_valid_next;
      rq_lq_state_q       <= rq_lq_state_next;
      rq_lq_reason_q      <= rq_lq_reason_next;
      rq_lq_refilled_q    <= rq_lq_refilled_next;
      rq_lq_searched_q    <= rq_lq_searched_next;
      rq_lq_observed_q    <= rq_lq_observed_next;
      rq_lq_fwd_valid_q   <= rq_lq_fwd_valid_next;
      rq_lq_mask_q        <= rq_lq_mask_next;
      rq_lq_viol_valid_q  <= rq_lq_found_live;
      rq_lq_viol_st_hot_q <= rq_lq_found_hot & rq_lq_st_cand;
      rq_lq_viol_ld_hot_q <= rq_lq_found_hot & ~rq_lq_st_cand;
    end
  end

  // payload registers
  always @(posedge clk) begin
    for (entry = 0; entry < LQ_ENTRIES; entry = entry + 1) begin
      if (rq_lq_alloc_write[entry]) begin
        rq_lq_rob_id_q[entry*ROB_ID_W+:ROB_ID_W] <= rq_lq_alloc_rob_id[entry*ROB_ID_W+:ROB_ID_W];
        rq_lq_sb_q[entry*SQ_PTR_W+:SQ_PTR_W] <= rq_lq_alloc_sb[entry*SQ_PTR_W+:SQ_PTR_W];
      end
      if (rq_lq_a_new && (rq_ld_a_idx == entry[LQ_IDX_W-1:0])) begin
        rq_lq_tag_q[entry*TAG_W+:TAG_W] <= rq_lsu_ld_tag;
        rq_lq_signed_q[entry] <= rq_lsu_ld_signed;
      end
      if (rq_ld_m_valid && (rq_ld_m_idx == entry[LQ_IDX_W-1:0])) begin
        rq_lq_addr_q[entry*PADDR_W+:PADDR_W] <= rq_ld_m_addr;
        rq_lq_bytes_q[entry*BYTES+:BYTES] <= rq_ld_m_bytes;
        rq_lq_fwd_ptr_q[entry*SQ_PTR_W+:SQ_PTR_W] <= rq_ld_m_fwd_ptr;
      end
      if (rq_ld_w_valid && rq_ld_w_cancel && (rq_ld_w_idx == entry[LQ_IDX_W-1:0])) begin
        rq_lq_wait_ptr_q[entry*SQ_PTR_W+:SQ_PTR_W] <= rq_ld_w_wait_ptr;
      end
    end
  end

  // report of the previous cycle's oldest find
  wire [LQ_ENTRIES-1:0] rq_lq_viol_hot = rq_lq_viol_st_hot_q | rq_lq_viol_ld_hot_q;

  always @(*) begin
    rq_lq_viol_rob_id = {ROB_ID_W{1'b0}};
    for (found = 0; found < LQ_ENTRIES; found = found + 1) begin
      rq_lq_viol_rob_id = rq_lq_viol_rob_id |
          (rq_lq_rob_id_q[found*ROB_ID_W+:ROB_ID_W] & {ROB_ID_W{rq_lq_viol_hot[found]}});
    end
  end

  assign rq_lq_viol_valid = rq_lq_viol_valid_q;
  assign rq_lq_viol_st = rq_lq_viol_valid_q & (|rq_lq_viol_st_hot_q);
  assign rq_lq_viol_ld = rq_lq_viol_valid_q & (|rq_lq_viol_ld_hot_q);

  assign rq_lq_tail = rq_lq_tail_q;
  assign rq_lq_head = rq_lq_head_q;
  assign rq_lq_alloc_ok = rq_lq_alloc_ok_q;

endmodule
