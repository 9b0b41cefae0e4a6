// Training bound of the committed block at the train pointer
module rq_fe_progress_train_chk #(
    parameter FTQ_ENTRIES = 32,
    parameter TRAIN_WAIT = 3
) (
    clk,
    rst_n,
    rq_ftq_tr_valid,
    rq_ftq_tr_pop,
    rq_bpu_fix_valid
);

  localparam CNT_W = $clog2(FTQ_ENTRIES + TRAIN_WAIT + 2) + 2;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire rq_ftq_tr_valid;
  input wire rq_ftq_tr_pop;
  input wire rq_bpu_fix_valid;

  // Cycles the block has waited, and the fixes applied meanwhile. Each fix
  // may cost the block one cycle, and one more is allowed for a fix before
  // the wait.
  reg [CNT_W-1:0] wait_cnt;
  reg [CNT_W-1:0] fix_cnt;
  wire waiting = rq_ftq_tr_valid && !rq_ftq_tr_pop;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      wait_cnt <= {CNT_W{1'b0}};
      fix_cnt  <= {CNT_W{1'b0}};
    end else if (!waiting) begin
      wait_cnt <= {CNT_W{1'b0}};
      fix_cnt  <= {CNT_W{1'b0}};
    end else begin
      if (wait_cnt != CNT_MAX) wait_cnt <= wait_cnt + 1'b1;
      if (rq_bpu_fix_valid && fix_cnt != CNT_MAX) fix_cnt <= fix_cnt + 1'b1;
    end

  wire [CNT_W:0] budget = TRAIN_WAIT + fix_cnt;

  train_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !waiting || {1'b0, wait_cnt} < budget);

  longest_train_wait :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && wait_cnt == TRAIN_WAIT - 1 && fix_cnt == 0);

endmodule
