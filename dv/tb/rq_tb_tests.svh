// Test sequences, selected by +TEST=

  task automatic run(int cycles, int flush_every = 0);
    u_fe.stop = 0;
    repeat (cycles) begin
      if (flush_every > 0 && ($urandom % flush_every) == 0) flush_req = 1;
      tick();
    end
  endtask

  // stop the front end and let every op commit
  task automatic drain();
    u_fe.stop = 1;
    u_cmt.stop = 0;
    u_cmt.skip_pct = 0;
    while (ops_in_flight() || u_fe.held.size() != 0) tick();
    repeat (4) tick();
  endtask

  function automatic prog_op_t make_op(bit [2:0] cls, bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2,
                                       int delay = 0, int div_latency = 2, bit miss = 0);
    prog_op_t op;
    op = '{default: 0};
    op.trace = -1;
    op.cls = cls;
    op.rd = rd;
    op.rs1 = rs1;
    op.rs2 = rs2;
    op.delay = delay;
    op.div_latency = div_latency;
    op.miss = miss;
    return op;
  endfunction

  task automatic add_op(bit [2:0] cls, bit [4:0] rd, bit [4:0] rs1, bit [4:0] rs2, int delay = 0,
                        int div_latency = 2, bit miss = 0);
    u_fe.append(make_op(cls, rd, rs1, rs2, delay, div_latency, miss));
  endtask

  // a branch with its checkpoint tag chosen by the test (tag -1 leaves it to the front end)
  function automatic prog_op_t make_branch(bit [4:0] rs1, bit mispredict, int tag = -1, int delay = 0);
    prog_op_t op;
    op = make_op(CLS_BRANCH, 5'd0, rs1, 5'd0, delay);
    op.mispredict = mispredict;
    op.ckpt_fixed = tag >= 0;
    op.ckpt_tag = 4'(tag);
    return op;
  endfunction

  // returns the program index of the branch
  function automatic int add_branch(bit [4:0] rs1, bit mispredict, int tag = -1, int delay = 0);
    u_fe.append(make_branch(rs1, mispredict, tag, delay));
    return u_fe.prog.size() - 1;
  endfunction

  function automatic int last_index();
    return u_fe.prog.size() - 1;
  endfunction

  function automatic int uid_of(int index);
    return uid_of_prog.exists(index) ? uid_of_prog[index] : -1;
  endfunction

  task automatic wait_dispatch(int index, int limit = 2000);
    int start;
    start = cycle;
    while (uid_of(index) < 0) begin
      if (cycle - start > limit) begin
        fail($sformatf("program op %0d not dispatched after %0d cycles", index, limit));
        return;
      end
      tick();
    end
  endtask

  // until the op has been on its port, in an earlier cycle, and not killed there
  task automatic wait_issue(int index, int limit = 2000);
    int start;
    int uid;
    start = cycle;
    wait_dispatch(index, limit);
    uid = uid_of(index);
    while (uid >= 0 && !(ops[uid].live_issue > 0 && ops[uid].issue_cycle < cycle)) begin
      if (cycle - start > limit) begin
        fail($sformatf("program op %0d not issued after %0d cycles", index, limit));
        return;
      end
      tick();
    end
  endtask

  // run until the front end has sent the whole script and every op has committed
  task automatic finish_script(int limit = 20000);
    int start;
    start = cycle;
    u_fe.stop = 0;
    while (last_commit_prog + 1 < u_fe.prog.size()) begin
      if (cycle - start > limit) begin
        fail($sformatf("script stuck at program op %0d of %0d", last_commit_prog + 1, u_fe.prog.size()));
        return;
      end
      tick();
    end
  endtask

  task automatic set_stall_all(int pct);
    u_exe0.stall_pct = pct;
    u_exe1.stall_pct = pct;
    u_exe2.stall_pct = pct;
    u_exe3.stall_pct = pct;
    u_exe4.stall_pct = pct;
    u_exe5.stall_pct = pct;
  endtask

  function automatic int free_tags();
`ifdef RQ_GATE_LEVEL
    $fatal(1, "free_tags reads the free list, which a netlist does not name");
    return 0;
`else
    return $countones(dut.u_fl.rq_fl_pool_vec);
