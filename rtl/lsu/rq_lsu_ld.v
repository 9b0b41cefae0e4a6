// The load pipe takes one load a cycle through stages A, M and W into the
// writeback register. A takes either a new load from the issue port, whose
// address is added and checked, or a retry from the load queue with its stored
// address. M sends the cache request and checks for a fence hold while the
// forwarding unit searches the store queue, and W decides the outcome from
// registered state and the cache answer alone.
module rq_lsu_ld (
    clk,
    rst_n,
    rq_lsu_br_valid,
    rq_lsu_br_mispredict,
    rq_lsu_br_tag,
    rq_lsu_flush,
    rq_lsu_ld_valid,
    rq_lsu_ld_kill,
    rq_lsu_ld_lq_idx,
    rq_lsu_ld_tag,
    rq_lsu_ld_base,
    rq_lsu_ld_imm,
    rq_lsu_ld_size,
    rq_lsu_ld_signed,
    rq_lsu_ld_mask,
    rq_lq_retry_valid,
    rq_lq_retry_idx,
    rq_ld_a_idx,
    rq_lq_a_rob_id,
    rq_lq_a_sb,
    rq_lq_a_addr,
    rq_lq_a_size,
    rq_lq_a_signed,
    rq_lq_a_tag,
    rq_lq_a_mask,
    rq_fwd_a_age,
    rq_ld_m_sb,
    rq_ld_m_age,
    rq_ld_m_valid,
    rq_ld_m_idx,
    rq_ld_m_addr,
    rq_ld_m_bytes,
    rq_ld_m_fwd_valid,
    rq_ld_m_fwd_ptr,
    rq_fwd_m_hit,
    rq_fwd_m_full,
    rq_fwd_m_hot,
    rq_fwd_m_ptr,
    rq_drn_sr_pending,
    rq_drn_sr_bound,
    rq_lq_head,
    rq_ld_w_fwd_hot,
    rq_fwd_w_data,
    rq_ld_w_valid,
    rq_ld_w_idx,
    rq_ld_w_cancel,
    rq_ld_w_done,
    rq_ld_w_reason,
    rq_ld_w_wait_ptr,
    rq_lsu_dc_req_valid,
    rq_lsu_dc_req_addr,
    rq_lsu_dc_hit,
    rq_lsu_dc_miss,
    rq_lsu_dc_nack,
    rq_lsu_dc_data,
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
    rq_ld_evt_fwd,
    rq_ld_evt_miss,
    rq_ld_evt_nack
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
  localparam XLEN = RQ_LSU_XLEN;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam TAG_W = RQ_LSU_TAG_W;
  localparam BYTES = RQ_LSU_DW_BYTES;
  localparam OFF_W = RQ_LSU_DW_OFF_W;
  localparam HIGH_W = XLEN - PADDR_W;

  input wire clk;
  input wire rst_n;

  // branch and flush
  input wire rq_lsu_br_valid;
  input wire rq_lsu_br_mispredict;
  input wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input wire rq_lsu_flush;

  // new load from the issue port
  input wire rq_lsu_ld_valid;
  input wire rq_lsu_ld_kill;
  input wire [LQ_IDX_W-1:0] rq_lsu_ld_lq_idx;
  input wire [TAG_W-1:0] rq_lsu_ld_tag;
  input wire [XLEN-1:0] rq_lsu_ld_base;
  input wire [RQ_LSU_IMM_W-1:0] rq_lsu_ld_imm;
  input wire [RQ_LSU_SIZE_W-1:0] rq_lsu_ld_size;
  input wire rq_lsu_ld_signed;
  input wire [MASK_W-1:0] rq_lsu_ld_mask;

  // retry and entry read in A
  input wire rq_lq_retry_valid;
  input wire [LQ_IDX_W-1:0] rq_lq_retry_idx;
  output wire [LQ_IDX_W-1:0] rq_ld_a_idx;
  input wire [ROB_ID_W-1:0] rq_lq_a_rob_id;
  input wire [SQ_PTR_W-1:0] rq_lq_a_sb;
  input wire [PADDR_W-1:0] rq_lq_a_addr;
  input wire [RQ_LSU_SIZE_W-1:0] rq_lq_a_size;
  input wire rq_lq_a_signed;
  input wire [TAG_W-1:0] rq_lq_a_tag;
  input wire [MASK_W-1:0] rq_lq_a_mask;
  input wire [SQ_ENTRIES-1:0] rq_fwd_a_age;

  // M stage
  output wire [SQ_PTR_W-1:0] rq_ld_m_sb;
  output wire [SQ_ENTRIES-1:0] rq_ld_m_age;
  output wire rq_ld_m_valid;
  output wire [LQ_IDX_W-1:0] rq_ld_m_idx;
  output wire [PADDR_W-1:0] rq_ld_m_addr;
  output wire [BYTES-1:0] rq_ld_m_bytes;
  output wire rq_ld_m_fwd_valid;
  output wire [SQ_PTR_W-1:0] rq_ld_m_fwd_ptr;
  input wire rq_fwd_m_hit;
  input wire rq_fwd_m_full;
  input wire [SQ_ENTRIES-1:0] rq_fwd_m_hot;
  input wire [SQ_PTR_W-1:0] rq_fwd_m_ptr;
  input wire rq_drn_sr_pending;
  input wire [LQ_PTR_W-1:0] rq_drn_sr_bound;
  input wire [LQ_PTR_W-1:0] rq_lq_head;

  // W stage
  output wire [SQ_ENTRIES-1:0] rq_ld_w_fwd_hot;
  input wire [XLEN-1:0] rq_fwd_w_data;
  output wire rq_ld_w_valid;
  output wire [LQ_IDX_W-1:0] rq_ld_w_idx;
  output wire rq_ld_w_cancel;
  output wire rq_ld_w_done;
  output reg [RQ_LSU_WAIT_W-1:0] rq_ld_w_reason;
  output wire [SQ_PTR_W-1:0] rq_ld_w_wait_ptr;

  // cache
  output wire rq_lsu_dc_req_valid;
  output wire [DW_ADDR_W-1:0] rq_lsu_dc_req_addr;
  input wire rq_lsu_dc_hit;
  input wire rq_lsu_dc_miss;
  input wire rq_lsu_dc_nack;
  input wire [XLEN-1:0] rq_lsu_dc_data;

  // results to the core
  output wire rq_lsu_cancel_valid;
  output wire [TAG_W-1:0] rq_lsu_cancel_tag;
  output wire rq_lsu_wake_valid;
  output wire [TAG_W-1:0] rq_lsu_wake_tag;
  output wire rq_lsu_wb_valid;
  output wire [TAG_W-1:0] rq_lsu_wb_tag;
  output wire [XLEN-1:0] rq_lsu_wb_data;
  output wire rq_lsu_ld_cmp_valid;
  output wire [ROB_ID_W-1:0] rq_lsu_ld_cmp_rob_id;
  output wire [RQ_LSU_CAUSE_W-1:0] rq_lsu_ld_cmp_cause;
  output wire [XLEN-1:0] rq_lsu_ld_cmp_addr;

  // events
  output wire rq_ld_evt_fwd;
  output wire rq_ld_evt_miss;
  output wire rq_ld_evt_nack;

  // byte lanes of an access within its doubleword
  function [BYTES-1:0] lane_mask;
    input [RQ_LSU_SIZE_W-1:0] size;
    input [OFF_W-1:0] offset;
    reg [BYTES-1:0] lanes;
    begin
      case (size)
        RQ_LSU_SIZE_B:  lanes = 8'h01;
        RQ_LSU_SIZE_H:  lanes = 8'h03;
        RQ_LSU_SIZE_W4: lanes = 8'h0f;
        default:        lanes = 8'hff;
      endcase
      lane_mask = lanes << offset;
    end
  endfunction

  // branch inputs of the previous cycle
  reg rq_ld_br_clear_q;
  reg rq_ld_br_kill_q;
  reg [RQ_LSU_CKPT_W-1:0] rq_ld_br_tag_q;
  reg rq_ld_flush_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ld_br_clear_q <= 1'b0;
      rq_ld_br_kill_q <= 1'b0;
      rq_ld_br_tag_q <= {RQ_LSU_CKPT_W{1'b0}};
      rq_ld_flush_q <= 1'b0;
    end else begin
      rq_ld_br_clear_q <= rq_lsu_br_valid & ~rq_lsu_br_mispredict;
      rq_ld_br_kill_q <= rq_lsu_br_valid & rq_lsu_br_mispredict;
      rq_ld_br_tag_q <= rq_lsu_br_tag;
      rq_ld_flush_q <= rq_lsu_flush;
    end
  end

  wire rq_ld_br_clear = rq_lsu_br_valid & ~rq_lsu_br_mispredict;
  wire rq_ld_br_kill = rq_lsu_br_valid & rq_lsu_br_mispredict;
  wire [MASK_W-1:0] rq_ld_br_bit = {{(MASK_W - 1) {1'b0}}, 1'b1} << rq_lsu_br_tag;
  wire [MASK_W-1:0] rq_ld_br_bit_q = {{(MASK_W - 1) {1'b0}}, 1'b1} << rq_ld_br_tag_q;
  wire [MASK_W-1:0] rq_ld_br_clear_bits = rq_ld_br_clear ? rq_ld_br_bit : {MASK_W{1'b0}};
  wire [MASK_W-1:0] rq_ld_br_clear_bits_q = rq_ld_br_clear_q ? rq_ld_br_bit_q : {MASK_W{1'b0}};

  // A: pick the op
  wire rq_ld_a_new = rq_lsu_ld_valid & ~rq_lsu_ld_kill;
  wire rq_ld_a_retry = rq_lq_retry_valid;

  assign rq_ld_a_idx = rq_ld_a_retry ? rq_lq_retry_idx : rq_lsu_ld_lq_idx;

  wire [TAG_W-1:0] rq_ld_a_tag = rq_ld_a_retry ? rq_lq_a_tag : rq_lsu_ld_tag;
  wire [RQ_LSU_SIZE_W-1:0] rq_ld_a_size = rq_ld_a_retry ? rq_lq_a_size : rq_lsu_ld_size;
  wire rq_ld_a_signed = rq_ld_a_retry ? rq_lq_a_signed : rq_lsu_ld_signed;
  wire [MASK_W-1:0] rq_ld_a_mask_in = rq_ld_a_retry ? rq_lq_a_mask : rq_lsu_ld_mask;

  // A: branch mask
  // The op in A was issued or picked a cycle ago with a mask that had not yet
  // seen that cycle's branch inputs, so they apply here as well.
  wire [MASK_W-1:0] rq_ld_a_mask_old = rq_ld_a_mask_in & ~rq_ld_br_clear_bits_q;
  wire [MASK_W-1:0] rq_ld_a_mask = rq_ld_a_mask_old & ~rq_ld_br_clear_bits;
  wire rq_ld_a_kill = rq_ld_flush_q | rq_lsu_flush
                    | (rq_ld_br_kill_q & |(rq_ld_a_mask_in & rq_ld_br_bit_q))
                    | (rq_ld_br_kill & |(rq_ld_a_mask_old & rq_ld_br_bit));
  wire rq_ld_a_live = (rq_ld_a_new | rq_ld_a_retry) & ~rq_ld_a_kill;

  // A: address add and checks
  wire [XLEN-1:0] rq_ld_a_sum;
  wire rq_ld_a_misalign;
  wire rq_ld_a_fault;

  rq_lsu_agu #(
      .PADDR_W(PADDR_W)
  ) u_agu (
      .rq_agu_base(rq_lsu_ld_base),
      .rq_agu_imm(rq_lsu_ld_imm),
      .rq_agu_size(rq_lsu_ld_size),
      .rq_agu_sum(rq_ld_a_sum),
      .rq_agu_misalign(rq_ld_a_misalign),
      .rq_agu_fault(rq_ld_a_fault)
  );

  wire [XLEN-1:0] rq_ld_a_addr = rq_ld_a_retry ? {{HIGH_W{1'b0}}, rq_lq_a_addr} : rq_ld_a_sum;
  wire [BYTES-1:0] rq_ld_a_bytes = lane_mask(rq_ld_a_size, rq_ld_a_addr[OFF_W-1:0]);

  wire rq_ld_a_exc = ~rq_ld_a_retry & (rq_ld_a_misalign | rq_ld_a_fault);
  wire [RQ_LSU_CAUSE_W-1:0] rq_ld_a_cause = ~rq_ld_a_exc ? RQ_LSU_CAUSE_NONE
                                          : rq_ld_a_misalign ? RQ_LSU_CAUSE_LD_MISALIGN
                                          : RQ_LSU_CAUSE_LD_FAULT;

  // A to M
  reg rq_ld_m_valid_q;
  reg rq_ld_m_exc_q;
  reg rq_ld_m_retry_q;
  reg [RQ_LSU_CAUSE_W-1:0] rq_ld_m_cause_q;
  reg [LQ_IDX_W-1:0] rq_ld_m_idx_q;
  reg [XLEN-1:0] rq_ld_m_addr_q;
  reg [BYTES-1:0] rq_ld_m_bytes_q;
  reg [RQ_LSU_SIZE_W-1:0] rq_ld_m_size_q;
  reg rq_ld_m_signed_q;
  reg [TAG_W-1:0] rq_ld_m_tag_q;
  reg [ROB_ID_W-1:0] rq_ld_m_rob_id_q;
  reg [MASK_W-1:0] rq_ld_m_mask_q;
  reg [SQ_PTR_W-1:0] rq_ld_m_sb_q;
  reg [SQ_ENTRIES-1:0] rq_ld_m_age_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ld_m_valid_q <= 1'b0;
      rq_ld_m_exc_q   <= 1'b0;
      rq_ld_m_retry_q <= 1'b0;
      rq_ld_m_cause_q <= RQ_LSU_CAUSE_NONE;
      rq_ld_m_mask_q  <= {MASK_W{1'b0}};
    end else begin
      rq_ld_m_valid_q <= rq_ld_a_live & ~rq_ld_a_exc;
      rq_ld_m_exc_q   <= rq_ld_a_live & rq_ld_a_exc;
      rq_ld_m_retry_q <= rq_ld_a_retry;
      rq_ld_m_cause_q <= rq_ld_a_cause;
      rq_ld_m_mask_q  <= rq_ld_a_mask;
    end
  end

  always @(posedge clk) begin
    rq_ld_m_idx_q <= rq_ld_a_idx;
    rq_ld_m_addr_q <= rq_ld_a_addr;
    rq_ld_m_bytes_q <= rq_ld_a_bytes;
    rq_ld_m_size_q <= rq_ld_a_size;
    rq_ld_m_signed_q <= rq_ld_a_signed;
    rq_ld_m_tag_q <= rq_ld_a_tag;
    rq_ld_m_rob_id_q <= rq_lq_a_rob_id;
    rq_ld_m_sb_q <= rq_lq_a_sb;
    rq_ld_m_age_q <= rq_fwd_a_age;
  end

  // M: cache request and search
  assign rq_ld_m_valid = rq_ld_m_valid_q;
  assign rq_ld_m_idx = rq_ld_m_idx_q;
  assign rq_ld_m_addr = rq_ld_m_addr_q[PADDR_W-1:0];
  assign rq_ld_m_bytes = rq_ld_m_bytes_q;
  assign rq_ld_m_sb = rq_ld_m_sb_q;
  assign rq_ld_m_age = rq_ld_m_age_q;
  assign rq_ld_m_fwd_valid = rq_ld_m_valid_q & rq_fwd_m_hit & rq_fwd_m_full;
  assign rq_ld_m_fwd_ptr = rq_fwd_m_ptr;

  assign rq_lsu_dc_req_valid = rq_ld_m_valid_q;
  assign rq_lsu_dc_req_addr = rq_ld_m_addr_q[PADDR_W-1:OFF_W];

  // M: fence hold
  // Both sides are measured from the load-queue head. The bound may sit at
  // the tail of a full queue, one past the last index, so its distance keeps
  // the wrap bit.
  wire [LQ_IDX_W-1:0] rq_ld_m_dist = rq_ld_m_idx_q - rq_lq_head[LQ_IDX_W-1:0];
  wire [LQ_PTR_W-1:0] rq_ld_m_bound_dist = rq_drn_sr_bound - rq_lq_head;
  wire rq_ld_m_hold = rq_drn_sr_pending & ({1'b0, rq_ld_m_dist} >= rq_ld_m_bound_dist);

  // M: branch mask
  wire rq_ld_m_kill = rq_lsu_flush | (rq_ld_br_kill & |(rq_ld_m_mask_q & rq_ld_br_bit));
  wire [MASK_W-1:0] rq_ld_m_mask = rq_ld_m_mask_q & ~rq_ld_br_clear_bits;

  // M to W
  reg rq_ld_w_live_q;
  reg rq_ld_w_exc_q;
  reg rq_ld_w_retry_q;
  reg [RQ_LSU_CAUSE_W-1:0] rq_ld_w_cause_q;
  reg rq_ld_w_hold_q;
  reg rq_ld_w_fwd_hit_q;
  reg rq_ld_w_fwd_full_q;
  reg [SQ_PTR_W-1:0] rq_ld_w_fwd_ptr_q;
  reg [SQ_ENTRIES-1:0] rq_ld_w_fwd_hot_q;
  reg [LQ_IDX_W-1:0] rq_ld_w_idx_q;
  reg [XLEN-1:0] rq_ld_w_addr_q;
  reg [RQ_LSU_SIZE_W-1:0] rq_ld_w_size_q;
  reg rq_ld_w_signed_q;
  reg [TAG_W-1:0] rq_ld_w_tag_q;
  reg [ROB_ID_W-1:0] rq_ld_w_rob_id_q;
  reg [MASK_W-1:0] rq_ld_w_mask_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ld_w_live_q <= 1'b0;
      rq_ld_w_exc_q <= 1'b0;
      rq_ld_w_hold_q <= 1'b0;
      rq_ld_w_fwd_hit_q <= 1'b0;
      rq_ld_w_fwd_full_q <= 1'b0;
      rq_ld_w_retry_q <= 1'b0;
      rq_ld_w_cause_q <= RQ_LSU_CAUSE_NONE;
      rq_ld_w_mask_q <= {MASK_W{1'b0}};
    end else begin
      rq_ld_w_live_q <= (rq_ld_m_valid_q | rq_ld_m_exc_q) & ~rq_ld_m_kill;
      rq_ld_w_exc_q <= rq_ld_m_exc_q;
      rq_ld_w_hold_q <= rq_ld_m_hold;
      rq_ld_w_fwd_hit_q <= rq_fwd_m_hit;
      rq_ld_w_fwd_full_q <= rq_fwd_m_full;
      rq_ld_w_retry_q <= rq_ld_m_retry_q;
      rq_ld_w_cause_q <= rq_ld_m_cause_q;
      rq_ld_w_mask_q <= rq_ld_m_mask;
    end
  end

  always @(posedge clk) begin
    rq_ld_w_fwd_ptr_q <= rq_fwd_m_ptr;
    rq_ld_w_fwd_hot_q <= rq_fwd_m_hot;
    rq_ld_w_idx_q <= rq_ld_m_idx_q;
    rq_ld_w_addr_q <= rq_ld_m_addr_q;
    rq_ld_w_size_q <= rq_ld_m_size_q;
    rq_ld_w_signed_q <= rq_ld_m_signed_q;
    rq_ld_w_tag_q <= rq_ld_m_tag_q;
    rq_ld_w_rob_id_q <= rq_ld_m_rob_id_q;
  end

  // W: outcome of the pass
  wire rq_ld_w_clean = rq_ld_w_live_q & ~rq_ld_w_exc_q;
  wire rq_ld_w_fault = rq_ld_w_live_q & rq_ld_w_exc_q;
  wire rq_ld_w_fwd = rq_ld_w_fwd_hit_q & rq_ld_w_fwd_full_q;
  wire rq_ld_w_complete = rq_ld_w_clean & ~rq_ld_w_hold_q
                        & (rq_ld_w_fwd_hit_q ? rq_ld_w_fwd_full_q : rq_lsu_dc_hit);
  wire rq_ld_w_has_dest = |rq_ld_w_tag_q;

  always @* begin
    if (rq_ld_w_hold_q) rq_ld_w_reason = RQ_LSU_WAIT_FENCE;
    else if (rq_ld_w_fwd_hit_q) rq_ld_w_reason = RQ_LSU_WAIT_STORE;
    else if (rq_lsu_dc_miss) rq_ld_w_reason = RQ_LSU_WAIT_LINE;
    else rq_ld_w_reason = RQ_LSU_WAIT_ANY;
  end

  // W: queue update
  // A mispredict or flush in W takes the pass away from the queue, which
  // kills the entry in the same cycle. The core outputs below are left alone.
  wire rq_ld_w_kill = rq_lsu_flush | (rq_ld_br_kill & |(rq_ld_w_mask_q & rq_ld_br_bit));

  assign rq_ld_w_valid = rq_ld_w_live_q & ~rq_ld_w_kill;
  assign rq_ld_w_idx = rq_ld_w_idx_q;
  assign rq_ld_w_cancel = rq_ld_w_clean & ~rq_ld_w_complete & ~rq_ld_w_kill;
  assign rq_ld_w_done = (rq_ld_w_fault | rq_ld_w_complete) & ~rq_ld_w_kill;
  assign rq_ld_w_wait_ptr = rq_ld_w_fwd_ptr_q;
  assign rq_ld_w_fwd_hot = rq_ld_w_fwd_hot_q;

  // W: core outputs
  assign rq_lsu_cancel_valid = rq_ld_w_live_q & ~rq_ld_w_retry_q & ~rq_ld_w_complete;
  assign rq_lsu_cancel_tag = rq_ld_w_tag_q;
  assign rq_lsu_wake_valid = rq_ld_w_complete & rq_ld_w_retry_q & rq_ld_w_has_dest;
  assign rq_lsu_wake_tag = rq_ld_w_tag_q;
  assign rq_lsu_ld_cmp_valid = rq_ld_w_fault | rq_ld_w_complete;
  assign rq_lsu_ld_cmp_rob_id = rq_ld_w_rob_id_q;
  assign rq_lsu_ld_cmp_cause = rq_ld_w_cause_q;
  assign rq_lsu_ld_cmp_addr = rq_ld_w_addr_q;

  assign rq_ld_evt_fwd = rq_ld_w_complete & rq_ld_w_fwd;
  assign rq_ld_evt_miss = rq_ld_w_clean & rq_lsu_dc_miss;
  assign rq_ld_evt_nack = rq_ld_w_clean & rq_lsu_dc_nack;

  // W: align and extend
  wire [XLEN-1:0] rq_ld_w_raw = rq_ld_w_fwd_hit_q ? rq_fwd_w_data : rq_lsu_dc_data;
  wire [XLEN-1:0] rq_ld_w_shifted = rq_ld_w_raw >> {rq_ld_w_addr_q[OFF_W-1:0], 3'b000};

  reg  [XLEN-1:0] rq_ld_w_data;

  always @* begin
    case (rq_ld_w_size_q)
      RQ_LSU_SIZE_B:
      rq_ld_w_data = {{(XLEN - 8) {rq_ld_w_signed_q & rq_ld_w_shifted[7]}}, rq_ld_w_shifted[7:0]};
      RQ_LSU_SIZE_H:
      rq_ld_w_data = {
        {(XLEN - 16) {rq_ld_w_signed_q & rq_ld_w_shifted[15]}}, rq_ld_w_shifted[15:0]
      };
      RQ_LSU_SIZE_W4:
      rq_ld_w_data = {
        {(XLEN - 32) {rq_ld_w_signed_q & rq_ld_w_shifted[31]}}, rq_ld_w_shifted[31:0]
      };
      default: rq_ld_w_data = rq_ld_w_shifted;
    endcase
  end

  // W to WB
  // The writeback register is never killed or flushed. The core may commit a
  // load in the cycle after its completion and flush in that same cycle, and
  // the register write must still happen.
  reg rq_ld_wb_valid_q;
  reg [TAG_W-1:0] rq_ld_wb_tag_q;
  reg [XLEN-1:0] rq_ld_wb_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ld_wb_valid_q <= 1'b0;
    end else begin
      rq_ld_wb_valid_q <= rq_ld_w_complete & rq_ld_w_has_dest;
    end
  end

  always @(posedge clk) begin
    if (rq_ld_w_complete) begin
      rq_ld_wb_tag_q  <= rq_ld_w_tag_q;
      rq_ld_wb_data_q <= rq_ld_w_data;
    end
  end

  assign rq_lsu_wb_valid = rq_ld_wb_valid_q;
  assign rq_lsu_wb_tag   = rq_ld_wb_tag_q;
  assign rq_lsu_wb_data  = rq_ld_wb_data_q;

endmodule
