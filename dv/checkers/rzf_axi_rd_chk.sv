// AXI4 read-channel checker for the engine's master port
module rzf_axi_rd_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         arvalid,
    input logic         arready,
    input logic [  3:0] arid,
    input logic [ 39:0] araddr,
    input logic [  7:0] arlen,
    input logic [  2:0] arsize,
    input logic [  1:0] arburst,
    input logic [  3:0] arcache,
    input logic [  2:0] arprot,
    input logic         rvalid,
    input logic         rready,
    input logic [  3:0] rid,
    input logic [511:0] rdata,
    input logic [  1:0] rresp,
    input logic         rlast
);

  localparam int Ids = 16;
  localparam int MaxBeats = 64;
  localparam int PageBytes = 4096;
  localparam int BeatBytes = 64;

  logic ar_fire;
  logic r_fire;
  assign ar_fire = arvalid && arready;
  assign r_fire  = rvalid && rready;

  // Reset: no valid and no ready while reset is asserted
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !arvalid && !rready);

  // Address channel
  a_ar_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid);

  a_ar_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot}
  ));

  a_ar_fixed_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> arsize == 3'd6 && arburst == 2'b01 && arcache == 4'b0011 && arprot == 3'b000);

  a_ar_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> araddr[5:0] == 6'd0);

  a_ar_length :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> int'(arlen) + 1 <= MaxBeats);

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> int'(araddr[11:0]) + (int'(arlen) + 1) * BeatBytes <= PageBytes);

  // Outstanding reads: one per ID, so at most 16
  logic [Ids-1:0] outstanding;
  int beats_left[Ids];
  int count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
      for (int i = 0; i < Ids; i++) beats_left[i] <= 0;
    end else begin
      if (ar_fire) begin
        outstanding[arid] <= 1'b1;
        beats_left[arid]  <= int'(arlen) + 1;
      end
      if (r_fire) begin
        beats_left[rid] <= beats_left[rid] - 1;
        if (rlast) outstanding[rid] <= 1'b0;
      end
    end
  end

  assign count = $countones(outstanding);

  a_one_per_id :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !outstanding[arid]);

  a_at_most_sixteen :
  assert property (@(posedge clk) disable iff (!rst_n) count <= Ids);

  // Data channel, as the slave must drive it
  a_r_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid);

  a_r_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> $stable(
      {rid, rdata, rresp, rlast}
  ));

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> outstanding[rid]);

  a_r_last_on_count :
  assert property (@(posedge clk) disable iff (!rst_n) r_fire |-> rlast == (beats_left[rid] == 1));

endmodule

bind rzf_rdma rzf_axi_rd_chk u_rzf_axi_rd_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .arid   (m_axi_arid),
    .araddr (m_axi_araddr),
    .arlen  (m_axi_arlen),
    .arsize (m_axi_arsize),
    .arburst(m_axi_arburst),
    .arcache(m_axi_arcache),
    .arprot (m_axi_arprot),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready),
    .rid    (m_axi_rid),
    .rdata  (m_axi_rdata),
    .rresp  (m_axi_rresp),
    .rlast  (m_axi_rlast)
);
