// Fault manager. Every error report of the safety layer lands here: a check,
// softmax-pair or deadline failure, or a double-bit error in a Q buffer or K/V
// slot, sets the two pending flops and starts the rollback (hold, flush,
// settle, refetches, replay, release on rp_done). A sequencer-pair mismatch
// instead flushes, waits for the drains handed out and reloads the pair from
// its compared record, or asks the job queue to restart the job when the
// record cannot back a reload. Failures of one
// key tile, counted by the job-wide index of the oldest uncommitted tile
// whatever their source, escalate from a re-run to a refetch of the oldest
// slot and then to fatal; the watchdog and the fatal inputs are fatal at
// once. The DMA and normalizer pairs recover by themselves, so their
// mismatches are only reported and counted. From the cycle in which the job
// queue decides an abort nothing is recovered: a rollback or reload under way
// is given up, the arrays are flushed, and the hold stays until eng_clear. A
// fatal fault during a job flushes the arrays the same way. The self-test
// holds the sequencer's fills from its start to its end.
module rzf_fault #(
    parameter RZF_HAS_SAFETY = 1,
    parameter [4:0] LS_BUILT = 5'b11000
) (
    clk,
    rst_n,
    eng_clear,
    job_active,
    job_start,
    job_abort,
    job_abort_due,
    jq_busy,
    sa_chk_valid,
    sa_chk_fail,
    oa_done,
    oa_done_fail,
    ls_mismatch,
    cmt_timeout,
    cmt_valid,
    cmt_slot_release,
    cmt_head_valid,
    cmt_head_slot,
    seq_drains_idle,
    drn_valid,
    spad_err_single,
    spad_err_double,
    spad_err_region,
    spad_err_addr,
    rd_sum_refetch,
    rd_sum_refetch_slot,
    rd_sum_fatal,
    rd_rec_fatal,
    spad_wr_refused,
    spad_wr_refused_par,
    nrm_redrain_fatal,
    nrm_chk_redrain,
    wr_redrain_fatal,
    jq_ecc_corrected,
    jq_ecc_uncorrectable,
    jq_ecc_word,
    reg_par_err,
    axi_activity,
    slc_fire,
    flt_err_pending,
    flt_hold,
    flt_abort_done,
    flt_flush,
    flt_refetch,
    flt_refetch_kind,
    flt_refetch_buf,
    seq_refetch_done,
    flt_replay,
    rp_done,
    flt_restart,
    jq_restarted,
    flt_reload,
    flt_reload_drop_head,
    flt_reload_drop_q,
    flt_reload_drop_kv,
    flt_fill_hold,
    seq_rld_ok,
    seq_fill_idle,
    flt_fatal,
    flt_rollback,
    flt_corrected,
    flt_uncorrectable,
    fc_event_valid,
    fc_event_class,
    fc_fatal_p,
    fc_fatal_n,
    flt_status_set,
    flt_event_valid,
    flt_event_class,
    flt_fatal_event,
    flt_fatal_class,
    flt_fatal_unit,
    flt_corrected_inc,
    flt_recovered_inc,
    flt_refetched_inc,
    flt_ecc_log,
    flt_ecc_region,
    flt_ecc_word,
    flt_selftest_done,
    flt_selftest_pass,
    flt_selftest_fail,
    flt_inj_done,
    reg_watchdog_limit,
    reg_selftest_run,
    reg_inj_ctrl,
    reg_inj_mask,
    reg_inj_addr,
    spad_inj_arm,
    spad_inj_region,
    spad_inj_addr,
    spad_inj_group,
    spad_inj_mask,
    spad_inj_done,
    ls_selftest,
    jq_selftest,
    jq_st_mismatch,
    ls_inject_cmp,
    ls_inject_shadow,
    inj_chk_score,
    inj_chk_out
);
  `include "rzf_params.vh"
  `include "rzf_regs.vh"
  `include "rzf_status.vh"

  localparam SAFETY_ON = (RZF_HAS_SAFETY != 0);
  localparam DW = RZF_AXIL_DATA_W;
  localparam PAIR_W = RZF_LS_PAIRS;
  localparam CLASS_W = RZF_FCLASS_W;
  localparam UNIT_W = RZF_INJ_UNIT_W;
  localparam ERR_COUNT_W = 6;
  localparam ERR_ADDR_W = 16;
  localparam ECC_REGION_W = 8;
  localparam ESC_W = 2;
  localparam SETTLE_W = 5;
  localparam [SETTLE_W-1:0] SETTLE_LAST = RZF_FLUSH_SETTLE - 1;
  // Abort and fatal flush: hold, flush, then the settle time
  localparam [SETTLE_W-1:0] DROP_FLUSH_AT = 1;
  localparam [SETTLE_W-1:0] DROP_LAST = RZF_FLUSH_SETTLE + 1;
  localparam WD_PRESCALE_W = 10;
  localparam Q_BUF_BIT = RZF_BANK_ADDR_W + 2;  // Q word address [10]
  localparam KV_SLOT_LSB = RZF_BANK_ADDR_W + 1;  // K/V word address [10:9]

  // Escalation steps: earlier failures of the oldest uncommitted tile
  localparam [ESC_W-1:0] ESC_REFETCH = 2'd1;
  localparam [ESC_W-1:0] ESC_FATAL = 2'd2;

  // Units named in FAULT_CAUSE beyond those of the injection table
  localparam [UNIT_W-1:0] UNIT_FAULT = 8'd0;
  localparam [UNIT_W-1:0] UNIT_SPAD = 8'd8;
  localparam [UNIT_W-1:0] UNIT_CONFIG = 8'd9;
  localparam [UNIT_W-1:0] UNIT_SPAD_PARITY = RZF_CAUSE_U_SPAD_PARITY;

  // ECC log of the job queue's running descriptor copy: region and codeword
  localparam ECC_LOG_REGION_W = 3;
  localparam [ECC_LOG_REGION_W-1:0] REGION_DESC = RZF_ECC_REGION_DESC[ECC_LOG_REGION_W-1:0];
  localparam JQ_WORD_W = 4;

  // Pairs that recover by themselves, and the one whose mismatch restarts
  localparam [PAIR_W-1:0] PAIR_ONE = {{(PAIR_W - 1) {1'b0}}, 1'b1};
  localparam [PAIR_W-1:0] SELF_PAIRS = (PAIR_ONE << RZF_LS_RDMA) | (PAIR_ONE << RZF_LS_WDMA) |
      (PAIR_ONE << RZF_LS_NORM);
  localparam [PAIR_W-1:0] ROLLBACK_PAIRS = ~(SELF_PAIRS | (PAIR_ONE << RZF_LS_SEQ));
  localparam RECOV_W = 3;

  // Rollback states, one-hot
  localparam STATES = 19;
  localparam S_IDLE = 0;
  localparam S_HOLD = 1;
  localparam S_FLUSH = 2;
  localparam S_SETTLE = 3;
  localparam S_REFETCH = 4;
  localparam S_REFETCH_WAIT = 5;
  localparam S_REPLAY = 6;
  localparam S_REPLAY_WAIT = 7;
  localparam S_FATAL = 8;
  localparam S_RESTART = 9;
  localparam S_RESTART_WAIT = 10;
  localparam S_RESTART_DRAIN = 11;
  localparam S_RLD_SETTLE = 12;
  localparam S_RLD_FILL = 13;
  localparam S_RELOAD = 14;
  localparam S_RLD_WAIT = 15;
  localparam S_ABORT = 16;
  localparam S_ABORT_FLUSH = 17;
  localparam S_FATAL_FLUSH = 18;
  localparam [SETTLE_W-1:0] RLD_WAIT_LAST = RZF_LS_DELAY + RZF_LS_CMP_LAT - 1;
  localparam [STATES-1:0] ONE = {{(STATES - 1) {1'b0}}, 1'b1};

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire job_active;
  input wire job_start;
  input wire job_abort;
  input wire job_abort_due;
  input wire jq_busy;
  input wire sa_chk_valid;
  input wire sa_chk_fail;
  input wire oa_done;
  input wire oa_done_fail;
  input wire [PAIR_W-1:0] ls_mismatch;
  input wire cmt_timeout;
  input wire cmt_valid;
  input wire cmt_slot_release;
  input wire cmt_head_valid;
  input wire [RZF_SLOT_W-1:0] cmt_head_slot;
  input wire seq_drains_idle;
  input wire drn_valid;
  input wire [ERR_COUNT_W-1:0] spad_err_single;
  input wire spad_err_double;
  input wire [RZF_REGION_W-1:0] spad_err_region;
  input wire [ERR_ADDR_W-1:0] spad_err_addr;
  input wire rd_sum_refetch;
  input wire [RZF_KV_SLOTS-1:0] rd_sum_refetch_slot;
  input wire rd_sum_fatal;
  input wire rd_rec_fatal;
  input wire spad_wr_refused;
  input wire spad_wr_refused_par;
  input wire nrm_redrain_fatal;
  input wire nrm_chk_redrain;
  input wire wr_redrain_fatal;
  input wire jq_ecc_corrected;
  input wire jq_ecc_uncorrectable;
  input wire [JQ_WORD_W-1:0] jq_ecc_word;
  input wire reg_par_err;
  input wire axi_activity;
  input wire slc_fire;

  output wire flt_err_pending;
  output wire flt_hold;
  output wire flt_abort_done;
  output wire flt_flush;
  output wire flt_refetch;
  output wire flt_refetch_kind;
  output wire [RZF_SLOT_W-1:0] flt_refetch_buf;
  input wire seq_refetch_done;
  output wire flt_replay;
  input wire rp_done;
  output wire flt_restart;
  input wire jq_restarted;
  output wire flt_reload;
  output wire flt_reload_drop_head;
  output wire [RZF_Q_BUFS-1:0] flt_reload_drop_q;
  output wire [RZF_KV_SLOTS-1:0] flt_reload_drop_kv;
  output wire flt_fill_hold;
  input wire seq_rld_ok;
  input wire seq_fill_idle;
  output wire flt_fatal;
  output wire flt_rollback;
  output wire flt_corrected;
  output wire flt_uncorrectable;

  output wire fc_event_valid;
  output wire [CLASS_W-1:0] fc_event_class;
  output wire fc_fatal_p;
  output wire fc_fatal_n;

  output wire [RZF_FS_W-1:0] flt_status_set;
  output wire flt_event_valid;
  output wire [CLASS_W-1:0] flt_event_class;
  output wire flt_fatal_event;
  output wire [CLASS_W-1:0] flt_fatal_class;
  output wire [UNIT_W-1:0] flt_fatal_unit;
  output wire flt_corrected_inc;
  output wire flt_recovered_inc;
  output wire flt_refetched_inc;
  output wire flt_ecc_log;
  output wire [ECC_REGION_W-1:0] flt_ecc_region;
  output wire [ERR_ADDR_W-1:0] flt_ecc_word;
  output wire flt_selftest_done;
  output wire [RZF_LS_ST_UNITS-1:0] flt_selftest_pass;
  output wire [RZF_LS_ST_UNITS-1:0] flt_selftest_fail;
  output wire flt_inj_done;
  input wire [DW-1:0] reg_watchdog_limit;
  input wire reg_selftest_run;
  input wire [DW-1:0] reg_inj_ctrl;
  input wire [DW-1:0] reg_inj_mask;
  input wire [DW-1:0] reg_inj_addr;

  output wire spad_inj_arm;
  output wire [RZF_REGION_W-1:0] spad_inj_region;
  output wire [ERR_ADDR_W-1:0] spad_inj_addr;
  output wire [RZF_INJ_ADDR_GROUP_W-1:0] spad_inj_group;
  output wire [DW-1:0] spad_inj_mask;
  input wire spad_inj_done;
  output wire [PAIR_W-1:0] ls_selftest;
  output wire jq_selftest;
  input wire jq_st_mismatch;
  output wire [PAIR_W-1:0] ls_inject_cmp;
  output wire [PAIR_W-1:0] ls_inject_shadow;
  output wire inj_chk_score;
  output wire inj_chk_out;

  reg [STATES-1:0] flt_state;
  // Two copies on purpose; synthesis must not merge them.
  reg flt_pending_a;
  reg flt_pending_b;
  reg [ESC_W-1:0] flt_esc;
  reg flt_esc_refetch;
  reg [SETTLE_W-1:0] flt_settle;
  reg [RZF_Q_BUFS-1:0] flt_q_due;
  reg [RZF_KV_SLOTS-1:0] flt_kv_due;
  reg flt_refetch_busy;
  reg flt_refetch_kind_q;
  reg [RZF_SLOT_W-1:0] flt_refetch_buf_q;
  reg flt_fatal_q;
  reg flt_fatal_p_q;
  reg flt_fatal_n_q;
  reg flt_fatal_event_q;
  reg [CLASS_W-1:0] flt_fatal_class_q;
  reg [UNIT_W-1:0] flt_fatal_unit_q;
  reg [PAIR_W-1:0] flt_ls_prev;
  reg flt_par_prev;
  reg flt_rollback_q;
  reg [RECOV_W-1:0] flt_recov_owed;
  reg flt_restart_due;
  reg flt_restart_clear_owed;
  reg flt_rld_drop_head;
  reg [DW-1:0] flt_tile;
  reg [DW-1:0] flt_esc_tile;
  reg [RZF_FS_W-1:0] flt_status_q;
  reg flt_corrected_q;
  reg flt_uncorrectable_q;
  reg flt_ecc_log_q;
  reg [ECC_LOG_REGION_W-1:0] flt_ecc_region_q;
  reg [ERR_ADDR_W-1:0] flt_ecc_word_q;
  reg wd_quiet_q;
  reg [WD_PRESCALE_W-1:0] wd_prescale;
  reg [DW-1:0] wd_units;
  reg wd_fire_q;

  wire [PAIR_W-1:0] st_mask;
  wire st_active;
  wire st_fired;
  wire st_pass;
  wire st_fail;
  wire st_done;
  wire evq_valid;
  wire [CLASS_W-1:0] evq_class;

  // Failure reports of this cycle
  wire [PAIR_W-1:0] ls_rise = ls_mismatch & ~flt_ls_prev & ~st_mask;
  wire fail_score = sa_chk_valid & sa_chk_fail;
  wire fail_out = oa_done & oa_done_fail;
  wire fail_pair = |(ls_rise & ROLLBACK_PAIRS);
  wire fail_refused = SAFETY_ON & spad_wr_refused;
  wire fail_lockstep = fail_pair | fail_refused;
  wire fail_seq = ls_rise[RZF_LS_SEQ];
  wire [PAIR_W-1:0] self_rise = ls_rise & SELF_PAIRS;
  wire self_mismatch = |self_rise;
  wire fatal_input = reg_par_err | rd_sum_fatal | rd_rec_fatal | nrm_redrain_fatal | wr_redrain_fatal;
  wire fail_deadline = cmt_timeout;
  wire dbl_q = spad_err_double & (spad_err_region == RZF_REGION_Q);
  wire dbl_kv = spad_err_double & (spad_err_region == RZF_REGION_KV);
  wire dbl_committed = spad_err_double & ((spad_err_region == RZF_REGION_O) | (spad_err_region == RZF_REGION_RS));
  wire fail_double = dbl_q | dbl_kv;

  // A pending flop set outside a rollback is taken as a failure of its own,
  // so a flip in it costs a rollback rather than stopping commits for good.
  wire pending_orphan = (flt_pending_a | flt_pending_b) & flt_state[S_IDLE];

  wire fail_report = fail_score | fail_out | fail_lockstep | fail_deadline | fail_double;
  wire recoverable = job_active & ~flt_fatal_q & ~eng_clear & ~job_abort_due;
  wire fail_taken = recoverable & (fail_report | pending_orphan);

  // A restart, once asked for, runs to jq_restarted; the job queue's own
  // eng_clear in between must not end it. Other failures meanwhile are moot,
  // because the job starts again from its descriptor.
  wire restart_busy = flt_restart_due | flt_state[S_RESTART] | flt_state[S_RESTART_WAIT];

  // A restart waits for the drains that left the sequencer pair to be
  // written. The pending flops keep the sequencer from starting another, and
  // the job queue's abort would otherwise strand a drain between the
  // normalizer and the write DMA across the restart.
  wire drains_quiet = seq_drains_idle & ~drn_valid;
  wire restart_taken = recoverable & fail_seq & ~restart_busy;
  wire restart_new = restart_taken & ~flt_state[S_HOLD];

  // An abort gives up the rollback, reload or restart request under way, and
  // a failure during it starts none. Their slices never commit, so the hold
  // stays until eng_clear. The slices already in the arrays would still hand
  // on P rows, O writes and done reports after the job queue's clear, so we
  // flush them and let the flush settle before flt_abort_done, which the job
  // queue takes for an idle sequencer. We take the abort from
  // job_abort_due, one cycle ahead of job_abort, so that a failure in the
  // cycle of the job's error is not counted as a recovery and then given up.
  // The job queue's own restart raises job_abort only after flt_restart, and
  // a restart it answers at once during an abort ends here too.
  wire abort_stop = job_abort_due & job_active & ~eng_clear &
      (~flt_state[S_IDLE] | fail_report | pending_orphan | fail_seq);
  wire abort_answered = job_abort & job_active & ~eng_clear;

  // A fatal fault during a job flushes as well, unless an abort's flush has
  // already settled; one that meets an abort's flush lets it run on.
  wire fatal_flush = job_active & ~eng_clear & ~flt_state[S_ABORT];

  // Failures in the hold cycle join the rollback that is starting; later ones
  // start it again and count as further failures.
  wire fail_new = fail_taken & ~flt_state[S_HOLD] & ~restart_busy & ~restart_taken;
  // The oldest uncommitted tile is numbered by the compared slot releases
  // since the job or its restart began; a release in the cycle of a failure
  // counts first.
  wire slot_released = cmt_valid & cmt_slot_release;
  wire [DW-1:0] tile_now = flt_tile + {{(DW - 1) {1'b0}}, slot_released};

  // Both tile comparisons are made from flops and the release only selects
  // between them. Comparing with tile_now put the 32-bit increment and
  // compare behind cmt_valid, ahead of the escalation and the event queue,
  // which missed the clock.
  wire esc_same_tile = flt_esc_tile == flt_tile;
  wire esc_next_tile = flt_esc_tile == flt_tile + {{(DW - 1) {1'b0}}, 1'b1};
  wire esc_on_tile = slot_released ? esc_next_tile : esc_same_tile;
  wire [ESC_W-1:0] esc_base = esc_on_tile ? flt_esc : {ESC_W{1'b0}};

  // Tile-sum refetch of the oldest uncommitted tile. Tile m lives in slot
  // m mod 4, so a refetch of that slot's fill is a failure of the tile. It
  // counts ahead of a rollback or restart starting in the same cycle.
  wire [RZF_SLOT_W-1:0] tile_slot = tile_now[RZF_SLOT_W-1:0];
  wire tile_refetch = SAFETY_ON & recoverable & ~restart_busy & rd_sum_refetch_slot[tile_slot];
  wire [ESC_W-1:0] esc_seen = esc_base + {{(ESC_W - 1) {1'b0}}, tile_refetch};
  wire refetch_limit = tile_refetch & (esc_base == ESC_FATAL);
  wire esc_limit = esc_seen[ESC_W-1];
  wire restart_limit = restart_new & esc_limit;
  wire esc_new_job = job_start & ~jq_restarted;
  wire esc_clear = esc_new_job | (eng_clear & ~flt_restart_clear_owed & ~restart_busy);
  wire wd_fire = wd_fire_q;
  wire go_fatal = SAFETY_ON & ~flt_fatal_q & (((fail_new | restart_new) & esc_limit) | wd_fire |
      fatal_input | refetch_limit);
  wire rollback_start = fail_new & ~go_fatal;
  wire restart_start = restart_new & ~go_fatal;
  wire hold_start = rollback_start | restart_start;

  // eng_clear ends the fatal state, except the first one after flt_restart,
  // which belongs to that restart
  wire fatal_clear = flt_fatal_q & eng_clear & ~flt_restart_clear_owed;

  // A self-recovering pair's mismatch counts like a rollback, but not during
  // an abort or in or after the fatal cycle. Recoveries that meet in one
  // cycle are counted one per cycle.
  wire self_live = recoverable & ~go_fatal;
  wire [RECOV_W-1:0] self_count = self_live ? ({{(RECOV_W - 1) {1'b0}}, self_rise[RZF_LS_RDMA]} +
      {{(RECOV_W - 1) {1'b0}}, self_rise[RZF_LS_WDMA]} + {{(RECOV_W - 1) {1'b0}}, self_rise[RZF_LS_NORM]}) :
      {RECOV_W{1'b0}};
  wire [RECOV_W:0] recov_sum = {1'b0, flt_recov_owed} + {1'b0, self_count} + {{RECOV_W{1'b0}}, hold_start};
  wire [RECOV_W-1:0] recov_total = recov_sum[RECOV_W] ? {RECOV_W{1'b1}} : recov_sum[RECOV_W-1:0];
  wire recov_pulse = recov_total != {RECOV_W{1'b0}};

  // Refetch targets named by double-bit errors
  wire [RZF_Q_BUFS-1:0] q_due_new = dbl_q ? ({{(RZF_Q_BUFS - 1) {1'b0}}, 1'b1} << spad_err_addr[Q_BUF_BIT]) :
      {RZF_Q_BUFS{1'b0}};
  wire [RZF_KV_SLOTS-1:0] kv_due_new = dbl_kv ?
      ({{(RZF_KV_SLOTS - 1) {1'b0}}, 1'b1} << spad_err_addr[KV_SLOT_LSB+:RZF_SLOT_W]) : {RZF_KV_SLOTS{1'b0}};

  // Escalation refetch of the oldest uncommitted slot, folded in when the
  // settle time ends
  wire settle_end = flt_state[S_SETTLE] & (flt_settle == SETTLE_LAST);
  wire rld_settle_end = flt_state[S_RLD_SETTLE] & (flt_settle == SETTLE_LAST);
  wire rld_wait_end = flt_state[S_RLD_WAIT] & (flt_settle == RLD_WAIT_LAST);
  wire drop_busy = flt_state[S_ABORT_FLUSH] | flt_state[S_FATAL_FLUSH];
  wire drop_end = drop_busy & (flt_settle == DROP_LAST);
  wire [RZF_KV_SLOTS-1:0] kv_head = (settle_end & flt_esc_refetch & cmt_head_valid) ?
      ({{(RZF_KV_SLOTS - 1) {1'b0}}, 1'b1} << cmt_head_slot) : {RZF_KV_SLOTS{1'b0}};
  wire [RZF_Q_BUFS-1:0] q_work = flt_q_due;
  wire [RZF_KV_SLOTS-1:0] kv_work = flt_kv_due | kv_head;
  wire work_any = (|q_work) | (|kv_work);
  wire [RZF_Q_BUFS-1:0] q_pick = q_work & (~q_work + 1'b1);
  wire [RZF_KV_SLOTS-1:0] kv_pick = (|q_work) ? {RZF_KV_SLOTS{1'b0}} : kv_work & (~kv_work + 1'b1);
  wire pick_kind = ~(|q_work);
  wire [RZF_SLOT_W-1:0] pick_buf = pick_kind ? {kv_pick[3] | kv_pick[2], kv_pick[3] | kv_pick[1]} :
      {1'b0, q_pick[1]};

  // A refetch whose done is still owed, also from an abandoned rollback
  wire refetch_busy_now = flt_refetch_busy & ~seq_refetch_done;

  // Next rollback state
  reg [STATES-1:0] state_nxt;
  always @(*) begin
    state_nxt = flt_state;
    if (fatal_clear) begin
      state_nxt = ONE << S_IDLE;
    end else if (go_fatal) begin
      state_nxt = ONE << (fatal_flush ? S_FATAL_FLUSH : S_FATAL);
    end else if (flt_fatal_q) begin
      if (drop_end | ~flt_state[S_FATAL_FLUSH]) begin
        state_nxt = ONE << S_FATAL;
      end
    end else if (flt_state[S_RESTART]) begin
      state_nxt = ONE << S_RESTART_WAIT;
    end else if (flt_state[S_RESTART_WAIT]) begin
      if (jq_restarted) begin
        state_nxt = ONE << (abort_answered ? S_ABORT_FLUSH : S_IDLE);
      end
    end else if (eng_clear) begin
      state_nxt = ONE << S_IDLE;
    end else if (drop_busy) begin
      if (drop_end) begin
        state_nxt = ONE << S_ABORT;
      end
    end else if (abort_stop) begin
      if (~flt_state[S_ABORT]) begin
        state_nxt = ONE << S_ABORT_FLUSH;
      end
    end else if (hold_start) begin
      state_nxt = ONE << S_HOLD;
    end else if (flt_state[S_HOLD]) begin
      state_nxt = ONE << S_FLUSH;
    end else if (flt_state[S_FLUSH] | flt_state[S_RESTART_DRAIN]) begin
      if (~flt_restart_due) begin
        state_nxt = ONE << S_SETTLE;
      end else if (drains_quiet) begin
        state_nxt = ONE << (seq_rld_ok ? S_RLD_SETTLE : S_RESTART);
      end else begin
        state_nxt = ONE << S_RESTART_DRAIN;
      end
    end else if (rld_settle_end | flt_state[S_RLD_FILL]) begin
      // The record can stop backing a reload, on an uncorrectable word
      if (~seq_rld_ok) begin
        state_nxt = ONE << S_RESTART;
      end else if (seq_fill_idle) begin
        state_nxt = ONE << S_RELOAD;
      end else begin
        state_nxt = ONE << S_RLD_FILL;
      end
    end else if (flt_state[S_RELOAD]) begin
      state_nxt = ONE << S_RLD_WAIT;
    end else if (rld_wait_end) begin
      state_nxt = ONE << S_IDLE;
    end else if (settle_end | flt_state[S_REFETCH] | flt_state[S_REFETCH_WAIT]) begin
      if (flt_state[S_REFETCH] | refetch_busy_now) begin
        state_nxt = ONE << S_REFETCH_WAIT;
      end else if (work_any) begin
        state_nxt = ONE << S_REFETCH;
      end else begin
        state_nxt = ONE << S_REPLAY;
      end
    end else if (flt_state[S_REPLAY]) begin
      state_nxt = ONE << S_REPLAY_WAIT;
    end else if (flt_state[S_REPLAY_WAIT] & rp_done) begin
      state_nxt = ONE << S_IDLE;
    end
  end

  wire refetch_issue = state_nxt[S_REFETCH];
  wire drop_enter = (state_nxt[S_ABORT_FLUSH] | state_nxt[S_FATAL_FLUSH]) & ~drop_busy;

  // Rollback sequence
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_state <= ONE << S_IDLE;
      flt_pending_a <= 1'b0;
      flt_pending_b <= 1'b0;
      flt_esc <= {ESC_W{1'b0}};
      flt_esc_refetch <= 1'b0;
      flt_settle <= {SETTLE_W{1'b0}};
      flt_q_due <= {RZF_Q_BUFS{1'b0}};
      flt_kv_due <= {RZF_KV_SLOTS{1'b0}};
      flt_refetch_busy <= 1'b0;
      flt_refetch_kind_q <= 1'b0;
      flt_refetch_buf_q <= {RZF_SLOT_W{1'b0}};
      flt_rollback_q <= 1'b0;
      flt_recov_owed <= {RECOV_W{1'b0}};
      flt_restart_due <= 1'b0;
      flt_restart_clear_owed <= 1'b0;
      flt_rld_drop_head <= 1'b0;
      flt_tile <= {DW{1'b0}};
      flt_esc_tile <= {DW{1'b0}};
    end else begin
      flt_state <= state_nxt;
      flt_rollback_q <= recov_pulse;
      flt_recov_owed <= recov_total - {{(RECOV_W - 1) {1'b0}}, recov_pulse};
      flt_settle <= (flt_state[S_SETTLE] | flt_state[S_RLD_SETTLE] | flt_state[S_RLD_WAIT] | drop_busy) &
          ~drop_enter ? flt_settle + 1'b1 : {SETTLE_W{1'b0}};

      // Restart request, kept from the hold until flt_restart
      if (flt_fatal_q | go_fatal | eng_clear | state_nxt[S_RESTART] | state_nxt[S_IDLE] | state_nxt[S_ABORT_FLUSH]) begin
        flt_restart_due <= 1'b0;
      end else if (restart_taken) begin
        flt_restart_due <= 1'b1;
      end
      if (state_nxt[S_RESTART]) begin
        flt_restart_clear_owed <= 1'b1;
      end else if (eng_clear | jq_restarted) begin
        flt_restart_clear_owed <= 1'b0;
      end

      // Tiles committed in this run of the job. A restarted run starts
      // again at tile 0.
      if (job_start | eng_clear) begin
        flt_tile <= {DW{1'b0}};
      end else begin
        flt_tile <= tile_now;
      end

      // Pending flops, each set and cleared on its own
      if (state_nxt[S_HOLD] | state_nxt[S_FATAL] | state_nxt[S_FATAL_FLUSH] | state_nxt[S_ABORT_FLUSH]) begin
        flt_pending_a <= 1'b1;
        flt_pending_b <= 1'b1;
      end else if (state_nxt[S_REPLAY] | state_nxt[S_IDLE]) begin
        flt_pending_a <= 1'b0;
        flt_pending_b <= 1'b0;
      end

      // Escalation count and the refetch it asks for. The count lives
      // through a restart, whose own eng_clear leaves it, so that repeated
      // failures of one tile end fatal whether they roll back or restart.
      // The job queue starts a restarted job with jq_restarted in the same
      // cycle, so only a job_start without it begins a new count.
      if (esc_clear) begin
        flt_esc <= {ESC_W{1'b0}};
        flt_esc_tile <= {DW{1'b0}};
      end else if (hold_start) begin
        flt_esc <= esc_seen + 1'b1;
        flt_esc_tile <= tile_now;
      end else if (tile_refetch) begin
        flt_esc <= esc_seen;
        flt_esc_tile <= tile_now;
      end
      if (eng_clear | ~job_active | flt_state[S_RELOAD]) begin
        flt_rld_drop_head <= 1'b0;
      end else if (restart_start) begin
        flt_rld_drop_head <= esc_seen == ESC_REFETCH;
      end
      if (eng_clear | ~job_active) begin
        flt_esc_refetch <= 1'b0;
      end else if (rollback_start) begin
        flt_esc_refetch <= esc_seen == ESC_REFETCH;
      end else if (settle_end) begin
        flt_esc_refetch <= 1'b0;
      end

      // Buffers to refetch before the replay
      if (eng_clear | ~job_active) begin
        flt_q_due  <= {RZF_Q_BUFS{1'b0}};
        flt_kv_due <= {RZF_KV_SLOTS{1'b0}};
      end else if (flt_state[S_RELOAD]) begin
        // The reload abandons the listed buffers itself
        flt_q_due  <= q_due_new & {RZF_Q_BUFS{recoverable}};
        flt_kv_due <= kv_due_new & {RZF_KV_SLOTS{recoverable}};
      end else begin
        flt_q_due  <= (q_work & ~(refetch_issue ? q_pick : {RZF_Q_BUFS{1'b0}})) | (q_due_new & {RZF_Q_BUFS{recoverable}});
        flt_kv_due <= (kv_work & ~(refetch_issue ? kv_pick : {RZF_KV_SLOTS{1'b0}})) |
            (kv_due_new & {RZF_KV_SLOTS{recoverable}});
      end
      if (refetch_issue) begin
        flt_refetch_kind_q <= pick_kind;
        flt_refetch_buf_q  <= pick_buf;
      end
      if (eng_clear) begin
        flt_refetch_busy <= 1'b0;
      end else begin
        flt_refetch_busy <= refetch_issue | refetch_busy_now;
      end
    end
  end

  // A refused write names the guard's check: committed region or place parity
  wire [UNIT_W-1:0] refused_unit = spad_wr_refused_par ? UNIT_SPAD_PARITY : UNIT_SPAD;

  // Fatal cause, with the unit that reported it
  reg [CLASS_W-1:0] cause_class;
  reg [UNIT_W-1:0] cause_unit;
  reg [UNIT_W-1:0] ls_unit;
  integer pair;
  always @(*) begin
    ls_unit = UNIT_FAULT;
    for (pair = PAIR_W - 1; pair >= 0; pair = pair - 1) begin
      if (ls_rise[pair]) begin
        ls_unit = pair[UNIT_W-1:0] + RZF_INJ_U_SEQ;
      end
    end
    cause_class = RZF_FC_FATAL;
    cause_unit  = UNIT_FAULT;
    if (reg_par_err) begin
      cause_class = RZF_FC_FATAL;
      cause_unit  = UNIT_CONFIG;
    end else if (wd_fire) begin
      cause_class = RZF_FC_FATAL;
      cause_unit  = UNIT_FAULT;
    end else if (rd_sum_fatal | refetch_limit) begin
      cause_class = RZF_FC_REFETCH;
      cause_unit  = RZF_INJ_U_RDMA;
    end else if (rd_rec_fatal) begin
      cause_class = RZF_FC_RECOVERY_LIMIT;
      cause_unit  = RZF_INJ_U_RDMA;
    end else if (wr_redrain_fatal) begin
      cause_class = RZF_FC_RECOVERY_LIMIT;
      cause_unit  = RZF_INJ_U_WDMA;
    end else if (nrm_redrain_fatal) begin
      cause_class = RZF_FC_LOCKSTEP;
      cause_unit  = RZF_INJ_U_NORM;
    end else if (restart_limit) begin
      cause_class = RZF_FC_RESTART_LIMIT;
      cause_unit  = RZF_INJ_U_SEQ;
    end else if (fail_score) begin
      cause_class = RZF_FC_SCORE_CHECKSUM;
      cause_unit  = RZF_INJ_U_SCORE;
    end else if (fail_out) begin
      cause_class = RZF_FC_OUT_CHECKSUM;
      cause_unit  = RZF_INJ_U_OUT;
    end else if (fail_lockstep) begin
      cause_class = RZF_FC_LOCKSTEP;
      cause_unit  = fail_pair ? ls_unit : refused_unit;
    end else if (fail_deadline) begin
      cause_class = RZF_FC_DEADLINE;
      cause_unit  = RZF_INJ_U_SEQ;
    end else if (fail_double) begin
      cause_class = RZF_FC_UNCORRECTABLE;
      cause_unit  = UNIT_SPAD;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_fatal_q <= 1'b0;
      flt_fatal_p_q <= 1'b0;
      flt_fatal_n_q <= 1'b1;
      flt_fatal_event_q <= 1'b0;
      flt_fatal_class_q <= RZF_FC_NONE;
      flt_fatal_unit_q <= UNIT_FAULT;
    end else begin
      flt_fatal_event_q <= go_fatal;
      if (fatal_clear) begin
        flt_fatal_q   <= 1'b0;
        flt_fatal_p_q <= 1'b0;
        flt_fatal_n_q <= 1'b1;
      end else if (go_fatal) begin
        flt_fatal_q <= 1'b1;
        flt_fatal_p_q <= 1'b1;
        flt_fatal_n_q <= 1'b0;
        flt_fatal_class_q <= cause_class;
        flt_fatal_unit_q <= cause_unit;
      end
    end
  end

  // Job watchdog, in units of 1,024 cycles without a commit or AXI handshake
  wire wd_armed = SAFETY_ON & job_active & ~flt_fatal_q & (reg_watchdog_limit != {DW{1'b0}});
  wire wd_quiet = wd_armed & ~cmt_valid & ~axi_activity;
  wire wd_wrap = &wd_prescale;
  localparam [DW-1:0] WD_LAST_UNIT = 1;

  // The first quiet cycle, after activity or on arming, starts from the limit.
  wire [DW-1:0] wd_units_now = wd_quiet_q ? wd_units : reg_watchdog_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wd_quiet_q <= 1'b0;
      wd_prescale <= {WD_PRESCALE_W{1'b0}};
      wd_units <= {DW{1'b0}};
      wd_fire_q <= 1'b0;
    end else begin
      wd_quiet_q <= wd_quiet;
      wd_fire_q  <= wd_quiet & wd_wrap & (wd_units_now == WD_LAST_UNIT);
      if (~wd_quiet) begin
        wd_prescale <= {WD_PRESCALE_W{1'b0}};
      end else begin
        wd_prescale <= wd_prescale + 1'b1;
        wd_units <= wd_wrap ? wd_units_now - 1'b1 : wd_units_now;
      end
    end
  end

  // Status bits, ECC log and job flags
  wire recovered = rollback_start | (fail_taken & ~go_fatal & (flt_state[S_HOLD] | restart_start));
  wire restart_event = restart_start | (restart_taken & flt_state[S_HOLD] & ~go_fatal);
  wire [RZF_FS_W-1:0] status_nxt;
  assign status_nxt[RZF_FS_CORRECTED] = (|spad_err_single) | jq_ecc_corrected;
  assign status_nxt[RZF_FS_UNCORRECTABLE] = dbl_committed | (fail_double & ~recoverable) | jq_ecc_uncorrectable;
  assign status_nxt[RZF_FS_SCORE_CHECKSUM] = fail_score;
  assign status_nxt[RZF_FS_OUT_CHECKSUM] = fail_out | (SAFETY_ON & nrm_chk_redrain);
  assign status_nxt[RZF_FS_LOCKSTEP] = fail_lockstep | fail_seq | self_mismatch;
  // Once fatal, nothing commits, so the head slice's deadline runs out as a
  // consequence of the stop; that is not recorded as a fault of its own.
  assign status_nxt[RZF_FS_DEADLINE] = fail_deadline & ~flt_fatal_q;
  assign status_nxt[RZF_FS_WATCHDOG] = go_fatal & wd_fire;
  assign status_nxt[RZF_FS_CONFIG_PARITY] = reg_par_err & (~flt_par_prev | go_fatal);
  assign status_nxt[RZF_FS_FATAL] = go_fatal;
  assign status_nxt[RZF_FS_SELFTEST_PASS] = st_pass;
  assign status_nxt[RZF_FS_SELFTEST_FAIL] = st_fail;
  assign status_nxt[RZF_FS_REFETCH] = rd_sum_refetch | state_nxt[S_REFETCH];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flt_ls_prev <= {PAIR_W{1'b0}};
      flt_par_prev <= 1'b0;
      flt_status_q <= {RZF_FS_W{1'b0}};
      flt_corrected_q <= 1'b0;
      flt_uncorrectable_q <= 1'b0;
      flt_ecc_log_q <= 1'b0;
      flt_ecc_region_q <= {ECC_LOG_REGION_W{1'b0}};
      flt_ecc_word_q <= {ERR_ADDR_W{1'b0}};
    end else begin
      flt_ls_prev <= ls_mismatch & ~st_mask;
      flt_par_prev <= reg_par_err;
      flt_status_q <= status_nxt;
      flt_corrected_q <= (|spad_err_single) | jq_ecc_corrected;
      flt_uncorrectable_q <= dbl_committed;
      flt_ecc_log_q <= (|spad_err_single) | spad_err_double | jq_ecc_corrected | jq_ecc_uncorrectable;
      // The scratchpad's report wins a tie with the descriptor copy's.
      if ((|spad_err_single) | spad_err_double) begin
        flt_ecc_region_q <= {1'b0, spad_err_region};
        flt_ecc_word_q   <= spad_err_addr;
      end else if (jq_ecc_corrected | jq_ecc_uncorrectable) begin
        flt_ecc_region_q <= REGION_DESC;
        flt_ecc_word_q   <= {{(ERR_ADDR_W - JQ_WORD_W) {1'b0}}, jq_ecc_word};
      end
    end
  end

  // Fault-collector events
  rzf_fault_events u_events (
      .clk              (clk),
      .rst_n            (rst_n),
      .arr_corrected    (spad_err_single + {{(ERR_COUNT_W - 1) {1'b0}}, jq_ecc_corrected}),
      .arr_score        (recovered & fail_score),
      .arr_out          ({1'b0, recovered & fail_out} + {1'b0, SAFETY_ON & nrm_chk_redrain & self_live}),
      .arr_lockstep     ({2'b00, recovered & fail_lockstep} + {2'b00, restart_event} + self_count),
      .arr_deadline     (recovered & fail_deadline),
      .arr_refetch      ({1'b0, rd_sum_refetch} + {1'b0, state_nxt[S_REFETCH]}),
      .arr_uncorrectable(dbl_committed | jq_ecc_uncorrectable),
      .arr_selftest     (st_fired),
      .arr_fatal        (go_fatal),
      .ev_valid         (evq_valid),
      .ev_class         (evq_class)
  );

  // Comparator self-test
  wire jq_st_pulse;
  wire [RZF_LS_ST_UNITS-1:0] st_unit_pass;
  wire [RZF_LS_ST_UNITS-1:0] st_unit_fail;

  rzf_fault_selftest #(
      .LS_BUILT(LS_BUILT),
      .JQ_BUILT(SAFETY_ON)
  ) u_selftest (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_selftest_run(reg_selftest_run & SAFETY_ON),
      .jq_busy         (jq_busy),
      .ls_mismatch     (ls_mismatch),
      .jq_st_mismatch  (jq_st_mismatch),
      .ls_selftest     (ls_selftest),
      .jq_selftest     (jq_st_pulse),
      .st_mask         (st_mask),
      .st_active       (st_active),
      .st_fired        (st_fired),
      .st_pass         (st_pass),
      .st_fail         (st_fail),
      .st_done         (st_done),
      .st_unit_pass    (st_unit_pass),
      .st_unit_fail    (st_unit_fail)
  );

  // Injection
  wire inj_spad_arm;
  wire [RZF_REGION_W-1:0] inj_spad_region;
  wire [ERR_ADDR_W-1:0] inj_spad_addr;
  wire [RZF_INJ_ADDR_GROUP_W-1:0] inj_spad_group;
  wire [DW-1:0] inj_spad_mask;
  wire [PAIR_W-1:0] inj_cmp;
  wire [PAIR_W-1:0] inj_shadow;
  wire inj_score;
  wire inj_out;
  wire inj_done;

  rzf_fault_inject u_inject (
      .clk             (clk),
      .rst_n           (rst_n),
      .reg_inj_ctrl    (reg_inj_ctrl),
      .reg_inj_mask    (reg_inj_mask),
      .reg_inj_addr    (reg_inj_addr),
      .slc_fire        (slc_fire),
      .spad_inj_arm    (inj_spad_arm),
      .spad_inj_region (inj_spad_region),
      .spad_inj_addr   (inj_spad_addr),
      .spad_inj_group  (inj_spad_group),
      .spad_inj_mask   (inj_spad_mask),
      .spad_inj_done   (spad_inj_done),
      .ls_inject_cmp   (inj_cmp),
      .ls_inject_shadow(inj_shadow),
      .inj_chk_score   (inj_score),
      .inj_chk_out     (inj_out),
      .inj_done        (inj_done)
  );

  // Outputs; without the safety layer every one rests in its healthy state
  assign flt_err_pending = SAFETY_ON & (flt_pending_a | flt_pending_b);
  assign flt_hold = SAFETY_ON & ~flt_state[S_IDLE];
  assign flt_abort_done = SAFETY_ON & (flt_state[S_ABORT] | flt_state[S_FATAL]);
  assign flt_flush = SAFETY_ON & (flt_state[S_FLUSH] | (drop_busy & (flt_settle == DROP_FLUSH_AT)));
  assign flt_refetch = SAFETY_ON & flt_state[S_REFETCH];
  assign flt_refetch_kind = SAFETY_ON & flt_refetch_kind_q;
  assign flt_refetch_buf = SAFETY_ON ? flt_refetch_buf_q : {RZF_SLOT_W{1'b0}};
  assign flt_replay = SAFETY_ON & flt_state[S_REPLAY];
  assign flt_restart = SAFETY_ON & flt_state[S_RESTART];
  assign flt_reload = SAFETY_ON & flt_state[S_RELOAD];
  assign flt_reload_drop_head = SAFETY_ON & flt_rld_drop_head;
  assign flt_reload_drop_q = SAFETY_ON ? flt_q_due : {RZF_Q_BUFS{1'b0}};
  assign flt_reload_drop_kv = SAFETY_ON ? flt_kv_due : {RZF_KV_SLOTS{1'b0}};
  // The self-test starts only while the queue is idle, so holding the fills
  // through it, and in the sequencer pair the drains with them, keeps the
  // work of every job off the comparators while any of them walks.
  assign flt_fill_hold = SAFETY_ON & ((flt_restart_due & ~flt_state[S_RLD_WAIT]) | st_active);
  assign flt_fatal = SAFETY_ON & flt_fatal_q;
  assign flt_rollback = SAFETY_ON & flt_rollback_q;
  assign flt_corrected = SAFETY_ON & flt_corrected_q;
  assign flt_uncorrectable = SAFETY_ON & flt_uncorrectable_q;

  assign fc_event_valid = SAFETY_ON & evq_valid;
  assign fc_event_class = SAFETY_ON ? evq_class : RZF_FC_NONE;
  assign fc_fatal_p = SAFETY_ON & flt_fatal_p_q;
  assign fc_fatal_n = ~SAFETY_ON | flt_fatal_n_q;

  assign flt_status_set = SAFETY_ON ? flt_status_q : {RZF_FS_W{1'b0}};
  assign flt_event_valid = fc_event_valid;
  assign flt_event_class = fc_event_class;
  assign flt_fatal_event = SAFETY_ON & flt_fatal_event_q;
  assign flt_fatal_class = SAFETY_ON ? flt_fatal_class_q : RZF_FC_NONE;
  assign flt_fatal_unit = SAFETY_ON ? flt_fatal_unit_q : UNIT_FAULT;
  assign flt_corrected_inc = fc_event_valid & (fc_event_class == RZF_FC_ECC_CORRECTED);
  assign flt_recovered_inc = flt_rollback;
  assign flt_refetched_inc = fc_event_valid & (fc_event_class == RZF_FC_REFETCH);
  assign flt_ecc_log = SAFETY_ON & flt_ecc_log_q;
  assign flt_ecc_region = SAFETY_ON ? {{(ECC_REGION_W - ECC_LOG_REGION_W) {1'b0}}, flt_ecc_region_q} : {ECC_REGION_W{1'b0}};
  assign flt_ecc_word = SAFETY_ON ? flt_ecc_word_q : {ERR_ADDR_W{1'b0}};
  assign flt_selftest_done = SAFETY_ON & st_done;
  assign flt_selftest_pass = SAFETY_ON ? st_unit_pass : {RZF_LS_ST_UNITS{1'b0}};
  assign flt_selftest_fail = SAFETY_ON ? st_unit_fail : {RZF_LS_ST_UNITS{1'b0}};
  assign jq_selftest = SAFETY_ON & jq_st_pulse;
  assign flt_inj_done = SAFETY_ON & inj_done;

  assign spad_inj_arm = SAFETY_ON & inj_spad_arm;
  assign spad_inj_region = SAFETY_ON ? inj_spad_region : RZF_REGION_Q;
  assign spad_inj_addr = SAFETY_ON ? inj_spad_addr : {ERR_ADDR_W{1'b0}};
  assign spad_inj_group = SAFETY_ON ? inj_spad_group : {RZF_INJ_ADDR_GROUP_W{1'b0}};
  assign spad_inj_mask = SAFETY_ON ? inj_spad_mask : {DW{1'b0}};
  assign ls_inject_cmp = SAFETY_ON ? inj_cmp : {PAIR_W{1'b0}};
  assign ls_inject_shadow = SAFETY_ON ? inj_shadow : {PAIR_W{1'b0}};
  assign inj_chk_score = SAFETY_ON & inj_score;
  assign inj_chk_out = SAFETY_ON & inj_out;

endmodule
