// Checksum PE of the output array, which forms Cx and Ax of one row per cycle.
// Each of the 16 P16 values of the row is multiplied by vsum and vabs of its
// key and rounded to FP32, four such products at a time go through dot4, and
// an unrolled chain of four adders adds the terms to alpha (*) C and
// alpha (*) A in the order of the output PE. All inputs of a row come in the
// same cycle and the results follow 14 cycles later.
module rzf_out_checksum_pe (
    clk,
    in_p,
    in_vsum,
    in_vabs,
    in_alpha,
    in_c,
    in_a,
    out_cx,
    out_ax
);
  `include "rzf_params.vh"

  localparam KEYS = RZF_TILE_KEYS;
  localparam GROUPS = 4;
  localparam LANES = 4;
  localparam CHAINS = 2;  // Cx, then Ax
  localparam ELEM_W = RZF_FP32_W;
  localparam P_PAD_W = RZF_FP32_W - RZF_P16_W;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SIG_W = FRAC_W + 1;
  localparam EXP_BIAS = 150;  // FP32 bias plus 23 fraction bits
  localparam DOT_LAT = 3;
  localparam ADD_LAT = 2;
  localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};

  input wire clk;
  input wire [KEYS*RZF_P16_W-1:0] in_p;
  input wire [KEYS*ELEM_W-1:0] in_vsum;
  input wire [KEYS*ELEM_W-1:0] in_vabs;
  input wire [ELEM_W-1:0] in_alpha;
  input wire [ELEM_W-1:0] in_c;
  input wire [ELEM_W-1:0] in_a;
  output wire [ELEM_W-1:0] out_cx;
  output wire [ELEM_W-1:0] out_ax;

  wire [CHAINS*ELEM_W-1:0] cs_result;

  genvar chain;
  genvar group;
  genvar lane;
  generate
    for (chain = 0; chain < CHAINS; chain = chain + 1) begin : g_chain
      wire [KEYS*ELEM_W-1:0] column = (chain == 0) ? in_vsum : in_vabs;
      wire [ELEM_W-1:0] state = (chain == 0) ? in_c : in_a;

      // Base alpha (*) C or alpha (*) A, aligned with the dot4 terms
      wire [ELEM_W-1:0] base_product;
      reg [ELEM_W-1:0] base_delay[1:DOT_LAT];

      rzf_fp32_mul u_base (
          .clk   (clk),
          .en    (1'b1),
          .a     (in_alpha),
          .b     (state),
          .result(base_product)
      );

      integer stage;
      always @(posedge clk) begin
        base_delay[1] <= base_product;
        for (stage = 2; stage <= DOT_LAT; stage = stage + 1) begin
          base_delay[stage] <= base_delay[stage-1];
        end
      end

      // Terms U_g or V_g
      wire [GROUPS*ELEM_W-1:0] term;

      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [LANES-1:0] prod_nan;
        wire [LANES-1:0] prod_inf;
        wire [LANES-1:0] prod_zero;
        wire [LANES-1:0] prod_sign;
        wire [LANES*EXP_W-1:0] prod_exp;
        wire [LANES*SIG_W-1:0] prod_sig;

        for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
          localparam KEY = LANES * group + lane;
          wire [ELEM_W-1:0] product;

          rzf_fp32_mul u_product (
              .clk   (clk),
              .en    (1'b1),
              .a     ({in_p[RZF_P16_W*KEY+:RZF_P16_W], {P_PAD_W{1'b0}}}),
              .b     (column[ELEM_W*KEY+:ELEM_W]),
              .result(product)
          );

          // Rounded product as M * 2^(exp - 150) with its 24-bit significand
          wire [EXP_W-1:0] exp_field = product[FRAC_W+:EXP_W];
          wire frac_zero = product[FRAC_W-1:0] == {FRAC_W{1'b0}};
          wire max_exp = exp_field == EXP_MAX;

          assign prod_nan[lane] = max_exp & ~frac_zero;
          assign prod_inf[lane] = max_exp & frac_zero;
          assign prod_zero[lane] = exp_field == {EXP_W{1'b0}};
          assign prod_sign[lane] = product[ELEM_W-1];
          assign prod_exp[EXP_W*lane+:EXP_W] = exp_field;
          assign prod_sig[SIG_W*lane+:SIG_W] = {1'b1, product[FRAC_W-1:0]};
        end

        rzf_dot4 #(
            .PROD_W  (SIG_W),
            .EXP_W   (EXP_W),
            .EXP_BIAS(EXP_BIAS)
        ) u_dot4 (
            .clk      (clk),
            .in_nan   (prod_nan),
            .in_inf   (prod_inf),
            .in_zero  (prod_zero),
            .in_sign  (prod_sign),
            .in_exp   (prod_exp),
            .in_sig   (prod_sig),
            .out_value(term[ELEM_W*group+:ELEM_W])
        );
      end

      // Unrolled chain. Term g waits 2g cycles for the sum before it.
      wire [ELEM_W-1:0] sum[0:GROUPS];
      assign sum[0] = base_delay[DOT_LAT];

      for (group = 0; group < GROUPS; group = group + 1) begin : g_add
        wire [ELEM_W-1:0] addend;

        if (group == 0) begin : g_now
          assign addend = term[0+:ELEM_W];
        end else begin : g_wait
          reg [ELEM_W-1:0] term_delay[1:ADD_LAT*group];
          integer step;
          always @(posedge clk) begin
            term_delay[1] <= term[ELEM_W*group+:ELEM_W];
            for (step = 2; step <= ADD_LAT * group; step = step + 1) begin
              term_delay[step] <= term_delay[step-1];
            end
          end
          assign addend = term_delay[ADD_LAT*group];
        end

        rzf_acc_add u_add (
            .clk    (clk),
            .in_a   (sum[group]),
            .in_b   (addend),
            .out_sum(sum[group+1])
        );
      end

      assign cs_result[ELEM_W*chain+:ELEM_W] = sum[GROUPS];
    end
  endgenerate

  assign out_cx = cs_result[0+:ELEM_W];
  assign out_ax = cs_result[ELEM_W+:ELEM_W];

endmodule
