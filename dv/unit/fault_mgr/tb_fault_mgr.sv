// Directed testbench for rzf_fault: rollback order and timing, escalation, self-test, injection, events, watchdog
module tb_fault_mgr #(
    parameter int RZF_HAS_SAFETY = 1,
    parameter logic [4:0] LS_BUILT = 5'b11000
);
  localparam int SETTLE = 16;
  localparam int PAIR_SEQ = 0;
  localparam int PAIR_RDMA = 1;
  localparam int PAIR_WDMA = 2;
  localparam int PAIR_SOFTMAX = 3;
  localparam int PAIR_NORM = 4;

  // Fault classes and FAULT_STATUS bits of the Interface chapter
  localparam int FC_CORRECTED = 1;
  localparam int FC_SCORE = 2;
  localparam int FC_OUT = 3;
  localparam int FC_LOCKSTEP = 4;
  localparam int FC_DEADLINE = 5;
  localparam int FC_REFETCH = 6;
  localparam int FC_UNCORRECTABLE = 7;
  localparam int FC_SELFTEST = 8;
  localparam int FC_RESTART_LIMIT = 9;
  localparam int FC_RECOVERY_LIMIT = 10;
  localparam int FC_FATAL = 15;
  localparam int FS_CORRECTED = 0;
  localparam int FS_UNCORRECTABLE = 1;
  localparam int FS_SCORE = 2;
  localparam int FS_OUT = 3;
  localparam int FS_LOCKSTEP = 4;
  localparam int FS_DEADLINE = 5;
  localparam int FS_WATCHDOG = 6;
  localparam int FS_CONFIG_PARITY = 7;
  localparam int FS_FATAL = 8;
  localparam int FS_ST_PASS = 9;
  localparam int FS_ST_FAIL = 10;
  localparam int FS_REFETCH = 11;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Inputs
  logic eng_clear = 0, job_active = 0, job_start = 0, job_abort = 0, jq_busy = 0;
  // The job queue decides an abort one cycle before job_abort rises
  logic abort_decided = 0;
  wire job_abort_due = job_abort | abort_decided;
  logic sa_chk_valid = 0, sa_chk_fail = 0, oa_done = 0, oa_done_fail = 0;
  logic [4:0] ls_mismatch = 0;
  logic cmt_timeout = 0, cmt_valid = 0, cmt_slot_release = 0, cmt_head_valid = 0;
  logic [1:0] cmt_head_slot = 0;
  logic seq_drains_idle = 1, drn_valid = 0;
  logic [5:0] spad_err_single = 0;
  logic spad_err_double = 0;
  logic [1:0] spad_err_region = 0;
  logic [15:0] spad_err_addr = 0;
  logic rd_sum_refetch = 0, axi_activity = 0, slc_fire = 0;
  logic [3:0] rd_sum_refetch_slot = 0;
  logic spad_wr_refused = 0, spad_wr_refused_par = 0;
  logic rd_sum_fatal = 0, nrm_redrain_fatal = 0, reg_par_err = 0, jq_restarted = 0;
  logic rd_rec_fatal = 0;
  logic wr_redrain_fatal = 0, jq_ecc_corrected = 0, jq_ecc_uncorrectable = 0;
  logic nrm_chk_redrain = 0;
  logic [3:0] jq_ecc_word = 0;
  logic jq_st_mismatch = 0;
  logic seq_refetch_done = 0, rp_done = 0, spad_inj_done = 0;
  logic [31:0] reg_watchdog_limit = 0, reg_inj_ctrl = 0, reg_inj_mask = 0, reg_inj_addr = 0;
  logic reg_selftest_run = 0;

  // Outputs
  logic flt_err_pending, flt_hold, flt_flush, flt_refetch, flt_refetch_kind, flt_replay, flt_fatal;
  logic flt_rollback, flt_corrected, flt_uncorrectable, flt_restart;
  logic flt_abort_done;
  // The record backs a reload only in the reload test, so every other
  // sequencer mismatch restarts
  logic flt_reload;
  logic flt_fill_hold;
  logic seq_rld_ok = 1'b0;
  logic [1:0] flt_refetch_buf;
  logic fc_event_valid, fc_fatal_p, fc_fatal_n;
  logic [ 3:0] fc_event_class;
  logic [11:0] flt_status_set;
  logic flt_event_valid, flt_fatal_event;
  logic [3:0] flt_event_class, flt_fatal_class;
  logic [7:0] flt_fatal_unit, flt_ecc_region;
  logic flt_corrected_inc, flt_recovered_inc, flt_refetched_inc, flt_ecc_log;
  logic [15:0] flt_ecc_word;
  logic flt_selftest_done, flt_inj_done;
  logic [5:0] flt_selftest_pass, flt_selftest_fail;
  logic jq_selftest;
  logic spad_inj_arm;
  logic [1:0] spad_inj_region;
  logic [15:0] spad_inj_addr;
  logic [4:0] spad_inj_group;
  logic [31:0] spad_inj_mask;
  logic [4:0] ls_selftest, ls_inject_cmp, ls_inject_shadow;
  logic inj_chk_score, inj_chk_out;

  rzf_fault #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY),
      .LS_BUILT      (LS_BUILT)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .eng_clear         (eng_clear),
      .job_active        (job_active),
      .job_start         (job_start),
      .job_abort         (job_abort),
      .job_abort_due     (job_abort_due),
      .jq_busy           (jq_busy),
      .sa_chk_valid      (sa_chk_valid),
      .sa_chk_fail       (sa_chk_fail),
      .oa_done           (oa_done),
      .oa_done_fail      (oa_done_fail),
      .ls_mismatch       (ls_mismatch),
      .cmt_timeout       (cmt_timeout),
      .cmt_valid         (cmt_valid),
      .cmt_slot_release  (cmt_slot_release),
      .cmt_head_valid    (cmt_head_valid),
      .cmt_head_slot     (cmt_head_slot),
      .seq_drains_idle   (seq_drains_idle),
      .drn_valid         (drn_valid),
      .spad_err_single   (spad_err_single),
      .spad_err_double   (spad_err_double),
      .spad_err_region   (spad_err_region),
      .spad_err_addr     (spad_err_addr),
      .rd_sum_refetch    (rd_sum_refetch),
      .rd_sum_refetch_slot(rd_sum_refetch_slot),
      .rd_sum_fatal      (rd_sum_fatal),
      .rd_rec_fatal      (rd_rec_fatal),
      .spad_wr_refused   (spad_wr_refused),
      .spad_wr_refused_par(spad_wr_refused_par),
      .nrm_redrain_fatal (nrm_redrain_fatal),
      .nrm_chk_redrain   (nrm_chk_redrain),
      .wr_redrain_fatal  (wr_redrain_fatal),
      .jq_ecc_corrected  (jq_ecc_corrected),
      .jq_ecc_uncorrectable(jq_ecc_uncorrectable),
      .jq_ecc_word       (jq_ecc_word),
      .reg_par_err       (reg_par_err),
      .axi_activity      (axi_activity),
      .slc_fire          (slc_fire),
      .flt_err_pending   (flt_err_pending),
      .flt_hold          (flt_hold),
      .flt_abort_done    (flt_abort_done),
      .flt_flush         (flt_flush),
      .flt_refetch       (flt_refetch),
      .flt_refetch_kind  (flt_refetch_kind),
      .flt_refetch_buf   (flt_refetch_buf),
      .seq_refetch_done  (seq_refetch_done),
      .flt_replay        (flt_replay),
      .rp_done           (rp_done),
      .flt_restart       (flt_restart),
      .jq_restarted      (jq_restarted),
      .flt_reload        (flt_reload),
      .flt_reload_drop_head(),
      .flt_reload_drop_q (),
      .flt_reload_drop_kv(),
      .flt_fill_hold     (flt_fill_hold),
      .seq_rld_ok        (seq_rld_ok),
      .seq_fill_idle     (1'b1),
      .flt_fatal         (flt_fatal),
      .flt_rollback      (flt_rollback),
      .flt_corrected     (flt_corrected),
      .flt_uncorrectable (flt_uncorrectable),
      .fc_event_valid    (fc_event_valid),
      .fc_event_class    (fc_event_class),
      .fc_fatal_p        (fc_fatal_p),
      .fc_fatal_n        (fc_fatal_n),
      .flt_status_set    (flt_status_set),
      .flt_event_valid   (flt_event_valid),
      .flt_event_class   (flt_event_class),
      .flt_fatal_event   (flt_fatal_event),
      .flt_fatal_class   (flt_fatal_class),
      .flt_fatal_unit    (flt_fatal_unit),
      .flt_corrected_inc (flt_corrected_inc),
      .flt_recovered_inc (flt_recovered_inc),
      .flt_refetched_inc (flt_refetched_inc),
      .flt_ecc_log       (flt_ecc_log),
      .flt_ecc_region    (flt_ecc_region),
      .flt_ecc_word      (flt_ecc_word),
      .flt_selftest_done (flt_selftest_done),
      .flt_selftest_pass (flt_selftest_pass),
      .flt_selftest_fail (flt_selftest_fail),
      .flt_inj_done      (flt_inj_done),
      .reg_watchdog_limit(reg_watchdog_limit),
      .reg_selftest_run  (reg_selftest_run),
      .reg_inj_ctrl      (reg_inj_ctrl),
      .reg_inj_mask      (reg_inj_mask),
      .reg_inj_addr      (reg_inj_addr),
      .spad_inj_arm      (spad_inj_arm),
      .spad_inj_region   (spad_inj_region),
      .spad_inj_addr     (spad_inj_addr),
      .spad_inj_group    (spad_inj_group),
      .spad_inj_mask     (spad_inj_mask),
      .spad_inj_done     (spad_inj_done),
      .ls_selftest       (ls_selftest),
      .jq_selftest       (jq_selftest),
      .jq_st_mismatch    (jq_st_mismatch),
      .ls_inject_cmp     (ls_inject_cmp),
      .ls_inject_shadow  (ls_inject_shadow),
      .inj_chk_score     (inj_chk_score),
      .inj_chk_out       (inj_chk_out)
  );

  // Cycle count; inputs set just after a rising edge belong to that cycle
  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int checks = 0;
  int errors = 0;
  string test_name = "";

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR [%s] cycle %0d: %s", test_name, cycle, what);
    end
  endfunction

  function automatic void check_eq(int got, int want, string what);
    check(got == want, $sformatf("%s: got %0d, expected %0d", what, got, want));
  endfunction

  task automatic step(int cycles = 1);
    repeat (cycles) @(posedge clk);
    #0.1;
  endtask

  // Output log, sampled on the falling edge
  int hold_rise[$], hold_fall[$], flush_at[$], refetch_at[$], refetch_kind[$], refetch_buf[$];
  int replay_at[$], pending_fall[$], rollback_at[$], recovered_at[$], event_at[$], event_class[$];
  int fatal_at[$], fatal_event_at[$], fatal_class[$], fatal_unit[$], corrected_inc_at[$];
  int
      refetched_inc_at[$],
      corrected_at[$],
      uncorrectable_at[$],
      ecc_log_at[$],
      ecc_region[$],
      ecc_word[$];
  int selftest_at[$], selftest_pair[$], selftest_done_at[$], inj_done_at[$], restart_at[$];
  int reload_at[$];
  int done_rise[$], done_fall[$];
  int fill_hold_rise[$], fill_hold_fall[$];
  int status_at[12][$];
  logic hold_prev = 0, pending_prev = 0, fill_hold_prev = 0, done_prev = 0;

  task automatic clear_log();
    hold_rise.delete();
    hold_fall.delete();
    flush_at.delete();
    refetch_at.delete();
    refetch_kind.delete();
    refetch_buf.delete();
    replay_at.delete();
    pending_fall.delete();
    rollback_at.delete();
    recovered_at.delete();
    event_at.delete();
    event_class.delete();
    fatal_at.delete();
    fatal_event_at.delete();
    fatal_class.delete();
    fatal_unit.delete();
    corrected_inc_at.delete();
    refetched_inc_at.delete();
    corrected_at.delete();
    uncorrectable_at.delete();
    ecc_log_at.delete();
    ecc_region.delete();
    ecc_word.delete();
    selftest_at.delete();
    selftest_pair.delete();
    selftest_done_at.delete();
    inj_done_at.delete();
    restart_at.delete();
    reload_at.delete();
    done_rise.delete();
    done_fall.delete();
    fill_hold_rise.delete();
    fill_hold_fall.delete();
    for (int bit_index = 0; bit_index < 12; bit_index++) status_at[bit_index].delete();
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      if (flt_hold && !hold_prev) hold_rise.push_back(cycle);
      if (!flt_hold && hold_prev) hold_fall.push_back(cycle);
      if (!flt_err_pending && pending_prev) pending_fall.push_back(cycle);
      if (flt_flush) flush_at.push_back(cycle);
      if (flt_abort_done && !done_prev) done_rise.push_back(cycle);
      if (!flt_abort_done && done_prev) done_fall.push_back(cycle);
      if (flt_refetch) begin
        refetch_at.push_back(cycle);
        refetch_kind.push_back(int'(flt_refetch_kind));
        refetch_buf.push_back(int'(flt_refetch_buf));
      end
      if (flt_replay) replay_at.push_back(cycle);
      if (flt_restart) restart_at.push_back(cycle);
      if (flt_reload) reload_at.push_back(cycle);
      if (flt_fill_hold && !fill_hold_prev) fill_hold_rise.push_back(cycle);
      if (!flt_fill_hold && fill_hold_prev) fill_hold_fall.push_back(cycle);
      if (flt_rollback) rollback_at.push_back(cycle);
      if (flt_recovered_inc) recovered_at.push_back(cycle);
      if (fc_event_valid) begin
        event_at.push_back(cycle);
        event_class.push_back(int'(fc_event_class));
      end
      if (flt_fatal && fatal_at.size() == 0) fatal_at.push_back(cycle);
      if (flt_fatal_event) begin
        fatal_event_at.push_back(cycle);
        fatal_class.push_back(int'(flt_fatal_class));
        fatal_unit.push_back(int'(flt_fatal_unit));
      end
      if (flt_corrected_inc) corrected_inc_at.push_back(cycle);
      if (flt_refetched_inc) refetched_inc_at.push_back(cycle);
      if (flt_corrected) corrected_at.push_back(cycle);
      if (flt_uncorrectable) uncorrectable_at.push_back(cycle);
      if (flt_ecc_log) begin
        ecc_log_at.push_back(cycle);
        ecc_region.push_back(int'(flt_ecc_region));
        ecc_word.push_back(int'(flt_ecc_word));
      end
      if (ls_selftest != 0 || jq_selftest) begin
        selftest_at.push_back(cycle);
        selftest_pair.push_back(jq_selftest ? 5 : $clog2(ls_selftest));
      end
      if (flt_selftest_done) selftest_done_at.push_back(cycle);
      if (flt_inj_done) inj_done_at.push_back(cycle);
      for (int bit_index = 0; bit_index < 12; bit_index++) begin
        if (flt_status_set[bit_index]) status_at[bit_index].push_back(cycle);
      end
      // The register file's side of the interface
      check(flt_event_valid == fc_event_valid && flt_event_class == fc_event_class,
            "register event copy");
      check(flt_recovered_inc == flt_rollback, "FAULT_RECOVERED increment with the rollback");
    end
    hold_prev = rst_n & flt_hold;
    pending_prev = rst_n & flt_err_pending;
    fill_hold_prev = rst_n & flt_fill_hold;
    done_prev = rst_n & flt_abort_done;
  end

  // Models of the units around the fault manager
  int refetch_latency = 5;
  bit auto_refetch = 1;
  int replay_latency = 3;
  bit auto_replay = 1;
  // Self-test stand-ins of the five pairs and the job queue's comparator:
  // the walk's first mismatch after a latency, and optionally the failure
  // report of the specified window
  int pair_latency[6] = '{3, 3, 3, 3, 3, 3};
  bit pair_fires[6] = '{1, 1, 1, 1, 1, 1};
  bit pair_reports[6] = '{0, 0, 0, 0, 0, 0};
  localparam int ST_REPORT = 133;
  localparam int ST_VISIT = 149;
  int spad_latency = 4;
  int restart_clear_latency = 6;
  int restart_latency = 12;
  bit auto_restart = 1;

  // Job queue restart: job_abort from the cycle after flt_restart, eng_clear,
  // then jq_restarted with job_abort low, as the job queue sends them
  always @(negedge clk) begin
    if (rst_n && flt_restart && auto_restart) begin
      fork
        automatic bit running = job_active;
        begin
          step();
          job_abort = running;
          step(restart_clear_latency - 1);
          eng_clear = 1;
          step();
          eng_clear = 0;
          step(restart_latency - restart_clear_latency - 1);
          job_abort = 0;
          jq_restarted = 1;
          job_start = 1;
          step();
          jq_restarted = 0;
          job_start = 0;
        end
      join_none
    end
  end

  always @(negedge clk) begin
    if (rst_n && flt_refetch && auto_refetch) begin
      fork
        begin
          step(refetch_latency);
          seq_refetch_done = 1;
          step();
          seq_refetch_done = 0;
        end
      join_none
    end
    if (rst_n && flt_replay && auto_replay) begin
      fork
        begin
          step(replay_latency);
          rp_done = 1;
          step();
          rp_done = 0;
        end
      join_none
    end
    for (int pair = 0; pair < 6; pair++) begin
      if (rst_n && (pair < 5 ? ls_selftest[pair] : jq_selftest) && pair_fires[pair]) begin
        fork
          automatic int fired = pair;
          begin
            step(pair_latency[fired]);
            if (fired < 5) ls_mismatch[fired] = 1;
            else jq_st_mismatch = 1;
            step();
            if (fired < 5) ls_mismatch[fired] = 0;
            else jq_st_mismatch = 0;
            if (pair_reports[fired]) begin
              step(ST_REPORT - pair_latency[fired] - 1);
              if (fired < 5) ls_mismatch[fired] = 1;
              else jq_st_mismatch = 1;
              step(4);
              if (fired < 5) ls_mismatch[fired] = 0;
              else jq_st_mismatch = 0;
            end
          end
        join_none
      end
    end
    if (rst_n && flt_selftest_done) begin
      fork
        begin
          step();
          reg_selftest_run = 0;
        end
      join_none
    end
    if (rst_n && flt_inj_done) begin
      fork
        begin
          step();
          reg_inj_ctrl[0] = 0;
        end
      join_none
    end
  end

  // Scratchpad injection: the flip lands spad_latency cycles after the arm rises
  logic spad_arm_prev = 0;
  always @(negedge clk) begin
    if (rst_n && spad_inj_arm && !spad_arm_prev) begin
      fork
        begin
          step(spad_latency);
          spad_inj_done = 1;
          step();
          spad_inj_done = 0;
        end
      join_none
    end
    spad_arm_prev = spad_inj_arm;
  end

  // Stimulus helpers: each drives its report for one cycle and returns the
  // cycle it was in
  typedef enum int {
    E_SCORE,
    E_OUT,
    E_LOCKSTEP,
    E_DEADLINE
  } failure_t;

  task automatic fail(failure_t kind, output int at, input int pair = PAIR_SOFTMAX);
    at = cycle;
    case (kind)
      E_SCORE: begin
        sa_chk_valid = 1;
        sa_chk_fail  = 1;
      end
      E_OUT: begin
        oa_done = 1;
        oa_done_fail = 1;
      end
      E_LOCKSTEP: ls_mismatch[pair] = 1;
      default: cmt_timeout = 1;
    endcase
    step();
    sa_chk_valid = 0;
    sa_chk_fail = 0;
    oa_done = 0;
    oa_done_fail = 0;
    ls_mismatch = 0;
    cmt_timeout = 0;
  endtask

  task automatic ecc(int single, bit double, int region, int addr, output int at);
    at = cycle;
    spad_err_single = 6'(single);
    spad_err_double = double;
    spad_err_region = 2'(region);
    spad_err_addr = 16'(addr);
    step();
    spad_err_single = 0;
    spad_err_double = 0;
  endtask

  // Tile-sum refetch of the read DMA for the fill of one K/V slot
  task automatic tile_refetch(int slot, output int at);
    at = cycle;
    rd_sum_refetch = 1;
    rd_sum_refetch_slot = 4'(1 << slot);
    step();
    rd_sum_refetch = 0;
    rd_sum_refetch_slot = 0;
  endtask

  task automatic slot_release();
    cmt_valid = 1;
    cmt_slot_release = 1;
    step();
    cmt_valid = 0;
    cmt_slot_release = 0;
  endtask

  task automatic reset_dut();
    rst_n = 0;
    eng_clear = 0;
    job_start = 0;
    job_abort = 0;
    abort_decided = 0;
    jq_restarted = 0;
    auto_restart = 1;
    auto_refetch = 1;
    nrm_chk_redrain = 0;
    wr_redrain_fatal = 0;
    rd_rec_fatal = 0;
    rd_sum_fatal = 0;
    nrm_redrain_fatal = 0;
    reg_par_err = 0;
    job_active = 0;
    jq_busy = 0;
    reg_watchdog_limit = 0;
    reg_inj_ctrl = 0;
    reg_selftest_run = 0;
    cmt_head_valid = 0;
    seq_drains_idle = 1;
    drn_valid = 0;
    seq_rld_ok = 0;
    auto_replay = 1;
    pair_fires = '{1, 1, 1, 1, 1, 1};
    pair_latency = '{3, 3, 3, 3, 3, 3};
    pair_reports = '{0, 0, 0, 0, 0, 0};
    step(3);
    rst_n = 1;
    step(2);
    clear_log();
  endtask

  task automatic begin_test(string name);
    test_name = name;
    reset_dut();
    job_active = 1;
  endtask

  function automatic int count_of(int queue[$], int value);
    int found = 0;
    foreach (queue[index]) if (queue[index] == value) found++;
    return found;
  endfunction

  // One rollback from a failure in cycle t without refetch: hold and pending
  // from t + 1, flush in t + 2, replay RZF_FLUSH_SETTLE + 1 cycles after the
  // flush with pending clearing, release the cycle after rp_done
  task automatic expect_plain_rollback(int t, int index);
    check_eq(hold_rise.size() > index ? hold_rise[index] : -1, t + 1,
             "hold rises the cycle after the report");
    check_eq(rollback_at.size() > index ? rollback_at[index] : -1, t + 1,
             "flt_rollback with the hold");
    check_eq(flush_at.size() > index ? flush_at[index] : -1, t + 2,
             "flush one cycle after the hold");
    check_eq(replay_at.size() > index ? replay_at[index] : -1, t + 2 + SETTLE + 1,
             "replay after the settle time");
    check_eq(pending_fall.size() > index ? pending_fall[index] : -1, t + 2 + SETTLE + 1,
             "pending clears with the replay");
    check_eq(hold_fall.size() > index ? hold_fall[index] : -1,
             t + 2 + SETTLE + 1 + replay_latency + 1, "hold released the cycle after rp_done");
  endtask

  // Tests
  int t0, t1, t2, t3, unused;

  task automatic test_rollback_timing();
    begin_test("rollback timing");
    step(3);
    check(!flt_hold && !flt_err_pending && fc_fatal_n && !fc_fatal_p, "idle after reset");
    fail(E_SCORE, t0);
    #0;
    check(flt_hold && flt_err_pending, "hold and pending in the cycle after the report");
    step(40);
    expect_plain_rollback(t0, 0);
    check_eq(refetch_at.size(), 0, "no refetch at the first failure");
    check_eq(flush_at.size(), 1, "one flush");
    check_eq(event_class.size(), 1, "one event");
    check_eq(event_at.size() > 0 ? event_at[0] : -1, t0 + 1, "event in the hold cycle");
    check_eq(event_class.size() > 0 ? event_class[0] : -1, FC_SCORE, "score checksum class");
    check_eq(status_at[FS_SCORE].size() > 0 ? status_at[FS_SCORE][0] : -1, t0 + 1,
             "SCORE_CHECKSUM set");
    check(fatal_at.size() == 0, "not fatal");

    // The same for the other three rollback sources, with a slot release in
    // between so each is a first failure
    slot_release();
    fail(E_OUT, t1);
    step(40);
    slot_release();
    fail(E_LOCKSTEP, t2, PAIR_SOFTMAX);
    step(40);
    slot_release();
    fail(E_DEADLINE, t3);
    step(40);
    expect_plain_rollback(t1, 1);
    expect_plain_rollback(t2, 2);
    expect_plain_rollback(t3, 3);
    check_eq(refetch_at.size(), 0, "first failures never refetch");
    check_eq(event_class.size(), 4, "one event per failure");
    if (event_class.size() == 4) begin
      check_eq(event_class[1], FC_OUT, "output checksum class");
      check_eq(event_class[2], FC_LOCKSTEP, "lockstep class");
      check_eq(event_class[3], FC_DEADLINE, "deadline class");
    end
    check_eq(status_at[FS_OUT].size(), 1, "OUT_CHECKSUM set");
    check_eq(status_at[FS_LOCKSTEP].size(), 1, "LOCKSTEP set");
    check_eq(status_at[FS_DEADLINE].size(), 1, "DEADLINE set");

    // No job, no rollback
    job_active = 0;
    fail(E_SCORE, unused);
    step(30);
    check_eq(hold_rise.size(), 4, "no rollback without a job");
    check_eq(status_at[FS_SCORE].size(), 2, "the failure is still recorded");
  endtask

  task automatic test_escalation();
    begin_test("escalation");
    cmt_head_valid = 1;
    cmt_head_slot  = 2;
    fail(E_SCORE, t0);
    step(40);
    fail(E_OUT, t1);
    step(60);
    fail(E_LOCKSTEP, t2, PAIR_SOFTMAX);
    step(40);

    expect_plain_rollback(t0, 0);
    check_eq(flush_at.size(), 3, "two flushes before fatal and the fatal flush");
    check_eq(flush_at.size() > 2 ? flush_at[2] : -1, t2 + 2, "fatal flush in t + 2");
    check_eq(done_rise.size() > 0 ? done_rise[0] : -1, t2 + 2 + SETTLE + 1,
             "flt_abort_done in t + 19");
    check_eq(refetch_at.size(), 1, "second failure refetches");
    if (refetch_at.size() == 1 && flush_at.size() == 3 && replay_at.size() == 2) begin
      check_eq(refetch_at[0], flush_at[1] + SETTLE + 1, "refetch after the settle time");
      check_eq(refetch_kind[0], 1, "refetch of a K/V slot");
      check_eq(refetch_buf[0], 2, "the head slot");
      check_eq(replay_at[1], refetch_at[0] + refetch_latency + 1,
               "replay the cycle after seq_refetch_done");
    end
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t2 + 1,
             "third failure is fatal in the cycle after it");
    check_eq(fatal_event_at.size(), 1, "one fatal event");
    if (fatal_event_at.size() == 1) begin
      check_eq(fatal_class[0], FC_LOCKSTEP, "fatal cause class");
      check_eq(fatal_unit[0], 4, "fatal cause unit (softmax pair)");
    end
    check_eq(rollback_at.size(), 2, "the fatal failure is no rollback");
    check(fc_fatal_p && !fc_fatal_n, "dual rail fatal");
    check(flt_hold && flt_err_pending, "fatal holds");
    check_eq(count_of(event_class, FC_FATAL), 1, "class 15 event");
    check_eq(count_of(event_class, FC_REFETCH), 1, "class 6 event for the refetch");
    check_eq(refetched_inc_at.size(), 1, "FAULT_REFETCHED increment");
    check_eq(status_at[FS_FATAL].size(), 1, "FAULT_STATUS.FATAL");
    check_eq(status_at[FS_REFETCH].size(), 1, "FAULT_STATUS.REFETCH");

    // Fatal is kept through further failures, and an engine reset ends it
    fail(E_SCORE, unused);
    step(30);
    check(flt_fatal && fc_fatal_p && !fc_fatal_n, "fatal kept");
    check_eq(flush_at.size(), 3, "nothing runs after fatal");
    check(flt_abort_done, "flt_abort_done kept");
    eng_clear = 1;
    step();
    eng_clear = 0;
    #0;
    check(!flt_fatal && !fc_fatal_p && fc_fatal_n, "eng_clear ends fatal");
    check(!flt_hold && !flt_err_pending && !flt_abort_done, "hold, pending and done fall with fatal");
    step();
    clear_log();
    fail(E_SCORE, t3);
    step(40);
    expect_plain_rollback(t3, 0);
    check_eq(refetch_at.size(), 0, "the count starts again after the engine reset");
    check(!flt_fatal, "a first failure after the engine reset is no longer fatal");

    // A slot-releasing commit restarts the count
    begin_test("escalation reset by a slot release");
    cmt_head_valid = 1;
    fail(E_SCORE, t0);
    step(40);
    slot_release();
    fail(E_SCORE, t1);
    step(40);
    fail(E_SCORE, t2);
    step(60);
    check_eq(refetch_at.size(), 1, "the count restarted at the release");
    check_eq(flush_at.size(), 3, "three rollbacks");
    check(!flt_fatal, "not fatal");

    // Without a retained slice the second failure re-runs only
    begin_test("escalation with no uncommitted slice");
    cmt_head_valid = 0;
    fail(E_SCORE, t0);
    step(40);
    fail(E_SCORE, t1);
    step(40);
    check_eq(refetch_at.size(), 0, "nothing to refetch");
    check_eq(replay_at.size(), 2, "two replays");
  endtask

  // Tile-sum refetches count as failures of the oldest uncommitted tile,
  // which lives in slot (tile mod 4); refetches of tiles fetched ahead do not
  task automatic test_refetch_escalation();
    int refetch0, refetch1;
    begin_test("two tile-sum refetches, then a score failure");
    cmt_head_valid = 1;
    cmt_head_slot  = 0;
    tile_refetch(0, refetch0);
    step(5);
    tile_refetch(0, refetch1);
    step(5);
    check(!flt_hold && !flt_err_pending, "a refetch holds nothing");
    fail(E_SCORE, t0);
    step(30);
    check_eq(flush_at.size() > 0 ? flush_at[0] : -1, t0 + 2, "fatal flush, no rollback");
    check_eq(flush_at.size() + replay_at.size(), 1, "no rollback");
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t0 + 1, "the third failure is fatal");
    check_eq(fatal_event_at.size(), 1, "one fatal event");
    if (fatal_event_at.size() == 1) begin
      check_eq(fatal_class[0], FC_SCORE, "fatal cause class");
      check_eq(fatal_unit[0], 6, "fatal cause unit (score array)");
    end
    check_eq(count_of(event_class, FC_REFETCH), 2, "class 6 event per refetch");
    check_eq(refetched_inc_at.size(), 2, "FAULT_REFETCHED counts both");
    check_eq(rollback_at.size(), 0, "a refetch is no rollback");

    begin_test("refetches of a tile fetched ahead");
    cmt_head_valid = 1;
    cmt_head_slot  = 0;
    tile_refetch(1, unused);
    step(3);
    tile_refetch(2, unused);
    step(3);
    tile_refetch(1, unused);
    step(3);
    fail(E_SCORE, t0);
    step(40);
    expect_plain_rollback(t0, 0);
    check_eq(refetch_at.size(), 0, "a first failure of tile 0");
    check(!flt_fatal, "not fatal");

    // Tile 1 in slot 1: a refetch, a rollback that refetches the head slot,
    // and a third refetch that is fatal with the read DMA's cause
    begin_test("refetch, rollback, refetch on tile 1");
    cmt_head_valid = 1;
    cmt_head_slot  = 1;
    slot_release();
    tile_refetch(1, unused);
    step(3);
    fail(E_OUT, t0);
    step(60);
    check_eq(refetch_at.size(), 1, "the second failure refetches");
    check_eq(refetch_buf.size() > 0 ? refetch_buf[0] : -1, 1, "the head slot");
    check_eq(replay_at.size(), 1, "the rollback re-runs");
    tile_refetch(1, t1);
    step(10);
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t1 + 1, "the third failure is fatal");
    if (fatal_event_at.size() == 1) begin
      check_eq(fatal_class[0], FC_REFETCH, "fatal cause class");
      check_eq(fatal_unit[0], 2, "fatal cause unit (read DMA)");
    end
    check_eq(flush_at.size(), 2, "the fatal flush");
    check_eq(flush_at.size() > 1 ? flush_at[1] : -1, t1 + 2, "fatal flush in t + 2");

    // A refetch in the cycle of a failure counts first
    begin_test("refetch in the cycle of a failure");
    cmt_head_valid = 1;
    cmt_head_slot  = 0;
    tile_refetch(0, unused);
    step(3);
    t0 = cycle;
    sa_chk_valid = 1;
    sa_chk_fail = 1;
    rd_sum_refetch = 1;
    rd_sum_refetch_slot = 4'b0001;
    step();
    sa_chk_valid = 0;
    sa_chk_fail = 0;
    rd_sum_refetch = 0;
    rd_sum_refetch_slot = 0;
    step(10);
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t0 + 1, "the failure is the third");
    if (fatal_event_at.size() == 1) check_eq(fatal_class[0], FC_SCORE, "fatal cause class");

    // Outside a job a refetch counts nothing
    begin_test("refetch without a job");
    cmt_head_valid = 1;
    cmt_head_slot  = 0;
    job_active = 0;
    tile_refetch(0, unused);
    step(3);
    tile_refetch(0, unused);
    step(3);
    job_active = 1;
    fail(E_SCORE, t0);
    step(40);
    expect_plain_rollback(t0, 0);
    check_eq(refetch_at.size(), 0, "a first failure");
  endtask

  // A refused scratchpad write rolls back like a lockstep mismatch, and a
  // fatal one names the guard's check in FAULT_CAUSE
  task automatic refused(bit parity, output int at);
    at = cycle;
    spad_wr_refused = 1;
    spad_wr_refused_par = parity;
    step();
    spad_wr_refused = 0;
    spad_wr_refused_par = 0;
  endtask

  task automatic test_refused();
    for (int parity = 0; parity < 2; parity++) begin
      begin_test(parity != 0 ? "writes refused for their place parity" :
                 "writes refused for a committed region");
      cmt_head_valid = 1;
      cmt_head_slot  = 3;
      refused(parity[0], t0);
      step(40);
      expect_plain_rollback(t0, 0);
      check_eq(event_class.size() > 0 ? event_class[0] : -1, FC_LOCKSTEP, "lockstep class");
      check_eq(status_at[FS_LOCKSTEP].size(), 1, "LOCKSTEP set");
      refused(parity[0], t1);
      step(60);
      check_eq(refetch_buf.size() > 0 ? refetch_buf[0] : -1, 3, "the second refetches the head slot");
      refused(parity[0], t2);
      step(10);
      check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t2 + 1, "the third is fatal");
      check_eq(fatal_event_at.size(), 1, "one fatal event");
      if (fatal_event_at.size() == 1) begin
        check_eq(fatal_class[0], FC_LOCKSTEP, "fatal cause class");
        check_eq(fatal_unit[0], parity != 0 ? 10 : 8, "fatal cause unit");
      end
    end

    // A refusal and a softmax-pair mismatch together name the pair
    begin_test("refusal with a pair mismatch");
    cmt_head_valid = 1;
    fail(E_SCORE, unused);
    step(40);
    fail(E_SCORE, unused);
    step(60);
    t0 = cycle;
    spad_wr_refused = 1;
    spad_wr_refused_par = 1;
    ls_mismatch[PAIR_SOFTMAX] = 1;
    step();
    spad_wr_refused = 0;
    spad_wr_refused_par = 0;
    ls_mismatch = 0;
    step(10);
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t0 + 1, "fatal");
    if (fatal_event_at.size() == 1) check_eq(fatal_unit[0], 4, "the pair's unit first");
  endtask

  task automatic test_error_during_rollback();
    begin_test("error during rollback");
    cmt_head_valid = 1;
    cmt_head_slot  = 1;
    fail(E_SCORE, t0);
    step(4);
    fail(E_OUT, t1);
    step(60);
    check_eq(hold_rise.size(), 1, "hold stays high");
    check_eq(flush_at.size(), 2, "flush again");
    check_eq(rollback_at.size(), 2, "two rollbacks counted");
    if (flush_at.size() == 2) begin
      check_eq(flush_at[0], t0 + 2, "first flush");
      check_eq(flush_at[1], t1 + 2, "second flush one cycle after the new hold");
    end
    check_eq(refetch_at.size(), 1, "the restart counts as the second failure");
    check_eq(replay_at.size(), 1, "one replay");

    // During the wait for rp_done
    begin_test("error while waiting for rp_done");
    auto_replay = 0;
    fail(E_SCORE, t0);
    step(25);
    check(flt_hold && !flt_err_pending, "waiting for rp_done");
    fail(E_DEADLINE, t1);
    #0;
    check(flt_err_pending, "pending set again");
    auto_replay = 1;
    step(60);
    check_eq(flush_at.size(), 2, "flush again");
    check_eq(replay_at.size(), 2, "replay again");
    check(!flt_hold, "released");

    // Reports in the hold cycle join the rollback
    begin_test("reports in the hold cycle");
    fail(E_SCORE, t0);
    fail(E_OUT, t1);
    step(40);
    check_eq(flush_at.size(), 1, "one flush");
    check_eq(rollback_at.size(), 1, "one rollback");
    check_eq(count_of(event_class, FC_SCORE) + count_of(event_class, FC_OUT), 2,
             "both events reported");
    expect_plain_rollback(t0, 0);

    // Engine reset abandons a rollback
    begin_test("eng_clear in a rollback");
    fail(E_SCORE, t0);
    step(8);
    eng_clear = 1;
    step();
    eng_clear = 0;
    #0;
    check(!flt_hold && !flt_err_pending, "eng_clear ends the rollback");
    step(30);
    check_eq(replay_at.size(), 0, "no replay after eng_clear");
  endtask

  task automatic test_reset_mid_rollback();
    begin_test("reset in mid-rollback");
    cmt_head_valid = 1;
    fail(E_SCORE, t0);
    step(10);
    rst_n = 0;
    #0.1;
    check(!flt_hold && !flt_err_pending && !flt_flush && !flt_replay && fc_fatal_n && !fc_fatal_p,
          "outputs idle in reset");
    step(2);
    rst_n = 1;
    step(2);
    clear_log();
    step(30);
    check_eq(replay_at.size(), 0, "no replay after reset");
    check(!flt_hold, "no hold after reset");
    fail(E_SCORE, t1);
    step(40);
    check_eq(refetch_at.size(), 0, "count cleared by reset");
    expect_plain_rollback(t1, 0);

    // Reset also clears fatal
    fail(E_SCORE, unused);
    step(40);
    fail(E_SCORE, unused);
    step(60);
    check(flt_fatal, "fatal before reset");
    rst_n = 0;
    #0.1;
    check(!fc_fatal_p && fc_fatal_n && !flt_fatal, "reset clears fatal");
    step(2);
    rst_n = 1;
    step(2);
  endtask

  task automatic test_event_order();
    // Every source in one cycle
    begin_test("event order");
    t0 = cycle;
    spad_err_single = 2;
    spad_err_region = 1;
    spad_err_addr = 16'h0123;
    rd_sum_refetch = 1;
    sa_chk_valid = 1;
    sa_chk_fail = 1;
    oa_done = 1;
    oa_done_fail = 1;
    ls_mismatch[PAIR_SOFTMAX] = 1;
    cmt_timeout = 1;
    step();
    spad_err_single = 0;
    rd_sum_refetch = 0;
    sa_chk_valid = 0;
    sa_chk_fail = 0;
    oa_done = 0;
    oa_done_fail = 0;
    ls_mismatch = 0;
    cmt_timeout = 0;
    step(40);
    check_eq(event_class.size(), 7, "seven events");
    if (event_class.size() == 7) begin
      int want[7] = '{
          FC_CORRECTED,
          FC_CORRECTED,
          FC_SCORE,
          FC_OUT,
          FC_LOCKSTEP,
          FC_DEADLINE,
          FC_REFETCH
      };
      for (int index = 0; index < 7; index++) begin
        check_eq(event_class[index], want[index], $sformatf("event %0d class", index));
        check_eq(event_at[index], t0 + 1 + index, $sformatf("event %0d one per cycle", index));
      end
    end
    check_eq(rollback_at.size(), 1, "one rollback for reports in one cycle");
    check_eq(corrected_inc_at.size(), 2, "FAULT_CORRECTED increments");
    check_eq(refetched_inc_at.size(), 1, "FAULT_REFETCHED increment for the read DMA refetch");
    check_eq(status_at[FS_REFETCH].size(), 1, "REFETCH for the read DMA refetch");
    check_eq(refetch_at.size(), 0, "a read DMA refetch starts no refetch here");

    // A later, lower class waits behind a queue of corrected events
    begin_test("event queue with later arrivals");
    t0 = cycle;
    spad_err_single = 4;
    step();
    spad_err_single = 0;
    rd_sum_refetch  = 1;
    step();
    rd_sum_refetch  = 0;
    spad_err_single = 1;
    step();
    spad_err_single = 0;
    step(10);
    check_eq(event_class.size(), 6, "six events");
    if (event_class.size() == 6) begin
      int want[6] = '{
          FC_CORRECTED,
          FC_CORRECTED,
          FC_CORRECTED,
          FC_CORRECTED,
          FC_CORRECTED,
          FC_REFETCH
      };
      for (int index = 0; index < 6; index++) begin
        check_eq(event_class[index], want[index], $sformatf("event %0d class", index));
        check_eq(event_at[index], t0 + 1 + index, $sformatf("event %0d time", index));
      end
    end
  endtask

  task automatic test_ecc();
    begin_test("ECC");
    ecc(3, 0, 1, 16'h0345, t0);
    step(6);
    check_eq(ecc_log_at.size(), 1, "one ECC log");
    if (ecc_log_at.size() == 1) begin
      check_eq(ecc_log_at[0], t0 + 1, "logged the cycle after");
      check_eq(ecc_region[0], 1, "region K/V");
      check_eq(ecc_word[0], 16'h0345, "word address");
    end
    check_eq(corrected_at.size(), 1, "job CORRECTED flag");
    check_eq(corrected_inc_at.size(), 3, "one FAULT_CORRECTED increment per word");
    check_eq(count_of(event_class, FC_CORRECTED), 3, "one class 1 event per word");
    check_eq(status_at[FS_CORRECTED].size(), 1, "FAULT_STATUS.CORRECTED");
    check_eq(hold_rise.size(), 0, "no rollback for corrected errors");

    // Committed state: no rollback, the job queue ends the job
    ecc(0, 1, 2, 16'h1A05, t1);
    step(30);
    check_eq(hold_rise.size(), 0, "no rollback for an O double error");
    check_eq(uncorrectable_at.size() > 0 ? uncorrectable_at[0] : -1, t1 + 1, "flt_uncorrectable");
    check_eq(status_at[FS_UNCORRECTABLE].size(), 1, "FAULT_STATUS.UNCORRECTABLE");
    check_eq(count_of(event_class, FC_UNCORRECTABLE), 1, "class 7 event");
    check_eq(ecc_log_at.size(), 2, "logged");
    if (ecc_log_at.size() == 2) begin
      check_eq(ecc_region[1], 2, "region O");
      check_eq(ecc_word[1], 16'h1A05, "O word address");
    end
    ecc(0, 1, 3, 16'h0255, unused);
    step(10);
    check_eq(uncorrectable_at.size(), 2, "row state double error ends the job");
    check_eq(hold_rise.size(), 0, "no rollback for a row-state double error");

    // Q buffer 1 ([10] of the word address) and K/V slot 3 ([10:9])
    ecc(0, 1, 0, 16'h0400 | 16'h0207, t2);
    step(50);
    check_eq(uncorrectable_at.size(), 2, "a Q double error does not end the job");
    check_eq(hold_rise.size() > 0 ? hold_rise[0] : -1, t2 + 1, "Q double error holds");
    check_eq(refetch_at.size(), 1, "refetch at once");
    if (refetch_at.size() == 1 && flush_at.size() == 1) begin
      check_eq(refetch_at[0], flush_at[0] + SETTLE + 1, "refetch after the settle time");
      check_eq(refetch_kind[0], 0, "Q buffer");
      check_eq(refetch_buf[0], 1, "buffer 1");
    end
    slot_release();
    ecc(0, 1, 1, (3 << 9) | 16'h0011, t3);
    step(50);
    check_eq(refetch_at.size(), 2, "K/V refetch");
    if (refetch_at.size() == 2) begin
      check_eq(refetch_kind[1], 1, "K/V slot");
      check_eq(refetch_buf[1], 3, "slot 3");
    end
    check_eq(count_of(event_class, FC_REFETCH), 2, "class 6 per refetch");
    check_eq(refetched_inc_at.size(), 2, "FAULT_REFETCHED per refetch");
    check_eq(ecc_log_at.size(), 5, "every ECC error logged");

    // Second failure with a double error: both buffers refetched, Q first
    begin_test("double error as second failure");
    cmt_head_valid = 1;
    cmt_head_slot  = 0;
    fail(E_SCORE, unused);
    step(40);
    ecc(0, 1, 1, (2 << 9), unused);
    step(70);
    check_eq(refetch_at.size(), 2, "two refetches");
    if (refetch_at.size() == 2 && replay_at.size() == 2) begin
      check_eq(refetch_buf[0], 0, "head slot first (lower slot)");
      check_eq(refetch_buf[1], 2, "then the slot of the error");
      check_eq(refetch_at[1], refetch_at[0] + refetch_latency + 1, "next refetch after the done");
      check_eq(replay_at[1], refetch_at[1] + refetch_latency + 1, "replay after the last done");
    end
  endtask

  task automatic test_selftest();
    begin_test("self-test pass");
    job_active = 0;
    jq_busy = 1;
    reg_selftest_run = 1;
    step(20);
    check_eq(selftest_at.size(), 0, "waits while the queue is busy");
    check_eq(fill_hold_rise.size(), 0, "no fill hold while it waits");
    jq_busy = 0;
    t0 = cycle;
    step(3 * ST_VISIT + 20);
    check_eq(selftest_at.size(), 3, "both built pairs and the job queue pulsed");
    if (selftest_at.size() == 3) begin
      check_eq(selftest_pair[0], PAIR_SOFTMAX, "softmax pair");
      check_eq(selftest_pair[1], PAIR_NORM, "normalizer pair");
      check_eq(selftest_pair[2], 5, "job queue comparator");
      // The sequencer, read DMA and write DMA pairs are skipped, a cycle each
      check_eq(selftest_at[0], t0 + 1 + 3, "pulse once the queue is idle");
      check_eq(selftest_at[1], selftest_at[0] + ST_VISIT, "one visit per comparator");
    end
    check_eq(count_of(event_class, FC_SELFTEST), 3, "class 8 per comparator");
    check_eq(count_of(event_class, FC_LOCKSTEP), 0, "no lockstep event");
    check_eq(status_at[FS_LOCKSTEP].size(), 0, "no LOCKSTEP status");
    check_eq(status_at[FS_ST_PASS].size(), 1, "SELFTEST_PASS");
    check_eq(status_at[FS_ST_FAIL].size(), 0, "no SELFTEST_FAIL");
    check_eq(selftest_done_at.size(), 1, "one done");
    check_eq(selftest_done_at.size() > 0 ? selftest_done_at[0] : -1, t0 + 1 + 3 + 3 * ST_VISIT,
             "done after the last comparator");
    check_eq(flt_selftest_pass, 6'b111000, "PASS bits of the built comparators");
    check_eq(flt_selftest_fail, 6'b000000, "no FAIL bit");
    check_eq(fill_hold_rise.size(), 1, "one fill hold");
    check_eq(fill_hold_rise.size() > 0 ? fill_hold_rise[0] : -1, t0 + 1,
             "fills held from the self-test's start");
    check_eq(fill_hold_fall.size() > 0 ? fill_hold_fall[0] : -1, t0 + 1 + 3 + 3 * ST_VISIT + 1,
             "fills held through the cycle of the done");
    check_eq(hold_rise.size(), 0, "no rollback");
    check_eq(rollback_at.size(), 0, "no recovery counted");
    check(!reg_selftest_run, "START cleared");

    // During a job the expected mismatch is also masked
    begin_test("self-test with a job flag");
    reg_selftest_run = 1;
    step(3 * ST_VISIT + 20);
    check_eq(hold_rise.size(), 0, "masked from the error path");
    check_eq(status_at[FS_ST_PASS].size(), 1, "SELFTEST_PASS");

    begin_test("self-test, pair never fires");
    job_active = 0;
    pair_fires[PAIR_SOFTMAX] = 0;
    reg_selftest_run = 1;
    step(3 * ST_VISIT + 20);
    check_eq(status_at[FS_ST_FAIL].size(), 1, "SELFTEST_FAIL");
    check_eq(status_at[FS_ST_PASS].size(), 0, "no SELFTEST_PASS");
    check_eq(count_of(event_class, FC_SELFTEST), 2, "class 8 for the other two only");
    check_eq(selftest_done_at.size(), 1, "done");
    check_eq(flt_selftest_fail, 6'b001000, "FAIL bit of the softmax pair");
    check_eq(flt_selftest_pass, 6'b110000, "PASS bits of the others");

    begin_test("self-test, mismatch too late");
    job_active = 0;
    pair_latency[PAIR_SOFTMAX] = 9;
    reg_selftest_run = 1;
    step(3 * ST_VISIT + 20);
    check_eq(status_at[FS_ST_FAIL].size(), 1, "nine cycles is too late");

    begin_test("self-test, mismatch at eight cycles");
    job_active = 0;
    pair_latency[PAIR_SOFTMAX] = 8;
    reg_selftest_run = 1;
    step(3 * ST_VISIT + 20);
    check_eq(status_at[FS_ST_PASS].size(), 1, "eight cycles is in time");

    begin_test("self-test, the job queue's comparator reports a failed walk");
    job_active = 0;
    pair_reports[5] = 1;
    reg_selftest_run = 1;
    step(3 * ST_VISIT + 20);
    check_eq(status_at[FS_ST_FAIL].size(), 1, "SELFTEST_FAIL");
    check_eq(flt_selftest_fail, 6'b100000, "FAIL bit of the job queue");
    check_eq(flt_selftest_pass, 6'b011000, "PASS bits of the pairs");
    check_eq(count_of(event_class, FC_SELFTEST), 2, "class 8 for the pairs only");
  endtask

  // Every pair built: twelve cycles per pair, and only the pair under test
  // is masked
  task automatic test_selftest_all_pairs();
    begin_test("self-test, five pairs");
    job_active = 0;
    reg_selftest_run = 1;
    t0 = cycle;
    step(6 * ST_VISIT + 20);
    check_eq(selftest_at.size(), 6, "six pulses");
    for (int pair = 0; pair < 6 && pair < selftest_at.size(); pair++) begin
      check_eq(selftest_pair[pair], pair, "comparators in order");
      check_eq(selftest_at[pair], t0 + 1 + ST_VISIT * pair, "one visit per comparator");
    end
    check_eq(count_of(event_class, FC_SELFTEST), 6, "class 8 per comparator");
    check_eq(selftest_done_at.size() > 0 ? selftest_done_at[0] : -1, t0 + 1 + 6 * ST_VISIT,
             "done after the last comparator");
    check_eq(status_at[FS_ST_PASS].size(), 1, "SELFTEST_PASS");
    check_eq(flt_selftest_pass, 6'b111111, "every PASS bit");
    check_eq(fill_hold_rise.size() > 0 ? fill_hold_rise[0] : -1, t0 + 1,
             "fills held from the self-test's start");
    check_eq(fill_hold_fall.size() > 0 ? fill_hold_fall[0] : -1, t0 + 2 + 6 * ST_VISIT,
             "fills held through the cycle of the done");

    begin_test("self-test, five pairs, one silent");
    job_active = 0;
    pair_fires[2] = 0;
    reg_selftest_run = 1;
    step(6 * ST_VISIT + 20);
    check_eq(count_of(event_class, FC_SELFTEST), 5, "five comparators passed");
    check_eq(flt_selftest_fail, 6'b000100, "FAIL bit of the write DMA pair");
    check_eq(status_at[FS_ST_FAIL].size(), 1, "SELFTEST_FAIL");
    check_eq(status_at[FS_ST_PASS].size(), 0, "no SELFTEST_PASS");

    begin_test("self-test, other pair fails meanwhile");
    reg_selftest_run = 1;
    step(1 + ST_VISIT * 3 + 2);
    check_eq(selftest_at.size(), 4, "pair 3 under test");
    fail(E_LOCKSTEP, t1, PAIR_SEQ);
    step(40);
    check_eq(hold_rise.size() > 0 ? hold_rise[0] : -1, t1 + 1,
             "a pair not under test still recovers");
    check_eq(restart_at.size(), 1, "the sequencer pair restarts the job");
    check_eq(count_of(event_class, FC_LOCKSTEP), 1, "lockstep event");

    // The pair under test is masked only in its comparator's window, pulse
    // plus 1 to pulse plus 139, as the sequencer pair counts it
    begin_test("self-test, own mismatch after the window");
    reg_selftest_run = 1;
    step(2);
    check_eq(selftest_at.size(), 1, "sequencer pair under test");
    t0 = selftest_at.size() > 0 ? selftest_at[0] : cycle;
    step(t0 + 140 - cycle);
    fail(E_LOCKSTEP, t1, PAIR_SEQ);
    step(40);
    check_eq(t1, t0 + 140, "mismatch in the first cycle after the window");
    check_eq(hold_rise.size() > 0 ? hold_rise[0] : -1, t1 + 1, "taken at once");
    check_eq(restart_at.size(), 1, "the sequencer pair restarts the job");
    check_eq(count_of(event_class, FC_LOCKSTEP), 1, "lockstep event");

    begin_test("self-test, own mismatch across the window's end");
    reg_selftest_run = 1;
    step(2);
    t0 = selftest_at.size() > 0 ? selftest_at[0] : cycle;
    step(t0 + 138 - cycle);
    ls_mismatch[PAIR_SEQ] = 1;
    step(4);
    ls_mismatch[PAIR_SEQ] = 0;
    step(40);
    check_eq(hold_rise.size() > 0 ? hold_rise[0] : -1, t0 + 141,
             "a level through the window's end is taken in its first cycle after it");
    check_eq(restart_at.size(), 1, "one restart");
    check_eq(count_of(event_class, FC_LOCKSTEP), 1, "one lockstep event");

    begin_test("self-test, own mismatch in the window's last cycle");
    reg_selftest_run = 1;
    step(2);
    t0 = selftest_at.size() > 0 ? selftest_at[0] : cycle;
    step(t0 + 139 - cycle);
    fail(E_LOCKSTEP, t1, PAIR_SEQ);
    step(40);
    check_eq(hold_rise.size(), 0, "masked");
    check_eq(count_of(event_class, FC_LOCKSTEP), 0, "no lockstep event");
  endtask

  // A normalizer pair mismatch: the pair recovers on its own, so the fault
  // manager only reports and counts it
  task automatic test_norm_recovery();
    begin_test("normalizer mismatch");
    fail(E_LOCKSTEP, t0, PAIR_NORM);
    step(40);
    check_eq(hold_rise.size(), 0, "no hold");
    check_eq(flush_at.size(), 0, "no flush");
    check_eq(replay_at.size(), 0, "no replay");
    check_eq(rollback_at.size() > 0 ? rollback_at[0] : -1, t0 + 1, "one recovery counted");
    check_eq(rollback_at.size(), 1, "counted once");
    check_eq(event_class.size(), 1, "one event");
    check_eq(event_class.size() > 0 ? event_class[0] : -1, FC_LOCKSTEP, "lockstep class");
    check_eq(event_at.size() > 0 ? event_at[0] : -1, t0 + 1, "event the cycle after");
    check_eq(status_at[FS_LOCKSTEP].size() > 0 ? status_at[FS_LOCKSTEP][0] : -1, t0 + 1,
             "LOCKSTEP set");
    check(!flt_err_pending && !flt_fatal, "commits go on");

    // Mismatches without a slot release never escalate
    for (int i = 0; i < 4; i++) begin
      fail(E_LOCKSTEP, unused, PAIR_NORM);
      step(5);
    end
    check_eq(rollback_at.size(), 5, "one recovery each");
    check_eq(count_of(event_class, FC_LOCKSTEP), 5, "one event each");
    check_eq(fatal_at.size(), 0, "never fatal");
    fail(E_SCORE, t1);
    step(40);
    check_eq(hold_rise.size() > 0 ? hold_rise[0] : -1, t1 + 1, "hold for a score failure");
    check_eq(flush_at.size() > 0 ? flush_at[0] : -1, t1 + 2, "flush for a score failure");
    check_eq(rollback_at.size() > 5 ? rollback_at[5] : -1, t1 + 1, "its rollback counted");
    check_eq(refetch_at.size(), 0, "a later failure is still a first failure");

    // In the cycle in which a rollback starts, the count follows a cycle later
    begin_test("normalizer mismatch with a rollback");
    at_once(t0);
    step(40);
    expect_plain_rollback(t0, 0);
    check_eq(rollback_at.size(), 2, "both recoveries counted");
    if (rollback_at.size() == 2) check_eq(rollback_at[1], t0 + 2, "the second one cycle later");
    check_eq(count_of(event_class, FC_SCORE), 1, "score event");
    check_eq(count_of(event_class, FC_LOCKSTEP), 1, "lockstep event");
    check_eq(flush_at.size(), 1, "one flush");

    // During a rollback it neither restarts nor extends it
    begin_test("normalizer mismatch during a rollback");
    fail(E_OUT, t0);
    step(5);
    fail(E_LOCKSTEP, t1, PAIR_NORM);
    step(40);
    expect_plain_rollback(t0, 0);
    check_eq(flush_at.size(), 1, "one flush");
    check_eq(rollback_at.size(), 2, "both counted");
    if (rollback_at.size() == 2) check_eq(rollback_at[1], t1 + 1, "the cycle after the mismatch");

    // Without a job only the status is kept
    begin_test("normalizer mismatch without a job");
    job_active = 0;
    fail(E_LOCKSTEP, t0, PAIR_NORM);
    step(20);
    check_eq(rollback_at.size(), 0, "no count");
    check_eq(event_class.size(), 0, "no event");
    check_eq(status_at[FS_LOCKSTEP].size(), 1, "LOCKSTEP set");
  endtask

  task automatic at_once(output int at);
    at = cycle;
    sa_chk_valid = 1;
    sa_chk_fail = 1;
    ls_mismatch[PAIR_NORM] = 1;
    step();
    sa_chk_valid = 0;
    sa_chk_fail  = 0;
    ls_mismatch  = 0;
  endtask

  task automatic inject(int target, int unit, int delay, output int fire_at);
    reg_inj_ctrl = (32'(delay) << 16) | (32'(unit) << 8) | (32'(target) << 1) | 32'd1;
    step(3);
    // A slice issue long before counts as the next one only once ARM is held
    fire_at  = cycle;
    slc_fire = 1;
    step();
    slc_fire = 0;
  endtask

  task automatic test_injection();
    int request_at;
    begin_test("injection");
    foreach (pair_fires[index]) pair_fires[index] = 0;

    // Comparator input of the softmax pair, no delay
    inject(2, 4, 0, t0);
    request_at = -1;
    for (int wait_cycles = 0; wait_cycles < 20; wait_cycles++) begin
      if (ls_inject_cmp != 0 && request_at < 0) begin
        request_at = cycle;
        check_eq(ls_inject_cmp, 5'b01000, "comparator input of pair 4");
      end
      step();
    end
    check_eq(request_at, t0 + 1, "comparator request the cycle after the slice issue");
    check_eq(inj_done_at.size() > 0 ? inj_done_at[0] : -1, t0 + 1, "done with the request");
    check_eq(reg_inj_ctrl[0], 0, "ARM cleared");

    // Shadow input of the read DMA pair, delay 5
    inject(4, 2, 5, t1);
    request_at = -1;
    for (int wait_cycles = 0; wait_cycles < 20; wait_cycles++) begin
      if (ls_inject_shadow != 0 && request_at < 0) begin
        request_at = cycle;
        check_eq(ls_inject_shadow, 5'b00010, "shadow input of pair 2");
      end
      step();
    end
    check_eq(request_at, t1 + 1 + 5, "shadow request after the delay");

    // Checksum comparisons
    inject(3, 6, 2, t2);
    request_at = -1;
    for (int wait_cycles = 0; wait_cycles < 20; wait_cycles++) begin
      if (inj_chk_score && request_at < 0) request_at = cycle;
      check(!inj_chk_out, "no output check request");
      step();
    end
    check_eq(request_at, t2 + 3, "score check request");
    inject(3, 7, 1, t3);
    request_at = -1;
    for (int wait_cycles = 0; wait_cycles < 20; wait_cycles++) begin
      if (inj_chk_out && request_at < 0) request_at = cycle;
      step();
    end
    check_eq(request_at, t3 + 2, "output check request");
    check_eq(inj_done_at.size(), 4, "four done pulses");

    // Scratchpad flip: arm held until the scratchpad reports it
    reg_inj_addr = (32'd5 << 24) | (32'd1 << 16) | 32'h0155;
    reg_inj_mask = 32'h0000_8001;
    inject(1, 0, 3, t0);
    request_at = -1;
    for (int wait_cycles = 0; wait_cycles < 30; wait_cycles++) begin
      if (spad_inj_arm && request_at < 0) begin
        request_at = cycle;
        check_eq(spad_inj_region, 1, "region");
        check_eq(spad_inj_addr, 16'h0155, "word address");
        check_eq(spad_inj_group, 5, "bit group");
        check_eq(spad_inj_mask, 32'h0000_8001, "mask");
      end
      if (request_at >= 0 && cycle < request_at + spad_latency + 1) check(spad_inj_arm, "arm held");
      if (cycle > request_at + spad_latency + 1 && request_at >= 0)
        check(!spad_inj_arm, "arm dropped");
      step();
    end
    check_eq(request_at, t0 + 1 + 3, "arm after the delay");
    check_eq(inj_done_at.size(), 5, "done after the flip");
    if (inj_done_at.size() == 5)
      check_eq(inj_done_at[4], request_at + spad_latency + 1, "done the cycle after spad_inj_done");

    // Disarmed before the slice issue: nothing is sent
    reg_inj_ctrl = (32'd2 << 1) | (32'd4 << 8) | 32'd1;
    step(3);
    reg_inj_ctrl = 0;
    step(2);
    slc_fire = 1;
    step();
    slc_fire = 0;
    step(5);
    check_eq(inj_done_at.size(), 5, "no done after disarming");
    check_eq(hold_rise.size(), 0, "injection requests alone start no rollback");
  endtask

  task automatic test_watchdog();
    begin_test("watchdog");
    reg_watchdog_limit = 1;
    step(900);
    axi_activity = 1;
    step();
    axi_activity = 0;
    t0 = cycle - 1;
    step(1000);
    check(!flt_fatal, "activity restarted the watchdog");
    cmt_valid = 1;
    step();
    cmt_valid = 0;
    t0 = cycle - 1;
    step(1030);
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t0 + 1024 + 2,
             "fatal 1,024 quiet cycles after the last commit");
    check_eq(status_at[FS_WATCHDOG].size(), 1, "FAULT_STATUS.WATCHDOG");
    check_eq(status_at[FS_FATAL].size(), 1, "FAULT_STATUS.FATAL");
    check_eq(fatal_event_at.size(), 1, "fatal event");
    if (fatal_event_at.size() == 1) begin
      check_eq(fatal_class[0], FC_FATAL, "watchdog cause class");
      check_eq(fatal_unit[0], 0, "watchdog cause unit");
    end
    check_eq(count_of(event_class, FC_FATAL), 1, "class 15 event");
    check(fc_fatal_p && !fc_fatal_n, "dual rail fatal");

    begin_test("watchdog limit 2");
    reg_watchdog_limit = 2;
    t0 = cycle - 1;
    step(2100);
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t0 + 2048 + 2,
             "fatal after 2,048 quiet cycles");

    begin_test("watchdog disabled");
    reg_watchdog_limit = 0;
    step(3000);
    check(!flt_fatal, "limit 0 disables");

    begin_test("watchdog without a job");
    job_active = 0;
    reg_watchdog_limit = 1;
    step(1500);
    check(!flt_fatal, "no job, no watchdog");
  endtask


  // Sequencer pair: hold and flush as for a rollback, then flt_restart, and
  // hold and pending until jq_restarted; the job queue's eng_clear between
  // the two must not end the restart
  task automatic test_restart();
    begin_test("sequencer pair restart");
    cmt_head_valid = 1;
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(40);
    check_eq(hold_rise.size() > 0 ? hold_rise[0] : -1, t0 + 1, "hold the cycle after the mismatch");
    check_eq(flush_at.size() > 0 ? flush_at[0] : -1, t0 + 2, "flush one cycle after the hold");
    check_eq(flush_at.size(), 1, "one flush");
    check_eq(restart_at.size() > 0 ? restart_at[0] : -1, t0 + 3, "flt_restart after the flush");
    check_eq(restart_at.size(), 1, "one restart");
    check_eq(replay_at.size(), 0, "no replay");
    check_eq(refetch_at.size(), 0, "no refetch");
    check_eq(pending_fall.size() > 0 ? pending_fall[0] : -1, t0 + 3 + restart_latency + 1,
             "pending clears after jq_restarted");
    check_eq(hold_fall.size() > 0 ? hold_fall[0] : -1, t0 + 3 + restart_latency + 1,
             "hold released after jq_restarted, not at eng_clear");
    check_eq(rollback_at.size(), 1, "one recovery counted");
    check_eq(rollback_at.size() > 0 ? rollback_at[0] : -1, t0 + 1, "counted in the hold cycle");
    check_eq(event_class.size(), 1, "one event");
    check_eq(event_class.size() > 0 ? event_class[0] : -1, FC_LOCKSTEP, "lockstep class");
    check_eq(status_at[FS_LOCKSTEP].size(), 1, "LOCKSTEP set");
    check(!flt_fatal, "not fatal");

    // Failures while the restart waits are moot and start nothing
    begin_test("failures during a restart");
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(5);
    fail(E_SCORE, unused);
    step(2);
    fail(E_LOCKSTEP, unused, PAIR_SEQ);
    step(40);
    check_eq(flush_at.size(), 1, "one flush");
    check_eq(restart_at.size(), 1, "one restart");
    check_eq(hold_fall.size() > 0 ? hold_fall[0] : -1, t0 + 3 + restart_latency + 1,
             "released after jq_restarted");
    check_eq(rollback_at.size(), 1, "one recovery counted");

    // No answer from the job queue keeps the hold, eng_clear or not
    begin_test("restart waits for jq_restarted");
    auto_restart = 0;
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(10);
    eng_clear = 1;
    step();
    eng_clear = 0;
    step(200);
    check(flt_hold && flt_err_pending, "held until jq_restarted");
    check_eq(restart_at.size(), 1, "one restart");
    jq_restarted = 1;
    t1 = cycle;
    step();
    jq_restarted = 0;
    #0;
    check(!flt_hold && !flt_err_pending, "released the cycle after jq_restarted");

    // A sequencer mismatch during a rollback turns it into a restart
    begin_test("restart during a rollback");
    auto_restart = 1;
    fail(E_SCORE, t0);
    step(8);
    fail(E_LOCKSTEP, t1, PAIR_SEQ);
    step(60);
    check_eq(flush_at.size(), 2, "a second flush");
    if (flush_at.size() == 2) check_eq(flush_at[1], t1 + 2, "flush for the restart");
    check_eq(restart_at.size() > 0 ? restart_at[0] : -1, t1 + 3, "flt_restart");
    check_eq(replay_at.size(), 0, "the rollback's replay is dropped");
    check_eq(rollback_at.size(), 2, "both counted");
    check(!flt_hold, "released");

    // A mismatch in the hold cycle of a rollback joins it as a restart
    begin_test("restart joining a rollback");
    fail(E_OUT, t0);
    fail(E_LOCKSTEP, t1, PAIR_SEQ);
    step(40);
    check_eq(flush_at.size(), 1, "one flush");
    check_eq(restart_at.size() > 0 ? restart_at[0] : -1, t0 + 3, "flt_restart after that flush");
    check_eq(replay_at.size(), 0, "no replay");
    check_eq(count_of(event_class, FC_LOCKSTEP), 1, "lockstep event");
    check_eq(count_of(event_class, FC_OUT), 1, "output check event");

    // A fatal fault during the wait: the restart's own eng_clear keeps it,
    // a later engine reset ends it
    begin_test("fatal during a restart");
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(2);
    rd_sum_fatal = 1;
    step();
    rd_sum_fatal = 0;
    step(30);
    check(flt_fatal && fc_fatal_p, "fatal kept through the restart's eng_clear");
    eng_clear = 1;
    step();
    eng_clear = 0;
    #0;
    check(!flt_fatal && fc_fatal_n && !flt_hold, "the next engine reset ends fatal");

    // A restart waits for the drains already handed out to be written
    begin_test("restart waits for outstanding drains");
    seq_drains_idle = 0;
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(30);
    check_eq(flush_at.size() > 0 ? flush_at[0] : -1, t0 + 2, "flush as usual");
    check_eq(restart_at.size(), 0, "no restart while a drain is outstanding");
    check(flt_hold && flt_err_pending, "held while waiting");
    fail(E_SCORE, unused);
    fail(E_LOCKSTEP, unused, PAIR_SEQ);
    step(5);
    check_eq(flush_at.size(), 1, "failures while waiting start nothing");
    drn_valid = 1;
    seq_drains_idle = 1;
    step(5);
    check_eq(restart_at.size(), 0, "no restart while a drain command waits");
    drn_valid = 0;
    t1 = cycle;
    step(40);
    check_eq(restart_at.size() > 0 ? restart_at[0] : -1, t1 + 1, "flt_restart the cycle after");
    check_eq(restart_at.size(), 1, "one restart");
    check_eq(replay_at.size(), 0, "no replay");
    check_eq(hold_fall.size() > 0 ? hold_fall[0] : -1, t1 + 1 + restart_latency + 1,
             "released after jq_restarted");
    check_eq(rollback_at.size(), 1, "one recovery counted");

    // An engine reset while waiting ends the restart
    begin_test("engine reset while a restart waits for drains");
    seq_drains_idle = 0;
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(10);
    eng_clear = 1;
    step();
    eng_clear = 0;
    seq_drains_idle = 1;
    step(20);
    check_eq(restart_at.size(), 0, "no restart");
    check(!flt_hold && !flt_err_pending, "released by the engine reset");
    fail(E_LOCKSTEP, t1, PAIR_SEQ);
    step(30);
    check_eq(restart_at.size() > 0 ? restart_at[0] : -1, t1 + 3, "the next mismatch restarts");

    // Without a job a mismatch only sets the status
    begin_test("sequencer mismatch without a job");
    job_active = 0;
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(20);
    check_eq(hold_rise.size(), 0, "no hold");
    check_eq(restart_at.size(), 0, "no restart");
    check_eq(status_at[FS_LOCKSTEP].size(), 1, "LOCKSTEP set");
  endtask

  // The third failure of one tile is fatal; a new job starts the count again
  // Sequencer pair whose record backs a reload: hold and flush as for a
  // rollback, the settle time, flt_reload and the hold falling five cycles
  // later. With no drain outstanding W is t + 2, and the fill port is idle,
  // so P is t + 19.
  task automatic test_reload();
    begin_test("sequencer pair reload");
    seq_rld_ok = 1;
    cmt_head_valid = 1;
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(60);
    check_eq(hold_rise.size() > 0 ? hold_rise[0] : -1, t0 + 1, "hold the cycle after the mismatch");
    check_eq(flush_at.size() > 0 ? flush_at[0] : -1, t0 + 2, "flush one cycle after the hold");
    check_eq(flush_at.size(), 1, "one flush");
    check_eq(reload_at.size(), 1, "one reload");
    check_eq(reload_at.size() > 0 ? reload_at[0] : -1, t0 + 2 + SETTLE + 1,
             "flt_reload after the settle time");
    check_eq(restart_at.size(), 0, "no restart");
    check_eq(replay_at.size(), 0, "no replay");
    check_eq(refetch_at.size(), 0, "no refetch");
    check_eq(hold_fall.size() > 0 ? hold_fall[0] : -1, t0 + 2 + SETTLE + 1 + 5,
             "hold released five cycles after flt_reload");
    check_eq(pending_fall.size() > 0 ? pending_fall[0] : -1, t0 + 2 + SETTLE + 1 + 5,
             "pending clears with the hold");
    check_eq(rollback_at.size(), 1, "one recovery counted");
    check_eq(event_class.size(), 1, "one event");
    check_eq(event_class.size() > 0 ? event_class[0] : -1, FC_LOCKSTEP, "lockstep class");
    check(!flt_fatal, "not fatal");

    // A record that stops backing the reload during the settle time turns it
    // into a restart when the settle time ends
    begin_test("reload refused at the end of the settle time");
    seq_rld_ok = 1;
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(10);
    seq_rld_ok = 0;
    step(60);
    check_eq(reload_at.size(), 0, "no reload");
    check_eq(restart_at.size(), 1, "one restart");
    check_eq(restart_at.size() > 0 ? restart_at[0] : -1, t0 + 2 + SETTLE + 1,
             "flt_restart after the settle time");
    check_eq(hold_fall.size() > 0 ? hold_fall[0] : -1, t0 + 2 + SETTLE + 1 + restart_latency + 1,
             "hold released after jq_restarted");
    check_eq(rollback_at.size(), 1, "one recovery counted");
  endtask

  task automatic test_restart_limit();
    begin_test("third mismatch on one tile");
    job_start = 1;
    step();
    job_start = 0;
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(40);
    fail(E_LOCKSTEP, t1, PAIR_SEQ);
    step(40);
    check_eq(restart_at.size(), 2, "two restarts");
    check(!flt_fatal && !flt_hold, "running after the second restart");
    fail(E_LOCKSTEP, t2, PAIR_SEQ);
    step(20);
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t2 + 1, "fatal the cycle after the third");
    check_eq(restart_at.size(), 2, "no third restart");
    check_eq(flush_at.size(), 3, "no third restart flush, one fatal flush");
    check_eq(flush_at.size() > 2 ? flush_at[2] : -1, t2 + 2, "fatal flush in t + 2");
    check_eq(rollback_at.size(), 2, "the fatal mismatch is not counted as recovered");
    check_eq(count_of(event_class, FC_LOCKSTEP), 2, "two lockstep events");
    check_eq(count_of(event_class, FC_FATAL), 1, "class 15 event");
    check_eq(fatal_event_at.size(), 1, "one fatal event");
    if (fatal_event_at.size() > 0) begin
      check_eq(fatal_class[0], FC_RESTART_LIMIT, "FAULT_CAUSE class");
      check_eq(fatal_unit[0], PAIR_SEQ + 1, "FAULT_CAUSE unit");
    end
    check_eq(status_at[FS_FATAL].size(), 1, "FATAL set");
    check_eq(status_at[FS_LOCKSTEP].size(), 3, "LOCKSTEP set for each mismatch");
    check(flt_hold && flt_err_pending && fc_fatal_p && !fc_fatal_n, "fatal state");

    // Rollbacks and restarts count alike: the third failure of one tile is
    // fatal whatever its source, here a score check in the cycle before a
    // mismatch that would join its hold cycle
    begin_test("third failure of one tile, mixed sources");
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(40);
    fail(E_SCORE, t0);
    step(40);
    check_eq(restart_at.size(), 1, "one restart");
    check_eq(replay_at.size(), 1, "one rollback");
    check(!flt_fatal, "two failures recovered");
    fail(E_SCORE, t1);
    fail(E_LOCKSTEP, t2, PAIR_SEQ);
    step(20);
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t1 + 1, "fatal at the third failure");
    check_eq(restart_at.size(), 1, "no second restart");
    if (fatal_event_at.size() > 0) check_eq(fatal_class[0], FC_SCORE, "FAULT_CAUSE of the third failure");

    // Three mismatches on three tiles of one job are recovered, also across
    // the restarts, which number the tiles from the start again
    begin_test("three failures on three tiles");
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(40);
    slot_release();
    fail(E_LOCKSTEP, t1, PAIR_SEQ);
    step(40);
    slot_release();
    slot_release();
    fail(E_LOCKSTEP, t2, PAIR_SEQ);
    step(40);
    check_eq(restart_at.size(), 3, "three restarts");
    check(!flt_fatal, "not fatal");
    check_eq(rollback_at.size(), 3, "three recoveries");

    // The same tile after a restart counts on
    begin_test("one tile across restarts");
    slot_release();
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(40);
    slot_release();
    fail(E_LOCKSTEP, t1, PAIR_SEQ);
    step(40);
    check_eq(restart_at.size(), 2, "two restarts");
    check(!flt_fatal, "running after the second");
    slot_release();
    fail(E_LOCKSTEP, t2, PAIR_SEQ);
    step(20);
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t2 + 1, "tile 1 failed a third time");
    if (fatal_event_at.size() > 0) check_eq(fatal_class[0], FC_RESTART_LIMIT, "FAULT_CAUSE class");

    // A release in the cycle of the third failure moves the count on first
    begin_test("release in the cycle of the third failure");
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(40);
    fail(E_LOCKSTEP, t1, PAIR_SEQ);
    step(40);
    cmt_valid = 1;
    cmt_slot_release = 1;
    fail(E_LOCKSTEP, t2, PAIR_SEQ);
    cmt_valid = 0;
    cmt_slot_release = 0;
    step(40);
    check_eq(restart_at.size(), 3, "the third mismatch restarts");
    check(!flt_fatal, "not fatal");

    // Two restarts, then a new job: its first mismatch restarts it
    begin_test("restart count per job");
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(40);
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(40);
    job_start = 1;
    step();
    job_start = 0;
    fail(E_LOCKSTEP, t1, PAIR_SEQ);
    step(40);
    check_eq(restart_at.size(), 3, "the new job restarts");
    check_eq(restart_at.size() > 2 ? restart_at[2] : -1, t1 + 3, "flt_restart after the flush");
    check(!flt_fatal, "not fatal");
    fail(E_LOCKSTEP, t2, PAIR_SEQ);
    step(40);
    check_eq(restart_at.size(), 4, "its second restart");
    check(!flt_fatal, "still not fatal");

    // A restart the job queue answers at once, without a job_start, counts
    begin_test("restarts answered without a new job");
    auto_restart = 0;
    for (int round = 0; round < 2; round++) begin
      fail(E_LOCKSTEP, t0, PAIR_SEQ);
      step(4);
      jq_restarted = 1;
      step();
      jq_restarted = 0;
      step(10);
    end
    check_eq(restart_at.size(), 2, "two restarts");
    fail(E_LOCKSTEP, t1, PAIR_SEQ);
    step(10);
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t1 + 1, "third is fatal");
    auto_restart = 1;
  endtask

  // DMA pairs recover by themselves: counted, no hold
  task automatic test_dma_pairs();
    begin_test("DMA pair mismatches");
    fail(E_LOCKSTEP, t0, PAIR_RDMA);
    step(5);
    fail(E_LOCKSTEP, t1, PAIR_WDMA);
    step(20);
    check_eq(hold_rise.size(), 0, "no hold");
    check_eq(flush_at.size(), 0, "no flush");
    check_eq(restart_at.size(), 0, "no restart");
    check_eq(rollback_at.size(), 2, "one recovery each");
    if (rollback_at.size() == 2) begin
      check_eq(rollback_at[0], t0 + 1, "read DMA recovery counted");
      check_eq(rollback_at[1], t1 + 1, "write DMA recovery counted");
    end
    check_eq(count_of(event_class, FC_LOCKSTEP), 2, "two lockstep events");
    check_eq(status_at[FS_LOCKSTEP].size(), 2, "LOCKSTEP set each time");
    check(!flt_err_pending, "commits go on");

    // Never escalate
    for (int i = 0; i < 4; i++) begin
      fail(E_LOCKSTEP, unused, PAIR_RDMA);
      step(3);
    end
    check(!flt_fatal, "never fatal");

    // Three self-recovering pairs and a rollback in one cycle: four counts,
    // one per cycle, and four events
    begin_test("all pairs in one cycle");
    t0 = cycle;
    ls_mismatch = 5'b11110;
    step();
    ls_mismatch = 0;
    step(40);
    check_eq(rollback_at.size(), 4, "four recoveries");
    for (int index = 0; index < 4 && index < rollback_at.size(); index++) begin
      check_eq(rollback_at[index], t0 + 1 + index, "one per cycle");
    end
    check_eq(count_of(event_class, FC_LOCKSTEP), 4, "four lockstep events");
    expect_plain_rollback(t0, 0);
  endtask

  // The job queue's abort: nothing is recovered, a rollback under way is given
  // up, the arrays are flushed, and the hold stays until eng_clear
  task automatic end_abort();
    eng_clear = 1;
    step();
    eng_clear = 0;
    #0;
    check(!flt_hold && !flt_err_pending && !flt_abort_done, "eng_clear ends the abort's hold");
    job_abort = 0;
    job_active = 0;
    step(2);
  endtask

  // A failure in the cycle in which the job queue decides the abort, with
  // job_abort from the next cycle
  task automatic fail_at_decision(failure_t kind, output int at, input int pair = PAIR_SOFTMAX);
    abort_decided = 1;
    fail(kind, at, pair);
    abort_decided = 0;
    job_abort = 1;
  endtask

  // The abort's flush from cycle a: hold from a + 1, the flush in a + 2 and
  // flt_abort_done from a + 19, held; index counts earlier flushes
  task automatic expect_abort_flush(int a, int index = 0);
    check_eq(flush_at.size() > index ? flush_at[index] : -1, a + 2, "abort flush in A + 2");
    check_eq(flush_at.size(), index + 1, "one abort flush");
    check_eq(done_rise.size() > 0 ? done_rise[0] : -1, a + 2 + SETTLE + 1,
             "flt_abort_done in A + 19");
    check_eq(done_rise.size() + done_fall.size(), 1, "flt_abort_done held");
    check(flt_abort_done && flt_hold && flt_err_pending, "done under the hold");
  endtask

  task automatic test_abort();
    // The second failure of a tile asks for a refetch, and the read DMA,
    // stopped by the abort, never answers it
    begin_test("abort with a refetch owed");
    cmt_head_valid = 1;
    cmt_head_slot = 2;
    fail(E_OUT, t0);
    step(40);
    auto_refetch = 0;
    fail(E_OUT, t1);
    step(SETTLE + 3);
    check_eq(refetch_at.size(), 1, "refetch of the head slot");
    job_abort = 1;
    t2 = cycle;
    clear_log();
    step(100);
    expect_abort_flush(t2);
    check_eq(refetch_at.size() + replay_at.size() + restart_at.size(), 0, "no further step");
    check_eq(rollback_at.size(), 0, "nothing counted");
    end_abort();
    check(!flt_fatal, "not fatal");
    job_active = 1;
    clear_log();
    fail(E_SCORE, t3);
    step(40);
    check_eq(refetch_at.size(), 0, "count cleared by the abort's eng_clear");
    expect_plain_rollback(t3, 0);

    // A rollback that has not flushed yet is given up as well, and its flush
    // is the abort's
    begin_test("abort in the hold cycle");
    fail(E_SCORE, t0);
    job_abort = 1;
    step(40);
    expect_abort_flush(t0 + 1);
    check_eq(replay_at.size(), 0, "no replay");
    end_abort();

    // Failures during an abort set their status bits only, and the first one
    // holds the sequencer and flushes the arrays
    begin_test("failures during an abort");
    job_abort = 1;
    step(2);
    fail(E_OUT, t0);
    step(3);
    fail(E_SCORE, unused);
    fail(E_DEADLINE, unused);
    fail(E_LOCKSTEP, unused, PAIR_SOFTMAX);
    fail(E_LOCKSTEP, unused, PAIR_SEQ);
    fail(E_LOCKSTEP, unused, PAIR_WDMA);
    fail(E_LOCKSTEP, unused, PAIR_RDMA);
    fail(E_LOCKSTEP, unused, PAIR_NORM);
    ecc(0, 1, 1, 16'h0400, unused);
    nrm_chk_redrain = 1;
    step();
    nrm_chk_redrain = 0;
    step(10);
    fail(E_OUT, unused);
    fail(E_LOCKSTEP, unused, PAIR_SOFTMAX);
    step(40);
    check_eq(hold_rise.size() > 0 ? hold_rise[0] : -1, t0 + 1, "hold from the first failure");
    expect_abort_flush(t0);
    check_eq(refetch_at.size() + replay_at.size() + restart_at.size(), 0,
             "no rollback, refetch or restart");
    check_eq(rollback_at.size(), 0, "no recovery counted");
    check_eq(event_class.size(), 0, "no event");
    check(status_at[FS_OUT].size() == 3 && status_at[FS_SCORE].size() == 1 &&
              status_at[FS_DEADLINE].size() == 1 && status_at[FS_LOCKSTEP].size() == 6 &&
              status_at[FS_UNCORRECTABLE].size() == 1, "status bits set");
    check(!flt_fatal, "not fatal");
    end_abort();

    // A failure in the cycle in which the job queue decides the abort, the
    // cycle before job_abort rises, starts nothing and counts nothing
    begin_test("output failure as the abort is decided");
    fail_at_decision(E_OUT, t0);
    step(40);
    check_eq(hold_rise.size() > 0 ? hold_rise[0] : -1, t0 + 1, "held from the cycle after");
    expect_abort_flush(t0);
    check_eq(refetch_at.size() + replay_at.size() + restart_at.size(), 0, "no rollback");
    check_eq(rollback_at.size(), 0, "no recovery counted");
    check_eq(count_of(event_class, FC_OUT), 0, "no class 3 event");
    check_eq(status_at[FS_OUT].size(), 1, "OUT_CHECKSUM set");
    end_abort();

    begin_test("sequencer-pair mismatch as the abort is decided");
    fail_at_decision(E_LOCKSTEP, t0, PAIR_SEQ);
    step(40);
    expect_abort_flush(t0);
    check_eq(restart_at.size() + reload_at.size(), 0, "no restart or reload");
    check_eq(rollback_at.size(), 0, "no recovery counted");
    check_eq(count_of(event_class, FC_LOCKSTEP), 0, "no class 4 event");
    end_abort();

    // A self-recovering pair's mismatch holds nothing
    begin_test("write-DMA mismatch as the abort is decided");
    fail_at_decision(E_LOCKSTEP, t0, PAIR_WDMA);
    step(30);
    check_eq(rollback_at.size(), 0, "no recovery counted");
    check_eq(event_class.size(), 0, "no event");
    check_eq(status_at[FS_LOCKSTEP].size(), 1, "LOCKSTEP set");
    check_eq(hold_rise.size() + flush_at.size() + done_rise.size(), 0, "no hold, flush or done");
    end_abort();

    // A rollback taken in the cycle before the decision is given up in the
    // decision's cycle, and the abort's flush replaces its own
    begin_test("abort decided in the hold cycle");
    fail(E_SCORE, t0);
    abort_decided = 1;
    step();
    abort_decided = 0;
    job_abort = 1;
    step(40);
    check_eq(rollback_at.size(), 1, "counted when it started");
    expect_abort_flush(t0 + 1);
    end_abort();

    // A rollback given up after its own flush is flushed again by the abort
    begin_test("abort during the settle time");
    fail(E_SCORE, t0);
    step(5);
    job_abort = 1;
    t1 = cycle;
    step(40);
    check_eq(flush_at.size() > 0 ? flush_at[0] : -1, t0 + 2, "the rollback's flush");
    expect_abort_flush(t1, 1);
    check_eq(replay_at.size(), 0, "no replay");
    end_abort();

    // Failures after A start no second flush, also once the flush has settled
    begin_test("failures after the abort's flush");
    fail_at_decision(E_SCORE, t0);
    step(4);
    fail(E_OUT, unused);
    step(SETTLE + 4);
    fail(E_DEADLINE, unused);
    fail(E_LOCKSTEP, unused, PAIR_SEQ);
    step(20);
    expect_abort_flush(t0);
    check_eq(restart_at.size() + rollback_at.size(), 0, "nothing started or counted");
    end_abort();

    // eng_clear during the flush ends the abort at once
    begin_test("eng_clear during the abort's flush");
    fail_at_decision(E_OUT, t0);
    step(8);
    end_abort();
    step(30);
    check_eq(flush_at.size(), 1, "one flush");
    check_eq(done_rise.size(), 0, "no flt_abort_done");
    check(!flt_hold, "no hold");

    // An abort with no failure leaves the sequencer alone
    begin_test("abort without a failure");
    abort_decided = 1;
    step();
    abort_decided = 0;
    job_abort = 1;
    step(40);
    check(!flt_hold && !flt_err_pending && !flt_abort_done, "no hold and no done");
    check_eq(flush_at.size(), 0, "no flush");
    end_abort();

    // A restart asked for as the abort starts is answered at once, and the
    // abort then flushes and holds until eng_clear
    begin_test("restart answered during an abort");
    auto_restart = 0;
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    step(3);
    check_eq(restart_at.size(), 1, "one restart asked for");
    job_abort = 1;
    jq_restarted = 1;
    t1 = cycle;
    step();
    jq_restarted = 0;
    step(30);
    check_eq(flush_at.size() > 0 ? flush_at[0] : -1, t0 + 2, "the restart's flush");
    expect_abort_flush(t1, 1);
    end_abort();

    // Before flt_restart the abort gives the restart up
    begin_test("abort before a restart");
    fail(E_LOCKSTEP, t0, PAIR_SEQ);
    job_abort = 1;
    step(30);
    expect_abort_flush(t0 + 1);
    check_eq(restart_at.size(), 0, "no restart");
    end_abort();

    // A fatal fault during the abort's flush lets it run on, and one after it
    // starts no flush
    begin_test("fatal input during the abort's flush");
    fail_at_decision(E_OUT, t0);
    step(5);
    t1 = cycle;
    reg_par_err = 1;
    step();
    reg_par_err = 0;
    step(30);
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t1 + 1, "fatal the cycle after");
    expect_abort_flush(t0);
    end_abort();
    check(!flt_fatal, "eng_clear ends fatal");

    begin_test("fatal input after the abort's flush");
    fail_at_decision(E_OUT, t0);
    step(SETTLE + 10);
    reg_par_err = 1;
    step();
    reg_par_err = 0;
    step(30);
    check(flt_fatal, "fatal");
    expect_abort_flush(t0);
    end_abort();
  endtask

  // The failure that makes the unit fatal, and any failure while it is fatal,
  // is neither reported nor counted as a recovery
  task automatic test_fatal_not_recovered();
    begin_test("fatal third write-DMA mismatch");
    for (int round = 0; round < 3; round++) begin
      t0 = cycle;
      ls_mismatch[PAIR_WDMA] = 1;
      wr_redrain_fatal = round == 2;
      step();
      ls_mismatch = 0;
      wr_redrain_fatal = 0;
      step(10);
    end
    fail(E_LOCKSTEP, unused, PAIR_WDMA);
    fail(E_LOCKSTEP, unused, PAIR_NORM);
    nrm_chk_redrain = 1;
    step();
    nrm_chk_redrain = 0;
    step(10);
    check_eq(event_class.size(), 3, "three events");
    if (event_class.size() == 3) begin
      check(event_class[0] == FC_LOCKSTEP && event_class[1] == FC_LOCKSTEP &&
              event_class[2] == FC_FATAL, "classes 4, 4, 15");
    end
    check_eq(rollback_at.size(), 2, "two recoveries counted");
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t0 + 1, "fatal the cycle after");
    check_eq(fatal_class.size() > 0 ? fatal_class[0] : -1, FC_RECOVERY_LIMIT, "cause class");
    check_eq(fatal_unit.size() > 0 ? fatal_unit[0] : -1, 3, "cause unit");
    check_eq(status_at[FS_LOCKSTEP].size(), 5, "LOCKSTEP set for each");
    check_eq(status_at[FS_OUT].size(), 1, "OUT_CHECKSUM set");

    begin_test("fatal third read-DMA mismatch");
    for (int round = 0; round < 3; round++) begin
      t0 = cycle;
      ls_mismatch[PAIR_RDMA] = 1;
      rd_rec_fatal = round == 2;
      step();
      ls_mismatch = 0;
      rd_rec_fatal = 0;
      step(10);
    end
    check_eq(count_of(event_class, FC_LOCKSTEP), 2, "two class 4 events");
    check_eq(count_of(event_class, FC_FATAL), 1, "one class 15 event");
    check_eq(rollback_at.size(), 2, "two recoveries counted");
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t0 + 1, "fatal the cycle after");

    // A refetch is counted also when it is fatal, because the read DMA made it
    begin_test("fatal third tile-sum refetch");
    for (int round = 0; round < 3; round++) begin
      rd_sum_refetch = 1;
      rd_sum_fatal = round == 2;
      step();
      rd_sum_refetch = 0;
      step(10);
    end
    rd_sum_fatal = 0;
    step();
    check_eq(event_class.size(), 4, "four events");
    if (event_class.size() == 4) begin
      check(event_class[0] == FC_REFETCH && event_class[1] == FC_REFETCH &&
              event_class[2] == FC_REFETCH && event_class[3] == FC_FATAL, "classes 6, 6, 6, 15");
    end
    check_eq(refetched_inc_at.size(), 3, "FAULT_REFETCHED counts three");
    check_eq(status_at[FS_REFETCH].size(), 3, "REFETCH set for each");

    // A failure in the hold cycle that meets a fatal input joins nothing
    begin_test("failure in the hold cycle of a fatal fault");
    fail(E_SCORE, t0);
    reg_par_err = 1;
    fail(E_OUT, unused);
    reg_par_err = 0;
    step(10);
    check_eq(count_of(event_class, FC_SCORE), 1, "the rollback's own event");
    check_eq(count_of(event_class, FC_OUT), 0, "no event for the failure in the fatal cycle");
    check_eq(rollback_at.size(), 1, "one recovery counted");
  endtask

  // Fatal inputs: each fatal the cycle after it rises, also while held high,
  // and again after an engine reset while the level stays
  task automatic fatal_input(int which, int want_class, int want_unit, string name);
    begin_test(name);
    cmt_head_valid = 1;
    t0 = cycle;
    case (which)
      0: reg_par_err = 1;
      1: rd_sum_fatal = 1;
      3: rd_rec_fatal = 1;
      default: nrm_redrain_fatal = 1;
    endcase
    step(20);
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t0 + 1, "fatal the cycle after");
    check_eq(fatal_event_at.size(), 1, "one fatal event while the level stays");
    if (fatal_event_at.size() > 0) begin
      check_eq(fatal_class[0], want_class, "FAULT_CAUSE class");
      check_eq(fatal_unit[0], want_unit, "FAULT_CAUSE unit");
    end
    check_eq(count_of(event_class, FC_FATAL), 1, "class 15 event");
    check_eq(status_at[FS_FATAL].size(), 1, "FATAL set");
    check_eq(status_at[FS_CONFIG_PARITY].size(), which == 0 ? 1 : 0, "CONFIG_PARITY");
    check(fc_fatal_p && !fc_fatal_n && flt_hold && flt_err_pending, "fatal state");
    // During a job the arrays are flushed as in an abort
    check_eq(flush_at.size() > 0 ? flush_at[0] : -1, t0 + 2, "fatal flush in t + 2");
    check_eq(flush_at.size(), 1, "one flush");
    check_eq(done_rise.size() > 0 ? done_rise[0] : -1, t0 + 2 + SETTLE + 1,
             "flt_abort_done in t + 19");
    check_eq(replay_at.size() + refetch_at.size(), 0, "no rollback");

    // The level is still high at the engine reset: fatal again
    eng_clear = 1;
    step();
    eng_clear = 0;
    #0;
    check(!flt_fatal && !flt_abort_done, "the engine reset ends fatal");
    step(2);
    check(flt_fatal, "fatal again while the input stays high");
    check_eq(fatal_event_at.size(), 2, "a second fatal event");
    reg_par_err = 0;
    rd_sum_fatal = 0;
    rd_rec_fatal = 0;
    nrm_redrain_fatal = 0;
    eng_clear = 1;
    step();
    eng_clear = 0;
    step(20);
    check(!flt_fatal && !flt_hold && fc_fatal_n, "healthy once the input is low");
    clear_log();
    fail(E_SCORE, t1);
    step(40);
    expect_plain_rollback(t1, 0);

    // Outside a job as well
    begin_test({name, " without a job"});
    job_active = 0;
    t0 = cycle;
    case (which)
      0: reg_par_err = 1;
      1: rd_sum_fatal = 1;
      3: rd_rec_fatal = 1;
      default: nrm_redrain_fatal = 1;
    endcase
    step();
    reg_par_err = 0;
    rd_sum_fatal = 0;
    rd_rec_fatal = 0;
    nrm_redrain_fatal = 0;
    step(30);
    check_eq(fatal_at.size() > 0 ? fatal_at[0] : -1, t0 + 1, "fatal without a job");
    check_eq(flush_at.size(), 0, "no flush without a job");
    check_eq(done_rise.size() > 0 ? done_rise[0] : -1, t0 + 1, "flt_abort_done with fatal");
  endtask

  task automatic test_fatal_inputs();
    fatal_input(0, FC_FATAL, 9, "configuration parity");
    fatal_input(1, FC_REFETCH, 2, "tile-sum refetch fatal");
    fatal_input(2, FC_LOCKSTEP, 5, "re-drain fatal");
    fatal_input(3, FC_RECOVERY_LIMIT, 2, "read-DMA recovery fatal");

    // A parity error while already fatal still sets CONFIG_PARITY
    begin_test("configuration parity while fatal");
    rd_sum_fatal = 1;
    step(3);
    reg_par_err = 1;
    step(3);
    check_eq(status_at[FS_CONFIG_PARITY].size(), 1, "CONFIG_PARITY set");
    check_eq(fatal_event_at.size(), 1, "no second fatal event");
    rd_sum_fatal = 0;
    reg_par_err  = 0;
    step();
  endtask

  // Without the safety layer every output rests
  task automatic test_no_safety();
    begin_test("no safety layer");
    reg_watchdog_limit = 1;
    reg_selftest_run = 1;
    cmt_head_valid = 1;
    fail(E_SCORE, unused);
    fail(E_OUT, unused);
    ecc(3, 1, 0, 0, unused);
    fail(E_LOCKSTEP, unused, PAIR_SEQ);
    reg_par_err = 1;
    rd_sum_fatal = 1;
    nrm_redrain_fatal = 1;
    inject(2, 4, 0, unused);
    for (int cycles = 0; cycles < 1500; cycles++) begin
      // An abort decided with a failure, during the loop
      abort_decided = cycles == 100;
      job_abort = cycles > 100 && cycles < 400;
      sa_chk_valid = cycles == 100;
      sa_chk_fail = cycles == 100;
      check(
          !flt_hold && !flt_err_pending && !flt_flush && !flt_refetch && !flt_replay && !flt_fatal &&
            !flt_rollback && !fc_event_valid && !fc_fatal_p && fc_fatal_n && flt_status_set == 0 &&
            !flt_ecc_log && !flt_corrected && !flt_uncorrectable && ls_selftest == 0 && ls_inject_cmp == 0 &&
            !spad_inj_arm && !flt_inj_done && !flt_selftest_done && !flt_fatal_event && !flt_restart &&
            !flt_fill_hold && !flt_abort_done,
          "outputs at rest");
      step();
    end
  endtask

  initial begin
    if (RZF_HAS_SAFETY != 0 && LS_BUILT == 5'b11111) begin
      test_selftest_all_pairs();
    end else if (RZF_HAS_SAFETY != 0) begin
      test_rollback_timing();
      test_escalation();
      test_refetch_escalation();
      test_refused();
      test_error_during_rollback();
      test_reset_mid_rollback();
      test_event_order();
      test_ecc();
      test_selftest();
      test_norm_recovery();
      test_injection();
      test_watchdog();
      test_restart();
      test_reload();
      test_restart_limit();
      test_dma_pairs();
      test_fatal_inputs();
      test_abort();
      test_fatal_not_recovered();
    end else begin
      test_no_safety();
    end
    if (errors == 0) $display("PASS tb_fault_mgr: %0d checks", checks);
    else $display("FAIL tb_fault_mgr: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  initial begin
    #2_000_000;
    $display("FAIL tb_fault_mgr: time-out");
    $finish;
  end

endmodule
