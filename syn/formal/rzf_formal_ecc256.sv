module rzf_formal_ecc256 (
    input logic [255:0] data,
    input logic burst_valid,
    input logic burst_in_check,
    input logic [7:0] burst_start,
    input logic [2:0] burst_length
);
  localparam int CODEWORDS = 4;
  localparam int DATA_BITS = 256;
  localparam int CHECK_BITS = 32;

  logic [CHECK_BITS-1:0] check;
  logic [DATA_BITS-1:0] data_flips;
  logic [CHECK_BITS-1:0] check_flips;
  logic [DATA_BITS-1:0] corrected;
  logic [CODEWORDS-1:0] single_err;
  logic [CODEWORDS-1:0] double_err;
  logic [CODEWORDS-1:0] words_hit;

  rzf_ecc256_enc u_enc (
      .data (data),
      .check(check)
  );

  // One burst of adjacent cells in one macro
  always_comb begin
    data_flips  = '0;
    check_flips = '0;
    for (int i = 0; i < DATA_BITS; i++) begin
      if (burst_valid && !burst_in_check && i >= burst_start && i < burst_start + burst_length) begin
        data_flips[i] = 1'b1;
      end
    end
    for (int i = 0; i < CHECK_BITS; i++) begin
      if (burst_valid && burst_in_check && i >= burst_start && i < burst_start + burst_length) begin
        check_flips[i] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CODEWORDS; c++) begin
      words_hit[c] = 1'b0;
      for (int i = 0; i < DATA_BITS / CODEWORDS; i++) begin
        if (data_flips[CODEWORDS*i+c]) words_hit[c] = 1'b1;
      end
      for (int i = 0; i < CHECK_BITS / CODEWORDS; i++) begin
        if (check_flips[CODEWORDS*i+c]) words_hit[c] = 1'b1;
      end
    end
  end

  rzf_ecc256_dec u_dec (
      .data      (data ^ data_flips),
      .check     (check ^ check_flips),
      .corrected (corrected),
      .single_err(single_err),
      .double_err(double_err)
  );

  // Bursts of one to four cells that stay inside their macro
  always_comb begin
    assume (burst_length >= 3'd1 && burst_length <= 3'd4);
    if (burst_in_check) begin
      assume (9'(burst_start) + 9'(burst_length) <= 9'(CHECK_BITS));
    end else begin
      assume (9'(burst_start) + 9'(burst_length) <= 9'(DATA_BITS));
    end
  end

  always_comb begin
    f_corrected : assert (corrected == data);
    f_reported : assert (single_err == words_hit && double_err == '0);
  end

endmodule
