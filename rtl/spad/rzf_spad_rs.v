// Row-state register file: three copies of 128 rows, each row holding an
// {l, m} word and a {C, A} word as SECDED(72,64) codewords in flops. The
// normalizer's state read can return both words of its row. Writes
// are encoded on the way in, reads are registered raw and then corrected, so
// data and error flags appear two cycles after the request. A read in the
// cycle of a write to the same row returns the old word.
module rzf_spad_rs (
    clk,
    rst_n,
    eng_clear,
    ml_rd_en,
    ml_rd_copy,
    ml_rd_row,
    ml_rd_data,
    st_rd_en,
    st_rd_copy,
    st_rd_row,
    st_rd_data,
    sc_rd_en,
    sc_rd_data,
    ca_rd_en,
    ca_rd_copy,
    ca_rd_row,
    ca_rd_data,
    ml_wr_en,
    ml_wr_copy,
    ml_wr_row,
    ml_wr_data,
    ca_wr_en,
    ca_wr_copy,
    ca_wr_row,
    ca_wr_data,
    inj_valid,
    inj_copy,
    inj_row,
    inj_half,
    inj_flip,
    inj_hit,
    err_valid,
    err_single,
    err_double,
    err_addr
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_prim.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam RS_PORTS = 4;
  localparam RS_COPY_W = 2;
  localparam RS_WORDS = RZF_RS_COPIES * RZF_RS_ROWS;
  localparam RS_INDEX_W = RS_COPY_W + RZF_BROW_W;
  localparam RS_ADDR_W = RS_INDEX_W + 1;
  localparam RS_PORT_ML = 0;
  localparam RS_PORT_ST = 1;
  localparam RS_PORT_CA = 2;
  localparam RS_PORT_SC = 3;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire ml_rd_en;
  input wire [RS_COPY_W-1:0] ml_rd_copy;
  input wire [RZF_BROW_W-1:0] ml_rd_row;
  output wire [SECDED_DATA_BITS-1:0] ml_rd_data;
  input wire st_rd_en;
  input wire [RS_COPY_W-1:0] st_rd_copy;
  input wire [RZF_BROW_W-1:0] st_rd_row;
  output wire [SECDED_DATA_BITS-1:0] st_rd_data;
  input wire sc_rd_en;
  output wire [SECDED_DATA_BITS-1:0] sc_rd_data;
  input wire ca_rd_en;
  input wire [RS_COPY_W-1:0] ca_rd_copy;
  input wire [RZF_BROW_W-1:0] ca_rd_row;
  output wire [SECDED_DATA_BITS-1:0] ca_rd_data;
  input wire ml_wr_en;
  input wire [RS_COPY_W-1:0] ml_wr_copy;
  input wire [RZF_BROW_W-1:0] ml_wr_row;
  input wire [SECDED_DATA_BITS-1:0] ml_wr_data;
  input wire ca_wr_en;
  input wire [RS_COPY_W-1:0] ca_wr_copy;
  input wire [RZF_BROW_W-1:0] ca_wr_row;
  input wire [SECDED_DATA_BITS-1:0] ca_wr_data;
  input wire inj_valid;
  input wire [RS_COPY_W-1:0] inj_copy;
  input wire [RZF_BROW_W-1:0] inj_row;
  input wire inj_half;
  input wire [SECDED_CODE_BITS-1:0] inj_flip;
  output wire inj_hit;
  output wire [RS_PORTS-1:0] err_valid;
  output wire [RS_PORTS-1:0] err_single;
  output wire [RS_PORTS-1:0] err_double;
  output wire [RS_PORTS*RS_ADDR_W-1:0] err_addr;

  reg [SECDED_CODE_BITS-1:0] rs_ml_mem[0:RS_WORDS-1];
  reg [SECDED_CODE_BITS-1:0] rs_ca_mem[0:RS_WORDS-1];

  wire [RS_INDEX_W-1:0] rs_ml_wr_index = {ml_wr_copy, ml_wr_row};
  wire [RS_INDEX_W-1:0] rs_ca_wr_index = {ca_wr_copy, ca_wr_row};
  wire [RS_INDEX_W-1:0] rs_inj_index = {inj_copy, inj_row};
  wire [SECDED_CHECK_BITS-1:0] rs_ml_wr_check;
  wire [SECDED_CHECK_BITS-1:0] rs_ca_wr_check;

  // Injection
  wire rs_inj_ml = inj_valid & ~inj_half & ml_wr_en & (rs_ml_wr_index == rs_inj_index);
  wire rs_inj_ca = inj_valid & inj_half & ca_wr_en & (rs_ca_wr_index == rs_inj_index);

  assign inj_hit = rs_inj_ml | rs_inj_ca;

  // Write encode
  rzf_secded72_enc u_ml_enc (
      .data (ml_wr_data),
      .check(rs_ml_wr_check)
  );

  rzf_secded72_enc u_ca_enc (
      .data (ca_wr_data),
      .check(rs_ca_wr_check)
  );

  always @(posedge clk) begin
    if (ml_wr_en) begin
      rs_ml_mem[rs_ml_wr_index] <= {rs_ml_wr_check, ml_wr_data} ^
          (rs_inj_ml ? inj_flip : {SECDED_CODE_BITS{1'b0}});
    end
    if (ca_wr_en) begin
      rs_ca_mem[rs_ca_wr_index] <= {rs_ca_wr_check, ca_wr_data} ^
          (rs_inj_ca ? inj_flip : {SECDED_CODE_BITS{1'b0}});
    end
  end

  // Read ports: raw word, then corrected word
  reg [RS_PORTS-1:0] rs_valid_s1;
  reg [RS_PORTS-1:0] rs_valid_s2;
  reg [RS_PORTS*RS_ADDR_W-1:0] rs_addr_s1;
  reg [RS_PORTS*RS_ADDR_W-1:0] rs_addr_s2;
  reg [RS_PORTS*SECDED_CODE_BITS-1:0] rs_raw_s1;
  reg [RS_PORTS*SECDED_DATA_BITS-1:0] rs_data_s2;
  reg [RS_PORTS-1:0] rs_single_s2;
  reg [RS_PORTS-1:0] rs_double_s2;

  wire [RS_PORTS-1:0] rs_rd_en = {sc_rd_en, ca_rd_en, st_rd_en, ml_rd_en};
  wire [RS_PORTS*RS_ADDR_W-1:0] rs_rd_addr = {
    st_rd_copy,
    st_rd_row,
    1'b1,
    ca_rd_copy,
    ca_rd_row,
    1'b1,
    st_rd_copy,
    st_rd_row,
    1'b0,
    ml_rd_copy,
    ml_rd_row,
    1'b0
  };
  wire [RS_PORTS*SECDED_DATA_BITS-1:0] rs_corrected_s1;
  wire [RS_PORTS-1:0] rs_single_s1;
  wire [RS_PORTS-1:0] rs_double_s1;

  always @(posedge clk) begin
    if (ml_rd_en) begin
      rs_raw_s1[RS_PORT_ML*SECDED_CODE_BITS+:SECDED_CODE_BITS] <= rs_ml_mem[{
        ml_rd_copy, ml_rd_row
      }];
    end
    if (st_rd_en) begin
      rs_raw_s1[RS_PORT_ST*SECDED_CODE_BITS+:SECDED_CODE_BITS] <= rs_ml_mem[{
        st_rd_copy, st_rd_row
      }];
    end
    if (ca_rd_en) begin
      rs_raw_s1[RS_PORT_CA*SECDED_CODE_BITS+:SECDED_CODE_BITS] <= rs_ca_mem[{
        ca_rd_copy, ca_rd_row
      }];
    end
    if (sc_rd_en) begin
      rs_raw_s1[RS_PORT_SC*SECDED_CODE_BITS+:SECDED_CODE_BITS] <= rs_ca_mem[{
        st_rd_copy, st_rd_row
      }];
    end
  end

  genvar port;
  generate
    for (port = 0; port < RS_PORTS; port = port + 1) begin : g_port
      wire [SECDED_CODE_BITS-1:0] raw = rs_raw_s1[port*SECDED_CODE_BITS+:SECDED_CODE_BITS];

      rzf_secded72_dec u_dec (
          .data      (raw[SECDED_DATA_BITS-1:0]),
          .check     (raw[SECDED_CODE_BITS-1:SECDED_DATA_BITS]),
          .corrected (rs_corrected_s1[port*SECDED_DATA_BITS+:SECDED_DATA_BITS]),
          /* verilator lint_off PINCONNECTEMPTY */
          // Only the flags are used here.
          .syndrome  (),
          /* verilator lint_on PINCONNECTEMPTY */
          .single_err(rs_single_s1[port]),
          .double_err(rs_double_s1[port])
      );

      always @(posedge clk) begin
        if (rs_valid_s1[port]) begin
          rs_data_s2[port*SECDED_DATA_BITS+:SECDED_DATA_BITS] <=
              rs_corrected_s1[port*SECDED_DATA_BITS+:SECDED_DATA_BITS];
        end
        if (rs_rd_en[port]) begin
          rs_addr_s1[port*RS_ADDR_W+:RS_ADDR_W] <= rs_rd_addr[port*RS_ADDR_W+:RS_ADDR_W];
        end
        if (rs_valid_s1[port]) begin
          rs_addr_s2[port*RS_ADDR_W+:RS_ADDR_W] <= rs_addr_s1[port*RS_ADDR_W+:RS_ADDR_W];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_valid_s1  <= {RS_PORTS{1'b0}};
      rs_valid_s2  <= {RS_PORTS{1'b0}};
      rs_single_s2 <= {RS_PORTS{1'b0}};
      rs_double_s2 <= {RS_PORTS{1'b0}};
    end else if (eng_clear) begin
      rs_valid_s1  <= {RS_PORTS{1'b0}};
      rs_valid_s2  <= {RS_PORTS{1'b0}};
      rs_single_s2 <= {RS_PORTS{1'b0}};
      rs_double_s2 <= {RS_PORTS{1'b0}};
    end else begin
      rs_valid_s1  <= rs_rd_en;
      rs_valid_s2  <= rs_valid_s1;
      rs_single_s2 <= rs_valid_s1 & rs_single_s1;
      rs_double_s2 <= rs_valid_s1 & rs_double_s1;
    end
  end

  assign ml_rd_data = rs_data_s2[RS_PORT_ML*SECDED_DATA_BITS+:SECDED_DATA_BITS];
  assign st_rd_data = rs_data_s2[RS_PORT_ST*SECDED_DATA_BITS+:SECDED_DATA_BITS];
  assign ca_rd_data = rs_data_s2[RS_PORT_CA*SECDED_DATA_BITS+:SECDED_DATA_BITS];
  assign sc_rd_data = rs_data_s2[RS_PORT_SC*SECDED_DATA_BITS+:SECDED_DATA_BITS];
  assign err_valid  = rs_valid_s2;
  assign err_single = rs_single_s2;
  assign err_double = rs_double_s2;
  assign err_addr   = rs_addr_s2;

endmodule
