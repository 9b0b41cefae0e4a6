// Store pipe rules, against a shadow of the pipe built from the unit's ports
module rq_lsu_st_chk #(
    parameter SQ_ENTRIES = 32,
    parameter PADDR_W = 40,
    parameter ROB_ID_W = 7
) (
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
    rq_sq_a_rob_id,
    rq_sq_a_wrap,
    rq_st_a_wr_valid,
    rq_st_a_wr_addr,
    rq_st_a_wr_bytes,
    rq_st_a_wr_data,
    rq_st_m_live,
    rq_st_m_valid,
    rq_st_m_addr,
    rq_st_m_bytes,
    rq_st_m_ptr,
    rq_lsu_st_cmp_valid,
    rq_lsu_st_cmp_rob_id,
    rq_lsu_st_cmp_cause,
    rq_lsu_st_cmp_addr
);

  `include "rq_lsu_defs.vh"

  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam XLEN = RQ_LSU_XLEN;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam BYTES = RQ_LSU_DW_BYTES;

  input logic clk;
  input logic rst_n;
  input logic rq_lsu_br_valid;
  input logic rq_lsu_br_mispredict;
  input logic [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input logic rq_lsu_flush;
  input logic rq_lsu_st_valid;
  input logic rq_lsu_st_kill;
  input logic [SQ_IDX_W-1:0] rq_lsu_st_sq_idx;
  input logic [XLEN-1:0] rq_lsu_st_base;
  input logic [RQ_LSU_IMM_W-1:0] rq_lsu_st_imm;
  input logic [XLEN-1:0] rq_lsu_st_data;
  input logic [RQ_LSU_SIZE_W-1:0] rq_lsu_st_size;
  input logic [MASK_W-1:0] rq_lsu_st_mask;
  input logic [ROB_ID_W-1:0] rq_sq_a_rob_id;
  input logic rq_sq_a_wrap;
  input logic rq_st_a_wr_valid;
  input logic [DW_ADDR_W-1:0] rq_st_a_wr_addr;
  input logic [BYTES-1:0] rq_st_a_wr_bytes;
  input logic [XLEN-1:0] rq_st_a_wr_data;
  input logic rq_st_m_live;
  input logic rq_st_m_valid;
  input logic [DW_ADDR_W-1:0] rq_st_m_addr;
  input logic [BYTES-1:0] rq_st_m_bytes;
  input logic [SQ_PTR_W-1:0] rq_st_m_ptr;
  input logic rq_lsu_st_cmp_valid;
  input logic [ROB_ID_W-1:0] rq_lsu_st_cmp_rob_id;
  input logic [RQ_LSU_CAUSE_W-1:0] rq_lsu_st_cmp_cause;
  input logic [XLEN-1:0] rq_lsu_st_cmp_addr;

  // branch events, this cycle and the one before
  logic prev_br_valid;
  logic prev_mispredict;
  logic [RQ_LSU_CKPT_W-1:0] prev_tag;
  logic prev_flush;
  logic [MASK_W-1:0] clear_now;
  logic [MASK_W-1:0] kill_now;
  logic [MASK_W-1:0] clear_prev;
  logic [MASK_W-1:0] kill_prev;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_br_valid <= 1'b0;
      prev_mispredict <= 1'b0;
      prev_tag <= '0;
      prev_flush <= 1'b0;
    end else begin
      prev_br_valid <= rq_lsu_br_valid;
      prev_mispredict <= rq_lsu_br_mispredict;
      prev_tag <= rq_lsu_br_tag;
      prev_flush <= rq_lsu_flush;
    end
  end

  always_comb begin
    clear_now  = '0;
    kill_now   = '0;
    clear_prev = '0;
    kill_prev  = '0;
    if (rq_lsu_br_valid) clear_now[rq_lsu_br_tag] = 1'b1;
    if (rq_lsu_br_valid && rq_lsu_br_mispredict) kill_now[rq_lsu_br_tag] = 1'b1;
    if (prev_br_valid) clear_prev[prev_tag] = 1'b1;
    if (prev_br_valid && prev_mispredict) kill_prev[prev_tag] = 1'b1;
  end

  // expected A
  logic a_taken;
  logic [MASK_W-1:0] a_mask;
  logic [XLEN-1:0] a_ea;
  logic a_aligned;
  logic [RQ_LSU_CAUSE_W-1:0] a_cause;
  logic [BYTES-1:0] a_bytes;
  logic [XLEN-1:0] a_data;

  always_comb begin
    logic [XLEN-1:0] lane_mask;
    a_taken = rq_lsu_st_valid && !rq_lsu_st_kill && !rq_lsu_flush && !prev_flush &&
        (rq_lsu_st_mask & kill_prev) == '0 && (rq_lsu_st_mask & ~clear_prev & kill_now) == '0;
    a_mask = rq_lsu_st_mask & ~clear_prev & ~clear_now;
    a_ea = rq_lsu_st_base + XLEN'(signed'(rq_lsu_st_imm));
    a_aligned = (a_ea & ((XLEN'(1) << rq_lsu_st_size) - 1)) == '0;
    if (!a_aligned) a_cause = RQ_LSU_CAUSE_ST_MISALIGN;
    else if (a_ea >> PADDR_W != '0) a_cause = RQ_LSU_CAUSE_ST_FAULT;
    else a_cause = RQ_LSU_CAUSE_NONE;
    a_bytes = BYTES'(((1 << (1 << rq_lsu_st_size)) - 1) << a_ea[RQ_LSU_DW_OFF_W-1:0]);
    for (int b = 0; b < BYTES; b++) lane_mask[b*8+:8] = {8{a_bytes[b]}};
    a_data = (rq_lsu_st_data << (8 * a_ea[RQ_LSU_DW_OFF_W-1:0])) & lane_mask;
  end

  // expected M and completion
  logic m_taken;
  logic [MASK_W-1:0] m_mask;
  logic [XLEN-1:0] m_ea;
  logic [RQ_LSU_CAUSE_W-1:0] m_cause;
  logic [BYTES-1:0] m_bytes;
  logic [SQ_PTR_W-1:0] m_ptr;
  logic [ROB_ID_W-1:0] m_rob_id;
  logic m_killed;
  logic m_written;
  logic c_taken;
  logic c_written;
  logic [XLEN-1:0] c_ea;
  logic [RQ_LSU_CAUSE_W-1:0] c_cause;
  logic [ROB_ID_W-1:0] c_rob_id;

  assign m_killed = rq_lsu_flush || (m_mask & kill_now) != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_taken   <= 1'b0;
      m_written <= 1'b0;
      c_taken   <= 1'b0;
      c_written <= 1'b0;
    end else begin
      m_taken   <= a_taken;
      m_written <= rq_st_a_wr_valid;
      c_taken   <= m_taken && !m_killed;
      c_written <= m_written;
    end
  end

  always_ff @(posedge clk) begin
    m_mask <= a_mask;
    m_ea <= a_ea;
    m_cause <= a_cause;
    m_bytes <= a_bytes;
    m_ptr <= {rq_sq_a_wrap, rq_lsu_st_sq_idx};
    m_rob_id <= rq_sq_a_rob_id;
    c_ea <= m_ea;
    c_cause <= m_cause;
    c_rob_id <= m_rob_id;
  end

  // store-queue write
  a_write_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_st_a_wr_valid == (a_taken && a_cause == RQ_LSU_CAUSE_NONE))
  else $error("store-queue write does not match a live store without exception");

  a_write_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_st_a_wr_valid |-> rq_st_a_wr_addr == a_ea[PADDR_W-1:RQ_LSU_DW_OFF_W] &&
      rq_st_a_wr_bytes == a_bytes && rq_st_a_wr_data == a_data)
  else $error("store-queue write has the wrong address, bytes or data");

  // M
  a_m_holds_taken :
  assert property (@(posedge clk) disable iff (!rst_n) rq_st_m_live == m_taken)
  else $error("M register disagrees with the store taken in A");

  a_m_search :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_st_m_valid == (m_taken && !m_killed && m_cause == RQ_LSU_CAUSE_NONE))
  else $error("search request in M does not match a live store without exception");

  a_m_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_st_m_valid |-> rq_st_m_addr == m_ea[PADDR_W-1:RQ_LSU_DW_OFF_W] &&
      rq_st_m_bytes == m_bytes && rq_st_m_ptr == m_ptr)
  else $error("search request has the wrong address, bytes or pointer");

  // completion, exactly one cycle after M
  a_cmp_after_m :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lsu_st_cmp_valid == c_taken)
  else $error("store completion is not exactly one cycle after a live M");

  a_cmp_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_lsu_st_cmp_valid |-> rq_lsu_st_cmp_rob_id == c_rob_id &&
      rq_lsu_st_cmp_cause == c_cause && rq_lsu_st_cmp_addr == c_ea)
  else $error("store completion has the wrong id, cause or address");

  a_fault_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_lsu_st_cmp_valid && rq_lsu_st_cmp_cause != RQ_LSU_CAUSE_NONE |-> !c_written)
  else $error("store completed with an exception but was written");

endmodule

bind rq_lsu rq_lsu_st_chk #(
    .SQ_ENTRIES(SQ_ENTRIES),
    .PADDR_W(PADDR_W),
    .ROB_ID_W(ROB_ID_W)
) u_st_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_lsu_br_valid(rq_lsu_br_valid),
    .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
    .rq_lsu_br_tag(rq_lsu_br_tag),
    .rq_lsu_flush(rq_lsu_flush),
    .rq_lsu_st_valid(rq_lsu_st_valid),
    .rq_lsu_st_kill(rq_lsu_st_kill),
    .rq_lsu_st_sq_idx(rq_lsu_st_sq_idx),
    .rq_lsu_st_base(rq_lsu_st_base),
    .rq_lsu_st_imm(rq_lsu_st_imm),
    .rq_lsu_st_data(rq_lsu_st_data),
    .rq_lsu_st_size(rq_lsu_st_size),
    .rq_lsu_st_mask(rq_lsu_st_mask),
    .rq_sq_a_rob_id(rq_sq_a_rob_id),
    .rq_sq_a_wrap(rq_sq_a_wrap),
    .rq_st_a_wr_valid(rq_st_a_wr_valid),
    .rq_st_a_wr_addr(rq_st_a_wr_addr),
    .rq_st_a_wr_bytes(rq_st_a_wr_bytes),
    .rq_st_a_wr_data(rq_st_a_wr_data),
    .rq_st_m_live(u_st.rq_st_m_live_q),
    .rq_st_m_valid(rq_st_m_valid),
    .rq_st_m_addr(rq_st_m_addr),
    .rq_st_m_bytes(rq_st_m_bytes),
    .rq_st_m_ptr(rq_st_m_ptr),
    .rq_lsu_st_cmp_valid(rq_lsu_st_cmp_valid),
    .rq_lsu_st_cmp_rob_id(rq_lsu_st_cmp_rob_id),
    .rq_lsu_st_cmp_cause(rq_lsu_st_cmp_cause),
    .rq_lsu_st_cmp_addr(rq_lsu_st_cmp_addr)
);
