// FTQ pointer order and training of every surviving block exactly once
module rq_fe_ftq_order_chk #(
    parameter FTQ_ENTRIES = 4,
    parameter SEQ_W = 4
) (
    clk,
    rst_n,
    rq_ftq_p1_valid,
    p1_slot,
    p1_seq,
    rq_ftq_fetch_adv,
    rq_ftq_fetch_rewind,
    rq_ftq_fetch_rewind_id,
    rq_bpu_fix_valid,
    rq_bpu_fix_flush,
    rq_bpu_fix_id,
    rq_bpu_fix_slot,
    rq_ftq_commit,
    rq_ftq_tr_pop,
    rq_ftq_wr_id,
    rq_ftq_count,
    rq_ftq_fetch_valid,
    rq_ftq_fetch_id,
    rq_ftq_tr_valid,
    rq_ftq_tr_id,
    tr_slot,
    tr_seq,
    rq_ftq_predict,
    rq_ftq_fetch,
    rq_ftq_prefetch,
    rq_ftq_commit_ptr,
    rq_ftq_train,
    entry_slot,
    entry_seq,
    predict_q,
    fetch_q,
    commit_q,
    train_q
);

  `include "rq_fe_defs.vh"

  localparam N = FTQ_ENTRIES;
  localparam ID_W = $clog2(N);
  localparam PTR_W = ID_W + 1;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam CMT_W = RQ_FE_CMT_W;

  input wire clk;
  input wire rst_n;
  input wire rq_ftq_p1_valid;
  input wire [SLOT_W-1:0] p1_slot;
  input wire [SEQ_W-1:0] p1_seq;
  input wire rq_ftq_fetch_adv;
  input wire rq_ftq_fetch_rewind;
  input wire [ID_W-1:0] rq_ftq_fetch_rewind_id;
  input wire rq_bpu_fix_valid;
  input wire rq_bpu_fix_flush;
  input wire [ID_W-1:0] rq_bpu_fix_id;
  input wire [SLOT_W-1:0] rq_bpu_fix_slot;
  input wire [CMT_W-1:0] rq_ftq_commit;
  input wire rq_ftq_tr_pop;
  input wire [ID_W-1:0] rq_ftq_wr_id;
  input wire [PTR_W-1:0] rq_ftq_count;
  input wire rq_ftq_fetch_valid;
  input wire [ID_W-1:0] rq_ftq_fetch_id;
  input wire rq_ftq_tr_valid;
  input wire [ID_W-1:0] rq_ftq_tr_id;
  input wire [SLOT_W-1:0] tr_slot;
  input wire [SEQ_W-1:0] tr_seq;
  input wire [PTR_W-1:0] rq_ftq_predict;
  input wire [PTR_W-1:0] rq_ftq_fetch;
  input wire [PTR_W-1:0] rq_ftq_prefetch;
  input wire [PTR_W-1:0] rq_ftq_commit_ptr;
  input wire [PTR_W-1:0] rq_ftq_train;
  input wire [N*SLOT_W-1:0] entry_slot;
  input wire [N*SEQ_W-1:0] entry_seq;
  output reg [PTR_W-1:0] predict_q;
  output reg [PTR_W-1:0] fetch_q;
  output reg [PTR_W-1:0] commit_q;
  output reg [PTR_W-1:0] train_q;

  // the blocks as the interface numbers them
  reg [N*SLOT_W-1:0] slot_q;
  reg [N*SEQ_W-1:0] seq_q;

  wire write = rq_ftq_p1_valid && !rq_bpu_fix_valid;
  wire [ID_W-1:0] fix_offset = rq_bpu_fix_id - train_q[ID_W-1:0];
  wire [PTR_W-1:0] fix_ptr = train_q + {1'b0, fix_offset};
  wire fix_drop = rq_bpu_fix_flush && rq_bpu_fix_slot == slot_q[rq_bpu_fix_id*SLOT_W+:SLOT_W];
  wire [PTR_W-1:0] fix_next = fix_drop ? fix_ptr : fix_ptr + 1'b1;
  wire [ID_W-1:0] rewind_offset = rq_ftq_fetch_rewind_id - train_q[ID_W-1:0];
  wire [PTR_W-1:0] rewind_ptr = train_q + {1'b0, rewind_offset};
  wire [PTR_W-1:0] commit_count = {{(PTR_W - CMT_W) {1'b0}}, rq_ftq_commit};

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      predict_q <= {PTR_W{1'b0}};
      fetch_q   <= {PTR_W{1'b0}};
      commit_q  <= {PTR_W{1'b0}};
      train_q   <= {PTR_W{1'b0}};
    end else begin
      if (rq_bpu_fix_valid) begin
        predict_q <= fix_next;
        fetch_q   <= fix_next;
      end else begin
        predict_q <= predict_q + write;
        if (rq_ftq_fetch_rewind) fetch_q <= rewind_ptr;
        else fetch_q <= fetch_q + rq_ftq_fetch_adv;
      end
      if (rq_bpu_fix_valid && rq_bpu_fix_flush) commit_q <= fix_next;
      else commit_q <= commit_q + commit_count;
      train_q <= train_q + rq_ftq_tr_pop;
    end

  always @(posedge clk)
    if (write) begin
      slot_q[predict_q[ID_W-1:0]*SLOT_W+:SLOT_W] <= p1_slot;
      seq_q[predict_q[ID_W-1:0]*SEQ_W+:SEQ_W] <= p1_seq;
    end

  // distances from the train pointer
  wire [PTR_W-1:0] live = predict_q - train_q;
  wire [PTR_W-1:0] committed = commit_q - train_q;
  wire [PTR_W-1:0] fetched = fetch_q - train_q;

  wire [PTR_W-1:0] unit_live = rq_ftq_predict - rq_ftq_train;
  wire [PTR_W-1:0] unit_committed = rq_ftq_commit_ptr - rq_ftq_train;
  wire [PTR_W-1:0] unit_fetched = rq_ftq_fetch - rq_ftq_train;
  wire [PTR_W-1:0] unit_prefetched = rq_ftq_prefetch - rq_ftq_train;

  wire order_ok = unit_live <= N && unit_committed <= unit_fetched &&
      unit_fetched <= unit_prefetched && unit_prefetched <= unit_live && rq_ftq_count == unit_live;

  pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  // The unit follows the interface's id rule, so it writes the next block
  // into a free entry and truncates exactly the blocks a fix drops.
  wire model_ok = live <= N && committed <= fetched && fetched <= live &&
      rq_ftq_predict == predict_q && rq_ftq_commit_ptr == commit_q && rq_ftq_train == train_q &&
      rq_ftq_fetch == fetch_q && rq_ftq_wr_id == predict_q[ID_W-1:0] &&
      rq_ftq_fetch_valid == (fetch_q != predict_q) && rq_ftq_fetch_id == fetch_q[ID_W-1:0];

  model_match :
  assert property (@(posedge clk) disable iff (!rst_n) model_ok);

  // A block is trained when it is the oldest live block and committed, and
  // the entry read is the one written for it. The pop then retires it.
  wire [ID_W-1:0] oldest = train_q[ID_W-1:0];
  wire train_ok = rq_ftq_tr_valid == (commit_q != train_q) && (!rq_ftq_tr_valid ||
      (rq_ftq_tr_id == oldest && tr_seq == seq_q[oldest*SEQ_W+:SEQ_W] &&
      tr_slot == slot_q[oldest*SLOT_W+:SLOT_W]));

  train_once :
  assert property (@(posedge clk) disable iff (!rst_n) train_ok);

  // Proof aid: every live entry of the unit holds its block's start slot and
  // sequence number.
  reg entries_ok;
  reg [ID_W-1:0] offset;
  always @* begin
    entries_ok = 1'b1;
    for (int e = 0; e < N; e++) begin
      offset = e[ID_W-1:0] - train_q[ID_W-1:0];
      if ({1'b0, offset} < live && (entry_slot[e*SLOT_W+:SLOT_W] != slot_q[e*SLOT_W+:SLOT_W] ||
          entry_seq[e*SEQ_W+:SEQ_W] != seq_q[e*SEQ_W+:SEQ_W]))
        entries_ok = 1'b0;
    end
  end

  live_entries :
  assert property (@(posedge clk) disable iff (!rst_n) entries_ok);

endmodule
