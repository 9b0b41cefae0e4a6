// Shared testbench state: the op table, the register file and the cycle count
package rq_tb_pkg;
  import rq_rv_pkg::*;

  localparam int NUM_PORTS = 6;
  localparam int NUM_TAGS = 128;

  localparam bit [2:0] CLS_ALU = 3'd0;
  localparam bit [2:0] CLS_BRANCH = 3'd1;
  localparam bit [2:0] CLS_MUL = 3'd2;
  localparam bit [2:0] CLS_DIV = 3'd3;
  localparam bit [2:0] CLS_LOAD = 3'd4;
  localparam bit [2:0] CLS_STORE = 3'd5;

  // one program op as the front end sends it
  typedef struct {
    int prog;
    int trace;
    bit [2:0] cls;
    bit [4:0] rs1;
    bit [4:0] rs2;
    bit [4:0] rd;
    bit mispredict;
    bit miss;
    int div_latency;
    int delay;
    bit ckpt_fixed;
    bit [3:0] ckpt_tag;
    bit has_value;
    longint unsigned value;
  } prog_op_t;

  // one dispatched op and what the model knows of it
  typedef struct {
    int uid;
    prog_op_t p;
    bit wrong;
    bit [15:0] mask;
    bit [3:0] ckpt;
    bit [63:0] payload;
    int disp;
    bit reported;
    bit [6:0] new_tag;
    bit [6:0] old_tag;
    bit [6:0] src_tag[2];
    int producer[2];
    bit killed;
    int issues;
    int live_issue;
    int issue_cycle;
    int issue_port;
    int effective;
    int shadow_end;
    int spec[$];
    bit port_killed;
    bit completed;
    bit resolved;
    bit committed;
  } op_t;

  op_t ops[int];
  int uid_of_payload[longint unsigned];
  int cycle;
  longint unsigned regfile[NUM_TAGS];
  bit spike_mode;
  rv_rec_t trace[$];
  bit inflight[int];
  int returning[int];
  int tag_slack;
  int tb_errors;

  function automatic void tb_error(string what);
    tb_errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  function automatic longint unsigned mix64(longint unsigned a, longint unsigned b,
                                            longint unsigned c);
    longint unsigned x;
    x = a * 64'h9e3779b97f4a7c15 ^ (b + 64'h632be59bd9b4e019) ^ (c * 64'hc2b2ae3d27d4eb4f);
    x = (x ^ (x >> 31)) * 64'hbf58476d1ce4e5b9;
    x = (x ^ (x >> 29)) * 64'h94d049bb133111eb;
    return x ^ (x >> 32);
  endfunction

  // an issue record is still good if no kill of any kind has reached it
  function automatic bit issue_alive(int uid, int issue_no);
    if (!ops.exists(uid)) return 0;
    return !ops[uid].killed && ops[uid].live_issue == issue_no;
  endfunction

  function automatic int port_allowed(bit [2:0] cls, int port);
    case (cls)
      CLS_ALU: return port <= 3;
      CLS_BRANCH: return port == 2;
      CLS_MUL, CLS_DIV: return port == 3;
      CLS_LOAD: return port == 4;
      CLS_STORE: return port == 5;
      default: return 0;
    endcase
  endfunction

endpackage
