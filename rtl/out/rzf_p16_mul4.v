// Four exact P16 x BF16 products in the form dot4 takes: class, sign, the
// 24-bit integer significand and the sum of the two biased exponents (the
// product is M * 2^(exp - 276)). A P16 value is the top 24 bits of an FP32
// pattern, so it carries 15 fraction bits.
module rzf_p16_mul4 (
    input  wire [95:0] in_p,
    input  wire [63:0] in_v,
    output wire [ 3:0] out_nan,
    output wire [ 3:0] out_inf,
    output wire [ 3:0] out_zero,
    output wire [ 3:0] out_sign,
    output wire [35:0] out_exp,
    output wire [95:0] out_sig
);

  localparam LANES = 4;
  localparam P_W = 24;
  localparam V_W = 16;
  localparam P_FRAC_W = 15;
  localparam V_FRAC_W = 7;
  localparam FIELD_EXP_W = 8;
  localparam EXP_W = 9;
  localparam PROD_W = 24;
  localparam [FIELD_EXP_W-1:0] EXP_MAX = {FIELD_EXP_W{1'b1}};

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [P_W-1:0] p = in_p[P_W*lane+:P_W];
      wire [V_W-1:0] v = in_v[V_W*lane+:V_W];
      wire [FIELD_EXP_W-1:0] p_exp = p[P_FRAC_W+:FIELD_EXP_W];
      wire [FIELD_EXP_W-1:0] v_exp = v[V_FRAC_W+:FIELD_EXP_W];
      wire [P_FRAC_W-1:0] p_frac = p[P_FRAC_W-1:0];
      wire [V_FRAC_W-1:0] v_frac = v[V_FRAC_W-1:0];
      wire p_zero = p_exp == {FIELD_EXP_W{1'b0}};
      wire v_zero = v_exp == {FIELD_EXP_W{1'b0}};
      wire p_max = p_exp == EXP_MAX;
      wire v_max = v_exp == EXP_MAX;
      wire p_nan = p_max & (|p_frac);
      wire v_nan = v_max & (|v_frac);
      wire p_inf = p_max & ~(|p_frac);
      wire v_inf = v_max & ~(|v_frac);
      wire nan = p_nan | v_nan | (p_inf & v_zero) | (v_inf & p_zero);
      wire [PROD_W-1:0] p_sig = {{(PROD_W - P_FRAC_W - 1) {1'b0}}, 1'b1, p_frac};
      wire [PROD_W-1:0] v_sig = {{(PROD_W - V_FRAC_W - 1) {1'b0}}, 1'b1, v_frac};

      assign out_nan[lane] = nan;
      assign out_inf[lane] = (p_inf | v_inf) & ~nan;
      assign out_zero[lane] = (p_zero | v_zero) & ~nan;
      assign out_sign[lane] = p[P_W-1] ^ v[V_W-1];
      assign out_exp[EXP_W*lane+:EXP_W] = {1'b0, p_exp} + {1'b0, v_exp};
      assign out_sig[PROD_W*lane+:PROD_W] = p_sig * v_sig;
    end
  endgenerate

endmodule
