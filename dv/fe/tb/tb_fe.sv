// Fetch front end testbench
`timescale 1ns / 1ps
module tb_fe;
  import rq_fe_tb_pkg::*;

  bit clk;
  bit rst_n = 1;
  bit [63:0] rq_fe_reset_pc;
  wire rq_fe_walk_active;

  // decode port
  wire [3:0] rq_fe_dec_valid;
  wire rq_fe_dec_ready;
  wire [127:0] rq_fe_dec_word;
  wire [4*PC_W-1:0] rq_fe_dec_pc;
  wire [4*ID_W-1:0] rq_fe_dec_ftq_id;
  wire [3:0] rq_fe_dec_block_end;
  wire [3:0] rq_fe_dec_pred_taken;
  wire [4*PC_W-1:0] rq_fe_dec_pred_target;
  wire [3:0] rq_fe_dec_fault;

  // backend
  wire rq_fe_redirect_valid;
  wire [ID_W-1:0] rq_fe_redirect_ftq_id;
  wire [1:0] rq_fe_redirect_slot;
  wire rq_fe_redirect_taken;
  wire [63:0] rq_fe_redirect_pc;
  wire rq_fe_flush_valid;
  wire [ID_W-1:0] rq_fe_flush_ftq_id;
  wire [1:0] rq_fe_flush_slot;
  wire [63:0] rq_fe_flush_pc;
  wire [2:0] rq_fe_commit_blocks;

  // instruction cache
  wire rq_fe_ic_req_valid;
  wire [PC_W-5:0] rq_fe_ic_req_addr;
  wire rq_fe_ic_rsp_hit;
  wire rq_fe_ic_rsp_miss;
  wire rq_fe_ic_rsp_nack;
  wire rq_fe_ic_rsp_error;
  wire [127:0] rq_fe_ic_rsp_data;
  wire rq_fe_ic_refill_valid;
  wire [PC_W-7:0] rq_fe_ic_refill_line;
  wire rq_fe_ic_pf_valid;
  wire [PC_W-7:0] rq_fe_ic_pf_line;

  // performance events
  wire rq_fe_ev_override;
  wire [4:0] rq_fe_ev_early_redirect;
  wire rq_fe_ev_redirect;
  wire rq_fe_ev_flush;
  wire rq_fe_ev_stall_ftq;
  wire rq_fe_ev_stall_train;
  wire rq_fe_ev_stall_walk;
  wire rq_fe_ev_ic_miss;
  wire rq_fe_ev_ic_nack;
  wire rq_fe_ev_ic_error;
  wire rq_fe_ev_ibuf_empty;
  wire rq_fe_ev_train_block;
  wire rq_fe_ev_array_write;
  wire rq_fe_ev_alloc;
  wire rq_fe_ev_alloc_fail;
  wire rq_fe_ev_useful_clear;

  rq_fe u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rq_fe_reset_pc(rq_fe_reset_pc),
      .rq_fe_walk_active(rq_fe_walk_active),
      .rq_fe_dec_valid(rq_fe_dec_valid),
      .rq_fe_dec_ready(rq_fe_dec_ready),
      .rq_fe_dec_word(rq_fe_dec_word),
      .rq_fe_dec_pc(rq_fe_dec_pc),
      .rq_fe_dec_ftq_id(rq_fe_dec_ftq_id),
      .rq_fe_dec_block_end(rq_fe_dec_block_end),
      .rq_fe_dec_pred_taken(rq_fe_dec_pred_taken),
      .rq_fe_dec_pred_target(rq_fe_dec_pred_target),
      .rq_fe_dec_fault(rq_fe_dec_fault),
      .rq_fe_redirect_valid(rq_fe_redirect_valid),
      .rq_fe_redirect_ftq_id(rq_fe_redirect_ftq_id),
      .rq_fe_redirect_slot(rq_fe_redirect_slot),
      .rq_fe_redirect_taken(rq_fe_redirect_taken),
      .rq_fe_redirect_pc(rq_fe_redirect_pc),
      .rq_fe_flush_valid(rq_fe_flush_valid),
      .rq_fe_flush_ftq_id(rq_fe_flush_ftq_id),
      .rq_fe_flush_slot(rq_fe_flush_slot),
      .rq_fe_flush_pc(rq_fe_flush_pc),
      .rq_fe_commit_blocks(rq_fe_commit_blocks),
      .rq_fe_ic_req_valid(rq_fe_ic_req_valid),
      .rq_fe_ic_req_addr(rq_fe_ic_req_addr),
      .rq_fe_ic_rsp_hit(rq_fe_ic_rsp_hit),
      .rq_fe_ic_rsp_miss(rq_fe_ic_rsp_miss),
      .rq_fe_ic_rsp_nack(rq_fe_ic_rsp_nack),
      .rq_fe_ic_rsp_error(rq_fe_ic_rsp_error),
      .rq_fe_ic_rsp_data(rq_fe_ic_rsp_data),
      .rq_fe_ic_refill_valid(rq_fe_ic_refill_valid),
      .rq_fe_ic_refill_line(rq_fe_ic_refill_line),
      .rq_fe_ic_pf_valid(rq_fe_ic_pf_valid),
      .rq_fe_ic_pf_line(rq_fe_ic_pf_line),
      .rq_fe_ev_override(rq_fe_ev_override),
      .rq_fe_ev_early_redirect(rq_fe_ev_early_redirect),
      .rq_fe_ev_redirect(rq_fe_ev_redirect),
      .rq_fe_ev_flush(rq_fe_ev_flush),
      .rq_fe_ev_stall_ftq(rq_fe_ev_stall_ftq),
      .rq_fe_ev_stall_train(rq_fe_ev_stall_train),
      .rq_fe_ev_stall_walk(rq_fe_ev_stall_walk),
      .rq_fe_ev_ic_miss(rq_fe_ev_ic_miss),
      .rq_fe_ev_ic_nack(rq_fe_ev_ic_nack),
      .rq_fe_ev_ic_error(rq_fe_ev_ic_error),
      .rq_fe_ev_ibuf_empty(rq_fe_ev_ibuf_empty),
      .rq_fe_ev_train_block(rq_fe_ev_train_block),
      .rq_fe_ev_array_write(rq_fe_ev_array_write),
      .rq_fe_ev_alloc(rq_fe_ev_alloc),
      .rq_fe_ev_alloc_fail(rq_fe_ev_alloc_fail),
      .rq_fe_ev_useful_clear(rq_fe_ev_useful_clear)
  );

  // bus-functional models
  rq_fe_tb_cache u_cache (
      .clk(clk),
      .req_valid(rq_fe_ic_req_valid),
      .req_addr(rq_fe_ic_req_addr),
      .rsp_hit(rq_fe_ic_rsp_hit),
      .rsp_miss(rq_fe_ic_rsp_miss),
      .rsp_nack(rq_fe_ic_rsp_nack),
      .rsp_error(rq_fe_ic_rsp_error),
      .rsp_data(rq_fe_ic_rsp_data),
      .refill_valid(rq_fe_ic_refill_valid),
      .refill_line(rq_fe_ic_refill_line),
      .pf_valid(rq_fe_ic_pf_valid),
      .pf_line(rq_fe_ic_pf_line)
  );

  rq_fe_tb_backend u_backend (
      .clk(clk),
      .walk_active(rq_fe_walk_active),
      .dec_valid(rq_fe_dec_valid),
      .dec_ready(rq_fe_dec_ready),
      .dec_word(rq_fe_dec_word),
      .dec_pc(rq_fe_dec_pc),
      .dec_ftq_id(rq_fe_dec_ftq_id),
      .dec_block_end(rq_fe_dec_block_end),
      .dec_pred_taken(rq_fe_dec_pred_taken),
      .dec_pred_target(rq_fe_dec_pred_target),
      .dec_fault(rq_fe_dec_fault),
      .ev_array_write(rq_fe_ev_array_write),
      .redirect_valid(rq_fe_redirect_valid),
      .redirect_ftq_id(rq_fe_redirect_ftq_id),
      .redirect_slot(rq_fe_redirect_slot),
      .redirect_taken(rq_fe_redirect_taken),
      .redirect_pc(rq_fe_redirect_pc),
      .flush_valid(rq_fe_flush_valid),
      .flush_ftq_id(rq_fe_flush_ftq_id),
      .flush_slot(rq_fe_flush_slot),
      .flush_pc(rq_fe_flush_pc),
      .commit_blocks(rq_fe_commit_blocks)
  );

  always #5 clk = ~clk;

  string test_name;
  int cycle;
  int since_reset = -1;
  int reset_left = 4;
  int errors;
  int max_cycles = 200000;
  int watchdog_limit = 5000;
  int stuck_cycles;
  longint last_progress;
  bit finishing;
  bit debug = $test$plusargs("DEBUG");

  // reset walk and first fetch
  int walk_cycles;
  int walk_events;
  int walk_end = -1;
  int first_decode = -1;
  int first_answer = -1;

  // measuring window: cycles, instructions taken, gaps between bundles
  bit measuring;
  int window_cycles;
  longint window_insns;
  int window_short;
  int window_overrides;
  int window_gaps[$];
  int window_bundles[$];
  int empty_run;
  bit seen_bundle;

  // event counts
  longint ev_override;
  longint ev_early[5];
  longint ev_redirect;
  longint ev_flush;
  longint ev_stall_ftq;
  longint ev_stall_train;
  longint ev_ic_miss;
  longint ev_ic_nack;
  longint ev_ic_error;
  longint ev_ibuf_empty;
  longint ev_train_block;
  longint ev_array_write;
  longint ev_alloc;
  longint ev_alloc_fail;
  longint ev_useful_clear;
  longint requests;
  longint cache_answers_hit;

  // fetch after a taken miss, nack or error
  int wait_kind;
  longint unsigned wait_chunk;
  int wait_from;
  int refill_seen;
  int prev_kind = -1;
  longint unsigned prev_chunk;
  bit prev_refill;
  longint unsigned prev_refill_line;
  longint fetch_waits_checked;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  // one clock: inputs a little after the edge, outputs late in the cycle
  always begin : cycle_process
    @(posedge clk);
    #1;
    cycle++;
    u_backend.cycle = cycle;
    u_cache.cycle = cycle;
    if (reset_left > 0) begin
      rst_n = 0;
      reset_left--;
      since_reset = -1;
      u_backend.clear();
      u_cache.clear();
      wait_kind = 0;
      @(negedge clk);
      check_in_reset();
    end else begin
      if (!rst_n) begin
        rst_n = 1;
        since_reset = 0;
      end else since_reset++;
      u_cache.drive();
      u_backend.drive();
      @(negedge clk);
      sample_all();
    end
  end

  function automatic void sample_all();
    string problem;
    check_outputs();
    if (u_cache.answered_kind >= 0 && first_answer < 0) first_answer = u_cache.answered_kind;
    if (u_cache.sample(problem)) begin
      requests++;
      if (rq_fe_walk_active !== 1'b0) fail("cache request during the walk");
    end
    if (problem != "") fail(problem);
    u_backend.sample();
    check_fetch_wait();
    if (rq_fe_redirect_valid || rq_fe_flush_valid) u_cache.fixed_since_hint = 1;
    count_events();
    measure_window();
    watchdog();
    if (debug) show_cycle();
  endfunction

  function automatic logic [22:0] control_outputs();
    return {rq_fe_dec_valid, rq_fe_ic_req_valid, rq_fe_ic_pf_valid, rq_fe_ev_override, rq_fe_ev_early_redirect,
            rq_fe_ev_redirect, rq_fe_ev_flush, rq_fe_ev_stall_ftq, rq_fe_ev_stall_train, rq_fe_ev_stall_walk,
            rq_fe_ev_ic_miss, rq_fe_ev_ic_nack, rq_fe_ev_ic_error, rq_fe_ev_ibuf_empty, rq_fe_ev_train_block,
            rq_fe_ev_array_write, rq_fe_ev_alloc, rq_fe_ev_alloc_fail, rq_fe_ev_useful_clear};
  endfunction

  function automatic void check_in_reset();
    if (control_outputs() !== '0) fail($sformatf("outputs %b in reset, expected all low", control_outputs()));
    if ({rq_fe_dec_word, rq_fe_dec_pc, rq_fe_dec_ftq_id, rq_fe_dec_block_end, rq_fe_dec_pred_taken,
         rq_fe_dec_pred_target, rq_fe_dec_fault, rq_fe_ic_req_addr, rq_fe_ic_pf_line} !== '0)
      fail("decode, request or prefetch fields not zero in reset");
    if (rq_fe_walk_active !== 1'b1) fail("walk active low in reset");
  endfunction

  // port rules of the decode, cache and prefetch ports
  function automatic void check_outputs();
    logic [3:0] valid = rq_fe_dec_valid;
    if ($isunknown(control_outputs()) || $isunknown(rq_fe_walk_active)) begin
      fail($sformatf("unknown control output %b walk %b", control_outputs(), rq_fe_walk_active));
      return;
    end

    // the walk
    if (rq_fe_walk_active === 1'b1) begin
      walk_cycles++;
      if (walk_end >= 0) fail("walk active again after the walk");
      if (valid != 0 || rq_fe_ic_req_valid || rq_fe_ic_pf_valid) fail("decode, request or prefetch during the walk");
    end else if (walk_end < 0) begin
      walk_end = cycle - 1;
      if (walk_cycles < T0_ROWS || walk_cycles > T0_ROWS + 1)
        fail($sformatf("walk active for %0d cycles after reset, expected %0d", walk_cycles, T0_ROWS));
      if (walk_events < T0_ROWS || walk_events > T0_ROWS + 1) fail($sformatf("%0d walk stall events, expected %0d", walk_events, T0_ROWS));
    end
    if (rq_fe_ev_stall_walk) begin
      walk_events++;
      if (rq_fe_walk_active !== 1'b1) fail("walk stall event outside the walk");
    end

    // first instruction four cycles after the walk when the first answer hits
    if (valid != 0 && first_decode < 0) begin
      first_decode = cycle;
      if (first_answer == 0 && cycle != walk_end + 4)
        fail($sformatf("first instruction at decode in cycle %0d, walk ended in %0d: expected W+4", cycle, walk_end));
    end

    if (!(valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111}))
      fail($sformatf("decode valid %b not contiguous from slot 0", valid));
    for (int k = 0; k < 4; k++) begin
      if (valid[k]) check_slot(k);
    end
    if (rq_fe_ic_req_valid && $isunknown(rq_fe_ic_req_addr)) fail("request address unknown");
  endfunction

  function automatic void check_slot(int k);
    logic [31:0] word = rq_fe_dec_word[32*k+:32];
    logic [PC_W-1:0] pc = rq_fe_dec_pc[PC_W*k+:PC_W];
    logic [PC_W-1:0] target = rq_fe_dec_pred_target[PC_W*k+:PC_W];
    logic end_bit = rq_fe_dec_block_end[k];
    logic taken = rq_fe_dec_pred_taken[k];
    logic fault = rq_fe_dec_fault[k];
    if ($isunknown({word, pc, target, end_bit, taken, fault, rq_fe_dec_ftq_id[ID_W*k+:ID_W]})) begin
      fail($sformatf("decode slot %0d has unknown fields", k));
      return;
    end
    if (pc[1:0] != 0) fail($sformatf("decode slot %0d PC %h not a multiple of four", k, pc));
    if (taken && !end_bit) fail($sformatf("decode slot %0d at %h predicted taken but not a block end", k, pc));
    if (!taken && target != 0) fail($sformatf("decode slot %0d at %h not taken with target %h", k, pc, target));
    if (fault && (word != 0 || !end_bit || taken))
      fail($sformatf("fault at %h with word %h, block end %0d, taken %0d", pc, word, end_bit, taken));
  endfunction

  // The answer events come the cycle after their answer. A taken miss of
  // chunk A waits for a refill of its line and requests A in the next
  // cycle, a nack requests A in the next cycle, and an error requests
  // nothing more. A redirect or flush drops the wait.
  function automatic void check_fetch_wait();
    int kind = rq_fe_ev_ic_miss ? 1 : rq_fe_ev_ic_nack ? 2 : rq_fe_ev_ic_error ? 3 : 0;
    bit request = rq_fe_ic_req_valid === 1'b1;
    longint unsigned chunk = longint'(rq_fe_ic_req_addr);
    int fixed = u_backend.fix_cycle;

    if (wait_kind != 0 && fixed >= wait_from - 1 && fixed < cycle) wait_kind = 0;
    if (kind != 0 && kind == prev_kind && fixed < cycle - 2) begin
      wait_kind = kind;
      wait_chunk = prev_chunk;
      wait_from = cycle - 1;
      refill_seen = kind == 1 && prev_refill && prev_refill_line == prev_chunk >> 2 ? cycle - 1 : -1;
      fetch_waits_checked++;
    end

    case (wait_kind)
      1: begin
        if (request) begin
          if (refill_seen < 0 || cycle != refill_seen + 1 || chunk != wait_chunk)
            fail($sformatf("request of chunk %h while waiting for the refill of line %h (miss of chunk %h in cycle %0d)",
                           chunk, wait_chunk >> 2, wait_chunk, wait_from));
          wait_kind = 0;
        end else if (refill_seen >= 0 && cycle == refill_seen + 1) begin
          fail($sformatf("no request of chunk %h in the cycle after the refill of its line", wait_chunk));
          wait_kind = 0;
        end else if (refill_seen < 0 && rq_fe_ic_refill_valid && longint'(rq_fe_ic_refill_line) == wait_chunk >> 2)
          refill_seen = cycle;
      end
      2: begin
        if (cycle == wait_from + 1 && (!request || chunk != wait_chunk))
          fail($sformatf("nack of chunk %h in cycle %0d not followed by its request", wait_chunk, wait_from));
        if (cycle >= wait_from + 1) wait_kind = 0;
      end
      3: if (request && cycle > wait_from)
        fail($sformatf("request of chunk %h after the error of chunk %h, before any redirect or flush", chunk, wait_chunk));
      default: ;
    endcase
    if (wait_kind != 0 && fixed == cycle) wait_kind = 0;

    prev_kind = u_cache.answered_kind;
    prev_chunk = u_cache.answered_chunk;
    prev_refill = rq_fe_ic_refill_valid;
    prev_refill_line = longint'(rq_fe_ic_refill_line);
  endfunction

  function automatic void count_events();
    if (rq_fe_ev_override) ev_override++;
    for (int i = 0; i < 5; i++) if (rq_fe_ev_early_redirect[i]) ev_early[i]++;
    if (rq_fe_ev_redirect) ev_redirect++;
    if (rq_fe_ev_flush) ev_flush++;
    if (rq_fe_ev_stall_ftq) ev_stall_ftq++;
    if (rq_fe_ev_stall_train) ev_stall_train++;
    if (rq_fe_ev_ic_miss) ev_ic_miss++;
    if (rq_fe_ev_ic_nack) ev_ic_nack++;
    if (rq_fe_ev_ic_error) ev_ic_error++;
    if (rq_fe_ev_ibuf_empty) ev_ibuf_empty++;
    if (rq_fe_ev_train_block) ev_train_block++;
    if (rq_fe_ev_array_write) ev_array_write++;
    if (rq_fe_ev_alloc) ev_alloc++;
    if (rq_fe_ev_alloc_fail) ev_alloc_fail++;
    if (rq_fe_ev_useful_clear) ev_useful_clear++;
    if ($countones(rq_fe_ev_early_redirect) > 1) fail($sformatf("early redirect causes %b at once", rq_fe_ev_early_redirect));
  endfunction

  // Bundles and the empty cycles between them while measuring.
  function automatic void measure_window();
    int taken_now = u_backend.delivered_now;
    if (!measuring) return;
    window_cycles++;
    window_insns += taken_now;
    if (taken_now < 4) window_short++;
    if (rq_fe_ev_override) window_overrides++;
    if (taken_now == 0) empty_run++;
    else begin
      if (seen_bundle) window_gaps.push_back(empty_run);
      window_bundles.push_back(taken_now);
      seen_bundle = 1;
      empty_run = 0;
    end
  endfunction

  function automatic void start_window();
    measuring = 1;
    window_cycles = 0;
    window_insns = 0;
    window_short = 0;
    window_overrides = 0;
    window_gaps.delete();
    window_bundles.delete();
    empty_run = 0;
    seen_bundle = 0;
  endfunction

  // A hang is an error: nothing delivered or committed for watchdog_limit
  // cycles while the path is not done.
  function automatic void watchdog();
    longint progress = u_backend.delivered + u_backend.committed;
    if (since_reset < 0 || rq_fe_walk_active !== 1'b0 || u_backend.done() || progress != last_progress) stuck_cycles = 0;
    else stuck_cycles++;
    last_progress = progress;
    if (stuck_cycles == watchdog_limit) begin
      fail($sformatf("watchdog: nothing delivered or committed for %0d cycles", watchdog_limit));
      u_backend.show_head();
      finishing = 1;
    end
    if (cycle == max_cycles) begin
      fail($sformatf("cycle limit %0d reached", max_cycles));
      u_backend.show_head();
      finishing = 1;
    end
  endfunction

  function automatic void show_cycle();
    for (int k = 0; k < 4; k++)
      if (rq_fe_dec_valid[k])
        $display("DBG %0d dec%0d pc %h word %h id %0d end %0d taken %0d target %h fault %0d ready %0d", cycle, k,
                 rq_fe_dec_pc[PC_W*k+:PC_W], rq_fe_dec_word[32*k+:32], rq_fe_dec_ftq_id[ID_W*k+:ID_W],
                 rq_fe_dec_block_end[k], rq_fe_dec_pred_taken[k], rq_fe_dec_pred_target[PC_W*k+:PC_W],
                 rq_fe_dec_fault[k], rq_fe_dec_ready);
    if (rq_fe_ic_req_valid) $display("DBG %0d request chunk %h", cycle, rq_fe_ic_req_addr);
    if (u_cache.answered_kind >= 0) $display("DBG %0d answer %0d chunk %h", cycle, u_cache.answered_kind, u_cache.answered_chunk);
    if (rq_fe_ic_refill_valid) $display("DBG %0d refill line %h", cycle, rq_fe_ic_refill_line);
    if (rq_fe_redirect_valid)
      $display("DBG %0d redirect id %0d slot %0d taken %0d pc %h", cycle, rq_fe_redirect_ftq_id, rq_fe_redirect_slot,
               rq_fe_redirect_taken, rq_fe_redirect_pc);
    if (rq_fe_flush_valid)
      $display("DBG %0d flush id %0d slot %0d pc %h", cycle, rq_fe_flush_ftq_id, rq_fe_flush_slot, rq_fe_flush_pc);
    if (rq_fe_commit_blocks != 0) $display("DBG %0d commit %0d", cycle, rq_fe_commit_blocks);
    if (rq_fe_ev_override) $display("DBG %0d override", cycle);
    if (rq_fe_ev_early_redirect != 0) $display("DBG %0d early redirect %b", cycle, rq_fe_ev_early_redirect);
    if (rq_fe_ev_array_write) $display("DBG %0d array write", cycle);
    if (rq_fe_ev_ic_miss | rq_fe_ev_ic_nack | rq_fe_ev_ic_error)
      $display("DBG %0d taken answer miss %0d nack %0d error %0d", cycle, rq_fe_ev_ic_miss, rq_fe_ev_ic_nack,
               rq_fe_ev_ic_error);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Runs until the whole path is delivered and committed.
  task automatic run_path();
    while (!u_backend.done() && !finishing) @(negedge clk);
    wait_cycles(2);
  endtask

  function automatic void report_common();
    $display("MEASURE cycles %0d", cycle);
    $display("MEASURE path_instructions %0d", path_len);
    $display("MEASURE delivered %0d", u_backend.delivered);
    $display("MEASURE committed %0d", u_backend.committed);
    $display("MEASURE mispredicts %0d", u_backend.mispredicts);
    $display("MEASURE redirects %0d", u_backend.redirects);
    $display("MEASURE redirects_wrong_path %0d", u_backend.wrong_redirects);
    $display("MEASURE flushes %0d", u_backend.flushes);
    $display("MEASURE flush_redirect_meets %0d", u_backend.meets);
    $display("MEASURE faults %0d", u_backend.faults_seen);
    $display("MEASURE cache_hits %0d", u_cache.hits);
    $display("MEASURE cache_misses %0d", u_cache.misses);
    $display("MEASURE cache_nacks %0d", u_cache.nacks);
    $display("MEASURE cache_errors %0d", u_cache.errors);
    $display("MEASURE prefetch_hints %0d", u_cache.hints);
    $display("MEASURE ev_override %0d", ev_override);
    $display("MEASURE ev_early_redirect %0d %0d %0d %0d %0d", ev_early[0], ev_early[1], ev_early[2], ev_early[3],
             ev_early[4]);
    $display("MEASURE ev_redirect %0d", ev_redirect);
    $display("MEASURE ev_flush %0d", ev_flush);
    $display("MEASURE ev_stall_ftq %0d", ev_stall_ftq);
    $display("MEASURE ev_stall_train %0d", ev_stall_train);
    $display("MEASURE ev_train_block %0d", ev_train_block);
    $display("MEASURE ev_array_write %0d", ev_array_write);
    $display("MEASURE ev_alloc %0d", ev_alloc);
    $display("MEASURE ev_alloc_fail %0d", ev_alloc_fail);
    $display("MEASURE fetch_waits_checked %0d", fetch_waits_checked);
  endfunction

  // Every applied redirect and flush is counted by its event.
  function automatic void check_event_counts();
    if (ev_redirect != u_backend.redirects)
      fail($sformatf("%0d redirect events for %0d redirects applied", ev_redirect, u_backend.redirects));
    if (ev_flush != u_backend.flushes) fail($sformatf("%0d flush events for %0d flushes", ev_flush, u_backend.flushes));
  endfunction

  `include "rq_fe_tb_progs.svh"
  `include "rq_fe_tb_tests.svh"
  `include "rq_fe_tb_directed.svh"
  `include "rq_fe_tb_pred.svh"
  `include "rq_fe_tb_cover.svh"

  task automatic finish_test();
    int total = errors + u_backend.errors;
    if (!u_backend.done() && !u_backend.broken)
      fail($sformatf("path not done: %0d of %0d instructions delivered, %0d committed", u_backend.exp_idx, path_len,
                     u_backend.committed));
    total = errors + u_backend.errors;
    if (total == 0) $display("TEST %s PASS", test_name);
    else $display("TEST %s FAIL (%0d errors)", test_name, total);
    $finish;
  endtask

  // the first reset asserts before the first clock edge
  initial begin
    #1 rst_n = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    run_test(test_name);
    finish_test();
  end

  // a watchdog stop ends the test at once
  initial begin
    wait (finishing);
    finish_test();
  end

endmodule
