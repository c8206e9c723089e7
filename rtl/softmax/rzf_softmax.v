// Softmax statistics unit. Each accepted score row is scaled by c, given its
// bias in a BIAS job, masked, reduced to the new row maximum together with
// the row's old m, turned into 16 probabilities and a rescale factor alpha by
// 17 exp2 lanes, and summed into the new l. The pipeline moves as one piece
// and stalls only for the output skid or a late row-state read. A row's m and
// l are written in the cycle its P row first shows, so the row state of a
// slice is always in place before the output array has the slice's last row.
// flt_flush drops every row in flight, both row-state queues and the output
// skid, and recomputes c from the scale it holds.
module rzf_softmax #(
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
    rs_rd_en,
    rs_rd_gnt,
    rs_rd_copy,
    rs_rd_row,
    rs_rd_ml,
    rs_wr_en,
    rs_wr_copy,
    rs_wr_row,
    rs_wr_ml
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_fp.vh"

  localparam KEYS = RZF_TILE_KEYS;
  localparam FP_W = RZF_FP32_W;
  localparam P_W = RZF_P16_W;
  localparam ML_W = 2 * FP_W;
  localparam RS_ROW_W = RZF_BROW_W;
  localparam COPY_W = RZF_O_BANK_W;
  localparam [RZF_ROW_W-1:0] LAST_ROW = {RZF_ROW_W{1'b1}};
  localparam [FP_W-1:0] NEG_ZERO = 32'h8000_0000;
  localparam PAR_W = KEYS + 1;
  localparam BIAS = RZF_HAS_BIAS != 0;
  localparam SAFETY = RZF_HAS_SAFETY != 0;

  input wire clk;
  input wire rst_n;

  // Only the scale, lengths, offset and the causal and bias flags are decoded
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RZF_DESC_W-1:0] job_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire job_start;
  input wire eng_clear;
  input wire flt_flush;

  input wire sc_valid;
  output wire sc_ready;
  input wire [RZF_ROW_W-1:0] sc_row;
  input wire [KEYS*FP_W-1:0] sc_data;
  input wire [RZF_CMD_W-1:0] sc_cmd;
  // Read only with the bias hardware
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KEYS*RZF_BF16_W-1:0] sc_bias;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire p_valid;
  input wire p_ready;
  output wire [RZF_ROW_W-1:0] p_row;
  output wire [KEYS*P_W-1:0] p_data;
  output wire [FP_W-1:0] p_alpha;
  output wire [RZF_CMD_W-1:0] p_cmd;
  output wire [PAR_W-1:0] p_par;

  output wire rs_rd_en;
  input wire rs_rd_gnt;
  output wire [COPY_W-1:0] rs_rd_copy;
  output wire [RS_ROW_W-1:0] rs_rd_row;
  input wire [ML_W-1:0] rs_rd_ml;

  output reg rs_wr_en;
  output reg [COPY_W-1:0] rs_wr_copy;
  output reg [RS_ROW_W-1:0] rs_wr_row;
  output reg [ML_W-1:0] rs_wr_ml;

  // Pipeline map (register stages)
  localparam MUL_LAT = 3;
  localparam ADD_LAT = 3;
  localparam BIAS_LAT = BIAS ? ADD_LAT : 0;
  localparam EXP_LAT = RZF_EXP_STAGES;
  localparam SUM_LAT = 5 * ADD_LAT;
  localparam ST_IN = 0;
  localparam ST_X = ST_IN + MUL_LAT + BIAS_LAT + 1;  // masked x
  localparam ST_GROUP = ST_X + 1;  // maxima of four, old m and l
  localparam ST_MAX = ST_GROUP + 1;  // new m
  localparam ST_DIFF = ST_MAX + ADD_LAT;  // x - m
  localparam ST_EXP = ST_DIFF + EXP_LAT;  // exp2
  localparam ST_P = ST_EXP + 1;  // P16 and alpha
  localparam ST_L = ST_P + SUM_LAT;  // new l
  localparam LAST = ST_L;

  localparam TAG_W = RZF_ROW_W + RZF_SUB_W + COPY_W;
  localparam PAYLOAD_W = RZF_ROW_W + KEYS * P_W + FP_W;
  localparam RS_REQ_W = COPY_W + RS_ROW_W;
  localparam ML_FIFO_DEPTH = 8;
  // Slices with a row in the pipeline or the skid, and one more arriving
  localparam CMD_FIFO_DEPTH = BIAS ? 8 : 4;
  localparam CFG_WAIT = MUL_LAT + 1;
  localparam CFG_WAIT_W = 3;

  genvar key;
  integer stage;

  // ---------------------------------------------------------------------------
  // Job constants

  reg sm_cfg_ready;
  reg [CFG_WAIT_W-1:0] sm_cfg_wait;
  reg [FP_W-1:0] sm_cfg_scale;
  reg [FP_W-1:0] sm_cfg_c;
  reg [RZF_POS_W-1:0] sm_cfg_len_k;
  reg [RZF_POS_W-1:0] sm_cfg_offset;
  reg sm_cfg_causal;
  wire [FP_W-1:0] sm_c_product;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_cfg_ready <= 1'b0;
      sm_cfg_wait  <= {CFG_WAIT_W{1'b0}};
    end else if (eng_clear) begin
      sm_cfg_ready <= 1'b0;
      sm_cfg_wait  <= {CFG_WAIT_W{1'b0}};
    end else if (job_start) begin
      sm_cfg_ready <= 1'b0;
      sm_cfg_wait  <= CFG_WAIT[CFG_WAIT_W-1:0];
    end else if (flt_flush && sm_cfg_ready) begin
      sm_cfg_ready <= 1'b0;
      sm_cfg_wait  <= CFG_WAIT[CFG_WAIT_W-1:0];
    end else if (sm_cfg_wait != {CFG_WAIT_W{1'b0}}) begin
      sm_cfg_wait <= sm_cfg_wait - 1'b1;
      if (sm_cfg_wait == 1) begin
        sm_cfg_ready <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (job_start) begin
      sm_cfg_scale  <= job_desc[RZF_DESC_WORD_W*RZF_DW_SCALE+:FP_W];
      sm_cfg_len_k  <= job_desc[RZF_DESC_WORD_W*RZF_DW_LEN_K+:RZF_POS_W];
      sm_cfg_offset <= job_desc[RZF_DESC_WORD_W*RZF_DW_CAUSAL_OFFSET+:RZF_POS_W];
      sm_cfg_causal <= job_desc[RZF_DESC_WORD_W*RZF_DW_FLAGS+RZF_DF_CAUSAL];
    end
    if (sm_cfg_wait == 1) begin
      sm_cfg_c <= sm_c_product;
    end
  end

  // A subnormal scale reads as zero, as in every multiplier
  rzf_fp32_mul u_scale (
      .clk   (clk),
      .en    (1'b1),
      .a     (sm_cfg_scale),
      .b     (RZF_FP32_LOG2E),
      .result(sm_c_product)
  );

  // ---------------------------------------------------------------------------
  // Flow control

  wire sm_skid_ready;
  wire sm_ml_valid;
  wire sm_req_ready;
  wire sm_cmd_ready;
  reg [LAST:0] sm_valid;
  reg [TAG_W-1:0] sm_tag[0:LAST];
  reg [ST_X:0] sm_first;

  wire sm_first_x = sm_first[ST_X];
  wire sm_starved = sm_valid[ST_X] & ~sm_first_x & ~sm_ml_valid;
  wire sm_adv = sm_skid_ready & ~sm_starved;

  assign sc_ready = sm_adv & sm_cfg_ready & sm_req_ready & sm_cmd_ready & ~flt_flush;
  wire sm_sc_fire = sc_valid & sc_ready;
  wire sm_sc_first = sc_cmd[RZF_CMD_FIRST_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_valid <= {(LAST + 1) {1'b0}};
    end else if (flt_flush) begin
      sm_valid <= {(LAST + 1) {1'b0}};
    end else if (sm_adv) begin
      sm_valid <= {sm_valid[LAST-1:0], sm_sc_fire};
    end
  end

  // Row tag: row, sub-block, write copy
  always @(posedge clk) begin
    if (sm_adv) begin
      sm_first <= {sm_first[ST_X-1:0], sm_sc_first};
      sm_tag[0] <= {sc_row, sc_cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W], sc_cmd[RZF_CMD_WRBANK_LSB+:COPY_W]};
      for (stage = 1; stage <= LAST; stage = stage + 1) begin
        sm_tag[stage] <= sm_tag[stage-1];
      end
    end
  end

  // Slice commands wait here for their rows on p
  wire sm_p_fire = p_valid & p_ready;

  rzf_fifo_clear #(
      .WIDTH(RZF_CMD_W),
      .DEPTH(CMD_FIFO_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flt_flush),
      .in_valid (sm_sc_fire & (sc_row == {RZF_ROW_W{1'b0}})),
      .in_ready (sm_cmd_ready),
      .in_data  (sc_cmd),
      // A row on p always has its command here
      /* verilator lint_off PINCONNECTEMPTY */
      .out_valid(),
      /* verilator lint_on PINCONNECTEMPTY */
      .out_ready(sm_p_fire & (p_row == LAST_ROW)),
      .out_data (p_cmd),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // Row-state reads, queued at acceptance and again on return

  wire sm_req_push = sm_sc_fire & ~sm_sc_first;
  wire sm_rd_fire = rs_rd_en & rs_rd_gnt;
  reg [RZF_RS_RD_LAT-1:0] sm_rd_pending;
  wire [ML_W-1:0] sm_ml_data;
  wire sm_ml_pop = sm_adv & sm_valid[ST_X] & ~sm_first_x;

  rzf_fifo_clear #(
      .WIDTH(RS_REQ_W),
      .DEPTH(ML_FIFO_DEPTH)
  ) u_req_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flt_flush),
      .in_valid (sm_req_push),
      .in_ready (sm_req_ready),
      .in_data  ({sc_cmd[RZF_CMD_RDBANK_LSB+:COPY_W], sc_cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W], sc_row}),
      .out_valid(rs_rd_en),
      .out_ready(rs_rd_gnt),
      .out_data ({rs_rd_copy, rs_rd_row}),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sm_rd_pending <= {RZF_RS_RD_LAT{1'b0}};
    end else if (flt_flush) begin
      sm_rd_pending <= {RZF_RS_RD_LAT{1'b0}};
    end else begin
      sm_rd_pending <= {sm_rd_pending[RZF_RS_RD_LAT-2:0], sm_rd_fire};
    end
  end

  // Never full, since a row holds at most one entry between acceptance and
  // ST_X. A read granted before a flush returns into the cleared queue, so
  // its word is not pushed: the flush also clears sm_rd_pending.
  rzf_fifo_clear #(
      .WIDTH(ML_W),
      .DEPTH(ML_FIFO_DEPTH)
  ) u_ml_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flt_flush),
      .in_valid (sm_rd_pending[RZF_RS_RD_LAT-1]),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (rs_rd_ml),
      .out_valid(sm_ml_valid),
      .out_ready(sm_ml_pop),
      .out_data (sm_ml_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ---------------------------------------------------------------------------
  // x = (s * c) + (b * LOG2E), masks, -0 to +0

  reg [KEYS*FP_W-1:0] sm_score_s0;
  reg [RZF_POS_W-1:0] sm_key_base_s0;
  reg [RZF_POS_W-1:0] sm_row_pos_s0;

  always @(posedge clk) begin
    if (sm_adv) begin
      sm_score_s0 <= sc_data;
      sm_key_base_s0 <= sc_cmd[RZF_CMD_KEYBASE_LSB+:RZF_POS_W];
      sm_row_pos_s0 <= sc_cmd[RZF_CMD_ROWPOS_LSB+:RZF_POS_W];
    end
  end

  wire [KEYS-1:0] sm_mask_visible;

  rzf_softmax_mask u_mask (
      .clk          (clk),
      .en           (sm_adv),
      .mask_len_k   (sm_cfg_len_k),
      .mask_offset  (sm_cfg_offset),
      .mask_causal  (sm_cfg_causal),
      .mask_key_base(sm_key_base_s0),
      .mask_row_pos (sm_row_pos_s0),
      .mask_row     (sm_tag[ST_IN][TAG_W-1-:RZF_ROW_W]),
      .mask_visible (sm_mask_visible)
  );

  wire [KEYS*FP_W-1:0] sm_scaled;
  wire [KEYS*FP_W-1:0] sm_sum;
  wire [KEYS-1:0] sm_visible;
  reg [KEYS*FP_W-1:0] sm_x_s4;

  generate
    for (key = 0; key < KEYS; key = key + 1) begin : g_scale
      rzf_fp32_mul u_mul (
          .clk   (clk),
          .en    (sm_adv),
          .a     (sm_score_s0[FP_W*key+:FP_W]),
          .b     (sm_cfg_c),
          .result(sm_scaled[FP_W*key+:FP_W])
      );

      // A masked position is -inf whatever the score and bias were
      always @(posedge clk) begin
        if (sm_adv) begin
          if (!sm_visible[key]) begin
            sm_x_s4[FP_W*key+:FP_W] <= RZF_FP32_NEG_INF;
          end else if (sm_sum[FP_W*key+:FP_W] == NEG_ZERO) begin
            sm_x_s4[FP_W*key+:FP_W] <= {FP_W{1'b0}};
          end else begin
            sm_x_s4[FP_W*key+:FP_W] <= sm_sum[FP_W*key+:FP_W];
          end
        end
      end
    end

    if (BIAS) begin : g_bias
      // A job without BIAS adds b = +0, which leaves every s * c as it is
      // apart from -0, and -0 becomes +0 in the next stage anyway
      reg sm_cfg_bias;
      reg [KEYS*RZF_BF16_W-1:0] sm_bias_s0;
      reg [KEYS*BIAS_LAT-1:0] sm_visible_delay;
      wire [KEYS*FP_W-1:0] sm_bias_log2;

      always @(posedge clk) begin
        if (job_start) begin
          sm_cfg_bias <= job_desc[RZF_DESC_WORD_W*RZF_DW_FLAGS+RZF_DF_BIAS];
        end
      end

      always @(posedge clk) begin
        if (sm_adv) begin
          sm_bias_s0 <= sm_cfg_bias ? sc_bias : {KEYS * RZF_BF16_W{1'b0}};
          sm_visible_delay <= {sm_visible_delay[KEYS*(BIAS_LAT-1)-1:0], sm_mask_visible};
        end
      end

      for (key = 0; key < KEYS; key = key + 1) begin : g_key
        rzf_fp32_mul u_mul (
            .clk   (clk),
            .en    (sm_adv),
            .a     ({sm_bias_s0[RZF_BF16_W*key+:RZF_BF16_W], {(FP_W - RZF_BF16_W) {1'b0}}}),
            .b     (RZF_FP32_LOG2E),
            .result(sm_bias_log2[FP_W*key+:FP_W])
        );

        rzf_fp32_add u_add (
            .clk   (clk),
            .en    (sm_adv),
            .a     (sm_scaled[FP_W*key+:FP_W]),
            .b     (sm_bias_log2[FP_W*key+:FP_W]),
            .result(sm_sum[FP_W*key+:FP_W])
        );
      end

      assign sm_visible = sm_visible_delay[KEYS*BIAS_LAT-1-:KEYS];

    end else begin : g_no_bias
      assign sm_sum = sm_scaled;
      assign sm_visible = sm_mask_visible;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Row maximum with the old m

  localparam GROUPS = 4;
  localparam GROUP_KEYS = KEYS / GROUPS;

  reg [GROUPS*FP_W-1:0] sm_group_max_s5;
  reg [GROUPS-1:0] sm_group_nan_s5;
  reg [KEYS*FP_W-1:0] sm_x_s5;
  reg [FP_W-1:0] sm_m_old_s5;
  reg [FP_W-1:0] sm_l_old_s5;

  integer group;

  always @(posedge clk) begin
    if (sm_adv) begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        sm_group_max_s5[FP_W*group+:FP_W] <= max_of_four(
            sm_x_s4[FP_W*GROUP_KEYS*group+:FP_W*GROUP_KEYS]
        );
        sm_group_nan_s5[group] <= any_nan_of_four(sm_x_s4[FP_W*GROUP_KEYS*group+:FP_W*GROUP_KEYS]);
      end
      sm_x_s5 <= sm_x_s4;
      sm_m_old_s5 <= sm_first_x ? RZF_FP32_NEG_INF : sm_ml_data[FP_W-1:0];
      sm_l_old_s5 <= sm_first_x ? {FP_W{1'b0}} : sm_ml_data[ML_W-1:FP_W];
    end
  end

  wire sm_max_nan = (|sm_group_nan_s5) | is_nan(sm_m_old_s5[FP_W-2:0]);
  wire [FP_W-1:0] sm_max = max_of_five({sm_m_old_s5, sm_group_max_s5});

  reg [FP_W-1:0] sm_m_new_s6;
  reg [KEYS*FP_W-1:0] sm_x_s6;
  reg [FP_W-1:0] sm_m_old_s6;
  reg [FP_W-1:0] sm_l_old[ST_GROUP+1:ST_P];

  always @(posedge clk) begin
    if (sm_adv) begin
      sm_m_new_s6 <= sm_max_nan ? RZF_FP32_QNAN : sm_max;
      sm_x_s6 <= sm_x_s5;
      sm_m_old_s6 <= sm_m_old_s5;
      sm_l_old[ST_GROUP+1] <= sm_l_old_s5;
      for (stage = ST_GROUP + 2; stage <= ST_P; stage = stage + 1) begin
        sm_l_old[stage] <= sm_l_old[stage-1];
      end
    end
  end

  // A row whose every key so far is masked keeps p = alpha = 0
  reg [ST_EXP:ST_MAX] sm_empty;

  always @(posedge clk) begin
    if (sm_adv) begin
      sm_empty <= {sm_empty[ST_EXP-1:ST_MAX], sm_max == RZF_FP32_NEG_INF && !sm_max_nan};
    end
  end

  // ---------------------------------------------------------------------------
  // p = exp2(x - m_new), alpha = exp2(m_old - m_new)

  wire [(KEYS+1)*FP_W-1:0] sm_diff;
  wire [(KEYS+1)*FP_W-1:0] sm_exp;
  wire [FP_W-1:0] sm_m_neg = {~sm_m_new_s6[FP_W-1], sm_m_new_s6[FP_W-2:0]};
  wire [(KEYS+1)*FP_W-1:0] sm_minuend = {sm_m_old_s6, sm_x_s6};

  generate
    for (key = 0; key <= KEYS; key = key + 1) begin : g_lane
      rzf_fp32_add u_sub (
          .clk   (clk),
          .en    (sm_adv),
          .a     (sm_minuend[FP_W*key+:FP_W]),
          .b     (sm_m_neg),
          .result(sm_diff[FP_W*key+:FP_W])
      );

      rzf_exp2 u_exp2 (
          .clk        (clk),
          .en         (sm_adv),
          .exp2_y     (sm_diff[FP_W*key+:FP_W]),
          .exp2_result(sm_exp[FP_W*key+:FP_W])
      );
    end
  endgenerate

  // P16 and alpha
  reg [KEYS*P_W-1:0] sm_p_s15;
  reg [FP_W-1:0] sm_alpha_s15;

  integer lane;

  always @(posedge clk) begin
    if (sm_adv) begin
      for (lane = 0; lane < KEYS; lane = lane + 1) begin
        sm_p_s15[P_W*lane+:P_W] <= sm_empty[ST_EXP] ? {P_W{1'b0}} : p16(sm_exp[FP_W*lane+:FP_W]);
      end
      sm_alpha_s15 <= sm_empty[ST_EXP] ? {FP_W{1'b0}} : sm_exp[FP_W*KEYS+:FP_W];
    end
  end

  // ---------------------------------------------------------------------------
  // l_new, with m_new and the P row riding alongside

  wire [FP_W-1:0] sm_l_new;

  rzf_softmax_sum u_sum (
      .clk      (clk),
      .en       (sm_adv),
      .sum_p    (sm_p_s15),
      .sum_alpha(sm_alpha_s15),
      .sum_l_old(sm_l_old[ST_P]),
      .sum_l_new(sm_l_new)
  );

  reg [FP_W-1:0] sm_m_new[ST_MAX+1:LAST];
  reg [KEYS*P_W+FP_W-1:0] sm_out[ST_P+1:LAST];

  always @(posedge clk) begin
    if (sm_adv) begin
      sm_m_new[ST_MAX+1] <= sm_m_new_s6;
      for (stage = ST_MAX + 2; stage <= LAST; stage = stage + 1) begin
        sm_m_new[stage] <= sm_m_new[stage-1];
      end
      sm_out[ST_P+1] <= {sm_p_s15, sm_alpha_s15};
      for (stage = ST_P + 2; stage <= LAST; stage = stage + 1) begin
        sm_out[stage] <= sm_out[stage-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Row state write and output

  wire sm_leave = sm_valid[LAST] & sm_adv;
  wire [TAG_W-1:0] sm_tag_last = sm_tag[LAST];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_wr_en <= 1'b0;
    end else begin
      rs_wr_en <= sm_leave & ~flt_flush;
    end
  end

  always @(posedge clk) begin
    if (sm_leave) begin
      rs_wr_copy <= sm_tag_last[COPY_W-1:0];
      rs_wr_row  <= {sm_tag_last[COPY_W+:RZF_SUB_W], sm_tag_last[TAG_W-1-:RZF_ROW_W]};
      rs_wr_ml   <= {sm_l_new, sm_m_new[LAST]};
    end
  end

  wire [PAYLOAD_W-1:0] sm_payload = {sm_tag_last[TAG_W-1-:RZF_ROW_W], sm_out[LAST]};

  generate
    if (SAFETY) begin : g_parity
      // Parity of every P value and of alpha, formed ahead of the output
      // register so that the pair's comparator covers it
      wire [PAR_W-1:0] sm_par;

      for (key = 0; key < KEYS; key = key + 1) begin : g_key
        assign sm_par[key] = ^sm_out[LAST][FP_W+P_W*key+:P_W];
      end
      assign sm_par[KEYS] = ^sm_out[LAST][FP_W-1:0];

      rzf_skid_clear #(
          .WIDTH(PAYLOAD_W + PAR_W)
      ) u_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (flt_flush),
          .in_valid (sm_leave),
          .in_ready (sm_skid_ready),
          .in_data  ({sm_payload, sm_par}),
          .out_valid(p_valid),
          .out_ready(p_ready),
          .out_data ({p_row, p_data, p_alpha, p_par})
      );

    end else begin : g_no_parity
      rzf_skid_clear #(
          .WIDTH(PAYLOAD_W)
      ) u_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (flt_flush),
          .in_valid (sm_leave),
          .in_ready (sm_skid_ready),
          .in_data  (sm_payload),
          .out_valid(p_valid),
          .out_ready(p_ready),
          .out_data ({p_row, p_data, p_alpha})
      );

      assign p_par = {PAR_W{1'b0}};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Functions

  function is_nan;
    input [FP_W-2:0] magnitude;
    begin
      is_nan = (magnitude[30:23] == 8'hFF) && (magnitude[22:0] != 23'd0);
    end
  endfunction

  // Unsigned order of FP32 values without -0 (NaN handled apart)
  function [FP_W-1:0] order;
    input [FP_W-1:0] value;
    begin
      order = {~value[FP_W-1], value[FP_W-1] ? ~value[FP_W-2:0] : value[FP_W-2:0]};
    end
  endfunction

  function any_nan_of_four;
    input [GROUP_KEYS*FP_W-1:0] values;
    integer index;
    begin
      any_nan_of_four = 1'b0;
      for (index = 0; index < GROUP_KEYS; index = index + 1) begin
        any_nan_of_four = any_nan_of_four | is_nan(values[FP_W*index+:FP_W-1]);
      end
    end
  endfunction

  // Every pair is compared at once, and the first of equal maxima wins
  function [FP_W-1:0] max_of_four;
    input [GROUP_KEYS*FP_W-1:0] values;
    integer index;
    integer other;
    reg wins;
    begin
      max_of_four = {FP_W{1'b0}};
      for (index = 0; index < GROUP_KEYS; index = index + 1) begin
        wins = 1'b1;
        for (other = 0; other < GROUP_KEYS; other = other + 1) begin
          if (other < index) begin
            wins = wins & (order(values[FP_W*index+:FP_W]) > order(values[FP_W*other+:FP_W]));
          end else if (other > index) begin
            wins = wins & (order(values[FP_W*index+:FP_W]) >= order(values[FP_W*other+:FP_W]));
          end
        end
        max_of_four = max_of_four | (wins ? values[FP_W*index+:FP_W] : {FP_W{1'b0}});
      end
    end
  endfunction

  function [FP_W-1:0] max_of_five;
    input [(GROUPS+1)*FP_W-1:0] values;
    integer index;
    integer other;
    reg wins;
    begin
      max_of_five = {FP_W{1'b0}};
      for (index = 0; index <= GROUPS; index = index + 1) begin
        wins = 1'b1;
        for (other = 0; other <= GROUPS; other = other + 1) begin
          if (other < index) begin
            wins = wins & (order(values[FP_W*index+:FP_W]) > order(values[FP_W*other+:FP_W]));
          end else if (other > index) begin
            wins = wins & (order(values[FP_W*index+:FP_W]) >= order(values[FP_W*other+:FP_W]));
          end
        end
        max_of_five = max_of_five | (wins ? values[FP_W*index+:FP_W] : {FP_W{1'b0}});
      end
    end
  endfunction

  // Round to 16 significant bits, nearest even (p never exceeds 1)
  function [P_W-1:0] p16;
    input [FP_W-1:0] value;
    reg up;
    begin
      up = value[7] & ((value[6:0] != 7'd0) | value[8]);
      p16 = is_nan(value[FP_W-2:0]) ? RZF_FP32_QNAN[FP_W-1-:P_W] :
          value[FP_W-1-:P_W] + {{(P_W - 1) {1'b0}}, up};
    end
  endfunction

endmodule
