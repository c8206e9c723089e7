// Job descriptor layout (word index, bit position)

// Each including module uses only some of these.
/* verilator lint_off UNUSEDPARAM */

localparam RZF_DESC_WORD_W = 32;  // descriptor and completion-record words
localparam RZF_DESC_WORDS = 32;
localparam RZF_DESC_W = RZF_DESC_WORDS * RZF_DESC_WORD_W;  // 1024
localparam RZF_DESC_BYTES = RZF_DESC_W / 8;  // 128

localparam RZF_DW_FLAGS = 0;
localparam RZF_DW_KV_HEADS = 1;
localparam RZF_DW_LEN_Q = 2;
localparam RZF_DW_LEN_K = 3;
localparam RZF_DW_CAUSAL_OFFSET = 4;
localparam RZF_DW_SCALE = 5;
localparam RZF_DW_Q_BASE = 6;
localparam RZF_DW_K_BASE = 8;
localparam RZF_DW_V_BASE = 10;
localparam RZF_DW_O_BASE = 12;
localparam RZF_DW_LSE_BASE = 14;
localparam RZF_DW_BIAS_BASE = 16;
localparam RZF_DW_COMPLETION = 18;
localparam RZF_DW_Q_ROW_STRIDE = 20;
localparam RZF_DW_Q_HEAD_STRIDE = 21;
localparam RZF_DW_K_ROW_STRIDE = 22;
localparam RZF_DW_K_HEAD_STRIDE = 23;
localparam RZF_DW_V_ROW_STRIDE = 24;
localparam RZF_DW_V_HEAD_STRIDE = 25;
localparam RZF_DW_O_ROW_STRIDE = 26;
localparam RZF_DW_O_HEAD_STRIDE = 27;
localparam RZF_DW_LSE_HEAD_STRIDE = 28;
localparam RZF_DW_BIAS_HEAD_STRIDE = 29;
localparam RZF_DW_TAG = 30;
localparam RZF_DW_RESERVED = 31;

// FLAGS word
localparam RZF_DF_D_LSB = 0;
localparam RZF_DF_D_W = 8;
localparam RZF_DF_G_LSB = 8;
localparam RZF_DF_G_W = 4;
localparam RZF_DF_CAUSAL = 16;
localparam RZF_DF_BIAS = 17;
localparam RZF_DF_Q_E4M3 = 18;
localparam RZF_DF_K_E4M3 = 19;
localparam RZF_DF_V_E4M3 = 20;
localparam RZF_DF_OUT_FP32 = 21;
localparam RZF_DF_LSE = 22;
localparam RZF_DF_IRQ_ON_DONE = 23;
localparam [31:0] RZF_DF_DEFINED = 32'h00FF_0FFF;

// Completion record
localparam RZF_CPL_BYTES = 64;
localparam RZF_CW_STATUS = 0;
localparam RZF_CW_TAG = 1;
localparam RZF_CW_INDEX = 2;
localparam RZF_CW_MASKED_COUNT = 3;
localparam RZF_CW_ERR_ADDR = 4;
localparam RZF_CW_CYCLES = 6;
localparam RZF_CW_RECOVERIES = 7;
/* verilator lint_on UNUSEDPARAM */
