// Transaction-level reference model of renaming, issue and tag accounting
module rq_tb_ref;
  import rq_tb_pkg::*;

  typedef struct {
    int n;
    int uid[4];
  } bundle_t;

  bundle_t pending[$];
  bit [6:0] map_tag[32];
  int map_producer[32];
  bit [6:0] committed_tag[32];
  bit [6:0] snap_tag[16][32];
  int snap_producer[16][32];
  int ckpt_owner[16];
  bit live[128];
  bit active[int];

  // kill expected on each port next cycle: 0 never, 1 always, 2 either
  int expect_kill[6];
  int on_port[6];

  bit first_tags;
  int first_next;
  int errors;

  // counters for the measured figures
  longint renamed;
  longint issued;
  longint killed_issues;
  longint committed;
  longint spec_issues;
  longint spec_confirmed;
  longint spec_replayed;
  longint spec_killed;
  longint port_kills;

  function automatic void fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endfunction

  task automatic reset_model();
    pending = {};
    active.delete();
    inflight.delete();
    returning.delete();
    for (int r = 0; r < 32; r++) begin
      committed_tag[r] = r == 0 ? 7'd0 : 7'(96 + r);
      map_tag[r] = committed_tag[r];
      map_producer[r] = -1;
    end
    for (int t = 0; t < 128; t++) live[t] = t > 96;
    for (int t = 0; t < 16; t++) ckpt_owner[t] = -1;
    for (int p = 0; p < 6; p++) begin
      if (on_port[p] >= 0 && ops.exists(on_port[p]) && ops[on_port[p]].spec.size() != 0) spec_killed++;
      expect_kill[p] = 0;
      on_port[p] = -1;
    end
    first_tags = 1;
    first_next = 1;
  endtask

  // kill every active op for which the condition holds
  task automatic kill_op(int uid);
    ops[uid].killed = 1;
    if (ops[uid].reported && ops[uid].p.rd != 0) begin
      live[ops[uid].new_tag] = 0;
      returning[ops[uid].new_tag] = cycle + 2;
    end
    inflight.delete(uid);
    active.delete(uid);
  endtask

  // rename report: the next surviving bundle, renamed by dataflow
  task automatic check_report(bit [3:0] valid, bit [27:0] new_tags, bit [27:0] old_tags,
                              output int uids[$]);
    bundle_t b;
    uids = {};
    if (valid == 0) return;
    if (!(valid inside {4'b0001, 4'b0011, 4'b0111, 4'b1111})) fail($sformatf("report pattern %b", valid));
    if (pending.size() == 0) begin
      fail("report with no bundle outstanding");
      return;
    end
    b = pending.pop_front();
    if (valid != 4'((1 << b.n) - 1)) fail($sformatf("report pattern %b for a bundle of %0d", valid, b.n));
    for (int s = 0; s < b.n; s++) begin
      int uid;
      bit [6:0] new_tag, old_tag, expect_old;
      uid = b.uid[s];
      uids.push_back(uid);
      new_tag = new_tags[s*7+:7];
      old_tag = old_tags[s*7+:7];
      if (cycle < ops[uid].disp + 2) fail($sformatf("op %0d reported %0d cycles after dispatch", uid, cycle - ops[uid].disp));
      for (int k = 0; k < 2; k++) begin
        bit [4:0] r;
        r = k == 0 ? ops[uid].p.rs1 : ops[uid].p.rs2;
        ops[uid].src_tag[k] = r == 0 ? 7'd0 : map_tag[r];
        ops[uid].producer[k] = r == 0 ? -1 : map_producer[r];
      end
      expect_old = ops[uid].p.rd == 0 ? 7'd0 : map_tag[ops[uid].p.rd];
      if (old_tag != expect_old) fail($sformatf("op %0d slot %0d old tag %0d, expected %0d", uid, s, old_tag, expect_old));
      if (ops[uid].p.rd == 0) begin
        if (new_tag != 0) fail($sformatf("op %0d without rd got tag %0d", uid, new_tag));
      end else begin
        if (new_tag == 0) fail($sformatf("op %0d got tag 0", uid));
        else if (live[new_tag]) fail($sformatf("op %0d got tag %0d, which is live", uid, new_tag));
        if (first_tags) begin
          if (new_tag != first_next) fail($sformatf("first tags after reset: got %0d, expected %0d", new_tag, first_next));
          first_next++;
        end
        live[new_tag] = 1;
        map_tag[ops[uid].p.rd] = new_tag;
        map_producer[ops[uid].p.rd] = uid;
      end
      ops[uid].new_tag = new_tag;
      ops[uid].old_tag = old_tag;
      ops[uid].reported = 1;
      inflight[uid] = 1;
      if (ops[uid].p.cls == CLS_BRANCH) begin
        snap_tag[ops[uid].ckpt] = map_tag;
        snap_producer[ops[uid].ckpt] = map_producer;
      end
    end
    renamed += b.n;
  endtask

  // an op on its port: identity, legality and timing
  task automatic check_issue(int port, bit [2:0] cls, bit [6:0] rd_tag, bit [6:0] rs1_tag,
                             bit [6:0] rs2_tag, bit [15:0] mask, bit [3:0] ckpt,
                             bit [63:0] payload);
    int uid;
    string who;
    on_port[port] = -1;
    if (!uid_of_payload.exists(payload)) begin
      fail($sformatf("port %0d payload %h was never dispatched", port, payload));
      return;
    end
    uid = uid_of_payload[payload];
    who = $sformatf("port %0d op %0d", port, uid);
    if (ops[uid].killed) fail({who, " was killed but issued"});
    if (ops[uid].committed) fail({who, " issued after commit"});
    if (!ops[uid].reported) fail({who, " issued before its report"});
    if (ops[uid].live_issue > 0) fail({who, " issued twice"});
    if (cls != ops[uid].p.cls) fail($sformatf("%s class %0d, dispatched %0d", who, cls, ops[uid].p.cls));
    if (!port_allowed(ops[uid].p.cls, port)) fail({who, " is on a port its class may not use"});
    if (rd_tag != ops[uid].new_tag) fail($sformatf("%s rd tag %0d, expected %0d", who, rd_tag, ops[uid].new_tag));
    if (rs1_tag != ops[uid].src_tag[0]) fail($sformatf("%s rs1 tag %0d, expected %0d", who, rs1_tag, ops[uid].src_tag[0]));
    if (rs2_tag != ops[uid].src_tag[1]) fail($sformatf("%s rs2 tag %0d, expected %0d", who, rs2_tag, ops[uid].src_tag[1]));
    if (mask != ops[uid].mask) fail($sformatf("%s mask %h, expected %h", who, mask, ops[uid].mask));
    for (int t = 0; t < 16; t++)
      if (mask[t] && ckpt_owner[t] < 0) fail($sformatf("%s mask holds checkpoint %0d, which is not live", who, t));
    if (ops[uid].p.cls == CLS_BRANCH && ckpt != ops[uid].ckpt) fail($sformatf("%s ckpt %0d, expected %0d", who, ckpt, ops[uid].ckpt));
    if (cycle < ops[uid].disp + 4) fail($sformatf("%s issued %0d cycles after dispatch", who, cycle - ops[uid].disp));
    for (int k = 0; k < 2; k++) begin
      int producer;
      producer = ops[uid].producer[k];
      if (producer < 0 || ops[producer].committed) continue;
      if (ops[producer].effective < 0 || cycle < ops[producer].effective + 1)
        fail($sformatf("%s source %0d (tag %0d, op %0d) not ready, effective %0d", who, k, ops[uid].src_tag[k], producer, ops[producer].effective));
    end

    // speculative shadow this issue sits in
    ops[uid].spec = {};
    for (int k = 0; k < 2; k++) begin
      int producer;
      producer = ops[uid].producer[k];
      if (producer < 0 || ops[producer].committed) continue;
      if (ops[producer].p.cls == CLS_LOAD && ops[producer].shadow_end >= cycle) ops[uid].spec.push_back(producer);
      foreach (ops[producer].spec[i]) begin
        int load;
        load = ops[producer].spec[i];
        if (ops[load].shadow_end >= cycle) ops[uid].spec.push_back(load);
      end
    end

    if (ops[uid].spec.size() != 0) spec_issues++;
    ops[uid].port_killed = 0;
    ops[uid].issues++;
    ops[uid].live_issue = ops[uid].issues;
    ops[uid].issue_cycle = cycle;
    ops[uid].issue_port = port;
    ops[uid].effective = -1;
    if (ops[uid].p.rd != 0) begin
      case (ops[uid].p.cls)
        CLS_ALU, CLS_BRANCH: ops[uid].effective = cycle;
        CLS_MUL, CLS_LOAD: ops[uid].effective = cycle + 2;
        default: ;
      endcase
    end
    if (ops[uid].p.cls == CLS_LOAD) ops[uid].shadow_end = cycle + 3;
    on_port[port] = uid;
    issued++;
  endtask

  // kills of this cycle against what last cycle's cancel implied
  // Every issue that sat in a load shadow ends confirmed, replayed or killed by a mispredict.
  task automatic check_kills(bit [5:0] kill);
    for (int p = 0; p < 6; p++) begin
      int uid;
      uid = on_port[p];
      if (uid >= 0 && ops[uid].spec.size() != 0) begin
        if (ops[uid].killed) spec_killed++;
        else if (kill[p]) spec_replayed++;
        else begin
          spec_confirmed++;
          foreach (ops[uid].spec[i])
            if (ops[ops[uid].spec[i]].effective < 0 && !ops[ops[uid].spec[i]].killed)
              fail($sformatf("op %0d kept without a kill after its load %0d was cancelled", uid, ops[uid].spec[i]));
        end
      end
      if (uid >= 0 && kill[p] && !ops[uid].killed) begin
        ops[uid].port_killed = 1;
        port_kills++;
      end
      if (expect_kill[p] == 0 && kill[p]) fail($sformatf("unexpected kill on port %0d", p));
      if (expect_kill[p] == 1 && !kill[p]) fail($sformatf("missing kill on port %0d", p));
      if (kill[p]) killed_issues++;
      expect_kill[p] = 0;
    end
  endtask

  task automatic on_transfer(int uids[$]);
    bundle_t b;
    b.n = uids.size();
    foreach (uids[s]) begin
      b.uid[s] = uids[s];
      active[uids[s]] = 1;
      if (ops[uids[s]].p.cls == CLS_BRANCH) ckpt_owner[ops[uids[s]].ckpt] = uids[s];
    end
    pending.push_back(b);
  endtask

  task automatic on_commit(int uids[$]);
    foreach (uids[s]) begin
      int uid;
      uid = uids[s];
      if (ops[uid].port_killed) fail($sformatf("op %0d commits after a port kill without issuing again", uid));
      if (ops[uid].p.rd != 0) begin
        if (!live[ops[uid].old_tag]) fail($sformatf("commit of op %0d frees tag %0d, which is not live", uid, ops[uid].old_tag));
        live[ops[uid].old_tag] = 0;
        committed_tag[ops[uid].p.rd] = ops[uid].new_tag;
        first_tags = 0;
      end
      ops[uid].committed = 1;
      inflight.delete(uid);
      active.delete(uid);
      committed++;
    end
  endtask

  function automatic int live_ckpts();
    int n;
    n = 0;
    for (int t = 0; t < 16; t++) n += ckpt_owner[t] >= 0;
    return n;
  endfunction

  // returns 1 when the resolve takes effect
  function automatic bit is_live_ckpt(int t);
    return ckpt_owner[t] >= 0;
  endfunction

  task automatic on_resolve(int t, bit mispredict);
    int kill[$];
    bundle_t keep[$];
    if (ckpt_owner[t] < 0) return;
    if (!mispredict) begin
      ops[ckpt_owner[t]].resolved = 1;
      foreach (active[uid]) ops[uid].mask[t] = 0;
      ckpt_owner[t] = -1;
      return;
    end
    ops[ckpt_owner[t]].resolved = 1;
    foreach (active[uid]) if (ops[uid].mask[t]) kill.push_back(uid);
    foreach (kill[i]) kill_op(kill[i]);
    foreach (pending[i]) begin
      int dead;
      dead = 0;
      for (int s = 0; s < pending[i].n; s++) dead += ops[pending[i].uid[s]].killed;
      if (dead != 0 && dead != pending[i].n) fail("unreported bundle partly killed");
      if (dead == 0) keep.push_back(pending[i]);
    end
    pending = keep;
    map_tag = snap_tag[t];
    map_producer = snap_producer[t];
    for (int c = 0; c < 16; c++) if (ckpt_owner[c] >= 0 && ops[ckpt_owner[c]].killed) ckpt_owner[c] = -1;
    ckpt_owner[t] = -1;
    first_tags = 0;
    tag_slack = cycle + 2;
  endtask

  // a cancel that matches the load on port 4 three cycles ago
  task automatic on_cancel(int load);
    ops[load].effective = -1;
    ops[load].shadow_end = -1;
    for (int p = 0; p < 6; p++) begin
      int uid;
      uid = on_port[p];
      if (uid < 0) continue;
      foreach (ops[uid].spec[i]) begin
        if (ops[uid].spec[i] == load) begin
          expect_kill[p] = 1;
          ops[uid].effective = -1;
        end
      end
    end
  endtask

  // An op on its port that a mispredict kills gets a port kill next cycle only if it may: when
  // it also depended on a load cancelled in this cycle, the kill is free either way.
  task automatic after_resolve();
    for (int p = 0; p < 6; p++)
      if (on_port[p] >= 0 && ops[on_port[p]].killed && expect_kill[p] == 1) expect_kill[p] = 2;
  endtask

  task automatic on_wakeup(int uid);
    ops[uid].effective = cycle + 1;
  endtask

  task automatic on_flush();
    foreach (active[uid]) kill_op(uid);
    pending = {};
    map_tag = committed_tag;
    for (int r = 0; r < 32; r++) map_producer[r] = -1;
    for (int t = 0; t < 128; t++) live[t] = 0;
    for (int r = 1; r < 32; r++) live[committed_tag[r]] = 1;
    for (int t = 0; t < 16; t++) ckpt_owner[t] = -1;
    for (int p = 0; p < 6; p++) expect_kill[p] = 0;
    returning.delete();
    tag_slack = -1;

    // Before the first commit the committed map is still the reset map, so
    // the flush rebuilds the free list as reset left it and tags start at 1.
    if (first_tags) first_next = 1;
  endtask

  // writers in the oldest bundle not yet reported, which may sit in RN2
  function automatic int rn2_writers();
    int n;
    n = 0;
    if (pending.size() == 0) return 0;
    for (int s = 0; s < pending[0].n; s++) if (ops[pending[0].uid[s]].p.rd != 0) n++;
    return n;
  endfunction

endmodule
