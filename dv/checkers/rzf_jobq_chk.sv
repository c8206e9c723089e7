// Bound checker for rzf_jobq: fetch and record handshakes, job signals, ring,
// restarts, control-state error
module rzf_jobq_chk (
    input logic clk,
    input logic rst_n,
    input logic dsc_req_valid,
    input logic dsc_req_ready,
    input logic [39:0] dsc_req_addr,
    input logic dsc_rsp_valid,
    input logic dsc_rsp_last,
    input logic cpl_valid,
    input logic cpl_ready,
    input logic [551:0] cpl_payload,
    input logic cpl_done,
    input logic [1023:0] job_desc,
    input logic job_active,
    input logic job_start,
    input logic job_abort,
    input logic job_abort_due,
    input logic eng_clear,
    input logic seq_idle,
    input logic rd_idle,
    input logic wr_idle,
    input logic [3:0] ring_log2,
    input logic [12:0] head,
    input logic [12:0] tail,
    input logic resetting,
    input logic desc_uncorrectable,
    input logic flt_fatal,
    input logic flt_restart,
    input logic jq_restarted,
    input logic jq_ctl_err
);

  logic [12:0] index_mask;
  logic [13:0] capacity;
  assign index_mask = ~(13'h1FFF << (ring_log2 + 4'd1));
  assign capacity   = 14'd1 << ring_log2;

  // Requests and responses in flight, restarts not yet answered, and whether
  // the engine has stopped with uncommitted slices since the last clear
  int   fetches;
  int   records;
  int   restarts;
  logic stopped;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetches  <= 0;
      records  <= 0;
      restarts <= 0;
      stopped  <= 1'b0;
    end else begin
      fetches <= fetches + int'(dsc_req_valid && dsc_req_ready) - int'(dsc_rsp_valid && dsc_rsp_last);
      records <= records + int'(cpl_valid && cpl_ready) - int'(cpl_done);
      restarts <= restarts + int'(flt_restart) - int'(jq_restarted);
      stopped <= !eng_clear && (stopped || flt_fatal || flt_restart);
    end
  end

  // Descriptor fetch
  a_dsc_held :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_req_valid && !dsc_req_ready |=> dsc_req_valid);
  a_dsc_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_req_valid && !dsc_req_ready |=> $stable(
      dsc_req_addr
  ));
  a_dsc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_req_valid |-> dsc_req_addr[6:0] == 7'd0);
  a_one_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) fetches <= 1);
  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_rsp_valid |-> fetches == 1);

  // Records: one in flight, offered only once the writes are done
  a_cpl_held :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready |=> cpl_valid);
  a_cpl_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cpl_valid && !cpl_ready |=> $stable(
      cpl_payload
  ));
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) records <= 1 && records >= 0);
  a_record_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cpl_valid) |-> $past(wr_idle));

  // Job signals
  a_start_active :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> job_active);
  a_desc_stable :
  assert property (@(posedge clk) disable iff (!rst_n || desc_uncorrectable) job_active && $past(
      job_active
  ) && !job_start |-> $stable(
      job_desc
  ));
  a_abort_reason :
  assert property (@(posedge clk) disable iff (!rst_n) job_abort |-> job_active || resetting || eng_clear);
  // The fault manager sees an abort of a running job from the cycle that
  // decides it; only the job queue's own restart and the reset of a job
  // whose record is out rise without it
  a_abort_due :
  assert property (@(posedge clk) disable iff (!rst_n) job_abort |-> job_abort_due);
  a_abort_due_ahead :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(job_abort) && job_active |-> $past(
      job_abort_due || flt_restart
  ));
  a_clear_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) eng_clear |-> job_abort);
  // After a restart request the sequencer keeps its slices until the clear,
  // so only the AXI side must be idle. A fatal fault keeps them too, but its
  // clear waits for the fault manager's flush, which comes in on seq_idle.
  a_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eng_clear |-> $past(
      (seq_idle || (stopped && !flt_fatal)) && rd_idle && wr_idle
  ));
  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) eng_clear |=> !eng_clear);

  // Every restart request is answered once, and a restarted job starts again
  // in the cycle of the answer or not at all
  a_restart_one :
  assert property (@(posedge clk) disable iff (!rst_n) restarts >= 0 && restarts <= 1);
  a_restart_answered :
  assert property (@(posedge clk) disable iff (!rst_n) jq_restarted |-> restarts == 1);
  a_restart_clean :
  assert property (@(posedge clk) disable iff (!rst_n) job_start && restarts == 1 |-> jq_restarted);

  // A control-state difference is held until rst_n
  a_ctl_err_held :
  assert property (@(posedge clk) disable iff (!rst_n) jq_ctl_err |=> jq_ctl_err);

  // Ring indices stay in range and the ring never holds more than its size
  a_head_range :
  assert property (@(posedge clk) disable iff (!rst_n) (head & ~index_mask) == 13'd0);
  a_tail_range :
  assert property (@(posedge clk) disable iff (!rst_n) (tail & ~index_mask) == 13'd0);
  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, (tail - head) & index_mask} <= capacity)
  else $error("rzf_jobq_chk: head %0d tail %0d with 2^%0d entries", head, tail, ring_log2);

endmodule

bind rzf_jobq rzf_jobq_chk u_rzf_jobq_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .dsc_req_valid     (dsc_req_valid),
    .dsc_req_ready     (dsc_req_ready),
    .dsc_req_addr      (dsc_req_addr),
    .dsc_rsp_valid     (dsc_rsp_valid),
    .dsc_rsp_last      (dsc_rsp_last),
    .cpl_valid         (cpl_valid),
    .cpl_ready         (cpl_ready),
    .cpl_payload       ({cpl_addr, cpl_data}),
    .cpl_done          (cpl_done),
    .job_desc          (job_desc),
    .job_active        (job_active),
    .job_start         (job_start),
    .job_abort         (job_abort),
    .job_abort_due     (job_abort_due),
    .eng_clear         (eng_clear),
    .seq_idle          (seq_idle),
    .rd_idle           (rd_idle),
    .wr_idle           (wr_idle),
    .ring_log2         (reg_ring_log2),
    .head              (jq_head),
    .tail              (jq_tail),
    .resetting         (jq_resetting),
    .desc_uncorrectable(run_loaded && run_double),
    .flt_fatal         (flt_fatal),
    .flt_restart       (flt_restart),
    .jq_restarted      (jq_restarted),
    .jq_ctl_err        (jq_ctl_err)
);
