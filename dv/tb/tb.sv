// Randers-IQ top-level testbench
`timescale 1ns / 1ps
module tb;
  import rq_tb_pkg::*;
  import rq_rv_pkg::*;

  bit clk;
  bit rst_n = 1;

  // dispatch
  bit [3:0] rq_disp_valid;
  wire rq_disp_ready;
  bit [11:0] rq_disp_class;
  bit [19:0] rq_disp_rs1;
  bit [19:0] rq_disp_rs2;
  bit [19:0] rq_disp_rd;
  bit [63:0] rq_disp_mask;
  bit [15:0] rq_disp_ckpt;
  bit [255:0] rq_disp_payload;

  // report
  wire [3:0] rq_rpt_valid;
  wire [27:0] rq_rpt_new_tag;
  wire [27:0] rq_rpt_old_tag;

  // issue
  wire [5:0] rq_iss_valid;
  bit [5:0] rq_iss_ready;
  wire [17:0] rq_iss_class;
  wire [41:0] rq_iss_rd_tag;
  wire [41:0] rq_iss_rs1_tag;
  wire [41:0] rq_iss_rs2_tag;
  wire [95:0] rq_iss_mask;
  wire [23:0] rq_iss_ckpt;
  wire [383:0] rq_iss_payload;
  wire [5:0] rq_iss_kill;

  // external buses, resolve, commit, flush
  bit rq_div_wb_valid;
  bit [6:0] rq_div_wb_tag;
  bit rq_refill_valid;
  bit [6:0] rq_refill_tag;
  bit rq_ld_cancel_valid;
  bit [6:0] rq_ld_cancel_tag;
  bit rq_br_valid;
  bit rq_br_mispredict;
  bit [3:0] rq_br_tag;
  bit [3:0] rq_cmt_valid;
  bit [19:0] rq_cmt_rd;
  bit [27:0] rq_cmt_new_tag;
  bit [27:0] rq_cmt_old_tag;
  bit rq_flush;

  // events
  wire [2:0] rq_evt_renamed;
  wire [5:0] rq_evt_issued;
  wire [2:0] rq_evt_stall_region;
  wire rq_evt_stall_tags;
  wire rq_evt_stall_recover;
  wire rq_evt_replay;
  wire rq_evt_mispredict;
  wire rq_evt_flush;

  rq_top dut (
      .clk(clk),
      .rst_n(rst_n),
      .rq_disp_valid(rq_disp_valid),
      .rq_disp_ready(rq_disp_ready),
      .rq_disp_class(rq_disp_class),
      .rq_disp_rs1(rq_disp_rs1),
      .rq_disp_rs2(rq_disp_rs2),
      .rq_disp_rd(rq_disp_rd),
      .rq_disp_mask(rq_disp_mask),
      .rq_disp_ckpt(rq_disp_ckpt),
      .rq_disp_payload(rq_disp_payload),
      .rq_rpt_valid(rq_rpt_valid),
      .rq_rpt_new_tag(rq_rpt_new_tag),
      .rq_rpt_old_tag(rq_rpt_old_tag),
      .rq_iss_valid(rq_iss_valid),
      .rq_iss_ready(rq_iss_ready),
      .rq_iss_class(rq_iss_class),
      .rq_iss_rd_tag(rq_iss_rd_tag),
      .rq_iss_rs1_tag(rq_iss_rs1_tag),
      .rq_iss_rs2_tag(rq_iss_rs2_tag),
      .rq_iss_mask(rq_iss_mask),
      .rq_iss_ckpt(rq_iss_ckpt),
      .rq_iss_payload(rq_iss_payload),
      .rq_iss_kill(rq_iss_kill),
      .rq_div_wb_valid(rq_div_wb_valid),
      .rq_div_wb_tag(rq_div_wb_tag),
      .rq_refill_valid(rq_refill_valid),
      .rq_refill_tag(rq_refill_tag),
      .rq_ld_cancel_valid(rq_ld_cancel_valid),
      .rq_ld_cancel_tag(rq_ld_cancel_tag),
      .rq_br_valid(rq_br_valid),
      .rq_br_mispredict(rq_br_mispredict),
      .rq_br_tag(rq_br_tag),
      .rq_cmt_valid(rq_cmt_valid),
      .rq_cmt_rd(rq_cmt_rd),
      .rq_cmt_new_tag(rq_cmt_new_tag),
      .rq_cmt_old_tag(rq_cmt_old_tag),
      .rq_flush(rq_flush),
      .rq_evt_renamed(rq_evt_renamed),
      .rq_evt_issued(rq_evt_issued),
      .rq_evt_stall_region(rq_evt_stall_region),
      .rq_evt_stall_tags(rq_evt_stall_tags),
      .rq_evt_stall_recover(rq_evt_stall_recover),
      .rq_evt_replay(rq_evt_replay),
      .rq_evt_mispredict(rq_evt_mispredict),
      .rq_evt_flush(rq_evt_flush)
  );

  // bus-functional models
  rq_tb_fe u_fe (
      .clk(clk),
      .disp_ready(rq_disp_ready),
      .disp_valid(rq_disp_valid),
      .disp_class(rq_disp_class),
      .disp_rs1(rq_disp_rs1),
      .disp_rs2(rq_disp_rs2),
      .disp_rd(rq_disp_rd),
      .disp_mask(rq_disp_mask),
      .disp_ckpt(rq_disp_ckpt),
      .disp_payload(rq_disp_payload)
  );

  rq_tb_exe #(.PORT(0)) u_exe0 (.clk(clk), .iss_valid(rq_iss_valid[0]), .iss_kill(rq_iss_kill[0]), .iss_rd_tag(rq_iss_rd_tag[0*7+:7]), .iss_rs1_tag(rq_iss_rs1_tag[0*7+:7]), .iss_rs2_tag(rq_iss_rs2_tag[0*7+:7]), .iss_payload(rq_iss_payload[0*64+:64]), .iss_mask(rq_iss_mask[0*16+:16]), .iss_ready(rq_iss_ready[0]));
  rq_tb_exe #(.PORT(1)) u_exe1 (.clk(clk), .iss_valid(rq_iss_valid[1]), .iss_kill(rq_iss_kill[1]), .iss_rd_tag(rq_iss_rd_tag[1*7+:7]), .iss_rs1_tag(rq_iss_rs1_tag[1*7+:7]), .iss_rs2_tag(rq_iss_rs2_tag[1*7+:7]), .iss_payload(rq_iss_payload[1*64+:64]), .iss_mask(rq_iss_mask[1*16+:16]), .iss_ready(rq_iss_ready[1]));
  rq_tb_exe #(.PORT(2)) u_exe2 (.clk(clk), .iss_valid(rq_iss_valid[2]), .iss_kill(rq_iss_kill[2]), .iss_rd_tag(rq_iss_rd_tag[2*7+:7]), .iss_rs1_tag(rq_iss_rs1_tag[2*7+:7]), .iss_rs2_tag(rq_iss_rs2_tag[2*7+:7]), .iss_payload(rq_iss_payload[2*64+:64]), .iss_mask(rq_iss_mask[2*16+:16]), .iss_ready(rq_iss_ready[2]));
  rq_tb_exe #(.PORT(3)) u_exe3 (.clk(clk), .iss_valid(rq_iss_valid[3]), .iss_kill(rq_iss_kill[3]), .iss_rd_tag(rq_iss_rd_tag[3*7+:7]), .iss_rs1_tag(rq_iss_rs1_tag[3*7+:7]), .iss_rs2_tag(rq_iss_rs2_tag[3*7+:7]), .iss_payload(rq_iss_payload[3*64+:64]), .iss_mask(rq_iss_mask[3*16+:16]), .iss_ready(rq_iss_ready[3]));
  rq_tb_exe #(.PORT(4)) u_exe4 (.clk(clk), .iss_valid(rq_iss_valid[4]), .iss_kill(rq_iss_kill[4]), .iss_rd_tag(rq_iss_rd_tag[4*7+:7]), .iss_rs1_tag(rq_iss_rs1_tag[4*7+:7]), .iss_rs2_tag(rq_iss_rs2_tag[4*7+:7]), .iss_payload(rq_iss_payload[4*64+:64]), .iss_mask(rq_iss_mask[4*16+:16]), .iss_ready(rq_iss_ready[4]));
  rq_tb_exe #(.PORT(5)) u_exe5 (.clk(clk), .iss_valid(rq_iss_valid[5]), .iss_kill(rq_iss_kill[5]), .iss_rd_tag(rq_iss_rd_tag[5*7+:7]), .iss_rs1_tag(rq_iss_rs1_tag[5*7+:7]), .iss_rs2_tag(rq_iss_rs2_tag[5*7+:7]), .iss_payload(rq_iss_payload[5*64+:64]), .iss_mask(rq_iss_mask[5*16+:16]), .iss_ready(rq_iss_ready[5]));

  rq_tb_div u_div (
      .clk(clk),
      .div_wb_valid(rq_div_wb_valid),
      .div_wb_tag(rq_div_wb_tag)
  );

  rq_tb_load u_load (
      .clk(clk),
      .cancel_valid(rq_ld_cancel_valid),
      .cancel_tag(rq_ld_cancel_tag),
      .refill_valid(rq_refill_valid),
      .refill_tag(rq_refill_tag)
  );

  rq_tb_cmt u_cmt (
      .clk(clk),
      .cmt_valid(rq_cmt_valid),
      .cmt_rd(rq_cmt_rd),
      .cmt_new_tag(rq_cmt_new_tag),
      .cmt_old_tag(rq_cmt_old_tag)
  );

  rq_tb_ref u_ref ();
  rq_tb_chk u_chk ();

  always #5 clk = ~clk;

  string test_name;
  string prog_name;
  longint unsigned init_values[32];
  int cycle0;
  int last_flush = -100;
  int last_commit_prog = -1;
  int errors;
  bit released;
  bit reset_noise;
  bit debug = $test$plusargs("DEBUG");

  // previous-cycle values for the event and handshake checks
  bit [5:0] ready_prev;
  bit [5:0] iss_prev;
  int renamed_prev;
  bit flush_prev;
  bit mispredict_prev;
  bit cancel_prev;
  bit flush_req;

  // per-test observations
  int issue_of_prog[int];
  int transfers_at[int];
  longint stall_region[3];
  longint stall_tags;
  longint stall_recover;
  longint window_renamed;
  longint window_issued;
  bit measuring;
  longint mispredicts;
  longint cancels;
  longint mispredict_with_cancel;
  int live_ckpt_max;

  // a test may resolve a held branch in the cycle another op is on its port
  int trigger_uid = -1;
  int trigger_branch = -1;
  int trigger_cycle = -1;
  int uid_of_prog[int];
  int transfer_uids[$];

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  task automatic drive_idle();
    u_exe0.iss_ready = 0;
    u_exe1.iss_ready = 0;
    u_exe2.iss_ready = 0;
    u_exe3.iss_ready = 0;
    u_exe4.iss_ready = 0;
    u_exe5.iss_ready = 0;
    u_fe.restart(0);
    clear_models();
    rq_br_valid = 0;
    rq_br_mispredict = 0;
    rq_br_tag = 0;
    rq_flush = 0;
  endtask

  task automatic clear_models();
    u_exe0.clear();
    u_exe1.clear();
    u_exe2.clear();
    u_exe3.clear();
    u_exe4.clear();
    u_exe5.clear();
    u_div.clear();
    u_load.clear();
    u_cmt.clear();
  endtask

  task automatic init_regfile();
    regfile[0] = 0;
    for (int r = 1; r < 32; r++) regfile[96+r] = init_values[r];
  endtask

  // asynchronous assert in mid-cycle, synchronous release
  task automatic do_reset(int low_cycles);
    #3;
    rst_n = 0;
    drive_idle();
    u_ref.reset_model();
    clear_models();
    init_regfile();
    u_fe.restart(0);
    last_commit_prog = -1;
    #1;
    u_chk.check_in_reset(rq_disp_ready, rq_rpt_valid, rq_iss_valid, rq_iss_kill, events());
    repeat (low_cycles) begin
      @(posedge clk);
      #1;
      cycle++;
      if (reset_noise) drive_noise();
      u_chk.check_in_reset(rq_disp_ready, rq_rpt_valid, rq_iss_valid, rq_iss_kill, events());
      @(negedge clk);
      u_chk.check_in_reset(rq_disp_ready, rq_rpt_valid, rq_iss_valid, rq_iss_kill, events());
    end
    @(posedge clk);
    #1;
    rst_n = 1;
    released = 1;
    cycle++;
    cycle0 = cycle;
    ready_prev = 0;
    iss_prev = 0;
    renamed_prev = 0;
    flush_prev = 0;
    mispredict_prev = 0;
    cancel_prev = 0;
    run_cycle(0);
  endtask

  function automatic bit [15:0] events();
    return {rq_evt_renamed, rq_evt_issued, rq_evt_stall_region, rq_evt_stall_tags,
            rq_evt_stall_recover, rq_evt_replay, rq_evt_mispredict, rq_evt_flush};
  endfunction

  // control outputs known after reset
  always @(negedge clk)
    if (released && rst_n)
      u_chk.check_known(rq_disp_ready, rq_rpt_valid, rq_iss_valid, rq_iss_kill,
                        {rq_evt_renamed, rq_evt_issued, rq_evt_stall_region, rq_evt_stall_tags,
                         rq_evt_stall_recover, rq_evt_replay, rq_evt_mispredict, rq_evt_flush});

`ifdef RQ_GATE_LEVEL
  initial $display("NOTE register-state invariant off: no internal names in a netlist");
