// Scratchpad: 40 ECC banks (two Q buffers of four, four K/V slots of two,
// three O banks of eight) and the row-state register file. Requests are
// granted in the cycle they are made and return corrected data exactly
// RZF_SPAD_RD_LAT cycles later, two cycles in the bank and one for steering.
// A word that a Q or K/V read finds with a corrected error is written back in
// one cycle taken from that buffer, and the scrubber rewrites corrected words
// it finds in idle cycles. After reset and engine clear every bank is swept
// with zeros, so every word holds a valid codeword before it is first read.
// With the safety layer, Q and bias words carry a tag of their address in
// their check bits, written from the place the requester meant and checked
// against the address in the read pipeline, every Q read returns one parity bit per 64 corrected data bits, and a
// guard refuses O and row-state writes into regions holding committed state
// or whose place fails its parity.
module rzf_spad #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    scrub_interval,
    spad_init_busy,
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
    n_rd_en,
    n_rd_bank,
    n_rd_addr,
    n_rd_gnt,
    n_rd_data,
    rs_rd_en,
    rs_rd_copy,
    rs_rd_row,
    rs_rd_gnt,
    rs_rd_ml,
    rs_wr_en,
    rs_wr_copy,
    rs_wr_row,
    rs_wr_ml,
    rs_wr_par,
    n_rs_en,
    n_rs_copy,
    n_rs_row,
    n_rs_gnt,
    n_rs_ml,
    n_rs_ca,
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
    dw_valid,
    dw_ready,
    dw_region,
    dw_buf,
    dw_addr,
    dw_data,
    dw_tag_buf,
    dw_tag_addr,
    spad_err_single,
    spad_err_double,
    spad_err_region,
    spad_err_addr,
    spad_uncorrectable,
    spad_inj_arm,
    spad_inj_region,
    spad_inj_addr,
    spad_inj_group,
    spad_inj_mask,
    spad_inj_done,
    cmt_valid,
    cmt_sub,
    cmt_last,
    cmt_wrbank,
    cmt_bank_release,
    cmt_bank,
    spad_wr_refused,
    spad_wr_refused_bank,
    spad_wr_refused_sub,
    spad_wr_refused_par
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_prim.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Bank numbering: Q buffer u bank j is 4u + j, K/V slot s bank j is
  // 8 + 2s + j, O bank k ECC bank e is 16 + 8k + e.
  localparam BANKS = RZF_Q_BUFS * RZF_Q_BANKS + RZF_KV_BANKS + RZF_O_BANKS * RZF_O_ECC_BANKS;
  localparam DW_ADDR_W = 11;
  localparam DW_DATA_W = 2 * RZF_WORD_W;
  localparam RS_COPY_W = 2;
  localparam RS_ADDR_W = RS_COPY_W + RZF_BROW_W + 1;
  localparam RS_PORTS = 4;
  localparam ERR_COUNT_W = 6;
  localparam ERR_ADDR_W = 16;
  localparam INJ_GROUP_W = 5;
  localparam INJ_MASK_W = 32;
  localparam SCRUB_UNIT_W = 4;
  localparam SCRUB_BANK_W = 3;
  localparam SCRUB_KV_UNIT0 = RZF_Q_BUFS;
  localparam SCRUB_O_UNIT0 = SCRUB_KV_UNIT0 + RZF_KV_SLOTS;
  localparam SAFETY_ON = (RZF_HAS_SAFETY != 0);
  localparam PAR_GROUP_W = 64;
  localparam Q_PAR_W = RZF_Q_RD_W / PAR_GROUP_W;
  localparam WORD_PAR_W = RZF_WORD_W / PAR_GROUP_W;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire [31:0] scrub_interval;
  output wire spad_init_busy;

  input wire q_rd_en;
  input wire q_rd_buf;
  input wire [RZF_BANK_ADDR_W-1:0] q_rd_addr;
  output wire q_rd_gnt;
  output wire [RZF_Q_RD_W-1:0] q_rd_data;
  output wire [Q_PAR_W-1:0] q_rd_par;

  input wire k_rd_en;
  input wire [RZF_SLOT_W-1:0] k_rd_slot;
  input wire [RZF_SLOT_PAIR_W-1:0] k_rd_pair;
  output wire k_rd_gnt;
  output wire [RZF_KV_RD_W-1:0] k_rd_data;

  input wire v_rd_en;
  input wire [RZF_SLOT_W-1:0] v_rd_slot;
  input wire [RZF_SLOT_PAIR_W-1:0] v_rd_pair;
  output wire v_rd_gnt;
  output wire [RZF_KV_RD_W-1:0] v_rd_data;

  input wire o_rd_en;
  input wire [RZF_O_BANK_W-1:0] o_rd_bank;
  input wire [RZF_O_ADDR_W-1:0] o_rd_addr;
  output wire o_rd_gnt;
  output wire [RZF_O_WORD_W-1:0] o_rd_data;

  input wire o_wr_en;
  input wire [RZF_O_BANK_W-1:0] o_wr_bank;
  input wire [RZF_O_ADDR_W-1:0] o_wr_addr;
  input wire [RZF_O_WORD_W-1:0] o_wr_data;
  input wire o_wr_par;

  input wire n_rd_en;
  input wire [RZF_O_BANK_W-1:0] n_rd_bank;
  input wire [RZF_O_ADDR_W-1:0] n_rd_addr;
  output wire n_rd_gnt;
  output wire [RZF_O_WORD_W-1:0] n_rd_data;

  input wire rs_rd_en;
  input wire [RS_COPY_W-1:0] rs_rd_copy;
  input wire [RZF_BROW_W-1:0] rs_rd_row;
  output wire rs_rd_gnt;
  output wire [2*RZF_FP32_W-1:0] rs_rd_ml;
  input wire rs_wr_en;
  input wire [RS_COPY_W-1:0] rs_wr_copy;
  input wire [RZF_BROW_W-1:0] rs_wr_row;
  input wire [2*RZF_FP32_W-1:0] rs_wr_ml;
  input wire rs_wr_par;

  input wire n_rs_en;
  input wire [RS_COPY_W-1:0] n_rs_copy;
  input wire [RZF_BROW_W-1:0] n_rs_row;
  output wire n_rs_gnt;
  output wire [2*RZF_FP32_W-1:0] n_rs_ml;
  output wire [2*RZF_FP32_W-1:0] n_rs_ca;

  input wire ca_rd_en;
  input wire [RS_COPY_W-1:0] ca_rd_copy;
  input wire [RZF_BROW_W-1:0] ca_rd_row;
  output wire ca_rd_gnt;
  output wire [2*RZF_FP32_W-1:0] ca_rd_data;
  input wire ca_wr_en;
  input wire [RS_COPY_W-1:0] ca_wr_copy;
  input wire [RZF_BROW_W-1:0] ca_wr_row;
  input wire [2*RZF_FP32_W-1:0] ca_wr_data;
  input wire ca_wr_par;

  input wire dw_valid;
  output wire dw_ready;
  input wire [RZF_REGION_W-1:0] dw_region;
  input wire [RZF_SLOT_W-1:0] dw_buf;
  // The top address bit is spare in both regions.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DW_ADDR_W-1:0] dw_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DW_DATA_W-1:0] dw_data;
  input wire [RZF_SLOT_W-1:0] dw_tag_buf;
  input wire [DW_ADDR_W-1:0] dw_tag_addr;

  output wire [ERR_COUNT_W-1:0] spad_err_single;
  output wire spad_err_double;
  output wire [RZF_REGION_W-1:0] spad_err_region;
  output wire [ERR_ADDR_W-1:0] spad_err_addr;
  output wire spad_uncorrectable;

  input wire spad_inj_arm;
  input wire [RZF_REGION_W-1:0] spad_inj_region;
  // Word addresses use at most 13 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ERR_ADDR_W-1:0] spad_inj_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [INJ_GROUP_W-1:0] spad_inj_group;
  input wire [INJ_MASK_W-1:0] spad_inj_mask;
  output reg spad_inj_done;

  input wire cmt_valid;
  input wire [RZF_SUB_W-1:0] cmt_sub;
  input wire cmt_last;
  input wire [RZF_O_BANK_W-1:0] cmt_wrbank;
  input wire cmt_bank_release;
  input wire [RZF_O_BANK_W-1:0] cmt_bank;
  output wire spad_wr_refused;
  output wire [RZF_O_BANK_W-1:0] spad_wr_refused_bank;
  output wire [RZF_SUB_W-1:0] spad_wr_refused_sub;
  output wire spad_wr_refused_par;

  // Init sweep
  reg spad_init_q;
  reg [RZF_BANK_ADDR_W-1:0] spad_init_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_init_q <= 1'b1;
      spad_init_addr <= {RZF_BANK_ADDR_W{1'b0}};
    end else if (eng_clear) begin
      spad_init_q <= 1'b1;
      spad_init_addr <= {RZF_BANK_ADDR_W{1'b0}};
    end else if (spad_init_q) begin
      spad_init_addr <= spad_init_addr + 1'b1;
      if (spad_init_addr == {RZF_BANK_ADDR_W{1'b1}}) begin
        spad_init_q <= 1'b0;
      end
    end
  end

  assign spad_init_busy = spad_init_q;

  // Write-back registers
  wire wbq_valid;
  wire wbq_buf;
  wire [1:0] wbq_bank;
  wire [RZF_BANK_ADDR_W-1:0] wbq_addr;
  wire [RZF_WORD_W-1:0] wbq_data;
  wire wbk_valid;
  wire [RZF_SLOT_W-1:0] wbk_slot;
  wire wbk_bank;
  wire [RZF_BANK_ADDR_W-1:0] wbk_addr;
  wire [RZF_WORD_W-1:0] wbk_data;

  // Scrubber
  wire scrub_req;
  wire scrub_write;
  wire [SCRUB_UNIT_W-1:0] scrub_unit;
  wire [RZF_BANK_ADDR_W-1:0] scrub_addr;
  wire [SCRUB_BANK_W-1:0] scrub_bank;
  wire [RZF_WORD_W-1:0] scrub_data;
  wire scrub_gnt;
  wire scrub_write_hit;
  wire scrub_res_single;
  wire [SCRUB_BANK_W-1:0] scrub_res_bank;
  wire [RZF_WORD_W-1:0] scrub_res_data;

  wire [RZF_Q_BUFS-1:0] scrub_q;
  wire [RZF_KV_SLOTS-1:0] scrub_kv;
  wire [RZF_O_BANKS-1:0] scrub_o;

  // Arbitration
  wire wbq_fire;
  wire wbk_fire;
  wire [RZF_Q_BUFS-1:0] q_sel_wb;
  wire [RZF_Q_BUFS-1:0] q_sel_rd;
  wire [RZF_Q_BUFS-1:0] q_sel_dma;
  wire [RZF_Q_BUFS-1:0] q_sel_scrub;
  wire [RZF_KV_SLOTS-1:0] kv_sel_wb;
  wire [RZF_KV_SLOTS-1:0] kv_sel_k;
  wire [RZF_KV_SLOTS-1:0] kv_sel_v;
  wire [RZF_KV_SLOTS-1:0] kv_sel_dma;
  wire [RZF_KV_SLOTS-1:0] kv_sel_scrub;
  wire [RZF_O_BANKS-1:0] o_sel_wr;
  wire [RZF_O_BANKS-1:0] o_sel_rd;
  wire [RZF_O_BANKS-1:0] o_sel_n;
  wire [RZF_O_BANKS-1:0] o_sel_scrub;

  rzf_spad_arb u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .eng_clear   (eng_clear),
      .init_busy   (spad_init_q),
      .q_rd_en     (q_rd_en),
      .q_rd_buf    (q_rd_buf),
      .k_rd_en     (k_rd_en),
      .k_rd_slot   (k_rd_slot),
      .v_rd_en     (v_rd_en),
      .v_rd_slot   (v_rd_slot),
      .o_rd_en     (o_rd_en),
      .o_rd_bank   (o_rd_bank),
      .o_wr_en     (o_wr_en),
      .o_wr_bank   (o_wr_bank),
      .n_rd_en     (n_rd_en),
      .n_rd_bank   (n_rd_bank),
      .dw_valid    (dw_valid),
      .dw_region   (dw_region),
      .dw_buf      (dw_buf),
      .wbq_valid   (wbq_valid),
      .wbq_buf     (wbq_buf),
      .wbk_valid   (wbk_valid),
      .wbk_slot    (wbk_slot),
      .scrub_q     (scrub_q),
      .scrub_kv    (scrub_kv),
      .scrub_o     (scrub_o),
      .q_rd_gnt    (q_rd_gnt),
      .k_rd_gnt    (k_rd_gnt),
      .v_rd_gnt    (v_rd_gnt),
      .o_rd_gnt    (o_rd_gnt),
      .n_rd_gnt    (n_rd_gnt),
      .dw_ready    (dw_ready),
      .wbq_fire    (wbq_fire),
      .wbk_fire    (wbk_fire),
      .scrub_gnt   (scrub_gnt),
      .q_sel_wb    (q_sel_wb),
      .q_sel_rd    (q_sel_rd),
      .q_sel_dma   (q_sel_dma),
      .q_sel_scrub (q_sel_scrub),
      .kv_sel_wb   (kv_sel_wb),
      .kv_sel_k    (kv_sel_k),
      .kv_sel_v    (kv_sel_v),
      .kv_sel_dma  (kv_sel_dma),
      .kv_sel_scrub(kv_sel_scrub),
      .o_sel_wr    (o_sel_wr),
      .o_sel_rd    (o_sel_rd),
      .o_sel_n     (o_sel_n),
      .o_sel_scrub (o_sel_scrub)
  );

  // Write guard
  wire guard_o_refuse;
  wire guard_ml_refuse;
  wire guard_ca_refuse;

  generate
    if (SAFETY_ON) begin : g_guard
      rzf_spad_guard u_guard (
          .clk                 (clk),
          .rst_n               (rst_n),
          .eng_clear           (eng_clear),
          .cmt_valid           (cmt_valid),
          .cmt_sub             (cmt_sub),
          .cmt_last            (cmt_last),
          .cmt_wrbank          (cmt_wrbank),
          .cmt_bank_release    (cmt_bank_release),
          .cmt_bank            (cmt_bank),
          .o_wr_en             (o_wr_en),
          .o_wr_bank           (o_wr_bank),
          .o_wr_sub            (o_wr_addr[RZF_O_ADDR_W-1-:RZF_SUB_W]),
          .o_wr_par            (o_wr_par),
          .ml_wr_en            (rs_wr_en),
          .ml_wr_copy          (rs_wr_copy),
          .ml_wr_row           (rs_wr_row),
          .ml_wr_par           (rs_wr_par),
          .ca_wr_en            (ca_wr_en),
          .ca_wr_copy          (ca_wr_copy),
          .ca_wr_sub           (ca_wr_row[RZF_BROW_W-1-:RZF_SUB_W]),
          .ca_wr_par           (ca_wr_par),
          .o_wr_refuse         (guard_o_refuse),
          .ml_wr_refuse        (guard_ml_refuse),
          .ca_wr_refuse        (guard_ca_refuse),
          .spad_wr_refused     (spad_wr_refused),
          .spad_wr_refused_bank(spad_wr_refused_bank),
          .spad_wr_refused_sub (spad_wr_refused_sub),
          .spad_wr_refused_par (spad_wr_refused_par)
      );
    end else begin : g_no_guard
      assign guard_o_refuse = 1'b0;
      assign guard_ml_refuse = 1'b0;
      assign guard_ca_refuse = 1'b0;
      assign spad_wr_refused = 1'b0;
      assign spad_wr_refused_bank = {RZF_O_BANK_W{1'b0}};
      assign spad_wr_refused_sub = {RZF_SUB_W{1'b0}};
      assign spad_wr_refused_par = 1'b0;

      // Commit and parity inputs of an absent guard
      /* verilator lint_off UNUSEDSIGNAL */
      wire guard_unused = cmt_valid | (|cmt_sub) | cmt_last | (|cmt_wrbank) | cmt_bank_release |
          (|cmt_bank) | o_wr_par | rs_wr_par | ca_wr_par;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // A refused O write keeps its arbitration slot, so the bank stays idle in
  // that cycle.
  wire [RZF_O_BANKS-1:0] o_sel_write = o_sel_wr & {RZF_O_BANKS{~guard_o_refuse}};
  wire rs_ml_write = rs_wr_en & ~guard_ml_refuse;
  wire rs_ca_write = ca_wr_en & ~guard_ca_refuse;

  // Place of the Q, K and V reads in cycle 1, for the banks' check and the
  // return path
  reg q_buf_s1;
  reg [RZF_BANK_ADDR_W-1:0] q_addr_s1;
  reg [RZF_SLOT_W-1:0] k_slot_s1;
  reg [RZF_SLOT_PAIR_W-1:0] k_addr_s1;
  reg [RZF_SLOT_W-1:0] v_slot_s1;
  reg [RZF_SLOT_PAIR_W-1:0] v_addr_s1;

  always @(posedge clk) begin
    q_buf_s1  <= q_rd_buf;
    q_addr_s1 <= q_rd_addr;
    k_slot_s1 <= k_rd_slot;
    k_addr_s1 <= k_rd_pair;
    v_slot_s1 <= v_rd_slot;
    v_addr_s1 <= v_rd_pair;
  end

  // Banks
  wire [RZF_Q_BUFS-1:0] q_write_any;
  wire [RZF_Q_BUFS*RZF_BANK_ADDR_W-1:0] q_write_addr_a;
  wire [RZF_Q_BUFS*RZF_BANK_ADDR_W-1:0] q_write_addr_b;
  wire [RZF_KV_SLOTS-1:0] kv_write_any;
  wire [RZF_KV_SLOTS*RZF_BANK_ADDR_W-1:0] kv_write_addr;
  wire [RZF_O_BANKS-1:0] o_write_any;
  wire [RZF_O_BANKS*RZF_BANK_ADDR_W-1:0] o_write_addr;
  wire [BANKS*RZF_WORD_W-1:0] bank_rdata;
  wire [RZF_Q_BUFS*RZF_Q_BANKS*WORD_PAR_W-1:0] bank_rpar;
  wire [BANKS-1:0] bank_single;
  wire [BANKS-1:0] bank_double;
  wire [BANKS*RZF_BANK_ADDR_W-1:0] bank_addr_s2;
  wire [RZF_Q_BUFS*RZF_Q_BANKS-1:0] q_steer_double;
  wire inj_bank_hit;
  wire inj_rs_hit;
  reg spad_inj_taken;
  wire inj_armed = spad_inj_arm & ~spad_inj_taken & ~spad_init_q;

  rzf_spad_banks #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_banks (
      .clk           (clk),
      .rst_n         (rst_n),
      .init_busy     (spad_init_q),
      .init_addr     (spad_init_addr),
      .q_sel_wb      (q_sel_wb),
      .q_sel_rd      (q_sel_rd),
      .q_sel_dma     (q_sel_dma),
      .q_sel_scrub   (q_sel_scrub),
      .kv_sel_wb     (kv_sel_wb),
      .kv_sel_k      (kv_sel_k),
      .kv_sel_v      (kv_sel_v),
      .kv_sel_dma    (kv_sel_dma),
      .kv_sel_scrub  (kv_sel_scrub),
      .o_sel_wr      (o_sel_write),
      .o_sel_rd      (o_sel_rd),
      .o_sel_n       (o_sel_n),
      .o_sel_scrub   (o_sel_scrub),
      .q_rd_addr     (q_rd_addr),
      .k_rd_pair     (k_rd_pair),
      .v_rd_pair     (v_rd_pair),
      .o_rd_addr     (o_rd_addr),
      .o_wr_addr     (o_wr_addr),
      .o_wr_data     (o_wr_data),
      .n_rd_addr     (n_rd_addr),
      .q_buf_s1      (q_buf_s1),
      .q_addr_s1     (q_addr_s1),
      .k_slot_s1     (k_slot_s1),
      .k_addr_s1     (k_addr_s1),
      .v_slot_s1     (v_slot_s1),
      .v_addr_s1     (v_addr_s1),
      .dw_addr       (dw_addr),
      .dw_data       (dw_data),
      .dw_tag_buf    (dw_tag_buf),
      .dw_tag_addr   (dw_tag_addr),
      .wbq_buf       (wbq_buf),
      .wbq_bank      (wbq_bank),
      .wbq_addr      (wbq_addr),
      .wbq_data      (wbq_data),
      .wbk_slot      (wbk_slot),
      .wbk_bank      (wbk_bank),
      .wbk_addr      (wbk_addr),
      .wbk_data      (wbk_data),
      .scrub_write   (scrub_write),
      .scrub_bank    (scrub_bank),
      .scrub_addr    (scrub_addr),
      .scrub_data    (scrub_data),
      .inj_armed     (inj_armed),
      .inj_region    (spad_inj_region),
      .inj_addr      (spad_inj_addr),
      .inj_group     (spad_inj_group),
      .inj_mask      (spad_inj_mask),
      .inj_bank_hit  (inj_bank_hit),
      .q_write_any   (q_write_any),
      .q_write_addr_a(q_write_addr_a),
      .q_write_addr_b(q_write_addr_b),
      .kv_write_any  (kv_write_any),
      .kv_write_addr (kv_write_addr),
      .o_write_any   (o_write_any),
      .o_write_addr  (o_write_addr),
      .bank_rdata    (bank_rdata),
      .bank_rpar     (bank_rpar),
      .bank_single   (bank_single),
      .bank_double   (bank_double),
      .bank_addr_s2  (bank_addr_s2)
  );

  // Injection into the row-state file, and the end of an injection
  wire [SECDED_CODE_BITS-1:0] inj_rs_flip;

  assign inj_rs_flip[SECDED_DATA_BITS-1:0] =
      (spad_inj_group == 5'd0) ? {{INJ_MASK_W{1'b0}}, spad_inj_mask} :
      (spad_inj_group == 5'd1) ? {spad_inj_mask, {INJ_MASK_W{1'b0}}} : {SECDED_DATA_BITS{1'b0}};
  assign inj_rs_flip[SECDED_CODE_BITS-1:SECDED_DATA_BITS] =
      (spad_inj_group == 5'd2) ? spad_inj_mask[SECDED_CHECK_BITS-1:0] : {SECDED_CHECK_BITS{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_inj_taken <= 1'b0;
      spad_inj_done  <= 1'b0;
    end else begin
      spad_inj_taken <= spad_inj_arm & (spad_inj_taken | inj_bank_hit | inj_rs_hit);
      spad_inj_done  <= inj_bank_hit | inj_rs_hit;
    end
  end

  genvar unit;

  // Read return, write-back capture and scrub results
  wire scrub_res_valid;

  rzf_spad_rdpath #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_rdpath (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_clear       (eng_clear),
      .init_busy       (spad_init_q),
      .q_rd_gnt        (q_rd_gnt),
      .q_rd_data       (q_rd_data),
      .q_rd_par        (q_rd_par),
      .k_rd_gnt        (k_rd_gnt),
      .k_rd_data       (k_rd_data),
      .v_rd_gnt        (v_rd_gnt),
      .v_rd_data       (v_rd_data),
      .o_rd_gnt        (o_rd_gnt),
      .o_rd_bank       (o_rd_bank),
      .o_rd_data       (o_rd_data),
      .n_rd_gnt        (n_rd_gnt),
      .n_rd_bank       (n_rd_bank),
      .n_rd_data       (n_rd_data),
      .q_buf_s1        (q_buf_s1),
      .q_addr_s1       (q_addr_s1),
      .k_slot_s1       (k_slot_s1),
      .k_addr_s1       (k_addr_s1),
      .v_slot_s1       (v_slot_s1),
      .v_addr_s1       (v_addr_s1),
      .q_steer_double  (q_steer_double),
      .q_write_any     (q_write_any),
      .q_write_addr_a  (q_write_addr_a),
      .q_write_addr_b  (q_write_addr_b),
      .kv_write_any    (kv_write_any),
      .kv_write_addr   (kv_write_addr),
      .o_write_any     (o_write_any),
      .o_write_addr    (o_write_addr),
      .bank_rdata      (bank_rdata),
      .bank_rpar       (bank_rpar),
      .bank_single     (bank_single),
      .wbq_fire        (wbq_fire),
      .wbq_valid       (wbq_valid),
      .wbq_buf         (wbq_buf),
      .wbq_bank        (wbq_bank),
      .wbq_addr        (wbq_addr),
      .wbq_data        (wbq_data),
      .wbk_fire        (wbk_fire),
      .wbk_valid       (wbk_valid),
      .wbk_slot        (wbk_slot),
      .wbk_bank        (wbk_bank),
      .wbk_addr        (wbk_addr),
      .wbk_data        (wbk_data),
      .scrub_gnt       (scrub_gnt),
      .scrub_write     (scrub_write),
      .scrub_unit      (scrub_unit),
      .scrub_addr      (scrub_addr),
      .scrub_write_hit (scrub_write_hit),
      .scrub_res_valid (scrub_res_valid),
      .scrub_res_single(scrub_res_single),
      .scrub_res_bank  (scrub_res_bank),
      .scrub_res_data  (scrub_res_data)
  );

  // Scrub requests and results
  assign scrub_q[0] = scrub_req & (scrub_unit == 4'd0);
  assign scrub_q[1] = scrub_req & (scrub_unit == 4'd1);

  generate
    for (unit = 0; unit < RZF_KV_SLOTS; unit = unit + 1) begin : g_scrub_kv
      localparam [SCRUB_UNIT_W-1:0] UNIT = SCRUB_KV_UNIT0 + unit;
      assign scrub_kv[unit] = scrub_req & (scrub_unit == UNIT);
    end

    for (unit = 0; unit < RZF_O_BANKS; unit = unit + 1) begin : g_scrub_o
      localparam [SCRUB_UNIT_W-1:0] UNIT = SCRUB_O_UNIT0 + unit;
      assign scrub_o[unit] = scrub_req & (scrub_unit == UNIT);
    end
  endgenerate


  rzf_spad_scrub u_scrub (
      .clk       (clk),
      .rst_n     (rst_n),
      .eng_clear (eng_clear),
      .init_busy (spad_init_q),
      .interval  (scrub_interval),
      .req_valid (scrub_req),
      .req_write (scrub_write),
      .req_unit  (scrub_unit),
      .req_addr  (scrub_addr),
      .req_bank  (scrub_bank),
      .req_data  (scrub_data),
      .gnt       (scrub_gnt),
      .write_hit (scrub_write_hit),
      .res_valid (scrub_res_valid),
      .res_single(scrub_res_single),
      .res_bank  (scrub_res_bank),
      .res_data  (scrub_res_data)
  );

  // Row-state file
  wire [RS_PORTS-1:0] rs_err_valid;
  wire [RS_PORTS-1:0] rs_err_single;
  wire [RS_PORTS-1:0] rs_err_double;
  wire [RS_PORTS*RS_ADDR_W-1:0] rs_err_addr;

  rzf_spad_rs u_rs (
      .clk       (clk),
      .rst_n     (rst_n),
      .eng_clear (eng_clear),
      .ml_rd_en  (rs_rd_en),
      .ml_rd_copy(rs_rd_copy),
      .ml_rd_row (rs_rd_row),
      .ml_rd_data(rs_rd_ml),
      .st_rd_en  (n_rs_en),
      .st_rd_copy(n_rs_copy),
      .st_rd_row (n_rs_row),
      .st_rd_data(n_rs_ml),
      .sc_rd_en  (n_rs_en & SAFETY_ON),
      .sc_rd_data(n_rs_ca),
      .ca_rd_en  (ca_rd_en),
      .ca_rd_copy(ca_rd_copy),
      .ca_rd_row (ca_rd_row),
      .ca_rd_data(ca_rd_data),
      .ml_wr_en  (rs_ml_write),
      .ml_wr_copy(rs_wr_copy),
      .ml_wr_row (rs_wr_row),
      .ml_wr_data(rs_wr_ml),
      .ca_wr_en  (rs_ca_write),
      .ca_wr_copy(ca_wr_copy),
      .ca_wr_row (ca_wr_row),
      .ca_wr_data(ca_wr_data),
      .inj_valid (inj_armed & (spad_inj_region == RZF_REGION_RS)),
      .inj_copy  (spad_inj_addr[RZF_BROW_W+1+:RS_COPY_W]),
      .inj_row   (spad_inj_addr[1+:RZF_BROW_W]),
      .inj_half  (spad_inj_addr[0]),
      .inj_flip  (inj_rs_flip),
      .inj_hit   (inj_rs_hit),
      .err_valid (rs_err_valid),
      .err_single(rs_err_single),
      .err_double(rs_err_double),
      .err_addr  (rs_err_addr)
  );

  assign rs_rd_gnt = rs_rd_en;
  assign n_rs_gnt  = n_rs_en;
  assign ca_rd_gnt = ca_rd_en;

  // Error report, with a Q read whose place failed its parity on the way to
  // the steering as uncorrectable on the banks of its buffer
  localparam Q_STEER_W = RZF_Q_BUFS * RZF_Q_BANKS;
  wire [BANKS-1:0] report_double = bank_double | {{(BANKS - Q_STEER_W) {1'b0}}, q_steer_double};
  wire [BANKS-1:0] report_single = bank_single & ~report_double;

  rzf_spad_err u_err (
      .clk               (clk),
      .rst_n             (rst_n),
      .bank_single       (report_single),
      .bank_double       (report_double),
      .bank_addr_s2      (bank_addr_s2),
      .rs_err_valid      (rs_err_valid),
      .rs_err_single     (rs_err_single),
      .rs_err_double     (rs_err_double),
      .rs_err_addr       (rs_err_addr),
      .spad_err_single   (spad_err_single),
      .spad_err_double   (spad_err_double),
      .spad_err_region   (spad_err_region),
      .spad_err_addr     (spad_err_addr),
      .spad_uncorrectable(spad_uncorrectable)
  );

endmodule
