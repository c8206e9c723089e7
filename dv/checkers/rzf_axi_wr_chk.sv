// AXI4 write-channel protocol checker for the engine's write master
module rzf_axi_wr_chk #(
    parameter int ADDR_W = 40,
    parameter int DATA_W = 512,
    parameter int ID_W = 4,
    parameter int MAX_OUTSTANDING = 8,
    parameter int MAX_BEATS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic [ID_W-1:0] awid,
    input logic [ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic wvalid,
    input logic wready,
    input logic [DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic [ID_W-1:0] bid,
    input logic [1:0] bresp
);

  localparam logic [2:0] SIZE_64 = 3'd6;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam int PAGE_BEATS = 4096 / 64;

  logic aw_fire;
  logic w_fire;
  logic b_fire;
  assign aw_fire = awvalid && awready;
  assign w_fire  = wvalid && wready;
  assign b_fire  = bvalid && bready;

  // Burst bookkeeping: W bursts are matched with AW bursts in order, and data
  // may come before its address.
  int aw_lengths[$];
  int w_lengths[$];
  int w_beats;
  int aw_count;
  int w_done_count;
  int b_count;
  logic w_in_burst;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_lengths.delete();
      w_lengths.delete();
      w_beats <= 0;
      aw_count <= 0;
      w_done_count <= 0;
      b_count <= 0;
      w_in_burst <= 1'b0;
    end else begin
      // A W burst whose address is known must end exactly on its last beat.
      if (w_fire && aw_lengths.size() > w_lengths.size()) begin
        a_wlast_position_known :
        assert (wlast == (w_beats + 1 == aw_lengths[w_lengths.size()]))
        else
          $error(
              "rzf_axi_wr_chk: wlast %0d on beat %0d of %0d",
              wlast,
              w_beats + 1,
              aw_lengths[w_lengths.size()]
          );
      end

      if (aw_fire) begin
        aw_lengths.push_back(int'(awlen) + 1);
        aw_count <= aw_count + 1;
      end
      if (w_fire) begin
        w_in_burst <= !wlast;
        if (wlast) begin
          w_lengths.push_back(w_beats + 1);
          w_beats <= 0;
          w_done_count <= w_done_count + 1;
        end else begin
          w_beats <= w_beats + 1;
        end
      end
      if (b_fire) b_count <= b_count + 1;

      // Compare finished W bursts with their addresses
      while (aw_lengths.size() > 0 && w_lengths.size() > 0) begin
        a_wlast_position :
        assert (aw_lengths[0] == w_lengths[0])
        else
          $error(
              "rzf_axi_wr_chk: W burst of %0d beats for an AW of %0d", w_lengths[0], aw_lengths[0]
          );
        void'(aw_lengths.pop_front());
        void'(w_lengths.pop_front());
      end
    end
  end

  // Handshake stability
  a_aw_held :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid);
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot}
  ));
  a_w_held :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid);
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> $stable(
      {wdata, wstrb, wlast}
  ));
  a_b_held :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid);
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> $stable({bid, bresp}));

  // Burst shape
  a_aw_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> awsize == SIZE_64 && awburst == BURST_INCR && awid == '0 && awcache == CACHE_MODIFIABLE &&
    awprot == 3'b000);
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> awaddr[5:0] == 6'd0);
  a_aw_length :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> int'(awlen) < MAX_BEATS);
  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> int'(awaddr[11:6]) + int'(awlen) < PAGE_BEATS);

  // Outstanding bursts and responses
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) aw_count - b_count <= MAX_OUTSTANDING);
  a_b_after_burst :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> b_count < aw_count && b_count < w_done_count);

  // Once a burst's W has started it runs without gaps, which needs its whole
  // data to be on hand when it starts.
  a_w_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) w_in_burst |-> wvalid);

  // Reset; checked from the second cycle, because a reset that starts low
  // from random initial state gives the flops no falling edge in simulation
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !awvalid && !wvalid && !bready);

endmodule

bind rzf_wdma rzf_axi_wr_chk u_rzf_axi_wr_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(m_axi_awvalid),
    .awready(m_axi_awready),
    .awid   (m_axi_awid),
    .awaddr (m_axi_awaddr),
    .awlen  (m_axi_awlen),
    .awsize (m_axi_awsize),
    .awburst(m_axi_awburst),
    .awcache(m_axi_awcache),
    .awprot (m_axi_awprot),
    .wvalid (m_axi_wvalid),
    .wready (m_axi_wready),
    .wdata  (m_axi_wdata),
    .wstrb  (m_axi_wstrb),
    .wlast  (m_axi_wlast),
    .bvalid (m_axi_bvalid),
    .bready (m_axi_bready),
    .bid    (m_axi_bid),
    .bresp  (m_axi_bresp)
);
