// Fetch front end shared widths and codes, included inside each module body
/* verilator lint_off UNUSEDPARAM */

// block and instruction geometry
localparam RQ_FE_SLOTS = 4;
localparam RQ_FE_SLOT_W = 2;
localparam RQ_FE_INSN_W = 32;
localparam RQ_FE_CHUNK_BITS = 128;
localparam RQ_FE_CHUNK_OFF_W = 4;
localparam RQ_FE_LINE_OFF_W = 6;
localparam RQ_FE_XLEN = 64;
localparam RQ_FE_CMT_W = 3;

// global history
localparam RQ_FE_HIST_W = 64;

// branch types, from predecode and in the BTB
localparam RQ_FE_TYPE_W = 3;
localparam [RQ_FE_TYPE_W-1:0] RQ_FE_TYPE_NONE = 3'd0;
localparam [RQ_FE_TYPE_W-1:0] RQ_FE_TYPE_COND = 3'd1;
localparam [RQ_FE_TYPE_W-1:0] RQ_FE_TYPE_JUMP = 3'd2;
localparam [RQ_FE_TYPE_W-1:0] RQ_FE_TYPE_CALL = 3'd3;
localparam [RQ_FE_TYPE_W-1:0] RQ_FE_TYPE_RET = 3'd4;
localparam [RQ_FE_TYPE_W-1:0] RQ_FE_TYPE_IJUMP = 3'd5;
localparam [RQ_FE_TYPE_W-1:0] RQ_FE_TYPE_ICALL = 3'd6;
localparam [RQ_FE_TYPE_W-1:0] RQ_FE_TYPE_RETCALL = 3'd7;

// return-stack operations
localparam RQ_FE_RAS_OP_W = 2;
localparam [RQ_FE_RAS_OP_W-1:0] RQ_FE_RAS_NONE = 2'd0;
localparam [RQ_FE_RAS_OP_W-1:0] RQ_FE_RAS_PUSH = 2'd1;
localparam [RQ_FE_RAS_OP_W-1:0] RQ_FE_RAS_POP = 2'd2;
localparam [RQ_FE_RAS_OP_W-1:0] RQ_FE_RAS_POPPUSH = 2'd3;

// TAGE geometry
localparam RQ_FE_TAGE_TABLES = 4;
localparam RQ_FE_T0_CTR_W = 2;
localparam RQ_FE_CTR_W = 3;
localparam RQ_FE_T1_TAG_W = 8;
localparam RQ_FE_T2_TAG_W = 9;
localparam RQ_FE_T3_TAG_W = 10;
localparam RQ_FE_T4_TAG_W = 11;
localparam RQ_FE_TAGS_W = 38;
localparam RQ_FE_T1_HIST = 5;
localparam RQ_FE_T2_HIST = 12;
localparam RQ_FE_T3_HIST = 27;
localparam RQ_FE_T4_HIST = 64;
localparam RQ_FE_TAG_OFF = 16;

// TAGE control state
localparam RQ_FE_USEALT_W = 4;
localparam [RQ_FE_USEALT_W-1:0] RQ_FE_USEALT_RESET = 4'd8;
localparam [RQ_FE_USEALT_W-1:0] RQ_FE_USEALT_MIN = 4'd8;
localparam RQ_FE_TICK_W = 7;
localparam [RQ_FE_TICK_W-1:0] RQ_FE_TICK_MAX = 7'd127;
localparam RQ_FE_LFSR_W = 16;
localparam [RQ_FE_LFSR_W-1:0] RQ_FE_LFSR_SEED = 16'hACE1;

// per-slot TAGE metadata: {final, alt_taken, prov_ctr, prov}
localparam RQ_FE_PROV_W = 3;
localparam RQ_FE_META_W = 8;
localparam RQ_FE_META_PROV = 0;
localparam RQ_FE_META_CTR = 3;
localparam RQ_FE_META_ALT = 6;
localparam RQ_FE_META_FINAL = 7;

// BTB
localparam RQ_FE_BTB_WAYS = 4;
localparam RQ_FE_BTB_WAY_W = 2;
localparam RQ_FE_BTB_TAG_W = 12;

// BTB training kinds
localparam RQ_FE_BTB_KIND_W = 2;
localparam [RQ_FE_BTB_KIND_W-1:0] RQ_FE_BTB_NOP = 2'd0;
localparam [RQ_FE_BTB_KIND_W-1:0] RQ_FE_BTB_INSERT = 2'd1;
localparam [RQ_FE_BTB_KIND_W-1:0] RQ_FE_BTB_CORRECT = 2'd2;
localparam [RQ_FE_BTB_KIND_W-1:0] RQ_FE_BTB_INVALIDATE = 2'd3;

// micro-BTB
localparam RQ_FE_UBTB_CONF_W = 2;
localparam [RQ_FE_UBTB_CONF_W-1:0] RQ_FE_UBTB_CONF_NEW = 2'd2;

// early redirect causes, bit positions of the cause vector
localparam RQ_FE_ER_CAUSES = 5;
localparam RQ_FE_ER_JAL = 0;
localparam RQ_FE_ER_JAL_TARGET = 1;
localparam RQ_FE_ER_BR_TARGET = 2;
localparam RQ_FE_ER_RETURN = 3;
localparam RQ_FE_ER_NOT_BRANCH = 4;
/* verilator lint_on UNUSEDPARAM */
