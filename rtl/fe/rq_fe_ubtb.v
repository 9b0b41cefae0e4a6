// Micro-BTB.
// A small fully associative table of block start PCs, each with its taken
// slot, target and a 2-bit confidence, searched in P0 in the same cycle so
// that a taken branch that hits costs no bubble. Every block leaving P1 is
// searched for again and trained with P1's final prediction. A miss that was
// taken replaces the entry at a round-robin pointer.
module rq_fe_ubtb (
    clk,
    rst_n,
    rq_ubtb_p0_pc,
    rq_ubtb_p0_taken,
    rq_ubtb_p0_target,
    rq_ubtb_p1_valid,
    rq_ubtb_p1_pc,
    rq_ubtb_p1_taken,
    rq_ubtb_p1_slot,
    rq_ubtb_p1_target
);

  `include "rq_fe_defs.vh"

  parameter UBTB_ENTRIES = 16;
  parameter PC_W = 40;

  localparam VPC_W = PC_W - 2;
  localparam ENTRIES = UBTB_ENTRIES;
  localparam PTR_W = ENTRIES > 1 ? $clog2(ENTRIES) : 1;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam CONF_W = RQ_FE_UBTB_CONF_W;

  localparam integer LAST_ENTRY = ENTRIES - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_ENTRY[PTR_W-1:0];
  localparam [PTR_W-1:0] PTR_ONE = 1;
  localparam [CONF_W-1:0] CONF_ONE = 1;
  localparam [CONF_W-1:0] CONF_MAX = {CONF_W{1'b1}};
  localparam [CONF_W-1:0] CONF_TAKEN = 2;

  input wire clk;
  input wire rst_n;

  // P0 search
  input wire [VPC_W-1:0] rq_ubtb_p0_pc;
  output wire rq_ubtb_p0_taken;
  output wire [VPC_W-1:0] rq_ubtb_p0_target;

  // P1 training
  input wire rq_ubtb_p1_valid;
  input wire [VPC_W-1:0] rq_ubtb_p1_pc;
  input wire rq_ubtb_p1_taken;
  input wire [SLOT_W-1:0] rq_ubtb_p1_slot;
  input wire [VPC_W-1:0] rq_ubtb_p1_target;

  integer entry;

  // entries
  reg [ENTRIES-1:0] rq_ubtb_valid_q;
  reg [ENTRIES*VPC_W-1:0] rq_ubtb_start_q;
  reg [ENTRIES*SLOT_W-1:0] rq_ubtb_slot_q;
  reg [ENTRIES*VPC_W-1:0] rq_ubtb_target_q;
  reg [ENTRIES*CONF_W-1:0] rq_ubtb_conf_q;
  reg [PTR_W-1:0] rq_ubtb_ptr_q;

  // search of both stages
  // If two entries ever held one PC, the lowest would count.
  reg [ENTRIES-1:0] rq_ubtb_p0_match;
  reg [ENTRIES-1:0] rq_ubtb_p1_match;
  reg [ENTRIES-1:0] rq_ubtb_p0_first;
  reg [ENTRIES-1:0] rq_ubtb_p1_first;
  reg rq_ubtb_p0_found;
  reg rq_ubtb_p1_found;

  always @(*) begin
    rq_ubtb_p0_found = 1'b0;
    rq_ubtb_p1_found = 1'b0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      rq_ubtb_p0_match[entry] = rq_ubtb_valid_q[entry] &
          (rq_ubtb_start_q[entry*VPC_W+:VPC_W] == rq_ubtb_p0_pc);
      rq_ubtb_p1_match[entry] = rq_ubtb_valid_q[entry] &
          (rq_ubtb_start_q[entry*VPC_W+:VPC_W] == rq_ubtb_p1_pc);
      rq_ubtb_p0_first[entry] = rq_ubtb_p0_match[entry] & ~rq_ubtb_p0_found;
      rq_ubtb_p1_first[entry] = rq_ubtb_p1_match[entry] & ~rq_ubtb_p1_found;
      rq_ubtb_p0_found = rq_ubtb_p0_found | rq_ubtb_p0_match[entry];
      rq_ubtb_p1_found = rq_ubtb_p1_found | rq_ubtb_p1_match[entry];
    end
  end

  // found entries' fields
  reg [CONF_W-1:0] rq_ubtb_p0_conf;
  reg [ VPC_W-1:0] rq_ubtb_p0_hit_target;
  reg [CONF_W-1:0] rq_ubtb_p1_conf;
  reg [SLOT_W-1:0] rq_ubtb_p1_old_slot;
  reg [ VPC_W-1:0] rq_ubtb_p1_old_target;

  always @(*) begin
    rq_ubtb_p0_conf = {CONF_W{1'b0}};
    rq_ubtb_p0_hit_target = {VPC_W{1'b0}};
    rq_ubtb_p1_conf = {CONF_W{1'b0}};
    rq_ubtb_p1_old_slot = {SLOT_W{1'b0}};
    rq_ubtb_p1_old_target = {VPC_W{1'b0}};
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      rq_ubtb_p0_conf = rq_ubtb_p0_conf |
          (rq_ubtb_conf_q[entry*CONF_W+:CONF_W] & {CONF_W{rq_ubtb_p0_first[entry]}});
      rq_ubtb_p0_hit_target = rq_ubtb_p0_hit_target |
          (rq_ubtb_target_q[entry*VPC_W+:VPC_W] & {VPC_W{rq_ubtb_p0_first[entry]}});
      rq_ubtb_p1_conf = rq_ubtb_p1_conf |
          (rq_ubtb_conf_q[entry*CONF_W+:CONF_W] & {CONF_W{rq_ubtb_p1_first[entry]}});
      rq_ubtb_p1_old_slot = rq_ubtb_p1_old_slot |
          (rq_ubtb_slot_q[entry*SLOT_W+:SLOT_W] & {SLOT_W{rq_ubtb_p1_first[entry]}});
      rq_ubtb_p1_old_target = rq_ubtb_p1_old_target |
          (rq_ubtb_target_q[entry*VPC_W+:VPC_W] & {VPC_W{rq_ubtb_p1_first[entry]}});
    end
  end

  // P0 prediction
  assign rq_ubtb_p0_taken  = rq_ubtb_p0_found & (rq_ubtb_p0_conf >= CONF_TAKEN);
  assign rq_ubtb_p0_target = rq_ubtb_p0_hit_target & {VPC_W{rq_ubtb_p0_taken}};

  // P1 update
  // The match vector and the found entry's fields come from the early PC.
  // The direction, slot and target arrive late, so they meet only one compare
  // with the found entry and the selects below.
  wire [CONF_W-1:0] rq_ubtb_conf_up = (rq_ubtb_p1_conf == CONF_MAX) ? CONF_MAX :
      rq_ubtb_p1_conf + CONF_ONE;
  wire [CONF_W-1:0] rq_ubtb_conf_down = (rq_ubtb_p1_conf == {CONF_W{1'b0}}) ? {CONF_W{1'b0}} :
      rq_ubtb_p1_conf - CONF_ONE;
  wire rq_ubtb_same = rq_ubtb_p1_found & (rq_ubtb_p1_old_slot == rq_ubtb_p1_slot) &
      (rq_ubtb_p1_old_target == rq_ubtb_p1_target);
  wire [CONF_W-1:0] rq_ubtb_conf_next = !rq_ubtb_p1_taken ? rq_ubtb_conf_down
                                      : rq_ubtb_same ? rq_ubtb_conf_up
                                      : RQ_FE_UBTB_CONF_NEW;
  wire [ENTRIES-1:0] rq_ubtb_ptr_hot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << rq_ubtb_ptr_q;
  wire [ENTRIES-1:0] rq_ubtb_conf_write = {ENTRIES{rq_ubtb_p1_valid}} &
      (rq_ubtb_p1_found ? rq_ubtb_p1_first : ({ENTRIES{rq_ubtb_p1_taken}} & rq_ubtb_ptr_hot));
  wire [ENTRIES-1:0] rq_ubtb_fill_write = rq_ubtb_conf_write & {ENTRIES{rq_ubtb_p1_taken}};
  wire rq_ubtb_ptr_step = rq_ubtb_p1_valid & rq_ubtb_p1_taken & ~rq_ubtb_p1_found;
  wire [PTR_W-1:0] rq_ubtb_ptr_next = (rq_ubtb_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} :
      rq_ubtb_ptr_q + PTR_ONE;

  // registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ubtb_valid_q  <= {ENTRIES{1'b0}};
      rq_ubtb_start_q  <= {ENTRIES * VPC_W{1'b0}};
      rq_ubtb_slot_q   <= {ENTRIES * SLOT_W{1'b0}};
      rq_ubtb_target_q <= {ENTRIES * VPC_W{1'b0}};
      rq_ubtb_conf_q   <= {ENTRIES * CONF_W{1'b0}};
      rq_ubtb_ptr_q    <= {PTR_W{1'b0}};
    end else begin
      for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
        if (rq_ubtb_fill_write[entry]) begin
          rq_ubtb_valid_q[entry] <= 1'b1;
          rq_ubtb_start_q[entry*VPC_W+:VPC_W] <= rq_ubtb_p1_pc;
          rq_ubtb_slot_q[entry*SLOT_W+:SLOT_W] <= rq_ubtb_p1_slot;
          rq_ubtb_target_q[entry*VPC_W+:VPC_W] <= rq_ubtb_p1_target;
        end
        if (rq_ubtb_conf_write[entry]) begin
          rq_ubtb_conf_q[entry*CONF_W+:CONF_W] <= rq_ubtb_conf_next;
        end
      end
      if (rq_ubtb_ptr_step) begin
        rq_ubtb_ptr_q <= rq_ubtb_ptr_next;
      end
    end
  end

endmodule