`endif

  function automatic bit ops_in_flight();
    return u_cmt.rob.size() != 0 || u_ref.pending.size() != 0;
  endfunction

  task automatic tick();
    run_cycle(1);
  endtask

  // Under Verilator a task is inlined at every call, and one copy of
  // cycle_body for each test's call of tick took the build past ten minutes,
  // so there the cycle runs in a process of its own.
`ifdef VERILATOR
  bit cycle_request;
  bit cycle_after_edge;

  always begin
    wait (cycle_request);
    if (cycle_after_edge) begin
      @(posedge clk);
      #1;
      cycle++;
    end
    cycle_body();
    cycle_request = 0;
  end

  task automatic run_cycle(bit after_edge);
    cycle_after_edge = after_edge;
    cycle_request = 1;
    wait (!cycle_request);
  endtask
`else
  task automatic run_cycle(bit after_edge);
    if (after_edge) begin
      @(posedge clk);
      #1;
      cycle++;
    end
    cycle_body();
  endtask
`endif

  // one cycle: check outputs, decide inputs, update the models
  task automatic cycle_body();
    int uids[$];
    int uid;
    int resolve_uid;
    int cancel_uid;
    int refill_uid;
    int div_uid;
    bit mispredict_effect;
    int since_reset;
    since_reset = cycle - cycle0;

    // outputs of this cycle
    u_ref.check_kills(rq_iss_kill);
    u_exe0.apply_kill();
    u_exe1.apply_kill();
    u_exe2.apply_kill();
    u_exe3.apply_kill();
    u_exe4.apply_kill();
    u_exe5.apply_kill();
    u_ref.check_report(rq_rpt_valid, rq_rpt_new_tag, rq_rpt_old_tag, uids);
    foreach (uids[i]) u_cmt.push(uids[i]);
    for (int p = 0; p < 6; p++) begin
      if (rq_iss_valid[p])
        u_ref.check_issue(p, rq_iss_class[p*3+:3], rq_iss_rd_tag[p*7+:7], rq_iss_rs1_tag[p*7+:7],
                          rq_iss_rs2_tag[p*7+:7], rq_iss_mask[p*16+:16], rq_iss_ckpt[p*4+:4],
                          rq_iss_payload[p*64+:64]);
      else u_ref.on_port[p] = -1;
    end
    u_chk.check_ports(ready_prev, rq_iss_valid, rq_rpt_valid, rq_cmt_valid);
    check_order(uids, rq_iss_kill);
    check_recover_event();
    check_bound();
    check_events(since_reset);
    check_ready(since_reset);
