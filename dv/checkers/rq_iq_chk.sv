// Queue entry invariants, bound into every rq_iq
module rq_iq_chk #(
    parameter int NUM_ENTRIES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic rq_flush,
    input logic [15:0] rq_ren_kill_vec,
    input logic [3:0] rq_stq_wr_valid,
    input logic [4*$clog2(NUM_ENTRIES)-1:0] rq_stq_wr_entry,
    input logic [4*16-1:0] rq_stq_wr_mask,
    input logic [7:0] rq_sel_wk_valid,
    input logic [8*7-1:0] rq_sel_wk_tag,
    input logic [3:0] rq_sel_ewk_valid,
    input logic [4*7-1:0] rq_sel_ewk_tag,
    input logic [6*NUM_ENTRIES-1:0] rq_iq_req,
    input logic [NUM_ENTRIES-1:0] rq_iq_valid_q,
    input logic [NUM_ENTRIES-1:0] rq_iq_issued_q,
    input logic [2*NUM_ENTRIES-1:0] rq_iq_src_rdy_q,
    input logic [2*NUM_ENTRIES-1:0] rq_iq_src_pending,
    input logic [16*NUM_ENTRIES-1:0] rq_iq_src_match,
    input logic [2*7*NUM_ENTRIES-1:0] rq_iq_src_tag_q
);

  localparam int TAG_W = 7;
  localparam int NUM_BUSES = 8;
  localparam int NUM_PORTS = 6;

  localparam int ENTRY_W = $clog2(NUM_ENTRIES);

  // a write lands as valid unless this cycle's kill or flush removes the op
  // $past takes the port slices, not wires declared in the loop. Verilator
  // 5.052 gives every copy of the loop the $past of the first copy's wire.
  for (genvar k = 0; k < 4; k++) begin : g_write
    a_write_lands :
    assert property (@(posedge clk) disable iff (!rst_n)
        rq_stq_wr_valid[k] |=> rq_iq_valid_q[$past(rq_stq_wr_entry[k*ENTRY_W+:ENTRY_W])] ==
        !$past(|(rq_stq_wr_mask[k*16+:16] & rq_ren_kill_vec) || rq_flush))
    else
      $error("rq_iq: slot %0d write into entry %0d has the wrong valid", k,
             $past(rq_stq_wr_entry[k*ENTRY_W+:ENTRY_W]));
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_issued_no_req :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rq_iq_req[p*NUM_ENTRIES+:NUM_ENTRIES] & (rq_iq_issued_q | ~rq_iq_valid_q)) == '0)
    else $error("rq_iq: port %0d request from an issued or empty entry", p);
  end

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    logic requests;
    always_comb begin
      requests = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) requests |= rq_iq_req[p*NUM_ENTRIES+e];
    end

    for (genvar s = 0; s < 2; s++) begin : g_src
      localparam int I = 2 * e + s;
      wire [TAG_W-1:0] tag = rq_iq_src_tag_q[I*TAG_W+:TAG_W];
      logic [NUM_BUSES-1:0] full_match;
      logic woken;

      // full 7-bit compare against every effective and early bus
      always_comb begin
        woken = 1'b0;
        for (int b = 0; b < NUM_BUSES; b++) begin
          woken |= rq_sel_wk_valid[b] && rq_sel_wk_tag[b*TAG_W+:TAG_W] == tag;
        end
        for (int b = 0; b < 4; b++) begin
          full_match[b]   = rq_sel_wk_valid[b] && rq_sel_wk_tag[b*TAG_W+:TAG_W] == tag;
          full_match[4+b] = rq_sel_ewk_valid[b] && rq_sel_ewk_tag[b*TAG_W+:TAG_W] == tag;
        end
      end

      a_ready_before_req :
      assert property (@(posedge clk) disable iff (!rst_n)
          requests |-> (rq_iq_src_rdy_q[I] || woken))
      else $error("rq_iq: entry %0d requests with source %0d (tag %0d) not ready", e, s, tag);

      a_partitioned_match :
      assert property (@(posedge clk) disable iff (!rst_n)
          (rq_iq_valid_q[e] && rq_iq_src_pending[I]) |->
          rq_iq_src_match[I*NUM_BUSES+:NUM_BUSES] == full_match)
      else
        $error(
            "rq_iq: entry %0d source %0d (tag %0d) matched %b, full compare %b",
            e,
            s,
            tag,
            $sampled(
                rq_iq_src_match[I*NUM_BUSES+:NUM_BUSES]
            ),
            $sampled(
                full_match
            )
        );
    end
  end

endmodule

bind rq_iq rq_iq_chk #(
    .NUM_ENTRIES(NUM_ENTRIES)
) u_rq_iq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_flush(rq_flush),
    .rq_ren_kill_vec(rq_ren_kill_vec),
    .rq_stq_wr_valid(rq_stq_wr_valid),
    .rq_stq_wr_entry(rq_stq_wr_entry),
    .rq_stq_wr_mask(rq_stq_wr_mask),
    .rq_sel_wk_valid(rq_sel_wk_valid),
    .rq_sel_wk_tag(rq_sel_wk_tag),
    .rq_sel_ewk_valid(rq_sel_ewk_valid),
    .rq_sel_ewk_tag(rq_sel_ewk_tag),
    .rq_iq_req(rq_iq_req),
    .rq_iq_valid_q(rq_iq_valid_q),
    .rq_iq_issued_q(rq_iq_issued_q),
    .rq_iq_src_rdy_q(rq_iq_src_rdy_q),
    .rq_iq_src_pending(rq_iq_src_pending),
    .rq_iq_src_match(rq_iq_src_match),
    .rq_iq_src_tag_q(rq_iq_src_tag_q)
);
