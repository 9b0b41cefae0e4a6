// Store pipe: address, checks and store-queue write in A, ordering search in M.
// A store adds its base and immediate in A and, unless it faults or is killed,
// writes its doubleword address, byte mask and lane data into its store-queue
// entry at the end of A. In M it gives the load queue its address, pointer and
// load boundary for the ordering search, and its completion leaves the cycle
// after M. The resolve, mispredict and flush of the previous cycle are kept so
// that they also reach the store in A, whose mask was read before they came.
module rq_lsu_st (
    clk,
    rst_n,
    rq_lsu_br_valid,
    rq_lsu_br_mispredict,
    rq_lsu_br_tag,
    rq_lsu_flush,
    rq_lsu_st_valid,
    rq_lsu_st_kill,
    rq_lsu_st_sq_idx,
    rq_lsu_st_base,
    rq_lsu_st_imm,
    rq_lsu_st_data,
    rq_lsu_st_size,
    rq_lsu_st_mask,
    rq_st_a_idx,
    rq_sq_a_rob_id,
    rq_sq_a_lb,
    rq_sq_a_wrap,
    rq_st_a_wr_valid,
    rq_st_a_wr_addr,
    rq_st_a_wr_bytes,
    rq_st_a_wr_data,
    rq_st_m_valid,
    rq_st_m_addr,
    rq_st_m_bytes,
    rq_st_m_ptr,
    rq_st_m_lb,
    rq_lsu_st_cmp_valid,
    rq_lsu_st_cmp_rob_id,
    rq_lsu_st_cmp_cause,
    rq_lsu_st_cmp_addr
);

  `include "rq_lsu_defs.vh"

  parameter LQ_ENTRIES = 32;
  parameter SQ_ENTRIES = 32;
  parameter PADDR_W = 40;
  parameter ROB_ID_W = 7;

  localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam XLEN = RQ_LSU_XLEN;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam BYTES = RQ_LSU_DW_BYTES;
  localparam OFF_W = RQ_LSU_DW_OFF_W;
  localparam BYTE_W = XLEN / BYTES;

  localparam [BYTES-1:0] BYTES_B = 8'h01;
  localparam [BYTES-1:0] BYTES_H = 8'h03;
  localparam [BYTES-1:0] BYTES_W = 8'h0f;
  localparam [BYTES-1:0] BYTES_D = 8'hff;
  localparam [MASK_W-1:0] MASK_ONE = 1;

  input wire clk;
  input wire rst_n;

  // branch and flush
  input wire rq_lsu_br_valid;
  input wire rq_lsu_br_mispredict;
  input wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input wire rq_lsu_flush;

  // store input
  input wire rq_lsu_st_valid;
  input wire rq_lsu_st_kill;
  input wire [SQ_IDX_W-1:0] rq_lsu_st_sq_idx;
  input wire [XLEN-1:0] rq_lsu_st_base;
  input wire [RQ_LSU_IMM_W-1:0] rq_lsu_st_imm;
  input wire [XLEN-1:0] rq_lsu_st_data;
  input wire [RQ_LSU_SIZE_W-1:0] rq_lsu_st_size;
  input wire [MASK_W-1:0] rq_lsu_st_mask;

  // store-queue entry read and write in A
  output wire [SQ_IDX_W-1:0] rq_st_a_idx;
  input wire [ROB_ID_W-1:0] rq_sq_a_rob_id;
  input wire [LQ_PTR_W-1:0] rq_sq_a_lb;
  input wire rq_sq_a_wrap;
  output wire rq_st_a_wr_valid;
  output wire [DW_ADDR_W-1:0] rq_st_a_wr_addr;
  output wire [BYTES-1:0] rq_st_a_wr_bytes;
  output wire [XLEN-1:0] rq_st_a_wr_data;

  // ordering search in M
  output wire rq_st_m_valid;
  output wire [DW_ADDR_W-1:0] rq_st_m_addr;
  output wire [BYTES-1:0] rq_st_m_bytes;
  output wire [SQ_PTR_W-1:0] rq_st_m_ptr;
  output wire [LQ_PTR_W-1:0] rq_st_m_lb;

  // completion
  output wire rq_lsu_st_cmp_valid;
  output wire [ROB_ID_W-1:0] rq_lsu_st_cmp_rob_id;
  output wire [RQ_LSU_CAUSE_W-1:0] rq_lsu_st_cmp_cause;
  output wire [XLEN-1:0] rq_lsu_st_cmp_addr;

  // previous-cycle branch and flush
  reg rq_st_br_valid_q;
  reg rq_st_br_mispredict_q;
  reg [RQ_LSU_CKPT_W-1:0] rq_st_br_tag_q;
  reg rq_st_flush_q;

  // M stage
  reg rq_st_m_live_q;
  reg [MASK_W-1:0] rq_st_m_mask_q;
  reg [RQ_LSU_CAUSE_W-1:0] rq_st_m_cause_q;
  reg [XLEN-1:0] rq_st_m_ea_q;
  reg [BYTES-1:0] rq_st_m_bytes_q;
  reg [SQ_PTR_W-1:0] rq_st_m_ptr_q;
  reg [LQ_PTR_W-1:0] rq_st_m_lb_q;
  reg [ROB_ID_W-1:0] rq_st_m_rob_id_q;

  // completion
  reg rq_st_cmp_valid_q;
  reg [ROB_ID_W-1:0] rq_st_cmp_rob_id_q;
  reg [RQ_LSU_CAUSE_W-1:0] rq_st_cmp_cause_q;
  reg [XLEN-1:0] rq_st_cmp_ea_q;

  // clear and kill vectors
  wire [MASK_W-1:0] rq_st_tag_hot = MASK_ONE << rq_lsu_br_tag;
  wire [MASK_W-1:0] rq_st_clear_vec = {MASK_W{rq_lsu_br_valid}} & rq_st_tag_hot;
  wire [MASK_W-1:0] rq_st_kill_vec = {MASK_W{rq_lsu_br_valid & rq_lsu_br_mispredict}} &
      rq_st_tag_hot;

  wire [MASK_W-1:0] rq_st_prev_tag_hot = MASK_ONE << rq_st_br_tag_q;
  wire [MASK_W-1:0] rq_st_prev_clear_vec = {MASK_W{rq_st_br_valid_q}} & rq_st_prev_tag_hot;
  wire [MASK_W-1:0] rq_st_prev_kill_vec = {MASK_W{rq_st_br_valid_q & rq_st_br_mispredict_q}} &
      rq_st_prev_tag_hot;

  // A: kill and mask
  // The previous cycle's resolve is applied first, because its tag may be
  // reused by a branch that resolves in this cycle.
  wire [MASK_W-1:0] rq_st_a_mask_prev = rq_lsu_st_mask & ~rq_st_prev_clear_vec;
  wire [MASK_W-1:0] rq_st_a_mask = rq_st_a_mask_prev & ~rq_st_clear_vec;
  wire rq_st_a_killed = rq_st_flush_q | rq_lsu_flush | (|(rq_lsu_st_mask & rq_st_prev_kill_vec)) |
      (|(rq_st_a_mask_prev & rq_st_kill_vec));
  wire rq_st_a_live = rq_lsu_st_valid & ~rq_lsu_st_kill & ~rq_st_a_killed;

  // A: effective address and checks
  wire [XLEN-1:0] rq_st_a_ea;
  wire rq_st_a_misalign;
  wire rq_st_a_fault;

  rq_lsu_agu #(
      .PADDR_W(PADDR_W)
  ) u_agu (
      .rq_agu_base(rq_lsu_st_base),
      .rq_agu_imm(rq_lsu_st_imm),
      .rq_agu_size(rq_lsu_st_size),
      .rq_agu_sum(rq_st_a_ea),
      .rq_agu_misalign(rq_st_a_misalign),
      .rq_agu_fault(rq_st_a_fault)
  );

  wire [OFF_W-1:0] rq_st_a_off = rq_st_a_ea[OFF_W-1:0];

  // A: size decode
  // Data is replicated across the doubleword by size alone and the byte mask
  // then clears the lanes it does not cover, so no shifter waits for the add.
  reg  [BYTES-1:0] rq_st_a_size_bytes;
  reg  [ XLEN-1:0] rq_st_a_repl;

  always @(*) begin
    case (rq_lsu_st_size)
      RQ_LSU_SIZE_B: begin
        rq_st_a_size_bytes = BYTES_B;
        rq_st_a_repl = {BYTES{rq_lsu_st_data[BYTE_W-1:0]}};
      end
      RQ_LSU_SIZE_H: begin
        rq_st_a_size_bytes = BYTES_H;
        rq_st_a_repl = {(BYTES / 2) {rq_lsu_st_data[2*BYTE_W-1:0]}};
      end
      RQ_LSU_SIZE_W4: begin
        rq_st_a_size_bytes = BYTES_W;
        rq_st_a_repl = {(BYTES / 4) {rq_lsu_st_data[4*BYTE_W-1:0]}};
      end
      default: begin
        rq_st_a_size_bytes = BYTES_D;
        rq_st_a_repl = rq_lsu_st_data;
      end
    endcase
  end

  // A: exception
  wire [RQ_LSU_CAUSE_W-1:0] rq_st_a_cause = rq_st_a_misalign ? RQ_LSU_CAUSE_ST_MISALIGN :
      rq_st_a_fault ? RQ_LSU_CAUSE_ST_FAULT : RQ_LSU_CAUSE_NONE;

  // A: byte lanes
  wire [BYTES-1:0] rq_st_a_bytes = rq_st_a_size_bytes << rq_st_a_off;
  wire [XLEN-1:0] rq_st_a_lane_mask;

  genvar lane;
  generate
    for (lane = 0; lane < BYTES; lane = lane + 1) begin : g_lane
      assign rq_st_a_lane_mask[lane*BYTE_W+:BYTE_W] = {BYTE_W{rq_st_a_bytes[lane]}};
    end
  endgenerate

  // A: store-queue read and write
  assign rq_st_a_idx = rq_lsu_st_sq_idx;
  assign rq_st_a_wr_valid = rq_st_a_live & ~rq_st_a_misalign & ~rq_st_a_fault;
  assign rq_st_a_wr_addr = rq_st_a_ea[PADDR_W-1:OFF_W];
  assign rq_st_a_wr_bytes = rq_st_a_bytes;
  assign rq_st_a_wr_data = rq_st_a_repl & rq_st_a_lane_mask;

  // M: kill and search request
  wire rq_st_m_killed = rq_lsu_flush | (|(rq_st_m_mask_q & rq_st_kill_vec));

  assign rq_st_m_valid = rq_st_m_live_q & ~rq_st_m_killed & (rq_st_m_cause_q == RQ_LSU_CAUSE_NONE);
  assign rq_st_m_addr = rq_st_m_ea_q[PADDR_W-1:OFF_W];
  assign rq_st_m_bytes = rq_st_m_bytes_q;
  assign rq_st_m_ptr = rq_st_m_ptr_q;
  assign rq_st_m_lb = rq_st_m_lb_q;

  // registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_st_br_valid_q      <= 1'b0;
      rq_st_br_mispredict_q <= 1'b0;
      rq_st_br_tag_q        <= {RQ_LSU_CKPT_W{1'b0}};
      rq_st_flush_q         <= 1'b0;
      rq_st_m_live_q        <= 1'b0;
      rq_st_m_mask_q        <= {MASK_W{1'b0}};
      rq_st_m_cause_q       <= RQ_LSU_CAUSE_NONE;
      rq_st_m_ea_q          <= {XLEN{1'b0}};
      rq_st_m_bytes_q       <= {BYTES{1'b0}};
      rq_st_m_ptr_q         <= {SQ_PTR_W{1'b0}};
      rq_st_m_lb_q          <= {LQ_PTR_W{1'b0}};
      rq_st_m_rob_id_q      <= {ROB_ID_W{1'b0}};
      rq_st_cmp_valid_q     <= 1'b0;
      rq_st_cmp_rob_id_q    <= {ROB_ID_W{1'b0}};
      rq_st_cmp_cause_q     <= RQ_LSU_CAUSE_NONE;
      rq_st_cmp_ea_q        <= {XLEN{1'b0}};
    end else begin
      rq_st_br_valid_q      <= rq_lsu_br_valid;
      rq_st_br_mispredict_q <= rq_lsu_br_mispredict;
      rq_st_br_tag_q        <= rq_lsu_br_tag;
      rq_st_flush_q         <= rq_lsu_flush;

      rq_st_m_live_q        <= rq_st_a_live;
      if (rq_st_a_live) begin
        rq_st_m_mask_q   <= rq_st_a_mask;
        rq_st_m_cause_q  <= rq_st_a_cause;
        rq_st_m_ea_q     <= rq_st_a_ea;
        rq_st_m_bytes_q  <= rq_st_a_bytes;
        rq_st_m_ptr_q    <= {rq_sq_a_wrap, rq_lsu_st_sq_idx};
        rq_st_m_lb_q     <= rq_sq_a_lb;
        rq_st_m_rob_id_q <= rq_sq_a_rob_id;
      end

      rq_st_cmp_valid_q <= rq_st_m_live_q & ~rq_st_m_killed;
      if (rq_st_m_live_q) begin
        rq_st_cmp_rob_id_q <= rq_st_m_rob_id_q;
        rq_st_cmp_cause_q  <= rq_st_m_cause_q;
        rq_st_cmp_ea_q     <= rq_st_m_ea_q;
      end
    end
  end

  assign rq_lsu_st_cmp_valid  = rq_st_cmp_valid_q;
  assign rq_lsu_st_cmp_rob_id = rq_st_cmp_rob_id_q;
  assign rq_lsu_st_cmp_cause  = rq_st_cmp_cause_q;
  assign rq_lsu_st_cmp_addr   = rq_st_cmp_ea_q;

endmodule
