// Test-plan cover points of the load-store unit, from its ports and the reference model
//
// Nothing here reads the design's insides, so the points also run on a
// netlist. Which op is in which stage comes from the reference model, which
// places every pass from the cycle in which the testbench drove it (A) and
// the slot rule. The helpers are worked out at the falling edge, when the
// inputs and outputs of the cycle are settled and the model still holds the
// state from the start of the cycle. Points about an op in A are taken one
// cycle late, when the model has placed that op in M.
module rq_lsu_cover_points (
    input bit clk,
    input bit rst_n,
    input bit [3:0] rq_lsu_alloc_valid,
    input wire rq_lsu_alloc_ready,
    input bit [63:0] rq_lsu_alloc_mask,
    input bit rq_lsu_ld_valid,
    input bit rq_lsu_ld_kill,
    input bit [15:0] rq_lsu_ld_mask,
    input bit rq_lsu_st_valid,
    input bit rq_lsu_st_kill,
    input bit [15:0] rq_lsu_st_mask,
    input bit [2:0] rq_lsu_cmt_loads,
    input bit [2:0] rq_lsu_cmt_stores,
    input bit rq_lsu_br_valid,
    input bit rq_lsu_br_mispredict,
    input bit [3:0] rq_lsu_br_tag,
    input bit rq_lsu_flush,
    input wire rq_lsu_ld_cmp_valid,
    input wire rq_lsu_st_cmp_valid,
    input wire rq_lsu_fn_cmp_valid,
    input wire rq_lsu_viol_valid,
    input wire rq_lsu_evt_retry,
    input bit rq_lsu_dc_hit,
    input bit rq_lsu_dc_miss,
    input bit rq_lsu_dc_nack,
    input bit rq_lsu_dc_refill_valid,
    input bit [33:0] rq_lsu_dc_refill_line,
    input bit rq_lsu_dc_inv_valid,
    input bit [33:0] rq_lsu_dc_inv_line,
    input wire rq_lsu_dc_st_valid,
    input bit rq_lsu_dc_st_ready,
    input wire [36:0] rq_lsu_dc_st_addr,
    input wire [7:0] rq_lsu_dc_st_mask,
    input bit rq_tb_rw_valid,
    input bit [36:0] rq_tb_rw_addr
);
  import rq_lsu_tb_pkg::*;

  // forwarding outcome of a pass, as the reference model records it
  localparam int FWD_NONE = 0;
  localparam int FWD_FULL = 1;
  localparam int FWD_PART = 2;

  typedef enum int {
    // the specification's table of events that meet, row by row
    P_ST_A_LD_M,
    P_ST_LD_BOTH_A,
    P_ST_M_LD_M,
    P_ST_M_LD_W_CANCEL,
    P_INV_LD_M,
    P_INV_LD_W_CANCEL,
    P_INV_LD_A,
    P_REFILL_LD_W_MISS,
    P_TWO_MISS_ONE_REFILL,
    P_REFILL_MANY_WAIT,
    P_REFILL_INV,
    P_TAKE_LD_M,
    P_TAKE_LD_A,
    P_TAKE_INV,
    P_TAKE_FWD_REMOTE,
    P_WAIT_STORE_TAKE,
    P_FENCE_DONE_LD_W,
    P_FENCE_DONE_LD_AM,
    P_TWO_FENCES_CLEAR,
    P_FENCE_LAST_OLDER,
    P_RETRY_NEW_LOAD,
    P_TWO_SEARCHES,
    P_ST_CMP_VIOL,
    P_VIOL_COMMIT,
    P_COMMIT_MISP,
    P_COMMIT_FLUSH,
    P_ALLOC_FREE,
    P_ALLOC_MISP,
    P_ALLOC_RESOLVE,
    P_ALLOC_FLUSH,
    P_MISP_OP_A,
    P_RESOLVE_OP_A,
    P_KILL_LD_W_DONE,
    P_FLUSH_WB_COMMIT,
    P_FLUSH_PORT_OP,
    P_TAKE_FLUSH,
    P_FENCE_KILL_DONE,
    P_ANSWER_KILLED,
    // further points of the test plan
    P_ST_A_LD_M_DW,
    P_ST_M_LD_M_OVL,
    P_INV_LD_W,
    P_INV_LD_QUEUE,
    P_FENCE_DONE_ALLOC,
    P_MISP_LD_A,
    P_MISP_LD_M,
    P_MISP_LD_W,
    P_MISP_LD_WB,
    P_MISP_ST_A,
    P_MISP_ST_M,
    P_FLUSH_LD_A,
    P_FLUSH_LD_M,
    P_FLUSH_LD_W,
    P_FLUSH_LD_WB,
    P_FLUSH_ST_A,
    P_FLUSH_ST_M,
    P_RETRY_HELD_LOAD,
    P_TWO_VIOLATIONS,
    P_FENCE_CLEAR_HELD_M,
    P_FENCE_CLEAR_HELD_W,
    POINTS
  } point_t;

  bit [POINTS-1:0] hit;
  int count[POINTS];

  // inputs and findings of the previous cycle
  bit flush_1;
  bit misp_1;
  bit [3:0] misp_tag_1;
  bit resolve_1;
  bit [3:0] resolve_tag_1;
  bit inv_1;
  bit [33:0] inv_line_1;
  bit take_1;
  bit [36:0] take_dw_1;
  bit [7:0] take_mask_1;
  int take_prog_1;
  int fence_done_1;
  int load_w_1;
  int load_wb;
  int head_fence_1;
  bit head_blocked_1;

  // a load that forwarded from a store in that store's write cycle
  int fwd_load;
  bit [33:0] fwd_line;

  // Reference-model queries

  function automatic bit load_live(int p);
    return p >= 0 && u_ref.loads.exists(p);
  endfunction

  function automatic bit load_clean(int p);
    return load_live(p) && u_ref.loads[p].cause == 0;
  endfunction

  function automatic bit store_live(int p);
    return p >= 0 && u_ref.stores.exists(p);
  endfunction

  function automatic bit fence_live(int p);
    return p >= 0 && u_ref.fences.exists(p);
  endfunction

  function automatic bit [33:0] load_line(int p);
    return u_ref.loads[p].dw[36:3];
  endfunction

  function automatic bit dies(logic [15:0] mask);
    return rq_lsu_flush || (rq_lsu_br_valid && rq_lsu_br_mispredict && mask[rq_lsu_br_tag]);
  endfunction

  function automatic bit same_bytes(int load, int store);
    return u_ref.loads[load].dw == u_ref.stores[store].dw && (u_ref.loads[load].bytes & u_ref.stores[store].bytes) != 0;
  endfunction

  // loads answered miss that still wait for a refill of the line
  function automatic int line_waiters(bit [33:0] line);
    int n;
    n = 0;
    foreach (u_ref.lq[i]) begin
      int p;
      p = u_ref.lq[i];
      if (u_ref.loads[p].waiting && u_ref.loads[p].need_line && !u_ref.loads[p].line_back && load_line(p) == line) n++;
    end
    return n;
  endfunction

  // A completed load keeps searched set until it commits. Two cycles after
  // its W it has left the pipe and only waits in the queue.
  function automatic bit searched_in_queue(bit [33:0] line);
    foreach (u_ref.lq[i]) begin
      int p;
      p = u_ref.lq[i];
      if (u_ref.loads[p].done && u_ref.loads[p].cause == 0 && u_ref.cycle >= u_ref.loads[p].done_cycle + 1 &&
          load_line(p) == line)
        return 1;
    end
    return 0;
  endfunction

  function automatic bit load_commits_now(int p);
    foreach (u_ref.lq[i]) if (i < int'(rq_lsu_cmt_loads) && u_ref.lq[i] == p) return 1;
    return 0;
  endfunction

  function automatic bit has_sr(int f);
    return fence_live(f) && u_ref.fences[f].bits[1];
  endfunction

  // a fence whose own conditions hold in the cycle just ended
  function automatic bit fence_free(int f);
    if (!fence_live(f) || u_ref.fences[f].alloc_cycle >= u_ref.cycle) return 0;
    if (u_ref.fences[f].bits[3] && u_ref.lq.size() != 0 && u_ref.lq[0] < f) return 0;
    if (u_ref.fences[f].bits[2] && u_ref.sq.size() != 0 && u_ref.sq[0] < f) return 0;
    return 1;
  endfunction

  function automatic bit fence_blocked(int f);
    if (!fence_live(f)) return 0;
    return (u_ref.fences[f].bits[3] && u_ref.lq.size() != 0 && u_ref.lq[0] < f) ||
           (u_ref.fences[f].bits[2] && u_ref.sq.size() != 0 && u_ref.sq[0] < f);
  endfunction

  // a load the core could present now, kept back by the reserved slot
  function automatic bit core_load_ready();
    foreach (u_core.rob[i]) begin
      int uid;
      uid = u_core.rob[i];
      if (u_core.insts[uid].p.kind == OP_LOAD && !u_core.insts[uid].taken && !u_core.insts[uid].held &&
          u_core.insts[uid].ready_cycle <= u_core.cycle && u_core.insts[uid].alloc_cycle < u_core.cycle &&
          u_core.insts[uid].lq_idx >= 0)
        return 1;
    end
    return 0;
  endfunction

  // Helpers of one cycle

  always @(negedge clk) begin : sample
    bit [POINTS-1:0] now;
    bit misp;
    bit take;
    bit answer;
    bit alloc_take;
    bit ld_new;
    bit st_new;
    bit [3:0] t;
    int load_m;
    int load_w;
    int store_m;
    int fence_done;
    int head_fence;
    bit m_ok;
    bit w_ok;
    bit s_ok;
    bit w_cancel;
    bit w_miss_wait;
    bit [33:0] w_line;

    now = '0;
    if (rst_n !== 1'b1) begin
      flush_1 = 0;
      misp_1 = 0;
      resolve_1 = 0;
      inv_1 = 0;
      take_1 = 0;
      take_prog_1 = -1;
      fence_done_1 = -1;
      load_w_1 = -1;
      load_wb = -1;
      head_fence_1 = -1;
      head_blocked_1 = 0;
      fwd_load = -1;
      hit = '0;
    end else begin
      misp = rq_lsu_br_valid && rq_lsu_br_mispredict;
      t = rq_lsu_br_tag;
      take = rq_lsu_dc_st_valid && rq_lsu_dc_st_ready;
      answer = rq_lsu_dc_hit || rq_lsu_dc_miss || rq_lsu_dc_nack;
      alloc_take = rq_lsu_alloc_valid[0] && rq_lsu_alloc_ready;
      ld_new = rq_lsu_ld_valid && !rq_lsu_ld_kill && !(flush_1 || (misp_1 && rq_lsu_ld_mask[misp_tag_1]));
      st_new = rq_lsu_st_valid && !rq_lsu_st_kill && !(flush_1 || (misp_1 && rq_lsu_st_mask[misp_tag_1]));

      // passes in M and W, the store in M, the fence that completes now
      load_m = load_live(u_ref.pass_m) ? u_ref.pass_m : -1;
      load_w = load_live(u_ref.pass_w) ? u_ref.pass_w : -1;
      store_m = store_live(u_ref.store_m) ? u_ref.store_m : -1;
      if (!load_live(load_wb)) load_wb = -1;
      m_ok = load_clean(load_m);
      w_ok = load_clean(load_w);
      s_ok = store_m >= 0 && u_ref.stores[store_m].cause == 0;
      w_cancel = w_ok && !rq_lsu_ld_cmp_valid && !dies(u_ref.loads[load_w].mask);
      w_miss_wait = w_cancel && rq_lsu_dc_miss && u_ref.loads[load_w].pass.kind == FWD_NONE;
      w_line = w_ok ? load_line(load_w) : '0;
      fence_done = rq_lsu_fn_cmp_valid && fence_live(u_ref.fence_due) ? u_ref.fence_due : -1;

      // store and load pipes
      now[P_ST_A_LD_M] = s_ok && w_ok && load_w > store_m;
      now[P_ST_A_LD_M_DW] = now[P_ST_A_LD_M] && u_ref.loads[load_w].dw == u_ref.stores[store_m].dw;
      now[P_ST_LD_BOTH_A] = s_ok && m_ok && load_m > store_m;
      now[P_ST_M_LD_M] = s_ok && m_ok && load_m > store_m;
      now[P_ST_M_LD_M_OVL] = s_ok && m_ok && same_bytes(load_m, store_m);
      now[P_ST_M_LD_W_CANCEL] = s_ok && w_cancel && load_w > store_m && same_bytes(load_w, store_m);

      // invalidates
      if (rq_lsu_dc_inv_valid) begin
        now[P_INV_LD_M] = m_ok && load_line(load_m) == rq_lsu_dc_inv_line;
        now[P_INV_LD_W] = w_ok && w_line == rq_lsu_dc_inv_line;
        now[P_INV_LD_W_CANCEL] = w_cancel && w_line == rq_lsu_dc_inv_line;
        now[P_INV_LD_QUEUE] = searched_in_queue(rq_lsu_dc_inv_line);
      end
      now[P_INV_LD_A] = inv_1 && m_ok && load_line(load_m) == inv_line_1;

      // refills
      if (rq_lsu_dc_refill_valid) begin
        int waiting;
        bit w_here;
        waiting = line_waiters(rq_lsu_dc_refill_line);
        w_here = w_miss_wait && w_line == rq_lsu_dc_refill_line;
        now[P_REFILL_LD_W_MISS] = w_here;
        now[P_TWO_MISS_ONE_REFILL] = w_here && waiting >= 1;
        now[P_REFILL_MANY_WAIT] = waiting >= 2;
        now[P_REFILL_INV] = rq_lsu_dc_inv_valid && rq_lsu_dc_inv_line == rq_lsu_dc_refill_line && (waiting >= 1 || w_here);
      end

      // store writes
      if (take) begin
        now[P_TAKE_LD_M] = m_ok && u_ref.loads[load_m].dw == rq_lsu_dc_st_addr &&
                           (u_ref.loads[load_m].bytes & rq_lsu_dc_st_mask) != 0;
        now[P_TAKE_INV] = rq_lsu_dc_inv_valid && rq_lsu_dc_st_addr[36:3] == rq_lsu_dc_inv_line;
        now[P_TAKE_FLUSH] = rq_lsu_flush;
        now[P_WAIT_STORE_TAKE] = w_cancel && u_ref.sq_committed > 0 && u_ref.loads[load_w].pass.kind == FWD_PART &&
                                 u_ref.loads[load_w].pass.store == u_ref.sq[0];
      end
      now[P_TAKE_LD_A] = take_1 && m_ok && u_ref.loads[load_m].dw == take_dw_1 &&
                         (u_ref.loads[load_m].bytes & take_mask_1) != 0;
      if (take_1 && w_ok && u_ref.loads[load_w].pass.store == take_prog_1) begin
        if (u_ref.loads[load_w].pass.kind == FWD_FULL) begin
          fwd_load = load_w;
          fwd_line = w_line;
        end
        if (u_ref.loads[load_w].pass.kind == FWD_PART && w_cancel) now[P_WAIT_STORE_TAKE] = 1;
      end
      if (!load_live(fwd_load)) fwd_load = -1;
      now[P_TAKE_FWD_REMOTE] = fwd_load >= 0 && rq_tb_rw_valid && rq_tb_rw_addr[36:3] == fwd_line;

      // fences
      now[P_FENCE_DONE_LD_W] = has_sr(fence_done) && w_ok && load_w > fence_done;
      now[P_FENCE_CLEAR_HELD_M] = has_sr(u_ref.fence_due) && w_ok && load_w > u_ref.fence_due;
      now[P_FENCE_CLEAR_HELD_W] = has_sr(u_ref.fence_due) && load_clean(load_w_1) && load_w_1 > u_ref.fence_due;
      now[P_FENCE_DONE_LD_AM] = (has_sr(fence_done) && m_ok && load_m > fence_done) ||
                                (fence_done_1 >= 0 && m_ok && load_m > fence_done_1);
      now[P_TWO_FENCES_CLEAR] = u_ref.fence_due >= 0 && u_ref.fq.size() >= 2 && u_ref.fq[0] == u_ref.fence_due &&
                                fence_free(u_ref.fq[1]);
      now[P_FENCE_LAST_OLDER] = head_blocked_1 && head_fence_1 >= 0 && u_ref.fence_due == head_fence_1;
      now[P_FENCE_KILL_DONE] = fence_live(u_ref.fence_due) && dies(u_ref.fences[u_ref.fence_due].mask);
      now[P_FENCE_DONE_ALLOC] = alloc_take && rq_lsu_fn_cmp_valid;

      // retries and reports
      now[P_RETRY_NEW_LOAD] = rq_lsu_evt_retry && !rq_lsu_ld_valid && rq_lsu_ld_kill;
      now[P_RETRY_HELD_LOAD] = rq_lsu_evt_retry && core_load_ready();
      now[P_TWO_SEARCHES] = u_ref.store_viol_prev >= 0 && u_ref.load_viol_prev >= 0;
      now[P_TWO_VIOLATIONS] = now[P_TWO_SEARCHES] && u_ref.store_viol_prev != u_ref.load_viol_prev;
      now[P_ST_CMP_VIOL] = rq_lsu_st_cmp_valid && rq_lsu_viol_valid;
      now[P_VIOL_COMMIT] = rq_lsu_viol_valid && rq_lsu_cmt_loads != 0;

      // commit, allocation, resolve and flush
      now[P_COMMIT_MISP] = (rq_lsu_cmt_loads != 0 || rq_lsu_cmt_stores != 0) && misp;
      now[P_COMMIT_FLUSH] = (rq_lsu_cmt_loads != 0 || rq_lsu_cmt_stores != 0) && rq_lsu_flush;
      now[P_ALLOC_FREE] = alloc_take && (rq_lsu_cmt_loads != 0 || take || rq_lsu_fn_cmp_valid);
      now[P_ALLOC_MISP] = alloc_take && misp && rq_lsu_alloc_mask[int'(t)];
      for (int s = 0; s < 4; s++)
        if (alloc_take && rq_lsu_alloc_valid[s] && rq_lsu_br_valid && !rq_lsu_br_mispredict && rq_lsu_alloc_mask[s*16+int'(t)])
          now[P_ALLOC_RESOLVE] = 1;
      now[P_ALLOC_FLUSH] = alloc_take && rq_lsu_flush;
      now[P_MISP_OP_A] = (misp && ((ld_new && rq_lsu_ld_mask[t]) || (st_new && rq_lsu_st_mask[t]))) ||
                         (misp_1 && ((rq_lsu_ld_valid && !rq_lsu_ld_kill && rq_lsu_ld_mask[misp_tag_1]) ||
                                     (rq_lsu_st_valid && !rq_lsu_st_kill && rq_lsu_st_mask[misp_tag_1])));
      now[P_RESOLVE_OP_A] = resolve_1 && ((rq_lsu_ld_valid && !rq_lsu_ld_kill && rq_lsu_ld_mask[resolve_tag_1]) ||
                                          (rq_lsu_st_valid && !rq_lsu_st_kill && rq_lsu_st_mask[resolve_tag_1]));
      now[P_KILL_LD_W_DONE] = w_ok && dies(u_ref.loads[load_w].mask) &&
                              !u_ref.held(load_w, u_ref.loads[load_w].pass.m) &&
                              (u_ref.loads[load_w].pass.kind == FWD_FULL ||
                               (u_ref.loads[load_w].pass.kind == FWD_NONE && rq_lsu_dc_hit));
      now[P_FLUSH_WB_COMMIT] = rq_lsu_flush && load_wb >= 0 && load_commits_now(load_wb);
      now[P_FLUSH_PORT_OP] = flush_1 && ((rq_lsu_ld_valid && !rq_lsu_ld_kill) || (rq_lsu_st_valid && !rq_lsu_st_kill));
      now[P_ANSWER_KILLED] = answer && u_ref.pass_w >= 0 &&
                             (!load_live(u_ref.pass_w) || dies(u_ref.loads[u_ref.pass_w].mask));

      // a mispredict or flush that kills an op in each stage
      if (misp) begin
        now[P_MISP_LD_A] = ld_new && rq_lsu_ld_mask[t];
        now[P_MISP_LD_M] = load_m >= 0 && u_ref.loads[load_m].mask[t];
        now[P_MISP_LD_W] = load_w >= 0 && u_ref.loads[load_w].mask[t];
        now[P_MISP_LD_WB] = load_wb >= 0 && u_ref.loads[load_wb].mask[t];
        now[P_MISP_ST_A] = st_new && rq_lsu_st_mask[t];
        now[P_MISP_ST_M] = store_m >= 0 && u_ref.stores[store_m].mask[t];
      end
      if (rq_lsu_flush) begin
        now[P_FLUSH_LD_A] = ld_new || rq_lsu_evt_retry;
        now[P_FLUSH_LD_M] = load_m >= 0;
        now[P_FLUSH_LD_W] = load_w >= 0;
        now[P_FLUSH_LD_WB] = load_wb >= 0 && !load_commits_now(load_wb);
        now[P_FLUSH_ST_A] = st_new;
        now[P_FLUSH_ST_M] = store_m >= 0;
      end

      // the head fence that may clear at the end of this cycle
      head_fence = -1;
      if (u_ref.fq.size() != 0) head_fence = u_ref.fq[0];
      if (fence_done >= 0 && head_fence == fence_done) head_fence = u_ref.fq.size() > 1 ? u_ref.fq[1] : -1;

      // for the next cycle
      flush_1 = rq_lsu_flush;
      misp_1 = misp;
      misp_tag_1 = t;
      resolve_1 = rq_lsu_br_valid && !rq_lsu_br_mispredict;
      resolve_tag_1 = t;
      inv_1 = rq_lsu_dc_inv_valid;
      inv_line_1 = rq_lsu_dc_inv_line;
      take_1 = take;
      take_dw_1 = rq_lsu_dc_st_addr;
      take_mask_1 = rq_lsu_dc_st_mask;
      take_prog_1 = take && u_ref.sq_committed > 0 ? u_ref.sq[0] : -1;
      fence_done_1 = has_sr(fence_done) ? fence_done : -1;
      load_w_1 = load_w;
      load_wb = w_ok && rq_lsu_ld_cmp_valid ? load_w : -1;
      head_fence_1 = head_fence;
      head_blocked_1 = fence_blocked(head_fence);
      hit = now;
    end
  end

  // Cover points and their counts

  default clocking cb @(posedge clk);
  endclocking

  always @(posedge clk)
    if (rst_n === 1'b1)
      for (int i = 0; i < POINTS; i++) if (hit[i]) count[i]++;

  function automatic string point_name(int i);
    string name;
    point_t point;
    point = point_t'(i);
    name = point.name();
    name = name.tolower();
    return {"cover_", name.substr(2, name.len() - 1)};
  endfunction

  function automatic int hits_of(string name);
    for (int i = 0; i < POINTS; i++) if (point_name(i) == name) return count[i];
    $error("no cover point named %s", name);
    return 0;
  endfunction

  final
    for (int i = 0; i < POINTS; i++) $display("COVER %s %0d", point_name(i), count[i]);

  cover_st_a_ld_m : cover property (disable iff (!rst_n) hit[P_ST_A_LD_M]);
  cover_st_ld_both_a : cover property (disable iff (!rst_n) hit[P_ST_LD_BOTH_A]);
  cover_st_m_ld_m : cover property (disable iff (!rst_n) hit[P_ST_M_LD_M]);
  cover_st_m_ld_w_cancel : cover property (disable iff (!rst_n) hit[P_ST_M_LD_W_CANCEL]);
  cover_inv_ld_m : cover property (disable iff (!rst_n) hit[P_INV_LD_M]);
  cover_inv_ld_w_cancel : cover property (disable iff (!rst_n) hit[P_INV_LD_W_CANCEL]);
  cover_inv_ld_a : cover property (disable iff (!rst_n) hit[P_INV_LD_A]);
  cover_refill_ld_w_miss : cover property (disable iff (!rst_n) hit[P_REFILL_LD_W_MISS]);
  cover_two_miss_one_refill : cover property (disable iff (!rst_n) hit[P_TWO_MISS_ONE_REFILL]);
  cover_refill_many_wait : cover property (disable iff (!rst_n) hit[P_REFILL_MANY_WAIT]);
  cover_refill_inv : cover property (disable iff (!rst_n) hit[P_REFILL_INV]);
  cover_take_ld_m : cover property (disable iff (!rst_n) hit[P_TAKE_LD_M]);
  cover_take_ld_a : cover property (disable iff (!rst_n) hit[P_TAKE_LD_A]);
  cover_take_inv : cover property (disable iff (!rst_n) hit[P_TAKE_INV]);
  cover_take_fwd_remote : cover property (disable iff (!rst_n) hit[P_TAKE_FWD_REMOTE]);
  cover_wait_store_take : cover property (disable iff (!rst_n) hit[P_WAIT_STORE_TAKE]);
  cover_fence_done_ld_w : cover property (disable iff (!rst_n) hit[P_FENCE_DONE_LD_W]);
  cover_fence_done_ld_am : cover property (disable iff (!rst_n) hit[P_FENCE_DONE_LD_AM]);
  cover_two_fences_clear : cover property (disable iff (!rst_n) hit[P_TWO_FENCES_CLEAR]);
  cover_fence_last_older : cover property (disable iff (!rst_n) hit[P_FENCE_LAST_OLDER]);
  cover_retry_new_load : cover property (disable iff (!rst_n) hit[P_RETRY_NEW_LOAD]);
  cover_two_searches : cover property (disable iff (!rst_n) hit[P_TWO_SEARCHES]);
  cover_st_cmp_viol : cover property (disable iff (!rst_n) hit[P_ST_CMP_VIOL]);
  cover_viol_commit : cover property (disable iff (!rst_n) hit[P_VIOL_COMMIT]);
  cover_commit_misp : cover property (disable iff (!rst_n) hit[P_COMMIT_MISP]);
  cover_commit_flush : cover property (disable iff (!rst_n) hit[P_COMMIT_FLUSH]);
  cover_alloc_free : cover property (disable iff (!rst_n) hit[P_ALLOC_FREE]);
  cover_alloc_misp : cover property (disable iff (!rst_n) hit[P_ALLOC_MISP]);
  cover_alloc_resolve : cover property (disable iff (!rst_n) hit[P_ALLOC_RESOLVE]);
  cover_alloc_flush : cover property (disable iff (!rst_n) hit[P_ALLOC_FLUSH]);
  cover_misp_op_a : cover property (disable iff (!rst_n) hit[P_MISP_OP_A]);
  cover_resolve_op_a : cover property (disable iff (!rst_n) hit[P_RESOLVE_OP_A]);
  cover_kill_ld_w_done : cover property (disable iff (!rst_n) hit[P_KILL_LD_W_DONE]);
  cover_flush_wb_commit : cover property (disable iff (!rst_n) hit[P_FLUSH_WB_COMMIT]);
  cover_flush_port_op : cover property (disable iff (!rst_n) hit[P_FLUSH_PORT_OP]);
  cover_take_flush : cover property (disable iff (!rst_n) hit[P_TAKE_FLUSH]);
  cover_fence_kill_done : cover property (disable iff (!rst_n) hit[P_FENCE_KILL_DONE]);
  cover_answer_killed : cover property (disable iff (!rst_n) hit[P_ANSWER_KILLED]);
  cover_st_a_ld_m_dw : cover property (disable iff (!rst_n) hit[P_ST_A_LD_M_DW]);
  cover_st_m_ld_m_ovl : cover property (disable iff (!rst_n) hit[P_ST_M_LD_M_OVL]);
  cover_inv_ld_w : cover property (disable iff (!rst_n) hit[P_INV_LD_W]);
  cover_inv_ld_queue : cover property (disable iff (!rst_n) hit[P_INV_LD_QUEUE]);
  cover_fence_done_alloc : cover property (disable iff (!rst_n) hit[P_FENCE_DONE_ALLOC]);
  cover_misp_ld_a : cover property (disable iff (!rst_n) hit[P_MISP_LD_A]);
  cover_misp_ld_m : cover property (disable iff (!rst_n) hit[P_MISP_LD_M]);
  cover_misp_ld_w : cover property (disable iff (!rst_n) hit[P_MISP_LD_W]);
  cover_misp_ld_wb : cover property (disable iff (!rst_n) hit[P_MISP_LD_WB]);
  cover_misp_st_a : cover property (disable iff (!rst_n) hit[P_MISP_ST_A]);
  cover_misp_st_m : cover property (disable iff (!rst_n) hit[P_MISP_ST_M]);
  cover_flush_ld_a : cover property (disable iff (!rst_n) hit[P_FLUSH_LD_A]);
  cover_flush_ld_m : cover property (disable iff (!rst_n) hit[P_FLUSH_LD_M]);
  cover_flush_ld_w : cover property (disable iff (!rst_n) hit[P_FLUSH_LD_W]);
  cover_flush_ld_wb : cover property (disable iff (!rst_n) hit[P_FLUSH_LD_WB]);
  cover_flush_st_a : cover property (disable iff (!rst_n) hit[P_FLUSH_ST_A]);
  cover_flush_st_m : cover property (disable iff (!rst_n) hit[P_FLUSH_ST_M]);
  cover_retry_held_load : cover property (disable iff (!rst_n) hit[P_RETRY_HELD_LOAD]);
  cover_two_violations : cover property (disable iff (!rst_n) hit[P_TWO_VIOLATIONS]);
  cover_fence_clear_held_m : cover property (disable iff (!rst_n) hit[P_FENCE_CLEAR_HELD_M]);
  cover_fence_clear_held_w : cover property (disable iff (!rst_n) hit[P_FENCE_CLEAR_HELD_W]);

endmodule
