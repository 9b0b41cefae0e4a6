// Free list with free inputs under the rename contract
module fl_harness #(
    parameter NUM_PREGS = 16,
    parameter TAG_W = 4,
    parameter NUM_CKPT = 16,
    parameter RESET_FREE_LAST = 12
) (
    input wire clk,
    input wire rq_flush,
    input wire [3:0] rq_cmt_valid,
    input wire [4*5-1:0] rq_cmt_rd,
    input wire [4*TAG_W-1:0] rq_cmt_new_tag,
    input wire [4*TAG_W-1:0] rq_cmt_old_tag,
    input wire [3:0] rq_ren_alloc_valid,
    input wire [4*TAG_W-1:0] rq_ren_alloc_tag,
    input wire [4*NUM_CKPT-1:0] rq_ren_alloc_mask,
    input wire [NUM_CKPT-1:0] rq_ren_kill_vec,
    input wire [NUM_CKPT-1:0] rq_ren_clear_vec,
    input wire [NUM_CKPT-1:0] rq_ren_release_vec
);

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire [4*TAG_W-1:0] rq_fl_head_tag;
  wire [4:0] rq_fl_count;
  wire rq_fl_primed;

  rq_fl #(
      .NUM_PREGS(NUM_PREGS),
      .TAG_W(TAG_W),
      .NUM_CKPT(NUM_CKPT),
      .RESET_FREE_LAST(RESET_FREE_LAST)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rq_flush(rq_flush),
      .rq_cmt_valid(rq_cmt_valid),
      .rq_cmt_rd(rq_cmt_rd),
      .rq_cmt_new_tag(rq_cmt_new_tag),
      .rq_cmt_old_tag(rq_cmt_old_tag),
      .rq_ren_alloc_valid(rq_ren_alloc_valid),
      .rq_ren_alloc_tag(rq_ren_alloc_tag),
      .rq_ren_alloc_mask(rq_ren_alloc_mask),
      .rq_ren_kill_vec(rq_ren_kill_vec),
      .rq_ren_clear_vec(rq_ren_clear_vec),
      .rq_ren_release_vec(rq_ren_release_vec),
      .rq_fl_head_tag(rq_fl_head_tag),
      .rq_fl_count(rq_fl_count),
      .rq_fl_primed(rq_fl_primed)
  );

  wire [NUM_PREGS-1:0] held;
  wire [NUM_PREGS-1:0] committed;

  rq_fl_cons_chk #(
      .NUM_PREGS(NUM_PREGS),
      .TAG_W(TAG_W),
      .NUM_CKPT(NUM_CKPT),
      .RESET_FREE_LAST(RESET_FREE_LAST)
  ) chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_flush(rq_flush),
      .rq_cmt_valid(rq_cmt_valid),
      .rq_cmt_rd(rq_cmt_rd),
      .rq_cmt_new_tag(rq_cmt_new_tag),
      .rq_cmt_old_tag(rq_cmt_old_tag),
      .rq_ren_alloc_valid(rq_ren_alloc_valid),
      .rq_ren_alloc_tag(rq_ren_alloc_tag),
      .rq_ren_alloc_mask(rq_ren_alloc_mask),
      .rq_ren_kill_vec(rq_ren_kill_vec),
      .rq_ren_clear_vec(rq_ren_clear_vec),
      .rq_ren_release_vec(rq_ren_release_vec),
      .rq_fl_head_tag(rq_fl_head_tag),
      .rq_fl_count(rq_fl_count),
      .rq_fl_pool_vec(dut.rq_fl_pool_vec),
      .rq_fl_avec_q(dut.rq_fl_avec_q),
      .rq_fl_free_q(dut.rq_fl_free_q),
      .rq_fl_cmapped_q(dut.rq_fl_cmapped_q),
      .rq_fl_pick_q(dut.rq_fl_pick_q),
      .rq_fl_pick_count_q(dut.rq_fl_pick_count_q),
      .rq_fl_buf_q(dut.rq_fl_buf_q),
      .rq_fl_count_q(dut.rq_fl_count_q),
      .held_q(held),
      .cmt_q(committed),
      .avec_q()
  );

  integer i;
  integer k;

  // tags still under some checkpoint cannot commit
  reg [NUM_PREGS-1:0] killable;
  always @* begin
    killable = {NUM_PREGS{1'b0}};
    for (k = 0; k < NUM_CKPT; k = k + 1) killable = killable | dut.rq_fl_avec_q[k*NUM_PREGS+:NUM_PREGS];
  end

  // allocation takes head tags in order, within the count, and a bundle
  // allocating in a mispredict cycle is younger than the branch
  reg alloc_ok;
  reg [2:0] pops;
  always @* begin
    alloc_ok = 1'b1;
    pops = 3'd0;
    for (i = 0; i < 4; i = i + 1)
      if (rq_ren_alloc_valid[i]) begin
        if (rq_ren_alloc_tag[i*TAG_W+:TAG_W] != rq_fl_head_tag[pops[1:0]*TAG_W+:TAG_W]) alloc_ok = 1'b0;
        pops = pops + 3'd1;
      end
    if (pops > rq_fl_count) alloc_ok = 1'b0;
    for (i = 0; i < 4; i = i + 1)
      if (rq_ren_alloc_valid[i] && (rq_ren_alloc_mask[i*NUM_CKPT+:NUM_CKPT] & rq_ren_kill_vec) != rq_ren_kill_vec)
        alloc_ok = 1'b0;
  end

  // commits: contiguous, new tag held and no longer killable, old tag committed
  reg commit_ok;
  reg [NUM_PREGS-1:0] cmt_now;
  reg [NUM_PREGS-1:0] new_seen;
  reg [TAG_W-1:0] new_tag;
  reg [TAG_W-1:0] old_tag;
  always @* begin
    commit_ok = 1'b1;
    cmt_now = committed;
    new_seen = {NUM_PREGS{1'b0}};
    for (i = 0; i < 4; i = i + 1) begin
      new_tag = rq_cmt_new_tag[i*TAG_W+:TAG_W];
      old_tag = rq_cmt_old_tag[i*TAG_W+:TAG_W];
      if (i > 0 && rq_cmt_valid[i] && !rq_cmt_valid[i-1]) commit_ok = 1'b0;
      if (rq_cmt_valid[i]) begin
        if (rq_cmt_rd[i*5+:5] == 5'd0) begin
          if (new_tag != {TAG_W{1'b0}} || old_tag != {TAG_W{1'b0}}) commit_ok = 1'b0;
        end else begin
          if (new_tag == {TAG_W{1'b0}}) commit_ok = 1'b0;
          if (!held[new_tag] || committed[new_tag] || killable[new_tag] || new_seen[new_tag]) commit_ok = 1'b0;
          if (old_tag != {TAG_W{1'b0}} && !cmt_now[old_tag]) commit_ok = 1'b0;
          new_seen[new_tag] = 1'b1;
          cmt_now[old_tag] = 1'b0;
          cmt_now[new_tag] = 1'b1;
        end
      end
    end
  end

  // resolve, mispredict and flush vectors
  wire kill_onehot = rq_ren_kill_vec != {NUM_CKPT{1'b0}} &&
      (rq_ren_kill_vec & (rq_ren_kill_vec - 1'b1)) == {NUM_CKPT{1'b0}};
  wire clear_onehot = rq_ren_clear_vec != {NUM_CKPT{1'b0}} &&
      (rq_ren_clear_vec & (rq_ren_clear_vec - 1'b1)) == {NUM_CKPT{1'b0}};
  reg branch_ok;
  always @* begin
    if (rq_flush)
      branch_ok = rq_ren_kill_vec == {NUM_CKPT{1'b0}} && rq_ren_clear_vec == {NUM_CKPT{1'b0}} &&
          rq_ren_release_vec == {NUM_CKPT{1'b1}};
    else if (rq_ren_kill_vec != {NUM_CKPT{1'b0}})
      branch_ok = kill_onehot && rq_ren_clear_vec == {NUM_CKPT{1'b0}} &&
          (rq_ren_release_vec & rq_ren_kill_vec) == rq_ren_kill_vec;
    else if (rq_ren_clear_vec != {NUM_CKPT{1'b0}})
      branch_ok = clear_onehot && rq_ren_release_vec == rq_ren_clear_vec;
    else
      branch_ok = rq_ren_release_vec == {NUM_CKPT{1'b0}};
  end

  always @* begin
    assume (alloc_ok);
    assume (commit_ok);
    assume (branch_ok);
  end

endmodule
