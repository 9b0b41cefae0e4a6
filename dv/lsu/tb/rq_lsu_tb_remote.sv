// Remote writer: another agent's doubleword writes, each with an invalidate of its line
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

  // The write lands at the end of the cycle of its invalidate. A load whose
  // request is in that cycle still reads the old value and is observed, and
  // a line refilled, hit or stored to in that cycle is reported with it.
  function automatic void grant(bit granted);
    rw_valid = granted;
    rw_addr = granted ? pending.addr : 37'({$urandom, $urandom});
    rw_mask = granted ? pending.mask : 8'($urandom);
    rw_data = granted ? pending.data : {$urandom, $urandom};
    if (granted) begin
      writes++;
      want = 0;
    end
  endfunction

  function automatic bit busy();
    return want || seeds.size() != 0;
  endfunction

endmodule
