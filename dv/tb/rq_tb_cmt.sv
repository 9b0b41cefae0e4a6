// Commit: plays the reorder buffer from the rename reports
module rq_tb_cmt (
    input bit clk,
    output bit [3:0] cmt_valid,
    output bit [19:0] cmt_rd,
    output bit [27:0] cmt_new_tag,
    output bit [27:0] cmt_old_tag
);
  import rq_tb_pkg::*;

  int skip_pct = 0;
  bit stop = 0;
  int rob[$];

  task automatic push(int uid);
    rob.push_back(uid);
  endtask

  function automatic bit can_commit(int uid);
    if (ops[uid].killed || !ops[uid].reported || !ops[uid].completed) return 0;
    if (ops[uid].mask != 0) return 0;
    if (ops[uid].p.cls == CLS_BRANCH && !ops[uid].resolved) return 0;
    return 1;
  endfunction

  // up to four ops from the head, in order
  task automatic decide(output int uids[$]);
    uids = {};
    cmt_valid = 0;
    cmt_rd = 0;
    cmt_new_tag = 0;
    cmt_old_tag = 0;
    while (rob.size() > 0 && ops[rob[0]].killed) void'(rob.pop_front());
    if (stop || (($urandom % 100) < skip_pct)) return;
    for (int s = 0; s < 4 && s < rob.size(); s++) begin
      if (!can_commit(rob[s])) break;
      uids.push_back(rob[s]);
      cmt_valid[s] = 1;
      cmt_rd[s*5+:5] = ops[rob[s]].p.rd;
      cmt_new_tag[s*7+:7] = ops[rob[s]].new_tag;
      cmt_old_tag[s*7+:7] = ops[rob[s]].old_tag;
    end
    repeat (uids.size()) void'(rob.pop_front());
  endtask

  // This cycle's commits stay on the port, because a flush applies them first.
  task automatic clear();
    rob = {};
  endtask

endmodule
