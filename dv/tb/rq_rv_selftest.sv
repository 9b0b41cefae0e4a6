// Replays a program trace on an architectural register file to check rq_rv_pkg
module rq_rv_selftest;
  import rq_rv_pkg::*;

  localparam int MAX_REPORTS = 10;

  rv_rec_t recs[$];
  longint unsigned regs[32];
  string path;
  int count;
  int errors;
  int class_count[8];

  task automatic mismatch(input int index, input string what, input longint unsigned got,
                          input longint unsigned trace_value);
    errors++;
    if (errors <= MAX_REPORTS)
      $display(
          "record %0d pc %h insn %h: %s model %h trace %h",
          index,
          recs[index].pc,
          recs[index].insn,
          what,
          got,
          trace_value
      );
  endtask

  initial begin
    bit [2:0] cls;
    bit [4:0] rs1;
    bit [4:0] rs2;
    bit [4:0] rd;
    longint unsigned rs1_val;
    longint unsigned rs2_val;
    longint unsigned result;
    longint unsigned addr;
    longint unsigned next_pc;

    if (!$value$plusargs("TRACE=%s", path)) begin
      $error("TEST rv_selftest FAIL: no +TRACE given");
      $finish;
    end

    count = rv_read_trace(path, recs, regs);
    if (count <= 0) begin
      $error("TEST rv_selftest FAIL: cannot read %s", path);
      $finish;
    end

    errors = 0;
    foreach (class_count[i]) class_count[i] = 0;

    for (int index = 0; index < count; index++) begin
      rv_decode(recs[index].insn, cls, rs1, rs2, rd);
      class_count[cls]++;
      rs1_val = regs[rs1];
      rs2_val = regs[rs2];

      // destination register
      if (recs[index].rd != rd) mismatch(index, "rd", 64'(rd), 64'(recs[index].rd));
      if (recs[index].rd == 0 && recs[index].rd_val != 0)
        mismatch(index, "value without rd", 0, recs[index].rd_val);

      // memory address
      addr = rv_mem_addr(recs[index].insn, rs1_val);
      if (addr != recs[index].mem_addr) mismatch(index, "address", addr, recs[index].mem_addr);

      // destination value, loads take the trace
      if (cls == RV_LOAD) begin
        result = recs[index].rd_val;
      end else begin
        result = rv_exec(recs[index].insn, recs[index].pc, rs1_val, rs2_val);
        if (rd != 0 && result != recs[index].rd_val)
          mismatch(index, "value", result, recs[index].rd_val);
      end
      if (rd != 0) regs[rd] = result;

      // control flow
      if (index + 1 < count) begin
        next_pc = rv_next_pc(recs[index].insn, recs[index].pc, rs1_val, rs2_val);
        if (next_pc != recs[index+1].pc) mismatch(index, "next pc", next_pc, recs[index+1].pc);
      end
    end

    $display("rv_selftest: %s, %0d records: alu %0d branch %0d mul %0d div %0d load %0d store %0d",
             path, count, class_count[RV_ALU], class_count[RV_BRANCH], class_count[RV_MUL],
             class_count[RV_DIV], class_count[RV_LOAD], class_count[RV_STORE]);
    if (errors == 0) $display("TEST rv_selftest PASS");
    else $error("TEST rv_selftest FAIL: %0d mismatches", errors);
    $finish;
  end
endmodule
