// out = O * recip(row) for one O word's share of a pass, packed into eight
// 64-bit buffer units. For BF16 unit u is row u with four columns rounded to
// BF16, for FP32 it is row u/2 with the two columns of half u%2. Three stages.
module rzf_norm_scale (
    input wire clk,
    input wire scale_fp32,
    input wire [32*32-1:0] scale_o,
    input wire [8*32-1:0] scale_recip,
    output wire [8*64-1:0] scale_units
);
  `include "rzf_fp.vh"

  localparam UNITS = 8;
  localparam PER_UNIT = 4;
  localparam FP_W = 32;
  localparam BF_W = 16;
  localparam UNIT_W = 64;

  wire [UNITS*PER_UNIT*FP_W-1:0] scale_out;

  // Mode flag at the output of the multipliers
  reg scale_fp32_s1;
  reg scale_fp32_s2;
  reg scale_fp32_s3;

  always @(posedge clk) begin
    scale_fp32_s1 <= scale_fp32;
    scale_fp32_s2 <= scale_fp32_s1;
    scale_fp32_s3 <= scale_fp32_s2;
  end

  genvar unit;
  genvar column;
  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit
      for (column = 0; column < PER_UNIT; column = column + 1) begin : g_column
        rzf_fp32_mul u_mul (
            .clk   (clk),
            .en    (1'b1),
            .a     (scale_o[FP_W*(PER_UNIT*unit+column)+:FP_W]),
            .b     (scale_recip[FP_W*unit+:FP_W]),
            .result(scale_out[FP_W*(PER_UNIT*unit+column)+:FP_W])
        );
      end

      wire [PER_UNIT*FP_W-1:0] unit_out = scale_out[PER_UNIT*FP_W*unit+:PER_UNIT*FP_W];
      wire [PER_UNIT*BF_W-1:0] unit_bf16 = {
        to_bf16(unit_out[3*FP_W+:FP_W]),
        to_bf16(unit_out[2*FP_W+:FP_W]),
        to_bf16(unit_out[FP_W+:FP_W]),
        to_bf16(unit_out[0+:FP_W])
      };
      assign scale_units[UNIT_W*unit+:UNIT_W] = scale_fp32_s3 ? unit_out[UNIT_W-1:0] : unit_bf16;
    end
  endgenerate

  // Nearest even, overflow to infinity, NaN canonical
  function [BF_W-1:0] to_bf16;
    input [FP_W-1:0] value;
    reg up;
    begin
      up = value[15] & ((value[14:0] != 15'd0) | value[16]);
      if (value[30:23] == 8'hFF && value[22:0] != 23'd0) begin
        to_bf16 = RZF_BF16_QNAN;
      end else begin
        to_bf16 = value[FP_W-1:BF_W] + {{(BF_W - 1) {1'b0}}, up};
      end
    end
  endfunction

endmodule
