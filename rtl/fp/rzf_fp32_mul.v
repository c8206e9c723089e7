// FP32 multiply with the engine's rounding (24 bits nearest even, then
// infinity at 2^128 and a signed zero below 2^-126) and IEEE specials. The
// result appears three cycles after the operands, and the stages move only
// while en is high. An operand with a zero exponent field reads as a zero of
// its sign, as the engine reads a subnormal scale.
module rzf_fp32_mul (
    input wire clk,
    input wire en,
    input wire [31:0] a,
    input wire [31:0] b,
    output wire [31:0] result
);
  `include "rzf_fp.vh"

  localparam EXP_W = 11;
  localparam SIG_W = 24;
  localparam HALF_W = 12;
  localparam PROD_W = 2 * SIG_W;
  localparam [7:0] EXP_MAX = 8'hFF;
  localparam signed [EXP_W-1:0] BIAS_HIGH = 126;
  localparam signed [EXP_W-1:0] BIAS_LOW = 127;
  localparam signed [EXP_W-1:0] EXP_INF = 255;

  // Unpacked operands
  wire [SIG_W-1:0] mul_a_sig = {1'b1, a[22:0]};
  wire [SIG_W-1:0] mul_b_sig = {1'b1, b[22:0]};
  wire mul_a_zero = a[30:23] == 8'd0;
  wire mul_b_zero = b[30:23] == 8'd0;
  wire mul_a_inf = a[30:0] == RZF_FP32_POS_INF[30:0];
  wire mul_b_inf = b[30:0] == RZF_FP32_POS_INF[30:0];
  wire mul_a_nan = (a[30:23] == EXP_MAX) & (a[22:0] != 23'd0);
  wire mul_b_nan = (b[30:23] == EXP_MAX) & (b[22:0] != 23'd0);

  // Stage 1: two half products, exponent sum, special class
  reg [SIG_W+HALF_W-1:0] mul_prod_low_s1;
  reg [SIG_W+HALF_W-1:0] mul_prod_high_s1;
  reg signed [EXP_W-1:0] mul_exp_s1;
  reg mul_sign_s1;
  reg mul_nan_s1;
  reg mul_inf_s1;
  reg mul_zero_s1;

  always @(posedge clk) begin
    if (en) begin
      mul_prod_low_s1 <= mul_a_sig * mul_b_sig[HALF_W-1:0];
      mul_prod_high_s1 <= mul_a_sig * mul_b_sig[SIG_W-1:HALF_W];
      mul_exp_s1 <= $signed({3'd0, a[30:23]}) + $signed({3'd0, b[30:23]});
      mul_sign_s1 <= a[31] ^ b[31];
      mul_nan_s1 <= mul_a_nan | mul_b_nan | (mul_a_inf & mul_b_zero) | (mul_a_zero & mul_b_inf);
      mul_inf_s1 <= mul_a_inf | mul_b_inf;
      mul_zero_s1 <= mul_a_zero | mul_b_zero;
    end
  end

  // Stage 2: full product
  reg [PROD_W-1:0] mul_prod_s2;
  reg signed [EXP_W-1:0] mul_exp_s2;
  reg mul_sign_s2;
  reg mul_nan_s2;
  reg mul_inf_s2;
  reg mul_zero_s2;

  always @(posedge clk) begin
    if (en) begin
      mul_prod_s2 <= {mul_prod_high_s1, {HALF_W{1'b0}}} + {{HALF_W{1'b0}}, mul_prod_low_s1};
      mul_exp_s2  <= mul_exp_s1;
      mul_sign_s2 <= mul_sign_s1;
      mul_nan_s2  <= mul_nan_s1;
      mul_inf_s2  <= mul_inf_s1;
      mul_zero_s2 <= mul_zero_s1;
    end
  end

  // Stage 3: normalize, round, range
  wire mul_high = mul_prod_s2[PROD_W-1];
  wire [SIG_W-1:0] mul_kept = mul_high ? mul_prod_s2[PROD_W-1:SIG_W] : mul_prod_s2[PROD_W-2:SIG_W-1];
  wire mul_guard = mul_high ? mul_prod_s2[SIG_W-1] : mul_prod_s2[SIG_W-2];
  wire mul_sticky = mul_high ? |mul_prod_s2[SIG_W-2:0] : |mul_prod_s2[SIG_W-3:0];
  wire mul_round_up = mul_guard & (mul_sticky | mul_kept[0]);
  wire [SIG_W:0] mul_rounded = {1'b0, mul_kept} + {{SIG_W{1'b0}}, mul_round_up};
  wire mul_carry = mul_rounded[SIG_W];
  wire signed [EXP_W-1:0] mul_exp_biased = mul_exp_s2 - (mul_high ? BIAS_HIGH : BIAS_LOW) + $signed(
      {{(EXP_W - 1) {1'b0}}, mul_carry}
  );
  wire [22:0] mul_fraction = mul_carry ? 23'd0 : mul_rounded[22:0];

  reg [31:0] mul_result_s3;

  always @(posedge clk) begin
    if (en) begin
      if (mul_nan_s2) begin
        mul_result_s3 <= RZF_FP32_QNAN;
      end else if (mul_inf_s2 || (!mul_zero_s2 && mul_exp_biased >= EXP_INF)) begin
        mul_result_s3 <= {mul_sign_s2, RZF_FP32_POS_INF[30:0]};
      end else if (mul_zero_s2 || mul_exp_biased <= 0) begin
        mul_result_s3 <= {mul_sign_s2, 31'd0};
      end else begin
        mul_result_s3 <= {mul_sign_s2, mul_exp_biased[7:0], mul_fraction};
      end
    end
  end

  assign result = mul_result_s3;

endmodule
