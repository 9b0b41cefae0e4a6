// One issue-queue entry: two sources with their CAM fields, the branch mask,
// the wake tag and the issued state. The fast buses are compared here inside
// the wakeup-select loop, while the late buses act through match bits that we
// registered a cycle early and that count only while their bus is still valid.
// An entry granted with a speculative source stays held until its vector
// empties, or is re-armed as unissued when a cancel meets one of its sources.
module rq_iq_entry #(
    parameter CAM_W = 7
) (
    clk,
    rst_n,
    rq_flush,
    rq_ren_kill_vec,
    rq_ren_clear_vec,
    rq_rpl_cancel_vec,
    rq_rpl_confirm_vec,
    rq_iq_fast_ok,
    rq_iq_fast_tag,
    rq_iq_late_valid,
    rq_sel_wk_vec,
    rq_iq_early_ok,
    rq_iq_early_tag,
    rq_iq_wr_en,
    rq_iq_wr_kill,
    rq_iq_wr_port,
    rq_iq_wr_wake_tag,
    rq_iq_wr_cam,
    rq_iq_wr_rdy,
    rq_iq_wr_vec,
    rq_iq_wr_ematch,
    rq_iq_wr_mask,
    rq_sel_take,
    rq_iq_valid_q,
    rq_iq_issued_q,
    rq_iq_port_q,
    rq_iq_mask_q,
    rq_iq_wake_tag_q,
    rq_iq_req,
    rq_iq_vec,
    rq_iq_block,
    rq_iq_rdy_q,
    rq_iq_pending,
    rq_iq_match
);

  `include "rq_defs.vh"

  localparam NUM_SRC = 2;
  localparam VEC_W = RQ_NUM_SHADOW;

  input wire clk;
  input wire rst_n;
  input wire rq_flush;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_kill_vec;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_clear_vec;
  input wire [VEC_W-1:0] rq_rpl_cancel_vec;
  input wire [VEC_W-1:0] rq_rpl_confirm_vec;

  // buses, already reduced to this region's width
  input wire [RQ_NUM_FAST_BUSES-1:0] rq_iq_fast_ok;
  input wire [RQ_NUM_FAST_BUSES*CAM_W-1:0] rq_iq_fast_tag;
  input wire [RQ_NUM_LATE_BUSES-1:0] rq_iq_late_valid;
  input wire [RQ_NUM_BUSES*VEC_W-1:0] rq_sel_wk_vec;
  input wire [RQ_NUM_LATE_BUSES-1:0] rq_iq_early_ok;
  input wire [RQ_NUM_LATE_BUSES*CAM_W-1:0] rq_iq_early_tag;

  // write from DS
  input wire rq_iq_wr_en;
  input wire rq_iq_wr_kill;
  input wire [RQ_PORT_W-1:0] rq_iq_wr_port;
  input wire [RQ_TAG_W-1:0] rq_iq_wr_wake_tag;
  input wire [NUM_SRC*CAM_W-1:0] rq_iq_wr_cam;
  input wire [NUM_SRC-1:0] rq_iq_wr_rdy;
  input wire [NUM_SRC*VEC_W-1:0] rq_iq_wr_vec;
  input wire [NUM_SRC*RQ_NUM_LATE_BUSES-1:0] rq_iq_wr_ematch;
  input wire [RQ_NUM_CKPT-1:0] rq_iq_wr_mask;

  input wire rq_sel_take;

  output reg rq_iq_valid_q;
  output reg rq_iq_issued_q;
  output reg [RQ_PORT_W-1:0] rq_iq_port_q;
  output reg [RQ_NUM_CKPT-1:0] rq_iq_mask_q;
  output reg [RQ_TAG_W-1:0] rq_iq_wake_tag_q;
  output wire [RQ_NUM_PORTS-1:0] rq_iq_req;
  output wire [VEC_W-1:0] rq_iq_vec;
  output wire rq_iq_block;

  // observed by the bound checker
  output wire [NUM_SRC-1:0] rq_iq_rdy_q;
  output wire [NUM_SRC-1:0] rq_iq_pending;
  output wire [NUM_SRC*RQ_NUM_BUSES-1:0] rq_iq_match;

  reg [NUM_SRC-1:0] rq_iq_src_rdy_q;
  reg [NUM_SRC*VEC_W-1:0] rq_iq_src_vec_q;
  reg [NUM_SRC*CAM_W-1:0] rq_iq_src_cam_q;
  reg [NUM_SRC*RQ_NUM_LATE_BUSES-1:0] rq_iq_src_lmatch_q;

  wire [NUM_SRC-1:0] rq_iq_src_ready;
  wire [NUM_SRC-1:0] rq_iq_src_lost;
  wire [NUM_SRC*VEC_W-1:0] rq_iq_src_vec_now;
  wire [NUM_SRC-1:0] rq_iq_src_rdy_d;
  wire [NUM_SRC*VEC_W-1:0] rq_iq_src_vec_d;
  wire [NUM_SRC*CAM_W-1:0] rq_iq_src_cam_d;
  wire [NUM_SRC*RQ_NUM_LATE_BUSES-1:0] rq_iq_src_lmatch_d;

  genvar s;
  genvar b;
  genvar p;

  // per-source wakeup
  generate
    for (s = 0; s < NUM_SRC; s = s + 1) begin : g_src
      wire [CAM_W-1:0] cam = rq_iq_src_cam_q[s*CAM_W+:CAM_W];
      wire [VEC_W-1:0] vec = rq_iq_src_vec_q[s*VEC_W+:VEC_W];
      wire rdy = rq_iq_src_rdy_q[s];
      wire pending = ~(rdy & ~|vec);
      wire [RQ_NUM_FAST_BUSES-1:0] fast_hit;
      wire [RQ_NUM_LATE_BUSES-1:0] late_hit;
      wire [RQ_NUM_LATE_BUSES-1:0] early_hit;
      reg [VEC_W-1:0] hit_vec;
      integer k;

      for (b = 0; b < RQ_NUM_FAST_BUSES; b = b + 1) begin : g_fast
        assign fast_hit[b] = rq_iq_fast_ok[b] & (cam == rq_iq_fast_tag[b*CAM_W+:CAM_W]);
      end

      for (b = 0; b < RQ_NUM_LATE_BUSES; b = b + 1) begin : g_late
        assign early_hit[b] = rq_iq_early_ok[b] & (cam == rq_iq_early_tag[b*CAM_W+:CAM_W]);
      end

      assign late_hit = rq_iq_src_lmatch_q[s*RQ_NUM_LATE_BUSES+:RQ_NUM_LATE_BUSES] & rq_iq_late_valid;

      always @(*) begin
        hit_vec = {VEC_W{1'b0}};
        for (k = 0; k < RQ_NUM_FAST_BUSES; k = k + 1) begin
          if (fast_hit[k]) hit_vec = hit_vec | rq_sel_wk_vec[k*VEC_W+:VEC_W];
        end
        for (k = 0; k < RQ_NUM_LATE_BUSES; k = k + 1) begin
          if (late_hit[k]) hit_vec = hit_vec | rq_sel_wk_vec[(RQ_NUM_FAST_BUSES+k)*VEC_W+:VEC_W];
        end
      end

      // loop path: stored ready or any match
      wire hit = |fast_hit | |late_hit;
      assign rq_iq_src_ready[s] = rdy | hit;

      // only a pending source takes the bus vector
      wire take_bus = pending & hit;
      wire [VEC_W-1:0] vec_now = take_bus ? hit_vec : vec;
      wire rdy_now = rdy | take_bus;
      wire lost = |(vec_now & rq_rpl_cancel_vec);
      wire rdy_next = rdy_now & ~lost;
      wire [VEC_W-1:0] vec_next = lost ? {VEC_W{1'b0}} : (vec_now & ~rq_rpl_confirm_vec);

      assign rq_iq_src_vec_now[s*VEC_W+:VEC_W] = vec_now;
      assign rq_iq_src_lost[s] = lost;

      // next state, write wins
      assign rq_iq_src_rdy_d[s] = rq_iq_wr_en ? rq_iq_wr_rdy[s] : rdy_next;
      assign rq_iq_src_vec_d[s*VEC_W+:VEC_W] =
          rq_iq_wr_en ? rq_iq_wr_vec[s*VEC_W+:VEC_W] : vec_next;

      // The CAM field is zeroed once a source is firm, so the field holds a
      // pending tag or 0, and 0 matches no bus in any region.
      assign rq_iq_src_cam_d[s*CAM_W+:CAM_W] =
          rq_iq_wr_en ? rq_iq_wr_cam[s*CAM_W+:CAM_W] :
          ((rdy_next & ~|vec_next) ? {CAM_W{1'b0}} : cam);

      assign rq_iq_src_lmatch_d[s*RQ_NUM_LATE_BUSES+:RQ_NUM_LATE_BUSES] =
          rq_iq_wr_en ? rq_iq_wr_ematch[s*RQ_NUM_LATE_BUSES+:RQ_NUM_LATE_BUSES] : early_hit;

      assign rq_iq_pending[s] = pending;
      assign rq_iq_match[s*RQ_NUM_BUSES+:RQ_NUM_BUSES] = {early_hit, fast_hit};
    end
  endgenerate

  assign rq_iq_rdy_q = rq_iq_src_rdy_q;

  // request
  wire rq_iq_all_ready = &rq_iq_src_ready;
  wire rq_iq_can_req = rq_iq_valid_q & ~rq_iq_issued_q & rq_iq_all_ready;

  generate
    for (p = 0; p < RQ_NUM_PORTS; p = p + 1) begin : g_req
      localparam [RQ_PORT_W-1:0] PORT = p;
      assign rq_iq_req[p] = rq_iq_can_req & (rq_iq_port_q == PORT);
    end
  endgenerate

  // issue-register load check
  wire rq_iq_killed = |(rq_iq_mask_q & rq_ren_kill_vec);

  assign rq_iq_vec   = rq_iq_src_vec_now[0+:VEC_W] | rq_iq_src_vec_now[VEC_W+:VEC_W];
  assign rq_iq_block = rq_iq_killed | (|(rq_iq_vec & rq_rpl_cancel_vec)) | rq_flush;

  // hold, free and re-arm
  // Take and kill arrive late, so they enter the valid update last.
  wire rq_iq_rearm = |rq_iq_src_lost;
  wire rq_iq_issued_now = (rq_iq_issued_q | rq_sel_take) & ~rq_iq_rearm;
  wire rq_iq_vec_empty = ~|(rq_iq_src_vec_now & ~{NUM_SRC{rq_rpl_confirm_vec}});
  wire rq_iq_can_free = rq_iq_vec_empty & ~rq_iq_rearm;
  wire rq_iq_done = (rq_iq_issued_q | rq_sel_take) & rq_iq_can_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_iq_valid_q  <= 1'b0;
      rq_iq_issued_q <= 1'b0;
    end else begin
      if (rq_flush) begin
        rq_iq_valid_q <= 1'b0;
      end else if (rq_iq_wr_en) begin
        rq_iq_valid_q <= ~rq_iq_wr_kill;
      end else if (rq_iq_killed | rq_iq_done) begin
        rq_iq_valid_q <= 1'b0;
      end
      rq_iq_issued_q <= rq_iq_wr_en ? 1'b0 : rq_iq_issued_now;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_iq_src_rdy_q <= {NUM_SRC{1'b1}};
      rq_iq_src_vec_q <= {NUM_SRC * VEC_W{1'b0}};
      rq_iq_src_cam_q <= {NUM_SRC * CAM_W{1'b0}};
      rq_iq_src_lmatch_q <= {NUM_SRC * RQ_NUM_LATE_BUSES{1'b0}};
    end else begin
      rq_iq_src_rdy_q <= rq_iq_src_rdy_d;
      rq_iq_src_vec_q <= rq_iq_src_vec_d;
      rq_iq_src_cam_q <= rq_iq_src_cam_d;
      rq_iq_src_lmatch_q <= rq_iq_src_lmatch_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_iq_port_q <= {RQ_PORT_W{1'b0}};
      rq_iq_mask_q <= {RQ_NUM_CKPT{1'b0}};
      rq_iq_wake_tag_q <= {RQ_TAG_W{1'b0}};
    end else if (rq_iq_wr_en) begin
      rq_iq_port_q <= rq_iq_wr_port;
      rq_iq_mask_q <= rq_iq_wr_mask;
      rq_iq_wake_tag_q <= rq_iq_wr_wake_tag;
    end else begin
      rq_iq_mask_q <= rq_iq_mask_q & ~rq_ren_clear_vec;
    end
  end

endmodule
