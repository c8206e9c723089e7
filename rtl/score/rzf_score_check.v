// Row check of the score checksum. Each row leaving the drain adders is summed
// with the sum16 tree into ss while the tolerance (ca (*) 2^-17) (+) 2^-116 is
// formed beside it, then ss (-) cs is compared with the tolerance. The
// pipeline has no stall, one FP32 operation per stage, and reports each slice
// once, after its row 15. A Q parity error fails its row whatever the flags.
module rzf_score_check (
    clk,
    rst_n,
    eng_clear,
    flt_flush,
    inj_chk_score,
    ck_valid,
    ck_row,
    ck_tag,
    ck_scores,
    ck_cs,
    ck_ca,
    ck_qflag,
    ck_kflag,
    ck_perr,
    sa_chk_valid,
    sa_chk_tag,
    sa_chk_fail
);
  `include "rzf_params.vh"
  `include "rzf_fp.vh"

  localparam KEYS = RZF_TILE_KEYS;
  localparam FP32_W = RZF_FP32_W;
  localparam FRAC_W = 23;
  localparam FIELD_EXP_W = 8;
  localparam ADD_LAT = 2;
  localparam TREE_LEVELS = 4;
  localparam SUM_LAT = TREE_LEVELS * ADD_LAT;  // ss after the sum16 tree
  localparam TOL_LAT = 1 + ADD_LAT;  // scale, then the absolute term
  localparam CMP_LAT = SUM_LAT + ADD_LAT;  // ss (-) cs
  localparam [FIELD_EXP_W-1:0] EXP_MAX = {FIELD_EXP_W{1'b1}};
  localparam [FIELD_EXP_W-1:0] TOL_SHIFT = 8'd17;
  localparam [FP32_W-1:0] TOL_ABS = 32'h0580_0000;  // 2^-116
  localparam META_W = RZF_TAG_W + 4;  // tag, last row, parity error, Q flag, K flag

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire flt_flush;
  input wire inj_chk_score;
  input wire ck_valid;
  input wire [RZF_ROW_W-1:0] ck_row;
  input wire [RZF_TAG_W-1:0] ck_tag;
  input wire [KEYS*FP32_W-1:0] ck_scores;
  input wire [FP32_W-1:0] ck_cs;
  input wire [FP32_W-1:0] ck_ca;
  input wire ck_qflag;
  input wire ck_kflag;
  input wire ck_perr;
  output wire sa_chk_valid;
  output reg [RZF_TAG_W-1:0] sa_chk_tag;
  output reg sa_chk_fail;

  // sum16 tree, level l holding 16 >> l values
  wire [KEYS*FP32_W-1:0] ck_level[0:TREE_LEVELS];
  assign ck_level[0] = ck_scores;

  genvar level;
  genvar node;
  generate
    for (level = 1; level <= TREE_LEVELS; level = level + 1) begin : g_level
      localparam NODES = KEYS >> level;
      for (node = 0; node < NODES; node = node + 1) begin : g_node
        rzf_acc_add u_add (
            .clk    (clk),
            .in_a   (ck_level[level-1][FP32_W*(2*node)+:FP32_W]),
            .in_b   (ck_level[level-1][FP32_W*(2*node+1)+:FP32_W]),
            .out_sum(ck_level[level][FP32_W*node+:FP32_W])
        );
      end
      if (NODES < KEYS) begin : g_pad
        assign ck_level[level][KEYS*FP32_W-1:NODES*FP32_W] = {((KEYS - NODES) * FP32_W) {1'b0}};
      end
    end
  endgenerate

  wire [FP32_W-1:0] ck_ss = ck_level[TREE_LEVELS][FP32_W-1:0];

  // An overflowed ss compares as the largest finite value of its sign. Where
  // the tolerance is not finite the row is skipped anyway, so the clamp does
  // not wait for it.
  wire ck_ss_inf = ck_ss[FP32_W-2:0] == RZF_FP32_POS_INF[FP32_W-2:0];
  wire [FP32_W-1:0] ck_ss_clamped = ck_ss_inf ? {ck_ss[FP32_W-1], RZF_FP32_POS_MAX[FP32_W-2:0]} : ck_ss;

  // Tolerance: ca (*) 2^-17 is exact unless it falls below 2^-126 and flushes
  wire [FIELD_EXP_W-1:0] ck_ca_exp = ck_ca[FRAC_W+:FIELD_EXP_W];
  wire ck_ca_special = ck_ca_exp == EXP_MAX;
  wire ck_ca_flush = ck_ca_exp <= TOL_SHIFT;
  reg [FP32_W-1:0] ck_scaled_s1;

  always @(posedge clk) begin
    if (ck_ca_special) begin
      ck_scaled_s1 <= (|ck_ca[FRAC_W-1:0]) ? RZF_FP32_QNAN : ck_ca;
    end else if (ck_ca_flush) begin
      ck_scaled_s1 <= {ck_ca[FP32_W-1], {(FP32_W - 1) {1'b0}}};
    end else begin
      ck_scaled_s1 <= {ck_ca[FP32_W-1], ck_ca_exp - TOL_SHIFT, ck_ca[FRAC_W-1:0]};
    end
  end

  wire [FP32_W-1:0] ck_tol;

  rzf_acc_add u_tol (
      .clk    (clk),
      .in_a   (ck_scaled_s1),
      .in_b   (TOL_ABS),
      .out_sum(ck_tol)
  );

  // cs and the tolerance wait for ss
  reg [FP32_W-1:0] ck_cs_pipe[0:SUM_LAT-1];
  reg [FP32_W-1:0] ck_tol_pipe[0:CMP_LAT-TOL_LAT-1];

  integer stage;
  always @(posedge clk) begin
    ck_cs_pipe[0]  <= ck_cs;
    ck_tol_pipe[0] <= ck_tol;
    for (stage = 1; stage < SUM_LAT; stage = stage + 1) begin
      ck_cs_pipe[stage] <= ck_cs_pipe[stage-1];
    end
    for (stage = 1; stage < CMP_LAT - TOL_LAT; stage = stage + 1) begin
      ck_tol_pipe[stage] <= ck_tol_pipe[stage-1];
    end
  end

  // ss (-) cs
  wire [FP32_W-1:0] ck_cs_late = ck_cs_pipe[SUM_LAT-1];
  // Only the magnitude of the difference is compared
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FP32_W-1:0] ck_diff;
  /* verilator lint_on UNUSEDSIGNAL */

  rzf_acc_add u_diff (
      .clk    (clk),
      .in_a   (ck_ss_clamped),
      .in_b   ({~ck_cs_late[FP32_W-1], ck_cs_late[FP32_W-2:0]}),
      .out_sum(ck_diff)
  );

  // Row tags and flags in step with the data
  reg [CMP_LAT-1:0] ck_valid_pipe;
  reg [ META_W-1:0] ck_meta_pipe  [0:CMP_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_valid_pipe <= {CMP_LAT{1'b0}};
    end else if (eng_clear || flt_flush) begin
      ck_valid_pipe <= {CMP_LAT{1'b0}};
    end else begin
      ck_valid_pipe <= {ck_valid_pipe[CMP_LAT-2:0], ck_valid};
    end
  end

  always @(posedge clk) begin
    ck_meta_pipe[0] <= {ck_tag, ck_row == {RZF_ROW_W{1'b1}}, ck_perr, ck_qflag, ck_kflag};
    for (stage = 1; stage < CMP_LAT; stage = stage + 1) begin
      ck_meta_pipe[stage] <= ck_meta_pipe[stage-1];
    end
  end

  // Comparison
  // The difference has its sign cleared, and neither it nor the tolerance is
  // ever subnormal, so magnitudes compare as integers. A NaN or infinite
  // difference is above every finite tolerance and fails.
  wire [FP32_W-1:0] ck_tol_late = ck_tol_pipe[CMP_LAT-TOL_LAT-1];
  wire ck_row_valid = ck_valid_pipe[CMP_LAT-1];
  wire [META_W-1:0] ck_row_meta = ck_meta_pipe[CMP_LAT-1];
  wire ck_row_last = ck_row_meta[3];
  wire ck_row_perr = ck_row_meta[2];
  wire ck_tol_finite = ck_tol_late[FRAC_W+:FIELD_EXP_W] != EXP_MAX;
  wire ck_within = ~ck_tol_late[FP32_W-1] & (ck_diff[FP32_W-2:0] <= ck_tol_late[FP32_W-2:0]);
  wire ck_skip = ck_row_meta[1] | ck_row_meta[0] | ~ck_tol_finite;

  // A requested failure applies to the row compared in the same cycle, or
  // else to the next one, and survives a flush.
  reg ck_inj_armed;
  wire ck_inj = ck_inj_armed | inj_chk_score;
  wire ck_row_fail = (~ck_skip & ~ck_within) | ck_row_perr | ck_inj;

  // Slice report, withheld in the cycle of a flush like every other output
  reg ck_slice_fail;
  reg ck_report;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_inj_armed <= 1'b0;
      ck_slice_fail <= 1'b0;
      ck_report <= 1'b0;
      sa_chk_fail <= 1'b0;
    end else if (eng_clear) begin
      ck_inj_armed <= 1'b0;
      ck_slice_fail <= 1'b0;
      ck_report <= 1'b0;
      sa_chk_fail <= 1'b0;
    end else if (flt_flush) begin
      ck_inj_armed <= ck_inj;
      ck_slice_fail <= 1'b0;
      ck_report <= 1'b0;
      sa_chk_fail <= 1'b0;
    end else begin
      ck_inj_armed <= ck_inj & ~ck_row_valid;
      ck_report <= ck_row_valid & ck_row_last;
      sa_chk_fail <= ck_slice_fail | ck_row_fail;
      if (ck_row_valid) begin
        ck_slice_fail <= ~ck_row_last & (ck_slice_fail | ck_row_fail);
      end
    end
  end

  assign sa_chk_valid = ck_report & ~flt_flush;

  always @(posedge clk) begin
    if (ck_row_valid && ck_row_last) begin
      sa_chk_tag <= ck_row_meta[META_W-1-:RZF_TAG_W];
    end
  end

endmodule
