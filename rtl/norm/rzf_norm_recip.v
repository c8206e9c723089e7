// recip(l) from the seed table and two FP32 Newton steps on the significand,
// then scaled back by the exponent of l. Twenty stages, one row per cycle.
module rzf_norm_recip (
    input wire clk,
    input wire [30:0] recip_l,
    output reg [31:0] recip_result
);
  `include "rzf_fp.vh"
  `include "rzf_tables.vh"

  localparam FP_W = 32;
  localparam SEED_W = 17;
  localparam OP_LAT = 3;
  localparam STEP_LAT = 3 * OP_LAT;
  localparam EXP_W = 10;
  localparam [7:0] EXP_ONE = 8'd127;
  localparam [7:0] EXP_HALF = 8'd126;
  localparam signed [EXP_W-1:0] EXP_INF = 255;

  // Stage 1: seed r0 = RECIP_SEED[f >> 16] * 2^-16, always in [1/2, 1)
  // Every seed lies in [2^15, 2^16), so bit 15 is the hidden one
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SEED_W-1:0] recip_seed = rzf_recip_seed(recip_l[22:16]);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [FP_W-1:0] recip_sig_s1;
  reg [FP_W-1:0] recip_r0_s1;
  reg [7:0] recip_exp_s1;
  reg recip_inf_s1;

  always @(posedge clk) begin
    recip_sig_s1 <= {1'b0, EXP_ONE, recip_l[22:0]};
    recip_r0_s1  <= {1'b0, EXP_HALF, recip_seed[14:0], 8'd0};
    recip_exp_s1 <= recip_l[30:23];
    recip_inf_s1 <= recip_l[30:0] == RZF_FP32_POS_INF[30:0];
  end

  // Newton steps: t = L * r, e = 2 - t, r' = r * e
  wire [FP_W-1:0] recip_r1;
  // r2 is positive
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FP_W-1:0] recip_r2;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FP_W-1:0] recip_sig_step2;

  rzf_norm_newton u_step1 (
      .clk           (clk),
      .newton_sig    (recip_sig_s1),
      .newton_r      (recip_r0_s1),
      .newton_next   (recip_r1),
      .newton_sig_out(recip_sig_step2)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  rzf_norm_newton u_step2 (
      .clk           (clk),
      .newton_sig    (recip_sig_step2),
      .newton_r      (recip_r1),
      .newton_next   (recip_r2),
      .newton_sig_out()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The exponent of l and its infinity flag wait for both steps
  reg [7:0] recip_exp_delay[0:2*STEP_LAT-1];
  reg [2*STEP_LAT-1:0] recip_inf_delay;
  integer stage;

  always @(posedge clk) begin
    recip_exp_delay[0] <= recip_exp_s1;
    for (stage = 1; stage < 2 * STEP_LAT; stage = stage + 1) begin
      recip_exp_delay[stage] <= recip_exp_delay[stage-1];
    end
    recip_inf_delay <= {recip_inf_delay[2*STEP_LAT-2:0], recip_inf_s1};
  end

  // Stage 20: r2 * 2^-E, exact unless it leaves the range
  wire [7:0] recip_exp_l = recip_exp_delay[2*STEP_LAT-1];
  wire signed [EXP_W-1:0] recip_exp = $signed(
      {2'b00, recip_r2[30:23]}
  ) - $signed(
      {2'b00, recip_exp_l}
  ) + $signed(
      {2'b00, EXP_ONE}
  );

  always @(posedge clk) begin
    if (recip_inf_delay[2*STEP_LAT-1] || recip_exp <= 0) begin
      recip_result <= {FP_W{1'b0}};
    end else if (recip_exp >= EXP_INF) begin
      recip_result <= RZF_FP32_POS_INF;
    end else begin
      recip_result <= {1'b0, recip_exp[7:0], recip_r2[22:0]};
    end
  end

endmodule
