// Check-word contribution of a folded word address, with columns of its own in
// each codeword
module rzf_ecc256_addr (
    addr,
    fold
);
  `include "rzf_prim.vh"

  input wire [ECC_ADDR_BITS-1:0] addr;
  output wire [ECC_CHECK_BITS-1:0] fold;

  genvar row;
  genvar bit_index;
  genvar codeword;
  generate
    for (row = 0; row < SECDED_CHECK_BITS; row = row + 1) begin : g_row
      for (codeword = 0; codeword < ECC_CODEWORDS; codeword = codeword + 1) begin : g_codeword
        wire [ECC_ADDR_BITS-1:0] mask;
        for (bit_index = 0; bit_index < ECC_ADDR_BITS; bit_index = bit_index + 1) begin : g_mask
          assign mask[bit_index] =
              ECC_ADDR_COLUMNS[(codeword*ECC_ADDR_BITS+bit_index)*SECDED_CHECK_BITS+row];
        end

        assign fold[ECC_CODEWORDS*row+codeword] = ^(addr & mask);
      end
    end
  endgenerate

endmodule
