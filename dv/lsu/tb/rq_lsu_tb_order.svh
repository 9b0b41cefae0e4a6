// Directed tests of forwarding, violation reports, retries and queue limits

  localparam bit [1:0] ORDER_HIT = 2'd0;
  localparam bit [1:0] ORDER_MISS = 2'd1;
  localparam bit [1:0] ORDER_NACK = 2'd2;

  localparam longint unsigned ORDER_BASE = 64'h0000_0031_0000_0000;
  localparam longint unsigned ORDER_REGION = 64'h0000_0000_0001_0000;

  // ports of one cycle
  typedef struct {
    bit cancel;
    bit [6:0] cancel_tag;
    bit wake;
    bit [6:0] wake_tag;
    bit wb;
    bit [6:0] wb_tag;
    bit [63:0] wb_data;
    bit ld_cmp;
    bit [6:0] ld_cmp_rob;
    bit [3:0] ld_cmp_cause;
    bit st_cmp;
    bit [6:0] st_cmp_rob;
    bit fn_cmp;
    bit viol;
    bit [6:0] viol_rob;
    bit viol_st;
    bit viol_ld;
    bit fwd;
    bit miss_evt;
    bit nack_evt;
    bit retry;
    bit stall_lq;
    bit stall_sq;
    bit stall_fq;
    bit req;
    bit [36:0] req_dw;
    bit hit;
    bit miss;
    bit nack;
    bit refill;
    bit [33:0] refill_line;
    bit inv;
    bit [33:0] inv_line;
    bit remote;
    bit st_valid;
    bit st_take;
    bit [36:0] st_dw;
    bit [7:0] st_mask;
    bit ld_new;
    bit st_new;
    bit slot_free;
    bit alloc_ready;
    bit alloc_valid;
  } order_cycle_t;

  // what the core model knew of one op
  typedef struct {
    int prog;
    op_kind_t kind;
    longint unsigned addr;
    int rob;
    int tag;
    int lq;
    int sq;
    int alloc;
    int a;
  } order_op_t;

  // a load waiting to retry, rebuilt from the ports
  typedef struct {
    bit waiting;
    bit need_line;
    bit [33:0] line;
    int w;
    int ready;
  } order_wait_t;

  bit order_on;
  order_cycle_t order_log[int];
  order_op_t order_ops[int];

  function automatic void order_fail(string what);
    fail({test_name, ": ", what});
  endfunction

  function automatic longint unsigned order_region(int n);
    return ORDER_BASE + ORDER_REGION * longint'(n);
  endfunction

  // Recording

  function automatic void order_note_op(int uid);
    order_op_t op;
    if (!u_core.insts.exists(uid) || u_core.insts[uid].prog < 0) return;
    op.prog = u_core.insts[uid].prog;
    op.kind = u_core.insts[uid].p.kind;
    op.addr = u_core.insts[uid].p.addr;
    op.rob = int'(u_core.insts[uid].rob_id);
    op.tag = int'(u_core.insts[uid].tag);
    op.lq = u_core.insts[uid].lq_idx;
    op.sq = u_core.insts[uid].sq_idx;
    op.alloc = u_core.insts[uid].alloc_cycle;
    op.a = u_core.insts[uid].a_cycle;
    order_ops[uid] = op;
  endfunction

  function automatic void order_sample();
    order_cycle_t s;
    s.cancel = rq_lsu_cancel_valid === 1'b1;
    s.cancel_tag = rq_lsu_cancel_tag;
    s.wake = rq_lsu_wake_valid === 1'b1;
    s.wake_tag = rq_lsu_wake_tag;
    s.wb = rq_lsu_wb_valid === 1'b1;
    s.wb_tag = rq_lsu_wb_tag;
    s.wb_data = rq_lsu_wb_data;
    s.ld_cmp = rq_lsu_ld_cmp_valid === 1'b1;
    s.ld_cmp_rob = rq_lsu_ld_cmp_rob_id;
    s.ld_cmp_cause = rq_lsu_ld_cmp_cause;
    s.st_cmp = rq_lsu_st_cmp_valid === 1'b1;
    s.st_cmp_rob = rq_lsu_st_cmp_rob_id;
    s.fn_cmp = rq_lsu_fn_cmp_valid === 1'b1;
    s.viol = rq_lsu_viol_valid === 1'b1;
    s.viol_rob = rq_lsu_viol_rob_id;
    s.viol_st = rq_lsu_evt_viol_st === 1'b1;
    s.viol_ld = rq_lsu_evt_viol_ld === 1'b1;
    s.fwd = rq_lsu_evt_fwd === 1'b1;
    s.miss_evt = rq_lsu_evt_miss === 1'b1;
    s.nack_evt = rq_lsu_evt_nack === 1'b1;
    s.retry = rq_lsu_evt_retry === 1'b1;
    s.stall_lq = rq_lsu_evt_stall_lq === 1'b1;
    s.stall_sq = rq_lsu_evt_stall_sq === 1'b1;
    s.stall_fq = rq_lsu_evt_stall_fq === 1'b1;
    s.req = rq_lsu_dc_req_valid === 1'b1;
    s.req_dw = rq_lsu_dc_req_addr;
    s.hit = rq_lsu_dc_hit;
    s.miss = rq_lsu_dc_miss;
    s.nack = rq_lsu_dc_nack;
    s.refill = rq_lsu_dc_refill_valid;
    s.refill_line = rq_lsu_dc_refill_line;
    s.inv = rq_lsu_dc_inv_valid;
    s.inv_line = rq_lsu_dc_inv_line;
    s.remote = rq_tb_rw_valid;
    s.st_valid = rq_lsu_dc_st_valid === 1'b1;
    s.st_take = s.st_valid && rq_lsu_dc_st_ready;
    s.st_dw = rq_lsu_dc_st_addr;
    s.st_mask = rq_lsu_dc_st_mask;
    s.ld_new = rq_lsu_ld_valid && !rq_lsu_ld_kill;
    s.st_new = rq_lsu_st_valid && !rq_lsu_st_kill;
    s.slot_free = rq_lsu_ld_slot_free === 1'b1;
    s.alloc_ready = rq_lsu_alloc_ready === 1'b1;
    s.alloc_valid = rq_lsu_alloc_valid[0];
    order_log[cycle] = s;
    foreach (u_core.rob[i]) order_note_op(u_core.rob[i]);
    foreach (u_core.retire[i]) order_note_op(u_core.retire[i]);
  endfunction

  // after the core model's own sampling
  always @(negedge clk)
    if (order_on) begin
      #1;
      order_sample();
    end

  function automatic string order_show(int c);
    order_cycle_t s;
    string text;
    if (!order_log.exists(c)) return "nothing recorded";
    s = order_log[c];
    text = "";
    if (s.cancel) text = {text, $sformatf(", cancel tag %0d", s.cancel_tag)};
    if (s.ld_cmp) text = {text, $sformatf(", load completion rob %0d cause %0d", s.ld_cmp_rob, s.ld_cmp_cause)};
    if (s.wake) text = {text, $sformatf(", wakeup tag %0d", s.wake_tag)};
    if (s.wb) text = {text, $sformatf(", writeback tag %0d data %h", s.wb_tag, s.wb_data)};
    if (s.fwd) text = {text, ", forward event"};
    if (s.st_cmp) text = {text, $sformatf(", store completion rob %0d", s.st_cmp_rob)};
    if (s.viol)
      text = {text, $sformatf(", report rob %0d (store event %0d, load event %0d)", s.viol_rob, s.viol_st, s.viol_ld)};
    if (s.retry) text = {text, ", retry event"};
    if (s.req) text = {text, $sformatf(", request %h", s.req_dw)};
    if (s.st_take) text = {text, $sformatf(", store write taken %h mask %b", s.st_dw, s.st_mask)};
    if (text == "") return "nothing";
    return text.substr(2, text.len() - 1);
  endfunction

  // Program building

  function automatic int order_load(longint unsigned addr, bit [1:0] size, bit is_signed, bit held, int delay = 0,
                                    int tag = -1);
    prog_op_t op;
    op = make_load(addr, size, is_signed, tag);
    op.held = held;
    op.delay = delay;
    return u_core.push(op);
  endfunction

  function automatic int order_store(longint unsigned addr, bit [1:0] size, longint unsigned data, bit held,
                                     int delay = 0);
    prog_op_t op;
    op = make_store(addr, size, data);
    op.held = held;
    op.delay = delay;
    return u_core.push(op);
  endfunction

  // uid of the nth incarnation of a program op, -1 before allocation
  function automatic int order_uid(int index, int nth = 0);
    int seen;
    seen = 0;
    foreach (order_ops[uid])
      if (order_ops[uid].prog == index) begin
        if (seen == nth) return uid;
        seen++;
      end
    return -1;
  endfunction

  // doubleword after a store of size bytes of data at addr
  function automatic longint unsigned order_after(longint unsigned old, longint unsigned addr, bit [1:0] size,
                                                  longint unsigned data);
    return merge(old, byte_mask(addr, size), data << (8 * addr[2:0]));
  endfunction

  // Timing

  function automatic void order_setup();
    quiet();
    all_hits();
    u_core.alloc_pct = 100;
    u_core.bundle_stop_pct = 0;
    u_core.issue_delay_max = 0;
    u_core.issue_oldest_pct = 100;
    u_core.load_issue_pct = 100;
    u_core.store_issue_pct = 100;
    u_core.commit_pct = 100;
    u_core.tag_zero_pct = 0;
    u_core.ignored_bundle_pct = 0;
    u_core.stale_mask_pct = 0;
    u_cache.st_ready_pct = 100;
    u_cache.refill_min = 0;
    u_cache.refill_max = 0;
  endfunction

  task automatic order_begin();
    order_setup();
    order_on = 1;
    start();
  endtask

  // Knobs set on return apply to the drive of cycle c.
  task automatic order_goto(int c);
    if (cycle + 1 > c) begin
      order_fail($sformatf("testbench reached cycle %0d too late to drive cycle %0d", cycle + 1, c));
      return;
    end
    while (cycle + 1 < c) @(posedge clk);
  endtask

  task automatic order_release(int index, int c);
    order_goto(c);
    release_op(index);
  endtask

  task automatic order_wait_log(int c, int limit = 2000);
    int first;
    first = cycle;
    while (!order_log.exists(c)) begin
      if (finishing) return;
      if (cycle - first > limit) begin
        order_fail($sformatf("no port record of cycle %0d after %0d cycles", c, limit));
        return;
      end
      @(posedge clk);
    end
  endtask

  // allocated, with its queue index known
  task automatic order_wait_alloc(int index, int limit = 500);
    int first;
    first = cycle;
    forever begin
      int uid;
      uid = order_uid(index);
      if (uid >= 0 && !(order_ops[uid].kind == OP_LOAD && order_ops[uid].lq < 0) &&
          !(order_ops[uid].kind == OP_STORE && order_ops[uid].sq < 0))
        return;
      if (finishing) return;
      if (cycle - first > limit) begin
        order_fail($sformatf("program op %0d not allocated after %0d cycles", index, limit));
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic order_wait_issued(int index, int limit = 500);
    int first;
    first = cycle;
    forever begin
      int uid;
      uid = order_uid(index);
      if (uid >= 0 && order_ops[uid].a >= 0) return;
      if (finishing) return;
      if (cycle - first > limit) begin
        order_fail($sformatf("program op %0d not issued after %0d cycles", index, limit));
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic order_wait_committed_stores(int count, int limit = 500);
    int first;
    first = cycle;
    while (u_core.committed_stores.size() < count) begin
      if (finishing) return;
      if (cycle - first > limit) begin
        order_fail($sformatf("%0d of %0d stores committed after %0d cycles", u_core.committed_stores.size(), count,
                             limit));
        return;
      end
      @(posedge clk);
    end
  endtask

  // the remote writer's invalidate goes out in cycle c and its write lands at the end of c
  task automatic order_remote_at(longint unsigned addr, longint unsigned value, int c);
    order_goto(c);
    u_remote.seed(dw_of(addr), value);
  endtask

  // Checks

  function automatic void order_check_a(string what, int index, int c);
    int uid;
    uid = order_uid(index);
    if (uid < 0) order_fail($sformatf("%s: program op %0d was never allocated", what, index));
    else if (order_ops[uid].a != c)
      order_fail($sformatf("%s: %s rob %0d entered A in cycle %0d, the test put it there for cycle %0d", what,
                           kind_name(order_ops[uid].kind), order_ops[uid].rob, order_ops[uid].a, c));
  endfunction

  // a pass in A in cycle a that completes in W without a cancel, data in A+3
  function automatic void order_expect_pass(string what, int uid, int a, bit is_retry, longint unsigned value,
                                            bit by_forward);
    order_cycle_t w;
    order_cycle_t b;
    int tag;
    int rob;
    if (!order_log.exists(a + 3)) begin
      order_fail($sformatf("%s: no port record of cycle %0d", what, a + 3));
      return;
    end
    tag = order_ops[uid].tag;
    rob = order_ops[uid].rob;
    w = order_log[a+2];
    b = order_log[a+3];
    if (is_retry && !order_log[a].retry)
      order_fail($sformatf("%s: no retry event in cycle %0d, the A of the retry of load rob %0d", what, a, rob));
    if (!order_log[a+1].req || order_log[a+1].req_dw != dw_of(order_ops[uid].addr))
      order_fail($sformatf("%s: no cache request for %h in cycle %0d, the M of load rob %0d (seen: %s)", what,
                           dw_of(order_ops[uid].addr), a + 1, rob, order_show(a + 1)));
    if (w.cancel)
      order_fail($sformatf("%s: cancel of tag %0d in cycle %0d, the W of load rob %0d, which should complete", what,
                           w.cancel_tag, a + 2, rob));
    if (!w.ld_cmp || int'(w.ld_cmp_rob) != rob || w.ld_cmp_cause != 0)
      order_fail($sformatf("%s: no completion of load rob %0d in cycle %0d (W), seen: %s", what, rob, a + 2,
                           order_show(a + 2)));
    if (w.fwd != by_forward)
      order_fail($sformatf("%s: forward event %0d in cycle %0d (W of load rob %0d), expected %0d", what, w.fwd, a + 2,
                           rob, by_forward));
    if (is_retry && tag != 0 && !(w.wake && int'(w.wake_tag) == tag))
      order_fail($sformatf("%s: no wakeup of tag %0d in cycle %0d, the W of its retry, seen: %s", what, tag, a + 2,
                           order_show(a + 2)));
    if ((!is_retry || tag == 0) && w.wake)
      order_fail($sformatf("%s: wakeup of tag %0d in cycle %0d, expected none", what, w.wake_tag, a + 2));
    if (tag != 0 && !(b.wb && int'(b.wb_tag) == tag && b.wb_data == value))
      order_fail($sformatf("%s: expected writeback of tag %0d with %h in cycle %0d (A+3), seen: %s", what, tag, value,
                           a + 3, order_show(a + 3)));
    if (tag == 0 && b.wb)
      order_fail($sformatf("%s: writeback of tag %0d in cycle %0d for a load without destination", what, b.wb_tag,
                           a + 3));
  endfunction

  function automatic void order_expect_first(string what, int index, longint unsigned value, bit by_forward);
    int uid;
    uid = order_uid(index);
    if (uid < 0 || order_ops[uid].a < 0) begin
      order_fail($sformatf("%s: load %0d never entered A", what, index));
      return;
    end
    order_expect_pass(what, uid, order_ops[uid].a, 0, value, by_forward);
  endfunction

  function automatic void order_expect_cancel(string what, int index);
    int uid;
    int a;
    order_cycle_t w;
    uid = order_uid(index);
    if (uid < 0 || order_ops[uid].a < 0) begin
      order_fail($sformatf("%s: load %0d never entered A", what, index));
      return;
    end
    a = order_ops[uid].a;
    if (!order_log.exists(a + 2)) begin
      order_fail($sformatf("%s: no port record of cycle %0d", what, a + 2));
      return;
    end
    w = order_log[a+2];
    if (!w.cancel || int'(w.cancel_tag) != order_ops[uid].tag || w.ld_cmp || w.fwd || w.wake)
      order_fail($sformatf("%s: expected only the cancel of tag %0d in cycle %0d (W of load rob %0d), seen: %s", what,
                           order_ops[uid].tag, a + 2, order_ops[uid].rob, order_show(a + 2)));
  endfunction

  // first retry of a load from cycle from on, found by its request in M
  function automatic int order_retry_a(int uid, int from, int to);
    for (int c = from; c <= to; c++)
      if (order_log.exists(c + 1) && order_log[c].retry && order_log[c+1].req &&
          order_log[c+1].req_dw == dw_of(order_ops[uid].addr))
        return c;
    return -1;
  endfunction

  function automatic void order_expect_retry(string what, int index, int from, int expect_a, longint unsigned value,
                                             bit by_forward);
    int uid;
    int a;
    uid = order_uid(index);
    if (uid < 0) begin
      order_fail($sformatf("%s: load %0d was never allocated", what, index));
      return;
    end
    a = order_retry_a(uid, from, expect_a + 40);
    if (a != expect_a) begin
      order_fail($sformatf("%s: retry of load rob %0d entered A in cycle %0d, expected cycle %0d", what,
                           order_ops[uid].rob, a, expect_a));
      if (a < 0) return;
    end
    order_expect_pass(what, uid, a, 1, value, by_forward);
  endfunction

  function automatic void order_expect_report(string what, int c, int index, bit by_store);
    int uid;
    order_cycle_t s;
    uid = order_uid(index);
    if (!order_log.exists(c) || uid < 0) begin
      order_fail($sformatf("%s: no port record of cycle %0d", what, c));
      return;
    end
    s = order_log[c];
    if (!s.viol || int'(s.viol_rob) != order_ops[uid].rob)
      order_fail($sformatf("%s: expected the report of load rob %0d in cycle %0d, seen: %s", what, order_ops[uid].rob,
                           c, order_show(c)));
    else if (s.viol_st != by_store || s.viol_ld == by_store)
      order_fail($sformatf("%s: report of rob %0d with store event %0d and load event %0d, expected the %s search",
                           what, s.viol_rob, s.viol_st, s.viol_ld, by_store ? "store" : "load"));
  endfunction

  function automatic void order_expect_no_report(string what, int from, int to);
    for (int c = from; c <= to; c++)
      if (order_log.exists(c) && order_log[c].viol)
        order_fail($sformatf("%s: report of rob %0d in cycle %0d, expected none", what, order_log[c].viol_rob, c));
  endfunction

  function automatic void order_expect_store_done(string what, int index, int c);
    int uid;
    uid = order_uid(index);
    if (uid < 0 || !order_log.exists(c)) begin
      order_fail($sformatf("%s: no record of store %0d or of cycle %0d", what, index, c));
      return;
    end
    if (!order_log[c].st_cmp || int'(order_log[c].st_cmp_rob) != order_ops[uid].rob)
      order_fail($sformatf("%s: expected the completion of store rob %0d in cycle %0d (A+2), seen: %s", what,
                           order_ops[uid].rob, c, order_show(c)));
  endfunction

  // Forwarding

  task automatic order_fwd_one(string what, longint unsigned st_addr, bit [1:0] st_size, longint unsigned data,
                               longint unsigned ld_addr, bit [1:0] ld_size, bit is_signed, int gap,
                               bit [1:0] answer);
    int store;
    int load;
    int c;
    longint unsigned value;
    value = extract(order_after(u_cache.read(dw_of(ld_addr)), st_addr, st_size, data), ld_addr, ld_size, is_signed);
    store = order_store(st_addr, st_size, data, 1);
    load = order_load(ld_addr, ld_size, is_signed, 1);
    order_wait_alloc(store);
    order_wait_alloc(load);
    c = cycle + 2;
    u_cache.script(answer, 4);
    order_release(store, c);
    order_release(load, c + gap);
    order_wait_log(c + gap + 3);
    order_check_a(what, store, c);
    order_check_a(what, load, c + gap);
    order_expect_first(what, load, value, 1);
  endtask

  // the youngest older store decides, and a younger store is ignored
  task automatic order_fwd_youngest(longint unsigned x);
    int s1;
    int s2;
    int s3;
    int l1;
    int l2;
    int c;
    longint unsigned old;
    old = u_cache.read(dw_of(x));
    s1 = order_store(x, 2'd3, 64'h0123_4567_89ab_cdef, 1);
    s2 = order_store(x + 2, 2'd1, 64'h9abc, 1);
    l1 = order_load(x + 2, 2'd1, 1, 1);
    l2 = order_load(x + 4, 2'd2, 0, 1);
    s3 = order_store(x, 2'd3, 64'hdead_beef_dead_beef, 1);
    order_wait_alloc(s1);
    order_wait_alloc(s2);
    order_wait_alloc(l1);
    order_wait_alloc(l2);
    order_wait_alloc(s3);
    c = cycle + 2;
    order_release(s1, c);
    order_release(s2, c + 1);
    order_release(s3, c + 2);
    order_release(l1, c + 3);
    order_release(l2, c + 4);
    order_wait_log(c + 7);
    order_check_a("youngest of two older stores", l1, c + 3);
    order_check_a("youngest of two older stores", l2, c + 4);
    order_expect_first("lh under sd then sh takes the sh", l1,
                       extract(order_after(order_after(old, x, 2'd3, 64'h0123_4567_89ab_cdef), x + 2, 2'd1, 64'h9abc),
                               x + 2, 2'd1, 1), 1);
    order_expect_first("lw beside the sh takes the older sd", l2,
                       extract(order_after(old, x, 2'd3, 64'h0123_4567_89ab_cdef), x + 4, 2'd2, 0), 1);
  endtask

  task automatic test_forward();
    longint unsigned base;
    int blocker;
    base = order_region(0);
    order_begin();

    // an older load that never issues keeps every store speculative
    blocker = order_load(base + 64'hff8, 2'd3, 0, 1);
    order_wait_alloc(blocker);

    order_fwd_one("sd and ld in the same A", base + 64'h000, 2'd3, 64'h1122_3344_5566_7788, base + 64'h000, 2'd3, 0,
                  0, ORDER_HIT);
    order_fwd_one("signed lw of the upper half of an sd a cycle later, cache miss", base + 64'h040, 2'd3,
                  64'h8765_4321_0fed_cba9, base + 64'h044, 2'd2, 1, 1, ORDER_MISS);
    order_fwd_one("lbu inside an sw three cycles later, cache nack", base + 64'h084, 2'd2, 64'hffff_ffff_a1b2_c3d4,
                  base + 64'h086, 2'd0, 0, 3, ORDER_NACK);
    order_fwd_one("signed lh of an sh two cycles later", base + 64'h0c6, 2'd1, 64'h8001, base + 64'h0c6, 2'd1, 1, 2,
                  ORDER_HIT);
    order_fwd_one("signed lb of an sb eight cycles later, cache miss", base + 64'h107, 2'd0, 64'h80, base + 64'h107,
                  2'd0, 1, 8, ORDER_MISS);
    order_fwd_youngest(base + 64'h140);

    release_op(blocker);
    wait_done(5000);
  endtask

  // Partial overlap

  // lw across an sb inside an older sd waits for the sb, and lw beside it forwards
  task automatic order_partial_drain(longint unsigned x, longint unsigned spare);
    int blocker;
    int s1;
    int s2;
    int l1;
    int l2;
    int c;
    int y1;
    int y2;
    longint unsigned old;
    longint unsigned merged;
    old = u_cache.read(dw_of(x));
    merged = order_after(order_after(old, x, 2'd3, 64'h1111_2222_3333_4444), x + 5, 2'd0, 64'h5a);
    u_cache.st_ready_pct = 0;
    blocker = order_load(spare, 2'd3, 0, 1);
    s1 = order_store(x, 2'd3, 64'h1111_2222_3333_4444, 1);
    s2 = order_store(x + 5, 2'd0, 64'h5a, 1);
    l1 = order_load(x + 4, 2'd2, 0, 1);
    l2 = order_load(x, 2'd2, 1, 1);
    order_wait_alloc(blocker);
    order_wait_alloc(s1);
    order_wait_alloc(s2);
    order_wait_alloc(l1);
    order_wait_alloc(l2);
    c = cycle + 2;
    order_release(s1, c);
    order_release(s2, c + 1);
    order_release(l1, c + 2);
    order_release(l2, c + 3);
    order_wait_log(c + 30);
    order_check_a("lw across an sb", l1, c + 2);
    order_check_a("lw beside an sb", l2, c + 3);
    order_expect_cancel("lw across an sb inside an older sd", l1);
    order_expect_first("lw beside the sb forwards from the sd", l2,
                       extract(order_after(old, x, 2'd3, 64'h1111_2222_3333_4444), x, 2'd2, 1), 1);
    for (int k = c + 3; k <= c + 30; k++)
      if (order_log[k].retry || !order_log[k].slot_free)
        order_fail($sformatf("lw waiting for an sb that cannot drain: retry %0d, load slot free %0d in cycle %0d",
                             order_log[k].retry, order_log[k].slot_free, k));

    // drain the sd, then the sb five cycles later
    release_op(blocker);
    order_wait_committed_stores(2);
    y1 = cycle + 2;
    y2 = y1 + 6;
    order_goto(y1);
    u_cache.st_ready_pct = 100;
    order_goto(y1 + 1);
    u_cache.st_ready_pct = 0;
    order_goto(y2);
    u_cache.st_ready_pct = 100;
    order_wait_log(y2 + 7);
    if (!order_log[y1].st_take || order_log[y1].st_dw != dw_of(x) || order_log[y1].st_mask != 8'hff)
      order_fail($sformatf("sd not written in cycle %0d, seen: %s", y1, order_show(y1)));
    if (!order_log[y2].st_take || order_log[y2].st_mask != 8'h20)
      order_fail($sformatf("sb not written in cycle %0d, seen: %s", y2, order_show(y2)));
    order_expect_retry("lw waits for the sb, not the sd", l1, c + 3, y2 + 3, extract(merged, x + 4, 2'd2, 0), 0);
    wait_done(3000);
  endtask

  // the sb that the lh waits for is taken drain cycles after the lh's A
  task automatic order_partial_race(string what, longint unsigned x, int drain, bit waits, int retry);
    int l;
    int c;
    longint unsigned value;
    value = extract(order_after(u_cache.read(dw_of(x)), x + 1, 2'd0, 64'hc3), x, 2'd1, 0);
    u_cache.st_ready_pct = 0;
    void'(order_store(x + 1, 2'd0, 64'hc3, 0));
    l = order_load(x, 2'd1, 0, 1);
    order_wait_alloc(l);
    order_wait_committed_stores(1);
    c = cycle + 3;
    order_release(l, c);
    order_goto(c + drain);
    u_cache.st_ready_pct = 100;
    order_wait_log(c + 12);
    order_check_a(what, l, c);
    if (!order_log[c+drain].st_take)
      order_fail($sformatf("%s: sb not written in cycle %0d, seen: %s", what, c + drain, order_show(c + drain)));
    if (!waits) order_expect_first(what, l, value, 0);
    else begin
      order_expect_cancel(what, l);
      order_expect_retry(what, l, c + 3, c + retry, value, 0);
    end
    wait_done(3000);
  endtask

  task automatic test_partial_wait();
    longint unsigned base;
    base = order_region(1);
    order_begin();
    order_partial_drain(base, base + 64'hff8);
    order_partial_race("sb taken in the lh's A, so the lh reads it from the cache", base + 64'h100, 0, 0, 0);
    order_partial_race("sb taken in the lh's M", base + 64'h140, 1, 1, 5);
    order_partial_race("sb taken in the lh's W", base + 64'h180, 2, 1, 5);
    order_partial_race("sb taken in the cycle after the lh's W", base + 64'h1c0, 3, 1, 6);
    order_partial_race("sb taken three cycles after the lh's W", base + 64'h200, 5, 1, 8);
  endtask

  // Committed stores

  // an sd that has committed waits in the queue, and the cache takes it
  // drain cycles after the load's A (never while drain is negative)
  task automatic order_committed_case(string what, longint unsigned x, int drain, bit by_forward);
    int l;
    int c;
    longint unsigned value;
    value = extract(order_after(u_cache.read(dw_of(x)), x, 2'd3, 64'h7766_5544_3322_1100), x + 4, 2'd2, 1);
    u_cache.st_ready_pct = 0;
    void'(order_store(x, 2'd3, 64'h7766_5544_3322_1100, 0));
    l = order_load(x + 4, 2'd2, 1, 1);
    order_wait_alloc(l);
    order_wait_committed_stores(1);
    c = cycle + 3;
    order_release(l, c);
    if (drain >= 0) begin
      order_goto(c + drain);
      u_cache.st_ready_pct = 100;
    end
    order_wait_log(c + 4);
    order_check_a(what, l, c);
    if (drain >= 0 && !order_log[c+drain].st_take)
      order_fail($sformatf("%s: sd not written in cycle %0d, seen: %s", what, c + drain, order_show(c + drain)));
    for (int k = c - 1; k <= (drain >= 0 ? c + drain - 1 : c + 2); k++)
      if (!order_log[k].st_valid || order_log[k].st_take)
        order_fail($sformatf("%s: store write valid %0d, taken %0d in cycle %0d, expected it offered and waiting", what,
                             order_log[k].st_valid, order_log[k].st_take, k));
    order_expect_first(what, l, value, by_forward);
    u_cache.st_ready_pct = 100;
    wait_done(3000);
  endtask

  // committed sd, then an uncommitted sw over its upper half
  task automatic order_committed_mix(longint unsigned x, longint unsigned spare);
    int blocker;
    int s2;
    int l1;
    int l2;
    int c;
    longint unsigned old;
    old = u_cache.read(dw_of(x));
    u_cache.st_ready_pct = 0;
    void'(order_store(x, 2'd3, 64'h0f0e_0d0c_0b0a_0908, 0));
    blocker = order_load(spare, 2'd3, 0, 1);
    s2 = order_store(x + 4, 2'd2, 64'hf1f2_f3f4, 0);
    l1 = order_load(x + 4, 2'd2, 0, 1);
    l2 = order_load(x, 2'd2, 0, 1);
    order_wait_alloc(l1);
    order_wait_alloc(l2);
    order_wait_issued(s2);
    order_wait_committed_stores(1);
    c = cycle + 3;
    order_release(l1, c);
    order_release(l2, c + 1);
    order_wait_log(c + 5);
    if (u_core.committed_stores.size() != 1)
      order_fail($sformatf("%0d committed stores, expected the sd alone", u_core.committed_stores.size()));
    order_expect_first("lw takes the uncommitted sw", l1, extract(order_after(old, x + 4, 2'd2, 64'hf1f2_f3f4), x + 4,
                                                                  2'd2, 0), 1);
    order_expect_first("lw below the sw takes the committed sd", l2,
                       extract(order_after(old, x, 2'd3, 64'h0f0e_0d0c_0b0a_0908), x, 2'd2, 0), 1);
    release_op(blocker);
    u_cache.st_ready_pct = 100;
    wait_done(3000);
  endtask

  // two committed sds in the queue, the older taken in the load's M
  task automatic order_committed_pair(longint unsigned x);
    int l;
    int c;
    longint unsigned value;
    value = extract(order_after(u_cache.read(dw_of(x)), x, 2'd3, 64'h2222_2222_2222_2222), x, 2'd3, 0);
    u_cache.st_ready_pct = 0;
    void'(order_store(x, 2'd3, 64'h1111_1111_1111_1111, 0));
    void'(order_store(x, 2'd3, 64'h2222_2222_2222_2222, 0));
    l = order_load(x, 2'd3, 0, 1);
    order_wait_alloc(l);
    order_wait_committed_stores(2);
    c = cycle + 3;
    order_release(l, c);
    order_goto(c + 1);
    u_cache.st_ready_pct = 100;
    order_goto(c + 2);
    u_cache.st_ready_pct = 0;
    order_wait_log(c + 4);
    if (!order_log[c+1].st_take || order_log[c+2].st_take)
      order_fail($sformatf("older sd not written alone in cycle %0d, seen: %s", c + 1, order_show(c + 1)));
    order_expect_first("ld after two committed sds takes the younger", l, value, 1);
    u_cache.st_ready_pct = 100;
    wait_done(3000);
  endtask

  task automatic test_fwd_committed();
    longint unsigned base;
    base = order_region(2);
    order_begin();
    order_committed_case("committed sd waiting in the queue", base + 64'h000, -1, 1);
    order_committed_case("committed sd taken in the load's M", base + 64'h040, 1, 1);
    order_committed_case("committed sd taken in the load's W", base + 64'h080, 2, 1);
    order_committed_case("committed sd taken in the load's A, read from the cache", base + 64'h0c0, 0, 0);
    order_committed_mix(base + 64'h100, base + 64'hff8);
    order_committed_pair(base + 64'h140);
  endtask

  // Store address known late

  // a held store, then a younger load whose A is offset cycles from the store's A
  task automatic order_late_store(string what, longint unsigned st_addr, bit [1:0] st_size, longint unsigned data,
                                  longint unsigned ld_addr, bit [1:0] ld_size, int offset, bit [1:0] answer,
                                  bit expect_report);
    int store;
    int load;
    int s;
    int a;
    longint unsigned value;
    longint unsigned old;
    old = extract(u_cache.read(dw_of(ld_addr)), ld_addr, ld_size, 0);
    value = extract(order_after(u_cache.read(dw_of(ld_addr)), st_addr, st_size, data), ld_addr, ld_size, 0);
    u_cache.st_ready_pct = 0;
    store = order_store(st_addr, st_size, data, 1);
    load = order_load(ld_addr, ld_size, 0, 1);
    order_wait_alloc(store);
    order_wait_alloc(load);
    s = cycle + 10;
    a = s + offset;
    u_cache.script(answer, 1);
    if (a < s) begin
      order_release(load, a);
      order_release(store, s);
    end else begin
      order_release(store, s);
      order_release(load, a);
    end
    order_wait_log(a + 10);
    order_check_a(what, store, s);
    order_check_a(what, load, a);
    order_expect_store_done(what, store, s + 2);
    if (expect_report) order_expect_report(what, s + 2, load, 1);
    else order_expect_no_report(what, a, a + 10);
    if (offset >= 0) order_expect_first(what, load, value, 1);
    else if (answer == ORDER_HIT) order_expect_first(what, load, old, 0);
    else begin
      order_expect_cancel(what, load);
      order_expect_retry(what, load, a + 3, a + 6, value, 1);
    end
    u_cache.st_ready_pct = 100;
    wait_done(3000);
  endtask

  // the load forwards from a store younger (or older) than the late one
  task automatic order_late_source(string what, longint unsigned x, bit source_younger);
    int late;
    int other;
    int load;
    int s;
    int c;
    longint unsigned value;
    u_cache.st_ready_pct = 0;
    if (source_younger) begin
      late = order_store(x, 2'd3, 64'h1010_1010_1010_1010, 1);
      other = order_store(x, 2'd3, 64'h2020_2020_2020_2020, 1);
      value = 64'h2020_2020_2020_2020;
    end else begin
      other = order_store(x, 2'd3, 64'h3030_3030_3030_3030, 1);
      late = order_store(x + 4, 2'd2, 64'h4040_4040, 1);
      value = 64'h3030_3030_3030_3030;
    end
    load = order_load(x, 2'd3, 0, 1);
    order_wait_alloc(late);
    order_wait_alloc(other);
    order_wait_alloc(load);
    c = cycle + 2;
    s = c + 6;
    order_release(other, c);
    order_release(load, c + 1);
    order_release(late, s);
    order_wait_log(s + 4);
    order_check_a(what, load, c + 1);
    order_check_a(what, late, s);
    order_expect_first(what, load, value, 1);
    order_expect_store_done(what, late, s + 2);
    if (source_younger) order_expect_no_report(what, c, s + 4);
    else order_expect_report(what, s + 2, load, 1);
    u_cache.st_ready_pct = 100;
    wait_done(3000);
  endtask

  task automatic test_unknown_store();
    longint unsigned base;
    base = order_region(3);
    order_begin();
    order_late_store("load five cycles before the store's A", base + 64'h000, 2'd3, 64'haaaa_bbbb_cccc_dddd,
                     base + 64'h000, 2'd3, -5, ORDER_HIT, 1);
    order_late_store("load in M in the store's A", base + 64'h040, 2'd3, 64'h1234_1234_1234_1234, base + 64'h040, 2'd3,
                     -1, ORDER_HIT, 1);
    order_late_store("load in W in the store's A", base + 64'h080, 2'd2, 64'h5678_9abc, base + 64'h080, 2'd2, -2,
                     ORDER_HIT, 1);
    order_late_store("store and load in the same A", base + 64'h0c0, 2'd3, 64'hfeed_face_cafe_f00d, base + 64'h0c0,
                     2'd3, 0, ORDER_HIT, 0);
    order_late_store("store and load both in M", base + 64'h100, 2'd3, 64'h0bad_c0de_0bad_c0de, base + 64'h100, 2'd3,
                     1, ORDER_HIT, 0);
    order_late_store("load cancelled by a miss in W while the store searches", base + 64'h140, 2'd3,
                     64'h6666_7777_8888_9999, base + 64'h140, 2'd3, -1, ORDER_MISS, 0);
    order_late_store("sb inside an ld that ran ahead", base + 64'h183, 2'd0, 64'h77, base + 64'h180, 2'd3, -4,
                     ORDER_HIT, 1);
    order_late_store("sw beside an lw that ran ahead", base + 64'h1c4, 2'd2, 64'h7777_7777, base + 64'h1c0, 2'd2, -4,
                     ORDER_HIT, 0);
    order_late_source("load forwarded from a store younger than the late one", base + 64'h200, 1);
    order_late_source("load forwarded from a store older than the late one", base + 64'h240, 0);
  endtask

  // Load-to-load order

  // Older load O and younger load Y of the same bytes. Y enters A in c and O
  // in c+older_at, and a remote write to Y's doubleword is invalidated in
  // c+inv_at and lands a cycle later.
  task automatic order_corr_case(string what, int inv_at, int older_at, bit expect_report,
                                 longint unsigned older_addr, bit [1:0] older_size, longint unsigned young_addr,
                                 bit [1:0] young_size, bit [1:0] young_answer, bit [1:0] older_answer);
    int older;
    int young;
    int c;
    int last;
    int o;
    longint unsigned fresh;
    fresh = {$urandom, $urandom};
    older = order_load(older_addr, older_size, 0, 1);
    young = order_load(young_addr, young_size, 0, 1);
    order_wait_alloc(older);
    order_wait_alloc(young);
    c = cycle + 3;
    o = c + older_at;
    u_cache.script(young_answer, 2);
    if (young_answer != ORDER_HIT) u_cache.script(ORDER_HIT);
    u_cache.script(older_answer, 0);
    if (older_answer != ORDER_HIT) u_cache.script(ORDER_HIT);
    last = inv_at > older_at ? inv_at : older_at;
    for (int t = -1; t <= last; t++) begin
      if (t != inv_at && t != 0 && t != older_at) continue;
      order_goto(c + t);
      if (t == inv_at) u_remote.seed(dw_of(young_addr), fresh);
      if (t == 0) release_op(young);
      if (t == older_at) release_op(older);
    end
    order_wait_log(o + 10);
    order_check_a(what, young, c);
    order_check_a(what, older, o);
    if (!order_log[c+inv_at].inv || order_log[c+inv_at].inv_line != line_of(young_addr))
      order_fail($sformatf("%s: no invalidate of line %h in cycle %0d", what, line_of(young_addr), c + inv_at));
    if (expect_report) begin
      order_expect_report(what, o + 2, young, 0);
      if (older_answer == ORDER_NACK) begin
        order_expect_report({what, ", again by the older load's retry"}, o + 7, young, 0);
        order_expect_no_report(what, o + 3, o + 6);
      end else order_expect_no_report(what, o + 3, o + 8);
    end else order_expect_no_report(what, c, o + 8);
    wait_done(3000);
  endtask

  // O, Y1 and Y2 of one doubleword: the oldest found is named
  task automatic order_corr_two(longint unsigned x);
    int older;
    int young1;
    int young2;
    int c;
    older = order_load(x, 2'd3, 0, 1);
    young1 = order_load(x, 2'd3, 0, 1);
    young2 = order_load(x + 4, 2'd2, 0, 1);
    order_wait_alloc(older);
    order_wait_alloc(young1);
    order_wait_alloc(young2);
    c = cycle + 2;
    order_release(young2, c);
    order_release(young1, c + 1);
    order_remote_at(x, {$urandom, $urandom}, c + 4);
    order_release(older, c + 7);
    order_wait_log(c + 12);
    order_expect_report("two observed younger loads, the older is named", c + 9, young1, 0);
    order_expect_no_report("two observed younger loads", c + 10, c + 12);
    wait_done(3000);
  endtask

  // A store and an older-than-both load search in the same M. The store finds
  // the load of z and the load finds the observed load of x.
  task automatic order_corr_both(string what, longint unsigned x, longint unsigned z, bit z_first);
    int store;
    int older;
    int young_x;
    int young_z;
    int c;
    store = order_store(z, 2'd3, 64'h5151_5151_5151_5151, 1);
    older = order_load(x, 2'd3, 0, 1);
    if (z_first) begin
      young_z = order_load(z, 2'd3, 0, 1);
      young_x = order_load(x, 2'd3, 0, 1);
    end else begin
      young_x = order_load(x, 2'd3, 0, 1);
      young_z = order_load(z, 2'd3, 0, 1);
    end
    order_wait_alloc(store);
    order_wait_alloc(older);
    order_wait_alloc(young_x);
    order_wait_alloc(young_z);
    c = cycle + 2;
    order_release(young_x, c);
    order_release(young_z, c + 1);
    order_remote_at(x, {$urandom, $urandom}, c + 4);
    order_goto(c + 7);
    release_op(store);
    release_op(older);
    order_wait_log(c + 12);
    order_check_a(what, store, c + 7);
    order_check_a(what, older, c + 7);
    order_expect_store_done(what, store, c + 9);
    order_expect_report(what, c + 9, z_first ? young_z : young_x, z_first);
    order_expect_no_report(what, c + 10, c + 12);
    wait_done(3000);
  endtask

  // the store and the older load both find the same younger load
  task automatic order_corr_same(longint unsigned x);
    int store;
    int older;
    int young;
    int c;
    string what;
    what = "store and load searches find the same load";
    store = order_store(x, 2'd3, 64'h6262_6262_6262_6262, 1);
    older = order_load(x, 2'd3, 0, 1);
    young = order_load(x, 2'd3, 0, 1);
    order_wait_alloc(store);
    order_wait_alloc(older);
    order_wait_alloc(young);
    c = cycle + 2;
    order_release(young, c);
    order_remote_at(x, {$urandom, $urandom}, c + 3);
    order_goto(c + 6);
    release_op(store);
    release_op(older);
    order_wait_log(c + 11);
    order_check_a(what, store, c + 6);
    order_check_a(what, older, c + 6);
    order_expect_report(what, c + 8, young, 1);
    order_expect_no_report(what, c + 9, c + 11);
    wait_done(3000);
  endtask

  task automatic test_corr();
    longint unsigned base;
    base = order_region(4);
    order_begin();
    order_corr_case("invalidate before the younger load's A", -1, 6, 0, base + 64'h000, 2'd3, base + 64'h000, 2'd3,
                    ORDER_HIT, ORDER_HIT);
    order_corr_case("invalidate in the younger load's A", 0, 6, 0, base + 64'h040, 2'd3, base + 64'h040, 2'd3,
                    ORDER_HIT, ORDER_HIT);
    order_corr_case("invalidate in the younger load's M", 1, 6, 1, base + 64'h080, 2'd3, base + 64'h080, 2'd3,
                    ORDER_HIT, ORDER_HIT);
    order_corr_case("invalidate in the younger load's W", 2, 6, 1, base + 64'h0c0, 2'd3, base + 64'h0c0, 2'd3,
                    ORDER_HIT, ORDER_HIT);
    order_corr_case("invalidate while the younger load waits in the queue", 4, 6, 1, base + 64'h100, 2'd3,
                    base + 64'h100, 2'd3, ORDER_HIT, ORDER_HIT);
    order_corr_case("invalidate in the older load's A", 6, 6, 1, base + 64'h140, 2'd3, base + 64'h140, 2'd3, ORDER_HIT,
                    ORDER_HIT);
    order_corr_case("invalidate in the older load's M", 7, 6, 0, base + 64'h180, 2'd3, base + 64'h180, 2'd3, ORDER_HIT,
                    ORDER_HIT);
    order_corr_case("invalidate in the W of a younger load that misses", 2, 12, 0, base + 64'h1c0, 2'd3,
                    base + 64'h1c0, 2'd3, ORDER_MISS, ORDER_HIT);
    order_corr_case("lw and a younger lb inside it", 3, 6, 1, base + 64'h200, 2'd2, base + 64'h203, 2'd0, ORDER_HIT,
                    ORDER_HIT);
    order_corr_case("lw and a younger lw beside it", 3, 6, 0, base + 64'h240, 2'd2, base + 64'h244, 2'd2, ORDER_HIT,
                    ORDER_HIT);
    order_corr_case("older load of another doubleword of the line", 3, 6, 0, base + 64'h288, 2'd3, base + 64'h280,
                    2'd3, ORDER_HIT, ORDER_HIT);
    order_corr_case("older load nacked, found in its first pass and its retry", 3, 6, 1, base + 64'h2c0, 2'd3,
                    base + 64'h2c0, 2'd3, ORDER_HIT, ORDER_NACK);
    order_corr_two(base + 64'h300);
    order_corr_both("older found by the load search", base + 64'h340, base + 64'h380, 0);
    order_corr_both("older found by the store search", base + 64'h3c0, base + 64'h400, 1);
    order_corr_same(base + 64'h440);
  endtask

  // Misses and refills

  task automatic order_miss_one(string what, longint unsigned x, int delay);
    int l;
    int c;
    int r;
    longint unsigned value;
    value = u_cache.read(dw_of(x));
    l = order_load(x, 2'd3, 0, 1);
    order_wait_alloc(l);
    c = cycle + 2;
    u_cache.script(ORDER_MISS, delay);
    order_release(l, c);
    r = c + 2 + delay;
    order_wait_log(r + 8);
    order_check_a(what, l, c);
    order_expect_cancel(what, l);
    if (!order_log[c+2].miss_evt) order_fail($sformatf("%s: no miss event in cycle %0d", what, c + 2));
    if (!order_log[r].refill || order_log[r].refill_line != line_of(x))
      order_fail($sformatf("%s: cache model sent no refill of line %h in cycle %0d", what, line_of(x), r));
    if (!order_log[r].slot_free || order_log[r+1].slot_free)
      order_fail($sformatf("%s: load slot free %0d, %0d in cycles %0d and %0d, expected it to fall after the refill",
                           what, order_log[r].slot_free, order_log[r+1].slot_free, r, r + 1));
    order_expect_retry(what, l, c + 3, r + 3, value, 0);
    wait_done(3000);
  endtask

  // three loads of a line wait for one refill, and a fourth misses after it
  task automatic order_miss_line(longint unsigned x);
    int l[4];
    int c;
    int r;
    int r4;
    string what;
    what = "one refill for three loads of a line";
    for (int i = 0; i < 4; i++) l[i] = order_load(x + 8 * i, 2'd3, 0, 1);
    for (int i = 0; i < 4; i++) order_wait_alloc(l[i]);
    c = cycle + 2;
    u_cache.script(ORDER_MISS, 10);
    u_cache.script(ORDER_MISS, 40);
    u_cache.script(ORDER_MISS, 40);
    u_cache.script(ORDER_MISS, 12);
    order_release(l[0], c);
    order_release(l[1], c + 1);
    order_release(l[2], c + 2);
    order_release(l[3], c + 11);
    r = c + 12;
    r4 = c + 13 + 12;
    order_wait_log(r4 + 8);
    for (int i = 0; i < 4; i++) order_expect_cancel(what, l[i]);
    if (!order_log[r].refill || order_log[r].refill_line != line_of(x))
      order_fail($sformatf("%s: cache model sent no refill of line %h in cycle %0d", what, line_of(x), r));
    for (int i = 0; i < 3; i++)
      order_expect_retry($sformatf("%s, load %0d of 3 retries oldest first", what, i + 1), l[i], c + 3, r + 3 + i,
                         u_cache.read(dw_of(x + 8 * i)), 0);
    order_expect_retry("load that missed after the refill waits for its own", l[3], c + 14, r4 + 3,
                       u_cache.read(dw_of(x + 24)), 0);
    wait_done(3000);
  endtask

  // a refill of another line releases nothing
  task automatic order_miss_other(longint unsigned p, longint unsigned q);
    int lp;
    int lq;
    int c;
    lp = order_load(p, 2'd3, 0, 1);
    lq = order_load(q, 2'd3, 0, 1);
    order_wait_alloc(lp);
    order_wait_alloc(lq);
    c = cycle + 2;
    u_cache.script(ORDER_MISS, 20);
    u_cache.script(ORDER_MISS, 3);
    order_release(lp, c);
    order_release(lq, c + 1);
    order_wait_log(c + 30);
    order_expect_retry("load released by the refill of its line", lq, c + 4, c + 1 + 2 + 3 + 3,
                       u_cache.read(dw_of(q)), 0);
    order_expect_retry("load not released by the refill of another line", lp, c + 3, c + 2 + 20 + 3,
                       u_cache.read(dw_of(p)), 0);
    wait_done(3000);
  endtask

  task automatic test_miss_refill();
    longint unsigned base;
    base = order_region(5);
    order_begin();
    order_miss_one("refill six cycles after the miss", base + 64'h000, 6);
    order_miss_one("refill in the W of the miss", base + 64'h040, 0);
    order_miss_one("refill a cycle after the W", base + 64'h080, 1);
    order_miss_line(base + 64'h0c0);
    // The cache model sends one refill a cycle, so the refills still due from
    // the loads above would shift the timing of the next case.
    while (u_cache.refills.size() != 0) wait_cycles(1);
    order_miss_other(base + 64'h100, base + 64'h140);
  endtask

  // Nacks

  task automatic order_nack_one(string what, longint unsigned x, int nacks, int tag);
    int l;
    int c;
    int a;
    l = order_load(x, 2'd3, 0, 1, 0, tag);
    order_wait_alloc(l);
    c = cycle + 2;
    repeat (nacks) u_cache.script(ORDER_NACK);
    order_release(l, c);
    order_wait_log(c + 5 * nacks + 6);
    order_check_a(what, l, c);
    order_expect_cancel(what, l);
    if (!order_log[c+2].nack_evt) order_fail($sformatf("%s: no nack event in cycle %0d", what, c + 2));
    a = c;
    for (int k = 1; k < nacks; k++) begin
      int uid;
      int retry_a;
      uid = order_uid(l);
      retry_a = order_retry_a(uid, a + 3, a + 20);
      if (retry_a != a + 5) order_fail($sformatf("%s: retry %0d entered A in cycle %0d, expected %0d", what, k, retry_a,
                                                 a + 5));
      a = a + 5;
      if (order_log[a+2].cancel || order_log[a+2].ld_cmp || order_log[a+2].wake || !order_log[a+2].nack_evt)
        order_fail($sformatf("%s: nacked retry in cycle %0d should give a nack event alone, seen: %s", what, a + 2,
                             order_show(a + 2)));
    end
    order_expect_retry(what, l, a + 3, a + 5, u_cache.read(dw_of(x)), 0);
    wait_done(3000);
  endtask

  // the younger load's reserved slot goes to the older load
  task automatic order_nack_reserved(longint unsigned x, longint unsigned y);
    int older;
    int young;
    int a;
    older = order_load(x, 2'd3, 0, 1);
    young = order_load(y, 2'd3, 0, 1);
    order_wait_alloc(older);
    order_wait_alloc(young);
    a = cycle + 4;
    u_cache.script(ORDER_NACK);
    u_cache.script(ORDER_NACK);
    order_release(young, a - 2);
    order_release(older, a);
    order_wait_log(a + 10);
    order_check_a("slot reserved by a younger load", young, a - 2);
    order_check_a("slot reserved by a younger load", older, a);
    order_expect_retry("older load takes the slot the younger one reserved", older, a + 3, a + 3,
                       u_cache.read(dw_of(x)), 0);
    order_expect_retry("younger load retries in the next slot", young, a + 1, a + 4, u_cache.read(dw_of(y)), 0);
    wait_done(3000);
  endtask

  task automatic test_nack();
    longint unsigned base;
    base = order_region(6);
    order_begin();
    order_nack_one("nack, retry in A+5", base + 64'h000, 1, -1);
    order_nack_one("nack twice", base + 64'h040, 2, -1);
    order_nack_one("nack of a load without destination", base + 64'h080, 1, 0);
    order_nack_reserved(base + 64'h0c0, base + 64'h100);
  endtask

  // Retries beside a busy load port

  // Rebuilds every pass from the ports and checks the slot rule and the retry
  // bound. Each load has its own doubleword, so a request names its load.
  task automatic order_check_retries(int first, int last, int order_of[bit [36:0]]);
    order_wait_t waits[int];
    int retries;
    int busy;
    int entered[int];
    retries = 0;
    busy = 0;
    foreach (order_of[dw]) waits[order_of[dw]] = '{waiting: 0, need_line: 0, line: 0, w: 0, ready: -1};
    for (int c = first; c <= last; c++) begin
      bit low;
      if (!order_log.exists(c) || !order_log.exists(c + 1) || !order_log.exists(c - 2)) continue;

      // outcome in W of the pass whose M was c-1
      if (order_log.exists(c - 1) && order_log[c-1].req) begin
        int p;
        if (!order_of.exists(order_log[c-1].req_dw)) begin
          order_fail($sformatf("request for %h in cycle %0d, no load of the test", order_log[c-1].req_dw, c - 1));
          continue;
        end
        p = order_of[order_log[c-1].req_dw];
        if (!order_log[c].ld_cmp) begin
          waits[p].waiting = 1;
          waits[p].w = c;
          waits[p].need_line = order_log[c].miss;
          waits[p].line = order_log[c-1].req_dw[36:3];
          waits[p].ready = order_log[c].nack ? c + 1 : -1;
          if (order_log[c].hit) order_fail($sformatf("load %0d hit in cycle %0d and did not complete", p, c));
        end
      end

      // refill
      if (order_log[c].refill)
        foreach (waits[p])
          if (waits[p].waiting && waits[p].need_line && waits[p].ready < 0 && waits[p].line == order_log[c].refill_line)
            waits[p].ready = c + 1;

      // slot reservation
      low = 0;
      foreach (waits[p]) if (waits[p].waiting && waits[p].ready >= 0 && waits[p].ready <= c) low = 1;
      if (order_log[c].slot_free == low)
        order_fail($sformatf("load slot free %0d in cycle %0d, expected %0d", order_log[c].slot_free, c, !low));
      if (order_log[c].ld_new && !order_log[c-2].slot_free)
        order_fail($sformatf("core put a load in A in cycle %0d with load slot free low in %0d", c, c - 2));
      if (order_log[c].ld_new && order_log[c].retry) order_fail($sformatf("new load and retry in A in cycle %0d", c));

      // retry in A
      if (order_log[c].retry) begin
        int p;
        int older;
        if (!order_log[c+1].req || !order_of.exists(order_log[c+1].req_dw)) begin
          order_fail($sformatf("retry event in cycle %0d without a request of a test load in M", c));
          continue;
        end
        p = order_of[order_log[c+1].req_dw];
        entered[c] = p;
        retries++;
        if (order_log[c-1].ld_new || order_log[c+1].ld_new) busy++;
        if (order_log[c-2].slot_free)
          order_fail($sformatf("retry in cycle %0d with load slot free high in %0d", c, c - 2));
        if (!waits[p].waiting || waits[p].ready < 0 || waits[p].ready > c)
          order_fail($sformatf("retry of load %0d in cycle %0d, which is not ready (waiting %0d, ready %0d)", p, c,
                               waits[p].waiting, waits[p].ready));
        else begin
          older = 0;
          for (int t = waits[p].ready + 2; t < c; t++) if (entered.exists(t) && entered[t] < p) older++;
          if (c > waits[p].ready + 2 + older)
            order_fail($sformatf("load %0d ready in cycle %0d entered A in cycle %0d with %0d older retries between",
                                 p, waits[p].ready, c, older));
        end
        waits[p].waiting = 0;
      end
    end
    $display("MEASURE order_retries %0d", retries);
    $display("MEASURE order_retries_beside_new_loads %0d", busy);
    if (retries < 30) order_fail($sformatf("only %0d retries, too few to exercise the slot rule", retries));
    if (busy < 10) order_fail($sformatf("only %0d retries beside new loads in A", busy));
  endtask

  task automatic test_retry_busy();
    longint unsigned base;
    int order_of[bit [36:0]];
    int first;
    base = order_region(7);
    order_begin();
    u_cache.hit_pct = 55;
    u_cache.nack_pct = 30;
    u_cache.refill_min = 0;
    u_cache.refill_max = 8;
    first = cycle + 3;
    for (int i = 0; i < 200; i++) begin
      void'(order_load(base + 8 * i, 2'($urandom % 4), 0, 0));
      order_of[dw_of(base + 8 * i)] = i;
    end
    wait_done(30000);
    order_check_retries(first, cycle - 2, order_of);
  endtask

  // Long run

  task automatic test_wrap();
    longint unsigned base;
    int lq_wraps;
    int sq_wraps;
    int fences;
    int reports;
    int forwards;
    base = order_region(8);
    order_begin();
    u_cache.st_ready_pct = 70;
    for (int k = 0; k < 160; k++) begin
      longint unsigned a;
      longint unsigned b;
      a = base + 8 * (longint'(k) % 40);
      b = base + 64'h800 + 8 * (longint'(k) % 24);
      void'(order_store(a, 2'd3, {$urandom, $urandom}, 0, 0));
      void'(order_load(a + 4 * (longint'(k) % 2), 2'd2, k % 3 == 0, 0, 2));
      void'(order_store(b, 2'd3, {$urandom, $urandom}, 0, 9));
      void'(order_load(b, 2'd3, 0, 0, 0));
      if (k % 4 == 3) void'(u_core.push_fence(k % 8 == 3 ? 4'b1111 : 4'b1100));
    end
    wait_done(100000);

    lq_wraps = 0;
    sq_wraps = 0;
    foreach (order_ops[uid]) begin
      if (order_ops[uid].kind == OP_LOAD && order_ops[uid].lq == 0) lq_wraps++;
      if (order_ops[uid].kind == OP_STORE && order_ops[uid].sq == 0) sq_wraps++;
    end
    fences = 0;
    reports = 0;
    forwards = 0;
    foreach (order_log[c]) begin
      if (order_log[c].fn_cmp) fences++;
      if (order_log[c].viol && order_log[c].viol_st) reports++;
      if (order_log[c].fwd) forwards++;
    end
    $display("MEASURE order_lq_index0 %0d", lq_wraps);
    $display("MEASURE order_sq_index0 %0d", sq_wraps);
    $display("MEASURE order_fences %0d", fences);
    $display("MEASURE order_store_reports %0d", reports);
    $display("MEASURE order_forwards %0d", forwards);
    if (lq_wraps < 4) order_fail($sformatf("load-queue index 0 given %0d times, expected several wraps", lq_wraps));
    if (sq_wraps < 4) order_fail($sformatf("store-queue index 0 given %0d times, expected several wraps", sq_wraps));
    if (fences < 32) order_fail($sformatf("%0d fences completed, fewer than four wraps of the fence queue", fences));
    if (reports < 10) order_fail($sformatf("%0d reports by the store search, expected at least 10", reports));
    if (forwards < 20) order_fail($sformatf("%0d forwards, expected at least 20", forwards));
  endtask

  // Full queues

  // From the first cycle with allocation ready low, for span cycles, only
  // the named queue may raise its stall event.
  task automatic order_full_phase(string what, int span, int which);
    int first;
    int stalls;
    bit was_ready;
    first = cycle;
    was_ready = 0;
    while (!(was_ready && order_log.exists(cycle) && !order_log[cycle].alloc_ready)) begin
      if (order_log.exists(cycle) && order_log[cycle].alloc_ready) was_ready = 1;
      if (cycle - first > 500) begin
        order_fail($sformatf("%s: allocation ready never fell", what));
        return;
      end
      @(posedge clk);
    end
    first = cycle;
    order_wait_log(first + span);
    stalls = 0;
    for (int c = first; c <= first + span; c++) begin
      bit [2:0] seen;
      bit [2:0] expect_bits;
      seen = {order_log[c].stall_lq, order_log[c].stall_sq, order_log[c].stall_fq};
      expect_bits = order_log[c].alloc_valid ? 3'b100 >> which : 3'b000;
      if (order_log[c].alloc_ready)
        order_fail($sformatf("%s: allocation ready high in cycle %0d with the queue still full", what, c));
      if (seen != expect_bits)
        order_fail($sformatf("%s: stall events (load, store, fence) %b in cycle %0d, expected %b", what, seen, c,
                             expect_bits));
      if (seen != 0) stalls++;
    end
    if (stalls < span / 2) order_fail($sformatf("%s: only %0d stall cycles in %0d", what, stalls, span));
  endtask

  task automatic order_wait_ready(string what);
    int first;
    first = cycle;
    while (!(order_log.exists(cycle) && order_log[cycle].alloc_ready)) begin
      if (cycle - first > 500) begin
        order_fail($sformatf("%s: allocation ready did not rise again", what));
        return;
      end
      @(posedge clk);
    end
  endtask

  task automatic test_queue_full();
    longint unsigned base;
    int blocker;
    base = order_region(9);
    order_begin();
    u_core.ignored_bundle_pct = 100;

    // load queue
    blocker = order_load(base + 64'hff8, 2'd3, 0, 1);
    for (int i = 0; i < 36; i++) void'(order_load(base + 8 * i, 2'd3, 0, 0));
    order_full_phase("load queue full", 30, 0);
    release_op(blocker);
    order_wait_ready("load queue drained");
    wait_done(3000);

    // store queue, committed stores that the cache does not take
    u_cache.st_ready_pct = 0;
    for (int i = 0; i < 36; i++) void'(order_store(base + 64'h400 + 8 * i, 2'd3, {$urandom, $urandom}, 0));
    order_full_phase("store queue full of committed stores", 30, 1);
    u_cache.st_ready_pct = 100;
    order_wait_ready("store queue drained");
    wait_done(3000);

    // fence queue, fences behind a load that has not issued
    blocker = order_load(base + 64'hff0, 2'd3, 0, 1);
    for (int i = 0; i < 12; i++) void'(u_core.push_fence(4'b1111));
    order_full_phase("fence queue full", 30, 2);
    release_op(blocker);
    order_wait_ready("fence queue drained");
    wait_done(3000);
  endtask

  // Store-write backpressure

  task automatic test_st_backpressure();
    longint unsigned base;
    longint unsigned mem[16];
    longint unsigned wide[16];
    bit [36:0] order_dw[$];
    bit [7:0] order_mask[$];
    int partial[8];
    int full[16];
    int first;
    int low_end;
    int taken;
    int next;
    base = order_region(10);
    order_begin();
    u_cache.st_ready_pct = 0;

    // 16 sds, then an sb into each of the first 8
    for (int i = 0; i < 16; i++) begin
      mem[i] = u_cache.read(dw_of(base + 64'h40 * i));
      wide[i] = {$urandom, $urandom};
      void'(order_store(base + 64'h40 * i, 2'd3, wide[i], 0));
      order_dw.push_back(dw_of(base + 64'h40 * i));
      order_mask.push_back(8'hff);
    end
    for (int i = 0; i < 8; i++) begin
      void'(order_store(base + 64'h40 * i + 3, 2'd0, 64'h40 + longint'(i), 0));
      order_dw.push_back(dw_of(base + 64'h40 * i));
      order_mask.push_back(8'h08);
    end
    order_wait_committed_stores(24);
    first = cycle + 1;

    // loads forward from committed stores, lw across each sb waits
    for (int i = 0; i < 8; i++) full[i] = order_load(base + 64'h40 * i + 3, 2'd0, 0, 0, i);
    for (int i = 8; i < 16; i++) full[i] = order_load(base + 64'h40 * i, 2'd3, 0, 0, i);
    for (int i = 0; i < 8; i++) partial[i] = order_load(base + 64'h40 * i, 2'd2, 0, 0, 20 + i);
    low_end = first + 150;
    order_wait_log(low_end);
    for (int i = 0; i < 16; i++)
      order_expect_first($sformatf("load %0d forwards from a committed store", i), full[i],
                         i < 8 ? 64'h40 + longint'(i) : wide[i], 1);
    for (int i = 0; i < 8; i++) order_expect_cancel($sformatf("lw %0d across a committed sb", i), partial[i]);
    for (int c = first; c <= low_end; c++) begin
      if (!order_log[c].st_valid || order_log[c].st_take)
        order_fail($sformatf("store write valid %0d, taken %0d in cycle %0d with ready low", order_log[c].st_valid,
                             order_log[c].st_take, c));
      if (order_log[c].wake) order_fail($sformatf("wakeup of tag %0d in cycle %0d before any store drained",
                                                  order_log[c].wake_tag, c));
    end

    // four cycles of ready, 40 without, then ready for good
    order_goto(low_end + 2);
    u_cache.st_ready_pct = 100;
    order_goto(low_end + 6);
    u_cache.st_ready_pct = 0;
    order_goto(low_end + 46);
    u_cache.st_ready_pct = 100;
    order_wait_log(low_end + 46 + 40);
    next = 0;
    for (int c = low_end + 1; c <= low_end + 46 + 40; c++) begin
      bit ready_now;
      ready_now = (c >= low_end + 2 && c < low_end + 6) || c >= low_end + 46;
      if (order_log[c].st_take) begin
        if (next >= order_dw.size()) order_fail($sformatf("store write in cycle %0d after every store was written", c));
        else if (order_log[c].st_dw != order_dw[next] || order_log[c].st_mask != order_mask[next])
          order_fail($sformatf("store write %0d in cycle %0d is %h mask %b, expected %h mask %b", next, c,
                               order_log[c].st_dw, order_log[c].st_mask, order_dw[next], order_mask[next]));
        next++;
      end else if (ready_now && next < order_dw.size()) begin
        order_fail($sformatf("no store write in cycle %0d with ready high and %0d stores waiting", c,
                             order_dw.size() - next));
      end
    end
    if (next != order_dw.size()) order_fail($sformatf("%0d of %0d stores written", next, order_dw.size()));

    // each lw retries three cycles after its sb is taken
    taken = 0;
    for (int c = low_end + 1; c <= low_end + 86; c++)
      if (order_log[c].st_take) begin
        if (taken >= 16) begin
          int i;
          i = taken - 16;
          order_expect_retry($sformatf("lw %0d after its sb drained", i), partial[i], c - 40, c + 3,
                             extract(order_after(order_after(mem[i], base + 64'h40 * i, 2'd3, wide[i]),
                                                 base + 64'h40 * i + 3, 2'd0, 64'h40 + longint'(i)),
                                     base + 64'h40 * i, 2'd2, 0), 0);
        end
        taken++;
      end
    wait_done(3000);
  endtask

  // Dispatch by name

  task automatic order_test(input string name, output bit known);
    known = 1;
    case (name)
      "forward": test_forward();
      "partial_wait": test_partial_wait();
      "fwd_committed": test_fwd_committed();
      "unknown_store": test_unknown_store();
      "corr": test_corr();
      "miss_refill": test_miss_refill();
      "nack": test_nack();
      "retry_busy": test_retry_busy();
      "wrap": test_wrap();
      "queue_full": test_queue_full();
      "st_backpressure": test_st_backpressure();
      default: known = 0;
    endcase
  endtask
