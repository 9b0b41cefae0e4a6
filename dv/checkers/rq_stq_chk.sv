// DS stage invariants
module rq_stq_chk (
    clk,
    rst_n,
    rq_flush,
    rq_ren_kill_vec,
    rq_stq_valid_q,
    rq_stq_src_rdy_q,
    rq_stq_src_vec_q,
    rq_stq_mask_q,
    rq_stq_take,
    rq_stq_wr_valid,
    rq_stq_wr_entry,
    rq_stq_wr_port,
    rq_stq_wr_class,
    rq_stq_wr_src_tag,
    rq_stq_wr_src_rdy,
    rq_stq_wr_src_vec,
    rq_iq_free_vec,
    rq_evt_stall_region,
    rq_rpl_live_q
);

  `include "rq_defs.vh"

  parameter SPLIT = 0;

  localparam SOURCES = 2 * RQ_SLOTS;

  input logic clk;
  input logic rst_n;
  input logic rq_flush;
  input logic [RQ_NUM_CKPT-1:0] rq_ren_kill_vec;
  input logic [RQ_SLOTS-1:0] rq_stq_valid_q;
  input logic [SOURCES-1:0] rq_stq_src_rdy_q;
  input logic [SOURCES*RQ_NUM_SHADOW-1:0] rq_stq_src_vec_q;
  input logic [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_stq_mask_q;
  input logic rq_stq_take;
  input logic [RQ_SLOTS-1:0] rq_stq_wr_valid;
  input logic [RQ_SLOTS*RQ_ENTRY_W-1:0] rq_stq_wr_entry;
  input logic [RQ_SLOTS*RQ_PORT_W-1:0] rq_stq_wr_port;
  input logic [RQ_SLOTS*RQ_CLASS_W-1:0] rq_stq_wr_class;
  input logic [SOURCES*RQ_TAG_W-1:0] rq_stq_wr_src_tag;
  input logic [SOURCES-1:0] rq_stq_wr_src_rdy;
  input logic [SOURCES*RQ_NUM_SHADOW-1:0] rq_stq_wr_src_vec;
  input logic [RQ_NUM_ENTRIES-1:0] rq_iq_free_vec;
  input logic [RQ_NUM_REGIONS-1:0] rq_evt_stall_region;
  input logic [RQ_NUM_SHADOW-1:0] rq_rpl_live_q;

  // summaries of the held bundle
  logic [RQ_NUM_SHADOW-1:0] held_bits;
  logic [SOURCES-1:0] vec_busy;
  logic [RQ_SLOTS-1:0] killed;

  always_comb begin
    held_bits = '0;
    vec_busy  = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (rq_stq_valid_q[source/2]) begin
        held_bits |= rq_stq_src_vec_q[source*RQ_NUM_SHADOW+:RQ_NUM_SHADOW];
        vec_busy[source] = |rq_stq_src_vec_q[source*RQ_NUM_SHADOW+:RQ_NUM_SHADOW] &&
            !rq_stq_src_rdy_q[source];
      end
    end
    for (int slot = 0; slot < RQ_SLOTS; slot++) begin
      killed[slot] = |(rq_stq_mask_q[slot*RQ_NUM_CKPT+:RQ_NUM_CKPT] & rq_ren_kill_vec);
    end
  end

  a_vec_live :
  assert property (@(posedge clk) disable iff (!rst_n) (held_bits & ~rq_rpl_live_q) == '0)
  else $error("DS holds shadow bits %b of slots not live (%b)", held_bits, rq_rpl_live_q);

  a_vec_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) vec_busy == '0)
  else $error("pending DS source holds a shadow vector: %b", vec_busy);

  a_take_when_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_stq_take == ((rq_stq_valid_q & ~rq_stq_wr_valid) == '0))
  else $error("take %b does not match the ops left in DS", rq_stq_take);

  a_killed_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rq_stq_take |=> (rq_stq_valid_q & $past(killed)) == '0)
  else $error("killed op still held in DS");

  a_stall_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rq_evt_stall_region))
  else $error("stall region %b is not one-hot", rq_evt_stall_region);

  if (!SPLIT) begin : g_full
    a_stall_full :
    assert property (@(posedge clk) disable iff (!rst_n) rq_evt_stall_region[1:0] == '0)
    else $error("full build reports a narrow region stall");
  end

  for (genvar slot = 0; slot < RQ_SLOTS; slot++) begin : g_slot
    logic [RQ_ENTRY_W-1:0] entry;
    logic [RQ_CLASS_W-1:0] op_class;
    logic [ RQ_PORT_W-1:0] port;
    logic [  RQ_TAG_W-1:0] limit;

    assign entry = rq_stq_wr_entry[slot*RQ_ENTRY_W+:RQ_ENTRY_W];
    assign op_class = rq_stq_wr_class[slot*RQ_CLASS_W+:RQ_CLASS_W];
    assign port = rq_stq_wr_port[slot*RQ_PORT_W+:RQ_PORT_W];

    a_write_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_stq_wr_valid[slot] |-> rq_stq_valid_q[slot])
    else $error("slot %0d written while empty", slot);

    a_entry_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_stq_wr_valid[slot] |-> rq_iq_free_vec[entry])
    else $error("slot %0d written into busy entry %0d", slot, entry);

    a_port_class :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_stq_wr_valid[slot] |->
        (op_class == RQ_CLASS_ALU && port <= RQ_PORT_MULDIV) ||
        (op_class == RQ_CLASS_BRANCH && port == RQ_PORT_ALUBR) ||
        ((op_class == RQ_CLASS_MUL || op_class == RQ_CLASS_DIV) && port == RQ_PORT_MULDIV) ||
        (op_class == RQ_CLASS_LOAD && port == RQ_PORT_LOAD) ||
        (op_class == RQ_CLASS_STORE && port == RQ_PORT_STA))
    else $error("slot %0d class %0d bound to port %0d", slot, op_class, port);

    for (genvar older = 0; older < slot; older++) begin : g_older
      a_entry_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          rq_stq_wr_valid[slot] && rq_stq_wr_valid[older] |->
          entry != rq_stq_wr_entry[older*RQ_ENTRY_W+:RQ_ENTRY_W])
      else $error("slots %0d and %0d written into entry %0d", older, slot, entry);

      a_in_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          rq_stq_wr_valid[slot] && rq_stq_valid_q[older] |-> rq_stq_wr_valid[older])
      else $error("slot %0d written while older slot %0d stays", slot, older);
    end

    if (SPLIT) begin : g_split
      // widest tag the region compares, minus one
      assign limit = entry < RQ_R6_BASE ? 7'd31 : entry < RQ_R7_BASE ? 7'd63 : 7'd127;

      for (genvar operand = 0; operand < 2; operand++) begin : g_operand
        localparam SOURCE = 2 * slot + operand;

        a_region_width :
        assert property (@(posedge clk) disable iff (!rst_n)
            rq_stq_wr_valid[slot] &&
            (!rq_stq_wr_src_rdy[SOURCE] ||
             rq_stq_wr_src_vec[SOURCE*RQ_NUM_SHADOW+:RQ_NUM_SHADOW] != '0) |->
            rq_stq_wr_src_tag[SOURCE*RQ_TAG_W+:RQ_TAG_W] <= limit)
        else
          $error(
              "pending tag %0d written into entry %0d",
              rq_stq_wr_src_tag[SOURCE*RQ_TAG_W+:RQ_TAG_W],
              entry
          );
      end
    end
  end

endmodule

bind rq_top rq_stq_chk #(
    .SPLIT(RQ_SPLIT)
) u_stq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_flush(rq_flush),
    .rq_ren_kill_vec(rq_ren_kill_vec),
    .rq_stq_valid_q(u_stq.rq_stq_valid_q),
    .rq_stq_src_rdy_q(u_stq.rq_stq_src_rdy_q),
    .rq_stq_src_vec_q(u_stq.rq_stq_src_vec_q),
    .rq_stq_mask_q(u_stq.rq_stq_mask_q),
    .rq_stq_take(rq_stq_take),
    .rq_stq_wr_valid(rq_stq_wr_valid),
    .rq_stq_wr_entry(rq_stq_wr_entry),
    .rq_stq_wr_port(rq_stq_wr_port),
    .rq_stq_wr_class(rq_stq_wr_class),
    .rq_stq_wr_src_tag(rq_stq_wr_src_tag),
    .rq_stq_wr_src_rdy(rq_stq_wr_src_rdy),
    .rq_stq_wr_src_vec(rq_stq_wr_src_vec),
    .rq_iq_free_vec(rq_iq_free_vec),
    .rq_evt_stall_region(rq_evt_stall_region),
    .rq_rpl_live_q(u_rpl.rq_rpl_live_q)
);
