// Branch prediction unit of the fetch front end.
// P0 holds the next block's PC, hashes it with the global history, reads the
// TAGE and BTB arrays and searches the micro-BTB for its next PC. In P1 the
// array data gives the block's first taken slot and next PC, which override
// P0's choice when they differ, and the block goes to the FTQ, the history,
// the return stack and the micro-BTB. Backend redirects and flushes are
// registered here and, with the IFU's early redirect, drive the fix bus in
// the apply cycle. The arrays' single ports go to the reset walk, then a
// training write, the first P0 read after a fix, a training read, and P0.
module rq_fe_bpu (
    clk,
    rst_n,
    rq_fe_reset_pc,
    rq_fe_walk_active,
    rq_fe_redirect_valid,
    rq_fe_redirect_ftq_id,
    rq_fe_redirect_slot,
    rq_fe_redirect_taken,
    rq_fe_redirect_pc,
    rq_fe_flush_valid,
    rq_fe_flush_ftq_id,
    rq_fe_flush_slot,
    rq_fe_flush_pc,
    rq_fe_ev_override,
    rq_fe_ev_early_redirect,
    rq_fe_ev_redirect,
    rq_fe_ev_flush,
    rq_fe_ev_stall_ftq,
    rq_fe_ev_stall_train,
    rq_fe_ev_stall_walk,
    rq_fe_ev_train_block,
    rq_fe_ev_array_write,
    rq_tage_rd_en,
    rq_tage_rd_idx0,
    rq_tage_rd_idx,
    rq_tage_rd_tag,
    rq_tage_p1_taken,
    rq_tage_p1_meta,
    rq_tage_tr_slot,
    rq_tage_tr_taken,
    rq_tage_tr_meta,
    rq_tage_tr_idx,
    rq_tage_tr_write,
    rq_tage_tr_apply,
    rq_tage_tr_apply_write,
    rq_tage_walk_en,
    rq_tage_walk_idx,
    rq_btb_rd_en,
    rq_btb_rd_idx,
    rq_btb_rd_tag,
    rq_btb_rd_start,
    rq_btb_p1_hit,
    rq_btb_p1_way,
    rq_btb_p1_type,
    rq_btb_p1_target,
    rq_btb_p1_cmp,
    rq_btb_p1_target_eq,
    rq_btb_wr_en,
    rq_btb_wr_kind,
    rq_btb_wr_slot,
    rq_btb_wr_way,
    rq_btb_wr_type,
    rq_btb_wr_target,
    rq_btb_walk_en,
    rq_btb_walk_idx,
    rq_ubtb_p0_pc,
    rq_ubtb_p0_taken,
    rq_ubtb_p0_target,
    rq_ubtb_p1_valid,
    rq_ubtb_p1_pc,
    rq_ubtb_p1_taken,
    rq_ubtb_p1_slot,
    rq_ubtb_p1_target,
    rq_ras_top_addr,
    rq_ras_p1_valid,
    rq_ras_p1_id,
    rq_ras_p1_op,
    rq_ras_p1_addr,
    rq_ras_fix_valid,
    rq_ras_fix_id,
    rq_ras_fix_op,
    rq_ras_fix_addr,
    rq_ras_tr_valid,
    rq_ras_tr_id,
    rq_ftq_p1_valid,
    rq_ftq_p1_start,
    rq_ftq_p1_oor,
    rq_ftq_p1_end,
    rq_ftq_p1_taken,
    rq_ftq_p1_target,
    rq_ftq_p1_hist_idx,
    rq_ftq_p1_hist_before,
    rq_ftq_p1_btb_hit,
    rq_ftq_p1_btb_way,
    rq_ftq_p1_btb_type,
    rq_ftq_p1_meta,
    rq_ftq_wr_id,
    rq_ftq_count,
    rq_ftq_fix_start,
    rq_ftq_fix_hist_before,
    rq_ftq_fix_btb_hit,
    rq_ftq_fix_btb_type,
    rq_ftq_fix_pd_type,
    rq_ftq_tr_valid,
    rq_ftq_tr_id,
    rq_ftq_tr_start,
    rq_ftq_tr_oor,
    rq_ftq_tr_pred_end,
    rq_ftq_tr_pred_taken,
    rq_ftq_tr_pred_target,
    rq_ftq_tr_hist_idx,
    rq_ftq_tr_btb_hit,
    rq_ftq_tr_btb_way,
    rq_ftq_tr_btb_type,
    rq_ftq_tr_meta,
    rq_ftq_tr_pd_type,
    rq_ftq_tr_fin_end,
    rq_ftq_tr_fin_taken,
    rq_ftq_tr_fin_target,
    rq_ftq_tr_pop,
    rq_bpu_fix_valid,
    rq_bpu_fix_flush,
    rq_bpu_fix_early,
    rq_bpu_fix_id,
    rq_bpu_fix_slot,
    rq_bpu_fix_taken,
    rq_bpu_fix_target,
    rq_bpu_fix_oor,
    rq_ifu_p1_valid,
    rq_ifu_p1_start,
    rq_ifu_p1_oor,
    rq_ifu_p1_id,
    rq_ifu_er_valid,
    rq_ifu_er_id,
    rq_ifu_er_slot,
    rq_ifu_er_taken,
    rq_ifu_er_target,
    rq_ifu_er_oor,
    rq_ifu_er_type,
    rq_ifu_er_cause,
    rq_ibuf_clear
);

  `include "rq_fe_defs.vh"

  parameter PC_W = 40;
  parameter FTQ_ENTRIES = 32;
  parameter T0_ROWS = 1024;
  parameter TAGE_ROWS = 256;
  parameter BTB_SETS = 256;

  localparam VPC_W = PC_W - 2;
  localparam CHUNK_W = VPC_W - RQ_FE_SLOT_W;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam CNT_W = ID_W + 1;
  localparam N0 = $clog2(T0_ROWS);
  localparam NT = $clog2(TAGE_ROWS);
  localparam NS = $clog2(BTB_SETS);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam XLEN = RQ_FE_XLEN;
  localparam TABLES = RQ_FE_TAGE_TABLES;
  localparam HIST_W = RQ_FE_HIST_W;
  localparam TAGS_W = RQ_FE_TAGS_W;
  localparam META_W = RQ_FE_META_W;
  localparam TYPE_W = RQ_FE_TYPE_W;
  localparam WAY_W = RQ_FE_BTB_WAY_W;
  localparam KIND_W = RQ_FE_BTB_KIND_W;
  localparam BTB_TAG_W = RQ_FE_BTB_TAG_W;
  localparam OP_W = RQ_FE_RAS_OP_W;
  localparam CAUSE_W = RQ_FE_ER_CAUSES;
  localparam PATTERNS = 1 << SLOTS;

  localparam [N0-1:0] WALK_LAST = {N0{1'b1}};
  localparam [CNT_W-1:0] FTQ_SIZE = FTQ_ENTRIES;
  localparam [CNT_W-1:0] CNT_ONE = 1;
  localparam [ID_W-1:0] ID_ONE = 1;
  localparam [SLOT_W-1:0] LAST_SLOT = {SLOT_W{1'b1}};
  localparam [VPC_W-1:0] VPC_ONE = 1;

  input wire clk;
  input wire rst_n;

  // reset and walk
  // PCs are multiples of four, so the two low bits of every PC input go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [XLEN-1:0] rq_fe_reset_pc;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire rq_fe_walk_active;

  // backend
  input wire rq_fe_redirect_valid;
  input wire [ID_W-1:0] rq_fe_redirect_ftq_id;
  input wire [SLOT_W-1:0] rq_fe_redirect_slot;
  input wire rq_fe_redirect_taken;
  input wire [XLEN-1:0] rq_fe_redirect_pc;
  input wire rq_fe_flush_valid;
  input wire [ID_W-1:0] rq_fe_flush_ftq_id;
  input wire [SLOT_W-1:0] rq_fe_flush_slot;
  input wire [XLEN-1:0] rq_fe_flush_pc;

  // events
  output wire rq_fe_ev_override;
  output wire [CAUSE_W-1:0] rq_fe_ev_early_redirect;
  output wire rq_fe_ev_redirect;
  output wire rq_fe_ev_flush;
  output wire rq_fe_ev_stall_ftq;
  output wire rq_fe_ev_stall_train;
  output wire rq_fe_ev_stall_walk;
  output wire rq_fe_ev_train_block;
  output wire rq_fe_ev_array_write;

  // TAGE
  output wire rq_tage_rd_en;
  output wire [N0-1:0] rq_tage_rd_idx0;
  output wire [TABLES*NT-1:0] rq_tage_rd_idx;
  output wire [TAGS_W-1:0] rq_tage_rd_tag;
  input wire [SLOTS-1:0] rq_tage_p1_taken;
  input wire [SLOTS*META_W-1:0] rq_tage_p1_meta;
  output wire [SLOTS-1:0] rq_tage_tr_slot;
  output wire [SLOTS-1:0] rq_tage_tr_taken;
  output wire [SLOTS*META_W-1:0] rq_tage_tr_meta;
  output wire [TABLES*NT-1:0] rq_tage_tr_idx;
  input wire rq_tage_tr_write;
  output wire rq_tage_tr_apply;
  output wire rq_tage_tr_apply_write;
  output wire rq_tage_walk_en;
  output wire [N0-1:0] rq_tage_walk_idx;

  // BTB
  output wire rq_btb_rd_en;
  output wire [NS-1:0] rq_btb_rd_idx;
  output wire [BTB_TAG_W-1:0] rq_btb_rd_tag;
  output wire [SLOT_W-1:0] rq_btb_rd_start;
  input wire [SLOTS-1:0] rq_btb_p1_hit;
  input wire [SLOTS*WAY_W-1:0] rq_btb_p1_way;
  input wire [SLOTS*TYPE_W-1:0] rq_btb_p1_type;
  input wire [SLOTS*VPC_W-1:0] rq_btb_p1_target;
  output wire [VPC_W-1:0] rq_btb_p1_cmp;
  input wire [SLOTS-1:0] rq_btb_p1_target_eq;
  output wire rq_btb_wr_en;
  output wire [KIND_W-1:0] rq_btb_wr_kind;
  output wire [SLOT_W-1:0] rq_btb_wr_slot;
  output wire [WAY_W-1:0] rq_btb_wr_way;
  output wire [TYPE_W-1:0] rq_btb_wr_type;
  output wire [VPC_W-1:0] rq_btb_wr_target;
  output wire rq_btb_walk_en;
  output wire [NS-1:0] rq_btb_walk_idx;

  // micro-BTB
  output wire [VPC_W-1:0] rq_ubtb_p0_pc;
  input wire rq_ubtb_p0_taken;
  input wire [VPC_W-1:0] rq_ubtb_p0_target;
  output wire rq_ubtb_p1_valid;
  output wire [VPC_W-1:0] rq_ubtb_p1_pc;
  output wire rq_ubtb_p1_taken;
  output wire [SLOT_W-1:0] rq_ubtb_p1_slot;
  output wire [VPC_W-1:0] rq_ubtb_p1_target;

  // return stack
  input wire [VPC_W-1:0] rq_ras_top_addr;
  output wire rq_ras_p1_valid;
  output wire [ID_W-1:0] rq_ras_p1_id;
  output wire [OP_W-1:0] rq_ras_p1_op;
  output wire [VPC_W-1:0] rq_ras_p1_addr;
  output wire rq_ras_fix_valid;
  output wire [ID_W-1:0] rq_ras_fix_id;
  output wire [OP_W-1:0] rq_ras_fix_op;
  output wire [VPC_W-1:0] rq_ras_fix_addr;
  output wire rq_ras_tr_valid;
  output wire [ID_W-1:0] rq_ras_tr_id;

  // FTQ write
  output wire rq_ftq_p1_valid;
  output wire [VPC_W-1:0] rq_ftq_p1_start;
  output wire rq_ftq_p1_oor;
  output wire [SLOT_W-1:0] rq_ftq_p1_end;
  output wire rq_ftq_p1_taken;
  output wire [VPC_W-1:0] rq_ftq_p1_target;
  output wire [HIST_W-1:0] rq_ftq_p1_hist_idx;
  output wire [HIST_W-1:0] rq_ftq_p1_hist_before;
  output wire [SLOTS-1:0] rq_ftq_p1_btb_hit;
  output wire [SLOTS*WAY_W-1:0] rq_ftq_p1_btb_way;
  output wire [SLOTS*TYPE_W-1:0] rq_ftq_p1_btb_type;
  output wire [SLOTS*META_W-1:0] rq_ftq_p1_meta;
  input wire [ID_W-1:0] rq_ftq_wr_id;
  input wire [CNT_W-1:0] rq_ftq_count;

  // FTQ fixed block
  input wire [VPC_W-1:0] rq_ftq_fix_start;
  input wire [HIST_W-1:0] rq_ftq_fix_hist_before;
  input wire [SLOTS-1:0] rq_ftq_fix_btb_hit;
  input wire [SLOTS*TYPE_W-1:0] rq_ftq_fix_btb_type;
  input wire [SLOTS*TYPE_W-1:0] rq_ftq_fix_pd_type;

  // FTQ train port
  input wire rq_ftq_tr_valid;
  input wire [ID_W-1:0] rq_ftq_tr_id;
  input wire [VPC_W-1:0] rq_ftq_tr_start;
  input wire rq_ftq_tr_oor;
  input wire [SLOT_W-1:0] rq_ftq_tr_pred_end;
  input wire rq_ftq_tr_pred_taken;
  input wire [VPC_W-1:0] rq_ftq_tr_pred_target;
  input wire [HIST_W-1:0] rq_ftq_tr_hist_idx;
  input wire [SLOTS-1:0] rq_ftq_tr_btb_hit;
  input wire [SLOTS*WAY_W-1:0] rq_ftq_tr_btb_way;
  input wire [SLOTS*TYPE_W-1:0] rq_ftq_tr_btb_type;
  input wire [SLOTS*META_W-1:0] rq_ftq_tr_meta;
  input wire [SLOTS*TYPE_W-1:0] rq_ftq_tr_pd_type;
  input wire [SLOT_W-1:0] rq_ftq_tr_fin_end;
  input wire rq_ftq_tr_fin_taken;
  input wire [VPC_W-1:0] rq_ftq_tr_fin_target;
  output wire rq_ftq_tr_pop;

  // fix bus
  output wire rq_bpu_fix_valid;
  output wire rq_bpu_fix_flush;
  output wire rq_bpu_fix_early;
  output wire [ID_W-1:0] rq_bpu_fix_id;
  output wire [SLOT_W-1:0] rq_bpu_fix_slot;
  output wire rq_bpu_fix_taken;
  output wire [VPC_W-1:0] rq_bpu_fix_target;
  output wire rq_bpu_fix_oor;

  // fetch
  output wire rq_ifu_p1_valid;
  output wire [VPC_W-1:0] rq_ifu_p1_start;
  output wire rq_ifu_p1_oor;
  output wire [ID_W-1:0] rq_ifu_p1_id;
  input wire rq_ifu_er_valid;
  input wire [ID_W-1:0] rq_ifu_er_id;
  input wire [SLOT_W-1:0] rq_ifu_er_slot;
  input wire rq_ifu_er_taken;
  input wire [VPC_W-1:0] rq_ifu_er_target;
  input wire rq_ifu_er_oor;
  input wire [TYPE_W-1:0] rq_ifu_er_type;
  input wire [CAUSE_W-1:0] rq_ifu_er_cause;
  output wire rq_ibuf_clear;

  integer slot;
  integer pattern;

  // return-stack action of a branch type
  function [OP_W-1:0] stack_op;
    input [TYPE_W-1:0] branch_type;
    begin
      case (branch_type)
        RQ_FE_TYPE_CALL, RQ_FE_TYPE_ICALL: stack_op = RQ_FE_RAS_PUSH;
        RQ_FE_TYPE_RET: stack_op = RQ_FE_RAS_POP;
        RQ_FE_TYPE_RETCALL: stack_op = RQ_FE_RAS_POPPUSH;
        default: stack_op = RQ_FE_RAS_NONE;
      endcase
    end
  endfunction

  // history after a block, with a 0 for each known cond it passed and its
  // last bit when it ends at a known cond
  function [HIST_W-1:0] hist_add;
    input [HIST_W-1:0] hist;
    input [SLOT_W:0] zeros;
    input last_valid;
    input last_bit;
    reg [HIST_W-1:0] shifted;
    begin
      shifted  = hist << zeros;
      hist_add = last_valid ? {shifted[HIST_W-2:0], last_bit} : shifted;
    end
  endfunction

  // reset walk
  reg rq_bpu_walk_active_q;
  reg rq_bpu_walk_run_q;
  reg [N0-1:0] rq_bpu_walk_idx_q;

  wire rq_bpu_walk_last = rq_bpu_walk_run_q & (rq_bpu_walk_idx_q == WALK_LAST);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_bpu_walk_active_q <= 1'b1;
      rq_bpu_walk_run_q    <= 1'b0;
      rq_bpu_walk_idx_q    <= {N0{1'b0}};
    end else begin
      if (rq_bpu_walk_last) begin
        rq_bpu_walk_active_q <= 1'b0;
        rq_bpu_walk_run_q    <= 1'b0;
      end else if (rq_bpu_walk_active_q) begin
        rq_bpu_walk_run_q <= 1'b1;
      end
      if (rq_bpu_walk_run_q) begin
        rq_bpu_walk_idx_q <= rq_bpu_walk_idx_q + {{(N0 - 1) {1'b0}}, 1'b1};
      end
    end
  end

  assign rq_fe_walk_active = rq_bpu_walk_active_q;
  assign rq_tage_walk_en   = rq_bpu_walk_run_q;
  assign rq_tage_walk_idx  = rq_bpu_walk_idx_q;
  assign rq_btb_walk_idx   = rq_bpu_walk_idx_q[NS-1:0];

  generate
    if (NS < N0) begin : g_btb_walk_short
      assign rq_btb_walk_en = rq_bpu_walk_run_q & ~(|rq_bpu_walk_idx_q[N0-1:NS]);
    end else begin : g_btb_walk_full
      assign rq_btb_walk_en = rq_bpu_walk_run_q;
    end
  endgenerate

  // backend redirect and flush
  reg rq_bpu_bk_valid_q;
  reg rq_bpu_bk_flush_q;
  reg [ID_W-1:0] rq_bpu_bk_id_q;
  reg [SLOT_W-1:0] rq_bpu_bk_slot_q;
  reg rq_bpu_bk_taken_q;
  reg [VPC_W-1:0] rq_bpu_bk_target_q;
  reg rq_bpu_bk_oor_q;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [XLEN-1:0] rq_bpu_bk_pc = rq_fe_flush_valid ? rq_fe_flush_pc : rq_fe_redirect_pc;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_bpu_bk_valid_q  <= 1'b0;
      rq_bpu_bk_flush_q  <= 1'b0;
      rq_bpu_bk_id_q     <= {ID_W{1'b0}};
      rq_bpu_bk_slot_q   <= {SLOT_W{1'b0}};
      rq_bpu_bk_taken_q  <= 1'b0;
      rq_bpu_bk_target_q <= {VPC_W{1'b0}};
      rq_bpu_bk_oor_q    <= 1'b0;
    end else begin
      rq_bpu_bk_valid_q  <= rq_fe_flush_valid | rq_fe_redirect_valid;
      rq_bpu_bk_flush_q  <= rq_fe_flush_valid;
      rq_bpu_bk_id_q     <= rq_fe_flush_valid ? rq_fe_flush_ftq_id : rq_fe_redirect_ftq_id;
      rq_bpu_bk_slot_q   <= rq_fe_flush_valid ? rq_fe_flush_slot : rq_fe_redirect_slot;
      rq_bpu_bk_taken_q  <= ~rq_fe_flush_valid & rq_fe_redirect_taken;
      rq_bpu_bk_target_q <= rq_bpu_bk_pc[PC_W-1:2];
      rq_bpu_bk_oor_q    <= |rq_bpu_bk_pc[XLEN-1:PC_W];
    end
  end

  // fix bus, flush first, then backend redirect, then early redirect
  wire rq_bpu_apply = rq_bpu_bk_valid_q | rq_ifu_er_valid;
  wire rq_bpu_apply_early = rq_ifu_er_valid & ~rq_bpu_bk_valid_q;
  wire rq_bpu_apply_flush = rq_bpu_bk_valid_q & rq_bpu_bk_flush_q;
  wire [ID_W-1:0] rq_bpu_fix_id_sel = rq_bpu_bk_valid_q ? rq_bpu_bk_id_q : rq_ifu_er_id;
  wire [SLOT_W-1:0] rq_bpu_fix_slot_sel = rq_bpu_bk_valid_q ? rq_bpu_bk_slot_q : rq_ifu_er_slot;
  wire rq_bpu_fix_taken_sel = rq_bpu_bk_valid_q ? rq_bpu_bk_taken_q : rq_ifu_er_taken;
  wire [VPC_W-1:0] rq_bpu_fix_target_sel = rq_bpu_bk_valid_q ? rq_bpu_bk_target_q :
      rq_ifu_er_target;
  wire rq_bpu_fix_oor_sel = rq_bpu_bk_valid_q ? rq_bpu_bk_oor_q : rq_ifu_er_oor;

  assign rq_bpu_fix_valid = rq_bpu_apply;
  assign rq_bpu_fix_flush = rq_bpu_apply_flush;
  assign rq_bpu_fix_early = rq_bpu_apply_early;
  assign rq_bpu_fix_id = rq_bpu_fix_id_sel;
  assign rq_bpu_fix_slot = rq_bpu_fix_slot_sel;
  assign rq_bpu_fix_taken = rq_bpu_fix_taken_sel;
  assign rq_bpu_fix_target = rq_bpu_fix_target_sel;
  assign rq_bpu_fix_oor = rq_bpu_fix_oor_sel;
  assign rq_ibuf_clear = rq_bpu_bk_valid_q;

  // predecoded type at the fixed slot, none for a flush
  wire [TYPE_W-1:0] rq_bpu_fix_pd_sel = rq_ftq_fix_pd_type[rq_bpu_fix_slot_sel*TYPE_W+:TYPE_W];
  wire [TYPE_W-1:0] rq_bpu_fix_type = rq_bpu_apply_flush ? RQ_FE_TYPE_NONE :
      rq_bpu_apply_early ? rq_ifu_er_type : rq_bpu_fix_pd_sel;

  // history after the fixed slot
  wire [SLOT_W-1:0] rq_bpu_fix_start_slot = rq_ftq_fix_start[SLOT_W-1:0];
  reg [SLOT_W:0] rq_bpu_fix_zeros;

  always @(*) begin
    rq_bpu_fix_zeros = {(SLOT_W + 1) {1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if ((slot[SLOT_W-1:0] >= rq_bpu_fix_start_slot) &&
          (slot[SLOT_W-1:0] < rq_bpu_fix_slot_sel) && rq_ftq_fix_btb_hit[slot] &&
          (rq_ftq_fix_btb_type[slot*TYPE_W+:TYPE_W] == RQ_FE_TYPE_COND)) begin
        rq_bpu_fix_zeros = rq_bpu_fix_zeros + {{SLOT_W{1'b0}}, 1'b1};
      end
    end
  end

  wire [HIST_W-1:0] rq_bpu_fix_hist = hist_add(
      rq_ftq_fix_hist_before,
      rq_bpu_fix_zeros,
      rq_bpu_fix_type == RQ_FE_TYPE_COND,
      rq_bpu_fix_taken_sel
  );

  // return stack repair
  assign rq_ras_fix_valid = rq_bpu_apply;
  assign rq_ras_fix_id = rq_bpu_fix_id_sel;
  assign rq_ras_fix_op = stack_op(rq_bpu_fix_type);
  assign rq_ras_fix_addr = {rq_ftq_fix_start[VPC_W-1:SLOT_W], rq_bpu_fix_slot_sel} + VPC_ONE;

  // FTQ entries left after the fix
  // These are the fixed block and the older ones, less the block itself when
  // a flush at its start slot drops it.
  wire [ID_W-1:0] rq_bpu_fix_younger = rq_ftq_wr_id - rq_bpu_fix_id_sel - ID_ONE;
  wire rq_bpu_fix_drops = rq_bpu_apply_flush & (rq_bpu_fix_slot_sel == rq_bpu_fix_start_slot);
  wire [CNT_W-1:0] rq_bpu_fix_count = rq_ftq_count - {1'b0, rq_bpu_fix_younger} -
      {{ID_W{1'b0}}, rq_bpu_fix_drops};

  // P0
  reg [VPC_W-1:0] rq_bpu_p0_pc_q;
  reg rq_bpu_p0_oor_q;
  reg rq_bpu_p0_stop_q;
  reg rq_bpu_p0_first_q;
  reg rq_bpu_p1_valid_q;
  reg [HIST_W-1:0] rq_bpu_hist_g_q;
  reg [HIST_W-1:0] rq_bpu_hist_gp_q;

  // PC and history of the block in P0
  wire [VPC_W-1:0] rq_bpu_p0_pc = rq_bpu_apply ? rq_bpu_fix_target_sel : rq_bpu_p0_pc_q;
  wire rq_bpu_p0_oor = rq_bpu_apply ? rq_bpu_fix_oor_sel : rq_bpu_p0_oor_q;
  wire [HIST_W-1:0] rq_bpu_p0_hist = rq_bpu_apply ? rq_ftq_fix_hist_before :
      rq_bpu_p1_valid_q ? rq_bpu_hist_g_q : rq_bpu_hist_gp_q;

  // FTQ room for the blocks in P0 and P1
  wire rq_bpu_room_run = (rq_ftq_count + {{ID_W{1'b0}}, rq_bpu_p1_valid_q}) < FTQ_SIZE;
  wire rq_bpu_room_fix = (rq_bpu_fix_count + CNT_ONE) <= FTQ_SIZE;
  wire rq_bpu_room = rq_bpu_apply ? rq_bpu_room_fix : rq_bpu_room_run;

  // port sharing
  wire rq_trn_rd_pend;
  wire rq_trn_wr_now;
  wire rq_bpu_p0_live = ~rq_bpu_walk_active_q & (rq_bpu_apply | ~rq_bpu_p0_stop_q);
  wire rq_bpu_p0_can = rq_bpu_p0_live & rq_bpu_room;
  wire rq_bpu_p0_first = (rq_bpu_apply | rq_bpu_p0_first_q) & rq_bpu_p0_can & ~rq_trn_wr_now;
  wire rq_trn_rd_grant = rq_trn_rd_pend & ~rq_bpu_p0_first;
  wire rq_bpu_train_hold = rq_trn_wr_now | rq_trn_rd_grant;
  wire rq_bpu_issue = rq_bpu_p0_can & ~rq_bpu_train_hold;

  // hashes
  wire [N0-1:0] rq_bpu_p0_idx0;
  wire [TABLES*NT-1:0] rq_bpu_p0_idx;
  wire [TAGS_W-1:0] rq_bpu_p0_tag;
  wire [NS-1:0] rq_bpu_p0_btb_idx;
  wire [BTB_TAG_W-1:0] rq_bpu_p0_btb_tag;

  rq_fe_bpu_hash #(
      .PC_W(PC_W),
      .T0_ROWS(T0_ROWS),
      .TAGE_ROWS(TAGE_ROWS),
      .BTB_SETS(BTB_SETS)
  ) u_p0_hash (
      .rq_hash_chunk(rq_bpu_p0_pc[VPC_W-1:SLOT_W]),
      .rq_hash_hist(rq_bpu_p0_hist),
      .rq_hash_idx0(rq_bpu_p0_idx0),
      .rq_hash_idx(rq_bpu_p0_idx),
      .rq_hash_tag(rq_bpu_p0_tag),
      .rq_hash_btb_idx(rq_bpu_p0_btb_idx),
      .rq_hash_btb_tag(rq_bpu_p0_btb_tag)
  );

  // array reads, P0 or training
  wire [N0-1:0] rq_trn_rd_idx0;
  wire [TABLES*NT-1:0] rq_trn_rd_idx;
  wire [TAGS_W-1:0] rq_trn_rd_tag;
  wire [NS-1:0] rq_trn_rd_btb_idx;
  wire [BTB_TAG_W-1:0] rq_trn_rd_btb_tag;
  wire [SLOT_W-1:0] rq_trn_rd_start;

  assign rq_tage_rd_en = rq_bpu_issue | rq_trn_rd_grant;
  assign rq_tage_rd_idx0 = rq_trn_rd_grant ? rq_trn_rd_idx0 : rq_bpu_p0_idx0;
  assign rq_tage_rd_idx = rq_trn_rd_grant ? rq_trn_rd_idx : rq_bpu_p0_idx;
  assign rq_tage_rd_tag = rq_trn_rd_grant ? rq_trn_rd_tag : rq_bpu_p0_tag;
  assign rq_btb_rd_en = rq_bpu_issue | rq_trn_rd_grant;
  assign rq_btb_rd_idx = rq_trn_rd_grant ? rq_trn_rd_btb_idx : rq_bpu_p0_btb_idx;
  assign rq_btb_rd_tag = rq_trn_rd_grant ? rq_trn_rd_btb_tag : rq_bpu_p0_btb_tag;
  assign rq_btb_rd_start = rq_trn_rd_grant ? rq_trn_rd_start : rq_bpu_p0_pc[SLOT_W-1:0];

  // next PC chosen in P0
  wire [CHUNK_W-1:0] rq_bpu_p0_chunk = rq_bpu_p0_pc[VPC_W-1:SLOT_W];
  wire [CHUNK_W-1:0] rq_bpu_p0_next_chunk = rq_bpu_p0_chunk + {{(CHUNK_W - 1) {1'b0}}, 1'b1};
  wire rq_bpu_p0_next_wrap = &rq_bpu_p0_chunk;
  wire [VPC_W-1:0] rq_bpu_p0_next_pc = rq_ubtb_p0_taken ? rq_ubtb_p0_target :
      {rq_bpu_p0_next_chunk, {SLOT_W{1'b0}}};
  wire rq_bpu_p0_next_oor = ~rq_ubtb_p0_taken & rq_bpu_p0_next_wrap;

  assign rq_ubtb_p0_pc = rq_bpu_p0_pc;

  // P1
  reg [VPC_W-1:0] rq_bpu_p1_pc_q;
  reg rq_bpu_p1_oor_q;
  reg [HIST_W-1:0] rq_bpu_p1_hist_q;
  reg [CHUNK_W-1:0] rq_bpu_p1_next_q;
  reg rq_bpu_p1_next_oor_q;

  wire rq_bpu_p1_live = rq_bpu_p1_valid_q & ~rq_bpu_apply;
  wire [SLOT_W-1:0] rq_bpu_p1_start = rq_bpu_p1_pc_q[SLOT_W-1:0];
  wire [CHUNK_W-1:0] rq_bpu_p1_chunk = rq_bpu_p1_pc_q[VPC_W-1:SLOT_W];

  // slot classes from the BTB, known before the directions
  reg [SLOTS-1:0] rq_bpu_p1_hit;
  reg [SLOTS-1:0] rq_bpu_p1_cond;
  reg [SLOTS-1:0] rq_bpu_p1_always;
  reg [SLOTS-1:0] rq_bpu_p1_ret;
  reg [SLOTS-1:0] rq_bpu_p1_eq;
  reg [SLOTS*VPC_W-1:0] rq_bpu_p1_slot_target;

  // one-bit compares with P0's choice
  wire rq_bpu_ras_eq = ~rq_bpu_p0_oor_q & (rq_ras_top_addr == rq_bpu_p0_pc_q);
  wire rq_bpu_seq_eq = (rq_bpu_p1_next_oor_q == rq_bpu_p0_oor_q) &
      (rq_bpu_p1_next_q == rq_bpu_p0_pc_q[VPC_W-1:SLOT_W]) &
      (rq_bpu_p0_pc_q[SLOT_W-1:0] == {SLOT_W{1'b0}});

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_bpu_p1_hit[slot] = rq_btb_p1_hit[slot] & ~rq_bpu_p1_oor_q &
          (slot[SLOT_W-1:0] >= rq_bpu_p1_start);
      rq_bpu_p1_cond[slot] = rq_bpu_p1_hit[slot] &
          (rq_btb_p1_type[slot*TYPE_W+:TYPE_W] == RQ_FE_TYPE_COND);
      rq_bpu_p1_always[slot] = rq_bpu_p1_hit[slot] &
          (rq_btb_p1_type[slot*TYPE_W+:TYPE_W] != RQ_FE_TYPE_COND);
      rq_bpu_p1_ret[slot] = (rq_btb_p1_type[slot*TYPE_W+:TYPE_W] == RQ_FE_TYPE_RET) |
          (rq_btb_p1_type[slot*TYPE_W+:TYPE_W] == RQ_FE_TYPE_RETCALL);
      rq_bpu_p1_eq[slot] = rq_bpu_p1_ret[slot] ? rq_bpu_ras_eq :
          (~rq_bpu_p0_oor_q & rq_btb_p1_target_eq[slot]);
      rq_bpu_p1_slot_target[slot*VPC_W+:VPC_W] = rq_bpu_p1_ret[slot] ? rq_ras_top_addr :
          rq_btb_p1_target[slot*VPC_W+:VPC_W];
    end
  end

  // override table
  // The TAGE directions arrive last. For each of their sixteen values the
  // match with P0's choice is worked out from the BTB classes and the one-bit
  // compares, and the directions only select the answer.
  reg [PATTERNS-1:0] rq_bpu_match_tab;
  reg [SLOTS-1:0] rq_bpu_tab_taken;
  reg rq_bpu_tab_match;

  always @(*) begin
    for (pattern = 0; pattern < PATTERNS; pattern = pattern + 1) begin
      rq_bpu_tab_taken = rq_bpu_p1_always | (rq_bpu_p1_cond & pattern[SLOTS-1:0]);
      rq_bpu_tab_match = rq_bpu_seq_eq;
      for (slot = SLOTS - 1; slot >= 0; slot = slot - 1) begin
        if (rq_bpu_tab_taken[slot]) begin
          rq_bpu_tab_match = rq_bpu_p1_eq[slot];
        end
      end
      rq_bpu_match_tab[pattern] = rq_bpu_tab_match;
    end
  end

  wire rq_bpu_match = rq_bpu_match_tab[rq_tage_p1_taken];
  wire rq_bpu_override = rq_bpu_p1_live & ~rq_bpu_p1_oor_q & ~rq_bpu_match;

  // first taken slot
  wire [SLOTS-1:0] rq_bpu_p1_taken = rq_bpu_p1_always | (rq_bpu_p1_cond & rq_tage_p1_taken);
  reg [SLOTS-1:0] rq_bpu_p1_first;
  reg [SLOTS-1:0] rq_bpu_p1_upto;
  reg [SLOT_W-1:0] rq_bpu_p1_end_taken;
  reg [VPC_W-1:0] rq_bpu_p1_taken_target;
  reg [TYPE_W-1:0] rq_bpu_p1_end_type;
  reg rq_bpu_p1_before;

  always @(*) begin
    rq_bpu_p1_before = 1'b0;
    rq_bpu_p1_end_taken = {SLOT_W{1'b0}};
    rq_bpu_p1_taken_target = {VPC_W{1'b0}};
    rq_bpu_p1_end_type = RQ_FE_TYPE_NONE;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_bpu_p1_upto[slot] = ~rq_bpu_p1_before;
      rq_bpu_p1_first[slot] = rq_bpu_p1_taken[slot] & ~rq_bpu_p1_before;
      rq_bpu_p1_before = rq_bpu_p1_before | rq_bpu_p1_taken[slot];
      rq_bpu_p1_end_taken = rq_bpu_p1_end_taken | ({SLOT_W{rq_bpu_p1_first[slot]}} &
          slot[SLOT_W-1:0]);
      rq_bpu_p1_taken_target = rq_bpu_p1_taken_target | ({VPC_W{rq_bpu_p1_first[slot]}} &
          rq_bpu_p1_slot_target[slot*VPC_W+:VPC_W]);
      rq_bpu_p1_end_type = rq_bpu_p1_end_type | ({TYPE_W{rq_bpu_p1_first[slot]}} &
          rq_btb_p1_type[slot*TYPE_W+:TYPE_W]);
    end
  end

  wire rq_bpu_p1_any = |rq_bpu_p1_taken;

  // final prediction
  // An out-of-range block is one instruction and not taken.
  wire [SLOT_W-1:0] rq_bpu_p1_end = rq_bpu_p1_oor_q ? rq_bpu_p1_start :
      rq_bpu_p1_any ? rq_bpu_p1_end_taken : LAST_SLOT;
  wire [VPC_W-1:0] rq_bpu_p1_seq_pc = {rq_bpu_p1_next_q, {SLOT_W{1'b0}}};
  wire [VPC_W-1:0] rq_bpu_p1_next_pc = rq_bpu_p1_any ? rq_bpu_p1_taken_target : rq_bpu_p1_seq_pc;
  wire rq_bpu_p1_next_oor = ~rq_bpu_p1_any & rq_bpu_p1_next_oor_q;
  wire rq_bpu_p1_end_cond = rq_bpu_p1_any & (rq_bpu_p1_end_type == RQ_FE_TYPE_COND);

  // history after the block
  reg [SLOT_W:0] rq_bpu_p1_zeros;

  always @(*) begin
    rq_bpu_p1_zeros = {(SLOT_W + 1) {1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (rq_bpu_p1_cond[slot] && rq_bpu_p1_upto[slot] && !rq_bpu_p1_first[slot]) begin
        rq_bpu_p1_zeros = rq_bpu_p1_zeros + {{SLOT_W{1'b0}}, 1'b1};
      end
    end
  end

  wire [HIST_W-1:0] rq_bpu_p1_hist_after = hist_add(
      rq_bpu_hist_g_q, rq_bpu_p1_zeros, rq_bpu_p1_end_cond, 1'b1
  );

  // push address, the end slot's word PC + 1
  wire [VPC_W-1:0] rq_bpu_p1_push = (rq_bpu_p1_end == LAST_SLOT) ? rq_bpu_p1_seq_pc :
      {rq_bpu_p1_chunk, rq_bpu_p1_end + {{(SLOT_W - 1) {1'b0}}, 1'b1}};

  // FTQ write
  assign rq_ftq_p1_valid = rq_bpu_p1_live;
  assign rq_ftq_p1_start = rq_bpu_p1_pc_q;
  assign rq_ftq_p1_oor = rq_bpu_p1_oor_q;
  assign rq_ftq_p1_end = rq_bpu_p1_end;
  assign rq_ftq_p1_taken = rq_bpu_p1_any;
  assign rq_ftq_p1_target = rq_bpu_p1_oor_q ? {VPC_W{1'b0}} : rq_bpu_p1_next_pc;
  assign rq_ftq_p1_hist_idx = rq_bpu_p1_hist_q;
  assign rq_ftq_p1_hist_before = rq_bpu_hist_g_q;
  assign rq_ftq_p1_btb_hit = rq_bpu_p1_hit;
  assign rq_ftq_p1_btb_way = rq_bpu_p1_oor_q ? {SLOTS * WAY_W{1'b0}} : rq_btb_p1_way;
  assign rq_ftq_p1_btb_type = rq_bpu_p1_oor_q ? {SLOTS * TYPE_W{1'b0}} : rq_btb_p1_type;
  assign rq_ftq_p1_meta = rq_bpu_p1_oor_q ? {SLOTS * META_W{1'b0}} : rq_tage_p1_meta;

  // return stack checkpoint and action
  assign rq_ras_p1_valid = rq_bpu_p1_live;
  assign rq_ras_p1_id = rq_ftq_wr_id;
  assign rq_ras_p1_op = rq_bpu_p1_any ? stack_op(rq_bpu_p1_end_type) : RQ_FE_RAS_NONE;
  assign rq_ras_p1_addr = rq_bpu_p1_push;

  // micro-BTB training
  assign rq_ubtb_p1_valid = rq_bpu_p1_live & ~rq_bpu_p1_oor_q;
  assign rq_ubtb_p1_pc = rq_bpu_p1_pc_q;
  assign rq_ubtb_p1_taken = rq_bpu_p1_any;
  assign rq_ubtb_p1_slot = rq_bpu_p1_end;
  assign rq_ubtb_p1_target = rq_bpu_p1_next_pc;

  // fetch
  assign rq_ifu_p1_valid = rq_bpu_p1_live;
  assign rq_ifu_p1_start = rq_bpu_p1_pc_q;
  assign rq_ifu_p1_oor = rq_bpu_p1_oor_q;
  assign rq_ifu_p1_id = rq_ftq_wr_id;

  assign rq_btb_p1_cmp = rq_bpu_p0_pc_q;

  // P0 and P1 registers
  // The override is the late select, so the P0 PC takes P1's next PC through
  // the last mux. Every other choice is settled before the array data.
  wire [VPC_W-1:0] rq_bpu_p0_pc_base = rq_bpu_issue ? rq_bpu_p0_next_pc : rq_bpu_p0_pc;
  wire rq_bpu_p0_oor_base = rq_bpu_issue ? rq_bpu_p0_next_oor : rq_bpu_p0_oor;
  wire [VPC_W-1:0] rq_bpu_p0_pc_next = rq_bpu_override ? rq_bpu_p1_next_pc : rq_bpu_p0_pc_base;
  wire rq_bpu_p0_oor_next = rq_bpu_override ? rq_bpu_p1_next_oor : rq_bpu_p0_oor_base;
  wire rq_bpu_p0_stop_base = (rq_bpu_issue & rq_bpu_p0_oor) | (~rq_bpu_apply & rq_bpu_p0_stop_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_bpu_p0_pc_q    <= {VPC_W{1'b0}};
      rq_bpu_p0_oor_q   <= 1'b0;
      rq_bpu_p0_stop_q  <= 1'b0;
      rq_bpu_p0_first_q <= 1'b0;
      rq_bpu_p1_valid_q <= 1'b0;
    end else if (rq_bpu_walk_last) begin
      rq_bpu_p0_pc_q    <= rq_fe_reset_pc[PC_W-1:2];
      rq_bpu_p0_oor_q   <= |rq_fe_reset_pc[XLEN-1:PC_W];
      rq_bpu_p0_stop_q  <= 1'b0;
      rq_bpu_p0_first_q <= 1'b0;
      rq_bpu_p1_valid_q <= 1'b0;
    end else begin
      rq_bpu_p0_pc_q    <= rq_bpu_p0_pc_next;
      rq_bpu_p0_oor_q   <= rq_bpu_p0_oor_next;
      rq_bpu_p0_stop_q  <= rq_bpu_p0_stop_base & ~rq_bpu_override;
      rq_bpu_p0_first_q <= (rq_bpu_apply | rq_bpu_p0_first_q) & ~rq_bpu_issue;
      rq_bpu_p1_valid_q <= rq_bpu_issue & ~rq_bpu_override;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_bpu_p1_pc_q       <= {VPC_W{1'b0}};
      rq_bpu_p1_oor_q      <= 1'b0;
      rq_bpu_p1_hist_q     <= {HIST_W{1'b0}};
      rq_bpu_p1_next_q     <= {CHUNK_W{1'b0}};
      rq_bpu_p1_next_oor_q <= 1'b0;
    end else if (rq_bpu_issue) begin
      rq_bpu_p1_pc_q       <= rq_bpu_p0_pc;
      rq_bpu_p1_oor_q      <= rq_bpu_p0_oor;
      rq_bpu_p1_hist_q     <= rq_bpu_p0_hist;
      rq_bpu_p1_next_q     <= rq_bpu_p0_next_chunk;
      rq_bpu_p1_next_oor_q <= rq_bpu_p0_next_wrap;
    end
  end

  // global history
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_bpu_hist_g_q  <= {HIST_W{1'b0}};
      rq_bpu_hist_gp_q <= {HIST_W{1'b0}};
    end else if (rq_bpu_apply) begin
      rq_bpu_hist_g_q  <= rq_bpu_fix_hist;
      rq_bpu_hist_gp_q <= rq_ftq_fix_hist_before;
    end else if (rq_bpu_p1_live) begin
      rq_bpu_hist_g_q  <= rq_bpu_p1_hist_after;
      rq_bpu_hist_gp_q <= rq_bpu_hist_g_q;
    end
  end

  // training
  wire rq_trn_ev_block;
  wire rq_trn_ev_write;

  rq_fe_bpu_train #(
      .PC_W(PC_W),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .T0_ROWS(T0_ROWS),
      .TAGE_ROWS(TAGE_ROWS),
      .BTB_SETS(BTB_SETS)
  ) u_train (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ftq_tr_valid(rq_ftq_tr_valid),
      .rq_ftq_tr_id(rq_ftq_tr_id),
      .rq_ftq_tr_start(rq_ftq_tr_start),
      .rq_ftq_tr_oor(rq_ftq_tr_oor),
      .rq_ftq_tr_pred_end(rq_ftq_tr_pred_end),
      .rq_ftq_tr_pred_taken(rq_ftq_tr_pred_taken),
      .rq_ftq_tr_pred_target(rq_ftq_tr_pred_target),
      .rq_ftq_tr_hist_idx(rq_ftq_tr_hist_idx),
      .rq_ftq_tr_btb_hit(rq_ftq_tr_btb_hit),
      .rq_ftq_tr_btb_way(rq_ftq_tr_btb_way),
      .rq_ftq_tr_btb_type(rq_ftq_tr_btb_type),
      .rq_ftq_tr_meta(rq_ftq_tr_meta),
      .rq_ftq_tr_pd_type(rq_ftq_tr_pd_type),
      .rq_ftq_tr_fin_end(rq_ftq_tr_fin_end),
      .rq_ftq_tr_fin_taken(rq_ftq_tr_fin_taken),
      .rq_ftq_tr_fin_target(rq_ftq_tr_fin_target),
      .rq_ftq_tr_pop(rq_ftq_tr_pop),
      .rq_ras_tr_valid(rq_ras_tr_valid),
      .rq_ras_tr_id(rq_ras_tr_id),
      .rq_tage_tr_slot(rq_tage_tr_slot),
      .rq_tage_tr_taken(rq_tage_tr_taken),
      .rq_tage_tr_meta(rq_tage_tr_meta),
      .rq_tage_tr_idx(rq_tage_tr_idx),
      .rq_tage_tr_write(rq_tage_tr_write),
      .rq_tage_tr_apply(rq_tage_tr_apply),
      .rq_tage_tr_apply_write(rq_tage_tr_apply_write),
      .rq_btb_wr_en(rq_btb_wr_en),
      .rq_btb_wr_kind(rq_btb_wr_kind),
      .rq_btb_wr_slot(rq_btb_wr_slot),
      .rq_btb_wr_way(rq_btb_wr_way),
      .rq_btb_wr_type(rq_btb_wr_type),
      .rq_btb_wr_target(rq_btb_wr_target),
      .rq_trn_rd_pend(rq_trn_rd_pend),
      .rq_trn_rd_grant(rq_trn_rd_grant),
      .rq_trn_wr_now(rq_trn_wr_now),
      .rq_trn_rd_idx0(rq_trn_rd_idx0),
      .rq_trn_rd_idx(rq_trn_rd_idx),
      .rq_trn_rd_tag(rq_trn_rd_tag),
      .rq_trn_rd_btb_idx(rq_trn_rd_btb_idx),
      .rq_trn_rd_btb_tag(rq_trn_rd_btb_tag),
      .rq_trn_rd_start(rq_trn_rd_start),
      .rq_trn_ev_block(rq_trn_ev_block),
      .rq_trn_ev_write(rq_trn_ev_write)
  );

  // events
  // Events are registered, so each is counted in the cycle after it happens.
  // The override and training events settle too late in the cycle to drive a
  // port directly.
  wire rq_bpu_p0_waits = rq_bpu_p0_live & ~rq_bpu_issue;

  reg rq_bpu_ev_override_q;
  reg [CAUSE_W-1:0] rq_bpu_ev_early_q;
  reg rq_bpu_ev_redirect_q;
  reg rq_bpu_ev_flush_q;
  reg rq_bpu_ev_stall_ftq_q;
  reg rq_bpu_ev_stall_train_q;
  reg rq_bpu_ev_train_block_q;
  reg rq_bpu_ev_array_write_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_bpu_ev_override_q    <= 1'b0;
      rq_bpu_ev_early_q       <= {CAUSE_W{1'b0}};
      rq_bpu_ev_redirect_q    <= 1'b0;
      rq_bpu_ev_flush_q       <= 1'b0;
      rq_bpu_ev_stall_ftq_q   <= 1'b0;
      rq_bpu_ev_stall_train_q <= 1'b0;
      rq_bpu_ev_train_block_q <= 1'b0;
      rq_bpu_ev_array_write_q <= 1'b0;
    end else begin
      rq_bpu_ev_override_q    <= rq_bpu_override;
      rq_bpu_ev_early_q       <= {CAUSE_W{rq_bpu_apply_early}} & rq_ifu_er_cause;
      rq_bpu_ev_redirect_q    <= rq_bpu_bk_valid_q & ~rq_bpu_bk_flush_q;
      rq_bpu_ev_flush_q       <= rq_bpu_apply_flush;
      rq_bpu_ev_stall_ftq_q   <= rq_bpu_p0_waits & ~rq_bpu_train_hold & ~rq_bpu_room;
      rq_bpu_ev_stall_train_q <= rq_bpu_p0_waits & rq_bpu_train_hold;
      rq_bpu_ev_train_block_q <= rq_trn_ev_block;
      rq_bpu_ev_array_write_q <= rq_trn_ev_write;
    end
  end

  assign rq_fe_ev_override = rq_bpu_ev_override_q;
  assign rq_fe_ev_early_redirect = rq_bpu_ev_early_q;
  assign rq_fe_ev_redirect = rq_bpu_ev_redirect_q;
  assign rq_fe_ev_flush = rq_bpu_ev_flush_q;
  assign rq_fe_ev_stall_ftq = rq_bpu_ev_stall_ftq_q;
  assign rq_fe_ev_stall_train = rq_bpu_ev_stall_train_q;
  assign rq_fe_ev_stall_walk = rq_bpu_walk_run_q;
  assign rq_fe_ev_train_block = rq_bpu_ev_train_block_q;
  assign rq_fe_ev_array_write = rq_bpu_ev_array_write_q;

endmodule
