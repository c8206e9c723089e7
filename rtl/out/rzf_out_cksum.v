// Checksum column of the output array. Three cycles after the grant of a
// slice's first word, the pass reads C and A of the slice's 16 rows from
// row-state copy rdbank, one row a cycle, and feeds each row with its P row,
// its alpha and the tile's vsum and vabs to the checksum PE. A first slice
// reads nothing and starts from C = A = +0. Cx and Ax leave with the row, the
// pass entry and the tile's non-finite flag.
module rzf_out_cksum (
    clk,
    rst_n,
    eng_clear,
    flt_flush,
    oa_ck_start,
    oa_ck_buf,
    oa_ck_set,
    oa_ck_sub,
    oa_ck_rdbank,
    oa_ck_first,
    ca_rd_en,
    ca_rd_copy,
    ca_rd_row,
    ca_rd_data,
    oa_ck_p_buf,
    oa_ck_p_row,
    oa_ck_load,
    oa_ck_set_busy,
    oa_ck_p,
    oa_ck_alpha,
    oa_ck_vset,
    oa_ck_vsum,
    oa_ck_vabs,
    oa_ck_flag,
    oa_cx_valid,
    oa_cx_row,
    oa_cx_entry,
    oa_cx_flag,
    oa_cx_value
);
  `include "rzf_params.vh"

  localparam BUF_W = 2;
  localparam ROW_P_W = RZF_TILE_KEYS * RZF_P16_W;
  localparam ELEM_W = RZF_FP32_W;
  localparam START_LAG = 2;  // the O base multipliers take their alphas first
  localparam RS_LAT = RZF_RS_RD_LAT;
  localparam PE_LAT = 14;
  localparam OUT_AT = RS_LAT + 1 + PE_LAT;  // pass cycle to Cx and Ax

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire flt_flush;
  input wire oa_ck_start;
  input wire [BUF_W-1:0] oa_ck_buf;
  input wire oa_ck_set;
  input wire [RZF_SUB_W-1:0] oa_ck_sub;
  input wire [RZF_O_BANK_W-1:0] oa_ck_rdbank;
  input wire oa_ck_first;
  output wire ca_rd_en;
  output wire [RZF_O_BANK_W-1:0] ca_rd_copy;
  output wire [RZF_BROW_W-1:0] ca_rd_row;
  input wire [2*ELEM_W-1:0] ca_rd_data;
  output wire [BUF_W-1:0] oa_ck_p_buf;
  output wire [RZF_ROW_W-1:0] oa_ck_p_row;
  output wire oa_ck_load;
  output wire [1:0] oa_ck_set_busy;
  input wire [ROW_P_W-1:0] oa_ck_p;
  input wire [ELEM_W-1:0] oa_ck_alpha;
  output wire oa_ck_vset;
  input wire [RZF_KV_RD_W-1:0] oa_ck_vsum;
  input wire [RZF_KV_RD_W-1:0] oa_ck_vabs;
  input wire oa_ck_flag;
  output wire oa_cx_valid;
  output wire [RZF_ROW_W-1:0] oa_cx_row;
  output wire oa_cx_entry;
  output wire oa_cx_flag;
  output wire [2*ELEM_W-1:0] oa_cx_value;

  // Start, two cycles late
  localparam RECORD_W = BUF_W + 1 + RZF_SUB_W + RZF_O_BANK_W + 1;

  reg [START_LAG:1] ck_start_valid;
  reg [RECORD_W-1:0] ck_start_record[1:START_LAG];

  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_start_valid <= {START_LAG{1'b0}};
    end else if (eng_clear || flt_flush) begin
      ck_start_valid <= {START_LAG{1'b0}};
    end else begin
      ck_start_valid <= {ck_start_valid[START_LAG-1:1], oa_ck_start};
    end
  end

  always @(posedge clk) begin
    ck_start_record[1] <= {oa_ck_buf, oa_ck_set, oa_ck_sub, oa_ck_rdbank, oa_ck_first};
    for (stage = 2; stage <= START_LAG; stage = stage + 1) begin
      ck_start_record[stage] <= ck_start_record[stage-1];
    end
  end

  // Pass, one row a cycle
  reg ck_active;
  reg [RZF_ROW_W-1:0] ck_row;
  reg ck_entry;
  reg [BUF_W-1:0] ck_buf;
  reg ck_set;
  reg [RZF_SUB_W-1:0] ck_sub;
  reg [RZF_O_BANK_W-1:0] ck_rdbank;
  reg ck_first;

  wire ck_begin = ck_start_valid[START_LAG];
  wire ck_last_row = ck_row == {RZF_ROW_W{1'b1}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_active <= 1'b0;
      ck_row <= {RZF_ROW_W{1'b0}};
      ck_entry <= 1'b0;
    end else if (eng_clear || flt_flush) begin
      ck_active <= 1'b0;
      ck_row <= {RZF_ROW_W{1'b0}};
      ck_entry <= 1'b0;
    end else if (ck_begin) begin
      ck_active <= 1'b1;
      ck_row <= {RZF_ROW_W{1'b0}};
      ck_entry <= ~ck_entry;
    end else if (ck_active) begin
      ck_active <= ~ck_last_row;
      ck_row <= ck_row + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (ck_begin) begin
      {ck_buf, ck_set, ck_sub, ck_rdbank, ck_first} <= ck_start_record[START_LAG];
    end
  end

  assign ca_rd_en   = ck_active & ~ck_first;
  assign ca_rd_copy = ck_rdbank;
  assign ca_rd_row  = {ck_sub, ck_row};

  // Rows waiting for C and A. The entry bit toggles at the start of each
  // pass, and the row check toggles its own bit the same way.
  reg [RS_LAT:1] ck_rd_valid;
  reg [RZF_ROW_W-1:0] ck_rd_row[1:RS_LAT];
  reg ck_rd_entry[1:RS_LAT];
  reg [BUF_W-1:0] ck_rd_buf[1:RS_LAT];
  reg ck_rd_set[1:RS_LAT];
  reg ck_rd_first[1:RS_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_rd_valid <= {RS_LAT{1'b0}};
    end else if (eng_clear || flt_flush) begin
      ck_rd_valid <= {RS_LAT{1'b0}};
    end else begin
      ck_rd_valid <= {ck_rd_valid[RS_LAT-1:1], ck_active};
    end
  end

  always @(posedge clk) begin
    ck_rd_row[1]   <= ck_row;
    ck_rd_entry[1] <= ck_entry;
    ck_rd_buf[1]   <= ck_buf;
    ck_rd_set[1]   <= ck_set;
    ck_rd_first[1] <= ck_first;
    for (stage = 2; stage <= RS_LAT; stage = stage + 1) begin
      ck_rd_row[stage]   <= ck_rd_row[stage-1];
      ck_rd_entry[stage] <= ck_rd_entry[stage-1];
      ck_rd_buf[stage]   <= ck_rd_buf[stage-1];
      ck_rd_set[stage]   <= ck_rd_set[stage-1];
      ck_rd_first[stage] <= ck_rd_first[stage-1];
    end
  end

  assign oa_ck_p_buf = ck_rd_buf[RS_LAT];
  assign oa_ck_p_row = ck_rd_row[RS_LAT];
  assign oa_ck_load  = ck_rd_valid[RS_LAT];

  // PE operands
  reg [ROW_P_W-1:0] ck_pe_p;
  reg [ELEM_W-1:0] ck_pe_alpha;
  reg [ELEM_W-1:0] ck_pe_c;
  reg [ELEM_W-1:0] ck_pe_a;
  reg ck_pe_set;

  always @(posedge clk) begin
    if (ck_rd_valid[RS_LAT]) begin
      ck_pe_p <= oa_ck_p;
      ck_pe_alpha <= oa_ck_alpha;
      ck_pe_c <= ck_rd_first[RS_LAT] ? {ELEM_W{1'b0}} : ca_rd_data[0+:ELEM_W];
      ck_pe_a <= ck_rd_first[RS_LAT] ? {ELEM_W{1'b0}} : ca_rd_data[ELEM_W+:ELEM_W];
      ck_pe_set <= ck_rd_set[RS_LAT];
    end
  end

  assign oa_ck_vset = ck_pe_set;

  wire [ELEM_W-1:0] ck_cx;
  wire [ELEM_W-1:0] ck_ax;

  rzf_out_checksum_pe u_pe (
      .clk     (clk),
      .in_p    (ck_pe_p),
      .in_vsum (oa_ck_vsum),
      .in_vabs (oa_ck_vabs),
      .in_alpha(ck_pe_alpha),
      .in_c    (ck_pe_c),
      .in_a    (ck_pe_a),
      .out_cx  (ck_cx),
      .out_ax  (ck_ax)
  );

  // Rows in the PE
  reg [OUT_AT:RS_LAT+1] ck_pe_valid;
  reg [RZF_ROW_W-1:0] ck_pe_row[RS_LAT+1:OUT_AT];
  reg ck_pe_entry[RS_LAT+1:OUT_AT];
  reg ck_pe_flag[RS_LAT+2:OUT_AT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_pe_valid <= {PE_LAT + 1{1'b0}};
    end else if (eng_clear || flt_flush) begin
      ck_pe_valid <= {PE_LAT + 1{1'b0}};
    end else begin
      ck_pe_valid <= {ck_pe_valid[OUT_AT-1:RS_LAT+1], ck_rd_valid[RS_LAT]};
    end
  end

  always @(posedge clk) begin
    ck_pe_row[RS_LAT+1]   <= ck_rd_row[RS_LAT];
    ck_pe_entry[RS_LAT+1] <= ck_rd_entry[RS_LAT];
    ck_pe_flag[RS_LAT+2]  <= oa_ck_flag;
    for (stage = RS_LAT + 2; stage <= OUT_AT; stage = stage + 1) begin
      ck_pe_row[stage]   <= ck_pe_row[stage-1];
      ck_pe_entry[stage] <= ck_pe_entry[stage-1];
    end
    for (stage = RS_LAT + 3; stage <= OUT_AT; stage = stage + 1) begin
      ck_pe_flag[stage] <= ck_pe_flag[stage-1];
    end
  end

  // Operand sets that a row still has to read
  wire [1:0] ck_busy_pass = ck_active ? (2'b01 << ck_set) : 2'b00;
  wire [1:0] ck_busy_read1 = ck_rd_valid[1] ? (2'b01 << ck_rd_set[1]) : 2'b00;
  wire [1:0] ck_busy_read2 = ck_rd_valid[RS_LAT] ? (2'b01 << ck_rd_set[RS_LAT]) : 2'b00;
  wire [1:0] ck_busy_pe = ck_pe_valid[RS_LAT+1] ? (2'b01 << ck_pe_set) : 2'b00;

  assign oa_ck_set_busy = ck_busy_pass | ck_busy_read1 | ck_busy_read2 | ck_busy_pe;

  assign oa_cx_valid = ck_pe_valid[OUT_AT];
  assign oa_cx_row = ck_pe_row[OUT_AT];
  assign oa_cx_entry = ck_pe_entry[OUT_AT];
  assign oa_cx_flag = ck_pe_flag[OUT_AT];
  assign oa_cx_value = {ck_ax, ck_cx};

endmodule
