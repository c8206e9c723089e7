// One score PE, which feeds four BF16 products a cycle into dot4 and adds the
// dot4 terms alternately into two FP32 partial sums. The partial sums share one
// two-stage adder whose output feeds back to its input, so each partial sum is
// updated every second cycle. The array reads both final partial sums from
// out_acc in the two cycles after the last term and adds them at drain time.
module rzf_score_pe (
    input wire clk,
    input wire rst_n,
    input wire [63:0] in_q,
    input wire [63:0] in_k,
    input wire in_valid,
    input wire in_first,
    output wire [31:0] out_acc
);
  localparam LANES = 4;
  localparam EXP_W = 9;
  localparam EXP_BIAS = 268;  // two BF16 exponent biases plus 7 + 7 fraction bits
  localparam PROD_W = 16;
  localparam DOT_STAGES = 3;
  localparam [31:0] NEG_ZERO = 32'h8000_0000;

  // BF16 products
  wire [LANES-1:0] pe_nan;
  wire [LANES-1:0] pe_inf;
  wire [LANES-1:0] pe_zero;
  wire [LANES-1:0] pe_sign;
  wire [LANES*EXP_W-1:0] pe_exp;
  wire [LANES*PROD_W-1:0] pe_sig;

  rzf_bf16_mul4 u_products (
      .in_a    (in_q),
      .in_b    (in_k),
      .out_nan (pe_nan),
      .out_inf (pe_inf),
      .out_zero(pe_zero),
      .out_sign(pe_sign),
      .out_exp (pe_exp),
      .out_sig (pe_sig)
  );

  wire [31:0] pe_term;

  rzf_dot4 #(
      .PROD_W  (PROD_W),
      .EXP_W   (EXP_W),
      .EXP_BIAS(EXP_BIAS)
  ) u_dot4 (
      .clk      (clk),
      .in_nan   (pe_nan),
      .in_inf   (pe_inf),
      .in_zero  (pe_zero),
      .in_sign  (pe_sign),
      .in_exp   (pe_exp),
      .in_sig   (pe_sig),
      .out_value(pe_term)
  );

  // Slot flags alongside dot4
  reg [DOT_STAGES-1:0] pe_valid_pipe;
  reg [DOT_STAGES-1:0] pe_first_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_valid_pipe <= {DOT_STAGES{1'b0}};
      pe_first_pipe <= {DOT_STAGES{1'b0}};
    end else begin
      pe_valid_pipe <= {pe_valid_pipe[DOT_STAGES-2:0], in_valid};
      pe_first_pipe <= {pe_first_pipe[DOT_STAGES-2:0], in_first & in_valid};
    end
  end

  // Accumulation loop
  // An empty slot adds -0, which leaves every value (+0 included) unchanged,
  // so the partial sum in that slot of the loop passes through.
  wire pe_valid_s3 = pe_valid_pipe[DOT_STAGES-1];
  wire pe_first_s3 = pe_first_pipe[DOT_STAGES-1];
  wire [31:0] pe_acc_in = pe_first_s3 ? 32'd0 : out_acc;
  wire [31:0] pe_term_in = pe_valid_s3 ? pe_term : NEG_ZERO;

  rzf_acc_add u_acc (
      .clk    (clk),
      .in_a   (pe_acc_in),
      .in_b   (pe_term_in),
      .out_sum(out_acc)
  );

endmodule
