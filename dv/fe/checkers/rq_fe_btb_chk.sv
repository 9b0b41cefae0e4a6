// BTB port and replacement rules
module rq_fe_btb_chk #(
    parameter BTB_SETS = 256,
    parameter PC_W = 40
) (
    clk,
    rst_n,
    rq_btb_rd_en,
    rq_btb_rd_q,
    rq_btb_start_q,
    rq_btb_idx_q,
    rq_btb_tag_q,
    rq_btb_p1_hit,
    rq_btb_p1_way,
    rq_btb_wr_en,
    rq_btb_wr_kind,
    rq_btb_wr_slot,
    rq_btb_wr_way,
    rq_btb_wr_sel,
    rq_btb_wr_done,
    rq_btb_walk_en,
    rq_btb_ram_rdata,
    rq_btb_ptr_q
);

  `include "rq_fe_defs.vh"

  localparam VPC_W = PC_W - 2;
  localparam NS = $clog2(BTB_SETS);
  localparam SLOTS = RQ_FE_SLOTS;
  localparam SLOT_W = RQ_FE_SLOT_W;
  localparam WAYS = RQ_FE_BTB_WAYS;
  localparam WAY_IDX_W = RQ_FE_BTB_WAY_W;
  localparam TAG_W = RQ_FE_BTB_TAG_W;
  localparam KIND_W = RQ_FE_BTB_KIND_W;
  localparam SLOT_LSB = VPC_W + RQ_FE_TYPE_W;
  localparam TAG_LSB = SLOT_LSB + SLOT_W;
  localparam VALID_BIT = TAG_LSB + TAG_W;
  localparam WAY_W = VALID_BIT + 1;

  input logic clk;
  input logic rst_n;
  input logic rq_btb_rd_en;
  input logic rq_btb_rd_q;
  input logic [SLOT_W-1:0] rq_btb_start_q;
  input logic [NS-1:0] rq_btb_idx_q;
  input logic [TAG_W-1:0] rq_btb_tag_q;
  input logic [SLOTS-1:0] rq_btb_p1_hit;
  input logic [SLOTS*WAY_IDX_W-1:0] rq_btb_p1_way;
  input logic rq_btb_wr_en;
  input logic [KIND_W-1:0] rq_btb_wr_kind;
  input logic [SLOT_W-1:0] rq_btb_wr_slot;
  input logic [WAY_IDX_W-1:0] rq_btb_wr_way;
  input logic [WAYS-1:0] rq_btb_wr_sel;
  input logic rq_btb_wr_done;
  input logic rq_btb_walk_en;
  input logic [WAYS*WAY_W-1:0] rq_btb_ram_rdata;
  input logic [BTB_SETS*WAY_IDX_W-1:0] rq_btb_ptr_q;

  logic [WAYS-1:0] valid;
  logic [WAYS-1:0] holds;
  logic [SLOTS-1:0] below_start;
  logic duplicate;
  logic insert;
  logic fix;
  logic [WAY_IDX_W-1:0] ptr;
  logic [WAYS-1:0] ptr_hot;
  logic [WAYS-1:0] given_hot;
  logic slot_way_hit;
  logic replace;
  logic replace_q;
  logic [NS-1:0] replace_idx_q;
  logic [WAY_IDX_W-1:0] replace_ptr_q;
  logic [BTB_SETS*WAY_IDX_W-1:0] ptr_before_q;

  // ways on the array outputs
  always_comb begin
    duplicate = 1'b0;
    for (int way = 0; way < WAYS; way++) begin
      valid[way] = rq_btb_ram_rdata[way*WAY_W+VALID_BIT];
      holds[way] = valid[way] && rq_btb_ram_rdata[way*WAY_W+TAG_LSB+:TAG_W] == rq_btb_tag_q &&
          rq_btb_ram_rdata[way*WAY_W+SLOT_LSB+:SLOT_W] == rq_btb_wr_slot;
      for (int other = way + 1; other < WAYS; other++) begin
        if (rq_btb_ram_rdata[way*WAY_W+VALID_BIT] && rq_btb_ram_rdata[other*WAY_W+VALID_BIT] &&
            rq_btb_ram_rdata[way*WAY_W+SLOT_LSB+:TAG_W+SLOT_W] ==
            rq_btb_ram_rdata[other*WAY_W+SLOT_LSB+:TAG_W+SLOT_W]) begin
          duplicate = 1'b1;
        end
      end
    end
  end

  // hit ways agree with the array outputs
  always_comb begin
    slot_way_hit = 1'b1;
    for (int slot = 0; slot < SLOTS; slot++) begin
      below_start[slot] = slot < rq_btb_start_q;
      if (rq_btb_p1_hit[slot]) begin
        for (int way = 0; way < WAYS; way++) begin
          if (rq_btb_p1_way[slot*WAY_IDX_W+:WAY_IDX_W] == WAY_IDX_W'(way) &&
              !(valid[way] && rq_btb_ram_rdata[way*WAY_W+TAG_LSB+:TAG_W] == rq_btb_tag_q &&
                rq_btb_ram_rdata[way*WAY_W+SLOT_LSB+:SLOT_W] == SLOT_W'(slot))) begin
            slot_way_hit = 1'b0;
          end
        end
      end
    end
  end

  assign insert = rq_btb_wr_kind == RQ_FE_BTB_INSERT;
  assign fix = rq_btb_wr_kind == RQ_FE_BTB_CORRECT || rq_btb_wr_kind == RQ_FE_BTB_INVALIDATE;
  assign ptr = rq_btb_ptr_q[rq_btb_idx_q*WAY_IDX_W+:WAY_IDX_W];
  assign ptr_hot = WAYS'(1) << ptr;
  assign given_hot = WAYS'(1) << rq_btb_wr_way;
  assign replace = rq_btb_wr_en && insert && rq_btb_wr_done && valid == '1;

  // last cycle's replacement
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replace_q <= 1'b0;
      replace_idx_q <= '0;
      replace_ptr_q <= '0;
      ptr_before_q <= '0;
    end else begin
      replace_q <= replace;
      replace_idx_q <= rq_btb_idx_q;
      replace_ptr_q <= ptr;
      ptr_before_q <= rq_btb_ptr_q;
    end
  end

  // array port
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {rq_btb_walk_en, rq_btb_wr_en, rq_btb_rd_en}
  ))
  else
    $error(
        "BTB accesses meet: walk %b write %b read %b", rq_btb_walk_en, rq_btb_wr_en, rq_btb_rd_en
    );

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rq_btb_wr_en |-> $past(rq_btb_rd_en))
  else $error("BTB training write with no read in the previous cycle");

  a_one_way_written :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rq_btb_wr_sel))
  else $error("BTB write selects ways %b", rq_btb_wr_sel);

  a_done_in_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_btb_wr_done |-> rq_btb_wr_en && rq_btb_wr_kind != RQ_FE_BTB_NOP)
  else $error("BTB write done outside a write of kind insert, correct or invalidate");

  // lookup
  a_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) rq_btb_rd_q |-> !duplicate)
  else $error("two valid ways of BTB set %0d hold one tag and slot", rq_btb_idx_q);

  a_hit_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) |rq_btb_p1_hit |-> rq_btb_rd_q)
  else $error("BTB hit with no read in the previous cycle");

  a_hit_from_start :
  assert property (@(posedge clk) disable iff (!rst_n) (rq_btb_p1_hit & below_start) == '0)
  else $error("BTB hit %b below start slot %0d", rq_btb_p1_hit, rq_btb_start_q);

  a_hit_way :
  assert property (@(posedge clk) disable iff (!rst_n) slot_way_hit)
  else $error("BTB hit names a way that does not hold the tag and slot");

  // training
  a_insert_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_btb_wr_en && insert |-> rq_btb_wr_done == (holds == '0))
  else $error("BTB insert written %b with ways holding the branch %b", rq_btb_wr_done, holds);

  a_insert_free_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_btb_wr_en && insert && rq_btb_wr_done && valid != '1 |->
      (rq_btb_wr_sel & ~valid) == rq_btb_wr_sel && ((rq_btb_wr_sel - 1'b1) & ~valid) == '0)
  else $error("BTB insert into way %b, not the lowest invalid of %b", rq_btb_wr_sel, ~valid);

  a_insert_pointer_way :
  assert property (@(posedge clk) disable iff (!rst_n) replace |-> rq_btb_wr_sel == ptr_hot)
  else $error("BTB replacement into way %b with pointer %0d", rq_btb_wr_sel, ptr);

  a_pointer_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
      replace_q |-> rq_btb_ptr_q[replace_idx_q*WAY_IDX_W+:WAY_IDX_W] == replace_ptr_q + 1'b1)
  else $error("BTB pointer of set %0d did not step after a replacement", replace_idx_q);

  a_pointer_holds :
  assert property (@(posedge clk) disable iff (!rst_n) !replace_q |-> rq_btb_ptr_q == ptr_before_q)
  else $error("BTB pointer moved without a replacement");

  a_fix_given_way :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_btb_wr_en && fix |-> rq_btb_wr_sel == (given_hot & holds))
  else
    $error(
        "BTB correct or invalidate wrote %b, way %0d holds %b", rq_btb_wr_sel, rq_btb_wr_way, holds
    );

  // reset
  a_reset_pointers :
  assert property (@(posedge clk) !rst_n |-> rq_btb_ptr_q == '0 && !rq_btb_rd_q)
  else $error("BTB pointers or read flag not cleared in reset");

endmodule

bind rq_fe_btb rq_fe_btb_chk #(
    .BTB_SETS(BTB_SETS),
    .PC_W(PC_W)
) u_btb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_btb_rd_en(rq_btb_rd_en),
    .rq_btb_rd_q(rq_btb_rd_q),
    .rq_btb_start_q(rq_btb_start_q),
    .rq_btb_idx_q(rq_btb_idx_q),
    .rq_btb_tag_q(rq_btb_tag_q),
    .rq_btb_p1_hit(rq_btb_p1_hit),
    .rq_btb_p1_way(rq_btb_p1_way),
    .rq_btb_wr_en(rq_btb_wr_en),
    .rq_btb_wr_kind(rq_btb_wr_kind),
    .rq_btb_wr_slot(rq_btb_wr_slot),
    .rq_btb_wr_way(rq_btb_wr_way),
    .rq_btb_wr_sel(rq_btb_wr_sel),
    .rq_btb_wr_done(rq_btb_wr_done),
    .rq_btb_walk_en(rq_btb_walk_en),
    .rq_btb_ram_rdata(rq_btb_ram_rdata),
    .rq_btb_ptr_q(rq_btb_ptr_q)
);
