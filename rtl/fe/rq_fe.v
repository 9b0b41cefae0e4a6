// Fetch front end, with its predictor, fetch target queue, fetch unit and instruction queue
module rq_fe (
    clk,
    rst_n,
    rq_fe_reset_pc,
    rq_fe_walk_active,
    rq_fe_dec_valid,
    rq_fe_dec_ready,
    rq_fe_dec_word,
    rq_fe_dec_pc,
    rq_fe_dec_ftq_id,
    rq_fe_dec_block_end,
    rq_fe_dec_pred_taken,
    rq_fe_dec_pred_target,
    rq_fe_dec_fault,
    rq_fe_redirect_valid,
    rq_fe_redirect_ftq_id,
    rq_fe_redirect_slot,
    rq_fe_redirect_taken,
    rq_fe_redirect_pc,
    rq_fe_flush_valid,
    rq_fe_flush_ftq_id,
    rq_fe_flush_slot,
    rq_fe_flush_pc,
    rq_fe_commit_blocks,
    rq_fe_ic_req_valid,
    rq_fe_ic_req_addr,
    rq_fe_ic_rsp_hit,
    rq_fe_ic_rsp_miss,
    rq_fe_ic_rsp_nack,
    rq_fe_ic_rsp_error,
    rq_fe_ic_rsp_data,
    rq_fe_ic_refill_valid,
    rq_fe_ic_refill_line,
    rq_fe_ic_pf_valid,
    rq_fe_ic_pf_line,
    rq_fe_ev_override,
    rq_fe_ev_early_redirect,
    rq_fe_ev_redirect,
    rq_fe_ev_flush,
    rq_fe_ev_stall_ftq,
    rq_fe_ev_stall_train,
    rq_fe_ev_stall_walk,
    rq_fe_ev_ic_miss,
    rq_fe_ev_ic_nack,
    rq_fe_ev_ic_error,
    rq_fe_ev_ibuf_empty,
    rq_fe_ev_train_block,
    rq_fe_ev_array_write,
    rq_fe_ev_alloc,
    rq_fe_ev_alloc_fail,
    rq_fe_ev_useful_clear
);

  `include "rq_fe_defs.vh"

  parameter PC_W = 40;
  parameter FTQ_ENTRIES = 32;
  parameter UBTB_ENTRIES = 16;
  parameter IBUF_ENTRIES = 16;
  parameter RAS_ENTRIES = 16;
  parameter T0_ROWS = 1024;
  parameter TAGE_ROWS = 256;
  parameter BTB_SETS = 256;

  localparam VPC_W = PC_W - 2;
  localparam CHUNK_W = PC_W - RQ_FE_CHUNK_OFF_W;
  localparam LINE_W = PC_W - RQ_FE_LINE_OFF_W;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam CNT_W = ID_W + 1;
  localparam IB_CNT_W = $clog2(IBUF_ENTRIES + 1);
  localparam IFU_CNT_W = 3;
  localparam N0 = $clog2(T0_ROWS);
  localparam NT = $clog2(TAGE_ROWS);
  localparam NS = $clog2(BTB_SETS);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam INSN_W = RQ_FE_INSN_W;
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

  input wire clk;
  input wire rst_n;

  // reset and status
  input wire [XLEN-1:0] rq_fe_reset_pc;
  output wire rq_fe_walk_active;

  // decode port
  output wire [SLOTS-1:0] rq_fe_dec_valid;
  input wire rq_fe_dec_ready;
  output wire [SLOTS*INSN_W-1:0] rq_fe_dec_word;
  output wire [SLOTS*PC_W-1:0] rq_fe_dec_pc;
  output wire [SLOTS*ID_W-1:0] rq_fe_dec_ftq_id;
  output wire [SLOTS-1:0] rq_fe_dec_block_end;
  output wire [SLOTS-1:0] rq_fe_dec_pred_taken;
  output wire [SLOTS*PC_W-1:0] rq_fe_dec_pred_target;
  output wire [SLOTS-1:0] rq_fe_dec_fault;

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
  input wire [RQ_FE_CMT_W-1:0] rq_fe_commit_blocks;

  // instruction cache
  output wire rq_fe_ic_req_valid;
  output wire [CHUNK_W-1:0] rq_fe_ic_req_addr;
  input wire rq_fe_ic_rsp_hit;
  input wire rq_fe_ic_rsp_miss;
  input wire rq_fe_ic_rsp_nack;
  input wire rq_fe_ic_rsp_error;
  input wire [RQ_FE_CHUNK_BITS-1:0] rq_fe_ic_rsp_data;
  input wire rq_fe_ic_refill_valid;
  input wire [LINE_W-1:0] rq_fe_ic_refill_line;
  output wire rq_fe_ic_pf_valid;
  output wire [LINE_W-1:0] rq_fe_ic_pf_line;

  // performance events
  output wire rq_fe_ev_override;
  output wire [CAUSE_W-1:0] rq_fe_ev_early_redirect;
  output wire rq_fe_ev_redirect;
  output wire rq_fe_ev_flush;
  output wire rq_fe_ev_stall_ftq;
  output wire rq_fe_ev_stall_train;
  output wire rq_fe_ev_stall_walk;
  output wire rq_fe_ev_ic_miss;
  output wire rq_fe_ev_ic_nack;
  output wire rq_fe_ev_ic_error;
  output wire rq_fe_ev_ibuf_empty;
  output wire rq_fe_ev_train_block;
  output wire rq_fe_ev_array_write;
  output wire rq_fe_ev_alloc;
  output wire rq_fe_ev_alloc_fail;
  output wire rq_fe_ev_useful_clear;

  // TAGE
  wire rq_tage_rd_en;
  wire [N0-1:0] rq_tage_rd_idx0;
  wire [TABLES*NT-1:0] rq_tage_rd_idx;
  wire [TAGS_W-1:0] rq_tage_rd_tag;
  wire [SLOTS-1:0] rq_tage_p1_taken;
  wire [SLOTS*META_W-1:0] rq_tage_p1_meta;
  wire [SLOTS-1:0] rq_tage_tr_slot;
  wire [SLOTS-1:0] rq_tage_tr_taken;
  wire [SLOTS*META_W-1:0] rq_tage_tr_meta;
  wire [TABLES*NT-1:0] rq_tage_tr_idx;
  wire rq_tage_tr_write;
  wire rq_tage_tr_apply;
  wire rq_tage_tr_apply_write;
  wire rq_tage_walk_en;
  wire [N0-1:0] rq_tage_walk_idx;
  // The units' row-write flags are left unread: the array-write event counts
  // training write cycles.
  /* verilator lint_off UNUSEDSIGNAL */
  wire rq_tage_ev_write;
  /* verilator lint_on UNUSEDSIGNAL */

  // BTB
  wire rq_btb_rd_en;
  wire [NS-1:0] rq_btb_rd_idx;
  wire [BTB_TAG_W-1:0] rq_btb_rd_tag;
  wire [SLOT_W-1:0] rq_btb_rd_start;
  wire [SLOTS-1:0] rq_btb_p1_hit;
  wire [SLOTS*WAY_W-1:0] rq_btb_p1_way;
  wire [SLOTS*TYPE_W-1:0] rq_btb_p1_type;
  wire [SLOTS*VPC_W-1:0] rq_btb_p1_target;
  wire [VPC_W-1:0] rq_btb_p1_cmp;
  wire [SLOTS-1:0] rq_btb_p1_target_eq;
  wire rq_btb_wr_en;
  wire [KIND_W-1:0] rq_btb_wr_kind;
  wire [SLOT_W-1:0] rq_btb_wr_slot;
  wire [WAY_W-1:0] rq_btb_wr_way;
  wire [TYPE_W-1:0] rq_btb_wr_type;
  wire [VPC_W-1:0] rq_btb_wr_target;
  /* verilator lint_off UNUSEDSIGNAL */
  wire rq_btb_wr_done;
  /* verilator lint_on UNUSEDSIGNAL */
  wire rq_btb_walk_en;
  wire [NS-1:0] rq_btb_walk_idx;

  // micro-BTB
  wire [VPC_W-1:0] rq_ubtb_p0_pc;
  wire rq_ubtb_p0_taken;
  wire [VPC_W-1:0] rq_ubtb_p0_target;
  wire rq_ubtb_p1_valid;
  wire [VPC_W-1:0] rq_ubtb_p1_pc;
  wire rq_ubtb_p1_taken;
  wire [SLOT_W-1:0] rq_ubtb_p1_slot;
  wire [VPC_W-1:0] rq_ubtb_p1_target;

  // return stack
  wire [VPC_W-1:0] rq_ras_top_addr;
  wire rq_ras_p1_valid;
  wire [ID_W-1:0] rq_ras_p1_id;
  wire [OP_W-1:0] rq_ras_p1_op;
  wire [VPC_W-1:0] rq_ras_p1_addr;
  wire rq_ras_fix_valid;
  wire [ID_W-1:0] rq_ras_fix_id;
  wire [OP_W-1:0] rq_ras_fix_op;
  wire [VPC_W-1:0] rq_ras_fix_addr;
  wire rq_ras_tr_valid;
  wire [ID_W-1:0] rq_ras_tr_id;
  wire [ID_W-1:0] rq_ras_rd_id;
  wire [VPC_W-1:0] rq_ras_rd_addr;

  // FTQ write
  wire rq_ftq_p1_valid;
  wire [VPC_W-1:0] rq_ftq_p1_start;
  wire rq_ftq_p1_oor;
  wire [SLOT_W-1:0] rq_ftq_p1_end;
  wire rq_ftq_p1_taken;
  wire [VPC_W-1:0] rq_ftq_p1_target;
  wire [HIST_W-1:0] rq_ftq_p1_hist_idx;
  wire [HIST_W-1:0] rq_ftq_p1_hist_before;
  wire [SLOTS-1:0] rq_ftq_p1_btb_hit;
  wire [SLOTS*WAY_W-1:0] rq_ftq_p1_btb_way;
  wire [SLOTS*TYPE_W-1:0] rq_ftq_p1_btb_type;
  wire [SLOTS*META_W-1:0] rq_ftq_p1_meta;
  wire [ID_W-1:0] rq_ftq_wr_id;
  wire [CNT_W-1:0] rq_ftq_count;

  // FTQ fetch, F2 and predecode
  wire rq_ftq_fetch_valid;
  wire [ID_W-1:0] rq_ftq_fetch_id;
  wire [VPC_W-1:0] rq_ftq_fetch_start;
  wire rq_ftq_fetch_oor;
  wire rq_ftq_fetch_adv;
  wire rq_ftq_fetch_rewind;
  wire [ID_W-1:0] rq_ftq_fetch_rewind_id;
  wire [ID_W-1:0] rq_ftq_f2_id;
  wire [VPC_W-1:0] rq_ftq_f2_start;
  wire rq_ftq_f2_oor;
  wire [SLOT_W-1:0] rq_ftq_f2_end;
  wire rq_ftq_f2_taken;
  wire [VPC_W-1:0] rq_ftq_f2_target;
  wire [SLOTS-1:0] rq_ftq_f2_btb_hit;
  wire [SLOTS*TYPE_W-1:0] rq_ftq_f2_btb_type;
  wire rq_ftq_pd_valid;
  wire [ID_W-1:0] rq_ftq_pd_id;
  wire [SLOTS*TYPE_W-1:0] rq_ftq_pd_type;

  // FTQ fixed block
  wire [VPC_W-1:0] rq_ftq_fix_start;
  wire [HIST_W-1:0] rq_ftq_fix_hist_before;
  wire [SLOTS-1:0] rq_ftq_fix_btb_hit;
  wire [SLOTS*TYPE_W-1:0] rq_ftq_fix_btb_type;
  wire [SLOTS*TYPE_W-1:0] rq_ftq_fix_pd_type;

  // FTQ train port
  wire rq_ftq_tr_valid;
  wire [ID_W-1:0] rq_ftq_tr_id;
  wire [VPC_W-1:0] rq_ftq_tr_start;
  wire rq_ftq_tr_oor;
  wire [SLOT_W-1:0] rq_ftq_tr_pred_end;
  wire rq_ftq_tr_pred_taken;
  wire [VPC_W-1:0] rq_ftq_tr_pred_target;
  wire [HIST_W-1:0] rq_ftq_tr_hist_idx;
  wire [SLOTS-1:0] rq_ftq_tr_btb_hit;
  wire [SLOTS*WAY_W-1:0] rq_ftq_tr_btb_way;
  wire [SLOTS*TYPE_W-1:0] rq_ftq_tr_btb_type;
  wire [SLOTS*META_W-1:0] rq_ftq_tr_meta;
  wire [SLOTS*TYPE_W-1:0] rq_ftq_tr_pd_type;
  wire [SLOT_W-1:0] rq_ftq_tr_fin_end;
  wire rq_ftq_tr_fin_taken;
  wire [VPC_W-1:0] rq_ftq_tr_fin_target;
  wire rq_ftq_tr_pop;

  // fix bus
  wire rq_bpu_fix_valid;
  wire rq_bpu_fix_flush;
  wire rq_bpu_fix_early;
  wire [ID_W-1:0] rq_bpu_fix_id;
  wire [SLOT_W-1:0] rq_bpu_fix_slot;
  wire rq_bpu_fix_taken;
  wire [VPC_W-1:0] rq_bpu_fix_target;
  wire rq_bpu_fix_oor;

  // fetch and instruction queue
  wire rq_ifu_p1_valid;
  wire [VPC_W-1:0] rq_ifu_p1_start;
  wire rq_ifu_p1_oor;
  wire [ID_W-1:0] rq_ifu_p1_id;
  wire rq_ifu_er_valid;
  wire [ID_W-1:0] rq_ifu_er_id;
  wire [SLOT_W-1:0] rq_ifu_er_slot;
  wire rq_ifu_er_taken;
  wire [VPC_W-1:0] rq_ifu_er_target;
  wire rq_ifu_er_oor;
  wire [TYPE_W-1:0] rq_ifu_er_type;
  wire [CAUSE_W-1:0] rq_ifu_er_cause;
  wire [IFU_CNT_W-1:0] rq_ifu_ib_count;
  wire [SLOTS*INSN_W-1:0] rq_ifu_ib_word;
  wire [SLOTS*VPC_W-1:0] rq_ifu_ib_pc;
  wire [SLOTS*ID_W-1:0] rq_ifu_ib_id;
  wire [SLOTS-1:0] rq_ifu_ib_end;
  wire [SLOTS-1:0] rq_ifu_ib_taken;
  wire [SLOTS*VPC_W-1:0] rq_ifu_ib_target;
  wire [SLOTS-1:0] rq_ifu_ib_fault;
  wire rq_ibuf_clear;
  wire [IB_CNT_W-1:0] rq_ibuf_count;

  // predictor
  rq_fe_bpu #(
      .PC_W(PC_W),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .T0_ROWS(T0_ROWS),
      .TAGE_ROWS(TAGE_ROWS),
      .BTB_SETS(BTB_SETS)
  ) u_bpu (
      .clk(clk),
      .rst_n(rst_n),
      .rq_fe_reset_pc(rq_fe_reset_pc),
      .rq_fe_walk_active(rq_fe_walk_active),
      .rq_fe_redirect_valid(rq_fe_redirect_valid),
      .rq_fe_redirect_ftq_id(rq_fe_redirect_ftq_id),
      .rq_fe_redirect_slot(rq_fe_redirect_slot),
      .rq_fe_redirect_taken(rq_fe_redirect_taken),
      .rq_fe_redirect_pc(rq_fe_redirect_pc),
      .rq_fe_flush_valid(rq_fe_flush_valid),
      .rq_fe_flush_ftq_id(rq_fe_flush_ftq_id),
      .rq_fe_flush_slot(rq_fe_flush_slot),
      .rq_fe_flush_pc(rq_fe_flush_pc),
      .rq_fe_ev_override(rq_fe_ev_override),
      .rq_fe_ev_early_redirect(rq_fe_ev_early_redirect),
      .rq_fe_ev_redirect(rq_fe_ev_redirect),
      .rq_fe_ev_flush(rq_fe_ev_flush),
      .rq_fe_ev_stall_ftq(rq_fe_ev_stall_ftq),
      .rq_fe_ev_stall_train(rq_fe_ev_stall_train),
      .rq_fe_ev_stall_walk(rq_fe_ev_stall_walk),
      .rq_fe_ev_train_block(rq_fe_ev_train_block),
      .rq_fe_ev_array_write(rq_fe_ev_array_write),
      .rq_tage_rd_en(rq_tage_rd_en),
      .rq_tage_rd_idx0(rq_tage_rd_idx0),
      .rq_tage_rd_idx(rq_tage_rd_idx),
      .rq_tage_rd_tag(rq_tage_rd_tag),
      .rq_tage_p1_taken(rq_tage_p1_taken),
      .rq_tage_p1_meta(rq_tage_p1_meta),
      .rq_tage_tr_slot(rq_tage_tr_slot),
      .rq_tage_tr_taken(rq_tage_tr_taken),
      .rq_tage_tr_meta(rq_tage_tr_meta),
      .rq_tage_tr_idx(rq_tage_tr_idx),
      .rq_tage_tr_write(rq_tage_tr_write),
      .rq_tage_tr_apply(rq_tage_tr_apply),
      .rq_tage_tr_apply_write(rq_tage_tr_apply_write),
      .rq_tage_walk_en(rq_tage_walk_en),
      .rq_tage_walk_idx(rq_tage_walk_idx),
      .rq_btb_rd_en(rq_btb_rd_en),
      .rq_btb_rd_idx(rq_btb_rd_idx),
      .rq_btb_rd_tag(rq_btb_rd_tag),
      .rq_btb_rd_start(rq_btb_rd_start),
      .rq_btb_p1_hit(rq_btb_p1_hit),
      .rq_btb_p1_way(rq_btb_p1_way),
      .rq_btb_p1_type(rq_btb_p1_type),
      .rq_btb_p1_target(rq_btb_p1_target),
      .rq_btb_p1_cmp(rq_btb_p1_cmp),
      .rq_btb_p1_target_eq(rq_btb_p1_target_eq),
      .rq_btb_wr_en(rq_btb_wr_en),
      .rq_btb_wr_kind(rq_btb_wr_kind),
      .rq_btb_wr_slot(rq_btb_wr_slot),
      .rq_btb_wr_way(rq_btb_wr_way),
      .rq_btb_wr_type(rq_btb_wr_type),
      .rq_btb_wr_target(rq_btb_wr_target),
      .rq_btb_walk_en(rq_btb_walk_en),
      .rq_btb_walk_idx(rq_btb_walk_idx),
      .rq_ubtb_p0_pc(rq_ubtb_p0_pc),
      .rq_ubtb_p0_taken(rq_ubtb_p0_taken),
      .rq_ubtb_p0_target(rq_ubtb_p0_target),
      .rq_ubtb_p1_valid(rq_ubtb_p1_valid),
      .rq_ubtb_p1_pc(rq_ubtb_p1_pc),
      .rq_ubtb_p1_taken(rq_ubtb_p1_taken),
      .rq_ubtb_p1_slot(rq_ubtb_p1_slot),
      .rq_ubtb_p1_target(rq_ubtb_p1_target),
      .rq_ras_top_addr(rq_ras_top_addr),
      .rq_ras_p1_valid(rq_ras_p1_valid),
      .rq_ras_p1_id(rq_ras_p1_id),
      .rq_ras_p1_op(rq_ras_p1_op),
      .rq_ras_p1_addr(rq_ras_p1_addr),
      .rq_ras_fix_valid(rq_ras_fix_valid),
      .rq_ras_fix_id(rq_ras_fix_id),
      .rq_ras_fix_op(rq_ras_fix_op),
      .rq_ras_fix_addr(rq_ras_fix_addr),
      .rq_ras_tr_valid(rq_ras_tr_valid),
      .rq_ras_tr_id(rq_ras_tr_id),
      .rq_ftq_p1_valid(rq_ftq_p1_valid),
      .rq_ftq_p1_start(rq_ftq_p1_start),
      .rq_ftq_p1_oor(rq_ftq_p1_oor),
      .rq_ftq_p1_end(rq_ftq_p1_end),
      .rq_ftq_p1_taken(rq_ftq_p1_taken),
      .rq_ftq_p1_target(rq_ftq_p1_target),
      .rq_ftq_p1_hist_idx(rq_ftq_p1_hist_idx),
      .rq_ftq_p1_hist_before(rq_ftq_p1_hist_before),
      .rq_ftq_p1_btb_hit(rq_ftq_p1_btb_hit),
      .rq_ftq_p1_btb_way(rq_ftq_p1_btb_way),
      .rq_ftq_p1_btb_type(rq_ftq_p1_btb_type),
      .rq_ftq_p1_meta(rq_ftq_p1_meta),
      .rq_ftq_wr_id(rq_ftq_wr_id),
      .rq_ftq_count(rq_ftq_count),
      .rq_ftq_fix_start(rq_ftq_fix_start),
      .rq_ftq_fix_hist_before(rq_ftq_fix_hist_before),
      .rq_ftq_fix_btb_hit(rq_ftq_fix_btb_hit),
      .rq_ftq_fix_btb_type(rq_ftq_fix_btb_type),
      .rq_ftq_fix_pd_type(rq_ftq_fix_pd_type),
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
      .rq_bpu_fix_valid(rq_bpu_fix_valid),
      .rq_bpu_fix_flush(rq_bpu_fix_flush),
      .rq_bpu_fix_early(rq_bpu_fix_early),
      .rq_bpu_fix_id(rq_bpu_fix_id),
      .rq_bpu_fix_slot(rq_bpu_fix_slot),
      .rq_bpu_fix_taken(rq_bpu_fix_taken),
      .rq_bpu_fix_target(rq_bpu_fix_target),
      .rq_bpu_fix_oor(rq_bpu_fix_oor),
      .rq_ifu_p1_valid(rq_ifu_p1_valid),
      .rq_ifu_p1_start(rq_ifu_p1_start),
      .rq_ifu_p1_oor(rq_ifu_p1_oor),
      .rq_ifu_p1_id(rq_ifu_p1_id),
      .rq_ifu_er_valid(rq_ifu_er_valid),
      .rq_ifu_er_id(rq_ifu_er_id),
      .rq_ifu_er_slot(rq_ifu_er_slot),
      .rq_ifu_er_taken(rq_ifu_er_taken),
      .rq_ifu_er_target(rq_ifu_er_target),
      .rq_ifu_er_oor(rq_ifu_er_oor),
      .rq_ifu_er_type(rq_ifu_er_type),
      .rq_ifu_er_cause(rq_ifu_er_cause),
      .rq_ibuf_clear(rq_ibuf_clear)
  );

  // TAGE
  rq_fe_tage #(
      .T0_ROWS  (T0_ROWS),
      .TAGE_ROWS(TAGE_ROWS)
  ) u_tage (
      .clk(clk),
      .rst_n(rst_n),
      .rq_tage_rd_en(rq_tage_rd_en),
      .rq_tage_rd_idx0(rq_tage_rd_idx0),
      .rq_tage_rd_idx(rq_tage_rd_idx),
      .rq_tage_rd_tag(rq_tage_rd_tag),
      .rq_tage_p1_taken(rq_tage_p1_taken),
      .rq_tage_p1_meta(rq_tage_p1_meta),
      .rq_tage_tr_slot(rq_tage_tr_slot),
      .rq_tage_tr_taken(rq_tage_tr_taken),
      .rq_tage_tr_meta(rq_tage_tr_meta),
      .rq_tage_tr_idx(rq_tage_tr_idx),
      .rq_tage_tr_write(rq_tage_tr_write),
      .rq_tage_tr_apply(rq_tage_tr_apply),
      .rq_tage_tr_apply_write(rq_tage_tr_apply_write),
      .rq_tage_walk_en(rq_tage_walk_en),
      .rq_tage_walk_idx(rq_tage_walk_idx),
      .rq_tage_ev_write(rq_tage_ev_write),
      .rq_tage_ev_alloc(rq_fe_ev_alloc),
      .rq_tage_ev_alloc_fail(rq_fe_ev_alloc_fail),
      .rq_tage_ev_clear(rq_fe_ev_useful_clear)
  );

  // BTB
  rq_fe_btb #(
      .BTB_SETS(BTB_SETS),
      .PC_W(PC_W)
  ) u_btb (
      .clk(clk),
      .rst_n(rst_n),
      .rq_btb_rd_en(rq_btb_rd_en),
      .rq_btb_rd_idx(rq_btb_rd_idx),
      .rq_btb_rd_tag(rq_btb_rd_tag),
      .rq_btb_rd_start(rq_btb_rd_start),
      .rq_btb_p1_hit(rq_btb_p1_hit),
      .rq_btb_p1_way(rq_btb_p1_way),
      .rq_btb_p1_type(rq_btb_p1_type),
      .rq_btb_p1_target(rq_btb_p1_target),
      .rq_btb_p1_cmp(rq_btb_p1_cmp),
      .rq_btb_p1_target_eq(rq_btb_p1_target_eq),
      .rq_btb_wr_en(rq_btb_wr_en),
      .rq_btb_wr_kind(rq_btb_wr_kind),
      .rq_btb_wr_slot(rq_btb_wr_slot),
      .rq_btb_wr_way(rq_btb_wr_way),
      .rq_btb_wr_type(rq_btb_wr_type),
      .rq_btb_wr_target(rq_btb_wr_target),
      .rq_btb_wr_done(rq_btb_wr_done),
      .rq_btb_walk_en(rq_btb_walk_en),
      .rq_btb_walk_idx(rq_btb_walk_idx)
  );

  // micro-BTB
  rq_fe_ubtb #(
      .UBTB_ENTRIES(UBTB_ENTRIES),
      .PC_W(PC_W)
  ) u_ubtb (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ubtb_p0_pc(rq_ubtb_p0_pc),
      .rq_ubtb_p0_taken(rq_ubtb_p0_taken),
      .rq_ubtb_p0_target(rq_ubtb_p0_target),
      .rq_ubtb_p1_valid(rq_ubtb_p1_valid),
      .rq_ubtb_p1_pc(rq_ubtb_p1_pc),
      .rq_ubtb_p1_taken(rq_ubtb_p1_taken),
      .rq_ubtb_p1_slot(rq_ubtb_p1_slot),
      .rq_ubtb_p1_target(rq_ubtb_p1_target)
  );

  // return stack
  rq_fe_ras #(
      .RAS_ENTRIES(RAS_ENTRIES),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .PC_W(PC_W)
  ) u_ras (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ras_top_addr(rq_ras_top_addr),
      .rq_ras_p1_valid(rq_ras_p1_valid),
      .rq_ras_p1_id(rq_ras_p1_id),
      .rq_ras_p1_op(rq_ras_p1_op),
      .rq_ras_p1_addr(rq_ras_p1_addr),
      .rq_ras_fix_valid(rq_ras_fix_valid),
      .rq_ras_fix_id(rq_ras_fix_id),
      .rq_ras_fix_op(rq_ras_fix_op),
      .rq_ras_fix_addr(rq_ras_fix_addr),
      .rq_ras_tr_valid(rq_ras_tr_valid),
      .rq_ras_tr_id(rq_ras_tr_id),
      .rq_ras_rd_id(rq_ras_rd_id),
      .rq_ras_rd_addr(rq_ras_rd_addr)
  );

  // fetch target queue
  rq_fe_ftq #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .PC_W(PC_W)
  ) u_ftq (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ftq_p1_valid(rq_ftq_p1_valid),
      .rq_ftq_p1_start(rq_ftq_p1_start),
      .rq_ftq_p1_oor(rq_ftq_p1_oor),
      .rq_ftq_p1_end(rq_ftq_p1_end),
      .rq_ftq_p1_taken(rq_ftq_p1_taken),
      .rq_ftq_p1_target(rq_ftq_p1_target),
      .rq_ftq_p1_hist_idx(rq_ftq_p1_hist_idx),
      .rq_ftq_p1_hist_before(rq_ftq_p1_hist_before),
      .rq_ftq_p1_btb_hit(rq_ftq_p1_btb_hit),
      .rq_ftq_p1_btb_way(rq_ftq_p1_btb_way),
      .rq_ftq_p1_btb_type(rq_ftq_p1_btb_type),
      .rq_ftq_p1_meta(rq_ftq_p1_meta),
      .rq_ftq_wr_id(rq_ftq_wr_id),
      .rq_ftq_count(rq_ftq_count),
      .rq_ftq_fetch_valid(rq_ftq_fetch_valid),
      .rq_ftq_fetch_id(rq_ftq_fetch_id),
      .rq_ftq_fetch_start(rq_ftq_fetch_start),
      .rq_ftq_fetch_oor(rq_ftq_fetch_oor),
      .rq_ftq_fetch_adv(rq_ftq_fetch_adv),
      .rq_ftq_fetch_rewind(rq_ftq_fetch_rewind),
      .rq_ftq_fetch_rewind_id(rq_ftq_fetch_rewind_id),
      .rq_ftq_f2_id(rq_ftq_f2_id),
      .rq_ftq_f2_start(rq_ftq_f2_start),
      .rq_ftq_f2_oor(rq_ftq_f2_oor),
      .rq_ftq_f2_end(rq_ftq_f2_end),
      .rq_ftq_f2_taken(rq_ftq_f2_taken),
      .rq_ftq_f2_target(rq_ftq_f2_target),
      .rq_ftq_f2_btb_hit(rq_ftq_f2_btb_hit),
      .rq_ftq_f2_btb_type(rq_ftq_f2_btb_type),
      .rq_ftq_pd_valid(rq_ftq_pd_valid),
      .rq_ftq_pd_id(rq_ftq_pd_id),
      .rq_ftq_pd_type(rq_ftq_pd_type),
      .rq_bpu_fix_valid(rq_bpu_fix_valid),
      .rq_bpu_fix_flush(rq_bpu_fix_flush),
      .rq_bpu_fix_early(rq_bpu_fix_early),
      .rq_bpu_fix_id(rq_bpu_fix_id),
      .rq_bpu_fix_slot(rq_bpu_fix_slot),
      .rq_bpu_fix_taken(rq_bpu_fix_taken),
      .rq_bpu_fix_target(rq_bpu_fix_target),
      .rq_bpu_fix_oor(rq_bpu_fix_oor),
      .rq_ftq_fix_start(rq_ftq_fix_start),
      .rq_ftq_fix_hist_before(rq_ftq_fix_hist_before),
      .rq_ftq_fix_btb_hit(rq_ftq_fix_btb_hit),
      .rq_ftq_fix_btb_type(rq_ftq_fix_btb_type),
      .rq_ftq_fix_pd_type(rq_ftq_fix_pd_type),
      .rq_ftq_commit(rq_fe_commit_blocks),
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
      .rq_ftq_pf_valid(rq_fe_ic_pf_valid),
      .rq_ftq_pf_line(rq_fe_ic_pf_line)
  );

  // fetch
  rq_fe_ifu #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .IBUF_ENTRIES(IBUF_ENTRIES),
      .PC_W(PC_W)
  ) u_ifu (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ifu_p1_valid(rq_ifu_p1_valid),
      .rq_ifu_p1_start(rq_ifu_p1_start),
      .rq_ifu_p1_oor(rq_ifu_p1_oor),
      .rq_ifu_p1_id(rq_ifu_p1_id),
      .rq_ftq_fetch_valid(rq_ftq_fetch_valid),
      .rq_ftq_fetch_id(rq_ftq_fetch_id),
      .rq_ftq_fetch_start(rq_ftq_fetch_start),
      .rq_ftq_fetch_oor(rq_ftq_fetch_oor),
      .rq_ftq_fetch_adv(rq_ftq_fetch_adv),
      .rq_ftq_fetch_rewind(rq_ftq_fetch_rewind),
      .rq_ftq_fetch_rewind_id(rq_ftq_fetch_rewind_id),
      .rq_fe_ic_req_valid(rq_fe_ic_req_valid),
      .rq_fe_ic_req_addr(rq_fe_ic_req_addr),
      .rq_fe_ic_rsp_hit(rq_fe_ic_rsp_hit),
      .rq_fe_ic_rsp_miss(rq_fe_ic_rsp_miss),
      .rq_fe_ic_rsp_nack(rq_fe_ic_rsp_nack),
      .rq_fe_ic_rsp_error(rq_fe_ic_rsp_error),
      .rq_fe_ic_rsp_data(rq_fe_ic_rsp_data),
      .rq_fe_ic_refill_valid(rq_fe_ic_refill_valid),
      .rq_fe_ic_refill_line(rq_fe_ic_refill_line),
      .rq_ftq_f2_id(rq_ftq_f2_id),
      .rq_ftq_f2_start(rq_ftq_f2_start),
      .rq_ftq_f2_oor(rq_ftq_f2_oor),
      .rq_ftq_f2_end(rq_ftq_f2_end),
      .rq_ftq_f2_taken(rq_ftq_f2_taken),
      .rq_ftq_f2_target(rq_ftq_f2_target),
      .rq_ftq_f2_btb_hit(rq_ftq_f2_btb_hit),
      .rq_ftq_f2_btb_type(rq_ftq_f2_btb_type),
      .rq_ftq_pd_valid(rq_ftq_pd_valid),
      .rq_ftq_pd_id(rq_ftq_pd_id),
      .rq_ftq_pd_type(rq_ftq_pd_type),
      .rq_ras_rd_id(rq_ras_rd_id),
      .rq_ras_rd_addr(rq_ras_rd_addr),
      .rq_bpu_fix_valid(rq_bpu_fix_valid),
      .rq_bpu_fix_flush(rq_bpu_fix_flush),
      .rq_bpu_fix_early(rq_bpu_fix_early),
      .rq_bpu_fix_id(rq_bpu_fix_id),
      .rq_bpu_fix_slot(rq_bpu_fix_slot),
      .rq_bpu_fix_taken(rq_bpu_fix_taken),
      .rq_bpu_fix_target(rq_bpu_fix_target),
      .rq_bpu_fix_oor(rq_bpu_fix_oor),
      .rq_ibuf_count(rq_ibuf_count),
      .rq_ifu_ib_count(rq_ifu_ib_count),
      .rq_ifu_ib_word(rq_ifu_ib_word),
      .rq_ifu_ib_pc(rq_ifu_ib_pc),
      .rq_ifu_ib_id(rq_ifu_ib_id),
      .rq_ifu_ib_end(rq_ifu_ib_end),
      .rq_ifu_ib_taken(rq_ifu_ib_taken),
      .rq_ifu_ib_target(rq_ifu_ib_target),
      .rq_ifu_ib_fault(rq_ifu_ib_fault),
      .rq_ifu_er_valid(rq_ifu_er_valid),
      .rq_ifu_er_id(rq_ifu_er_id),
      .rq_ifu_er_slot(rq_ifu_er_slot),
      .rq_ifu_er_taken(rq_ifu_er_taken),
      .rq_ifu_er_target(rq_ifu_er_target),
      .rq_ifu_er_oor(rq_ifu_er_oor),
      .rq_ifu_er_type(rq_ifu_er_type),
      .rq_ifu_er_cause(rq_ifu_er_cause),
      .rq_ifu_ev_miss(rq_fe_ev_ic_miss),
      .rq_ifu_ev_nack(rq_fe_ev_ic_nack),
      .rq_ifu_ev_error(rq_fe_ev_ic_error)
  );

  // instruction queue and decode port
  rq_fe_ibuf #(
      .IBUF_ENTRIES(IBUF_ENTRIES),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .PC_W(PC_W)
  ) u_ibuf (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ifu_ib_count(rq_ifu_ib_count),
      .rq_ifu_ib_word(rq_ifu_ib_word),
      .rq_ifu_ib_pc(rq_ifu_ib_pc),
      .rq_ifu_ib_id(rq_ifu_ib_id),
      .rq_ifu_ib_end(rq_ifu_ib_end),
      .rq_ifu_ib_taken(rq_ifu_ib_taken),
      .rq_ifu_ib_target(rq_ifu_ib_target),
      .rq_ifu_ib_fault(rq_ifu_ib_fault),
      .rq_ibuf_clear(rq_ibuf_clear),
      .rq_ibuf_walk_active(rq_fe_walk_active),
      .rq_ibuf_count(rq_ibuf_count),
      .rq_fe_dec_valid(rq_fe_dec_valid),
      .rq_fe_dec_ready(rq_fe_dec_ready),
      .rq_fe_dec_word(rq_fe_dec_word),
      .rq_fe_dec_pc(rq_fe_dec_pc),
      .rq_fe_dec_ftq_id(rq_fe_dec_ftq_id),
      .rq_fe_dec_block_end(rq_fe_dec_block_end),
      .rq_fe_dec_pred_taken(rq_fe_dec_pred_taken),
      .rq_fe_dec_pred_target(rq_fe_dec_pred_target),
      .rq_fe_dec_fault(rq_fe_dec_fault),
      .rq_fe_ev_ibuf_empty(rq_fe_ev_ibuf_empty)
  );

endmodule
