// One checksum PE of the score array, computing q . x for one query row and
// one tile-sum column (ksum, or kabs with |q|). It takes its four BF16 and four
// FP32 operands from the driver multiplexers, one cycle ahead of the score PEs,
// and registers the raw 8 x 24 significand products in place of a driver
// register. The next stage rounds each product with R32 in front of dot4's
// first stage, so the partial sums leave on the same cycles as a score PE's.
module rzf_score_csum_pe (
    input wire clk,
    input wire rst_n,
    input wire [63:0] in_q,
    input wire [127:0] in_x,
    input wire in_valid,
    input wire in_first,
    output wire [31:0] out_acc
);
  `include "rzf_fp.vh"

  localparam LANES = 4;
  localparam BF16_W = 16;
  localparam BF16_FRAC_W = 7;
  localparam FP32_W = 32;
  localparam FRAC_W = 23;
  localparam FIELD_EXP_W = 8;
  localparam SIG_W = FRAC_W + 1;
  localparam RAW_W = BF16_FRAC_W + 1 + SIG_W;  // 8 x 24 significand product
  localparam EXP_RES_W = FIELD_EXP_W + 3;
  localparam [FIELD_EXP_W-1:0] EXP_MAX = {FIELD_EXP_W{1'b1}};
  localparam signed [EXP_RES_W-1:0] BIAS = RZF_FP32_BIAS;
  localparam signed [EXP_RES_W-1:0] EXP_INF = 255;
  localparam signed [EXP_RES_W-1:0] ONE = 1;
  localparam signed [EXP_RES_W-1:0] TWO = 2;
  localparam DOT_EXP_BIAS = RZF_FP32_BIAS + FRAC_W;
  localparam PIPE = 4;  // product register and three dot4 stages
  localparam [31:0] NEG_ZERO = 32'h8000_0000;

  // Stage 1: classes, exponent sums and raw significand products
  reg [LANES-1:0] csum_nan_s1;
  reg [LANES-1:0] csum_inf_s1;
  reg [LANES-1:0] csum_zero_s1;
  reg [LANES-1:0] csum_sign_s1;
  reg signed [EXP_RES_W-1:0] csum_exp_s1[0:LANES-1];
  reg [RAW_W-1:0] csum_raw_s1[0:LANES-1];

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_product
      wire [BF16_W-1:0] q = in_q[BF16_W*lane+:BF16_W];
      wire [FP32_W-1:0] x = in_x[FP32_W*lane+:FP32_W];
      wire [FIELD_EXP_W-1:0] q_exp = q[BF16_FRAC_W+:FIELD_EXP_W];
      wire [FIELD_EXP_W-1:0] x_exp = x[FRAC_W+:FIELD_EXP_W];
      wire q_zero = q_exp == {FIELD_EXP_W{1'b0}};
      wire x_zero = x_exp == {FIELD_EXP_W{1'b0}};
      wire q_max = q_exp == EXP_MAX;
      wire x_max = x_exp == EXP_MAX;
      wire q_nan = q_max & (|q[BF16_FRAC_W-1:0]);
      wire x_nan = x_max & (|x[FRAC_W-1:0]);
      wire q_inf = q_max & ~(|q[BF16_FRAC_W-1:0]);
      wire x_inf = x_max & ~(|x[FRAC_W-1:0]);
      wire nan = q_nan | x_nan | (q_inf & x_zero) | (x_inf & q_zero);

      always @(posedge clk) begin
        csum_nan_s1[lane]  <= nan;
        csum_inf_s1[lane]  <= (q_inf | x_inf) & ~nan;
        csum_zero_s1[lane] <= (q_zero | x_zero) & ~nan;
        csum_sign_s1[lane] <= q[BF16_W-1] ^ x[FP32_W-1];
        csum_exp_s1[lane]  <= $signed({3'b000, q_exp}) + $signed({3'b000, x_exp}) - BIAS;
        csum_raw_s1[lane]  <= {1'b1, q[BF16_FRAC_W-1:0]} * {1'b1, x[FRAC_W-1:0]};
      end
    end
  endgenerate

  // Stage 2 front end: R32 of each product, as dot4 takes it (W = 24)
  // The rounding carry and the exponent step are formed beside the
  // significand increment rather than from its carry out, because this stage
  // also holds dot4's exponent compare.
  wire [LANES-1:0] csum_nan;
  wire [LANES-1:0] csum_inf;
  wire [LANES-1:0] csum_zero;
  wire [LANES*FIELD_EXP_W-1:0] csum_exp;
  wire [LANES*SIG_W-1:0] csum_sig;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_round
      wire [RAW_W-1:0] raw = csum_raw_s1[lane];
      wire top = raw[RAW_W-1];
      wire [SIG_W-1:0] kept = top ? raw[RAW_W-1-:SIG_W] : raw[RAW_W-2-:SIG_W];
      wire guard = top ? raw[RAW_W-1-SIG_W] : raw[RAW_W-2-SIG_W];
      wire rest = top ? (|raw[RAW_W-2-SIG_W:0]) : (|raw[RAW_W-3-SIG_W:0]);
      wire round_up = guard & (rest | kept[0]);
      wire [SIG_W-1:0] rounded = kept + {{(SIG_W - 1) {1'b0}}, round_up};
      wire carry = round_up & (&kept);
      wire signed [EXP_RES_W-1:0] exp_same = csum_exp_s1[lane];
      wire signed [EXP_RES_W-1:0] exp_one = csum_exp_s1[lane] + ONE;
      wire signed [EXP_RES_W-1:0] exp_two = csum_exp_s1[lane] + TWO;
      wire signed [EXP_RES_W-1:0] exp_res = (top & carry) ? exp_two : ((top | carry) ? exp_one : exp_same);
      wire finite = ~csum_nan_s1[lane] & ~csum_inf_s1[lane] & ~csum_zero_s1[lane];
      wire over = exp_res >= EXP_INF;
      wire flush = exp_res <= 0;

      assign csum_nan[lane] = csum_nan_s1[lane];
      assign csum_inf[lane] = csum_inf_s1[lane] | (finite & over);
      assign csum_zero[lane] = csum_zero_s1[lane] | (finite & flush);
      assign csum_exp[FIELD_EXP_W*lane+:FIELD_EXP_W] = exp_res[FIELD_EXP_W-1:0];
      // A rounding carry leaves the significand at 2^23 with the exponent one up
      assign csum_sig[SIG_W*lane+:SIG_W] = carry ? {1'b1, {FRAC_W{1'b0}}} : rounded;
    end
  endgenerate

  wire [31:0] csum_term;

  rzf_dot4 #(
      .PROD_W  (SIG_W),
      .EXP_W   (FIELD_EXP_W),
      .EXP_BIAS(DOT_EXP_BIAS)
  ) u_dot4 (
      .clk      (clk),
      .in_nan   (csum_nan),
      .in_inf   (csum_inf),
      .in_zero  (csum_zero),
      .in_sign  (csum_sign_s1),
      .in_exp   (csum_exp),
      .in_sig   (csum_sig),
      .out_value(csum_term)
  );

  // Slot flags alongside the products and dot4
  reg [PIPE-1:0] csum_valid_pipe;
  reg [PIPE-1:0] csum_first_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csum_valid_pipe <= {PIPE{1'b0}};
      csum_first_pipe <= {PIPE{1'b0}};
    end else begin
      csum_valid_pipe <= {csum_valid_pipe[PIPE-2:0], in_valid};
      csum_first_pipe <= {csum_first_pipe[PIPE-2:0], in_first & in_valid};
    end
  end

  // Accumulation loop, as in the score PE
  wire csum_valid_s4 = csum_valid_pipe[PIPE-1];
  wire csum_first_s4 = csum_first_pipe[PIPE-1];
  wire [31:0] csum_acc_in = csum_first_s4 ? 32'd0 : out_acc;
  wire [31:0] csum_term_in = csum_valid_s4 ? csum_term : NEG_ZERO;

  rzf_acc_add u_acc (
      .clk    (clk),
      .in_a   (csum_acc_in),
      .in_b   (csum_term_in),
      .out_sum(out_acc)
  );

endmodule
