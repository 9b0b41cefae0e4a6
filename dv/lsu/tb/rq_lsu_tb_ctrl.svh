// Directed tests of fences, exceptions, branches, flush and reset

  // cache answers for u_cache.script
  localparam bit [1:0] CTRL_HIT = 2'd0;
  localparam bit [1:0] CTRL_MISS = 2'd1;
  localparam bit [1:0] CTRL_NACK = 2'd2;

  // where a killed op is in its mispredict or flush cycle
  localparam int STAGE_ALLOC = 0;
  localparam int STAGE_A = 1;
  localparam int STAGE_M = 2;
  localparam int STAGE_W = 3;
  localparam int STAGE_WB = 4;
  localparam int STAGE_WAIT = 5;
  localparam int STAGE_READY = 6;
  localparam int STAGE_PORT = 7;

  typedef struct {
    bit in_reset;
    int since_reset;
    bit [3:0] alloc_valid;
    logic alloc_ready;
    bit [7:0] alloc_kind;
    logic [19:0] alloc_lq_idx;
    logic [19:0] alloc_sq_idx;
    bit ld_valid;
    bit ld_kill;
    bit [4:0] ld_lq_idx;
    bit st_valid;
    bit st_kill;
    bit [4:0] st_sq_idx;
    bit [2:0] cmt_loads;
    bit [2:0] cmt_stores;
    bit br_valid;
    bit br_mispredict;
    bit flush;
    logic slot_free;
    logic cancel_valid;
    logic [6:0] cancel_tag;
    logic wake_valid;
    logic [6:0] wake_tag;
    logic wb_valid;
    logic [6:0] wb_tag;
    logic [63:0] wb_data;
    logic ld_cmp_valid;
    logic [6:0] ld_cmp_rob_id;
    logic [3:0] ld_cmp_cause;
    logic [63:0] ld_cmp_addr;
    logic st_cmp_valid;
    logic [6:0] st_cmp_rob_id;
    logic [3:0] st_cmp_cause;
    logic [63:0] st_cmp_addr;
    logic fn_cmp_valid;
    logic [6:0] fn_cmp_rob_id;
    logic dc_req_valid;
    logic [36:0] dc_req_addr;
    logic dc_st_valid;
    bit dc_st_ready;
    logic [36:0] dc_st_addr;
    logic [7:0] dc_st_mask;
    logic [63:0] dc_st_data;
    logic evt_fwd;
    logic evt_retry;
    logic evt_fence_hold;
    logic evt_stall_lq;
    logic evt_stall_sq;
    logic evt_stall_fq;
    logic [20:0] outputs;
    int committed_prog;
  } ctrl_port_t;

  ctrl_port_t ctrl_log[int];
  int ctrl_rob_of[int];
  int ctrl_alloc_of[int];
  bit ctrl_on;
  longint unsigned ctrl_next_line = 64'h0000_00c0_0000_0000;
  int ctrl_next_tag = 1;
  int ctrl_stale_refills;

  // Port record, taken after the models have sampled the cycle
  always begin
    @(negedge clk);
    #2;
    if (ctrl_on) ctrl_record();
  end

  function automatic void ctrl_record();
    ctrl_port_t p;
    p.in_reset = rst_n !== 1'b1;
    p.since_reset = since_reset;
    p.alloc_valid = rq_lsu_alloc_valid;
    p.alloc_ready = rq_lsu_alloc_ready;
    p.alloc_kind = rq_lsu_alloc_kind;
    p.alloc_lq_idx = rq_lsu_alloc_lq_idx;
    p.alloc_sq_idx = rq_lsu_alloc_sq_idx;
    p.ld_valid = rq_lsu_ld_valid;
    p.ld_kill = rq_lsu_ld_kill;
    p.ld_lq_idx = rq_lsu_ld_lq_idx;
    p.st_valid = rq_lsu_st_valid;
    p.st_kill = rq_lsu_st_kill;
    p.st_sq_idx = rq_lsu_st_sq_idx;
    p.cmt_loads = rq_lsu_cmt_loads;
    p.cmt_stores = rq_lsu_cmt_stores;
    p.br_valid = rq_lsu_br_valid;
    p.br_mispredict = rq_lsu_br_mispredict;
    p.flush = rq_lsu_flush;
    p.slot_free = rq_lsu_ld_slot_free;
    p.cancel_valid = rq_lsu_cancel_valid;
    p.cancel_tag = rq_lsu_cancel_tag;
    p.wake_valid = rq_lsu_wake_valid;
    p.wake_tag = rq_lsu_wake_tag;
    p.wb_valid = rq_lsu_wb_valid;
    p.wb_tag = rq_lsu_wb_tag;
    p.wb_data = rq_lsu_wb_data;
    p.ld_cmp_valid = rq_lsu_ld_cmp_valid;
    p.ld_cmp_rob_id = rq_lsu_ld_cmp_rob_id;
    p.ld_cmp_cause = rq_lsu_ld_cmp_cause;
    p.ld_cmp_addr = rq_lsu_ld_cmp_addr;
    p.st_cmp_valid = rq_lsu_st_cmp_valid;
    p.st_cmp_rob_id = rq_lsu_st_cmp_rob_id;
    p.st_cmp_cause = rq_lsu_st_cmp_cause;
    p.st_cmp_addr = rq_lsu_st_cmp_addr;
    p.fn_cmp_valid = rq_lsu_fn_cmp_valid;
    p.fn_cmp_rob_id = rq_lsu_fn_cmp_rob_id;
    p.dc_req_valid = rq_lsu_dc_req_valid;
    p.dc_req_addr = rq_lsu_dc_req_addr;
    p.dc_st_valid = rq_lsu_dc_st_valid;
    p.dc_st_ready = rq_lsu_dc_st_ready;
    p.dc_st_addr = rq_lsu_dc_st_addr;
    p.dc_st_mask = rq_lsu_dc_st_mask;
    p.dc_st_data = rq_lsu_dc_st_data;
    p.evt_fwd = rq_lsu_evt_fwd;
    p.evt_retry = rq_lsu_evt_retry;
    p.evt_fence_hold = rq_lsu_evt_fence_hold;
    p.evt_stall_lq = rq_lsu_evt_stall_lq;
    p.evt_stall_sq = rq_lsu_evt_stall_sq;
    p.evt_stall_fq = rq_lsu_evt_stall_fq;
    p.outputs = control_outputs();
    p.committed_prog = u_core.committed_prog;
    ctrl_log[cycle] = p;

    foreach (u_core.rob[i]) begin
      int uid;
      uid = u_core.rob[i];
      if (u_core.insts[uid].prog >= 0) begin
        ctrl_rob_of[u_core.insts[uid].prog] = u_core.insts[uid].rob_id;
        ctrl_alloc_of[u_core.insts[uid].prog] = u_core.insts[uid].alloc_cycle;
      end
    end
  endfunction

  // Log queries

  function automatic bit ctrl_match(string what, longint key, int c);
    ctrl_port_t p;
    if (!ctrl_log.exists(c)) return 0;
    p = ctrl_log[c];
    case (what)
      "cancel": return p.cancel_valid === 1'b1 && (key < 0 || p.cancel_tag == key);
      "wake": return p.wake_valid === 1'b1 && (key < 0 || p.wake_tag == key);
      "wb": return p.wb_valid === 1'b1 && (key < 0 || p.wb_tag == key);
      "ld_cmp": return p.ld_cmp_valid === 1'b1 && (key < 0 || p.ld_cmp_rob_id == key);
      "st_cmp": return p.st_cmp_valid === 1'b1 && (key < 0 || p.st_cmp_rob_id == key);
      "fn_cmp": return p.fn_cmp_valid === 1'b1 && (key < 0 || p.fn_cmp_rob_id == key);
      "req": return p.dc_req_valid === 1'b1 && (key < 0 || p.dc_req_addr == key);
      "write": return p.dc_st_valid === 1'b1 && p.dc_st_ready && (key < 0 || p.dc_st_addr == key);
      "offer": return p.dc_st_valid !== 1'b0;
      "fwd": return p.evt_fwd === 1'b1;
      "retry": return p.evt_retry === 1'b1;
      "fence_hold": return p.evt_fence_hold === 1'b1;
      "load_a": return p.ld_valid && !p.ld_kill && (key < 0 || p.ld_lq_idx == key);
      "store_a": return p.st_valid && !p.st_kill && (key < 0 || p.st_sq_idx == key);
      "alloc": return p.alloc_valid[0] && p.alloc_ready === 1'b1;
      "flush": return p.flush;
      "mispredict": return p.br_valid && p.br_mispredict;
      default: begin
        fail({"unknown log query ", what});
        return 0;
      end
    endcase
  endfunction

  // first cycle in [first, last] that matches, or -1
  function automatic int ctrl_find(string what, longint key, int first, int last);
    for (int c = first; c <= last; c++) if (ctrl_match(what, key, c)) return c;
    return -1;
  endfunction

  function automatic int ctrl_count(string what, longint key, int first, int last);
    int n;
    n = 0;
    for (int c = first; c <= last; c++) if (ctrl_match(what, key, c)) n++;
    return n;
  endfunction

  function automatic int ctrl_commit_cycle(int index, int first);
    for (int c = first; c <= cycle; c++) if (ctrl_log.exists(c) && ctrl_log[c].committed_prog >= index) return c;
    return -1;
  endfunction

  // cycle in which the cache took a program store
  function automatic int ctrl_write_cycle(int index, int first);
    int committed;
    committed = ctrl_commit_cycle(index, first);
    if (committed < 0) return -1;
    return ctrl_find("write", dw_of(u_core.prog[index].addr), committed + 1, cycle);
  endfunction

  function automatic string ctrl_results(int c);
    if (!ctrl_log.exists(c)) return "nothing logged";
    return $sformatf("cycle %0d: cancel %b tag %0d, wakeup %b tag %0d, writeback %b tag %0d", c,
                     ctrl_log[c].cancel_valid, ctrl_log[c].cancel_tag, ctrl_log[c].wake_valid, ctrl_log[c].wake_tag,
                     ctrl_log[c].wb_valid, ctrl_log[c].wb_tag);
  endfunction

  function automatic int ctrl_max(int a, int b);
    return a > b ? a : b;
  endfunction

  // Program helpers

  function automatic longint unsigned ctrl_line();
    ctrl_next_line += 64'h1000;
    return ctrl_next_line;
  endfunction

  function automatic int ctrl_tag();
    ctrl_next_tag = ctrl_next_tag % 127 + 1;
    return ctrl_next_tag;
  endfunction

  function automatic longint unsigned ctrl_data();
    return {$urandom, $urandom};
  endfunction

  function automatic int ctrl_uid(int index);
    foreach (u_core.rob[i]) if (u_core.insts[u_core.rob[i]].prog == index) return u_core.rob[i];
    return -1;
  endfunction

  // the incarnation of a program op that was killed in cycle c
  function automatic int ctrl_killed_uid(int index, int c);
    foreach (u_core.insts[uid])
      if (u_core.insts[uid].prog == index && u_core.insts[uid].killed && u_core.insts[uid].kill_cycle == c) return uid;
    return -1;
  endfunction

  function automatic int ctrl_rob(int uid);
    return int'(u_core.insts[uid].rob_id);
  endfunction

  function automatic int ctrl_push_load(longint unsigned addr, bit [1:0] size, bit is_signed, int tag, bit held,
                                        int delay = 0);
    int index;
    index = u_core.push_load(addr, size, is_signed, tag);
    u_core.prog[index].held = held;
    u_core.prog[index].delay = delay;
    return index;
  endfunction

  function automatic int ctrl_push_store(longint unsigned addr, bit [1:0] size, longint unsigned data, bit held,
                                         int delay = 0);
    int index;
    index = u_core.push_store(addr, size, data);
    u_core.prog[index].held = held;
    u_core.prog[index].delay = delay;
    return index;
  endfunction

  function automatic void ctrl_release(int uid);
    if (uid >= 0 && u_core.insts.exists(uid)) u_core.insts[uid].held = 0;
  endfunction

  // Timing helpers. ctrl_until(c) returns after cycle c-1 has been sampled,
  // so knobs set then act in cycle c.

  task automatic ctrl_step();
    @(negedge clk);
    #3;
  endtask

  task automatic ctrl_until(int c);
    if (cycle >= c) fail($sformatf("stimulus meant for cycle %0d comes too late", c));
    while (cycle < c - 1) ctrl_step();
  endtask

  task automatic ctrl_wait_uid(int index, output int uid, input int limit = 300);
    int first;
    first = cycle;
    uid = ctrl_uid(index);
    while (uid < 0) begin
      if (cycle - first > limit) begin
        fail($sformatf("program op %0d not allocated after %0d cycles", index, limit));
        return;
      end
      ctrl_step();
      uid = ctrl_uid(index);
    end
  endtask

  task automatic ctrl_wait_taken(int index, output int uid, input int limit = 300);
    int first;
    first = cycle;
    ctrl_wait_uid(index, uid, limit);
    if (uid < 0) return;
    while (!u_core.insts[uid].taken) begin
      if (cycle - first > limit) begin
        fail($sformatf("program op %0d not issued after %0d cycles", index, limit));
        uid = -1;
        return;
      end
      ctrl_step();
      if (!u_core.insts.exists(uid) || u_core.insts[uid].killed) begin
        fail($sformatf("program op %0d killed before it issued", index));
        uid = -1;
        return;
      end
    end
  endtask

  task automatic ctrl_wait_commit(int index, int limit = 3000);
    int first;
    first = cycle;
    while (u_core.committed_prog < index) begin
      if (cycle - first > limit) begin
        fail($sformatf("program op %0d not committed after %0d cycles", index, limit));
        u_core.show_head();
        return;
      end
      ctrl_step();
    end
  endtask

  task automatic ctrl_wait_done(int limit = 3000);
    wait_done(limit);
    ctrl_step();
    if (u_cache.scripted.size() != 0) begin
      fail($sformatf("%0d scripted cache answers left unused", u_cache.scripted.size()));
      u_cache.scripted.delete();
    end
  endtask

  // A mispredict of the branch, or a flush, in the next cycle
  function automatic void ctrl_kill_next(bit by_flush, int branch_uid);
    if (by_flush) u_core.flush_rate = 1;
    else if (branch_uid >= 0 && u_core.insts.exists(branch_uid)) begin
      u_core.insts[branch_uid].resolve_cycle = cycle + 1;
      u_core.insts[branch_uid].p.mispredict = 1;
    end else fail("no branch to mispredict");
  endfunction

  // Quiet, deterministic core and cache: every load hits unless scripted,
  // ops issue as soon as they may, and the core commits at once.
  task automatic ctrl_setup();
    quiet();
    all_hits();
    u_core.generate_ops = 0;
    u_core.alloc_pct = 100;
    u_core.bundle_stop_pct = 0;
    u_core.issue_delay_max = 0;
    u_core.issue_oldest_pct = 100;
    u_core.load_issue_pct = 100;
    u_core.store_issue_pct = 100;
    u_core.commit_pct = 100;
    u_core.wb_commit_pct = 100;
    u_core.resolve_pct = 100;
    u_core.resolve_delay_min = 2;
    u_core.resolve_delay_max = 2;
    u_core.ignored_bundle_pct = 0;
    u_core.stale_mask_pct = 0;
    u_core.flush_alloc_pct = 100;
    u_cache.st_ready_pct = 100;
    u_cache.refill_min = 4;
    u_cache.refill_max = 4;
    ctrl_on = 1;
    start();
    ctrl_step();
  endtask

  // Fence completion from allocation, older commits and store writes, in
  // program order and at most one a cycle, for program ops first to last.
  function automatic void ctrl_check_fences(int first, int last, int from, string name);
    int previous;
    int last_load;
    int last_store;
    previous = -1;
    last_load = -1;
    last_store = -1;
    for (int i = first; i <= last; i++) begin
      if (u_core.prog[i].kind == OP_LOAD) last_load = i;
      else if (u_core.prog[i].kind == OP_STORE) last_store = i;
      else if (u_core.prog[i].kind == OP_FENCE) begin
        bit [3:0] bits;
        int wanted;
        int seen;
        int rob;
        int alloc;
        int count;
        if (!ctrl_rob_of.exists(i)) begin
          fail($sformatf("%s: fence %0d was never allocated", name, i));
          continue;
        end
        bits = u_core.prog[i].fence;
        rob = ctrl_rob_of[i];
        alloc = ctrl_alloc_of[i];
        wanted = alloc + 2;
        if (previous >= 0) wanted = ctrl_max(wanted, previous + 1);
        if (bits[3] && last_load >= 0) begin
          if (ctrl_commit_cycle(last_load, from) < 0) fail($sformatf("%s: load %0d never commits", name, last_load));
          wanted = ctrl_max(wanted, ctrl_commit_cycle(last_load, from) + 1);
        end
        if (bits[2] && last_store >= 0) begin
          if (ctrl_write_cycle(last_store, from) < 0) fail($sformatf("%s: store %0d is never written", name, last_store));
          wanted = ctrl_max(wanted, ctrl_write_cycle(last_store, from) + 1);
        end
        seen = ctrl_find("fn_cmp", rob, alloc, cycle);
        count = ctrl_count("fn_cmp", rob, alloc, cycle);
        if (seen != wanted)
          fail($sformatf("%s: fence %0d (bits %b, id %0d, allocated in %0d) completes in cycle %0d, expected %0d",
                         name, i, bits, rob, alloc, seen, wanted));
        if (count != 1) fail($sformatf("%s: fence %0d (id %0d) completes %0d times", name, i, rob, count));
        previous = seen >= 0 ? seen : wanted;
      end
    end
  endfunction

  // Fences
  //
  // Each combination of the four bits, with an older store that the cache
  // takes late, an older load that misses and a younger load that a
  // successor-read bit holds while the fence waits.

  task automatic test_fence();
    ctrl_setup();
    for (int bits = 0; bits < 16; bits++) ctrl_fence_case(4'(bits));
  endtask

  task automatic ctrl_fence_case(bit [3:0] bits);
    string name;
    longint unsigned store_addr;
    longint unsigned miss_addr;
    longint unsigned load_addr;
    int store_index;
    int miss_index;
    int fence_index;
    int load_index;
    int fence_uid;
    int load_uid;
    int fence_rob;
    int load_rob;
    int load_tag;
    int first_cycle;
    int alloc;
    int load_a;
    int seen;
    int wanted;
    int done;

    name = $sformatf("fence %b%s", bits, bits == 4'b1111 ? " (as FENCE.TSO)" : "");
    first_cycle = cycle;
    store_addr = ctrl_line();
    miss_addr = ctrl_line();
    load_addr = ctrl_line();
    load_tag = ctrl_tag();

    u_cache.st_ready_pct = 0;
    u_cache.script(CTRL_MISS, 12);
    store_index = ctrl_push_store(store_addr, 2'd3, ctrl_data(), 0);
    miss_index = ctrl_push_load(miss_addr, 2'd3, 0, ctrl_tag(), 0);
    fence_index = u_core.push_fence(bits);
    load_index = ctrl_push_load(load_addr, 2'd3, 0, load_tag, 0, 1);

    ctrl_wait_uid(fence_index, fence_uid);
    if (fence_uid < 0) return;
    fence_rob = ctrl_rob(fence_uid);
    alloc = u_core.insts[fence_uid].alloc_cycle;
    ctrl_wait_taken(load_index, load_uid);
    if (load_uid < 0) return;
    load_rob = ctrl_rob(load_uid);
    load_a = u_core.insts[load_uid].a_cycle;

    // the cache takes the store six cycles after the missing load commits
    ctrl_wait_commit(miss_index);
    repeat (6) ctrl_step();
    u_cache.st_ready_pct = 100;
    ctrl_wait_done();

    // completion cycle, two after allocation at the earliest
    wanted = alloc + 2;
    if (bits[3]) wanted = ctrl_max(wanted, ctrl_commit_cycle(miss_index, first_cycle) + 1);
    if (bits[2]) wanted = ctrl_max(wanted, ctrl_write_cycle(store_index, first_cycle) + 1);
    seen = ctrl_find("fn_cmp", fence_rob, alloc, cycle);
    if (seen != wanted)
      fail($sformatf("%s: allocated in %0d, completes in %0d, expected %0d (load commit %0d, store write %0d)", name,
                     alloc, seen, wanted, ctrl_commit_cycle(miss_index, first_cycle), ctrl_write_cycle(store_index, first_cycle)));
    if (ctrl_count("fn_cmp", fence_rob, alloc, cycle) != 1)
      fail($sformatf("%s: %0d completions", name, ctrl_count("fn_cmp", fence_rob, alloc, cycle)));
    if (seen < 0) seen = wanted;

    // Younger load, held when its first M comes before the completion. It is
    // ready in the completion cycle, but not before the cycle after its W.
    done = ctrl_find("ld_cmp", load_rob, load_a + 2, cycle);
    if (bits[1] && load_a + 1 < seen) begin
      int ready;
      ready = ctrl_max(load_a + 3, seen);
      if (!ctrl_match("cancel", load_tag, load_a + 2))
        fail($sformatf("%s: younger load (A in %0d) held by the fence has no cancel in W", name, load_a));
      if (done == load_a + 2) fail($sformatf("%s: younger load completes in its held first pass", name));
      if (done < 0 || done < ready + 2 || done > ready + 4)
        fail($sformatf("%s: younger load completes in %0d, expected from %0d to %0d", name, done, ready + 2, ready + 4));
      else if (!ctrl_match("wake", load_tag, done) || !ctrl_match("wb", load_tag, done + 1))
        fail($sformatf("%s: retry of the younger load (tag %0d) completes in %0d without its wakeup and writeback (%s; %s)",
                       name, load_tag, done, ctrl_results(done), ctrl_results(done + 1)));
      if (load_a + 3 < seen && ctrl_find("fence_hold", -1, load_a + 3, seen - 1) < 0)
        fail($sformatf("%s: no fence-hold event while the younger load waits (%0d to %0d)", name, load_a + 3, seen - 1));
    end else begin
      if (ctrl_match("cancel", load_tag, load_a + 2))
        fail($sformatf("%s: younger load (A in %0d, fence done in %0d) is cancelled", name, load_a, seen));
      if (done != load_a + 2 || !ctrl_match("wb", load_tag, load_a + 3))
        fail($sformatf("%s: younger load (A in %0d) completes in %0d, expected %0d with writeback after", name, load_a,
                       done, load_a + 2));
    end
  endtask

  // Exceptions
  //
  // Misaligned and out-of-range loads and stores of every size. When both
  // hold, the misaligned cause wins.

  task automatic test_misalign();
    ctrl_setup();
    for (int size = 0; size < 4; size++) begin
      longint unsigned offset;
      longint unsigned high;
      offset = size == 1 ? 1 : size == 2 ? 2 : 5;
      high = 64'd1 << (40 + 7 * size);
      if (size != 0) begin
        ctrl_fault_load(ctrl_line() + offset, 2'(size), CAUSE_LD_MISALIGN, ctrl_tag());
        ctrl_fault_store(ctrl_line() + offset, 2'(size), CAUSE_ST_MISALIGN);
        ctrl_fault_load((ctrl_line() | high) + 1, 2'(size), CAUSE_LD_MISALIGN, ctrl_tag());
        ctrl_fault_store((ctrl_line() | high) + 1, 2'(size), CAUSE_ST_MISALIGN);
      end
      ctrl_fault_load(ctrl_line() | high, 2'(size), CAUSE_LD_FAULT, ctrl_tag());
      ctrl_fault_store(ctrl_line() | high, 2'(size), CAUSE_ST_FAULT);
    end

    // every address bit above the range, and a load without a destination
    ctrl_fault_load(ctrl_line() | 64'hffff_ff00_0000_0000, 2'd3, CAUSE_LD_FAULT, ctrl_tag());
    ctrl_fault_store(ctrl_line() | 64'hffff_ff00_0000_0000, 2'd3, CAUSE_ST_FAULT);
    ctrl_fault_load(ctrl_line() + 6, 2'd2, CAUSE_LD_MISALIGN, 0);
  endtask

  task automatic ctrl_fault_load(longint unsigned addr, bit [1:0] size, bit [3:0] cause, int tag);
    string name;
    int index;
    int uid;
    int rob;
    int a;
    name = $sformatf("faulting load of %0d bytes at %h", size_bytes(size), addr);
    index = ctrl_push_load(addr, size, 1, tag, 0);
    ctrl_wait_taken(index, uid);
    if (uid < 0) return;
    rob = ctrl_rob(uid);
    a = u_core.insts[uid].a_cycle;
    ctrl_wait_done();

    if (ctrl_match("req", -1, a + 1)) fail($sformatf("%s: cache request in M", name));
    if (!ctrl_match("cancel", tag, a + 2)) fail($sformatf("%s: no cancel of tag %0d in W", name, tag));
    if (!ctrl_match("ld_cmp", rob, a + 2)) begin
      fail($sformatf("%s: no completion in W", name));
    end else begin
      if (ctrl_log[a+2].ld_cmp_cause !== cause)
        fail($sformatf("%s: cause %0d, expected %0d", name, ctrl_log[a+2].ld_cmp_cause, cause));
      if (ctrl_log[a+2].ld_cmp_addr !== addr)
        fail($sformatf("%s: completion address %h", name, ctrl_log[a+2].ld_cmp_addr));
    end
    if (ctrl_find("wake", tag, a + 2, cycle) >= 0) fail($sformatf("%s: wakeup of tag %0d", name, tag));
    if (ctrl_find("wb", tag, a + 2, cycle) >= 0) fail($sformatf("%s: writeback of tag %0d", name, tag));
    if (ctrl_find("retry", -1, a, cycle) >= 0) fail($sformatf("%s: retried", name));
  endtask

  // An older load that misses keeps the faulting store from commit, so a
  // younger load to the same in-range doubleword runs first and must read
  // the cache.
  task automatic ctrl_fault_store(longint unsigned addr, bit [1:0] size, bit [3:0] cause);
    string name;
    longint unsigned alias_addr;
    longint unsigned memory;
    longint unsigned data;
    int store_index;
    int load_index;
    int store_uid;
    int load_uid;
    int store_rob;
    int load_tag;
    int store_a;
    int load_a;
    int first_cycle;

    name = $sformatf("faulting store of %0d bytes at %h", size_bytes(size), addr);
    first_cycle = cycle;
    alias_addr = addr & 64'h0000_00ff_ffff_fff8;
    memory = u_cache.read(dw_of(alias_addr));
    data = ctrl_data();
    load_tag = ctrl_tag();
    u_cache.script(CTRL_MISS, 12);
    void'(ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 0));
    store_index = ctrl_push_store(addr, size, data, 0);
    load_index = ctrl_push_load(alias_addr, 2'd3, 0, load_tag, 0);
    ctrl_wait_taken(store_index, store_uid);
    if (store_uid < 0) return;
    store_rob = ctrl_rob(store_uid);
    store_a = u_core.insts[store_uid].a_cycle;
    ctrl_wait_taken(load_index, load_uid);
    if (load_uid < 0) return;
    load_a = u_core.insts[load_uid].a_cycle;
    ctrl_wait_done();

    if (!ctrl_match("st_cmp", store_rob, store_a + 2)) begin
      fail($sformatf("%s: no completion in A+2", name));
    end else begin
      if (ctrl_log[store_a+2].st_cmp_cause !== cause)
        fail($sformatf("%s: cause %0d, expected %0d", name, ctrl_log[store_a+2].st_cmp_cause, cause));
      if (ctrl_log[store_a+2].st_cmp_addr !== addr)
        fail($sformatf("%s: completion address %h", name, ctrl_log[store_a+2].st_cmp_addr));
    end
    if (ctrl_find("write", dw_of(alias_addr), first_cycle, cycle) >= 0)
      fail($sformatf("%s: written to the cache in cycle %0d", name, ctrl_find("write", dw_of(alias_addr), first_cycle, cycle)));
    if (load_a < store_a || load_a > store_a + 1)
      fail($sformatf("%s: younger load in A in %0d, store in %0d, so the case was not run", name, load_a, store_a));
    else if (ctrl_match("fwd", -1, load_a + 2) || !ctrl_match("wb", load_tag, load_a + 3))
      fail($sformatf("%s: younger load at %h forwards or has no writeback in %0d", name, alias_addr, load_a + 3));
    else if (ctrl_log[load_a+3].wb_data !== memory)
      fail($sformatf("%s: younger load at %h reads %h, memory holds %h", name, alias_addr, ctrl_log[load_a+3].wb_data,
                     memory));
  endtask

  // Mispredict and flush in every stage of a load and of a store
  //
  // Program per case: two stores that commit and wait for the cache, an
  // unresolved branch that keeps younger ops uncommitted, the victim and, for
  // a store, a younger load to the same doubleword. After the kill the
  // victim is fetched again with a new tag and address (load) or new data
  // (store), so any output or forward of the killed op stands out.

  task automatic test_mispredict();
    ctrl_kill_stages(0);
  endtask

  task automatic test_flush();
    ctrl_kill_stages(1);
  endtask

  task automatic ctrl_kill_stages(bit by_flush);
    ctrl_setup();
    u_core.resolve_delay_min = 100000;
    u_core.resolve_delay_max = 100000;
    for (int stage = STAGE_ALLOC; stage <= STAGE_PORT; stage++) ctrl_kill_case(by_flush, 0, stage);
    for (int stage = STAGE_ALLOC; stage <= STAGE_PORT; stage++)
      if (stage != STAGE_WB && stage != STAGE_READY) ctrl_kill_case(by_flush, 1, stage);
  endtask

  function automatic string ctrl_stage_name(int stage);
    case (stage)
      STAGE_ALLOC: return "its allocation slot";
      STAGE_A: return "A";
      STAGE_M: return "M";
      STAGE_W: return "W";
      STAGE_WB: return "WB";
      STAGE_WAIT: return "the queue, waiting";
      STAGE_READY: return "the queue, ready to retry";
      default: return "the port, arriving in A in the next cycle";
    endcase
  endfunction

  task automatic ctrl_kill_case(bit by_flush, bit is_store, int stage);
    string name;
    longint unsigned drain_addr[2];
    longint unsigned drain_data[2];
    longint unsigned addr;
    longint unsigned new_addr;
    longint unsigned memory;
    longint unsigned old_data;
    int drain_index[2];
    int branch_index;
    int victim_index;
    int witness_index;
    int branch_uid;
    int victim_uid;
    int witness_uid;
    int new_uid;
    int killed_uid;
    int victim_rob;
    int victim_idx;
    int witness_idx;
    int victim_tag;
    int first_tag;
    int witness_tag;
    int first_cycle;
    int a;
    int c;
    int last;

    name = $sformatf("%s with a %s in %s", by_flush ? "flush" : "mispredict", is_store ? "store" : "load",
                     ctrl_stage_name(stage));
    first_cycle = cycle;
    a = -1;
    victim_uid = -1;
    witness_uid = -1;
    witness_index = -1;
    victim_idx = -1;
    witness_idx = -1;
    addr = ctrl_line() + 8;
    new_addr = ctrl_line() + 16;
    memory = u_cache.read(dw_of(addr));
    old_data = ctrl_data();
    victim_tag = ctrl_tag();
    first_tag = ctrl_tag();
    witness_tag = ctrl_tag();

    // committed stores held back by the cache
    u_cache.st_ready_pct = 0;
    for (int k = 0; k < 2; k++) begin
      drain_addr[k] = ctrl_line();
      drain_data[k] = ctrl_data();
      drain_index[k] = ctrl_push_store(drain_addr[k], 2'd3, drain_data[k], 0);
    end
    branch_index = u_core.push_branch(0);
    if (stage != STAGE_ALLOC) begin
      if (is_store) begin
        victim_index = ctrl_push_store(addr, 2'd3, old_data, 1);
        witness_index = ctrl_push_load(addr, 2'd3, 0, first_tag, 1);
      end else victim_index = ctrl_push_load(addr, 2'd3, 1, victim_tag, 1);
      ctrl_wait_uid(victim_index, victim_uid);
      if (victim_uid < 0) return;
    end
    ctrl_wait_commit(drain_index[1]);
    ctrl_wait_uid(branch_index, branch_uid);
    if (branch_uid < 0) return;
    ctrl_step();

    // victim in place and the kill
    case (stage)
      STAGE_ALLOC, STAGE_PORT: begin
        c = cycle + 2;
        ctrl_until(c);
        if (stage == STAGE_ALLOC) begin
          if (is_store) begin
            victim_index = ctrl_push_store(addr, 2'd3, old_data, 1);
            witness_index = ctrl_push_load(addr, 2'd3, 0, first_tag, 1);
          end else victim_index = ctrl_push_load(addr, 2'd3, 1, victim_tag, 1);
        end
        ctrl_kill_next(by_flush, branch_uid);
      end
      default: begin
        a = cycle + 2;
        if (stage == STAGE_WAIT && !is_store) u_cache.script(CTRL_MISS, 40);
        if (stage == STAGE_READY) u_cache.script(CTRL_NACK);
        c = stage == STAGE_WAIT ? a + 6 : stage == STAGE_READY ? a + 4 : a + stage - STAGE_A;
        ctrl_until(a);
        ctrl_release(victim_uid);
        if (c == a) ctrl_kill_next(by_flush, branch_uid);
        else begin
          ctrl_until(c);
          ctrl_kill_next(by_flush, branch_uid);
        end
      end
    endcase

    // fetched again with a new tag and address, or new data
    ctrl_until(c + 1);
    u_core.flush_rate = 0;
    if (stage == STAGE_PORT) u_core.zombie_pct = 100;
    killed_uid = ctrl_killed_uid(victim_index, c);
    victim_rob = -1;
    if (killed_uid < 0) begin
      fail($sformatf("%s: victim not killed in cycle %0d", name, c));
    end else begin
      victim_rob = ctrl_rob(killed_uid);
      victim_idx = is_store ? u_core.insts[killed_uid].sq_idx : u_core.insts[killed_uid].lq_idx;
      if (stage == STAGE_ALLOC && u_core.insts[killed_uid].alloc_cycle != c)
        fail($sformatf("%s: victim allocated in cycle %0d, meant %0d", name, u_core.insts[killed_uid].alloc_cycle, c));
      if (a >= 0 && u_core.insts[killed_uid].a_cycle != a)
        fail($sformatf("%s: victim in A in cycle %0d, meant %0d", name, u_core.insts[killed_uid].a_cycle, a));
    end
    if (witness_index >= 0) begin
      witness_uid = ctrl_killed_uid(witness_index, c);
      if (witness_uid >= 0) witness_idx = u_core.insts[witness_uid].lq_idx;
    end
    if (is_store) begin
      u_core.prog[victim_index].data = ctrl_data();
      u_core.prog[witness_index].tag = witness_tag;
      u_core.prog[witness_index].held = 0;
    end else begin
      u_core.prog[victim_index].tag = ctrl_tag();
      u_core.prog[victim_index].addr = new_addr;
      u_core.prog[victim_index].held = 0;
    end
    u_cache.st_ready_pct = 50;
    ctrl_until(c + 2);
    u_core.zombie_pct = 0;
    if (!(by_flush ? ctrl_match("flush", -1, c) : ctrl_match("mispredict", -1, c)))
      fail($sformatf("%s: no %s in cycle %0d", name, by_flush ? "flush" : "mispredict", c));
    if (stage == STAGE_PORT && !ctrl_match(is_store ? "store_a" : "load_a", victim_idx, c + 1))
      fail($sformatf("%s: killed op not on the port in cycle %0d, so the case was not run", name, c + 1));

    // allocation resumes at once into the rolled-back entries
    if (!ctrl_match("alloc", -1, c + 1)) fail($sformatf("%s: no allocation in cycle %0d", name, c + 1));
    new_uid = ctrl_uid(victim_index);
    if (new_uid < 0) fail($sformatf("%s: victim not fetched again in cycle %0d", name, c + 1));
    else if (stage != STAGE_ALLOC && victim_idx >= 0 &&
             (is_store ? u_core.insts[new_uid].sq_idx : u_core.insts[new_uid].lq_idx) != victim_idx)
      fail($sformatf("%s: victim fetched again gets entry %0d, expected %0d", name,
                     is_store ? u_core.insts[new_uid].sq_idx : u_core.insts[new_uid].lq_idx, victim_idx));
    if (is_store && stage != STAGE_ALLOC && witness_idx >= 0) begin
      int again;
      again = ctrl_uid(witness_index);
      if (again >= 0 && u_core.insts[again].lq_idx != witness_idx)
        fail($sformatf("%s: younger load fetched again gets entry %0d, expected %0d", name,
                       u_core.insts[again].lq_idx, witness_idx));
    end

    // a flushed branch comes back and resolves
    if (by_flush) begin
      int uid;
      uid = ctrl_uid(branch_index);
      if (uid >= 0) u_core.insts[uid].resolve_cycle = cycle + 2;
      else fail($sformatf("%s: branch not fetched again", name));
    end

    // the store goes only after the younger load has read
    if (is_store) begin
      int first;
      first = cycle;
      ctrl_wait_uid(witness_index, witness_uid);
      while (witness_uid >= 0 && u_core.insts.exists(witness_uid) && !u_core.insts[witness_uid].completed &&
             cycle - first < 300)
        ctrl_step();
      u_core.release_op(victim_index);
    end
    while (stage == STAGE_WAIT && cycle < a + 50) ctrl_step();
    ctrl_wait_done();
    last = cycle;

    // killed load: nothing after the kill but a writeback already owed
    if (!is_store) begin
      bit owed;
      owed = stage == STAGE_W || stage == STAGE_WB;
      if (ctrl_find("cancel", victim_tag, c + 1, last) >= 0 || ctrl_find("wake", victim_tag, c + 1, last) >= 0)
        fail($sformatf("%s: cancel or wakeup of the killed load after cycle %0d", name, c));
      if (ctrl_find("ld_cmp", victim_rob, c + 1, c + 3) >= 0)
        fail($sformatf("%s: completion of the killed load in cycle %0d", name, ctrl_find("ld_cmp", victim_rob, c + 1, c + 3)));
      if (ctrl_find("req", dw_of(addr), c + 1, last) >= 0)
        fail($sformatf("%s: cache request of the killed load in cycle %0d", name, ctrl_find("req", dw_of(addr), c + 1, last)));
      if (owed) begin
        if (!ctrl_match("wb", victim_tag, a + 3))
          fail($sformatf("%s: no writeback in cycle %0d of the pass that completed in %0d", name, a + 3, a + 2));
        else if (ctrl_log[a+3].wb_data !== memory)
          fail($sformatf("%s: writeback %h, memory holds %h", name, ctrl_log[a+3].wb_data, memory));
        if (ctrl_count("wb", victim_tag, first_cycle, last) != 1)
          fail($sformatf("%s: %0d writebacks of the killed load", name, ctrl_count("wb", victim_tag, first_cycle, last)));
      end else if (ctrl_find("wb", victim_tag, first_cycle, last) >= 0)
        fail($sformatf("%s: writeback of the killed load in cycle %0d", name, ctrl_find("wb", victim_tag, first_cycle, last)));
      if ((stage == STAGE_WAIT || stage == STAGE_READY) && ctrl_find("retry", -1, c + 1, last) >= 0)
        fail($sformatf("%s: retry in cycle %0d after the kill", name, ctrl_find("retry", -1, c + 1, last)));
    end

    // killed store: no completion after the kill, never written or forwarded
    if (is_store) begin
      int read;
      if (ctrl_find("st_cmp", victim_rob, c + 1, c + 3) >= 0)
        fail($sformatf("%s: completion of the killed store in cycle %0d", name, ctrl_find("st_cmp", victim_rob, c + 1, c + 3)));
      for (int k = first_cycle; k <= last; k++)
        if (ctrl_match("write", dw_of(addr), k) && ctrl_log[k].dc_st_data === old_data)
          fail($sformatf("%s: the killed store's data is written to the cache in cycle %0d", name, k));
      if (ctrl_find("cancel", first_tag, first_cycle, last) >= 0 || ctrl_find("wb", first_tag, first_cycle, last) >= 0)
        fail($sformatf("%s: cancel or writeback of the killed younger load", name));
      read = ctrl_find("wb", witness_tag, c + 1, last);
      if (read < 0) fail($sformatf("%s: younger load fetched again has no writeback", name));
      else if (ctrl_log[read].wb_data !== memory)
        fail($sformatf("%s: younger load fetched again reads %h, memory holds %h%s", name, ctrl_log[read].wb_data,
                       memory, ctrl_log[read].wb_data === old_data ? " (the killed store's data)" : ""));
    end

    // committed stores drain after the kill
    for (int k = 0; k < 2; k++) begin
      int written;
      written = ctrl_find("write", dw_of(drain_addr[k]), first_cycle, last);
      if (written <= c)
        fail($sformatf("%s: committed store %0d written in cycle %0d, expected after %0d", name, k, written, c));
    end
  endtask

  // Reset in mid-traffic
  //
  // Random traffic with misses, fences and committed stores held back by the
  // cache, then a reset under random inputs. Refill notifications of lines
  // that loads waited for before the reset come again after it.

  task automatic test_reset_mid();
    ctrl_on = 1;
    u_core.fence_pct = 8;
    u_cache.refill_max = 40;
    u_core.generate_ops = 1;
    u_core.gen_limit = -1;
    start();
    ctrl_step();
    for (int round = 0; round < 3; round++) ctrl_reset_round(round);
    if (ctrl_stale_refills == 0) fail("no load waited for a refill at any reset, so no stale refill was sent");
    u_core.stop = 1;
    ctrl_wait_done(20000);
    show_counts();
  endtask

  task automatic ctrl_reset_round(int round);
    string name;
    bit [33:0] lines[$];
    int length;
    int first;
    int zero;
    int store_commit;

    name = $sformatf("reset %0d", round);
    repeat (200 + 100 * round) ctrl_step();

    // committed stores pile up before the reset
    u_cache.st_ready_pct = 0;
    repeat (10) ctrl_step();
    for (int wait_cycle = 0; wait_cycle < 300 && u_core.committed_stores.size() == 0; wait_cycle++) ctrl_step();
    if (u_core.committed_stores.size() == 0) fail($sformatf("%s: no committed store waits, so the case was not run", name));
    if (u_core.rob.size() == 0) fail($sformatf("%s: no op in flight, so the case was not run", name));
    foreach (u_cache.refills[i]) lines.push_back(u_cache.refills[i].line);

    length = round == 1 ? 1 : 3;
    first = cycle + 1;
    reset_noise = 1;
    reset_left = length;
    wait (since_reset == -1);
    wait (since_reset == 0);
    reset_noise = 0;
    zero = cycle;
    u_cache.st_ready_pct = 70;
    ctrl_step();

    // stale refills
    ctrl_stale_refills += lines.size();
    foreach (lines[i]) begin
      @(posedge clk);
      #2;
      if (!u_cache.refill_valid) begin
        u_cache.refill_valid = 1;
        u_cache.refill_line = lines[i];
      end
      ctrl_step();
    end
    repeat (100) ctrl_step();

    // outputs low in reset, ready and slot free from cycle 1
    for (int c = first; c < zero; c++)
      if (!ctrl_log.exists(c) || !ctrl_log[c].in_reset) fail($sformatf("%s: cycle %0d not in reset", name, c));
      else if (ctrl_log[c].outputs !== '0)
        fail($sformatf("%s: outputs %b in reset cycle %0d", name, ctrl_log[c].outputs, c));
    if (ctrl_log[zero].alloc_ready !== 1'b0 || ctrl_log[zero].slot_free !== 1'b0)
      fail($sformatf("%s: ready %b, slot free %b in cycle 0", name, ctrl_log[zero].alloc_ready,
                     ctrl_log[zero].slot_free));
    if (ctrl_log[zero+1].alloc_ready !== 1'b1 || ctrl_log[zero+1].slot_free !== 1'b1)
      fail($sformatf("%s: ready %b, slot free %b in cycle 1", name, ctrl_log[zero+1].alloc_ready,
                     ctrl_log[zero+1].slot_free));

    // nothing of the old ops comes out after the reset
    if (ctrl_find("fn_cmp", -1, zero, zero + 1) >= 0 || ctrl_find("ld_cmp", -1, zero, zero + 3) >= 0 ||
        ctrl_find("st_cmp", -1, zero, zero + 3) >= 0 || ctrl_find("cancel", -1, zero, zero + 3) >= 0 ||
        ctrl_find("wake", -1, zero, zero + 3) >= 0 || ctrl_find("wb", -1, zero, zero + 4) >= 0 ||
        ctrl_find("retry", -1, zero, zero + 2) >= 0 || ctrl_find("req", -1, zero, zero + 2) >= 0)
      fail($sformatf("%s: an output names an op from before the reset", name));
    store_commit = zero;
    while (store_commit < cycle && ctrl_log[store_commit].cmt_stores == 0) store_commit++;
    if (ctrl_find("offer", -1, zero, store_commit) >= 0)
      fail($sformatf("%s: store write offered in cycle %0d, before any store committed after the reset", name,
                     ctrl_find("offer", -1, zero, store_commit)));

    // first entries after the reset are 0
    ctrl_check_first_indices(name, zero);
  endtask

  function automatic void ctrl_check_first_indices(string name, int zero);
    bit load_seen;
    bit store_seen;
    load_seen = 0;
    store_seen = 0;
    for (int c = zero; c <= cycle && !(load_seen && store_seen); c++) begin
      if (!ctrl_log.exists(c) || !ctrl_log[c].alloc_valid[0] || ctrl_log[c].alloc_ready !== 1'b1) continue;
      for (int s = 0; s < 4 && ctrl_log[c].alloc_valid[s]; s++) begin
        bit [1:0] kind;
        kind = ctrl_log[c].alloc_kind[2*s+:2];
        if (kind == KIND_LOAD && !load_seen) begin
          load_seen = 1;
          if (ctrl_log[c].alloc_lq_idx[5*s+:5] !== 5'd0)
            fail($sformatf("%s: first load after the reset gets entry %0d", name, ctrl_log[c].alloc_lq_idx[5*s+:5]));
        end
        if (kind == KIND_STORE && !store_seen) begin
          store_seen = 1;
          if (ctrl_log[c].alloc_sq_idx[5*s+:5] !== 5'd0)
            fail($sformatf("%s: first store after the reset gets entry %0d", name, ctrl_log[c].alloc_sq_idx[5*s+:5]));
        end
      end
      break;
    end
  endfunction

  // First cycles after reset
  //
  // A bundle given in cycle 0 is not taken. The next one is taken in cycle 1,
  // its store is in A in cycle 2 and its load in cycle 3, the first cycle
  // that the slot rule allows. Its fence has nothing to wait for and
  // completes in cycle 3.

  task automatic test_reset_first();
    ctrl_setup();
    u_core.ignored_bundle_pct = 100;
    ctrl_first_access("reset when idle", 0, 0);
    ctrl_first_access("reset with flush, mispredict, refill and invalidate in cycle 0", 1, 0);
    ctrl_first_access("reset with a resolve, refill and invalidate in cycle 0", 2, 0);
    ctrl_first_access("reset in mid-traffic", 0, 1);
    ctrl_first_access("reset in mid-traffic with flush, mispredict, refill and invalidate in cycle 0", 1, 1);
  endtask

  // events: 0 none in cycle 0, 1 flush and mispredict, 2 correct resolve,
  // each with a refill and an invalidate of the first load's line
  task automatic ctrl_first_access(string name, int events, bit traffic);
    longint unsigned load_addr;
    longint unsigned store_addr;
    int load_tag;
    int zero;
    int load_idx;
    int store_idx;
    int bundle;
    int first_load;
    int first_store;
    bit has_fence;

    load_addr = ctrl_line();
    store_addr = ctrl_line();
    load_tag = ctrl_tag();

    // A committed store waits for the cache and is lost in the reset. The
    // ops behind the missing load are fetched again in cycle 1.
    if (traffic) begin
      u_cache.st_ready_pct = 0;
      u_cache.script(CTRL_MISS, 60);
      void'(ctrl_push_store(ctrl_line(), 2'd3, ctrl_data(), 0));
      void'(ctrl_push_load(load_addr, 2'd3, 0, ctrl_tag(), 0));
      void'(ctrl_push_store(ctrl_line(), 2'd3, ctrl_data(), 0));
      void'(u_core.push_fence(4'b1111));
      void'(ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 0));
      repeat (20) ctrl_step();
      if (u_core.committed_stores.size() == 0) fail($sformatf("%s: no committed store waits at the reset", name));
      u_cache.scripted.delete();
      u_core.stop = 1;
    end else begin
      ctrl_wait_done();
      u_core.stop = 1;
      void'(ctrl_push_store(store_addr, 2'd3, ctrl_data(), 0));
      void'(ctrl_push_load(load_addr, 2'd2, 1, load_tag, 0));
      void'(u_core.push_fence(4'b0001));
    end

    reset_left = 2;
    wait (since_reset == -1);
    u_core.stop = 0;
    u_cache.st_ready_pct = 100;
    wait (since_reset == 0);
    zero = cycle;

    // inputs that cycle 0 must ignore, driven over the models' values
    if (events != 0) begin
      #1;
      u_core.flush = events == 1;
      u_core.br_valid = 1;
      u_core.br_mispredict = events == 1;
      u_core.br_tag = 4'd3;
      u_cache.refill_valid = 1;
      u_cache.refill_line = line_of(load_addr);
      u_cache.inv_valid = 1;
      u_cache.inv_line = line_of(load_addr);
    end
    ctrl_step();
    ctrl_until(zero + 12);
    ctrl_wait_done();

    // cycle 0
    if (ctrl_log[zero].alloc_ready !== 1'b0 || ctrl_log[zero].slot_free !== 1'b0)
      fail($sformatf("%s: ready %b, slot free %b in cycle 0", name, ctrl_log[zero].alloc_ready,
                     ctrl_log[zero].slot_free));
    if (!ctrl_log[zero].alloc_valid[0]) fail($sformatf("%s: no bundle given in cycle 0", name));
    else if ({ctrl_log[zero].evt_stall_lq, ctrl_log[zero].evt_stall_sq, ctrl_log[zero].evt_stall_fq} !== 3'b111)
      fail($sformatf("%s: stall events %b for the bundle of cycle 0, expected 111", name,
                     {ctrl_log[zero].evt_stall_lq, ctrl_log[zero].evt_stall_sq, ctrl_log[zero].evt_stall_fq}));

    // cycle 1
    bundle = zero + 1;
    if (ctrl_log[bundle].alloc_ready !== 1'b1 || ctrl_log[bundle].slot_free !== 1'b1)
      fail($sformatf("%s: ready %b, slot free %b in cycle 1", name, ctrl_log[bundle].alloc_ready,
                     ctrl_log[bundle].slot_free));
    if (!ctrl_match("alloc", -1, bundle)) begin
      fail($sformatf("%s: no bundle taken in cycle 1", name));
      return;
    end
    first_load = -1;
    first_store = -1;
    has_fence = 0;
    for (int s = 0; s < 4 && ctrl_log[bundle].alloc_valid[s]; s++) begin
      bit [1:0] kind;
      kind = ctrl_log[bundle].alloc_kind[2*s+:2];
      if (kind == KIND_LOAD && first_load < 0) first_load = s;
      if (kind == KIND_STORE && first_store < 0) first_store = s;
      if (kind == KIND_FENCE) has_fence = 1;
    end
    if (first_load < 0 || first_store < 0) begin
      fail($sformatf("%s: bundle of cycle 1 lacks a load or a store, so the case was not run", name));
      return;
    end
    load_idx = int'(ctrl_log[bundle].alloc_lq_idx[5*first_load+:5]);
    store_idx = int'(ctrl_log[bundle].alloc_sq_idx[5*first_store+:5]);
    if (load_idx != 0 || store_idx != 0)
      fail($sformatf("%s: first load gets entry %0d and first store %0d, expected 0 and 0", name, load_idx, store_idx));

    // first accesses
    if (!ctrl_match("store_a", 0, zero + 2)) fail($sformatf("%s: store of entry 0 not in A in cycle 2", name));
    else if (!ctrl_match("st_cmp", -1, zero + 4)) fail($sformatf("%s: store has no completion in cycle 4", name));
    if (ctrl_match("load_a", -1, zero + 2)) fail($sformatf("%s: load in A in cycle 2", name));
    if (!ctrl_match("load_a", 0, zero + 3)) fail($sformatf("%s: load of entry 0 not in A in cycle 3", name));
    else if (!ctrl_match("req", -1, zero + 4) || !ctrl_match("ld_cmp", -1, zero + 5) || !ctrl_match("wb", -1, zero + 6))
      fail($sformatf("%s: load in A in cycle 3 without request in 4, completion in 5 and writeback in 6", name));
    if (!traffic && has_fence) begin
      int fence_done;
      fence_done = ctrl_find("fn_cmp", -1, zero, cycle);
      if (fence_done != zero + 3)
        fail($sformatf("%s: fence allocated in cycle 1 completes in cycle %0d, expected 3", name,
                       fence_done < 0 ? -1 : fence_done - zero));
    end
    if (ctrl_find("offer", -1, zero, zero + 4) >= 0)
      fail($sformatf("%s: store write offered in cycle %0d", name, ctrl_find("offer", -1, zero, zero + 4)));
  endtask

  // LR-1: flush in the cycle after a load's W, with the load committed in
  // the flush cycle. Its register write is still made.

  task automatic test_lr1_wb_flush();
    ctrl_setup();
    ctrl_lr1_case("first pass that hits", CTRL_HIT);
    ctrl_lr1_case("retry after a miss", CTRL_MISS);
    ctrl_lr1_case("retry after a nack", CTRL_NACK);
  endtask

  task automatic ctrl_lr1_case(string name, bit [1:0] answer);
    longint unsigned addr;
    longint unsigned value;
    int tag;
    int index;
    int younger;
    int uid;
    int rob;
    int a;
    int w;
    int first;

    addr = ctrl_line() + 4;
    tag = ctrl_tag();
    if (answer != CTRL_HIT) u_cache.script(answer, 3);
    index = ctrl_push_load(addr, 2'd2, 1, tag, 1);
    younger = ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 1);
    ctrl_wait_uid(younger, uid);
    ctrl_wait_uid(index, uid);
    if (uid < 0) return;
    rob = ctrl_rob(uid);
    a = cycle + 2;
    ctrl_until(a);
    ctrl_release(uid);

    // the pass that completes, then the flush
    first = cycle;
    w = -1;
    while (w < 0 && cycle - first < 200) begin
      ctrl_step();
      if (ctrl_match("ld_cmp", rob, cycle)) w = cycle;
    end
    if (w < 0) begin
      fail($sformatf("LR-1 %s: load never completes", name));
      return;
    end
    u_core.flush_rate = 1;
    ctrl_until(w + 2);
    u_core.flush_rate = 0;
    u_core.release_op(younger);
    ctrl_wait_done();

    value = extract(u_cache.read(dw_of(addr)), addr, 2'd2, 1);
    if (!ctrl_match("flush", -1, w + 1) || ctrl_log[w+1].cmt_loads == 0)
      fail($sformatf("LR-1 %s: no commit with flush in cycle %0d, so the case was not run", name, w + 1));
    if (!ctrl_match("wb", tag, w + 1))
      fail($sformatf("LR-1 %s: no writeback of tag %0d in the flush cycle (%s)", name, tag, ctrl_results(w + 1)));
    else if (ctrl_log[w+1].wb_data !== value)
      fail($sformatf("LR-1 %s: writeback %h, expected %h", name, ctrl_log[w+1].wb_data, value));
    if (answer == CTRL_HIT) begin
      if (w != a + 2) fail($sformatf("LR-1 %s: completes in %0d, expected %0d", name, w, a + 2));
    end else begin
      if (!ctrl_match("cancel", tag, a + 2)) fail($sformatf("LR-1 %s: no cancel of the first pass", name));
      if (!ctrl_match("wake", tag, w))
        fail($sformatf("LR-1 %s: no wakeup of tag %0d with the retry's completion (%s)", name, tag, ctrl_results(w)));
    end
  endtask

  // LR-2: bundles of four fences and fence-load-fence bundles while the fence
  // queue is partly full. Every fence completes once, in order.

  task automatic test_lr2_fence_bundle();
    int first;
    int last;
    int first_cycle;
    int index;
    int uid;
    ctrl_setup();
    u_core.ignored_bundle_pct = 100;
    first_cycle = cycle;
    first = u_core.prog.size();

    // a fence held by a load that misses
    u_cache.script(CTRL_MISS, 40);
    void'(ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 0));
    index = u_core.push_fence(4'b1011);
    ctrl_wait_uid(index, uid);

    // fence r,rw; fence rw,rw; lw; fence r,rw
    void'(u_core.push_fence(4'b1011));
    void'(u_core.push_fence(4'b1111));
    void'(ctrl_push_load(ctrl_line(), 2'd2, 1, ctrl_tag(), 0));
    index = u_core.push_fence(4'b1011);
    ctrl_wait_uid(index, uid);

    // four fences fill the queue
    void'(u_core.push_fence(4'b1111));
    void'(u_core.push_fence(4'b0011));
    void'(u_core.push_fence(4'b1100));
    index = u_core.push_fence(4'b1010);
    ctrl_wait_uid(index, uid);

    // fence-load-fence bundles wait for free entries
    for (int round = 0; round < 4; round++) begin
      void'(u_core.push_fence(4'b1011));
      void'(ctrl_push_load(ctrl_line(), 2'd3, round[0], ctrl_tag(), 0));
      void'(u_core.push_fence(round[1] ? 4'b1111 : 4'b0110));
      if (round[0]) void'(ctrl_push_store(ctrl_line(), 2'd3, ctrl_data(), 0));
      else void'(ctrl_push_load(ctrl_line(), 2'd1, 1, ctrl_tag(), 0));
    end
    for (int i = 0; i < 8; i++) void'(u_core.push_fence(4'($urandom)));
    last = u_core.prog.size() - 1;
    ctrl_wait_done(5000);

    if (u_core.committed_prog < last) fail($sformatf("LR-2: %0d of %0d ops committed", u_core.committed_prog - first + 1, last - first + 1));
    begin
      bit pair_bundle;
      bit four_bundle;
      pair_bundle = 0;
      four_bundle = 0;
      for (int c = first_cycle; c <= cycle; c++)
        if (ctrl_match("alloc", -1, c) && ctrl_log[c].alloc_valid == 4'b1111) begin
          if (ctrl_log[c].alloc_kind == 8'b10_00_10_10) pair_bundle = 1;
          if (ctrl_log[c].alloc_kind == 8'b10_10_10_10) four_bundle = 1;
        end
      if (!pair_bundle) fail("LR-2: the bundle fence, fence, load, fence was not taken in one cycle");
      if (!four_bundle) fail("LR-2: no bundle of four fences was taken");
    end
    begin
      bit stalled;
      stalled = 0;
      for (int c = first_cycle; c <= cycle; c++)
        if (ctrl_log.exists(c) && ctrl_log[c].alloc_valid[0] && ctrl_log[c].alloc_ready === 1'b0 &&
            ctrl_log[c].evt_stall_fq === 1'b1)
          stalled = 1;
      if (!stalled) fail("LR-2: allocation never stalled on the fence queue");
    end
    ctrl_check_fences(first, last, first_cycle, "LR-2");
  endtask

  // LR-3: a fence completes, or a store that a load waits for is written, in
  // each cycle around the load's A, M and W. A load that is held must still
  // retry, even when the fence or the store went while it was in M or W.

  task automatic test_lr3_fence_race();
    ctrl_setup();
    for (int offset = -1; offset <= 3; offset++) ctrl_race_case(0, offset);
    for (int offset = 0; offset <= 3; offset++) ctrl_race_case(1, offset);
  endtask

  // offset is the fence completion cycle, or the store's write cycle, less the load's A
  task automatic ctrl_race_case(bit by_store, int offset);
    string name;
    longint unsigned store_addr;
    longint unsigned load_addr;
    int store_index;
    int fence_index;
    int load_index;
    int load_uid;
    int fence_uid;
    int load_rob;
    int fence_rob;
    int load_tag;
    int a;
    int write;
    int ready;
    bit held;
    int done;
    int expect_write;

    name = $sformatf("LR-3 %s %0d cycles after the load's A", by_store ? "store written" : "fence completes", offset);
    store_addr = ctrl_line();
    load_addr = by_store ? store_addr : ctrl_line();
    load_tag = ctrl_tag();
    fence_index = -1;
    fence_rob = -1;

    u_cache.st_ready_pct = 0;
    store_index = ctrl_push_store(store_addr, by_store ? 2'd2 : 2'd3, ctrl_data(), 0);
    if (!by_store) fence_index = u_core.push_fence(4'b0110);
    load_index = ctrl_push_load(load_addr, 2'd3, 0, load_tag, 1);
    ctrl_wait_uid(load_index, load_uid);
    if (load_uid < 0) return;
    load_rob = ctrl_rob(load_uid);
    if (!by_store) begin
      ctrl_wait_uid(fence_index, fence_uid);
      if (fence_uid < 0) return;
      fence_rob = ctrl_rob(fence_uid);
    end
    ctrl_wait_commit(store_index);
    ctrl_step();

    // the write in cycle expect_write, the load in A in cycle a
    a = cycle + 4;
    expect_write = by_store ? a + offset : a + offset - 1;
    if (expect_write < a) begin
      ctrl_until(expect_write);
      u_cache.st_ready_pct = 100;
      ctrl_until(a);
      ctrl_release(load_uid);
    end else begin
      ctrl_until(a);
      ctrl_release(load_uid);
      ctrl_until(expect_write);
      u_cache.st_ready_pct = 100;
    end
    ctrl_wait_done();

    write = ctrl_write_cycle(store_index, a - 20);
    if (write != expect_write) fail($sformatf("%s: store written in %0d, meant %0d", name, write, expect_write));
    if (!ctrl_match("load_a", -1, a)) fail($sformatf("%s: load not in A in %0d", name, a));
    if (!by_store && !ctrl_match("fn_cmp", fence_rob, write + 1))
      fail($sformatf("%s: fence does not complete in %0d, the cycle after its store is written", name, write + 1));

    // A fence holds the load when it completes after the load's M, and the
    // load is ready from the completion cycle. A store holds it when it is
    // still in the queue in M, and the load is ready from the cycle after the
    // write. Neither makes it ready before the cycle after its W.
    held = by_store ? write >= a + 1 : write + 1 > a + 1;
    ready = ctrl_max(a + 3, write + 1);
    done = ctrl_find("ld_cmp", load_rob, a + 2, cycle);
    if (held) begin
      if (!ctrl_match("cancel", load_tag, a + 2)) fail($sformatf("%s: no cancel in W (%0d)", name, a + 2));
      if (done < 0) fail($sformatf("%s: load never completes", name));
      else if (done == a + 2) fail($sformatf("%s: load completes in its first pass", name));
      else if (done < ready + 2 || done > ready + 4)
        fail($sformatf("%s: ready in %0d, completes in %0d, expected from %0d to %0d", name, ready, done, ready + 2,
                       ready + 4));
      else if (!ctrl_match("wake", load_tag, done))
        fail($sformatf("%s: retry of tag %0d completes without its wakeup (%s)", name, load_tag, ctrl_results(done)));
    end else begin
      if (done != a + 2 || ctrl_match("cancel", load_tag, a + 2))
        fail($sformatf("%s: load completes in %0d, expected %0d without a cancel", name, done, a + 2));
    end
  endtask

  // LR-4: flush with a load and a store on the ports, so both arrive in A in
  // the next cycle while allocation hands their entries out again.

  task automatic test_lr4_flush_port();
    ctrl_setup();
    ctrl_port_case("full store", 2'd3);
    ctrl_port_case("partial store", 2'd2);
  endtask

  task automatic ctrl_port_case(string name, bit [1:0] store_size);
    longint unsigned addr;
    longint unsigned memory;
    longint unsigned old_data;
    int store_index;
    int load_index;
    int store_uid;
    int load_uid;
    int store_idx;
    int load_idx;
    int store_rob;
    int load_tag;
    int new_tag;
    int x;
    int first_cycle;
    int last;
    int read;

    name = {"LR-4 ", name};
    first_cycle = cycle;
    addr = ctrl_line() + 16;
    memory = u_cache.read(dw_of(addr));
    old_data = ctrl_data();
    load_tag = ctrl_tag();
    new_tag = ctrl_tag();

    store_index = ctrl_push_store(addr, store_size, old_data, 1);
    load_index = ctrl_push_load(addr, 2'd3, 0, load_tag, 1);
    ctrl_wait_uid(load_index, load_uid);
    ctrl_wait_uid(store_index, store_uid);
    if (load_uid < 0 || store_uid < 0) return;
    ctrl_step();
    store_idx = u_core.insts[store_uid].sq_idx;
    load_idx = u_core.insts[load_uid].lq_idx;
    store_rob = ctrl_rob(store_uid);

    // flush in x, both on the ports for x+1, the load fetched again at once
    x = cycle + 2;
    ctrl_until(x);
    u_core.flush_rate = 1;
    ctrl_until(x + 1);
    u_core.flush_rate = 0;
    u_core.zombie_pct = 100;
    u_core.prog[store_index].data = ctrl_data();
    u_core.prog[load_index].tag = new_tag;
    u_core.prog[load_index].held = 0;
    ctrl_until(x + 2);
    u_core.zombie_pct = 0;

    if (!ctrl_match("flush", -1, x)) fail($sformatf("%s: no flush in %0d", name, x));
    if (!ctrl_log[x+1].st_valid || ctrl_log[x+1].st_sq_idx != store_idx || !ctrl_log[x+1].ld_valid ||
        ctrl_log[x+1].ld_lq_idx != load_idx)
      fail($sformatf("%s: flushed store and load not both on the ports in %0d, so the case was not run", name, x + 1));
    if (!ctrl_match("alloc", -1, x + 1)) fail($sformatf("%s: no allocation in %0d", name, x + 1));
    begin
      int uid;
      uid = ctrl_uid(store_index);
      if (uid < 0 || u_core.insts[uid].sq_idx != store_idx)
        fail($sformatf("%s: store fetched again does not get entry %0d", name, store_idx));
      uid = ctrl_uid(load_index);
      if (uid < 0 || u_core.insts[uid].lq_idx != load_idx)
        fail($sformatf("%s: load fetched again does not get entry %0d", name, load_idx));
    end

    // the store goes once the load fetched again has read
    begin
      int first;
      first = cycle;
      while (ctrl_find("wb", new_tag, x + 1, cycle) < 0 && cycle - first < 300) ctrl_step();
    end
    u_core.release_op(store_index);
    ctrl_wait_done();
    last = cycle;

    if (ctrl_find("req", dw_of(addr), x + 2, x + 2) >= 0) fail($sformatf("%s: flushed load makes a request in %0d", name, x + 2));
    if (ctrl_find("st_cmp", store_rob, x + 1, x + 3) >= 0 || ctrl_find("ld_cmp", -1, x + 1, x + 3) >= 0)
      fail($sformatf("%s: completion of a flushed op", name));
    if (ctrl_find("cancel", load_tag, x + 1, last) >= 0 || ctrl_find("wb", load_tag, x + 1, last) >= 0)
      fail($sformatf("%s: cancel or writeback of the flushed load", name));
    for (int k = first_cycle; k <= last; k++)
      if (ctrl_match("write", dw_of(addr), k) && (ctrl_log[k].dc_st_data & 64'h0000_0000_ffff_ffff) ===
                                                     (old_data & 64'h0000_0000_ffff_ffff))
        fail($sformatf("%s: the flushed store's data is written to the cache in %0d", name, k));
    read = ctrl_find("wb", new_tag, x + 1, last);
    if (read < 0) fail($sformatf("%s: load fetched again has no writeback", name));
    else if (ctrl_log[read].wb_data !== memory)
      fail($sformatf("%s: load fetched again reads %h, memory holds %h", name, ctrl_log[read].wb_data, memory));
  endtask

  // LR-5: an older read fence held by a missing load, a younger write fence
  // with nothing to wait for, then enough fences to fill the queue.

  task automatic test_lr5_fence_order();
    int first;
    int last;
    int first_cycle;
    int read_fence;
    int write_fence;
    int read_done;
    int write_done;
    ctrl_setup();
    u_core.ignored_bundle_pct = 100;
    first_cycle = cycle;
    first = u_core.prog.size();

    u_cache.script(CTRL_MISS, 30);
    void'(ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 0));
    read_fence = u_core.push_fence(4'b1011);
    write_fence = u_core.push_fence(4'b0101);
    void'(u_core.push_fence(4'b0101));
    void'(u_core.push_fence(4'b0001));
    void'(u_core.push_fence(4'b0100));
    void'(u_core.push_fence(4'b1111));
    void'(u_core.push_fence(4'b0011));
    void'(ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 0));
    void'(u_core.push_fence(4'b0101));
    void'(u_core.push_fence(4'b1010));
    void'(u_core.push_fence(4'b0110));
    void'(u_core.push_fence(4'b1111));
    void'(ctrl_push_store(ctrl_line(), 2'd3, ctrl_data(), 0));
    void'(u_core.push_fence(4'b0100));
    void'(ctrl_push_load(ctrl_line(), 2'd3, 0, ctrl_tag(), 0));
    last = u_core.prog.size() - 1;
    ctrl_wait_done(5000);

    if (u_core.committed_prog < last) fail("LR-5: not every op committed");
    read_done = ctrl_rob_of.exists(read_fence) ? ctrl_find("fn_cmp", ctrl_rob_of[read_fence], first_cycle, cycle) : -1;
    write_done = ctrl_rob_of.exists(write_fence) ? ctrl_find("fn_cmp", ctrl_rob_of[write_fence], first_cycle, cycle) : -1;
    if (read_done < 0 || write_done != read_done + 1)
      fail($sformatf("LR-5: read fence completes in %0d and the younger write fence in %0d, expected one cycle later",
                     read_done, write_done));
    ctrl_check_fences(first, last, first_cycle, "LR-5");
  endtask

  // Named test, and whether the name is known
  task automatic ctrl_test(input string name, output bit known);
    known = 1;
    case (name)
      "fence": test_fence();
      "misalign": test_misalign();
      "mispredict": test_mispredict();
      "flush": test_flush();
      "reset_mid": test_reset_mid();
      "reset_first": test_reset_first();
      "lr1_wb_flush": test_lr1_wb_flush();
      "lr2_fence_bundle": test_lr2_fence_bundle();
      "lr3_fence_race": test_lr3_fence_race();
      "lr4_flush_port": test_lr4_flush_port();
      "lr5_fence_order": test_lr5_fence_order();
      default: known = 0;
    endcase
  endtask
