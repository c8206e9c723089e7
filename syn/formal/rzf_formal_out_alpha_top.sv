// Control, P buffer and checksum column of rzf_out_array with the safety
// layer, connected as in the array. The PE array, the column drivers, the row
// check and the parity check are left out, because none of them drives these
// three. Keep the connections in step with rzf_out_array.
module rzf_formal_out_alpha_top (
    clk,
    rst_n,
    eng_clear,
    flt_flush,
    job_start,
    job_desc,
    vtile_valid,
    vtile_slot,
    vtile_opset,
    p_valid,
    p_row,
    p_alpha,
    p_cmd,
    p_par,
    p_wr_par,
    v_rd_gnt,
    o_rd_gnt,
    ca_rd_data,
    oa_ck_vsum,
    oa_ck_vabs,
    oa_ck_flag
);
  localparam RZF_HAS_SAFETY = 1;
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
  input wire job_start;
  input wire [RZF_DESC_W-1:0] job_desc;
  input wire vtile_valid;
  input wire [RZF_SLOT_W-1:0] vtile_slot;
  input wire vtile_opset;
  input wire p_valid;
  input wire [RZF_ROW_W-1:0] p_row;
  input wire [RZF_FP32_W-1:0] p_alpha;
  input wire [RZF_CMD_W-1:0] p_cmd;
  input wire [PAR_W-1:0] p_par;
  input wire p_wr_par;
  input wire v_rd_gnt;
  input wire o_rd_gnt;
  input wire [CA_W-1:0] ca_rd_data;
  input wire [RZF_KV_RD_W-1:0] oa_ck_vsum;
  input wire [RZF_KV_RD_W-1:0] oa_ck_vabs;
  input wire oa_ck_flag;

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
  wire [ROWS*RZF_FP32_W-1:0] oa_alpha;
  wire [ROWS-1:0] oa_alpha_par;
  wire [ROWS*GROUPS*P_DRV_W-1:0] oa_drv_p;
  wire [ROWS*GROUPS*DRV_KEYS-1:0] oa_drv_par;
  wire [BUF_W-1:0] oa_ck_p_buf;
  wire [RZF_ROW_W-1:0] oa_ck_p_row;
  wire oa_ck_load;
  wire [1:0] oa_ck_set_busy;
  wire [RZF_TILE_KEYS*RZF_P16_W-1:0] oa_ck_p;
  wire [RZF_FP32_W-1:0] oa_ck_alpha;
  wire vtile_ready;
  wire p_ready;
  wire v_rd_en;
  wire [RZF_SLOT_W-1:0] v_rd_slot;
  wire [RZF_SLOT_PAIR_W-1:0] v_rd_pair;
  wire o_rd_en;
  wire [RZF_O_BANK_W-1:0] o_rd_bank;
  wire [RZF_O_ADDR_W-1:0] o_rd_addr;
  wire oa_busy;
  wire ca_rd_en;
  wire [RZF_O_BANK_W-1:0] ca_rd_copy;
  wire [RZF_BROW_W-1:0] ca_rd_row;
  wire oa_cx_valid;
  wire [RZF_ROW_W-1:0] oa_cx_row;
  wire oa_cx_entry;
  wire oa_cx_flag;
  wire [CA_W-1:0] oa_cx_value;
  wire oa_ck_vset;

  wire [RZF_TILE_KEYS*RZF_P16_W-1:0] p_data = {RZF_TILE_KEYS * RZF_P16_W{1'b0}};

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

endmodule
