// RV64IM decode and execution models for the program tests
package rq_rv_pkg;

  typedef struct {
    longint unsigned pc;
    int unsigned insn;
    bit [4:0] rd;
    longint unsigned rd_val;
    longint unsigned mem_addr;
  } rv_rec_t;

  // op classes
  localparam bit [2:0] RV_ALU = 3'd0;
  localparam bit [2:0] RV_BRANCH = 3'd1;
  localparam bit [2:0] RV_MUL = 3'd2;
  localparam bit [2:0] RV_DIV = 3'd3;
  localparam bit [2:0] RV_LOAD = 3'd4;
  localparam bit [2:0] RV_STORE = 3'd5;

  // major opcodes
  localparam bit [6:0] RV_OPC_LOAD = 7'h03;
  localparam bit [6:0] RV_OPC_MISC_MEM = 7'h0f;
  localparam bit [6:0] RV_OPC_OP_IMM = 7'h13;
  localparam bit [6:0] RV_OPC_AUIPC = 7'h17;
  localparam bit [6:0] RV_OPC_OP_IMM_32 = 7'h1b;
  localparam bit [6:0] RV_OPC_STORE = 7'h23;
  localparam bit [6:0] RV_OPC_OP = 7'h33;
  localparam bit [6:0] RV_OPC_LUI = 7'h37;
  localparam bit [6:0] RV_OPC_OP_32 = 7'h3b;
  localparam bit [6:0] RV_OPC_BRANCH = 7'h63;
  localparam bit [6:0] RV_OPC_JALR = 7'h67;
  localparam bit [6:0] RV_OPC_JAL = 7'h6f;

  localparam bit [6:0] RV_FUNCT7_MULDIV = 7'h01;

  // immediates
  function automatic longint unsigned rv_imm_i(input int unsigned insn);
    bit [31:0] w = insn;
    return {{52{w[31]}}, w[31:20]};
  endfunction

  function automatic longint unsigned rv_imm_s(input int unsigned insn);
    bit [31:0] w = insn;
    return {{52{w[31]}}, w[31:25], w[11:7]};
  endfunction

  function automatic longint unsigned rv_imm_b(input int unsigned insn);
    bit [31:0] w = insn;
    return {{51{w[31]}}, w[31], w[7], w[30:25], w[11:8], 1'b0};
  endfunction

  function automatic longint unsigned rv_imm_u(input int unsigned insn);
    bit [31:0] w = insn;
    return {{32{w[31]}}, w[31:12], 12'b0};
  endfunction

  function automatic longint unsigned rv_imm_j(input int unsigned insn);
    bit [31:0] w = insn;
    return {{43{w[31]}}, w[31], w[19:12], w[20], w[30:21], 1'b0};
  endfunction

  function automatic longint unsigned rv_sext32(input bit [31:0] value);
    return {{32{value[31]}}, value};
  endfunction

  // trace file
  function automatic int rv_read_trace(input string path, ref rv_rec_t recs[$],
                                       ref longint unsigned init_regs[32]);
    int fd;
    int line_number;
    string line;
    rv_rec_t rec;
    longint unsigned pc;
    longint unsigned insn;
    int rd;
    longint unsigned rd_val;
    longint unsigned mem_addr;
    int reg_index;
    longint unsigned reg_value;

    recs.delete();
    foreach (init_regs[i]) init_regs[i] = 0;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("rv_read_trace: cannot open %s", path);
      return -1;
    end

    line_number = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      if (line.len() < 2) continue;

      if (line[0] == "R") begin
        if ($sscanf(
                line, "R %d %h", reg_index, reg_value
            ) != 2 || reg_index < 1 || reg_index > 31) begin
          $display("rv_read_trace: %s line %0d: bad register line", path, line_number);
          $fclose(fd);
          return -1;
        end
        init_regs[reg_index] = reg_value;
        continue;
      end

      if ($sscanf(
              line, "%h %h %d %h %h", pc, insn, rd, rd_val, mem_addr
          ) != 5 || insn[63:32] != 0 || rd < 0 || rd > 31) begin
        $display("rv_read_trace: %s line %0d: bad record", path, line_number);
        $fclose(fd);
        return -1;
      end
      rec.pc = pc;
      rec.insn = insn[31:0];
      rec.rd = rd[4:0];
      rec.rd_val = rd_val;
      rec.mem_addr = mem_addr;
      recs.push_back(rec);
    end

    $fclose(fd);
    return recs.size();
  endfunction

  // decode
  function automatic void rv_decode(input int unsigned insn, output bit [2:0] cls,
                                    output bit [4:0] rs1, output bit [4:0] rs2,
                                    output bit [4:0] rd);
    bit [31:0] w = insn;
    bit [ 6:0] opcode = w[6:0];
    bit [ 4:0] field_rd = w[11:7];
    bit [ 4:0] field_rs1 = w[19:15];
    bit [ 4:0] field_rs2 = w[24:20];
    bit [ 2:0] funct3 = w[14:12];
    bit [ 6:0] funct7 = w[31:25];

    cls = RV_ALU;
    rs1 = 0;
    rs2 = 0;
    rd  = 0;

    case (opcode)
      RV_OPC_LUI, RV_OPC_AUIPC, RV_OPC_JAL: begin
        rd = field_rd;
      end
      RV_OPC_OP_IMM, RV_OPC_OP_IMM_32: begin
        rs1 = field_rs1;
        rd  = field_rd;
      end
      RV_OPC_OP, RV_OPC_OP_32: begin
        rs1 = field_rs1;
        rs2 = field_rs2;
        rd  = field_rd;
        if (funct7 == RV_FUNCT7_MULDIV) cls = funct3[2] ? RV_DIV : RV_MUL;
      end
      RV_OPC_JALR: begin
        cls = RV_BRANCH;
        rs1 = field_rs1;
        rd  = field_rd;
      end
      RV_OPC_BRANCH: begin
        cls = RV_BRANCH;
        rs1 = field_rs1;
        rs2 = field_rs2;
      end
      RV_OPC_LOAD: begin
        cls = RV_LOAD;
        rs1 = field_rs1;
        rd  = field_rd;
      end
      RV_OPC_STORE: begin
        cls = RV_STORE;
        rs1 = field_rs1;
        rs2 = field_rs2;
      end
      default: ;
    endcase
  endfunction

  // multiply and divide
  function automatic longint unsigned rv_muldiv(input bit [2:0] funct3, input longint unsigned a,
                                                input longint unsigned b);
    bit [127:0] product;
    longint signed sa = $signed(a);
    longint signed sb = $signed(b);

    case (funct3)
      3'd0: return a * b;
      3'd1: begin
        product = {{64{a[63]}}, a} * {{64{b[63]}}, b};
        return product[127:64];
      end
      3'd2: begin
        product = {{64{a[63]}}, a} * {64'b0, b};
        return product[127:64];
      end
      3'd3: begin
        product = {64'b0, a} * {64'b0, b};
        return product[127:64];
      end
      3'd4: begin
        if (b == 0) return '1;
        if (a == 64'h8000_0000_0000_0000 && sb == -1) return a;
        return sa / sb;
      end
      3'd5: return (b == 0) ? '1 : a / b;
      3'd6: begin
        if (b == 0) return a;
        if (a == 64'h8000_0000_0000_0000 && sb == -1) return 0;
        return sa % sb;
      end
      default: return (b == 0) ? a : a % b;
    endcase
  endfunction

  // The word forms read the low halves and sign-extend the 32-bit result, also for DIVUW and REMUW.
  function automatic longint unsigned rv_muldiv_word(
      input bit [2:0] funct3, input longint unsigned a, input longint unsigned b);
    bit [31:0] ua = a[31:0];
    bit [31:0] ub = b[31:0];
    int signed sa = $signed(ua);
    int signed sb = $signed(ub);
    bit [31:0] result;

    case (funct3)
      3'd0: result = ua * ub;
      3'd4: begin
        if (ub == 0) result = '1;
        else if (ua == 32'h8000_0000 && sb == -1) result = ua;
        else result = sa / sb;
      end
      3'd5: result = (ub == 0) ? '1 : ua / ub;
      3'd6: begin
        if (ub == 0) result = ua;
        else if (ua == 32'h8000_0000 && sb == -1) result = 0;
        else result = sa % sb;
      end
      3'd7: result = (ub == 0) ? ua : ua % ub;
      default: result = 0;
    endcase
    return rv_sext32(result);
  endfunction

  // integer results
  function automatic longint unsigned rv_exec(input int unsigned insn, input longint unsigned pc,
                                              input longint unsigned rs1_val,
                                              input longint unsigned rs2_val);
    bit [31:0] w = insn;
    bit [6:0] opcode = w[6:0];
    bit [2:0] funct3 = w[14:12];
    bit [6:0] funct7 = w[31:25];
    bit alternate = w[30];
    longint unsigned a = rs1_val;
    longint unsigned b;
    bit [5:0] shift;
    bit [31:0] word;

    case (opcode)
      RV_OPC_LUI: return rv_imm_u(insn);
      RV_OPC_AUIPC: return pc + rv_imm_u(insn);
      RV_OPC_JAL, RV_OPC_JALR: return pc + 4;

      RV_OPC_OP_IMM, RV_OPC_OP: begin
        if (opcode == RV_OPC_OP && funct7 == RV_FUNCT7_MULDIV) return rv_muldiv(funct3, a, rs2_val);
        b = (opcode == RV_OPC_OP) ? rs2_val : rv_imm_i(insn);
        shift = b[5:0];
        case (funct3)
          3'd0: return (opcode == RV_OPC_OP && alternate) ? a - b : a + b;
          3'd1: return a << shift;
          3'd2: return ($signed(a) < $signed(b)) ? 1 : 0;
          3'd3: return (a < b) ? 1 : 0;
          3'd4: return a ^ b;
          3'd5: begin
            // if, not ?:, because an unsigned arm would make the arithmetic shift logical
            if (alternate) return $signed(a) >>> shift;
            return a >> shift;
          end
          3'd6: return a | b;
          default: return a & b;
        endcase
      end

      RV_OPC_OP_IMM_32, RV_OPC_OP_32: begin
        if (opcode == RV_OPC_OP_32 && funct7 == RV_FUNCT7_MULDIV)
          return rv_muldiv_word(funct3, a, rs2_val);
        b = (opcode == RV_OPC_OP_32) ? rs2_val : rv_imm_i(insn);
        shift = {1'b0, b[4:0]};
        case (funct3)
          3'd0:
          word = (opcode == RV_OPC_OP_32 && alternate) ? a[31:0] - b[31:0] : a[31:0] + b[31:0];
          3'd1: word = a[31:0] << shift;
          3'd5: begin
            if (alternate) word = $signed(a[31:0]) >>> shift;
            else word = a[31:0] >> shift;
          end
          default: word = 0;
        endcase
        return rv_sext32(word);
      end

      default: return 0;
    endcase
  endfunction

  function automatic longint unsigned rv_mem_addr(input int unsigned insn,
                                                  input longint unsigned rs1_val);
    bit [6:0] opcode = insn[6:0];

    case (opcode)
      RV_OPC_LOAD: return rs1_val + rv_imm_i(insn);
      RV_OPC_STORE: return rs1_val + rv_imm_s(insn);
      default: return 0;
    endcase
  endfunction

  function automatic bit rv_is_taken(input int unsigned insn, input longint unsigned rs1_val,
                                     input longint unsigned rs2_val);
    bit [6:0] opcode = insn[6:0];
    bit [2:0] funct3 = insn[14:12];

    case (opcode)
      RV_OPC_JAL, RV_OPC_JALR: return 1;
      RV_OPC_BRANCH: begin
        case (funct3)
          3'd0: return rs1_val == rs2_val;
          3'd1: return rs1_val != rs2_val;
          3'd4: return $signed(rs1_val) < $signed(rs2_val);
          3'd5: return $signed(rs1_val) >= $signed(rs2_val);
          3'd6: return rs1_val < rs2_val;
          3'd7: return rs1_val >= rs2_val;
          default: return 0;
        endcase
      end
      default: return 0;
    endcase
  endfunction

  // Address of the next instruction in program order, for checking control flow.
  function automatic longint unsigned rv_next_pc(input int unsigned insn, input longint unsigned pc,
                                                 input longint unsigned rs1_val,
                                                 input longint unsigned rs2_val);
    bit [6:0] opcode = insn[6:0];

    if (!rv_is_taken(insn, rs1_val, rs2_val)) return pc + 4;
    case (opcode)
      RV_OPC_JAL: return pc + rv_imm_j(insn);
      RV_OPC_JALR: return (rs1_val + rv_imm_i(insn)) & ~64'd1;
      default: return pc + rv_imm_b(insn);
    endcase
  endfunction

endpackage
