// Softmax lockstep pair. The main copy drives every output; the shadow copy
// runs two cycles behind on delayed copies of every input and of rst_n's
// release, and the comparator checks its outputs against the main copy's
// outputs delayed by the same two cycles. Payloads are compared only while
// their valid or enable is high, because their flops carry no reset.
module rzf_softmax_pair #(
    parameter RZF_HAS_BIAS   = 0,
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    job_desc,
    job_start,
    eng_clear,
    flt_flush,
    sc_valid,
    sc_ready,
    sc_row,
    sc_data,
    sc_cmd,
    sc_bias,
    p_valid,
    p_ready,
    p_row,
    p_data,
    p_alpha,
    p_cmd,
    p_par,
    p_wr_par,
    rs_rd_en,
    rs_rd_gnt,
    rs_rd_copy,
    rs_rd_row,
    rs_rd_ml,
    rs_wr_en,
    rs_wr_copy,
    rs_wr_row,
    rs_wr_ml,
    rs_wr_par,
    ls_mismatch,
    ls_selftest,
    ls_inject_cmp,
    ls_inject_shadow
);
  `include "rzf_params.vh"
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam KEYS = RZF_TILE_KEYS;
  localparam FP_W = RZF_FP32_W;
  localparam P_W = RZF_P16_W;
  localparam ML_W = 2 * FP_W;
  localparam RS_ROW_W = RZF_BROW_W;
  localparam COPY_W = RZF_O_BANK_W;
  localparam SC_DATA_W = KEYS * FP_W;
  localparam SC_BIAS_W = KEYS * RZF_BF16_W;
  localparam PAR_W = KEYS + 1;

  input wire clk;
  input wire rst_n;

  input wire [RZF_DESC_W-1:0] job_desc;
  input wire job_start;
  input wire eng_clear;
  input wire flt_flush;

  input wire sc_valid;
  output wire sc_ready;
  input wire [RZF_ROW_W-1:0] sc_row;
  input wire [SC_DATA_W-1:0] sc_data;
  input wire [RZF_CMD_W-1:0] sc_cmd;
  input wire [SC_BIAS_W-1:0] sc_bias;

  output wire p_valid;
  input wire p_ready;
  output wire [RZF_ROW_W-1:0] p_row;
  output wire [KEYS*P_W-1:0] p_data;
  output wire [FP_W-1:0] p_alpha;
  output wire [RZF_CMD_W-1:0] p_cmd;
  output wire [PAR_W-1:0] p_par;
  output wire p_wr_par;

  output wire rs_rd_en;
  input wire rs_rd_gnt;
  output wire [COPY_W-1:0] rs_rd_copy;
  output wire [RS_ROW_W-1:0] rs_rd_row;
  input wire [ML_W-1:0] rs_rd_ml;

  output wire rs_wr_en;
  output wire [COPY_W-1:0] rs_wr_copy;
  output wire [RS_ROW_W-1:0] rs_wr_row;
  output wire [ML_W-1:0] rs_wr_ml;
  output wire rs_wr_par;

  output wire ls_mismatch;
  input wire ls_selftest;
  input wire ls_inject_cmp;
  input wire ls_inject_shadow;

  // Main copy
  rzf_softmax #(
      .RZF_HAS_BIAS  (RZF_HAS_BIAS),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_main (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_desc  (job_desc),
      .job_start (job_start),
      .eng_clear (eng_clear),
      .flt_flush (flt_flush),
      .sc_valid  (sc_valid),
      .sc_ready  (sc_ready),
      .sc_row    (sc_row),
      .sc_data   (sc_data),
      .sc_cmd    (sc_cmd),
      .sc_bias   (sc_bias),
      .p_valid   (p_valid),
      .p_ready   (p_ready),
      .p_row     (p_row),
      .p_data    (p_data),
      .p_alpha   (p_alpha),
      .p_cmd     (p_cmd),
      .p_par     (p_par),
      .rs_rd_en  (rs_rd_en),
      .rs_rd_gnt (rs_rd_gnt),
      .rs_rd_copy(rs_rd_copy),
      .rs_rd_row (rs_rd_row),
      .rs_rd_ml  (rs_rd_ml),
      .rs_wr_en  (rs_wr_en),
      .rs_wr_copy(rs_wr_copy),
      .rs_wr_row (rs_wr_row),
      .rs_wr_ml  (rs_wr_ml)
  );

  generate
    if (RZF_HAS_SAFETY == 0) begin : g_single
      assign ls_mismatch = 1'b0;
      assign p_wr_par = 1'b0;
      assign rs_wr_par = 1'b0;

      // Test inputs of an absent pair
      /* verilator lint_off UNUSEDSIGNAL */
      wire ls_unused = ls_selftest | ls_inject_cmp | ls_inject_shadow;
      /* verilator lint_on UNUSEDSIGNAL */

    end else begin : g_pair
      localparam IN_W = SC_DATA_W + RZF_DESC_W + 4 + RZF_ROW_W + RZF_CMD_W + SC_BIAS_W + 2 + ML_W;
      localparam P_OUT_W = RZF_ROW_W + KEYS * P_W + FP_W + RZF_CMD_W + PAR_W;
      localparam OUT_W = 1 + 1 + P_OUT_W + 1 + COPY_W + RS_ROW_W + 1 + COPY_W + RS_ROW_W + ML_W;

      // Shadow inputs, score data first
      wire [IN_W-1:0] ls_in_main = {
        sc_data,
        job_desc,
        job_start,
        eng_clear,
        flt_flush,
        sc_valid,
        sc_row,
        sc_cmd,
        sc_bias,
        p_ready,
        rs_rd_gnt,
        rs_rd_ml
      };
      wire [IN_W-1:0] ls_in_delayed;

      rzf_ls_delay #(
          .WIDTH(IN_W),
          .DEPTH(RZF_LS_DELAY)
      ) u_in_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (ls_in_main),
          .delay_out(ls_in_delayed)
      );

      wire [SC_DATA_W-1:0] sh_sc_data;
      wire [RZF_DESC_W-1:0] sh_job_desc;
      wire sh_job_start;
      wire sh_eng_clear;
      wire sh_flt_flush;
      wire sh_sc_valid;
      wire [RZF_ROW_W-1:0] sh_sc_row;
      wire [RZF_CMD_W-1:0] sh_sc_cmd;
      wire [SC_BIAS_W-1:0] sh_sc_bias;
      wire sh_p_ready;
      wire sh_rs_rd_gnt;
      wire [ML_W-1:0] sh_rs_rd_ml;

      assign {
        sh_sc_data,
        sh_job_desc,
        sh_job_start,
        sh_eng_clear,
        sh_flt_flush,
        sh_sc_valid,
        sh_sc_row,
        sh_sc_cmd,
        sh_sc_bias,
        sh_p_ready,
        sh_rs_rd_gnt,
        sh_rs_rd_ml
      } = ls_in_delayed;

      // The shadow leaves reset as many cycles late as its inputs, and the
      // comparator starts once both sides show the state after reset
      wire sh_rst_n;
      wire ls_cmp_enable;

      rzf_reset_sync #(
          .STAGES(RZF_LS_DELAY)
      ) u_shadow_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .sync_rst_n(sh_rst_n)
      );

      rzf_ls_delay #(
          .WIDTH(1),
          .DEPTH(RZF_LS_DELAY)
      ) u_enable_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (1'b1),
          .delay_out(ls_cmp_enable)
      );

      // Shadow copy
      wire sh_sc_ready;
      wire sh_p_valid;
      wire [RZF_ROW_W-1:0] sh_p_row;
      wire [KEYS*P_W-1:0] sh_p_data;
      wire [FP_W-1:0] sh_p_alpha;
      wire [RZF_CMD_W-1:0] sh_p_cmd;
      wire [PAR_W-1:0] sh_p_par;
      wire sh_rs_rd_en;
      wire [COPY_W-1:0] sh_rs_rd_copy;
      wire [RS_ROW_W-1:0] sh_rs_rd_row;
      wire sh_rs_wr_en;
      wire [COPY_W-1:0] sh_rs_wr_copy;
      wire [RS_ROW_W-1:0] sh_rs_wr_row;
      wire [ML_W-1:0] sh_rs_wr_ml;

      rzf_softmax #(
          .RZF_HAS_BIAS  (RZF_HAS_BIAS),
          .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
      ) u_shadow (
          .clk       (clk),
          .rst_n     (sh_rst_n),
          .job_desc  (sh_job_desc),
          .job_start (sh_job_start),
          .eng_clear (sh_eng_clear),
          .flt_flush (sh_flt_flush),
          .sc_valid  (sh_sc_valid),
          .sc_ready  (sh_sc_ready),
          .sc_row    (sh_sc_row),
          .sc_data   (sh_sc_data),
          .sc_cmd    (sh_sc_cmd),
          .sc_bias   (sh_sc_bias),
          .p_valid   (sh_p_valid),
          .p_ready   (sh_p_ready),
          .p_row     (sh_p_row),
          .p_data    (sh_p_data),
          .p_alpha   (sh_p_alpha),
          .p_cmd     (sh_p_cmd),
          .p_par     (sh_p_par),
          .rs_rd_en  (sh_rs_rd_en),
          .rs_rd_gnt (sh_rs_rd_gnt),
          .rs_rd_copy(sh_rs_rd_copy),
          .rs_rd_row (sh_rs_rd_row),
          .rs_rd_ml  (sh_rs_rd_ml),
          .rs_wr_en  (sh_rs_wr_en),
          .rs_wr_copy(sh_rs_wr_copy),
          .rs_wr_row (sh_rs_wr_row),
          .rs_wr_ml  (sh_rs_wr_ml)
      );

      // Shadow injection. The flip goes into bit 0 of the first P element of
      // the next P row that the shadow offers, on the compared side. A flip of
      // a score can vanish, because the softmax flushes scores that underflow
      // once scaled and replaces masked ones. We hold it until that row, or
      // until a clear reaches the shadow, and keep it through a flush.
      reg sh_inject_hold;
      wire sh_inject = (ls_inject_shadow | sh_inject_hold) & ~sh_eng_clear;
      wire sh_inject_now = sh_inject & sh_p_valid;
      wire [KEYS*P_W-1:0] sh_p_data_compared = sh_p_data ^ {{(KEYS * P_W - 1) {1'b0}}, sh_inject_now};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sh_inject_hold <= 1'b0;
        end else begin
          sh_inject_hold <= sh_inject & ~sh_p_valid;
        end
      end

      // Compared outputs
      wire [OUT_W-1:0] ls_out_main = {
        sc_ready,
        p_valid,
        {P_OUT_W{p_valid}} & {p_row, p_data, p_alpha, p_cmd, p_par},
        rs_rd_en,
        {COPY_W + RS_ROW_W{rs_rd_en}} & {rs_rd_copy, rs_rd_row},
        rs_wr_en,
        {COPY_W + RS_ROW_W + ML_W{rs_wr_en}} & {rs_wr_copy, rs_wr_row, rs_wr_ml}
      };
      wire [OUT_W-1:0] ls_out_shadow = {
        sh_sc_ready,
        sh_p_valid,
        {P_OUT_W{sh_p_valid}} & {sh_p_row, sh_p_data_compared, sh_p_alpha, sh_p_cmd, sh_p_par},
        sh_rs_rd_en,
        {COPY_W + RS_ROW_W{sh_rs_rd_en}} & {sh_rs_rd_copy, sh_rs_rd_row},
        sh_rs_wr_en,
        {COPY_W + RS_ROW_W + ML_W{sh_rs_wr_en}} & {sh_rs_wr_copy, sh_rs_wr_row, sh_rs_wr_ml}
      };
      wire [OUT_W-1:0] ls_out_delayed;

      rzf_ls_delay #(
          .WIDTH(OUT_W),
          .DEPTH(RZF_LS_DELAY)
      ) u_out_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (ls_out_main),
          .delay_out(ls_out_delayed)
      );

      // Place parity of the O, CA and ML writes, formed from the same nets
      // the comparator takes. The ML parity includes the enable, so it is
      // kept in every cycle.
      assign p_wr_par  = ^{p_cmd[RZF_CMD_WRBANK_LSB+:RZF_O_BANK_W], p_cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W]};
      assign rs_wr_par = ^{rs_wr_en, rs_wr_copy, rs_wr_row};

      rzf_ls_cmp #(
          .WIDTH(OUT_W)
      ) u_cmp (
          .clk          (clk),
          .rst_n        (rst_n),
          .cmp_enable   (ls_cmp_enable),
          .cmp_main     (ls_out_delayed),
          .cmp_shadow   (ls_out_shadow),
          .ls_selftest  (ls_selftest),
          .ls_inject_cmp(ls_inject_cmp),
          .ls_mismatch  (ls_mismatch)
      );
    end
  endgenerate

endmodule
