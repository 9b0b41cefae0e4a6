// Return stack with exact repair.
// Trained calls and returns move the committed stack, a circular array of
// return addresses. Each FTQ id owns at most one speculative push, with its
// address and a link to the reference below it, and the top, every checkpoint
// and every link are references: {1, id} names a push, {0, position} a
// committed entry. When a block is trained its push is written to the
// committed stack and every reference to it becomes that position in the same
// cycle, so a reference never outlives the push it names.
module rq_fe_ras (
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

  parameter RAS_ENTRIES = 16;
  parameter FTQ_ENTRIES = 32;
  parameter PC_W = 40;

  localparam VPC_W = PC_W - 2;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam POS_W = $clog2(RAS_ENTRIES);
  localparam NAME_W = ID_W > POS_W ? ID_W : POS_W;
  localparam REF_W = NAME_W + 1;
  localparam OP_W = RQ_FE_RAS_OP_W;

  localparam [POS_W-1:0] POS_ONE = 1;

  input wire clk;
  input wire rst_n;

  // top
  output wire [VPC_W-1:0] rq_ras_top_addr;

  // block leaving P1
  input wire rq_ras_p1_valid;
  input wire [ID_W-1:0] rq_ras_p1_id;
  input wire [OP_W-1:0] rq_ras_p1_op;
  input wire [VPC_W-1:0] rq_ras_p1_addr;

  // fix bus
  input wire rq_ras_fix_valid;
  input wire [ID_W-1:0] rq_ras_fix_id;
  input wire [OP_W-1:0] rq_ras_fix_op;
  input wire [VPC_W-1:0] rq_ras_fix_addr;

  // training
  input wire rq_ras_tr_valid;
  input wire [ID_W-1:0] rq_ras_tr_id;

  // checkpoint read
  input wire [ID_W-1:0] rq_ras_rd_id;
  output wire [VPC_W-1:0] rq_ras_rd_addr;

  // reference helpers
  function [REF_W-1:0] push_ref;
    input [ID_W-1:0] id;
    begin
      push_ref = {REF_W{1'b0}};
      push_ref[REF_W-1] = 1'b1;
      push_ref[ID_W-1:0] = id;
    end
  endfunction

  function [REF_W-1:0] stack_ref;
    input [POS_W-1:0] position;
    begin
      stack_ref = {REF_W{1'b0}};
      stack_ref[POS_W-1:0] = position;
    end
  endfunction

  // A pop leaves a push through its link and steps a committed position down.
  function [REF_W-1:0] pop_ref;
    input [REF_W-1:0] value;
    input [REF_W-1:0] link;
    begin
      pop_ref = value[REF_W-1] ? link : stack_ref(value[POS_W-1:0] - POS_ONE);
    end
  endfunction

  function [REF_W-1:0] retarget;
    input [REF_W-1:0] value;
    input enable;
    input [REF_W-1:0] from;
    input [REF_W-1:0] to;
    begin
      retarget = enable && value == from ? to : value;
    end
  endfunction

  function has_pop;
    input [OP_W-1:0] op;
    begin
      has_pop = op == RQ_FE_RAS_POP || op == RQ_FE_RAS_POPPUSH;
    end
  endfunction

  function has_push;
    input [OP_W-1:0] op;
    begin
      has_push = op == RQ_FE_RAS_PUSH || op == RQ_FE_RAS_POPPUSH;
    end
  endfunction

  // state
  reg [RAS_ENTRIES*VPC_W-1:0] rq_ras_stack_q;
  reg [POS_W-1:0] rq_ras_cp_q;
  reg [REF_W-1:0] rq_ras_top_q;
  reg [FTQ_ENTRIES*REF_W-1:0] rq_ras_ckpt_q;
  reg [FTQ_ENTRIES*REF_W-1:0] rq_ras_link_q;
  reg [FTQ_ENTRIES*OP_W-1:0] rq_ras_op_q;
  reg [FTQ_ENTRIES*VPC_W-1:0] rq_ras_push_addr_q;

  integer block;

  // top address
  wire [ID_W-1:0] rq_ras_top_id = rq_ras_top_q[ID_W-1:0];
  wire [POS_W-1:0] rq_ras_top_pos = rq_ras_top_q[POS_W-1:0];

  assign rq_ras_top_addr = rq_ras_top_q[REF_W-1] ? rq_ras_push_addr_q[rq_ras_top_id*VPC_W+:VPC_W]
                                                 : rq_ras_stack_q[rq_ras_top_pos*VPC_W+:VPC_W];

  // committed stack update
  wire [OP_W-1:0] rq_ras_tr_op = rq_ras_op_q[rq_ras_tr_id*OP_W+:OP_W];
  wire [VPC_W-1:0] rq_ras_tr_addr = rq_ras_push_addr_q[rq_ras_tr_id*VPC_W+:VPC_W];
  wire rq_ras_tr_pop = rq_ras_tr_valid && has_pop(rq_ras_tr_op);
  wire rq_ras_tr_push = rq_ras_tr_valid && has_push(rq_ras_tr_op);
  wire [POS_W-1:0] rq_ras_cp_up = rq_ras_cp_q + POS_ONE;
  wire [POS_W-1:0] rq_ras_cp_down = rq_ras_cp_q - POS_ONE;
  wire [POS_W-1:0] rq_ras_tr_pos = rq_ras_tr_pop ? rq_ras_cp_q : rq_ras_cp_up;

  reg [POS_W-1:0] rq_ras_cp_next;

  always @(*) begin
    rq_ras_cp_next = rq_ras_cp_q;
    if (rq_ras_tr_push && !rq_ras_tr_pop) begin
      rq_ras_cp_next = rq_ras_cp_up;
    end else if (rq_ras_tr_pop && !rq_ras_tr_push) begin
      rq_ras_cp_next = rq_ras_cp_down;
    end
  end

  // trained push becomes a committed position
  wire [REF_W-1:0] rq_ras_tr_from = push_ref(rq_ras_tr_id);
  wire [REF_W-1:0] rq_ras_tr_to = stack_ref(rq_ras_tr_pos);

  // P1 action on the top
  wire rq_ras_p1_pops = has_pop(rq_ras_p1_op);
  wire rq_ras_p1_pushes = has_push(rq_ras_p1_op);
  wire [REF_W-1:0] rq_ras_top_link = rq_ras_link_q[rq_ras_top_id*REF_W+:REF_W];
  wire [REF_W-1:0] rq_ras_top_popped = pop_ref(rq_ras_top_q, rq_ras_top_link);
  wire [REF_W-1:0] rq_ras_p1_below = rq_ras_p1_pops ? rq_ras_top_popped : rq_ras_top_q;
  wire [REF_W-1:0] rq_ras_p1_top = rq_ras_p1_pushes ? push_ref(rq_ras_p1_id) : rq_ras_p1_below;

  // fix action on the block's checkpoint
  wire rq_ras_fix_pops = has_pop(rq_ras_fix_op);
  wire rq_ras_fix_pushes = has_push(rq_ras_fix_op);
  wire [REF_W-1:0] rq_ras_fix_base = rq_ras_ckpt_q[rq_ras_fix_id*REF_W+:REF_W];
  wire [ID_W-1:0] rq_ras_fix_base_id = rq_ras_fix_base[ID_W-1:0];
  wire [REF_W-1:0] rq_ras_fix_link = rq_ras_link_q[rq_ras_fix_base_id*REF_W+:REF_W];
  wire [REF_W-1:0] rq_ras_fix_popped = pop_ref(rq_ras_fix_base, rq_ras_fix_link);
  wire [REF_W-1:0] rq_ras_fix_below = rq_ras_fix_pops ? rq_ras_fix_popped : rq_ras_fix_base;
  wire [REF_W-1:0] rq_ras_fix_top = rq_ras_fix_pushes ? push_ref(rq_ras_fix_id) : rq_ras_fix_below;

  // next top
  reg [REF_W-1:0] rq_ras_top_next;

  always @(*) begin
    rq_ras_top_next = rq_ras_top_q;
    if (rq_ras_fix_valid) begin
      rq_ras_top_next = rq_ras_fix_top;
    end else if (rq_ras_p1_valid) begin
      rq_ras_top_next = rq_ras_p1_top;
    end
  end

  // top and committed stack
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ras_top_q   <= {REF_W{1'b0}};
      rq_ras_cp_q    <= {POS_W{1'b0}};
      rq_ras_stack_q <= {RAS_ENTRIES * VPC_W{1'b0}};
    end else begin
      rq_ras_top_q <= retarget(rq_ras_top_next, rq_ras_tr_push, rq_ras_tr_from, rq_ras_tr_to);
      rq_ras_cp_q  <= rq_ras_cp_next;
      if (rq_ras_tr_push) begin
        rq_ras_stack_q[rq_ras_tr_pos*VPC_W+:VPC_W] <= rq_ras_tr_addr;
      end
    end
  end

  // per-block checkpoint, link, action and push address
  reg [FTQ_ENTRIES-1:0] rq_ras_p1_here;
  reg [FTQ_ENTRIES-1:0] rq_ras_fix_here;
  reg [FTQ_ENTRIES*REF_W-1:0] rq_ras_ckpt_next;
  reg [FTQ_ENTRIES*REF_W-1:0] rq_ras_link_next;
  reg [FTQ_ENTRIES*OP_W-1:0] rq_ras_op_next;

  always @(*) begin
    for (block = 0; block < FTQ_ENTRIES; block = block + 1) begin
      rq_ras_p1_here[block] = rq_ras_p1_valid && !rq_ras_fix_valid &&
          rq_ras_p1_id == block[ID_W-1:0];
      rq_ras_fix_here[block] = rq_ras_fix_valid && rq_ras_fix_id == block[ID_W-1:0];
      rq_ras_ckpt_next[block*REF_W+:REF_W] = rq_ras_ckpt_q[block*REF_W+:REF_W];
      rq_ras_link_next[block*REF_W+:REF_W] = rq_ras_link_q[block*REF_W+:REF_W];
      rq_ras_op_next[block*OP_W+:OP_W] = rq_ras_op_q[block*OP_W+:OP_W];
      if (rq_ras_p1_here[block]) begin
        rq_ras_ckpt_next[block*REF_W+:REF_W] = rq_ras_top_q;
        rq_ras_link_next[block*REF_W+:REF_W] = rq_ras_p1_below;
        rq_ras_op_next[block*OP_W+:OP_W] = rq_ras_p1_op;
      end else if (rq_ras_fix_here[block]) begin
        rq_ras_link_next[block*REF_W+:REF_W] = rq_ras_fix_below;
        rq_ras_op_next[block*OP_W+:OP_W] = rq_ras_fix_op;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ras_ckpt_q <= {FTQ_ENTRIES * REF_W{1'b0}};
      rq_ras_link_q <= {FTQ_ENTRIES * REF_W{1'b0}};
      rq_ras_op_q   <= {FTQ_ENTRIES{RQ_FE_RAS_NONE}};
    end else begin
      for (block = 0; block < FTQ_ENTRIES; block = block + 1) begin
        rq_ras_ckpt_q[block*REF_W+:REF_W] <= retarget(
            rq_ras_ckpt_next[block*REF_W+:REF_W], rq_ras_tr_push, rq_ras_tr_from, rq_ras_tr_to
        );
        rq_ras_link_q[block*REF_W+:REF_W] <= retarget(
            rq_ras_link_next[block*REF_W+:REF_W], rq_ras_tr_push, rq_ras_tr_from, rq_ras_tr_to
        );
      end
      rq_ras_op_q <= rq_ras_op_next;
    end
  end

  // push addresses are data and are not reset
  always @(posedge clk) begin
    for (block = 0; block < FTQ_ENTRIES; block = block + 1) begin
      if (rq_ras_p1_here[block] && rq_ras_p1_pushes) begin
        rq_ras_push_addr_q[block*VPC_W+:VPC_W] <= rq_ras_p1_addr;
      end else if (rq_ras_fix_here[block] && rq_ras_fix_pushes) begin
        rq_ras_push_addr_q[block*VPC_W+:VPC_W] <= rq_ras_fix_addr;
      end
    end
  end

  // checkpoint read
  // The address of a push equals the committed entry it is written to, so the
  // read needs no conversion in the training cycle.
  wire [REF_W-1:0] rq_ras_rd_ref = rq_ras_ckpt_q[rq_ras_rd_id*REF_W+:REF_W];
  wire [ ID_W-1:0] rq_ras_rd_ref_id = rq_ras_rd_ref[ID_W-1:0];
  wire [POS_W-1:0] rq_ras_rd_ref_pos = rq_ras_rd_ref[POS_W-1:0];

  assign rq_ras_rd_addr = rq_ras_rd_ref[REF_W-1] ? rq_ras_push_addr_q[rq_ras_rd_ref_id*VPC_W+:VPC_W]
                                                 : rq_ras_stack_q[rq_ras_rd_ref_pos*VPC_W+:VPC_W];

endmodule
