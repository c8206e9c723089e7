// The 40 ECC banks of the scratchpad and the multiplexers in front of them.
// Each buffer's operation for the cycle, picked by the arbiter, sets the
// request, address and write data of its banks. We also report every write
// by buffer and address, so pending write-backs of the same word can be
// cancelled, and fold an armed injection into the named word's next write.
// With the safety layer, Q and bias words carry a tag of their address in
// their check bits. A write folds the tag of the address its requester meant,
// which a DMA write brings on its own path, and a read is checked against the
// tag of the address in the read port's pipeline when the data returns.
module rzf_spad_banks #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    init_busy,
    init_addr,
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
    o_sel_scrub,
    q_rd_addr,
    k_rd_pair,
    v_rd_pair,
    o_rd_addr,
    o_wr_addr,
    o_wr_data,
    n_rd_addr,
    q_buf_s1,
    q_addr_s1,
    k_slot_s1,
    k_addr_s1,
    v_slot_s1,
    v_addr_s1,
    dw_addr,
    dw_data,
    dw_tag_buf,
    dw_tag_addr,
    wbq_buf,
    wbq_bank,
    wbq_addr,
    wbq_data,
    wbk_slot,
    wbk_bank,
    wbk_addr,
    wbk_data,
    scrub_write,
    scrub_bank,
    scrub_addr,
    scrub_data,
    inj_armed,
    inj_region,
    inj_addr,
    inj_group,
    inj_mask,
    inj_bank_hit,
    q_write_any,
    q_write_addr_a,
    q_write_addr_b,
    kv_write_any,
    kv_write_addr,
    o_write_any,
    o_write_addr,
    bank_rdata,
    bank_rpar,
    bank_single,
    bank_double,
    bank_addr_s2
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_prim.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Bank numbering: Q buffer u bank j is 4u + j, K/V slot s bank j is
  // 8 + 2s + j, O bank k ECC bank e is 16 + 8k + e.
  localparam BANKS = RZF_Q_BUFS * RZF_Q_BANKS + RZF_KV_BANKS + RZF_O_BANKS * RZF_O_ECC_BANKS;
  localparam BANK_INDEX_W = 6;
  localparam Q_BANK0 = 0;
  localparam KV_BANK0 = Q_BANK0 + RZF_Q_BUFS * RZF_Q_BANKS;
  localparam O_BANK0 = KV_BANK0 + RZF_KV_BANKS;
  localparam KV_SLOT_BANKS = 2;
  localparam STORED_W = RZF_WORD_W + RZF_CHECK_W;
  localparam DW_ADDR_W = 11;
  localparam DW_DATA_W = 2 * RZF_WORD_W;
  localparam Q_CHUNK_W = 3;
  localparam ERR_ADDR_W = 16;
  localparam INJ_GROUP_W = 5;
  localparam INJ_MASK_W = 32;
  localparam INJ_BANK_GROUPS = STORED_W / INJ_MASK_W;
  localparam SCRUB_BANK_W = 3;
  localparam SAFETY_ON = (RZF_HAS_SAFETY != 0);
  localparam TAG_W = ECC_ADDR_BITS;
  localparam KV_WORD_W = RZF_SLOT_PAIR_W + 1;
  localparam BIAS_ROW_W = 7;
  localparam [1:0] BIAS_WORD_TOP = 2'b10;  // words 256 to 383
  localparam Q_BANKS_ALL = RZF_Q_BUFS * RZF_Q_BANKS;
  localparam WORD_PAR_W = RZF_WORD_W / 64;

  input wire clk;
  input wire rst_n;
  input wire init_busy;
  input wire [RZF_BANK_ADDR_W-1:0] init_addr;
  input wire [RZF_Q_BUFS-1:0] q_sel_wb;
  input wire [RZF_Q_BUFS-1:0] q_sel_rd;
  input wire [RZF_Q_BUFS-1:0] q_sel_dma;
  input wire [RZF_Q_BUFS-1:0] q_sel_scrub;
  input wire [RZF_KV_SLOTS-1:0] kv_sel_wb;
  input wire [RZF_KV_SLOTS-1:0] kv_sel_k;
  input wire [RZF_KV_SLOTS-1:0] kv_sel_v;
  input wire [RZF_KV_SLOTS-1:0] kv_sel_dma;
  input wire [RZF_KV_SLOTS-1:0] kv_sel_scrub;
  input wire [RZF_O_BANKS-1:0] o_sel_wr;
  input wire [RZF_O_BANKS-1:0] o_sel_rd;
  input wire [RZF_O_BANKS-1:0] o_sel_n;
  input wire [RZF_O_BANKS-1:0] o_sel_scrub;
  input wire [RZF_BANK_ADDR_W-1:0] q_rd_addr;
  input wire [RZF_SLOT_PAIR_W-1:0] k_rd_pair;
  input wire [RZF_SLOT_PAIR_W-1:0] v_rd_pair;
  input wire [RZF_O_ADDR_W-1:0] o_rd_addr;
  input wire [RZF_O_ADDR_W-1:0] o_wr_addr;
  input wire [RZF_O_WORD_W-1:0] o_wr_data;
  input wire [RZF_O_ADDR_W-1:0] n_rd_addr;
  input wire q_buf_s1;
  input wire [RZF_BANK_ADDR_W-1:0] q_addr_s1;
  input wire [RZF_SLOT_W-1:0] k_slot_s1;
  input wire [RZF_SLOT_PAIR_W-1:0] k_addr_s1;
  input wire [RZF_SLOT_W-1:0] v_slot_s1;
  input wire [RZF_SLOT_PAIR_W-1:0] v_addr_s1;
  // The top address bit is spare in both regions.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DW_ADDR_W-1:0] dw_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DW_DATA_W-1:0] dw_data;
  input wire [RZF_SLOT_W-1:0] dw_tag_buf;
  // The top address bit is spare in both regions.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [DW_ADDR_W-1:0] dw_tag_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire wbq_buf;
  input wire [1:0] wbq_bank;
  input wire [RZF_BANK_ADDR_W-1:0] wbq_addr;
  input wire [RZF_WORD_W-1:0] wbq_data;
  input wire [RZF_SLOT_W-1:0] wbk_slot;
  input wire wbk_bank;
  input wire [RZF_BANK_ADDR_W-1:0] wbk_addr;
  input wire [RZF_WORD_W-1:0] wbk_data;
  input wire scrub_write;
  input wire [SCRUB_BANK_W-1:0] scrub_bank;
  input wire [RZF_BANK_ADDR_W-1:0] scrub_addr;
  input wire [RZF_WORD_W-1:0] scrub_data;
  input wire inj_armed;
  input wire [RZF_REGION_W-1:0] inj_region;
  // Word addresses use at most 13 bits.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ERR_ADDR_W-1:0] inj_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [INJ_GROUP_W-1:0] inj_group;
  input wire [INJ_MASK_W-1:0] inj_mask;
  output wire inj_bank_hit;
  output wire [RZF_Q_BUFS-1:0] q_write_any;
  output wire [RZF_Q_BUFS*RZF_BANK_ADDR_W-1:0] q_write_addr_a;
  output wire [RZF_Q_BUFS*RZF_BANK_ADDR_W-1:0] q_write_addr_b;
  output wire [RZF_KV_SLOTS-1:0] kv_write_any;
  output wire [RZF_KV_SLOTS*RZF_BANK_ADDR_W-1:0] kv_write_addr;
  output wire [RZF_O_BANKS-1:0] o_write_any;
  output wire [RZF_O_BANKS*RZF_BANK_ADDR_W-1:0] o_write_addr;
  output wire [BANKS*RZF_WORD_W-1:0] bank_rdata;
  output wire [Q_BANKS_ALL*WORD_PAR_W-1:0] bank_rpar;
  output wire [BANKS-1:0] bank_single;
  output wire [BANKS-1:0] bank_double;
  output reg [BANKS*RZF_BANK_ADDR_W-1:0] bank_addr_s2;

  // DMA write placement in a Q buffer: chunk c of row r goes to bank
  // (r + c) mod 4 at address 8 (r div 4) + c, and c is even.
  wire [RZF_BROW_W-1:0] dw_q_row = dw_addr[Q_CHUNK_W+:RZF_BROW_W];
  wire [Q_CHUNK_W-1:0] dw_q_chunk = dw_addr[Q_CHUNK_W-1:0];
  wire [1:0] dw_q_bank_lo = dw_q_row[1:0] + dw_q_chunk[1:0];
  wire [1:0] dw_q_bank_hi = dw_q_bank_lo + 1'b1;
  wire [RZF_BANK_ADDR_W-1:0] dw_q_addr_lo = {dw_q_row[RZF_BROW_W-1:2], dw_q_chunk};
  wire [RZF_BANK_ADDR_W-1:0] dw_q_addr_hi = {dw_q_row[RZF_BROW_W-1:2], dw_q_chunk[2:1], 1'b1};
  wire [RZF_SLOT_PAIR_W-1:0] dw_kv_pair = dw_addr[RZF_SLOT_PAIR_W-1:0];

  // Tag of a Q word: {buffer, bank address, bank}, so a one-bit change of a
  // RAM address is a one-bit change of the tag.
  function [TAG_W-1:0] q_tag;
    input buf_index;
    input [1:0] bank_index;
    input [RZF_BANK_ADDR_W-1:0] addr;
    begin
      q_tag = {buf_index, addr, bank_index};
    end
  endfunction

  // Folded address of a bias word: {0, 1, slot, word mod 128}; other K/V
  // words are not qualified and fold nothing. The constant 1 keeps the tag of
  // slot 0 word 256 away from zero.
  function [TAG_W-1:0] kv_tag;
    input [RZF_SLOT_W-1:0] slot;
    input bank_index;
    input [RZF_SLOT_PAIR_W-1:0] pair;
    reg [KV_WORD_W-1:0] word;
    begin
      word = {pair, bank_index};
      kv_tag = (word[KV_WORD_W-1:BIAS_ROW_W] == BIAS_WORD_TOP) ?
          {1'b0, 1'b1, slot, word[BIAS_ROW_W-1:0]} : {TAG_W{1'b0}};
    end
  endfunction

  // Tags of a DMA write, from the intended place on its own path
  wire [RZF_BROW_W-1:0] dw_tag_row = dw_tag_addr[Q_CHUNK_W+:RZF_BROW_W];
  wire [Q_CHUNK_W-1:0] dw_tag_chunk = dw_tag_addr[Q_CHUNK_W-1:0];
  wire [1:0] dw_tag_bank_lo = dw_tag_row[1:0] + dw_tag_chunk[1:0];
  wire [1:0] dw_tag_bank_hi = dw_tag_bank_lo + 1'b1;
  wire [TAG_W-1:0] dw_q_tag_lo = q_tag(
      dw_tag_buf[0], dw_tag_bank_lo, {dw_tag_row[RZF_BROW_W-1:2], dw_tag_chunk}
  );
  wire [TAG_W-1:0] dw_q_tag_hi = q_tag(
      dw_tag_buf[0], dw_tag_bank_hi, {dw_tag_row[RZF_BROW_W-1:2], dw_tag_chunk[2:1], 1'b1}
  );
  wire [RZF_SLOT_PAIR_W-1:0] dw_tag_pair = dw_tag_addr[RZF_SLOT_PAIR_W-1:0];

  // Read port of every buffer in cycle 1, and the scrubbed address
  reg [RZF_Q_BUFS-1:0] q_read_s1;
  reg [RZF_KV_SLOTS-1:0] kv_k_s1;
  reg [RZF_KV_SLOTS-1:0] kv_v_s1;
  reg [RZF_BANK_ADDR_W-1:0] scrub_addr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_read_s1 <= {RZF_Q_BUFS{1'b0}};
      kv_k_s1   <= {RZF_KV_SLOTS{1'b0}};
      kv_v_s1   <= {RZF_KV_SLOTS{1'b0}};
    end else begin
      q_read_s1 <= q_sel_rd & ~q_sel_wb & {RZF_Q_BUFS{~init_busy}};
      kv_k_s1   <= kv_sel_k & ~kv_sel_wb & {RZF_KV_SLOTS{~init_busy}};
      kv_v_s1   <= kv_sel_v & ~kv_sel_k & ~kv_sel_wb & {RZF_KV_SLOTS{~init_busy}};
    end
  end

  always @(posedge clk) begin
    scrub_addr_s1 <= scrub_addr;
  end

  // Bank ports
  reg [BANKS-1:0] bank_req;
  reg [BANKS-1:0] bank_we;
  reg [BANKS*RZF_BANK_ADDR_W-1:0] bank_addr;
  reg [BANKS*RZF_WORD_W-1:0] bank_wdata;
  reg [BANKS*TAG_W-1:0] bank_wtag;
  reg [BANKS*TAG_W-1:0] bank_rtag_s1;
  wire [BANKS*STORED_W-1:0] bank_wflip;
  wire [BANKS-1:0] bank_rvalid;
  wire [BANKS*WORD_PAR_W-1:0] bank_rpar_all;
  wire [BANKS*ECC_CODEWORDS-1:0] bank_rsingle;
  wire [BANKS*ECC_CODEWORDS-1:0] bank_rdouble;

  genvar unit;
  genvar bank;
  generate
    for (unit = 0; unit < RZF_Q_BUFS; unit = unit + 1) begin : g_q_buf
      assign q_write_any[unit] =
          q_sel_wb[unit] | q_sel_dma[unit] | (q_sel_scrub[unit] & scrub_write);
      assign q_write_addr_a[unit*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] =
          q_sel_dma[unit] ? dw_q_addr_lo : q_sel_wb[unit] ? wbq_addr : scrub_addr;
      assign q_write_addr_b[unit*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] =
          q_sel_dma[unit] ? dw_q_addr_hi : q_sel_wb[unit] ? wbq_addr : scrub_addr;

      for (bank = 0; bank < RZF_Q_BANKS; bank = bank + 1) begin : g_bank
        localparam INDEX = Q_BANK0 + unit * RZF_Q_BANKS + bank;
        localparam [1:0] LOCAL = bank;
        localparam [0:0] UNIT = unit;
        wire dma_lo = dw_q_bank_lo == LOCAL;
        wire dma_hi = dw_q_bank_hi == LOCAL;

        // Tags as continuous functions of their places, outside the always
        // blocks, so that synthesis makes no shared function variables
        wire [TAG_W-1:0] init_tag = q_tag(UNIT, LOCAL, init_addr);
        wire [TAG_W-1:0] wb_tag = q_tag(wbq_buf, LOCAL, wbq_addr);
        wire [TAG_W-1:0] scrub_tag = q_tag(UNIT, LOCAL, scrub_addr);
        wire [TAG_W-1:0] read_tag_s1 = q_tag(q_buf_s1, LOCAL, q_addr_s1);
        wire [TAG_W-1:0] scrub_tag_s1 = q_tag(UNIT, LOCAL, scrub_addr_s1);

        always @(*) begin
          bank_req[INDEX] = 1'b0;
          bank_we[INDEX] = 1'b0;
          bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = q_rd_addr;
          bank_wdata[INDEX*RZF_WORD_W+:RZF_WORD_W] = {RZF_WORD_W{1'b0}};
          bank_wtag[INDEX*TAG_W+:TAG_W] = {TAG_W{1'b0}};
          if (init_busy) begin
            bank_req[INDEX] = 1'b1;
            bank_we[INDEX] = 1'b1;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = init_addr;
            bank_wtag[INDEX*TAG_W+:TAG_W] = init_tag;
          end else if (q_sel_wb[unit]) begin
            bank_req[INDEX] = wbq_bank == LOCAL;
            bank_we[INDEX] = 1'b1;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = wbq_addr;
            bank_wdata[INDEX*RZF_WORD_W+:RZF_WORD_W] = wbq_data;
            bank_wtag[INDEX*TAG_W+:TAG_W] = wb_tag;
          end else if (q_sel_rd[unit]) begin
            bank_req[INDEX] = 1'b1;
          end else if (q_sel_dma[unit]) begin
            bank_req[INDEX] = dma_lo | dma_hi;
            bank_we[INDEX] = 1'b1;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] =
                dma_hi ? dw_q_addr_hi : dw_q_addr_lo;
            bank_wdata[INDEX*RZF_WORD_W+:RZF_WORD_W] =
                dma_hi ? dw_data[RZF_WORD_W+:RZF_WORD_W] : dw_data[RZF_WORD_W-1:0];
            bank_wtag[INDEX*TAG_W+:TAG_W] = dma_hi ? dw_q_tag_hi : dw_q_tag_lo;
          end else if (q_sel_scrub[unit]) begin
            bank_req[INDEX] = ~scrub_write | (scrub_bank == {1'b0, LOCAL});
            bank_we[INDEX] = scrub_write;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = scrub_addr;
            bank_wdata[INDEX*RZF_WORD_W+:RZF_WORD_W] = scrub_data;
            bank_wtag[INDEX*TAG_W+:TAG_W] = scrub_tag;
          end
        end

        always @(*) begin
          bank_rtag_s1[INDEX*TAG_W+:TAG_W] = q_read_s1[unit] ? read_tag_s1 : scrub_tag_s1;
        end
      end
    end

    for (unit = 0; unit < RZF_KV_SLOTS; unit = unit + 1) begin : g_kv_slot
      assign kv_write_any[unit] =
          kv_sel_wb[unit] | kv_sel_dma[unit] | (kv_sel_scrub[unit] & scrub_write);
      assign kv_write_addr[unit*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] =
          kv_sel_dma[unit] ? dw_kv_pair : kv_sel_wb[unit] ? wbk_addr : scrub_addr;

      for (bank = 0; bank < KV_SLOT_BANKS; bank = bank + 1) begin : g_bank
        localparam INDEX = KV_BANK0 + unit * KV_SLOT_BANKS + bank;
        localparam [0:0] LOCAL = bank;
        localparam [RZF_SLOT_W-1:0] UNIT = unit;

        wire [TAG_W-1:0] init_tag = kv_tag(UNIT, LOCAL, init_addr);
        wire [TAG_W-1:0] wb_tag = kv_tag(wbk_slot, LOCAL, wbk_addr);
        wire [TAG_W-1:0] dma_tag = kv_tag(dw_tag_buf, LOCAL, dw_tag_pair);
        wire [TAG_W-1:0] scrub_tag = kv_tag(UNIT, LOCAL, scrub_addr);
        wire [TAG_W-1:0] k_tag_s1 = kv_tag(k_slot_s1, LOCAL, k_addr_s1);
        wire [TAG_W-1:0] v_tag_s1 = kv_tag(v_slot_s1, LOCAL, v_addr_s1);
        wire [TAG_W-1:0] scrub_tag_s1 = kv_tag(UNIT, LOCAL, scrub_addr_s1);

        always @(*) begin
          bank_req[INDEX] = 1'b0;
          bank_we[INDEX] = 1'b0;
          bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = k_rd_pair;
          bank_wdata[INDEX*RZF_WORD_W+:RZF_WORD_W] = {RZF_WORD_W{1'b0}};
          bank_wtag[INDEX*TAG_W+:TAG_W] = {TAG_W{1'b0}};
          if (init_busy) begin
            bank_req[INDEX] = 1'b1;
            bank_we[INDEX] = 1'b1;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = init_addr;
            bank_wtag[INDEX*TAG_W+:TAG_W] = init_tag;
          end else if (kv_sel_wb[unit]) begin
            bank_req[INDEX] = wbk_bank == LOCAL;
            bank_we[INDEX] = 1'b1;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = wbk_addr;
            bank_wdata[INDEX*RZF_WORD_W+:RZF_WORD_W] = wbk_data;
            bank_wtag[INDEX*TAG_W+:TAG_W] = wb_tag;
          end else if (kv_sel_k[unit]) begin
            bank_req[INDEX] = 1'b1;
          end else if (kv_sel_v[unit]) begin
            bank_req[INDEX] = 1'b1;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = v_rd_pair;
          end else if (kv_sel_dma[unit]) begin
            bank_req[INDEX] = 1'b1;
            bank_we[INDEX] = 1'b1;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = dw_kv_pair;
            bank_wdata[INDEX*RZF_WORD_W+:RZF_WORD_W] = dw_data[bank*RZF_WORD_W+:RZF_WORD_W];
            bank_wtag[INDEX*TAG_W+:TAG_W] = dma_tag;
          end else if (kv_sel_scrub[unit]) begin
            bank_req[INDEX] = ~scrub_write | (scrub_bank == {2'b00, LOCAL});
            bank_we[INDEX] = scrub_write;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = scrub_addr;
            bank_wdata[INDEX*RZF_WORD_W+:RZF_WORD_W] = scrub_data;
            bank_wtag[INDEX*TAG_W+:TAG_W] = scrub_tag;
          end
        end

        always @(*) begin
          bank_rtag_s1[INDEX*TAG_W+:TAG_W] = scrub_tag_s1;
          if (kv_k_s1[unit]) begin
            bank_rtag_s1[INDEX*TAG_W+:TAG_W] = k_tag_s1;
          end else if (kv_v_s1[unit]) begin
            bank_rtag_s1[INDEX*TAG_W+:TAG_W] = v_tag_s1;
          end
        end
      end
    end

    for (unit = 0; unit < RZF_O_BANKS; unit = unit + 1) begin : g_o_bank
      assign o_write_any[unit] = o_sel_wr[unit] | (o_sel_scrub[unit] & scrub_write);
      assign o_write_addr[unit*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] =
          o_sel_wr[unit] ? o_wr_addr : scrub_addr;

      for (bank = 0; bank < RZF_O_ECC_BANKS; bank = bank + 1) begin : g_bank
        localparam INDEX = O_BANK0 + unit * RZF_O_ECC_BANKS + bank;
        localparam [SCRUB_BANK_W-1:0] LOCAL = bank;

        always @(*) begin
          bank_req[INDEX] = 1'b0;
          bank_we[INDEX] = 1'b0;
          bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = o_rd_addr;
          bank_wdata[INDEX*RZF_WORD_W+:RZF_WORD_W] = o_wr_data[bank*RZF_WORD_W+:RZF_WORD_W];
          bank_wtag[INDEX*TAG_W+:TAG_W] = {TAG_W{1'b0}};
          bank_rtag_s1[INDEX*TAG_W+:TAG_W] = {TAG_W{1'b0}};
          if (init_busy) begin
            bank_req[INDEX] = 1'b1;
            bank_we[INDEX] = 1'b1;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = init_addr;
            bank_wdata[INDEX*RZF_WORD_W+:RZF_WORD_W] = {RZF_WORD_W{1'b0}};
          end else if (o_sel_wr[unit]) begin
            bank_req[INDEX] = 1'b1;
            bank_we[INDEX] = 1'b1;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = o_wr_addr;
          end else if (o_sel_rd[unit]) begin
            bank_req[INDEX] = 1'b1;
          end else if (o_sel_n[unit]) begin
            bank_req[INDEX] = 1'b1;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = n_rd_addr;
          end else if (o_sel_scrub[unit]) begin
            bank_req[INDEX] = ~scrub_write | (scrub_bank == LOCAL);
            bank_we[INDEX] = scrub_write;
            bank_addr[INDEX*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] = scrub_addr;
            bank_wdata[INDEX*RZF_WORD_W+:RZF_WORD_W] = scrub_data;
          end
        end
      end
    end
  endgenerate

  // Injection: the flip goes into the next write of the named word
  reg [BANK_INDEX_W-1:0] inj_bank;
  reg [RZF_BANK_ADDR_W-1:0] inj_bank_addr;
  wire [STORED_W-1:0] inj_flip;

  always @(*) begin
    inj_bank = Q_BANK0 + {{(BANK_INDEX_W - 3) {1'b0}}, inj_addr[10:8]};
    inj_bank_addr = inj_addr[RZF_BANK_ADDR_W-1:0];
    if (inj_region == RZF_REGION_KV) begin
      inj_bank = KV_BANK0 + {{(BANK_INDEX_W - 3) {1'b0}}, inj_addr[10:9], inj_addr[0]};
      inj_bank_addr = inj_addr[8:1];
    end else if (inj_region == RZF_REGION_O) begin
      inj_bank = O_BANK0 + {1'b0, inj_addr[12:8]};
    end
  end

  genvar group;
  generate
    for (group = 0; group < INJ_BANK_GROUPS; group = group + 1) begin : g_inj_group
      localparam [INJ_GROUP_W-1:0] GROUP = group;
      assign inj_flip[group*INJ_MASK_W+:INJ_MASK_W] =
          (inj_group == GROUP) ? inj_mask : {INJ_MASK_W{1'b0}};
    end
  endgenerate

  // Each bank matches the injection against its own request, so the hit needs
  // no wide select by inj_bank and no fan-out back to every bank
  wire [BANKS-1:0] bank_inj_hit;
  wire inj_write_region = inj_armed & (inj_region != RZF_REGION_RS);

  assign inj_bank_hit = |bank_inj_hit;

  // ECC banks
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_ecc
      localparam [BANK_INDEX_W-1:0] INDEX = bank;

      wire [ECC_CHECK_BITS-1:0] wfold;
      wire [ECC_CHECK_BITS-1:0] rfold;

      assign bank_inj_hit[bank] =
          inj_write_region & (inj_bank == INDEX) & bank_req[bank] & bank_we[bank] &
          (bank_addr[bank*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W] == inj_bank_addr);
      assign bank_wflip[bank*STORED_W+:STORED_W] = bank_inj_hit[bank] ? inj_flip : {STORED_W{1'b0}};

      rzf_ecc256_addr u_wfold (
          .addr(SAFETY_ON ? bank_wtag[bank*TAG_W+:TAG_W] : {TAG_W{1'b0}}),
          .fold(wfold)
      );

      rzf_ecc256_addr u_rfold (
          .addr(SAFETY_ON ? bank_rtag_s1[bank*TAG_W+:TAG_W] : {TAG_W{1'b0}}),
          .fold(rfold)
      );

      rzf_ecc_bank #(
          .READ_PARITY((SAFETY_ON && bank < KV_BANK0) ? 1 : 0)
      ) u_bank (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (bank_req[bank]),
          .we     (bank_we[bank]),
          .addr   (bank_addr[bank*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W]),
          .wdata  (bank_wdata[bank*RZF_WORD_W+:RZF_WORD_W]),
          .wflip  (bank_wflip[bank*STORED_W+:STORED_W]),
          .wfold  (wfold),
          .rfold  (rfold),
          .rvalid (bank_rvalid[bank]),
          .rdata  (bank_rdata[bank*RZF_WORD_W+:RZF_WORD_W]),
          .rpar   (bank_rpar_all[bank*WORD_PAR_W+:WORD_PAR_W]),
          .rsingle(bank_rsingle[bank*ECC_CODEWORDS+:ECC_CODEWORDS]),
          .rdouble(bank_rdouble[bank*ECC_CODEWORDS+:ECC_CODEWORDS])
      );
    end
  endgenerate

  // Q read parity, formed in the Q banks from the corrected word; the other
  // banks tie it off
  assign bank_rpar = bank_rpar_all[Q_BANK0*WORD_PAR_W+:Q_BANKS_ALL*WORD_PAR_W];

  /* verilator lint_off UNUSEDSIGNAL */
  wire bank_rpar_unused = ^bank_rpar_all[BANKS*WORD_PAR_W-1:Q_BANKS_ALL*WORD_PAR_W];
  /* verilator lint_on UNUSEDSIGNAL */

  // Flags and read address of every word, in step with its data
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_flags
      assign bank_double[bank] = |bank_rdouble[bank*ECC_CODEWORDS+:ECC_CODEWORDS];
      assign bank_single[bank] =
          bank_rvalid[bank] & (|bank_rsingle[bank*ECC_CODEWORDS+:ECC_CODEWORDS]) &
          ~bank_double[bank];
    end
  endgenerate

  reg [BANKS*RZF_BANK_ADDR_W-1:0] bank_addr_s1;

  always @(posedge clk) begin
    bank_addr_s1 <= bank_addr;
    bank_addr_s2 <= bank_addr_s1;
  end

endmodule
