// Four exact products reduced to one FP32 value. Each product comes in as a
// class, a sign, an integer significand M of PROD_W bits and an exponent
// field, with the value M * 2^(exp - EXP_BIAS). Stage 1 (shared with the
// product front end) finds the largest exponent, stage 2 aligns with G guard
// bits and adds, and stage 3 normalizes and rounds with R32.
module rzf_dot4 #(
    parameter PROD_W = 16,
    parameter EXP_W = 9,
    parameter EXP_BIAS = 268
) (
    input wire clk,
    input wire [3:0] in_nan,
    input wire [3:0] in_inf,
    input wire [3:0] in_zero,
    input wire [3:0] in_sign,
    input wire [4*EXP_W-1:0] in_exp,
    input wire [4*PROD_W-1:0] in_sig,
    output reg [31:0] out_value
);
  `include "rzf_fp.vh"

  localparam GUARD = RZF_DOT4_GUARD;
  localparam LANES = 4;
  localparam ALIGN_W = PROD_W + GUARD;
  localparam SUM_W = ALIGN_W + 2;  // magnitude of the four-term sum
  localparam CARRY_W = 3;  // count of carry ins, 0 to 4
  localparam SHIFT_W = $clog2(ALIGN_W + 1);
  localparam [SHIFT_W-1:0] SHIFT_ALL = ALIGN_W[SHIFT_W-1:0];
  localparam ZCOUNT_W = $clog2(SUM_W + 1);
  localparam SIG_W = 24;
  localparam HIGH_W = SUM_W - SIG_W;  // sum bits above a 24-bit significand
  localparam signed [EXP_W+2:0] HIGH_EXP = $signed(HIGH_W[EXP_W+2:0]);
  localparam FRAC_W = SIG_W - 1;
  localparam EXP_RES_W = EXP_W + 3;
  localparam FIELD_EXP_W = 8;
  localparam [FIELD_EXP_W-1:0] EXP_MAX = {FIELD_EXP_W{1'b1}};
  // Biased FP32 exponent of a sum whose leading one sits at the top of SUM_W
  localparam integer EXP_OFFSET_INT = RZF_FP32_BIAS - EXP_BIAS - GUARD + SUM_W - 1;
  localparam signed [EXP_RES_W-1:0] EXP_OFFSET = $signed(EXP_OFFSET_INT[EXP_RES_W-1:0]);

  // Stage 1: largest exponent among the non-zero products
  wire [3:0] dot_live = ~in_zero & ~in_inf & ~in_nan;
  wire [EXP_W-1:0] dot_exp[0:LANES-1];
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_exp
      assign dot_exp[lane] = dot_live[lane] ? in_exp[EXP_W*lane+:EXP_W] : {EXP_W{1'b0}};
    end
  endgenerate

  wire [EXP_W-1:0] dot_max_low = (dot_exp[0] >= dot_exp[1]) ? dot_exp[0] : dot_exp[1];
  wire [EXP_W-1:0] dot_max_high = (dot_exp[2] >= dot_exp[3]) ? dot_exp[2] : dot_exp[3];
  wire [EXP_W-1:0] dot_max = (dot_max_low >= dot_max_high) ? dot_max_low : dot_max_high;

  // Specials
  wire dot_nan = (|in_nan) | ((|(in_inf & ~in_sign)) & (|(in_inf & in_sign)));
  wire dot_inf = |in_inf;
  wire dot_inf_sign = |(in_inf & in_sign);

  reg [SHIFT_W-1:0] dot_shift_s1[0:LANES-1];
  reg [PROD_W-1:0] dot_sig_s1[0:LANES-1];
  reg [3:0] dot_sign_s1;
  reg [EXP_W-1:0] dot_max_s1;
  reg dot_nan_s1;
  reg dot_inf_s1;
  reg dot_inf_sign_s1;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_stage1
      wire [EXP_W-1:0] dot_diff = dot_max - dot_exp[lane];
      always @(posedge clk) begin
        dot_shift_s1[lane] <=
            (dot_diff >= {{(EXP_W-SHIFT_W){1'b0}}, SHIFT_ALL}) ? SHIFT_ALL : dot_diff[SHIFT_W-1:0];
        dot_sig_s1[lane] <= dot_live[lane] ? in_sig[PROD_W*lane+:PROD_W] : {PROD_W{1'b0}};
      end
    end
  endgenerate

  always @(posedge clk) begin
    dot_sign_s1 <= in_sign;
    dot_max_s1 <= dot_max;
    dot_nan_s1 <= dot_nan;
    dot_inf_s1 <= dot_inf;
    dot_inf_sign_s1 <= dot_inf_sign;
  end

  // Stage 2: truncating alignment and the signed four-term sum
  // Both S and -S are formed, each as inverted terms plus a count of carry
  // ins, and the non-negative one is kept, so no negation follows the add.
  wire [  SUM_W:0] dot_plus_term [0:LANES-1];
  wire [SUM_W-1:0] dot_minus_term[0:LANES-1];
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_align
      wire [ALIGN_W-1:0] dot_aligned = {dot_sig_s1[lane], {GUARD{1'b0}}} >> dot_shift_s1[lane];
      wire [SUM_W:0] dot_wide = {3'b000, dot_aligned};
      assign dot_plus_term[lane]  = dot_sign_s1[lane] ? ~dot_wide : dot_wide;
      assign dot_minus_term[lane] = dot_sign_s1[lane] ? dot_wide[SUM_W-1:0] : ~dot_wide[SUM_W-1:0];
    end
  endgenerate

  wire [CARRY_W-1:0] dot_plus_carries = {2'b00, dot_sign_s1[0]} + {2'b00, dot_sign_s1[1]}
      + {2'b00, dot_sign_s1[2]} + {2'b00, dot_sign_s1[3]};
  wire [CARRY_W-1:0] dot_minus_carries = LANES[CARRY_W-1:0] - dot_plus_carries;
  wire [SUM_W:0] dot_plus_sum = dot_plus_term[0] + dot_plus_term[1] + dot_plus_term[2]
      + dot_plus_term[3] + {{(SUM_W + 1 - CARRY_W) {1'b0}}, dot_plus_carries};
  wire [SUM_W-1:0] dot_minus_sum = dot_minus_term[0] + dot_minus_term[1] + dot_minus_term[2]
      + dot_minus_term[3] + {{(SUM_W - CARRY_W) {1'b0}}, dot_minus_carries};
  wire dot_negative = dot_plus_sum[SUM_W];

  reg [SUM_W-1:0] dot_mag_s2;
  reg dot_sign_s2;
  reg signed [EXP_RES_W-1:0] dot_exp_s2;
  reg dot_nan_s2;
  reg dot_inf_s2;
  reg dot_inf_sign_s2;

  always @(posedge clk) begin
    dot_mag_s2 <= dot_negative ? dot_minus_sum : dot_plus_sum[SUM_W-1:0];
    dot_sign_s2 <= dot_negative;
    dot_exp_s2 <= $signed({3'b000, dot_max_s1}) + EXP_OFFSET;
    dot_nan_s2 <= dot_nan_s1;
    dot_inf_s2 <= dot_inf_s1;
    dot_inf_sign_s2 <= dot_inf_sign_s1;
  end

  // Stage 3: normalize and round (R32)
  // A sum below 2^24 is exact and only shifts left. A larger one shifts
  // right by at most HIGH_W bits and rounds. The two paths run side by side.

  // Exact path
  wire [ZCOUNT_W-1:0] dot_low_zeros_s2;

  rzf_lzc #(
      .WIDTH  (SIG_W),
      .COUNT_W(ZCOUNT_W)
  ) u_low_zeros (
      .in_value (dot_mag_s2[SIG_W-1:0]),
      .out_zeros(dot_low_zeros_s2)
  );

  wire [FRAC_W-1:0] dot_low_frac_s2 = dot_mag_s2[FRAC_W-1:0] << dot_low_zeros_s2;
  wire signed [EXP_RES_W-1:0] dot_low_exp_s2 = dot_exp_s2 - HIGH_EXP - $signed(
      {{(EXP_RES_W - ZCOUNT_W) {1'b0}}, dot_low_zeros_s2}
  );

  // Rounding path
  wire [ZCOUNT_W-1:0] dot_high_zeros_s2;

  rzf_lzc #(
      .WIDTH  (HIGH_W),
      .COUNT_W(ZCOUNT_W)
  ) u_high_zeros (
      .in_value (dot_mag_s2[SUM_W-1:SIG_W]),
      .out_zeros(dot_high_zeros_s2)
  );

  wire [SUM_W-1:0] dot_high_norm_s2 = dot_mag_s2 << dot_high_zeros_s2;
  wire [SIG_W-1:0] dot_kept_s2 = dot_high_norm_s2[SUM_W-1-:SIG_W];
  wire dot_guard_s2 = dot_high_norm_s2[SUM_W-1-SIG_W];
  wire dot_rest_s2 = |dot_high_norm_s2[SUM_W-2-SIG_W:0];
  wire dot_round_up_s2 = dot_guard_s2 & (dot_rest_s2 | dot_kept_s2[0]);
  wire [SIG_W:0] dot_rounded_s2 = {1'b0, dot_kept_s2} + {{SIG_W{1'b0}}, dot_round_up_s2};
  wire signed [EXP_RES_W-1:0] dot_high_exp_s2 = dot_exp_s2 - $signed(
      {{(EXP_RES_W - ZCOUNT_W) {1'b0}}, dot_high_zeros_s2}
  ) + $signed(
      {{(EXP_RES_W - 1) {1'b0}}, dot_rounded_s2[SIG_W]}
  );

  wire dot_high_s2 = |dot_mag_s2[SUM_W-1:SIG_W];
  wire signed [EXP_RES_W-1:0] dot_exp_res_s2 = dot_high_s2 ? dot_high_exp_s2 : dot_low_exp_s2;
  wire [FRAC_W-1:0] dot_frac_res_s2 = dot_high_s2 ? dot_rounded_s2[FRAC_W-1:0] : dot_low_frac_s2;
  wire dot_flush_s2 = dot_exp_res_s2 <= 0;
  wire dot_over_s2 = dot_exp_res_s2 >= $signed({{(EXP_RES_W - FIELD_EXP_W) {1'b0}}, EXP_MAX});
  wire dot_zero_s2 = dot_mag_s2 == {SUM_W{1'b0}};

  always @(posedge clk) begin
    if (dot_nan_s2) begin
      out_value <= RZF_FP32_QNAN;
    end else if (dot_inf_s2) begin
      out_value <= {dot_inf_sign_s2, RZF_FP32_POS_INF[30:0]};
    end else if (dot_zero_s2) begin
      out_value <= 32'd0;
    end else if (dot_over_s2) begin
      out_value <= {dot_sign_s2, RZF_FP32_POS_INF[30:0]};
    end else if (dot_flush_s2) begin
      out_value <= {dot_sign_s2, 31'd0};
    end else begin
      out_value <= {dot_sign_s2, dot_exp_res_s2[FIELD_EXP_W-1:0], dot_frac_res_s2};
    end
  end

endmodule
