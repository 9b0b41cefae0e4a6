// Store drain and fence queue rules
// The fence rules are checked against a shadow queue of the fences that the
// allocation ports have placed and the branch and flush ports have not killed.
module rq_lsu_drain_chk #(
    parameter LQ_ENTRIES = 32,
    parameter SQ_ENTRIES = 32,
    parameter FENCES = 8,
    parameter PADDR_W = 40,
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
    rq_lq_head,
    rq_sq_tail,
    rq_sq_drain_ptr,
    rq_lsu_dc_st_valid,
    rq_lsu_dc_st_ready,
    rq_lsu_dc_st_addr,
    rq_lsu_dc_st_mask,
    rq_lsu_dc_st_data,
    rq_drn_accept,
    rq_drn_alloc_ok,
    rq_drn_sr_pending,
    rq_drn_sr_bound,
    rq_lsu_fn_cmp_valid,
    rq_lsu_fn_cmp_rob_id,
    rq_lsu_fn_cmp_cause,
    rq_drn_fq_head,
    rq_drn_fq_tail,
    rq_drn_cmp_valid,
    rq_lsu_cmt_loads
);

  `include "rq_lsu_defs.vh"

  localparam LQ_PTR_W = $clog2(LQ_ENTRIES) + 1;
  localparam SQ_PTR_W = $clog2(SQ_ENTRIES) + 1;
  localparam FQ_PTR_W = $clog2(FENCES) + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam XLEN = RQ_LSU_XLEN;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam BYTES = RQ_LSU_DW_BYTES;
  localparam DEPTH = FENCES + SLOTS;

  input logic clk;
  input logic rst_n;
  input logic rq_lsu_br_valid;
  input logic rq_lsu_br_mispredict;
  input logic [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input logic rq_lsu_flush;
  input logic rq_drn_cmp_valid;
  input logic [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_loads;
  input logic [SLOTS-1:0] rq_lsu_alloc_valid;
  input logic [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input logic [SLOTS*RQ_LSU_FENCE_W-1:0] rq_lsu_alloc_fence;
  input logic [SLOTS*ROB_ID_W-1:0] rq_lsu_alloc_rob_id;
  input logic [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  input logic [LQ_PTR_W-1:0] rq_lq_tail;
  input logic [LQ_PTR_W-1:0] rq_lq_head;
  input logic [SQ_PTR_W-1:0] rq_sq_tail;
  input logic [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  input logic rq_lsu_dc_st_valid;
  input logic rq_lsu_dc_st_ready;
  input logic [DW_ADDR_W-1:0] rq_lsu_dc_st_addr;
  input logic [BYTES-1:0] rq_lsu_dc_st_mask;
  input logic [XLEN-1:0] rq_lsu_dc_st_data;
  input logic rq_drn_accept;
  input logic rq_drn_alloc_ok;
  input logic rq_drn_sr_pending;
  input logic [LQ_PTR_W-1:0] rq_drn_sr_bound;
  input logic rq_lsu_fn_cmp_valid;
  input logic [ROB_ID_W-1:0] rq_lsu_fn_cmp_rob_id;
  input logic [RQ_LSU_CAUSE_W-1:0] rq_lsu_fn_cmp_cause;
  input logic [FQ_PTR_W-1:0] rq_drn_fq_head;
  input logic [FQ_PTR_W-1:0] rq_drn_fq_tail;

  // store drain

  logic [SQ_PTR_W-1:0] last_drained;
  logic drained_any;
  logic prev_waiting;
  logic prev_accept;
  logic [SQ_PTR_W-1:0] prev_drain_ptr;
  logic [DW_ADDR_W-1:0] prev_addr;
  logic [BYTES-1:0] prev_mask;
  logic [XLEN-1:0] prev_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drained_any <= 1'b0;
      last_drained <= '0;
      prev_waiting <= 1'b0;
      prev_accept <= 1'b0;
      prev_drain_ptr <= '0;
    end else begin
      if (rq_drn_accept) begin
        drained_any  <= 1'b1;
        last_drained <= rq_sq_drain_ptr;
      end
      prev_waiting <= rq_lsu_dc_st_valid && !rq_lsu_dc_st_ready;
      prev_accept <= rq_drn_accept;
      prev_drain_ptr <= rq_sq_drain_ptr;
    end
  end

  always_ff @(posedge clk) begin
    prev_addr <= rq_lsu_dc_st_addr;
    prev_mask <= rq_lsu_dc_st_mask;
    prev_data <= rq_lsu_dc_st_data;
  end

  a_accept_handshake :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_drn_accept == (rq_lsu_dc_st_valid && rq_lsu_dc_st_ready))
  else $error("store acceptance does not match valid and ready");

  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_waiting |-> rq_lsu_dc_st_valid && rq_lsu_dc_st_addr == prev_addr &&
      rq_lsu_dc_st_mask == prev_mask && rq_lsu_dc_st_data == prev_data)
  else $error("store write dropped or changed before the cache took it");

  a_drain_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      prev_accept |-> rq_sq_drain_ptr == SQ_PTR_W'(prev_drain_ptr + 1'b1))
  else $error("drain pointer did not advance by one after an acceptance");

  a_drain_still :
  assert property (@(posedge clk) disable iff (!rst_n)
      !prev_accept |-> rq_sq_drain_ptr == prev_drain_ptr)
  else $error("drain pointer moved without an acceptance");

  a_drain_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_drn_accept && drained_any |-> rq_sq_drain_ptr == SQ_PTR_W'(last_drained + 1'b1))
  else $error("store written out of order or twice");

  // shadow fence queue

  logic [ROB_ID_W-1:0] model_rob[DEPTH];
  logic [MASK_W-1:0] model_mask[DEPTH];
  logic [DEPTH-1:0] model_pr;
  logic [DEPTH-1:0] model_pw;
  logic [DEPTH-1:0] model_sr;
  logic [LQ_PTR_W-1:0] model_lq_bound[DEPTH];
  logic [SQ_PTR_W-1:0] model_sq_bound[DEPTH];
  int model_count;

  logic [ROB_ID_W-1:0] next_rob[DEPTH];
  logic [MASK_W-1:0] next_mask[DEPTH];
  logic [DEPTH-1:0] next_pr;
  logic [DEPTH-1:0] next_pw;
  logic [DEPTH-1:0] next_sr;
  logic [LQ_PTR_W-1:0] next_lq_bound[DEPTH];
  logic [SQ_PTR_W-1:0] next_sq_bound[DEPTH];
  int next_count;
  logic overflow;
  logic front_ready;
  logic front_clear;

  logic [MASK_W-1:0] clear_vec;
  logic [MASK_W-1:0] kill_vec;

  always_comb begin
    clear_vec = '0;
    kill_vec  = '0;
    if (rq_lsu_br_valid) clear_vec[rq_lsu_br_tag] = 1'b1;
    if (rq_lsu_br_valid && rq_lsu_br_mispredict) kill_vec[rq_lsu_br_tag] = 1'b1;
  end

  // A fence that clears leaves the front before this cycle's kill, flush and
  // allocation apply. Its completion follows in the next cycle.
  always_comb begin
    int kept;
    int older_loads;
    int older_stores;
    logic [RQ_LSU_KIND_W-1:0] kind;
    logic [MASK_W-1:0] mask;
    logic [RQ_LSU_FENCE_W-1:0] bits;

    next_rob = model_rob;
    next_mask = model_mask;
    next_pr = model_pr;
    next_pw = model_pw;
    next_sr = model_sr;
    next_lq_bound = model_lq_bound;
    next_sq_bound = model_sq_bound;
    next_count = model_count;
    overflow = 1'b0;

    if (front_clear) begin
      for (int i = 0; i < DEPTH - 1; i++) begin
        next_rob[i] = next_rob[i+1];
        next_mask[i] = next_mask[i+1];
        next_pr[i] = next_pr[i+1];
        next_pw[i] = next_pw[i+1];
        next_sr[i] = next_sr[i+1];
        next_lq_bound[i] = next_lq_bound[i+1];
        next_sq_bound[i] = next_sq_bound[i+1];
      end
      next_count--;
    end

    kept = 0;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < next_count && (next_mask[i] & kill_vec) == '0) begin
        next_rob[kept] = next_rob[i];
        next_mask[kept] = next_mask[i] & ~clear_vec;
        next_pr[kept] = next_pr[i];
        next_pw[kept] = next_pw[i];
        next_sr[kept] = next_sr[i];
        next_lq_bound[kept] = next_lq_bound[i];
        next_sq_bound[kept] = next_sq_bound[i];
        kept++;
      end
    end
    next_count   = rq_lsu_flush ? 0 : kept;

    older_loads  = 0;
    older_stores = 0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      kind = rq_lsu_alloc_kind[slot*RQ_LSU_KIND_W+:RQ_LSU_KIND_W];
      mask = rq_lsu_alloc_mask[slot*MASK_W+:MASK_W];
      bits = rq_lsu_alloc_fence[slot*RQ_LSU_FENCE_W+:RQ_LSU_FENCE_W];
      if (rq_lsu_alloc_valid[slot] && kind == RQ_LSU_KIND_FENCE && !rq_lsu_flush &&
          (mask & kill_vec) == '0) begin
        if (next_count < DEPTH) begin
          next_rob[next_count] = rq_lsu_alloc_rob_id[slot*ROB_ID_W+:ROB_ID_W];
          next_mask[next_count] = mask & ~clear_vec;
          next_pr[next_count] = bits[RQ_LSU_FENCE_PR];
          next_pw[next_count] = bits[RQ_LSU_FENCE_PW];
          next_sr[next_count] = bits[RQ_LSU_FENCE_SR];
          next_lq_bound[next_count] = rq_lq_tail + LQ_PTR_W'(older_loads);
          next_sq_bound[next_count] = rq_sq_tail + SQ_PTR_W'(older_stores);
          next_count++;
        end else begin
          overflow = 1'b1;
        end
      end
      if (rq_lsu_alloc_valid[slot] && kind == RQ_LSU_KIND_LOAD) older_loads++;
      if (rq_lsu_alloc_valid[slot] && kind == RQ_LSU_KIND_STORE) older_stores++;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count <= 0;
    end else begin
      model_rob <= next_rob;
      model_mask <= next_mask;
      model_pr <= next_pr;
      model_pw <= next_pw;
      model_sr <= next_sr;
      model_lq_bound <= next_lq_bound;
      model_sq_bound <= next_sq_bound;
      model_count <= next_count;
    end
  end

  // what the unit should show this cycle
  logic [FQ_PTR_W-1:0] unit_used;
  logic sr_expected;
  logic [LQ_PTR_W-1:0] sr_bound_expected;
  logic expect_cmp;
  logic [ROB_ID_W-1:0] expect_rob;

  assign front_ready = model_count > 0 &&
      (!model_pr[0] || rq_lq_head + LQ_PTR_W'(rq_lsu_cmt_loads) == model_lq_bound[0]) &&
      (!model_pw[0] || rq_sq_drain_ptr + SQ_PTR_W'(rq_drn_accept) == model_sq_bound[0]);
  assign front_clear = front_ready && !rq_lsu_flush && (model_mask[0] & kill_vec) == '0;
  assign unit_used = rq_drn_fq_tail - rq_drn_fq_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_cmp <= 1'b0;
      expect_rob <= '0;
    end else begin
      expect_cmp <= front_clear;
      expect_rob <= model_rob[0];
    end
  end

  always_comb begin
    sr_expected = 1'b0;
    sr_bound_expected = '0;
    for (int i = DEPTH - 1; i >= 0; i--) begin
      if (i < model_count && model_sr[i]) begin
        sr_expected = 1'b1;
        sr_bound_expected = model_lq_bound[i];
      end
    end
  end

  // fence queue
  a_fq_count :
  assert property (@(posedge clk) disable iff (!rst_n) unit_used + FQ_PTR_W'(rq_drn_cmp_valid) <= FENCES)
  else $error("fence queue holds more than %0d entries", FENCES);

  a_fq_count_model :
  assert property (@(posedge clk) disable iff (!rst_n) int'(unit_used) == model_count)
  else $error("fence queue count differs from the fences allocated and not yet completed");

  a_alloc_when_ok :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lsu_alloc_valid != '0 |-> rq_drn_alloc_ok)
  else $error("allocation while the fence queue is not ready");

  a_alloc_ok_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_drn_alloc_ok |-> unit_used + FQ_PTR_W'(rq_drn_cmp_valid) <= FENCES - SLOTS)
  else $error("fence queue ready with fewer than four free entries");

  a_model_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !overflow && model_count <= FENCES)
  else $error("more than %0d fences pending", FENCES);

  // completion
  a_fn_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_lsu_fn_cmp_valid |-> rq_lsu_fn_cmp_rob_id == expect_rob)
  else $error("fence completion is not the fence that cleared");

  a_fn_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lsu_fn_cmp_valid == expect_cmp)
  else $error("fence completion not in the cycle after its older loads, stores and fences allow");

  a_fn_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_lsu_fn_cmp_valid |-> rq_lsu_fn_cmp_cause == RQ_LSU_CAUSE_NONE)
  else $error("fence completion with a cause");

  // successor-read hold
  a_sr_pending :
  assert property (@(posedge clk) disable iff (!rst_n) rq_drn_sr_pending == sr_expected)
  else $error("successor-read pending differs from the pending fences");

  a_sr_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      sr_expected |-> rq_drn_sr_bound == sr_bound_expected)
  else $error("successor-read bound is not the oldest such fence's load bound");

endmodule

bind rq_lsu rq_lsu_drain_chk #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .SQ_ENTRIES(SQ_ENTRIES),
    .FENCES(FENCES),
    .PADDR_W(PADDR_W),
    .ROB_ID_W(ROB_ID_W)
) u_drain_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_lsu_br_valid(rq_lsu_br_valid),
    .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
    .rq_lsu_br_tag(rq_lsu_br_tag),
    .rq_lsu_flush(rq_lsu_flush),
    .rq_lsu_alloc_valid(u_drain.rq_lsu_alloc_valid),
    .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
    .rq_lsu_alloc_fence(rq_lsu_alloc_fence),
    .rq_lsu_alloc_rob_id(rq_lsu_alloc_rob_id),
    .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
    .rq_lq_tail(rq_lq_tail),
    .rq_lq_head(rq_lq_head),
    .rq_sq_tail(rq_sq_tail),
    .rq_sq_drain_ptr(rq_sq_drain_ptr),
    .rq_lsu_dc_st_valid(rq_lsu_dc_st_valid),
    .rq_lsu_dc_st_ready(rq_lsu_dc_st_ready),
    .rq_lsu_dc_st_addr(rq_lsu_dc_st_addr),
    .rq_lsu_dc_st_mask(rq_lsu_dc_st_mask),
    .rq_lsu_dc_st_data(rq_lsu_dc_st_data),
    .rq_drn_accept(rq_drn_accept),
    .rq_drn_alloc_ok(rq_drn_alloc_ok),
    .rq_drn_sr_pending(rq_drn_sr_pending),
    .rq_drn_sr_bound(rq_drn_sr_bound),
    .rq_lsu_fn_cmp_valid(rq_lsu_fn_cmp_valid),
    .rq_lsu_fn_cmp_rob_id(rq_lsu_fn_cmp_rob_id),
    .rq_lsu_fn_cmp_cause(rq_lsu_fn_cmp_cause),
    .rq_drn_fq_head(u_drain.rq_drn_fq_head_q),
    .rq_drn_fq_tail(u_drain.rq_drn_fq_tail_q),
    .rq_drn_cmp_valid(u_drain.rq_drn_cmp_valid_q),
    .rq_lsu_cmt_loads(rq_lsu_cmt_loads)
);
