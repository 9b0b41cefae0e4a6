// Store drain and fence queue.
// Committed stores go to the cache from the store-queue head, one a cycle, and
// the cache's acceptance frees the entry. Fences wait in a ring in program
// order and clear from its head, one a cycle, once the older loads have
// committed and the older stores have been written as their predecessor bits
// ask. The oldest pending fence with the successor-read bit gives the load
// queue the bound from which loads are held.
module rq_lsu_drain (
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
    rq_slot_lq_ptr,
    rq_slot_sq_ptr,
    rq_slot_fence_rank,
    rq_lsu_cmt_loads,
    rq_lq_head,
    rq_sq_drain_ptr,
    rq_sq_head_valid,
    rq_sq_head_addr,
    rq_sq_head_bytes,
    rq_sq_head_data,
    rq_drn_accept,
    rq_drn_alloc_ok,
    rq_drn_sr_pending,
    rq_drn_sr_bound,
    rq_lsu_fn_cmp_valid,
    rq_lsu_fn_cmp_rob_id,
    rq_lsu_fn_cmp_cause,
    rq_lsu_dc_st_valid,
    rq_lsu_dc_st_ready,
    rq_lsu_dc_st_addr,
    rq_lsu_dc_st_mask,
    rq_lsu_dc_st_data
);

  `include "rq_lsu_defs.vh"

  parameter LQ_ENTRIES = 32;
  parameter SQ_ENTRIES = 32;
  parameter FENCES = 8;
  parameter PADDR_W = 40;
  parameter ROB_ID_W = 7;

  localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam FQ_IDX_W = $clog2(FENCES);
  localparam FQ_PTR_W = FQ_IDX_W + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam XLEN = RQ_LSU_XLEN;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam BYTES = RQ_LSU_DW_BYTES;

  localparam [MASK_W-1:0] MASK_ONE = 1;
  localparam integer FREE_AFTER_BUNDLE = FENCES - SLOTS;
  localparam [FQ_PTR_W-1:0] ALLOC_LIMIT = FREE_AFTER_BUNDLE[FQ_PTR_W-1:0];

  input wire clk;
  input wire rst_n;

  // branch and flush
  input wire rq_lsu_br_valid;
  input wire rq_lsu_br_mispredict;
  input wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input wire rq_lsu_flush;

  // allocation
  input wire [SLOTS-1:0] rq_lsu_alloc_valid;
  input wire [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  // Younger stores are written only after they commit, so the successor-write
  // bit needs nothing here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SLOTS*RQ_LSU_FENCE_W-1:0] rq_lsu_alloc_fence;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [SLOTS*ROB_ID_W-1:0] rq_lsu_alloc_rob_id;
  input wire [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  input wire [SLOTS*LQ_PTR_W-1:0] rq_slot_lq_ptr;
  input wire [SLOTS*SQ_PTR_W-1:0] rq_slot_sq_ptr;
  input wire [SLOTS*FQ_PTR_W-1:0] rq_slot_fence_rank;

  // queue pointers
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_loads;
  input wire [LQ_PTR_W-1:0] rq_lq_head;
  input wire [SQ_PTR_W-1:0] rq_sq_drain_ptr;

  // store-queue head
  input wire rq_sq_head_valid;
  input wire [DW_ADDR_W-1:0] rq_sq_head_addr;
  input wire [BYTES-1:0] rq_sq_head_bytes;
  input wire [XLEN-1:0] rq_sq_head_data;
  output wire rq_drn_accept;

  // fence state to the queues
  output wire rq_drn_alloc_ok;
  output wire rq_drn_sr_pending;
  output wire [LQ_PTR_W-1:0] rq_drn_sr_bound;

  // fence completion
  output wire rq_lsu_fn_cmp_valid;
  output wire [ROB_ID_W-1:0] rq_lsu_fn_cmp_rob_id;
  output wire [RQ_LSU_CAUSE_W-1:0] rq_lsu_fn_cmp_cause;

  // cache store write
  output wire rq_lsu_dc_st_valid;
  input wire rq_lsu_dc_st_ready;
  output wire [DW_ADDR_W-1:0] rq_lsu_dc_st_addr;
  output wire [BYTES-1:0] rq_lsu_dc_st_mask;
  output wire [XLEN-1:0] rq_lsu_dc_st_data;

  integer slot;
  integer entry;

  // store drain
  // The write is driven from the store-queue head, which the queue reads from
  // its own registers with its registered drain pointer. A second register
  // here would cost a bubble after every acceptance, because the next head is
  // visible only once the drain pointer has moved.
  assign rq_lsu_dc_st_valid = rq_sq_head_valid;
  assign rq_lsu_dc_st_addr = rq_sq_head_addr;
  assign rq_lsu_dc_st_mask = rq_sq_head_bytes;
  assign rq_lsu_dc_st_data = rq_sq_head_data;
  assign rq_drn_accept = rq_sq_head_valid & rq_lsu_dc_st_ready;

  // fence queue
  reg [FENCES-1:0] rq_drn_fq_valid_q;
  reg [FENCES-1:0] rq_drn_fq_pr_q;
  reg [FENCES-1:0] rq_drn_fq_pw_q;
  reg [FENCES-1:0] rq_drn_fq_sr_q;
  reg [FENCES*ROB_ID_W-1:0] rq_drn_fq_rob_id_q;
  reg [FENCES*MASK_W-1:0] rq_drn_fq_mask_q;
  reg [FENCES*LQ_PTR_W-1:0] rq_drn_fq_lq_bound_q;
  reg [FENCES*SQ_PTR_W-1:0] rq_drn_fq_sq_bound_q;
  reg [FQ_PTR_W-1:0] rq_drn_fq_head_q;
  reg [FQ_PTR_W-1:0] rq_drn_fq_tail_q;
  reg rq_drn_cmp_valid_q;
  reg [FQ_IDX_W-1:0] rq_drn_cmp_idx_q;

  // outputs
  reg rq_drn_alloc_ok_q;
  reg rq_drn_sr_pending_q;
  reg [LQ_PTR_W-1:0] rq_drn_sr_bound_q;

  // clear and kill vectors
  wire [MASK_W-1:0] rq_drn_tag_hot = MASK_ONE << rq_lsu_br_tag;
  wire [MASK_W-1:0] rq_drn_clear_vec = {MASK_W{rq_lsu_br_valid}} & rq_drn_tag_hot;
  wire [MASK_W-1:0] rq_drn_kill_vec = {MASK_W{rq_lsu_br_valid & rq_lsu_br_mispredict}} &
      rq_drn_tag_hot;

  // allocation slots
  // A fence slot takes the entry at the fence tail plus its rank, unless a
  // flush or a mispredict of one of its branches drops it. Dropped slots are
  // the youngest of the bundle, so the ranks of the others are unchanged.
  reg [SLOTS-1:0] rq_drn_slot_take;
  reg [FQ_PTR_W-1:0] rq_drn_alloc_count;

  always @(*) begin
    rq_drn_alloc_count = {FQ_PTR_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_drn_slot_take[slot] = rq_lsu_alloc_valid[slot] &
          (rq_lsu_alloc_kind[slot*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_FENCE) &
          ~rq_lsu_flush & ~(|(rq_lsu_alloc_mask[slot*MASK_W+:MASK_W] & rq_drn_kill_vec));
      rq_drn_alloc_count = rq_drn_alloc_count + {{(FQ_PTR_W - 1) {1'b0}}, rq_drn_slot_take[slot]};
    end
  end

  // entry writes
  // Each entry compares the slot ranks with its own distance from the
  // registered tail, rather than each slot's pointer with the entry index, so
  // that no add stands between the branch kill and the write enables.
  reg [FENCES-1:0] rq_drn_fq_write;
  reg [FQ_IDX_W-1:0] rq_drn_entry_dist;
  reg [FENCES-1:0] rq_drn_wr_pr;
  reg [FENCES-1:0] rq_drn_wr_pw;
  reg [FENCES-1:0] rq_drn_wr_sr;
  reg [FENCES*ROB_ID_W-1:0] rq_drn_wr_rob_id;
  reg [FENCES*MASK_W-1:0] rq_drn_wr_mask;
  reg [FENCES*LQ_PTR_W-1:0] rq_drn_wr_lq_bound;
  reg [FENCES*SQ_PTR_W-1:0] rq_drn_wr_sq_bound;

  always @(*) begin
    for (entry = 0; entry < FENCES; entry = entry + 1) begin
      rq_drn_entry_dist = entry[FQ_IDX_W-1:0] - rq_drn_fq_tail_q[FQ_IDX_W-1:0];
      rq_drn_fq_write[entry] = 1'b0;
      rq_drn_wr_pr[entry] = 1'b0;
      rq_drn_wr_pw[entry] = 1'b0;
      rq_drn_wr_sr[entry] = 1'b0;
      rq_drn_wr_rob_id[entry*ROB_ID_W+:ROB_ID_W] = {ROB_ID_W{1'b0}};
      rq_drn_wr_mask[entry*MASK_W+:MASK_W] = {MASK_W{1'b0}};
      rq_drn_wr_lq_bound[entry*LQ_PTR_W+:LQ_PTR_W] = {LQ_PTR_W{1'b0}};
      rq_drn_wr_sq_bound[entry*SQ_PTR_W+:SQ_PTR_W] = {SQ_PTR_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (rq_drn_slot_take[slot] &&
            rq_slot_fence_rank[slot*FQ_PTR_W+:FQ_IDX_W] == rq_drn_entry_dist) begin
          rq_drn_fq_write[entry] = 1'b1;
          rq_drn_wr_pr[entry] = rq_lsu_alloc_fence[slot*RQ_LSU_FENCE_W+RQ_LSU_FENCE_PR];
          rq_drn_wr_pw[entry] = rq_lsu_alloc_fence[slot*RQ_LSU_FENCE_W+RQ_LSU_FENCE_PW];
          rq_drn_wr_sr[entry] = rq_lsu_alloc_fence[slot*RQ_LSU_FENCE_W+RQ_LSU_FENCE_SR];
          rq_drn_wr_rob_id[entry*ROB_ID_W+:ROB_ID_W] = rq_lsu_alloc_rob_id[slot*ROB_ID_W+:ROB_ID_W];
          rq_drn_wr_mask[entry*MASK_W+:MASK_W] = rq_lsu_alloc_mask[slot*MASK_W+:MASK_W];
          rq_drn_wr_lq_bound[entry*LQ_PTR_W+:LQ_PTR_W] = rq_slot_lq_ptr[slot*LQ_PTR_W+:LQ_PTR_W];
          rq_drn_wr_sq_bound[entry*SQ_PTR_W+:SQ_PTR_W] = rq_slot_sq_ptr[slot*SQ_PTR_W+:SQ_PTR_W];
        end
      end
    end
  end

  // head clear
  // Only the head may clear, so fences leave in program order and a free
  // entry never opens in the middle of the ring. The head counts the commits
  // and the drain of this cycle. A cleared fence moves the head on at once,
  // but it keeps its entry one more cycle, while its completion goes out.
  wire [FQ_IDX_W-1:0] rq_drn_head_idx = rq_drn_fq_head_q[FQ_IDX_W-1:0];
  wire [LQ_PTR_W-1:0] rq_drn_head_lq_bound = rq_drn_fq_lq_bound_q[rq_drn_head_idx*LQ_PTR_W+:LQ_PTR_W];
  wire [SQ_PTR_W-1:0] rq_drn_head_sq_bound = rq_drn_fq_sq_bound_q[rq_drn_head_idx*SQ_PTR_W+:SQ_PTR_W];
  wire [MASK_W-1:0] rq_drn_head_mask = rq_drn_fq_mask_q[rq_drn_head_idx*MASK_W+:MASK_W];
  wire [LQ_PTR_W-1:0] rq_drn_lq_head_now = rq_lq_head + {{(LQ_PTR_W - RQ_LSU_CMT_W) {1'b0}}, rq_lsu_cmt_loads};
  wire [SQ_PTR_W-1:0] rq_drn_drain_now = rq_sq_drain_ptr + {{(SQ_PTR_W - 1) {1'b0}}, rq_drn_accept};
  wire rq_drn_reads_done = ~rq_drn_fq_pr_q[rq_drn_head_idx] | (rq_drn_lq_head_now == rq_drn_head_lq_bound);
  wire rq_drn_writes_done = ~rq_drn_fq_pw_q[rq_drn_head_idx] |
      (rq_drn_drain_now == rq_drn_head_sq_bound);
  wire rq_drn_head_done = rq_drn_fq_valid_q[rq_drn_head_idx] & rq_drn_reads_done &
      rq_drn_writes_done;
  wire rq_drn_clear = rq_drn_head_done & ~rq_lsu_flush & ~(|(rq_drn_head_mask & rq_drn_kill_vec));

  // mispredict kill
  wire [FENCES-1:0] rq_drn_cmp_hot = {FENCES{rq_drn_cmp_valid_q}} &
      ({{(FENCES - 1) {1'b0}}, 1'b1} << rq_drn_cmp_idx_q);
  reg [FENCES-1:0] rq_drn_fq_hit;
  reg [FENCES-1:0] rq_drn_fq_kill;
  reg [FQ_PTR_W-1:0] rq_drn_kill_count;

  always @(*) begin
    rq_drn_kill_count = {FQ_PTR_W{1'b0}};
    for (entry = 0; entry < FENCES; entry = entry + 1) begin
      rq_drn_fq_hit[entry] = |(rq_drn_fq_mask_q[entry*MASK_W+:MASK_W] & rq_drn_kill_vec);
      rq_drn_fq_kill[entry] = rq_drn_fq_valid_q[entry] & ~rq_drn_cmp_hot[entry] &
          rq_drn_fq_hit[entry];
      rq_drn_kill_count = rq_drn_kill_count + {{(FQ_PTR_W - 1) {1'b0}}, rq_drn_fq_kill[entry]};
    end
  end

  // next state
  reg [FENCES-1:0] rq_drn_fq_valid_next;
  reg [FENCES*MASK_W-1:0] rq_drn_fq_mask_next;
  reg [FENCES-1:0] rq_drn_fq_sr_next;
  reg [FENCES*LQ_PTR_W-1:0] rq_drn_fq_lq_bound_next;

  always @(*) begin
    for (entry = 0; entry < FENCES; entry = entry + 1) begin
      rq_drn_fq_valid_next[entry] = ~rq_lsu_flush & (rq_drn_fq_write[entry] |
          (rq_drn_fq_valid_q[entry] & ~rq_drn_fq_kill[entry] & ~rq_drn_cmp_hot[entry]));
      if (rq_drn_fq_write[entry]) begin
        rq_drn_fq_mask_next[entry*MASK_W+:MASK_W] = rq_drn_wr_mask[entry*MASK_W+:MASK_W] &
            ~rq_drn_clear_vec;
        rq_drn_fq_sr_next[entry] = rq_drn_wr_sr[entry];
        rq_drn_fq_lq_bound_next[entry*LQ_PTR_W+:LQ_PTR_W] =
            rq_drn_wr_lq_bound[entry*LQ_PTR_W+:LQ_PTR_W];
      end else begin
        rq_drn_fq_mask_next[entry*MASK_W+:MASK_W] = rq_drn_fq_mask_q[entry*MASK_W+:MASK_W] &
            ~rq_drn_clear_vec;
        rq_drn_fq_sr_next[entry] = rq_drn_fq_sr_q[entry];
        rq_drn_fq_lq_bound_next[entry*LQ_PTR_W+:LQ_PTR_W] =
            rq_drn_fq_lq_bound_q[entry*LQ_PTR_W+:LQ_PTR_W];
      end
    end
  end

  wire [FQ_PTR_W-1:0] rq_drn_fq_head_next = rq_drn_fq_head_q + {{(FQ_PTR_W - 1) {1'b0}}, rq_drn_clear};
  wire [FQ_PTR_W-1:0] rq_drn_fq_tail_next = rq_lsu_flush ? rq_drn_fq_head_q :
      rq_drn_fq_tail_q + rq_drn_alloc_count - rq_drn_kill_count;
  wire [FQ_PTR_W-1:0] rq_drn_fq_used_next = rq_drn_fq_tail_next - rq_drn_fq_head_next +
      {{(FQ_PTR_W - 1) {1'b0}}, rq_drn_clear};

  // oldest successor-read fence
  // The search runs on the registered queue, so the kill and the clear of this
  // cycle only choose among the head, the oldest such fence behind it and the
  // bundle's first. This relies on the queue's order. Entries are allocated
  // into free entries at the tail and killed from the tail, so a surviving
  // fence stays ahead of every new one, and a killed fence takes every younger
  // entry with it.
  function [FENCES-1:0] oldest;
    input [FENCES-1:0] set;
    input [FQ_IDX_W-1:0] start;
    reg [FENCES-1:0] upper;
    reg [FENCES-1:0] search;
    reg found;
    integer index;
    begin
      for (index = 0; index < FENCES; index = index + 1) begin
        upper[index] = set[index] & (index[FQ_IDX_W-1:0] >= start);
      end
      search = (|upper) ? upper : set;
      found  = 1'b0;
      for (index = 0; index < FENCES; index = index + 1) begin
        oldest[index] = search[index] & ~found;
        found = found | search[index];
      end
    end
  endfunction

  wire [FENCES-1:0] rq_drn_head_hot = {{(FENCES - 1) {1'b0}}, 1'b1} << rq_drn_head_idx;
  wire [FENCES-1:0] rq_drn_sr_now = rq_drn_fq_valid_q & rq_drn_fq_sr_q & ~rq_drn_cmp_hot;
  wire [FENCES-1:0] rq_drn_sr_behind = oldest(rq_drn_sr_now & ~rq_drn_head_hot, rq_drn_head_idx);
  wire rq_drn_sr_at_head = |(rq_drn_sr_now & rq_drn_head_hot);
  wire rq_drn_sr_any_behind = |rq_drn_sr_behind;

  reg [LQ_PTR_W-1:0] rq_drn_behind_bound;

  always @(*) begin
    rq_drn_behind_bound = {LQ_PTR_W{1'b0}};
    for (entry = 0; entry < FENCES; entry = entry + 1) begin
      rq_drn_behind_bound = rq_drn_behind_bound |
          (rq_drn_fq_lq_bound_q[entry*LQ_PTR_W+:LQ_PTR_W] & {LQ_PTR_W{rq_drn_sr_behind[entry]}});
    end
  end

  // first successor-read fence of the bundle
  reg rq_drn_new_sr;
  reg [LQ_PTR_W-1:0] rq_drn_new_sr_bound;

  always @(*) begin
    rq_drn_new_sr = 1'b0;
    rq_drn_new_sr_bound = {LQ_PTR_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (!rq_drn_new_sr && rq_drn_slot_take[slot] &&
          rq_lsu_alloc_fence[slot*RQ_LSU_FENCE_W+RQ_LSU_FENCE_SR]) begin
        rq_drn_new_sr = 1'b1;
        rq_drn_new_sr_bound = rq_slot_lq_ptr[slot*LQ_PTR_W+:LQ_PTR_W];
      end
    end
  end

  // choice after this cycle's events
  wire rq_drn_head_stays = rq_drn_sr_at_head & ~rq_lsu_flush & ~rq_drn_clear &
      ~(|(rq_drn_head_hot & rq_drn_fq_hit));
  wire rq_drn_behind_stays = rq_drn_sr_any_behind & ~rq_lsu_flush &
      (~rq_drn_sr_at_head | rq_drn_clear) & ~(|(rq_drn_sr_behind & rq_drn_fq_hit));
  wire rq_drn_sr_pending_next = rq_drn_head_stays | rq_drn_behind_stays | rq_drn_new_sr;
  wire [LQ_PTR_W-1:0] rq_drn_sr_bound_next = rq_drn_head_stays ? rq_drn_head_lq_bound
                                          : rq_drn_behind_stays ? rq_drn_behind_bound
                                          : rq_drn_new_sr_bound;

  // registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_drn_fq_valid_q    <= {FENCES{1'b0}};
      rq_drn_fq_pr_q       <= {FENCES{1'b0}};
      rq_drn_fq_pw_q       <= {FENCES{1'b0}};
      rq_drn_fq_sr_q       <= {FENCES{1'b0}};
      rq_drn_fq_rob_id_q   <= {FENCES * ROB_ID_W{1'b0}};
      rq_drn_fq_mask_q     <= {FENCES * MASK_W{1'b0}};
      rq_drn_fq_lq_bound_q <= {FENCES * LQ_PTR_W{1'b0}};
      rq_drn_fq_sq_bound_q <= {FENCES * SQ_PTR_W{1'b0}};
      rq_drn_fq_head_q     <= {FQ_PTR_W{1'b0}};
      rq_drn_fq_tail_q     <= {FQ_PTR_W{1'b0}};
      rq_drn_cmp_valid_q   <= 1'b0;
      rq_drn_cmp_idx_q     <= {FQ_IDX_W{1'b0}};
      rq_drn_alloc_ok_q    <= 1'b0;
      rq_drn_sr_pending_q  <= 1'b0;
      rq_drn_sr_bound_q    <= {LQ_PTR_W{1'b0}};
    end else begin
      rq_drn_fq_valid_q    <= rq_drn_fq_valid_next;
      rq_drn_fq_mask_q     <= rq_drn_fq_mask_next;
      rq_drn_fq_sr_q       <= rq_drn_fq_sr_next;
      rq_drn_fq_lq_bound_q <= rq_drn_fq_lq_bound_next;
      for (entry = 0; entry < FENCES; entry = entry + 1) begin
        if (rq_drn_fq_write[entry]) begin
          rq_drn_fq_pr_q[entry] <= rq_drn_wr_pr[entry];
          rq_drn_fq_pw_q[entry] <= rq_drn_wr_pw[entry];
          rq_drn_fq_rob_id_q[entry*ROB_ID_W+:ROB_ID_W] <=
              rq_drn_wr_rob_id[entry*ROB_ID_W+:ROB_ID_W];
          rq_drn_fq_sq_bound_q[entry*SQ_PTR_W+:SQ_PTR_W] <=
              rq_drn_wr_sq_bound[entry*SQ_PTR_W+:SQ_PTR_W];
        end
      end
      rq_drn_fq_head_q    <= rq_drn_fq_head_next;
      rq_drn_fq_tail_q    <= rq_drn_fq_tail_next;
      rq_drn_cmp_valid_q  <= rq_drn_clear;
      rq_drn_cmp_idx_q    <= rq_drn_head_idx;
      rq_drn_alloc_ok_q   <= rq_drn_fq_used_next <= ALLOC_LIMIT;
      rq_drn_sr_pending_q <= rq_drn_sr_pending_next;
      rq_drn_sr_bound_q   <= rq_drn_sr_bound_next;
    end
  end

  assign rq_drn_alloc_ok = rq_drn_alloc_ok_q;
  assign rq_drn_sr_pending = rq_drn_sr_pending_q;
  assign rq_drn_sr_bound = rq_drn_sr_bound_q;
  assign rq_lsu_fn_cmp_valid = rq_drn_cmp_valid_q;
  assign rq_lsu_fn_cmp_rob_id = rq_drn_fq_rob_id_q[rq_drn_cmp_idx_q*ROB_ID_W+:ROB_ID_W];
  assign rq_lsu_fn_cmp_cause = RQ_LSU_CAUSE_NONE;

endmodule
