// Job queue with behavioural read DMA, sequencer and write DMA around it
module tb_jobq_ring #(
    parameter int RZF_HAS_FP8  = 1,
    parameter int RZF_HAS_BIAS = 1
);

  // Interface chapter constants
  localparam int W_FLAGS = 0;
  localparam int W_COMPLETION = 18;
  localparam int W_TAG = 30;
  localparam int F_IRQ_ON_DONE = 23;
  localparam logic [7:0] ST_OK = 8'h00;
  localparam logic [7:0] ST_DESC_ERROR = 8'h01;
  localparam logic [7:0] ST_READ_ERROR = 8'h02;
  localparam logic [7:0] ST_WRITE_ERROR = 8'h03;
  localparam logic [7:0] ST_UNCORRECTABLE = 8'h04;
  localparam logic [7:0] ST_TIMEOUT = 8'h05;
  localparam logic [7:0] ST_FATAL = 8'h06;
  localparam int NAN_BIT = 8;
  localparam int MASKED_BIT = 9;
  localparam int OVERFLOW_BIT = 10;
  localparam int RECOVERED_BIT = 11;
  localparam int CORRECTED_BIT = 12;
  localparam int BUILD_CFG = 4 + (RZF_HAS_BIAS != 0 ? 2 : 0) + (RZF_HAS_FP8 != 0 ? 1 : 0);
  localparam longint RING_BASE = 64'h00_4000_0000;
  localparam int TIMEOUT = 20000;

  // Error kinds a scripted job can raise
  localparam int E_NONE = 0;
  localparam int E_READ = 1;
  localparam int E_WRITE = 2;
  localparam int E_SPAD = 3;
  localparam int E_TIMEOUT = 4;
  localparam int E_FATAL = 5;
  localparam int E_FLIP = 6;  // raised by a flip in the descriptor store, not by a unit

  logic clk = 1'b0;
  always #5 clk = ~clk;
  // Reset starts high so that its fall reaches the asynchronous resets.
  logic rst_n = 1'b1;

  // Register-side inputs
  logic reg_enable = 1'b0;
  logic reg_stop_on_error = 1'b0;
  logic reg_eng_reset = 1'b0;
  logic reg_resume = 1'b0;
  logic [39:0] reg_ring_base = RING_BASE[39:0];
  logic [3:0] reg_ring_log2 = 4'd2;
  logic reg_ring_size_wr = 1'b0;
  logic reg_tail_wr = 1'b0;
  logic [12:0] reg_tail_value = '0;
  logic [12:0] jq_head;
  logic [12:0] jq_tail;
  logic jq_busy;
  logic jq_halted;
  logic jq_resetting;
  logic jq_queue_empty;
  logic jq_doorbell_err;
  logic jq_done;
  logic [31:0] jq_done_word0;
  logic jq_done_irq;
  logic jq_done_bus_err;
  logic [39:0] jq_done_err_addr;
  logic jq_halt;
  logic jq_cleared;

  logic [1023:0] job_desc;
  logic job_active;
  logic job_start;
  logic job_abort;
  logic job_abort_due;
  logic eng_clear;
  logic seq_done = 1'b0;
  logic seq_idle = 1'b1;
  logic rd_idle = 1'b1;
  logic wr_idle = 1'b1;
  logic dsc_req_valid;
  logic dsc_req_ready = 1'b0;
  logic [39:0] dsc_req_addr;
  logic dsc_rsp_valid = 1'b0;
  logic [511:0] dsc_rsp_data = '0;
  logic dsc_rsp_last = 1'b0;
  logic dsc_rsp_err = 1'b0;
  logic cpl_valid;
  logic cpl_ready = 1'b0;
  logic [39:0] cpl_addr;
  logic [511:0] cpl_data;
  logic auto_done = 1'b0;
  logic manual_done = 1'b0;
  logic cpl_err = 1'b0;
  logic rd_err = 1'b0;
  logic [39:0] rd_err_addr = '0;
  logic wr_err = 1'b0;
  logic [39:0] wr_err_addr = '0;
  logic spad_uncorrectable = 1'b0;
  logic cmt_timeout = 1'b0;
  logic nrm_nan = 1'b0;
  logic nrm_overflow = 1'b0;
  logic [4:0] nrm_masked = '0;
  logic flt_fatal = 1'b0;
  logic flt_rollback = 1'b0;
  logic flt_corrected = 1'b0;
  logic flt_restart = 1'b0;
  logic jq_restarted;
  logic spad_init_busy = 1'b0;
  logic jq_ecc_corrected;
  logic jq_ecc_uncorrectable;
  logic [3:0] jq_ecc_word;
  logic jq_selftest = 1'b0;
  logic jq_st_mismatch;
  logic jq_par_err;
  logic jq_ctl_err;

  rzf_jobq #(
      .RZF_HAS_FP8 (RZF_HAS_FP8),
      .RZF_HAS_BIAS(RZF_HAS_BIAS)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_enable          (reg_enable),
      .reg_stop_on_error   (reg_stop_on_error),
      .reg_eng_reset       (reg_eng_reset),
      .reg_resume          (reg_resume),
      .reg_ring_base       (reg_ring_base),
      .reg_ring_log2       (reg_ring_log2),
      .reg_ring_size_wr    (reg_ring_size_wr),
      .reg_tail_wr         (reg_tail_wr),
      .reg_tail_value      (reg_tail_value),
      .jq_head             (jq_head),
      .jq_tail             (jq_tail),
      .jq_busy             (jq_busy),
      .jq_halted           (jq_halted),
      .jq_resetting        (jq_resetting),
      .jq_queue_empty      (jq_queue_empty),
      .jq_doorbell_err     (jq_doorbell_err),
      .jq_done             (jq_done),
      .jq_done_word0       (jq_done_word0),
      .jq_done_irq         (jq_done_irq),
      .jq_done_bus_err     (jq_done_bus_err),
      .jq_done_err_addr    (jq_done_err_addr),
      .jq_halt             (jq_halt),
      .jq_cleared          (jq_cleared),
      .job_desc            (job_desc),
      .job_active          (job_active),
      .job_start           (job_start),
      .job_abort           (job_abort),
      .job_abort_due       (job_abort_due),
      .eng_clear           (eng_clear),
      .seq_done            (seq_done),
      .seq_idle            (seq_idle),
      .rd_idle             (rd_idle),
      .wr_idle             (wr_idle),
      .dsc_req_valid       (dsc_req_valid),
      .dsc_req_ready       (dsc_req_ready),
      .dsc_req_addr        (dsc_req_addr),
      .dsc_rsp_valid       (dsc_rsp_valid),
      .dsc_rsp_data        (dsc_rsp_data),
      .dsc_rsp_last        (dsc_rsp_last),
      .dsc_rsp_err         (dsc_rsp_err),
      .cpl_valid           (cpl_valid),
      .cpl_ready           (cpl_ready),
      .cpl_addr            (cpl_addr),
      .cpl_data            (cpl_data),
      .cpl_done            (auto_done | manual_done),
      .cpl_err             (cpl_err),
      .rd_err              (rd_err),
      .rd_err_addr         (rd_err_addr),
      .wr_err              (wr_err),
      .wr_err_addr         (wr_err_addr),
      .spad_uncorrectable  (spad_uncorrectable),
      .cmt_timeout         (cmt_timeout),
      .nrm_nan             (nrm_nan),
      .nrm_overflow        (nrm_overflow),
      .nrm_masked          (nrm_masked),
      .flt_fatal           (flt_fatal),
      .flt_rollback        (flt_rollback),
      .flt_corrected       (flt_corrected),
      .flt_restart         (flt_restart),
      .jq_restarted        (jq_restarted),
      .spad_init_busy      (spad_init_busy),
      .jq_ecc_corrected    (jq_ecc_corrected),
      .jq_ecc_uncorrectable(jq_ecc_uncorrectable),
      .jq_ecc_word         (jq_ecc_word),
      .jq_selftest         (jq_selftest),
      .jq_st_mismatch      (jq_st_mismatch),
      .jq_par_err          (jq_par_err),
      .jq_ctl_err          (jq_ctl_err)
  );

  int checks = 0;
  int errors = 0;
  string stage = "reset";

  // Traffic checks are suspended from a flip in the controller's main copy
  // until the reset that follows it; flip_check counts in any case
  bit flip_quiet = 0;

  function automatic void flip_check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  function automatic void check(bit ok, string what);
    if (!flip_quiet) flip_check(ok, what);
  endfunction

  // ---------------------------------------------------------------------------
  // Jobs: what each posted descriptor does and what its record must say

  typedef struct {
    logic [1023:0] desc;
    bit starts;
    int run_cycles;
    int err_kind;
    int err_at;
    logic [39:0] err_addr;
    bit fetch_err;
    bit record_err;
    int masked;
    bit nan;
    bit overflow;
    int rollbacks;
    bit corrected;
    int restart_at;
    int restarts;
    logic [7:0] status;
    bit has_record;
  } job_t;

  job_t jobs[int];
  int next_tag = 1;
  logic [1023:0] ring_mem[longint];
  longint bad_fetch[longint];
  int order[$];  // tags in ring order, waiting for their completion
  int ring_tail = 0;
  int ring_log2 = 2;

  function automatic logic [1023:0] good_descriptor(int tag, bit irq);
    logic [1023:0] desc = '0;
    desc[32*0+:32] = 32'h0000_0140 | (irq ? 32'h0080_0000 : 32'h0);  // d = 64, G = 1
    desc[32*1+:32] = 1;
    desc[32*2+:32] = 16;
    desc[32*3+:32] = 16;
    for (int w = 6; w <= 18; w += 2) desc[32*w+:32] = 32'h1000_0000 + 32'(w) * 32'h1_0000;
    for (int w = 20; w <= 27; w++) desc[32*w+:32] = 128;
    desc[32*28+:32] = 64;
    desc[32*29+:32] = 512;
    desc[32*W_TAG+:32] = 32'(tag);
    return desc;
  endfunction

  function automatic job_t new_job(logic [1023:0] desc, logic [7:0] check_status);
    job_t job;
    job.desc = desc;
    job.starts = (check_status != ST_DESC_ERROR);
    job.run_cycles = 20 + $urandom_range(40);
    job.err_kind = E_NONE;
    job.err_at = 0;
    job.err_addr = '0;
    job.fetch_err = 0;
    job.record_err = 0;
    job.masked = 0;
    job.nan = 0;
    job.overflow = 0;
    job.rollbacks = 0;
    job.corrected = 0;
    job.restart_at = 0;
    job.restarts = 0;
    job.status = check_status;
    job.has_record = 1;
    return job;
  endfunction

  function automatic longint slot_addr(int index);
    int slot = index % (1 << ring_log2);
    return RING_BASE + 128 * longint'(slot);
  endfunction

  // Software posts the descriptor into memory, then writes the new tail
  task automatic write_tail(int value);
    @(negedge clk);
    reg_tail_wr = 1'b1;
    reg_tail_value = 13'(value);
    @(negedge clk);
    reg_tail_wr = 1'b0;
  endtask

  // Software only posts into free slots, so it waits for room first.
  task automatic post(job_t job);
    int tag = next_tag++;
    int waited = 0;
    while ((ring_tail - int'(jq_head) + (2 << ring_log2)) % (2 << ring_log2) >= (1 << ring_log2) && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(waited < TIMEOUT, "no room in the ring");
    job.desc[32*W_TAG+:32] = 32'(tag);
    jobs[tag] = job;
    ring_mem[slot_addr(ring_tail)] = job.desc;
    if (job.fetch_err) bad_fetch[slot_addr(ring_tail)] = 1;
    else bad_fetch.delete(slot_addr(ring_tail));
    order.push_back(tag);
    ring_tail = (ring_tail + 1) % (2 << ring_log2);
    write_tail(ring_tail);
  endtask

  task automatic post_good(int count);
    repeat (count) post(new_job(good_descriptor(0, 1'($urandom_range(1))), ST_OK));
  endtask

  // ---------------------------------------------------------------------------
  // Behavioural read DMA (descriptor memory), sequencer and write DMA

  typedef struct {
    longint addr;
    int due;
  } fetch_t;

  fetch_t fetches[$];
  int fetch_phase = 0;
  int fetch_latency = 10;
  int fetch_count = 0;
  int cycle = 0;
  int seq_tag = 0;
  bit seq_busy = 0;
  int seq_time = 0;
  int abort_wait = 0;
  int write_until = 0;
  bit record_pending = 0;
  int record_due = 0;
  int record_tag = 0;
  int record_latency = 8;
  bit manual_records = 0;
  int starts = 0;
  int last_start_cycle = 0;
  int last_record_cycle = 0;
  int records = 0;
  int gaps_checked = 0;
  bit expect_no_gap = 0;
  int gap_first_start = 0;

  // Fault manager and scratchpad stand-ins. A restart is asked for two cycles
  // after its rollback pulse, the sequencer keeps its slices (not idle) from
  // a restart or fatal fault to the next eng_clear, and the sweep after a
  // clear lasts SWEEP_CYCLES. After a fatal fault the fault manager flushes
  // the arrays, and its flt_abort_done, which the top level ORs into
  // seq_idle, rises FATAL_FLUSH_CYCLES after flt_fatal.
  localparam int SWEEP_CYCLES = 25;
  localparam int FATAL_FLUSH_CYCLES = 18;
  int fatal_done_at = 0;
  bit fatal_prev = 0;
  int restarts_done[int];
  int restart_due = -1;
  int read_until = 0;
  int sweep_until = 0;
  bit seq_held = 0;

  function automatic int tag_of(logic [1023:0] desc);
    return int'(desc[32*W_TAG+:32]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      fetches.delete();
      fetch_phase = 0;
      seq_busy = 0;
      record_pending = 0;
      dsc_req_ready <= 1'b0;
      dsc_rsp_valid <= 1'b0;
      seq_done <= 1'b0;
      seq_idle <= 1'b1;
      rd_idle <= 1'b1;
      wr_idle <= 1'b1;
      cpl_ready <= 1'b0;
      auto_done <= 1'b0;
      flt_fatal <= 1'b0;
      flt_restart <= 1'b0;
      spad_init_busy <= 1'b0;
      seq_held = 0;
      restart_due = -1;
      fatal_prev = 0;
    end else begin
      cycle++;
      if (flt_fatal && !fatal_prev) fatal_done_at = cycle + FATAL_FLUSH_CYCLES;
      fatal_prev = flt_fatal;

      // The fault manager leaves the fatal state on eng_clear, and the
      // scratchpad sweeps after it
      if (eng_clear) begin
        flt_fatal <= 1'b0;
        seq_held = 0;
        sweep_until = cycle + SWEEP_CYCLES;
      end
      spad_init_busy <= cycle < sweep_until;
      flt_restart <= 1'b0;
      if (cycle == restart_due) begin
        flt_restart <= 1'b1;
        seq_held = 1;
        read_until = cycle + 30;
        write_until = cycle + 40;
      end

      // Descriptor fetches: two beats after a latency
      if (dsc_req_valid && dsc_req_ready) begin
        fetch_t fetch;
        fetch.addr = longint'(dsc_req_addr);
        fetch.due  = cycle + fetch_latency;
        fetches.push_back(fetch);
        fetch_count++;
      end
      dsc_rsp_valid <= 1'b0;
      dsc_rsp_last  <= 1'b0;
      dsc_rsp_err   <= 1'b0;
      if (fetch_phase == 1) begin
        dsc_rsp_valid <= 1'b1;
        dsc_rsp_last <= 1'b1;
        dsc_rsp_data <= ring_mem.exists(fetches[0].addr) ? ring_mem[fetches[0].addr][1023:512] : '0;
        void'(fetches.pop_front());
        fetch_phase = 0;
      end else if (fetches.size() > 0 && fetches[0].due <= cycle) begin
        dsc_rsp_valid <= 1'b1;
        dsc_rsp_data  <= ring_mem.exists(fetches[0].addr) ? ring_mem[fetches[0].addr][511:0] : '0;
        dsc_rsp_err   <= bad_fetch.exists(fetches[0].addr);
        fetch_phase = 1;
      end
      dsc_req_ready <= ($urandom_range(99) < 70);
      rd_idle <= (fetches.size() == 0) && (fetch_phase == 0) && !(seq_busy && !job_abort) &&
          cycle >= read_until;

      // Sequencer: done after the job's cycles, or idle soon after an abort
      seq_done <= 1'b0;
      rd_err <= 1'b0;
      wr_err <= 1'b0;
      spad_uncorrectable <= 1'b0;
      cmt_timeout <= 1'b0;
      nrm_nan <= 1'b0;
      nrm_overflow <= 1'b0;
      nrm_masked <= '0;
      flt_rollback <= 1'b0;
      flt_corrected <= 1'b0;
      if (job_start) begin
        check(!seq_busy, "job_start while the sequencer still runs");
        seq_tag = tag_of(job_desc);
        check(jobs.exists(seq_tag) && job_desc == jobs[seq_tag].desc, $sformatf(
              "job_desc at start of tag %0d", seq_tag));
        check(jobs.exists(seq_tag) && jobs[seq_tag].starts, $sformatf(
              "job %0d started although it must not", seq_tag));
        if (expect_no_gap && starts > gap_first_start) begin
          check(cycle == last_record_cycle + 1, $sformatf(
                "job %0d started %0d cycles after the previous record",
                seq_tag,
                cycle - last_record_cycle
                ));
          gaps_checked++;
        end
        if (!restarts_done.exists(seq_tag)) restarts_done[seq_tag] = 0;
        if (restarts_done[seq_tag] > 0)
          check(cycle >= sweep_until && !spad_init_busy, "restart during the scratchpad sweep");
        seq_busy   = 1;
        seq_time   = 0;
        abort_wait = 0;
        starts++;
        last_start_cycle = cycle;
      end else if (seq_busy && job_abort) begin
        abort_wait++;
        if (abort_wait == 3) begin
          seq_busy = 0;
          if (write_until < cycle + 4) write_until = cycle + 4;
        end
      end else if (seq_busy && jobs.exists(seq_tag)) begin
        automatic job_t job = jobs[seq_tag];
        seq_time++;
        if (seq_time == job.err_at) begin
          case (job.err_kind)
            E_READ: begin
              rd_err <= 1'b1;
              rd_err_addr <= job.err_addr;
            end
            E_WRITE: begin
              wr_err <= 1'b1;
              wr_err_addr <= job.err_addr;
            end
            E_SPAD: spad_uncorrectable <= 1'b1;
            E_TIMEOUT: cmt_timeout <= 1'b1;
            E_FATAL: begin
              flt_fatal <= 1'b1;
              seq_held = 1;
            end
            default: ;
          endcase
        end
        if (seq_time <= job.masked) nrm_masked <= 5'd1;
        if (seq_time == 3 && job.nan) nrm_nan <= 1'b1;
        if (seq_time == 4 && job.overflow) nrm_overflow <= 1'b1;
        if (seq_time >= 5 && seq_time < 5 + job.rollbacks) flt_rollback <= 1'b1;
        if (seq_time == 6 && job.corrected) flt_corrected <= 1'b1;
        if (seq_time == job.restart_at && restarts_done[seq_tag] < job.restarts) begin
          flt_rollback <= 1'b1;
          restart_due = cycle + 2;
          restarts_done[seq_tag]++;
        end
        if (seq_time == job.run_cycles) begin
          seq_done <= 1'b1;
          seq_busy = 0;
          write_until = cycle + 6;
        end
      end
      seq_idle <= !seq_busy && (!seq_held || (flt_fatal && cycle >= fatal_done_at));

      // Write DMA: busy while the job writes and until its record has its response
      if (cpl_valid && cpl_ready) begin
        record_pending = 1;
        record_due = cycle + record_latency;
        record_tag = tag_of(job_desc);
        records++;
        last_record_cycle = cycle;
      end
      auto_done <= 1'b0;
      cpl_err   <= 1'b0;
      if (record_pending && (manual_done || (!manual_records && cycle >= record_due))) begin
        auto_done <= !manual_done;
        cpl_err   <= jobs.exists(record_tag) && jobs[record_tag].record_err;
        record_pending = 0;
      end
      wr_idle <= !seq_busy && cycle >= write_until && !record_pending && !(cpl_valid && cpl_ready);
      cpl_ready <= !seq_busy && cycle >= write_until && !record_pending && !(cpl_valid && cpl_ready);
    end
  end

  // ---------------------------------------------------------------------------
  // Records and completion events against the job table

  int completions = 0;
  int halts = 0;
  int doorbell_errors = 0;
  int clears = 0;
  int eng_clears = 0;
  int ecc_corrected_pulses = 0;
  int ecc_uncorrectable_pulses = 0;
  int st_mismatch_cycles = 0;
  int restarted_pulses = 0;
  int restart_requests = 0;
  int par_err_cycles = 0;
  bit par_err_allowed = 0;
  bit ctl_err_allowed = 0;
  int clears_while_busy = 0;
  bit abort_due_seen = 0;
  bit restart_seen = 0;
  bit abort_seen = 0;
  int abort_due_ahead = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (jq_halt) halts++;
      if (jq_doorbell_err) doorbell_errors++;
      if (jq_cleared) clears++;
      if (eng_clear) begin
        eng_clears++;
        check(job_abort, "eng_clear without job_abort");
      end
      if (jq_ecc_corrected) ecc_corrected_pulses++;
      if (jq_ecc_uncorrectable) ecc_uncorrectable_pulses++;
      if (jq_st_mismatch) st_mismatch_cycles++;
      if (jq_restarted) restarted_pulses++;
      if (flt_restart) restart_requests++;
      if (eng_clear && !seq_idle) clears_while_busy++;
      if (eng_clear && flt_fatal) check(cycle >= fatal_done_at, "eng_clear before the fatal flush settled");
      if (jq_par_err) begin
        par_err_cycles++;
        check(par_err_allowed, "jq_par_err without a parity fault");
      end
      if (jq_ctl_err) begin
        flip_check(ctl_err_allowed, "jq_ctl_err without a flip in the controller");
      end

      // A running job's abort is due in the cycle before it rises, except
      // for the job queue's own restart
      if (job_abort && !abort_seen && job_active && !ctl_err_allowed) begin
        check(abort_due_seen || restart_seen, "job_abort rose without job_abort_due in the cycle before");
        if (abort_due_seen) abort_due_ahead++;
      end
      check(!job_abort || job_abort_due, "job_abort without job_abort_due");
      abort_due_seen = job_abort_due && !job_abort;
      restart_seen = flt_restart;
      abort_seen = job_abort;

      // The record beat
      if (cpl_valid && cpl_ready) begin
        automatic int tag = int'(cpl_data[32+:32]);
        check(jobs.exists(tag), $sformatf("record with unknown tag %0d", tag));
        if (jobs.exists(tag)) begin
          automatic job_t job = jobs[tag];
          automatic logic [31:0] word0 = cpl_data[31:0];
          automatic
          logic [39:0]
          cpl_at = {
            job.desc[32*(W_COMPLETION+1)+:8], job.desc[32*W_COMPLETION+6+:26], 6'b0
          };
          check(job.has_record, $sformatf("job %0d wrote a record although it must not", tag));
          check(cpl_addr == cpl_at, $sformatf(
                "job %0d record at %h, expected %h", tag, cpl_addr, cpl_at));
          check(word0[7:0] == job.status, $sformatf(
                "job %0d status %h, expected %h", tag, word0[7:0], job.status));
          check(word0[NAN_BIT] == job.nan && word0[OVERFLOW_BIT] == job.overflow, $sformatf(
                "job %0d NaN/overflow flags %b%b", tag, word0[NAN_BIT], word0[OVERFLOW_BIT]));
          check(word0[MASKED_BIT] == (job.masked != 0) && cpl_data[96+:32] == 32'(job.masked),
                $sformatf(
                "job %0d masked count %0d, expected %0d", tag, cpl_data[96+:32], job.masked));
          check(
              word0[RECOVERED_BIT] == (job.rollbacks + job.restarts != 0) &&
                    cpl_data[224+:32] == 32'(job.rollbacks + job.restarts),
              $sformatf(
              "job %0d recoveries %0d, expected %0d",
              tag,
              cpl_data[224+:32],
              job.rollbacks + job.restarts
              ));
          check(word0[CORRECTED_BIT] == job.corrected, $sformatf("job %0d CORRECTED flag", tag));
          check(word0[31:13] == 0 && cpl_data[511:256] == 0, $sformatf(
                "job %0d reserved record bits", tag));
          check(
              {cpl_data[160+:8], cpl_data[128+:32]} == ((job.status == ST_READ_ERROR || job.status == ST_WRITE_ERROR) ?
                                                         job.err_addr : 40'd0),
              $sformatf("job %0d ERR_ADDR %h", tag, {cpl_data[160+:8], cpl_data[128+:32]}));
          check(cpl_data[168+:24] == 0, "ERR_ADDR high word reserved bits");
          if (job.starts && job.err_kind == E_NONE && job.restarts == 0) begin
            check(
                int'(cpl_data[192+:32]) >= job.run_cycles && int'(cpl_data[192+:32]) < job.run_cycles + 200,
                $sformatf(
                "job %0d CYCLES %0d for %0d run cycles", tag, cpl_data[192+:32], job.run_cycles));
          end
        end
      end

      // Completion events, in ring order
      if (jq_done) begin
        completions++;
        check(order.size() > 0, "completion with no job posted");
        if (order.size() > 0) begin
          automatic int tag = order.pop_front();
          automatic job_t job = jobs[tag];
          automatic logic [7:0] status = job.record_err ? ST_WRITE_ERROR : job.status;
          automatic
          logic [39:0]
          cpl_at = {
            job.desc[32*(W_COMPLETION+1)+:8], job.desc[32*W_COMPLETION+6+:26], 6'b0
          };
          check(jq_done_word0[7:0] == status, $sformatf(
                "completion of job %0d: status %h, expected %h", tag, jq_done_word0[7:0], status));
          check(jq_done_irq == job.desc[32*W_FLAGS+F_IRQ_ON_DONE], $sformatf(
                "completion of job %0d: irq flag", tag));
          check(jq_done_bus_err == (status == ST_READ_ERROR || status == ST_WRITE_ERROR), $sformatf(
                "completion of job %0d: bus error flag", tag));
          if (job.record_err) begin
            check(jq_done_err_addr == cpl_at, $sformatf("completion of job %0d: error address", tag
                  ));
          end else if (status == ST_READ_ERROR || status == ST_WRITE_ERROR) begin
            check(jq_done_err_addr == job.err_addr, $sformatf(
                  "completion of job %0d: error address %h, expected %h",
                  tag,
                  jq_done_err_addr,
                  job.err_addr
                  ));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_for(string what, int limit = TIMEOUT);
    int waited = 0;
    while (order.size() > 0 && waited < limit) begin
      @(negedge clk);
      waited++;
    end
    check(order.size() == 0, $sformatf("%s: %0d jobs never completed", what, order.size()));
  endtask

  task automatic wait_quiet(string what);
    int waited = 0;
    while ((jq_busy || !jq_queue_empty) && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(!jq_busy && jq_queue_empty, $sformatf("%s: queue not idle and empty", what));
    check(int'(jq_head) == ring_tail && int'(jq_tail) == ring_tail, $sformatf(
          "%s: head %0d tail %0d, expected both %0d", what, jq_head, jq_tail, ring_tail));
  endtask

  // As in the register file: the pulse clears head and tail in the cycle the
  // new size is stored.
  task automatic set_ring(int log2);
    @(negedge clk);
    reg_ring_size_wr = 1'b1;
    @(negedge clk);
    reg_ring_size_wr = 1'b0;
    ring_log2 = log2;
    reg_ring_log2 = 4'(log2);
    ring_tail = 0;
  endtask

  task automatic done_pulse();
    @(negedge clk);
    manual_done = 1'b1;
    @(negedge clk);
    manual_done = 1'b0;
  endtask

  task automatic reset_all();
    @(negedge clk);
    rst_n = 1'b0;
    order.delete();
    cycles(3);
    rst_n = 1'b1;
    ring_tail = 0;
    ring_log2 = 2;
    reg_ring_log2 = 4'd2;
    reg_enable = 1'b0;
    reg_stop_on_error = 1'b0;
    cycles(2);
  endtask

  // Controller flops, each flipped in one bit of one copy
  localparam int CTL_FIELDS = 49;

  `define FLIP_CTL(MAIN, SHADOW) \
        if (copy == 0) begin \
          bit_index = $urandom_range($bits(MAIN) - 1); \
          MAIN = MAIN ^ (($bits(MAIN))'(1) << bit_index); \
        end else begin \
          bit_index = $urandom_range($bits(SHADOW) - 1); \
          SHADOW = SHADOW ^ (($bits(SHADOW))'(1) << bit_index); \
        end \
        name = $sformatf("%s[%0d]", `"MAIN`", bit_index);

  task automatic flip_ctl(int copy, int field, output string name);
    int bit_index;
    name = "";
    case (field)
      0: begin
        `FLIP_CTL(u_dut.u_ctrl.ring_head, u_dut.g_shadow.u_ctrl_shadow.ring_head)
      end
      1: begin
        `FLIP_CTL(u_dut.u_ctrl.ring_tail, u_dut.g_shadow.u_ctrl_shadow.ring_tail)
      end
      2: begin
        `FLIP_CTL(u_dut.u_ctrl.fetch_idx, u_dut.g_shadow.u_ctrl_shadow.fetch_idx)
      end
      3: begin
        `FLIP_CTL(u_dut.u_ctrl.take_idx, u_dut.g_shadow.u_ctrl_shadow.take_idx)
      end
      4: begin
        `FLIP_CTL(u_dut.u_ctrl.queue_halted, u_dut.g_shadow.u_ctrl_shadow.queue_halted)
      end
      5: begin
        `FLIP_CTL(u_dut.u_ctrl.queue_halt_pending, u_dut.g_shadow.u_ctrl_shadow.queue_halt_pending)
      end
      6: begin
        `FLIP_CTL(u_dut.u_ctrl.queue_resetting, u_dut.g_shadow.u_ctrl_shadow.queue_resetting)
      end
      7: begin
        `FLIP_CTL(u_dut.u_ctrl.doorbell_err_q, u_dut.g_shadow.u_ctrl_shadow.doorbell_err_q)
      end
      8: begin
        `FLIP_CTL(u_dut.u_ctrl.halt_q, u_dut.g_shadow.u_ctrl_shadow.halt_q)
      end
      9: begin
        `FLIP_CTL(u_dut.u_ctrl.cleared_q, u_dut.g_shadow.u_ctrl_shadow.cleared_q)
      end
      10: begin
        `FLIP_CTL(u_dut.u_ctrl.u_fetch.fetch_busy, u_dut.g_shadow.u_ctrl_shadow.u_fetch.fetch_busy)
      end
      11: begin
        `FLIP_CTL(u_dut.u_ctrl.u_fetch.fetch_drop, u_dut.g_shadow.u_ctrl_shadow.u_fetch.fetch_drop)
      end
      12: begin
        `FLIP_CTL(u_dut.u_ctrl.u_fetch.fetch_err, u_dut.g_shadow.u_ctrl_shadow.u_fetch.fetch_err)
      end
      13: begin
        `FLIP_CTL(u_dut.u_ctrl.u_fetch.dsc_req_valid_q,
                  u_dut.g_shadow.u_ctrl_shadow.u_fetch.dsc_req_valid_q)
      end
      14: begin
        `FLIP_CTL(u_dut.u_ctrl.u_fetch.next_valid, u_dut.g_shadow.u_ctrl_shadow.u_fetch.next_valid)
      end
      15: begin
        `FLIP_CTL(u_dut.u_ctrl.u_fetch.next_rd_err,
                  u_dut.g_shadow.u_ctrl_shadow.u_fetch.next_rd_err)
      end
      16: begin
        `FLIP_CTL(u_dut.u_ctrl.u_fetch.next_checked,
                  u_dut.g_shadow.u_ctrl_shadow.u_fetch.next_checked)
      end
      17: begin
        `FLIP_CTL(u_dut.u_ctrl.u_fetch.next_check_wait,
                  u_dut.g_shadow.u_ctrl_shadow.u_fetch.next_check_wait)
      end
      18: begin
        `FLIP_CTL(u_dut.u_ctrl.u_fetch.dsc_req_addr_q,
                  u_dut.g_shadow.u_ctrl_shadow.u_fetch.dsc_req_addr_q)
      end
      19: begin
        `FLIP_CTL(u_dut.u_ctrl.run_state, u_dut.g_shadow.u_ctrl_shadow.run_state)
      end
      20: begin
        `FLIP_CTL(u_dut.u_ctrl.run_started, u_dut.g_shadow.u_ctrl_shadow.run_started)
      end
      21: begin
        `FLIP_CTL(u_dut.u_ctrl.run_no_record, u_dut.g_shadow.u_ctrl_shadow.run_no_record)
      end
      22: begin
        `FLIP_CTL(u_dut.u_ctrl.run_idx, u_dut.g_shadow.u_ctrl_shadow.run_idx)
      end
      23: begin
        `FLIP_CTL(u_dut.u_ctrl.run_status, u_dut.g_shadow.u_ctrl_shadow.run_status)
      end
      24: begin
        `FLIP_CTL(u_dut.u_ctrl.run_err_addr, u_dut.g_shadow.u_ctrl_shadow.run_err_addr)
      end
      25: begin
        `FLIP_CTL(u_dut.u_ctrl.run_nan, u_dut.g_shadow.u_ctrl_shadow.run_nan)
      end
      26: begin
        `FLIP_CTL(u_dut.u_ctrl.run_overflow, u_dut.g_shadow.u_ctrl_shadow.run_overflow)
      end
      27: begin
        `FLIP_CTL(u_dut.u_ctrl.run_corrected, u_dut.g_shadow.u_ctrl_shadow.run_corrected)
      end
      28: begin
        `FLIP_CTL(u_dut.u_ctrl.run_masked, u_dut.g_shadow.u_ctrl_shadow.run_masked)
      end
      29: begin
        `FLIP_CTL(u_dut.u_ctrl.run_cycles, u_dut.g_shadow.u_ctrl_shadow.run_cycles)
      end
      30: begin
        `FLIP_CTL(u_dut.u_ctrl.run_recoveries, u_dut.g_shadow.u_ctrl_shadow.run_recoveries)
      end
      31: begin
        `FLIP_CTL(u_dut.u_ctrl.job_active_q, u_dut.g_shadow.u_ctrl_shadow.job_active_q)
      end
      32: begin
        `FLIP_CTL(u_dut.u_ctrl.job_start_q, u_dut.g_shadow.u_ctrl_shadow.job_start_q)
      end
      33: begin
        `FLIP_CTL(u_dut.u_ctrl.reset_clear_q, u_dut.g_shadow.u_ctrl_shadow.reset_clear_q)
      end
      34: begin
        `FLIP_CTL(u_dut.u_ctrl.eng_clear_q, u_dut.g_shadow.u_ctrl_shadow.eng_clear_q)
      end
      35: begin
        `FLIP_CTL(u_dut.u_ctrl.cpl_valid_q, u_dut.g_shadow.u_ctrl_shadow.cpl_valid_q)
      end
      36: begin
        `FLIP_CTL(u_dut.u_ctrl.run_stopped, u_dut.g_shadow.u_ctrl_shadow.run_stopped)
      end
      37: begin
        `FLIP_CTL(u_dut.u_ctrl.restarted_q, u_dut.g_shadow.u_ctrl_shadow.restarted_q)
      end
      38: begin
        `FLIP_CTL(u_dut.u_ctrl.u_record.out_pending_q,
                  u_dut.g_shadow.u_ctrl_shadow.u_record.out_pending_q)
      end
      39: begin
        `FLIP_CTL(u_dut.u_ctrl.u_record.out_word0, u_dut.g_shadow.u_ctrl_shadow.u_record.out_word0)
      end
      40: begin
        `FLIP_CTL(u_dut.u_ctrl.u_record.out_irq, u_dut.g_shadow.u_ctrl_shadow.u_record.out_irq)
      end
      41: begin
        `FLIP_CTL(u_dut.u_ctrl.u_record.out_bus_err,
                  u_dut.g_shadow.u_ctrl_shadow.u_record.out_bus_err)
      end
      42: begin
        `FLIP_CTL(u_dut.u_ctrl.u_record.out_err_addr,
                  u_dut.g_shadow.u_ctrl_shadow.u_record.out_err_addr)
      end
      43: begin
        `FLIP_CTL(u_dut.u_ctrl.u_record.out_addr, u_dut.g_shadow.u_ctrl_shadow.u_record.out_addr)
      end
      44: begin
        `FLIP_CTL(u_dut.u_ctrl.u_record.done_q, u_dut.g_shadow.u_ctrl_shadow.u_record.done_q)
      end
      45: begin
        `FLIP_CTL(u_dut.u_ctrl.u_record.done_word0_q,
                  u_dut.g_shadow.u_ctrl_shadow.u_record.done_word0_q)
      end
      46: begin
        `FLIP_CTL(u_dut.u_ctrl.u_record.done_irq_q,
                  u_dut.g_shadow.u_ctrl_shadow.u_record.done_irq_q)
      end
      47: begin
        `FLIP_CTL(u_dut.u_ctrl.u_record.done_bus_err_q,
                  u_dut.g_shadow.u_ctrl_shadow.u_record.done_bus_err_q)
      end
      48: begin
        `FLIP_CTL(u_dut.u_ctrl.u_record.done_err_addr_q,
                  u_dut.g_shadow.u_ctrl_shadow.u_record.done_err_addr_q)
      end
      default: name = "";
    endcase
  endtask

  `undef FLIP_CTL

  // Descriptor cases from the reference model
  task automatic run_desc_cases();
    int fd;
    int build;
    logic [1023:0] desc;
    int status;
    int count = 0;
    int ok_count = 0;
    string path;
    if (!$value$plusargs("cases=%s", path)) begin
      check(0, "no +cases= file of descriptor cases");
      return;
    end
    fd = $fopen(path, "r");
    check(fd != 0, $sformatf("cannot open %s", path));
    if (fd == 0) return;
    set_ring(4);
    reg_enable = 1'b1;
    while ($fscanf(
        fd, "%h %h %h", build, desc, status
    ) == 3) begin
      job_t job;
      if (build != BUILD_CFG) continue;
      job = new_job(desc, 8'(status));
      job.run_cycles = 5 + $urandom_range(10);
      post(job);
      count++;
      if (status == 0) ok_count++;
      if (order.size() >= 12) wait_for("descriptor cases", TIMEOUT);
    end
    $fclose(fd);
    wait_for("descriptor cases");
    check(count > 100, $sformatf("only %0d descriptor cases for build %0h", count, BUILD_CFG));
    $display("descriptor cases: %0d for build %0h, %0d accepted", count, BUILD_CFG, ok_count);
    reg_enable = 1'b0;
    wait_quiet("descriptor cases");
  endtask

  initial begin
    job_t job;
    int   mark;
    int   fetches_before;
    logic par_bit;

    #1 rst_n = 1'b0;
    cycles(3);
    rst_n = 1'b1;
    cycles(3);
    check(jq_queue_empty && !jq_busy && jq_head == 0 && jq_tail == 0, "state after reset");

    // Plain jobs, then wrap a two-entry ring several times
    stage = "Plain jobs";
    $display("%0t: Plain jobs", $time);
    set_ring(2);
    reg_enable = 1'b1;
    post_good(3);
    wait_for("three jobs");
    wait_quiet("three jobs");
    set_ring(1);
    for (int i = 0; i < 6; i++) begin
      post_good(1 + $urandom_range(1));
      if ($urandom_range(1) == 1) wait_for("wrap");
    end
    wait_for("wrap");
    wait_quiet("wrap");
    check(completions == starts, "every started job completed");

    // Full ring and doorbell errors, with the queue disabled
    stage = "Full ring and doorbell errors";
    $display("%0t: Full ring and doorbell errors", $time);
    reg_enable = 1'b0;
    set_ring(2);
    post_good(4);
    check(jq_tail == 4 && jq_head == 0, "ring of four is full");
    mark = doorbell_errors;
    write_tail(5);
    cycles(2);
    check(doorbell_errors == mark + 1 && jq_tail == 4, "tail past a full ring is refused");
    write_tail(4 + 8);
    cycles(2);
    check(doorbell_errors == mark + 1 && jq_tail == 4,
          "tail beyond the index range wraps to the same value");
    reg_enable = 1'b1;
    wait_for("full ring");
    wait_quiet("full ring");

    // A doorbell in the same cycle as a head advance: the check uses the old head
    stage = "A doorbell in the same cycle as a head advance";
    $display("%0t: A doorbell in the same cycle as a head advance", $time);
    set_ring(2);
    manual_records = 1;
    post_good(2);
    while (!record_pending) @(negedge clk);
    // head 0, tail 2; advance the head while posting two more (occupancy 4)
    ring_mem[slot_addr(2)] = good_descriptor(next_tag, 0);
    jobs[next_tag] = new_job(ring_mem[slot_addr(2)], ST_OK);
    order.push_back(next_tag++);
    ring_mem[slot_addr(3)] = good_descriptor(next_tag, 0);
    jobs[next_tag] = new_job(ring_mem[slot_addr(3)], ST_OK);
    order.push_back(next_tag++);
    ring_tail = 4;
    mark = doorbell_errors;
    @(negedge clk);
    manual_done = 1'b1;
    reg_tail_wr = 1'b1;
    reg_tail_value = 13'd4;
    @(negedge clk);
    manual_done = 1'b0;
    reg_tail_wr = 1'b0;
    cycles(2);
    check(jq_head == 1 && jq_tail == 4 && doorbell_errors == mark,
          "tail write and head advance in one cycle");
    // head 1, tail 4; post one more only valid after the next advance: refused
    while (!record_pending) @(negedge clk);
    ring_mem[slot_addr(4)] = good_descriptor(next_tag, 0);
    @(negedge clk);
    manual_done = 1'b1;
    reg_tail_wr = 1'b1;
    reg_tail_value = 13'd6;
    @(negedge clk);
    manual_done = 1'b0;
    reg_tail_wr = 1'b0;
    cycles(2);
    check(jq_head == 2 && jq_tail == 4 && doorbell_errors == mark + 1,
          "tail that fits only after a same-cycle head advance is refused");
    while (order.size() > 0) begin
      while (!record_pending && order.size() > 0) @(negedge clk);
      if (order.size() > 0) done_pulse();
    end
    manual_records = 0;
    wait_quiet("doorbell meeting a head advance");

    // Prefetch: long jobs back to back start in the cycle after the record
    stage = "Prefetch";
    $display("%0t: Prefetch", $time);
    set_ring(3);
    fetch_latency = 20;
    expect_no_gap = 1;
    gap_first_start = starts;
    gaps_checked = 0;
    mark = starts;
    for (int i = 0; i < 5; i++) begin
      job = new_job(good_descriptor(0, 1), ST_OK);
      job.run_cycles = 120;
      post(job);
    end
    wait_for("prefetch");
    expect_no_gap = 0;
    check(gaps_checked == 4, $sformatf("%0d of 4 job boundaries checked for gaps", gaps_checked));
    wait_quiet("prefetch");
    fetch_latency = 10;

    // Errors: each kind, the first of two, and the drain mark the record
    stage = "Errors";
    $display("%0t: Errors", $time);
    set_ring(3);
    job = new_job(good_descriptor(0, 0), ST_READ_ERROR);
    job.err_kind = E_READ;
    job.err_at = 7;
    job.err_addr = 40'h12_3456_7840;
    post(job);
    job = new_job(good_descriptor(0, 0), ST_WRITE_ERROR);
    job.err_kind = E_WRITE;
    job.err_at = 9;
    job.err_addr = 40'hAB_CDEF_0100;
    post(job);
    job = new_job(good_descriptor(0, 0), ST_UNCORRECTABLE);
    job.err_kind = E_SPAD;
    job.err_at = 4;
    post(job);
    job = new_job(good_descriptor(0, 0), ST_TIMEOUT);
    job.err_kind = E_TIMEOUT;
    job.err_at = 11;
    post(job);
    job = new_job(good_descriptor(0, 0), ST_OK);
    job.masked = 9;
    job.nan = 1;
    job.overflow = 1;
    job.rollbacks = 3;
    job.corrected = 1;
    post(job);
    // A job with an error right at its seq_done
    job = new_job(good_descriptor(0, 0), ST_WRITE_ERROR);
    job.err_kind = E_WRITE;
    job.run_cycles = 30;
    job.err_at = 30;
    job.err_addr = 40'h00_0000_1000;
    post(job);
    mark = eng_clears;
    wait_for("errors");
    check(eng_clears == mark + 5, $sformatf(
          "%0d eng_clear pulses for 5 aborted jobs", eng_clears - mark));
    wait_quiet("errors");

    // A descriptor fetch that fails: no record, READ_ERROR with its address
    stage = "A descriptor fetch that fails";
    $display("%0t: A descriptor fetch that fails", $time);
    job = new_job(good_descriptor(0, 0), ST_READ_ERROR);
    job.fetch_err = 1;
    job.starts = 0;
    job.has_record = 0;
    job.err_addr = 40'(slot_addr(ring_tail));
    post(job);
    // A record write that fails
    job = new_job(good_descriptor(0, 1), ST_OK);
    job.record_err = 1;
    post(job);
    post_good(1);
    wait_for("fetch and record errors");
    wait_quiet("fetch and record errors");

    // Stop on error: halt after the failing job, resume later
    stage = "Stop on error";
    $display("%0t: Stop on error", $time);
    reg_stop_on_error = 1'b1;
    post_good(1);
    job = new_job(good_descriptor(0, 0), ST_READ_ERROR);
    job.err_kind = E_READ;
    job.err_at = 5;
    job.err_addr = 40'h01_0000_0040;
    post(job);
    post_good(2);
    mark = halts;
    while (order.size() > 2) @(negedge clk);
    cycles(2);
    check(halts == mark + 1 && jq_halted, "queue halted after the failing job");
    mark = starts;
    cycles(300);
    check(starts == mark && order.size() == 2 && int'(jq_head) == (ring_tail + 14) % 16,
          "nothing starts while halted");
    @(negedge clk);
    reg_resume = 1'b1;
    @(negedge clk);
    reg_resume = 1'b0;
    wait_for("resume");
    check(!jq_halted && starts == mark + 2, "queue continues after RESUME");
    reg_stop_on_error = 1'b0;
    wait_quiet("halt and resume");

    // ENABLE cleared in mid-job: the job finishes, the prefetched one waits
    stage = "ENABLE cleared in mid-job";
    $display("%0t: ENABLE cleared in mid-job", $time);
    mark = starts;
    fetches_before = fetch_count;
    for (int i = 0; i < 2; i++) begin
      job = new_job(good_descriptor(0, 0), ST_OK);
      job.run_cycles = 150;
      post(job);
    end
    while (starts == mark) @(negedge clk);
    while (fetch_count < fetches_before + 2) @(negedge clk);
    cycles(30);
    reg_enable = 1'b0;
    while (order.size() > 1) @(negedge clk);
    cycles(200);
    check(starts == mark + 1 && !job_active, "no job starts after ENABLE is cleared");
    check(!jq_busy, "BUSY drops once the running job is done and the prefetch dropped");
    reg_enable = 1'b1;
    wait_for("re-enable");
    check(fetch_count >= fetches_before + 3, "dropped descriptor fetched again");
    wait_quiet("ENABLE cleared in mid-job");

    // Engine reset in mid-job: the job is abandoned without a record
    stage = "Engine reset in mid-job";
    $display("%0t: Engine reset in mid-job", $time);
    post_good(1);
    job = new_job(good_descriptor(0, 0), ST_OK);
    job.run_cycles = 400;
    post(job);
    post_good(1);
    while (order.size() > 2) @(negedge clk);
    while (!job_active) @(negedge clk);
    cycles(50);
    mark = records;
    @(negedge clk);
    reg_eng_reset = 1'b1;
    @(negedge clk);
    reg_eng_reset = 1'b0;
    check(jq_resetting, "RESETTING after the engine reset request");
    write_tail(ring_tail);
    while (jq_resetting) @(negedge clk);
    cycles(2);
    check(
        records == mark && clears == 1 && jq_head == 0 && jq_tail == 0 && jq_queue_empty && !jq_busy && !job_active,
        "engine reset clears the queue and abandons the job");
    order.delete();
    ring_tail = 0;
    post_good(3);
    wait_for("after engine reset");
    wait_quiet("after engine reset");

    // ECC on the running descriptor: a single flip is corrected, two are not
    stage = "ECC on the running descriptor";
    $display("%0t: ECC on the running descriptor", $time);
    job = new_job(good_descriptor(0, 0), ST_OK);
    job.run_cycles = 100;
    job.corrected = 1;
    post(job);
    while (!job_active) @(negedge clk);
    cycles(10);
    mark = ecc_corrected_pulses;
    u_dut.u_store.store_run_data[100] = ~u_dut.u_store.store_run_data[100];
    cycles(3);
    check(ecc_corrected_pulses == mark + 1,
          "single-bit flip in the running descriptor corrected once");
    check(jq_ecc_word == 4'd1, $sformatf("corrected codeword %0d, expected 1", jq_ecc_word));
    wait_for("single-bit flip");
    job = new_job(good_descriptor(0, 0), ST_UNCORRECTABLE);
    job.run_cycles = 100;
    job.err_kind = E_FLIP;
    post(job);
    while (!job_active) @(negedge clk);
    cycles(10);
    mark = ecc_uncorrectable_pulses;
    u_dut.u_store.store_run_data[200] = ~u_dut.u_store.store_run_data[200];
    u_dut.u_store.store_run_data[204] = ~u_dut.u_store.store_run_data[204];
    wait_for("double-bit flip");
    wait_quiet("descriptor ECC");
    check(ecc_uncorrectable_pulses == mark + 1, $sformatf(
          "%0d jq_ecc_uncorrectable pulses for one double-bit flip", ecc_uncorrectable_pulses - mark));
    check(jq_ecc_word == 4'd3, $sformatf("uncorrectable codeword %0d, expected 3", jq_ecc_word));

    // Self-test of the controller comparator while idle: its walk reaches
    // jq_st_mismatch, passes, and leaves jq_ctl_err low
    mark = st_mismatch_cycles;
    @(negedge clk);
    jq_selftest = 1'b1;
    @(negedge clk);
    jq_selftest = 1'b0;
    cycles(160);
    check(st_mismatch_cycles - mark >= 64 && st_mismatch_cycles - mark <= 64 + 8, $sformatf(
          "controller comparator walk: %0d cycles of jq_st_mismatch", st_mismatch_cycles - mark));
    check(!jq_ctl_err, "self-test walk set jq_ctl_err");

    // Every descriptor rule, with the model's verdict
    stage = "Every descriptor rule";
    $display("%0t: Every descriptor rule", $time);
    run_desc_cases();

    // Fatal: the job ends with FATAL and nothing more is taken
    stage = "Fatal";
    $display("%0t: Fatal", $time);
    reg_enable = 1'b1;
    set_ring(2);
    job = new_job(good_descriptor(0, 0), ST_FATAL);
    job.err_kind = E_FATAL;
    job.err_at = 10;
    post(job);
    post_good(1);
    while (order.size() > 1) @(negedge clk);
    mark = starts;
    cycles(200);
    check(starts == mark && order.size() == 1, "nothing starts after a fatal fault");
    reset_all();

    // Fatal, then an engine reset: the sequencer keeps its slices, so the
    // reset waits for the AXI side and the fault manager's flush, and the
    // queue runs jobs again
    stage = "Engine reset after a fatal fault";
    $display("%0t: Engine reset after a fatal fault", $time);
    reg_enable = 1'b1;
    set_ring(2);
    job = new_job(good_descriptor(0, 0), ST_FATAL);
    job.err_kind = E_FATAL;
    job.err_at = 10;
    post(job);
    post_good(1);
    while (order.size() > 1) @(negedge clk);
    mark = starts;
    cycles(100);
    check(starts == mark && seq_held && seq_idle && flt_fatal, "engine stopped and flushed after the fatal job");
    fetches_before = clears;
    mark = clears_while_busy;
    @(negedge clk);
    reg_eng_reset = 1'b1;
    @(negedge clk);
    reg_eng_reset = 1'b0;
    while (jq_resetting) @(negedge clk);
    cycles(2);
    check(clears == fetches_before + 1 && clears_while_busy == mark && !flt_fatal,
          "engine reset after a fatal fault clears after the flush");
    check(jq_head == 0 && jq_tail == 0 && jq_queue_empty && !job_active,
          "engine reset after a fatal fault empties the queue");
    order.delete();
    ring_tail = 0;
    mark = starts;
    post_good(2);
    wait_for("after the fatal fault and the engine reset");
    check(starts == mark + 2, "jobs run again after the engine reset");
    wait_quiet("after the fatal fault and the engine reset");

    // An engine reset written as the fatal fault comes waits for the flush,
    // although the AXI side is idle long before
    stage = "Engine reset just after a fatal fault";
    $display("%0t: Engine reset just after a fatal fault", $time);
    job = new_job(good_descriptor(0, 0), ST_FATAL);
    job.err_kind = E_FATAL;
    job.err_at = 10;
    post(job);
    while (!flt_fatal) @(negedge clk);
    fetches_before = clears;
    mark = cycle;
    reg_eng_reset = 1'b1;
    @(negedge clk);
    reg_eng_reset = 1'b0;
    while (jq_resetting) @(negedge clk);
    cycles(2);
    check(clears == fetches_before + 1 && !flt_fatal && !job_active,
          "engine reset just after a fatal fault clears the engine");
    check(cycle - mark >= FATAL_FLUSH_CYCLES, $sformatf(
          "engine reset just after a fatal fault took %0d cycles", cycle - mark));
    order.delete();
    ring_tail = 0;
    mark = starts;
    post_good(1);
    wait_for("after the early engine reset");
    check(starts == mark + 1, "a job runs after the early engine reset");
    wait_quiet("after the early engine reset");

    // Restart: the job runs again from its stored descriptor, once in mid-job,
    // twice in another, once after its seq_done, with the next job prefetched
    stage = "Restart";
    $display("%0t: Restart", $time);
    set_ring(3);
    begin
      int restarts_before;
      int clears_before;
      int records_before;
      restarts_before = restarted_pulses;
      clears_before = eng_clears;
      records_before = records;
      mark = starts;
      job = new_job(good_descriptor(0, 1), ST_OK);
      job.run_cycles = 120;
      job.restart_at = 40;
      job.restarts = 1;
      job.masked = 5;
      job.nan = 1;
      post(job);
      job = new_job(good_descriptor(0, 0), ST_OK);
      job.run_cycles = 90;
      job.restart_at = 15;
      job.restarts = 2;
      post(job);
      job = new_job(good_descriptor(0, 0), ST_OK);
      job.run_cycles = 60;
      job.restart_at = 60;
      job.restarts = 1;
      post(job);
      post_good(1);
      wait_for("restarts");
      check(restarted_pulses == restarts_before + 4, $sformatf(
            "%0d jq_restarted pulses for 4 restarts", restarted_pulses - restarts_before));
      check(eng_clears == clears_before + 4, $sformatf(
            "%0d eng_clear pulses for 4 restarts", eng_clears - clears_before));
      check(starts == mark + 8, $sformatf("%0d job starts for 4 jobs and 4 restarts", starts - mark
            ));
      check(records == records_before + 4, "one record per restarted job");
      wait_quiet("restarts");

      // A restart request outside a job is answered and does nothing else
      restarts_before = restarted_pulses;
      clears_before = eng_clears;
      mark = starts;
      @(negedge clk);
      flt_restart = 1'b1;
      @(negedge clk);
      flt_restart = 1'b0;
      cycles(40);
      check(
          restarted_pulses == restarts_before + 1 && eng_clears == clears_before && starts == mark,
          "restart request while idle only answered");

      // A fatal fault while the restart waits for the DMAs ends the job with
      // FATAL and answers the restart, and an engine reset then recovers
      stage = "Fatal fault during a restart";
      $display("%0t: Fatal fault during a restart", $time);
      restarts_before = restarted_pulses;
      records_before = records;
      mark = starts;
      job = new_job(good_descriptor(0, 0), ST_FATAL);
      job.run_cycles = 100;
      job.restart_at = 20;
      job.restarts = 1;
      post(job);
      clears_before = restart_requests;
      while (restart_requests == clears_before) @(negedge clk);
      cycles(5);
      flt_fatal = 1'b1;
      wait_for("fatal fault during a restart");
      check(
          restarted_pulses == restarts_before + 1 && starts == mark + 1 &&
                records == records_before + 1,
          "fatal fault during a restart ends the job");
      @(negedge clk);
      reg_eng_reset = 1'b1;
      @(negedge clk);
      reg_eng_reset = 1'b0;
      while (jq_resetting) @(negedge clk);
      cycles(2);
      check(!flt_fatal, "engine reset after the fatal restart");
      ring_tail = 0;

      // An engine reset while a restart waits abandons the job and answers
      // the restart
      stage = "Engine reset during a restart";
      $display("%0t: Engine reset during a restart", $time);
      restarts_before = restarted_pulses;
      records_before = records;
      job = new_job(good_descriptor(0, 0), ST_OK);
      job.run_cycles = 100;
      job.restart_at = 20;
      job.restarts = 1;
      post(job);
      clears_before = restart_requests;
      while (restart_requests == clears_before) @(negedge clk);
      cycles(5);
      @(negedge clk);
      reg_eng_reset = 1'b1;
      @(negedge clk);
      reg_eng_reset = 1'b0;
      while (jq_resetting) @(negedge clk);
      cycles(2);
      check(restarted_pulses == restarts_before + 1 && records == records_before && !job_active,
            "engine reset during a restart abandons the job and answers the restart");
      order.delete();
      ring_tail = 0;
      post_good(1);
      wait_for("after the engine reset during a restart");
      wait_quiet("after the engine reset during a restart");
    end

    // Descriptor parity: a corrected flip keeps the parity, a flipped parity
    // bit or a wrong decoder output raises jq_par_err while it lasts
    stage = "Descriptor parity";
    $display("%0t: Descriptor parity", $time);
    job = new_job(good_descriptor(0, 0), ST_OK);
    job.run_cycles = 300;
    job.corrected = 1;
    post(job);
    while (!job_active) @(negedge clk);
    cycles(10);
    u_dut.u_store.store_run_data[300] = ~u_dut.u_store.store_run_data[300];
    cycles(4);
    check(!jq_par_err, "corrected single-bit flip raises no parity error");
    par_err_allowed = 1;
    mark = par_err_cycles;
    par_bit = u_dut.u_store.store_run_par[9];
    force u_dut.u_store.store_run_par[9] = ~par_bit;
    @(negedge clk);
    check(!jq_par_err, "parity error registered twice");
    @(negedge clk);
    @(negedge clk);
    check(jq_par_err, "flipped parity bit raises jq_par_err");
    cycles(10);
    check(jq_par_err && par_err_cycles == mark + 11, "jq_par_err stays while the bit is wrong");
    release u_dut.u_store.store_run_par[9];
    u_dut.u_store.store_run_par[9] = par_bit;
    cycles(3);
    check(!jq_par_err, "jq_par_err falls once the bit is right again");
    // A wrong decoder output changes job_desc, which the checker flags as
    // well, so its stability assertion is off while the output is forced
    $assertoff(0, u_dut.u_rzf_jobq_chk.a_desc_stable);
    par_bit = u_dut.u_store.store_run_data[133];
    force u_dut.u_store.g_decode[2].corrected[5] = ~par_bit;
    cycles(3);
    check(jq_par_err, "wrong decoder output raises jq_par_err");
    release u_dut.u_store.g_decode[2].corrected[5];
    cycles(3);
    check(!jq_par_err, "jq_par_err falls with the decoder output right again");
    $asserton(0, u_dut.u_rzf_jobq_chk.a_desc_stable);
    par_err_allowed = 0;
    wait_for("descriptor parity");
    wait_quiet("descriptor parity");
    u_dut.u_store.store_run_par[0] = ~u_dut.u_store.store_run_par[0];
    cycles(4);
    check(!jq_par_err, "no parity check without a job");

    // Control-state comparison: a flip of any controller flop in either copy
    // raises jq_ctl_err three cycles later, during a job, and it holds until
    // rst_n. A flip in the main copy disturbs the traffic, so the traffic
    // checks and the bound checker are off until the reset.
    stage = "Control-state comparison";
    $display("%0t: Control-state comparison", $time);
    for (int copy = 0; copy < 2; copy++) begin
      for (int field = 0; field < CTL_FIELDS; field++) begin
        string name;
        reset_all();
        set_ring(2);
        reg_enable = 1'b1;
        job = new_job(good_descriptor(0, 0), ST_OK);
        job.run_cycles = 200;
        post(job);
        while (!job_active) @(negedge clk);
        cycles(5 + field % 7);
        flip_check(!jq_ctl_err, "jq_ctl_err before the flip");
        if (copy == 0) begin
          flip_quiet = 1;
          $assertoff(0, u_dut.u_rzf_jobq_chk);
        end
        ctl_err_allowed = 1;
        flip_ctl(copy, field, name);
        flip_check(name != "", $sformatf("no controller flop %0d", field));
        cycles(2);
        flip_check(!jq_ctl_err, $sformatf("%s in copy %0d: jq_ctl_err too early", name, copy));
        cycles(1);
        flip_check(jq_ctl_err, $sformatf("%s in copy %0d: no jq_ctl_err", name, copy));
        cycles(20);
        flip_check(jq_ctl_err, $sformatf("%s in copy %0d: jq_ctl_err fell", name, copy));
        reset_all();
        flip_check(!jq_ctl_err, "jq_ctl_err cleared by rst_n");
        ctl_err_allowed = 0;
        flip_quiet = 0;
        $asserton(0, u_dut.u_rzf_jobq_chk);
      end
    end
    reset_all();
    set_ring(2);
    reg_enable = 1'b1;
    post_good(3);
    wait_for("after the control-state flips");
    wait_quiet("after the control-state flips");

    cycles(5);
    check(abort_due_ahead > 0, "no abort of a running job was seen due ahead of job_abort");
    if (errors == 0) $display("PASS tb_jobq_ring: %0d checks", checks);
    else $display("FAIL tb_jobq_ring: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $display("FAIL tb_jobq_ring: timed out in %s", stage);
    $finish;
  end

endmodule
