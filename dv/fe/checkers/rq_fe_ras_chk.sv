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
    rq_ras_fix_valid,
    rq_ras_fix_id,
    rq_ras_tr_valid,
    rq_ras_tr_id,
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
  input logic rq_ras_fix_valid;
  input logic [ID_W-1:0] rq_ras_fix_id;
  input logic rq_ras_tr_valid;
  input logic [ID_W-1:0] rq_ras_tr_id;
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
    .rq_ras_fix_valid(rq_ras_fix_valid),
    .rq_ras_fix_id(rq_ras_fix_id),
    .rq_ras_tr_valid(rq_ras_tr_valid),
    .rq_ras_tr_id(rq_ras_tr_id),
    .rq_ras_top(rq_ras_top_q),
    .rq_ras_cp(rq_ras_cp_q),
    .rq_ras_ckpt(rq_ras_ckpt_q),
    .rq_ras_link(rq_ras_link_q),
    .rq_ras_op(rq_ras_op_q)
);
