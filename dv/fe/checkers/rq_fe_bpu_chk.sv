// Predictor and interface rules of the fetch front end
// The backend rules are checked against a shadow of the uncommitted FTQ ids,
// set by the P1 write and cleared by commits, flushes and the truncation of
// every redirect.
module rq_fe_bpu_chk #(
    parameter FTQ_ENTRIES = 32,
    parameter T0_ROWS = 1024,
    parameter TAGE_ROWS = 256
) (
    clk,
    rst_n,
    rq_fe_walk_active,
    rq_fe_redirect_valid,
    rq_fe_redirect_ftq_id,
    rq_fe_flush_valid,
    rq_fe_flush_ftq_id,
    rq_fe_flush_slot,
    rq_fe_commit_blocks,
    rq_fe_dec_valid,
    rq_fe_ic_req_valid,
    rq_fe_ic_rsp_hit,
    rq_fe_ic_rsp_miss,
    rq_fe_ic_rsp_nack,
    rq_fe_ic_rsp_error,
    rq_fe_ic_pf_valid,
    rq_fe_ev_stall_walk,
    rq_ftq_p1_valid,
    rq_ftq_p1_start_slot,
    rq_ftq_wr_id,
    rq_ftq_count,
    rq_ftq_tr_valid,
    rq_ftq_tr_pop,
    rq_bpu_fix_valid,
    rq_bpu_fix_early,
    rq_bpu_fix_id,
    rq_ras_p1_valid,
    rq_ras_fix_valid,
    rq_tage_rd_en,
    rq_tage_walk_en,
    rq_tage_tr_apply,
    rq_tage_tr_apply_write,
    rq_tage_tr_fields,
    rq_btb_rd_en,
    rq_btb_wr_en,
    rq_btb_walk_en,
    rq_trn_rd_grant,
    rq_trn_busy,
    rq_trn_take
);

  `include "rq_fe_defs.vh"

  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam CNT_W = ID_W + 1;
  localparam SLOTS = RQ_FE_SLOTS;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam CMT_W = RQ_FE_CMT_W;
  localparam WALK_W = $clog2(T0_ROWS) + 1;
  localparam TR_FIELDS_W = 2 * SLOTS + SLOTS * RQ_FE_META_W + RQ_FE_TAGE_TABLES * $clog2(TAGE_ROWS);

  input logic clk;
  input logic rst_n;
  input logic rq_fe_walk_active;
  input logic rq_fe_redirect_valid;
  input logic [ID_W-1:0] rq_fe_redirect_ftq_id;
  input logic rq_fe_flush_valid;
  input logic [ID_W-1:0] rq_fe_flush_ftq_id;
  input logic [SLOT_W-1:0] rq_fe_flush_slot;
  input logic [CMT_W-1:0] rq_fe_commit_blocks;
  input logic [SLOTS-1:0] rq_fe_dec_valid;
  input logic rq_fe_ic_req_valid;
  input logic rq_fe_ic_rsp_hit;
  input logic rq_fe_ic_rsp_miss;
  input logic rq_fe_ic_rsp_nack;
  input logic rq_fe_ic_rsp_error;
  input logic rq_fe_ic_pf_valid;
  input logic rq_fe_ev_stall_walk;
  input logic rq_ftq_p1_valid;
  input logic [SLOT_W-1:0] rq_ftq_p1_start_slot;
  input logic [ID_W-1:0] rq_ftq_wr_id;
  input logic [CNT_W-1:0] rq_ftq_count;
  input logic rq_ftq_tr_valid;
  input logic rq_ftq_tr_pop;
  input logic rq_bpu_fix_valid;
  input logic rq_bpu_fix_early;
  input logic [ID_W-1:0] rq_bpu_fix_id;
  input logic rq_ras_p1_valid;
  input logic rq_ras_fix_valid;
  input logic rq_tage_rd_en;
  input logic rq_tage_walk_en;
  input logic rq_tage_tr_apply;
  input logic rq_tage_tr_apply_write;
  input logic [TR_FIELDS_W-1:0] rq_tage_tr_fields;
  input logic rq_btb_rd_en;
  input logic rq_btb_wr_en;
  input logic rq_btb_walk_en;
  input logic rq_trn_rd_grant;
  input logic rq_trn_busy;
  input logic rq_trn_take;

  // shadow of the uncommitted ids
  logic [FTQ_ENTRIES-1:0] open_q;
  logic [FTQ_ENTRIES-1:0] open_next;
  logic [SLOT_W-1:0] start_q[FTQ_ENTRIES];
  logic [ID_W-1:0] commit_q;
  logic [ID_W-1:0] commit_next;
  logic [CNT_W-1:0] open_count;

  // ids younger than a block, by distance from the commit pointer
  function automatic logic [FTQ_ENTRIES-1:0] younger(input logic [ID_W-1:0] id,
                                                     input logic [ID_W-1:0] base);
    logic [ID_W-1:0] limit;
    logic [ID_W-1:0] entry;
    begin
      limit = id - base;
      for (int index = 0; index < FTQ_ENTRIES; index++) begin
        entry = index[ID_W-1:0];
        younger[index] = (entry - base) > limit;
      end
    end
  endfunction

  always_comb begin
    open_next   = open_q;
    commit_next = commit_q;
    open_count  = '0;
    for (int index = 0; index < FTQ_ENTRIES; index++) begin
      open_count = open_count + CNT_W'(open_q[index]);
    end
    for (int step = 0; step < SLOTS; step++) begin
      if (step < int'(rq_fe_commit_blocks)) begin
        open_next[commit_next] = 1'b0;
        commit_next = commit_next + 1'b1;
      end
    end
    if (rq_ftq_p1_valid) begin
      open_next[rq_ftq_wr_id] = 1'b1;
    end
    if (rq_bpu_fix_valid && rq_bpu_fix_early) begin
      open_next = open_next & ~younger(rq_bpu_fix_id, commit_q);
    end
    if (rq_fe_flush_valid) begin
      open_next = open_next & ~younger(rq_fe_flush_ftq_id, commit_q);
      open_next[rq_fe_flush_ftq_id] = 1'b0;
      commit_next = rq_fe_flush_ftq_id + ID_W'(rq_fe_flush_slot != start_q[rq_fe_flush_ftq_id]);
    end else if (rq_fe_redirect_valid) begin
      open_next = open_next & ~younger(rq_fe_redirect_ftq_id, commit_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q   <= '0;
      commit_q <= '0;
    end else begin
      open_q   <= open_next;
      commit_q <= commit_next;
    end
  end

  always_ff @(posedge clk) begin
    if (rq_ftq_p1_valid) begin
      start_q[rq_ftq_wr_id] <= rq_ftq_p1_start_slot;
    end
  end

  // walk length
  logic [WALK_W-1:0] walk_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_cycles_q <= '0;
    end else if (rq_fe_ev_stall_walk) begin
      walk_cycles_q <= walk_cycles_q + 1'b1;
    end
  end

  // a whole cycle in reset, so that the reset has reached the registers
  logic held_in_reset_q = 1'b0;

  always_ff @(posedge clk) begin
    held_in_reset_q <= !rst_n;
  end

  logic answer;
  assign answer = rq_fe_ic_rsp_hit | rq_fe_ic_rsp_miss | rq_fe_ic_rsp_nack | rq_fe_ic_rsp_error;

  // reset and walk
  a_reset_outputs :
  assert property (@(posedge clk) !rst_n && held_in_reset_q |->
      rq_fe_walk_active && rq_fe_dec_valid == '0 && !rq_fe_ic_req_valid && !rq_fe_ic_pf_valid)
  else $error("outputs other than walk active not idle in reset");

  a_backend_idle_in_walk :
  assert property (@(posedge clk) rq_fe_walk_active |->
      !rq_fe_redirect_valid && !rq_fe_flush_valid && rq_fe_commit_blocks == '0)
  else $error("backend input active during reset or the walk");

  a_walk_length :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      rq_fe_walk_active
  ) |-> walk_cycles_q == WALK_W'(T0_ROWS))
  else $error("walk took %0d cycles, not %0d", walk_cycles_q, T0_ROWS);

  a_no_read_in_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_fe_walk_active |-> !rq_tage_rd_en && !rq_btb_rd_en && !rq_ftq_p1_valid)
  else $error("array read or FTQ write during the walk");

  // backend
  a_redirect_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_fe_redirect_valid && !rq_fe_flush_valid |-> open_q[rq_fe_redirect_ftq_id])
  else $error("redirect names block %0d, which is not live and uncommitted", rq_fe_redirect_ftq_id);

  a_flush_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_fe_flush_valid |-> open_q[rq_fe_flush_ftq_id])
  else $error("flush names block %0d, which is not live and uncommitted", rq_fe_flush_ftq_id);

  a_commit_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_fe_commit_blocks <= CMT_W'(SLOTS) && CNT_W'(rq_fe_commit_blocks) <= open_count)
  else $error("commit of %0d blocks with %0d uncommitted", rq_fe_commit_blocks, open_count);

  // cache answers
  a_answer_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rq_fe_ic_rsp_hit, rq_fe_ic_rsp_miss, rq_fe_ic_rsp_nack, rq_fe_ic_rsp_error}
  ))
  else $error("cache answer not one-hot");

  a_answer_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) answer |-> $past(rq_fe_ic_req_valid))
  else $error("cache answer with no request in the previous cycle");

  a_request_answered :
  assert property (@(posedge clk) disable iff (!rst_n) rq_fe_ic_req_valid |=> answer)
  else $error("cache request not answered in the next cycle");

  // array ports
  a_tage_port_one_use :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rq_tage_rd_en, rq_tage_walk_en, rq_tage_tr_apply_write}
  ))
  else $error("TAGE port used twice in a cycle");

  a_btb_port_one_use :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rq_btb_rd_en, rq_btb_walk_en, rq_btb_wr_en}
  ))
  else $error("BTB port used twice in a cycle");

  a_same_read :
  assert property (@(posedge clk) disable iff (!rst_n) rq_tage_rd_en == rq_btb_rd_en)
  else $error("TAGE and BTB read in different cycles");

  // training
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_tage_tr_apply_write || rq_btb_wr_en |-> $past(
      rq_trn_rd_grant
  ))
  else $error("training write without its read in the previous cycle");

  a_read_then_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_trn_rd_grant |=> rq_tage_tr_apply && (rq_tage_tr_apply_write || rq_btb_wr_en))
  else $error("training read not followed by its write");

  a_btb_write_in_apply :
  assert property (@(posedge clk) disable iff (!rst_n) rq_btb_wr_en |-> rq_tage_tr_apply)
  else $error("BTB write outside a training apply cycle");

  a_train_inputs_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rq_trn_busy && !$past(
      rq_trn_take
  ) && $past(
      rq_trn_busy
  ) |-> $stable(
      rq_tage_tr_fields
  ))
  else $error("TAGE training inputs changed within a block");

  a_pop_committed :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ftq_tr_pop |-> rq_ftq_tr_valid)
  else $error("training pop with no committed block");

  // FTQ and return stack
  a_ftq_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_p1_valid |-> rq_ftq_count < CNT_W'(FTQ_ENTRIES))
  else $error("P1 writes a full FTQ");

  a_fix_drops_p1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_bpu_fix_valid |-> !rq_ftq_p1_valid && !rq_ras_p1_valid)
  else $error("P1 writes in the apply cycle of a fix");

  a_ras_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ras_fix_valid == rq_bpu_fix_valid && rq_ras_p1_valid == rq_ftq_p1_valid)
  else $error("return stack ports out of step with the fix bus or the FTQ write");

endmodule

bind rq_fe rq_fe_bpu_chk #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .T0_ROWS(T0_ROWS),
    .TAGE_ROWS(TAGE_ROWS)
) u_bpu_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_fe_walk_active(rq_fe_walk_active),
    .rq_fe_redirect_valid(rq_fe_redirect_valid),
    .rq_fe_redirect_ftq_id(rq_fe_redirect_ftq_id),
    .rq_fe_flush_valid(rq_fe_flush_valid),
    .rq_fe_flush_ftq_id(rq_fe_flush_ftq_id),
    .rq_fe_flush_slot(rq_fe_flush_slot),
    .rq_fe_commit_blocks(rq_fe_commit_blocks),
    .rq_fe_dec_valid(rq_fe_dec_valid),
    .rq_fe_ic_req_valid(rq_fe_ic_req_valid),
    .rq_fe_ic_rsp_hit(rq_fe_ic_rsp_hit),
    .rq_fe_ic_rsp_miss(rq_fe_ic_rsp_miss),
    .rq_fe_ic_rsp_nack(rq_fe_ic_rsp_nack),
    .rq_fe_ic_rsp_error(rq_fe_ic_rsp_error),
    .rq_fe_ic_pf_valid(rq_fe_ic_pf_valid),
    .rq_fe_ev_stall_walk(rq_fe_ev_stall_walk),
    .rq_ftq_p1_valid(rq_ftq_p1_valid),
    .rq_ftq_p1_start_slot(rq_ftq_p1_start[1:0]),
    .rq_ftq_wr_id(rq_ftq_wr_id),
    .rq_ftq_count(rq_ftq_count),
    .rq_ftq_tr_valid(rq_ftq_tr_valid),
    .rq_ftq_tr_pop(rq_ftq_tr_pop),
    .rq_bpu_fix_valid(rq_bpu_fix_valid),
    .rq_bpu_fix_early(rq_bpu_fix_early),
    .rq_bpu_fix_id(rq_bpu_fix_id),
    .rq_ras_p1_valid(rq_ras_p1_valid),
    .rq_ras_fix_valid(rq_ras_fix_valid),
    .rq_tage_rd_en(rq_tage_rd_en),
    .rq_tage_walk_en(rq_tage_walk_en),
    .rq_tage_tr_apply(rq_tage_tr_apply),
    .rq_tage_tr_apply_write(rq_tage_tr_apply_write),
    .rq_tage_tr_fields({rq_tage_tr_slot, rq_tage_tr_taken, rq_tage_tr_meta, rq_tage_tr_idx}),
    .rq_btb_rd_en(rq_btb_rd_en),
    .rq_btb_wr_en(rq_btb_wr_en),
    .rq_btb_walk_en(rq_btb_walk_en),
    .rq_trn_rd_grant(u_bpu.rq_trn_rd_grant),
    .rq_trn_busy(~u_bpu.u_train.rq_trn_idle),
    .rq_trn_take(u_bpu.u_train.rq_trn_take)
);
