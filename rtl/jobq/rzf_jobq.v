// Job queue. It fetches the descriptor at the ring's take index and checks it
// while the running job proceeds, then moves it into the running slot in the
// cycle the previous completion record is handed to the write DMA, so jobs
// follow each other without a gap. A job ends with seq_done and wr_idle, or
// with the first error, which raises job_abort until every unit is idle. A
// restart aborts the running job, clears the engine and runs the job again
// from its stored descriptor. The ring head advances when the record has its
// write response.
module rzf_jobq #(
    parameter RZF_HAS_FP8  = 1,
    parameter RZF_HAS_BIAS = 1
) (
    clk,
    rst_n,
    reg_enable,
    reg_stop_on_error,
    reg_eng_reset,
    reg_resume,
    reg_ring_base,
    reg_ring_log2,
    reg_ring_size_wr,
    reg_tail_wr,
    reg_tail_value,
    jq_head,
    jq_tail,
    jq_busy,
    jq_halted,
    jq_resetting,
    jq_queue_empty,
    jq_doorbell_err,
    jq_done,
    jq_done_word0,
    jq_done_irq,
    jq_done_bus_err,
    jq_done_err_addr,
    jq_halt,
    jq_cleared,
    job_desc,
    job_active,
    job_start,
    job_abort,
    eng_clear,
    seq_done,
    seq_idle,
    rd_idle,
    wr_idle,
    dsc_req_valid,
    dsc_req_ready,
    dsc_req_addr,
    dsc_rsp_valid,
    dsc_rsp_data,
    dsc_rsp_last,
    dsc_rsp_err,
    cpl_valid,
    cpl_ready,
    cpl_addr,
    cpl_data,
    cpl_done,
    cpl_err,
    rd_err,
    rd_err_addr,
    wr_err,
    wr_err_addr,
    spad_uncorrectable,
    cmt_timeout,
    nrm_nan,
    nrm_overflow,
    nrm_masked,
    flt_fatal,
    flt_rollback,
    flt_corrected,
    flt_restart,
    jq_restarted,
    spad_init_busy,
    jq_ecc_corrected,
    jq_ecc_uncorrectable,
    jq_par_err
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_regs.vh"
  `include "rzf_status.vh"

  localparam IDX_W = RZF_RING_IDX_W;
  localparam LOG2_W = 4;
  localparam WORD_W = RZF_DESC_WORD_W;
  localparam ADDR_HI_W = RZF_ADDR_W - WORD_W;
  localparam DESC_SHIFT = 7;
  localparam CPL_ALIGN = 6;
  localparam MASKED_INC_W = 5;
  localparam CPL_WORDS = RZF_AXI_DATA_W / WORD_W;
  localparam CPL_USED_WORDS = 8;
  localparam CHECK_STAGES = 2;

  // Running slot states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] RUN_IDLE = 3'd0;
  localparam [STATE_W-1:0] RUN_ACTIVE = 3'd1;
  localparam [STATE_W-1:0] RUN_WAIT_WR = 3'd2;
  localparam [STATE_W-1:0] RUN_DRAIN = 3'd3;
  localparam [STATE_W-1:0] RUN_CLEAR = 3'd4;
  localparam [STATE_W-1:0] RUN_RECORD = 3'd5;
  localparam [STATE_W-1:0] RUN_RESTART = 3'd6;
  localparam [STATE_W-1:0] RUN_SWEEP = 3'd7;

  input wire clk;
  input wire rst_n;

  input wire reg_enable;
  input wire reg_stop_on_error;
  input wire reg_eng_reset;
  input wire reg_resume;
  input wire [RZF_ADDR_W-1:0] reg_ring_base;
  input wire [LOG2_W-1:0] reg_ring_log2;
  input wire reg_ring_size_wr;
  input wire reg_tail_wr;
  input wire [IDX_W-1:0] reg_tail_value;
  output wire [IDX_W-1:0] jq_head;
  output wire [IDX_W-1:0] jq_tail;
  output wire jq_busy;
  output wire jq_halted;
  output wire jq_resetting;
  output wire jq_queue_empty;
  output wire jq_doorbell_err;
  output wire jq_done;
  output wire [WORD_W-1:0] jq_done_word0;
  output wire jq_done_irq;
  output wire jq_done_bus_err;
  output wire [RZF_ADDR_W-1:0] jq_done_err_addr;
  output wire jq_halt;
  output wire jq_cleared;

  output wire [RZF_DESC_W-1:0] job_desc;
  output wire job_active;
  output wire job_start;
  output wire job_abort;
  output wire eng_clear;
  input wire seq_done;
  input wire seq_idle;
  input wire rd_idle;
  input wire wr_idle;

  output wire dsc_req_valid;
  input wire dsc_req_ready;
  output wire [RZF_ADDR_W-1:0] dsc_req_addr;
  input wire dsc_rsp_valid;
  input wire [RZF_AXI_DATA_W-1:0] dsc_rsp_data;
  input wire dsc_rsp_last;
  input wire dsc_rsp_err;

  output wire cpl_valid;
  input wire cpl_ready;
  output wire [RZF_ADDR_W-1:0] cpl_addr;
  output wire [RZF_AXI_DATA_W-1:0] cpl_data;
  input wire cpl_done;
  input wire cpl_err;

  input wire rd_err;
  input wire [RZF_ADDR_W-1:0] rd_err_addr;
  input wire wr_err;
  input wire [RZF_ADDR_W-1:0] wr_err_addr;
  input wire spad_uncorrectable;
  input wire cmt_timeout;
  input wire nrm_nan;
  input wire nrm_overflow;
  input wire [MASKED_INC_W-1:0] nrm_masked;

  input wire flt_fatal;
  input wire flt_rollback;
  input wire flt_corrected;
  input wire flt_restart;
  output wire jq_restarted;
  input wire spad_init_busy;
  output wire jq_ecc_corrected;
  output wire jq_ecc_uncorrectable;
  output wire jq_par_err;

  // Ring pointers and queue flags
  reg [IDX_W-1:0] ring_head;
  reg [IDX_W-1:0] ring_tail;
  reg [IDX_W-1:0] fetch_idx;
  reg [IDX_W-1:0] take_idx;
  reg queue_halted;
  reg queue_halt_pending;
  reg queue_resetting;

  // Descriptor fetch
  reg fetch_busy;
  reg fetch_drop;
  reg fetch_err;
  reg dsc_req_valid_q;
  reg [RZF_ADDR_W-1:0] dsc_req_addr_q;
  reg next_valid;
  reg next_rd_err;
  reg [CHECK_STAGES-1:0] next_check_wait;
  reg next_checked;

  // Running job
  reg [STATE_W-1:0] run_state;
  reg run_started;
  reg run_no_record;
  reg [IDX_W-1:0] run_idx;
  reg [RZF_STATUS_W-1:0] run_status;
  reg [RZF_ADDR_W-1:0] run_err_addr;
  reg run_nan;
  reg run_overflow;
  reg run_corrected;
  reg [WORD_W-1:0] run_masked;
  reg [WORD_W-1:0] run_cycles;
  reg [WORD_W-1:0] run_recoveries;
  reg job_active_q;
  reg job_start_q;
  reg reset_clear_q;
  reg eng_clear_q;
  reg cpl_valid_q;
  reg run_stopped;
  reg restarted_q;
  reg [RZF_DESC_WORDS-1:0] par_bad_s1;
  reg par_err_s2;

  // Record awaiting its response
  reg out_pending;
  reg [WORD_W-1:0] out_word0;
  reg out_irq;
  reg out_bus_err;
  reg [RZF_ADDR_W-1:0] out_err_addr;
  reg [RZF_ADDR_W-1:0] out_addr;

  // Events to the register file
  reg done_q;
  reg [WORD_W-1:0] done_word0_q;
  reg done_irq_q;
  reg done_bus_err_q;
  reg [RZF_ADDR_W-1:0] done_err_addr_q;
  reg halt_q;
  reg cleared_q;
  reg doorbell_err_q;

  wire [RZF_DESC_W-1:0] next_desc;
  wire next_bad;
  wire run_single;
  wire run_double;
  wire [RZF_DESC_WORDS-1:0] run_par_bad;

  // Ring geometry
  wire [IDX_W-1:0] ring_slot_mask = ~({IDX_W{1'b1}} << reg_ring_log2);
  wire [IDX_W-1:0] ring_idx_mask = {ring_slot_mask[IDX_W-2:0], 1'b1};
  wire [IDX_W:0] ring_capacity = {{IDX_W{1'b0}}, 1'b1} << reg_ring_log2;

  // Doorbell, checked against the head before any advance this cycle
  wire [IDX_W-1:0] tail_new = reg_tail_value & ring_idx_mask;
  wire [IDX_W-1:0] tail_occupancy = (tail_new - ring_head) & ring_idx_mask;
  wire tail_bad = {1'b0, tail_occupancy} > ring_capacity;

  // Queue gates
  wire run_collect = (run_state == RUN_ACTIVE) | ((run_state == RUN_WAIT_WR) & run_started);
  wire run_loaded = run_state != RUN_IDLE;
  wire queue_open = reg_enable & ~queue_halted & ~queue_halt_pending & ~queue_resetting & ~flt_fatal;
  wire run_restarting = (run_state == RUN_RESTART) | (run_state == RUN_SWEEP);
  wire job_abort_now = (run_state == RUN_DRAIN) | (run_state == RUN_CLEAR) | run_restarting |
                      (queue_resetting & ~cpl_valid_q) | reset_clear_q;
  wire fetch_start = queue_open & ~job_abort_now & ~next_valid & ~fetch_busy & (fetch_idx != ring_tail);
  wire dsc_req_fire = dsc_req_valid_q & dsc_req_ready;
  wire dsc_rsp_end = dsc_rsp_valid & dsc_rsp_last;
  wire cpl_fire = cpl_valid_q & cpl_ready;

  // Errors, where the first one wins and same-cycle ties go by this order
  wire err_uncorrectable = spad_uncorrectable | run_double;
  wire err_any = flt_fatal | err_uncorrectable | rd_err | wr_err | cmt_timeout;
  wire [RZF_STATUS_W-1:0] err_code =
      flt_fatal ? RZF_ST_FATAL :
      err_uncorrectable ? RZF_ST_UNCORRECTABLE :
      rd_err ? RZF_ST_READ_ERROR :
      wr_err ? RZF_ST_WRITE_ERROR :
      RZF_ST_TIMEOUT;
  wire [RZF_ADDR_W-1:0] err_addr =
      (flt_fatal | err_uncorrectable) ? {RZF_ADDR_W{1'b0}} :
      rd_err ? rd_err_addr :
      wr_err ? wr_err_addr :
      {RZF_ADDR_W{1'b0}};

  // Record leaving the running slot, with or without a beat on the bus. After
  // a fatal fault or a restart request the sequencer keeps its uncommitted
  // slices, because nothing commits any more, so only the AXI side has to
  // drain. That holds until the next eng_clear.
  wire run_all_idle = (seq_idle | run_stopped | flt_fatal) & rd_idle & wr_idle;
  wire record_direct = (run_state == RUN_RECORD) & run_no_record & ~queue_resetting;
  wire record_leave = cpl_fire | record_direct;
  wire record_halts = reg_stop_on_error & (run_status != RZF_ST_OK);
  wire slot_free = (run_state == RUN_IDLE) | (record_leave & ~record_halts);
  wire take = next_checked & queue_open & slot_free;
  wire take_starts = ~next_rd_err & ~next_bad;

  // Completion, and the halt that follows an error under STOP_ON_ERROR
  wire done_now = (out_pending & cpl_done) | record_direct;
  wire done_halts = queue_halt_pending | (record_direct & record_halts) |
                    (out_pending & cpl_done & cpl_err & reg_stop_on_error);

  // Engine reset waits for a presented record to be taken and answered.
  wire reset_quiet = run_all_idle & ~fetch_busy & ~cpl_valid_q & ~out_pending;
  wire reset_finish = queue_resetting & reset_quiet & ~eng_clear_q;

  // Restart of a job that has started and not yet offered its record. Any
  // other flt_restart is answered at once, because the fault manager holds
  // the engine until jq_restarted.
  wire restart_take = flt_restart & run_started & ~queue_resetting & ~err_any &
                      ((run_state == RUN_ACTIVE) | (run_state == RUN_WAIT_WR));
  wire restart_quiet = (run_state == RUN_RESTART) & run_all_idle & ~fetch_busy & ~out_pending &
                       ~eng_clear_q;
  wire restart_fatal = run_restarting & flt_fatal & ~queue_resetting;
  wire restart_go = (run_state == RUN_SWEEP) & ~spad_init_busy & ~eng_clear_q & ~queue_resetting &
                    ~flt_fatal;
  wire restart_answer = (flt_restart & ~restart_take) | restart_go | restart_fatal |
                        (run_restarting & reset_finish);

  // Record contents
  wire [WORD_W-1:0] desc_flags = job_desc[WORD_W*RZF_DW_FLAGS+:WORD_W];
  wire [WORD_W-1:0] desc_tag = job_desc[WORD_W*RZF_DW_TAG+:WORD_W];
  wire [WORD_W-1:CPL_ALIGN] desc_cpl_lo = job_desc[WORD_W*RZF_DW_COMPLETION+CPL_ALIGN+:WORD_W-CPL_ALIGN];
  wire [ADDR_HI_W-1:0] desc_cpl_hi = job_desc[WORD_W*(RZF_DW_COMPLETION+1)+:ADDR_HI_W];
  wire [RZF_ADDR_W-1:0] record_addr = {desc_cpl_hi, desc_cpl_lo, {CPL_ALIGN{1'b0}}};

  wire [WORD_W-1:0] record_word0;
  assign record_word0[RZF_STATUS_W-1:0] = run_status;
  assign record_word0[RZF_CPL_NAN_BIT] = run_nan;
  assign record_word0[RZF_CPL_MASKED_BIT] = run_masked != 0;
  assign record_word0[RZF_CPL_OVERFLOW_BIT] = run_overflow;
  assign record_word0[RZF_CPL_RECOVERED_BIT] = run_recoveries != 0;
  assign record_word0[RZF_CPL_CORRECTED_BIT] = run_corrected;
  assign record_word0[WORD_W-1:RZF_CPL_CORRECTED_BIT+1] = {(WORD_W - RZF_CPL_CORRECTED_BIT - 1) {1'b0}};

  wire record_bus_err = (run_status == RZF_ST_READ_ERROR) | (run_status == RZF_ST_WRITE_ERROR);

  // Saturating accumulators
  wire [WORD_W:0] masked_sum = {1'b0, run_masked} + {{(WORD_W + 1 - MASKED_INC_W) {1'b0}}, nrm_masked};
  wire [WORD_W-1:0] masked_next = masked_sum[WORD_W] ? {WORD_W{1'b1}} : masked_sum[WORD_W-1:0];
  wire [WORD_W-1:0] cycles_next = (&run_cycles) ? run_cycles : run_cycles + 1'b1;
  wire [WORD_W-1:0] recoveries_next = (&run_recoveries) ? run_recoveries : run_recoveries + 1'b1;

  // Descriptor storage and check
  rzf_jobq_store u_store (
      .clk        (clk),
      .beat_valid (dsc_rsp_valid & fetch_busy),
      .beat_high  (dsc_rsp_last),
      .beat_data  (dsc_rsp_data),
      .load       (take),
      .scrub      (run_loaded),
      .next_desc  (next_desc),
      .run_desc   (job_desc),
      .run_single (run_single),
      .run_double (run_double),
      .run_par_bad(run_par_bad)
  );

  rzf_jobq_check #(
      .RZF_HAS_FP8 (RZF_HAS_FP8),
      .RZF_HAS_BIAS(RZF_HAS_BIAS)
  ) u_check (
      .clk     (clk),
      .desc    (next_desc),
      .desc_bad(next_bad)
  );

  // Ring pointers, doorbell and halting
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_head <= {IDX_W{1'b0}};
      ring_tail <= {IDX_W{1'b0}};
      fetch_idx <= {IDX_W{1'b0}};
      take_idx <= {IDX_W{1'b0}};
      queue_halted <= 1'b0;
      queue_halt_pending <= 1'b0;
      queue_resetting <= 1'b0;
      doorbell_err_q <= 1'b0;
      halt_q <= 1'b0;
      cleared_q <= 1'b0;
    end else begin
      doorbell_err_q <= reg_tail_wr & tail_bad;
      halt_q <= 1'b0;
      cleared_q <= 1'b0;

      if (reg_eng_reset) begin
        queue_resetting <= 1'b1;
      end

      if (reset_finish | reg_ring_size_wr) begin
        ring_head <= {IDX_W{1'b0}};
        ring_tail <= {IDX_W{1'b0}};
        fetch_idx <= {IDX_W{1'b0}};
        take_idx  <= {IDX_W{1'b0}};
      end else begin
        if (reg_tail_wr & ~tail_bad) begin
          ring_tail <= tail_new;
        end
        if (done_now) begin
          ring_head <= (ring_head + 1'b1) & ring_idx_mask;
        end
        if (take) begin
          take_idx <= (take_idx + 1'b1) & ring_idx_mask;
        end
        if (fetch_start) begin
          fetch_idx <= (fetch_idx + 1'b1) & ring_idx_mask;
        end else if (~queue_open) begin
          fetch_idx <= take_idx;
        end
      end

      if (reset_finish) begin
        queue_resetting <= 1'b0;
        queue_halted <= 1'b0;
        queue_halt_pending <= 1'b0;
        cleared_q <= 1'b1;
      end else begin
        if (done_now & done_halts) begin
          queue_halted <= 1'b1;
          queue_halt_pending <= 1'b0;
          halt_q <= 1'b1;
        end else if (cpl_fire & record_halts) begin
          queue_halt_pending <= 1'b1;
        end else if (reg_resume) begin
          queue_halted <= 1'b0;
        end
      end
    end
  end

  // Descriptor fetch and prefetch buffer
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_busy <= 1'b0;
      fetch_drop <= 1'b0;
      fetch_err <= 1'b0;
      dsc_req_valid_q <= 1'b0;
      dsc_req_addr_q <= {RZF_ADDR_W{1'b0}};
      next_valid <= 1'b0;
      next_rd_err <= 1'b0;
      next_check_wait <= {CHECK_STAGES{1'b0}};
      next_checked <= 1'b0;
    end else begin
      if (fetch_start) begin
        fetch_busy <= 1'b1;
        fetch_drop <= 1'b0;
        fetch_err <= 1'b0;
        dsc_req_valid_q <= 1'b1;
        dsc_req_addr_q <= reg_ring_base + ({{(RZF_ADDR_W - IDX_W) {1'b0}}, fetch_idx & ring_slot_mask} << DESC_SHIFT);
      end else if (dsc_req_fire) begin
        dsc_req_valid_q <= 1'b0;
      end

      if (fetch_busy & dsc_rsp_valid) begin
        fetch_err <= fetch_err | dsc_rsp_err;
      end
      if (fetch_busy & dsc_rsp_end) begin
        fetch_busy <= 1'b0;
      end

      // A dropped descriptor is fetched again when the queue opens.
      next_check_wait <= {next_check_wait[CHECK_STAGES-2:0], 1'b0};
      if (~queue_open) begin
        next_valid <= 1'b0;
        next_checked <= 1'b0;
        next_check_wait <= {CHECK_STAGES{1'b0}};
        if (fetch_busy) begin
          fetch_drop <= 1'b1;
        end
      end else if (take) begin
        next_valid   <= 1'b0;
        next_checked <= 1'b0;
      end else if (fetch_busy & dsc_rsp_end & ~fetch_drop) begin
        next_valid <= 1'b1;
        next_rd_err <= fetch_err | dsc_rsp_err;
        next_check_wait <= {{(CHECK_STAGES - 1) {1'b0}}, 1'b1};
      end else if (next_check_wait[CHECK_STAGES-1]) begin
        next_checked <= 1'b1;
      end
    end
  end

  // Running job
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_state <= RUN_IDLE;
      run_started <= 1'b0;
      run_no_record <= 1'b0;
      run_idx <= {IDX_W{1'b0}};
      run_status <= RZF_ST_OK;
      run_err_addr <= {RZF_ADDR_W{1'b0}};
      run_nan <= 1'b0;
      run_overflow <= 1'b0;
      run_corrected <= 1'b0;
      run_masked <= {WORD_W{1'b0}};
      run_cycles <= {WORD_W{1'b0}};
      run_recoveries <= {WORD_W{1'b0}};
      job_active_q <= 1'b0;
      job_start_q <= 1'b0;
      reset_clear_q <= 1'b0;
      eng_clear_q <= 1'b0;
      cpl_valid_q <= 1'b0;
      run_stopped <= 1'b0;
      restarted_q <= 1'b0;
    end else begin
      job_start_q   <= 1'b0;
      eng_clear_q   <= 1'b0;
      reset_clear_q <= reset_finish;
      restarted_q   <= restart_answer;

      if (eng_clear_q) begin
        run_stopped <= 1'b0;
      end else if (flt_fatal | restart_take) begin
        run_stopped <= 1'b1;
      end

      if (reset_finish) begin
        // The running job is abandoned without a record.
        run_state <= RUN_IDLE;
        run_started <= 1'b0;
        job_active_q <= 1'b0;
        cpl_valid_q <= 1'b0;
        eng_clear_q <= 1'b1;
      end else if (take) begin
        run_state <= take_starts ? RUN_ACTIVE : RUN_WAIT_WR;
        run_started <= take_starts;
        run_no_record <= next_rd_err;
        run_idx <= take_idx;
        run_status <= next_rd_err ? RZF_ST_READ_ERROR : next_bad ? RZF_ST_DESC_ERROR : RZF_ST_OK;
        run_err_addr <= next_rd_err ? dsc_req_addr_q : {RZF_ADDR_W{1'b0}};
        run_nan <= 1'b0;
        run_overflow <= 1'b0;
        run_corrected <= 1'b0;
        run_masked <= {WORD_W{1'b0}};
        run_cycles <= {WORD_W{1'b0}};
        run_recoveries <= {WORD_W{1'b0}};
        job_active_q <= take_starts;
        job_start_q <= take_starts;
        cpl_valid_q <= 1'b0;
      end else begin
        // Job flags and counters
        if (run_collect | (run_state == RUN_DRAIN)) begin
          run_nan <= run_nan | nrm_nan;
          run_overflow <= run_overflow | nrm_overflow;
          run_corrected <= run_corrected | flt_corrected | run_single;
          run_masked <= masked_next;
          if (flt_rollback) begin
            run_recoveries <= recoveries_next;
          end
        end
        if (run_loaded & (run_state != RUN_RECORD)) begin
          run_cycles <= cycles_next;
        end
        if (run_collect & err_any & (run_status == RZF_ST_OK)) begin
          run_status   <= err_code;
          run_err_addr <= err_addr;
        end

        if (queue_resetting) begin
          // Hold until the reset completes. Only a presented record moves on.
          if (cpl_fire) begin
            run_state <= RUN_IDLE;
            job_active_q <= 1'b0;
            cpl_valid_q <= 1'b0;
          end
        end else if (restart_take) begin
          run_state <= RUN_RESTART;
        end else if (restart_fatal) begin
          // A fatal fault ends the job being restarted like any other
          run_state  <= RUN_DRAIN;
          run_status <= RZF_ST_FATAL;
        end else begin
          case (run_state)
            RUN_ACTIVE: begin
              if (err_any) begin
                run_state <= RUN_DRAIN;
              end else if (seq_done) begin
                run_state <= RUN_WAIT_WR;
              end
            end
            RUN_WAIT_WR: begin
              if (run_started & err_any) begin
                run_state <= RUN_DRAIN;
              end else if (wr_idle & ~out_pending) begin
                run_state   <= RUN_RECORD;
                cpl_valid_q <= ~run_no_record;
              end
            end
            RUN_RESTART: begin
              if (restart_quiet) begin
                run_state   <= RUN_SWEEP;
                eng_clear_q <= 1'b1;
              end
            end
            RUN_SWEEP: begin
              // The drains of the first run are written again, so their
              // flags and counts start over. The cycle and recovery counts
              // and CORRECTED cover the whole job.
              if (restart_go) begin
                run_state <= RUN_ACTIVE;
                job_start_q <= 1'b1;
                run_nan <= 1'b0;
                run_overflow <= 1'b0;
                run_masked <= {WORD_W{1'b0}};
              end
            end
            RUN_DRAIN: begin
              if (run_all_idle & ~out_pending) begin
                run_state   <= RUN_CLEAR;
                // A fatal engine is left as it stopped until rst_n
                eng_clear_q <= ~flt_fatal;
              end
            end
            RUN_CLEAR: begin
              run_state   <= RUN_RECORD;
              cpl_valid_q <= 1'b1;
            end
            RUN_RECORD: begin
              if (record_leave) begin
                run_state <= RUN_IDLE;
                job_active_q <= 1'b0;
                cpl_valid_q <= 1'b0;
              end
            end
            default: begin
              run_state <= RUN_IDLE;
            end
          endcase
        end
      end
    end
  end

  // Record in flight and completion events

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pending <= 1'b0;
      out_word0 <= {WORD_W{1'b0}};
      out_irq <= 1'b0;
      out_bus_err <= 1'b0;
      out_err_addr <= {RZF_ADDR_W{1'b0}};
      out_addr <= {RZF_ADDR_W{1'b0}};
      done_q <= 1'b0;
      done_word0_q <= {WORD_W{1'b0}};
      done_irq_q <= 1'b0;
      done_bus_err_q <= 1'b0;
      done_err_addr_q <= {RZF_ADDR_W{1'b0}};
    end else begin
      done_q <= done_now;

      if (cpl_fire) begin
        out_pending <= 1'b1;
        out_word0 <= record_word0;
        out_irq <= desc_flags[RZF_DF_IRQ_ON_DONE];
        out_bus_err <= record_bus_err;
        out_err_addr <= run_err_addr;
        out_addr <= record_addr;
      end else if (out_pending & cpl_done) begin
        out_pending <= 1'b0;
      end

      // A failed record write is reported as a write error on the record.
      if (record_direct) begin
        done_word0_q <= record_word0;
        done_irq_q <= desc_flags[RZF_DF_IRQ_ON_DONE];
        done_bus_err_q <= record_bus_err;
        done_err_addr_q <= run_err_addr;
      end else if (out_pending & cpl_done) begin
        done_word0_q <= cpl_err ? {out_word0[WORD_W-1:RZF_STATUS_W], RZF_ST_WRITE_ERROR} : out_word0;
        done_irq_q <= out_irq;
        done_bus_err_q <= out_bus_err | cpl_err;
        done_err_addr_q <= cpl_err ? out_addr : out_err_addr;
      end
    end
  end

  // Descriptor parity, compared in one stage and reduced in the next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_bad_s1 <= {RZF_DESC_WORDS{1'b0}};
      par_err_s2 <= 1'b0;
    end else begin
      par_bad_s1 <= run_loaded ? run_par_bad : {RZF_DESC_WORDS{1'b0}};
      par_err_s2 <= |par_bad_s1;
    end
  end

  // Outputs
  assign jq_head = ring_head;
  assign jq_tail = ring_tail;
  assign jq_busy = run_loaded | out_pending | next_valid | fetch_busy;
  assign jq_halted = queue_halted;
  assign jq_resetting = queue_resetting;
  assign jq_queue_empty = (ring_head == ring_tail) & ~run_loaded & ~out_pending;
  assign jq_doorbell_err = doorbell_err_q;
  assign jq_done = done_q;
  assign jq_done_word0 = done_word0_q;
  assign jq_done_irq = done_irq_q;
  assign jq_done_bus_err = done_bus_err_q;
  assign jq_done_err_addr = done_err_addr_q;
  assign jq_halt = halt_q;
  assign jq_cleared = cleared_q;

  assign job_active = job_active_q;
  assign job_start = job_start_q;
  assign job_abort = job_abort_now;
  assign eng_clear = eng_clear_q;

  assign dsc_req_valid = dsc_req_valid_q;
  assign dsc_req_addr = dsc_req_addr_q;

  assign cpl_valid = cpl_valid_q;
  assign cpl_addr = record_addr;
  assign cpl_data = {
    {(CPL_WORDS - CPL_USED_WORDS) * WORD_W{1'b0}},
    run_recoveries,
    run_cycles,
    {{(WORD_W - ADDR_HI_W) {1'b0}}, run_err_addr[RZF_ADDR_W-1:WORD_W]},
    run_err_addr[WORD_W-1:0],
    run_masked,
    {{(WORD_W - IDX_W) {1'b0}}, run_idx},
    desc_tag,
    record_word0
  };

  assign jq_ecc_corrected = run_loaded & run_single;
  assign jq_ecc_uncorrectable = run_loaded & run_double;
  assign jq_par_err = par_err_s2;
  assign jq_restarted = restarted_q;

endmodule
