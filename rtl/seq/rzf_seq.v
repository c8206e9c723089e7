// Tile sequencer. The planner turns the job into block records in a
// four-entry ring, and separate cursors follow it to fetch Q and K/V, issue
// slices with their tile commands, and drain finished sub-blocks. Every
// output but the checkpoint is a flop and all state is reset, so a delayed
// shadow copy can run the same inputs in lockstep. The checkpoint says where
// the job stands at the last commit, and a reload puts every cursor back
// there from it.
module rzf_seq (
    clk,
    rst_n,
    job_desc,
    job_active,
    job_start,
    job_abort,
    eng_clear,
    seq_done,
    seq_idle,
    fill_valid,
    fill_ready,
    fill_kind,
    fill_buf,
    fill_kv_head,
    fill_block,
    fill_tile,
    fill_epoch,
    fill_done,
    fill_done_kind,
    fill_done_buf,
    fill_done_epoch,
    fill_done_nonfinite,
    flt_refetch,
    flt_refetch_kind,
    flt_refetch_buf,
    seq_refetch_done,
    buf_epoch_q,
    buf_epoch_kv,
    slc_valid,
    slc_ready,
    slc_cmd,
    slc_entry,
    slc_tile_end,
    slc_block_end,
    ktile_valid,
    ktile_ready,
    ktile_slot,
    ktile_opset,
    vtile_valid,
    vtile_ready,
    vtile_slot,
    vtile_opset,
    drn_valid,
    drn_ready,
    drn_bank,
    drn_sub,
    drn_head,
    drn_row_pos,
    drn_rows,
    drn_empty,
    drn_block_last,
    cmt_valid,
    cmt_sub,
    cmt_entry,
    cmt_last,
    cmt_slot_release,
    cmt_slot,
    cmt_q_release,
    cmt_qbuf,
    cmt_bank_release,
    cmt_drain_room,
    cmt_drains_idle,
    cmt_halted,
    drn_hold,
    seq_stall_kv,
    seq_stall_q,
    seq_stall_bank,
    fill_hold,
    ckp_data,
    rld_pulse,
    rld_data
);
  // Shared constants, each module uses a few of them
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_seq.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [RZF_DESC_W-1:0] job_desc;
  // The sequencer follows job_start, job_abort and its own done, not job_active
  /* verilator lint_off UNUSEDSIGNAL */
  input wire job_active;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire job_start;
  input wire job_abort;
  input wire eng_clear;
  output reg seq_done;
  output reg seq_idle;
  output wire fill_valid;
  input wire fill_ready;
  output wire [SEQ_FILL_KIND_W-1:0] fill_kind;
  output wire [SEQ_FILL_BUF_W-1:0] fill_buf;
  output wire [RZF_HEAD_W-1:0] fill_kv_head;
  output wire [RZF_POS_W-1:0] fill_block;
  output wire [SEQ_FILL_TILE_W-1:0] fill_tile;
  output wire [SEQ_EPOCH_W-1:0] fill_epoch;
  input wire fill_done;
  input wire [SEQ_FILL_KIND_W-1:0] fill_done_kind;
  input wire [SEQ_FILL_BUF_W-1:0] fill_done_buf;
  input wire [SEQ_EPOCH_W-1:0] fill_done_epoch;
  // Non-finite flags go to the checksum comparison, not to the sequencer
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [SEQ_NONFINITE_W-1:0] fill_done_nonfinite;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire flt_refetch;
  input wire flt_refetch_kind;
  input wire [SEQ_FILL_BUF_W-1:0] flt_refetch_buf;
  output wire seq_refetch_done;
  output wire [RZF_Q_BUFS*SEQ_EPOCH_W-1:0] buf_epoch_q;
  output wire [RZF_KV_SLOTS*SEQ_EPOCH_W-1:0] buf_epoch_kv;
  output wire slc_valid;
  input wire slc_ready;
  output wire [RZF_CMD_W-1:0] slc_cmd;
  output wire [SEQ_RING_IDX_W-1:0] slc_entry;
  output wire slc_tile_end;
  output wire slc_block_end;
  output wire ktile_valid;
  input wire ktile_ready;
  output wire [RZF_SLOT_W-1:0] ktile_slot;
  output wire ktile_opset;
  output wire vtile_valid;
  input wire vtile_ready;
  output wire [RZF_SLOT_W-1:0] vtile_slot;
  output wire vtile_opset;
  output wire drn_valid;
  input wire drn_ready;
  output wire [RZF_O_BANK_W-1:0] drn_bank;
  output wire [RZF_SUB_W-1:0] drn_sub;
  output wire [RZF_HEAD_W-1:0] drn_head;
  output wire [RZF_POS_W-1:0] drn_row_pos;
  output wire [SEQ_ROWS_W-1:0] drn_rows;
  output wire drn_empty;
  output wire drn_block_last;
  input wire cmt_valid;
  input wire [RZF_SUB_W-1:0] cmt_sub;
  input wire [SEQ_RING_IDX_W-1:0] cmt_entry;
  input wire cmt_last;
  input wire cmt_slot_release;
  input wire [RZF_SLOT_W-1:0] cmt_slot;
  input wire cmt_q_release;
  input wire cmt_qbuf;
  input wire cmt_bank_release;
  input wire cmt_drain_room;
  input wire cmt_drains_idle;
  input wire cmt_halted;
  input wire drn_hold;
  output wire seq_stall_kv;
  output wire seq_stall_q;
  output wire seq_stall_bank;
  input wire fill_hold;
  output wire [SEQ_CKP_W-1:0] ckp_data;
  input wire rld_pulse;
  input wire [SEQ_CKP_W-1:0] rld_data;

  localparam RING_SUBS = SEQ_RING_DEPTH * RZF_SUBS;
  localparam [SEQ_RING_PTR_W-1:0] RING_DEPTH = SEQ_RING_DEPTH;

  // Reload fields
  wire [RZF_HEAD_W-1:0] rld_kv_head = rld_data[SEQ_CKP_HEAD_LSB+:RZF_HEAD_W];
  wire [RZF_POS_W-1:0] rld_block = rld_data[SEQ_CKP_BLOCK_LSB+:RZF_POS_W];
  wire [RZF_POS_W-1:0] rld_row0 = rld_data[SEQ_CKP_ROW0_LSB+:RZF_POS_W];
  wire [RZF_O_BANK_W-1:0] rld_bank = rld_data[SEQ_CKP_BANK_LSB+:RZF_O_BANK_W];
  wire [SEQ_BLOCK_SEQ_W-1:0] rld_block_seq = rld_data[SEQ_CKP_BSEQ_LSB+:SEQ_BLOCK_SEQ_W];
  wire [SEQ_Q_SEQ_W-1:0] rld_q_seq = rld_data[SEQ_CKP_QSEQ_LSB+:SEQ_Q_SEQ_W];
  wire rld_none = rld_data[SEQ_CKP_NONE_BIT];
  wire [RZF_SUB_W-1:0] rld_drain_sub = rld_data[SEQ_CKP_DSUB_LSB+:RZF_SUB_W];
  wire rld_drain_walked = rld_data[SEQ_CKP_DPOP_BIT];
  wire [SEQ_CKP_MODE_W-1:0] rld_mode = rld_data[SEQ_CKP_MODE_LSB+:SEQ_CKP_MODE_W];
  wire [SEQ_RING_PTR_W-1:0] rld_ofs = rld_data[SEQ_CKP_OFS_LSB+:SEQ_RING_PTR_W];
  wire [SEQ_TILE_W-1:0] rld_tile = rld_data[SEQ_CKP_TILE_LSB+:SEQ_TILE_W];
  wire [SEQ_TILE_SEQ_W-1:0] rld_tile_seq = rld_data[SEQ_CKP_TSEQ_LSB+:SEQ_TILE_SEQ_W];
  wire [RZF_SUBS-1:0] rld_left = rld_data[SEQ_CKP_LEFT_LSB+:RZF_SUBS];
  wire [RZF_KV_SLOTS-1:0] rld_slot_full = rld_data[SEQ_CKP_SFULL_LSB+:RZF_KV_SLOTS];
  wire [RZF_KV_SLOTS*SEQ_EPOCH_W-1:0] rld_slot_epoch =
      rld_data[SEQ_CKP_SEPOCH_LSB+:RZF_KV_SLOTS*SEQ_EPOCH_W];
  wire [RZF_Q_BUFS-1:0] rld_q_full = rld_data[SEQ_CKP_QFULL_LSB+:RZF_Q_BUFS];
  wire [RZF_Q_BUFS*SEQ_Q_SEQ_W-1:0] rld_q_owner = rld_data[SEQ_CKP_QOWNER_LSB+:RZF_Q_BUFS*SEQ_Q_SEQ_W];
  wire [RZF_Q_BUFS*SEQ_EPOCH_W-1:0] rld_q_epoch = rld_data[SEQ_CKP_QEPOCH_LSB+:RZF_Q_BUFS*SEQ_EPOCH_W];

  // Every drain of D has been answered by the time of a reload
  wire [SEQ_BLOCK_SEQ_W-1:0] rld_drained = rld_block_seq +
      {{(SEQ_BLOCK_SEQ_W - 1) {1'b0}}, rld_drain_walked};

  // Planner outputs
  wire [SEQ_PERIOD_W-1:0] cfg_period;
  wire [SEQ_GROUP_LOG_W-1:0] cfg_group_log;
  wire plan_sub_we;
  wire [RZF_SUB_W-1:0] plan_sub;
  wire [SEQ_TILES_W-1:0] plan_sub_tiles;
  wire [SEQ_ROWS_W-1:0] plan_sub_rows;
  wire plan_sub_valid;
  wire plan_push;
  wire [RZF_HEAD_W-1:0] plan_kv_head;
  wire [RZF_POS_W-1:0] plan_block;
  wire [RZF_POS_W-1:0] plan_row0;
  wire [SEQ_TILES_W-1:0] plan_block_tiles;
  wire [RZF_O_BANK_W-1:0] plan_drain_bank;
  wire [SEQ_BLOCK_SEQ_W-1:0] plan_block_seq;
  wire [SEQ_Q_SEQ_W-1:0] plan_q_seq;
  wire plan_last;
  wire plan_done;

  // Block ring
  reg [SEQ_TILES_W-1:0] ring_tiles[0:RING_SUBS-1];
  reg [SEQ_ROWS_W-1:0] ring_rows[0:RING_SUBS-1];
  reg [RZF_SUBS-1:0] ring_subs[0:SEQ_RING_DEPTH-1];
  reg [RZF_SUBS-1:0] ring_active[0:SEQ_RING_DEPTH-1];
  reg [RZF_SUBS-1:0] ring_done[0:SEQ_RING_DEPTH-1];
  reg [RZF_HEAD_W-1:0] ring_kv_head[0:SEQ_RING_DEPTH-1];
  reg [RZF_POS_W-1:0] ring_block[0:SEQ_RING_DEPTH-1];
  reg [RZF_POS_W-1:0] ring_row0[0:SEQ_RING_DEPTH-1];
  reg [SEQ_TILES_W-1:0] ring_block_tiles[0:SEQ_RING_DEPTH-1];
  reg [RZF_O_BANK_W-1:0] ring_bank[0:SEQ_RING_DEPTH-1];
  reg [SEQ_BLOCK_SEQ_W-1:0] ring_block_seq[0:SEQ_RING_DEPTH-1];
  reg [SEQ_Q_SEQ_W-1:0] ring_q_seq[0:SEQ_RING_DEPTH-1];
  reg ring_last[0:SEQ_RING_DEPTH-1];
  reg [SEQ_RING_PTR_W-1:0] ring_wr_ptr;

  // Cursors
  wire [SEQ_RING_PTR_W-1:0] qfill_ptr;
  wire [SEQ_RING_PTR_W-1:0] kvfill_ptr;
  wire [SEQ_RING_PTR_W-1:0] issue_ptr;
  wire [SEQ_RING_PTR_W-1:0] drain_ptr;
  wire [RZF_SUB_W-1:0] drain_sub;
  wire drain_pop;
  wire [RZF_O_BANK_W-1:0] plan_bank;
  wire [SEQ_RING_IDX_W-1:0] qfill_idx = qfill_ptr[SEQ_RING_IDX_W-1:0];
  wire [SEQ_RING_IDX_W-1:0] kvfill_idx = kvfill_ptr[SEQ_RING_IDX_W-1:0];
  wire [SEQ_RING_IDX_W-1:0] issue_idx = issue_ptr[SEQ_RING_IDX_W-1:0];
  wire [SEQ_RING_IDX_W-1:0] drain_idx = drain_ptr[SEQ_RING_IDX_W-1:0];
  wire [SEQ_RING_IDX_W-1:0] ring_wr_idx = ring_wr_ptr[SEQ_RING_IDX_W-1:0];
  wire ring_full = (ring_wr_idx == drain_idx) &&
      (ring_wr_ptr[SEQ_RING_IDX_W] != drain_ptr[SEQ_RING_IDX_W]);
  wire drain_entry_passed = (issue_ptr != drain_ptr) && (qfill_ptr != drain_ptr) &&
      (kvfill_ptr != drain_ptr);

  // A cursor's entry is planned when it lies below the write pointer. After a
  // reload a cursor can wait ahead of the write pointer.
  wire [SEQ_RING_PTR_W-1:0] qfill_planned = ring_wr_ptr - qfill_ptr;
  wire [SEQ_RING_PTR_W-1:0] kvfill_planned = ring_wr_ptr - kvfill_ptr;
  wire [SEQ_RING_PTR_W-1:0] issue_planned = ring_wr_ptr - issue_ptr;
  wire qfill_entry_valid = (qfill_planned != {SEQ_RING_PTR_W{1'b0}}) && (qfill_planned <= RING_DEPTH);
  wire kvfill_entry_valid = (kvfill_planned != {SEQ_RING_PTR_W{1'b0}}) &&
      (kvfill_planned <= RING_DEPTH);
  wire issue_entry_valid = (issue_planned != {SEQ_RING_PTR_W{1'b0}}) && (issue_planned <= RING_DEPTH);

  wire [SEQ_TILE_SEQ_W-1:0] kvfill_tile_seq;
  wire [RZF_KV_SLOTS-1:0] slot_full;
  wire [RZF_Q_BUFS-1:0] q_full;
  wire [RZF_Q_BUFS*SEQ_Q_SEQ_W-1:0] q_owner;
  wire [SEQ_TILE_SEQ_W-1:0] issue_tile_seq;
  wire [SEQ_Q_SEQ_W-1:0] issue_q_seq;
  wire issue_done;
  wire [SEQ_INFLIGHT_W-1:0] issue_inflight;
  wire [SEQ_CKP_MODE_W-1:0] ckp_mode;
  wire [SEQ_RING_PTR_W-1:0] ckp_ptr;
  wire [SEQ_TILE_W-1:0] ckp_tile;
  wire [SEQ_TILE_SEQ_W-1:0] ckp_tile_seq;
  wire [RZF_SUBS-1:0] ckp_left;

  reg seq_running;

  // The cursors stay stopped after job_abort falls, until the next job or
  // eng_clear. A fatal fault ends the job without a clear, and the tile
  // commands and fills would otherwise resume with no job running.
  reg seq_aborted;
  wire seq_stop = job_abort || seq_aborted;

  // Blocks planned again after a reload: those before the issue block are
  // finished, and in the issue block every sub-block whose last tile lies
  // before the recorded tile or is that tile and already committed
  reg rld_replan;
  reg [SEQ_RING_PTR_W-1:0] rld_replan_ofs;
  reg rld_replan_resume;
  reg [SEQ_TILES_W-1:0] rld_replan_tile;
  reg [RZF_SUBS-1:0] rld_replan_left;
  wire rld_before = rld_replan && (ring_wr_ptr < rld_replan_ofs);
  wire rld_at = rld_replan && rld_replan_resume && (ring_wr_ptr == rld_replan_ofs);
  wire rld_sub_finished = (plan_sub_tiles <= rld_replan_tile) ||
      ((plan_sub_tiles == rld_replan_tile + 1'b1) && !rld_replan_left[plan_sub]);
  wire rld_sub_done = rld_before || (rld_at && rld_sub_finished);

  integer i;

  // Sub-block fields of the records under the issue and drain cursors
  wire [RZF_SUBS*SEQ_TILES_W-1:0] issue_entry_tiles;
  wire [RZF_SUBS*SEQ_ROWS_W-1:0] drain_entry_rows;
  genvar g;
  generate
    for (g = 0; g < RZF_SUBS; g = g + 1) begin : g_entry_sub
      assign issue_entry_tiles[g*SEQ_TILES_W+:SEQ_TILES_W] = ring_tiles[{
        issue_idx, g[RZF_SUB_W-1:0]
      }];
      assign drain_entry_rows[g*SEQ_ROWS_W+:SEQ_ROWS_W] = ring_rows[{drain_idx, g[RZF_SUB_W-1:0]}];
    end
  endgenerate

  rzf_seq_plan u_plan (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_clear       (eng_clear),
      .job_start       (job_start),
      .job_abort       (seq_stop),
      .job_desc        (job_desc),
      .rld_pulse       (rld_pulse),
      .rld_kv_head     (rld_kv_head),
      .rld_block       (rld_block),
      .rld_row0        (rld_row0),
      .rld_bank        (rld_bank),
      .rld_block_seq   (rld_block_seq),
      .rld_q_seq       (rld_q_seq),
      .rld_none        (rld_none),
      .ring_full       (ring_full),
      .cfg_period      (cfg_period),
      .cfg_group_log   (cfg_group_log),
      .plan_sub_we     (plan_sub_we),
      .plan_sub        (plan_sub),
      .plan_sub_tiles  (plan_sub_tiles),
      .plan_sub_rows   (plan_sub_rows),
      .plan_sub_valid  (plan_sub_valid),
      .plan_push       (plan_push),
      .plan_kv_head    (plan_kv_head),
      .plan_block      (plan_block),
      .plan_row0       (plan_row0),
      .plan_block_tiles(plan_block_tiles),
      .plan_drain_bank (plan_drain_bank),
      .plan_bank       (plan_bank),
      .plan_block_seq  (plan_block_seq),
      .plan_q_seq      (plan_q_seq),
      .plan_last       (plan_last),
      .plan_done       (plan_done)
  );

  // Ring writes
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < RING_SUBS; i = i + 1) begin
        ring_tiles[i] <= {SEQ_TILES_W{1'b0}};
        ring_rows[i]  <= {SEQ_ROWS_W{1'b0}};
      end
      for (i = 0; i < SEQ_RING_DEPTH; i = i + 1) begin
        ring_subs[i] <= {RZF_SUBS{1'b0}};
        ring_active[i] <= {RZF_SUBS{1'b0}};
        ring_done[i] <= {RZF_SUBS{1'b0}};
        ring_kv_head[i] <= {RZF_HEAD_W{1'b0}};
        ring_block[i] <= {RZF_POS_W{1'b0}};
        ring_row0[i] <= {RZF_POS_W{1'b0}};
        ring_block_tiles[i] <= {SEQ_TILES_W{1'b0}};
        ring_bank[i] <= {RZF_O_BANK_W{1'b0}};
        ring_block_seq[i] <= {SEQ_BLOCK_SEQ_W{1'b0}};
        ring_q_seq[i] <= {SEQ_Q_SEQ_W{1'b0}};
        ring_last[i] <= 1'b0;
      end
      ring_wr_ptr <= {SEQ_RING_PTR_W{1'b0}};
    end else if (eng_clear) begin
      for (i = 0; i < RING_SUBS; i = i + 1) begin
        ring_tiles[i] <= {SEQ_TILES_W{1'b0}};
        ring_rows[i]  <= {SEQ_ROWS_W{1'b0}};
      end
      for (i = 0; i < SEQ_RING_DEPTH; i = i + 1) begin
        ring_subs[i] <= {RZF_SUBS{1'b0}};
        ring_active[i] <= {RZF_SUBS{1'b0}};
        ring_done[i] <= {RZF_SUBS{1'b0}};
        ring_kv_head[i] <= {RZF_HEAD_W{1'b0}};
        ring_block[i] <= {RZF_POS_W{1'b0}};
        ring_row0[i] <= {RZF_POS_W{1'b0}};
        ring_block_tiles[i] <= {SEQ_TILES_W{1'b0}};
        ring_bank[i] <= {RZF_O_BANK_W{1'b0}};
        ring_block_seq[i] <= {SEQ_BLOCK_SEQ_W{1'b0}};
        ring_q_seq[i] <= {SEQ_Q_SEQ_W{1'b0}};
        ring_last[i] <= 1'b0;
      end
      ring_wr_ptr <= {SEQ_RING_PTR_W{1'b0}};
    end else if (job_start || rld_pulse) begin
      ring_wr_ptr <= {SEQ_RING_PTR_W{1'b0}};
    end else begin
      if (plan_sub_we) begin
        ring_tiles[{ring_wr_idx, plan_sub}] <= plan_sub_tiles;
        ring_rows[{ring_wr_idx, plan_sub}] <= plan_sub_rows;
        ring_subs[ring_wr_idx][plan_sub] <= plan_sub_valid;
        ring_active[ring_wr_idx][plan_sub] <= plan_sub_tiles != {SEQ_TILES_W{1'b0}};
        ring_done[ring_wr_idx][plan_sub] <= rld_sub_done;
      end
      if (cmt_valid && cmt_last) begin
        ring_done[cmt_entry][cmt_sub] <= 1'b1;
      end
      if (plan_push) begin
        ring_kv_head[ring_wr_idx] <= plan_kv_head;
        ring_block[ring_wr_idx] <= plan_block;
        ring_row0[ring_wr_idx] <= plan_row0;
        ring_block_tiles[ring_wr_idx] <= plan_block_tiles;
        ring_bank[ring_wr_idx] <= plan_drain_bank;
        ring_block_seq[ring_wr_idx] <= plan_block_seq;
        ring_q_seq[ring_wr_idx] <= plan_q_seq;
        ring_last[ring_wr_idx] <= plan_last;
        ring_wr_ptr <= ring_wr_ptr + 1'b1;
      end
    end
  end

  rzf_seq_fill u_fill (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_clear           (eng_clear),
      .job_start           (job_start),
      .job_abort           (seq_stop),
      .fill_hold           (fill_hold),
      .rld_pulse           (rld_pulse),
      .rld_ptr             (rld_ofs),
      .rld_resume          (rld_mode == SEQ_CKP_RESUME),
      .rld_tile            (rld_tile),
      .rld_tile_seq        (rld_tile_seq),
      .rld_slot_full       (rld_slot_full),
      .rld_slot_epoch      (rld_slot_epoch),
      .rld_q_full          (rld_q_full),
      .rld_q_owner         (rld_q_owner),
      .rld_q_epoch         (rld_q_epoch),
      .qfill_ptr           (qfill_ptr),
      .qfill_entry_valid   (qfill_entry_valid),
      .qfill_entry_tiles   (ring_block_tiles[qfill_idx]),
      .qfill_entry_kv_head (ring_kv_head[qfill_idx]),
      .qfill_entry_block   (ring_block[qfill_idx]),
      .qfill_entry_q_seq   (ring_q_seq[qfill_idx]),
      .kvfill_ptr          (kvfill_ptr),
      .kvfill_entry_valid  (kvfill_entry_valid),
      .kvfill_entry_tiles  (ring_block_tiles[kvfill_idx]),
      .kvfill_entry_kv_head(ring_kv_head[kvfill_idx]),
      .kvfill_entry_block  (ring_block[kvfill_idx]),
      .issue_tile_seq      (issue_tile_seq),
      .issue_q_seq         (issue_q_seq),
      .cmt_valid           (cmt_valid),
      .cmt_slot_release    (cmt_slot_release),
      .cmt_slot            (cmt_slot),
      .cmt_q_release       (cmt_q_release),
      .cmt_qbuf            (cmt_qbuf),
      .fill_valid          (fill_valid),
      .fill_ready          (fill_ready),
      .fill_kind           (fill_kind),
      .fill_buf            (fill_buf),
      .fill_kv_head        (fill_kv_head),
      .fill_block          (fill_block),
      .fill_tile           (fill_tile),
      .fill_epoch          (fill_epoch),
      .fill_done           (fill_done),
      .fill_done_kind      (fill_done_kind),
      .fill_done_buf       (fill_done_buf),
      .fill_done_epoch     (fill_done_epoch),
      .flt_refetch         (flt_refetch),
      .flt_refetch_kind    (flt_refetch_kind),
      .flt_refetch_buf     (flt_refetch_buf),
      .refetch_done        (seq_refetch_done),
      .buf_epoch_q         (buf_epoch_q),
      .buf_epoch_kv        (buf_epoch_kv),
      .kvfill_tile_seq     (kvfill_tile_seq),
      .slot_full           (slot_full),
      .q_full              (q_full),
      .q_owner             (q_owner)
  );

  rzf_seq_issue u_issue (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .eng_clear             (eng_clear),
      .job_start             (job_start),
      .job_abort             (seq_stop),
      .rld_pulse             (rld_pulse),
      .rld_mode              (rld_mode),
      .rld_ptr               (rld_ofs),
      .rld_tile              (rld_tile),
      .rld_tile_seq          (rld_tile_seq),
      .rld_left              (rld_left),
      .rld_drained           (rld_drained),
      .cfg_period            (cfg_period),
      .cfg_group_log         (cfg_group_log),
      .issue_ptr             (issue_ptr),
      .issue_entry_valid     (issue_entry_valid),
      .issue_entry_tiles     (issue_entry_tiles),
      .issue_entry_active    (ring_active[issue_idx]),
      .issue_entry_row0      (ring_row0[issue_idx]),
      .issue_entry_drain_bank(ring_bank[issue_idx]),
      .issue_entry_block_seq (ring_block_seq[issue_idx]),
      .issue_entry_q_seq     (ring_q_seq[issue_idx]),
      .issue_entry_last      (ring_last[issue_idx]),
      .kvfill_tile_seq       (kvfill_tile_seq),
      .slot_full             (slot_full),
      .q_full                (q_full),
      .q_owner               (q_owner),
      .cmt_valid             (cmt_valid),
      .cmt_sub               (cmt_sub),
      .cmt_bank_release      (cmt_bank_release),
      .slc_valid             (slc_valid),
      .slc_ready             (slc_ready),
      .slc_cmd               (slc_cmd),
      .slc_entry             (slc_entry),
      .slc_tile_end          (slc_tile_end),
      .slc_block_end         (slc_block_end),
      .ktile_valid           (ktile_valid),
      .ktile_ready           (ktile_ready),
      .ktile_slot            (ktile_slot),
      .ktile_opset           (ktile_opset),
      .vtile_valid           (vtile_valid),
      .vtile_ready           (vtile_ready),
      .vtile_slot            (vtile_slot),
      .vtile_opset           (vtile_opset),
      .issue_tile_seq        (issue_tile_seq),
      .issue_q_seq           (issue_q_seq),
      .issue_done            (issue_done),
      .issue_inflight        (issue_inflight),
      .seq_stall_kv          (seq_stall_kv),
      .seq_stall_q           (seq_stall_q),
      .seq_stall_bank        (seq_stall_bank),
      .ckp_mode              (ckp_mode),
      .ckp_ptr               (ckp_ptr),
      .ckp_tile              (ckp_tile),
      .ckp_tile_seq          (ckp_tile_seq),
      .ckp_left              (ckp_left)
  );

  rzf_seq_drain u_drain (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_clear          (eng_clear),
      .job_start          (job_start),
      .job_abort          (seq_stop),
      .rld_pulse          (rld_pulse),
      .rld_sub            (rld_drain_sub),
      .rld_walked         (rld_drain_walked),
      .cfg_group_log      (cfg_group_log),
      .drain_ptr          (drain_ptr),
      .drain_sub          (drain_sub),
      .drain_pop          (drain_pop),
      .drain_entry_valid  (drain_ptr != ring_wr_ptr),
      .drain_entry_passed (drain_entry_passed),
      .drain_entry_subs   (ring_subs[drain_idx]),
      .drain_entry_empty  (ring_subs[drain_idx] & ~ring_active[drain_idx]),
      .drain_entry_done   (ring_done[drain_idx]),
      .drain_entry_rows   (drain_entry_rows),
      .drain_entry_kv_head(ring_kv_head[drain_idx]),
      .drain_entry_row0   (ring_row0[drain_idx]),
      .drain_entry_bank   (ring_bank[drain_idx]),
      .drain_room         (cmt_drain_room && !drn_hold),
      .drn_valid          (drn_valid),
      .drn_ready          (drn_ready),
      .drn_bank           (drn_bank),
      .drn_sub            (drn_sub),
      .drn_head           (drn_head),
      .drn_row_pos        (drn_row_pos),
      .drn_rows           (drn_rows),
      .drn_empty          (drn_empty),
      .drn_block_last     (drn_block_last)
  );

  // Job end, once the last drain has been written so the job queue's wait
  // for the write DMA covers the normalizer too
  wire seq_finished = seq_running && plan_done && issue_done && (drain_ptr == ring_wr_ptr) &&
      !drn_valid && cmt_drains_idle && (issue_inflight == {SEQ_INFLIGHT_W{1'b0}});
  // An abort may close the read DMA or the normalizer until eng_clear, which
  // drops a fill or drain still on offer, so during job_abort neither counts
  wire seq_offers_quiet = (!fill_valid && !drn_valid) || job_abort;
  wire seq_quiet = !slc_valid && !ktile_valid && !vtile_valid && seq_offers_quiet &&
      ((issue_inflight == {SEQ_INFLIGHT_W{1'b0}}) || cmt_halted);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_running <= 1'b0;
      seq_done <= 1'b0;
      seq_idle <= 1'b1;
    end else if (eng_clear) begin
      seq_running <= 1'b0;
      seq_done <= 1'b0;
      seq_idle <= 1'b1;
    end else begin
      seq_done <= 1'b0;
      if (job_start || rld_pulse) begin
        seq_running <= 1'b1;
      end else if (job_abort) begin
        seq_running <= 1'b0;
      end else if (seq_finished) begin
        seq_running <= 1'b0;
        seq_done <= 1'b1;
      end
      seq_idle <= !seq_running && !job_start && seq_quiet;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_aborted <= 1'b0;
    end else if (eng_clear || job_start) begin
      seq_aborted <= 1'b0;
    end else if (job_abort) begin
      seq_aborted <= 1'b1;
    end
  end

  // Reload bookkeeping for the blocks planned again
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rld_replan <= 1'b0;
      rld_replan_ofs <= {SEQ_RING_PTR_W{1'b0}};
      rld_replan_resume <= 1'b0;
      rld_replan_tile <= {SEQ_TILES_W{1'b0}};
      rld_replan_left <= {RZF_SUBS{1'b0}};
    end else if (eng_clear || job_start) begin
      rld_replan <= 1'b0;
    end else if (rld_pulse) begin
      rld_replan <= 1'b1;
      rld_replan_ofs <= rld_ofs;
      rld_replan_resume <= rld_mode == SEQ_CKP_RESUME;
      rld_replan_tile <= {1'b0, rld_tile};
      rld_replan_left <= rld_left;
    end else if (plan_push && (ring_wr_ptr >= rld_replan_ofs)) begin
      rld_replan <= 1'b0;
    end
  end

  // Checkpoint. Block D is the oldest one not yet drained, or the one being
  // planned while the ring is empty. Releases on the commit inputs count
  // already, as in the issue position.
  wire ring_empty = drain_ptr == ring_wr_ptr;
  wire [RZF_KV_SLOTS-1:0] ckp_slot_release = (cmt_valid && cmt_slot_release) ?
      ({{(RZF_KV_SLOTS - 1) {1'b0}}, 1'b1} << cmt_slot) : {RZF_KV_SLOTS{1'b0}};
  wire [RZF_Q_BUFS-1:0] ckp_q_release = (cmt_valid && cmt_q_release) ?
      ({{(RZF_Q_BUFS - 1) {1'b0}}, 1'b1} << cmt_qbuf) : {RZF_Q_BUFS{1'b0}};

  assign ckp_data = {
    buf_epoch_q,
    q_owner,
    q_full & ~ckp_q_release,
    buf_epoch_kv,
    slot_full & ~ckp_slot_release,
    ckp_left,
    ckp_tile_seq,
    ckp_tile,
    ckp_ptr - drain_ptr,
    ckp_mode,
    drain_pop,
    drain_sub,
    ring_empty && plan_done,
    ring_empty ? plan_q_seq : ring_q_seq[drain_idx],
    ring_empty ? plan_block_seq : ring_block_seq[drain_idx],
    ring_empty ? plan_bank : ring_bank[drain_idx],
    ring_empty ? plan_row0 : ring_row0[drain_idx],
    ring_empty ? plan_block : ring_block[drain_idx],
    ring_empty ? plan_kv_head : ring_kv_head[drain_idx]
  };

endmodule
