// Reload record of the sequencer pair: the newest compared checkpoint in
// SECDED(72,64) words. Every word is decoded in every cycle and written back
// corrected, or replaced by a new checkpoint, so a single upset lives for one
// cycle. A double error is reported once per job and keeps the record unfit
// for a reload until it is cleared.
module rzf_reload_rec #(
    parameter WIDTH = 174
) (
    clk,
    rst_n,
    rec_clear,
    rec_we,
    rec_wr_data,
    rec_rd_data,
    rec_corrected,
    rec_uncorrectable,
    rec_bad
);
  // Shared constants, each module uses a few of them
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_prim.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam WORDS = (WIDTH + SECDED_DATA_BITS - 1) / SECDED_DATA_BITS;
  localparam PAD_W = WORDS * SECDED_DATA_BITS;

  input wire clk;
  input wire rst_n;
  input wire rec_clear;
  input wire rec_we;
  input wire [WIDTH-1:0] rec_wr_data;
  output wire [WIDTH-1:0] rec_rd_data;
  output reg rec_corrected;
  output reg rec_uncorrectable;
  output reg rec_bad;

  reg [SECDED_CODE_BITS-1:0] rec_word[0:WORDS-1];

  wire [PAD_W-1:0] rec_wr_pad = {{(PAD_W - WIDTH) {1'b0}}, rec_wr_data};
  wire [PAD_W-1:0] rec_fixed;
  wire [WORDS-1:0] rec_single;
  wire [WORDS-1:0] rec_double;
  wire [WORDS*SECDED_CHECK_BITS-1:0] rec_next_check;

  integer i;

  genvar g;
  generate
    for (g = 0; g < WORDS; g = g + 1) begin : g_word
      // Syndromes are not needed beyond the flags
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SECDED_CHECK_BITS-1:0] syndrome;
      /* verilator lint_on UNUSEDSIGNAL */

      rzf_secded72_dec u_dec (
          .data      (rec_word[g][SECDED_DATA_BITS-1:0]),
          .check     (rec_word[g][SECDED_CODE_BITS-1:SECDED_DATA_BITS]),
          .corrected (rec_fixed[g*SECDED_DATA_BITS+:SECDED_DATA_BITS]),
          .syndrome  (syndrome),
          .single_err(rec_single[g]),
          .double_err(rec_double[g])
      );

      rzf_secded72_enc u_enc (
          .data (rec_we ? rec_wr_pad[g*SECDED_DATA_BITS+:SECDED_DATA_BITS] :
                  rec_fixed[g*SECDED_DATA_BITS+:SECDED_DATA_BITS]),
          .check(rec_next_check[g*SECDED_CHECK_BITS+:SECDED_CHECK_BITS])
      );
    end
  endgenerate

  // The padding bits above the checkpoint are always zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAD_W-1:0] rec_fixed_all = rec_fixed;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rec_rd_data = rec_fixed_all[WIDTH-1:0];

  // Store corrected or new words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < WORDS; i = i + 1) begin
        rec_word[i] <= {SECDED_CODE_BITS{1'b0}};
      end
    end else if (rec_clear) begin
      for (i = 0; i < WORDS; i = i + 1) begin
        rec_word[i] <= {SECDED_CODE_BITS{1'b0}};
      end
    end else begin
      for (i = 0; i < WORDS; i = i + 1) begin
        rec_word[i] <= {
          rec_next_check[i*SECDED_CHECK_BITS+:SECDED_CHECK_BITS],
          rec_we ? rec_wr_pad[i*SECDED_DATA_BITS+:SECDED_DATA_BITS] :
              rec_fixed[i*SECDED_DATA_BITS+:SECDED_DATA_BITS]
        };
      end
    end
  end

  // Error flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_corrected <= 1'b0;
      rec_uncorrectable <= 1'b0;
      rec_bad <= 1'b0;
    end else if (rec_clear) begin
      rec_corrected <= 1'b0;
      rec_uncorrectable <= 1'b0;
      rec_bad <= 1'b0;
    end else begin
      rec_corrected <= |rec_single;
      rec_uncorrectable <= (|rec_double) && !rec_bad;
      if (|rec_double) begin
        rec_bad <= 1'b1;
      end
    end
  end

endmodule
