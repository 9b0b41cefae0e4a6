// Free-list conservation: pool and outstanding tags partition every tag but 0
module rq_fl_cons_chk #(
    parameter NUM_PREGS = 128,
    parameter TAG_W = 7,
    parameter NUM_CKPT = 16,
    parameter RESET_FREE_LAST = 96,
    parameter DEPTH = 16
) (
    input wire clk,
    input wire rst_n,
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
    input wire [NUM_CKPT-1:0] rq_ren_release_vec,
    input wire [4*TAG_W-1:0] rq_fl_head_tag,
    input wire [4:0] rq_fl_count,
    input wire [NUM_PREGS-1:0] rq_fl_pool_vec,
    input wire [NUM_CKPT*NUM_PREGS-1:0] rq_fl_avec_q,
    input wire [NUM_PREGS-1:0] rq_fl_free_q,
    input wire [NUM_PREGS-1:0] rq_fl_cmapped_q,
    input wire [4*NUM_PREGS-1:0] rq_fl_pick_q,
    input wire [2:0] rq_fl_pick_count_q,
    input wire [DEPTH*TAG_W-1:0] rq_fl_buf_q,
    input wire [4:0] rq_fl_count_q,
    output reg [NUM_PREGS-1:0] held_q,
    output reg [NUM_PREGS-1:0] cmt_q,
    output reg [NUM_CKPT*NUM_PREGS-1:0] avec_q
);

  localparam [NUM_PREGS-1:0] ALL_TAGS = {{(NUM_PREGS - 1) {1'b1}}, 1'b0};

  integer i;
  integer j;
  integer k;

  // the reset map holds every tag above RESET_FREE_LAST
  localparam [NUM_PREGS-1:0] RESET_MAP = {NUM_PREGS{1'b1}} << (RESET_FREE_LAST + 1);

  // commits in slot order, then returns, then allocations
  reg [NUM_PREGS-1:0] cmt_next;
  reg [NUM_PREGS-1:0] freed;
  reg [NUM_PREGS-1:0] returned;
  reg [NUM_PREGS-1:0] unit_returned;
  reg [NUM_PREGS-1:0] added;
  reg [NUM_PREGS-1:0] held_next;
  reg [NUM_CKPT*NUM_PREGS-1:0] avec_next;

  always @* begin
    cmt_next = cmt_q;
    freed = {NUM_PREGS{1'b0}};
    for (i = 0; i < 4; i = i + 1)
      if (rq_cmt_valid[i] && rq_cmt_rd[i*5+:5] != 5'd0) begin
        cmt_next[rq_cmt_old_tag[i*TAG_W+:TAG_W]] = 1'b0;
        freed[rq_cmt_old_tag[i*TAG_W+:TAG_W]] = 1'b1;
        cmt_next[rq_cmt_new_tag[i*TAG_W+:TAG_W]] = 1'b1;
      end
    cmt_next[0] = 1'b0;
    freed[0] = 1'b0;

    added = {NUM_PREGS{1'b0}};
    for (i = 0; i < 4; i = i + 1)
      if (rq_ren_alloc_valid[i]) added[rq_ren_alloc_tag[i*TAG_W+:TAG_W]] = 1'b1;

    // a mispredict also takes the bundle allocating in its cycle
    returned = {NUM_PREGS{1'b0}};
    for (k = 0; k < NUM_CKPT; k = k + 1)
      if (rq_ren_kill_vec[k]) returned = returned | avec_q[k*NUM_PREGS+:NUM_PREGS] | added;

    // held tags follow the unit's own vectors, so that the pool proof needs no
    // copy of them, and avec_match ties those vectors to the copy above
    unit_returned = {NUM_PREGS{1'b0}};
    for (k = 0; k < NUM_CKPT; k = k + 1)
      if (rq_ren_kill_vec[k]) unit_returned = unit_returned | rq_fl_avec_q[k*NUM_PREGS+:NUM_PREGS] | added;

    for (k = 0; k < NUM_CKPT; k = k + 1) begin
      avec_next[k*NUM_PREGS+:NUM_PREGS] = avec_q[k*NUM_PREGS+:NUM_PREGS];
      for (i = 0; i < 4; i = i + 1)
        if (rq_ren_alloc_valid[i] && rq_ren_alloc_mask[i*NUM_CKPT+k] && !rq_ren_clear_vec[k])
          avec_next[k*NUM_PREGS+rq_ren_alloc_tag[i*TAG_W+:TAG_W]] = 1'b1;
      avec_next[k*NUM_PREGS+:NUM_PREGS] = avec_next[k*NUM_PREGS+:NUM_PREGS] & ~returned;
      if (rq_ren_release_vec[k] || rq_flush) avec_next[k*NUM_PREGS+:NUM_PREGS] = {NUM_PREGS{1'b0}};
    end

    held_next = rq_flush ? cmt_next : (((held_q & ~freed) | added) & ~unit_returned);
  end

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      held_q <= RESET_MAP;
      cmt_q <= RESET_MAP;
      avec_q <= {NUM_CKPT * NUM_PREGS{1'b0}};
    end else begin
      held_q <= held_next;
      cmt_q <= cmt_next;
      avec_q <= avec_next;
    end

  // head tags within the count
  reg heads_ok;
  always @* begin
    heads_ok = 1'b1;
    for (i = 0; i < 4; i = i + 1)
      if (i < rq_fl_count) begin
        if (rq_fl_head_tag[i*TAG_W+:TAG_W] == {TAG_W{1'b0}}) heads_ok = 1'b0;
        if (held_q[rq_fl_head_tag[i*TAG_W+:TAG_W]]) heads_ok = 1'b0;
        for (j = 0; j < i; j = j + 1)
          if (rq_fl_head_tag[i*TAG_W+:TAG_W] == rq_fl_head_tag[j*TAG_W+:TAG_W]) heads_ok = 1'b0;
      end
  end

  // Induction needs the pool split into its parts. The free vector, the four
  // pick registers and the buffer entries within the count share no tag.
  // Entries are compared as decoded vectors, one bit per tag, which the
  // solvers handle far better than tag equalities across the shift.
  reg parts_ok;
  reg [NUM_PREGS-1:0] part;
  reg [NUM_PREGS-1:0] seen;
  always @* begin
    parts_ok = 1'b1;
    seen = rq_fl_free_q;
    for (i = 0; i < 4; i = i + 1) begin
      part = rq_fl_pick_q[i*NUM_PREGS+:NUM_PREGS];
      if ((part & seen) != {NUM_PREGS{1'b0}}) parts_ok = 1'b0;
      seen = seen | part;
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      part = {{(NUM_PREGS - 1) {1'b0}}, i < rq_fl_count_q} << rq_fl_buf_q[i*TAG_W+:TAG_W];
      if ((part & seen) != {NUM_PREGS{1'b0}}) parts_ok = 1'b0;
      seen = seen | part;
    end
  end

  // one tag in each pick register below the pick count, none above
  reg picks_ok;
  reg [NUM_PREGS-1:0] pick;
  always @* begin
    picks_ok = 1'b1;
    for (i = 0; i < 4; i = i + 1) begin
      pick = rq_fl_pick_q[i*NUM_PREGS+:NUM_PREGS];
      if (i < rq_fl_pick_count_q) begin
        if (pick == {NUM_PREGS{1'b0}} || (pick & (pick - 1'b1)) != {NUM_PREGS{1'b0}}) picks_ok = 1'b0;
      end else if (pick != {NUM_PREGS{1'b0}}) picks_ok = 1'b0;
    end
  end

  // allocation vectors hold outstanding tags only
  reg avec_ok;
  always @* begin
    avec_ok = 1'b1;
    for (k = 0; k < NUM_CKPT; k = k + 1)
      if ((rq_fl_avec_q[k*NUM_PREGS+:NUM_PREGS] & ~(held_q & ~cmt_q)) != {NUM_PREGS{1'b0}}) avec_ok = 1'b0;
  end

  wire [5:0] inflight = {1'b0, rq_fl_count_q} + {3'd0, rq_fl_pick_count_q};

  pool_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_fl_pool_vec & held_q) == {NUM_PREGS{1'b0}});
  pool_complete :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_fl_pool_vec | held_q) == ALL_TAGS);
  pool_no_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_fl_pool_vec[0]);
  heads_free :
  assert property (@(posedge clk) disable iff (!rst_n) heads_ok);
  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rq_fl_count <= 5'd16);
  avec_match :
  assert property (@(posedge clk) disable iff (!rst_n) rq_fl_avec_q == avec_q);
  parts_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) parts_ok);
  pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) picks_ok);
  inflight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rq_fl_pick_count_q <= 3'd4 && inflight <= DEPTH);
  cmapped_match :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_fl_cmapped_q & ALL_TAGS) == cmt_q);
  cmt_held :
  assert property (@(posedge clk) disable iff (!rst_n) (cmt_q & ~held_q) == {NUM_PREGS{1'b0}});
  avec_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) avec_ok);

endmodule
