// Branch recovery, load replay, flush and split-build tests, selected by +TEST=

  // random nested branches, then scripted nests resolved in random order
  task automatic test_mispredict();
    u_fe.branch_pct = 30;
    u_fe.mispredict_pct = 15;
    u_fe.idle_pct = 5;
    u_fe.reg_hi = 12;
    u_exe2.resolve_max = 40;
    run(2500);
    u_exe2.resolve_max = 3;
    u_fe.mispredict_pct = 40;
    run(1500);
    drain();
    if (live_ckpt_max < 16) fail($sformatf("at most %0d checkpoints were live, never all 16", live_ckpt_max));

    quiet_models();
    u_fe.mode = "script";
    u_fe.slots_min = 2;
    for (int round = 0; round < 30; round++) begin
      int branches[$];
      int order[$];
      int depth, bad;
      depth = 2 + $urandom % 14;
      bad = $urandom % depth;
      for (int i = 0; i < depth; i++) begin
        add_op(CLS_ALU, rand_reg(1, 8), rand_reg(1, 8), rand_reg(0, 8), i == 0 ? 4 : 0);
        branches.push_back(add_branch(rand_reg(0, 8), i == bad));
        if ($urandom % 2) add_op(CLS_LOAD, rand_reg(1, 8), rand_reg(1, 8), 5'd0);
      end
      repeat (4) add_op(CLS_ALU, rand_reg(1, 8), rand_reg(1, 8), rand_reg(0, 8));
      u_exe2.hold_resolve = 1;
      for (int i = 0; i <= bad; i++) order.push_back(branches[i]);
      order.shuffle();
      u_fe.stop = 0;
      foreach (order[i]) begin
        wait_issue(order[i]);
        u_exe2.force_uid = uid_of(order[i]);
        tick();
      end
      u_exe2.hold_resolve = 0;
      finish_script();
    end
    drain();
    $display("MEASURE mispredict_rounds 30");
    if (mispredicts < 100) fail($sformatf("only %0d mispredicts took effect", mispredicts));
  endtask

  // a mispredict in the cycle a load cancels, with dependents on both sides of the branch
  task automatic test_mispredict_cancel();
    int rounds;
    quiet_models();
    u_fe.mode = "script";
    u_fe.slots_min = 4;
    rounds = 40;
    for (int round = 0; round < rounds; round++) begin
      int load, branch, offset;
      load = u_fe.prog.size();
      add_op(CLS_LOAD, 5'd6, 5'd1, 5'd0, 6, 2, 1);
      add_op(CLS_ALU, 5'd7, 5'd6, 5'd2);
      if (round % 2) add_op(CLS_ALU, 5'd12, 5'd7, 5'd6);
      branch = add_branch(5'd0, 1);
      u_fe.wrong_script.push_back(make_op(CLS_ALU, 5'd8, 5'd6, 5'd0));
      u_fe.wrong_script.push_back(make_op(CLS_MUL, 5'd9, 5'd6, 5'd8));
      u_fe.wrong_script.push_back(make_op(CLS_ALU, 5'd10, 5'd8, 5'd0));
      add_op(CLS_ALU, 5'd11, 5'd7, 5'd6);
      add_op(CLS_ALU, 5'd1, 5'd1, 5'd11);
      u_exe2.hold_resolve = 1;
      u_fe.stop = 0;
      wait_issue(load);
      // the cancel comes three cycles after the load was on its port
      trigger_branch = uid_of(branch);
      trigger_cycle = ops[uid_of(load)].issue_cycle + 3;
      offset = cycle;
      while (trigger_branch >= 0 && cycle < offset + 10) tick();
      u_exe2.hold_resolve = 0;
      finish_script();
    end
    drain();
    $display("MEASURE mispredict_with_cancel %0d", mispredict_with_cancel);
    if (mispredict_with_cancel != rounds)
      fail($sformatf("%0d of %0d mispredicts met a cancel", mispredict_with_cancel, rounds));
  endtask

  // flush while the free list is nearly empty, then dispatch as soon as ready rises
  task automatic test_flush_low_free();
    u_fe.idle_pct = 0;
    u_fe.slots_min = 4;
    u_fe.branch_pct = 5;
    u_fe.reg_hi = 20;
    for (int round = 0; round < 10; round++) begin
      int target, start, held;
      bit starved;
      run(100 + $urandom % 100);
      target = round % 6;
      u_cmt.stop = 1;
      start = cycle;
      held = 0;
      // a bundle may need more tags than are left, so a long tag stall also counts as empty
      while (free_tags() > target && held < 6 && cycle < start + 400) begin
        tick();
        held = rq_evt_stall_tags ? held + 1 : 0;
      end
      if (free_tags() > 5) fail($sformatf("free list never fell below 6 tags, %0d left", free_tags()));
      $display("NOTE flush with %0d free tags", free_tags());
      flush_req = 1;
      tick();
      starved = rq_evt_stall_tags;
      u_cmt.stop = 0;
      tick();
      corner_low_free_note(starved);
      repeat (2) tick();
      if (u_fe.last_transfer != last_flush + 3)
        fail($sformatf("first dispatch after the flush in cycle %0d, expected %0d", u_fe.last_transfer, last_flush + 3));
    end
    run(300);
    drain();
    corner_low_free_report();
  endtask

  // flush once dispatch has sat idle long enough for the tag buffer to fill
  task automatic test_flush_full_buffer();
    u_fe.reg_hi = 16;
    for (int round = 0; round < 24; round++) begin
      u_fe.idle_pct = 0;
      u_fe.slots_min = 4;
      run(20 + $urandom % 150);
      u_fe.stop = 1;
      repeat (round % 3 == 0 ? 1 : 4 + $urandom % 16) tick();
      flush_req = 1;
      tick();
      u_fe.stop = 0;
      repeat (3) tick();
      if (u_fe.last_transfer != last_flush + 3)
        fail($sformatf("first dispatch after the flush in cycle %0d, expected %0d", u_fe.last_transfer, last_flush + 3));
      run(60);
    end
    u_fe.idle_pct = 10;
    run(500);
    drain();
  endtask

  // one checkpoint tag mispredicts, is reused at once and mispredicts again
  task automatic test_ckpt_reuse();
    quiet_models();
    u_fe.mode = "script";
    u_fe.slots_min = 2;
    u_exe2.resolve_max = 6;
    for (int round = 0; round < 40; round++) begin
      int t;
      t = $urandom % 16;
      add_op(CLS_ALU, rand_reg(1, 8), rand_reg(1, 8), rand_reg(0, 8), round == 0 ? 0 : $urandom % 3);
      void'(add_branch(rand_reg(0, 8), 1, t));
      repeat ($urandom % 4) add_op(CLS_ALU, rand_reg(1, 8), rand_reg(1, 8), rand_reg(0, 8));
      void'(add_branch(rand_reg(0, 8), 1, t));
      repeat (1 + $urandom % 4) add_op(CLS_ALU, rand_reg(1, 8), rand_reg(1, 8), rand_reg(0, 8));
      void'(add_branch(rand_reg(0, 8), $urandom % 2, t));
      add_op(CLS_LOAD, rand_reg(1, 8), rand_reg(1, 8), 5'd0);
    end
    finish_script();
    drain();
    if (mispredicts < 80) fail($sformatf("only %0d mispredicts took effect", mispredicts));
  endtask

  // a correct resolve of t while younger ops and a branch carrying t are in RN1, RN2 or DS,
  // then t reused by a branch that mispredicts while those ops still wait
  task automatic test_resolve_reuse();
    quiet_models();
    u_fe.mode = "script";
    u_fe.slots_min = 4;
    u_chk.watchdog_limit = 800;
    for (int round = 0; round < 24; round++) begin
      int t, u, gap, first, resolved;
      t = $urandom % 16;
      u = (t + 1 + $urandom % 15) % 16;
      gap = 6 + $urandom % 3;
      resolved = add_branch(5'd0, 0, t, 4);
      first = u_fe.prog.size();
      add_op(CLS_DIV, 5'd10, 5'd1, 5'd2, gap, 30 + $urandom % 20);
      add_op(CLS_ALU, 5'd11, 5'd10, 5'd0);
      add_op(CLS_ALU, 5'd12, 5'd10, 5'd3);
      void'(add_branch(5'd10, 0, u));
      add_op(CLS_ALU, 5'd13, 5'd10, 5'd11);
      add_op(CLS_MUL, 5'd14, 5'd13, 5'd0);
      add_op(CLS_ALU, 5'd15, 5'd0, 5'd0);
      void'(add_branch(5'd0, 1, t));
      add_op(CLS_ALU, 5'd16, 5'd15, 5'd14);
      add_op(CLS_ALU, 5'd1, 5'd1, 5'd16);
      u_exe2.hold_resolve = 1;
      u_fe.stop = 0;
      wait_dispatch(resolved);
      trigger_branch = uid_of(resolved);
      trigger_cycle = ops[uid_of(resolved)].disp + gap + 1 + round % 4;
      while (trigger_branch >= 0) tick();
      if (uid_of(first) < 0 || ops[uid_of(first)].disp != ops[uid_of(resolved)].disp + gap + 1)
        $display("NOTE round %0d: the ops after the branch moved late", round);
      u_exe2.hold_resolve = 0;
      finish_script();
    end
    drain();
  endtask

  // load misses whose dependents are a branch, a divide, a multiply and a load
  task automatic test_ldmiss_deps();
    quiet_models();
    u_fe.mode = "script";
    u_fe.slots_min = 4;
    for (int round = 0; round < 50; round++) begin
      prog_op_t deps[$];
      prog_op_t branch;
      add_op(CLS_LOAD, 5'd6, 5'd1, 5'd0, $urandom % 6, 2, ($urandom % 100) < 80);
      branch = make_branch(5'd6, ($urandom % 100) < 20);
      deps.push_back(branch);
      deps.push_back(make_op(CLS_DIV, 5'd7, 5'd6, 5'd2, 0, 2 + $urandom % 10));
      deps.push_back(make_op(CLS_MUL, 5'd8, 5'd6, 5'd3));
      deps.push_back(make_op(CLS_LOAD, 5'd9, 5'd6, 5'd0, 0, 2, ($urandom % 100) < 30));
      deps.shuffle();
      foreach (deps[i]) u_fe.append(deps[i]);
      add_op(CLS_ALU, 5'd10, 5'd9, 5'd8);
      add_op(CLS_ALU, 5'd1, 5'd7, 5'd10);
    end
    finish_script();
    drain();
    $display("MEASURE port_kills %0d", u_ref.port_kills);
    if (cancels == 0 || u_ref.port_kills == 0) fail("no load miss killed a dependent on its port");
  endtask

  // back-to-back loads, dependents granted in the confirm cycle, hits and misses at random
  task automatic test_replay_b2b();
    quiet_models();
    u_fe.mode = "script";
    u_fe.slots_min = 4;
    u_chk.watchdog_limit = 400;
    for (int i = 0; i < 1200; i++) begin
      bit [4:0] dest;
      dest = rand_reg(1, 6);
      add_op(CLS_LOAD, dest, rand_reg(1, 6), 5'd0, 0, 2, ($urandom % 100) < 35);
      case ($urandom % 4)
        0: add_op(CLS_ALU, rand_reg(1, 6), dest, rand_reg(0, 6));
        1: add_op(CLS_LOAD, rand_reg(1, 6), dest, 5'd0, 0, 2, ($urandom % 100) < 35);
        2: begin
          add_op(CLS_ALU, rand_reg(1, 6), dest, 5'd0);
          add_op(CLS_MUL, rand_reg(1, 6), dest, rand_reg(1, 6));
        end
        default: ;
      endcase
    end
    finish_script();
    drain();
    $display("MEASURE port_kills %0d", u_ref.port_kills);
  endtask

  // Branch A unresolved; bundle {B, younger writer} killed by A's mispredict in RN2 (even
  // rounds) or while held in DS by a full queue (odd rounds), then B's tag reused by a
  // branch that mispredicts.
  task automatic test_ckpt_rn2_kill();
    int reached[2];
    quiet_models();
    u_fe.mode = "script";
    u_fe.slots_min = 4;
    reached = '{0, 0};
    for (int round = 0; round < 16; round++) begin
      int variant, a, tb, b_uid, start;
      bit hit;
      prog_op_t b;
      variant = round % 2;
      tb = $urandom % 16;
      add_op(CLS_ALU, 5'd3, 5'd3, 5'd0, 6);
      a = add_branch(5'd0, 1, (tb + 1 + $urandom % 15) % 16);
      b = make_branch(5'd0, 0, tb, 6);
      if (variant) begin
        for (int f = 0; f < 64; f++) u_fe.wrong_script.push_back(make_op(CLS_ALU, 5'd0, 5'd0, 5'd0, f == 0 ? 6 : 0));
        b.delay = 0;
      end
      u_fe.wrong_script.push_back(b);
      u_fe.wrong_script.push_back(make_op(CLS_ALU, 5'd5, 5'd0, 5'd0));
      u_fe.wrong_script.push_back(make_op(CLS_ALU, 5'd6, 5'd5, 5'd0));
      u_fe.wrong_script.push_back(make_op(CLS_ALU, 5'd7, 5'd0, 5'd0));
      // correct path: take the returned tags, then reuse B's tag
      for (int k = 0; k < 6; k++) add_op(CLS_ALU, rand_reg(4, 9), rand_reg(1, 9), 5'd0);
      void'(add_branch(5'd4, 1, tb));
      for (int k = 0; k < 4; k++) add_op(CLS_ALU, rand_reg(4, 9), rand_reg(1, 9), 5'd0);
      void'(add_branch(5'd5, 0, tb));
      add_op(CLS_ALU, 5'd1, 5'd1, 5'd4);
      u_exe2.hold_resolve = 1;
      u_fe.stop = 0;
      wait_issue(a);
      if (variant) set_stall_all(100);
      start = cycle;
      b_uid = -1;
      hit = 0;
      while (!hit && cycle < start + 200) begin
        tick();
        foreach (transfer_uids[i])
          if (ops[transfer_uids[i]].wrong && ops[transfer_uids[i]].p.cls == CLS_BRANCH && ops[transfer_uids[i]].ckpt == tb)
            b_uid = transfer_uids[i];
        if (b_uid < 0) continue;
        if (!variant && ops[b_uid].disp == cycle) begin
          trigger_branch = uid_of(a);
          trigger_cycle = cycle + 1;
          hit = 1;
        end
        if (variant && ops[b_uid].reported && rq_evt_stall_region != 0) begin
          u_exe2.force_uid = uid_of(a);
          hit = 1;
        end
      end
      if (hit) begin
        tick();
        if (!ops[uid_of(a)].resolved) fail($sformatf("round %0d: branch A did not resolve when asked", round));
        else reached[variant]++;
      end else begin
        fail($sformatf("round %0d: branch B never reached %s", round, variant ? "DS with a full queue" : "RN2"));
        $display("NOTE B op %0d reported %0d, A op %0d resolved %0d, checkpoints %b, script %0d, held %0d",
                 b_uid, b_uid >= 0 ? ops[b_uid].reported : 0, uid_of(a), ops[uid_of(a)].resolved,
                 u_fe.ckpt_live, u_fe.wrong_script.size(), u_fe.held.size());
      end
      trigger_branch = -1;
      u_exe2.force_uid = -1;
      set_stall_all(0);
      u_exe2.hold_resolve = 0;
      finish_script();
    end
    drain();
    $display("MEASURE rn2_kills %0d ds_kills %0d", reached[0], reached[1]);
  endtask

  // divide and another op on their ports in the cycle their branch resolves correctly,
  // then the tag reused at once by a branch that mispredicts
  task automatic test_resolve_on_port();
    int divides[$];
    quiet_models();
    u_fe.mode = "script";
    u_fe.slots_min = 4;
    for (int round = 0; round < 30; round++) begin
      int t, branch, divide;
      t = $urandom % 16;
      add_op(CLS_MUL, 5'd9, 5'd1, 5'd2, 6);
      branch = add_branch(5'd0, 0, t);
      divide = u_fe.prog.size();
      add_op(CLS_DIV, 5'd10, 5'd9, 5'd3, 0, 12 + $urandom % 20);
      add_op(CLS_ALU, 5'd11, 5'd9, 5'd4);
      void'(add_branch(5'd0, 1, t));
      add_op(CLS_ALU, 5'd12, 5'd10, 5'd11);
      add_op(CLS_ALU, 5'd1, 5'd1, 5'd12);
      divides.push_back(divide);
      u_exe2.hold_resolve = 1;
      u_fe.stop = 0;
      wait_dispatch(divide);
      trigger_branch = uid_of(branch);
      trigger_uid = uid_of(divide);
      while (trigger_branch >= 0) tick();
      if (ops[uid_of(divide)].issue_cycle != cycle || ops[uid_of(branch)].resolved != 1)
        fail($sformatf("round %0d: branch did not resolve while the divide was on its port", round));
      u_exe2.hold_resolve = 0;
      finish_script();
    end
    drain();
    foreach (divides[i])
      if (!ops[uid_of(divides[i])].committed) fail($sformatf("divide, program op %0d, never committed", divides[i]));
  endtask

  // reset and flush while checkpoints and load-shadowed ops are live
  task automatic test_reset_spec();
    u_fe.branch_pct = 20;
    u_fe.miss_pct = 30;
    u_fe.reg_hi = 6;
    u_fe.idle_pct = 0;
    for (int k = 0; k < 8; k++) begin
      int start;
      u_fe.slots_min = 1 + $urandom % 4;
      run(100 + $urandom % 100);
      start = cycle;
      while (!(u_ref.live_ckpts() >= 2 && spec_on_port()) && cycle < start + 2000) tick();
      if (cycle >= start + 2000) fail("no cycle with live checkpoints and a speculative issue");
      u_fe.slots_min = 4;
      if (k % 2) begin
        transfers_at.delete();
        do_reset(1 + $urandom % 4);
        repeat (3) tick();
        if (!transfers_at.exists(2)) fail("no dispatch in cycle 2 after reset");
      end else begin
        flush_req = 1;
        tick();
        repeat (3) tick();
        if (u_fe.last_transfer != last_flush + 3)
          fail($sformatf("first dispatch after the flush in cycle %0d, expected %0d", u_fe.last_transfer, last_flush + 3));
      end
    end
    run(300);
    drain();
  endtask

  // Tags 1 to 63 stay live (commit held), so a divide gets tag 64 and a burst of its
  // readers can only use the widest region. Narrow ops follow the burst.
  task automatic test_wide_burst();
    longint base[3];
    longint during[3];
    int narrow;
    quiet_models();
    u_fe.mode = "script";
    u_fe.slots_min = 4;
    u_cmt.stop = 1;
    for (int i = 0; i < 63; i++) add_op(CLS_ALU, 5'(1 + i % 8), 5'd0, 5'd0);
    add_op(CLS_DIV, 5'd20, 5'd1, 5'd2, 0, 150);
    for (int i = 0; i < 80; i++) add_op(CLS_ALU, 5'd0, 5'd20, i % 3 == 0 ? 5'd9 : 5'd0);
    narrow = u_fe.prog.size();
    for (int i = 0; i < 16; i++) add_op(CLS_ALU, 5'(21 + i % 8), 5'd0, 5'd0);
    base = stall_region;
    u_fe.stop = 0;
    wait_issue(63, 1000);
    if (uid_of(63) >= 0 && ops[uid_of(63)].new_tag < 64)
      fail($sformatf("burst source got tag %0d, below 64", ops[uid_of(63)].new_tag));
    corner_wait_wide(narrow + 15, 1000);
    for (int r = 0; r < 3; r++) during[r] = stall_region[r] - base[r];
    $display("MEASURE wide_burst_stall_r5 %0d", during[0]);
    $display("MEASURE wide_burst_stall_r6 %0d", during[1]);
    $display("MEASURE wide_burst_stall_r7 %0d", during[2]);
    if (during[2] == 0) fail("the burst never stalled on the widest region");
    if (during[0] != 0 || during[1] != 0) fail("the burst stalled on a narrow region");
    corner_wide_report();
    u_cmt.stop = 0;
    finish_script();
    drain();
  endtask

  // sources that read never-written registers, so wide ready tags sit in narrow regions
  task automatic test_split_wide_ready(int cycles);
    u_fe.reg_lo = 1;
    u_fe.reg_hi = 6;
    u_fe.src_hi = 31;
    u_fe.branch_pct = 10;
    u_fe.miss_pct = 20;
    u_fe.idle_pct = 5;
    run(cycles, 1500);
    drain();
  endtask

