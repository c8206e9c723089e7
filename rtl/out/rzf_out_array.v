// Output array, computing O_new = alpha O_old + P V_t for one 16-row sub-block
// per slice. The PEs form 16 rows by four groups of four columns, and each
// group runs two O words at a time, alternating them cycle by cycle, so the
// array takes in and puts out one O word (16 rows by 4 columns) per cycle.
// Every column's chain starts from alpha (*) O_old, formed by FP32 multipliers
// as the word arrives from the O bank. With the safety layer a checksum
// column forms Cx and Ax of every row and a row check compares them with the
// sums of the O rows written, and oa_done waits for the check. The P values and
// alphas carry parity from the softmax to their points of use, and a parity
// error fails the slice's row check.
module rzf_out_array #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    flt_flush,
    inj_chk_out,
    job_start,
    job_desc,
    vtile_valid,
    vtile_ready,
    vtile_slot,
    vtile_opset,
    p_valid,
    p_ready,
    p_row,
    p_data,
    p_alpha,
    p_cmd,
    p_par,
    p_wr_par,
    v_rd_en,
    v_rd_slot,
    v_rd_pair,
    v_rd_gnt,
    v_rd_data,
    o_rd_en,
    o_rd_bank,
    o_rd_addr,
    o_rd_gnt,
    o_rd_data,
    o_wr_en,
    o_wr_bank,
    o_wr_addr,
    o_wr_data,
    o_wr_par,
    ca_rd_en,
    ca_rd_copy,
    ca_rd_row,
    ca_rd_gnt,
    ca_rd_data,
    ca_wr_en,
    ca_wr_copy,
    ca_wr_row,
    ca_wr_data,
    ca_wr_par,
    oa_done,
    oa_done_tag,
    oa_done_fail,
    oa_busy
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"

  localparam ROWS = RZF_SUB_ROWS;
  localparam BAND_ROWS = 4;
  localparam BANDS = ROWS / BAND_ROWS;
  localparam GROUPS = 4;
  localparam LANES = RZF_O_WORD_COLS;
  localparam COLS = GROUPS * LANES;
  localparam STEP_W = 3;
  localparam KEY_GROUP_W = STEP_W - 1;  // step bits above the pair word
  localparam BUF_W = 2;
  localparam GROUP_W = 2;
  localparam KEY_W = 4;
  localparam VPAIR_W = 2;
  localparam WORD_W = 5;
  localparam P_DRV_W = 4 * RZF_P16_W;
  localparam V_DRV_W = 4 * RZF_BF16_W;
  localparam ACC_W = RZF_FP32_W;
  localparam CA_W = 2 * RZF_FP32_W;
  localparam SAFETY = RZF_HAS_SAFETY != 0;
  localparam PAR_W = RZF_TILE_KEYS + 1;
  localparam DRV_KEYS = 4;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire flt_flush;
  input wire inj_chk_out;
  input wire job_start;
  input wire [RZF_DESC_W-1:0] job_desc;
  input wire vtile_valid;
  output wire vtile_ready;
  input wire [RZF_SLOT_W-1:0] vtile_slot;
  input wire vtile_opset;
  input wire p_valid;
  output wire p_ready;
  input wire [RZF_ROW_W-1:0] p_row;
  input wire [RZF_TILE_KEYS*RZF_P16_W-1:0] p_data;
  input wire [RZF_FP32_W-1:0] p_alpha;
  input wire [RZF_CMD_W-1:0] p_cmd;
  input wire [PAR_W-1:0] p_par;
  input wire p_wr_par;
  output wire v_rd_en;
  output wire [RZF_SLOT_W-1:0] v_rd_slot;
  output wire [RZF_SLOT_PAIR_W-1:0] v_rd_pair;
  input wire v_rd_gnt;
  input wire [RZF_KV_RD_W-1:0] v_rd_data;
  output wire o_rd_en;
  output wire [RZF_O_BANK_W-1:0] o_rd_bank;
  output wire [RZF_O_ADDR_W-1:0] o_rd_addr;
  input wire o_rd_gnt;
  input wire [RZF_O_WORD_W-1:0] o_rd_data;
  output reg o_wr_en;
  output reg [RZF_O_BANK_W-1:0] o_wr_bank;
  output reg [RZF_O_ADDR_W-1:0] o_wr_addr;
  output reg [RZF_O_WORD_W-1:0] o_wr_data;
  output reg o_wr_par;
  output wire ca_rd_en;
  output wire [RZF_O_BANK_W-1:0] ca_rd_copy;
  output wire [RZF_BROW_W-1:0] ca_rd_row;
  // Row-state reads are always granted; the grant is checked, not used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire ca_rd_gnt;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [CA_W-1:0] ca_rd_data;
  output wire ca_wr_en;
  output wire [RZF_O_BANK_W-1:0] ca_wr_copy;
  output wire [RZF_BROW_W-1:0] ca_wr_row;
  output wire [CA_W-1:0] ca_wr_data;
  output wire ca_wr_par;
  output wire oa_done;
  output wire [RZF_TAG_W-1:0] oa_done_tag;
  output wire oa_done_fail;
  output wire oa_busy;

  wire oa_fill_valid;
  wire [BUF_W-1:0] oa_fill_buf;
  wire oa_vland_valid;
  wire oa_vland_set;
  wire [KEY_W-1:0] oa_vland_key;
  wire [VPAIR_W-1:0] oa_vland_pair;
  wire oa_vbus_valid;
  wire oa_vbus_set;
  wire [WORD_W-1:0] oa_vbus_word;
  wire [GROUP_W-1:0] oa_vbus_group;
  wire oa_vbus_second;
  wire [GROUPS-1:0] oa_grp_active;
  wire [GROUPS*STEP_W-1:0] oa_grp_step;
  wire [GROUPS*BUF_W-1:0] oa_grp_pbuf;
  wire oa_mul_valid;
  wire [BUF_W-1:0] oa_mul_pbuf;
  wire oa_base_valid;
  wire oa_base_zero;
  wire oa_base_first_word;
  wire oa_wr_valid;
  wire [GROUP_W-1:0] oa_wr_group;
  wire [RZF_O_BANK_W-1:0] oa_wr_bank;
  wire [RZF_O_ADDR_W-1:0] oa_wr_addr;
  wire oa_wr_par;
  wire oa_vland_sum;
  wire [WORD_W-1:0] oa_last_word;
  wire oa_ck_start;
  wire [BUF_W-1:0] oa_ck_buf;
  wire oa_ck_set;
  wire [RZF_SUB_W-1:0] oa_ck_sub;
  wire [RZF_O_BANK_W-1:0] oa_ck_rdbank;
  wire oa_ck_first;
  wire oa_wr_done;
  wire [RZF_TAG_W-1:0] oa_wr_done_tag;
  wire [RZF_SUB_W-1:0] oa_wr_done_sub;
  wire [RZF_O_BANK_W-1:0] oa_wr_done_bank;
  wire oa_wr_done_place_par;
  wire [BUF_W-1:0] oa_wr_done_pbuf;

  rzf_out_ctrl #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .eng_clear         (eng_clear),
      .flt_flush         (flt_flush),
      .job_start         (job_start),
      .job_desc          (job_desc),
      .vtile_valid       (vtile_valid),
      .vtile_ready       (vtile_ready),
      .vtile_slot        (vtile_slot),
      .vtile_opset       (vtile_opset),
      .p_valid           (p_valid),
      .p_ready           (p_ready),
      .p_row             (p_row),
      .p_cmd             (p_cmd),
      .p_wr_par          (p_wr_par),
      .v_rd_en           (v_rd_en),
      .v_rd_slot         (v_rd_slot),
      .v_rd_pair         (v_rd_pair),
      .v_rd_gnt          (v_rd_gnt),
      .o_rd_en           (o_rd_en),
      .o_rd_bank         (o_rd_bank),
      .o_rd_addr         (o_rd_addr),
      .o_rd_gnt          (o_rd_gnt),
      .oa_fill_valid     (oa_fill_valid),
      .oa_fill_buf       (oa_fill_buf),
      .oa_vland_valid    (oa_vland_valid),
      .oa_vland_set      (oa_vland_set),
      .oa_vland_key      (oa_vland_key),
      .oa_vland_pair     (oa_vland_pair),
      .oa_vland_sum      (oa_vland_sum),
      .oa_vbus_valid     (oa_vbus_valid),
      .oa_vbus_set       (oa_vbus_set),
      .oa_vbus_word      (oa_vbus_word),
      .oa_vbus_group     (oa_vbus_group),
      .oa_vbus_second    (oa_vbus_second),
      .oa_grp_active     (oa_grp_active),
      .oa_grp_step       (oa_grp_step),
      .oa_grp_pbuf       (oa_grp_pbuf),
      .oa_mul_valid      (oa_mul_valid),
      .oa_mul_pbuf       (oa_mul_pbuf),
      .oa_base_valid     (oa_base_valid),
      .oa_base_zero      (oa_base_zero),
      .oa_base_first_word(oa_base_first_word),
      .oa_wr_valid       (oa_wr_valid),
      .oa_wr_group       (oa_wr_group),
      .oa_wr_bank        (oa_wr_bank),
      .oa_wr_addr        (oa_wr_addr),
      .oa_wr_par         (oa_wr_par),
      .oa_last_word      (oa_last_word),
      .oa_ck_start       (oa_ck_start),
      .oa_ck_buf         (oa_ck_buf),
      .oa_ck_set         (oa_ck_set),
      .oa_ck_sub         (oa_ck_sub),
      .oa_ck_rdbank      (oa_ck_rdbank),
      .oa_ck_first       (oa_ck_first),
      .oa_done           (oa_wr_done),
      .oa_done_tag       (oa_wr_done_tag),
      .oa_done_sub       (oa_wr_done_sub),
      .oa_done_bank      (oa_wr_done_bank),
      .oa_done_place_par (oa_wr_done_place_par),
      .oa_done_pbuf      (oa_wr_done_pbuf),
      .oa_busy           (oa_busy)
  );

  // Row drivers and alphas
  wire [ROWS*RZF_FP32_W-1:0] oa_alpha;
  wire [ROWS-1:0] oa_alpha_par;
  wire [ROWS*GROUPS*P_DRV_W-1:0] oa_drv_p;
  wire [ROWS*GROUPS*DRV_KEYS-1:0] oa_drv_par;
  wire [BUF_W-1:0] oa_ck_p_buf;
  wire [RZF_ROW_W-1:0] oa_ck_p_row;
  // Checksum operand load and sets in use, observed by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire oa_ck_load;
  wire [1:0] oa_ck_set_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [RZF_TILE_KEYS*RZF_P16_W-1:0] oa_ck_p;
  wire [RZF_FP32_W-1:0] oa_ck_alpha;

  rzf_out_pbuf #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_pbuf (
      .clk          (clk),
      .p_row        (p_row),
      .p_data       (p_data),
      .p_alpha      (p_alpha),
      .p_par        (p_par),
      .oa_fill_valid(oa_fill_valid),
      .oa_fill_buf  (oa_fill_buf),
      .oa_mul_pbuf  (oa_mul_pbuf),
      .oa_alpha     (oa_alpha),
      .oa_alpha_par (oa_alpha_par),
      .oa_grp_active(oa_grp_active),
      .oa_grp_step  (oa_grp_step),
      .oa_grp_pbuf  (oa_grp_pbuf),
      .oa_drv_p     (oa_drv_p),
      .oa_drv_par   (oa_drv_par),
      .oa_ck_buf    (oa_ck_p_buf),
      .oa_ck_row    (oa_ck_p_row),
      .oa_ck_p      (oa_ck_p),
      .oa_ck_alpha  (oa_ck_alpha)
  );

  // Column drivers
  wire [COLS*V_DRV_W-1:0] oa_drv_v;
  wire oa_ck_vset;
  wire [RZF_KV_RD_W-1:0] oa_ck_vsum;
  wire [RZF_KV_RD_W-1:0] oa_ck_vabs;
  wire oa_ck_flag;

  rzf_out_vregs #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_vregs (
      .clk           (clk),
      .v_rd_data     (v_rd_data),
      .oa_vland_valid(oa_vland_valid),
      .oa_vland_set  (oa_vland_set),
      .oa_vland_key  (oa_vland_key),
      .oa_vland_pair (oa_vland_pair),
      .oa_vland_sum  (oa_vland_sum),
      .oa_vbus_valid (oa_vbus_valid),
      .oa_vbus_set   (oa_vbus_set),
      .oa_vbus_word  (oa_vbus_word),
      .oa_vbus_group (oa_vbus_group),
      .oa_vbus_second(oa_vbus_second),
      .oa_grp_active (oa_grp_active),
      .oa_grp_step   (oa_grp_step),
      .oa_drv_v      (oa_drv_v),
      .oa_ck_set     (oa_ck_vset),
      .oa_ck_vsum    (oa_ck_vsum),
      .oa_ck_vabs    (oa_ck_vabs),
      .oa_ck_flag    (oa_ck_flag)
  );

  // Chain bases
  wire [RZF_O_WORD_W-1:0] oa_base;

  rzf_out_base u_base (
      .clk               (clk),
      .o_rd_data         (o_rd_data),
      .oa_alpha          (oa_alpha),
      .oa_base_valid     (oa_base_valid),
      .oa_base_zero      (oa_base_zero),
      .oa_base_first_word(oa_base_first_word),
      .oa_base           (oa_base)
  );

  // Chain start flags beside the driver registers
  // Each group has one copy of its flag per band of four PE rows, so that a
  // flop drives 16 PEs. The keep attribute stops synthesis from merging the
  // copies back into one flop.
  reg [BANDS*GROUPS-1:0] oa_drv_first;

  genvar band;
  genvar group;
  generate
    for (band = 0; band < BANDS; band = band + 1) begin : g_band
      for (group = 0; group < GROUPS; group = group + 1) begin : g_first
        (* keep *)
        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            oa_drv_first[GROUPS*band+group] <= 1'b0;
          end else if (eng_clear || flt_flush) begin
            oa_drv_first[GROUPS*band+group] <= 1'b0;
          end else begin
            oa_drv_first[GROUPS*band+group] <= oa_grp_active[group] &
                (oa_grp_step[STEP_W*group+1+:KEY_GROUP_W] == {KEY_GROUP_W{1'b0}});
          end
        end
      end
    end
  endgenerate

  // PE grid, where column 4 g + k is lane k of group g
  wire [ROWS*COLS*ACC_W-1:0] oa_pe_acc;

  genvar row;
  genvar col;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (col = 0; col < COLS; col = col + 1) begin : g_col
        localparam GROUP = col / LANES;
        localparam LANE = col % LANES;
        rzf_out_pe u_pe (
            .clk     (clk),
            .rst_n   (rst_n),
            .in_p    (oa_drv_p[P_DRV_W*(GROUPS*row+GROUP)+:P_DRV_W]),
            .in_v    (oa_drv_v[V_DRV_W*col+:V_DRV_W]),
            .in_first(oa_drv_first[GROUPS*(row/BAND_ROWS)+GROUP]),
            .in_base (oa_base[ACC_W*(LANES*row+LANE)+:ACC_W]),
            .out_acc (oa_pe_acc[ACC_W*(COLS*row+col)+:ACC_W])
        );
      end
    end
  endgenerate

  // O writes, one word of one group a cycle
  wire [RZF_O_WORD_W-1:0] oa_wr_word;
  localparam WORD_ROW_W = LANES * ACC_W;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_write
      wire [COLS*ACC_W-1:0] row_acc = oa_pe_acc[COLS*ACC_W*row+:COLS*ACC_W];
      reg  [WORD_ROW_W-1:0] row_word;
      always @(*) begin
        case (oa_wr_group)
          2'd0: row_word = row_acc[0*WORD_ROW_W+:WORD_ROW_W];
          2'd1: row_word = row_acc[1*WORD_ROW_W+:WORD_ROW_W];
          2'd2: row_word = row_acc[2*WORD_ROW_W+:WORD_ROW_W];
          default: row_word = row_acc[3*WORD_ROW_W+:WORD_ROW_W];
        endcase
      end
      assign oa_wr_word[WORD_ROW_W*row+:WORD_ROW_W] = row_word;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      o_wr_en <= 1'b0;
    end else if (eng_clear || flt_flush) begin
      o_wr_en <= 1'b0;
    end else begin
      o_wr_en <= oa_wr_valid;
    end
  end

  always @(posedge clk) begin
    o_wr_bank <= oa_wr_bank;
    o_wr_addr <= oa_wr_addr;
    o_wr_data <= oa_wr_word;
    o_wr_par  <= oa_wr_par;
  end

  // Checksum column and row check
  generate
    if (SAFETY) begin : g_safety
      wire oa_cx_valid;
      wire [RZF_ROW_W-1:0] oa_cx_row;
      wire oa_cx_entry;
      wire oa_cx_flag;
      wire [CA_W-1:0] oa_cx_value;
      wire oa_par_fail;

      rzf_out_parity u_parity (
          .clk           (clk),
          .rst_n         (rst_n),
          .eng_clear     (eng_clear),
          .flt_flush     (flt_flush),
          .oa_grp_active (oa_grp_active),
          .oa_grp_pbuf   (oa_grp_pbuf),
          .oa_drv_p      (oa_drv_p),
          .oa_drv_par    (oa_drv_par),
          .oa_mul_valid  (oa_mul_valid),
          .oa_mul_pbuf   (oa_mul_pbuf),
          .oa_alpha      (oa_alpha),
          .oa_alpha_par  (oa_alpha_par),
          .oa_issue_start(oa_ck_start),
          .oa_issue_buf  (oa_ck_buf),
          .oa_done_pbuf  (oa_wr_done_pbuf),
          .oa_par_fail   (oa_par_fail)
      );

      rzf_out_cksum u_cksum (
          .clk           (clk),
          .rst_n         (rst_n),
          .eng_clear     (eng_clear),
          .flt_flush     (flt_flush),
          .oa_ck_start   (oa_ck_start),
          .oa_ck_buf     (oa_ck_buf),
          .oa_ck_set     (oa_ck_set),
          .oa_ck_sub     (oa_ck_sub),
          .oa_ck_rdbank  (oa_ck_rdbank),
          .oa_ck_first   (oa_ck_first),
          .ca_rd_en      (ca_rd_en),
          .ca_rd_copy    (ca_rd_copy),
          .ca_rd_row     (ca_rd_row),
          .ca_rd_data    (ca_rd_data),
          .oa_ck_p_buf   (oa_ck_p_buf),
          .oa_ck_p_row   (oa_ck_p_row),
          .oa_ck_load    (oa_ck_load),
          .oa_ck_set_busy(oa_ck_set_busy),
          .oa_ck_p       (oa_ck_p),
          .oa_ck_alpha   (oa_ck_alpha),
          .oa_ck_vset    (oa_ck_vset),
          .oa_ck_vsum    (oa_ck_vsum),
          .oa_ck_vabs    (oa_ck_vabs),
          .oa_ck_flag    (oa_ck_flag),
          .oa_cx_valid   (oa_cx_valid),
          .oa_cx_row     (oa_cx_row),
          .oa_cx_entry   (oa_cx_entry),
          .oa_cx_flag    (oa_cx_flag),
          .oa_cx_value   (oa_cx_value)
      );

      rzf_out_check u_check (
          .clk                 (clk),
          .rst_n               (rst_n),
          .eng_clear           (eng_clear),
          .flt_flush           (flt_flush),
          .inj_chk_out         (inj_chk_out),
          .o_wr_en             (o_wr_en),
          .o_wr_word           (o_wr_addr[WORD_W-1:0]),
          .o_wr_data           (o_wr_data),
          .oa_last_word        (oa_last_word),
          .oa_wr_done          (oa_wr_done),
          .oa_wr_done_tag      (oa_wr_done_tag),
          .oa_wr_done_sub      (oa_wr_done_sub),
          .oa_wr_done_bank     (oa_wr_done_bank),
          .oa_wr_done_place_par(oa_wr_done_place_par),
          .oa_wr_done_par      (oa_par_fail),
          .oa_cx_valid         (oa_cx_valid),
          .oa_cx_row           (oa_cx_row),
          .oa_cx_entry         (oa_cx_entry),
          .oa_cx_flag          (oa_cx_flag),
          .oa_cx_value         (oa_cx_value),
          .ca_wr_en            (ca_wr_en),
          .ca_wr_copy          (ca_wr_copy),
          .ca_wr_row           (ca_wr_row),
          .ca_wr_data          (ca_wr_data),
          .ca_wr_par           (ca_wr_par),
          .oa_done             (oa_done),
          .oa_done_tag         (oa_done_tag),
          .oa_done_fail        (oa_done_fail)
      );
    end else begin : g_no_safety
      // No checksum hardware, so its inputs end here
      /* verilator lint_off UNUSEDSIGNAL */
      wire oa_unused = ^{
        inj_chk_out,
        ca_rd_data,
        oa_last_word,
        oa_ck_start,
        oa_ck_buf,
        oa_ck_set,
        oa_ck_sub,
        oa_ck_rdbank,
        oa_ck_first,
        oa_wr_done_sub,
        oa_wr_done_bank,
        oa_wr_done_place_par,
        oa_wr_done_pbuf,
        oa_mul_valid,
        oa_alpha_par,
        oa_drv_par,
        p_par,
        oa_ck_p,
        oa_ck_alpha,
        oa_ck_vsum,
        oa_ck_vabs,
        oa_ck_flag
      };
      /* verilator lint_on UNUSEDSIGNAL */

      assign ca_rd_en = 1'b0;
      assign ca_rd_copy = {RZF_O_BANK_W{1'b0}};
      assign ca_rd_row = {RZF_BROW_W{1'b0}};
      assign ca_wr_en = 1'b0;
      assign ca_wr_copy = {RZF_O_BANK_W{1'b0}};
      assign ca_wr_row = {RZF_BROW_W{1'b0}};
      assign ca_wr_data = {CA_W{1'b0}};
      assign ca_wr_par = 1'b0;
      assign oa_ck_p_buf = {BUF_W{1'b0}};
      assign oa_ck_p_row = {RZF_ROW_W{1'b0}};
      assign oa_ck_load = 1'b0;
      assign oa_ck_set_busy = 2'b00;
      assign oa_ck_vset = 1'b0;
      assign oa_done = oa_wr_done;
      assign oa_done_tag = oa_wr_done_tag;
      assign oa_done_fail = 1'b0;
    end
  endgenerate

endmodule
