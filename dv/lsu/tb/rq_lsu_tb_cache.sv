// Data cache model: memory image, hit, miss and nack answers, refills, evictions, store writes
//
// The model keeps the cache rules that the unit relies on, in every mode
// (random rates, scripted answers and trace replay). A hit carries the
// doubleword as it was in the request's M cycle, before the store write and
// the remote write of that cycle land. A remote write has its invalidate in
// its own cycle, so it is reported for a line refilled, hit or written by an
// accepted store in that cycle or before, and no refill or answer comes
// between the line leaving and its invalidate. Evictions change no data.
module rq_lsu_tb_cache (
    input bit clk,
    input logic req_valid,
    input logic [36:0] req_addr,
    output bit hit,
    output bit miss,
    output bit nack,
    output bit [63:0] data,
    output bit refill_valid,
    output bit [33:0] refill_line,
    output bit inv_valid,
    output bit [33:0] inv_line,
    input logic st_valid,
    output bit st_ready,
    input logic [36:0] st_addr,
    input logic [7:0] st_mask,
    input logic [63:0] st_data
);
  import rq_lsu_tb_pkg::*;

  localparam bit [1:0] ANSWER_HIT = 2'd0;
  localparam bit [1:0] ANSWER_MISS = 2'd1;
  localparam bit [1:0] ANSWER_NACK = 2'd2;

  // answer rates in percent, misses take the rest
  int hit_pct = 70;
  int nack_pct = 10;
  int refill_min = 0;
  int refill_max = 20;
  int evict_pct = 2;
  int st_ready_pct = 70;
  int stray_refill_pct = 1;

  typedef struct {
    bit [1:0] answer;
    int delay;
  } script_t;

  typedef struct {
    bit [33:0] line;
    int due;
  } refill_t;

  longint unsigned mem[bit [36:0]];
  script_t scripted[$];
  refill_t refills[$];
  bit [33:0] recent[$];
  bit req_pending;
  bit [36:0] req_q_addr;
  longint unsigned req_data;
  bit evict_want;
  bit [33:0] evict_line;
  int cycle;
  int errors;
  longint hits;
  longint misses;
  longint nacks;
  longint evictions;
  longint writes;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic longint unsigned read(bit [36:0] dw);
    return mem.exists(dw) ? mem[dw] : rq_lsu_mem_pkg::mem_init(dw);
  endfunction

  function automatic void write(bit [36:0] dw, bit [7:0] mask, longint unsigned value);
    mem[dw] = merge(read(dw), mask, value);
  endfunction

  // Answers to the next requests, in order, before the random rates apply.
  // A miss sends its refill delay cycles after the W cycle.
  function automatic void script(bit [1:0] answer, int delay = 0);
    scripted.push_back('{answer: answer, delay: delay});
  endfunction

  function automatic void clear();
    req_pending = 0;
    refills.delete();
    evict_want = 0;
    hit = 0;
    miss = 0;
    nack = 0;
    refill_valid = 0;
    inv_valid = 0;
    st_ready = 0;
  endfunction

  function automatic void drive_noise();
    hit = 1'($urandom);
    miss = 1'($urandom);
    nack = 1'($urandom);
    data = {$urandom, $urandom};
    refill_valid = 1'($urandom);
    refill_line = 34'({$urandom, $urandom});
    inv_valid = 1'($urandom);
    inv_line = 34'({$urandom, $urandom});
    st_ready = 1'($urandom);
  endfunction

  // drive phase, after every store write and remote write of earlier cycles
  function automatic void drive(bit [33:0] pool_line);
    hit = 0;
    miss = 0;
    nack = 0;
    data = {$urandom, $urandom};
    if (req_pending) begin
      script_t next;
      int roll;
      if (scripted.size() != 0) next = scripted.pop_front();
      else begin
        roll = $urandom % 100;
        next.answer = roll < hit_pct ? ANSWER_HIT : roll < hit_pct + nack_pct ? ANSWER_NACK : ANSWER_MISS;
        next.delay = refill_min + int'($urandom % (refill_max - refill_min + 1));
      end
      case (next.answer)
        ANSWER_HIT: begin
          hit = 1;
          data = req_data;
          hits++;
        end
        ANSWER_MISS: begin
          miss = 1;
          refills.push_back('{line: req_q_addr[36:3], due: cycle + next.delay});
          misses++;
        end
        default: begin
          nack = 1;
          nacks++;
        end
      endcase
    end

    // refill, oldest due first
    refill_valid = 0;
    refill_line = 34'({$urandom, $urandom});
    begin
      int pick;
      pick = -1;
      foreach (refills[i]) if (refills[i].due <= cycle && (pick < 0 || refills[i].due < refills[pick].due)) pick = i;
      if (pick >= 0) begin
        refill_valid = 1;
        refill_line = refills[pick].line;
        refills.delete(pick);
      end else if (chance(stray_refill_pct)) begin
        refill_valid = 1;
        refill_line = recent.size() != 0 && chance(50) ? recent[$urandom%recent.size()] : pool_line;
      end
    end

    st_ready = chance(st_ready_pct);

    evict_want = chance(evict_pct);
    evict_line = recent.size() != 0 && chance(70) ? recent[$urandom%recent.size()] : pool_line;
  endfunction

  // One invalidate a cycle: the remote writer's or an eviction. The remote
  // writer may only write in a cycle in which its invalidate goes out.
  function automatic bit arbitrate(bit remote_want, bit [33:0] remote_line);
    bit granted;
    granted = remote_want && (!evict_want || chance(50));
    inv_valid = granted || evict_want;
    inv_line = granted ? remote_line : evict_want ? evict_line : 34'({$urandom, $urandom});
    if (inv_valid && !granted) evictions++;
    return granted;
  endfunction

  // sample phase: hit data first, then the store write taken in this cycle
  function automatic bit sample();
    bit taken;
    req_pending = req_valid === 1'b1;
    req_q_addr = req_addr;
    if (req_pending) begin
      req_data = read(req_addr);
      recent.push_back(req_addr[36:3]);
      if (recent.size() > 16) void'(recent.pop_front());
    end
    taken = st_valid === 1'b1 && st_ready;
    if (taken) begin
      write(st_addr, st_mask, st_data);
      writes++;
    end
    return taken;
  endfunction

endmodule
