// Drain and fence queue with free inputs under the unit contract
module lsu_fence_harness #(
    parameter LQ_ENTRIES = 4,
    parameter SQ_ENTRIES = 4,
    parameter FENCES = 4,
    parameter PADDR_W = 8,
    parameter ROB_ID_W = 2,
    parameter BUNDLE_SLOTS = 4
) (
    input wire clk,
    input wire [3:0] rq_lsu_alloc_valid,
    input wire [4*2-1:0] rq_lsu_alloc_kind,
    input wire [4*4-1:0] rq_lsu_alloc_fence,
    input wire [4*ROB_ID_W-1:0] rq_lsu_alloc_rob_id,
    input wire [3:0] alloc_branch,
    input wire [2:0] rq_lsu_cmt_loads,
    input wire [2:0] rq_lsu_cmt_stores,
    input wire rq_lsu_br_valid,
    input wire rq_lsu_br_mispredict,
    input wire br_tag_low,
    input wire rq_lsu_flush,
    input wire rq_lsu_dc_st_ready
);

  `include "rq_lsu_defs.vh"

  localparam LQ_PTR_W = $clog2(LQ_ENTRIES) + 1;
  localparam SQ_PTR_W = $clog2(SQ_ENTRIES) + 1;
  localparam FQ_IDX_W = $clog2(FENCES);
  localparam FQ_PTR_W = FQ_IDX_W + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam MASK_W = RQ_LSU_NUM_CKPT;

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // Only checkpoint 0 is ever set in a mask, which keeps one branch open at a
  // time. The drain and the checker still see the full 16-bit masks.
  reg [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  integer s;
  always @*
    for (s = 0; s < SLOTS; s = s + 1)
      rq_lsu_alloc_mask[s*MASK_W+:MASK_W] = {{(MASK_W - 1) {1'b0}}, alloc_branch[s]};

  // Resolves name checkpoint 0 or 1. No op carries checkpoint 1, so its
  // resolves stand for every other tag.
  wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag = {{(RQ_LSU_CKPT_W - 1) {1'b0}}, br_tag_low};

  // load and store queue pointers kept by the harness
  reg [LQ_PTR_W-1:0] lq_head;
  reg [LQ_PTR_W-1:0] lq_tail;
  reg [SQ_PTR_W-1:0] sq_drain;
  reg [SQ_PTR_W-1:0] sq_cmt;
  reg [SQ_PTR_W-1:0] sq_tail;
  reg queues_ok;

  // the open branch and the queue tails at its first op
  reg branch_open;
  reg [LQ_PTR_W-1:0] lq_mark;
  reg [SQ_PTR_W-1:0] sq_mark;

  // oldest fence not yet completed, from the checker
  wire fence_open;
  wire [LQ_PTR_W-1:0] fence_lq;
  wire [SQ_PTR_W-1:0] fence_sq;

  wire rq_drn_accept;
  wire rq_drn_alloc_ok;
  wire rq_drn_sr_pending;
  wire [LQ_PTR_W-1:0] rq_drn_sr_bound;
  wire rq_lsu_fn_cmp_valid;
  wire [ROB_ID_W-1:0] rq_lsu_fn_cmp_rob_id;
  wire [RQ_LSU_CAUSE_W-1:0] rq_lsu_fn_cmp_cause;
  wire rq_lsu_dc_st_valid;
  wire [DW_ADDR_W-1:0] rq_lsu_dc_st_addr;
  wire [7:0] rq_lsu_dc_st_mask;
  wire [63:0] rq_lsu_dc_st_data;

  wire [SLOTS*LQ_PTR_W-1:0] rq_slot_lq_ptr;
  wire [SLOTS*SQ_PTR_W-1:0] rq_slot_sq_ptr;
  wire [SLOTS*FQ_PTR_W-1:0] rq_slot_fence_rank;
  wire [SLOTS*(LQ_PTR_W-1)-1:0] rq_lsu_alloc_lq_idx;
  wire [SLOTS*(SQ_PTR_W-1)-1:0] rq_lsu_alloc_sq_idx;

  wire alloc_ready = queues_ok && rq_drn_alloc_ok;
  wire [SLOTS-1:0] alloc_take = rq_lsu_alloc_valid & {SLOTS{alloc_ready}};
  wire rq_sq_head_valid = sq_drain != sq_cmt;

  rq_lsu_slot #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .FENCES(FENCES)
  ) u_slot (
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lq_tail(lq_tail),
      .rq_sq_tail(sq_tail),
      .rq_slot_lq_ptr(rq_slot_lq_ptr),
      .rq_slot_sq_ptr(rq_slot_sq_ptr),
      .rq_slot_fence_rank(rq_slot_fence_rank),
      .rq_lsu_alloc_lq_idx(rq_lsu_alloc_lq_idx),
      .rq_lsu_alloc_sq_idx(rq_lsu_alloc_sq_idx)
  );

  // The store payload only passes through to the cache port, so it is tied.
  rq_lsu_drain #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .FENCES(FENCES),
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
      .rq_lsu_alloc_fence(rq_lsu_alloc_fence),
      .rq_lsu_alloc_rob_id(rq_lsu_alloc_rob_id),
      .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
      .rq_slot_lq_ptr(rq_slot_lq_ptr),
      .rq_slot_sq_ptr(rq_slot_sq_ptr),
      .rq_slot_fence_rank(rq_slot_fence_rank),
      .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
      .rq_lq_head(lq_head),
      .rq_sq_drain_ptr(sq_drain),
      .rq_sq_head_valid(rq_sq_head_valid),
      .rq_sq_head_addr({DW_ADDR_W{1'b0}}),
      .rq_sq_head_bytes(8'd0),
      .rq_sq_head_data(64'd0),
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

  rq_lsu_fence_bound_chk #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .FENCES(FENCES),
      .ROB_ID_W(ROB_ID_W)
  ) chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_br_valid(rq_lsu_br_valid),
      .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
      .rq_lsu_br_tag(rq_lsu_br_tag),
      .rq_lsu_flush(rq_lsu_flush),
      .rq_lsu_alloc_valid(alloc_take),
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lsu_alloc_fence(rq_lsu_alloc_fence),
      .rq_lsu_alloc_rob_id(rq_lsu_alloc_rob_id),
      .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
      .rq_lq_tail(lq_tail),
      .rq_sq_tail(sq_tail),
      .rq_lq_head(lq_head),
      .rq_sq_drain_ptr(sq_drain),
      .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
      .rq_lsu_dc_st_valid(rq_lsu_dc_st_valid),
      .rq_lsu_dc_st_ready(rq_lsu_dc_st_ready),
      .rq_lsu_fn_cmp_valid(rq_lsu_fn_cmp_valid),
      .rq_lsu_fn_cmp_rob_id(rq_lsu_fn_cmp_rob_id),
      .oldest_valid(fence_open),
      .oldest_lq_ptr(fence_lq),
      .oldest_sq_ptr(fence_sq)
  );

  integer i;
  integer f;

  wire kill_branch = rq_lsu_br_valid && rq_lsu_br_mispredict && rq_lsu_br_tag == 4'd0;
  wire resolve_branch = rq_lsu_br_valid && !rq_lsu_br_mispredict && rq_lsu_br_tag == 4'd0;

  // ops of this cycle's bundle that take an entry
  reg [SLOTS-1:0] slot_live;
  reg [LQ_PTR_W-1:0] new_loads;
  reg [SQ_PTR_W-1:0] new_stores;
  reg [LQ_PTR_W-1:0] first_lq;
  reg [SQ_PTR_W-1:0] first_sq;
  reg first_seen;
  always @* begin
    new_loads = {LQ_PTR_W{1'b0}};
    new_stores = {SQ_PTR_W{1'b0}};
    first_lq = lq_tail;
    first_sq = sq_tail;
    first_seen = 1'b0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_live[i] = alloc_take[i] && !rq_lsu_flush && !(kill_branch && alloc_branch[i]);
      if (alloc_take[i] && alloc_branch[i] && !first_seen) begin
        first_seen = 1'b1;
        first_lq = rq_slot_lq_ptr[i*LQ_PTR_W+:LQ_PTR_W];
        first_sq = rq_slot_sq_ptr[i*SQ_PTR_W+:SQ_PTR_W];
      end
      if (slot_live[i] && rq_lsu_alloc_kind[i*2+:2] == RQ_LSU_KIND_LOAD) new_loads = new_loads + 1'b1;
      if (slot_live[i] && rq_lsu_alloc_kind[i*2+:2] == RQ_LSU_KIND_STORE) new_stores = new_stores + 1'b1;
    end
  end

  // commits stop at the oldest fence that has not completed in an earlier
  // cycle and at the open branch
  reg [LQ_PTR_W-1:0] lq_limit;
  reg [SQ_PTR_W-1:0] sq_limit;
  always @* begin
    lq_limit = lq_tail - lq_head;
    sq_limit = sq_tail - sq_cmt;
    if (fence_open) begin
      if (fence_lq - lq_head < lq_limit) lq_limit = fence_lq - lq_head;
      if (fence_sq - sq_cmt < sq_limit) sq_limit = fence_sq - sq_cmt;
    end
    if (branch_open) begin
      if (lq_mark - lq_head < lq_limit) lq_limit = lq_mark - lq_head;
      if (sq_mark - sq_cmt < sq_limit) sq_limit = sq_mark - sq_cmt;
    end
  end

  // next pointers
  reg [LQ_PTR_W-1:0] lq_head_next;
  reg [LQ_PTR_W-1:0] lq_tail_next;
  reg [SQ_PTR_W-1:0] sq_drain_next;
  reg [SQ_PTR_W-1:0] sq_cmt_next;
  reg [SQ_PTR_W-1:0] sq_tail_next;
  always @* begin
    lq_head_next = lq_head + rq_lsu_cmt_loads;
    sq_cmt_next = sq_cmt + rq_lsu_cmt_stores;
    sq_drain_next = sq_drain + rq_drn_accept;
    lq_tail_next = lq_tail;
    sq_tail_next = sq_tail;
    if (rq_lsu_flush) begin
      lq_tail_next = lq_head_next;
      sq_tail_next = sq_cmt_next;
    end else begin
      if (kill_branch && branch_open) begin
        lq_tail_next = lq_mark;
        sq_tail_next = sq_mark;
      end
      lq_tail_next = lq_tail_next + new_loads;
      sq_tail_next = sq_tail_next + new_stores;
    end
  end

  wire [LQ_PTR_W-1:0] lq_used_next = lq_tail_next - lq_head_next;
  wire [SQ_PTR_W-1:0] sq_used_next = sq_tail_next - sq_drain_next;

  always @(posedge clk)
    if (!rst_n) begin
      lq_head <= {LQ_PTR_W{1'b0}};
      lq_tail <= {LQ_PTR_W{1'b0}};
      sq_drain <= {SQ_PTR_W{1'b0}};
      sq_cmt <= {SQ_PTR_W{1'b0}};
      sq_tail <= {SQ_PTR_W{1'b0}};
      queues_ok <= 1'b0;
      branch_open <= 1'b0;
      lq_mark <= {LQ_PTR_W{1'b0}};
      sq_mark <= {SQ_PTR_W{1'b0}};
    end else begin
      lq_head <= lq_head_next;
      lq_tail <= lq_tail_next;
      sq_drain <= sq_drain_next;
      sq_cmt <= sq_cmt_next;
      sq_tail <= sq_tail_next;
      queues_ok <= lq_used_next <= LQ_ENTRIES - SLOTS && sq_used_next <= SQ_ENTRIES - SLOTS;
      if (rq_lsu_flush || kill_branch || resolve_branch) branch_open <= 1'b0;
      if (!branch_open || rq_lsu_flush || kill_branch || resolve_branch) begin
        lq_mark <= first_lq;
        sq_mark <= first_sq;
      end
      if (!rq_lsu_flush && !resolve_branch && (slot_live & alloc_branch) != {SLOTS{1'b0}}) branch_open <= 1'b1;
    end

  // Bundles are contiguous from slot 0 and carry no reserved kind. Once a
  // branch is open every later op carries its bit. BUNDLE_SLOTS below 4
  // shortens every bundle, to give the unbounded proof a smaller model.
  reg alloc_ok;
  always @* begin
    alloc_ok = 1'b1;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (rq_lsu_alloc_valid[i] && rq_lsu_alloc_kind[i*2+:2] == 2'd3) alloc_ok = 1'b0;
      if (i > 0 && rq_lsu_alloc_valid[i] && !rq_lsu_alloc_valid[i-1]) alloc_ok = 1'b0;
      if (i > 0 && rq_lsu_alloc_valid[i] && alloc_branch[i-1] && !alloc_branch[i]) alloc_ok = 1'b0;
      if (rq_lsu_alloc_valid[i] && branch_open && !alloc_branch[i]) alloc_ok = 1'b0;
      if (rq_lsu_alloc_valid[i] && i >= BUNDLE_SLOTS) alloc_ok = 1'b0;
    end
  end

  // Commits take completed ops in program order, so none passes a fence that
  // has not completed or an op under the open branch. Stores are taken only
  // once committed.
  wire commit_ok = rq_lsu_cmt_loads <= 3'd4 && rq_lsu_cmt_stores <= 3'd4 &&
      rq_lsu_cmt_loads <= lq_limit && rq_lsu_cmt_stores <= sq_limit;

  always @* begin
    assume (alloc_ok);
    assume (commit_ok);
  end

endmodule
