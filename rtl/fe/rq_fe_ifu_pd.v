// Predecode of one slot: branch type and PC + offset.
// The target add is split for timing. The low bits are added to the word
// offset after the cache data arrives, and the high bits only pick the PC's
// own high part, or that part plus or minus one, which the fetch unit
// computes from registers before the data is there.
module rq_fe_ifu_pd (
    rq_pd_word,
    rq_pd_pc,
    rq_pd_hi_inc,
    rq_pd_hi_dec,
    rq_pd_type,
    rq_pd_target,
    rq_pd_target_oor
);

  `include "rq_fe_defs.vh"

  parameter PC_W = 40;

  localparam VPC_W = PC_W - 2;
  localparam INSN_W = RQ_FE_INSN_W;
  localparam TYPE_W = RQ_FE_TYPE_W;
  localparam JAL_OFF_W = 19;
  localparam BR_OFF_W = 11;
  localparam LO_W = 20;
  localparam ADD_W = (VPC_W > LO_W) ? VPC_W : LO_W + 1;
  localparam HI_W = ADD_W - LO_W;

  localparam [6:0] OPCODE_BRANCH = 7'b1100011;
  localparam [6:0] OPCODE_JAL = 7'b1101111;
  localparam [6:0] OPCODE_JALR = 7'b1100111;
  localparam [4:0] REG_RA = 5'd1;
  localparam [4:0] REG_T0 = 5'd5;

  // Immediate bit 1 of a JAL (word bit 21) is not used, see the offsets.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [INSN_W-1:0] rq_pd_word;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [VPC_W-1:0] rq_pd_pc;
  input wire [HI_W-1:0] rq_pd_hi_inc;
  input wire [HI_W-1:0] rq_pd_hi_dec;
  output reg [TYPE_W-1:0] rq_pd_type;
  output wire [VPC_W-1:0] rq_pd_target;
  output wire rq_pd_target_oor;

  // fields
  wire [6:0] rq_pd_opcode = rq_pd_word[6:0];
  wire [4:0] rq_pd_rd = rq_pd_word[11:7];
  wire [4:0] rq_pd_rs1 = rq_pd_word[19:15];
  wire rq_pd_rd_link = (rq_pd_rd == REG_RA) | (rq_pd_rd == REG_T0);
  wire rq_pd_rs1_link = (rq_pd_rs1 == REG_RA) | (rq_pd_rs1 == REG_T0);

  // branch type
  always @(*) begin
    rq_pd_type = RQ_FE_TYPE_NONE;
    if (rq_pd_opcode == OPCODE_BRANCH) begin
      rq_pd_type = RQ_FE_TYPE_COND;
    end else if (rq_pd_opcode == OPCODE_JAL) begin
      rq_pd_type = rq_pd_rd_link ? RQ_FE_TYPE_CALL : RQ_FE_TYPE_JUMP;
    end else if (rq_pd_opcode == OPCODE_JALR) begin
      if (!rq_pd_rd_link) begin
        rq_pd_type = rq_pd_rs1_link ? RQ_FE_TYPE_RET : RQ_FE_TYPE_IJUMP;
      end else if (!rq_pd_rs1_link || rq_pd_rs1 == rq_pd_rd) begin
        rq_pd_type = RQ_FE_TYPE_ICALL;
      end else begin
        rq_pd_type = RQ_FE_TYPE_RETCALL;
      end
    end
  end

  // word offsets
  // Immediate bit 1 is dropped. A JAL or branch with it set jumps to a
  // misaligned PC, which the backend traps, so its target here only has to be
  // consistent.
  wire [JAL_OFF_W-1:0] rq_pd_jal_off = {
    rq_pd_word[31], rq_pd_word[19:12], rq_pd_word[20], rq_pd_word[30:22]
  };
  wire [BR_OFF_W-1:0] rq_pd_br_off = {
    rq_pd_word[31], rq_pd_word[7], rq_pd_word[30:25], rq_pd_word[11:9]
  };

  // Opcode bit 3 tells JAL from a branch.
  wire [LO_W-1:0] rq_pd_off = rq_pd_word[3] ?
      {{(LO_W - JAL_OFF_W) {rq_pd_jal_off[JAL_OFF_W-1]}}, rq_pd_jal_off} :
      {{(LO_W - BR_OFF_W) {rq_pd_br_off[BR_OFF_W-1]}}, rq_pd_br_off};
  wire rq_pd_off_neg = rq_pd_off[LO_W-1];

  // carry-select add
  wire [ADD_W-1:0] rq_pd_pc_ext;
  wire rq_pd_above;
  wire [ADD_W-1:0] rq_pd_sum;

  // A PC narrower than the add is padded, and a sum reaching the pad is out
  // of range.
  generate
    if (ADD_W > VPC_W) begin : g_pad
      assign rq_pd_pc_ext = {{(ADD_W - VPC_W) {1'b0}}, rq_pd_pc};
      assign rq_pd_above  = |rq_pd_sum[ADD_W-1:VPC_W];
    end else begin : g_full
      assign rq_pd_pc_ext = rq_pd_pc;
      assign rq_pd_above  = 1'b0;
    end
  endgenerate

  wire [HI_W-1:0] rq_pd_hi = rq_pd_pc_ext[ADD_W-1:LO_W];
  wire [LO_W:0] rq_pd_lo_sum = {1'b0, rq_pd_pc_ext[LO_W-1:0]} + {1'b0, rq_pd_off};
  wire rq_pd_carry = rq_pd_lo_sum[LO_W];
  wire rq_pd_up = rq_pd_carry & ~rq_pd_off_neg;
  wire rq_pd_down = ~rq_pd_carry & rq_pd_off_neg;
  wire [HI_W-1:0] rq_pd_hi_sum = rq_pd_up ? rq_pd_hi_inc : rq_pd_down ? rq_pd_hi_dec : rq_pd_hi;
  assign rq_pd_sum = {rq_pd_hi_sum, rq_pd_lo_sum[LO_W-1:0]};

  // out of range
  wire rq_pd_wrap = (rq_pd_up & (&rq_pd_hi)) | (rq_pd_down & ~(|rq_pd_hi));

  assign rq_pd_target = rq_pd_sum[VPC_W-1:0];
  assign rq_pd_target_oor = rq_pd_wrap | rq_pd_above;

endmodule
