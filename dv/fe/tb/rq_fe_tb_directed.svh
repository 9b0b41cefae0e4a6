// Directed corner tests of the fetch front end, included in tb_fe

localparam int DIR_HIT = 0;
localparam int DIR_MISS = 1;
localparam int DIR_NACK = 2;
localparam int DIR_ERROR = 3;
localparam int DIR_NONE = -1;

// what the ports showed in one cycle
typedef struct {
  bit req;
  longint unsigned req_chunk;
  int answer;
  longint unsigned answer_chunk;
  bit taken;
  bit refill;
  longint unsigned refill_line;
  bit redirect;
  bit flush;
  longint unsigned fix_pc;
  bit [ID_W-1:0] fix_id;
  bit [1:0] fix_slot;
  bit [2:0] commit;
  bit write;
  bit stall_ftq;
  bit stall_train;
  bit override;
  bit [4:0] early;
  bit [3:0] dec_valid;
  bit ready;
} dir_cycle_t;

// an early redirect expected from a hit answer in cycle x
typedef struct {
  int x;
  longint unsigned chunk;
  int event_cycle;
  bit met;
  bit checked;
  bit [1:0] seen;
  longint unsigned seen_target;
} dir_early_t;

bit dir_on;
bit dir_no_early;
bit dir_strict_requests;
bit dir_occupancy;
bit dir_ras_check;
dir_cycle_t dir_log[int];
int dir_now;

// answer rules
int dir_wait_miss = -1;
longint unsigned dir_wait_chunk;
bit dir_refill_seen;
int dir_refill_cycle;
int dir_nack_expect = -1;
longint unsigned dir_nack_chunk;
bit dir_stopped;
int dir_stop_since;

// latency of the new path after a fix sent in dir_lat_sent
bit dir_lat_open;
int dir_lat_sent;
longint unsigned dir_lat_target;
bit dir_lat_flush;

// early redirects watched by chunk: allowed causes, corrected slot, new next PC
bit [4:0] dir_ew_mask[longint unsigned];
int dir_ew_slot[longint unsigned];
longint unsigned dir_ew_target[longint unsigned];
bit dir_ew_sure;
dir_early_t dir_ew_open[$];

// reactive cache script: one answer of this kind every dir_bad_every requests
int dir_bad_kind = -1;
int dir_bad_every;
int dir_bad_delay_min;
int dir_bad_delay_max;
int dir_bad_countdown;

// return-stack overflow: which return instances may mispredict
bit dir_ret_safe[int];

// instruction queue occupancy of straight-line code
int dir_occ;
int dir_occ_max;

// counts
int dir_rounds[4];
int dir_rounds_refill_now;
int dir_meets_flush_redirect;
int dir_meets_fix_early;
int dir_meets_fix_override;
int dir_meets_commit_redirect;
int dir_meets_commit_flush;
int dir_fix_busy;
int dir_fix_waiting;
int dir_lat_checked;
int dir_lat_c5;
int dir_lat_flush_checked;
int dir_lat_write_after;
int dir_lat_literal_off;
int dir_early_seen[5];
int dir_early_checked;
int dir_early_missing;
int dir_early_bad_after;
int dir_ret_unsafe_wrong;
int dir_ret_safe_wrong;
int dir_ret_redirects;
int dir_oor_faults;
int dir_flush_first;
int dir_flush_mid;
int dir_wrap_fixes;
int dir_id_wraps;
int dir_train_write_checked;
int dir_stall_train_alone;
bit [ID_W-1:0] dir_last_id;
bit dir_have_last_id;

function automatic void dir_fail(string what);
  fail({"directed: ", what});
endfunction

function automatic longint unsigned dir_pc(int k);
  return longint'(rq_fe_dec_pc[PC_W*k+:PC_W]);
endfunction

function automatic bit dir_fix_sent(int t);
  return dir_log.exists(t) && (dir_log[t].redirect || dir_log[t].flush);
endfunction

function automatic bit dir_fix_between(int first, int last);
  for (int t = first; t <= last; t++) if (dir_fix_sent(t)) return 1;
  return 0;
endfunction

function automatic int dir_answer_at(int t);
  return dir_log.exists(t) ? dir_log[t].answer : DIR_NONE;
endfunction

