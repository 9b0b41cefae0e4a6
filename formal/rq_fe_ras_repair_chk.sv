// Return stack references walked against the ideal stacks
module rq_fe_ras_repair_chk #(
    parameter RAS_ENTRIES = 16,
    parameter FTQ_ENTRIES = 32,
    parameter PC_W = 40
) (
    clk,
    rst_n,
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
    rq_ras_top,
    rq_ras_cp,
    rq_ras_stack,
    rq_ras_ckpt,
    rq_ras_link,
    rq_ras_op,
    rq_ras_push_addr,
    ideal_top_levels,
    ideal_top_depth,
    ideal_ckpt_levels,
    ideal_ckpt_depth,
    ideal_op,
    ideal_live,
    ideal_next_id,
    ideal_lost
);

  `include "rq_fe_defs.vh"

  localparam VPC_W = PC_W - 2;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam POS_W = $clog2(RAS_ENTRIES);
  localparam NAME_W = ID_W > POS_W ? ID_W : POS_W;
  localparam REF_W = NAME_W + 1;
  localparam OP_W = RQ_FE_RAS_OP_W;
  localparam LEVELS_W = RAS_ENTRIES * VPC_W;
  localparam DEPTH_W = $clog2(RAS_ENTRIES + FTQ_ENTRIES) + 2;
  localparam WALK = RAS_ENTRIES + FTQ_ENTRIES;

  input wire clk;
  input wire rst_n;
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
  input wire [REF_W-1:0] rq_ras_top;
  input wire [POS_W-1:0] rq_ras_cp;
  input wire [LEVELS_W-1:0] rq_ras_stack;
  input wire [FTQ_ENTRIES*REF_W-1:0] rq_ras_ckpt;
  input wire [FTQ_ENTRIES*REF_W-1:0] rq_ras_link;
  input wire [FTQ_ENTRIES*OP_W-1:0] rq_ras_op;
  input wire [FTQ_ENTRIES*VPC_W-1:0] rq_ras_push_addr;
  input wire [LEVELS_W-1:0] ideal_top_levels;
  input wire [DEPTH_W-1:0] ideal_top_depth;
  input wire [FTQ_ENTRIES*LEVELS_W-1:0] ideal_ckpt_levels;
  input wire [FTQ_ENTRIES*DEPTH_W-1:0] ideal_ckpt_depth;
  input wire [FTQ_ENTRIES*OP_W-1:0] ideal_op;
  input wire [FTQ_ENTRIES-1:0] ideal_live;
  input wire [ID_W-1:0] ideal_next_id;
  input wire ideal_lost;

  integer block;

  `include "rq_fe_ras_levels.vh"

  // committed ideal stack, push address of each block, oldest live block
  reg [LEVELS_W-1:0] cmt_levels;
  reg signed [DEPTH_W-1:0] cmt_depth;
  reg [FTQ_ENTRIES*VPC_W-1:0] block_addr;
  reg [ID_W-1:0] oldest;

  wire [OP_W-1:0] tr_op = ideal_op[rq_ras_tr_id*OP_W+:OP_W];
  wire [VPC_W-1:0] tr_addr = block_addr[rq_ras_tr_id*VPC_W+:VPC_W];

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      cmt_levels <= {LEVELS_W{1'b0}};
      cmt_depth <= {DEPTH_W{1'b0}};
      block_addr <= {FTQ_ENTRIES * VPC_W{1'b0}};
      oldest <= {ID_W{1'b0}};
    end else begin
      if (rq_ras_tr_valid) begin
        cmt_levels <= write_levels(tr_op, tr_addr, cmt_levels, cmt_depth);
        cmt_depth <= step(tr_op, cmt_depth);
        oldest <= rq_ras_tr_id + 1'b1;
      end
      if (rq_ras_fix_valid) block_addr[rq_ras_fix_id*VPC_W+:VPC_W] <= rq_ras_fix_addr;
      else if (rq_ras_p1_valid) block_addr[rq_ras_p1_id*VPC_W+:VPC_W] <= rq_ras_p1_addr;
    end

  // Which push last wrote each level of an ideal stack, or 0 for the
  // committed stack. Training turns the block's entries into 0, as the unit
  // turns references to its push into positions.
  localparam WRITER_W = ID_W + 1;
  localparam WRITERS_W = RAS_ENTRIES * WRITER_W;

  function automatic [WRITERS_W-1:0] write_writers;
    input [OP_W-1:0] op;
    input [ID_W-1:0] id;
    input [WRITERS_W-1:0] writers;
    input signed [DEPTH_W-1:0] depth;
    reg signed [DEPTH_W-1:0] level;
    integer i;
    begin
      write_writers = writers;
      level = op == RQ_FE_RAS_PUSH ? depth + 1 : depth;
      for (i = 0; i < RAS_ENTRIES; i = i + 1)
        if (has_push(op) && level == i) write_writers[i*WRITER_W+:WRITER_W] = {1'b1, id};
    end
  endfunction

  function automatic [WRITERS_W-1:0] commit_writers;
    input [ID_W-1:0] id;
    input [WRITERS_W-1:0] writers;
    integer i;
    begin
      commit_writers = writers;
      for (i = 0; i < RAS_ENTRIES; i = i + 1)
        if (writers[i*WRITER_W+:WRITER_W] == {1'b1, id}) commit_writers[i*WRITER_W+:WRITER_W] = {WRITER_W{1'b0}};
    end
  endfunction

  reg [WRITERS_W-1:0] top_writers;
  reg [FTQ_ENTRIES*WRITERS_W-1:0] ckpt_writers;

  wire [WRITERS_W-1:0] fix_writers = ckpt_writers[rq_ras_fix_id*WRITERS_W+:WRITERS_W];
  wire [DEPTH_W-1:0] fix_depth = ideal_ckpt_depth[rq_ras_fix_id*DEPTH_W+:DEPTH_W];
  reg [WRITERS_W-1:0] top_writers_next;
  reg [FTQ_ENTRIES*WRITERS_W-1:0] ckpt_writers_next;

  always @* begin
    top_writers_next = top_writers;
    ckpt_writers_next = ckpt_writers;
    if (rq_ras_fix_valid) top_writers_next = write_writers(rq_ras_fix_op, rq_ras_fix_id, fix_writers, fix_depth);
    else if (rq_ras_p1_valid) begin
      top_writers_next = write_writers(rq_ras_p1_op, rq_ras_p1_id, top_writers, ideal_top_depth);
      ckpt_writers_next[rq_ras_p1_id*WRITERS_W+:WRITERS_W] = top_writers;
    end
    if (rq_ras_tr_valid) begin
      top_writers_next = commit_writers(rq_ras_tr_id, top_writers_next);
      for (block = 0; block < FTQ_ENTRIES; block = block + 1)
        ckpt_writers_next[block*WRITERS_W+:WRITERS_W] =
            commit_writers(rq_ras_tr_id, ckpt_writers_next[block*WRITERS_W+:WRITERS_W]);
    end
  end

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      top_writers <= {WRITERS_W{1'b0}};
      ckpt_writers <= {FTQ_ENTRIES * WRITERS_W{1'b0}};
    end else begin
      top_writers <= top_writers_next;
      ckpt_writers <= ckpt_writers_next;
    end

  // A walk from a reference down its stack. At each level inside the stack
  // the address must be the ideal one and the reference must name the level's
  // writer, a live block with a push or the committed position of that level.
  function automatic walk_ok;
    input [REF_W-1:0] start;
    input [LEVELS_W-1:0] levels;
    input signed [DEPTH_W-1:0] depth;
    input [WRITERS_W-1:0] writers;
    reg [REF_W-1:0] at;
    reg signed [DEPTH_W-1:0] level;
    reg [ID_W-1:0] id;
    reg [POS_W-1:0] position;
    reg [VPC_W-1:0] addr;
    reg [WRITER_W-1:0] writer;
    integer i;
    begin
      walk_ok = 1'b1;
      at = start;
      level = depth;
      for (i = 0; i < WALK; i = i + 1) begin
        id = at[ID_W-1:0];
        position = at[POS_W-1:0];
        addr = at[REF_W-1] ? rq_ras_push_addr[id*VPC_W+:VPC_W] : rq_ras_stack[position*VPC_W+:VPC_W];
        if (level >= 0 && level < RAS_ENTRIES) begin
          writer = writers[level[POS_W-1:0]*WRITER_W+:WRITER_W];
          if (addr != level_addr(levels, level)) walk_ok = 1'b0;
          if (at[REF_W-1] ? writer != {1'b1, id} : writer != {WRITER_W{1'b0}}) walk_ok = 1'b0;
          if (at[REF_W-1] && !(ideal_live[id] && has_push(rq_ras_op[id*OP_W+:OP_W]))) walk_ok = 1'b0;
          if (!at[REF_W-1] && (level != position || level > cmt_depth))
            walk_ok = 1'b0;
        end
        if (at[REF_W-1]) at = rq_ras_link[id*REF_W+:REF_W];
        else begin
          at = {REF_W{1'b0}};
          at[POS_W-1:0] = position - 1'b1;
        end
        level = level - 1;
      end
    end
  endfunction

  // A push that a block's reference names belongs to a live, older block
  // with a push, at any level.
  function automatic older;
    input [ID_W-1:0] first;
    input [ID_W-1:0] second;
    begin
      older = first - oldest < second - oldest;
    end
  endfunction

  function automatic order_ok;
    input [REF_W-1:0] at;
    input [ID_W-1:0] holder;
    begin
      order_ok = !at[REF_W-1] || (older(at[ID_W-1:0], holder) && ideal_live[at[ID_W-1:0]] &&
          has_push(rq_ras_op[at[ID_W-1:0]*OP_W+:OP_W]));
    end
  endfunction

  // ideal stack after a block
  function automatic [LEVELS_W+DEPTH_W-1:0] after_block;
    input [ID_W-1:0] id;
    reg [LEVELS_W-1:0] levels;
    reg signed [DEPTH_W-1:0] depth;
    reg [OP_W-1:0] op;
    begin
      levels = ideal_ckpt_levels[id*LEVELS_W+:LEVELS_W];
      depth = ideal_ckpt_depth[id*DEPTH_W+:DEPTH_W];
      op = ideal_op[id*OP_W+:OP_W];
      after_block = {write_levels(op, block_addr[id*VPC_W+:VPC_W], levels, depth), step(op, depth)};
    end
  endfunction

  reg top_ok;
  reg cmt_ok;
  reg [FTQ_ENTRIES-1:0] block_ok;
  reg [FTQ_ENTRIES-1:0] chain_ok;
  reg [ID_W-1:0] youngest;
  reg [ID_W-1:0] next;
  reg [REF_W-1:0] ckpt;
  reg [REF_W-1:0] link;
  reg [OP_W-1:0] op;
  reg signed [DEPTH_W-1:0] depth;
  reg [LEVELS_W-1:0] levels;
  reg [WRITERS_W-1:0] writers;
  reg [WRITERS_W-1:0] writers_after;

  always @* begin
    youngest = ideal_next_id - 1'b1;

    // committed part
    cmt_ok = cmt_depth >= 0 && cmt_depth < RAS_ENTRIES && rq_ras_cp == cmt_depth[POS_W-1:0];
    for (block = 0; block < RAS_ENTRIES; block = block + 1)
      if (block <= cmt_depth && rq_ras_stack[block*VPC_W+:VPC_W] != cmt_levels[block*VPC_W+:VPC_W])
        cmt_ok = 1'b0;
    if (ideal_live != {FTQ_ENTRIES{1'b0}} && ckpt_writers[oldest*WRITERS_W+:WRITERS_W] != {WRITERS_W{1'b0}})
      cmt_ok = 1'b0;
    if (ideal_live == {FTQ_ENTRIES{1'b0}}) begin
      if (ideal_next_id != oldest || {ideal_top_levels, ideal_top_depth} != {cmt_levels, cmt_depth}) cmt_ok = 1'b0;
    end else begin
      if (!ideal_live[oldest]) cmt_ok = 1'b0;
      if ({ideal_ckpt_levels[oldest*LEVELS_W+:LEVELS_W], ideal_ckpt_depth[oldest*DEPTH_W+:DEPTH_W]} !=
          {cmt_levels, cmt_depth})
        cmt_ok = 1'b0;
    end

    // top
    top_ok = walk_ok(rq_ras_top, ideal_top_levels, ideal_top_depth, top_writers) && !(rq_ras_top[REF_W-1] &&
        !(ideal_live[rq_ras_top[ID_W-1:0]] && has_push(rq_ras_op[rq_ras_top[ID_W-1:0]*OP_W+:OP_W])));
    if (ideal_live != {FTQ_ENTRIES{1'b0}} && after_block(youngest) != {ideal_top_levels, ideal_top_depth})
      top_ok = 1'b0;
    if (ideal_live == {FTQ_ENTRIES{1'b0}} && top_writers != {WRITERS_W{1'b0}}) top_ok = 1'b0;
    if (ideal_live != {FTQ_ENTRIES{1'b0}} && top_writers != write_writers(
            ideal_op[youngest*OP_W+:OP_W],
            youngest,
            ckpt_writers[youngest*WRITERS_W+:WRITERS_W],
            ideal_ckpt_depth[youngest*DEPTH_W+:DEPTH_W]
        ))
      top_ok = 1'b0;

    // each live block
    for (block = 0; block < FTQ_ENTRIES; block = block + 1) begin
      ckpt = rq_ras_ckpt[block*REF_W+:REF_W];
      link = rq_ras_link[block*REF_W+:REF_W];
      op = ideal_op[block*OP_W+:OP_W];
      levels = ideal_ckpt_levels[block*LEVELS_W+:LEVELS_W];
      depth = ideal_ckpt_depth[block*DEPTH_W+:DEPTH_W];
      writers = ckpt_writers[block*WRITERS_W+:WRITERS_W];
      writers_after = write_writers(op, block[ID_W-1:0], writers, depth);
      next = block[ID_W-1:0] + 1'b1;
      block_ok[block] = 1'b1;
      chain_ok[block] = 1'b1;
      if (ideal_live[block]) begin
        if (rq_ras_op[block*OP_W+:OP_W] != op) block_ok[block] = 1'b0;
        if (has_push(op) && rq_ras_push_addr[block*VPC_W+:VPC_W] != block_addr[block*VPC_W+:VPC_W])
          block_ok[block] = 1'b0;
        if (!walk_ok(ckpt, levels, depth, writers) || !order_ok(ckpt, block[ID_W-1:0])) block_ok[block] = 1'b0;
        if (op == RQ_FE_RAS_PUSH && !walk_ok(link, levels, depth, writers)) block_ok[block] = 1'b0;
        if (op == RQ_FE_RAS_POPPUSH && !walk_ok(link, levels, depth - 1, writers)) block_ok[block] = 1'b0;
        if (has_push(op) && !order_ok(link, block[ID_W-1:0])) block_ok[block] = 1'b0;
        if (block[ID_W-1:0] != youngest) begin
          if (!ideal_live[next]) chain_ok[block] = 1'b0;
          if (writers_after != ckpt_writers[next*WRITERS_W+:WRITERS_W]) chain_ok[block] = 1'b0;
          if (after_block(block[ID_W-1:0]) !=
              {ideal_ckpt_levels[next*LEVELS_W+:LEVELS_W], ideal_ckpt_depth[next*DEPTH_W+:DEPTH_W]})
            chain_ok[block] = 1'b0;
        end
      end
    end
  end

  committed_match :
  assert property (@(posedge clk) disable iff (!rst_n) ideal_lost || cmt_ok);
  top_walk :
  assert property (@(posedge clk) disable iff (!rst_n) ideal_lost || top_ok);
  block_walk :
  assert property (@(posedge clk) disable iff (!rst_n) ideal_lost || block_ok == {FTQ_ENTRIES{1'b1}});
  block_chain :
  assert property (@(posedge clk) disable iff (!rst_n) ideal_lost || chain_ok == {FTQ_ENTRIES{1'b1}});

endmodule
