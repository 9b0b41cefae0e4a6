// Return stack rules
// A shadow bit per FTQ id marks a retired push, one never made since reset or
// already trained. No live reference may name a retired push.
module rq_fe_ras_chk #(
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
    rq_ras_rd_addr,
    rq_ras_top,
    rq_ras_cp,
    rq_ras_ckpt,
    rq_ras_link,
    rq_ras_op
);

  `include "rq_fe_defs.vh"

  localparam VPC_W = PC_W - 2;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam POS_W = $clog2(RAS_ENTRIES);
  localparam NAME_W = ID_W > POS_W ? ID_W : POS_W;
  localparam REF_W = NAME_W + 1;
  localparam OP_W = RQ_FE_RAS_OP_W;

  input logic clk;
  input logic rst_n;
  input logic [VPC_W-1:0] rq_ras_top_addr;
  input logic rq_ras_p1_valid;
  input logic [ID_W-1:0] rq_ras_p1_id;
  input logic [OP_W-1:0] rq_ras_p1_op;
  input logic [VPC_W-1:0] rq_ras_p1_addr;
  input logic rq_ras_fix_valid;
  input logic [ID_W-1:0] rq_ras_fix_id;
  input logic [OP_W-1:0] rq_ras_fix_op;
  input logic [VPC_W-1:0] rq_ras_fix_addr;
  input logic rq_ras_tr_valid;
  input logic [ID_W-1:0] rq_ras_tr_id;
  input logic [ID_W-1:0] rq_ras_rd_id;
  input logic [VPC_W-1:0] rq_ras_rd_addr;
  input logic [REF_W-1:0] rq_ras_top;
  input logic [POS_W-1:0] rq_ras_cp;
  input logic [FTQ_ENTRIES*REF_W-1:0] rq_ras_ckpt;
  input logic [FTQ_ENTRIES*REF_W-1:0] rq_ras_link;
  input logic [FTQ_ENTRIES*OP_W-1:0] rq_ras_op;

  function automatic logic [REF_W-1:0] stack_ref(input logic [POS_W-1:0] position);
    stack_ref = '0;
    stack_ref[POS_W-1:0] = position;
  endfunction

  // Live blocks are tracked from the ports: written by P1, freed by
  // training, and dropped when a fix names an older block. A dropped entry
  // keeps stale references until P1 writes it again, so only live entries are
  // checked.
  logic [FTQ_ENTRIES-1:0] live;
  logic [FTQ_ENTRIES-1:0] retired;
  logic [ID_W-1:0] next_id;
  logic [FTQ_ENTRIES-1:0] younger;
  logic [ID_W-1:0] after_fix;
  logic [ID_W-1:0] dropped;

  always_comb begin
    after_fix = rq_ras_fix_id + 1'b1;
    dropped   = next_id - after_fix;
    for (int block = 0; block < FTQ_ENTRIES; block++) begin
      younger[block] = ID_W'(block) - after_fix < dropped;
    end
  end

  // first cycle after reset
  logic first_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_cycle <= 1'b1;
    end else begin
      first_cycle <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live <= '0;
      retired <= '1;
      next_id <= '0;
    end else begin
      if (rq_ras_fix_valid) begin
        live <= live & ~younger;
        next_id <= rq_ras_fix_id + 1'b1;
      end
      if (rq_ras_tr_valid) begin
        live[rq_ras_tr_id] <= 1'b0;
        retired[rq_ras_tr_id] <= 1'b1;
      end
      if (rq_ras_p1_valid && !rq_ras_fix_valid) begin
        live[rq_ras_p1_id] <= 1'b1;
        retired[rq_ras_p1_id] <= 1'b0;
        next_id <= rq_ras_p1_id + 1'b1;
      end
    end
  end

  // ideal stack
  // A copy of the whole stack is kept for every block and restored by a fix.
  // Levels run from the bottom, level 0 being the reset top. Depths outside
  // 0 to RAS_ENTRIES - 1 keep no level, and once the committed depth leaves
  // them the stack has lost returns, so the comparison stops.
  typedef struct packed {
    logic [RAS_ENTRIES-1:0][VPC_W-1:0] level;
    int depth;
  } ideal_t;

  ideal_t ideal_top;
  ideal_t ideal_ckpt[FTQ_ENTRIES];
  logic [OP_W-1:0] ideal_op[FTQ_ENTRIES];
  logic ideal_lost;
  logic fixed;

  function automatic ideal_t ideal_apply(input ideal_t prior, input logic [OP_W-1:0] op,
                                         input logic [VPC_W-1:0] addr);
    ideal_apply = prior;
    case (op)
      RQ_FE_RAS_PUSH: begin
        ideal_apply.depth = prior.depth + 1;
        if (ideal_apply.depth >= 0 && ideal_apply.depth < RAS_ENTRIES)
          ideal_apply.level[ideal_apply.depth] = addr;
      end
      RQ_FE_RAS_POP: ideal_apply.depth = prior.depth - 1;
      RQ_FE_RAS_POPPUSH:
      if (prior.depth >= 0 && prior.depth < RAS_ENTRIES) ideal_apply.level[prior.depth] = addr;
      default: ;
    endcase
  endfunction

  function automatic logic ideal_shown(input ideal_t stack);
    ideal_shown = stack.depth >= 0 && stack.depth < RAS_ENTRIES;
  endfunction

  function automatic logic [VPC_W-1:0] ideal_addr(input ideal_t stack);
    ideal_addr = ideal_shown(stack) ? stack.level[stack.depth[POS_W-1:0]] : '0;
  endfunction

  ideal_t ideal_trained;
  assign ideal_trained = ideal_apply(ideal_ckpt[rq_ras_tr_id], ideal_op[rq_ras_tr_id], '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ideal_top <= '0;
      ideal_lost <= 1'b0;
      fixed <= 1'b0;
      for (int block = 0; block < FTQ_ENTRIES; block++) begin
        ideal_ckpt[block] <= '0;
        ideal_op[block] <= RQ_FE_RAS_NONE;
      end
    end else begin
      fixed <= rq_ras_fix_valid;
      if (rq_ras_fix_valid) begin
        ideal_top <= ideal_apply(ideal_ckpt[rq_ras_fix_id], rq_ras_fix_op, rq_ras_fix_addr);
        ideal_op[rq_ras_fix_id] <= rq_ras_fix_op;
      end else if (rq_ras_p1_valid) begin
        ideal_top <= ideal_apply(ideal_top, rq_ras_p1_op, rq_ras_p1_addr);
        ideal_ckpt[rq_ras_p1_id] <= ideal_top;
        ideal_op[rq_ras_p1_id] <= rq_ras_p1_op;
      end
      if (rq_ras_tr_valid && !ideal_shown(ideal_trained)) ideal_lost <= 1'b1;
    end
  end

  logic top_checked;
  logic rd_checked;

  assign top_checked = !ideal_lost && ideal_shown(ideal_top);
  assign rd_checked = !ideal_lost && live[rq_ras_rd_id] && ideal_shown(ideal_ckpt[rq_ras_rd_id]);

  // Past an overflow the comparison above stops for good. This second ideal
  // stack keeps a slot per committed position with the level that wrote it,
  // and compares only while the top level's slot still holds that level,
  // so it goes on checking once the calls come back within the stack.
  typedef struct packed {
    logic [RAS_ENTRIES-1:0][VPC_W-1:0] addr;
    logic [RAS_ENTRIES-1:0][31:0] level;
    int depth;
  } slots_t;

  localparam int NO_LEVEL = 32'h8000_0000;

  slots_t slots_top;
  slots_t slots_ckpt[FTQ_ENTRIES];

  function automatic slots_t slots_apply(input slots_t prior, input logic [OP_W-1:0] op,
                                         input logic [VPC_W-1:0] addr);
    slots_apply = prior;
    if (op == RQ_FE_RAS_PUSH) slots_apply.depth = prior.depth + 1;
    if (op == RQ_FE_RAS_POP) slots_apply.depth = prior.depth - 1;
    if (op == RQ_FE_RAS_PUSH || op == RQ_FE_RAS_POPPUSH) begin
      slots_apply.addr[slots_apply.depth[POS_W-1:0]]  = addr;
      slots_apply.level[slots_apply.depth[POS_W-1:0]] = slots_apply.depth;
    end
  endfunction

  function automatic slots_t slots_reset();
    slots_reset = '0;
    for (int position = 1; position < RAS_ENTRIES; position++) slots_reset.level[position] = NO_LEVEL;
  endfunction

  function automatic logic slots_intact(input slots_t stack);
    slots_intact = stack.level[stack.depth[POS_W-1:0]] == stack.depth;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots_top <= slots_reset();
      for (int block = 0; block < FTQ_ENTRIES; block++) slots_ckpt[block] <= slots_reset();
    end else if (rq_ras_fix_valid) begin
      slots_top <= slots_apply(slots_ckpt[rq_ras_fix_id], rq_ras_fix_op, rq_ras_fix_addr);
    end else if (rq_ras_p1_valid) begin
      slots_top <= slots_apply(slots_top, rq_ras_p1_op, rq_ras_p1_addr);
      slots_ckpt[rq_ras_p1_id] <= slots_top;
    end
  end

  logic intact;
  assign intact = slots_intact(slots_top);

  // comparison counts
  int top_compares;
  int intact_compares;
  int fix_compares;
  int rd_compares;
  int deepest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      top_compares <= 0;
      intact_compares <= 0;
      fix_compares <= 0;
      rd_compares <= 0;
      deepest <= 0;
    end else begin
      top_compares <= top_compares + int'(top_checked);
      intact_compares <= intact_compares + int'(intact);
      fix_compares <= fix_compares + int'(top_checked && fixed);
      rd_compares <= rd_compares + int'(rd_checked);
      if (top_checked && ideal_top.depth > deepest) deepest <= ideal_top.depth;
    end
  end

  final
    $display(
        "IDEAL ras top_compares %0d intact_compares %0d after_fix %0d ckpt_compares %0d deepest %0d lost %0d",
        top_compares,
        intact_compares,
        fix_compares,
        rd_compares,
        deepest,
        ideal_lost
    );

  function automatic logic names_retired(input logic [REF_W-1:0] value,
                                         input logic [FTQ_ENTRIES-1:0] dead);
    names_retired = value[REF_W-1] && dead[value[ID_W-1:0]];
  endfunction

  logic stale_top;
  logic [FTQ_ENTRIES-1:0] stale_ckpt;
  logic [FTQ_ENTRIES-1:0] stale_link;

  always_comb begin
    stale_top = names_retired(rq_ras_top, retired);
    for (int block = 0; block < FTQ_ENTRIES; block++) begin
      stale_ckpt[block] = live[block] && names_retired(rq_ras_ckpt[block*REF_W+:REF_W], retired);
      stale_link[block] = live[block] && names_retired(rq_ras_link[block*REF_W+:REF_W], retired);
    end
  end

  // trained block
  logic [REF_W-1:0] tr_ckpt;
  logic [REF_W-1:0] tr_link;
  logic [ OP_W-1:0] tr_op;

  assign tr_ckpt = rq_ras_ckpt[rq_ras_tr_id*REF_W+:REF_W];
  assign tr_link = rq_ras_link[rq_ras_tr_id*REF_W+:REF_W];
  assign tr_op   = rq_ras_op[rq_ras_tr_id*OP_W+:OP_W];

  // reset values
  a_reset_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_cycle |-> rq_ras_top == '0 && rq_ras_cp == '0)
  else
    $error(
        "return stack top %h or pointer %0d not reset", $sampled(rq_ras_top), $sampled(rq_ras_cp)
    );

  // port rules
  a_p1_not_with_fix :
  assert property (@(posedge clk) disable iff (!rst_n) !(rq_ras_p1_valid && rq_ras_fix_valid))
  else $error("P1 write and fix of block %0d in one cycle", $sampled(rq_ras_fix_id));

  a_tr_not_p1_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ras_tr_valid && rq_ras_p1_valid |-> rq_ras_tr_id != rq_ras_p1_id)
  else $error("block %0d trained and written by P1 in one cycle", $sampled(rq_ras_tr_id));

  a_tr_not_fix_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ras_tr_valid && rq_ras_fix_valid |-> rq_ras_tr_id != rq_ras_fix_id)
  else $error("block %0d trained and fixed in one cycle", $sampled(rq_ras_tr_id));

  a_fix_block_live :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ras_fix_valid |-> live[rq_ras_fix_id])
  else $error("fix of block %0d, which is not live", $sampled(rq_ras_fix_id));

  a_tr_block_live :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ras_tr_valid |-> live[rq_ras_tr_id])
  else $error("training of block %0d, which is not live", $sampled(rq_ras_tr_id));

  // references
  a_top_not_retired :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_top)
  else $error("top names the retired push of block %0d", $sampled(rq_ras_top[ID_W-1:0]));

  a_ckpt_not_retired :
  assert property (@(posedge clk) disable iff (!rst_n) stale_ckpt == '0)
  else $error("checkpoints %h name a retired push", $sampled(stale_ckpt));

  a_link_not_retired :
  assert property (@(posedge clk) disable iff (!rst_n) stale_link == '0)
  else $error("links %h name a retired push", $sampled(stale_link));

  // In order, every older action is already in the committed stack when a
  // block trains, so its checkpoint must be the committed top.
  a_tr_ckpt_committed :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ras_tr_valid |-> tr_ckpt == stack_ref(
      rq_ras_cp
  ))
  else
    $error(
        "block %0d trains with checkpoint %h, committed top is %0d",
        $sampled(
            rq_ras_tr_id
        ),
        $sampled(
            tr_ckpt
        ),
        $sampled(
            rq_ras_cp
        )
    );

  a_tr_link_push :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ras_tr_valid && tr_op == RQ_FE_RAS_PUSH |-> tr_link == stack_ref(
      rq_ras_cp
  ))
  else $error("push of block %0d trains with link %h", $sampled(rq_ras_tr_id), $sampled(tr_link));

  a_tr_link_poppush :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ras_tr_valid && tr_op == RQ_FE_RAS_POPPUSH |-> tr_link == stack_ref(
      rq_ras_cp - 1'b1
  ))
  else
    $error(
        "pop then push of block %0d trains with link %h", $sampled(rq_ras_tr_id), $sampled(tr_link)
    );

  // against the ideal stack
  a_top_ideal :
  assert property (@(posedge clk) disable iff (!rst_n) top_checked |-> rq_ras_top_addr == ideal_addr(
      ideal_top
  ))
  else
    $error(
        "top %h after %s, ideal top %h at depth %0d",
        $sampled(rq_ras_top_addr),
        $sampled(fixed) ? "a fix" : "P1",
        $sampled(ideal_addr(ideal_top)),
        $sampled(ideal_top.depth)
    );

  a_top_intact :
  assert property (@(posedge clk) disable iff (!rst_n)
      intact |-> rq_ras_top_addr == slots_top.addr[slots_top.depth[POS_W-1:0]])
  else
    $error(
        "top %h, slot %0d written at level %0d holds %h",
        $sampled(rq_ras_top_addr),
        $sampled(slots_top.depth[POS_W-1:0]),
        $sampled(slots_top.depth),
        $sampled(slots_top.addr[slots_top.depth[POS_W-1:0]])
    );

  a_ckpt_ideal :
  assert property (@(posedge clk) disable iff (!rst_n) rd_checked |-> rq_ras_rd_addr == ideal_addr(
      ideal_ckpt[rq_ras_rd_id]
  ))
  else
    $error(
        "checkpoint of block %0d reads %h, ideal %h",
        $sampled(rq_ras_rd_id),
        $sampled(rq_ras_rd_addr),
        $sampled(ideal_addr(ideal_ckpt[rq_ras_rd_id]))
    );

  // outputs
  a_top_addr_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rq_ras_top_addr))
  else $error("top address unknown");

endmodule

bind rq_fe_ras rq_fe_ras_chk #(
    .RAS_ENTRIES(RAS_ENTRIES),
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .PC_W(PC_W)
) u_ras_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_ras_top_addr(rq_ras_top_addr),
    .rq_ras_p1_valid(rq_ras_p1_valid),
    .rq_ras_p1_id(rq_ras_p1_id),
    .rq_ras_p1_op(rq_ras_p1_op),
    .rq_ras_p1_addr(rq_ras_p1_addr),
    .rq_ras_fix_valid(rq_ras_fix_valid),
    .rq_ras_fix_id(rq_ras_fix_id),
    .rq_ras_fix_op(rq_ras_fix_op),
    .rq_ras_fix_addr(rq_ras_fix_addr),
    .rq_ras_tr_valid(rq_ras_tr_valid),
    .rq_ras_tr_id(rq_ras_tr_id),
    .rq_ras_rd_id(rq_ras_rd_id),
    .rq_ras_rd_addr(rq_ras_rd_addr),
    .rq_ras_top(rq_ras_top_q),
    .rq_ras_cp(rq_ras_cp_q),
    .rq_ras_ckpt(rq_ras_ckpt_q),
    .rq_ras_link(rq_ras_link_q),
    .rq_ras_op(rq_ras_op_q)
);
