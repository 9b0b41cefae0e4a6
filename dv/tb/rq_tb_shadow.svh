// A load and its woken dependents killed by a mispredict inside the load's shadow

  int shadow_rounds[4];

  // Branch B mispredicts one to three cycles after its wrong-path load L was on port 4, while
  // dependents woken by L's hit wait in the queue or sit on their ports with L's shadow slot.
  // The correct path then refills the freed entries at once with independent ops and with
  // loads that miss in every slot, whose cancels must reach only their own dependents.
  task automatic shadow_round(int delay);
    int branch, load, start, issued, queued;
    branch = add_branch(5'd0, 1, $urandom % 16, 6);
    u_fe.wrong_script.push_back(make_op(CLS_LOAD, 5'd6, 5'd1, 5'd0, 2));
    for (int i = 0; i < 10; i++)
      u_fe.wrong_script.push_back(make_op(i % 5 == 4 ? CLS_MUL : CLS_ALU, 5'(7 + i % 4), 5'd6, 5'(i % 3)));
    u_fe.wrong_script.push_back(make_op(CLS_LOAD, 5'd12, 5'd6, 5'd0));
    u_fe.wrong_script.push_back(make_op(CLS_ALU, 5'd0, 5'd0, 5'd0, 400));
    for (int i = 0; i < 12; i++) begin
      add_op(CLS_ALU, 5'(13 + i % 4), 5'd0, 5'(i % 3));
      if (i % 3 == 0) add_op(CLS_LOAD, 5'(17 + i / 3), 5'd1, 5'd0, 0, 2, $urandom % 2);
      if (i % 3 == 1) add_op(CLS_ALU, 5'(21 + i / 3), 5'(17 + i / 3), 5'(13 + i % 4));
    end
    add_op(CLS_ALU, 5'd1, 5'd1, 5'd21);

    u_exe2.hold_resolve = 1;
    u_fe.stop = 0;
    wait_issue(branch, 200);
    load = uid_of(branch) + 1;
    start = cycle;
    while (!(ops.exists(load) && ops[load].live_issue > 0) && cycle < start + 100) tick();
    if (!(ops.exists(load) && ops[load].live_issue > 0) || ops[load].issue_cycle + delay <= cycle)
      fail("shadow: the wrong-path load did not issue after the branch");
    else begin
      trigger_branch = uid_of(branch);
      trigger_uid = -1;
      trigger_cycle = ops[load].issue_cycle + delay;
      while (trigger_branch >= 0 && cycle < start + 120) tick();

      // dependents queued in the mispredict cycle, and for a kill in T+3 some already issued
      queued = 0;
      issued = 0;
      for (int uid = load + 1; uid <= load + 10; uid++) begin
        if (!ops.exists(uid)) continue;
        if (ops[uid].issues > 0 && ops[uid].issue_cycle <= cycle) issued++;
        else if (ops[uid].disp + 3 <= cycle) queued++;
      end
      if (queued > 0 && (delay < 3 || issued > 0)) shadow_rounds[delay]++;
    end
    u_exe2.hold_resolve = 0;
    finish_script();
  endtask

  task automatic test_shadow_kill();
    quiet_models();
    u_fe.mode = "script";
    u_fe.slots_min = 4;
    for (int round = 0; round < 60; round++) shadow_round(1 + round % 3);
    drain();
    $display("MEASURE shadow_kill_rounds T+1 %0d T+2 %0d T+3 %0d", shadow_rounds[1], shadow_rounds[2],
             shadow_rounds[3]);
    for (int delay = 1; delay <= 3; delay++)
      if (shadow_rounds[delay] == 0)
        fail($sformatf("no round killed a load at T+%0d with dependents waiting in the queue", delay));
  endtask
