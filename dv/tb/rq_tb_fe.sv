// Front end: program stream, checkpoint tags, wrong-path ops after a mispredict
module rq_tb_fe (
    input bit clk,
    input bit disp_ready,
    output bit [3:0] disp_valid,
    output bit [11:0] disp_class,
    output bit [19:0] disp_rs1,
    output bit [19:0] disp_rs2,
    output bit [19:0] disp_rd,
    output bit [63:0] disp_mask,
    output bit [15:0] disp_ckpt,
    output bit [255:0] disp_payload
);
  import rq_tb_pkg::*;

  // knobs set by the test
  string mode = "random";
  int slots_min = 1;
  int slots_max = 4;
  int idle_pct = 10;
  int branch_pct = 10;
  int mispredict_pct = 20;
  int miss_pct = 10;
  int wrong_path_pct = 100;
  int reg_lo = 1;
  int reg_hi = 8;
  int src_hi = 0;
  bit stop = 0;
  int prog_limit = -1;
  bit keep_on_mispredict = 1;
  int kept_bundles;

  // program and its architectural values
  prog_op_t prog[$];
  longint unsigned values[32];
  int next_prog;
  int committed_prog;
  int next_uid = 1;

  // checkpoint tags
  bit [15:0] ckpt_live;
  bit [15:0] ckpt_mask[16];
  int ckpt_prog[16];
  bit wrong_mode;
  prog_op_t wrong_script[$];

  // bundle on the dispatch port
  op_t held[$];
  int wait_cycles;
  int last_transfer;

  function automatic int rand_range(int lo, int hi);
    return lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  function automatic bit [4:0] rand_reg();
    return 5'(rand_range(reg_lo, reg_hi));
  endfunction

  // sources may also read registers that are never written
  function automatic bit [4:0] rand_src();
    return 5'(rand_range(reg_lo, src_hi > reg_hi ? src_hi : reg_hi));
  endfunction

  // generated program op, before its value
  function automatic prog_op_t gen_random(int index);
    prog_op_t op;
    int roll;
    op = '{default: 0};
    op.prog = index;
    op.trace = -1;
    op.div_latency = rand_range(2, 12);
    roll = $urandom % 100;
    if (roll < branch_pct) op.cls = CLS_BRANCH;
    else if (roll < branch_pct + 10) op.cls = CLS_LOAD;
    else if (roll < branch_pct + 16) op.cls = CLS_STORE;
    else if (roll < branch_pct + 22) op.cls = CLS_MUL;
    else if (roll < branch_pct + 25) op.cls = CLS_DIV;
    else op.cls = CLS_ALU;
    op.rs1 = chance(10) ? 5'd0 : rand_src();
    op.rs2 = (op.cls == CLS_LOAD || chance(30)) ? 5'd0 : rand_src();
    op.rd = (op.cls == CLS_STORE || (op.cls == CLS_BRANCH && chance(70)) || chance(5)) ?
        5'd0 : rand_reg();
    op.mispredict = op.cls == CLS_BRANCH && chance(mispredict_pct);
    op.miss = op.cls == CLS_LOAD && chance(miss_pct);
    return op;
  endfunction

  function automatic prog_op_t gen_mode(int index);
    prog_op_t op;
    int roll;
    op = '{default: 0};
    op.prog = index;
    op.trace = -1;
    op.div_latency = 2;
    case (mode)
      "chain": begin
        op.cls = CLS_ALU;
        op.rs1 = 5'd5;
        op.rd = 5'd5;
      end
      "mix": begin
        roll = $urandom % 8;
        op.cls = roll < 4 ? CLS_ALU : roll == 4 ? CLS_BRANCH : roll == 5 ? CLS_MUL :
            roll == 6 ? CLS_LOAD : CLS_STORE;
        op.rs1 = 5'(rand_range(1, 15));
        op.rs2 = op.cls == CLS_LOAD ? 5'd0 : 5'(rand_range(1, 15));
        op.rd = (op.cls == CLS_BRANCH || op.cls == CLS_STORE) ? 5'd0 : 5'(rand_range(16, 31));
      end
      "same_rd": begin
        op = gen_random(index);
        if (op.cls == CLS_STORE || op.cls == CLS_BRANCH) op.cls = CLS_ALU;
        op.rd = 5'(reg_lo + ((index / 4) % (reg_hi - reg_lo + 1)));
        op.mispredict = 0;
        op.miss = 0;
      end
      default: op = gen_random(index);
    endcase
    return op;
  endfunction

  // value of a program op, in program order
  function automatic void fill_value(ref prog_op_t op);
    longint unsigned v1, v2;
    v1 = values[op.rs1];
    v2 = values[op.rs2];
    if (op.rd == 0 || op.cls == CLS_STORE) begin
      op.has_value = 0;
      return;
    end
    if (!spike_mode) op.value = mix64(longint'(op.prog), v1, v2);
    op.has_value = 1;
    values[op.rd] = op.value;
  endfunction

  function automatic void append(prog_op_t op);
    op.prog = prog.size();
    fill_value(op);
    prog.push_back(op);
  endfunction

  function automatic bit prog_op_at(int index, output prog_op_t op);
    while (prog.size() <= index) begin
      if (spike_mode || mode == "script") return 0;
      if (prog_limit >= 0 && prog.size() >= prog_limit) return 0;
      append(gen_mode(prog.size()));
    end
    op = prog[index];
    return 1;
  endfunction

  function automatic prog_op_t gen_wrong();
    prog_op_t op;
    if (wrong_script.size() != 0) begin
      op = wrong_script.pop_front();
      op.prog = -1;
      op.mispredict = 0;
      op.has_value = 0;
      return op;
    end
    op = gen_random(-1);
    op.prog = -1;
    op.rs1 = 5'(rand_range(0, 31));
    op.rs2 = op.cls == CLS_LOAD ? 5'd0 : 5'(rand_range(0, 31));
    if (op.rd != 0) op.rd = 5'(rand_range(1, 31));
    op.mispredict = 0;
    op.has_value = 0;
    return op;
  endfunction

  function automatic int free_ckpt();
    int pick[$];
    for (int t = 0; t < 16; t++) if (!ckpt_live[t]) pick.push_back(t);
    if (pick.size() == 0) return -1;
    return pick[$urandom % pick.size()];
  endfunction

  function automatic bit [15:0] live_mask();
    return ckpt_live;
  endfunction

  // bundle for this cycle
  task automatic decide();
    int slots;
    prog_op_t pop;
    op_t op;
    int t;
    if (held.size() == 0 && !stop) begin
      slots = rand_range(slots_min, slots_max);
      if (wait_cycles > 0) wait_cycles--;
      else if (!chance(idle_pct)) begin
        for (int s = 0; s < slots; s++) begin
          if (wrong_mode) begin
            if (wrong_script.size() != 0 && wrong_script[0].delay > 0 &&
                (s > 0 || cycle - last_transfer <= wrong_script[0].delay))
              break;
            pop = gen_wrong();
          end else begin
            if (!prog_op_at(next_prog, pop)) break;
            if (pop.delay > 0 && (s > 0 || cycle - last_transfer <= pop.delay)) break;
          end
          op = '{default: 0, spec: '{}};
          op.p = pop;
          op.wrong = wrong_mode;
          op.uid = next_uid++;
          op.mask = live_mask();
          op.producer = '{-1, -1};
          op.live_issue = -1;
          op.effective = -1;
          op.shadow_end = -1;
          if (pop.cls == CLS_BRANCH) begin
            t = free_ckpt();
            if (pop.ckpt_fixed) t = ckpt_live[pop.ckpt_tag] ? -1 : int'(pop.ckpt_tag);
            if (t < 0) begin
              if (wrong_mode) wrong_script.push_front(pop);
              next_uid--;
              break;
            end
            op.ckpt = 4'(t);
            ckpt_live[t] = 1;
            ckpt_mask[t] = op.mask;
            ckpt_prog[t] = pop.prog;
          end else op.ckpt = 4'($urandom);
          if (spike_mode && !op.wrong) op.payload = 64'(pop.trace);
          else if (spike_mode) op.payload = {1'b1, 63'(op.uid)};
          else op.payload = 64'(op.uid);
          held.push_back(op);
          if (!wrong_mode) next_prog++;
          if (pop.cls == CLS_BRANCH && pop.mispredict && !wrong_mode && chance(wrong_path_pct))
            wrong_mode = 1;
        end
      end
    end
    drive();
  endtask

  task automatic drive();
    disp_valid = '0;
    disp_class = '0;
    disp_rs1 = '0;
    disp_rs2 = '0;
    disp_rd = '0;
    disp_mask = '0;
    disp_ckpt = '0;
    disp_payload = '0;
    foreach (held[s]) begin
      disp_valid[s] = 1;
      disp_class[s*3+:3] = held[s].p.cls;
      disp_rs1[s*5+:5] = held[s].p.rs1;
      disp_rs2[s*5+:5] = held[s].p.rs2;
      disp_rd[s*5+:5] = held[s].p.rd;
      disp_mask[s*16+:16] = held[s].mask;
      disp_ckpt[s*4+:4] = held[s].ckpt;
      disp_payload[s*64+:64] = held[s].payload;
    end
  endtask

  // the bundle moved in this cycle; its ops join the op table
  task automatic transferred(output int uids[$]);
    uids = {};
    foreach (held[s]) begin
      held[s].disp = cycle;
      ops[held[s].uid] = held[s];
      uid_of_payload[held[s].payload] = held[s].uid;
      uids.push_back(held[s].uid);
    end
    held = {};
    last_transfer = cycle;
  endtask

  task automatic resolve(int t, bit mispredict);
    if (!mispredict) begin
      foreach (held[s]) held[s].mask[t] = 0;
      for (int b = 0; b < 16; b++) ckpt_mask[b][t] = 0;
      ckpt_live[t] = 0;
      return;
    end
    next_prog = ckpt_prog[t] + 1;
    wrong_mode = 0;
    wrong_script = {};
    for (int b = 0; b < 16; b++) if (ckpt_live[b] && ckpt_mask[b][t]) ckpt_live[b] = 0;
    ckpt_live[t] = 0;
    held = {};
    // A bundle that transferred in the mispredict cycle stays on the pins, so the block sees it.
    if (keep_on_mispredict && last_transfer == cycle) kept_bundles++;
    else drive();
  endtask

  task automatic restart(int from_prog);
    next_prog = from_prog;
    wrong_mode = 0;
    wrong_script = {};
    ckpt_live = '0;
    held = {};
    wait_cycles = 0;
    drive();
  endtask

  // fresh program values from the reset map
  task automatic init_values();
    for (int r = 0; r < 32; r++) values[r] = r == 0 ? 0 : regfile[96+r];
  endtask

endmodule
