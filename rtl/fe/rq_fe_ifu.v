// Instruction fetch unit.
// F1 sends one chunk request a cycle, from P1 when fetch has caught up with the
// predictor and from the FTQ fetch pointer otherwise, and only when the
// instruction queue will have room for the answer. F2 predecodes a hit, cuts
// the block at a jump or return that the prediction missed, writes it to the
// queue and registers the target check, which F3 finishes into the early
// redirect. A miss, nack or error discards the next answer and rewinds the
// fetch pointer to its own block.
module rq_fe_ifu (
    clk,
    rst_n,
    rq_ifu_p1_valid,
    rq_ifu_p1_start,
    rq_ifu_p1_oor,
    rq_ifu_p1_id,
    rq_ftq_fetch_valid,
    rq_ftq_fetch_id,
    rq_ftq_fetch_start,
    rq_ftq_fetch_oor,
    rq_ftq_fetch_adv,
    rq_ftq_fetch_rewind,
    rq_ftq_fetch_rewind_id,
    rq_fe_ic_req_valid,
    rq_fe_ic_req_addr,
    rq_fe_ic_rsp_hit,
    rq_fe_ic_rsp_miss,
    rq_fe_ic_rsp_nack,
    rq_fe_ic_rsp_error,
    rq_fe_ic_rsp_data,
    rq_fe_ic_refill_valid,
    rq_fe_ic_refill_line,
    rq_ftq_f2_id,
    rq_ftq_f2_start,
    rq_ftq_f2_oor,
    rq_ftq_f2_end,
    rq_ftq_f2_taken,
    rq_ftq_f2_target,
    rq_ftq_f2_btb_hit,
    rq_ftq_f2_btb_type,
    rq_ftq_pd_valid,
    rq_ftq_pd_id,
    rq_ftq_pd_type,
    rq_ras_rd_id,
    rq_ras_rd_addr,
    rq_bpu_fix_valid,
    rq_bpu_fix_flush,
    rq_bpu_fix_early,
    rq_bpu_fix_id,
    rq_bpu_fix_slot,
    rq_bpu_fix_taken,
    rq_bpu_fix_target,
    rq_bpu_fix_oor,
    rq_ibuf_count,
    rq_ifu_ib_count,
    rq_ifu_ib_word,
    rq_ifu_ib_pc,
    rq_ifu_ib_id,
    rq_ifu_ib_end,
    rq_ifu_ib_taken,
    rq_ifu_ib_target,
    rq_ifu_ib_fault,
    rq_ifu_er_valid,
    rq_ifu_er_id,
    rq_ifu_er_slot,
    rq_ifu_er_taken,
    rq_ifu_er_target,
    rq_ifu_er_oor,
    rq_ifu_er_type,
    rq_ifu_er_cause,
    rq_ifu_ev_miss,
    rq_ifu_ev_nack,
    rq_ifu_ev_error
);

  `include "rq_fe_defs.vh"

  parameter FTQ_ENTRIES = 32;
  parameter IBUF_ENTRIES = 16;
  parameter PC_W = 40;

  localparam VPC_W = PC_W - 2;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam INSN_W = RQ_FE_INSN_W;
  localparam TYPE_W = RQ_FE_TYPE_W;
  localparam CAUSES = RQ_FE_ER_CAUSES;
  localparam CHUNK_W = VPC_W - SLOT_W;
  localparam LINE_W = PC_W - RQ_FE_LINE_OFF_W;
  localparam LINE_SHIFT = RQ_FE_LINE_OFF_W - 2;
  localparam CNT_W = $clog2(IBUF_ENTRIES + 1);
  localparam IB_CNT_W = 3;

  // target add split, as in the slot predecode
  localparam LO_W = 20;
  localparam ADD_W = (VPC_W > LO_W) ? VPC_W : LO_W + 1;
  localparam HI_W = ADD_W - LO_W;
  localparam [HI_W-1:0] HI_ONE = 1;

  // A request needs room for a whole chunk behind the held entries and the
  // answer still due.
  localparam integer ROOM_LIMIT = IBUF_ENTRIES - SLOTS;
  localparam [CNT_W:0] ROOM_MAX = ROOM_LIMIT[CNT_W:0];
  localparam [CNT_W:0] CHUNK_CREDITS = SLOTS;

  input wire clk;
  input wire rst_n;

  // block leaving P1
  // A request names the chunk only, and F2 reads the start slot from the FTQ,
  // so the low bits of both start PCs are not used here.
  input wire rq_ifu_p1_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VPC_W-1:0] rq_ifu_p1_start;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rq_ifu_p1_oor;
  input wire [ID_W-1:0] rq_ifu_p1_id;

  // FTQ fetch pointer
  input wire rq_ftq_fetch_valid;
  input wire [ID_W-1:0] rq_ftq_fetch_id;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [VPC_W-1:0] rq_ftq_fetch_start;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire rq_ftq_fetch_oor;
  output wire rq_ftq_fetch_adv;
  output wire rq_ftq_fetch_rewind;
  output wire [ID_W-1:0] rq_ftq_fetch_rewind_id;

  // cache request and answer
  output wire rq_fe_ic_req_valid;
  output wire [CHUNK_W-1:0] rq_fe_ic_req_addr;
  input wire rq_fe_ic_rsp_hit;
  input wire rq_fe_ic_rsp_miss;
  input wire rq_fe_ic_rsp_nack;
  input wire rq_fe_ic_rsp_error;
  input wire [RQ_FE_CHUNK_BITS-1:0] rq_fe_ic_rsp_data;
  input wire rq_fe_ic_refill_valid;
  input wire [LINE_W-1:0] rq_fe_ic_refill_line;

  // prediction of the F2 block
  output wire [ID_W-1:0] rq_ftq_f2_id;
  input wire [VPC_W-1:0] rq_ftq_f2_start;
  input wire rq_ftq_f2_oor;
  input wire [SLOT_W-1:0] rq_ftq_f2_end;
  input wire rq_ftq_f2_taken;
  input wire [VPC_W-1:0] rq_ftq_f2_target;
  input wire [SLOTS-1:0] rq_ftq_f2_btb_hit;
  input wire [SLOTS*TYPE_W-1:0] rq_ftq_f2_btb_type;

  // predecode results to the FTQ
  output wire rq_ftq_pd_valid;
  output wire [ID_W-1:0] rq_ftq_pd_id;
  output wire [SLOTS*TYPE_W-1:0] rq_ftq_pd_type;

  // return stack checkpoint read
  output wire [ID_W-1:0] rq_ras_rd_id;
  input wire [VPC_W-1:0] rq_ras_rd_addr;

  // fix bus
  // Every block in F2 and F3 is younger than any instruction a fix names, so
  // a fix drops all of them and only its valid is used.
  input wire rq_bpu_fix_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rq_bpu_fix_flush;
  input wire rq_bpu_fix_early;
  input wire [ID_W-1:0] rq_bpu_fix_id;
  input wire [SLOT_W-1:0] rq_bpu_fix_slot;
  input wire rq_bpu_fix_taken;
  input wire [VPC_W-1:0] rq_bpu_fix_target;
  input wire rq_bpu_fix_oor;
  /* verilator lint_on UNUSEDSIGNAL */

  // instruction queue
  input wire [CNT_W-1:0] rq_ibuf_count;
  output wire [IB_CNT_W-1:0] rq_ifu_ib_count;
  output reg [SLOTS*INSN_W-1:0] rq_ifu_ib_word;
  output reg [SLOTS*VPC_W-1:0] rq_ifu_ib_pc;
  output reg [SLOTS*ID_W-1:0] rq_ifu_ib_id;
  output reg [SLOTS-1:0] rq_ifu_ib_end;
  output reg [SLOTS-1:0] rq_ifu_ib_taken;
  output reg [SLOTS*VPC_W-1:0] rq_ifu_ib_target;
  output reg [SLOTS-1:0] rq_ifu_ib_fault;

  // early redirect
  output reg rq_ifu_er_valid;
  output reg [ID_W-1:0] rq_ifu_er_id;
  output reg [SLOT_W-1:0] rq_ifu_er_slot;
  output reg rq_ifu_er_taken;
  output reg [VPC_W-1:0] rq_ifu_er_target;
  output reg rq_ifu_er_oor;
  output reg [TYPE_W-1:0] rq_ifu_er_type;
  output reg [CAUSES-1:0] rq_ifu_er_cause;

  // events
  output reg rq_ifu_ev_miss;
  output reg rq_ifu_ev_nack;
  output reg rq_ifu_ev_error;

  integer slot;

  // fetch state
  reg rq_ifu_f2_valid_q;
  reg rq_ifu_f2_kill_q;
  reg [ID_W-1:0] rq_ifu_f2_id_q;
  reg rq_ifu_wait_q;
  reg [LINE_W-1:0] rq_ifu_wait_line_q;
  reg rq_ifu_stop_q;
  reg rq_ifu_f3_valid_q;
  reg rq_ifu_f3_fixed_q;
  reg [ID_W-1:0] rq_ifu_f3_id_q;
  reg [SLOT_W-1:0] rq_ifu_f3_slot_q;
  reg rq_ifu_f3_taken_q;
  reg [VPC_W-1:0] rq_ifu_f3_target_q;
  reg rq_ifu_f3_oor_q;
  reg [TYPE_W-1:0] rq_ifu_f3_type_q;
  reg [CAUSES-1:0] rq_ifu_f3_cause_q;
  reg [VPC_W-1:0] rq_ifu_f3_pred_q;

  // F3 check
  // Causes 0, 3 and 4 were settled in F2. Causes 1 and 2 need the compare of
  // the computed target with the predicted one, which does not fit behind
  // the add.
  wire rq_ifu_f3_differs = (rq_ifu_f3_target_q != rq_ifu_f3_pred_q) | rq_ifu_f3_oor_q;
  wire rq_ifu_er_fire = rq_ifu_f3_valid_q & ~rq_bpu_fix_valid &
      (rq_ifu_f3_fixed_q | rq_ifu_f3_differs);

  // F2 answer
  // The answer is taken unless a miss, nack or error of the block before
  // marked it for discard, a fix drops it, or the early redirect of the block
  // before fires now.
  wire rq_ifu_live_f2 = rq_ifu_f2_valid_q & ~rq_ifu_f2_kill_q & ~rq_bpu_fix_valid & ~rq_ifu_er_fire;
  wire rq_ifu_asked_f2 = rq_ifu_live_f2 & ~rq_ftq_f2_oor;
  wire rq_ifu_hit_f2 = rq_ifu_asked_f2 & rq_fe_ic_rsp_hit;
  wire rq_ifu_miss_f2 = rq_ifu_asked_f2 & rq_fe_ic_rsp_miss;
  wire rq_ifu_nack_f2 = rq_ifu_asked_f2 & rq_fe_ic_rsp_nack;
  wire rq_ifu_error_f2 = rq_ifu_asked_f2 & rq_fe_ic_rsp_error;
  wire rq_ifu_fault_f2 = rq_ifu_error_f2 | (rq_ifu_live_f2 & rq_ftq_f2_oor);
  wire rq_ifu_rewind_f2 = rq_ifu_miss_f2 | rq_ifu_nack_f2 | rq_ifu_error_f2;

  assign rq_ftq_f2_id = rq_ifu_f2_id_q;
  assign rq_ras_rd_id = rq_ifu_f2_id_q;
  assign rq_ftq_fetch_rewind = rq_ifu_rewind_f2;
  assign rq_ftq_fetch_rewind_id = rq_ifu_f2_id_q;

  // F1 source
  wire rq_ifu_blk_valid_f1 = rq_ftq_fetch_valid | rq_ifu_p1_valid;
  wire [ID_W-1:0] rq_ifu_blk_id_f1 = rq_ftq_fetch_valid ? rq_ftq_fetch_id : rq_ifu_p1_id;
  wire [CHUNK_W-1:0] rq_ifu_blk_chunk_f1 = rq_ftq_fetch_valid ? rq_ftq_fetch_start[VPC_W-1:SLOT_W] :
      rq_ifu_p1_start[VPC_W-1:SLOT_W];
  wire rq_ifu_blk_oor_f1 = rq_ftq_fetch_valid ? rq_ftq_fetch_oor : rq_ifu_p1_oor;

  // queue room
  // A discarded answer writes nothing, so it holds no credits.
  wire rq_ifu_due_f1 = rq_ifu_f2_valid_q & ~rq_ifu_f2_kill_q;
  wire [CNT_W:0] rq_ifu_need_f1 = {1'b0, rq_ibuf_count} + (rq_ifu_due_f1 ? CHUNK_CREDITS : {(CNT_W + 1) {1'b0}});
  wire rq_ifu_room_f1 = rq_ifu_need_f1 <= ROOM_MAX;

  // F1 request
  // An out-of-range block takes the request slot without going to the cache.
  // Nothing may follow it, so no request goes out while it is in F2.
  wire rq_ifu_oor_held_f1 = rq_ifu_f2_valid_q & ~rq_ifu_f2_kill_q & rq_ftq_f2_oor;
  wire rq_ifu_go_f1 = rq_ifu_blk_valid_f1 & rq_ifu_room_f1 & ~rq_bpu_fix_valid & ~rq_ifu_wait_q &
      ~rq_ifu_stop_q & ~rq_ifu_oor_held_f1;

  assign rq_fe_ic_req_valid = rq_ifu_go_f1 & ~rq_ifu_blk_oor_f1;
  assign rq_fe_ic_req_addr  = {CHUNK_W{rq_fe_ic_req_valid}} & rq_ifu_blk_chunk_f1;

  // The rewind names an older block than the one asked for now, so it wins.
  assign rq_ftq_fetch_adv   = rq_ifu_go_f1 & ~rq_ifu_rewind_f2;

  // F2 block geometry
  wire [SLOT_W-1:0] rq_ifu_start_slot_f2 = rq_ftq_f2_start[SLOT_W-1:0];
  wire [CHUNK_W-1:0] rq_ifu_chunk_f2 = rq_ftq_f2_start[VPC_W-1:SLOT_W];
  wire [SLOTS-1:0] rq_ifu_from_start_f2 = {SLOTS{1'b1}} << rq_ifu_start_slot_f2;
  wire [SLOTS-1:0] rq_ifu_to_end_f2 = {SLOTS{1'b1}} >> (~rq_ftq_f2_end);
  wire [SLOTS-1:0] rq_ifu_end_hot_f2 = {{(SLOTS - 1) {1'b0}}, 1'b1} << rq_ftq_f2_end;
  wire [SLOTS-1:0] rq_ifu_in_block_f2 = rq_ifu_from_start_f2 & rq_ifu_to_end_f2;
  wire [SLOTS-1:0] rq_ifu_taken_at_f2 = {SLOTS{rq_ftq_f2_taken}} & rq_ifu_end_hot_f2;

  // high part of PC + offset
  // A PC no wider than the low add has a high part of one zero bit.
  wire [HI_W-1:0] rq_ifu_hi_f2;

  generate
    if (ADD_W > VPC_W) begin : g_pad
      assign rq_ifu_hi_f2 = {HI_W{1'b0}};
    end else begin : g_full
      assign rq_ifu_hi_f2 = rq_ftq_f2_start[VPC_W-1:LO_W];
    end
  endgenerate

  wire [HI_W-1:0] rq_ifu_hi_inc_f2 = rq_ifu_hi_f2 + HI_ONE;
  wire [HI_W-1:0] rq_ifu_hi_dec_f2 = rq_ifu_hi_f2 - HI_ONE;

  // slot predecode
  wire [SLOTS*TYPE_W-1:0] rq_ifu_type_f2;
  wire [SLOTS*VPC_W-1:0] rq_ifu_calc_f2;
  wire [SLOTS-1:0] rq_ifu_calc_oor_f2;

  genvar gslot;
  generate
    for (gslot = 0; gslot < SLOTS; gslot = gslot + 1) begin : g_slot
      localparam [SLOT_W-1:0] SLOT = gslot;

      rq_fe_ifu_pd #(
          .PC_W(PC_W)
      ) u_pd (
          .rq_pd_word(rq_fe_ic_rsp_data[gslot*INSN_W+:INSN_W]),
          .rq_pd_pc({rq_ifu_chunk_f2, SLOT}),
          .rq_pd_hi_inc(rq_ifu_hi_inc_f2),
          .rq_pd_hi_dec(rq_ifu_hi_dec_f2),
          .rq_pd_type(rq_ifu_type_f2[gslot*TYPE_W+:TYPE_W]),
          .rq_pd_target(rq_ifu_calc_f2[gslot*VPC_W+:VPC_W]),
          .rq_pd_target_oor(rq_ifu_calc_oor_f2[gslot])
      );
    end
  endgenerate

  // type classes
  reg [ SLOTS-1:0] rq_ifu_jal_f2;
  reg [ SLOTS-1:0] rq_ifu_ret_f2;
  reg [ SLOTS-1:0] rq_ifu_cond_f2;
  reg [ SLOTS-1:0] rq_ifu_none_f2;
  reg [TYPE_W-1:0] rq_ifu_slot_type;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_ifu_slot_type = rq_ifu_type_f2[slot*TYPE_W+:TYPE_W];
      rq_ifu_jal_f2[slot] = (rq_ifu_slot_type == RQ_FE_TYPE_JUMP) |
          (rq_ifu_slot_type == RQ_FE_TYPE_CALL);
      rq_ifu_ret_f2[slot] = (rq_ifu_slot_type == RQ_FE_TYPE_RET) |
          (rq_ifu_slot_type == RQ_FE_TYPE_RETCALL);
      rq_ifu_cond_f2[slot] = rq_ifu_slot_type == RQ_FE_TYPE_COND;
      rq_ifu_none_f2[slot] = rq_ifu_slot_type == RQ_FE_TYPE_NONE;
    end
  end

  // predicted as a return
  wire [TYPE_W-1:0] rq_ifu_btb_type_end_f2 = rq_ftq_f2_btb_type[rq_ftq_f2_end*TYPE_W+:TYPE_W];
  wire rq_ifu_pred_ret_f2 = rq_ftq_f2_taken & rq_ftq_f2_btb_hit[rq_ftq_f2_end] &
      ((rq_ifu_btb_type_end_f2 == RQ_FE_TYPE_RET) | (rq_ifu_btb_type_end_f2 == RQ_FE_TYPE_RETCALL));

  // causes found in F2
  wire [SLOTS-1:0] rq_ifu_cause_jal_f2 = rq_ifu_in_block_f2 & rq_ifu_jal_f2 & ~rq_ifu_taken_at_f2;
  wire [SLOTS-1:0] rq_ifu_cause_ret_f2 = rq_ifu_in_block_f2 & rq_ifu_ret_f2 &
      ~(rq_ifu_taken_at_f2 & {SLOTS{rq_ifu_pred_ret_f2}});
  wire [SLOTS-1:0] rq_ifu_cause_none_f2 = rq_ifu_taken_at_f2 & rq_ifu_none_f2;
  wire [SLOTS-1:0] rq_ifu_corr_f2 = rq_ifu_cause_jal_f2 | rq_ifu_cause_ret_f2 | rq_ifu_cause_none_f2;
  wire rq_ifu_any_corr_f2 = |rq_ifu_corr_f2;
  wire [SLOTS-1:0] rq_ifu_first_f2 = rq_ifu_corr_f2 & (~rq_ifu_corr_f2 + {{(SLOTS - 1) {1'b0}}, 1'b1});

  // last slot written
  wire [SLOTS-1:0] rq_ifu_last_hot_f2 = rq_ifu_any_corr_f2 ? rq_ifu_first_f2 : rq_ifu_end_hot_f2;
  wire [SLOT_W-1:0] rq_ifu_last_slot_f2 = {
    rq_ifu_last_hot_f2[3] | rq_ifu_last_hot_f2[2], rq_ifu_last_hot_f2[3] | rq_ifu_last_hot_f2[1]
  };
  wire rq_ifu_last_jal_f2 = |(rq_ifu_first_f2 & rq_ifu_cause_jal_f2);
  wire rq_ifu_last_ret_f2 = |(rq_ifu_first_f2 & rq_ifu_cause_ret_f2);
  wire rq_ifu_last_none_f2 = |(rq_ifu_first_f2 & rq_ifu_cause_none_f2);

  // A JAL or a branch predicted taken at the end goes on with its own PC +
  // offset, so F3 only has to compare.
  wire rq_ifu_check_f2 = ~rq_ifu_any_corr_f2 & rq_ftq_f2_taken &
      (|(rq_ifu_end_hot_f2 & (rq_ifu_jal_f2 | rq_ifu_cond_f2)));

  // computed target and type at the last slot
  reg [VPC_W-1:0] rq_ifu_calc_last_f2;
  reg rq_ifu_calc_oor_last_f2;
  reg [TYPE_W-1:0] rq_ifu_type_last_f2;

  always @(*) begin
    rq_ifu_calc_last_f2 = {VPC_W{1'b0}};
    rq_ifu_calc_oor_last_f2 = 1'b0;
    rq_ifu_type_last_f2 = {TYPE_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_ifu_calc_last_f2 = rq_ifu_calc_last_f2 |
          ({VPC_W{rq_ifu_last_hot_f2[slot]}} & rq_ifu_calc_f2[slot*VPC_W+:VPC_W]);
      rq_ifu_calc_oor_last_f2 = rq_ifu_calc_oor_last_f2 |
          (rq_ifu_last_hot_f2[slot] & rq_ifu_calc_oor_f2[slot]);
      rq_ifu_type_last_f2 = rq_ifu_type_last_f2 |
          ({TYPE_W{rq_ifu_last_hot_f2[slot]}} & rq_ifu_type_f2[slot*TYPE_W+:TYPE_W]);
    end
  end

  // corrected prediction of the last slot
  wire rq_ifu_use_calc_f2 = rq_ifu_last_jal_f2 | rq_ifu_check_f2;
  wire rq_ifu_use_pred_f2 = ~rq_ifu_any_corr_f2 & ~rq_ifu_check_f2 & rq_ftq_f2_taken;
  wire rq_ifu_last_taken_f2 = rq_ifu_any_corr_f2 ? ~rq_ifu_last_none_f2 : rq_ftq_f2_taken;
  wire [VPC_W-1:0] rq_ifu_last_target_f2 =
      ({VPC_W{rq_ifu_use_calc_f2}} & rq_ifu_calc_last_f2) |
      ({VPC_W{rq_ifu_last_ret_f2}} & rq_ras_rd_addr) |
      ({VPC_W{rq_ifu_use_pred_f2}} & rq_ftq_f2_target);

  // PC + 4 of the last slot, for cause 4
  wire [CHUNK_W-1:0] rq_ifu_chunk_inc_f2 = rq_ifu_chunk_f2 + {{(CHUNK_W - 1) {1'b0}}, 1'b1};
  wire rq_ifu_last_at_3_f2 = &rq_ifu_last_slot_f2;
  wire [VPC_W-1:0] rq_ifu_next_pc_f2 = rq_ifu_last_at_3_f2 ? {rq_ifu_chunk_inc_f2, {SLOT_W{1'b0}}} :
      {rq_ifu_chunk_f2, rq_ifu_last_slot_f2 + {{(SLOT_W - 1) {1'b0}}, 1'b1}};
  wire rq_ifu_next_oor_f2 = rq_ifu_last_at_3_f2 & (&rq_ifu_chunk_f2);

  // queue write
  wire [IB_CNT_W-1:0] rq_ifu_hit_count_f2 = {1'b0, rq_ifu_last_slot_f2} -
      {1'b0, rq_ifu_start_slot_f2} + {{(IB_CNT_W - 1) {1'b0}}, 1'b1};
  assign rq_ifu_ib_count = rq_ifu_hit_f2 ? rq_ifu_hit_count_f2 :
      {{(IB_CNT_W - 1) {1'b0}}, rq_ifu_fault_f2};

  reg [  SLOT_W-1:0] rq_ifu_src;
  reg [IB_CNT_W-1:0] rq_ifu_ib_last;

  always @(*) begin
    rq_ifu_ib_last = rq_ifu_ib_count - {{(IB_CNT_W - 1) {1'b0}}, 1'b1};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_ifu_src = rq_ifu_start_slot_f2 + slot[SLOT_W-1:0];
      rq_ifu_ib_word[slot*INSN_W+:INSN_W] = rq_ifu_fault_f2 ? {INSN_W{1'b0}} :
          rq_fe_ic_rsp_data[rq_ifu_src*INSN_W+:INSN_W];
      rq_ifu_ib_pc[slot*VPC_W+:VPC_W] = {rq_ifu_chunk_f2, rq_ifu_src};
      rq_ifu_ib_id[slot*ID_W+:ID_W] = rq_ifu_f2_id_q;
      rq_ifu_ib_end[slot] = rq_ifu_ib_last == slot[IB_CNT_W-1:0];
      rq_ifu_ib_taken[slot] = rq_ifu_ib_end[slot] & rq_ifu_hit_f2 & rq_ifu_last_taken_f2;
      rq_ifu_ib_target[slot*VPC_W+:VPC_W] = {VPC_W{rq_ifu_ib_taken[slot]}} & rq_ifu_last_target_f2;
      rq_ifu_ib_fault[slot] = rq_ifu_fault_f2 & (slot == 0);
    end
  end

  // predecode types to the FTQ
  reg [SLOTS*TYPE_W-1:0] rq_ifu_pd_type_f2;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_ifu_pd_type_f2[slot*TYPE_W+:TYPE_W] = {TYPE_W{rq_ifu_in_block_f2[slot]}} &
          rq_ifu_type_f2[slot*TYPE_W+:TYPE_W];
    end
  end

  assign rq_ftq_pd_valid = rq_ifu_hit_f2;
  assign rq_ftq_pd_id = rq_ifu_f2_id_q;
  assign rq_ftq_pd_type = rq_ifu_pd_type_f2;

  // early redirect candidate
  reg [CAUSES-1:0] rq_ifu_cause_f2;

  always @(*) begin
    rq_ifu_cause_f2 = {CAUSES{1'b0}};
    rq_ifu_cause_f2[RQ_FE_ER_JAL] = rq_ifu_last_jal_f2;
    rq_ifu_cause_f2[RQ_FE_ER_JAL_TARGET] = rq_ifu_check_f2 & (|(rq_ifu_end_hot_f2 & rq_ifu_jal_f2));
    rq_ifu_cause_f2[RQ_FE_ER_BR_TARGET] = rq_ifu_check_f2 & (|(rq_ifu_end_hot_f2 & rq_ifu_cond_f2));
    rq_ifu_cause_f2[RQ_FE_ER_RETURN] = rq_ifu_last_ret_f2;
    rq_ifu_cause_f2[RQ_FE_ER_NOT_BRANCH] = rq_ifu_last_none_f2;
  end

  wire rq_ifu_f3_load = rq_ifu_hit_f2 & (rq_ifu_any_corr_f2 | rq_ifu_check_f2);

  // refill wait
  // A refill of the line in the miss cycle itself ends the wait before it
  // starts, and fetch asks again in the next cycle.
  wire [LINE_W-1:0] rq_ifu_line_f2 = rq_ftq_f2_start[VPC_W-1:LINE_SHIFT];
  wire rq_ifu_refill_now = rq_fe_ic_refill_valid & (rq_fe_ic_refill_line == rq_ifu_line_f2);
  wire rq_ifu_refill_seen = rq_ifu_wait_q & rq_fe_ic_refill_valid &
      (rq_fe_ic_refill_line == rq_ifu_wait_line_q);
  wire rq_ifu_wait_start = rq_ifu_miss_f2 & ~rq_ifu_refill_now;

  // control registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ifu_f2_valid_q <= 1'b0;
      rq_ifu_f2_kill_q <= 1'b0;
      rq_ifu_f2_id_q <= {ID_W{1'b0}};
      rq_ifu_wait_q <= 1'b0;
      rq_ifu_wait_line_q <= {LINE_W{1'b0}};
      rq_ifu_stop_q <= 1'b0;
      rq_ifu_f3_valid_q <= 1'b0;
      rq_ifu_er_valid <= 1'b0;
      rq_ifu_er_id <= {ID_W{1'b0}};
      rq_ifu_er_slot <= {SLOT_W{1'b0}};
      rq_ifu_er_taken <= 1'b0;
      rq_ifu_er_target <= {VPC_W{1'b0}};
      rq_ifu_er_oor <= 1'b0;
      rq_ifu_er_type <= {TYPE_W{1'b0}};
      rq_ifu_er_cause <= {CAUSES{1'b0}};
      rq_ifu_ev_miss <= 1'b0;
      rq_ifu_ev_nack <= 1'b0;
      rq_ifu_ev_error <= 1'b0;
    end else begin
      // F1 to F2
      rq_ifu_f2_valid_q <= rq_ifu_go_f1;
      rq_ifu_f2_kill_q  <= rq_ifu_rewind_f2;
      if (rq_ifu_go_f1) begin
        rq_ifu_f2_id_q <= rq_ifu_blk_id_f1;
      end

      // miss wait and stop
      if (rq_bpu_fix_valid) begin
        rq_ifu_wait_q <= 1'b0;
        rq_ifu_stop_q <= 1'b0;
      end else begin
        if (rq_ifu_wait_start) begin
          rq_ifu_wait_q <= 1'b1;
          rq_ifu_wait_line_q <= rq_ifu_line_f2;
        end else if (rq_ifu_refill_seen) begin
          rq_ifu_wait_q <= 1'b0;
        end
        if (rq_ifu_fault_f2) begin
          rq_ifu_stop_q <= 1'b1;
        end
      end

      // F2 to F3
      rq_ifu_f3_valid_q <= rq_ifu_f3_load;

      // early redirect
      rq_ifu_er_valid   <= rq_ifu_er_fire;
      if (rq_ifu_er_fire) begin
        rq_ifu_er_id <= rq_ifu_f3_id_q;
        rq_ifu_er_slot <= rq_ifu_f3_slot_q;
        rq_ifu_er_taken <= rq_ifu_f3_taken_q;
        rq_ifu_er_target <= rq_ifu_f3_target_q;
        rq_ifu_er_oor <= rq_ifu_f3_oor_q;
        rq_ifu_er_type <= rq_ifu_f3_type_q;
        rq_ifu_er_cause <= rq_ifu_f3_cause_q;
      end

      // answers taken
      rq_ifu_ev_miss  <= rq_ifu_miss_f2;
      rq_ifu_ev_nack  <= rq_ifu_nack_f2;
      rq_ifu_ev_error <= rq_ifu_error_f2;
    end
  end

  // F3 data
  always @(posedge clk) begin
    if (rq_ifu_f3_load) begin
      rq_ifu_f3_fixed_q <= rq_ifu_any_corr_f2;
      rq_ifu_f3_id_q <= rq_ifu_f2_id_q;
      rq_ifu_f3_slot_q <= rq_ifu_last_slot_f2;
      rq_ifu_f3_taken_q <= rq_ifu_last_taken_f2;
      rq_ifu_f3_target_q <= rq_ifu_last_none_f2 ? rq_ifu_next_pc_f2 : rq_ifu_last_target_f2;
      rq_ifu_f3_oor_q <= rq_ifu_last_none_f2 ? rq_ifu_next_oor_f2 :
          rq_ifu_use_calc_f2 & rq_ifu_calc_oor_last_f2;
      rq_ifu_f3_type_q <= rq_ifu_type_last_f2;
      rq_ifu_f3_cause_q <= rq_ifu_cause_f2;
      rq_ifu_f3_pred_q <= rq_ftq_f2_target;
    end
  end

endmodule
