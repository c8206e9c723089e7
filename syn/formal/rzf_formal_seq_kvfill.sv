// Mutant row 11 against the K/V fill cursor as written: the reset value of
// kvfill_loaded. Both copies take the same inputs, and u_mutant gets its reset
// value of 1 in the proof script, after elaboration.
module rzf_formal_seq_kvfill (
    clk,
    rst_n,
    eng_clear,
    job_start,
    job_abort,
    qfill_entry_valid,
    qfill_entry_tiles,
    qfill_entry_kv_head,
    qfill_entry_block,
    qfill_entry_q_seq,
    kvfill_entry_valid,
    kvfill_entry_tiles,
    kvfill_entry_kv_head,
    kvfill_entry_block,
    issue_tile_seq,
    issue_q_seq,
    cmt_valid,
    cmt_slot_release,
    cmt_slot,
    cmt_q_release,
    cmt_qbuf,
    fill_ready,
    fill_done,
    fill_done_kind,
    fill_done_buf,
    fill_done_epoch,
    flt_refetch,
    flt_refetch_kind,
    flt_refetch_buf
);
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_seq.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire job_start;
  input wire job_abort;
  input wire qfill_entry_valid;
  input wire [SEQ_TILES_W-1:0] qfill_entry_tiles;
  input wire [RZF_HEAD_W-1:0] qfill_entry_kv_head;
  input wire [RZF_POS_W-1:0] qfill_entry_block;
  input wire [SEQ_Q_SEQ_W-1:0] qfill_entry_q_seq;
  input wire kvfill_entry_valid;
  input wire [SEQ_TILES_W-1:0] kvfill_entry_tiles;
  input wire [RZF_HEAD_W-1:0] kvfill_entry_kv_head;
  input wire [RZF_POS_W-1:0] kvfill_entry_block;
  input wire [SEQ_TILE_SEQ_W-1:0] issue_tile_seq;
  input wire [SEQ_Q_SEQ_W-1:0] issue_q_seq;
  input wire cmt_valid;
  input wire cmt_slot_release;
  input wire [RZF_SLOT_W-1:0] cmt_slot;
  input wire cmt_q_release;
  input wire cmt_qbuf;
  input wire fill_ready;
  input wire fill_done;
  input wire [SEQ_FILL_KIND_W-1:0] fill_done_kind;
  input wire [SEQ_FILL_BUF_W-1:0] fill_done_buf;
  input wire [SEQ_EPOCH_W-1:0] fill_done_epoch;
  input wire flt_refetch;
  input wire flt_refetch_kind;
  input wire [SEQ_FILL_BUF_W-1:0] flt_refetch_buf;

  // Reset in the first cycle
  reg first_cycle = 1'b1;
  always @(posedge clk) first_cycle <= 1'b0;
  always @(*) if (first_cycle) assume (!rst_n);

  // From reset to the first job_start or eng_clear the ring is empty, which
  // the proof seq_kvfill_window shows for rzf_seq
  reg started;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (job_start | eng_clear) begin
      started <= 1'b1;
    end
  end
  always @(*) if (!started) assume (!kvfill_entry_valid);

  // Outputs of the fill unit as written
  wire [SEQ_RING_PTR_W-1:0] gold_qfill_ptr;
  wire [SEQ_RING_PTR_W-1:0] gold_kvfill_ptr;
  wire gold_fill_valid;
  wire [SEQ_FILL_KIND_W-1:0] gold_fill_kind;
  wire [SEQ_FILL_BUF_W-1:0] gold_fill_buf;
  wire [RZF_HEAD_W-1:0] gold_fill_kv_head;
  wire [RZF_POS_W-1:0] gold_fill_block;
  wire [SEQ_FILL_TILE_W-1:0] gold_fill_tile;
  wire [SEQ_EPOCH_W-1:0] gold_fill_epoch;
  wire gold_refetch_done;
  wire [RZF_Q_BUFS * SEQ_EPOCH_W-1:0] gold_buf_epoch_q;
  wire [RZF_KV_SLOTS * SEQ_EPOCH_W-1:0] gold_buf_epoch_kv;
  wire [SEQ_TILE_SEQ_W-1:0] gold_kvfill_tile_seq;
  wire [RZF_KV_SLOTS-1:0] gold_slot_full;
  wire [RZF_Q_BUFS-1:0] gold_q_full;
  wire [RZF_Q_BUFS * SEQ_Q_SEQ_W-1:0] gold_q_owner;

  // Outputs of the mutant
  wire [SEQ_RING_PTR_W-1:0] mutant_qfill_ptr;
  wire [SEQ_RING_PTR_W-1:0] mutant_kvfill_ptr;
  wire mutant_fill_valid;
  wire [SEQ_FILL_KIND_W-1:0] mutant_fill_kind;
  wire [SEQ_FILL_BUF_W-1:0] mutant_fill_buf;
  wire [RZF_HEAD_W-1:0] mutant_fill_kv_head;
  wire [RZF_POS_W-1:0] mutant_fill_block;
  wire [SEQ_FILL_TILE_W-1:0] mutant_fill_tile;
  wire [SEQ_EPOCH_W-1:0] mutant_fill_epoch;
  wire mutant_refetch_done;
  wire [RZF_Q_BUFS * SEQ_EPOCH_W-1:0] mutant_buf_epoch_q;
  wire [RZF_KV_SLOTS * SEQ_EPOCH_W-1:0] mutant_buf_epoch_kv;
  wire [SEQ_TILE_SEQ_W-1:0] mutant_kvfill_tile_seq;
  wire [RZF_KV_SLOTS-1:0] mutant_slot_full;
  wire [RZF_Q_BUFS-1:0] mutant_q_full;
  wire [RZF_Q_BUFS * SEQ_Q_SEQ_W-1:0] mutant_q_owner;

  rzf_seq_fill u_gold (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_clear           (eng_clear),
      .job_start           (job_start),
      .job_abort           (job_abort),
      .fill_hold           (1'b0),
      .rld_pulse           (1'b0),
      .rld_ptr             ('0),
      .rld_resume          (1'b0),
      .rld_tile            ('0),
      .rld_tile_seq        ('0),
      .rld_slot_full       ('0),
      .rld_slot_epoch      ('0),
      .rld_q_full          ('0),
      .rld_q_owner         ('0),
      .rld_q_epoch         ('0),
      .qfill_ptr           (gold_qfill_ptr),
      .qfill_entry_valid   (qfill_entry_valid),
      .qfill_entry_tiles   (qfill_entry_tiles),
      .qfill_entry_kv_head (qfill_entry_kv_head),
      .qfill_entry_block   (qfill_entry_block),
      .qfill_entry_q_seq   (qfill_entry_q_seq),
      .kvfill_ptr          (gold_kvfill_ptr),
      .kvfill_entry_valid  (kvfill_entry_valid),
      .kvfill_entry_tiles  (kvfill_entry_tiles),
      .kvfill_entry_kv_head(kvfill_entry_kv_head),
      .kvfill_entry_block  (kvfill_entry_block),
      .issue_tile_seq      (issue_tile_seq),
      .issue_q_seq         (issue_q_seq),
      .cmt_valid           (cmt_valid),
      .cmt_slot_release    (cmt_slot_release),
      .cmt_slot            (cmt_slot),
      .cmt_q_release       (cmt_q_release),
      .cmt_qbuf            (cmt_qbuf),
      .fill_valid          (gold_fill_valid),
      .fill_ready          (fill_ready),
      .fill_kind           (gold_fill_kind),
      .fill_buf            (gold_fill_buf),
      .fill_kv_head        (gold_fill_kv_head),
      .fill_block          (gold_fill_block),
      .fill_tile           (gold_fill_tile),
      .fill_epoch          (gold_fill_epoch),
      .fill_done           (fill_done),
      .fill_done_kind      (fill_done_kind),
      .fill_done_buf       (fill_done_buf),
      .fill_done_epoch     (fill_done_epoch),
      .flt_refetch         (flt_refetch),
      .flt_refetch_kind    (flt_refetch_kind),
      .flt_refetch_buf     (flt_refetch_buf),
      .refetch_done        (gold_refetch_done),
      .buf_epoch_q         (gold_buf_epoch_q),
      .buf_epoch_kv        (gold_buf_epoch_kv),
      .kvfill_tile_seq     (gold_kvfill_tile_seq),
      .slot_full           (gold_slot_full),
      .q_full              (gold_q_full),
      .q_owner             (gold_q_owner)
  );

  rzf_seq_fill u_mutant (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_clear           (eng_clear),
      .job_start           (job_start),
      .job_abort           (job_abort),
      .fill_hold           (1'b0),
      .rld_pulse           (1'b0),
      .rld_ptr             ('0),
      .rld_resume          (1'b0),
      .rld_tile            ('0),
      .rld_tile_seq        ('0),
      .rld_slot_full       ('0),
      .rld_slot_epoch      ('0),
      .rld_q_full          ('0),
      .rld_q_owner         ('0),
      .rld_q_epoch         ('0),
      .qfill_ptr           (mutant_qfill_ptr),
      .qfill_entry_valid   (qfill_entry_valid),
      .qfill_entry_tiles   (qfill_entry_tiles),
      .qfill_entry_kv_head (qfill_entry_kv_head),
      .qfill_entry_block   (qfill_entry_block),
      .qfill_entry_q_seq   (qfill_entry_q_seq),
      .kvfill_ptr          (mutant_kvfill_ptr),
      .kvfill_entry_valid  (kvfill_entry_valid),
      .kvfill_entry_tiles  (kvfill_entry_tiles),
      .kvfill_entry_kv_head(kvfill_entry_kv_head),
      .kvfill_entry_block  (kvfill_entry_block),
      .issue_tile_seq      (issue_tile_seq),
      .issue_q_seq         (issue_q_seq),
      .cmt_valid           (cmt_valid),
      .cmt_slot_release    (cmt_slot_release),
      .cmt_slot            (cmt_slot),
      .cmt_q_release       (cmt_q_release),
      .cmt_qbuf            (cmt_qbuf),
      .fill_valid          (mutant_fill_valid),
      .fill_ready          (fill_ready),
      .fill_kind           (mutant_fill_kind),
      .fill_buf            (mutant_fill_buf),
      .fill_kv_head        (mutant_fill_kv_head),
      .fill_block          (mutant_fill_block),
      .fill_tile           (mutant_fill_tile),
      .fill_epoch          (mutant_fill_epoch),
      .fill_done           (fill_done),
      .fill_done_kind      (fill_done_kind),
      .fill_done_buf       (fill_done_buf),
      .fill_done_epoch     (fill_done_epoch),
      .flt_refetch         (flt_refetch),
      .flt_refetch_kind    (flt_refetch_kind),
      .flt_refetch_buf     (flt_refetch_buf),
      .refetch_done        (mutant_refetch_done),
      .buf_epoch_q         (mutant_buf_epoch_q),
      .buf_epoch_kv        (mutant_buf_epoch_kv),
      .kvfill_tile_seq     (mutant_kvfill_tile_seq),
      .slot_full           (mutant_slot_full),
      .q_full              (mutant_q_full),
      .q_owner             (mutant_q_owner)
  );

  // State of the two copies, which makes the output equality inductive.
  // kvfill_loaded differs from reset until the first job_start or eng_clear.
  always @(posedge clk) begin
    if (!first_cycle) begin
      f_slot_state_0 : assert (u_gold.slot_state[0] == u_mutant.slot_state[0]);
      f_slot_epoch_0 : assert (u_gold.slot_epoch[0] == u_mutant.slot_epoch[0]);
      f_slot_kv_head_0 : assert (u_gold.slot_kv_head[0] == u_mutant.slot_kv_head[0]);
      f_slot_block_0 : assert (u_gold.slot_block[0] == u_mutant.slot_block[0]);
      f_slot_tile_0 : assert (u_gold.slot_tile[0] == u_mutant.slot_tile[0]);
      f_slot_state_1 : assert (u_gold.slot_state[1] == u_mutant.slot_state[1]);
      f_slot_epoch_1 : assert (u_gold.slot_epoch[1] == u_mutant.slot_epoch[1]);
      f_slot_kv_head_1 : assert (u_gold.slot_kv_head[1] == u_mutant.slot_kv_head[1]);
      f_slot_block_1 : assert (u_gold.slot_block[1] == u_mutant.slot_block[1]);
      f_slot_tile_1 : assert (u_gold.slot_tile[1] == u_mutant.slot_tile[1]);
      f_slot_state_2 : assert (u_gold.slot_state[2] == u_mutant.slot_state[2]);
      f_slot_epoch_2 : assert (u_gold.slot_epoch[2] == u_mutant.slot_epoch[2]);
      f_slot_kv_head_2 : assert (u_gold.slot_kv_head[2] == u_mutant.slot_kv_head[2]);
      f_slot_block_2 : assert (u_gold.slot_block[2] == u_mutant.slot_block[2]);
      f_slot_tile_2 : assert (u_gold.slot_tile[2] == u_mutant.slot_tile[2]);
      f_slot_state_3 : assert (u_gold.slot_state[3] == u_mutant.slot_state[3]);
      f_slot_epoch_3 : assert (u_gold.slot_epoch[3] == u_mutant.slot_epoch[3]);
      f_slot_kv_head_3 : assert (u_gold.slot_kv_head[3] == u_mutant.slot_kv_head[3]);
      f_slot_block_3 : assert (u_gold.slot_block[3] == u_mutant.slot_block[3]);
      f_slot_tile_3 : assert (u_gold.slot_tile[3] == u_mutant.slot_tile[3]);
      f_qbuf_state_0 : assert (u_gold.qbuf_state[0] == u_mutant.qbuf_state[0]);
      f_qbuf_epoch_0 : assert (u_gold.qbuf_epoch[0] == u_mutant.qbuf_epoch[0]);
      f_qbuf_owner_0 : assert (u_gold.qbuf_owner[0] == u_mutant.qbuf_owner[0]);
      f_qbuf_kv_head_0 : assert (u_gold.qbuf_kv_head[0] == u_mutant.qbuf_kv_head[0]);
      f_qbuf_block_0 : assert (u_gold.qbuf_block[0] == u_mutant.qbuf_block[0]);
      f_qbuf_state_1 : assert (u_gold.qbuf_state[1] == u_mutant.qbuf_state[1]);
      f_qbuf_epoch_1 : assert (u_gold.qbuf_epoch[1] == u_mutant.qbuf_epoch[1]);
      f_qbuf_owner_1 : assert (u_gold.qbuf_owner[1] == u_mutant.qbuf_owner[1]);
      f_qbuf_kv_head_1 : assert (u_gold.qbuf_kv_head[1] == u_mutant.qbuf_kv_head[1]);
      f_qbuf_block_1 : assert (u_gold.qbuf_block[1] == u_mutant.qbuf_block[1]);
      f_refetch_req : assert (u_gold.refetch_req == u_mutant.refetch_req);
      f_refetch_wait : assert (u_gold.refetch_wait == u_mutant.refetch_wait);
      f_refetch_kv : assert (u_gold.refetch_kv == u_mutant.refetch_kv);
      f_refetch_buf : assert (u_gold.refetch_buf == u_mutant.refetch_buf);
      f_kvfill_tile : assert (u_gold.kvfill_tile == u_mutant.kvfill_tile);
      f_kvfill_left : assert (u_gold.kvfill_left == u_mutant.kvfill_left);
      f_kvfill_loaded : assert (!started || u_gold.kvfill_loaded == u_mutant.kvfill_loaded);
      // With the reload tied off nothing is kept or resumed
      f_slot_kept : assert (u_gold.slot_kept == '0 && u_mutant.slot_kept == '0);
      f_kvfill_resume : assert (!u_gold.kvfill_resume && !u_mutant.kvfill_resume);
    end
  end

  // Every output equal in every cycle after reset
  always @(posedge clk) begin
    if (!first_cycle) begin
      f_qfill_ptr : assert (gold_qfill_ptr == mutant_qfill_ptr);
      f_kvfill_ptr : assert (gold_kvfill_ptr == mutant_kvfill_ptr);
      f_fill_valid : assert (gold_fill_valid == mutant_fill_valid);
      f_fill_kind : assert (gold_fill_kind == mutant_fill_kind);
      f_fill_buf : assert (gold_fill_buf == mutant_fill_buf);
      f_fill_kv_head : assert (gold_fill_kv_head == mutant_fill_kv_head);
      f_fill_block : assert (gold_fill_block == mutant_fill_block);
      f_fill_tile : assert (gold_fill_tile == mutant_fill_tile);
      f_fill_epoch : assert (gold_fill_epoch == mutant_fill_epoch);
      f_refetch_done : assert (gold_refetch_done == mutant_refetch_done);
      f_buf_epoch_q : assert (gold_buf_epoch_q == mutant_buf_epoch_q);
      f_buf_epoch_kv : assert (gold_buf_epoch_kv == mutant_buf_epoch_kv);
      f_kvfill_tile_seq : assert (gold_kvfill_tile_seq == mutant_kvfill_tile_seq);
      f_slot_full : assert (gold_slot_full == mutant_slot_full);
      f_q_full : assert (gold_q_full == mutant_q_full);
      f_q_owner : assert (gold_q_owner == mutant_q_owner);
    end
  end

endmodule
