// Memory contents shared by the cache model and the reference model
package rq_lsu_mem_pkg;

  localparam int PADDR_W = 40;
  localparam int DW_ADDR_W = PADDR_W - 3;
  localparam int LINE_W = PADDR_W - 6;

  // Value of a doubleword before any store or remote write reaches it
  function automatic logic [63:0] mem_init(input logic [DW_ADDR_W-1:0] dw_addr);
    logic [63:0] value;
    value = {27'h0, dw_addr} * 64'h9e37_79b9_7f4a_7c15;
    return value ^ (value >> 29);
  endfunction

  function automatic logic [LINE_W-1:0] line_of(input logic [DW_ADDR_W-1:0] dw_addr);
    return dw_addr[DW_ADDR_W-1:3];
  endfunction

endpackage
