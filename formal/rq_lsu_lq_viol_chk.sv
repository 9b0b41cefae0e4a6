// Violation report: the oldest load that either search found in the cycle before
module rq_lsu_lq_viol_chk #(
    parameter LQ_ENTRIES = 32,
    parameter SQ_ENTRIES = 32,
    parameter PADDR_W = 40,
    parameter ROB_ID_W = 7
) (
    clk,
    rst_n,
    rq_lsu_alloc_valid,
    rq_lsu_alloc_kind,
    rq_lsu_alloc_rob_id,
    head_q,
    tail_q,
    live,
    kill,
    slot_take,
    rq_ld_m_valid,
    rq_ld_m_idx,
    rq_ld_m_addr,
    rq_ld_m_bytes,
    rq_ld_m_fwd_valid,
    rq_ld_m_fwd_ptr,
    rq_ld_w_valid,
    rq_ld_w_idx,
    rq_ld_w_cancel,
    rq_st_m_valid,
    rq_st_m_addr,
    rq_st_m_bytes,
    rq_st_m_ptr,
    rq_st_m_lb,
    rq_lsu_dc_inv_valid,
    rq_lsu_dc_inv_line,
    rq_lq_viol_valid,
    rq_lq_viol_rob_id,
    rq_lq_viol_st,
    rq_lq_viol_ld,
    rq_lq_rob_id,
    rq_lq_searched,
    rq_lq_observed,
    rq_lq_addr,
    rq_lq_bytes,
    rq_lq_fwd_valid,
    rq_lq_fwd_ptr,
    rob_q,
    searched_q,
    observed_q,
    fwd_valid_q,
    fwd_ptr_q,
    found_valid,
    found_rob_id,
    found_st
);

  `include "rq_lsu_defs.vh"

  localparam N = LQ_ENTRIES;
  localparam IDX_W = $clog2(N);
  localparam PTR_W = IDX_W + 1;
  localparam SQ_PTR_W = $clog2(SQ_ENTRIES) + 1;
  localparam DW_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam LINE_W = PADDR_W - RQ_LSU_LINE_OFF_W;
  localparam SLOTS = RQ_LSU_SLOTS;
  localparam BYTES = RQ_LSU_DW_BYTES;

  input wire clk;
  input wire rst_n;
  input wire [SLOTS-1:0] rq_lsu_alloc_valid;
  input wire [SLOTS*RQ_LSU_KIND_W-1:0] rq_lsu_alloc_kind;
  input wire [SLOTS*ROB_ID_W-1:0] rq_lsu_alloc_rob_id;
  input wire [PTR_W-1:0] head_q;
  input wire [PTR_W-1:0] tail_q;
  input wire [N-1:0] live;
  input wire [N-1:0] kill;
  input wire [SLOTS-1:0] slot_take;
  input wire rq_ld_m_valid;
  input wire [IDX_W-1:0] rq_ld_m_idx;
  input wire [PADDR_W-1:0] rq_ld_m_addr;
  input wire [BYTES-1:0] rq_ld_m_bytes;
  input wire rq_ld_m_fwd_valid;
  input wire [SQ_PTR_W-1:0] rq_ld_m_fwd_ptr;
  input wire rq_ld_w_valid;
  input wire [IDX_W-1:0] rq_ld_w_idx;
  input wire rq_ld_w_cancel;
  input wire rq_st_m_valid;
  input wire [DW_W-1:0] rq_st_m_addr;
  input wire [BYTES-1:0] rq_st_m_bytes;
  input wire [SQ_PTR_W-1:0] rq_st_m_ptr;
  input wire [PTR_W-1:0] rq_st_m_lb;
  input wire rq_lsu_dc_inv_valid;
  input wire [LINE_W-1:0] rq_lsu_dc_inv_line;
  input wire rq_lq_viol_valid;
  input wire [ROB_ID_W-1:0] rq_lq_viol_rob_id;
  input wire rq_lq_viol_st;
  input wire rq_lq_viol_ld;
  input wire [N*ROB_ID_W-1:0] rq_lq_rob_id;
  input wire [N-1:0] rq_lq_searched;
  input wire [N-1:0] rq_lq_observed;
  input wire [N*PADDR_W-1:0] rq_lq_addr;
  input wire [N*BYTES-1:0] rq_lq_bytes;
  input wire [N-1:0] rq_lq_fwd_valid;
  input wire [N*SQ_PTR_W-1:0] rq_lq_fwd_ptr;
  output reg [N*ROB_ID_W-1:0] rob_q;
  output reg [N-1:0] searched_q;
  output reg [N-1:0] observed_q;
  output reg [N-1:0] fwd_valid_q;
  output reg [N*SQ_PTR_W-1:0] fwd_ptr_q;
  output reg found_valid;
  output reg [ROB_ID_W-1:0] found_rob_id;
  output reg found_st;

  integer e;
  integer i;
  integer step;

  // per-load record, as the searches see it
  reg [N*DW_W-1:0] dw_q;
  reg [N*BYTES-1:0] bytes_q;

  // expected report
  reg exp_valid_q;
  reg [ROB_ID_W-1:0] exp_rob_q;
  reg exp_st_q;

  wire [DW_W-1:0] m_dw = rq_ld_m_addr[PADDR_W-1:RQ_LSU_DW_OFF_W];
  wire [PTR_W-1:0] lb_offset = rq_st_m_lb - head_q;

  // ring position of every entry, and the loads each search finds
  reg [IDX_W-1:0] offset;
  reg [IDX_W-1:0] m_offset;
  reg [SQ_PTR_W-1:0] fwd_age;
  reg [N-1:0] left_out;
  reg [N-1:0] st_found;
  reg [N-1:0] ld_found;
  reg overlap_st;
  reg overlap_ld;
  always @* begin
    m_offset = rq_ld_m_idx - head_q[IDX_W-1:0];
    for (e = 0; e < N; e = e + 1) begin
      offset = IDX_W'(e) - head_q[IDX_W-1:0];
      left_out[e] = rq_ld_w_valid && rq_ld_w_cancel && rq_ld_w_idx == IDX_W'(e);
      overlap_st = dw_q[e*DW_W+:DW_W] == rq_st_m_addr &&
          (bytes_q[e*BYTES+:BYTES] & rq_st_m_bytes) != {BYTES{1'b0}};
      overlap_ld = dw_q[e*DW_W+:DW_W] == m_dw && (bytes_q[e*BYTES+:BYTES] & rq_ld_m_bytes) != {BYTES{1'b0}};

      // a forwarded value is stale only when its store is older than this one
      fwd_age = rq_st_m_ptr - fwd_ptr_q[e*SQ_PTR_W+:SQ_PTR_W];
      st_found[e] = rq_st_m_valid && live[e] && {1'b0, offset} >= lb_offset && searched_q[e] && !left_out[e] &&
          overlap_st && (!fwd_valid_q[e] || (fwd_age != {SQ_PTR_W{1'b0}} && fwd_age < SQ_ENTRIES));

      ld_found[e] = rq_ld_m_valid && live[e] && offset > m_offset && searched_q[e] && observed_q[e] &&
          !left_out[e] && overlap_ld;
    end
  end

  // oldest find of both searches
  reg [IDX_W-1:0] entry;
  reg [IDX_W-1:0] oldest;
  reg any_found;
  always @* begin
    any_found = 1'b0;
    oldest = {IDX_W{1'b0}};
    for (step = N - 1; step >= 0; step = step - 1) begin
      entry = head_q[IDX_W-1:0] + IDX_W'(step);
      if (st_found[entry] || ld_found[entry]) begin
        any_found = 1'b1;
        oldest = entry;
      end
    end

    // a load killed in this cycle is never named from the next
    found_valid = any_found && !kill[oldest];
    found_rob_id = rob_q[oldest*ROB_ID_W+:ROB_ID_W];
    found_st = st_found[oldest];
  end

  // record updates: allocation, then a cancelled W, then M, then invalidates
  reg [IDX_W-1:0] slot_entry;
  reg [N*ROB_ID_W-1:0] rob_d;
  reg [N-1:0] searched_d;
  reg [N-1:0] observed_d;
  reg [N-1:0] fwd_valid_d;
  reg [N*SQ_PTR_W-1:0] fwd_ptr_d;
  reg [N*DW_W-1:0] dw_d;
  reg [N*BYTES-1:0] bytes_d;
  always @* begin
    rob_d = rob_q;
    searched_d = searched_q;
    observed_d = observed_q;
    fwd_valid_d = fwd_valid_q;
    fwd_ptr_d = fwd_ptr_q;
    dw_d = dw_q;
    bytes_d = bytes_q;

    for (e = 0; e < N; e = e + 1)
      if (rq_lsu_dc_inv_valid && searched_q[e] &&
          dw_q[e*DW_W+RQ_LSU_LINE_OFF_W-RQ_LSU_DW_OFF_W+:LINE_W] == rq_lsu_dc_inv_line)
        observed_d[e] = 1'b1;

    if (rq_ld_m_valid) begin
      searched_d[rq_ld_m_idx] = 1'b1;
      dw_d[rq_ld_m_idx*DW_W+:DW_W] = m_dw;
      bytes_d[rq_ld_m_idx*BYTES+:BYTES] = rq_ld_m_bytes;
      fwd_valid_d[rq_ld_m_idx] = rq_ld_m_fwd_valid;
      fwd_ptr_d[rq_ld_m_idx*SQ_PTR_W+:SQ_PTR_W] = rq_ld_m_fwd_ptr;
      if (rq_lsu_dc_inv_valid && rq_ld_m_addr[PADDR_W-1:RQ_LSU_LINE_OFF_W] == rq_lsu_dc_inv_line)
        observed_d[rq_ld_m_idx] = 1'b1;
    end

    if (rq_ld_w_valid && rq_ld_w_cancel) begin
      searched_d[rq_ld_w_idx] = 1'b0;
      observed_d[rq_ld_w_idx] = 1'b0;
    end

    slot_entry = tail_q[IDX_W-1:0];
    for (i = 0; i < SLOTS; i = i + 1)
      if (rq_lsu_alloc_valid[i] && rq_lsu_alloc_kind[i*RQ_LSU_KIND_W+:RQ_LSU_KIND_W] == RQ_LSU_KIND_LOAD) begin
        if (slot_take[i]) begin
          rob_d[slot_entry*ROB_ID_W+:ROB_ID_W] = rq_lsu_alloc_rob_id[i*ROB_ID_W+:ROB_ID_W];
          searched_d[slot_entry] = 1'b0;
          observed_d[slot_entry] = 1'b0;
        end
        slot_entry = slot_entry + 1'b1;
      end
  end

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      rob_q <= {N * ROB_ID_W{1'b0}};
      searched_q <= {N{1'b0}};
      observed_q <= {N{1'b0}};
      fwd_valid_q <= {N{1'b0}};
      fwd_ptr_q <= {N * SQ_PTR_W{1'b0}};
      dw_q <= {N * DW_W{1'b0}};
      bytes_q <= {N * BYTES{1'b0}};
      exp_valid_q <= 1'b0;
      exp_rob_q <= {ROB_ID_W{1'b0}};
      exp_st_q <= 1'b0;
    end else begin
      rob_q <= rob_d;
      searched_q <= searched_d;
      observed_q <= observed_d;
      fwd_valid_q <= fwd_valid_d;
      fwd_ptr_q <= fwd_ptr_d;
      dw_q <= dw_d;
      bytes_q <= bytes_d;
      exp_valid_q <= found_valid;
      exp_rob_q <= found_rob_id;
      exp_st_q <= found_st;
    end

  // Proof aid for induction: the queue's own record of each live load
  // matches ours in every field that a search reads.
  reg records_equal;
  always @* begin
    records_equal = 1'b1;
    for (e = 0; e < N; e = e + 1)
      if (live[e]) begin
        if (rq_lq_rob_id[e*ROB_ID_W+:ROB_ID_W] != rob_q[e*ROB_ID_W+:ROB_ID_W]) records_equal = 1'b0;
        if (rq_lq_searched[e] != searched_q[e]) records_equal = 1'b0;
        if (searched_q[e]) begin
          if (rq_lq_observed[e] != observed_q[e]) records_equal = 1'b0;
          if (rq_lq_addr[e*PADDR_W+RQ_LSU_DW_OFF_W+:DW_W] != dw_q[e*DW_W+:DW_W]) records_equal = 1'b0;
          if (rq_lq_bytes[e*BYTES+:BYTES] != bytes_q[e*BYTES+:BYTES]) records_equal = 1'b0;
          if (rq_lq_fwd_valid[e] != fwd_valid_q[e]) records_equal = 1'b0;
          if (fwd_valid_q[e] && rq_lq_fwd_ptr[e*SQ_PTR_W+:SQ_PTR_W] != fwd_ptr_q[e*SQ_PTR_W+:SQ_PTR_W])
            records_equal = 1'b0;
        end
      end
  end

  record_match :
  assert property (@(posedge clk) disable iff (!rst_n) records_equal);

  report_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rq_lq_viol_valid == exp_valid_q);
  report_id :
  assert property (@(posedge clk) disable iff (!rst_n) !exp_valid_q || rq_lq_viol_rob_id == exp_rob_q);
  report_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_lq_viol_st == (exp_valid_q && exp_st_q) && rq_lq_viol_ld == (exp_valid_q && !exp_st_q));

  // reports of each kind, one past a forwarded load, and a find killed
  store_find :
  cover property (@(posedge clk) disable iff (!rst_n) found_valid && found_st);
  load_find :
  cover property (@(posedge clk) disable iff (!rst_n) found_valid && !found_st);
  forwarded_find :
  cover property (@(posedge clk) disable iff (!rst_n) found_valid && found_st && fwd_valid_q[oldest]);
  killed_find :
  cover property (@(posedge clk) disable iff (!rst_n) any_found && kill[oldest]);

endmodule
