// Divider with a variable latency, one result tag a cycle
module rq_tb_div (
    input bit clk,
    output bit div_wb_valid,
    output bit [6:0] div_wb_tag
);
  import rq_tb_pkg::*;

  typedef struct {
    int uid;
    int issue_no;
    int due;
    bit [6:0] tag;
    bit [15:0] mask;
    bit dropped;
    longint unsigned value;
  } div_t;

  div_t pending[$];

  task automatic accept(int uid, bit [6:0] tag, longint unsigned value, bit [15:0] mask);
    div_t d;
    d.mask = mask;
    d.dropped = 0;
    d.uid = uid;
    d.issue_no = ops[uid].live_issue;
    d.due = cycle + (ops[uid].p.div_latency < 2 ? 2 : ops[uid].p.div_latency);
    d.tag = tag;
    d.value = value;
    pending.push_back(d);
  endtask

  // one broadcast for the oldest result that is due
  task automatic decide(output int uid);
    div_t keep[$];
    uid = -1;
    div_wb_valid = 0;
    div_wb_tag = 0;
    foreach (pending[i]) begin
      if (pending[i].dropped || !issue_alive(pending[i].uid, pending[i].issue_no)) continue;
      if (uid < 0 && pending[i].due <= cycle) begin
        uid = pending[i].uid;
        div_wb_valid = pending[i].tag != 0;
        div_wb_tag = pending[i].tag;
        regfile[pending[i].tag] = pending[i].value;
        regfile[0] = 0;
        ops[uid].completed = 1;
      end else keep.push_back(pending[i]);
    end
    pending = keep;
  endtask

  task automatic resolve(int t, bit mispredict);
    foreach (pending[i]) begin
      if (pending[i].dropped || ops[pending[i].uid].live_issue != pending[i].issue_no) continue;
      if (!mispredict) pending[i].mask[t] = 0;
      else if (pending[i].mask[t]) pending[i].dropped = 1;
      if (pending[i].dropped != ops[pending[i].uid].killed)
        tb_error($sformatf("divider %s op %0d on checkpoint %0d, the model %s it",
                           pending[i].dropped ? "drops" : "keeps", pending[i].uid, t,
                           ops[pending[i].uid].killed ? "kills" : "keeps"));
      pending[i].dropped = ops[pending[i].uid].killed;
    end
  endtask

  task automatic clear();
    pending = {};
    div_wb_valid = 0;
    div_wb_tag = 0;
  endtask

endmodule
