// Store drain order: every committed store is written once, oldest first
module rq_lsu_drain_order_chk #(
    parameter SQ_ENTRIES = 32,
    parameter PADDR_W = 40
) (
    clk,
    rst_n,
    rq_lsu_br_valid,
    rq_lsu_br_mispredict,
    rq_lsu_br_tag,
    rq_lsu_flush,
    rq_lsu_alloc_valid,
    rq_lsu_alloc_ready,
    rq_lsu_alloc_kind,
    rq_lsu_alloc_mask,
    rq_lsu_alloc_sq_idx,
    rq_lsu_cmt_stores,
    rq_st_a_idx,
    rq_st_a_wr_valid,
    rq_st_a_wr_addr,
    rq_st_a_wr_bytes,
    rq_st_a_wr_data,
    rq_sq_tail,
    rq_sq_drain_ptr,
    rq_sq_alloc_ok,
    rq_sq_head_valid,
    rq_sq_addr_valid,
    rq_sq_addr,
    rq_sq_bytes,
    rq_sq_data,
    rq_sq_commit,
    rq_sq_mask,
    rq_drn_accept,
    rq_lsu_dc_st_valid,
    rq_lsu_dc_st_ready,
    rq_lsu_dc_st_addr,
    rq_lsu_dc_st_mask,
    rq_lsu_dc_st_data,
    tail_q,
    commit_q,
    head_q,
    written_q,
    mask_q
);

  `include "rq_lsu_defs.vh"

  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam XLEN = RQ_LSU_XLEN;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam BYTES = RQ_LSU_DW_BYTES;
  localparam [SQ_PTR_W-1:0] ENTRIES = SQ_ENTRIES;
  localparam [SQ_PTR_W-1:0] ROOM = SQ_ENTRIES - SLOTS;

  input wire clk;
  input wire rst_n;
  input wire rq_lsu_br_valid;
  input wire rq_lsu_br_mispredict;
  input wire [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input wire rq_lsu_flush;
  input wire [SLOTS-1:0] rq_lsu_alloc_valid;
  input wire rq_lsu_alloc_ready;
  input wire [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input wire [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  input wire [SLOTS*SQ_IDX_W-1:0] rq_lsu_alloc_sq_idx;
  input wire [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_stores;
  input wire [SQ_IDX_W-1:0] rq_st_a_idx;
  input wire rq_st_a_wr_valid;
  input wire [DW_ADDR_W-1:0] rq_st_a_wr_addr;
  input wire [BYTES-1:0] rq_st_a_wr_bytes;
  input wire [XLEN-1:0] rq_st_a_wr_data;
  input wire [SQ_PTR_W-1:0] rq_sq_tail;
  input wire [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  input wire rq_sq_alloc_ok;
  input wire rq_sq_head_valid;
  input wire [SQ_ENTRIES-1:0] rq_sq_addr_valid;
  input wire [SQ_ENTRIES*DW_ADDR_W-1:0] rq_sq_addr;
  input wire [SQ_ENTRIES*BYTES-1:0] rq_sq_bytes;
  input wire [SQ_ENTRIES*XLEN-1:0] rq_sq_data;
  input wire [SQ_PTR_W-1:0] rq_sq_commit;
  input wire [SQ_ENTRIES*MASK_W-1:0] rq_sq_mask;
  input wire rq_drn_accept;
  input wire rq_lsu_dc_st_valid;
  input wire rq_lsu_dc_st_ready;
  input wire [DW_ADDR_W-1:0] rq_lsu_dc_st_addr;
  input wire [BYTES-1:0] rq_lsu_dc_st_mask;
  input wire [XLEN-1:0] rq_lsu_dc_st_data;
  output reg [SQ_PTR_W-1:0] tail_q;
  output reg [SQ_PTR_W-1:0] commit_q;
  output reg [SQ_PTR_W-1:0] head_q;
  output reg [SQ_ENTRIES-1:0] written_q;
  output reg [SQ_ENTRIES*MASK_W-1:0] mask_q;

  integer i;
  integer slot;

  // Shadow store queue in program order. Entries from head_q to commit_q are
  // committed and not yet taken by the cache, and from commit_q to tail_q
  // they are uncommitted.
  reg [SQ_ENTRIES*DW_ADDR_W-1:0] addr_q;
  reg [SQ_ENTRIES*BYTES-1:0] bytes_q;
  reg [SQ_ENTRIES*XLEN-1:0] data_q;
  reg started_q;

  wire [SQ_PTR_W-1:0] used = tail_q - head_q;
  wire [SQ_PTR_W-1:0] pending = commit_q - head_q;
  wire taken = rq_lsu_alloc_valid[0] && rq_lsu_alloc_ready;
  wire accept = rq_lsu_dc_st_valid && rq_lsu_dc_st_ready && pending != {SQ_PTR_W{1'b0}};

  reg [MASK_W-1:0] clear_vec;
  reg [MASK_W-1:0] kill_vec;
  always @* begin
    clear_vec = {MASK_W{1'b0}};
    kill_vec = {MASK_W{1'b0}};
    if (rq_lsu_br_valid) clear_vec[rq_lsu_br_tag] = 1'b1;
    if (rq_lsu_br_valid && rq_lsu_br_mispredict) kill_vec[rq_lsu_br_tag] = 1'b1;
  end

  // position of each entry from the head
  reg [SQ_PTR_W-1:0] offset;
  reg [SQ_ENTRIES-1:0] live;
  reg [SQ_ENTRIES-1:0] committed;
  always @* begin
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      offset = {1'b0, SQ_IDX_W'(i) - head_q[SQ_IDX_W-1:0]};
      live[i] = offset < used;
      committed[i] = offset < pending;
    end
  end

  // Commits first, then the kill from the oldest uncommitted entry that holds
  // the mispredicted bit, or the flush, then the bundle.
  reg [SQ_PTR_W-1:0] head_next;
  reg [SQ_PTR_W-1:0] commit_next;
  reg [SQ_PTR_W-1:0] tail_next;
  reg [SQ_PTR_W-1:0] kill_ptr;
  reg [SQ_PTR_W-1:0] slot_ptr;
  reg [SQ_PTR_W-1:0] stores_kept;
  reg [SQ_PTR_W-1:0] older_stores;
  reg killed_any;
  reg index_ok;
  reg [MASK_W-1:0] slot_mask;
  reg [SQ_IDX_W-1:0] entry;
  reg [SQ_ENTRIES-1:0] written_next;
  reg [SQ_ENTRIES*MASK_W-1:0] mask_next;
  reg [SQ_ENTRIES*DW_ADDR_W-1:0] addr_next;
  reg [SQ_ENTRIES*BYTES-1:0] bytes_next;
  reg [SQ_ENTRIES*XLEN-1:0] data_next;

  always @* begin
    entry = {SQ_IDX_W{1'b0}};
    head_next = head_q + {{(SQ_PTR_W - 1) {1'b0}}, accept};
    commit_next = commit_q + SQ_PTR_W'(rq_lsu_cmt_stores);
    written_next = written_q;
    addr_next = addr_q;
    bytes_next = bytes_q;
    data_next = data_q;
    for (i = 0; i < SQ_ENTRIES; i = i + 1) mask_next[i*MASK_W+:MASK_W] = mask_q[i*MASK_W+:MASK_W] & ~clear_vec;

    // store pipe write of address, bytes and data
    if (rq_st_a_wr_valid && live[rq_st_a_idx] && !committed[rq_st_a_idx]) begin
      written_next[rq_st_a_idx] = 1'b1;
      addr_next[rq_st_a_idx*DW_ADDR_W+:DW_ADDR_W] = rq_st_a_wr_addr;
      bytes_next[rq_st_a_idx*BYTES+:BYTES] = rq_st_a_wr_bytes;
      data_next[rq_st_a_idx*XLEN+:XLEN] = rq_st_a_wr_data;
    end

    // kill and flush
    kill_ptr = tail_q;
    killed_any = 1'b0;
    for (i = SQ_ENTRIES - 1; i >= 0; i = i - 1) begin
      entry = head_q[SQ_IDX_W-1:0] + SQ_IDX_W'(i);
      if (SQ_PTR_W'(i) >= commit_next - head_q && SQ_PTR_W'(i) < used &&
          (mask_q[entry*MASK_W+:MASK_W] & kill_vec) != {MASK_W{1'b0}}) begin
        kill_ptr = head_q + SQ_PTR_W'(i);
        killed_any = 1'b1;
      end
    end
    if (rq_lsu_flush) kill_ptr = commit_next;

    // bundle, whose store slots count from the registered tail
    stores_kept = {SQ_PTR_W{1'b0}};
    older_stores = {SQ_PTR_W{1'b0}};
    index_ok = 1'b1;
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      slot_mask = rq_lsu_alloc_mask[slot*MASK_W+:MASK_W];
      slot_ptr = tail_q + older_stores;
      if (rq_lsu_alloc_valid[slot] && rq_lsu_alloc_kind[slot*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_STORE) begin
        if (rq_lsu_alloc_sq_idx[slot*SQ_IDX_W+:SQ_IDX_W] != slot_ptr[SQ_IDX_W-1:0]) index_ok = 1'b0;
        if (taken && !rq_lsu_flush && (slot_mask & kill_vec) == {MASK_W{1'b0}}) begin
          entry = kill_ptr[SQ_IDX_W-1:0] + stores_kept[SQ_IDX_W-1:0];
          written_next[entry] = 1'b0;
          mask_next[entry*MASK_W+:MASK_W] = slot_mask & ~clear_vec;
          stores_kept = stores_kept + 1'b1;
        end
        older_stores = older_stores + 1'b1;
      end
    end
    tail_next = kill_ptr + stores_kept;
  end

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      tail_q <= {SQ_PTR_W{1'b0}};
      commit_q <= {SQ_PTR_W{1'b0}};
      head_q <= {SQ_PTR_W{1'b0}};
      written_q <= {SQ_ENTRIES{1'b0}};
      started_q <= 1'b0;
    end else begin
      tail_q <= tail_next;
      commit_q <= commit_next;
      head_q <= head_next;
      written_q <= written_next;
      started_q <= 1'b1;
    end

  always @(posedge clk) begin
    mask_q <= mask_next;
    addr_q <= addr_next;
    bytes_q <= bytes_next;
    data_q <= data_next;
  end

  // the oldest committed store not yet taken
  wire [SQ_IDX_W-1:0] head_idx = head_q[SQ_IDX_W-1:0];
  wire [BYTES-1:0] head_bytes = bytes_q[head_idx*BYTES+:BYTES];
  reg [XLEN-1:0] lanes;
  always @*
    for (i = 0; i < BYTES; i = i + 1) lanes[i*8+:8] = {8{head_bytes[i]}};

  wire write_pending = pending != {SQ_PTR_W{1'b0}};
  wire payload_ok = rq_lsu_dc_st_addr == addr_q[head_idx*DW_ADDR_W+:DW_ADDR_W] &&
      rq_lsu_dc_st_mask == head_bytes &&
      (rq_lsu_dc_st_data & lanes) == (data_q[head_idx*XLEN+:XLEN] & lanes);

  // a live entry is address-valid once written, and keeps what was written
  reg held_ok;
  reg committed_ok;
  always @* begin
    held_ok = 1'b1;
    committed_ok = 1'b1;
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      if (live[i] && !written_q[i] && rq_sq_addr_valid[i]) held_ok = 1'b0;
      if (committed[i] && !written_q[i]) committed_ok = 1'b0;
      if (live[i] && written_q[i]) begin
        if (!rq_sq_addr_valid[i] || rq_sq_addr[i*DW_ADDR_W+:DW_ADDR_W] != addr_q[i*DW_ADDR_W+:DW_ADDR_W] ||
            rq_sq_bytes[i*BYTES+:BYTES] != bytes_q[i*BYTES+:BYTES] ||
            rq_sq_data[i*XLEN+:XLEN] != data_q[i*XLEN+:XLEN]) begin
          held_ok = 1'b0;
          if (committed[i]) committed_ok = 1'b0;
        end
      end
    end
  end

  // Masks nest in program order, and a committed store has none. The unit's
  // commit pointer and masks follow the shadow, which induction needs because
  // neither is seen at a port.
  reg masks_ok;
  reg nested_ok;
  reg [MASK_W-1:0] younger_mask;
  reg [SQ_IDX_W-1:0] older_entry;
  reg [SQ_IDX_W-1:0] younger_entry;
  always @* begin
    masks_ok = 1'b1;
    nested_ok = 1'b1;
    for (i = 0; i < SQ_ENTRIES; i = i + 1)
      if (live[i] && rq_sq_mask[i*MASK_W+:MASK_W] != mask_q[i*MASK_W+:MASK_W]) masks_ok = 1'b0;
    older_entry = {SQ_IDX_W{1'b0}};
    younger_entry = {SQ_IDX_W{1'b0}};
    for (i = 0; i < SQ_ENTRIES; i = i + 1) begin
      older_entry = head_q[SQ_IDX_W-1:0] + SQ_IDX_W'(i);
      younger_entry = older_entry + 1'b1;
      younger_mask = mask_q[younger_entry*MASK_W+:MASK_W];
      if (SQ_PTR_W'(i) < pending && mask_q[older_entry*MASK_W+:MASK_W] != {MASK_W{1'b0}}) nested_ok = 1'b0;
      if (SQ_PTR_W'(i + 1) < used && (mask_q[older_entry*MASK_W+:MASK_W] & ~younger_mask) != {MASK_W{1'b0}})
        nested_ok = 1'b0;
    end
  end

  // a taken bundle never lands on an entry that is still in use
  wire [SQ_PTR_W:0] alloc_need = {1'b0, used} + {1'b0, stores_kept};
  wire alloc_fits = !taken || rq_lsu_flush || killed_any || alloc_need <= {1'b0, ENTRIES};

  write_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lsu_dc_st_valid == write_pending);
  write_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) !rq_lsu_dc_st_valid || payload_ok);
  accept_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) rq_drn_accept == (rq_lsu_dc_st_valid && rq_lsu_dc_st_ready));
  drain_order :
  assert property (@(posedge clk) disable iff (!rst_n) rq_sq_drain_ptr == head_q);
  head_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rq_sq_head_valid == write_pending);
  committed_held :
  assert property (@(posedge clk) disable iff (!rst_n) committed_ok);
  committed_kept :
  assert property (@(posedge clk) disable iff (!rst_n) SQ_PTR_W'(rq_sq_tail - rq_sq_drain_ptr) >= pending);
  tail_match :
  assert property (@(posedge clk) disable iff (!rst_n) rq_sq_tail == tail_q);
  written_held :
  assert property (@(posedge clk) disable iff (!rst_n) held_ok);
  alloc_index :
  assert property (@(posedge clk) disable iff (!rst_n) index_ok);
  alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fits);
  alloc_ok_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rq_sq_alloc_ok == (started_q && used <= ROOM));
  commit_match :
  assert property (@(posedge clk) disable iff (!rst_n) rq_sq_commit == commit_q);
  mask_match :
  assert property (@(posedge clk) disable iff (!rst_n) masks_ok);
  mask_order :
  assert property (@(posedge clk) disable iff (!rst_n) nested_ok);
  shadow_order :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= used && used <= ENTRIES);

endmodule
