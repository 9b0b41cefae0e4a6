// Core model: allocation, out-of-order issue, branches, commit and flush
module rq_lsu_tb_core (
    input bit clk,

    // allocation
    output bit [3:0] alloc_valid,
    input logic alloc_ready,
    output bit [7:0] alloc_kind,
    output bit [15:0] alloc_fence,
    output bit [27:0] alloc_rob_id,
    output bit [63:0] alloc_mask,
    input logic [19:0] alloc_lq_idx,
    input logic [19:0] alloc_sq_idx,

    // load input
    output bit ld_valid,
    output bit ld_kill,
    output bit [4:0] ld_lq_idx,
    output bit [6:0] ld_tag,
    output bit [63:0] ld_base,
    output bit [11:0] ld_imm,
    output bit [1:0] ld_size,
    output bit ld_signed,
    output bit [15:0] ld_mask,
    input logic ld_slot_free,

    // store input
    output bit st_valid,
    output bit st_kill,
    output bit [4:0] st_sq_idx,
    output bit [63:0] st_base,
    output bit [11:0] st_imm,
    output bit [63:0] st_data,
    output bit [1:0] st_size,
    output bit [15:0] st_mask,

    // commit, resolve, flush
    output bit [2:0] cmt_loads,
    output bit [2:0] cmt_stores,
    output bit br_valid,
    output bit br_mispredict,
    output bit [3:0] br_tag,
    output bit flush,

    // results
    input logic cancel_valid,
    input logic [6:0] cancel_tag,
    input logic wake_valid,
    input logic [6:0] wake_tag,
    input logic wb_valid,
    input logic [6:0] wb_tag,
    input logic [63:0] wb_data,
    input logic ld_cmp_valid,
    input logic [6:0] ld_cmp_rob_id,
    input logic [3:0] ld_cmp_cause,
    input logic [63:0] ld_cmp_addr,
    input logic st_cmp_valid,
    input logic [6:0] st_cmp_rob_id,
    input logic [3:0] st_cmp_cause,
    input logic [63:0] st_cmp_addr,
    input logic fn_cmp_valid,
    input logic [6:0] fn_cmp_rob_id,
    input logic [3:0] fn_cmp_cause,
    input logic viol_valid,
    input logic [6:0] viol_rob_id
);
  import rq_lsu_tb_pkg::*;

  // knobs
  bit stop = 1;
  bit generate_ops = 0;
  int gen_limit = -1;
  int load_pct = 45;
  int store_pct = 35;
  int fence_pct = 3;
  int branch_pct = 17;
  int mispredict_pct = 20;
  int misalign_pct = 1;
  int fault_pct = 1;
  int tag_zero_pct = 10;
  int alloc_pct = 80;
  int bundle_stop_pct = 25;
  int issue_delay_max = 10;
  int issue_oldest_pct = 30;
  int load_issue_pct = 90;
  int store_issue_pct = 90;
  int ld_kill_pct = 3;
  int st_kill_pct = 3;
  int resolve_delay_min = 1;
  int resolve_delay_max = 20;
  int resolve_pct = 70;
  int commit_pct = 85;
  int flush_rate = 0;
  int zombie_pct = 50;
  int stale_mask_pct = 50;
  int flush_alloc_pct = 20;
  int ignored_bundle_pct = 20;
  bit junk_idle = 1;
  int wb_commit_pct = 50;
  int commit_limit = 8;

  // Stream mode alternates doubleword loads and stores over two separate
  // 4 KiB regions, so no load waits for a store.
  bit stream_mode = 0;
  longint unsigned stream_load_base = 64'h0000_0040_0000_0000;
  longint unsigned stream_store_base = 64'h0000_0040_0001_0000;
  int stream_count;

  // address pool of generated and wrong-path ops
  longint unsigned pool_base = 64'h0000_0080_0000_0000;
  int pool_hot_lines = 6;
  int pool_lines = 64;
  int pool_hot_pct = 80;
  longint unsigned wrong_near[$];

  typedef struct {
    prog_op_t p;
    int prog;
    bit [6:0] rob_id;
    bit [15:0] mask;
    bit [15:0] stale_mask;
    int stale_cycle;
    bit [3:0] ckpt;
    bit [6:0] tag;
    int lq_idx;
    int sq_idx;
    int alloc_cycle;
    int ready_cycle;
    int resolve_cycle;
    bit taken;
    int a_cycle;
    bit completed;
    int cmp_cycle;
    bit [3:0] cause;
    bit wb_seen;
    bit wb_missing;
    longint unsigned wb_value;
    bit refetch;
    bit resolved;
    bit committed;
    bit killed;
    int kill_cycle;
    bit held;
    longint unsigned base;
    bit [11:0] imm;
  } inst_t;

  typedef struct {
    bit [6:0] tag;
    int uid;
    int due;
    int a_cycle;
  } wb_expect_t;

  typedef struct {
    bit [36:0] addr;
    bit [7:0] mask;
    longint unsigned data;
    int sq_idx;
    int uid;
    int commit_cycle;
  } store_write_t;

  // program
  prog_op_t prog[$];
  int fetch_prog;
  int committed_prog = -1;
  bit wrong_mode;
  bit wrong_ready;
  prog_op_t wrong_next;

  // ops in flight
  inst_t insts[int];
  int rob[$];
  int by_rob[int];
  int killed_rob[int];
  int killed_prev[$];
  int killed_now[$];
  int retire[$];
  int retire_cycle[$];
  int next_uid = 1;
  int next_rob;
  int cmt_next_rob;
  wb_expect_t wb_expect[$];
  store_write_t committed_stores[$];

  // checkpoint tags and destination tags
  bit [15:0] ckpt_busy;
  int ckpt_free_at[16];
  bit tag_busy[TAGS];
  int tag_free_at[TAGS];

  // per-cycle state
  int cycle;
  bit slot_m1;
  bit slot_m2;
  int alloc_uids[4];
  int alloc_count;
  int ld_uid;
  int st_uid;
  bit progress;
  int errors;

  // counters
  longint loads_committed;
  longint stores_committed;
  longint fences_committed;
  longint stores_written;
  longint flushes;
  longint fault_flushes;
  longint refetch_flushes;
  longint mispredicts;
  longint resolves;
  longint violations;
  longint load_kills;
  longint store_kills;
  longint zombies;
  longint cancels;
  longint wakes;
  longint value_checks;
  longint wrong_ops;
  bit measuring;
  longint window_cycles;
  longint window_loads;
  longint window_stores;
  int hit_lat_min = 1 << 30;
  int hit_lat_max = -1;
  longint hit_lat_count;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: core: %s", cycle, what);
  endfunction

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic int rand_range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  // program building
  function automatic int push(prog_op_t op);
    prog.push_back(op);
    return prog.size() - 1;
  endfunction

  function automatic int push_load(longint unsigned addr, bit [1:0] size, bit is_signed,
                                   int tag = -1);
    return push(make_load(addr, size, is_signed, tag));
  endfunction

  function automatic int push_store(longint unsigned addr, bit [1:0] size, longint unsigned data);
    return push(make_store(addr, size, data));
  endfunction

  function automatic int push_fence(bit [3:0] bits);
    return push(make_fence(bits));
  endfunction

  function automatic int push_branch(bit mispredict);
    return push(make_branch(mispredict));
  endfunction

  function automatic longint unsigned pick_addr(bit [1:0] size);
    longint unsigned line;
    longint unsigned offset;
    line = chance(pool_hot_pct) ? $urandom % pool_hot_lines : $urandom % pool_lines;
    offset = ($urandom % 64) & ~(longint'(size_bytes(size)) - 1);
    return pool_base + line * 64 + offset;
  endfunction

  function automatic prog_op_t gen_op();
    prog_op_t op;
    int roll;
    bit [1:0] size;
    longint unsigned addr;
    if (stream_mode) begin
      stream_count++;
      if (stream_count % 2 == 1)
        return make_load(stream_load_base + 8 * ((stream_count / 2) % 512), 2'd3, 0, -1);
      return make_store(stream_store_base + 8 * ((stream_count / 2) % 512), 2'd3, {$urandom, $urandom});
    end
    roll = $urandom % 100;
    size = 2'($urandom % 4);
    addr = pick_addr(size);
    if (wrong_mode && wrong_near.size() != 0 && chance(50))
      addr = (wrong_near[$urandom%wrong_near.size()] & ~64'h7) + (addr & 64'h7);
    if (chance(misalign_pct) && size != 0) addr = addr + 1 + $urandom % (size_bytes(size) - 1);
    else if (chance(fault_pct)) addr = addr | (64'd1 << rand_range(PADDR_W, 63));
    if (roll < load_pct) op = make_load(addr, size, chance(50), chance(tag_zero_pct) ? 0 : -1);
    else if (roll < load_pct + store_pct) op = make_store(addr, size, {$urandom, $urandom});
    else if (roll < load_pct + store_pct + fence_pct) op = make_fence(4'($urandom));
    else op = make_branch(!wrong_mode && chance(mispredict_pct));
    return op;
  endfunction

  // next fetch item, made up on the wrong path
  function automatic bit fetch_peek(output prog_op_t op, output int index);
    index = -1;
    if (wrong_mode) begin
      if (!wrong_ready) begin
        wrong_next = gen_op();
        wrong_ready = 1;
      end
      op = wrong_next;
      return 1;
    end
    if (fetch_prog >= prog.size() && generate_ops && (gen_limit < 0 || prog.size() < gen_limit))
      void'(push(gen_op()));
    if (fetch_prog >= prog.size()) return 0;
    op = prog[fetch_prog];
    index = fetch_prog;
    return 1;
  endfunction

  function automatic void fetch_consume(prog_op_t op);
    if (wrong_mode) wrong_ready = 0;
    else begin
      fetch_prog++;
      if (op.kind == OP_BRANCH && op.mispredict) wrong_mode = 1;
      if (op.kind == OP_LOAD || op.kind == OP_STORE) begin
        wrong_near.push_back(op.addr);
        if (wrong_near.size() > 16) void'(wrong_near.pop_front());
      end
    end
  endfunction

  function automatic bit [15:0] live_branch_bits();
    return ckpt_busy;
  endfunction

  function automatic int free_ckpt();
    int free[$];
    for (int t = 0; t < NUM_CKPT; t++) if (!ckpt_busy[t] && ckpt_free_at[t] <= cycle) free.push_back(t);
    if (free.size() == 0) return -1;
    return free[$urandom%free.size()];
  endfunction

  function automatic int free_tag();
    int start;
    start = 1 + int'($urandom % (TAGS - 1));
    for (int i = 0; i < TAGS - 1; i++) begin
      int t;
      t = 1 + (start - 1 + i) % (TAGS - 1);
      if (!tag_busy[t] && tag_free_at[t] <= cycle) return t;
    end
    return -1;
  endfunction

  function automatic bit tag_free_now(int t);
    return t > 0 && t < TAGS && !tag_busy[t] && tag_free_at[t] <= cycle;
  endfunction

  // state of a new op, before it is sent
  function automatic int new_inst(prog_op_t op, int index);
    inst_t inst;
    int uid;
    inst = '{default: 0};
    inst.p = op;
    inst.prog = index;
    inst.rob_id = 7'(next_rob);
    next_rob = (next_rob + 1) % ROB_IDS;
    inst.mask = live_branch_bits();
    inst.stale_cycle = -10;
    inst.lq_idx = -1;
    inst.sq_idx = -1;
    inst.alloc_cycle = cycle;
    inst.a_cycle = -1;
    inst.cmp_cycle = -1;
    inst.kill_cycle = -1;
    inst.held = op.held;
    inst.ready_cycle = cycle + 1 + (op.delay >= 0 ? op.delay : rand_range(0, issue_delay_max));
    inst.imm = 12'($urandom);
    if (op.imm_fixed) inst.imm = op.imm;
    inst.base = op.addr - {{52{inst.imm[11]}}, inst.imm};
    uid = next_uid++;
    insts[uid] = inst;
    rob.push_back(uid);
    by_rob[inst.rob_id] = uid;
    if (index < 0) wrong_ops++;
    return uid;
  endfunction

  // end-of-cycle kill bookkeeping
  function automatic void kill(int uid);
    insts[uid].killed = 1;
    insts[uid].kill_cycle = cycle;
    if (by_rob.exists(insts[uid].rob_id) && by_rob[insts[uid].rob_id] == uid)
      by_rob.delete(insts[uid].rob_id);
    killed_rob[insts[uid].rob_id] = uid;
    killed_now.push_back(uid);
    if (insts[uid].p.kind == OP_LOAD && insts[uid].tag != 0) begin
      tag_busy[insts[uid].tag] = 0;
      tag_free_at[insts[uid].tag] = cycle + 4;
    end
    if (insts[uid].p.kind == OP_BRANCH && !insts[uid].resolved) begin
      ckpt_busy[insts[uid].ckpt] = 0;
      ckpt_free_at[insts[uid].ckpt] = cycle + 2;
    end
    retire_later(uid);
  endfunction

  function automatic void retire_later(int uid);
    retire.push_back(uid);
    retire_cycle.push_back(cycle);
  endfunction

  function automatic void kill_from(int position);
    while (rob.size() > position) kill(rob.pop_back());
    next_rob = rob.size() != 0 ? (insts[rob[$]].rob_id + 1) % ROB_IDS : cmt_next_rob;
  endfunction

  function automatic void restart_fetch();
    fetch_prog = committed_prog + 1;
    wrong_mode = 0;
    wrong_ready = 0;
  endfunction

  // clears every op, as a reset of the unit does
  function automatic void clear();
    foreach (rob[i]) insts.delete(rob[i]);
    rob.delete();
    by_rob.delete();
    killed_rob.delete();
    killed_prev.delete();
    killed_now.delete();
    retire.delete();
    retire_cycle.delete();
    insts.delete();
    wb_expect.delete();
    committed_stores.delete();
    ckpt_busy = 0;
    for (int t = 0; t < NUM_CKPT; t++) ckpt_free_at[t] = 0;
    for (int t = 0; t < TAGS; t++) begin
      tag_busy[t] = 0;
      tag_free_at[t] = 0;
    end
    next_rob = cmt_next_rob;
    slot_m1 = 0;
    slot_m2 = 0;
    restart_fetch();
    drive_idle();
  endfunction

  function automatic void drive_idle();
    alloc_valid = 0;
    ld_valid = 0;
    ld_kill = 0;
    st_valid = 0;
    st_kill = 0;
    cmt_loads = 0;
    cmt_stores = 0;
    br_valid = 0;
    br_mispredict = 0;
    br_tag = 0;
    flush = 0;
    if (junk_idle) begin
      ld_kill = 1'($urandom);
      st_kill = 1'($urandom);
      alloc_kind = 8'($urandom);
      alloc_fence = 16'($urandom);
      alloc_rob_id = 28'($urandom);
      alloc_mask = {$urandom, $urandom};
      ld_lq_idx = 5'($urandom);
      ld_tag = 7'($urandom);
      ld_base = {$urandom, $urandom};
      ld_imm = 12'($urandom);
      ld_size = 2'($urandom);
      ld_signed = 1'($urandom);
      ld_mask = 16'($urandom);
      st_sq_idx = 5'($urandom);
      st_base = {$urandom, $urandom};
      st_imm = 12'($urandom);
      st_data = {$urandom, $urandom};
      st_size = 2'($urandom);
      st_mask = 16'($urandom);
    end
  endfunction

  // random inputs while the unit is in reset
  function automatic void drive_noise();
    alloc_valid = 4'($urandom);
    ld_valid = 1'($urandom);
    ld_kill = 1'($urandom);
    st_valid = 1'($urandom);
    st_kill = 1'($urandom);
    cmt_loads = 3'($urandom % 5);
    cmt_stores = 3'($urandom % 5);
    br_valid = 1'($urandom);
    br_mispredict = 1'($urandom);
    br_tag = 4'($urandom);
    flush = 1'($urandom);
  endfunction

  function automatic bit idle();
    return rob.size() == 0 && committed_stores.size() == 0;
  endfunction

  function automatic bit fetch_left();
    return wrong_mode || fetch_prog < prog.size() || (generate_ops && (gen_limit < 0 || prog.size() < gen_limit));
  endfunction

  // nothing in flight and nothing more to fetch
  function automatic bit done();
    return idle() && (stop || !fetch_left());
  endfunction

  function automatic void release_op(int index);
    if (index < prog.size()) prog[index].held = 0;
    foreach (rob[i]) if (insts[rob[i]].prog == index) insts[rob[i]].held = 0;
  endfunction

  // in-order commit, or a flush for a fault or a reported load at the head
  function automatic void do_commit(output bit do_flush);
    int loads;
    int stores;
    int items;
    int fault_skip;
    int refetch_at;
    bit stall;
    loads = 0;
    stores = 0;
    items = 0;
    do_flush = 0;
    stall = !chance(commit_pct);
    while (!stall && rob.size() != 0 && items < commit_limit) begin
      int uid;
      uid = rob[0];
      if (insts[uid].prog < 0) begin
        fail($sformatf("wrong-path %s rob %0d at commit", kind_name(insts[uid].p.kind), insts[uid].rob_id));
        break;
      end
      if (insts[uid].p.kind == OP_BRANCH) begin
        if (!insts[uid].resolved) break;
      end else if (insts[uid].p.kind == OP_LOAD) begin
        if (insts[uid].refetch) begin
          do_flush = 1;
          refetch_flushes++;
          break;
        end
        if (!insts[uid].completed) break;
        if (insts[uid].cause != CAUSE_NONE) begin
          do_flush = 1;
          fault_flushes++;
          committed_prog = insts[uid].prog;
          break;
        end
        if (insts[uid].tag != 0 && !insts[uid].wb_seen &&
            !(insts[uid].cmp_cycle == cycle - 1 && chance(wb_commit_pct)))
          break;
        if (loads == 4) break;
        loads++;
        loads_committed++;
      end else if (insts[uid].p.kind == OP_STORE) begin
        store_write_t write;
        if (!insts[uid].completed) break;
        if (insts[uid].cause != CAUSE_NONE) begin
          do_flush = 1;
          fault_flushes++;
          committed_prog = insts[uid].prog;
          break;
        end
        if (stores == 4) break;
        stores++;
        stores_committed++;
        write.addr = dw_of(insts[uid].p.addr);
        write.mask = byte_mask(insts[uid].p.addr, insts[uid].p.size);
        write.data = insts[uid].p.data << (8 * insts[uid].p.addr[2:0]);
        write.sq_idx = insts[uid].sq_idx;
        write.uid = uid;
        write.commit_cycle = cycle;
        committed_stores.push_back(write);
      end else begin
        if (!insts[uid].completed) break;
        fences_committed++;
      end
      void'(rob.pop_front());
      insts[uid].committed = 1;
      by_rob.delete(insts[uid].rob_id);
      cmt_next_rob = (insts[uid].rob_id + 1) % ROB_IDS;
      committed_prog = insts[uid].prog;
      if (insts[uid].p.kind == OP_LOAD && insts[uid].tag != 0) begin
        tag_busy[insts[uid].tag] = 0;
        tag_free_at[insts[uid].tag] = cycle + 4;
      end
      if (insts[uid].p.kind == OP_LOAD && insts[uid].wb_seen) check_value(uid);
      retire_later(uid);
      items++;
      if (chance(bundle_stop_pct / 2)) break;
    end
    cmt_loads = 3'(loads);
    cmt_stores = 3'(stores);
    if (loads + stores != 0) progress = 1;
    if (!do_flush && flush_rate > 0 && ($urandom % flush_rate) == 0) do_flush = 1;
  endfunction

  function automatic int pick_resolve();
    int ready[$];
    if (!chance(resolve_pct)) return -1;
    foreach (rob[i]) begin
      int uid;
      uid = rob[i];
      if (insts[uid].p.kind == OP_BRANCH && !insts[uid].resolved && insts[uid].resolve_cycle <= cycle)
        ready.push_back(uid);
    end
    if (ready.size() == 0) return -1;
    return ready[$urandom%ready.size()];
  endfunction

  // a live op for one of the two ports
  function automatic int pick_issue(op_kind_t kind);
    int ready[$];
    foreach (rob[i]) begin
      int uid;
      uid = rob[i];
      if (insts[uid].p.kind == kind && !insts[uid].taken && !insts[uid].held &&
          insts[uid].ready_cycle <= cycle && insts[uid].alloc_cycle < cycle &&
          !(kind == OP_LOAD && insts[uid].lq_idx < 0) && !(kind == OP_STORE && insts[uid].sq_idx < 0))
        ready.push_back(uid);
    end
    if (ready.size() == 0) return -1;
    if (chance(issue_oldest_pct)) return ready[0];
    return ready[$urandom%ready.size()];
  endfunction

  // an op killed in the previous cycle, still on the issue engine's port
  function automatic int pick_zombie(op_kind_t kind);
    int found[$];
    foreach (killed_prev[i]) begin
      int uid;
      uid = killed_prev[i];
      if (insts.exists(uid) && insts[uid].p.kind == kind && !insts[uid].taken &&
          insts[uid].alloc_cycle < cycle - 1 &&
          !(kind == OP_LOAD && insts[uid].lq_idx < 0) && !(kind == OP_STORE && insts[uid].sq_idx < 0))
        found.push_back(uid);
    end
    if (found.size() == 0 || !chance(zombie_pct)) return -1;
    return found[$urandom%found.size()];
  endfunction

  function automatic bit [15:0] issue_mask(int uid);
    bit [15:0] mask;
    mask = insts[uid].mask;
    if (insts[uid].stale_cycle == cycle - 1 && chance(stale_mask_pct)) mask |= insts[uid].stale_mask;
    return mask;
  endfunction

  function automatic void drive_load(int uid, bit zombie);
    ld_valid = 1;
    ld_kill = 0;
    ld_lq_idx = 5'(insts[uid].lq_idx);
    ld_tag = insts[uid].tag;
    ld_base = insts[uid].base;
    ld_imm = insts[uid].imm;
    ld_size = insts[uid].p.size;
    ld_signed = insts[uid].p.is_signed;
    ld_mask = zombie ? insts[uid].mask : issue_mask(uid);
  endfunction

  function automatic void drive_store(int uid, bit zombie);
    st_valid = 1;
    st_kill = 0;
    st_sq_idx = 5'(insts[uid].sq_idx);
    st_base = insts[uid].base;
    st_imm = insts[uid].imm;
    st_data = insts[uid].p.data;
    st_size = insts[uid].p.size;
    st_mask = zombie ? insts[uid].mask : issue_mask(uid);
  endfunction

  function automatic void issue();
    int zombie;
    ld_uid = -1;
    st_uid = -1;

    // load port
    zombie = slot_m2 ? pick_zombie(OP_LOAD) : -1;
    if (zombie >= 0) begin
      drive_load(zombie, 1);
      zombies++;
    end else if (slot_m2 && chance(load_issue_pct)) begin
      ld_uid = pick_issue(OP_LOAD);
      if (ld_uid >= 0) begin
        drive_load(ld_uid, 0);
        if (chance(ld_kill_pct)) begin
          ld_kill = 1;
          load_kills++;
          insts[ld_uid].ready_cycle = cycle + rand_range(1, 6);
          ld_uid = -1;
        end else begin
          insts[ld_uid].taken = 1;
          insts[ld_uid].a_cycle = cycle;
        end
      end
    end

    // store port
    zombie = pick_zombie(OP_STORE);
    if (zombie >= 0) begin
      drive_store(zombie, 1);
      zombies++;
    end else if (chance(store_issue_pct)) begin
      st_uid = pick_issue(OP_STORE);
      if (st_uid >= 0) begin
        drive_store(st_uid, 0);
        if (chance(st_kill_pct)) begin
          st_kill = 1;
          store_kills++;
          insts[st_uid].ready_cycle = cycle + rand_range(1, 6);
          st_uid = -1;
        end else begin
          insts[st_uid].taken = 1;
          insts[st_uid].a_cycle = cycle;
        end
      end
    end

    if (measuring) begin
      window_cycles++;
      if (ld_uid >= 0) window_loads++;
      if (st_uid >= 0) window_stores++;
    end
  endfunction

  // a bundle in program order, with branches taking checkpoints but no slot
  function automatic void allocate();
    prog_op_t op;
    int index;
    alloc_count = 0;
    // Slots given while ready is low are ignored. All mask bits set keeps
    // them legal in a mispredict cycle too.
    if (alloc_ready !== 1'b1 && chance(ignored_bundle_pct)) begin
      alloc_valid = 4'b1111 >> ($urandom % 4);
      alloc_mask = '1;
      return;
    end
    if (stop || !chance(alloc_pct)) return;
    // Completed fences leave the unit but stay here until commit, so the
    // window is capped to keep reorder-buffer ids unique.
    while (rob.size() < ROB_IDS - 8 && fetch_peek(op, index)) begin
      int uid;
      if (op.kind == OP_BRANCH) begin
        int t;
        t = free_ckpt();
        if (t < 0) break;
        fetch_consume(op);
        uid = new_inst(op, index);
        insts[uid].ckpt = 4'(t);
        insts[uid].resolve_cycle = cycle + rand_range(resolve_delay_min, resolve_delay_max);
        ckpt_busy[t] = 1;
        continue;
      end
      if (alloc_ready !== 1'b1 || alloc_count == 4) break;
      if (op.kind == OP_LOAD) begin
        int t;
        t = op.tag >= 0 ? op.tag : free_tag();
        if (t < 0 || (op.tag > 0 && !tag_free_now(op.tag))) break;
        fetch_consume(op);
        uid = new_inst(op, index);
        insts[uid].tag = 7'(t);
        if (t != 0) tag_busy[t] = 1;
      end else begin
        fetch_consume(op);
        uid = new_inst(op, index);
      end
      alloc_uids[alloc_count] = uid;
      alloc_valid[alloc_count] = 1;
      alloc_kind[alloc_count*2+:2] = op.kind == OP_LOAD ? KIND_LOAD : op.kind == OP_STORE ? KIND_STORE : KIND_FENCE;
      alloc_fence[alloc_count*4+:4] = op.fence;
      alloc_rob_id[alloc_count*7+:7] = insts[uid].rob_id;
      alloc_mask[alloc_count*16+:16] = insts[uid].mask;
      alloc_count++;
      progress = 1;
      if (chance(bundle_stop_pct)) break;
    end
  endfunction

  function automatic void apply_resolve(int uid);
    bit [3:0] t;
    t = insts[uid].ckpt;
    resolves++;
    br_valid = 1;
    br_tag = t;
    br_mispredict = insts[uid].p.mispredict && insts[uid].prog >= 0;
    insts[uid].resolved = 1;
    ckpt_busy[t] = 0;
    ckpt_free_at[t] = cycle + 2;
    if (br_mispredict) begin
      int position;
      mispredicts++;
      foreach (rob[i]) if (rob[i] == uid) position = i;
      kill_from(position + 1);
      fetch_prog = insts[uid].prog + 1;
      wrong_mode = 0;
      wrong_ready = 0;
    end else begin
      foreach (rob[i]) begin
        int younger;
        younger = rob[i];
        if (insts[younger].mask[t]) begin
          insts[younger].mask[t] = 0;
          insts[younger].stale_mask = 16'd1 << t;
          insts[younger].stale_cycle = cycle;
        end
      end
    end
  endfunction

  // drive phase, just after the clock edge
  function automatic void drive();
    bit do_flush;
    int resolve_uid;
    drive_idle();
    progress = 0;
    killed_prev = killed_now;
    killed_now.delete();
    killed_rob.delete();
    while (retire.size() != 0 && retire_cycle[0] < cycle - 4) begin
      insts.delete(retire.pop_front());
      void'(retire_cycle.pop_front());
    end

    do_commit(do_flush);
    resolve_uid = do_flush ? -1 : pick_resolve();
    issue();
    if (!do_flush || chance(flush_alloc_pct)) allocate();

    if (do_flush) begin
      flush = 1;
      flushes++;
      kill_from(0);
      restart_fetch();
    end else if (resolve_uid >= 0) apply_resolve(resolve_uid);
  endfunction

  function automatic int lookup(bit [6:0] rob_id, output bit killed_here);
    killed_here = 0;
    if (by_rob.exists(rob_id)) return by_rob[rob_id];
    if (killed_rob.exists(rob_id)) begin
      killed_here = 1;
      return killed_rob[rob_id];
    end
    return -1;
  endfunction

  // A load killed in its W cycle may still write back, with or without its completion.
  function automatic bit killed_load_tag(bit [6:0] tag);
    foreach (killed_prev[i])
      if (insts.exists(killed_prev[i]) && insts[killed_prev[i]].p.kind == OP_LOAD && insts[killed_prev[i]].tag == tag)
        return 1;
    return 0;
  endfunction

  function automatic void check_index(int uid, int slot);
    if (insts[uid].p.kind == OP_LOAD) begin
      int idx;
      idx = int'(alloc_lq_idx[slot*5+:5]);
      foreach (rob[i])
        if (rob[i] != uid && insts[rob[i]].p.kind == OP_LOAD && insts[rob[i]].lq_idx == idx)
          fail($sformatf("load rob %0d given load-queue entry %0d, which rob %0d holds",
                         insts[uid].rob_id, idx, insts[rob[i]].rob_id));
      insts[uid].lq_idx = idx;
    end else if (insts[uid].p.kind == OP_STORE) begin
      int idx;
      idx = int'(alloc_sq_idx[slot*5+:5]);
      foreach (rob[i])
        if (rob[i] != uid && insts[rob[i]].p.kind == OP_STORE && insts[rob[i]].sq_idx == idx)
          fail($sformatf("store rob %0d given store-queue entry %0d, which rob %0d holds",
                         insts[uid].rob_id, idx, insts[rob[i]].rob_id));
      foreach (committed_stores[i])
        if (committed_stores[i].sq_idx == idx)
          fail($sformatf("store rob %0d given store-queue entry %0d, which a committed store holds",
                         insts[uid].rob_id, idx));
      insts[uid].sq_idx = idx;
    end
  endfunction

  function automatic void check_value(int uid);
    if (!insts[uid].p.has_value || insts[uid].wb_missing) return;
    value_checks++;
    if (insts[uid].wb_value != insts[uid].p.value)
      fail($sformatf("committed load (trace line %0d) at %h size %0d: %h, trace %h", insts[uid].p.trace,
                     insts[uid].p.addr, size_bytes(insts[uid].p.size), insts[uid].wb_value, insts[uid].p.value));
  endfunction

  // sample phase, late in the cycle
  function automatic void sample();
    bit killed_here;
    int uid;

    // allocation indices
    for (int s = 0; s < alloc_count; s++)
      if (!insts[alloc_uids[s]].killed) check_index(alloc_uids[s], s);
    alloc_count = 0;

    // load completion
    if (ld_cmp_valid === 1'b1) begin
      progress = 1;
      uid = lookup(ld_cmp_rob_id, killed_here);
      if (uid < 0) fail($sformatf("load completion of rob %0d, which is not in flight", ld_cmp_rob_id));
      else if (insts[uid].p.kind != OP_LOAD)
        fail($sformatf("load completion of rob %0d, a %s", ld_cmp_rob_id, kind_name(insts[uid].p.kind)));
      else begin
        bit [3:0] cause;
        cause = expected_cause(0, insts[uid].p.addr, insts[uid].p.size);
        if (!killed_here) begin
          if (insts[uid].completed) fail($sformatf("second load completion of rob %0d", ld_cmp_rob_id));
          if (!insts[uid].taken || cycle < insts[uid].a_cycle + 2)
            fail($sformatf("load completion of rob %0d before its W cycle", ld_cmp_rob_id));
          if (ld_cmp_cause !== cause)
            fail($sformatf("load rob %0d at %h size %0d completes with cause %0d, expected %0d", ld_cmp_rob_id,
                           insts[uid].p.addr, size_bytes(insts[uid].p.size), ld_cmp_cause, cause));
          if (ld_cmp_addr !== insts[uid].p.addr)
            fail($sformatf("load rob %0d completes with address %h, expected %h", ld_cmp_rob_id, ld_cmp_addr,
                           insts[uid].p.addr));
          insts[uid].completed = 1;
          insts[uid].cmp_cycle = cycle;
          insts[uid].cause = cause;
        end
        if (cause == CAUSE_NONE && insts[uid].tag != 0)
          wb_expect.push_back('{tag: insts[uid].tag, uid: uid, due: cycle + 1, a_cycle: insts[uid].a_cycle});
      end
    end

    // store completion
    if (st_cmp_valid === 1'b1) begin
      progress = 1;
      uid = lookup(st_cmp_rob_id, killed_here);
      if (uid < 0) fail($sformatf("store completion of rob %0d, which is not in flight", st_cmp_rob_id));
      else if (insts[uid].p.kind != OP_STORE)
        fail($sformatf("store completion of rob %0d, a %s", st_cmp_rob_id, kind_name(insts[uid].p.kind)));
      else if (!killed_here) begin
        bit [3:0] cause;
        cause = expected_cause(1, insts[uid].p.addr, insts[uid].p.size);
        if (insts[uid].completed) fail($sformatf("second store completion of rob %0d", st_cmp_rob_id));
        if (!insts[uid].taken || cycle != insts[uid].a_cycle + 2)
          fail($sformatf("store completion of rob %0d in cycle %0d, its A cycle was %0d", st_cmp_rob_id, cycle,
                         insts[uid].a_cycle));
        if (st_cmp_cause !== cause)
          fail($sformatf("store rob %0d at %h size %0d completes with cause %0d, expected %0d", st_cmp_rob_id,
                         insts[uid].p.addr, size_bytes(insts[uid].p.size), st_cmp_cause, cause));
        if (st_cmp_addr !== insts[uid].p.addr)
          fail($sformatf("store rob %0d completes with address %h, expected %h", st_cmp_rob_id, st_cmp_addr,
                         insts[uid].p.addr));
        insts[uid].completed = 1;
        insts[uid].cmp_cycle = cycle;
        insts[uid].cause = cause;
      end
    end

    // a store taken in its A cycle two cycles ago must have completed by now
    foreach (rob[i]) begin
      int s;
      s = rob[i];
      if (insts[s].p.kind == OP_STORE && insts[s].taken && !insts[s].completed && insts[s].a_cycle + 2 == cycle)
        fail($sformatf("store rob %0d taken in cycle %0d has no completion in cycle %0d", insts[s].rob_id,
                       insts[s].a_cycle, cycle));
    end

    // fence completion
    if (fn_cmp_valid === 1'b1) begin
      progress = 1;
      uid = lookup(fn_cmp_rob_id, killed_here);
      if (uid < 0) fail($sformatf("fence completion of rob %0d, which is not in flight", fn_cmp_rob_id));
      else if (insts[uid].p.kind != OP_FENCE)
        fail($sformatf("fence completion of rob %0d, a %s", fn_cmp_rob_id, kind_name(insts[uid].p.kind)));
      else if (!killed_here) begin
        if (insts[uid].completed) fail($sformatf("second fence completion of rob %0d", fn_cmp_rob_id));
        if (fn_cmp_cause !== CAUSE_NONE) fail($sformatf("fence rob %0d completes with cause %0d", fn_cmp_rob_id, fn_cmp_cause));
        if (cycle <= insts[uid].alloc_cycle) fail($sformatf("fence rob %0d completes in its allocation cycle", fn_cmp_rob_id));
        insts[uid].completed = 1;
        insts[uid].cmp_cycle = cycle;
      end
    end

    // violation report
    if (viol_valid === 1'b1) begin
      uid = lookup(viol_rob_id, killed_here);
      if (uid < 0) fail($sformatf("violation report of rob %0d, which is not in flight", viol_rob_id));
      else if (insts[uid].p.kind != OP_LOAD)
        fail($sformatf("violation report of rob %0d, a %s", viol_rob_id, kind_name(insts[uid].p.kind)));
      else if (!killed_here) begin
        insts[uid].refetch = 1;
        violations++;
      end
    end

    // writeback, due in the cycle after the completion
    if (wb_valid === 1'b1) begin
      int found;
      found = -1;
      foreach (wb_expect[i]) if (found < 0 && wb_expect[i].tag == wb_tag && wb_expect[i].due == cycle) found = i;
      if (found < 0 && !killed_load_tag(wb_tag))
        fail($sformatf("writeback of tag %0d with no load completion in the cycle before", wb_tag));
      else if (found >= 0) begin
        uid = wb_expect[found].uid;
        if (cycle - wb_expect[found].a_cycle >= 3) begin
          int latency;
          latency = cycle - wb_expect[found].a_cycle;
          if (latency < hit_lat_min) hit_lat_min = latency;
          if (latency > hit_lat_max) hit_lat_max = latency;
          hit_lat_count++;
        end
        if (insts.exists(uid)) begin
          insts[uid].wb_seen = 1;
          insts[uid].wb_value = wb_data;
          if (insts[uid].committed) check_value(uid);
        end
        wb_expect.delete(found);
      end
    end
    // A missing writeback is reported once, and the load may then commit so
    // that the run goes on.
    foreach (wb_expect[i])
      if (wb_expect[i].due < cycle) begin
        fail($sformatf("no writeback of tag %0d in cycle %0d", wb_expect[i].tag, wb_expect[i].due));
        if (insts.exists(wb_expect[i].uid)) begin
          insts[wb_expect[i].uid].wb_seen = 1;
          insts[wb_expect[i].uid].wb_missing = 1;
        end
      end
    for (int i = wb_expect.size() - 1; i >= 0; i--) if (wb_expect[i].due < cycle) wb_expect.delete(i);

    if (cancel_valid === 1'b1) cancels++;
    if (wake_valid === 1'b1) wakes++;

    slot_m2 = slot_m1;
    slot_m1 = ld_slot_free === 1'b1;
  endfunction

  // a store write is offered exactly while a store committed in an earlier cycle waits
  function automatic void check_store_offer(logic offered);
    bit expected;
    expected = committed_stores.size() != 0 && committed_stores[0].commit_cycle < cycle;
    if (offered !== expected)
      fail($sformatf("store write valid %b, expected %b with %0d committed stores waiting", offered, expected,
                     committed_stores.size()));
  endfunction

  // the cache took a store write
  function automatic void store_written(bit [36:0] addr, bit [7:0] mask, longint unsigned data);
    progress = 1;
    stores_written++;
    if (committed_stores.size() == 0) begin
      fail($sformatf("store write to %h mask %b with no committed store waiting", addr, mask));
      return;
    end
    if (addr != committed_stores[0].addr || mask != committed_stores[0].mask ||
        (data & lane_bits(mask)) != (committed_stores[0].data & lane_bits(mask)))
      fail($sformatf("store write %h mask %b data %h, oldest committed store is %h mask %b data %h", addr, mask,
                     data, committed_stores[0].addr, committed_stores[0].mask, committed_stores[0].data));
    void'(committed_stores.pop_front());
  endfunction

  function automatic longint unsigned lane_bits(bit [7:0] mask);
    longint unsigned bits;
    bits = 0;
    for (int b = 0; b < 8; b++) if (mask[b]) bits[8*b+:8] = 8'hff;
    return bits;
  endfunction

  function automatic void show_head();
    $display("core: cycle %0d, %0d ops in flight, %0d committed stores waiting, fetch %0d of %0d, wrong path %0d",
             cycle, rob.size(), committed_stores.size(), fetch_prog, prog.size(), wrong_mode);
    for (int i = 0; i < 6 && i < rob.size(); i++) begin
      int uid;
      uid = rob[i];
      $display("core:   rob %0d %s addr %h size %0d tag %0d lq %0d sq %0d mask %h taken %0d (A %0d) completed %0d resolved %0d refetch %0d",
               insts[uid].rob_id, kind_name(insts[uid].p.kind), insts[uid].p.addr, size_bytes(insts[uid].p.size),
               insts[uid].tag, insts[uid].lq_idx, insts[uid].sq_idx, insts[uid].mask, insts[uid].taken,
               insts[uid].a_cycle, insts[uid].completed, insts[uid].resolved, insts[uid].refetch);
    end
  endfunction

endmodule
