// Fetch unit and instruction queue with a free FTQ, cache and fix bus
module fe_progress_fetch_harness #(
    parameter PC_W = 12,
    parameter FTQ_ENTRIES = 4,
    parameter IBUF_ENTRIES = 8
) (
    input wire clk,
    input wire fetch_want,
    input wire [$clog2(FTQ_ENTRIES)-1:0] fetch_pick,
    input wire hit,
    input wire miss,
    input wire nack,
    input wire fix_want,
    input wire fix_early,
    input wire rq_fe_dec_ready,
    input wire [PC_W-3:0] rq_ftq_f2_start,
    input wire [1:0] rq_ftq_f2_end,
    input wire rq_fe_ic_refill_valid,
    input wire [PC_W-7:0] rq_fe_ic_refill_line
);

  `include "rq_fe_defs.vh"

  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam CNT_W = $clog2(IBUF_ENTRIES + 1);

  // reset in the first cycle only
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started;

  wire rq_ftq_fetch_adv;
  wire rq_ftq_fetch_rewind;
  wire [ID_W-1:0] rq_ftq_fetch_rewind_id;
  wire rq_fe_ic_req_valid;
  wire [PC_W-5:0] rq_fe_ic_req_addr;
  wire [2:0] rq_ifu_ib_count;
  wire [CNT_W-1:0] rq_ibuf_count;
  wire rq_bpu_fix_valid = fix_want;
  wire rq_ibuf_clear = fix_want && !fix_early;

  // A block stays at the fetch pointer until fetch steps past it or a rewind
  // or fix moves the pointer. A rewind puts the named block there.
  reg fetch_held;
  reg [ID_W-1:0] fetch_id_q;
  reg rewound;
  reg [ID_W-1:0] rewound_id;
  reg stepped;

  wire rq_ftq_fetch_valid = fetch_held || rewound || fetch_want;
  wire [ID_W-1:0] rq_ftq_fetch_id = fetch_held ? fetch_id_q : rewound ? rewound_id :
      stepped ? fetch_id_q + 1'b1 : fetch_pick;

  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      fetch_held <= 1'b0;
      fetch_id_q <= {ID_W{1'b0}};
      rewound <= 1'b0;
      rewound_id <= {ID_W{1'b0}};
      stepped <= 1'b0;
    end else begin
      fetch_held <= rq_ftq_fetch_valid && !rq_ftq_fetch_adv && !rq_ftq_fetch_rewind && !rq_bpu_fix_valid;
      fetch_id_q <= rq_ftq_fetch_id;
      rewound <= rq_ftq_fetch_rewind && !rq_bpu_fix_valid;
      rewound_id <= rq_ftq_fetch_rewind_id;
      stepped <= rq_ftq_fetch_adv && !rq_bpu_fix_valid;
    end

  // The cache answers each request in the next cycle, with exactly one of
  // hit, miss, nack and error.
  reg asked;
  reg [PC_W-5:0] asked_chunk;
  always @(posedge clk or negedge rst_n)
    if (!rst_n) begin
      asked <= 1'b0;
      asked_chunk <= {(PC_W - 4) {1'b0}};
    end else begin
      asked <= rq_fe_ic_req_valid;
      asked_chunk <= rq_fe_ic_req_addr;
    end

  wire rq_fe_ic_rsp_hit = asked && hit;
  wire rq_fe_ic_rsp_miss = asked && !hit && miss;
  wire rq_fe_ic_rsp_nack = asked && !hit && !miss && nack;
  wire rq_fe_ic_rsp_error = asked && !hit && !miss && !nack;

  // An FTQ entry never ends before its start slot, and the block in F2 is
  // the one whose chunk was asked for.
  always @* begin
    assume (rq_ftq_f2_end >= rq_ftq_f2_start[1:0]);
    assume (!asked || rq_ftq_f2_start[PC_W-3:2] == asked_chunk);
  end

  // Every other input is left open, so the prediction fields, the P1 block,
  // out-of-range flags, refills and the cache data are free in every cycle.
  rq_fe_ifu #(
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .IBUF_ENTRIES(IBUF_ENTRIES),
      .PC_W(PC_W)
  ) u_ifu (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ftq_fetch_valid(rq_ftq_fetch_valid),
      .rq_ftq_fetch_id(rq_ftq_fetch_id),
      .rq_ftq_fetch_adv(rq_ftq_fetch_adv),
      .rq_ftq_fetch_rewind(rq_ftq_fetch_rewind),
      .rq_ftq_fetch_rewind_id(rq_ftq_fetch_rewind_id),
      .rq_fe_ic_req_valid(rq_fe_ic_req_valid),
      .rq_fe_ic_req_addr(rq_fe_ic_req_addr),
      .rq_fe_ic_rsp_hit(rq_fe_ic_rsp_hit),
      .rq_fe_ic_rsp_miss(rq_fe_ic_rsp_miss),
      .rq_fe_ic_rsp_nack(rq_fe_ic_rsp_nack),
      .rq_fe_ic_rsp_error(rq_fe_ic_rsp_error),
      .rq_fe_ic_refill_valid(rq_fe_ic_refill_valid),
      .rq_fe_ic_refill_line(rq_fe_ic_refill_line),
      .rq_ftq_f2_start(rq_ftq_f2_start),
      .rq_ftq_f2_end(rq_ftq_f2_end),
      .rq_bpu_fix_valid(rq_bpu_fix_valid),
      .rq_ibuf_count(rq_ibuf_count),
      .rq_ifu_ib_count(rq_ifu_ib_count)
  );

  rq_fe_ibuf #(
      .IBUF_ENTRIES(IBUF_ENTRIES),
      .FTQ_ENTRIES(FTQ_ENTRIES),
      .PC_W(PC_W)
  ) u_ibuf (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ifu_ib_count(rq_ifu_ib_count),
      .rq_ibuf_clear(rq_ibuf_clear),
      .rq_ibuf_walk_active(1'b0),
      .rq_ibuf_count(rq_ibuf_count),
      .rq_fe_dec_ready(rq_fe_dec_ready)
  );

  rq_fe_progress_fetch_chk #(
      .PC_W(PC_W)
  ) u_fetch_chk (
      .clk(clk),
      .rst_n(rst_n),
      .rq_ftq_fetch_valid(rq_ftq_fetch_valid),
      .rq_ftq_fetch_adv(rq_ftq_fetch_adv),
      .rq_ftq_fetch_rewind(rq_ftq_fetch_rewind),
      .rq_bpu_fix_valid(rq_bpu_fix_valid),
      .rq_fe_ic_req_valid(rq_fe_ic_req_valid),
      .rq_fe_ic_req_addr(rq_fe_ic_req_addr),
      .rq_fe_ic_rsp_miss(rq_fe_ic_rsp_miss),
      .rq_fe_ic_rsp_error(rq_fe_ic_rsp_error),
      .rq_fe_ic_refill_valid(rq_fe_ic_refill_valid),
      .rq_fe_ic_refill_line(rq_fe_ic_refill_line),
      .rq_fe_dec_ready(rq_fe_dec_ready),
      .rq_ifu_stop(u_ifu.rq_ifu_stop_q),
      .rq_ifu_oor_held(u_ifu.rq_ifu_oor_held_f1)
  );

endmodule
