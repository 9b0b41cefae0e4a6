// Return stack with free P1, fix, training and read inputs under the unit contract
module fe_ras_harness #(
    parameter RAS_ENTRIES = 4,
    parameter FTQ_ENTRIES = 4,
    parameter PC_W = 4
) (
    input wire clk,
    input wire p1_want,
    input wire [1:0] p1_op,
    input wire [PC_W-3:0] p1_addr,
    input wire fix_want,
    input wire [$clog2(FTQ_ENTRIES)-1:0] fix_id,
    input wire [1:0] fix_op,
    input wire [PC_W-3:0] fix_addr,
    input wire fix_drop,
    input wire tr_want,
    input wire [$clog2(FTQ_ENTRIES)-1:0] rd_id
);

  `include "rq_fe_defs.vh"

  localparam VPC_W = PC_W - 2;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam PTR_W = ID_W + 1;

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  // train and write pointers of the FTQ
  reg [PTR_W-1:0] tr_ptr;
  reg [PTR_W-1:0] wr_ptr;
  wire [PTR_W-1:0] count = wr_ptr - tr_ptr;
  wire [ID_W-1:0] tr_id = tr_ptr[ID_W-1:0];
  wire [ID_W-1:0] fix_offset = fix_id - tr_id;
  wire [PTR_W-1:0] fix_ptr = tr_ptr + {1'b0, fix_offset};

  // Training takes the oldest live block. A fix names a live block that is
  // not trained in the same cycle, and P1 writes only with room and no fix.
  wire tr_valid = tr_want && count != {PTR_W{1'b0}};
  wire fix_valid = fix_want && {1'b0, fix_offset} < count && !(tr_valid && fix_offset == {ID_W{1'b0}});
  wire p1_valid = p1_want && !fix_valid && count < FTQ_ENTRIES;

  // Only a flush with no action can drop the fixed block itself.
  wire drop = fix_drop && fix_op == RQ_FE_RAS_NONE;

  // The checkers see a dropped block as live until P1 writes its id again.
  reg dropped;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      tr_ptr <= {PTR_W{1'b0}};
      wr_ptr <= {PTR_W{1'b0}};
      dropped <= 1'b0;
    end else begin
      if (tr_valid) tr_ptr <= tr_ptr + 1'b1;
      if (fix_valid) wr_ptr <= drop ? fix_ptr : fix_ptr + 1'b1;
      else if (p1_valid) wr_ptr <= wr_ptr + 1'b1;
      if (fix_valid) dropped <= drop;
      else if (p1_valid) dropped <= 1'b0;
    end

  wire [VPC_W-1:0] rq_ras_top_addr;
  wire [VPC_W-1:0] rq_ras_rd_addr;

  rq_fe_ras #(
      .RAS_ENTRIES(RAS_ENTRIES),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .PC_W(PC_W)
  ) u_ras (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ras_top_addr(rq_ras_top_addr),
      .rq_ras_p1_valid(p1_valid),
      .rq_ras_p1_id(wr_ptr[ID_W-1:0]),
      .rq_ras_p1_op(p1_op),
      .rq_ras_p1_addr(p1_addr),
      .rq_ras_fix_valid(fix_valid),
      .rq_ras_fix_id(fix_id),
      .rq_ras_fix_op(fix_op),
      .rq_ras_fix_addr(fix_addr),
      .rq_ras_tr_valid(tr_valid),
      .rq_ras_tr_id(tr_id),
      .rq_ras_rd_id(rd_id),
      .rq_ras_rd_addr(rq_ras_rd_addr)
  );

  rq_fe_ras_ideal_chk #(
      .RAS_ENTRIES(RAS_ENTRIES),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .PC_W(PC_W)
  ) u_ideal_chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ras_top_addr(rq_ras_top_addr),
      .rq_ras_p1_valid(p1_valid),
      .rq_ras_p1_id(wr_ptr[ID_W-1:0]),
      .rq_ras_p1_op(p1_op),
      .rq_ras_p1_addr(p1_addr),
      .rq_ras_fix_valid(fix_valid),
      .rq_ras_fix_id(fix_id),
      .rq_ras_fix_op(fix_op),
      .rq_ras_fix_addr(fix_addr),
      .rq_ras_tr_valid(tr_valid),
      .rq_ras_tr_id(tr_id),
      .rq_ras_rd_id(rd_id),
      .rq_ras_rd_addr(rq_ras_rd_addr)
  );

  // pointers against the checkers' own view of the blocks
  wire [ID_W-1:0] wr_id = wr_ptr[ID_W-1:0];
  reg [FTQ_ENTRIES-1:0] harness_live;
  integer block;

  always @* begin
    for (block = 0; block < FTQ_ENTRIES; block = block + 1)
      harness_live[block] = {1'b0, block[ID_W-1:0] - tr_id} < count || (dropped && block[ID_W-1:0] == wr_id);
  end

  wire views_match = count <= FTQ_ENTRIES && tr_id == u_repair_chk.oldest &&
      u_ideal_chk.next_id == (dropped ? wr_id + 1'b1 : wr_id) && u_ideal_chk.live == harness_live &&
      !(dropped && (count == FTQ_ENTRIES || u_ideal_chk.block_op[wr_id*2+:2] != RQ_FE_RAS_NONE));

  pointers_match :
  assert property (@(posedge clk) disable iff (!rst_n) views_match);

  rq_fe_ras_repair_chk #(
      .RAS_ENTRIES(RAS_ENTRIES),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .PC_W(PC_W)
  ) u_repair_chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ras_p1_valid(p1_valid),
      .rq_ras_p1_id(wr_ptr[ID_W-1:0]),
      .rq_ras_p1_op(p1_op),
      .rq_ras_p1_addr(p1_addr),
      .rq_ras_fix_valid(fix_valid),
      .rq_ras_fix_id(fix_id),
      .rq_ras_fix_op(fix_op),
      .rq_ras_fix_addr(fix_addr),
      .rq_ras_tr_valid(tr_valid),
      .rq_ras_tr_id(tr_id),
      .rq_ras_top(u_ras.rq_ras_top_q),
      .rq_ras_cp(u_ras.rq_ras_cp_q),
      .rq_ras_stack(u_ras.rq_ras_stack_q),
      .rq_ras_ckpt(u_ras.rq_ras_ckpt_q),
      .rq_ras_link(u_ras.rq_ras_link_q),
      .rq_ras_op(u_ras.rq_ras_op_q),
      .rq_ras_push_addr(u_ras.rq_ras_push_addr_q),
      .ideal_top_levels(u_ideal_chk.top_levels),
      .ideal_top_depth(u_ideal_chk.top_depth),
      .ideal_ckpt_levels(u_ideal_chk.ckpt_levels),
      .ideal_ckpt_depth(u_ideal_chk.ckpt_depth),
      .ideal_op(u_ideal_chk.block_op),
      .ideal_live(u_ideal_chk.live),
      .ideal_next_id(u_ideal_chk.next_id),
      .ideal_lost(u_ideal_chk.lost)
  );

endmodule
