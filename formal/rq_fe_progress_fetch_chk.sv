// Fetch bound of the block at the FTQ fetch pointer
module rq_fe_progress_fetch_chk #(
    parameter PC_W = 40,
    parameter REFILL_WAIT = 2,
    parameter FETCH_WAIT = 2
) (
    clk,
    rst_n,
    rq_ftq_fetch_valid,
    rq_ftq_fetch_adv,
    rq_ftq_fetch_rewind,
    rq_bpu_fix_valid,
    rq_fe_ic_req_valid,
    rq_fe_ic_req_addr,
    rq_fe_ic_rsp_miss,
    rq_fe_ic_rsp_error,
    rq_fe_ic_refill_valid,
    rq_fe_ic_refill_line,
    rq_fe_dec_ready,
    rq_ifu_stop,
    rq_ifu_oor_held
);

  localparam CHUNK_W = PC_W - 4;
  localparam LINE_W = PC_W - 6;
  localparam CNT_W = $clog2(FETCH_WAIT + REFILL_WAIT + 2) + 1;
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire rq_ftq_fetch_valid;
  input wire rq_ftq_fetch_adv;
  input wire rq_ftq_fetch_rewind;
  input wire rq_bpu_fix_valid;
  input wire rq_fe_ic_req_valid;
  input wire [CHUNK_W-1:0] rq_fe_ic_req_addr;
  input wire rq_fe_ic_rsp_miss;
  input wire rq_fe_ic_rsp_error;
  input wire rq_fe_ic_refill_valid;
  input wire [LINE_W-1:0] rq_fe_ic_refill_line;
  input wire rq_fe_dec_ready;
  input wire rq_ifu_stop;
  input wire rq_ifu_oor_held;

  // Line of the last request, and of the last miss that fetch took. The
  // answer after a rewind is discarded, and a fix drops the answer.
  reg [LINE_W-1:0] asked_line;
  reg rewound;
  reg missing;
  reg [LINE_W-1:0] missing_line;
  reg [CNT_W-1:0] refill_cnt;

  wire taken_miss = rq_fe_ic_rsp_miss && !rewound && !rq_bpu_fix_valid;
  wire refilled = rq_fe_ic_refill_valid && rq_fe_ic_refill_line == missing_line;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      asked_line <= {LINE_W{1'b0}};
      rewound <= 1'b0;
      missing <= 1'b0;
      missing_line <= {LINE_W{1'b0}};
      refill_cnt <= {CNT_W{1'b0}};
    end else begin
      if (rq_fe_ic_req_valid) asked_line <= rq_fe_ic_req_addr[CHUNK_W-1:2];
      rewound <= rq_ftq_fetch_rewind;
      if (taken_miss) begin
        missing <= !(rq_fe_ic_refill_valid && rq_fe_ic_refill_line == asked_line);
        missing_line <= asked_line;
        refill_cnt <= {CNT_W{1'b0}};
      end else if (missing && !refilled) begin
        if (refill_cnt != CNT_MAX) refill_cnt <= refill_cnt + 1'b1;
      end else begin
        missing <= 1'b0;
        refill_cnt <= {CNT_W{1'b0}};
      end
    end

  // An error, an out-of-range block, a late refill or decode not ready
  // stalls fetch by design, so the count starts again after it.
  wire met = rq_fe_dec_ready && !rq_fe_ic_rsp_error && !rq_ifu_stop && !rq_ifu_oor_held &&
      !(missing && refill_cnt >= REFILL_WAIT);

  // A new block at the pointer starts the count too. A miss or nack
  // rewinds fetch, so the bound holds for each request, not for each hit.
  reg [CNT_W-1:0] wait_cnt;
  wire waiting = rq_ftq_fetch_valid && !rq_ftq_fetch_adv && !rq_ftq_fetch_rewind && !rq_bpu_fix_valid;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) wait_cnt <= {CNT_W{1'b0}};
    else if (!waiting || !met) wait_cnt <= {CNT_W{1'b0}};
    else if (wait_cnt != CNT_MAX) wait_cnt <= wait_cnt + 1'b1;

  fetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !(waiting && met) || wait_cnt < FETCH_WAIT);

  longest_fetch_wait :
  cover property (@(posedge clk) disable iff (!rst_n) waiting && met && wait_cnt == FETCH_WAIT - 1);

endmodule
