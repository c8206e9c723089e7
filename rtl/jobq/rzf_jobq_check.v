// Descriptor validation, two register stages
//
// Stage 1 evaluates every rule on its own; stage 2 combines them. The input is
// the prefetched descriptor, which stays stable while the check runs.
module rzf_jobq_check #(
    parameter RZF_HAS_FP8  = 1,
    parameter RZF_HAS_BIAS = 1
) (
    clk,
    desc,
    desc_bad
);
  // Shared sizes, only a few used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORD_W = 32;
  localparam ADDR_HI_W = RZF_ADDR_W - WORD_W;
  localparam RULES = 15;
  localparam ROW_BYTES_W = 10;
  localparam ALIGN16_W = 4;
  localparam ALIGN4_W = 2;
  localparam ALIGN64_W = 6;
  localparam [RZF_D_W-1:0] D_MIN = RZF_D_MIN;
  localparam [RZF_D_W-1:0] D_MAX = RZF_D_MAX;
  localparam D_STEP_BITS = 4;
  localparam [RZF_DF_G_W-1:0] G_MAX = RZF_SUBS;

  input wire clk;
  input wire [RZF_DESC_W-1:0] desc;
  output wire desc_bad;

  wire [WORD_W-1:0] check_word[0:RZF_DESC_WORDS-1];
  genvar word_index;
  generate
    for (word_index = 0; word_index < RZF_DESC_WORDS; word_index = word_index + 1) begin : g_word
      assign check_word[word_index] = desc[WORD_W*word_index+:WORD_W];
    end
  endgenerate

  // A row stride is too small when it is below d times the element size.
  function stride_short;
    input [WORD_W-1:0] stride;
    input [ROW_BYTES_W-1:0] row_bytes;
    begin
      stride_short = (stride[WORD_W-1:ROW_BYTES_W] == 0) & (stride[ROW_BYTES_W-1:0] < row_bytes);
    end
  endfunction

  // Fields
  wire [WORD_W-1:0] check_flags = check_word[RZF_DW_FLAGS];
  wire [RZF_D_W-1:0] check_d = check_flags[RZF_DF_D_LSB+:RZF_DF_D_W];
  wire [RZF_DF_G_W-1:0] check_g = check_flags[RZF_DF_G_LSB+:RZF_DF_G_W];
  wire check_bias = check_flags[RZF_DF_BIAS];
  wire check_q_e4m3 = check_flags[RZF_DF_Q_E4M3];
  wire check_k_e4m3 = check_flags[RZF_DF_K_E4M3];
  wire check_v_e4m3 = check_flags[RZF_DF_V_E4M3];
  wire check_fp32 = check_flags[RZF_DF_OUT_FP32];
  wire check_lse = check_flags[RZF_DF_LSE];
  wire [WORD_W-1:0] check_kv_heads = check_word[RZF_DW_KV_HEADS];

  wire [ROW_BYTES_W-1:0] d_bytes = {{(ROW_BYTES_W - RZF_D_W) {1'b0}}, check_d};
  wire [ROW_BYTES_W-1:0] row_bytes_q = check_q_e4m3 ? d_bytes : d_bytes << 1;
  wire [ROW_BYTES_W-1:0] row_bytes_k = check_k_e4m3 ? d_bytes : d_bytes << 1;
  wire [ROW_BYTES_W-1:0] row_bytes_v = check_v_e4m3 ? d_bytes : d_bytes << 1;
  wire [ROW_BYTES_W-1:0] row_bytes_o = check_fp32 ? d_bytes << 2 : d_bytes << 1;

  // Every address high word holds eight address bits; the rest is reserved.
  wire [WORD_W-ADDR_HI_W-1:0] addr_high_unused =
      check_word[RZF_DW_Q_BASE + 1][WORD_W-1:ADDR_HI_W] |
      check_word[RZF_DW_K_BASE + 1][WORD_W-1:ADDR_HI_W] |
      check_word[RZF_DW_V_BASE + 1][WORD_W-1:ADDR_HI_W] |
      check_word[RZF_DW_O_BASE + 1][WORD_W-1:ADDR_HI_W] |
      check_word[RZF_DW_LSE_BASE + 1][WORD_W-1:ADDR_HI_W] |
      check_word[RZF_DW_BIAS_BASE + 1][WORD_W-1:ADDR_HI_W] |
      check_word[RZF_DW_COMPLETION + 1][WORD_W-1:ADDR_HI_W];

  wire [ALIGN16_W-1:0] align16_bits =
      check_word[RZF_DW_Q_BASE][ALIGN16_W-1:0] |
      check_word[RZF_DW_K_BASE][ALIGN16_W-1:0] |
      check_word[RZF_DW_V_BASE][ALIGN16_W-1:0] |
      check_word[RZF_DW_O_BASE][ALIGN16_W-1:0] |
      check_word[RZF_DW_Q_ROW_STRIDE][ALIGN16_W-1:0] |
      check_word[RZF_DW_Q_HEAD_STRIDE][ALIGN16_W-1:0] |
      check_word[RZF_DW_K_ROW_STRIDE][ALIGN16_W-1:0] |
      check_word[RZF_DW_K_HEAD_STRIDE][ALIGN16_W-1:0] |
      check_word[RZF_DW_V_ROW_STRIDE][ALIGN16_W-1:0] |
      check_word[RZF_DW_V_HEAD_STRIDE][ALIGN16_W-1:0] |
      check_word[RZF_DW_O_ROW_STRIDE][ALIGN16_W-1:0] |
      check_word[RZF_DW_O_HEAD_STRIDE][ALIGN16_W-1:0];

  wire [ALIGN4_W-1:0] align4_bits =
      check_word[RZF_DW_LSE_BASE][ALIGN4_W-1:0] | check_word[RZF_DW_LSE_HEAD_STRIDE][ALIGN4_W-1:0];
  wire [ALIGN64_W-1:0] align64_bias =
      check_word[RZF_DW_BIAS_BASE][ALIGN64_W-1:0] | check_word[RZF_DW_BIAS_HEAD_STRIDE][ALIGN64_W-1:0];
  wire [ALIGN64_W-1:0] align64_cpl = check_word[RZF_DW_COMPLETION][ALIGN64_W-1:0];

  // Stage 1: one flag per rule
  wire [RULES-1:0] check_rules;
  assign check_rules[0] = (check_d[D_STEP_BITS-1:0] != 0) | (check_d < D_MIN) | (check_d > D_MAX);
  // G must be a power of two no larger than the sub-blocks of a block.
  assign check_rules[1] = (check_g == 0) | ((check_g & (check_g - 1'b1)) != 0) | (check_g > G_MAX);
  assign check_rules[2] = (check_kv_heads[RZF_HEAD_W-1:0] == 0) |
                          (check_word[RZF_DW_LEN_Q] == 0) | (check_word[RZF_DW_LEN_K] == 0);
  assign check_rules[3] = |(check_flags & ~RZF_DF_DEFINED);
  assign check_rules[4] = |check_kv_heads[WORD_W-1:RZF_HEAD_W];
  assign check_rules[5] = |check_word[RZF_DW_RESERVED];
  assign check_rules[6] = |addr_high_unused;
  assign check_rules[7] = (RZF_HAS_BIAS == 0) & check_bias;
  assign check_rules[8] = (RZF_HAS_FP8 == 0) & (check_q_e4m3 | check_k_e4m3 | check_v_e4m3);
  assign check_rules[9] = |align16_bits;
  assign check_rules[10] = check_lse & (|align4_bits);
  assign check_rules[11] = check_bias & (|align64_bias);
  assign check_rules[12] = |align64_cpl;
  assign check_rules[13] = stride_short(
      check_word[RZF_DW_Q_ROW_STRIDE], row_bytes_q
  ) | stride_short(
      check_word[RZF_DW_K_ROW_STRIDE], row_bytes_k
  );
  assign check_rules[14] = stride_short(
      check_word[RZF_DW_V_ROW_STRIDE], row_bytes_v
  ) | stride_short(
      check_word[RZF_DW_O_ROW_STRIDE], row_bytes_o
  );

  reg [RULES-1:0] check_rules_s1;
  reg check_bad_s2;

  // Stage 2: any rule
  always @(posedge clk) begin
    check_rules_s1 <= check_rules;
    check_bad_s2   <= |check_rules_s1;
  end

  assign desc_bad = check_bad_s2;

endmodule
