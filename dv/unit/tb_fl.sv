// Free list unit testbench
`timescale 1ns / 1ps

module tb_fl;

  `include "rq_defs.vh"

  parameter NUM_PREGS = 128;
  parameter TAG_W = 7;
  parameter NUM_CKPT = 16;
  parameter RESET_FREE_LAST = 96;

  localparam NUM_MAPPED = NUM_PREGS - 1 - RESET_FREE_LAST;
  localparam FREE_AT_RESET = RESET_FREE_LAST;

  typedef bit [NUM_PREGS-1:0] tagset_t;
  typedef bit [NUM_CKPT-1:0] ckset_t;

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic rq_flush;
  logic [RQ_SLOTS-1:0] rq_cmt_valid;
  logic [RQ_SLOTS*RQ_AREG_W-1:0] rq_cmt_rd;
  logic [RQ_SLOTS*TAG_W-1:0] rq_cmt_new_tag;
  logic [RQ_SLOTS*TAG_W-1:0] rq_cmt_old_tag;
  logic [RQ_SLOTS-1:0] rq_ren_alloc_valid;
  logic [RQ_SLOTS*TAG_W-1:0] rq_ren_alloc_tag;
  logic [RQ_SLOTS*NUM_CKPT-1:0] rq_ren_alloc_mask;
  logic [NUM_CKPT-1:0] rq_ren_kill_vec;
  logic [NUM_CKPT-1:0] rq_ren_clear_vec;
  logic [NUM_CKPT-1:0] rq_ren_release_vec;
  wire [RQ_SLOTS*TAG_W-1:0] rq_fl_head_tag;
  wire [4:0] rq_fl_count;
  wire rq_fl_primed;
  wire [NUM_PREGS-1:0] rq_fl_pool_vec;

  always #5 clk = ~clk;

  rq_fl #(
      .NUM_PREGS(NUM_PREGS),
      .TAG_W(TAG_W),
      .NUM_CKPT(NUM_CKPT),
      .RESET_FREE_LAST(RESET_FREE_LAST)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rq_flush(rq_flush),
      .rq_cmt_valid(rq_cmt_valid),
      .rq_cmt_rd(rq_cmt_rd),
      .rq_cmt_new_tag(rq_cmt_new_tag),
      .rq_cmt_old_tag(rq_cmt_old_tag),
      .rq_ren_alloc_valid(rq_ren_alloc_valid),
      .rq_ren_alloc_tag(rq_ren_alloc_tag),
      .rq_ren_alloc_mask(rq_ren_alloc_mask),
      .rq_ren_kill_vec(rq_ren_kill_vec),
      .rq_ren_clear_vec(rq_ren_clear_vec),
      .rq_ren_release_vec(rq_ren_release_vec),
      .rq_fl_head_tag(rq_fl_head_tag),
      .rq_fl_count(rq_fl_count),
      .rq_fl_primed(rq_fl_primed)
  );

  // free, buffered and in-pick tags, observed inside the unit
  assign rq_fl_pool_vec = dut.rq_fl_pool_vec;

  // reorder buffer as the core would keep it
  typedef struct {
    int rd;
    int new_tag;
    int old_tag;
    ckset_t mask;
    bit branch;
    bit resolved;
    int ckpt;
    int cycle;
  } rob_op_t;

  rob_op_t rob[$];
  int cmt_map[RQ_NUM_AREGS];
  int spec_map[RQ_NUM_AREGS];
  ckset_t ckpt_taken;
  int ckpt_cycle[NUM_CKPT];
  ckset_t ckpt_branch_mask[NUM_CKPT];

  // free list model
  tagset_t held;
  tagset_t alloc_vec[NUM_CKPT];
  tagset_t pool_now;
  tagset_t pool_prev1;
  tagset_t pool_prev2;

  // tag buffer by sequence number, values filled in as they reach the head
  int buffer_seq[$];
  int seq_value[int];
  int next_seq;

  typedef struct {
    int first;
    int last;
    int ahead_first;
    tagset_t cand;
  } group_t;
  group_t groups[$];

  int cyc;
  int since_empty;
  int count_prev;
  int pops_prev;
  bit flush_prev;
  int errors;
  int test_errors;
  int popped[$];
  int starve_cycles;
  bit primed_prev;

  // stimulus of one cycle
  int st_slots;
  bit st_has_rd[RQ_SLOTS];
  int st_rd[RQ_SLOTS];
  bit st_branch[RQ_SLOTS];
  int st_ckpt[RQ_SLOTS];
  int st_commits;
  bit st_resolve;
  bit st_mispredict;
  int st_rtag;
  ckset_t st_skip_release;
  bit st_raw_mask;
  bit st_flush;

  function automatic int head(int k);
    return int'(rq_fl_head_tag[k*TAG_W+:TAG_W]);
  endfunction

  function automatic int popcount(tagset_t s);
    int n = 0;
    for (int i = 0; i < NUM_PREGS; i++) n += s[i];
    return n;
  endfunction

  function automatic tagset_t onehot(int t);
    tagset_t s = '0;
    s[t] = 1'b1;
    return s;
  endfunction

  task automatic fail(string msg);
    errors++;
    test_errors++;
    $error("cycle %0d: %s", cyc, msg);
    if (errors >= 50) $fatal(1, "stopping after %0d errors", errors);
  endtask

  function automatic tagset_t expected_pool();
    tagset_t p = ~held;
    p[0] = 1'b0;
    return p;
  endfunction

  function automatic tagset_t buffer_values();
    tagset_t s = '0;
    foreach (buffer_seq[i]) if (seq_value.exists(buffer_seq[i])) s[seq_value[buffer_seq[i]]] = 1'b1;
    return s;
  endfunction

  // model reset and flush
  task automatic model_clear_pipe();
    buffer_seq.delete();
    groups.delete();
    for (int t = 0; t < NUM_CKPT; t++) alloc_vec[t] = '0;
    ckpt_taken = '0;
    rob.delete();
    held = '0;
    for (int r = 1; r < RQ_NUM_AREGS; r++) begin
      spec_map[r] = cmt_map[r];
      if (cmt_map[r] != 0) held[cmt_map[r]] = 1'b1;
    end
    pool_now = '0;
    pool_prev1 = '0;
    pool_prev2 = '0;
    since_empty = 0;
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    clear_inputs();
    repeat (3) @(posedge clk);
    cmt_map[0] = 0;
    for (int r = 1; r < RQ_NUM_AREGS; r++) cmt_map[r] = (r <= NUM_MAPPED) ? RESET_FREE_LAST + r : 0;
    model_clear_pipe();
    count_prev = 0;
    pops_prev = 0;
    flush_prev = 1'b1;
    #1;
    rst_n = 1'b1;
    cyc = 0;
    #1;
    observe();
  endtask

  task automatic clear_inputs();
    rq_flush = 1'b0;
    rq_cmt_valid = '0;
    rq_cmt_rd = '0;
    rq_cmt_new_tag = '0;
    rq_cmt_old_tag = '0;
    rq_ren_alloc_valid = '0;
    rq_ren_alloc_tag = '0;
    rq_ren_alloc_mask = '0;
    rq_ren_kill_vec = '0;
    rq_ren_clear_vec = '0;
    rq_ren_release_vec = '0;
  endtask

  task automatic clear_stim();
    st_slots = 0;
    for (int i = 0; i < RQ_SLOTS; i++) begin
      st_has_rd[i] = 0;
      st_rd[i] = 0;
      st_branch[i] = 0;
      st_ckpt[i] = 0;
    end
    st_commits = 0;
    st_resolve = 0;
    st_mispredict = 0;
    st_rtag = 0;
    st_skip_release = '0;
    st_raw_mask = 0;
    st_flush = 0;
  endtask

  function automatic int alloc_slots();
    int n = 0;
    for (int i = 0; i < st_slots; i++) n += st_has_rd[i];
    return n;
  endfunction

  function automatic int free_ckpt();
    int c[$];
    for (int t = 0; t < NUM_CKPT; t++) if (!ckpt_taken[t]) c.push_back(t);
    if (c.size() == 0) return -1;
    return c[$urandom_range(c.size() - 1)];
  endfunction

  function automatic bit is_live(int t);
    return ckpt_taken[t] && (cyc - ckpt_cycle[t] >= 2);
  endfunction

  function automatic int branch_index(int t);
    foreach (rob[i]) if (rob[i].branch && !rob[i].resolved && rob[i].ckpt == t) return i;
    return -1;
  endfunction

  // Under Verilator a task is inlined at every call, so there the cycle runs
  // in a process of its own and the build holds one copy of it.
