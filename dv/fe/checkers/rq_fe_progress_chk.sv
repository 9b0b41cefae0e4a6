// Fetch and training bounds
module rq_fe_progress_chk #(
    parameter PC_W = 40,
    parameter REFILL_WAIT = 2,
    parameter FETCH_WAIT = 2,
    parameter TRAIN_WAIT = 3
) (
    input logic clk,
    input logic rst_n,
    input logic rq_ftq_fetch_valid,
    input logic rq_ftq_fetch_adv,
    input logic rq_ftq_fetch_rewind,
    input logic rq_bpu_fix_valid,
    input logic rq_fe_ic_req_valid,
    input logic [PC_W-5:0] rq_fe_ic_req_addr,
    input logic rq_fe_ic_rsp_miss,
    input logic rq_fe_ic_rsp_error,
    input logic rq_fe_ic_refill_valid,
    input logic [PC_W-7:0] rq_fe_ic_refill_line,
    input logic rq_fe_dec_ready,
    input logic rq_ifu_stop,
    input logic rq_ifu_oor_held,
    input logic rq_ftq_tr_valid,
    input logic rq_ftq_tr_pop
);

  localparam LINE_W = PC_W - 6;

  // last miss that fetch took, and how long its refill has taken
  logic [LINE_W-1:0] asked_line;
  logic rewound;
  logic missing;
  logic [LINE_W-1:0] missing_line;
  int refill_cnt;
  logic taken_miss;
  logic refilled;

  assign taken_miss = rq_fe_ic_rsp_miss && !rewound && !rq_bpu_fix_valid;
  assign refilled = rq_fe_ic_refill_valid && rq_fe_ic_refill_line == missing_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_line <= '0;
      rewound <= 1'b0;
      missing <= 1'b0;
      missing_line <= '0;
      refill_cnt <= 0;
    end else begin
      if (rq_fe_ic_req_valid) asked_line <= rq_fe_ic_req_addr[PC_W-5:2];
      rewound <= rq_ftq_fetch_rewind;
      if (taken_miss) begin
        missing <= !(rq_fe_ic_refill_valid && rq_fe_ic_refill_line == asked_line);
        missing_line <= asked_line;
        refill_cnt <= 0;
      end else if (missing && !refilled) begin
        refill_cnt <= refill_cnt + 1;
      end else begin
        missing <= 1'b0;
        refill_cnt <= 0;
      end
    end
  end

  // Fetch wait. A cycle that breaks the bound's conditions starts the count
  // again, so a test with a slow cache or a stalled decode checks only the
  // cycles that meet them.
  logic fetch_met;
  logic fetch_waiting;
  int fetch_cnt;

  assign fetch_met = rq_fe_dec_ready && !rq_fe_ic_rsp_error && !rq_ifu_stop && !rq_ifu_oor_held &&
      !(missing && refill_cnt >= REFILL_WAIT);
  assign fetch_waiting = rq_ftq_fetch_valid && !rq_ftq_fetch_adv && !rq_ftq_fetch_rewind &&
      !rq_bpu_fix_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fetch_cnt <= 0;
    else if (!fetch_waiting || !fetch_met) fetch_cnt <= 0;
    else fetch_cnt <= fetch_cnt + 1;
  end

  // training wait
  logic train_waiting;
  int train_cnt;
  int train_fixes;

  assign train_waiting = rq_ftq_tr_valid && !rq_ftq_tr_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_cnt   <= 0;
      train_fixes <= 0;
    end else if (!train_waiting) begin
      train_cnt   <= 0;
      train_fixes <= 0;
    end else begin
      train_cnt   <= train_cnt + 1;
      train_fixes <= train_fixes + int'(rq_bpu_fix_valid);
    end
  end

  // counts
  int fetch_checks;
  int fetch_longest;
  int train_checks;
  int train_longest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_checks  <= 0;
      fetch_longest <= 0;
      train_checks  <= 0;
      train_longest <= 0;
    end else begin
      if (fetch_waiting && fetch_met) begin
        fetch_checks <= fetch_checks + 1;
        if (fetch_cnt + 1 > fetch_longest) fetch_longest <= fetch_cnt + 1;
      end
      if (train_waiting) begin
        train_checks <= train_checks + 1;
        if (train_cnt + 1 > train_longest) train_longest <= train_cnt + 1;
      end
    end
  end

  final
    $display(
        "BOUND fe fetch_waits %0d fetch_longest %0d train_waits %0d train_longest %0d",
        fetch_checks,
        fetch_longest,
        train_checks,
        train_longest
    );

  a_fetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_waiting && fetch_met |-> fetch_cnt < FETCH_WAIT)
  else $error("block at the fetch pointer not requested after %0d cycles", $sampled(fetch_cnt));

  a_train_bound :
  assert property (@(posedge clk) disable iff (!rst_n) train_waiting |-> train_cnt < TRAIN_WAIT + train_fixes)
  else
    $error(
        "committed block not trained after %0d cycles and %0d fixes",
        $sampled(train_cnt),
        $sampled(train_fixes)
    );

endmodule

bind rq_fe rq_fe_progress_chk #(
    .PC_W(PC_W)
) u_progress_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_ftq_fetch_valid(rq_ftq_fetch_valid),
    .rq_ftq_fetch_adv(rq_ftq_fetch_adv),
    .rq_ftq_fetch_rewind(rq_ftq_fetch_rewind),
    .rq_bpu_fix_valid(rq_bpu_fix_valid),
    .rq_fe_ic_req_valid(rq_fe_ic_req_valid),
    .rq_fe_ic_req_addr(rq_fe_ic_req_addr),
    .rq_fe_ic_rsp_miss(rq_fe_ic_rsp_miss),
    .rq_fe_ic_rsp_error(rq_fe_ic_rsp_error),
    .rq_fe_ic_refill_valid(rq_fe_ic_refill_valid),
    .rq_fe_ic_refill_line(rq_fe_ic_refill_line),
    .rq_fe_dec_ready(rq_fe_dec_ready),
    .rq_ifu_stop(u_ifu.rq_ifu_stop_q),
    .rq_ifu_oor_held(u_ifu.rq_ifu_oor_held_f1),
    .rq_ftq_tr_valid(rq_ftq_tr_valid),
    .rq_ftq_tr_pop(rq_ftq_tr_pop)
);
