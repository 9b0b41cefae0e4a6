// Instruction queue rules: room, count, pointers and the decode port
module rq_fe_ibuf_chk #(
    parameter IBUF_ENTRIES = 16,
    parameter FTQ_ENTRIES = 32,
    parameter PC_W = 40
) (
    clk,
    rst_n,
    rq_ifu_ib_count,
    rq_ifu_ib_word,
    rq_ifu_ib_pc,
    rq_ifu_ib_id,
    rq_ifu_ib_end,
    rq_ifu_ib_taken,
    rq_ifu_ib_target,
    rq_ifu_ib_fault,
    rq_ibuf_clear,
    rq_ibuf_walk_active,
    rq_ibuf_count,
    rq_ibuf_head,
    rq_ibuf_tail,
    rq_fe_dec_valid,
    rq_fe_dec_ready,
    rq_fe_dec_word,
    rq_fe_dec_pc,
    rq_fe_dec_ftq_id,
    rq_fe_dec_pred_target,
    rq_fe_dec_fault,
    rq_fe_dec_block_end,
    rq_fe_dec_pred_taken,
    rq_fe_ev_ibuf_empty
);

  `include "rq_fe_defs.vh"

  localparam SLOTS = RQ_FE_SLOTS;
  localparam IDX_W = $clog2(IBUF_ENTRIES);
  localparam CNT_W = $clog2(IBUF_ENTRIES + 1);
  localparam VPC_W = PC_W - 2;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  // one instruction as fetch writes it: word, PC, id, end, taken, target, fault
  localparam ENTRY_W = RQ_FE_INSN_W + 2 * VPC_W + ID_W + 3;
  // one decode slot: the same fields with byte PCs
  localparam DEC_W = RQ_FE_INSN_W + 2 * PC_W + ID_W + 3;

  input logic clk;
  input logic rst_n;
  input logic [2:0] rq_ifu_ib_count;
  input logic [SLOTS*RQ_FE_INSN_W-1:0] rq_ifu_ib_word;
  input logic [SLOTS*VPC_W-1:0] rq_ifu_ib_pc;
  input logic [SLOTS*ID_W-1:0] rq_ifu_ib_id;
  input logic [SLOTS-1:0] rq_ifu_ib_end;
  input logic [SLOTS-1:0] rq_ifu_ib_taken;
  input logic [SLOTS*VPC_W-1:0] rq_ifu_ib_target;
  input logic [SLOTS-1:0] rq_ifu_ib_fault;
  input logic rq_ibuf_clear;
  input logic rq_ibuf_walk_active;
  input logic [CNT_W-1:0] rq_ibuf_count;
  input logic [IDX_W-1:0] rq_ibuf_head;
  input logic [IDX_W-1:0] rq_ibuf_tail;
  input logic [SLOTS-1:0] rq_fe_dec_valid;
  input logic rq_fe_dec_ready;
  input logic [SLOTS*RQ_FE_INSN_W-1:0] rq_fe_dec_word;
  input logic [SLOTS*PC_W-1:0] rq_fe_dec_pc;
  input logic [SLOTS*ID_W-1:0] rq_fe_dec_ftq_id;
  input logic [SLOTS*PC_W-1:0] rq_fe_dec_pred_target;
  input logic [SLOTS-1:0] rq_fe_dec_fault;
  input logic [SLOTS-1:0] rq_fe_dec_block_end;
  input logic [SLOTS-1:0] rq_fe_dec_pred_taken;
  input logic rq_fe_ev_ibuf_empty;

  int shown;
  int taken;
  int expect_count;
  int span;

  assign shown = rq_ibuf_count > SLOTS ? SLOTS : rq_ibuf_count;
  assign taken = rq_fe_dec_ready ? $countones(rq_fe_dec_valid) : 0;
  assign expect_count = rq_ibuf_clear ? 0 : rq_ibuf_count + rq_ifu_ib_count - taken;
  assign span = rq_ibuf_tail >= rq_ibuf_head ? rq_ibuf_tail - rq_ibuf_head :
      rq_ibuf_tail + IBUF_ENTRIES - rq_ibuf_head;

  // reset values
  a_reset_empty :
  assert property (@(posedge clk) !rst_n |-> rq_ibuf_count == '0 && rq_fe_dec_valid == '0 &&
      !rq_fe_ev_ibuf_empty)
  else $error("instruction queue not empty in reset");

  // count and pointers
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ibuf_count <= IBUF_ENTRIES)
  else $error("instruction queue count %0d", rq_ibuf_count);

  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ibuf_head < IBUF_ENTRIES && rq_ibuf_tail < IBUF_ENTRIES &&
      span == (rq_ibuf_count == IBUF_ENTRIES ? 0 : rq_ibuf_count))
  else
    $error(
        "instruction queue head %0d, tail %0d and count %0d disagree",
        rq_ibuf_head,
        rq_ibuf_tail,
        rq_ibuf_count
    );

  a_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 rq_ibuf_count == $past(expect_count))
  else $error("instruction queue count %0d, expected %0d", rq_ibuf_count, $past(expect_count));

  // write side
  a_write_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ifu_ib_count <= SLOTS && rq_ifu_ib_count <= IBUF_ENTRIES - rq_ibuf_count)
  else $error("write of %0d instructions with %0d held", rq_ifu_ib_count, rq_ibuf_count);

  a_no_write_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ibuf_clear |-> rq_ifu_ib_count == '0)
  else $error("queue written in a clear cycle");

  a_empty_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ibuf_walk_active |-> rq_ibuf_count == '0 && rq_ifu_ib_count == '0)
  else $error("instruction queue used during the walk");

  // decode port
  a_valid_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_fe_dec_valid inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111})
  else $error("decode valid %b not contiguous from slot 0", rq_fe_dec_valid);

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      rq_fe_dec_valid
  ) == (rq_ibuf_clear ? 0 : shown))
  else $error("decode shows %b with %0d held", rq_fe_dec_valid, rq_ibuf_count);

  a_taken_is_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rq_fe_dec_pred_taken & ~rq_fe_dec_block_end) == '0)
  else $error("decode slot predicted taken but not a block end");

  a_clear_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ibuf_clear |-> rq_fe_dec_valid == '0 ##1 rq_ibuf_count == '0)
  else $error("clear left instructions in the queue or at the port");

  a_empty_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_fe_ev_ibuf_empty == (!rq_ibuf_walk_active && !rq_fe_dec_valid[0]))
  else $error("queue-empty event %b with decode valid %b", rq_fe_ev_ibuf_empty, rq_fe_dec_valid);

  // Order of the queue as proved by the fe_ibuf tasks of formal/: decode
  // sees every instruction written once and in order until a clear, and an
  // empty slot shows zeros. A shadow queue of the written instructions gives
  // the order.
  logic [ENTRY_W-1:0] shadow[IBUF_ENTRIES];
  int shadow_head;
  int shadow_held;
  int shadow_shown;
  int shadow_taken;
  logic [SLOTS-1:0] expect_valid;
  logic [SLOTS*DEC_W-1:0] expect_fields;
  logic [SLOTS*ENTRY_W-1:0] written;
  logic [SLOTS*DEC_W-1:0] shown_fields;

  function automatic int ring(input int position);
    ring = position % IBUF_ENTRIES;
  endfunction

  // A decode slot shows the fields with word PCs widened to byte PCs.
  function automatic logic [DEC_W-1:0] dec_view(input logic [ENTRY_W-1:0] value);
    logic [RQ_FE_INSN_W-1:0] word;
    logic [VPC_W-1:0] pc;
    logic [ID_W-1:0] id;
    logic block_end;
    logic taken_bit;
    logic [VPC_W-1:0] target;
    logic fault;
    {word, pc, id, block_end, taken_bit, target, fault} = value;
    dec_view = {word, pc, 2'b00, id, block_end, taken_bit, target, 2'b00, fault};
  endfunction

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      written[slot*ENTRY_W+:ENTRY_W] = {
        rq_ifu_ib_word[slot*RQ_FE_INSN_W+:RQ_FE_INSN_W],
        rq_ifu_ib_pc[slot*VPC_W+:VPC_W],
        rq_ifu_ib_id[slot*ID_W+:ID_W],
        rq_ifu_ib_end[slot],
        rq_ifu_ib_taken[slot],
        rq_ifu_ib_target[slot*VPC_W+:VPC_W],
        rq_ifu_ib_fault[slot]
      };
      shown_fields[slot*DEC_W+:DEC_W] = {
        rq_fe_dec_word[slot*RQ_FE_INSN_W+:RQ_FE_INSN_W],
        rq_fe_dec_pc[slot*PC_W+:PC_W],
        rq_fe_dec_ftq_id[slot*ID_W+:ID_W],
        rq_fe_dec_block_end[slot],
        rq_fe_dec_pred_taken[slot],
        rq_fe_dec_pred_target[slot*PC_W+:PC_W],
        rq_fe_dec_fault[slot]
      };
    end
  end

  assign shadow_shown = shadow_held > SLOTS ? SLOTS : shadow_held;
  assign shadow_taken = rq_fe_dec_ready && !rq_ibuf_clear ? shadow_shown : 0;

  always_comb begin
    expect_valid  = '0;
    expect_fields = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (!rq_ibuf_clear && slot < shadow_held) begin
        expect_valid[slot] = 1'b1;
        expect_fields[slot*DEC_W+:DEC_W] = dec_view(shadow[ring(shadow_head+slot)]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_head <= 0;
      shadow_held <= 0;
    end else if (rq_ibuf_clear) begin
      shadow_head <= 0;
      shadow_held <= 0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot < rq_ifu_ib_count) begin
          shadow[ring(shadow_head+shadow_held+slot)] <= written[slot*ENTRY_W+:ENTRY_W];
        end
      end
      shadow_head <= ring(shadow_head + shadow_taken);
      shadow_held <= shadow_held + int'(rq_ifu_ib_count) - shadow_taken;
    end
  end

  a_decode_order :
  assert property (@(posedge clk) disable iff (!rst_n) shown_fields == expect_fields)
  else $error("decode shows %h, expected %h", $sampled(shown_fields), $sampled(expect_fields));

  a_decode_shown :
  assert property (@(posedge clk) disable iff (!rst_n) rq_fe_dec_valid == expect_valid)
  else
    $error(
        "decode valid %b with %0d instructions held",
        $sampled(
            rq_fe_dec_valid
        ),
        $sampled(
            shadow_held
        )
    );

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      shadow_held <= IBUF_ENTRIES && int'(rq_ibuf_count) == shadow_held)
  else
    $error(
        "instruction queue count %0d with %0d instructions written and not taken",
        $sampled(
            rq_ibuf_count
        ),
        $sampled(
            shadow_held
        )
    );

  // how often the order checks met each event
  int written_count = 0;
  int taken_count = 0;
  int cleared_count = 0;
  int stalled_count = 0;
  int full_count = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      written_count <= written_count + int'(rq_ifu_ib_count);
      taken_count <= taken_count + shadow_taken;
      cleared_count <= cleared_count + (rq_ibuf_clear ? shadow_held : 0);
      stalled_count <= stalled_count + int'(!rq_fe_dec_ready && shadow_held != 0);
      full_count <= full_count + int'(shadow_held == IBUF_ENTRIES);
    end
  end

  final
    $display(
        "ORDER ibuf written %0d taken %0d cleared %0d stalled_cycles %0d full_cycles %0d",
        written_count,
        taken_count,
        cleared_count,
        stalled_count,
        full_count
    );

endmodule

bind rq_fe_ibuf rq_fe_ibuf_chk #(
    .IBUF_ENTRIES(IBUF_ENTRIES),
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .PC_W(PC_W)
) u_ibuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_ifu_ib_count(rq_ifu_ib_count),
    .rq_ifu_ib_word(rq_ifu_ib_word),
    .rq_ifu_ib_pc(rq_ifu_ib_pc),
    .rq_ifu_ib_id(rq_ifu_ib_id),
    .rq_ifu_ib_end(rq_ifu_ib_end),
    .rq_ifu_ib_taken(rq_ifu_ib_taken),
    .rq_ifu_ib_target(rq_ifu_ib_target),
    .rq_ifu_ib_fault(rq_ifu_ib_fault),
    .rq_ibuf_clear(rq_ibuf_clear),
    .rq_ibuf_walk_active(rq_ibuf_walk_active),
    .rq_ibuf_count(rq_ibuf_count),
    .rq_ibuf_head(rq_ibuf_head_q),
    .rq_ibuf_tail(rq_ibuf_tail_q),
    .rq_fe_dec_valid(rq_fe_dec_valid),
    .rq_fe_dec_ready(rq_fe_dec_ready),
    .rq_fe_dec_word(rq_fe_dec_word),
    .rq_fe_dec_pc(rq_fe_dec_pc),
    .rq_fe_dec_ftq_id(rq_fe_dec_ftq_id),
    .rq_fe_dec_pred_target(rq_fe_dec_pred_target),
    .rq_fe_dec_fault(rq_fe_dec_fault),
    .rq_fe_dec_block_end(rq_fe_dec_block_end),
    .rq_fe_dec_pred_taken(rq_fe_dec_pred_taken),
    .rq_fe_ev_ibuf_empty(rq_fe_ev_ibuf_empty)
);
