// Score array, computing S = Q_s K_t^T for one 16-row sub-block against one
// 16-key tile per slice. Row drivers broadcast four Q elements of each row and
// column drivers four K elements of each key every cycle to a 16 x 16 grid of
// PEs, so a slice takes d/4 cycles. Both partial sums of every PE go to a
// double-buffered score buffer, which drains one row of 16 FP32 scores a cycle
// to the softmax. With the safety layer two checksum columns per row compute
// q . ksum and |q| . kabs beside the grid, and every drained row is checked
// against them. On a job with BIAS the slice's bias rows are read through the
// K port, which the tile loads share, and leave beside the scores.
module rzf_score_array #(
    parameter RZF_HAS_BIAS   = 1,
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    flt_flush,
    inj_chk_score,
    job_desc,
    slc_valid,
    slc_ready,
    slc_cmd,
    ktile_valid,
    ktile_ready,
    ktile_slot,
    ktile_opset,
    q_rd_en,
    q_rd_buf,
    q_rd_addr,
    q_rd_gnt,
    q_rd_data,
    q_rd_par,
    k_rd_en,
    k_rd_slot,
    k_rd_pair,
    k_rd_gnt,
    k_rd_data,
    sc_valid,
    sc_ready,
    sc_row,
    sc_data,
    sc_cmd,
    sc_bias,
    sa_chk_valid,
    sa_chk_tag,
    sa_chk_fail,
    sa_busy
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"

  localparam ROWS = RZF_SUB_ROWS;
  localparam KEYS = RZF_TILE_KEYS;
  localparam FEED_W = 4 * RZF_BF16_W;
  localparam ACC_W = RZF_FP32_W;
  localparam GROUP_W = 2;
  localparam KEY_W = 4;
  localparam KPAIR_W = 2;
  localparam STEP_W = 2;
  localparam ELEM_GROUP_W = 5;
  localparam BANKS = 2;
  localparam SETS = 2;
  localparam PART_W = 2;
  localparam INDEX_W = 3;
  localparam SUM_FEED_W = 4 * RZF_FP32_W;
  localparam COL_BITS = ROWS * ACC_W;
  localparam BF16_FRAC_W = 7;
  localparam BF16_EXP_W = 8;
  localparam Q_PAR_W = RZF_Q_RD_W / FEED_W;
  localparam BIAS_BITS = KEYS * RZF_BF16_W;
  localparam BIAS_BIT = RZF_DW_FLAGS * RZF_DESC_WORD_W + RZF_DF_BIAS;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire flt_flush;
  input wire inj_chk_score;
  input wire [RZF_DESC_W-1:0] job_desc;
  input wire slc_valid;
  output wire slc_ready;
  input wire [RZF_CMD_W-1:0] slc_cmd;
  input wire ktile_valid;
  output wire ktile_ready;
  input wire [RZF_SLOT_W-1:0] ktile_slot;
  input wire ktile_opset;
  output wire q_rd_en;
  output wire q_rd_buf;
  output wire [RZF_BANK_ADDR_W-1:0] q_rd_addr;
  input wire q_rd_gnt;
  input wire [RZF_Q_RD_W-1:0] q_rd_data;
  input wire [Q_PAR_W-1:0] q_rd_par;
  output wire k_rd_en;
  output wire [RZF_SLOT_W-1:0] k_rd_slot;
  output wire [RZF_SLOT_PAIR_W-1:0] k_rd_pair;
  input wire k_rd_gnt;
  input wire [RZF_KV_RD_W-1:0] k_rd_data;
  output wire sc_valid;
  input wire sc_ready;
  output wire [RZF_ROW_W-1:0] sc_row;
  output wire [KEYS*RZF_FP32_W-1:0] sc_data;
  output wire [RZF_CMD_W-1:0] sc_cmd;
  output wire [BIAS_BITS-1:0] sc_bias;
  output wire sa_chk_valid;
  output wire [RZF_TAG_W-1:0] sa_chk_tag;
  output wire sa_chk_fail;
  output wire sa_busy;

  wire sa_land_valid;
  wire sa_land_buf;
  wire [GROUP_W-1:0] sa_land_group;
  wire sa_kland_valid;
  wire sa_kland_set;
  wire [KEY_W-1:0] sa_kland_key;
  wire [KPAIR_W-1:0] sa_kland_pair;
  wire sa_sland_valid;
  wire [PART_W-1:0] sa_sland_kind;
  wire [INDEX_W-1:0] sa_sland_index;
  wire sa_fc_valid;
  wire sa_fc_first;
  wire sa_fc_buf;
  wire [STEP_W-1:0] sa_fc_step;
  wire sa_fc_set;
  wire [ELEM_GROUP_W-1:0] sa_fc_group;
  wire sa_fc_set_next;
  wire [ELEM_GROUP_W-1:0] sa_fc_group_next;
  wire [BANKS-1:0] sa_bank_free;
  wire sa_alloc_valid;
  wire sa_alloc_bank;
  wire [RZF_CMD_W-1:0] sa_alloc_cmd;
  wire sa_cap_first;
  wire sa_cap_second;
  wire sa_cap_bank;
  wire sa_cap_flag;
  wire sa_cap_flag_bank;
  wire sa_kt_rd_en;
  wire [RZF_SLOT_W-1:0] sa_kt_rd_slot;
  wire [RZF_SLOT_PAIR_W-1:0] sa_kt_rd_pair;
  wire sa_kt_rd_gnt;

  rzf_score_ctrl #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_ctrl (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_clear       (eng_clear),
      .flt_flush       (flt_flush),
      .job_desc        (job_desc),
      .slc_valid       (slc_valid),
      .slc_ready       (slc_ready),
      .slc_cmd         (slc_cmd),
      .ktile_valid     (ktile_valid),
      .ktile_ready     (ktile_ready),
      .ktile_slot      (ktile_slot),
      .ktile_opset     (ktile_opset),
      .q_rd_en         (q_rd_en),
      .q_rd_buf        (q_rd_buf),
      .q_rd_addr       (q_rd_addr),
      .q_rd_gnt        (q_rd_gnt),
      .k_rd_en         (sa_kt_rd_en),
      .k_rd_slot       (sa_kt_rd_slot),
      .k_rd_pair       (sa_kt_rd_pair),
      .k_rd_gnt        (sa_kt_rd_gnt),
      .sa_land_valid   (sa_land_valid),
      .sa_land_buf     (sa_land_buf),
      .sa_land_group   (sa_land_group),
      .sa_kland_valid  (sa_kland_valid),
      .sa_kland_set    (sa_kland_set),
      .sa_kland_key    (sa_kland_key),
      .sa_kland_pair   (sa_kland_pair),
      .sa_sland_valid  (sa_sland_valid),
      .sa_sland_kind   (sa_sland_kind),
      .sa_sland_index  (sa_sland_index),
      .sa_fc_valid     (sa_fc_valid),
      .sa_fc_first     (sa_fc_first),
      .sa_fc_buf       (sa_fc_buf),
      .sa_fc_step      (sa_fc_step),
      .sa_fc_set       (sa_fc_set),
      .sa_fc_group     (sa_fc_group),
      .sa_fc_set_next  (sa_fc_set_next),
      .sa_fc_group_next(sa_fc_group_next),
      .sa_bank_free    (sa_bank_free),
      .sa_alloc_valid  (sa_alloc_valid),
      .sa_alloc_bank   (sa_alloc_bank),
      .sa_alloc_cmd    (sa_alloc_cmd),
      .sa_cap_first    (sa_cap_first),
      .sa_cap_second   (sa_cap_second),
      .sa_cap_bank     (sa_cap_bank),
      .sa_cap_flag     (sa_cap_flag),
      .sa_cap_flag_bank(sa_cap_flag_bank)
  );

  // Row and column drivers
  wire [ROWS*FEED_W-1:0] sa_row_q;
  wire [KEYS*FEED_W-1:0] sa_col_k;
  wire [ROWS*FEED_W-1:0] sa_row_q_next;
  wire [ROWS-1:0] sa_row_par;

  rzf_score_stage #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_stage (
      .clk          (clk),
      .q_rd_data    (q_rd_data),
      .q_rd_par     (q_rd_par),
      .sa_land_valid(sa_land_valid),
      .sa_land_buf  (sa_land_buf),
      .sa_land_group(sa_land_group),
      .sa_fc_valid  (sa_fc_valid),
      .sa_fc_buf    (sa_fc_buf),
      .sa_fc_step   (sa_fc_step),
      .sa_row_q     (sa_row_q),
      .sa_row_q_next(sa_row_q_next),
      .sa_row_par   (sa_row_par)
  );

  rzf_score_kregs u_kregs (
      .clk           (clk),
      .k_rd_data     (k_rd_data),
      .sa_kland_valid(sa_kland_valid),
      .sa_kland_set  (sa_kland_set),
      .sa_kland_key  (sa_kland_key),
      .sa_kland_pair (sa_kland_pair),
      .sa_fc_valid   (sa_fc_valid),
      .sa_fc_set     (sa_fc_set),
      .sa_fc_group   (sa_fc_group),
      .sa_col_k      (sa_col_k)
  );

  // Bias rows and the K port shared with the tile loads
  wire sa_bias_ready;
  wire [BIAS_BITS-1:0] sa_bias_row;
  wire sa_dr_take;
  wire [RZF_ROW_W-1:0] sa_dr_take_row;

  generate
    if (RZF_HAS_BIAS != 0) begin : g_bias
      wire sa_job_bias = job_desc[BIAS_BIT];
      wire sa_bias_rd_en;
      wire [RZF_SLOT_W-1:0] sa_bias_rd_slot;
      wire [RZF_SLOT_PAIR_W-1:0] sa_bias_rd_pair;
      reg sa_kr_bias_turn;

      // The two requesters take turns after each granted read. A refused
      // request keeps the port, so the same read is asked for again.
      wire sa_kr_bias = sa_bias_rd_en & (~sa_kt_rd_en | sa_kr_bias_turn);
      wire sa_bias_rd_gnt = k_rd_gnt & sa_kr_bias;
      wire sa_slc_fire = slc_valid & slc_ready;

      rzf_score_bias u_bias (
          .clk            (clk),
          .rst_n          (rst_n),
          .eng_clear      (eng_clear),
          .flt_flush      (flt_flush),
          .sa_job_bias    (sa_job_bias),
          .sa_slc_fire    (sa_slc_fire),
          .sa_slc_cmd     (slc_cmd),
          .sa_bias_rd_en  (sa_bias_rd_en),
          .sa_bias_rd_slot(sa_bias_rd_slot),
          .sa_bias_rd_pair(sa_bias_rd_pair),
          .sa_bias_rd_gnt (sa_bias_rd_gnt),
          .k_rd_data      (k_rd_data),
          .sa_dr_take     (sa_dr_take),
          .sa_dr_take_row (sa_dr_take_row),
          .sa_bias_ready  (sa_bias_ready),
          .sa_bias_row    (sa_bias_row)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sa_kr_bias_turn <= 1'b0;
        end else if (eng_clear || flt_flush) begin
          sa_kr_bias_turn <= 1'b0;
        end else if (k_rd_en && k_rd_gnt) begin
          sa_kr_bias_turn <= ~sa_kr_bias;
        end
      end

      assign k_rd_en = sa_kt_rd_en | sa_bias_rd_en;
      assign k_rd_slot = sa_kr_bias ? sa_bias_rd_slot : sa_kt_rd_slot;
      assign k_rd_pair = sa_kr_bias ? sa_bias_rd_pair : sa_kt_rd_pair;
      assign sa_kt_rd_gnt = k_rd_gnt & ~sa_kr_bias;
    end else begin : g_no_bias
      /* verilator lint_off UNUSEDSIGNAL */
      wire sa_unused_bias = ^{sa_dr_take, sa_dr_take_row};
      /* verilator lint_on UNUSEDSIGNAL */

      assign sa_bias_ready = 1'b1;
      assign sa_bias_row = {BIAS_BITS{1'b0}};
      assign k_rd_en = sa_kt_rd_en;
      assign k_rd_slot = sa_kt_rd_slot;
      assign k_rd_pair = sa_kt_rd_pair;
      assign sa_kt_rd_gnt = k_rd_gnt;
    end
  endgenerate

  // Slot flags beside the driver registers
  // Every PE row has its own copy of the flags, so that each flop drives 16
  // PEs and the row's flag registers. The keep attribute stops synthesis
  // from merging the copies back into one flop.
  reg [ROWS-1:0] sa_pe_valid;
  reg [ROWS-1:0] sa_pe_first;
  reg [ROWS-1:0] sa_pe_start;

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_flags
      (* keep *)
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sa_pe_valid[row] <= 1'b0;
          sa_pe_first[row] <= 1'b0;
          sa_pe_start[row] <= 1'b0;
        end else if (eng_clear || flt_flush) begin
          sa_pe_valid[row] <= 1'b0;
          sa_pe_first[row] <= 1'b0;
          sa_pe_start[row] <= 1'b0;
        end else begin
          sa_pe_valid[row] <= sa_fc_valid;
          sa_pe_first[row] <= sa_fc_valid & sa_fc_first;
          sa_pe_start[row] <= sa_fc_valid & sa_fc_first &
              (sa_fc_group[STEP_W-1:0] == {STEP_W{1'b0}});
        end
      end
    end
  endgenerate

  assign sa_busy = sa_pe_valid[0];

  // PE grid
  wire [ROWS*KEYS*ACC_W-1:0] sa_pe_acc;

  genvar key;
  genvar lane;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (key = 0; key < KEYS; key = key + 1) begin : g_key
        rzf_score_pe u_pe (
            .clk     (clk),
            .rst_n   (rst_n),
            .in_q    (sa_row_q[FEED_W*row+:FEED_W]),
            .in_k    (sa_col_k[FEED_W*key+:FEED_W]),
            .in_valid(sa_pe_valid[row]),
            .in_first(sa_pe_first[row]),
            .out_acc (sa_pe_acc[ACC_W*(KEYS*row+key)+:ACC_W])
        );
      end
    end
  endgenerate

  // Checksum columns, Q row flags and the row check
  wire [COL_BITS-1:0] sa_cs_acc;
  wire [COL_BITS-1:0] sa_ca_acc;
  wire [ROWS-1:0] sa_row_qflag;
  wire [ROWS-1:0] sa_row_perr;
  wire [SETS-1:0] sa_set_kflag;
  wire ck_valid;
  wire [RZF_ROW_W-1:0] ck_row;
  wire [RZF_TAG_W-1:0] ck_tag;
  wire [KEYS*ACC_W-1:0] ck_scores;
  wire [ACC_W-1:0] ck_cs;
  wire [ACC_W-1:0] ck_ca;
  wire ck_qflag;
  wire ck_kflag;
  wire ck_perr;

  generate
    if (RZF_HAS_SAFETY != 0) begin : g_safety
      wire [SUM_FEED_W-1:0] sa_col_ksum;
      wire [SUM_FEED_W-1:0] sa_col_kabs;

      rzf_score_sums u_sums (
          .clk             (clk),
          .k_rd_data       (k_rd_data),
          .sa_sland_valid  (sa_sland_valid),
          .sa_sland_set    (sa_kland_set),
          .sa_sland_kind   (sa_sland_kind),
          .sa_sland_index  (sa_sland_index),
          .sa_fc_set_next  (sa_fc_set_next),
          .sa_fc_group_next(sa_fc_group_next),
          .sa_col_ksum     (sa_col_ksum),
          .sa_col_kabs     (sa_col_kabs),
          .sa_set_kflag    (sa_set_kflag)
      );

      reg [ROWS-1:0] sa_qflag;
      reg [ROWS-1:0] sa_perr;

      for (row = 0; row < ROWS; row = row + 1) begin : g_csum
        wire [FEED_W-1:0] sa_q = sa_row_q_next[FEED_W*row+:FEED_W];
        // |q| clears the sign bit of every lane
        wire [FEED_W-1:0] sa_q_abs = sa_q & {4{1'b0, {(RZF_BF16_W - 1) {1'b1}}}};

        rzf_score_csum_pe u_cs (
            .clk     (clk),
            .rst_n   (rst_n),
            .in_q    (sa_q),
            .in_x    (sa_col_ksum),
            .in_valid(sa_fc_valid),
            .in_first(sa_fc_first),
            .out_acc (sa_cs_acc[ACC_W*row+:ACC_W])
        );

        rzf_score_csum_pe u_ca (
            .clk     (clk),
            .rst_n   (rst_n),
            .in_q    (sa_q_abs),
            .in_x    (sa_col_kabs),
            .in_valid(sa_fc_valid),
            .in_first(sa_fc_first),
            .out_acc (sa_ca_acc[ACC_W*row+:ACC_W])
        );

        // Q row flag over the elements the row driver holds during the slice
        wire [3:0] sa_q_special;
        for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
          assign sa_q_special[lane] = &sa_row_q[FEED_W*row+RZF_BF16_W*lane+BF16_FRAC_W+:BF16_EXP_W];
        end

        // Parity of the group entering the PE row against the bit that came
        // with it from the scratchpad
        wire sa_q_perr = (^sa_row_q[FEED_W*row+:FEED_W]) ^ sa_row_par[row];

        always @(posedge clk) begin
          if (sa_pe_valid[row]) begin
            sa_qflag[row] <= (|sa_q_special) | (sa_qflag[row] & ~sa_pe_start[row]);
            sa_perr[row]  <= sa_q_perr | (sa_perr[row] & ~sa_pe_start[row]);
          end
        end
      end

      assign sa_row_qflag = sa_qflag;
      assign sa_row_perr  = sa_perr;

      rzf_score_check u_check (
          .clk          (clk),
          .rst_n        (rst_n),
          .eng_clear    (eng_clear),
          .flt_flush    (flt_flush),
          .inj_chk_score(inj_chk_score),
          .ck_valid     (ck_valid),
          .ck_row       (ck_row),
          .ck_tag       (ck_tag),
          .ck_scores    (ck_scores),
          .ck_cs        (ck_cs),
          .ck_ca        (ck_ca),
          .ck_qflag     (ck_qflag),
          .ck_kflag     (ck_kflag),
          .ck_perr      (ck_perr),
          .sa_chk_valid (sa_chk_valid),
          .sa_chk_tag   (sa_chk_tag),
          .sa_chk_fail  (sa_chk_fail)
      );
    end else begin : g_plain
      // Without the safety layer these are left open
      /* verilator lint_off UNUSEDSIGNAL */
      wire sa_unused = ^{
        inj_chk_score,
        sa_sland_valid,
        sa_sland_kind,
        sa_sland_index,
        sa_row_q_next,
        sa_fc_set_next,
        sa_fc_group_next,
        sa_pe_start,
        ck_valid,
        ck_row,
        ck_tag,
        ck_scores,
        ck_cs,
        ck_ca,
        ck_qflag,
        ck_kflag,
        ck_perr,
        sa_row_par
      };
      /* verilator lint_on UNUSEDSIGNAL */

      assign sa_cs_acc = {COL_BITS{1'b0}};
      assign sa_ca_acc = {COL_BITS{1'b0}};
      assign sa_row_qflag = {ROWS{1'b0}};
      assign sa_row_perr = {ROWS{1'b0}};
      assign sa_set_kflag = {SETS{1'b0}};
      assign sa_chk_valid = 1'b0;
      assign sa_chk_tag = {RZF_TAG_W{1'b0}};
      assign sa_chk_fail = 1'b0;
    end
  endgenerate

  rzf_score_drain #(
      .RZF_HAS_BIAS  (RZF_HAS_BIAS),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_clear       (eng_clear),
      .flt_flush       (flt_flush),
      .sa_pe_acc       (sa_pe_acc),
      .sa_cs_acc       (sa_cs_acc),
      .sa_ca_acc       (sa_ca_acc),
      .sa_row_qflag    (sa_row_qflag),
      .sa_row_perr     (sa_row_perr),
      .sa_set_kflag    (sa_set_kflag),
      .sa_cap_first    (sa_cap_first),
      .sa_cap_second   (sa_cap_second),
      .sa_cap_bank     (sa_cap_bank),
      .sa_cap_flag     (sa_cap_flag),
      .sa_cap_flag_bank(sa_cap_flag_bank),
      .sa_alloc_valid  (sa_alloc_valid),
      .sa_alloc_bank   (sa_alloc_bank),
      .sa_alloc_cmd    (sa_alloc_cmd),
      .sa_bank_free    (sa_bank_free),
      .sa_bias_ready   (sa_bias_ready),
      .sa_bias_row     (sa_bias_row),
      .sa_dr_take      (sa_dr_take),
      .sa_dr_take_row  (sa_dr_take_row),
      .sc_valid        (sc_valid),
      .sc_ready        (sc_ready),
      .sc_row          (sc_row),
      .sc_data         (sc_data),
      .sc_cmd          (sc_cmd),
      .sc_bias         (sc_bias),
      .ck_valid        (ck_valid),
      .ck_row          (ck_row),
      .ck_tag          (ck_tag),
      .ck_scores       (ck_scores),
      .ck_cs           (ck_cs),
      .ck_ca           (ck_ca),
      .ck_qflag        (ck_qflag),
      .ck_kflag        (ck_kflag),
      .ck_perr         (ck_perr)
  );

endmodule
