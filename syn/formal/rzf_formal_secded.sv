module rzf_formal_secded (
    input logic [63:0] data,
    input logic [1:0] flips,
    input logic [6:0] first_bit,
    input logic [6:0] second_bit
);
  localparam int DATA_BITS = 64;
  localparam int CHECK_BITS = 8;
  localparam int CODE_BITS = DATA_BITS + CHECK_BITS;

  // Check-matrix columns from the code rule in the specification
  typedef logic [CHECK_BITS-1:0] column_t;
  typedef column_t columns_t[DATA_BITS];

  function automatic columns_t spec_columns();
    columns_t columns;
    int bit_index;
    bit_index = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(8'(value)) == 3) begin
        columns[bit_index] = 8'(value);
        bit_index++;
      end
    end
    for (int k = 0; k < DATA_BITS - 56; k++) begin
      columns[56+k] = 8'((16'h001f << k) | (16'h001f << k) >> CHECK_BITS);
    end
    return columns;
  endfunction

  localparam columns_t COLUMNS = spec_columns();

  logic [CHECK_BITS-1:0] spec_check;
  always_comb begin
    spec_check = '0;
    for (int i = 0; i < DATA_BITS; i++) begin
      if (data[i]) spec_check = spec_check ^ COLUMNS[i];
    end
  end

  // Encoder, flips, decoder
  logic [CHECK_BITS-1:0] check;
  logic [CODE_BITS-1:0] flip_mask;
  logic [CODE_BITS-1:0] received;
  logic [DATA_BITS-1:0] corrected;
  logic [CHECK_BITS-1:0] syndrome;
  logic single_err;
  logic double_err;

  rzf_secded72_enc u_enc (
      .data (data),
      .check(check)
  );

  always_comb begin
    flip_mask = '0;
    if (flips >= 2'd1) flip_mask[first_bit] = 1'b1;
    if (flips == 2'd2) flip_mask[second_bit] = 1'b1;
  end

  assign received = {check, data} ^ flip_mask;

  rzf_secded72_dec u_dec (
      .data      (received[DATA_BITS-1:0]),
      .check     (received[CODE_BITS-1:DATA_BITS]),
      .corrected (corrected),
      .syndrome  (syndrome),
      .single_err(single_err),
      .double_err(double_err)
  );

  // Flip positions inside the codeword, two flips on two different bits
  always_comb begin
    assume (flips <= 2'd2);
    assume (first_bit < CODE_BITS);
    assume (second_bit < CODE_BITS);
    assume (flips != 2'd2 || first_bit != second_bit);
  end

  always_comb begin
    f_spec_columns : assert (check == spec_check);
    if (flips == 2'd0) begin
      f_clean : assert (corrected == data && syndrome == '0 && !single_err && !double_err);
    end
    if (flips == 2'd1) begin
      f_single_corrected : assert (corrected == data && single_err && !double_err);
    end
    if (flips == 2'd2) begin
      f_double_detected : assert (double_err && !single_err &&
                                  corrected == received[DATA_BITS-1:0]);
    end
  end

endmodule
