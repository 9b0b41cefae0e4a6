// Every P1 prediction against the reference predictor, trained in the RTL's order
module rq_fe_pred_chk #(
    parameter PC_W = 40,
    parameter FTQ_ENTRIES = 32,
    parameter T0_ROWS = 1024,
    parameter TAGE_ROWS = 256,
    parameter BTB_SETS = 256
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

  initial begin
    if (PC_W != rq_fe_pred_pkg::PC_W || T0_ROWS != rq_fe_pred_pkg::T0_ROWS ||
        TAGE_ROWS != rq_fe_pred_pkg::TAGE_ROWS || BTB_SETS != rq_fe_pred_pkg::BTB_SETS)
      $error("prediction checker: the reference model is built for PC_W %0d, T0_ROWS %0d, TAGE_ROWS %0d, BTB_SETS %0d",
             rq_fe_pred_pkg::PC_W, rq_fe_pred_pkg::T0_ROWS, rq_fe_pred_pkg::TAGE_ROWS, rq_fe_pred_pkg::BTB_SETS);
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
    // A return takes the top from rq_ras_top_addr, because the model keeps
    // only the committed stack. The calls test checks return targets.
    for (int k = start_slot; k < SLOTS && !taken; k++) begin
      if (btb_pred.hit[k] && (btb_pred.btype[k] != RQ_FE_TYPE_COND || tage_pred.taken[k])) begin
        taken = 1'b1;
        end_slot = k;
        target = is_return(btb_pred.btype[k]) ? vpc_t'(rq_ras_top_addr) : btb_pred.target[k];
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
    block.kind = RQ_FE_BTB_NOP;
    if (rq_ftq_tr_fin_taken && !hit && block.btype != RQ_FE_TYPE_NONE) block.kind = RQ_FE_BTB_INSERT;
    else if (hit && last == int'(rq_ftq_tr_pred_end) && rq_ftq_tr_pred_taken) begin
      if (block.btype == RQ_FE_TYPE_NONE) block.kind = RQ_FE_BTB_INVALIDATE;
      else if (rq_ftq_tr_fin_taken && !is_return(hit_type) && rq_ftq_tr_fin_target != rq_ftq_tr_pred_target)
        block.kind = RQ_FE_BTB_CORRECT;
    end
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
  // TAGE rule is applied to the rows as read. TAGE may skip its own write in
  // a cycle made for the BTB alone, but only while no counter has moved since
  // prediction, because the rows would then not change.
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
    if ((tage_write && rq_tage_tr_apply_write !== 1'b1) || (!write && rq_tage_tr_apply_write !== 1'b0))
      mismatch(name, "TAGE write decision", $sformatf("%0d", tage_write), $sformatf("%0d", rq_tage_tr_apply_write));

    // After reporting a missed step we follow the RTL and leave the rows, so
    // one missed write is not reported again at every later lookup.
    if (write && !tage_write && counter_steps(block.tage)) begin
      moved_counter_steps++;
      if (rq_tage_tr_apply_write !== 1'b1) begin
        mismatch(name, "TAGE rows in the BTB's write cycle", "written (a counter moved since prediction)",
                 "not written");
        rows_write = 1'b0;
      end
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

  // Signals are taken at the rising edge, so each step sees its cycle's
  // values. The lookup goes before the cycle's training, which lands at the
  // end of the cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tage.reset();
      btb.reset();
      pending.delete();
      foreach (written[id]) written[id].valid = 1'b0;
      foreach (model_end_taken[id]) model_end_taken[id] = '0;
    end else begin
      if (rq_tage_walk_en === 1'b1) tage.walk_row(int'(rq_tage_walk_idx));
      if (rq_btb_walk_en === 1'b1) btb.walk_set(int'(rq_btb_walk_idx));

      if (rq_ftq_p1_valid === 1'b1) check_p1();

      if (rq_ftq_tr_pop === 1'b1) begin
        if (rq_ftq_tr_valid !== 1'b1) mismatch("-", "train pop", "a committed block", "no block");
        else begin
          check_popped();
          pending.push_back(popped());
        end
      end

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
    .BTB_SETS(BTB_SETS)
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
