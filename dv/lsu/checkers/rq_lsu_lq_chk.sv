// Load-queue invariants, bound into rq_lsu
module rq_lsu_lq_chk #(
    parameter LQ_ENTRIES = 32
) (
    clk,
    rst_n,
    rq_lsu_flush,
    rq_lq_alloc_valid,
    rq_lq_alloc_take,
    rq_lq_alloc_write,
    rq_lq_alloc_ok,
    rq_lq_head,
    rq_lq_tail,
    rq_lq_valid,
    rq_lq_state,
    rq_lq_searched,
    rq_lq_observed,
    rq_lq_killed,
    rq_lq_ready,
    rq_lq_slot_free,
    rq_lq_retry_valid,
    rq_lq_retry_idx,
    rq_ld_m_live,
    rq_ld_m_idx,
    rq_ld_w_live,
    rq_ld_w_idx,
    rq_lsu_cancel_valid,
    rq_lsu_wake_valid,
    rq_lq_viol_valid,
    rq_lq_viol_hot,
    rq_lq_viol_st,
    rq_lq_viol_ld
);

  `include "rq_lsu_defs.vh"

  localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] ST_IDLE = 2'd0;
  localparam [STATE_W-1:0] ST_PIPE = 2'd1;
  localparam [STATE_W-1:0] ST_WAIT = 2'd2;
  localparam [STATE_W-1:0] ST_DONE = 2'd3;

  input logic clk;
  input logic rst_n;
  input logic rq_lsu_flush;
  input logic [RQ_LSU_SLOTS-1:0] rq_lq_alloc_valid;
  input logic [RQ_LSU_SLOTS-1:0] rq_lq_alloc_take;
  input logic [LQ_ENTRIES-1:0] rq_lq_alloc_write;
  input logic rq_lq_alloc_ok;
  input logic [LQ_PTR_W-1:0] rq_lq_head;
  input logic [LQ_PTR_W-1:0] rq_lq_tail;
  input logic [LQ_ENTRIES-1:0] rq_lq_valid;
  input logic [LQ_ENTRIES*STATE_W-1:0] rq_lq_state;
  input logic [LQ_ENTRIES-1:0] rq_lq_searched;
  input logic [LQ_ENTRIES-1:0] rq_lq_observed;
  input logic [LQ_ENTRIES-1:0] rq_lq_killed;
  input logic [LQ_ENTRIES-1:0] rq_lq_ready;
  input logic rq_lq_slot_free;
  input logic rq_lq_retry_valid;
  input logic [LQ_IDX_W-1:0] rq_lq_retry_idx;
  input logic rq_ld_m_live;
  input logic [LQ_IDX_W-1:0] rq_ld_m_idx;
  input logic rq_ld_w_live;
  input logic [LQ_IDX_W-1:0] rq_ld_w_idx;
  input logic rq_lsu_cancel_valid;
  input logic rq_lsu_wake_valid;
  input logic rq_lq_viol_valid;
  input logic [LQ_ENTRIES-1:0] rq_lq_viol_hot;
  input logic rq_lq_viol_st;
  input logic rq_lq_viol_ld;

  // occupancy from the pointers
  logic [LQ_PTR_W-1:0] count;
  logic [LQ_ENTRIES-1:0] in_ring;
  logic [LQ_ENTRIES-1:0] kill_suffix;
  logic killed_seen;
  int oldest_ready;

  assign count = rq_lq_tail - rq_lq_head;

  always_comb begin
    in_ring = '0;
    kill_suffix = '0;
    killed_seen = 1'b0;
    oldest_ready = -1;
    for (int offset = 0; offset < LQ_ENTRIES; offset++) begin
      int entry;
      entry = (int'(rq_lq_head[LQ_IDX_W-1:0]) + offset) % LQ_ENTRIES;
      in_ring[entry] = offset < int'(count);
      killed_seen = killed_seen | rq_lq_killed[entry];
      kill_suffix[entry] = killed_seen & in_ring[entry];
      if (oldest_ready < 0 && rq_lq_ready[entry]) oldest_ready = entry;
    end
  end

  // states as a net, so that assertions see sampled values
  logic [STATE_W-1:0] state_of[LQ_ENTRIES];

  always_comb begin
    for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
      state_of[entry] = rq_lq_state[entry*STATE_W+:STATE_W];
    end
  end

  // ring
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count <= LQ_PTR_W'(LQ_ENTRIES))
  else $error("load queue holds %0d entries (head %h, tail %h)", count, rq_lq_head, rq_lq_tail);

  a_valid_ring :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lq_valid == in_ring)
  else
    $error(
        "valid entries %h do not match head %h and tail %h", rq_lq_valid, rq_lq_head, rq_lq_tail
    );

  a_alloc_ok :
  assert property (@(posedge clk) disable iff (!rst_n) |rq_lq_alloc_valid |-> rq_lq_alloc_ok)
  else $error("allocation while the load queue is not ready");

  // A mispredict kills the youngest entries, and no slot of that bundle lives on.
  a_kill_suffix :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lq_killed == kill_suffix)
  else $error("killed entries %h are not the youngest", rq_lq_killed);

  a_kill_no_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) |rq_lq_killed |-> rq_lq_alloc_take == '0)
  else $error("allocation survives a mispredict that kills entries");

  // entry states
  for (genvar entry = 0; entry < LQ_ENTRIES; entry++) begin : g_entry
    a_observed_searched :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_lq_valid[entry] && rq_lq_observed[entry] |-> rq_lq_searched[entry])
    else $error("entry %0d observed without searched", entry);

    a_searched_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_lq_valid[entry] && rq_lq_searched[entry] |->
        state_of[entry] == ST_PIPE || state_of[entry] == ST_DONE)
    else $error("entry %0d has searched set in state %0d", entry, state_of[entry]);

    // An entry marked in the pipe must be in M or W, or it would never come out.
    a_pipe_tracked :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_lq_valid[entry] && state_of[entry] == ST_PIPE |->
        (rq_ld_m_live && rq_ld_m_idx == entry) || (rq_ld_w_live && rq_ld_w_idx == entry))
    else $error("entry %0d is in the pipe state but not in M or W", entry);

    a_ready_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_lq_ready[entry] |-> rq_lq_valid[entry] && state_of[entry] == ST_WAIT)
    else $error("entry %0d ready to retry without waiting", entry);
  end

  a_m_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ld_m_live |-> rq_lq_valid[rq_ld_m_idx] &&
      (state_of[rq_ld_m_idx] == ST_IDLE || state_of[rq_ld_m_idx] == ST_PIPE))
  else $error("pass in M names entry %0d, which is not valid and idle or in the pipe", rq_ld_m_idx);

  a_w_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ld_w_live |-> rq_lq_valid[rq_ld_w_idx] &&
      (state_of[rq_ld_w_idx] == ST_IDLE || state_of[rq_ld_w_idx] == ST_PIPE))
  else $error("pass in W names entry %0d, which is not valid and idle or in the pipe", rq_ld_w_idx);

  // slot reservation and retry
  a_ready_not_free :
  assert property (@(posedge clk) disable iff (!rst_n) |rq_lq_ready |-> !rq_lq_slot_free)
  else $error("load slot free while a load is ready to retry");

  a_retry_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lq_retry_valid |-> !$past(
      rq_lq_slot_free, 2
  ))
  else $error("retry in an A slot that was not reserved");

  a_reserved_used :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rq_lq_slot_free, 2
  ) && |rq_lq_ready |-> rq_lq_retry_valid)
  else $error("reserved A slot left unused while a load is ready to retry");

  a_retry_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_lq_retry_valid |-> int'(rq_lq_retry_idx) == oldest_ready)
  else
    $error("retry of entry %0d, but the oldest ready entry is %0d", rq_lq_retry_idx, oldest_ready);

  // one cancel, then one wakeup, per allocation
  logic [LQ_ENTRIES-1:0] cancelled;
  logic [LQ_ENTRIES-1:0] woken;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cancelled <= '0;
      woken <= '0;
    end else begin
      for (int entry = 0; entry < LQ_ENTRIES; entry++) begin
        if (rq_lq_alloc_write[entry]) begin
          cancelled[entry] <= 1'b0;
          woken[entry] <= 1'b0;
        end
      end
      if (rq_lsu_cancel_valid) cancelled[rq_ld_w_idx] <= 1'b1;
      if (rq_lsu_wake_valid) woken[rq_ld_w_idx] <= 1'b1;
    end
  end

  a_one_cancel :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lsu_cancel_valid |-> !cancelled[rq_ld_w_idx])
  else $error("second cancel of entry %0d", rq_ld_w_idx);

  a_wake_after_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_lsu_wake_valid |-> cancelled[rq_ld_w_idx] && !woken[rq_ld_w_idx])
  else $error("wakeup of entry %0d without one cancel before it, or twice", rq_ld_w_idx);

  // report
  a_report_entry :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lq_viol_valid |-> $onehot(
      rq_lq_viol_hot
  ) && (rq_lq_viol_hot & rq_lq_valid) != '0)
  else $error("report of %h, which is not exactly one valid entry", rq_lq_viol_hot);

  a_report_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_lq_viol_valid |-> rq_lq_viol_st ^ rq_lq_viol_ld)
  else $error("report with store kind %0d and load kind %0d", rq_lq_viol_st, rq_lq_viol_ld);

  a_report_kind_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rq_lq_viol_valid |-> !rq_lq_viol_st && !rq_lq_viol_ld)
  else $error("violation kind without a report");

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lsu_flush |=> rq_lq_valid == '0)
  else $error("entries left after a flush");

endmodule

bind rq_lsu rq_lsu_lq_chk #(
    .LQ_ENTRIES(LQ_ENTRIES)
) u_lq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_lsu_flush(rq_lsu_flush),
    .rq_lq_alloc_valid(u_lq.rq_lsu_alloc_valid),
    .rq_lq_alloc_take(u_lq.rq_lq_slot_take),
    .rq_lq_alloc_write(u_lq.rq_lq_alloc_write),
    .rq_lq_alloc_ok(rq_lq_alloc_ok),
    .rq_lq_head(rq_lq_head),
    .rq_lq_tail(rq_lq_tail),
    .rq_lq_valid(u_lq.rq_lq_valid_q),
    .rq_lq_state(u_lq.rq_lq_state_q),
    .rq_lq_searched(u_lq.rq_lq_searched_q),
    .rq_lq_observed(u_lq.rq_lq_observed_q),
    .rq_lq_killed(u_lq.rq_lq_killed),
    .rq_lq_ready(u_lq.rq_lq_ready),
    .rq_lq_slot_free(rq_lq_slot_free),
    .rq_lq_retry_valid(rq_lq_retry_valid),
    .rq_lq_retry_idx(rq_lq_retry_idx),
    .rq_ld_m_live(u_ld.rq_ld_m_valid_q),
    .rq_ld_m_idx(u_ld.rq_ld_m_idx_q),
    .rq_ld_w_live(u_ld.rq_ld_w_live_q),
    .rq_ld_w_idx(u_ld.rq_ld_w_idx_q),
    .rq_lsu_cancel_valid(rq_lsu_cancel_valid),
    .rq_lsu_wake_valid(rq_lsu_wake_valid),
    .rq_lq_viol_valid(rq_lq_viol_valid),
    .rq_lq_viol_hot(u_lq.rq_lq_viol_hot),
    .rq_lq_viol_st(rq_lq_viol_st),
    .rq_lq_viol_ld(rq_lq_viol_ld)
);
