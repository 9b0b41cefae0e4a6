// Cancels that match no load, which the block must ignore

  int stray_pct;
  int stray_counts[5];
  int stray_victim_tag = -1;
  int stray_victim_cycle = -1;
  int port4_uid[int];
  bit stray_now;

  function automatic bit [6:0] stray_tag_other_than(int avoid);
    bit [6:0] tag;
    do tag = 7'(1 + $urandom % 127); while (int'(tag) == avoid);
    return tag;
  endfunction

  // Called once a cycle after the load unit's decision. A stray cancel goes out only in a
  // cycle without a real one. Kinds: 0 no load on port 4 in T, 1 another tag than that
  // load's, 2 that load was killed, 3 the tag of a load on port 4 a cycle before or after T,
  // 4 a victim that was granted and killed before it reached port 4, asked for by a test.
  task automatic stray_cancel_step(int cancel_uid);
    int load, kind, other;
    bit [6:0] tag;
    stray_now = 0;
    port4_uid[cycle] = u_ref.on_port[4];
    if (cancel_uid >= 0 || rq_flush) return;
    load = port4_uid.exists(cycle - 3) ? port4_uid[cycle - 3] : -1;
    if (stray_victim_cycle == cycle) begin
      if (load >= 0) return;
      kind = 4;
      tag = 7'(stray_victim_tag);
    end else begin
      if (stray_pct == 0 || ($urandom % 100) >= stray_pct) return;
      other = -1;
      for (int d = -1; d <= 1; d += 2)
        if (port4_uid.exists(cycle - 3 + d) && port4_uid[cycle - 3 + d] >= 0) other = port4_uid[cycle - 3 + d];
      if (load < 0) begin
        kind = other >= 0 && ($urandom % 2) ? 3 : 0;
      end else if (ops[load].killed || ops[load].live_issue == 0) kind = 2;
      else kind = other >= 0 && ($urandom % 2) ? 3 : 1;
      case (kind)
        0: tag = stray_tag_other_than(0);
        1: tag = stray_tag_other_than(ops[load].new_tag);
        2: tag = ops[load].new_tag;
        default: tag = ops[other].new_tag;
      endcase
      if (tag == 0 || (kind == 3 && load >= 0 && tag == ops[load].new_tag)) return;
    end
    u_load.cancel_valid = 1;
    u_load.cancel_tag = tag;
    stray_now = 1;
    stray_counts[kind]++;
  endtask

  task automatic stray_report();
    $display("MEASURE stray_cancels none %0d other_tag %0d killed %0d other_cycle %0d victim %0d",
             stray_counts[0], stray_counts[1], stray_counts[2], stray_counts[3], stray_counts[4]);
  endtask

  // random traffic with load misses and mispredicts, and stray cancels between the real ones
  task automatic test_stray_cancel();
    u_fe.branch_pct = 15;
    u_fe.miss_pct = 25;
    u_fe.reg_hi = 8;
    u_exe4.stall_pct = 10;
    stray_pct = 20;
    run(6000, 1500);
    stray_pct = 0;
    drain();
    stray_report();
    for (int kind = 0; kind < 4; kind++)
      if (stray_counts[kind] == 0) fail($sformatf("no stray cancel of kind %0d went out", kind));
  endtask

  // Resolves of checkpoint tags that are not live, in cycles without a real resolve. The
  // front end has not handed the tag out either, so no op in flight carries it.
  int stray_resolve_pct;
  int stray_resolves[2];

  task automatic stray_resolve_step();
    int free[$];
    if (rq_br_valid || rq_flush || stray_resolve_pct == 0 || ($urandom % 100) >= stray_resolve_pct) return;
    for (int t = 0; t < 16; t++) if (!u_fe.ckpt_live[t] && !u_ref.is_live_ckpt(t)) free.push_back(t);
    if (free.size() == 0) return;
    rq_br_valid = 1;
    rq_br_mispredict = $urandom % 2;
    rq_br_tag = 4'(free[$urandom % free.size()]);
    stray_resolves[rq_br_mispredict]++;
  endtask

  task automatic test_stray_resolve();
    u_fe.branch_pct = 20;
    u_fe.mispredict_pct = 20;
    u_fe.miss_pct = 15;
    u_fe.reg_hi = 10;
    u_exe2.resolve_max = 12;
    stray_resolve_pct = 30;
    run(6000, 2000);
    stray_resolve_pct = 0;
    drain();
    $display("MEASURE stray_resolves correct %0d mispredict %0d", stray_resolves[0], stray_resolves[1]);
    if (stray_resolves[0] == 0 || stray_resolves[1] == 0) fail("no stray resolve of one kind went out");
  endtask
