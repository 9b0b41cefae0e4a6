// Oldest-ready issue: grant order, issue register load and wait bound per port
module rq_iqsel_age_chk #(
    parameter NUM_ENTRIES = 64
) (
    clk,
    rst_n,
    rq_flush,
    rq_ren_kill_vec,
    rq_ren_clear_vec,
    rq_rpl_cancel_vec,
    rq_stq_wr_valid,
    rq_stq_wr_entry,
    rq_stq_wr_port,
    rq_stq_wr_src_rdy,
    rq_stq_wr_src_vec,
    rq_stq_wr_mask,
    rq_iq_free_vec,
    rq_iq_req,
    rq_iq_block,
    rq_sel_take,
    rq_iss_ready,
    rq_sel_is_valid,
    rq_sel_is_entry
);

  `include "rq_defs.vh"

  localparam N = NUM_ENTRIES;
  localparam ENTRY_W = (N > 1) ? $clog2(N) : 1;
  localparam VEC_W = RQ_NUM_SHADOW;
  localparam NP = RQ_NUM_PORTS;
  localparam CNT_W = $clog2(N + 1) + 1;

  input wire clk;
  input wire rst_n;
  input wire rq_flush;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_kill_vec;
  input wire [RQ_NUM_CKPT-1:0] rq_ren_clear_vec;
  input wire [VEC_W-1:0] rq_rpl_cancel_vec;
  input wire [RQ_SLOTS-1:0] rq_stq_wr_valid;
  input wire [RQ_SLOTS*ENTRY_W-1:0] rq_stq_wr_entry;
  input wire [RQ_SLOTS*RQ_PORT_W-1:0] rq_stq_wr_port;
  input wire [2*RQ_SLOTS-1:0] rq_stq_wr_src_rdy;
  input wire [2*RQ_SLOTS*VEC_W-1:0] rq_stq_wr_src_vec;
  input wire [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_stq_wr_mask;
  input wire [N-1:0] rq_iq_free_vec;
  input wire [NP*N-1:0] rq_iq_req;
  input wire [N-1:0] rq_iq_block;
  input wire [N-1:0] rq_sel_take;
  input wire [NP-1:0] rq_iss_ready;
  input wire [NP-1:0] rq_sel_is_valid;
  input wire [NP*ENTRY_W-1:0] rq_sel_is_entry;

  integer i;
  integer j;
  integer e;
  integer x;
  integer p;

  // write order: older_q[a*N+b] means a was written before b
  reg [N*N-1:0] older_q;
  reg [N*N-1:0] older_next;

  // entries written with both sources firmly ready, until taken or killed
  reg [N-1:0] firm_q;
  reg [N*RQ_PORT_W-1:0] port_q;
  reg [N*RQ_NUM_CKPT-1:0] mask_q;
  reg [N-1:0] firm_next;
  reg [N*RQ_PORT_W-1:0] port_next;
  reg [N*RQ_NUM_CKPT-1:0] mask_next;

  // entries written and neither killed nor seen free since, and those of
  // them that may be unissued (a cancel can re-arm any entry that was taken)
  reg [N-1:0] alive_q;
  reg [N-1:0] cand_q;
  reg [N-1:0] alive_next;
  reg [N-1:0] cand_next;

  // Cycles an entry has requested in a row without a take, while its port
  // was ready and nothing was killed, cancelled or flushed, and the older
  // entries on its port that were still queued when that run began.
  reg [N*CNT_W-1:0] wait_q;
  reg [N*CNT_W-1:0] start_q;
  reg [N*CNT_W-1:0] wait_next;
  reg [N*CNT_W-1:0] start_next;

  // entry expected on each port in this cycle
  reg [NP-1:0] exp_valid_q;
  reg [NP*ENTRY_W-1:0] exp_entry_q;
  reg [NP-1:0] exp_valid_next;
  reg [NP*ENTRY_W-1:0] exp_entry_next;

  // ready and request by any port code, so every index is in range
  wire [(1<<RQ_PORT_W)-1:0] port_ready = {{((1 << RQ_PORT_W) - NP) {1'b0}}, rq_iss_ready};
  wire [(1<<RQ_PORT_W)*N-1:0] port_req = {{((1 << RQ_PORT_W) - NP) * N{1'b0}}, rq_iq_req};

  wire quiet = !rq_flush && rq_ren_kill_vec == {RQ_NUM_CKPT{1'b0}} && rq_rpl_cancel_vec == {VEC_W{1'b0}};

  // oldest request on each port by write order
  reg [NP*N-1:0] oldest;
  reg [NP*N-1:0] younger_grant;
  always @* begin
    for (p = 0; p < NP; p = p + 1)
      for (e = 0; e < N; e = e + 1) begin
        oldest[p*N+e] = rq_iq_req[p*N+e];
        for (x = 0; x < N; x = x + 1)
          if (x != e && rq_iq_req[p*N+x] && older_q[x*N+e]) oldest[p*N+e] = 1'b0;
        younger_grant[p*N+e] = rq_iq_req[p*N+e] && rq_sel_take[e] && !oldest[p*N+e];
      end
  end

  // queued entries older than each entry on its port, and the waits that go on
  reg [N*CNT_W-1:0] ahead;
  reg [N-1:0] waiting;
  always @* begin
    for (e = 0; e < N; e = e + 1) begin
      ahead[e*CNT_W+:CNT_W] = {CNT_W{1'b0}};
      for (x = 0; x < N; x = x + 1)
        if (x != e && older_q[x*N+e] && cand_q[x] && !rq_iq_free_vec[x] &&
            port_q[x*RQ_PORT_W+:RQ_PORT_W] == port_q[e*RQ_PORT_W+:RQ_PORT_W])
          ahead[e*CNT_W+:CNT_W] = ahead[e*CNT_W+:CNT_W] + 1'b1;
      waiting[e] = port_req[port_q[e*RQ_PORT_W+:RQ_PORT_W]*N+e] && port_ready[port_q[e*RQ_PORT_W+:RQ_PORT_W]] &&
          quiet && !rq_sel_take[e];
    end
  end

  // next state
  always @* begin
    older_next = older_q;
    firm_next = firm_q;
    port_next = port_q;
    mask_next = mask_q;
    alive_next = alive_q & ~rq_iq_free_vec;
    for (e = 0; e < N; e = e + 1)
      if (rq_flush || (mask_q[e*RQ_NUM_CKPT+:RQ_NUM_CKPT] & rq_ren_kill_vec) != {RQ_NUM_CKPT{1'b0}}) alive_next[e] = 1'b0;
    cand_next = rq_rpl_cancel_vec != {VEC_W{1'b0}} ? alive_next : (cand_q & alive_next & ~rq_sel_take);

    // waits, taken and killed firm entries
    for (e = 0; e < N; e = e + 1) begin
      wait_next[e*CNT_W+:CNT_W] = waiting[e] ? wait_q[e*CNT_W+:CNT_W] + 1'b1 : {CNT_W{1'b0}};
      start_next[e*CNT_W+:CNT_W] = waiting[e] && wait_q[e*CNT_W+:CNT_W] == {CNT_W{1'b0}} ?
          ahead[e*CNT_W+:CNT_W] : start_q[e*CNT_W+:CNT_W];
      if (rq_sel_take[e] || rq_flush || (mask_q[e*RQ_NUM_CKPT+:RQ_NUM_CKPT] & rq_ren_kill_vec) != {RQ_NUM_CKPT{1'b0}})
        firm_next[e] = 1'b0;
      mask_next[e*RQ_NUM_CKPT+:RQ_NUM_CKPT] = mask_q[e*RQ_NUM_CKPT+:RQ_NUM_CKPT] & ~rq_ren_clear_vec;
    end

    // writes in slot order, each younger than all before it, and a killed
    // op is written as an invalid entry
    for (i = 0; i < RQ_SLOTS; i = i + 1)
      if (rq_stq_wr_valid[i] && !rq_flush) begin
        e = rq_stq_wr_entry[i*ENTRY_W+:ENTRY_W];
        for (x = 0; x < N; x = x + 1) begin
          older_next[x*N+e] = (x != e);
          older_next[e*N+x] = 1'b0;
        end
        firm_next[e] = rq_stq_wr_src_rdy[2*i] && rq_stq_wr_src_rdy[2*i+1] &&
            rq_stq_wr_src_vec[2*i*VEC_W+:2*VEC_W] == {2 * VEC_W{1'b0}} &&
            (rq_stq_wr_mask[i*RQ_NUM_CKPT+:RQ_NUM_CKPT] & rq_ren_kill_vec) == {RQ_NUM_CKPT{1'b0}};
        port_next[e*RQ_PORT_W+:RQ_PORT_W] = rq_stq_wr_port[i*RQ_PORT_W+:RQ_PORT_W];
        mask_next[e*RQ_NUM_CKPT+:RQ_NUM_CKPT] = rq_stq_wr_mask[i*RQ_NUM_CKPT+:RQ_NUM_CKPT];
        alive_next[e] = (rq_stq_wr_mask[i*RQ_NUM_CKPT+:RQ_NUM_CKPT] & rq_ren_kill_vec) == {RQ_NUM_CKPT{1'b0}};
        cand_next[e] = alive_next[e];
      end

    // a grant of the oldest request goes on its port next cycle
    exp_valid_next = {NP{1'b0}};
    exp_entry_next = {NP * ENTRY_W{1'b0}};
    for (p = 0; p < NP; p = p + 1)
      for (e = 0; e < N; e = e + 1)
        if (oldest[p*N+e] && rq_iss_ready[p] && !rq_iq_block[e] && !rq_flush) begin
          exp_valid_next[p] = 1'b1;
          exp_entry_next[p*ENTRY_W+:ENTRY_W] = e;
        end
  end

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      older_q <= {N * N{1'b0}};
      firm_q <= {N{1'b0}};
      port_q <= {N * RQ_PORT_W{1'b0}};
      mask_q <= {N * RQ_NUM_CKPT{1'b0}};
      alive_q <= {N{1'b0}};
      cand_q <= {N{1'b0}};
      wait_q <= {N * CNT_W{1'b0}};
      start_q <= {N * CNT_W{1'b0}};
      exp_valid_q <= {NP{1'b0}};
      exp_entry_q <= {NP * ENTRY_W{1'b0}};
    end else begin
      older_q <= older_next;
      firm_q <= firm_next;
      port_q <= port_next;
      mask_q <= mask_next;
      alive_q <= alive_next;
      cand_q <= cand_next;
      wait_q <= wait_next;
      start_q <= start_next;
      exp_valid_q <= exp_valid_next;
      exp_entry_q <= exp_entry_next;
    end

  // per-cycle checks folded to one bit each
  reg firm_requests;
  reg oldest_taken;
  reg on_port;
  reg req_placed;
  reg order_kept;
  reg wait_fits;
  reg within_bound;
  always @* begin
    firm_requests = 1'b1;
    req_placed = 1'b1;
    for (e = 0; e < N; e = e + 1) begin
      if (firm_q[e] && (rq_iq_free_vec[e] || !port_req[port_q[e*RQ_PORT_W+:RQ_PORT_W]*N+e])) firm_requests = 1'b0;
      for (p = 0; p < NP; p = p + 1)
        if (rq_iq_req[p*N+e] && (rq_iq_free_vec[e] || !cand_q[e] || port_q[e*RQ_PORT_W+:RQ_PORT_W] != p))
          req_placed = 1'b0;
    end
  end

  always @* begin
    oldest_taken = 1'b1;
    on_port = 1'b1;
    for (p = 0; p < NP; p = p + 1) begin
      for (e = 0; e < N; e = e + 1) begin
        if (oldest[p*N+e] && rq_iss_ready[p] && !rq_iq_block[e] && !rq_flush && !rq_sel_take[e]) oldest_taken = 1'b0;
        if (younger_grant[p*N+e]) oldest_taken = 1'b0;
      end
      if (rq_sel_is_valid[p] != exp_valid_q[p]) on_port = 1'b0;
      if (exp_valid_q[p] && rq_sel_is_entry[p*ENTRY_W+:ENTRY_W] != exp_entry_q[p*ENTRY_W+:ENTRY_W]) on_port = 1'b0;
    end
  end

  // Write order among live entries is strict, total and transitive, so each
  // port has one oldest request. Transitivity is checked row against row: an
  // entry older than another is older than all that one is older than.
  always @* begin
    order_kept = (cand_q & ~alive_q) == {N{1'b0}};
    for (x = 0; x < N; x = x + 1) begin
      if (older_q[x*N+x]) order_kept = 1'b0;
      for (e = 0; e < N; e = e + 1)
        if (x != e) begin
          if (older_q[x*N+e] && older_q[e*N+x]) order_kept = 1'b0;
          if (alive_q[x] && alive_q[e] && !older_q[x*N+e] && !older_q[e*N+x]) order_kept = 1'b0;
          if (alive_q[x] && alive_q[e] && older_q[x*N+e] && (older_q[e*N+:N] & alive_q & ~older_q[x*N+:N]) != {N{1'b0}})
            order_kept = 1'b0;
        end
    end
  end

  always @* begin
    wait_fits = 1'b1;
    within_bound = 1'b1;
    for (e = 0; e < N; e = e + 1)
      if (wait_q[e*CNT_W+:CNT_W] != {CNT_W{1'b0}}) begin
        if (start_q[e*CNT_W+:CNT_W] >= N ||
            {1'b0, wait_q[e*CNT_W+:CNT_W]} + {1'b0, ahead[e*CNT_W+:CNT_W]} > {1'b0, start_q[e*CNT_W+:CNT_W]})
          wait_fits = 1'b0;
        if (wait_q[e*CNT_W+:CNT_W] >= N) within_bound = 1'b0;
      end
  end

  // an entry at the end of the longest wait the bound allows
  reg longest;
  always @* begin
    longest = 1'b0;
    for (e = 0; e < N; e = e + 1) if (wait_q[e*CNT_W+:CNT_W] == N - 1) longest = 1'b1;
  end

  firm_request :
  assert property (@(posedge clk) disable iff (!rst_n) firm_requests);
  oldest_grant :
  assert property (@(posedge clk) disable iff (!rst_n) oldest_taken);
  quiet_unblocked :
  assert property (@(posedge clk) disable iff (!rst_n) !quiet || rq_iq_block == {N{1'b0}});
  grant_on_port :
  assert property (@(posedge clk) disable iff (!rst_n) on_port);
  req_valid :
  assert property (@(posedge clk) disable iff (!rst_n) req_placed);
  age_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_kept);
  wait_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) wait_fits);
  wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) within_bound);
  longest_wait :
  cover property (@(posedge clk) disable iff (!rst_n) longest);

endmodule
