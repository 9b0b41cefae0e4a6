// Backend model: path oracle check, out-of-order redirects, in-order commit and flushes
module rq_fe_tb_backend (
    input bit clk,
    input logic walk_active,
    input logic [3:0] dec_valid,
    output bit dec_ready,
    input logic [127:0] dec_word,
    input logic [4*rq_fe_tb_pkg::PC_W-1:0] dec_pc,
    input logic [4*rq_fe_tb_pkg::ID_W-1:0] dec_ftq_id,
    input logic [3:0] dec_block_end,
    input logic [3:0] dec_pred_taken,
    input logic [4*rq_fe_tb_pkg::PC_W-1:0] dec_pred_target,
    input logic [3:0] dec_fault,
    input logic ev_array_write,
    output bit redirect_valid,
    output bit [rq_fe_tb_pkg::ID_W-1:0] redirect_ftq_id,
    output bit [1:0] redirect_slot,
    output bit redirect_taken,
    output bit [63:0] redirect_pc,
    output bit flush_valid,
    output bit [rq_fe_tb_pkg::ID_W-1:0] flush_ftq_id,
    output bit [1:0] flush_slot,
    output bit [63:0] flush_pc,
    output bit [2:0] commit_blocks
);
  import rq_fe_tb_pkg::*;

  typedef struct {
    longint unsigned seq;
    longint unsigned pc;
    bit [31:0] word;
    bit [ID_W-1:0] id;
    bit block_end;
    bit pred_taken;
    longint unsigned pred_target;
    longint unsigned pred_next;
    bit fault;
    bit first;
    bit correct;
    int idx;
    bit mispredict;
    bit resolved;
    int resolve_cycle;
    int commit_cycle;
  } entry_t;

  // knobs
  int ready_pct = 100;
  int commit_max = 8;
  int commit_delay_min = 2;
  int commit_delay_max = 2;
  int resolve_min = 1;
  int resolve_max = 1;
  int flush_permille;
  int wrong_redirect_pct;
  int meet_pct;
  int far_pct;
  bit check_latency;

  int cycle;
  entry_t rob[$];
  longint unsigned next_seq;
  int errors;
  bit broken;

  // oracle position and path state
  int exp_idx;
  bit wrong;
  longint unsigned pending_seq;

  // stream continuity over every delivered instruction
  bit have_next;
  longint unsigned next_pc;
  bit have_id;
  bit [ID_W-1:0] exp_id;
  bit after_end;
  bit stopped;
  int fix_cycle = -10;

  // latency of the new path after a redirect or flush sent in fix_sent
  bit latency_open;
  int fix_sent;
  longint unsigned fix_target;
  bit fix_is_redirect;
  bit write_in_apply;
  int latency_checked;
  int latency_plus_one;
  int latency_max;

  // counts
  longint delivered;
  int delivered_now;
  longint committed;
  longint redirects;
  longint wrong_redirects;
  longint flushes;
  longint meets;
  longint mispredicts;
  longint cond_branches;
  longint cond_wrong;
  longint cond_wrong_delayed;
  longint returns_checked;
  longint returns_wrong;
  longint faults_seen;
  longint traps;

  // wrong paths that return through two or more levels and then call
  int wrong_pops;
  bit wrong_counted;
  longint wrong_pop2_push;
  int seen_return[string];

  // watched branches: executions, and correct directions inside the window
  int watch_warm[longint unsigned];
  int watch_window[longint unsigned];
  int watch_exec[longint unsigned];
  int watch_total[longint unsigned];
  int watch_right[longint unsigned];

  rq_fe_pred_pkg::rq_fe_pred_model pred = new();

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic void clear();
    dec_ready = 0;
    redirect_valid = 0;
    redirect_ftq_id = '0;
    redirect_slot = '0;
    redirect_taken = 0;
    redirect_pc = '0;
    flush_valid = 0;
    flush_ftq_id = '0;
    flush_slot = '0;
    flush_pc = '0;
    commit_blocks = '0;
  endfunction

  // Starts the path from its first instruction, as after reset.
  function automatic void start();
    rob.delete();
    exp_idx = 0;
    wrong = 0;
    have_next = path_pc.size() > 0;
    next_pc = path_pc.size() > 0 ? path_pc[0] & PC_MASK : 0;
    have_id = 1;
    exp_id = '0;
    after_end = 1;
    stopped = 0;
    latency_open = 0;
  endfunction

  function automatic bit done();
    if (broken) return 1;
    if (exp_idx < path_len || wrong) return 0;
    foreach (rob[i]) if (rob[i].correct) return 0;
    return 1;
  endfunction

  function automatic bit is_mispredicted_next(longint unsigned pred, longint unsigned actual);
    return (pred & PC_MASK) != actual;
  endfunction

  // Everything delivered after a correct-path mispredict is wrong path
  // until its redirect, which goes out after a random delay. Wrong-path
  // branches may be redirected before it, so an older redirect can follow a
  // younger one, never the reverse.
  function automatic void drive();
    bit flushable;
    bit flushing;
    int head;
    clear();
    if (walk_active !== 1'b0) return;

    dec_ready = $urandom_range(99) < ready_pct;
    commit();

    // flush at the commit head, always for a fault
    flushable = rob.size() > 0 && rob[0].correct && (!rob[0].mispredict || rob[0].resolved) &&
                cycle >= rob[0].commit_cycle;
    flushing = flushable && (rob[0].fault || (flush_permille > 0 && $urandom_range(999) < flush_permille));
    head = pick_redirect(0);

    // A redirect of a younger instruction beside a flush is dropped. Some
    // flushes are sent just because a redirect is due.
    if (flushable && head > 0 && meet_pct > 0 && $urandom_range(299) < meet_pct) flushing = 1;
    if (flushing) begin
      if (head <= 0 && meet_pct > 0 && $urandom_range(99) < meet_pct) head = pick_redirect(1);
      if (head > 0) begin
        send_redirect(head, 0);
        meets++;
      end
      send_flush();
      return;
    end

    if (head >= 0) send_redirect(head, 1);
  endfunction

  // Commits from the head at a random rate, at most four block ends.
  function automatic void commit();
    int budget = $urandom_range(commit_max, 0);
    int blocks = 0;
    entry_t head;
    while (rob.size() > 0 && budget > 0) begin
      head = rob[0];
      if (!head.correct || head.fault) break;
      if (head.mispredict && !head.resolved) break;
      if (cycle < head.commit_cycle) break;
      if (head.block_end && blocks == 4) break;
      if (head.block_end) blocks++;
      retire(head);
      void'(rob.pop_front());
      budget--;
    end
    commit_blocks = 3'(blocks);
  endfunction

  function automatic void retire(entry_t e);
    longint unsigned actual;
    int kind;
    bit taken;
    bit pred_dir;
    string key;
    committed++;
    actual = path_has_next(e.idx) ? path_pc[e.idx+1] : e.pc + 4;
    pred.commit(path_pc[e.idx], path_word[e.idx], actual);
    kind = br_type(e.word);
    taken = actual != path_pc[e.idx] + 4;
    pred_dir = e.pred_taken;
    if (kind == BR_COND) begin
      cond_branches++;
      if (pred_dir != taken) cond_wrong++;
`ifndef RQ_GATE_LEVEL
      if (tb_fe.u_dut.u_pred_chk.predicted_taken(e.id, e.pc[3:2]) != taken) cond_wrong_delayed++;
`endif
      if (watch_warm.exists(path_pc[e.idx])) begin
        longint unsigned at = path_pc[e.idx];
        int count = watch_exec[at];
        watch_exec[at] = count + 1;
        if (count >= watch_warm[at] && count < watch_warm[at] + watch_window[at]) begin
          watch_total[at]++;
          if (pred_dir == taken) watch_right[at]++;
        end
      end
    end
    if (kind == BR_RET || kind == BR_RETCALL) begin
      key = $sformatf("%h:%h", path_pc[e.idx], actual);
      if (seen_return.exists(key) && path_depth[e.idx] <= RAS_ENTRIES) begin
        returns_checked++;
        if (is_mispredicted_next(e.pred_next, actual)) begin
          returns_wrong++;
          if (returns_wrong <= 10)
            $display("return at %h, depth %0d, to %h predicted %h (instruction %0d)", path_pc[e.idx],
                     path_depth[e.idx], actual, e.pred_next, e.idx);
        end
      end
      seen_return[key] = 1;
    end
  endfunction

  // A correct-path mispredict whose delay has passed, or, at the wrong-path
  // rate, a wrong-path branch younger than it. With younger_only only a
  // redirect younger than the commit head qualifies. Gives the ROB index or -1.
  function automatic int pick_redirect(bit younger_only);
    int pending = -1;
    int options[$];
    foreach (rob[i]) if (rob[i].seq == pending_seq && wrong && rob[i].mispredict && !rob[i].resolved) pending = i;
    if (pending < 0) return -1;
    if (younger_only) begin
      // beside a flush any younger mispredict will do, due or not
      for (int i = pending + 1; i < rob.size(); i++) if (!rob[i].fault && redirectable(rob[i].word)) options.push_back(i);
      if (pending > 0) options.push_back(pending);
      if (options.size() == 0) return -1;
      return options[$urandom_range(options.size()-1)];
    end
    if (wrong_redirect_pct > 0 && $urandom_range(99) < wrong_redirect_pct) begin
      for (int i = pending + 1; i < rob.size(); i++)
        if (!rob[i].fault && redirectable(rob[i].word) && cycle >= rob[i].resolve_cycle) options.push_back(i);
      if (options.size() > 0) return options[$urandom_range(options.size()-1)];
    end
    if (cycle >= rob[pending].resolve_cycle) return pending;
    return -1;
  endfunction

  // a JAL is never mispredicted once delivered
  function automatic bit redirectable(bit [31:0] word);
    int kind = br_type(word);
    return kind != BR_NONE && kind != BR_JUMP && kind != BR_CALL;
  endfunction

  // A wrong-path branch goes the other way; an indirect jump goes to some
  // instruction of the program, or rarely out of range.
  function automatic longint unsigned wrong_target(entry_t e);
    longint unsigned fall = (e.pc + 4) & PC_MASK;
    longint unsigned taken_target;
    case (br_type(e.word))
      BR_COND: begin
        taken_target = (e.pc + imm_b(e.word)) & PC_MASK;
        return e.pred_next == taken_target ? fall : taken_target;
      end
      default: begin
        if (far_pct > 0 && $urandom_range(99) < far_pct) return 64'h1 << (PC_W + $urandom_range(3));
        taken_target = path_pc[$urandom_range(path_pc.size()-1)];
        return taken_target == e.pred_next ? fall : taken_target;
      end
    endcase
  endfunction

  function automatic void send_redirect(int index, bit apply);
    entry_t e = rob[index];
    longint unsigned target;
    if (e.correct) target = path_pc[e.idx+1];
    else target = wrong_target(e);
    redirect_valid = 1;
    redirect_ftq_id = e.id;
    redirect_slot = e.pc[3:2];
    redirect_pc = target;
    redirect_taken = br_type(e.word) != BR_COND || target != e.pc + 4;
    if (!apply) return;

    redirects++;
    if (!e.correct) wrong_redirects++;
    while (rob.size() > index + 1) void'(rob.pop_back());
    rob[index].block_end = 1;
    rob[index].resolved = 1;
    if (e.correct) wrong = 0;
    new_path(target, e.id + 1'b1, 1);
  endfunction

  // An out-of-range fault traps to the oracle's next PC, any other
  // instruction is fetched again.
  function automatic void send_flush();
    entry_t e = rob[0];
    bit trap = e.fault && out_of_range(path_pc[e.idx]);
    longint unsigned target = trap ? path_pc[e.idx+1] : path_pc[e.idx];
    flush_valid = 1;
    flush_ftq_id = e.id;
    flush_slot = e.pc[3:2];
    flush_pc = target;
    flushes++;
    if (trap) traps++;
    rob.delete();
    exp_idx = trap ? e.idx + 1 : e.idx;
    wrong = 0;
    new_path(target, e.first ? e.id : e.id + 1'b1, 0);
  endfunction

  function automatic void new_path(longint unsigned target, bit [ID_W-1:0] id, bit is_redirect);
    have_next = 1;
    next_pc = target & PC_MASK;
    exp_id = id;
    have_id = 1;
    after_end = 1;
    stopped = 0;
    fix_cycle = cycle;
    latency_open = 1;
    fix_sent = cycle;
    fix_target = target & PC_MASK;
    fix_is_redirect = is_redirect;
    write_in_apply = 0;
  endfunction

  // outputs of the cycle
  function automatic void sample();
    int count;
    delivered_now = 0;
    if (walk_active !== 1'b0) return;
    if (cycle == fix_cycle + 1 && dec_valid !== 4'b0000)
      fail($sformatf("decode valid %b in the apply cycle of a redirect or flush", dec_valid));
    // Events are registered, so a training write in the apply cycle C+1
    // shows as the array-write event in C+2.
    if (latency_open && cycle == fix_sent + 2 && ev_array_write === 1'b1) write_in_apply = 1;
    if (latency_open && cycle > fix_sent && dec_valid[0] === 1'b1) measure_latency();
    if (dec_ready !== 1'b1 || cycle == fix_cycle) return;
    count = 0;
    for (int k = 0; k < 4; k++) if (dec_valid[k] === 1'b1) count++;
    for (int k = 0; k < count; k++) take(k);
    delivered_now = count;
    delivered += count;
  endfunction

  function automatic void measure_latency();
    int latency = cycle - fix_sent;
    int allowed = write_in_apply ? 5 : 4;
    latency_open = 0;
    if (!check_latency || !fix_is_redirect) return;
    latency_checked++;
    if (write_in_apply) latency_plus_one++;
    if (latency > latency_max) latency_max = latency;
    if (latency != allowed)
      fail($sformatf("redirect sent in cycle %0d to %h: first new-path instruction at decode after %0d cycles, expected %0d%s",
                     fix_sent, fix_target, latency, allowed, write_in_apply ? " (training write in the apply cycle)" : ""));
  endfunction

  function automatic void take(int k);
    entry_t e;
    int kind;
    e.seq = next_seq++;
    e.pc = longint'(dec_pc[k*PC_W+:PC_W]);
    e.word = dec_word[k*32+:32];
    e.id = dec_ftq_id[k*ID_W+:ID_W];
    e.block_end = dec_block_end[k];
    e.pred_taken = dec_pred_taken[k];
    e.pred_target = longint'(dec_pred_target[k*PC_W+:PC_W]);
    e.fault = dec_fault[k];
    e.pred_next = e.block_end && e.pred_taken ? e.pred_target : (e.pc + 4) & PC_MASK;
    e.first = after_end;
    e.commit_cycle = cycle + $urandom_range(commit_delay_max, commit_delay_min);
    e.resolve_cycle = cycle + $urandom_range(resolve_max, resolve_min);

    // continuity of the stream and of the block ids
    if (stopped) fail($sformatf("instruction at %h delivered after a fault, before any redirect or flush", e.pc));
    else if (have_next && e.pc != next_pc)
      fail($sformatf("instruction at %h follows a prediction of %h", e.pc, next_pc));
    if (have_id && e.id != exp_id) fail($sformatf("instruction at %h in block %0d, expected block %0d", e.pc, e.id, exp_id));
    next_pc = e.pred_next;
    have_next = 1;
    exp_id = e.block_end ? e.id + 1'b1 : e.id;
    after_end = e.block_end;
    stopped = e.fault;

    // predecode rules, on every path
    kind = e.fault ? BR_NONE : br_type(e.word);
    if (e.block_end && e.pred_taken && kind == BR_NONE)
      fail($sformatf("instruction at %h (%h) predicted taken but not a branch or jump", e.pc, e.word));
    if ((kind == BR_JUMP || kind == BR_CALL) &&
        (!e.block_end || !e.pred_taken || e.pred_target != ((e.pc + imm_j(e.word)) & PC_MASK)))
      fail($sformatf("JAL at %h delivered with block end %0d, taken %0d, target %h", e.pc, e.block_end, e.pred_taken,
                     e.pred_target));
    if (kind == BR_COND && e.block_end && e.pred_taken && e.pred_target != ((e.pc + imm_b(e.word)) & PC_MASK))
      fail($sformatf("branch at %h predicted taken to %h, not its target", e.pc, e.pred_target));
    if ((kind == BR_RET || kind == BR_RETCALL) && !(e.block_end && e.pred_taken))
      fail($sformatf("return at %h delivered not predicted taken", e.pc));

    if (wrong) begin
      if (kind == BR_RET || kind == BR_RETCALL) wrong_pops++;
      if ((kind == BR_CALL || kind == BR_ICALL || kind == BR_RETCALL) && wrong_pops >= 2 && !wrong_counted) begin
        wrong_pop2_push++;
        wrong_counted = 1;
      end
    end

    // the oracle
    e.correct = 0;
    if (!wrong && !broken && exp_idx < path_len) begin
      e.correct = 1;
      e.idx = exp_idx;
      check_against_oracle(e);
      exp_idx++;
      if (!e.fault && path_has_next(e.idx) && is_mispredicted_next(e.pred_next, path_pc[e.idx+1])) begin
        e.mispredict = 1;
        mispredicts++;
        wrong = 1;
        pending_seq = e.seq;
        wrong_pops = 0;
        wrong_counted = 0;
      end
    end
    rob.push_back(e);
  endfunction

  function automatic void check_against_oracle(entry_t e);
    longint unsigned want_pc = path_pc[e.idx] & PC_MASK;
    if (e.pc != want_pc) begin
      fail($sformatf("correct-path instruction %0d: PC %h delivered, expected %h", e.idx, e.pc, want_pc));
      broken = 1;
      return;
    end
    if (out_of_range(path_pc[e.idx])) begin
      if (!e.fault) begin
        fail($sformatf("instruction at out-of-range PC %h delivered without a fault", path_pc[e.idx]));
        broken = 1;
      end
      return;
    end
    if (e.fault) begin
      longint unsigned chunk = e.pc >> 4;
      faults_seen++;
      if (e.word != 0) fail($sformatf("fault at %h with word %h", e.pc, e.word));
      if (error_chunk.exists(chunk)) error_chunk.delete(chunk);
      else fail($sformatf("fault at %h on the correct path without an error answer", e.pc));
      return;
    end
    if (e.word != path_word[e.idx]) begin
      fail($sformatf("correct-path instruction %0d at %h: word %h delivered, expected %h", e.idx, e.pc, e.word,
                     path_word[e.idx]));
      broken = 1;
    end
  endfunction

  function automatic void watch(longint unsigned at, int warm, int window);
    watch_warm[at] = warm;
    watch_window[at] = window;
    watch_exec[at] = 0;
    watch_total[at] = 0;
    watch_right[at] = 0;
  endfunction

  function automatic void show_head();
    $display("backend: %0d of %0d path instructions delivered, %0d committed, %0d in flight, wrong path %0d", exp_idx,
             path_len, committed, rob.size(), wrong);
    for (int i = 0; i < rob.size() && i < 6; i++)
      $display("  rob %0d: pc %h id %0d end %0d taken %0d next %h correct %0d mispredict %0d resolved %0d fault %0d",
               i, rob[i].pc, rob[i].id, rob[i].block_end, rob[i].pred_taken, rob[i].pred_next, rob[i].correct,
               rob[i].mispredict, rob[i].resolved, rob[i].fault);
  endfunction

endmodule
