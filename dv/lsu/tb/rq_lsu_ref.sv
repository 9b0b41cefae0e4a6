// Transaction-level reference model and checker of the load-store unit
//
// Memory rule for a committed load, checked byte by byte in program order:
// while this core's youngest older store to the byte is committed but not yet
// taken by the cache, the load returns that store's byte. Otherwise it returns
// a version of the byte that is no older than that store's write, no older
// than the version the previous load of this core to the byte returned, and
// no newer than memory when the load commits. A load younger than a fence with
// successor read and predecessor read or write must have read in a pass whose
// M cycle is not before the fence's completion. We do not order versions of two
// different bytes, because the cache may answer with a line that a remote
// write has already changed in memory until it sends the invalidate.
module rq_lsu_ref (
    clk,
    rst_n,
    rq_lsu_alloc_valid,
    rq_lsu_alloc_ready,
    rq_lsu_alloc_kind,
    rq_lsu_alloc_fence,
    rq_lsu_alloc_rob_id,
    rq_lsu_alloc_mask,
    rq_lsu_alloc_lq_idx,
    rq_lsu_alloc_sq_idx,
    rq_lsu_ld_valid,
    rq_lsu_ld_kill,
    rq_lsu_ld_lq_idx,
    rq_lsu_ld_tag,
    rq_lsu_ld_base,
    rq_lsu_ld_imm,
    rq_lsu_ld_size,
    rq_lsu_ld_signed,
    rq_lsu_ld_mask,
    rq_lsu_ld_slot_free,
    rq_lsu_st_valid,
    rq_lsu_st_kill,
    rq_lsu_st_sq_idx,
    rq_lsu_st_base,
    rq_lsu_st_imm,
    rq_lsu_st_data,
    rq_lsu_st_size,
    rq_lsu_st_mask,
    rq_lsu_cmt_loads,
    rq_lsu_cmt_stores,
    rq_lsu_br_valid,
    rq_lsu_br_mispredict,
    rq_lsu_br_tag,
    rq_lsu_flush,
    rq_lsu_cancel_valid,
    rq_lsu_cancel_tag,
    rq_lsu_wake_valid,
    rq_lsu_wake_tag,
    rq_lsu_wb_valid,
    rq_lsu_wb_tag,
    rq_lsu_wb_data,
    rq_lsu_ld_cmp_valid,
    rq_lsu_ld_cmp_rob_id,
    rq_lsu_ld_cmp_cause,
    rq_lsu_ld_cmp_addr,
    rq_lsu_st_cmp_valid,
    rq_lsu_st_cmp_rob_id,
    rq_lsu_st_cmp_cause,
    rq_lsu_st_cmp_addr,
    rq_lsu_fn_cmp_valid,
    rq_lsu_fn_cmp_rob_id,
    rq_lsu_fn_cmp_cause,
    rq_lsu_viol_valid,
    rq_lsu_viol_rob_id,
    rq_lsu_evt_fwd,
    rq_lsu_evt_viol_st,
    rq_lsu_evt_viol_ld,
    rq_lsu_evt_miss,
    rq_lsu_evt_nack,
    rq_lsu_evt_retry,
    rq_lsu_evt_fence_hold,
    rq_lsu_evt_stall_lq,
    rq_lsu_evt_stall_sq,
    rq_lsu_evt_stall_fq,
    rq_lsu_dc_req_valid,
    rq_lsu_dc_req_addr,
    rq_lsu_dc_hit,
    rq_lsu_dc_miss,
    rq_lsu_dc_nack,
    rq_lsu_dc_data,
    rq_lsu_dc_refill_valid,
    rq_lsu_dc_refill_line,
    rq_lsu_dc_inv_valid,
    rq_lsu_dc_inv_line,
    rq_lsu_dc_st_valid,
    rq_lsu_dc_st_ready,
    rq_lsu_dc_st_addr,
    rq_lsu_dc_st_mask,
    rq_lsu_dc_st_data,
    rq_tb_rw_valid,
    rq_tb_rw_addr,
    rq_tb_rw_mask,
    rq_tb_rw_data
);
  `include "rq_lsu_defs.vh"

  parameter LQ_ENTRIES = 32;
  parameter SQ_ENTRIES = 32;
  parameter FENCES = 8;
  parameter PADDR_W = 40;
  parameter ROB_ID_W = 7;

  // A load that has not completed this many cycles after its first A is
  // reported as hung. It covers refills and nacks, which the cache paces.
  parameter LOAD_BOUND = 5000;

  localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam LINE_W = PADDR_W - RQ_LSU_LINE_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam XLEN = RQ_LSU_XLEN;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam TAG_W = RQ_LSU_TAG_W;
  localparam BYTES = RQ_LSU_DW_BYTES;

  // forwarding outcome of a pass
  localparam int FWD_NONE = 0;
  localparam int FWD_FULL = 1;
  localparam int FWD_PART = 2;

  input wire clk;
  input wire rst_n;

  // allocation
  input wire [SLOTS-1:0] rq_lsu_alloc_valid;
  input wire rq_lsu_alloc_ready;
  input wire [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input wire [SLOTS*RQ_LSU_FENCE_W-1:0] rq_lsu_alloc_fence;
  input wire [SLOTS*ROB_ID_W-1:0] rq_lsu_alloc_rob_id;
  input wire [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  input wire [SLOTS*LQ_IDX_W-1:0] rq_lsu_alloc_lq_idx;
  input wire [SLOTS*SQ_IDX_W-1:0] rq_lsu_alloc_sq_idx;

  // load input
  input wire rq_lsu_ld_valid;
  input wire rq_lsu_ld_kill;
  input wire [LQ_IDX_W-1:0] rq_lsu_ld_lq_idx;
  input wire [TAG_W-1:0] rq_lsu_ld_tag;
  input wire [XLEN-1:0] rq_lsu_ld_base;
  input wire [RQ_LSU_IMM_W-1:0] rq_lsu_ld_imm;
  input wire [RQ_LSU_SIZE_W-1:0] rq_lsu_ld_size;
  input wire rq_lsu_ld_signed;
  input wire [MASK_W-1:0] rq_lsu_ld_mask;
  input wire rq_lsu_ld_slot_free;

  // store input
  input wire rq_lsu_st_valid;
  input wire rq_lsu_st_kill;
  input wire [SQ_IDX_W-1:0] rq_lsu_st_sq_idx;
  input wire [XLEN-1:0] rq_lsu_st_base;
  input wire [RQ_LSU_IMM_W-1:0] rq_lsu_st_imm;
  input wire [XLEN-1:0] rq_lsu_st_data;
  input wire [RQ_LSU_SIZE_W-1:0] rq_lsu_st_size;
  input wire [MASK_W-1:0] rq_lsu_st_mask;

  // commit, branch and flush
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_loads;
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_stores;
  input wire rq_lsu_br_valid;
  input wire rq_lsu_br_mispredict;
  input wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input wire rq_lsu_flush;

  // load results
  input wire rq_lsu_cancel_valid;
  input wire [TAG_W-1:0] rq_lsu_cancel_tag;
  input wire rq_lsu_wake_valid;
  input wire [TAG_W-1:0] rq_lsu_wake_tag;
  input wire rq_lsu_wb_valid;
  input wire [TAG_W-1:0] rq_lsu_wb_tag;
  input wire [XLEN-1:0] rq_lsu_wb_data;

  // completions and violation report
  input wire rq_lsu_ld_cmp_valid;
  input wire [ROB_ID_W-1:0] rq_lsu_ld_cmp_rob_id;
  input wire [RQ_LSU_CAUSE_W-1:0] rq_lsu_ld_cmp_cause;
  input wire [XLEN-1:0] rq_lsu_ld_cmp_addr;
  input wire rq_lsu_st_cmp_valid;
  input wire [ROB_ID_W-1:0] rq_lsu_st_cmp_rob_id;
  input wire [RQ_LSU_CAUSE_W-1:0] rq_lsu_st_cmp_cause;
  input wire [XLEN-1:0] rq_lsu_st_cmp_addr;
  input wire rq_lsu_fn_cmp_valid;
  input wire [ROB_ID_W-1:0] rq_lsu_fn_cmp_rob_id;
  input wire [RQ_LSU_CAUSE_W-1:0] rq_lsu_fn_cmp_cause;
  input wire rq_lsu_viol_valid;
  input wire [ROB_ID_W-1:0] rq_lsu_viol_rob_id;

  // events
  input wire rq_lsu_evt_fwd;
  input wire rq_lsu_evt_viol_st;
  input wire rq_lsu_evt_viol_ld;
  input wire rq_lsu_evt_miss;
  input wire rq_lsu_evt_nack;
  input wire rq_lsu_evt_retry;
  input wire rq_lsu_evt_fence_hold;
  input wire rq_lsu_evt_stall_lq;
  input wire rq_lsu_evt_stall_sq;
  input wire rq_lsu_evt_stall_fq;

  // cache
  input wire rq_lsu_dc_req_valid;
  input wire [DW_ADDR_W-1:0] rq_lsu_dc_req_addr;
  input wire rq_lsu_dc_hit;
  input wire rq_lsu_dc_miss;
  input wire rq_lsu_dc_nack;
  input wire [XLEN-1:0] rq_lsu_dc_data;
  input wire rq_lsu_dc_refill_valid;
  input wire [LINE_W-1:0] rq_lsu_dc_refill_line;
  input wire rq_lsu_dc_inv_valid;
  input wire [LINE_W-1:0] rq_lsu_dc_inv_line;
  input wire rq_lsu_dc_st_valid;
  input wire rq_lsu_dc_st_ready;
  input wire [DW_ADDR_W-1:0] rq_lsu_dc_st_addr;
  input wire [BYTES-1:0] rq_lsu_dc_st_mask;
  input wire [XLEN-1:0] rq_lsu_dc_st_data;

  // remote writer
  input wire rq_tb_rw_valid;
  input wire [DW_ADDR_W-1:0] rq_tb_rw_addr;
  input wire [BYTES-1:0] rq_tb_rw_mask;
  input wire [XLEN-1:0] rq_tb_rw_data;

  // what a pass found in M
  typedef struct {
    longint m;
    int kind;
    int store;
    logic [XLEN-1:0] lanes;
    int viol;
  } pass_t;

  typedef struct {
    int prog;
    int idx;
    logic [ROB_ID_W-1:0] rob;
    logic [MASK_W-1:0] mask;
    bit issued;
    longint a_cycle;
    logic [TAG_W-1:0] tag;
    logic [XLEN-1:0] addr;
    logic [RQ_LSU_SIZE_W-1:0] size;
    bit sign;
    logic [RQ_LSU_CAUSE_W-1:0] cause;
    logic [DW_ADDR_W-1:0] dw;
    logic [BYTES-1:0] bytes;
    pass_t pass;
    bit done;
    longint done_cycle;
    bit forwarded;
    int source;
    bit has_value;
    logic [XLEN-1:0] value;
    bit reported;
    // one wait reason after a cancelled pass
    bit waiting;
    longint wait_from;
    bit need_fence;
    bit need_store;
    int wait_store;
    bit need_line;
    bit line_back;
    longint ready_at;
    int older_retries;
    bit late;
  } load_t;

  typedef struct {
    int prog;
    int idx;
    logic [ROB_ID_W-1:0] rob;
    logic [MASK_W-1:0] mask;
    bit issued;
    longint a_cycle;
    logic [XLEN-1:0] addr;
    logic [RQ_LSU_CAUSE_W-1:0] cause;
    logic [DW_ADDR_W-1:0] dw;
    logic [BYTES-1:0] bytes;
    logic [XLEN-1:0] lanes;
    bit done;
    longint done_cycle;
  } store_t;

  typedef struct {
    int prog;
    logic [ROB_ID_W-1:0] rob;
    logic [MASK_W-1:0] mask;
    logic [RQ_LSU_FENCE_W-1:0] bits;
    longint alloc_cycle;
    bit done;
    longint done_cycle;
  } fence_t;

  typedef struct {
    int prog;
    logic [ROB_ID_W-1:0] rob;
    logic [7:0] value;
    bit written;
    int version;
  } local_t;

  typedef struct {
    int prog;
    longint cycle;
  } floor_t;

  // queues in program order, records by program-order number
  load_t loads[int];
  store_t stores[int];
  fence_t fences[int];
  int lq[$];
  int sq[$];
  int fq[$];
  int lq_head;
  int sq_head;
  int sq_committed;
  int next_prog;

  // memory image, one history of versions per byte address
  logic [7:0] memory[longint][$];
  int seen_version[longint];
  local_t last_store[longint];
  floor_t floors[$];
  longint floor_cycle;

  // recent invalidates per line address
  longint inv_hist[longint][$];

  // load pipe, one pass per stage
  int pass_a;
  int pass_m;
  int pass_w;
  bit retry_a;
  bit retry_m;
  bit retry_w;
  int store_a;
  int store_m;
  int store_c;

  // searches of the previous cycle
  int store_viol_prev;
  int load_viol_prev;
  int store_viol_now;
  int load_viol_now;

  // cycle and previous-cycle inputs and outputs
  longint cycle;
  bit started;
  bit in_reset;
  bit slot_free_1;
  bit slot_free_2;
  bit req_1;
  bit flush_1;
  bit misp_1;
  logic [RQ_LSU_CKPT_W-1:0] misp_tag_1;
  bit hold_1;
  logic [DW_ADDR_W-1:0] hold_addr;
  logic [BYTES-1:0] hold_mask;
  logic [XLEN-1:0] hold_data;

  // expectations for the next cycle
  bit ready_lq;
  bit ready_sq;
  bit ready_fq;
  int fence_due;
  bit wb_due;
  bit wb_check;
  int wb_prog;
  logic [TAG_W-1:0] wb_tag;
  logic [XLEN-1:0] wb_value;

  // this cycle
  int fence_now;
  int ready_list[$];
  bit misp_killed;

  int n_errors;
  int n_loads;
  int n_stores;
  int n_fences;
  int n_reports;
  int n_forwards;
  bit report_done;

  function automatic void fail(string what);
    n_errors++;
    $error("REF cycle %0d: %s", cycle, what);
  endfunction

  function int errors();
    return n_errors;
  endfunction

  function automatic void report();
    report_done = 1;
    $display("REF errors=%0d loads=%0d stores=%0d fences=%0d reports=%0d forwards=%0d", n_errors,
             n_loads, n_stores, n_fences, n_reports, n_forwards);
  endfunction

  final if (!report_done) report();

  // Address helpers

  function automatic logic [XLEN-1:0] effective(logic [XLEN-1:0] base, logic [RQ_LSU_IMM_W-1:0] imm);
    return base + {{(XLEN - RQ_LSU_IMM_W) {imm[RQ_LSU_IMM_W-1]}}, imm};
  endfunction

  function automatic logic [BYTES-1:0] byte_mask(logic [2:0] offset, logic [RQ_LSU_SIZE_W-1:0] size);
    logic [BYTES-1:0] mask;
    case (size)
      RQ_LSU_SIZE_B: mask = 8'h01;
      RQ_LSU_SIZE_H: mask = 8'h03;
      RQ_LSU_SIZE_W4: mask = 8'h0f;
      default: mask = 8'hff;
    endcase
    return mask << offset;
  endfunction

  function automatic logic [XLEN-1:0] lane_mask(logic [BYTES-1:0] mask);
    logic [XLEN-1:0] m;
    for (int i = 0; i < BYTES; i++) m[8*i+:8] = {8{mask[i]}};
    return m;
  endfunction

  function automatic logic [RQ_LSU_CAUSE_W-1:0] fault(logic [XLEN-1:0] addr, logic [RQ_LSU_SIZE_W-1:0] size,
                                                      bit is_store);
    logic [XLEN-1:0] low;
    low = (64'd1 << size) - 64'd1;
    if ((addr & low) != 0) return is_store ? RQ_LSU_CAUSE_ST_MISALIGN : RQ_LSU_CAUSE_LD_MISALIGN;
    if ((addr >> PADDR_W) != 0) return is_store ? RQ_LSU_CAUSE_ST_FAULT : RQ_LSU_CAUSE_LD_FAULT;
    return RQ_LSU_CAUSE_NONE;
  endfunction

  function automatic logic [XLEN-1:0] extract(logic [XLEN-1:0] lanes, logic [2:0] offset,
                                              logic [RQ_LSU_SIZE_W-1:0] size, bit sign);
    logic [XLEN-1:0] v;
    v = lanes >> (8 * offset);
    case (size)
      RQ_LSU_SIZE_B: return sign ? {{56{v[7]}}, v[7:0]} : {56'd0, v[7:0]};
      RQ_LSU_SIZE_H: return sign ? {{48{v[15]}}, v[15:0]} : {48'd0, v[15:0]};
      RQ_LSU_SIZE_W4: return sign ? {{32{v[31]}}, v[31:0]} : {32'd0, v[31:0]};
      default: return v;
    endcase
  endfunction

  function automatic longint byte_key(logic [DW_ADDR_W-1:0] dw, int lane);
    return (longint'(dw) << 3) + longint'(lane);
  endfunction

  function automatic longint line_of(logic [DW_ADDR_W-1:0] dw);
    return longint'(dw) >> 3;
  endfunction

  function automatic bit dies(logic [MASK_W-1:0] mask);
    return rq_lsu_flush || (rq_lsu_br_valid && rq_lsu_br_mispredict && mask[rq_lsu_br_tag]);
  endfunction

  function automatic string ld_name(int p);
    return $sformatf("load id %0d", loads[p].rob);
  endfunction

  function automatic int find_load_idx(int idx);
    foreach (lq[i]) if (loads[lq[i]].idx == idx) return lq[i];
    return -1;
  endfunction

  function automatic int find_store_idx(int idx);
    for (int i = sq_committed; i < sq.size(); i++) if (stores[sq[i]].idx == idx) return sq[i];
    return -1;
  endfunction

  // Memory image

  function automatic void touch(longint key);
    logic [rq_lsu_mem_pkg::DW_ADDR_W-1:0] dw;
    logic [63:0] init;
    if (memory.exists(key)) return;
    dw = rq_lsu_mem_pkg::DW_ADDR_W'(key >> 3);
    init = rq_lsu_mem_pkg::mem_init(dw);
    memory[key].push_back(init[8*int'(key&7)+:8]);
  endfunction

  function automatic void write_byte(longint key, logic [7:0] value);
    touch(key);
    memory[key].push_back(value);
  endfunction

  function automatic void write_dw(logic [DW_ADDR_W-1:0] dw, logic [BYTES-1:0] mask, logic [XLEN-1:0] data);
    for (int i = 0; i < BYTES; i++)
      if (mask[i]) write_byte(byte_key(dw, i), data[8*i+:8]);
  endfunction

  // The load's bytes, in program order, against the rule at the top.
  function automatic void check_value(int p);
    load_t l;
    int n;
    l = loads[p];
    n = 1 << l.size;
    for (int i = 0; i < n; i++) begin
      longint key;
      logic [7:0] v;
      int lo;
      int hi;
      int k;
      string allowed;
      key = byte_key(l.dw, int'(l.addr[2:0]) + i);
      v = l.value[8*i+:8];
      touch(key);
      if (last_store.exists(key) && !last_store[key].written) begin
        if (v != last_store[key].value)
          fail($sformatf("%s committed byte %0d of %h as %02h, but older store id %0d, not yet written, holds %02h",
                         ld_name(p), i, l.addr, v, last_store[key].rob, last_store[key].value));
        continue;
      end
      lo = seen_version.exists(key) ? seen_version[key] : 0;
      if (last_store.exists(key) && last_store[key].version > lo) lo = last_store[key].version;
      hi = memory[key].size() - 1;
      for (k = lo; k <= hi; k++) if (memory[key][k] == v) break;
      if (k > hi) begin
        allowed = "";
        for (int j = lo; j <= hi && j < lo + 8; j++) allowed = {allowed, $sformatf(" %02h", memory[key][j])};
        fail($sformatf("%s committed byte %0d of %h as %02h, allowed versions %0d to %0d:%s", ld_name(p), i,
                       l.addr, v, lo, hi, allowed));
      end else begin
        seen_version[key] = k;
      end
    end
  endfunction

  // Searches in M

  function automatic bit observed(load_t y, longint m);
    longint line;
    bit found;
    longint last;
    line = line_of(y.dw);
    if (!inv_hist.exists(line)) return 0;
    found = 0;
    last = 0;
    for (int i = 0; i < inv_hist[line].size(); i++)
      if (inv_hist[line][i] <= m - 1 && (!found || inv_hist[line][i] > last)) begin
        found = 1;
        last = inv_hist[line][i];
      end
    return found && last >= y.done_cycle - 1;
  endfunction

  // A completed load has searched set from the cycle of its W, and a
  // cancelled pass never shows it to another search.
  function automatic bit searched(load_t y, longint m);
    return y.done && y.cause == 0 && y.done_cycle <= m;
  endfunction

  function automatic int load_search(int p, longint m);
    load_t l;
    int best;
    l = loads[p];
    best = -1;
    foreach (lq[i]) begin
      load_t y;
      y = loads[lq[i]];
      if (y.prog > l.prog && searched(y, m) && y.dw == l.dw && (y.bytes & l.bytes) != 0 && observed(y, m) &&
          (best < 0 || y.prog < best))
        best = y.prog;
    end
    return best;
  endfunction

  function automatic int store_search(int s, longint m);
    store_t st;
    int best;
    st = stores[s];
    best = -1;
    foreach (lq[i]) begin
      load_t y;
      y = loads[lq[i]];
      if (y.prog > st.prog && searched(y, m) && y.dw == st.dw && (y.bytes & st.bytes) != 0 &&
          (!y.forwarded || y.source < st.prog) && (best < 0 || y.prog < best))
        best = y.prog;
    end
    return best;
  endfunction

  function automatic pass_t eval_pass(int p, longint m);
    pass_t r;
    load_t l;
    int best;
    l = loads[p];
    r.m = m;
    best = -1;
    foreach (sq[i]) begin
      store_t s;
      s = stores[sq[i]];
      if (s.prog < l.prog && s.issued && s.cause == 0 && s.a_cycle < m && s.dw == l.dw && (s.bytes & l.bytes) != 0 &&
          s.prog > best)
        best = s.prog;
    end
    r.store = best;
    r.lanes = 0;
    r.kind = FWD_NONE;
    if (best >= 0) begin
      r.lanes = stores[best].lanes;
      r.kind = (stores[best].bytes & l.bytes) == l.bytes ? FWD_FULL : FWD_PART;
    end
    r.viol = load_search(p, m);
    return r;
  endfunction

  // Held in M when an older fence with successor read has not completed in
  // M or earlier. Fences that complete this cycle are already marked.
  function automatic bit held(int p, longint m);
    foreach (fences[f])
      if (f < p && fences[f].bits[RQ_LSU_FENCE_SR] && (!fences[f].done || fences[f].done_cycle > m)) return 1;
    return 0;
  endfunction

  // Ready to retry in this cycle, from the state at the end of the last one.
  function automatic bit is_ready(int p);
    load_t l;
    l = loads[p];
    if (!l.waiting || l.wait_from > cycle) return 0;
    if (l.need_fence)
      foreach (fences[f]) if (f < p && fences[f].bits[RQ_LSU_FENCE_SR] && !fences[f].done) return 0;
    if (l.need_store && stores.exists(l.wait_store)) return 0;
    if (l.need_line && !l.line_back) return 0;
    return 1;
  endfunction

  // Reset

  task automatic reset_model();
    loads.delete();
    stores.delete();
    fences.delete();
    lq.delete();
    sq.delete();
    fq.delete();
    lq_head = 0;
    sq_head = 0;
    sq_committed = 0;
    seen_version.delete();
    last_store.delete();
    floors.delete();
    floor_cycle = -1;
    inv_hist.delete();
    pass_a = -1;
    pass_m = -1;
    pass_w = -1;
    retry_a = 0;
    retry_m = 0;
    retry_w = 0;
    store_a = -1;
    store_m = -1;
    store_c = -1;
    store_viol_prev = -1;
    load_viol_prev = -1;
    slot_free_1 = 0;
    slot_free_2 = 0;
    req_1 = 0;
    flush_1 = 0;
    misp_1 = 0;
    misp_tag_1 = 0;
    hold_1 = 0;
    ready_lq = 0;
    ready_sq = 0;
    ready_fq = 0;
    fence_due = -1;
    wb_due = 0;
  endtask

  task automatic check_reset_outputs();
    if ({rq_lsu_alloc_ready, rq_lsu_ld_slot_free, rq_lsu_cancel_valid, rq_lsu_wake_valid, rq_lsu_wb_valid,
         rq_lsu_ld_cmp_valid, rq_lsu_st_cmp_valid, rq_lsu_fn_cmp_valid, rq_lsu_viol_valid, rq_lsu_dc_req_valid,
         rq_lsu_dc_st_valid, rq_lsu_evt_fwd, rq_lsu_evt_viol_st, rq_lsu_evt_viol_ld, rq_lsu_evt_miss,
         rq_lsu_evt_nack, rq_lsu_evt_retry, rq_lsu_evt_fence_hold, rq_lsu_evt_stall_lq, rq_lsu_evt_stall_sq,
         rq_lsu_evt_stall_fq} !== '0)
      fail("an output is not low in reset");
  endtask

  task automatic check_known();
    if ($isunknown({rq_lsu_alloc_ready, rq_lsu_ld_slot_free, rq_lsu_cancel_valid, rq_lsu_wake_valid,
                    rq_lsu_wb_valid, rq_lsu_ld_cmp_valid, rq_lsu_st_cmp_valid, rq_lsu_fn_cmp_valid,
                    rq_lsu_viol_valid, rq_lsu_dc_req_valid, rq_lsu_dc_st_valid, rq_lsu_evt_fwd,
                    rq_lsu_evt_viol_st, rq_lsu_evt_viol_ld, rq_lsu_evt_miss, rq_lsu_evt_nack, rq_lsu_evt_retry,
                    rq_lsu_evt_fence_hold, rq_lsu_evt_stall_lq, rq_lsu_evt_stall_sq, rq_lsu_evt_stall_fq}))
      fail("a valid or event output is unknown");
  endtask

  // Fence completion

  task automatic take_fence_completion();
    fence_now = -1;
    if (rq_lsu_fn_cmp_valid) begin
      foreach (fq[i]) if (fences[fq[i]].rob == rq_lsu_fn_cmp_rob_id) fence_now = fq[i];
      if (fence_now < 0) fail($sformatf("fence completion for id %0d, which no pending fence has", rq_lsu_fn_cmp_rob_id));
      else if (fence_now != fence_due && !dies(fences[fence_now].mask))
        fail($sformatf("fence id %0d completes, but %s", rq_lsu_fn_cmp_rob_id,
                       fence_due < 0 ? "no fence cleared in the previous cycle" :
                       $sformatf("fence id %0d is the one that cleared", fences[fence_due].rob)));
      if (rq_lsu_fn_cmp_cause != 0) fail($sformatf("fence id %0d completes with cause %0d", rq_lsu_fn_cmp_rob_id,
                                                    rq_lsu_fn_cmp_cause));
      if (fence_now >= 0) begin
        fences[fence_now].done = 1;
        fences[fence_now].done_cycle = cycle;
      end
    end
    if (fence_due >= 0 && fence_now != fence_due && fences.exists(fence_due) && !dies(fences[fence_due].mask))
      fail($sformatf("fence id %0d cleared in the previous cycle and does not complete", fences[fence_due].rob));
  endtask

  // Allocation outputs

  task automatic check_alloc_outputs();
    int loads_before;
    int stores_before;
    if (cycle == 0) begin
      if (rq_lsu_alloc_ready) fail("allocation ready high in cycle 0");
    end else begin
      if (rq_lsu_alloc_ready && !(ready_lq && ready_sq && ready_fq))
        fail($sformatf("allocation ready high with %0d load, %0d store and %0d fence entries free",
                       LQ_ENTRIES - lq.size(), SQ_ENTRIES - sq.size(), FENCES - fq.size()));
      if (!rq_lsu_alloc_ready && ready_lq && ready_sq && ready_fq)
        fail($sformatf("allocation ready low with %0d load, %0d store and %0d fence entries free",
                       LQ_ENTRIES - lq.size(), SQ_ENTRIES - sq.size(), FENCES - fq.size()));
    end
    // The indices hold whether or not the bundle is taken.
    if (!rq_lsu_alloc_valid[0]) return;
    loads_before = 0;
    stores_before = 0;
    for (int s = 0; s < SLOTS; s++) begin
      logic [RQ_LSU_KIND_W-1:0] kind;
      int expect_idx;
      if (!rq_lsu_alloc_valid[s]) break;
      kind = rq_lsu_alloc_kind[s*RQ_LSU_KIND_W+:RQ_LSU_KIND_W];
      // the core ignores the index of a slot that a mispredict kills
      if (rq_lsu_br_valid && rq_lsu_br_mispredict && rq_lsu_alloc_mask[s*MASK_W+int'(rq_lsu_br_tag)]) break;
      if (kind == RQ_LSU_KIND_LOAD) begin
        expect_idx = (lq_head + lq.size() + loads_before) % LQ_ENTRIES;
        if (int'(rq_lsu_alloc_lq_idx[s*LQ_IDX_W+:LQ_IDX_W]) != expect_idx)
          fail($sformatf("allocation slot %0d load index %0d, expected %0d", s,
                         rq_lsu_alloc_lq_idx[s*LQ_IDX_W+:LQ_IDX_W], expect_idx));
        loads_before++;
      end else if (kind == RQ_LSU_KIND_STORE) begin
        expect_idx = (sq_head + sq.size() + stores_before) % SQ_ENTRIES;
        if (int'(rq_lsu_alloc_sq_idx[s*SQ_IDX_W+:SQ_IDX_W]) != expect_idx)
          fail($sformatf("allocation slot %0d store index %0d, expected %0d", s,
                         rq_lsu_alloc_sq_idx[s*SQ_IDX_W+:SQ_IDX_W], expect_idx));
        stores_before++;
      end
    end
  endtask

  // Retry readiness and slot reservation

  // The slot rule names the load that takes each reserved A slot, so every
  // retry is predicted here and its request, search and outcome are checked
  // like a first pass. No report is excused as coming from a retry that the
  // ports do not show.

  task automatic check_slot_and_retry();
    int oldest;
    ready_list.delete();
    foreach (lq[i]) if (is_ready(lq[i])) ready_list.push_back(lq[i]);
    foreach (ready_list[i]) if (loads[ready_list[i]].ready_at < 0) loads[ready_list[i]].ready_at = cycle;

    if (cycle == 0) begin
      if (rq_lsu_ld_slot_free) fail("load slot free high in cycle 0");
    end else if (rq_lsu_ld_slot_free != (ready_list.size() == 0)) begin
      if (ready_list.size() == 0) fail("load slot free low with no load ready to retry");
      else fail($sformatf("load slot free high while %s is ready to retry", ld_name(ready_list[0])));
    end

    // the oldest ready load takes a slot reserved two cycles earlier
    pass_a = -1;
    retry_a = 0;
    oldest = ready_list.size() != 0 ? ready_list[0] : -1;
    if (!slot_free_2 && oldest >= 0) begin
      if (!rq_lsu_evt_retry && !dies(loads[oldest].mask))
        fail($sformatf("%s is ready to retry in a reserved slot, but no retry enters A", ld_name(oldest)));
      pass_a = oldest;
      retry_a = 1;
      loads[oldest].waiting = 0;
      foreach (ready_list[i]) begin
        int y;
        y = ready_list[i];
        if (y > oldest && cycle >= loads[y].ready_at + 2) loads[y].older_retries++;
      end
    end else if (rq_lsu_evt_retry) begin
      fail(slot_free_2 ? "retry event in a cycle whose slot was not reserved" :
           "retry event with no load ready to retry");
    end
  endtask

  // Store completion in A+2

  task automatic check_store_completion();
    if (store_c >= 0 && stores.exists(store_c)) begin
      store_t s;
      s = stores[store_c];
      if (rq_lsu_st_cmp_valid) begin
        if (rq_lsu_st_cmp_rob_id != s.rob)
          fail($sformatf("store completion id %0d, expected id %0d (A in cycle %0d)", rq_lsu_st_cmp_rob_id, s.rob,
                         s.a_cycle));
        if (rq_lsu_st_cmp_cause != s.cause)
          fail($sformatf("store id %0d completes with cause %0d, expected %0d (address %h)", s.rob,
                         rq_lsu_st_cmp_cause, s.cause, s.addr));
        if (rq_lsu_st_cmp_addr != s.addr)
          fail($sformatf("store id %0d completes with address %h, expected %h", s.rob, rq_lsu_st_cmp_addr, s.addr));
        stores[store_c].done = 1;
        stores[store_c].done_cycle = cycle;
      end else if (!dies(s.mask)) begin
        fail($sformatf("store id %0d (A in cycle %0d) has no completion in A+2", s.rob, s.a_cycle));
      end
    end else if (rq_lsu_st_cmp_valid) begin
      fail($sformatf("store completion for id %0d with no live store in A+2", rq_lsu_st_cmp_rob_id));
    end
  endtask

  // Load pass in W

  task automatic complete(int p, bit by_forward, logic [XLEN-1:0] lanes, bit sure);
    load_t l;
    l = loads[p];
    loads[p].done = 1;
    loads[p].done_cycle = cycle;
    loads[p].forwarded = by_forward;
    loads[p].source = by_forward ? l.pass.store : -1;
    if (by_forward) n_forwards++;
    if (l.tag != 0) begin
      wb_due = 1;
      wb_check = sure;
      wb_prog = p;
      wb_tag = l.tag;
      wb_value = extract(lanes, l.addr[2:0], l.size, l.sign);
    end
  endtask

  task automatic check_load_pass();
    int p;
    load_t l;
    bit dying;
    bit is_retry;
    bit got_cmp;
    bit hold;
    bit will_complete;
    bit by_forward;
    logic [XLEN-1:0] lanes;
    string why;

    p = (pass_w >= 0 && loads.exists(pass_w)) ? pass_w : -1;
    is_retry = retry_w;
    if (p < 0) begin
      if (rq_lsu_ld_cmp_valid) fail($sformatf("load completion for id %0d with no live pass in W", rq_lsu_ld_cmp_rob_id));
      if (rq_lsu_cancel_valid) fail($sformatf("cancel of tag %0d with no live first pass in W", rq_lsu_cancel_tag));
      if (rq_lsu_wake_valid) fail($sformatf("wakeup of tag %0d with no live retry in W", rq_lsu_wake_tag));
      if (rq_lsu_evt_fwd) fail("forward event with no live pass in W");
      if (rq_lsu_evt_miss && !rq_lsu_dc_miss) fail("miss event without a miss answer");
      if (rq_lsu_evt_nack && !rq_lsu_dc_nack) fail("nack event without a nack answer");
      return;
    end
    l = loads[p];
    dying = dies(l.mask);
    got_cmp = rq_lsu_ld_cmp_valid;
    if (got_cmp && rq_lsu_ld_cmp_rob_id != l.rob)
      fail($sformatf("load completion id %0d, but the pass in W is of %s", rq_lsu_ld_cmp_rob_id, ld_name(p)));
    if (rq_lsu_cancel_valid && is_retry) fail($sformatf("cancel for a retry of %s", ld_name(p)));
    if (rq_lsu_cancel_valid && rq_lsu_cancel_tag != l.tag)
      fail($sformatf("cancel tag %0d for %s with tag %0d", rq_lsu_cancel_tag, ld_name(p), l.tag));

    // miss and nack events count the answer of a live pass
    if (l.cause == 0 && !dying) begin
      if (rq_lsu_evt_miss != rq_lsu_dc_miss) fail($sformatf("miss event %0d with miss answer %0d for %s",
                                                            rq_lsu_evt_miss, rq_lsu_dc_miss, ld_name(p)));
      if (rq_lsu_evt_nack != rq_lsu_dc_nack) fail($sformatf("nack event %0d with nack answer %0d for %s",
                                                            rq_lsu_evt_nack, rq_lsu_dc_nack, ld_name(p)));
    end else begin
      if (rq_lsu_evt_miss && !rq_lsu_dc_miss) fail("miss event without a miss answer");
      if (rq_lsu_evt_nack && !rq_lsu_dc_nack) fail("nack event without a nack answer");
    end

    // exception: cancel and completion with the cause, nothing else
    if (l.cause != 0) begin
      if (!dying && !rq_lsu_cancel_valid) fail($sformatf("faulting %s has no cancel in W", ld_name(p)));
      if (!dying && !got_cmp) fail($sformatf("faulting %s has no completion in W", ld_name(p)));
      if (got_cmp && rq_lsu_ld_cmp_cause != l.cause)
        fail($sformatf("%s completes with cause %0d, expected %0d (address %h, size %0d)", ld_name(p),
                       rq_lsu_ld_cmp_cause, l.cause, l.addr, 1 << l.size));
      if (got_cmp && rq_lsu_ld_cmp_addr != l.addr)
        fail($sformatf("%s completes with address %h, expected %h", ld_name(p), rq_lsu_ld_cmp_addr, l.addr));
      if (rq_lsu_wake_valid) fail($sformatf("wakeup for faulting %s", ld_name(p)));
      if (rq_lsu_evt_fwd) fail($sformatf("forward event for faulting %s", ld_name(p)));
      loads[p].done = 1;
      loads[p].done_cycle = cycle;
      return;
    end

    // outcome, first case that applies
    hold = held(p, l.pass.m);
    by_forward = 0;
    lanes = 0;
    will_complete = 0;
    if (hold) begin
      why = "held by an older fence";
    end else if (l.pass.kind == FWD_FULL) begin
      will_complete = 1;
      by_forward = 1;
      lanes = l.pass.lanes;
      why = $sformatf("forwards from store id %0d", stores.exists(l.pass.store) ? stores[l.pass.store].rob : -1);
    end else if (l.pass.kind == FWD_PART) begin
      why = "waits for a store that covers part of it";
    end else if (rq_lsu_dc_hit) begin
      will_complete = 1;
      lanes = rq_lsu_dc_data;
      why = "cache hit";
    end else if (rq_lsu_dc_miss) begin
      why = "cache miss";
    end else begin
      why = rq_lsu_dc_nack ? "cache nack" : "no cache answer";
    end

    if (will_complete) begin
      if (!got_cmp && !dying) fail($sformatf("%s has no completion in W (%s)", ld_name(p), why));
      if (rq_lsu_cancel_valid && !dying) fail($sformatf("cancel for %s, which completes (%s)", ld_name(p), why));
      if (got_cmp && rq_lsu_ld_cmp_cause != 0) fail($sformatf("%s completes with cause %0d", ld_name(p), rq_lsu_ld_cmp_cause));
      if (got_cmp && rq_lsu_ld_cmp_addr != l.addr)
        fail($sformatf("%s completes with address %h, expected %h", ld_name(p), rq_lsu_ld_cmp_addr, l.addr));
      if (!dying && rq_lsu_evt_fwd != by_forward)
        fail($sformatf("forward event %0d for %s (%s)", rq_lsu_evt_fwd, ld_name(p), why));
      if (is_retry && l.tag != 0 && !dying && !rq_lsu_wake_valid)
        fail($sformatf("no wakeup for the completing retry of %s", ld_name(p)));
      if (rq_lsu_wake_valid && (!is_retry || l.tag == 0))
        fail($sformatf("wakeup for %s of %s with tag %0d", is_retry ? "a retry" : "the first pass", ld_name(p), l.tag));
      if (rq_lsu_wake_valid && rq_lsu_wake_tag != l.tag)
        fail($sformatf("wakeup tag %0d for %s with tag %0d", rq_lsu_wake_tag, ld_name(p), l.tag));
      complete(p, by_forward, lanes, 1);
      return;
    end

    // cancelled pass, unless the op is killed now
    if (got_cmp) begin
      if (!dying) fail($sformatf("%s completes in W, expected it to wait (%s)", ld_name(p), why));
      complete(p, rq_lsu_evt_fwd, lanes, 0);
      return;
    end
    if (!is_retry && !rq_lsu_cancel_valid && !dying) fail($sformatf("%s has no cancel in W (%s)", ld_name(p), why));
    if (rq_lsu_wake_valid) fail($sformatf("wakeup for a pass of %s that does not complete (%s)", ld_name(p), why));
    if (rq_lsu_evt_fwd && !dying) fail($sformatf("forward event for %s, which does not complete (%s)", ld_name(p), why));
    loads[p].waiting = 1;
    loads[p].wait_from = cycle + 1;
    loads[p].need_fence = hold;
    loads[p].need_store = !hold && l.pass.kind == FWD_PART;
    loads[p].wait_store = l.pass.store;
    loads[p].need_line = !hold && l.pass.kind == FWD_NONE && rq_lsu_dc_miss;
    loads[p].line_back = 0;
    loads[p].ready_at = -1;
    loads[p].older_retries = 0;
  endtask

  // Writeback of the pass that completed in the previous cycle

  task automatic check_writeback();
    if (wb_due) begin
      if (!rq_lsu_wb_valid) begin
        fail($sformatf("no writeback of tag %0d, whose load completed in the previous cycle", wb_tag));
      end else if (rq_lsu_wb_tag != wb_tag) begin
        fail($sformatf("writeback tag %0d, expected %0d", rq_lsu_wb_tag, wb_tag));
      end else begin
        if (wb_check && rq_lsu_wb_data !== wb_value)
          fail($sformatf("writeback of tag %0d is %h, expected %h", wb_tag, rq_lsu_wb_data, wb_value));
        if (loads.exists(wb_prog)) begin
          loads[wb_prog].value = rq_lsu_wb_data;
          loads[wb_prog].has_value = 1;
        end
      end
    end else if (rq_lsu_wb_valid) begin
      fail($sformatf("writeback of tag %0d with no completion without exception in the previous cycle", rq_lsu_wb_tag));
    end
    wb_due = 0;
  endtask

  // Violation report from the searches of the previous cycle

  task automatic check_report();
    int expect_prog;
    bit optional;
    expect_prog = -1;
    if (store_viol_prev >= 0) expect_prog = store_viol_prev;
    if (load_viol_prev >= 0 && (expect_prog < 0 || load_viol_prev < expect_prog)) expect_prog = load_viol_prev;
    if (expect_prog >= 0 && !loads.exists(expect_prog)) expect_prog = -1;
    optional = expect_prog >= 0 && dies(loads[expect_prog].mask);

    if (rq_lsu_viol_valid) begin
      n_reports++;
      if (expect_prog < 0) begin
        fail($sformatf("report of id %0d, but no search of the previous cycle found a live load", rq_lsu_viol_rob_id));
      end else if (rq_lsu_viol_rob_id != loads[expect_prog].rob) begin
        fail($sformatf("report of id %0d, expected %s", rq_lsu_viol_rob_id, ld_name(expect_prog)));
      end else begin
        loads[expect_prog].reported = 1;
        if (rq_lsu_evt_viol_st != (expect_prog == store_viol_prev) ||
            rq_lsu_evt_viol_ld != (expect_prog != store_viol_prev))
          fail($sformatf("report of %s with store event %0d and load event %0d", ld_name(expect_prog),
                         rq_lsu_evt_viol_st, rq_lsu_evt_viol_ld));
      end
    end else begin
      if (expect_prog >= 0 && !optional)
        fail($sformatf("%s is in violation (found by the %s search in the previous cycle) and is not reported",
                       ld_name(expect_prog), expect_prog == store_viol_prev ? "store" : "load"));
      if (rq_lsu_evt_viol_st || rq_lsu_evt_viol_ld) fail("violation event without a report");
    end
  endtask

  // Cache request in M and the searches of this cycle

  task automatic check_request_and_search();
    int p;
    p = (pass_m >= 0 && loads.exists(pass_m)) ? pass_m : -1;
    load_viol_now = -1;
    if (p >= 0 && loads[p].cause == 0) begin
      if (!rq_lsu_dc_req_valid) begin
        if (!dies(loads[p].mask)) fail($sformatf("no cache request in M for %s", ld_name(p)));
      end else if (rq_lsu_dc_req_addr != loads[p].dw) begin
        fail($sformatf("cache request for %h, expected %h for %s", rq_lsu_dc_req_addr, loads[p].dw, ld_name(p)));
      end
      loads[p].pass = eval_pass(p, cycle);
      load_viol_now = loads[p].pass.viol;
    end else if (rq_lsu_dc_req_valid) begin
      fail($sformatf("cache request for %h with no live load pass without exception in M", rq_lsu_dc_req_addr));
    end

    store_viol_now = -1;
    if (store_m >= 0 && stores.exists(store_m) && stores[store_m].cause == 0)
      store_viol_now = store_search(store_m, cycle);
  endtask

  // Store write offered to the cache

  task automatic check_store_write();
    if (rq_lsu_dc_st_valid != (sq_committed > 0)) begin
      if (sq_committed > 0) fail($sformatf("no store write offered while store id %0d is committed and not written",
                                           stores[sq[0]].rob));
      else fail($sformatf("store write of %h offered with no committed store waiting", rq_lsu_dc_st_addr));
    end
    if (rq_lsu_dc_st_valid && sq_committed > 0) begin
      store_t s;
      s = stores[sq[0]];
      if (rq_lsu_dc_st_addr != s.dw || rq_lsu_dc_st_mask != s.bytes)
        fail($sformatf("store write to %h mask %b, expected store id %0d to %h mask %b", rq_lsu_dc_st_addr,
                       rq_lsu_dc_st_mask, s.rob, s.dw, s.bytes));
      for (int i = 0; i < BYTES; i++)
        if (s.bytes[i] && rq_lsu_dc_st_data[8*i+:8] != s.lanes[8*i+:8]) begin
          fail($sformatf("store write of id %0d has data %h, expected %h in mask %b", s.rob, rq_lsu_dc_st_data,
                         s.lanes, s.bytes));
          break;
        end
    end
    if (hold_1 && rq_lsu_dc_st_valid &&
        (rq_lsu_dc_st_addr != hold_addr || rq_lsu_dc_st_mask != hold_mask ||
         (rq_lsu_dc_st_data & lane_mask(hold_mask)) != (hold_data & lane_mask(hold_mask))))
      fail("store write payload changed while waiting for ready");
  endtask

  // Events that are not tied to one pass

  task automatic check_events();
    bit any_valid;
    bit fence_wait;
    any_valid = rq_lsu_alloc_valid[0];
    if (rq_lsu_evt_stall_lq != (any_valid && !ready_lq)) fail($sformatf("load-queue stall event %0d, expected %0d",
                                                                       rq_lsu_evt_stall_lq, any_valid && !ready_lq));
    if (rq_lsu_evt_stall_sq != (any_valid && !ready_sq)) fail($sformatf("store-queue stall event %0d, expected %0d",
                                                                       rq_lsu_evt_stall_sq, any_valid && !ready_sq));
    if (rq_lsu_evt_stall_fq != (any_valid && !ready_fq)) fail($sformatf("fence-queue stall event %0d, expected %0d",
                                                                       rq_lsu_evt_stall_fq, any_valid && !ready_fq));
    fence_wait = 0;
    foreach (lq[i])
      if (loads[lq[i]].waiting && loads[lq[i]].wait_from <= cycle && loads[lq[i]].need_fence && !is_ready(lq[i]))
        fence_wait = 1;
    if (rq_lsu_evt_fence_hold != fence_wait) fail($sformatf("fence-hold event %0d, expected %0d",
                                                            rq_lsu_evt_fence_hold, fence_wait));
  endtask

  // Cache answers, refills and invalidates

  task automatic take_cache_inputs();
    bit [2:0] answer;
    answer = {rq_lsu_dc_hit, rq_lsu_dc_miss, rq_lsu_dc_nack};
    if (req_1 && !(answer inside {3'b100, 3'b010, 3'b001}))
      fail($sformatf("cache answered hit, miss, nack = %b to the request of the previous cycle", answer));
    if (!req_1 && answer != 0) fail("cache answered with no request in the previous cycle");

    if (rq_lsu_dc_refill_valid)
      foreach (lq[i]) begin
        int p;
        p = lq[i];
        if (loads[p].waiting && loads[p].need_line && line_of(loads[p].dw) == longint'(rq_lsu_dc_refill_line) &&
            cycle >= loads[p].wait_from - 1)
          loads[p].line_back = 1;
      end

    if (rq_lsu_dc_inv_valid) begin
      longint line;
      line = longint'(rq_lsu_dc_inv_line);
      inv_hist[line].push_back(cycle);
      if (inv_hist[line].size() > 4) void'(inv_hist[line].pop_front());
    end
  endtask

  // New loads and stores in A

  task automatic take_issue();
    store_a = -1;
    if (rq_lsu_ld_valid) begin
      if (!slot_free_2) fail("core put a load in A although load slot free was low two cycles earlier");
      if (!rq_lsu_ld_kill && !(flush_1 || (misp_1 && rq_lsu_ld_mask[misp_tag_1]))) begin
        int p;
        p = find_load_idx(int'(rq_lsu_ld_lq_idx));
        if (p < 0 || loads[p].issued) begin
          fail($sformatf("core put a load in A for entry %0d, which holds no load waiting for issue", rq_lsu_ld_lq_idx));
        end else if (pass_a >= 0) begin
          fail($sformatf("new %s and a retry in A together", ld_name(p)));
        end else begin
          logic [XLEN-1:0] addr;
          addr = effective(rq_lsu_ld_base, rq_lsu_ld_imm);
          loads[p].issued = 1;
          loads[p].a_cycle = cycle;
          loads[p].tag = rq_lsu_ld_tag;
          loads[p].addr = addr;
          loads[p].size = rq_lsu_ld_size;
          loads[p].sign = rq_lsu_ld_signed;
          loads[p].cause = fault(addr, rq_lsu_ld_size, 0);
          loads[p].dw = addr[PADDR_W-1:3];
          loads[p].bytes = byte_mask(addr[2:0], rq_lsu_ld_size);
          pass_a = p;
          retry_a = 0;
        end
      end
    end

    if (rq_lsu_st_valid && !rq_lsu_st_kill && !(flush_1 || (misp_1 && rq_lsu_st_mask[misp_tag_1]))) begin
      int p;
      p = find_store_idx(int'(rq_lsu_st_sq_idx));
      if (p < 0 || stores[p].issued) begin
        fail($sformatf("core put a store in A for entry %0d, which holds no store waiting for issue", rq_lsu_st_sq_idx));
      end else begin
        logic [XLEN-1:0] addr;
        addr = effective(rq_lsu_st_base, rq_lsu_st_imm);
        stores[p].issued = 1;
        stores[p].a_cycle = cycle;
        stores[p].addr = addr;
        stores[p].cause = fault(addr, rq_lsu_st_size, 1);
        stores[p].dw = addr[PADDR_W-1:3];
        stores[p].bytes = byte_mask(addr[2:0], rq_lsu_st_size);
        stores[p].lanes = rq_lsu_st_data << (8 * addr[2:0]);
        store_a = p;
      end
    end
  endtask

  // Commits, merged in program order

  task automatic commit_load(int p);
    load_t l;
    l = loads[p];
    if (!l.done || l.done_cycle >= cycle || l.cause != 0)
      fail($sformatf("core committed %s, which has not completed without exception before this cycle", ld_name(p)));
    if (l.reported) fail($sformatf("core committed %s, which was reported in violation", ld_name(p)));
    if (sq_committed < sq.size() && stores[sq[sq_committed]].prog < p)
      fail($sformatf("core committed %s ahead of older store id %0d", ld_name(p), stores[sq[sq_committed]].rob));

    // fence order
    while (floors.size() != 0 && floors[0].prog < p) begin
      if (floors[0].cycle > floor_cycle) floor_cycle = floors[0].cycle;
      void'(floors.pop_front());
    end
    if (l.done && l.cause == 0 && l.done_cycle - 1 < floor_cycle)
      fail($sformatf("%s read in M cycle %0d, before its older fence completed in cycle %0d", ld_name(p),
                     l.done_cycle - 1, floor_cycle));

    if (l.done && l.cause == 0 && l.tag != 0) begin
      if (l.has_value) check_value(p);
      else fail($sformatf("%s commits with no writeback seen", ld_name(p)));
    end
    n_loads++;
    loads.delete(p);
    void'(lq.pop_front());
    lq_head = (lq_head + 1) % LQ_ENTRIES;
  endtask

  task automatic commit_store(int p);
    store_t s;
    s = stores[p];
    if (!s.done || s.done_cycle >= cycle || s.cause != 0)
      fail($sformatf("core committed store id %0d, which has not completed without exception before this cycle", s.rob));
    if (lq.size() != 0 && lq[0] < p) fail($sformatf("core committed store id %0d ahead of older %s", s.rob, ld_name(lq[0])));
    sq_committed++;
    for (int i = 0; i < BYTES; i++)
      if (s.bytes[i]) begin
        local_t b;
        b.prog = p;
        b.rob = s.rob;
        b.value = s.lanes[8*i+:8];
        b.written = 0;
        b.version = 0;
        last_store[byte_key(s.dw, i)] = b;
      end
  endtask

  task automatic take_commits();
    int load_list[$];
    int store_list[$];
    int i;
    int j;
    if (rq_lsu_cmt_loads > 4 || rq_lsu_cmt_stores > 4)
      fail($sformatf("core commits %0d loads and %0d stores in one cycle", rq_lsu_cmt_loads, rq_lsu_cmt_stores));
    if (int'(rq_lsu_cmt_loads) > lq.size())
      fail($sformatf("core commits %0d loads with %0d uncommitted", rq_lsu_cmt_loads, lq.size()));
    if (int'(rq_lsu_cmt_stores) > sq.size() - sq_committed)
      fail($sformatf("core commits %0d stores with %0d uncommitted", rq_lsu_cmt_stores, sq.size() - sq_committed));
    for (int k = 0; k < rq_lsu_cmt_loads && k < lq.size(); k++) load_list.push_back(lq[k]);
    for (int k = 0; k < rq_lsu_cmt_stores && sq_committed + k < sq.size(); k++) store_list.push_back(sq[sq_committed+k]);
    i = 0;
    j = 0;
    while (i < load_list.size() || j < store_list.size()) begin
      if (j >= store_list.size() || (i < load_list.size() && load_list[i] < store_list[j])) begin
        commit_load(load_list[i]);
        i++;
      end else begin
        commit_store(store_list[j]);
        j++;
      end
    end
  endtask

  // Store write taken, then the remote write of the same cycle

  task automatic take_writes();
    hold_1 = rq_lsu_dc_st_valid && !rq_lsu_dc_st_ready;
    hold_addr = rq_lsu_dc_st_addr;
    hold_mask = rq_lsu_dc_st_mask;
    hold_data = rq_lsu_dc_st_data;
    if (rq_lsu_dc_st_valid && rq_lsu_dc_st_ready) begin
      write_dw(rq_lsu_dc_st_addr, rq_lsu_dc_st_mask, rq_lsu_dc_st_data);
      if (sq_committed > 0) begin
        int p;
        p = sq[0];
        for (int i = 0; i < BYTES; i++)
          if (stores[p].bytes[i]) begin
            longint key;
            key = byte_key(stores[p].dw, i);
            touch(key);
            if (last_store.exists(key) && last_store[key].prog == p) begin
              last_store[key].written = 1;
              last_store[key].version = memory[key].size() - 1;
            end
          end
        stores.delete(p);
        void'(sq.pop_front());
        sq_committed--;
        sq_head = (sq_head + 1) % SQ_ENTRIES;
        n_stores++;
      end
    end
    if (rq_tb_rw_valid) write_dw(rq_tb_rw_addr, rq_tb_rw_mask, rq_tb_rw_data);
  endtask

  // The fence that completed this cycle leaves the queue

  task automatic retire_fence();
    fence_t f;
    if (fence_now < 0) return;
    f = fences[fence_now];
    foreach (fq[i])
      if (fq[i] == fence_now) begin
        fq.delete(i);
        break;
      end
    n_fences++;
    if (f.bits[RQ_LSU_FENCE_SR] && (f.bits[RQ_LSU_FENCE_PR] || f.bits[RQ_LSU_FENCE_PW])) begin
      floor_t fl;
      fl.prog = f.prog;
      fl.cycle = cycle;
      floors.push_back(fl);
    end
  endtask

  // Resolve, mispredict and flush, after the commits

  task automatic kill_load_tail(int keep);
    while (lq.size() > keep) begin
      int p;
      p = lq.pop_back();
      loads.delete(p);
    end
  endtask

  task automatic apply_branch();
    bit misp;
    int first;
    misp = rq_lsu_br_valid && rq_lsu_br_mispredict;
    misp_killed = 0;
    if (rq_lsu_flush) begin
      misp_killed = lq.size() != 0 || sq.size() > sq_committed || fq.size() != 0;
      kill_load_tail(0);
      while (sq.size() > sq_committed) stores.delete(sq.pop_back());
      while (fq.size() != 0) fences.delete(fq.pop_back());
      return;
    end
    if (misp) begin
      first = -1;
      foreach (lq[i])
        if (loads[lq[i]].mask[rq_lsu_br_tag] && first < 0) first = i;
        else if (!loads[lq[i]].mask[rq_lsu_br_tag] && first >= 0)
          fail($sformatf("mispredict of %0d kills %s but not younger %s", rq_lsu_br_tag, ld_name(lq[first]),
                         ld_name(lq[i])));
      if (first >= 0) begin
        kill_load_tail(first);
        misp_killed = 1;
      end
      first = -1;
      foreach (sq[i])
        if (stores[sq[i]].mask[rq_lsu_br_tag]) begin
          if (i < sq_committed)
            fail($sformatf("mispredict of %0d names committed store id %0d", rq_lsu_br_tag, stores[sq[i]].rob));
          else if (first < 0) first = i;
        end
      if (first >= 0) begin
        while (sq.size() > first) stores.delete(sq.pop_back());
        misp_killed = 1;
      end
      first = -1;
      foreach (fq[i]) if (fences[fq[i]].mask[rq_lsu_br_tag] && first < 0) first = i;
      if (first >= 0) begin
        while (fq.size() > first) fences.delete(fq.pop_back());
        misp_killed = 1;
      end
    end else if (rq_lsu_br_valid) begin
      foreach (loads[p]) loads[p].mask[rq_lsu_br_tag] = 0;
      foreach (stores[p]) stores[p].mask[rq_lsu_br_tag] = 0;
      foreach (fences[p]) fences[p].mask[rq_lsu_br_tag] = 0;
    end
  endtask

  // Allocation after the kills of this cycle

  function automatic bit rob_live(logic [ROB_ID_W-1:0] rob);
    foreach (lq[i]) if (loads[lq[i]].rob == rob) return 1;
    for (int i = sq_committed; i < sq.size(); i++) if (stores[sq[i]].rob == rob) return 1;
    foreach (fq[i]) if (fences[fq[i]].rob == rob) return 1;
    return 0;
  endfunction

  task automatic take_allocation();
    bit killed_slot;
    bit misp;
    if (!rq_lsu_alloc_valid[0]) begin
      if (rq_lsu_alloc_valid != 0) fail($sformatf("allocation valid pattern %b", rq_lsu_alloc_valid));
      return;
    end
    if (!(rq_lsu_alloc_valid inside {4'b0001, 4'b0011, 4'b0111, 4'b1111}))
      fail($sformatf("allocation valid pattern %b", rq_lsu_alloc_valid));
    if (!rq_lsu_alloc_ready || rq_lsu_flush) return;
    misp = rq_lsu_br_valid && rq_lsu_br_mispredict;
    killed_slot = 0;
    for (int s = 0; s < SLOTS; s++) begin
      logic [RQ_LSU_KIND_W-1:0] kind;
      logic [ROB_ID_W-1:0] rob;
      logic [MASK_W-1:0] mask;
      if (!rq_lsu_alloc_valid[s]) break;
      kind = rq_lsu_alloc_kind[s*RQ_LSU_KIND_W+:RQ_LSU_KIND_W];
      rob = rq_lsu_alloc_rob_id[s*ROB_ID_W+:ROB_ID_W];
      mask = rq_lsu_alloc_mask[s*MASK_W+:MASK_W];
      if (misp && mask[rq_lsu_br_tag]) begin
        killed_slot = 1;
        continue;
      end
      if (killed_slot) fail($sformatf("allocation slot %0d survives a mispredict that kills an older slot", s));
      if (misp && misp_killed)
        fail($sformatf("allocation slot %0d lacks bit %0d in a cycle in which its mispredict kills entries", s,
                       rq_lsu_br_tag));
      if (rq_lsu_br_valid && !rq_lsu_br_mispredict) mask[rq_lsu_br_tag] = 0;
      if (rob_live(rob)) fail($sformatf("allocation of id %0d, which a live op holds", rob));
      case (kind)
        RQ_LSU_KIND_LOAD: begin
          load_t l;
          l = '{default: 0};
          l.prog = next_prog;
          l.idx = (lq_head + lq.size()) % LQ_ENTRIES;
          l.rob = rob;
          l.mask = mask;
          l.source = -1;
          l.ready_at = -1;
          loads[next_prog] = l;
          lq.push_back(next_prog);
          if (lq.size() > LQ_ENTRIES) fail("allocation overflows the load queue");
        end
        RQ_LSU_KIND_STORE: begin
          store_t st;
          st = '{default: 0};
          st.prog = next_prog;
          st.idx = (sq_head + sq.size()) % SQ_ENTRIES;
          st.rob = rob;
          st.mask = mask;
          stores[next_prog] = st;
          sq.push_back(next_prog);
          if (sq.size() > SQ_ENTRIES) fail("allocation overflows the store queue");
        end
        RQ_LSU_KIND_FENCE: begin
          fence_t f;
          f = '{default: 0};
          f.prog = next_prog;
          f.rob = rob;
          f.mask = mask;
          f.bits = rq_lsu_alloc_fence[s*RQ_LSU_FENCE_W+:RQ_LSU_FENCE_W];
          f.alloc_cycle = cycle;
          fences[next_prog] = f;
          fq.push_back(next_prog);
          if (fq.size() > FENCES) fail("allocation overflows the fence queue");
        end
        default: fail($sformatf("allocation slot %0d has the reserved kind", s));
      endcase
      next_prog++;
    end
  endtask

  // Expectations for the next cycle, liveness, and the pipes move on

  task automatic advance();
    ready_lq = LQ_ENTRIES - lq.size() >= 4;
    ready_sq = SQ_ENTRIES - sq.size() >= 4;
    ready_fq = FENCES - fq.size() >= 4;

    // the head fence clears now, counting this cycle's commits and drains,
    // and completes in the next cycle
    fence_due = -1;
    if (fq.size() != 0) begin
      fence_t f;
      bit ok;
      f = fences[fq[0]];
      ok = f.alloc_cycle < cycle;
      if (f.bits[RQ_LSU_FENCE_PR] && lq.size() != 0 && lq[0] < f.prog) ok = 0;
      if (f.bits[RQ_LSU_FENCE_PW] && sq.size() != 0 && sq[0] < f.prog) ok = 0;
      if (ok) fence_due = fq[0];
    end

    // a ready load enters A within two cycles plus one per older retry
    foreach (ready_list[i]) begin
      int p;
      p = ready_list[i];
      if (p == pass_a || !loads.exists(p) || loads[p].late) continue;
      if (cycle >= loads[p].ready_at + 2 + longint'(loads[p].older_retries)) begin
        fail($sformatf("%s, ready since cycle %0d with %0d older retries since, has not entered A", ld_name(p),
                       loads[p].ready_at, loads[p].older_retries));
        loads[p].late = 1;
      end
    end
    foreach (lq[i]) begin
      int p;
      p = lq[i];
      if (loads[p].issued && !loads[p].done && !loads[p].late && cycle - loads[p].a_cycle > LOAD_BOUND) begin
        fail($sformatf("%s has not completed %0d cycles after its first A", ld_name(p), LOAD_BOUND));
        loads[p].late = 1;
      end
    end

    begin
      int old[$];
      foreach (fences[f]) if (fences[f].done && fences[f].done_cycle < cycle - 4) old.push_back(f);
      foreach (old[i]) fences.delete(old[i]);
    end

    pass_w = pass_m;
    retry_w = retry_m;
    pass_m = pass_a;
    retry_m = retry_a;
    store_c = store_m;
    store_m = store_a;
    store_viol_prev = store_viol_now;
    load_viol_prev = load_viol_now;
    slot_free_2 = slot_free_1;
    slot_free_1 = rq_lsu_ld_slot_free;
    req_1 = rq_lsu_dc_req_valid;
    flush_1 = rq_lsu_flush;
    misp_1 = rq_lsu_br_valid && rq_lsu_br_mispredict;
    misp_tag_1 = rq_lsu_br_tag;
  endtask

  task automatic step();
    check_known();
    take_fence_completion();
    check_alloc_outputs();
    check_slot_and_retry();
    check_store_completion();
    check_writeback();
    check_load_pass();
    check_report();
    check_request_and_search();
    check_store_write();
    check_events();
    take_cache_inputs();
    take_issue();
    take_commits();
    take_writes();
    retire_fence();
    apply_branch();
    take_allocation();
    advance();
  endtask

  // The model reads every port at the clock edge, before the design and the
  // testbench models update them, so it sees the values of the cycle just ended.
  task automatic on_edge();
    if (rst_n === 1'b0) begin
      check_reset_outputs();
      reset_model();
      started = 1;
      in_reset = 1;
    end else if (rst_n === 1'b1 && started) begin
      if (in_reset) cycle = 0;
      else cycle++;
      in_reset = 0;
      step();
    end
  endtask

  always @(posedge clk) on_edge();

endmodule
