module rzf_formal_rdma #(
    parameter int FILLS = 8,
    parameter int FILL_W = 3,
    parameter int ID_W = 4,
    parameter int LEN_W = 8,
    parameter int Q_BUFS = 2,
    parameter int KV_SLOTS = 4,
    parameter int EPOCH_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic job_start,
    input logic job_active,
    input logic job_abort,
    input logic dw_valid,
    input logic dw_ready,
    input logic [FILL_W-1:0] dw_fill,
    input logic [FILLS-1:0] tbl_valid,
    input logic [FILLS-1:0] fill_stale,
    input logic [Q_BUFS*EPOCH_W-1:0] buf_epoch_q,
    input logic [KV_SLOTS*EPOCH_W-1:0] buf_epoch_kv,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic [ID_W-1:0] m_axi_arid,
    input logic [LEN_W-1:0] m_axi_arlen,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic [ID_W-1:0] m_axi_rid,
    input logic m_axi_rlast
);
  localparam int IDS = 1 << ID_W;

  // Reset in the first cycle
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb if (first_cycle) assume (!rst_n);

  // One job: started once after reset, then active without abort or clear
  logic job_started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_started <= 1'b0;
    end else if (job_start) begin
      job_started <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!eng_clear);
      assume (!job_abort);
      assume (!(job_start && job_started));
      assume (job_active == job_started);
    end
  end

  // Read slave: one burst per ID, beats only for an open burst, last on the
  // last beat
  logic [IDS-1:0] burst_open;
  logic [LEN_W-1:0] beats_left[IDS];
  logic ar_fire;
  logic r_fire;
  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign r_fire = m_axi_rvalid && m_axi_rready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_open <= '0;
      for (int id = 0; id < IDS; id++) beats_left[id] <= '0;
    end else begin
      if (r_fire) begin
        if (m_axi_rlast) burst_open[m_axi_rid] <= 1'b0;
        beats_left[m_axi_rid] <= beats_left[m_axi_rid] - 1'b1;
      end
      if (ar_fire) begin
        burst_open[m_axi_arid] <= 1'b1;
        beats_left[m_axi_arid] <= m_axi_arlen;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(ar_fire && burst_open[m_axi_arid]));
      assume (!(m_axi_rvalid && !burst_open[m_axi_rid]));
      assume (!(m_axi_rvalid && m_axi_rlast != (beats_left[m_axi_rid] == '0)));
    end
  end

  // A buffer's epoch holds or moves on by one
  logic [Q_BUFS*EPOCH_W-1:0] epoch_q_prev;
  logic [KV_SLOTS*EPOCH_W-1:0] epoch_kv_prev;

  always_ff @(posedge clk) begin
    epoch_q_prev  <= buf_epoch_q;
    epoch_kv_prev <= buf_epoch_kv;
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      for (int b = 0; b < Q_BUFS; b++) begin
        assume (buf_epoch_q[b*EPOCH_W+:EPOCH_W] == epoch_q_prev[b*EPOCH_W+:EPOCH_W] ||
                buf_epoch_q[b*EPOCH_W+:EPOCH_W] == epoch_q_prev[b*EPOCH_W+:EPOCH_W] + 1'b1);
      end
      for (int b = 0; b < KV_SLOTS; b++) begin
        assume (buf_epoch_kv[b*EPOCH_W+:EPOCH_W] == epoch_kv_prev[b*EPOCH_W+:EPOCH_W] ||
                buf_epoch_kv[b*EPOCH_W+:EPOCH_W] == epoch_kv_prev[b*EPOCH_W+:EPOCH_W] + 1'b1);
      end
    end
  end

  // No stale epoch writes a live buffer
  logic dw_write;
  assign dw_write = dw_valid && dw_ready;

  always @(posedge clk) begin
    if (rst_n) begin
      f_no_stale_write : assert (!(dw_write && (!tbl_valid[dw_fill] || fill_stale[dw_fill])));
    end
  end

endmodule
