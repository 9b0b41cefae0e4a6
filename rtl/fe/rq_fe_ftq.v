// Fetch target queue.
// Every block predicted in P1 gets an entry at the predict pointer and keeps
// it until training frees it. Fetch, prefetch, commit and train pointers walk
// the entries behind the predict pointer, and the fix bus truncates the queue
// after a redirected block or drops a flushed one. The prefetch pointer hints
// the line of each block that fetch has not requested yet, skipping a line
// equal to the last one hinted.
module rq_fe_ftq (
    clk,
    rst_n,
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
    rq_ftq_fetch_valid,
    rq_ftq_fetch_id,
    rq_ftq_fetch_start,
    rq_ftq_fetch_oor,
    rq_ftq_fetch_adv,
    rq_ftq_fetch_rewind,
    rq_ftq_fetch_rewind_id,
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
    rq_bpu_fix_valid,
    rq_bpu_fix_flush,
    rq_bpu_fix_early,
    rq_bpu_fix_id,
    rq_bpu_fix_slot,
    rq_bpu_fix_taken,
    rq_bpu_fix_target,
    rq_bpu_fix_oor,
    rq_ftq_fix_start,
    rq_ftq_fix_hist_before,
    rq_ftq_fix_btb_hit,
    rq_ftq_fix_btb_type,
    rq_ftq_fix_pd_type,
    rq_ftq_commit,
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
    rq_ftq_pf_valid,
    rq_ftq_pf_line
);

  `include "rq_fe_defs.vh"

  parameter FTQ_ENTRIES = 32;
  parameter PC_W = 40;

  localparam VPC_W = PC_W - 2;
  localparam LINE_W = PC_W - RQ_FE_LINE_OFF_W;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam PTR_W = ID_W + 1;
  localparam SLOTS = RQ_FE_SLOTS;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam HIST_W = RQ_FE_HIST_W;
  localparam WAYS_W = SLOTS * RQ_FE_BTB_WAY_W;
  localparam TYPES_W = SLOTS * RQ_FE_TYPE_W;
  localparam META_W = SLOTS * RQ_FE_META_W;
  localparam CMT_W = RQ_FE_CMT_W;

  // word PC bits above the line offset
  localparam LINE_LSB = RQ_FE_LINE_OFF_W - 2;

  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [SLOT_W-1:0] SLOT_ONE = 1;

  input wire clk;
  input wire rst_n;

  // P1 write
  input wire rq_ftq_p1_valid;
  input wire [VPC_W-1:0] rq_ftq_p1_start;
  input wire rq_ftq_p1_oor;
  input wire [SLOT_W-1:0] rq_ftq_p1_end;
  input wire rq_ftq_p1_taken;
  input wire [VPC_W-1:0] rq_ftq_p1_target;
  input wire [HIST_W-1:0] rq_ftq_p1_hist_idx;
  input wire [HIST_W-1:0] rq_ftq_p1_hist_before;
  input wire [SLOTS-1:0] rq_ftq_p1_btb_hit;
  input wire [WAYS_W-1:0] rq_ftq_p1_btb_way;
  input wire [TYPES_W-1:0] rq_ftq_p1_btb_type;
  input wire [META_W-1:0] rq_ftq_p1_meta;
  output wire [ID_W-1:0] rq_ftq_wr_id;
  output wire [PTR_W-1:0] rq_ftq_count;

  // fetch pointer
  output wire rq_ftq_fetch_valid;
  output wire [ID_W-1:0] rq_ftq_fetch_id;
  output wire [VPC_W-1:0] rq_ftq_fetch_start;
  output wire rq_ftq_fetch_oor;
  input wire rq_ftq_fetch_adv;
  input wire rq_ftq_fetch_rewind;
  input wire [ID_W-1:0] rq_ftq_fetch_rewind_id;

  // F2 read
  input wire [ID_W-1:0] rq_ftq_f2_id;
  output wire [VPC_W-1:0] rq_ftq_f2_start;
  output wire rq_ftq_f2_oor;
  output wire [SLOT_W-1:0] rq_ftq_f2_end;
  output wire rq_ftq_f2_taken;
  output wire [VPC_W-1:0] rq_ftq_f2_target;
  output wire [SLOTS-1:0] rq_ftq_f2_btb_hit;
  output wire [TYPES_W-1:0] rq_ftq_f2_btb_type;

  // predecode write
  input wire rq_ftq_pd_valid;
  input wire [ID_W-1:0] rq_ftq_pd_id;
  input wire [TYPES_W-1:0] rq_ftq_pd_type;

  // fix bus
  // Early redirects truncate the queue exactly as backend redirects do, and
  // an out-of-range target is kept with the block's final target bits alone.
  input wire rq_bpu_fix_valid;
  input wire rq_bpu_fix_flush;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rq_bpu_fix_early;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [ID_W-1:0] rq_bpu_fix_id;
  input wire [SLOT_W-1:0] rq_bpu_fix_slot;
  input wire rq_bpu_fix_taken;
  input wire [VPC_W-1:0] rq_bpu_fix_target;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rq_bpu_fix_oor;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [VPC_W-1:0] rq_ftq_fix_start;
  output wire [HIST_W-1:0] rq_ftq_fix_hist_before;
  output wire [SLOTS-1:0] rq_ftq_fix_btb_hit;
  output wire [TYPES_W-1:0] rq_ftq_fix_btb_type;
  output wire [TYPES_W-1:0] rq_ftq_fix_pd_type;

  // commit
  input wire [CMT_W-1:0] rq_ftq_commit;

  // training read
  output wire rq_ftq_tr_valid;
  output wire [ID_W-1:0] rq_ftq_tr_id;
  output wire [VPC_W-1:0] rq_ftq_tr_start;
  output wire rq_ftq_tr_oor;
  output wire [SLOT_W-1:0] rq_ftq_tr_pred_end;
  output wire rq_ftq_tr_pred_taken;
  output wire [VPC_W-1:0] rq_ftq_tr_pred_target;
  output wire [HIST_W-1:0] rq_ftq_tr_hist_idx;
  output wire [SLOTS-1:0] rq_ftq_tr_btb_hit;
  output wire [WAYS_W-1:0] rq_ftq_tr_btb_way;
  output wire [TYPES_W-1:0] rq_ftq_tr_btb_type;
  output wire [META_W-1:0] rq_ftq_tr_meta;
  output wire [TYPES_W-1:0] rq_ftq_tr_pd_type;
  output wire [SLOT_W-1:0] rq_ftq_tr_fin_end;
  output wire rq_ftq_tr_fin_taken;
  output wire [VPC_W-1:0] rq_ftq_tr_fin_target;
  input wire rq_ftq_tr_pop;

  // prefetch hint
  output wire rq_ftq_pf_valid;
  output wire [LINE_W-1:0] rq_ftq_pf_line;

  integer entry;

  // A live id becomes a pointer by its distance from the train pointer.
  function [PTR_W-1:0] widen_id;
    input [ID_W-1:0] value;
    begin
      widen_id = {PTR_W{1'b0}};
      widen_id[ID_W-1:0] = value;
    end
  endfunction

  function [PTR_W-1:0] widen_count;
    input [CMT_W-1:0] value;
    begin
      widen_count = {PTR_W{1'b0}};
      widen_count[CMT_W-1:0] = value;
    end
  endfunction

  // pointers
  reg [PTR_W-1:0] rq_ftq_predict_q;
  reg [PTR_W-1:0] rq_ftq_fetch_q;
  reg [PTR_W-1:0] rq_ftq_prefetch_q;
  reg [PTR_W-1:0] rq_ftq_commit_q;
  reg [PTR_W-1:0] rq_ftq_train_q;

  wire [ID_W-1:0] rq_ftq_predict_idx = rq_ftq_predict_q[ID_W-1:0];
  wire [ID_W-1:0] rq_ftq_fetch_idx = rq_ftq_fetch_q[ID_W-1:0];
  wire [ID_W-1:0] rq_ftq_prefetch_idx = rq_ftq_prefetch_q[ID_W-1:0];
  wire [ID_W-1:0] rq_ftq_train_idx = rq_ftq_train_q[ID_W-1:0];

  // entries
  reg [FTQ_ENTRIES*VPC_W-1:0] rq_ftq_start_q;
  reg [FTQ_ENTRIES-1:0] rq_ftq_oor_q;
  reg [FTQ_ENTRIES*SLOT_W-1:0] rq_ftq_pred_end_q;
  reg [FTQ_ENTRIES-1:0] rq_ftq_pred_taken_q;
  reg [FTQ_ENTRIES*VPC_W-1:0] rq_ftq_pred_target_q;
  reg [FTQ_ENTRIES*HIST_W-1:0] rq_ftq_hist_idx_q;
  reg [FTQ_ENTRIES*HIST_W-1:0] rq_ftq_hist_before_q;
  reg [FTQ_ENTRIES*SLOTS-1:0] rq_ftq_btb_hit_q;
  reg [FTQ_ENTRIES*WAYS_W-1:0] rq_ftq_btb_way_q;
  reg [FTQ_ENTRIES*TYPES_W-1:0] rq_ftq_btb_type_q;
  reg [FTQ_ENTRIES*META_W-1:0] rq_ftq_meta_q;
  reg [FTQ_ENTRIES*TYPES_W-1:0] rq_ftq_pd_type_q;
  reg [FTQ_ENTRIES*SLOT_W-1:0] rq_ftq_fin_end_q;
  reg [FTQ_ENTRIES-1:0] rq_ftq_fin_taken_q;
  reg [FTQ_ENTRIES*VPC_W-1:0] rq_ftq_fin_target_q;

  // fixed block
  assign rq_ftq_fix_start = rq_ftq_start_q[rq_bpu_fix_id*VPC_W+:VPC_W];
  assign rq_ftq_fix_hist_before = rq_ftq_hist_before_q[rq_bpu_fix_id*HIST_W+:HIST_W];
  assign rq_ftq_fix_btb_hit = rq_ftq_btb_hit_q[rq_bpu_fix_id*SLOTS+:SLOTS];
  assign rq_ftq_fix_btb_type = rq_ftq_btb_type_q[rq_bpu_fix_id*TYPES_W+:TYPES_W];
  assign rq_ftq_fix_pd_type = rq_ftq_pd_type_q[rq_bpu_fix_id*TYPES_W+:TYPES_W];

  // fix outcome
  // A flush at the block's start slot drops the block, so the next block
  // reuses its id. Any other fix keeps the block up to the slot.
  wire [SLOT_W-1:0] rq_ftq_fix_start_slot = rq_ftq_fix_start[SLOT_W-1:0];
  wire rq_ftq_fix_drop = rq_bpu_fix_flush && rq_bpu_fix_slot == rq_ftq_fix_start_slot;
  wire [SLOT_W-1:0] rq_ftq_fix_before = rq_bpu_fix_slot - SLOT_ONE;
  wire [SLOT_W-1:0] rq_ftq_fix_end = rq_bpu_fix_flush ? rq_ftq_fix_before : rq_bpu_fix_slot;
  wire rq_ftq_fix_taken = !rq_bpu_fix_flush && rq_bpu_fix_taken;
  wire [PTR_W-1:0] rq_ftq_fix_ptr = rq_ftq_train_q + widen_id(rq_bpu_fix_id - rq_ftq_train_idx);
  wire [PTR_W-1:0] rq_ftq_fix_next = rq_ftq_fix_drop ? rq_ftq_fix_ptr : rq_ftq_fix_ptr + PTR_ONE;

  // P1 write, dropped in an apply cycle
  wire rq_ftq_p1_write = rq_ftq_p1_valid && !rq_bpu_fix_valid;

  // entry write enables
  // A dropped block takes the fix too. Its entry is dead until P1 writes it
  // again, and leaving the drop out keeps the start-slot compare off the
  // enables.
  reg [FTQ_ENTRIES-1:0] rq_ftq_p1_hot;
  reg [FTQ_ENTRIES-1:0] rq_ftq_pd_hot;
  reg [FTQ_ENTRIES-1:0] rq_ftq_fix_hot;

  always @(*) begin
    for (entry = 0; entry < FTQ_ENTRIES; entry = entry + 1) begin
      rq_ftq_p1_hot[entry]  = rq_ftq_p1_write && rq_ftq_predict_idx == entry[ID_W-1:0];
      rq_ftq_pd_hot[entry]  = rq_ftq_pd_valid && rq_ftq_pd_id == entry[ID_W-1:0];
      rq_ftq_fix_hot[entry] = rq_bpu_fix_valid && rq_bpu_fix_id == entry[ID_W-1:0];
    end
  end

  // entry fields that steer control are reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ftq_oor_q        <= {FTQ_ENTRIES{1'b0}};
      rq_ftq_pred_end_q   <= {FTQ_ENTRIES * SLOT_W{1'b0}};
      rq_ftq_pred_taken_q <= {FTQ_ENTRIES{1'b0}};
      rq_ftq_btb_hit_q    <= {FTQ_ENTRIES * SLOTS{1'b0}};
      rq_ftq_btb_type_q   <= {FTQ_ENTRIES * TYPES_W{1'b0}};
      rq_ftq_pd_type_q    <= {FTQ_ENTRIES * TYPES_W{1'b0}};
      rq_ftq_fin_end_q    <= {FTQ_ENTRIES * SLOT_W{1'b0}};
      rq_ftq_fin_taken_q  <= {FTQ_ENTRIES{1'b0}};
    end else begin
      for (entry = 0; entry < FTQ_ENTRIES; entry = entry + 1) begin
        if (rq_ftq_p1_hot[entry]) begin
          rq_ftq_oor_q[entry] <= rq_ftq_p1_oor;
          rq_ftq_pred_end_q[entry*SLOT_W+:SLOT_W] <= rq_ftq_p1_end;
          rq_ftq_pred_taken_q[entry] <= rq_ftq_p1_taken;
          rq_ftq_btb_hit_q[entry*SLOTS+:SLOTS] <= rq_ftq_p1_btb_hit;
          rq_ftq_btb_type_q[entry*TYPES_W+:TYPES_W] <= rq_ftq_p1_btb_type;
          rq_ftq_pd_type_q[entry*TYPES_W+:TYPES_W] <= {SLOTS{RQ_FE_TYPE_NONE}};
          rq_ftq_fin_end_q[entry*SLOT_W+:SLOT_W] <= rq_ftq_p1_end;
          rq_ftq_fin_taken_q[entry] <= rq_ftq_p1_taken;
        end else begin
          if (rq_ftq_pd_hot[entry]) begin
            rq_ftq_pd_type_q[entry*TYPES_W+:TYPES_W] <= rq_ftq_pd_type;
          end
          if (rq_ftq_fix_hot[entry]) begin
            rq_ftq_fin_end_q[entry*SLOT_W+:SLOT_W] <= rq_ftq_fix_end;
            rq_ftq_fin_taken_q[entry] <= rq_ftq_fix_taken;
          end
        end
      end
    end
  end

  // PCs, histories and metadata are data only
  always @(posedge clk) begin
    for (entry = 0; entry < FTQ_ENTRIES; entry = entry + 1) begin
      if (rq_ftq_p1_hot[entry]) begin
        rq_ftq_start_q[entry*VPC_W+:VPC_W] <= rq_ftq_p1_start;
        rq_ftq_pred_target_q[entry*VPC_W+:VPC_W] <= rq_ftq_p1_target;
        rq_ftq_hist_idx_q[entry*HIST_W+:HIST_W] <= rq_ftq_p1_hist_idx;
        rq_ftq_hist_before_q[entry*HIST_W+:HIST_W] <= rq_ftq_p1_hist_before;
        rq_ftq_btb_way_q[entry*WAYS_W+:WAYS_W] <= rq_ftq_p1_btb_way;
        rq_ftq_meta_q[entry*META_W+:META_W] <= rq_ftq_p1_meta;
      end
      if (rq_ftq_p1_hot[entry]) begin
        rq_ftq_fin_target_q[entry*VPC_W+:VPC_W] <= rq_ftq_p1_target;
      end else if (rq_ftq_fix_hot[entry]) begin
        rq_ftq_fin_target_q[entry*VPC_W+:VPC_W] <= rq_bpu_fix_target;
      end
    end
  end

  // fetch pointer
  // The rewound id is live, so its distance from the train pointer gives the
  // wrap bit.
  wire [PTR_W-1:0] rq_ftq_rewind_ptr = rq_ftq_train_q + widen_id(
      rq_ftq_fetch_rewind_id - rq_ftq_train_idx
  );

  assign rq_ftq_fetch_valid = rq_ftq_fetch_q != rq_ftq_predict_q;
  assign rq_ftq_fetch_id = rq_ftq_fetch_idx;
  assign rq_ftq_fetch_start = rq_ftq_start_q[rq_ftq_fetch_idx*VPC_W+:VPC_W];
  assign rq_ftq_fetch_oor = rq_ftq_oor_q[rq_ftq_fetch_idx];

  // F2 read
  assign rq_ftq_f2_start = rq_ftq_start_q[rq_ftq_f2_id*VPC_W+:VPC_W];
  assign rq_ftq_f2_oor = rq_ftq_oor_q[rq_ftq_f2_id];
  assign rq_ftq_f2_end = rq_ftq_pred_end_q[rq_ftq_f2_id*SLOT_W+:SLOT_W];
  assign rq_ftq_f2_taken = rq_ftq_pred_taken_q[rq_ftq_f2_id];
  assign rq_ftq_f2_target = rq_ftq_pred_target_q[rq_ftq_f2_id*VPC_W+:VPC_W];
  assign rq_ftq_f2_btb_hit = rq_ftq_btb_hit_q[rq_ftq_f2_id*SLOTS+:SLOTS];
  assign rq_ftq_f2_btb_type = rq_ftq_btb_type_q[rq_ftq_f2_id*TYPES_W+:TYPES_W];

  // training read
  assign rq_ftq_tr_valid = rq_ftq_train_q != rq_ftq_commit_q;
  assign rq_ftq_tr_id = rq_ftq_train_idx;
  assign rq_ftq_tr_start = rq_ftq_start_q[rq_ftq_train_idx*VPC_W+:VPC_W];
  assign rq_ftq_tr_oor = rq_ftq_oor_q[rq_ftq_train_idx];
  assign rq_ftq_tr_pred_end = rq_ftq_pred_end_q[rq_ftq_train_idx*SLOT_W+:SLOT_W];
  assign rq_ftq_tr_pred_taken = rq_ftq_pred_taken_q[rq_ftq_train_idx];
  assign rq_ftq_tr_pred_target = rq_ftq_pred_target_q[rq_ftq_train_idx*VPC_W+:VPC_W];
  assign rq_ftq_tr_hist_idx = rq_ftq_hist_idx_q[rq_ftq_train_idx*HIST_W+:HIST_W];
  assign rq_ftq_tr_btb_hit = rq_ftq_btb_hit_q[rq_ftq_train_idx*SLOTS+:SLOTS];
  assign rq_ftq_tr_btb_way = rq_ftq_btb_way_q[rq_ftq_train_idx*WAYS_W+:WAYS_W];
  assign rq_ftq_tr_btb_type = rq_ftq_btb_type_q[rq_ftq_train_idx*TYPES_W+:TYPES_W];
  assign rq_ftq_tr_meta = rq_ftq_meta_q[rq_ftq_train_idx*META_W+:META_W];
  assign rq_ftq_tr_pd_type = rq_ftq_pd_type_q[rq_ftq_train_idx*TYPES_W+:TYPES_W];
  assign rq_ftq_tr_fin_end = rq_ftq_fin_end_q[rq_ftq_train_idx*SLOT_W+:SLOT_W];
  assign rq_ftq_tr_fin_taken = rq_ftq_fin_taken_q[rq_ftq_train_idx];
  assign rq_ftq_tr_fin_target = rq_ftq_fin_target_q[rq_ftq_train_idx*VPC_W+:VPC_W];

  // prefetch walk
  // The prefetch pointer stays between the fetch and predict pointers. A
  // block that fetch requests in this cycle, including the one P1 writes, is
  // stepped over without a hint. The hint register keeps the last line
  // hinted between hints.
  reg rq_ftq_pf_valid_q;
  reg [LINE_W-1:0] rq_ftq_pf_line_q;
  reg rq_ftq_last_valid_q;

  wire [LINE_W-1:0] rq_ftq_pf_block_line =
      rq_ftq_start_q[rq_ftq_prefetch_idx*VPC_W+LINE_LSB+:LINE_W];
  wire rq_ftq_pf_block = rq_ftq_prefetch_q != rq_ftq_predict_q;
  wire rq_ftq_pf_fetched = rq_ftq_prefetch_q == rq_ftq_fetch_q && rq_ftq_fetch_adv &&
      !rq_ftq_fetch_rewind;
  wire rq_ftq_pf_repeat = rq_ftq_last_valid_q && rq_ftq_pf_block_line == rq_ftq_pf_line_q;
  wire rq_ftq_pf_hint = !rq_bpu_fix_valid && rq_ftq_pf_block && !rq_ftq_pf_fetched &&
      !rq_ftq_oor_q[rq_ftq_prefetch_idx] && !rq_ftq_pf_repeat;
  wire rq_ftq_pf_step = rq_ftq_pf_block || rq_ftq_pf_fetched;

  // pointer updates
  reg [PTR_W-1:0] rq_ftq_predict_next;
  reg [PTR_W-1:0] rq_ftq_fetch_next;
  reg [PTR_W-1:0] rq_ftq_prefetch_next;
  reg [PTR_W-1:0] rq_ftq_commit_next;

  always @(*) begin
    rq_ftq_predict_next  = rq_ftq_predict_q + (rq_ftq_p1_write ? PTR_ONE : {PTR_W{1'b0}});
    rq_ftq_prefetch_next = rq_ftq_prefetch_q + (rq_ftq_pf_step ? PTR_ONE : {PTR_W{1'b0}});
    rq_ftq_commit_next   = rq_ftq_commit_q + widen_count(rq_ftq_commit);
    if (rq_ftq_fetch_rewind) begin
      rq_ftq_fetch_next = rq_ftq_rewind_ptr;
    end else begin
      rq_ftq_fetch_next = rq_ftq_fetch_q + (rq_ftq_fetch_adv ? PTR_ONE : {PTR_W{1'b0}});
    end
    if (rq_bpu_fix_valid) begin
      rq_ftq_predict_next  = rq_ftq_fix_next;
      rq_ftq_fetch_next    = rq_ftq_fix_next;
      rq_ftq_prefetch_next = rq_ftq_fix_next;
      if (rq_bpu_fix_flush) begin
        rq_ftq_commit_next = rq_ftq_fix_next;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ftq_predict_q    <= {PTR_W{1'b0}};
      rq_ftq_fetch_q      <= {PTR_W{1'b0}};
      rq_ftq_prefetch_q   <= {PTR_W{1'b0}};
      rq_ftq_commit_q     <= {PTR_W{1'b0}};
      rq_ftq_train_q      <= {PTR_W{1'b0}};
      rq_ftq_pf_valid_q   <= 1'b0;
      rq_ftq_pf_line_q    <= {LINE_W{1'b0}};
      rq_ftq_last_valid_q <= 1'b0;
    end else begin
      rq_ftq_predict_q  <= rq_ftq_predict_next;
      rq_ftq_fetch_q    <= rq_ftq_fetch_next;
      rq_ftq_prefetch_q <= rq_ftq_prefetch_next;
      rq_ftq_commit_q   <= rq_ftq_commit_next;
      if (rq_ftq_tr_pop) begin
        rq_ftq_train_q <= rq_ftq_train_q + PTR_ONE;
      end
      rq_ftq_pf_valid_q <= rq_ftq_pf_hint;
      if (rq_ftq_pf_hint) begin
        rq_ftq_pf_line_q    <= rq_ftq_pf_block_line;
        rq_ftq_last_valid_q <= 1'b1;
      end
    end
  end

  assign rq_ftq_wr_id = rq_ftq_predict_idx;
  assign rq_ftq_count = rq_ftq_predict_q - rq_ftq_train_q;
  assign rq_ftq_pf_valid = rq_ftq_pf_valid_q;
  assign rq_ftq_pf_line = rq_ftq_pf_line_q;

endmodule
