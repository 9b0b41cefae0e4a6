// Counts of the corner cases the requirements name, and the tests that need them

  // broadcast cycle of a producer against its consumer's dispatch, RN2 and DS cycles, for
  // the internal buses and the divider and refill buses
  int corner_bcast[2][3];

  // An internal broadcast falls in the effective cycle, an external one the cycle before.
  task automatic corner_bcast_note(int effective, int consumer_disp, bit external);
    for (int stage = 0; stage < 3; stage++)
      if (effective - external == consumer_disp + stage) corner_bcast[external][stage]++;
  endtask

  task automatic corner_bcast_report();
    string names[3] = '{"dispatch cycle", "busy read in RN2", "first DS cycle"};
    for (int external = 0; external < 2; external++) begin
      $display("MEASURE bcast_same_cycle %s dispatch %0d rn2 %0d ds %0d", external ? "external" : "internal",
               corner_bcast[external][0], corner_bcast[external][1], corner_bcast[external][2]);
      for (int stage = 0; stage < 3; stage++)
        if (corner_bcast[external][stage] == 0)
          fail($sformatf("no %s broadcast fell in its consumer's %s", external ? "external" : "internal", names[stage]));
    end
  endtask

  // four ops of one bundle writing the same register, counted once all four have committed
  task automatic test_same_rd();
    int quads[$];
    int seen;
    u_fe.mode = "same_rd";
    u_fe.reg_lo = 1;
    u_fe.reg_hi = 4;
    u_fe.slots_min = 4;
    u_fe.idle_pct = 0;
    u_fe.stop = 0;
    repeat (2000) begin
      tick();
      if (transfer_uids.size() == 4) begin
        bit same;
        same = ops[transfer_uids[0]].p.rd != 0;
        foreach (transfer_uids[s]) if (ops[transfer_uids[s]].p.rd != ops[transfer_uids[0]].p.rd) same = 0;
        if (same) quads.push_back(transfer_uids[0]);
      end
    end
    drain();
    seen = 0;
    foreach (quads[i]) begin
      bit all;
      all = 1;
      for (int s = 0; s < 4; s++) if (!ops[quads[i] + s].committed) all = 0;
      seen += all;
    end
    $display("MEASURE same_rd_bundles %0d committed %0d", quads.size(), seen);
    if (seen == 0) fail("no bundle of four ops writing the same register committed");
  endtask

  // flushes that found rename held for lack of tags in the cycle before the flush or in it
  int corner_low_free;
  int corner_low_free_rounds;

  task automatic corner_low_free_note(bit starved_before);
    corner_low_free_rounds++;
    if (starved_before || rq_evt_stall_tags) corner_low_free++;
  endtask

  task automatic corner_low_free_report();
    $display("MEASURE flush_low_free_starved %0d of %0d", corner_low_free, corner_low_free_rounds);
    if (corner_low_free == 0) fail("no flush came while rename was held for lack of tags");
  endtask

  // Cycles in which DS stalled on the widest region while every queued op waited on a tag of
  // 64 or more. Such ops fit only the widest region of the split build, so the narrow regions
  // were empty. The stall event describes the previous cycle.
  int corner_wide_cycles;
  int corner_wide_queued;

  function automatic bit corner_wide_pending(int uid);
    for (int k = 0; k < 2; k++) begin
      int producer;
      producer = ops[uid].producer[k];
      if (producer < 0 || ops[uid].src_tag[k] < 64) continue;
      if (ops[producer].effective < 0 || ops[producer].effective > ops[uid].disp + 2) return 1;
    end
    return 0;
  endfunction

  task automatic corner_wide_note();
    int stalled, queued, narrow;
    stalled = cycle - 1;
    if (!rq_evt_stall_region[2]) return;
    queued = 0;
    narrow = 0;
    foreach (u_ref.active[uid]) begin
      if (!ops[uid].reported || ops[uid].disp + 3 > stalled) continue;
      if (ops[uid].live_issue > 0 && ops[uid].issue_cycle <= stalled + 1) continue;
      queued++;
      if (!corner_wide_pending(uid)) narrow++;
    end
    if (narrow == 0 && queued >= 32) begin
      if (corner_wide_cycles == 0) corner_wide_queued = queued;
      corner_wide_cycles++;
    end
  endtask

  task automatic corner_wait_wide(int index, int limit);
    int start;
    start = cycle;
    while (!(uid_of(index) >= 0 && ops[uid_of(index)].live_issue > 0)) begin
      if (cycle - start > limit) begin
        fail($sformatf("program op %0d not issued after %0d cycles", index, limit));
        return;
      end
      tick();
      corner_wide_note();
    end
  endtask

  task automatic corner_wide_report();
    $display("MEASURE wide_burst_full_region_cycles %0d queued %0d", corner_wide_cycles, corner_wide_queued);
    if (corner_wide_cycles == 0) fail("the widest region never stalled with only wide waiting ops queued");
  endtask
