// Bound checker for rzf_wdma: input handshakes, buffer and queue invariants
module rzf_wdma_chk (
    input logic clk,
    input logic rst_n,
    input logic job_abort,
    input logic eng_clear,
    input logic nw_valid,
    input logic nw_ready,
    input logic [570:0] nw_payload,
    input logic cpl_valid,
    input logic cpl_ready,
    input logic [551:0] cpl_payload,
    input logic wr_idle,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic [9:0] buf_wr_ptr,
    input logic [9:0] buf_rd_ptr,
    input logic [9:0] buf_load_ptr,
    input logic bq_fire,
    input logic [5:0] bq_beats_m1,
    input logic meta_push,
    input logic meta_room,
    input logic track_push,
    input logic track_room,
    input logic length_push,
    input logic length_room,
    input logic wf_push,
    input logic wf_room
);

  localparam int BUFFER_BEATS = 512;

  logic [9:0] buffered;
  logic [9:0] loaded;
  assign buffered = buf_wr_ptr - buf_rd_ptr;
  assign loaded   = buf_load_ptr - buf_rd_ptr;

  // Normalizer beats; an abort or clear may withdraw them
  a_nw_held :
  assert property (@(posedge clk) disable iff (!rst_n || job_abort || eng_clear) nw_valid && !nw_ready |=> nw_valid);
  a_nw_stable :
  assert property (@(posedge clk) disable iff (!rst_n || job_abort || eng_clear)
    nw_valid && !nw_ready |=> $stable(
      nw_payload
  ));
  a_nw_closed_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) job_abort |=> !nw_ready);

  // Completion records
  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready |=> cpl_valid);
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready |=> $stable(
      cpl_payload
  ));
  a_cpl_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_ready |-> wr_idle);

  // Idle means nothing on the bus
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) wr_idle |-> !m_axi_awvalid && !m_axi_wvalid);

  // Buffer: a burst goes to AW only with all of its beats written
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(buffered) <= BUFFER_BEATS);
  a_loaded_within_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) loaded <= buffered);
  a_burst_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
    bq_fire |-> int'(10'(buffered - loaded)) >= int'(bq_beats_m1) + 1);

  // Queues that rely on a bound elsewhere never fill
  a_meta_room :
  assert property (@(posedge clk) disable iff (!rst_n) meta_push |-> meta_room);
  a_track_room :
  assert property (@(posedge clk) disable iff (!rst_n) track_push |-> track_room);
  a_length_room :
  assert property (@(posedge clk) disable iff (!rst_n) length_push |-> length_room);
  a_w_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) wf_push |-> wf_room);

endmodule

bind rzf_wdma rzf_wdma_chk u_rzf_wdma_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_abort    (job_abort),
    .eng_clear    (eng_clear),
    .nw_valid     (nw_valid),
    .nw_ready     (nw_ready),
    .nw_payload   ({nw_kind, nw_head, nw_row, nw_beat, nw_last, nw_eod, nw_rows, nw_data}),
    .cpl_valid    (cpl_valid),
    .cpl_ready    (cpl_ready),
    .cpl_payload  ({cpl_addr, cpl_data}),
    .wr_idle      (wr_idle),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_wvalid (m_axi_wvalid),
    .buf_wr_ptr   (u_buf.buf_wr_ptr),
    .buf_rd_ptr   (u_buf.buf_rd_ptr),
    .buf_load_ptr (u_buf.buf_load_ptr),
    .bq_fire      (u_buf.bq_fire),
    .bq_beats_m1  (u_buf.bq_beats_m1),
    .meta_push    (u_addr.addr_valid_s6),
    .meta_room    (u_addr.u_meta_fifo.in_ready),
    .track_push   (aw_load),
    .track_room   (u_track_fifo.in_ready),
    .length_push  (u_buf.bq_fire),
    .length_room  (u_buf.u_length_fifo.in_ready),
    .wf_push      (u_buf.buf_rd_valid_s1),
    .wf_room      (u_buf.u_w_fifo.in_ready)
);
