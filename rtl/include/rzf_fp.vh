// Floating-point constants

// Each including module uses only some of these.
/* verilator lint_off UNUSEDPARAM */

localparam [31:0] RZF_FP32_QNAN = 32'h7FC0_0000;
localparam [15:0] RZF_BF16_QNAN = 16'h7FC0;
localparam [31:0] RZF_FP32_POS_INF = 32'h7F80_0000;
localparam [31:0] RZF_FP32_NEG_INF = 32'hFF80_0000;
localparam [31:0] RZF_FP32_POS_MAX = 32'h7F7F_FFFF;  // 2^128 - 2^104
localparam [31:0] RZF_FP32_ONE = 32'h3F80_0000;
localparam [31:0] RZF_FP32_TWO = 32'h4000_0000;
localparam [31:0] RZF_FP32_LOG2E = 32'h3FB8_AA3B;
localparam [31:0] RZF_FP32_LN2 = 32'h3F31_7218;
localparam RZF_FP32_BIAS = 127;
localparam RZF_DOT4_GUARD = 8;
localparam RZF_EXP2_FRAC = 26;
localparam [25:0] RZF_EXP2_C1 = 26'd46516320;
localparam [25:0] RZF_EXP2_C2 = 26'd16121328;
localparam [30:0] RZF_LOG_K1 = 31'd1549082005;
localparam [30:0] RZF_LOG_K2 = 31'd774541002;
localparam [30:0] RZF_LOG_K3 = 31'd516360668;
/* verilator lint_on UNUSEDPARAM */
