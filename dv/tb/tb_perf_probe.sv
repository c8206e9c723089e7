// Cycle accounting of the slice pipeline for the throughput cases
module tb_perf_probe #(
    parameter int TAGS = 16
) (
    input logic clk,
    input logic rst_n,
    input logic job_active,

    // sequencer issue conditions, main copy
    input logic       seq_valid,
    input logic       seq_ready,
    input logic [2:0] seq_state,
    input logic       seq_pace_ok,
    input logic       seq_q_ok,
    input logic       seq_kv_ok,
    input logic       seq_sb_ok,
    input logic       seq_bank_ok,
    input logic       seq_cap_ok,
    input logic       seq_abort,
    input logic       flt_hold,

    // score array feed
    input logic       sa_busy,
    input logic       sa_fc_valid,
    input logic [2:0] sa_queue_head,
    input logic [2:0] sa_queue_tail,
    input logic [2:0] sa_landed,
    input logic       sa_set_ok,
    input logic       sa_next_last,
    input logic       sa_bank_ok,
    input logic       sa_phase,

    // softmax
    input logic sc_valid,
    input logic sc_ready,
    input logic p_valid,
    input logic p_ready,

    // output array
    input logic       o_wr_en,
    input logic       oa_pb_full,
    input logic       oa_set_ok,
    input logic       oa_space_ok,
    input logic       oa_run_first,
    input logic       o_rd_en,
    input logic       o_rd_gnt,

    // normalizer and write side
    input logic drn_valid,
    input logic drn_ready,
    input logic nw_valid,
    input logic nw_ready,

    // read port
    input logic fill_valid,
    input logic fill_ready,
    input logic arvalid,
    input logic arready,
    input logic rvalid,
    input logic rready,

    // slices and reports
    input logic       slc_valid,
    input logic       slc_ready,
    input logic [3:0] slc_tag,
    input logic [2:0] slc_sub,
    input logic       sa_chk_valid,
    input logic [3:0] sa_chk_tag,
    input logic       oa_done,
    input logic [3:0] oa_done_tag,
    input logic       cmt_valid,
    input logic [3:0] cmt_tag,
    input logic       cmt_cmp_valid,
    input logic       flt_flush
);

  typedef enum int {
    SQ_ISSUE,
    SQ_WAIT_READY,
    SQ_HELD,
    SQ_STATE,
    SQ_PACE,
    SQ_Q,
    SQ_KV,
    SQ_SB,
    SQ_BANK,
    SQ_CAP,
    SQ_ABORT,
    SQ_N
  } seq_cause_e;
  localparam string SEQ_NAMES[SQ_N] = '{
      "issued", "offered, score queue full", "replay hold", "cursor between tiles or blocks",
      "period not elapsed", "Q buffer not filled", "K/V slot or tile commands", "sub-block scoreboard",
      "O bank not released", "16-slice limit", "abort"
  };

  typedef enum int {
    SA_FEED,
    SA_EMPTY,
    SA_LANDING,
    SA_KTILE,
    SA_BUFFER,
    SA_PHASE,
    SA_N
  } sa_cause_e;
  localparam string SA_NAMES[SA_N] = '{
      "feeding", "no slice in its queue", "Q chunk not landed", "K tile not loaded",
      "score buffer not free (softmax behind)", "odd phase"
  };

  typedef enum int {
    OA_RUN,
    OA_NO_P,
    OA_VTILE,
    OA_SPACE,
    OA_ORD,
    OA_N
  } oa_cause_e;
  localparam string OA_NAMES[OA_N] = '{
      "word granted", "no full P buffer (softmax behind)", "V tile not loaded", "check spacing",
      "O read not granted"
  };

  longint cycles;
  longint seq_count[SQ_N];
  longint sa_count[SA_N];
  longint sa_empty_by_seq[SQ_N];
  longint oa_count[OA_N];
  longint sa_busy_cycles, o_words;
  longint sc_taken, sc_stalled, sc_empty;
  longint p_taken, p_stalled, p_empty;
  longint drn_taken, drn_stalled, nw_beats, nw_stalled;
  longint fill_taken, fill_stalled, ar_taken, ar_stalled, r_beats, r_stalled;
  longint flushes;

  // per-tag issue cycle and latencies
  longint issued_at[TAGS];
  int     issued_sub[TAGS];
  longint lat_sum[3], lat_min[3], lat_max[3], lat_n[3];
  longint sub_commit_at[8];
  longint gap_sum, gap_n, gap_max;
  bit     sub_seen[8];

  initial begin
    cycles = 0;
    foreach (seq_count[i]) seq_count[i] = 0;
    foreach (sa_empty_by_seq[i]) sa_empty_by_seq[i] = 0;
    foreach (sa_count[i]) sa_count[i] = 0;
    foreach (oa_count[i]) oa_count[i] = 0;
    sa_busy_cycles = 0;
    o_words = 0;
    sc_taken = 0;
    sc_stalled = 0;
    sc_empty = 0;
    p_taken = 0;
    p_stalled = 0;
    p_empty = 0;
    drn_taken = 0;
    drn_stalled = 0;
    nw_beats = 0;
    nw_stalled = 0;
    fill_taken = 0;
    fill_stalled = 0;
    ar_taken = 0;
    ar_stalled = 0;
    r_beats = 0;
    r_stalled = 0;
    flushes = 0;
    foreach (lat_sum[i]) begin
      lat_sum[i] = 0;
      lat_n[i]   = 0;
      lat_min[i] = 1 << 30;
      lat_max[i] = 0;
    end
    gap_sum = 0;
    gap_n   = 0;
    gap_max = 0;
    foreach (sub_seen[i]) sub_seen[i] = 0;
  end

  function automatic seq_cause_e seq_cause();
    if (seq_valid && seq_ready) return SQ_ISSUE;
    if (seq_valid && flt_hold) return SQ_HELD;
    if (seq_valid) return SQ_WAIT_READY;
    if (seq_abort) return SQ_ABORT;
    if (seq_state != 3'd3) return SQ_STATE;
    if (!seq_pace_ok) return SQ_PACE;
    if (!seq_q_ok) return SQ_Q;
    if (!seq_kv_ok) return SQ_KV;
    if (!seq_sb_ok) return SQ_SB;
    if (!seq_bank_ok) return SQ_BANK;
    if (!seq_cap_ok) return SQ_CAP;
    return SQ_ISSUE;
  endfunction

  function automatic sa_cause_e sa_cause();
    if (sa_fc_valid) return SA_FEED;
    if (sa_queue_head == sa_queue_tail) return SA_EMPTY;
    if (sa_landed != 3'd4) return SA_LANDING;
    if (!sa_set_ok) return SA_KTILE;
    if (sa_next_last && !sa_bank_ok) return SA_BUFFER;
    return SA_PHASE;
  endfunction

  function automatic oa_cause_e oa_cause();
    if (!oa_pb_full) return OA_NO_P;
    if (!oa_set_ok) return OA_VTILE;
    if (!oa_space_ok) return OA_SPACE;
    if (!oa_run_first && o_rd_en && !o_rd_gnt) return OA_ORD;
    return OA_RUN;
  endfunction

  function automatic void note_latency(int kind, longint value);
    lat_sum[kind] += value;
    lat_n[kind] += 1;
    if (value < lat_min[kind]) lat_min[kind] = value;
    if (value > lat_max[kind]) lat_max[kind] = value;
  endfunction

  always @(posedge clk) begin
    if (rst_n && job_active) begin
      seq_cause_e sc;
      sa_cause_e sac;
      cycles++;
      sc = seq_cause();
      seq_count[sc]++;
      sac = sa_cause();
      sa_count[sac]++;
      if (sac == SA_EMPTY) sa_empty_by_seq[sc]++;
      if (sa_busy) sa_busy_cycles++;
      if (o_wr_en) o_words++;
      oa_count[oa_cause()]++;
      if (sc_valid && sc_ready) sc_taken++;
      else if (sc_valid) sc_stalled++;
      else sc_empty++;
      if (p_valid && p_ready) p_taken++;
      else if (p_valid) p_stalled++;
      else p_empty++;
      if (drn_valid && drn_ready) drn_taken++;
      else if (drn_valid) drn_stalled++;
      if (nw_valid && nw_ready) nw_beats++;
      else if (nw_valid) nw_stalled++;
      if (fill_valid && fill_ready) fill_taken++;
      else if (fill_valid) fill_stalled++;
      if (arvalid && arready) ar_taken++;
      else if (arvalid) ar_stalled++;
      if (rvalid && rready) r_beats++;
      else if (rvalid) r_stalled++;
      if (flt_flush) flushes++;
    end
    if (rst_n) begin
      if (slc_valid && slc_ready) begin
        issued_at[slc_tag] = cycles;
        issued_sub[slc_tag] = int'(slc_sub);
        if (sub_seen[slc_sub]) begin
          longint gap;
          gap = cycles - sub_commit_at[slc_sub];
          gap_sum += gap;
          gap_n++;
          if (gap > gap_max) gap_max = gap;
        end
      end
      if (sa_chk_valid) note_latency(0, cycles - issued_at[sa_chk_tag]);
      if (oa_done) note_latency(1, cycles - issued_at[oa_done_tag]);
      if (cmt_valid) begin
        note_latency(2, cycles - issued_at[cmt_tag]);
        sub_commit_at[issued_sub[cmt_tag]] = cycles;
        sub_seen[issued_sub[cmt_tag]] = 1;
      end
    end
  end

  function automatic string share(longint part);
    return $sformatf("%6.2f%%", (cycles != 0) ? 100.0 * part / cycles : 0.0);
  endfunction

  final begin
    if ($test$plusargs("perf_probe") && cycles > 0) begin
      $display("TB PROBE cycles with a job running: %0d", cycles);
      $display("TB PROBE MAC share: score array busy %s, output array O words %0d (%s)",
               share(sa_busy_cycles), o_words, share(o_words));
      $display("TB PROBE score array feed, by first missing condition:");
      for (int i = 0; i < SA_N; i++) begin
        $display("TB PROBE   %-42s %9d %s", SA_NAMES[i], sa_count[i], share(sa_count[i]));
      end
      $display("TB PROBE score array without a slice, by the sequencer's state:");
      for (int i = 0; i < SQ_N; i++) begin
        if (sa_empty_by_seq[i] != 0) begin
          $display("TB PROBE   %-42s %9d %s", SEQ_NAMES[i], sa_empty_by_seq[i], share(sa_empty_by_seq[i]));
        end
      end
      $display("TB PROBE sequencer issue point, by first missing condition:");
      for (int i = 0; i < SQ_N; i++) begin
        $display("TB PROBE   %-42s %9d %s", SEQ_NAMES[i], seq_count[i], share(seq_count[i]));
      end
      $display("TB PROBE softmax input rows: taken %0d, softmax not ready %0d, no row %0d", sc_taken, sc_stalled,
               sc_empty);
      $display("TB PROBE softmax output rows: taken %0d, output array not ready %0d, no row %0d", p_taken, p_stalled,
               p_empty);
      $display("TB PROBE output array words, by first missing condition:");
      for (int i = 0; i < OA_N; i++) begin
        $display("TB PROBE   %-42s %9d %s", OA_NAMES[i], oa_count[i], share(oa_count[i]));
      end
      $display("TB PROBE normalizer: drains %0d, drain offered but not taken %0d, beats %0d, beat stalled %0d",
               drn_taken, drn_stalled, nw_beats, nw_stalled);
      $display("TB PROBE read port: fills %0d, fill not taken %0d, AR %0d, AR stalled %0d, R beats %0d (%s), R stalled %0d",
               fill_taken, fill_stalled, ar_taken, ar_stalled, r_beats, share(r_beats), r_stalled);
      $display("TB PROBE rollbacks (flushes) %0d", flushes);
      for (int i = 0; i < 3; i++) begin
        $display("TB PROBE issue to %-10s latency min %0d mean %0.1f max %0d over %0d slices",
                 i == 0 ? "score check" : i == 1 ? "oa_done" : "commit", lat_min[i],
                 (lat_n[i] != 0) ? 1.0 * lat_sum[i] / lat_n[i] : 0.0, lat_max[i], lat_n[i]);
      end
      $display("TB PROBE sub-block commit to next issue of that sub-block: mean %0.1f max %0d over %0d slices",
               (gap_n != 0) ? 1.0 * gap_sum / gap_n : 0.0, gap_max, gap_n);
    end
  end

endmodule

bind rzf_top tb_perf_probe u_tb_perf_probe (
    .clk          (clk),
    .rst_n        (rst_sync_n),
    .job_active   (job_active),
    .seq_valid    (seq_slc_valid),
    .seq_ready    (seq_slc_ready),
    .seq_state    (u_seq.u_main_seq.u_issue.issue_state),
    .seq_pace_ok  (u_seq.u_main_seq.u_issue.pace_ok),
    .seq_q_ok     (u_seq.u_main_seq.u_issue.q_ok),
    .seq_kv_ok    (u_seq.u_main_seq.u_issue.kv_ok),
    .seq_sb_ok    (u_seq.u_main_seq.u_issue.sb_ok),
    .seq_bank_ok  (u_seq.u_main_seq.u_issue.bank_ok),
    .seq_cap_ok   (u_seq.u_main_seq.u_issue.cap_ok),
    .seq_abort    (job_abort),
    .flt_hold     (flt_hold),
    .sa_busy      (sa_busy),
    .sa_fc_valid  (u_score.u_ctrl.sa_fc_valid),
    .sa_queue_head(u_score.u_ctrl.sa_queue_head),
    .sa_queue_tail(u_score.u_ctrl.sa_queue_tail),
    .sa_landed    (u_score.u_ctrl.sa_landed[u_score.u_ctrl.sa_next_buf]),
    .sa_set_ok    (u_score.u_ctrl.sa_next_set_ok),
    .sa_next_last (u_score.u_ctrl.sa_next_last),
    .sa_bank_ok   (u_score.u_ctrl.sa_bank_free[u_score.u_ctrl.sa_alloc_ptr]),
    .sa_phase     (u_score.u_ctrl.sa_phase),
    .sc_valid     (sc_valid),
    .sc_ready     (sc_ready),
    .p_valid      (p_valid),
    .p_ready      (p_ready),
    .o_wr_en      (u_out.o_wr_en),
    .oa_pb_full   (u_out.u_ctrl.oa_pb_state[u_out.u_ctrl.oa_run_ptr] == 2'd2),
    .oa_set_ok    (u_out.u_ctrl.oa_set_ready[u_out.u_ctrl.oa_run_set] &&
                   (u_out.u_ctrl.oa_set_tile[u_out.u_ctrl.oa_run_set] == u_out.u_ctrl.oa_pb_tile[u_out.u_ctrl.oa_run_ptr])),
    .oa_space_ok  (u_out.u_ctrl.oa_space_ok),
    .oa_run_first (u_out.u_ctrl.oa_run_first),
    .o_rd_en      (o_rd_en),
    .o_rd_gnt     (o_rd_gnt),
    .drn_valid    (drn_valid),
    .drn_ready    (drn_ready),
    .nw_valid     (nw_valid),
    .nw_ready     (nw_ready),
    .fill_valid   (fill_valid),
    .fill_ready   (fill_ready),
    .arvalid      (m_axi_arvalid),
    .arready      (m_axi_arready),
    .rvalid       (m_axi_rvalid),
    .rready       (m_axi_rready),
    .slc_valid    (slc_valid),
    .slc_ready    (slc_ready),
    .slc_tag      (slc_cmd[RZF_CMD_TAG_LSB+:4]),
    .slc_sub      (slc_cmd[RZF_CMD_SUB_LSB+:3]),
    .sa_chk_valid (sa_chk_valid),
    .sa_chk_tag   (sa_chk_tag),
    .oa_done      (oa_done),
    .oa_done_tag  (oa_done_tag),
    .cmt_valid    (cmt_valid),
    .cmt_tag      (cmt_tag),
    .cmt_cmp_valid(cmt_cmp_valid),
    .flt_flush    (flt_flush)
);
