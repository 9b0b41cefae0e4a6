// Fetch unit rules: cache handshake, request gating, queue write and early redirect
module rq_fe_ifu_chk #(
    parameter IBUF_ENTRIES = 16,
    parameter PC_W = 40
) (
    clk,
    rst_n,
    rq_fe_ic_req_valid,
    rq_fe_ic_req_addr,
    rq_fe_ic_rsp_hit,
    rq_fe_ic_rsp_miss,
    rq_fe_ic_rsp_nack,
    rq_fe_ic_rsp_error,
    rq_ftq_fetch_adv,
    rq_ftq_fetch_rewind,
    rq_ftq_pd_valid,
    rq_bpu_fix_valid,
    rq_ibuf_count,
    rq_ifu_ib_count,
    rq_ifu_ib_end,
    rq_ifu_ib_taken,
    rq_ifu_ib_target,
    rq_ifu_ib_fault,
    rq_ifu_ib_word,
    rq_ifu_er_valid,
    rq_ifu_er_taken,
    rq_ifu_er_cause,
    rq_ifu_ev_miss,
    rq_ifu_ev_nack,
    rq_ifu_ev_error,
    rq_ifu_f2_valid,
    rq_ifu_f2_kill,
    rq_ifu_f3_valid,
    rq_ifu_wait,
    rq_ifu_stop
);

  `include "rq_fe_defs.vh"

  localparam VPC_W = PC_W - 2;
  localparam SLOTS = RQ_FE_SLOTS;
  localparam INSN_W = RQ_FE_INSN_W;
  localparam CHUNK_W = VPC_W - RQ_FE_SLOT_W;
  localparam CNT_W = $clog2(IBUF_ENTRIES + 1);
  localparam CAUSES = RQ_FE_ER_CAUSES;

  input logic clk;
  input logic rst_n;
  input logic rq_fe_ic_req_valid;
  input logic [CHUNK_W-1:0] rq_fe_ic_req_addr;
  input logic rq_fe_ic_rsp_hit;
  input logic rq_fe_ic_rsp_miss;
  input logic rq_fe_ic_rsp_nack;
  input logic rq_fe_ic_rsp_error;
  input logic rq_ftq_fetch_adv;
  input logic rq_ftq_fetch_rewind;
  input logic rq_ftq_pd_valid;
  input logic rq_bpu_fix_valid;
  input logic [CNT_W-1:0] rq_ibuf_count;
  input logic [2:0] rq_ifu_ib_count;
  input logic [SLOTS-1:0] rq_ifu_ib_end;
  input logic [SLOTS-1:0] rq_ifu_ib_taken;
  input logic [SLOTS*VPC_W-1:0] rq_ifu_ib_target;
  input logic [SLOTS-1:0] rq_ifu_ib_fault;
  input logic [SLOTS*INSN_W-1:0] rq_ifu_ib_word;
  input logic rq_ifu_er_valid;
  input logic rq_ifu_er_taken;
  input logic [CAUSES-1:0] rq_ifu_er_cause;
  input logic rq_ifu_ev_miss;
  input logic rq_ifu_ev_nack;
  input logic rq_ifu_ev_error;
  input logic rq_ifu_f2_valid;
  input logic rq_ifu_f2_kill;
  input logic rq_ifu_f3_valid;
  input logic rq_ifu_wait;
  input logic rq_ifu_stop;

  logic answer;
  logic [SLOTS-1:0] written;
  logic [SLOTS-1:0] last_hot;
  logic targets_clear;

  assign answer   = rq_fe_ic_rsp_hit | rq_fe_ic_rsp_miss | rq_fe_ic_rsp_nack | rq_fe_ic_rsp_error;
  assign written  = (SLOTS'(1) << rq_ifu_ib_count) - SLOTS'(1);
  assign last_hot = rq_ifu_ib_count == 3'd0 ? '0 : SLOTS'(1) << (rq_ifu_ib_count - 3'd1);

  always_comb begin
    targets_clear = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (written[slot] && !rq_ifu_ib_taken[slot] && rq_ifu_ib_target[slot*VPC_W+:VPC_W] != '0) begin
        targets_clear = 1'b0;
      end
    end
  end

  // reset values
  a_reset_state :
  assert property (@(posedge clk) !rst_n |-> !rq_ifu_f2_valid && !rq_ifu_f3_valid && !rq_ifu_wait &&
      !rq_ifu_stop && !rq_ifu_er_valid && !rq_fe_ic_req_valid)
  else $error("fetch state not idle in reset");

  // cache handshake
  a_answer_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rq_fe_ic_rsp_hit, rq_fe_ic_rsp_miss, rq_fe_ic_rsp_nack, rq_fe_ic_rsp_error}
  ))
  else
    $error(
        "cache answer not one-hot: hit %b miss %b nack %b error %b",
        rq_fe_ic_rsp_hit,
        rq_fe_ic_rsp_miss,
        rq_fe_ic_rsp_nack,
        rq_fe_ic_rsp_error
    );

  a_answer_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> $past(rq_fe_ic_req_valid))
  else $error("cache answer with no request in the previous cycle");

  a_request_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rq_fe_ic_req_valid |=> answer)
  else $error("cache request not answered in the next cycle");

  a_request_addr_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_fe_ic_req_valid |-> rq_fe_ic_req_addr == '0)
  else $error("request address driven with no request");

  // request gating
  a_no_request_in_fix :
  assert property (@(posedge clk) disable iff (!rst_n) rq_bpu_fix_valid |-> !rq_fe_ic_req_valid)
  else $error("cache request in the apply cycle of a fix");

  a_no_request_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ifu_wait || rq_ifu_stop |-> !rq_fe_ic_req_valid && !rq_ftq_fetch_adv)
  else $error("fetch request while waiting for a refill or stopped");

  a_request_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_fe_ic_req_valid || rq_ftq_fetch_adv |-> rq_ibuf_count + ((rq_ifu_f2_valid && !rq_ifu_f2_kill) ? SLOTS : 0) <=
      IBUF_ENTRIES - SLOTS)
  else $error("fetch request without room for its answer, %0d held", rq_ibuf_count);

  a_adv_rewind :
  assert property (@(posedge clk) disable iff (!rst_n) !(rq_ftq_fetch_adv && rq_ftq_fetch_rewind))
  else $error("fetch pointer stepped and rewound in one cycle");

  a_rewind_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_fetch_rewind |-> rq_ifu_f2_valid && !rq_ifu_f2_kill && !rq_bpu_fix_valid &&
      (rq_fe_ic_rsp_miss || rq_fe_ic_rsp_nack || rq_fe_ic_rsp_error))
  else $error("fetch pointer rewound without a miss, nack or error taken");

  a_kill_after_rewind :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ifu_f2_kill |-> $past(
      rq_ftq_fetch_rewind
  ))
  else $error("answer discarded with no rewind in the previous cycle");

  // queue write
  a_write_count :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ifu_ib_count <= SLOTS)
  else $error("queue write of %0d instructions", rq_ifu_ib_count);

  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ifu_ib_count <= IBUF_ENTRIES - rq_ibuf_count)
  else $error("queue write of %0d with %0d held", rq_ifu_ib_count, rq_ibuf_count);

  a_no_write_in_fix :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_bpu_fix_valid |-> rq_ifu_ib_count == '0 && !rq_ftq_pd_valid)
  else $error("queue or predecode write in the apply cycle of a fix");

  a_write_one_end :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_ifu_ib_end & written) == last_hot)
  else $error("queue write of %0d with block ends %b", rq_ifu_ib_count, rq_ifu_ib_end);

  a_taken_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_ifu_ib_taken & written & ~last_hot) == '0)
  else $error("queue write predicts taken before the block end");

  a_target_zero :
  assert property (@(posedge clk) disable iff (!rst_n) targets_clear)
  else $error("queue write with a target on a slot not predicted taken");

  a_fault_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rq_ifu_ib_fault & written) != '0 |-> rq_ifu_ib_count == 3'd1 && !rq_ifu_ib_taken[0] &&
      rq_ifu_ib_word[INSN_W-1:0] == '0)
  else $error("faulting instruction not alone, taken or with a word");

  // early redirect
  a_er_cause_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ifu_er_valid |-> $onehot(rq_ifu_er_cause))
  else $error("early redirect causes %b", rq_ifu_er_cause);

  a_er_direction :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ifu_er_valid |-> rq_ifu_er_taken == !rq_ifu_er_cause[RQ_FE_ER_NOT_BRANCH])
  else $error("early redirect direction %b with causes %b", rq_ifu_er_taken, rq_ifu_er_cause);

  a_er_spaced :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ifu_er_valid |=> !rq_ifu_er_valid)
  else $error("early redirects in two cycles in a row");

  a_er_not_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ifu_er_valid |-> !$past(rq_bpu_fix_valid))
  else $error("early redirect raised in the apply cycle of a fix");

  // events
  a_events_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rq_ifu_ev_miss, rq_ifu_ev_nack, rq_ifu_ev_error}
  ))
  else $error("more than one answer event in a cycle");

endmodule

bind rq_fe_ifu rq_fe_ifu_chk #(
    .IBUF_ENTRIES(IBUF_ENTRIES),
    .PC_W(PC_W)
) u_ifu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_fe_ic_req_valid(rq_fe_ic_req_valid),
    .rq_fe_ic_req_addr(rq_fe_ic_req_addr),
    .rq_fe_ic_rsp_hit(rq_fe_ic_rsp_hit),
    .rq_fe_ic_rsp_miss(rq_fe_ic_rsp_miss),
    .rq_fe_ic_rsp_nack(rq_fe_ic_rsp_nack),
    .rq_fe_ic_rsp_error(rq_fe_ic_rsp_error),
    .rq_ftq_fetch_adv(rq_ftq_fetch_adv),
    .rq_ftq_fetch_rewind(rq_ftq_fetch_rewind),
    .rq_ftq_pd_valid(rq_ftq_pd_valid),
    .rq_bpu_fix_valid(rq_bpu_fix_valid),
    .rq_ibuf_count(rq_ibuf_count),
    .rq_ifu_ib_count(rq_ifu_ib_count),
    .rq_ifu_ib_end(rq_ifu_ib_end),
    .rq_ifu_ib_taken(rq_ifu_ib_taken),
    .rq_ifu_ib_target(rq_ifu_ib_target),
    .rq_ifu_ib_fault(rq_ifu_ib_fault),
    .rq_ifu_ib_word(rq_ifu_ib_word),
    .rq_ifu_er_valid(rq_ifu_er_valid),
    .rq_ifu_er_taken(rq_ifu_er_taken),
    .rq_ifu_er_cause(rq_ifu_er_cause),
    .rq_ifu_ev_miss(rq_ifu_ev_miss),
    .rq_ifu_ev_nack(rq_ifu_ev_nack),
    .rq_ifu_ev_error(rq_ifu_ev_error),
    .rq_ifu_f2_valid(rq_ifu_f2_valid_q),
    .rq_ifu_f2_kill(rq_ifu_f2_kill_q),
    .rq_ifu_f3_valid(rq_ifu_f3_valid_q),
    .rq_ifu_wait(rq_ifu_wait_q),
    .rq_ifu_stop(rq_ifu_stop_q)
);
