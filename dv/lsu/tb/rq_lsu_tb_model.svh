// Directed tests of the protocol models' counterexamples

  localparam longint unsigned MC_BASE = 64'h0000_0033_0000_0000;

  function automatic void mc_expect_refill(string what, int c, longint unsigned addr);
    if (!order_log.exists(c) || !order_log[c].refill || order_log[c].refill_line != line_of(addr))
      order_fail($sformatf("%s: no refill of line %h in cycle %0d", what, line_of(addr), c));
  endfunction

  function automatic void mc_expect_remote(string what, int c, longint unsigned addr);
    if (!order_log.exists(c) || !order_log[c].inv || order_log[c].inv_line != line_of(addr) || !order_log[c].remote)
      order_fail($sformatf("%s: no remote write with its invalidate of line %h in cycle %0d", what, line_of(addr), c));
  endfunction

  function automatic void mc_expect_taken(string what, int c, longint unsigned addr);
    if (!order_log.exists(c) || !order_log[c].st_take || order_log[c].st_dw != dw_of(addr))
      order_fail($sformatf("%s: store write to %h not taken in cycle %0d, seen: %s", what, dw_of(addr), c,
                           order_show(c)));
  endfunction

  // The reference model takes the last commit on the clock edge at which
  // wait_done returns, so we give it two more cycles before the test ends.
  task automatic mc_finish();
    wait_done(3000);
    wait_cycles(2);
  endtask

  // The older load misses, and its line is refilled and written remotely in
  // cycle r while the younger load is in M.
  task automatic test_mc_refill_inv();
    string what;
    longint unsigned x;
    longint unsigned old;
    longint unsigned fresh;
    int older;
    int young;
    int a;
    int r;
    what = "refill and remote write while the younger load is in M";
    x = MC_BASE + 64'h000;
    order_begin();
    old = u_cache.read(dw_of(x));
    fresh = {$urandom, $urandom};
    older = order_load(x, 2'd3, 0, 1);
    young = order_load(x, 2'd3, 0, 1);
    order_wait_alloc(older);
    order_wait_alloc(young);
    a = cycle + 2;
    r = a + 5;
    u_cache.script(ORDER_MISS, 3);
    order_release(older, a);
    order_release(young, r - 1);
    order_remote_at(x, fresh, r);
    order_wait_log(r + 8);

    order_check_a(what, older, a);
    order_check_a(what, young, r - 1);
    order_expect_cancel(what, older);
    mc_expect_refill(what, r, x);
    mc_expect_remote(what, r, x);
    order_expect_first({what, ", younger load reads the line as of its M"}, young, old, 0);
    order_expect_retry({what, ", older load's retry"}, older, a + 3, r + 3, fresh, 0);
    order_expect_no_report(what, a, r + 4);
    order_expect_report({what, ", older load's retry reports the younger"}, r + 5, young, 0);
    mc_finish();
  endtask

  // The cache takes a committed sd in cycle y while the younger load forwards
  // from it, and a remote write follows in y+1. The older load ran ahead of
  // the sd's address and missed, and reads the remote value on its retry.
  task automatic test_mc_drain_remote();
    string what;
    longint unsigned x;
    longint unsigned stored;
    longint unsigned fresh;
    int store;
    int first;
    int second;
    int a;
    int y;
    int r;
    what = "remote write after the drain of a forwarded store";
    x = MC_BASE + 64'h040;
    order_begin();
    u_cache.st_ready_pct = 0;
    stored = {$urandom, $urandom};
    fresh = {$urandom, $urandom};
    store = order_store(x, 2'd3, stored, 1);
    first = order_load(x, 2'd3, 0, 1);
    second = order_load(x, 2'd3, 0, 1);
    order_wait_alloc(store);
    order_wait_alloc(first);
    order_wait_alloc(second);
    a = cycle + 2;
    r = a + 2 + 40;
    u_cache.script(ORDER_MISS, 40);
    order_release(first, a);
    order_release(store, a + 3);
    order_wait_committed_stores(1);
    y = cycle + 3;
    order_release(second, y - 1);
    order_goto(y);
    u_cache.st_ready_pct = 100;
    order_goto(y + 1);
    u_remote.seed(dw_of(x), fresh);
    if (y + 1 >= r) order_fail($sformatf("%s: sd taken in cycle %0d, too late for the refill in %0d", what, y, r));
    order_wait_log(r + 8);

    order_check_a(what, first, a);
    order_check_a(what, store, a + 3);
    order_check_a(what, second, y - 1);
    order_expect_cancel(what, first);
    order_expect_store_done(what, store, a + 5);
    mc_expect_taken(what, y, x);
    order_expect_first({what, ", younger load forwards in the drain cycle"}, second, stored, 1);
    mc_expect_remote(what, y + 1, x);
    mc_expect_refill(what, r, x);
    order_expect_retry({what, ", older load's retry"}, first, a + 3, r + 3, fresh, 0);
    order_expect_no_report(what, a, r + 4);
    order_expect_report({what, ", older load's retry reports the younger"}, r + 5, second, 0);
    mc_finish();
  endtask

  // The older load is in M in cycle x, when its line is invalidated by a
  // remote write and refilled for a third load of the line that missed. The
  // younger load read the line earlier.
  task automatic test_mc_late_data();
    string what;
    longint unsigned p;
    longint unsigned old;
    longint unsigned fresh;
    int older;
    int young;
    int other;
    int uid;
    int tag;
    int a;
    int x;
    bit reported;
    bit [63:0] got;
    what = "older load in M with an invalidate and a refill of its line";
    p = MC_BASE + 64'h080;
    order_begin();
    old = u_cache.read(dw_of(p));
    fresh = {$urandom, $urandom};
    older = order_load(p, 2'd3, 0, 1);
    young = order_load(p, 2'd3, 0, 1);
    other = order_load(p + 8, 2'd3, 0, 1);
    order_wait_alloc(older);
    order_wait_alloc(young);
    order_wait_alloc(other);
    a = cycle + 2;
    x = a + 8;
    u_cache.script(ORDER_HIT);
    u_cache.script(ORDER_MISS, 5);
    order_release(young, a);
    order_release(other, a + 1);
    order_release(older, x - 1);
    order_remote_at(p, fresh, x);
    order_wait_log(x + 8);

    order_check_a(what, young, a);
    order_check_a(what, other, a + 1);
    order_check_a(what, older, x - 1);
    order_expect_first({what, ", younger load"}, young, old, 0);
    order_expect_cancel(what, other);
    mc_expect_refill(what, x, p);
    mc_expect_remote(what, x, p);

    // old value, or the new one with the younger load reported
    uid = order_uid(older);
    tag = order_ops[uid].tag;
    got = order_log[x+2].wb_data;
    reported = order_log[x+1].viol && int'(order_log[x+1].viol_rob) == order_ops[order_uid(young)].rob;
    if (!order_log[x+1].ld_cmp || int'(order_log[x+1].ld_cmp_rob) != order_ops[uid].rob || order_log[x+1].cancel)
      order_fail($sformatf("%s: older load rob %0d does not complete in cycle %0d, seen: %s", what, order_ops[uid].rob,
                           x + 1, order_show(x + 1)));
    else if (!order_log[x+2].wb || int'(order_log[x+2].wb_tag) != tag)
      order_fail($sformatf("%s: no writeback of tag %0d in cycle %0d, seen: %s", what, tag, x + 2, order_show(x + 2)));
    else if (got != old && !(got == fresh && reported))
      order_fail($sformatf("%s: older load returned %h with report %0d, expected the old value %h%s", what, got,
                           reported, old, got == fresh ? " or a report of the younger load" : ""));
    order_expect_retry({what, ", third load released by the refill"}, other, a + 4, x + 3, u_cache.read(dw_of(p + 8)),
                       0);
    mc_finish();
  endtask

  // A remote write in cycle x-1 and a refill of its line in x, with the older
  // load in M in x and the younger load done before. The third load is the
  // oldest, so the refetch of the younger load does not kill it.
  task automatic test_mc_inv_late();
    string what;
    longint unsigned p;
    longint unsigned old;
    longint unsigned fresh;
    int older;
    int young;
    int other;
    int a;
    int x;
    what = "refill the cycle after a remote write";
    p = MC_BASE + 64'h0c0;
    order_begin();
    old = u_cache.read(dw_of(p));
    fresh = {$urandom, $urandom};
    other = order_load(p + 8, 2'd3, 0, 1);
    older = order_load(p, 2'd3, 0, 1);
    young = order_load(p, 2'd3, 0, 1);
    order_wait_alloc(older);
    order_wait_alloc(young);
    order_wait_alloc(other);
    a = cycle + 2;
    x = a + 8;
    u_cache.script(ORDER_HIT);
    u_cache.script(ORDER_MISS, 5);
    order_release(young, a);
    order_release(other, a + 1);
    order_remote_at(p, fresh, x - 1);
    order_release(older, x - 1);
    order_wait_log(x + 8);

    order_check_a(what, young, a);
    order_check_a(what, other, a + 1);
    order_check_a(what, older, x - 1);
    order_expect_first({what, ", younger load"}, young, old, 0);
    order_expect_cancel(what, other);
    mc_expect_remote(what, x - 1, p);
    mc_expect_refill(what, x, p);
    if (order_log[x].inv) order_fail($sformatf("%s: invalidate in cycle %0d, the refill cycle", what, x));
    order_expect_first({what, ", older load reads the new value"}, older, fresh, 0);
    order_expect_no_report(what, a, x);
    order_expect_report({what, ", older load reports the younger"}, x + 1, young, 0);
    order_expect_retry({what, ", third load released by the refill"}, other, a + 4, x + 3, u_cache.read(dw_of(p + 8)),
                       0);
    mc_finish();
  endtask

  // The cache takes a committed sd in cycle y with the younger ld in A, and
  // a remote write to the low word lands in y. The ld reads both from the
  // cache in y+1.
  task automatic test_mc_accept_late();
    string what;
    longint unsigned x;
    longint unsigned stored;
    longint unsigned fresh;
    longint unsigned value;
    int load;
    int y;
    what = "store taken and remote write with the load in A";
    x = MC_BASE + 64'h100;
    order_begin();
    u_cache.st_ready_pct = 0;
    stored = {$urandom, $urandom};
    fresh = {$urandom, $urandom};
    value = merge(stored, 8'h0f, fresh);
    void'(order_store(x, 2'd3, stored, 0));
    load = order_load(x, 2'd3, 0, 1);
    order_wait_alloc(load);
    order_wait_committed_stores(1);
    y = cycle + 3;
    order_release(load, y);
    order_goto(y);
    u_cache.st_ready_pct = 100;
    u_remote.seeds.push_back('{addr: dw_of(x), mask: 8'h0f, data: fresh});
    order_wait_log(y + 4);

    order_check_a(what, load, y);
    for (int c = y - 2; c < y; c++)
      if (!order_log[c].st_valid || order_log[c].st_take)
        order_fail($sformatf("%s: store write valid %0d, taken %0d in cycle %0d, expected it offered and waiting", what,
                             order_log[c].st_valid, order_log[c].st_take, c));
    mc_expect_taken(what, y, x);
    mc_expect_remote(what, y, x);
    order_expect_first({what, ", load reads the cache and not the entry"}, load, value, 0);
    mc_finish();
  endtask

  task automatic model_test(input string name, output bit known);
    known = 1;
    case (name)
      "mc_refill_inv": test_mc_refill_inv();
      "mc_drain_remote": test_mc_drain_remote();
      "mc_late_data": test_mc_late_data();
      "mc_inv_late": test_mc_inv_late();
      "mc_accept_late": test_mc_accept_late();
      default: known = 0;
    endcase
  endtask
