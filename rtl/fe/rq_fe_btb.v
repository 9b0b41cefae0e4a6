// Branch target buffer.
// Four ways of BTB_SETS sets, one single-port array per way, with a 2-bit
// round-robin pointer per set in flops. A read registers the block's set, tag
// and start slot, and in the next cycle the ways' data gives the hits by slot
// and each slot's target compared with the next PC that P0 chose. A training
// write in the cycle after its read decides from the ways on the array outputs
// whether to insert, correct or invalidate, and writes one way or none.
module rq_fe_btb (
    clk,
    rst_n,
    rq_btb_rd_en,
    rq_btb_rd_idx,
    rq_btb_rd_tag,
    rq_btb_rd_start,
    rq_btb_p1_hit,
    rq_btb_p1_way,
    rq_btb_p1_type,
    rq_btb_p1_target,
    rq_btb_p1_cmp,
    rq_btb_p1_target_eq,
    rq_btb_wr_en,
    rq_btb_wr_kind,
    rq_btb_wr_slot,
    rq_btb_wr_way,
    rq_btb_wr_type,
    rq_btb_wr_target,
    rq_btb_wr_done,
    rq_btb_walk_en,
    rq_btb_walk_idx
);

  `include "rq_fe_defs.vh"

  parameter BTB_SETS = 256;
  parameter PC_W = 40;

  localparam VPC_W = PC_W - 2;
  localparam NS = $clog2(BTB_SETS);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam WAYS = RQ_FE_BTB_WAYS;
  localparam WAY_IDX_W = RQ_FE_BTB_WAY_W;
  localparam TAG_W = RQ_FE_BTB_TAG_W;
  localparam TYPE_W = RQ_FE_TYPE_W;
  localparam KIND_W = RQ_FE_BTB_KIND_W;

  // way fields, valid in the top bit
  localparam TARGET_LSB = 0;
  localparam TYPE_LSB = TARGET_LSB + VPC_W;
  localparam SLOT_LSB = TYPE_LSB + TYPE_W;
  localparam TAG_LSB = SLOT_LSB + SLOT_W;
  localparam VALID_BIT = TAG_LSB + TAG_W;
  localparam WAY_W = VALID_BIT + 1;

  input wire clk;
  input wire rst_n;

  // lookup
  input wire rq_btb_rd_en;
  input wire [NS-1:0] rq_btb_rd_idx;
  input wire [TAG_W-1:0] rq_btb_rd_tag;
  input wire [SLOT_W-1:0] rq_btb_rd_start;
  output reg [SLOTS-1:0] rq_btb_p1_hit;
  output reg [SLOTS*WAY_IDX_W-1:0] rq_btb_p1_way;
  output reg [SLOTS*TYPE_W-1:0] rq_btb_p1_type;
  output reg [SLOTS*VPC_W-1:0] rq_btb_p1_target;
  input wire [VPC_W-1:0] rq_btb_p1_cmp;
  output reg [SLOTS-1:0] rq_btb_p1_target_eq;

  // training write
  input wire rq_btb_wr_en;
  input wire [KIND_W-1:0] rq_btb_wr_kind;
  input wire [SLOT_W-1:0] rq_btb_wr_slot;
  input wire [WAY_IDX_W-1:0] rq_btb_wr_way;
  input wire [TYPE_W-1:0] rq_btb_wr_type;
  input wire [VPC_W-1:0] rq_btb_wr_target;
  output wire rq_btb_wr_done;

  // reset walk
  input wire rq_btb_walk_en;
  input wire [NS-1:0] rq_btb_walk_idx;

  integer way;
  integer slot;
  integer set;
  genvar way_gen;

  // registered with the read
  reg rq_btb_rd_q;
  reg [NS-1:0] rq_btb_idx_q;
  reg [TAG_W-1:0] rq_btb_tag_q;
  reg [SLOT_W-1:0] rq_btb_start_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_btb_rd_q    <= 1'b0;
      rq_btb_idx_q   <= {NS{1'b0}};
      rq_btb_tag_q   <= {TAG_W{1'b0}};
      rq_btb_start_q <= {SLOT_W{1'b0}};
    end else begin
      rq_btb_rd_q <= rq_btb_rd_en;
      if (rq_btb_rd_en) begin
        rq_btb_idx_q   <= rq_btb_rd_idx;
        rq_btb_tag_q   <= rq_btb_rd_tag;
        rq_btb_start_q <= rq_btb_rd_start;
      end
    end
  end

  // way arrays
  wire [WAYS-1:0] rq_btb_wr_sel;
  wire rq_btb_wr_zero = rq_btb_wr_kind == RQ_FE_BTB_INVALIDATE;
  wire rq_btb_ram_we = rq_btb_walk_en | rq_btb_wr_en;
  wire [NS-1:0] rq_btb_ram_addr = rq_btb_walk_en ? rq_btb_walk_idx
                                : rq_btb_wr_en ? rq_btb_idx_q
                                : rq_btb_rd_idx;
  wire [WAY_W-1:0] rq_btb_new_way = {
    1'b1, rq_btb_tag_q, rq_btb_wr_slot, rq_btb_wr_type, rq_btb_wr_target
  };
  wire [WAY_W-1:0] rq_btb_ram_wdata = (rq_btb_walk_en | rq_btb_wr_zero) ? {WAY_W{1'b0}} :
      rq_btb_new_way;
  wire [WAYS*WAY_W-1:0] rq_btb_ram_rdata;

  generate
    for (way_gen = 0; way_gen < WAYS; way_gen = way_gen + 1) begin : g_way
      wire rq_btb_ram_en = rq_btb_walk_en | rq_btb_rd_en | rq_btb_wr_sel[way_gen];

      rq_ram_sp #(
          .DEPTH(BTB_SETS),
          .WIDTH(WAY_W)
      ) u_way (
          .clk(clk),
          .rq_ram_en(rq_btb_ram_en),
          .rq_ram_we(rq_btb_ram_we),
          .rq_ram_addr(rq_btb_ram_addr),
          .rq_ram_wdata(rq_btb_ram_wdata),
          .rq_ram_rdata(rq_btb_ram_rdata[way_gen*WAY_W+:WAY_W])
      );
    end
  endgenerate

  // fields of the ways read
  reg [WAYS-1:0] rq_btb_way_valid;
  reg [WAYS*TAG_W-1:0] rq_btb_way_tag;
  reg [WAYS*SLOT_W-1:0] rq_btb_way_slot;
  reg [WAYS*TYPE_W-1:0] rq_btb_way_type;
  reg [WAYS*VPC_W-1:0] rq_btb_way_target;
  reg [WAYS-1:0] rq_btb_tag_hit;
  reg [WAYS-1:0] rq_btb_target_eq;

  always @(*) begin
    for (way = 0; way < WAYS; way = way + 1) begin
      rq_btb_way_valid[way] = rq_btb_ram_rdata[way*WAY_W+VALID_BIT];
      rq_btb_way_tag[way*TAG_W+:TAG_W] = rq_btb_ram_rdata[way*WAY_W+TAG_LSB+:TAG_W];
      rq_btb_way_slot[way*SLOT_W+:SLOT_W] = rq_btb_ram_rdata[way*WAY_W+SLOT_LSB+:SLOT_W];
      rq_btb_way_type[way*TYPE_W+:TYPE_W] = rq_btb_ram_rdata[way*WAY_W+TYPE_LSB+:TYPE_W];
      rq_btb_way_target[way*VPC_W+:VPC_W] = rq_btb_ram_rdata[way*WAY_W+TARGET_LSB+:VPC_W];
      rq_btb_tag_hit[way] = rq_btb_way_valid[way] &
          (rq_btb_way_tag[way*TAG_W+:TAG_W] == rq_btb_tag_q);
      rq_btb_target_eq[way] = rq_btb_way_target[way*VPC_W+:VPC_W] == rq_btb_p1_cmp;
    end
  end

  // hits by slot
  // The target compare runs on every way beside the tag compare, so the
  // override sees one compare and a one-hot select after the array data.
  reg [WAYS-1:0] rq_btb_slot_ways;
  reg [WAYS-1:0] rq_btb_slot_first;
  reg rq_btb_slot_found;

  always @(*) begin
    rq_btb_p1_hit = {SLOTS{1'b0}};
    rq_btb_p1_way = {SLOTS * WAY_IDX_W{1'b0}};
    rq_btb_p1_type = {SLOTS * TYPE_W{1'b0}};
    rq_btb_p1_target = {SLOTS * VPC_W{1'b0}};
    rq_btb_p1_target_eq = {SLOTS{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (way = 0; way < WAYS; way = way + 1) begin
        rq_btb_slot_ways[way] = rq_btb_rd_q & rq_btb_tag_hit[way] &
            (rq_btb_way_slot[way*SLOT_W+:SLOT_W] == slot[SLOT_W-1:0]) &
            (slot[SLOT_W-1:0] >= rq_btb_start_q);
      end

      rq_btb_slot_found = 1'b0;
      for (way = 0; way < WAYS; way = way + 1) begin
        rq_btb_slot_first[way] = rq_btb_slot_ways[way] & ~rq_btb_slot_found;
        rq_btb_slot_found = rq_btb_slot_found | rq_btb_slot_ways[way];
      end

      rq_btb_p1_hit[slot] = rq_btb_slot_found;
      for (way = 0; way < WAYS; way = way + 1) begin
        if (rq_btb_slot_first[way]) begin
          rq_btb_p1_way[slot*WAY_IDX_W+:WAY_IDX_W] = way[WAY_IDX_W-1:0];
        end
        rq_btb_p1_type[slot*TYPE_W+:TYPE_W] = rq_btb_p1_type[slot*TYPE_W+:TYPE_W] |
            (rq_btb_way_type[way*TYPE_W+:TYPE_W] & {TYPE_W{rq_btb_slot_first[way]}});
        rq_btb_p1_target[slot*VPC_W+:VPC_W] = rq_btb_p1_target[slot*VPC_W+:VPC_W] |
            (rq_btb_way_target[way*VPC_W+:VPC_W] & {VPC_W{rq_btb_slot_first[way]}});
        rq_btb_p1_target_eq[slot] = rq_btb_p1_target_eq[slot] |
            (rq_btb_target_eq[way] & rq_btb_slot_first[way]);
      end
    end
  end

  // training decision
  // The array outputs still hold the set that the training read returned in
  // the previous cycle, so the decision sees the set as it is now.
  reg [WAYS-1:0] rq_btb_holds;
  reg [WAYS-1:0] rq_btb_first_free;
  reg rq_btb_free_found;

  always @(*) begin
    rq_btb_free_found = 1'b0;
    for (way = 0; way < WAYS; way = way + 1) begin
      rq_btb_holds[way] = rq_btb_tag_hit[way] &
          (rq_btb_way_slot[way*SLOT_W+:SLOT_W] == rq_btb_wr_slot);
      rq_btb_first_free[way] = ~rq_btb_way_valid[way] & ~rq_btb_free_found;
      rq_btb_free_found = rq_btb_free_found | ~rq_btb_way_valid[way];
    end
  end

  // replacement pointers
  reg [BTB_SETS*WAY_IDX_W-1:0] rq_btb_ptr_q;

  wire [WAY_IDX_W-1:0] rq_btb_ptr = rq_btb_ptr_q[rq_btb_idx_q*WAY_IDX_W+:WAY_IDX_W];
  wire [WAYS-1:0] rq_btb_ptr_hot = {{(WAYS - 1) {1'b0}}, 1'b1} << rq_btb_ptr;
  wire [WAYS-1:0] rq_btb_given_hot = {{(WAYS - 1) {1'b0}}, 1'b1} << rq_btb_wr_way;
  wire rq_btb_insert = rq_btb_wr_kind == RQ_FE_BTB_INSERT;
  wire rq_btb_fix = (rq_btb_wr_kind == RQ_FE_BTB_CORRECT) | rq_btb_wr_zero;
  wire rq_btb_present = |rq_btb_holds;
  wire [WAYS-1:0] rq_btb_insert_sel = rq_btb_present ? {WAYS{1'b0}}
                                    : rq_btb_free_found ? rq_btb_first_free
                                    : rq_btb_ptr_hot;
  wire rq_btb_ptr_step = rq_btb_wr_en & rq_btb_insert & ~rq_btb_present & ~rq_btb_free_found;

  assign rq_btb_wr_sel = {WAYS{rq_btb_wr_en}} & (({WAYS{rq_btb_insert}} & rq_btb_insert_sel) |
      ({WAYS{rq_btb_fix}} & rq_btb_given_hot & rq_btb_holds));
  assign rq_btb_wr_done = |rq_btb_wr_sel;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_btb_ptr_q <= {BTB_SETS * WAY_IDX_W{1'b0}};
    end else begin
      for (set = 0; set < BTB_SETS; set = set + 1) begin
        if (rq_btb_ptr_step && rq_btb_idx_q == set[NS-1:0]) begin
          rq_btb_ptr_q[set*WAY_IDX_W+:WAY_IDX_W] <= rq_btb_ptr + {{(WAY_IDX_W - 1) {1'b0}}, 1'b1};
        end
      end
    end
  end

endmodule
