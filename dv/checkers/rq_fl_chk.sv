// Free-list invariants
module rq_fl_chk #(
    parameter NUM_PREGS = 128,
    parameter TAG_W = 7,
    parameter NUM_CKPT = 16,
    parameter SLOTS = 4,
    parameter DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic rq_flush,
    input logic [SLOTS-1:0] rq_ren_alloc_valid,
    input logic [SLOTS*TAG_W-1:0] rq_ren_alloc_tag,
    input logic [NUM_CKPT-1:0] rq_ren_kill_vec,
    input logic [NUM_PREGS-1:0] rq_fl_free_q,
    input logic [SLOTS*NUM_PREGS-1:0] rq_fl_pick_q,
    input logic [DEPTH*TAG_W-1:0] rq_fl_buf_q,
    input logic [4:0] rq_fl_count_q,
    input logic [NUM_PREGS-1:0] rq_fl_pool_vec,
    input logic [NUM_PREGS-1:0] rq_fl_ret_vec,
    input logic [NUM_CKPT*NUM_PREGS-1:0] rq_fl_avec_q
);

  // how many places hold each tag
  logic dup;
  logic alloc_zero;
  logic alloc_outside;
  logic [NUM_PREGS-1:0] stale;

  always_comb begin
    int unsigned seen[NUM_PREGS];
    dup = 1'b0;
    for (int b = 0; b < NUM_PREGS; b++) begin
      seen[b] = rq_fl_free_q[b];
      for (int r = 0; r < SLOTS; r++) seen[b] += rq_fl_pick_q[r*NUM_PREGS+b];
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (i < rq_fl_count_q) seen[rq_fl_buf_q[i*TAG_W+:TAG_W]] += 1;
    end
    for (int b = 0; b < NUM_PREGS; b++) if (seen[b] > 1) dup = 1'b1;

    alloc_zero = 1'b0;
    alloc_outside = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (rq_ren_alloc_valid[i]) begin
        if (rq_ren_alloc_tag[i*TAG_W+:TAG_W] == '0) alloc_zero = 1'b1;
        if (!rq_fl_pool_vec[rq_ren_alloc_tag[i*TAG_W+:TAG_W]]) alloc_outside = 1'b1;
      end
    end
  end

  always_comb begin
    stale = '0;
    for (int k = 0; k < NUM_CKPT; k++) stale |= rq_fl_avec_q[k*NUM_PREGS+:NUM_PREGS];
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rq_fl_count_q <= DEPTH);
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) !dup);
  a_tag0_not_free :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_fl_pool_vec[0]);
  a_tag0_not_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_zero);
  a_alloc_from_pool :
  assert property (@(posedge clk) disable iff (!rst_n) !alloc_outside);
  a_pop_within_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      rq_ren_alloc_valid
  ) <= rq_fl_count_q);
  a_returned_tags_gone :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ren_kill_vec != '0 |=> (stale & $past(
      rq_fl_ret_vec
  )) == '0);
  a_pool_not_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) (stale & rq_fl_pool_vec) == '0);
  a_empty_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_flush |=> rq_fl_count_q == '0 && rq_fl_pick_q == '0 && stale == '0);

endmodule


bind rq_fl rq_fl_chk #(
    .NUM_PREGS(NUM_PREGS),
    .TAG_W(TAG_W),
    .NUM_CKPT(NUM_CKPT),
    .SLOTS(RQ_SLOTS),
    .DEPTH(RQ_TAGBUF_DEPTH)
) u_rq_fl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_flush(rq_flush),
    .rq_ren_alloc_valid(rq_ren_alloc_valid),
    .rq_ren_alloc_tag(rq_ren_alloc_tag),
    .rq_ren_kill_vec(rq_ren_kill_vec),
    .rq_fl_free_q(rq_fl_free_q),
    .rq_fl_pick_q(rq_fl_pick_q),
    .rq_fl_buf_q(rq_fl_buf_q),
    .rq_fl_count_q(rq_fl_count_q),
    .rq_fl_pool_vec(rq_fl_pool_vec),
    .rq_fl_ret_vec(rq_fl_ret_vec),
    .rq_fl_avec_q(rq_fl_avec_q)
);
