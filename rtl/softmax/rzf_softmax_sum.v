// New running sum of one row, l = (alpha * l_old) + sum16(P), fifteen stages
// behind its inputs. sum16 is the fixed pairwise tree of FP32 adds.
module rzf_softmax_sum (
    input wire clk,
    input wire en,
    input wire [16*24-1:0] sum_p,
    input wire [31:0] sum_alpha,
    input wire [31:0] sum_l_old,
    output wire [31:0] sum_l_new
);

  localparam KEYS = 16;
  localparam P_W = 24;
  localparam FP_W = 32;
  localparam ADD_LAT = 3;
  localparam MUL_LAT = 3;
  localparam LEVELS = 4;
  localparam TREE_LAT = LEVELS * ADD_LAT;
  localparam SCALED_DELAY = TREE_LAT - MUL_LAT;

  // Tree: level k holds KEYS >> k values, packed low first
  genvar key;
  genvar level;
  generate
    for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
      wire [(KEYS>>level)*FP_W-1:0] level_sum;

      if (level == 0) begin : g_leaf
        for (key = 0; key < KEYS; key = key + 1) begin : g_key
          assign level_sum[FP_W*key+:FP_W] = {sum_p[P_W*key+:P_W], {(FP_W - P_W) {1'b0}}};
        end
      end else begin : g_node
        for (key = 0; key < (KEYS >> level); key = key + 1) begin : g_add
          rzf_fp32_add u_add (
              .clk   (clk),
              .en    (en),
              .a     (g_level[level-1].level_sum[FP_W*(2*key)+:FP_W]),
              .b     (g_level[level-1].level_sum[FP_W*(2*key+1)+:FP_W]),
              .result(level_sum[FP_W*key+:FP_W])
          );
        end
      end
    end
  endgenerate

  // Rescaled old sum, held until the tree finishes
  wire [FP_W-1:0] sum_scaled;

  rzf_fp32_mul u_scale (
      .clk   (clk),
      .en    (en),
      .a     (sum_alpha),
      .b     (sum_l_old),
      .result(sum_scaled)
  );

  reg [FP_W-1:0] sum_scaled_delay[0:SCALED_DELAY-1];
  integer stage;

  always @(posedge clk) begin
    if (en) begin
      sum_scaled_delay[0] <= sum_scaled;
      for (stage = 1; stage < SCALED_DELAY; stage = stage + 1) begin
        sum_scaled_delay[stage] <= sum_scaled_delay[stage-1];
      end
    end
  end

  rzf_fp32_add u_total (
      .clk   (clk),
      .en    (en),
      .a     (sum_scaled_delay[SCALED_DELAY-1]),
      .b     (g_level[LEVELS].level_sum),
      .result(sum_l_new)
  );

endmodule
