// Simulation model of the ASAP7 fakeram_512x8 macro
// The array has no initial value, so it starts at X in a four-state run and
// random under a two-state random start. The design writes every row before
// it reads one.
module fakeram_512x8 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);

  localparam ROWS = 512;
  localparam BITS = 8;
  localparam ADDR_W = 9;

  output reg [BITS-1:0] rd_out;
  input wire [ADDR_W-1:0] addr_in;
  input wire we_in;
  input wire [BITS-1:0] wd_in;
  input wire clk;
  input wire ce_in;

  reg [BITS-1:0] array[0:ROWS-1];

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        array[addr_in] <= wd_in;
      end else begin
        rd_out <= array[addr_in];
      end
    end
  end

endmodule
