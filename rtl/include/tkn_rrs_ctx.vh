// Recovery context table fields

// Each including module uses a few of these definitions only.
// verilator lint_off UNUSEDPARAM

// Ladder states
localparam integer RRS_STATE_W = 3;
localparam [2:0] RRS_ST_IDLE = 3'd0;
localparam [2:0] RRS_ST_READ = 3'd1;
localparam [2:0] RRS_ST_DECIDE = 3'd2;
localparam [2:0] RRS_ST_LOOKUP = 3'd3;
localparam [2:0] RRS_ST_TABLE = 3'd4;
localparam [2:0] RRS_ST_SOFT = 3'd5;
localparam [2:0] RRS_ST_FINAL = 3'd6;

// Ladder steps, taken in the decide state
localparam integer RRS_STEP_W = 4;
localparam [3:0] RRS_STEP_FIRST = 4'd0;
localparam [3:0] RRS_STEP_TRACK = 4'd1;
localparam [3:0] RRS_STEP_TRACK_READ = 4'd2;
localparam [3:0] RRS_STEP_RETRY = 4'd3;
localparam [3:0] RRS_STEP_RETRY_READ = 4'd4;
localparam [3:0] RRS_STEP_VALLEY = 4'd5;
localparam [3:0] RRS_STEP_VALLEY_INIT = 4'd6;
localparam [3:0] RRS_STEP_PROBE = 4'd7;
localparam [3:0] RRS_STEP_FINAL_READ = 4'd8;
localparam [3:0] RRS_STEP_OVER = 4'd9;
localparam [3:0] RRS_STEP_SOFT_LOOKUP = 4'd10;
localparam [3:0] RRS_STEP_LEVEL = 4'd11;
localparam [3:0] RRS_STEP_APPLY = 4'd12;
localparam [3:0] RRS_STEP_RESULT = 4'd13;

// Kinds of hard read
localparam integer RRS_KIND_W = 3;
localparam [2:0] RRS_KIND_FIRST = 3'd0;
localparam [2:0] RRS_KIND_TRACK = 3'd1;
localparam [2:0] RRS_KIND_RETRY = 3'd2;
localparam [2:0] RRS_KIND_PROBE = 3'd3;
localparam [2:0] RRS_KIND_FINAL = 3'd4;

// Table operations and what their results are for
localparam integer RRS_TBL_OP_W = 2;
localparam [1:0] RRS_TBL_EXPAND = 2'd0;
localparam [1:0] RRS_TBL_SCAN = 2'd1;
localparam [1:0] RRS_TBL_WRITE = 2'd2;
localparam [1:0] RRS_TBL_KEPT = 2'd3;
localparam integer RRS_PUR_W = 3;
localparam [2:0] RRS_PUR_TRACK = 3'd0;
localparam [2:0] RRS_PUR_SCAN = 3'd1;
localparam [2:0] RRS_PUR_CENTRE = 3'd2;
localparam [2:0] RRS_PUR_LEARN = 3'd3;
localparam [2:0] RRS_PUR_BASE = 3'd4;

// Offset codes 0 to 17 fit in five bits inside the sequencer
localparam integer RRS_SET_W = 5;
localparam [4:0] RRS_SET_LEARNED = 5'd16;
localparam [4:0] RRS_SET_DEFAULT = 5'd17;
localparam [4:0] RRS_SET_TRACK = 5'd18;
localparam integer RRS_LVL_W = 3;
localparam integer RRS_POINT_W = 3;
localparam integer RRS_DIFF_W = 16;
localparam integer RRS_BEST_W = RRS_SET_W + 11 + 15;

// Control part of an entry, reset
localparam integer RC_BUSY = 0;
localparam integer RC_RUN = 1;
localparam integer RC_STATE = 2;
localparam integer RC_STEP = 5;
localparam integer RC_KIND = 9;
localparam integer RC_ATT = 12;
localparam integer RC_RSP_DONE = 13;
localparam integer RC_RSP_FAIL = 14;
localparam integer RC_PREP = 15;
localparam integer RC_TRK_MADE = 16;
localparam integer RC_VAL_DONE = 17;
localparam integer RC_LEVEL_VALID = 18;
localparam integer RC_CENTRE_FIXED = 19;
localparam integer RC_PROBE_KNOWN = 20;
localparam integer RC_TRK_KEPT = 21;
localparam integer RC_FAIL = 22;
localparam integer RC_GOT = 30;
localparam integer RC_RFAIL = 38;
localparam integer RC_CRCMIS = 46;
localparam integer RC_LAST_BF = 54;
localparam integer RC_BEST_KNOWN = 62;
localparam integer RC_READS = 70;
localparam integer RC_W = 110;

