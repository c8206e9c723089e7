// Job queue controller: ring indices, descriptor fetch, the running job's
// states, errors and counts, and its completion record. The job queue runs two
// copies of it on the same inputs and compares their ctl_state every cycle,
// so every flop here is part of that vector.
module rzf_jobq_ctrl (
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
    desc_irq,
    desc_tag,
    record_addr,
    job_active,
    job_start,
    job_abort,
    job_abort_due,
    eng_clear,
    seq_done,
    seq_idle,
    rd_idle,
    wr_idle,
    dsc_req_valid,
    dsc_req_ready,
    dsc_req_addr,
    dsc_rsp_valid,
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
    next_bad,
    run_single,
    run_double,
    take,
    run_loaded,
    fetch_busy,
    ctl_state
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_regs.vh"
  `include "rzf_status.vh"

  localparam IDX_W = RZF_RING_IDX_W;
  localparam LOG2_W = 4;
  localparam WORD_W = RZF_DESC_WORD_W;
  localparam MASKED_INC_W = 5;
  localparam FETCH_STATE_W = 9 + RZF_ADDR_W;
  localparam REC_STATE_W = 6 + 3 * RZF_ADDR_W + 2 * WORD_W;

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

  // Every flop, in the order of ctl_state
  localparam CTL_STATE_W = 4 * IDX_W + 6 + FETCH_STATE_W + STATE_W + 2 + IDX_W +
      RZF_STATUS_W + RZF_ADDR_W + 3 + 3 * WORD_W + 7 + REC_STATE_W;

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

  input wire desc_irq;
  input wire [WORD_W-1:0] desc_tag;
  input wire [RZF_ADDR_W-1:0] record_addr;
  output wire job_active;
  output wire job_start;
  output wire job_abort;
  output wire job_abort_due;
  output wire eng_clear;
  input wire seq_done;
  input wire seq_idle;
  input wire rd_idle;
  input wire wr_idle;

  output wire dsc_req_valid;
  input wire dsc_req_ready;
  output wire [RZF_ADDR_W-1:0] dsc_req_addr;
  input wire dsc_rsp_valid;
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

  input wire next_bad;
  input wire run_single;
  input wire run_double;
  output wire take;
  output wire run_loaded;
  output wire fetch_busy;
  output wire [CTL_STATE_W-1:0] ctl_state;

  // Ring pointers and queue flags
  reg [IDX_W-1:0] ring_head;
  reg [IDX_W-1:0] ring_tail;
  reg [IDX_W-1:0] fetch_idx;
  reg [IDX_W-1:0] take_idx;
  reg queue_halted;
  reg queue_halt_pending;
  reg queue_resetting;

  // Descriptor fetch
  wire next_valid;
  wire next_rd_err;
  wire next_checked;
  wire [FETCH_STATE_W-1:0] fetch_state;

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

  // Events to the register file
  reg halt_q;
  reg cleared_q;
  reg doorbell_err_q;

  wire out_pending;
  wire [REC_STATE_W-1:0] rec_state;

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
  assign run_loaded = run_state != RUN_IDLE;
  wire queue_open = reg_enable & ~queue_halted & ~queue_halt_pending & ~queue_resetting & ~flt_fatal;
  wire run_restarting = (run_state == RUN_RESTART) | (run_state == RUN_SWEEP);
  wire job_abort_now = (run_state == RUN_DRAIN) | (run_state == RUN_CLEAR) | run_restarting |
                      (queue_resetting & ~cpl_valid_q) | reset_clear_q;
  wire fetch_start = queue_open & ~job_abort_now & ~next_valid & ~fetch_busy & (fetch_idx != ring_tail);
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
  // a restart request the sequencer keeps its uncommitted slices, because
  // nothing commits any more, so only the AXI side has to drain. That holds
  // until the next eng_clear. A fatal fault keeps them too, but the arrays
  // still carry some, so there the fault manager's flush has to settle first
  // (its flt_abort_done comes in on seq_idle).
  wire run_all_idle = (seq_idle | (run_stopped & ~flt_fatal)) & rd_idle & wr_idle;
  wire record_direct = (run_state == RUN_RECORD) & run_no_record & ~queue_resetting;
  wire record_leave = cpl_fire | record_direct;
  wire record_halts = reg_stop_on_error & (run_status != RZF_ST_OK);
  wire slot_free = (run_state == RUN_IDLE) | (record_leave & ~record_halts);
  assign take = next_checked & queue_open & slot_free;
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

  // Saturating accumulators
  wire [WORD_W:0] masked_sum = {1'b0, run_masked} + {{(WORD_W + 1 - MASKED_INC_W) {1'b0}}, nrm_masked};
  wire [WORD_W-1:0] masked_next = masked_sum[WORD_W] ? {WORD_W{1'b1}} : masked_sum[WORD_W-1:0];
  wire [WORD_W-1:0] cycles_next = (&run_cycles) ? run_cycles : run_cycles + 1'b1;
  wire [WORD_W-1:0] recoveries_next = (&run_recoveries) ? run_recoveries : run_recoveries + 1'b1;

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
  rzf_jobq_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .reg_ring_base(reg_ring_base),
      .fetch_slot   (fetch_idx & ring_slot_mask),
      .fetch_start  (fetch_start),
      .queue_open   (queue_open),
      .take         (take),
      .dsc_req_valid(dsc_req_valid),
      .dsc_req_ready(dsc_req_ready),
      .dsc_req_addr (dsc_req_addr),
      .dsc_rsp_valid(dsc_rsp_valid),
      .dsc_rsp_last (dsc_rsp_last),
      .dsc_rsp_err  (dsc_rsp_err),
      .fetch_busy   (fetch_busy),
      .next_valid   (next_valid),
      .next_rd_err  (next_rd_err),
      .next_checked (next_checked),
      .fetch_state  (fetch_state)
  );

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
      end else if (restart_take) begin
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
        run_err_addr <= next_rd_err ? dsc_req_addr : {RZF_ADDR_W{1'b0}};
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
              // Every error drain has its status by now, so a drain without
              // one follows an upset of this controller.
              if (run_status == RZF_ST_OK) begin
                run_status <= RZF_ST_FATAL;
              end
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
  // Record and completion events
  rzf_jobq_record u_record (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_irq        (desc_irq),
      .desc_tag        (desc_tag),
      .record_addr     (record_addr),
      .run_status      (run_status),
      .run_err_addr    (run_err_addr),
      .run_nan         (run_nan),
      .run_overflow    (run_overflow),
      .run_corrected   (run_corrected),
      .run_masked      (run_masked),
      .run_cycles      (run_cycles),
      .run_recoveries  (run_recoveries),
      .run_idx         (run_idx),
      .cpl_fire        (cpl_fire),
      .record_direct   (record_direct),
      .cpl_addr        (cpl_addr),
      .cpl_data        (cpl_data),
      .cpl_done        (cpl_done),
      .cpl_err         (cpl_err),
      .out_pending     (out_pending),
      .jq_done         (jq_done),
      .jq_done_word0   (jq_done_word0),
      .jq_done_irq     (jq_done_irq),
      .jq_done_bus_err (jq_done_bus_err),
      .jq_done_err_addr(jq_done_err_addr),
      .rec_state       (rec_state)
  );

  // Outputs
  assign jq_head = ring_head;
  assign jq_tail = ring_tail;
  assign jq_busy = run_loaded | out_pending | next_valid | fetch_busy;
  assign jq_halted = queue_halted;
  assign jq_resetting = queue_resetting;
  assign jq_queue_empty = (ring_head == ring_tail) & ~run_loaded & ~out_pending;
  assign jq_doorbell_err = doorbell_err_q;
  assign jq_halt = halt_q;
  assign jq_cleared = cleared_q;

  assign job_active = job_active_q;
  assign job_start = job_start_q;
  assign job_abort = job_abort_now;
  // The abort as of the cycle that decides it, for the fault manager
  assign job_abort_due = job_abort_now | (run_collect & err_any) | reg_eng_reset;
  assign eng_clear = eng_clear_q;

  assign cpl_valid = cpl_valid_q;
  assign jq_restarted = restarted_q;

  // Every flop, for the comparison of the two copies
  assign ctl_state = {
    ring_head,
    ring_tail,
    fetch_idx,
    take_idx,
    queue_halted,
    queue_halt_pending,
    queue_resetting,
    doorbell_err_q,
    halt_q,
    cleared_q,
    fetch_state,
    run_state,
    run_started,
    run_no_record,
    run_idx,
    run_status,
    run_err_addr,
    run_nan,
    run_overflow,
    run_corrected,
    run_masked,
    run_cycles,
    run_recoveries,
    job_active_q,
    job_start_q,
    reset_clear_q,
    eng_clear_q,
    cpl_valid_q,
    run_stopped,
    restarted_q,
    rec_state
  };

endmodule
