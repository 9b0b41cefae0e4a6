// Rename invariants
module rq_ren_chk #(
    parameter SLOTS = 4,
    parameter NUM_CKPT = 16,
    parameter MAP_W = 224,
    parameter TAG_W = 7,
    parameter CKPT_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic rq_flush,
    input logic [SLOTS-1:0] rq_disp_valid,
    input logic rq_disp_ready,
    input logic [SLOTS-1:0] rq_rpt_valid,
    input logic [SLOTS-1:0] rq_ren_rn2_valid,
    input logic rq_stq_take,
    input logic [SLOTS-1:0] rq_ren_alloc_valid,
    input logic [SLOTS-1:0] rq_ren_rn1_valid,
    input logic [SLOTS-1:0] rq_ren_rn1_alive,
    input logic [4:0] rq_fl_count,
    input logic [NUM_CKPT-1:0] rq_ren_kill_vec,
    input logic [NUM_CKPT-1:0] rq_ren_clear_vec,
    input logic [NUM_CKPT-1:0] rq_ren_release_vec,
    input logic [NUM_CKPT-1:0] rq_ren_ckpt_live_q,
    input logic [NUM_CKPT-1:0] rq_ren_ckpt_mask_q[NUM_CKPT],
    input logic [SLOTS-1:0] rq_ren_ckpt_wr,
    input logic [SLOTS*CKPT_W-1:0] rq_ren_rn2_ckpt,
    input logic [MAP_W-1:0] rq_ren_map_q,
    input logic [MAP_W-1:0] rq_ren_cmap_q
);

  function automatic logic contiguous(input logic [SLOTS-1:0] valid);
    return (valid & (valid + 1'b1)) == '0;
  endfunction

  // reset behaviour, checked while reset is asserted
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !rq_disp_ready);
  a_no_report_in_reset :
  assert property (@(posedge clk) !rst_n |-> rq_rpt_valid == '0);

  // dispatch legality
  a_disp_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rq_disp_ready && rq_disp_valid[0]) |-> contiguous(
      rq_disp_valid
  ));

  // checkpoint control
  a_kill_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rq_ren_kill_vec));
  a_clear_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rq_ren_clear_vec));
  a_kill_clear_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_ren_kill_vec & rq_ren_clear_vec) == '0);
  a_kill_clear_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((rq_ren_kill_vec | rq_ren_clear_vec) & ~rq_ren_ckpt_live_q) == '0);
  a_quiet_on_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_flush |-> (rq_ren_kill_vec | rq_ren_clear_vec) == '0);
  a_release_all_on_flush :
  assert property (@(posedge clk) disable iff (!rst_n) rq_flush |-> &rq_ren_release_vec);
  a_released_not_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ren_release_vec != '0 |=> (rq_ren_ckpt_live_q & $past(
      rq_ren_release_vec
  )) == '0);

  // a branch takes a free checkpoint, and live ones only wait on live ones
  logic reuse_live;
  logic stale_mask;

  always_comb begin
    reuse_live = 1'b0;
    stale_mask = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (rq_ren_ckpt_wr[i] && rq_ren_ckpt_live_q[rq_ren_rn2_ckpt[i*CKPT_W+:CKPT_W]]) begin
        reuse_live = 1'b1;
      end
    end
    for (int k = 0; k < NUM_CKPT; k++) begin
      if (rq_ren_ckpt_live_q[k] && (rq_ren_ckpt_mask_q[k] & ~rq_ren_ckpt_live_q) != '0) begin
        stale_mask = 1'b1;
      end
    end
  end

  a_ckpt_not_live_at_take :
  assert property (@(posedge clk) disable iff (!rst_n) !reuse_live);
  a_live_mask_live :
  assert property (@(posedge clk) disable iff (!rst_n) !stale_mask);

  // allocation
  a_alloc_within_count :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      rq_ren_alloc_valid
  ) <= rq_fl_count);
  // RN1 may advance in a mispredict cycle only because the kill takes all of it
  a_mispredict_kills_rn1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ren_kill_vec != '0 |-> rq_ren_rn1_alive == '0)
  else $error("op in RN1 (valid %b) survives a mispredict", rq_ren_rn1_valid);
  a_no_alloc_on_flush :
  assert property (@(posedge clk) disable iff (!rst_n) rq_flush |-> rq_ren_alloc_valid == '0);

  // RN2 holds until taken
  a_rn2_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rq_ren_rn2_valid != '0 && !rq_stq_take) |=>
      (rq_ren_rn2_valid & ~$past(
      rq_ren_rn2_valid
  )) == '0);
  a_report_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) rq_rpt_valid != '0 |-> $past(
      rq_stq_take && !rq_flush
  ));

  // x0 stays on tag 0
  a_x0_map :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ren_map_q[TAG_W-1:0] == '0);
  a_x0_cmap :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ren_cmap_q[TAG_W-1:0] == '0);

endmodule

bind rq_ren rq_ren_chk #(
    .SLOTS(RQ_SLOTS),
    .NUM_CKPT(RQ_NUM_CKPT),
    .MAP_W(RQ_NUM_AREGS * RQ_TAG_W),
    .TAG_W(RQ_TAG_W),
    .CKPT_W(RQ_CKPT_W)
) u_rq_ren_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_flush(rq_flush),
    .rq_disp_valid(rq_disp_valid),
    .rq_disp_ready(rq_disp_ready),
    .rq_rpt_valid(rq_rpt_valid),
    .rq_ren_rn2_valid(rq_ren_rn2_valid),
    .rq_stq_take(rq_stq_take),
    .rq_ren_alloc_valid(rq_ren_alloc_valid),
    .rq_ren_rn1_valid(rq_ren_rn1_valid),
    .rq_ren_rn1_alive(rq_ren_rn1_alive),
    .rq_fl_count(rq_fl_count),
    .rq_ren_kill_vec(rq_ren_kill_vec),
    .rq_ren_clear_vec(rq_ren_clear_vec),
    .rq_ren_release_vec(rq_ren_release_vec),
    .rq_ren_ckpt_live_q(rq_ren_ckpt_live_q),
    .rq_ren_ckpt_mask_q(rq_ren_ckpt_mask_q),
    .rq_ren_ckpt_wr(rq_ren_ckpt_wr),
    .rq_ren_rn2_ckpt(rq_ren_rn2_ckpt),
    .rq_ren_map_q(rq_ren_map_q),
    .rq_ren_cmap_q(rq_ren_cmap_q)
);
