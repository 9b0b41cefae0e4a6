// Select and issue: one oldest-ready grant per port from the age matrix, the
// six issue registers, and the drivers of the eight tag buses. A grant loads
// its port's issue register only if the port is ready, the entry is not
// blocked and there is no flush, so those inputs stay out of the pick. The
// multiply and load delay lines announce their tags a cycle before the
// broadcast and drop it on a kill, cancel or flush in between.
module rq_sel #(
    parameter NUM_ENTRIES = 64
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
    rq_iq_req,
    rq_iq_wake_tag,
    rq_iq_vec,
    rq_iq_block,
    rq_sel_take,
    rq_iss_ready,
    rq_sel_is_valid,
    rq_sel_is_entry,
    rq_sel_is_vec,
    rq_iq_is_class,
    rq_iq_is_rd_tag,
    rq_iq_is_mask,
    rq_div_wb_valid,
    rq_div_wb_tag,
    rq_refill_valid,
    rq_refill_tag,
    rq_sel_wk_valid,
    rq_sel_wk_tag,
    rq_sel_wk_vec,
    rq_sel_ewk_valid,
    rq_sel_ewk_tag,
    rq_evt_issued
);

  `include "rq_defs.vh"

  localparam ENTRY_W = (NUM_ENTRIES > 1) ? $clog2(NUM_ENTRIES) : 1;
  localparam VEC_W = RQ_NUM_SHADOW;

  input wire clk;
  input wire rst_n;
  input wire rq_flush;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_kill_vec;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_clear_vec;
  input wire [VEC_W-1:0] rq_rpl_cancel_vec;
  input wire [VEC_W-1:0] rq_rpl_confirm_vec;
  input wire [1:0] rq_rpl_slot;

  // age update, by the one-hot form; the valids and entry numbers go to the checker
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RQ_SLOTS-1:0] rq_stq_wr_valid;
  input wire [RQ_SLOTS*ENTRY_W-1:0] rq_stq_wr_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [RQ_SLOTS*NUM_ENTRIES-1:0] rq_stq_wr_hot;

  // wakeup-select loop
  input wire [RQ_NUM_PORTS*NUM_ENTRIES-1:0] rq_iq_req;
  input wire [NUM_ENTRIES*RQ_TAG_W-1:0] rq_iq_wake_tag;
  input wire [NUM_ENTRIES*VEC_W-1:0] rq_iq_vec;
  input wire [NUM_ENTRIES-1:0] rq_iq_block;
  output reg [NUM_ENTRIES-1:0] rq_sel_take;
  input wire [RQ_NUM_PORTS-1:0] rq_iss_ready;

  // issue stage
  output reg [RQ_NUM_PORTS-1:0] rq_sel_is_valid;
  output reg [RQ_NUM_PORTS*ENTRY_W-1:0] rq_sel_is_entry;
  output reg [RQ_NUM_PORTS*VEC_W-1:0] rq_sel_is_vec;

  // Only the mul/div and load ports feed a delay line.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RQ_NUM_PORTS*RQ_CLASS_W-1:0] rq_iq_is_class;
  input wire [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iq_is_rd_tag;
  input wire [RQ_NUM_PORTS*RQ_NUM_CKPT-1:0] rq_iq_is_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  // external buses
  input wire rq_div_wb_valid;
  input wire [RQ_TAG_W-1:0] rq_div_wb_tag;
  input wire rq_refill_valid;
  input wire [RQ_TAG_W-1:0] rq_refill_tag;

  // tag buses
  output wire [RQ_NUM_BUSES-1:0] rq_sel_wk_valid;
  output wire [RQ_NUM_BUSES*RQ_TAG_W-1:0] rq_sel_wk_tag;
  output wire [RQ_NUM_BUSES*VEC_W-1:0] rq_sel_wk_vec;
  output wire [RQ_NUM_LATE_BUSES-1:0] rq_sel_ewk_valid;
  output wire [RQ_NUM_LATE_BUSES*RQ_TAG_W-1:0] rq_sel_ewk_tag;

  output reg [RQ_NUM_PORTS-1:0] rq_evt_issued;

  wire [RQ_NUM_PORTS*NUM_ENTRIES-1:0] rq_sel_grant;
  wire [RQ_NUM_PORTS-1:0] rq_sel_load;
  reg [RQ_NUM_FAST_BUSES*RQ_TAG_W-1:0] rq_sel_wake_q;

  genvar p;

  rq_sel_age #(
      .NUM_ENTRIES(NUM_ENTRIES)
  ) u_age (
      .clk(clk),
      .rst_n(rst_n),
      .rq_stq_wr_hot(rq_stq_wr_hot),
      .rq_iq_req(rq_iq_req),
      .rq_sel_grant(rq_sel_grant)
  );

  // grant muxes and issue registers
  generate
    for (p = 0; p < RQ_NUM_PORTS; p = p + 1) begin : g_port
      wire [NUM_ENTRIES-1:0] grant = rq_sel_grant[p*NUM_ENTRIES+:NUM_ENTRIES];
      reg [ENTRY_W-1:0] entry;
      reg [VEC_W-1:0] vec;
      integer n;

      // a reduction, because the block bit comes late from the kill
      wire blocked = |(grant & rq_iq_block);

      always @(*) begin
        entry = {ENTRY_W{1'b0}};
        vec   = {VEC_W{1'b0}};
        for (n = 0; n < NUM_ENTRIES; n = n + 1) begin
          if (grant[n]) begin
            entry = entry | n[ENTRY_W-1:0];
            vec   = vec | rq_iq_vec[n*VEC_W+:VEC_W];
          end
        end
      end

      // any request means one grant, so the load enable skips the pick
      assign rq_sel_load[p] = (|rq_iq_req[p*NUM_ENTRIES+:NUM_ENTRIES]) & rq_iss_ready[p] &
          ~blocked & ~rq_flush;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rq_sel_is_valid[p] <= 1'b0;
          rq_sel_is_entry[p*ENTRY_W+:ENTRY_W] <= {ENTRY_W{1'b0}};
          rq_sel_is_vec[p*VEC_W+:VEC_W] <= {VEC_W{1'b0}};
        end else begin
          rq_sel_is_valid[p] <= rq_sel_load[p];
          rq_sel_is_entry[p*ENTRY_W+:ENTRY_W] <= entry;
          rq_sel_is_vec[p*VEC_W+:VEC_W] <= vec & ~rq_rpl_confirm_vec;
        end
      end

      // wake tag for the fast buses
      if (p < RQ_NUM_FAST_BUSES) begin : g_wake
        reg [RQ_TAG_W-1:0] wake;
        integer m;
        always @(*) begin
          wake = {RQ_TAG_W{1'b0}};
          for (m = 0; m < NUM_ENTRIES; m = m + 1) begin
            if (grant[m]) wake = wake | rq_iq_wake_tag[m*RQ_TAG_W+:RQ_TAG_W];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rq_sel_wake_q[p*RQ_TAG_W+:RQ_TAG_W] <= {RQ_TAG_W{1'b0}};
          end else begin
            rq_sel_wake_q[p*RQ_TAG_W+:RQ_TAG_W] <= wake;
          end
        end

        assign rq_sel_wk_valid[p] = rq_sel_is_valid[p] & (|rq_sel_wake_q[p*RQ_TAG_W+:RQ_TAG_W]);
        assign rq_sel_wk_tag[p*RQ_TAG_W+:RQ_TAG_W] = rq_sel_wake_q[p*RQ_TAG_W+:RQ_TAG_W];
        assign rq_sel_wk_vec[p*VEC_W+:VEC_W] = rq_sel_is_vec[p*VEC_W+:VEC_W];
      end
    end
  endgenerate

  // Take is formed per entry from its own block bit rather than from the
  // muxed load enable, which keeps the issued-bit update short after the pick.
  integer q;
  always @(*) begin
    rq_sel_take = {NUM_ENTRIES{1'b0}};
    for (q = 0; q < RQ_NUM_PORTS; q = q + 1) begin
      if (rq_iss_ready[q]) rq_sel_take = rq_sel_take | rq_sel_grant[q*NUM_ENTRIES+:NUM_ENTRIES];
    end
    rq_sel_take = rq_sel_take & ~rq_iq_block & {NUM_ENTRIES{~rq_flush}};
  end

  // multiply delay line
  wire [RQ_TAG_W-1:0] rq_sel_mul_tag_is = rq_iq_is_rd_tag[RQ_PORT_MULDIV*RQ_TAG_W+:RQ_TAG_W];
  wire [RQ_NUM_CKPT-1:0] rq_sel_mul_mask_is = rq_iq_is_mask[RQ_PORT_MULDIV*RQ_NUM_CKPT+:RQ_NUM_CKPT];
  wire [VEC_W-1:0] rq_sel_mul_vec_is = rq_sel_is_vec[RQ_PORT_MULDIV*VEC_W+:VEC_W];
  wire rq_sel_mul_is = rq_sel_is_valid[RQ_PORT_MULDIV] &
      (rq_iq_is_class[RQ_PORT_MULDIV*RQ_CLASS_W+:RQ_CLASS_W] == RQ_CLASS_MUL) &
      (|rq_sel_mul_tag_is);

  reg rq_sel_mul1_valid_q;
  reg [RQ_TAG_W-1:0] rq_sel_mul1_tag_q;
  reg [VEC_W-1:0] rq_sel_mul1_vec_q;
  reg [RQ_NUM_CKPT-1:0] rq_sel_mul1_mask_q;
  reg rq_sel_mul2_valid_q;
  reg [RQ_TAG_W-1:0] rq_sel_mul2_tag_q;
  reg [VEC_W-1:0] rq_sel_mul2_vec_q;

  wire rq_sel_mul_keep0 = rq_sel_mul_is & ~rq_flush &
      ~|(rq_sel_mul_mask_is & rq_ren_kill_vec) & ~|(rq_sel_mul_vec_is & rq_rpl_cancel_vec);
  wire rq_sel_mul_keep1 = rq_sel_mul1_valid_q & ~rq_flush &
      ~|(rq_sel_mul1_mask_q & rq_ren_kill_vec) & ~|(rq_sel_mul1_vec_q & rq_rpl_cancel_vec);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_sel_mul1_valid_q <= 1'b0;
      rq_sel_mul1_tag_q   <= {RQ_TAG_W{1'b0}};
      rq_sel_mul1_vec_q   <= {VEC_W{1'b0}};
      rq_sel_mul1_mask_q  <= {RQ_NUM_CKPT{1'b0}};
      rq_sel_mul2_valid_q <= 1'b0;
      rq_sel_mul2_tag_q   <= {RQ_TAG_W{1'b0}};
      rq_sel_mul2_vec_q   <= {VEC_W{1'b0}};
    end else begin
      rq_sel_mul1_valid_q <= rq_sel_mul_keep0;
      rq_sel_mul1_tag_q   <= rq_sel_mul_tag_is;
      rq_sel_mul1_vec_q   <= rq_sel_mul_vec_is & ~rq_rpl_confirm_vec;
      rq_sel_mul1_mask_q  <= rq_sel_mul_mask_is & ~rq_ren_clear_vec;
      rq_sel_mul2_valid_q <= rq_sel_mul_keep1;
      rq_sel_mul2_tag_q   <= rq_sel_mul1_tag_q;
      rq_sel_mul2_vec_q   <= rq_sel_mul1_vec_q & ~rq_rpl_confirm_vec;
    end
  end

  // load delay line, the load adds its own shadow slot
  wire [RQ_TAG_W-1:0] rq_sel_ld_tag_is = rq_iq_is_rd_tag[RQ_PORT_LOAD*RQ_TAG_W+:RQ_TAG_W];
  wire [RQ_NUM_CKPT-1:0] rq_sel_ld_mask_is = rq_iq_is_mask[RQ_PORT_LOAD*RQ_NUM_CKPT+:RQ_NUM_CKPT];
  wire [VEC_W-1:0] rq_sel_ld_slot_bit = {{(VEC_W - 1) {1'b0}}, 1'b1} << rq_rpl_slot;
  wire [VEC_W-1:0] rq_sel_ld_vec_is = rq_sel_is_vec[RQ_PORT_LOAD*VEC_W+:VEC_W] | rq_sel_ld_slot_bit;
  wire rq_sel_ld_is = rq_sel_is_valid[RQ_PORT_LOAD] & (|rq_sel_ld_tag_is);

  reg rq_sel_ld1_valid_q;
  reg [RQ_TAG_W-1:0] rq_sel_ld1_tag_q;
  reg [VEC_W-1:0] rq_sel_ld1_vec_q;
  reg [RQ_NUM_CKPT-1:0] rq_sel_ld1_mask_q;
  reg rq_sel_ld2_valid_q;
  reg [RQ_TAG_W-1:0] rq_sel_ld2_tag_q;
  reg [VEC_W-1:0] rq_sel_ld2_vec_q;

  wire rq_sel_ld_keep0 = rq_sel_ld_is & ~rq_flush &
      ~|(rq_sel_ld_mask_is & rq_ren_kill_vec) & ~|(rq_sel_ld_vec_is & rq_rpl_cancel_vec);
  wire rq_sel_ld_keep1 = rq_sel_ld1_valid_q & ~rq_flush &
      ~|(rq_sel_ld1_mask_q & rq_ren_kill_vec) & ~|(rq_sel_ld1_vec_q & rq_rpl_cancel_vec);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_sel_ld1_valid_q <= 1'b0;
      rq_sel_ld1_tag_q   <= {RQ_TAG_W{1'b0}};
      rq_sel_ld1_vec_q   <= {VEC_W{1'b0}};
      rq_sel_ld1_mask_q  <= {RQ_NUM_CKPT{1'b0}};
      rq_sel_ld2_valid_q <= 1'b0;
      rq_sel_ld2_tag_q   <= {RQ_TAG_W{1'b0}};
      rq_sel_ld2_vec_q   <= {VEC_W{1'b0}};
    end else begin
      rq_sel_ld1_valid_q <= rq_sel_ld_keep0;
      rq_sel_ld1_tag_q   <= rq_sel_ld_tag_is;
      rq_sel_ld1_vec_q   <= rq_sel_ld_vec_is & ~rq_rpl_confirm_vec;
      rq_sel_ld1_mask_q  <= rq_sel_ld_mask_is & ~rq_ren_clear_vec;
      rq_sel_ld2_valid_q <= rq_sel_ld_keep1;
      rq_sel_ld2_tag_q   <= rq_sel_ld1_tag_q;
      rq_sel_ld2_vec_q   <= rq_sel_ld1_vec_q & ~rq_rpl_confirm_vec;
    end
  end

  // external buses, effective a cycle after they arrive
  reg rq_sel_div_valid_q;
  reg [RQ_TAG_W-1:0] rq_sel_div_tag_q;
  reg rq_sel_refill_valid_q;
  reg [RQ_TAG_W-1:0] rq_sel_refill_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_sel_div_valid_q <= 1'b0;
      rq_sel_div_tag_q <= {RQ_TAG_W{1'b0}};
      rq_sel_refill_valid_q <= 1'b0;
      rq_sel_refill_tag_q <= {RQ_TAG_W{1'b0}};
    end else begin
      rq_sel_div_valid_q <= rq_div_wb_valid & ~rq_flush;
      rq_sel_div_tag_q <= rq_div_wb_tag;
      rq_sel_refill_valid_q <= rq_refill_valid & ~rq_flush;
      rq_sel_refill_tag_q <= rq_refill_tag;
    end
  end

  // late buses
  assign rq_sel_ewk_valid = {
    rq_refill_valid, rq_div_wb_valid, rq_sel_ld1_valid_q, rq_sel_mul1_valid_q
  };
  assign rq_sel_ewk_tag = {rq_refill_tag, rq_div_wb_tag, rq_sel_ld1_tag_q, rq_sel_mul1_tag_q};

  assign rq_sel_wk_valid[RQ_NUM_BUSES-1:RQ_NUM_FAST_BUSES] = {
    rq_sel_refill_valid_q, rq_sel_div_valid_q, rq_sel_ld2_valid_q, rq_sel_mul2_valid_q
  };
  assign rq_sel_wk_tag[RQ_NUM_BUSES*RQ_TAG_W-1:RQ_NUM_FAST_BUSES*RQ_TAG_W] = {
    rq_sel_refill_tag_q, rq_sel_div_tag_q, rq_sel_ld2_tag_q, rq_sel_mul2_tag_q
  };
  assign rq_sel_wk_vec[RQ_NUM_BUSES*VEC_W-1:RQ_NUM_FAST_BUSES*VEC_W] = {
    {2 * VEC_W{1'b0}}, rq_sel_ld2_vec_q, rq_sel_mul2_vec_q
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_evt_issued <= {RQ_NUM_PORTS{1'b0}};
    end else begin
      rq_evt_issued <= rq_sel_is_valid;
    end
  end

endmodule
