// Store queue and forwarding search rules
// The queue is checked against a shadow count of committed stores and an
// ordered list of the uncommitted stores' branch masks, kept from the ports.
module rq_lsu_sq_chk #(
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
    rq_lsu_alloc_taken,
    rq_lsu_alloc_kind,
    rq_lsu_alloc_mask,
    rq_lsu_alloc_sq_idx,
    rq_lsu_cmt_stores,
    rq_sq_tail,
    rq_sq_drain_ptr,
    rq_sq_commit,
    rq_sq_alloc_ok,
    rq_sq_mask,
    rq_st_a_idx,
    rq_sq_a_wrap,
    rq_st_a_wr_valid,
    rq_drn_accept,
    rq_sq_head_valid,
    rq_sq_addr_valid,
    rq_sq_addr,
    rq_sq_bytes,
    rq_ld_m_valid,
    rq_ld_m_age,
    rq_ld_m_sb,
    rq_ld_m_addr,
    rq_ld_m_bytes,
    rq_fwd_m_hit,
    rq_fwd_m_full,
    rq_fwd_m_hot,
    rq_fwd_m_ptr
);

  `include "rq_lsu_defs.vh"

  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam MASK_W = RQ_LSU_NUM_CKPT;
  localparam BYTES = RQ_LSU_DW_BYTES;
  localparam DEPTH = SQ_ENTRIES + SLOTS;

  input logic clk;
  input logic rst_n;
  input logic rq_lsu_br_valid;
  input logic rq_lsu_br_mispredict;
  input logic [RQ_LSU_CKPT_W-1:0] rq_lsu_br_tag;
  input logic rq_lsu_flush;
  input logic [SLOTS-1:0] rq_lsu_alloc_valid;
  input logic [SLOTS-1:0] rq_lsu_alloc_taken;
  input logic [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input logic [SLOTS*MASK_W-1:0] rq_lsu_alloc_mask;
  input logic [SLOTS*SQ_IDX_W-1:0] rq_lsu_alloc_sq_idx;
  input logic [RQ_LSU_CMT_W-1:0] rq_lsu_cmt_stores;
  input logic [SQ_PTR_W-1:0] rq_sq_tail;
  input logic [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  input logic [SQ_PTR_W-1:0] rq_sq_commit;
  input logic rq_sq_alloc_ok;
  input logic [SQ_ENTRIES*MASK_W-1:0] rq_sq_mask;
  input logic [SQ_IDX_W-1:0] rq_st_a_idx;
  input logic rq_sq_a_wrap;
  input logic rq_st_a_wr_valid;
  input logic rq_drn_accept;
  input logic rq_sq_head_valid;
  input logic [SQ_ENTRIES-1:0] rq_sq_addr_valid;
  input logic [SQ_ENTRIES*DW_ADDR_W-1:0] rq_sq_addr;
  input logic [SQ_ENTRIES*BYTES-1:0] rq_sq_bytes;
  input logic rq_ld_m_valid;
  input logic [SQ_ENTRIES-1:0] rq_ld_m_age;
  input logic [SQ_PTR_W-1:0] rq_ld_m_sb;
  input logic [PADDR_W-1:0] rq_ld_m_addr;
  input logic [BYTES-1:0] rq_ld_m_bytes;
  input logic rq_fwd_m_hit;
  input logic rq_fwd_m_full;
  input logic [SQ_ENTRIES-1:0] rq_fwd_m_hot;
  input logic [SQ_PTR_W-1:0] rq_fwd_m_ptr;

  // distance from one pointer forward to another
  function automatic int ahead(input logic [SQ_PTR_W-1:0] from, input logic [SQ_PTR_W-1:0] to);
    return int'(SQ_PTR_W'(to - from));
  endfunction

  function automatic logic [SQ_ENTRIES-1:0] window(input logic [SQ_PTR_W-1:0] first,
                                                   input int count);
    logic [SQ_ENTRIES-1:0] entries = '0;
    for (int k = 0; k < count && k < SQ_ENTRIES; k++) begin
      entries[SQ_IDX_W'(first+SQ_PTR_W'(k))] = 1'b1;
    end
    return entries;
  endfunction

  logic [MASK_W-1:0] clear_vec;
  logic [MASK_W-1:0] kill_vec;

  always_comb begin
    clear_vec = '0;
    kill_vec  = '0;
    if (rq_lsu_br_valid && !rq_lsu_br_mispredict) clear_vec[rq_lsu_br_tag] = 1'b1;
    if (rq_lsu_br_valid && rq_lsu_br_mispredict) kill_vec[rq_lsu_br_tag] = 1'b1;
  end

  // shadow queue

  int model_committed;
  int model_count;
  logic [MASK_W-1:0] model_mask[DEPTH];
  logic started;

  int next_committed;
  int next_count;
  logic [MASK_W-1:0] next_mask[DEPTH];
  logic bad_accept;
  logic bad_commit;
  logic bad_kill_order;
  logic overflow;

  // Acceptance and commits apply first, then the kill or flush, then the
  // allocation of the cycle.
  always_comb begin
    int commits;
    int kept;
    logic killed_seen;
    logic [MASK_W-1:0] mask;

    next_committed = model_committed;
    next_count = model_count;
    next_mask = model_mask;
    bad_accept = 1'b0;
    bad_commit = 1'b0;
    bad_kill_order = 1'b0;
    overflow = 1'b0;

    if (rq_drn_accept) begin
      if (next_committed == 0) bad_accept = 1'b1;
      else next_committed--;
    end

    commits = int'(rq_lsu_cmt_stores);
    if (commits > next_count) begin
      bad_commit = 1'b1;
      commits = next_count;
    end
    for (int i = 0; i < DEPTH; i++) begin
      next_mask[i] = i + commits < DEPTH ? next_mask[i+commits] : '0;
    end
    next_committed += commits;
    next_count -= commits;

    kept = 0;
    killed_seen = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < next_count) begin
        if ((next_mask[i] & kill_vec) != '0) begin
          killed_seen = 1'b1;
        end else begin
          if (killed_seen) bad_kill_order = 1'b1;
          next_mask[kept] = next_mask[i] & ~clear_vec;
          kept++;
        end
      end
    end
    next_count = rq_lsu_flush ? 0 : kept;

    for (int slot = 0; slot < SLOTS; slot++) begin
      mask = rq_lsu_alloc_mask[slot*MASK_W+:MASK_W];
      if (rq_lsu_alloc_taken[slot] &&
          rq_lsu_alloc_kind[slot*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_STORE &&
          !rq_lsu_flush && (mask & kill_vec) == '0) begin
        if (next_count < DEPTH) begin
          next_mask[next_count] = mask & ~clear_vec;
          next_count++;
        end else begin
          overflow = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_committed <= 0;
      model_count <= 0;
      started <= 1'b0;
    end else begin
      model_committed <= next_committed;
      model_count <= next_count;
      model_mask <= next_mask;
      started <= 1'b1;
    end
  end

  // what the queue should show

  int used;
  int committed;
  logic [SQ_ENTRIES-1:0] live;
  logic [SQ_ENTRIES-1:0] uncommitted;
  logic masks_match;

  assign used = ahead(rq_sq_drain_ptr, rq_sq_tail);
  assign committed = ahead(rq_sq_drain_ptr, rq_sq_commit);
  assign live = window(rq_sq_drain_ptr, used);
  assign uncommitted = window(rq_sq_commit, ahead(rq_sq_commit, rq_sq_tail));

  always_comb begin
    masks_match = 1'b1;
    for (int i = 0; i < DEPTH; i++) begin
      if (i < model_count && i < SQ_ENTRIES &&
          rq_sq_mask[SQ_IDX_W'(rq_sq_commit+SQ_PTR_W'(i))*MASK_W+:MASK_W] != model_mask[i]) begin
        masks_match = 1'b0;
      end
    end
  end

  // pointers and counts
  a_ring_order :
  assert property (@(posedge clk) disable iff (!rst_n) committed <= used && used <= SQ_ENTRIES)
  else
    $error(
        "store queue pointers out of order: drain %0d, commit %0d, tail %0d",
        rq_sq_drain_ptr,
        rq_sq_commit,
        rq_sq_tail
    );

  a_committed_count :
  assert property (@(posedge clk) disable iff (!rst_n) committed == model_committed)
  else $error("store queue holds %0d committed stores, expected %0d", committed, model_committed);

  a_used_count :
  assert property (@(posedge clk) disable iff (!rst_n) used == model_committed + model_count)
  else $error("store queue holds %0d stores, expected %0d", used, model_committed + model_count);

  a_masks :
  assert property (@(posedge clk) disable iff (!rst_n) masks_match)
  else $error("store queue branch masks differ from the stores allocated and resolved");

  a_model_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      !overflow && !bad_accept && !bad_commit && model_committed + model_count <= SQ_ENTRIES)
  else $error("store queue over its size, or a commit or acceptance of a store it does not hold");

  a_kill_youngest :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_kill_order)
  else $error("mispredict kills a store older than one it keeps");

  // allocation
  a_alloc_when_ok :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lsu_alloc_taken != '0 |-> rq_sq_alloc_ok)
  else $error("allocation while the store queue is not ready");

  a_alloc_ok_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_sq_alloc_ok == (started && model_committed + model_count <= SQ_ENTRIES - SLOTS))
  else
    $error(
        "store queue ready is %b with %0d stores held",
        rq_sq_alloc_ok,
        model_committed + model_count
    );

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    int older;

    always_comb begin
      older = 0;
      for (int i = 0; i < slot; i++) begin
        if (rq_lsu_alloc_kind[i*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_STORE) older++;
      end
    end

    a_alloc_idx :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_lsu_alloc_valid[slot] &&
        rq_lsu_alloc_kind[slot*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_STORE |->
        rq_lsu_alloc_sq_idx[slot*SQ_IDX_W+:SQ_IDX_W] == SQ_IDX_W'(rq_sq_tail + SQ_PTR_W'(older)))
    else
      $error(
          "slot %0d store-queue index %0d, expected tail %0d plus %0d",
          slot,
          rq_lsu_alloc_sq_idx[slot*SQ_IDX_W+:SQ_IDX_W],
          rq_sq_tail,
          older
      );
  end

  // entries
  a_addr_valid_live :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_sq_addr_valid & ~live) == '0)
  else $error("address valid on free store-queue entries %h", rq_sq_addr_valid & ~live);

  a_write_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_st_a_wr_valid |-> uncommitted[rq_st_a_idx])
  else $error("store write to entry %0d, which holds no uncommitted store", rq_st_a_idx);

  a_read_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) rq_st_a_wr_valid |-> ahead(
      rq_sq_drain_ptr, {rq_sq_a_wrap, rq_st_a_idx}
  ) < used)
  else $error("entry %0d read with wrap bit %b outside the queue", rq_st_a_idx, rq_sq_a_wrap);

  // drain head
  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_sq_head_valid == (rq_sq_drain_ptr != rq_sq_commit))
  else
    $error(
        "store-queue head valid %b with drain %0d and commit %0d",
        rq_sq_head_valid,
        rq_sq_drain_ptr,
        rq_sq_commit
    );

  a_head_addr_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_sq_head_valid |-> rq_sq_addr_valid[rq_sq_drain_ptr[SQ_IDX_W-1:0]])
  else $error("committed store at the head has no address");

  a_accept_head :
  assert property (@(posedge clk) disable iff (!rst_n) rq_drn_accept |-> rq_sq_head_valid)
  else $error("drain acceptance without a committed head");

  // forwarding search
  logic [DW_ADDR_W-1:0] load_dw;
  logic [SQ_ENTRIES-1:0] match;
  logic [SQ_ENTRIES-1:0] younger;
  int hot_count;

  assign load_dw = rq_ld_m_addr[PADDR_W-1:RQ_LSU_DW_OFF_W];

  always_comb begin
    hot_count = 0;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      match[e] = rq_ld_m_age[e] && rq_sq_addr_valid[e] &&
          rq_sq_addr[e*DW_ADDR_W+:DW_ADDR_W] == load_dw &&
          (rq_sq_bytes[e*BYTES+:BYTES] & rq_ld_m_bytes) != '0;
      if (rq_fwd_m_hot[e]) hot_count++;
    end
    younger = window(rq_fwd_m_ptr + 1'b1, ahead(rq_fwd_m_ptr, rq_ld_m_sb) - 1);
  end

  a_fwd_hot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ld_m_valid |->
      hot_count <= 1 && rq_fwd_m_hit == (hot_count == 1) && (rq_fwd_m_hot & ~match) == '0)
  else $error("forwarding one-hot %h does not name one matching store", rq_fwd_m_hot);

  a_fwd_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ld_m_valid |-> rq_fwd_m_hit == (match != '0))
  else $error("forwarding hit %b with matches %h", rq_fwd_m_hit, match);

  a_fwd_ptr :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ld_m_valid && rq_fwd_m_hit |-> rq_fwd_m_hot[rq_fwd_m_ptr[SQ_IDX_W-1:0]] &&
      ahead(
      rq_fwd_m_ptr, rq_ld_m_sb
  ) >= 1 && ahead(
      rq_fwd_m_ptr, rq_ld_m_sb
  ) <= SQ_ENTRIES)
  else
    $error(
        "forwarding pointer %0d is not an older store of boundary %0d", rq_fwd_m_ptr, rq_ld_m_sb
    );

  a_fwd_youngest :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ld_m_valid && rq_fwd_m_hit |-> (match & younger) == '0)
  else $error("forwarding skipped younger matching stores %h", match & younger);

  a_fwd_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ld_m_valid && rq_fwd_m_hit |-> rq_fwd_m_full ==
      ((rq_ld_m_bytes & ~rq_sq_bytes[rq_fwd_m_ptr[SQ_IDX_W-1:0]*BYTES+:BYTES]) == '0))
  else $error("forwarding full %b does not match the store's bytes", rq_fwd_m_full);

  a_m_age_window :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ld_m_valid |-> (rq_ld_m_age & ~window(
      rq_sq_drain_ptr - 1'b1, ahead(rq_sq_drain_ptr - 1'b1, rq_ld_m_sb)
  )) == '0 && (window(
      rq_sq_drain_ptr, ahead(rq_sq_drain_ptr, rq_ld_m_sb)
  ) & ~rq_ld_m_age) == '0)
  else
    $error(
        "load in M carries age mask %h for drain %0d and boundary %0d",
        rq_ld_m_age,
        rq_sq_drain_ptr,
        rq_ld_m_sb
    );

endmodule

bind rq_lsu rq_lsu_sq_chk #(
    .SQ_ENTRIES(SQ_ENTRIES),
    .PADDR_W(PADDR_W)
) u_sq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_lsu_br_valid(rq_lsu_br_valid),
    .rq_lsu_br_mispredict(rq_lsu_br_mispredict),
    .rq_lsu_br_tag(rq_lsu_br_tag),
    .rq_lsu_flush(rq_lsu_flush),
    .rq_lsu_alloc_valid(rq_lsu_alloc_valid),
    .rq_lsu_alloc_taken(u_sq.rq_lsu_alloc_valid),
    .rq_lsu_alloc_kind(rq_lsu_alloc_kind),
    .rq_lsu_alloc_mask(rq_lsu_alloc_mask),
    .rq_lsu_alloc_sq_idx(rq_lsu_alloc_sq_idx),
    .rq_lsu_cmt_stores(rq_lsu_cmt_stores),
    .rq_sq_tail(rq_sq_tail),
    .rq_sq_drain_ptr(rq_sq_drain_ptr),
    .rq_sq_commit(u_sq.rq_sq_commit_q),
    .rq_sq_alloc_ok(rq_sq_alloc_ok),
    .rq_sq_mask(u_sq.rq_sq_mask_q),
    .rq_st_a_idx(rq_st_a_idx),
    .rq_sq_a_wrap(rq_sq_a_wrap),
    .rq_st_a_wr_valid(rq_st_a_wr_valid),
    .rq_drn_accept(rq_drn_accept),
    .rq_sq_head_valid(rq_sq_head_valid),
    .rq_sq_addr_valid(rq_sq_addr_valid),
    .rq_sq_addr(rq_sq_addr),
    .rq_sq_bytes(rq_sq_bytes),
    .rq_ld_m_valid(rq_ld_m_valid),
    .rq_ld_m_age(rq_ld_m_age),
    .rq_ld_m_sb(rq_ld_m_sb),
    .rq_ld_m_addr(rq_ld_m_addr),
    .rq_ld_m_bytes(rq_ld_m_bytes),
    .rq_fwd_m_hit(rq_fwd_m_hit),
    .rq_fwd_m_full(rq_fwd_m_full),
    .rq_fwd_m_hot(rq_fwd_m_hot),
    .rq_fwd_m_ptr(rq_fwd_m_ptr)
);
