// Per-buffer arbitration of the scratchpad. Every Q buffer, K/V slot and O
// bank does one operation per cycle, picked in the order write-back, arrays,
// DMA write, normalizer read, scrub. A write-back only takes a cycle that
// follows a cycle in which nobody was refused, so an array waits at most one
// cycle for it, and K and V reads of one slot take turns.
module rzf_spad_arb (
    clk,
    rst_n,
    eng_clear,
    init_busy,
    q_rd_en,
    q_rd_buf,
    k_rd_en,
    k_rd_slot,
    v_rd_en,
    v_rd_slot,
    o_rd_en,
    o_rd_bank,
    o_wr_en,
    o_wr_bank,
    n_rd_en,
    n_rd_bank,
    dw_valid,
    dw_region,
    dw_buf,
    wbq_valid,
    wbq_buf,
    wbk_valid,
    wbk_slot,
    scrub_q,
    scrub_kv,
    scrub_o,
    q_rd_gnt,
    k_rd_gnt,
    v_rd_gnt,
    o_rd_gnt,
    n_rd_gnt,
    dw_ready,
    wbq_fire,
    wbk_fire,
    scrub_gnt,
    q_sel_wb,
    q_sel_rd,
    q_sel_dma,
    q_sel_scrub,
    kv_sel_wb,
    kv_sel_k,
    kv_sel_v,
    kv_sel_dma,
    kv_sel_scrub,
    o_sel_wr,
    o_sel_rd,
    o_sel_n,
    o_sel_scrub
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire init_busy;
  input wire q_rd_en;
  input wire q_rd_buf;
  input wire k_rd_en;
  input wire [RZF_SLOT_W-1:0] k_rd_slot;
  input wire v_rd_en;
  input wire [RZF_SLOT_W-1:0] v_rd_slot;
  input wire o_rd_en;
  input wire [RZF_O_BANK_W-1:0] o_rd_bank;
  input wire o_wr_en;
  input wire [RZF_O_BANK_W-1:0] o_wr_bank;
  input wire n_rd_en;
  input wire [RZF_O_BANK_W-1:0] n_rd_bank;
  input wire dw_valid;
  input wire [RZF_REGION_W-1:0] dw_region;
  input wire [RZF_SLOT_W-1:0] dw_buf;
  input wire wbq_valid;
  input wire wbq_buf;
  input wire wbk_valid;
  input wire [RZF_SLOT_W-1:0] wbk_slot;
  input wire [RZF_Q_BUFS-1:0] scrub_q;
  input wire [RZF_KV_SLOTS-1:0] scrub_kv;
  input wire [RZF_O_BANKS-1:0] scrub_o;
  output wire q_rd_gnt;
  output wire k_rd_gnt;
  output wire v_rd_gnt;
  output wire o_rd_gnt;
  output wire n_rd_gnt;
  output wire dw_ready;
  output wire wbq_fire;
  output wire wbk_fire;
  output wire scrub_gnt;
  output wire [RZF_Q_BUFS-1:0] q_sel_wb;
  output wire [RZF_Q_BUFS-1:0] q_sel_rd;
  output wire [RZF_Q_BUFS-1:0] q_sel_dma;
  output wire [RZF_Q_BUFS-1:0] q_sel_scrub;
  output wire [RZF_KV_SLOTS-1:0] kv_sel_wb;
  output wire [RZF_KV_SLOTS-1:0] kv_sel_k;
  output wire [RZF_KV_SLOTS-1:0] kv_sel_v;
  output wire [RZF_KV_SLOTS-1:0] kv_sel_dma;
  output wire [RZF_KV_SLOTS-1:0] kv_sel_scrub;
  output wire [RZF_O_BANKS-1:0] o_sel_wr;
  output wire [RZF_O_BANKS-1:0] o_sel_rd;
  output wire [RZF_O_BANKS-1:0] o_sel_n;
  output wire [RZF_O_BANKS-1:0] o_sel_scrub;

  wire arb_free = ~init_busy;

  reg [RZF_Q_BUFS-1:0] arb_q_refused_s1;
  reg [RZF_KV_SLOTS-1:0] arb_kv_refused_s1;
  reg arb_kv_prefer_v;

  wire [RZF_Q_BUFS-1:0] arb_q_refused;
  wire [RZF_KV_SLOTS-1:0] arb_kv_refused;
  wire [RZF_KV_SLOTS-1:0] arb_kv_conflict;

  // Q buffers
  genvar unit;
  generate
    for (unit = 0; unit < RZF_Q_BUFS; unit = unit + 1) begin : g_q
      localparam [RZF_SLOT_W-1:0] BUF = unit;
      wire array_hit = q_rd_en & (q_rd_buf == BUF[0]);
      wire dma_hit = dw_valid & (dw_region == RZF_REGION_Q) & (dw_buf == BUF);
      wire wb_hit = wbq_valid & (wbq_buf == BUF[0]) & ~arb_q_refused_s1[unit];

      assign q_sel_wb[unit] = arb_free & wb_hit;
      assign q_sel_rd[unit] = arb_free & ~wb_hit & array_hit;
      assign q_sel_dma[unit] = arb_free & ~wb_hit & ~array_hit & dma_hit;
      assign q_sel_scrub[unit] = arb_free & ~wb_hit & ~array_hit & ~dma_hit & scrub_q[unit];
      assign arb_q_refused[unit] = (array_hit & ~q_sel_rd[unit]) | (dma_hit & ~q_sel_dma[unit]);
    end
  endgenerate

  // K/V slots
  generate
    for (unit = 0; unit < RZF_KV_SLOTS; unit = unit + 1) begin : g_kv
      localparam [RZF_SLOT_W-1:0] SLOT = unit;
      wire k_hit = k_rd_en & (k_rd_slot == SLOT);
      wire v_hit = v_rd_en & (v_rd_slot == SLOT);
      wire k_wins = k_hit & (~v_hit | ~arb_kv_prefer_v);
      wire dma_hit = dw_valid & (dw_region == RZF_REGION_KV) & (dw_buf == SLOT);
      wire wb_hit = wbk_valid & (wbk_slot == SLOT) & ~arb_kv_refused_s1[unit];

      assign kv_sel_wb[unit] = arb_free & wb_hit;
      assign kv_sel_k[unit] = arb_free & ~wb_hit & k_wins;
      assign kv_sel_v[unit] = arb_free & ~wb_hit & v_hit & ~k_wins;
      assign kv_sel_dma[unit] = arb_free & ~wb_hit & ~k_hit & ~v_hit & dma_hit;
      assign kv_sel_scrub[unit] = arb_free & ~wb_hit & ~k_hit & ~v_hit & ~dma_hit & scrub_kv[unit];
      assign arb_kv_conflict[unit] = arb_free & ~wb_hit & k_hit & v_hit;
      assign arb_kv_refused[unit] = (k_hit & ~kv_sel_k[unit]) | (v_hit & ~kv_sel_v[unit]) |
          (dma_hit & ~kv_sel_dma[unit]);
    end
  endgenerate

  // O banks
  generate
    for (unit = 0; unit < RZF_O_BANKS; unit = unit + 1) begin : g_o
      localparam [RZF_O_BANK_W-1:0] BANK = unit;
      wire wr_hit = o_wr_en & (o_wr_bank == BANK);
      wire rd_hit = o_rd_en & (o_rd_bank == BANK);
      wire n_hit = n_rd_en & (n_rd_bank == BANK);

      assign o_sel_wr[unit] = arb_free & wr_hit;
      assign o_sel_rd[unit] = arb_free & ~wr_hit & rd_hit;
      assign o_sel_n[unit] = arb_free & ~wr_hit & ~rd_hit & n_hit;
      assign o_sel_scrub[unit] = arb_free & ~wr_hit & ~rd_hit & ~n_hit & scrub_o[unit];
    end
  endgenerate

  // Refusal history and K/V turn
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_q_refused_s1  <= {RZF_Q_BUFS{1'b0}};
      arb_kv_refused_s1 <= {RZF_KV_SLOTS{1'b0}};
      arb_kv_prefer_v   <= 1'b0;
    end else if (eng_clear) begin
      arb_q_refused_s1  <= {RZF_Q_BUFS{1'b0}};
      arb_kv_refused_s1 <= {RZF_KV_SLOTS{1'b0}};
      arb_kv_prefer_v   <= 1'b0;
    end else begin
      arb_q_refused_s1  <= arb_q_refused;
      arb_kv_refused_s1 <= arb_kv_refused;
      if (|arb_kv_conflict) begin
        arb_kv_prefer_v <= |(kv_sel_k & arb_kv_conflict);
      end
    end
  end

  // Grants
  assign q_rd_gnt  = |q_sel_rd;
  assign k_rd_gnt  = |kv_sel_k;
  assign v_rd_gnt  = |kv_sel_v;
  assign o_rd_gnt  = |o_sel_rd;
  assign n_rd_gnt  = |o_sel_n;
  assign dw_ready  = (|q_sel_dma) | (|kv_sel_dma);
  assign wbq_fire  = |q_sel_wb;
  assign wbk_fire  = |kv_sel_wb;
  assign scrub_gnt = (|q_sel_scrub) | (|kv_sel_scrub) | (|o_sel_scrub);

endmodule
