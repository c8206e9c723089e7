// Per-row constants of a drain from the final m and l: recip(l), the
// log-sum-exp (m + lg(l)) * LN2 and the NaN and fully masked flags, twenty
// stages behind the row state, one row per cycle.
module rzf_norm_state (
    input wire clk,
    input wire [63:0] state_ml,
    output wire [31:0] state_recip,
    output wire [31:0] state_lse,
    output wire state_nan,
    output wire state_masked
);
  `include "rzf_fp.vh"

  localparam FP_W = 32;
  localparam LOG2_LAT = 14;
  localparam OP_LAT = 3;
  localparam LAT = LOG2_LAT + 2 * OP_LAT;

  wire [FP_W-1:0] state_m = state_ml[FP_W-1:0];
  wire [FP_W-1:0] state_l = state_ml[2*FP_W-1:FP_W];

  rzf_norm_recip u_recip (
      .clk         (clk),
      .recip_l     (state_l[FP_W-2:0]),
      .recip_result(state_recip)
  );

  // lse = (m + lg(l)) * LN2
  wire [FP_W-1:0] state_lg;
  wire [FP_W-1:0] state_sum;
  wire [FP_W-1:0] state_product;

  rzf_norm_log2 u_log2 (
      .clk        (clk),
      .log2_l     (state_l[FP_W-2:0]),
      .log2_result(state_lg)
  );

  reg [FP_W-1:0] state_m_delay[0:LOG2_LAT-1];
  reg [LAT-1:0] state_nan_delay;
  reg [LAT-1:0] state_masked_delay;
  integer stage;

  wire state_nan_in = is_nan(state_m[FP_W-2:0]) | is_nan(state_l[FP_W-2:0]);

  always @(posedge clk) begin
    state_m_delay[0] <= state_m;
    for (stage = 1; stage < LOG2_LAT; stage = stage + 1) begin
      state_m_delay[stage] <= state_m_delay[stage-1];
    end
    state_nan_delay <= {state_nan_delay[LAT-2:0], state_nan_in};
    state_masked_delay <= {state_masked_delay[LAT-2:0], ~state_nan_in & (state_l == {FP_W{1'b0}})};
  end

  rzf_fp32_add u_sum (
      .clk   (clk),
      .en    (1'b1),
      .a     (state_m_delay[LOG2_LAT-1]),
      .b     (state_lg),
      .result(state_sum)
  );

  rzf_fp32_mul u_scale (
      .clk   (clk),
      .en    (1'b1),
      .a     (state_sum),
      .b     (RZF_FP32_LN2),
      .result(state_product)
  );

  assign state_nan = state_nan_delay[LAT-1];
  assign state_masked = state_masked_delay[LAT-1];
  assign state_lse = state_nan ? RZF_FP32_QNAN : state_masked ? RZF_FP32_NEG_INF : state_product;

  function is_nan;
    input [FP_W-2:0] magnitude;
    begin
      is_nan = (magnitude[30:23] == 8'hFF) && (magnitude[22:0] != 23'd0);
    end
  endfunction

endmodule
