// SECDED(72,64) decoder and corrector
module rzf_secded72_dec (
    data,
    check,
    corrected,
    syndrome,
    single_err,
    double_err
);
  `include "rzf_prim.vh"

  input wire [SECDED_DATA_BITS-1:0] data;
  input wire [SECDED_CHECK_BITS-1:0] check;
  output wire [SECDED_DATA_BITS-1:0] corrected;
  output wire [SECDED_CHECK_BITS-1:0] syndrome;
  output wire single_err;
  output wire double_err;

  localparam [SECDED_CHECK_BITS-1:0] UNIT_COLUMN = 1;

  wire [SECDED_CHECK_BITS-1:0] dec_recomputed;
  wire [ SECDED_DATA_BITS-1:0] dec_data_hit;
  wire [SECDED_CHECK_BITS-1:0] dec_check_hit;

  // Syndrome
  rzf_secded72_enc u_enc (
      .data (data),
      .check(dec_recomputed)
  );

  assign syndrome = dec_recomputed ^ check;

  // Column match
  genvar i;
  genvar row;
  generate
    for (i = 0; i < SECDED_DATA_BITS; i = i + 1) begin : g_data_column
      wire [SECDED_CHECK_BITS-1:0] column;
      for (row = 0; row < SECDED_CHECK_BITS; row = row + 1) begin : g_row
        assign column[row] = SECDED_ROW_MASKS[row*SECDED_DATA_BITS+i];
      end
      assign dec_data_hit[i] = (syndrome == column);
    end

    for (i = 0; i < SECDED_CHECK_BITS; i = i + 1) begin : g_check_column
      assign dec_check_hit[i] = (syndrome == (UNIT_COLUMN << i));
    end
  endgenerate

  // Correction and flags
  assign corrected  = data ^ dec_data_hit;
  assign single_err = |{dec_data_hit, dec_check_hit};

  // Any nonzero syndrome that matches no column is uncorrectable, so some
  // patterns of three or more flips raise double_err as well.
  assign double_err = (|syndrome) & ~single_err;

endmodule
