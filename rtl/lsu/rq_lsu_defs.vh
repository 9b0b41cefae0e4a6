// Load-store unit shared widths and codes, included inside each module body
/* verilator lint_off UNUSEDPARAM */

// sizes
localparam RQ_LSU_SLOTS = 4;
localparam RQ_LSU_XLEN = 64;
localparam RQ_LSU_TAG_W = 7;
localparam RQ_LSU_NUM_CKPT = 16;
localparam RQ_LSU_CKPT_W = 4;
localparam RQ_LSU_IMM_W = 12;
localparam RQ_LSU_SIZE_W = 2;
localparam RQ_LSU_CMT_W = 3;
localparam RQ_LSU_CAUSE_W = 4;
localparam RQ_LSU_DW_BYTES = 8;
localparam RQ_LSU_DW_OFF_W = 3;
localparam RQ_LSU_LINE_OFF_W = 6;

// allocation kinds
localparam RQ_LSU_KIND_W = 2;
localparam [RQ_LSU_KIND_W-1:0] RQ_LSU_KIND_LOAD = 2'd0;
localparam [RQ_LSU_KIND_W-1:0] RQ_LSU_KIND_STORE = 2'd1;
localparam [RQ_LSU_KIND_W-1:0] RQ_LSU_KIND_FENCE = 2'd2;

// fence bits, as FENCE's predecessor and successor read and write
localparam RQ_LSU_FENCE_W = 4;
localparam RQ_LSU_FENCE_PR = 3;
localparam RQ_LSU_FENCE_PW = 2;
localparam RQ_LSU_FENCE_SR = 1;
localparam RQ_LSU_FENCE_SW = 0;

// access sizes
localparam [RQ_LSU_SIZE_W-1:0] RQ_LSU_SIZE_B = 2'd0;
localparam [RQ_LSU_SIZE_W-1:0] RQ_LSU_SIZE_H = 2'd1;
localparam [RQ_LSU_SIZE_W-1:0] RQ_LSU_SIZE_W4 = 2'd2;
localparam [RQ_LSU_SIZE_W-1:0] RQ_LSU_SIZE_D = 2'd3;

// exception causes, as mcause
localparam [RQ_LSU_CAUSE_W-1:0] RQ_LSU_CAUSE_NONE = 4'd0;
localparam [RQ_LSU_CAUSE_W-1:0] RQ_LSU_CAUSE_LD_MISALIGN = 4'd4;
localparam [RQ_LSU_CAUSE_W-1:0] RQ_LSU_CAUSE_LD_FAULT = 4'd5;
localparam [RQ_LSU_CAUSE_W-1:0] RQ_LSU_CAUSE_ST_MISALIGN = 4'd6;
localparam [RQ_LSU_CAUSE_W-1:0] RQ_LSU_CAUSE_ST_FAULT = 4'd7;

// load wait reasons
localparam RQ_LSU_WAIT_W = 2;
localparam [RQ_LSU_WAIT_W-1:0] RQ_LSU_WAIT_LINE = 2'd0;
localparam [RQ_LSU_WAIT_W-1:0] RQ_LSU_WAIT_ANY = 2'd1;
localparam [RQ_LSU_WAIT_W-1:0] RQ_LSU_WAIT_STORE = 2'd2;
localparam [RQ_LSU_WAIT_W-1:0] RQ_LSU_WAIT_FENCE = 2'd3;
/* verilator lint_on UNUSEDPARAM */
