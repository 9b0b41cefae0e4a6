// Busy-table invariants
module rq_bsy_chk (
    clk,
    rst_n,
    rq_ren_alloc_valid,
    rq_ren_alloc_tag,
    rq_sel_wk_valid,
    rq_sel_wk_tag,
    rq_bsy_rdy_q,
    rq_bsy_vec_q,
    rq_rpl_live_q
);

  `include "rq_defs.vh"

  input logic clk;
  input logic rst_n;
  input logic [RQ_SLOTS-1:0] rq_ren_alloc_valid;
  input logic [RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_alloc_tag;
  input logic [RQ_NUM_BUSES-1:0] rq_sel_wk_valid;
  input logic [RQ_NUM_BUSES*RQ_TAG_W-1:0] rq_sel_wk_tag;
  input logic [RQ_NUM_PREGS-1:0] rq_bsy_rdy_q;
  input logic [RQ_NUM_PREGS*RQ_NUM_SHADOW-1:0] rq_bsy_vec_q;
  input logic [RQ_NUM_SHADOW-1:0] rq_rpl_live_q;

  logic [RQ_NUM_SHADOW-1:0] held_bits;
  logic [ RQ_NUM_PREGS-1:0] vec_busy;

  always_comb begin
    held_bits = '0;
    vec_busy  = '0;
    for (int tag = 0; tag < RQ_NUM_PREGS; tag++) begin
      held_bits |= rq_bsy_vec_q[tag*RQ_NUM_SHADOW+:RQ_NUM_SHADOW];
      vec_busy[tag] = |rq_bsy_vec_q[tag*RQ_NUM_SHADOW+:RQ_NUM_SHADOW] && !rq_bsy_rdy_q[tag];
    end
  end

  // allocation never meets a broadcast of the same tag
  for (genvar slot = 0; slot < RQ_SLOTS; slot++) begin : g_slot
    for (genvar bus = 0; bus < RQ_NUM_BUSES; bus++) begin : g_bus
      a_alloc_vs_bus :
      assert property (@(posedge clk) disable iff (!rst_n)
          !(rq_ren_alloc_valid[slot] && rq_sel_wk_valid[bus] &&
            rq_ren_alloc_tag[slot*RQ_TAG_W+:RQ_TAG_W] == rq_sel_wk_tag[bus*RQ_TAG_W+:RQ_TAG_W]))
      else
        $error(
            "tag %0d allocated and broadcast on bus %0d in one cycle",
            rq_ren_alloc_tag[slot*RQ_TAG_W+:RQ_TAG_W],
            bus
        );
    end
  end

  a_tag0_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_bsy_rdy_q[0] && rq_bsy_vec_q[RQ_NUM_SHADOW-1:0] == '0)
  else $error("tag 0 is not ready with an empty vector");

  a_vec_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) vec_busy == '0)
  else $error("busy tag holds a shadow vector: %h", vec_busy);

  a_vec_live :
  assert property (@(posedge clk) disable iff (!rst_n) (held_bits & ~rq_rpl_live_q) == '0)
  else $error("busy table holds shadow bits %b of slots not live (%b)", held_bits, rq_rpl_live_q);

endmodule

bind rq_top rq_bsy_chk u_bsy_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_ren_alloc_valid(rq_ren_alloc_valid),
    .rq_ren_alloc_tag(rq_ren_alloc_tag),
    .rq_sel_wk_valid(rq_sel_wk_valid),
    .rq_sel_wk_tag(rq_sel_wk_tag),
    .rq_bsy_rdy_q(u_bsy.rq_bsy_rdy_q),
    .rq_bsy_vec_q(u_bsy.rq_bsy_vec_q),
    .rq_rpl_live_q(u_rpl.rq_rpl_live_q)
);
