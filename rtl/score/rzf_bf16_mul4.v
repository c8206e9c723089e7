// Four exact BF16 x BF16 products in the form dot4 takes: class, sign, the
// 16-bit integer significand and the sum of the two biased exponents (the
// product is M * 2^(exp - 268)). Denormal operands read as zero.
module rzf_bf16_mul4 (
    input  wire [63:0] in_a,
    input  wire [63:0] in_b,
    output wire [ 3:0] out_nan,
    output wire [ 3:0] out_inf,
    output wire [ 3:0] out_zero,
    output wire [ 3:0] out_sign,
    output wire [35:0] out_exp,
    output wire [63:0] out_sig
);

  localparam LANES = 4;
  localparam ELEM_W = 16;
  localparam FRAC_W = 7;
  localparam FIELD_EXP_W = 8;
  localparam SIGN_BIT = ELEM_W - 1;
  localparam EXP_W = 9;
  localparam SIG_W = FRAC_W + 1;
  localparam PROD_W = 16;
  localparam [FIELD_EXP_W-1:0] EXP_MAX = {FIELD_EXP_W{1'b1}};

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ELEM_W-1:0] a = in_a[ELEM_W*lane+:ELEM_W];
      wire [ELEM_W-1:0] b = in_b[ELEM_W*lane+:ELEM_W];
      wire [FIELD_EXP_W-1:0] a_exp = a[FRAC_W+:FIELD_EXP_W];
      wire [FIELD_EXP_W-1:0] b_exp = b[FRAC_W+:FIELD_EXP_W];
      wire [FRAC_W-1:0] a_frac = a[FRAC_W-1:0];
      wire [FRAC_W-1:0] b_frac = b[FRAC_W-1:0];
      wire a_zero = a_exp == {FIELD_EXP_W{1'b0}};
      wire b_zero = b_exp == {FIELD_EXP_W{1'b0}};
      wire a_max = a_exp == EXP_MAX;
      wire b_max = b_exp == EXP_MAX;
      wire a_nan = a_max & (|a_frac);
      wire b_nan = b_max & (|b_frac);
      wire a_inf = a_max & ~(|a_frac);
      wire b_inf = b_max & ~(|b_frac);
      wire nan = a_nan | b_nan | (a_inf & b_zero) | (b_inf & a_zero);
      wire [PROD_W-1:0] a_sig = {{(PROD_W - SIG_W) {1'b0}}, 1'b1, a_frac};
      wire [PROD_W-1:0] b_sig = {{(PROD_W - SIG_W) {1'b0}}, 1'b1, b_frac};

      assign out_nan[lane] = nan;
      assign out_inf[lane] = (a_inf | b_inf) & ~nan;
      assign out_zero[lane] = (a_zero | b_zero) & ~nan;
      assign out_sign[lane] = a[SIGN_BIT] ^ b[SIGN_BIT];
      assign out_exp[EXP_W*lane+:EXP_W] = {1'b0, a_exp} + {1'b0, b_exp};
      assign out_sig[PROD_W*lane+:PROD_W] = a_sig * b_sig;
    end
  endgenerate

endmodule
