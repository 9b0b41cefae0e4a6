// Load-store unit testbench
`timescale 1ns / 1ps
module tb_lsu;
  import rq_lsu_tb_pkg::*;

  // fence-queue size of the unit and of the reference model
  parameter FENCES = 8;

  bit clk;
  bit rst_n = 1;

  // allocation
  bit [3:0] rq_lsu_alloc_valid;
  wire rq_lsu_alloc_ready;
  bit [7:0] rq_lsu_alloc_kind;
  bit [15:0] rq_lsu_alloc_fence;
  bit [27:0] rq_lsu_alloc_rob_id;
  bit [63:0] rq_lsu_alloc_mask;
  wire [19:0] rq_lsu_alloc_lq_idx;
  wire [19:0] rq_lsu_alloc_sq_idx;

  // load input
  bit rq_lsu_ld_valid;
  bit rq_lsu_ld_kill;
  bit [4:0] rq_lsu_ld_lq_idx;
  bit [6:0] rq_lsu_ld_tag;
  bit [63:0] rq_lsu_ld_base;
  bit [11:0] rq_lsu_ld_imm;
  bit [1:0] rq_lsu_ld_size;
  bit rq_lsu_ld_signed;
  bit [15:0] rq_lsu_ld_mask;
  wire rq_lsu_ld_slot_free;

  // store input
  bit rq_lsu_st_valid;
  bit rq_lsu_st_kill;
  bit [4:0] rq_lsu_st_sq_idx;
  bit [63:0] rq_lsu_st_base;
  bit [11:0] rq_lsu_st_imm;
  bit [63:0] rq_lsu_st_data;
  bit [1:0] rq_lsu_st_size;
  bit [15:0] rq_lsu_st_mask;

  // commit, resolve, flush
  bit [2:0] rq_lsu_cmt_loads;
  bit [2:0] rq_lsu_cmt_stores;
  bit rq_lsu_br_valid;
  bit rq_lsu_br_mispredict;
  bit [3:0] rq_lsu_br_tag;
  bit rq_lsu_flush;

  // cancel, wakeup, writeback
  wire rq_lsu_cancel_valid;
  wire [6:0] rq_lsu_cancel_tag;
  wire rq_lsu_wake_valid;
  wire [6:0] rq_lsu_wake_tag;
  wire rq_lsu_wb_valid;
  wire [6:0] rq_lsu_wb_tag;
  wire [63:0] rq_lsu_wb_data;

  // completions and report
  wire rq_lsu_ld_cmp_valid;
  wire [6:0] rq_lsu_ld_cmp_rob_id;
  wire [3:0] rq_lsu_ld_cmp_cause;
  wire [63:0] rq_lsu_ld_cmp_addr;
  wire rq_lsu_st_cmp_valid;
  wire [6:0] rq_lsu_st_cmp_rob_id;
  wire [3:0] rq_lsu_st_cmp_cause;
  wire [63:0] rq_lsu_st_cmp_addr;
  wire rq_lsu_fn_cmp_valid;
  wire [6:0] rq_lsu_fn_cmp_rob_id;
  wire [3:0] rq_lsu_fn_cmp_cause;
  wire rq_lsu_viol_valid;
  wire [6:0] rq_lsu_viol_rob_id;

  // events
  wire rq_lsu_evt_fwd;
  wire rq_lsu_evt_viol_st;
  wire rq_lsu_evt_viol_ld;
  wire rq_lsu_evt_miss;
  wire rq_lsu_evt_nack;
  wire rq_lsu_evt_retry;
  wire rq_lsu_evt_fence_hold;
  wire rq_lsu_evt_stall_lq;
  wire rq_lsu_evt_stall_sq;
  wire rq_lsu_evt_stall_fq;

  // cache port
  wire rq_lsu_dc_req_valid;
  wire [36:0] rq_lsu_dc_req_addr;
  bit rq_lsu_dc_hit;
  bit rq_lsu_dc_miss;
  bit rq_lsu_dc_nack;
  bit [63:0] rq_lsu_dc_data;
  bit rq_lsu_dc_refill_valid;
  bit [33:0] rq_lsu_dc_refill_line;
  bit rq_lsu_dc_inv_valid;
  bit [33:0] rq_lsu_dc_inv_line;
  wire rq_lsu_dc_st_valid;
  bit rq_lsu_dc_st_ready;
  wire [36:0] rq_lsu_dc_st_addr;
  wire [7:0] rq_lsu_dc_st_mask;
  wire [63:0] rq_lsu_dc_st_data;

  // remote writes, seen by the reference model
  bit rq_tb_rw_valid;
  bit [36:0] rq_tb_rw_addr;
  bit [7:0] rq_tb_rw_mask;
  bit [63:0] rq_tb_rw_data;

  // A synthesized netlist has no parameters, so it keeps the shipped size.
`ifdef RQ_GATE_LEVEL
  rq_lsu u_dut (
`else
  rq_lsu #(
      .FENCES(FENCES)
  ) u_dut (
`endif
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_alloc_valid(rq_lsu_alloc_valid),
      .rq_lsu_alloc_ready(rq_lsu_alloc_ready),
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lsu_alloc_fence(rq_lsu_alloc_fence),
      .rq_lsu_alloc_rob_id(rq_lsu_alloc_rob_id),
      .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
      .rq_lsu_alloc_lq_idx(rq_lsu_alloc_lq_idx),
      .rq_lsu_alloc_sq_idx(rq_lsu_alloc_sq_idx),
      .rq_lsu_ld_valid(rq_lsu_ld_valid),
      .rq_lsu_ld_kill(rq_lsu_ld_kill),
      .rq_lsu_ld_lq_idx(rq_lsu_ld_lq_idx),
      .rq_lsu_ld_tag(rq_lsu_ld_tag),
      .rq_lsu_ld_base(rq_lsu_ld_base),
      .rq_lsu_ld_imm(rq_lsu_ld_imm),
      .rq_lsu_ld_size(rq_lsu_ld_size),
      .rq_lsu_ld_signed(rq_lsu_ld_signed),
      .rq_lsu_ld_mask(rq_lsu_ld_mask),
      .rq_lsu_ld_slot_free(rq_lsu_ld_slot_free),
      .rq_lsu_st_valid(rq_lsu_st_valid),
      .rq_lsu_st_kill(rq_lsu_st_kill),
      .rq_lsu_st_sq_idx(rq_lsu_st_sq_idx),
      .rq_lsu_st_base(rq_lsu_st_base),
      .rq_lsu_st_imm(rq_lsu_st_imm),
      .rq_lsu_st_data(rq_lsu_st_data),
      .rq_lsu_st_size(rq_lsu_st_size),
      .rq_lsu_st_mask(rq_lsu_st_mask),
      .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
      .rq_lsu_cmt_stores(rq_lsu_cmt_stores),
      .rq_lsu_br_valid(rq_lsu_br_valid),
      .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
      .rq_lsu_br_tag(rq_lsu_br_tag),
      .rq_lsu_flush(rq_lsu_flush),
      .rq_lsu_cancel_valid(rq_lsu_cancel_valid),
      .rq_lsu_cancel_tag(rq_lsu_cancel_tag),
      .rq_lsu_wake_valid(rq_lsu_wake_valid),
      .rq_lsu_wake_tag(rq_lsu_wake_tag),
      .rq_lsu_wb_valid(rq_lsu_wb_valid),
      .rq_lsu_wb_tag(rq_lsu_wb_tag),
      .rq_lsu_wb_data(rq_lsu_wb_data),
      .rq_lsu_ld_cmp_valid(rq_lsu_ld_cmp_valid),
      .rq_lsu_ld_cmp_rob_id(rq_lsu_ld_cmp_rob_id),
      .rq_lsu_ld_cmp_cause(rq_lsu_ld_cmp_cause),
      .rq_lsu_ld_cmp_addr(rq_lsu_ld_cmp_addr),
      .rq_lsu_st_cmp_valid(rq_lsu_st_cmp_valid),
      .rq_lsu_st_cmp_rob_id(rq_lsu_st_cmp_rob_id),
      .rq_lsu_st_cmp_cause(rq_lsu_st_cmp_cause),
      .rq_lsu_st_cmp_addr(rq_lsu_st_cmp_addr),
      .rq_lsu_fn_cmp_valid(rq_lsu_fn_cmp_valid),
      .rq_lsu_fn_cmp_rob_id(rq_lsu_fn_cmp_rob_id),
      .rq_lsu_fn_cmp_cause(rq_lsu_fn_cmp_cause),
      .rq_lsu_viol_valid(rq_lsu_viol_valid),
      .rq_lsu_viol_rob_id(rq_lsu_viol_rob_id),
      .rq_lsu_evt_fwd(rq_lsu_evt_fwd),
      .rq_lsu_evt_viol_st(rq_lsu_evt_viol_st),
      .rq_lsu_evt_viol_ld(rq_lsu_evt_viol_ld),
      .rq_lsu_evt_miss(rq_lsu_evt_miss),
      .rq_lsu_evt_nack(rq_lsu_evt_nack),
      .rq_lsu_evt_retry(rq_lsu_evt_retry),
      .rq_lsu_evt_fence_hold(rq_lsu_evt_fence_hold),
      .rq_lsu_evt_stall_lq(rq_lsu_evt_stall_lq),
      .rq_lsu_evt_stall_sq(rq_lsu_evt_stall_sq),
      .rq_lsu_evt_stall_fq(rq_lsu_evt_stall_fq),
      .rq_lsu_dc_req_valid(rq_lsu_dc_req_valid),
      .rq_lsu_dc_req_addr(rq_lsu_dc_req_addr),
      .rq_lsu_dc_hit(rq_lsu_dc_hit),
      .rq_lsu_dc_miss(rq_lsu_dc_miss),
      .rq_lsu_dc_nack(rq_lsu_dc_nack),
      .rq_lsu_dc_data(rq_lsu_dc_data),
      .rq_lsu_dc_refill_valid(rq_lsu_dc_refill_valid),
      .rq_lsu_dc_refill_line(rq_lsu_dc_refill_line),
      .rq_lsu_dc_inv_valid(rq_lsu_dc_inv_valid),
      .rq_lsu_dc_inv_line(rq_lsu_dc_inv_line),
      .rq_lsu_dc_st_valid(rq_lsu_dc_st_valid),
      .rq_lsu_dc_st_ready(rq_lsu_dc_st_ready),
      .rq_lsu_dc_st_addr(rq_lsu_dc_st_addr),
      .rq_lsu_dc_st_mask(rq_lsu_dc_st_mask),
      .rq_lsu_dc_st_data(rq_lsu_dc_st_data)
  );

  // bus-functional models
  rq_lsu_tb_core u_core (
      .clk(clk),
      .alloc_valid(rq_lsu_alloc_valid),
      .alloc_ready(rq_lsu_alloc_ready),
      .alloc_kind(rq_lsu_alloc_kind),
      .alloc_fence(rq_lsu_alloc_fence),
      .alloc_rob_id(rq_lsu_alloc_rob_id),
      .alloc_mask(rq_lsu_alloc_mask),
      .alloc_lq_idx(rq_lsu_alloc_lq_idx),
      .alloc_sq_idx(rq_lsu_alloc_sq_idx),
      .ld_valid(rq_lsu_ld_valid),
      .ld_kill(rq_lsu_ld_kill),
      .ld_lq_idx(rq_lsu_ld_lq_idx),
      .ld_tag(rq_lsu_ld_tag),
      .ld_base(rq_lsu_ld_base),
      .ld_imm(rq_lsu_ld_imm),
      .ld_size(rq_lsu_ld_size),
      .ld_signed(rq_lsu_ld_signed),
      .ld_mask(rq_lsu_ld_mask),
      .ld_slot_free(rq_lsu_ld_slot_free),
      .st_valid(rq_lsu_st_valid),
      .st_kill(rq_lsu_st_kill),
      .st_sq_idx(rq_lsu_st_sq_idx),
      .st_base(rq_lsu_st_base),
      .st_imm(rq_lsu_st_imm),
      .st_data(rq_lsu_st_data),
      .st_size(rq_lsu_st_size),
      .st_mask(rq_lsu_st_mask),
      .cmt_loads(rq_lsu_cmt_loads),
      .cmt_stores(rq_lsu_cmt_stores),
      .br_valid(rq_lsu_br_valid),
      .br_mispredict(rq_lsu_br_mispredict),
      .br_tag(rq_lsu_br_tag),
      .flush(rq_lsu_flush),
      .cancel_valid(rq_lsu_cancel_valid),
      .cancel_tag(rq_lsu_cancel_tag),
      .wake_valid(rq_lsu_wake_valid),
      .wake_tag(rq_lsu_wake_tag),
      .wb_valid(rq_lsu_wb_valid),
      .wb_tag(rq_lsu_wb_tag),
      .wb_data(rq_lsu_wb_data),
      .ld_cmp_valid(rq_lsu_ld_cmp_valid),
      .ld_cmp_rob_id(rq_lsu_ld_cmp_rob_id),
      .ld_cmp_cause(rq_lsu_ld_cmp_cause),
      .ld_cmp_addr(rq_lsu_ld_cmp_addr),
      .st_cmp_valid(rq_lsu_st_cmp_valid),
      .st_cmp_rob_id(rq_lsu_st_cmp_rob_id),
      .st_cmp_cause(rq_lsu_st_cmp_cause),
      .st_cmp_addr(rq_lsu_st_cmp_addr),
      .fn_cmp_valid(rq_lsu_fn_cmp_valid),
      .fn_cmp_rob_id(rq_lsu_fn_cmp_rob_id),
      .fn_cmp_cause(rq_lsu_fn_cmp_cause),
      .viol_valid(rq_lsu_viol_valid),
      .viol_rob_id(rq_lsu_viol_rob_id)
  );

  rq_lsu_tb_cache u_cache (
      .clk(clk),
      .req_valid(rq_lsu_dc_req_valid),
      .req_addr(rq_lsu_dc_req_addr),
      .hit(rq_lsu_dc_hit),
      .miss(rq_lsu_dc_miss),
      .nack(rq_lsu_dc_nack),
      .data(rq_lsu_dc_data),
      .refill_valid(rq_lsu_dc_refill_valid),
      .refill_line(rq_lsu_dc_refill_line),
      .inv_valid(rq_lsu_dc_inv_valid),
      .inv_line(rq_lsu_dc_inv_line),
      .st_valid(rq_lsu_dc_st_valid),
      .st_ready(rq_lsu_dc_st_ready),
      .st_addr(rq_lsu_dc_st_addr),
      .st_mask(rq_lsu_dc_st_mask),
      .st_data(rq_lsu_dc_st_data)
  );

  rq_lsu_tb_remote u_remote (
      .clk(clk),
      .rw_valid(rq_tb_rw_valid),
      .rw_addr(rq_tb_rw_addr),
      .rw_mask(rq_tb_rw_mask),
      .rw_data(rq_tb_rw_data)
  );

  rq_lsu_ref #(
      .FENCES(FENCES)
  ) u_ref (
      .clk(clk),
      .rst_n(rst_n),
      .rq_lsu_alloc_valid(rq_lsu_alloc_valid),
      .rq_lsu_alloc_ready(rq_lsu_alloc_ready),
      .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
      .rq_lsu_alloc_fence(rq_lsu_alloc_fence),
      .rq_lsu_alloc_rob_id(rq_lsu_alloc_rob_id),
      .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
      .rq_lsu_alloc_lq_idx(rq_lsu_alloc_lq_idx),
      .rq_lsu_alloc_sq_idx(rq_lsu_alloc_sq_idx),
      .rq_lsu_ld_valid(rq_lsu_ld_valid),
      .rq_lsu_ld_kill(rq_lsu_ld_kill),
      .rq_lsu_ld_lq_idx(rq_lsu_ld_lq_idx),
      .rq_lsu_ld_tag(rq_lsu_ld_tag),
      .rq_lsu_ld_base(rq_lsu_ld_base),
      .rq_lsu_ld_imm(rq_lsu_ld_imm),
      .rq_lsu_ld_size(rq_lsu_ld_size),
      .rq_lsu_ld_signed(rq_lsu_ld_signed),
      .rq_lsu_ld_mask(rq_lsu_ld_mask),
      .rq_lsu_ld_slot_free(rq_lsu_ld_slot_free),
      .rq_lsu_st_valid(rq_lsu_st_valid),
      .rq_lsu_st_kill(rq_lsu_st_kill),
      .rq_lsu_st_sq_idx(rq_lsu_st_sq_idx),
      .rq_lsu_st_base(rq_lsu_st_base),
      .rq_lsu_st_imm(rq_lsu_st_imm),
      .rq_lsu_st_data(rq_lsu_st_data),
      .rq_lsu_st_size(rq_lsu_st_size),
      .rq_lsu_st_mask(rq_lsu_st_mask),
      .rq_lsu_cmt_loads(rq_lsu_cmt_loads),
      .rq_lsu_cmt_stores(rq_lsu_cmt_stores),
      .rq_lsu_br_valid(rq_lsu_br_valid),
      .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
      .rq_lsu_br_tag(rq_lsu_br_tag),
      .rq_lsu_flush(rq_lsu_flush),
      .rq_lsu_cancel_valid(rq_lsu_cancel_valid),
      .rq_lsu_cancel_tag(rq_lsu_cancel_tag),
      .rq_lsu_wake_valid(rq_lsu_wake_valid),
      .rq_lsu_wake_tag(rq_lsu_wake_tag),
      .rq_lsu_wb_valid(rq_lsu_wb_valid),
      .rq_lsu_wb_tag(rq_lsu_wb_tag),
      .rq_lsu_wb_data(rq_lsu_wb_data),
      .rq_lsu_ld_cmp_valid(rq_lsu_ld_cmp_valid),
      .rq_lsu_ld_cmp_rob_id(rq_lsu_ld_cmp_rob_id),
      .rq_lsu_ld_cmp_cause(rq_lsu_ld_cmp_cause),
      .rq_lsu_ld_cmp_addr(rq_lsu_ld_cmp_addr),
      .rq_lsu_st_cmp_valid(rq_lsu_st_cmp_valid),
      .rq_lsu_st_cmp_rob_id(rq_lsu_st_cmp_rob_id),
      .rq_lsu_st_cmp_cause(rq_lsu_st_cmp_cause),
      .rq_lsu_st_cmp_addr(rq_lsu_st_cmp_addr),
      .rq_lsu_fn_cmp_valid(rq_lsu_fn_cmp_valid),
      .rq_lsu_fn_cmp_rob_id(rq_lsu_fn_cmp_rob_id),
      .rq_lsu_fn_cmp_cause(rq_lsu_fn_cmp_cause),
      .rq_lsu_viol_valid(rq_lsu_viol_valid),
      .rq_lsu_viol_rob_id(rq_lsu_viol_rob_id),
      .rq_lsu_evt_fwd(rq_lsu_evt_fwd),
      .rq_lsu_evt_viol_st(rq_lsu_evt_viol_st),
      .rq_lsu_evt_viol_ld(rq_lsu_evt_viol_ld),
      .rq_lsu_evt_miss(rq_lsu_evt_miss),
      .rq_lsu_evt_nack(rq_lsu_evt_nack),
      .rq_lsu_evt_retry(rq_lsu_evt_retry),
      .rq_lsu_evt_fence_hold(rq_lsu_evt_fence_hold),
      .rq_lsu_evt_stall_lq(rq_lsu_evt_stall_lq),
      .rq_lsu_evt_stall_sq(rq_lsu_evt_stall_sq),
      .rq_lsu_evt_stall_fq(rq_lsu_evt_stall_fq),
      .rq_lsu_dc_req_valid(rq_lsu_dc_req_valid),
      .rq_lsu_dc_req_addr(rq_lsu_dc_req_addr),
      .rq_lsu_dc_hit(rq_lsu_dc_hit),
      .rq_lsu_dc_miss(rq_lsu_dc_miss),
      .rq_lsu_dc_nack(rq_lsu_dc_nack),
      .rq_lsu_dc_data(rq_lsu_dc_data),
      .rq_lsu_dc_refill_valid(rq_lsu_dc_refill_valid),
      .rq_lsu_dc_refill_line(rq_lsu_dc_refill_line),
      .rq_lsu_dc_inv_valid(rq_lsu_dc_inv_valid),
      .rq_lsu_dc_inv_line(rq_lsu_dc_inv_line),
      .rq_lsu_dc_st_valid(rq_lsu_dc_st_valid),
      .rq_lsu_dc_st_ready(rq_lsu_dc_st_ready),
      .rq_lsu_dc_st_addr(rq_lsu_dc_st_addr),
      .rq_lsu_dc_st_mask(rq_lsu_dc_st_mask),
      .rq_lsu_dc_st_data(rq_lsu_dc_st_data),
      .rq_tb_rw_valid(rq_tb_rw_valid),
      .rq_tb_rw_addr(rq_tb_rw_addr),
      .rq_tb_rw_mask(rq_tb_rw_mask),
      .rq_tb_rw_data(rq_tb_rw_data)
  );

  rq_lsu_cover_points u_cover_points (.*);
  always #5 clk = ~clk;

  string test_name;
  int cycle;
  int since_reset = -1;
  int reset_left = 4;
  bit reset_noise;
  int errors;
  int stuck_cycles;
  int watchdog_limit = 2000;
  int head_cycles;
  int head_prog;
  int head_limit = 20000;
  bit finishing;
  bit debug = $test$plusargs("DEBUG");

  // event counts
  longint evt_fwd;
  longint evt_viol_st;
  longint evt_viol_ld;
  longint evt_miss;
  longint evt_nack;
  longint evt_retry;
  longint evt_fence_hold;
  longint evt_stall;
  longint slot_low_cycles;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit [33:0] pool_line();
    return line_of(u_core.pick_addr(2'd3));
  endfunction

  // one clock: inputs a little after the edge, outputs late in the cycle
  always begin : cycle_process
    @(posedge clk);
    #1;
    cycle++;
    u_core.cycle = cycle;
    u_cache.cycle = cycle;
    if (reset_left > 0) begin
      rst_n = 0;
      reset_left--;
      since_reset = -1;
      in_reset_inputs();
      @(negedge clk);
      check_in_reset();
    end else begin
      if (!rst_n) begin
        rst_n = 1;
        since_reset = 0;
      end else since_reset++;
      drive_all();
      @(negedge clk);
      sample_all();
    end
  end

  task automatic in_reset_inputs();
    u_core.clear();
    u_cache.clear();
    u_remote.clear();
    if (reset_noise) begin
      u_core.drive_noise();
      u_cache.drive_noise();
    end
  endtask

  task automatic drive_all();
    bit [33:0] line;
    bit want;
    u_core.drive();
    u_cache.drive(pool_line());
    line = u_remote.request(dw_of(u_core.pick_addr(2'd3)));
    want = u_remote.want;
    u_remote.grant(u_cache.arbitrate(want, line));
  endtask

  task automatic sample_all();
    u_core.sample();
    u_core.check_store_offer(rq_lsu_dc_st_valid);
    if (u_cache.sample()) u_core.store_written(rq_lsu_dc_st_addr, rq_lsu_dc_st_mask, rq_lsu_dc_st_data);
    if (rq_tb_rw_valid) u_cache.write(rq_tb_rw_addr, rq_tb_rw_mask, rq_tb_rw_data);
    check_outputs();
    count_events();
    watchdog();
    if (debug) show_cycle();
  endtask

  function automatic logic [20:0] control_outputs();
    return {rq_lsu_alloc_ready, rq_lsu_ld_slot_free, rq_lsu_cancel_valid, rq_lsu_wake_valid, rq_lsu_wb_valid,
            rq_lsu_ld_cmp_valid, rq_lsu_st_cmp_valid, rq_lsu_fn_cmp_valid, rq_lsu_viol_valid, rq_lsu_dc_req_valid,
            rq_lsu_dc_st_valid, rq_lsu_evt_fwd, rq_lsu_evt_viol_st, rq_lsu_evt_viol_ld, rq_lsu_evt_miss,
            rq_lsu_evt_nack, rq_lsu_evt_retry, rq_lsu_evt_fence_hold, rq_lsu_evt_stall_lq, rq_lsu_evt_stall_sq,
            rq_lsu_evt_stall_fq};
  endfunction

  function automatic void check_in_reset();
    if (control_outputs() !== '0) fail($sformatf("outputs %b in reset, expected all low", control_outputs()));
  endfunction

  function automatic void check_outputs();
    if ($isunknown(control_outputs())) fail($sformatf("unknown control output %b", control_outputs()));
    if (since_reset == 0 && (rq_lsu_alloc_ready !== 1'b0 || rq_lsu_ld_slot_free !== 1'b0))
      fail("allocation ready or load slot free high in the first cycle after reset");
    if (since_reset == 1 && (rq_lsu_alloc_ready !== 1'b1 || rq_lsu_ld_slot_free !== 1'b1))
      fail("allocation ready or load slot free low in the second cycle after reset");
    if (rq_lsu_dc_req_valid === 1'b1 && $isunknown(rq_lsu_dc_req_addr)) fail("cache request with an unknown address");
    if (rq_lsu_dc_st_valid === 1'b1 && $isunknown({rq_lsu_dc_st_addr, rq_lsu_dc_st_mask}))
      fail("store write with an unknown address or mask");
    if (rq_lsu_wb_valid === 1'b1 && $isunknown(rq_lsu_wb_data)) fail("writeback with unknown data");
  endfunction

  function automatic void count_events();
    if (rq_lsu_evt_fwd === 1'b1) evt_fwd++;
    if (rq_lsu_evt_viol_st === 1'b1) evt_viol_st++;
    if (rq_lsu_evt_viol_ld === 1'b1) evt_viol_ld++;
    if (rq_lsu_evt_miss === 1'b1) evt_miss++;
    if (rq_lsu_evt_nack === 1'b1) evt_nack++;
    if (rq_lsu_evt_retry === 1'b1) evt_retry++;
    if (rq_lsu_evt_fence_hold === 1'b1) evt_fence_hold++;
    if ((rq_lsu_evt_stall_lq | rq_lsu_evt_stall_sq | rq_lsu_evt_stall_fq) === 1'b1) evt_stall++;
    if (u_core.measuring && rq_lsu_ld_slot_free !== 1'b1) slot_low_cycles++;
  endfunction

  // A hang is an error: no commit, completion, store write or allocation for
  // watchdog_limit cycles while the core has work. Flushes can keep a stuck
  // load moving without end, so the oldest program op must also commit
  // within head_limit cycles.
  function automatic void watchdog();
    bit busy;
    busy = !u_core.done();
    if (!busy || u_core.progress) stuck_cycles = 0;
    else stuck_cycles++;
    if (!busy || u_core.committed_prog != head_prog) head_cycles = 0;
    else head_cycles++;
    head_prog = u_core.committed_prog;
    if (stuck_cycles == watchdog_limit) begin
      fail($sformatf("watchdog: no commit, completion, store write or allocation for %0d cycles", watchdog_limit));
      u_core.show_head();
      finishing = 1;
    end
    if (head_cycles == head_limit) begin
      fail($sformatf("watchdog: program op %0d not committed for %0d cycles", head_prog + 1, head_limit));
      u_core.show_head();
      finishing = 1;
    end
  endfunction

  function automatic void show_cycle();
    if (rq_lsu_alloc_valid != 0 && rq_lsu_alloc_ready === 1'b1)
      $display("DBG %0d alloc %b kind %h rob %h", cycle, rq_lsu_alloc_valid, rq_lsu_alloc_kind, rq_lsu_alloc_rob_id);
    if (rq_lsu_ld_valid) $display("DBG %0d load A idx %0d tag %0d kill %0d", cycle, rq_lsu_ld_lq_idx, rq_lsu_ld_tag, rq_lsu_ld_kill);
    if (rq_lsu_st_valid) $display("DBG %0d store A idx %0d kill %0d", cycle, rq_lsu_st_sq_idx, rq_lsu_st_kill);
    if (rq_lsu_ld_cmp_valid === 1'b1) $display("DBG %0d load done rob %0d cause %0d", cycle, rq_lsu_ld_cmp_rob_id, rq_lsu_ld_cmp_cause);
    if (rq_lsu_st_cmp_valid === 1'b1) $display("DBG %0d store done rob %0d cause %0d", cycle, rq_lsu_st_cmp_rob_id, rq_lsu_st_cmp_cause);
    if (rq_lsu_fn_cmp_valid === 1'b1) $display("DBG %0d fence done rob %0d", cycle, rq_lsu_fn_cmp_rob_id);
    if (rq_lsu_viol_valid === 1'b1) $display("DBG %0d violation rob %0d", cycle, rq_lsu_viol_rob_id);
    if (rq_lsu_dc_hit | rq_lsu_dc_miss | rq_lsu_dc_nack)
      $display("DBG %0d cache %s", cycle, rq_lsu_dc_hit ? "hit" : rq_lsu_dc_miss ? "miss" : "nack");
    if (rq_lsu_dc_refill_valid) $display("DBG %0d refill line %h", cycle, rq_lsu_dc_refill_line);
    if (rq_lsu_cancel_valid === 1'b1) $display("DBG %0d cancel tag %0d", cycle, rq_lsu_cancel_tag);
    if (rq_lsu_wake_valid === 1'b1) $display("DBG %0d wakeup tag %0d", cycle, rq_lsu_wake_tag);
    if (rq_lsu_wb_valid === 1'b1) $display("DBG %0d writeback tag %0d data %h", cycle, rq_lsu_wb_tag, rq_lsu_wb_data);
    if (rq_lsu_evt_retry === 1'b1) $display("DBG %0d retry in A", cycle);
    if (rq_lsu_cmt_loads != 0 || rq_lsu_cmt_stores != 0) $display("DBG %0d commit %0d loads %0d stores", cycle, rq_lsu_cmt_loads, rq_lsu_cmt_stores);
    if (rq_lsu_br_valid) $display("DBG %0d resolve %0d mispredict %0d", cycle, rq_lsu_br_tag, rq_lsu_br_mispredict);
    if (rq_lsu_flush) $display("DBG %0d flush", cycle);
  endfunction

  `include "rq_lsu_tb_tests.svh"
  `include "rq_lsu_tb_order.svh"
  `include "rq_lsu_tb_ctrl.svh"
  `include "rq_lsu_tb_model.svh"
  `include "rq_lsu_tb_addr.svh"
  `include "rq_lsu_tb_meet.svh"

  // the first reset asserts before the first clock edge
  initial begin
    #1 rst_n = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    wait_cycles(1);
    wait (since_reset == 0);
    case (test_name)
      "hit": test_hit();
      "stream": test_stream();
      "random": test_random();
      "spike_prog": test_spike_prog();
      default: begin
        bit known;
        order_test(test_name, known);
        if (!known) ctrl_test(test_name, known);
        if (!known) model_test(test_name, known);
        if (!known) addr_test(test_name, known);
        if (!known) meet_test(test_name, known);
        if (!known) fail({"unknown test ", test_name});
      end
    endcase
    finish_test();
  end

  // a watchdog stop ends the test at once
  initial begin
    wait (finishing);
    finish_test();
  end

endmodule
