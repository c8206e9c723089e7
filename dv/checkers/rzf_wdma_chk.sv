// Bound checker for rzf_wdma: input handshakes, buffer and queue invariants,
// and the compared stream of the address generator pair
module rzf_wdma_chk #(
    parameter int HasSafety = 1,
    parameter int WalkLast  = 139
) (
    input logic clk,
    input logic rst_n,
    input logic job_abort,
    input logic eng_clear,
    input logic flt_fatal,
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
    input logic wf_room,
    input logic main_take,
    input logic gate_push,
    input logic pack_take,
    input logic pair_mismatch,
    input logic rec_busy,
    input logic ls_mismatch,
    input logic ls_selftest,
    input logic aw_load_burst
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

  // A fatal engine stays closed after its record, until the engine reset
  a_nw_closed_in_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) flt_fatal |=> !nw_ready);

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

  // Compared stream. A beat enters the compared queue only with the
  // comparator low and outside a recovery, never more beats than the main
  // copy handed over four or more cycles before, and the packer, and so the
  // buffer and AW, take nothing that did not pass that queue.
  localparam int LAG = 4;
  longint main_takes;
  longint gate_pushes;
  longint pack_takes;
  longint main_takes_lag[LAG];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_takes  <= 0;
      gate_pushes <= 0;
      pack_takes  <= 0;
      for (int i = 0; i < LAG; i++) main_takes_lag[i] <= 0;
    end else begin
      main_takes <= main_takes + longint'(main_take);
      gate_pushes <= gate_pushes + longint'(gate_push);
      pack_takes <= pack_takes + longint'(pack_take);
      main_takes_lag[0] <= main_takes + longint'(main_take);
      for (int i = 1; i < LAG; i++) main_takes_lag[i] <= main_takes_lag[i-1];
    end
  end

  if (HasSafety != 0) begin : g_pair_checks
    a_push_compared :
    assert property (@(posedge clk) disable iff (!rst_n) gate_push |-> !pair_mismatch && !rec_busy);
    a_push_after_lag :
    assert property (@(posedge clk) disable iff (!rst_n)
      gate_pushes + longint'(gate_push) <= main_takes_lag[LAG-1]);
    a_pack_after_push :
    assert property (@(posedge clk) disable iff (!rst_n)
      pack_takes + longint'(pack_take) <= gate_pushes);
    // The comparator's walk window, from the cycle after an accepted
    // self-test pulse, in which the fault manager reads the comparator's
    // level. Outside it a report is a one-cycle pulse per recovery.
    logic [7:0] walk_left;
    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) walk_left <= '0;
      else if (ls_selftest && walk_left == 0) walk_left <= 8'(WalkLast);
      else if (walk_left != 0) walk_left <= walk_left - 8'd1;
    end

    a_mismatch_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_left == 0 && ls_mismatch |=> !ls_mismatch || walk_left != 0);
    a_walk_level :
    assert property (@(posedge clk) disable iff (!rst_n)
      walk_left != 0 |-> ls_mismatch == pair_mismatch);
  end else begin : g_single_checks
    a_no_mismatch :
    assert property (@(posedge clk) disable iff (!rst_n) !ls_mismatch);
  end

  // Every burst loaded into AW follows at least one compared beat
  a_aw_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n) aw_load_burst |-> pack_takes > 0);

endmodule

bind rzf_wdma rzf_wdma_chk #(
    .HasSafety(RZF_HAS_SAFETY),
    .WalkLast (RZF_LS_ST_CYCLES - 1)
) u_rzf_wdma_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_abort    (job_abort),
    .eng_clear    (eng_clear),
    .flt_fatal    (flt_fatal),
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
    .meta_push    (u_addr_pair.u_main.addr_valid_s6),
    .meta_room    (u_addr_pair.u_main.u_meta_fifo.in_ready),
    .track_push   (aw_load),
    .track_room   (u_track_fifo.in_ready),
    .length_push  (u_buf.bq_fire),
    .length_room  (u_buf.u_length_fifo.in_ready),
    .wf_push      (u_buf.buf_rd_valid_s1),
    .wf_room      (u_buf.u_w_fifo.in_ready),
    .main_take    (u_addr_pair.out_valid & u_addr_pair.out_ready),
    .gate_push    (wdma_gate_push),
    .pack_take    (u_pack.in_valid & u_pack.in_ready & ~u_pack.flush),
    .pair_mismatch(u_addr_pair.ls_mismatch),
    .rec_busy     (wdma_rec_busy),
    .ls_mismatch  (ls_mismatch),
    .ls_selftest  (ls_selftest),
    .aw_load_burst(aw_load_burst)
);