`ifndef RQ_GATE_LEVEL
    if (since_reset >= 3 && cycle > last_flush + 3)
      u_chk.check_tags(dut.u_fl.rq_fl_pool_vec, dut.u_ren.rq_ren_map_q, u_ref.rn2_writers());
`endif
    take_ops();
    if (measuring) begin
      window_renamed += $countones(rq_rpt_valid);
      window_issued += $countones(rq_iss_valid);
    end
    if (since_reset >= 1) begin
      if (rq_evt_stall_region[0]) stall_region[0]++;
      if (rq_evt_stall_region[1]) stall_region[1]++;
      if (rq_evt_stall_region[2]) stall_region[2]++;
      if (rq_evt_stall_tags) stall_tags++;
      if (rq_evt_stall_recover) stall_recover++;
    end

    // inputs of this cycle
    rq_flush = flush_req;
    flush_req = 0;
    resolve_uid = -1;
    if (trigger_branch >= 0 && !rq_flush) begin
      bit hit;
      hit = 0;
      for (int p = 0; p < 6; p++) if (trigger_uid >= 0 && u_ref.on_port[p] == trigger_uid) hit = 1;
      if (trigger_cycle == cycle) hit = 1;
      if (hit) begin
        u_exe2.force_uid = trigger_branch;
        trigger_branch = -1;
        trigger_uid = -1;
        trigger_cycle = -1;
      end
    end
    if (!rq_flush) u_exe2.pick_resolve(resolve_uid);
    if (resolve_uid >= 0 && !(ops[resolve_uid].live_issue > 0 && ops[resolve_uid].issue_cycle < cycle && !ops[resolve_uid].killed))
      fail($sformatf("branch op %0d resolves without a live issue before this cycle", resolve_uid));
    rq_br_valid = resolve_uid >= 0;
    rq_br_mispredict = resolve_uid >= 0 && ops[resolve_uid].p.mispredict && !ops[resolve_uid].wrong;
    rq_br_tag = resolve_uid >= 0 ? ops[resolve_uid].ckpt : 4'd0;
    mispredict_effect = rq_br_valid && rq_br_mispredict && u_ref.is_live_ckpt(rq_br_tag);

    u_fe.decide();
    uids = {};
    if (rq_disp_ready && rq_disp_valid[0]) begin
      u_fe.transferred(uids);
      u_ref.on_transfer(uids);
      transfers_at[since_reset] = 1;
      foreach (uids[i]) if (!ops[uids[i]].wrong) uid_of_prog[ops[uids[i]].p.prog] = uids[i];
    end
    transfer_uids = uids;

    u_cmt.decide(uids);
    commit_checks(uids);
    u_ref.on_commit(uids);

    if (rq_br_valid) begin
      bit effect;
      effect = u_ref.is_live_ckpt(rq_br_tag);
      u_ref.on_resolve(rq_br_tag, rq_br_mispredict);
      u_fe.resolve(rq_br_tag, rq_br_mispredict);
      if (effect) begin
        u_exe0.resolve(rq_br_tag, rq_br_mispredict);
        u_exe1.resolve(rq_br_tag, rq_br_mispredict);
        u_exe2.resolve(rq_br_tag, rq_br_mispredict);
        u_exe3.resolve(rq_br_tag, rq_br_mispredict);
        u_exe4.resolve(rq_br_tag, rq_br_mispredict);
        u_exe5.resolve(rq_br_tag, rq_br_mispredict);
        u_div.resolve(rq_br_tag, rq_br_mispredict);
        u_load.resolve(rq_br_tag, rq_br_mispredict);
      end
    end
    stray_resolve_step();
    if (u_ref.live_ckpts() > live_ckpt_max) live_ckpt_max = u_ref.live_ckpts();

    u_load.decide(cancel_uid, refill_uid);
    stray_cancel_step(cancel_uid);
    if (cancel_uid >= 0) u_ref.on_cancel(cancel_uid);
    if (cancel_uid >= 0) cancels++;
    if (mispredict_effect) mispredicts++;
    if (cancel_uid >= 0 && mispredict_effect) mispredict_with_cancel++;
    if (refill_uid >= 0) u_ref.on_wakeup(refill_uid);
    if (refill_uid >= 0 && ops[refill_uid].killed) fail($sformatf("refill of killed load %0d", refill_uid));
    u_div.decide(div_uid);
    if (div_uid >= 0) u_ref.on_wakeup(div_uid);
    if (div_uid >= 0 && (ops[div_uid].killed || ops[div_uid].live_issue <= 0))
      fail($sformatf("broadcast of killed divide %0d", div_uid));
    u_ref.after_resolve();

    u_exe0.step();
    u_exe1.step();
    u_exe2.step();
    u_exe3.step();
    u_exe4.step();
    u_exe5.step();
    u_load.step();

    if (debug) begin
      if (rq_rpt_valid != 0) $display("DBG %0d report %b new %h old %h", cycle, rq_rpt_valid, rq_rpt_new_tag, rq_rpt_old_tag);
      if (rq_cmt_valid != 0) $display("DBG %0d commit %b rd %h new %h old %h", cycle, rq_cmt_valid, rq_cmt_rd, rq_cmt_new_tag, rq_cmt_old_tag);
      if (rq_br_valid) $display("DBG %0d resolve %0d mispredict %0d", cycle, rq_br_tag, rq_br_mispredict);
      if (rq_flush) $display("DBG %0d flush", cycle);
      if (rq_disp_ready && rq_disp_valid[0]) $display("DBG %0d transfer %b rd %h rs1 %h rs2 %h", cycle, rq_disp_valid, rq_disp_rd, rq_disp_rs1, rq_disp_rs2);
    end
    if (rq_flush) begin
      u_ref.on_flush();
      clear_models();
      u_fe.restart(last_commit_prog + 1);
      rq_br_valid = 0;
      last_flush = cycle;
    end

    u_exe0.drive_ready();
    u_exe1.drive_ready();
    u_exe2.drive_ready();
    u_exe3.drive_ready();
    u_exe4.drive_ready();
    u_exe5.drive_ready();
    if (u_chk.idle_cycles == u_chk.watchdog_limit - 1) show_head();
    u_chk.watchdog(ops_in_flight(), uids.size() != 0);

    // The units' own ready bits, because rq_iss_ready is joined from six
    // output ports and Verilator updates it only after this process yields.
    ready_prev = {u_exe5.iss_ready, u_exe4.iss_ready, u_exe3.iss_ready, u_exe2.iss_ready,
                  u_exe1.iss_ready, u_exe0.iss_ready};
    iss_prev = rq_iss_valid;
    renamed_prev = $countones(rq_rpt_valid);
    flush_prev = rq_flush;
    mispredict_prev = mispredict_effect;
    cancel_prev = rq_ld_cancel_valid && !stray_now;
  endtask

  // hand each op on its port to its unit
  task automatic take_ops();
    int uid;
    u_exe0.take(uid);
    note_issue(uid);
    u_exe1.take(uid);
    note_issue(uid);
    u_exe2.take(uid);
    note_issue(uid);
    u_exe3.take(uid);
    note_issue(uid);
    if (uid >= 0 && ops[uid].p.cls == CLS_DIV) u_div.accept(uid, u_exe3.last_tag, u_exe3.last_value, rq_iss_mask[3*16+:16]);
    u_exe4.take(uid);
    note_issue(uid);
    if (uid >= 0) u_load.accept(uid, u_exe4.last_tag, u_exe4.last_value, rq_iss_mask[4*16+:16]);
    u_exe5.take(uid);
    note_issue(uid);
  endtask

  function automatic void note_issue(int uid);
    if (uid >= 0 && !ops[uid].wrong) issue_of_prog[ops[uid].p.prog] = cycle;
  endfunction

  // state of the oldest ops, printed before the watchdog fires
  task automatic show_head();
    for (int i = 0; i < 4 && i < u_cmt.rob.size(); i++) begin
      int uid;
      uid = u_cmt.rob[i];
      $display("ROB %0d: op %0d class %0d rd x%0d tag %0d src %0d %0d mask %h issues %0d live %0d completed %0d resolved %0d killed %0d",
               i, uid, ops[uid].p.cls, ops[uid].p.rd, ops[uid].new_tag, ops[uid].src_tag[0], ops[uid].src_tag[1], ops[uid].mask,
               ops[uid].issues, ops[uid].live_issue, ops[uid].completed, ops[uid].resolved, ops[uid].killed);
    end
    $display("pending bundles %0d", u_ref.pending.size());
  endtask

  task automatic commit_checks(int uids[$]);
    foreach (uids[i]) begin
      int uid;
      uid = uids[i];
      if (ops[uid].wrong) fail($sformatf("wrong-path op %0d committed", uid));
      else begin
        if (ops[uid].p.prog != last_commit_prog + 1)
          fail($sformatf("commit of program op %0d after %0d", ops[uid].p.prog, last_commit_prog));
        last_commit_prog = ops[uid].p.prog;
        u_fe.committed_prog = last_commit_prog;
      end
      if (ops[uid].p.has_value && regfile[ops[uid].new_tag] != ops[uid].p.value)
        fail($sformatf("op %0d (program %0d, trace %0d) x%0d = %h, expected %h", uid, ops[uid].p.prog, ops[uid].p.trace, ops[uid].p.rd, regfile[ops[uid].new_tag], ops[uid].p.value));
    end
  endtask

  task automatic check_events(int since_reset);
    if (since_reset < 1) return;
    if (rq_evt_renamed != $countones(rq_rpt_valid)) fail($sformatf("renamed event %0d, %0d ops were reported", rq_evt_renamed, $countones(rq_rpt_valid)));
    if (rq_evt_issued != iss_prev) fail($sformatf("issued event %b, ports presented %b", rq_evt_issued, iss_prev));
    if (rq_evt_flush != flush_prev) fail("flush event disagrees with the flush input");
    if (rq_evt_mispredict != mispredict_prev) fail("mispredict event disagrees with the resolve");
    if (rq_evt_replay != cancel_prev) fail("replay event disagrees with the cancel");
  endtask

  task automatic check_ready(int since_reset);
    if (since_reset <= 1 && rq_disp_ready) fail($sformatf("dispatch ready high in cycle %0d after reset", since_reset));
    if (since_reset == 2 && !rq_disp_ready) fail("dispatch ready low in cycle 2 after reset");
    if ((cycle == last_flush + 1 || cycle == last_flush + 2) && rq_disp_ready) fail("dispatch ready high in the two cycles after a flush");
    if (cycle == last_flush + 3 && !rq_disp_ready) fail("dispatch ready low three cycles after a flush");
  endtask

  `include "rq_tb_recover.svh"
  `include "rq_tb_tests.svh"
  `include "rq_tb_granted.svh"
  `include "rq_tb_corner.svh"
  `include "rq_tb_reset.svh"
  `include "rq_tb_order.svh"
  `include "rq_tb_stray.svh"
  `include "rq_tb_events.svh"
  `include "rq_tb_shadow.svh"

endmodule
