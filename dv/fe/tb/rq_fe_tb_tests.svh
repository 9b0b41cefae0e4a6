// Tests of the fetch front end, included in tb_fe

// decode always ready, no flush, commit two cycles after delivery, the
// earliest the interface allows
function automatic void backend_perfect(int resolve_min, int resolve_max);
  u_backend.ready_pct = 100;
  u_backend.commit_max = 16;
  u_backend.commit_delay_min = 2;
  u_backend.commit_delay_max = 2;
  u_backend.resolve_min = resolve_min;
  u_backend.resolve_max = resolve_max;
  u_backend.flush_permille = 0;
  u_backend.wrong_redirect_pct = 0;
  u_backend.meet_pct = 0;
  u_backend.far_pct = 0;
endfunction

function automatic void backend_random();
  u_backend.ready_pct = $urandom_range(90, 60);
  u_backend.commit_max = $urandom_range(8, 3);
  u_backend.commit_delay_min = 2;
  u_backend.commit_delay_max = $urandom_range(16, 2);
  u_backend.resolve_min = 1;
  u_backend.resolve_max = $urandom_range(40, 8);
  u_backend.flush_permille = $urandom_range(8, 2);
  u_backend.wrong_redirect_pct = $urandom_range(25, 5);
  u_backend.meet_pct = 30;
  u_backend.far_pct = 3;
endfunction

function automatic void cache_random();
  u_cache.set_rates($urandom_range(8, 2), $urandom_range(5, 1), 1, 0, $urandom_range(20, 2));
  u_cache.pf_refill_pct = 20;
  u_cache.stray_pct = 1;
endfunction

// Starts fetch at the path's first instruction.
function automatic void begin_path(int limit);
  rq_fe_reset_pc = path_pc[0];
  max_cycles = limit;
  u_backend.start();
endfunction

task automatic run_test(string name);
  case (name)
    "stream": test_stream();
    "loop": test_loop();
    "override": test_override();
    "redirect": test_redirect();
    "pattern": test_pattern();
    "calls": test_calls();
    "spike_prog": test_spike_prog();
    "random": test_random();
    "answers": test_answers();
    "range": test_range();
    default: begin
      bit found;
      run_directed(name, found);
      if (!found) run_pred(name, found);
      if (!found) run_cover(name, found);
      if (!found) fail({"unknown test ", name});
      wait_cycles(1);
    end
  endcase
endtask

