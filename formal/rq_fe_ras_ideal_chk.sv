// Return stack against an ideal stack rebuilt from the surviving actions
module rq_fe_ras_ideal_chk #(
    parameter RAS_ENTRIES = 16,
    parameter FTQ_ENTRIES = 32,
    parameter PC_W = 40
) (
    clk,
    rst_n,
    rq_ras_top_addr,
    rq_ras_p1_valid,
    rq_ras_p1_id,
    rq_ras_p1_op,
    rq_ras_p1_addr,
    rq_ras_fix_valid,
    rq_ras_fix_id,
    rq_ras_fix_op,
    rq_ras_fix_addr,
    rq_ras_tr_valid,
    rq_ras_tr_id,
    rq_ras_rd_id,
    rq_ras_rd_addr
);

  `include "rq_fe_defs.vh"

  localparam VPC_W = PC_W - 2;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam OP_W = RQ_FE_RAS_OP_W;
  localparam LEVELS_W = RAS_ENTRIES * VPC_W;

  // Depths run from -FTQ_ENTRIES to RAS_ENTRIES - 1 + FTQ_ENTRIES while the
  // committed depth stays in range, with room to spare.
  localparam DEPTH_W = $clog2(RAS_ENTRIES + FTQ_ENTRIES) + 2;

  input wire clk;
  input wire rst_n;
  input wire [VPC_W-1:0] rq_ras_top_addr;
  input wire rq_ras_p1_valid;
  input wire [ID_W-1:0] rq_ras_p1_id;
  input wire [OP_W-1:0] rq_ras_p1_op;
  input wire [VPC_W-1:0] rq_ras_p1_addr;
  input wire rq_ras_fix_valid;
  input wire [ID_W-1:0] rq_ras_fix_id;
  input wire [OP_W-1:0] rq_ras_fix_op;
  input wire [VPC_W-1:0] rq_ras_fix_addr;
  input wire rq_ras_tr_valid;
  input wire [ID_W-1:0] rq_ras_tr_id;
  input wire [ID_W-1:0] rq_ras_rd_id;
  input wire [VPC_W-1:0] rq_ras_rd_addr;

  integer block;

  `include "rq_fe_ras_levels.vh"

  // Ideal stack now and before each block. A fix starts again from the fixed
  // block's copy, so the top is that of the committed actions followed by the
  // live blocks' actions in order.
  reg [LEVELS_W-1:0] top_levels;
  reg signed [DEPTH_W-1:0] top_depth;
  reg [FTQ_ENTRIES*LEVELS_W-1:0] ckpt_levels;
  reg [FTQ_ENTRIES*DEPTH_W-1:0] ckpt_depth;
  reg [FTQ_ENTRIES*OP_W-1:0] block_op;

  // The committed stack keeps RAS_ENTRIES levels. Once the committed depth
  // has left them, older returns are gone and nothing more is compared.
  reg lost;

  // live blocks, as the ports show them
  reg [FTQ_ENTRIES-1:0] live;
  reg [ID_W-1:0] next_id;
  reg [FTQ_ENTRIES-1:0] younger;
  reg [ID_W-1:0] after_fix;
  reg [ID_W-1:0] dropped;

  always @* begin
    after_fix = rq_ras_fix_id + 1'b1;
    dropped   = next_id - after_fix;
    for (block = 0; block < FTQ_ENTRIES; block = block + 1)
      younger[block] = block[ID_W-1:0] - after_fix < dropped;
  end

  // committed depth after the trained block
  wire [DEPTH_W-1:0] tr_before = ckpt_depth[rq_ras_tr_id*DEPTH_W+:DEPTH_W];
  wire [OP_W-1:0] tr_op = block_op[rq_ras_tr_id*OP_W+:OP_W];
  wire signed [DEPTH_W-1:0] tr_after = step(tr_op, tr_before);

  // fixed block's copy
  wire [LEVELS_W-1:0] fix_levels = ckpt_levels[rq_ras_fix_id*LEVELS_W+:LEVELS_W];
  wire signed [DEPTH_W-1:0] fix_depth = ckpt_depth[rq_ras_fix_id*DEPTH_W+:DEPTH_W];

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      top_levels <= {LEVELS_W{1'b0}};
      top_depth <= {DEPTH_W{1'b0}};
      ckpt_levels <= {FTQ_ENTRIES * LEVELS_W{1'b0}};
      ckpt_depth <= {FTQ_ENTRIES * DEPTH_W{1'b0}};
      block_op <= {FTQ_ENTRIES * OP_W{1'b0}};
      lost <= 1'b0;
      live <= {FTQ_ENTRIES{1'b0}};
      next_id <= {ID_W{1'b0}};
    end else begin
      if (rq_ras_fix_valid) begin
        top_levels <= write_levels(rq_ras_fix_op, rq_ras_fix_addr, fix_levels, fix_depth);
        top_depth <= step(rq_ras_fix_op, fix_depth);
        block_op[rq_ras_fix_id*OP_W+:OP_W] <= rq_ras_fix_op;
        live <= live & ~younger;
        next_id <= after_fix;
      end else if (rq_ras_p1_valid) begin
        top_levels <= write_levels(rq_ras_p1_op, rq_ras_p1_addr, top_levels, top_depth);
        top_depth <= step(rq_ras_p1_op, top_depth);
        ckpt_levels[rq_ras_p1_id*LEVELS_W+:LEVELS_W] <= top_levels;
        ckpt_depth[rq_ras_p1_id*DEPTH_W+:DEPTH_W] <= top_depth;
        block_op[rq_ras_p1_id*OP_W+:OP_W] <= rq_ras_p1_op;
        live[rq_ras_p1_id] <= 1'b1;
        next_id <= rq_ras_p1_id + 1'b1;
      end
      if (rq_ras_tr_valid) begin
        live[rq_ras_tr_id] <= 1'b0;
        if (!in_range(tr_after)) lost <= 1'b1;
      end
    end

  // fix seen in the previous cycle
  reg fixed;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) fixed <= 1'b0;
    else fixed <= rq_ras_fix_valid;

  wire [VPC_W-1:0] ideal_top = level_addr(top_levels, top_depth);
  wire [LEVELS_W-1:0] rd_levels = ckpt_levels[rq_ras_rd_id*LEVELS_W+:LEVELS_W];
  wire signed [DEPTH_W-1:0] rd_depth = ckpt_depth[rq_ras_rd_id*DEPTH_W+:DEPTH_W];
  wire [VPC_W-1:0] ideal_rd = level_addr(rd_levels, rd_depth);

  wire top_checked = !lost && in_range(top_depth);
  wire rd_checked = !lost && live[rq_ras_rd_id] && in_range(rd_depth);

  top_after_fix :
  assert property (@(posedge clk) disable iff (!rst_n) !(fixed && top_checked) || rq_ras_top_addr == ideal_top);
  top_every_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !top_checked || rq_ras_top_addr == ideal_top);
  ckpt_read :
  assert property (@(posedge clk) disable iff (!rst_n) !rd_checked || rq_ras_rd_addr == ideal_rd);

  // a fix that pops back from a full ideal stack
  deep_repair :
  cover property (@(posedge clk) disable iff (!rst_n)
      !lost && rq_ras_fix_valid && fix_depth == RAS_ENTRIES - 1 && rq_ras_fix_op == RQ_FE_RAS_POP);

endmodule
