// Oldest-first check on the load and store ports, and the issue bound on every port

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

  // Issue bound: a queued op with its sources ready in R, and K older ops that may share its
  // port, is on its port by R+K+1 while its port stays ready and no mispredict, cancel or
  // flush comes. We count as K every older op not yet issued that may use the port, so the
  // bound we check is never tighter than the specified one, and we take R no earlier than
  // the op is surely queued. An alu op needs all four alu-capable ports ready.
  int bound_start[int];
  int bound_older[int];
  int bound_checks;
  int bound_worst;

  function automatic bit [5:0] bound_ports(bit [2:0] cls);
    bit [5:0] ports;
    for (int p = 0; p < 6; p++) ports[p] = port_allowed(cls, p);
    return ports;
  endfunction

  // Called once a cycle after the issue checks, for the conditions of the previous cycle.
  task automatic check_bound();
    int last;
    bit quiet;
    last = cycle - 1;
    quiet = !(mispredict_prev || cancel_prev || flush_prev) && cycle - cycle0 >= 4;
    foreach (u_ref.active[uid]) begin
      bit [5:0] ports;
      if (!ops[uid].reported || ops[uid].killed) continue;
      ports = bound_ports(ops[uid].p.cls);
      if (bound_start.exists(uid) && (!quiet || (ready_prev & ports) != ports)) bound_start.delete(uid);

      // on its port now or earlier
      if (ops[uid].live_issue > 0 && ops[uid].issue_cycle <= cycle) begin
        if (bound_start.exists(uid)) begin
          bound_checks++;
          if (ops[uid].issue_cycle - bound_start[uid] > bound_worst)
            bound_worst = ops[uid].issue_cycle - bound_start[uid];
          if (ops[uid].issue_cycle > bound_start[uid] + bound_older[uid] + 1)
            fail($sformatf("op %0d class %0d ready and queued in %0d with %0d older ops on its ports, on its port only in %0d",
                           uid, ops[uid].p.cls, bound_start[uid], bound_older[uid], ops[uid].issue_cycle));
          bound_start.delete(uid);
        end
        continue;
      end
      if (!quiet || (ready_prev & ports) != ports) continue;

      // still waiting
      if (!bound_start.exists(uid)) begin
        int older;
        if (order_queued_from(uid) > last || !order_ready(uid, last)) continue;
        older = 0;
        foreach (u_ref.active[other]) begin
          if (other >= uid) break;
          if (!ops[other].reported || ops[other].killed) continue;
          if (ops[other].live_issue > 0 && ops[other].issue_cycle <= last) continue;
          if ((bound_ports(ops[other].p.cls) & ports) != 0) older++;
        end
        bound_start[uid] = last;
        bound_older[uid] = older;
      end else if (cycle > bound_start[uid] + bound_older[uid] + 1) begin
        fail($sformatf("op %0d class %0d ready and queued in %0d with %0d older ops on its ports, not on its port by %0d",
                       uid, ops[uid].p.cls, bound_start[uid], bound_older[uid],
                       bound_start[uid] + bound_older[uid] + 1));
        bound_start.delete(uid);
      end
    end
  endtask
