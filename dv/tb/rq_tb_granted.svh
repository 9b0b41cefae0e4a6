// Mispredict in the cycle an op carrying the checkpoint is granted

  // kill rounds whose op was granted in the mispredict cycle, by port, alu ops apart
  int granted_hits[6];
  int granted_alu_hits[4];
  int granted_probe_miss;
  int granted_unsure;
  int granted_other_next;
  int granted_restore_next;
  int granted_transfer_in_m;
  int granted_offsets[10];

  // what one round saw
  typedef struct {
    int m;
    int port;
    int offset;
    bit granted;
    int deps;
    int next_on[6];
  } granted_seen_t;

  // An op waiting for an older alu op P is granted in the cycle P is on its port, when it is
  // the oldest ready op of its port and every port it may use is ready. Returns 0 when an
  // older op of a port the class may use was ready by then.
  function automatic bit granted_alone(int uid, int m);
    bit [2:0] cls;
    cls = ops[uid].p.cls;
    for (int k = 0; k < 2; k++) begin
      int producer;
      producer = ops[uid].producer[k];
      if (producer >= 0 && !ops[producer].committed &&
          (ops[producer].effective < 0 || ops[producer].effective > m))
        return 0;
    end
    foreach (ops[older]) begin
      bit shares;
      bit ready;
      if (older >= uid) break;
      if (ops[older].killed || ops[older].committed || !ops[older].reported) continue;
      if (ops[older].live_issue > 0 && ops[older].issue_cycle <= m) continue;
      shares = 0;
      for (int p = 0; p < 6; p++)
        if (port_allowed(cls, p) && port_allowed(ops[older].p.cls, p)) shares = 1;
      if (!shares) continue;
      ready = 1;
      for (int k = 0; k < 2; k++) begin
        int producer;
        producer = ops[older].producer[k];
        if (producer >= 0 && !ops[producer].committed &&
            (ops[producer].effective < 0 || ops[producer].effective > m))
          ready = 0;
      end
      if (ready) return 0;
    end
    return 1;
  endfunction

  // One round. The victim K waits on P, an alu op that waits on a divide. Fillers waiting
  // on a slower divide shift the port an alu victim is bound to. Older ops on the load and
  // store ports also wait on P, so they are granted with K. The branch resolves in the cycle
  // P is on its port (cycle M), as a mispredict or, in a probe round, as a correct resolve.
  task automatic granted_round(bit [2:0] cls, int fillers, int leaders, bit mispredict, int tag, int outer,
                               int latency, int victim_delay, int pad_delay,
                               output granted_seen_t seen);
    int outer_branch, producer, branch, loads, stores, k_uid, start;
    prog_op_t victims[$];
    bit [5:0] ports_needed;

    seen = '{m: -1, port: -1, offset: -1, granted: 0, deps: 0, next_on: '{default: -1}};
    outer_branch = add_branch(5'd0, 0, outer, 6);
    add_op(CLS_DIV, 5'd10, 5'd1, 5'd2, 0, latency);
    add_op(CLS_DIV, 5'd9, 5'd1, 5'd2, 0, 40);
    for (int i = 0; i < fillers; i++) add_op(CLS_ALU, 5'(20 + i), 5'd9, 5'd0);
    producer = u_fe.prog.size();
    add_op(CLS_ALU, 5'd11, 5'd10, 5'd0);
    loads = -1;
    stores = -1;
    if (cls != CLS_LOAD) begin
      loads = u_fe.prog.size();
      add_op(CLS_LOAD, 5'd15, 5'd11, 5'd0);
    end
    if (cls != CLS_STORE) begin
      stores = u_fe.prog.size();
      add_op(CLS_STORE, 5'd0, 5'd11, 5'd3);
    end
    branch = add_branch(5'd0, mispredict, tag);

    // leaders that wait with the fillers, the victim, its dependents, and a pad
    for (int i = 0; i < leaders; i++)
      victims.push_back(make_op(CLS_ALU, 5'(28 + i), 5'd9, 5'd0, i == 0 ? victim_delay : 0));
    victims.push_back(make_op(cls, cls == CLS_STORE ? 5'd0 : 5'd12, 5'd11,
                              cls == CLS_LOAD ? 5'd0 : 5'd4, leaders == 0 ? victim_delay : 0));
    victims.push_back(make_op(CLS_ALU, 5'd13, 5'd12, 5'd0));
    victims.push_back(make_op(CLS_MUL, 5'd14, 5'd12, 5'd13));
    victims.push_back(make_op(CLS_LOAD, 5'd16, 5'd12, 5'd0));
    victims.push_back(make_op(CLS_STORE, 5'd0, 5'd12, 5'd14));
    victims.push_back(make_op(CLS_ALU, 5'd0, 5'd0, 5'd0, pad_delay));
    // a wrong path that keeps dispatch busy, so some bundles transfer in M
    if (mispredict) begin
      foreach (victims[i]) u_fe.wrong_script.push_back(victims[i]);
      for (int i = 0; i < 40; i++) u_fe.wrong_script.push_back(make_op(CLS_ALU, 5'(24 + i % 4), 5'(i % 3), 5'd0));
      u_fe.wrong_script.push_back(make_op(CLS_ALU, 5'd0, 5'd0, 5'd0, 400));
    end else foreach (victims[i]) u_fe.append(victims[i]);

    // correct path reads what the victims renamed
    add_op(CLS_ALU, 5'd17, 5'd12, 5'd11);
    add_op(CLS_LOAD, 5'd18, 5'd13, 5'd0, 0, 2, 1);
    add_op(CLS_ALU, 5'd19, 5'd18, 5'd14);
    add_op(CLS_ALU, 5'd1, 5'd1, 5'd17);

    // The resolve may come from the cycle after the branch was on its port.
    u_exe2.hold_resolve = 1;
    u_fe.stop = 0;
    wait_issue(branch, 200);
    if (ops[uid_of(producer)].live_issue > 0) begin
      $display("NOTE granted: the producer issued before the branch could resolve");
      u_exe2.hold_resolve = 0;
      finish_script();
      return;
    end
    trigger_branch = uid_of(branch);
    trigger_uid = uid_of(producer);
    trigger_cycle = -1;
    start = cycle;
    while (trigger_branch >= 0 && cycle < start + 300) tick();
    if (trigger_branch >= 0) begin
      fail("granted: the producer never reached its port");
      trigger_branch = -1;
      trigger_uid = -1;
    end else begin
      seen.m = cycle;
      if (ops[uid_of(producer)].issue_cycle != cycle || !ops[uid_of(branch)].resolved)
        fail("granted: the resolve missed the producer's issue cycle");

      // The victim follows the branch and its leaders, and the correct path cannot have started yet.
      k_uid = uid_of(branch) + 1 + leaders;
      if (ops.exists(k_uid)) begin
        seen.offset = cycle - ops[k_uid].disp;
        seen.granted = seen.offset >= 3 && granted_alone(k_uid, cycle);
        for (int uid = k_uid + 1; uid <= k_uid + 4; uid++)
          if (ops.exists(uid) && ops[uid].disp + 3 <= cycle) seen.deps++;
      end
      // A cancel with a load victim's tag where it would have been due must be ignored.
      if (mispredict && cls == CLS_LOAD && ops.exists(k_uid)) begin
        stray_victim_tag = ops[k_uid].new_tag;
        stray_victim_cycle = cycle + 4;
      end
      if (debug)
        $display("DBG granted round class %0d mispredict %0d M %0d victim %0d offset %0d deps %0d",
                 cls, mispredict, cycle, k_uid, seen.offset, seen.deps);
      if (mispredict && u_fe.last_transfer == cycle) granted_transfer_in_m++;

      // cycle M+1, and every port the victim may use was ready in M
      tick();
      ports_needed = 0;
      for (int p = 0; p < 6; p++) if (port_allowed(cls, p)) ports_needed[p] = 1;
      if ((ready_prev & ports_needed) != ports_needed) seen.granted = 0;
      for (int p = 0; p < 6; p++) begin
        seen.next_on[p] = u_ref.on_port[p];
        if (u_ref.on_port[p] == k_uid) seen.port = p;
      end
      if (loads >= 0 && prog_issue(loads) != cycle)
        fail($sformatf("granted: older load on its port in %0d, expected %0d", prog_issue(loads), cycle));
      if (stores >= 0 && prog_issue(stores) != cycle)
        fail($sformatf("granted: older store on its port in %0d, expected %0d", prog_issue(stores), cycle));
      if (mispredict && u_fe.last_transfer == cycle) granted_restore_next++;
    end
    u_exe2.hold_resolve = 0;
    finish_script();
  endtask

  // Probe, kill and probe again with the same script from an empty block. The probes show
  // on which port the victim is presented in M+1 after a correct resolve in M. A kill round
  // counts for that port when both probes agree, the victim met every condition of a grant
  // in M with dependents already queued, and the resolve came at the same distance from its
  // dispatch. Repeat 0 leaves the victim long in the queue. Repeats 1 and 2 aim at a grant
  // 3 to 5 cycles after its dispatch from a calibration probe, because the divide latency
  // moves M one for one.
  task automatic granted_sandwich(bit [2:0] cls, int fillers, int leaders, int rep);
    granted_seen_t first_probe, kill, last_probe;
    int t, outer, latency, victim_delay, pad;
    t = $urandom % 16;
    outer = (t + 1 + $urandom % 15) % 16;
    latency = 14;
    victim_delay = rep == 0 ? 0 : 4;
    pad = 1 + $urandom % 24;
    if (rep > 0) begin
      granted_round(cls, fillers, leaders, 0, t, outer, latency, victim_delay, pad, first_probe);
      if (first_probe.offset > 0) latency -= first_probe.offset - (2 + rep + $urandom % 2);
      if (latency < 2) latency = 2;
    end
    granted_round(cls, fillers, leaders, 0, t, outer, latency, victim_delay, pad, first_probe);
    granted_round(cls, fillers, leaders, 1, t, outer, latency, victim_delay, pad, kill);
    granted_round(cls, fillers, leaders, 0, t, outer, latency, victim_delay, pad, last_probe);
    if (debug)
      $display("DBG granted class %0d fillers %0d leaders %0d rep %0d probe ports %0d %0d offset %0d",
               cls, fillers, leaders, rep, first_probe.port, last_probe.port, kill.offset);

    if (kill.port >= 0) fail($sformatf("granted: killed op on port %0d in M+1", kill.port));
    if (first_probe.port < 0 || !first_probe.granted) begin
      granted_probe_miss++;
      $display("NOTE granted class %0d fillers %0d leaders %0d: probe saw the victim on port %0d, grant conditions %0d",
               cls, fillers, leaders, first_probe.port, first_probe.granted);
    end else if (last_probe.port != first_probe.port || kill.offset != first_probe.offset ||
                 last_probe.offset != first_probe.offset || !kill.granted || kill.deps == 0) begin
      granted_unsure++;
      $display("NOTE granted class %0d fillers %0d leaders %0d: probes on ports %0d and %0d, offsets %0d %0d %0d, grant conditions %0d, dependents %0d",
               cls, fillers, leaders, first_probe.port, last_probe.port, first_probe.offset,
               kill.offset, last_probe.offset, kill.granted, kill.deps);
    end else begin
      granted_offsets[kill.offset < 9 ? kill.offset : 9]++;
      if (cls == CLS_ALU) granted_alu_hits[first_probe.port]++;
      else granted_hits[first_probe.port]++;
      if (kill.next_on[first_probe.port] >= 0) begin
        granted_other_next++;
        fail($sformatf("granted class %0d: port %0d showed op %0d in M+1 in place of the killed op",
                       cls, first_probe.port, kill.next_on[first_probe.port]));
      end
    end
  endtask

  task automatic test_mispredict_granted();
    bit [2:0] classes[4] = '{CLS_ALU, CLS_MUL, CLS_LOAD, CLS_STORE};
    quiet_models();
    u_fe.mode = "script";
    u_fe.slots_min = 4;
    u_fe.keep_on_mispredict = 1;
    for (int c = 0; c < 4; c++) begin
      int variants;
      variants = classes[c] == CLS_ALU ? 16 : 2;
      for (int variant = 0; variant < variants; variant++)
        for (int rep = 0; rep < 3; rep++) granted_sandwich(classes[c], variant % 4, variant / 4, rep);
    end
    drain();

    $display("MEASURE granted_kills alu0 %0d alu1 %0d alu_branch %0d muldiv_alu %0d muldiv_mul %0d load %0d store %0d",
             granted_alu_hits[0], granted_alu_hits[1], granted_alu_hits[2], granted_alu_hits[3],
             granted_hits[3], granted_hits[4], granted_hits[5]);
    $display("MEASURE granted_offsets 3:%0d 4:%0d 5:%0d 6:%0d 7:%0d 8:%0d 9+:%0d", granted_offsets[3],
             granted_offsets[4], granted_offsets[5], granted_offsets[6], granted_offsets[7],
             granted_offsets[8], granted_offsets[9]);
    $display("MEASURE granted_probe_miss %0d unsure %0d other_next %0d", granted_probe_miss,
             granted_unsure, granted_other_next);
    $display("MEASURE granted_restore_next %0d transfer_in_m %0d", granted_restore_next,
             granted_transfer_in_m);
    for (int i = 0; i < 8; i++) granted_reuse_round(i % 2 ? CLS_MUL : CLS_LOAD);
    drain();
    $display("MEASURE granted_reuse %0d of 8, earliest allocation M+%0d", granted_reuse_hits,
             granted_reuse_first);
    stray_report();
    if (stray_counts[4] == 0) fail("no cancel went out with a killed load victim's tag");
    for (int p = 0; p < 4; p++)
      if (granted_alu_hits[p] == 0) fail($sformatf("no alu kill round was granted in M on port %0d", p));
    for (int p = 3; p < 6; p++)
      if (granted_hits[p] == 0) fail($sformatf("no kill round of its own class was granted in M on port %0d", p));
  endtask

  // Reuse rounds: commit held and a long wrong path use up every free tag before M, so the
  // correct path's writers take the returned tags, the victim's among them. A broadcast of
  // the killed victim's tag after its reuse would wake the reusing writer's consumer early.
  // The victim's tag cannot be handed out before M+3, the cycle a delay-line broadcast of a
  // victim on its port in M+1 would fall in, so a late broadcast shows only when it wins over
  // the allocation in that cycle, and one on a fast bus in M+1 never shows at the ports.
  int granted_reuse_hits;
  int granted_reuse_first = 1000;

  task automatic granted_reuse_round(bit [2:0] cls);
    int producer, branch, first_correct, k_uid, start, m;
    bit [6:0] k_tag;

    // A flush of the empty block leaves the free tags in order, so the victim's is the lowest
    // that the mispredict returns.
    flush_req = 1;
    repeat (4) tick();
    u_cmt.stop = 1;
    add_op(CLS_DIV, 5'd10, 5'd1, 5'd2, 0, 80);
    producer = u_fe.prog.size();
    add_op(CLS_ALU, 5'd11, 5'd10, 5'd0);
    branch = add_branch(5'd0, 1, $urandom % 16);
    u_fe.wrong_script.push_back(make_op(cls, 5'd12, 5'd11, 5'd0));

    // Bundles of four leave up to three tags in the buffer, so the wrong path ends one op a bundle.
    for (int i = 0; i < 104; i++)
      u_fe.wrong_script.push_back(make_op(CLS_ALU, 5'(24 + i % 4), 5'(i % 3), 5'd0, i < 84 ? 0 : 1));
    u_fe.wrong_script.push_back(make_op(CLS_ALU, 5'd0, 5'd0, 5'd0, 400));
    first_correct = u_fe.prog.size();
    add_op(CLS_DIV, 5'd17, 5'd12, 5'd11, 0, 30);
    add_op(CLS_ALU, 5'd18, 5'd17, 5'd0);
    add_op(CLS_MUL, 5'd19, 5'd12, 5'd0);
    add_op(CLS_ALU, 5'd20, 5'd19, 5'd0);
    add_op(CLS_DIV, 5'd21, 5'd1, 5'd0, 0, 30);
    add_op(CLS_ALU, 5'd22, 5'd21, 5'd0);
    add_op(CLS_ALU, 5'd1, 5'd1, 5'd18);

    u_exe2.hold_resolve = 1;
    u_fe.stop = 0;
    wait_issue(branch, 200);
    trigger_branch = uid_of(branch);
    trigger_uid = uid_of(producer);
    trigger_cycle = -1;
    start = cycle;
    while (trigger_branch >= 0 && cycle < start + 300) tick();
    if (trigger_branch >= 0) begin
      fail("granted reuse: the producer never reached its port");
      trigger_branch = -1;
      trigger_uid = -1;
    end
    m = cycle;
    k_uid = uid_of(branch) + 1;
    if (ops.exists(k_uid) && ops[k_uid].disp + 3 <= m && granted_alone(k_uid, m)) begin
      k_tag = ops[k_uid].new_tag;
      if (cls == CLS_LOAD) begin
        stray_victim_tag = k_tag;
        stray_victim_cycle = m + 4;
      end

      // A bundle is reported two cycles after it took its tags, and we look every cycle.
      repeat (20) begin
        tick();
        for (int i = first_correct; i < first_correct + 6 && k_tag != 0; i++) begin
          if (uid_of(i) < 0 || !ops[uid_of(i)].reported || ops[uid_of(i)].new_tag != k_tag) continue;
          granted_reuse_hits++;
          if (cycle - 2 - m < granted_reuse_first) granted_reuse_first = cycle - 2 - m;
          k_tag = 0;
        end
      end
    end
    u_cmt.stop = 0;
    u_exe2.hold_resolve = 0;
    finish_script();
  endtask
