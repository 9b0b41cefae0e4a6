// Execution unit behind one issue port
module rq_tb_exe #(
    parameter int PORT = 0
) (
    input bit clk,
    input bit iss_valid,
    input bit iss_kill,
    input bit [6:0] iss_rd_tag,
    input bit [6:0] iss_rs1_tag,
    input bit [6:0] iss_rs2_tag,
    input bit [63:0] iss_payload,
    input bit [15:0] iss_mask,
    output bit iss_ready
);
  import rq_tb_pkg::*;
  import rq_rv_pkg::*;

  typedef struct {
    int uid;
    int issue_no;
    int taken;
    int write_at;
    int complete_at;
    int resolve_at;
    bit [6:0] rd_tag;
    bit [15:0] mask;
    bit dropped;
    longint unsigned value;
    longint unsigned v1;
    longint unsigned v2;
  } job_t;

  int stall_pct = 0;
  int resolve_max = 3;
  bit hold_resolve = 0;
  int force_uid = -1;
  job_t jobs[$];
  int last_uid = -1;
  int last_issue = 0;
  longint unsigned last_value;
  bit [6:0] last_tag;

  task automatic drive_ready();
    iss_ready = stall_pct == 0 ? 1'b1 : (($urandom % 100) >= stall_pct);
  endtask

  // result of an alu, branch, multiply or divide op
  function automatic longint unsigned compute(int uid, longint unsigned v1, longint unsigned v2);
    int index;
    if (!spike_mode || ops[uid].wrong) return mix64(longint'(ops[uid].p.prog), v1, v2);
    index = ops[uid].p.trace;
    return rv_exec(trace[index].insn, trace[index].pc, v1, v2);
  endfunction

  // checks of the program test that only the register file can make
  task automatic spike_checks(int uid, longint unsigned v1, longint unsigned v2);
    int index;
    bit taken;
    if (!spike_mode || ops[uid].wrong) return;
    index = ops[uid].p.trace;
    if (ops[uid].p.cls == CLS_STORE || ops[uid].p.cls == CLS_LOAD) begin
      if (rv_mem_addr(trace[index].insn, v1) != trace[index].mem_addr)
        tb_error($sformatf("port %0d trace %0d address %h, trace has %h", PORT, index,
                           rv_mem_addr(trace[index].insn, v1), trace[index].mem_addr));
    end
    if (ops[uid].p.cls == CLS_BRANCH && index + 1 < trace.size()) begin
      taken = rv_is_taken(trace[index].insn, v1, v2);
      if (ops[uid].p.rd == 0 && taken != (trace[index+1].pc != trace[index].pc + 4))
        tb_error($sformatf("trace %0d branch outcome %0d disagrees with the trace", index, taken));
    end
  endtask

  // op on the port in this cycle
  task automatic take(output int uid);
    job_t job;
    longint unsigned v1, v2;
    uid = -1;
    last_uid = -1;
    if (!iss_valid) return;
    if (!uid_of_payload.exists(iss_payload)) return;
    uid = uid_of_payload[iss_payload];
    last_uid = uid;
    last_issue = ops[uid].live_issue;
    v1 = regfile[iss_rs1_tag];
    v2 = regfile[iss_rs2_tag];
    job = '{default: 0};
    job.v1 = v1;
    job.v2 = v2;
    job.uid = uid;
    job.issue_no = ops[uid].live_issue;
    job.taken = cycle;
    job.rd_tag = iss_rd_tag;
    job.mask = iss_mask;
    job.write_at = -1;
    job.resolve_at = -1;
    job.complete_at = cycle + 1;
    case (ops[uid].p.cls)
      CLS_ALU, CLS_BRANCH: begin
        job.value = compute(uid, v1, v2);
        if (iss_rd_tag != 0) job.write_at = cycle;
        if (ops[uid].p.cls == CLS_BRANCH) job.resolve_at = cycle + 1 + int'($urandom % resolve_max);
      end
      CLS_MUL: begin
        job.value = compute(uid, v1, v2);
        if (iss_rd_tag != 0) job.write_at = cycle + 2;
        job.complete_at = cycle + 2;
      end
      CLS_DIV, CLS_LOAD: begin
        job.value = compute(uid, v1, v2);
        if (spike_mode && !ops[uid].wrong && ops[uid].p.cls == CLS_LOAD)
          job.value = trace[ops[uid].p.trace].rd_val;
        job.complete_at = -1;
      end
      default: ;
    endcase
    last_value = job.value;
    last_tag = job.rd_tag;
    jobs.push_back(job);
    regfile[0] = 0;
    if (job.write_at == cycle) regfile[job.rd_tag] = job.value;
  endtask

  // the port kill reaches the op taken last cycle
  task automatic apply_kill();
    if (iss_kill && last_uid >= 0 && issue_alive(last_uid, last_issue)) begin
      ops[last_uid].live_issue = 0;
      ops[last_uid].effective = -1;
    end
  endtask

  function automatic bit job_alive(int j);
    return !jobs[j].dropped && issue_alive(jobs[j].uid, jobs[j].issue_no);
  endfunction

  // oldest branch whose resolve is due, or the one the test asks for
  task automatic pick_resolve(output int uid);
    uid = -1;
    if (force_uid >= 0) begin
      foreach (jobs[j]) begin
        if (jobs[j].uid == force_uid && jobs[j].resolve_at >= 0 && jobs[j].taken < cycle && job_alive(j)) begin
          uid = force_uid;
          jobs[j].resolve_at = -1;
          force_uid = -1;
          return;
        end
      end
      tb_error($sformatf("forced resolve of op %0d, which is not waiting on port %0d", force_uid, PORT));
      force_uid = -1;
      return;
    end
    if (hold_resolve) return;
    foreach (jobs[j]) begin
      if (jobs[j].resolve_at >= 0 && jobs[j].resolve_at <= cycle && job_alive(j)) begin
        uid = jobs[j].uid;
        jobs[j].resolve_at = -1;
        return;
      end
    end
  endtask

  // writes and completions due this cycle
  task automatic step();
    job_t keep[$];
    foreach (jobs[j]) begin
      if (!job_alive(j)) continue;

      // values are checked once the op can no longer be replayed
      if (jobs[j].taken + 1 == cycle) spike_checks(jobs[j].uid, jobs[j].v1, jobs[j].v2);
      if (jobs[j].write_at == cycle && jobs[j].taken != cycle)
        regfile[jobs[j].rd_tag] = jobs[j].value;
      if (jobs[j].complete_at == cycle) ops[jobs[j].uid].completed = 1;
      if (jobs[j].write_at > cycle || jobs[j].complete_at > cycle || jobs[j].resolve_at >= 0 ||
          jobs[j].taken >= cycle)
        keep.push_back(jobs[j]);
    end
    jobs = keep;
  endtask

  // The unit applies a resolve to the masks it holds, the op taken this cycle included, and
  // must agree with the reference model on which ops a mispredict kills.
  task automatic resolve(int t, bit mispredict);
    foreach (jobs[j]) begin
      if (jobs[j].dropped || ops[jobs[j].uid].live_issue != jobs[j].issue_no) continue;
      if (!mispredict) jobs[j].mask[t] = 0;
      else if (jobs[j].mask[t]) jobs[j].dropped = 1;
      if (jobs[j].dropped != ops[jobs[j].uid].killed)
        tb_error($sformatf("port %0d unit %s op %0d on checkpoint %0d, the model %s it", PORT,
                           jobs[j].dropped ? "drops" : "keeps", jobs[j].uid, t,
                           ops[jobs[j].uid].killed ? "kills" : "keeps"));
      jobs[j].dropped = ops[jobs[j].uid].killed;
    end
  endtask

  task automatic clear();
    jobs = {};
    last_uid = -1;
  endtask

endmodule
