// Pick and age-matrix invariants, bound into every rq_sel
module rq_sel_chk #(
    parameter int NUM_ENTRIES = 64,
    parameter int ENTRY_W = 6
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] rq_stq_wr_valid,
    input logic [4*ENTRY_W-1:0] rq_stq_wr_entry,
    input logic [6*NUM_ENTRIES-1:0] rq_iq_req,
    input logic [6*NUM_ENTRIES-1:0] rq_sel_grant,
    input logic [NUM_ENTRIES-1:0] rq_sel_take,
    input logic [5:0] rq_iss_ready,
    input logic [NUM_ENTRIES*NUM_ENTRIES-1:0] rq_sel_older
);

  localparam int NUM_PORTS = 6;
  localparam int SLOTS = 4;

  // per port: one-hot, granted only on request, oldest of the requests
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    wire [NUM_ENTRIES-1:0] req = rq_iq_req[p*NUM_ENTRIES+:NUM_ENTRIES];
    wire [NUM_ENTRIES-1:0] grant = rq_sel_grant[p*NUM_ENTRIES+:NUM_ENTRIES];
    logic older_req;

    always_comb begin
      older_req = 1'b0;
      for (int e = 0; e < NUM_ENTRIES; e++) begin
        if (grant[e]) older_req |= |(req & rq_sel_older[e*NUM_ENTRIES+:NUM_ENTRIES]);
      end
    end

    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
    else $error("rq_sel: port %0d grants %h", p, $sampled(grant));

    a_grant_has_req :
    assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
    else $error("rq_sel: port %0d grant without request", p);

    a_req_gets_grant :
    assert property (@(posedge clk) disable iff (!rst_n) |req |-> |grant)
    else $error("rq_sel: port %0d has requests but no grant", p);

    a_grant_oldest :
    assert property (@(posedge clk) disable iff (!rst_n) !older_req)
    else $error("rq_sel: port %0d granted past an older request", p);

    a_take_ready :
    assert property (@(posedge clk) disable iff (!rst_n) |(rq_sel_take & grant) |-> rq_iss_ready[p])
    else $error("rq_sel: port %0d took an entry while not ready", p);

    for (genvar q = p + 1; q < NUM_PORTS; q++) begin : g_other
      a_ports_disjoint :
      assert property (@(posedge clk) disable iff (!rst_n)
          (grant & rq_sel_grant[q*NUM_ENTRIES+:NUM_ENTRIES]) == '0)
      else $error("rq_sel: ports %0d and %0d grant the same entry", p, q);
    end
  end

  a_take_granted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rq_sel_take & ~(rq_sel_grant[0*NUM_ENTRIES+:NUM_ENTRIES] |
                       rq_sel_grant[1*NUM_ENTRIES+:NUM_ENTRIES] |
                       rq_sel_grant[2*NUM_ENTRIES+:NUM_ENTRIES] |
                       rq_sel_grant[3*NUM_ENTRIES+:NUM_ENTRIES] |
                       rq_sel_grant[4*NUM_ENTRIES+:NUM_ENTRIES] |
                       rq_sel_grant[5*NUM_ENTRIES+:NUM_ENTRIES])) == '0)
  else $error("rq_sel: take without grant");

  // antisymmetry over every pair, and an empty diagonal
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_row
    a_self_not_older :
    assert property (@(posedge clk) disable iff (!rst_n) !rq_sel_older[i*NUM_ENTRIES+i])
    else $error("rq_sel: entry %0d is older than itself", i);

    for (genvar j = i + 1; j < NUM_ENTRIES; j++) begin : g_col
      a_antisymmetric :
      assert property (@(posedge clk) disable iff (!rst_n)
          rq_sel_older[i*NUM_ENTRIES+j] != rq_sel_older[j*NUM_ENTRIES+i])
      else $error("rq_sel: entries %0d and %0d disagree on age", i, j);
    end
  end

  // a written entry is younger than every other entry, and younger than the
  // older slots of its own bundle
  logic [SLOTS-1:0] wr_valid_q;
  logic [SLOTS*ENTRY_W-1:0] wr_entry_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= '0;
      wr_entry_q <= '0;
    end else begin
      wr_valid_q <= rq_stq_wr_valid;
      wr_entry_q <= rq_stq_wr_entry;
    end
  end

  for (genvar k = 0; k < SLOTS; k++) begin : g_slot
    logic [NUM_ENTRIES-1:0] expect_row;
    wire [ENTRY_W-1:0] entry = wr_entry_q[k*ENTRY_W+:ENTRY_W];

    always_comb begin
      expect_row = '1;
      expect_row[entry] = 1'b0;
      for (int y = k + 1; y < SLOTS; y++) begin
        if (wr_valid_q[y]) expect_row[wr_entry_q[y*ENTRY_W+:ENTRY_W]] = 1'b0;
      end
    end

    a_write_youngest :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid_q[k] |-> rq_sel_older[entry*NUM_ENTRIES+:NUM_ENTRIES] == expect_row)
    else $error("rq_sel: slot %0d entry %0d not written as the youngest", k, $sampled(entry));
  end

endmodule

bind rq_sel rq_sel_chk #(
    .NUM_ENTRIES(NUM_ENTRIES),
    .ENTRY_W(ENTRY_W)
) u_rq_sel_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_stq_wr_valid(rq_stq_wr_valid),
    .rq_stq_wr_entry(rq_stq_wr_entry),
    .rq_iq_req(rq_iq_req),
    .rq_sel_grant(rq_sel_grant),
    .rq_sel_take(rq_sel_take),
    .rq_iss_ready(rq_iss_ready),
    .rq_sel_older(u_age.rq_sel_older)
);
