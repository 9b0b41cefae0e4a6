// One rq_ram_sp against a plain array model, with random reads and writes
module tb_ram_run #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 16,
    parameter int OPERATIONS = 4000,
    // expected build: flops, or the macro and its tiles deep and wide
    parameter string MACRO = "flops",
    parameter int TILE_ROWS = 0,
    parameter int TILE_COLUMNS = 0
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam int ADDR_W = $clog2(DEPTH);

  typedef logic [WIDTH-1:0] word_t;
  typedef logic [ADDR_W-1:0] addr_t;

  logic rq_ram_en = 1'b0;
  logic rq_ram_we = 1'b0;
  addr_t rq_ram_addr = '0;
  word_t rq_ram_wdata = '0;
  wire word_t rq_ram_rdata;

  rq_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk(clk),
      .rq_ram_en(rq_ram_en),
      .rq_ram_we(rq_ram_we),
      .rq_ram_addr(rq_ram_addr),
      .rq_ram_wdata(rq_ram_wdata),
      .rq_ram_rdata(rq_ram_rdata)
  );

  // model
  word_t model[DEPTH];
  word_t expected;
  bit expected_valid = 1'b0;
  int reads = 0;
  int writes = 0;
  int held = 0;

  always @(posedge clk) begin
    if (rq_ram_en && rq_ram_we) begin
      model[rq_ram_addr] <= rq_ram_wdata;
      writes <= writes + 1;
    end else if (rq_ram_en) begin
      expected <= model[rq_ram_addr];
      expected_valid <= 1'b1;
      reads <= reads + 1;
    end else if (expected_valid) begin
      held <= held + 1;
    end
  end

  function automatic word_t random_word();
    word_t word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // Addresses near a tile edge and the last write come up more often.
  function automatic addr_t random_addr(addr_t last_write);
    case ($urandom_range(
        7
    ))
      0: return last_write;
      1: return addr_t'(DEPTH / 2 - 1 + $urandom_range(1));
      2: return addr_t'(DEPTH - 1 - $urandom_range(1));
      default: return addr_t'($urandom_range(DEPTH - 1));
    endcase
  endfunction

  task automatic check();
    if (expected_valid && rq_ram_rdata !== expected) begin
      errors++;
      $error("%0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rq_ram_rdata, expected);
    end
  endtask

  // The mapping is checked too, so a size cannot pass on the wrong build.
  function automatic int check_mapping();
    if (MACRO == "flops" ? !dut.USE_FLOPS : (dut.USE_FLOPS || dut.TILE_ROWS != TILE_ROWS ||
        dut.TILE_COLUMNS != TILE_COLUMNS || dut.NARROW_MACRO != (MACRO == "512x8")))
    begin
      $error("%0dx%0d: not built as %s with %0d by %0d tiles", DEPTH, WIDTH, MACRO, TILE_ROWS,
             TILE_COLUMNS);
      return 1;
    end
    return 0;
  endfunction

  initial begin
    addr_t last_write;

    last_write = '0;
    done = 1'b0;
    errors = check_mapping();

    // every row written first, as the users do at reset
    for (int row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      rq_ram_en = 1'b1;
      rq_ram_we = 1'b1;
      rq_ram_addr = addr_t'(row);
      rq_ram_wdata = random_word();
    end

    // random operations, idle cycles driving junk on the other inputs
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge clk);
      check();
      rq_ram_en = $urandom_range(4) != 0;
      rq_ram_we = $urandom_range(1);
      rq_ram_addr = random_addr(last_write);
      rq_ram_wdata = random_word();
      if (rq_ram_en && rq_ram_we) last_write = rq_ram_addr;
    end

    @(negedge clk);
    check();
    rq_ram_en = 1'b0;
    @(negedge clk);
    check();
    $display("%0dx%0d: %0d reads, %0d writes, %0d idle cycles, %0d errors", DEPTH, WIDTH, reads,
             writes, held, errors);
    if (reads == 0 || writes == 0 || held == 0) begin
      errors++;
      $error("%0dx%0d: an operation kind never ran", DEPTH, WIDTH);
    end
    done = 1'b1;
  end

endmodule
