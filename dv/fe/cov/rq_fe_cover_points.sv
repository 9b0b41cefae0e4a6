// Test-plan cover points of the fetch front end, bound into rq_fe
//
// The points read the top's ports and the unit ports between the front end's
// units, never a register inside a unit. Where a point needs state (the FTQ
// pointers that have no port, the return-stack top, the use-alternate
// counter, a fetch waiting for a refill) we rebuild it here from the ports by
// the rules of the interface specification. Every helper is worked out at
// the falling edge, when the cycle's inputs and outputs are settled.
module rq_fe_cover_points #(
    parameter int PC_W = 40,
    parameter int FTQ_ENTRIES = 32,
    parameter int IBUF_ENTRIES = 16,
    parameter int RAS_ENTRIES = 16,
    parameter int VPC_W = 38,
    parameter int ID_W = 5,
    parameter int IB_CNT_W = 5
) (
    input wire clk,
    input wire rst_n,
    input wire rq_fe_walk_active,
    input wire rq_fe_redirect_valid,
    input wire rq_fe_flush_valid,
    input wire [2:0] rq_fe_commit_blocks,
    input wire rq_fe_ic_req_valid,
    input wire [PC_W-5:0] rq_fe_ic_req_addr,
    input wire rq_fe_ic_rsp_hit,
    input wire rq_fe_ic_rsp_miss,
    input wire rq_fe_ic_rsp_nack,
    input wire rq_fe_ic_rsp_error,
    input wire rq_fe_ic_refill_valid,
    input wire [PC_W-7:0] rq_fe_ic_refill_line,
    input wire [4:0] rq_fe_ev_early_redirect,
    input wire rq_fe_ev_stall_train,
    input wire rq_fe_ev_ic_miss,
    input wire rq_fe_ev_ic_nack,
    input wire rq_fe_ev_ic_error,
    input wire rq_fe_ev_alloc,
    input wire rq_fe_ev_alloc_fail,
    input wire rq_fe_ev_useful_clear,
    input wire rq_bpu_fix_valid,
    input wire rq_bpu_fix_flush,
    input wire rq_bpu_fix_early,
    input wire rq_btb_rd_en,
    input wire [3:0] rq_btb_p1_hit,
    input wire [11:0] rq_btb_p1_type,
    input wire [VPC_W-1:0] rq_btb_p1_cmp,
    input wire [3:0] rq_btb_p1_target_eq,
    input wire rq_btb_wr_en,
    input wire [1:0] rq_btb_wr_kind,
    input wire rq_btb_wr_done,
    input wire [3:0] rq_tage_p1_taken,
    input wire [3:0] rq_tage_tr_slot,
    input wire [3:0] rq_tage_tr_taken,
    input wire [31:0] rq_tage_tr_meta,
    input wire rq_tage_tr_write,
    input wire rq_tage_tr_apply,
    input wire rq_tage_tr_apply_write,
    input wire [VPC_W-1:0] rq_ubtb_p0_pc,
    input wire [VPC_W-1:0] rq_ras_top_addr,
    input wire rq_ras_p1_valid,
    input wire [ID_W-1:0] rq_ras_p1_id,
    input wire [1:0] rq_ras_p1_op,
    input wire rq_ras_fix_valid,
    input wire [ID_W-1:0] rq_ras_fix_id,
    input wire [1:0] rq_ras_fix_op,
    input wire rq_ras_tr_valid,
    input wire [ID_W-1:0] rq_ras_tr_id,
    input wire rq_ftq_p1_valid,
    input wire [VPC_W-1:0] rq_ftq_p1_start,
    input wire [1:0] rq_ftq_p1_end,
    input wire rq_ftq_p1_taken,
    input wire [3:0] rq_ftq_p1_btb_hit,
    input wire [11:0] rq_ftq_p1_btb_type,
    input wire [31:0] rq_ftq_p1_meta,
    input wire [ID_W-1:0] rq_ftq_wr_id,
    input wire [ID_W:0] rq_ftq_count,
    input wire rq_ftq_fetch_valid,
    input wire [ID_W-1:0] rq_ftq_fetch_id,
    input wire rq_ftq_fetch_adv,
    input wire rq_ftq_fetch_rewind,
    input wire [ID_W-1:0] rq_ftq_tr_id,
    input wire rq_ftq_tr_pop,
    input wire [11:0] rq_ftq_tr_pd_type,
    input wire [1:0] rq_ftq_tr_fin_end,
    input wire rq_ifu_er_valid,
    input wire [2:0] rq_ifu_ib_count,
    input wire [IB_CNT_W-1:0] rq_ibuf_count
);

  localparam int LINE_W = PC_W - 6;
  localparam int LAST = FTQ_ENTRIES - 1;

  localparam bit [2:0] COND = 3'd1;
  localparam bit [2:0] RET = 3'd4;
  localparam bit [2:0] RETCALL = 3'd7;
  localparam bit [1:0] OP_NONE = 2'd0;
  localparam bit [1:0] OP_PUSH = 2'd1;
  localparam bit [1:0] OP_POP = 2'd2;
  localparam bit [1:0] OP_POPPUSH = 2'd3;
  localparam int MISS = 1;
  localparam int NACK = 2;
  localparam int ERROR = 3;

  typedef enum int {
    // the specification's table of events that meet, row by row
    P_MEET_FLUSH_REDIRECT,
    P_MEET_FIX_EARLY,
    P_MEET_FIX_INFLIGHT,
    P_MEET_ANSWER_REWIND,
    P_MEET_FIX_OVERRIDE,
    P_MEET_WRITE_P0,
    P_MEET_READ_P0,
    P_MEET_TRAIN_P0,
    P_MEET_REFILL_NOW,
    P_MEET_REFILL_DROP,
    P_MEET_COMMIT_REDIRECT,
    P_MEET_COMMIT_FLUSH,
    P_MEET_RAS_TRAIN,
    P_MEET_EARLY_ANSWER,
    P_MEET_IBUF_FULL,
    // early redirects by cause
    P_EARLY_CAUSE0,
    P_EARLY_CAUSE1,
    P_EARLY_CAUSE2,
    P_EARLY_CAUSE3,
    P_EARLY_CAUSE4,
    // branch types predicted taken at the end slot and trained
    P_PRED_COND,
    P_PRED_JUMP,
    P_PRED_CALL,
    P_PRED_RET,
    P_PRED_IJUMP,
    P_PRED_ICALL,
    P_PRED_RETCALL,
    P_TRAIN_COND,
    P_TRAIN_JUMP,
    P_TRAIN_CALL,
    P_TRAIN_RET,
    P_TRAIN_IJUMP,
    P_TRAIN_ICALL,
    P_TRAIN_RETCALL,
    // BTB and TAGE training
    P_BTB_INSERT,
    P_BTB_CORRECT,
    P_BTB_INVALIDATE,
    P_TAGE_ALLOC,
    P_TAGE_ALLOC_FAIL,
    P_TAGE_TICK_CLEAR,
    P_USEALT_FROM_ALT,
    P_USEALT_FROM_WEAK,
    P_USEALT_UP,
    P_USEALT_DOWN,
    // return stack
    P_RAS_OVERFLOW,
    P_RAS_FIX_NONE,
    P_RAS_FIX_PUSH,
    P_RAS_FIX_POP,
    P_RAS_FIX_POPPUSH,
    // queues and pointers
    P_FTQ_FULL,
    P_WRAP_PREDICT,
    P_WRAP_FETCH,
    P_WRAP_PREFETCH,
    P_WRAP_COMMIT,
    P_WRAP_TRAIN,
    P_IBUF_FULL,
    // cache answers followed by a hitting block
    P_MISS_THEN_HIT,
    P_NACK_THEN_HIT,
    P_ERROR_THEN_HIT,
    P_REFILL_THEN_HIT,
    POINTS
  } point_t;

  bit [POINTS-1:0] hit;
  int count[POINTS];

  // previous cycle
  bit req_q;
  bit [LINE_W-1:0] req_line_q;
  bit [LINE_W-1:0] req_line_q2;
  bit refill_match_q;
  bit bad_with_req_q;
  bit bad_answer_q;
  bit rd_en_q;
  bit override_q;
  bit [VPC_W-1:0] p0_pc_q;
  bit train_read_due_q;
  bit read_first_q;

  // fetch after a taken miss, nack or error
  int last_bad;
  bit waiting;
  bit refilled;
  bit [LINE_W-1:0] wait_line;
  bit rerequest_q;

  // return stack rebuilt from its ports: the action of each block, and
  // whether the top and each checkpoint name a block's push
  bit [1:0] ras_op[FTQ_ENTRIES];
  bit ckpt_push[FTQ_ENTRIES];
  bit [ID_W-1:0] ckpt_id[FTQ_ENTRIES];
  bit top_push;
  bit [ID_W-1:0] top_id;
  int ras_depth;

  int usealt;

  // FTQ pointers with a lap bit
  bit [ID_W:0] train_ptr;
  bit [ID_W:0] commit_ptr;
  bit [ID_W:0] prefetch_ptr;
  bit fix_q;
  bit flush_q;

  function automatic bit [LINE_W-1:0] line_of_chunk(bit [PC_W-5:0] chunk);
    return chunk[PC_W-5:2];
  endfunction

  // The next PC P1 works out for the block that P0 read in the previous
  // cycle, compared with the one P0 chose, through the same one-bit
  // compares the override uses.
  function automatic bit p1_disagrees();
    for (int k = 0; k < 4; k++) begin
      bit [2:0] kind;
      kind = rq_btb_p1_type[3*k+:3];
      if (rq_btb_p1_hit[k] && (kind != COND || rq_tage_p1_taken[k])) begin
        if (kind == RET || kind == RETCALL) return rq_ras_top_addr != rq_btb_p1_cmp;
        return !rq_btb_p1_target_eq[k];
      end
    end
    return {p0_pc_q[VPC_W-1:2] + 1'b1, 2'b00} != rq_btb_p1_cmp;
  endfunction

  function automatic void step_usealt(bit [7:0] meta, bit outcome, inout bit [POINTS-1:0] now);
    bit provider_taken;
    bit is_weak;
    if (meta[2:0] == 0) return;
    provider_taken = meta[5:3] >= 4;
    is_weak = meta[5:3] == 3 || meta[5:3] == 4;
    if (!is_weak || provider_taken == meta[6]) return;
    if (meta[6] == outcome) begin
      if (usealt < 15) begin
        now[P_USEALT_UP] = 1;
        usealt++;
      end
    end else if (usealt > 0) begin
      now[P_USEALT_DOWN] = 1;
      usealt--;
    end
  endfunction

  always @(negedge clk) begin : sample
    bit [POINTS-1:0] now;
    bit bad_answer;
    bit taken_hit;
    bit p1_block;
    bit override_now;
    bit [ID_W:0] predict_ptr;
    bit [ID_W:0] fetch_ptr;
    bit [ID_W-1:0] fetch_gap;
    bit backend_fix;
    bit write_cycle;
    bit [7:0] meta;
    int kind;
    int advance;

    now = '0;
    if (rst_n !== 1'b1) begin
      hit = '0;
      req_q = 0;
      refill_match_q = 0;
      bad_with_req_q = 0;
      bad_answer_q = 0;
      rd_en_q = 0;
      override_q = 0;
      train_read_due_q = 0;
      read_first_q = 0;
      last_bad = 0;
      waiting = 0;
      rerequest_q = 0;
      top_push = 0;
      ras_depth = 0;
      usealt = 8;
      train_ptr = '0;
      commit_ptr = '0;
      prefetch_ptr = '0;
      fix_q = 0;
      flush_q = 0;
      foreach (ras_op[i]) begin
        ras_op[i] = OP_NONE;
        ckpt_push[i] = 0;
      end
    end else begin
      bad_answer = rq_fe_ic_rsp_miss || rq_fe_ic_rsp_nack || rq_fe_ic_rsp_error;
      taken_hit = rq_fe_ic_rsp_hit && rq_ifu_ib_count != 0;
      backend_fix = rq_bpu_fix_valid && !rq_bpu_fix_early;
      write_cycle = rq_btb_wr_en || rq_tage_tr_apply_write;

      // P1 holds a block that P0 read, not dropped by an override
      p1_block = rd_en_q && !write_cycle && !override_q;
      override_now = p1_block && p1_disagrees();

      // events that meet
      now[P_MEET_FLUSH_REDIRECT] = rq_fe_flush_valid && rq_fe_redirect_valid;
      now[P_MEET_FIX_EARLY] = backend_fix && rq_ifu_er_valid;
      now[P_MEET_FIX_INFLIGHT] = backend_fix && p1_block && rq_ibuf_count != 0;
      now[P_MEET_ANSWER_REWIND] = bad_with_req_q && (rq_fe_ev_ic_miss || rq_fe_ev_ic_nack || rq_fe_ev_ic_error);
      now[P_MEET_FIX_OVERRIDE] = rq_bpu_fix_valid && override_now;
      now[P_MEET_WRITE_P0] = rq_bpu_fix_valid && write_cycle;
      now[P_MEET_READ_P0] = read_first_q && !write_cycle;
      now[P_MEET_TRAIN_P0] = rq_fe_ev_stall_train;
      now[P_MEET_REFILL_NOW] = rq_fe_ev_ic_miss && refill_match_q;
      now[P_MEET_REFILL_DROP] = backend_fix && waiting;
      now[P_MEET_COMMIT_REDIRECT] = rq_fe_commit_blocks != 0 && rq_fe_redirect_valid;
      now[P_MEET_COMMIT_FLUSH] = rq_fe_commit_blocks != 0 && rq_fe_flush_valid;
      now[P_MEET_RAS_TRAIN] = rq_ras_tr_valid && rq_ras_p1_valid && top_push && top_id == rq_ras_tr_id &&
          ras_op[rq_ras_tr_id] inside {OP_PUSH, OP_POPPUSH};
      now[P_MEET_EARLY_ANSWER] = rq_bpu_fix_early && bad_answer_q;
      now[P_MEET_IBUF_FULL] = rq_ftq_fetch_valid && !rq_fe_ic_req_valid && !rq_bpu_fix_valid && !waiting &&
          last_bad != ERROR && rq_ibuf_count > IBUF_ENTRIES - 4;

      for (int i = 0; i < 5; i++) now[P_EARLY_CAUSE0+i] = rq_fe_ev_early_redirect[i];

      // branch types
      kind = rq_ftq_p1_btb_type[3*rq_ftq_p1_end+:3];
      if (rq_ftq_p1_valid && rq_ftq_p1_taken && rq_ftq_p1_btb_hit[rq_ftq_p1_end] && kind != 0)
        now[P_PRED_COND+kind-1] = 1;
      kind = rq_ftq_tr_pd_type[3*rq_ftq_tr_fin_end+:3];
      if (rq_ftq_tr_pop && kind != 0) now[P_TRAIN_COND+kind-1] = 1;

      // BTB and TAGE
      now[P_BTB_INSERT] = rq_btb_wr_en && rq_btb_wr_done && rq_btb_wr_kind == 2'd1;
      now[P_BTB_CORRECT] = rq_btb_wr_en && rq_btb_wr_done && rq_btb_wr_kind == 2'd2;
      now[P_BTB_INVALIDATE] = rq_btb_wr_en && rq_btb_wr_done && rq_btb_wr_kind == 2'd3;
      now[P_TAGE_ALLOC] = rq_fe_ev_alloc;
      now[P_TAGE_ALLOC_FAIL] = rq_fe_ev_alloc_fail;
      now[P_TAGE_TICK_CLEAR] = rq_fe_ev_useful_clear;

      // final direction of a weak provider's slot
      if (rq_ftq_p1_valid)
        for (int k = 0; k < 4; k++) begin
          meta = rq_ftq_p1_meta[8*k+:8];
          if (k >= rq_ftq_p1_start[1:0] && k <= rq_ftq_p1_end && rq_ftq_p1_btb_hit[k] &&
              rq_ftq_p1_btb_type[3*k+:3] == COND && meta[2:0] != 0 && (meta[5:3] == 3 || meta[5:3] == 4) &&
              (meta[5:3] >= 4) != meta[6]) begin
            if (meta[7] == meta[6]) now[P_USEALT_FROM_ALT] = 1;
            else now[P_USEALT_FROM_WEAK] = 1;
          end
        end
      if (rq_tage_tr_apply)
        for (int k = 0; k < 4; k++)
          if (rq_tage_tr_slot[k]) step_usealt(rq_tage_tr_meta[8*k+:8], rq_tage_tr_taken[k], now);

      // return stack repair and the committed depth
      if (rq_ras_fix_valid) now[P_RAS_FIX_NONE+rq_ras_fix_op] = 1;
      if (rq_ras_tr_valid)
        case (ras_op[rq_ras_tr_id])
          OP_PUSH: begin
            if (ras_depth == RAS_ENTRIES) now[P_RAS_OVERFLOW] = 1;
            else ras_depth++;
          end
          OP_POP: if (ras_depth > 0) ras_depth--;
          default: ;
        endcase
      if (rq_ras_p1_valid) begin
        ras_op[rq_ras_p1_id] = rq_ras_p1_op;
        ckpt_push[rq_ras_p1_id] = top_push;
        ckpt_id[rq_ras_p1_id] = top_id;
        if (rq_ras_p1_op inside {OP_PUSH, OP_POPPUSH}) begin
          top_push = 1;
          top_id = rq_ras_p1_id;
        end else if (rq_ras_p1_op == OP_POP) top_push = 0;
      end
      if (rq_ras_fix_valid) begin
        ras_op[rq_ras_fix_id] = rq_ras_fix_op;
        top_push = ckpt_push[rq_ras_fix_id];
        top_id = ckpt_id[rq_ras_fix_id];
        if (rq_ras_fix_op inside {OP_PUSH, OP_POPPUSH}) begin
          top_push = 1;
          top_id = rq_ras_fix_id;
        end else if (rq_ras_fix_op == OP_POP) top_push = 0;
      end
      if (rq_ras_tr_valid) begin
        if (top_push && top_id == rq_ras_tr_id) top_push = 0;
        foreach (ckpt_push[i]) if (ckpt_push[i] && ckpt_id[i] == rq_ras_tr_id) ckpt_push[i] = 0;
      end

      // FTQ and instruction queue
      now[P_FTQ_FULL] = rq_ftq_count == FTQ_ENTRIES;
      now[P_IBUF_FULL] = rq_ibuf_count == IBUF_ENTRIES;
      now[P_WRAP_PREDICT] = rq_ftq_p1_valid && rq_ftq_wr_id == LAST;
      now[P_WRAP_FETCH] = rq_ftq_fetch_adv && !rq_ftq_fetch_rewind && !rq_bpu_fix_valid && rq_ftq_fetch_id == LAST;
      now[P_WRAP_TRAIN] = rq_ftq_tr_pop && rq_ftq_tr_id == LAST;

      // The commit and prefetch pointers have no port. Both are set to the
      // predict pointer by the fix that precedes them (the commit pointer by
      // a flush only), and between fixes the commit pointer steps by the
      // commit count and the prefetch pointer by one block a cycle while it
      // is short of the predict pointer or fetch takes its block.
      predict_ptr = train_ptr + rq_ftq_count;
      fetch_gap = rq_ftq_wr_id - rq_ftq_fetch_id;
      fetch_ptr = predict_ptr - (fetch_gap == 0 && rq_ftq_fetch_valid ? FTQ_ENTRIES : fetch_gap);
      if (fix_q) prefetch_ptr = predict_ptr;
      if (flush_q) begin
        advance = int'(rq_ftq_wr_id - commit_ptr[ID_W-1:0]);
        if (int'(commit_ptr[ID_W-1:0]) + advance > LAST) now[P_WRAP_COMMIT] = 1;
        commit_ptr = predict_ptr;
      end
      if (int'(commit_ptr[ID_W-1:0]) + int'(rq_fe_commit_blocks) > LAST) now[P_WRAP_COMMIT] = 1;
      commit_ptr += rq_fe_commit_blocks;
      if (!rq_bpu_fix_valid &&
          (prefetch_ptr != predict_ptr || (prefetch_ptr == fetch_ptr && rq_ftq_fetch_adv && !rq_ftq_fetch_rewind))) begin
        if (prefetch_ptr[ID_W-1:0] == LAST) now[P_WRAP_PREFETCH] = 1;
        prefetch_ptr++;
      end
      if (rq_ftq_tr_pop) train_ptr++;
      fix_q = rq_bpu_fix_valid;
      flush_q = rq_bpu_fix_valid && rq_bpu_fix_flush;

      // answers followed by a hitting block
      if (taken_hit) begin
        if (last_bad == MISS) now[P_MISS_THEN_HIT] = 1;
        if (last_bad == NACK) now[P_NACK_THEN_HIT] = 1;
        if (last_bad == ERROR) now[P_ERROR_THEN_HIT] = 1;
        if (rerequest_q) now[P_REFILL_THEN_HIT] = 1;
        last_bad = 0;
      end
      rerequest_q = 0;
      if (waiting && rq_fe_ic_req_valid) begin
        rerequest_q = refilled;
        waiting = 0;
      end
      if (rq_bpu_fix_valid) waiting = 0;
      if (waiting && rq_fe_ic_refill_valid && rq_fe_ic_refill_line == wait_line) refilled = 1;
      if (rq_fe_ev_ic_miss) begin
        last_bad = MISS;
        waiting = !rq_bpu_fix_valid;
        wait_line = req_line_q2;
        refilled = refill_match_q || (rq_fe_ic_refill_valid && rq_fe_ic_refill_line == req_line_q2);
      end
      if (rq_fe_ev_ic_nack) last_bad = NACK;
      if (rq_fe_ev_ic_error) last_bad = ERROR;

      // registered for the next cycle
      refill_match_q = req_q && rq_fe_ic_refill_valid && rq_fe_ic_refill_line == req_line_q;
      bad_with_req_q = bad_answer && rq_fe_ic_req_valid;
      bad_answer_q = bad_answer;
      req_q = rq_fe_ic_req_valid;
      req_line_q2 = req_line_q;
      req_line_q = line_of_chunk(rq_fe_ic_req_addr);
      rd_en_q = rq_btb_rd_en && !rq_fe_walk_active;
      override_q = override_now && !rq_bpu_fix_valid;
      p0_pc_q = rq_ubtb_p0_pc;
      // A training read due in the apply cycle must wait for P0's read. We
      // know it waited when no write follows the read port's use.
      read_first_q = rq_bpu_fix_valid && train_read_due_q && rq_btb_rd_en;
      train_read_due_q = rq_ftq_tr_pop && rq_tage_tr_write;

      for (int i = 0; i < POINTS; i++) if (now[i]) count[i]++;
      hit = now;
    end
  end

  function automatic string point_name(int i);
    string name;
    point_t point;
    point = point_t'(i);
    name = point.name();
    name = name.tolower();
    return {"cover_", name.substr(2, name.len() - 1)};
  endfunction

  function automatic int hits_of(string name);
    for (int i = 0; i < POINTS; i++) if (point_name(i) == name) return count[i];
    $error("no cover point named %s", name);
    return 0;
  endfunction

  final for (int i = 0; i < POINTS; i++) $display("COVER %s %0d", point_name(i), count[i]);

  default clocking cb @(posedge clk);
  endclocking

  cover_meet_flush_redirect : cover property (disable iff (!rst_n) hit[P_MEET_FLUSH_REDIRECT]);
  cover_meet_fix_early : cover property (disable iff (!rst_n) hit[P_MEET_FIX_EARLY]);
  cover_meet_fix_inflight : cover property (disable iff (!rst_n) hit[P_MEET_FIX_INFLIGHT]);
  cover_meet_answer_rewind : cover property (disable iff (!rst_n) hit[P_MEET_ANSWER_REWIND]);
  cover_meet_fix_override : cover property (disable iff (!rst_n) hit[P_MEET_FIX_OVERRIDE]);
  cover_meet_write_p0 : cover property (disable iff (!rst_n) hit[P_MEET_WRITE_P0]);
  cover_meet_read_p0 : cover property (disable iff (!rst_n) hit[P_MEET_READ_P0]);
  cover_meet_train_p0 : cover property (disable iff (!rst_n) hit[P_MEET_TRAIN_P0]);
  cover_meet_refill_now : cover property (disable iff (!rst_n) hit[P_MEET_REFILL_NOW]);
  cover_meet_refill_drop : cover property (disable iff (!rst_n) hit[P_MEET_REFILL_DROP]);
  cover_meet_commit_redirect : cover property (disable iff (!rst_n) hit[P_MEET_COMMIT_REDIRECT]);
  cover_meet_commit_flush : cover property (disable iff (!rst_n) hit[P_MEET_COMMIT_FLUSH]);
  cover_meet_ras_train : cover property (disable iff (!rst_n) hit[P_MEET_RAS_TRAIN]);
  cover_meet_early_answer : cover property (disable iff (!rst_n) hit[P_MEET_EARLY_ANSWER]);
  cover_meet_ibuf_full : cover property (disable iff (!rst_n) hit[P_MEET_IBUF_FULL]);
  cover_early_cause0 : cover property (disable iff (!rst_n) hit[P_EARLY_CAUSE0]);
  cover_early_cause1 : cover property (disable iff (!rst_n) hit[P_EARLY_CAUSE1]);
  cover_early_cause2 : cover property (disable iff (!rst_n) hit[P_EARLY_CAUSE2]);
  cover_early_cause3 : cover property (disable iff (!rst_n) hit[P_EARLY_CAUSE3]);
  cover_early_cause4 : cover property (disable iff (!rst_n) hit[P_EARLY_CAUSE4]);
  cover_pred_cond : cover property (disable iff (!rst_n) hit[P_PRED_COND]);
  cover_pred_jump : cover property (disable iff (!rst_n) hit[P_PRED_JUMP]);
  cover_pred_call : cover property (disable iff (!rst_n) hit[P_PRED_CALL]);
  cover_pred_ret : cover property (disable iff (!rst_n) hit[P_PRED_RET]);
  cover_pred_ijump : cover property (disable iff (!rst_n) hit[P_PRED_IJUMP]);
  cover_pred_icall : cover property (disable iff (!rst_n) hit[P_PRED_ICALL]);
  cover_pred_retcall : cover property (disable iff (!rst_n) hit[P_PRED_RETCALL]);
  cover_train_cond : cover property (disable iff (!rst_n) hit[P_TRAIN_COND]);
  cover_train_jump : cover property (disable iff (!rst_n) hit[P_TRAIN_JUMP]);
  cover_train_call : cover property (disable iff (!rst_n) hit[P_TRAIN_CALL]);
  cover_train_ret : cover property (disable iff (!rst_n) hit[P_TRAIN_RET]);
  cover_train_ijump : cover property (disable iff (!rst_n) hit[P_TRAIN_IJUMP]);
  cover_train_icall : cover property (disable iff (!rst_n) hit[P_TRAIN_ICALL]);
  cover_train_retcall : cover property (disable iff (!rst_n) hit[P_TRAIN_RETCALL]);
  cover_btb_insert : cover property (disable iff (!rst_n) hit[P_BTB_INSERT]);
  cover_btb_correct : cover property (disable iff (!rst_n) hit[P_BTB_CORRECT]);
  cover_btb_invalidate : cover property (disable iff (!rst_n) hit[P_BTB_INVALIDATE]);
  cover_tage_alloc : cover property (disable iff (!rst_n) hit[P_TAGE_ALLOC]);
  cover_tage_alloc_fail : cover property (disable iff (!rst_n) hit[P_TAGE_ALLOC_FAIL]);
  cover_tage_tick_clear : cover property (disable iff (!rst_n) hit[P_TAGE_TICK_CLEAR]);
  cover_usealt_from_alt : cover property (disable iff (!rst_n) hit[P_USEALT_FROM_ALT]);
  cover_usealt_from_weak : cover property (disable iff (!rst_n) hit[P_USEALT_FROM_WEAK]);
  cover_usealt_up : cover property (disable iff (!rst_n) hit[P_USEALT_UP]);
  cover_usealt_down : cover property (disable iff (!rst_n) hit[P_USEALT_DOWN]);
  cover_ras_overflow : cover property (disable iff (!rst_n) hit[P_RAS_OVERFLOW]);
  cover_ras_fix_none : cover property (disable iff (!rst_n) hit[P_RAS_FIX_NONE]);
  cover_ras_fix_push : cover property (disable iff (!rst_n) hit[P_RAS_FIX_PUSH]);
  cover_ras_fix_pop : cover property (disable iff (!rst_n) hit[P_RAS_FIX_POP]);
  cover_ras_fix_poppush : cover property (disable iff (!rst_n) hit[P_RAS_FIX_POPPUSH]);
  cover_ftq_full : cover property (disable iff (!rst_n) hit[P_FTQ_FULL]);
  cover_wrap_predict : cover property (disable iff (!rst_n) hit[P_WRAP_PREDICT]);
  cover_wrap_fetch : cover property (disable iff (!rst_n) hit[P_WRAP_FETCH]);
  cover_wrap_prefetch : cover property (disable iff (!rst_n) hit[P_WRAP_PREFETCH]);
  cover_wrap_commit : cover property (disable iff (!rst_n) hit[P_WRAP_COMMIT]);
  cover_wrap_train : cover property (disable iff (!rst_n) hit[P_WRAP_TRAIN]);
  cover_ibuf_full : cover property (disable iff (!rst_n) hit[P_IBUF_FULL]);
  cover_miss_then_hit : cover property (disable iff (!rst_n) hit[P_MISS_THEN_HIT]);
  cover_nack_then_hit : cover property (disable iff (!rst_n) hit[P_NACK_THEN_HIT]);
  cover_error_then_hit : cover property (disable iff (!rst_n) hit[P_ERROR_THEN_HIT]);
  cover_refill_then_hit : cover property (disable iff (!rst_n) hit[P_REFILL_THEN_HIT]);

endmodule

bind rq_fe rq_fe_cover_points #(
    .PC_W(PC_W),
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .IBUF_ENTRIES(IBUF_ENTRIES),
    .RAS_ENTRIES(RAS_ENTRIES),
    .VPC_W(VPC_W),
    .ID_W(ID_W),
    .IB_CNT_W(IB_CNT_W)
) u_cover_points (
    .clk(clk),
    .rst_n(rst_n),
    .rq_fe_walk_active(rq_fe_walk_active),
    .rq_fe_redirect_valid(rq_fe_redirect_valid),
    .rq_fe_flush_valid(rq_fe_flush_valid),
    .rq_fe_commit_blocks(rq_fe_commit_blocks),
    .rq_fe_ic_req_valid(rq_fe_ic_req_valid),
    .rq_fe_ic_req_addr(rq_fe_ic_req_addr),
    .rq_fe_ic_rsp_hit(rq_fe_ic_rsp_hit),
    .rq_fe_ic_rsp_miss(rq_fe_ic_rsp_miss),
    .rq_fe_ic_rsp_nack(rq_fe_ic_rsp_nack),
    .rq_fe_ic_rsp_error(rq_fe_ic_rsp_error),
    .rq_fe_ic_refill_valid(rq_fe_ic_refill_valid),
    .rq_fe_ic_refill_line(rq_fe_ic_refill_line),
    .rq_fe_ev_early_redirect(rq_fe_ev_early_redirect),
    .rq_fe_ev_stall_train(rq_fe_ev_stall_train),
    .rq_fe_ev_ic_miss(rq_fe_ev_ic_miss),
    .rq_fe_ev_ic_nack(rq_fe_ev_ic_nack),
    .rq_fe_ev_ic_error(rq_fe_ev_ic_error),
    .rq_fe_ev_alloc(rq_fe_ev_alloc),
    .rq_fe_ev_alloc_fail(rq_fe_ev_alloc_fail),
    .rq_fe_ev_useful_clear(rq_fe_ev_useful_clear),
    .rq_bpu_fix_valid(rq_bpu_fix_valid),
    .rq_bpu_fix_flush(rq_bpu_fix_flush),
    .rq_bpu_fix_early(rq_bpu_fix_early),
    .rq_btb_rd_en(rq_btb_rd_en),
    .rq_btb_p1_hit(rq_btb_p1_hit),
    .rq_btb_p1_type(rq_btb_p1_type),
    .rq_btb_p1_cmp(rq_btb_p1_cmp),
    .rq_btb_p1_target_eq(rq_btb_p1_target_eq),
    .rq_btb_wr_en(rq_btb_wr_en),
    .rq_btb_wr_kind(rq_btb_wr_kind),
    .rq_btb_wr_done(rq_btb_wr_done),
    .rq_tage_p1_taken(rq_tage_p1_taken),
    .rq_tage_tr_slot(rq_tage_tr_slot),
    .rq_tage_tr_taken(rq_tage_tr_taken),
    .rq_tage_tr_meta(rq_tage_tr_meta),
    .rq_tage_tr_write(rq_tage_tr_write),
    .rq_tage_tr_apply(rq_tage_tr_apply),
    .rq_tage_tr_apply_write(rq_tage_tr_apply_write),
    .rq_ubtb_p0_pc(rq_ubtb_p0_pc),
    .rq_ras_top_addr(rq_ras_top_addr),
    .rq_ras_p1_valid(rq_ras_p1_valid),
    .rq_ras_p1_id(rq_ras_p1_id),
    .rq_ras_p1_op(rq_ras_p1_op),
    .rq_ras_fix_valid(rq_ras_fix_valid),
    .rq_ras_fix_id(rq_ras_fix_id),
    .rq_ras_fix_op(rq_ras_fix_op),
    .rq_ras_tr_valid(rq_ras_tr_valid),
    .rq_ras_tr_id(rq_ras_tr_id),
    .rq_ftq_p1_valid(rq_ftq_p1_valid),
    .rq_ftq_p1_start(rq_ftq_p1_start),
    .rq_ftq_p1_end(rq_ftq_p1_end),
    .rq_ftq_p1_taken(rq_ftq_p1_taken),
    .rq_ftq_p1_btb_hit(rq_ftq_p1_btb_hit),
    .rq_ftq_p1_btb_type(rq_ftq_p1_btb_type),
    .rq_ftq_p1_meta(rq_ftq_p1_meta),
    .rq_ftq_wr_id(rq_ftq_wr_id),
    .rq_ftq_count(rq_ftq_count),
    .rq_ftq_fetch_valid(rq_ftq_fetch_valid),
    .rq_ftq_fetch_id(rq_ftq_fetch_id),
    .rq_ftq_fetch_adv(rq_ftq_fetch_adv),
    .rq_ftq_fetch_rewind(rq_ftq_fetch_rewind),
    .rq_ftq_tr_id(rq_ftq_tr_id),
    .rq_ftq_tr_pop(rq_ftq_tr_pop),
    .rq_ftq_tr_pd_type(rq_ftq_tr_pd_type),
    .rq_ftq_tr_fin_end(rq_ftq_tr_fin_end),
    .rq_ifu_er_valid(rq_ifu_er_valid),
    .rq_ifu_ib_count(rq_ifu_ib_count),
    .rq_ibuf_count(rq_ibuf_count)
);
