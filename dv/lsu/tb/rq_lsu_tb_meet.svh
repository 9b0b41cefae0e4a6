// Directed tests of events that meet in one cycle, each tied to its cover point

  int meet_start_hits;
  int meet_blocked[$];

  task automatic meet_begin(string point);
    ctrl_setup();
    u_core.resolve_delay_min = 100000;
    u_core.resolve_delay_max = 100000;
    meet_start_hits = u_cover_points.hits_of(point);
  endtask

  // A test also fails when its own cover point was not hit, so that it
  // cannot drift away from the case it was written for.
  task automatic meet_end(string point);
    ctrl_wait_done();
    if (u_cover_points.hits_of(point) == meet_start_hits) fail($sformatf("%s: %s not hit", test_name, point));
  endtask

  function automatic void meet_resolve(int uid, int c, bit mispredict);
    u_core.insts[uid].resolve_cycle = c;
    u_core.insts[uid].p.mispredict = mispredict;
  endfunction

  // Only checkpoint t is left free, so the next branch takes it.
  function automatic void meet_only_ckpt(bit [3:0] t);
    for (int k = 0; k < NUM_CKPT; k++)
      if (k != int'(t) && !u_core.ckpt_busy[k]) begin
        u_core.ckpt_free_at[k] = 1 << 30;
        meet_blocked.push_back(k);
      end
  endfunction

  function automatic void meet_free_ckpts();
    foreach (meet_blocked[i]) u_core.ckpt_free_at[meet_blocked[i]] = 0;
    meet_blocked.delete();
  endfunction

  // A new branch on checkpoint t mispredicts while the ops that carried t
  // wait in the queues. Only the load behind the new branch may go.
  task automatic meet_reuse_ckpt(bit [3:0] t);
    int branch_index;
    int branch_uid;
    int young_index;
    int young_uid;
    int c;
    meet_only_ckpt(t);
    branch_index = u_core.push_branch(0);
    young_index = ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 0);
    ctrl_wait_uid(young_index, young_uid);
    meet_free_ckpts();
    branch_uid = ctrl_uid(branch_index);
    if (branch_uid < 0 || young_uid < 0) return;
    if (u_core.insts[branch_uid].ckpt != t)
      fail($sformatf("%s: new branch took checkpoint %0d, meant %0d", test_name, u_core.insts[branch_uid].ckpt, t));
    repeat (3) ctrl_step();
    c = cycle + 1;
    meet_resolve(branch_uid, c, 1);
    repeat (2) ctrl_step();
    if (ctrl_killed_uid(young_index, c) < 0)
      fail($sformatf("%s: mispredict of checkpoint %0d in cycle %0d did not take the load behind it", test_name, t, c));
  endtask

  // Violation report in a cycle in which an older load commits. The row
  // itself, a report and the commit of the reported load, cannot happen.
  task automatic test_meet_viol_commit();
    longint unsigned addr;
    int first_index;
    int store_index;
    int load_index;
    int first_uid;
    int store_uid;
    int load_uid;
    int a;

    meet_begin("cover_viol_commit");
    addr = ctrl_line() + 8;
    first_index = ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 1);
    store_index = ctrl_push_store(addr, 2'd3, ctrl_data(), 1);
    load_index = ctrl_push_load(addr, 2'd3, 0, ctrl_tag(), 0);
    ctrl_wait_uid(first_index, first_uid);
    ctrl_wait_uid(store_index, store_uid);
    ctrl_wait_taken(load_index, load_uid);
    if (first_uid < 0 || store_uid < 0 || load_uid < 0) return;
    while (!u_core.insts[load_uid].completed) ctrl_step();

    // older load in W at a+1 commits at a+2, the store's report comes at a+2
    a = cycle + 3;
    ctrl_until(a - 1);
    ctrl_release(first_uid);
    ctrl_until(a);
    ctrl_release(store_uid);
    ctrl_until(a + 3);
    if (rq_lsu_viol_valid !== 1'b1 || rq_lsu_viol_rob_id !== u_core.insts[load_uid].rob_id)
      fail($sformatf("%s: no report of the younger load (id %0d) in cycle %0d", test_name,
                     u_core.insts[load_uid].rob_id, a + 2));
    if (rq_lsu_st_cmp_valid !== 1'b1) fail($sformatf("%s: no store completion in cycle %0d", test_name, a + 2));
    if (rq_lsu_cmt_loads != 1) fail($sformatf("%s: older load does not commit in cycle %0d", test_name, a + 2));
    meet_end("cover_viol_commit");
  endtask

  // Commit of an older load and a mispredict in the same cycle
  task automatic test_meet_commit_misp();
    int first_index;
    int branch_index;
    int first_uid;
    int branch_uid;
    int a;

    meet_begin("cover_commit_misp");
    first_index = ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 1);
    branch_index = u_core.push_branch(0);
    void'(ctrl_push_load(ctrl_line(), 2'd3, 1, ctrl_tag(), 0));
    void'(ctrl_push_store(ctrl_line(), 2'd2, ctrl_data(), 0));
    ctrl_wait_uid(first_index, first_uid);
    ctrl_wait_uid(branch_index, branch_uid);
    if (first_uid < 0 || branch_uid < 0) return;
    repeat (2) ctrl_step();

    a = cycle + 2;
    ctrl_until(a);
    ctrl_release(first_uid);
    meet_resolve(branch_uid, a + 3, 1);
    ctrl_until(a + 4);
    if (rq_lsu_cmt_loads != 1 || !(rq_lsu_br_valid && rq_lsu_br_mispredict))
      fail($sformatf("%s: commit %0d and mispredict %b in cycle %0d, meant both", test_name, rq_lsu_cmt_loads,
                     rq_lsu_br_valid && rq_lsu_br_mispredict, a + 3));
    meet_end("cover_commit_misp");
  endtask

  // Allocation in the cycle of a correct resolve of a bit its slots carry.
  // The bit must be cleared in the new entries, or a later mispredict on the
  // same checkpoint would take them.
  task automatic test_meet_alloc_resolve();
    int old_index;
    int branch_index;
    int load_index;
    int store_index;
    int branch_uid;
    int load_uid;
    bit [3:0] t;
    int c;

    meet_begin("cover_alloc_resolve");
    old_index = ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 1);
    branch_index = u_core.push_branch(0);
    ctrl_wait_uid(branch_index, branch_uid);
    if (branch_uid < 0) return;
    t = u_core.insts[branch_uid].ckpt;

    c = cycle + 3;
    meet_resolve(branch_uid, c, 0);
    ctrl_until(c);
    load_index = ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 1);
    store_index = ctrl_push_store(ctrl_line(), 2'd3, ctrl_data(), 1);
    ctrl_until(c + 1);
    load_uid = ctrl_uid(load_index);
    if (load_uid < 0 || u_core.insts[load_uid].alloc_cycle != c || !(rq_lsu_br_valid && !rq_lsu_br_mispredict))
      fail($sformatf("%s: allocation and resolve not both in cycle %0d", test_name, c));

    meet_reuse_ckpt(t);
    release_op(load_index);
    release_op(store_index);
    release_op(old_index);
    meet_end("cover_alloc_resolve");
  endtask

  // A resolve in cycle c and a load and a store that arrive in A in c+1 with
  // the resolved bit still in their port masks. The bit must be cleared in
  // both, or a later mispredict on the same checkpoint would take them.
  task automatic test_meet_resolve_op_a();
    int old_index;
    int branch_index;
    int load_index;
    int store_index;
    int branch_uid;
    int load_uid;
    int store_uid;
    bit [3:0] t;
    int c;

    meet_begin("cover_resolve_op_a");
    u_core.stale_mask_pct = 100;
    old_index = ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 1);
    branch_index = u_core.push_branch(0);
    load_index = ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 1);
    store_index = ctrl_push_store(ctrl_line(), 2'd3, ctrl_data(), 1);
    ctrl_wait_uid(branch_index, branch_uid);
    ctrl_wait_uid(load_index, load_uid);
    ctrl_wait_uid(store_index, store_uid);
    if (branch_uid < 0 || load_uid < 0 || store_uid < 0) return;
    t = u_core.insts[branch_uid].ckpt;
    repeat (2) ctrl_step();

    c = cycle + 2;
    meet_resolve(branch_uid, c, 0);
    ctrl_until(c + 1);
    ctrl_release(load_uid);
    ctrl_release(store_uid);
    ctrl_until(c + 2);
    if (!(rq_lsu_ld_valid && !rq_lsu_ld_kill && rq_lsu_ld_mask[t]) || !(rq_lsu_st_valid && !rq_lsu_st_kill && rq_lsu_st_mask[t]))
      fail($sformatf("%s: load and store not in A in cycle %0d with bit %0d", test_name, c + 1, t));

    meet_reuse_ckpt(t);
    release_op(old_index);
    meet_end("cover_resolve_op_a");
  endtask

  // A mispredict in the cycle in which a fence's completion is due. The
  // fence cleared when its older load committed, and a younger load waits
  // for it.
  task automatic test_meet_fence_kill_done();
    int first_index;
    int branch_index;
    int first_uid;
    int branch_uid;
    int a;

    meet_begin("cover_fence_kill_done");
    first_index = ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 1);
    branch_index = u_core.push_branch(0);
    void'(u_core.push_fence(FENCE_PR | FENCE_SR));
    void'(ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 0));
    ctrl_wait_uid(first_index, first_uid);
    ctrl_wait_uid(branch_index, branch_uid);
    if (first_uid < 0 || branch_uid < 0) return;
    repeat (4) ctrl_step();

    // older load commits at a+3, the fence clears then and is due at a+4
    a = cycle + 2;
    ctrl_until(a);
    ctrl_release(first_uid);
    meet_resolve(branch_uid, a + 4, 1);
    ctrl_until(a + 5);
    if (!(rq_lsu_br_valid && rq_lsu_br_mispredict)) fail($sformatf("%s: no mispredict in cycle %0d", test_name, a + 4));
    meet_end("cover_fence_kill_done");
  endtask

  // Named test, and whether the name is known
  task automatic meet_test(input string name, output bit known);
    known = 1;
    case (name)
      "meet_viol_commit": test_meet_viol_commit();
      "meet_commit_misp": test_meet_commit_misp();
      "meet_alloc_resolve": test_meet_alloc_resolve();
      "meet_resolve_op_a": test_meet_resolve_op_a();
      "meet_fence_kill_done": test_meet_fence_kill_done();
      default: known = 0;
    endcase
  endtask
