// Instruction queue order: decode sees every written instruction once, in order
module rq_fe_ibuf_order_chk #(
    parameter IBUF_ENTRIES = 8,
    parameter FTQ_ENTRIES = 4,
    parameter PC_W = 8,
    parameter SEQ_W = 5
) (
    clk,
    rst_n,
    rq_ifu_ib_count,
    rq_ibuf_clear,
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
    rq_ibuf_head,
    rq_ibuf_tail,
    entry_word,
    entry_pc,
    entry_id,
    entry_end,
    entry_taken,
    entry_target,
    entry_fault,
    write_word,
    write_pc,
    write_id,
    write_end,
    write_taken,
    write_target,
    write_fault,
    held
);

  `include "rq_fe_defs.vh"

  localparam N = IBUF_ENTRIES;
  localparam VPC_W = PC_W - 2;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam INSN_W = RQ_FE_INSN_W;
  localparam IDX_W = $clog2(N);
  localparam CNT_W = $clog2(N + 1);

  input wire clk;
  input wire rst_n;
  input wire [2:0] rq_ifu_ib_count;
  input wire rq_ibuf_clear;
  input wire [CNT_W-1:0] rq_ibuf_count;
  input wire [SLOTS-1:0] rq_fe_dec_valid;
  input wire rq_fe_dec_ready;
  input wire [SLOTS*INSN_W-1:0] rq_fe_dec_word;
  input wire [SLOTS*PC_W-1:0] rq_fe_dec_pc;
  input wire [SLOTS*ID_W-1:0] rq_fe_dec_ftq_id;
  input wire [SLOTS-1:0] rq_fe_dec_block_end;
  input wire [SLOTS-1:0] rq_fe_dec_pred_taken;
  input wire [SLOTS*PC_W-1:0] rq_fe_dec_pred_target;
  input wire [SLOTS-1:0] rq_fe_dec_fault;
  input wire [IDX_W-1:0] rq_ibuf_head;
  input wire [IDX_W-1:0] rq_ibuf_tail;
  input wire [N*INSN_W-1:0] entry_word;
  input wire [N*VPC_W-1:0] entry_pc;
  input wire [N*ID_W-1:0] entry_id;
  input wire [N-1:0] entry_end;
  input wire [N-1:0] entry_taken;
  input wire [N*VPC_W-1:0] entry_target;
  input wire [N-1:0] entry_fault;
  output reg [SLOTS*INSN_W-1:0] write_word;
  output reg [SLOTS*VPC_W-1:0] write_pc;
  output reg [SLOTS*ID_W-1:0] write_id;
  output reg [SLOTS-1:0] write_end;
  output reg [SLOTS-1:0] write_taken;
  output reg [SLOTS*VPC_W-1:0] write_target;
  output reg [SLOTS-1:0] write_fault;
  output wire [SEQ_W-1:0] held;

  // Every field of an instruction is a different function of its sequence
  // number, so a field taken from the wrong entry or slot shows.
  function automatic [INSN_W-1:0] seq_word;
    input [SEQ_W-1:0] value;
    seq_word = {~value, {(INSN_W - 2 * SEQ_W) {1'b0}}, value};
  endfunction

  function automatic [VPC_W-1:0] seq_pc;
    input [SEQ_W-1:0] value;
    seq_pc = VPC_W'(value) ^ {VPC_W{1'b1}};
  endfunction

  function automatic [ID_W-1:0] seq_id;
    input [SEQ_W-1:0] value;
    seq_id = value[ID_W-1:0] ^ value[SEQ_W-1-:ID_W];
  endfunction

  function automatic seq_end;
    input [SEQ_W-1:0] value;
    seq_end = value[0];
  endfunction

  function automatic seq_taken;
    input [SEQ_W-1:0] value;
    seq_taken = value[0] & value[1];
  endfunction

  function automatic [VPC_W-1:0] seq_target;
    input [SEQ_W-1:0] value;
    seq_target = VPC_W'({value, value});
  endfunction

  function automatic seq_fault;
    input [SEQ_W-1:0] value;
    seq_fault = value[2];
  endfunction

  // an instruction as an entry holds it and as decode shows it
  localparam ENTRY_W = INSN_W + 2 * VPC_W + ID_W + 3;
  localparam VIEW_W = INSN_W + 2 * PC_W + ID_W + 3;

  function automatic [ENTRY_W-1:0] seq_entry;
    input [SEQ_W-1:0] value;
    seq_entry = {
      seq_word(value),
      seq_pc(value),
      seq_id(value),
      seq_end(value),
      seq_taken(value),
      seq_target(value),
      seq_fault(value)
    };
  endfunction

  function automatic [VIEW_W-1:0] seq_view;
    input [SEQ_W-1:0] value;
    seq_view = {
      seq_word(value),
      seq_pc(value),
      2'b00,
      seq_id(value),
      seq_end(value),
      seq_taken(value),
      seq_target(value),
      2'b00,
      seq_fault(value)
    };
  endfunction

  // sequence numbers of the next instruction written and the next one decode
  // should see
  reg [SEQ_W-1:0] wr_seq_q;
  reg [SEQ_W-1:0] rd_seq_q;
  assign held = wr_seq_q - rd_seq_q;

  wire [2:0] shown = held > SLOTS ? 3'd4 : held[2:0];
  wire [2:0] taken = rq_fe_dec_ready && !rq_ibuf_clear ? shown : 3'd0;

  // A clear drops every instruction held, and fetch writes nothing with it.
  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      wr_seq_q <= {SEQ_W{1'b0}};
      rd_seq_q <= {SEQ_W{1'b0}};
    end else begin
      wr_seq_q <= wr_seq_q + rq_ifu_ib_count;
      if (rq_ibuf_clear) rd_seq_q <= wr_seq_q + rq_ifu_ib_count;
      else rd_seq_q <= rd_seq_q + taken;
    end

  // the next four instructions for fetch to write
  always @*
    for (int i = 0; i < SLOTS; i++) begin
      write_word[i*INSN_W+:INSN_W] = seq_word(wr_seq_q + SEQ_W'(i));
      write_pc[i*VPC_W+:VPC_W] = seq_pc(wr_seq_q + SEQ_W'(i));
      write_id[i*ID_W+:ID_W] = seq_id(wr_seq_q + SEQ_W'(i));
      write_end[i] = seq_end(wr_seq_q + SEQ_W'(i));
      write_taken[i] = seq_taken(wr_seq_q + SEQ_W'(i));
      write_target[i*VPC_W+:VPC_W] = seq_target(wr_seq_q + SEQ_W'(i));
      write_fault[i] = seq_fault(wr_seq_q + SEQ_W'(i));
    end

  // decode port: the next instructions in order, and zeros in empty slots
  reg [VIEW_W-1:0] view;
  reg port_ok;
  always @* begin
    port_ok = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      view = {
        rq_fe_dec_word[i*INSN_W+:INSN_W],
        rq_fe_dec_pc[i*PC_W+:PC_W],
        rq_fe_dec_ftq_id[i*ID_W+:ID_W],
        rq_fe_dec_block_end[i],
        rq_fe_dec_pred_taken[i],
        rq_fe_dec_pred_target[i*PC_W+:PC_W],
        rq_fe_dec_fault[i]
      };
      if (view != (rq_fe_dec_valid[i] ? seq_view(rd_seq_q + SEQ_W'(i)) : {VIEW_W{1'b0}}))
        port_ok = 1'b0;
    end
  end

  // every instruction held is shown once it is among the oldest four
  wire [3:0] expect_valid = rq_ibuf_clear ? 4'b0000 : (4'b0001 << shown) - 1'b1;

  // Proof aid: entries from the head hold the instructions not yet taken,
  // and the tail is the head plus the count round the ring.
  reg [IDX_W:0] position;
  reg [IDX_W-1:0] entry;
  reg [ENTRY_W-1:0] held_entry;
  reg entries_ok;
  always @* begin
    position = {1'b0, rq_ibuf_head} + held[IDX_W:0];
    if (position >= N) position = position - N;
    entries_ok = rq_ibuf_head < N && rq_ibuf_tail < N && position[IDX_W-1:0] == rq_ibuf_tail;
    for (int i = 0; i < N; i++) begin
      position = {1'b0, rq_ibuf_head} + (IDX_W + 1)'(i);
      if (position >= N) position = position - N;
      entry = position[IDX_W-1:0];
      held_entry = {
        entry_word[entry*INSN_W+:INSN_W],
        entry_pc[entry*VPC_W+:VPC_W],
        entry_id[entry*ID_W+:ID_W],
        entry_end[entry],
        entry_taken[entry],
        entry_target[entry*VPC_W+:VPC_W],
        entry_fault[entry]
      };
      if (i < held && held_entry != seq_entry(rd_seq_q + SEQ_W'(i))) entries_ok = 1'b0;
    end
  end

  // The queue is read by the Verilog frontend here, which takes immediate
  // assertions only.
  always @*
    if (rst_n) begin
      decode_order : assert (port_ok);
      decode_shown : assert (rq_fe_dec_valid == expect_valid);
      held_count : assert (held <= N && rq_ibuf_count == held[CNT_W-1:0]);
      held_entries : assert (entries_ok);
    end

  // corners the proof must reach
  always @*
    if (rst_n) begin
      full_held : cover (held == N && !rq_fe_dec_ready);
      wrapped_take : cover (taken == SLOTS && rq_ibuf_head > N - SLOTS);
      clear_full : cover (rq_ibuf_clear && held > SLOTS);
    end

endmodule
