// Fetch target queue rules
// Pointer distances are taken from the train pointer, which every other
// pointer must lead by at most FTQ_ENTRIES.
module rq_fe_ftq_chk #(
    parameter FTQ_ENTRIES = 32,
    parameter PC_W = 40
) (
    clk,
    rst_n,
    rq_ftq_p1_valid,
    rq_ftq_p1_fields,
    rq_ftq_wr_id,
    rq_ftq_fetch_valid,
    rq_ftq_fetch_id,
    rq_ftq_fetch_adv,
    rq_ftq_fetch_rewind,
    rq_ftq_fetch_rewind_id,
    rq_ftq_pd_valid,
    rq_ftq_pd_id,
    rq_bpu_fix_valid,
    rq_bpu_fix_flush,
    rq_bpu_fix_early,
    rq_bpu_fix_id,
    rq_bpu_fix_slot,
    rq_ftq_commit,
    rq_ftq_tr_valid,
    rq_ftq_tr_id,
    rq_ftq_tr_fields,
    rq_ftq_tr_pop,
    rq_ftq_pf_valid,
    rq_ftq_pf_line,
    rq_ftq_count,
    rq_ftq_predict,
    rq_ftq_fetch,
    rq_ftq_prefetch,
    rq_ftq_commit_ptr,
    rq_ftq_train,
    rq_ftq_fix_start_slot,
    rq_ftq_fix_fin_end,
    rq_ftq_pf_hint
);

  `include "rq_fe_defs.vh"

  localparam ID_W = $clog2(FTQ_ENTRIES);
  localparam PTR_W = ID_W + 1;
  localparam LINE_W = PC_W - RQ_FE_LINE_OFF_W;
  localparam VPC_W = PC_W - 2;
  localparam TR_W = 3 * VPC_W + 2 * RQ_FE_SLOT_W + 3 + RQ_FE_HIST_W + RQ_FE_SLOTS +
      RQ_FE_SLOTS * (RQ_FE_BTB_WAY_W + 2 * RQ_FE_TYPE_W + RQ_FE_META_W);
  // prediction-time fields, the head of the training bundle
  localparam P1_W = 2 * VPC_W + RQ_FE_SLOT_W + 2 + RQ_FE_HIST_W + RQ_FE_SLOTS +
      RQ_FE_SLOTS * (RQ_FE_BTB_WAY_W + RQ_FE_TYPE_W + RQ_FE_META_W);

  input logic clk;
  input logic rst_n;
  input logic rq_ftq_p1_valid;
  input logic [P1_W-1:0] rq_ftq_p1_fields;
  input logic [ID_W-1:0] rq_ftq_wr_id;
  input logic rq_ftq_fetch_valid;
  input logic [ID_W-1:0] rq_ftq_fetch_id;
  input logic rq_ftq_fetch_adv;
  input logic rq_ftq_fetch_rewind;
  input logic [ID_W-1:0] rq_ftq_fetch_rewind_id;
  input logic rq_ftq_pd_valid;
  input logic [ID_W-1:0] rq_ftq_pd_id;
  input logic rq_bpu_fix_valid;
  input logic rq_bpu_fix_flush;
  input logic rq_bpu_fix_early;
  input logic [ID_W-1:0] rq_bpu_fix_id;
  input logic [RQ_FE_SLOT_W-1:0] rq_bpu_fix_slot;
  input logic [RQ_FE_CMT_W-1:0] rq_ftq_commit;
  input logic rq_ftq_tr_valid;
  input logic [ID_W-1:0] rq_ftq_tr_id;
  input logic [TR_W-1:0] rq_ftq_tr_fields;
  input logic rq_ftq_tr_pop;
  input logic rq_ftq_pf_valid;
  input logic [LINE_W-1:0] rq_ftq_pf_line;
  input logic [PTR_W-1:0] rq_ftq_count;
  input logic [PTR_W-1:0] rq_ftq_predict;
  input logic [PTR_W-1:0] rq_ftq_fetch;
  input logic [PTR_W-1:0] rq_ftq_prefetch;
  input logic [PTR_W-1:0] rq_ftq_commit_ptr;
  input logic [PTR_W-1:0] rq_ftq_train;
  input logic [RQ_FE_SLOT_W-1:0] rq_ftq_fix_start_slot;
  input logic [RQ_FE_SLOT_W-1:0] rq_ftq_fix_fin_end;
  input logic rq_ftq_pf_hint;

  // distances
  logic [PTR_W-1:0] live;
  logic [PTR_W-1:0] committed;
  logic [PTR_W-1:0] fetched;
  logic [PTR_W-1:0] prefetched;
  logic [PTR_W-1:0] uncommitted;
  logic [PTR_W-1:0] fix_from_train;
  logic [PTR_W-1:0] fix_from_commit;
  logic [PTR_W-1:0] rewind_from_train;
  logic [PTR_W-1:0] pd_from_train;

  function automatic logic [PTR_W-1:0] id_distance(input logic [ID_W-1:0] id,
                                                   input logic [ID_W-1:0] base);
    id_distance = {1'b0, ID_W'(id - base)};
  endfunction

  assign live = rq_ftq_predict - rq_ftq_train;
  assign committed = rq_ftq_commit_ptr - rq_ftq_train;
  assign fetched = rq_ftq_fetch - rq_ftq_train;
  assign prefetched = rq_ftq_prefetch - rq_ftq_train;
  assign uncommitted = rq_ftq_predict - rq_ftq_commit_ptr;
  assign fix_from_train = id_distance(rq_bpu_fix_id, rq_ftq_train[ID_W-1:0]);
  assign fix_from_commit = id_distance(rq_bpu_fix_id, rq_ftq_commit_ptr[ID_W-1:0]);
  assign rewind_from_train = id_distance(rq_ftq_fetch_rewind_id, rq_ftq_train[ID_W-1:0]);
  assign pd_from_train = id_distance(rq_ftq_pd_id, rq_ftq_train[ID_W-1:0]);

  // blocks requested or hinted since P1 wrote them
  logic [FTQ_ENTRIES-1:0] requested;
  logic [FTQ_ENTRIES-1:0] hinted;
  logic hint_seen;
  logic [LINE_W-1:0] last_hint;
  logic first_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      requested <= '0;
      hinted <= '0;
      hint_seen <= 1'b0;
      last_hint <= '0;
      first_cycle <= 1'b1;
    end else begin
      first_cycle <= 1'b0;
      if (rq_ftq_p1_valid && !rq_bpu_fix_valid) begin
        requested[rq_ftq_predict[ID_W-1:0]] <= 1'b0;
        hinted[rq_ftq_predict[ID_W-1:0]] <= 1'b0;
      end
      if (rq_ftq_fetch_adv && !rq_ftq_fetch_rewind && !rq_bpu_fix_valid) begin
        requested[rq_ftq_fetch[ID_W-1:0]] <= 1'b1;
      end
      if (rq_ftq_pf_hint) begin
        hinted[rq_ftq_prefetch[ID_W-1:0]] <= 1'b1;
      end
      if (rq_ftq_pf_valid) begin
        hint_seen <= 1'b1;
        last_hint <= rq_ftq_pf_line;
      end
    end
  end

  // reset values
  a_reset_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_cycle |-> rq_ftq_predict == '0 && rq_ftq_fetch == '0 && rq_ftq_prefetch == '0 &&
      rq_ftq_commit_ptr == '0 && rq_ftq_train == '0 && !rq_ftq_pf_valid)
  else $error("FTQ pointers or prefetch hint not reset");

  // pointer order
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_count == live && live <= PTR_W'(FTQ_ENTRIES))
  else $error("FTQ holds %0d live entries, count %0d", $sampled(live), $sampled(rq_ftq_count));

  a_commit_order :
  assert property (@(posedge clk) disable iff (!rst_n) committed <= live)
  else
    $error(
        "commit pointer %0d outside train %0d to predict %0d",
        $sampled(
            rq_ftq_commit_ptr
        ),
        $sampled(
            rq_ftq_train
        ),
        $sampled(
            rq_ftq_predict
        )
    );

  a_fetch_order :
  assert property (@(posedge clk) disable iff (!rst_n) fetched <= prefetched && prefetched <= live)
  else
    $error(
        "fetch %0d and prefetch %0d out of order with train %0d and predict %0d",
        $sampled(
            rq_ftq_fetch
        ),
        $sampled(
            rq_ftq_prefetch
        ),
        $sampled(
            rq_ftq_train
        ),
        $sampled(
            rq_ftq_predict
        )
    );

  a_fetch_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_fetch_valid == (rq_ftq_fetch != rq_ftq_predict))
  else $error("fetch valid %b disagrees with the pointers", $sampled(rq_ftq_fetch_valid));

  a_tr_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_tr_valid == (rq_ftq_train != rq_ftq_commit_ptr))
  else $error("training valid %b disagrees with the pointers", $sampled(rq_ftq_tr_valid));

  // P1 write
  a_p1_not_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_p1_valid |-> live < PTR_W'(FTQ_ENTRIES))
  else $error("P1 write to a full FTQ");

  a_p1_not_with_fix :
  assert property (@(posedge clk) disable iff (!rst_n) !(rq_ftq_p1_valid && rq_bpu_fix_valid))
  else $error("P1 write in the apply cycle of a fix of block %0d", $sampled(rq_bpu_fix_id));

  // fetch port
  a_adv_has_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_fetch_adv && !rq_ftq_fetch_rewind |-> rq_ftq_fetch_valid || rq_ftq_p1_valid)
  else $error("fetch pointer stepped past the predict pointer");

  a_adv_not_in_fix :
  assert property (@(posedge clk) disable iff (!rst_n) !(rq_ftq_fetch_adv && rq_bpu_fix_valid))
  else $error("fetch request in the apply cycle of a fix");

  a_rewind_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_fetch_rewind |-> rewind_from_train < live)
  else $error("fetch rewound to block %0d, which is not live", $sampled(rq_ftq_fetch_rewind_id));

  a_pd_live :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ftq_pd_valid |-> pd_from_train < live)
  else $error("predecode write to block %0d, which is not live", $sampled(rq_ftq_pd_id));

  // fix bus
  a_fix_backend_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_bpu_fix_valid && !rq_bpu_fix_early |-> fix_from_commit < uncommitted)
  else
    $error(
        "backend fix of block %0d outside commit %0d to predict %0d",
        $sampled(
            rq_bpu_fix_id
        ),
        $sampled(
            rq_ftq_commit_ptr
        ),
        $sampled(
            rq_ftq_predict
        )
    );

  a_fix_early_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_bpu_fix_valid && rq_bpu_fix_early |-> fix_from_train < live)
  else $error("early redirect of block %0d, which is not live", $sampled(rq_bpu_fix_id));

  a_fix_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_bpu_fix_valid |=> rq_ftq_fetch == rq_ftq_predict && rq_ftq_prefetch == rq_ftq_predict)
  else $error("fetch or prefetch pointer not at the predict pointer after a fix");

  a_flush_commits :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_bpu_fix_valid && rq_bpu_fix_flush |=> rq_ftq_commit_ptr == rq_ftq_predict)
  else $error("commit pointer not at the predict pointer after a flush");

  a_fix_slot_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_bpu_fix_valid |-> rq_bpu_fix_slot >= rq_ftq_fix_start_slot &&
      rq_bpu_fix_slot <= rq_ftq_fix_fin_end)
  else
    $error(
        "fix at slot %0d of block %0d, which spans slots %0d to %0d",
        $sampled(
            rq_bpu_fix_slot
        ),
        $sampled(
            rq_bpu_fix_id
        ),
        $sampled(
            rq_ftq_fix_start_slot
        ),
        $sampled(
            rq_ftq_fix_fin_end
        )
    );

  // commit and training
  a_commit_count :
  assert property (@(posedge clk) disable iff (!rst_n) PTR_W'(rq_ftq_commit) <= uncommitted)
  else
    $error(
        "commit of %0d blocks with %0d uncommitted", $sampled(rq_ftq_commit), $sampled(uncommitted)
    );

  a_tr_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ftq_tr_pop |-> rq_ftq_tr_valid)
  else $error("training pop with no committed block");

  a_tr_known :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ftq_tr_valid |-> !$isunknown(
      rq_ftq_tr_fields
  ))
  else $error("training fields of block %0d unknown", $sampled(rq_ftq_train[ID_W-1:0]));

  // prefetch
  a_hint_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_pf_hint |-> !hinted[rq_ftq_prefetch[ID_W-1:0]])
  else $error("block %0d hinted twice", $sampled(rq_ftq_prefetch[ID_W-1:0]));

  a_hint_not_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_pf_hint |-> !requested[rq_ftq_prefetch[ID_W-1:0]])
  else $error("block %0d hinted after fetch requested it", $sampled(rq_ftq_prefetch[ID_W-1:0]));

  a_hint_new_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_pf_valid && hint_seen |-> rq_ftq_pf_line != last_hint)
  else $error("line %h hinted twice in a row", $sampled(rq_ftq_pf_line));

  a_hint_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(rq_ftq_pf_valid))
  else $error("prefetch valid unknown");

  a_hint_line_known :
  assert property (@(posedge clk) disable iff (!rst_n) rq_ftq_pf_valid |-> !$isunknown(
      rq_ftq_pf_line
  ))
  else $error("prefetch line unknown");

  // Pointer order and training of every surviving block exactly once, as
  // proved by the fe_ftq tasks of formal/. The model numbers blocks by the
  // interface's id rule and keeps each block's prediction-time fields.
  logic [PTR_W-1:0] model_predict;
  logic [PTR_W-1:0] model_fetch;
  logic [PTR_W-1:0] model_commit;
  logic [PTR_W-1:0] model_train;
  logic [P1_W-1:0] model_fields[FTQ_ENTRIES];

  logic model_write;
  logic [PTR_W-1:0] model_fix_ptr;
  logic model_fix_drop;
  logic [PTR_W-1:0] model_fix_next;
  logic [PTR_W-1:0] model_rewind_ptr;
  logic [PTR_W-1:0] model_live;
  logic [PTR_W-1:0] model_committed;
  logic [PTR_W-1:0] model_fetched;
  logic [P1_W-1:0] model_oldest;

  assign model_write = rq_ftq_p1_valid && !rq_bpu_fix_valid;
  assign model_fix_ptr = model_train + id_distance(rq_bpu_fix_id, model_train[ID_W-1:0]);
  assign model_fix_drop = rq_bpu_fix_flush &&
      rq_bpu_fix_slot == model_fields[rq_bpu_fix_id][P1_W-VPC_W+:RQ_FE_SLOT_W];
  assign model_fix_next = model_fix_drop ? model_fix_ptr : model_fix_ptr + 1'b1;
  assign model_rewind_ptr = model_train + id_distance(
      rq_ftq_fetch_rewind_id, model_train[ID_W-1:0]
  );
  assign model_live = model_predict - model_train;
  assign model_committed = model_commit - model_train;
  assign model_fetched = model_fetch - model_train;
  assign model_oldest = model_fields[model_train[ID_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_predict <= '0;
      model_fetch   <= '0;
      model_commit  <= '0;
      model_train   <= '0;
    end else begin
      if (rq_bpu_fix_valid) begin
        model_predict <= model_fix_next;
        model_fetch   <= model_fix_next;
      end else begin
        model_predict <= model_predict + PTR_W'(model_write);
        if (rq_ftq_fetch_rewind) model_fetch <= model_rewind_ptr;
        else model_fetch <= model_fetch + PTR_W'(rq_ftq_fetch_adv);
      end
      if (rq_bpu_fix_valid && rq_bpu_fix_flush) model_commit <= model_fix_next;
      else model_commit <= model_commit + PTR_W'(rq_ftq_commit);
      model_train <= model_train + PTR_W'(rq_ftq_tr_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && model_write) model_fields[model_predict[ID_W-1:0]] <= rq_ftq_p1_fields;
  end

  // rules the proof assumes that the checks above leave out
  a_rewind_uncommitted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_fetch_rewind && !rq_bpu_fix_valid |-> committed <= rewind_from_train &&
      rewind_from_train < fetched &&
      PTR_W'(rq_ftq_commit) <= rewind_from_train - committed)
  else
    $error(
        "fetch rewound to block %0d, which is committed or not yet fetched",
        $sampled(
            rq_ftq_fetch_rewind_id
        )
    );

  a_commit_fetched :
  assert property (@(posedge clk) disable iff (!rst_n) PTR_W'(rq_ftq_commit) <= fetched - committed)
  else $error("commit of %0d blocks passes the fetch pointer", $sampled(rq_ftq_commit));

  a_fix_commit_older :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_bpu_fix_valid |-> fix_from_commit < uncommitted &&
      PTR_W'(rq_ftq_commit) <= fix_from_commit + PTR_W'(!rq_bpu_fix_flush && !rq_bpu_fix_early))
  else
    $error(
        "commit of %0d blocks in the apply cycle of a fix of block %0d",
        $sampled(
            rq_ftq_commit
        ),
        $sampled(
            rq_bpu_fix_id
        )
    );

  // proved properties
  a_pointer_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      live <= PTR_W'(FTQ_ENTRIES) && committed <= fetched && fetched <= prefetched &&
      prefetched <= live && rq_ftq_count == live)
  else
    $error(
        "FTQ pointers out of order: train %0d, commit %0d, fetch %0d, prefetch %0d, predict %0d",
        $sampled(
            rq_ftq_train
        ),
        $sampled(
            rq_ftq_commit_ptr
        ),
        $sampled(
            rq_ftq_fetch
        ),
        $sampled(
            rq_ftq_prefetch
        ),
        $sampled(
            rq_ftq_predict
        )
    );

  a_model_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_predict == model_predict && rq_ftq_fetch == model_fetch &&
      rq_ftq_commit_ptr == model_commit && rq_ftq_train == model_train &&
      rq_ftq_wr_id == model_predict[ID_W-1:0] &&
      rq_ftq_fetch_valid == (model_fetch != model_predict) &&
      rq_ftq_fetch_id == model_fetch[ID_W-1:0] && model_live <= PTR_W'(FTQ_ENTRIES) &&
      model_committed <= model_fetched && model_fetched <= model_live)
  else
    $error(
        "FTQ predict %0d/%0d, fetch %0d/%0d, commit %0d/%0d, train %0d/%0d (unit/model)",
        $sampled(
            rq_ftq_predict
        ),
        $sampled(
            model_predict
        ),
        $sampled(
            rq_ftq_fetch
        ),
        $sampled(
            model_fetch
        ),
        $sampled(
            rq_ftq_commit_ptr
        ),
        $sampled(
            model_commit
        ),
        $sampled(
            rq_ftq_train
        ),
        $sampled(
            model_train
        )
    );

  a_train_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      rq_ftq_tr_valid == (model_commit != model_train) &&
      (!rq_ftq_tr_valid || (rq_ftq_tr_id == model_train[ID_W-1:0] &&
      rq_ftq_tr_fields[TR_W-1-:P1_W] == model_oldest)))
  else
    $error(
        "training of block %0d does not read the oldest committed block as written",
        $sampled(
            rq_ftq_tr_id
        )
    );

  // how often the order checks met each event
  int written_count = 0;
  int trained_count = 0;
  int fix_count = 0;
  int dropped_count = 0;
  int rewind_count = 0;
  int full_count = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      written_count <= written_count + int'(model_write);
      trained_count <= trained_count + int'(rq_ftq_tr_pop);
      fix_count <= fix_count + int'(rq_bpu_fix_valid);
      if (rq_bpu_fix_valid)
        dropped_count <= dropped_count + int'(PTR_W'(model_predict - model_fix_next));
      rewind_count <= rewind_count + int'(rq_ftq_fetch_rewind && !rq_bpu_fix_valid);
      full_count   <= full_count + int'(model_live == PTR_W'(FTQ_ENTRIES));
    end
  end

  final
    $display(
        "ORDER ftq written %0d trained %0d fixes %0d dropped %0d rewinds %0d full_cycles %0d",
        written_count,
        trained_count,
        fix_count,
        dropped_count,
        rewind_count,
        full_count
    );

endmodule

bind rq_fe_ftq rq_fe_ftq_chk #(
    .FTQ_ENTRIES(FTQ_ENTRIES),
    .PC_W(PC_W)
) u_ftq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rq_ftq_p1_valid(rq_ftq_p1_valid),
    .rq_ftq_p1_fields({
      rq_ftq_p1_start,
      rq_ftq_p1_oor,
      rq_ftq_p1_end,
      rq_ftq_p1_taken,
      rq_ftq_p1_target,
      rq_ftq_p1_hist_idx,
      rq_ftq_p1_btb_hit,
      rq_ftq_p1_btb_way,
      rq_ftq_p1_btb_type,
      rq_ftq_p1_meta
    }),
    .rq_ftq_wr_id(rq_ftq_wr_id),
    .rq_ftq_fetch_valid(rq_ftq_fetch_valid),
    .rq_ftq_fetch_id(rq_ftq_fetch_id),
    .rq_ftq_fetch_adv(rq_ftq_fetch_adv),
    .rq_ftq_fetch_rewind(rq_ftq_fetch_rewind),
    .rq_ftq_fetch_rewind_id(rq_ftq_fetch_rewind_id),
    .rq_ftq_pd_valid(rq_ftq_pd_valid),
    .rq_ftq_pd_id(rq_ftq_pd_id),
    .rq_bpu_fix_valid(rq_bpu_fix_valid),
    .rq_bpu_fix_flush(rq_bpu_fix_flush),
    .rq_bpu_fix_early(rq_bpu_fix_early),
    .rq_bpu_fix_id(rq_bpu_fix_id),
    .rq_bpu_fix_slot(rq_bpu_fix_slot),
    .rq_ftq_commit(rq_ftq_commit),
    .rq_ftq_tr_valid(rq_ftq_tr_valid),
    .rq_ftq_tr_id(rq_ftq_tr_id),
    .rq_ftq_tr_fields({
      rq_ftq_tr_start,
      rq_ftq_tr_oor,
      rq_ftq_tr_pred_end,
      rq_ftq_tr_pred_taken,
      rq_ftq_tr_pred_target,
      rq_ftq_tr_hist_idx,
      rq_ftq_tr_btb_hit,
      rq_ftq_tr_btb_way,
      rq_ftq_tr_btb_type,
      rq_ftq_tr_meta,
      rq_ftq_tr_pd_type,
      rq_ftq_tr_fin_end,
      rq_ftq_tr_fin_taken,
      rq_ftq_tr_fin_target
    }),
    .rq_ftq_tr_pop(rq_ftq_tr_pop),
    .rq_ftq_pf_valid(rq_ftq_pf_valid),
    .rq_ftq_pf_line(rq_ftq_pf_line),
    .rq_ftq_count(rq_ftq_count),
    .rq_ftq_predict(rq_ftq_predict_q),
    .rq_ftq_fetch(rq_ftq_fetch_q),
    .rq_ftq_prefetch(rq_ftq_prefetch_q),
    .rq_ftq_commit_ptr(rq_ftq_commit_q),
    .rq_ftq_train(rq_ftq_train_q),
    .rq_ftq_fix_start_slot(rq_ftq_fix_start_slot),
    .rq_ftq_fix_fin_end(rq_ftq_fin_end_q[rq_bpu_fix_id*RQ_FE_SLOT_W+:RQ_FE_SLOT_W]),
    .rq_ftq_pf_hint(rq_ftq_pf_hint)
);
