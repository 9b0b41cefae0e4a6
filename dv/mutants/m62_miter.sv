// Equivalence miter of the store pipe and its reader, the load queue, against the m62 copy
//
// The store's load boundary in M differs from reset until the first store
// reaches M, so the store pipe alone is not equivalent at its ports. The load
// queue is its only reader and reads it only with the M valid, so we run one
// gold load queue behind each copy and compare every output of both, the
// boundary only while the M valid is high. The register compares below are
// there to make the property inductive.
module rq_m62_miter (
    input wire clk,
    input wire rst_n,
    input wire rq_lsu_br_valid,
    input wire rq_lsu_br_mispredict,
    input wire [3:0] rq_lsu_br_tag,
    input wire rq_lsu_flush,
    input wire rq_lsu_st_valid,
    input wire rq_lsu_st_kill,
    input wire [4:0] rq_lsu_st_sq_idx,
    input wire [63:0] rq_lsu_st_base,
    input wire [11:0] rq_lsu_st_imm,
    input wire [63:0] rq_lsu_st_data,
    input wire [1:0] rq_lsu_st_size,
    input wire [15:0] rq_lsu_st_mask,
    input wire [6:0] rq_sq_a_rob_id,
    input wire [5:0] rq_sq_a_lb,
    input wire rq_sq_a_wrap,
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
      // store pipe
      wire [4:0] rq_st_a_idx;
      wire rq_st_a_wr_valid;
      wire [36:0] rq_st_a_wr_addr;
      wire [7:0] rq_st_a_wr_bytes;
      wire [63:0] rq_st_a_wr_data;
      wire rq_st_m_valid;
      wire [36:0] rq_st_m_addr;
      wire [7:0] rq_st_m_bytes;
      wire [5:0] rq_st_m_ptr;
      wire [5:0] rq_st_m_lb;
      wire rq_lsu_st_cmp_valid;
      wire [6:0] rq_lsu_st_cmp_rob_id;
      wire [3:0] rq_lsu_st_cmp_cause;
      wire [63:0] rq_lsu_st_cmp_addr;

      // load queue
      wire [19:0] rq_lsu_alloc_lq_idx;
      wire [19:0] rq_lsu_alloc_sq_idx;
      wire [23:0] rq_slot_lq_ptr;
      wire [23:0] rq_slot_sq_ptr;
      wire [15:0] rq_slot_fence_rank;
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

      rq_lsu_slot u_slot (.*);
      rq_lsu_lq u_lq (.*);

      if (side == 0) begin : g_dut
        rq_lsu_st u_st (.*);
      end else begin : g_dut
        rq_lsu_st_mutant u_st (.*);
      end
    end
  endgenerate

  // reset in the first cycle
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // store pipe outputs, the boundary under the M valid
  wire store_equal =
      g_side[0].rq_st_a_idx == g_side[1].rq_st_a_idx &&
      g_side[0].rq_st_a_wr_valid == g_side[1].rq_st_a_wr_valid &&
      g_side[0].rq_st_a_wr_addr == g_side[1].rq_st_a_wr_addr &&
      g_side[0].rq_st_a_wr_bytes == g_side[1].rq_st_a_wr_bytes &&
      g_side[0].rq_st_a_wr_data == g_side[1].rq_st_a_wr_data &&
      g_side[0].rq_st_m_valid == g_side[1].rq_st_m_valid &&
      g_side[0].rq_st_m_addr == g_side[1].rq_st_m_addr &&
      g_side[0].rq_st_m_bytes == g_side[1].rq_st_m_bytes &&
      g_side[0].rq_st_m_ptr == g_side[1].rq_st_m_ptr &&
      (!g_side[0].rq_st_m_valid || g_side[0].rq_st_m_lb == g_side[1].rq_st_m_lb) &&
      g_side[0].rq_lsu_st_cmp_valid == g_side[1].rq_lsu_st_cmp_valid &&
      g_side[0].rq_lsu_st_cmp_rob_id == g_side[1].rq_lsu_st_cmp_rob_id &&
      g_side[0].rq_lsu_st_cmp_cause == g_side[1].rq_lsu_st_cmp_cause &&
      g_side[0].rq_lsu_st_cmp_addr == g_side[1].rq_lsu_st_cmp_addr;

  // load queue outputs
  wire load_equal =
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

  // the row's register, while M holds a store
  wire boundary_equal = !g_side[0].g_dut.u_st.rq_st_m_live_q ||
      g_side[0].g_dut.u_st.rq_st_m_lb_q == g_side[1].g_dut.u_st.rq_st_m_lb_q;

  // load-queue state
  wire queue_equal =
      g_side[0].u_lq.rq_lq_head_q == g_side[1].u_lq.rq_lq_head_q &&
      g_side[0].u_lq.rq_lq_tail_q == g_side[1].u_lq.rq_lq_tail_q &&
      g_side[0].u_lq.rq_lq_alloc_ok_q == g_side[1].u_lq.rq_lq_alloc_ok_q &&
      g_side[0].u_lq.rq_lq_started_q == g_side[1].u_lq.rq_lq_started_q &&
      g_side[0].u_lq.rq_lq_resv_q == g_side[1].u_lq.rq_lq_resv_q &&
      g_side[0].u_lq.rq_lq_valid_q == g_side[1].u_lq.rq_lq_valid_q &&
      g_side[0].u_lq.rq_lq_state_q == g_side[1].u_lq.rq_lq_state_q &&
      g_side[0].u_lq.rq_lq_reason_q == g_side[1].u_lq.rq_lq_reason_q &&
      g_side[0].u_lq.rq_lq_refilled_q == g_side[1].u_lq.rq_lq_refilled_q &&
      g_side[0].u_lq.rq_lq_searched_q == g_side[1].u_lq.rq_lq_searched_q &&
      g_side[0].u_lq.rq_lq_observed_q == g_side[1].u_lq.rq_lq_observed_q &&
      g_side[0].u_lq.rq_lq_fwd_valid_q == g_side[1].u_lq.rq_lq_fwd_valid_q &&
      g_side[0].u_lq.rq_lq_wait_ptr_q == g_side[1].u_lq.rq_lq_wait_ptr_q &&
      g_side[0].u_lq.rq_lq_fwd_ptr_q == g_side[1].u_lq.rq_lq_fwd_ptr_q &&
      g_side[0].u_lq.rq_lq_rob_id_q == g_side[1].u_lq.rq_lq_rob_id_q &&
      g_side[0].u_lq.rq_lq_mask_q == g_side[1].u_lq.rq_lq_mask_q &&
      g_side[0].u_lq.rq_lq_sb_q == g_side[1].u_lq.rq_lq_sb_q &&
      g_side[0].u_lq.rq_lq_addr_q == g_side[1].u_lq.rq_lq_addr_q &&
      g_side[0].u_lq.rq_lq_bytes_q == g_side[1].u_lq.rq_lq_bytes_q &&
      g_side[0].u_lq.rq_lq_tag_q == g_side[1].u_lq.rq_lq_tag_q &&
      g_side[0].u_lq.rq_lq_signed_q == g_side[1].u_lq.rq_lq_signed_q &&
      g_side[0].u_lq.rq_lq_viol_valid_q == g_side[1].u_lq.rq_lq_viol_valid_q &&
      g_side[0].u_lq.rq_lq_viol_st_hot_q == g_side[1].u_lq.rq_lq_viol_st_hot_q &&
      g_side[0].u_lq.rq_lq_viol_ld_hot_q == g_side[1].u_lq.rq_lq_viol_ld_hot_q;

  always @* begin
    if (!first) begin
      assert (store_equal);
      assert (load_equal);
      assert (boundary_equal);
      assert (queue_equal);
    end
  end

endmodule
