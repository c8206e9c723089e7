// SECDED(72,64) check-bit generator
module rzf_secded72_enc (
    data,
    check
);
  `include "rzf_prim.vh"

  input wire [SECDED_DATA_BITS-1:0] data;
  output wire [SECDED_CHECK_BITS-1:0] check;

  genvar row;
  generate
    for (row = 0; row < SECDED_CHECK_BITS; row = row + 1) begin : g_row
      assign check[row] = ^(data & SECDED_ROW_MASKS[row*SECDED_DATA_BITS+:SECDED_DATA_BITS]);
    end
  endgenerate

endmodule
