// One exp2 lane in five stages. The argument is turned into a fixed-point
// number with 26 fraction bits (magnitude truncated). Its integer part becomes
// the exponent, the top seven fraction bits pick a table entry and the rest
// goes through the fixed degree-2 polynomial. The table entry times the
// polynomial is rounded to 24 bits. Every stage moves only while en is high.
module rzf_exp2 (
    input wire clk,
    input wire en,
    input wire [31:0] exp2_y,
    output wire [31:0] exp2_result
);
  `include "rzf_fp.vh"
  `include "rzf_tables.vh"

  localparam FRAC_W = RZF_EXP2_FRAC;  // 26
  localparam INDEX_W = 7;
  localparam REST_W = FRAC_W - INDEX_W;  // 19
  localparam MAG_W = FRAC_W + 7;  // |y| < 128
  localparam FIXED_W = MAG_W + 1;
  localparam INT_W = FIXED_W - FRAC_W;  // n, 8 bits signed
  localparam TAB_W = 27;
  localparam T1_W = 17;
  localparam RC1_W = REST_W + FRAC_W;
  localparam V_W = 19;
  localparam PROD_W = 54;
  localparam V_LOW_W = 12;
  localparam LOW_PROD_W = TAB_W + V_LOW_W;
  localparam LOW_TOP_W = LOW_PROD_W - V_LOW_W;
  localparam HIGH_W = PROD_W - V_LOW_W;
  localparam SUM_W = HIGH_W + 1;
  localparam [SUM_W-1:0] UNIT_LO = 1 << (29 - V_LOW_W);  // one unit at bit 29 of M
  localparam [SUM_W-1:0] UNIT_HI = 1 << (30 - V_LOW_W);
  localparam SIG_W = 24;
  localparam EXP_W = 10;

  localparam [7:0] EXP_FIELD_MAX = 8'hFF;
  localparam [7:0] EXP_FIELD_128 = 8'd134;  // |y| >= 128
  localparam [7:0] EXP_FIELD_64 = 8'd133;
  localparam [22:0] FRAC_127 = 23'h7E0000;  // 127 = 1.984375 * 2^6
  localparam [7:0] EXP_FIELD_POINT = 8'd124;  // shift that gives 26 fraction bits
  localparam SHIFT_W = 4;
  localparam signed [EXP_W-1:0] EXP_MIN = -126;
  localparam signed [EXP_W-1:0] EXP_MAX = 127;
  localparam [7:0] BIAS = RZF_FP32_BIAS;

  // Stage 1: specials and fixed point
  wire exp2_sign = exp2_y[31];
  wire [7:0] exp2_field = exp2_y[30:23];
  wire [SIG_W-1:0] exp2_sig = {exp2_field != 8'd0, exp2_y[22:0]};
  wire exp2_is_nan = (exp2_field == EXP_FIELD_MAX) & (exp2_y[22:0] != 23'd0);
  wire exp2_huge = exp2_field >= EXP_FIELD_128;
  wire exp2_below = exp2_sign & (exp2_huge | ((exp2_field == EXP_FIELD_64) & (exp2_y[22:0] > FRAC_127)));

  wire [SHIFT_W-1:0] exp2_left = exp2_field[SHIFT_W-1:0] - EXP_FIELD_POINT[SHIFT_W-1:0];
  wire [7:0] exp2_right = EXP_FIELD_POINT - exp2_field;
  wire exp2_go_left = exp2_field >= EXP_FIELD_POINT;
  wire [MAG_W-1:0] exp2_mag_left = {{(MAG_W - SIG_W) {1'b0}}, exp2_sig} << exp2_left;
  wire [MAG_W-1:0] exp2_mag_right = (exp2_right >= SIG_W) ? {MAG_W{1'b0}} :
      {{(MAG_W - SIG_W) {1'b0}}, exp2_sig >> exp2_right[4:0]};
  wire [MAG_W-1:0] exp2_mag = exp2_go_left ? exp2_mag_left : exp2_mag_right;
  wire [FIXED_W-1:0] exp2_fixed = exp2_sign ? -{1'b0, exp2_mag} : {1'b0, exp2_mag};

  reg [INDEX_W-1:0] exp2_index_s1;
  reg [REST_W-1:0] exp2_rest_s1;
  reg signed [INT_W-1:0] exp2_int_s1;
  reg exp2_nan_s1;
  reg exp2_inf_s1;
  reg exp2_zero_s1;

  always @(posedge clk) begin
    if (en) begin
      exp2_index_s1 <= exp2_fixed[FRAC_W-1:REST_W];
      exp2_rest_s1  <= exp2_fixed[REST_W-1:0];
      exp2_int_s1   <= $signed(exp2_fixed[FIXED_W-1:FRAC_W]);
      exp2_nan_s1   <= exp2_is_nan;
      exp2_inf_s1   <= ~exp2_is_nan & ~exp2_sign & exp2_huge;
      exp2_zero_s1  <= ~exp2_is_nan & exp2_below;
    end
  end

  // Stage 2: r * C2 and r * C1, table entry
  // The low product bits fall below the floor
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FRAC_W+T1_W-1:0] exp2_rc2 = exp2_rest_s1 * RZF_EXP2_C2;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [T1_W-1:0] exp2_t1_s2;
  reg [RC1_W-1:0] exp2_rc1_s2;
  reg [REST_W-1:0] exp2_rest_s2;
  reg [TAB_W-1:0] exp2_tab_s2;
  reg signed [INT_W-1:0] exp2_int_s2;
  reg exp2_nan_s2;
  reg exp2_inf_s2;
  reg exp2_zero_s2;

  always @(posedge clk) begin
    if (en) begin
      exp2_t1_s2   <= exp2_rc2[FRAC_W+T1_W-1:FRAC_W];
      exp2_rc1_s2  <= exp2_rest_s1 * RZF_EXP2_C1;
      exp2_rest_s2 <= exp2_rest_s1;
      exp2_tab_s2  <= rzf_exp2_tab(exp2_index_s1);
      exp2_int_s2  <= exp2_int_s1;
      exp2_nan_s2  <= exp2_nan_s1;
      exp2_inf_s2  <= exp2_inf_s1;
      exp2_zero_s2 <= exp2_zero_s1;
    end
  end

  // Stage 3: v = (r * C1 + r * t1) >> 26, which is r * (C1 + t1) >> 26
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RC1_W-1:0] exp2_ru = exp2_rc1_s2 + exp2_rest_s2 * exp2_t1_s2;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [V_W-1:0] exp2_v_s3;
  reg [TAB_W-1:0] exp2_tab_s3;
  reg signed [INT_W-1:0] exp2_int_s3;
  reg exp2_nan_s3;
  reg exp2_inf_s3;
  reg exp2_zero_s3;

  always @(posedge clk) begin
    if (en) begin
      exp2_v_s3 <= exp2_ru[FRAC_W+V_W-1:FRAC_W];
      exp2_tab_s3 <= exp2_tab_s2;
      exp2_int_s3 <= exp2_int_s2;
      exp2_nan_s3 <= exp2_nan_s2;
      exp2_inf_s3 <= exp2_inf_s2;
      exp2_zero_s3 <= exp2_zero_s2;
    end
  end

  // Stage 4: M = table * (2^26 + v) as two partial products, split at bit 12
  // of v and added in stage 5
  reg [HIGH_W-1:0] exp2_prod_high_s4;
  reg [LOW_PROD_W-1:0] exp2_prod_low_s4;
  reg signed [INT_W-1:0] exp2_int_s4;
  reg exp2_nan_s4;
  reg exp2_inf_s4;
  reg exp2_zero_s4;

  always @(posedge clk) begin
    if (en) begin
      exp2_prod_high_s4 <= {exp2_tab_s3, {(FRAC_W - V_LOW_W) {1'b0}}} + exp2_tab_s3 * exp2_v_s3[V_W-1:V_LOW_W];
      exp2_prod_low_s4 <= exp2_tab_s3 * exp2_v_s3[V_LOW_W-1:0];
      exp2_int_s4 <= exp2_int_s3;
      exp2_nan_s4 <= exp2_nan_s3;
      exp2_inf_s4 <= exp2_inf_s3;
      exp2_zero_s4 <= exp2_zero_s3;
    end
  end

  // Stage 5: M = high * 2^12 + low, and M plus one unit at either rounding
  // position, all three at once, so that rounding only selects a sum
  wire [SUM_W-1:0] exp2_low_top = {
    {(SUM_W - LOW_TOP_W) {1'b0}}, exp2_prod_low_s4[LOW_PROD_W-1:V_LOW_W]
  };
  wire [SUM_W-1:0] exp2_high_ext = {1'b0, exp2_prod_high_s4};
  wire [HIGH_W-1:0] exp2_sum = exp2_prod_high_s4 + exp2_low_top[HIGH_W-1:0];
  // Only the bits from each rounding position up are taken
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HIGH_W-1:0] exp2_sum_lo_up = exp2_prod_high_s4 + exp2_low_top[HIGH_W-1:0] + UNIT_LO[HIGH_W-1:0];
  wire [SUM_W-1:0] exp2_sum_hi_up = exp2_high_ext + exp2_low_top + UNIT_HI;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PROD_W-1:0] exp2_prod = {exp2_sum, exp2_prod_low_s4[V_LOW_W-1:0]};

  // Bits 53..30 are kept when M >= 2^53, else bits 52..29
  wire exp2_high = exp2_prod[PROD_W-1];
  wire exp2_hi_up = exp2_prod[29] & ((|exp2_prod[28:0]) | exp2_prod[30]);
  wire exp2_lo_up = exp2_prod[28] & ((|exp2_prod[27:0]) | exp2_prod[29]);
  wire [SIG_W:0] exp2_hi_rounded = exp2_hi_up ? exp2_sum_hi_up[SUM_W-1:30-V_LOW_W]
                                              : {1'b0, exp2_prod[PROD_W-1:30]};
  wire [SIG_W:0] exp2_lo_rounded = exp2_lo_up ? exp2_sum_lo_up[HIGH_W-1:29-V_LOW_W]
                                              : {1'b0, exp2_prod[PROD_W-2:29]};
  wire [SIG_W:0] exp2_rounded = exp2_high ? exp2_hi_rounded : exp2_lo_rounded;

  // A rounding carry to 2^24 halves the significand and adds one to the exponent
  wire exp2_carry = exp2_rounded[SIG_W];
  wire signed [EXP_W-1:0] exp2_exp = $signed(
      {{(EXP_W - INT_W) {exp2_int_s4[INT_W-1]}}, exp2_int_s4}
  ) + $signed(
      {{(EXP_W - 1) {1'b0}}, exp2_high}
  ) + $signed(
      {{(EXP_W - 1) {1'b0}}, exp2_carry}
  );
  wire [7:0] exp2_field_out = exp2_exp[7:0] + BIAS;
  wire [22:0] exp2_fraction = exp2_carry ? 23'd0 : exp2_rounded[22:0];

  reg [31:0] exp2_result_s5;

  always @(posedge clk) begin
    if (en) begin
      if (exp2_nan_s4) begin
        exp2_result_s5 <= RZF_FP32_QNAN;
      end else if (exp2_inf_s4 || (!exp2_zero_s4 && exp2_exp > EXP_MAX)) begin
        exp2_result_s5 <= RZF_FP32_POS_INF;
      end else if (exp2_zero_s4 || exp2_exp < EXP_MIN) begin
        exp2_result_s5 <= 32'd0;
      end else begin
        exp2_result_s5 <= {1'b0, exp2_field_out, exp2_fraction};
      end
    end
  end

  assign exp2_result = exp2_result_s5;

endmodule
