// Store-to-load forwarding search, combinational only.
// In A we turn the load's store boundary and the drain pointer into a mask of
// its older store entries. In M every entry in that mask compares its
// doubleword and bytes with the load, and a prefix priority picks the youngest
// match below the boundary, or failing that the youngest one above it, which
// is older because it sits before the wrap. In W the one-hot that M found
// selects that entry's data.
module rq_lsu_fwd (
    rq_lq_a_sb,
    rq_sq_drain_ptr,
    rq_fwd_a_age,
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
    rq_ld_w_fwd_hot,
    rq_sq_data,
    rq_fwd_w_data
);

  `include "rq_lsu_defs.vh"

  parameter SQ_ENTRIES = 32;
  parameter PADDR_W = 40;

  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam XLEN = RQ_LSU_XLEN;
  localparam BYTES = RQ_LSU_DW_BYTES;
  localparam OFF_W = RQ_LSU_DW_OFF_W;

  // A: age mask
  input wire [SQ_PTR_W-1:0] rq_lq_a_sb;
  input wire [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  output wire [SQ_ENTRIES-1:0] rq_fwd_a_age;

  // M: search
  input wire [SQ_ENTRIES-1:0] rq_ld_m_age;
  input wire [SQ_PTR_W-1:0] rq_ld_m_sb;
  // The byte offset is already in the byte mask.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [PADDR_W-1:0] rq_ld_m_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [BYTES-1:0] rq_ld_m_bytes;
  input wire [SQ_ENTRIES-1:0] rq_sq_addr_valid;
  input wire [SQ_ENTRIES*DW_ADDR_W-1:0] rq_sq_addr;
  input wire [SQ_ENTRIES*BYTES-1:0] rq_sq_bytes;
  output wire rq_fwd_m_hit;
  output wire rq_fwd_m_full;
  output wire [SQ_ENTRIES-1:0] rq_fwd_m_hot;
  output wire [SQ_PTR_W-1:0] rq_fwd_m_ptr;

  // W: data select
  input wire [SQ_ENTRIES-1:0] rq_ld_w_fwd_hot;
  input wire [SQ_ENTRIES*XLEN-1:0] rq_sq_data;
  output reg [XLEN-1:0] rq_fwd_w_data;

  integer entry;

  // entries below an index
  function [SQ_ENTRIES-1:0] below;
    input [SQ_IDX_W-1:0] index;
    integer position;
    begin
      for (position = 0; position < SQ_ENTRIES; position = position + 1) begin
        below[position] = position < index;
      end
    end
  endfunction

  // highest set bit, one-hot
  // A suffix OR in log2(SQ_ENTRIES) levels keeps the pick off a serial chain.
  function [SQ_ENTRIES-1:0] highest;
    input [SQ_ENTRIES-1:0] bits;
    reg [SQ_ENTRIES-1:0] upper;
    integer step;
    integer position;
    begin
      upper = bits;
      for (step = 1; step < SQ_ENTRIES; step = step * 2) begin
        for (position = 0; position + step < SQ_ENTRIES; position = position + 1) begin
          upper[position] = upper[position] | upper[position+step];
        end
      end
      highest = bits & ~(upper >> 1);
    end
  endfunction

  // A: entries from the drain pointer up to the store boundary
  wire [SQ_ENTRIES-1:0] rq_fwd_a_from_drain = ~below(rq_sq_drain_ptr[SQ_IDX_W-1:0]);
  wire [SQ_ENTRIES-1:0] rq_fwd_a_to_sb = below(rq_lq_a_sb[SQ_IDX_W-1:0]);
  wire rq_fwd_a_same_wrap = rq_sq_drain_ptr[SQ_IDX_W] == rq_lq_a_sb[SQ_IDX_W];

  assign rq_fwd_a_age = rq_fwd_a_same_wrap ? rq_fwd_a_from_drain & rq_fwd_a_to_sb
                                           : rq_fwd_a_from_drain | rq_fwd_a_to_sb;

  // M: compare every entry
  wire [ DW_ADDR_W-1:0] rq_fwd_m_dw = rq_ld_m_addr[PADDR_W-1:OFF_W];

  reg  [SQ_ENTRIES-1:0] rq_fwd_m_match;
  reg  [SQ_ENTRIES-1:0] rq_fwd_m_covers;

  always @(*) begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      rq_fwd_m_match[entry] = rq_ld_m_age[entry] & rq_sq_addr_valid[entry] &
          (rq_sq_addr[entry*DW_ADDR_W+:DW_ADDR_W] == rq_fwd_m_dw) &
          (|(rq_sq_bytes[entry*BYTES+:BYTES] & rq_ld_m_bytes));
      rq_fwd_m_covers[entry] = ~|(rq_ld_m_bytes & ~rq_sq_bytes[entry*BYTES+:BYTES]);
    end
  end

  // M: youngest match
  // Matches below the boundary's index are younger than every match at or
  // above it, so the lower group wins when it has any. The same test gives
  // the wrap bit of the pointer.
  wire [SQ_ENTRIES-1:0] rq_fwd_m_to_sb = below(rq_ld_m_sb[SQ_IDX_W-1:0]);
  wire [SQ_ENTRIES-1:0] rq_fwd_m_low = rq_fwd_m_match & rq_fwd_m_to_sb;
  wire rq_fwd_m_in_low = |rq_fwd_m_low;

  assign rq_fwd_m_hit  = |rq_fwd_m_match;
  assign rq_fwd_m_hot  = rq_fwd_m_in_low ? highest(rq_fwd_m_low) : highest(rq_fwd_m_match);
  assign rq_fwd_m_full = |(rq_fwd_m_hot & rq_fwd_m_covers);

  // M: pointer of the youngest match
  reg [SQ_IDX_W-1:0] rq_fwd_m_idx;

  always @(*) begin
    rq_fwd_m_idx = {SQ_IDX_W{1'b0}};
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      rq_fwd_m_idx = rq_fwd_m_idx | (entry[SQ_IDX_W-1:0] & {SQ_IDX_W{rq_fwd_m_hot[entry]}});
    end
  end

  assign rq_fwd_m_ptr = {rq_ld_m_sb[SQ_IDX_W] ^ ~rq_fwd_m_in_low, rq_fwd_m_idx};

  // W: data of the entry found in M
  always @(*) begin
    rq_fwd_w_data = {XLEN{1'b0}};
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      rq_fwd_w_data = rq_fwd_w_data |
          (rq_sq_data[entry*XLEN+:XLEN] & {XLEN{rq_ld_w_fwd_hot[entry]}});
    end
  end

endmodule
