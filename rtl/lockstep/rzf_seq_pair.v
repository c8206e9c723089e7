// Sequencer lockstep pair. Each copy is a sequencer with its own commit
// controller, wired as in the top level, and the shadow copy runs two cycles
// behind the main one on delayed inputs. The main copy's outputs are delayed
// and compared with the shadow's. seq_done, the cmt_cmp_* copy of the commits
// and slot and bank releases, the fill requests and the drain commands leave
// only from the compared stream, so a job whose copies disagree never
// completes and no consumer outside the pair acts on a command that failed
// its comparison. The reload record keeps the newest compared checkpoint,
// and after a mismatch both copies are reloaded from it, the shadow two
// cycles after the main one. While the fault manager runs the self-test,
// both copies hold their fills and drains.
module rzf_seq_pair #(
    parameter RZF_HAS_SAFETY = 1
) (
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
    seq_slc_valid,
    seq_slc_ready,
    seq_slc_cmd,
    seq_slc_entry,
    seq_slc_tile_end,
    seq_slc_block_end,
    seq_ktile_valid,
    seq_ktile_ready,
    seq_ktile_slot,
    seq_ktile_opset,
    seq_vtile_valid,
    seq_vtile_ready,
    seq_vtile_slot,
    seq_vtile_opset,
    drn_valid,
    drn_ready,
    drn_bank,
    drn_sub,
    drn_head,
    drn_row_pos,
    drn_rows,
    drn_empty,
    drn_block_last,
    seq_drains_idle,
    seq_stall_kv,
    seq_stall_q,
    seq_stall_bank,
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
    cmt_cmp_valid,
    cmt_cmp_sub,
    cmt_cmp_last,
    cmt_cmp_wrbank,
    cmt_cmp_slot_release,
    cmt_cmp_bank_release,
    cmt_cmp_bank,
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
    cmt_replay_block_end,
    ls_mismatch,
    ls_selftest,
    ls_inject_cmp,
    ls_inject_shadow,
    flt_reload,
    flt_reload_drop_head,
    flt_reload_drop_q,
    flt_reload_drop_kv,
    flt_fill_hold,
    seq_rld_ok,
    seq_fill_idle
);
  // Shared constants, each module uses a few of them
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_prim.vh"
  `include "rzf_seq.vh"
  `include "rzf_commit.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam EPOCH_Q_W = RZF_Q_BUFS * SEQ_EPOCH_W;
  localparam EPOCH_KV_W = RZF_KV_SLOTS * SEQ_EPOCH_W;
  localparam REC_FLIP_W = CMT_REC_WORDS * SECDED_CODE_BITS;
  localparam DONE_DELAY = RZF_LS_DELAY + RZF_LS_CMP_LAT;

  input wire clk;
  input wire rst_n;

  // Job
  input wire [RZF_DESC_W-1:0] job_desc;
  input wire job_active;
  input wire job_start;
  input wire job_abort;
  input wire eng_clear;
  output wire seq_done;
  output wire seq_idle;

  // Fills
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
  input wire [SEQ_NONFINITE_W-1:0] fill_done_nonfinite;
  input wire flt_refetch;
  input wire flt_refetch_kind;
  input wire [SEQ_FILL_BUF_W-1:0] flt_refetch_buf;
  output wire seq_refetch_done;
  output wire [EPOCH_Q_W-1:0] buf_epoch_q;
  output wire [EPOCH_KV_W-1:0] buf_epoch_kv;

  // Slices and tile commands from the sequencer, towards the replay unit
  output wire seq_slc_valid;
  input wire seq_slc_ready;
  output wire [RZF_CMD_W-1:0] seq_slc_cmd;
  output wire [SEQ_RING_IDX_W-1:0] seq_slc_entry;
  output wire seq_slc_tile_end;
  output wire seq_slc_block_end;
  output wire seq_ktile_valid;
  input wire seq_ktile_ready;
  output wire [RZF_SLOT_W-1:0] seq_ktile_slot;
  output wire seq_ktile_opset;
  output wire seq_vtile_valid;
  input wire seq_vtile_ready;
  output wire [RZF_SLOT_W-1:0] seq_vtile_slot;
  output wire seq_vtile_opset;

  // Drains
  output wire drn_valid;
  input wire drn_ready;
  output wire [RZF_O_BANK_W-1:0] drn_bank;
  output wire [RZF_SUB_W-1:0] drn_sub;
  output wire [RZF_HEAD_W-1:0] drn_head;
  output wire [RZF_POS_W-1:0] drn_row_pos;
  output wire [SEQ_ROWS_W-1:0] drn_rows;
  output wire drn_empty;
  output wire drn_block_last;
  output wire seq_drains_idle;
  output wire seq_stall_kv;
  output wire seq_stall_q;
  output wire seq_stall_bank;

  // Commit controller inputs, with the slices as the arrays take them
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
  input wire sa_chk_valid;
  input wire [RZF_TAG_W-1:0] sa_chk_tag;
  input wire sa_chk_fail;
  input wire flt_flush;
  input wire wr_drain_done;
  input wire [REC_FLIP_W-1:0] rec_flip;
  input wire [CMT_REC_IDX_W-1:0] rec_rd_idx;
  output wire [SECDED_DATA_BITS-1:0] rec_rd_data;

  // Commits
  output wire cmt_valid;
  output wire [RZF_TAG_W-1:0] cmt_tag;
  output wire [RZF_SUB_W-1:0] cmt_sub;
  output wire [CMT_ENTRY_W-1:0] cmt_entry;
  output wire cmt_last;
  output wire [RZF_O_BANK_W-1:0] cmt_wrbank;
  output wire cmt_slot_release;
  output wire [RZF_SLOT_W-1:0] cmt_slot;
  output wire cmt_q_release;
  output wire cmt_qbuf;
  output wire cmt_bank_release;
  output wire [RZF_O_BANK_W-1:0] cmt_bank;
  output wire cmt_drain_room;
  output wire cmt_drains_idle;
  output wire cmt_halted;
  output wire cmt_timeout;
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

  // Compared commits and releases
  output wire cmt_cmp_valid;
  output wire [RZF_SUB_W-1:0] cmt_cmp_sub;
  output wire cmt_cmp_last;
  output wire [RZF_O_BANK_W-1:0] cmt_cmp_wrbank;
  output wire cmt_cmp_slot_release;
  output wire cmt_cmp_bank_release;
  output wire [RZF_O_BANK_W-1:0] cmt_cmp_bank;

  // Lockstep
  output wire ls_mismatch;
  input wire ls_selftest;
  input wire ls_inject_cmp;
  input wire ls_inject_shadow;

  // Reload
  input wire flt_reload;
  input wire flt_reload_drop_head;
  input wire [RZF_Q_BUFS-1:0] flt_reload_drop_q;
  input wire [RZF_KV_SLOTS-1:0] flt_reload_drop_kv;
  input wire flt_fill_hold;
  output wire seq_rld_ok;
  output wire seq_fill_idle;

  // Checkpoint and reload of the main copy
  wire [SEQ_CKP_W-1:0] main_ckp_data;
  wire main_rld_pulse;
  wire [SEQ_CKP_W-1:0] main_rld_data;
  wire main_cmt_uncorrectable;
  wire main_cmt_rec_corrected;

  // Main copy, its fills and drains towards the release queues
  wire main_seq_done;
  wire main_seq_idle;
  wire main_fill_valid;
  wire main_fill_ready;
  wire [SEQ_FILL_KIND_W-1:0] main_fill_kind;
  wire [SEQ_FILL_BUF_W-1:0] main_fill_buf;
  wire [RZF_HEAD_W-1:0] main_fill_kv_head;
  wire [RZF_POS_W-1:0] main_fill_block;
  wire [SEQ_FILL_TILE_W-1:0] main_fill_tile;
  wire [SEQ_EPOCH_W-1:0] main_fill_epoch;
  wire main_drn_valid;
  wire main_drn_ready;
  wire [RZF_O_BANK_W-1:0] main_drn_bank;
  wire [RZF_SUB_W-1:0] main_drn_sub;
  wire [RZF_HEAD_W-1:0] main_drn_head;
  wire [RZF_POS_W-1:0] main_drn_row_pos;
  wire [SEQ_ROWS_W-1:0] main_drn_rows;
  wire main_drn_empty;
  wire main_drn_block_last;

  // Parity errors of the release queues' heads
  wire fill_rel_error;
  wire drn_rel_error;

  // Fill and drain holds of the main copy
  wire main_fill_hold;
  wire main_drn_hold;

  rzf_seq u_main_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_desc           (job_desc),
      .job_active         (job_active),
      .job_start          (job_start),
      .job_abort          (job_abort),
      .eng_clear          (eng_clear),
      .seq_done           (main_seq_done),
      .seq_idle           (main_seq_idle),
      .fill_valid         (main_fill_valid),
      .fill_ready         (main_fill_ready),
      .fill_kind          (main_fill_kind),
      .fill_buf           (main_fill_buf),
      .fill_kv_head       (main_fill_kv_head),
      .fill_block         (main_fill_block),
      .fill_tile          (main_fill_tile),
      .fill_epoch         (main_fill_epoch),
      .fill_done          (fill_done),
      .fill_done_kind     (fill_done_kind),
      .fill_done_buf      (fill_done_buf),
      .fill_done_epoch    (fill_done_epoch),
      .fill_done_nonfinite(fill_done_nonfinite),
      .flt_refetch        (flt_refetch),
      .flt_refetch_kind   (flt_refetch_kind),
      .flt_refetch_buf    (flt_refetch_buf),
      .seq_refetch_done   (seq_refetch_done),
      .buf_epoch_q        (buf_epoch_q),
      .buf_epoch_kv       (buf_epoch_kv),
      .slc_valid          (seq_slc_valid),
      .slc_ready          (seq_slc_ready),
      .slc_cmd            (seq_slc_cmd),
      .slc_entry          (seq_slc_entry),
      .slc_tile_end       (seq_slc_tile_end),
      .slc_block_end      (seq_slc_block_end),
      .ktile_valid        (seq_ktile_valid),
      .ktile_ready        (seq_ktile_ready),
      .ktile_slot         (seq_ktile_slot),
      .ktile_opset        (seq_ktile_opset),
      .vtile_valid        (seq_vtile_valid),
      .vtile_ready        (seq_vtile_ready),
      .vtile_slot         (seq_vtile_slot),
      .vtile_opset        (seq_vtile_opset),
      .drn_valid          (main_drn_valid),
      .drn_ready          (main_drn_ready),
      .drn_bank           (main_drn_bank),
      .drn_sub            (main_drn_sub),
      .drn_head           (main_drn_head),
      .drn_row_pos        (main_drn_row_pos),
      .drn_rows           (main_drn_rows),
      .drn_empty          (main_drn_empty),
      .drn_block_last     (main_drn_block_last),
      .cmt_valid          (cmt_valid),
      .cmt_sub            (cmt_sub),
      .cmt_entry          (cmt_entry),
      .cmt_last           (cmt_last),
      .cmt_slot_release   (cmt_slot_release),
      .cmt_slot           (cmt_slot),
      .cmt_q_release      (cmt_q_release),
      .cmt_qbuf           (cmt_qbuf),
      .cmt_bank_release   (cmt_bank_release),
      .cmt_drain_room     (cmt_drain_room),
      .cmt_drains_idle    (cmt_drains_idle),
      .cmt_halted         (cmt_halted),
      .drn_hold           (main_drn_hold),
      .seq_stall_kv       (seq_stall_kv),
      .seq_stall_q        (seq_stall_q),
      .seq_stall_bank     (seq_stall_bank),
      .fill_hold          (main_fill_hold),
      .ckp_data           (main_ckp_data),
      .rld_pulse          (main_rld_pulse),
      .rld_data           (main_rld_data)
  );

  rzf_commit #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_main_commit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_start           (job_start),
      .eng_clear           (eng_clear),
      .cfg_deadline_margin (cfg_deadline_margin),
      .err_pending         (err_pending),
      .slc_valid           (slc_valid),
      .slc_ready           (slc_ready),
      .slc_cmd             (slc_cmd),
      .slc_entry           (slc_entry),
      .slc_tile_end        (slc_tile_end),
      .slc_block_end       (slc_block_end),
      .oa_done             (oa_done),
      .oa_done_tag         (oa_done_tag),
      .oa_done_fail        (oa_done_fail),
      .sa_chk_valid        (sa_chk_valid),
      .sa_chk_tag          (sa_chk_tag),
      .sa_chk_fail         (sa_chk_fail),
      .flt_flush           (flt_flush),
      .rld_pulse           (main_rld_pulse),
      .drn_valid           (main_drn_valid),
      .drn_ready           (main_drn_ready),
      .drn_bank            (main_drn_bank),
      .drn_block_last      (main_drn_block_last),
      .wr_drain_done       (wr_drain_done),
      .rec_flip            (rec_flip),
      .rec_rd_idx          (rec_rd_idx),
      .rec_rd_data         (rec_rd_data),
      .cmt_valid           (cmt_valid),
      .cmt_tag             (cmt_tag),
      .cmt_sub             (cmt_sub),
      .cmt_entry           (cmt_entry),
      .cmt_last            (cmt_last),
      .cmt_wrbank          (cmt_wrbank),
      .cmt_slot_release    (cmt_slot_release),
      .cmt_slot            (cmt_slot),
      .cmt_q_release       (cmt_q_release),
      .cmt_qbuf            (cmt_qbuf),
      .cmt_bank_release    (cmt_bank_release),
      .cmt_bank            (cmt_bank),
      .cmt_drain_room      (cmt_drain_room),
      .cmt_drains_idle     (cmt_drains_idle),
      .cmt_halted          (cmt_halted),
      .cmt_timeout         (cmt_timeout),
      .cmt_uncorrectable   (main_cmt_uncorrectable),
      .cmt_rec_corrected   (main_cmt_rec_corrected),
      .cmt_head_valid      (cmt_head_valid),
      .cmt_head_slot       (cmt_head_slot),
      .cmt_head_qbuf       (cmt_head_qbuf),
      .cmt_replay_valid    (cmt_replay_valid),
      .cmt_replay_cmd      (cmt_replay_cmd),
      .cmt_replay_entry    (cmt_replay_entry),
      .cmt_replay_tile_end (cmt_replay_tile_end),
      .cmt_replay_block_end(cmt_replay_block_end)
  );

  generate
    if (RZF_HAS_SAFETY == 0) begin : g_single
      assign seq_done = main_seq_done;
      assign main_fill_hold = flt_fill_hold;
      assign main_drn_hold = err_pending;
      assign ls_mismatch = 1'b0;
      assign fill_rel_error = 1'b0;
      assign drn_rel_error = 1'b0;
      assign cmt_cmp_valid = cmt_valid;
      assign cmt_cmp_sub = cmt_sub;
      assign cmt_cmp_last = cmt_last;
      assign cmt_cmp_wrbank = cmt_wrbank;
      assign cmt_cmp_slot_release = cmt_valid & cmt_slot_release;
      assign cmt_cmp_bank_release = cmt_bank_release;
      assign cmt_cmp_bank = cmt_bank;
      assign cmt_uncorrectable = main_cmt_uncorrectable;
      assign cmt_rec_corrected = main_cmt_rec_corrected;
      assign seq_rld_ok = 1'b0;
      assign main_rld_pulse = 1'b0;
      assign main_rld_data = {SEQ_CKP_W{1'b0}};

      // Fills and drains as the copy makes them, except in the cycle of
      // eng_clear. The read DMA would take a fill then into a queue that the
      // clear does not reach, and the release queues offer nothing then either.
      assign fill_valid = main_fill_valid & ~eng_clear;
      assign main_fill_ready = fill_ready & ~eng_clear;
      assign fill_kind = main_fill_kind;
      assign fill_buf = main_fill_buf;
      assign fill_kv_head = main_fill_kv_head;
      assign fill_block = main_fill_block;
      assign fill_tile = main_fill_tile;
      assign fill_epoch = main_fill_epoch;
      assign drn_valid = main_drn_valid & ~eng_clear;
      assign main_drn_ready = drn_ready & ~eng_clear;
      assign drn_bank = main_drn_bank;
      assign drn_sub = main_drn_sub;
      assign drn_head = main_drn_head;
      assign drn_row_pos = main_drn_row_pos;
      assign drn_rows = main_drn_rows;
      assign drn_empty = main_drn_empty;
      assign drn_block_last = main_drn_block_last;
      assign seq_drains_idle = cmt_drains_idle;
      assign seq_fill_idle = !fill_valid;

      assign seq_idle = main_seq_idle;

      // Test and reload inputs of an absent pair
      /* verilator lint_off UNUSEDSIGNAL */
      wire ls_unused = ls_selftest | ls_inject_cmp | ls_inject_shadow | flt_reload |
          flt_reload_drop_head | (|flt_reload_drop_q) | (|flt_reload_drop_kv) | (|main_ckp_data) |
          fill_rel_error | drn_rel_error;
      /* verilator lint_on UNUSEDSIGNAL */

    end else begin : g_pair
      localparam IN_W = 5 + RZF_DESC_W + 1 + SEQ_FILL_KIND_W + SEQ_FILL_BUF_W + SEQ_EPOCH_W
          + SEQ_NONFINITE_W + 2 + SEQ_FILL_BUF_W + 4 + 32 + 3 + RZF_CMD_W + CMT_ENTRY_W + 3
          + RZF_TAG_W + 2 + RZF_TAG_W + 3 + REC_FLIP_W + CMT_REC_IDX_W + 3 + SEQ_CKP_W;
      localparam ST_LEFT_W = 8;
      localparam [ST_LEFT_W-1:0] ST_LAST = RZF_LS_ST_CYCLES - 1;
      localparam FILL_W = SEQ_FILL_KIND_W + SEQ_FILL_BUF_W + RZF_HEAD_W + RZF_POS_W
          + SEQ_FILL_TILE_W + SEQ_EPOCH_W;
      localparam SLC_W = RZF_CMD_W + SEQ_RING_IDX_W + 2;
      localparam TILE_W = RZF_SLOT_W + 1;
      localparam DRN_W = RZF_O_BANK_W + RZF_SUB_W + RZF_HEAD_W + RZF_POS_W + SEQ_ROWS_W + 2;
      localparam CMT_W = RZF_TAG_W + RZF_SUB_W + CMT_ENTRY_W + 1 + RZF_O_BANK_W + 1 + RZF_SLOT_W
          + 2;
      localparam REPLAY_W = RZF_CMD_W + CMT_ENTRY_W + 2;
      localparam SEQ_OUT_W = 3 + FILL_W + 1 + EPOCH_Q_W + EPOCH_KV_W + 1 + SLC_W + 2 * (1 + TILE_W)
          + 1 + DRN_W + 3 + SEQ_CKP_W;
      localparam CMT_OUT_W = SECDED_DATA_BITS + 1 + CMT_W + 1 + RZF_O_BANK_W + 6 + 1 + RZF_SLOT_W
          + 1 + 1 + REPLAY_W;
      localparam OUT_W = SEQ_OUT_W + CMT_OUT_W;

      // The commit fields and the bank release sit above the levels, the head
      // and the replay command at the low end of the compared vector
      localparam ACT_LSB = REPLAY_W + 1 + RZF_SLOT_W + 1 + 1 + 6;
      localparam ACT_W = 1 + CMT_W + 1 + RZF_O_BANK_W;

      // The checkpoint sits above the commit record's read word
      localparam CKP_LSB = ACT_LSB + ACT_W + SECDED_DATA_BITS;

      // Self-test window, counted as the comparator counts its walk and
      // report, whose mismatches block nothing (cmp_fault). The fault
      // manager holds the fills from the start to the end of the self-test,
      // and we hold the drains with them, because a block without key tiles
      // drains without a fill. Outside the self-test flt_fill_hold is high
      // only while err_pending already holds the drains.
      reg [ST_LEFT_W-1:0] st_left;
      wire st_busy = st_left != {ST_LEFT_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          st_left <= {ST_LEFT_W{1'b0}};
        end else if (ls_selftest & ~st_busy) begin
          st_left <= ST_LAST;
        end else if (st_busy) begin
          st_left <= st_left - 1'b1;
        end
      end

      assign main_fill_hold = flt_fill_hold;
      assign main_drn_hold  = err_pending | flt_fill_hold;

      // Shadow inputs, job_start first
      wire [IN_W-1:0] ls_in_main = {
        job_start,
        job_active,
        job_abort,
        eng_clear,
        main_fill_ready,
        job_desc,
        fill_done,
        fill_done_kind,
        fill_done_buf,
        fill_done_epoch,
        fill_done_nonfinite,
        flt_refetch,
        flt_refetch_kind,
        flt_refetch_buf,
        seq_slc_ready,
        seq_ktile_ready,
        seq_vtile_ready,
        main_drn_ready,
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
        wr_drain_done,
        rec_flip,
        rec_rd_idx,
        main_fill_hold,
        main_drn_hold,
        main_rld_pulse,
        main_rld_data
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

      wire sh_job_start_delayed;
      wire sh_job_active;
      wire sh_job_abort;
      wire sh_eng_clear;
      wire sh_fill_ready;
      wire [RZF_DESC_W-1:0] sh_job_desc;
      wire sh_fill_done;
      wire [SEQ_FILL_KIND_W-1:0] sh_fill_done_kind;
      wire [SEQ_FILL_BUF_W-1:0] sh_fill_done_buf;
      wire [SEQ_EPOCH_W-1:0] sh_fill_done_epoch;
      wire [SEQ_NONFINITE_W-1:0] sh_fill_done_nonfinite;
      wire sh_flt_refetch;
      wire sh_flt_refetch_kind;
      wire [SEQ_FILL_BUF_W-1:0] sh_flt_refetch_buf;
      wire sh_seq_slc_ready;
      wire sh_seq_ktile_ready;
      wire sh_seq_vtile_ready;
      wire sh_drn_ready;
      wire [31:0] sh_cfg_deadline_margin;
      wire sh_err_pending;
      wire sh_slc_valid;
      wire sh_slc_ready;
      wire [RZF_CMD_W-1:0] sh_slc_cmd;
      wire [CMT_ENTRY_W-1:0] sh_slc_entry;
      wire sh_slc_tile_end;
      wire sh_slc_block_end;
      wire sh_oa_done;
      wire [RZF_TAG_W-1:0] sh_oa_done_tag;
      wire sh_oa_done_fail;
      wire sh_sa_chk_valid;
      wire [RZF_TAG_W-1:0] sh_sa_chk_tag;
      wire sh_sa_chk_fail;
      wire sh_flt_flush;
      wire sh_wr_drain_done;
      wire [REC_FLIP_W-1:0] sh_rec_flip;
      wire [CMT_REC_IDX_W-1:0] sh_rec_rd_idx;
      wire sh_fill_hold;
      wire sh_drn_hold;
      wire sh_rld_pulse;
      wire [SEQ_CKP_W-1:0] sh_rld_data;

      assign {
        sh_job_start_delayed,
        sh_job_active,
        sh_job_abort,
        sh_eng_clear,
        sh_fill_ready,
        sh_job_desc,
        sh_fill_done,
        sh_fill_done_kind,
        sh_fill_done_buf,
        sh_fill_done_epoch,
        sh_fill_done_nonfinite,
        sh_flt_refetch,
        sh_flt_refetch_kind,
        sh_flt_refetch_buf,
        sh_seq_slc_ready,
        sh_seq_ktile_ready,
        sh_seq_vtile_ready,
        sh_drn_ready,
        sh_cfg_deadline_margin,
        sh_err_pending,
        sh_slc_valid,
        sh_slc_ready,
        sh_slc_cmd,
        sh_slc_entry,
        sh_slc_tile_end,
        sh_slc_block_end,
        sh_oa_done,
        sh_oa_done_tag,
        sh_oa_done_fail,
        sh_sa_chk_valid,
        sh_sa_chk_tag,
        sh_sa_chk_fail,
        sh_flt_flush,
        sh_wr_drain_done,
        sh_rec_flip,
        sh_rec_rd_idx,
        sh_fill_hold,
        sh_drn_hold,
        sh_rld_pulse,
        sh_rld_data
      } = ls_in_delayed;

      // The injected flip lands on job_start, which restarts the shadow's
      // planner in any state, so every injection shows on the outputs
      wire sh_job_start = sh_job_start_delayed ^ ls_inject_shadow;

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
      wire sh_seq_done;
      wire sh_seq_idle;
      wire sh_fill_valid;
      wire [SEQ_FILL_KIND_W-1:0] sh_fill_kind;
      wire [SEQ_FILL_BUF_W-1:0] sh_fill_buf;
      wire [RZF_HEAD_W-1:0] sh_fill_kv_head;
      wire [RZF_POS_W-1:0] sh_fill_block;
      wire [SEQ_FILL_TILE_W-1:0] sh_fill_tile;
      wire [SEQ_EPOCH_W-1:0] sh_fill_epoch;
      wire sh_seq_refetch_done;
      wire [EPOCH_Q_W-1:0] sh_buf_epoch_q;
      wire [EPOCH_KV_W-1:0] sh_buf_epoch_kv;
      wire sh_seq_slc_valid;
      wire [RZF_CMD_W-1:0] sh_seq_slc_cmd;
      wire [SEQ_RING_IDX_W-1:0] sh_seq_slc_entry;
      wire sh_seq_slc_tile_end;
      wire sh_seq_slc_block_end;
      wire sh_seq_ktile_valid;
      wire [RZF_SLOT_W-1:0] sh_seq_ktile_slot;
      wire sh_seq_ktile_opset;
      wire sh_seq_vtile_valid;
      wire [RZF_SLOT_W-1:0] sh_seq_vtile_slot;
      wire sh_seq_vtile_opset;
      wire sh_drn_valid;
      wire [RZF_O_BANK_W-1:0] sh_drn_bank;
      wire [RZF_SUB_W-1:0] sh_drn_sub;
      wire [RZF_HEAD_W-1:0] sh_drn_head;
      wire [RZF_POS_W-1:0] sh_drn_row_pos;
      wire [SEQ_ROWS_W-1:0] sh_drn_rows;
      wire sh_drn_empty;
      wire sh_drn_block_last;
      wire sh_seq_stall_kv;
      wire sh_seq_stall_q;
      wire sh_seq_stall_bank;
      wire [SECDED_DATA_BITS-1:0] sh_rec_rd_data;
      wire [SEQ_CKP_W-1:0] sh_ckp_data;
      wire sh_cmt_valid;
      wire [RZF_TAG_W-1:0] sh_cmt_tag;
      wire [RZF_SUB_W-1:0] sh_cmt_sub;
      wire [CMT_ENTRY_W-1:0] sh_cmt_entry;
      wire sh_cmt_last;
      wire [RZF_O_BANK_W-1:0] sh_cmt_wrbank;
      wire sh_cmt_slot_release;
      wire [RZF_SLOT_W-1:0] sh_cmt_slot;
      wire sh_cmt_q_release;
      wire sh_cmt_qbuf;
      wire sh_cmt_bank_release;
      wire [RZF_O_BANK_W-1:0] sh_cmt_bank;
      wire sh_cmt_drain_room;
      wire sh_cmt_drains_idle;
      wire sh_cmt_halted;
      wire sh_cmt_timeout;
      wire sh_cmt_uncorrectable;
      wire sh_cmt_rec_corrected;
      wire sh_cmt_head_valid;
      wire [RZF_SLOT_W-1:0] sh_cmt_head_slot;
      wire sh_cmt_head_qbuf;
      wire sh_cmt_replay_valid;
      wire [RZF_CMD_W-1:0] sh_cmt_replay_cmd;
      wire [CMT_ENTRY_W-1:0] sh_cmt_replay_entry;
      wire sh_cmt_replay_tile_end;
      wire sh_cmt_replay_block_end;

      rzf_seq u_shadow_seq (
          .clk                (clk),
          .rst_n              (sh_rst_n),
          .job_desc           (sh_job_desc),
          .job_active         (sh_job_active),
          .job_start          (sh_job_start),
          .job_abort          (sh_job_abort),
          .eng_clear          (sh_eng_clear),
          .seq_done           (sh_seq_done),
          .seq_idle           (sh_seq_idle),
          .fill_valid         (sh_fill_valid),
          .fill_ready         (sh_fill_ready),
          .fill_kind          (sh_fill_kind),
          .fill_buf           (sh_fill_buf),
          .fill_kv_head       (sh_fill_kv_head),
          .fill_block         (sh_fill_block),
          .fill_tile          (sh_fill_tile),
          .fill_epoch         (sh_fill_epoch),
          .fill_done          (sh_fill_done),
          .fill_done_kind     (sh_fill_done_kind),
          .fill_done_buf      (sh_fill_done_buf),
          .fill_done_epoch    (sh_fill_done_epoch),
          .fill_done_nonfinite(sh_fill_done_nonfinite),
          .flt_refetch        (sh_flt_refetch),
          .flt_refetch_kind   (sh_flt_refetch_kind),
          .flt_refetch_buf    (sh_flt_refetch_buf),
          .seq_refetch_done   (sh_seq_refetch_done),
          .buf_epoch_q        (sh_buf_epoch_q),
          .buf_epoch_kv       (sh_buf_epoch_kv),
          .slc_valid          (sh_seq_slc_valid),
          .slc_ready          (sh_seq_slc_ready),
          .slc_cmd            (sh_seq_slc_cmd),
          .slc_entry          (sh_seq_slc_entry),
          .slc_tile_end       (sh_seq_slc_tile_end),
          .slc_block_end      (sh_seq_slc_block_end),
          .ktile_valid        (sh_seq_ktile_valid),
          .ktile_ready        (sh_seq_ktile_ready),
          .ktile_slot         (sh_seq_ktile_slot),
          .ktile_opset        (sh_seq_ktile_opset),
          .vtile_valid        (sh_seq_vtile_valid),
          .vtile_ready        (sh_seq_vtile_ready),
          .vtile_slot         (sh_seq_vtile_slot),
          .vtile_opset        (sh_seq_vtile_opset),
          .drn_valid          (sh_drn_valid),
          .drn_ready          (sh_drn_ready),
          .drn_bank           (sh_drn_bank),
          .drn_sub            (sh_drn_sub),
          .drn_head           (sh_drn_head),
          .drn_row_pos        (sh_drn_row_pos),
          .drn_rows           (sh_drn_rows),
          .drn_empty          (sh_drn_empty),
          .drn_block_last     (sh_drn_block_last),
          .cmt_valid          (sh_cmt_valid),
          .cmt_sub            (sh_cmt_sub),
          .cmt_entry          (sh_cmt_entry),
          .cmt_last           (sh_cmt_last),
          .cmt_slot_release   (sh_cmt_slot_release),
          .cmt_slot           (sh_cmt_slot),
          .cmt_q_release      (sh_cmt_q_release),
          .cmt_qbuf           (sh_cmt_qbuf),
          .cmt_bank_release   (sh_cmt_bank_release),
          .cmt_drain_room     (sh_cmt_drain_room),
          .cmt_drains_idle    (sh_cmt_drains_idle),
          .cmt_halted         (sh_cmt_halted),
          .drn_hold           (sh_drn_hold),
          .seq_stall_kv       (sh_seq_stall_kv),
          .seq_stall_q        (sh_seq_stall_q),
          .seq_stall_bank     (sh_seq_stall_bank),
          .fill_hold          (sh_fill_hold),
          .ckp_data           (sh_ckp_data),
          .rld_pulse          (sh_rld_pulse),
          .rld_data           (sh_rld_data)
      );

      rzf_commit #(
          .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
      ) u_shadow_commit (
          .clk                 (clk),
          .rst_n               (sh_rst_n),
          .job_desc            (sh_job_desc),
          .job_start           (sh_job_start),
          .eng_clear           (sh_eng_clear),
          .cfg_deadline_margin (sh_cfg_deadline_margin),
          .err_pending         (sh_err_pending),
          .slc_valid           (sh_slc_valid),
          .slc_ready           (sh_slc_ready),
          .slc_cmd             (sh_slc_cmd),
          .slc_entry           (sh_slc_entry),
          .slc_tile_end        (sh_slc_tile_end),
          .slc_block_end       (sh_slc_block_end),
          .oa_done             (sh_oa_done),
          .oa_done_tag         (sh_oa_done_tag),
          .oa_done_fail        (sh_oa_done_fail),
          .sa_chk_valid        (sh_sa_chk_valid),
          .sa_chk_tag          (sh_sa_chk_tag),
          .sa_chk_fail         (sh_sa_chk_fail),
          .flt_flush           (sh_flt_flush),
          .rld_pulse           (sh_rld_pulse),
          .drn_valid           (sh_drn_valid),
          .drn_ready           (sh_drn_ready),
          .drn_bank            (sh_drn_bank),
          .drn_block_last      (sh_drn_block_last),
          .wr_drain_done       (sh_wr_drain_done),
          .rec_flip            (sh_rec_flip),
          .rec_rd_idx          (sh_rec_rd_idx),
          .rec_rd_data         (sh_rec_rd_data),
          .cmt_valid           (sh_cmt_valid),
          .cmt_tag             (sh_cmt_tag),
          .cmt_sub             (sh_cmt_sub),
          .cmt_entry           (sh_cmt_entry),
          .cmt_last            (sh_cmt_last),
          .cmt_wrbank          (sh_cmt_wrbank),
          .cmt_slot_release    (sh_cmt_slot_release),
          .cmt_slot            (sh_cmt_slot),
          .cmt_q_release       (sh_cmt_q_release),
          .cmt_qbuf            (sh_cmt_qbuf),
          .cmt_bank_release    (sh_cmt_bank_release),
          .cmt_bank            (sh_cmt_bank),
          .cmt_drain_room      (sh_cmt_drain_room),
          .cmt_drains_idle     (sh_cmt_drains_idle),
          .cmt_halted          (sh_cmt_halted),
          .cmt_timeout         (sh_cmt_timeout),
          .cmt_uncorrectable   (sh_cmt_uncorrectable),
          .cmt_rec_corrected   (sh_cmt_rec_corrected),
          .cmt_head_valid      (sh_cmt_head_valid),
          .cmt_head_slot       (sh_cmt_head_slot),
          .cmt_head_qbuf       (sh_cmt_head_qbuf),
          .cmt_replay_valid    (sh_cmt_replay_valid),
          .cmt_replay_cmd      (sh_cmt_replay_cmd),
          .cmt_replay_entry    (sh_cmt_replay_entry),
          .cmt_replay_tile_end (sh_cmt_replay_tile_end),
          .cmt_replay_block_end(sh_cmt_replay_block_end)
      );

      // Compared outputs, seq_done first
      wire [OUT_W-1:0] ls_out_main = {
        main_seq_done,
        main_seq_idle,
        main_fill_valid,
        {FILL_W{main_fill_valid}} & {
          main_fill_kind,
          main_fill_buf,
          main_fill_kv_head,
          main_fill_block,
          main_fill_tile,
          main_fill_epoch
        },
        seq_refetch_done,
        buf_epoch_q,
        buf_epoch_kv,
        seq_slc_valid,
        {SLC_W{seq_slc_valid}} & {seq_slc_cmd, seq_slc_entry, seq_slc_tile_end, seq_slc_block_end},
        seq_ktile_valid,
        {TILE_W{seq_ktile_valid}} & {seq_ktile_slot, seq_ktile_opset},
        seq_vtile_valid,
        {TILE_W{seq_vtile_valid}} & {seq_vtile_slot, seq_vtile_opset},
        main_drn_valid,
        {DRN_W{main_drn_valid}} & {
          main_drn_bank,
          main_drn_sub,
          main_drn_head,
          main_drn_row_pos,
          main_drn_rows,
          main_drn_empty,
          main_drn_block_last
        },
        seq_stall_kv,
        seq_stall_q,
        seq_stall_bank,
        main_ckp_data,
        rec_rd_data,
        cmt_valid,
        {CMT_W{cmt_valid}} & {
          cmt_tag,
          cmt_sub,
          cmt_entry,
          cmt_last,
          cmt_wrbank,
          cmt_slot_release,
          cmt_slot,
          cmt_q_release,
          cmt_qbuf
        },
        cmt_bank_release,
        {RZF_O_BANK_W{cmt_bank_release}} & cmt_bank,
        cmt_drain_room,
        cmt_drains_idle,
        cmt_halted,
        cmt_timeout,
        main_cmt_uncorrectable,
        // A corrected record word is repaired inside its copy and changes
        // nothing else, so it is reported but not compared
        1'b0,
        cmt_head_valid,
        {RZF_SLOT_W + 1{cmt_head_valid}} & {cmt_head_slot, cmt_head_qbuf},
        cmt_replay_valid,
        {REPLAY_W{cmt_replay_valid}}
            & {cmt_replay_cmd, cmt_replay_entry, cmt_replay_tile_end, cmt_replay_block_end}
      };
      wire [OUT_W-1:0] ls_out_shadow = {
        sh_seq_done,
        sh_seq_idle,
        sh_fill_valid,
        {FILL_W{sh_fill_valid}} & {
          sh_fill_kind, sh_fill_buf, sh_fill_kv_head, sh_fill_block, sh_fill_tile, sh_fill_epoch
        },
        sh_seq_refetch_done,
        sh_buf_epoch_q,
        sh_buf_epoch_kv,
        sh_seq_slc_valid,
        {SLC_W{sh_seq_slc_valid}}
            & {sh_seq_slc_cmd, sh_seq_slc_entry, sh_seq_slc_tile_end, sh_seq_slc_block_end},
        sh_seq_ktile_valid,
        {TILE_W{sh_seq_ktile_valid}} & {sh_seq_ktile_slot, sh_seq_ktile_opset},
        sh_seq_vtile_valid,
        {TILE_W{sh_seq_vtile_valid}} & {sh_seq_vtile_slot, sh_seq_vtile_opset},
        sh_drn_valid,
        {DRN_W{sh_drn_valid}} & {
          sh_drn_bank,
          sh_drn_sub,
          sh_drn_head,
          sh_drn_row_pos,
          sh_drn_rows,
          sh_drn_empty,
          sh_drn_block_last
        },
        sh_seq_stall_kv,
        sh_seq_stall_q,
        sh_seq_stall_bank,
        sh_ckp_data,
        sh_rec_rd_data,
        sh_cmt_valid,
        {CMT_W{sh_cmt_valid}} & {
          sh_cmt_tag,
          sh_cmt_sub,
          sh_cmt_entry,
          sh_cmt_last,
          sh_cmt_wrbank,
          sh_cmt_slot_release,
          sh_cmt_slot,
          sh_cmt_q_release,
          sh_cmt_qbuf
        },
        sh_cmt_bank_release,
        {RZF_O_BANK_W{sh_cmt_bank_release}} & sh_cmt_bank,
        sh_cmt_drain_room,
        sh_cmt_drains_idle,
        sh_cmt_halted,
        sh_cmt_timeout,
        sh_cmt_uncorrectable,
        1'b0,
        sh_cmt_head_valid,
        {RZF_SLOT_W + 1{sh_cmt_head_valid}} & {sh_cmt_head_slot, sh_cmt_head_qbuf},
        sh_cmt_replay_valid,
        {REPLAY_W{sh_cmt_replay_valid}} & {
          sh_cmt_replay_cmd, sh_cmt_replay_entry, sh_cmt_replay_tile_end, sh_cmt_replay_block_end
        }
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

      // Reload timing. The comparator is off in the pulse cycle and the two
      // after it, while the delayed main outputs and the shadow outputs come
      // from different sides of the reload, and the blocking flop clears four
      // cycles after the pulse.
      reg [3:0] rld_hist;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rld_hist <= 4'b0000;
        end else begin
          rld_hist <= {rld_hist[2:0], flt_reload};
        end
      end

      wire rld_mask = flt_reload | rld_hist[0] | rld_hist[1];
      wire rld_end = rld_hist[3];
      wire cmp_mismatch;

      rzf_ls_cmp #(
          .WIDTH(OUT_W)
      ) u_cmp (
          .clk          (clk),
          .rst_n        (rst_n),
          .cmp_enable   (ls_cmp_enable & ~rld_mask),
          .cmp_main     (ls_out_delayed),
          .cmp_shadow   (ls_out_shadow),
          .ls_selftest  (ls_selftest),
          .ls_inject_cmp(ls_inject_cmp),
          .ls_mismatch  (cmp_mismatch)
      );

      // A command that fails its parity in a release queue counts as a
      // mismatch of the pair, one cycle after the queue dropped it
      reg rel_error_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rel_error_q <= 1'b0;
        end else begin
          rel_error_q <= fill_rel_error | drn_rel_error;
        end
      end

      assign ls_mismatch = cmp_mismatch | rel_error_q;

      // Compared stream. A mismatch blocks every later action until the next
      // job_start or eng_clear or the end of a reload, because the copies may
      // agree again by the time the main copy makes its next one. The walk's
      // mismatches fail only their own cycles, in which the copies hand out
      // nothing.
      reg  cmp_blocked;
      wire cmp_fault = (cmp_mismatch & ~st_busy) | rel_error_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmp_blocked <= 1'b0;
        end else if (cmp_fault) begin
          cmp_blocked <= 1'b1;
        end else if (eng_clear | job_start | rld_end) begin
          cmp_blocked <= 1'b0;
        end
      end

      wire cmp_pass = ~ls_mismatch & ~cmp_blocked;

      // Compared completion
      wire done_delayed;

      rzf_ls_delay #(
          .WIDTH(1),
          .DEPTH(DONE_DELAY)
      ) u_done_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (main_seq_done),
          .delay_out(done_delayed)
      );

      assign seq_done = done_delayed & cmp_pass;

      // Compared commits and releases, taken from the comparator's input and
      // held for its latency. An action made up to DONE_DELAY cycles before
      // an eng_clear is dropped as well, as the scratchpad guard would have
      // dropped it at the clear, so that no stale commit marks a region of
      // the next run.
      wire [ACT_W-1:0] act_delayed;
      wire act_cmt_valid;
      wire [RZF_TAG_W-1:0] act_cmt_tag;
      wire [RZF_SUB_W-1:0] act_cmt_sub;
      wire [CMT_ENTRY_W-1:0] act_cmt_entry;
      wire act_cmt_last;
      wire [RZF_O_BANK_W-1:0] act_cmt_wrbank;
      wire act_cmt_slot_release;
      wire [RZF_SLOT_W-1:0] act_cmt_slot;
      wire act_cmt_q_release;
      wire act_cmt_qbuf;
      wire act_bank_release;
      wire [RZF_O_BANK_W-1:0] act_bank;
      reg [DONE_DELAY-1:0] act_clear_seen;

      rzf_ls_delay #(
          .WIDTH(ACT_W),
          .DEPTH(RZF_LS_CMP_LAT)
      ) u_act_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (ls_out_delayed[ACT_LSB+:ACT_W]),
          .delay_out(act_delayed)
      );

      assign {
        act_cmt_valid,
        act_cmt_tag,
        act_cmt_sub,
        act_cmt_entry,
        act_cmt_last,
        act_cmt_wrbank,
        act_cmt_slot_release,
        act_cmt_slot,
        act_cmt_q_release,
        act_cmt_qbuf,
        act_bank_release,
        act_bank
      } = act_delayed;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          act_clear_seen <= {DONE_DELAY{1'b0}};
        end else begin
          act_clear_seen <= {act_clear_seen[DONE_DELAY-2:0], eng_clear};
        end
      end

      wire act_pass = cmp_pass & ~eng_clear & ~(|act_clear_seen);

      assign cmt_cmp_valid = act_cmt_valid & act_pass;
      assign cmt_cmp_sub = act_cmt_sub;
      assign cmt_cmp_last = act_cmt_last;
      assign cmt_cmp_wrbank = act_cmt_wrbank;
      assign cmt_cmp_slot_release = act_cmt_slot_release & act_pass;

      // Reload record, written from the compared checkpoint with the same
      // gating as the compared commits
      wire [SEQ_CKP_W-1:0] ckp_delayed;
      wire [SEQ_CKP_W-1:0] rec_ckp;
      wire rec_corrected;
      wire rec_uncorrectable;
      wire rec_bad;

      rzf_ls_delay #(
          .WIDTH(SEQ_CKP_W),
          .DEPTH(RZF_LS_CMP_LAT)
      ) u_ckp_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (ls_out_delayed[CKP_LSB+:SEQ_CKP_W]),
          .delay_out(ckp_delayed)
      );

      rzf_reload_rec #(
          .WIDTH(SEQ_CKP_W)
      ) u_record (
          .clk              (clk),
          .rst_n            (rst_n),
          .rec_clear        (eng_clear | job_start),
          .rec_we           (act_pass),
          .rec_wr_data      (ckp_delayed),
          .rec_rd_data      (rec_ckp),
          .rec_corrected    (rec_corrected),
          .rec_uncorrectable(rec_uncorrectable),
          .rec_bad          (rec_bad)
      );

      assign cmt_uncorrectable = main_cmt_uncorrectable | rec_uncorrectable;
      assign cmt_rec_corrected = main_cmt_rec_corrected | sh_cmt_rec_corrected | rec_corrected;

      // The record holds the running job once a checkpoint taken after its
      // job_start has been written
      reg [DONE_DELAY:0] rec_start_seen;
      reg rec_valid;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_start_seen <= {(DONE_DELAY + 1) {1'b0}};
          rec_valid <= 1'b0;
        end else begin
          rec_start_seen <= {rec_start_seen[DONE_DELAY-1:0], job_start};
          if (eng_clear | job_start) begin
            rec_valid <= 1'b0;
          end else if (act_pass & ~(|rec_start_seen)) begin
            rec_valid <= 1'b1;
          end
        end
      end

      // Fills handed out in the four cycles before a mismatch or since have
      // not been vouched for by their comparison
      wire fill_fire = fill_valid & fill_ready;
      reg [DONE_DELAY-1:0] fill_seen;
      reg fill_unsafe;
      wire cmp_failed = cmp_fault | cmp_blocked;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          fill_seen   <= {DONE_DELAY{1'b0}};
          fill_unsafe <= 1'b0;
        end else begin
          fill_seen <= {fill_seen[DONE_DELAY-2:0], fill_fire};
          if (eng_clear | job_start | rld_end) begin
            fill_unsafe <= 1'b0;
          end else if (cmp_failed) begin
            fill_unsafe <= fill_unsafe | fill_fire | (|fill_seen);
          end
        end
      end

      // Drains the record shows handed out that will never leave. A drain
      // that passed its comparison is in the record and is waited for. One
      // dropped at its verdict is in the record only if the main copy had
      // made it but not handed it over in the cycle of the record's
      // checkpoint, so the pair keeps that fact beside the record. A drain
      // dropped on its parity had passed, so it is in the record.
      reg [DONE_DELAY-1:0] drn_wait_seen;
      reg rec_drn_wait;
      reg drain_lost;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drn_wait_seen <= {DONE_DELAY{1'b0}};
          rec_drn_wait <= 1'b0;
          drain_lost <= 1'b0;
        end else begin
          drn_wait_seen <= {drn_wait_seen[DONE_DELAY-2:0], main_drn_valid & ~main_drn_ready};
          if (eng_clear | job_start) begin
            rec_drn_wait <= 1'b0;
          end else if (act_pass) begin
            rec_drn_wait <= drn_wait_seen[DONE_DELAY-1];
          end
          if (eng_clear | job_start) begin
            drain_lost <= 1'b0;
          end else if (drn_rel_error) begin
            drain_lost <= 1'b1;
          end else if (rld_end) begin
            drain_lost <= 1'b0;
          end
        end
      end

      assign seq_rld_ok = rec_valid & ~rec_bad & ~rec_drn_wait & ~drain_lost;

      // Reload data: the record with the abandoned buffers no longer full
      wire [RZF_SLOT_W-1:0] rec_slot = rec_ckp[SEQ_CKP_TSEQ_LSB+:RZF_SLOT_W];
      wire [RZF_KV_SLOTS-1:0] drop_head = flt_reload_drop_head ?
          ({{(RZF_KV_SLOTS - 1) {1'b0}}, 1'b1} << rec_slot) :
          {RZF_KV_SLOTS{1'b0}};
      wire [RZF_KV_SLOTS-1:0] drop_kv = flt_reload_drop_kv | drop_head | {RZF_KV_SLOTS{fill_unsafe}};
      wire [RZF_Q_BUFS-1:0] drop_q = flt_reload_drop_q | {RZF_Q_BUFS{fill_unsafe}};
      wire [SEQ_CKP_W-1:0] drop_mask = ({{(SEQ_CKP_W - RZF_KV_SLOTS) {1'b0}}, drop_kv} <<
          SEQ_CKP_SFULL_LSB) | ({{(SEQ_CKP_W - RZF_Q_BUFS) {1'b0}}, drop_q} << SEQ_CKP_QFULL_LSB);

      assign main_rld_pulse = flt_reload;
      assign main_rld_data  = rec_ckp & ~drop_mask;

      // Bank releases that the frozen record owes the write guard: every
      // block whose drains the record shows all handed out has been answered
      // by the time of the reload
      reg [SEQ_BLOCK_SEQ_W-1:0] rel_count;
      reg [1:0] catch_left;
      reg [RZF_O_BANK_W-1:0] catch_bank;
      wire catch_valid = catch_left != 2'd0;
      wire [SEQ_BLOCK_SEQ_W-1:0] rec_block_seq = rec_ckp[SEQ_CKP_BSEQ_LSB+:SEQ_BLOCK_SEQ_W];
      wire rec_walked = rec_ckp[SEQ_CKP_DPOP_BIT];
      wire [RZF_O_BANK_W-1:0] rec_bank = rec_ckp[SEQ_CKP_BANK_LSB+:RZF_O_BANK_W];
      wire [SEQ_BLOCK_SEQ_W-1:0] rel_target = rec_block_seq +
          {{(SEQ_BLOCK_SEQ_W - 1) {1'b0}}, rec_walked};
      wire [SEQ_BLOCK_SEQ_W-1:0] rel_owed = rel_target - rel_count;
      wire [1:0] catch_owed = (rel_owed > 4'd3) ? 2'd3 : rel_owed[1:0];
      // Bank of the oldest block owed: D's bank, stepped back once per owed
      // block before D
      wire [1:0] catch_back = catch_owed - {1'b0, rec_walked};
      reg [RZF_O_BANK_W-1:0] catch_first;
      always @(*) begin
        catch_first = rec_bank;
        if (catch_back == 2'd1) begin
          catch_first = (rec_bank == 2'd0) ? 2'd2 : rec_bank - 1'b1;
        end else if (catch_back == 2'd2) begin
          catch_first = (rec_bank == 2'd2) ? 2'd0 : rec_bank + 1'b1;
        end
      end


      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rel_count  <= {SEQ_BLOCK_SEQ_W{1'b0}};
          catch_left <= 2'd0;
          catch_bank <= {RZF_O_BANK_W{1'b0}};
        end else if (eng_clear | job_start) begin
          rel_count  <= {SEQ_BLOCK_SEQ_W{1'b0}};
          catch_left <= 2'd0;
        end else begin
          if (cmt_cmp_bank_release) begin
            rel_count <= rel_count + 1'b1;
          end
          if (flt_reload) begin
            catch_left <= catch_owed;
            catch_bank <= catch_first;
          end else if (catch_valid) begin
            catch_left <= catch_left - 1'b1;
            catch_bank <= (catch_bank == RZF_O_BANKS - 1) ? {RZF_O_BANK_W{1'b0}} : catch_bank + 1'b1;
          end
        end
      end

      assign cmt_cmp_bank_release = (act_bank_release & act_pass) | catch_valid;
      assign cmt_cmp_bank = catch_valid ? catch_bank : act_bank;

      // Compared but not used outside the pair
      /* verilator lint_off UNUSEDSIGNAL */
      wire act_unused = ^{act_cmt_tag, act_cmt_entry, act_cmt_slot, act_cmt_q_release, act_cmt_qbuf};
      /* verilator lint_on UNUSEDSIGNAL */

      // Fill requests leave after their comparison
      wire fill_rel_empty;

      rzf_ls_release #(
          .WIDTH  (FILL_W),
          .LATENCY(DONE_DELAY)
      ) u_fill_release (
          .clk(clk),
          .rst_n(rst_n),
          .rel_clear(eng_clear),
          .rel_pass(cmp_pass),
          .in_valid(main_fill_valid),
          .in_ready(main_fill_ready),
          .in_data({
            main_fill_kind,
            main_fill_buf,
            main_fill_kv_head,
            main_fill_block,
            main_fill_tile,
            main_fill_epoch
          }),
          .out_valid(fill_valid),
          .out_ready(fill_ready),
          .out_data({fill_kind, fill_buf, fill_kv_head, fill_block, fill_tile, fill_epoch}),
          .rel_empty(fill_rel_empty),
          .rel_error(fill_rel_error)
      );

      // Drain commands likewise
      wire drn_rel_empty;

      rzf_ls_release #(
          .WIDTH  (DRN_W),
          .LATENCY(DONE_DELAY)
      ) u_drn_release (
          .clk(clk),
          .rst_n(rst_n),
          .rel_clear(eng_clear),
          .rel_pass(cmp_pass),
          .in_valid(main_drn_valid),
          .in_ready(main_drn_ready),
          .in_data({
            main_drn_bank,
            main_drn_sub,
            main_drn_head,
            main_drn_row_pos,
            main_drn_rows,
            main_drn_empty,
            main_drn_block_last
          }),
          .out_valid(drn_valid),
          .out_ready(drn_ready),
          .out_data({
            drn_bank, drn_sub, drn_head, drn_row_pos, drn_rows, drn_empty, drn_block_last
          }),
          .rel_empty(drn_rel_empty),
          .rel_error(drn_rel_error)
      );

      // Drains that left the pair and await their wr_drain_done. The main
      // copy's own count also holds the drains still queued here, and those
      // that a mismatch dropped are never answered, so a restart waits on
      // this count instead. The write DMA answers in order, and drains of an
      // aborted job are dropped at job_start as in the commit controller.
      reg [CMT_DRAIN_IDX_W:0] drn_out_count;
      wire drn_out_fire = drn_valid & drn_ready;
      wire drn_out_done = wr_drain_done & (drn_out_count != {(CMT_DRAIN_IDX_W + 1) {1'b0}});

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drn_out_count <= {(CMT_DRAIN_IDX_W + 1) {1'b0}};
        end else if (eng_clear | job_start) begin
          drn_out_count <= {(CMT_DRAIN_IDX_W + 1) {1'b0}};
        end else begin
          drn_out_count <= drn_out_count + {{CMT_DRAIN_IDX_W{1'b0}}, drn_out_fire} -
              {{CMT_DRAIN_IDX_W{1'b0}}, drn_out_done};
        end
      end

      assign seq_drains_idle = drn_rel_empty & (drn_out_count == {(CMT_DRAIN_IDX_W + 1) {1'b0}});

      // A command still queued is work the job queue must not clear under,
      // except during an abort, whose eng_clear drops it
      assign seq_idle = main_seq_idle & (job_abort | (fill_rel_empty & drn_rel_empty));
      assign seq_fill_idle = fill_rel_empty;
    end
  endgenerate

endmodule
