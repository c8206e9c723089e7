// Ruzizi-FA sizes and shared field layouts

// Each including module uses only some of these.
/* verilator lint_off UNUSEDPARAM */

// Bus widths
localparam RZF_ADDR_W = 40;
localparam RZF_AXI_DATA_W = 512;
localparam RZF_AXI_STRB_W = 64;
localparam RZF_AXI_ID_W = 4;
localparam RZF_AXI_LEN_W = 8;
localparam RZF_AXI_MAX_BEATS = 64;
localparam RZF_AXI_BEAT_BYTES = 64;
localparam RZF_AXI_RD_IDS = 16;
localparam RZF_AXI_WR_OUTSTANDING = 8;
localparam RZF_AXIL_ADDR_W = 12;
localparam RZF_AXIL_DATA_W = 32;

// Number formats
localparam RZF_BF16_W = 16;
localparam RZF_FP32_W = 32;
localparam RZF_FP32_FRAC_W = 23;  // fraction field, so bit 23 is the exponent LSB
localparam RZF_E4M3_W = 8;
localparam RZF_P16_W = 24;  // top 24 bits of an FP32 with 16 significant bits

// Problem geometry
localparam RZF_D_MAX = 128;
localparam RZF_D_MIN = 32;
localparam RZF_D_STEP = 16;
localparam RZF_D_W = 8;
localparam RZF_TILE_KEYS = 16;
localparam RZF_SUB_ROWS = 16;
localparam RZF_BLOCK_ROWS = 128;
localparam RZF_SUBS = 8;
localparam RZF_SUB_W = 3;
localparam RZF_ROW_W = 4;  // row within a sub-block
localparam RZF_BROW_W = 7;  // row within a query block
localparam RZF_POS_W = 32;  // query or key position within a head
localparam RZF_HEAD_W = 16;
localparam RZF_GROUP_W = 4;

// Scratchpad geometry
localparam RZF_WORD_W = 256;
localparam RZF_WORD_ELEMS = 16;  // BF16 elements per word
localparam RZF_CHECK_W = 32;
localparam RZF_BANK_DEPTH = 256;
localparam RZF_BANK_ADDR_W = 8;
localparam RZF_Q_BANKS = 4;
localparam RZF_Q_BUFS = 2;
localparam RZF_Q_RD_W = RZF_Q_BANKS * RZF_WORD_W;  // 1024
localparam RZF_PAR_GROUP_W = 64;  // bits under one Q-row parity bit
localparam RZF_Q_PAR_W = RZF_Q_RD_W / RZF_PAR_GROUP_W;
localparam RZF_KV_SLOTS = 4;
localparam RZF_SLOT_W = 2;
localparam RZF_KV_BANKS = 8;
localparam RZF_KV_RD_W = 2 * RZF_WORD_W;  // 512, one even/odd word pair
localparam RZF_SLOT_PAIR_W = 8;  // pair address within a slot
localparam RZF_O_BANKS = 3;
localparam RZF_O_BANK_W = 2;
localparam RZF_O_ECC_BANKS = 8;
localparam RZF_O_WORD_W = RZF_O_ECC_BANKS * RZF_WORD_W;  // 2048
localparam RZF_O_WORD_COLS = 4;  // one O word is 16 rows x 4 columns
localparam RZF_O_ADDR_W = 8;
localparam RZF_RS_COPIES = 3;
localparam RZF_RS_ROWS = 128;
localparam RZF_SPAD_RD_LAT = 3;  // request to corrected data, every array and normalizer port
localparam RZF_RS_RD_LAT = 2;  // row-state register file

// K/V slot word map (256-bit words; word w sits in bank 2*slot + w[0] at address w >> 1)
localparam RZF_SLOT_K_WORD = 0;  // key j, chunk c at 8j + c
localparam RZF_SLOT_V_WORD = 128;  // key j, chunk c at 128 + 8j + c
localparam RZF_SLOT_BIAS_WORD = 256;  // sub s, row r at 256 + 16s + r
localparam RZF_SLOT_KSUM_WORD = 384;  // FP32 element k at 384 + k/8
localparam RZF_SLOT_KABS_WORD = 400;
localparam RZF_SLOT_VSUM_WORD = 416;  // key j at 416 + j/8
localparam RZF_SLOT_VABS_WORD = 418;
localparam RZF_SLOT_FLAG_WORD = 420;

// Slot flag word bits
localparam RZF_SLOT_FLAG_NONFINITE = 0;  // K or V holds a NaN or an infinity
localparam RZF_SLOT_FLAG_KFLUSH = 1;  // an add of ksum or kabs flushed
localparam RZF_SLOT_FLAG_VFLUSH = 2;  // an add of vsum or vabs flushed

// Scratchpad regions (DMA write port and error log)
localparam RZF_REGION_W = 2;
localparam RZF_REGION_Q = 2'd0;
localparam RZF_REGION_KV = 2'd1;
localparam RZF_REGION_O = 2'd2;
localparam RZF_REGION_RS = 2'd3;

// Slice command
localparam RZF_TAG_W = 4;
localparam RZF_CMD_TAG_LSB = 0;
localparam RZF_CMD_SUB_LSB = 4;
localparam RZF_CMD_FIRST_BIT = 7;
localparam RZF_CMD_LAST_BIT = 8;
localparam RZF_CMD_QBUF_BIT = 9;
localparam RZF_CMD_SLOT_LSB = 10;
localparam RZF_CMD_OPSET_BIT = 12;
localparam RZF_CMD_RDBANK_LSB = 13;
localparam RZF_CMD_WRBANK_LSB = 15;
localparam RZF_CMD_KEYBASE_LSB = 17;
localparam RZF_CMD_ROWPOS_LSB = 49;
localparam RZF_CMD_W = 81;

// Pipeline budgets
localparam RZF_PE_STAGES = 4;
localparam RZF_EXP_STAGES = 5;

// Safety layer
localparam RZF_FLUSH_SETTLE = 16;  // cycles from flt_flush until the scratchpad is quiet
localparam RZF_LS_DELAY = 2;  // shadow lag of a lockstep pair
localparam RZF_LS_CMP_LAT = 2;  // delayed outputs differ to ls_mismatch
localparam RZF_LS_PAIRS = 5;  // ls_mismatch bit u-1 for injection unit u
localparam RZF_LS_SEQ = 0;
localparam RZF_LS_RDMA = 1;
localparam RZF_LS_WDMA = 2;
localparam RZF_LS_SOFTMAX = 3;
localparam RZF_LS_NORM = 4;
// Comparator self-test walk, in cycles from the ls_selftest pulse
localparam RZF_LS_ST_STEPS = 128;  // walk steps, one per cycle from cycle 1
localparam RZF_LS_ST_REPORT = 133;  // first cycle of the failure report
localparam RZF_LS_ST_REPORT_LEN = 4;  // ls_mismatch held high on a failure
localparam RZF_LS_ST_CYCLES = 140;  // walk and report; later pulses are ignored
localparam RZF_LS_ST_UNITS = 6;  // pairs, then the job queue's controller
/* verilator lint_on UNUSEDPARAM */
