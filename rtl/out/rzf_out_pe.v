// One output PE, which feeds four P16 x BF16 products a cycle into dot4 and
// forms the chain base + T0 + T1 + T2 + T3 of one output column on a two-stage
// FP32 adder whose output feeds back to its input. The PE alternates two
// columns cycle by cycle, so each chain meets its own previous sum. A slot with
// in_first starts its chain from in_base, which the array presents three cycles
// after the slot's operands, as the slot reaches the adder.
module rzf_out_pe (
    input wire clk,
    input wire rst_n,
    input wire [95:0] in_p,
    input wire [63:0] in_v,
    input wire in_first,
    input wire [31:0] in_base,
    output wire [31:0] out_acc
);
  localparam LANES = 4;
  localparam EXP_W = 9;
  localparam EXP_BIAS = 276;  // FP32 and BF16 biases plus 15 + 7 fraction bits
  localparam PROD_W = 24;
  localparam DOT_STAGES = 3;

  // P16 x BF16 products
  wire [LANES-1:0] pe_nan;
  wire [LANES-1:0] pe_inf;
  wire [LANES-1:0] pe_zero;
  wire [LANES-1:0] pe_sign;
  wire [LANES*EXP_W-1:0] pe_exp;
  wire [LANES*PROD_W-1:0] pe_sig;

  rzf_p16_mul4 u_products (
      .in_p    (in_p),
      .in_v    (in_v),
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

  // Chain start flag alongside dot4
  reg [DOT_STAGES-1:0] pe_first_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pe_first_pipe <= {DOT_STAGES{1'b0}};
    end else begin
      pe_first_pipe <= {pe_first_pipe[DOT_STAGES-2:0], in_first};
    end
  end

  // Accumulation loop
  wire [31:0] pe_acc_in = pe_first_pipe[DOT_STAGES-1] ? in_base : out_acc;

  rzf_acc_add u_acc (
      .clk    (clk),
      .in_a   (pe_acc_in),
      .in_b   (pe_term),
      .out_sum(out_acc)
  );

endmodule
