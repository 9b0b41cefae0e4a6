// Remote writer: another agent's doubleword writes, each after an invalidate of its line
module rq_lsu_tb_remote (
    input bit clk,
    output bit rw_valid,
    output bit [36:0] rw_addr,
    output bit [7:0] rw_mask,
    output bit [63:0] rw_data
);
  import rq_lsu_tb_pkg::*;

  int write_pct = 0;

  typedef struct {
    bit [36:0] addr;
    bit [7:0] mask;
    longint unsigned data;
  } write_t;

  write_t seeds[$];
  write_t pending;
  bit want;
  write_t armed_write;
  bit armed;
  longint writes;

  function automatic bit chance(int pct);
    return ($urandom % 100) < pct;
  endfunction

  // Full-doubleword writes that go ahead of the random ones. A program trace
  // uses them to give the memory image its starting values.
  function automatic void seed(bit [36:0] addr, longint unsigned value);
    seeds.push_back('{addr: addr, mask: 8'hff, data: value});
  endfunction

  function automatic void clear();
    want = 0;
    armed = 0;
    rw_valid = 0;
  endfunction

  // drive phase: returns the line to invalidate, or 0 with want low
  function automatic bit [33:0] request(bit [36:0] pool_dw);
    if (!want) begin
      if (seeds.size() != 0) begin
        pending = seeds.pop_front();
        want = 1;
      end else if (chance(write_pct)) begin
        pending.addr = pool_dw;
        pending.mask = 8'($urandom);
        if (pending.mask == 0) pending.mask = 8'hff;
        pending.data = {$urandom, $urandom};
        want = 1;
      end
    end
    return pending.addr[36:3];
  endfunction

  // The write lands in the cycle after its invalidate. A load whose request
  // is in the invalidate's cycle still reads the old value, so a later load
  // that reads the new one always finds the earlier load observed.
  function automatic void grant(bit granted);
    rw_valid = armed;
    rw_addr = armed ? armed_write.addr : 37'({$urandom, $urandom});
    rw_mask = armed ? armed_write.mask : 8'($urandom);
    rw_data = armed ? armed_write.data : {$urandom, $urandom};
    if (armed) writes++;
    armed = granted;
    if (granted) begin
      armed_write = pending;
      want = 0;
    end
  endfunction

  function automatic bit busy();
    return want || armed || seeds.size() != 0;
  endfunction

endmodule
