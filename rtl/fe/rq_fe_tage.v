// TAGE direction predictor: the base table T0, the tagged tables T1 to T4,
// the useful bits, the use-alternate counter, the allocation tick and the LFSR.
// In the cycle after a read each slot gets its provider, alternate and final
// direction from the rows read, the tags registered with the read and the
// current use-alternate counter. A trained block updates the flops in its
// apply cycle, and when it changes an array, the rows it read in the cycle
// before are written back with the trained and allocated entries replaced.
module rq_fe_tage (
    clk,
    rst_n,
    rq_tage_rd_en,
    rq_tage_rd_idx0,
    rq_tage_rd_idx,
    rq_tage_rd_tag,
    rq_tage_p1_taken,
    rq_tage_p1_meta,
    rq_tage_tr_slot,
    rq_tage_tr_taken,
    rq_tage_tr_meta,
    rq_tage_tr_idx,
    rq_tage_tr_write,
    rq_tage_tr_apply,
    rq_tage_tr_apply_write,
    rq_tage_walk_en,
    rq_tage_walk_idx,
    rq_tage_ev_write,
    rq_tage_ev_alloc,
    rq_tage_ev_alloc_fail,
    rq_tage_ev_clear
);

  `include "rq_fe_defs.vh"

  parameter T0_ROWS = 1024;
  parameter TAGE_ROWS = 256;

  localparam N0 = $clog2(T0_ROWS);
  localparam NT = $clog2(TAGE_ROWS);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam TABLES = RQ_FE_TAGE_TABLES;
  localparam T0_CTR_W = RQ_FE_T0_CTR_W;
  localparam T0_W = SLOTS * T0_CTR_W;
  localparam CTR_W = RQ_FE_CTR_W;
  localparam PROV_W = RQ_FE_PROV_W;
  localparam META_W = RQ_FE_META_W;
  localparam USEALT_W = RQ_FE_USEALT_W;
  localparam TICK_W = RQ_FE_TICK_W;
  localparam LFSR_W = RQ_FE_LFSR_W;
  localparam USEFUL_BITS = TABLES * TAGE_ROWS * SLOTS;
  localparam TABLE_W = $clog2(TABLES);
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam USEFUL_IDX_W = TABLE_W + NT + SLOT_W;

  localparam [CTR_W-1:0] CTR_MAX = {CTR_W{1'b1}};
  localparam [CTR_W-1:0] CTR_WEAK_TAKEN = 3'd4;
  localparam [CTR_W-1:0] CTR_WEAK_NOT_TAKEN = 3'd3;
  localparam [T0_CTR_W-1:0] T0_CTR_MAX = {T0_CTR_W{1'b1}};
  localparam [PROV_W-1:0] PROV_NONE = 3'd0;
  localparam [PROV_W-1:0] PROV_LONGEST = 3'd4;
  localparam [TICK_W-1:0] TICK_ONE = 1;

  input wire clk;
  input wire rst_n;

  // read
  input wire rq_tage_rd_en;
  input wire [N0-1:0] rq_tage_rd_idx0;
  input wire [TABLES*NT-1:0] rq_tage_rd_idx;
  input wire [RQ_FE_TAGS_W-1:0] rq_tage_rd_tag;

  // prediction
  output reg [SLOTS-1:0] rq_tage_p1_taken;
  output reg [SLOTS*META_W-1:0] rq_tage_p1_meta;

  // training
  input wire [SLOTS-1:0] rq_tage_tr_slot;
  input wire [SLOTS-1:0] rq_tage_tr_taken;
  input wire [SLOTS*META_W-1:0] rq_tage_tr_meta;
  input wire [TABLES*NT-1:0] rq_tage_tr_idx;
  output wire rq_tage_tr_write;
  input wire rq_tage_tr_apply;
  input wire rq_tage_tr_apply_write;

  // walk
  input wire rq_tage_walk_en;
  input wire [N0-1:0] rq_tage_walk_idx;

  // events
  output wire rq_tage_ev_write;
  output wire rq_tage_ev_alloc;
  output wire rq_tage_ev_alloc_fail;
  output wire rq_tage_ev_clear;

  integer slot;
  integer table_num;

  // control state
  reg [USEFUL_BITS-1:0] rq_tage_useful_q;
  reg [USEALT_W-1:0] rq_tage_usealt_q;
  reg [TICK_W-1:0] rq_tage_tick_q;
  reg [LFSR_W-1:0] rq_tage_lfsr_q;

  wire rq_tage_wr_cycle = rq_tage_tr_apply & rq_tage_tr_apply_write;

  // training decode
  reg [PROV_W-1:0] rq_tage_tr_prov[0:SLOTS-1];
  reg [CTR_W-1:0] rq_tage_tr_ctr[0:SLOTS-1];
  reg [SLOTS-1:0] rq_tage_tr_has_prov;
  reg [SLOTS-1:0] rq_tage_tr_pred_prov;
  reg [SLOTS-1:0] rq_tage_tr_pred_alt;
  reg [SLOTS-1:0] rq_tage_tr_weak;
  reg [SLOTS-1:0] rq_tage_tr_saturated;
  reg [SLOTS-1:0] rq_tage_tr_moves;
  reg [SLOTS-1:0] rq_tage_tr_disagree;
  reg [SLOTS-1:0] rq_tage_tr_alloc_req;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_tage_tr_prov[slot] = rq_tage_tr_meta[slot*META_W+RQ_FE_META_PROV+:PROV_W];
      rq_tage_tr_ctr[slot] = rq_tage_tr_meta[slot*META_W+RQ_FE_META_CTR+:CTR_W];
      rq_tage_tr_pred_alt[slot] = rq_tage_tr_meta[slot*META_W+RQ_FE_META_ALT];
      rq_tage_tr_has_prov[slot] = rq_tage_tr_prov[slot] != PROV_NONE;
      rq_tage_tr_pred_prov[slot] = rq_tage_tr_has_prov[slot] ? rq_tage_tr_ctr[slot][CTR_W-1]
                                                             : rq_tage_tr_ctr[slot][T0_CTR_W-1];
      rq_tage_tr_weak[slot] = rq_tage_tr_ctr[slot] == CTR_WEAK_TAKEN ||
          rq_tage_tr_ctr[slot] == CTR_WEAK_NOT_TAKEN;

      // counter already at the end toward the outcome
      if (rq_tage_tr_has_prov[slot]) begin
        rq_tage_tr_saturated[slot] = rq_tage_tr_taken[slot] ? rq_tage_tr_ctr[slot] == CTR_MAX
                                                            : rq_tage_tr_ctr[slot] == {CTR_W{1'b0}};
      end else begin
        rq_tage_tr_saturated[slot] = rq_tage_tr_taken[slot] ?
            rq_tage_tr_ctr[slot][T0_CTR_W-1:0] == T0_CTR_MAX :
            rq_tage_tr_ctr[slot][T0_CTR_W-1:0] == {T0_CTR_W{1'b0}};
      end

      rq_tage_tr_moves[slot] = rq_tage_tr_slot[slot] & ~rq_tage_tr_saturated[slot];
      rq_tage_tr_disagree[slot] = rq_tage_tr_has_prov[slot] &
          (rq_tage_tr_pred_prov[slot] != rq_tage_tr_pred_alt[slot]);
      rq_tage_tr_alloc_req[slot] = rq_tage_tr_slot[slot] &
          (rq_tage_tr_meta[slot*META_W+RQ_FE_META_FINAL] != rq_tage_tr_taken[slot]) &
          (rq_tage_tr_prov[slot] < PROV_LONGEST);
    end
  end

  // allocating slot
  // Only the final end slot can be wrong, so at most one slot asks, and the
  // lowest one is taken.
  reg [SLOTS-1:0] rq_tage_alloc_slot;
  reg [PROV_W-1:0] rq_tage_alloc_prov;
  reg rq_tage_alloc_found;

  always @(*) begin
    rq_tage_alloc_slot  = {SLOTS{1'b0}};
    rq_tage_alloc_prov  = PROV_NONE;
    rq_tage_alloc_found = 1'b0;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      if (rq_tage_tr_alloc_req[slot] && !rq_tage_alloc_found) begin
        rq_tage_alloc_slot[slot] = 1'b1;
        rq_tage_alloc_prov = rq_tage_tr_prov[slot];
        rq_tage_alloc_found = 1'b1;
      end
    end
  end

  // allocation candidates
  // The useful bit of (table, row, slot) is bit {table, row, slot}.
  reg [USEFUL_IDX_W-1:0] rq_tage_useful_base[0:TABLES-1];
  reg [SLOTS-1:0] rq_tage_useful_row[0:TABLES-1];
  reg [TABLES-1:0] rq_tage_cand;

  always @(*) begin
    for (table_num = 0; table_num < TABLES; table_num = table_num + 1) begin
      rq_tage_useful_base[table_num] = {
        table_num[TABLE_W-1:0], rq_tage_tr_idx[table_num*NT+:NT], {SLOT_W{1'b0}}
      };
      rq_tage_useful_row[table_num] = rq_tage_useful_q[rq_tage_useful_base[table_num]+:SLOTS];
      rq_tage_cand[table_num] = rq_tage_alloc_found &&
          (table_num[PROV_W-1:0] + 1'b1 > rq_tage_alloc_prov) &&
          ~|(rq_tage_useful_row[table_num] & rq_tage_alloc_slot);
    end
  end

  // shortest candidate, or the next one when the LFSR says so
  wire [TABLES-1:0] rq_tage_cand_first = rq_tage_cand & (~rq_tage_cand + 1'b1);
  wire [TABLES-1:0] rq_tage_cand_rest = rq_tage_cand & ~rq_tage_cand_first;
  wire [TABLES-1:0] rq_tage_cand_second = rq_tage_cand_rest & (~rq_tage_cand_rest + 1'b1);
  wire rq_tage_take_second = rq_tage_lfsr_q[0] && rq_tage_cand_rest != {TABLES{1'b0}};
  wire [TABLES-1:0] rq_tage_alloc_table = rq_tage_take_second ? rq_tage_cand_second
                                                              : rq_tage_cand_first;

  assign rq_tage_tr_write = (|rq_tage_tr_moves) | (|rq_tage_cand);

  // apply outcomes
  wire rq_tage_alloc_ok = rq_tage_tr_apply & (|rq_tage_cand);
  wire rq_tage_alloc_fail = rq_tage_tr_apply & rq_tage_alloc_found & ~|rq_tage_cand;
  wire [TICK_W-1:0] rq_tage_tick_up = rq_tage_tick_q + TICK_ONE;
  wire rq_tage_clear = rq_tage_alloc_fail & (rq_tage_tick_up == RQ_FE_TICK_MAX);

  // tick and LFSR
  reg [TICK_W-1:0] rq_tage_tick_next;

  always @(*) begin
    rq_tage_tick_next = rq_tage_tick_q;
    if (rq_tage_clear) begin
      rq_tage_tick_next = {TICK_W{1'b0}};
    end else if (rq_tage_alloc_fail) begin
      rq_tage_tick_next = rq_tage_tick_up;
    end else if (rq_tage_alloc_ok && rq_tage_tick_q != {TICK_W{1'b0}}) begin
      rq_tage_tick_next = rq_tage_tick_q - TICK_ONE;
    end
  end

  wire [LFSR_W-1:0] rq_tage_lfsr_step = {
    rq_tage_lfsr_q[LFSR_W-2:0],
    rq_tage_lfsr_q[15] ^ rq_tage_lfsr_q[13] ^ rq_tage_lfsr_q[12] ^ rq_tage_lfsr_q[10]
  };

  // use-alternate, one step per slot in slot order
  // The steps shift a one-hot copy of the counter, which is decoded from the
  // register early, so each slot adds one mux level instead of an add and a
  // saturation compare.
  localparam USEALT_VALUES = 1 << USEALT_W;

  reg [USEALT_VALUES-1:0] rq_tage_usealt_hot;
  reg [USEALT_W-1:0] rq_tage_usealt_next;
  reg rq_tage_usealt_up;
  reg rq_tage_usealt_down;
  integer value;

  always @(*) begin
    rq_tage_usealt_hot = {{(USEALT_VALUES - 1) {1'b0}}, 1'b1} << rq_tage_usealt_q;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_tage_usealt_up = rq_tage_tr_apply && rq_tage_tr_slot[slot] && rq_tage_tr_weak[slot] &&
          rq_tage_tr_disagree[slot] && rq_tage_tr_pred_alt[slot] == rq_tage_tr_taken[slot];
      rq_tage_usealt_down = rq_tage_tr_apply && rq_tage_tr_slot[slot] &&
          rq_tage_tr_weak[slot] && rq_tage_tr_disagree[slot] &&
          rq_tage_tr_pred_alt[slot] != rq_tage_tr_taken[slot];
      if (rq_tage_usealt_up) begin
        rq_tage_usealt_hot = {
          rq_tage_usealt_hot[USEALT_VALUES-1] | rq_tage_usealt_hot[USEALT_VALUES-2],
          rq_tage_usealt_hot[USEALT_VALUES-3:0],
          1'b0
        };
      end else if (rq_tage_usealt_down) begin
        rq_tage_usealt_hot = {
          1'b0, rq_tage_usealt_hot[USEALT_VALUES-1:2], rq_tage_usealt_hot[1] | rq_tage_usealt_hot[0]
        };
      end
    end

    rq_tage_usealt_next = {USEALT_W{1'b0}};
    for (value = 0; value < USEALT_VALUES; value = value + 1) begin
      rq_tage_usealt_next = rq_tage_usealt_next |
          (value[USEALT_W-1:0] & {USEALT_W{rq_tage_usealt_hot[value]}});
    end
  end

  // useful-bit writes
  // Only the provider's bit is written. The allocated entry is a candidate,
  // so its bit is already 0, and leaving that write out keeps the candidate
  // search off the path into the 4,096 enables.
  reg [SLOTS-1:0] rq_tage_useful_we[0:TABLES-1];
  reg [SLOTS-1:0] rq_tage_useful_wdata[0:TABLES-1];

  always @(*) begin
    for (table_num = 0; table_num < TABLES; table_num = table_num + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        rq_tage_useful_we[table_num][slot] = rq_tage_tr_apply && rq_tage_tr_slot[slot] &&
            rq_tage_tr_disagree[slot] && rq_tage_tr_prov[slot] == table_num[PROV_W-1:0] + 1'b1;
        rq_tage_useful_wdata[table_num][slot] =
            rq_tage_tr_pred_prov[slot] == rq_tage_tr_taken[slot];
      end
    end
  end

  // registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_tage_useful_q <= {USEFUL_BITS{1'b0}};
      rq_tage_usealt_q <= RQ_FE_USEALT_RESET;
      rq_tage_tick_q   <= {TICK_W{1'b0}};
      rq_tage_lfsr_q   <= RQ_FE_LFSR_SEED;
    end else begin
      if (rq_tage_clear) begin
        rq_tage_useful_q <= {USEFUL_BITS{1'b0}};
      end else begin
        for (table_num = 0; table_num < TABLES; table_num = table_num + 1) begin
          for (slot = 0; slot < SLOTS; slot = slot + 1) begin
            if (rq_tage_useful_we[table_num][slot]) begin
              rq_tage_useful_q[{
                rq_tage_useful_base[table_num][USEFUL_IDX_W-1:SLOT_W], slot[SLOT_W-1:0]
              }] <= rq_tage_useful_wdata[table_num][slot];
            end
          end
        end
      end
      rq_tage_usealt_q <= rq_tage_usealt_next;
      rq_tage_tick_q   <= rq_tage_tick_next;
      if (rq_tage_alloc_ok) begin
        rq_tage_lfsr_q <= rq_tage_lfsr_step;
      end
    end
  end

  // tagged tables
  wire [TABLES*SLOTS-1:0] rq_tage_hit;
  wire [TABLES*SLOTS*CTR_W-1:0] rq_tage_ctr;
  wire [TABLES-1:0] rq_tage_table_written;
  wire rq_tage_walk_tagged;
  wire [NT-1:0] rq_tage_walk_row = rq_tage_walk_idx[NT-1:0];

  genvar table_gen;
  genvar slot_gen;

  generate
    if (NT < N0) begin : g_walk_short
      assign rq_tage_walk_tagged = rq_tage_walk_en & ~|rq_tage_walk_idx[N0-1:NT];
    end else begin : g_walk_full
      assign rq_tage_walk_tagged = rq_tage_walk_en;
    end

    for (table_gen = 0; table_gen < TABLES; table_gen = table_gen + 1) begin : g_table
      localparam TAG_W = table_gen == 0 ? RQ_FE_T1_TAG_W
                       : table_gen == 1 ? RQ_FE_T2_TAG_W
                       : table_gen == 2 ? RQ_FE_T3_TAG_W
                       : RQ_FE_T4_TAG_W;
      localparam TAG_LSB = table_gen == 0 ? 0
                         : table_gen == 1 ? RQ_FE_T1_TAG_W
                         : table_gen == 2 ? RQ_FE_T1_TAG_W + RQ_FE_T2_TAG_W
                         : RQ_FE_T1_TAG_W + RQ_FE_T2_TAG_W + RQ_FE_T3_TAG_W;
      localparam [PROV_W-1:0] PROV_THIS = table_gen + 1;

      wire [SLOTS-1:0] rq_tage_step;
      wire [SLOTS-1:0] rq_tage_alloc;

      for (slot_gen = 0; slot_gen < SLOTS; slot_gen = slot_gen + 1) begin : g_slot
        assign rq_tage_step[slot_gen] = rq_tage_tr_slot[slot_gen] &&
            rq_tage_tr_meta[slot_gen*META_W+RQ_FE_META_PROV+:PROV_W] == PROV_THIS;
        assign rq_tage_alloc[slot_gen] = rq_tage_alloc_ok && rq_tage_alloc_table[table_gen] &&
            rq_tage_alloc_slot[slot_gen];
      end

      rq_fe_tage_table #(
          .ROWS (TAGE_ROWS),
          .TAG_W(TAG_W)
      ) u_table (
          .clk(clk),
          .rst_n(rst_n),
          .rq_tage_rd_en(rq_tage_rd_en),
          .rq_tage_rd_idx(rq_tage_rd_idx[table_gen*NT+:NT]),
          .rq_tage_rd_tag(rq_tage_rd_tag[TAG_LSB+:TAG_W]),
          .rq_tage_walk_en(rq_tage_walk_tagged),
          .rq_tage_walk_idx(rq_tage_walk_row),
          .rq_tage_wr_en(rq_tage_wr_cycle),
          .rq_tage_wr_step(rq_tage_step),
          .rq_tage_wr_alloc(rq_tage_alloc),
          .rq_tage_wr_taken(rq_tage_tr_taken),
          .rq_tage_hit(rq_tage_hit[table_gen*SLOTS+:SLOTS]),
          .rq_tage_ctr(rq_tage_ctr[table_gen*SLOTS*CTR_W+:SLOTS*CTR_W]),
          .rq_tage_written(rq_tage_table_written[table_gen])
      );
    end
  endgenerate

  // base table
  reg [N0-1:0] rq_tage_idx0_q;
  wire [T0_W-1:0] rq_tage_t0_rdata;
  reg [T0_W-1:0] rq_tage_t0_new_row;
  reg [T0_CTR_W-1:0] rq_tage_t0_old_ctr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_tage_idx0_q <= {N0{1'b0}};
    end else if (rq_tage_rd_en) begin
      rq_tage_idx0_q <= rq_tage_rd_idx0;
    end
  end

  always @(*) begin
    rq_tage_t0_new_row = rq_tage_t0_rdata;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_tage_t0_old_ctr = rq_tage_t0_rdata[slot*T0_CTR_W+:T0_CTR_W];
      if (rq_tage_tr_slot[slot] && !rq_tage_tr_has_prov[slot]) begin
        if (rq_tage_tr_taken[slot] && rq_tage_t0_old_ctr != T0_CTR_MAX) begin
          rq_tage_t0_new_row[slot*T0_CTR_W+:T0_CTR_W] = rq_tage_t0_old_ctr + 2'd1;
        end else if (!rq_tage_tr_taken[slot] && rq_tage_t0_old_ctr != {T0_CTR_W{1'b0}}) begin
          rq_tage_t0_new_row[slot*T0_CTR_W+:T0_CTR_W] = rq_tage_t0_old_ctr - 2'd1;
        end
      end
    end
  end

  wire rq_tage_t0_written = rq_tage_wr_cycle && rq_tage_t0_new_row != rq_tage_t0_rdata;
  wire rq_tage_t0_we = rq_tage_walk_en | rq_tage_t0_written;
  wire rq_tage_t0_en = rq_tage_rd_en | rq_tage_t0_we;
  wire [N0-1:0] rq_tage_t0_addr = rq_tage_walk_en ? rq_tage_walk_idx
                                : rq_tage_wr_cycle ? rq_tage_idx0_q
                                : rq_tage_rd_idx0;
  wire [T0_W-1:0] rq_tage_t0_wdata = rq_tage_t0_new_row & {T0_W{~rq_tage_walk_en}};

  rq_ram_sp #(
      .DEPTH(T0_ROWS),
      .WIDTH(T0_W)
  ) u_t0_ram (
      .clk(clk),
      .rq_ram_en(rq_tage_t0_en),
      .rq_ram_we(rq_tage_t0_we),
      .rq_ram_addr(rq_tage_t0_addr),
      .rq_ram_wdata(rq_tage_t0_wdata),
      .rq_ram_rdata(rq_tage_t0_rdata)
  );

  // P1 direction
  // Provider and alternate come from one pass up the tables: each hit table
  // takes over as provider, and the one it replaced, or T0, becomes the
  // alternate. With no provider the alternate field holds T0's prediction.
  reg [PROV_W-1:0] rq_tage_p1_prov;
  reg [CTR_W-1:0] rq_tage_p1_ctr;
  reg rq_tage_p1_alt;
  reg rq_tage_p1_below;
  reg rq_tage_p1_weak;
  reg rq_tage_p1_final;
  reg [CTR_W-1:0] rq_tage_p1_table_ctr;

  always @(*) begin
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_tage_p1_prov  = PROV_NONE;
      rq_tage_p1_ctr   = {1'b0, rq_tage_t0_rdata[slot*T0_CTR_W+:T0_CTR_W]};
      rq_tage_p1_below = rq_tage_t0_rdata[slot*T0_CTR_W+T0_CTR_W-1];
      rq_tage_p1_alt   = rq_tage_p1_below;
      for (table_num = 0; table_num < TABLES; table_num = table_num + 1) begin
        rq_tage_p1_table_ctr = rq_tage_ctr[(table_num*SLOTS+slot)*CTR_W+:CTR_W];
        if (rq_tage_hit[table_num*SLOTS+slot]) begin
          rq_tage_p1_prov  = table_num[PROV_W-1:0] + 1'b1;
          rq_tage_p1_ctr   = rq_tage_p1_table_ctr;
          rq_tage_p1_alt   = rq_tage_p1_below;
          rq_tage_p1_below = rq_tage_p1_table_ctr[CTR_W-1];
        end
      end

      rq_tage_p1_weak = rq_tage_p1_ctr == CTR_WEAK_TAKEN || rq_tage_p1_ctr == CTR_WEAK_NOT_TAKEN;
      if (rq_tage_p1_prov == PROV_NONE) begin
        rq_tage_p1_final = rq_tage_p1_ctr[T0_CTR_W-1];
      end else if (rq_tage_p1_weak && rq_tage_usealt_q >= RQ_FE_USEALT_MIN) begin
        rq_tage_p1_final = rq_tage_p1_alt;
      end else begin
        rq_tage_p1_final = rq_tage_p1_ctr[CTR_W-1];
      end

      rq_tage_p1_taken[slot] = rq_tage_p1_final;
      rq_tage_p1_meta[slot*META_W+:META_W] = {META_W{1'b0}};
      rq_tage_p1_meta[slot*META_W+RQ_FE_META_PROV+:PROV_W] = rq_tage_p1_prov;
      rq_tage_p1_meta[slot*META_W+RQ_FE_META_CTR+:CTR_W] = rq_tage_p1_ctr;
      rq_tage_p1_meta[slot*META_W+RQ_FE_META_ALT] = rq_tage_p1_alt;
      rq_tage_p1_meta[slot*META_W+RQ_FE_META_FINAL] = rq_tage_p1_final;
    end
  end

  // events
  assign rq_tage_ev_write = rq_tage_t0_written | (|rq_tage_table_written);
  assign rq_tage_ev_alloc = rq_tage_alloc_ok;
  assign rq_tage_ev_alloc_fail = rq_tage_alloc_fail;
  assign rq_tage_ev_clear = rq_tage_clear;

endmodule
