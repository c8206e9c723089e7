// FP32 add with the engine's rounding (24 bits nearest even, then infinity at
// 2^128 and a signed zero below 2^-126), IEEE specials, and +0 for an exact
// zero sum of opposite signs. The result appears three cycles after the
// operands, and the stages move only while en is high. An operand with a zero
// exponent field reads as a zero of its sign. Subtract by flipping b's sign.
//
// rzf_acc_add (two stages) and rzf_rdma_add (no stage) compute the same sum
// but split the work differently, and neither has the stall enable, so we
// keep the three as separate modules.
module rzf_fp32_add (
    input wire clk,
    input wire en,
    input wire [31:0] a,
    input wire [31:0] b,
    output wire [31:0] result
);
  `include "rzf_fp.vh"

  localparam SIG_W = 24;
  localparam EXT_W = SIG_W + 3;  // guard, round and sticky below the significand
  localparam SUM_W = EXT_W + 1;
  localparam SHIFT_W = 5;
  localparam EXP_W = 10;
  localparam LZC_W = 5;
  localparam [7:0] EXP_MAX = 8'hFF;
  localparam signed [EXP_W-1:0] EXP_INF = 255;

  // Stage 1: order by magnitude, exponent difference, special class
  wire add_a_zero = a[30:23] == 8'd0;
  wire add_b_zero = b[30:23] == 8'd0;
  wire add_a_nan = (a[30:23] == EXP_MAX) & (a[22:0] != 23'd0);
  wire add_b_nan = (b[30:23] == EXP_MAX) & (b[22:0] != 23'd0);
  wire add_a_inf = a[30:0] == RZF_FP32_POS_INF[30:0];
  wire add_b_inf = b[30:0] == RZF_FP32_POS_INF[30:0];
  wire [30:0] add_a_mag = add_a_zero ? 31'd0 : a[30:0];
  wire [30:0] add_b_mag = add_b_zero ? 31'd0 : b[30:0];
  wire add_a_big = add_a_mag >= add_b_mag;

  wire [30:0] add_big_mag = add_a_big ? add_a_mag : add_b_mag;
  wire [22:0] add_small_frac = add_a_big ? add_b_mag[22:0] : add_a_mag[22:0];
  wire [7:0] add_diff_ab = a[30:23] - b[30:23];
  wire [7:0] add_diff_ba = b[30:23] - a[30:23];
  wire [7:0] add_diff = add_a_big ? add_diff_ab : add_diff_ba;

  reg [SIG_W-1:0] add_big_sig_s1;
  reg [SIG_W-1:0] add_small_sig_s1;
  reg [SHIFT_W-1:0] add_shift_s1;
  reg [7:0] add_exp_s1;
  reg add_sign_s1;
  reg add_sub_s1;
  reg add_nan_s1;
  reg add_inf_s1;
  reg add_inf_sign_s1;
  reg add_zero_s1;
  reg add_zero_sign_s1;

  always @(posedge clk) begin
    if (en) begin
      add_big_sig_s1 <= {~(add_a_zero & add_b_zero), add_big_mag[22:0]};
      add_small_sig_s1 <= {add_a_big ? ~add_b_zero : ~add_a_zero, add_small_frac};
      add_shift_s1 <= (add_diff > EXT_W) ? EXT_W[SHIFT_W-1:0] : add_diff[SHIFT_W-1:0];
      add_exp_s1 <= add_big_mag[30:23];
      add_sign_s1 <= add_a_big ? a[31] : b[31];
      add_sub_s1 <= a[31] ^ b[31];
      add_nan_s1 <= add_a_nan | add_b_nan | (add_a_inf & add_b_inf & (a[31] ^ b[31]));
      add_inf_s1 <= add_a_inf | add_b_inf;
      add_inf_sign_s1 <= add_a_inf ? a[31] : b[31];
      add_zero_s1 <= add_a_zero & add_b_zero;
      add_zero_sign_s1 <= a[31] & b[31];
    end
  end

  // Stage 2: align with sticky, add or subtract
  wire [EXT_W-1:0] add_small_ext = {add_small_sig_s1, 3'b000};
  wire [EXT_W-1:0] add_small_shifted = add_small_ext >> add_shift_s1;
  wire [EXT_W-1:0] add_lost_mask = ~({EXT_W{1'b1}} << add_shift_s1);
  wire add_lost = |(add_small_ext & add_lost_mask);
  wire [EXT_W-1:0] add_small_aligned = {
    add_small_shifted[EXT_W-1:1], add_small_shifted[0] | add_lost
  };
  wire [SUM_W-1:0] add_big_ext = {1'b0, add_big_sig_s1, 3'b000};
  wire [SUM_W-1:0] add_sum = add_sub_s1 ? add_big_ext - {1'b0, add_small_aligned}
                                        : add_big_ext + {1'b0, add_small_aligned};

  reg [SUM_W-1:0] add_sum_s2;
  reg [7:0] add_exp_s2;
  reg add_sign_s2;
  reg add_nan_s2;
  reg add_inf_s2;
  reg add_inf_sign_s2;
  reg add_zero_s2;
  reg add_zero_sign_s2;

  always @(posedge clk) begin
    if (en) begin
      add_sum_s2 <= add_sum;
      add_exp_s2 <= add_exp_s1;
      add_sign_s2 <= add_sign_s1;
      add_nan_s2 <= add_nan_s1;
      add_inf_s2 <= add_inf_s1;
      add_inf_sign_s2 <= add_inf_sign_s1;
      add_zero_s2 <= add_zero_s1;
      add_zero_sign_s2 <= add_zero_sign_s1;
    end
  end

  // Stage 3, far path: at most one bit of normalization, then rounding
  wire add_top = add_sum_s2[SUM_W-1];
  wire add_mid = add_sum_s2[SUM_W-2];
  wire [SIG_W-1:0] add_far_kept = add_top ? add_sum_s2[SUM_W-1:4] :
                                  add_mid ? add_sum_s2[SUM_W-2:3] : add_sum_s2[SUM_W-3:2];
  wire add_far_guard = add_top ? add_sum_s2[3] : add_mid ? add_sum_s2[2] : add_sum_s2[1];
  wire add_far_sticky = add_top ? |add_sum_s2[2:0] : add_mid ? |add_sum_s2[1:0] : add_sum_s2[0];
  wire add_far_up = add_far_guard & (add_far_sticky | add_far_kept[0]);
  wire [SIG_W:0] add_far_rounded = {1'b0, add_far_kept} + {{SIG_W{1'b0}}, add_far_up};
  wire add_far_carry = add_far_rounded[SIG_W];
  wire signed [EXP_W-1:0] add_far_exp = $signed(
      {2'b00, add_exp_s2}
  ) + (add_top ? 10'sd1 : add_mid ? 10'sd0 : -10'sd1) + (add_far_carry ? 10'sd1 : 10'sd0);
  wire [22:0] add_far_fraction = add_far_carry ? 23'd0 : add_far_rounded[22:0];

  // Stage 3, near path: cancellation of two or more bits is always exact
  wire [LZC_W-1:0] add_lzc = leading_zeros(add_sum_s2);
  wire add_near = ~add_top & ~add_mid & ~add_sum_s2[SUM_W-3];
  // The top bits are the hidden one and the tail is zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] add_near_shifted = add_sum_s2 << (add_lzc - 1'b1);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [EXP_W-1:0] add_near_exp = $signed(
      {2'b00, add_exp_s2}
  ) - $signed(
      {{(EXP_W - LZC_W) {1'b0}}, add_lzc}
  ) + 10'sd1;

  wire signed [EXP_W-1:0] add_exp_final = add_near ? add_near_exp : add_far_exp;
  wire [22:0] add_fraction_final = add_near ? add_near_shifted[SUM_W-3:3] : add_far_fraction;

  reg [31:0] add_result_s3;

  always @(posedge clk) begin
    if (en) begin
      if (add_nan_s2) begin
        add_result_s3 <= RZF_FP32_QNAN;
      end else if (add_inf_s2) begin
        add_result_s3 <= {add_inf_sign_s2, RZF_FP32_POS_INF[30:0]};
      end else if (add_zero_s2) begin
        add_result_s3 <= {add_zero_sign_s2, 31'd0};
      end else if (add_sum_s2 == {SUM_W{1'b0}}) begin
        add_result_s3 <= 32'd0;
      end else if (add_exp_final >= EXP_INF) begin
        add_result_s3 <= {add_sign_s2, RZF_FP32_POS_INF[30:0]};
      end else if (add_exp_final <= 0) begin
        add_result_s3 <= {add_sign_s2, 31'd0};
      end else begin
        add_result_s3 <= {add_sign_s2, add_exp_final[7:0], add_fraction_final};
      end
    end
  end

  assign result = add_result_s3;

  function [LZC_W-1:0] leading_zeros;
    input [SUM_W-1:0] value;
    integer bit_index;
    reg found;
    begin
      leading_zeros = SUM_W[LZC_W-1:0];
      found = 1'b0;
      for (bit_index = SUM_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (!found && value[bit_index]) begin
          leading_zeros = SUM_W[LZC_W-1:0] - 1'b1 - bit_index[LZC_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

endmodule
