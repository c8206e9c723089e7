// Descriptor check, every rule in stage 1 and their OR in stage 2
module rzf_jobq_check #(
    parameter RZF_HAS_FP8  = 1,
    parameter RZF_HAS_BIAS = 1
) (
    clk,
    desc,
    desc_bad
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"

  localparam WORD_W = RZF_DESC_WORD_W;
  localparam ADDR_HI_W = RZF_ADDR_W - WORD_W;

  // Rules
  localparam RULE_D = 0;
  localparam RULE_G = 1;
  localparam RULE_ZERO_SIZE = 2;
  localparam RULE_FLAGS = 3;
  localparam RULE_KV_HEADS = 4;
  localparam RULE_RESERVED_WORD = 5;
  localparam RULE_ADDR_HIGH = 6;
  localparam RULE_BIAS_BUILD = 7;
  localparam RULE_FP8_BUILD = 8;
  localparam RULE_ALIGN16 = 9;
  localparam RULE_LSE_ALIGN = 10;
  localparam RULE_BIAS_ALIGN = 11;
  localparam RULE_CPL_ALIGN = 12;
  localparam RULE_QK_STRIDE = 13;
  localparam RULE_VO_STRIDE = 14;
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

  // Every address high word holds eight address bits, and the rest is reserved.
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

  wire q_stride_short = stride_short(check_word[RZF_DW_Q_ROW_STRIDE], row_bytes_q);
  wire k_stride_short = stride_short(check_word[RZF_DW_K_ROW_STRIDE], row_bytes_k);
  wire v_stride_short = stride_short(check_word[RZF_DW_V_ROW_STRIDE], row_bytes_v);
  wire o_stride_short = stride_short(check_word[RZF_DW_O_ROW_STRIDE], row_bytes_o);

  // Stage 1: one flag per rule
  wire [RULES-1:0] check_rules;
  assign check_rules[RULE_D] = (check_d[D_STEP_BITS-1:0] != 0) | (check_d < D_MIN) | (check_d > D_MAX);
  // G must be a power of two no larger than the sub-blocks of a block.
  assign check_rules[RULE_G] = (check_g == 0) | ((check_g & (check_g - 1'b1)) != 0) | (check_g > G_MAX);
  assign check_rules[RULE_ZERO_SIZE] = (check_kv_heads[RZF_HEAD_W-1:0] == 0) |
      (check_word[RZF_DW_LEN_Q] == 0) | (check_word[RZF_DW_LEN_K] == 0);
  assign check_rules[RULE_FLAGS] = |(check_flags & ~RZF_DF_DEFINED);
  assign check_rules[RULE_KV_HEADS] = |check_kv_heads[WORD_W-1:RZF_HEAD_W];
  assign check_rules[RULE_RESERVED_WORD] = |check_word[RZF_DW_RESERVED];
  assign check_rules[RULE_ADDR_HIGH] = |addr_high_unused;
  assign check_rules[RULE_BIAS_BUILD] = (RZF_HAS_BIAS == 0) & check_bias;
  assign check_rules[RULE_FP8_BUILD] = (RZF_HAS_FP8 == 0) & (check_q_e4m3 | check_k_e4m3 | check_v_e4m3);
  assign check_rules[RULE_ALIGN16] = |align16_bits;
  assign check_rules[RULE_LSE_ALIGN] = check_lse & (|align4_bits);
  assign check_rules[RULE_BIAS_ALIGN] = check_bias & (|align64_bias);
  assign check_rules[RULE_CPL_ALIGN] = |align64_cpl;
  assign check_rules[RULE_QK_STRIDE] = q_stride_short | k_stride_short;
  assign check_rules[RULE_VO_STRIDE] = v_stride_short | o_stride_short;

  reg [RULES-1:0] check_rules_s1;
  reg check_bad_s2;

  // Stage 2: any rule
  // No valid travels with the check, because the prefetched descriptor stays
  // stable while it runs.
  always @(posedge clk) begin
    check_rules_s1 <= check_rules;
    check_bad_s2   <= |check_rules_s1;
  end

  assign desc_bad = check_bad_s2;

endmodule
