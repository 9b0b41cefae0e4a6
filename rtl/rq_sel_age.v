// Age matrix and the oldest-ready pick of every port. We keep one bit per
// pair of entries (the lower-numbered entry is older when set) and mirror it
// into a full older-than matrix for the pick. A written entry becomes younger
// than everything else, and slots written together follow their slot order.
module rq_sel_age #(
    parameter NUM_ENTRIES = 64
) (
    clk,
    rst_n,
    rq_stq_wr_hot,
    rq_iq_req,
    rq_sel_grant
);

  `include "rq_defs.vh"

  localparam NUM_PAIRS = NUM_ENTRIES * (NUM_ENTRIES - 1) / 2;

  input wire clk;
  input wire rst_n;
  input wire [RQ_SLOTS*NUM_ENTRIES-1:0] rq_stq_wr_hot;
  input wire [RQ_NUM_PORTS*NUM_ENTRIES-1:0] rq_iq_req;
  output wire [RQ_NUM_PORTS*NUM_ENTRIES-1:0] rq_sel_grant;

  reg [NUM_PAIRS-1:0] rq_sel_pair_q;
  wire [NUM_PAIRS-1:0] rq_sel_pair_d;
  wire [NUM_PAIRS-1:0] rq_sel_pair_we;

  // row e, column j: entry j is older than entry e
  wire [NUM_ENTRIES*NUM_ENTRIES-1:0] rq_sel_older;

  wire [RQ_SLOTS*NUM_ENTRIES-1:0] rq_sel_wr_dec = rq_stq_wr_hot;
  reg [NUM_ENTRIES-1:0] rq_sel_wr_en;
  reg [NUM_ENTRIES*RQ_SLOT_W-1:0] rq_sel_wr_slot;

  genvar i;
  genvar j;
  genvar p;

  // written entries and their slots
  integer n;
  integer s;
  always @(*) begin
    rq_sel_wr_en   = {NUM_ENTRIES{1'b0}};
    rq_sel_wr_slot = {NUM_ENTRIES * RQ_SLOT_W{1'b0}};
    for (s = 0; s < RQ_SLOTS; s = s + 1) begin
      for (n = 0; n < NUM_ENTRIES; n = n + 1) begin
        if (rq_sel_wr_dec[s*NUM_ENTRIES+n]) begin
          rq_sel_wr_en[n] = 1'b1;
          rq_sel_wr_slot[n*RQ_SLOT_W+:RQ_SLOT_W] = s[RQ_SLOT_W-1:0];
        end
      end
    end
  end

  // pair update and the full matrix
  generate
    for (i = 0; i < NUM_ENTRIES; i = i + 1) begin : g_row
      assign rq_sel_older[i*NUM_ENTRIES+i] = 1'b0;
      for (j = i + 1; j < NUM_ENTRIES; j = j + 1) begin : g_col
        localparam PAIR = i * NUM_ENTRIES - i * (i + 1) / 2 + (j - i - 1);
        wire both = rq_sel_wr_en[i] & rq_sel_wr_en[j];
        wire i_first = rq_sel_wr_slot[i*RQ_SLOT_W+:RQ_SLOT_W] < rq_sel_wr_slot[j*RQ_SLOT_W+:RQ_SLOT_W];

        assign rq_sel_pair_we[PAIR] = rq_sel_wr_en[i] | rq_sel_wr_en[j];
        assign rq_sel_pair_d[PAIR] = both ? i_first : rq_sel_wr_en[j];

        assign rq_sel_older[j*NUM_ENTRIES+i] = rq_sel_pair_q[PAIR];
        assign rq_sel_older[i*NUM_ENTRIES+j] = ~rq_sel_pair_q[PAIR];
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_sel_pair_q <= {NUM_PAIRS{1'b0}};
    end else begin
      rq_sel_pair_q <= (rq_sel_pair_we & rq_sel_pair_d) | (~rq_sel_pair_we & rq_sel_pair_q);
    end
  end

  // oldest request per port
  generate
    for (p = 0; p < RQ_NUM_PORTS; p = p + 1) begin : g_port
      wire [NUM_ENTRIES-1:0] req = rq_iq_req[p*NUM_ENTRIES+:NUM_ENTRIES];
      for (i = 0; i < NUM_ENTRIES; i = i + 1) begin : g_pick
        assign rq_sel_grant[p*NUM_ENTRIES+i] =
            req[i] & ~|(req & rq_sel_older[i*NUM_ENTRIES+:NUM_ENTRIES]);
      end
    end
  endgenerate

endmodule
