// Free list: free vector, two-stage pick, tag buffer and allocation vectors
//
// Stage 1 takes the four lowest free tags with a saturating prefix count and
// removes them from the free vector. Stage 2 encodes them and appends them to
// a shifting tag buffer whose first four entries are the head tags for RN1.
// Each checkpoint keeps the set of tags allocated under it, which goes back to
// the free vector when that checkpoint mispredicts.
module rq_fl #(
    parameter NUM_PREGS = 128,
    parameter TAG_W = 7,
    parameter NUM_CKPT = 16,
    parameter RESET_FREE_LAST = 96
) (
    clk,
    rst_n,
    rq_flush,
    rq_cmt_valid,
    rq_cmt_rd,
    rq_cmt_new_tag,
    rq_cmt_old_tag,
    rq_ren_alloc_valid,
    rq_ren_alloc_tag,
    rq_ren_alloc_mask,
    rq_ren_kill_vec,
    rq_ren_clear_vec,
    rq_ren_release_vec,
    rq_fl_head_tag,
    rq_fl_count,
    rq_fl_primed
);

  `include "rq_defs.vh"

  localparam LEVELS = $clog2(NUM_PREGS);
  localparam DEPTH = RQ_TAGBUF_DEPTH;
  localparam [4:0] PICK_LIMIT = DEPTH - RQ_SLOTS;
  localparam [4:0] PRIMED_MIN = RQ_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire rq_flush;

  // commit
  input wire [RQ_SLOTS-1:0] rq_cmt_valid;
  input wire [RQ_SLOTS*RQ_AREG_W-1:0] rq_cmt_rd;
  input wire [RQ_SLOTS*TAG_W-1:0] rq_cmt_new_tag;
  input wire [RQ_SLOTS*TAG_W-1:0] rq_cmt_old_tag;

  // allocation
  input wire [RQ_SLOTS-1:0] rq_ren_alloc_valid;
  input wire [RQ_SLOTS*TAG_W-1:0] rq_ren_alloc_tag;
  input wire [RQ_SLOTS*NUM_CKPT-1:0] rq_ren_alloc_mask;

  // checkpoint control
  input wire [NUM_CKPT-1:0] rq_ren_kill_vec;
  input wire [NUM_CKPT-1:0] rq_ren_clear_vec;
  input wire [NUM_CKPT-1:0] rq_ren_release_vec;

  // tag buffer head
  output wire [RQ_SLOTS*TAG_W-1:0] rq_fl_head_tag;
  output wire [4:0] rq_fl_count;
  output wire rq_fl_primed;

  integer i;
  integer b;
  integer k;
  integer level;

  // state
  reg [NUM_PREGS-1:0] rq_fl_free_q;
  reg [NUM_PREGS-1:0] rq_fl_cmapped_q;
  reg [RQ_SLOTS*NUM_PREGS-1:0] rq_fl_pick_q;
  reg [2:0] rq_fl_pick_count_q;
  reg [DEPTH*TAG_W-1:0] rq_fl_buf_q;
  reg [4:0] rq_fl_count_q;
  reg [NUM_CKPT*NUM_PREGS-1:0] rq_fl_avec_q;

  // saturating add of two counts in thermometer code
  function [RQ_SLOTS-1:0] sat_add;
    input [RQ_SLOTS-1:0] left;
    input [RQ_SLOTS-1:0] right;
    integer m;
    integer n;
    begin
      sat_add = left | right;
      for (m = 0; m < RQ_SLOTS; m = m + 1) begin
        for (n = 0; n < RQ_SLOTS; n = n + 1) begin
          if (m + n + 1 < RQ_SLOTS) begin
            sat_add[m+n+1] = sat_add[m+n+1] | (left[m] & right[n]);
          end
        end
      end
    end
  endfunction

  // pick enable
  wire [4:0] rq_fl_inflight = rq_fl_count_q + {2'd0, rq_fl_pick_count_q};
  wire rq_fl_pick_en = (rq_fl_inflight <= PICK_LIMIT) & ~rq_flush;

  // stage 1: inclusive prefix count, Kogge-Stone tree
  reg [NUM_PREGS*RQ_SLOTS-1:0] rq_fl_prefix;
  reg [RQ_SLOTS-1:0] rq_fl_before;
  reg [RQ_SLOTS*NUM_PREGS-1:0] rq_fl_pick_next;
  reg [NUM_PREGS-1:0] rq_fl_picked;
  reg [2:0] rq_fl_pick_count_next;

  always @(*) begin
    for (b = 0; b < NUM_PREGS; b = b + 1) begin
      rq_fl_prefix[b*RQ_SLOTS+:RQ_SLOTS] = {{(RQ_SLOTS - 1) {1'b0}}, rq_fl_free_q[b]};
    end

    // Each level walks down the vector, so a node reads its partner before the
    // partner is updated. Every node drives at most two nodes of the next
    // level, which keeps the wide tree free of high-fanout nets.
    for (level = 0; level < LEVELS; level = level + 1) begin
      for (b = NUM_PREGS - 1; b >= (1 << level); b = b - 1) begin
        rq_fl_prefix[b*RQ_SLOTS+:RQ_SLOTS] = sat_add(
            rq_fl_prefix[b*RQ_SLOTS+:RQ_SLOTS], rq_fl_prefix[(b-(1<<level))*RQ_SLOTS+:RQ_SLOTS]);
      end
    end

    // rank of each free tag
    rq_fl_pick_next = {RQ_SLOTS * NUM_PREGS{1'b0}};
    for (b = 0; b < NUM_PREGS; b = b + 1) begin
      if (b == 0) begin
        rq_fl_before = {RQ_SLOTS{1'b0}};
      end else begin
        rq_fl_before = rq_fl_prefix[(b-1)*RQ_SLOTS+:RQ_SLOTS];
      end
      for (i = 0; i < RQ_SLOTS; i = i + 1) begin
        if (i == 0) begin
          rq_fl_pick_next[b] = rq_fl_pick_en & rq_fl_free_q[b] & ~rq_fl_before[0];
        end else begin
          rq_fl_pick_next[i*NUM_PREGS+b] = rq_fl_pick_en & rq_fl_free_q[b] &
              rq_fl_before[i-1] & ~rq_fl_before[i];
        end
      end
    end

    rq_fl_picked = {NUM_PREGS{1'b0}};
    rq_fl_pick_count_next = 3'd0;
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      rq_fl_picked = rq_fl_picked | rq_fl_pick_next[i*NUM_PREGS+:NUM_PREGS];
      rq_fl_pick_count_next = rq_fl_pick_count_next +
          {2'd0, rq_fl_pick_en & rq_fl_prefix[(NUM_PREGS-1)*RQ_SLOTS+i]};
    end
  end

  // stage 2: encode picked tags
  reg [RQ_SLOTS*TAG_W-1:0] rq_fl_push_tag;

  always @(*) begin
    rq_fl_push_tag = {RQ_SLOTS * TAG_W{1'b0}};
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      for (b = 0; b < NUM_PREGS; b = b + 1) begin
        rq_fl_push_tag[i*TAG_W+:TAG_W] = rq_fl_push_tag[i*TAG_W+:TAG_W] |
            (b[TAG_W-1:0] & {TAG_W{rq_fl_pick_q[i*NUM_PREGS+b]}});
      end
    end
  end

  // tag buffer pop and push
  // Each position's choice for every pop count comes from registers, and the
  // pop count, which arrives late from RN1, only selects among the five.
  reg [2:0] rq_fl_pop;
  reg [RQ_SLOTS:0] rq_fl_pop_hot;
  reg [4:0] rq_fl_remain;

  always @(*) begin
    rq_fl_pop = 3'd0;
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      rq_fl_pop = rq_fl_pop + {2'd0, rq_ren_alloc_valid[i]};
    end
    rq_fl_remain = rq_fl_count_q - {2'd0, rq_fl_pop};
    for (i = 0; i <= RQ_SLOTS; i = i + 1) begin
      rq_fl_pop_hot[i] = rq_fl_pop == i[2:0];
    end
  end

  wire [DEPTH*TAG_W-1:0] rq_fl_buf_next;
  wire [5:0] rq_fl_fill = {1'b0, rq_fl_count_q};

  genvar gi;
  genvar gp;
  generate
    for (gi = 0; gi < DEPTH; gi = gi + 1) begin : g_buf
      wire [(RQ_SLOTS+1)*TAG_W-1:0] choice;
      reg [TAG_W-1:0] next_tag;
      integer m;

      for (gp = 0; gp <= RQ_SLOTS; gp = gp + 1) begin : g_pop
        localparam [5:0] SRC = gi + gp;
        reg [TAG_W-1:0] pushed;
        integer n;

        always @(*) begin
          pushed = {TAG_W{1'b0}};
          for (n = 0; n < RQ_SLOTS; n = n + 1) begin
            if (SRC == rq_fl_fill + n[5:0]) begin
              pushed = rq_fl_push_tag[n*TAG_W+:TAG_W];
            end
          end
        end

        if (SRC < DEPTH) begin : g_keep
          assign choice[gp*TAG_W+:TAG_W] = (SRC < rq_fl_fill) ?
              rq_fl_buf_q[SRC*TAG_W+:TAG_W] : pushed;
        end else begin : g_push
          assign choice[gp*TAG_W+:TAG_W] = pushed;
        end
      end

      always @(*) begin
        next_tag = {TAG_W{1'b0}};
        for (m = 0; m <= RQ_SLOTS; m = m + 1) begin
          next_tag = next_tag | (choice[m*TAG_W+:TAG_W] & {TAG_W{rq_fl_pop_hot[m]}});
        end
      end

      assign rq_fl_buf_next[gi*TAG_W+:TAG_W] = next_tag;
    end
  endgenerate

  // commit frees and committed-mapped tags
  reg [NUM_PREGS-1:0] rq_fl_cmt_free;
  reg [NUM_PREGS-1:0] rq_fl_cmapped_next;

  always @(*) begin
    rq_fl_cmt_free = {NUM_PREGS{1'b0}};
    rq_fl_cmapped_next = rq_fl_cmapped_q;
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      if (rq_cmt_valid[i] && |rq_cmt_rd[i*RQ_AREG_W+:RQ_AREG_W]) begin
        rq_fl_cmapped_next[rq_cmt_old_tag[i*TAG_W+:TAG_W]] = 1'b0;
        rq_fl_cmapped_next[rq_cmt_new_tag[i*TAG_W+:TAG_W]] = 1'b1;
        if (|rq_cmt_old_tag[i*TAG_W+:TAG_W]) begin
          rq_fl_cmt_free[rq_cmt_old_tag[i*TAG_W+:TAG_W]] = 1'b1;
        end
      end
    end
  end

  // mispredict return and allocation vectors
  reg [NUM_PREGS-1:0] rq_fl_ret_vec;
  reg [NUM_CKPT*NUM_PREGS-1:0] rq_fl_avec_next;
  reg [NUM_PREGS-1:0] rq_fl_alloc_onehot;

  reg [RQ_SLOTS-1:0] rq_fl_alloc_killed;
  reg [NUM_PREGS-1:0] rq_fl_ret_alloc;
  reg [NUM_PREGS-1:0] rq_fl_ret_all;

  // RN1 allocates in the mispredict cycle too, so tags given to killed ops in
  // that cycle go straight back to the free vector. They are added to the
  // allocation vectors like any other and then removed with the returned
  // tags, which keeps the late kill off the wide add.
  always @(*) begin
    rq_fl_ret_vec = {NUM_PREGS{1'b0}};
    for (k = 0; k < NUM_CKPT; k = k + 1) begin
      if (rq_ren_kill_vec[k]) begin
        rq_fl_ret_vec = rq_fl_ret_vec | rq_fl_avec_q[k*NUM_PREGS+:NUM_PREGS];
      end
    end
    rq_fl_ret_alloc = {NUM_PREGS{1'b0}};
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      rq_fl_alloc_killed[i] = rq_ren_alloc_valid[i] &
          |(rq_ren_alloc_mask[i*NUM_CKPT+:NUM_CKPT] & rq_ren_kill_vec);
      rq_fl_alloc_onehot = {{(NUM_PREGS - 1) {1'b0}}, rq_fl_alloc_killed[i]} <<
          rq_ren_alloc_tag[i*TAG_W+:TAG_W];
      rq_fl_ret_alloc = rq_fl_ret_alloc | rq_fl_alloc_onehot;
    end
    rq_fl_ret_all   = rq_fl_ret_vec | rq_fl_ret_alloc;

    // new tags are in no vector yet, so adding before the removal is safe
    rq_fl_avec_next = rq_fl_avec_q;
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      rq_fl_alloc_onehot = {{(NUM_PREGS - 1) {1'b0}}, rq_ren_alloc_valid[i]} <<
          rq_ren_alloc_tag[i*TAG_W+:TAG_W];
      for (k = 0; k < NUM_CKPT; k = k + 1) begin
        if (rq_ren_alloc_mask[i*NUM_CKPT+k] && !rq_ren_clear_vec[k]) begin
          rq_fl_avec_next[k*NUM_PREGS+:NUM_PREGS] = rq_fl_avec_next[k*NUM_PREGS+:NUM_PREGS] |
              rq_fl_alloc_onehot;
        end
      end
    end
    for (k = 0; k < NUM_CKPT; k = k + 1) begin
      rq_fl_avec_next[k*NUM_PREGS+:NUM_PREGS] = rq_fl_avec_next[k*NUM_PREGS+:NUM_PREGS] &
          ~rq_fl_ret_all;
      if (rq_ren_release_vec[k] || rq_flush) begin
        rq_fl_avec_next[k*NUM_PREGS+:NUM_PREGS] = {NUM_PREGS{1'b0}};
      end
    end
  end

  // free vector next state
  wire [NUM_PREGS-1:0] rq_fl_not_zero = {{(NUM_PREGS - 1) {1'b1}}, 1'b0};
  wire [NUM_PREGS-1:0] rq_fl_free_next = rq_flush ? ~rq_fl_cmapped_next & rq_fl_not_zero :
      ((rq_fl_free_q & ~rq_fl_picked) | rq_fl_cmt_free | rq_fl_ret_all) &
      rq_fl_not_zero;

  // reset contents
  wire [NUM_PREGS-1:0] rq_fl_reset_free;

  genvar g;
  generate
    for (g = 0; g < NUM_PREGS; g = g + 1) begin : g_reset_free
      assign rq_fl_reset_free[g] = (g >= 1) && (g <= RESET_FREE_LAST);
    end
  endgenerate

  // registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_fl_free_q       <= rq_fl_reset_free;
      rq_fl_cmapped_q    <= ~rq_fl_reset_free;
      rq_fl_pick_q       <= {RQ_SLOTS * NUM_PREGS{1'b0}};
      rq_fl_pick_count_q <= 3'd0;
      rq_fl_buf_q        <= {DEPTH * TAG_W{1'b0}};
      rq_fl_count_q      <= 5'd0;
      rq_fl_avec_q       <= {NUM_CKPT * NUM_PREGS{1'b0}};
    end else begin
      rq_fl_free_q    <= rq_fl_free_next;
      rq_fl_cmapped_q <= rq_fl_cmapped_next;
      rq_fl_avec_q    <= rq_fl_avec_next;
      rq_fl_buf_q     <= rq_fl_buf_next;
      if (rq_flush) begin
        rq_fl_pick_q       <= {RQ_SLOTS * NUM_PREGS{1'b0}};
        rq_fl_pick_count_q <= 3'd0;
        rq_fl_count_q      <= 5'd0;
      end else begin
        rq_fl_pick_q       <= rq_fl_pick_next;
        rq_fl_pick_count_q <= rq_fl_pick_count_next;
        rq_fl_count_q      <= rq_fl_remain + {2'd0, rq_fl_pick_count_q};
      end
    end
  end

  // tags held anywhere in the free list
  reg [NUM_PREGS-1:0] rq_fl_pool_vec;

  always @(*) begin
    rq_fl_pool_vec = rq_fl_free_q;
    for (i = 0; i < RQ_SLOTS; i = i + 1) begin
      rq_fl_pool_vec = rq_fl_pool_vec | rq_fl_pick_q[i*NUM_PREGS+:NUM_PREGS];
    end
    for (i = 0; i < DEPTH; i = i + 1) begin
      if (i < rq_fl_count_q) begin
        rq_fl_pool_vec[rq_fl_buf_q[i*TAG_W+:TAG_W]] = 1'b1;
      end
    end
  end

  assign rq_fl_head_tag = rq_fl_buf_q[RQ_SLOTS*TAG_W-1:0];
  assign rq_fl_count = rq_fl_count_q;
  assign rq_fl_primed = rq_fl_inflight >= PRIMED_MIN;

endmodule
