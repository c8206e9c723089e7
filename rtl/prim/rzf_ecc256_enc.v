// Check word for one interleaved 256-bit scratchpad word
module rzf_ecc256_enc (
    data,
    check
);
  `include "rzf_prim.vh"

  input wire [ECC_DATA_BITS-1:0] data;
  output wire [ECC_CHECK_BITS-1:0] check;

  genvar codeword;
  genvar i;
  generate
    for (codeword = 0; codeword < ECC_CODEWORDS; codeword = codeword + 1) begin : g_codeword
      wire [ SECDED_DATA_BITS-1:0] word_data;
      wire [SECDED_CHECK_BITS-1:0] word_check;

      // Gather every fourth data bit
      for (i = 0; i < SECDED_DATA_BITS; i = i + 1) begin : g_data
        assign word_data[i] = data[ECC_CODEWORDS*i+codeword];
      end

      rzf_secded72_enc u_enc (
          .data (word_data),
          .check(word_check)
      );

      // Scatter the check bits the same way
      for (i = 0; i < SECDED_CHECK_BITS; i = i + 1) begin : g_check
        assign check[ECC_CODEWORDS*i+codeword] = word_check[i];
      end
    end
  endgenerate

endmodule
