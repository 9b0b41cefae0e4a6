// Every P1 prediction against the reference predictor, trained in the RTL's order
module rq_fe_pred_chk #(
    parameter PC_W = 40,
    parameter FTQ_ENTRIES = 32,
    parameter T0_ROWS = 1024,
    parameter TAGE_ROWS = 256,
    parameter BTB_SETS = 256,
    parameter RAS_ENTRIES = 16
) (
    clk,
    rst_n,
    rq_ftq_p1_valid,
    rq_ftq_p1_start,
    rq_ftq_p1_oor,
    rq_ftq_p1_end,
    rq_ftq_p1_taken,
    rq_ftq_p1_target,
    rq_ftq_p1_hist_idx,
    rq_ftq_p1_btb_hit,
    rq_ftq_p1_btb_way,
    rq_ftq_p1_btb_type,
    rq_ftq_p1_meta,
    rq_ftq_wr_id,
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
    rq_bpu_fix_valid,
    rq_bpu_fix_flush,
    rq_bpu_fix_early,
    rq_bpu_fix_id,
    rq_bpu_fix_slot,
    rq_bpu_fix_target,
    rq_ftq_fix_start,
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
    rq_tage_tr_apply,
    rq_tage_tr_apply_write,
    rq_btb_wr_en,
    rq_btb_wr_kind,
    rq_tage_walk_en,
    rq_tage_walk_idx,
    rq_btb_walk_en,
    rq_btb_walk_idx
);

  import rq_fe_pred_pkg::*;

  `include "rq_fe_defs.vh"

  localparam VPC_W = PC_W - 2;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam TYPE_W = RQ_FE_TYPE_W;
  localparam META_W = RQ_FE_META_W;
  localparam HIST_W = RQ_FE_HIST_W;
  localparam WAY_W = RQ_FE_BTB_WAY_W;
  localparam N0 = $clog2(T0_ROWS);
  localparam NS = $clog2(BTB_SETS);
  localparam SHOWN_MAX = 20;

  input logic clk;
  input logic rst_n;
  input logic rq_ftq_p1_valid;
  input logic [VPC_W-1:0] rq_ftq_p1_start;
  input logic rq_ftq_p1_oor;
  input logic [SLOT_W-1:0] rq_ftq_p1_end;
  input logic rq_ftq_p1_taken;
  input logic [VPC_W-1:0] rq_ftq_p1_target;
  input logic [HIST_W-1:0] rq_ftq_p1_hist_idx;
  input logic [SLOTS-1:0] rq_ftq_p1_btb_hit;
  input logic [SLOTS*WAY_W-1:0] rq_ftq_p1_btb_way;
  input logic [SLOTS*TYPE_W-1:0] rq_ftq_p1_btb_type;
  input logic [SLOTS*META_W-1:0] rq_ftq_p1_meta;
  input logic [ID_W-1:0] rq_ftq_wr_id;
  input logic [VPC_W-1:0] rq_ras_top_addr;
  input logic rq_ras_p1_valid;
  input logic [ID_W-1:0] rq_ras_p1_id;
  input logic [RQ_FE_RAS_OP_W-1:0] rq_ras_p1_op;
  input logic [VPC_W-1:0] rq_ras_p1_addr;
  input logic rq_ras_fix_valid;
  input logic [ID_W-1:0] rq_ras_fix_id;
  input logic [RQ_FE_RAS_OP_W-1:0] rq_ras_fix_op;
  input logic [VPC_W-1:0] rq_ras_fix_addr;
  input logic rq_ras_tr_valid;
  input logic [ID_W-1:0] rq_ras_tr_id;
  input logic rq_bpu_fix_valid;
  input logic rq_bpu_fix_flush;
  input logic rq_bpu_fix_early;
  input logic [ID_W-1:0] rq_bpu_fix_id;
  input logic [SLOT_W-1:0] rq_bpu_fix_slot;
  input logic [VPC_W-1:0] rq_bpu_fix_target;
  input logic [VPC_W-1:0] rq_ftq_fix_start;
  input logic [SLOTS*TYPE_W-1:0] rq_ftq_fix_pd_type;
  input logic rq_ftq_tr_valid;
  input logic [ID_W-1:0] rq_ftq_tr_id;
  input logic [VPC_W-1:0] rq_ftq_tr_start;
  input logic rq_ftq_tr_oor;
  input logic [SLOT_W-1:0] rq_ftq_tr_pred_end;
  input logic rq_ftq_tr_pred_taken;
  input logic [VPC_W-1:0] rq_ftq_tr_pred_target;
  input logic [HIST_W-1:0] rq_ftq_tr_hist_idx;
  input logic [SLOTS-1:0] rq_ftq_tr_btb_hit;
  input logic [SLOTS*WAY_W-1:0] rq_ftq_tr_btb_way;
  input logic [SLOTS*TYPE_W-1:0] rq_ftq_tr_btb_type;
  input logic [SLOTS*META_W-1:0] rq_ftq_tr_meta;
  input logic [SLOTS*TYPE_W-1:0] rq_ftq_tr_pd_type;
  input logic [SLOT_W-1:0] rq_ftq_tr_fin_end;
  input logic rq_ftq_tr_fin_taken;
  input logic [VPC_W-1:0] rq_ftq_tr_fin_target;
  input logic rq_ftq_tr_pop;
  input logic rq_tage_tr_apply;
  input logic rq_tage_tr_apply_write;
  input logic rq_btb_wr_en;
  input logic [RQ_FE_BTB_KIND_W-1:0] rq_btb_wr_kind;
  input logic rq_tage_walk_en;
  input logic [N0-1:0] rq_tage_walk_idx;
  input logic rq_btb_walk_en;
  input logic [NS-1:0] rq_btb_walk_idx;

  // one block popped for training, as the model takes it
  typedef struct {
    bit [ID_W-1:0] id;
    bit [VPC_W-1:0] start;
    tage_train_t tage;
    bit [RQ_FE_BTB_KIND_W-1:0] kind;
    int set;
    int tag;
    int way;
    int slot;
    btype_t btype;
    vpc_t target;
  } train_t;

  // the P1 write of a live block, as the RTL wrote it
  typedef struct {
    bit valid;
    logic [VPC_W-1:0] start;
    logic oor;
    logic [SLOT_W-1:0] pred_end;
    logic pred_taken;
    logic [VPC_W-1:0] pred_target;
    logic [HIST_W-1:0] hist_idx;
    logic [SLOTS-1:0] btb_hit;
    logic [SLOTS*WAY_W-1:0] btb_way;
    logic [SLOTS*TYPE_W-1:0] btb_type;
    logic [SLOTS*META_W-1:0] meta;
  } written_t;

  rq_fe_tage_model tage = new();
  rq_fe_btb_model btb = new();
  rq_fe_ras_ref_model ras = new(FTQ_ENTRIES);
  train_t pending[$];
  written_t written[FTQ_ENTRIES];

  // the model's taken end slot of each live block, for the delay-matched figure
  bit [SLOTS-1:0] model_end_taken[FTQ_ENTRIES];

  int cycle;
  bit debug = $test$plusargs("DEBUG");
  longint unsigned p1_writes;
  longint unsigned blocks_checked;
  longint unsigned oor_blocks;
  longint unsigned trainings;
  longint unsigned training_writes;
  longint unsigned mismatches;
  longint unsigned moved_counter_steps;
  longint unsigned returns_checked;
  longint unsigned tops_checked;
  longint unsigned early_returns_checked;
  longint unsigned ras_meets_p1;
  longint unsigned ras_actions[RQ_FE_RAS_OP_W**2];
  longint unsigned ras_fix_actions[RQ_FE_RAS_OP_W**2];
  longint unsigned ras_meets_fix;

  initial begin
    if (PC_W != rq_fe_pred_pkg::PC_W || T0_ROWS != rq_fe_pred_pkg::T0_ROWS ||
        TAGE_ROWS != rq_fe_pred_pkg::TAGE_ROWS || BTB_SETS != rq_fe_pred_pkg::BTB_SETS ||
        RAS_ENTRIES != rq_fe_pred_pkg::RAS_ENTRIES)
      $error("prediction checker: the reference model is built for PC_W %0d, T0_ROWS %0d, TAGE_ROWS %0d, BTB_SETS %0d, RAS_ENTRIES %0d",
             rq_fe_pred_pkg::PC_W, rq_fe_pred_pkg::T0_ROWS, rq_fe_pred_pkg::TAGE_ROWS, rq_fe_pred_pkg::BTB_SETS,
             rq_fe_pred_pkg::RAS_ENTRIES);
  end

  // whether the model predicted the slot of a live block taken
  function automatic bit predicted_taken(int id, int slot);
    return model_end_taken[id][slot];
  endfunction

  function automatic void mismatch(string block, string field, string expected, string seen);
    mismatches++;
    if (mismatches <= SHOWN_MAX)
      $error("cycle %0d: block at %s: %s expected %s, seen %s", cycle, block, field, expected, seen);
    else if (mismatches == SHOWN_MAX + 1)
      $error("cycle %0d: further mismatches against the reference predictor are counted only", cycle);
  endfunction

  function automatic string pc_text(logic [VPC_W-1:0] word_pc);
    return $sformatf("%h", {word_pc, 2'b00});
  endfunction

  function automatic string meta_text(tage_meta_t meta);
    return $sformatf("P%0d ctr %0d pA %0d final %0d", meta.prov, meta.prov_ctr, meta.alt_taken, meta.final_taken);
  endfunction

  // P1 of one block

  task automatic check_p1();
    chunk_t chunk = chunk_t'(rq_ftq_p1_start >> 2);
    int start_slot = int'(rq_ftq_p1_start[1:0]);
    string block = pc_text(rq_ftq_p1_start);
    tage_pred_t tage_pred;
    btb_lookup_t btb_pred;
    int end_slot = 3;
    bit taken = 1'b0;
    vpc_t target = vpc_t'(((rq_ftq_p1_start >> 2) + 1) << 2);

    p1_writes++;
    written[rq_ftq_wr_id] = '{
        valid: 1'b1,
        start: rq_ftq_p1_start,
        oor: rq_ftq_p1_oor,
        pred_end: rq_ftq_p1_end,
        pred_taken: rq_ftq_p1_taken,
        pred_target: rq_ftq_p1_target,
        hist_idx: rq_ftq_p1_hist_idx,
        btb_hit: rq_ftq_p1_btb_hit,
        btb_way: rq_ftq_p1_btb_way,
        btb_type: rq_ftq_p1_btb_type,
        meta: rq_ftq_p1_meta
    };
    model_end_taken[rq_ftq_wr_id] = '0;

    // out-of-range blocks are one instruction long and never looked up
    if (rq_ftq_p1_oor === 1'b1) begin
      oor_blocks++;
      if (rq_ftq_p1_end !== 2'(start_slot) || rq_ftq_p1_taken !== 1'b0)
        mismatch(block, "out-of-range end and taken", $sformatf("%0d 0", start_slot),
                 $sformatf("%0d %0d", rq_ftq_p1_end, rq_ftq_p1_taken));
      return;
    end
    if ($isunknown({rq_ftq_p1_start, rq_ftq_p1_hist_idx})) begin
      mismatch(block, "start and index history", "known", "unknown bits");
      return;
    end

    // the lookup
    tage_pred = tage.predict(tage_index(chunk, rq_ftq_p1_hist_idx));
    btb_pred = btb.lookup(btb_set(chunk), btb_tag(chunk), start_slot);
    for (int k = start_slot; k < SLOTS && !taken; k++) begin
      if (btb_pred.hit[k] && (btb_pred.btype[k] != RQ_FE_TYPE_COND || tage_pred.taken[k])) begin
        taken = 1'b1;
        end_slot = k;
        target = is_return(btb_pred.btype[k]) ? ras.top_address() : btb_pred.target[k];
        if (is_return(btb_pred.btype[k])) returns_checked++;
      end
    end
    if (taken) model_end_taken[rq_ftq_wr_id][end_slot] = 1'b1;
    if (debug)
      $display("DBG %0d P1 id %0d at %s history %h end %0d taken %0d target %s", cycle, rq_ftq_wr_id, block,
               rq_ftq_p1_hist_idx, end_slot, taken, pc_text(target));
    blocks_checked++;

    // the block's prediction
    if (rq_ftq_p1_end !== 2'(end_slot)) mismatch(block, "end slot", $sformatf("%0d", end_slot), $sformatf("%0d", rq_ftq_p1_end));
    if (rq_ftq_p1_taken !== taken) mismatch(block, "taken", $sformatf("%0d", taken), $sformatf("%0d", rq_ftq_p1_taken));
    if (rq_ftq_p1_target !== target) mismatch(block, "next PC", pc_text(target), pc_text(rq_ftq_p1_target));

    // per slot, the BTB's hits and TAGE's metadata
    for (int k = 0; k < SLOTS; k++) begin
      logic [META_W-1:0] seen_meta = rq_ftq_p1_meta[k*META_W+:META_W];
      if (rq_ftq_p1_btb_hit[k] !== btb_pred.hit[k])
        mismatch(block, $sformatf("slot %0d BTB hit", k), $sformatf("%0d", btb_pred.hit[k]),
                 $sformatf("%0d", rq_ftq_p1_btb_hit[k]));
      else if (btb_pred.hit[k] &&
               {rq_ftq_p1_btb_way[k*WAY_W+:WAY_W], rq_ftq_p1_btb_type[k*TYPE_W+:TYPE_W]} !==
               {WAY_W'(btb_pred.way[k]), btb_pred.btype[k]})
        mismatch(block, $sformatf("slot %0d BTB way and type", k),
                 $sformatf("%0d %0d", btb_pred.way[k], btb_pred.btype[k]),
                 $sformatf("%0d %0d", rq_ftq_p1_btb_way[k*WAY_W+:WAY_W], rq_ftq_p1_btb_type[k*TYPE_W+:TYPE_W]));
      if (seen_meta !== META_W'(tage_pred.meta[k]))
        mismatch(block, $sformatf("slot %0d TAGE", k), meta_text(tage_pred.meta[k]),
                 $isunknown(seen_meta) ? $sformatf("%b", seen_meta) : meta_text(tage_meta_t'(seen_meta)));
    end
  endtask

  // training

  // The FTQ must hand training exactly what P1 wrote.
  task automatic check_popped();
    written_t w = written[rq_ftq_tr_id];
    string block = pc_text(rq_ftq_tr_start);
    if (!w.valid) begin
      mismatch(block, "trained block", $sformatf("a block written with id %0d", rq_ftq_tr_id), "none");
      return;
    end
    if ({rq_ftq_tr_start, rq_ftq_tr_oor, rq_ftq_tr_pred_end, rq_ftq_tr_pred_taken, rq_ftq_tr_pred_target,
         rq_ftq_tr_hist_idx, rq_ftq_tr_btb_hit, rq_ftq_tr_btb_way, rq_ftq_tr_btb_type, rq_ftq_tr_meta} !==
        {w.start, w.oor, w.pred_end, w.pred_taken, w.pred_target, w.hist_idx, w.btb_hit, w.btb_way, w.btb_type,
         w.meta})
      mismatch(block, $sformatf("prediction data of id %0d at training", rq_ftq_tr_id),
               $sformatf("start %h end %0d taken %0d hit %b meta %h", w.start, w.pred_end, w.pred_taken, w.btb_hit,
                         w.meta),
               $sformatf("start %h end %0d taken %0d hit %b meta %h", rq_ftq_tr_start, rq_ftq_tr_pred_end,
                         rq_ftq_tr_pred_taken, rq_ftq_tr_btb_hit, rq_ftq_tr_meta));
    written[rq_ftq_tr_id].valid = 1'b0;
  endtask

  // the block at the train pointer, with the training rules' inputs
  function automatic train_t popped();
    train_t block;
    chunk_t chunk = chunk_t'(rq_ftq_tr_start >> 2);
    int start_slot = int'(rq_ftq_tr_start[1:0]);
    int last = int'(rq_ftq_tr_fin_end);
    bit hit = rq_ftq_tr_btb_hit[last];
    btype_t hit_type = rq_ftq_tr_btb_type[last*TYPE_W+:TYPE_W];

    block.id = rq_ftq_tr_id;
    block.start = rq_ftq_tr_start;
    block.tage.index = tage_index(chunk, rq_ftq_tr_hist_idx);
    block.tage.slots = '0;
    block.tage.taken = '0;
    for (int k = 0; k < SLOTS; k++) begin
      block.tage.meta[k] = tage_meta_t'(rq_ftq_tr_meta[k*META_W+:META_W]);
      if (k >= start_slot && k <= last && rq_ftq_tr_btb_hit[k] &&
          rq_ftq_tr_btb_type[k*TYPE_W+:TYPE_W] == RQ_FE_TYPE_COND) begin
        block.tage.slots[k] = 1'b1;
        block.tage.taken[k] = k == last && rq_ftq_tr_fin_taken;
      end
    end

    block.set = btb_set(chunk);
    block.tag = btb_tag(chunk);
    block.way = int'(rq_ftq_tr_btb_way[last*WAY_W+:WAY_W]);
    block.slot = last;
    block.btype = rq_ftq_tr_pd_type[last*TYPE_W+:TYPE_W];
    block.target = rq_ftq_tr_fin_target;
    block.kind = btb_training_kind(rq_ftq_tr_fin_taken, hit, last == int'(rq_ftq_tr_pred_end) && rq_ftq_tr_pred_taken,
                                   hit_type, block.btype, rq_ftq_tr_fin_target != rq_ftq_tr_pred_target);
    return block;
  endfunction

  // whether a trained slot's counter, in the rows as they are now, is not yet
  // saturated toward its outcome
  function automatic bit counter_steps(tage_train_t block);
    for (int k = 0; k < SLOTS; k++) begin
      if (block.slots[k]) begin
        int prov = int'(block.meta[k].prov);
        bit [2:0] ctr;
        bit [2:0] top;
        if (prov == 0) begin
          ctr = 3'(tage.t0[block.index.row0][k]);
          top = 3'd3;
        end else if (tage.tag_match(block.index, prov, k)) begin
          ctr = tage.entries[prov][block.index.row[prov]][k].ctr;
          top = 3'd7;
        end else continue;
        if (block.taken[k] ? ctr != top : ctr != 3'd0) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A block writes when TAGE or the BTB changes an array, and then every
  // TAGE rule is applied to the rows as read, so TAGE's write strobe is high
  // in every write cycle.
  task automatic apply_training();
    train_t block;
    bit tage_write;
    bit write;
    bit rows_write;
    string name;
    if (pending.size() == 0) begin
      mismatch("-", "training applied", "a popped block", "none");
      return;
    end
    block = pending.pop_front();
    name = pc_text(block.start);
    tage_write = tage.changes_array(block.tage);
    write = tage_write || block.kind != RQ_FE_BTB_NOP;
    rows_write = write;
    if (write && !tage_write && counter_steps(block.tage)) moved_counter_steps++;

    // After a wrong strobe we follow the RTL, so one missed write is not
    // reported again at every later lookup.
    if (rq_tage_tr_apply_write !== write) begin
      mismatch(name, "TAGE write strobe",
               $sformatf("%0d (TAGE change %0d, BTB kind %0d)", write, tage_write, block.kind),
               $sformatf("%0d", rq_tage_tr_apply_write));
      rows_write = rq_tage_tr_apply_write === 1'b1;
    end

    if (block.kind != RQ_FE_BTB_NOP && (rq_btb_wr_en !== 1'b1 || rq_btb_wr_kind !== block.kind))
      mismatch(name, "BTB training", $sformatf("write of kind %0d", block.kind),
               $sformatf("write %0d of kind %0d", rq_btb_wr_en, rq_btb_wr_kind));
    else if (block.kind == RQ_FE_BTB_NOP && rq_btb_wr_en === 1'b1 && rq_btb_wr_kind !== RQ_FE_BTB_NOP)
      mismatch(name, "BTB training", "no change", $sformatf("write of kind %0d", rq_btb_wr_kind));

    if (debug)
      $display("DBG %0d train id %0d at %s slots %b taken %b meta %h rows %0d %0d kind %0d write %0d seen %0d %0d", cycle,
               block.id, name, block.tage.slots, block.tage.taken, {block.tage.meta[3], block.tage.meta[2],
               block.tage.meta[1], block.tage.meta[0]}, block.tage.index.row0, block.tage.index.row[1], block.kind,
               write, rq_tage_tr_apply_write, rq_btb_wr_en);
    void'(tage.train(block.tage, rows_write));
    if (write) void'(btb.write(block.kind, block.set, block.tag, block.way, block.slot, block.btype, block.target));
    trainings++;
    if (write) training_writes++;
  endtask

  // return stack

  // We take the stack's actions from the FTQ's P1 write and from the fix
  // bus with the fixed block's predecoded types, and work them out by the
  // branch-type rules, rather than from the stack's own P1 and fix ports.
  // Those ports are only compared, so a wrong action or push address made
  // in the predictor shows up at the port and then at the top.

  function automatic string ras_op_text(bit [RQ_FE_RAS_OP_W-1:0] op, vpc_t addr);
    case (op)
      RQ_FE_RAS_PUSH: return $sformatf("push %s", pc_text(addr));
      RQ_FE_RAS_POP: return "pop";
      RQ_FE_RAS_POPPUSH: return $sformatf("pop then push %s", pc_text(addr));
      default: return "none";
    endcase
  endfunction

  function automatic bit ras_port_matches(logic [RQ_FE_RAS_OP_W-1:0] seen_op, logic [VPC_W-1:0] seen_addr,
                                          bit [RQ_FE_RAS_OP_W-1:0] op, vpc_t addr);
    if (seen_op !== op) return 1'b0;
    if (op == RQ_FE_RAS_PUSH || op == RQ_FE_RAS_POPPUSH) return seen_addr === addr;
    return 1'b1;
  endfunction

  task automatic ras_top_check();
    string block = rq_ftq_p1_valid === 1'b1 ? pc_text(rq_ftq_p1_start) : "-";
    tops_checked++;
    if (debug)
      $display("DBG %0d ras top %0d.%0d cp %0d %s", cycle, ras.top_ref.push, ras.top_ref.index, ras.top_pos,
               pc_text(ras.top_address()));
    if (rq_ras_top_addr !== ras.top_address())
      mismatch(block, "return-stack top", pc_text(ras.top_address()), pc_text(rq_ras_top_addr));
  endtask

  // P1: the action of a taken end slot's BTB type, pushing the slot's PC + 4
  task automatic ras_p1();
    int end_slot = int'(rq_ftq_p1_end);
    btype_t end_type = rq_ftq_p1_btb_type[end_slot*TYPE_W+:TYPE_W];
    bit [RQ_FE_RAS_OP_W-1:0] op = rq_ftq_p1_taken === 1'b1 ? stack_action(end_type) : RQ_FE_RAS_NONE;
    vpc_t addr = vpc_t'({rq_ftq_p1_start[VPC_W-1:2], rq_ftq_p1_end} + 1'b1);
    string block = pc_text(rq_ftq_p1_start);
    if (rq_ras_p1_valid !== 1'b1 || rq_ras_p1_id !== rq_ftq_wr_id)
      mismatch(block, "return-stack P1 write", $sformatf("id %0d", rq_ftq_wr_id),
               $sformatf("valid %0d id %0d", rq_ras_p1_valid, rq_ras_p1_id));
    else if (!ras_port_matches(rq_ras_p1_op, rq_ras_p1_addr, op, addr))
      mismatch(block, $sformatf("return-stack action of id %0d", rq_ftq_wr_id), ras_op_text(op, addr),
               ras_op_text(rq_ras_p1_op, rq_ras_p1_addr));
    ras.predict(int'(rq_ftq_wr_id), op, addr);
    ras_actions[op]++;
    if (debug)
      $display("DBG %0d ras P1 id %0d %s top %0d.%0d %s cp %0d", cycle, rq_ftq_wr_id, ras_op_text(op, addr),
               ras.top_ref.push, ras.top_ref.index, pc_text(ras.top_address()), ras.top_pos);
  endtask

  // Fix: the top from the block's checkpoint, then the redirected
  // instruction's own action, none for a flush
  task automatic ras_fix();
    int slot = int'(rq_bpu_fix_slot);
    btype_t fixed_type = rq_ftq_fix_pd_type[slot*TYPE_W+:TYPE_W];
    bit [RQ_FE_RAS_OP_W-1:0] op = rq_bpu_fix_flush === 1'b1 ? RQ_FE_RAS_NONE : stack_action(fixed_type);
    vpc_t addr = vpc_t'({rq_ftq_fix_start[VPC_W-1:2], rq_bpu_fix_slot} + 1'b1);
    string block = pc_text(rq_ftq_fix_start);
    if (rq_ras_fix_valid !== 1'b1 || rq_ras_fix_id !== rq_bpu_fix_id)
      mismatch(block, "return-stack fix", $sformatf("id %0d", rq_bpu_fix_id),
               $sformatf("valid %0d id %0d", rq_ras_fix_valid, rq_ras_fix_id));
    else if (!ras_port_matches(rq_ras_fix_op, rq_ras_fix_addr, op, addr))
      mismatch(block, $sformatf("return-stack fix action of id %0d", rq_bpu_fix_id), ras_op_text(op, addr),
               ras_op_text(rq_ras_fix_op, rq_ras_fix_addr));
    if (debug)
      $display("DBG %0d fix id %0d slot %0d flush %0d %s", cycle, rq_bpu_fix_id, slot, rq_bpu_fix_flush,
               ras_op_text(op, addr));

    // Only cause 3 redirects a return early, to the address of the block's
    // checkpoint.
    if (rq_bpu_fix_early === 1'b1 && rq_bpu_fix_flush !== 1'b1 && is_return(fixed_type)) begin
      ras_ref_t saved;
      vpc_t expected;
      saved = ras.checkpoint[rq_bpu_fix_id];
      expected = ras.address(saved);
      early_returns_checked++;
      if (rq_bpu_fix_target !== expected)
        mismatch(block, $sformatf("early redirect of the return in slot %0d", slot), pc_text(expected),
                 pc_text(rq_bpu_fix_target));
    end
    ras.fix(int'(rq_bpu_fix_id), op, addr);
    ras_fix_actions[op]++;
  endtask

  // The committed part takes the block's action in its decide cycle, when
  // the FTQ frees the entry. It cannot wait for a write cycle, because P1
  // may write the freed id again before then, and the new block's push would
  // be taken for the trained one's.
  task automatic ras_train(train_t block);
    ras_ref_t pushed = ras_push_of(int'(block.id));
    if (rq_ras_tr_valid !== 1'b1 || rq_ras_tr_id !== block.id)
      mismatch(pc_text(block.start), "return-stack training", $sformatf("id %0d", block.id),
               $sformatf("valid %0d id %0d", rq_ras_tr_valid, rq_ras_tr_id));

    // a push trained while P1 or a fix writes a reference to it
    if (ras.pushes(int'(block.id))) begin
      if (rq_ftq_p1_valid === 1'b1 && (ras.checkpoint[rq_ftq_wr_id] == pushed ||
                                        (ras.pushes(int'(rq_ftq_wr_id)) && ras.link[rq_ftq_wr_id] == pushed)))
        ras_meets_p1++;
      if (rq_bpu_fix_valid === 1'b1 && (ras.top_ref == pushed ||
                                         (ras.pushes(int'(rq_bpu_fix_id)) && ras.link[rq_bpu_fix_id] == pushed)))
        ras_meets_fix++;
    end

    ras.train(int'(block.id));
    if (debug)
      $display("DBG %0d ras train id %0d %s cp %0d top %0d.%0d %s", cycle, block.id,
               ras_op_text(ras.action[block.id], ras.push_addr[block.id]), ras.top_pos, ras.top_ref.push,
               ras.top_ref.index, pc_text(ras.top_address()));
  endtask

  // Signals are taken at the rising edge, so each step sees its cycle's
  // values. The lookup goes before the cycle's training, which lands at the
  // end of the cycle.
  always @(posedge clk or negedge rst_n) begin
    train_t decided;
    if (!rst_n) begin
      tage.reset();
      btb.reset();
      ras.reset();
      pending.delete();
      foreach (written[id]) written[id].valid = 1'b0;
      foreach (model_end_taken[id]) model_end_taken[id] = '0;
    end else begin
      if (rq_tage_walk_en === 1'b1) tage.walk_row(int'(rq_tage_walk_idx));
      if (rq_btb_walk_en === 1'b1) btb.walk_set(int'(rq_btb_walk_idx));

      ras_top_check();

      if (rq_ftq_p1_valid === 1'b1) begin
        check_p1();
        ras_p1();
      end else if (rq_ras_p1_valid === 1'b1) mismatch("-", "return-stack P1 write", "none", "a write");

      if (rq_bpu_fix_valid === 1'b1) ras_fix();
      else if (rq_ras_fix_valid === 1'b1) mismatch("-", "return-stack fix", "none", "a fix");

      if (rq_ftq_tr_pop === 1'b1) begin
        if (rq_ftq_tr_valid !== 1'b1) mismatch("-", "train pop", "a committed block", "no block");
        else begin
          decided = popped();
          check_popped();
          ras_train(decided);
          pending.push_back(decided);
        end
      end else if (rq_ras_tr_valid === 1'b1) mismatch("-", "return-stack training", "only with a train pop", "alone");

      if (rq_tage_tr_apply === 1'b1) apply_training();
      else if (rq_btb_wr_en === 1'b1) mismatch("-", "BTB write", "only with a training apply", "alone");
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  final begin
    $display("MEASURE pred_blocks_checked %0d", blocks_checked);
    $display("MEASURE pred_blocks_oor %0d", oor_blocks);
    $display("MEASURE pred_trainings %0d", trainings);
    $display("MEASURE pred_training_writes %0d", training_writes);
    $display("MEASURE pred_moved_counter_steps %0d", moved_counter_steps);
    $display("MEASURE pred_returns_checked %0d", returns_checked);
    $display("MEASURE pred_ras_tops_checked %0d", tops_checked);
    $display("MEASURE pred_early_returns_checked %0d", early_returns_checked);
    $display("MEASURE pred_ras_p1_push_pop_poppush %0d %0d %0d", ras_actions[RQ_FE_RAS_PUSH], ras_actions[RQ_FE_RAS_POP],
             ras_actions[RQ_FE_RAS_POPPUSH]);
    $display("MEASURE pred_ras_fix_push_pop_poppush %0d %0d %0d", ras_fix_actions[RQ_FE_RAS_PUSH],
             ras_fix_actions[RQ_FE_RAS_POP], ras_fix_actions[RQ_FE_RAS_POPPUSH]);
    $display("MEASURE pred_ras_train_meets_p1 %0d", ras_meets_p1);
    $display("MEASURE pred_ras_train_meets_fix %0d", ras_meets_fix);
    $display("MEASURE pred_mismatches %0d", mismatches);
    if (p1_writes != 0 && blocks_checked == 0)
      $error("prediction checker: %0d blocks predicted and none checked", p1_writes);
  end

endmodule

bind rq_fe rq_fe_pred_chk #(
    .PC_W(PC_W),
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .T0_ROWS(T0_ROWS),
    .TAGE_ROWS(TAGE_ROWS),
    .BTB_SETS(BTB_SETS),
    .RAS_ENTRIES(RAS_ENTRIES)
) u_pred_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_ftq_p1_valid(rq_ftq_p1_valid),
    .rq_ftq_p1_start(rq_ftq_p1_start),
    .rq_ftq_p1_oor(rq_ftq_p1_oor),
    .rq_ftq_p1_end(rq_ftq_p1_end),
    .rq_ftq_p1_taken(rq_ftq_p1_taken),
    .rq_ftq_p1_target(rq_ftq_p1_target),
    .rq_ftq_p1_hist_idx(rq_ftq_p1_hist_idx),
    .rq_ftq_p1_btb_hit(rq_ftq_p1_btb_hit),
    .rq_ftq_p1_btb_way(rq_ftq_p1_btb_way),
    .rq_ftq_p1_btb_type(rq_ftq_p1_btb_type),
    .rq_ftq_p1_meta(rq_ftq_p1_meta),
    .rq_ftq_wr_id(rq_ftq_wr_id),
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
    .rq_bpu_fix_valid(rq_bpu_fix_valid),
    .rq_bpu_fix_flush(rq_bpu_fix_flush),
    .rq_bpu_fix_early(rq_bpu_fix_early),
    .rq_bpu_fix_id(rq_bpu_fix_id),
    .rq_bpu_fix_slot(rq_bpu_fix_slot),
    .rq_bpu_fix_target(rq_bpu_fix_target),
    .rq_ftq_fix_start(rq_ftq_fix_start),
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
    .rq_tage_tr_apply(rq_tage_tr_apply),
    .rq_tage_tr_apply_write(rq_tage_tr_apply_write),
    .rq_btb_wr_en(rq_btb_wr_en),
    .rq_btb_wr_kind(rq_btb_wr_kind),
    .rq_tage_walk_en(rq_tage_walk_en),
    .rq_tage_walk_idx(rq_tage_walk_idx),
    .rq_btb_walk_en(rq_btb_walk_en),
    .rq_btb_walk_idx(rq_btb_walk_idx)
);
