// Directed test of carries and borrows in the effective-address add

  int addr_cases;
  int addr_faults;
  int addr_crossings;

  function automatic longint unsigned addr_effective(longint unsigned base, bit [11:0] imm);
    return base + {{52{imm[11]}}, imm};
  endfunction

  function automatic bit [3:0] addr_cause(bit is_store, longint unsigned addr, bit [1:0] size);
    if (addr % size_bytes(size) != 0) return is_store ? CAUSE_ST_MISALIGN : CAUSE_LD_MISALIGN;
    if ((addr >> PADDR_W) != 0) return is_store ? CAUSE_ST_FAULT : CAUSE_LD_FAULT;
    return CAUSE_NONE;
  endfunction

  // random multiple of step in [low, high]
  function automatic int addr_pick(int step, int low, int high);
    return low + step * int'($urandom % ((high - low) / step + 1));
  endfunction

  function automatic void addr_fix_imm(int index, bit [11:0] imm);
    u_core.prog[index].imm_fixed = 1;
    u_core.prog[index].imm = imm;
  endfunction

  // The core model derives the base from the address and the immediate, so
  // we check that it drove the base the case was built from.
  function automatic bit addr_base_ok(string name, int uid, longint unsigned base, bit [11:0] imm);
    if (u_core.insts[uid].base == base && u_core.insts[uid].imm == imm) return 1;
    fail($sformatf("%s: issued with base %h imm %h", name, u_core.insts[uid].base, u_core.insts[uid].imm));
    return 0;
  endfunction

  task automatic addr_store(string label, longint unsigned base, bit [11:0] imm, bit [1:0] size);
    string name;
    longint unsigned addr;
    longint unsigned previous;
    longint unsigned data;
    longint unsigned lanes;
    bit [36:0] dw;
    bit [7:0] mask;
    bit [3:0] cause;
    int index;
    int uid;
    int rob;
    int a;
    int first;
    int written;
    int writes;

    addr = addr_effective(base, imm);
    cause = addr_cause(1, addr, size);
    name = $sformatf("%s: store of %0d bytes, base %h imm %h", label, size_bytes(size), base, imm);
    dw = addr[PADDR_W-1:3];
    mask = byte_mask(addr, size);
    previous = u_cache.read(dw);
    data = ctrl_data();
    first = cycle;
    index = ctrl_push_store(addr, size, data, 0);
    addr_fix_imm(index, imm);
    ctrl_wait_taken(index, uid);
    if (uid < 0) return;
    if (!addr_base_ok(name, uid, base, imm)) return;
    rob = ctrl_rob(uid);
    a = u_core.insts[uid].a_cycle;
    ctrl_wait_done();

    // completion
    if (!ctrl_match("st_cmp", rob, a + 2)) fail($sformatf("%s: no completion in A+2", name));
    else begin
      if (ctrl_log[a+2].st_cmp_cause !== cause)
        fail($sformatf("%s: cause %0d, expected %0d", name, ctrl_log[a+2].st_cmp_cause, cause));
      if (ctrl_log[a+2].st_cmp_addr !== addr)
        fail($sformatf("%s: completion address %h, expected %h", name, ctrl_log[a+2].st_cmp_addr, addr));
    end

    // cache write
    writes = ctrl_count("write", -1, first, cycle);
    if (cause != CAUSE_NONE) begin
      if (writes != 0) fail($sformatf("%s: %0d cache writes, expected none", name, writes));
      if (u_cache.read(dw) != previous) fail($sformatf("%s: doubleword %h changed", name, dw));
      return;
    end
    written = ctrl_find("write", dw, first, cycle);
    lanes = u_core.lane_bits(mask);
    if (written < 0 || writes != 1) begin
      fail($sformatf("%s: %0d cache writes, none or more than one to doubleword %h", name, writes, dw));
      return;
    end
    if (ctrl_log[written].dc_st_mask !== mask ||
        (ctrl_log[written].dc_st_data & lanes) !== ((data << (8 * addr[2:0])) & lanes))
      fail($sformatf("%s: written with mask %b data %h, expected mask %b data %h", name,
                     ctrl_log[written].dc_st_mask, ctrl_log[written].dc_st_data, mask, data << (8 * addr[2:0])));
  endtask

  task automatic addr_load(string label, longint unsigned base, bit [11:0] imm, bit [1:0] size);
    string name;
    longint unsigned addr;
    longint unsigned expected;
    bit [36:0] dw;
    bit [3:0] cause;
    bit is_signed;
    int tag;
    int index;
    int uid;
    int rob;
    int a;
    int done;

    addr = addr_effective(base, imm);
    cause = addr_cause(0, addr, size);
    is_signed = 1'($urandom);
    name = $sformatf("%s: load of %0d bytes, base %h imm %h", label, size_bytes(size), base, imm);
    dw = addr[PADDR_W-1:3];
    expected = extract(u_cache.read(dw), addr, size, is_signed);
    tag = ctrl_tag();
    index = ctrl_push_load(addr, size, is_signed, tag, 0);
    addr_fix_imm(index, imm);
    ctrl_wait_taken(index, uid);
    if (uid < 0) return;
    if (!addr_base_ok(name, uid, base, imm)) return;
    rob = ctrl_rob(uid);
    a = u_core.insts[uid].a_cycle;
    ctrl_wait_done();

    // completion
    done = ctrl_find("ld_cmp", rob, a + 2, cycle);
    if (done < 0) begin
      fail($sformatf("%s: no completion", name));
      return;
    end
    if (ctrl_log[done].ld_cmp_cause !== cause)
      fail($sformatf("%s: cause %0d, expected %0d", name, ctrl_log[done].ld_cmp_cause, cause));
    if (ctrl_log[done].ld_cmp_addr !== addr)
      fail($sformatf("%s: completion address %h, expected %h", name, ctrl_log[done].ld_cmp_addr, addr));

    // faulting load
    if (cause != CAUSE_NONE) begin
      if (done != a + 2) fail($sformatf("%s: completes in %0d, A was %0d", name, done, a));
      if (ctrl_find("req", -1, a + 1, a + 1) >= 0) fail($sformatf("%s: cache request in M", name));
      if (!ctrl_match("cancel", tag, a + 2)) fail($sformatf("%s: no cancel of tag %0d in W", name, tag));
      if (ctrl_find("wake", tag, a + 2, cycle) >= 0) fail($sformatf("%s: wakeup of tag %0d", name, tag));
      if (ctrl_find("wb", tag, a + 2, cycle) >= 0) fail($sformatf("%s: writeback of tag %0d", name, tag));
      return;
    end

    // value
    if (ctrl_find("req", dw, a + 1, done) < 0) fail($sformatf("%s: no cache request for doubleword %h", name, dw));
    if (!ctrl_match("wb", tag, done + 1)) fail($sformatf("%s: no writeback of tag %0d in %0d", name, tag, done + 1));
    else if (ctrl_log[done+1].wb_data !== expected)
      fail($sformatf("%s: loads %h, expected %h", name, ctrl_log[done+1].wb_data, expected));
  endtask

  // A store and then a load with the same base and immediate, so a
  // non-faulting load reads back the store's bytes from the cache.
  task automatic addr_case(string label, longint unsigned base, int imm, bit [1:0] size);
    addr_cases++;
    if ((addr_effective(base, 12'(imm)) >> 12) != (base >> 12)) addr_crossings++;
    if (addr_cause(0, addr_effective(base, 12'(imm)), size) != CAUSE_NONE) addr_faults++;
    addr_store(label, base, 12'(imm), size);
    addr_load(label, base, 12'(imm), size);
  endtask

  // Three crossings of the boundary each way: a random one, the shortest and
  // the widest the immediate allows. Going up, the base is below the boundary
  // and the address above it, and going down the other way round.
  task automatic addr_cross(string label, longint unsigned boundary, bit [1:0] size);
    int bytes;
    int below;
    int above;
    bytes = size_bytes(size);

    // upwards
    below = addr_pick(bytes, bytes, 1024);
    above = addr_pick(bytes, 0, 1024 - bytes);
    addr_case({label, ", up"}, boundary - below, below + above, size);
    addr_case({label, ", up by one access"}, boundary - bytes, bytes, size);
    below = addr_pick(bytes, bytes, 2048 - bytes);
    addr_case({label, ", up by the largest immediate"}, boundary - below, 2048 - bytes, size);

    // downwards
    below = addr_pick(bytes, bytes, 1024);
    above = addr_pick(bytes, 0, 1024);
    addr_case({label, ", down"}, boundary + above, -(above + below), size);
    addr_case({label, ", down by one access"}, boundary, -bytes, size);
    below = addr_pick(bytes, bytes, 2048);
    addr_case({label, ", down by the smallest immediate"}, boundary + 2048 - below, -2048, size);
  endtask

  task automatic test_addr_carry();
    longint unsigned ones;
    longint unsigned high;
    ones = 64'h0000_00ff_ffff_f000;
    ctrl_setup();
    for (int size = 0; size < 4; size++) begin
      bit [1:0] s;
      int bytes;
      s = 2'(size);
      bytes = size_bytes(s);

      // page boundary, in range
      addr_cross("bit 12", ctrl_line() + 64'h1000, s);

      // top of the physical range
      addr_cross("bit 40", 64'd1 << PADDR_W, s);

      // top of the 64-bit space
      addr_cross("bit 64", 0, s);

      // bits 12 to 39 all ones under a random upper part
      high = longint'(1 + $urandom % 24'hfffffe) << PADDR_W;
      addr_cross("bits 12 to 39 ones", high + (64'd1 << PADDR_W), s);

      // bits 12 to 39 all ones without a carry out of bit 12
      addr_case("ones, no carry", ones + addr_pick(bytes, 0, 1024), addr_pick(bytes, 0, 1024), s);
      addr_case("ones, negative with carry", ones + 64'h800 + addr_pick(bytes, 0, 1024), -2048, s);
      addr_case("ones, last in range", ones + 64'h800, 2048 - bytes, s);

      // misaligned wins over a range crossing
      if (bytes > 1) begin
        addr_case("misaligned into bit 40", (64'd1 << PADDR_W) - 8, 8 + 1, s);
        addr_case("misaligned out of bit 40", 64'd1 << PADDR_W, -(bytes + 1), s);
        addr_case("misaligned past bit 64", -64'd8, 8 + bytes / 2, s);
        addr_case("misaligned below zero", 64'd8, -(8 + bytes + 1), s);
      end
    end
    $display("MEASURE addr_cases %0d", addr_cases);
    $display("MEASURE addr_faults %0d", addr_faults);
    $display("MEASURE addr_crossings %0d", addr_crossings);
  endtask

  // Named test, and whether the name is known
  task automatic addr_test(input string name, output bit known);
    known = 1;
    case (name)
      "addr_carry": test_addr_carry();
      default: known = 0;
    endcase
  endtask