// straight-line code, hits, decode ready: 4.000 a cycle over 20,000 cycles
task automatic test_stream();
  real rate;
  gen_stream(4 * 20400);
  backend_perfect(1, 1);
  begin_path(40000);
  wait (first_decode >= 0 || finishing);
  wait_cycles(100);
  start_window();
  wait_cycles(20000);
  measuring = 0;
  rate = real'(window_insns) / window_cycles;
  $display("MEASURE stream_ipc %.3f", rate);
  $display("MEASURE stream_window_cycles %0d", window_cycles);
  if (window_insns != 4 * longint'(window_cycles))
    fail($sformatf("stream: %0d instructions in %0d cycles, target 4.000 a cycle", window_insns, window_cycles));
  run_path();
  report_common();
  check_event_counts();
endtask

// two full chunks ending in a taken branch: 4 a cycle, no bubble
task automatic test_loop();
  real rate;
  gen_loop(4 * 3000);
  backend_perfect(1, 1);
  begin_path(10000);
  wait (first_decode >= 0 || finishing);
  wait_cycles(300);
  start_window();
  wait_cycles(2000);
  measuring = 0;
  rate = real'(window_insns) / window_cycles;
  $display("MEASURE loop_ipc %.3f", rate);
  $display("MEASURE loop_short_cycles %0d", window_short);
  if (window_short != 0 || window_insns != 4 * longint'(window_cycles))
    fail($sformatf("loop: %0d instructions in %0d cycles, %0d cycles under four", window_insns, window_cycles,
                   window_short));
  run_path();
  report_common();
  check_event_counts();
endtask

// Every block of the ring misses the micro-BTB and is overridden in P1:
// exactly one empty cycle between bundles.
task automatic test_override();
  int gap_min = 1 << 30;
  int gap_max;
  int bad_bundles;
  gen_ring(24, 120);
  backend_perfect(1, 1);
  begin_path(20000);
  wait (first_decode >= 0 || finishing);
  wait_cycles(1500);
  start_window();
  wait_cycles(2000);
  measuring = 0;
  foreach (window_gaps[i]) begin
    if (window_gaps[i] < gap_min) gap_min = window_gaps[i];
    if (window_gaps[i] > gap_max) gap_max = window_gaps[i];
  end
  foreach (window_bundles[i]) if (window_bundles[i] != 4) bad_bundles++;
  $display("MEASURE override_taken_blocks %0d", window_bundles.size());
  $display("MEASURE override_bubbles_min %0d", gap_min);
  $display("MEASURE override_bubbles_max %0d", gap_max);
  $display("MEASURE override_events %0d", window_overrides);
  if (window_gaps.size() < 100) fail($sformatf("override: only %0d taken blocks measured", window_gaps.size()));
  else if (gap_min != 1 || gap_max != 1)
    fail($sformatf("override: %0d to %0d empty cycles after a taken branch missed by the micro-BTB, target exactly 1",
                   gap_min, gap_max));
  if (bad_bundles != 0) fail($sformatf("override: %0d bundles not a full block", bad_bundles));
  if (window_overrides < window_bundles.size() - 1 || window_overrides > window_bundles.size() + 1)
    fail($sformatf("override: %0d override events for %0d blocks", window_overrides, window_bundles.size()));
  run_path();
  report_common();
  check_event_counts();
endtask

// every backend redirect: new path at decode in C+4, or C+5 with a training
// write in the apply cycle
task automatic test_redirect();
  gen_branchy(30000);
  backend_perfect(1, 20);
  u_backend.check_latency = 1;
  begin_path(100000);
  run_path();
  $display("MEASURE redirect_checked %0d", u_backend.latency_checked);
  $display("MEASURE redirect_c5_with_write %0d", u_backend.latency_plus_one);
  $display("MEASURE redirect_latency_max %0d", u_backend.latency_max);
  if (u_backend.latency_checked < 100) fail($sformatf("redirect: only %0d redirects measured", u_backend.latency_checked));
  report_common();
  check_event_counts();
endtask

// A pattern branch of each period in its own loop: at least 99% correct
// over 10,000 executions after 2,000 of warm-up. +PERIODS=a,b,c picks
// periods, all of 2 to 16 by default.
task automatic test_pattern();
  int periods[$];
  longint unsigned branch_pc[$];
  string list;
  int value;
  real pct;
  if ($value$plusargs("PERIODS=%s", list)) begin
    value = 0;
    for (int i = 0; i <= list.len(); i++) begin
      if (i == list.len() || list[i] == ",") begin
        periods.push_back(value);
        value = 0;
      end else value = value * 10 + (list[i] - "0");
    end
  end else for (int p = 2; p <= 16; p++) periods.push_back(p);
  gen_patterns(periods, 12000, branch_pc);
  foreach (branch_pc[i]) u_backend.watch(branch_pc[i], 2000, 10000);
  backend_perfect(1, 6);
  begin_path(3000000);
  run_path();
  foreach (periods[i]) begin
    longint unsigned at = branch_pc[i];
    pct = u_backend.watch_total[at] == 0 ? 0.0 : 100.0 * u_backend.watch_right[at] / u_backend.watch_total[at];
    $display("MEASURE pattern_p%0d_correct_pct %.2f", periods[i], pct);
    if (u_backend.watch_total[at] != 10000)
      fail($sformatf("pattern period %0d: %0d executions measured, expected 10000", periods[i], u_backend.watch_total[at]));
    else if (pct < 99.0) fail($sformatf("pattern period %0d: %.2f%% correct, target 99%%", periods[i], pct));
  end
  report_common();
  check_event_counts();
endtask

// Returns at depths up to 16, with wrong paths that return through several
// levels and call again, and redirects out of order.
task automatic test_calls();
  gen_calls(16, 250);
  backend_random();
  u_backend.flush_permille = 0;
  u_backend.far_pct = 0;
  u_backend.resolve_min = 4;
  u_backend.resolve_max = 40;
  u_backend.wrong_redirect_pct = 25;
  begin_path(400000);
  run_path();
  $display("MEASURE calls_returns_checked %0d", u_backend.returns_checked);
  $display("MEASURE calls_returns_wrong %0d", u_backend.returns_wrong);
  $display("MEASURE calls_wrong_paths_pop2_push %0d", u_backend.wrong_pop2_push);
  if (u_backend.wrong_pop2_push < 50)
    fail($sformatf("calls: only %0d wrong paths returned two levels and called", u_backend.wrong_pop2_push));
  if (u_backend.returns_checked < 1000)
    fail($sformatf("calls: only %0d returns checked", u_backend.returns_checked));
  if (u_backend.returns_wrong != 0)
    fail($sformatf("calls: %0d of %0d returns at depth 16 or less mispredicted after their first encounter",
                   u_backend.returns_wrong, u_backend.returns_checked));
  report_common();
  check_event_counts();
endtask

// a program of the team, with the random backend and cache
task automatic test_spike_prog();
  string name;
  string trace;
  string image;
  real rtl_mpki;
  real model_mpki;
  real delayed_mpki;
  if (!$value$plusargs("PROG=%s", name) || !$value$plusargs("TRACE=%s", trace)) begin
    fail("spike_prog needs +PROG and +TRACE");
    return;
  end
  if (!$value$plusargs("IMAGE=%s", image)) image = {"build/progs/", name, ".hex"};
  if (load_trace(trace) <= 0) begin
    fail({"cannot read the trace ", trace});
    return;
  end
  mem_default = 32'd0;
  if (load_hex(image) <= 0) begin
    fail({"cannot read the memory image ", image});
    return;
  end
  foreach (path_pc[i]) begin
    if (word_at(path_pc[i]) != path_word[i]) begin
      fail($sformatf("trace word %h at %h differs from the image's %h", path_word[i], path_pc[i], word_at(path_pc[i])));
      return;
    end
  end
  backend_random();
  cache_random();
  begin_path(600000);
  run_path();
  rtl_mpki = 1000.0 * u_backend.cond_wrong / (u_backend.committed == 0 ? 1 : u_backend.committed);
  model_mpki = 1000.0 * u_backend.pred.cond_mispredicts / (u_backend.pred.insns == 0 ? 1 : u_backend.pred.insns);
  delayed_mpki = 1000.0 * u_backend.cond_wrong_delayed / (u_backend.committed == 0 ? 1 : u_backend.committed);
  $display("MEASURE spike_cycles_%s %0d", name, cycle);
  $display("MEASURE cond_branches %0d", u_backend.cond_branches);
  $display("MEASURE cond_mispredicts_rtl %0d", u_backend.cond_wrong);
  $display("MEASURE cond_mispredicts_model %0d", u_backend.pred.cond_mispredicts);
  $display("MEASURE cond_mpki_rtl %.3f", rtl_mpki);
  $display("MEASURE cond_mpki_model %.3f", model_mpki);
  // The delay-matched model lives in the prediction checker, which a netlist
  // does not have.
`ifndef RQ_GATE_LEVEL
  $display("MEASURE cond_mispredicts_delayed %0d", u_backend.cond_wrong_delayed);
  $display("MEASURE cond_mpki_delayed %.3f", delayed_mpki);
`endif
  if (u_backend.pred.insns != u_backend.committed)
    fail($sformatf("predictor model saw %0d instructions, %0d committed", u_backend.pred.insns, u_backend.committed));
  report_common();
  check_event_counts();
endtask

// generated programs with the random backend and cache
task automatic test_random();
  gen_random(20, 40000);
  backend_random();
  cache_random();
  begin_path(600000);
  run_path();
  report_common();
  check_event_counts();
endtask

// Scripted cache answers around blocks that hit: each of miss (refill in
// the answer cycle and later), nack and error, followed by hits.
task automatic test_answers();
  gen_branchy(6000);
  backend_perfect(1, 10);
  begin_path(100000);
  for (int round = 0; round < 300; round++) begin
    int kind = $urandom_range(3, 1);
    repeat ($urandom_range(6)) u_cache.script(0);
    u_cache.script(kind, kind == 1 ? $urandom_range(1) * $urandom_range(8) : 0);
    repeat ($urandom_range(3)) u_cache.script(0);
  end
  run_path();
  report_common();
  check_event_counts();
endtask

// out-of-range PCs on the correct path, each trapping to a handler
task automatic test_range();
  gen_range(20000);
  backend_random();
  u_backend.flush_permille = 0;
  begin_path(200000);
  run_path();
  $display("MEASURE range_traps %0d", u_backend.traps);
  if (u_backend.traps < 100) fail($sformatf("range: only %0d out-of-range traps", u_backend.traps));
  report_common();
  check_event_counts();
endtask
