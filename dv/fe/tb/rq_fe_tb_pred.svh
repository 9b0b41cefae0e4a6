// Directed tests of the predictor against the reference model, included in tb_fe

// A chunk with a random cond branch in slot 0, two fillers and an indirect
// jump in slot 3 whose target alternates, so every pass that reaches slot 3
// corrects its BTB way and trains in a write cycle. A taken branch leaves by
// its own chunk. Passes overlap in flight, so the branch's counter often
// moves between a pass's prediction and its training, mostly while the
// chunk warms up. Each exit loops back to the chunk about passes times and
// then goes on to the next chunk, in rows of its own, so the run warms up
// many chunks one after another.
function automatic void gen_pred_write_step(int chunks, int passes, int count);
  int tops[$];
  prog = new();
  for (int c = 0; c < chunks; c++) tops.push_back(prog.new_label());
  for (int c = 0; c < chunks; c++) begin
    int taken = prog.new_label();
    int next = tops[(c + 1) % chunks];
    int targets[$];
    for (int t = 0; t < 2; t++) targets.push_back(prog.new_label());
    prog.align_to((prog.pc + 15) & ~64'hf);
    prog.place(tops[c]);
    prog.cond(taken, COND_RANDOM, 25, 0);
    prog.fillers(2);
    prog.jalr(5'd0, 5'd6, TARGET_CYCLE, targets);
    foreach (targets[t]) begin
      prog.align_to(prog.pc + 32);
      prog.place(targets[t]);
      prog.cond(tops[c], COND_LOOP, passes, 0);
      prog.jal(5'd0, next);
    end
    prog.align_to(prog.pc + 32);
    prog.place(taken);
    prog.cond(tops[c], COND_LOOP, passes, 0);
    prog.jal(5'd0, next);
  end
  prog.resolve();
  prog.walk(CODE_BASE, count);
endfunction

// A BTB correction trains in a write cycle in which the branch's T0 counter,
// saturated toward the outcome at prediction, has since been moved by an
// older pass. TAGE must step it back in that cycle.
task automatic test_pred_btb_write_step();
  gen_pred_write_step(16, 100, 50000);
  backend_perfect(1, 6);
  begin_path(400000);
  run_path();
  report_common();
  check_event_counts();
  check_pred_write_steps();
endtask

// The prediction checker is bound into the RTL units, so a netlist has none,
// and these tests fail there rather than pass unchecked.
`ifdef RQ_GATE_LEVEL
function automatic void check_pred_write_steps();
  fail("the prediction checker is not available on a netlist");
endfunction

function automatic void check_pred_ras_swaps();
  fail("the prediction checker is not available on a netlist");
endfunction
`else
function automatic void check_pred_write_steps();
  $display("MEASURE pred_btb_write_steps %0d", u_dut.u_pred_chk.moved_counter_steps);
  if (u_dut.u_pred_chk.moved_counter_steps < 10)
    fail($sformatf("pred_btb_write_step: only %0d moved counters in a write cycle made for the BTB",
                   u_dut.u_pred_chk.moved_counter_steps));
endfunction

function automatic void check_pred_ras_swaps();
  if (u_dut.u_pred_chk.ras_actions[rq_fe_pred_pkg::RQ_FE_RAS_POPPUSH] < 1000)
    fail($sformatf("pred_ras_swaps: only %0d blocks predicted with a return and call",
                   u_dut.u_pred_chk.ras_actions[rq_fe_pred_pkg::RQ_FE_RAS_POPPUSH]));
  if (u_dut.u_pred_chk.ras_fix_actions[rq_fe_pred_pkg::RQ_FE_RAS_POPPUSH] < 50)
    fail($sformatf("pred_ras_swaps: only %0d fixes of a return and call",
                   u_dut.u_pred_chk.ras_fix_actions[rq_fe_pred_pkg::RQ_FE_RAS_POPPUSH]));
  if (u_dut.u_pred_chk.returns_checked < 1000)
    fail($sformatf("pred_ras_swaps: only %0d return predictions checked", u_dut.u_pred_chk.returns_checked));
endfunction
`endif

// Coroutine swaps: a function entered by a call hands control back with a
// return and call (jalr x5, 0(x1)), and the caller resumes it with another
// (jalr x1, 0(x5)) before it returns. Around them a call chain of random
// depth, up to 18, wraps the committed stack, and an indirect call picks one
// of two leaves. Every swap sits at a random slot.
function automatic void gen_pred_ras_swaps(int count);
  int top;
  int entry[$];
  int skip;
  int coroutine;
  int leaves[$];
  prog = new();
  for (int level = 0; level <= 18; level++) entry.push_back(prog.new_label());
  coroutine = prog.new_label();
  for (int leaf = 0; leaf < 2; leaf++) leaves.push_back(prog.new_label());

  top = prog.here();
  prog.fillers($urandom_range(2));
  prog.jal(5'd1, entry[1]);
  prog.fillers($urandom_range(2, 1));
  prog.always_taken(top);

  for (int level = 1; level <= 18; level++) begin
    prog.align_to(prog.pc + 4 * $urandom_range(5));
    prog.place(entry[level]);
    prog.fillers($urandom_range(2));
    skip = prog.new_label();
    if (level < 18) begin
      prog.cond(skip, COND_RANDOM, level < 12 ? 10 : 45, 0);
      prog.jal(5'd1, entry[level+1]);
    end
    prog.place(skip);
    if (level % 3 == 0) begin
      prog.fillers($urandom_range(3));
      prog.jal(5'd1, coroutine);
      prog.fillers($urandom_range(2));
      prog.emit(enc_jalr(5'd1, 5'd5, 12'd0));
    end
    if (level % 4 == 1) begin
      prog.fillers($urandom_range(2));
      prog.jalr(5'd1, 5'd6, TARGET_RANDOM, leaves);
    end
    prog.fillers($urandom_range(2));
    prog.ret();
  end

  prog.align_to(prog.pc + 4 * $urandom_range(7));
  prog.place(coroutine);
  prog.fillers($urandom_range(3));
  prog.emit(enc_jalr(5'd5, 5'd1, 12'd0));
  prog.fillers($urandom_range(3));
  prog.ret();
  foreach (leaves[leaf]) begin
    prog.align_to(prog.pc + 4 * $urandom_range(7));
    prog.place(leaves[leaf]);
    prog.fillers($urandom_range(2));
    prog.ret();
  end
  prog.resolve();
  prog.walk(CODE_BASE, count);
endfunction

// Return and call in P1, in fixes and in training, against the model's
// whole return stack, with redirects out of order and flushes.
task automatic test_pred_ras_swaps();
  gen_pred_ras_swaps(60000);
  backend_random();
  u_backend.far_pct = 0;
  u_backend.resolve_min = 4;
  u_backend.resolve_max = 40;
  u_backend.wrong_redirect_pct = 25;
  u_backend.flush_permille = 4;
  begin_path(600000);
  run_path();
  report_common();
  check_event_counts();
  check_pred_ras_swaps();
endtask

task automatic run_pred(string name, output bit found);
  found = 1;
  case (name)
    "pred_btb_write_step": test_pred_btb_write_step();
    "pred_ras_swaps": test_pred_ras_swaps();
    default: found = 0;
  endcase
endtask
