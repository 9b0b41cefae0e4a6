// Store queue, slot positions and drain with free inputs under the core and cache rules
module lsu_drain_harness #(
    parameter LQ_ENTRIES = 4,
    parameter SQ_ENTRIES = 8,
    parameter FENCES = 4,
    parameter PADDR_W = 5,
    parameter ROB_ID_W = 1,
    parameter BRANCHES = 2
) (
    clk,
    rq_lsu_alloc_valid,
    rq_lsu_alloc_kind,
    rq_lsu_alloc_fence,
    rq_lsu_alloc_rob_id,
    rq_alloc_new_branch,
    rq_lsu_cmt_loads,
    rq_lsu_cmt_stores,
    rq_lsu_br_valid,
    rq_lsu_br_mispredict,
    rq_lsu_br_tag,
    rq_lsu_flush,
    rq_st_a_idx,
    rq_st_a_wr_valid,
    rq_st_a_wr_addr,
    rq_st_a_wr_bytes,
    rq_st_a_wr_data,
    rq_lq_tail,
    rq_lq_head,
    rq_lq_alloc_ok,
    rq_lsu_dc_st_ready
);

  `include "rq_lsu_defs.vh"

  localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam FQ_PTR_W = $clog2(FENCES) + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam XLEN = RQ_LSU_XLEN;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam BYTES = RQ_LSU_DW_BYTES;

  input wire clk;
  input wire [SLOTS-1:0] rq_lsu_alloc_valid;
  input wire [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input wire [SLOTS*RQ_LSU_FENCE_W-1:0] rq_lsu_alloc_fence;
  input wire [SLOTS*ROB_ID_W-1:0] rq_lsu_alloc_rob_id;
  input wire [SLOTS*BRANCHES-1:0] rq_alloc_new_branch;
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_loads;
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_stores;
  input wire rq_lsu_br_valid;
  input wire rq_lsu_br_mispredict;
  input wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input wire rq_lsu_flush;
  input wire [SQ_IDX_W-1:0] rq_st_a_idx;
  input wire rq_st_a_wr_valid;
  input wire [DW_ADDR_W-1:0] rq_st_a_wr_addr;
  input wire [BYTES-1:0] rq_st_a_wr_bytes;
  input wire [XLEN-1:0] rq_st_a_wr_data;
  input wire [LQ_PTR_W-1:0] rq_lq_tail;
  input wire [LQ_PTR_W-1:0] rq_lq_head;
  input wire rq_lq_alloc_ok;
  input wire rq_lsu_dc_st_ready;

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  integer i;
  integer j;
  integer slot;

  // Branch masks come from a model of the core's unresolved branches. Each
  // slot carries every pending branch plus the new ones of the bundle up to
  // it, and a new branch is younger than every branch already in a mask.
  reg [BRANCHES-1:0] pending_q;
  reg [BRANCHES*BRANCHES-1:0] older_q;
  reg [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  reg [BRANCHES-1:0] carried;
  reg [BRANCHES-1:0] added;
  always @* begin
    carried = pending_q;
    added = {BRANCHES{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      carried = carried | rq_alloc_new_branch[slot*BRANCHES+:BRANCHES];
      added = added | rq_alloc_new_branch[slot*BRANCHES+:BRANCHES];
      rq_lsu_alloc_mask[slot*MASK_W+:MASK_W] = MASK_W'(carried);
    end
  end

  // store queue, slot positions and drain, wired as in rq_lsu
  wire rq_lsu_alloc_ready;
  wire [SLOTS*LQ_IDX_W-1:0] rq_lsu_alloc_lq_idx;
  wire [SLOTS*SQ_IDX_W-1:0] rq_lsu_alloc_sq_idx;
  wire [SLOTS*LQ_PTR_W-1:0] rq_slot_lq_ptr;
  wire [SLOTS*SQ_PTR_W-1:0] rq_slot_sq_ptr;
  wire [SLOTS*FQ_PTR_W-1:0] rq_slot_fence_rank;
  wire [SQ_PTR_W-1:0] rq_sq_tail;
  wire [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  wire rq_sq_alloc_ok;
  wire [ROB_ID_W-1:0] rq_sq_a_rob_id;
  wire [LQ_PTR_W-1:0] rq_sq_a_lb;
  wire rq_sq_a_wrap;
  wire rq_sq_head_valid;
  wire [DW_ADDR_W-1:0] rq_sq_head_addr;
  wire [BYTES-1:0] rq_sq_head_bytes;
  wire [XLEN-1:0] rq_sq_head_data;
  wire [SQ_ENTRIES-1:0] rq_sq_addr_valid;
  wire [SQ_ENTRIES*DW_ADDR_W-1:0] rq_sq_addr;
  wire [SQ_ENTRIES*BYTES-1:0] rq_sq_bytes;
  wire [SQ_ENTRIES*XLEN-1:0] rq_sq_data;
  wire rq_drn_accept;
  wire rq_drn_alloc_ok;
  wire rq_drn_sr_pending;
  wire [LQ_PTR_W-1:0] rq_drn_sr_bound;
  wire rq_lsu_fn_cmp_valid;
  wire [ROB_ID_W-1:0] rq_lsu_fn_cmp_rob_id;
  wire [RQ_LSU_CAUSE_W-1:0] rq_lsu_fn_cmp_cause;
  wire rq_lsu_dc_st_valid;
  wire [DW_ADDR_W-1:0] rq_lsu_dc_st_addr;
  wire [BYTES-1:0] rq_lsu_dc_st_mask;
  wire [XLEN-1:0] rq_lsu_dc_st_data;

  assign rq_lsu_alloc_ready = rq_lq_alloc_ok & rq_sq_alloc_ok & rq_drn_alloc_ok;
  wire [SLOTS-1:0] alloc_taken = rq_lsu_alloc_valid & {SLOTS{rq_lsu_alloc_ready}};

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

  rq_lsu_sq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .PADDR_W(PADDR_W),
      .ROB_ID_W(ROB_ID_W)
  ) u_sq (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_br_valid(rq_lsu_br_valid),
      .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
      .rq_lsu_br_tag(rq_lsu_br_tag),
      .rq_lsu_flush(rq_lsu_flush),
      .rq_lsu_alloc_valid(alloc_taken),
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lsu_alloc_rob_id(rq_lsu_alloc_rob_id),
      .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
      .rq_slot_lq_ptr(rq_slot_lq_ptr),
      .rq_lsu_cmt_stores(rq_lsu_cmt_stores),
      .rq_sq_tail(rq_sq_tail),
      .rq_sq_drain_ptr(rq_sq_drain_ptr),
      .rq_sq_alloc_ok(rq_sq_alloc_ok),
      .rq_st_a_idx(rq_st_a_idx),
      .rq_sq_a_rob_id(rq_sq_a_rob_id),
      .rq_sq_a_lb(rq_sq_a_lb),
      .rq_sq_a_wrap(rq_sq_a_wrap),
      .rq_st_a_wr_valid(rq_st_a_wr_valid),
      .rq_st_a_wr_addr(rq_st_a_wr_addr),
      .rq_st_a_wr_bytes(rq_st_a_wr_bytes),
      .rq_st_a_wr_data(rq_st_a_wr_data),
      .rq_drn_accept(rq_drn_accept),
      .rq_sq_head_valid(rq_sq_head_valid),
      .rq_sq_head_addr(rq_sq_head_addr),
      .rq_sq_head_bytes(rq_sq_head_bytes),
      .rq_sq_head_data(rq_sq_head_data),
      .rq_sq_addr_valid(rq_sq_addr_valid),
      .rq_sq_addr(rq_sq_addr),
      .rq_sq_bytes(rq_sq_bytes),
      .rq_sq_data(rq_sq_data)
  );

  rq_lsu_drain #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .FENCES(FENCES),
      .PADDR_W(PADDR_W),
      .ROB_ID_W(ROB_ID_W)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_br_valid(rq_lsu_br_valid),
      .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
      .rq_lsu_br_tag(rq_lsu_br_tag),
      .rq_lsu_flush(rq_lsu_flush),
      .rq_lsu_alloc_valid(alloc_taken),
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lsu_alloc_fence(rq_lsu_alloc_fence),
      .rq_lsu_alloc_rob_id(rq_lsu_alloc_rob_id),
      .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
      .rq_slot_lq_ptr(rq_slot_lq_ptr),
      .rq_slot_sq_ptr(rq_slot_sq_ptr),
      .rq_slot_fence_rank(rq_slot_fence_rank),
      .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
      .rq_lq_head(rq_lq_head),
      .rq_sq_drain_ptr(rq_sq_drain_ptr),
      .rq_sq_head_valid(rq_sq_head_valid),
      .rq_sq_head_addr(rq_sq_head_addr),
      .rq_sq_head_bytes(rq_sq_head_bytes),
      .rq_sq_head_data(rq_sq_head_data),
      .rq_drn_accept(rq_drn_accept),
      .rq_drn_alloc_ok(rq_drn_alloc_ok),
      .rq_drn_sr_pending(rq_drn_sr_pending),
      .rq_drn_sr_bound(rq_drn_sr_bound),
      .rq_lsu_fn_cmp_valid(rq_lsu_fn_cmp_valid),
      .rq_lsu_fn_cmp_rob_id(rq_lsu_fn_cmp_rob_id),
      .rq_lsu_fn_cmp_cause(rq_lsu_fn_cmp_cause),
      .rq_lsu_dc_st_valid(rq_lsu_dc_st_valid),
      .rq_lsu_dc_st_ready(rq_lsu_dc_st_ready),
      .rq_lsu_dc_st_addr(rq_lsu_dc_st_addr),
      .rq_lsu_dc_st_mask(rq_lsu_dc_st_mask),
      .rq_lsu_dc_st_data(rq_lsu_dc_st_data)
  );

  wire [SQ_PTR_W-1:0] tail;
  wire [SQ_PTR_W-1:0] commit;
  wire [SQ_PTR_W-1:0] head;
  wire [SQ_ENTRIES-1:0] written;
  wire [SQ_ENTRIES*MASK_W-1:0] entry_mask;

  rq_lsu_drain_order_chk #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .PADDR_W(PADDR_W)
  ) chk (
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
      .tail_q(tail),
      .commit_q(commit),
      .head_q(head),
      .written_q(written),
      .mask_q(entry_mask)
  );

  // position of each shadow entry from the head
  wire [SQ_PTR_W-1:0] used = tail - head;
  wire [SQ_PTR_W-1:0] done = commit - head;
  reg [SQ_PTR_W-1:0] offset;
  reg [SQ_ENTRIES-1:0] uncommitted;
  always @*
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      offset = {1'b0, SQ_IDX_W'(i) - head[SQ_IDX_W-1:0]};
      uncommitted[i] = offset >= done && offset < used;
    end

  // slots contiguous from slot 0, no reserved kind
  reg alloc_ok;
  always @* begin
    alloc_ok = 1'b1;
    for (slot = 1; slot < SLOTS; slot = slot + 1)
      if (rq_lsu_alloc_valid[slot] && !rq_lsu_alloc_valid[slot-1]) alloc_ok = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1)
      if (rq_lsu_alloc_valid[slot] && rq_lsu_alloc_kind[slot*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == 2'd3) alloc_ok = 1'b0;
  end

  // a new branch takes a free tag, and never one that resolves in this cycle
  reg branch_ok;
  always @* begin
    branch_ok = (added & pending_q) == {BRANCHES{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1)
      for (j = slot + 1; j < SLOTS; j = j + 1)
        if ((rq_alloc_new_branch[slot*BRANCHES+:BRANCHES] & rq_alloc_new_branch[j*BRANCHES+:BRANCHES]) != {BRANCHES{1'b0}})
          branch_ok = 1'b0;
    if (rq_lsu_br_valid && rq_lsu_br_tag < BRANCHES && added[rq_lsu_br_tag]) branch_ok = 1'b0;
  end

  // The store pipe writes an entry allocated in an earlier cycle, once and
  // before it commits. Commits take the oldest uncommitted stores, each written in an
  // earlier cycle and with no unresolved older branch.
  reg write_ok;
  reg commit_ok;
  reg [SQ_IDX_W-1:0] entry;
  always @* begin
    entry = {SQ_IDX_W{1'b0}};
    write_ok = !rq_st_a_wr_valid || (uncommitted[rq_st_a_idx] && !written[rq_st_a_idx]);
    commit_ok = rq_lsu_cmt_stores <= 3'd4 && rq_lsu_cmt_loads <= 3'd4;
    for (i = 0; i < SLOTS; i = i + 1)
      if (i < rq_lsu_cmt_stores) begin
        entry = commit[SQ_IDX_W-1:0] + SQ_IDX_W'(i);
        if (!uncommitted[entry] || SQ_PTR_W'(i) >= used - done || !written[entry] ||
            entry_mask[entry*MASK_W+:MASK_W] != {MASK_W{1'b0}})
          commit_ok = 1'b0;
      end
  end

  // Every live mask holds pending branches only, and with a branch it holds
  // every older pending one.
  reg model_ok;
  reg [SQ_PTR_W-1:0] position;
  reg [MASK_W-1:0] live_mask;
  always @* begin
    model_ok = 1'b1;
    live_mask = {MASK_W{1'b0}};
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      position = {1'b0, SQ_IDX_W'(i) - head[SQ_IDX_W-1:0]};
      live_mask = entry_mask[i*MASK_W+:MASK_W];
      if (position < used) begin
        if ((live_mask & ~MASK_W'(pending_q)) != {MASK_W{1'b0}}) model_ok = 1'b0;
        for (j = 0; j < BRANCHES; j = j + 1)
          for (slot = 0; slot < BRANCHES; slot = slot + 1)
            if (live_mask[slot] && pending_q[j] && older_q[j*BRANCHES+slot] && !live_mask[j]) model_ok = 1'b0;
      end
    end
    for (j = 0; j < BRANCHES; j = j + 1)
      for (slot = 0; slot < BRANCHES; slot = slot + 1)
        if (pending_q[j] && pending_q[slot] && j != slot && older_q[j*BRANCHES+slot] == older_q[slot*BRANCHES+j])
          model_ok = 1'b0;
  end

  branch_model :
  assert property (@(posedge clk) disable iff (!rst_n) model_ok);

  always @* begin
    assume (alloc_ok);
    assume (branch_ok);
    assume (write_ok);
    assume (commit_ok);
  end

  // cases that meet at the drain
  wire drained = rq_lsu_dc_st_valid && rq_lsu_dc_st_ready;
  wire [SQ_PTR_W-1:0] uncommitted_count = used - done;
  kill_beside_drain :
  cover property (@(posedge clk) disable iff (!rst_n) drained && chk.killed_any);
  flush_beside_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      drained && rq_lsu_flush && rq_lsu_cmt_stores != 3'd0 && uncommitted_count > SQ_PTR_W'(rq_lsu_cmt_stores));
  alloc_beside_drain :
  cover property (@(posedge clk) disable iff (!rst_n) drained && chk.stores_kept != {SQ_PTR_W{1'b0}} && done > 1);
  full_wrapped :
  cover property (@(posedge clk) disable iff (!rst_n) used == SQ_ENTRIES && head[SQ_IDX_W-1:0] != {SQ_IDX_W{1'b0}} && done != 0);

  // pending branches and their order
  reg [BRANCHES-1:0] pending_next;
  reg [BRANCHES*BRANCHES-1:0] older_next;
  reg [BRANCHES-1:0] seen;
  reg [BRANCHES-1:0] fresh;
  always @* begin
    pending_next = pending_q;
    older_next = older_q;
    seen = {BRANCHES{1'b0}};
    fresh = {BRANCHES{1'b0}};
    if (rq_lsu_alloc_valid[0] && rq_lsu_alloc_ready)
      for (slot = 0; slot < SLOTS; slot = slot + 1)
        if (rq_lsu_alloc_valid[slot]) begin
          fresh = rq_alloc_new_branch[slot*BRANCHES+:BRANCHES];
          for (j = 0; j < BRANCHES; j = j + 1)
            if (fresh[j]) begin
              seen = pending_next;
              for (i = 0; i < BRANCHES; i = i + 1) begin
                older_next[i*BRANCHES+j] = seen[i];
                older_next[j*BRANCHES+i] = 1'b0;
              end
              pending_next[j] = 1'b1;
            end
        end
    if (rq_lsu_br_valid && rq_lsu_br_tag < BRANCHES && pending_q[rq_lsu_br_tag]) begin
      if (rq_lsu_br_mispredict)
        for (i = 0; i < BRANCHES; i = i + 1)
          if (older_next[rq_lsu_br_tag*BRANCHES+i]) pending_next[i] = 1'b0;
      pending_next[rq_lsu_br_tag] = 1'b0;
    end
    if (rq_lsu_flush) pending_next = {BRANCHES{1'b0}};
  end

  always @(posedge clk)
    if (!rst_n) begin
      pending_q <= {BRANCHES{1'b0}};
      older_q <= {BRANCHES * BRANCHES{1'b0}};
    end else begin
      pending_q <= pending_next;
      older_q <= older_next;
    end

endmodule
