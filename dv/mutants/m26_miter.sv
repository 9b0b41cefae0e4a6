// Equivalence miter of rename and DS against the m26 copy of rename
//
// Side 0 is rq_ren with rq_stq, side 1 the same with rq_ren_mutant, the row's
// copy. Both sides take the same free inputs and start in reset, with the
// registers that have no reset holding the same values. Every output of both
// units must match, except the two checkpoint fields. The RN2 field is
// compared only in slots whose valid is high, and the DS field only in slots
// that write the queue. The state assertions are the induction invariant.
module rq_m26_miter (
    input wire clk,
    input wire rst_n,
    input wire [3:0] rq_disp_valid,
    input wire [11:0] rq_disp_class,
    input wire [19:0] rq_disp_rs1,
    input wire [19:0] rq_disp_rs2,
    input wire [19:0] rq_disp_rd,
    input wire [63:0] rq_disp_mask,
    input wire [15:0] rq_disp_ckpt,
    input wire [255:0] rq_disp_payload,
    input wire rq_br_valid,
    input wire rq_br_mispredict,
    input wire [3:0] rq_br_tag,
    input wire [3:0] rq_cmt_valid,
    input wire [19:0] rq_cmt_rd,
    input wire [27:0] rq_cmt_new_tag,
    input wire rq_flush,
    input wire [27:0] rq_fl_head_tag,
    input wire [4:0] rq_fl_count,
    input wire rq_fl_primed,
    input wire [7:0] rq_bsy_rn2_rdy,
    input wire [31:0] rq_bsy_rn2_vec,
    input wire [7:0] rq_sel_wk_valid,
    input wire [55:0] rq_sel_wk_tag,
    input wire [31:0] rq_sel_wk_vec,
    input wire [3:0] rq_sel_ewk_valid,
    input wire [27:0] rq_sel_ewk_tag,
    input wire [3:0] rq_rpl_cancel_vec,
    input wire [3:0] rq_rpl_confirm_vec,
    input wire [63:0] rq_iq_free_vec,
    input wire [41:0] rq_iq_port_cnt
);

  `include "rq_defs.vh"
  `include "rq_build.vh"

  localparam S = RQ_SLOTS;
  localparam T = RQ_TAG_W;
  localparam C = RQ_NUM_CKPT;
  localparam CW = RQ_CKPT_W;

  // two copies, wired as in rq_top
  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      wire rq_disp_ready;
      wire [S-1:0] rq_rpt_valid;
      wire [S*T-1:0] rq_rpt_new_tag;
      wire [S*T-1:0] rq_rpt_old_tag;
      wire [S-1:0] rq_ren_alloc_valid;
      wire [S*T-1:0] rq_ren_alloc_tag;
      wire [S*C-1:0] rq_ren_alloc_mask;
      wire [C-1:0] rq_ren_kill_vec;
      wire [C-1:0] rq_ren_clear_vec;
      wire [C-1:0] rq_ren_release_vec;
      wire [S-1:0] rq_ren_rn2_valid;
      wire [S*RQ_CLASS_W-1:0] rq_ren_rn2_class;
      wire [2*S*T-1:0] rq_ren_rn2_src_tag;
      wire [S*T-1:0] rq_ren_rn2_dst_tag;
      wire [S*C-1:0] rq_ren_rn2_mask;
      wire [S*CW-1:0] rq_ren_rn2_ckpt;
      wire [S*RQ_PAYLOAD_W-1:0] rq_ren_rn2_payload;
      wire rq_stq_take;
      wire [2:0] rq_evt_renamed;
      wire rq_evt_stall_tags;
      wire rq_evt_stall_recover;
      wire rq_evt_mispredict;
      wire rq_evt_flush;
      wire [S-1:0] rq_stq_wr_valid;
      wire [S*RQ_ENTRY_W-1:0] rq_stq_wr_entry;
      wire [S*RQ_NUM_ENTRIES-1:0] rq_stq_wr_hot;
      wire [S*RQ_PORT_W-1:0] rq_stq_wr_port;
      wire [S*RQ_CLASS_W-1:0] rq_stq_wr_class;
      wire [2*S*T-1:0] rq_stq_wr_src_tag;
      wire [2*S-1:0] rq_stq_wr_src_rdy;
      wire [2*S*RQ_NUM_SHADOW-1:0] rq_stq_wr_src_vec;
      wire [2*S*RQ_NUM_LATE_BUSES-1:0] rq_stq_wr_src_ematch;
      wire [S*T-1:0] rq_stq_wr_dst_tag;
      wire [S*C-1:0] rq_stq_wr_mask;
      wire [S*CW-1:0] rq_stq_wr_ckpt;
      wire [S*RQ_PAYLOAD_W-1:0] rq_stq_wr_payload;
      wire [RQ_NUM_REGIONS-1:0] rq_evt_stall_region;

      if (side == 0) begin : g_ren
        rq_ren u_ren (.*);
      end else begin : g_ren
        rq_ren_mutant u_ren (.*);
      end

      rq_stq #(
          .NUM_ENTRIES(RQ_NUM_ENTRIES),
          .SPLIT(RQ_SPLIT)
      ) u_stq (
          .*
      );
    end
  endgenerate

  // reset in the first cycle
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // outputs
  wire outputs_equal =
      g_side[0].rq_disp_ready == g_side[1].rq_disp_ready &&
      g_side[0].rq_rpt_valid == g_side[1].rq_rpt_valid &&
      g_side[0].rq_rpt_new_tag == g_side[1].rq_rpt_new_tag &&
      g_side[0].rq_rpt_old_tag == g_side[1].rq_rpt_old_tag &&
      g_side[0].rq_ren_alloc_valid == g_side[1].rq_ren_alloc_valid &&
      g_side[0].rq_ren_alloc_tag == g_side[1].rq_ren_alloc_tag &&
      g_side[0].rq_ren_alloc_mask == g_side[1].rq_ren_alloc_mask &&
      g_side[0].rq_ren_kill_vec == g_side[1].rq_ren_kill_vec &&
      g_side[0].rq_ren_clear_vec == g_side[1].rq_ren_clear_vec &&
      g_side[0].rq_ren_release_vec == g_side[1].rq_ren_release_vec &&
      g_side[0].rq_ren_rn2_valid == g_side[1].rq_ren_rn2_valid &&
      g_side[0].rq_ren_rn2_class == g_side[1].rq_ren_rn2_class &&
      g_side[0].rq_ren_rn2_src_tag == g_side[1].rq_ren_rn2_src_tag &&
      g_side[0].rq_ren_rn2_dst_tag == g_side[1].rq_ren_rn2_dst_tag &&
      g_side[0].rq_ren_rn2_mask == g_side[1].rq_ren_rn2_mask &&
      g_side[0].rq_ren_rn2_payload == g_side[1].rq_ren_rn2_payload &&
      g_side[0].rq_stq_take == g_side[1].rq_stq_take &&
      g_side[0].rq_evt_renamed == g_side[1].rq_evt_renamed &&
      g_side[0].rq_evt_stall_tags == g_side[1].rq_evt_stall_tags &&
      g_side[0].rq_evt_stall_recover == g_side[1].rq_evt_stall_recover &&
      g_side[0].rq_evt_mispredict == g_side[1].rq_evt_mispredict &&
      g_side[0].rq_evt_flush == g_side[1].rq_evt_flush &&
      g_side[0].rq_stq_wr_valid == g_side[1].rq_stq_wr_valid &&
      g_side[0].rq_stq_wr_entry == g_side[1].rq_stq_wr_entry &&
      g_side[0].rq_stq_wr_hot == g_side[1].rq_stq_wr_hot &&
      g_side[0].rq_stq_wr_port == g_side[1].rq_stq_wr_port &&
      g_side[0].rq_stq_wr_class == g_side[1].rq_stq_wr_class &&
      g_side[0].rq_stq_wr_src_tag == g_side[1].rq_stq_wr_src_tag &&
      g_side[0].rq_stq_wr_src_rdy == g_side[1].rq_stq_wr_src_rdy &&
      g_side[0].rq_stq_wr_src_vec == g_side[1].rq_stq_wr_src_vec &&
      g_side[0].rq_stq_wr_src_ematch == g_side[1].rq_stq_wr_src_ematch &&
      g_side[0].rq_stq_wr_dst_tag == g_side[1].rq_stq_wr_dst_tag &&
      g_side[0].rq_stq_wr_mask == g_side[1].rq_stq_wr_mask &&
      g_side[0].rq_stq_wr_payload == g_side[1].rq_stq_wr_payload &&
      g_side[0].rq_evt_stall_region == g_side[1].rq_evt_stall_region;

  // checkpoint fields under their valids
  reg [S-1:0] rn2_ckpt_equal;
  reg [S-1:0] wr_ckpt_equal;
  integer slot;
  always @* begin
    for (slot = 0; slot < S; slot = slot + 1) begin
      rn2_ckpt_equal[slot] = !g_side[0].rq_ren_rn2_valid[slot] ||
          g_side[0].rq_ren_rn2_ckpt[slot*CW+:CW] == g_side[1].rq_ren_rn2_ckpt[slot*CW+:CW];
      wr_ckpt_equal[slot] = !(|g_side[0].rq_stq_wr_hot[slot*RQ_NUM_ENTRIES+:RQ_NUM_ENTRIES]) ||
          g_side[0].rq_stq_wr_ckpt[slot*CW+:CW] == g_side[1].rq_stq_wr_ckpt[slot*CW+:CW];
    end
  end

  // rename state
  wire ren_state_equal =
      g_side[0].g_ren.u_ren.rq_ren_skid_valid_q == g_side[1].g_ren.u_ren.rq_ren_skid_valid_q &&
      g_side[0].g_ren.u_ren.rq_ren_skid_class_q == g_side[1].g_ren.u_ren.rq_ren_skid_class_q &&
      g_side[0].g_ren.u_ren.rq_ren_skid_rs1_q == g_side[1].g_ren.u_ren.rq_ren_skid_rs1_q &&
      g_side[0].g_ren.u_ren.rq_ren_skid_rs2_q == g_side[1].g_ren.u_ren.rq_ren_skid_rs2_q &&
      g_side[0].g_ren.u_ren.rq_ren_skid_rd_q == g_side[1].g_ren.u_ren.rq_ren_skid_rd_q &&
      g_side[0].g_ren.u_ren.rq_ren_skid_mask_q == g_side[1].g_ren.u_ren.rq_ren_skid_mask_q &&
      g_side[0].g_ren.u_ren.rq_ren_skid_ckpt_q == g_side[1].g_ren.u_ren.rq_ren_skid_ckpt_q &&
      g_side[0].g_ren.u_ren.rq_ren_skid_payload_q == g_side[1].g_ren.u_ren.rq_ren_skid_payload_q &&
      g_side[0].g_ren.u_ren.rq_ren_map_q == g_side[1].g_ren.u_ren.rq_ren_map_q &&
      g_side[0].g_ren.u_ren.rq_ren_cmap_q == g_side[1].g_ren.u_ren.rq_ren_cmap_q &&
      g_side[0].g_ren.u_ren.rq_ren_ckpt_live_q == g_side[1].g_ren.u_ren.rq_ren_ckpt_live_q &&
      g_side[0].g_ren.u_ren.rq_ren_rn2_valid_q == g_side[1].g_ren.u_ren.rq_ren_rn2_valid_q &&
      g_side[0].g_ren.u_ren.rq_ren_rn2_class_q == g_side[1].g_ren.u_ren.rq_ren_rn2_class_q &&
      g_side[0].g_ren.u_ren.rq_ren_rn2_src_tag_q == g_side[1].g_ren.u_ren.rq_ren_rn2_src_tag_q &&
      g_side[0].g_ren.u_ren.rq_ren_rn2_dst_tag_q == g_side[1].g_ren.u_ren.rq_ren_rn2_dst_tag_q &&
      g_side[0].g_ren.u_ren.rq_ren_rn2_old_tag_q == g_side[1].g_ren.u_ren.rq_ren_rn2_old_tag_q &&
      g_side[0].g_ren.u_ren.rq_ren_rn2_rd_q == g_side[1].g_ren.u_ren.rq_ren_rn2_rd_q &&
      g_side[0].g_ren.u_ren.rq_ren_rn2_mask_q == g_side[1].g_ren.u_ren.rq_ren_rn2_mask_q &&
      g_side[0].g_ren.u_ren.rq_ren_rn2_payload_q == g_side[1].g_ren.u_ren.rq_ren_rn2_payload_q &&
      g_side[0].g_ren.u_ren.rq_ren_rpt_valid_q == g_side[1].g_ren.u_ren.rq_ren_rpt_valid_q &&
      g_side[0].g_ren.u_ren.rq_ren_rpt_new_tag_q == g_side[1].g_ren.u_ren.rq_ren_rpt_new_tag_q &&
      g_side[0].g_ren.u_ren.rq_ren_rpt_old_tag_q == g_side[1].g_ren.u_ren.rq_ren_rpt_old_tag_q &&
      g_side[0].g_ren.u_ren.rq_ren_ready_q == g_side[1].g_ren.u_ren.rq_ren_ready_q &&
      g_side[0].g_ren.u_ren.rq_ren_rebuild_q == g_side[1].g_ren.u_ren.rq_ren_rebuild_q;

  reg [C-1:0] ckpt_state_equal;
  integer k;
  always @* begin
    for (k = 0; k < C; k = k + 1) begin
      ckpt_state_equal[k] =
          g_side[0].g_ren.u_ren.rq_ren_ckpt_map_q[k] == g_side[1].g_ren.u_ren.rq_ren_ckpt_map_q[k] &&
          g_side[0].g_ren.u_ren.rq_ren_ckpt_mask_q[k] == g_side[1].g_ren.u_ren.rq_ren_ckpt_mask_q[k];
    end
  end

  // the row's register differs only in slots whose RN2 valid is low
  reg [S-1:0] rn2_ckpt_q_equal;
  always @* begin
    for (slot = 0; slot < S; slot = slot + 1) begin
      rn2_ckpt_q_equal[slot] = !g_side[0].g_ren.u_ren.rq_ren_rn2_valid_q[slot] ||
          g_side[0].g_ren.u_ren.rq_ren_rn2_ckpt_q[slot*CW+:CW] ==
          g_side[1].g_ren.u_ren.rq_ren_rn2_ckpt_q[slot*CW+:CW];
    end
  end

  // DS state, the checkpoint field only under the DS valid
  wire stq_state_equal =
      g_side[0].u_stq.rq_stq_valid_q == g_side[1].u_stq.rq_stq_valid_q &&
      g_side[0].u_stq.rq_stq_class_q == g_side[1].u_stq.rq_stq_class_q &&
      g_side[0].u_stq.rq_stq_src_tag_q == g_side[1].u_stq.rq_stq_src_tag_q &&
      g_side[0].u_stq.rq_stq_src_rdy_q == g_side[1].u_stq.rq_stq_src_rdy_q &&
      g_side[0].u_stq.rq_stq_src_vec_q == g_side[1].u_stq.rq_stq_src_vec_q &&
      g_side[0].u_stq.rq_stq_mask_q == g_side[1].u_stq.rq_stq_mask_q &&
      g_side[0].u_stq.rq_stq_dst_tag_q == g_side[1].u_stq.rq_stq_dst_tag_q &&
      g_side[0].u_stq.rq_stq_payload_q == g_side[1].u_stq.rq_stq_payload_q &&
      g_side[0].u_stq.rq_stq_stall_region_q == g_side[1].u_stq.rq_stq_stall_region_q;

  reg [S-1:0] stq_ckpt_q_equal;
  always @* begin
    for (slot = 0; slot < S; slot = slot + 1) begin
      stq_ckpt_q_equal[slot] = !g_side[0].u_stq.rq_stq_valid_q[slot] ||
          g_side[0].u_stq.rq_stq_ckpt_q[slot*CW+:CW] == g_side[1].u_stq.rq_stq_ckpt_q[slot*CW+:CW];
    end
  end

  wire state_equal = ren_state_equal && &ckpt_state_equal && &rn2_ckpt_q_equal &&
      stq_state_equal && &stq_ckpt_q_equal;

  // The registers without reset start equal, so the state holds as an
  // assumption in the first cycle and is proved in every later one.
  always @* begin
    if (first) begin
      assume (state_equal);
    end else begin
      assert (state_equal);
    end
    assert (outputs_equal);
    assert (&rn2_ckpt_equal);
    assert (&wr_ckpt_equal);
  end

endmodule
