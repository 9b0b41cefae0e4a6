// Generated programs and their oracle walks, included in tb_fe

rq_fe_prog prog;

// straight-line code
function automatic void gen_stream(int count);
  prog = new();
  prog.fillers(count + 8);
  prog.walk(CODE_BASE, count);
endfunction

// two full chunks ending in a taken branch
function automatic void gen_loop(int count);
  int top;
  prog = new();
  top = prog.here();
  prog.fillers(7);
  prog.always_taken(top);
  prog.resolve();
  prog.walk(CODE_BASE, count);
endfunction

// A ring of full-chunk blocks, each ending in a JAL to the next, with more
// blocks than the micro-BTB has entries, so every one misses it. Blocks sit
// five chunks apart, in different BTB sets.
function automatic void gen_ring(int blocks, int laps);
  int heads[$];
  prog = new();
  for (int b = 0; b < blocks; b++) heads.push_back(prog.new_label());
  for (int b = 0; b < blocks; b++) begin
    prog.align_to(CODE_BASE + 80 * b);
    prog.place(heads[b]);
    prog.fillers(3);
    prog.jal(5'd0, heads[(b+1)%blocks]);
  end
  prog.resolve();
  prog.walk(CODE_BASE, 4 * blocks * laps);
endfunction

// A pattern of exactly this period, neither all taken nor all not taken.
function automatic bit [63:0] make_pattern(int period);
  bit [63:0] bits;
  bit periodic;
  forever begin
    bits = {$urandom, $urandom};
    for (int i = period; i < 64; i++) bits[i] = bits[i%period];
    periodic = 0;
    for (int d = 1; d < period; d++) begin
      if (period % d == 0) begin
        bit same = 1;
        for (int i = 0; i < period; i++) if (bits[i] != bits[i%d]) same = 0;
        if (same) periodic = 1;
      end
    end
    if (!periodic) return bits;
  end
endfunction

// One loop per period, each running its pattern branch for trips
// iterations, then falling into the next loop. Returns the branch PCs.
function automatic void gen_patterns(int periods[$], int trips, ref longint unsigned branch_pc[$]);
  int top;
  int skip;
  int done_label;
  prog = new();
  branch_pc.delete();
  foreach (periods[p]) begin
    prog.align_to(prog.pc + 4 * $urandom_range(7));
    top = prog.here();
    skip = prog.new_label();
    prog.fillers($urandom_range(3, 1));
    branch_pc.push_back(prog.pc);
    prog.cond(skip, COND_PATTERN, periods[p], make_pattern(periods[p]));
    prog.fillers($urandom_range(3, 1));
    prog.place(skip);
    prog.fillers($urandom_range(2, 0));
    prog.cond(top, COND_LOOP, trips, 0);
  end
  done_label = prog.here();
  prog.jal(5'd0, done_label);
  prog.resolve();
  prog.walk(CODE_BASE, 1 << 30, prog.label_pc[done_label]);
endfunction

// A call chain of the given depth, entered from a main loop. Every level
// has a random branch that either returns at once or first calls a leaf,
// so a mispredict of it leaves a wrong path that returns through one or
// more levels and then calls again.
function automatic void gen_calls(int depth, int laps_count);
  int entry[$];
  int back[$];
  int leaf;
  int top;
  int done_label;
  prog = new();
  for (int i = 0; i <= depth; i++) begin
    entry.push_back(prog.new_label());
    back.push_back(prog.new_label());
  end
  leaf = prog.new_label();

  top = prog.here();
  prog.fillers($urandom_range(2, 0));
  prog.jal(5'd1, entry[1]);
  prog.fillers($urandom_range(2, 1));
  prog.always_taken(top);

  for (int i = 1; i <= depth; i++) begin
    prog.align_to(prog.pc + 4 * $urandom_range(9));
    prog.place(entry[i]);
    prog.fillers($urandom_range(3, 1));
    if (i < depth) prog.jal(5'd1, entry[i+1]);
    prog.fillers($urandom_range(2, 0));
    prog.cond(back[i], COND_RANDOM, 50, 0);
    if (i < depth) prog.jal(5'd1, leaf);
    prog.fillers($urandom_range(2, 0));
    prog.place(back[i]);
    prog.ret();
  end

  prog.align_to(prog.pc + 4 * $urandom_range(5));
  prog.place(leaf);
  prog.fillers($urandom_range(3, 1));
  prog.ret();
  prog.resolve();
  prog.walk(CODE_BASE, laps_count * (12 * depth + 8));
endfunction

// A loop of random branches, a pattern and an indirect jump with random
// targets, for redirects of every kind of block.
function automatic void gen_branchy(int count);
  int top;
  int merge;
  int skip;
  int targets[$];
  prog = new();
  top = prog.here();
  for (int i = 0; i < 6; i++) begin
    skip = prog.new_label();
    prog.fillers($urandom_range(3, 0));
    prog.cond(skip, i % 3 == 0 ? COND_PATTERN : COND_RANDOM, i % 3 == 0 ? 5 : 30 + 10 * i,
              make_pattern(5));
    prog.fillers($urandom_range(5, 1));
    prog.place(skip);
  end
  merge = prog.new_label();
  for (int t = 0; t < 4; t++) targets.push_back(prog.new_label());
  prog.jalr(5'd0, 5'd6, TARGET_RANDOM, targets);
  foreach (targets[t]) begin
    prog.align_to(prog.pc + 4 * $urandom_range(6));
    prog.place(targets[t]);
    prog.fillers($urandom_range(4, 0));
    prog.jal(5'd0, merge);
  end
  prog.place(merge);
  prog.fillers($urandom_range(2, 0));
  prog.always_taken(top);
  prog.resolve();
  prog.walk(CODE_BASE, count);
endfunction

// Random programs: functions in a call tree up to max_depth deep, each a
// sequence of fillers, scripted branches, loops, calls, indirect calls,
// switches through indirect jumps and forward jumps.
int gen_functions;
int gen_entry[$];

function automatic void gen_random(int functions, int count);
  int top;
  prog = new();
  gen_functions = functions;
  gen_entry.delete();
  for (int f = 0; f <= functions; f++) gen_entry.push_back(prog.new_label());
  top = prog.here();
  gen_body(0, 0, 6);
  prog.jal(5'd0, top);
  for (int f = 1; f <= functions; f++) begin
    prog.align_to(prog.pc + 4 * $urandom_range(20));
    prog.place(gen_entry[f]);
    gen_body(f, 0, $urandom_range(5, 2));
    prog.ret();
  end
  prog.resolve();
  prog.walk(CODE_BASE, count);
endfunction

function automatic void gen_body(int f, int nest, int items);
  int label;
  int merge;
  int targets[$];
  int callee;
  int calls = 0;
  for (int item = 0; item < items; item++) begin
    int pick = $urandom_range(99);
    if (pick < 25) prog.fillers($urandom_range(5, 1));
    else if (pick < 45) begin
      label = prog.new_label();
      gen_cond(label);
      prog.fillers($urandom_range(6, 0));
      prog.place(label);
    end else if (pick < 57 && nest < 2) begin
      label = prog.here();
      gen_body(f, nest + 1, $urandom_range(3, 1));
      prog.cond(label, COND_LOOP, $urandom_range(6, 1), 0);
    end else if (pick < 75 && f < gen_functions && calls < 2) begin
      calls++;
      callee = $urandom_range(f + 2 > gen_functions ? gen_functions : f + 2, f + 1);
      if ($urandom_range(3) == 0) begin
        targets.delete();
        targets.push_back(gen_entry[callee]);
        targets.push_back(gen_entry[$urandom_range(gen_functions, f + 1)]);
        prog.jalr(5'd1, 5'd6, $urandom_range(1), targets);
      end else prog.jal(5'd1, gen_entry[callee]);
    end else if (pick < 87) begin
      targets.delete();
      merge = prog.new_label();
      for (int t = 0; t < $urandom_range(4, 2); t++) targets.push_back(prog.new_label());
      prog.jalr(5'd0, 5'd7, $urandom_range(1), targets);
      foreach (targets[t]) begin
        prog.align_to(prog.pc + 4 * $urandom_range(3));
        prog.place(targets[t]);
        prog.fillers($urandom_range(3, 0));
        prog.jal(5'd0, merge);
      end
      prog.place(merge);
    end else begin
      label = prog.new_label();
      prog.jal(5'd0, label);
      prog.fillers($urandom_range(5, 0));
      prog.place(label);
    end
  end
endfunction

function automatic void gen_cond(int label);
  case ($urandom_range(2))
    0: begin
      int period = $urandom_range(12, 2);
      prog.cond(label, COND_PATTERN, period, make_pattern(period));
    end
    1: prog.cond(label, COND_RANDOM, $urandom_range(95, 5), 0);
    default: prog.cond(label, COND_LOOP, $urandom_range(8, 2), 0);
  endcase
endfunction

// Out-of-range PCs on the correct path: the reset PC, an indirect jump's
// target, straight-line code running off the top of the range and a JAL
// whose target is past it. Each traps to a handler that goes back to the
// main loop.
function automatic void gen_range(int count);
  longint unsigned top_of_range = 64'd1 << PC_W;
  int top;
  int handler;
  int merge;
  int far_target;
  int run_off;
  int jal_off;
  int past;
  int reset_label;
  int targets[$];
  prog = new();
  handler = prog.new_label();
  merge = prog.new_label();
  far_target = prog.new_label();
  run_off = prog.new_label();
  jal_off = prog.new_label();
  past = prog.new_label();
  reset_label = prog.new_label();
  prog.trap_label = handler;
  prog.label_pc[far_target] = top_of_range + 64'h1230;
  prog.label_pc[past] = top_of_range + 64'h40;
  prog.label_pc[reset_label] = top_of_range | 64'h8000_0000;

  top = prog.here();
  prog.fillers($urandom_range(5, 1));
  for (int t = 0; t < 3; t++) targets.push_back(prog.new_label());
  prog.jalr(5'd0, 5'd7, TARGET_CYCLE, '{targets[0], far_target, targets[1], run_off, targets[2], jal_off});
  foreach (targets[t]) begin
    prog.align_to(prog.pc + 4 * $urandom_range(3));
    prog.place(targets[t]);
    prog.fillers($urandom_range(3, 0));
    prog.jal(5'd0, merge);
  end
  prog.place(merge);
  prog.fillers($urandom_range(3, 1));
  prog.always_taken(top);

  prog.align_to(prog.pc + 4 * $urandom_range(7));
  prog.place(handler);
  prog.fillers($urandom_range(3, 1));
  prog.jal(5'd0, top);
  prog.resolve();

  // the last chunks of the range
  prog.pc = top_of_range - 64'h60;
  prog.place(jal_off);
  prog.fillers(1);
  prog.jal(5'd0, past);
  prog.pc = top_of_range - 64'h28;
  prog.place(run_off);
  prog.fillers(10);
  prog.resolve();
  prog.walk(prog.label_pc[reset_label], count);
endfunction
