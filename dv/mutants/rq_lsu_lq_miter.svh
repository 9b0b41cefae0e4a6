// Ports and body shared by the load-queue miters: the gold queue and the
// mutant copy side by side, reset in the first cycle, and outputs_equal over
// every output. Included right after the miter's module name.
(
    input wire clk,
    input wire rst_n,
    input wire rq_lsu_br_valid,
    input wire rq_lsu_br_mispredict,
    input wire [3:0] rq_lsu_br_tag,
    input wire rq_lsu_flush,
    input wire [3:0] rq_lsu_alloc_valid,
    input wire [7:0] rq_lsu_alloc_kind,
    input wire [27:0] rq_lsu_alloc_rob_id,
    input wire [63:0] rq_lsu_alloc_mask,
    input wire [2:0] rq_lsu_cmt_loads,
    input wire [5:0] rq_sq_tail,
    input wire [5:0] rq_sq_drain_ptr,
    input wire [4:0] rq_ld_a_idx,
    input wire rq_lsu_ld_valid,
    input wire [6:0] rq_lsu_ld_tag,
    input wire rq_lsu_ld_signed,
    input wire rq_ld_m_valid,
    input wire [4:0] rq_ld_m_idx,
    input wire [39:0] rq_ld_m_addr,
    input wire [7:0] rq_ld_m_bytes,
    input wire rq_ld_m_fwd_valid,
    input wire [5:0] rq_ld_m_fwd_ptr,
    input wire rq_ld_w_valid,
    input wire [4:0] rq_ld_w_idx,
    input wire rq_ld_w_cancel,
    input wire rq_ld_w_done,
    input wire [1:0] rq_ld_w_reason,
    input wire [5:0] rq_ld_w_wait_ptr,
    input wire rq_st_m_valid,
    input wire [36:0] rq_st_m_addr,
    input wire [7:0] rq_st_m_bytes,
    input wire [5:0] rq_st_m_ptr,
    input wire [5:0] rq_st_m_lb,
    input wire rq_drn_sr_pending,
    input wire [5:0] rq_drn_sr_bound,
    input wire rq_lsu_dc_refill_valid,
    input wire [33:0] rq_lsu_dc_refill_line,
    input wire rq_lsu_dc_inv_valid,
    input wire [33:0] rq_lsu_dc_inv_line
);

  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      wire [19:0] rq_lsu_alloc_lq_idx;
      wire [23:0] rq_slot_lq_ptr;
      wire [23:0] rq_slot_sq_ptr;
      wire [15:0] rq_slot_fence_rank;
      wire [19:0] rq_lsu_alloc_sq_idx;
      wire [5:0] rq_lq_tail;
      wire [5:0] rq_lq_head;
      wire rq_lq_alloc_ok;
      wire rq_lq_slot_free;
      wire rq_lq_retry_valid;
      wire [4:0] rq_lq_retry_idx;
      wire [6:0] rq_lq_a_rob_id;
      wire [5:0] rq_lq_a_sb;
      wire [39:0] rq_lq_a_addr;
      wire [1:0] rq_lq_a_size;
      wire rq_lq_a_signed;
      wire [6:0] rq_lq_a_tag;
      wire [15:0] rq_lq_a_mask;
      wire rq_lq_viol_valid;
      wire [6:0] rq_lq_viol_rob_id;
      wire rq_lq_viol_st;
      wire rq_lq_viol_ld;
      wire rq_lq_evt_retry;
      wire rq_lq_evt_fence_hold;

      // slot positions from this side's load-queue tail
      rq_lsu_slot u_slot (.*);

      if (side == 0) begin : g_dut
        rq_lsu_lq u_lq (.*);
      end else begin : g_dut
        rq_lsu_lq_mutant u_lq (.*);
      end
    end
  endgenerate

  // reset in the first cycle
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // outputs
  wire outputs_equal =
      g_side[0].rq_lsu_alloc_lq_idx == g_side[1].rq_lsu_alloc_lq_idx &&
      g_side[0].rq_lq_tail == g_side[1].rq_lq_tail &&
      g_side[0].rq_lq_head == g_side[1].rq_lq_head &&
      g_side[0].rq_lq_alloc_ok == g_side[1].rq_lq_alloc_ok &&
      g_side[0].rq_lq_slot_free == g_side[1].rq_lq_slot_free &&
      g_side[0].rq_lq_retry_valid == g_side[1].rq_lq_retry_valid &&
      g_side[0].rq_lq_retry_idx == g_side[1].rq_lq_retry_idx &&
      g_side[0].rq_lq_a_rob_id == g_side[1].rq_lq_a_rob_id &&
      g_side[0].rq_lq_a_sb == g_side[1].rq_lq_a_sb &&
      g_side[0].rq_lq_a_addr == g_side[1].rq_lq_a_addr &&
      g_side[0].rq_lq_a_size == g_side[1].rq_lq_a_size &&
      g_side[0].rq_lq_a_signed == g_side[1].rq_lq_a_signed &&
      g_side[0].rq_lq_a_tag == g_side[1].rq_lq_a_tag &&
      g_side[0].rq_lq_a_mask == g_side[1].rq_lq_a_mask &&
      g_side[0].rq_lq_viol_valid == g_side[1].rq_lq_viol_valid &&
      g_side[0].rq_lq_viol_rob_id == g_side[1].rq_lq_viol_rob_id &&
      g_side[0].rq_lq_viol_st == g_side[1].rq_lq_viol_st &&
      g_side[0].rq_lq_viol_ld == g_side[1].rq_lq_viol_ld &&
      g_side[0].rq_lq_evt_retry == g_side[1].rq_lq_evt_retry &&
      g_side[0].rq_lq_evt_fence_hold == g_side[1].rq_lq_evt_fence_hold;
