// Effective address of a load or store in A: the base plus the sign-extended
// immediate, with the alignment and physical-range checks. Only the low IMM_W
// bits go through an adder. Above them the sum is the base, its increment or
// its decrement, picked by the immediate's sign and the low carry, with a
// second pick at PADDR_W, so no carry chain runs over the upper bits.
module rq_lsu_agu (
    rq_agu_base,
    rq_agu_imm,
    rq_agu_size,
    rq_agu_sum,
    rq_agu_misalign,
    rq_agu_fault
);

  `include "rq_lsu_defs.vh"

  parameter PADDR_W = 40;

  localparam XLEN = RQ_LSU_XLEN;
  localparam IMM_W = RQ_LSU_IMM_W;
  localparam OFF_W = RQ_LSU_DW_OFF_W;
  localparam MID_W = PADDR_W - IMM_W;
  localparam HIGH_W = XLEN - PADDR_W;

  input wire [XLEN-1:0] rq_agu_base;
  input wire [IMM_W-1:0] rq_agu_imm;
  input wire [RQ_LSU_SIZE_W-1:0] rq_agu_size;
  output wire [XLEN-1:0] rq_agu_sum;
  output reg rq_agu_misalign;
  output wire rq_agu_fault;

  // low add
  wire rq_agu_imm_neg = rq_agu_imm[IMM_W-1];
  wire [IMM_W:0] rq_agu_low_sum = {1'b0, rq_agu_base[IMM_W-1:0]} + {1'b0, rq_agu_imm};
  wire rq_agu_low_carry = rq_agu_low_sum[IMM_W];

  // middle pick up to PADDR_W
  // The increments, decrements and reductions are kept as nets of their own,
  // so that synthesis cannot fold the pick back into a carry chain that
  // starts at the late low carry.
  wire [MID_W-1:0] rq_agu_mid = rq_agu_base[PADDR_W-1:IMM_W];
  (* keep *) wire [MID_W-1:0] rq_agu_mid_inc = rq_agu_mid + 1'b1;
  (* keep *) wire [MID_W-1:0] rq_agu_mid_dec = rq_agu_mid - 1'b1;
  (* keep *) wire rq_agu_mid_all = &rq_agu_mid;
  (* keep *) wire rq_agu_mid_any = |rq_agu_mid;
  wire rq_agu_mid_carry = rq_agu_imm_neg ? rq_agu_low_carry | rq_agu_mid_any
                                         : rq_agu_low_carry & rq_agu_mid_all;
  wire [MID_W-1:0] rq_agu_mid_sum = (rq_agu_imm_neg == rq_agu_low_carry) ? rq_agu_mid
                                  : rq_agu_low_carry ? rq_agu_mid_inc
                                  : rq_agu_mid_dec;

  // high pick
  wire [HIGH_W-1:0] rq_agu_high = rq_agu_base[XLEN-1:PADDR_W];
  (* keep *) wire [HIGH_W-1:0] rq_agu_high_inc = rq_agu_high + 1'b1;
  (* keep *) wire [HIGH_W-1:0] rq_agu_high_dec = rq_agu_high - 1'b1;
  wire [HIGH_W-1:0] rq_agu_high_sum = (rq_agu_imm_neg == rq_agu_mid_carry) ? rq_agu_high
                                    : rq_agu_mid_carry ? rq_agu_high_inc
                                    : rq_agu_high_dec;

  assign rq_agu_sum = {rq_agu_high_sum, rq_agu_mid_sum, rq_agu_low_sum[IMM_W-1:0]};

  // range check
  // The high part of the sum is zero when the high base bits are 0, all ones
  // or 1, depending on the sign and the carry into bit PADDR_W. Both compares
  // for the sign are ready before that carry, which then only selects.
  wire rq_agu_high_zero = ~|rq_agu_high;
  wire rq_agu_high_ones = &rq_agu_high;
  wire rq_agu_high_one = rq_agu_high == {{(HIGH_W - 1) {1'b0}}, 1'b1};
  wire rq_agu_fault_carry = rq_agu_imm_neg ? ~rq_agu_high_zero : ~rq_agu_high_ones;
  wire rq_agu_fault_no_carry = rq_agu_imm_neg ? ~rq_agu_high_one : ~rq_agu_high_zero;

  assign rq_agu_fault = rq_agu_mid_carry ? rq_agu_fault_carry : rq_agu_fault_no_carry;

  // alignment check
  wire [OFF_W-1:0] rq_agu_off = rq_agu_low_sum[OFF_W-1:0];

  always @(*) begin
    case (rq_agu_size)
      RQ_LSU_SIZE_B:  rq_agu_misalign = 1'b0;
      RQ_LSU_SIZE_H:  rq_agu_misalign = rq_agu_off[0];
      RQ_LSU_SIZE_W4: rq_agu_misalign = |rq_agu_off[1:0];
      default:        rq_agu_misalign = |rq_agu_off;
    endcase
  end

endmodule
