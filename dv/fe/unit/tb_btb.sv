// BTB unit testbench, serialized lookups and trainings against the reference model

module tb_btb;

  import rq_fe_pred_pkg::*;

  parameter int RANDOM_OPS = 40000;

  localparam int TAG_W = RQ_FE_BTB_TAG_W;
  localparam int TYPE_W = RQ_FE_TYPE_W;
  localparam int SETS_USED = 3;
  localparam int CHUNKS = 24;
  localparam int MAX_CYCLES = 1000000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  // dut ports
  logic rq_btb_rd_en;
  logic [NS-1:0] rq_btb_rd_idx;
  logic [TAG_W-1:0] rq_btb_rd_tag;
  logic [1:0] rq_btb_rd_start;
  wire [3:0] rq_btb_p1_hit;
  wire [4*2-1:0] rq_btb_p1_way;
  wire [4*TYPE_W-1:0] rq_btb_p1_type;
  wire [4*VPC_W-1:0] rq_btb_p1_target;
  logic [VPC_W-1:0] rq_btb_p1_cmp;
  wire [3:0] rq_btb_p1_target_eq;
  logic rq_btb_wr_en;
  logic [RQ_FE_BTB_KIND_W-1:0] rq_btb_wr_kind;
  logic [1:0] rq_btb_wr_slot;
  logic [1:0] rq_btb_wr_way;
  logic [TYPE_W-1:0] rq_btb_wr_type;
  logic [VPC_W-1:0] rq_btb_wr_target;
  wire rq_btb_wr_done;
  logic rq_btb_walk_en;
  logic [NS-1:0] rq_btb_walk_idx;

  rq_fe_btb #(
      .BTB_SETS(BTB_SETS),
      .PC_W(PC_W)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rq_btb_rd_en(rq_btb_rd_en),
      .rq_btb_rd_idx(rq_btb_rd_idx),
      .rq_btb_rd_tag(rq_btb_rd_tag),
      .rq_btb_rd_start(rq_btb_rd_start),
      .rq_btb_p1_hit(rq_btb_p1_hit),
      .rq_btb_p1_way(rq_btb_p1_way),
      .rq_btb_p1_type(rq_btb_p1_type),
      .rq_btb_p1_target(rq_btb_p1_target),
      .rq_btb_p1_cmp(rq_btb_p1_cmp),
      .rq_btb_p1_target_eq(rq_btb_p1_target_eq),
      .rq_btb_wr_en(rq_btb_wr_en),
      .rq_btb_wr_kind(rq_btb_wr_kind),
      .rq_btb_wr_slot(rq_btb_wr_slot),
      .rq_btb_wr_way(rq_btb_wr_way),
      .rq_btb_wr_type(rq_btb_wr_type),
      .rq_btb_wr_target(rq_btb_wr_target),
      .rq_btb_wr_done(rq_btb_wr_done),
      .rq_btb_walk_en(rq_btb_walk_en),
      .rq_btb_walk_idx(rq_btb_walk_idx)
  );

  rq_fe_btb_model model;

  // chunks of the pool and the ways their last lookup hit
  chunk_t chunks[CHUNKS];
  btb_lookup_t last_lookup[CHUNKS];
  vpc_t targets[8];

  int errors;
  int cycles;
  int lookups, slot_hits, target_eq_hits;
  int writes[4], writes_done[4];
  int replacements, alias_hits;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
    if (errors >= 50) $fatal(1, "stopping after %0d errors", errors);
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > MAX_CYCLES) $fatal(1, "watchdog: no end after %0d cycles", MAX_CYCLES);
  end

  function automatic string kind_name(int kind);
    case (kind)
      RQ_FE_BTB_INSERT: return "insert";
      RQ_FE_BTB_CORRECT: return "correct";
      RQ_FE_BTB_INVALIDATE: return "invalidate";
      default: return "none";
    endcase
  endfunction

  // inputs not in use carry random values
  task automatic drive_idle();
    rq_btb_rd_en = 1'b0;
    rq_btb_rd_idx = NS'($urandom);
    rq_btb_rd_tag = TAG_W'($urandom);
    rq_btb_rd_start = 2'($urandom);
    rq_btb_p1_cmp = {$urandom, $urandom};
    rq_btb_wr_en = 1'b0;
    rq_btb_wr_kind = 2'($urandom);
    rq_btb_wr_slot = 2'($urandom);
    rq_btb_wr_way = 2'($urandom);
    rq_btb_wr_type = 3'($urandom);
    rq_btb_wr_target = {$urandom, $urandom};
    rq_btb_walk_en = 1'b0;
    rq_btb_walk_idx = NS'($urandom);
  endtask

  task automatic reset_and_walk();
    // a falling edge of its own, so the reset is never lost in a time-0 race
    drive_idle();
    rst_n = 1'b1;
    #2;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    model.reset();
    for (int s = 0; s < BTB_SETS; s++) begin
      @(negedge clk);
      drive_idle();
      rq_btb_walk_en = 1'b1;
      rq_btb_walk_idx = NS'(s);
      model.walk_set(s);
    end
    @(negedge clk);
    drive_idle();
  endtask

  // One lookup: the set is read in this cycle and compared slot by slot in
  // the next, with a compare target that is one of the hits or random.
  task automatic lookup(chunk_t chunk, int start, string name, output btb_lookup_t want);
    int set = btb_set(chunk);
    int tag = btb_tag(chunk);
    vpc_t cmp;
    @(negedge clk);
    drive_idle();
    rq_btb_rd_en = 1'b1;
    rq_btb_rd_idx = NS'(set);
    rq_btb_rd_tag = TAG_W'(tag);
    rq_btb_rd_start = 2'(start);
    @(negedge clk);
    drive_idle();
    want = model.lookup(set, tag, start);
    cmp = $urandom_range(3) == 0 ? targets[$urandom_range(7)] : want.target[$urandom_range(3)];
    rq_btb_p1_cmp = cmp;
    #1;
    lookups++;
    if (rq_btb_p1_hit !== want.hit)
      fail($sformatf("%s: hit %b, expected %b (set %0d, tag %h, start %0d)", name, rq_btb_p1_hit,
                     want.hit, set, tag, start));
    for (int k = 0; k < 4; k++) begin
      if (want.hit[k]) begin
        slot_hits++;
        if (want.target[k] == cmp) target_eq_hits++;
        if (rq_btb_p1_way[k*2+:2] !== 2'(want.way[k]) ||
            rq_btb_p1_type[k*TYPE_W+:TYPE_W] !== want.btype[k] ||
            rq_btb_p1_target[k*VPC_W+:VPC_W] !== want.target[k])
          fail($sformatf(
               "%s: slot %0d way %0d type %0d target %h, expected %0d %0d %h (set %0d, tag %h)",
               name,
               k,
               rq_btb_p1_way[k*2+:2],
               rq_btb_p1_type[k*TYPE_W+:TYPE_W],
               rq_btb_p1_target[k*VPC_W+:VPC_W],
               want.way[k],
               want.btype[k],
               want.target[k],
               set,
               tag
               ));
        if (rq_btb_p1_target_eq[k] !== (want.target[k] == cmp))
          fail($sformatf("%s: slot %0d target_eq %b, expected %b (target %h, cmp %h)", name, k,
                         rq_btb_p1_target_eq[k], want.target[k] == cmp, want.target[k], cmp));
      end
    end
  endtask

  // One training: the set is read, then written in the next cycle.
  task automatic train(int kind, chunk_t chunk, int slot, int way, btype_t btype, vpc_t target,
                       string name, output bit done);
    int set = btb_set(chunk);
    int tag = btb_tag(chunk);
    int ways_valid = 0;
    for (int w = 0; w < RQ_FE_BTB_WAYS; w++) ways_valid += model.ways[set][w].valid;
    @(negedge clk);
    drive_idle();
    rq_btb_rd_en = 1'b1;
    rq_btb_rd_idx = NS'(set);
    rq_btb_rd_tag = TAG_W'(tag);
    @(negedge clk);
    drive_idle();
    rq_btb_wr_en = 1'b1;
    rq_btb_wr_kind = 2'(kind);
    rq_btb_wr_slot = 2'(slot);
    rq_btb_wr_way = 2'(way);
    rq_btb_wr_type = btype;
    rq_btb_wr_target = target;
    #1;
    done = model.write(kind, set, tag, way, slot, btype, target);
    writes[kind]++;
    if (done) writes_done[kind]++;
    if (kind == RQ_FE_BTB_INSERT && done && ways_valid == RQ_FE_BTB_WAYS) replacements++;
    if (rq_btb_wr_done !== done)
      fail($sformatf(
           "%s: %s done %b, expected %b (set %0d, tag %h, slot %0d, way %0d)",
           name,
           kind_name(kind),
           rq_btb_wr_done,
           done,
           set,
           tag,
           slot,
           way
           ));
    @(negedge clk);
    drive_idle();
  endtask

  // chunk pool

  // Every chunk lands in one of a few sets. Some are aliases of another:
  // the same set and tag from a chunk that differs in tag bits that cancel,
  // or in bits above the tag.
  task automatic build_pool();
    int sets[SETS_USED];
    for (int s = 0; s < SETS_USED; s++) sets[s] = $urandom_range(BTB_SETS - 1);
    for (int c = 0; c < CHUNKS; c++) begin
      bit [11:0] flip = 12'($urandom);
      case (c % 6)
        4: chunks[c] = chunks[c-1] ^ ((chunk_t'(flip) << 12 | chunk_t'(flip)) << NS);
        5: chunks[c] = chunks[c-2] ^ (chunk_t'($urandom_range(1, 15)) << (NS + 24));
        default:
        chunks[c] = ((chunk_t'($urandom) << NS) | chunk_t'(sets[$urandom_range(SETS_USED-1)])) &
            48'hF_FFFF_FFFF;
      endcase
      last_lookup[c].hit = '0;
    end
    for (int t = 0; t < 8; t++) targets[t] = {$urandom, $urandom};
  endtask

  function automatic btype_t random_type();
    return btype_t'($urandom_range(1, 7));
  endfunction

  // correct and invalidate name the way that hit at prediction, or another
  task automatic random_train(int n);
    int c = $urandom_range(CHUNKS - 1);
    int kind = $urandom_range(1) ? RQ_FE_BTB_INSERT :
        $urandom_range(RQ_FE_BTB_CORRECT, RQ_FE_BTB_INVALIDATE);
    int slot = $urandom_range(3);
    int way = $urandom_range(3);
    bit done;
    if (kind != RQ_FE_BTB_INSERT && last_lookup[c].hit != '0 && $urandom_range(3) != 0) begin
      do slot = $urandom_range(3); while (!last_lookup[c].hit[slot]);
      way = last_lookup[c].way[slot];
    end
    train(kind, chunks[c], slot, way, random_type(), targets[$urandom_range(7)],
          $sformatf("train %0d", n), done);
  endtask

  task automatic random_lookup(int n);
    int c = $urandom_range(CHUNKS - 1);
    lookup(chunks[c], $urandom_range(3), $sformatf("lookup %0d", n), last_lookup[c]);
  endtask

  // Worked by hand from the specification, in a set of its own: five
  // chunks with different tags fill ways 0 to 3, and the fifth replaces way
  // 0 at the pointer, which steps to 1. An invalidated way is then the
  // lowest invalid one and takes the next insert without a pointer step.
  task automatic hand_cases();
    chunk_t fill[6];
    btb_lookup_t seen;
    bit done;
    int set = $urandom_range(BTB_SETS - 1);
    for (int c = 0; c < 6; c++) fill[c] = (chunk_t'(c + 1) << NS) | chunk_t'(set);

    for (int c = 0; c < 4; c++) begin
      train(RQ_FE_BTB_INSERT, fill[c], 2, 0, RQ_FE_TYPE_COND, targets[c], "hand fill", done);
      if (!done) fail("hand fill: model wrote nothing");
    end
    train(RQ_FE_BTB_INSERT, fill[1], 2, 0, RQ_FE_TYPE_JUMP, targets[7], "hand again", done);
    if (done) fail("hand again: model inserted a branch twice");
    lookup(fill[3], 0, "hand fill 3", seen);
    if (seen.hit !== 4'b0100 || seen.way[2] != 3 || seen.target[2] != targets[3])
      fail("hand fill 3: model lookup");

    train(RQ_FE_BTB_INSERT, fill[4], 1, 0, RQ_FE_TYPE_CALL, targets[4], "hand replace", done);
    if (model.ways[set][0].tag != 12'(btb_tag(fill[4])) || model.pointer[set] != 2'd1)
      fail("hand replace: model did not take way 0");
    lookup(fill[0], 0, "hand replaced", seen);
    if (seen.hit !== 4'b0000) fail("hand replaced: model still hits");
    lookup(fill[4], 1, "hand new", seen);
    if (seen.hit !== 4'b0010 || seen.way[1] != 0) fail("hand new: model lookup");

    // a correct of the replaced block's way finds another tag there
    train(RQ_FE_BTB_CORRECT, fill[0], 2, 0, RQ_FE_TYPE_COND, targets[5], "hand stale", done);
    if (done) fail("hand stale: model corrected another block's way");

    train(RQ_FE_BTB_INVALIDATE, fill[2], 2, 2, RQ_FE_TYPE_NONE, '0, "hand invalidate", done);
    train(RQ_FE_BTB_INSERT, fill[5], 3, 0, RQ_FE_TYPE_RET, targets[6], "hand refill", done);
    if (model.ways[set][2].tag != 12'(btb_tag(fill[5])) || model.pointer[set] != 2'd1)
      fail("hand refill: model did not take the invalid way 2");
    lookup(fill[5], 3, "hand refill", seen);
    lookup(fill[5], 0, "hand refill", seen);
    if (seen.hit !== 4'b1000 || seen.way[3] != 2 || seen.btype[3] != RQ_FE_TYPE_RET)
      fail("hand refill: model lookup");

    // the pointer steps on each replacement and wraps
    for (int c = 0; c < 6; c++) begin
      chunk_t extra = (chunk_t'(c + 16) << NS) | chunk_t'(set);
      train(RQ_FE_BTB_INSERT, extra, c % 4, 0, random_type(), targets[c], "hand wrap", done);
      lookup(extra, 0, "hand wrap", seen);
    end
    if (model.pointer[set] != 2'd3) fail("hand wrap: model pointer");
  endtask

  // A way the walk or an invalidation zeroed holds tag 0 and slot 0 but is
  // not valid, so a block of tag 0 neither hits it nor corrects it.
  task automatic zero_tag_cases();
    btb_lookup_t seen;
    bit done;
    for (int n = 0; n < 20; n++) begin
      chunk_t chunk = chunk_t'($urandom_range(BTB_SETS - 1));
      int set = btb_set(chunk);
      lookup(chunk, 0, "zero tag empty", seen);
      train(RQ_FE_BTB_INSERT, chunk, 0, 0, RQ_FE_TYPE_JUMP, targets[n%8], "zero tag insert", done);
      lookup(chunk, 0, "zero tag hit", seen);
      if (!seen.hit[0]) fail("zero tag: model missed its insert");
      train(RQ_FE_BTB_INVALIDATE, chunk, 0, seen.way[0], RQ_FE_TYPE_NONE, '0, "zero tag invalidate",
            done);
      lookup(chunk, 0, "zero tag invalid", seen);
      for (int w = 0; w < RQ_FE_BTB_WAYS; w++) begin
        train(RQ_FE_BTB_CORRECT, chunk, 0, w, RQ_FE_TYPE_JUMP, targets[(n+1)%8], "zero tag correct",
              done);
        train(RQ_FE_BTB_INVALIDATE, chunk, 0, w, RQ_FE_TYPE_NONE, '0, "zero tag invalidate again",
              done);
      end
      lookup(chunk, 0, "zero tag after", seen);
    end
  endtask

  // Two chunks of one set and tag share their entries both ways.
  task automatic alias_cases();
    btb_lookup_t seen;
    bit done;
    for (int n = 0; n < 50; n++) begin
      chunk_t first = {$urandom, $urandom} & 48'hF_FFFF_FFFF;
      bit [11:0] flip = 12'($urandom_range(1, 4095));
      chunk_t second = first ^ ((chunk_t'(flip) << 12 | chunk_t'(flip)) << NS);
      int slot = $urandom_range(3);
      if (btb_set(second) != btb_set(first) || btb_tag(second) != btb_tag(first))
        fail("alias: chunks differ in set or tag");
      train(RQ_FE_BTB_INSERT, first, slot, 0, random_type(), targets[n%8], "alias insert", done);
      lookup(second, 0, "alias lookup", seen);
      if (seen.hit[slot]) alias_hits++;
      train(RQ_FE_BTB_INSERT, second, slot, 0, random_type(), targets[(n+1)%8], "alias again",
            done);
      if (done) fail("alias again: model inserted over its alias");
      train(RQ_FE_BTB_CORRECT, second, slot, seen.way[slot], RQ_FE_TYPE_JUMP, targets[(n+2)%8],
            "alias correct", done);
      lookup(first, 0, "alias corrected", seen);
      if ($urandom_range(1))
        train(RQ_FE_BTB_INVALIDATE, second, slot, seen.way[slot], RQ_FE_TYPE_NONE, '0,
              "alias invalidate", done);
      lookup(first, $urandom_range(3), "alias after", seen);
    end
  endtask

  task automatic random_ops(int count);
    for (int n = 0; n < count; n++) begin
      if ($urandom_range(1)) random_lookup(n);
      else random_train(n);
    end
  endtask

  initial begin
    errors = 0;
    cycles = 0;
    lookups = 0;
    slot_hits = 0;
    target_eq_hits = 0;
    replacements = 0;
    alias_hits = 0;
    foreach (writes[k]) begin
      writes[k] = 0;
      writes_done[k] = 0;
    end
    model = new();
    reset_and_walk();
    build_pool();
    hand_cases();
    zero_tag_cases();
    alias_cases();
    random_ops(RANDOM_OPS);

    $display("tb_btb: %0d lookups, %0d slot hits, %0d target matches", lookups, slot_hits,
             target_eq_hits);
    $display("tb_btb: insert %0d (%0d written, %0d replacing), correct %0d (%0d), invalidate %0d (%0d)",
             writes[RQ_FE_BTB_INSERT], writes_done[RQ_FE_BTB_INSERT], replacements,
             writes[RQ_FE_BTB_CORRECT], writes_done[RQ_FE_BTB_CORRECT],
             writes[RQ_FE_BTB_INVALIDATE], writes_done[RQ_FE_BTB_INVALIDATE]);
    $display("tb_btb: %0d alias hits, %0d errors", alias_hits, errors);
    if (errors == 0 && replacements > 0 && alias_hits > 0 &&
        writes_done[RQ_FE_BTB_CORRECT] > 0 && writes_done[RQ_FE_BTB_INVALIDATE] > 0 &&
        writes_done[RQ_FE_BTB_CORRECT] < writes[RQ_FE_BTB_CORRECT] &&
        writes_done[RQ_FE_BTB_INVALIDATE] < writes[RQ_FE_BTB_INVALIDATE])
      $display("TEST tb_btb PASS");
    else $error("TEST tb_btb FAIL");
    $finish;
  end

endmodule
