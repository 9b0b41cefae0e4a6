// Load-queue occupancy: valid entries run exactly from the head to the tail
module rq_lsu_lq_valid_chk #(
    parameter LQ_ENTRIES = 32
) (
    clk,
    rst_n,
    rq_lsu_br_valid,
    rq_lsu_br_mispredict,
    rq_lsu_br_tag,
    rq_lsu_flush,
    rq_lsu_alloc_valid,
    rq_lsu_alloc_kind,
    rq_lsu_alloc_mask,
    rq_lsu_cmt_loads,
    rq_lq_head,
    rq_lq_tail,
    rq_lq_alloc_ok,
    rq_lq_valid,
    rq_lq_started,
    rq_lq_mask,
    head_q,
    tail_q,
    mask_q,
    live,
    kill,
    slot_take,
    head_next,
    tail_next,
    ready_next
);

  `include "rq_lsu_defs.vh"

  localparam N = LQ_ENTRIES;
  localparam IDX_W = $clog2(N);
  localparam PTR_W = IDX_W + 1;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam MASK_W = RQ_LSU_NUM_CKPT;

  input wire clk;
  input wire rst_n;
  input wire rq_lsu_br_valid;
  input wire rq_lsu_br_mispredict;
  input wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input wire rq_lsu_flush;
  input wire [SLOTS-1:0] rq_lsu_alloc_valid;
  input wire [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input wire [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_loads;
  input wire [PTR_W-1:0] rq_lq_head;
  input wire [PTR_W-1:0] rq_lq_tail;
  input wire rq_lq_alloc_ok;
  input wire [N-1:0] rq_lq_valid;
  input wire rq_lq_started;
  input wire [N*MASK_W-1:0] rq_lq_mask;
  output reg [PTR_W-1:0] head_q;
  output reg [PTR_W-1:0] tail_q;
  output reg [N*MASK_W-1:0] mask_q;
  output reg [N-1:0] live;
  output reg [N-1:0] kill;
  output reg [SLOTS-1:0] slot_take;
  output reg [PTR_W-1:0] head_next;
  output reg [PTR_W-1:0] tail_next;
  output reg ready_next;

  integer e;
  integer i;

  reg ready_q;
  reg running_q;

  wire resolve = rq_lsu_br_valid && !rq_lsu_br_mispredict;
  wire mispredict = rq_lsu_br_valid && rq_lsu_br_mispredict;
  wire [MASK_W-1:0] tag_bit = {{(MASK_W - 1) {1'b0}}, 1'b1} << rq_lsu_br_tag;
  wire [MASK_W-1:0] clear = resolve ? tag_bit : {MASK_W{1'b0}};
  wire [PTR_W-1:0] count = tail_q - head_q;
  wire [PTR_W-1:0] committed = {{(PTR_W - RQ_LSU_CMT_W) {1'b0}}, rq_lsu_cmt_loads};

  // ring position of each entry, oldest first
  reg [IDX_W-1:0] offset;
  always @* begin
    for (e = 0; e < N; e = e + 1) begin
      offset = IDX_W'(e) - head_q[IDX_W-1:0];
      live[e] = {1'b0, offset} < count;
      if (rq_lsu_flush) kill[e] = live[e] && {1'b0, offset} >= committed;
      else kill[e] = live[e] && mispredict && (mask_q[e*MASK_W+:MASK_W] & tag_bit) != {MASK_W{1'b0}};
    end
  end

  // commits first, then kills, then the surviving load slots in slot order
  reg [PTR_W-1:0] killed;
  reg [PTR_W-1:0] slot_ptr;
  reg [N*MASK_W-1:0] mask_d;
  always @* begin
    killed = {PTR_W{1'b0}};
    for (e = 0; e < N; e = e + 1) killed = killed + {{(PTR_W - 1) {1'b0}}, kill[e]};
    for (e = 0; e < N; e = e + 1) mask_d[e*MASK_W+:MASK_W] = mask_q[e*MASK_W+:MASK_W] & ~clear;

    slot_ptr = tail_q;
    for (i = 0; i < SLOTS; i = i + 1) begin
      slot_take[i] = rq_lsu_alloc_valid[i] && rq_lsu_alloc_kind[i*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_LOAD &&
          !rq_lsu_flush && !(mispredict && (rq_lsu_alloc_mask[i*MASK_W+:MASK_W] & tag_bit) != {MASK_W{1'b0}});
      if (slot_take[i]) mask_d[slot_ptr[IDX_W-1:0]*MASK_W+:MASK_W] = rq_lsu_alloc_mask[i*MASK_W+:MASK_W] & ~clear;
      if (rq_lsu_alloc_valid[i] && rq_lsu_alloc_kind[i*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_LOAD)
        slot_ptr = slot_ptr + 1'b1;
    end

    head_next = head_q + committed;
    tail_next = tail_q - killed;
    for (i = 0; i < SLOTS; i = i + 1) tail_next = tail_next + {{(PTR_W - 1) {1'b0}}, slot_take[i]};
    ready_next = tail_next - head_next <= PTR_W'(N - SLOTS);
  end

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      head_q <= {PTR_W{1'b0}};
      tail_q <= {PTR_W{1'b0}};
      mask_q <= {N * MASK_W{1'b0}};
      ready_q <= 1'b0;
      running_q <= 1'b0;
    end else begin
      head_q <= head_next;
      tail_q <= tail_next;
      mask_q <= mask_d;
      ready_q <= ready_next;
      running_q <= 1'b1;
    end

  // Proof aids for induction: the queue's own masks of live entries match
  // ours, its start-up flag is set from cycle 1, and our ring holds at most
  // N entries. Allocation ready is low in cycle 0.
  // Masks also grow from the head to the tail, so a kill takes a suffix.
  reg masks_equal;
  reg masks_ordered;
  reg [IDX_W-1:0] next_entry;
  always @* begin
    masks_equal = 1'b1;
    masks_ordered = 1'b1;
    for (e = 0; e < N; e = e + 1) begin
      next_entry = IDX_W'(e) + 1'b1;
      if (live[e] && rq_lq_mask[e*MASK_W+:MASK_W] != mask_q[e*MASK_W+:MASK_W]) masks_equal = 1'b0;
      if (live[e] && live[next_entry] && IDX_W'(e) != tail_q[IDX_W-1:0] - 1'b1 &&
          (mask_q[e*MASK_W+:MASK_W] & ~mask_q[next_entry*MASK_W+:MASK_W]) != {MASK_W{1'b0}})
        masks_ordered = 1'b0;
    end
  end

  count_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      count <= N && ready_q == (running_q && count <= PTR_W'(N - SLOTS)));
  mask_match :
  assert property (@(posedge clk) disable iff (!rst_n) masks_equal);
  mask_order :
  assert property (@(posedge clk) disable iff (!rst_n) masks_ordered);
  started :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lq_started == running_q);

  head_match :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lq_head == head_q);
  tail_match :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lq_tail == tail_q);
  ring_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lq_valid == live);
  ready_match :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lq_alloc_ok == ready_q);

endmodule
