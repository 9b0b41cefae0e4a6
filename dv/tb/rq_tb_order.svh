// Oldest-first check on the load and store ports, where the class alone names the port

  bit order_check = 1;
  int order_checks;
  int order_choices;
  int order_quiet_until = -1;
  int report_cycle[int];
  bit ds_stalled[int];

  // First cycle in which the op can be granted from the queue. A bundle enters DS in its
  // report cycle and is written at the end of the first DS cycle without a region stall.
  // A stall may have held only its younger slots, so the older ones count as late.
  function automatic int order_queued_from(int uid);
    int at;
    if (!report_cycle.exists(uid)) return 1 << 30;
    at = report_cycle[uid];
    while (ds_stalled.exists(at) && ds_stalled[at]) at++;
    if (!ds_stalled.exists(at)) return 1 << 30;
    return at + 1;
  endfunction

  function automatic bit order_ready(int uid, int grant);
    for (int k = 0; k < 2; k++) begin
      int producer;
      producer = ops[uid].producer[k];
      if (producer < 0 || ops[producer].committed) continue;
      if (ops[producer].effective < 0 || ops[producer].effective > grant) return 0;
    end
    return 1;
  endfunction

  // Called once a cycle after the issue checks. The op on the port now was granted last
  // cycle, so it must be the oldest op of its class that was queued, ready and not yet issued
  // then. The check rests for a few cycles after any flush, mispredict, cancel or port kill,
  // whose effect on waiting ops it does not model.
  task automatic check_order(int reported[$], bit [5:0] kill);
    int grant;
    grant = cycle - 1;
    foreach (reported[i]) report_cycle[reported[i]] = cycle;
    if (cycle - cycle0 >= 1) ds_stalled[cycle - 1] = rq_evt_stall_region != 0;
    if (kill != 0 || rq_evt_flush || rq_evt_mispredict || rq_evt_replay || cycle - cycle0 < 4)
      order_quiet_until = cycle + 4;
    if (!order_check || cycle <= order_quiet_until) return;
    for (int p = 4; p < 6; p++) begin
      int oldest, candidates;
      if (!ready_prev[p]) continue;
      oldest = -1;
      candidates = 0;
      foreach (u_ref.active[uid]) begin
        if (ops[uid].p.cls != (p == 4 ? CLS_LOAD : CLS_STORE)) continue;
        if (!ops[uid].reported || ops[uid].killed) continue;
        if (ops[uid].live_issue > 0 && ops[uid].issue_cycle <= grant) continue;
        if (order_queued_from(uid) > grant || !order_ready(uid, grant)) continue;
        if (oldest < 0) oldest = uid;
        candidates++;
      end
      if (oldest < 0) continue;
      order_checks++;
      if (candidates > 1) order_choices++;
      if (u_ref.on_port[p] != oldest)
        fail($sformatf("port %0d presents op %0d, the oldest ready op bound to it is %0d (queued from %0d)",
                       p, u_ref.on_port[p], oldest, order_queued_from(oldest)));
    end
  endtask
