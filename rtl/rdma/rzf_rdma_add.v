// FP32 add in two stages for the tile sums, with the same results as the
// three-stage rzf_fp32_add: 24 bits nearest even, infinity at 2^128, a
// signed zero below 2^-126, canonical NaN, +0 for an exact zero sum of
// opposite signs, and operands with a zero exponent field read as zeros.
// Stage 1 orders, aligns and adds the significands and classifies the
// operands. Stage 2 normalizes through a near and a far path and rounds, so
// the result follows the operands by one cycle. flushed marks a result that
// is a zero although the exact sum is not, for the tile's flush flag.
//
// We keep this adder apart from rzf_fp32_add and rzf_acc_add. Its stage
// split suits the accumulator loops of rzf_rdma_acc, and it rounds through a
// near and a far path that the other two do not have. A shared adder with the
// stage split as a parameter would hold three different bodies behind
// generate branches, so it would only move the duplication.
module rzf_rdma_add (
    input  wire        clk,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output reg  [31:0] result,
    output wire        flushed
);
  localparam SIG_W = 24;
  localparam EXT_W = SIG_W + 3;
  localparam SUM_W = EXT_W + 1;
  localparam SHIFT_W = 5;
  localparam EXP_W = 10;
  localparam LZC_W = 5;
  localparam [7:0] EXP_MAX = 8'hFF;
  localparam [31:0] QNAN = 32'h7FC00000;
  localparam [30:0] INF_MAG = 31'h7F800000;
  localparam signed [EXP_W-1:0] EXP_INF = 255;
  localparam [1:0] SPECIAL_NONE = 2'd0;
  localparam [1:0] SPECIAL_NAN = 2'd1;
  localparam [1:0] SPECIAL_INF = 2'd2;
  localparam [1:0] SPECIAL_ZERO = 2'd3;

  // Order by magnitude and classify
  wire a_zero = a[30:23] == 8'd0;
  wire b_zero = b[30:23] == 8'd0;
  wire a_nan = (a[30:23] == EXP_MAX) & (a[22:0] != 23'd0);
  wire b_nan = (b[30:23] == EXP_MAX) & (b[22:0] != 23'd0);
  wire a_inf = a[30:0] == INF_MAG;
  wire b_inf = b[30:0] == INF_MAG;
  wire [30:0] a_mag = a_zero ? 31'd0 : a[30:0];
  wire [30:0] b_mag = b_zero ? 31'd0 : b[30:0];
  wire a_big = a_mag >= b_mag;
  wire [30:0] big_mag = a_big ? a_mag : b_mag;
  wire [30:0] small_mag = a_big ? b_mag : a_mag;
  // The exponent difference comes from the exponents alone, beside the
  // magnitude compare rather than behind it, so the shift amount is ready
  // before the significand to shift
  wire [8:0] diff_ab = {1'b0, a_mag[30:23]} - {1'b0, b_mag[30:23]};
  wire [7:0] diff_ba = b_mag[30:23] - a_mag[30:23];
  wire [7:0] diff = diff_ab[8] ? diff_ba : diff_ab[7:0];
  wire [SHIFT_W-1:0] shift = (diff > EXT_W) ? EXT_W[SHIFT_W-1:0] : diff[SHIFT_W-1:0];
  wire big_sign = a_big ? a[31] : b[31];
  wire subtract = a[31] ^ b[31];
  wire [SIG_W-1:0] big_sig = {~(a_zero & b_zero), big_mag[22:0]};
  wire [SIG_W-1:0] small_sig = {small_mag[30:23] != 8'd0, small_mag[22:0]};

  // Align with sticky, add or subtract
  wire [EXT_W-1:0] small_ext = {small_sig, 3'b000};
  wire [EXT_W-1:0] small_shifted = small_ext >> shift;
  wire [EXT_W-1:0] lost_mask = ~({EXT_W{1'b1}} << shift);
  wire lost = |(small_ext & lost_mask);
  wire [EXT_W-1:0] small_aligned = {small_shifted[EXT_W-1:1], small_shifted[0] | lost};
  wire [SUM_W-1:0] big_ext = {1'b0, big_sig, 3'b000};
  wire [SUM_W-1:0] sum = subtract ? big_ext - {1'b0, small_aligned} :
      big_ext + {1'b0, small_aligned};

  // Results that do not depend on the sum
  wire [1:0] special = (a_nan | b_nan | (a_inf & b_inf & subtract)) ? SPECIAL_NAN :
      (a_inf | b_inf) ? SPECIAL_INF : (a_zero & b_zero) ? SPECIAL_ZERO : SPECIAL_NONE;
  wire special_sign = (a_inf | b_inf) ? (a_inf ? a[31] : b[31]) : a[31] & b[31];

  // Stage register
  reg [SUM_W-1:0] sum_s1;
  reg [7:0] exp_s1;
  reg sign_s1;
  reg [1:0] special_s1;
  reg special_sign_s1;

  always @(posedge clk) begin
    sum_s1 <= sum;
    exp_s1 <= big_mag[30:23];
    sign_s1 <= big_sign;
    special_s1 <= special;
    special_sign_s1 <= special_sign;
  end

  // Far path: one bit of normalization at most, then rounding
  wire top = sum_s1[SUM_W-1];
  wire mid = sum_s1[SUM_W-2];
  wire [SIG_W-1:0] far_kept = top ? sum_s1[SUM_W-1:4] : mid ? sum_s1[SUM_W-2:3] : sum_s1[SUM_W-3:2];
  wire far_guard = top ? sum_s1[3] : mid ? sum_s1[2] : sum_s1[1];
  wire far_sticky = top ? |sum_s1[2:0] : mid ? |sum_s1[1:0] : sum_s1[0];
  wire far_up = far_guard & (far_sticky | far_kept[0]);
  wire [SIG_W:0] far_rounded = {1'b0, far_kept} + {{SIG_W{1'b0}}, far_up};
  wire far_carry = far_rounded[SIG_W];
  wire signed [EXP_W-1:0] far_exp = $signed(
      {2'b00, exp_s1}
  ) + (top ? 10'sd1 : mid ? 10'sd0 : -10'sd1) + (far_carry ? 10'sd1 : 10'sd0);
  wire [22:0] far_fraction = far_carry ? 23'd0 : far_rounded[22:0];

  // Near path: cancellation of two or more bits is exact
  reg [LZC_W-1:0] lzc;
  integer bit_index;
  always @(*) begin
    lzc = SUM_W[LZC_W-1:0];
    for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
      if (sum_s1[bit_index]) begin
        lzc = SUM_W[LZC_W-1:0] - 1'b1 - bit_index[LZC_W-1:0];
      end
    end
  end
  wire near = ~top & ~mid & ~sum_s1[SUM_W-3];
  // The top bits are the hidden one and the tail is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] near_shifted = sum_s1 << (lzc - 1'b1);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [EXP_W-1:0] near_exp = $signed(
      {2'b00, exp_s1}
  ) - $signed(
      {{(EXP_W - LZC_W) {1'b0}}, lzc}
  ) + 10'sd1;
  wire signed [EXP_W-1:0] exp_final = near ? near_exp : far_exp;
  wire [22:0] fraction_final = near ? near_shifted[SUM_W-3:3] : far_fraction;

  always @(*) begin
    if (special_s1 == SPECIAL_NAN) begin
      result = QNAN;
    end else if (special_s1 == SPECIAL_INF) begin
      result = {special_sign_s1, INF_MAG};
    end else if (special_s1 == SPECIAL_ZERO) begin
      result = {special_sign_s1, 31'd0};
    end else if (sum_s1 == {SUM_W{1'b0}}) begin
      result = 32'd0;
    end else if (exp_final >= EXP_INF) begin
      result = {sign_s1, INF_MAG};
    end else if (exp_final <= 0) begin
      result = {sign_s1, 31'd0};
    end else begin
      result = {sign_s1, exp_final[7:0], fraction_final};
    end
  end

  assign flushed = (special_s1 == SPECIAL_NONE) & (sum_s1 != {SUM_W{1'b0}}) & (exp_final <= 0);

endmodule
