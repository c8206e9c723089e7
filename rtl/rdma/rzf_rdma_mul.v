// Address multiplier: the low 40 bits of a 32 x 32 product in three stages,
// four 16 x 16 partial products first, then the cross terms, then the sum.
module rzf_rdma_mul (
    clk,
    rst_n,
    in_valid,
    in_a,
    in_b,
    out_valid,
    out_product
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam OPERAND_W = 32;
  localparam HALF_W = 16;
  localparam CROSS_W = RZF_ADDR_W - HALF_W;
  localparam TOP_W = RZF_ADDR_W - 2 * HALF_W;

  input wire clk;
  input wire rst_n;
  input wire in_valid;
  input wire [OPERAND_W-1:0] in_a;
  input wire [OPERAND_W-1:0] in_b;
  output wire out_valid;
  output wire [RZF_ADDR_W-1:0] out_product;

  reg mul_valid_s1;
  reg mul_valid_s2;
  reg mul_valid_s3;
  reg [2*HALF_W-1:0] mul_low_s1;
  reg [CROSS_W-1:0] mul_mid_a_s1;
  reg [CROSS_W-1:0] mul_mid_b_s1;
  reg [TOP_W-1:0] mul_high_s1;
  reg [2*HALF_W-1:0] mul_low_s2;
  reg [CROSS_W-1:0] mul_cross_s2;
  reg [RZF_ADDR_W-1:0] mul_product_s3;

  wire [HALF_W-1:0] a_low = in_a[HALF_W-1:0];
  wire [HALF_W-1:0] a_high = in_a[OPERAND_W-1:HALF_W];
  wire [HALF_W-1:0] b_low = in_b[HALF_W-1:0];
  wire [HALF_W-1:0] b_high = in_b[OPERAND_W-1:HALF_W];

  // Only the low bits of the cross and high products reach bit 39
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*HALF_W-1:0] a_high_b_low = a_high * b_low;
  wire [2*HALF_W-1:0] a_low_b_high = a_low * b_high;
  wire [2*HALF_W-1:0] a_high_b_high = a_high * b_high;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid_s1 <= 1'b0;
      mul_valid_s2 <= 1'b0;
      mul_valid_s3 <= 1'b0;
    end else begin
      mul_valid_s1 <= in_valid;
      mul_valid_s2 <= mul_valid_s1;
      mul_valid_s3 <= mul_valid_s2;
    end
  end

  // Partial products
  always @(posedge clk) begin
    mul_low_s1   <= a_low * b_low;
    mul_mid_a_s1 <= a_high_b_low[CROSS_W-1:0];
    mul_mid_b_s1 <= a_low_b_high[CROSS_W-1:0];
    mul_high_s1  <= a_high_b_high[TOP_W-1:0];
  end

  // Cross terms, high product folded in
  always @(posedge clk) begin
    mul_low_s2   <= mul_low_s1;
    mul_cross_s2 <= mul_mid_a_s1 + mul_mid_b_s1 + {mul_high_s1, {HALF_W{1'b0}}};
  end

  // Sum
  always @(posedge clk) begin
    mul_product_s3 <=
        {mul_cross_s2, {HALF_W{1'b0}}} + {{(RZF_ADDR_W - 2 * HALF_W) {1'b0}}, mul_low_s2};
  end

  assign out_valid   = mul_valid_s3;
  assign out_product = mul_product_s3;

endmodule
