// Corrector for one interleaved 256-bit scratchpad word
module rzf_ecc256_dec (
    data,
    check,
    corrected,
    single_err,
    double_err
);
  `include "rzf_prim.vh"

  input wire [ECC_DATA_BITS-1:0] data;
  input wire [ECC_CHECK_BITS-1:0] check;
  output wire [ECC_DATA_BITS-1:0] corrected;
  output wire [ECC_CODEWORDS-1:0] single_err;
  output wire [ECC_CODEWORDS-1:0] double_err;

  genvar codeword;
  genvar i;
  generate
    for (codeword = 0; codeword < ECC_CODEWORDS; codeword = codeword + 1) begin : g_codeword
      wire [ SECDED_DATA_BITS-1:0] word_data;
      wire [SECDED_CHECK_BITS-1:0] word_check;
      wire [ SECDED_DATA_BITS-1:0] word_corrected;

      // Deinterleave
      for (i = 0; i < SECDED_DATA_BITS; i = i + 1) begin : g_data
        assign word_data[i] = data[ECC_CODEWORDS*i+codeword];
        assign corrected[ECC_CODEWORDS*i+codeword] = word_corrected[i];
      end

      for (i = 0; i < SECDED_CHECK_BITS; i = i + 1) begin : g_check
        assign word_check[i] = check[ECC_CODEWORDS*i+codeword];
      end

      rzf_secded72_dec u_dec (
          .data      (word_data),
          .check     (word_check),
          .corrected (word_corrected),
          /* verilator lint_off PINCONNECTEMPTY */
          // Nothing above this level logs the syndrome, so the port stays open.
          .syndrome  (),
          /* verilator lint_on PINCONNECTEMPTY */
          .single_err(single_err[codeword]),
          .double_err(double_err[codeword])
      );
    end
  endgenerate

endmodule
