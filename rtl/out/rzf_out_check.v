// Row check of the output array. Every O word written is added into the sum
// and the absolute sum of each of its 16 rows, and after the slice's last
// word the row check runs one row a cycle: it writes C = So and A = Sa to
// row-state copy wrbank and compares So with the row's Cx against the
// tolerance from Ax. oa_done follows the last row's result, with oa_done_fail
// when any row failed. A slice whose P values or alphas failed their parity
// check fails every row.
module rzf_out_check (
    clk,
    rst_n,
    eng_clear,
    flt_flush,
    inj_chk_out,
    o_wr_en,
    o_wr_word,
    o_wr_data,
    oa_last_word,
    oa_wr_done,
    oa_wr_done_tag,
    oa_wr_done_sub,
    oa_wr_done_bank,
    oa_wr_done_place_par,
    oa_wr_done_par,
    oa_cx_valid,
    oa_cx_row,
    oa_cx_entry,
    oa_cx_flag,
    oa_cx_value,
    ca_wr_en,
    ca_wr_copy,
    ca_wr_row,
    ca_wr_data,
    ca_wr_par,
    oa_done,
    oa_done_tag,
    oa_done_fail
);
  `include "rzf_params.vh"
  `include "rzf_fp.vh"

  localparam ROWS = RZF_SUB_ROWS;
  localparam LANES = RZF_O_WORD_COLS;
  localparam ELEM_W = RZF_FP32_W;
  localparam WORD_ROW_W = LANES * ELEM_W;
  localparam WORD_W = 5;
  localparam QUARTER_W = 2;  // word within a 16-column chunk
  localparam CHUNK_W = WORD_W - QUARTER_W;
  localparam ENTRIES = 2;
  localparam EXP_W = 8;
  localparam FRAC_W = 23;
  localparam SIGN_BIT = ELEM_W - 1;
  localparam [EXP_W-1:0] EXP_MAX = {EXP_W{1'b1}};
  localparam [ELEM_W-1:0] TOL_REL = 32'h3700_0000;  // 2^-17
  localparam [ELEM_W-1:0] TOL_ABS = 32'h0580_0000;  // 2^-116
  // Word sums, from the write cycle: pair adds, word add, pair of words, the
  // chunk and the running sum, two cycles each
  localparam WORD_AT = 4;
  localparam PAIR_AT = 6;
  localparam CHUNK_AT = 8;
  localparam SUM_AT = 10;
  // Row check, cycles from the row's issue: operands, subtract, then the
  // multiply and add of the tolerance
  localparam DIFF_AT = 3;
  localparam TOL_AT = 6;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire flt_flush;
  input wire inj_chk_out;
  input wire o_wr_en;
  input wire [WORD_W-1:0] o_wr_word;
  input wire [RZF_O_WORD_W-1:0] o_wr_data;
  input wire [WORD_W-1:0] oa_last_word;
  input wire oa_wr_done;
  input wire [RZF_TAG_W-1:0] oa_wr_done_tag;
  input wire [RZF_SUB_W-1:0] oa_wr_done_sub;
  input wire [RZF_O_BANK_W-1:0] oa_wr_done_bank;
  input wire oa_wr_done_place_par;
  input wire oa_wr_done_par;
  input wire oa_cx_valid;
  input wire [RZF_ROW_W-1:0] oa_cx_row;
  input wire oa_cx_entry;
  input wire oa_cx_flag;
  input wire [2*ELEM_W-1:0] oa_cx_value;
  output reg ca_wr_en;
  output reg [RZF_O_BANK_W-1:0] ca_wr_copy;
  output reg [RZF_BROW_W-1:0] ca_wr_row;
  output reg [2*ELEM_W-1:0] ca_wr_data;
  output reg ca_wr_par;
  output reg oa_done;
  output reg [RZF_TAG_W-1:0] oa_done_tag;
  output reg oa_done_fail;

  function fp32_le;
    input [ELEM_W-1:0] a;
    input [ELEM_W-1:0] b;
    reg nan;
    begin
      nan = (a[FRAC_W+:EXP_W] == EXP_MAX && a[FRAC_W-1:0] != {FRAC_W{1'b0}}) ||
          (b[FRAC_W+:EXP_W] == EXP_MAX && b[FRAC_W-1:0] != {FRAC_W{1'b0}});
      if (nan) begin
        fp32_le = 1'b0;
      end else if (a[SIGN_BIT-1:0] == {SIGN_BIT{1'b0}} && b[SIGN_BIT-1:0] == {SIGN_BIT{1'b0}}) begin
        fp32_le = 1'b1;
      end else if (a[SIGN_BIT] != b[SIGN_BIT]) begin
        fp32_le = a[SIGN_BIT];
      end else if (!a[SIGN_BIT]) begin
        fp32_le = a[SIGN_BIT-1:0] <= b[SIGN_BIT-1:0];
      end else begin
        fp32_le = a[SIGN_BIT-1:0] >= b[SIGN_BIT-1:0];
      end
    end
  endfunction

  // Word positions behind the O write port

  reg [SUM_AT:1] rs_valid;
  reg [SUM_AT:1] rs_last;
  reg [WORD_W-1:0] rs_word[1:SUM_AT];

  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_valid <= {SUM_AT{1'b0}};
    end else if (eng_clear || flt_flush) begin
      rs_valid <= {SUM_AT{1'b0}};
    end else begin
      rs_valid <= {rs_valid[SUM_AT-1:1], o_wr_en};
    end
  end

  always @(posedge clk) begin
    rs_last <= {rs_last[SUM_AT-1:1], o_wr_word == oa_last_word};
    rs_word[1] <= o_wr_word;
    for (stage = 2; stage <= SUM_AT; stage = stage + 1) begin
      rs_word[stage] <= rs_word[stage-1];
    end
  end

  wire [QUARTER_W-1:0] rs_quarter_pair = rs_word[PAIR_AT][QUARTER_W-1:0];
  wire [QUARTER_W-1:0] rs_quarter_chunk = rs_word[CHUNK_AT][QUARTER_W-1:0];
  wire [QUARTER_W-1:0] rs_quarter_sum = rs_word[SUM_AT][QUARTER_W-1:0];
  wire rs_chunk_zero = rs_word[CHUNK_AT][WORD_W-1:QUARTER_W] == {CHUNK_W{1'b0}};
  wire rs_sum_zero = rs_word[SUM_AT][WORD_W-1:QUARTER_W] == {CHUNK_W{1'b0}};
  wire rs_hold_b = rs_valid[WORD_AT] & ~rs_word[WORD_AT][0];
  wire rs_hold_c = rs_valid[PAIR_AT] & (rs_quarter_pair == 2'd1);
  wire rs_total_chunk = rs_valid[CHUNK_AT] & (rs_quarter_chunk == 2'd3) & rs_chunk_zero;
  wire rs_total_sum = rs_valid[SUM_AT] & (rs_quarter_sum == 2'd3) & ~rs_sum_zero;
  wire rs_final = rs_valid[SUM_AT] & rs_last[SUM_AT];

  // Row sums So and Sa
  wire [ROWS*ELEM_W-1:0] rs_so;
  wire [ROWS*ELEM_W-1:0] rs_sa;

  genvar row;
  genvar lane;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      wire [WORD_ROW_W-1:0] values = o_wr_data[WORD_ROW_W*row+:WORD_ROW_W];
      wire [WORD_ROW_W-1:0] magnitudes;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        assign magnitudes[ELEM_W*lane+:ELEM_W] = {1'b0, values[ELEM_W*lane+:SIGN_BIT]};
      end

      rzf_out_rowsum u_sum (
          .clk           (clk),
          .in_word       (values),
          .in_hold_b     (rs_hold_b),
          .in_hold_c     (rs_hold_c),
          .in_total_chunk(rs_total_chunk),
          .in_total_sum  (rs_total_sum),
          .in_final      (rs_final),
          .out_total     (rs_so[ELEM_W*row+:ELEM_W])
      );

      rzf_out_rowsum u_abs (
          .clk           (clk),
          .in_word       (magnitudes),
          .in_hold_b     (rs_hold_b),
          .in_hold_c     (rs_hold_c),
          .in_total_chunk(rs_total_chunk),
          .in_total_sum  (rs_total_sum),
          .in_final      (rs_final),
          .out_total     (rs_sa[ELEM_W*row+:ELEM_W])
      );
    end
  endgenerate

  // Cx and Ax of two slices, with the tile flag
  reg [2*ELEM_W:0] ck_entry[0:ENTRIES-1][0:ROWS-1];

  always @(posedge clk) begin
    if (oa_cx_valid) begin
      ck_entry[oa_cx_entry][oa_cx_row] <= {oa_cx_flag, oa_cx_value};
    end
  end

  // Slice waiting for its row sums
  reg [RZF_TAG_W-1:0] ck_wait_tag;
  reg [RZF_SUB_W-1:0] ck_wait_sub;
  reg [RZF_O_BANK_W-1:0] ck_wait_bank;
  reg ck_wait_place_par;
  reg ck_wait_par;

  always @(posedge clk) begin
    if (oa_wr_done) begin
      ck_wait_tag <= oa_wr_done_tag;
      ck_wait_sub <= oa_wr_done_sub;
      ck_wait_bank <= oa_wr_done_bank;
      ck_wait_place_par <= oa_wr_done_place_par;
      ck_wait_par <= oa_wr_done_par;
    end
  end

  // Row issue, one row a cycle from the cycle after the row sums are taken
  reg ck_active;
  reg [RZF_ROW_W-1:0] ck_row;
  reg ck_entry_sel;
  reg [RZF_TAG_W-1:0] ck_tag;
  reg [RZF_SUB_W-1:0] ck_sub;
  reg [RZF_O_BANK_W-1:0] ck_bank;
  reg ck_place_par;
  reg ck_par;
  reg ck_inj_armed;

  wire ck_last_row = ck_row == {RZF_ROW_W{1'b1}};
  wire ck_force = ck_active & (ck_inj_armed | inj_chk_out | ck_par);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_active <= 1'b0;
      ck_row <= {RZF_ROW_W{1'b0}};
      ck_entry_sel <= 1'b0;
    end else if (eng_clear || flt_flush) begin
      ck_active <= 1'b0;
      ck_row <= {RZF_ROW_W{1'b0}};
      ck_entry_sel <= 1'b0;
    end else if (rs_final) begin
      ck_active <= 1'b1;
      ck_row <= {RZF_ROW_W{1'b0}};
      ck_entry_sel <= ~ck_entry_sel;
    end else if (ck_active) begin
      ck_active <= ~ck_last_row;
      ck_row <= ck_row + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rs_final) begin
      ck_tag <= ck_wait_tag;
      ck_sub <= ck_wait_sub;
      ck_bank <= ck_wait_bank;
      ck_place_par <= ck_wait_place_par;
      ck_par <= ck_wait_par;
    end
  end

  // An injection request stays armed across a flush, so that it still fails
  // the next row checked after the replay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_inj_armed <= 1'b0;
    end else if (eng_clear) begin
      ck_inj_armed <= 1'b0;
    end else if (ck_active) begin
      ck_inj_armed <= 1'b0;
    end else if (inj_chk_out) begin
      ck_inj_armed <= 1'b1;
    end
  end

  // Row operands and the row-state write
  wire [ELEM_W-1:0] ck_so = rs_so[ELEM_W*ck_row+:ELEM_W];
  wire [ELEM_W-1:0] ck_sa = rs_sa[ELEM_W*ck_row+:ELEM_W];
  wire [2*ELEM_W:0] ck_expected = ck_entry[ck_entry_sel][ck_row];

  // An overflowed So is compared as the largest finite value of its sign,
  // while C takes it as summed. A tolerance that is not finite skips the row
  // anyway, so the clamp does not wait for it.
  wire ck_so_inf = ck_so[SIGN_BIT-1:0] == RZF_FP32_POS_INF[SIGN_BIT-1:0];
  wire [ELEM_W-1:0] ck_so_clamped = ck_so_inf ? {ck_so[SIGN_BIT], RZF_FP32_POS_MAX[SIGN_BIT-1:0]} : ck_so;

  reg [ELEM_W-1:0] ck_so_s1;
  reg [ELEM_W-1:0] ck_cx_s1;
  reg [ELEM_W-1:0] ck_ax_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ca_wr_en <= 1'b0;
    end else if (eng_clear || flt_flush) begin
      ca_wr_en <= 1'b0;
    end else begin
      ca_wr_en <= ck_active;
    end
  end

  always @(posedge clk) begin
    ca_wr_copy <= ck_bank;
    ca_wr_row  <= {ck_sub, ck_row};
    ca_wr_data <= {ck_sa, ck_so};
    ca_wr_par  <= ck_place_par;
    ck_so_s1   <= ck_so_clamped;
    ck_cx_s1   <= ck_expected[0+:ELEM_W];
    ck_ax_s1   <= ck_expected[ELEM_W+:ELEM_W];
  end

  // |So (-) Cx| against (Ax (*) 2^-17) (+) 2^-116
  // Only the magnitude of the difference is compared
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ELEM_W-1:0] ck_diff_raw;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ELEM_W-1:0] ck_scaled;
  wire [ELEM_W-1:0] ck_tol;
  reg [ELEM_W-1:0] ck_diff[DIFF_AT+1:TOL_AT];

  rzf_acc_add u_diff (
      .clk    (clk),
      .in_a   (ck_so_s1),
      .in_b   ({~ck_cx_s1[SIGN_BIT], ck_cx_s1[SIGN_BIT-1:0]}),
      .out_sum(ck_diff_raw)
  );

  rzf_fp32_mul u_scale (
      .clk   (clk),
      .en    (1'b1),
      .a     (ck_ax_s1),
      .b     (TOL_REL),
      .result(ck_scaled)
  );

  rzf_acc_add u_tol (
      .clk    (clk),
      .in_a   (ck_scaled),
      .in_b   (TOL_ABS),
      .out_sum(ck_tol)
  );

  always @(posedge clk) begin
    ck_diff[DIFF_AT+1] <= {1'b0, ck_diff_raw[SIGN_BIT-1:0]};
    for (stage = DIFF_AT + 2; stage <= TOL_AT; stage = stage + 1) begin
      ck_diff[stage] <= ck_diff[stage-1];
    end
  end

  // Row flags beside the arithmetic
  reg [TOL_AT:1] ck_row_valid;
  reg [TOL_AT:1] ck_row_last;
  reg [TOL_AT:1] ck_row_flag;
  reg [TOL_AT:1] ck_row_force;
  reg [RZF_TAG_W-1:0] ck_row_tag[1:TOL_AT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_row_valid <= {TOL_AT{1'b0}};
    end else if (eng_clear || flt_flush) begin
      ck_row_valid <= {TOL_AT{1'b0}};
    end else begin
      ck_row_valid <= {ck_row_valid[TOL_AT-1:1], ck_active};
    end
  end

  always @(posedge clk) begin
    ck_row_last   <= {ck_row_last[TOL_AT-1:1], ck_last_row};
    ck_row_flag   <= {ck_row_flag[TOL_AT-1:1], ck_expected[2*ELEM_W]};
    ck_row_force  <= {ck_row_force[TOL_AT-1:1], ck_force};
    ck_row_tag[1] <= ck_tag;
    for (stage = 2; stage <= TOL_AT; stage = stage + 1) begin
      ck_row_tag[stage] <= ck_row_tag[stage-1];
    end
  end

  // A flagged tile or a tolerance that is not finite skips the comparison
  wire [ELEM_W-1:0] ck_diff_at = ck_diff[TOL_AT];
  wire ck_tol_finite = ck_tol[FRAC_W+:EXP_W] != EXP_MAX;
  wire ck_skip = ck_row_flag[TOL_AT] | ~ck_tol_finite;
  wire ck_row_fail = ck_row_force[TOL_AT] | (~ck_skip & ~fp32_le(ck_diff_at, ck_tol));
  reg ck_fail_seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oa_done <= 1'b0;
      oa_done_tag <= {RZF_TAG_W{1'b0}};
      oa_done_fail <= 1'b0;
      ck_fail_seen <= 1'b0;
    end else if (eng_clear || flt_flush) begin
      oa_done <= 1'b0;
      oa_done_tag <= {RZF_TAG_W{1'b0}};
      oa_done_fail <= 1'b0;
      ck_fail_seen <= 1'b0;
    end else begin
      oa_done <= ck_row_valid[TOL_AT] & ck_row_last[TOL_AT];
      oa_done_tag <= ck_row_tag[TOL_AT];
      oa_done_fail <= ck_row_valid[TOL_AT] & ck_row_last[TOL_AT] & (ck_fail_seen | ck_row_fail);
      if (ck_row_valid[TOL_AT]) begin
        ck_fail_seen <= ~ck_row_last[TOL_AT] & (ck_fail_seen | ck_row_fail);
      end
    end
  end

endmodule
