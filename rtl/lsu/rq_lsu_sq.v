// Store queue: a ring of store entries between the drain, commit and tail
// pointers. Allocation writes the ids, masks and load boundaries at the tail,
// the store pipe writes the address, byte mask and lane data at the end of A,
// and commit moves the commit pointer. The drain unit writes the entry at the
// drain pointer to the cache, and its acceptance frees it. A mispredict or
// flush drops uncommitted entries from the tail end, never committed ones.
module rq_lsu_sq (
    clk,
    rst_n,
    rq_lsu_br_valid,
    rq_lsu_br_mispredict,
    rq_lsu_br_tag,
    rq_lsu_flush,
    rq_lsu_alloc_valid,
    rq_lsu_alloc_kind,
    rq_lsu_alloc_rob_id,
    rq_lsu_alloc_mask,
    rq_slot_lq_ptr,
    rq_lsu_cmt_stores,
    rq_sq_tail,
    rq_sq_drain_ptr,
    rq_sq_alloc_ok,
    rq_st_a_idx,
    rq_sq_a_rob_id,
    rq_sq_a_lb,
    rq_sq_a_wrap,
    rq_st_a_wr_valid,
    rq_st_a_wr_addr,
    rq_st_a_wr_bytes,
    rq_st_a_wr_data,
    rq_drn_accept,
    rq_sq_head_valid,
    rq_sq_head_addr,
    rq_sq_head_bytes,
    rq_sq_head_data,
    rq_sq_addr_valid,
    rq_sq_addr,
    rq_sq_bytes,
    rq_sq_data
);

  `include "rq_lsu_defs.vh"

  parameter LQ_ENTRIES = 32;
  parameter SQ_ENTRIES = 32;
  parameter PADDR_W = 40;
  parameter ROB_ID_W = 7;

  localparam LQ_IDX_W = $clog2(LQ_ENTRIES);
  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam LQ_PTR_W = LQ_IDX_W + 1;
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam XLEN = RQ_LSU_XLEN;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam BYTES = RQ_LSU_DW_BYTES;
  localparam RANK_W = $clog2(SLOTS);

  localparam [MASK_W-1:0] MASK_ONE = 1;
  localparam integer FREE_AFTER_BUNDLE = SQ_ENTRIES - SLOTS;
  localparam [SQ_PTR_W-1:0] ALLOC_LIMIT = FREE_AFTER_BUNDLE[SQ_PTR_W-1:0];

  input wire clk;
  input wire rst_n;

  // branch and flush
  input wire rq_lsu_br_valid;
  input wire rq_lsu_br_mispredict;
  input wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input wire rq_lsu_flush;

  // allocation
  input wire [SLOTS-1:0] rq_lsu_alloc_valid;
  input wire [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input wire [SLOTS*ROB_ID_W-1:0] rq_lsu_alloc_rob_id;
  input wire [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  input wire [SLOTS*LQ_PTR_W-1:0] rq_slot_lq_ptr;

  // commit and pointers
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_stores;
  output wire [SQ_PTR_W-1:0] rq_sq_tail;
  output wire [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  output wire rq_sq_alloc_ok;

  // store pipe A: entry read and write
  input wire [SQ_IDX_W-1:0] rq_st_a_idx;
  output wire [ROB_ID_W-1:0] rq_sq_a_rob_id;
  output wire [LQ_PTR_W-1:0] rq_sq_a_lb;
  output wire rq_sq_a_wrap;
  input wire rq_st_a_wr_valid;
  input wire [DW_ADDR_W-1:0] rq_st_a_wr_addr;
  input wire [BYTES-1:0] rq_st_a_wr_bytes;
  input wire [XLEN-1:0] rq_st_a_wr_data;

  // drain head
  input wire rq_drn_accept;
  output wire rq_sq_head_valid;
  output wire [DW_ADDR_W-1:0] rq_sq_head_addr;
  output wire [BYTES-1:0] rq_sq_head_bytes;
  output wire [XLEN-1:0] rq_sq_head_data;

  // arrays for the forwarding search
  output wire [SQ_ENTRIES-1:0] rq_sq_addr_valid;
  output wire [SQ_ENTRIES*DW_ADDR_W-1:0] rq_sq_addr;
  output wire [SQ_ENTRIES*BYTES-1:0] rq_sq_bytes;
  output wire [SQ_ENTRIES*XLEN-1:0] rq_sq_data;

  integer slot;
  integer rank;
  integer entry;

  // entries from one pointer up to another in ring order
  function [SQ_ENTRIES-1:0] ring_range;
    input [SQ_PTR_W-1:0] first;
    input [SQ_PTR_W-1:0] last;
    reg [SQ_ENTRIES-1:0] from_first;
    reg [SQ_ENTRIES-1:0] to_last;
    integer position;
    begin
      for (position = 0; position < SQ_ENTRIES; position = position + 1) begin
        from_first[position] = position >= first[SQ_IDX_W-1:0];
        to_last[position] = position < last[SQ_IDX_W-1:0];
      end
      if (first[SQ_IDX_W] == last[SQ_IDX_W]) ring_range = from_first & to_last;
      else ring_range = from_first | to_last;
    end
  endfunction

  // number of set bits, as an adder tree
  function [SQ_PTR_W-1:0] count_ones;
    input [SQ_ENTRIES-1:0] bits;
    reg [SQ_ENTRIES*SQ_PTR_W-1:0] sums;
    integer step;
    integer position;
    begin
      for (position = 0; position < SQ_ENTRIES; position = position + 1) begin
        sums[position*SQ_PTR_W+:SQ_PTR_W] = {{(SQ_PTR_W - 1) {1'b0}}, bits[position]};
      end
      for (step = 1; step < SQ_ENTRIES; step = step * 2) begin
        for (position = 0; position + step < SQ_ENTRIES; position = position + 2 * step) begin
          sums[position*SQ_PTR_W+:SQ_PTR_W] = sums[position*SQ_PTR_W+:SQ_PTR_W] +
              sums[(position+step)*SQ_PTR_W+:SQ_PTR_W];
        end
      end
      count_ones = sums[SQ_PTR_W-1:0];
    end
  endfunction

  // pointers
  reg [SQ_PTR_W-1:0] rq_sq_drain_q;
  reg [SQ_PTR_W-1:0] rq_sq_commit_q;
  reg [SQ_PTR_W-1:0] rq_sq_tail_q;
  reg rq_sq_alloc_ok_q;

  // entries
  reg [SQ_ENTRIES-1:0] rq_sq_addr_valid_q;
  reg [SQ_ENTRIES*MASK_W-1:0] rq_sq_mask_q;
  reg [SQ_ENTRIES*ROB_ID_W-1:0] rq_sq_rob_id_q;
  reg [SQ_ENTRIES*LQ_PTR_W-1:0] rq_sq_lb_q;
  reg [SQ_ENTRIES*DW_ADDR_W-1:0] rq_sq_addr_q;
  reg [SQ_ENTRIES*BYTES-1:0] rq_sq_bytes_q;
  reg [SQ_ENTRIES*XLEN-1:0] rq_sq_data_q;

  // clear and kill vectors
  wire [MASK_W-1:0] rq_sq_tag_hot = MASK_ONE << rq_lsu_br_tag;
  wire [MASK_W-1:0] rq_sq_clear_vec = {MASK_W{rq_lsu_br_valid & ~rq_lsu_br_mispredict}} &
      rq_sq_tag_hot;
  wire [MASK_W-1:0] rq_sq_kill_vec = {MASK_W{rq_lsu_br_valid & rq_lsu_br_mispredict}} &
      rq_sq_tag_hot;

  // allocation slots
  // A store slot takes its entry at its pointer from the slot positions,
  // unless a flush or a mispredict of one of its branches drops it.
  reg [SLOTS-1:0] rq_sq_slot_store;
  reg [SLOTS-1:0] rq_sq_slot_take;
  reg [SQ_PTR_W-1:0] rq_sq_alloc_count;

  always @(*) begin
    rq_sq_alloc_count = {SQ_PTR_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_sq_slot_store[slot] = rq_lsu_alloc_valid[slot] &
          (rq_lsu_alloc_kind[slot*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_STORE);
      rq_sq_slot_take[slot] = rq_sq_slot_store[slot] & ~rq_lsu_flush &
          ~(|(rq_lsu_alloc_mask[slot*MASK_W+:MASK_W] & rq_sq_kill_vec));
      rq_sq_alloc_count = rq_sq_alloc_count + {{(SQ_PTR_W - 1) {1'b0}}, rq_sq_slot_take[slot]};
    end
  end

  // bundle stores by rank
  // A store's rank is the number of stores in the older slots of the bundle,
  // from the kinds alone as in the slot positions. The store of rank r takes
  // the entry r places past the registered tail, so the late kinds pick the
  // fields once for each rank, and each entry then picks a rank by its own
  // distance from the tail, which is known early. That keeps the per-entry
  // pointer compares off the path from the kinds to the entry writes.
  reg [SLOTS*RANK_W-1:0] rq_sq_slot_rank;
  reg [RANK_W-1:0] rq_sq_older_stores;

  always @(*) begin
    rq_sq_older_stores = {RANK_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      rq_sq_slot_rank[slot*RANK_W+:RANK_W] = rq_sq_older_stores;
      rq_sq_older_stores = rq_sq_older_stores + {{(RANK_W - 1) {1'b0}},
          rq_lsu_alloc_kind[slot*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_STORE};
    end
  end

  reg [SLOTS-1:0] rq_sq_rank_valid;
  reg [SLOTS*MASK_W-1:0] rq_sq_rank_mask;
  reg [SLOTS*ROB_ID_W-1:0] rq_sq_rank_rob_id;
  reg [SLOTS*LQ_PTR_W-1:0] rq_sq_rank_lb;

  always @(*) begin
    for (rank = 0; rank < SLOTS; rank = rank + 1) begin
      rq_sq_rank_valid[rank] = 1'b0;
      rq_sq_rank_mask[rank*MASK_W+:MASK_W] = {MASK_W{1'b0}};
      rq_sq_rank_rob_id[rank*ROB_ID_W+:ROB_ID_W] = {ROB_ID_W{1'b0}};
      rq_sq_rank_lb[rank*LQ_PTR_W+:LQ_PTR_W] = {LQ_PTR_W{1'b0}};
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        if (rq_sq_slot_store[slot] &&
            rq_sq_slot_rank[slot*RANK_W+:RANK_W] == rank[RANK_W-1:0]) begin
          rq_sq_rank_valid[rank] = 1'b1;
          rq_sq_rank_mask[rank*MASK_W+:MASK_W] = rq_lsu_alloc_mask[slot*MASK_W+:MASK_W];
          rq_sq_rank_rob_id[rank*ROB_ID_W+:ROB_ID_W] = rq_lsu_alloc_rob_id[slot*ROB_ID_W+:ROB_ID_W];
          rq_sq_rank_lb[rank*LQ_PTR_W+:LQ_PTR_W] = rq_slot_lq_ptr[slot*LQ_PTR_W+:LQ_PTR_W];
        end
      end
    end
  end

  // allocation writes
  // Every store slot writes its entry, even one that a mispredict or flush
  // drops in the same cycle, which keeps the branch inputs off the write
  // enables. Such an entry stays free, because a bundle is taken only with
  // four entries free and the tail does not move over it.
  reg [SQ_IDX_W-1:0] rq_sq_entry_dist;
  reg [SQ_ENTRIES-1:0] rq_sq_alloc_hit;
  reg [SQ_ENTRIES*MASK_W-1:0] rq_sq_alloc_mask;
  reg [SQ_ENTRIES*ROB_ID_W-1:0] rq_sq_alloc_rob_id;
  reg [SQ_ENTRIES*LQ_PTR_W-1:0] rq_sq_alloc_lb;

  always @(*) begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      rq_sq_entry_dist = entry[SQ_IDX_W-1:0] - rq_sq_tail_q[SQ_IDX_W-1:0];
      rq_sq_alloc_hit[entry] = 1'b0;
      rq_sq_alloc_mask[entry*MASK_W+:MASK_W] = {MASK_W{1'b0}};
      rq_sq_alloc_rob_id[entry*ROB_ID_W+:ROB_ID_W] = {ROB_ID_W{1'b0}};
      rq_sq_alloc_lb[entry*LQ_PTR_W+:LQ_PTR_W] = {LQ_PTR_W{1'b0}};
      for (rank = 0; rank < SLOTS; rank = rank + 1) begin
        if (rq_sq_entry_dist == rank[SQ_IDX_W-1:0]) begin
          rq_sq_alloc_hit[entry] = rq_sq_rank_valid[rank];
          rq_sq_alloc_mask[entry*MASK_W+:MASK_W] = rq_sq_rank_mask[rank*MASK_W+:MASK_W];
          rq_sq_alloc_rob_id[entry*ROB_ID_W+:ROB_ID_W] = rq_sq_rank_rob_id[rank*ROB_ID_W+:ROB_ID_W];
          rq_sq_alloc_lb[entry*LQ_PTR_W+:LQ_PTR_W] = rq_sq_rank_lb[rank*LQ_PTR_W+:LQ_PTR_W];
        end
      end
    end
  end

  // commit and drain
  wire [SQ_PTR_W-1:0] rq_sq_commit_next = rq_sq_commit_q +
      {{(SQ_PTR_W - RQ_LSU_CMT_W) {1'b0}}, rq_lsu_cmt_stores};
  wire [SQ_PTR_W-1:0] rq_sq_drain_next = rq_sq_drain_q + {{(SQ_PTR_W - 1) {1'b0}}, rq_drn_accept};
  wire [SQ_IDX_W-1:0] rq_sq_drain_idx = rq_sq_drain_q[SQ_IDX_W-1:0];

  // mispredict kill and flush
  // A committed store has no unresolved branch in its mask, but only the
  // uncommitted range is searched so that a stale mask can never kill it.
  wire [SQ_ENTRIES-1:0] rq_sq_uncommitted = ring_range(rq_sq_commit_q, rq_sq_tail_q);
  wire [SQ_ENTRIES-1:0] rq_sq_kept_on_flush = ring_range(rq_sq_drain_q, rq_sq_commit_next);
  reg [SQ_ENTRIES-1:0] rq_sq_kill;

  always @(*) begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      rq_sq_kill[entry] = rq_sq_uncommitted[entry] &
          (|(rq_sq_mask_q[entry*MASK_W+:MASK_W] & rq_sq_kill_vec));
    end
  end

  wire [SQ_PTR_W-1:0] rq_sq_kill_count = count_ones(rq_sq_kill);
  wire [SQ_PTR_W-1:0] rq_sq_tail_next = rq_lsu_flush ? rq_sq_commit_next :
      rq_sq_tail_q + rq_sq_alloc_count - rq_sq_kill_count;
  wire [SQ_PTR_W-1:0] rq_sq_used_next = rq_sq_tail_next - rq_sq_drain_next;

  // entry next state
  // Allocation clears the address-valid bit, so an A write of a store that
  // was killed can never show through in the store that reuses its entry.
  reg [SQ_ENTRIES-1:0] rq_sq_addr_valid_next;
  reg [SQ_ENTRIES*MASK_W-1:0] rq_sq_mask_next;
  reg [SQ_ENTRIES-1:0] rq_sq_wr_hit;
  reg [SQ_ENTRIES-1:0] rq_sq_fill;
  reg [SQ_ENTRIES-1:0] rq_sq_dropped;

  always @(*) begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      rq_sq_fill[entry] = ~rq_sq_addr_valid_q[entry] & (rq_st_a_idx == entry[SQ_IDX_W-1:0]);
      rq_sq_wr_hit[entry] = rq_st_a_wr_valid & (rq_st_a_idx == entry[SQ_IDX_W-1:0]);
      rq_sq_dropped[entry] = rq_sq_kill[entry] | (rq_lsu_flush & ~rq_sq_kept_on_flush[entry]) |
          (rq_drn_accept & (rq_sq_drain_idx == entry[SQ_IDX_W-1:0]));
      rq_sq_addr_valid_next[entry] = ~rq_sq_alloc_hit[entry] & ~rq_sq_dropped[entry] &
          (rq_sq_addr_valid_q[entry] | rq_sq_wr_hit[entry]);
      if (rq_sq_alloc_hit[entry]) begin
        rq_sq_mask_next[entry*MASK_W+:MASK_W] = rq_sq_alloc_mask[entry*MASK_W+:MASK_W] &
            ~rq_sq_clear_vec;
      end else begin
        rq_sq_mask_next[entry*MASK_W+:MASK_W] = rq_sq_mask_q[entry*MASK_W+:MASK_W] &
            ~rq_sq_clear_vec;
      end
    end
  end

  // registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_sq_drain_q      <= {SQ_PTR_W{1'b0}};
      rq_sq_commit_q     <= {SQ_PTR_W{1'b0}};
      rq_sq_tail_q       <= {SQ_PTR_W{1'b0}};
      rq_sq_alloc_ok_q   <= 1'b0;
      rq_sq_addr_valid_q <= {SQ_ENTRIES{1'b0}};
      rq_sq_mask_q       <= {SQ_ENTRIES * MASK_W{1'b0}};
    end else begin
      rq_sq_drain_q      <= rq_sq_drain_next;
      rq_sq_commit_q     <= rq_sq_commit_next;
      rq_sq_tail_q       <= rq_sq_tail_next;
      rq_sq_alloc_ok_q   <= rq_sq_used_next <= ALLOC_LIMIT;
      rq_sq_addr_valid_q <= rq_sq_addr_valid_next;
      rq_sq_mask_q       <= rq_sq_mask_next;
    end
  end

  // An entry without a valid address takes the A write fields whenever the
  // store index names it, with or without a store, which keeps the late write
  // valid (it waits for the range check of the address add) off the enables
  // of about 3,500 flops. No one uses those fields before the entry's own
  // store writes them, and a load in W still reads an entry freed at the end
  // of M before any such write lands.
  always @(posedge clk) begin
    for (entry = 0; entry < SQ_ENTRIES; entry = entry + 1) begin
      if (rq_sq_alloc_hit[entry]) begin
        rq_sq_rob_id_q[entry*ROB_ID_W+:ROB_ID_W] <= rq_sq_alloc_rob_id[entry*ROB_ID_W+:ROB_ID_W];
        rq_sq_lb_q[entry*LQ_PTR_W+:LQ_PTR_W] <= rq_sq_alloc_lb[entry*LQ_PTR_W+:LQ_PTR_W];
      end
      if (rq_sq_fill[entry]) begin
        rq_sq_addr_q[entry*DW_ADDR_W+:DW_ADDR_W] <= rq_st_a_wr_addr;
        rq_sq_bytes_q[entry*BYTES+:BYTES] <= rq_st_a_wr_bytes;
        rq_sq_data_q[entry*XLEN+:XLEN] <= rq_st_a_wr_data;
      end
    end
  end

  // pointers and arrays out
  assign rq_sq_tail = rq_sq_tail_q;
  assign rq_sq_drain_ptr = rq_sq_drain_q;
  assign rq_sq_alloc_ok = rq_sq_alloc_ok_q;
  assign rq_sq_addr_valid = rq_sq_addr_valid_q;
  assign rq_sq_addr = rq_sq_addr_q;
  assign rq_sq_bytes = rq_sq_bytes_q;
  assign rq_sq_data = rq_sq_data_q;

  // store pipe A read
  // A live entry lies within one lap of the drain pointer, so its wrap bit is
  // the drain pointer's at or above the drain index and the inverse below it.
  assign rq_sq_a_rob_id = rq_sq_rob_id_q[rq_st_a_idx*ROB_ID_W+:ROB_ID_W];
  assign rq_sq_a_lb = rq_sq_lb_q[rq_st_a_idx*LQ_PTR_W+:LQ_PTR_W];
  assign rq_sq_a_wrap = rq_sq_drain_q[SQ_IDX_W] ^ (rq_st_a_idx < rq_sq_drain_idx);

  // drain head
  // Read from registers only, because the drain unit forms its acceptance
  // from these fields and the cache ready.
  assign rq_sq_head_valid = rq_sq_drain_q != rq_sq_commit_q;
  assign rq_sq_head_addr = rq_sq_addr_q[rq_sq_drain_idx*DW_ADDR_W+:DW_ADDR_W];
  assign rq_sq_head_bytes = rq_sq_bytes_q[rq_sq_drain_idx*BYTES+:BYTES];
  assign rq_sq_head_data = rq_sq_data_q[rq_sq_drain_idx*XLEN+:XLEN];

endmodule
