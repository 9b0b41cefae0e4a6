// Load-store unit, top-level wiring
module rq_lsu (
    clk,
    rst_n,
    rq_lsu_alloc_valid,
    rq_lsu_alloc_ready,
    rq_lsu_alloc_kind,
    rq_lsu_alloc_fence,
    rq_lsu_alloc_rob_id,
    rq_lsu_alloc_mask,
    rq_lsu_alloc_lq_idx,
    rq_lsu_alloc_sq_idx,
    rq_lsu_ld_valid,
    rq_lsu_ld_kill,
    rq_lsu_ld_lq_idx,
    rq_lsu_ld_tag,
    rq_lsu_ld_base,
    rq_lsu_ld_imm,
    rq_lsu_ld_size,
    rq_lsu_ld_signed,
    rq_lsu_ld_mask,
    rq_lsu_ld_slot_free,
    rq_lsu_st_valid,
    rq_lsu_st_kill,
    rq_lsu_st_sq_idx,
    rq_lsu_st_base,
    rq_lsu_st_imm,
    rq_lsu_st_data,
    rq_lsu_st_size,
    rq_lsu_st_mask,
    rq_lsu_cmt_loads,
    rq_lsu_cmt_stores,
    rq_lsu_br_valid,
    rq_lsu_br_mispredict,
    rq_lsu_br_tag,
    rq_lsu_flush,
    rq_lsu_cancel_valid,
    rq_lsu_cancel_tag,
    rq_lsu_wake_valid,
    rq_lsu_wake_tag,
    rq_lsu_wb_valid,
    rq_lsu_wb_tag,
    rq_lsu_wb_data,
    rq_lsu_ld_cmp_valid,
    rq_lsu_ld_cmp_rob_id,
    rq_lsu_ld_cmp_cause,
    rq_lsu_ld_cmp_addr,
    rq_lsu_st_cmp_valid,
    rq_lsu_st_cmp_rob_id,
    rq_lsu_st_cmp_cause,
    rq_lsu_st_cmp_addr,
    rq_lsu_fn_cmp_valid,
    rq_lsu_fn_cmp_rob_id,
    rq_lsu_fn_cmp_cause,
    rq_lsu_viol_valid,
    rq_lsu_viol_rob_id,
    rq_lsu_evt_fwd,
    rq_lsu_evt_viol_st,
    rq_lsu_evt_viol_ld,
    rq_lsu_evt_miss,
    rq_lsu_evt_nack,
    rq_lsu_evt_retry,
    rq_lsu_evt_fence_hold,
    rq_lsu_evt_stall_lq,
    rq_lsu_evt_stall_sq,
    rq_lsu_evt_stall_fq,
    rq_lsu_dc_req_valid,
    rq_lsu_dc_req_addr,
    rq_lsu_dc_hit,
    rq_lsu_dc_miss,
    rq_lsu_dc_nack,
    rq_lsu_dc_data,
    rq_lsu_dc_refill_valid,
    rq_lsu_dc_refill_line,
    rq_lsu_dc_inv_valid,
    rq_lsu_dc_inv_line,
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
  localparam FQ_PTR_W = $clog2(FENCES) + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam LINE_W = PADDR_W - RQ_LSU_LINE_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam XLEN = RQ_LSU_XLEN;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam TAG_W = RQ_LSU_TAG_W;
  localparam BYTES = RQ_LSU_DW_BYTES;

  // A fence queue outside 4 to 32 entries, or not a power of two, names a
  // module that does not exist, so elaboration stops.
  localparam FENCES_LEGAL = FENCES >= 4 && FENCES <= 32 && (FENCES & (FENCES - 1)) == 0;

  generate
    if (!FENCES_LEGAL) begin : g_fences_illegal
      rq_lsu_fences_not_supported u_fences_not_supported ();
    end
  endgenerate

  input wire clk;
  input wire rst_n;

  // allocation
  input wire [SLOTS-1:0] rq_lsu_alloc_valid;
  output wire rq_lsu_alloc_ready;
  input wire [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input wire [SLOTS*RQ_LSU_FENCE_W-1:0] rq_lsu_alloc_fence;
  input wire [SLOTS*ROB_ID_W-1:0] rq_lsu_alloc_rob_id;
  input wire [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  output wire [SLOTS*LQ_IDX_W-1:0] rq_lsu_alloc_lq_idx;
  output wire [SLOTS*SQ_IDX_W-1:0] rq_lsu_alloc_sq_idx;

  // load input
  input wire rq_lsu_ld_valid;
  input wire rq_lsu_ld_kill;
  input wire [LQ_IDX_W-1:0] rq_lsu_ld_lq_idx;
  input wire [TAG_W-1:0] rq_lsu_ld_tag;
  input wire [XLEN-1:0] rq_lsu_ld_base;
  input wire [RQ_LSU_IMM_W-1:0] rq_lsu_ld_imm;
  input wire [RQ_LSU_SIZE_W-1:0] rq_lsu_ld_size;
  input wire rq_lsu_ld_signed;
  input wire [MASK_W-1:0] rq_lsu_ld_mask;
  output wire rq_lsu_ld_slot_free;

  // store input
  input wire rq_lsu_st_valid;
  input wire rq_lsu_st_kill;
  input wire [SQ_IDX_W-1:0] rq_lsu_st_sq_idx;
  input wire [XLEN-1:0] rq_lsu_st_base;
  input wire [RQ_LSU_IMM_W-1:0] rq_lsu_st_imm;
  input wire [XLEN-1:0] rq_lsu_st_data;
  input wire [RQ_LSU_SIZE_W-1:0] rq_lsu_st_size;
  input wire [MASK_W-1:0] rq_lsu_st_mask;

  // commit, branch and flush
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_loads;
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_stores;
  input wire rq_lsu_br_valid;
  input wire rq_lsu_br_mispredict;
  input wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input wire rq_lsu_flush;

  // load results
  output wire rq_lsu_cancel_valid;
  output wire [TAG_W-1:0] rq_lsu_cancel_tag;
  output wire rq_lsu_wake_valid;
  output wire [TAG_W-1:0] rq_lsu_wake_tag;
  output wire rq_lsu_wb_valid;
  output wire [TAG_W-1:0] rq_lsu_wb_tag;
  output wire [XLEN-1:0] rq_lsu_wb_data;

  // completions and violation report
  output wire rq_lsu_ld_cmp_valid;
  output wire [ROB_ID_W-1:0] rq_lsu_ld_cmp_rob_id;
  output wire [RQ_LSU_CAUSE_W-1:0] rq_lsu_ld_cmp_cause;
  output wire [XLEN-1:0] rq_lsu_ld_cmp_addr;
  output wire rq_lsu_st_cmp_valid;
  output wire [ROB_ID_W-1:0] rq_lsu_st_cmp_rob_id;
  output wire [RQ_LSU_CAUSE_W-1:0] rq_lsu_st_cmp_cause;
  output wire [XLEN-1:0] rq_lsu_st_cmp_addr;
  output wire rq_lsu_fn_cmp_valid;
  output wire [ROB_ID_W-1:0] rq_lsu_fn_cmp_rob_id;
  output wire [RQ_LSU_CAUSE_W-1:0] rq_lsu_fn_cmp_cause;
  output wire rq_lsu_viol_valid;
  output wire [ROB_ID_W-1:0] rq_lsu_viol_rob_id;

  // events
  output wire rq_lsu_evt_fwd;
  output wire rq_lsu_evt_viol_st;
  output wire rq_lsu_evt_viol_ld;
  output wire rq_lsu_evt_miss;
  output wire rq_lsu_evt_nack;
  output wire rq_lsu_evt_retry;
  output wire rq_lsu_evt_fence_hold;
  output wire rq_lsu_evt_stall_lq;
  output wire rq_lsu_evt_stall_sq;
  output wire rq_lsu_evt_stall_fq;

  // cache
  output wire rq_lsu_dc_req_valid;
  output wire [DW_ADDR_W-1:0] rq_lsu_dc_req_addr;
  input wire rq_lsu_dc_hit;
  input wire rq_lsu_dc_miss;
  input wire rq_lsu_dc_nack;
  input wire [XLEN-1:0] rq_lsu_dc_data;
  input wire rq_lsu_dc_refill_valid;
  input wire [LINE_W-1:0] rq_lsu_dc_refill_line;
  input wire rq_lsu_dc_inv_valid;
  input wire [LINE_W-1:0] rq_lsu_dc_inv_line;
  output wire rq_lsu_dc_st_valid;
  input wire rq_lsu_dc_st_ready;
  output wire [DW_ADDR_W-1:0] rq_lsu_dc_st_addr;
  output wire [BYTES-1:0] rq_lsu_dc_st_mask;
  output wire [XLEN-1:0] rq_lsu_dc_st_data;

  // load queue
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

  // store queue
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

  // forwarding search
  wire [SQ_ENTRIES-1:0] rq_fwd_a_age;
  wire rq_fwd_m_hit;
  wire rq_fwd_m_full;
  wire [SQ_ENTRIES-1:0] rq_fwd_m_hot;
  wire [SQ_PTR_W-1:0] rq_fwd_m_ptr;
  wire [XLEN-1:0] rq_fwd_w_data;

  // load pipe
  wire [LQ_IDX_W-1:0] rq_ld_a_idx;
  wire [SQ_PTR_W-1:0] rq_ld_m_sb;
  wire [SQ_ENTRIES-1:0] rq_ld_m_age;
  wire rq_ld_m_valid;
  wire [LQ_IDX_W-1:0] rq_ld_m_idx;
  wire [PADDR_W-1:0] rq_ld_m_addr;
  wire [BYTES-1:0] rq_ld_m_bytes;
  wire rq_ld_m_fwd_valid;
  wire [SQ_PTR_W-1:0] rq_ld_m_fwd_ptr;
  wire [SQ_ENTRIES-1:0] rq_ld_w_fwd_hot;
  wire rq_ld_w_valid;
  wire [LQ_IDX_W-1:0] rq_ld_w_idx;
  wire rq_ld_w_cancel;
  wire rq_ld_w_done;
  wire [RQ_LSU_WAIT_W-1:0] rq_ld_w_reason;
  wire [SQ_PTR_W-1:0] rq_ld_w_wait_ptr;
  wire rq_ld_evt_fwd;
  wire rq_ld_evt_miss;
  wire rq_ld_evt_nack;

  // store pipe
  wire [SQ_IDX_W-1:0] rq_st_a_idx;
  wire rq_st_a_wr_valid;
  wire [DW_ADDR_W-1:0] rq_st_a_wr_addr;
  wire [BYTES-1:0] rq_st_a_wr_bytes;
  wire [XLEN-1:0] rq_st_a_wr_data;
  wire rq_st_m_valid;
  wire [DW_ADDR_W-1:0] rq_st_m_addr;
  wire [BYTES-1:0] rq_st_m_bytes;
  wire [SQ_PTR_W-1:0] rq_st_m_ptr;
  wire [LQ_PTR_W-1:0] rq_st_m_lb;

  // drain and fences
  wire rq_drn_accept;
  wire rq_drn_alloc_ok;
  wire rq_drn_sr_pending;
  wire [LQ_PTR_W-1:0] rq_drn_sr_bound;

  assign rq_lsu_alloc_ready = rq_lq_alloc_ok & rq_sq_alloc_ok & rq_drn_alloc_ok;
  assign rq_lsu_ld_slot_free = rq_lq_slot_free;
  assign rq_lsu_viol_valid = rq_lq_viol_valid;
  assign rq_lsu_viol_rob_id = rq_lq_viol_rob_id;
  assign rq_lsu_evt_viol_st = rq_lq_viol_st;
  assign rq_lsu_evt_viol_ld = rq_lq_viol_ld;
  assign rq_lsu_evt_fwd = rq_ld_evt_fwd;
  assign rq_lsu_evt_miss = rq_ld_evt_miss;
  assign rq_lsu_evt_nack = rq_ld_evt_nack;
  assign rq_lsu_evt_retry = rq_lq_evt_retry;
  assign rq_lsu_evt_fence_hold = rq_lq_evt_fence_hold;

  // Every queue counts as full in cycle 0, when the ready registers are still
  // low, and the reset itself keeps the stall events low.
  assign rq_lsu_evt_stall_lq = rst_n & rq_lsu_alloc_valid[0] & ~rq_lq_alloc_ok;
  assign rq_lsu_evt_stall_sq = rst_n & rq_lsu_alloc_valid[0] & ~rq_sq_alloc_ok;
  assign rq_lsu_evt_stall_fq = rst_n & rq_lsu_alloc_valid[0] & ~rq_drn_alloc_ok;

  // allocation slot positions
  wire [SLOTS*LQ_PTR_W-1:0] rq_slot_lq_ptr;
  wire [SLOTS*SQ_PTR_W-1:0] rq_slot_sq_ptr;
  wire [SLOTS*FQ_PTR_W-1:0] rq_slot_fence_rank;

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
      .rq_lsu_alloc_valid(rq_lsu_alloc_valid & {SLOTS{rq_lsu_alloc_ready}}),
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
      .rq_lsu_alloc_valid(rq_lsu_alloc_valid & {SLOTS{rq_lsu_alloc_ready}}),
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

  rq_lsu_fwd #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .PADDR_W(PADDR_W)
  ) u_fwd (
      .rq_lq_a_sb(rq_lq_a_sb),
      .rq_sq_drain_ptr(rq_sq_drain_ptr),
      .rq_fwd_a_age(rq_fwd_a_age),
      .rq_ld_m_age(rq_ld_m_age),
      .rq_ld_m_sb(rq_ld_m_sb),
      .rq_ld_m_addr(rq_ld_m_addr),
      .rq_ld_m_bytes(rq_ld_m_bytes),
      .rq_sq_addr_valid(rq_sq_addr_valid),
      .rq_sq_addr(rq_sq_addr),
      .rq_sq_bytes(rq_sq_bytes),
      .rq_fwd_m_hit(rq_fwd_m_hit),
      .rq_fwd_m_full(rq_fwd_m_full),
      .rq_fwd_m_hot(rq_fwd_m_hot),
      .rq_fwd_m_ptr(rq_fwd_m_ptr),
      .rq_ld_w_fwd_hot(rq_ld_w_fwd_hot),
      .rq_sq_data(rq_sq_data),
      .rq_fwd_w_data(rq_fwd_w_data)
  );

  rq_lsu_ld #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .PADDR_W(PADDR_W),
      .ROB_ID_W(ROB_ID_W)
  ) u_ld (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_br_valid(rq_lsu_br_valid),
      .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
      .rq_lsu_br_tag(rq_lsu_br_tag),
      .rq_lsu_flush(rq_lsu_flush),
      .rq_lsu_ld_valid(rq_lsu_ld_valid),
      .rq_lsu_ld_kill(rq_lsu_ld_kill),
      .rq_lsu_ld_lq_idx(rq_lsu_ld_lq_idx),
      .rq_lsu_ld_tag(rq_lsu_ld_tag),
      .rq_lsu_ld_base(rq_lsu_ld_base),
      .rq_lsu_ld_imm(rq_lsu_ld_imm),
      .rq_lsu_ld_size(rq_lsu_ld_size),
      .rq_lsu_ld_signed(rq_lsu_ld_signed),
      .rq_lsu_ld_mask(rq_lsu_ld_mask),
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
      .rq_fwd_a_age(rq_fwd_a_age),
      .rq_ld_m_sb(rq_ld_m_sb),
      .rq_ld_m_age(rq_ld_m_age),
      .rq_ld_m_valid(rq_ld_m_valid),
      .rq_ld_m_idx(rq_ld_m_idx),
      .rq_ld_m_addr(rq_ld_m_addr),
      .rq_ld_m_bytes(rq_ld_m_bytes),
      .rq_ld_m_fwd_valid(rq_ld_m_fwd_valid),
      .rq_ld_m_fwd_ptr(rq_ld_m_fwd_ptr),
      .rq_fwd_m_hit(rq_fwd_m_hit),
      .rq_fwd_m_full(rq_fwd_m_full),
      .rq_fwd_m_hot(rq_fwd_m_hot),
      .rq_fwd_m_ptr(rq_fwd_m_ptr),
      .rq_drn_sr_pending(rq_drn_sr_pending),
      .rq_drn_sr_bound(rq_drn_sr_bound),
      .rq_lq_head(rq_lq_head),
      .rq_ld_w_fwd_hot(rq_ld_w_fwd_hot),
      .rq_fwd_w_data(rq_fwd_w_data),
      .rq_ld_w_valid(rq_ld_w_valid),
      .rq_ld_w_idx(rq_ld_w_idx),
      .rq_ld_w_cancel(rq_ld_w_cancel),
      .rq_ld_w_done(rq_ld_w_done),
      .rq_ld_w_reason(rq_ld_w_reason),
      .rq_ld_w_wait_ptr(rq_ld_w_wait_ptr),
      .rq_lsu_dc_req_valid(rq_lsu_dc_req_valid),
      .rq_lsu_dc_req_addr(rq_lsu_dc_req_addr),
      .rq_lsu_dc_hit(rq_lsu_dc_hit),
      .rq_lsu_dc_miss(rq_lsu_dc_miss),
      .rq_lsu_dc_nack(rq_lsu_dc_nack),
      .rq_lsu_dc_data(rq_lsu_dc_data),
      .rq_lsu_cancel_valid(rq_lsu_cancel_valid),
      .rq_lsu_cancel_tag(rq_lsu_cancel_tag),
      .rq_lsu_wake_valid(rq_lsu_wake_valid),
      .rq_lsu_wake_tag(rq_lsu_wake_tag),
      .rq_lsu_wb_valid(rq_lsu_wb_valid),
      .rq_lsu_wb_tag(rq_lsu_wb_tag),
      .rq_lsu_wb_data(rq_lsu_wb_data),
      .rq_lsu_ld_cmp_valid(rq_lsu_ld_cmp_valid),
      .rq_lsu_ld_cmp_rob_id(rq_lsu_ld_cmp_rob_id),
      .rq_lsu_ld_cmp_cause(rq_lsu_ld_cmp_cause),
      .rq_lsu_ld_cmp_addr(rq_lsu_ld_cmp_addr),
      .rq_ld_evt_fwd(rq_ld_evt_fwd),
      .rq_ld_evt_miss(rq_ld_evt_miss),
      .rq_ld_evt_nack(rq_ld_evt_nack)
  );

  rq_lsu_st #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .PADDR_W(PADDR_W),
      .ROB_ID_W(ROB_ID_W)
  ) u_st (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_br_valid(rq_lsu_br_valid),
      .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
      .rq_lsu_br_tag(rq_lsu_br_tag),
      .rq_lsu_flush(rq_lsu_flush),
      .rq_lsu_st_valid(rq_lsu_st_valid),
      .rq_lsu_st_kill(rq_lsu_st_kill),
      .rq_lsu_st_sq_idx(rq_lsu_st_sq_idx),
      .rq_lsu_st_base(rq_lsu_st_base),
      .rq_lsu_st_imm(rq_lsu_st_imm),
      .rq_lsu_st_data(rq_lsu_st_data),
      .rq_lsu_st_size(rq_lsu_st_size),
      .rq_lsu_st_mask(rq_lsu_st_mask),
      .rq_st_a_idx(rq_st_a_idx),
      .rq_sq_a_rob_id(rq_sq_a_rob_id),
      .rq_sq_a_lb(rq_sq_a_lb),
      .rq_sq_a_wrap(rq_sq_a_wrap),
      .rq_st_a_wr_valid(rq_st_a_wr_valid),
      .rq_st_a_wr_addr(rq_st_a_wr_addr),
      .rq_st_a_wr_bytes(rq_st_a_wr_bytes),
      .rq_st_a_wr_data(rq_st_a_wr_data),
      .rq_st_m_valid(rq_st_m_valid),
      .rq_st_m_addr(rq_st_m_addr),
      .rq_st_m_bytes(rq_st_m_bytes),
      .rq_st_m_ptr(rq_st_m_ptr),
      .rq_st_m_lb(rq_st_m_lb),
      .rq_lsu_st_cmp_valid(rq_lsu_st_cmp_valid),
      .rq_lsu_st_cmp_rob_id(rq_lsu_st_cmp_rob_id),
      .rq_lsu_st_cmp_cause(rq_lsu_st_cmp_cause),
      .rq_lsu_st_cmp_addr(rq_lsu_st_cmp_addr)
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
      .rq_lsu_alloc_valid(rq_lsu_alloc_valid & {SLOTS{rq_lsu_alloc_ready}}),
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

endmodule
