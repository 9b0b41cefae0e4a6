// Load queue with free inputs under the unit contract, and a load pipe,
// store queue pointers and successor-read fence state kept by the harness
module lsu_retry_harness #(
    parameter LQ_ENTRIES = 4,
    parameter SQ_ENTRIES = 4,
    parameter PADDR_W = 8,
    parameter ROB_ID_W = 1,
    parameter BUNDLE_SLOTS = 4
) (
    input wire clk,
    input wire [3:0] rq_lsu_alloc_valid,
    input wire [4*2-1:0] rq_lsu_alloc_kind,
    input wire [4*4-1:0] rq_lsu_alloc_fence,
    input wire [4*ROB_ID_W-1:0] rq_lsu_alloc_rob_id,
    input wire [3:0] alloc_branch,
    input wire others_ok,
    input wire [2:0] rq_lsu_cmt_loads,
    input wire [2:0] rq_lsu_cmt_stores,
    input wire rq_lsu_br_valid,
    input wire rq_lsu_br_mispredict,
    input wire br_tag_low,
    input wire rq_lsu_flush,
    input wire rq_lsu_ld_valid,
    input wire rq_lsu_ld_kill,
    input wire [$clog2(LQ_ENTRIES)-1:0] rq_lsu_ld_lq_idx,
    input wire load_fault,
    input wire [PADDR_W-1:0] rq_ld_m_addr,
    input wire [7:0] rq_ld_m_bytes,
    input wire rq_ld_m_fwd_valid,
    input wire [$clog2(SQ_ENTRIES):0] rq_ld_m_fwd_ptr,
    input wire pass_done,
    input wire [1:0] rq_ld_w_reason_free,
    input wire [$clog2(SQ_ENTRIES):0] rq_ld_w_wait_ptr,
    input wire store_taken,
    input wire sr_fall,
    input wire sr_move,
    input wire [$clog2(LQ_ENTRIES):0] sr_move_bound,
    input wire sr_move_branch,
    input wire rq_lsu_dc_refill_valid,
    input wire [PADDR_W-7:0] rq_lsu_dc_refill_line
);

  `include "rq_lsu_defs.vh"

  localparam N = LQ_ENTRIES;
  localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = $clog2(SQ_ENTRIES) + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam LINE_W = PADDR_W - RQ_LSU_LINE_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam TAG_W = RQ_LSU_TAG_W;

  // harness entry states
  localparam [2:0] H_IDLE = 3'd0;
  localparam [2:0] H_ALLOC = 3'd1;
  localparam [2:0] H_PIPE = 3'd2;
  localparam [2:0] H_WAIT = 3'd3;
  localparam [2:0] H_DONE = 3'd4;

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // Only checkpoint 0 is ever set in a mask, so one branch is open at a time,
  // and resolves name checkpoint 0 or 1. No op carries checkpoint 1, so its
  // resolves stand for every other tag.
  reg [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  integer s;
  always @*
    for (s = 0; s < SLOTS; s = s + 1)
      rq_lsu_alloc_mask[s*MASK_W+:MASK_W] = {{(MASK_W - 1) {1'b0}}, alloc_branch[s]};
  wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag = {{(RQ_LSU_CKPT_W - 1) {1'b0}}, br_tag_low};
  wire kill_branch = rq_lsu_br_valid && rq_lsu_br_mispredict && !br_tag_low;
  wire resolve_branch = rq_lsu_br_valid && !rq_lsu_br_mispredict && !br_tag_low;

  // The store search and invalidates only feed the violation report, and the
  // tag and sign only come back on a retry, so they are tied.
  wire rq_st_m_valid = 1'b0;
  wire [DW_ADDR_W-1:0] rq_st_m_addr = {DW_ADDR_W{1'b0}};
  wire [7:0] rq_st_m_bytes = 8'd0;
  wire [SQ_PTR_W-1:0] rq_st_m_ptr = {SQ_PTR_W{1'b0}};
  wire [LQ_PTR_W-1:0] rq_st_m_lb = {LQ_PTR_W{1'b0}};
  wire rq_lsu_dc_inv_valid = 1'b0;
  wire [LINE_W-1:0] rq_lsu_dc_inv_line = {LINE_W{1'b0}};
  wire [TAG_W-1:0] rq_lsu_ld_tag = {TAG_W{1'b0}};
  wire rq_lsu_ld_signed = 1'b0;

  // unit outputs
  wire [LQ_PTR_W-1:0] rq_lq_tail;
  wire [LQ_PTR_W-1:0] rq_lq_head;
  wire rq_lq_alloc_ok;
  wire rq_lq_slot_free;
  wire rq_lq_retry_valid;
  wire [LQ_IDX_W-1:0] rq_lq_retry_idx;
  wire [ROB_ID_W-1:0] rq_lq_a_rob_id;
  wire [SQ_PTR_W-1:0] rq_lq_a_sb;
  wire [PADDR_W-1:0] rq_lq_a_addr;
  wire [RQ_LSU_SIZE_W-1:0] rq_lq_a_size;
  wire rq_lq_a_signed;
  wire [TAG_W-1:0] rq_lq_a_tag;
  wire [MASK_W-1:0] rq_lq_a_mask;
  wire rq_lq_viol_valid;
  wire [ROB_ID_W-1:0] rq_lq_viol_rob_id;
  wire rq_lq_viol_st;
  wire rq_lq_viol_ld;
  wire rq_lq_evt_retry;
  wire rq_lq_evt_fence_hold;

  wire [SLOTS*LQ_PTR_W-1:0] rq_slot_lq_ptr;
  wire [SLOTS*SQ_PTR_W-1:0] rq_slot_sq_ptr;
  wire [SLOTS*3-1:0] rq_slot_fence_rank;
  wire [SLOTS*LQ_IDX_W-1:0] rq_lsu_alloc_lq_idx;
  wire [SLOTS*(SQ_PTR_W-1)-1:0] rq_lsu_alloc_sq_idx;

  // harness state
  reg [N*3-1:0] state;
  reg [N-1:0] branch;
  reg [N*LQ_PTR_W-1:0] entry_ptr;
  reg [N*SQ_PTR_W-1:0] entry_sb;
  reg [LQ_PTR_W-1:0] lq_head;
  reg [SQ_PTR_W-1:0] sq_tail;
  reg [SQ_PTR_W-1:0] sq_cmt;
  reg [SQ_PTR_W-1:0] sq_drain;
  reg branch_open;
  reg [SQ_PTR_W-1:0] sq_mark;
  reg rq_drn_sr_pending;
  reg [LQ_PTR_W-1:0] rq_drn_sr_bound;
  reg sr_branch;
  reg [1:0] slot_free_hist;

  // load pipe: A to M and M to W
  reg m_live;
  reg m_first;
  reg [LQ_IDX_W-1:0] m_idx;
  reg w_live;
  reg w_fault;
  reg w_held;
  reg [LQ_IDX_W-1:0] w_idx;
  reg [SQ_PTR_W-1:0] w_drain;

  reg sq_ok;
  wire alloc_ready = rq_lq_alloc_ok && sq_ok && others_ok;
  wire [SLOTS-1:0] alloc_take = rq_lsu_alloc_valid & {SLOTS{alloc_ready}};
  wire [LQ_IDX_W-1:0] rq_ld_a_idx = rq_lq_retry_valid ? rq_lq_retry_idx : rq_lsu_ld_lq_idx;

  wire rq_ld_m_valid = m_live && !(m_first && load_fault);
  wire [LQ_IDX_W-1:0] rq_ld_m_idx = m_idx;
  wire rq_ld_w_valid = w_live;
  wire [LQ_IDX_W-1:0] rq_ld_w_idx = w_idx;
  wire rq_ld_w_done = w_fault || (pass_done && !w_held);
  wire rq_ld_w_cancel = !rq_ld_w_done;
  wire [RQ_LSU_WAIT_W-1:0] rq_ld_w_reason = w_held ? RQ_LSU_WAIT_FENCE : rq_ld_w_reason_free;

  rq_lsu_slot #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .FENCES(4)
  ) u_slot (
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lq_tail(rq_lq_tail),
      .rq_sq_tail(sq_tail),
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
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_br_valid(rq_lsu_br_valid),
      .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
      .rq_lsu_br_tag(rq_lsu_br_tag),
      .rq_lsu_flush(rq_lsu_flush),
      .rq_lsu_alloc_valid(alloc_take),
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lsu_alloc_rob_id(rq_lsu_alloc_rob_id),
      .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
      .rq_slot_lq_ptr(rq_slot_lq_ptr),
      .rq_slot_sq_ptr(rq_slot_sq_ptr),
      .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
      .rq_lsu_ld_valid(rq_lsu_ld_valid),
      .rq_lsu_ld_tag(rq_lsu_ld_tag),
      .rq_lsu_ld_signed(rq_lsu_ld_signed),
      .rq_sq_drain_ptr(sq_drain),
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

  rq_lsu_retry_bound_chk #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .PADDR_W(PADDR_W)
  ) chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_br_valid(rq_lsu_br_valid),
      .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
      .rq_lsu_br_tag(rq_lsu_br_tag),
      .rq_lsu_flush(rq_lsu_flush),
      .rq_lsu_alloc_valid(alloc_take),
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
      .rq_sq_drain_ptr(sq_drain),
      .rq_drn_sr_pending(rq_drn_sr_pending),
      .rq_drn_sr_bound(rq_drn_sr_bound),
      .rq_lsu_dc_refill_valid(rq_lsu_dc_refill_valid),
      .rq_lsu_dc_refill_line(rq_lsu_dc_refill_line),
      .rq_lq_retry_valid(rq_lq_retry_valid),
      .rq_lq_retry_idx(rq_lq_retry_idx)
  );

  integer i;
  integer e;

  function automatic before_lq(input [LQ_PTR_W-1:0] a, input [LQ_PTR_W-1:0] b);
    reg [LQ_PTR_W-1:0] diff;
    begin
      diff = b - a;
      before_lq = diff != {LQ_PTR_W{1'b0}} && diff <= N;
    end
  endfunction

  function automatic killed_by(input entry_branch);
    killed_by = rq_lsu_flush || (kill_branch && entry_branch);
  endfunction

  // ops of this cycle's bundle that take an entry
  reg [SLOTS-1:0] slot_live;
  reg [SQ_PTR_W-1:0] new_stores;
  reg [SQ_PTR_W-1:0] first_sq;
  reg first_seen;
  reg sr_new;
  reg [LQ_PTR_W-1:0] sr_new_bound;
  reg sr_new_branch;
  always @* begin
    new_stores = {SQ_PTR_W{1'b0}};
    first_sq = sq_tail;
    first_seen = 1'b0;
    sr_new = 1'b0;
    sr_new_bound = {LQ_PTR_W{1'b0}};
    sr_new_branch = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_live[i] = alloc_take[i] && !killed_by(alloc_branch[i]);
      if (alloc_take[i] && alloc_branch[i] && !first_seen) begin
        first_seen = 1'b1;
        first_sq = rq_slot_sq_ptr[i*SQ_PTR_W+:SQ_PTR_W];
      end
      if (slot_live[i] && rq_lsu_alloc_kind[i*2+:2] == RQ_LSU_KIND_STORE) new_stores = new_stores + 1'b1;
      if (slot_live[i] && rq_lsu_alloc_kind[i*2+:2] == RQ_LSU_KIND_FENCE &&
          rq_lsu_alloc_fence[i*4+RQ_LSU_FENCE_SR] && !sr_new) begin
        sr_new = 1'b1;
        sr_new_bound = rq_slot_lq_ptr[i*LQ_PTR_W+:LQ_PTR_W];
        sr_new_branch = alloc_branch[i] && !resolve_branch;
      end
    end
  end

  // loads that commit in this cycle, and the store boundary of the oldest
  // load left
  reg [LQ_PTR_W-1:0] done_run;
  reg run_open;
  reg [LQ_PTR_W-1:0] scan;
  reg [SQ_PTR_W-1:0] last_sb;
  reg [SQ_PTR_W-1:0] next_sb;
  reg next_open;
  always @* begin
    done_run = {LQ_PTR_W{1'b0}};
    run_open = 1'b1;
    last_sb = sq_cmt;
    next_sb = sq_tail;
    next_open = 1'b0;
    for (i = 0; i < N; i = i + 1) begin
      scan = lq_head + i[LQ_PTR_W-1:0];
      if (run_open && state[scan[LQ_IDX_W-1:0]*3+:3] == H_DONE && !(branch_open && branch[scan[LQ_IDX_W-1:0]]))
        done_run = done_run + 1'b1;
      else run_open = 1'b0;
      if (i < rq_lsu_cmt_loads) last_sb = entry_sb[scan[LQ_IDX_W-1:0]*SQ_PTR_W+:SQ_PTR_W];
      if (i == rq_lsu_cmt_loads && state[scan[LQ_IDX_W-1:0]*3+:3] != H_IDLE) begin
        next_open = 1'b1;
        next_sb = entry_sb[scan[LQ_IDX_W-1:0]*SQ_PTR_W+:SQ_PTR_W];
      end
    end
  end

  wire [SQ_PTR_W-1:0] sq_cmt_next = sq_cmt + rq_lsu_cmt_stores;
  wire [SQ_PTR_W-1:0] sq_drain_next = sq_drain + (store_taken && sq_drain != sq_cmt);
  wire [SQ_PTR_W-1:0] sq_tail_next = rq_lsu_flush ? sq_cmt_next : (kill_branch && branch_open ? sq_mark : sq_tail) + new_stores;
  wire [SQ_PTR_W-1:0] sq_used_next = sq_tail_next - sq_drain_next;

  // load pipe and entry states
  wire a_new = rq_lsu_ld_valid && !rq_lsu_ld_kill && state[rq_lsu_ld_lq_idx*3+:3] == H_ALLOC;
  wire a_live = (rq_lq_retry_valid || a_new) && !killed_by(branch[rq_ld_a_idx]);
  wire m_held = rq_drn_sr_pending && !before_lq(entry_ptr[m_idx*LQ_PTR_W+:LQ_PTR_W], rq_drn_sr_bound);
  reg [N*3-1:0] state_next;
  reg [LQ_PTR_W-1:0] cmt_scan;
  always @* begin
    state_next = state;
    if (a_live) state_next[rq_ld_a_idx*3+:3] = H_PIPE;
    if (w_live) state_next[w_idx*3+:3] = rq_ld_w_done ? H_DONE : H_WAIT;
    cmt_scan = lq_head;
    for (i = 0; i < SLOTS; i = i + 1)
      if (i < rq_lsu_cmt_loads) begin
        state_next[cmt_scan[LQ_IDX_W-1:0]*3+:3] = H_IDLE;
        cmt_scan = cmt_scan + 1'b1;
      end
    for (e = 0; e < N; e = e + 1)
      if (killed_by(branch[e])) state_next[e*3+:3] = H_IDLE;
    for (i = 0; i < SLOTS; i = i + 1)
      if (slot_live[i] && rq_lsu_alloc_kind[i*2+:2] == RQ_LSU_KIND_LOAD)
        state_next[rq_slot_lq_ptr[i*LQ_PTR_W+:LQ_IDX_W]*3+:3] = H_ALLOC;
  end

  always @(posedge clk)
    if (!rst_n) begin
      state <= {N * 3{1'b0}};
      branch <= {N{1'b0}};
      entry_ptr <= {N * LQ_PTR_W{1'b0}};
      entry_sb <= {N * SQ_PTR_W{1'b0}};
      lq_head <= {LQ_PTR_W{1'b0}};
      sq_tail <= {SQ_PTR_W{1'b0}};
      sq_cmt <= {SQ_PTR_W{1'b0}};
      sq_drain <= {SQ_PTR_W{1'b0}};
      sq_ok <= 1'b0;
      branch_open <= 1'b0;
      sq_mark <= {SQ_PTR_W{1'b0}};
      rq_drn_sr_pending <= 1'b0;
      rq_drn_sr_bound <= {LQ_PTR_W{1'b0}};
      sr_branch <= 1'b0;
      slot_free_hist <= 2'b00;
      m_live <= 1'b0;
      m_first <= 1'b0;
      m_idx <= {LQ_IDX_W{1'b0}};
      w_live <= 1'b0;
      w_fault <= 1'b0;
      w_held <= 1'b0;
      w_idx <= {LQ_IDX_W{1'b0}};
      w_drain <= {SQ_PTR_W{1'b0}};
    end else begin
      state <= state_next;
      if (resolve_branch) branch <= {N{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1)
        if (slot_live[i] && rq_lsu_alloc_kind[i*2+:2] == RQ_LSU_KIND_LOAD) begin
          branch[rq_slot_lq_ptr[i*LQ_PTR_W+:LQ_IDX_W]] <= alloc_branch[i] && !resolve_branch;
          entry_ptr[rq_slot_lq_ptr[i*LQ_PTR_W+:LQ_IDX_W]*LQ_PTR_W+:LQ_PTR_W] <= rq_slot_lq_ptr[i*LQ_PTR_W+:LQ_PTR_W];
          entry_sb[rq_slot_lq_ptr[i*LQ_PTR_W+:LQ_IDX_W]*SQ_PTR_W+:SQ_PTR_W] <= rq_slot_sq_ptr[i*SQ_PTR_W+:SQ_PTR_W];
        end
      lq_head <= lq_head + rq_lsu_cmt_loads;

      // store queue pointers
      sq_cmt <= sq_cmt_next;
      sq_drain <= sq_drain_next;
      sq_tail <= sq_tail_next;
      sq_ok <= sq_used_next <= SQ_ENTRIES - SLOTS;
      if (rq_lsu_flush || kill_branch || resolve_branch) branch_open <= 1'b0;
      if (!branch_open || rq_lsu_flush || kill_branch || resolve_branch) sq_mark <= first_sq;
      if (!rq_lsu_flush && !resolve_branch && (slot_live & alloc_branch) != {SLOTS{1'b0}}) branch_open <= 1'b1;

      // The oldest successor-read fence gives way to a younger one or to
      // none, and a new one counts only when none is pending.
      if (rq_lsu_flush || (kill_branch && sr_branch)) rq_drn_sr_pending <= 1'b0;
      else if (rq_drn_sr_pending) begin
        if (sr_fall) rq_drn_sr_pending <= sr_new;
        else if (sr_move) begin
          rq_drn_sr_bound <= sr_move_bound;
          sr_branch <= sr_move_branch && !resolve_branch;
        end
        if (resolve_branch) sr_branch <= 1'b0;
        if (sr_fall) begin
          rq_drn_sr_bound <= sr_new_bound;
          sr_branch <= sr_new_branch;
        end
      end else if (sr_new) begin
        rq_drn_sr_pending <= 1'b1;
        rq_drn_sr_bound <= sr_new_bound;
        sr_branch <= sr_new_branch;
      end
      slot_free_hist <= {slot_free_hist[0], rq_lq_slot_free};

      m_live <= a_live;
      m_first <= !rq_lq_retry_valid;
      m_idx <= rq_ld_a_idx;
      w_live <= m_live && !killed_by(branch[m_idx]);
      w_fault <= m_first && load_fault;
      w_held <= m_held;
      w_idx <= m_idx;
      w_drain <= sq_drain;
    end

  // A new load is one the core placed and has not yet had taken, and comes
  // only in a slot that was not reserved. Bundles are contiguous from slot 0
  // and carry no reserved kind, and once a branch is open every later op
  // carries its bit. BUNDLE_SLOTS below 4 shortens every bundle, to give the
  // unbounded proof a smaller model.
  reg load_ok;
  reg alloc_ok;
  always @* begin
    load_ok = !rq_lsu_ld_valid || (state[rq_lsu_ld_lq_idx*3+:3] == H_ALLOC && slot_free_hist[1]);
    alloc_ok = 1'b1;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (rq_lsu_alloc_valid[i] && rq_lsu_alloc_kind[i*2+:2] == 2'd3) alloc_ok = 1'b0;
      if (i > 0 && rq_lsu_alloc_valid[i] && !rq_lsu_alloc_valid[i-1]) alloc_ok = 1'b0;
      if (i > 0 && rq_lsu_alloc_valid[i] && alloc_branch[i-1] && !alloc_branch[i]) alloc_ok = 1'b0;
      if (rq_lsu_alloc_valid[i] && branch_open && !alloc_branch[i]) alloc_ok = 1'b0;
      if (rq_lsu_alloc_valid[i] && i >= BUNDLE_SLOTS) alloc_ok = 1'b0;
    end
  end

  // Commits take completed loads in order, none under the open branch, and a
  // store commits with or after the loads older than it. The cache takes
  // only committed stores.
  wire commit_ok = rq_lsu_cmt_loads <= done_run && rq_lsu_cmt_stores <= 3'd4 &&
      rq_lsu_cmt_stores <= sq_tail - sq_cmt && !(branch_open && rq_lsu_cmt_stores > sq_mark - sq_cmt) &&
      !(next_open && rq_lsu_cmt_stores > next_sb - sq_cmt) &&
      !(rq_lsu_cmt_loads != 3'd0 && last_sb - sq_cmt > rq_lsu_cmt_stores);

  // A pass that waits for a store names one older than the load that was
  // still in the queue in its M cycle. A younger successor-read fence moves
  // the bound forward, no further than the tail.
  wire pass_ok = !(w_live && rq_ld_w_cancel && !w_held &&
      (rq_ld_w_reason_free == RQ_LSU_WAIT_FENCE ||
       (rq_ld_w_reason_free == RQ_LSU_WAIT_STORE &&
        rq_ld_w_wait_ptr - w_drain >= entry_sb[w_idx*SQ_PTR_W+:SQ_PTR_W] - w_drain)));
  wire sr_ok = !(rq_drn_sr_pending && !sr_fall && sr_move &&
      (sr_move_bound - rq_drn_sr_bound > rq_lq_tail - rq_drn_sr_bound || (sr_branch && !sr_move_branch)));

  always @* begin
    assume (load_ok);
    assume (alloc_ok);
    assume (commit_ok);
    assume (pass_ok);
    assume (sr_ok);
  end

endmodule
