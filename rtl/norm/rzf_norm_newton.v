// One Newton step of the reciprocal, r' = r * (2 - L * r), in nine stages.
// The significand L comes out again, delayed to match, for the next step.
module rzf_norm_newton (
    input wire clk,
    input wire [31:0] newton_sig,
    input wire [31:0] newton_r,
    output wire [31:0] newton_next,
    output wire [31:0] newton_sig_out
);
  `include "rzf_fp.vh"

  localparam FP_W = 32;
  localparam OP_LAT = 3;
  localparam STEP_LAT = 3 * OP_LAT;

  wire [FP_W-1:0] newton_t;
  wire [FP_W-1:0] newton_e;

  rzf_fp32_mul u_t (
      .clk   (clk),
      .en    (1'b1),
      .a     (newton_sig),
      .b     (newton_r),
      .result(newton_t)
  );

  rzf_fp32_add u_e (
      .clk   (clk),
      .en    (1'b1),
      .a     (RZF_FP32_TWO),
      .b     ({~newton_t[FP_W-1], newton_t[FP_W-2:0]}),
      .result(newton_e)
  );

  // r waits for e, L for the whole step
  reg [FP_W-1:0] newton_r_delay[0:2*OP_LAT-1];
  reg [FP_W-1:0] newton_sig_delay[0:STEP_LAT-1];
  integer stage;

  always @(posedge clk) begin
    newton_r_delay[0] <= newton_r;
    for (stage = 1; stage < 2 * OP_LAT; stage = stage + 1) begin
      newton_r_delay[stage] <= newton_r_delay[stage-1];
    end
    newton_sig_delay[0] <= newton_sig;
    for (stage = 1; stage < STEP_LAT; stage = stage + 1) begin
      newton_sig_delay[stage] <= newton_sig_delay[stage-1];
    end
  end

  rzf_fp32_mul u_next (
      .clk   (clk),
      .en    (1'b1),
      .a     (newton_r_delay[2*OP_LAT-1]),
      .b     (newton_e),
      .result(newton_next)
  );

  assign newton_sig_out = newton_sig_delay[STEP_LAT-1];

endmodule
