// lg(l) as FP32 from the fixed-point log2 with 30 fraction bits, which is a
// table of log2(1 + i/128) plus a cubic in the scaled remainder DL. Fourteen
// stages, one row per cycle.
module rzf_norm_log2 (
    input wire clk,
    input wire [30:0] log2_l,
    output reg [31:0] log2_result
);
  `include "rzf_fp.vh"
  `include "rzf_tables.vh"

  localparam LOW_W = 16;
  localparam HALF_LOW_W = 8;
  localparam RC_W = 31;
  localparam TAB_W = 30;
  localparam DL_W = 23;
  localparam K_SHIFT = 30;
  localparam A_W = 30;
  localparam A_HALF_W = 15;
  localparam B_W = 31;
  localparam B_HALF_W = 16;
  localparam G_W = 24;
  localparam E_W = 9;
  localparam LG_W = 39;
  localparam MAG_W = LG_W - 1;
  localparam LZC_W = 6;
  localparam SIG_W = 24;
  localparam [7:0] EXP_ONE = 8'd127;
  localparam [7:0] EXP_TOP = 8'd134;  // 37 - 30 + 127

  // Stage 1: split the fraction, look up both tables
  reg [LOW_W-1:0] log2_low_s1;
  reg [RC_W-1:0] log2_rc_s1;
  reg [TAB_W-1:0] log2_tab_s1;
  reg signed [E_W-1:0] log2_e_s1;

  always @(posedge clk) begin
    log2_low_s1 <= log2_l[LOW_W-1:0];
    log2_rc_s1  <= rzf_log_rc(log2_l[22:16]);
    log2_tab_s1 <= rzf_log_tab(log2_l[22:16]);
    log2_e_s1   <= $signed({1'b0, log2_l[30:23]}) - $signed({1'b0, EXP_ONE});
  end

  // Stages 2 and 3: DL = D * LOG_RC >> 23
  reg [HALF_LOW_W+RC_W-1:0] log2_dl_low_s2;
  reg [HALF_LOW_W+RC_W-1:0] log2_dl_high_s2;
  reg [DL_W-1:0] log2_dl_s3;

  // The low product bits fall below the floor
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOW_W+RC_W-1:0] log2_dl_full = {log2_dl_high_s2, {HALF_LOW_W{1'b0}}} + {{HALF_LOW_W{1'b0}}, log2_dl_low_s2};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    log2_dl_low_s2 <= log2_low_s1[HALF_LOW_W-1:0] * log2_rc_s1;
    log2_dl_high_s2 <= log2_low_s1[LOW_W-1:HALF_LOW_W] * log2_rc_s1;
    log2_dl_s3 <= log2_dl_full[DL_W+23-1:23];
  end

  // Stages 4 and 5: a = K2 - (DL * K3 >> 30)
  /* verilator lint_off UNUSEDSIGNAL */
  reg [DL_W+A_W-1:0] log2_dk3_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [A_W-1:0] log2_a_s5;

  always @(posedge clk) begin
    log2_dk3_s4 <= log2_dl_s3 * RZF_LOG_K3;
    log2_a_s5 <= RZF_LOG_K2[A_W-1:0] - {{(K_SHIFT - DL_W) {1'b0}}, log2_dk3_s4[DL_W+A_W-1:K_SHIFT]};
  end

  // Stages 6 to 8: b = K1 - (DL * a >> 30)
  reg [DL_W+A_HALF_W-1:0] log2_da_low_s6;
  reg [DL_W+A_HALF_W-1:0] log2_da_high_s6;
  reg [DL_W+A_W-K_SHIFT-1:0] log2_da_s7;
  reg [B_W-1:0] log2_b_s8;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [DL_W+A_W-1:0] log2_da_full = {log2_da_high_s6, {A_HALF_W{1'b0}}} + {{A_HALF_W{1'b0}}, log2_da_low_s6};
  /* verilator lint_on UNUSEDSIGNAL */

  // Stages 9 and 10: g = DL * b >> 30
  reg [DL_W+B_HALF_W-1:0] log2_db_low_s9;
  reg [DL_W+B_W-B_HALF_W-1:0] log2_db_high_s9;
  reg [G_W-1:0] log2_g_s10;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [DL_W+B_W-1:0] log2_db_full = {log2_db_high_s9, {B_HALF_W{1'b0}}} + {{(B_W - B_HALF_W) {1'b0}}, log2_db_low_s9};
  /* verilator lint_on UNUSEDSIGNAL */

  // DL, E and the table entry wait for the cubic
  reg [DL_W-1:0] log2_dl_delay[4:8];
  reg signed [E_W-1:0] log2_e_delay[2:10];
  reg [TAB_W-1:0] log2_tab_delay[2:10];
  integer stage;

  always @(posedge clk) begin
    log2_da_low_s6 <= log2_dl_delay[5] * log2_a_s5[A_HALF_W-1:0];
    log2_da_high_s6 <= log2_dl_delay[5] * log2_a_s5[A_W-1:A_HALF_W];
    log2_da_s7 <= log2_da_full[DL_W+A_W-1:K_SHIFT];
    log2_b_s8 <= RZF_LOG_K1 - {{(B_W - (DL_W + A_W - K_SHIFT)) {1'b0}}, log2_da_s7};
    log2_db_low_s9 <= log2_dl_delay[8] * log2_b_s8[B_HALF_W-1:0];
    log2_db_high_s9 <= log2_dl_delay[8] * log2_b_s8[B_W-1:B_HALF_W];
    log2_g_s10 <= log2_db_full[K_SHIFT+G_W-1:K_SHIFT];

    log2_dl_delay[4] <= log2_dl_s3;
    for (stage = 5; stage <= 8; stage = stage + 1) begin
      log2_dl_delay[stage] <= log2_dl_delay[stage-1];
    end
    log2_e_delay[2]   <= log2_e_s1;
    log2_tab_delay[2] <= log2_tab_s1;
    for (stage = 3; stage <= 10; stage = stage + 1) begin
      log2_e_delay[stage]   <= log2_e_delay[stage-1];
      log2_tab_delay[stage] <= log2_tab_delay[stage-1];
    end
  end

  // Stage 11: LG = E * 2^30 + LOG_TAB[i] + g
  reg signed [LG_W-1:0] log2_lg_s11;

  always @(posedge clk) begin
    log2_lg_s11 <= $signed({log2_e_delay[10], {K_SHIFT{1'b0}}}) +
        $signed({{(LG_W - TAB_W) {1'b0}}, log2_tab_delay[10]}) +
        $signed({{(LG_W - G_W) {1'b0}}, log2_g_s10});
  end

  // Stages 12 to 14: LG * 2^-30 rounded to FP32
  reg log2_sign_s12;
  reg [MAG_W-1:0] log2_mag_s12;
  reg log2_sign_s13;
  reg [MAG_W-1:0] log2_norm_s13;
  reg [LZC_W-1:0] log2_lzc_s13;
  reg log2_zero_s13;

  always @(posedge clk) begin
    log2_sign_s12 <= log2_lg_s11[LG_W-1];
    log2_mag_s12  <= log2_lg_s11[LG_W-1] ? -log2_lg_s11[MAG_W-1:0] : log2_lg_s11[MAG_W-1:0];
    log2_sign_s13 <= log2_sign_s12;
    log2_lzc_s13  <= leading_zeros(log2_mag_s12);
    log2_norm_s13 <= log2_mag_s12 << leading_zeros(log2_mag_s12);
    log2_zero_s13 <= log2_mag_s12 == {MAG_W{1'b0}};
  end

  wire [SIG_W-1:0] log2_kept = log2_norm_s13[MAG_W-1-:SIG_W];
  wire log2_guard = log2_norm_s13[MAG_W-1-SIG_W];
  wire log2_sticky = |log2_norm_s13[MAG_W-2-SIG_W:0];
  wire log2_up = log2_guard & (log2_sticky | log2_kept[0]);
  wire [SIG_W:0] log2_rounded = {1'b0, log2_kept} + {{SIG_W{1'b0}}, log2_up};
  wire [7:0] log2_exp = EXP_TOP - {2'b00, log2_lzc_s13} + {7'd0, log2_rounded[SIG_W]};
  wire [22:0] log2_fraction = log2_rounded[SIG_W] ? 23'd0 : log2_rounded[22:0];

  always @(posedge clk) begin
    log2_result <= log2_zero_s13 ? 32'd0 : {log2_sign_s13, log2_exp, log2_fraction};
  end

  function [LZC_W-1:0] leading_zeros;
    input [MAG_W-1:0] value;
    integer bit_index;
    reg found;
    begin
      leading_zeros = MAG_W[LZC_W-1:0];
      found = 1'b0;
      for (bit_index = MAG_W - 1; bit_index >= 0; bit_index = bit_index - 1) begin
        if (!found && value[bit_index]) begin
          leading_zeros = MAG_W[LZC_W-1:0] - 1'b1 - bit_index[LZC_W-1:0];
          found = 1'b1;
        end
      end
    end
  endfunction

endmodule
