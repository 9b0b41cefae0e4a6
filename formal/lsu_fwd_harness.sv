// Forwarding search with free inputs under the load pipe's contract
module lsu_fwd_harness #(
    parameter SQ_ENTRIES = 4,
    parameter PADDR_W = 5
) (
    input wire clk,
    input wire [$clog2(SQ_ENTRIES):0] rq_lq_a_sb,
    input wire [$clog2(SQ_ENTRIES):0] rq_sq_drain_ptr,
    input wire [PADDR_W-1:0] rq_ld_m_addr,
    input wire [7:0] rq_ld_m_bytes,
    input wire [SQ_ENTRIES-1:0] rq_sq_addr_valid,
    input wire [SQ_ENTRIES*(PADDR_W-3)-1:0] rq_sq_addr,
    input wire [SQ_ENTRIES*8-1:0] rq_sq_bytes,
    input wire [SQ_ENTRIES*64-1:0] rq_sq_data
);

  localparam SQ_PTR_W = $clog2(SQ_ENTRIES) + 1;

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire [SQ_ENTRIES-1:0] rq_fwd_a_age;
  wire rq_fwd_m_hit;
  wire rq_fwd_m_full;
  wire [SQ_ENTRIES-1:0] rq_fwd_m_hot;
  wire [SQ_PTR_W-1:0] rq_fwd_m_ptr;
  wire [63:0] rq_fwd_w_data;

  // load pipe registers A to M and M to W
  reg [SQ_ENTRIES-1:0] rq_ld_m_age;
  reg [SQ_PTR_W-1:0] rq_ld_m_sb;
  reg [SQ_ENTRIES-1:0] rq_ld_w_fwd_hot;
  always @(posedge clk) begin
    rq_ld_m_age <= rq_fwd_a_age;
    rq_ld_m_sb <= rq_lq_a_sb;
    rq_ld_w_fwd_hot <= rq_fwd_m_hot;
  end

  rq_lsu_fwd #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .PADDR_W(PADDR_W)
  ) dut (
      .rq_lq_a_sb(rq_lq_a_sb),
      .rq_sq_drain_ptr(rq_sq_drain_ptr),
      .rq_fwd_a_age(rq_fwd_a_age),
      .rq_ld_m_age(rq_ld_m_age),
      .rq_ld_m_sb(rq_ld_m_sb),
      .rq_ld_m_addr(rq_ld_m_addr),
      .rq_ld_m_bytes(rq_ld_m_bytes),
      .rq_sq_addr_valid(rq_sq_addr_valid),
      .rq_sq_addr(rq_sq_addr),
      .rq_sq_bytes(rq_sq_bytes),
      .rq_fwd_m_hit(rq_fwd_m_hit),
      .rq_fwd_m_full(rq_fwd_m_full),
      .rq_fwd_m_hot(rq_fwd_m_hot),
      .rq_fwd_m_ptr(rq_fwd_m_ptr),
      .rq_ld_w_fwd_hot(rq_ld_w_fwd_hot),
      .rq_sq_data(rq_sq_data),
      .rq_fwd_w_data(rq_fwd_w_data)
  );

  // a load in every stage of every cycle
  rq_lsu_fwd_chk #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .PADDR_W(PADDR_W)
  ) chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ld_a_valid(1'b1),
      .rq_lq_a_sb(rq_lq_a_sb),
      .rq_sq_drain_ptr(rq_sq_drain_ptr),
      .rq_fwd_a_age(rq_fwd_a_age),
      .rq_ld_m_valid(1'b1),
      .rq_ld_m_age(rq_ld_m_age),
      .rq_ld_m_sb(rq_ld_m_sb),
      .rq_ld_m_addr(rq_ld_m_addr),
      .rq_ld_m_bytes(rq_ld_m_bytes),
      .rq_sq_addr_valid(rq_sq_addr_valid),
      .rq_sq_addr(rq_sq_addr),
      .rq_sq_bytes(rq_sq_bytes),
      .rq_fwd_m_hit(rq_fwd_m_hit),
      .rq_fwd_m_full(rq_fwd_m_full),
      .rq_fwd_m_hot(rq_fwd_m_hot),
      .rq_fwd_m_ptr(rq_fwd_m_ptr),
      .rq_ld_w_valid(1'b1),
      .rq_ld_w_fwd_hot(rq_ld_w_fwd_hot),
      .rq_sq_data(rq_sq_data),
      .rq_fwd_w_data(rq_fwd_w_data)
  );

  // The drain pointer never passes the boundary of a load that is still in
  // the pipe, because the stores at and after the boundary are younger than
  // the load and cannot commit before it. The tail is at most one queue
  // length ahead of the drain pointer, so the boundary is too.
  wire [SQ_PTR_W-1:0] span = rq_lq_a_sb - rq_sq_drain_ptr;
  always @* assume (span <= SQ_ENTRIES);

endmodule
