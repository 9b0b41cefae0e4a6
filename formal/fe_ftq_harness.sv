// Fetch target queue with free inputs under the interface rules
module fe_ftq_harness #(
    parameter FTQ_ENTRIES = 4,
    parameter PC_W = 8,
    parameter SEQ_W = 4
) (
    input wire clk,
    input wire rq_ftq_p1_valid,
    input wire [PC_W-3:0] rq_ftq_p1_start,
    input wire rq_ftq_p1_oor,
    input wire [1:0] rq_ftq_p1_end,
    input wire rq_ftq_p1_taken,
    input wire [PC_W-3:0] rq_ftq_p1_target,
    input wire rq_ftq_fetch_adv,
    input wire rq_ftq_fetch_rewind,
    input wire [$clog2(FTQ_ENTRIES)-1:0] rq_ftq_fetch_rewind_id,
    input wire rq_ftq_pd_valid,
    input wire [$clog2(FTQ_ENTRIES)-1:0] rq_ftq_pd_id,
    input wire [11:0] rq_ftq_pd_type,
    input wire rq_bpu_fix_valid,
    input wire rq_bpu_fix_flush,
    input wire rq_bpu_fix_early,
    input wire [$clog2(FTQ_ENTRIES)-1:0] rq_bpu_fix_id,
    input wire [1:0] rq_bpu_fix_slot,
    input wire rq_bpu_fix_taken,
    input wire [PC_W-3:0] rq_bpu_fix_target,
    input wire rq_bpu_fix_oor,
    input wire [2:0] rq_ftq_commit,
    input wire rq_ftq_tr_pop
);

  `include "rq_fe_defs.vh"

  localparam N = FTQ_ENTRIES;
  localparam ID_W = $clog2(N);
  localparam PTR_W = ID_W + 1;
  localparam VPC_W = PC_W - 2;
  localparam LINE_W = PC_W - RQ_FE_LINE_OFF_W;
  localparam SLOTS = RQ_FE_SLOTS;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam HIST_W = RQ_FE_HIST_W;
  localparam META_W = SLOTS * RQ_FE_META_W;
  localparam TYPES_W = SLOTS * RQ_FE_TYPE_W;

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // Each block written carries its write number in the metadata, which the
  // unit only stores and returns at training.
  reg [SEQ_W-1:0] seq_q;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) seq_q <= {SEQ_W{1'b0}};
    else if (rq_ftq_p1_valid && !rq_bpu_fix_valid) seq_q <= seq_q + 1'b1;

  wire [META_W-1:0] rq_ftq_p1_meta = {{(META_W - SEQ_W) {1'b0}}, seq_q};

  wire [ID_W-1:0] rq_ftq_wr_id;
  wire [PTR_W-1:0] rq_ftq_count;
  wire rq_ftq_fetch_valid;
  wire [ID_W-1:0] rq_ftq_fetch_id;
  wire [VPC_W-1:0] rq_ftq_fetch_start;
  wire rq_ftq_fetch_oor;
  wire [VPC_W-1:0] rq_ftq_fix_start;
  wire [HIST_W-1:0] rq_ftq_fix_hist_before;
  wire [SLOTS-1:0] rq_ftq_fix_btb_hit;
  wire [TYPES_W-1:0] rq_ftq_fix_btb_type;
  wire [TYPES_W-1:0] rq_ftq_fix_pd_type;
  wire rq_ftq_tr_valid;
  wire [ID_W-1:0] rq_ftq_tr_id;
  wire [VPC_W-1:0] rq_ftq_tr_start;
  wire [META_W-1:0] rq_ftq_tr_meta;
  wire rq_ftq_pf_valid;
  wire [LINE_W-1:0] rq_ftq_pf_line;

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
      .rq_ftq_p1_hist_idx({HIST_W{1'b0}}),
      .rq_ftq_p1_hist_before({HIST_W{1'b0}}),
      .rq_ftq_p1_btb_hit({SLOTS{1'b0}}),
      .rq_ftq_p1_btb_way({SLOTS * RQ_FE_BTB_WAY_W{1'b0}}),
      .rq_ftq_p1_btb_type({TYPES_W{1'b0}}),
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
      .rq_ftq_f2_id({ID_W{1'b0}}),
      .rq_ftq_f2_start(),
      .rq_ftq_f2_oor(),
      .rq_ftq_f2_end(),
      .rq_ftq_f2_taken(),
      .rq_ftq_f2_target(),
      .rq_ftq_f2_btb_hit(),
      .rq_ftq_f2_btb_type(),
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
      .rq_ftq_commit(rq_ftq_commit),
      .rq_ftq_tr_valid(rq_ftq_tr_valid),
      .rq_ftq_tr_id(rq_ftq_tr_id),
      .rq_ftq_tr_start(rq_ftq_tr_start),
      .rq_ftq_tr_oor(),
      .rq_ftq_tr_pred_end(),
      .rq_ftq_tr_pred_taken(),
      .rq_ftq_tr_pred_target(),
      .rq_ftq_tr_hist_idx(),
      .rq_ftq_tr_btb_hit(),
      .rq_ftq_tr_btb_way(),
      .rq_ftq_tr_btb_type(),
      .rq_ftq_tr_meta(rq_ftq_tr_meta),
      .rq_ftq_tr_pd_type(),
      .rq_ftq_tr_fin_end(),
      .rq_ftq_tr_fin_taken(),
      .rq_ftq_tr_fin_target(),
      .rq_ftq_tr_pop(rq_ftq_tr_pop),
      .rq_ftq_pf_valid(rq_ftq_pf_valid),
      .rq_ftq_pf_line(rq_ftq_pf_line)
  );

  // the unit's entries, for the checker's proof aid
  reg [N*SLOT_W-1:0] entry_slot;
  reg [ N*SEQ_W-1:0] entry_seq;
  always @*
    for (int e = 0; e < N; e++) begin
      entry_slot[e*SLOT_W+:SLOT_W] = u_ftq.rq_ftq_start_q[e*VPC_W+:SLOT_W];
      entry_seq[e*SEQ_W+:SEQ_W] = u_ftq.rq_ftq_meta_q[e*META_W+:SEQ_W];
    end

  wire [PTR_W-1:0] predict_q;
  wire [PTR_W-1:0] fetch_q;
  wire [PTR_W-1:0] commit_q;
  wire [PTR_W-1:0] train_q;

  rq_fe_ftq_order_chk #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .SEQ_W(SEQ_W)
  ) chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ftq_p1_valid(rq_ftq_p1_valid),
      .p1_slot(rq_ftq_p1_start[SLOT_W-1:0]),
      .p1_seq(seq_q),
      .rq_ftq_fetch_adv(rq_ftq_fetch_adv),
      .rq_ftq_fetch_rewind(rq_ftq_fetch_rewind),
      .rq_ftq_fetch_rewind_id(rq_ftq_fetch_rewind_id),
      .rq_bpu_fix_valid(rq_bpu_fix_valid),
      .rq_bpu_fix_flush(rq_bpu_fix_flush),
      .rq_bpu_fix_id(rq_bpu_fix_id),
      .rq_bpu_fix_slot(rq_bpu_fix_slot),
      .rq_ftq_commit(rq_ftq_commit),
      .rq_ftq_tr_pop(rq_ftq_tr_pop),
      .rq_ftq_wr_id(rq_ftq_wr_id),
      .rq_ftq_count(rq_ftq_count),
      .rq_ftq_fetch_valid(rq_ftq_fetch_valid),
      .rq_ftq_fetch_id(rq_ftq_fetch_id),
      .rq_ftq_tr_valid(rq_ftq_tr_valid),
      .rq_ftq_tr_id(rq_ftq_tr_id),
      .tr_slot(rq_ftq_tr_start[SLOT_W-1:0]),
      .tr_seq(rq_ftq_tr_meta[SEQ_W-1:0]),
      .rq_ftq_predict(u_ftq.rq_ftq_predict_q),
      .rq_ftq_fetch(u_ftq.rq_ftq_fetch_q),
      .rq_ftq_prefetch(u_ftq.rq_ftq_prefetch_q),
      .rq_ftq_commit_ptr(u_ftq.rq_ftq_commit_q),
      .rq_ftq_train(u_ftq.rq_ftq_train_q),
      .entry_slot(entry_slot),
      .entry_seq(entry_seq),
      .predict_q(predict_q),
      .fetch_q(fetch_q),
      .commit_q(commit_q),
      .train_q(train_q)
  );

  // interface rules on this cycle's inputs, in the checker's numbering
  wire [PTR_W-1:0] live = predict_q - train_q;
  wire [PTR_W-1:0] committed = commit_q - train_q;
  wire [PTR_W-1:0] fetched = fetch_q - train_q;
  wire [PTR_W-1:0] uncommitted = predict_q - commit_q;
  wire [PTR_W-1:0] fix_from_commit = {1'b0, ID_W'(rq_bpu_fix_id - commit_q[ID_W-1:0])};
  wire [PTR_W-1:0] rewind_from_train = {1'b0, ID_W'(rq_ftq_fetch_rewind_id - train_q[ID_W-1:0])};
  wire [PTR_W-1:0] commit_count = {{(PTR_W - 3) {1'b0}}, rq_ftq_commit};

  // P0 reads only with room for its block, so P1 never writes a full queue
  wire p1_ok = !rq_ftq_p1_valid || live < N;

  // Fetch steps only onto a block. It rewinds only to a block it has passed
  // whose end was never presented, so that block is not committed, not even
  // in this cycle. A fix overrides both.
  wire advance_ok = !rq_ftq_fetch_adv || rq_ftq_fetch_rewind || fetch_q != predict_q ||
      rq_ftq_p1_valid;
  wire rewind_ok = !rq_ftq_fetch_rewind || (committed <= rewind_from_train &&
      rewind_from_train < fetched && commit_count <= rewind_from_train - committed);
  wire fetch_ok = rq_bpu_fix_valid || (advance_ok && rewind_ok);

  // A fix names a live uncommitted block. Commits in its cycle take only
  // older blocks, or the block itself after a backend redirect.
  wire fix_ok = !rq_bpu_fix_valid || (fix_from_commit < uncommitted &&
      commit_count <= fix_from_commit + (!rq_bpu_fix_flush && !rq_bpu_fix_early));

  // At most four block ends a cycle, each of a block that fetch has passed,
  // since its end was presented.
  wire commit_ok = rq_ftq_commit <= 3'd4 && commit_count <= fetched - committed;

  wire pop_ok = !rq_ftq_tr_pop || commit_q != train_q;

  // corners the proof must reach
  always @*
    if (rst_n) begin
      full_queue : cover (live == N);
      flush_drop : cover (rq_bpu_fix_valid && chk.fix_drop && live > 2'd2);
      rewind_back :
      cover (rq_ftq_fetch_rewind && !rq_bpu_fix_valid && fetched - rewind_from_train >= 2'd2);
      wrapped_pop : cover (rq_ftq_tr_pop && train_q[ID_W] && committed > 1'b1);
    end

  always @*
    if (rst_n) begin
      assume (p1_ok);
      assume (fetch_ok);
      assume (fix_ok);
      assume (commit_ok);
      assume (pop_ok);
    end

endmodule
