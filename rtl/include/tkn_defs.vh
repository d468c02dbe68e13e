// Takin-ECC shared widths, fields and codes

// Each including module uses a few of these definitions only.
// verilator lint_off UNUSEDPARAM

// Geometry
localparam integer TKN_Z            = 128;
localparam integer TKN_COLS         = 145;
localparam integer TKN_ROWS         = 15;
localparam integer TKN_INFO_COLS    = 130;
localparam integer TKN_CW_BITS      = 18560;
localparam integer TKN_SYN_BITS     = 1920;
localparam integer TKN_CW_BEATS     = 1160;
localparam integer TKN_BEATS_PER_COL = 8;
localparam integer TKN_COL_W        = 8;
localparam integer TKN_SHIFT_W      = 7;
localparam integer TKN_WEIGHT_W     = 11;
localparam integer TKN_ONES_W       = 15;
localparam integer TKN_CORR_W       = 15;
localparam integer TKN_ITER_W       = 5;
localparam integer TKN_READS_W      = 5;
localparam integer TKN_BF_MAX_ITERS = 8;
localparam integer TKN_LSD_MAX_ITERS = 20;

// Resources
localparam integer TKN_DIES         = 8;
localparam integer TKN_DIE_W        = 3;
localparam integer TKN_JOBS         = 32;
localparam integer TKN_JOB_W        = 5;
localparam integer TKN_TAGS         = 32;
localparam integer TKN_TAG_W        = 5;
localparam integer TKN_SLOTS        = 4;
localparam integer TKN_SLOT_W       = 2;
localparam integer TKN_RCTX         = 8;
localparam integer TKN_CWS          = 8;
localparam integer TKN_CW_W         = 3;
localparam integer TKN_ROW_W        = 24;
localparam integer TKN_PTYPE_W      = 2;
localparam integer TKN_MASK_W       = 8;
localparam integer TKN_POLICY_W     = 4;
localparam integer TKN_LUT_W        = 3;
localparam integer TKN_JOBTAG_W     = 16;
localparam integer TKN_LEVELS       = 7;
localparam integer TKN_OFS_W        = 8;
localparam integer TKN_OFFSETS_W    = 56;
localparam integer TKN_CODE_W       = 8;
localparam integer TKN_RING_IDX_W   = 12;

// Descriptor opcodes and policies
localparam [7:0] TKN_OP_READ        = 8'd1;
localparam [7:0] TKN_OP_WRITE       = 8'd2;
localparam [3:0] TKN_POL_AUTO       = 4'd0;
localparam [3:0] TKN_POL_HARD       = 4'd1;
localparam [3:0] TKN_POL_SOFT1      = 4'd2;
localparam [3:0] TKN_POL_SOFT2      = 4'd3;
localparam [3:0] TKN_POL_SOFT3      = 4'd4;

// Descriptor word 0 fields
localparam integer TKN_D0_OP_LSB     = 0;
localparam integer TKN_D0_DIE_LSB    = 8;
localparam integer TKN_D0_ROW_LSB    = 16;
localparam integer TKN_D0_PTYPE_LSB  = 40;
localparam integer TKN_D0_MASK_LSB   = 48;
localparam integer TKN_D0_POLICY_LSB = 56;
localparam integer TKN_D0_LUT_LSB    = 60;

// Completion word 0 fields
localparam integer TKN_C0_JOBTAG_LSB  = 0;
localparam integer TKN_C0_CW_LSB      = 16;
localparam integer TKN_C0_STATUS_LSB  = 20;
localparam integer TKN_C0_FLAGS_LSB   = 24;
localparam integer TKN_C0_DECODER_LSB = 29;
localparam integer TKN_C0_CORR_LSB    = 32;
localparam integer TKN_C0_ITERS_LSB   = 48;
localparam integer TKN_C0_READS_LSB   = 56;

// Completion status
localparam [3:0] TKN_ST_CLEAN       = 4'd0;
localparam [3:0] TKN_ST_CORRECTED   = 4'd1;
localparam [3:0] TKN_ST_RECOVERED   = 4'd2;
localparam [3:0] TKN_ST_ERASED      = 4'd3;
localparam [3:0] TKN_ST_UNCORR      = 4'd4;
localparam [3:0] TKN_ST_CRC_MISMATCH = 4'd5;

// Completion flags
localparam integer TKN_FL_W          = 5;
localparam integer TKN_FL_READ_FAIL  = 0;
localparam integer TKN_FL_BUS_ERR    = 1;
localparam integer TKN_FL_INVALID    = 2;
localparam integer TKN_FL_UNSUPPORTED = 3;
localparam integer TKN_FL_STATS_MISSING = 4;

// Decoder field
localparam [1:0] TKN_DEC_NONE       = 2'd0;
localparam [1:0] TKN_DEC_BF         = 2'd1;
localparam [1:0] TKN_DEC_LSD        = 2'd2;

// Offset codes
localparam [7:0] TKN_CODE_LEARNED   = 8'd16;
localparam [7:0] TKN_CODE_DEFAULT   = 8'd17;
localparam [7:0] TKN_CODE_NONE      = 8'hFF;

