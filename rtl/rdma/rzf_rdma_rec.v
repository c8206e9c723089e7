// Recovery of the read DMA from a planner mismatch or a tracker parity
// error. Both planner pairs are flushed and their queues emptied, every fill a
// planner has taken is abandoned, and the bursts already issued return with
// their units dropped. Once no fill burst is in flight, the accumulators and
// the finisher are idle and the comparators have been quiet long enough for
// the flush to have reached both shadows, the abandoned fills are planned
// again, oldest first in each stream. No fill is handed to the finisher
// meanwhile. A recovery that finds a fill open for the third time is
// reported as fatal, so that a stuck fault cannot replan for ever; the fill
// table keeps the count of each fill. The comparators' self-test walk starts
// a recovery of its own at its pulse and holds it through the walk, so that
// nothing planned is compared inside the walk. It counts for no fill.
module rzf_rdma_rec (
    input  wire clk,
    input  wire rst_n,
    input  wire eng_clear,
    input  wire cmp_mismatch,
    input  wire par_err,
    input  wire walk_start,
    input  wire walk_live,
    input  wire fill_limit,
    input  wire fill_ids_busy,
    input  wire sum_idle,
    input  wire fin_req_ready,
    input  wire lost_kv,
    input  wire lost_q,
    input  wire sum_plan_valid,
    output wire rec_start,
    output wire rec_count,
    output wire rec_real,
    output wire rec_flush,
    output wire rec_replan,
    output wire rec_hold,
    output wire rec_idle,
    output wire ls_mismatch,
    output wire rd_par_err,
    output wire rec_fatal
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [1:0] REC_IDLE = 2'd0;
  localparam [1:0] REC_DRAIN = 2'd1;
  localparam [1:0] REC_REPLAN = 2'd2;
  localparam REC_QUIET_W = 3;
  // Comparator-quiet cycles before a recovery plans again: the flush has
  // reached the shadow and both copies have compared idle
  localparam [REC_QUIET_W-1:0] REC_QUIET = RZF_LS_DELAY + RZF_LS_CMP_LAT + 2;

  reg [1:0] rec_state;
  reg [REC_QUIET_W-1:0] rec_quiet;

  // Inside the walk the comparators show the walk, not the planners. We pass
  // their level on to the self-test and act on none of it.
  wire cmp_real = cmp_mismatch & ~walk_live;
  wire rec_cause = rec_real | walk_start;
  wire rec_drained = ~fill_ids_busy & sum_idle & fin_req_ready & (rec_quiet == REC_QUIET) &
      ~walk_live;

  assign rec_real = cmp_real | par_err;
  assign rec_start = rec_cause & (rec_state != REC_DRAIN);
  assign rec_count = rec_real & (rec_state != REC_DRAIN);
  assign rec_flush = rec_cause | (rec_state == REC_DRAIN);
  assign rec_replan = rec_state == REC_REPLAN;
  assign rec_hold = rec_flush | rec_replan;
  assign ls_mismatch = walk_live ? cmp_mismatch : cmp_mismatch & (rec_state != REC_DRAIN);
  assign rd_par_err = par_err & (rec_state != REC_DRAIN);
  assign rec_idle = rec_state == REC_IDLE;
  assign rec_fatal = rec_count & fill_limit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_state <= REC_IDLE;
      rec_quiet <= {REC_QUIET_W{1'b0}};
    end else if (eng_clear) begin
      rec_state <= REC_IDLE;
      rec_quiet <= {REC_QUIET_W{1'b0}};
    end else begin
      if (cmp_mismatch) begin
        rec_quiet <= {REC_QUIET_W{1'b0}};
      end else if (rec_quiet != REC_QUIET) begin
        rec_quiet <= rec_quiet + 1'b1;
      end

      case (rec_state)
        REC_IDLE: begin
          if (rec_cause) begin
            rec_state <= REC_DRAIN;
          end
        end
        REC_DRAIN: begin
          if (!rec_cause && rec_drained) begin
            rec_state <= REC_REPLAN;
          end
        end
        REC_REPLAN: begin
          if (rec_cause) begin
            rec_state <= REC_DRAIN;
          end else if (!lost_kv && !lost_q && !sum_plan_valid) begin
            rec_state <= REC_IDLE;
          end
        end
        default: begin
          rec_state <= REC_IDLE;
        end
      endcase
    end
  end

endmodule
