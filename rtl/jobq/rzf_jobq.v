// Job queue. It fetches the descriptor at the ring's take index and checks it
// while the running job proceeds, then moves it into the running slot in the
// cycle the previous completion record is handed to the write DMA, so jobs
// follow each other without a gap. A job ends with seq_done and wr_idle, or
// with the first error, which raises job_abort until every unit is idle. A
// restart aborts the running job, clears the engine and runs the job again
// from its stored descriptor. The ring head advances when the record has its
// write response. With the safety layer a second copy of the controller runs
// beside the first, and any difference between their flops is held in
// jq_ctl_err until rst_n.
module rzf_jobq #(
    parameter RZF_HAS_FP8 = 1,
    parameter RZF_HAS_BIAS = 1,
    parameter RZF_HAS_SAFETY = 1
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
    jq_ecc_word,
    jq_selftest,
    jq_st_mismatch,
    jq_par_err,
    jq_ctl_err
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_regs.vh"
  `include "rzf_status.vh"

  localparam IDX_W = RZF_RING_IDX_W;
  localparam LOG2_W = 4;
  localparam WORD_W = RZF_DESC_WORD_W;
  localparam ADDR_HI_W = RZF_ADDR_W - WORD_W;
  localparam CPL_ALIGN = 6;
  localparam MASKED_INC_W = 5;
  localparam ECC_WORD_W = 4;
  localparam ST_COUNT_W = 8;
  localparam [ST_COUNT_W-1:0] ST_WINDOW_LAST = RZF_LS_ST_CYCLES + 1;

  // Width of ctl_state: ring and job indices, record words, addresses, the
  // status and the one-bit flops
  localparam CTL_FLAGS = 36;
  localparam CTL_STATE_W = 5 * IDX_W + 5 * WORD_W + 5 * RZF_ADDR_W + RZF_STATUS_W + CTL_FLAGS;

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
  output wire [ECC_WORD_W-1:0] jq_ecc_word;
  input wire jq_selftest;
  output wire jq_st_mismatch;
  output wire jq_par_err;
  output wire jq_ctl_err;

  wire [RZF_DESC_W-1:0] next_desc;
  wire next_bad;
  wire run_single;
  wire run_double;
  wire [ECC_WORD_W-1:0] run_codeword;
  wire [RZF_DESC_WORDS-1:0] run_par_bad;
  wire take;
  wire run_loaded;
  wire fetch_busy;
  wire [CTL_STATE_W-1:0] ctl_state_main;
  reg [RZF_DESC_WORDS-1:0] par_bad_s1;
  reg par_err_s2;

  // Record fields of the running descriptor
  wire desc_irq = job_desc[WORD_W*RZF_DW_FLAGS+RZF_DF_IRQ_ON_DONE];
  wire [WORD_W-1:0] desc_tag = job_desc[WORD_W*RZF_DW_TAG+:WORD_W];
  wire [WORD_W-1:CPL_ALIGN] desc_cpl_lo = job_desc[WORD_W*RZF_DW_COMPLETION+CPL_ALIGN+:WORD_W-CPL_ALIGN];
  wire [ADDR_HI_W-1:0] desc_cpl_hi = job_desc[WORD_W*(RZF_DW_COMPLETION+1)+:ADDR_HI_W];
  wire [RZF_ADDR_W-1:0] record_addr = {desc_cpl_hi, desc_cpl_lo, {CPL_ALIGN{1'b0}}};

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
      .run_codeword(run_codeword),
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

  // Controller, whose outputs leave from this copy
  rzf_jobq_ctrl u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_enable        (reg_enable),
      .reg_stop_on_error (reg_stop_on_error),
      .reg_eng_reset     (reg_eng_reset),
      .reg_resume        (reg_resume),
      .reg_ring_base     (reg_ring_base),
      .reg_ring_log2     (reg_ring_log2),
      .reg_ring_size_wr  (reg_ring_size_wr),
      .reg_tail_wr       (reg_tail_wr),
      .reg_tail_value    (reg_tail_value),
      .jq_head           (jq_head),
      .jq_tail           (jq_tail),
      .jq_busy           (jq_busy),
      .jq_halted         (jq_halted),
      .jq_resetting      (jq_resetting),
      .jq_queue_empty    (jq_queue_empty),
      .jq_doorbell_err   (jq_doorbell_err),
      .jq_done           (jq_done),
      .jq_done_word0     (jq_done_word0),
      .jq_done_irq       (jq_done_irq),
      .jq_done_bus_err   (jq_done_bus_err),
      .jq_done_err_addr  (jq_done_err_addr),
      .jq_halt           (jq_halt),
      .jq_cleared        (jq_cleared),
      .desc_irq          (desc_irq),
      .desc_tag          (desc_tag),
      .record_addr       (record_addr),
      .job_active        (job_active),
      .job_start         (job_start),
      .job_abort         (job_abort),
      .job_abort_due     (job_abort_due),
      .eng_clear         (eng_clear),
      .seq_done          (seq_done),
      .seq_idle          (seq_idle),
      .rd_idle           (rd_idle),
      .wr_idle           (wr_idle),
      .dsc_req_valid     (dsc_req_valid),
      .dsc_req_ready     (dsc_req_ready),
      .dsc_req_addr      (dsc_req_addr),
      .dsc_rsp_valid     (dsc_rsp_valid),
      .dsc_rsp_last      (dsc_rsp_last),
      .dsc_rsp_err       (dsc_rsp_err),
      .cpl_valid         (cpl_valid),
      .cpl_ready         (cpl_ready),
      .cpl_addr          (cpl_addr),
      .cpl_data          (cpl_data),
      .cpl_done          (cpl_done),
      .cpl_err           (cpl_err),
      .rd_err            (rd_err),
      .rd_err_addr       (rd_err_addr),
      .wr_err            (wr_err),
      .wr_err_addr       (wr_err_addr),
      .spad_uncorrectable(spad_uncorrectable),
      .cmt_timeout       (cmt_timeout),
      .nrm_nan           (nrm_nan),
      .nrm_overflow      (nrm_overflow),
      .nrm_masked        (nrm_masked),
      .flt_fatal         (flt_fatal),
      .flt_rollback      (flt_rollback),
      .flt_corrected     (flt_corrected),
      .flt_restart       (flt_restart),
      .jq_restarted      (jq_restarted),
      .spad_init_busy    (spad_init_busy),
      .next_bad          (next_bad),
      .run_single        (run_single),
      .run_double        (run_double),
      .take              (take),
      .run_loaded        (run_loaded),
      .fetch_busy        (fetch_busy),
      .ctl_state         (ctl_state_main)
  );

  // Second copy of the controller, compared flop for flop
  generate
    if (RZF_HAS_SAFETY != 0) begin : g_shadow
      wire [CTL_STATE_W-1:0] ctl_state_shadow;
      wire [IDX_W-1:0] shadow_jq_head;
      wire [IDX_W-1:0] shadow_jq_tail;
      wire shadow_jq_busy;
      wire shadow_jq_halted;
      wire shadow_jq_resetting;
      wire shadow_jq_queue_empty;
      wire shadow_jq_doorbell_err;
      wire shadow_jq_done;
      wire [WORD_W-1:0] shadow_jq_done_word0;
      wire shadow_jq_done_irq;
      wire shadow_jq_done_bus_err;
      wire [RZF_ADDR_W-1:0] shadow_jq_done_err_addr;
      wire shadow_jq_halt;
      wire shadow_jq_cleared;
      wire shadow_job_active;
      wire shadow_job_start;
      wire shadow_job_abort;
      wire shadow_job_abort_due;
      wire shadow_eng_clear;
      wire shadow_dsc_req_valid;
      wire [RZF_ADDR_W-1:0] shadow_dsc_req_addr;
      wire shadow_cpl_valid;
      wire [RZF_ADDR_W-1:0] shadow_cpl_addr;
      wire [RZF_AXI_DATA_W-1:0] shadow_cpl_data;
      wire shadow_jq_restarted;
      wire shadow_take;
      wire shadow_run_loaded;
      wire shadow_fetch_busy;
      wire ctl_mismatch;
      reg ctl_err_q;

      rzf_jobq_ctrl u_ctrl_shadow (
          .clk               (clk),
          .rst_n             (rst_n),
          .reg_enable        (reg_enable),
          .reg_stop_on_error (reg_stop_on_error),
          .reg_eng_reset     (reg_eng_reset),
          .reg_resume        (reg_resume),
          .reg_ring_base     (reg_ring_base),
          .reg_ring_log2     (reg_ring_log2),
          .reg_ring_size_wr  (reg_ring_size_wr),
          .reg_tail_wr       (reg_tail_wr),
          .reg_tail_value    (reg_tail_value),
          .jq_head           (shadow_jq_head),
          .jq_tail           (shadow_jq_tail),
          .jq_busy           (shadow_jq_busy),
          .jq_halted         (shadow_jq_halted),
          .jq_resetting      (shadow_jq_resetting),
          .jq_queue_empty    (shadow_jq_queue_empty),
          .jq_doorbell_err   (shadow_jq_doorbell_err),
          .jq_done           (shadow_jq_done),
          .jq_done_word0     (shadow_jq_done_word0),
          .jq_done_irq       (shadow_jq_done_irq),
          .jq_done_bus_err   (shadow_jq_done_bus_err),
          .jq_done_err_addr  (shadow_jq_done_err_addr),
          .jq_halt           (shadow_jq_halt),
          .jq_cleared        (shadow_jq_cleared),
          .desc_irq          (desc_irq),
          .desc_tag          (desc_tag),
          .record_addr       (record_addr),
          .job_active        (shadow_job_active),
          .job_start         (shadow_job_start),
          .job_abort         (shadow_job_abort),
          .job_abort_due     (shadow_job_abort_due),
          .eng_clear         (shadow_eng_clear),
          .seq_done          (seq_done),
          .seq_idle          (seq_idle),
          .rd_idle           (rd_idle),
          .wr_idle           (wr_idle),
          .dsc_req_valid     (shadow_dsc_req_valid),
          .dsc_req_ready     (dsc_req_ready),
          .dsc_req_addr      (shadow_dsc_req_addr),
          .dsc_rsp_valid     (dsc_rsp_valid),
          .dsc_rsp_last      (dsc_rsp_last),
          .dsc_rsp_err       (dsc_rsp_err),
          .cpl_valid         (shadow_cpl_valid),
          .cpl_ready         (cpl_ready),
          .cpl_addr          (shadow_cpl_addr),
          .cpl_data          (shadow_cpl_data),
          .cpl_done          (cpl_done),
          .cpl_err           (cpl_err),
          .rd_err            (rd_err),
          .rd_err_addr       (rd_err_addr),
          .wr_err            (wr_err),
          .wr_err_addr       (wr_err_addr),
          .spad_uncorrectable(spad_uncorrectable),
          .cmt_timeout       (cmt_timeout),
          .nrm_nan           (nrm_nan),
          .nrm_overflow      (nrm_overflow),
          .nrm_masked        (nrm_masked),
          .flt_fatal         (flt_fatal),
          .flt_rollback      (flt_rollback),
          .flt_corrected     (flt_corrected),
          .flt_restart       (flt_restart),
          .jq_restarted      (shadow_jq_restarted),
          .spad_init_busy    (spad_init_busy),
          .next_bad          (next_bad),
          .run_single        (run_single),
          .run_double        (run_double),
          .take              (shadow_take),
          .run_loaded        (shadow_run_loaded),
          .fetch_busy        (shadow_fetch_busy),
          .ctl_state         (ctl_state_shadow)
      );

      rzf_ls_cmp #(
          .WIDTH(CTL_STATE_W)
      ) u_cmp (
          .clk          (clk),
          .rst_n        (rst_n),
          .cmp_enable   (1'b1),
          .cmp_main     (ctl_state_main),
          .cmp_shadow   (ctl_state_shadow),
          .ls_selftest  (jq_selftest),
          .ls_inject_cmp(1'b0),
          .ls_mismatch  (ctl_mismatch)
      );

      // The comparator's self-test walk and report go to the fault manager's
      // self-test, not into the error flag.
      reg [ST_COUNT_W-1:0] st_window;
      wire st_busy = st_window != {ST_COUNT_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_window <= {ST_COUNT_W{1'b0}};
        end else if (jq_selftest & ~st_busy) begin
          st_window <= {{(ST_COUNT_W - 1) {1'b0}}, 1'b1};
        end else if (st_window == ST_WINDOW_LAST) begin
          st_window <= {ST_COUNT_W{1'b0}};
        end else if (st_busy) begin
          st_window <= st_window + 1'b1;
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ctl_err_q <= 1'b0;
        end else if (ctl_mismatch & ~st_busy) begin
          ctl_err_q <= 1'b1;
        end
      end

      assign jq_ctl_err = ctl_err_q;
      assign jq_st_mismatch = ctl_mismatch & st_busy;

      /* verilator lint_off UNUSEDSIGNAL */
      wire shadow_unused = (|shadow_jq_head) | (|shadow_jq_tail) | shadow_jq_busy | shadow_jq_halted | shadow_jq_resetting | shadow_jq_queue_empty | shadow_jq_doorbell_err | shadow_jq_done | (|shadow_jq_done_word0) | shadow_jq_done_irq | shadow_jq_done_bus_err | (|shadow_jq_done_err_addr) | shadow_jq_halt | shadow_jq_cleared | shadow_job_active | shadow_job_start | shadow_job_abort | shadow_job_abort_due | shadow_eng_clear | shadow_dsc_req_valid | (|shadow_dsc_req_addr) | shadow_cpl_valid | (|shadow_cpl_addr) | (|shadow_cpl_data) | shadow_jq_restarted | shadow_take | shadow_run_loaded | shadow_fetch_busy;
      /* verilator lint_on UNUSEDSIGNAL */
    end else begin : g_single
      /* verilator lint_off UNUSEDSIGNAL */
      wire ctl_unused = |ctl_state_main;
      /* verilator lint_on UNUSEDSIGNAL */

      assign jq_ctl_err = 1'b0;
      assign jq_st_mismatch = 1'b0;

      /* verilator lint_off UNUSEDSIGNAL */
      wire st_unused = jq_selftest;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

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

  // ECC reports, registered. A double-bit error stays until the next load, so
  // it is reported in its first cycle only.
  reg ecc_corrected_q;
  reg ecc_uncorrectable_q;
  reg ecc_double_seen;
  reg [ECC_WORD_W-1:0] ecc_word_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_corrected_q <= 1'b0;
      ecc_uncorrectable_q <= 1'b0;
      ecc_double_seen <= 1'b0;
      ecc_word_q <= {ECC_WORD_W{1'b0}};
    end else begin
      ecc_corrected_q <= run_loaded & run_single & ~run_double;
      ecc_uncorrectable_q <= run_loaded & run_double & ~ecc_double_seen;
      ecc_double_seen <= run_loaded & run_double & ~take;
      if (run_loaded & (run_single | run_double)) begin
        ecc_word_q <= run_codeword;
      end
    end
  end

  assign jq_ecc_corrected = ecc_corrected_q;
  assign jq_ecc_uncorrectable = ecc_uncorrectable_q;
  assign jq_ecc_word = ecc_word_q;
  assign jq_par_err = par_err_s2;

endmodule