// Request port
localparam [1:0] TKN_REQ_OP_READ    = 2'd0;
localparam [1:0] TKN_REQ_OP_PROGRAM = 2'd1;
localparam [1:0] TKN_SENSE_HARD     = 2'd0;
localparam [1:0] TKN_SENSE_SOFT     = 2'd1;
localparam [1:0] TKN_SENSE_PROGRAM  = 2'd2;

// Codeword kinds between ingest, buffer manager and output
localparam integer TKN_KIND_W       = 2;
localparam [1:0] TKN_KIND_ERASED    = 2'd0;
localparam [1:0] TKN_KIND_CLEAN     = 2'd1;
localparam [1:0] TKN_KIND_DECODE    = 2'd2;

// Outcomes from output to the recovery sequencer
localparam integer TKN_RES_W        = 2;
localparam [1:0] TKN_RES_WRITTEN    = 2'd0;
localparam [1:0] TKN_RES_ERASED     = 2'd1;
localparam [1:0] TKN_RES_DEC_FAIL   = 2'd2;
localparam [1:0] TKN_RES_CRC_FAIL   = 2'd3;

// Threshold table
localparam integer TKN_THR_ENTRIES  = 8;
localparam integer TKN_THR_W        = 3;
localparam integer TKN_THR_ENTRY_W  = 15;
localparam integer TKN_THR_IDX_W    = 3;

// Register offsets
localparam [11:0] TKN_R_ID           = 12'h000;
localparam [11:0] TKN_R_BUILD        = 12'h004;
localparam [11:0] TKN_R_CTRL         = 12'h008;
localparam [11:0] TKN_R_STATUS       = 12'h00C;
localparam [11:0] TKN_R_IRQ_STATUS   = 12'h010;
localparam [11:0] TKN_R_IRQ_ENABLE   = 12'h014;
localparam [11:0] TKN_R_JQ_BASE_LO   = 12'h020;
localparam [11:0] TKN_R_JQ_BASE_HI   = 12'h024;
localparam [11:0] TKN_R_JQ_SIZE      = 12'h028;
localparam [11:0] TKN_R_JQ_HEAD      = 12'h02C;
localparam [11:0] TKN_R_JQ_TAIL      = 12'h030;
localparam [11:0] TKN_R_JQ_FETCH     = 12'h034;
localparam [11:0] TKN_R_CQ_BASE_LO   = 12'h040;
localparam [11:0] TKN_R_CQ_BASE_HI   = 12'h044;
localparam [11:0] TKN_R_CQ_SIZE      = 12'h048;
localparam [11:0] TKN_R_CQ_TAIL      = 12'h04C;
localparam [11:0] TKN_R_CQ_HEAD      = 12'h050;
localparam [11:0] TKN_R_CQ_RESV      = 12'h054;
localparam [11:0] TKN_R_SCRATCH_LO   = 12'h060;
localparam [11:0] TKN_R_SCRATCH_HI   = 12'h064;
localparam [11:0] TKN_R_ERASE_THR    = 12'h070;
localparam [11:0] TKN_R_RLT_CFG      = 12'h074;
localparam [11:0] TKN_R_RLT_FLUSH    = 12'h078;
localparam [11:0] TKN_R_RLT_AGE      = 12'h07C;
localparam [11:0] TKN_R_RLT_AGE_NOW  = 12'h080;
localparam [11:0] TKN_R_SOFT_DELTA   = 12'h084;
localparam [11:0] TKN_R_RR_SPLIT     = 12'h088;
localparam [11:0] TKN_R_PAGE_LEVELS  = 12'h08C;
localparam [11:0] TKN_R_BF_THR       = 12'h090;
localparam [11:0] TKN_R_RETRY        = 12'h100;
localparam [11:0] TKN_R_LLR          = 12'h180;
localparam [11:0] TKN_R_TABLE_COMMIT = 12'h1A0;
localparam [11:0] TKN_R_RETRY_ACT    = 12'h200;
localparam [11:0] TKN_R_LLR_ACT      = 12'h280;
localparam [11:0] TKN_R_LEARNED      = 12'h2C0;
localparam [11:0] TKN_R_CNT          = 12'h300;
localparam [11:0] TKN_R_STATS_CLEAR  = 12'h340;
localparam [11:0] TKN_R_BIN_BITS     = 12'h380;
localparam [11:0] TKN_R_BIN_FLIPS    = 12'h3A0;

// Register reset values
localparam [31:0] TKN_ID_VALUE        = 32'h544B4E31;
localparam [31:0] TKN_ERASE_THR_RESET = 32'd128;
localparam [31:0] TKN_RLT_CFG_RESET   = 32'd16;
localparam [31:0] TKN_SOFT_DELTA_RESET = 32'h00080402;
localparam [31:0] TKN_RR_SPLIT_RESET  = 32'h01040208;
localparam [31:0] TKN_PAGE_LEVELS_RESET = 32'h08442A11;
localparam [31:0] TKN_BF_THR0_RESET   = 32'h00130004;
localparam [31:0] TKN_BF_THR1_RESET   = 32'h00030060;
localparam [31:0] TKN_BF_THRN_RESET   = 32'h000407FF;
localparam [31:0] TKN_LLR_RESET       = 32'hFDB97531;

