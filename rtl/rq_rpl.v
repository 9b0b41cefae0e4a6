// Load shadow slots and replay control.
// A load on port 4 takes the slot named by the free-running cycle count and
// stays live until the end of its third cycle after issue. In that cycle the
// cancel input is compared with the slot's tag and the slot either cancels or
// confirms. Ops on their ports whose vector meets a cancel get a port kill.
// DS, the queue and select take a second pair of vectors that leaves out the
// mispredict, which keeps the branch inputs off their snoop paths.
module rq_rpl (
    clk,
    rst_n,
    rq_flush,
    rq_ren_kill_vec,
    rq_ren_clear_vec,
    rq_ld_cancel_valid,
    rq_ld_cancel_tag,
    rq_sel_is_valid,
    rq_sel_is_vec,
    rq_iq_is_rd_tag,
    rq_iq_is_mask,
    rq_rpl_slot,
    rq_rpl_cancel_vec,
    rq_rpl_confirm_vec,
    rq_rpl_last_cancel_vec,
    rq_rpl_last_confirm_vec,
    rq_iss_kill,
    rq_evt_replay
);

  `include "rq_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire rq_flush;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_kill_vec;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_clear_vec;

  input wire rq_ld_cancel_valid;
  input wire [RQ_TAG_W-1:0] rq_ld_cancel_tag;

  input wire [RQ_NUM_PORTS-1:0] rq_sel_is_valid;
  input wire [RQ_NUM_PORTS*RQ_NUM_SHADOW-1:0] rq_sel_is_vec;
  // only the load port slices are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RQ_NUM_PORTS*RQ_TAG_W-1:0] rq_iq_is_rd_tag;
  input wire [RQ_NUM_PORTS*RQ_NUM_CKPT-1:0] rq_iq_is_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire [1:0] rq_rpl_slot;
  output reg [RQ_NUM_SHADOW-1:0] rq_rpl_cancel_vec;
  output reg [RQ_NUM_SHADOW-1:0] rq_rpl_confirm_vec;
  output wire [RQ_NUM_SHADOW-1:0] rq_rpl_last_cancel_vec;
  output wire [RQ_NUM_SHADOW-1:0] rq_rpl_last_confirm_vec;
  output wire [RQ_NUM_PORTS-1:0] rq_iss_kill;
  output wire rq_evt_replay;

  reg [1:0] rq_rpl_slot_q;
  reg [RQ_NUM_SHADOW-1:0] rq_rpl_live_q;
  reg [RQ_NUM_SHADOW*RQ_TAG_W-1:0] rq_rpl_tag_q;
  reg [RQ_NUM_SHADOW*RQ_NUM_CKPT-1:0] rq_rpl_mask_q;
  reg [RQ_NUM_PORTS-1:0] rq_rpl_kill_q;
  reg rq_rpl_replay_q;

  assign rq_rpl_slot   = rq_rpl_slot_q;
  assign rq_iss_kill   = rq_rpl_kill_q;
  assign rq_evt_replay = rq_rpl_replay_q;

  // slot in its last cycle
  wire [1:0] rq_rpl_last = rq_rpl_slot_q + 2'd1;
  wire [RQ_NUM_SHADOW-1:0] rq_rpl_last_hot = {{(RQ_NUM_SHADOW - 1) {1'b0}}, 1'b1} << rq_rpl_last;
  wire [RQ_NUM_SHADOW-1:0] rq_rpl_slot_hot = {{(RQ_NUM_SHADOW - 1) {1'b0}}, 1'b1} << rq_rpl_slot_q;

  reg [RQ_NUM_SHADOW-1:0] rq_rpl_killed;
  integer slot;

  always @* begin
    for (slot = 0; slot < RQ_NUM_SHADOW; slot = slot + 1) begin
      rq_rpl_killed[slot] = |(rq_rpl_mask_q[slot*RQ_NUM_CKPT+:RQ_NUM_CKPT] & rq_ren_kill_vec);
    end
  end

  // cancel or confirm
  wire rq_rpl_last_live = rq_rpl_live_q[rq_rpl_last] & ~rq_rpl_killed[rq_rpl_last] & ~rq_flush;
  wire rq_rpl_last_match = rq_ld_cancel_valid &&
      rq_rpl_tag_q[rq_rpl_last*RQ_TAG_W+:RQ_TAG_W] == rq_ld_cancel_tag;

  // A slot released by a mispredict is confirmed as well. Every op that holds
  // its bit is killed in the same cycle, but the busy table would otherwise
  // keep the bit on the dead tags until they are handed out again.
  always @* begin
    rq_rpl_cancel_vec  = {RQ_NUM_SHADOW{1'b0}};
    rq_rpl_confirm_vec = rq_rpl_live_q & rq_rpl_killed & {RQ_NUM_SHADOW{~rq_flush}};
    if (rq_rpl_last_live) begin
      if (rq_rpl_last_match) begin
        rq_rpl_cancel_vec = rq_rpl_last_hot;
      end else begin
        rq_rpl_confirm_vec = rq_rpl_confirm_vec | rq_rpl_last_hot;
      end
    end
  end

  // Every op that holds the bit of a load killed by this cycle's mispredict is
  // killed with it, so the queue and DS can take the verdict of the slot in its
  // last cycle without the kill terms. Only the busy table needs them, for the
  // tags of the killed ops.
  wire rq_rpl_last_open = rq_rpl_live_q[rq_rpl_last] & ~rq_flush;

  assign rq_rpl_last_cancel_vec = (rq_rpl_last_open & rq_rpl_last_match) ?
      rq_rpl_last_hot : {RQ_NUM_SHADOW{1'b0}};
  assign rq_rpl_last_confirm_vec = (rq_rpl_last_open & ~rq_rpl_last_match) ?
      rq_rpl_last_hot : {RQ_NUM_SHADOW{1'b0}};

  // new load on port 4
  wire [RQ_NUM_CKPT-1:0] rq_rpl_load_mask = rq_iq_is_mask[RQ_PORT_LOAD*RQ_NUM_CKPT+:RQ_NUM_CKPT];
  wire [RQ_NUM_SHADOW-1:0] rq_rpl_load_vec = rq_sel_is_vec[RQ_PORT_LOAD*RQ_NUM_SHADOW+:RQ_NUM_SHADOW];
  wire rq_rpl_load = rq_sel_is_valid[RQ_PORT_LOAD] &
      ~|(rq_rpl_load_mask & rq_ren_kill_vec) &
      ~|(rq_rpl_load_vec & rq_rpl_cancel_vec) &
      ~rq_flush;

  // port kills
  reg [RQ_NUM_PORTS-1:0] rq_rpl_kill;
  integer port;

  always @* begin
    for (port = 0; port < RQ_NUM_PORTS; port = port + 1) begin
      rq_rpl_kill[port] = rq_sel_is_valid[port] &
          |(rq_sel_is_vec[port*RQ_NUM_SHADOW+:RQ_NUM_SHADOW] & rq_rpl_cancel_vec);
    end
  end

  // slot state
  reg [RQ_NUM_SHADOW-1:0] rq_rpl_live_next;
  reg [RQ_NUM_SHADOW*RQ_TAG_W-1:0] rq_rpl_tag_next;
  reg [RQ_NUM_SHADOW*RQ_NUM_CKPT-1:0] rq_rpl_mask_next;
  integer next;

  always @* begin
    for (next = 0; next < RQ_NUM_SHADOW; next = next + 1) begin
      rq_rpl_live_next[next] = rq_rpl_live_q[next] & ~rq_rpl_killed[next];
      rq_rpl_tag_next[next*RQ_TAG_W+:RQ_TAG_W] = rq_rpl_tag_q[next*RQ_TAG_W+:RQ_TAG_W];
      rq_rpl_mask_next[next*RQ_NUM_CKPT+:RQ_NUM_CKPT] =
          rq_rpl_mask_q[next*RQ_NUM_CKPT+:RQ_NUM_CKPT] & ~rq_ren_clear_vec;

      if (rq_rpl_last_hot[next]) begin
        rq_rpl_live_next[next] = 1'b0;
      end

      if (rq_rpl_slot_hot[next]) begin
        rq_rpl_live_next[next] = rq_rpl_load;
        rq_rpl_tag_next[next*RQ_TAG_W+:RQ_TAG_W] = rq_iq_is_rd_tag[RQ_PORT_LOAD*RQ_TAG_W+:RQ_TAG_W];
        rq_rpl_mask_next[next*RQ_NUM_CKPT+:RQ_NUM_CKPT] = rq_rpl_load_mask & ~rq_ren_clear_vec;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_rpl_slot_q <= 2'd0;
      rq_rpl_live_q <= {RQ_NUM_SHADOW{1'b0}};
      rq_rpl_tag_q <= {RQ_NUM_SHADOW * RQ_TAG_W{1'b0}};
      rq_rpl_mask_q <= {RQ_NUM_SHADOW * RQ_NUM_CKPT{1'b0}};
      rq_rpl_kill_q <= {RQ_NUM_PORTS{1'b0}};
      rq_rpl_replay_q <= 1'b0;
    end else begin
      rq_rpl_slot_q <= rq_rpl_slot_q + 2'd1;
      rq_rpl_live_q <= rq_flush ? {RQ_NUM_SHADOW{1'b0}} : rq_rpl_live_next;
      rq_rpl_tag_q <= rq_rpl_tag_next;
      rq_rpl_mask_q <= rq_rpl_mask_next;
      rq_rpl_kill_q <= rq_flush ? {RQ_NUM_PORTS{1'b0}} : rq_rpl_kill;
      rq_rpl_replay_q <= |rq_rpl_cancel_vec;
    end
  end

endmodule
