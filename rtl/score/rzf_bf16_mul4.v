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
  localparam EXP_W = 9;
  localparam SIG_W = 8;
  localparam PROD_W = 16;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [ELEM_W-1:0] a = in_a[ELEM_W*lane+:ELEM_W];
      wire [ELEM_W-1:0] b = in_b[ELEM_W*lane+:ELEM_W];
      wire a_zero = a[14:7] == 8'h00;
      wire b_zero = b[14:7] == 8'h00;
      wire a_max = a[14:7] == 8'hFF;
      wire b_max = b[14:7] == 8'hFF;
      wire a_nan = a_max & (|a[6:0]);
      wire b_nan = b_max & (|b[6:0]);
      wire a_inf = a_max & ~(|a[6:0]);
      wire b_inf = b_max & ~(|b[6:0]);
      wire nan = a_nan | b_nan | (a_inf & b_zero) | (b_inf & a_zero);
      wire [PROD_W-1:0] a_sig = {{(PROD_W - SIG_W) {1'b0}}, 1'b1, a[6:0]};
      wire [PROD_W-1:0] b_sig = {{(PROD_W - SIG_W) {1'b0}}, 1'b1, b[6:0]};

      assign out_nan[lane] = nan;
      assign out_inf[lane] = (a_inf | b_inf) & ~nan;
      assign out_zero[lane] = (a_zero | b_zero) & ~nan;
      assign out_sign[lane] = a[15] ^ b[15];
      assign out_exp[EXP_W*lane+:EXP_W] = {1'b0, a[14:7]} + {1'b0, b[14:7]};
      assign out_sig[PROD_W*lane+:PROD_W] = a_sig * b_sig;
    end
  endgenerate

endmodule
