// Wakeup and select units with their wiring
module rq_iqsel #(
    parameter NUM_ENTRIES = 64,
    parameter SPLIT = 0,
    parameter R5_SIZE = 16,
    parameter R6_SIZE = 16
) (
    clk,
    rst_n,
    rq_flush,
    rq_ren_kill_vec,
    rq_ren_clear_vec,
    rq_rpl_cancel_vec,
    rq_rpl_confirm_vec,
    rq_rpl_slot,
    rq_stq_wr_valid,
    rq_stq_wr_entry,
    rq_stq_wr_hot,
    rq_stq_wr_port,
    rq_stq_wr_class,
    rq_stq_wr_src_tag,
    rq_stq_wr_src_rdy,
    rq_stq_wr_src_vec,
    rq_stq_wr_src_ematch,
    rq_stq_wr_dst_tag,
    rq_stq_wr_mask,
    rq_stq_wr_ckpt,
    rq_stq_wr_payload,
    rq_iss_ready,
    rq_div_wb_valid,
    rq_div_wb_tag,
    rq_refill_valid,
    rq_refill_tag,
    rq_iq_free_vec,
    rq_iq_port_cnt,
    rq_sel_is_valid,
    rq_sel_is_vec,
    rq_iq_is_class,
    rq_iq_is_rd_tag,
    rq_iq_is_rs1_tag,
    rq_iq_is_rs2_tag,
    rq_iq_is_mask,
    rq_iq_is_ckpt,
    rq_iq_is_payload,
    rq_sel_wk_valid,
    rq_sel_wk_tag,
    rq_sel_wk_vec,
    rq_sel_ewk_valid,
    rq_sel_ewk_tag,
    rq_evt_issued
);

  `include "rq_defs.vh"

  localparam ENTRY_W = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1;

  input wire clk;
  input wire rst_n;
  input wire rq_flush;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_kill_vec;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_clear_vec;
  input wire [RQ_NUM_SHADOW-1:0] rq_rpl_cancel_vec;
  input wire [RQ_NUM_SHADOW-1:0] rq_rpl_confirm_vec;
  input wire [2-1:0] rq_rpl_slot;
  input wire [RQ_SLOTS-1:0] rq_stq_wr_valid;
  input wire [RQ_SLOTS*ENTRY_W-1:0] rq_stq_wr_entry;
  input wire [RQ_SLOTS*NUM_ENTRIES-1:0] rq_stq_wr_hot;
  input wire [RQ_SLOTS*RQ_PORT_W-1:0] rq_stq_wr_port;
  input wire [RQ_SLOTS*RQ_CLASS_W-1:0] rq_stq_wr_class;
  input wire [2*RQ_SLOTS*RQ_TAG_W-1:0] rq_stq_wr_src_tag;
  input wire [2*RQ_SLOTS-1:0] rq_stq_wr_src_rdy;
  input wire [2*RQ_SLOTS*RQ_NUM_SHADOW-1:0] rq_stq_wr_src_vec;
  input wire [2*RQ_SLOTS*RQ_NUM_LATE_BUSES-1:0] rq_stq_wr_src_ematch;
  input wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_stq_wr_dst_tag;
  input wire [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_stq_wr_mask;
  input wire [RQ_SLOTS*RQ_CKPT_W-1:0] rq_stq_wr_ckpt;
  input wire [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_stq_wr_payload;
  input wire [RQ_NUM_PORTS-1:0] rq_iss_ready;
  input wire rq_div_wb_valid;
  input wire [RQ_TAG_W-1:0] rq_div_wb_tag;
  input wire rq_refill_valid;
  input wire [RQ_TAG_W-1:0] rq_refill_tag;

  output wire [NUM_ENTRIES-1:0] rq_iq_free_vec;
  output wire [RQ_NUM_PORTS*RQ_CNT_W-1:0] rq_iq_port_cnt;
  output wire [RQ_NUM_PORTS-1:0] rq_sel_is_valid;
  output wire [RQ_NUM_PORTS*RQ_NUM_SHADOW-1:0] rq_sel_is_vec;
  output wire [RQ_NUM_PORTS*RQ_CLASS_W-1:0] rq_iq_is_class;
  output wire [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iq_is_rd_tag;
  output wire [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iq_is_rs1_tag;
  output wire [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iq_is_rs2_tag;
  output wire [RQ_NUM_PORTS*RQ_NUM_CKPT-1:0] rq_iq_is_mask;
  output wire [RQ_NUM_PORTS*RQ_CKPT_W-1:0] rq_iq_is_ckpt;
  output wire [RQ_NUM_PORTS*RQ_PAYLOAD_W-1:0] rq_iq_is_payload;
  output wire [RQ_NUM_BUSES-1:0] rq_sel_wk_valid;
  output wire [RQ_NUM_BUSES*RQ_TAG_W-1:0] rq_sel_wk_tag;
  output wire [RQ_NUM_BUSES*RQ_NUM_SHADOW-1:0] rq_sel_wk_vec;
  output wire [RQ_NUM_LATE_BUSES-1:0] rq_sel_ewk_valid;
  output wire [RQ_NUM_LATE_BUSES*RQ_TAG_W-1:0] rq_sel_ewk_tag;
  output wire [RQ_NUM_PORTS-1:0] rq_evt_issued;

  // wakeup-select loop
  wire [RQ_NUM_PORTS*NUM_ENTRIES-1:0] rq_iq_req;
  wire [NUM_ENTRIES*RQ_TAG_W-1:0] rq_iq_wake_tag;
  wire [NUM_ENTRIES*RQ_NUM_SHADOW-1:0] rq_iq_vec;
  wire [NUM_ENTRIES-1:0] rq_iq_block;
  wire [NUM_ENTRIES-1:0] rq_sel_take;
  wire [RQ_NUM_PORTS*ENTRY_W-1:0] rq_sel_is_entry;

  rq_iq #(
      .NUM_ENTRIES(NUM_ENTRIES),
      .SPLIT(SPLIT),
      .R5_SIZE(R5_SIZE),
      .R6_SIZE(R6_SIZE)
  ) u_iq (
      .clk(clk),
      .rst_n(rst_n),
      .rq_flush(rq_flush),
      .rq_ren_kill_vec(rq_ren_kill_vec),
      .rq_ren_clear_vec(rq_ren_clear_vec),
      .rq_rpl_cancel_vec(rq_rpl_cancel_vec),
      .rq_rpl_confirm_vec(rq_rpl_confirm_vec),
      .rq_sel_wk_valid(rq_sel_wk_valid),
      .rq_sel_wk_tag(rq_sel_wk_tag),
      .rq_sel_wk_vec(rq_sel_wk_vec),
      .rq_sel_ewk_valid(rq_sel_ewk_valid),
      .rq_sel_ewk_tag(rq_sel_ewk_tag),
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
      .rq_iq_free_vec(rq_iq_free_vec),
      .rq_iq_port_cnt(rq_iq_port_cnt),
      .rq_iq_req(rq_iq_req),
      .rq_iq_wake_tag(rq_iq_wake_tag),
      .rq_iq_vec(rq_iq_vec),
      .rq_iq_block(rq_iq_block),
      .rq_sel_take(rq_sel_take),
      .rq_sel_is_valid(rq_sel_is_valid),
      .rq_sel_is_entry(rq_sel_is_entry),
      .rq_iq_is_class(rq_iq_is_class),
      .rq_iq_is_rd_tag(rq_iq_is_rd_tag),
      .rq_iq_is_rs1_tag(rq_iq_is_rs1_tag),
      .rq_iq_is_rs2_tag(rq_iq_is_rs2_tag),
      .rq_iq_is_mask(rq_iq_is_mask),
      .rq_iq_is_ckpt(rq_iq_is_ckpt),
      .rq_iq_is_payload(rq_iq_is_payload)
  );

  rq_sel #(
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_sel (
      .clk(clk),
      .rst_n(rst_n),
      .rq_flush(rq_flush),
      .rq_ren_kill_vec(rq_ren_kill_vec),
      .rq_ren_clear_vec(rq_ren_clear_vec),
      .rq_rpl_cancel_vec(rq_rpl_cancel_vec),
      .rq_rpl_confirm_vec(rq_rpl_confirm_vec),
      .rq_rpl_slot(rq_rpl_slot),
      .rq_stq_wr_valid(rq_stq_wr_valid),
      .rq_stq_wr_entry(rq_stq_wr_entry),
      .rq_stq_wr_hot(rq_stq_wr_hot),
      .rq_iq_req(rq_iq_req),
      .rq_iq_wake_tag(rq_iq_wake_tag),
      .rq_iq_vec(rq_iq_vec),
      .rq_iq_block(rq_iq_block),
      .rq_sel_take(rq_sel_take),
      .rq_iss_ready(rq_iss_ready),
      .rq_sel_is_valid(rq_sel_is_valid),
      .rq_sel_is_entry(rq_sel_is_entry),
      .rq_sel_is_vec(rq_sel_is_vec),
      .rq_iq_is_class(rq_iq_is_class),
      .rq_iq_is_rd_tag(rq_iq_is_rd_tag),
      .rq_iq_is_mask(rq_iq_is_mask),
      .rq_div_wb_valid(rq_div_wb_valid),
      .rq_div_wb_tag(rq_div_wb_tag),
      .rq_refill_valid(rq_refill_valid),
      .rq_refill_tag(rq_refill_tag),
      .rq_sel_wk_valid(rq_sel_wk_valid),
      .rq_sel_wk_tag(rq_sel_wk_tag),
      .rq_sel_wk_vec(rq_sel_wk_vec),
      .rq_sel_ewk_valid(rq_sel_ewk_valid),
      .rq_sel_ewk_tag(rq_sel_ewk_tag),
      .rq_evt_issued(rq_evt_issued)
  );

endmodule
