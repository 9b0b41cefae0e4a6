// Cycle-exact check of the recovery stall event

  int recover_flushes[$];
  int recover_checks;

  // Ready is low for the rebuild in cycles 0 and 1 after reset and F+1 and F+2 after a flush
  // in F, and the event describes the previous cycle.
  task automatic check_recover_event();
    bit expected;
    if (flush_prev) recover_flushes.push_back(cycle - 1);
    while (recover_flushes.size() != 0 && recover_flushes[0] < cycle - 3) void'(recover_flushes.pop_front());
    if (cycle - cycle0 < 1) return;
    expected = cycle - cycle0 <= 2;
    foreach (recover_flushes[i]) if (cycle - recover_flushes[i] >= 2) expected = 1;
    recover_checks++;
    if (rq_evt_stall_recover != expected)
      fail($sformatf("recovery stall event %0d, expected %0d", rq_evt_stall_recover, expected));
  endtask
