// Commit record in SECDED(72,64) codewords: one word per sub-block (its last
// committed tile, the bank holding it and its ring entry) and one global word
// (oldest uncommitted slice, slices in flight, retained slots and Q buffers).
// Every word is decoded in every cycle and written back corrected, so a single
// upset lives for one cycle. A double error is reported once per job.
module rzf_commit_rec (
    clk,
    rst_n,
    rec_clear,
    rec_sub_we,
    rec_sub,
    rec_sub_data,
    rec_global_we,
    rec_global_data,
    rec_flip,
    rec_rd_idx,
    rec_rd_data,
    rec_corrected,
    rec_uncorrectable,
    rec_bad
);
  // Shared constants, each module uses a few of them
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_prim.vh"
  `include "rzf_seq.vh"
  `include "rzf_commit.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire rec_clear;
  input wire rec_sub_we;
  input wire [RZF_SUB_W-1:0] rec_sub;
  input wire [SECDED_DATA_BITS-1:0] rec_sub_data;
  input wire rec_global_we;
  input wire [SECDED_DATA_BITS-1:0] rec_global_data;
  input wire [CMT_REC_WORDS*SECDED_CODE_BITS-1:0] rec_flip;
  input wire [CMT_REC_IDX_W-1:0] rec_rd_idx;
  output reg [SECDED_DATA_BITS-1:0] rec_rd_data;
  output reg rec_corrected;
  output reg rec_uncorrectable;
  output reg rec_bad;

  reg [SECDED_CODE_BITS-1:0] rec_word[0:CMT_REC_WORDS-1];

  wire [SECDED_DATA_BITS-1:0] rec_fixed[0:CMT_REC_WORDS-1];
  wire [SECDED_DATA_BITS-1:0] rec_next[0:CMT_REC_WORDS-1];
  wire [SECDED_CHECK_BITS-1:0] rec_next_check[0:CMT_REC_WORDS-1];
  wire [CMT_REC_WORDS-1:0] rec_single;
  wire [CMT_REC_WORDS-1:0] rec_double;

  integer i;

  genvar g;
  generate
    for (g = 0; g < CMT_REC_WORDS; g = g + 1) begin : g_word
      // Syndromes are not needed beyond the flags
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SECDED_CHECK_BITS-1:0] syndrome;
      /* verilator lint_on UNUSEDSIGNAL */

      rzf_secded72_dec u_dec (
          .data      (rec_word[g][SECDED_DATA_BITS-1:0]),
          .check     (rec_word[g][SECDED_CODE_BITS-1:SECDED_DATA_BITS]),
          .corrected (rec_fixed[g]),
          .syndrome  (syndrome),
          .single_err(rec_single[g]),
          .double_err(rec_double[g])
      );

      if (g == CMT_REC_GLOBAL) begin : g_global
        assign rec_next[g] = rec_global_we ? rec_global_data : rec_fixed[g];
      end else begin : g_sub
        assign rec_next[g] = (rec_sub_we && rec_sub == g) ? rec_sub_data : rec_fixed[g];
      end

      rzf_secded72_enc u_enc (
          .data (rec_next[g]),
          .check(rec_next_check[g])
      );
    end
  endgenerate

  // Store corrected or updated words
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CMT_REC_WORDS; i = i + 1) begin
        rec_word[i] <= {SECDED_CODE_BITS{1'b0}};
      end
    end else if (rec_clear) begin
      for (i = 0; i < CMT_REC_WORDS; i = i + 1) begin
        rec_word[i] <= {SECDED_CODE_BITS{1'b0}};
      end
    end else begin
      for (i = 0; i < CMT_REC_WORDS; i = i + 1) begin
        rec_word[i] <= {rec_next_check[i], rec_next[i]} ^
            rec_flip[i*SECDED_CODE_BITS+:SECDED_CODE_BITS];
      end
    end
  end

  // Read port and error flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_rd_data <= {SECDED_DATA_BITS{1'b0}};
      rec_corrected <= 1'b0;
      rec_uncorrectable <= 1'b0;
      rec_bad <= 1'b0;
    end else if (rec_clear) begin
      rec_rd_data <= {SECDED_DATA_BITS{1'b0}};
      rec_corrected <= 1'b0;
      rec_uncorrectable <= 1'b0;
      rec_bad <= 1'b0;
    end else begin
      rec_rd_data <= (rec_rd_idx < CMT_REC_WORDS) ? rec_fixed[rec_rd_idx] :
          {SECDED_DATA_BITS{1'b0}};
      rec_corrected <= |rec_single;
      rec_uncorrectable <= (|rec_double) && !rec_bad;
      if (|rec_double) begin
        rec_bad <= 1'b1;
      end
    end
  end

endmodule
