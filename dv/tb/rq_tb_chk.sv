// Register-state invariant, port handshakes and the progress watchdog
module rq_tb_chk;
  import rq_tb_pkg::*;

  int watchdog_limit = 3000;
  int idle_cycles;
  int errors;
  int tag_checks;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // Every tag 1..127 is free, mapped or held by an op in flight, and only one of them.
  // The bundle in RN2 has taken its tags and written the map but is not reported yet, so we
  // allow two unknown tags per writer in it. Tags of ops killed by a mispredict get two cycles
  // to reach the pool. The caller skips the first three cycles after a reset or flush, while
  // the free list is rebuilt.
  task automatic check_tags(bit [127:0] pool, bit [32*7-1:0] map_q, int rn2_writers);
    int mapped_by[128];
    bit held[128];
    int unknown;
    int slack;
    string missing;
    for (int t = 0; t < 128; t++) begin
      mapped_by[t] = -1;
      held[t] = 0;
    end
    for (int r = 1; r < 32; r++) begin
      int t;
      t = map_q[r*7+:7];
      if (t == 0) fail($sformatf("x%0d maps to tag 0", r));
      else if (mapped_by[t] >= 0) fail($sformatf("tag %0d mapped by x%0d and x%0d", t, mapped_by[t], r));
      else mapped_by[t] = r;
    end
    foreach (inflight[uid]) begin
      if (ops[uid].p.rd == 0) continue;
      held[ops[uid].new_tag] = 1;
      held[ops[uid].old_tag] = 1;
    end
    unknown = 0;
    missing = "";
    for (int t = 1; t < 128; t++) begin
      bit in_use;
      in_use = mapped_by[t] >= 0 || held[t];
      if (pool[t] && in_use)
        fail($sformatf("tag %0d is free and %s", t, mapped_by[t] >= 0 ? $sformatf("mapped by x%0d", mapped_by[t]) : "held by an op in flight"));
      if (!pool[t] && !in_use && !(returning.exists(t) && returning[t] >= cycle)) begin
        unknown++;
        missing = {missing, $sformatf(" %0d", t)};
      end
    end
    if (pool[0]) fail("tag 0 is in the free pool");
    slack = 2 * rn2_writers + (cycle <= tag_slack ? 8 : 0);
    if (unknown > slack)
      fail($sformatf("%0d tags neither free, mapped nor in flight (allowed %0d):%s", unknown, slack, missing));
    tag_checks++;
  endtask

  task automatic check_ports(bit [5:0] ready_prev, bit [5:0] iss_valid, bit [3:0] rpt_valid,
                             bit [3:0] cmt_valid);
    for (int p = 0; p < 6; p++)
      if (iss_valid[p] && !ready_prev[p]) fail($sformatf("port %0d valid after ready was low", p));
    if (!(rpt_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111}))
      fail($sformatf("report valid %b not contiguous", rpt_valid));
  endtask

  task automatic check_in_reset(bit ready, bit [3:0] rpt_valid, bit [5:0] iss_valid,
                                bit [5:0] kill, bit [15:0] events);
    if (ready || rpt_valid != 0 || iss_valid != 0 || kill != 0 || events != 0)
      fail($sformatf("output active in reset: ready %b report %b issue %b kill %b events %h", ready, rpt_valid, iss_valid, kill, events));
  endtask

  // Data outputs may be X while their valid is low, so only the valids, ready, kills and
  // events are checked here.
  task automatic check_known(logic ready, logic [3:0] rpt_valid, logic [5:0] iss_valid,
                             logic [5:0] kill, logic [15:0] events);
    if ($isunknown({ready, rpt_valid, iss_valid, kill, events}))
      fail($sformatf("unknown control output: ready %b report %b issue %b kill %b events %b",
                     ready, rpt_valid, iss_valid, kill, events));
  endtask

  task automatic watchdog(bit busy, bit progress);
    if (progress || !busy) idle_cycles = 0;
    else idle_cycles++;
    if (idle_cycles == watchdog_limit) $fatal(1, "cycle %0d: no commit for %0d cycles with ops in flight", cycle, watchdog_limit);
  endtask

endmodule
