// Test sequences, selected by +TEST=

  // How to write a test. The models run every cycle on their own, so a test
  // only sets knobs, queues ops and waits. u_core.push_load(addr, size,
  // signed, tag), push_store(addr, size, data), push_fence(bits) and
  // push_branch(mispredict) append to the program and return its index (tag
  // -1 takes a free tag, 0 writes no register). u_core.prog[i].delay fixes
  // the cycles from allocation to issue, and prog[i].held keeps an op back
  // until release_op(i). u_cache.script(answer, refill_delay) fixes the next
  // cache answers. start() lets the core fetch, wait_cycles(n) waits,
  // wait_commit(i, limit) waits for program op i, and wait_done(limit) until
  // every op has committed and every committed store is written. do_reset(n)
  // holds the unit in reset for n cycles, and the core drops every op with it.

  bit finished;
  string prog_name;

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic do_reset(int cycles);
    reset_left = cycles;
    wait (since_reset == -1);
    wait (since_reset == 0);
  endtask

  task automatic start();
    u_core.stop = 0;
  endtask

  function automatic void release_op(int index);
    u_core.release_op(index);
  endfunction

  task automatic wait_commit(int index, int limit = 5000);
    int first;
    first = cycle;
    while (u_core.committed_prog < index) begin
      if (cycle - first > limit) begin
        fail($sformatf("program op %0d not committed after %0d cycles", index, limit));
        u_core.show_head();
        return;
      end
      wait_cycles(1);
    end
  endtask

  task automatic wait_done(int limit);
    int first;
    first = cycle;
    while (!u_core.done() || u_remote.busy()) begin
      if (cycle - first > limit) begin
        fail($sformatf("ops still in flight after %0d cycles", limit));
        u_core.show_head();
        return;
      end
      if (finishing) return;
      wait_cycles(1);
    end
    // The reference model takes the last commit at this edge, so two more
    // cycles let it check that commit before the test ends.
    wait_cycles(2);
  endtask

  // no faults, kills, flushes, mispredicts, fences or invalidates
  function automatic void quiet();
    u_core.misalign_pct = 0;
    u_core.fault_pct = 0;
    u_core.ld_kill_pct = 0;
    u_core.st_kill_pct = 0;
    u_core.flush_rate = 0;
    u_core.mispredict_pct = 0;
    u_core.zombie_pct = 0;
    u_core.fence_pct = 0;
    u_cache.evict_pct = 0;
    u_cache.stray_refill_pct = 0;
    u_remote.write_pct = 0;
  endfunction

  function automatic void all_hits();
    u_cache.hit_pct = 100;
    u_cache.nack_pct = 0;
  endfunction

  // every load hits, so each value is on the writeback port in A+3
  task automatic test_hit();
    quiet();
    all_hits();
    u_core.load_pct = 90;
    u_core.store_pct = 0;
    u_core.branch_pct = 10;
    u_core.tag_zero_pct = 0;
    u_core.generate_ops = 1;
    u_core.gen_limit = 3000;
    start();
    wait_done(60000);
    if (u_core.hit_lat_count == 0) fail("no load reached the writeback port");
    else if (u_core.hit_lat_min != 3 || u_core.hit_lat_max != 3)
      fail($sformatf("load to writeback took %0d to %0d cycles, expected 3", u_core.hit_lat_min, u_core.hit_lat_max));
    if (u_core.cancels != 0) fail($sformatf("%0d cancels with every load hitting", u_core.cancels));
    $display("MEASURE hit_latency %0d", u_core.hit_lat_max);
    $display("MEASURE hit_loads %0d", u_core.hit_lat_count);
  endtask

  // a load and a store every cycle, all hits, over 20,000 cycles
  task automatic test_stream();
    real loads;
    real stores;
    quiet();
    all_hits();
    u_cache.st_ready_pct = 100;
    u_core.stream_mode = 1;
    u_core.generate_ops = 1;
    u_core.gen_limit = -1;
    u_core.alloc_pct = 100;
    u_core.bundle_stop_pct = 0;
    u_core.issue_delay_max = 0;
    u_core.issue_oldest_pct = 100;
    u_core.load_issue_pct = 100;
    u_core.store_issue_pct = 100;
    u_core.commit_pct = 100;
    u_core.commit_limit = 8;
    start();
    wait_cycles(500);
    u_core.measuring = 1;
    wait_cycles(20000);
    u_core.measuring = 0;
    u_core.stop = 1;
    wait_done(5000);
    loads = real'(u_core.window_loads) / real'(u_core.window_cycles);
    stores = real'(u_core.window_stores) / real'(u_core.window_cycles);
    $display("MEASURE loads_per_cycle %.3f", loads);
    $display("MEASURE stores_per_cycle %.3f", stores);
    $display("MEASURE slot_free_low_cycles %0d", slot_low_cycles);
    if (u_core.window_loads != u_core.window_cycles || u_core.window_stores != u_core.window_cycles)
      fail($sformatf("%0d loads and %0d stores taken in %0d cycles, expected one of each every cycle",
                     u_core.window_loads, u_core.window_stores, u_core.window_cycles));
  endtask

  // everything at once: misses, nacks, evictions, remote writes, kills,
  // mispredicts, flushes, faults and fences, with a reset under noise first
  task automatic test_random();
    reset_noise = 1;
    do_reset(3);
    reset_noise = 0;
    u_core.flush_rate = 300;
    u_remote.write_pct = 2;
    u_core.generate_ops = 1;
    u_core.gen_limit = 12000;
    start();
    wait_commit(4000, 100000);

    // tighter pool, more misses and slower refills
    u_core.pool_hot_lines = 2;
    u_cache.hit_pct = 40;
    u_cache.nack_pct = 20;
    u_cache.refill_max = 40;
    u_cache.st_ready_pct = 40;
    wait_commit(8000, 100000);

    // short issue delays, stray refills and evictions
    u_core.pool_hot_lines = 6;
    u_core.issue_delay_max = 2;
    u_cache.hit_pct = 80;
    u_cache.nack_pct = 5;
    u_cache.refill_max = 6;
    u_cache.evict_pct = 10;
    u_cache.stray_refill_pct = 5;
    wait_done(100000);
    show_counts();
  endtask

  // a program trace replayed out of order against its committed load values
  task automatic test_spike_prog();
    string path;
    string error;
    prog_op_t ops[$];
    longint unsigned seed[bit [DW_ADDR_W-1:0]];
    int count;
    int values;
    int first;

    if (!$value$plusargs("PROG=%s", prog_name)) prog_name = "prog";
    if (!$value$plusargs("TRACE=%s", path)) begin
      fail("spike_prog needs +TRACE=<file>");
      return;
    end
    count = rq_lsu_tb_trace::read_program(path, 20, ops, seed, error);
    if (count < 0) begin
      fail(error);
      return;
    end
    values = 0;
    foreach (ops[i]) if (ops[i].has_value) values++;
    u_core.prog = ops;

    // starting memory through the remote-write channel, before any op
    foreach (seed[dw]) u_remote.seed(dw, seed[dw]);
    while (u_remote.busy()) wait_cycles(1);
    wait_cycles(2);

    u_remote.write_pct = 0;
    u_core.flush_rate = 500;
    first = cycle;
    start();
    wait_done(400000);
    if (u_core.committed_prog != ops.size() - 1)
      fail($sformatf("%0d of %0d program items committed", u_core.committed_prog + 1, ops.size()));
    if (u_core.value_checks != values)
      fail($sformatf("%0d load values checked, the trace has %0d", u_core.value_checks, values));
    $display("MEASURE spike_cycles_%s %0d", prog_name, cycle - first);
    $display("MEASURE spike_values_%s %0d", prog_name, u_core.value_checks);
    $display("MEASURE spike_seeded_%s %0d", prog_name, seed.size());
    show_counts();
  endtask

  function automatic void show_counts();
    $display("MEASURE cycles %0d", cycle);
    $display("MEASURE loads_committed %0d", u_core.loads_committed);
    $display("MEASURE stores_committed %0d", u_core.stores_committed);
    $display("MEASURE fences_committed %0d", u_core.fences_committed);
    $display("MEASURE stores_written %0d", u_core.stores_written);
    $display("MEASURE mispredicts %0d", u_core.mispredicts);
    $display("MEASURE flushes %0d", u_core.flushes);
    $display("MEASURE fault_flushes %0d", u_core.fault_flushes);
    $display("MEASURE refetch_flushes %0d", u_core.refetch_flushes);
    $display("MEASURE violations %0d", u_core.violations);
    $display("MEASURE kills %0d", u_core.load_kills + u_core.store_kills);
    $display("MEASURE stale_port_ops %0d", u_core.zombies);
    $display("MEASURE wrong_path_ops %0d", u_core.wrong_ops);
    $display("MEASURE cancels %0d", u_core.cancels);
    $display("MEASURE wakeups %0d", u_core.wakes);
    $display("MEASURE forwards %0d", evt_fwd);
    $display("MEASURE misses %0d", u_cache.misses);
    $display("MEASURE nacks %0d", u_cache.nacks);
    $display("MEASURE retries %0d", evt_retry);
    $display("MEASURE evictions %0d", u_cache.evictions);
    $display("MEASURE remote_writes %0d", u_remote.writes);
    $display("MEASURE fence_hold_cycles %0d", evt_fence_hold);
    $display("MEASURE store_search_reports %0d", evt_viol_st);
    $display("MEASURE load_search_reports %0d", evt_viol_ld);
    $display("MEASURE miss_events %0d", evt_miss);
    $display("MEASURE nack_events %0d", evt_nack);
    $display("MEASURE alloc_stall_cycles %0d", evt_stall);
  endfunction

  task automatic finish_test();
    int total;
    if (finished) return;
    finished = 1;
    u_ref.report();
    total = errors + u_core.errors + u_ref.errors();
    $display("TEST %s %s", test_name, total == 0 ? "PASS" : "FAIL");
    $finish;
  endtask
