// Program traces turned into memory ops for the core model
package rq_lsu_tb_trace;
  import rq_rv_pkg::*;
  import rq_lsu_tb_pkg::*;

  // Reads a trace into prog and gives, in seed, every doubleword whose
  // starting value the program reads. A run of branches and jumps between two
  // memory ops becomes one branch item. Returns the number of items, or -1
  // with the reason in error.
  function automatic int read_program(input string path, input int mispredict_pct,
                                      ref prog_op_t prog[$],
                                      ref longint unsigned seed[bit [DW_ADDR_W-1:0]],
                                      output string error);
    rv_rec_t recs[$];
    longint unsigned regs[32];
    byte unsigned first[longint unsigned];
    byte unsigned now[longint unsigned];
    bit last_branch;
    int mismatches;

    error = "";
    prog.delete();
    seed.delete();
    if (rv_read_trace(path, recs, regs) < 0) begin
      error = {"cannot read ", path};
      return -1;
    end

    last_branch = 0;
    mismatches = 0;
    foreach (recs[i]) begin
      bit [31:0] insn;
      bit [6:0] opcode;
      bit [2:0] funct3;
      bit [4:0] rs1;
      bit [4:0] rs2;
      prog_op_t op;
      insn = recs[i].insn;
      opcode = insn[6:0];
      funct3 = insn[14:12];
      rs1 = insn[19:15];
      rs2 = insn[24:20];

      case (opcode)
        RV_OPC_LOAD: begin
          op = make_load(recs[i].mem_addr, funct3[1:0], !funct3[2], recs[i].rd == 0 ? 0 : -1);
          op.trace = i;
          if (recs[i].mem_addr != regs[rs1] + rv_imm_i(insn)) mismatches++;
          if (recs[i].rd != 0) begin
            op.has_value = 1;
            op.value = recs[i].rd_val;
            for (int b = 0; b < size_bytes(op.size); b++) begin
              longint unsigned addr;
              byte unsigned value;
              addr = op.addr + longint'(b);
              value = byte'(op.value >> (8 * b));
              if (!now.exists(addr)) begin
                first[addr] = value;
                now[addr] = value;
              end else if (now[addr] != value) mismatches++;
            end
          end
          prog.push_back(op);
          last_branch = 0;
        end

        RV_OPC_STORE: begin
          op = make_store(recs[i].mem_addr, funct3[1:0], regs[rs2]);
          op.trace = i;
          if (recs[i].mem_addr != regs[rs1] + rv_imm_s(insn)) mismatches++;
          for (int b = 0; b < size_bytes(op.size); b++)
            now[op.addr+longint'(b)] = byte'(op.data >> (8 * b));
          prog.push_back(op);
          last_branch = 0;
        end

        // FENCE only, and FENCE.TSO or an unknown fm as the full fence
        RV_OPC_MISC_MEM: begin
          if (funct3 == 3'd0) begin
            op = make_fence(insn[31:28] != 0 ? 4'b1111 : {insn[25], insn[24], insn[21], insn[20]});
            op.trace = i;
            prog.push_back(op);
            last_branch = 0;
          end
        end

        RV_OPC_BRANCH, RV_OPC_JAL, RV_OPC_JALR: begin
          if (!last_branch) begin
            op = make_branch(($urandom % 100) < mispredict_pct);
            op.trace = i;
            prog.push_back(op);
          end
          last_branch = 1;
        end

        default: ;
      endcase

      if (recs[i].rd != 0) regs[recs[i].rd] = recs[i].rd_val;
    end

    if (mismatches != 0) begin
      error = $sformatf("%0d trace records disagree with the register or memory values", mismatches);
      return -1;
    end

    foreach (first[addr]) begin
      bit [DW_ADDR_W-1:0] dw;
      dw = dw_of(addr);
      if (!seed.exists(dw)) seed[dw] = rq_lsu_mem_pkg::mem_init(dw);
      seed[dw][8*addr[2:0]+:8] = first[addr];
    end
    return prog.size();
  endfunction

endpackage
