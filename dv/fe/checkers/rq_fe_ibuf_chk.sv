// Instruction queue rules: room, count, pointers and the decode port
module rq_fe_ibuf_chk #(
    parameter IBUF_ENTRIES = 16
) (
    clk,
    rst_n,
    rq_ifu_ib_count,
    rq_ibuf_clear,
    rq_ibuf_walk_active,
    rq_ibuf_count,
    rq_ibuf_head,
    rq_ibuf_tail,
    rq_fe_dec_valid,
    rq_fe_dec_ready,
    rq_fe_dec_block_end,
    rq_fe_dec_pred_taken,
    rq_fe_ev_ibuf_empty
);

  `include "rq_fe_defs.vh"

  localparam SLOTS = RQ_FE_SLOTS;
  localparam IDX_W = $clog2(IBUF_ENTRIES);
  localparam CNT_W = $clog2(IBUF_ENTRIES + 1);

  input logic clk;
  input logic rst_n;
  input logic [2:0] rq_ifu_ib_count;
  input logic rq_ibuf_clear;
  input logic rq_ibuf_walk_active;
  input logic [CNT_W-1:0] rq_ibuf_count;
  input logic [IDX_W-1:0] rq_ibuf_head;
  input logic [IDX_W-1:0] rq_ibuf_tail;
  input logic [SLOTS-1:0] rq_fe_dec_valid;
  input logic rq_fe_dec_ready;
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

endmodule

bind rq_fe_ibuf rq_fe_ibuf_chk #(
    .IBUF_ENTRIES(IBUF_ENTRIES)
) u_ibuf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_ifu_ib_count(rq_ifu_ib_count),
    .rq_ibuf_clear(rq_ibuf_clear),
    .rq_ibuf_walk_active(rq_ibuf_walk_active),
    .rq_ibuf_count(rq_ibuf_count),
    .rq_ibuf_head(rq_ibuf_head_q),
    .rq_ibuf_tail(rq_ibuf_tail_q),
    .rq_fe_dec_valid(rq_fe_dec_valid),
    .rq_fe_dec_ready(rq_fe_dec_ready),
    .rq_fe_dec_block_end(rq_fe_dec_block_end),
    .rq_fe_dec_pred_taken(rq_fe_dec_pred_taken),
    .rq_fe_ev_ibuf_empty(rq_fe_ev_ibuf_empty)
);
