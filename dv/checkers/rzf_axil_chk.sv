// AXI4-Lite slave protocol checker for the register port
module rzf_axil_chk #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic [ADDR_W-1:0] awaddr,
    input logic wvalid,
    input logic wready,
    input logic [DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic bvalid,
    input logic bready,
    input logic [1:0] bresp,
    input logic arvalid,
    input logic arready,
    input logic [ADDR_W-1:0] araddr,
    input logic rvalid,
    input logic rready,
    input logic [DATA_W-1:0] rdata,
    input logic [1:0] rresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Transfers accepted and answered
  int aw_count;
  int w_count;
  int b_count;
  int ar_count;
  int r_count;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      aw_count <= aw_count + int'(awvalid && awready);
      w_count  <= w_count + int'(wvalid && wready);
      b_count  <= b_count + int'(bvalid && bready);
      ar_count <= ar_count + int'(arvalid && arready);
      r_count  <= r_count + int'(rvalid && rready);
    end
  end

  // Master side: requests held and stable
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      awaddr
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb}
  ));
  a_ar_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      araddr
  ));

  // Slave side: responses held and stable, legal codes
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      bresp
  ));
  a_r_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rdata, rresp}
  ));
  a_b_code :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> bresp == RESP_OKAY || bresp == RESP_SLVERR);
  a_r_code :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> rresp == RESP_OKAY || rresp == RESP_SLVERR);
  a_r_slverr_zero :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && rresp == RESP_SLVERR |-> rdata == '0);

  // One write and one read at a time; a response only for a whole request
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count - b_count <= 1 && w_count - b_count <= 1);
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) ar_count - r_count <= 1);
  a_b_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> aw_count > b_count && w_count > b_count);
  a_r_after_request :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> ar_count > r_count);

  // Reset; checked from the second cycle, because a reset that starts low
  // from random initial state gives the flops no falling edge in simulation
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !awready && !wready && !arready && !bvalid && !rvalid);

endmodule

bind rzf_regs rzf_axil_chk u_rzf_axil_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(s_axil_awvalid),
    .awready(s_axil_awready),
    .awaddr (s_axil_awaddr),
    .wvalid (s_axil_wvalid),
    .wready (s_axil_wready),
    .wdata  (s_axil_wdata),
    .wstrb  (s_axil_wstrb),
    .bvalid (s_axil_bvalid),
    .bready (s_axil_bready),
    .bresp  (s_axil_bresp),
    .arvalid(s_axil_arvalid),
    .arready(s_axil_arready),
    .araddr (s_axil_araddr),
    .rvalid (s_axil_rvalid),
    .rready (s_axil_rready),
    .rdata  (s_axil_rdata),
    .rresp  (s_axil_rresp)
);
