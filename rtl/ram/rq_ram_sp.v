// Single-port RAM with registered read data.
// Arrays of up to 4,096 bits are built from flops. Larger ones are tiled onto
// the ASAP7 single-port macros: fakeram_512x8 for widths up to 8 bits and
// fakeram_256x64 otherwise, with tiles side by side for width and stacked for
// depth. A stacked array enables only the addressed tile and registers a
// one-hot of it on each read, which steers the read data on the next cycle.
module rq_ram_sp (
    clk,
    rq_ram_en,
    rq_ram_we,
    rq_ram_addr,
    rq_ram_wdata,
    rq_ram_rdata
);

  parameter DEPTH = 64;
  parameter WIDTH = 16;

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_FLOPS = DEPTH * WIDTH <= FLOP_MAX_BITS;
  localparam NARROW_MACRO = WIDTH <= 8;
  localparam MAPPED = DEPTH >= 2 && WIDTH >= 1;

  // macro tiles
  localparam TILE_DEPTH = NARROW_MACRO ? 512 : 256;
  localparam TILE_WIDTH = NARROW_MACRO ? 8 : 64;
  localparam TILE_ADDR_W = $clog2(TILE_DEPTH);
  localparam TILE_ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam TILE_COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam TILE_ROW_BITS = TILE_COLUMNS * TILE_WIDTH;
  localparam ROW_SEL_W = TILE_ROWS > 1 ? ADDR_W - TILE_ADDR_W : 1;
  localparam ROW_ADDR_W = TILE_ROWS > 1 ? TILE_ADDR_W : ADDR_W;

  input wire clk;
  input wire rq_ram_en;
  input wire rq_ram_we;
  input wire [ADDR_W-1:0] rq_ram_addr;
  input wire [WIDTH-1:0] rq_ram_wdata;
  output wire [WIDTH-1:0] rq_ram_rdata;

  generate
    if (!MAPPED) begin : g_unmapped
      // No module of this name exists, so elaboration stops here.
      rq_ram_sp_size_not_mapped u_size_not_mapped ();

    end else if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] rq_ram_array[0:DEPTH-1];
      reg [WIDTH-1:0] rq_ram_rdata_q;

      always @(posedge clk) begin
        if (rq_ram_en && rq_ram_we) begin
          rq_ram_array[rq_ram_addr] <= rq_ram_wdata;
        end
      end

      always @(posedge clk) begin
        if (rq_ram_en && !rq_ram_we) begin
          rq_ram_rdata_q <= rq_ram_array[rq_ram_addr];
        end
      end

      assign rq_ram_rdata = rq_ram_rdata_q;

    end else begin : g_macros
      wire [TILE_ROWS-1:0] rq_ram_row_hot;
      reg [TILE_ADDR_W-1:0] rq_ram_tile_addr;
      reg [TILE_ROW_BITS-1:0] rq_ram_tile_wdata;
      wire [TILE_ROWS*TILE_ROW_BITS-1:0] rq_ram_tile_rdata;
      genvar tile_row;
      genvar column;

      // row select
      if (TILE_ROWS > 1) begin : g_rows
        wire [ROW_SEL_W-1:0] rq_ram_row_sel = rq_ram_addr[ADDR_W-1:TILE_ADDR_W];

        for (tile_row = 0; tile_row < TILE_ROWS; tile_row = tile_row + 1) begin : g_hot
          localparam [ROW_SEL_W-1:0] ROW_INDEX = tile_row;

          assign rq_ram_row_hot[tile_row] = rq_ram_row_sel == ROW_INDEX;
        end
      end else begin : g_one_row
        assign rq_ram_row_hot = 1'b1;
      end

      // tile address and write data
      always @(*) begin
        rq_ram_tile_addr = {TILE_ADDR_W{1'b0}};
        rq_ram_tile_addr[ROW_ADDR_W-1:0] = rq_ram_addr[ROW_ADDR_W-1:0];
        rq_ram_tile_wdata = {TILE_ROW_BITS{1'b0}};
        rq_ram_tile_wdata[WIDTH-1:0] = rq_ram_wdata;
      end

      // tiles
      for (tile_row = 0; tile_row < TILE_ROWS; tile_row = tile_row + 1) begin : g_row
        wire rq_ram_tile_en = rq_ram_en && rq_ram_row_hot[tile_row];

        for (column = 0; column < TILE_COLUMNS; column = column + 1) begin : g_column
          localparam ROW_LSB = column * TILE_WIDTH;
          localparam ARRAY_LSB = tile_row * TILE_ROW_BITS + ROW_LSB;

          if (NARROW_MACRO) begin : g_512x8
            fakeram_512x8 u_macro (
                .clk(clk),
                .ce_in(rq_ram_tile_en),
                .we_in(rq_ram_we),
                .addr_in(rq_ram_tile_addr),
                .wd_in(rq_ram_tile_wdata[ROW_LSB+:TILE_WIDTH]),
                .rd_out(rq_ram_tile_rdata[ARRAY_LSB+:TILE_WIDTH])
            );
          end else begin : g_256x64
            fakeram_256x64 u_macro (
                .clk(clk),
                .ce_in(rq_ram_tile_en),
                .we_in(rq_ram_we),
                .addr_in(rq_ram_tile_addr),
                .wd_in(rq_ram_tile_wdata[ROW_LSB+:TILE_WIDTH]),
                .rd_out(rq_ram_tile_rdata[ARRAY_LSB+:TILE_WIDTH])
            );
          end
        end
      end

      // read row, registered with the read
      if (TILE_ROWS > 1) begin : g_row_mux
        reg [TILE_ROWS-1:0] rq_ram_row_hot_q;
        reg [TILE_ROW_BITS-1:0] rq_ram_rdata_mux;
        integer row;

        always @(posedge clk) begin
          if (rq_ram_en && !rq_ram_we) begin
            rq_ram_row_hot_q <= rq_ram_row_hot;
          end
        end

        always @(*) begin
          rq_ram_rdata_mux = {TILE_ROW_BITS{1'b0}};
          for (row = 0; row < TILE_ROWS; row = row + 1) begin
            rq_ram_rdata_mux = rq_ram_rdata_mux |
                (rq_ram_tile_rdata[row*TILE_ROW_BITS+:TILE_ROW_BITS] &
                 {TILE_ROW_BITS{rq_ram_row_hot_q[row]}});
          end
        end

        assign rq_ram_rdata = rq_ram_rdata_mux[WIDTH-1:0];
      end else begin : g_row_direct
        // Padding bits of the tile are read back and dropped.
        /* verilator lint_off UNUSEDSIGNAL */
        wire rq_ram_pad_unused = ^rq_ram_tile_rdata;
        /* verilator lint_on UNUSEDSIGNAL */

        assign rq_ram_rdata = rq_ram_tile_rdata[WIDTH-1:0];
      end
    end
  endgenerate

endmodule
