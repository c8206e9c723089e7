// E4M3 to BF16 conversion, exact and combinational, LANES elements wide.
// Every finite E4M3 value is a normal BF16 number or a zero, so subnormal
// inputs are normalized here. Both NaN codes give the canonical BF16 NaN.
module rzf_fp8 #(
    parameter LANES = 32
) (
    input  wire [ 8*LANES-1:0] e4m3,
    output reg  [16*LANES-1:0] bf16
);
  localparam [15:0] BF16_QNAN = 16'h7FC0;
  localparam [7:0] BIAS_STEP = 8'd120;  // 127 - 7

  integer lane;
  reg sign;
  reg [3:0] exponent;
  reg [2:0] mantissa;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sign = e4m3[8*lane+7];
      exponent = e4m3[8*lane+3+:4];
      mantissa = e4m3[8*lane+:3];
      if (exponent == 4'hF && mantissa == 3'h7) begin
        bf16[16*lane+:16] = BF16_QNAN;
      end else if (exponent != 4'h0) begin
        bf16[16*lane+:16] = {sign, {4'h0, exponent} + BIAS_STEP, mantissa, 4'h0};
      end else if (mantissa[2]) begin
        // 0.1xx * 2^-6
        bf16[16*lane+:16] = {sign, 8'd120, mantissa[1:0], 5'h00};
      end else if (mantissa[1]) begin
        bf16[16*lane+:16] = {sign, 8'd119, mantissa[0], 6'h00};
      end else if (mantissa[0]) begin
        bf16[16*lane+:16] = {sign, 8'd118, 7'h00};
      end else begin
        bf16[16*lane+:16] = {sign, 15'h0000};
      end
    end
  end

endmodule
