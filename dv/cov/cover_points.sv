// Test plan cover points, bound at rq_top
module rq_cover_points #(
    parameter SPLIT = 0
) (
    input wire clk,
    input wire rst_n,
    input wire [3:0] rq_disp_valid,
    input wire rq_disp_ready,
    input wire [19:0] rq_disp_rs1,
    input wire [19:0] rq_disp_rs2,
    input wire [19:0] rq_disp_rd,
    input wire [5:0] rq_iss_valid,
    input wire [17:0] rq_iss_class,
    input wire [41:0] rq_iss_rd_tag,
    input wire [41:0] rq_iss_rs1_tag,
    input wire [41:0] rq_iss_rs2_tag,
    input wire rq_ld_cancel_valid,
    input wire [6:0] rq_ld_cancel_tag,
    input wire rq_br_valid,
    input wire rq_br_mispredict,
    input wire rq_flush,
    input wire [2:0] rq_evt_stall_region,
    input wire rq_evt_stall_tags,
    input wire rq_evt_stall_recover,
    input wire [127:0] pool_vec,
    input wire [223:0] map_q
);

  // bundle sources as read in RN1
  wire transfer = rq_disp_ready && rq_disp_valid[0];
  reg [55:0] source_rn1;
  reg [7:0] source_live_rn1;
  integer slot;
  integer older;

  always @(*) begin
    for (slot = 0; slot < 4; slot = slot + 1) begin
      source_rn1[slot*14+:7] = map_q[rq_disp_rs1[slot*5+:5]*7+:7];
      source_rn1[slot*14+7+:7] = map_q[rq_disp_rs2[slot*5+:5]*7+:7];
      source_live_rn1[2*slot] = transfer && rq_disp_valid[slot] && rq_disp_rs1[slot*5+:5] != 0;
      source_live_rn1[2*slot+1] = transfer && rq_disp_valid[slot] && rq_disp_rs2[slot*5+:5] != 0;

      // an older slot of the same bundle supplies the tag instead
      for (older = 0; older < slot; older = older + 1) begin
        if (rq_disp_valid[older] && rq_disp_rd[older*5+:5] == rq_disp_rs1[slot*5+:5])
          source_live_rn1[2*slot] = 1'b0;
        if (rq_disp_valid[older] && rq_disp_rd[older*5+:5] == rq_disp_rs2[slot*5+:5])
          source_live_rn1[2*slot+1] = 1'b0;
      end
    end
  end

  // sources of the bundles now in RN2 and DS, when nothing stalled
  reg [55:0] source_rn2, source_ds;
  reg [7:0] source_live_rn2, source_live_ds;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_live_rn2 <= 8'd0;
      source_live_ds <= 8'd0;
    end else begin
      source_rn2 <= source_rn1;
      source_live_rn2 <= rq_flush ? 8'd0 : source_live_rn1;
      source_ds <= source_rn2;
      source_live_ds <= rq_flush ? 8'd0 : source_live_rn2;
    end
  end

  // alu results take effect in their issue cycle
  reg [5:0] alu_wake;
  reg consumer_woken;
  integer port;
  integer source;

  always @(*) begin
    consumer_woken = 1'b0;
    for (port = 0; port < 4; port = port + 1) begin
      alu_wake[port] = rq_iss_valid[port] && rq_iss_class[port*3+:3] <= 3'd1 &&
                       rq_iss_rd_tag[port*7+:7] != 7'd0;
      for (source = 0; source < 8; source = source + 1)
        if (alu_wake[port] &&
            ((source_live_rn2[source] && source_rn2[source*7+:7] == rq_iss_rd_tag[port*7+:7]) ||
             (source_live_ds[source] && source_ds[source*7+:7] == rq_iss_rd_tag[port*7+:7])))
          consumer_woken = 1'b1;
    end
  end

  // loads on their port two cycles back
  reg [6:0] load_tag_d1, load_tag_d2;
  reg load_valid_d1, load_valid_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_valid_d1 <= 1'b0;
      load_valid_d2 <= 1'b0;
    end else begin
      load_valid_d1 <= rq_iss_valid[4] && !rq_flush;
      load_tag_d1 <= rq_iss_rd_tag[4*7+:7];
      load_valid_d2 <= load_valid_d1 && !rq_flush;
      load_tag_d2 <= load_tag_d1;
    end
  end

  // dependents of a load are granted two cycles after it issues, so a
  // cancel in that cycle must hold them back
  wire cancel_in_grant = rq_ld_cancel_valid && load_valid_d2 && rq_ld_cancel_tag == load_tag_d2;
  reg cancel_in_grant_q;
  reg [6:0] cancel_tag_q;
  reg dependent_presented;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cancel_in_grant_q <= 1'b0;
    else cancel_in_grant_q <= cancel_in_grant && !rq_flush;
    cancel_tag_q <= rq_ld_cancel_tag;
  end

  always @(*) begin
    dependent_presented = 1'b0;
    for (port = 0; port < 6; port = port + 1)
      if (rq_iss_valid[port] &&
          (rq_iss_rs1_tag[port*7+:7] == cancel_tag_q || rq_iss_rs2_tag[port*7+:7] == cancel_tag_q))
        dependent_presented = 1'b1;
  end

  // bundle with one destination in every slot
  wire same_rd_bundle = transfer && rq_disp_valid == 4'hf && rq_disp_rd[4:0] != 5'd0 &&
                        rq_disp_rd[9:5] == rq_disp_rd[4:0] && rq_disp_rd[14:10] == rq_disp_rd[4:0] &&
                        rq_disp_rd[19:15] == rq_disp_rd[4:0];

  // no more than two bundles of free tags
  wire pool_low = $countones(pool_vec) <= 8;

  // wide sources only: the 7-bit region is full and no narrow region is asked for
  wire wide_burst = SPLIT != 0 && rq_evt_stall_region == 3'b100;
  reg wide_burst_q;

  always @(posedge clk) wide_burst_q <= wide_burst;

  // cover points
  default clocking cb @(posedge clk); endclocking

  cover_broadcast_with_dispatch: cover property (disable iff (!rst_n) consumer_woken);
  cover_mispredict_with_cancel: cover property (disable iff (!rst_n)
      rq_br_valid && rq_br_mispredict && rq_ld_cancel_valid);
  cover_bundle_same_rd: cover property (disable iff (!rst_n) same_rd_bundle);
  cover_flush_pool_low: cover property (disable iff (!rst_n) rq_flush && pool_low);
  cover_wide_burst: cover property (disable iff (!rst_n) wide_burst && wide_burst_q);
  cover_stall_r5: cover property (disable iff (!rst_n) rq_evt_stall_region[0]);
  cover_stall_r6: cover property (disable iff (!rst_n) rq_evt_stall_region[1]);
  cover_stall_r7: cover property (disable iff (!rst_n) rq_evt_stall_region[2]);
  cover_stall_tags: cover property (disable iff (!rst_n) rq_evt_stall_tags);
  cover_stall_recover: cover property (disable iff (!rst_n) rq_evt_stall_recover);
  cover_grant_blocked_by_cancel: cover property (disable iff (!rst_n)
      cancel_in_grant_q && !dependent_presented);
  cover_six_ports: cover property (disable iff (!rst_n) rq_iss_valid == 6'h3f);

endmodule

bind rq_top rq_cover_points #(
    .SPLIT(RQ_SPLIT)
) u_cover_points (
    .clk(clk),
    .rst_n(rst_n),
    .rq_disp_valid(rq_disp_valid),
    .rq_disp_ready(rq_disp_ready),
    .rq_disp_rs1(rq_disp_rs1),
    .rq_disp_rs2(rq_disp_rs2),
    .rq_disp_rd(rq_disp_rd),
    .rq_iss_valid(rq_iss_valid),
    .rq_iss_class(rq_iss_class),
    .rq_iss_rd_tag(rq_iss_rd_tag),
    .rq_iss_rs1_tag(rq_iss_rs1_tag),
    .rq_iss_rs2_tag(rq_iss_rs2_tag),
    .rq_ld_cancel_valid(rq_ld_cancel_valid),
    .rq_ld_cancel_tag(rq_ld_cancel_tag),
    .rq_br_valid(rq_br_valid),
    .rq_br_mispredict(rq_br_mispredict),
    .rq_flush(rq_flush),
    .rq_evt_stall_region(rq_evt_stall_region),
    .rq_evt_stall_tags(rq_evt_stall_tags),
    .rq_evt_stall_recover(rq_evt_stall_recover),
    .pool_vec(u_fl.rq_fl_pool_vec),
    .map_q(u_ren.rq_ren_map_q)
);
