// DS stage: holds one renamed bundle until its ops are written into the queue.
// Every cycle the held sources snoop the tag buses, each op is bound to a port
// and given a free entry in slot order, and the first op without room stalls
// itself and every younger op. In the split build an op goes to the narrowest
// region that can compare its widest pending source.
module rq_stq (
    clk,
    rst_n,
    rq_flush,
    rq_ren_kill_vec,
    rq_ren_clear_vec,
    rq_ren_rn2_valid,
    rq_ren_rn2_class,
    rq_ren_rn2_src_tag,
    rq_ren_rn2_dst_tag,
    rq_ren_rn2_mask,
    rq_ren_rn2_ckpt,
    rq_ren_rn2_payload,
    rq_bsy_rn2_rdy,
    rq_bsy_rn2_vec,
    rq_stq_take,
    rq_sel_wk_valid,
    rq_sel_wk_tag,
    rq_sel_wk_vec,
    rq_sel_ewk_valid,
    rq_sel_ewk_tag,
    rq_rpl_cancel_vec,
    rq_rpl_confirm_vec,
    rq_iq_free_vec,
    rq_iq_port_cnt,
    rq_stq_wr_valid,
    rq_stq_wr_entry,
    rq_stq_wr_hot,
    rq_stq_wr_port,
    rq_stq_wr_class,
    rq_stq_wr_src_tag,
    rq_stq_wr_src_rdy,
    rq_stq_wr_src_vec,
    rq_stq_wr_src_ematch,
    rq_stq_wr_dst_tag,
    rq_stq_wr_mask,
    rq_stq_wr_ckpt,
    rq_stq_wr_payload,
    rq_evt_stall_region
);

  `include "rq_defs.vh"

  parameter NUM_ENTRIES = 64;
  parameter SPLIT = 0;

  localparam SOURCES = 2 * RQ_SLOTS;
  localparam R7_SIZE = NUM_ENTRIES - RQ_R7_BASE;

  input wire clk;
  input wire rst_n;
  input wire rq_flush;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_kill_vec;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_clear_vec;

  // RN2 bundle
  input wire [RQ_SLOTS-1:0] rq_ren_rn2_valid;
  input wire [RQ_SLOTS*RQ_CLASS_W-1:0] rq_ren_rn2_class;
  input wire [SOURCES*RQ_TAG_W-1:0] rq_ren_rn2_src_tag;
  input wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rn2_dst_tag;
  input wire [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_ren_rn2_mask;
  input wire [RQ_SLOTS*RQ_CKPT_W-1:0] rq_ren_rn2_ckpt;
  input wire [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_ren_rn2_payload;
  input wire [SOURCES-1:0] rq_bsy_rn2_rdy;
  input wire [SOURCES*RQ_NUM_SHADOW-1:0] rq_bsy_rn2_vec;
  output wire rq_stq_take;

  // tag buses
  input wire [RQ_NUM_BUSES-1:0] rq_sel_wk_valid;
  input wire [RQ_NUM_BUSES*RQ_TAG_W-1:0] rq_sel_wk_tag;
  input wire [RQ_NUM_BUSES*RQ_NUM_SHADOW-1:0] rq_sel_wk_vec;
  input wire [RQ_NUM_LATE_BUSES-1:0] rq_sel_ewk_valid;
  input wire [RQ_NUM_LATE_BUSES*RQ_TAG_W-1:0] rq_sel_ewk_tag;
  input wire [RQ_NUM_SHADOW-1:0] rq_rpl_cancel_vec;
  input wire [RQ_NUM_SHADOW-1:0] rq_rpl_confirm_vec;

  // queue state
  input wire [NUM_ENTRIES-1:0] rq_iq_free_vec;
  // ports 4 and 5 take one class each and need no count
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RQ_NUM_PORTS*RQ_CNT_W-1:0] rq_iq_port_cnt;
  /* verilator lint_on UNUSEDSIGNAL */

  // queue write
  output reg [RQ_SLOTS-1:0] rq_stq_wr_valid;
  output reg [RQ_SLOTS*RQ_ENTRY_W-1:0] rq_stq_wr_entry;
  output reg [RQ_SLOTS*NUM_ENTRIES-1:0] rq_stq_wr_hot;
  output reg [RQ_SLOTS*RQ_PORT_W-1:0] rq_stq_wr_port;
  output wire [RQ_SLOTS*RQ_CLASS_W-1:0] rq_stq_wr_class;
  output wire [SOURCES*RQ_TAG_W-1:0] rq_stq_wr_src_tag;
  output reg [SOURCES-1:0] rq_stq_wr_src_rdy;
  output reg [SOURCES*RQ_NUM_SHADOW-1:0] rq_stq_wr_src_vec;
  output reg [SOURCES*RQ_NUM_LATE_BUSES-1:0] rq_stq_wr_src_ematch;
  output wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_stq_wr_dst_tag;
  output reg [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_stq_wr_mask;
  output wire [RQ_SLOTS*RQ_CKPT_W-1:0] rq_stq_wr_ckpt;
  output wire [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_stq_wr_payload;

  output wire [RQ_NUM_REGIONS-1:0] rq_evt_stall_region;

  // DS register
  reg [RQ_SLOTS-1:0] rq_stq_valid_q;
  reg [RQ_SLOTS*RQ_CLASS_W-1:0] rq_stq_class_q;
  reg [SOURCES*RQ_TAG_W-1:0] rq_stq_src_tag_q;
  reg [SOURCES-1:0] rq_stq_src_rdy_q;
  reg [SOURCES*RQ_NUM_SHADOW-1:0] rq_stq_src_vec_q;
  reg [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_stq_mask_q;
  reg [RQ_SLOTS*RQ_TAG_W-1:0] rq_stq_dst_tag_q;
  reg [RQ_SLOTS*RQ_CKPT_W-1:0] rq_stq_ckpt_q;
  reg [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_stq_payload_q;
  reg [RQ_NUM_REGIONS-1:0] rq_stq_stall_region_q;

  assign rq_stq_wr_class = rq_stq_class_q;
  assign rq_stq_wr_src_tag = rq_stq_src_tag_q;
  assign rq_stq_wr_dst_tag = rq_stq_dst_tag_q;
  assign rq_stq_wr_ckpt = rq_stq_ckpt_q;
  assign rq_stq_wr_payload = rq_stq_payload_q;
  assign rq_evt_stall_region = rq_stq_stall_region_q;

  // source snoop
  reg [SOURCES-1:0] rq_stq_pending_ds;
  reg [SOURCES*2-1:0] rq_stq_src_width_ds;
  reg [RQ_TAG_W-1:0] src_tag;
  reg [RQ_NUM_SHADOW-1:0] src_vec;
  reg src_firm;
  reg src_hit;
  reg [RQ_NUM_SHADOW-1:0] src_hit_vec;
  reg src_rdy_next;
  reg [RQ_NUM_SHADOW-1:0] src_vec_next;
  integer source;
  integer bus;

  always @* begin
    rq_stq_wr_src_rdy = {SOURCES{1'b0}};
    rq_stq_wr_src_vec = {SOURCES * RQ_NUM_SHADOW{1'b0}};
    rq_stq_wr_src_ematch = {SOURCES * RQ_NUM_LATE_BUSES{1'b0}};
    rq_stq_pending_ds = {SOURCES{1'b0}};
    rq_stq_src_width_ds = {SOURCES * 2{1'b0}};
    for (source = 0; source < SOURCES; source = source + 1) begin
      src_tag = rq_stq_src_tag_q[source*RQ_TAG_W+:RQ_TAG_W];
      src_vec = rq_stq_src_vec_q[source*RQ_NUM_SHADOW+:RQ_NUM_SHADOW];
      src_firm = rq_stq_src_rdy_q[source] & ~|src_vec;

      // width class from the state at the start of the cycle
      rq_stq_pending_ds[source] = ~src_firm;
      if (src_tag[RQ_TAG_W-1]) begin
        rq_stq_src_width_ds[source*2+:2] = RQ_REGION_R7;
      end else if (src_tag[RQ_TAG_W-2]) begin
        rq_stq_src_width_ds[source*2+:2] = RQ_REGION_R6;
      end else begin
        rq_stq_src_width_ds[source*2+:2] = RQ_REGION_R5;
      end

      src_hit = 1'b0;
      src_hit_vec = {RQ_NUM_SHADOW{1'b0}};
      for (bus = 0; bus < RQ_NUM_BUSES; bus = bus + 1) begin
        if (rq_sel_wk_valid[bus] && rq_sel_wk_tag[bus*RQ_TAG_W+:RQ_TAG_W] == src_tag) begin
          src_hit = ~src_firm;
          src_hit_vec = src_hit_vec | rq_sel_wk_vec[bus*RQ_NUM_SHADOW+:RQ_NUM_SHADOW];
        end
      end

      src_rdy_next = src_hit | rq_stq_src_rdy_q[source];
      src_vec_next = src_hit ? src_hit_vec : src_vec;
      if (|(src_vec_next & rq_rpl_cancel_vec)) begin
        src_rdy_next = 1'b0;
        src_vec_next = {RQ_NUM_SHADOW{1'b0}};
      end else begin
        src_vec_next = src_vec_next & ~rq_rpl_confirm_vec;
      end
      rq_stq_wr_src_rdy[source] = src_rdy_next;
      rq_stq_wr_src_vec[source*RQ_NUM_SHADOW+:RQ_NUM_SHADOW] = src_vec_next;

      // early compare for the late buses
      for (bus = 0; bus < RQ_NUM_LATE_BUSES; bus = bus + 1) begin
        rq_stq_wr_src_ematch[source*RQ_NUM_LATE_BUSES+bus] = (~src_rdy_next | |src_vec_next) &
            rq_sel_ewk_valid[bus] && rq_sel_ewk_tag[bus*RQ_TAG_W+:RQ_TAG_W] == src_tag;
      end
    end
  end

  // kill and clear
  reg [RQ_SLOTS-1:0] rq_stq_killed_ds;
  reg [RQ_SLOTS-1:0] rq_stq_rn2_killed;
  reg [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_stq_rn2_mask;
  integer slot;

  always @* begin
    for (slot = 0; slot < RQ_SLOTS; slot = slot + 1) begin
      rq_stq_killed_ds[slot] = |(rq_stq_mask_q[slot*RQ_NUM_CKPT+:RQ_NUM_CKPT] & rq_ren_kill_vec);
      rq_stq_wr_mask[slot*RQ_NUM_CKPT+:RQ_NUM_CKPT] =
          rq_stq_mask_q[slot*RQ_NUM_CKPT+:RQ_NUM_CKPT] & ~rq_ren_clear_vec;
      rq_stq_rn2_killed[slot] = |(rq_ren_rn2_mask[slot*RQ_NUM_CKPT+:RQ_NUM_CKPT] & rq_ren_kill_vec);
      rq_stq_rn2_mask[slot*RQ_NUM_CKPT+:RQ_NUM_CKPT] =
          rq_ren_rn2_mask[slot*RQ_NUM_CKPT+:RQ_NUM_CKPT] & ~rq_ren_clear_vec;
    end
  end

  // narrowest region per op
  reg [2*RQ_SLOTS-1:0] rq_stq_region_ds;
  reg [1:0] op_region;
  reg [1:0] src_region;
  integer op;
  integer operand;

  always @* begin
    for (op = 0; op < RQ_SLOTS; op = op + 1) begin
      op_region = SPLIT ? RQ_REGION_R5 : RQ_REGION_R7;
      for (operand = 0; operand < 2; operand = operand + 1) begin
        src_region = rq_stq_src_width_ds[(2*op+operand)*2+:2];
        if (rq_stq_pending_ds[2*op+operand] && src_region > op_region) begin
          op_region = src_region;
        end
      end
      rq_stq_region_ds[op*2+:2] = op_region;
    end
  end

  // free entries per region
  // Each pick also comes as a one-hot over the whole queue, which the queue
  // and the age matrix take as their write enables without a decode.
  wire [4*RQ_ENTRY_W-1:0] rq_stq_pick_index[0:RQ_NUM_REGIONS-1];
  wire [4*NUM_ENTRIES-1:0] rq_stq_pick_hot[0:RQ_NUM_REGIONS-1];
  wire [3:0] rq_stq_pick_valid[0:RQ_NUM_REGIONS-1];
  genvar pick;

  generate
    if (SPLIT) begin : g_split
      wire [4*RQ_R5_SIZE-1:0] hot_r5;
      wire [4*RQ_R6_SIZE-1:0] hot_r6;
      wire [4*R7_SIZE-1:0] hot_r7;

      rq_stq_pick #(
          .WIDTH  (RQ_R5_SIZE),
          .INDEX_W(RQ_ENTRY_W)
      ) u_pick_r5 (
          .rq_pick_free (rq_iq_free_vec[RQ_R5_BASE+:RQ_R5_SIZE]),
          .rq_pick_index(rq_stq_pick_index[RQ_REGION_R5]),
          .rq_pick_hot  (hot_r5),
          .rq_pick_valid(rq_stq_pick_valid[RQ_REGION_R5])
      );

      rq_stq_pick #(
          .WIDTH  (RQ_R6_SIZE),
          .INDEX_W(RQ_ENTRY_W)
      ) u_pick_r6 (
          .rq_pick_free (rq_iq_free_vec[RQ_R6_BASE+:RQ_R6_SIZE]),
          .rq_pick_index(rq_stq_pick_index[RQ_REGION_R6]),
          .rq_pick_hot  (hot_r6),
          .rq_pick_valid(rq_stq_pick_valid[RQ_REGION_R6])
      );

      rq_stq_pick #(
          .WIDTH  (R7_SIZE),
          .INDEX_W(RQ_ENTRY_W)
      ) u_pick_r7 (
          .rq_pick_free (rq_iq_free_vec[RQ_R7_BASE+:R7_SIZE]),
          .rq_pick_index(rq_stq_pick_index[RQ_REGION_R7]),
          .rq_pick_hot  (hot_r7),
          .rq_pick_valid(rq_stq_pick_valid[RQ_REGION_R7])
      );

      // one-hots placed at their region's entries
      for (pick = 0; pick < 4; pick = pick + 1) begin : g_hot
        assign rq_stq_pick_hot[RQ_REGION_R5][pick*NUM_ENTRIES+:NUM_ENTRIES] =
            {{(NUM_ENTRIES - RQ_R5_SIZE) {1'b0}}, hot_r5[pick*RQ_R5_SIZE+:RQ_R5_SIZE]} << RQ_R5_BASE;
        assign rq_stq_pick_hot[RQ_REGION_R6][pick*NUM_ENTRIES+:NUM_ENTRIES] =
            {{(NUM_ENTRIES - RQ_R6_SIZE) {1'b0}}, hot_r6[pick*RQ_R6_SIZE+:RQ_R6_SIZE]} << RQ_R6_BASE;
        assign rq_stq_pick_hot[RQ_REGION_R7][pick*NUM_ENTRIES+:NUM_ENTRIES] =
            {{(NUM_ENTRIES - R7_SIZE) {1'b0}}, hot_r7[pick*R7_SIZE+:R7_SIZE]} << RQ_R7_BASE;
      end
    end else begin : g_full
      rq_stq_pick #(
          .WIDTH  (NUM_ENTRIES),
          .INDEX_W(RQ_ENTRY_W)
      ) u_pick (
          .rq_pick_free (rq_iq_free_vec),
          .rq_pick_index(rq_stq_pick_index[RQ_REGION_R7]),
          .rq_pick_hot  (rq_stq_pick_hot[RQ_REGION_R7]),
          .rq_pick_valid(rq_stq_pick_valid[RQ_REGION_R7])
      );

      assign rq_stq_pick_index[RQ_REGION_R5] = {4 * RQ_ENTRY_W{1'b0}};
      assign rq_stq_pick_hot[RQ_REGION_R5]   = {4 * NUM_ENTRIES{1'b0}};
      assign rq_stq_pick_valid[RQ_REGION_R5] = 4'd0;
      assign rq_stq_pick_index[RQ_REGION_R6] = {4 * RQ_ENTRY_W{1'b0}};
      assign rq_stq_pick_hot[RQ_REGION_R6]   = {4 * NUM_ENTRIES{1'b0}};
      assign rq_stq_pick_valid[RQ_REGION_R6] = 4'd0;
    end
  endgenerate

  function [RQ_ENTRY_W-1:0] region_base;
    input [1:0] region;
    begin
      if (!SPLIT) begin
        region_base = {RQ_ENTRY_W{1'b0}};
      end else if (region == RQ_REGION_R5) begin
        region_base = RQ_R5_BASE;
      end else if (region == RQ_REGION_R6) begin
        region_base = RQ_R6_BASE;
      end else begin
        region_base = RQ_R7_BASE;
      end
    end
  endfunction

  // entry choice in slot order
  reg [RQ_SLOTS-1:0] rq_stq_placed_ds;
  reg [3*RQ_NUM_REGIONS-1:0] used;
  reg [1:0] used_region;
  reg [2:0] used_count;
  reg room;
  reg in_order;
  reg [2:0] valid_count;
  integer place;
  integer region;

  always @* begin
    rq_stq_placed_ds = {RQ_SLOTS{1'b0}};
    rq_stq_wr_entry = {RQ_SLOTS * RQ_ENTRY_W{1'b0}};
    rq_stq_wr_hot = {RQ_SLOTS * NUM_ENTRIES{1'b0}};
    used = {3 * RQ_NUM_REGIONS{1'b0}};
    in_order = 1'b1;
    for (place = 0; place < RQ_SLOTS; place = place + 1) begin
      room = 1'b0;
      used_region = RQ_REGION_R7;
      for (region = RQ_NUM_REGIONS - 1; region >= 0; region = region - 1) begin
        if (region >= rq_stq_region_ds[place*2+:2] &&
            rq_stq_pick_valid[region][used[region*3+:2]]) begin
          room = 1'b1;
          used_region = region[1:0];
        end
      end

      used_count = used[used_region*3+:3];
      if (rq_stq_valid_q[place] && in_order && room) begin
        rq_stq_placed_ds[place] = 1'b1;
        rq_stq_wr_entry[place*RQ_ENTRY_W+:RQ_ENTRY_W] = region_base(used_region) +
            rq_stq_pick_index[used_region][used_count[1:0]*RQ_ENTRY_W+:RQ_ENTRY_W];
        rq_stq_wr_hot[place*NUM_ENTRIES+:NUM_ENTRIES] =
            rq_stq_pick_hot[used_region][used_count[1:0]*NUM_ENTRIES+:NUM_ENTRIES];
        used[used_region*3+:3] = used_count + 3'd1;
      end else if (rq_stq_valid_q[place]) begin
        in_order = 1'b0;
      end
    end

    // In the full build the k-th valid op takes the k-th free entry or none,
    // so its one-hot needs no placement result. An op without room finds it
    // empty, and so does every op behind it.
    valid_count = 3'd0;
    if (!SPLIT) begin
      for (place = 0; place < RQ_SLOTS; place = place + 1) begin
        rq_stq_wr_hot[place*NUM_ENTRIES+:NUM_ENTRIES] = rq_stq_valid_q[place] ?
            rq_stq_pick_hot[RQ_REGION_R7][valid_count[1:0]*NUM_ENTRIES+:NUM_ENTRIES] :
            {NUM_ENTRIES{1'b0}};
        valid_count = valid_count + {2'd0, rq_stq_valid_q[place]};
      end
    end
  end

  // port binding
  reg [2*4-1:0] rank;
  reg [RQ_PORT_W*4-1:0] port_by_rank;
  reg [1:0] alu_order;
  reg [RQ_CNT_W-1:0] count_self;
  reg [RQ_CNT_W-1:0] count_other;
  reg [RQ_CLASS_W-1:0] op_class;
  integer port;
  integer other;
  integer bound;

  always @* begin
    rank = 8'd0;
    for (port = 0; port < 4; port = port + 1) begin
      count_self = rq_iq_port_cnt[port*RQ_CNT_W+:RQ_CNT_W];
      for (other = 0; other < 4; other = other + 1) begin
        count_other = rq_iq_port_cnt[other*RQ_CNT_W+:RQ_CNT_W];
        if (other != port &&
            (count_other < count_self || (count_other == count_self && other < port))) begin
          rank[port*2+:2] = rank[port*2+:2] + 2'd1;
        end
      end
    end

    port_by_rank = {RQ_PORT_W * 4{1'b0}};
    for (port = 0; port < 4; port = port + 1) begin
      port_by_rank[rank[port*2+:2]*RQ_PORT_W+:RQ_PORT_W] = port[RQ_PORT_W-1:0];
    end

    // the k-th alu op of the bundle takes the k-th least loaded port
    alu_order = 2'd0;
    for (bound = 0; bound < RQ_SLOTS; bound = bound + 1) begin
      op_class = rq_stq_class_q[bound*RQ_CLASS_W+:RQ_CLASS_W];
      case (op_class)
        RQ_CLASS_BRANCH: rq_stq_wr_port[bound*RQ_PORT_W+:RQ_PORT_W] = RQ_PORT_ALUBR;
        RQ_CLASS_MUL, RQ_CLASS_DIV: rq_stq_wr_port[bound*RQ_PORT_W+:RQ_PORT_W] = RQ_PORT_MULDIV;
        RQ_CLASS_LOAD: rq_stq_wr_port[bound*RQ_PORT_W+:RQ_PORT_W] = RQ_PORT_LOAD;
        RQ_CLASS_STORE: rq_stq_wr_port[bound*RQ_PORT_W+:RQ_PORT_W] = RQ_PORT_STA;
        default: begin
          rq_stq_wr_port[bound*RQ_PORT_W+:RQ_PORT_W] = port_by_rank[alu_order*RQ_PORT_W+:RQ_PORT_W];
          if (rq_stq_valid_q[bound]) begin
            alu_order = alu_order + 2'd1;
          end
        end
      endcase
    end
  end

  // write, take and stall
  // Write enables and take ignore this cycle's kill and flush, which arrive late
  // from the resolve inputs. The queue writes a killed op's entry as invalid, and
  // a killed op that found no room leaves DS at the end of the cycle.
  wire [RQ_SLOTS-1:0] rq_stq_done_ds = ~rq_stq_valid_q | rq_stq_placed_ds;
  wire [RQ_SLOTS-1:0] rq_stq_stuck_ds = rq_stq_valid_q & ~rq_stq_killed_ds & ~rq_stq_placed_ds;

  // In the full build every valid op is placed exactly when there is a free
  // entry for the last of them, so the early valid count picks one room bit.
  wire [2:0] rq_stq_valid_count = {2'd0, rq_stq_valid_q[0]} + {2'd0, rq_stq_valid_q[1]} +
      {2'd0, rq_stq_valid_q[2]} + {2'd0, rq_stq_valid_q[3]};
  wire [1:0] rq_stq_last_pick = rq_stq_valid_count[1:0] - 2'd1;
  wire rq_stq_room_all = (rq_stq_valid_count == 3'd0) |
      rq_stq_pick_valid[RQ_REGION_R7][rq_stq_last_pick];

  assign rq_stq_take = SPLIT ? &rq_stq_done_ds : rq_stq_room_all;

  always @* begin
    rq_stq_wr_valid = rq_stq_valid_q & rq_stq_placed_ds;
  end

  reg [RQ_NUM_REGIONS-1:0] rq_stq_stall_region;
  integer stall;

  always @* begin
    rq_stq_stall_region = {RQ_NUM_REGIONS{1'b0}};
    for (stall = RQ_SLOTS - 1; stall >= 0; stall = stall - 1) begin
      if (rq_stq_stuck_ds[stall]) begin
        rq_stq_stall_region = {RQ_NUM_REGIONS{1'b0}};
        rq_stq_stall_region[rq_stq_region_ds[stall*2+:2]] = 1'b1;
      end
    end
  end

  // DS register update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_stq_valid_q <= {RQ_SLOTS{1'b0}};
      rq_stq_class_q <= {RQ_SLOTS * RQ_CLASS_W{1'b0}};
      rq_stq_src_tag_q <= {SOURCES * RQ_TAG_W{1'b0}};
      rq_stq_src_rdy_q <= {SOURCES{1'b1}};
      rq_stq_src_vec_q <= {SOURCES * RQ_NUM_SHADOW{1'b0}};
      rq_stq_mask_q <= {RQ_SLOTS * RQ_NUM_CKPT{1'b0}};
      rq_stq_stall_region_q <= {RQ_NUM_REGIONS{1'b0}};
    end else begin
      rq_stq_stall_region_q <= rq_flush ? {RQ_NUM_REGIONS{1'b0}} : rq_stq_stall_region;
      if (rq_flush) begin
        rq_stq_valid_q <= {RQ_SLOTS{1'b0}};
      end else if (rq_stq_take) begin
        rq_stq_valid_q <= rq_ren_rn2_valid & ~rq_stq_rn2_killed;
        rq_stq_class_q <= rq_ren_rn2_class;
        rq_stq_src_tag_q <= rq_ren_rn2_src_tag;
        rq_stq_src_rdy_q <= rq_bsy_rn2_rdy;
        rq_stq_src_vec_q <= rq_bsy_rn2_vec;
        rq_stq_mask_q <= rq_stq_rn2_mask;
      end else begin
        rq_stq_valid_q <= rq_stq_stuck_ds;
        rq_stq_src_rdy_q <= rq_stq_wr_src_rdy;
        rq_stq_src_vec_q <= rq_stq_wr_src_vec;
        rq_stq_mask_q <= rq_stq_wr_mask;
      end
    end
  end

  // payload side, no reset needed
  always @(posedge clk) begin
    if (rq_stq_take) begin
      rq_stq_dst_tag_q <= rq_ren_rn2_dst_tag;
      rq_stq_ckpt_q <= rq_ren_rn2_ckpt;
      rq_stq_payload_q <= rq_ren_rn2_payload;
    end
  end

endmodule
