// Bound checker for rzf_fault: rollback and restart order, refetch handshake, abort flush, fatal pair, requests
module rzf_fault_chk #(
    parameter int SETTLE = 16
) (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic job_abort,
    input logic flt_err_pending,
    input logic flt_hold,
    input logic flt_abort_done,
    input logic flt_flush,
    input logic flt_refetch,
    input logic flt_refetch_kind,
    input logic [1:0] flt_refetch_buf,
    input logic seq_refetch_done,
    input logic flt_replay,
    input logic rp_done,
    input logic flt_restart,
    input logic jq_restarted,
    input logic seq_drains_idle,
    input logic drn_valid,
    input logic flt_fatal,
    input logic flt_rollback,
    input logic fc_event_valid,
    input logic [3:0] fc_event_class,
    input logic fc_fatal_p,
    input logic fc_fatal_n,
    input logic flt_fatal_event,
    input logic [4:0] ls_selftest,
    input logic [4:0] ls_inject_cmp,
    input logic [4:0] ls_inject_shadow,
    input logic inj_chk_score,
    input logic inj_chk_out,
    input logic flt_reload = 1'b0,
    input logic seq_fill_idle = 1'b1
);

  // Cycles since the last flush, and whether a refetch is still unanswered
  int   since_flush;
  logic refetch_owed;
  logic restart_owed;
  logic flushed;
  // A flush already made in this abort or in this fatal state
  logic late_flushed;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_flush  <= 0;
      refetch_owed <= 1'b0;
      restart_owed <= 1'b0;
      flushed      <= 1'b0;
      late_flushed <= 1'b0;
    end else begin
      since_flush  <= flt_flush ? 1 : (since_flush < 1000 ? since_flush + 1 : since_flush);
      refetch_owed <= eng_clear ? 1'b0 : flt_refetch | (refetch_owed & ~seq_refetch_done);
      restart_owed <= flt_fatal ? 1'b0 : flt_restart | (restart_owed & ~jq_restarted);
      flushed      <= flt_flush | (flushed & flt_hold);
      late_flushed <= !eng_clear && (late_flushed || (flt_flush && (job_abort || flt_fatal)));
    end
  end

  // Rollback order
  a_flush_after_hold :
  assert property (@(posedge clk) disable iff (!rst_n) flt_flush |-> flt_hold && $past(flt_hold));
  a_flush_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flt_flush |=> !flt_flush);
  a_steps_under_hold :
  assert property (@(posedge clk) disable iff (!rst_n) flt_flush || flt_refetch || flt_replay || flt_restart || flt_reload |-> flt_hold);
  // A recovery count outside a hold is a normalizer recovery, which leaves
  // commits running
  a_recovery_outside_hold :
  assert property (@(posedge clk) disable iff (!rst_n) flt_rollback && !flt_hold |-> !flt_err_pending);
  a_pending_under_hold :
  assert property (@(posedge clk) disable iff (!rst_n) flt_err_pending |-> flt_hold);
  a_refetch_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n) flt_refetch |-> since_flush > SETTLE);
  a_replay_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n) flt_replay |-> since_flush > SETTLE);
  a_replay_not_pending :
  assert property (@(posedge clk) disable iff (!rst_n) flt_replay |-> !flt_err_pending);
  a_replay_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flt_replay |=> !flt_replay);
  a_replay_after_refetch_done :
  assert property (@(posedge clk) disable iff (!rst_n) flt_replay |-> !refetch_owed);
  a_one_refetch :
  assert property (@(posedge clk) disable iff (!rst_n) flt_refetch |-> !refetch_owed);
  a_refetch_q_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) flt_refetch && !flt_refetch_kind |-> flt_refetch_buf < 2'd2);
  a_release_on_rp_done :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      flt_hold
  ) |-> $past(
      rp_done || eng_clear || jq_restarted
  ) || $past(
      flt_reload, 5
  ));

  // Reload: after the settle time, with no drain outstanding and the fill
  // port idle, one pulse, and no other step until the hold falls
  a_reload_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n)
    flt_reload |-> flushed && since_flush > SETTLE && seq_drains_idle && !drn_valid && seq_fill_idle);
  a_reload_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flt_reload |=> !flt_reload);
  a_reload_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    flt_reload |-> !flt_refetch && !flt_replay && !flt_restart && !flt_fatal);

  // Restart
  // The restart follows the flush of its hold, once no drain is outstanding
  a_restart_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    flt_restart |-> flushed && $past(
      seq_drains_idle && !drn_valid
  ));
  a_restart_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) flt_restart |=> !flt_restart);
  a_one_restart :
  assert property (@(posedge clk) disable iff (!rst_n) flt_restart |-> !restart_owed);
  a_restart_holds :
  assert property (@(posedge clk) disable iff (!rst_n) restart_owed |-> flt_hold && flt_err_pending);
  a_no_replay_in_restart :
  assert property (@(posedge clk) disable iff (!rst_n) restart_owed |-> !flt_replay && !flt_refetch);

  // Abort: a step decided before job_abort rose may still leave in its
  // first cycle, none after. The abort's own flush is the one exception.
  a_no_steps_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) job_abort && $past(
      job_abort
  ) |-> !flt_refetch && !flt_replay && !flt_restart && !flt_reload);
  a_one_abort_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    flt_flush && (job_abort || flt_fatal) |-> !late_flushed);

  // The arrays are empty once the flush has settled, and stay so under the
  // hold until eng_clear; a unit that becomes fatal outside a job has
  // nothing to flush
  a_done_after_settle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      flt_abort_done
  ) && !$rose(
      flt_fatal
  ) |-> flushed && since_flush == SETTLE + 1);
  a_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) flt_abort_done |-> flt_hold && flt_err_pending);
  a_done_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) flt_abort_done && !eng_clear |=> flt_abort_done);

  // Fatal
  a_fatal_pair :
  assert property (@(posedge clk) disable iff (!rst_n) fc_fatal_p != fc_fatal_n);
  a_fatal_pair_follows :
  assert property (@(posedge clk) disable iff (!rst_n) fc_fatal_p == flt_fatal);
  a_fatal_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) flt_fatal && !eng_clear |=> flt_fatal);
  a_fatal_holds :
  assert property (@(posedge clk) disable iff (!rst_n) flt_fatal |-> flt_hold && flt_err_pending);
  a_fatal_event_once :
  assert property (@(posedge clk) disable iff (!rst_n) flt_fatal_event |-> !$past(flt_fatal));
  a_no_steps_when_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) flt_fatal |-> !flt_refetch && !flt_replay && !flt_restart && !flt_reload);
  // The fatal flush comes in the cycle after fatal rises, or in its first
  // cycle when an abort's flush was already under way
  a_fatal_flush_early :
  assert property (@(posedge clk) disable iff (!rst_n) flt_fatal && $past(
      flt_fatal
  ) && $past(
      flt_fatal, 2
  ) |-> !flt_flush);
  a_done_with_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(flt_fatal) |-> !flt_abort_done);

  // Events and test requests
  a_event_class :
  assert property (@(posedge clk) disable iff (!rst_n) fc_event_valid |->
      (fc_event_class >= 4'd1 && fc_event_class <= 4'd8) || fc_event_class == 4'd15);
  a_selftest_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ls_selftest));
  a_inject_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {ls_inject_cmp, ls_inject_shadow, inj_chk_score, inj_chk_out}
  ));

endmodule
