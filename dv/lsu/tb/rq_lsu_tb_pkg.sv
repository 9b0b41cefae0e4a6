// Load-store unit testbench types and helpers
package rq_lsu_tb_pkg;

  localparam int PADDR_W = 40;
  localparam int DW_ADDR_W = PADDR_W - 3;
  localparam int LINE_W = PADDR_W - 6;
  localparam int LQ_ENTRIES = 32;
  localparam int SQ_ENTRIES = 32;
  localparam int NUM_CKPT = 16;
  localparam int ROB_IDS = 128;
  localparam int TAGS = 128;

  // program item kinds
  typedef bit [1:0] op_kind_t;
  localparam op_kind_t OP_LOAD = 2'd0;
  localparam op_kind_t OP_STORE = 2'd1;
  localparam op_kind_t OP_FENCE = 2'd2;
  localparam op_kind_t OP_BRANCH = 2'd3;

  // allocation kinds and fence bits, as the unit's shared definitions
  localparam bit [1:0] KIND_LOAD = 2'd0;
  localparam bit [1:0] KIND_STORE = 2'd1;
  localparam bit [1:0] KIND_FENCE = 2'd2;
  localparam bit [3:0] FENCE_PR = 4'b1000;
  localparam bit [3:0] FENCE_PW = 4'b0100;
  localparam bit [3:0] FENCE_SR = 4'b0010;
  localparam bit [3:0] FENCE_SW = 4'b0001;

  localparam bit [3:0] CAUSE_NONE = 4'd0;
  localparam bit [3:0] CAUSE_LD_MISALIGN = 4'd4;
  localparam bit [3:0] CAUSE_LD_FAULT = 4'd5;
  localparam bit [3:0] CAUSE_ST_MISALIGN = 4'd6;
  localparam bit [3:0] CAUSE_ST_FAULT = 4'd7;

  // One item of the program. A tag of -1 takes a free tag at allocation and
  // 0 means the load writes no register. A delay of -1 draws the cycles
  // between allocation and issue at random, and a held op waits for release.
  typedef struct {
    op_kind_t kind;
    longint unsigned addr;
    bit [1:0] size;
    bit is_signed;
    longint unsigned data;
    int tag;
    bit [3:0] fence;
    bit mispredict;
    bit has_value;
    longint unsigned value;
    int trace;
    int delay;
    bit held;
    bit imm_fixed;
    bit [11:0] imm;
  } prog_op_t;

  function automatic prog_op_t make_load(longint unsigned addr, bit [1:0] size, bit is_signed,
                                         int tag = -1);
    prog_op_t op;
    op = '{default: 0};
    op.kind = OP_LOAD;
    op.addr = addr;
    op.size = size;
    op.is_signed = is_signed;
    op.tag = tag;
    op.trace = -1;
    op.delay = -1;
    return op;
  endfunction

  function automatic prog_op_t make_store(longint unsigned addr, bit [1:0] size,
                                          longint unsigned data);
    prog_op_t op;
    op = '{default: 0};
    op.kind = OP_STORE;
    op.addr = addr;
    op.size = size;
    op.data = data;
    op.trace = -1;
    op.delay = -1;
    return op;
  endfunction

  function automatic prog_op_t make_fence(bit [3:0] bits);
    prog_op_t op;
    op = '{default: 0};
    op.kind = OP_FENCE;
    op.fence = bits;
    op.trace = -1;
    op.delay = -1;
    return op;
  endfunction

  function automatic prog_op_t make_branch(bit mispredict);
    prog_op_t op;
    op = '{default: 0};
    op.kind = OP_BRANCH;
    op.mispredict = mispredict;
    op.trace = -1;
    op.delay = -1;
    return op;
  endfunction

  function automatic int size_bytes(bit [1:0] size);
    return 1 << size;
  endfunction

  function automatic bit [3:0] expected_cause(bit is_store, longint unsigned addr, bit [1:0] size);
    longint unsigned low;
    low = longint'(size_bytes(size)) - 1;
    if ((addr & low) != 0) return is_store ? CAUSE_ST_MISALIGN : CAUSE_LD_MISALIGN;
    if ((addr >> PADDR_W) != 0) return is_store ? CAUSE_ST_FAULT : CAUSE_LD_FAULT;
    return CAUSE_NONE;
  endfunction

  function automatic bit [7:0] byte_mask(longint unsigned addr, bit [1:0] size);
    bit [7:0] ones;
    ones = 8'((16'd1 << size_bytes(size)) - 1);
    return ones << addr[2:0];
  endfunction

  function automatic bit [DW_ADDR_W-1:0] dw_of(longint unsigned addr);
    return addr[PADDR_W-1:3];
  endfunction

  function automatic bit [LINE_W-1:0] line_of(longint unsigned addr);
    return addr[PADDR_W-1:6];
  endfunction

  // value a load returns from the doubleword that holds it
  function automatic longint unsigned extract(longint unsigned dw, longint unsigned addr,
                                              bit [1:0] size, bit is_signed);
    longint unsigned value;
    int bits;
    bits = 8 * size_bytes(size);
    value = dw >> (8 * addr[2:0]);
    if (bits < 64) begin
      value &= (64'd1 << bits) - 1;
      if (is_signed && value[bits-1]) value |= ~((64'd1 << bits) - 1);
    end
    return value;
  endfunction

  function automatic longint unsigned merge(longint unsigned old, bit [7:0] mask,
                                            longint unsigned data);
    longint unsigned value;
    value = old;
    for (int b = 0; b < 8; b++) if (mask[b]) value[8*b+:8] = data[8*b+:8];
    return value;
  endfunction

  function automatic string kind_name(op_kind_t kind);
    case (kind)
      OP_LOAD: return "load";
      OP_STORE: return "store";
      OP_FENCE: return "fence";
      default: return "branch";
    endcase
  endfunction

endpackage
