// Directed tests of the predictor against the reference model, included in tb_fe

// One chunk: a random cond branch in slot 0, two fillers and an indirect
// jump in slot 3 whose target alternates, so every pass that reaches slot 3
// corrects its BTB way and trains in a write cycle. A taken branch leaves by
// its own chunk. Passes overlap in flight, so the branch's counter often
// moves between a pass's prediction and its training.
function automatic void gen_pred_write_step(int count);
  int top;
  int taken;
  int targets[$];
  prog = new();
  top = prog.here();
  taken = prog.new_label();
  for (int t = 0; t < 2; t++) targets.push_back(prog.new_label());
  prog.cond(taken, COND_RANDOM, 25, 0);
  prog.fillers(2);
  prog.jalr(5'd0, 5'd6, TARGET_CYCLE, targets);
  foreach (targets[t]) begin
    prog.align_to(prog.pc + 32);
    prog.place(targets[t]);
    prog.jal(5'd0, top);
  end
  prog.align_to(prog.pc + 32);
  prog.place(taken);
  prog.jal(5'd0, top);
  prog.resolve();
  prog.walk(CODE_BASE, count);
endfunction

// A BTB correction trains in a write cycle in which the branch's T0 counter,
// saturated toward the outcome at prediction, has since been moved by an
// older pass. TAGE must step it back in that cycle.
task automatic test_pred_btb_write_step();
  gen_pred_write_step(50000);
  backend_perfect(1, 6);
  begin_path(400000);
  run_path();
  report_common();
  check_event_counts();
  $display("MEASURE pred_btb_write_steps %0d", u_dut.u_pred_chk.moved_counter_steps);
  if (u_dut.u_pred_chk.moved_counter_steps < 10)
    fail($sformatf("pred_btb_write_step: only %0d moved counters in a write cycle made for the BTB",
                   u_dut.u_pred_chk.moved_counter_steps));
endtask

task automatic run_pred(string name, output bit found);
  found = 1;
  case (name)
    "pred_btb_write_step": test_pred_btb_write_step();
    default: found = 0;
  endcase
endtask