`endif
  endfunction

  function automatic bit spec_on_port();
    for (int p = 0; p < 6; p++)
      if (u_ref.on_port[p] >= 0 && ops[u_ref.on_port[p]].spec.size() != 0) return 1;
    return 0;
  endfunction

  function automatic bit [4:0] rand_reg(int lo, int hi);
    return 5'(lo + int'($urandom % (hi - lo + 1)));
  endfunction

  function automatic int prog_issue(int index);
    return issue_of_prog.exists(index) ? issue_of_prog[index] : -1;
  endfunction

  function automatic int prog_disp(int index);
    foreach (ops[uid]) if (!ops[uid].wrong && !ops[uid].killed && ops[uid].p.prog == index) return ops[uid].disp;
    return -1;
  endfunction

  task automatic quiet_models();
    u_fe.mispredict_pct = 0;
    u_fe.miss_pct = 0;
    u_fe.idle_pct = 0;
  endtask

  task automatic test_chain();
    int bubbles;
    quiet_models();
    u_fe.mode = "chain";
    u_fe.slots_min = 4;
    u_fe.prog_limit = 400;
    run(600);
    drain();
    bubbles = 0;
    for (int i = 1; i < 400; i++)
      if (prog_issue(i) != prog_issue(i - 1) + 1) begin
        bubbles++;
        if (bubbles < 5) fail($sformatf("chain op %0d issued at %0d, previous at %0d", i, prog_issue(i), prog_issue(i - 1)));
      end
    $display("MEASURE chain_bubbles %0d", bubbles);
    $display("MEASURE chain_issue_per_cycle %0.3f", 399.0 / (prog_issue(399) - prog_issue(0)));
  endtask

  task automatic test_loadhit();
    int gaps[$];
    quiet_models();
    u_fe.mode = "script";
    for (int i = 0; i < 50; i++) begin
      add_op(CLS_LOAD, 5'd6, 5'd1, 5'd0, 12);
      add_op(CLS_ALU, 5'd7, 5'd6, 5'd2, 0);
      if (i % 2) add_op(CLS_ALU, 5'd8, 5'd7, 5'd6, 0);
    end
    run(1200);
    drain();
    for (int i = 0; i < u_fe.prog.size(); i++) begin
      if (u_fe.prog[i].cls != CLS_LOAD) continue;
      if (prog_issue(i + 1) - prog_issue(i) != 3)
        fail($sformatf("load at %0d, its dependent at %0d", prog_issue(i), prog_issue(i + 1)));
      gaps.push_back(prog_issue(i + 1) - prog_issue(i));
    end
    $display("MEASURE loadhit_pairs %0d", gaps.size());
  endtask

  task automatic test_mix();
    real renamed, issued;
    quiet_models();
    u_fe.mode = "mix";
    u_fe.slots_min = 4;
    run(500);
    measuring = 1;
    run(20000);
    measuring = 0;
    renamed = real'(window_renamed) / 20000.0;
    issued = real'(window_issued) / 20000.0;
    $display("MEASURE mix_renamed_per_cycle %0.3f", renamed);
    $display("MEASURE mix_issued_per_cycle %0.3f", issued);
    if (renamed < 3.8) fail($sformatf("renamed %0.3f ops a cycle, below 3.8", renamed));
    if (issued < 3.8) fail($sformatf("issued %0.3f ops a cycle, below 3.8", issued));
    drain();
  endtask

  task automatic test_random_like(int cycles, int flush_every);
    run(cycles, flush_every);
    drain();
  endtask

  // producer and consumer a few cycles apart, with nothing else in the block
  task automatic test_bcast_dispatch();
    int index;
    int expected;
    int checked;
    quiet_models();
    u_fe.mode = "script";

    // A missing load refills in the cycle after its cancel, so its broadcast cycle is fixed.
    u_load.refill_min = 1;
    u_load.refill_max = 1;
    for (int gap = 0; gap <= 6; gap++) begin
      for (int c = 0; c < 5; c++) begin
        bit [2:0] cls;
        cls = c == 0 ? CLS_ALU : c == 1 ? CLS_MUL : c == 2 || c == 4 ? CLS_LOAD : CLS_DIV;
        add_op(cls, 5'd20, 5'd1, 5'd0, 14, 2, c == 4);
        add_op(CLS_ALU, 5'd21, 5'd20, 5'd0, gap);
      end
    end

    // consumer held in DS behind a full queue while its producer wakes
    for (int k = 0; k < 4; k++) begin
      add_op(CLS_DIV, 5'd10, 5'd1, 5'd2, 40, 150);
      add_op(CLS_DIV, 5'd11, 5'd1, 5'd2, 0, 8 + 3 * k);
      add_op(CLS_ALU, 5'd20, 5'd11, 5'd0, 0);
      for (int f = 0; f < 64; f++) add_op(CLS_ALU, 5'(12 + f % 6), 5'd10, 5'd0, 0);
      add_op(CLS_ALU, 5'd21, 5'd20, 5'd0, 0);
      add_op(CLS_ALU, 5'd22, 5'd21, 5'd0, 0);
    end
    index = 0;
    run(100);
    while (u_fe.next_prog < u_fe.prog.size()) tick();
    drain();

    checked = 0;
    for (int i = 0; i + 1 < u_fe.prog.size(); i++) begin
      int producer_issue, effective;
      bit external;
      if (!(u_fe.prog[i].rd == 20 && u_fe.prog[i + 1].rs1 == 20)) continue;
      producer_issue = prog_issue(i);
      effective = u_fe.prog[i].cls == CLS_ALU ? producer_issue : producer_issue + 2;
      external = u_fe.prog[i].cls == CLS_DIV || u_fe.prog[i].miss;
      if (external) effective = ops[uid_of(i)].effective;
      corner_bcast_note(effective, prog_disp(i + 1), external);
      expected = prog_disp(i + 1) + 4;
      if (effective + 1 > expected) expected = effective + 1;
      if (prog_issue(i + 1) != expected)
        fail($sformatf("consumer of program op %0d issued at %0d, expected %0d (dispatch %0d, producer %0d)", i, prog_issue(i + 1), expected, prog_disp(i + 1), producer_issue));
      checked++;
    end
    for (int i = 0; i < u_fe.prog.size(); i++) begin
      if (!(u_fe.prog[i].rd == 21 && u_fe.prog[i].rs1 == 20 && i > 70)) continue;
      if (prog_issue(i) > prog_issue(i - 2)) begin
        if (prog_issue(i) > prog_issue(i - 3) + 6)
          $display("NOTE consumer held in DS issued at %0d, its producer at %0d", prog_issue(i), prog_issue(i - 1));
      end
    end
    $display("MEASURE bcast_pairs_checked %0d", checked);
    corner_bcast_report();
  endtask

  task automatic test_stall();
    u_fe.branch_pct = 12;
    u_fe.idle_pct = 0;
    u_fe.slots_min = 3;
    for (int phase = 0; phase < 6; phase++) begin
      // queue full behind long divides
      u_fe.reg_lo = 1;
      u_fe.reg_hi = 4;
      run(400);
      // no tags: commit held back
      u_cmt.stop = 1;
      run(150);
      u_cmt.stop = 0;
      run(100);
      // recovery after a flush
      flush_req = 1;
      run(50);
    end
    drain();
    $display("MEASURE stall_tags_cycles %0d", stall_tags);
    $display("MEASURE stall_recover_cycles %0d", stall_recover);
    if (stall_tags == 0) fail("no cycle stalled for lack of tags");
    if (stall_recover == 0) fail("no cycle stalled for recovery");
    if (stall_region[0] + stall_region[1] + stall_region[2] == 0) fail("no cycle stalled for a full queue");
  endtask

  task automatic test_reset_mid();
    for (int k = 0; k < 5; k++) begin
      u_fe.idle_pct = 10;
      run(300 + $urandom % 200);
      u_fe.idle_pct = 0;
      u_fe.slots_min = 4;
      transfers_at.delete();
      do_reset(1 + $urandom % 5);
      repeat (3) tick();
      if (!transfers_at.exists(2)) fail("no dispatch in cycle 2 after reset");
      if (transfers_at.exists(0) || transfers_at.exists(1)) fail("dispatch before cycle 2 after reset");
      repeat (6) tick();
      if (u_ref.first_next < 5) fail($sformatf("only %0d tags checked after reset", u_ref.first_next - 1));
      u_fe.slots_min = 1;
    end
    run(300);
    drain();
  endtask

  task automatic test_spike_prog();
    string path;
    int count;
    int start;
    if (!$value$plusargs("TRACE=%s", path)) $fatal(1, "spike_prog needs +TRACE=<file>");
    count = rv_read_trace(path, trace, init_values);
    if (count <= 0) $fatal(1, "cannot read trace %s", path);
    spike_mode = 1;
    for (int i = 0; i < count; i++) begin
      prog_op_t op;
      op = '{default: 0};
      op.trace = i;
      rv_decode(trace[i].insn, op.cls, op.rs1, op.rs2, op.rd);
      op.value = trace[i].rd_val;
      op.mispredict = op.cls == CLS_BRANCH && ($urandom % 100) < 10;
      op.miss = op.cls == CLS_LOAD && ($urandom % 100) < 10;
      op.div_latency = 2 + $urandom % 20;
      u_fe.append(op);
    end
    u_fe.idle_pct = 0;
    u_fe.slots_min = 4;
    init_regfile();
    do_reset(3);
    u_fe.stop = 0;
    start = cycle;
    while (last_commit_prog + 1 < count) tick();
    $display("MEASURE spike_cycles_%s %0d", prog_name, cycle - start);
    $display("MEASURE spike_ops_%s %0d", prog_name, count);
    drain();
  endtask

  initial begin
    int seed;
    drive_idle();
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("PROG=%s", prog_name)) prog_name = "none";
    seed = $urandom;
    init_values[0] = 0;
    for (int r = 1; r < 32; r++) init_values[r] = {$urandom, $urandom};
    init_regfile();
    u_fe.init_values();
    u_fe.stop = 1;
    do_reset(4);
    case (test_name)
      "chain": test_chain();
      "loadhit": test_loadhit();
      "mix": test_mix();
      "raw_waw": begin
        u_fe.reg_lo = 1;
        u_fe.reg_hi = 3;
        u_fe.idle_pct = 0;
        u_fe.branch_pct = 5;
        test_random_like(3000, 0);
      end
      "same_rd": test_same_rd();
      "bcast_dispatch": test_bcast_dispatch();
      "stall": test_stall();
      "backpressure": begin
        u_exe0.stall_pct = 50;
        u_exe1.stall_pct = 30;
        u_exe2.stall_pct = 50;
        u_exe3.stall_pct = 40;
        u_exe4.stall_pct = 50;
        u_exe5.stall_pct = 60;
        test_random_like(5000, 0);
      end
      "reset_mid": test_reset_mid();
      "random": begin
        u_fe.reg_hi = 6 + $urandom % 20;
        u_fe.branch_pct = 8 + $urandom % 10;
        u_fe.miss_pct = 20;
        u_cmt.skip_pct = 20;
        u_exe0.stall_pct = 10;
        u_exe3.stall_pct = 20;
        u_exe4.stall_pct = 20;
        test_random_like(8000, 2000);
      end
      "flush_basic": test_random_like(5000, 250);
      "spike_prog": test_spike_prog();
      "mispredict": test_mispredict();
      "mispredict_cancel": test_mispredict_cancel();
      "flush_low_free": test_flush_low_free();
      "flush_full_buffer": test_flush_full_buffer();
      "ckpt_reuse": test_ckpt_reuse();
      "resolve_reuse": test_resolve_reuse();
      "ldmiss_deps": test_ldmiss_deps();
      "replay_b2b": test_replay_b2b();
      "ckpt_rn2_kill": test_ckpt_rn2_kill();
      "resolve_on_port": test_resolve_on_port();
      "reset_spec": test_reset_spec();
      "wide_burst": test_wide_burst();
      "split_wide_ready": test_split_wide_ready(6000);
      "mispredict_granted": test_mispredict_granted();
      "reset_noise": test_reset_noise();
      "stray_cancel": test_stray_cancel();
      "stray_resolve": test_stray_resolve();
      "shadow_kill": test_shadow_kill();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    $display("MEASURE stall_region_r5 %0d", stall_region[0]);
    $display("MEASURE stall_region_r6 %0d", stall_region[1]);
    $display("MEASURE stall_region_r7 %0d", stall_region[2]);
    $display("MEASURE tag_checks %0d", u_chk.tag_checks);
    $display("MEASURE mispredicts %0d with a bundle transferring %0d", mispredicts, u_fe.kept_bundles);
    $display("MEASURE cancels %0d", cancels);
    $display("MEASURE live_ckpt_max %0d", live_ckpt_max);
    $display("MEASURE spec_issues %0d confirmed %0d replayed %0d killed %0d", u_ref.spec_issues,
             u_ref.spec_confirmed, u_ref.spec_replayed, u_ref.spec_killed);
    if (u_ref.spec_issues != u_ref.spec_confirmed + u_ref.spec_replayed + u_ref.spec_killed)
      fail("a speculative issue was neither confirmed, replayed nor killed");
    $display("MEASURE committed %0d", u_ref.committed);
    $display("MEASURE order_checks %0d with a choice %0d", order_checks, order_choices);
    $display("MEASURE recover_event_checks %0d", recover_checks);
    $display("MEASURE issue_bound_checks %0d worst wait %0d", bound_checks, bound_worst);
    errors += u_ref.errors + u_chk.errors + tb_errors;
    if (errors != 0) $fatal(1, "TEST %s FAIL with %0d errors", test_name, errors);
    $display("TEST %s PASS", test_name);
    $finish;
  end
