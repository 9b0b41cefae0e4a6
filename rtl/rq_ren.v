// Rename: skid register, RN1 and RN2
//
// A bundle enters RN1 from the skid register or straight from dispatch. RN1
// reads the speculative map, takes new tags from the tag buffer, resolves the
// in-bundle RAW/WAW bypass and writes the map at the end of the cycle, so the
// next bundle always sees this one's renames. RN2 holds the renamed bundle for
// DS, copies the map into each branch's checkpoint while it waits, and raises
// the rename report in the cycle it moves on. Mispredicts restore the map from a
// checkpoint in one cycle and flushes restore it from the committed map.
module rq_ren (
    clk,
    rst_n,
    rq_disp_valid,
    rq_disp_ready,
    rq_disp_class,
    rq_disp_rs1,
    rq_disp_rs2,
    rq_disp_rd,
    rq_disp_mask,
    rq_disp_ckpt,
    rq_disp_payload,
    rq_rpt_valid,
    rq_rpt_new_tag,
    rq_rpt_old_tag,
    rq_br_valid,
    rq_br_mispredict,
    rq_br_tag,
    rq_cmt_valid,
    rq_cmt_rd,
    rq_cmt_new_tag,
    rq_flush,
    rq_fl_head_tag,
    rq_fl_count,
    rq_fl_primed,
    rq_ren_alloc_valid,
    rq_ren_alloc_tag,
    rq_ren_alloc_mask,
    rq_ren_kill_vec,
    rq_ren_clear_vec,
    rq_ren_release_vec,
    rq_ren_rn2_valid,
    rq_ren_rn2_class,
    rq_ren_rn2_src_tag,
    rq_ren_rn2_dst_tag,
    rq_ren_rn2_mask,
    rq_ren_rn2_ckpt,
    rq_ren_rn2_payload,
    rq_stq_take,
    rq_evt_renamed,
    rq_evt_stall_tags,
    rq_evt_stall_recover,
    rq_evt_mispredict,
    rq_evt_flush
);

  `include "rq_defs.vh"

  localparam MAP_W = RQ_NUM_AREGS * RQ_TAG_W;

  input wire clk;
  input wire rst_n;

  // dispatch
  input wire [RQ_SLOTS-1:0] rq_disp_valid;
  output wire rq_disp_ready;
  input wire [RQ_SLOTS*RQ_CLASS_W-1:0] rq_disp_class;
  input wire [RQ_SLOTS*RQ_AREG_W-1:0] rq_disp_rs1;
  input wire [RQ_SLOTS*RQ_AREG_W-1:0] rq_disp_rs2;
  input wire [RQ_SLOTS*RQ_AREG_W-1:0] rq_disp_rd;
  input wire [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_disp_mask;
  input wire [RQ_SLOTS*RQ_CKPT_W-1:0] rq_disp_ckpt;
  input wire [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_disp_payload;

  // rename report
  output wire [RQ_SLOTS-1:0] rq_rpt_valid;
  output wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_rpt_new_tag;
  output wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_rpt_old_tag;

  // branch resolve
  input wire rq_br_valid;
  input wire rq_br_mispredict;
  input wire [RQ_CKPT_W-1:0] rq_br_tag;

  // commit
  input wire [RQ_SLOTS-1:0] rq_cmt_valid;
  input wire [RQ_SLOTS*RQ_AREG_W-1:0] rq_cmt_rd;
  input wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_cmt_new_tag;
  input wire rq_flush;

  // tag allocation
  input wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_fl_head_tag;
  input wire [4:0] rq_fl_count;
  input wire rq_fl_primed;
  output reg [RQ_SLOTS-1:0] rq_ren_alloc_valid;
  output reg [RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_alloc_tag;
  output reg [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_ren_alloc_mask;

  // checkpoint control
  output wire [RQ_NUM_CKPT-1:0] rq_ren_kill_vec;
  output wire [RQ_NUM_CKPT-1:0] rq_ren_clear_vec;
  output wire [RQ_NUM_CKPT-1:0] rq_ren_release_vec;

  // RN2 bundle
  output wire [RQ_SLOTS-1:0] rq_ren_rn2_valid;
  output wire [RQ_SLOTS*RQ_CLASS_W-1:0] rq_ren_rn2_class;
  output wire [2*RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rn2_src_tag;
  output wire [RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rn2_dst_tag;
  output wire [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_ren_rn2_mask;
  output wire [RQ_SLOTS*RQ_CKPT_W-1:0] rq_ren_rn2_ckpt;
  output wire [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_ren_rn2_payload;
  input wire rq_stq_take;

  // events
  output reg [2:0] rq_evt_renamed;
  output reg rq_evt_stall_tags;
  output reg rq_evt_stall_recover;
  output reg rq_evt_mispredict;
  output reg rq_evt_flush;

  integer i;
  integer j;
  integer k;

  // skid register
  reg [RQ_SLOTS-1:0] rq_ren_skid_valid_q;
  reg [RQ_SLOTS*RQ_CLASS_W-1:0] rq_ren_skid_class_q;
  reg [RQ_SLOTS*RQ_AREG_W-1:0] rq_ren_skid_rs1_q;
  reg [RQ_SLOTS*RQ_AREG_W-1:0] rq_ren_skid_rs2_q;
  reg [RQ_SLOTS*RQ_AREG_W-1:0] rq_ren_skid_rd_q;
  reg [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_ren_skid_mask_q;
  reg [RQ_SLOTS*RQ_CKPT_W-1:0] rq_ren_skid_ckpt_q;
  reg [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_ren_skid_payload_q;

  // maps and checkpoints
  reg [MAP_W-1:0] rq_ren_map_q;
  reg [MAP_W-1:0] rq_ren_cmap_q;
  reg [MAP_W-1:0] rq_ren_ckpt_map_q[0:RQ_NUM_CKPT-1];
  reg [RQ_NUM_CKPT-1:0] rq_ren_ckpt_mask_q[0:RQ_NUM_CKPT-1];
  reg [RQ_NUM_CKPT-1:0] rq_ren_ckpt_live_q;

  // RN2 register
  reg [RQ_SLOTS-1:0] rq_ren_rn2_valid_q;
  reg [RQ_SLOTS*RQ_CLASS_W-1:0] rq_ren_rn2_class_q;
  reg [2*RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rn2_src_tag_q;
  reg [RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rn2_dst_tag_q;
  reg [RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rn2_old_tag_q;
  reg [RQ_SLOTS*RQ_AREG_W-1:0] rq_ren_rn2_rd_q;
  reg [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_ren_rn2_mask_q;
  reg [RQ_SLOTS*RQ_CKPT_W-1:0] rq_ren_rn2_ckpt_q;
  reg [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_ren_rn2_payload_q;

  // report and control registers
  reg [RQ_SLOTS-1:0] rq_ren_rpt_valid_q;
  reg [RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rpt_new_tag_q;
  reg [RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rpt_old_tag_q;
  reg rq_ren_ready_q;
  reg rq_ren_rebuild_q;

  // resolve decode
  wire rq_ren_br_kill = rq_br_valid & rq_br_mispredict & ~rq_flush;
  wire rq_ren_br_clear = rq_br_valid & ~rq_br_mispredict & ~rq_flush;
  wire [RQ_NUM_CKPT-1:0] rq_ren_br_onehot = {{(RQ_NUM_CKPT - 1) {1'b0}}, 1'b1} << rq_br_tag;
  wire rq_ren_restore = |rq_ren_kill_vec;

  reg [RQ_NUM_CKPT-1:0] rq_ren_holds_br;

  always @(*) begin
    for (k = 0; k < RQ_NUM_CKPT; k = k + 1) begin
      rq_ren_holds_br[k] = rq_ren_ckpt_live_q[k] & |(rq_ren_ckpt_mask_q[k] & rq_ren_br_onehot);
    end
  end

  // Each bit takes its own live bit, which keeps a 16:1 mux of the live bits off the kill path.
  assign rq_ren_kill_vec = rq_ren_br_onehot & rq_ren_ckpt_live_q & {RQ_NUM_CKPT{rq_ren_br_kill}};
  assign rq_ren_clear_vec = rq_ren_br_onehot & rq_ren_ckpt_live_q & {RQ_NUM_CKPT{rq_ren_br_clear}};
  assign rq_ren_release_vec = rq_flush ? {RQ_NUM_CKPT{1'b1}} :
      rq_ren_kill_vec | rq_ren_clear_vec | (rq_ren_restore ? rq_ren_holds_br : {RQ_NUM_CKPT{1'b0}});

  // RN1 bundle source
  wire rq_ren_skid_full = |rq_ren_skid_valid_q;
  wire rq_ren_transfer = rq_ren_ready_q & rq_disp_valid[0];

  wire [RQ_SLOTS-1:0] rq_ren_rn1_valid = rq_ren_skid_full ? rq_ren_skid_valid_q :
      rq_ren_transfer ? rq_disp_valid : {RQ_SLOTS{1'b0}};
  wire [RQ_SLOTS*RQ_CLASS_W-1:0] rq_ren_rn1_class = rq_ren_skid_full ?
      rq_ren_skid_class_q : rq_disp_class;
  wire [RQ_SLOTS*RQ_AREG_W-1:0] rq_ren_rn1_rs1 = rq_ren_skid_full ? rq_ren_skid_rs1_q : rq_disp_rs1;
  wire [RQ_SLOTS*RQ_AREG_W-1:0] rq_ren_rn1_rs2 = rq_ren_skid_full ? rq_ren_skid_rs2_q : rq_disp_rs2;
  wire [RQ_SLOTS*RQ_AREG_W-1:0] rq_ren_rn1_rd = rq_ren_skid_full ? rq_ren_skid_rd_q : rq_disp_rd;
  wire [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_ren_rn1_mask_in = rq_ren_skid_full ?
      rq_ren_skid_mask_q : rq_disp_mask;
  wire [RQ_SLOTS*RQ_CKPT_W-1:0] rq_ren_rn1_ckpt = rq_ren_skid_full ?
      rq_ren_skid_ckpt_q : rq_disp_ckpt;
  wire [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_ren_rn1_payload = rq_ren_skid_full ?
      rq_ren_skid_payload_q : rq_disp_payload;

  // RN1 kill, clear and tag demand
  // Tag demand ignores this cycle's kill, which arrives late from the resolve
  // inputs. Every op in RN1 is younger than a live branch, so a mispredict
  // kills the whole bundle, and tags it takes in that cycle return to the free
  // list with the checkpoint's vector.
  reg [RQ_SLOTS-1:0] rq_ren_rn1_alive;
  reg [RQ_SLOTS-1:0] rq_ren_rn1_writes;
  reg [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_ren_rn1_mask;
  reg [2:0] rq_ren_rn1_need;

  always @(*) begin
    rq_ren_rn1_need = 3'd0;
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      rq_ren_rn1_mask[i*RQ_NUM_CKPT+:RQ_NUM_CKPT] =
          rq_ren_rn1_mask_in[i*RQ_NUM_CKPT+:RQ_NUM_CKPT] & ~rq_ren_clear_vec;
      rq_ren_rn1_alive[i] = rq_ren_rn1_valid[i] &
          ~|(rq_ren_rn1_mask_in[i*RQ_NUM_CKPT+:RQ_NUM_CKPT] & rq_ren_kill_vec);
      rq_ren_rn1_writes[i] = rq_ren_rn1_valid[i] & (|rq_ren_rn1_rd[i*RQ_AREG_W+:RQ_AREG_W]);
      rq_ren_rn1_need = rq_ren_rn1_need + {2'd0, rq_ren_rn1_writes[i]};
    end
  end

  // RN1 advance
  wire rq_ren_rn2_free = ~|rq_ren_rn2_valid_q | rq_stq_take;
  wire rq_ren_tags_ok = rq_fl_count >= {2'd0, rq_ren_rn1_need};
  wire rq_ren_rn1_busy = |rq_ren_rn1_valid;
  wire rq_ren_rn1_go = rq_ren_rn1_busy & rq_ren_rn2_free & ~rq_ren_rebuild_q & ~rq_flush;
  wire rq_ren_advance = rq_ren_rn1_go & rq_ren_tags_ok;
  wire rq_ren_tag_stall = rq_ren_rn1_go & ~rq_ren_tags_ok & ~rq_ren_restore;

  // new tags and in-bundle bypass
  // A mispredict restores the map instead of taking these renames, so they
  // always see the map as it stood after the previous bundle.
  reg [RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rn1_new_tag;
  reg [RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rn1_old_tag;
  reg [2*RQ_SLOTS*RQ_TAG_W-1:0] rq_ren_rn1_src_tag;
  reg [MAP_W-1:0] rq_ren_map_renamed;
  reg [2:0] rq_ren_alloc_rank;
  reg [RQ_AREG_W-1:0] rq_ren_rs1;
  reg [RQ_AREG_W-1:0] rq_ren_rs2;
  reg [RQ_AREG_W-1:0] rq_ren_rd;
  reg [RQ_AREG_W-1:0] rq_ren_older_rd;

  always @(*) begin
    rq_ren_alloc_rank = 3'd0;
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      rq_ren_rn1_new_tag[i*RQ_TAG_W+:RQ_TAG_W] = {RQ_TAG_W{1'b0}};
      if (rq_ren_rn1_writes[i]) begin
        rq_ren_rn1_new_tag[i*RQ_TAG_W+:RQ_TAG_W] =
            rq_fl_head_tag[rq_ren_alloc_rank[RQ_SLOT_W-1:0]*RQ_TAG_W+:RQ_TAG_W];
      end
      rq_ren_alloc_rank = rq_ren_alloc_rank + {2'd0, rq_ren_rn1_writes[i]};
    end

    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      rq_ren_rs1 = rq_ren_rn1_rs1[i*RQ_AREG_W+:RQ_AREG_W];
      rq_ren_rs2 = rq_ren_rn1_rs2[i*RQ_AREG_W+:RQ_AREG_W];
      rq_ren_rd = rq_ren_rn1_rd[i*RQ_AREG_W+:RQ_AREG_W];

      rq_ren_rn1_src_tag[2*i*RQ_TAG_W+:RQ_TAG_W] = rq_ren_map_q[rq_ren_rs1*RQ_TAG_W+:RQ_TAG_W];
      rq_ren_rn1_src_tag[(2*i+1)*RQ_TAG_W+:RQ_TAG_W] = rq_ren_map_q[rq_ren_rs2*RQ_TAG_W+:RQ_TAG_W];
      rq_ren_rn1_old_tag[i*RQ_TAG_W+:RQ_TAG_W] = rq_ren_map_q[rq_ren_rd*RQ_TAG_W+:RQ_TAG_W];

      for (j = 0; j < i; j = j + 1) begin
        rq_ren_older_rd = rq_ren_rn1_rd[j*RQ_AREG_W+:RQ_AREG_W];
        if (rq_ren_rn1_writes[j] && rq_ren_older_rd == rq_ren_rs1) begin
          rq_ren_rn1_src_tag[2*i*RQ_TAG_W+:RQ_TAG_W] = rq_ren_rn1_new_tag[j*RQ_TAG_W+:RQ_TAG_W];
        end
        if (rq_ren_rn1_writes[j] && rq_ren_older_rd == rq_ren_rs2) begin
          rq_ren_rn1_src_tag[(2*i+1)*RQ_TAG_W+:RQ_TAG_W] = rq_ren_rn1_new_tag[j*RQ_TAG_W+:RQ_TAG_W];
        end
        if (rq_ren_rn1_writes[j] && rq_ren_older_rd == rq_ren_rd) begin
          rq_ren_rn1_old_tag[i*RQ_TAG_W+:RQ_TAG_W] = rq_ren_rn1_new_tag[j*RQ_TAG_W+:RQ_TAG_W];
        end
      end

      // x0 is never renamed
      if (rq_ren_rs1 == {RQ_AREG_W{1'b0}}) begin
        rq_ren_rn1_src_tag[2*i*RQ_TAG_W+:RQ_TAG_W] = {RQ_TAG_W{1'b0}};
      end
      if (rq_ren_rs2 == {RQ_AREG_W{1'b0}}) begin
        rq_ren_rn1_src_tag[(2*i+1)*RQ_TAG_W+:RQ_TAG_W] = {RQ_TAG_W{1'b0}};
      end
      if (rq_ren_rd == {RQ_AREG_W{1'b0}}) begin
        rq_ren_rn1_old_tag[i*RQ_TAG_W+:RQ_TAG_W] = {RQ_TAG_W{1'b0}};
      end
    end

    rq_ren_map_renamed = rq_ren_map_q;
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      if (rq_ren_rn1_writes[i]) begin
        rq_ren_map_renamed[rq_ren_rn1_rd[i*RQ_AREG_W+:RQ_AREG_W]*RQ_TAG_W+:RQ_TAG_W] =
            rq_ren_rn1_new_tag[i*RQ_TAG_W+:RQ_TAG_W];
      end
    end
  end

  // allocation request
  always @(*) begin
    rq_ren_alloc_valid = rq_ren_advance ? rq_ren_rn1_writes : {RQ_SLOTS{1'b0}};
    rq_ren_alloc_tag   = rq_ren_rn1_new_tag;
    rq_ren_alloc_mask  = rq_ren_rn1_mask;
  end

  // RN2 kill and advance
  reg [RQ_SLOTS-1:0] rq_ren_rn2_alive;
  reg [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_ren_rn2_mask_clr;
  reg [RQ_SLOTS-1:0] rq_ren_ckpt_wr;
  reg [RQ_SLOTS-1:0] rq_ren_image_wr;

  // The map image and the checkpoint mask are written in every cycle a branch
  // sits in RN2, without waiting for the take, kill or flush. The map holds
  // still while RN2 holds, and the checkpoint is not live before the branch
  // leaves, when the live bit takes the full condition.
  always @(*) begin
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      rq_ren_image_wr[i] = rq_ren_rn2_valid_q[i] &
          (rq_ren_rn2_class_q[i*RQ_CLASS_W+:RQ_CLASS_W] == RQ_CLASS_BRANCH);
      rq_ren_rn2_alive[i] = rq_ren_rn2_valid_q[i] &
          ~|(rq_ren_rn2_mask_q[i*RQ_NUM_CKPT+:RQ_NUM_CKPT] & rq_ren_kill_vec);
      rq_ren_rn2_mask_clr[i*RQ_NUM_CKPT+:RQ_NUM_CKPT] =
          rq_ren_rn2_mask_q[i*RQ_NUM_CKPT+:RQ_NUM_CKPT] & ~rq_ren_clear_vec;
      rq_ren_ckpt_wr[i] = rq_stq_take & ~rq_flush & rq_ren_rn2_alive[i] &
          (rq_ren_rn2_class_q[i*RQ_CLASS_W+:RQ_CLASS_W] == RQ_CLASS_BRANCH);
    end
  end

  // checkpoint images
  // The map already holds this bundle's renames, so each branch's image undoes
  // the writes of its younger slots with their old tags, oldest writer last.
  reg [RQ_SLOTS*MAP_W-1:0] rq_ren_ckpt_image;

  always @(*) begin
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      rq_ren_ckpt_image[i*MAP_W+:MAP_W] = rq_ren_map_q;
      for (j = RQ_SLOTS - 1; j > i; j = j - 1) begin
        if (rq_ren_rn2_valid_q[j] && |rq_ren_rn2_rd_q[j*RQ_AREG_W+:RQ_AREG_W]) begin
          rq_ren_ckpt_image[i*MAP_W+rq_ren_rn2_rd_q[j*RQ_AREG_W+:RQ_AREG_W]*RQ_TAG_W+:RQ_TAG_W] =
              rq_ren_rn2_old_tag_q[j*RQ_TAG_W+:RQ_TAG_W];
        end
      end
    end
  end

  // committed map update
  reg [MAP_W-1:0] rq_ren_cmap_next;

  always @(*) begin
    rq_ren_cmap_next = rq_ren_cmap_q;
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      if (rq_cmt_valid[i] && |rq_cmt_rd[i*RQ_AREG_W+:RQ_AREG_W]) begin
        rq_ren_cmap_next[rq_cmt_rd[i*RQ_AREG_W+:RQ_AREG_W]*RQ_TAG_W+:RQ_TAG_W] =
            rq_cmt_new_tag[i*RQ_TAG_W+:RQ_TAG_W];
      end
    end
  end

  // reset map
  wire [MAP_W-1:0] rq_ren_reset_map;

  genvar g;
  generate
    for (g = 0; g < RQ_NUM_AREGS; g = g + 1) begin : g_reset_map
      localparam [RQ_TAG_W-1:0] RESET_TAG = (g == 0) ? 0 : RQ_RESET_MAP_BASE + g;
      assign rq_ren_reset_map[g*RQ_TAG_W+:RQ_TAG_W] = RESET_TAG;
    end
  endgenerate

  // skid and ready next state
  wire [RQ_SLOTS-1:0] rq_ren_skid_valid_next = rq_flush ? {RQ_SLOTS{1'b0}} :
      rq_ren_advance ? {RQ_SLOTS{1'b0}} :
      (rq_ren_skid_full | rq_ren_transfer) ? rq_ren_rn1_alive : {RQ_SLOTS{1'b0}};
  wire rq_ren_rebuild_next = rq_flush | (rq_ren_rebuild_q & ~rq_fl_primed);
  wire rq_ren_ready_next = ~rq_ren_rebuild_next & ~|rq_ren_skid_valid_next;

  // report next state
  wire [RQ_SLOTS-1:0] rq_ren_rpt_valid_next = (rq_stq_take & ~rq_flush) ?
      rq_ren_rn2_alive : {RQ_SLOTS{1'b0}};
  wire [2:0] rq_ren_rpt_count = {2'd0, rq_ren_rpt_valid_next[0]} +
      {2'd0, rq_ren_rpt_valid_next[1]} + {2'd0, rq_ren_rpt_valid_next[2]} +
      {2'd0, rq_ren_rpt_valid_next[3]};

  // skid register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ren_skid_valid_q <= {RQ_SLOTS{1'b0}};
      rq_ren_skid_class_q <= {RQ_SLOTS * RQ_CLASS_W{1'b0}};
      rq_ren_skid_rs1_q   <= {RQ_SLOTS * RQ_AREG_W{1'b0}};
      rq_ren_skid_rs2_q   <= {RQ_SLOTS * RQ_AREG_W{1'b0}};
      rq_ren_skid_rd_q    <= {RQ_SLOTS * RQ_AREG_W{1'b0}};
      rq_ren_skid_mask_q  <= {RQ_SLOTS * RQ_NUM_CKPT{1'b0}};
      rq_ren_skid_ckpt_q  <= {RQ_SLOTS * RQ_CKPT_W{1'b0}};
    end else begin
      rq_ren_skid_valid_q <= rq_ren_skid_valid_next;
      if (rq_ren_skid_full) begin
        rq_ren_skid_mask_q <= rq_ren_rn1_mask;
      end else if (rq_ren_transfer) begin
        rq_ren_skid_class_q <= rq_disp_class;
        rq_ren_skid_rs1_q   <= rq_disp_rs1;
        rq_ren_skid_rs2_q   <= rq_disp_rs2;
        rq_ren_skid_rd_q    <= rq_disp_rd;
        rq_ren_skid_mask_q  <= rq_ren_rn1_mask;
        rq_ren_skid_ckpt_q  <= rq_disp_ckpt;
      end
    end
  end

  always @(posedge clk) begin
    if (!rq_ren_skid_full && rq_ren_transfer) begin
      rq_ren_skid_payload_q <= rq_disp_payload;
    end
  end

  // restore image, one-hot by the kill
  reg [MAP_W-1:0] rq_ren_restore_map;

  always @(*) begin
    rq_ren_restore_map = {MAP_W{1'b0}};
    for (k = 0; k < RQ_NUM_CKPT; k = k + 1) begin
      if (rq_ren_kill_vec[k]) rq_ren_restore_map = rq_ren_restore_map | rq_ren_ckpt_map_q[k];
    end
  end

  // speculative map
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ren_map_q <= rq_ren_reset_map;
    end else if (rq_flush) begin
      rq_ren_map_q <= rq_ren_cmap_next;
    end else if (rq_ren_restore) begin
      rq_ren_map_q <= rq_ren_restore_map;
    end else if (rq_ren_advance) begin
      rq_ren_map_q <= rq_ren_map_renamed;
    end
  end

  // committed map
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ren_cmap_q <= rq_ren_reset_map;
    end else begin
      rq_ren_cmap_q <= rq_ren_cmap_next;
    end
  end

  // checkpoint images
  always @(posedge clk) begin
    for (k = 0; k < RQ_NUM_CKPT; k = k + 1) begin
      for (i = 0; i < RQ_SLOTS; i = i + 1) begin
        if (rq_ren_image_wr[i] && rq_ren_rn2_ckpt_q[i*RQ_CKPT_W+:RQ_CKPT_W] == k[RQ_CKPT_W-1:0]) begin
          rq_ren_ckpt_map_q[k] <= rq_ren_ckpt_image[i*MAP_W+:MAP_W];
        end
      end
    end
  end

  // checkpoint masks and live bits
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ren_ckpt_live_q <= {RQ_NUM_CKPT{1'b0}};
      for (k = 0; k < RQ_NUM_CKPT; k = k + 1) begin
        rq_ren_ckpt_mask_q[k] <= {RQ_NUM_CKPT{1'b0}};
      end
    end else begin
      for (k = 0; k < RQ_NUM_CKPT; k = k + 1) begin
        rq_ren_ckpt_live_q[k] <= rq_ren_ckpt_live_q[k] & ~rq_ren_release_vec[k];
        rq_ren_ckpt_mask_q[k] <= rq_ren_ckpt_mask_q[k] & ~rq_ren_clear_vec;
        for (i = 0; i < RQ_SLOTS; i = i + 1) begin
          if (rq_ren_image_wr[i] && rq_ren_rn2_ckpt_q[i*RQ_CKPT_W+:RQ_CKPT_W] == k[RQ_CKPT_W-1:0]) begin
            rq_ren_ckpt_mask_q[k] <= rq_ren_rn2_mask_clr[i*RQ_NUM_CKPT+:RQ_NUM_CKPT];
          end
          if (rq_ren_ckpt_wr[i] && rq_ren_rn2_ckpt_q[i*RQ_CKPT_W+:RQ_CKPT_W] == k[RQ_CKPT_W-1:0]) begin
            rq_ren_ckpt_live_q[k] <= 1'b1;
          end
        end
      end
    end
  end

  // RN2 register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ren_rn2_valid_q   <= {RQ_SLOTS{1'b0}};
      rq_ren_rn2_class_q   <= {RQ_SLOTS * RQ_CLASS_W{1'b0}};
      rq_ren_rn2_src_tag_q <= {2 * RQ_SLOTS * RQ_TAG_W{1'b0}};
      rq_ren_rn2_dst_tag_q <= {RQ_SLOTS * RQ_TAG_W{1'b0}};
      rq_ren_rn2_old_tag_q <= {RQ_SLOTS * RQ_TAG_W{1'b0}};
      rq_ren_rn2_rd_q      <= {RQ_SLOTS * RQ_AREG_W{1'b0}};
      rq_ren_rn2_mask_q    <= {RQ_SLOTS * RQ_NUM_CKPT{1'b0}};
      rq_ren_rn2_ckpt_q    <= {RQ_SLOTS * RQ_CKPT_W{1'b0}};
    end else if (rq_flush) begin
      rq_ren_rn2_valid_q <= {RQ_SLOTS{1'b0}};
    end else if (rq_ren_advance) begin
      rq_ren_rn2_valid_q   <= rq_ren_rn1_alive;
      rq_ren_rn2_class_q   <= rq_ren_rn1_class;
      rq_ren_rn2_src_tag_q <= rq_ren_rn1_src_tag;
      rq_ren_rn2_dst_tag_q <= rq_ren_rn1_new_tag;
      rq_ren_rn2_old_tag_q <= rq_ren_rn1_old_tag;
      rq_ren_rn2_rd_q      <= rq_ren_rn1_rd;
      rq_ren_rn2_mask_q    <= rq_ren_rn1_mask;
      rq_ren_rn2_ckpt_q    <= rq_ren_rn1_ckpt;
    end else if (rq_stq_take) begin
      rq_ren_rn2_valid_q <= {RQ_SLOTS{1'b0}};
    end else begin
      rq_ren_rn2_valid_q <= rq_ren_rn2_alive;
      rq_ren_rn2_mask_q  <= rq_ren_rn2_mask_clr;
    end
  end

  always @(posedge clk) begin
    if (rq_ren_advance) begin
      rq_ren_rn2_payload_q <= rq_ren_rn1_payload;
    end
  end

  // report, ready and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_ren_rpt_valid_q   <= {RQ_SLOTS{1'b0}};
      rq_ren_rpt_new_tag_q <= {RQ_SLOTS * RQ_TAG_W{1'b0}};
      rq_ren_rpt_old_tag_q <= {RQ_SLOTS * RQ_TAG_W{1'b0}};
      rq_ren_ready_q       <= 1'b0;
      rq_ren_rebuild_q     <= 1'b1;
      rq_evt_renamed       <= 3'd0;
      rq_evt_stall_tags    <= 1'b0;
      rq_evt_stall_recover <= 1'b0;
      rq_evt_mispredict    <= 1'b0;
      rq_evt_flush         <= 1'b0;
    end else begin
      rq_ren_rpt_valid_q <= rq_ren_rpt_valid_next;
      if (rq_stq_take) begin
        rq_ren_rpt_new_tag_q <= rq_ren_rn2_dst_tag_q;
        rq_ren_rpt_old_tag_q <= rq_ren_rn2_old_tag_q;
      end
      rq_ren_ready_q       <= rq_ren_ready_next;
      rq_ren_rebuild_q     <= rq_ren_rebuild_next;
      rq_evt_renamed       <= rq_ren_rpt_count;
      rq_evt_stall_tags    <= rq_ren_tag_stall;
      rq_evt_stall_recover <= rq_ren_rebuild_q & ~rq_ren_ready_q;
      rq_evt_mispredict    <= rq_ren_restore;
      rq_evt_flush         <= rq_flush;
    end
  end

  // outputs
  assign rq_disp_ready      = rq_ren_ready_q;
  assign rq_rpt_valid       = rq_ren_rpt_valid_q;
  assign rq_rpt_new_tag     = rq_ren_rpt_new_tag_q;
  assign rq_rpt_old_tag     = rq_ren_rpt_old_tag_q;
  assign rq_ren_rn2_valid   = rq_ren_rn2_valid_q;
  assign rq_ren_rn2_class   = rq_ren_rn2_class_q;
  assign rq_ren_rn2_src_tag = rq_ren_rn2_src_tag_q;
  assign rq_ren_rn2_dst_tag = rq_ren_rn2_dst_tag_q;
  assign rq_ren_rn2_mask    = rq_ren_rn2_mask_q;
  assign rq_ren_rn2_ckpt    = rq_ren_rn2_ckpt_q;
  assign rq_ren_rn2_payload = rq_ren_rn2_payload_q;

endmodule
