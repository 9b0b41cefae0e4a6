// Issue queue array: the entries with their wakeup CAM, and beside them an
// uncompared store for the payload and full tags. The entries sit in regions
// that compare 5, 6 or 7 tag bits (one 7-bit region in the full build), and
// each region derives its bus flags once. We read the store by the issue
// registers' entry numbers in IS, outside the wakeup-select loop.
module rq_iq #(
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
    rq_sel_wk_valid,
    rq_sel_wk_tag,
    rq_sel_wk_vec,
    rq_sel_ewk_valid,
    rq_sel_ewk_tag,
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
    rq_iq_free_vec,
    rq_iq_port_cnt,
    rq_iq_req,
    rq_iq_wake_tag,
    rq_iq_vec,
    rq_iq_block,
    rq_sel_take,
    rq_sel_is_valid,
    rq_sel_is_entry,
    rq_iq_is_class,
    rq_iq_is_rd_tag,
    rq_iq_is_rs1_tag,
    rq_iq_is_rs2_tag,
    rq_iq_is_mask,
    rq_iq_is_ckpt,
    rq_iq_is_payload
);

  `include "rq_defs.vh"

  localparam ENTRY_W = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1;
  localparam R5_END = (SPLIT != 0) ? R5_SIZE : 0;
  localparam R6_END = (SPLIT != 0) ? R5_SIZE + R6_SIZE : 0;
  localparam NUM_SRC = 2;
  localparam VEC_W = RQ_NUM_SHADOW;
  localparam STORE_W = RQ_PAYLOAD_W + RQ_CKPT_W + RQ_CLASS_W + 3 * RQ_TAG_W;
  localparam [RQ_CNT_W-1:0] ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire rq_flush;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_kill_vec;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_clear_vec;
  input wire [VEC_W-1:0] rq_rpl_cancel_vec;
  input wire [VEC_W-1:0] rq_rpl_confirm_vec;

  // tag buses
  input wire [RQ_NUM_BUSES-1:0] rq_sel_wk_valid;
  // The late buses were matched a cycle early, so their tags go only to the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RQ_NUM_BUSES*RQ_TAG_W-1:0] rq_sel_wk_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RQ_NUM_BUSES*VEC_W-1:0] rq_sel_wk_vec;
  input wire [RQ_NUM_LATE_BUSES-1:0] rq_sel_ewk_valid;
  input wire [RQ_NUM_LATE_BUSES*RQ_TAG_W-1:0] rq_sel_ewk_tag;

  // queue write
  // The writes use the one-hot form, and the valids and entry numbers go to the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RQ_SLOTS-1:0] rq_stq_wr_valid;
  input wire [RQ_SLOTS*ENTRY_W-1:0] rq_stq_wr_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RQ_SLOTS*NUM_ENTRIES-1:0] rq_stq_wr_hot;
  input wire [RQ_SLOTS*RQ_PORT_W-1:0] rq_stq_wr_port;
  input wire [RQ_SLOTS*RQ_CLASS_W-1:0] rq_stq_wr_class;
  input wire [NUM_SRC*RQ_SLOTS*RQ_TAG_W-1:0] rq_stq_wr_src_tag;
  input wire [NUM_SRC*RQ_SLOTS-1:0] rq_stq_wr_src_rdy;
  input wire [NUM_SRC*RQ_SLOTS*VEC_W-1:0] rq_stq_wr_src_vec;
  input wire [NUM_SRC*RQ_SLOTS*RQ_NUM_LATE_BUSES-1:0] rq_stq_wr_src_ematch;
  input wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_stq_wr_dst_tag;
  input wire [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_stq_wr_mask;
  input wire [RQ_SLOTS*RQ_CKPT_W-1:0] rq_stq_wr_ckpt;
  input wire [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_stq_wr_payload;
  output wire [NUM_ENTRIES-1:0] rq_iq_free_vec;
  output reg [RQ_NUM_PORTS*RQ_CNT_W-1:0] rq_iq_port_cnt;

  // wakeup-select loop
  output wire [RQ_NUM_PORTS*NUM_ENTRIES-1:0] rq_iq_req;
  output wire [NUM_ENTRIES*RQ_TAG_W-1:0] rq_iq_wake_tag;
  output wire [NUM_ENTRIES*VEC_W-1:0] rq_iq_vec;
  output wire [NUM_ENTRIES-1:0] rq_iq_block;
  input wire [NUM_ENTRIES-1:0] rq_sel_take;

  // issue-stage read
  input wire [RQ_NUM_PORTS-1:0] rq_sel_is_valid;
  input wire [RQ_NUM_PORTS*ENTRY_W-1:0] rq_sel_is_entry;
  output reg [RQ_NUM_PORTS*RQ_CLASS_W-1:0] rq_iq_is_class;
  output reg [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iq_is_rd_tag;
  output reg [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iq_is_rs1_tag;
  output reg [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iq_is_rs2_tag;
  output reg [RQ_NUM_PORTS*RQ_NUM_CKPT-1:0] rq_iq_is_mask;
  output reg [RQ_NUM_PORTS*RQ_CKPT_W-1:0] rq_iq_is_ckpt;
  output reg [RQ_NUM_PORTS*RQ_PAYLOAD_W-1:0] rq_iq_is_payload;

  // entry state gathered for the free vector, counts and IS read
  wire [NUM_ENTRIES-1:0] rq_iq_valid_q;
  wire [NUM_ENTRIES-1:0] rq_iq_issued_q;
  wire [NUM_ENTRIES*RQ_PORT_W-1:0] rq_iq_port_q;
  wire [RQ_NUM_CKPT-1:0] rq_iq_mask_q[0:NUM_ENTRIES-1];
  wire [STORE_W-1:0] rq_iq_store_q[0:NUM_ENTRIES-1];

  // only the bound checker reads these
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_ENTRIES*NUM_SRC-1:0] rq_iq_src_rdy_q;
  wire [NUM_ENTRIES*NUM_SRC-1:0] rq_iq_src_pending;
  wire [NUM_ENTRIES*NUM_SRC*RQ_NUM_BUSES-1:0] rq_iq_src_match;
  wire [NUM_ENTRIES*NUM_SRC*RQ_TAG_W-1:0] rq_iq_src_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar k;
  genvar r;
  genvar b;
  genvar e;

  // per-slot write fields
  wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_iq_slot_wake;
  wire [NUM_SRC*RQ_SLOTS*RQ_TAG_W-1:0] rq_iq_slot_cam;
  wire [RQ_SLOTS*STORE_W-1:0] rq_iq_slot_store;
  wire [RQ_SLOTS*NUM_ENTRIES-1:0] rq_iq_slot_dec = rq_stq_wr_hot;
  wire [RQ_SLOTS-1:0] rq_iq_slot_killed;

  generate
    for (k = 0; k < RQ_SLOTS; k = k + 1) begin : g_slot
      wire [RQ_CLASS_W-1:0] op_class = rq_stq_wr_class[k*RQ_CLASS_W+:RQ_CLASS_W];
      wire wakes = (op_class == RQ_CLASS_ALU) | (op_class == RQ_CLASS_BRANCH);

      // DS writes killed ops too, and they land as invalid entries
      assign rq_iq_slot_killed[k] = |(rq_stq_wr_mask[k*RQ_NUM_CKPT+:RQ_NUM_CKPT] & rq_ren_kill_vec);

      assign rq_iq_slot_wake[k*RQ_TAG_W+:RQ_TAG_W] =
          wakes ? rq_stq_wr_dst_tag[k*RQ_TAG_W+:RQ_TAG_W] : {RQ_TAG_W{1'b0}};

      for (b = 0; b < NUM_SRC; b = b + 1) begin : g_src
        localparam I = NUM_SRC * k + b;
        wire firm = rq_stq_wr_src_rdy[I] & ~|rq_stq_wr_src_vec[I*VEC_W+:VEC_W];
        assign rq_iq_slot_cam[I*RQ_TAG_W+:RQ_TAG_W] =
            firm ? {RQ_TAG_W{1'b0}} : rq_stq_wr_src_tag[I*RQ_TAG_W+:RQ_TAG_W];
      end

      assign rq_iq_slot_store[k*STORE_W+:STORE_W] = {
        rq_stq_wr_payload[k*RQ_PAYLOAD_W+:RQ_PAYLOAD_W],
        rq_stq_wr_ckpt[k*RQ_CKPT_W+:RQ_CKPT_W],
        op_class,
        rq_stq_wr_dst_tag[k*RQ_TAG_W+:RQ_TAG_W],
        rq_stq_wr_src_tag[NUM_SRC*k*RQ_TAG_W+:NUM_SRC*RQ_TAG_W]
      };
    end
  endgenerate

  // regions and their entries
  generate
    for (r = 0; r < RQ_NUM_REGIONS; r = r + 1) begin : g_region
      localparam FIRST = (r == RQ_REGION_R5) ? 0 : (r == RQ_REGION_R6) ? R5_END : R6_END;
      localparam LAST = (r == RQ_REGION_R5) ? R5_END : (r == RQ_REGION_R6) ? R6_END : NUM_ENTRIES;
      localparam CAM_W = RQ_TAG_W - (RQ_NUM_REGIONS - 1) + r;

      if (LAST > FIRST) begin : g_used
        wire [RQ_NUM_FAST_BUSES-1:0] fast_ok;
        wire [RQ_NUM_FAST_BUSES*CAM_W-1:0] fast_tag;
        wire [RQ_NUM_LATE_BUSES-1:0] early_ok;
        wire [RQ_NUM_LATE_BUSES*CAM_W-1:0] early_tag;

        // bus flags: upper tag bits this region does not store must be zero
        for (b = 0; b < RQ_NUM_FAST_BUSES; b = b + 1) begin : g_fast
          wire [RQ_TAG_W-1:0] tag = rq_sel_wk_tag[b*RQ_TAG_W+:RQ_TAG_W];
          assign fast_tag[b*CAM_W+:CAM_W] = tag[CAM_W-1:0];
          if (CAM_W < RQ_TAG_W) begin : g_narrow
            assign fast_ok[b] = rq_sel_wk_valid[b] & ~|tag[RQ_TAG_W-1:CAM_W];
          end else begin : g_wide
            assign fast_ok[b] = rq_sel_wk_valid[b];
          end
        end

        for (b = 0; b < RQ_NUM_LATE_BUSES; b = b + 1) begin : g_early
          wire [RQ_TAG_W-1:0] tag = rq_sel_ewk_tag[b*RQ_TAG_W+:RQ_TAG_W];
          assign early_tag[b*CAM_W+:CAM_W] = tag[CAM_W-1:0];
          if (CAM_W < RQ_TAG_W) begin : g_narrow
            assign early_ok[b] = rq_sel_ewk_valid[b] & ~|tag[RQ_TAG_W-1:CAM_W];
          end else begin : g_wide
            assign early_ok[b] = rq_sel_ewk_valid[b];
          end
        end

        for (e = FIRST; e < LAST; e = e + 1) begin : g_entry
          // write slot decode
          wire [RQ_SLOTS-1:0] wr_hit;
          reg [RQ_PORT_W-1:0] wr_port;
          reg [RQ_TAG_W-1:0] wr_wake;
          reg [NUM_SRC*CAM_W-1:0] wr_cam;
          reg [NUM_SRC-1:0] wr_rdy;
          reg [NUM_SRC*VEC_W-1:0] wr_vec;
          reg [NUM_SRC*RQ_NUM_LATE_BUSES-1:0] wr_ematch;
          reg [RQ_NUM_CKPT-1:0] wr_mask;
          reg [STORE_W-1:0] wr_store;
          reg [STORE_W-1:0] store_q;
          integer i;

          for (b = 0; b < RQ_SLOTS; b = b + 1) begin : g_hit
            assign wr_hit[b] = rq_iq_slot_dec[b*NUM_ENTRIES+e];
          end

          always @(*) begin
            wr_port = {RQ_PORT_W{1'b0}};
            wr_wake = {RQ_TAG_W{1'b0}};
            wr_cam = {NUM_SRC * CAM_W{1'b0}};
            wr_rdy = {NUM_SRC{1'b0}};
            wr_vec = {NUM_SRC * VEC_W{1'b0}};
            wr_ematch = {NUM_SRC * RQ_NUM_LATE_BUSES{1'b0}};
            wr_mask = {RQ_NUM_CKPT{1'b0}};
            wr_store = {STORE_W{1'b0}};
            for (i = 0; i < RQ_SLOTS; i = i + 1) begin
              if (wr_hit[i]) begin
                wr_port = wr_port | rq_stq_wr_port[i*RQ_PORT_W+:RQ_PORT_W];
                wr_wake = wr_wake | rq_iq_slot_wake[i*RQ_TAG_W+:RQ_TAG_W];
                wr_cam = wr_cam | {
                  rq_iq_slot_cam[(NUM_SRC*i+1)*RQ_TAG_W+:CAM_W],
                  rq_iq_slot_cam[(NUM_SRC*i)*RQ_TAG_W+:CAM_W]
                };
                wr_rdy = wr_rdy | rq_stq_wr_src_rdy[NUM_SRC*i+:NUM_SRC];
                wr_vec = wr_vec | rq_stq_wr_src_vec[NUM_SRC*i*VEC_W+:NUM_SRC*VEC_W];
                wr_ematch = wr_ematch |
                    rq_stq_wr_src_ematch[NUM_SRC*i*RQ_NUM_LATE_BUSES+:NUM_SRC*RQ_NUM_LATE_BUSES];
                wr_mask = wr_mask | rq_stq_wr_mask[i*RQ_NUM_CKPT+:RQ_NUM_CKPT];
                wr_store = wr_store | rq_iq_slot_store[i*STORE_W+:STORE_W];
              end
            end
          end

          // request is port-major at the select
          wire [RQ_NUM_PORTS-1:0] req;
          for (b = 0; b < RQ_NUM_PORTS; b = b + 1) begin : g_req
            assign rq_iq_req[b*NUM_ENTRIES+e] = req[b];
          end

          rq_iq_entry #(
              .CAM_W(CAM_W)
          ) u_entry (
              .clk(clk),
              .rst_n(rst_n),
              .rq_flush(rq_flush),
              .rq_ren_kill_vec(rq_ren_kill_vec),
              .rq_ren_clear_vec(rq_ren_clear_vec),
              .rq_rpl_cancel_vec(rq_rpl_cancel_vec),
              .rq_rpl_confirm_vec(rq_rpl_confirm_vec),
              .rq_iq_fast_ok(fast_ok),
              .rq_iq_fast_tag(fast_tag),
              .rq_iq_late_valid(rq_sel_wk_valid[RQ_NUM_BUSES-1:RQ_NUM_FAST_BUSES]),
              .rq_sel_wk_vec(rq_sel_wk_vec),
              .rq_iq_early_ok(early_ok),
              .rq_iq_early_tag(early_tag),
              .rq_iq_wr_en(|wr_hit),
              .rq_iq_wr_kill(|(wr_hit & rq_iq_slot_killed)),
              .rq_iq_wr_port(wr_port),
              .rq_iq_wr_wake_tag(wr_wake),
              .rq_iq_wr_cam(wr_cam),
              .rq_iq_wr_rdy(wr_rdy),
              .rq_iq_wr_vec(wr_vec),
              .rq_iq_wr_ematch(wr_ematch),
              .rq_iq_wr_mask(wr_mask),
              .rq_sel_take(rq_sel_take[e]),
              .rq_iq_valid_q(rq_iq_valid_q[e]),
              .rq_iq_issued_q(rq_iq_issued_q[e]),
              .rq_iq_port_q(rq_iq_port_q[e*RQ_PORT_W+:RQ_PORT_W]),
              .rq_iq_mask_q(rq_iq_mask_q[e]),
              .rq_iq_wake_tag_q(rq_iq_wake_tag[e*RQ_TAG_W+:RQ_TAG_W]),
              .rq_iq_req(req),
              .rq_iq_vec(rq_iq_vec[e*VEC_W+:VEC_W]),
              .rq_iq_block(rq_iq_block[e]),
              .rq_iq_rdy_q(rq_iq_src_rdy_q[e*NUM_SRC+:NUM_SRC]),
              .rq_iq_pending(rq_iq_src_pending[e*NUM_SRC+:NUM_SRC]),
              .rq_iq_match(rq_iq_src_match[e*NUM_SRC*RQ_NUM_BUSES+:NUM_SRC*RQ_NUM_BUSES])
          );

          // uncompared store, data only
          always @(posedge clk) begin
            if (|wr_hit) store_q <= wr_store;
          end
          assign rq_iq_store_q[e] = store_q;
          assign rq_iq_src_tag_q[e*NUM_SRC*RQ_TAG_W+:NUM_SRC*RQ_TAG_W] = store_q[NUM_SRC*RQ_TAG_W-1:0];
        end
      end
    end
  endgenerate

  assign rq_iq_free_vec = ~rq_iq_valid_q;

  // unissued entries per port
  integer n;
  integer q;
  always @(*) begin
    rq_iq_port_cnt = {RQ_NUM_PORTS * RQ_CNT_W{1'b0}};
    for (q = 0; q < RQ_NUM_PORTS; q = q + 1) begin
      for (n = 0; n < NUM_ENTRIES; n = n + 1) begin
        if (rq_iq_valid_q[n] & ~rq_iq_issued_q[n] & (rq_iq_port_q[n*RQ_PORT_W+:RQ_PORT_W] == q[RQ_PORT_W-1:0]))
          rq_iq_port_cnt[q*RQ_CNT_W+:RQ_CNT_W] = rq_iq_port_cnt[q*RQ_CNT_W+:RQ_CNT_W] + ONE;
      end
    end
  end

  // issue-stage read, zero while the port is idle
  generate
    for (k = 0; k < RQ_NUM_PORTS; k = k + 1) begin : g_is
      wire [ENTRY_W-1:0] entry = rq_sel_is_entry[k*ENTRY_W+:ENTRY_W];
      wire [STORE_W-1:0] rec = rq_sel_is_valid[k] ? rq_iq_store_q[entry] : {STORE_W{1'b0}};

      always @(*) begin
        {rq_iq_is_payload[k*RQ_PAYLOAD_W+:RQ_PAYLOAD_W],
         rq_iq_is_ckpt[k*RQ_CKPT_W+:RQ_CKPT_W],
         rq_iq_is_class[k*RQ_CLASS_W+:RQ_CLASS_W],
         rq_iq_is_rd_tag[k*RQ_TAG_W+:RQ_TAG_W],
         rq_iq_is_rs2_tag[k*RQ_TAG_W+:RQ_TAG_W],
         rq_iq_is_rs1_tag[k*RQ_TAG_W+:RQ_TAG_W]} = rec;
        rq_iq_is_mask[k*RQ_NUM_CKPT+:RQ_NUM_CKPT] =
            rq_sel_is_valid[k] ? rq_iq_mask_q[entry] : {RQ_NUM_CKPT{1'b0}};
      end
    end
  endgenerate

endmodule
