// Fetch front end testbench: memory image, encodings, program builder and path oracle
package rq_fe_tb_pkg;

  // top parameters at their defaults
  localparam int PC_W = 40;
  localparam int ID_W = 5;
  localparam int FTQ_ENTRIES = 32;
  localparam int T0_ROWS = 1024;
  localparam int RAS_ENTRIES = 16;
  localparam longint unsigned PC_MASK = (64'd1 << PC_W) - 1;
  localparam longint unsigned CODE_BASE = 64'h8000_0000;

  localparam bit [6:0] OPC_BRANCH = 7'b1100011;
  localparam bit [6:0] OPC_JAL = 7'b1101111;
  localparam bit [6:0] OPC_JALR = 7'b1100111;

  // branch types of the interface
  localparam int BR_NONE = 0;
  localparam int BR_COND = 1;
  localparam int BR_JUMP = 2;
  localparam int BR_CALL = 3;
  localparam int BR_RET = 4;
  localparam int BR_IJUMP = 5;
  localparam int BR_ICALL = 6;
  localparam int BR_RETCALL = 7;

  // scripted branch behaviour
  localparam int COND_PATTERN = 1;
  localparam int COND_LOOP = 2;
  localparam int COND_RANDOM = 3;
  localparam int TARGET_CYCLE = 0;
  localparam int TARGET_RANDOM = 1;

  // memory image, by word address
  bit [31:0] mem[longint unsigned];
  bit [31:0] mem_default = 32'h0000_0013;

  // path oracle: instruction i of the correct path, with the return-stack
  // depth before it; entry path_len, when present, gives the last one's next PC
  longint unsigned path_pc[$];
  bit [31:0] path_word[$];
  int path_depth[$];
  int path_len;

  // chunks the cache answered with an error, by chunk address
  int error_chunk[longint unsigned];

  function automatic bit [31:0] word_at(longint unsigned pc);
    longint unsigned addr = pc >> 2;
    if (mem.exists(addr)) return mem[addr];
    return mem_default;
  endfunction

  function automatic bit out_of_range(longint unsigned pc);
    return (pc >> PC_W) != 0;
  endfunction

  function automatic bit path_has_next(int idx);
    return idx + 1 < path_pc.size();
  endfunction

  function automatic void path_clear();
    path_pc.delete();
    path_word.delete();
    path_depth.delete();
    path_len = 0;
  endfunction

  // decoding

  function automatic bit is_link(bit [4:0] r);
    return r == 5'd1 || r == 5'd5;
  endfunction

  function automatic int br_type(bit [31:0] word);
    bit [4:0] rd = word[11:7];
    bit [4:0] rs1 = word[19:15];
    case (word[6:0])
      OPC_BRANCH: return BR_COND;
      OPC_JAL: return is_link(rd) ? BR_CALL : BR_JUMP;
      OPC_JALR: begin
        if (!is_link(rd) && is_link(rs1)) return BR_RET;
        if (!is_link(rd) && !is_link(rs1)) return BR_IJUMP;
        if (!is_link(rs1) || rs1 == rd) return BR_ICALL;
        return BR_RETCALL;
      end
      default: return BR_NONE;
    endcase
  endfunction

  function automatic longint signed imm_b(bit [31:0] w);
    bit [12:0] imm = {w[31], w[7], w[30:25], w[11:8], 1'b0};
    return longint'(signed'(imm));
  endfunction

  function automatic longint signed imm_j(bit [31:0] w);
    bit [20:0] imm = {w[31], w[19:12], w[20], w[30:21], 1'b0};
    return longint'(signed'(imm));
  endfunction

  // encoding

  function automatic bit [31:0] enc_branch(bit [2:0] funct3, bit [4:0] rs1, bit [4:0] rs2, longint signed offset);
    bit [12:0] imm = offset[12:0];
    return {imm[12], imm[10:5], rs2, rs1, funct3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  function automatic bit [31:0] enc_jal(bit [4:0] rd, longint signed offset);
    bit [20:0] imm = offset[20:0];
    return {imm[20], imm[10:1], imm[11], imm[19:12], rd, OPC_JAL};
  endfunction

  function automatic bit [31:0] enc_jalr(bit [4:0] rd, bit [4:0] rs1, bit [11:0] imm);
    return {imm, rs1, 3'b000, rd, OPC_JALR};
  endfunction

  // A filler word is any non-control instruction: ALU, multiply, load, store.
  function automatic bit [31:0] enc_filler();
    bit [4:0] rd = 5'($urandom_range(31, 6));
    bit [4:0] rs1 = 5'($urandom_range(31, 0));
    bit [4:0] rs2 = 5'($urandom_range(31, 0));
    bit [11:0] imm = 12'($urandom);
    case ($urandom_range(5))
      0: return {imm, rs1, 3'b000, rd, 7'b0010011};
      1: return {7'b0000000, rs2, rs1, 3'b000, rd, 7'b0110011};
      2: return {7'b0000001, rs2, rs1, 3'b000, rd, 7'b0110011};
      3: return {imm[11:0], rs1[4:0], 3'(0), rd, 7'b0110111};
      4: return {imm, rs1, 3'b011, rd, 7'b0000011};
      default: return {imm[11:5], rs2, rs1, 3'b011, imm[4:0], 7'b0100011};
    endcase
  endfunction

  // The objcopy Verilog hex format: "@<byte address>" lines, then bytes.
  function automatic int load_hex(string path);
    int fd;
    string line;
    longint unsigned addr;
    int words;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    addr = 0;
    words = 0;
    while ($fgets(line, fd)) begin
      if (line.len() == 0) continue;
      if (line[0] == "@") begin
        void'($sscanf(line, "@%h", addr));
        continue;
      end
      for (int i = 0; i + 1 < line.len(); i++) begin
        int high = hex_digit(line[i]);
        int low = hex_digit(line[i+1]);
        if (high >= 0 && low >= 0) begin
          longint unsigned word_addr = addr >> 2;
          bit [31:0] word = mem.exists(word_addr) ? mem[word_addr] : 32'd0;
          word[8*addr[1:0]+:8] = 8'(high * 16 + low);
          if (!mem.exists(word_addr)) words++;
          mem[word_addr] = word;
          addr++;
          i++;
        end
      end
    end
    $fclose(fd);
    return words;
  endfunction

  function automatic int hex_digit(byte c);
    if (c >= "0" && c <= "9") return c - "0";
    if (c >= "a" && c <= "f") return c - "a" + 10;
    if (c >= "A" && c <= "F") return c - "A" + 10;
    return -1;
  endfunction

  // A program trace: "R" register lines, then "<pc> <insn> <rd> <rd_val> <mem_addr>".
  function automatic int load_trace(string path);
    int fd;
    string line;
    longint unsigned pc;
    bit [31:0] insn;
    fd = $fopen(path, "r");
    if (fd == 0) return -1;
    path_clear();
    while ($fgets(line, fd)) begin
      if (line.len() < 2 || line[0] == "R") continue;
      if ($sscanf(line, "%h %h", pc, insn) != 2) begin
        $fclose(fd);
        return -1;
      end
      path_pc.push_back(pc);
      path_word.push_back(insn);
      path_depth.push_back(0);
    end
    $fclose(fd);
    path_len = path_pc.size();
    return path_len;
  endfunction

  // Generated programs: code is emitted at pc, targets are labels resolved
  // at the end, and every branch and indirect jump has a script that the
  // oracle walk follows.
  class rq_fe_prog;
    longint unsigned pc;
    longint unsigned label_pc[int];
    int labels;

    // fixups of forward references
    longint unsigned fix_at[$];
    int fix_label[$];

    // scripts by branch PC
    int cond_mode[longint unsigned];
    bit [63:0] cond_bits[longint unsigned];
    int cond_period[longint unsigned];
    int target_mode[longint unsigned];
    int target_label[longint unsigned][$];
    int exec_count[longint unsigned];

    // where an out-of-range PC traps to
    int trap_label;

    function new(longint unsigned base = CODE_BASE);
      pc = base;
      labels = 0;
    endfunction

    function int new_label();
      labels++;
      return labels;
    endfunction

    function void place(int label);
      label_pc[label] = pc;
    endfunction

    function int here();
      int label = new_label();
      place(label);
      return label;
    endfunction

    function void emit(bit [31:0] word);
      mem[pc>>2] = word;
      pc += 4;
    endfunction

    function void fillers(int count);
      repeat (count) emit(enc_filler());
    endfunction

    // moves the emit point to an address, filling the gap
    function void align_to(longint unsigned target);
      while (pc < target) emit(enc_filler());
    endfunction

    function void refer(int label);
      fix_at.push_back(pc);
      fix_label.push_back(label);
    endfunction

    // conditional branch with its script; the registers only vary the word
    function void cond(int label, int mode, int period, bit [63:0] bits);
      cond_mode[pc] = mode;
      cond_period[pc] = period;
      cond_bits[pc] = bits;
      refer(label);
      emit(enc_branch(3'($urandom_range(7, 4)), 5'($urandom_range(31, 6)), 5'($urandom_range(31, 6)), 0));
    endfunction

    // always taken, and so in real semantics too
    function void always_taken(int label);
      refer(label);
      emit(enc_branch(3'b000, 5'd0, 5'd0, 0));
    endfunction

    function void jal(bit [4:0] rd, int label);
      refer(label);
      emit(enc_jal(rd, 0));
    endfunction

    function void jalr(bit [4:0] rd, bit [4:0] rs1, int mode, int targets[$]);
      target_mode[pc] = mode;
      target_label[pc] = targets;
      emit(enc_jalr(rd, rs1, 12'($urandom)));
    endfunction

    function void ret();
      emit(enc_jalr(5'd0, 5'd1, 12'd0));
    endfunction

    function void resolve();
      foreach (fix_at[i]) begin
        longint unsigned at = fix_at[i];
        longint signed offset = longint'(label_pc[fix_label[i]]) - longint'(at);
        bit [31:0] word = mem[at>>2];
        if (word[6:0] == OPC_JAL) mem[at>>2] = enc_jal(word[11:7], offset);
        else mem[at>>2] = enc_branch(word[14:12], word[19:15], word[24:20], offset);
      end
      fix_at.delete();
      fix_label.delete();
    endfunction

    function bit cond_outcome(longint unsigned at, bit [31:0] word);
      int count;
      if (!cond_mode.exists(at)) return word[14:12] == 3'b000 && word[19:15] == word[24:20];
      count = exec_count.exists(at) ? exec_count[at] : 0;
      exec_count[at] = count + 1;
      case (cond_mode[at])
        COND_PATTERN: return cond_bits[at][count%cond_period[at]];
        COND_LOOP: return (count % cond_period[at]) != cond_period[at] - 1;
        default: return $urandom_range(99) < cond_period[at];
      endcase
    endfunction

    function longint unsigned jump_target(longint unsigned at);
      int count;
      int pick;
      count = exec_count.exists(at) ? exec_count[at] : 0;
      exec_count[at] = count + 1;
      if (target_mode[at] == TARGET_CYCLE) pick = count % target_label[at].size();
      else pick = $urandom_range(target_label[at].size() - 1);
      return label_pc[target_label[at][pick]];
    endfunction

    // Walks the program from entry for count instructions, or until stop_pc.
    function void walk(longint unsigned entry, int count, longint unsigned stop_pc = 0);
      longint unsigned at = entry;
      longint unsigned calls[$];
      path_clear();
      exec_count.delete();
      for (int i = 0; i <= count; i++) begin
        bit [31:0] word = word_at(at);
        longint unsigned next;
        path_pc.push_back(at);
        path_word.push_back(word);
        path_depth.push_back(calls.size());
        if (i == count || (stop_pc != 0 && at == stop_pc)) begin
          path_len = i;
          break;
        end
        next = at + 4;
        if (out_of_range(at)) begin
          path_word[i] = 32'd0;
          at = label_pc[trap_label];
          continue;
        end
        case (br_type(word))
          BR_COND: if (cond_outcome(at, word)) next = at + imm_b(word);
          BR_JUMP: next = at + imm_j(word);
          BR_CALL: begin
            calls.push_back(at + 4);
            next = at + imm_j(word);
          end
          BR_RET: begin
            if (calls.size() == 0) $fatal(1, "generated program returns with an empty stack at %h", at);
            next = calls.pop_back();
          end
          BR_IJUMP: next = jump_target(at);
          BR_ICALL: begin
            calls.push_back(at + 4);
            next = jump_target(at);
          end
          BR_RETCALL: begin
            if (calls.size() == 0) $fatal(1, "generated program returns with an empty stack at %h", at);
            next = calls.pop_back();
            calls.push_back(at + 4);
          end
          default: ;
        endcase
        at = next;
      end
    endfunction
  endclass

endpackage
