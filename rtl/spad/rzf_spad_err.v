// Error report of the scratchpad. Every cycle we count the words that came
// out of the banks or the row-state file with a corrected error, and name
// the first word with an uncorrectable one, or failing that the first
// corrected word, by region and word address.
module rzf_spad_err (
    clk,
    rst_n,
    bank_single,
    bank_double,
    bank_addr_s2,
    rs_err_valid,
    rs_err_single,
    rs_err_double,
    rs_err_addr,
    spad_err_single,
    spad_err_double,
    spad_err_region,
    spad_err_addr,
    spad_uncorrectable
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BANKS = RZF_Q_BUFS * RZF_Q_BANKS + RZF_KV_BANKS + RZF_O_BANKS * RZF_O_ECC_BANKS;
  localparam BANK_INDEX_W = 6;
  localparam KV_BANK0 = RZF_Q_BUFS * RZF_Q_BANKS;
  localparam O_BANK0 = KV_BANK0 + RZF_KV_BANKS;
  localparam [BANK_INDEX_W-1:0] O_FIRST = O_BANK0;
  localparam RS_ADDR_W = 2 + RZF_BROW_W + 1;
  localparam RS_PORTS = 4;
  localparam ERR_WORDS = BANKS + RS_PORTS;
  localparam ERR_COUNT_W = 6;
  localparam ERR_ADDR_W = 16;

  input wire clk;
  input wire rst_n;
  input wire [BANKS-1:0] bank_single;
  input wire [BANKS-1:0] bank_double;
  input wire [BANKS*RZF_BANK_ADDR_W-1:0] bank_addr_s2;
  input wire [RS_PORTS-1:0] rs_err_valid;
  input wire [RS_PORTS-1:0] rs_err_single;
  input wire [RS_PORTS-1:0] rs_err_double;
  input wire [RS_PORTS*RS_ADDR_W-1:0] rs_err_addr;
  output reg [ERR_COUNT_W-1:0] spad_err_single;
  output reg spad_err_double;
  output reg [RZF_REGION_W-1:0] spad_err_region;
  output reg [ERR_ADDR_W-1:0] spad_err_addr;
  output reg spad_uncorrectable;

  integer index;

  wire [ERR_WORDS-1:0] err_single_words = {rs_err_valid & rs_err_single, bank_single};
  wire [ERR_WORDS-1:0] err_double_words = {rs_err_valid & rs_err_double, bank_double};
  reg [ERR_COUNT_W-1:0] err_count;
  reg [RZF_REGION_W-1:0] err_region;
  reg [ERR_ADDR_W-1:0] err_addr;
  reg [RZF_REGION_W-1:0] word_region;
  reg [ERR_ADDR_W-1:0] word_addr;
  reg err_found_double;

  always @(*) begin
    err_count = {ERR_COUNT_W{1'b0}};
    err_region = RZF_REGION_Q;
    err_addr = {ERR_ADDR_W{1'b0}};
    err_found_double = 1'b0;
    for (index = ERR_WORDS - 1; index >= 0; index = index - 1) begin
      err_count   = err_count + {{(ERR_COUNT_W - 1) {1'b0}}, err_single_words[index]};
      word_region = RZF_REGION_RS;
      word_addr   = {ERR_ADDR_W{1'b0}};
      if (index < KV_BANK0) begin
        word_region = RZF_REGION_Q;
        word_addr[RZF_BANK_ADDR_W+:3] = index[2:0];
        word_addr[RZF_BANK_ADDR_W-1:0] = bank_addr_s2[index*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W];
      end else if (index < O_BANK0) begin
        word_region = RZF_REGION_KV;
        word_addr[RZF_BANK_ADDR_W+1+:RZF_SLOT_W] = index[2:1];
        word_addr[1+:RZF_BANK_ADDR_W] = bank_addr_s2[index*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W];
        word_addr[0] = index[0];
      end else if (index < BANKS) begin
        word_region = RZF_REGION_O;
        word_addr[RZF_BANK_ADDR_W+:5] = index[4:0] - O_FIRST[4:0];
        word_addr[RZF_BANK_ADDR_W-1:0] = bank_addr_s2[index*RZF_BANK_ADDR_W+:RZF_BANK_ADDR_W];
      end else begin
        word_addr[RS_ADDR_W-1:0] = rs_err_addr[(index-BANKS)*RS_ADDR_W+:RS_ADDR_W];
      end

      if (err_double_words[index]) begin
        err_found_double = 1'b1;
        err_region = word_region;
        err_addr = word_addr;
      end else if (err_single_words[index] & ~err_found_double) begin
        err_region = word_region;
        err_addr   = word_addr;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spad_err_single <= {ERR_COUNT_W{1'b0}};
      spad_err_double <= 1'b0;
      spad_err_region <= RZF_REGION_Q;
      spad_err_addr <= {ERR_ADDR_W{1'b0}};
      spad_uncorrectable <= 1'b0;
    end else begin
      spad_err_single <= err_count;
      spad_err_double <= |err_double_words;
      spad_uncorrectable <= |err_double_words;
      if (|{err_single_words, err_double_words}) begin
        spad_err_region <= err_region;
        spad_err_addr   <= err_addr;
      end
    end
  end

endmodule
