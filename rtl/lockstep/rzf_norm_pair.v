// Normalizer lockstep pair. The shadow copy runs two cycles behind on delayed
// copies of every input of the main copy, and the comparator checks its
// outputs against the main copy's delayed outputs. The main copy's beats wait
// in a queue until the comparator has passed the cycle they left in, so only
// compared beats and status pulses reach the write DMA. A mismatch drops the
// queue, flushes both copies, tells the write DMA to drop the open part of the
// drain and presents again every drain whose last beat the write DMA has not
// passed through its own comparison. A failing drain check of the main copy
// recovers the same way and is reported on nrm_chk_redrain.
module rzf_norm_pair #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    job_desc,
    job_start,
    eng_clear,
    drn_valid,
    drn_ready,
    drn_bank,
    drn_sub,
    drn_head,
    drn_row_pos,
    drn_rows,
    drn_empty,
    n_rs_en,
    n_rs_gnt,
    n_rs_copy,
    n_rs_row,
    n_rs_ml,
    n_rs_ca,
    n_rd_en,
    n_rd_gnt,
    n_rd_bank,
    n_rd_addr,
    n_rd_data,
    nw_valid,
    nw_ready,
    nw_kind,
    nw_head,
    nw_row,
    nw_beat,
    nw_last,
    nw_eod,
    nw_rows,
    nw_data,
    nw_drop,
    wr_redrain,
    wr_drain_taken,
    wr_held,
    nrm_redrain_fatal,
    nrm_chk_redrain,
    nrm_nan,
    nrm_overflow,
    nrm_masked,
    ls_mismatch,
    ls_selftest,
    ls_inject_cmp,
    ls_inject_shadow
);
  `include "rzf_params.vh"
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ML_W = 2 * RZF_FP32_W;
  localparam ROWS_W = RZF_ROW_W + 1;
  localparam COPY_W = RZF_O_BANK_W;
  localparam BEAT_W = 3;
  localparam DATA_W = RZF_AXI_DATA_W;
  localparam WORD_W = RZF_O_WORD_W;
  localparam CMD_W = COPY_W + RZF_SUB_W + RZF_HEAD_W + RZF_POS_W + ROWS_W + 1;
  localparam NW_W = 1 + RZF_HEAD_W + RZF_POS_W + BEAT_W + 1 + 1 + ROWS_W + DATA_W;
  localparam STATUS_W = 2 + ROWS_W;

  localparam INJECT_BIT = 0;

  input wire clk;
  input wire rst_n;

  input wire [RZF_DESC_W-1:0] job_desc;
  input wire job_start;
  input wire eng_clear;

  input wire drn_valid;
  output wire drn_ready;
  input wire [COPY_W-1:0] drn_bank;
  input wire [RZF_SUB_W-1:0] drn_sub;
  input wire [RZF_HEAD_W-1:0] drn_head;
  input wire [RZF_POS_W-1:0] drn_row_pos;
  input wire [ROWS_W-1:0] drn_rows;
  input wire drn_empty;

  output wire n_rs_en;
  input wire n_rs_gnt;
  output wire [COPY_W-1:0] n_rs_copy;
  output wire [RZF_BROW_W-1:0] n_rs_row;
  input wire [ML_W-1:0] n_rs_ml;
  input wire [ML_W-1:0] n_rs_ca;

  output wire n_rd_en;
  input wire n_rd_gnt;
  output wire [COPY_W-1:0] n_rd_bank;
  output wire [RZF_O_ADDR_W-1:0] n_rd_addr;
  input wire [WORD_W-1:0] n_rd_data;

  output wire nw_valid;
  input wire nw_ready;
  output wire nw_kind;
  output wire [RZF_HEAD_W-1:0] nw_head;
  output wire [RZF_POS_W-1:0] nw_row;
  output wire [BEAT_W-1:0] nw_beat;
  output wire nw_last;
  output wire nw_eod;
  output wire [ROWS_W-1:0] nw_rows;
  output wire [DATA_W-1:0] nw_data;
  output wire nw_drop;
  input wire wr_redrain;
  input wire wr_drain_taken;
  input wire wr_held;
  output wire nrm_redrain_fatal;
  output wire nrm_chk_redrain;

  output wire nrm_nan;
  output wire nrm_overflow;
  output wire [ROWS_W-1:0] nrm_masked;

  output wire ls_mismatch;
  input wire ls_selftest;
  input wire ls_inject_cmp;
  input wire ls_inject_shadow;

  generate
    if (RZF_HAS_SAFETY == 0) begin : g_single
      assign nw_drop = 1'b0;
      assign ls_mismatch = 1'b0;
      assign nrm_redrain_fatal = 1'b0;
      assign nrm_chk_redrain = 1'b0;

      // Test inputs of an absent pair, and wr_redrain, which only a pair
      // acts on. Without the safety layer there is no C or A to check.
      /* verilator lint_off UNUSEDSIGNAL */
      wire ls_unused = ls_selftest | ls_inject_cmp | ls_inject_shadow | wr_redrain | wr_drain_taken | wr_held;
      wire chk_unused;
      /* verilator lint_on UNUSEDSIGNAL */

      rzf_norm #(
          .CHECK(0)
      ) u_main (
          .clk         (clk),
          .rst_n       (rst_n),
          .job_desc    (job_desc),
          .job_start   (job_start),
          .eng_clear   (eng_clear),
          .ls_flush    (1'b0),
          .drn_valid   (drn_valid),
          .drn_ready   (drn_ready),
          .drn_bank    (drn_bank),
          .drn_sub     (drn_sub),
          .drn_head    (drn_head),
          .drn_row_pos (drn_row_pos),
          .drn_rows    (drn_rows),
          .drn_empty   (drn_empty),
          .n_rs_en     (n_rs_en),
          .n_rs_gnt    (n_rs_gnt),
          .n_rs_copy   (n_rs_copy),
          .n_rs_row    (n_rs_row),
          .n_rs_ml     (n_rs_ml),
          .n_rs_ca     (n_rs_ca),
          .n_rd_en     (n_rd_en),
          .n_rd_gnt    (n_rd_gnt),
          .n_rd_bank   (n_rd_bank),
          .n_rd_addr   (n_rd_addr),
          .n_rd_data   (n_rd_data),
          .nw_valid    (nw_valid),
          .nw_ready    (nw_ready),
          .nw_kind     (nw_kind),
          .nw_head     (nw_head),
          .nw_row      (nw_row),
          .nw_beat     (nw_beat),
          .nw_last     (nw_last),
          .nw_eod      (nw_eod),
          .nw_rows     (nw_rows),
          .nw_data     (nw_data),
          .nrm_nan     (nrm_nan),
          .nrm_overflow(nrm_overflow),
          .nrm_masked  (nrm_masked),
          .nrm_chk_fail(chk_unused),
          /* verilator lint_off PINCONNECTEMPTY */
          .nrm_rd_first()
          /* verilator lint_on PINCONNECTEMPTY */
      );

    end else begin : g_pair
      localparam LAG = RZF_LS_DELAY + RZF_LS_CMP_LAT;
      localparam LOG_DEPTH = 16;
      localparam LOG_W = 4;
      localparam QUEUE_DEPTH = 8;
      localparam QUEUE_W = 3;
      localparam ENTRY_W = NW_W + STATUS_W;
      localparam SETTLE_W = 2;
      localparam [SETTLE_W-1:0] SETTLE = LAG - 1;
      localparam [1:0] REDRAIN_LAST = 2'd2;
      localparam WALK_W = 8;
      localparam [WALK_W-1:0] WALK_LAST = RZF_LS_ST_CYCLES - 1;
      localparam IN_W = WORD_W + RZF_DESC_W + 4 + CMD_W + 1 + 2 * ML_W + 2;
      localparam OUT_W = 1 + 1 + COPY_W + RZF_BROW_W + 1 + COPY_W + RZF_O_ADDR_W + 1 + NW_W + STATUS_W + 1;

      wire ls_raw;
      wire mn_chk_fail;

      // Recovery, after a mismatch of the pair or on wr_redrain from the
      // write DMA. It ends once the comparator has stayed low for LAG - 1
      // cycles, which covers the outputs from before the flush, the output
      // register, whose beat was compared, has handed it over, and the write
      // DMA holds no beat that it has neither compared nor discarded.
      reg rec_pending;
      reg [SETTLE_W-1:0] rec_settle;
      reg out_valid_q;
      reg drop_q;
      reg rec_reported;
      wire rec_cause = ls_raw | wr_redrain | mn_chk_fail;

      wire rec_busy = rec_pending | rec_cause;
      wire rec_go = rec_pending & ~rec_cause & (rec_settle == {SETTLE_W{1'b0}}) & ~out_valid_q & ~wr_held;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_pending <= 1'b0;
          rec_settle <= {SETTLE_W{1'b0}};
          drop_q <= 1'b0;
          rec_reported <= 1'b0;
        end else begin
          rec_pending  <= rec_cause | (rec_pending & ~rec_go);
          rec_reported <= (rec_reported | ls_raw) & ~rec_go;
          if (rec_cause) begin
            rec_settle <= SETTLE;
          end else if (rec_settle != {SETTLE_W{1'b0}}) begin
            rec_settle <= rec_settle - 1'b1;
          end
          drop_q <= rec_go;
        end
      end

      // Self-test walk of our comparator, which ignores further pulses while
      // it runs. Its mismatches start a recovery like any other, because no
      // beat can pass the comparator meanwhile. A recovery counts as a
      // re-drain only when our own mismatch outside the walk or a failing
      // drain check joined it. The write DMA counts the recoveries that its
      // own mismatches start, in the cycle of the mismatch.
      reg [WALK_W-1:0] walk_count;
      reg rec_uncounted;
      wire walk_live = walk_count != {WALK_W{1'b0}};
      wire rec_other = mn_chk_fail | (ls_raw & ~walk_live);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          walk_count <= {WALK_W{1'b0}};
          rec_uncounted <= 1'b1;
        end else begin
          if (ls_selftest && !walk_live) begin
            walk_count <= {{(WALK_W - 1) {1'b0}}, 1'b1};
          end else if (walk_count == WALK_LAST) begin
            walk_count <= {WALK_W{1'b0}};
          end else if (walk_live) begin
            walk_count <= walk_count + 1'b1;
          end
          rec_uncounted <= rec_go | (rec_uncounted & ~rec_other);
        end
      end

      // A failing drain check is an output-check event of its own
      reg chk_redrain_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          chk_redrain_q <= 1'b0;
        end else begin
          chk_redrain_q <= mn_chk_fail;
        end
      end

      assign nrm_chk_redrain = chk_redrain_q;
      assign nw_drop = drop_q;
      // A recovery on wr_redrain alone is the write DMA's to report. In the
      // walk window the fault manager reads the comparator's own level, which
      // a recovery started earlier must not hide.
      assign ls_mismatch = walk_live ? ls_raw : ls_raw & ~rec_reported;

      // Drain log. A drain stays until its last beat has passed the write
      // DMA's comparison, because a mismatch there loses every beat that has
      // not passed it.
      reg [CMD_W-1:0] log_mem[0:LOG_DEPTH-1];
      reg [LOG_W:0] log_head;
      reg [LOG_W:0] log_tail;
      reg [LOG_W:0] log_issue;

      wire [LOG_W:0] log_used = log_tail - log_head;
      wire log_room = log_used < LOG_DEPTH;
      wire log_replay = log_issue != log_tail;
      wire [CMD_W-1:0] log_cmd = log_mem[log_issue[LOG_W-1:0]];
      wire [CMD_W-1:0] seq_cmd = {drn_bank, drn_sub, drn_head, drn_row_pos, drn_rows, drn_empty};

      wire mn_drn_valid = ~rec_busy & (log_replay | (drn_valid & log_room));
      wire mn_drn_ready;
      wire [CMD_W-1:0] mn_cmd = log_replay ? log_cmd : seq_cmd;
      wire mn_drn_fire = mn_drn_valid & mn_drn_ready;
      wire log_push = mn_drn_fire & ~log_replay;

      assign drn_ready = ~rec_busy & ~log_replay & log_room & mn_drn_ready;

      wire [COPY_W-1:0] mn_drn_bank;
      wire [RZF_SUB_W-1:0] mn_drn_sub;
      wire [RZF_HEAD_W-1:0] mn_drn_head;
      wire [RZF_POS_W-1:0] mn_drn_row_pos;
      wire [ROWS_W-1:0] mn_drn_rows;
      wire mn_drn_empty;

      assign {mn_drn_bank, mn_drn_sub, mn_drn_head, mn_drn_row_pos, mn_drn_rows, mn_drn_empty} = mn_cmd;

      wire out_fire = out_valid_q & nw_ready;
      wire out_last = out_fire & nw_eod;

      // Status goes out with the first hand-over of a drain's last beat only.
      // A wr_redrain can discard that beat in the write DMA after the status
      // went out, and the drain's second hand-over must not count it again.
      reg [LOG_W:0] log_out;
      reg [LOG_W:0] log_status;
      wire status_new = out_last & (log_out == log_status);
      wire log_retire = wr_drain_taken & (log_used != {(LOG_W + 1) {1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          log_head   <= {(LOG_W + 1) {1'b0}};
          log_tail   <= {(LOG_W + 1) {1'b0}};
          log_issue  <= {(LOG_W + 1) {1'b0}};
          log_out    <= {(LOG_W + 1) {1'b0}};
          log_status <= {(LOG_W + 1) {1'b0}};
        end else if (eng_clear) begin
          log_head   <= {(LOG_W + 1) {1'b0}};
          log_tail   <= {(LOG_W + 1) {1'b0}};
          log_issue  <= {(LOG_W + 1) {1'b0}};
          log_out    <= {(LOG_W + 1) {1'b0}};
          log_status <= {(LOG_W + 1) {1'b0}};
        end else begin
          if (rec_go) begin
            log_out <= log_head + {{LOG_W{1'b0}}, log_retire};
          end else if (out_last) begin
            log_out <= log_out + 1'b1;
          end
          if (status_new) begin
            log_status <= log_status + 1'b1;
          end
          if (log_retire) begin
            log_head <= log_head + 1'b1;
          end
          if (log_push) begin
            log_tail <= log_tail + 1'b1;
          end
          if (rec_go) begin
            log_issue <= log_head + {{LOG_W{1'b0}}, log_retire};
          end else if (mn_drn_fire) begin
            log_issue <= log_issue + 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (log_push) begin
          log_mem[log_tail[LOG_W-1:0]] <= seq_cmd;
        end
      end

      // Re-drains of the oldest drain in the log; the third is fatal
      reg [1:0] redrain_count;
      reg redrain_fatal_q;
      wire redrain = rec_go & (log_used != {(LOG_W + 1) {1'b0}}) & ~rec_uncounted;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          redrain_count   <= 2'd0;
          redrain_fatal_q <= 1'b0;
        end else if (eng_clear) begin
          redrain_count   <= 2'd0;
          redrain_fatal_q <= 1'b0;
        end else begin
          redrain_fatal_q <= redrain & (redrain_count == REDRAIN_LAST);
          if (log_retire) begin
            redrain_count <= 2'd0;
          end else if (redrain && redrain_count != REDRAIN_LAST) begin
            redrain_count <= redrain_count + 2'd1;
          end
        end
      end

      assign nrm_redrain_fatal = redrain_fatal_q;

      // Main copy
      wire mn_nw_valid;
      wire mn_nw_ready;
      wire [NW_W-1:0] mn_nw;
      wire mn_nrm_nan;
      wire mn_nrm_overflow;
      wire [ROWS_W-1:0] mn_nrm_masked;

      rzf_norm u_main (
          .clk         (clk),
          .rst_n       (rst_n),
          .job_desc    (job_desc),
          .job_start   (job_start),
          .eng_clear   (eng_clear),
          .ls_flush    (rec_busy),
          .drn_valid   (mn_drn_valid),
          .drn_ready   (mn_drn_ready),
          .drn_bank    (mn_drn_bank),
          .drn_sub     (mn_drn_sub),
          .drn_head    (mn_drn_head),
          .drn_row_pos (mn_drn_row_pos),
          .drn_rows    (mn_drn_rows),
          .drn_empty   (mn_drn_empty),
          .n_rs_en     (n_rs_en),
          .n_rs_gnt    (n_rs_gnt),
          .n_rs_copy   (n_rs_copy),
          .n_rs_row    (n_rs_row),
          .n_rs_ml     (n_rs_ml),
          .n_rs_ca     (n_rs_ca),
          .n_rd_en     (n_rd_en),
          .n_rd_gnt    (n_rd_gnt),
          .n_rd_bank   (n_rd_bank),
          .n_rd_addr   (n_rd_addr),
          .n_rd_data   (n_rd_data),
          .nw_valid    (mn_nw_valid),
          .nw_ready    (mn_nw_ready),
          .nw_kind     (mn_nw[NW_W-1]),
          .nw_head     (mn_nw[NW_W-2-:RZF_HEAD_W]),
          .nw_row      (mn_nw[NW_W-2-RZF_HEAD_W-:RZF_POS_W]),
          .nw_beat     (mn_nw[DATA_W+ROWS_W+2+:BEAT_W]),
          .nw_last     (mn_nw[DATA_W+ROWS_W+1]),
          .nw_eod      (mn_nw[DATA_W+ROWS_W]),
          .nw_rows     (mn_nw[DATA_W+:ROWS_W]),
          .nw_data     (mn_nw[DATA_W-1:0]),
          .nrm_nan     (mn_nrm_nan),
          .nrm_overflow(mn_nrm_overflow),
          .nrm_masked  (mn_nrm_masked),
          .nrm_chk_fail(mn_chk_fail),
          /* verilator lint_off PINCONNECTEMPTY */
          .nrm_rd_first()
          /* verilator lint_on PINCONNECTEMPTY */
      );

      // Beat queue. A beat enters a staging register first, where the drain's
      // status pulse of the next cycle joins its last beat.
      wire mn_nw_fire = mn_nw_valid & mn_nw_ready;
      reg stage_valid;
      reg [NW_W-1:0] stage_nw;
      reg [ENTRY_W-1:0] queue_mem[0:QUEUE_DEPTH-1];
      reg [QUEUE_W:0] queue_wr;
      reg [QUEUE_W:0] queue_rd;
      reg [QUEUE_W:0] queue_passed;
      reg [LAG:0] queue_age;
      reg queue_ready_q;
      reg [ENTRY_W-1:0] out_entry;

      // A beat has passed when ls_raw is low LAG cycles after the cycle that
      // follows its departure, which is the one that shows a drain's status
      wire pass_now = queue_age[LAG] & ~ls_raw;
      wire out_free = ~out_valid_q | nw_ready;
      wire queue_pop = out_free & ~rec_busy & ((queue_passed != {(QUEUE_W + 1) {1'b0}}) | pass_now);
      wire [QUEUE_W:0] queue_used = queue_wr - queue_rd;
      wire [QUEUE_W+1:0] occupancy_next = {1'b0, queue_used} + {{(QUEUE_W + 1) {1'b0}}, stage_valid}
          + {{(QUEUE_W + 1) {1'b0}}, mn_nw_fire} - {{(QUEUE_W + 1) {1'b0}}, queue_pop};
      wire [STATUS_W-1:0] mn_status = {mn_nrm_nan, mn_nrm_overflow, mn_nrm_masked};

      assign mn_nw_ready = queue_ready_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_valid <= 1'b0;
          queue_wr <= {(QUEUE_W + 1) {1'b0}};
          queue_rd <= {(QUEUE_W + 1) {1'b0}};
          queue_passed <= {(QUEUE_W + 1) {1'b0}};
          queue_age <= {(LAG + 1) {1'b0}};
          queue_ready_q <= 1'b0;
        end else if (rec_busy | eng_clear) begin
          stage_valid <= 1'b0;
          queue_wr <= {(QUEUE_W + 1) {1'b0}};
          queue_rd <= {(QUEUE_W + 1) {1'b0}};
          queue_passed <= {(QUEUE_W + 1) {1'b0}};
          queue_age <= {(LAG + 1) {1'b0}};
          queue_ready_q <= 1'b1;
        end else begin
          stage_valid <= mn_nw_fire;
          if (stage_valid) begin
            queue_wr <= queue_wr + 1'b1;
          end
          if (queue_pop) begin
            queue_rd <= queue_rd + 1'b1;
          end
          queue_passed <= queue_passed + {{QUEUE_W{1'b0}}, pass_now} - {{QUEUE_W{1'b0}}, queue_pop};
          queue_age <= {queue_age[LAG-1:0], mn_nw_fire};
          queue_ready_q <= occupancy_next < QUEUE_DEPTH;
        end
      end

      always @(posedge clk) begin
        if (mn_nw_fire) begin
          stage_nw <= mn_nw;
        end
        if (stage_valid) begin
          queue_mem[queue_wr[QUEUE_W-1:0]] <= {stage_nw, mn_status};
        end
      end

      // Output register and status, which is pulsed once the drain's last beat
      // is taken
      reg out_nan_q;
      reg out_overflow_q;
      reg [ROWS_W-1:0] out_masked_q;
      wire out_nan = out_entry[STATUS_W-1];
      wire out_overflow = out_entry[STATUS_W-2];
      wire [ROWS_W-1:0] out_masked = out_entry[ROWS_W-1:0];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_valid_q <= 1'b0;
          out_nan_q <= 1'b0;
          out_overflow_q <= 1'b0;
          out_masked_q <= {ROWS_W{1'b0}};
        end else if (eng_clear) begin
          out_valid_q <= 1'b0;
          out_nan_q <= 1'b0;
          out_overflow_q <= 1'b0;
          out_masked_q <= {ROWS_W{1'b0}};
        end else begin
          if (out_free) begin
            out_valid_q <= queue_pop;
          end
          out_nan_q <= status_new & out_nan;
          out_overflow_q <= status_new & out_overflow;
          out_masked_q <= status_new ? out_masked : {ROWS_W{1'b0}};
        end
      end

      always @(posedge clk) begin
        if (queue_pop) begin
          out_entry <= queue_mem[queue_rd[QUEUE_W-1:0]];
        end
      end

      assign nw_valid = out_valid_q;
      assign {nw_kind, nw_head, nw_row, nw_beat, nw_last, nw_eod, nw_rows, nw_data} =
          out_entry[ENTRY_W-1:STATUS_W];
      assign nrm_nan = out_nan_q;
      assign nrm_overflow = out_overflow_q;
      assign nrm_masked = out_masked_q;

      // Shadow inputs, drain read data first
      wire [IN_W-1:0] ls_in_main = {
        n_rd_data,
        job_desc,
        job_start,
        eng_clear,
        rec_busy,
        mn_drn_valid,
        mn_cmd,
        n_rs_gnt,
        n_rs_ml,
        n_rs_ca,
        n_rd_gnt,
        mn_nw_ready
      };
      wire [IN_W-1:0] ls_in_delayed;

      rzf_ls_delay #(
          .WIDTH(IN_W),
          .DEPTH(RZF_LS_DELAY)
      ) u_in_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (ls_in_main),
          .delay_out(ls_in_delayed)
      );

      wire [WORD_W-1:0] sh_rd_data;
      wire [RZF_DESC_W-1:0] sh_job_desc;
      wire sh_job_start;
      wire sh_eng_clear;
      wire sh_flush;
      wire sh_drn_valid;
      wire [COPY_W-1:0] sh_drn_bank;
      wire [RZF_SUB_W-1:0] sh_drn_sub;
      wire [RZF_HEAD_W-1:0] sh_drn_head;
      wire [RZF_POS_W-1:0] sh_drn_row_pos;
      wire [ROWS_W-1:0] sh_drn_rows;
      wire sh_drn_empty;
      wire sh_rs_gnt;
      wire [ML_W-1:0] sh_rs_ml;
      wire [ML_W-1:0] sh_rs_ca;
      wire sh_rd_gnt;
      wire sh_nw_ready;

      assign {
        sh_rd_data,
        sh_job_desc,
        sh_job_start,
        sh_eng_clear,
        sh_flush,
        sh_drn_valid,
        sh_drn_bank,
        sh_drn_sub,
        sh_drn_head,
        sh_drn_row_pos,
        sh_drn_rows,
        sh_drn_empty,
        sh_rs_gnt,
        sh_rs_ml,
        sh_rs_ca,
        sh_rd_gnt,
        sh_nw_ready
      } = ls_in_delayed;

      // The shadow leaves reset as many cycles late as its inputs, and the
      // comparator starts once both sides show the state after reset
      wire sh_rst_n;
      wire ls_cmp_enable;

      rzf_reset_sync #(
          .STAGES(RZF_LS_DELAY)
      ) u_shadow_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .sync_rst_n(sh_rst_n)
      );

      rzf_ls_delay #(
          .WIDTH(1),
          .DEPTH(RZF_LS_DELAY)
      ) u_enable_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (1'b1),
          .delay_out(ls_cmp_enable)
      );

      // Shadow copy
      wire sh_drn_ready;
      wire sh_rs_en;
      wire [COPY_W-1:0] sh_rs_copy;
      wire [RZF_BROW_W-1:0] sh_rs_row;
      wire sh_rd_en;
      wire [COPY_W-1:0] sh_rd_bank;
      wire [RZF_O_ADDR_W-1:0] sh_rd_addr;
      wire sh_nw_valid;
      wire [NW_W-1:0] sh_nw;
      wire sh_nrm_nan;
      wire sh_nrm_overflow;
      wire [ROWS_W-1:0] sh_nrm_masked;
      wire sh_chk_fail;

      rzf_norm u_shadow (
          .clk         (clk),
          .rst_n       (sh_rst_n),
          .job_desc    (sh_job_desc),
          .job_start   (sh_job_start),
          .eng_clear   (sh_eng_clear),
          .ls_flush    (sh_flush),
          .drn_valid   (sh_drn_valid),
          .drn_ready   (sh_drn_ready),
          .drn_bank    (sh_drn_bank),
          .drn_sub     (sh_drn_sub),
          .drn_head    (sh_drn_head),
          .drn_row_pos (sh_drn_row_pos),
          .drn_rows    (sh_drn_rows),
          .drn_empty   (sh_drn_empty),
          .n_rs_en     (sh_rs_en),
          .n_rs_gnt    (sh_rs_gnt),
          .n_rs_copy   (sh_rs_copy),
          .n_rs_row    (sh_rs_row),
          .n_rs_ml     (sh_rs_ml),
          .n_rs_ca     (sh_rs_ca),
          .n_rd_en     (sh_rd_en),
          .n_rd_gnt    (sh_rd_gnt),
          .n_rd_bank   (sh_rd_bank),
          .n_rd_addr   (sh_rd_addr),
          .n_rd_data   (sh_rd_data),
          .nw_valid    (sh_nw_valid),
          .nw_ready    (sh_nw_ready),
          .nw_kind     (sh_nw[NW_W-1]),
          .nw_head     (sh_nw[NW_W-2-:RZF_HEAD_W]),
          .nw_row      (sh_nw[NW_W-2-RZF_HEAD_W-:RZF_POS_W]),
          .nw_beat     (sh_nw[DATA_W+ROWS_W+2+:BEAT_W]),
          .nw_last     (sh_nw[DATA_W+ROWS_W+1]),
          .nw_eod      (sh_nw[DATA_W+ROWS_W]),
          .nw_rows     (sh_nw[DATA_W+:ROWS_W]),
          .nw_data     (sh_nw[DATA_W-1:0]),
          .nrm_nan     (sh_nrm_nan),
          .nrm_overflow(sh_nrm_overflow),
          .nrm_masked  (sh_nrm_masked),
          .nrm_chk_fail(sh_chk_fail),
          /* verilator lint_off PINCONNECTEMPTY */
          .nrm_rd_first()
          /* verilator lint_on PINCONNECTEMPTY */
      );

      // Shadow injection. The flip goes into the data of the next beat that
      // the shadow offers, on the compared side. A flip of an input element
      // can vanish, because the normalization flushes or ignores zero,
      // subnormal, masked and NaN elements. We hold it until that beat, or
      // until a clear reaches the shadow, and keep it through a flush.
      reg sh_inject_hold;
      wire sh_inject = ls_inject_shadow | sh_inject_hold;
      wire sh_inject_now = sh_inject & sh_nw_valid;
      wire [NW_W-1:0] sh_nw_compared = sh_nw ^ ({{(NW_W - 1) {1'b0}}, sh_inject_now} << INJECT_BIT);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sh_inject_hold <= 1'b0;
        end else begin
          sh_inject_hold <= sh_inject & ~sh_nw_valid & ~sh_eng_clear;
        end
      end

      // Compared outputs
      wire [OUT_W-1:0] ls_out_main = {
        mn_drn_ready,
        n_rs_en,
        {COPY_W + RZF_BROW_W{n_rs_en}} & {n_rs_copy, n_rs_row},
        n_rd_en,
        {COPY_W + RZF_O_ADDR_W{n_rd_en}} & {n_rd_bank, n_rd_addr},
        mn_nw_valid,
        {NW_W{mn_nw_valid}} & mn_nw,
        mn_status,
        mn_chk_fail
      };
      wire [OUT_W-1:0] ls_out_shadow = {
        sh_drn_ready,
        sh_rs_en,
        {COPY_W + RZF_BROW_W{sh_rs_en}} & {sh_rs_copy, sh_rs_row},
        sh_rd_en,
        {COPY_W + RZF_O_ADDR_W{sh_rd_en}} & {sh_rd_bank, sh_rd_addr},
        sh_nw_valid,
        {NW_W{sh_nw_valid}} & sh_nw_compared,
        sh_nrm_nan,
        sh_nrm_overflow,
        sh_nrm_masked,
        sh_chk_fail
      };
      wire [OUT_W-1:0] ls_out_delayed;

      rzf_ls_delay #(
          .WIDTH(OUT_W),
          .DEPTH(RZF_LS_DELAY)
      ) u_out_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (ls_out_main),
          .delay_out(ls_out_delayed)
      );

      rzf_ls_cmp #(
          .WIDTH(OUT_W)
      ) u_cmp (
          .clk          (clk),
          .rst_n        (rst_n),
          .cmp_enable   (ls_cmp_enable),
          .cmp_main     (ls_out_delayed),
          .cmp_shadow   (ls_out_shadow),
          .ls_selftest  (ls_selftest),
          .ls_inject_cmp(ls_inject_cmp),
          .ls_mismatch  (ls_raw)
      );
    end
  endgenerate

endmodule
