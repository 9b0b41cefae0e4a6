// TAGE port rules and control-state invariants, bound into rq_fe_tage
module rq_fe_tage_chk #(
    parameter TAGE_ROWS = 256
) (
    clk,
    rst_n,
    rq_tage_rd_en,
    rq_tage_rd_idx,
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
    rq_tage_ev_write,
    rq_tage_ev_alloc,
    rq_tage_ev_alloc_fail,
    rq_tage_ev_clear,
    rq_tage_useful,
    rq_tage_usealt,
    rq_tage_tick,
    rq_tage_lfsr,
    rq_tage_t0_we,
    rq_tage_table_written
);

  `include "rq_fe_defs.vh"

  localparam NT = $clog2(TAGE_ROWS);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam TABLES = RQ_FE_TAGE_TABLES;
  localparam META_W = RQ_FE_META_W;
  localparam PROV_W = RQ_FE_PROV_W;
  localparam CTR_W = RQ_FE_CTR_W;
  localparam USEFUL_BITS = TABLES * TAGE_ROWS * SLOTS;
  localparam [PROV_W-1:0] PROV_LONGEST = 3'd4;

  input logic clk;
  input logic rst_n;
  input logic rq_tage_rd_en;
  input logic [TABLES*NT-1:0] rq_tage_rd_idx;
  input logic [SLOTS-1:0] rq_tage_p1_taken;
  input logic [SLOTS*META_W-1:0] rq_tage_p1_meta;
  input logic [SLOTS-1:0] rq_tage_tr_slot;
  input logic [SLOTS-1:0] rq_tage_tr_taken;
  input logic [SLOTS*META_W-1:0] rq_tage_tr_meta;
  input logic [TABLES*NT-1:0] rq_tage_tr_idx;
  input logic rq_tage_tr_write;
  input logic rq_tage_tr_apply;
  input logic rq_tage_tr_apply_write;
  input logic rq_tage_walk_en;
  input logic rq_tage_ev_write;
  input logic rq_tage_ev_alloc;
  input logic rq_tage_ev_alloc_fail;
  input logic rq_tage_ev_clear;
  input logic [USEFUL_BITS-1:0] rq_tage_useful;
  input logic [RQ_FE_USEALT_W-1:0] rq_tage_usealt;
  input logic [RQ_FE_TICK_W-1:0] rq_tage_tick;
  input logic [RQ_FE_LFSR_W-1:0] rq_tage_lfsr;
  input logic rq_tage_t0_we;
  input logic [TABLES-1:0] rq_tage_table_written;

  logic [ SLOTS-1:0] tr_wrong;
  logic [ SLOTS-1:0] tr_meta_ok;
  logic [ SLOTS-1:0] p1_meta_ok;
  logic [PROV_W-1:0] prov;
  logic [ CTR_W-1:0] ctr;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      tr_wrong[slot] = rq_tage_tr_slot[slot] &&
          rq_tage_tr_meta[slot*META_W+RQ_FE_META_FINAL] != rq_tage_tr_taken[slot];

      prov = rq_tage_tr_meta[slot*META_W+RQ_FE_META_PROV+:PROV_W];
      ctr = rq_tage_tr_meta[slot*META_W+RQ_FE_META_CTR+:CTR_W];
      tr_meta_ok[slot] = !rq_tage_tr_slot[slot] ||
          (prov <= PROV_LONGEST && (prov != '0 || !ctr[CTR_W-1]));

      prov = rq_tage_p1_meta[slot*META_W+RQ_FE_META_PROV+:PROV_W];
      ctr = rq_tage_p1_meta[slot*META_W+RQ_FE_META_CTR+:CTR_W];
      p1_meta_ok[slot] = prov <= PROV_LONGEST && (prov != '0 || !ctr[CTR_W-1]) &&
          rq_tage_p1_meta[slot*META_W+RQ_FE_META_FINAL] == rq_tage_p1_taken[slot];
    end
  end

  // array port sharing
  a_port_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rq_tage_walk_en, rq_tage_tr_apply_write, rq_tage_rd_en}
  ))
  else
    $error(
        "array port shared: walk %b write %b read %b",
        rq_tage_walk_en,
        rq_tage_tr_apply_write,
        rq_tage_rd_en
    );

  a_walk_no_apply :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tage_walk_en |-> !rq_tage_tr_apply)
  else $error("training applied during the walk");

  a_t0_write_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_tage_t0_we |-> rq_tage_walk_en || rq_tage_tr_apply_write)
  else $error("T0 written outside the walk and a training write");

  a_table_write_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_tage_table_written != '0 |-> rq_tage_tr_apply_write)
  else $error("tagged table written outside a training write");

  // training sequence
  a_write_with_apply :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tage_tr_apply_write |-> rq_tage_tr_apply)
  else $error("training write without apply");

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tage_tr_apply_write |-> $past(
      rq_tage_rd_en
  ) && $past(
      rq_tage_rd_idx
  ) == rq_tage_tr_idx)
  else $error("training write not preceded by a read of the block's rows");

  // A write cycle that the BTB asked for applies TAGE's rules too, so only
  // TAGE's own change forces one.
  a_write_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_tage_tr_apply && rq_tage_tr_write |-> rq_tage_tr_apply_write)
  else $error("apply without a write while the block changes a TAGE row");

  a_train_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tage_tr_apply_write |-> $stable(
      rq_tage_tr_slot
  ) && $stable(
      rq_tage_tr_taken
  ) && $stable(
      rq_tage_tr_meta
  ) && $stable(
      rq_tage_tr_idx
  ))
  else $error("training inputs changed between the read and the write");

  a_one_wrong_slot :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tage_tr_apply |-> $onehot0(tr_wrong))
  else $error("several trained slots with a wrong final direction: %b", tr_wrong);

  a_train_meta :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tage_tr_apply |-> tr_meta_ok == '1)
  else $error("trained slot metadata out of range: %b", tr_meta_ok);

  // prediction
  a_p1_meta :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rq_tage_rd_en) |-> p1_meta_ok == '1)
  else $error("P1 metadata inconsistent: %b", p1_meta_ok);

  // events
  a_events_in_apply :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_tage_ev_alloc || rq_tage_ev_alloc_fail || rq_tage_ev_clear |-> rq_tage_tr_apply)
  else $error("allocation event outside an apply cycle");

  a_event_write :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tage_ev_write |-> rq_tage_tr_apply_write)
  else $error("write event outside a training write");

  a_alloc_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !(rq_tage_ev_alloc && rq_tage_ev_alloc_fail))
  else $error("allocation both done and failed");

  a_clear_on_fail :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tage_ev_clear |-> rq_tage_ev_alloc_fail)
  else $error("useful-bit clear without a failed allocation");

  a_clear_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_tage_ev_clear |=> rq_tage_useful == '0 && rq_tage_tick == '0)
  else $error("useful bits or tick left after a clear");

  // control state
  a_tick_range :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tage_tick != RQ_FE_TICK_MAX)
  else $error("tick held at its maximum");

  a_lfsr_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tage_lfsr != '0)
  else $error("LFSR stuck at zero");

  a_lfsr_steps_on_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_tage_ev_alloc |=> $stable(rq_tage_lfsr))
  else $error("LFSR stepped without an allocation");

  a_state_in_apply :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_tage_tr_apply |=> $stable(
      rq_tage_useful
  ) && $stable(
      rq_tage_usealt
  ) && $stable(
      rq_tage_tick
  ))
  else $error("useful bits, use-alternate or tick changed outside an apply");

  a_reset_values :
  assert property (@(posedge clk) !rst_n |-> rq_tage_useful == '0 &&
      rq_tage_usealt == RQ_FE_USEALT_RESET && rq_tage_tick == '0 &&
      rq_tage_lfsr == RQ_FE_LFSR_SEED)
  else $error("TAGE control state not at its reset value");

endmodule

bind rq_fe_tage rq_fe_tage_chk #(
    .TAGE_ROWS(TAGE_ROWS)
) u_tage_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_tage_rd_en(rq_tage_rd_en),
    .rq_tage_rd_idx(rq_tage_rd_idx),
    .rq_tage_p1_taken(rq_tage_p1_taken),
    .rq_tage_p1_meta(rq_tage_p1_meta),
    .rq_tage_tr_slot(rq_tage_tr_slot),
    .rq_tage_tr_taken(rq_tage_tr_taken),
    .rq_tage_tr_meta(rq_tage_tr_meta),
    .rq_tage_tr_idx(rq_tage_tr_idx),
    .rq_tage_tr_write(rq_tage_tr_write),
    .rq_tage_tr_apply(rq_tage_tr_apply),
    .rq_tage_tr_apply_write(rq_tage_tr_apply_write),
    .rq_tage_walk_en(rq_tage_walk_en),
    .rq_tage_ev_write(rq_tage_ev_write),
    .rq_tage_ev_alloc(rq_tage_ev_alloc),
    .rq_tage_ev_alloc_fail(rq_tage_ev_alloc_fail),
    .rq_tage_ev_clear(rq_tage_ev_clear),
    .rq_tage_useful(rq_tage_useful_q),
    .rq_tage_usealt(rq_tage_usealt_q),
    .rq_tage_tick(rq_tage_tick_q),
    .rq_tage_lfsr(rq_tage_lfsr_q),
    .rq_tage_t0_we(rq_tage_t0_we),
    .rq_tage_table_written(rq_tage_table_written)
);
