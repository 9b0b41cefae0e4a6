// Randers-IQ rename and issue engine, top-level wiring
module rq_top (
    clk,
    rst_n,
    rq_disp_valid,
    rq_disp_ready,
    rq_disp_class,
    rq_disp_rs1,
    rq_disp_rs2,
    rq_disp_rd,
    rq_disp_mask,
    rq_disp_ckpt,
    rq_disp_payload,
    rq_rpt_valid,
    rq_rpt_new_tag,
    rq_rpt_old_tag,
    rq_iss_valid,
    rq_iss_ready,
    rq_iss_class,
    rq_iss_rd_tag,
    rq_iss_rs1_tag,
    rq_iss_rs2_tag,
    rq_iss_mask,
    rq_iss_ckpt,
    rq_iss_payload,
    rq_iss_kill,
    rq_div_wb_valid,
    rq_div_wb_tag,
    rq_refill_valid,
    rq_refill_tag,
    rq_ld_cancel_valid,
    rq_ld_cancel_tag,
    rq_br_valid,
    rq_br_mispredict,
    rq_br_tag,
    rq_cmt_valid,
    rq_cmt_rd,
    rq_cmt_new_tag,
    rq_cmt_old_tag,
    rq_flush,
    rq_evt_renamed,
    rq_evt_issued,
    rq_evt_stall_region,
    rq_evt_stall_tags,
    rq_evt_stall_recover,
    rq_evt_replay,
    rq_evt_mispredict,
    rq_evt_flush
);

  `include "rq_defs.vh"
  `include "rq_build.vh"

  input wire clk;
  input wire rst_n;

  // dispatch
  input wire [RQ_SLOTS-1:0] rq_disp_valid;
  output wire rq_disp_ready;
  input wire [RQ_SLOTS*RQ_CLASS_W-1:0] rq_disp_class;
  input wire [RQ_SLOTS*RQ_AREG_W-1:0] rq_disp_rs1;
  input wire [RQ_SLOTS*RQ_AREG_W-1:0] rq_disp_rs2;
  input wire [RQ_SLOTS*RQ_AREG_W-1:0] rq_disp_rd;
  input wire [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_disp_mask;
  input wire [RQ_SLOTS*RQ_CKPT_W-1:0] rq_disp_ckpt;
  input wire [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_disp_payload;

  // rename report
  output wire [RQ_SLOTS-1:0] rq_rpt_valid;
  output wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_rpt_new_tag;
  output wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_rpt_old_tag;

  // issue ports
  output wire [RQ_NUM_PORTS-1:0] rq_iss_valid;
  input wire [RQ_NUM_PORTS-1:0] rq_iss_ready;
  output wire [RQ_NUM_PORTS*RQ_CLASS_W-1:0] rq_iss_class;
  output wire [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iss_rd_tag;
  output wire [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iss_rs1_tag;
  output wire [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iss_rs2_tag;
  output wire [RQ_NUM_PORTS*RQ_NUM_CKPT-1:0] rq_iss_mask;
  output wire [RQ_NUM_PORTS*RQ_CKPT_W-1:0] rq_iss_ckpt;
  output wire [RQ_NUM_PORTS*RQ_PAYLOAD_W-1:0] rq_iss_payload;
  output wire [RQ_NUM_PORTS-1:0] rq_iss_kill;

  // external tag buses
  input wire rq_div_wb_valid;
  input wire [RQ_TAG_W-1:0] rq_div_wb_tag;
  input wire rq_refill_valid;
  input wire [RQ_TAG_W-1:0] rq_refill_tag;

  // load cancel
  input wire rq_ld_cancel_valid;
  input wire [RQ_TAG_W-1:0] rq_ld_cancel_tag;

  // branch resolve
  input wire rq_br_valid;
  input wire rq_br_mispredict;
  input wire [RQ_CKPT_W-1:0] rq_br_tag;

  // commit
  input wire [RQ_SLOTS-1:0] rq_cmt_valid;
  input wire [RQ_SLOTS*RQ_AREG_W-1:0] rq_cmt_rd;
  input wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_cmt_new_tag;
  input wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_cmt_old_tag;
  input wire rq_flush;

  // events
  output wire [2:0] rq_evt_renamed;
  output wire [RQ_NUM_PORTS-1:0] rq_evt_issued;
  output wire [RQ_NUM_REGIONS-1:0] rq_evt_stall_region;
  output wire rq_evt_stall_tags;
  output wire rq_evt_stall_recover;
  output wire rq_evt_replay;
  output wire rq_evt_mispredict;
  output wire rq_evt_flush;

  // checkpoint control
  wire [RQ_NUM_CKPT-1:0] rq_ren_kill_vec;
  wire [RQ_NUM_CKPT-1:0] rq_ren_clear_vec;
  wire [RQ_NUM_CKPT-1:0] rq_ren_release_vec;

  // tag allocation
  wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_fl_head_tag;
  wire [4:0] rq_fl_count;
  wire rq_fl_primed;
  wire [RQ_SLOTS-1:0] rq_ren_alloc_valid;
  wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_alloc_tag;
  wire [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_ren_alloc_mask;

  // RN2 bundle
  wire [RQ_SLOTS-1:0] rq_ren_rn2_valid;
  wire [RQ_SLOTS*RQ_CLASS_W-1:0] rq_ren_rn2_class;
  wire [2*RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rn2_src_tag;
  wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rn2_dst_tag;
  wire [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_ren_rn2_mask;
  wire [RQ_SLOTS*RQ_CKPT_W-1:0] rq_ren_rn2_ckpt;
  wire [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_ren_rn2_payload;
  wire [2*RQ_SLOTS-1:0] rq_bsy_rn2_rdy;
  wire [2*RQ_SLOTS*RQ_NUM_SHADOW-1:0] rq_bsy_rn2_vec;
  wire rq_stq_take;

  // effective and early tag buses
  wire [RQ_NUM_BUSES-1:0] rq_sel_wk_valid;
  wire [RQ_NUM_BUSES*RQ_TAG_W-1:0] rq_sel_wk_tag;
  wire [RQ_NUM_BUSES*RQ_NUM_SHADOW-1:0] rq_sel_wk_vec;
  wire [RQ_NUM_LATE_BUSES-1:0] rq_sel_ewk_valid;
  wire [RQ_NUM_LATE_BUSES*RQ_TAG_W-1:0] rq_sel_ewk_tag;

  // load shadow
  wire [RQ_NUM_SHADOW-1:0] rq_rpl_cancel_vec;
  wire [RQ_NUM_SHADOW-1:0] rq_rpl_confirm_vec;
  wire [RQ_NUM_SHADOW-1:0] rq_rpl_last_cancel_vec;
  wire [RQ_NUM_SHADOW-1:0] rq_rpl_last_confirm_vec;
  wire [1:0] rq_rpl_slot;

  // queue write
  wire [RQ_SLOTS-1:0] rq_stq_wr_valid;
  wire [RQ_SLOTS*RQ_ENTRY_W-1:0] rq_stq_wr_entry;
  wire [RQ_SLOTS*RQ_NUM_ENTRIES-1:0] rq_stq_wr_hot;
  wire [RQ_SLOTS*RQ_PORT_W-1:0] rq_stq_wr_port;
  wire [RQ_SLOTS*RQ_CLASS_W-1:0] rq_stq_wr_class;
  wire [2*RQ_SLOTS*RQ_TAG_W-1:0] rq_stq_wr_src_tag;
  wire [2*RQ_SLOTS-1:0] rq_stq_wr_src_rdy;
  wire [2*RQ_SLOTS*RQ_NUM_SHADOW-1:0] rq_stq_wr_src_vec;
  wire [2*RQ_SLOTS*RQ_NUM_LATE_BUSES-1:0] rq_stq_wr_src_ematch;
  wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_stq_wr_dst_tag;
  wire [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_stq_wr_mask;
  wire [RQ_SLOTS*RQ_CKPT_W-1:0] rq_stq_wr_ckpt;
  wire [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_stq_wr_payload;
  wire [RQ_NUM_ENTRIES-1:0] rq_iq_free_vec;
  wire [RQ_NUM_PORTS*RQ_CNT_W-1:0] rq_iq_port_cnt;

  // issue-stage store read
  wire [RQ_NUM_PORTS-1:0] rq_sel_is_valid;
  wire [RQ_NUM_PORTS*RQ_NUM_SHADOW-1:0] rq_sel_is_vec;
  wire [RQ_NUM_PORTS*RQ_CLASS_W-1:0] rq_iq_is_class;
  wire [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iq_is_rd_tag;
  wire [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iq_is_rs1_tag;
  wire [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iq_is_rs2_tag;
  wire [RQ_NUM_PORTS*RQ_NUM_CKPT-1:0] rq_iq_is_mask;
  wire [RQ_NUM_PORTS*RQ_CKPT_W-1:0] rq_iq_is_ckpt;
  wire [RQ_NUM_PORTS*RQ_PAYLOAD_W-1:0] rq_iq_is_payload;

  assign rq_iss_valid = rq_sel_is_valid;
  assign rq_iss_class = rq_iq_is_class;
  assign rq_iss_rd_tag = rq_iq_is_rd_tag;
  assign rq_iss_rs1_tag = rq_iq_is_rs1_tag;
  assign rq_iss_rs2_tag = rq_iq_is_rs2_tag;
  assign rq_iss_mask = rq_iq_is_mask;
  assign rq_iss_ckpt = rq_iq_is_ckpt;
  assign rq_iss_payload = rq_iq_is_payload;

  // rename
  rq_ren u_ren (
      .clk(clk),
      .rst_n(rst_n),
      .rq_disp_valid(rq_disp_valid),
      .rq_disp_ready(rq_disp_ready),
      .rq_disp_class(rq_disp_class),
      .rq_disp_rs1(rq_disp_rs1),
      .rq_disp_rs2(rq_disp_rs2),
      .rq_disp_rd(rq_disp_rd),
      .rq_disp_mask(rq_disp_mask),
      .rq_disp_ckpt(rq_disp_ckpt),
      .rq_disp_payload(rq_disp_payload),
      .rq_rpt_valid(rq_rpt_valid),
      .rq_rpt_new_tag(rq_rpt_new_tag),
      .rq_rpt_old_tag(rq_rpt_old_tag),
      .rq_br_valid(rq_br_valid),
      .rq_br_mispredict(rq_br_mispredict),
      .rq_br_tag(rq_br_tag),
      .rq_cmt_valid(rq_cmt_valid),
      .rq_cmt_rd(rq_cmt_rd),
      .rq_cmt_new_tag(rq_cmt_new_tag),
      .rq_flush(rq_flush),
      .rq_fl_head_tag(rq_fl_head_tag),
      .rq_fl_count(rq_fl_count),
      .rq_fl_primed(rq_fl_primed),
      .rq_ren_alloc_valid(rq_ren_alloc_valid),
      .rq_ren_alloc_tag(rq_ren_alloc_tag),
      .rq_ren_alloc_mask(rq_ren_alloc_mask),
      .rq_ren_kill_vec(rq_ren_kill_vec),
      .rq_ren_clear_vec(rq_ren_clear_vec),
      .rq_ren_release_vec(rq_ren_release_vec),
      .rq_ren_rn2_valid(rq_ren_rn2_valid),
      .rq_ren_rn2_class(rq_ren_rn2_class),
      .rq_ren_rn2_src_tag(rq_ren_rn2_src_tag),
      .rq_ren_rn2_dst_tag(rq_ren_rn2_dst_tag),
      .rq_ren_rn2_mask(rq_ren_rn2_mask),
      .rq_ren_rn2_ckpt(rq_ren_rn2_ckpt),
      .rq_ren_rn2_payload(rq_ren_rn2_payload),
      .rq_stq_take(rq_stq_take),
      .rq_evt_renamed(rq_evt_renamed),
      .rq_evt_stall_tags(rq_evt_stall_tags),
      .rq_evt_stall_recover(rq_evt_stall_recover),
      .rq_evt_mispredict(rq_evt_mispredict),
      .rq_evt_flush(rq_evt_flush)
  );

  // free list
  rq_fl #(
      .NUM_PREGS(RQ_NUM_PREGS),
      .TAG_W(RQ_TAG_W),
      .NUM_CKPT(RQ_NUM_CKPT),
      .RESET_FREE_LAST(RQ_RESET_FREE_LAST)
  ) u_fl (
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

  // busy table
  rq_bsy #(
      .NUM_PREGS(RQ_NUM_PREGS),
      .TAG_W(RQ_TAG_W)
  ) u_bsy (
      .clk(clk),
      .rst_n(rst_n),
      .rq_flush(rq_flush),
      .rq_ren_alloc_valid(rq_ren_alloc_valid),
      .rq_ren_alloc_tag(rq_ren_alloc_tag),
      .rq_sel_wk_valid(rq_sel_wk_valid),
      .rq_sel_wk_tag(rq_sel_wk_tag),
      .rq_sel_wk_vec(rq_sel_wk_vec),
      .rq_rpl_cancel_vec(rq_rpl_cancel_vec),
      .rq_rpl_confirm_vec(rq_rpl_confirm_vec),
      .rq_ren_rn2_src_tag(rq_ren_rn2_src_tag),
      .rq_bsy_rn2_rdy(rq_bsy_rn2_rdy),
      .rq_bsy_rn2_vec(rq_bsy_rn2_vec)
  );

  // steering and dispatch
  rq_stq #(
      .NUM_ENTRIES(RQ_NUM_ENTRIES),
      .SPLIT(RQ_SPLIT)
  ) u_stq (
      .clk(clk),
      .rst_n(rst_n),
      .rq_flush(rq_flush),
      .rq_ren_kill_vec(rq_ren_kill_vec),
      .rq_ren_clear_vec(rq_ren_clear_vec),
      .rq_ren_rn2_valid(rq_ren_rn2_valid),
      .rq_ren_rn2_class(rq_ren_rn2_class),
      .rq_ren_rn2_src_tag(rq_ren_rn2_src_tag),
      .rq_ren_rn2_dst_tag(rq_ren_rn2_dst_tag),
      .rq_ren_rn2_mask(rq_ren_rn2_mask),
      .rq_ren_rn2_ckpt(rq_ren_rn2_ckpt),
      .rq_ren_rn2_payload(rq_ren_rn2_payload),
      .rq_bsy_rn2_rdy(rq_bsy_rn2_rdy),
      .rq_bsy_rn2_vec(rq_bsy_rn2_vec),
      .rq_stq_take(rq_stq_take),
      .rq_sel_wk_valid(rq_sel_wk_valid),
      .rq_sel_wk_tag(rq_sel_wk_tag),
      .rq_sel_wk_vec(rq_sel_wk_vec),
      .rq_sel_ewk_valid(rq_sel_ewk_valid),
      .rq_sel_ewk_tag(rq_sel_ewk_tag),
      .rq_rpl_cancel_vec(rq_rpl_last_cancel_vec),
      .rq_rpl_confirm_vec(rq_rpl_last_confirm_vec),
      .rq_iq_free_vec(rq_iq_free_vec),
      .rq_iq_port_cnt(rq_iq_port_cnt),
      .rq_stq_wr_valid(rq_stq_wr_valid),
      .rq_stq_wr_entry(rq_stq_wr_entry),
      .rq_stq_wr_hot(rq_stq_wr_hot),
      .rq_stq_wr_port(rq_stq_wr_port),
      .rq_stq_wr_class(rq_stq_wr_class),
      .rq_stq_wr_src_tag(rq_stq_wr_src_tag),
      .rq_stq_wr_src_rdy(rq_stq_wr_src_rdy),
      .rq_stq_wr_src_vec(rq_stq_wr_src_vec),
      .rq_stq_wr_src_ematch(rq_stq_wr_src_ematch),
      .rq_stq_wr_dst_tag(rq_stq_wr_dst_tag),
      .rq_stq_wr_mask(rq_stq_wr_mask),
      .rq_stq_wr_ckpt(rq_stq_wr_ckpt),
      .rq_stq_wr_payload(rq_stq_wr_payload),
      .rq_evt_stall_region(rq_evt_stall_region)
  );

  // queue, wakeup and select
  rq_iqsel #(
      .NUM_ENTRIES(RQ_NUM_ENTRIES),
      .SPLIT(RQ_SPLIT),
      .R5_SIZE(RQ_R5_SIZE),
      .R6_SIZE(RQ_R6_SIZE)
  ) u_iqsel (
      .clk(clk),
      .rst_n(rst_n),
      .rq_flush(rq_flush),
      .rq_ren_kill_vec(rq_ren_kill_vec),
      .rq_ren_clear_vec(rq_ren_clear_vec),
      .rq_rpl_cancel_vec(rq_rpl_last_cancel_vec),
      .rq_rpl_confirm_vec(rq_rpl_last_confirm_vec),
      .rq_rpl_slot(rq_rpl_slot),
      .rq_stq_wr_valid(rq_stq_wr_valid),
      .rq_stq_wr_entry(rq_stq_wr_entry),
      .rq_stq_wr_hot(rq_stq_wr_hot),
      .rq_stq_wr_port(rq_stq_wr_port),
      .rq_stq_wr_class(rq_stq_wr_class),
      .rq_stq_wr_src_tag(rq_stq_wr_src_tag),
      .rq_stq_wr_src_rdy(rq_stq_wr_src_rdy),
      .rq_stq_wr_src_vec(rq_stq_wr_src_vec),
      .rq_stq_wr_src_ematch(rq_stq_wr_src_ematch),
      .rq_stq_wr_dst_tag(rq_stq_wr_dst_tag),
      .rq_stq_wr_mask(rq_stq_wr_mask),
      .rq_stq_wr_ckpt(rq_stq_wr_ckpt),
      .rq_stq_wr_payload(rq_stq_wr_payload),
      .rq_iss_ready(rq_iss_ready),
      .rq_div_wb_valid(rq_div_wb_valid),
      .rq_div_wb_tag(rq_div_wb_tag),
      .rq_refill_valid(rq_refill_valid),
      .rq_refill_tag(rq_refill_tag),
      .rq_iq_free_vec(rq_iq_free_vec),
      .rq_iq_port_cnt(rq_iq_port_cnt),
      .rq_sel_is_valid(rq_sel_is_valid),
      .rq_sel_is_vec(rq_sel_is_vec),
      .rq_iq_is_class(rq_iq_is_class),
      .rq_iq_is_rd_tag(rq_iq_is_rd_tag),
      .rq_iq_is_rs1_tag(rq_iq_is_rs1_tag),
      .rq_iq_is_rs2_tag(rq_iq_is_rs2_tag),
      .rq_iq_is_mask(rq_iq_is_mask),
      .rq_iq_is_ckpt(rq_iq_is_ckpt),
      .rq_iq_is_payload(rq_iq_is_payload),
      .rq_sel_wk_valid(rq_sel_wk_valid),
      .rq_sel_wk_tag(rq_sel_wk_tag),
      .rq_sel_wk_vec(rq_sel_wk_vec),
      .rq_sel_ewk_valid(rq_sel_ewk_valid),
      .rq_sel_ewk_tag(rq_sel_ewk_tag),
      .rq_evt_issued(rq_evt_issued)
  );

  // load shadow and replay
  rq_rpl u_rpl (
      .clk(clk),
      .rst_n(rst_n),
      .rq_flush(rq_flush),
      .rq_ren_kill_vec(rq_ren_kill_vec),
      .rq_ren_clear_vec(rq_ren_clear_vec),
      .rq_ld_cancel_valid(rq_ld_cancel_valid),
      .rq_ld_cancel_tag(rq_ld_cancel_tag),
      .rq_sel_is_valid(rq_sel_is_valid),
      .rq_sel_is_vec(rq_sel_is_vec),
      .rq_iq_is_rd_tag(rq_iq_is_rd_tag),
      .rq_iq_is_mask(rq_iq_is_mask),
      .rq_rpl_slot(rq_rpl_slot),
      .rq_rpl_cancel_vec(rq_rpl_cancel_vec),
      .rq_rpl_confirm_vec(rq_rpl_confirm_vec),
      .rq_rpl_last_cancel_vec(rq_rpl_last_cancel_vec),
      .rq_rpl_last_confirm_vec(rq_rpl_last_confirm_vec),
      .rq_iss_kill(rq_iss_kill),
      .rq_evt_replay(rq_evt_replay)
  );

endmodule
