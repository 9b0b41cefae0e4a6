// Load shadow and replay invariants
module rq_rpl_chk (
    clk,
    rst_n,
    rq_flush,
    rq_sel_is_valid,
    rq_rpl_live_q,
    rq_rpl_cancel_vec,
    rq_rpl_confirm_vec,
    rq_iss_kill,
    rq_evt_replay
);

  `include "rq_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic rq_flush;
  input logic [RQ_NUM_PORTS-1:0] rq_sel_is_valid;
  input logic [RQ_NUM_SHADOW-1:0] rq_rpl_live_q;
  input logic [RQ_NUM_SHADOW-1:0] rq_rpl_cancel_vec;
  input logic [RQ_NUM_SHADOW-1:0] rq_rpl_confirm_vec;
  input logic [RQ_NUM_PORTS-1:0] rq_iss_kill;
  input logic rq_evt_replay;

  a_cancel_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rq_rpl_cancel_vec))
  else $error("cancel vector %b is not one-hot", rq_rpl_cancel_vec);

  a_cancel_confirm_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_rpl_cancel_vec & rq_rpl_confirm_vec) == '0)
  else $error("slot cancelled and confirmed together: %b", rq_rpl_cancel_vec & rq_rpl_confirm_vec);

  a_resolve_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((rq_rpl_cancel_vec | rq_rpl_confirm_vec) & ~rq_rpl_live_q) == '0)
  else
    $error(
        "cancel %b or confirm %b for a slot not live (%b)",
        rq_rpl_cancel_vec,
        rq_rpl_confirm_vec,
        rq_rpl_live_q
    );

  a_kill_after_issue :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_iss_kill & ~$past(
      rq_sel_is_valid
  )) == '0)
  else $error("kill %b on a port that was not valid", rq_iss_kill);

  a_no_kill_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rq_flush) |-> rq_iss_kill == '0)
  else $error("kill %b in the cycle after a flush", rq_iss_kill);

  a_replay_event :
  assert property (@(posedge clk) disable iff (!rst_n) rq_evt_replay == $past(|rq_rpl_cancel_vec))
  else $error("replay event does not follow the cancel");

endmodule

bind rq_rpl rq_rpl_chk u_rpl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_flush(rq_flush),
    .rq_sel_is_valid(rq_sel_is_valid),
    .rq_rpl_live_q(rq_rpl_live_q),
    .rq_rpl_cancel_vec(rq_rpl_cancel_vec),
    .rq_rpl_confirm_vec(rq_rpl_confirm_vec),
    .rq_iss_kill(rq_iss_kill),
    .rq_evt_replay(rq_evt_replay)
);
