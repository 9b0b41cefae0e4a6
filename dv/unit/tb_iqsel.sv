// Issue queue and select unit testbench
`timescale 1ns / 1ps

module tb_iqsel;

  `include "rq_defs.vh"

  parameter SPLIT = 0;

  localparam N = RQ_NUM_ENTRIES;
  localparam EW = RQ_ENTRY_W;
  localparam TW = RQ_TAG_W;
  localparam VW = RQ_NUM_SHADOW;
  localparam NP = RQ_NUM_PORTS;
  localparam NT = RQ_NUM_PREGS;

  // tags from here up are never handed out and stay ready
  localparam FIRM_BASE = 112;

  typedef bit [RQ_NUM_CKPT-1:0] mask_t;
  typedef bit [VW-1:0] vec_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // driven as rq_ren, rq_stq, rq_rpl and the execution units would
  logic rq_flush;
  logic [RQ_NUM_CKPT-1:0] rq_ren_kill_vec;
  logic [RQ_NUM_CKPT-1:0] rq_ren_clear_vec;
  logic [VW-1:0] rq_rpl_cancel_vec;
  logic [VW-1:0] rq_rpl_confirm_vec;
  logic [1:0] rq_rpl_slot;
  logic [RQ_SLOTS-1:0] rq_stq_wr_valid;
  logic [RQ_SLOTS*EW-1:0] rq_stq_wr_entry;
  logic [RQ_SLOTS*RQ_PORT_W-1:0] rq_stq_wr_port;
  logic [RQ_SLOTS*RQ_CLASS_W-1:0] rq_stq_wr_class;
  logic [2*RQ_SLOTS*TW-1:0] rq_stq_wr_src_tag;
  logic [2*RQ_SLOTS-1:0] rq_stq_wr_src_rdy;
  logic [2*RQ_SLOTS*VW-1:0] rq_stq_wr_src_vec;
  logic [2*RQ_SLOTS*RQ_NUM_LATE_BUSES-1:0] rq_stq_wr_src_ematch;
  logic [RQ_SLOTS*TW-1:0] rq_stq_wr_dst_tag;
  logic [RQ_SLOTS*RQ_NUM_CKPT-1:0] rq_stq_wr_mask;
  logic [RQ_SLOTS*RQ_CKPT_W-1:0] rq_stq_wr_ckpt;
  logic [RQ_SLOTS*RQ_PAYLOAD_W-1:0] rq_stq_wr_payload;
  logic [NP-1:0] rq_iss_ready;
  logic rq_div_wb_valid;
  logic [TW-1:0] rq_div_wb_tag;
  logic rq_refill_valid;
  logic [TW-1:0] rq_refill_tag;

  // between the two units
  wire [RQ_NUM_BUSES-1:0] rq_sel_wk_valid;
  wire [RQ_NUM_BUSES*TW-1:0] rq_sel_wk_tag;
  wire [RQ_NUM_BUSES*VW-1:0] rq_sel_wk_vec;
  wire [RQ_NUM_LATE_BUSES-1:0] rq_sel_ewk_valid;
  wire [RQ_NUM_LATE_BUSES*TW-1:0] rq_sel_ewk_tag;
  wire [N-1:0] rq_iq_free_vec;
  wire [NP*RQ_CNT_W-1:0] rq_iq_port_cnt;
  wire [NP*N-1:0] rq_iq_req;
  wire [N-1:0] rq_iq_block;
  wire [N-1:0] rq_sel_take;
  wire [NP-1:0] rq_sel_is_valid;
  wire [NP*EW-1:0] rq_sel_is_entry;
  wire [NP*VW-1:0] rq_sel_is_vec;
  wire [NP*RQ_CLASS_W-1:0] rq_iq_is_class;
  wire [NP*TW-1:0] rq_iq_is_rd_tag;
  wire [NP*TW-1:0] rq_iq_is_rs1_tag;
  wire [NP*TW-1:0] rq_iq_is_rs2_tag;
  wire [NP*RQ_NUM_CKPT-1:0] rq_iq_is_mask;
  wire [NP*RQ_CKPT_W-1:0] rq_iq_is_ckpt;
  wire [NP*RQ_PAYLOAD_W-1:0] rq_iq_is_payload;
  wire [NP-1:0] rq_evt_issued;

  rq_iqsel #(
      .NUM_ENTRIES(N),
      .SPLIT(SPLIT),
      .R5_SIZE(RQ_R5_SIZE),
      .R6_SIZE(RQ_R6_SIZE)
  ) u_iqsel (
      .clk(clk),
      .rst_n(rst_n),
      .rq_flush(rq_flush),
      .rq_ren_kill_vec(rq_ren_kill_vec),
      .rq_ren_clear_vec(rq_ren_clear_vec),
      .rq_rpl_cancel_vec(rq_rpl_cancel_vec),
      .rq_rpl_confirm_vec(rq_rpl_confirm_vec),
      .rq_rpl_slot(rq_rpl_slot),
      .rq_stq_wr_valid(rq_stq_wr_valid),
      .rq_stq_wr_entry(rq_stq_wr_entry),
      .rq_stq_wr_hot({
        N'(rq_stq_wr_valid[3]) << rq_stq_wr_entry[3*EW+:EW],
        N'(rq_stq_wr_valid[2]) << rq_stq_wr_entry[2*EW+:EW],
        N'(rq_stq_wr_valid[1]) << rq_stq_wr_entry[1*EW+:EW],
        N'(rq_stq_wr_valid[0]) << rq_stq_wr_entry[0*EW+:EW]
      }),
      .rq_stq_wr_port(rq_stq_wr_port),
      .rq_stq_wr_class(rq_stq_wr_class),
      .rq_stq_wr_src_tag(rq_stq_wr_src_tag),
      .rq_stq_wr_src_rdy(rq_stq_wr_src_rdy),
      .rq_stq_wr_src_vec(rq_stq_wr_src_vec),
      .rq_stq_wr_src_ematch(rq_stq_wr_src_ematch),
      .rq_stq_wr_dst_tag(rq_stq_wr_dst_tag),
      .rq_stq_wr_mask(rq_stq_wr_mask),
      .rq_stq_wr_ckpt(rq_stq_wr_ckpt),
      .rq_stq_wr_payload(rq_stq_wr_payload),
      .rq_iss_ready(rq_iss_ready),
      .rq_div_wb_valid(rq_div_wb_valid),
      .rq_div_wb_tag(rq_div_wb_tag),
      .rq_refill_valid(rq_refill_valid),
      .rq_refill_tag(rq_refill_tag),
      .rq_iq_free_vec(rq_iq_free_vec),
      .rq_iq_port_cnt(rq_iq_port_cnt),
      .rq_sel_is_valid(rq_sel_is_valid),
      .rq_sel_is_vec(rq_sel_is_vec),
      .rq_iq_is_class(rq_iq_is_class),
      .rq_iq_is_rd_tag(rq_iq_is_rd_tag),
      .rq_iq_is_rs1_tag(rq_iq_is_rs1_tag),
      .rq_iq_is_rs2_tag(rq_iq_is_rs2_tag),
      .rq_iq_is_mask(rq_iq_is_mask),
      .rq_iq_is_ckpt(rq_iq_is_ckpt),
      .rq_iq_is_payload(rq_iq_is_payload),
      .rq_sel_wk_valid(rq_sel_wk_valid),
      .rq_sel_wk_tag(rq_sel_wk_tag),
      .rq_sel_wk_vec(rq_sel_wk_vec),
      .rq_sel_ewk_valid(rq_sel_ewk_valid),
      .rq_sel_ewk_tag(rq_sel_ewk_tag),
      .rq_evt_issued(rq_evt_issued)
  );

  // the loop signals inside the wrapper
  assign rq_iq_req = u_iqsel.rq_iq_req;
  assign rq_iq_block = u_iqsel.rq_iq_block;
  assign rq_sel_take = u_iqsel.rq_sel_take;
  assign rq_sel_is_entry = u_iqsel.rq_sel_is_entry;

  // op as the testbench generates it
  typedef struct {
    int cls;
    int port;
    int dst;
    int src[2];
    mask_t mask;
    int ckpt;
    bit [RQ_PAYLOAD_W-1:0] payload;
  } op_t;

  // queue model, store fields stay after the entry is freed
  bit e_valid[N];
  bit e_issued[N];
  longint e_age[N];
  op_t e_op[N];
  bit e_rdy[N][2];
  vec_t e_vec[N][2];
  bit [3:0] e_ematch[N][2];

  // issue registers
  bit ir_valid[NP];
  int ir_entry[NP];
  vec_t ir_vec[NP];
  int ir_wake[NP];

  // delay lines, index 0 multiply and 1 load
  typedef struct {
    bit valid;
    int tag;
    vec_t vec;
    mask_t mask;
  } line_t;
  line_t d1[2];
  line_t d2[2];
  bit ext_valid[2];
  int ext_tag[2];
  bit evt_prev[NP];

  // this cycle's model outputs
  bit m_wk_valid[RQ_NUM_BUSES];
  int m_wk_tag[RQ_NUM_BUSES];
  vec_t m_wk_vec[RQ_NUM_BUSES];
  bit m_ewk_valid[4];
  bit m_ewk_dontcare[4];
  int m_ewk_tag[4];
  bit m_src_rdy[N][2];
  vec_t m_src_vec[N][2];
  bit m_req[NP][N];
  vec_t m_iq_vec[N];
  bit m_block[N];
  int m_grant[NP];
  bit m_take[N];

  // this cycle's inputs
  bit in_flush;
  mask_t in_kill;
  mask_t in_clear;
  vec_t in_cancel;
  vec_t in_confirm;
  bit [NP-1:0] in_ready;
  bit in_div_valid;
  int in_div_tag;
  bit in_refill_valid;
  int in_refill_tag;
  int wr_count;
  int wr_entry[RQ_SLOTS];
  op_t wr_op[RQ_SLOTS];
  bit wr_rdy[RQ_SLOTS][2];
  vec_t wr_vec[RQ_SLOTS][2];
  bit [3:0] wr_ematch[RQ_SLOTS][2];

  // testbench side: busy table, tags, checkpoints, load shadow, divider
  bit b_rdy[NT];
  vec_t b_vec[NT];
  bit in_use[NT];
  op_t pend[$];
  mask_t live;
  mask_t branch_mask[RQ_NUM_CKPT];

  typedef struct {
    int tag;
    mask_t mask;
    int when;
    bit mispredict;
  } event_t;
  event_t resolves[$];
  event_t divs[$];
  event_t refills[$];
  bit sh_live[VW];
  int sh_tag[VW];
  mask_t sh_mask[VW];
  int sh_start[VW];

  int cyc;
  longint age_next;
  int errors;
  int test_errors;
  int issued_ops;

  // knobs
  int k_ready_pct;
  int k_miss_pct;
  int k_mispredict_pct;
  int k_flush_permille;
  int k_gen_pct;
  bit k_gen;
  bit k_auto_load;
  bit k_auto_branch;

  bit ir_valid_prev_for_side[NP];
  op_t side_op[NP];
  vec_t side_vec[NP];
  bit killed_now[N];
  line_t line_kill[4];

  int recent[$];

  bit force_flush;
  bit debug_hang = 1;  // dump the queue on a hang
  bit [NP-1:0] force_ready_low;

  // issue log of the current test: entry, port and cycle per issue
  int log_cycle[$];
  int log_port[$];
  int log_dst[$];

  task automatic fail(string msg);
    errors++;
    test_errors++;
    $error("cycle %0d: %s", cyc, msg);
    if (errors >= 50) $fatal(1, "stopping after %0d errors", errors);
  endtask

  function automatic bit pending(bit rdy, vec_t vec);
    return !(rdy && vec == 0);
  endfunction

  function automatic int wake_of(op_t op);
    if ((op.cls == RQ_CLASS_ALU || op.cls == RQ_CLASS_BRANCH) && op.dst != 0) return op.dst;
    return 0;
  endfunction

  // snoop rule for a tag held by the busy table or a write
  task automatic snoop_tag(input int tag, input bit rdy, input vec_t vec, output bit nrdy, output vec_t nvec);
    bit hit = 0;
    vec_t bv = 0;
    nrdy = rdy;
    nvec = vec;
    if (tag == 0) begin
      nrdy = 1;
      nvec = 0;
      return;
    end
    if (pending(rdy, vec))
      for (int b = 0; b < RQ_NUM_BUSES; b++)
        if (m_wk_valid[b] && m_wk_tag[b] == tag) begin
          hit = 1;
          bv |= m_wk_vec[b];
        end
    if (hit) begin
      nrdy = 1;
      nvec = bv;
    end
    if (nrdy && (nvec & in_cancel) != 0) begin
      nrdy = 0;
      nvec = 0;
    end
    nvec &= ~in_confirm;
  endtask

  // buses of this cycle from the model registers
  task automatic model_buses();
    for (int p = 0; p < RQ_NUM_FAST_BUSES; p++) begin
      m_wk_valid[p] = ir_valid[p] && ir_wake[p] != 0;
      m_wk_tag[p] = ir_wake[p];
      m_wk_vec[p] = ir_vec[p];
    end
    for (int l = 0; l < 2; l++) begin
      m_wk_valid[RQ_BUS_MUL+l] = d2[l].valid;
      m_wk_tag[RQ_BUS_MUL+l] = d2[l].tag;
      m_wk_vec[RQ_BUS_MUL+l] = d2[l].vec;
      m_wk_valid[RQ_BUS_DIV+l] = ext_valid[l];
      m_wk_tag[RQ_BUS_DIV+l] = ext_tag[l];
      m_wk_vec[RQ_BUS_DIV+l] = 0;
      m_ewk_valid[l] = d1[l].valid;
      m_ewk_tag[l] = d1[l].tag;
    end
  endtask

  // early buses that depend on this cycle's inputs
  task automatic model_early();
    for (int l = 0; l < 2; l++)
      m_ewk_dontcare[l] = d1[l].valid && ((d1[l].mask & in_kill) != 0 || (d1[l].vec & in_cancel) != 0 || in_flush);
    m_ewk_valid[2] = in_div_valid;
    m_ewk_tag[2] = in_div_tag;
    m_ewk_valid[3] = in_refill_valid;
    m_ewk_tag[3] = in_refill_tag;
    m_ewk_dontcare[2] = 0;
    m_ewk_dontcare[3] = 0;
  endtask

  // wakeup, request, block and grant
  task automatic model_select();
    for (int e = 0; e < N; e++) begin
      m_iq_vec[e] = 0;
      for (int s = 0; s < 2; s++) begin
        bit hit = 0;
        vec_t bv = 0;
        if (e_valid[e] && pending(e_rdy[e][s], e_vec[e][s])) begin
          for (int b = 0; b < RQ_NUM_FAST_BUSES; b++)
            if (m_wk_valid[b] && m_wk_tag[b] == e_op[e].src[s]) begin
              hit = 1;
              bv |= m_wk_vec[b];
            end
          for (int b = 0; b < RQ_NUM_LATE_BUSES; b++)
            if (e_ematch[e][s][b] && m_wk_valid[RQ_BUS_MUL+b]) begin
              hit = 1;
              bv |= m_wk_vec[RQ_BUS_MUL+b];
            end
        end
        m_src_rdy[e][s] = hit ? 1'b1 : e_rdy[e][s];
        m_src_vec[e][s] = hit ? bv : e_vec[e][s];
        m_iq_vec[e] |= m_src_vec[e][s];
      end
      m_block[e] = (e_op[e].mask & in_kill) != 0 || (m_iq_vec[e] & in_cancel) != 0 || in_flush;
      for (int p = 0; p < NP; p++)
        m_req[p][e] = e_valid[e] && !e_issued[e] && e_op[e].port == p && m_src_rdy[e][0] && m_src_rdy[e][1];
      m_take[e] = 0;
    end
    for (int p = 0; p < NP; p++) begin
      m_grant[p] = -1;
      for (int e = 0; e < N; e++)
        if (m_req[p][e] && (m_grant[p] < 0 || e_age[e] < e_age[m_grant[p]])) m_grant[p] = e;
      if (m_grant[p] >= 0 && in_ready[p] && !m_block[m_grant[p]]) m_take[m_grant[p]] = 1;
    end
  endtask

  // outputs against the model
  task automatic check_outputs();
    for (int e = 0; e < N; e++) begin
      if (rq_iq_free_vec[e] !== !e_valid[e]) fail($sformatf("free_vec[%0d] is %b", e, rq_iq_free_vec[e]));
      for (int p = 0; p < NP; p++)
        if (rq_iq_req[p*N+e] !== m_req[p][e]) fail($sformatf("req port %0d entry %0d is %b", p, e, rq_iq_req[p*N+e]));
      if (rq_sel_take[e] !== m_take[e]) fail($sformatf("take[%0d] is %b", e, rq_sel_take[e]));
    end
    for (int p = 0; p < NP; p++) begin
      int cnt = 0;
      for (int e = 0; e < N; e++) cnt += e_valid[e] && !e_issued[e] && e_op[e].port == p;
      if (rq_iq_port_cnt[p*RQ_CNT_W+:RQ_CNT_W] !== cnt)
        fail($sformatf("port_cnt[%0d] is %0d, expected %0d", p, rq_iq_port_cnt[p*RQ_CNT_W+:RQ_CNT_W], cnt));
      if (rq_evt_issued[p] !== evt_prev[p]) fail($sformatf("evt_issued[%0d] is %b", p, rq_evt_issued[p]));
      if (rq_sel_is_valid[p] !== ir_valid[p]) fail($sformatf("is_valid[%0d] is %b", p, rq_sel_is_valid[p]));
      else if (ir_valid[p]) begin
        op_t op = e_op[ir_entry[p]];
        if (rq_sel_is_entry[p*EW+:EW] !== ir_entry[p])
          fail($sformatf("is_entry[%0d] is %0d, expected %0d", p, rq_sel_is_entry[p*EW+:EW], ir_entry[p]));
        if (rq_sel_is_vec[p*VW+:VW] !== ir_vec[p])
          fail($sformatf("is_vec[%0d] is %b, expected %b", p, rq_sel_is_vec[p*VW+:VW], ir_vec[p]));
        if (rq_iq_is_class[p*RQ_CLASS_W+:RQ_CLASS_W] !== op.cls) fail($sformatf("is_class[%0d] wrong", p));
        if (rq_iq_is_rd_tag[p*TW+:TW] !== op.dst) fail($sformatf("is_rd_tag[%0d] is %0d, expected %0d", p, rq_iq_is_rd_tag[p*TW+:TW], op.dst));
        if (rq_iq_is_rs1_tag[p*TW+:TW] !== op.src[0]) fail($sformatf("is_rs1_tag[%0d] is %0d, expected %0d", p, rq_iq_is_rs1_tag[p*TW+:TW], op.src[0]));
        if (rq_iq_is_rs2_tag[p*TW+:TW] !== op.src[1]) fail($sformatf("is_rs2_tag[%0d] is %0d, expected %0d", p, rq_iq_is_rs2_tag[p*TW+:TW], op.src[1]));
        if (rq_iq_is_mask[p*RQ_NUM_CKPT+:RQ_NUM_CKPT] !== op.mask)
          fail($sformatf("is_mask[%0d] is %h, expected %h", p, rq_iq_is_mask[p*RQ_NUM_CKPT+:RQ_NUM_CKPT], op.mask));
        if (rq_iq_is_ckpt[p*RQ_CKPT_W+:RQ_CKPT_W] !== op.ckpt) fail($sformatf("is_ckpt[%0d] wrong", p));
        if (rq_iq_is_payload[p*RQ_PAYLOAD_W+:RQ_PAYLOAD_W] !== op.payload) fail($sformatf("is_payload[%0d] wrong", p));
      end
    end
    for (int b = 0; b < RQ_NUM_BUSES; b++) begin
      if (rq_sel_wk_valid[b] !== m_wk_valid[b])
        fail($sformatf("bus %0d valid is %b, expected %b (tag %0d)", b, rq_sel_wk_valid[b], m_wk_valid[b], m_wk_tag[b]));
      else if (m_wk_valid[b]) begin
        if (rq_sel_wk_tag[b*TW+:TW] !== m_wk_tag[b]) fail($sformatf("bus %0d tag is %0d, expected %0d", b, rq_sel_wk_tag[b*TW+:TW], m_wk_tag[b]));
        if (rq_sel_wk_vec[b*VW+:VW] !== m_wk_vec[b]) fail($sformatf("bus %0d vec is %b, expected %b", b, rq_sel_wk_vec[b*VW+:VW], m_wk_vec[b]));
      end
    end
    for (int b = 0; b < RQ_NUM_LATE_BUSES; b++) begin
      if (!m_ewk_dontcare[b] && rq_sel_ewk_valid[b] !== m_ewk_valid[b])
        fail($sformatf("early bus %0d valid is %b, expected %b", b + RQ_BUS_MUL, rq_sel_ewk_valid[b], m_ewk_valid[b]));
      if (rq_sel_ewk_valid[b] === 1'b1 && (m_ewk_valid[b] || m_ewk_dontcare[b]) && rq_sel_ewk_tag[b*TW+:TW] !== m_ewk_tag[b])
        fail($sformatf("early bus %0d tag is %0d, expected %0d", b + RQ_BUS_MUL, rq_sel_ewk_tag[b*TW+:TW], m_ewk_tag[b]));
    end
  endtask

  // model state at the clock edge
  task automatic model_update();
    bit was_valid[N];

    // entries
    for (int e = 0; e < N; e++) begin
      bit lost = 0;
      vec_t all = 0;
      was_valid[e] = e_valid[e];
      for (int s = 0; s < 2; s++) begin
        bit nr = m_src_rdy[e][s];
        vec_t nv = m_src_vec[e][s];
        if (nr && (nv & in_cancel) != 0) begin
          nr = 0;
          nv = 0;
          lost = 1;
        end
        nv &= ~in_confirm;
        if (e_valid[e]) begin
          e_rdy[e][s] = nr;
          e_vec[e][s] = nv;
          for (int b = 0; b < RQ_NUM_LATE_BUSES; b++)
            e_ematch[e][s][b] = m_ewk_valid[b] && m_ewk_tag[b] == e_op[e].src[s] && !m_ewk_dontcare[b];
        end
        all |= nv;
      end
      if (e_valid[e]) begin
        if (m_take[e]) begin
          e_issued[e] = 1;
          if ((m_iq_vec[e] & ~in_confirm) == 0) e_valid[e] = 0;
        end else if (e_issued[e]) begin
          if (lost) e_issued[e] = 0;
          else if (all == 0) e_valid[e] = 0;
        end
        if ((e_op[e].mask & in_kill) != 0 || in_flush) e_valid[e] = 0;
      end
      e_op[e].mask &= ~in_clear;
    end

    // delay lines
    for (int l = 0; l < 2; l++) begin
      d2[l] = d1[l];
      if ((d2[l].mask & in_kill) != 0 || (d2[l].vec & in_cancel) != 0 || in_flush) d2[l].valid = 0;
      d2[l].vec &= ~in_confirm;
      d2[l].mask &= ~in_clear;
      d1[l].valid = 0;
    end
    for (int l = 0; l < 2; l++) begin
      int p = l ? RQ_PORT_LOAD : RQ_PORT_MULDIV;
      op_t op = e_op[ir_entry[p]];
      if (ir_valid[p] && op.cls == (l ? RQ_CLASS_LOAD : RQ_CLASS_MUL) && op.dst != 0) begin
        d1[l].valid = (op.mask & in_kill) == 0 && (ir_vec[p] & in_cancel) == 0 && !in_flush;
        d1[l].tag = op.dst;
        d1[l].vec = (ir_vec[p] | (l ? vec_t'(1 << rq_rpl_slot) : vec_t'(0))) & ~in_confirm;
        d1[l].mask = op.mask & ~in_clear;
      end
    end
    ext_valid[0] = in_div_valid;
    ext_tag[0] = in_div_tag;
    ext_valid[1] = in_refill_valid;
    ext_tag[1] = in_refill_tag;

    // issue registers
    for (int p = 0; p < NP; p++) begin
      evt_prev[p] = ir_valid[p];
      ir_valid[p] = 0;
      if (m_grant[p] >= 0 && m_take[m_grant[p]] && !in_flush) begin
        ir_valid[p] = 1;
        ir_entry[p] = m_grant[p];
        ir_vec[p] = m_iq_vec[m_grant[p]] & ~in_confirm;
        ir_wake[p] = wake_of(e_op[m_grant[p]]);
      end
    end

    // writes
    for (int i = 0; i < wr_count; i++) begin
      int e = wr_entry[i];
      if (was_valid[e]) fail($sformatf("testbench: write to busy entry %0d", e));
      e_valid[e] = 1;
      e_issued[e] = 0;
      e_age[e] = age_next++;
      e_op[e] = wr_op[i];
      for (int s = 0; s < 2; s++) begin
        e_rdy[e][s] = wr_rdy[i][s];
        e_vec[e][s] = wr_vec[i][s];
        e_ematch[e][s] = wr_ematch[i][s];
      end
    end
  endtask

  // testbench-side state at the clock edge
  task automatic side_update();
    for (int t = 1; t < NT; t++) begin
      bit nr;
      vec_t nv;
      snoop_tag(t, b_rdy[t], b_vec[t], nr, nv);
      b_rdy[t] = nr;
      b_vec[t] = nv;
    end
    for (int i = 0; i < wr_count; i++) void'(pend.pop_front());
    if (in_flush) begin
      pend.delete();
      resolves.delete();
      divs.delete();
      refills.delete();
      live = 0;
      for (int s = 0; s < VW; s++) sh_live[s] = 0;
      for (int t = 0; t < NT; t++) begin
        b_rdy[t] = 1;
        b_vec[t] = 0;
        in_use[t] = 0;
      end
      return;
    end

    // work started by ops on their ports
    for (int p = 0; p < NP; p++)
      if (ir_valid_prev_for_side[p]) begin
        op_t op = side_op[p];
        bit dead = (op.mask & in_kill) != 0 || (side_vec[p] & in_cancel) != 0;
        if (!dead) begin
          event_t ev;
          ev.tag = op.dst;
          ev.mask = op.mask & ~in_clear;
          ev.mispredict = 0;
          if (op.cls == RQ_CLASS_DIV && op.dst != 0) begin
            ev.when = cyc + 2 + $urandom_range(3);
            divs.push_back(ev);
          end
          if (op.cls == RQ_CLASS_BRANCH && k_auto_branch) begin
            ev.tag = op.ckpt;
            ev.when = cyc + 1 + $urandom_range(3);
            ev.mispredict = $urandom_range(99) < k_mispredict_pct;
            resolves.push_back(ev);
          end
          if (op.cls == RQ_CLASS_LOAD && op.dst != 0) begin
            sh_live[rq_rpl_slot] = 1;
            sh_tag[rq_rpl_slot] = op.dst;
            sh_mask[rq_rpl_slot] = op.mask & ~in_clear;
            sh_start[rq_rpl_slot] = cyc;
          end
        end
      end

    // checkpoints and masks
    if (in_kill != 0) begin
      mask_t gone = in_kill;
      for (int u = 0; u < RQ_NUM_CKPT; u++) if (live[u] && (branch_mask[u] & in_kill) != 0) gone[u] = 1;
      live &= ~gone;
      for (int i = pend.size() - 1; i >= 0; i--) if ((pend[i].mask & in_kill) != 0) begin
        release_tag(pend[i].dst);
        pend.delete(i);
      end
      for (int i = resolves.size() - 1; i >= 0; i--)
        if ((resolves[i].mask & in_kill) != 0 || gone[resolves[i].tag]) resolves.delete(i);
      for (int i = divs.size() - 1; i >= 0; i--) if ((divs[i].mask & in_kill) != 0) begin
        release_tag(divs[i].tag);
        divs.delete(i);
      end
      for (int i = refills.size() - 1; i >= 0; i--) if ((refills[i].mask & in_kill) != 0) begin
        release_tag(refills[i].tag);
        refills.delete(i);
      end
      for (int s = 0; s < VW; s++) if (sh_live[s] && (sh_mask[s] & in_kill) != 0) begin
        sh_live[s] = 0;
        release_tag(sh_tag[s]);
      end
      for (int e = 0; e < N; e++) if (killed_now[e]) release_tag(e_op[e].dst);
      for (int p = 0; p < NP; p++)
        if (ir_valid_prev_for_side[p] && (side_op[p].mask & in_kill) != 0) release_tag(side_op[p].dst);
      for (int l = 0; l < 4; l++) if ((line_kill[l].mask & in_kill) != 0) release_tag(line_kill[l].tag);
    end
    if (in_clear != 0) begin
      live &= ~in_clear;
      foreach (pend[i]) pend[i].mask &= ~in_clear;
      foreach (resolves[i]) resolves[i].mask &= ~in_clear;
      foreach (divs[i]) divs[i].mask &= ~in_clear;
      foreach (refills[i]) refills[i].mask &= ~in_clear;
      for (int s = 0; s < VW; s++) sh_mask[s] &= ~in_clear;
      for (int u = 0; u < RQ_NUM_CKPT; u++) branch_mask[u] &= ~in_clear;
    end

    // load shadow ends
    for (int s = 0; s < VW; s++) if (in_cancel[s] || in_confirm[s]) sh_live[s] = 0;
  endtask

  // a killed op's tag goes back once nothing can broadcast it
  task automatic release_tag(int t);
    if (t == 0) return;
    b_rdy[t] = 1;
    b_vec[t] = 0;
  endtask


  // tags that something may still broadcast or read as pending
  task automatic sweep_tags();
    bit busy[NT];
    for (int t = 0; t < NT; t++) busy[t] = 0;
    for (int e = 0; e < N; e++) if (e_valid[e]) busy[e_op[e].dst] = 1;
    for (int p = 0; p < NP; p++) if (ir_valid[p]) busy[e_op[ir_entry[p]].dst] = 1;
    for (int l = 0; l < 2; l++) begin
      if (d1[l].valid) busy[d1[l].tag] = 1;
      if (d2[l].valid) busy[d2[l].tag] = 1;
    end
    foreach (pend[i]) begin
      busy[pend[i].dst] = 1;
      busy[pend[i].src[0]] = 1;
      busy[pend[i].src[1]] = 1;
    end
    for (int e = 0; e < N; e++)
      if (e_valid[e]) begin
        busy[e_op[e].src[0]] = 1;
        busy[e_op[e].src[1]] = 1;
      end
    foreach (divs[i]) busy[divs[i].tag] = 1;
    foreach (refills[i]) busy[refills[i].tag] = 1;
    for (int s = 0; s < VW; s++) if (sh_live[s]) busy[sh_tag[s]] = 1;
    for (int t = 1; t < NT; t++) if (in_use[t] && !busy[t] && b_rdy[t] && b_vec[t] == 0) in_use[t] = 0;
  endtask

  function automatic int new_tag(bit low_only);
    int c[$];
    int limit = low_only ? 32 : FIRM_BASE;
    for (int t = 1; t < limit; t++) if (!in_use[t]) begin
      if ($urandom_range(99) < 70) return t;
      c.push_back(t);
    end
    if (c.size() == 0) return -1;
    return c[$urandom_range(c.size() - 1)];
  endfunction

  // new random op at the end of the pending list
  task automatic gen_op();
    op_t op;
    int r = $urandom_range(99);
    int t;
    op.cls = r < 50 ? RQ_CLASS_ALU : r < 58 ? RQ_CLASS_BRANCH : r < 68 ? RQ_CLASS_MUL : r < 73 ? RQ_CLASS_DIV :
        r < 90 ? RQ_CLASS_LOAD : RQ_CLASS_STORE;
    if (!k_auto_load && op.cls == RQ_CLASS_LOAD) op.cls = RQ_CLASS_ALU;
    if (!k_auto_branch && op.cls == RQ_CLASS_BRANCH) op.cls = RQ_CLASS_ALU;
    op.port = port_of(op.cls);
    op.mask = live;
    op.ckpt = $urandom_range(RQ_NUM_CKPT - 1);
    op.payload = {$urandom, $urandom};
    if (op.cls == RQ_CLASS_BRANCH) begin
      int c[$];
      for (int u = 0; u < RQ_NUM_CKPT; u++) if (!live[u]) c.push_back(u);
      if (c.size() == 0) op.cls = RQ_CLASS_ALU;
      else begin
        op.ckpt = c[$urandom_range(c.size() - 1)];
        live[op.ckpt] = 1;
        branch_mask[op.ckpt] = op.mask;
      end
      op.port = port_of(op.cls);
    end
    for (int s = 0; s < 2; s++) begin
      int q = $urandom_range(99);
      op.src[s] = 0;
      if (q < 55) op.src[s] = recent_tag();
      else if (q < 80) op.src[s] = $urandom_range(FIRM_BASE, NT - 1);
    end
    if (op.cls == RQ_CLASS_LOAD) op.src[1] = 0;
    op.dst = 0;
    if (op.cls != RQ_CLASS_STORE && !(op.cls == RQ_CLASS_BRANCH && $urandom_range(3) != 0) && $urandom_range(9) != 0) begin
      t = new_tag(0);
      if (t > 0) begin
        op.dst = t;
        in_use[t] = 1;
        b_rdy[t] = 0;
        b_vec[t] = 0;
        recent.push_back(t);
        if (recent.size() > 12) void'(recent.pop_front());
      end
    end
    pend.push_back(op);
  endtask


  function automatic int recent_tag();
    int t;
    if (recent.size() == 0) return 0;
    t = recent[$urandom_range(recent.size() - 1)];
    return in_use[t] ? t : 0;
  endfunction

  function automatic int port_of(int cls);
    case (cls)
      RQ_CLASS_BRANCH: return RQ_PORT_ALUBR;
      RQ_CLASS_MUL, RQ_CLASS_DIV: return RQ_PORT_MULDIV;
      RQ_CLASS_LOAD: return RQ_PORT_LOAD;
      RQ_CLASS_STORE: return RQ_PORT_STA;
      default: return $urandom_range(RQ_PORT_MULDIV);
    endcase
  endfunction

  // queue writes from the head of the pending list, in order
  task automatic plan_writes();
    bit taken[N];
    for (int e = 0; e < N; e++) taken[e] = !rq_iq_free_vec[e];
    wr_count = 0;
    if (in_flush) return;
    for (int i = 0; i < pend.size() && wr_count < RQ_SLOTS; i++) begin
      op_t op = pend[i];
      int width = 5;
      int e = -1;
      int lo;
      if ((op.mask & in_kill) != 0) break;
      for (int s = 0; s < 2; s++) begin
        bit nr;
        vec_t nv;
        snoop_tag(op.src[s], b_rdy[op.src[s]], b_vec[op.src[s]], nr, nv);
        wr_rdy[wr_count][s] = nr;
        wr_vec[wr_count][s] = nv;
        wr_ematch[wr_count][s] = 0;
        if (pending(nr, nv)) begin
          for (int b = 0; b < RQ_NUM_LATE_BUSES; b++)
            wr_ematch[wr_count][s][b] = m_ewk_valid[b] && m_ewk_tag[b] == op.src[s] && !m_ewk_dontcare[b];
          if (op.src[s] >= 64) width = 7;
          else if (op.src[s] >= 32 && width < 6) width = 6;
        end
      end
      lo = (SPLIT == 0 || width == 5) ? 0 : (width == 6) ? RQ_R6_BASE : RQ_R7_BASE;
      for (int c = lo; c < N && e < 0; c++) if (!taken[c]) e = c;
      if (e < 0) break;
      taken[e] = 1;
      op.mask &= ~in_clear;
      wr_entry[wr_count] = e;
      wr_op[wr_count] = op;
      wr_count++;
    end
  endtask

  // inputs of this cycle from the side models
  task automatic plan_side();
    in_kill = 0;
    in_clear = 0;
    in_cancel = 0;
    in_confirm = 0;
    in_div_valid = 0;
    in_div_tag = 0;
    in_refill_valid = 0;
    in_refill_tag = 0;
    if (in_flush) return;

    // one resolve a cycle
    foreach (resolves[i])
      if (resolves[i].when <= cyc) begin
        if (resolves[i].mispredict) in_kill[resolves[i].tag] = 1;
        else in_clear[resolves[i].tag] = 1;
        resolves.delete(i);
        break;
      end

    // load result three cycles after the port
    for (int s = 0; s < VW; s++)
      if (sh_live[s] && cyc == sh_start[s] + 3 && (sh_mask[s] & in_kill) == 0) begin
        if ($urandom_range(99) < k_miss_pct) begin
          event_t ev;
          in_cancel[s] = 1;
          ev.tag = sh_tag[s];
          ev.mask = sh_mask[s] & ~in_clear;
          ev.when = cyc + 1 + $urandom_range(4);
          refills.push_back(ev);
        end else in_confirm[s] = 1;
      end

    // external buses, one tag each a cycle
    foreach (divs[i])
      if (divs[i].when <= cyc && (divs[i].mask & in_kill) == 0) begin
        in_div_valid = 1;
        in_div_tag = divs[i].tag;
        divs.delete(i);
        break;
      end
    foreach (refills[i])
      if (refills[i].when <= cyc && (refills[i].mask & in_kill) == 0) begin
        in_refill_valid = 1;
        in_refill_tag = refills[i].tag;
        refills.delete(i);
        break;
      end
  endtask

  task automatic drive();
    rq_flush = in_flush;
    rq_ren_kill_vec = in_kill;
    rq_ren_clear_vec = in_clear;
    rq_rpl_cancel_vec = in_cancel;
    rq_rpl_confirm_vec = in_confirm;
    rq_rpl_slot = cyc[1:0];
    rq_iss_ready = in_ready;
    rq_div_wb_valid = in_div_valid;
    rq_div_wb_tag = in_div_tag;
    rq_refill_valid = in_refill_valid;
    rq_refill_tag = in_refill_tag;
    rq_stq_wr_valid = 0;
    rq_stq_wr_entry = 0;
    rq_stq_wr_port = 0;
    rq_stq_wr_class = 0;
    rq_stq_wr_src_tag = 0;
    rq_stq_wr_src_rdy = 0;
    rq_stq_wr_src_vec = 0;
    rq_stq_wr_src_ematch = 0;
    rq_stq_wr_dst_tag = 0;
    rq_stq_wr_mask = 0;
    rq_stq_wr_ckpt = 0;
    rq_stq_wr_payload = 0;
    for (int i = 0; i < wr_count; i++) begin
      rq_stq_wr_valid[i] = 1;
      rq_stq_wr_entry[i*EW+:EW] = wr_entry[i];
      rq_stq_wr_port[i*RQ_PORT_W+:RQ_PORT_W] = wr_op[i].port;
      rq_stq_wr_class[i*RQ_CLASS_W+:RQ_CLASS_W] = wr_op[i].cls;
      rq_stq_wr_dst_tag[i*TW+:TW] = wr_op[i].dst;
      rq_stq_wr_mask[i*RQ_NUM_CKPT+:RQ_NUM_CKPT] = wr_op[i].mask;
      rq_stq_wr_ckpt[i*RQ_CKPT_W+:RQ_CKPT_W] = wr_op[i].ckpt;
      rq_stq_wr_payload[i*RQ_PAYLOAD_W+:RQ_PAYLOAD_W] = wr_op[i].payload;
      for (int s = 0; s < 2; s++) begin
        rq_stq_wr_src_tag[(2*i+s)*TW+:TW] = wr_op[i].src[s];
        rq_stq_wr_src_rdy[2*i+s] = wr_rdy[i][s];
        rq_stq_wr_src_vec[(2*i+s)*VW+:VW] = wr_vec[i][s];
        rq_stq_wr_src_ematch[(2*i+s)*RQ_NUM_LATE_BUSES+:RQ_NUM_LATE_BUSES] = wr_ematch[i][s];
      end
    end
  endtask

  // one clock cycle
  // Under Verilator a task is inlined at every call, so there the cycle runs
  // in a process of its own and the build holds one copy of it.
`ifdef VERILATOR
  bit step_request;

  always begin
    wait (step_request);
    step_body();
    step_request = 0;
  end

  task automatic step();
    step_request = 1;
    wait (!step_request);
  endtask
`else
  task automatic step();
    step_body();
  endtask
`endif

  task automatic step_body();
    model_buses();
    in_flush = force_flush || ($urandom_range(999) < k_flush_permille);
    force_flush = 0;
    for (int p = 0; p < NP; p++) in_ready[p] = !force_ready_low[p] && ($urandom_range(99) < k_ready_pct);
    plan_side();
    model_early();
    if (k_gen) while (pend.size() < 6 && $urandom_range(99) < k_gen_pct) gen_op();
    plan_writes();
    drive();
    #1;
    model_select();
    check_outputs();

    // log issues seen this cycle
    for (int p = 0; p < NP; p++)
      if (ir_valid[p]) begin
        log_cycle.push_back(cyc);
        log_port.push_back(p);
        log_dst.push_back(e_op[ir_entry[p]].dst);
        issued_ops++;
      end
    for (int p = 0; p < NP; p++) begin
      ir_valid_prev_for_side[p] = ir_valid[p];
      side_op[p] = e_op[ir_entry[p]];
      side_vec[p] = ir_vec[p];
    end
    for (int e = 0; e < N; e++) killed_now[e] = e_valid[e] && (e_op[e].mask & in_kill) != 0;
    for (int l = 0; l < 2; l++) begin
      line_kill[l] = d1[l];
      line_kill[l+2] = d2[l];
      if (!d1[l].valid) line_kill[l].mask = 0;
      if (!d2[l].valid) line_kill[l+2].mask = 0;
    end

    @(posedge clk);
    model_update();
    side_update();
    sweep_tags();
    #1;
    cyc++;
  endtask

  task automatic do_reset();
    rst_n = 0;
    in_flush = 0;
    in_kill = 0;
    in_clear = 0;
    in_cancel = 0;
    in_confirm = 0;
    in_ready = '1;
    in_div_valid = 0;
    in_refill_valid = 0;
    in_div_tag = 0;
    in_refill_tag = 0;
    wr_count = 0;
    cyc = 0;
    drive();
    repeat (3) @(posedge clk);
    for (int e = 0; e < N; e++) begin
      e_valid[e] = 0;
      e_issued[e] = 0;
    end
    for (int p = 0; p < NP; p++) begin
      ir_valid[p] = 0;
      ir_entry[p] = 0;
      evt_prev[p] = 0;
    end
    for (int l = 0; l < 2; l++) begin
      d1[l].valid = 0;
      d2[l].valid = 0;
      ext_valid[l] = 0;
      ext_tag[l] = 0;
    end
    pend.delete();
    resolves.delete();
    divs.delete();
    refills.delete();
    recent.delete();
    live = 0;
    for (int s = 0; s < VW; s++) sh_live[s] = 0;
    for (int t = 0; t < NT; t++) begin
      b_rdy[t] = 1;
      b_vec[t] = 0;
      in_use[t] = 0;
    end
    force_flush = 0;
    force_ready_low = 0;
    #1;
    rst_n = 1;
  endtask

  task automatic start_test();
    test_errors = 0;
    log_cycle.delete();
    log_port.delete();
    log_dst.delete();
    k_ready_pct = 100;
    k_miss_pct = 0;
    k_mispredict_pct = 0;
    k_flush_permille = 0;
    k_gen_pct = 0;
    k_gen = 0;
    k_auto_load = 1;
    k_auto_branch = 1;
    do_reset();
  endtask

  task automatic end_test(string name);
    if (test_errors == 0) $display("TEST %s PASS", name);
    else $error("TEST %s FAIL (%0d errors)", name, test_errors);
  endtask

  // directed op at the end of the pending list
  task automatic push_op(int cls, int port, int dst, int src0, int src1, mask_t mask = 0);
    op_t op;
    op.cls = cls;
    op.port = port;
    op.dst = dst;
    op.src[0] = src0;
    op.src[1] = src1;
    op.mask = mask;
    op.ckpt = 0;
    op.payload = {$urandom, $urandom};
    if (dst != 0) begin
      in_use[dst] = 1;
      b_rdy[dst] = 0;
      b_vec[dst] = 0;
    end
    pend.push_back(op);
  endtask

  function automatic int issue_cycle(int dst);
    foreach (log_dst[i]) if (log_dst[i] == dst) return log_cycle[i];
    return -1;
  endfunction

  function automatic int issue_count(int dst);
    int n = 0;
    foreach (log_dst[i]) if (log_dst[i] == dst) n++;
    return n;
  endfunction

  task automatic expect_gap(int first, int second, int gap, string what);
    int a = issue_cycle(first);
    int b = issue_cycle(second);
    if (a < 0 || b < 0) fail($sformatf("%s: tag %0d or %0d never issued", what, first, second));
    else if (b - a != gap) fail($sformatf("%s: issued %0d cycles apart, expected %0d", what, b - a, gap));
  endtask

  // tests

  task automatic test_age_order();
    start_test();

    // younger ready ops go first, then the older one as soon as it wakes
    push_op(RQ_CLASS_ALU, 0, 10, 90, 0);
    b_rdy[90] = 0;
    in_use[90] = 1;
    for (int i = 0; i < 7; i++) push_op(RQ_CLASS_ALU, 0, 11 + i, 0, 0);
    repeat (3) step();
    push_op(RQ_CLASS_ALU, 1, 90, 0, 0);
    repeat (12) step();
    for (int i = 1; i < 7; i++)
      if (issue_cycle(11 + i) <= issue_cycle(10 + i) && i > 1) fail("port 0 not oldest first");
    if (issue_cycle(10) < 0 || issue_cycle(10) > issue_cycle(17)) fail("older op not ahead of the younger ones once ready");
    end_test("iq_age_order");
  endtask

  task automatic test_alu_chain();
    start_test();
    for (int i = 0; i < 8; i++) push_op(RQ_CLASS_ALU, i % 4, 20 + i, i ? 19 + i : 0, 0);
    repeat (14) step();
    for (int i = 1; i < 8; i++) expect_gap(19 + i, 20 + i, 1, "alu chain");
    end_test("iq_alu_chain");
  endtask

  task automatic test_mul_load_timing();
    start_test();
    k_miss_pct = 0;
    push_op(RQ_CLASS_MUL, 3, 30, 0, 0);
    push_op(RQ_CLASS_ALU, 0, 31, 30, 0);
    push_op(RQ_CLASS_LOAD, 4, 32, 0, 0);
    push_op(RQ_CLASS_ALU, 1, 33, 32, 0);
    push_op(RQ_CLASS_LOAD, 4, 34, 33, 0);
    push_op(RQ_CLASS_STORE, 5, 0, 34, 31);
    repeat (20) step();
    expect_gap(30, 31, 3, "multiply dependent");
    expect_gap(32, 33, 3, "load dependent");
    expect_gap(33, 34, 1, "alu to load");
    end_test("iq_mul_load_timing");
  endtask

  task automatic test_external();
    int x;
    start_test();
    push_op(RQ_CLASS_DIV, 3, 40, 0, 0);
    push_op(RQ_CLASS_ALU, 0, 41, 40, 0);
    in_use[45] = 1;
    b_rdy[45] = 0;
    push_op(RQ_CLASS_ALU, 1, 42, 45, 0);
    repeat (4) step();

    // refill of a tag with no load behind it
    begin
      event_t ev;
      ev.tag = 45;
      ev.mask = 0;
      ev.when = cyc;
      refills.push_back(ev);
    end
    x = cyc;
    repeat (12) step();
    if (issue_cycle(42) - x != 2) fail($sformatf("refill dependent issued %0d cycles after the refill", issue_cycle(42) - x));
    end_test("iq_external");
  endtask

  task automatic test_backpressure();
    start_test();
    force_ready_low = 6'b000001;
    for (int i = 0; i < 4; i++) push_op(RQ_CLASS_ALU, 0, 50 + i, 0, 0);
    repeat (6) step();
    if (issue_count(50) != 0) fail("port 0 issued with ready low");
    force_ready_low = 0;
    repeat (8) step();
    for (int i = 1; i < 4; i++) expect_gap(49 + i, 50 + i, 1, "after ready");
    end_test("iq_backpressure");
  endtask

  task automatic test_spec_hold_confirm();
    start_test();
    k_miss_pct = 0;
    push_op(RQ_CLASS_LOAD, 4, 60, 0, 0);
    push_op(RQ_CLASS_ALU, 0, 61, 60, 0);
    push_op(RQ_CLASS_ALU, 1, 62, 61, 0);
    push_op(RQ_CLASS_MUL, 3, 63, 62, 0);
    push_op(RQ_CLASS_ALU, 2, 64, 63, 0);
    repeat (16) step();
    expect_gap(60, 61, 3, "load dependent");
    expect_gap(61, 62, 1, "speculative chain");
    expect_gap(62, 63, 1, "speculative multiply");
    expect_gap(63, 64, 3, "multiply dependent");
    end_test("iq_spec_hold_confirm");
  endtask

  task automatic test_cancel_rearm();
    start_test();
    k_miss_pct = 100;
    push_op(RQ_CLASS_LOAD, 4, 70, 0, 0);
    push_op(RQ_CLASS_ALU, 0, 71, 70, 0);
    push_op(RQ_CLASS_ALU, 0, 72, 71, 0);
    push_op(RQ_CLASS_ALU, 1, 73, 72, 0);
    repeat (4) step();
    push_op(RQ_CLASS_ALU, 0, 74, 0, 0);
    push_op(RQ_CLASS_ALU, 0, 75, 0, 0);
    repeat (20) step();
    if (issue_count(71) < 2) fail("cancelled dependent not issued again");
    if (issue_count(72) < 1) fail("second dependent never issued");
    end_test("iq_cancel_rearm");
  endtask

  task automatic test_mispredict_flush();
    start_test();
    k_auto_branch = 0;
    live = 16'h0003;
    branch_mask[0] = 0;
    branch_mask[1] = 16'h0001;
    in_use[80] = 1;
    b_rdy[80] = 0;
    for (int i = 0; i < 12; i++) push_op(RQ_CLASS_ALU, i % 4, 0, 80, 0, i < 4 ? 16'h0000 : i < 8 ? 16'h0001 : 16'h0003);
    repeat (4) step();

    // resolve 1 correctly, then mispredict 0
    resolves.push_back('{tag: 1, mask: 16'h0001, when: cyc, mispredict: 0});
    step();
    resolves.push_back('{tag: 0, mask: 16'h0000, when: cyc, mispredict: 1});
    step();
    push_op(RQ_CLASS_ALU, 0, 0, 80, 0);
    repeat (3) step();
    push_op(RQ_CLASS_ALU, 1, 80, 0, 0);
    repeat (6) step();

    // flush a full queue
    k_gen = 1;
    k_gen_pct = 100;
    k_auto_branch = 1;
    force_ready_low = '1;
    repeat (30) step();
    force_flush = 1;
    step();
    force_ready_low = 0;
    repeat (10) step();
    end_test("iq_mispredict_flush");
  endtask

  task automatic test_split_wide_ready();
    start_test();

    // wide firmly ready source beside a narrow pending one
    in_use[9] = 1;
    b_rdy[9] = 0;
    push_op(RQ_CLASS_ALU, 0, 0, 100, 9);
    push_op(RQ_CLASS_ALU, 1, 0, 68, 0);
    in_use[68] = 1;
    b_rdy[68] = 0;
    repeat (3) step();

    // tag 4 arrives speculatively, then 100 and 68 from far entries
    push_op(RQ_CLASS_LOAD, 4, 4, 0, 0);
    repeat (6) step();
    push_op(RQ_CLASS_ALU, 2, 9, 0, 0);
    push_op(RQ_CLASS_ALU, 3, 68, 0, 0);
    repeat (10) step();
    end_test("iq_split_wide_ready");
  endtask

  task automatic test_random(int cycles);
    int idle = 0;
    int n_cancel = 0;
    int n_kill = 0;
    int n_flush = 0;
    int n_write = 0;
    start_test();
    k_gen = 1;
    k_gen_pct = 80;
    k_ready_pct = 85;
    k_miss_pct = 20;
    k_mispredict_pct = 20;
    k_flush_permille = 3;
    issued_ops = 0;
    for (int c = 0; c < cycles; c++) begin
      int issued_before = issued_ops;
      bit any = 0;
      step();
      for (int e = 0; e < N; e++) any |= e_valid[e];
      if (issued_ops != issued_before || !any) idle = 0;
      else if (++idle == 200) begin
        fail("queue holds ops and nothing issued for 200 cycles");
        if (debug_hang) for (int e = 0; e < N; e++) if (e_valid[e])
          $display("e%0d cls %0d port %0d dst %0d iss %0d src %0d/%0d rdy %0d%0d vec %b %b mask %h | b %0d%0d use %0d%0d live %h", e, e_op[e].cls, e_op[e].port, e_op[e].dst, e_issued[e], e_op[e].src[0], e_op[e].src[1], e_rdy[e][0], e_rdy[e][1], e_vec[e][0], e_vec[e][1], e_op[e].mask, b_rdy[e_op[e].src[0]], b_rdy[e_op[e].src[1]], in_use[e_op[e].src[0]], in_use[e_op[e].src[1]], live);
      end
      n_cancel += $countones(in_cancel);
      n_kill += in_kill != 0;
      n_flush += in_flush;
      n_write += wr_count;
    end
    $display("random: %0d writes, %0d issues, %0d cancels, %0d mispredicts, %0d flushes in %0d cycles", n_write,
             issued_ops, n_cancel, n_kill, n_flush, cycles);
    end_test("iq_random");
  endtask

  initial begin
    errors = 0;
    age_next = 0;
    force_flush = 0;
    force_ready_low = 0;
    for (int e = 0; e < N; e++) begin
      e_op[e].payload = 0;
      e_op[e].mask = 0;
    end
    test_age_order();
    test_alu_chain();
    test_mul_load_timing();
    test_external();
    test_backpressure();
    test_spec_hold_confirm();
    test_cancel_rearm();
    test_mispredict_flush();
    if (SPLIT) test_split_wide_ready();
    test_random(8000);
    if (errors == 0) $display("TEST tb_iqsel PASS");
    else $display("tb_iqsel: %0d errors", errors);
    $finish;
  end

endmodule
