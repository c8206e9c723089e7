// Prefetched and running descriptors, both held as SECDED(72,64) codewords
// that are encoded as the beats arrive. The running copy is corrected on its
// way out to job_desc, and a corrected single-bit error is written back so that
// a second upset in the same codeword stays correctable. Each 32-bit word also
// keeps a parity bit from the beat, which is checked against the corrected
// word, so a fault in the decoder or a miscorrection shows as well.
module rzf_jobq_store (
    clk,
    beat_valid,
    beat_high,
    beat_data,
    load,
    scrub,
    next_desc,
    run_desc,
    run_single,
    run_double,
    run_codeword,
    run_par_bad
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_prim.vh"

  localparam CODEWORDS = RZF_DESC_W / SECDED_DATA_BITS;
  localparam BEAT_CODEWORDS = RZF_AXI_DATA_W / SECDED_DATA_BITS;
  localparam CHECK_W = CODEWORDS * SECDED_CHECK_BITS;
  localparam BEAT_CHECK_W = BEAT_CODEWORDS * SECDED_CHECK_BITS;
  localparam BEAT_WORDS = RZF_AXI_DATA_W / RZF_DESC_WORD_W;
  localparam CODEWORD_W = 4;

  input wire clk;
  input wire beat_valid;
  input wire beat_high;
  input wire [RZF_AXI_DATA_W-1:0] beat_data;
  input wire load;
  input wire scrub;
  output wire [RZF_DESC_W-1:0] next_desc;
  output wire [RZF_DESC_W-1:0] run_desc;
  output wire run_single;
  output wire run_double;
  output reg [CODEWORD_W-1:0] run_codeword;
  output wire [RZF_DESC_WORDS-1:0] run_par_bad;

  reg [RZF_DESC_W-1:0] store_next_data;
  reg [CHECK_W-1:0] store_next_check;
  reg [RZF_DESC_W-1:0] store_run_data;
  reg [CHECK_W-1:0] store_run_check;
  reg [RZF_DESC_WORDS-1:0] store_next_par;
  reg [RZF_DESC_WORDS-1:0] store_run_par;

  wire [BEAT_CHECK_W-1:0] store_beat_check;
  wire [BEAT_WORDS-1:0] store_beat_par;
  wire [CODEWORDS-1:0] store_single;
  wire [CODEWORDS-1:0] store_double;

  genvar codeword;
  genvar word;

  // Encode on arrival
  generate
    for (codeword = 0; codeword < BEAT_CODEWORDS; codeword = codeword + 1) begin : g_encode
      rzf_secded72_enc u_enc (
          .data (beat_data[SECDED_DATA_BITS*codeword+:SECDED_DATA_BITS]),
          .check(store_beat_check[SECDED_CHECK_BITS*codeword+:SECDED_CHECK_BITS])
      );
    end
  endgenerate

  generate
    for (word = 0; word < BEAT_WORDS; word = word + 1) begin : g_beat_parity
      assign store_beat_par[word] = ^beat_data[RZF_DESC_WORD_W*word+:RZF_DESC_WORD_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (beat_valid & ~beat_high) begin
      store_next_data[RZF_AXI_DATA_W-1:0] <= beat_data;
      store_next_check[BEAT_CHECK_W-1:0] <= store_beat_check;
      store_next_par[BEAT_WORDS-1:0] <= store_beat_par;
    end
    if (beat_valid & beat_high) begin
      store_next_data[RZF_DESC_W-1:RZF_AXI_DATA_W] <= beat_data;
      store_next_check[CHECK_W-1:BEAT_CHECK_W] <= store_beat_check;
      store_next_par[RZF_DESC_WORDS-1:BEAT_WORDS] <= store_beat_par;
    end
    if (load) begin
      store_run_par <= store_next_par;
    end
  end

  // Correct on the way out and write back
  generate
    for (codeword = 0; codeword < CODEWORDS; codeword = codeword + 1) begin : g_decode
      wire [SECDED_DATA_BITS-1:0] corrected;
      wire [SECDED_CHECK_BITS-1:0] syndrome;

      // A single-bit error in a check bit leaves a unit syndrome.
      wire check_bit_error = store_single[codeword] & ~|(syndrome & (syndrome - 1'b1)) & (|syndrome);
      wire [SECDED_CHECK_BITS-1:0] check_fix = check_bit_error ? syndrome : {SECDED_CHECK_BITS{1'b0}};

      rzf_secded72_dec u_dec (
          .data      (store_run_data[SECDED_DATA_BITS*codeword+:SECDED_DATA_BITS]),
          .check     (store_run_check[SECDED_CHECK_BITS*codeword+:SECDED_CHECK_BITS]),
          .corrected (corrected),
          .syndrome  (syndrome),
          .single_err(store_single[codeword]),
          .double_err(store_double[codeword])
      );

      always @(posedge clk) begin
        if (load) begin
          store_run_data[SECDED_DATA_BITS*codeword+:SECDED_DATA_BITS] <=
              store_next_data[SECDED_DATA_BITS*codeword+:SECDED_DATA_BITS];
          store_run_check[SECDED_CHECK_BITS*codeword+:SECDED_CHECK_BITS] <=
              store_next_check[SECDED_CHECK_BITS*codeword+:SECDED_CHECK_BITS];
        end else if (scrub & store_single[codeword]) begin
          store_run_data[SECDED_DATA_BITS*codeword+:SECDED_DATA_BITS] <= corrected;
          store_run_check[SECDED_CHECK_BITS*codeword+:SECDED_CHECK_BITS] <=
              store_run_check[SECDED_CHECK_BITS*codeword+:SECDED_CHECK_BITS] ^ check_fix;
        end
      end

      assign run_desc[SECDED_DATA_BITS*codeword+:SECDED_DATA_BITS] = corrected;
    end
  endgenerate

  // Parity of the words on their way out
  generate
    for (word = 0; word < RZF_DESC_WORDS; word = word + 1) begin : g_run_parity
      assign run_par_bad[word] = (^run_desc[RZF_DESC_WORD_W*word+:RZF_DESC_WORD_W]) ^ store_run_par[word];
    end
  endgenerate

  // Lowest codeword with an error, for the ECC log
  integer error_word;
  always @(*) begin
    run_codeword = {CODEWORD_W{1'b0}};
    for (error_word = CODEWORDS - 1; error_word >= 0; error_word = error_word - 1) begin
      if (store_single[error_word] | store_double[error_word]) begin
        run_codeword = error_word[CODEWORD_W-1:0];
      end
    end
  end

  assign next_desc  = store_next_data;
  assign run_single = |store_single;
  assign run_double = |store_double;

endmodule
