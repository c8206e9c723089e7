// Commit controller. Every slice the sequencer issues keeps its whole command
// at its tag until it commits, and the oldest entry commits once its output
// and score checks have passed and no error is pending. Commits release K/V
// slots and Q buffers at the last slice of their tile or block, and drain
// banks are released when the write DMA answers the last drain of a block.
// A flush returns every uncommitted entry to not issued so the replay unit
// can issue it again from the queue. A reload of the sequencer pair drops
// every entry and drain instead, as the sequencer issues them again itself.
module rzf_commit #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    job_desc,
    job_start,
    eng_clear,
    cfg_deadline_margin,
    err_pending,
    slc_valid,
    slc_ready,
    slc_cmd,
    slc_entry,
    slc_tile_end,
    slc_block_end,
    oa_done,
    oa_done_tag,
    oa_done_fail,
    sa_chk_valid,
    sa_chk_tag,
    sa_chk_fail,
    flt_flush,
    rld_pulse,
    drn_valid,
    drn_ready,
    drn_bank,
    drn_block_last,
    wr_drain_done,
    rec_flip,
    rec_rd_idx,
    rec_rd_data,
    cmt_valid,
    cmt_tag,
    cmt_sub,
    cmt_entry,
    cmt_last,
    cmt_wrbank,
    cmt_slot_release,
    cmt_slot,
    cmt_q_release,
    cmt_qbuf,
    cmt_bank_release,
    cmt_bank,
    cmt_drain_room,
    cmt_drains_idle,
    cmt_halted,
    cmt_timeout,
    cmt_uncorrectable,
    cmt_rec_corrected,
    cmt_head_valid,
    cmt_head_slot,
    cmt_head_qbuf,
    cmt_replay_valid,
    cmt_replay_cmd,
    cmt_replay_entry,
    cmt_replay_tile_end,
    cmt_replay_block_end
);
  // Shared constants, each module uses a few of them
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_prim.vh"
  `include "rzf_seq.vh"
  `include "rzf_commit.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  // Only d is needed here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RZF_DESC_W-1:0] job_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire job_start;
  input wire eng_clear;
  input wire [31:0] cfg_deadline_margin;
  input wire err_pending;
  input wire slc_valid;
  input wire slc_ready;
  input wire [RZF_CMD_W-1:0] slc_cmd;
  input wire [CMT_ENTRY_W-1:0] slc_entry;
  input wire slc_tile_end;
  input wire slc_block_end;
  input wire oa_done;
  input wire [RZF_TAG_W-1:0] oa_done_tag;
  input wire oa_done_fail;
  // Check reports exist only with the safety layer
  /* verilator lint_off UNUSEDSIGNAL */
  input wire sa_chk_valid;
  input wire [RZF_TAG_W-1:0] sa_chk_tag;
  input wire sa_chk_fail;
  input wire flt_flush;
  input wire rld_pulse;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire drn_valid;
  input wire drn_ready;
  input wire [RZF_O_BANK_W-1:0] drn_bank;
  input wire drn_block_last;
  input wire wr_drain_done;
  input wire [CMT_REC_WORDS*SECDED_CODE_BITS-1:0] rec_flip;
  input wire [CMT_REC_IDX_W-1:0] rec_rd_idx;
  output wire [SECDED_DATA_BITS-1:0] rec_rd_data;
  output reg cmt_valid;
  output reg [RZF_TAG_W-1:0] cmt_tag;
  output reg [RZF_SUB_W-1:0] cmt_sub;
  output reg [CMT_ENTRY_W-1:0] cmt_entry;
  output reg cmt_last;
  output reg [RZF_O_BANK_W-1:0] cmt_wrbank;
  output reg cmt_slot_release;
  output reg [RZF_SLOT_W-1:0] cmt_slot;
  output reg cmt_q_release;
  output reg cmt_qbuf;
  output reg cmt_bank_release;
  output reg [RZF_O_BANK_W-1:0] cmt_bank;
  output reg cmt_drain_room;
  output reg cmt_drains_idle;
  output reg cmt_halted;
  output reg cmt_timeout;
  output wire cmt_uncorrectable;
  output wire cmt_rec_corrected;
  output wire cmt_head_valid;
  output wire [RZF_SLOT_W-1:0] cmt_head_slot;
  output wire cmt_head_qbuf;
  output wire cmt_replay_valid;
  output wire [RZF_CMD_W-1:0] cmt_replay_cmd;
  output wire [CMT_ENTRY_W-1:0] cmt_replay_entry;
  output wire cmt_replay_tile_end;
  output wire cmt_replay_block_end;

  localparam TAGS = 1 << RZF_TAG_W;
  localparam [32:0] BUDGET_MAX = (1 << CMT_BUDGET_W) - 1;
  localparam [CMT_DRAIN_IDX_W:0] DRAIN_DEPTH = CMT_DRAIN_DEPTH;
  localparam SAFETY = RZF_HAS_SAFETY != 0;

  // Slice queue, indexed by tag. An entry lives from the first issue of its
  // slice to the commit; a flush clears its issue, completion and check flags.
  reg [TAGS-1:0] queue_valid;
  reg [TAGS-1:0] queue_issued;
  reg [TAGS-1:0] queue_done;
  reg [TAGS-1:0] queue_checked;
  reg [RZF_CMD_W-1:0] queue_cmd[0:TAGS-1];
  reg [CMT_ENTRY_W-1:0] queue_entry[0:TAGS-1];
  reg [TAGS-1:0] queue_tile_end;
  reg [TAGS-1:0] queue_block_end;
  reg [CMT_TIME_W-1:0] queue_deadline[0:TAGS-1];

  // Oldest uncommitted tag, next tag to issue, next tag of a new slice
  reg [RZF_TAG_W-1:0] commit_head;
  reg [RZF_TAG_W-1:0] commit_tail;
  reg [RZF_TAG_W-1:0] commit_end;
  reg [CMT_COUNT_W-1:0] commit_count;
  reg [RZF_KV_SLOTS-1:0] commit_slots;
  reg [RZF_Q_BUFS-1:0] commit_qbufs;
  reg [CMT_TIME_W-1:0] commit_now;
  reg [CMT_PERIOD_W-1:0] commit_period;
  reg [CMT_TIME_W-1:0] commit_budget;
  reg commit_late;

  // Drain queue
  reg [RZF_O_BANK_W-1:0] drain_bank_q[0:CMT_DRAIN_DEPTH-1];
  reg [CMT_DRAIN_DEPTH-1:0] drain_last_q;
  reg [CMT_DRAIN_IDX_W:0] drain_wr;
  reg [CMT_DRAIN_IDX_W:0] drain_rd;

  wire rec_bad;

  integer i;

  // Slice fields at issue
  wire slc_fire = slc_valid && slc_ready;
  wire [RZF_TAG_W-1:0] slc_tag = slc_cmd[RZF_CMD_TAG_LSB+:RZF_TAG_W];
  wire [RZF_SLOT_W-1:0] slc_slot = slc_cmd[RZF_CMD_SLOT_LSB+:RZF_SLOT_W];
  wire slc_qbuf = slc_cmd[RZF_CMD_QBUF_BIT];
  wire slc_new = slc_fire && !queue_valid[slc_tag];
  wire flush = SAFETY && flt_flush;

  // Reports that count; a failing one never does
  wire oa_pass = oa_done && !oa_done_fail && queue_issued[oa_done_tag];
  wire sa_pass = SAFETY && sa_chk_valid && !sa_chk_fail && queue_issued[sa_chk_tag];

  // Head of the queue
  wire [RZF_CMD_W-1:0] head_cmd = queue_cmd[commit_head];
  wire [RZF_SLOT_W-1:0] head_slot = head_cmd[RZF_CMD_SLOT_LSB+:RZF_SLOT_W];
  wire head_qbuf = head_cmd[RZF_CMD_QBUF_BIT];
  wire [RZF_O_BANK_W-1:0] head_wrbank = head_cmd[RZF_CMD_WRBANK_LSB+:RZF_O_BANK_W];
  wire [CMT_TILE_W-1:0] head_tile = head_cmd[RZF_CMD_KEYBASE_LSB+$clog2(RZF_TILE_KEYS)+:CMT_TILE_W];
  wire head_valid = queue_valid[commit_head];
  wire head_issued = queue_issued[commit_head];
  wire head_complete = queue_done[commit_head] && (queue_checked[commit_head] || !SAFETY);
  wire [CMT_TIME_W-1:0] head_late = commit_now - queue_deadline[commit_head];
  wire head_expired = head_valid && head_issued && !head_complete && !head_late[CMT_TIME_W-1];
  wire commit_go = head_valid && head_issued && head_complete && !err_pending && !cmt_halted;
  wire timeout_go = head_expired && !cmt_halted && !commit_late;

  // Retained slots and Q buffers after this cycle
  wire [RZF_KV_SLOTS-1:0] slots_released = (commit_go && queue_tile_end[commit_head]) ?
      ({{(RZF_KV_SLOTS - 1) {1'b0}}, 1'b1} << head_slot) : {RZF_KV_SLOTS{1'b0}};
  wire [RZF_KV_SLOTS-1:0] slots_taken = slc_fire ?
      ({{(RZF_KV_SLOTS - 1) {1'b0}}, 1'b1} << slc_slot) : {RZF_KV_SLOTS{1'b0}};
  wire [RZF_Q_BUFS-1:0] qbufs_released = (commit_go && queue_block_end[commit_head]) ?
      ({{(RZF_Q_BUFS - 1) {1'b0}}, 1'b1} << head_qbuf) : {RZF_Q_BUFS{1'b0}};
  wire [RZF_Q_BUFS-1:0] qbufs_taken = slc_fire ?
      ({{(RZF_Q_BUFS - 1) {1'b0}}, 1'b1} << slc_qbuf) : {RZF_Q_BUFS{1'b0}};
  wire [RZF_KV_SLOTS-1:0] slots_next = (commit_slots & ~slots_released) | slots_taken;
  wire [RZF_Q_BUFS-1:0] qbufs_next = (commit_qbufs & ~qbufs_released) | qbufs_taken;
  wire [RZF_TAG_W-1:0] head_next = commit_go ? commit_head + 1'b1 : commit_head;
  wire [CMT_COUNT_W-1:0] count_next = commit_count + {{(CMT_COUNT_W - 1) {1'b0}}, slc_new} -
      {{(CMT_COUNT_W - 1) {1'b0}}, commit_go};

  // Deadline budget
  wire [RZF_D_W-3:0] desc_quads = job_desc[32*RZF_DW_FLAGS+RZF_DF_D_LSB+2+:RZF_DF_D_W-2];
  wire [CMT_PERIOD_W-1:0] desc_period = (desc_quads > CMT_MIN_PERIOD) ? desc_quads : CMT_MIN_PERIOD;
  wire [32:0] budget_sum = {1'b0, cfg_deadline_margin} + CMT_LAT_FIXED +
      ({{(33 - CMT_PERIOD_W) {1'b0}}, commit_period} << CMT_LAT_PERIODS_LOG);
  wire budget_saturate = budget_sum > BUDGET_MAX;

  // Drain queue
  wire drain_fire = drn_valid && drn_ready;
  wire drain_empty = drain_wr == drain_rd;
  wire drain_pop = wr_drain_done && !drain_empty;
  wire [CMT_DRAIN_IDX_W-1:0] drain_rd_idx = drain_rd[CMT_DRAIN_IDX_W-1:0];
  wire [CMT_DRAIN_IDX_W:0] drain_count_next = drain_wr + {{CMT_DRAIN_IDX_W{1'b0}}, drain_fire} -
      drain_rd - {{CMT_DRAIN_IDX_W{1'b0}}, drain_pop};

  // Queue state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_valid <= {TAGS{1'b0}};
      queue_issued <= {TAGS{1'b0}};
      queue_done <= {TAGS{1'b0}};
      queue_checked <= {TAGS{1'b0}};
      queue_tile_end <= {TAGS{1'b0}};
      queue_block_end <= {TAGS{1'b0}};
      for (i = 0; i < TAGS; i = i + 1) begin
        queue_cmd[i] <= {RZF_CMD_W{1'b0}};
        queue_entry[i] <= {CMT_ENTRY_W{1'b0}};
        queue_deadline[i] <= {CMT_TIME_W{1'b0}};
      end
      commit_head  <= {RZF_TAG_W{1'b0}};
      commit_tail  <= {RZF_TAG_W{1'b0}};
      commit_end   <= {RZF_TAG_W{1'b0}};
      commit_count <= {CMT_COUNT_W{1'b0}};
      commit_slots <= {RZF_KV_SLOTS{1'b0}};
      commit_qbufs <= {RZF_Q_BUFS{1'b0}};
    end else if (eng_clear) begin
      queue_valid <= {TAGS{1'b0}};
      queue_issued <= {TAGS{1'b0}};
      queue_done <= {TAGS{1'b0}};
      queue_checked <= {TAGS{1'b0}};
      queue_tile_end <= {TAGS{1'b0}};
      queue_block_end <= {TAGS{1'b0}};
      for (i = 0; i < TAGS; i = i + 1) begin
        queue_cmd[i] <= {RZF_CMD_W{1'b0}};
        queue_entry[i] <= {CMT_ENTRY_W{1'b0}};
        queue_deadline[i] <= {CMT_TIME_W{1'b0}};
      end
      commit_head  <= {RZF_TAG_W{1'b0}};
      commit_tail  <= {RZF_TAG_W{1'b0}};
      commit_end   <= {RZF_TAG_W{1'b0}};
      commit_count <= {CMT_COUNT_W{1'b0}};
      commit_slots <= {RZF_KV_SLOTS{1'b0}};
      commit_qbufs <= {RZF_Q_BUFS{1'b0}};
    end else if (rld_pulse) begin
      queue_valid <= {TAGS{1'b0}};
      queue_issued <= {TAGS{1'b0}};
      queue_done <= {TAGS{1'b0}};
      queue_checked <= {TAGS{1'b0}};
      commit_head <= {RZF_TAG_W{1'b0}};
      commit_tail <= {RZF_TAG_W{1'b0}};
      commit_end <= {RZF_TAG_W{1'b0}};
      commit_count <= {CMT_COUNT_W{1'b0}};
      commit_slots <= {RZF_KV_SLOTS{1'b0}};
      commit_qbufs <= {RZF_Q_BUFS{1'b0}};
    end else if (job_start) begin
      // Anything left by a job that timed out or failed is dropped
      queue_valid   <= {TAGS{1'b0}};
      queue_issued  <= {TAGS{1'b0}};
      queue_done    <= {TAGS{1'b0}};
      queue_checked <= {TAGS{1'b0}};
      commit_head   <= commit_end;
      commit_tail   <= commit_end;
      commit_count  <= {CMT_COUNT_W{1'b0}};
      commit_slots  <= {RZF_KV_SLOTS{1'b0}};
      commit_qbufs  <= {RZF_Q_BUFS{1'b0}};
    end else begin
      if (commit_go) begin
        queue_valid[commit_head]  <= 1'b0;
        queue_issued[commit_head] <= 1'b0;
      end
      if (oa_pass) begin
        queue_done[oa_done_tag] <= 1'b1;
      end
      if (sa_pass) begin
        queue_checked[sa_chk_tag] <= 1'b1;
      end

      // A replayed slice comes back on this handshake with its stored command
      if (slc_fire) begin
        queue_valid[slc_tag] <= 1'b1;
        queue_issued[slc_tag] <= 1'b1;
        queue_done[slc_tag] <= 1'b0;
        queue_checked[slc_tag] <= 1'b0;
        queue_cmd[slc_tag] <= slc_cmd;
        queue_entry[slc_tag] <= slc_entry;
        queue_tile_end[slc_tag] <= slc_tile_end;
        queue_block_end[slc_tag] <= slc_block_end;
        queue_deadline[slc_tag] <= commit_now + commit_budget;
        commit_tail <= slc_tag + 1'b1;
      end
      if (slc_new) begin
        commit_end <= slc_tag + 1'b1;
      end

      // Flush: keep the commands, forget the issues
      if (flush) begin
        queue_issued  <= {TAGS{1'b0}};
        queue_done    <= {TAGS{1'b0}};
        queue_checked <= {TAGS{1'b0}};
        commit_tail   <= head_next;
      end

      commit_head  <= head_next;
      commit_count <= count_next;
      commit_slots <= slots_next;
      commit_qbufs <= qbufs_next;
    end
  end

  // Commit outputs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_valid <= 1'b0;
      cmt_tag <= {RZF_TAG_W{1'b0}};
      cmt_sub <= {RZF_SUB_W{1'b0}};
      cmt_entry <= {CMT_ENTRY_W{1'b0}};
      cmt_last <= 1'b0;
      cmt_wrbank <= {RZF_O_BANK_W{1'b0}};
      cmt_slot_release <= 1'b0;
      cmt_slot <= {RZF_SLOT_W{1'b0}};
      cmt_q_release <= 1'b0;
      cmt_qbuf <= 1'b0;
    end else if (eng_clear || job_start || rld_pulse) begin
      cmt_valid <= 1'b0;
      cmt_slot_release <= 1'b0;
      cmt_q_release <= 1'b0;
    end else begin
      cmt_valid <= commit_go;
      cmt_tag <= commit_head;
      cmt_sub <= head_cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W];
      cmt_entry <= queue_entry[commit_head];
      cmt_last <= head_cmd[RZF_CMD_LAST_BIT];
      cmt_wrbank <= head_wrbank;
      cmt_slot_release <= commit_go && queue_tile_end[commit_head];
      cmt_slot <= head_slot;
      cmt_q_release <= commit_go && queue_block_end[commit_head];
      cmt_qbuf <= head_qbuf;
    end
  end

  // Oldest uncommitted slice, for a refetch of its buffers
  assign cmt_head_valid = head_valid;
  assign cmt_head_slot = head_slot;
  assign cmt_head_qbuf = head_qbuf;

  // Replay read port at the issue pointer
  assign cmt_replay_valid = queue_valid[commit_tail] && !queue_issued[commit_tail];
  assign cmt_replay_cmd = queue_cmd[commit_tail];
  assign cmt_replay_entry = queue_entry[commit_tail];
  assign cmt_replay_tile_end = queue_tile_end[commit_tail];
  assign cmt_replay_block_end = queue_block_end[commit_tail];

  // Time base and deadline. With the safety layer a miss is reported once
  // and left to the fault manager, whose flush re-arms the check.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_now <= {CMT_TIME_W{1'b0}};
      commit_period <= CMT_MIN_PERIOD;
      commit_budget <= {CMT_TIME_W{1'b0}};
      commit_late <= 1'b0;
      cmt_halted <= 1'b0;
      cmt_timeout <= 1'b0;
    end else if (eng_clear) begin
      commit_now <= {CMT_TIME_W{1'b0}};
      commit_period <= CMT_MIN_PERIOD;
      commit_budget <= {CMT_TIME_W{1'b0}};
      commit_late <= 1'b0;
      cmt_halted <= 1'b0;
      cmt_timeout <= 1'b0;
    end else if (rld_pulse) begin
      commit_now <= {CMT_TIME_W{1'b0}};
      commit_period <= desc_period;
      commit_late <= 1'b0;
      cmt_timeout <= 1'b0;
    end else begin
      commit_now <= commit_now + 1'b1;
      commit_budget <= budget_saturate ? BUDGET_MAX[CMT_TIME_W-1:0] : budget_sum[CMT_TIME_W-1:0];
      cmt_timeout <= 1'b0;
      if (job_start) begin
        commit_period <= desc_period;
        commit_late <= 1'b0;
        cmt_halted <= 1'b0;
      end else begin
        cmt_timeout <= timeout_go;
        commit_late <= !flush && (commit_late || (SAFETY && timeout_go));
        // A bad record can no longer back a rollback, so nothing more commits
        cmt_halted  <= cmt_halted || rec_bad || (!SAFETY && timeout_go);
      end
    end
  end

  // Drain queue and bank release
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < CMT_DRAIN_DEPTH; i = i + 1) begin
        drain_bank_q[i] <= {RZF_O_BANK_W{1'b0}};
      end
      drain_last_q <= {CMT_DRAIN_DEPTH{1'b0}};
      drain_wr <= {(CMT_DRAIN_IDX_W + 1) {1'b0}};
      drain_rd <= {(CMT_DRAIN_IDX_W + 1) {1'b0}};
      cmt_bank_release <= 1'b0;
      cmt_bank <= {RZF_O_BANK_W{1'b0}};
      cmt_drain_room <= 1'b1;
      cmt_drains_idle <= 1'b1;
    end else if (eng_clear) begin
      for (i = 0; i < CMT_DRAIN_DEPTH; i = i + 1) begin
        drain_bank_q[i] <= {RZF_O_BANK_W{1'b0}};
      end
      drain_last_q <= {CMT_DRAIN_DEPTH{1'b0}};
      drain_wr <= {(CMT_DRAIN_IDX_W + 1) {1'b0}};
      drain_rd <= {(CMT_DRAIN_IDX_W + 1) {1'b0}};
      cmt_bank_release <= 1'b0;
      cmt_bank <= {RZF_O_BANK_W{1'b0}};
      cmt_drain_room <= 1'b1;
      cmt_drains_idle <= 1'b1;
    end else if (job_start || rld_pulse) begin
      // Drains left by an aborted job are never answered, so drop them. A
      // reload comes only once every drain handed out has been answered.
      drain_wr <= {(CMT_DRAIN_IDX_W + 1) {1'b0}};
      drain_rd <= {(CMT_DRAIN_IDX_W + 1) {1'b0}};
      cmt_bank_release <= 1'b0;
      cmt_drain_room <= 1'b1;
      cmt_drains_idle <= 1'b1;
    end else begin
      if (drain_fire) begin
        drain_bank_q[drain_wr[CMT_DRAIN_IDX_W-1:0]] <= drn_bank;
        drain_last_q[drain_wr[CMT_DRAIN_IDX_W-1:0]] <= drn_block_last;
        drain_wr <= drain_wr + 1'b1;
      end
      if (drain_pop) begin
        drain_rd <= drain_rd + 1'b1;
      end
      cmt_bank_release <= drain_pop && drain_last_q[drain_rd_idx];
      cmt_bank <= drain_bank_q[drain_rd_idx];
      cmt_drain_room <= drain_count_next < DRAIN_DEPTH;
      cmt_drains_idle <= drain_count_next == {(CMT_DRAIN_IDX_W + 1) {1'b0}};
    end
  end


  // Commit record
  wire [SECDED_DATA_BITS-1:0] rec_sub_data;
  wire [SECDED_DATA_BITS-1:0] rec_global_data;
  assign rec_sub_data = ({{(SECDED_DATA_BITS - CMT_TILE_W) {1'b0}}, head_tile}
      << CMT_RS_TILE_LSB) |
      ({{(SECDED_DATA_BITS - RZF_O_BANK_W) {1'b0}}, head_wrbank}
      << CMT_RS_BANK_LSB) |
      ({{(SECDED_DATA_BITS - CMT_ENTRY_W) {1'b0}}, queue_entry[commit_head]}
      << CMT_RS_ENTRY_LSB) |
      ({{(SECDED_DATA_BITS - 1) {1'b0}}, 1'b1} << CMT_RS_VALID_BIT);
  assign rec_global_data = ({{(SECDED_DATA_BITS - RZF_TAG_W) {1'b0}}, head_next}
      << CMT_RG_OLDEST_LSB) |
      ({{(SECDED_DATA_BITS - CMT_COUNT_W) {1'b0}}, count_next} << CMT_RG_INFLIGHT_LSB) |
      ({{(SECDED_DATA_BITS - RZF_KV_SLOTS) {1'b0}}, slots_next} << CMT_RG_SLOTS_LSB) |
      ({{(SECDED_DATA_BITS - RZF_Q_BUFS) {1'b0}}, qbufs_next} << CMT_RG_QBUFS_LSB);

  rzf_commit_rec u_rec (
      .clk              (clk),
      .rst_n            (rst_n),
      .rec_clear        (eng_clear || job_start || rld_pulse),
      .rec_sub_we       (commit_go),
      .rec_sub          (head_cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W]),
      .rec_sub_data     (rec_sub_data),
      .rec_global_we    (commit_go || slc_fire),
      .rec_global_data  (rec_global_data),
      .rec_flip         (rec_flip),
      .rec_rd_idx       (rec_rd_idx),
      .rec_rd_data      (rec_rd_data),
      .rec_corrected    (cmt_rec_corrected),
      .rec_uncorrectable(cmt_uncorrectable),
      .rec_bad          (rec_bad)
  );

endmodule