// Interrupt bits
localparam integer TKN_IRQ_W          = 6;
localparam integer TKN_IRQ_CQ_POST    = 0;
localparam integer TKN_IRQ_JQ_ERR     = 1;
localparam integer TKN_IRQ_CQ_ERR     = 2;
localparam integer TKN_IRQ_STREAM_ERR = 3;
localparam integer TKN_IRQ_DRAINED    = 4;
localparam integer TKN_IRQ_HOST_ERR   = 5;

// Statistics counter indices (register TKN_R_CNT + 4 * index)
localparam integer TKN_CNT_N          = 14;
localparam integer TKN_CNT_IDX_W      = 4;
localparam integer TKN_CNT_CLEAN      = 0;
localparam integer TKN_CNT_CORRECTED  = 1;
localparam integer TKN_CNT_RECOVERED  = 2;
localparam integer TKN_CNT_ERASED     = 3;
localparam integer TKN_CNT_UNCORR     = 4;
localparam integer TKN_CNT_CRC_MISMATCH = 5;
localparam integer TKN_CNT_CORR_BITS  = 6;
localparam integer TKN_CNT_BF_DECODES = 7;
localparam integer TKN_CNT_BF_ITERS   = 8;
localparam integer TKN_CNT_READS      = 9;
localparam integer TKN_CNT_STREAM_ERR = 10;
localparam integer TKN_CNT_READ_FAIL  = 11;
localparam integer TKN_CNT_SOFT_DECODES = 12;
localparam integer TKN_CNT_SOFT_ITERS = 13;

// AXI
localparam integer TKN_AXI_ID_W       = 4;
localparam integer TKN_AXI_DATA_W     = 64;
localparam integer TKN_AXI_LEN_W      = 4;

// Soft working set and bins
localparam integer TKN_APP_W        = 7;
localparam integer TKN_APP_ROW_W    = TKN_Z * TKN_APP_W;
localparam integer TKN_BIN_W        = 3;
localparam integer TKN_BINS         = 8;
localparam integer TKN_BIN_STAGE    = 3;
localparam integer TKN_PAIR_W       = 2;
localparam integer TKN_LLR_W        = 4;
localparam integer TKN_LLR_TABLES   = 8;
localparam integer TKN_LLR_TABLE_W  = TKN_BINS * TKN_LLR_W;
localparam integer TKN_LLR_ALL_W    = TKN_LLR_TABLES * TKN_LLR_TABLE_W;
localparam integer TKN_BIN_IDX_W    = 4;
localparam integer TKN_SPILL_BEATS  = 870;
localparam integer TKN_SPILL_COL_BEATS = 6;
localparam integer TKN_LSD_ITER_CYCLES_MAX = 700;

// Soft working set owners
localparam integer TKN_SWS_W        = 3;
localparam [2:0] TKN_SWS_FREE       = 3'd0;
localparam [2:0] TKN_SWS_BUILD      = 3'd1;
localparam [2:0] TKN_SWS_DECODE     = 3'd2;
localparam [2:0] TKN_SWS_OUTPUT     = 3'd3;
localparam [2:0] TKN_SWS_READBACK   = 3'd4;

// Soft sequence outcomes
localparam integer TKN_SOFT_RES_W   = 2;
localparam [1:0] TKN_SOFT_WRITTEN   = 2'd0;
localparam [1:0] TKN_SOFT_DEC_FAIL  = 2'd1;
localparam [1:0] TKN_SOFT_CRC_FAIL  = 2'd2;
localparam [1:0] TKN_SOFT_NO_DECODE = 2'd3;

// Read caps per codeword
localparam integer TKN_HARD_REREADS_MAX = 16;
localparam integer TKN_SOFT_READS_MAX = 7;
localparam integer TKN_READS_MAX    = 24;

// Retry table and learned sets
localparam integer TKN_RETRY_ENTRIES = 16;
localparam integer TKN_RETRY_ALL_W  = TKN_RETRY_ENTRIES * TKN_OFFSETS_W;
localparam integer TKN_RETRY_IDX_W  = 4;
localparam integer TKN_LEARNED_ALL_W = TKN_DIES * TKN_OFFSETS_W;
localparam integer TKN_LEARNED_IDX_W = 4;

// Tracking cache
localparam integer TKN_RLT_ENTRIES  = 1024;
localparam integer TKN_RLT_ADDR_W   = 10;
localparam integer TKN_RLT_GROUP_W  = 7;
localparam integer TKN_RLT_ENTRY_W  = 8;
localparam integer TKN_RLT_CODE_W   = 6;
localparam integer TKN_RLT_SHIFT_W  = 5;

// Register fields of the recovery settings
localparam integer TKN_RRS_RETRY_MAX_LSB = 0;
localparam integer TKN_RRS_PROBES_LSB = 8;
localparam integer TKN_RRS_STEP_LSB  = 16;
localparam integer TKN_RRS_TRACK_EN  = 24;

// verilator lint_on UNUSEDPARAM
