// Training sequencer of the branch prediction unit.
// The committed block at the FTQ's train pointer is taken into a register in
// the cycle it is freed, with its TAGE slots and outcomes, its recomputed
// array indices and tags, and its BTB write kind. In the next cycle (decide)
// a block that changes no array is applied at once, so such blocks train one
// a cycle. A block that changes an array waits for a read cycle, granted by
// the port arbiter, and is written and applied in the cycle after the read.
module rq_fe_bpu_train (
    clk,
    rst_n,
    rq_ftq_tr_valid,
    rq_ftq_tr_id,
    rq_ftq_tr_start,
    rq_ftq_tr_oor,
    rq_ftq_tr_pred_end,
    rq_ftq_tr_pred_taken,
    rq_ftq_tr_pred_target,
    rq_ftq_tr_hist_idx,
    rq_ftq_tr_btb_hit,
    rq_ftq_tr_btb_way,
    rq_ftq_tr_btb_type,
    rq_ftq_tr_meta,
    rq_ftq_tr_pd_type,
    rq_ftq_tr_fin_end,
    rq_ftq_tr_fin_taken,
    rq_ftq_tr_fin_target,
    rq_ftq_tr_pop,
    rq_ras_tr_valid,
    rq_ras_tr_id,
    rq_tage_tr_slot,
    rq_tage_tr_taken,
    rq_tage_tr_meta,
    rq_tage_tr_idx,
    rq_tage_tr_write,
    rq_tage_tr_apply,
    rq_tage_tr_apply_write,
    rq_btb_wr_en,
    rq_btb_wr_kind,
    rq_btb_wr_slot,
    rq_btb_wr_way,
    rq_btb_wr_type,
    rq_btb_wr_target,
    rq_trn_rd_pend,
    rq_trn_rd_grant,
    rq_trn_wr_now,
    rq_trn_rd_idx0,
    rq_trn_rd_idx,
    rq_trn_rd_tag,
    rq_trn_rd_btb_idx,
    rq_trn_rd_btb_tag,
    rq_trn_rd_start,
    rq_trn_ev_block,
    rq_trn_ev_write
);

  `include "rq_fe_defs.vh"

  parameter PC_W = 40;
  parameter FTQ_ENTRIES = 32;
  parameter T0_ROWS = 1024;
  parameter TAGE_ROWS = 256;
  parameter BTB_SETS = 256;

  localparam VPC_W = PC_W - 2;
  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam N0 = $clog2(T0_ROWS);
  localparam NT = $clog2(TAGE_ROWS);
  localparam NS = $clog2(BTB_SETS);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam TABLES = RQ_FE_TAGE_TABLES;
  localparam HIST_W = RQ_FE_HIST_W;
  localparam TAGS_W = RQ_FE_TAGS_W;
  localparam META_W = RQ_FE_META_W;
  localparam TYPE_W = RQ_FE_TYPE_W;
  localparam WAY_W = RQ_FE_BTB_WAY_W;
  localparam KIND_W = RQ_FE_BTB_KIND_W;
  localparam BTB_TAG_W = RQ_FE_BTB_TAG_W;

  // training states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd0;
  localparam [STATE_W-1:0] STATE_DECIDE = 2'd1;
  localparam [STATE_W-1:0] STATE_READ = 2'd2;
  localparam [STATE_W-1:0] STATE_WRITE = 2'd3;

  input wire clk;
  input wire rst_n;

  // FTQ train port
  input wire rq_ftq_tr_valid;
  input wire [ID_W-1:0] rq_ftq_tr_id;
  input wire [VPC_W-1:0] rq_ftq_tr_start;
  input wire rq_ftq_tr_oor;
  input wire [SLOT_W-1:0] rq_ftq_tr_pred_end;
  input wire rq_ftq_tr_pred_taken;
  input wire [VPC_W-1:0] rq_ftq_tr_pred_target;
  input wire [HIST_W-1:0] rq_ftq_tr_hist_idx;
  input wire [SLOTS-1:0] rq_ftq_tr_btb_hit;
  input wire [SLOTS*WAY_W-1:0] rq_ftq_tr_btb_way;
  input wire [SLOTS*TYPE_W-1:0] rq_ftq_tr_btb_type;
  input wire [SLOTS*META_W-1:0] rq_ftq_tr_meta;
  input wire [SLOTS*TYPE_W-1:0] rq_ftq_tr_pd_type;
  input wire [SLOT_W-1:0] rq_ftq_tr_fin_end;
  input wire rq_ftq_tr_fin_taken;
  input wire [VPC_W-1:0] rq_ftq_tr_fin_target;
  output wire rq_ftq_tr_pop;

  // return stack commit
  output wire rq_ras_tr_valid;
  output wire [ID_W-1:0] rq_ras_tr_id;

  // TAGE training
  output wire [SLOTS-1:0] rq_tage_tr_slot;
  output wire [SLOTS-1:0] rq_tage_tr_taken;
  output wire [SLOTS*META_W-1:0] rq_tage_tr_meta;
  output wire [TABLES*NT-1:0] rq_tage_tr_idx;
  input wire rq_tage_tr_write;
  output wire rq_tage_tr_apply;
  output wire rq_tage_tr_apply_write;

  // BTB training
  output wire rq_btb_wr_en;
  output wire [KIND_W-1:0] rq_btb_wr_kind;
  output wire [SLOT_W-1:0] rq_btb_wr_slot;
  output wire [WAY_W-1:0] rq_btb_wr_way;
  output wire [TYPE_W-1:0] rq_btb_wr_type;
  output wire [VPC_W-1:0] rq_btb_wr_target;

  // port arbiter
  output wire rq_trn_rd_pend;
  input wire rq_trn_rd_grant;
  output wire rq_trn_wr_now;
  output wire [N0-1:0] rq_trn_rd_idx0;
  output wire [TABLES*NT-1:0] rq_trn_rd_idx;
  output wire [TAGS_W-1:0] rq_trn_rd_tag;
  output wire [NS-1:0] rq_trn_rd_btb_idx;
  output wire [BTB_TAG_W-1:0] rq_trn_rd_btb_tag;
  output wire [SLOT_W-1:0] rq_trn_rd_start;

  // events
  output wire rq_trn_ev_block;
  output wire rq_trn_ev_write;

  integer slot;

  // block at the train pointer
  wire [SLOT_W-1:0] rq_trn_in_start = rq_ftq_tr_start[SLOT_W-1:0];
  wire [SLOT_W-1:0] rq_trn_in_end = rq_ftq_tr_fin_end;

  // TAGE slots and outcomes
  reg [SLOTS-1:0] rq_trn_in_slot;
  reg [SLOTS-1:0] rq_trn_in_taken;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_trn_in_slot[slot] = ~rq_ftq_tr_oor & (slot[SLOT_W-1:0] >= rq_trn_in_start) &
          (slot[SLOT_W-1:0] <= rq_trn_in_end) & rq_ftq_tr_btb_hit[slot] &
          (rq_ftq_tr_btb_type[slot*TYPE_W+:TYPE_W] == RQ_FE_TYPE_COND);
      rq_trn_in_taken[slot] = rq_ftq_tr_fin_taken & (slot[SLOT_W-1:0] == rq_trn_in_end);
    end
  end

  // BTB write kind
  wire rq_trn_end_hit = rq_ftq_tr_btb_hit[rq_trn_in_end];
  wire [WAY_W-1:0] rq_trn_end_way = rq_ftq_tr_btb_way[rq_trn_in_end*WAY_W+:WAY_W];
  wire [TYPE_W-1:0] rq_trn_end_btb_type = rq_ftq_tr_btb_type[rq_trn_in_end*TYPE_W+:TYPE_W];
  wire [TYPE_W-1:0] rq_trn_end_pd_type = rq_ftq_tr_pd_type[rq_trn_in_end*TYPE_W+:TYPE_W];
  wire rq_trn_end_pd_none = rq_trn_end_pd_type == RQ_FE_TYPE_NONE;
  wire rq_trn_end_btb_ret = (rq_trn_end_btb_type == RQ_FE_TYPE_RET) |
      (rq_trn_end_btb_type == RQ_FE_TYPE_RETCALL);
  wire rq_trn_pred_end_hit = rq_trn_end_hit & rq_ftq_tr_pred_taken &
      (rq_ftq_tr_pred_end == rq_trn_in_end);

  wire rq_trn_insert = rq_ftq_tr_fin_taken & ~rq_trn_end_hit & ~rq_trn_end_pd_none;
  wire rq_trn_invalidate = rq_trn_pred_end_hit & rq_trn_end_pd_none;
  wire rq_trn_correct = rq_trn_pred_end_hit & rq_ftq_tr_fin_taken & ~rq_trn_end_btb_ret &
      (rq_ftq_tr_fin_target != rq_ftq_tr_pred_target);

  // An invalidation and a correction can both hold only when the backend
  // resolved a taken branch where predecode found none. The invalidation is
  // taken then, because the way describes no branch.
  wire [KIND_W-1:0] rq_trn_in_kind = rq_ftq_tr_oor ? RQ_FE_BTB_NOP :
      rq_trn_invalidate ? RQ_FE_BTB_INVALIDATE :
      rq_trn_correct ? RQ_FE_BTB_CORRECT :
      rq_trn_insert ? RQ_FE_BTB_INSERT : RQ_FE_BTB_NOP;

  // indices and tags from the block's index history
  wire [N0-1:0] rq_trn_in_idx0;
  wire [TABLES*NT-1:0] rq_trn_in_idx;
  wire [TAGS_W-1:0] rq_trn_in_tag;
  wire [NS-1:0] rq_trn_in_btb_idx;
  wire [BTB_TAG_W-1:0] rq_trn_in_btb_tag;

  rq_fe_bpu_hash #(
      .PC_W(PC_W),
      .T0_ROWS(T0_ROWS),
      .TAGE_ROWS(TAGE_ROWS),
      .BTB_SETS(BTB_SETS)
  ) u_train_hash (
      .rq_hash_chunk(rq_ftq_tr_start[VPC_W-1:SLOT_W]),
      .rq_hash_hist(rq_ftq_tr_hist_idx),
      .rq_hash_idx0(rq_trn_in_idx0),
      .rq_hash_idx(rq_trn_in_idx),
      .rq_hash_tag(rq_trn_in_tag),
      .rq_hash_btb_idx(rq_trn_in_btb_idx),
      .rq_hash_btb_tag(rq_trn_in_btb_tag)
  );

  // training register
  reg [STATE_W-1:0] rq_trn_state_q;
  reg [SLOTS-1:0] rq_trn_slot_q;
  reg [SLOTS-1:0] rq_trn_taken_q;
  reg [SLOTS*META_W-1:0] rq_trn_meta_q;
  reg [N0-1:0] rq_trn_idx0_q;
  reg [TABLES*NT-1:0] rq_trn_idx_q;
  reg [TAGS_W-1:0] rq_trn_tag_q;
  reg [NS-1:0] rq_trn_btb_idx_q;
  reg [BTB_TAG_W-1:0] rq_trn_btb_tag_q;
  reg [SLOT_W-1:0] rq_trn_start_q;
  reg [KIND_W-1:0] rq_trn_kind_q;
  reg [SLOT_W-1:0] rq_trn_end_q;
  reg [WAY_W-1:0] rq_trn_way_q;
  reg [TYPE_W-1:0] rq_trn_type_q;
  reg [VPC_W-1:0] rq_trn_target_q;

  wire rq_trn_decide = rq_trn_state_q == STATE_DECIDE;
  wire rq_trn_read = rq_trn_state_q == STATE_READ;
  wire rq_trn_write = rq_trn_state_q == STATE_WRITE;
  wire rq_trn_idle = rq_trn_state_q == STATE_IDLE;

  // decision
  wire rq_trn_change = rq_tage_tr_write | (rq_trn_kind_q != RQ_FE_BTB_NOP);
  wire rq_trn_done = (rq_trn_decide & ~rq_trn_change) | rq_trn_write;

  // take the next block
  // The entry is freed, and its push committed to the return stack, as it is
  // taken. Later cycles work from the register, so the id may be reused by
  // the time the block writes its rows.
  wire rq_trn_take = rq_ftq_tr_valid & (rq_trn_idle | rq_trn_done);

  reg [STATE_W-1:0] rq_trn_state_next;

  always @(*) begin
    rq_trn_state_next = rq_trn_state_q;
    if (rq_trn_take) begin
      rq_trn_state_next = STATE_DECIDE;
    end else if (rq_trn_done) begin
      rq_trn_state_next = STATE_IDLE;
    end else if (rq_trn_decide) begin
      rq_trn_state_next = STATE_READ;
    end else if (rq_trn_read & rq_trn_rd_grant) begin
      rq_trn_state_next = STATE_WRITE;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_trn_state_q <= STATE_IDLE;
    end else begin
      rq_trn_state_q <= rq_trn_state_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_trn_slot_q    <= {SLOTS{1'b0}};
      rq_trn_taken_q   <= {SLOTS{1'b0}};
      rq_trn_meta_q    <= {SLOTS * META_W{1'b0}};
      rq_trn_idx0_q    <= {N0{1'b0}};
      rq_trn_idx_q     <= {TABLES * NT{1'b0}};
      rq_trn_tag_q     <= {TAGS_W{1'b0}};
      rq_trn_btb_idx_q <= {NS{1'b0}};
      rq_trn_btb_tag_q <= {BTB_TAG_W{1'b0}};
      rq_trn_start_q   <= {SLOT_W{1'b0}};
      rq_trn_kind_q    <= RQ_FE_BTB_NOP;
      rq_trn_end_q     <= {SLOT_W{1'b0}};
      rq_trn_way_q     <= {WAY_W{1'b0}};
      rq_trn_type_q    <= RQ_FE_TYPE_NONE;
      rq_trn_target_q  <= {VPC_W{1'b0}};
    end else if (rq_trn_take) begin
      rq_trn_slot_q    <= rq_trn_in_slot;
      rq_trn_taken_q   <= rq_trn_in_taken;
      rq_trn_meta_q    <= rq_ftq_tr_meta;
      rq_trn_idx0_q    <= rq_trn_in_idx0;
      rq_trn_idx_q     <= rq_trn_in_idx;
      rq_trn_tag_q     <= rq_trn_in_tag;
      rq_trn_btb_idx_q <= rq_trn_in_btb_idx;
      rq_trn_btb_tag_q <= rq_trn_in_btb_tag;
      rq_trn_start_q   <= rq_trn_in_start;
      rq_trn_kind_q    <= rq_trn_in_kind;
      rq_trn_end_q     <= rq_trn_in_end;
      rq_trn_way_q     <= rq_trn_end_way;
      rq_trn_type_q    <= rq_trn_end_pd_type;
      rq_trn_target_q  <= rq_ftq_tr_fin_target;
    end
  end

  // FTQ and return stack
  assign rq_ftq_tr_pop = rq_trn_take;
  assign rq_ras_tr_valid = rq_trn_take;
  assign rq_ras_tr_id = rq_ftq_tr_id;

  // TAGE
  assign rq_tage_tr_slot = rq_trn_slot_q;
  assign rq_tage_tr_taken = rq_trn_taken_q;
  assign rq_tage_tr_meta = rq_trn_meta_q;
  assign rq_tage_tr_idx = rq_trn_idx_q;
  assign rq_tage_tr_apply = rq_trn_done;
  // Every write cycle applies TAGE's rules to the rows as read, even when only
  // the BTB asked for it, because a counter may have moved since prediction.
  // TAGE writes back only the rows that differ.
  assign rq_tage_tr_apply_write = rq_trn_write;

  // BTB
  assign rq_btb_wr_en = rq_trn_write & (rq_trn_kind_q != RQ_FE_BTB_NOP);
  assign rq_btb_wr_kind = rq_trn_kind_q;
  assign rq_btb_wr_slot = rq_trn_end_q;
  assign rq_btb_wr_way = rq_trn_way_q;
  assign rq_btb_wr_type = rq_trn_type_q;
  assign rq_btb_wr_target = rq_trn_target_q;

  // read port request
  assign rq_trn_rd_pend = rq_trn_read;
  assign rq_trn_wr_now = rq_trn_write;
  assign rq_trn_rd_idx0 = rq_trn_idx0_q;
  assign rq_trn_rd_idx = rq_trn_idx_q;
  assign rq_trn_rd_tag = rq_trn_tag_q;
  assign rq_trn_rd_btb_idx = rq_trn_btb_idx_q;
  assign rq_trn_rd_btb_tag = rq_trn_btb_tag_q;
  assign rq_trn_rd_start = rq_trn_start_q;

  // events
  assign rq_trn_ev_block = rq_trn_done;
  assign rq_trn_ev_write = rq_trn_write;

endmodule
