// Directed tests for cover points that the other tests leave open, included in tb_fe

string cover_names[$];
int cover_start[$];

// Each test names the points it was written for and fails when one of them
// was not hit during the run.
// The cover points are bound into the RTL units, so a netlist has none, and
// these tests fail there rather than pass unchecked.
`ifdef RQ_GATE_LEVEL
function automatic void cover_begin(string names[$]);
  cover_names = names;
endfunction

function automatic void cover_end();
  dir_fail("cover points are not available on a netlist");
endfunction
`else
function automatic void cover_begin(string names[$]);
  cover_names = names;
  cover_start.delete();
  foreach (names[i]) cover_start.push_back(u_dut.u_cover_points.hits_of(names[i]));
endfunction

function automatic void cover_end();
  foreach (cover_names[i]) begin
    int hits = u_dut.u_cover_points.hits_of(cover_names[i]) - cover_start[i];
    $display("MEASURE %s %0d", cover_names[i], hits);
    if (hits == 0) dir_fail($sformatf("%s not hit", cover_names[i]));
  end
endfunction
`endif

// Functions in BTB sets of their own, each entered by a call and left by a
// return and call (jalr x5, 0(x1)) back to its caller, which returns into
// the function through x5. The function then jumps back to the main loop.
function automatic void gen_retcall(int functions, int count);
  int top;
  int fn[$];
  int resume[$];
  longint unsigned base = CODE_BASE + 64'h4_0000;
  prog = new();
  for (int f = 0; f < functions; f++) begin
    fn.push_back(prog.new_label());
    resume.push_back(prog.new_label());
  end

  top = prog.here();
  for (int f = 0; f < functions; f++) begin
    prog.fillers($urandom_range(2));
    prog.jal(5'd1, fn[f]);
    prog.fillers($urandom_range(2));
    prog.emit(enc_jalr(5'd0, 5'd5, 12'd0));
    prog.place(resume[f]);
  end
  prog.fillers(1);
  prog.always_taken(top);

  for (int f = 0; f < functions; f++) begin
    prog.pc = base + 64'h440 * f;
    prog.place(fn[f]);
    prog.fillers($urandom_range(3));
    prog.emit(enc_jalr(5'd5, 5'd1, 12'd0));
    prog.fillers($urandom_range(2));
    prog.jal(5'd0, resume[f]);
  end
  prog.resolve();
  prog.walk(CODE_BASE, count);
endfunction

task automatic test_cover_retcall();
  gen_retcall(8, 6000);
  dir_backend(100, 2, 3, 1, 4);
  cover_begin('{"cover_pred_retcall", "cover_train_retcall", "cover_ras_fix_poppush"});
  dir_start(100000, 0, 0);
  dir_finish();
  cover_end();
endtask

// Indirect calls (jalr x1, 0(x6)) from the main loop, one function each,
// with the function's return at a random slot.
function automatic void gen_icall(int functions, int count);
  int top;
  int fn[$];
  longint unsigned base = CODE_BASE + 64'h8_0000;
  prog = new();
  for (int f = 0; f < functions; f++) fn.push_back(prog.new_label());

  top = prog.here();
  for (int f = 0; f < functions; f++) begin
    prog.fillers($urandom_range(2));
    prog.jalr(5'd1, 5'd6, TARGET_CYCLE, '{fn[f]});
  end
  prog.fillers(1);
  prog.always_taken(top);

  for (int f = 0; f < functions; f++) begin
    prog.pc = base + 64'h440 * f;
    prog.place(fn[f]);
    prog.fillers($urandom_range(3));
    prog.ret();
  end
  prog.resolve();
  prog.walk(CODE_BASE, count);
endfunction

task automatic test_cover_icall();
  gen_icall(8, 6000);
  dir_backend(100, 2, 3, 1, 4);
  cover_begin('{"cover_pred_icall", "cover_train_icall"});
  dir_start(100000, 0, 0);
  dir_finish();
  cover_end();
endtask

// Useful bits of one TAGE row in every table, then allocations that fail.
// A chain of always-taken branches, one a block, fills the history with
// ones, so the blocks that follow it are indexed with one history. An
// indirect jump at the end of the chain picks the next of a list of blocks
// whose chunks give the same row in T1 to T4 (row bits c[7:0] ^ c[15:8]
// kept, BTB set c[7:0] moved) and different tags (c[23:16]). Each of the
// first blocks holds an always-taken branch and is visited four times in a
// row, which leaves it a useful entry in one table. Then a block with a
// random branch at the same slot is visited 300 times. Its wrong
// predictions find no entry without a useful bit, so the tick climbs to 127
// and every useful bit is cleared. The blocks are a megabyte or more from
// the chain, out of reach of a JAL, so they go back by indirect jumps.
function automatic void gen_useful_clear(int setters, int victims, int chain, int count);
  int top;
  int chain_label[$];
  int item[$];
  int targets[$];
  longint unsigned chunk;
  prog = new();
  for (int i = 0; i <= chain; i++) chain_label.push_back(prog.new_label());
  for (int n = 0; n <= setters; n++) item.push_back(prog.new_label());

  top = chain_label[0];
  for (int i = 0; i < chain; i++) begin
    prog.place(chain_label[i]);
    prog.always_taken(chain_label[i+1]);
    prog.align_to(prog.pc + 12);
  end
  prog.place(chain_label[chain]);
  for (int n = 1; n <= setters; n++) repeat (4) targets.push_back(item[n]);
  repeat (victims) targets.push_back(item[0]);
  prog.jalr(5'd0, 5'd6, TARGET_CYCLE, targets);

  for (int n = 0; n <= setters; n++) begin
    int next = prog.new_label();
    chunk = (CODE_BASE >> 4) + 64'hA5;
    chunk = chunk ^ (longint'(n + 1) << 16) ^ (longint'(n + 1) << 8) ^ longint'(n + 1);
    prog.pc = chunk << 4;
    prog.place(item[n]);
    if (n == 0) prog.cond(next, COND_RANDOM, 50, 0);
    else prog.always_taken(next);
    prog.jalr(5'd0, 5'd6, TARGET_CYCLE, '{top});
    prog.place(next);
    prog.jalr(5'd0, 5'd6, TARGET_CYCLE, '{top});
  end
  prog.resolve();
  prog.walk(CODE_BASE, count);
endfunction

task automatic test_cover_useful_clear();
  gen_useful_clear(6, 300, 66, 40000);
  dir_backend(100, 2, 3, 1, 4);
  cover_begin('{"cover_tage_alloc_fail", "cover_tage_tick_clear"});
  dir_start(400000, 0, 0);
  dir_finish();
  cover_end();
endtask

task automatic run_cover(string name, output bit found);
  found = 1;
  case (name)
    "cover_retcall": test_cover_retcall();
    "cover_icall": test_cover_icall();
    "cover_useful_clear": test_cover_useful_clear();
    default: found = 0;
  endcase
endtask
