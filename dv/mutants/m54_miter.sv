// Equivalence miter of the load queue against the m54 copy
//
// The state of an entry is only read while the entry is valid, and every
// allocation writes it. We assert that the states of both copies match in
// valid entries and that the slot reservation, which follows the retry
// readiness, matches as well.
module rq_m54_miter
  `include "rq_lsu_lq_miter.svh"

  // the row's state in valid entries
  reg [31:0] state_equal;
  integer entry;

  always @* begin
    for (entry = 0; entry < 32; entry = entry + 1) begin
      state_equal[entry] = !g_side[0].g_dut.u_lq.rq_lq_valid_q[entry] ||
          g_side[0].g_dut.u_lq.rq_lq_state_q[entry*2+:2] ==
          g_side[1].g_dut.u_lq.rq_lq_state_q[entry*2+:2];
    end
  end

  // slot reservation
  wire resv_equal = g_side[0].g_dut.u_lq.rq_lq_resv_q == g_side[1].g_dut.u_lq.rq_lq_resv_q;

  always @* begin
    if (!first) begin
      assert (outputs_equal);
      assert (&state_equal);
      assert (resv_equal);
    end
  end

endmodule
