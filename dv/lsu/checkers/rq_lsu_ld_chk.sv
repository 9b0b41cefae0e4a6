// Load pipe rules
module rq_lsu_ld_chk (
    clk,
    rst_n,
    rq_lsu_ld_valid,
    rq_lq_retry_valid,
    rq_lsu_dc_req_valid,
    rq_lsu_dc_hit,
    rq_lsu_dc_miss,
    rq_lsu_dc_nack,
    rq_ld_w_live,
    rq_ld_w_retry,
    rq_ld_w_tag,
    rq_ld_w_cancel,
    rq_ld_w_done,
    rq_lsu_cancel_valid,
    rq_lsu_wake_valid,
    rq_lsu_wake_tag,
    rq_lsu_ld_cmp_valid,
    rq_lsu_ld_cmp_cause,
    rq_lsu_wb_valid,
    rq_lsu_wb_tag
);

  `include "rq_lsu_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rq_lsu_ld_valid;
  input logic rq_lq_retry_valid;
  input logic rq_lsu_dc_req_valid;
  input logic rq_lsu_dc_hit;
  input logic rq_lsu_dc_miss;
  input logic rq_lsu_dc_nack;
  input logic rq_ld_w_live;
  input logic rq_ld_w_retry;
  input logic [RQ_LSU_TAG_W-1:0] rq_ld_w_tag;
  input logic rq_ld_w_cancel;
  input logic rq_ld_w_done;
  input logic rq_lsu_cancel_valid;
  input logic rq_lsu_wake_valid;
  input logic [RQ_LSU_TAG_W-1:0] rq_lsu_wake_tag;
  input logic rq_lsu_ld_cmp_valid;
  input logic [RQ_LSU_CAUSE_W-1:0] rq_lsu_ld_cmp_cause;
  input logic rq_lsu_wb_valid;
  input logic [RQ_LSU_TAG_W-1:0] rq_lsu_wb_tag;

  logic answer;
  logic completes_clean;

  assign answer = rq_lsu_dc_hit | rq_lsu_dc_miss | rq_lsu_dc_nack;
  assign completes_clean = rq_lsu_ld_cmp_valid && rq_lsu_ld_cmp_cause == RQ_LSU_CAUSE_NONE &&
      rq_ld_w_tag != '0;

  // A slot
  a_retry_vs_new :
  assert property (@(posedge clk) disable iff (!rst_n) !(rq_lsu_ld_valid && rq_lq_retry_valid))
  else $error("retry and new load meet in A");

  // cache answer
  a_answer_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rq_lsu_dc_hit, rq_lsu_dc_miss, rq_lsu_dc_nack}
  ))
  else
    $error(
        "cache answer not one-hot: hit %b miss %b nack %b",
        rq_lsu_dc_hit,
        rq_lsu_dc_miss,
        rq_lsu_dc_nack
    );

  a_answer_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> $past(rq_lsu_dc_req_valid))
  else $error("cache answer with no request in the previous cycle");

  a_request_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lsu_dc_req_valid |=> answer)
  else $error("cache request not answered in the next cycle");

  // W outcome
  a_cancel_first_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_lsu_cancel_valid |-> rq_ld_w_live && !rq_ld_w_retry)
  else $error("cancel raised for a retry or an empty W");

  a_cancel_or_done :
  assert property (@(posedge clk) disable iff (!rst_n) !(rq_ld_w_cancel && rq_ld_w_done))
  else $error("pass both cancelled and done");

  // writeback
  a_wb_follows_completion :
  assert property (@(posedge clk) disable iff (!rst_n)
      completes_clean |=> rq_lsu_wb_valid && rq_lsu_wb_tag == $past(
      rq_ld_w_tag
  ))
  else $error("completion of tag %0d not written back in the next cycle", $past(rq_ld_w_tag));

  a_wb_has_completion :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lsu_wb_valid |-> $past(completes_clean))
  else $error("writeback of tag %0d with no completion before it", rq_lsu_wb_tag);

  // wakeup
  a_wake_retry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_lsu_wake_valid |-> rq_lsu_ld_cmp_valid && rq_ld_w_retry &&
      rq_lsu_ld_cmp_cause == RQ_LSU_CAUSE_NONE && rq_lsu_wake_tag != '0)
  else $error("wakeup of tag %0d without a completing retry", rq_lsu_wake_tag);

endmodule

bind rq_lsu rq_lsu_ld_chk u_ld_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_lsu_ld_valid(rq_lsu_ld_valid),
    .rq_lq_retry_valid(rq_lq_retry_valid),
    .rq_lsu_dc_req_valid(rq_lsu_dc_req_valid),
    .rq_lsu_dc_hit(rq_lsu_dc_hit),
    .rq_lsu_dc_miss(rq_lsu_dc_miss),
    .rq_lsu_dc_nack(rq_lsu_dc_nack),
    .rq_ld_w_live(u_ld.rq_ld_w_live_q),
    .rq_ld_w_retry(u_ld.rq_ld_w_retry_q),
    .rq_ld_w_tag(u_ld.rq_ld_w_tag_q),
    .rq_ld_w_cancel(rq_ld_w_cancel),
    .rq_ld_w_done(rq_ld_w_done),
    .rq_lsu_cancel_valid(rq_lsu_cancel_valid),
    .rq_lsu_wake_valid(rq_lsu_wake_valid),
    .rq_lsu_wake_tag(rq_lsu_wake_tag),
    .rq_lsu_ld_cmp_valid(rq_lsu_ld_cmp_valid),
    .rq_lsu_ld_cmp_cause(rq_lsu_ld_cmp_cause),
    .rq_lsu_wb_valid(rq_lsu_wb_valid),
    .rq_lsu_wb_tag(rq_lsu_wb_tag)
);