`ifdef VERILATOR
  bit step_request;

  always begin
    wait (step_request);
    step_body();
    step_request = 0;
  end

  task automatic step();
    step_request = 1;
    wait (!step_request);
  endtask
`else
  task automatic step();
    step_body();
  endtask
`endif

  // drive one cycle from the stimulus, advance, update the model, check
  // Inputs are driven with blocking writes 1 ns after the edge. Verilator
  // keeps only one of several non-blocking writes that a suspended process
  // makes to one variable in a time step.
  task automatic step_body();
    ckset_t kill;
    ckset_t clear;
    ckset_t release_set;
    ckset_t mask;
    int k;
    int ncommit;
    rob_op_t op;
    rob_op_t bundle[$];
    int alloc_tags[$];
    ckset_t alloc_masks[$];
    logic [RQ_SLOTS-1:0] cmt_valid;
    logic [RQ_SLOTS*RQ_AREG_W-1:0] cmt_rd;
    logic [RQ_SLOTS*TAG_W-1:0] cmt_new_tag;
    logic [RQ_SLOTS*TAG_W-1:0] cmt_old_tag;
    logic [RQ_SLOTS-1:0] alloc_valid;
    logic [RQ_SLOTS*TAG_W-1:0] alloc_tag;
    logic [RQ_SLOTS*NUM_CKPT-1:0] alloc_mask;

    kill = '0;
    clear = '0;
    release_set = '0;

    // commits from the head
    ncommit = 0;
    cmt_valid = '0;
    cmt_rd = '0;
    cmt_new_tag = '0;
    cmt_old_tag = '0;
    while (ncommit < st_commits && ncommit < rob.size()) begin
      op = rob[ncommit];
      if (op.mask != 0 || (op.branch && !op.resolved) || cyc - op.cycle < 2) break;
      cmt_valid[ncommit] = 1'b1;
      cmt_rd[ncommit*RQ_AREG_W+:RQ_AREG_W] = op.rd;
      cmt_new_tag[ncommit*TAG_W+:TAG_W] = op.new_tag;
      cmt_old_tag[ncommit*TAG_W+:TAG_W] = op.old_tag;
      ncommit++;
    end
    rq_cmt_valid = cmt_valid;
    rq_cmt_rd = cmt_rd;
    rq_cmt_new_tag = cmt_new_tag;
    rq_cmt_old_tag = cmt_old_tag;

    // branch resolve
    if (st_resolve && !st_flush) begin
      if (st_mispredict) begin
        kill[st_rtag] = 1'b1;
        release_set[st_rtag] = 1'b1;
        for (int u = 0; u < NUM_CKPT; u++)
          if (is_live(u) && ckpt_branch_mask[u][st_rtag] && !st_skip_release[u]) release_set[u] = 1'b1;
      end else begin
        clear[st_rtag] = 1'b1;
        release_set[st_rtag] = 1'b1;
      end
    end
    if (st_flush) release_set = '1;
    rq_ren_kill_vec = kill;
    rq_ren_clear_vec = clear;
    rq_ren_release_vec = release_set;
    rq_flush = st_flush;

    // rename bundle
    alloc_valid = '0;
    alloc_tag = '0;
    alloc_mask = '0;
    mask = ckpt_taken;
    k = 0;
    if (kill == 0 && !st_flush && alloc_slots() <= rq_fl_count)
      for (int i = 0; i < st_slots; i++) begin
        op.rd = st_has_rd[i] ? st_rd[i] : 0;
        op.branch = st_branch[i];
        op.resolved = 0;
        op.ckpt = st_ckpt[i];
        op.cycle = cyc;
        op.mask = mask & ~clear;
        op.new_tag = 0;
        op.old_tag = 0;
        if (st_has_rd[i]) begin
          op.new_tag = head(k);
          op.old_tag = spec_map[op.rd];
          spec_map[op.rd] = op.new_tag;
          alloc_valid[i] = 1'b1;
          alloc_tag[i*TAG_W+:TAG_W] = op.new_tag;
          alloc_mask[i*NUM_CKPT+:NUM_CKPT] = st_raw_mask ? mask : (mask & ~clear);
          alloc_tags.push_back(op.new_tag);
          alloc_masks.push_back(mask & ~clear);
          k++;
        end
        bundle.push_back(op);
        if (st_branch[i] && alloc_vec[st_ckpt[i]] != 0) fail("testbench: reused checkpoint has a vector");
        if (st_branch[i] && ckpt_taken[st_ckpt[i]]) fail($sformatf("testbench: checkpoint %0d taken twice", st_ckpt[i]));
        if (st_branch[i]) mask[st_ckpt[i]] = 1'b1;
      end
    rq_ren_alloc_valid = alloc_valid;
    rq_ren_alloc_tag = alloc_tag;
    rq_ren_alloc_mask = alloc_mask;

    count_prev = rq_fl_count;
    @(posedge clk);

    // commits
    for (int i = 0; i < ncommit; i++) begin
      op = rob.pop_front();
      if (op.rd != 0) begin
        cmt_map[op.rd] = op.new_tag;
        held[op.old_tag] = 1'b0;
      end
    end

    // resolve and mispredict
    if (kill != 0) begin
      int bi;
      tagset_t killed_tags;
      tagset_t returned;
      bi = branch_index(st_rtag);
      if (bi < 0) fail("testbench: mispredicted branch not found");
      killed_tags = '0;
      for (int i = rob.size() - 1; i > bi; i--) begin
        if (rob[i].new_tag != 0) killed_tags[rob[i].new_tag] = 1'b1;
        if (rob[i].branch && !rob[i].resolved) ckpt_taken[rob[i].ckpt] = 1'b0;
        rob.delete(i);
      end
      if (bi >= 0) rob[bi].resolved = 1'b1;
      returned = alloc_vec[st_rtag];
      if (returned != killed_tags) fail($sformatf("testbench: allocation vector model differs from the killed ops: %h vs %h t=%0d", returned, killed_tags, st_rtag));
      held &= ~returned;
      for (int u = 0; u < NUM_CKPT; u++) alloc_vec[u] &= ~returned;
      for (int r = 1; r < RQ_NUM_AREGS; r++) spec_map[r] = cmt_map[r];
      foreach (rob[i]) if (rob[i].rd != 0) spec_map[rob[i].rd] = rob[i].new_tag;
      ckpt_taken[st_rtag] = 1'b0;
    end
    if (clear != 0) begin
      int bi;
      bi = branch_index(st_rtag);
      if (bi < 0) fail("testbench: resolved branch not found");
      else rob[bi].resolved = 1'b1;
      foreach (rob[i]) rob[i].mask &= ~clear;
      for (int u = 0; u < NUM_CKPT; u++) ckpt_branch_mask[u] &= ~clear;
      ckpt_taken[st_rtag] = 1'b0;
    end
    for (int u = 0; u < NUM_CKPT; u++) if (release_set[u]) alloc_vec[u] = '0;

    // allocation
    pops_prev = alloc_tags.size();
    foreach (alloc_tags[i]) begin
      int seq;
      held[alloc_tags[i]] = 1'b1;
      for (int u = 0; u < NUM_CKPT; u++) if (alloc_masks[i][u]) alloc_vec[u][alloc_tags[i]] = 1'b1;
      seq = buffer_seq.pop_front();
      if (seq_value[seq] != alloc_tags[i]) fail("testbench: popped tag is not the buffer head");
      popped.push_back(alloc_tags[i]);
    end
    foreach (bundle[i]) begin
      rob.push_back(bundle[i]);
      if (bundle[i].branch) begin
        ckpt_taken[bundle[i].ckpt] = 1'b1;
        ckpt_cycle[bundle[i].ckpt] = cyc;
        ckpt_branch_mask[bundle[i].ckpt] = bundle[i].mask;
      end
    end

    // flush after the commits of its cycle
    if (st_flush) model_clear_pipe();
    flush_prev = st_flush;

    #1;
    cyc++;
    since_empty++;
    clear_inputs();
    observe();
    clear_stim();
  endtask

  // compare the outputs of the new cycle with the model
  task automatic observe();
    int base;
    int arrivals;
    int count;
    tagset_t known;
    tagset_t cand;

    count = rq_fl_count;
    pool_prev2 = pool_prev1;
    pool_prev1 = pool_now;
    pool_now = expected_pool();

    // self-check: held tags are the committed map and the renamed ops
    begin
      tagset_t h = '0;
      for (int r = 1; r < RQ_NUM_AREGS; r++) if (cmt_map[r] != 0) h[cmt_map[r]] = 1'b1;
      foreach (rob[i]) if (rob[i].new_tag != 0) h[rob[i].new_tag] = 1'b1;
      if (h != held) fail("testbench: held set differs from map and reorder buffer");
    end

    // conservation
    if (rq_fl_pool_vec !== pool_now)
      fail($sformatf("pool %h, expected %h (extra %h, missing %h)", rq_fl_pool_vec, pool_now,
                     rq_fl_pool_vec & ~pool_now, pool_now & ~rq_fl_pool_vec));

    // primed means at least four tags next cycle before any pop
    if (cyc > 0 && pops_prev == 0 && !flush_prev && primed_prev !== (count >= 4))
      fail($sformatf("primed was %b, buffer now holds %0d", primed_prev, count));
    primed_prev = rq_fl_primed;

    // buffer accounting
    if (count > RQ_TAGBUF_DEPTH) fail($sformatf("count %0d over buffer depth", count));
    base = flush_prev ? 0 : count_prev - pops_prev;
    if (flush_prev && count != 0) fail($sformatf("buffer holds %0d right after flush or reset", count));
    arrivals = count - base;
    if (arrivals < 0 || arrivals > RQ_SLOTS) begin
      fail($sformatf("count went from %0d to %0d with %0d pops", count_prev, count, pops_prev));
      if (arrivals < 0) arrivals = 0;
    end
    if (arrivals > 0) begin
      group_t g;
      g.first = next_seq;
      g.last = next_seq + arrivals - 1;
      g.ahead_first = buffer_seq.size() ? buffer_seq[0] : next_seq;
      g.cand = pool_now & pool_prev1 & pool_prev2;
      groups.push_back(g);
      for (int i = 0; i < arrivals; i++) buffer_seq.push_back(next_seq++);
    end

    // reveal head tags
    known = buffer_values();
    for (int k = 0; k < RQ_SLOTS && k < buffer_seq.size(); k++) begin
      int v = head(k);
      int s = buffer_seq[k];
      if (seq_value.exists(s)) begin
        if (seq_value[s] != v) fail($sformatf("head %0d shows tag %0d, buffer holds %0d", k, v, seq_value[s]));
      end else begin
        if (v == 0 || v >= NUM_PREGS) fail($sformatf("head %0d shows tag %0d", k, v));
        else if (!pool_now[v]) fail($sformatf("head %0d shows tag %0d, which is handed out", k, v));
        else if (known[v]) fail($sformatf("head %0d shows tag %0d twice in the buffer", k, v));
        seq_value[s] = v;
        known[v] = 1'b1;
      end
    end

    // four lowest free tags per pick
    while (groups.size() && seq_value.exists(groups[0].last)) begin
      group_t g = groups.pop_front();
      tagset_t mine = '0;
      tagset_t ahead = '0;
      int top = 0;
      for (int s = g.first; s <= g.last; s++) begin
        mine[seq_value[s]] = 1'b1;
        if (seq_value[s] > top) top = seq_value[s];
      end
      for (int s = g.ahead_first; s < g.first; s++) if (seq_value.exists(s)) ahead[seq_value[s]] = 1'b1;
      cand = g.cand & ~mine & ~ahead;
      for (int y = 1; y < top; y++)
        if (cand[y]) begin
          fail($sformatf("pick took tag %0d while lower tag %0d was free", top, y));
          break;
        end
    end

    // no starvation: tags free since two cycles back must reach the buffer
    if (count < RQ_SLOTS && since_empty >= 2) begin
      cand = pool_now & pool_prev1 & pool_prev2 & ~known;
      if (popcount(cand) >= RQ_SLOTS - count) begin
        starve_cycles++;
        fail($sformatf("buffer holds %0d while %0d tags are free", count, popcount(cand)));
      end
    end
  endtask

  // random stimulus of one cycle
  task automatic random_stim(int p_bundle, int p_commit, int p_branch, int p_resolve, int p_mispredict,
                             int p_flush);
    clear_stim();
    if ($urandom_range(99) < p_bundle) begin
      int c;
      st_slots = $urandom_range(1, RQ_SLOTS);
      for (int i = 0; i < st_slots; i++) begin
        st_has_rd[i] = $urandom_range(9) != 0;
        st_rd[i] = $urandom_range(1, NUM_MAPPED);
        if ($urandom_range(99) < p_branch) begin
          c = free_ckpt();
          for (int j = 0; j < i; j++) if (st_branch[j] && st_ckpt[j] == c) c = -1;
          if (c >= 0) begin
            st_branch[i] = 1;
            st_ckpt[i] = c;
            st_has_rd[i] = 0;
          end
        end
      end
    end
    st_commits = ($urandom_range(99) < p_commit) ? $urandom_range(1, RQ_SLOTS) : 0;
    if ($urandom_range(99) < p_resolve) begin
      int c[$];
      for (int t = 0; t < NUM_CKPT; t++) if (is_live(t) && cyc - ckpt_cycle[t] >= 3) c.push_back(t);
      if (c.size()) begin
        st_resolve = 1;
        st_rtag = c[$urandom_range(c.size() - 1)];
        st_mispredict = $urandom_range(99) < p_mispredict;
        st_raw_mask = $urandom_range(1);
      end
    end
    st_flush = $urandom_range(999) < p_flush;
  endtask

  task automatic start_test();
    test_errors = 0;
    popped.delete();
    starve_cycles = 0;
    do_reset();
  endtask

  task automatic end_test(string name);
    if (test_errors == 0) $display("TEST %s PASS", name);
    else $error("TEST %s FAIL (%0d errors)", name, test_errors);
  endtask

  // bundle of n ops that each write a register
  task automatic plain_bundle(int n, int rd = 0);
    st_slots = n;
    for (int i = 0; i < n; i++) begin
      st_has_rd[i] = 1;
      st_rd[i] = rd ? rd : $urandom_range(1, NUM_MAPPED);
    end
  endtask

  task automatic wait_count(int n);
    int guard = 0;
    while (rq_fl_count < n && guard < 20) begin
      step();
      guard++;
    end
  endtask

  // tests

  task automatic test_reset_order();
    int expect_tag = 1;
    start_test();
    if (rq_fl_count != 0) fail("buffer not empty in cycle 0");
    step();
    if (!rq_fl_primed) fail("primed low in cycle 1");
    step();
    if (rq_fl_count < RQ_SLOTS) fail($sformatf("buffer holds %0d in cycle 2", rq_fl_count));
    for (int c = 0; c < FREE_AT_RESET + 10; c++) begin
      plain_bundle(rq_fl_count < RQ_SLOTS ? rq_fl_count : RQ_SLOTS);
      step();
    end
    if (popped.size() != FREE_AT_RESET) fail($sformatf("%0d tags handed out, expected %0d", popped.size(), FREE_AT_RESET));
    foreach (popped[i]) begin
      if (popped[i] != expect_tag) begin
        fail($sformatf("tag %0d handed out in place of %0d", popped[i], expect_tag));
        break;
      end
      expect_tag++;
    end
    if (rq_fl_count != 0) fail("buffer not empty with every tag handed out");
    end_test("fl_reset_order");
  endtask

  task automatic test_sustained();
    int cycles = 3000;
    int total = 0;
    start_test();
    step();
    step();
    for (int c = 0; c < cycles; c++) begin
      if (NUM_MAPPED >= 8 && rq_fl_count < RQ_SLOTS) fail($sformatf("buffer holds %0d under full rate", rq_fl_count));
      clear_stim();
      plain_bundle(RQ_SLOTS);
      st_commits = RQ_SLOTS;
      if (alloc_slots() <= rq_fl_count) total += RQ_SLOTS;
      step();
    end
    if (NUM_MAPPED >= 8 && total != cycles * RQ_SLOTS)
      fail($sformatf("%0d tags in %0d cycles", total, cycles));
    $display("sustained: %0d tags in %0d cycles", total, cycles);
    end_test("fl_sustained");
  endtask

  task automatic test_commit_free();
    int first_small = -1;
    int freed[$];
    start_test();
    wait_count(RQ_SLOTS);

    // every op writes x1, so commits free the tags just handed out
    for (int c = 0; c < 8; c++) begin
      wait_count(RQ_SLOTS);
      plain_bundle(NUM_MAPPED >= 8 ? RQ_SLOTS : 1, 1);
      step();
    end
    repeat (2) step();
    for (int c = 0; c < 3; c++) begin
      st_commits = RQ_SLOTS;
      step();
    end

    // the freed tags must come back ahead of every higher one
    for (int c = 0; c < 40; c++) begin
      wait_count(1);
      plain_bundle(rq_fl_count < RQ_SLOTS ? rq_fl_count : RQ_SLOTS, 2);
      step();
    end
    foreach (popped[i]) if (i >= 8 && popped[i] < 8 && first_small < 0) first_small = i;
    if (first_small < 0) fail("freed low tags never handed out again");
    end_test("fl_commit_free");
  endtask

  task automatic test_resolve_clear();
    int t;
    start_test();
    wait_count(RQ_SLOTS);

    // branch t, then ops carrying t
    t = 3;
    st_slots = 2;
    st_branch[0] = 1;
    st_ckpt[0] = t;
    st_has_rd[1] = 1;
    st_rd[1] = 1;
    step();
    for (int c = 0; c < 3; c++) begin
      wait_count(RQ_SLOTS);
      plain_bundle(2);
      step();
    end

    // resolve t while an op carrying t allocates
    wait_count(RQ_SLOTS);
    plain_bundle(2);
    st_resolve = 1;
    st_rtag = t;
    st_raw_mask = 1;
    step();
    repeat (4) begin
      st_commits = RQ_SLOTS;
      step();
    end

    // reuse t and mispredict it: only the new ops' tags may return
    wait_count(RQ_SLOTS);
    st_slots = 2;
    st_branch[0] = 1;
    st_ckpt[0] = t;
    st_has_rd[1] = 1;
    st_rd[1] = 2;
    step();
    wait_count(RQ_SLOTS);
    plain_bundle(2);
    step();
    repeat (3) step();
    st_resolve = 1;
    st_mispredict = 1;
    st_rtag = t;
    step();
    repeat (6) step();
    end_test("fl_resolve_clear");
  endtask

  task automatic test_mispredict_not_live();
    int t = 5;
    int u = 9;
    start_test();
    wait_count(RQ_SLOTS);

    // branch t with younger ops
    st_slots = 2;
    st_branch[0] = 1;
    st_ckpt[0] = t;
    st_has_rd[1] = 1;
    st_rd[1] = 1;
    step();
    repeat (3) begin
      wait_count(RQ_SLOTS);
      plain_bundle(2);
      step();
    end

    // branch u and an op carrying it, then mispredict t while u is still in RN2
    wait_count(RQ_SLOTS);
    st_slots = 3;
    st_has_rd[0] = 1;
    st_rd[0] = 1;
    st_branch[1] = 1;
    st_ckpt[1] = u;
    st_has_rd[2] = 1;
    st_rd[2] = 2;
    step();
    st_resolve = 1;
    st_mispredict = 1;
    st_rtag = t;
    st_skip_release[u] = 1;
    step();
    repeat (3) step();

    // hand the returned tags out again to older ops
    for (int c = 0; c < 12; c++) begin
      wait_count(RQ_SLOTS);
      plain_bundle(NUM_MAPPED >= 8 ? RQ_SLOTS : 1);
      st_commits = RQ_SLOTS;
      step();
    end

    // reuse u and t, then mispredict u: live tags must stay out of the pool
    wait_count(RQ_SLOTS);
    st_slots = 2;
    st_branch[0] = 1;
    st_ckpt[0] = u;
    st_has_rd[1] = 1;
    st_rd[1] = 3;
    step();
    wait_count(RQ_SLOTS);
    plain_bundle(2);
    step();
    wait_count(RQ_SLOTS);
    st_slots = 2;
    st_branch[0] = 1;
    st_ckpt[0] = t;
    st_has_rd[1] = 1;
    st_rd[1] = 1;
    step();
    repeat (3) step();
    st_resolve = 1;
    st_mispredict = 1;
    st_rtag = u;
    step();
    repeat (6) step();
    if (ckpt_taken != 0) fail("testbench: checkpoints still taken");
    end_test("fl_mispredict_not_live");
  endtask

  task automatic test_flush_nearly_empty();
    int target = (FREE_AT_RESET >= 2 * RQ_TAGBUF_DEPTH) ? FREE_AT_RESET - RQ_TAGBUF_DEPTH - 4 : FREE_AT_RESET - 2;
    tagset_t seen = '0;
    start_test();

    // hand out tags until the free vector is nearly empty and the buffer full
    while (popped.size() < target) begin
      wait_count(1);
      plain_bundle(rq_fl_count < RQ_SLOTS ? rq_fl_count : RQ_SLOTS);
      if (popped.size() + st_slots > target) st_slots = target - popped.size();
      step();
    end
    repeat (4) step();
    if (rq_fl_count != RQ_TAGBUF_DEPTH && FREE_AT_RESET >= 2 * RQ_TAGBUF_DEPTH)
      fail($sformatf("buffer holds %0d before the flush, expected it full", rq_fl_count));

    // commits in the flush cycle count first
    st_commits = RQ_SLOTS;
    repeat (3) begin
      st_commits = RQ_SLOTS;
      step();
    end
    st_commits = RQ_SLOTS;
    st_flush = 1;
    step();
    step();
    if (!rq_fl_primed) fail("primed low two cycles after flush");
    step();
    if (rq_fl_count < RQ_SLOTS) fail($sformatf("buffer holds %0d three cycles after flush", rq_fl_count));

    // every tag after the flush is handed out once
    popped.delete();
    for (int c = 0; c < 60; c++) begin
      wait_count(1);
      plain_bundle(rq_fl_count < RQ_SLOTS ? rq_fl_count : RQ_SLOTS);
      step();
    end
    foreach (popped[i]) begin
      if (seen[popped[i]]) fail($sformatf("tag %0d handed out twice after flush", popped[i]));
      seen[popped[i]] = 1'b1;
    end

    // flush again at full rate, with tags in both pick stages
    for (int c = 0; c < 40; c++) begin
      plain_bundle(rq_fl_count < RQ_SLOTS ? rq_fl_count : RQ_SLOTS);
      st_commits = RQ_SLOTS;
      st_flush = (c == 30);
      step();
    end
    end_test("fl_flush_nearly_empty");
  endtask

  task automatic test_random(int cycles);
    start_test();
    for (int c = 0; c < cycles; c++) begin
      random_stim(70, 60, 15, 25, 35, 2);
      step();
      if (c == cycles / 2) do_reset();
    end
    end_test("fl_random");
  endtask

  initial begin
    errors = 0;
    cyc = 0;
    next_seq = 0;
    primed_prev = 0;
    pool_now = '0;
    clear_inputs();
    clear_stim();
    test_reset_order();
    test_sustained();
    test_commit_free();
    test_resolve_clear();
    test_mispredict_not_live();
    test_flush_nearly_empty();
    test_random(6000);
    if (errors == 0) $display("TEST tb_fl PASS");
    else $display("tb_fl: %0d errors", errors);
    $finish;
  end

endmodule
