// AXI4-Lite slave port of the register file. One write and one read are
// served at a time, each from its own captured request. A write executes in
// the cycle after both its address and data are held and a read in the cycle
// after its address is held, and the response registers take the result.
module rzf_regs_axil (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
    wr_do,
    wr_offset,
    wr_data,
    wr_strb,
    wr_mapped,
    rd_do,
    rd_offset,
    rd_value,
    rd_mapped
);
  `include "rzf_params.vh"

  localparam AW = RZF_AXIL_ADDR_W;
  localparam DW = RZF_AXIL_DATA_W;
  localparam SW = DW / 8;
  localparam WORD_LSB = 2;

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  input wire clk;
  input wire rst_n;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  // The byte offset bits of the word-aligned registers and the protection
  // attributes are not decoded.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [DW-1:0] s_axil_wdata;
  input wire [SW-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  // Same for reads
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [AW-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [DW-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;

  output wire wr_do;
  output wire [AW-1:0] wr_offset;
  output wire [DW-1:0] wr_data;
  output wire [SW-1:0] wr_strb;
  input wire wr_mapped;
  output wire rd_do;
  output wire [AW-1:0] rd_offset;
  input wire [DW-1:0] rd_value;
  input wire rd_mapped;

  // AXI4-Lite request capture
  reg axil_awready_q;
  reg axil_wready_q;
  reg axil_bvalid_q;
  reg [1:0] axil_bresp_q;
  reg axil_arready_q;
  reg axil_rvalid_q;
  reg [1:0] axil_rresp_q;
  reg [DW-1:0] axil_rdata_q;
  reg axil_aw_held;
  reg axil_w_held;
  reg axil_ar_held;
  reg [AW-1:WORD_LSB] axil_aw_addr;
  reg [DW-1:0] axil_w_data;
  reg [SW-1:0] axil_w_strb;
  reg [AW-1:WORD_LSB] axil_ar_addr;

  wire axil_aw_fire = s_axil_awvalid & axil_awready_q;
  wire axil_w_fire = s_axil_wvalid & axil_wready_q;
  wire axil_b_fire = axil_bvalid_q & s_axil_bready;
  wire axil_ar_fire = s_axil_arvalid & axil_arready_q;
  wire axil_r_fire = axil_rvalid_q & s_axil_rready;
  wire axil_wr_do = axil_aw_held & axil_w_held;
  wire axil_rd_do = axil_ar_held;

  wire axil_aw_held_nxt = axil_aw_fire | (axil_aw_held & ~axil_wr_do);
  wire axil_w_held_nxt = axil_w_fire | (axil_w_held & ~axil_wr_do);
  wire axil_bvalid_nxt = axil_wr_do | (axil_bvalid_q & ~axil_b_fire);
  wire axil_rvalid_nxt = axil_rd_do | (axil_rvalid_q & ~axil_r_fire);


  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      axil_awready_q <= 1'b0;
      axil_wready_q <= 1'b0;
      axil_bvalid_q <= 1'b0;
      axil_bresp_q <= RESP_OKAY;
      axil_arready_q <= 1'b0;
      axil_rvalid_q <= 1'b0;
      axil_rresp_q <= RESP_OKAY;
      axil_rdata_q <= {DW{1'b0}};
      axil_aw_held <= 1'b0;
      axil_w_held <= 1'b0;
      axil_ar_held <= 1'b0;
    end else begin
      axil_aw_held <= axil_aw_held_nxt;
      axil_w_held <= axil_w_held_nxt;
      axil_bvalid_q <= axil_bvalid_nxt;
      axil_awready_q <= ~axil_aw_held_nxt & ~axil_bvalid_nxt;
      axil_wready_q <= ~axil_w_held_nxt & ~axil_bvalid_nxt;
      if (axil_wr_do) begin
        axil_bresp_q <= wr_mapped ? RESP_OKAY : RESP_SLVERR;
      end

      axil_ar_held   <= axil_ar_fire;
      axil_rvalid_q  <= axil_rvalid_nxt;
      axil_arready_q <= ~axil_ar_fire & ~axil_rvalid_nxt;
      if (axil_rd_do) begin
        axil_rresp_q <= rd_mapped ? RESP_OKAY : RESP_SLVERR;
        axil_rdata_q <= rd_mapped ? rd_value : {DW{1'b0}};
      end
    end
  end

  // Request payloads
  always @(posedge clk) begin
    if (axil_aw_fire) begin
      axil_aw_addr <= s_axil_awaddr[AW-1:WORD_LSB];
    end
    if (axil_w_fire) begin
      axil_w_data <= s_axil_wdata;
      axil_w_strb <= s_axil_wstrb;
    end
    if (axil_ar_fire) begin
      axil_ar_addr <= s_axil_araddr[AW-1:WORD_LSB];
    end
  end

  // Outputs
  assign s_axil_awready = axil_awready_q;
  assign s_axil_wready = axil_wready_q;
  assign s_axil_bvalid = axil_bvalid_q;
  assign s_axil_bresp = axil_bresp_q;
  assign s_axil_arready = axil_arready_q;
  assign s_axil_rvalid = axil_rvalid_q;
  assign s_axil_rdata = axil_rdata_q;
  assign s_axil_rresp = axil_rresp_q;

  assign wr_do = axil_wr_do;
  assign wr_offset = {axil_aw_addr, {WORD_LSB{1'b0}}};
  assign wr_data = axil_w_data;
  assign wr_strb = axil_w_strb;
  assign rd_do = axil_rd_do;
  assign rd_offset = {axil_ar_addr, {WORD_LSB{1'b0}}};

endmodule
