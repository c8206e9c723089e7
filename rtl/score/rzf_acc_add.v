// FP32 add with the engine's R32 rounding and canonical NaN, where zero and
// subnormal inputs read as zero. The first stage aligns and adds the
// significands and the second normalizes and rounds, so a loop through the
// adder closes in two cycles while a new pair enters every cycle.
//
// This is the same (+) as rzf_fp32_add, kept as a separate module on purpose.
// A PE's accumulation loop runs through both stages, so stage 1 has to take
// its operands straight from the loop register and finish the add in one
// cycle. It therefore runs the equal-exponent and shifted paths side by side
// and folds the carry in, where rzf_fp32_add spends a stage on the magnitude
// compare first. rzf_fp32_add also has a stall enable, which here would put a
// multiplexer into the loop, on the path with the least slack of the score PE.
// Both are checked bit for bit against the model's (+) by their unit tests.
module rzf_acc_add (
    input wire clk,
    input wire [31:0] in_a,
    input wire [31:0] in_b,
    output reg [31:0] out_sum
);
  `include "rzf_fp.vh"

  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SIGN_BIT = EXP_W + FRAC_W;
  localparam SIG_W = FRAC_W + 1;
  localparam EXT_W = SIG_W + 3;  // significand, guard, round, sticky
  localparam SUM_W = EXT_W + 1;
  localparam SHIFT_W = 5;
  localparam [SHIFT_W-1:0] SHIFT_ALL = 5'd28;
  localparam ZCOUNT_W = 5;
  localparam EXP_WIDE_W = 10;
  localparam [EXP_W-1:0] EXP_MAX = 8'hFF;

  // Operand decode
  wire [EXP_W-1:0] add_exp_a = in_a[FRAC_W+:EXP_W];
  wire [EXP_W-1:0] add_exp_b = in_b[FRAC_W+:EXP_W];
  wire [FRAC_W-1:0] add_frac_a = in_a[FRAC_W-1:0];
  wire [FRAC_W-1:0] add_frac_b = in_b[FRAC_W-1:0];
  wire add_sign_a = in_a[SIGN_BIT];
  wire add_sign_b = in_b[SIGN_BIT];
  wire add_zero_a = add_exp_a == {EXP_W{1'b0}};
  wire add_zero_b = add_exp_b == {EXP_W{1'b0}};
  wire add_max_a = add_exp_a == EXP_MAX;
  wire add_max_b = add_exp_b == EXP_MAX;
  wire add_nan_a = add_max_a & (|add_frac_a);
  wire add_nan_b = add_max_b & (|add_frac_b);
  wire add_inf_a = add_max_a & ~(|add_frac_a);
  wire add_inf_b = add_max_b & ~(|add_frac_b);
  wire [SIG_W-1:0] add_sig_a = add_zero_a ? {SIG_W{1'b0}} : {1'b1, add_frac_a};
  wire [SIG_W-1:0] add_sig_b = add_zero_b ? {SIG_W{1'b0}} : {1'b1, add_frac_b};

  // Order by exponent
  wire [EXP_W-1:0] add_exp_ab = add_exp_a - add_exp_b;
  wire [EXP_W:0] add_exp_ba = {1'b0, add_exp_b} - {1'b0, add_exp_a};
  wire add_a_above = add_exp_ba[EXP_W];
  wire add_same_exp = add_exp_a == add_exp_b;
  wire add_subtract = add_sign_a ^ add_sign_b;

  // Different exponents: shift the smaller operand, keeping a sticky bit
  wire [EXP_W-1:0] add_exp_diff = add_a_above ? add_exp_ab : add_exp_ba[EXP_W-1:0];
  wire [SIG_W-1:0] add_big_sig = add_a_above ? add_sig_a : add_sig_b;
  wire [SIG_W-1:0] add_small_sig = add_a_above ? add_sig_b : add_sig_a;
  wire [SHIFT_W-1:0] add_shift =
      (add_exp_diff >= {{(EXP_W-SHIFT_W){1'b0}}, SHIFT_ALL}) ? SHIFT_ALL : add_exp_diff[SHIFT_W-1:0];
  wire [2*EXT_W:0] add_small_wide = {add_small_sig, 3'b000, {(EXT_W + 1) {1'b0}}} >> add_shift;
  wire add_sticky = |add_small_wide[EXT_W:0];
  wire [EXT_W-1:0] add_small_ext = {
    add_small_wide[2*EXT_W:EXT_W+2], add_small_wide[EXT_W+1] | add_sticky
  };

  // The carry in rides on an extra low bit, so each add/subtract stays one
  // two-operand adder and maps onto a parallel-prefix carry chain. The low
  // bit of those sums is dropped.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] add_addend = add_subtract ? ~{1'b0, add_small_ext} : {1'b0, add_small_ext};
  wire [SUM_W:0] add_far_wide = {1'b0, add_big_sig, 3'b000, 1'b1} + {add_addend, add_subtract};

  // Same exponent: no shift, and a difference may come out either way round
  wire [SIG_W:0] add_near_addend = add_subtract ? ~{1'b0, add_sig_b} : {1'b0, add_sig_b};
  wire [SIG_W+1:0] add_near_ab = {1'b0, add_sig_a, 1'b1} + {add_near_addend, add_subtract};
  wire [SIG_W:0] add_near_ba = {add_sig_b, 1'b1} + {~add_sig_a, 1'b1};
  /* verilator lint_on UNUSEDSIGNAL */
  wire add_near_swap = add_subtract & add_near_ab[SIG_W+1];

  wire [SUM_W-1:0] add_sum = ~add_same_exp ? add_far_wide[SUM_W:1]
      : (add_near_swap ? {1'b0, add_near_ba[SIG_W:1], 3'b000} : {add_near_ab[SIG_W+1:1], 3'b000});
  wire [EXP_W-1:0] add_big_exp = add_a_above ? add_exp_a : add_exp_b;
  wire add_big_sign = add_same_exp ? (add_near_swap ? add_sign_b : add_sign_a) : (add_a_above ? add_sign_a : add_sign_b);

  reg [SUM_W-1:0] add_sum_s1;
  reg [EXP_W-1:0] add_exp_s1;
  reg add_sign_s1;
  reg add_zero_sign_s1;
  reg add_nan_s1;
  reg add_inf_s1;
  reg add_inf_sign_s1;

  always @(posedge clk) begin
    add_sum_s1 <= add_sum;
    add_exp_s1 <= add_big_exp;
    add_sign_s1 <= add_big_sign;
    add_zero_sign_s1 <= add_sign_a & add_sign_b;
    add_nan_s1 <= add_nan_a | add_nan_b | (add_inf_a & add_inf_b & add_subtract);
    add_inf_s1 <= add_inf_a | add_inf_b;
    add_inf_sign_s1 <= add_inf_a ? add_sign_a : add_sign_b;
  end

  // Carry, no shift or one left shift: round
  wire add_carry_s1 = add_sum_s1[SUM_W-1];
  wire add_top_s1 = add_sum_s1[SUM_W-2];
  wire [SIG_W-1:0] add_kept_s1 =
      add_carry_s1 ? add_sum_s1[SUM_W-1:4] : (add_top_s1 ? add_sum_s1[SUM_W-2:3] : add_sum_s1[SUM_W-3:2]);
  wire add_guard_s1 = add_carry_s1 ? add_sum_s1[3] : (add_top_s1 ? add_sum_s1[2] : add_sum_s1[1]);
  wire add_rest_s1 =
      add_carry_s1 ? (|add_sum_s1[2:0]) : (add_top_s1 ? (|add_sum_s1[1:0]) : add_sum_s1[0]);
  wire add_round_up_s1 = add_guard_s1 & (add_rest_s1 | add_kept_s1[0]);
  wire [SIG_W:0] add_rounded_s1 = {1'b0, add_kept_s1} + {{SIG_W{1'b0}}, add_round_up_s1};

  // Two or more left shifts: exact, no rounding
  wire [ZCOUNT_W-1:0] add_zeros_s1;

  rzf_lzc #(
      .WIDTH  (EXT_W),
      .COUNT_W(ZCOUNT_W)
  ) u_zeros (
      .in_value (add_sum_s1[EXT_W-1:0]),
      .out_zeros(add_zeros_s1)
  );

  // The hidden one and the guard bits of the shifted sum are not stored
  /* verilator lint_off UNUSEDSIGNAL */
  wire [EXT_W-1:0] add_shifted_s1 = add_sum_s1[EXT_W-1:0] << add_zeros_s1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire add_near_s1 = ~add_carry_s1 & ~add_top_s1 & ~add_sum_s1[SUM_W-3];

  // Result exponent and range
  wire [EXP_WIDE_W-1:0] add_exp_wide_s1 = {2'b00, add_exp_s1};
  wire [EXP_WIDE_W-1:0] add_exp_round_s1 =
      add_exp_wide_s1 + {{(EXP_WIDE_W-1){1'b0}}, add_carry_s1} - {{(EXP_WIDE_W-1){1'b0}}, ~add_carry_s1 & ~add_top_s1}
      + {{(EXP_WIDE_W-1){1'b0}}, add_rounded_s1[SIG_W]};
  wire [EXP_WIDE_W-1:0] add_exp_near_s1 = add_exp_wide_s1 - {{(EXP_WIDE_W - ZCOUNT_W) {1'b0}}, add_zeros_s1};
  wire [EXP_WIDE_W-1:0] add_exp_res_s1 = add_near_s1 ? add_exp_near_s1 : add_exp_round_s1;
  wire [FRAC_W-1:0] add_frac_res_s1 =
      add_near_s1 ? add_shifted_s1[EXT_W-2:3] : add_rounded_s1[FRAC_W-1:0];
  wire add_flush_s1 = add_exp_res_s1[EXP_WIDE_W-1] | (add_exp_res_s1 == {EXP_WIDE_W{1'b0}});
  wire add_over_s1 = ~add_exp_res_s1[EXP_WIDE_W-1] & (add_exp_res_s1 >= {2'b00, EXP_MAX});
  wire add_exact_zero_s1 = add_sum_s1 == {SUM_W{1'b0}};

  always @(posedge clk) begin
    if (add_nan_s1) begin
      out_sum <= RZF_FP32_QNAN;
    end else if (add_inf_s1) begin
      out_sum <= {add_inf_sign_s1, RZF_FP32_POS_INF[30:0]};
    end else if (add_exact_zero_s1) begin
      out_sum <= {add_zero_sign_s1, 31'd0};
    end else if (add_over_s1) begin
      out_sum <= {add_sign_s1, RZF_FP32_POS_INF[30:0]};
    end else if (add_flush_s1) begin
      out_sum <= {add_sign_s1, 31'd0};
    end else begin
      out_sum <= {add_sign_s1, add_exp_res_s1[EXP_W-1:0], add_frac_res_s1};
    end
  end

endmodule
