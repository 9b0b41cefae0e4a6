// Single-port RAM unit testbench
module tb_ram;

  logic clk = 1'b0;
  logic [4:0] done;
  int errors[5];

  always #5 clk = ~clk;

  // flops
  tb_ram_run #(
      .DEPTH(64),
      .WIDTH(16)
  ) u_flops (
      .clk(clk),
      .done(done[0]),
      .errors(errors[0])
  );

  // two fakeram_512x8 deep
  tb_ram_run #(
      .DEPTH(1024),
      .WIDTH(8),
      .MACRO("512x8"),
      .TILE_ROWS(2),
      .TILE_COLUMNS(1)
  ) u_deep (
      .clk(clk),
      .done(done[1]),
      .errors(errors[1])
  );

  // one fakeram_256x64, upper bits unused
  tb_ram_run #(
      .DEPTH(256),
      .WIDTH(56),
      .MACRO("256x64"),
      .TILE_ROWS(1),
      .TILE_COLUMNS(1)
  ) u_wide (
      .clk(clk),
      .done(done[2]),
      .errors(errors[2])
  );

  // two by two fakeram_256x64
  tb_ram_run #(
      .DEPTH(512),
      .WIDTH(72),
      .MACRO("256x64"),
      .TILE_ROWS(2),
      .TILE_COLUMNS(2)
  ) u_tiled (
      .clk(clk),
      .done(done[3]),
      .errors(errors[3])
  );

  // four fakeram_256x64 deep, so a wrong tile select reaches more than one
  // other tile
  tb_ram_run #(
      .DEPTH(1024),
      .WIDTH(64),
      .MACRO("256x64"),
      .TILE_ROWS(4),
      .TILE_COLUMNS(1)
  ) u_four_deep (
      .clk(clk),
      .done(done[4]),
      .errors(errors[4])
  );

  initial begin
    int failures;

    wait (&done);
    failures = 0;
    foreach (errors[run]) failures += errors[run];
    if (failures == 0) $display("TEST tb_ram PASS");
    else $error("TEST tb_ram FAIL");
    $finish;
  end

endmodule
