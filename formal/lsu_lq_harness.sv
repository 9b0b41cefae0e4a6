// Load queue and allocation slots with free inputs under the unit contract
module lsu_lq_harness #(
    parameter LQ_ENTRIES = 8,
    parameter SQ_ENTRIES = 4,
    parameter FENCES = 4,
    parameter PADDR_W = 7,
    parameter ROB_ID_W = 3,
    parameter TAG_BITS = 1
) (
    input wire clk,
    input wire [3:0] rq_lsu_alloc_valid,
    input wire [4*2-1:0] rq_lsu_alloc_kind,
    input wire [4*ROB_ID_W-1:0] rq_lsu_alloc_rob_id,
    input wire [4*(1<<TAG_BITS)-1:0] alloc_tags,
    input wire [2:0] rq_lsu_cmt_loads,
    input wire rq_lsu_br_valid,
    input wire rq_lsu_br_mispredict,
    input wire [TAG_BITS-1:0] br_tag,
    input wire rq_lsu_flush,
    input wire rq_lsu_ld_valid,
    input wire rq_lsu_ld_kill,
    input wire [$clog2(LQ_ENTRIES)-1:0] rq_lsu_ld_lq_idx,
    input wire [6:0] rq_lsu_ld_tag,
    input wire rq_lsu_ld_signed,
    input wire m_fault,
    input wire m_drop,
    input wire w_drop,
    input wire w_cancel,
    input wire [PADDR_W-1:0] rq_ld_m_addr,
    input wire [1:0] m_size,
    input wire rq_ld_m_fwd_valid,
    input wire [$clog2(SQ_ENTRIES):0] rq_ld_m_fwd_ptr,
    input wire [1:0] rq_ld_w_reason,
    input wire [$clog2(SQ_ENTRIES):0] rq_ld_w_wait_ptr,
    input wire rq_st_m_valid,
    input wire [PADDR_W-4:0] rq_st_m_addr,
    input wire [2:0] st_offset,
    input wire [1:0] st_size,
    input wire [$clog2(SQ_ENTRIES):0] rq_st_m_ptr,
    input wire [$clog2(LQ_ENTRIES):0] rq_st_m_lb,
    input wire [$clog2(SQ_ENTRIES):0] rq_sq_tail,
    input wire drain_step,
    input wire rq_drn_sr_pending,
    input wire [$clog2(LQ_ENTRIES):0] rq_drn_sr_bound,
    input wire rq_lsu_dc_refill_valid,
    input wire [PADDR_W-7:0] rq_lsu_dc_refill_line,
    input wire rq_lsu_dc_inv_valid,
    input wire [PADDR_W-7:0] rq_lsu_dc_inv_line
);

  `include "rq_lsu_defs.vh"

  localparam N = LQ_ENTRIES;
  localparam IDX_W = $clog2(N);
  localparam PTR_W = IDX_W + 1;
  localparam SQ_PTR_W = $clog2(SQ_ENTRIES) + 1;
  localparam FQ_PTR_W = $clog2(FENCES) + 1;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam MASK_W = RQ_LSU_NUM_CKPT;

  localparam TAGS = 1 << TAG_BITS;

  integer e;
  integer i;

  // Only the lowest branch tags are used, which is enough for nested kills
  // and keeps the other mask bits constant.
  reg [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  always @*
    for (i = 0; i < SLOTS; i = i + 1)
      rq_lsu_alloc_mask[i*MASK_W+:MASK_W] = {{(MASK_W - TAGS) {1'b0}}, alloc_tags[i*TAGS+:TAGS]};
  wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag = {{(RQ_LSU_CKPT_W - TAG_BITS) {1'b0}}, br_tag};

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // queue ports
  wire [PTR_W-1:0] rq_lq_tail;
  wire [PTR_W-1:0] rq_lq_head;
  wire rq_lq_alloc_ok;
  wire rq_lq_slot_free;
  wire rq_lq_retry_valid;
  wire [IDX_W-1:0] rq_lq_retry_idx;
  wire [ROB_ID_W-1:0] rq_lq_a_rob_id;
  wire [SQ_PTR_W-1:0] rq_lq_a_sb;
  wire [PADDR_W-1:0] rq_lq_a_addr;
  wire [1:0] rq_lq_a_size;
  wire rq_lq_a_signed;
  wire [6:0] rq_lq_a_tag;
  wire [MASK_W-1:0] rq_lq_a_mask;
  wire rq_lq_viol_valid;
  wire [ROB_ID_W-1:0] rq_lq_viol_rob_id;
  wire rq_lq_viol_st;
  wire rq_lq_viol_ld;
  wire rq_lq_evt_retry;
  wire rq_lq_evt_fence_hold;

  wire [SLOTS*PTR_W-1:0] rq_slot_lq_ptr;
  wire [SLOTS*SQ_PTR_W-1:0] rq_slot_sq_ptr;
  wire [SLOTS*FQ_PTR_W-1:0] rq_slot_fence_rank;
  wire [SLOTS*IDX_W-1:0] rq_lsu_alloc_lq_idx;
  wire [SLOTS*$clog2(SQ_ENTRIES)-1:0] rq_lsu_alloc_sq_idx;

  // the other queues are taken to be ready, so the load queue alone decides
  wire [SLOTS-1:0] alloc_valid = rq_lsu_alloc_valid & {SLOTS{rq_lq_alloc_ok}};

  // reference state
  wire [PTR_W-1:0] head_q;
  wire [PTR_W-1:0] tail_q;
  wire [N*MASK_W-1:0] mask_q;
  wire [N-1:0] live;
  wire [N-1:0] kill;
  wire [SLOTS-1:0] slot_take;
  wire [PTR_W-1:0] head_next;
  wire [PTR_W-1:0] tail_next;
  wire ready_next;
  wire [N*ROB_ID_W-1:0] rob_q;
  wire [N-1:0] searched_q;
  wire [N-1:0] observed_q;
  wire [N-1:0] fwd_valid_q;
  wire [N*SQ_PTR_W-1:0] fwd_ptr_q;
  wire found_valid;
  wire [ROB_ID_W-1:0] found_rob_id;
  wire found_st;

  // The store queue is not built here. Its drain pointer moves by at most one
  // a cycle, as the cache takes at most one store write a cycle.
  reg [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) rq_sq_drain_ptr <= {SQ_PTR_W{1'b0}};
    else rq_sq_drain_ptr <= rq_sq_drain_ptr + {{(SQ_PTR_W - 1) {1'b0}}, drain_step};

  // load pipe: the op in A is a retry or the new load, as rq_lsu_ld picks it
  wire [IDX_W-1:0] rq_ld_a_idx = rq_lq_retry_valid ? rq_lq_retry_idx : rq_lsu_ld_lq_idx;

  reg slot_free_1;
  reg slot_free_2;
  reg [N-1:0] sent_q;
  reg [N-1:0] done_q;
  reg [N-1:0] complete_q;
  reg [N-1:0] wait_q;
  reg [N-1:0] kill_1;
  reg m_live_q;
  reg [IDX_W-1:0] m_idx_q;
  reg w_live_q;
  reg [IDX_W-1:0] w_idx_q;
  reg w_fault_q;

  wire new_live = rq_lsu_ld_valid && live[rq_lsu_ld_lq_idx] && !sent_q[rq_lsu_ld_lq_idx];
  wire a_take = rq_lq_retry_valid ? live[rq_lq_retry_idx] && !kill[rq_lq_retry_idx] :
      new_live && !rq_lsu_ld_kill && !kill[rq_lsu_ld_lq_idx];

  // M and W may drop an op whose entry is killed in the same cycle
  wire rq_ld_m_valid = m_live_q && !m_fault && !(kill[m_idx_q] && m_drop);
  wire [IDX_W-1:0] rq_ld_m_idx = m_idx_q;
  wire rq_ld_w_valid = w_live_q && !(kill[w_idx_q] && w_drop);
  wire [IDX_W-1:0] rq_ld_w_idx = w_idx_q;
  wire rq_ld_w_cancel = rq_ld_w_valid && w_cancel && !w_fault_q;
  wire rq_ld_w_done = rq_ld_w_valid && !rq_ld_w_cancel;

  // byte masks of naturally aligned accesses
  wire [2:0] m_offset = rq_ld_m_addr[2:0];
  wire [7:0] rq_ld_m_bytes = ((8'd1 << (8'd1 << m_size)) - 8'd1) << m_offset;
  wire [7:0] rq_st_m_bytes = ((8'd1 << (8'd1 << st_size)) - 8'd1) << st_offset;
  wire m_aligned = (m_offset & ((3'd1 << m_size) - 3'd1)) == 3'd0;
  wire st_aligned = (st_offset & ((3'd1 << st_size) - 3'd1)) == 3'd0;

  // entries given to A, completed, and taken by this cycle's allocation
  reg [N-1:0] sent_set;
  reg [N-1:0] done_set;
  reg [N-1:0] complete_set;
  reg [N-1:0] wait_set;
  reg [N-1:0] retried;
  reg [N-1:0] taken;
  reg [IDX_W-1:0] slot_entry;
  always @* begin
    sent_set = {N{1'b0}};
    done_set = {N{1'b0}};
    complete_set = {N{1'b0}};
    wait_set = {N{1'b0}};
    retried = {N{1'b0}};
    taken = {N{1'b0}};
    if (new_live && !rq_lsu_ld_kill && !rq_lq_retry_valid) sent_set[rq_lsu_ld_lq_idx] = 1'b1;
    if (rq_lq_retry_valid) retried[rq_lq_retry_idx] = 1'b1;
    if (rq_ld_w_done && !w_fault_q) done_set[w_idx_q] = 1'b1;
    if (rq_ld_w_done) complete_set[w_idx_q] = 1'b1;
    if (rq_ld_w_cancel) wait_set[w_idx_q] = 1'b1;
    slot_entry = tail_q[IDX_W-1:0];
    for (i = 0; i < SLOTS; i = i + 1)
      if (alloc_valid[i] && rq_lsu_alloc_kind[i*2+:2] == RQ_LSU_KIND_LOAD) begin
        if (slot_take[i]) taken[slot_entry] = 1'b1;
        slot_entry = slot_entry + 1'b1;
      end
  end

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      slot_free_1 <= 1'b0;
      slot_free_2 <= 1'b0;
      sent_q <= {N{1'b0}};
      done_q <= {N{1'b0}};
      complete_q <= {N{1'b0}};
      wait_q <= {N{1'b0}};
      kill_1 <= {N{1'b0}};
      m_live_q <= 1'b0;
      m_idx_q <= {IDX_W{1'b0}};
      w_live_q <= 1'b0;
      w_idx_q <= {IDX_W{1'b0}};
      w_fault_q <= 1'b0;
    end else begin
      slot_free_1 <= rq_lq_slot_free;
      slot_free_2 <= slot_free_1;
      kill_1 <= kill;
      sent_q <= (sent_q | sent_set) & ~taken;
      done_q <= (done_q | done_set) & ~taken;
      complete_q <= (complete_q | complete_set) & ~taken;
      wait_q <= ((wait_q & ~retried) | wait_set) & ~taken;
      m_live_q <= a_take;
      m_idx_q <= rq_ld_a_idx;
      w_live_q <= m_live_q && !kill[m_idx_q];
      w_idx_q <= m_idx_q;
      w_fault_q <= m_fault;
    end

  rq_lsu_slot #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .FENCES(FENCES)
  ) u_slot (
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lq_tail(rq_lq_tail),
      .rq_sq_tail(rq_sq_tail),
      .rq_slot_lq_ptr(rq_slot_lq_ptr),
      .rq_slot_sq_ptr(rq_slot_sq_ptr),
      .rq_slot_fence_rank(rq_slot_fence_rank),
      .rq_lsu_alloc_lq_idx(rq_lsu_alloc_lq_idx),
      .rq_lsu_alloc_sq_idx(rq_lsu_alloc_sq_idx)
  );

  rq_lsu_lq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .PADDR_W(PADDR_W),
      .ROB_ID_W(ROB_ID_W)
  ) u_lq (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_br_valid(rq_lsu_br_valid),
      .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
      .rq_lsu_br_tag(rq_lsu_br_tag),
      .rq_lsu_flush(rq_lsu_flush),
      .rq_lsu_alloc_valid(alloc_valid),
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lsu_alloc_rob_id(rq_lsu_alloc_rob_id),
      .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
      .rq_slot_lq_ptr(rq_slot_lq_ptr),
      .rq_slot_sq_ptr(rq_slot_sq_ptr),
      .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
      .rq_lsu_ld_valid(rq_lsu_ld_valid),
      .rq_lsu_ld_tag(rq_lsu_ld_tag),
      .rq_lsu_ld_signed(rq_lsu_ld_signed),
      .rq_sq_drain_ptr(rq_sq_drain_ptr),
      .rq_lq_tail(rq_lq_tail),
      .rq_lq_head(rq_lq_head),
      .rq_lq_alloc_ok(rq_lq_alloc_ok),
      .rq_lq_slot_free(rq_lq_slot_free),
      .rq_lq_retry_valid(rq_lq_retry_valid),
      .rq_lq_retry_idx(rq_lq_retry_idx),
      .rq_ld_a_idx(rq_ld_a_idx),
      .rq_lq_a_rob_id(rq_lq_a_rob_id),
      .rq_lq_a_sb(rq_lq_a_sb),
      .rq_lq_a_addr(rq_lq_a_addr),
      .rq_lq_a_size(rq_lq_a_size),
      .rq_lq_a_signed(rq_lq_a_signed),
      .rq_lq_a_tag(rq_lq_a_tag),
      .rq_lq_a_mask(rq_lq_a_mask),
      .rq_ld_m_valid(rq_ld_m_valid),
      .rq_ld_m_idx(rq_ld_m_idx),
      .rq_ld_m_addr(rq_ld_m_addr),
      .rq_ld_m_bytes(rq_ld_m_bytes),
      .rq_ld_m_fwd_valid(rq_ld_m_fwd_valid),
      .rq_ld_m_fwd_ptr(rq_ld_m_fwd_ptr),
      .rq_ld_w_valid(rq_ld_w_valid),
      .rq_ld_w_idx(rq_ld_w_idx),
      .rq_ld_w_cancel(rq_ld_w_cancel),
      .rq_ld_w_done(rq_ld_w_done),
      .rq_ld_w_reason(rq_ld_w_reason),
      .rq_ld_w_wait_ptr(rq_ld_w_wait_ptr),
      .rq_st_m_valid(rq_st_m_valid),
      .rq_st_m_addr(rq_st_m_addr),
      .rq_st_m_bytes(rq_st_m_bytes),
      .rq_st_m_ptr(rq_st_m_ptr),
      .rq_st_m_lb(rq_st_m_lb),
      .rq_drn_sr_pending(rq_drn_sr_pending),
      .rq_drn_sr_bound(rq_drn_sr_bound),
      .rq_lsu_dc_refill_valid(rq_lsu_dc_refill_valid),
      .rq_lsu_dc_refill_line(rq_lsu_dc_refill_line),
      .rq_lsu_dc_inv_valid(rq_lsu_dc_inv_valid),
      .rq_lsu_dc_inv_line(rq_lsu_dc_inv_line),
      .rq_lq_viol_valid(rq_lq_viol_valid),
      .rq_lq_viol_rob_id(rq_lq_viol_rob_id),
      .rq_lq_viol_st(rq_lq_viol_st),
      .rq_lq_viol_ld(rq_lq_viol_ld),
      .rq_lq_evt_retry(rq_lq_evt_retry),
      .rq_lq_evt_fence_hold(rq_lq_evt_fence_hold)
  );

  rq_lsu_lq_valid_chk #(
      .LQ_ENTRIES(LQ_ENTRIES)
  ) valid_chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_br_valid(rq_lsu_br_valid),
      .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
      .rq_lsu_br_tag(rq_lsu_br_tag),
      .rq_lsu_flush(rq_lsu_flush),
      .rq_lsu_alloc_valid(alloc_valid),
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
      .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
      .rq_lq_head(rq_lq_head),
      .rq_lq_tail(rq_lq_tail),
      .rq_lq_alloc_ok(rq_lq_alloc_ok),
      .rq_lq_valid(u_lq.rq_lq_valid_q),
      .rq_lq_started(u_lq.rq_lq_started_q),
      .rq_lq_mask(u_lq.rq_lq_mask_q),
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

  rq_lsu_lq_viol_chk #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .PADDR_W(PADDR_W),
      .ROB_ID_W(ROB_ID_W)
  ) viol_chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_alloc_valid(alloc_valid),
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
      .rq_lq_rob_id(u_lq.rq_lq_rob_id_q),
      .rq_lq_searched(u_lq.rq_lq_searched_q),
      .rq_lq_observed(u_lq.rq_lq_observed_q),
      .rq_lq_addr(u_lq.rq_lq_addr_q),
      .rq_lq_bytes(u_lq.rq_lq_bytes_q),
      .rq_lq_fwd_valid(u_lq.rq_lq_fwd_valid_q),
      .rq_lq_fwd_ptr(u_lq.rq_lq_fwd_ptr_q),
      .rob_q(rob_q),
      .searched_q(searched_q),
      .observed_q(observed_q),
      .fwd_valid_q(fwd_valid_q),
      .fwd_ptr_q(fwd_ptr_q),
      .found_valid(found_valid),
      .found_rob_id(found_rob_id),
      .found_st(found_st)
  );

  // contract checks on this cycle's inputs
  wire resolve = rq_lsu_br_valid && !rq_lsu_br_mispredict;
  wire [MASK_W-1:0] clear = resolve ? {{(MASK_W - 1) {1'b0}}, 1'b1} << rq_lsu_br_tag : {MASK_W{1'b0}};
  wire [PTR_W-1:0] count = tail_q - head_q;
  wire [PTR_W-1:0] committed = {{(PTR_W - 3) {1'b0}}, rq_lsu_cmt_loads};
  wire [IDX_W-1:0] youngest = tail_q[IDX_W-1:0] - 1'b1;
  wire [MASK_W-1:0] youngest_mask = count == {PTR_W{1'b0}} ? {MASK_W{1'b0}} :
      mask_q[youngest*MASK_W+:MASK_W] & ~clear;

  reg alloc_ok;
  reg commit_ok;
  reg ids_ok;
  reg store_ok;
  reg [IDX_W-1:0] entry;
  reg [IDX_W-1:0] offset;
  reg [MASK_W-1:0] older_mask;
  reg [SQ_PTR_W-1:0] fwd_age;
  always @* begin
    // contiguous slots of the three kinds, masks growing in program order
    alloc_ok = rq_lsu_alloc_valid == 4'b0000 || rq_lsu_alloc_valid == 4'b0001 ||
        rq_lsu_alloc_valid == 4'b0011 || rq_lsu_alloc_valid == 4'b0111 || rq_lsu_alloc_valid == 4'b1111;
    older_mask = youngest_mask;
    for (i = 0; i < SLOTS; i = i + 1)
      if (rq_lsu_alloc_valid[i]) begin
        if (rq_lsu_alloc_kind[i*2+:2] == 2'd3) alloc_ok = 1'b0;
        if ((older_mask & ~rq_lsu_alloc_mask[i*MASK_W+:MASK_W] & ~clear) != {MASK_W{1'b0}}) alloc_ok = 1'b0;
        older_mask = rq_lsu_alloc_mask[i*MASK_W+:MASK_W];
      end

    // commits take the oldest loads, each completed without a fault in an
    // earlier cycle and with no unresolved branch left in its mask
    commit_ok = rq_lsu_cmt_loads <= 3'd4 && committed <= count;
    for (i = 0; i < SLOTS; i = i + 1)
      if (i < rq_lsu_cmt_loads) begin
        entry = head_q[IDX_W-1:0] + IDX_W'(i);
        if (!done_q[entry] || mask_q[entry*MASK_W+:MASK_W] != {MASK_W{1'b0}}) commit_ok = 1'b0;
      end

    // reorder-buffer ids of loads in flight are distinct
    ids_ok = 1'b1;
    for (i = 0; i < SLOTS; i = i + 1)
      if (alloc_valid[i] && rq_lsu_alloc_kind[i*2+:2] == RQ_LSU_KIND_LOAD) begin
        for (e = 0; e < N; e = e + 1)
          if (live[e] && rob_q[e*ROB_ID_W+:ROB_ID_W] == rq_lsu_alloc_rob_id[i*ROB_ID_W+:ROB_ID_W]) ids_ok = 1'b0;
        for (e = 0; e < i; e = e + 1)
          if (alloc_valid[e] && rq_lsu_alloc_kind[e*2+:2] == RQ_LSU_KIND_LOAD &&
              rq_lsu_alloc_rob_id[e*ROB_ID_W+:ROB_ID_W] == rq_lsu_alloc_rob_id[i*ROB_ID_W+:ROB_ID_W])
            ids_ok = 1'b0;
      end

    // A store in M is in the store queue and uncommitted, so no load younger
    // than it commits. Each store that a searched younger load forwarded
    // from shared the queue with it, so the two pointers are distinct and
    // less than SQ_ENTRIES apart.
    store_ok = st_aligned && rq_st_m_ptr - rq_sq_drain_ptr < SQ_ENTRIES &&
        rq_st_m_lb - head_q <= count && committed <= rq_st_m_lb - head_q;
    for (e = 0; e < N; e = e + 1) begin
      offset = IDX_W'(e) - head_q[IDX_W-1:0];
      fwd_age = rq_st_m_ptr - fwd_ptr_q[e*SQ_PTR_W+:SQ_PTR_W];
      if (live[e] && {1'b0, offset} >= rq_st_m_lb - head_q && searched_q[e] && fwd_valid_q[e] &&
          (fwd_age == {SQ_PTR_W{1'b0}} || fwd_age == SQ_ENTRIES))
        store_ok = 1'b0;
    end
  end

  // a new load: allocated in an earlier cycle, given once unless dropped in
  // A, and only into a slot left free two cycles before. A load killed in
  // the cycle before may still arrive once, and A drops it.
  wire ld_ok = !rq_lsu_ld_valid || (slot_free_2 && !sent_q[rq_lsu_ld_lq_idx] &&
      (live[rq_lsu_ld_lq_idx] || kill_1[rq_lsu_ld_lq_idx]));

  // load M: an aligned access, forwarding only from a store still queued
  wire m_ok = !m_live_q || m_fault || (m_aligned &&
      (!rq_ld_m_fwd_valid || rq_ld_m_fwd_ptr - rq_sq_drain_ptr < SQ_ENTRIES));

  // a pending fence's bound lies between the head and the tail
  wire fence_ok = !rq_drn_sr_pending || rq_drn_sr_bound - head_q <= count;

  // An op in M or W names a live entry that was given to A and has not
  // completed, and never the same entry in both. A completed entry was given
  // to A. These hold by construction and are stated for
  // induction.
  wire [N-1:0] idle = ~complete_q & ~wait_q;
  wire pipe_ok = (!m_live_q || (live[m_idx_q] && sent_q[m_idx_q] && idle[m_idx_q])) &&
      (!w_live_q || (live[w_idx_q] && sent_q[w_idx_q] && idle[w_idx_q])) &&
      !(m_live_q && w_live_q && m_idx_q == w_idx_q) && (live & done_q & ~complete_q) == {N{1'b0}} &&
      (live & (complete_q | wait_q) & ~sent_q) == {N{1'b0}} && (complete_q & wait_q) == {N{1'b0}};

  pipe_entries :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_ok);

  // A load that has not completed and is not in W has searched and observed
  // clear, so a new pass starts from a clean record.
  reg [N-1:0] in_w;
  always @* begin
    in_w = {N{1'b0}};
    if (w_live_q) in_w[w_idx_q] = 1'b1;
  end

  clean_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      (live & ~complete_q & ~in_w & (searched_q | observed_q)) == {N{1'b0}});

  // Proof aid for induction: the queue's own entry states agree with ours on
  // which live loads wait and which have completed.
  reg states_agree;
  reg [1:0] state;
  always @* begin
    states_agree = 1'b1;
    for (e = 0; e < N; e = e + 1) begin
      state = u_lq.rq_lq_state_q[e*2+:2];
      if (live[e] && ((state == 2'd2) != wait_q[e] || (state == 2'd3) != complete_q[e])) states_agree = 1'b0;
    end
  end

  entry_states :
  assert property (@(posedge clk) disable iff (!rst_n) states_agree);

  always @* begin
    if (rst_n) begin
      assume (alloc_ok);
      assume (commit_ok);
      assume (ids_ok);
      assume (ld_ok);
      assume (m_ok);
      assume (!rq_st_m_valid || store_ok);
      assume (fence_ok);
    end
  end

endmodule
