// Test plan cover points, bound at rq_top
module rq_cover_points #(
    parameter SPLIT = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [3:0] rq_disp_valid,
    input wire rq_disp_ready,
    input wire [5:0] rq_iss_valid,
    input wire rq_flush,
    input wire [2:0] rq_evt_stall_region,
    input wire rq_evt_stall_tags,
    input wire rq_evt_stall_recover,
    input wire [7:0] rq_sel_wk_valid,
    input wire [55:0] rq_sel_wk_tag,
    input wire [15:0] rq_ren_kill_vec,
    input wire [3:0] rq_rpl_cancel_vec,
    input wire [3:0] rq_ren_alloc_valid,
    input wire [63:0] rq_iq_free_vec,
    input wire [127:0] rq_fl_pool_vec,
    input wire [3:0] rn1_valid,
    input wire [19:0] rn1_rs1,
    input wire [19:0] rn1_rs2,
    input wire [19:0] rn1_rd,
    input wire [55:0] rn1_src_tag,
    input wire [3:0] rn2_valid,
    input wire [55:0] rn2_src_tag,
    input wire [3:0] ds_valid,
    input wire [55:0] ds_src_tag,
    input wire [7:0] ds_pending
);

  // a valid tag bus carries this nonzero tag
  function automatic bit on_bus(input logic [6:0] tag);
    on_bus = 1'b0;
    for (int bus = 0; bus < 8; bus++)
      if (rq_sel_wk_valid[bus] && rq_sel_wk_tag[bus*7+:7] == tag && tag != 7'd0) on_bus = 1'b1;
  endfunction

  // broadcast of a source's tag while its op is in the dispatch cycle, RN2 or DS
  wire transfer = rq_disp_ready && rq_disp_valid[0];
  logic bcast_dispatch;
  logic bcast_rn2;
  logic bcast_ds;

  always_comb begin
    bcast_dispatch = 1'b0;
    bcast_rn2 = 1'b0;
    bcast_ds = 1'b0;
    for (int slot = 0; slot < 4; slot++) begin
      if (transfer && rn1_valid[slot] && rn1_rs1[slot*5+:5] != 0 && on_bus(rn1_src_tag[slot*14+:7]))
        bcast_dispatch = 1'b1;
      if (transfer && rn1_valid[slot] && rn1_rs2[slot*5+:5] != 0 && on_bus(rn1_src_tag[slot*14+7+:7]))
        bcast_dispatch = 1'b1;
      for (int source = 0; source < 2; source++) begin
        if (rn2_valid[slot] && on_bus(rn2_src_tag[(2*slot+source)*7+:7])) bcast_rn2 = 1'b1;
        if (ds_valid[slot] && ds_pending[2*slot+source] && on_bus(ds_src_tag[(2*slot+source)*7+:7]))
          bcast_ds = 1'b1;
      end
    end
  end

  // four renames of one bundle to the same register
  wire same_rd_bundle = rq_ren_alloc_valid == 4'hf && rn1_rd[9:5] == rn1_rd[4:0] &&
                        rn1_rd[14:10] == rn1_rd[4:0] && rn1_rd[19:15] == rn1_rd[4:0];

  // at most two bundles of tags left in the free vector, pick stages and tag buffer
  wire pool_low = $countones(rq_fl_pool_vec) <= 8;

  // 7-bit region full, both narrow regions empty
  wire wide_only = SPLIT != 0 && rq_iq_free_vec[63:32] == 32'd0 && &rq_iq_free_vec[31:0];

  default clocking cb @(posedge clk);
  endclocking

  // the requirements' corner cases
  cover_broadcast_with_dispatch :
  cover property (disable iff (!rst_n) bcast_dispatch);
  cover_mispredict_with_cancel :
  cover property (disable iff (!rst_n) rq_ren_kill_vec != 0 && rq_rpl_cancel_vec != 0);
  cover_bundle_same_rd :
  cover property (disable iff (!rst_n) same_rd_bundle);
  cover_flush_pool_low :
  cover property (disable iff (!rst_n) rq_flush && pool_low);
  cover_wide_burst :
  cover property (disable iff (!rst_n) wide_only);

  // neighbours of the corner cases and the stall events
  cover_broadcast_in_rn2 :
  cover property (disable iff (!rst_n) bcast_rn2);
  cover_broadcast_in_ds :
  cover property (disable iff (!rst_n) bcast_ds);
  cover_flush_pool_empty :
  cover property (disable iff (!rst_n) rq_flush && rq_fl_pool_vec == 0);
  cover_stall_r5 :
  cover property (disable iff (!rst_n) rq_evt_stall_region[0]);
  cover_stall_r6 :
  cover property (disable iff (!rst_n) rq_evt_stall_region[1]);
  cover_stall_r7 :
  cover property (disable iff (!rst_n) rq_evt_stall_region[2]);
  cover_stall_tags :
  cover property (disable iff (!rst_n) rq_evt_stall_tags);
  cover_stall_recover :
  cover property (disable iff (!rst_n) rq_evt_stall_recover);
  cover_six_ports :
  cover property (disable iff (!rst_n) rq_iss_valid == 6'h3f);

endmodule

bind rq_top rq_cover_points #(
    .SPLIT(RQ_SPLIT)
) u_cover_points (
    .clk(clk),
    .rst_n(rst_n),
    .rq_disp_valid(rq_disp_valid),
    .rq_disp_ready(rq_disp_ready),
    .rq_iss_valid(rq_iss_valid),
    .rq_flush(rq_flush),
    .rq_evt_stall_region(rq_evt_stall_region),
    .rq_evt_stall_tags(rq_evt_stall_tags),
    .rq_evt_stall_recover(rq_evt_stall_recover),
    .rq_sel_wk_valid(rq_sel_wk_valid),
    .rq_sel_wk_tag(rq_sel_wk_tag),
    .rq_ren_kill_vec(rq_ren_kill_vec),
    .rq_rpl_cancel_vec(rq_rpl_cancel_vec),
    .rq_ren_alloc_valid(rq_ren_alloc_valid),
    .rq_iq_free_vec(rq_iq_free_vec),
    .rq_fl_pool_vec(u_fl.rq_fl_pool_vec),
    .rn1_valid(u_ren.rq_ren_rn1_valid),
    .rn1_rs1(u_ren.rq_ren_rn1_rs1),
    .rn1_rs2(u_ren.rq_ren_rn1_rs2),
    .rn1_rd(u_ren.rq_ren_rn1_rd),
    .rn1_src_tag(u_ren.rq_ren_rn1_src_tag),
    .rn2_valid(rq_ren_rn2_valid),
    .rn2_src_tag(rq_ren_rn2_src_tag),
    .ds_valid(u_stq.rq_stq_valid_q),
    .ds_src_tag(u_stq.rq_stq_src_tag_q),
    .ds_pending(u_stq.rq_stq_pending_ds)
);
