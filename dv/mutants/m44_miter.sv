// Equivalence miter of the load pipe against the m44 copy
//
// The full flag in W is read only when the forwarding hit in W is set, and
// the reset clears that hit. We assert that both flags match whenever the
// hit is set.
module rq_m44_miter (
    input wire clk,
    input wire rst_n,
    input wire rq_lsu_br_valid,
    input wire rq_lsu_br_mispredict,
    input wire [3:0] rq_lsu_br_tag,
    input wire rq_lsu_flush,
    input wire rq_lsu_ld_valid,
    input wire rq_lsu_ld_kill,
    input wire [4:0] rq_lsu_ld_lq_idx,
    input wire [6:0] rq_lsu_ld_tag,
    input wire [63:0] rq_lsu_ld_base,
    input wire [11:0] rq_lsu_ld_imm,
    input wire [1:0] rq_lsu_ld_size,
    input wire rq_lsu_ld_signed,
    input wire [15:0] rq_lsu_ld_mask,
    input wire rq_lq_retry_valid,
    input wire [4:0] rq_lq_retry_idx,
    input wire [6:0] rq_lq_a_rob_id,
    input wire [5:0] rq_lq_a_sb,
    input wire [39:0] rq_lq_a_addr,
    input wire [1:0] rq_lq_a_size,
    input wire rq_lq_a_signed,
    input wire [6:0] rq_lq_a_tag,
    input wire [15:0] rq_lq_a_mask,
    input wire [31:0] rq_fwd_a_age,
    input wire rq_fwd_m_hit,
    input wire rq_fwd_m_full,
    input wire [31:0] rq_fwd_m_hot,
    input wire [5:0] rq_fwd_m_ptr,
    input wire rq_drn_sr_pending,
    input wire [5:0] rq_drn_sr_bound,
    input wire [5:0] rq_lq_head,
    input wire [63:0] rq_fwd_w_data,
    input wire rq_lsu_dc_hit,
    input wire rq_lsu_dc_miss,
    input wire rq_lsu_dc_nack,
    input wire [63:0] rq_lsu_dc_data
);

  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      wire [4:0] rq_ld_a_idx;
      wire [5:0] rq_ld_m_sb;
      wire [31:0] rq_ld_m_age;
      wire rq_ld_m_valid;
      wire [4:0] rq_ld_m_idx;
      wire [39:0] rq_ld_m_addr;
      wire [7:0] rq_ld_m_bytes;
      wire rq_ld_m_fwd_valid;
      wire [5:0] rq_ld_m_fwd_ptr;
      wire [31:0] rq_ld_w_fwd_hot;
      wire rq_ld_w_valid;
      wire [4:0] rq_ld_w_idx;
      wire rq_ld_w_cancel;
      wire rq_ld_w_done;
      wire [1:0] rq_ld_w_reason;
      wire [5:0] rq_ld_w_wait_ptr;
      wire rq_lsu_dc_req_valid;
      wire [36:0] rq_lsu_dc_req_addr;
      wire rq_lsu_cancel_valid;
      wire [6:0] rq_lsu_cancel_tag;
      wire rq_lsu_wake_valid;
      wire [6:0] rq_lsu_wake_tag;
      wire rq_lsu_wb_valid;
      wire [6:0] rq_lsu_wb_tag;
      wire [63:0] rq_lsu_wb_data;
      wire rq_lsu_ld_cmp_valid;
      wire [6:0] rq_lsu_ld_cmp_rob_id;
      wire [3:0] rq_lsu_ld_cmp_cause;
      wire [63:0] rq_lsu_ld_cmp_addr;
      wire rq_ld_evt_fwd;
      wire rq_ld_evt_miss;
      wire rq_ld_evt_nack;

      if (side == 0) begin : g_dut
        rq_lsu_ld u_ld (.*);
      end else begin : g_dut
        rq_lsu_ld_mutant u_ld (.*);
      end
    end
  endgenerate

  // reset in the first cycle
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // outputs
  wire outputs_equal =
      g_side[0].rq_ld_a_idx == g_side[1].rq_ld_a_idx &&
      g_side[0].rq_ld_m_sb == g_side[1].rq_ld_m_sb &&
      g_side[0].rq_ld_m_age == g_side[1].rq_ld_m_age &&
      g_side[0].rq_ld_m_valid == g_side[1].rq_ld_m_valid &&
      g_side[0].rq_ld_m_idx == g_side[1].rq_ld_m_idx &&
      g_side[0].rq_ld_m_addr == g_side[1].rq_ld_m_addr &&
      g_side[0].rq_ld_m_bytes == g_side[1].rq_ld_m_bytes &&
      g_side[0].rq_ld_m_fwd_valid == g_side[1].rq_ld_m_fwd_valid &&
      g_side[0].rq_ld_m_fwd_ptr == g_side[1].rq_ld_m_fwd_ptr &&
      g_side[0].rq_ld_w_fwd_hot == g_side[1].rq_ld_w_fwd_hot &&
      g_side[0].rq_ld_w_valid == g_side[1].rq_ld_w_valid &&
      g_side[0].rq_ld_w_idx == g_side[1].rq_ld_w_idx &&
      g_side[0].rq_ld_w_cancel == g_side[1].rq_ld_w_cancel &&
      g_side[0].rq_ld_w_done == g_side[1].rq_ld_w_done &&
      g_side[0].rq_ld_w_reason == g_side[1].rq_ld_w_reason &&
      g_side[0].rq_ld_w_wait_ptr == g_side[1].rq_ld_w_wait_ptr &&
      g_side[0].rq_lsu_dc_req_valid == g_side[1].rq_lsu_dc_req_valid &&
      g_side[0].rq_lsu_dc_req_addr == g_side[1].rq_lsu_dc_req_addr &&
      g_side[0].rq_lsu_cancel_valid == g_side[1].rq_lsu_cancel_valid &&
      g_side[0].rq_lsu_cancel_tag == g_side[1].rq_lsu_cancel_tag &&
      g_side[0].rq_lsu_wake_valid == g_side[1].rq_lsu_wake_valid &&
      g_side[0].rq_lsu_wake_tag == g_side[1].rq_lsu_wake_tag &&
      g_side[0].rq_lsu_wb_valid == g_side[1].rq_lsu_wb_valid &&
      g_side[0].rq_lsu_wb_tag == g_side[1].rq_lsu_wb_tag &&
      g_side[0].rq_lsu_wb_data == g_side[1].rq_lsu_wb_data &&
      g_side[0].rq_lsu_ld_cmp_valid == g_side[1].rq_lsu_ld_cmp_valid &&
      g_side[0].rq_lsu_ld_cmp_rob_id == g_side[1].rq_lsu_ld_cmp_rob_id &&
      g_side[0].rq_lsu_ld_cmp_cause == g_side[1].rq_lsu_ld_cmp_cause &&
      g_side[0].rq_lsu_ld_cmp_addr == g_side[1].rq_lsu_ld_cmp_addr &&
      g_side[0].rq_ld_evt_fwd == g_side[1].rq_ld_evt_fwd &&
      g_side[0].rq_ld_evt_miss == g_side[1].rq_ld_evt_miss &&
      g_side[0].rq_ld_evt_nack == g_side[1].rq_ld_evt_nack;

  // the row's register under its hit
  wire full_equal = !g_side[0].g_dut.u_ld.rq_ld_w_fwd_hit_q ||
      g_side[0].g_dut.u_ld.rq_ld_w_fwd_full_q == g_side[1].g_dut.u_ld.rq_ld_w_fwd_full_q;

  always @* begin
    if (!first) begin
      assert (outputs_equal);
      assert (full_equal);
    end
  end

endmodule