// every cycle after the walk, once the testbench has sampled
always begin : dir_monitor
  @(negedge clk);
  #2;
  if (dir_on && rst_n && since_reset >= 0 && rq_fe_walk_active === 1'b0) dir_sample();
end

function automatic void dir_sample();
  dir_cycle_t c;
  int t = cycle;
  dir_now = t;
  c.req = rq_fe_ic_req_valid;
  c.req_chunk = longint'(rq_fe_ic_req_addr);
  c.answer = rq_fe_ic_rsp_hit ? DIR_HIT : rq_fe_ic_rsp_miss ? DIR_MISS : rq_fe_ic_rsp_nack ? DIR_NACK :
      rq_fe_ic_rsp_error ? DIR_ERROR : DIR_NONE;
  c.answer_chunk = dir_log.exists(t - 1) ? dir_log[t-1].req_chunk : 0;
  c.refill = rq_fe_ic_refill_valid;
  c.refill_line = longint'(rq_fe_ic_refill_line);
  c.redirect = rq_fe_redirect_valid;
  c.flush = rq_fe_flush_valid;
  c.fix_pc = rq_fe_flush_valid ? rq_fe_flush_pc : rq_fe_redirect_pc;
  c.fix_id = rq_fe_flush_valid ? rq_fe_flush_ftq_id : rq_fe_redirect_ftq_id;
  c.fix_slot = rq_fe_flush_valid ? rq_fe_flush_slot : rq_fe_redirect_slot;
  c.commit = rq_fe_commit_blocks;
  c.write = rq_fe_ev_array_write;
  c.stall_ftq = rq_fe_ev_stall_ftq;
  c.stall_train = rq_fe_ev_stall_train;
  c.override = rq_fe_ev_override;
  c.early = rq_fe_ev_early_redirect;
  c.dec_valid = rq_fe_dec_valid;
  c.ready = rq_fe_dec_ready;
  dir_log[t] = c;
  if (debug)
    $display("DIR %0d events redirect %b flush %b miss %b nack %b error %b early %b write %b stall_train %b stall_ftq %b override %b",
             t, rq_fe_ev_redirect, rq_fe_ev_flush, rq_fe_ev_ic_miss, rq_fe_ev_ic_nack, rq_fe_ev_ic_error,
             rq_fe_ev_early_redirect, rq_fe_ev_array_write, rq_fe_ev_stall_train, rq_fe_ev_stall_ftq, rq_fe_ev_override);
  if (dir_log.exists(t - 200)) dir_log.delete(t - 200);

  dir_check_answers(t);
  dir_check_apply(t);
  dir_check_fix_events(t);
  dir_check_latency(t);
  dir_check_early(t);
  dir_count_meets(t);
  dir_check_ids(t);
  if (dir_occupancy) dir_check_occupancy(t);
  if (dir_ras_check) dir_check_returns(t);
  dir_script_answers(t);
  for (int i = 0; i < 5; i++) if (c.early[i]) dir_early_seen[i]++;
endfunction

// The apply cycle of a backend fix: no request, and the fix drops waits.
function automatic void dir_check_apply(int t);
  dir_cycle_t p;
  if (!dir_log.exists(t - 1)) return;
  p = dir_log[t-1];
  if (!(p.redirect || p.flush)) return;
  if (dir_log[t].req) dir_fail($sformatf("cache request in the apply cycle of a %s", p.flush ? "flush" : "redirect"));
  if (p.redirect && p.flush) dir_meets_flush_redirect++;
  if (dir_log.exists(t - 2) && (dir_log[t-2].req || dir_log[t-1].req) && (dir_log[t-1].dec_valid != 0))
    dir_fix_busy++;
  if (dir_wait_miss >= 0) dir_fix_waiting++;

  // a fix drops a wait for a refill, a due retry and a stop
  dir_wait_miss = -1;
  dir_nack_expect = -1;
  dir_stopped = 0;
  if ((p.fix_pc >> PC_W) != 0) begin
    // out of range: one fault instruction, then nothing until a fix
    dir_stopped = 1;
    dir_stop_since = t;
  end
endfunction

// Events are registered: each shows in the cycle after the one it counts.
// A flush and a redirect sent together give the flush event only.
function automatic void dir_check_fix_events(int t);
  dir_cycle_t p;
  if (!dir_log.exists(t - 2)) return;
  p = dir_log[t-2];
  if (rq_fe_ev_flush !== p.flush)
    dir_fail($sformatf("flush event %b, flush sent two cycles before %0d", rq_fe_ev_flush, p.flush));
  if (rq_fe_ev_redirect !== (p.redirect && !p.flush))
    dir_fail($sformatf("redirect event %b, redirect %0d and flush %0d sent two cycles before", rq_fe_ev_redirect, p.redirect,
                       p.flush));
endfunction

// Answers taken and the rules of miss, nack and error (Fetch section). The
// answer of cycle X is judged in X+1, when its event shows.
function automatic void dir_check_answers(int t);
  dir_cycle_t c = dir_log[t];
  int x = t - 1;
  bit applied = dir_fix_sent(t - 1);

  // the miss, nack or error answer of the previous cycle
  if (dir_log.exists(x) && dir_log[x].answer > DIR_HIT) begin
    dir_cycle_t a = dir_log[x];
    bit event_bit;
    bit known_discard = dir_fix_sent(x - 1) || (dir_log.exists(x - 1) && dir_log[x-1].taken && dir_log[x-1].answer > DIR_HIT) ||
        (dir_ew_sure && dir_early_pending(x));
    case (a.answer)
      DIR_MISS: event_bit = rq_fe_ev_ic_miss;
      DIR_NACK: event_bit = rq_fe_ev_ic_nack;
      default: event_bit = rq_fe_ev_ic_error;
    endcase
    if (known_discard) begin
      dir_log[x].taken = 0;
      if (event_bit) dir_fail($sformatf("answer %0d of chunk %h in cycle %0d counted although it is discarded", a.answer,
                                        a.answer_chunk, x));
    end else if (dir_no_early && !applied) begin
      dir_log[x].taken = 1;
      if (!event_bit) dir_fail($sformatf("answer %0d of chunk %h in cycle %0d taken but not counted", a.answer, a.answer_chunk, x));
    end else dir_log[x].taken = event_bit;

    if (dir_log[x].taken && !applied) begin
      if (a.req) dir_rounds[a.answer]++;
      case (a.answer)
        DIR_MISS: begin
          dir_wait_miss = x;
          dir_wait_chunk = a.answer_chunk;
          dir_refill_seen = a.refill && a.refill_line == a.answer_chunk >> 2;
          dir_refill_cycle = x;
          if (a.req && dir_refill_seen) dir_rounds_refill_now++;
        end
        DIR_NACK: begin
          dir_nack_expect = t;
          dir_nack_chunk = a.answer_chunk;
        end
        default: begin
          dir_stopped = 1;
          dir_stop_since = x;
        end
      endcase
    end
  end

  // hits are taken unless discarded
  if (c.answer == DIR_HIT)
    dir_log[t].taken = !(applied || (dir_log.exists(t - 1) && dir_log[t-1].taken && dir_log[t-1].answer > DIR_HIT) ||
                         (dir_ew_sure && dir_early_pending(t)));

  // requests while fetch must not request
  if (c.req && !applied) begin
    if (dir_stopped && t > dir_stop_since)
      dir_fail($sformatf("request of chunk %h after an error or out-of-range block in cycle %0d, before any fix", c.req_chunk,
                         dir_stop_since));
    if (dir_wait_miss >= 0 && !(dir_refill_seen && t == dir_refill_cycle + 1) && t > dir_wait_miss)
      dir_fail($sformatf("request of chunk %h while waiting for the refill of chunk %h (miss in cycle %0d)", c.req_chunk,
                         dir_wait_chunk, dir_wait_miss));
  end

  // a due retry, and the request after the refill
  if (dir_nack_expect == t && !applied) begin
    if (dir_strict_requests && (!c.req || c.req_chunk != dir_nack_chunk))
      dir_fail($sformatf("nack of chunk %h in cycle %0d: request %0d of chunk %h in the next cycle", dir_nack_chunk, t - 1,
                         c.req, c.req_chunk));
    dir_nack_expect = -1;
  end
  if (dir_wait_miss >= 0 && dir_refill_seen && t == dir_refill_cycle + 1 && !applied) begin
    if (dir_strict_requests && (!c.req || c.req_chunk != dir_wait_chunk))
      dir_fail($sformatf("refill of chunk %h's line in cycle %0d: request %0d of chunk %h in the next cycle", dir_wait_chunk,
                         dir_refill_cycle, c.req, c.req_chunk));
    dir_wait_miss = -1;
  end

  // the refill that ends a wait
  if (dir_wait_miss >= 0 && !dir_refill_seen && c.refill && c.refill_line == dir_wait_chunk >> 2) begin
    dir_refill_seen = 1;
    dir_refill_cycle = t;
  end
endfunction

// First new-path instruction after a backend fix sent in C: C+4, or C+5
// with a training write in the apply cycle (Redirect section).
function automatic void dir_check_latency(int t);
  dir_cycle_t c = dir_log[t];
  int expect_at;
  bit measurable;
  bit oor;
  if (dir_lat_open && t >= dir_lat_sent + 2 && c.dec_valid[0]) begin
    dir_lat_open = 0;
    oor = (dir_lat_target >> PC_W) != 0;
    // the write event of the apply cycle shows one cycle later
    expect_at = dir_lat_sent + 4 + (dir_log[dir_lat_sent+2].write ? 1 : 0);
    measurable = dir_log.exists(dir_lat_sent + 1);
    for (int u = dir_lat_sent + 1; u <= t && measurable; u++) begin
      if (dir_log[u].stall_ftq) measurable = 0;
      if (!oor && u >= dir_lat_sent + 2 && u < t && dir_log[u].answer > DIR_HIT) measurable = 0;
    end
    if (!oor && (dir_answer_at(t - 1) != DIR_HIT || dir_log[t-1].answer_chunk != (dir_lat_target & PC_MASK) >> 4))
      measurable = 0;
    if (dir_pc(0) != (dir_lat_target & PC_MASK))
      dir_fail($sformatf("first instruction after the fix to %h is at %h", dir_lat_target, dir_pc(0)));
    if (oor) begin
      dir_oor_faults++;
      if (rq_fe_dec_fault[0] !== 1'b1 || rq_fe_dec_word[31:0] !== 32'd0 || rq_fe_dec_block_end[0] !== 1'b1 ||
          rq_fe_dec_pred_taken[0] !== 1'b0)
        dir_fail($sformatf("out-of-range block at %h delivered with fault %b word %h end %b taken %b", dir_lat_target,
                           rq_fe_dec_fault[0], rq_fe_dec_word[31:0], rq_fe_dec_block_end[0], rq_fe_dec_pred_taken[0]));
      if (rq_fe_dec_valid[1] === 1'b1) dir_fail("more than one instruction of an out-of-range block");
    end
    if (measurable) begin
      dir_lat_checked++;
      if (dir_lat_flush) dir_lat_flush_checked++;
      if (dir_log[dir_lat_sent+2].write) dir_lat_c5++;
      // a training read that waited behind the first P0 read writes in C+3
      if (dir_log.exists(dir_lat_sent + 4) && dir_log[dir_lat_sent+4].write && !dir_log[dir_lat_sent+2].write &&
          !dir_log[dir_lat_sent+3].write)
        dir_lat_write_after++;
      // the rule read with the write event in the apply cycle itself
      if (t != dir_lat_sent + 4 + (dir_log[dir_lat_sent+1].write ? 1 : 0)) dir_lat_literal_off++;
      if (t != expect_at)
        dir_fail($sformatf("%s sent in cycle %0d to %h: new path at decode after %0d cycles, expected %0d",
                           dir_lat_flush ? "flush" : "redirect", dir_lat_sent, dir_lat_target, t - dir_lat_sent,
                           expect_at - dir_lat_sent));
    end
  end
  if (c.redirect || c.flush) begin
    dir_lat_open = 1;
    dir_lat_sent = t;
    dir_lat_target = c.fix_pc;
    dir_lat_flush = c.flush;
  end
endfunction

// Watched early redirects: the event by cause, the corrected slot at decode
// and the new path in X+5 (Early redirect section).
function automatic void dir_check_early(int t);
  dir_cycle_t c = dir_log[t];
  dir_early_t e;
  longint unsigned chunk;
  for (int i = dir_ew_open.size() - 1; i >= 0; i--) begin
    e = dir_ew_open[i];
    chunk = e.chunk;
    if ((c.redirect || c.flush) && t == e.x + 1) begin
      // a backend fix applied in X+2 drops the early redirect
      dir_meets_fix_early++;
      dir_ew_open[i].met = 1;
    end
    if ((c.redirect || c.flush) && t == e.x) dir_ew_open[i].met = 1;
    // an older block's early redirect, counted in X+1 or X+2, discarded this answer
    if ((t == e.x + 1 || t == e.x + 2) && c.early != 0) dir_ew_open[i].met = 1;
    // the corrected slot as presented, judged once the event shows
    for (int k = 0; k < 4; k++) begin
      if (rq_fe_dec_valid[k] && dir_pc(k) == ((chunk << 4) | (longint'(dir_ew_slot[chunk]) << 2)) && t <= e.x + 4 &&
          !dir_ew_open[i].checked) begin
        dir_ew_open[i].checked = 1;
        dir_ew_open[i].seen = {rq_fe_dec_block_end[k], rq_fe_dec_pred_taken[k]};
        dir_ew_open[i].seen_target = longint'(rq_fe_dec_pred_target[PC_W*k+:PC_W]);
      end
    end
    // applied in X+2, counted in X+3
    if (t == e.x + 3 && c.early != 0) begin
      if (dir_ew_open[i].met)
        dir_fail($sformatf("early redirect event %b although a backend fix applied in its apply cycle", c.early));
      else if ((c.early & dir_ew_mask[chunk]) == 0) begin
        // another slot of the chunk was corrected: not this watch
        if (dir_ew_sure)
          dir_fail($sformatf("early redirect cause %b for chunk %h, expected one of %b", c.early, chunk, dir_ew_mask[chunk]));
        dir_ew_open[i].met = 1;
      end
      dir_ew_open[i].event_cycle = t;
    end
    if (t == e.x + 4 && dir_ew_open[i].event_cycle > 0 && !dir_ew_open[i].met) begin
      bit want_taken = dir_ew_mask[chunk] != 5'b10000;
      if (!dir_ew_open[i].checked) dir_fail($sformatf("corrected slot of chunk %h not at decode by X+4", chunk));
      else if (dir_ew_open[i].seen != {1'b1, want_taken} ||
               (want_taken && dir_ew_open[i].seen_target != (dir_ew_target[chunk] & PC_MASK)))
        dir_fail($sformatf("corrected slot of chunk %h delivered with end and taken %b target %h, expected taken %0d to %h", chunk,
                           dir_ew_open[i].seen, dir_ew_open[i].seen_target, want_taken, dir_ew_target[chunk] & PC_MASK));
    end
    if (t == e.x + 3 && dir_ew_open[i].event_cycle == 0 && !dir_ew_open[i].met) begin
      dir_early_missing++;
      if (dir_ew_sure) dir_fail($sformatf("no early redirect for chunk %h answered in cycle %0d", chunk, e.x));
    end
    if (t == e.x + 5) begin
      if (dir_ew_open[i].event_cycle > 0 && !dir_ew_open[i].met && !dir_fix_between(e.x, t - 1)) begin
        longint unsigned target = dir_ew_target[chunk];
        bit oor = (target >> PC_W) != 0;
        if (oor || (dir_answer_at(t - 1) == DIR_HIT && dir_log[t-1].answer_chunk == (target & PC_MASK) >> 4)) begin
          dir_early_checked++;
          if (!rq_fe_dec_valid[0] || dir_pc(0) != (target & PC_MASK))
            dir_fail($sformatf("early redirect of chunk %h answered in cycle %0d: decode in X+5 shows valid %b at %h, expected %h",
                               chunk, e.x, rq_fe_dec_valid, dir_pc(0), target & PC_MASK));
          if (oor && rq_fe_dec_fault[0] !== 1'b1) dir_fail("out-of-range target after an early redirect not a fault");
        end
      end
      dir_ew_open.delete(i);
    end
  end

  // new watches from this cycle's hit
  if (c.answer == DIR_HIT && dir_ew_mask.exists(c.answer_chunk) && !dir_fix_sent(t - 1) &&
      !(dir_log.exists(t - 1) && dir_log[t-1].taken && dir_log[t-1].answer > DIR_HIT) && !dir_early_pending(t) &&
      !dir_chunk_open(c.answer_chunk)) begin
    e.x = t;
    e.chunk = c.answer_chunk;
    e.event_cycle = 0;
    e.met = 0;
    e.checked = 0;
    dir_ew_open.push_back(e);
  end
endfunction

// a second request of a watched chunk, after its own correction
function automatic bit dir_chunk_open(longint unsigned chunk);
  foreach (dir_ew_open[i]) if (dir_ew_open[i].chunk == chunk) return 1;
  return 0;
endfunction

// an early redirect from the answer of t-1 or t-2 discards this answer
function automatic bit dir_early_pending(int t);
  foreach (dir_ew_open[i]) if (dir_ew_open[i].x >= t - 2 && dir_ew_open[i].x < t) return 1;
  return 0;
endfunction

function automatic void dir_count_meets(int t);
  dir_cycle_t c = dir_log[t];
  if (c.commit != 0 && c.redirect && !c.flush) dir_meets_commit_redirect++;
  if (c.commit != 0 && c.flush) dir_meets_commit_flush++;
  // P1 holds a block in the apply cycle when one was requested two cycles before and none one cycle before
  if (dir_fix_sent(t - 1) && dir_log.exists(t - 2) && dir_log.exists(t - 3) && dir_log[t-3].req && !dir_log[t-2].req)
    dir_meets_fix_override++;
  if (c.redirect || c.flush) begin
    if (c.fix_id >= FTQ_ENTRIES - 2 || c.fix_id <= 1) dir_wrap_fixes++;
  end
  // a training write holds the arrays: P0 does not read in it unless it waits for room anyway
  if (c.write) begin
    dir_train_write_checked++;
    if (!c.stall_train && !c.stall_ftq && !dir_stopped && !dir_fix_sent(t - 1))
      dir_fail("training write cycle without a training stall of P0");
  end
  if (c.stall_train && !c.write && !(dir_log.exists(t - 1) && dir_log[t-1].write)) dir_stall_train_alone++;
endfunction

// ids at the decode port, counting wraps
function automatic void dir_check_ids(int t);
  for (int k = 0; k < 4; k++) begin
    if (rq_fe_dec_valid[k] && rq_fe_dec_ready) begin
      bit [ID_W-1:0] id = rq_fe_dec_ftq_id[ID_W*k+:ID_W];
      if (dir_have_last_id && id == 0 && dir_last_id == FTQ_ENTRIES - 1) dir_id_wraps++;
      dir_last_id = id;
      dir_have_last_id = 1;
    end
  end
endfunction

// Straight-line code: every hit taken writes four instructions, and the
// queue never holds more than its 16 entries.
function automatic void dir_check_occupancy(int t);
  dir_cycle_t c = dir_log[t];
  int taken_now = 0;
  if (c.ready) for (int k = 0; k < 4; k++) if (c.dec_valid[k]) taken_now++;
  if (c.answer == DIR_HIT && c.taken) dir_occ += 4;
  dir_occ -= taken_now;
  if (dir_occ > dir_occ_max) dir_occ_max = dir_occ;
  if (dir_occ > 16) dir_fail($sformatf("%0d instructions answered and not yet taken, the queue holds 16", dir_occ));
  if (dir_occ < 0) dir_fail("more instructions taken than answered");
endfunction

// A backend redirect of a correct-path return is a mispredict; it may
// happen only when a deeper call overwrote the return's committed entry.
function automatic void dir_check_returns(int t);
  int idx;
  int kind;
  if (!u_backend.redirect_valid || u_backend.flush_valid || u_backend.rob.size() == 0) return;
  idx = u_backend.rob[u_backend.rob.size()-1].idx;
  if (!u_backend.rob[u_backend.rob.size()-1].correct) return;
  kind = br_type(u_backend.rob[u_backend.rob.size()-1].word);
  if (kind != BR_RET && kind != BR_RETCALL) return;
  dir_ret_redirects++;
  if (dir_ret_safe.exists(idx) && dir_ret_safe[idx]) begin
    dir_ret_safe_wrong++;
    dir_fail($sformatf("return at %h (instruction %0d, depth %0d) mispredicted although its entry was never overwritten",
                       path_pc[idx], idx, path_depth[idx]));
  end else dir_ret_unsafe_wrong++;
endfunction

// one bad answer every dir_bad_every requests, for the request of this cycle
function automatic void dir_script_answers(int t);
  if (dir_bad_kind < 0 || !dir_log[t].req) return;
  if (dir_bad_countdown > 0) begin
    dir_bad_countdown--;
    return;
  end
  dir_bad_countdown = $urandom_range(dir_bad_every, dir_bad_every / 2);
  if (dir_bad_kind == 4) u_cache.script($urandom_range(3, 1), $urandom_range(dir_bad_delay_max, dir_bad_delay_min));
  else u_cache.script(dir_bad_kind, $urandom_range(dir_bad_delay_max, dir_bad_delay_min));
endfunction

// Return instances whose committed entry survives: no push reached 16 levels
// deeper while the frame was live.
function automatic void dir_mark_returns();
  bit lost[$];
  dir_ret_safe.delete();
  for (int i = 0; i < path_len; i++) begin
    int kind = br_type(path_word[i]);
    if (kind == BR_RET || kind == BR_RETCALL) begin
      dir_ret_safe[i] = lost.size() > 0 && !lost[$];
      if (lost.size() > 0) void'(lost.pop_back());
    end
    if (kind == BR_CALL || kind == BR_ICALL || kind == BR_RETCALL) begin
      lost.push_back(0);
      if (lost.size() > RAS_ENTRIES) lost[lost.size()-1-RAS_ENTRIES] = 1;
    end
  end
endfunction

// backend for directed runs: commits and flushes no earlier than D+2
function automatic void dir_backend(int ready, int commit_min, int commit_max, int resolve_min, int resolve_max);
  u_backend.ready_pct = ready;
  u_backend.commit_max = 16;
  u_backend.commit_delay_min = commit_min < 2 ? 2 : commit_min;
  u_backend.commit_delay_max = commit_max < 2 ? 2 : commit_max;
  u_backend.resolve_min = resolve_min;
  u_backend.resolve_max = resolve_max;
  u_backend.flush_permille = 0;
  u_backend.wrong_redirect_pct = 0;
  u_backend.meet_pct = 0;
  u_backend.far_pct = 0;
endfunction

function automatic void dir_start(int limit, bit strict, bit no_early);
  dir_on = 1;
  dir_strict_requests = strict;
  dir_no_early = no_early;
  begin_path(limit);
endfunction

function automatic void dir_need(string what, int count, int least);
  $display("MEASURE %s %0d", what, count);
  if (count < least) dir_fail($sformatf("%s: %0d, at least %0d needed", what, count, least));
endfunction

task automatic dir_finish();
  run_path();
  report_common();
  check_event_counts();
  $display("MEASURE dir_latency_checked %0d", dir_lat_checked);
  $display("MEASURE dir_latency_c5 %0d", dir_lat_c5);
  $display("MEASURE dir_latency_flush_checked %0d", dir_lat_flush_checked);
  $display("MEASURE dir_latency_off_if_write_event_in_apply_cycle %0d", dir_lat_literal_off);
  $display("MEASURE dir_early_events %0d %0d %0d %0d %0d", dir_early_seen[0], dir_early_seen[1], dir_early_seen[2],
           dir_early_seen[3], dir_early_seen[4]);
  $display("MEASURE dir_early_x5_checked %0d", dir_early_checked);
  $display("MEASURE dir_early_watched_without_event %0d", dir_early_missing);
  $display("MEASURE dir_meets_fix_early %0d", dir_meets_fix_early);
  $display("MEASURE dir_answers_miss_nack_error %0d %0d %0d", dir_rounds[1], dir_rounds[2], dir_rounds[3]);
endtask

// ---------------------------------------------------------------- programs

// Elements 4 KiB apart, so their chunks share BTB sets and thrash them.
// Each element's first chunk ends in a JAL at slot k to the next element;
// with cond set the first chunk holds a random branch over the JAL chunk
// to a second JAL chunk.
function automatic void gen_thrash(int elements, bit with_cond, int count, bit watch);
  int heads[$];
  int second;
  longint unsigned base = CODE_BASE + 64'h10000;
  prog = new(base);
  for (int e = 0; e < elements; e++) heads.push_back(prog.new_label());
  for (int e = 0; e < elements; e++) begin
    int slot = with_cond ? 3 : $urandom_range(3);
    prog.align_to(base + 4096 * e);
    prog.place(heads[e]);
    if (with_cond) begin
      second = prog.new_label();
      prog.fillers(2);
      prog.cond(second, COND_RANDOM, 50, 0);
      prog.fillers(1);
      prog.fillers(3);
      if (watch) dir_watch(prog.pc, 5'b00001, 3, heads[(e+1)%elements]);
      prog.jal(5'd0, heads[(e+1)%elements]);
      prog.place(second);
      prog.fillers(3);
      if (watch) dir_watch(prog.pc, 5'b00001, 3, heads[(e+1)%elements]);
      prog.jal(5'd0, heads[(e+1)%elements]);
    end else begin
      prog.fillers(slot);
      if (watch) dir_watch(prog.pc, 5'b00001, slot, heads[(e+1)%elements]);
      prog.jal(5'd0, heads[(e+1)%elements]);
    end
  end
  prog.resolve();
  dir_resolve_watch();
  prog.walk(base, count);
endfunction

// watches resolved after the labels are placed
longint unsigned dir_pend_pc[$];
bit [4:0] dir_pend_mask[$];
int dir_pend_label[$];
longint unsigned dir_pend_abs[$];

function automatic void dir_watch(longint unsigned at, bit [4:0] mask, int slot, int label, longint unsigned abs_target = 0);
  dir_pend_pc.push_back(at);
  dir_pend_mask.push_back(mask);
  dir_pend_label.push_back(label);
  dir_pend_abs.push_back(abs_target);
endfunction

function automatic void dir_resolve_watch();
  foreach (dir_pend_pc[i]) begin
    longint unsigned chunk = (dir_pend_pc[i] & PC_MASK) >> 4;
    dir_ew_mask[chunk] = dir_pend_mask[i];
    dir_ew_slot[chunk] = dir_pend_pc[i][3:2];
    dir_ew_target[chunk] = dir_pend_label[i] > 0 ? prog.label_pc[dir_pend_label[i]] : dir_pend_abs[i];
  end
  dir_pend_pc.delete();
  dir_pend_mask.delete();
  dir_pend_label.delete();
  dir_pend_abs.delete();
endfunction

// Two chunks with the same BTB set and tag: their chunk addresses differ in
// bit 8 and bit 20, which cancel in the tag. Returns the second address.
function automatic longint unsigned alias_of(longint unsigned addr);
  return addr ^ (64'h1 << 12) ^ (64'h1 << 24);
endfunction

// A main loop that visits the alias pair c1, c2 with straight code between.
// kind 1: JALs at the same slot with other targets; kind 2: always-taken
// branches likewise; kind 4: a JAL in c1 and a filler at that slot in c2.
// The alias is 16 MiB away, past a JAL's reach, so indirect jumps with one
// target go there and back through a trampoline.
function automatic void gen_alias(int kind, int count);
  int top;
  int back1;
  int back2;
  int in1;
  int in2;
  int tramp;
  int tramp1;
  int one[$];
  int slot = $urandom_range(2);
  longint unsigned c1 = CODE_BASE + 64'h4_0000;
  longint unsigned c2 = alias_of(c1);
  prog = new();
  top = prog.here();
  in1 = prog.new_label();
  in2 = prog.new_label();
  back1 = prog.new_label();
  back2 = prog.new_label();
  tramp = prog.new_label();
  prog.fillers(3);
  prog.jal(5'd0, in1);
  prog.align_to(prog.pc + 16);
  prog.place(back1);
  prog.fillers(48);
  one = '{in2};
  prog.jalr(5'd0, 5'd6, TARGET_CYCLE, one);
  prog.place(back2);
  prog.fillers(48);
  prog.always_taken(top);

  // a branch reaches 4 KiB only: both chunks branch to a trampoline 256 bytes on
  tramp1 = prog.new_label();
  prog.pc = c1;
  prog.place(in1);
  prog.fillers(slot);
  if (kind == 2) begin
    dir_watch(prog.pc, 5'b00100, slot, tramp1);
    prog.always_taken(tramp1);
  end else begin
    if (kind == 1) dir_watch(prog.pc, 5'b00011, slot, tramp1);
    prog.jal(5'd0, tramp1);
  end
  prog.fillers(3 - slot);
  prog.align_to(c1 + 64'h100);
  prog.place(tramp1);
  prog.jal(5'd0, back1);

  prog.pc = c2;
  prog.place(in2);
  prog.fillers(slot);
  if (kind == 4) begin
    dir_watch(prog.pc, 5'b10000, slot, 0, prog.pc + 4);
    prog.fillers(3 - slot);
    prog.jal(5'd0, tramp);
  end else if (kind == 2) begin
    dir_watch(prog.pc, 5'b00100, slot, tramp);
    prog.always_taken(tramp);
    prog.fillers(3 - slot);
  end else begin
    dir_watch(prog.pc, 5'b00011, slot, tramp);
    prog.jal(5'd0, tramp);
    prog.fillers(3 - slot);
  end
  prog.align_to(c2 + 64'h100);
  prog.place(tramp);
  one = '{back2};
  prog.jalr(5'd0, 5'd7, TARGET_CYCLE, one);
  prog.resolve();
  dir_resolve_watch();
  prog.walk(CODE_BASE, count);
endfunction

// Calls to functions whose returns share one BTB set, ten of them, so a
// return is never in the BTB when it is fetched.
function automatic void gen_ret_thrash(int count);
  int top;
  int fn[$];
  longint unsigned base = CODE_BASE + 64'h2_0000;
  prog = new();
  for (int f = 0; f < 10; f++) fn.push_back(prog.new_label());
  top = prog.here();
  for (int f = 0; f < 10; f++) prog.jal(5'd1, fn[f]);
  prog.fillers(2);
  prog.always_taken(top);
  for (int f = 0; f < 10; f++) begin
    int slot = $urandom_range(3);
    prog.pc = base + 4096 * f;
    prog.place(fn[f]);
    prog.fillers(slot);
    dir_watch(prog.pc, 5'b01000, slot, 0, prog.label_pc[top] + 4 * f + 4);
    prog.ret();
    prog.fillers(3 - slot);
  end
  prog.resolve();
  dir_resolve_watch();
  prog.walk(CODE_BASE, count);
endfunction

// A call chain 16 deep, then 0 to 4 more levels chosen by random branches.
function automatic void gen_deep_calls(int count);
  int top;
  int fn[$];
  int skip;
  prog = new();
  for (int f = 0; f <= 21; f++) fn.push_back(prog.new_label());
  top = prog.here();
  prog.fillers(1);
  prog.jal(5'd1, fn[1]);
  prog.fillers(1);
  prog.always_taken(top);
  for (int f = 1; f <= 20; f++) begin
    prog.align_to(prog.pc + 4 * $urandom_range(5));
    prog.place(fn[f]);
    prog.fillers($urandom_range(2));
    if (f < 20) begin
      skip = prog.new_label();
      if (f >= 16) prog.cond(skip, COND_RANDOM, 35, 0);
      prog.jal(5'd1, fn[f+1]);
      prog.place(skip);
    end
    prog.fillers($urandom_range(2));
    prog.ret();
  end
  prog.resolve();
  prog.walk(CODE_BASE, count);
endfunction

// Long function bodies after a call, so a call block is trained while the
// blocks after it are still predicted with checkpoints that name its push.
function automatic void gen_ras_train(int count);
  int top;
  int fn[$];
  int loop_top;
  int skip;
  prog = new();
  for (int f = 0; f < 4; f++) fn.push_back(prog.new_label());
  top = prog.here();
  prog.fillers(1);
  prog.jal(5'd1, fn[1]);
  prog.fillers(2);
  prog.always_taken(top);
  for (int f = 1; f < 4; f++) begin
    prog.align_to(prog.pc + 4 * $urandom_range(7));
    prog.place(fn[f]);
    if (f < 3) prog.jal(5'd1, fn[f+1]);
    loop_top = prog.here();
    skip = prog.new_label();
    prog.fillers($urandom_range(3, 1));
    prog.cond(skip, COND_RANDOM, 40, 0);
    prog.fillers($urandom_range(3, 1));
    prog.place(skip);
    prog.cond(loop_top, COND_LOOP, $urandom_range(6, 3), 0);
    if (f < 3 && $urandom_range(1)) prog.jal(5'd1, fn[f+1]);
    prog.fillers(1);
    prog.ret();
  end
  prog.resolve();
  prog.walk(CODE_BASE, count);
endfunction

// ---------------------------------------------------------------- tests

task automatic run_directed(string name, output bit found);
  found = 1;
  case (name)
    "meet_flush_redirect": test_meet_flush_redirect();
    "meet_fix_early": test_meet_fix_early();
    "meet_fix_inflight": test_meet_fix_inflight();
    "meet_answer_rewind": test_answers_kind(4, 0, 12, "meet_answer_rewind");
    "meet_fix_override": test_meet_fix_override();
    "meet_write_p0": test_redirect_train(0);
    "meet_read_p0": test_redirect_train(1);
    "meet_train_p0": test_meet_train_p0();
    "meet_refill_now": test_answers_kind(DIR_MISS, 0, 0, "meet_refill_now");
    "meet_refill_drop": test_meet_refill_drop();
    "meet_commit_redirect": test_meet_commit(0);
    "meet_commit_flush": test_meet_commit(1);
    "meet_ras_train": test_meet_ras_train();
    "meet_early_answer": test_meet_early_answer();
    "meet_ibuf_full": test_ibuf(0);
    "fr2_miss_now": test_answers_kind(DIR_MISS, 0, 0, "fr2_miss_now");
    "fr2_miss_later": test_answers_kind(DIR_MISS, 1, 12, "fr2_miss_later");
    "fr2_nack": test_answers_kind(DIR_NACK, 0, 0, "fr2_nack");
    "fr2_error": test_answers_kind(DIR_ERROR, 0, 0, "fr2_error");
    "fr4_ftq_full": test_ftq_full();
    "fr5_redirect_train": test_redirect_train(2);
    "flush_first": test_flush(1);
    "flush_mid": test_flush(0);
    "ooo_redirect": test_ooo_redirect();
    "early_cause0": test_early(0);
    "early_cause1": test_early(1);
    "early_cause2": test_early(2);
    "early_cause3": test_early(3);
    "early_cause4": test_early(4);
    "btb_alias": test_btb_alias();
    "ubtb_alias": test_ubtb_alias();
    "ras_overflow": test_ras_overflow();
    "oor_reset": test_oor_reset();
    "oor_redirect": test_oor_redirect();
    "oor_jal": test_oor_jal();
    "ptr_wrap": test_ptr_wrap();
    "ibuf_full": test_ibuf(1);
    "reset_mid": test_reset_mid();
    "walk_first": test_walk_first();
    default: found = 0;
  endcase
endtask

// flush and redirect in one cycle: the flush applies
task automatic test_meet_flush_redirect();
  gen_branchy(12000);
  dir_backend(100, 2, 4, 2, 12);
  u_backend.flush_permille = 80;
  u_backend.meet_pct = 100;
  dir_start(100000, 0, 0);
  dir_finish();
  dir_need("meet_flush_redirect", dir_meets_flush_redirect, 10);
endtask

// A mispredicted branch before a JAL chunk that misses the BTB: with
// resolve 1 its redirect applies in the cycle the JAL's early redirect is due.
task automatic test_meet_fix_early();
  gen_thrash(12, 1, 6000, 1);
  dir_backend(100, 2, 3, 1, 1);
  dir_start(100000, 1, 0);
  dir_finish();
  dir_need("meet_fix_early", dir_meets_fix_early, 20);
endtask

// fixes while requests and queued instructions are in flight
task automatic test_meet_fix_inflight();
  gen_branchy(8000);
  dir_backend(60, 2, 6, 1, 4);
  u_backend.flush_permille = 10;
  dir_start(100000, 0, 0);
  dir_finish();
  dir_need("meet_fix_inflight", dir_fix_busy, 50);
endtask

// Scripted bad answers of one kind (4 for a mix), each for a block whose
// successor is requested in the same cycle, on straight-line code.
task automatic test_answers_kind(int kind, int delay_min, int delay_max, string name);
  if (kind == 4) gen_branchy(6000);
  else gen_stream(6000);
  dir_backend(100, 2, 3, 1, 6);
  dir_bad_kind = kind;
  dir_bad_every = 12;
  dir_bad_delay_min = delay_min;
  dir_bad_delay_max = delay_max;
  dir_start(100000, 1, kind != 4);
  dir_finish();
  if (kind == 4) begin
    dir_need({name, "_miss"}, dir_rounds[1], 5);
    dir_need({name, "_nack"}, dir_rounds[2], 5);
    dir_need({name, "_error"}, dir_rounds[3], 5);
  end else dir_need(name, dir_rounds[kind], 20);
  if (kind == DIR_MISS && delay_max == 0) dir_need({name, "_refill_in_answer_cycle"}, dir_rounds_refill_now, 20);
  if (kind == DIR_ERROR) dir_need({name, "_faults"}, u_backend.faults_seen, 20);
endtask

// a ring of overridden blocks with random branches: fixes land on overrides
task automatic test_meet_fix_override();
  int heads[$];
  int skip;
  prog = new();
  for (int b = 0; b < 24; b++) heads.push_back(prog.new_label());
  for (int b = 0; b < 24; b++) begin
    prog.align_to(CODE_BASE + 80 * b);
    prog.place(heads[b]);
    skip = prog.new_label();
    prog.fillers(1);
    if (b % 2 == 0) prog.cond(skip, COND_RANDOM, 30, 0);
    else prog.fillers(1);
    prog.fillers(1);
    prog.place(skip);
    prog.jal(5'd0, heads[(b+1)%24]);
  end
  prog.resolve();
  prog.walk(CODE_BASE, 20000);
  dir_backend(100, 2, 3, 1, 2);
  u_backend.flush_permille = 5;
  dir_start(100000, 0, 0);
  dir_finish();
  dir_need("meet_fix_override", dir_meets_fix_override, 20);
endtask

// Redirects with training writes due (FR-5): every block of the thrash
// ring changes the BTB, and random branches give redirects. Mode 0 needs
// writes in the apply cycle, mode 1 writes right after it, mode 2 both and
// flushes too.
task automatic test_redirect_train(int mode);
  gen_thrash(12, 1, 8000, 0);
  dir_backend(100, 2, 3, 1, 8);
  if (mode == 2) u_backend.flush_permille = 25;
  dir_start(100000, 0, 0);
  dir_finish();
  dir_need("redirects_measured", dir_lat_checked, 100);
  if (mode != 1) dir_need("redirect_c5_with_write_in_apply", dir_lat_c5, 10);
  if (mode != 0) dir_need("redirect_c4_with_training_write_in_c3", dir_lat_write_after, 10);
  if (mode == 2) dir_need("flush_latency_measured", dir_lat_flush_checked, 5);
endtask

// training cycles against ordinary P0 reads
task automatic test_meet_train_p0();
  gen_thrash(12, 0, 6000, 0);
  dir_backend(100, 2, 3, 1, 4);
  dir_start(100000, 0, 0);
  dir_finish();
  dir_need("training_writes_checked", dir_train_write_checked, 100);
  $display("MEASURE stall_train_not_beside_write_event %0d", dir_stall_train_alone);
endtask

// misses with long refills, and redirects while fetch waits
task automatic test_meet_refill_drop();
  gen_branchy(6000);
  dir_backend(100, 2, 4, 6, 20);
  u_backend.flush_permille = 10;
  u_cache.set_rates(15, 0, 0, 10, 30);
  dir_start(200000, 1, 0);
  dir_finish();
  dir_need("fixes_while_waiting_for_refill", dir_fix_waiting, 10);
endtask

task automatic test_meet_commit(bit flush);
  gen_branchy(8000);
  dir_backend(100, 2, 3, 1, 3);
  if (flush) u_backend.flush_permille = 300;
  dir_start(100000, 0, 0);
  dir_finish();
  if (flush) dir_need("meet_commit_flush", dir_meets_commit_flush, 10);
  else dir_need("meet_commit_redirect", dir_meets_commit_redirect, 20);
endtask

// quick commits of call blocks while their callees are predicted
task automatic test_meet_ras_train();
  gen_ras_train(20000);
  dir_mark_returns();
  dir_backend(100, 2, 2, 1, 6);
  dir_ras_check = 1;
  dir_start(200000, 0, 0);
  dir_finish();
  $display("MEASURE returns_redirected %0d", dir_ret_redirects);
  $display("MEASURE returns_mispredicted_entry_kept %0d", dir_ret_safe_wrong);
  dir_need("returns_checked", u_backend.returns_checked, 200);
endtask

// a bad answer for the request after each JAL chunk that early-redirects
task automatic test_meet_early_answer();
  gen_thrash(10, 0, 6000, 1);
  dir_ew_sure = 1;
  dir_backend(100, 2, 3, 1, 4);
  dir_bad_kind = 4;
  dir_bad_every = 3;
  dir_bad_delay_min = 0;
  dir_bad_delay_max = 6;
  dir_start(200000, 1, 0);
  dir_finish();
  dir_need("early_checked_x5", dir_early_checked, 20);
  dir_need("early_with_bad_answer_after", dir_early_bad_after, 10);
endtask

always @(negedge clk) begin
  #3;
  if (dir_on && since_reset >= 0)
    foreach (dir_ew_open[i])
      if (dir_ew_open[i].x == cycle - 1 && dir_log.exists(cycle) && dir_log[cycle].answer > DIR_HIT) dir_early_bad_after++;
end

// Instruction queue full: decode ready low for long stretches.
task automatic test_ibuf(bit branchy);
  if (branchy) gen_branchy(8000);
  else gen_stream(8000);
  dir_backend(100, 2, 4, 1, 6);
  dir_occupancy = !branchy;
  if (branchy) u_cache.set_rates(5, 3, 0, 0, 8);
  dir_start(200000, 0, 0);
  fork
    begin
      while (!u_backend.done() && !finishing) begin
        u_backend.ready_pct = 0;
        wait_cycles($urandom_range(60, 20));
        u_backend.ready_pct = branchy ? 70 : 100;
        wait_cycles($urandom_range(6, 1));
      end
    end
  join_none
  dir_finish();
  if (!branchy) dir_need("queue_occupancy_max", dir_occ_max, 12);
endtask

// FTQ full with training writes due (FR-4): slow commits, then bursts.
task automatic test_ftq_full();
  int periods[$];
  longint unsigned branch_pc[$];
  real pct;
  periods = '{3, 5, 7};
  gen_patterns(periods, 3000, branch_pc);
  foreach (branch_pc[i]) u_backend.watch(branch_pc[i], 1500, 1400);
  dir_backend(100, 30, 90, 1, 6);
  dir_start(400000, 0, 0);
  dir_finish();
  dir_need("stall_ftq_events", ev_stall_ftq, 200);
  foreach (periods[i]) begin
    longint unsigned at = branch_pc[i];
    pct = u_backend.watch_total[at] == 0 ? 0.0 : 100.0 * u_backend.watch_right[at] / u_backend.watch_total[at];
    $display("MEASURE ftq_full_pattern_p%0d_correct_pct %.2f", periods[i], pct);
    if (pct < 99.0) dir_fail($sformatf("pattern period %0d with FTQ waits: %.2f%% correct, target 99%%", periods[i], pct));
  end
endtask

// flushes at the first slot of a block (one- and two-instruction blocks) or in mid-block
task automatic test_flush(bit first);
  int flush_first_count = 0;
  if (first) begin
    int heads[$];
    prog = new();
    for (int b = 0; b < 12; b++) heads.push_back(prog.new_label());
    for (int b = 0; b < 12; b++) begin
      prog.align_to(CODE_BASE + 48 * b + 4 * (b % 4));
      prog.place(heads[b]);
      if (b % 3 == 0) prog.fillers(1);
      prog.jal(5'd0, heads[(b+1)%12]);
    end
    prog.resolve();
    prog.walk(CODE_BASE, 8000);
  end else gen_stream(8000);
  dir_backend(100, 2, 6, 1, 4);
  u_backend.flush_permille = 200;
  dir_start(200000, 0, 0);
  fork
    forever begin
      @(negedge clk);
      #4;
      if (rq_fe_flush_valid) begin
        if (u_backend.exp_id == rq_fe_flush_ftq_id) dir_flush_first++;
        else dir_flush_mid++;
      end
    end
  join_none
  dir_finish();
  if (first) dir_need("flushes_at_first_slot", dir_flush_first, 20);
  else dir_need("flushes_in_mid_block", dir_flush_mid, 20);
endtask

task automatic test_ooo_redirect();
  gen_branchy(8000);
  dir_backend(100, 2, 6, 4, 20);
  u_backend.wrong_redirect_pct = 60;
  dir_start(200000, 0, 0);
  dir_finish();
  dir_need("older_after_younger_redirects", u_backend.wrong_redirects, 20);
endtask

task automatic test_early(int cause);
  dir_ew_sure = cause != 2 && cause != 4;
  case (cause)
    0: gen_thrash(10, 0, 6000, 1);
    3: gen_ret_thrash(6000);
    default: gen_alias(cause, 8000);
  endcase
  dir_backend(100, 2, 3, 1, 4);
  dir_start(200000, 1, 0);
  dir_finish();
  dir_need($sformatf("early_cause%0d_events", cause), dir_early_seen[cause], 20);
  dir_need("early_checked_x5", dir_early_checked, 20);
endtask

// Four chunks with one BTB set and tag, branches at random slots, reached
// through indirect jumps with one target and left through trampolines.
task automatic test_btb_alias();
  int top;
  int back[$];
  int in[$];
  int tramp[$];
  int one[$];
  longint unsigned c = CODE_BASE + 64'h8_0000;
  longint unsigned at[4];
  at[0] = c;
  at[1] = alias_of(c);
  at[2] = c ^ (64'h3 << 12) ^ (64'h3 << 24);
  at[3] = c ^ (64'h2 << 12) ^ (64'h2 << 24);
  prog = new();
  top = prog.here();
  for (int i = 0; i < 4; i++) begin
    in.push_back(prog.new_label());
    back.push_back(prog.new_label());
    tramp.push_back(prog.new_label());
  end
  for (int i = 0; i < 4; i++) begin
    prog.fillers($urandom_range(8, 2));
    one = '{in[i]};
    prog.jalr(5'd0, 5'd6, TARGET_CYCLE, one);
    prog.place(back[i]);
  end
  prog.fillers(3);
  prog.always_taken(top);
  for (int i = 0; i < 4; i++) begin
    int slot = $urandom_range(3);
    prog.pc = at[i];
    prog.place(in[i]);
    prog.fillers(slot);
    case ($urandom_range(2))
      0: prog.jal(5'd0, tramp[i]);
      1: prog.cond(tramp[i], COND_RANDOM, 70, 0);
      default: prog.always_taken(tramp[i]);
    endcase
    prog.fillers(3 - slot);
    prog.jal(5'd0, tramp[i]);
    prog.align_to(at[i] + 64'h100);
    prog.place(tramp[i]);
    one = '{back[i]};
    prog.jalr(5'd0, 5'd7, TARGET_CYCLE, one);
  end
  prog.resolve();
  prog.walk(CODE_BASE, 10000);
  dir_backend(100, 2, 4, 1, 8);
  dir_start(200000, 0, 0);
  dir_finish();
  dir_need("early_redirects_total", dir_early_seen[0] + dir_early_seen[1] + dir_early_seen[2] + dir_early_seen[4], 20);
  dir_need("early_redirects_alias_causes_1_2_4", dir_early_seen[1] + dir_early_seen[2] + dir_early_seen[4], 10);
endtask

// Micro-BTB pressure: a ring of 20 taken blocks, one entered from two paths
// with a branch whose direction depends on the path.
task automatic test_ubtb_alias();
  int heads[$];
  int shared_block;
  int via_a;
  int via_b;
  int out;
  int top;
  prog = new();
  for (int b = 0; b < 20; b++) heads.push_back(prog.new_label());
  shared_block = prog.new_label();
  via_a = prog.new_label();
  via_b = prog.new_label();
  out = prog.new_label();
  for (int b = 0; b < 20; b++) begin
    prog.align_to(CODE_BASE + 64 * b + 4 * (b % 3));
    prog.place(heads[b]);
    prog.fillers(b % 2);
    if (b == 19) prog.jal(5'd0, via_a);
    else prog.jal(5'd0, heads[b+1]);
  end
  prog.align_to(CODE_BASE + 64 * 24);
  prog.place(via_a);
  prog.fillers(2);
  prog.jal(5'd0, shared_block);
  prog.align_to(CODE_BASE + 64 * 26);
  prog.place(via_b);
  prog.fillers(1);
  prog.cond(shared_block, COND_PATTERN, 1, 64'hFFFF_FFFF_FFFF_FFFF);
  prog.align_to(CODE_BASE + 64 * 28 + 8);
  prog.place(shared_block);
  prog.fillers(1);
  prog.cond(out, COND_PATTERN, 2, 64'h5555_5555_5555_5555);
  prog.jal(5'd0, via_b);
  prog.align_to(CODE_BASE + 64 * 30);
  prog.place(out);
  prog.fillers(1);
  prog.jal(5'd0, heads[0]);
  prog.resolve();
  prog.walk(CODE_BASE, 12000);
  dir_backend(100, 2, 4, 1, 6);
  dir_start(200000, 0, 0);
  dir_finish();
  dir_need("override_events", ev_override, 100);
endtask

// call depth 17 to 20: only returns whose entry was overwritten may miss
task automatic test_ras_overflow();
  gen_deep_calls(20000);
  dir_mark_returns();
  dir_backend(100, 2, 3, 1, 6);
  dir_ras_check = 1;
  dir_start(300000, 0, 0);
  dir_finish();
  $display("MEASURE returns_overwritten_mispredicted %0d", dir_ret_unsafe_wrong);
  $display("MEASURE returns_mispredicted_entry_kept %0d", dir_ret_safe_wrong);
  begin
    int unsafe = 0;
    foreach (dir_ret_safe[i]) if (!dir_ret_safe[i]) unsafe++;
    dir_need("return_instances_beyond_depth_16", unsafe, 50);
  end
endtask

// The reset PC out of range: one fault at W+4, no request, nothing more
// until the backend traps to the handler with a flush.
task automatic test_oor_reset();
  int fault_cycle = -1;
  int requests_before = 0;
  int top;
  prog = new();
  top = prog.here();
  prog.trap_label = top;
  prog.fillers(30);
  prog.always_taken(top);
  prog.resolve();
  prog.walk((64'h1 << PC_W) | CODE_BASE, 400);
  dir_backend(100, 20, 20, 1, 1);
  dir_start(20000, 1, 0);
  wait (rq_fe_walk_active === 1'b0 && since_reset > 0);
  while (!finishing && !rq_fe_flush_valid) begin
    @(negedge clk);
    #3;
    if (rq_fe_ic_req_valid) requests_before++;
    if (rq_fe_dec_valid != 0 && fault_cycle < 0) begin
      fault_cycle = cycle;
      if (rq_fe_dec_valid != 4'b0001 || rq_fe_dec_fault[0] !== 1'b1 || dir_pc(0) != (path_pc[0] & PC_MASK))
        dir_fail($sformatf("out-of-range reset PC: decode valid %b fault %b at %h", rq_fe_dec_valid, rq_fe_dec_fault,
                           dir_pc(0)));
    end
  end
  dir_finish();
  $display("MEASURE oor_reset_fault_after_walk %0d", fault_cycle - walk_end);
  $display("MEASURE oor_reset_requests_before_flush %0d", requests_before);
  if (fault_cycle != walk_end + 4) dir_fail($sformatf("fault of the out-of-range reset PC in W+%0d, expected W+4", fault_cycle - walk_end));
  if (requests_before != 0) dir_fail("cache requests before the flush of an out-of-range reset PC");
  dir_need("traps", u_backend.traps, 1);
endtask

// Indirect jumps redirected past PC_W: a correct-path target out of range,
// trapping back to the loop, and wrong-path targets from the backend.
task automatic test_oor_redirect();
  int top;
  int near;
  int far;
  int targets[$];
  prog = new();
  top = prog.here();
  prog.trap_label = top;
  near = prog.new_label();
  far = prog.new_label();
  prog.label_pc[far] = (64'h1 << PC_W) + CODE_BASE + 64'h1000;
  targets = '{near, far, near};
  prog.fillers(3);
  prog.jalr(5'd0, 5'd6, TARGET_CYCLE, targets);
  prog.place(near);
  prog.fillers(2);
  prog.always_taken(top);
  prog.resolve();
  prog.walk(CODE_BASE, 6000);
  dir_backend(100, 2, 4, 1, 6);
  u_backend.wrong_redirect_pct = 20;
  u_backend.far_pct = 50;
  dir_start(200000, 1, 0);
  dir_finish();
  dir_need("out_of_range_faults_after_fix", dir_oor_faults, 20);
  dir_need("traps", u_backend.traps, 20);
endtask

// A JAL near the top of the PC range whose target is past PC_W: an early
// redirect to an out-of-range block, whose fault is at decode in X+5.
task automatic test_oor_jal();
  int top;
  int far;
  longint unsigned jal_pc = (64'h1 << PC_W) - 64'h800;
  longint unsigned far_pc = (64'h1 << PC_W) + 64'h800;
  prog = new(jal_pc - 64'h40);
  top = prog.here();
  prog.trap_label = top;
  prog.fillers(16);
  prog.align_to(jal_pc);
  dir_watch(prog.pc, 5'b00011, 0, 0, far_pc);
  far = prog.new_label();
  prog.label_pc[far] = far_pc;
  prog.jal(5'd0, far);
  prog.fillers(3);
  prog.resolve();
  dir_resolve_watch();
  prog.walk(jal_pc - 64'h40, 3000);
  dir_ew_sure = 1;
  // the backend takes the masked target for a mispredict: its redirect comes after X+5
  dir_backend(100, 6, 8, 5, 6);
  dir_start(200000, 1, 0);
  dir_finish();
  dir_need("jal_out_of_range_early", dir_early_checked, 20);
endtask

// ids wrap at the decode port with fixes around the wrap
task automatic test_ptr_wrap();
  gen_branchy(10000);
  dir_backend(100, 2, 8, 1, 10);
  u_backend.flush_permille = 5;
  dir_start(200000, 0, 0);
  dir_finish();
  dir_need("id_wraps_at_decode", dir_id_wraps, 10);
  dir_need("fixes_of_ids_30_to_1", dir_wrap_fixes, 20);
endtask

// rst_n low in the middle of a busy run, then a full walk and a restart
task automatic test_reset_mid();
  int resets = 0;
  gen_branchy(6000);
  dir_backend(80, 2, 6, 1, 10);
  u_backend.flush_permille = 5;
  u_cache.set_rates(5, 3, 0, 0, 10);
  dir_start(200000, 0, 0);
  repeat (2) begin
    wait (u_backend.delivered > 1500 * (resets + 1) || finishing);
    wait_cycles($urandom_range(7));
    dir_restart($urandom_range(5, 1));
    resets++;
  end
  dir_finish();
  dir_need("resets_in_traffic", resets, 2);
endtask

// Asserts rst_n for some cycles and starts the path again.
task automatic dir_restart(int length);
  reset_left = length;
  wait (rst_n == 0);
  dir_on = 0;
  walk_end = -1;
  walk_cycles = 0;
  walk_events = 0;
  first_decode = -1;
  first_answer = -1;
  u_backend.start();
  dir_log.delete();
  dir_ew_open.delete();
  dir_lat_open = 0;
  dir_wait_miss = -1;
  dir_nack_expect = -1;
  dir_stopped = 0;
  dir_have_last_id = 0;
  wait (rst_n == 1);
  // a fix sent just before the reset is counted by the backend and never applied
  ev_redirect = u_backend.redirects;
  ev_flush = u_backend.flushes;
  dir_on = 1;
endtask

// First P0 read in W+1: first request in W+2, first instruction at W+4,
// with the reset PC read in the walk's last cycle, three times.
task automatic test_walk_first();
  longint unsigned starts[$];
  gen_stream(3000);
  dir_backend(100, 2, 3, 1, 1);
  begin_path(200000);
  dir_on = 1;
  for (int round = 0; round < 3; round++) begin
    int first_request = -1;
    int count = 0;
    longint unsigned start_pc = path_pc[0];
    if (round > 0) dir_restart(3);
    // a wrong reset PC until the last cycles of the walk
    rq_fe_reset_pc = 64'h4000_0000;
    while (rq_fe_walk_active !== 1'b0 || since_reset < 0) begin
      @(negedge clk);
      if (rq_fe_walk_active === 1'b1 && since_reset >= 0) count++;
      if (count >= T0_ROWS - 3) rq_fe_reset_pc = start_pc;
    end
    #3;
    rq_fe_reset_pc = 64'h4000_0000;
    while (first_decode < 0 && !finishing) begin
      if (rq_fe_ic_req_valid && first_request < 0) begin
        first_request = cycle;
        if (rq_fe_ic_req_addr != (start_pc & PC_MASK) >> 4)
          dir_fail($sformatf("first request of chunk %h, reset PC %h", rq_fe_ic_req_addr, start_pc));
      end
      @(negedge clk);
      #3;
    end
    $display("MEASURE walk_first_request_after_walk %0d", first_request - walk_end);
    $display("MEASURE walk_first_decode_after_walk %0d", first_decode - walk_end);
    if (first_request != walk_end + 2) dir_fail($sformatf("first request in W+%0d, expected W+2", first_request - walk_end));
    if (first_decode != walk_end + 4) dir_fail($sformatf("first decode in W+%0d, expected W+4", first_decode - walk_end));
    wait_cycles(200);
  end
  dir_finish();
endtask
