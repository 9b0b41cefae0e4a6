// TAGE unit testbench, serialized lookups and trainings against the reference model

module tb_tage;

  import rq_fe_pred_pkg::*;

  `include "rq_fe_hash.vh"

  parameter int RANDOM_OPS = 40000;
  parameter int CLEAR_ROUNDS = 2;

  localparam int TAGS_W = RQ_FE_TAGS_W;
  localparam int META_W = RQ_FE_META_W;
  localparam int CHUNKS = 8;
  localparam int HISTS = 5;
  localparam int BLOCKS = 24;
  localparam int MAX_CYCLES = 2000000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // dut ports
  logic rq_tage_rd_en;
  logic [N0-1:0] rq_tage_rd_idx0;
  logic [4*NT-1:0] rq_tage_rd_idx;
  logic [TAGS_W-1:0] rq_tage_rd_tag;
  wire [3:0] rq_tage_p1_taken;
  wire [4*META_W-1:0] rq_tage_p1_meta;
  logic [3:0] rq_tage_tr_slot;
  logic [3:0] rq_tage_tr_taken;
  logic [4*META_W-1:0] rq_tage_tr_meta;
  logic [4*NT-1:0] rq_tage_tr_idx;
  wire rq_tage_tr_write;
  logic rq_tage_tr_apply;
  logic rq_tage_tr_apply_write;
  logic rq_tage_walk_en;
  logic [N0-1:0] rq_tage_walk_idx;
  wire rq_tage_ev_write;
  wire rq_tage_ev_alloc;
  wire rq_tage_ev_alloc_fail;
  wire rq_tage_ev_clear;

  rq_fe_tage #(
      .T0_ROWS  (T0_ROWS),
      .TAGE_ROWS(TAGE_ROWS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rq_tage_rd_en(rq_tage_rd_en),
      .rq_tage_rd_idx0(rq_tage_rd_idx0),
      .rq_tage_rd_idx(rq_tage_rd_idx),
      .rq_tage_rd_tag(rq_tage_rd_tag),
      .rq_tage_p1_taken(rq_tage_p1_taken),
      .rq_tage_p1_meta(rq_tage_p1_meta),
      .rq_tage_tr_slot(rq_tage_tr_slot),
      .rq_tage_tr_taken(rq_tage_tr_taken),
      .rq_tage_tr_meta(rq_tage_tr_meta),
      .rq_tage_tr_idx(rq_tage_tr_idx),
      .rq_tage_tr_write(rq_tage_tr_write),
      .rq_tage_tr_apply(rq_tage_tr_apply),
      .rq_tage_tr_apply_write(rq_tage_tr_apply_write),
      .rq_tage_walk_en(rq_tage_walk_en),
      .rq_tage_walk_idx(rq_tage_walk_idx),
      .rq_tage_ev_write(rq_tage_ev_write),
      .rq_tage_ev_alloc(rq_tage_ev_alloc),
      .rq_tage_ev_alloc_fail(rq_tage_ev_alloc_fail),
      .rq_tage_ev_clear(rq_tage_ev_clear)
  );

  rq_fe_tage_model model;

  // blocks of the pool: a chunk, a history, and the last lookup's metadata
  typedef struct {
    chunk_t chunk;
    hist_t hist;
    tage_index_t index;
    bit looked_up;
    tage_pred_t pred;
  } block_t;

  chunk_t chunks[CHUNKS];
  hist_t hists[HISTS];
  block_t pool[BLOCKS];

  int errors;
  int cycles;
  int lookups, trainings, write_trainings, alloc_fails_seen, clears_seen;
  int provider_slots[5];
  int fr4_checks;
  int overlap_checks;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
    if (errors >= 50) $fatal(1, "stopping after %0d errors", errors);
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  // port packing

  function automatic logic [4*NT-1:0] pack_rows(tage_index_t index);
    logic [4*NT-1:0] rows;
    for (int i = 1; i <= 4; i++) rows[(i-1)*NT+:NT] = NT'(index.row[i]);
    return rows;
  endfunction

  function automatic logic [TAGS_W-1:0] pack_tags(tage_index_t index);
    return {
      11'(index.tag[4]), 10'(index.tag[3]), 9'(index.tag[2]), 8'(index.tag[1])
    };
  endfunction

  function automatic logic [4*META_W-1:0] pack_meta(tage_meta_t meta[4]);
    logic [4*META_W-1:0] packed_meta;
    for (int k = 0; k < 4; k++) packed_meta[k*META_W+:META_W] = meta[k];
    return packed_meta;
  endfunction

  function automatic string meta_text(tage_meta_t meta);
    return $sformatf("{final %0d, alt %0d, ctr %0d, P %0d}", meta.final_taken, meta.alt_taken,
                     meta.prov_ctr, meta.prov);
  endfunction

  // Inputs not in use carry random values, so a port read at the wrong time
  // shows.
  task automatic drive_idle();
    rq_tage_rd_en = 1'b0;
    rq_tage_rd_idx0 = N0'($urandom);
    rq_tage_rd_idx = {$urandom, $urandom};
    rq_tage_rd_tag = {$urandom, $urandom};
    rq_tage_tr_slot = 4'($urandom);
    rq_tage_tr_taken = 4'($urandom);
    rq_tage_tr_meta = $urandom;
    rq_tage_tr_idx = {$urandom, $urandom};
    rq_tage_tr_apply = 1'b0;
    rq_tage_tr_apply_write = 1'b0;
    rq_tage_walk_en = 1'b0;
    rq_tage_walk_idx = N0'($urandom);
  endtask

  task automatic drive_read(tage_index_t index);
    rq_tage_rd_en = 1'b1;
    rq_tage_rd_idx0 = N0'(index.row0);
    rq_tage_rd_idx = pack_rows(index);
    rq_tage_rd_tag = pack_tags(index);
  endtask

  task automatic drive_train(tage_train_t block);
    rq_tage_tr_slot = block.slots;
    rq_tage_tr_taken = block.taken;
    rq_tage_tr_meta = pack_meta(block.meta);
    rq_tage_tr_idx = pack_rows(block.index);
  endtask

  task automatic check_no_events(string where);
    if ({rq_tage_ev_write, rq_tage_ev_alloc, rq_tage_ev_alloc_fail, rq_tage_ev_clear} !== 4'b0)
      fail($sformatf("%s: events %b outside an apply cycle", where, {
                     rq_tage_ev_write, rq_tage_ev_alloc, rq_tage_ev_alloc_fail, rq_tage_ev_clear}));
  endtask

  function automatic string train_text(tage_train_t block);
    string text = $sformatf("slots %b taken %b", block.slots, block.taken);
    for (int k = 0; k < 4; k++)
      if (block.slots[k]) text = {text, $sformatf(", slot %0d %s", k, meta_text(block.meta[k]))};
    return text;
  endfunction

  // The write event is expected when the apply writes a row, that is when a
  // new row differs from the row read.
  task automatic check_write_event(tage_events_t want, tage_train_t block, string name);
    if (rq_tage_ev_write !== want.changed)
      fail($sformatf("%s: write event %b, expected %b (%s)", name, rq_tage_ev_write, want.changed,
                     train_text(block)));
  endtask

  // reset and walk

  task automatic reset_and_walk();
    // a falling edge of its own, so the reset is never lost in a time-0 race
    drive_idle();
    rst_n = 1'b1;
    #2;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model.reset();
    for (int r = 0; r < T0_ROWS; r++) begin
      @(negedge clk);
      drive_idle();
      rq_tage_walk_en = 1'b1;
      rq_tage_walk_idx = N0'(r);
      model.walk_row(r);
      #1;
      check_no_events("walk");
    end
    @(negedge clk);
    drive_idle();
  endtask

  // one lookup: read in this cycle, P1 compared in the next

  task automatic lookup(inout block_t block, input string name);
    tage_pred_t want;
    @(negedge clk);
    drive_idle();
    drive_read(block.index);
    #1;
    check_no_events(name);
    @(negedge clk);
    drive_idle();
    #1;
    want = model.predict(block.index);
    lookups++;
    for (int k = 0; k < 4; k++) begin
      logic [META_W-1:0] seen = rq_tage_p1_meta[k*META_W+:META_W];
      provider_slots[want.meta[k].prov]++;
      if (seen !== want.meta[k])
        fail($sformatf(
             "%s: slot %0d meta %h %s, expected %s (chunk %h, history %h)",
             name,
             k,
             seen,
             meta_text(tage_meta_t'(seen)),
             meta_text(want.meta[k]),
             block.chunk,
             block.hist
             ));
    end
    if (rq_tage_p1_taken !== want.taken)
      fail($sformatf("%s: taken %b, expected %b", name, rq_tage_p1_taken, want.taken));
    block.looked_up = 1'b1;
    block.pred = want;
  endtask

  // One training: the decision, then either a read and an apply with the
  // write, or an apply without it in the same cycle.
  task automatic train(tage_train_t block, input string name, output bit wrote);
    bit want_write;
    tage_events_t want;
    @(negedge clk);
    drive_idle();
    drive_train(block);
    #1;
    check_no_events(name);
    want_write = model.changes_array(block);
    if (rq_tage_tr_write !== want_write)
      fail($sformatf("%s: write %b, expected %b", name, rq_tage_tr_write, want_write));

    if (want_write) begin
      @(negedge clk);
      drive_idle();
      drive_train(block);
      drive_read(block.index);
      #1;
      check_no_events(name);
      if (rq_tage_tr_write !== want_write)
        fail($sformatf("%s: write %b in the read cycle, expected %b", name, rq_tage_tr_write,
                       want_write));
      @(negedge clk);
      drive_idle();
      drive_train(block);
    end
    rq_tage_tr_apply = 1'b1;
    rq_tage_tr_apply_write = want_write;
    #1;
    want = model.train(block, want_write);
    check_write_event(want, block, name);
    if ({rq_tage_ev_alloc, rq_tage_ev_alloc_fail, rq_tage_ev_clear} !== {
            want.alloc, want.alloc_fail, want.clear})
      fail($sformatf(
           "%s: events write %b alloc %b fail %b clear %b, expected %b %b %b %b (%s)",
           name,
           rq_tage_ev_write,
           rq_tage_ev_alloc,
           rq_tage_ev_alloc_fail,
           rq_tage_ev_clear,
           want.write,
           want.alloc,
           want.alloc_fail,
           want.clear,
           train_text(block)
           ));
    trainings++;
    if (want_write) write_trainings++;
    if (want.alloc_fail) alloc_fails_seen++;
    if (want.clear) clears_seen++;
    wrote = want_write;
    @(negedge clk);
    drive_idle();
  endtask

  // block pool

  function automatic block_t make_block(chunk_t chunk, hist_t hist);
    block_t block;
    block.chunk = chunk;
    block.hist = hist;
    block.index = tage_index(chunk, hist);
    block.looked_up = 1'b0;
    return block;
  endfunction

  // Chunks share their tag bits and differ in pairs of row bits that cancel
  // in the row hash, so rows and tags collide across the pool.
  task automatic build_pool();
    chunk_t base = chunk_t'({$urandom, $urandom}) & 48'hF_FFFF_FFFF;
    for (int c = 0; c < CHUNKS; c++) begin
      bit [7:0] flip = 8'($urandom);
      case (c % 4)
        0: chunks[c] = base ^ chunk_t'(c);
        1: chunks[c] = chunks[c-1] ^ {flip, flip};
        2: chunks[c] = base ^ (chunk_t'($urandom_range(3)) << 16);
        default: chunks[c] = chunk_t'($urandom) & 48'hFFFF;
      endcase
    end
    hists[0] = '0;
    for (int h = 1; h < HISTS; h++) hists[h] = {$urandom, $urandom};
    hists[HISTS-1] = hists[1] ^ (hist_t'(1) << 40);
    for (int b = 0; b < BLOCKS; b++)
      pool[b] = make_block(chunks[$urandom_range(CHUNKS - 1)], hists[$urandom_range(HISTS - 1)]);
  endtask

  // a training of a legal shape: only the highest trained slot can be
  // taken or have a wrong final direction
  function automatic tage_meta_t random_meta();
    tage_meta_t meta;
    meta.prov = 3'($urandom_range(4));
    meta.prov_ctr = meta.prov == 0 ? 3'($urandom_range(3)) : 3'($urandom);
    meta.alt_taken = 1'($urandom);
    meta.final_taken = 1'($urandom);
    return meta;
  endfunction

  function automatic tage_train_t random_train(block_t block);
    tage_train_t trained;
    int last = -1;
    bit use_lookup = block.looked_up && $urandom_range(3) != 0;
    trained.index = block.index;
    trained.taken = 4'($urandom);
    trained.slots = 4'($urandom_range(1, 15));
    for (int k = 0; k < 4; k++) trained.meta[k] = use_lookup ? block.pred.meta[k] : random_meta();
    for (int k = 0; k < 4; k++) if (trained.slots[k]) last = k;
    for (int k = 0; k < last; k++) begin
      if (trained.slots[k]) begin
        trained.taken[k] = 1'b0;
        if (trained.meta[k].final_taken) trained.slots[k] = 1'b0;
      end
    end
    return trained;
  endfunction

  // hashes of the package against the shared include

  task automatic check_hashes();
    for (int n = 0; n < 2000; n++) begin
      chunk_t chunk = {$urandom, $urandom};
      hist_t hist = {$urandom, $urandom};
      if (t0_row(chunk) != int'(rq_fe_t0_index(chunk, N0)))
        fail($sformatf("hash: T0 row of %h", chunk));
      if (btb_set(chunk) != int'(rq_fe_btb_index(chunk, NS)) ||
          btb_tag(chunk) != int'(rq_fe_btb_tag(chunk, NS)))
        fail($sformatf("hash: BTB set or tag of %h", chunk));
      for (int i = 1; i <= 4; i++) begin
        if (tage_row(chunk, hist, i) != int'(rq_fe_tage_index(chunk, hist, hist_length(i), NT)))
          fail($sformatf("hash: T%0d row of %h, %h", i, chunk, hist));
        if (tage_tag(chunk, hist, i) != int'(rq_fe_tage_tag(chunk, hist, hist_length(i),
                                                              tag_width(i))))
          fail($sformatf("hash: T%0d tag of %h, %h", i, chunk, hist));
      end
    end
  endtask

  // Worked by hand from the specification, on freshly walked arrays: chunk
  // 0x10000 has tag 1 in every table, so nothing matches and T0 provides.
  // A taken outcome moves T0 to 1 and allocates T2 (the LFSR's 0xACE1 has
  // bit 0 set), which then provides weakly and yields to T0. A second taken
  // outcome moves T2 to 5, sets its useful bit, moves the use-alternate
  // counter to 7 and allocates T4 (LFSR 0x59C3), which then provides taken.
  task automatic check_expected(block_t block, bit [7:0] want_meta0, bit [3:0] want_taken,
                                input string name);
    tage_pred_t pred = model.predict(block.index);
    if (pred.meta[0] !== want_meta0 || pred.taken !== want_taken)
      fail($sformatf("%s: model gives meta %h taken %b, worked %h %b", name, pred.meta[0],
                     pred.taken, want_meta0, want_taken));
    if (rq_tage_p1_meta[7:0] !== want_meta0 || rq_tage_p1_taken !== want_taken)
      fail($sformatf("%s: dut gives meta %h taken %b, worked %h %b", name, rq_tage_p1_meta[7:0],
                     rq_tage_p1_taken, want_meta0, want_taken));
  endtask

  task automatic hand_cases();
    block_t block = make_block(48'h1_0000, '0);
    block_t zero_tag = make_block(48'h0_1234, '0);
    tage_train_t trained;
    bit wrote;

    lookup(zero_tag, "hand zero tag");
    for (int k = 0; k < 4; k++)
      if (zero_tag.pred.meta[k] !== 8'h04) fail("hand zero tag: model expected T4 provider 0x04");

    lookup(block, "hand 1");
    check_expected(block, 8'h00, 4'b0000, "hand 1");
    trained.index = block.index;
    trained.slots = 4'b0001;
    trained.taken = 4'b0001;
    trained.meta = block.pred.meta;
    train(trained, "hand 1 train", wrote);
    if (!wrote || model.lfsr !== 16'h59C3 || model.tick !== 0)
      fail($sformatf("hand 1 train: write %b lfsr %h tick %0d", wrote, model.lfsr, model.tick));

    lookup(block, "hand 2");
    check_expected(block, 8'h22, 4'b0000, "hand 2");
    trained.meta = block.pred.meta;
    train(trained, "hand 2 train", wrote);
    if (model.use_alt !== 4'd7 || model.lfsr !== 16'hB387)
      fail($sformatf("hand 2 train: use-alternate %0d lfsr %h", model.use_alt, model.lfsr));

    lookup(block, "hand 3");
    check_expected(block, 8'hE4, 4'b0001, "hand 3");
  endtask

  // Design review FR-4 at unit level: a lookup straight after a training
  // write reads the new rows. The bpu never puts a training read or write
  // between a lookup's read and its P1, so this is the only order to check.
  task automatic fr4_back_to_back();
    for (int n = 0; n < 200; n++) begin
      int b = $urandom_range(BLOCKS - 1);
      tage_train_t trained = random_train(pool[b]);
      bit wrote;
      // one slot with a counter that moves either way, so the block writes
      trained.slots = 4'b0001 << $urandom_range(3);
      for (int k = 0; k < 4; k++) if (trained.slots[k]) trained.meta[k].prov_ctr = 3'd1;
      train_then_lookup(trained, pool[b], wrote);
      if (wrote) fr4_checks++;
    end
  endtask

  // the apply-with-write cycle is followed at once by the lookup's read
  task automatic train_then_lookup(tage_train_t trained, inout block_t block, output bit wrote);
    bit want_write;
    tage_events_t want;
    tage_pred_t pred;
    @(negedge clk);
    drive_idle();
    drive_train(trained);
    #1;
    want_write = model.changes_array(trained);
    if (rq_tage_tr_write !== want_write)
      fail($sformatf("FR-4: write %b, expected %b", rq_tage_tr_write, want_write));
    wrote = want_write;
    if (!want_write) return;
    @(negedge clk);
    drive_idle();
    drive_train(trained);
    drive_read(trained.index);
    @(negedge clk);
    drive_idle();
    drive_train(trained);
    rq_tage_tr_apply = 1'b1;
    rq_tage_tr_apply_write = 1'b1;
    #1;
    want = model.train(trained, 1'b1);
    if ({rq_tage_ev_alloc, rq_tage_ev_alloc_fail, rq_tage_ev_clear} !== {
            want.alloc, want.alloc_fail, want.clear})
      fail("FR-4: events differ");
    trainings++;
    write_trainings++;
    @(negedge clk);
    drive_idle();
    drive_read(block.index);
    @(negedge clk);
    drive_idle();
    #1;
    pred = model.predict(block.index);
    lookups++;
    if (rq_tage_p1_meta !== pack_meta(pred.meta) || rq_tage_p1_taken !== pred.taken)
      fail($sformatf("FR-4: lookup after the write gives meta %h taken %b, expected %h %b",
                     rq_tage_p1_meta, rq_tage_p1_taken, pack_meta(pred.meta), pred.taken));
    block.looked_up = 1'b1;
    block.pred = pred;
  endtask

  // A training decided and read in the P1 cycle of a lookup, as the bpu
  // may do. The lookup's P1 gives the rows of its own read.
  task automatic lookup_then_train(inout block_t block, input tage_train_t trained);
    bit want_write;
    tage_events_t want;
    tage_pred_t pred;
    @(negedge clk);
    drive_idle();
    drive_read(block.index);
    @(negedge clk);
    drive_idle();
    drive_train(trained);
    want_write = model.changes_array(trained);
    if (want_write) drive_read(trained.index);
    #1;
    if (rq_tage_tr_write !== want_write)
      fail($sformatf("P1 overlap: write %b, expected %b", rq_tage_tr_write, want_write));
    pred = model.predict(block.index);
    lookups++;
    overlap_checks++;
    if (rq_tage_p1_meta !== pack_meta(pred.meta) || rq_tage_p1_taken !== pred.taken)
      fail($sformatf("P1 overlap: lookup gives meta %h taken %b, expected %h %b (read %0d)",
                     rq_tage_p1_meta, rq_tage_p1_taken, pack_meta(pred.meta), pred.taken,
                     want_write));
    block.looked_up = 1'b1;
    block.pred = pred;
    if (want_write) begin
      @(negedge clk);
      drive_idle();
      drive_train(trained);
    end
    rq_tage_tr_apply = 1'b1;
    rq_tage_tr_apply_write = want_write;
    #1;
    want = model.train(trained, want_write);
    check_write_event(want, trained, "P1 overlap");
    if ({rq_tage_ev_alloc, rq_tage_ev_alloc_fail, rq_tage_ev_clear} !== {
            want.alloc, want.alloc_fail, want.clear})
      fail("P1 overlap: events differ");
    trainings++;
    if (want_write) write_trainings++;
    @(negedge clk);
    drive_idle();
  endtask

  task automatic p1_overlap();
    for (int n = 0; n < 400; n++) begin
      int b = $urandom_range(BLOCKS - 1);
      lookup_then_train(pool[b], random_train(pool[$urandom_range(BLOCKS - 1)]));
    end
  endtask

  // Useful bits set at every table of a few rows, then wrong predictions
  // from T0 that find no candidate until the tick reaches 127.
  task automatic useful_clear();
    int b = $urandom_range(BLOCKS - 1);
    int clears_before = clears_seen;
    tage_train_t trained;
    bit wrote;
    trained.index = pool[b].index;
    for (int round = 0; round < 300 && clears_seen == clears_before; round++) begin
      for (int i = 1; i <= 4; i++) begin
        trained.slots = 4'b1111;
        trained.taken = 4'b0000;
        for (int k = 0; k < 4; k++) begin
          trained.meta[k] = '{final_taken: 1'b0, alt_taken: 1'b1, prov_ctr: 3'd0, prov: 3'(i)};
        end
        train(trained, "useful set", wrote);
      end
      trained.slots = 4'b1000;
      trained.taken = 4'b1000;
      for (int k = 0; k < 4; k++)
        trained.meta[k] = '{final_taken: 1'b0, alt_taken: 1'b0, prov_ctr: 3'd3, prov: 3'd0};
      repeat (4) train(trained, "alloc fail", wrote);
    end
    if (clears_seen == clears_before) fail("useful clear: the tick never reached 127");
  endtask

  // The whole predictor model on streams worked by hand from the
  // specification. No dut is involved.
  localparam bit [31:0] ADDI = 32'h0000_0013;
  localparam bit [31:0] BNE = 32'h0000_0063;
  localparam bit [31:0] JAL_RA = 32'h0000_00EF;
  localparam bit [31:0] JAL_X0 = 32'h0000_006F;
  localparam bit [31:0] RET = 32'h0000_8067;

  task automatic model_check(bit ok, string what);
    if (!ok) fail($sformatf("model: %s", what));
  endtask

  // One chunk at 0x1000 looping on a bne in slot 3. Iteration 1 misses the
  // BTB and inserts it. Iteration 2 is indexed with an empty history, so the
  // walked tag-0 entries match and T4 provides not taken (its counter goes
  // to 1). Iteration 3 (history 1) has no provider: T0 says not taken, moves
  // to 1, and T2 is allocated. Iteration 4 (history 11) is the same and T0
  // moves to 2, after which T0 or a new taken entry predicts taken. The
  // exit is the fifth mispredict. Then the bne becomes an addi, which the
  // BTB predicts taken, so the way is invalidated.
  task automatic model_loop();
    rq_fe_pred_model pred = new();
    int iterations = 200;
    for (int n = 0; n < iterations; n++) begin
      for (int k = 0; k < 3; k++) pred.commit(64'h1000 + 4 * k, ADDI, 64'h1004 + 4 * k);
      pred.commit(64'h100C, BNE, n == iterations - 1 ? 64'h1010 : 64'h1000);
      case (n)
        0: begin
          model_check(pred.cond_mispredicts == 1, "loop 1: mispredicts");
          model_check(pred.btb.ways[0][0].valid && pred.btb.ways[0][0].tag == 12'h001 &&
                        pred.btb.ways[0][0].slot == 2'd3 &&
                        pred.btb.ways[0][0].btype == RQ_FE_TYPE_COND &&
                        pred.btb.ways[0][0].target == vpc_t'(38'h400), "loop 1: BTB insert");
          model_check(pred.hist == 64'h1 && pred.hist_prev == 64'h0, "loop 1: history");
        end
        1: begin
          model_check(pred.cond_mispredicts == 2, "loop 2: mispredicts");
          model_check(pred.tage.entries[4][1][3].ctr == 3'd1, "loop 2: T4 counter");
          model_check(pred.tage.allocs == 0, "loop 2: no allocation");
        end
        2: begin
          model_check(pred.cond_mispredicts == 3, "loop 3: mispredicts");
          model_check(pred.tage.t0[10'h100][3] == 2'd1, "loop 3: T0 counter");
          model_check(pred.tage.entries[2][0][3].tag == 11'd3 &&
                        pred.tage.entries[2][0][3].ctr == 3'd4, "loop 3: T2 allocation");
          model_check(pred.tage.lfsr == 16'h59C3, "loop 3: LFSR");
        end
        3: begin
          model_check(pred.cond_mispredicts == 4, "loop 4: mispredicts");
          model_check(pred.tage.entries[2][2][3].tag == 11'd5 &&
                        pred.tage.entries[2][2][3].ctr == 3'd4, "loop 4: T2 allocation");
        end
        default: ;
      endcase
    end
    model_check(pred.insns == 4 * iterations && pred.cond_branches == iterations &&
                  pred.blocks == iterations, "loop: counts");
    model_check(pred.cond_mispredicts == 5, $sformatf(
                "loop: %0d mispredicts, worked 5", pred.cond_mispredicts));

    $display("tb_tage: model loop of %0d iterations, %0d mispredicts, %0d allocations", iterations,
             pred.cond_mispredicts, pred.tage.allocs);
    for (int k = 0; k < 4; k++) pred.commit(64'h1000 + 4 * k, ADDI, 64'h1004 + 4 * k);
    model_check(!pred.btb.ways[0][0].valid, "loop: BTB way not invalidated");
    model_check(pred.cond_mispredicts == 5, "loop: addi counted as a branch");
  endtask

  // Two calls of one return in a chunk at 0x2000 and a jump back. The
  // first round misses the BTB at both calls, the first return and the
  // jump (four redirects); the second return already hits with the stack's
  // 0x2008. After that every block is predicted.
  task automatic model_calls();
    rq_fe_pred_model pred = new();
    for (int n = 0; n < 50; n++) begin
      pred.commit(64'h2000, JAL_RA, 64'h3000);
      pred.commit(64'h3000, RET, 64'h2004);
      pred.commit(64'h2004, JAL_RA, 64'h3000);
      pred.commit(64'h3000, RET, 64'h2008);
      pred.commit(64'h2008, JAL_X0, 64'h2000);
      if (n == 0) model_check(pred.redirects == 4, $sformatf(
                              "calls 1: %0d redirects, worked 4", pred.redirects));
      model_check(pred.ras.top_pos == 0, "calls: stack not back at 0");
    end
    $display("tb_tage: model calls, %0d redirects in %0d blocks", pred.redirects, pred.blocks);
    model_check(pred.redirects == 4 && pred.blocks == 250 && pred.cond_branches == 0,
                $sformatf("calls: %0d redirects, %0d blocks", pred.redirects, pred.blocks));
  endtask

  task automatic random_ops(int count);
    bit wrote;
    for (int n = 0; n < count; n++) begin
      int b = $urandom_range(BLOCKS - 1);
      if ($urandom_range(1)) lookup(pool[b], $sformatf("lookup %0d", n));
      else train(random_train(pool[b]), $sformatf("train %0d", n), wrote);
      if ($urandom_range(499) == 0) pool[b] = make_block(chunks[$urandom_range(CHUNKS - 1)], {
        $urandom, $urandom
      });
    end
  endtask

  initial begin
    errors = 0;
    cycles = 0;
    lookups = 0;
    trainings = 0;
    write_trainings = 0;
    alloc_fails_seen = 0;
    clears_seen = 0;
    fr4_checks = 0;
    overlap_checks = 0;
    foreach (provider_slots[i]) provider_slots[i] = 0;
    model = new();
    check_hashes();
    model_loop();
    model_calls();
    reset_and_walk();
    hand_cases();
    build_pool();
    random_ops(RANDOM_OPS / 2);
    fr4_back_to_back();
    p1_overlap();
    for (int r = 0; r < CLEAR_ROUNDS; r++) useful_clear();
    random_ops(RANDOM_OPS / 2);

    $display("tb_tage: %0d lookups, %0d trainings, %0d with a write, %0d FR-4 lookups, %0d overlaps",
             lookups, trainings, write_trainings, fr4_checks, overlap_checks);
    $display("tb_tage: %0d allocations, %0d failed, %0d useful clears, tick %0d, use-alternate %0d",
             model.allocs, model.alloc_fails, model.clears, model.tick, model.use_alt);
    $display("tb_tage: provider slots T0 %0d T1 %0d T2 %0d T3 %0d T4 %0d", provider_slots[0],
             provider_slots[1], provider_slots[2], provider_slots[3], provider_slots[4]);
    $display("tb_tage: %0d errors", errors);
    if (errors == 0 && model.allocs > 0 && model.alloc_fails > 0 && model.clears >= CLEAR_ROUNDS &&
        fr4_checks > 0)
      $display("TEST tb_tage PASS");
    else $error("TEST tb_tage FAIL");
    $finish;
  end

endmodule
