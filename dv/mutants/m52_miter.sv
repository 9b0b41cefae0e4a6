// Equivalence miter of the fence queue against the m52 copy
//
// The load bound of an entry is only read while the entry is valid, and
// every allocation writes it. We assert that the bounds of both copies
// match in valid entries, which together with the outputs is inductive.
module rq_m52_miter (
    input wire clk,
    input wire rst_n,
    input wire rq_lsu_br_valid,
    input wire rq_lsu_br_mispredict,
    input wire [3:0] rq_lsu_br_tag,
    input wire rq_lsu_flush,
    input wire [3:0] rq_lsu_alloc_valid,
    input wire [7:0] rq_lsu_alloc_kind,
    input wire [15:0] rq_lsu_alloc_fence,
    input wire [27:0] rq_lsu_alloc_rob_id,
    input wire [63:0] rq_lsu_alloc_mask,
    input wire [5:0] rq_lq_tail,
    input wire [2:0] rq_lsu_cmt_loads,
    input wire [5:0] rq_lq_head,
    input wire [5:0] rq_sq_tail,
    input wire [5:0] rq_sq_drain_ptr,
    input wire rq_sq_head_valid,
    input wire [36:0] rq_sq_head_addr,
    input wire [7:0] rq_sq_head_bytes,
    input wire [63:0] rq_sq_head_data,
    input wire rq_lsu_dc_st_ready
);

  // slot positions, shared by both copies
  wire [23:0] rq_slot_lq_ptr;
  wire [23:0] rq_slot_sq_ptr;
  wire [15:0] rq_slot_fence_rank;
  wire [19:0] rq_lsu_alloc_lq_idx;
  wire [19:0] rq_lsu_alloc_sq_idx;

  rq_lsu_slot u_slot (.*);

  genvar side;
  generate
    for (side = 0; side < 2; side = side + 1) begin : g_side
      wire rq_drn_accept;
      wire rq_drn_alloc_ok;
      wire rq_drn_sr_pending;
      wire [5:0] rq_drn_sr_bound;
      wire rq_lsu_fn_cmp_valid;
      wire [6:0] rq_lsu_fn_cmp_rob_id;
      wire [3:0] rq_lsu_fn_cmp_cause;
      wire rq_lsu_dc_st_valid;
      wire [36:0] rq_lsu_dc_st_addr;
      wire [7:0] rq_lsu_dc_st_mask;
      wire [63:0] rq_lsu_dc_st_data;

      if (side == 0) begin : g_dut
        rq_lsu_drain u_drn (.*);
      end else begin : g_dut
        rq_lsu_drain_mutant u_drn (.*);
      end
    end
  endgenerate

  // reset in the first cycle
  reg first = 1'b1;
  always @(posedge clk) first <= 1'b0;
  always @* if (first) assume (!rst_n);

  // outputs
  wire outputs_equal =
      g_side[0].rq_drn_accept == g_side[1].rq_drn_accept &&
      g_side[0].rq_drn_alloc_ok == g_side[1].rq_drn_alloc_ok &&
      g_side[0].rq_drn_sr_pending == g_side[1].rq_drn_sr_pending &&
      g_side[0].rq_drn_sr_bound == g_side[1].rq_drn_sr_bound &&
      g_side[0].rq_lsu_fn_cmp_valid == g_side[1].rq_lsu_fn_cmp_valid &&
      g_side[0].rq_lsu_fn_cmp_rob_id == g_side[1].rq_lsu_fn_cmp_rob_id &&
      g_side[0].rq_lsu_fn_cmp_cause == g_side[1].rq_lsu_fn_cmp_cause &&
      g_side[0].rq_lsu_dc_st_valid == g_side[1].rq_lsu_dc_st_valid &&
      g_side[0].rq_lsu_dc_st_addr == g_side[1].rq_lsu_dc_st_addr &&
      g_side[0].rq_lsu_dc_st_mask == g_side[1].rq_lsu_dc_st_mask &&
      g_side[0].rq_lsu_dc_st_data == g_side[1].rq_lsu_dc_st_data;

  // the row's bound in valid entries
  reg [7:0] bound_equal;
  integer entry;

  always @* begin
    for (entry = 0; entry < 8; entry = entry + 1) begin
      bound_equal[entry] = !g_side[0].g_dut.u_drn.rq_drn_fq_valid_q[entry] ||
          g_side[0].g_dut.u_drn.rq_drn_fq_lq_bound_q[entry*6+:6] ==
          g_side[1].g_dut.u_drn.rq_drn_fq_lq_bound_q[entry*6+:6];
    end
  end

  always @* begin
    if (!first) begin
      assert (outputs_equal);
      assert (&bound_equal);
    end
  end

endmodule
