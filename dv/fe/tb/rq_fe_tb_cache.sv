// Instruction cache model: memory image, scripted or random answers, refill notifications
module rq_fe_tb_cache (
    input bit clk,
    input logic req_valid,
    input logic [rq_fe_tb_pkg::PC_W-5:0] req_addr,
    output bit rsp_hit,
    output bit rsp_miss,
    output bit rsp_nack,
    output bit rsp_error,
    output bit [127:0] rsp_data,
    output bit refill_valid,
    output bit [rq_fe_tb_pkg::PC_W-7:0] refill_line,
    input logic pf_valid,
    input logic [rq_fe_tb_pkg::PC_W-7:0] pf_line
);
  import rq_fe_tb_pkg::*;

  localparam int ANSWER_HIT = 0;
  localparam int ANSWER_MISS = 1;
  localparam int ANSWER_NACK = 2;
  localparam int ANSWER_ERROR = 3;

  // rates in percent, hits take the rest
  int miss_pct;
  int nack_pct;
  int error_pct;
  int refill_min;
  int refill_max = 12;
  int pf_refill_pct;
  int stray_pct;

  typedef struct {
    int answer;
    int delay;
  } script_t;

  typedef struct {
    longint unsigned line;
    int due;
  } refill_t;

  int cycle;
  script_t scripted[$];
  refill_t refills[$];
  bit req_pending;
  longint unsigned req_chunk;

  // what was answered, for the tests
  int answered_kind;
  longint unsigned answered_chunk;
  longint hits;
  longint misses;
  longint nacks;
  longint errors;
  longint refills_sent;
  longint hints;
  bit [PC_W-7:0] last_hint;
  bit hinted;
  bit fixed_since_hint;

  function automatic void clear();
    rsp_hit = 0;
    rsp_miss = 0;
    rsp_nack = 0;
    rsp_error = 0;
    rsp_data = '0;
    refill_valid = 0;
    refill_line = '0;
    req_pending = 0;
    answered_kind = -1;
    refills.delete();
    hinted = 0;
  endfunction

  function automatic void set_rates(int miss, int nack, int error, int delay_min, int delay_max);
    miss_pct = miss;
    nack_pct = nack;
    error_pct = error;
    refill_min = delay_min;
    refill_max = delay_max;
  endfunction

  function automatic void script(int answer, int delay = 0);
    script_t entry;
    entry.answer = answer;
    entry.delay = delay;
    scripted.push_back(entry);
  endfunction

  function automatic void schedule_refill(longint unsigned line, int delay);
    refill_t entry;
    foreach (refills[i]) if (refills[i].line == line) return;
    entry.line = line;
    entry.due = cycle + delay;
    refills.push_back(entry);
  endfunction

  // Each request is answered in the next cycle, from the script first. A
  // miss schedules its line's refill notification, a delay of 0 meaning the
  // answer cycle itself.
  function automatic void drive();
    int answer;
    int delay;
    int pick;
    rsp_hit = 0;
    rsp_miss = 0;
    rsp_nack = 0;
    rsp_error = 0;
    rsp_data = '0;
    refill_valid = 0;
    answered_kind = -1;

    if (req_pending) begin
      delay = $urandom_range(refill_max, refill_min);
      if (scripted.size() > 0) begin
        answer = scripted[0].answer;
        delay = scripted[0].delay;
        void'(scripted.pop_front());
      end else begin
        pick = $urandom_range(99);
        if (pick < miss_pct) answer = ANSWER_MISS;
        else if (pick < miss_pct + nack_pct) answer = ANSWER_NACK;
        else if (pick < miss_pct + nack_pct + error_pct) answer = ANSWER_ERROR;
        else answer = ANSWER_HIT;
      end
      answered_kind = answer;
      answered_chunk = req_chunk;
      case (answer)
        ANSWER_HIT: begin
          rsp_hit = 1;
          for (int k = 0; k < 4; k++) rsp_data[32*k+:32] = word_at((req_chunk << 4) + 4 * k);
          hits++;
        end
        ANSWER_MISS: begin
          rsp_miss = 1;
          schedule_refill(req_chunk >> 2, delay);
          misses++;
        end
        ANSWER_NACK: begin
          rsp_nack = 1;
          nacks++;
        end
        default: begin
          rsp_error = 1;
          error_chunk[req_chunk] = 1;
          errors++;
        end
      endcase
      req_pending = 0;
    end

    if (stray_pct > 0 && $urandom_range(99) < stray_pct)
      schedule_refill(longint'($urandom_range(255)) + (CODE_BASE >> 6), 0);

    // one notification a cycle, the oldest due first
    foreach (refills[i]) begin
      if (refills[i].due <= cycle) begin
        refill_valid = 1;
        refill_line = refills[i].line[PC_W-7:0];
        refills.delete(i);
        refills_sent++;
        break;
      end
    end
  endfunction

  // outputs of the cycle, late in the cycle
  function automatic bit sample(output string problem);
    problem = "";
    if (pf_valid === 1'b1) begin
      hints++;
      if ($isunknown(pf_line)) problem = "prefetch hint with an unknown line";
      else begin
        if (hinted && !fixed_since_hint && pf_line == last_hint)
          problem = $sformatf("prefetch hint of line %h twice in a row", pf_line);
        hinted = 1;
        fixed_since_hint = 0;
        last_hint = pf_line;
        if (pf_refill_pct > 0 && $urandom_range(99) < pf_refill_pct)
          schedule_refill(longint'(pf_line), $urandom_range(refill_max, refill_min));
      end
    end else if (pf_valid !== 1'b0) problem = "prefetch valid unknown";
    if (req_valid === 1'b1) begin
      if ($isunknown(req_addr)) begin
        problem = "cache request with an unknown address";
        return 0;
      end
      req_pending = 1;
      req_chunk = longint'(req_addr);
      return 1;
    end
    if (req_valid !== 1'b0) problem = "cache request valid unknown";
    return 0;
  endfunction

endmodule
