// Score array, computing S = Q_s K_t^T for one 16-row sub-block against one
// 16-key tile per slice. Row drivers broadcast four Q elements of each row and
// column drivers four K elements of each key every cycle to a 16 x 16 grid of
// PEs, so a slice takes d/4 cycles. Both partial sums of every PE go to a
// double-buffered score buffer, which drains one row of 16 FP32 scores a cycle
// to the softmax.
module rzf_score_array (
    clk,
    rst_n,
    eng_clear,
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

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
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
  output wire sa_busy;

  wire sa_land_valid;
  wire sa_land_buf;
  wire [GROUP_W-1:0] sa_land_group;
  wire sa_kland_valid;
  wire sa_kland_set;
  wire [KEY_W-1:0] sa_kland_key;
  wire [KPAIR_W-1:0] sa_kland_pair;
  wire sa_fc_valid;
  wire sa_fc_first;
  wire sa_fc_buf;
  wire [STEP_W-1:0] sa_fc_step;
  wire sa_fc_set;
  wire [ELEM_GROUP_W-1:0] sa_fc_group;
  wire [BANKS-1:0] sa_bank_free;
  wire sa_alloc_valid;
  wire sa_alloc_bank;
  wire [RZF_CMD_W-1:0] sa_alloc_cmd;
  wire sa_cap_first;
  wire sa_cap_second;
  wire sa_cap_bank;

  rzf_score_ctrl u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .eng_clear     (eng_clear),
      .job_desc      (job_desc),
      .slc_valid     (slc_valid),
      .slc_ready     (slc_ready),
      .slc_cmd       (slc_cmd),
      .ktile_valid   (ktile_valid),
      .ktile_ready   (ktile_ready),
      .ktile_slot    (ktile_slot),
      .ktile_opset   (ktile_opset),
      .q_rd_en       (q_rd_en),
      .q_rd_buf      (q_rd_buf),
      .q_rd_addr     (q_rd_addr),
      .q_rd_gnt      (q_rd_gnt),
      .k_rd_en       (k_rd_en),
      .k_rd_slot     (k_rd_slot),
      .k_rd_pair     (k_rd_pair),
      .k_rd_gnt      (k_rd_gnt),
      .sa_land_valid (sa_land_valid),
      .sa_land_buf   (sa_land_buf),
      .sa_land_group (sa_land_group),
      .sa_kland_valid(sa_kland_valid),
      .sa_kland_set  (sa_kland_set),
      .sa_kland_key  (sa_kland_key),
      .sa_kland_pair (sa_kland_pair),
      .sa_fc_valid   (sa_fc_valid),
      .sa_fc_first   (sa_fc_first),
      .sa_fc_buf     (sa_fc_buf),
      .sa_fc_step    (sa_fc_step),
      .sa_fc_set     (sa_fc_set),
      .sa_fc_group   (sa_fc_group),
      .sa_bank_free  (sa_bank_free),
      .sa_alloc_valid(sa_alloc_valid),
      .sa_alloc_bank (sa_alloc_bank),
      .sa_alloc_cmd  (sa_alloc_cmd),
      .sa_cap_first  (sa_cap_first),
      .sa_cap_second (sa_cap_second),
      .sa_cap_bank   (sa_cap_bank)
  );

  // Row and column drivers
  wire [ROWS*FEED_W-1:0] sa_row_q;
  wire [KEYS*FEED_W-1:0] sa_col_k;

  rzf_score_stage u_stage (
      .clk          (clk),
      .q_rd_data    (q_rd_data),
      .sa_land_valid(sa_land_valid),
      .sa_land_buf  (sa_land_buf),
      .sa_land_group(sa_land_group),
      .sa_fc_valid  (sa_fc_valid),
      .sa_fc_buf    (sa_fc_buf),
      .sa_fc_step   (sa_fc_step),
      .sa_row_q     (sa_row_q)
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

  // Slot flags beside the driver registers
  reg sa_pe_valid;
  reg sa_pe_first;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_pe_valid <= 1'b0;
      sa_pe_first <= 1'b0;
    end else if (eng_clear) begin
      sa_pe_valid <= 1'b0;
      sa_pe_first <= 1'b0;
    end else begin
      sa_pe_valid <= sa_fc_valid;
      sa_pe_first <= sa_fc_valid & sa_fc_first;
    end
  end

  assign sa_busy = sa_pe_valid;

  // PE grid
  wire [ROWS*KEYS*ACC_W-1:0] sa_pe_acc;

  genvar row;
  genvar key;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (key = 0; key < KEYS; key = key + 1) begin : g_key
        rzf_score_pe u_pe (
            .clk     (clk),
            .in_q    (sa_row_q[FEED_W*row+:FEED_W]),
            .in_k    (sa_col_k[FEED_W*key+:FEED_W]),
            .in_valid(sa_pe_valid),
            .in_first(sa_pe_first),
            .out_acc (sa_pe_acc[ACC_W*(KEYS*row+key)+:ACC_W])
        );
      end
    end
  endgenerate

  rzf_score_drain u_drain (
      .clk           (clk),
      .rst_n         (rst_n),
      .eng_clear     (eng_clear),
      .sa_pe_acc     (sa_pe_acc),
      .sa_cap_first  (sa_cap_first),
      .sa_cap_second (sa_cap_second),
      .sa_cap_bank   (sa_cap_bank),
      .sa_alloc_valid(sa_alloc_valid),
      .sa_alloc_bank (sa_alloc_bank),
      .sa_alloc_cmd  (sa_alloc_cmd),
      .sa_bank_free  (sa_bank_free),
      .sc_valid      (sc_valid),
      .sc_ready      (sc_ready),
      .sc_row        (sc_row),
      .sc_data       (sc_data),
      .sc_cmd        (sc_cmd)
  );

endmodule
