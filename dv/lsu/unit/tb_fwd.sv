// Forwarding search unit testbench

module tb_fwd;

  `include "rq_lsu_defs.vh"

  parameter SQ_ENTRIES = 32;
  parameter PADDR_W = 40;
  parameter RANDOM_CASES = 20000;

  localparam SQ_IDX_W = $clog2(SQ_ENTRIES);
  localparam SQ_PTR_W = SQ_IDX_W + 1;
  localparam DW_ADDR_W = PADDR_W - RQ_LSU_DW_OFF_W;
  localparam XLEN = RQ_LSU_XLEN;
  localparam BYTES = RQ_LSU_DW_BYTES;
  localparam OFF_W = RQ_LSU_DW_OFF_W;
  localparam RING = 2 * SQ_ENTRIES;

  typedef logic [SQ_ENTRIES-1:0] vec_t;

  // dut ports
  logic [SQ_PTR_W-1:0] rq_lq_a_sb;
  logic [SQ_PTR_W-1:0] rq_sq_drain_ptr;
  wire [SQ_ENTRIES-1:0] rq_fwd_a_age;
  logic [SQ_ENTRIES-1:0] rq_ld_m_age;
  logic [SQ_PTR_W-1:0] rq_ld_m_sb;
  logic [PADDR_W-1:0] rq_ld_m_addr;
  logic [BYTES-1:0] rq_ld_m_bytes;
  logic [SQ_ENTRIES-1:0] rq_sq_addr_valid;
  logic [SQ_ENTRIES*DW_ADDR_W-1:0] rq_sq_addr;
  logic [SQ_ENTRIES*BYTES-1:0] rq_sq_bytes;
  wire rq_fwd_m_hit;
  wire rq_fwd_m_full;
  wire [SQ_ENTRIES-1:0] rq_fwd_m_hot;
  wire [SQ_PTR_W-1:0] rq_fwd_m_ptr;
  logic [SQ_ENTRIES-1:0] rq_ld_w_fwd_hot;
  logic [SQ_ENTRIES*XLEN-1:0] rq_sq_data;
  wire [XLEN-1:0] rq_fwd_w_data;

  rq_lsu_fwd #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .PADDR_W(PADDR_W)
  ) dut (
      .rq_lq_a_sb(rq_lq_a_sb),
      .rq_sq_drain_ptr(rq_sq_drain_ptr),
      .rq_fwd_a_age(rq_fwd_a_age),
      .rq_ld_m_age(rq_ld_m_age),
      .rq_ld_m_sb(rq_ld_m_sb),
      .rq_ld_m_addr(rq_ld_m_addr),
      .rq_ld_m_bytes(rq_ld_m_bytes),
      .rq_sq_addr_valid(rq_sq_addr_valid),
      .rq_sq_addr(rq_sq_addr),
      .rq_sq_bytes(rq_sq_bytes),
      .rq_fwd_m_hit(rq_fwd_m_hit),
      .rq_fwd_m_full(rq_fwd_m_full),
      .rq_fwd_m_hot(rq_fwd_m_hot),
      .rq_fwd_m_ptr(rq_fwd_m_ptr),
      .rq_ld_w_fwd_hot(rq_ld_w_fwd_hot),
      .rq_sq_data(rq_sq_data),
      .rq_fwd_w_data(rq_fwd_w_data)
  );

  // store-queue picture the cases are built in
  logic entry_valid[SQ_ENTRIES];
  logic [DW_ADDR_W-1:0] entry_addr[SQ_ENTRIES];
  logic [BYTES-1:0] entry_bytes[SQ_ENTRIES];
  logic [XLEN-1:0] entry_data[SQ_ENTRIES];

  int checks;
  int errors;
  int hits;
  int partials;
  int wrapped_hits;

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
    if (errors >= 50) $fatal(1, "stopping after %0d errors", errors);
  endtask

  // reference model

  function automatic int span(input int drain_ptr, input int sb);
    return (sb - drain_ptr + RING) % RING;
  endfunction

  function automatic vec_t model_age(input int drain_ptr, input int sb);
    vec_t age = '0;
    for (int k = 0; k < span(drain_ptr, sb); k++) age[(drain_ptr+k)%SQ_ENTRIES] = 1'b1;
    return age;
  endfunction

  // Walk from the store just older than the boundary back to the drain
  // pointer and stop at the first store that shares a byte with the load.
  task automatic model_search(input int drain_ptr, input int sb, input logic [DW_ADDR_W-1:0] dw,
                              input logic [BYTES-1:0] bytes, output logic hit, output logic full,
                              output vec_t hot, output int ptr);
    hit  = 1'b0;
    full = 1'b0;
    hot  = '0;
    ptr  = 0;
    for (int k = span(drain_ptr, sb) - 1; k >= 0 && !hit; k--) begin
      int p = (drain_ptr + k) % RING;
      int e = p % SQ_ENTRIES;
      if (entry_valid[e] && entry_addr[e] == dw && (entry_bytes[e] & bytes) != '0) begin
        hit = 1'b1;
        full = (entry_bytes[e] & bytes) == bytes;
        hot[e] = 1'b1;
        ptr = p;
      end
    end
  endtask

  // drive and check one case

  task automatic drive_queue();
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      rq_sq_addr_valid[e] = entry_valid[e];
      rq_sq_addr[e*DW_ADDR_W+:DW_ADDR_W] = entry_addr[e];
      rq_sq_bytes[e*BYTES+:BYTES] = entry_bytes[e];
      rq_sq_data[e*XLEN+:XLEN] = entry_data[e];
    end
  endtask

  task automatic check_case(input int drain_ptr, input int sb, input logic [DW_ADDR_W-1:0] dw,
                            input logic [BYTES-1:0] bytes, input string name);
    vec_t age;
    logic hit;
    logic full;
    vec_t hot;
    int ptr;
    logic [XLEN-1:0] want_data;

    age = model_age(drain_ptr, sb);
    model_search(drain_ptr, sb, dw, bytes, hit, full, hot, ptr);
    drive_queue();

    // A: the age mask from the boundary and drain pointer
    rq_sq_drain_ptr = SQ_PTR_W'(drain_ptr);
    rq_lq_a_sb = SQ_PTR_W'(sb);

    // M: the same load a cycle later, with a random low address
    rq_ld_m_age = age;
    rq_ld_m_sb = SQ_PTR_W'(sb);
    rq_ld_m_addr = {dw, OFF_W'($urandom)};
    rq_ld_m_bytes = bytes;

    // W: the entry found, or now and then another one-hot or none
    case ($urandom_range(
        7
    ))
      0: rq_ld_w_fwd_hot = '0;
      1: rq_ld_w_fwd_hot = vec_t'(1) << $urandom_range(SQ_ENTRIES - 1);
      default: rq_ld_w_fwd_hot = hot;
    endcase
    want_data = '0;
    for (int e = 0; e < SQ_ENTRIES; e++) if (rq_ld_w_fwd_hot[e]) want_data = entry_data[e];

    #1;
    checks++;
    if (rq_fwd_a_age !== age)
      fail($sformatf(
           "%s: age %h, expected %h (drain %0d, boundary %0d)",
           name,
           rq_fwd_a_age,
           age,
           drain_ptr,
           sb
           ));
    if (rq_fwd_m_hit !== hit)
      fail($sformatf(
           "%s: hit %b, expected %b (drain %0d, boundary %0d)",
           name,
           rq_fwd_m_hit,
           hit,
           drain_ptr,
           sb
           ));
    if (rq_fwd_m_hot !== hot)
      fail($sformatf(
           "%s: one-hot %h, expected %h (drain %0d, boundary %0d)",
           name,
           rq_fwd_m_hot,
           hot,
           drain_ptr,
           sb
           ));
    if (rq_fwd_m_full !== full)
      fail($sformatf("%s: full %b, expected %b", name, rq_fwd_m_full, full));
    if (hit && rq_fwd_m_ptr !== SQ_PTR_W'(ptr))
      fail($sformatf(
           "%s: pointer %0d, expected %0d (drain %0d, boundary %0d)",
           name,
           rq_fwd_m_ptr,
           ptr,
           drain_ptr,
           sb
           ));
    if (rq_fwd_w_data !== want_data)
      fail($sformatf("%s: data %h, expected %h", name, rq_fwd_w_data, want_data));

    if (hit) hits++;
    if (hit && !full) partials++;
    if (hit && ptr / SQ_ENTRIES != sb / SQ_ENTRIES) wrapped_hits++;
  endtask

  // case builders

  function automatic logic [BYTES-1:0] access_bytes(input int size, input int offset);
    logic [BYTES-1:0] lanes = BYTES'((1 << (1 << size)) - 1);
    return lanes << (offset & ~((1 << size) - 1));
  endfunction

  function automatic logic [BYTES-1:0] random_bytes();
    return access_bytes($urandom_range(3), $urandom_range(BYTES - 1));
  endfunction

  function automatic logic [DW_ADDR_W-1:0] random_dw();
    return DW_ADDR_W'({$urandom, $urandom});
  endfunction

  task automatic clear_queue();
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      entry_valid[e] = 1'b0;
      entry_addr[e]  = random_dw();
      entry_bytes[e] = random_bytes();
      entry_data[e]  = {$urandom, $urandom};
    end
  endtask

  task automatic put_store(input int e, input logic [DW_ADDR_W-1:0] dw, input int size,
                           input int offset);
    entry_valid[e] = 1'b1;
    entry_addr[e]  = dw;
    entry_bytes[e] = access_bytes(size, offset);
  endtask

  // directed cases

  task automatic directed();
    logic [DW_ADDR_W-1:0] dw = DW_ADDR_W'(32'h1000 >> OFF_W);
    logic [DW_ADDR_W-1:0] other;
    int last = SQ_ENTRIES - 1;

    // sd to 0x1000 then sb to 0x1005: lw 0x1004 waits for the sb, lw 0x1000
    // forwards from the sd
    clear_queue();
    put_store(3, dw, 3, 0);
    put_store(4, dw, 0, 5);
    check_case(3, 5, dw, access_bytes(2, 4), "sd-sb lw 0x1004");
    check_case(3, 5, dw, access_bytes(2, 0), "sd-sb lw 0x1000");
    check_case(3, 4, dw, access_bytes(2, 4), "sd only lw 0x1004");
    check_case(4, 5, dw, access_bytes(2, 0), "sb only lw 0x1000");

    // empty and full age ranges over a queue where every entry matches
    for (int e = 0; e < SQ_ENTRIES; e++) put_store(e, dw, 3, 0);
    for (int d = 0; d < RING; d += SQ_ENTRIES / 4 + 1) begin
      check_case(d, d, dw, access_bytes(3, 0), "empty range");
      check_case(d, (d + SQ_ENTRIES) % RING, dw, access_bytes(3, 0), "full range");
      check_case(d, (d + 1) % RING, dw, access_bytes(0, 7), "one older store");
    end

    // across the wrap: the match below the boundary's index is the younger
    clear_queue();
    put_store(last, dw, 2, 0);
    put_store(1, dw, 2, 0);
    check_case(last - 1, SQ_ENTRIES + 2, dw, access_bytes(2, 0), "wrap, both");
    check_case(last - 1, SQ_ENTRIES + 1, dw, access_bytes(2, 0), "wrap, high only");
    check_case(SQ_ENTRIES + last - 1, 2, dw, access_bytes(1, 2), "wrap back to 0");
    entry_valid[1] = 1'b0;
    check_case(last - 1, SQ_ENTRIES + 2, dw, access_bytes(1, 0), "wrap, high valid");

    // one differing address bit never matches
    for (int b = 0; b < DW_ADDR_W; b++) begin
      clear_queue();
      other = dw ^ (DW_ADDR_W'(1) << b);
      put_store(5, dw, 3, 0);
      put_store(6, other, 3, 0);
      check_case(0, 7, dw, access_bytes(3, 0), "address bit");
      check_case(0, 7, other, access_bytes(0, 3), "address bit, other");
    end

    // an older full cover behind a younger partial one is not merged
    clear_queue();
    put_store(8, dw, 3, 0);
    put_store(9, dw, 1, 6);
    check_case(8, 10, dw, access_bytes(2, 4), "partial hides full");
    check_case(8, 10, dw, access_bytes(1, 6), "younger exact cover");
    check_case(8, 10, dw, access_bytes(2, 0), "disjoint younger");
  endtask

  // random cases

  task automatic random_case(input int index);
    logic [DW_ADDR_W-1:0] pool[3];
    int drain_ptr;
    int count;

    pool[0]   = random_dw();
    pool[1]   = pool[0] ^ (DW_ADDR_W'(1) << $urandom_range(DW_ADDR_W - 1));
    pool[2]   = random_dw();

    drain_ptr = $urandom_range(RING - 1);
    case ($urandom_range(
        7
    ))
      0: count = 0;
      1: count = SQ_ENTRIES;
      2: count = $urandom_range(2);
      3: count = SQ_ENTRIES - $urandom_range(2);
      default: count = $urandom_range(SQ_ENTRIES);
    endcase

    // Entries outside the age range get the same addresses too, so a leak
    // through the age mask shows.
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      entry_valid[e] = $urandom_range(3) != 0;
      entry_addr[e]  = pool[$urandom_range(2)];
      entry_bytes[e] = $urandom_range(7) == 0 ? BYTES'($urandom) : random_bytes();
      entry_data[e]  = {$urandom, $urandom};
    end

    check_case(drain_ptr, (drain_ptr + count) % RING, pool[$urandom_range(1)], random_bytes(),
               $sformatf("random %0d", index));
  endtask

  initial begin
    checks = 0;
    errors = 0;
    hits = 0;
    partials = 0;
    wrapped_hits = 0;

    directed();
    for (int i = 0; i < RANDOM_CASES; i++) random_case(i);

    $display("tb_fwd: %0d checks, %0d hits, %0d partial, %0d across the wrap, %0d errors", checks,
             hits, partials, wrapped_hits, errors);
    if (errors == 0 && checks > RANDOM_CASES && hits > 0 && partials > 0 && wrapped_hits > 0)
      $display("TEST tb_fwd PASS");
    else $error("TEST tb_fwd FAIL");
    $finish;
  end

endmodule
