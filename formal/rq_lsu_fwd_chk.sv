// Forwarding search: age mask, youngest older overlapping store, data select
module rq_lsu_fwd_chk #(
    parameter SQ_ENTRIES = 32,
    parameter PADDR_W = 40
) (
    clk,
    rst_n,
    rq_ld_a_valid,
    rq_lq_a_sb,
    rq_sq_drain_ptr,
    rq_fwd_a_age,
    rq_ld_m_valid,
    rq_ld_m_age,
    rq_ld_m_sb,
    rq_ld_m_addr,
    rq_ld_m_bytes,
    rq_sq_addr_valid,
    rq_sq_addr,
    rq_sq_bytes,
    rq_fwd_m_hit,
    rq_fwd_m_full,
    rq_fwd_m_hot,
    rq_fwd_m_ptr,
    rq_ld_w_valid,
    rq_ld_w_fwd_hot,
    rq_sq_data,
    rq_fwd_w_data
);

  `include "rq_lsu_defs.vh"

  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam XLEN = RQ_LSU_XLEN;
  localparam BYTES = RQ_LSU_DW_BYTES;
  localparam OFF_W = RQ_LSU_DW_OFF_W;

  input wire clk;
  input wire rst_n;
  input wire rq_ld_a_valid;
  input wire [SQ_PTR_W-1:0] rq_lq_a_sb;
  input wire [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  input wire [SQ_ENTRIES-1:0] rq_fwd_a_age;
  input wire rq_ld_m_valid;
  input wire [SQ_ENTRIES-1:0] rq_ld_m_age;
  input wire [SQ_PTR_W-1:0] rq_ld_m_sb;
  input wire [PADDR_W-1:0] rq_ld_m_addr;
  input wire [BYTES-1:0] rq_ld_m_bytes;
  input wire [SQ_ENTRIES-1:0] rq_sq_addr_valid;
  input wire [SQ_ENTRIES*DW_ADDR_W-1:0] rq_sq_addr;
  input wire [SQ_ENTRIES*BYTES-1:0] rq_sq_bytes;
  input wire rq_fwd_m_hit;
  input wire rq_fwd_m_full;
  input wire [SQ_ENTRIES-1:0] rq_fwd_m_hot;
  input wire [SQ_PTR_W-1:0] rq_fwd_m_ptr;
  input wire rq_ld_w_valid;
  input wire [SQ_ENTRIES-1:0] rq_ld_w_fwd_hot;
  input wire [SQ_ENTRIES*XLEN-1:0] rq_sq_data;
  input wire [XLEN-1:0] rq_fwd_w_data;

  integer entry;
  integer step;

  // A: older stores run from the drain pointer up to the boundary
  wire [SQ_PTR_W-1:0] a_span = rq_lq_a_sb - rq_sq_drain_ptr;
  wire a_reach = a_span <= SQ_ENTRIES;
  reg [SQ_IDX_W-1:0] a_offset;
  reg [SQ_ENTRIES-1:0] a_age;
  always @* begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      a_offset = SQ_IDX_W'(entry) - rq_sq_drain_ptr[SQ_IDX_W-1:0];
      a_age[entry] = {1'b0, a_offset} < a_span;
    end
  end

  // M: older stores with a known address that share a byte with the load
  wire [DW_ADDR_W-1:0] m_dw = rq_ld_m_addr[PADDR_W-1:OFF_W];
  reg [SQ_ENTRIES-1:0] m_match;
  always @* begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1)
      m_match[entry] = rq_ld_m_age[entry] && rq_sq_addr_valid[entry] &&
          rq_sq_addr[entry*DW_ADDR_W+:DW_ADDR_W] == m_dw &&
          (rq_sq_bytes[entry*BYTES+:BYTES] & rq_ld_m_bytes) != {BYTES{1'b0}};
  end

  // youngest match, walking back from the pointer just below the boundary
  reg m_found;
  reg [SQ_PTR_W-1:0] m_ptr;
  reg [SQ_PTR_W-1:0] step_ptr;
  always @* begin
    m_found = 1'b0;
    m_ptr = {SQ_PTR_W{1'b0}};
    for (step = 1; step <= SQ_ENTRIES; step = step + 1) begin
      step_ptr = rq_ld_m_sb - SQ_PTR_W'(step);
      if (!m_found && m_match[step_ptr[SQ_IDX_W-1:0]]) begin
        m_found = 1'b1;
        m_ptr = step_ptr;
      end
    end
  end

  wire [SQ_IDX_W-1:0] m_entry = m_ptr[SQ_IDX_W-1:0];
  wire m_cover = (rq_ld_m_bytes & ~rq_sq_bytes[m_entry*BYTES+:BYTES]) == {BYTES{1'b0}};
  wire [SQ_ENTRIES-1:0] m_hot = m_found ? {{(SQ_ENTRIES - 1) {1'b0}}, 1'b1} << m_entry : {SQ_ENTRIES{1'b0}};

  // W: the entry named by the registered one-hot
  wire w_onehot = rq_ld_w_fwd_hot != {SQ_ENTRIES{1'b0}} &&
      (rq_ld_w_fwd_hot & (rq_ld_w_fwd_hot - 1'b1)) == {SQ_ENTRIES{1'b0}};
  reg [XLEN-1:0] w_data;
  always @* begin
    w_data = {XLEN{1'b0}};
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1)
      if (rq_ld_w_fwd_hot[entry]) w_data = rq_sq_data[entry*XLEN+:XLEN];
  end

  boundary_reach :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_ld_a_valid || a_reach);
  age_mask :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_ld_a_valid || rq_fwd_a_age == a_age);
  fwd_hit :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_ld_m_valid || rq_fwd_m_hit == m_found);
  fwd_full :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_ld_m_valid || rq_fwd_m_full == (m_found && m_cover));
  fwd_hot :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_ld_m_valid || rq_fwd_m_hot == m_hot);
  fwd_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_ld_m_valid || !m_found || rq_fwd_m_ptr == m_ptr);
  fwd_data :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_ld_w_valid || !w_onehot || rq_fwd_w_data == w_data);

  // corners the proof must reach
  full_window :
  cover property (@(posedge clk) disable iff (!rst_n) rq_ld_a_valid && a_span == SQ_ENTRIES);
  // the youngest match lies at or above the boundary index, and an older
  // match lies behind it
  hit_across_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      rq_ld_m_valid && m_found && m_entry >= rq_ld_m_sb[SQ_IDX_W-1:0] && m_match != m_hot);
  partial_cover :
  cover property (@(posedge clk) disable iff (!rst_n) rq_ld_m_valid && m_found && !m_cover);
  data_select :
  cover property (@(posedge clk) disable iff (!rst_n) rq_ld_w_valid && w_onehot && rq_fwd_w_data != {XLEN{1'b0}});

endmodule
