// Randers-IQ shared widths and codes, included inside each module body
/* verilator lint_off UNUSEDPARAM */

// sizes
localparam RQ_SLOTS = 4;
localparam RQ_SLOT_W = 2;
localparam RQ_NUM_AREGS = 32;
localparam RQ_AREG_W = 5;
localparam RQ_NUM_PREGS = 128;
localparam RQ_TAG_W = 7;
localparam RQ_NUM_CKPT = 16;
localparam RQ_CKPT_W = 4;
localparam RQ_PAYLOAD_W = 64;
localparam RQ_NUM_ENTRIES = 64;
localparam RQ_ENTRY_W = 6;
localparam RQ_NUM_PORTS = 6;
localparam RQ_PORT_W = 3;
localparam RQ_NUM_BUSES = 8;
localparam RQ_NUM_SHADOW = 4;
localparam RQ_TAGBUF_DEPTH = 16;
localparam RQ_CNT_W = 7;

// op classes
localparam RQ_CLASS_W = 3;
localparam [RQ_CLASS_W-1:0] RQ_CLASS_ALU = 3'd0;
localparam [RQ_CLASS_W-1:0] RQ_CLASS_BRANCH = 3'd1;
localparam [RQ_CLASS_W-1:0] RQ_CLASS_MUL = 3'd2;
localparam [RQ_CLASS_W-1:0] RQ_CLASS_DIV = 3'd3;
localparam [RQ_CLASS_W-1:0] RQ_CLASS_LOAD = 3'd4;
localparam [RQ_CLASS_W-1:0] RQ_CLASS_STORE = 3'd5;

// issue ports
localparam [RQ_PORT_W-1:0] RQ_PORT_ALU0 = 3'd0;
localparam [RQ_PORT_W-1:0] RQ_PORT_ALU1 = 3'd1;
localparam [RQ_PORT_W-1:0] RQ_PORT_ALUBR = 3'd2;
localparam [RQ_PORT_W-1:0] RQ_PORT_MULDIV = 3'd3;
localparam [RQ_PORT_W-1:0] RQ_PORT_LOAD = 3'd4;
localparam [RQ_PORT_W-1:0] RQ_PORT_STA = 3'd5;

// tag buses
localparam RQ_BUS_ALU0 = 0;
localparam RQ_BUS_ALU1 = 1;
localparam RQ_BUS_ALUBR = 2;
localparam RQ_BUS_MULALU = 3;
localparam RQ_BUS_MUL = 4;
localparam RQ_BUS_LDHIT = 5;
localparam RQ_BUS_DIV = 6;
localparam RQ_BUS_REFILL = 7;
localparam RQ_NUM_FAST_BUSES = 4;
localparam RQ_NUM_LATE_BUSES = 4;

// reset map: x1..x31 hold tags 97..127
localparam RQ_RESET_MAP_BASE = 96;
localparam RQ_RESET_FREE_LAST = 96;

// split-build regions
localparam RQ_NUM_REGIONS = 3;
localparam RQ_REGION_R5 = 0;
localparam RQ_REGION_R6 = 1;
localparam RQ_REGION_R7 = 2;
localparam RQ_R5_BASE = 0;
localparam RQ_R5_SIZE = 16;
localparam RQ_R6_BASE = 16;
localparam RQ_R6_SIZE = 16;
localparam RQ_R7_BASE = 32;
localparam RQ_R7_SIZE = 32;
/* verilator lint_on UNUSEDPARAM */
