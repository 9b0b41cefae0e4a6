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
    longint unsigned value;
  } div_t;

  div_t pending[$];

  task automatic accept(int uid, bit [6:0] tag, longint unsigned value);
    div_t d;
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
      if (!issue_alive(pending[i].uid, pending[i].issue_no)) continue;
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

  task automatic clear();
    pending = {};
    div_wb_valid = 0;
    div_wb_tag = 0;
  endtask

endmodule
