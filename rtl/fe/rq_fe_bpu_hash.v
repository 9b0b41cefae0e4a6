// Array indices and tags of one fetch block, from its chunk address and index history
module rq_fe_bpu_hash (
    rq_hash_chunk,
    rq_hash_hist,
    rq_hash_idx0,
    rq_hash_idx,
    rq_hash_tag,
    rq_hash_btb_idx,
    rq_hash_btb_tag
);

  `include "rq_fe_defs.vh"
  `include "rq_fe_hash.vh"

  parameter PC_W = 40;
  parameter T0_ROWS = 1024;
  parameter TAGE_ROWS = 256;
  parameter BTB_SETS = 256;

  localparam CHUNK_W = PC_W - RQ_FE_CHUNK_OFF_W;
  localparam HASH_CHUNK_W = 48;
  localparam N0 = $clog2(T0_ROWS);
  localparam NT = $clog2(TAGE_ROWS);
  localparam NS = $clog2(BTB_SETS);
  localparam TABLES = RQ_FE_TAGE_TABLES;
  localparam HIST_W = RQ_FE_HIST_W;
  localparam TAGS_W = RQ_FE_TAGS_W;
  localparam BTB_TAG_W = RQ_FE_BTB_TAG_W;

  // tag fields
  localparam T1_LSB = 0;
  localparam T2_LSB = T1_LSB + RQ_FE_T1_TAG_W;
  localparam T3_LSB = T2_LSB + RQ_FE_T2_TAG_W;
  localparam T4_LSB = T3_LSB + RQ_FE_T3_TAG_W;

  input wire [CHUNK_W-1:0] rq_hash_chunk;
  input wire [HIST_W-1:0] rq_hash_hist;
  output wire [N0-1:0] rq_hash_idx0;
  output wire [TABLES*NT-1:0] rq_hash_idx;
  output wire [TAGS_W-1:0] rq_hash_tag;
  output wire [NS-1:0] rq_hash_btb_idx;
  output wire [BTB_TAG_W-1:0] rq_hash_btb_tag;

  wire [HASH_CHUNK_W-1:0] rq_hash_c = {{(HASH_CHUNK_W - CHUNK_W) {1'b0}}, rq_hash_chunk};

  // The hash functions return 16 bits, of which the geometry uses the low ones.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] rq_hash_t0_full = rq_fe_t0_index(rq_hash_c, N0);
  wire [15:0] rq_hash_t1_full = rq_fe_tage_index(rq_hash_c, rq_hash_hist, RQ_FE_T1_HIST, NT);
  wire [15:0] rq_hash_t2_full = rq_fe_tage_index(rq_hash_c, rq_hash_hist, RQ_FE_T2_HIST, NT);
  wire [15:0] rq_hash_t3_full = rq_fe_tage_index(rq_hash_c, rq_hash_hist, RQ_FE_T3_HIST, NT);
  wire [15:0] rq_hash_t4_full = rq_fe_tage_index(rq_hash_c, rq_hash_hist, RQ_FE_T4_HIST, NT);
  wire [15:0] rq_hash_tag1_full = rq_fe_tage_tag(
      rq_hash_c, rq_hash_hist, RQ_FE_T1_HIST, RQ_FE_T1_TAG_W
  );
  wire [15:0] rq_hash_tag2_full = rq_fe_tage_tag(
      rq_hash_c, rq_hash_hist, RQ_FE_T2_HIST, RQ_FE_T2_TAG_W
  );
  wire [15:0] rq_hash_tag3_full = rq_fe_tage_tag(
      rq_hash_c, rq_hash_hist, RQ_FE_T3_HIST, RQ_FE_T3_TAG_W
  );
  wire [15:0] rq_hash_tag4_full = rq_fe_tage_tag(
      rq_hash_c, rq_hash_hist, RQ_FE_T4_HIST, RQ_FE_T4_TAG_W
  );
  wire [15:0] rq_hash_set_full = rq_fe_btb_index(rq_hash_c, NS);
  wire [15:0] rq_hash_btag_full = rq_fe_btb_tag(rq_hash_c, NS);
  /* verilator lint_on UNUSEDSIGNAL */

  // TAGE rows and tags
  assign rq_hash_idx0 = rq_hash_t0_full[N0-1:0];
  assign rq_hash_idx = {
    rq_hash_t4_full[NT-1:0],
    rq_hash_t3_full[NT-1:0],
    rq_hash_t2_full[NT-1:0],
    rq_hash_t1_full[NT-1:0]
  };
  assign rq_hash_tag[T1_LSB+:RQ_FE_T1_TAG_W] = rq_hash_tag1_full[RQ_FE_T1_TAG_W-1:0];
  assign rq_hash_tag[T2_LSB+:RQ_FE_T2_TAG_W] = rq_hash_tag2_full[RQ_FE_T2_TAG_W-1:0];
  assign rq_hash_tag[T3_LSB+:RQ_FE_T3_TAG_W] = rq_hash_tag3_full[RQ_FE_T3_TAG_W-1:0];
  assign rq_hash_tag[T4_LSB+:RQ_FE_T4_TAG_W] = rq_hash_tag4_full[RQ_FE_T4_TAG_W-1:0];

  // BTB set and tag
  assign rq_hash_btb_idx = rq_hash_set_full[NS-1:0];
  assign rq_hash_btb_tag = rq_hash_btag_full[BTB_TAG_W-1:0];

endmodule
