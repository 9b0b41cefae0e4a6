// Allocation slot positions. Each slot of the bundle counts the loads, stores
// and fences in the slots before it and adds the counts to the registered
// load-queue and store-queue tails. That gives a load or store slot its own
// queue pointer, every slot its load and store boundaries, and a fence slot
// its rank among the bundle's fences. The counts go by kind alone, so they
// hold whether or not the bundle is taken, and the queues decide which slots
// take an entry.
module rq_lsu_slot (
    rq_lsu_alloc_kind,
    rq_lq_tail,
    rq_sq_tail,
    rq_slot_lq_ptr,
    rq_slot_sq_ptr,
    rq_slot_fence_rank,
    rq_lsu_alloc_lq_idx,
    rq_lsu_alloc_sq_idx
);

  `include "rq_lsu_defs.vh"

  parameter LQ_ENTRIES = 32;
  parameter SQ_ENTRIES = 32;
  parameter FENCES = 8;

  localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam FQ_PTR_W = $clog2(FENCES) + 1;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam COUNT_W = $clog2(SLOTS) + 1;

  input wire [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input wire [LQ_PTR_W-1:0] rq_lq_tail;
  input wire [SQ_PTR_W-1:0] rq_sq_tail;
  output reg [SLOTS*LQ_PTR_W-1:0] rq_slot_lq_ptr;
  output reg [SLOTS*SQ_PTR_W-1:0] rq_slot_sq_ptr;
  output reg [SLOTS*FQ_PTR_W-1:0] rq_slot_fence_rank;
  output wire [SLOTS*LQ_IDX_W-1:0] rq_lsu_alloc_lq_idx;
  output wire [SLOTS*SQ_IDX_W-1:0] rq_lsu_alloc_sq_idx;

  integer slot;
  integer count;

  // tails plus every possible count
  // The kinds arrive late in the cycle, so the adds are made from the
  // registered tails alone and the counts only select among them. That keeps
  // a carry chain off the path from the kinds to the queues' entry writes.
  reg [SLOTS*LQ_PTR_W-1:0] rq_slot_lq_plus;
  reg [SLOTS*SQ_PTR_W-1:0] rq_slot_sq_plus;

  always @(*) begin
    for (count = 0; count < SLOTS; count = count + 1) begin
      rq_slot_lq_plus[count*LQ_PTR_W+:LQ_PTR_W] = rq_lq_tail + count[LQ_PTR_W-1:0];
      rq_slot_sq_plus[count*SQ_PTR_W+:SQ_PTR_W] = rq_sq_tail + count[SQ_PTR_W-1:0];
    end
  end

  // older slots by kind
  // Valid slots are contiguous from slot 0, so every older slot of a valid
  // slot is valid and the kinds alone count it.
  reg [COUNT_W-1:0] rq_slot_older_loads;
  reg [COUNT_W-1:0] rq_slot_older_stores;
  reg [FQ_PTR_W-1:0] rq_slot_older_fences;
  reg [RQ_LSU_KIND_W-1:0] rq_slot_kind;

  always @(*) begin
    rq_slot_older_loads  = {COUNT_W{1'b0}};
    rq_slot_older_stores = {COUNT_W{1'b0}};
    rq_slot_older_fences = {FQ_PTR_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_slot_kind = rq_lsu_alloc_kind[slot*RQ_LSU_KIND_W+:RQ_LSU_KIND_W];
      rq_slot_lq_ptr[slot*LQ_PTR_W+:LQ_PTR_W] =
          rq_slot_lq_plus[rq_slot_older_loads*LQ_PTR_W+:LQ_PTR_W];
      rq_slot_sq_ptr[slot*SQ_PTR_W+:SQ_PTR_W] =
          rq_slot_sq_plus[rq_slot_older_stores*SQ_PTR_W+:SQ_PTR_W];
      rq_slot_fence_rank[slot*FQ_PTR_W+:FQ_PTR_W] = rq_slot_older_fences;
      rq_slot_older_loads = rq_slot_older_loads +
          {{(COUNT_W - 1) {1'b0}}, rq_slot_kind == RQ_LSU_KIND_LOAD};
      rq_slot_older_stores = rq_slot_older_stores +
          {{(COUNT_W - 1) {1'b0}}, rq_slot_kind == RQ_LSU_KIND_STORE};
      rq_slot_older_fences = rq_slot_older_fences +
          {{(FQ_PTR_W - 1) {1'b0}}, rq_slot_kind == RQ_LSU_KIND_FENCE};
    end
  end

  // queue indices returned to the core
  genvar out_slot;
  generate
    for (out_slot = 0; out_slot < SLOTS; out_slot = out_slot + 1) begin : g_idx
      assign rq_lsu_alloc_lq_idx[out_slot*LQ_IDX_W+:LQ_IDX_W] =
          rq_slot_lq_ptr[out_slot*LQ_PTR_W+:LQ_IDX_W];
      assign rq_lsu_alloc_sq_idx[out_slot*SQ_IDX_W+:SQ_IDX_W] =
          rq_slot_sq_ptr[out_slot*SQ_PTR_W+:SQ_IDX_W];
    end
  endgenerate

endmodule
