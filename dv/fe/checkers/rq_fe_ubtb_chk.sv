// Micro-BTB search and update rules
module rq_fe_ubtb_chk #(
    parameter UBTB_ENTRIES = 16,
    parameter PC_W = 40
) (
    clk,
    rst_n,
    rq_ubtb_p0_taken,
    rq_ubtb_p0_target,
    rq_ubtb_p0_match,
    rq_ubtb_p1_valid,
    rq_ubtb_p1_pc,
    rq_ubtb_p1_taken,
    rq_ubtb_p1_slot,
    rq_ubtb_p1_target,
    rq_ubtb_p1_match,
    rq_ubtb_valid_q,
    rq_ubtb_start_q,
    rq_ubtb_slot_q,
    rq_ubtb_target_q,
    rq_ubtb_conf_q,
    rq_ubtb_ptr_q
);

  `include "rq_fe_defs.vh"

  localparam VPC_W = PC_W - 2;
  localparam ENTRIES = UBTB_ENTRIES;
  localparam PTR_W = ENTRIES > 1 ? $clog2(ENTRIES) : 1;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam CONF_W = RQ_FE_UBTB_CONF_W;

  input logic clk;
  input logic rst_n;
  input logic rq_ubtb_p0_taken;
  input logic [VPC_W-1:0] rq_ubtb_p0_target;
  input logic [ENTRIES-1:0] rq_ubtb_p0_match;
  input logic rq_ubtb_p1_valid;
  input logic [VPC_W-1:0] rq_ubtb_p1_pc;
  input logic rq_ubtb_p1_taken;
  input logic [SLOT_W-1:0] rq_ubtb_p1_slot;
  input logic [VPC_W-1:0] rq_ubtb_p1_target;
  input logic [ENTRIES-1:0] rq_ubtb_p1_match;
  input logic [ENTRIES-1:0] rq_ubtb_valid_q;
  input logic [ENTRIES*VPC_W-1:0] rq_ubtb_start_q;
  input logic [ENTRIES*SLOT_W-1:0] rq_ubtb_slot_q;
  input logic [ENTRIES*VPC_W-1:0] rq_ubtb_target_q;
  input logic [ENTRIES*CONF_W-1:0] rq_ubtb_conf_q;
  input logic [PTR_W-1:0] rq_ubtb_ptr_q;

  logic duplicate;
  logic stale_invalid;
  logic fill;
  logic fill_q;
  logic [PTR_W-1:0] fill_ptr_q;
  logic [VPC_W-1:0] fill_pc_q;
  logic [PTR_W-1:0] ptr_before_q;
  logic found;
  logic [PTR_W-1:0] found_idx;
  logic [CONF_W-1:0] conf_expected;
  logic update_q;
  logic [PTR_W-1:0] update_idx_q;
  logic [CONF_W-1:0] conf_expected_q;
  logic [SLOT_W-1:0] slot_q;
  logic [VPC_W-1:0] target_q;
  logic taken_q;

  // entry invariants
  always_comb begin
    duplicate = 1'b0;
    stale_invalid = 1'b0;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (!rq_ubtb_valid_q[entry] &&
          (rq_ubtb_start_q[entry*VPC_W+:VPC_W] != '0 || rq_ubtb_slot_q[entry*SLOT_W+:SLOT_W] != '0 ||
           rq_ubtb_target_q[entry*VPC_W+:VPC_W] != '0 || rq_ubtb_conf_q[entry*CONF_W+:CONF_W] != '0))
      begin
        stale_invalid = 1'b1;
      end
      for (int other = entry + 1; other < ENTRIES; other++) begin
        if (rq_ubtb_valid_q[entry] && rq_ubtb_valid_q[other] &&
            rq_ubtb_start_q[entry*VPC_W+:VPC_W] == rq_ubtb_start_q[other*VPC_W+:VPC_W]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  assign fill = rq_ubtb_p1_valid && rq_ubtb_p1_taken && rq_ubtb_p1_match == '0;

  // expected confidence of the entry found in P1
  always_comb begin
    found = 1'b0;
    found_idx = '0;
    for (int entry = ENTRIES - 1; entry >= 0; entry--) begin
      if (rq_ubtb_p1_match[entry]) begin
        found = 1'b1;
        found_idx = PTR_W'(entry);
      end
    end
    conf_expected = rq_ubtb_conf_q[found_idx*CONF_W+:CONF_W];
    if (!rq_ubtb_p1_taken) begin
      if (conf_expected != '0) conf_expected = conf_expected - 1'b1;
    end else if (rq_ubtb_slot_q[found_idx*SLOT_W+:SLOT_W] == rq_ubtb_p1_slot &&
                 rq_ubtb_target_q[found_idx*VPC_W+:VPC_W] == rq_ubtb_p1_target) begin
      if (conf_expected != '1) conf_expected = conf_expected + 1'b1;
    end else begin
      conf_expected = RQ_FE_UBTB_CONF_NEW;
    end
  end

  // last cycle's fill
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= 1'b0;
      fill_ptr_q <= '0;
      fill_pc_q <= '0;
      ptr_before_q <= '0;
      update_q <= 1'b0;
      update_idx_q <= '0;
      conf_expected_q <= '0;
      slot_q <= '0;
      target_q <= '0;
      taken_q <= 1'b0;
    end else begin
      update_q <= rq_ubtb_p1_valid && found;
      update_idx_q <= found_idx;
      conf_expected_q <= conf_expected;
      slot_q <= rq_ubtb_p1_slot;
      target_q <= rq_ubtb_p1_target;
      taken_q <= rq_ubtb_p1_taken;
      fill_q <= fill;
      fill_ptr_q <= rq_ubtb_ptr_q;
      fill_pc_q <= rq_ubtb_p1_pc;
      ptr_before_q <= rq_ubtb_ptr_q;
    end
  end

  // search
  a_unique_starts :
  assert property (@(posedge clk) disable iff (!rst_n) !duplicate)
  else $error("two valid micro-BTB entries hold one start PC");

  a_p0_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rq_ubtb_p0_match))
  else $error("micro-BTB P0 search matches %b", rq_ubtb_p0_match);

  a_p1_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rq_ubtb_p1_match))
  else $error("micro-BTB P1 search matches %b", rq_ubtb_p1_match);

  a_taken_hit :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ubtb_p0_taken |-> rq_ubtb_p0_match != '0)
  else $error("micro-BTB predicts taken with no match");

  a_target_when_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rq_ubtb_p0_taken |-> rq_ubtb_p0_target == '0)
  else $error("micro-BTB target not 0 without a taken prediction");

  // entries
  a_invalid_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_invalid)
  else $error("an invalid micro-BTB entry holds a nonzero field");

  a_pointer_range :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ubtb_ptr_q <= PTR_W'(ENTRIES - 1))
  else $error("micro-BTB pointer %0d out of range", rq_ubtb_ptr_q);

  // update
  a_idle_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_ubtb_p1_valid |=> $stable(
      {
        rq_ubtb_valid_q,
        rq_ubtb_start_q,
        rq_ubtb_slot_q,
        rq_ubtb_target_q,
        rq_ubtb_conf_q,
        rq_ubtb_ptr_q
      }
  ))
  else $error("micro-BTB changed with no P1 update");

  a_fill_at_pointer :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_q |-> rq_ubtb_valid_q[fill_ptr_q] &&
      rq_ubtb_start_q[fill_ptr_q*VPC_W+:VPC_W] == fill_pc_q &&
      rq_ubtb_conf_q[fill_ptr_q*CONF_W+:CONF_W] == RQ_FE_UBTB_CONF_NEW)
  else $error("micro-BTB miss taken in P1 not placed at the pointer");

  a_found_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_q |-> rq_ubtb_conf_q[update_idx_q*CONF_W+:CONF_W] == conf_expected_q &&
      (!taken_q || rq_ubtb_slot_q[update_idx_q*SLOT_W+:SLOT_W] == slot_q &&
       rq_ubtb_target_q[update_idx_q*VPC_W+:VPC_W] == target_q))
  else $error("micro-BTB entry %0d not updated as P1's prediction asks", update_idx_q);

  a_pointer_steps :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ubtb_ptr_q != ptr_before_q |-> fill_q)
  else $error("micro-BTB pointer moved without a fill");

  a_not_taken_keeps :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ubtb_p1_valid && !rq_ubtb_p1_taken |=> $stable(
      {rq_ubtb_valid_q, rq_ubtb_start_q, rq_ubtb_slot_q, rq_ubtb_target_q, rq_ubtb_ptr_q}
  ))
  else $error("micro-BTB not-taken update changed more than a confidence");

  // reset
  a_reset_clear :
  assert property (@(posedge clk) !rst_n |-> rq_ubtb_valid_q == '0 && rq_ubtb_ptr_q == '0)
  else $error("micro-BTB not cleared in reset");

endmodule

bind rq_fe_ubtb rq_fe_ubtb_chk #(
    .UBTB_ENTRIES(UBTB_ENTRIES),
    .PC_W(PC_W)
) u_ubtb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_ubtb_p0_taken(rq_ubtb_p0_taken),
    .rq_ubtb_p0_target(rq_ubtb_p0_target),
    .rq_ubtb_p0_match(rq_ubtb_p0_match),
    .rq_ubtb_p1_valid(rq_ubtb_p1_valid),
    .rq_ubtb_p1_pc(rq_ubtb_p1_pc),
    .rq_ubtb_p1_taken(rq_ubtb_p1_taken),
    .rq_ubtb_p1_slot(rq_ubtb_p1_slot),
    .rq_ubtb_p1_target(rq_ubtb_p1_target),
    .rq_ubtb_p1_match(rq_ubtb_p1_match),
    .rq_ubtb_valid_q(rq_ubtb_valid_q),
    .rq_ubtb_start_q(rq_ubtb_start_q),
    .rq_ubtb_slot_q(rq_ubtb_slot_q),
    .rq_ubtb_target_q(rq_ubtb_target_q),
    .rq_ubtb_conf_q(rq_ubtb_conf_q),
    .rq_ubtb_ptr_q(rq_ubtb_ptr_q)
);
