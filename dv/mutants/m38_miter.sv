// Equivalence miter of the load queue against the m38 copy
//
// The forwarding flag of an entry is read only in the store search, which
// takes only entries that have searched, and every M pass that sets the
// searched bit writes the flag too. We assert that the flags of both copies
// match in searched entries and that the reported finds match.
module rq_m38_miter
  `include "rq_lsu_lq_miter.svh"

  // the row's flag in searched entries
  reg [31:0] fwd_equal;
  integer entry;

  always @* begin
    for (entry = 0; entry < 32; entry = entry + 1) begin
      fwd_equal[entry] = !g_side[0].g_dut.u_lq.rq_lq_searched_q[entry] ||
          g_side[0].g_dut.u_lq.rq_lq_fwd_valid_q[entry] ==
          g_side[1].g_dut.u_lq.rq_lq_fwd_valid_q[entry];
    end
  end

  // report registers
  wire report_equal =
      g_side[0].g_dut.u_lq.rq_lq_viol_valid_q == g_side[1].g_dut.u_lq.rq_lq_viol_valid_q &&
      g_side[0].g_dut.u_lq.rq_lq_viol_st_hot_q == g_side[1].g_dut.u_lq.rq_lq_viol_st_hot_q &&
      g_side[0].g_dut.u_lq.rq_lq_viol_ld_hot_q == g_side[1].g_dut.u_lq.rq_lq_viol_ld_hot_q;

  always @* begin
    if (!first) begin
      assert (outputs_equal);
      assert (&fwd_equal);
      assert (report_equal);
    end
  end

endmodule
