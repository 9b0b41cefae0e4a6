// Predictor with free array, FTQ and backend inputs after the reset walk
module fe_progress_train_harness #(
    parameter PC_W = 12,
    parameter FTQ_ENTRIES = 4,
    parameter T0_ROWS = 4,
    parameter TAGE_ROWS = 4,
    parameter BTB_SETS = 4
) (
    input wire clk,
    input wire tr_want,
    input wire [$clog2(FTQ_ENTRIES):0] rq_ftq_count,
    input wire redirect_want,
    input wire flush_want,
    input wire early_want
);

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire rq_fe_walk_active;
  wire rq_ftq_tr_pop;
  wire rq_bpu_fix_valid;

  // A committed block stays at the train pointer until it is taken.
  reg tr_held;
  wire rq_ftq_tr_valid = tr_held || (tr_want && !rq_fe_walk_active);

  always @(posedge clk or negedge rst_n)
    if (!rst_n) tr_held <= 1'b0;
    else tr_held <= rq_ftq_tr_valid && !rq_ftq_tr_pop;

  // backend and early redirects wait for the walk
  wire rq_fe_redirect_valid = redirect_want && !rq_fe_walk_active;
  wire rq_fe_flush_valid = flush_want && !rq_fe_walk_active;
  wire rq_ifu_er_valid = early_want && !rq_fe_walk_active;

  always @* begin
    assume (rq_ftq_count <= FTQ_ENTRIES);
    assume (!rq_ftq_tr_valid || rq_ftq_count != 0);
  end

  // Every other input of the unit is left open, so it is free in every cycle.
  rq_fe_bpu #(
      .PC_W(PC_W),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .T0_ROWS(T0_ROWS),
      .TAGE_ROWS(TAGE_ROWS),
      .BTB_SETS(BTB_SETS)
  ) u_bpu (
      .clk(clk),
      .rst_n(rst_n),
      .rq_fe_walk_active(rq_fe_walk_active),
      .rq_fe_redirect_valid(rq_fe_redirect_valid),
      .rq_fe_flush_valid(rq_fe_flush_valid),
      .rq_ifu_er_valid(rq_ifu_er_valid),
      .rq_ftq_count(rq_ftq_count),
      .rq_ftq_tr_valid(rq_ftq_tr_valid),
      .rq_ftq_tr_pop(rq_ftq_tr_pop),
      .rq_bpu_fix_valid(rq_bpu_fix_valid)
  );

  rq_fe_progress_train_chk #(
      .FTQ_ENTRIES(FTQ_ENTRIES)
  ) u_train_chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ftq_tr_valid(rq_ftq_tr_valid),
      .rq_ftq_tr_pop(rq_ftq_tr_pop),
      .rq_bpu_fix_valid(rq_bpu_fix_valid)
  );

endmodule
