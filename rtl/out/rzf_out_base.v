// Chain bases of the output array. Each is alpha (*) O_old for one of the 64
// elements of an O word as it arrives, from one FP32 multiplier per element, or
// +0 for a first slice. The first word of a pair waits in a hold register until
// its group starts, because the pair's second word may have come some cycles
// later.
module rzf_out_base (
    clk,
    o_rd_data,
    oa_alpha,
    oa_base_valid,
    oa_base_zero,
    oa_base_first_word,
    oa_base
);
  `include "rzf_params.vh"

  localparam ROWS = RZF_SUB_ROWS;
  localparam LANES = RZF_O_WORD_COLS;
  localparam ELEM_W = RZF_FP32_W;

  input wire clk;
  input wire [RZF_O_WORD_W-1:0] o_rd_data;
  input wire [ROWS*ELEM_W-1:0] oa_alpha;
  input wire oa_base_valid;
  input wire oa_base_zero;
  input wire oa_base_first_word;
  output wire [RZF_O_WORD_W-1:0] oa_base;

  wire [RZF_O_WORD_W-1:0] oa_product;

  genvar row;
  genvar lane;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        localparam ELEM = LANES * row + lane;
        rzf_fp32_mul u_mul (
            .clk   (clk),
            .en    (1'b1),
            .a     (oa_alpha[ELEM_W*row+:ELEM_W]),
            .b     (o_rd_data[ELEM_W*ELEM+:ELEM_W]),
            .result(oa_product[ELEM_W*ELEM+:ELEM_W])
        );
      end
    end
  endgenerate

  wire [RZF_O_WORD_W-1:0] oa_value = oa_base_zero ? {RZF_O_WORD_W{1'b0}} : oa_product;
  reg  [RZF_O_WORD_W-1:0] oa_hold;

  always @(posedge clk) begin
    if (oa_base_valid && oa_base_first_word) begin
      oa_hold <= oa_value;
    end
  end

  assign oa_base = oa_base_valid ? oa_value : oa_hold;

endmodule
