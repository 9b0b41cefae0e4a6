// Instruction queue with free writes, clears and decode ready
module fe_ibuf_harness #(
    parameter IBUF_ENTRIES = 8,
    parameter FTQ_ENTRIES = 4,
    parameter PC_W = 8,
    parameter SEQ_W = 5
) (
    input wire clk,
    input wire [2:0] rq_ifu_ib_count,
    input wire [4*32-1:0] spare_word,
    input wire [4*(PC_W-2)-1:0] spare_pc,
    input wire [4*$clog2(FTQ_ENTRIES)-1:0] spare_id,
    input wire [3:0] spare_end,
    input wire [3:0] spare_taken,
    input wire [4*(PC_W-2)-1:0] spare_target,
    input wire [3:0] spare_fault,
    input wire rq_ibuf_clear,
    input wire rq_fe_dec_ready
);

  `include "rq_fe_defs.vh"

  localparam N = IBUF_ENTRIES;
  localparam VPC_W = PC_W - 2;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam INSN_W = RQ_FE_INSN_W;
  localparam CNT_W = $clog2(N + 1);

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire [SLOTS*INSN_W-1:0] write_word;
  wire [SLOTS*VPC_W-1:0] write_pc;
  wire [SLOTS*ID_W-1:0] write_id;
  wire [SLOTS-1:0] write_end;
  wire [SLOTS-1:0] write_taken;
  wire [SLOTS*VPC_W-1:0] write_target;
  wire [SLOTS-1:0] write_fault;
  wire [SEQ_W-1:0] held;

  // Slots below the count carry the next sequence numbers and the others
  // anything at all.
  reg [SLOTS*INSN_W-1:0] rq_ifu_ib_word;
  reg [SLOTS*VPC_W-1:0] rq_ifu_ib_pc;
  reg [SLOTS*ID_W-1:0] rq_ifu_ib_id;
  reg [SLOTS-1:0] rq_ifu_ib_end;
  reg [SLOTS-1:0] rq_ifu_ib_taken;
  reg [SLOTS*VPC_W-1:0] rq_ifu_ib_target;
  reg [SLOTS-1:0] rq_ifu_ib_fault;
  always @*
    for (int i = 0; i < SLOTS; i++)
      if (i < rq_ifu_ib_count) begin
        rq_ifu_ib_word[i*INSN_W+:INSN_W] = write_word[i*INSN_W+:INSN_W];
        rq_ifu_ib_pc[i*VPC_W+:VPC_W] = write_pc[i*VPC_W+:VPC_W];
        rq_ifu_ib_id[i*ID_W+:ID_W] = write_id[i*ID_W+:ID_W];
        rq_ifu_ib_end[i] = write_end[i];
        rq_ifu_ib_taken[i] = write_taken[i];
        rq_ifu_ib_target[i*VPC_W+:VPC_W] = write_target[i*VPC_W+:VPC_W];
        rq_ifu_ib_fault[i] = write_fault[i];
      end else begin
        rq_ifu_ib_word[i*INSN_W+:INSN_W] = spare_word[i*INSN_W+:INSN_W];
        rq_ifu_ib_pc[i*VPC_W+:VPC_W] = spare_pc[i*VPC_W+:VPC_W];
        rq_ifu_ib_id[i*ID_W+:ID_W] = spare_id[i*ID_W+:ID_W];
        rq_ifu_ib_end[i] = spare_end[i];
        rq_ifu_ib_taken[i] = spare_taken[i];
        rq_ifu_ib_target[i*VPC_W+:VPC_W] = spare_target[i*VPC_W+:VPC_W];
        rq_ifu_ib_fault[i] = spare_fault[i];
      end

  wire [CNT_W-1:0] rq_ibuf_count;
  wire [SLOTS-1:0] rq_fe_dec_valid;
  wire [SLOTS*INSN_W-1:0] rq_fe_dec_word;
  wire [SLOTS*PC_W-1:0] rq_fe_dec_pc;
  wire [SLOTS*ID_W-1:0] rq_fe_dec_ftq_id;
  wire [SLOTS-1:0] rq_fe_dec_block_end;
  wire [SLOTS-1:0] rq_fe_dec_pred_taken;
  wire [SLOTS*PC_W-1:0] rq_fe_dec_pred_target;
  wire [SLOTS-1:0] rq_fe_dec_fault;
  wire rq_fe_ev_ibuf_empty;

  // The walk only gates the empty event, so it is left low.
  rq_fe_ibuf #(
      .IBUF_ENTRIES(IBUF_ENTRIES),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .PC_W(PC_W)
  ) u_ibuf (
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
      .rq_ibuf_walk_active(1'b0),
      .rq_ibuf_count(rq_ibuf_count),
      .rq_fe_dec_valid(rq_fe_dec_valid),
      .rq_fe_dec_ready(rq_fe_dec_ready),
      .rq_fe_dec_word(rq_fe_dec_word),
      .rq_fe_dec_pc(rq_fe_dec_pc),
      .rq_fe_dec_ftq_id(rq_fe_dec_ftq_id),
      .rq_fe_dec_block_end(rq_fe_dec_block_end),
      .rq_fe_dec_pred_taken(rq_fe_dec_pred_taken),
      .rq_fe_dec_pred_target(rq_fe_dec_pred_target),
      .rq_fe_dec_fault(rq_fe_dec_fault),
      .rq_fe_ev_ibuf_empty(rq_fe_ev_ibuf_empty)
  );

  rq_fe_ibuf_order_chk #(
      .IBUF_ENTRIES(IBUF_ENTRIES),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .PC_W(PC_W),
      .SEQ_W(SEQ_W)
  ) chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ifu_ib_count(rq_ifu_ib_count),
      .rq_ibuf_clear(rq_ibuf_clear),
      .rq_ibuf_count(rq_ibuf_count),
      .rq_fe_dec_valid(rq_fe_dec_valid),
      .rq_fe_dec_ready(rq_fe_dec_ready),
      .rq_fe_dec_word(rq_fe_dec_word),
      .rq_fe_dec_pc(rq_fe_dec_pc),
      .rq_fe_dec_ftq_id(rq_fe_dec_ftq_id),
      .rq_fe_dec_block_end(rq_fe_dec_block_end),
      .rq_fe_dec_pred_taken(rq_fe_dec_pred_taken),
      .rq_fe_dec_pred_target(rq_fe_dec_pred_target),
      .rq_fe_dec_fault(rq_fe_dec_fault),
      // the queue's registers, connected by the proof script after flatten
      .rq_ibuf_head(),
      .rq_ibuf_tail(),
      .entry_word(),
      .entry_pc(),
      .entry_id(),
      .entry_end(),
      .entry_taken(),
      .entry_target(),
      .entry_fault(),
      .write_word(write_word),
      .write_pc(write_pc),
      .write_id(write_id),
      .write_end(write_end),
      .write_taken(write_taken),
      .write_target(write_target),
      .write_fault(write_fault),
      .held(held)
  );

  // Fetch writes at most a chunk, only into free entries and never in a
  // clear cycle.
  wire write_ok = rq_ifu_ib_count <= SLOTS && rq_ifu_ib_count <= N - held &&
      !(rq_ibuf_clear && rq_ifu_ib_count != 3'd0);

  always @* if (rst_n) assume (write_ok);

endmodule
