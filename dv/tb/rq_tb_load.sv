// Load unit: hits by default, scripted misses cancel in T+3 and refill later
module rq_tb_load (
    input bit clk,
    output bit cancel_valid,
    output bit [6:0] cancel_tag,
    output bit refill_valid,
    output bit [6:0] refill_tag
);
  import rq_tb_pkg::*;

  typedef struct {
    int uid;
    int issue_no;
    int taken;
    int refill_at;
    bit miss;
    bit cancelled;
    bit [6:0] tag;
    bit [15:0] mask;
    bit dropped;
    longint unsigned value;
  } load_t;

  int refill_min = 1;
  int refill_max = 8;
  load_t loads[$];

  task automatic accept(int uid, bit [6:0] tag, longint unsigned value, bit [15:0] mask);
    load_t l;
    l = '{default: 0};
    l.mask = mask;
    l.uid = uid;
    l.issue_no = ops[uid].live_issue;
    l.taken = cycle;
    l.miss = ops[uid].p.miss && tag != 0;
    l.tag = tag;
    l.value = value;
    loads.push_back(l);
  endtask

  // cancel for the load of three cycles ago, then one refill
  task automatic decide(output int cancel_uid, output int refill_uid);
    load_t keep[$];
    cancel_uid = -1;
    refill_uid = -1;
    cancel_valid = 0;
    cancel_tag = 0;
    refill_valid = 0;
    refill_tag = 0;
    foreach (loads[i]) begin
      if (loads[i].dropped || !issue_alive(loads[i].uid, loads[i].issue_no)) continue;
      if (loads[i].taken == cycle - 3 && loads[i].miss && !loads[i].cancelled) begin
        loads[i].cancelled = 1;
        loads[i].refill_at = cycle + refill_min + int'($urandom % (refill_max - refill_min + 1));
        cancel_uid = loads[i].uid;
        cancel_valid = 1;
        cancel_tag = loads[i].tag;
      end else if (loads[i].cancelled && refill_uid < 0 && loads[i].refill_at <= cycle) begin
        refill_uid = loads[i].uid;
        refill_valid = loads[i].tag != 0;
        refill_tag = loads[i].tag;
        regfile[loads[i].tag] = loads[i].value;
        regfile[0] = 0;
        ops[loads[i].uid].completed = 1;
        continue;
      end
      keep.push_back(loads[i]);
    end
    loads = keep;
  endtask

  // hit data at T+2, confirm at the end of T+3
  task automatic step();
    load_t keep[$];
    foreach (loads[i]) begin
      if (loads[i].dropped || !issue_alive(loads[i].uid, loads[i].issue_no)) continue;
      if (!loads[i].miss && loads[i].taken + 2 == cycle) begin
        regfile[loads[i].tag] = loads[i].value;
        regfile[0] = 0;
      end
      if (!loads[i].miss && loads[i].taken + 3 == cycle) begin
        ops[loads[i].uid].completed = 1;
        continue;
      end
      keep.push_back(loads[i]);
    end
    loads = keep;
  endtask

  task automatic resolve(int t, bit mispredict);
    foreach (loads[i]) begin
      if (loads[i].dropped || ops[loads[i].uid].live_issue != loads[i].issue_no) continue;
      if (!mispredict) loads[i].mask[t] = 0;
      else if (loads[i].mask[t]) loads[i].dropped = 1;
      if (loads[i].dropped != ops[loads[i].uid].killed)
        tb_error($sformatf("load unit %s op %0d on checkpoint %0d, the model %s it",
                           loads[i].dropped ? "drops" : "keeps", loads[i].uid, t,
                           ops[loads[i].uid].killed ? "kills" : "keeps"));
      loads[i].dropped = ops[loads[i].uid].killed;
    end
  endtask

  task automatic clear();
    loads = {};
    cancel_valid = 0;
    cancel_tag = 0;
    refill_valid = 0;
    refill_tag = 0;
  endtask

endmodule
