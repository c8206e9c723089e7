// One scratchpad ECC bank: a 256x256 data RAM and a 256x32 check RAM at the
// same address, encoded on the way in and corrected on the way out, with the
// corrected word registered two cycles after the request. A write folds
// wfold, the tag of the address its requester meant, into the check bits. A
// read is checked against rfold, which the caller registers so that it arrives
// with the RAM data in cycle 1, so a word that the RAM address took elsewhere
// on either side fails the check. With READ_PARITY set, rpar carries the
// parity of every 64 corrected bits, formed from the decoder's output in the
// same cycle and registered beside the word, so a flip of the word register
// on its way to the consumer can be seen there.
module rzf_ecc_bank #(
    parameter READ_PARITY = 0
) (
    clk,
    rst_n,
    req,
    we,
    addr,
    wdata,
    wflip,
    wfold,
    rfold,
    rvalid,
    rdata,
    rpar,
    rsingle,
    rdouble
);
  `include "rzf_prim.vh"

  localparam PAR_GROUP_BITS = 64;
  localparam PAR_BITS = ECC_DATA_BITS / PAR_GROUP_BITS;

  input wire clk;
  input wire rst_n;
  input wire req;
  input wire we;
  input wire [ECC_BANK_ADDR_BITS-1:0] addr;
  input wire [ECC_DATA_BITS-1:0] wdata;
  input wire [ECC_STORED_BITS-1:0] wflip;
  input wire [ECC_CHECK_BITS-1:0] wfold;
  input wire [ECC_CHECK_BITS-1:0] rfold;
  output wire rvalid;
  output wire [ECC_DATA_BITS-1:0] rdata;
  output wire [PAR_BITS-1:0] rpar;
  output wire [ECC_CODEWORDS-1:0] rsingle;
  output wire [ECC_CODEWORDS-1:0] rdouble;

  wire [ECC_CHECK_BITS-1:0] bank_wcheck;
  wire [ECC_DATA_BITS-1:0] bank_rdata_s1;
  wire [ECC_CHECK_BITS-1:0] bank_rcheck_s1;
  wire [ECC_DATA_BITS-1:0] bank_corrected_s1;
  wire [ECC_CODEWORDS-1:0] bank_single_s1;
  wire [ECC_CODEWORDS-1:0] bank_double_s1;

  reg bank_read_s1;
  reg bank_rvalid_s2;
  reg [ECC_DATA_BITS-1:0] bank_rdata_s2;
  reg [ECC_CODEWORDS-1:0] bank_single_s2;
  reg [ECC_CODEWORDS-1:0] bank_double_s2;

  // Write encode
  rzf_ecc256_enc u_enc (
      .data (wdata),
      .check(bank_wcheck)
  );

  // Storage
  rzf_sram_1p #(
      .DEPTH(ECC_BANK_DEPTH),
      .WIDTH(ECC_DATA_BITS)
  ) u_data_ram (
      .clk  (clk),
      .ce   (req),
      .we   (we),
      .addr (addr),
      .wdata(wdata ^ wflip[ECC_DATA_BITS-1:0]),
      .rdata(bank_rdata_s1)
  );

  rzf_sram_1p #(
      .DEPTH(ECC_BANK_DEPTH),
      .WIDTH(ECC_CHECK_BITS)
  ) u_check_ram (
      .clk  (clk),
      .ce   (req),
      .we   (we),
      .addr (addr),
      .wdata(bank_wcheck ^ wfold ^ wflip[ECC_STORED_BITS-1:ECC_DATA_BITS]),
      .rdata(bank_rcheck_s1)
  );

  // Read correct
  rzf_ecc256_dec u_dec (
      .data      (bank_rdata_s1),
      .check     (bank_rcheck_s1 ^ rfold),
      .corrected (bank_corrected_s1),
      .single_err(bank_single_s1),
      .double_err(bank_double_s1)
  );

  // Read pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_read_s1   <= 1'b0;
      bank_rvalid_s2 <= 1'b0;
      bank_single_s2 <= {ECC_CODEWORDS{1'b0}};
      bank_double_s2 <= {ECC_CODEWORDS{1'b0}};
    end else begin
      bank_read_s1   <= req & ~we;
      bank_rvalid_s2 <= bank_read_s1;
      bank_single_s2 <= bank_read_s1 ? bank_single_s1 : {ECC_CODEWORDS{1'b0}};
      bank_double_s2 <= bank_read_s1 ? bank_double_s1 : {ECC_CODEWORDS{1'b0}};
    end
  end

  always @(posedge clk) begin
    if (bank_read_s1) begin
      bank_rdata_s2 <= bank_corrected_s1;
    end
  end

  // Read parity
  genvar group;
  generate
    if (READ_PARITY != 0) begin : g_rpar
      reg [PAR_BITS-1:0] bank_rpar_s2;

      for (group = 0; group < PAR_BITS; group = group + 1) begin : g_group
        always @(posedge clk) begin
          if (bank_read_s1) begin
            bank_rpar_s2[group] <= ^bank_corrected_s1[group*PAR_GROUP_BITS+:PAR_GROUP_BITS];
          end
        end
      end

      assign rpar = bank_rpar_s2;
    end else begin : g_no_rpar
      assign rpar = {PAR_BITS{1'b0}};
    end
  endgenerate

  assign rvalid  = bank_rvalid_s2;
  assign rdata   = bank_rdata_s2;
  assign rsingle = bank_single_s2;
  assign rdouble = bank_double_s2;

endmodule
