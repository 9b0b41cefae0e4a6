// Instruction queue between fetch and decode.
// A circular queue of flops that takes up to four instructions a cycle from
// fetch at its tail and presents the oldest four at the decode port. Decode
// ready takes the whole bundle, and fetch asks for a chunk only with room for
// it, so neither side is ever refused. The decode port is driven from the
// queue registers alone.
module rq_fe_ibuf (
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
    rq_fe_dec_valid,
    rq_fe_dec_ready,
    rq_fe_dec_word,
    rq_fe_dec_pc,
    rq_fe_dec_ftq_id,
    rq_fe_dec_block_end,
    rq_fe_dec_pred_taken,
    rq_fe_dec_pred_target,
    rq_fe_dec_fault,
    rq_fe_ev_ibuf_empty
);

  `include "rq_fe_defs.vh"

  parameter IBUF_ENTRIES = 16;
  parameter FTQ_ENTRIES = 32;
  parameter PC_W = 40;

  localparam VPC_W = PC_W - 2;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam INSN_W = RQ_FE_INSN_W;
  localparam IDX_W = $clog2(IBUF_ENTRIES);
  localparam CNT_W = $clog2(IBUF_ENTRIES + 1);
  localparam IB_CNT_W = 3;

  localparam [IDX_W:0] ENTRIES = IBUF_ENTRIES[IDX_W:0];
  localparam [CNT_W-1:0] BUNDLE = SLOTS;

  input wire clk;
  input wire rst_n;

  // fetch write
  input wire [IB_CNT_W-1:0] rq_ifu_ib_count;
  input wire [SLOTS*INSN_W-1:0] rq_ifu_ib_word;
  input wire [SLOTS*VPC_W-1:0] rq_ifu_ib_pc;
  input wire [SLOTS*ID_W-1:0] rq_ifu_ib_id;
  input wire [SLOTS-1:0] rq_ifu_ib_end;
  input wire [SLOTS-1:0] rq_ifu_ib_taken;
  input wire [SLOTS*VPC_W-1:0] rq_ifu_ib_target;
  input wire [SLOTS-1:0] rq_ifu_ib_fault;

  // control
  input wire rq_ibuf_clear;
  input wire rq_ibuf_walk_active;
  output wire [CNT_W-1:0] rq_ibuf_count;

  // decode port
  output reg [SLOTS-1:0] rq_fe_dec_valid;
  input wire rq_fe_dec_ready;
  output reg [SLOTS*INSN_W-1:0] rq_fe_dec_word;
  output reg [SLOTS*PC_W-1:0] rq_fe_dec_pc;
  output reg [SLOTS*ID_W-1:0] rq_fe_dec_ftq_id;
  output reg [SLOTS-1:0] rq_fe_dec_block_end;
  output reg [SLOTS-1:0] rq_fe_dec_pred_taken;
  output reg [SLOTS*PC_W-1:0] rq_fe_dec_pred_target;
  output reg [SLOTS-1:0] rq_fe_dec_fault;

  output wire rq_fe_ev_ibuf_empty;

  integer slot;
  integer entry;

  // Step a position round the ring. The entry count need not be a power of
  // two.
  function [IDX_W-1:0] rq_ibuf_step;
    input [IDX_W-1:0] position;
    input [IB_CNT_W-1:0] distance;
    reg [IDX_W:0] sum;
    begin
      sum = {1'b0, position} + {{(IDX_W + 1 - IB_CNT_W) {1'b0}}, distance};
      if (sum >= ENTRIES) begin
        sum = sum - ENTRIES;
      end
      rq_ibuf_step = sum[IDX_W-1:0];
    end
  endfunction

  // queue state
  reg [IDX_W-1:0] rq_ibuf_head_q;
  reg [IDX_W-1:0] rq_ibuf_tail_q;
  reg [CNT_W-1:0] rq_ibuf_count_q;

  reg [IBUF_ENTRIES*INSN_W-1:0] rq_ibuf_word_q;
  reg [IBUF_ENTRIES*VPC_W-1:0] rq_ibuf_pc_q;
  reg [IBUF_ENTRIES*ID_W-1:0] rq_ibuf_id_q;
  reg [IBUF_ENTRIES-1:0] rq_ibuf_end_q;
  reg [IBUF_ENTRIES-1:0] rq_ibuf_taken_q;
  reg [IBUF_ENTRIES*VPC_W-1:0] rq_ibuf_target_q;
  reg [IBUF_ENTRIES-1:0] rq_ibuf_fault_q;

  assign rq_ibuf_count = rq_ibuf_count_q;

  // decode port
  // A slot is valid below the count. Fields of an empty slot are forced to 0,
  // so the port never shows an entry that was not written.
  reg [IDX_W-1:0] rq_ibuf_rd_idx;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_ibuf_rd_idx = rq_ibuf_step(rq_ibuf_head_q, slot[IB_CNT_W-1:0]);
      rq_fe_dec_valid[slot] = ~rq_ibuf_clear & (rq_ibuf_count_q > slot[CNT_W-1:0]);
      rq_fe_dec_word[slot*INSN_W+:INSN_W] = {INSN_W{rq_fe_dec_valid[slot]}} &
          rq_ibuf_word_q[rq_ibuf_rd_idx*INSN_W+:INSN_W];
      rq_fe_dec_pc[slot*PC_W+:PC_W] = {PC_W{rq_fe_dec_valid[slot]}} &
          {rq_ibuf_pc_q[rq_ibuf_rd_idx*VPC_W+:VPC_W], 2'b00};
      rq_fe_dec_ftq_id[slot*ID_W+:ID_W] = {ID_W{rq_fe_dec_valid[slot]}} &
          rq_ibuf_id_q[rq_ibuf_rd_idx*ID_W+:ID_W];
      rq_fe_dec_block_end[slot] = rq_fe_dec_valid[slot] & rq_ibuf_end_q[rq_ibuf_rd_idx];
      rq_fe_dec_pred_taken[slot] = rq_fe_dec_valid[slot] & rq_ibuf_taken_q[rq_ibuf_rd_idx];
      rq_fe_dec_pred_target[slot*PC_W+:PC_W] = {PC_W{rq_fe_dec_valid[slot]}} &
          {rq_ibuf_target_q[rq_ibuf_rd_idx*VPC_W+:VPC_W], 2'b00};
      rq_fe_dec_fault[slot] = rq_fe_dec_valid[slot] & rq_ibuf_fault_q[rq_ibuf_rd_idx];
    end
  end

  assign rq_fe_ev_ibuf_empty = ~rq_ibuf_walk_active & ~rq_fe_dec_valid[0];

  // taken and written
  wire [IB_CNT_W-1:0] rq_ibuf_shown = (rq_ibuf_count_q > BUNDLE) ? SLOTS[IB_CNT_W-1:0] :
      rq_ibuf_count_q[IB_CNT_W-1:0];
  wire [IB_CNT_W-1:0] rq_ibuf_take = (rq_fe_dec_ready & ~rq_ibuf_clear) ? rq_ibuf_shown :
      {IB_CNT_W{1'b0}};
  wire [CNT_W-1:0] rq_ibuf_count_next = rq_ibuf_count_q +
      {{(CNT_W - IB_CNT_W) {1'b0}}, rq_ifu_ib_count} - {{(CNT_W - IB_CNT_W) {1'b0}}, rq_ibuf_take};

  // write select
  // Entry e takes write slot (e - tail) round the ring when that is below the
  // count, so the data select depends on the tail register alone.
  reg [IBUF_ENTRIES-1:0] rq_ibuf_wr_en;
  reg [IBUF_ENTRIES*2-1:0] rq_ibuf_wr_slot;
  reg [IDX_W:0] rq_ibuf_wr_dist;

  always @(*) begin
    for (entry = 0; entry < IBUF_ENTRIES; entry = entry + 1) begin
      if (entry[IDX_W-1:0] >= rq_ibuf_tail_q) begin
        rq_ibuf_wr_dist = {1'b0, entry[IDX_W-1:0]} - {1'b0, rq_ibuf_tail_q};
      end else begin
        rq_ibuf_wr_dist = {1'b0, entry[IDX_W-1:0]} + ENTRIES - {1'b0, rq_ibuf_tail_q};
      end
      rq_ibuf_wr_en[entry] = rq_ibuf_wr_dist < {{(IDX_W + 1 - IB_CNT_W) {1'b0}}, rq_ifu_ib_count};
      rq_ibuf_wr_slot[entry*2+:2] = rq_ibuf_wr_dist[1:0];
    end
  end

  // pointers and count
  // A clear empties the queue whatever is written in its cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ibuf_head_q  <= {IDX_W{1'b0}};
      rq_ibuf_tail_q  <= {IDX_W{1'b0}};
      rq_ibuf_count_q <= {CNT_W{1'b0}};
    end else if (rq_ibuf_clear) begin
      rq_ibuf_head_q  <= {IDX_W{1'b0}};
      rq_ibuf_tail_q  <= {IDX_W{1'b0}};
      rq_ibuf_count_q <= {CNT_W{1'b0}};
    end else begin
      rq_ibuf_head_q  <= rq_ibuf_step(rq_ibuf_head_q, rq_ibuf_take);
      rq_ibuf_tail_q  <= rq_ibuf_step(rq_ibuf_tail_q, rq_ifu_ib_count);
      rq_ibuf_count_q <= rq_ibuf_count_next;
    end
  end

  // entries
  always @(posedge clk) begin
    for (entry = 0; entry < IBUF_ENTRIES; entry = entry + 1) begin
      if (rq_ibuf_wr_en[entry]) begin
        rq_ibuf_word_q[entry*INSN_W+:INSN_W] <=
            rq_ifu_ib_word[rq_ibuf_wr_slot[entry*2+:2]*INSN_W+:INSN_W];
        rq_ibuf_pc_q[entry*VPC_W+:VPC_W] <= rq_ifu_ib_pc[rq_ibuf_wr_slot[entry*2+:2]*VPC_W+:VPC_W];
        rq_ibuf_id_q[entry*ID_W+:ID_W] <= rq_ifu_ib_id[rq_ibuf_wr_slot[entry*2+:2]*ID_W+:ID_W];
        rq_ibuf_end_q[entry] <= rq_ifu_ib_end[rq_ibuf_wr_slot[entry*2+:2]];
        rq_ibuf_taken_q[entry] <= rq_ifu_ib_taken[rq_ibuf_wr_slot[entry*2+:2]];
        rq_ibuf_target_q[entry*VPC_W+:VPC_W] <=
            rq_ifu_ib_target[rq_ibuf_wr_slot[entry*2+:2]*VPC_W+:VPC_W];
        rq_ibuf_fault_q[entry] <= rq_ifu_ib_fault[rq_ibuf_wr_slot[entry*2+:2]];
      end
    end
  end

endmodule
