// Checkpoint live bits against allocation vectors, bound at the top
// A checkpoint that is not live holds no tags, except one whose branch still
// sits in RN2, because younger ops of its own bundle allocate in RN1.
module rq_ckpt_chk #(
    parameter NUM_PREGS = 128,
    parameter NUM_CKPT = 16,
    parameter CKPT_W = 4,
    parameter CLASS_W = 3,
    parameter SLOTS = 4,
    parameter [CLASS_W-1:0] BRANCH = 1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_CKPT-1:0] live,
    input logic [NUM_CKPT*NUM_PREGS-1:0] avec,
    input logic [SLOTS-1:0] rn2_valid,
    input logic [SLOTS*CLASS_W-1:0] rn2_class,
    input logic [SLOTS*CKPT_W-1:0] rn2_ckpt
);

  logic [NUM_CKPT-1:0] pending;
  logic [NUM_CKPT-1:0] held;

  always_comb begin
    pending = '0;
    for (int i = 0; i < SLOTS; i++) begin
      if (rn2_valid[i] && rn2_class[i*CLASS_W+:CLASS_W] == BRANCH) begin
        pending[rn2_ckpt[i*CKPT_W+:CKPT_W]] = 1'b1;
      end
    end
    for (int k = 0; k < NUM_CKPT; k++) held[k] = |avec[k*NUM_PREGS+:NUM_PREGS];
  end

  a_dead_ckpt_empty :
  assert property (@(posedge clk) disable iff (!rst_n) (held & ~live & ~pending) == '0);

endmodule

bind rq_top rq_ckpt_chk #(
    .NUM_PREGS(RQ_NUM_PREGS),
    .NUM_CKPT(RQ_NUM_CKPT),
    .CKPT_W(RQ_CKPT_W),
    .CLASS_W(RQ_CLASS_W),
    .SLOTS(RQ_SLOTS),
    .BRANCH(RQ_CLASS_BRANCH)
) u_rq_ckpt_chk (
    .clk(clk),
    .rst_n(rst_n),
    .live(u_ren.rq_ren_ckpt_live_q),
    .avec(u_fl.rq_fl_avec_q),
    .rn2_valid(rq_ren_rn2_valid),
    .rn2_class(rq_ren_rn2_class),
    .rn2_ckpt(rq_ren_rn2_ckpt)
);
