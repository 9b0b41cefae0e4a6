// Reset with every input busy while it is low

  int resets_checked;

  // Random activity on every input while reset is low. The block must ignore all of it, so a
  // tag taken, freed or issued by it shows later as a wrong tag, a stray payload or a leak.
  task automatic drive_noise();
    u_fe.disp_valid = 4'((1 << ($urandom % 5)) - 1);
    for (int s = 0; s < 4; s++) u_fe.disp_class[s*3+:3] = 3'($urandom % 6);
    u_fe.disp_rs1 = 20'($urandom);
    u_fe.disp_rs2 = 20'($urandom);
    u_fe.disp_rd = 20'($urandom);
    u_fe.disp_mask = {$urandom, $urandom};
    u_fe.disp_ckpt = 16'($urandom);
    u_fe.disp_payload = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    u_fe.disp_payload[63] = 1;
    u_exe0.iss_ready = $urandom;
    u_exe1.iss_ready = $urandom;
    u_exe2.iss_ready = $urandom;
    u_exe3.iss_ready = $urandom;
    u_exe4.iss_ready = $urandom;
    u_exe5.iss_ready = $urandom;
    u_div.div_wb_valid = $urandom;
    u_div.div_wb_tag = 7'($urandom);
    u_load.cancel_valid = $urandom;
    u_load.cancel_tag = 7'($urandom);
    u_load.refill_valid = $urandom;
    u_load.refill_tag = 7'($urandom);
    u_cmt.cmt_valid = 4'((1 << ($urandom % 5)) - 1);
    u_cmt.cmt_rd = 20'($urandom);
    u_cmt.cmt_new_tag = 28'($urandom);
    u_cmt.cmt_old_tag = 28'($urandom);
    rq_br_valid = $urandom;
    rq_br_mispredict = $urandom;
    rq_br_tag = 4'($urandom);
    rq_flush = $urandom;
  endtask

  // reset in mid-traffic with every input busy while it is low, then a bundle on the
  // dispatch port from cycle 0, which must transfer exactly in cycle 2
  task automatic test_reset_noise();
    u_fe.branch_pct = 15;
    u_fe.miss_pct = 25;
    u_fe.reg_hi = 10;
    u_exe3.stall_pct = 20;
    for (int k = 0; k < 8; k++) begin
      u_fe.idle_pct = 10;
      u_fe.slots_min = 1;
      run(200 + $urandom % 200);
      u_fe.idle_pct = 0;
      u_fe.slots_min = 4;
      transfers_at.delete();
      reset_noise = 1;
      do_reset(1 + $urandom % 5);
      reset_noise = 0;
      if (!rq_disp_valid[0]) fail("no bundle on the dispatch port in cycle 0 after reset");
      repeat (3) tick();
      if (!transfers_at.exists(2)) fail("no dispatch in cycle 2 after reset");
      if (transfers_at.exists(0) || transfers_at.exists(1)) fail("dispatch before cycle 2 after reset");
      else resets_checked++;
      repeat (6) tick();
      if (u_ref.first_next < 5) fail($sformatf("only %0d tags checked after reset", u_ref.first_next - 1));
    end
    run(400);
    drain();
    $display("MEASURE reset_noise_resets %0d", resets_checked);
  endtask