// Data part of an entry, written before it is read
localparam integer RD_JOB = 0;
localparam integer RD_DIE = 5;
localparam integer RD_ROW = 8;
localparam integer RD_PTYPE = 32;
localparam integer RD_LUT = 34;
localparam integer RD_PAIRS = 37;
localparam integer RD_LEVELS = 39;
localparam integer RD_RETRY_MAX = 46;
localparam integer RD_P4 = 50;
localparam integer RD_VSTEP = 51;
localparam integer RD_RD_MASK = 59;
localparam integer RD_DLV = 67;
localparam integer RD_TRK_CODE = 75;
localparam integer RD_RETRY_E = 80;
localparam integer RD_CENTRE_CODE = 85;
localparam integer RD_PILOT = 90;
localparam integer RD_LEVEL = 93;
localparam integer RD_SOFT_CW = 96;
localparam integer RD_TBL_OP = 99;
localparam integer RD_TBL_CODE = 101;
localparam integer RD_TBL_PUR = 106;
localparam integer RD_LAST_ITERS = 109;
localparam integer RD_BEST = 149;
localparam integer RD_VPOINT = 397;
localparam integer RD_VPREV_ONES = 400;
localparam integer RD_VPREV_KNOWN = 415;
localparam integer RD_VBEST_DIFF = 416;
localparam integer RD_VBEST_POINT = 432;
localparam integer RD_VMEASURED = 435;
localparam integer RD_VOFFSET = 436;
localparam integer RD_BASE_ONES = 444;
localparam integer RD_PROBE_ONES = 459;
localparam integer RD_WORK = 474;
localparam integer RD_ALT = 530;
localparam integer RD_TRIED_CNT = 586;
localparam integer RD_BEST_SLOT = 590;
localparam integer RD_BEST_OFS = 622;
localparam integer RD_W = 1070;

// Settings of an entry sampled at its latest response, which the next
// tracking, retry or valley step takes
localparam integer RS_RETRY_MAX = 0;
localparam integer RS_P4 = 4;
localparam integer RS_VSTEP = 5;
localparam integer RS_TRACK = 13;
localparam integer RS_LEVELS = 14;
localparam integer RS_W = 21;

// First-step results of an auto page, copied into its context at allocation
localparam integer RF_FAIL = 0;
localparam integer RF_RFAIL = 8;
localparam integer RF_CRCMIS = 16;
localparam integer RF_LAST_BF = 24;
localparam integer RF_BEST_KNOWN = 32;
localparam integer RF_REPEAT = 40;
localparam integer RF_ITERS = 48;
localparam integer RF_WEIGHT = 88;
localparam integer RF_ONES = 176;
localparam integer RF_W = 296;

// Engine requesters in rotating order, one run bit per context after
// RRS_REQ_RUN, and the allocation ahead of them
localparam integer RRS_REQ_W = 4;
localparam integer RRS_REQ_RSP = 0;
localparam integer RRS_REQ_RES = 1;
localparam integer RRS_REQ_LU = 2;
localparam integer RRS_REQ_TBL = 3;
localparam integer RRS_REQ_END = 4;
localparam integer RRS_REQ_RUN = 5;
localparam [3:0] RRS_EV_ALLOC = 4'd15;

// Best read of a codeword: code, syndrome weight, raw ones
localparam integer RB_CODE = 0;
localparam integer RB_WEIGHT = 5;
localparam integer RB_ONES = 16;

// Tried-set slots per context. A walk makes at most 13 retry reads: every retry
// read leaves room for valley search, at least 3 of the 16 hard re-reads (2 probes
// of one level and the final read), and the first read is counted too. A page type
// without levels skips every entry, as each equals the default set.
localparam integer RRS_TRIED_DEPTH = 13;

// Completion record: {job, cw, status, flags, decoder, corr, iters, reads, code, offsets}
localparam integer RRS_CPL_W = 108;

// Service bound of every event, in cycles
localparam integer RRS_SERVICE_BOUND = 64;

// Cycles from the first cycle a retry commit is pending to its take, and the
// longest table operation, start to result
localparam integer RRS_COMMIT_TAKE_BOUND = 77;
localparam integer RRS_TABLE_OP_BOUND = 70;

// verilator lint_on UNUSEDPARAM
