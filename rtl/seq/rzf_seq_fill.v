// Fill control of the tile sequencer. Two cursors walk the block ring: one
// asks for each query block's Q into the idle Q buffer, the other asks for
// key tiles up to two ahead of the issuing tile into the four K/V slots. We
// own the epoch of every buffer and move it on with each new fill, so a
// fill_done or a data beat of an older fill never counts. A refetch moves a
// buffer's epoch on and asks for its last contents again ahead of any new fill.
module rzf_seq_fill (
    clk,
    rst_n,
    eng_clear,
    job_start,
    job_abort,
    fill_hold,
    rld_pulse,
    rld_ptr,
    rld_resume,
    rld_tile,
    rld_tile_seq,
    rld_slot_full,
    rld_slot_epoch,
    rld_q_full,
    rld_q_owner,
    rld_q_epoch,
    qfill_ptr,
    qfill_entry_valid,
    qfill_entry_tiles,
    qfill_entry_kv_head,
    qfill_entry_block,
    qfill_entry_q_seq,
    kvfill_ptr,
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
    flt_refetch,
    flt_refetch_kind,
    flt_refetch_buf,
    refetch_done,
    buf_epoch_q,
    buf_epoch_kv,
    kvfill_tile_seq,
    slot_full,
    q_full,
    q_owner
);
  // Shared constants, each module uses a few of them
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_seq.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire job_start;
  input wire job_abort;
  input wire fill_hold;
  input wire rld_pulse;
  input wire [SEQ_RING_PTR_W-1:0] rld_ptr;
  input wire rld_resume;
  input wire [SEQ_TILE_W-1:0] rld_tile;
  input wire [SEQ_TILE_SEQ_W-1:0] rld_tile_seq;
  input wire [RZF_KV_SLOTS-1:0] rld_slot_full;
  input wire [RZF_KV_SLOTS*SEQ_EPOCH_W-1:0] rld_slot_epoch;
  input wire [RZF_Q_BUFS-1:0] rld_q_full;
  input wire [RZF_Q_BUFS*SEQ_Q_SEQ_W-1:0] rld_q_owner;
  input wire [RZF_Q_BUFS*SEQ_EPOCH_W-1:0] rld_q_epoch;
  output reg [SEQ_RING_PTR_W-1:0] qfill_ptr;
  input wire qfill_entry_valid;
  input wire [SEQ_TILES_W-1:0] qfill_entry_tiles;
  input wire [RZF_HEAD_W-1:0] qfill_entry_kv_head;
  input wire [RZF_POS_W-1:0] qfill_entry_block;
  input wire [SEQ_Q_SEQ_W-1:0] qfill_entry_q_seq;
  output reg [SEQ_RING_PTR_W-1:0] kvfill_ptr;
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
  output reg fill_valid;
  input wire fill_ready;
  output reg [SEQ_FILL_KIND_W-1:0] fill_kind;
  output reg [SEQ_FILL_BUF_W-1:0] fill_buf;
  output reg [RZF_HEAD_W-1:0] fill_kv_head;
  output reg [RZF_POS_W-1:0] fill_block;
  output reg [SEQ_FILL_TILE_W-1:0] fill_tile;
  output reg [SEQ_EPOCH_W-1:0] fill_epoch;
  input wire fill_done;
  input wire [SEQ_FILL_KIND_W-1:0] fill_done_kind;
  input wire [SEQ_FILL_BUF_W-1:0] fill_done_buf;
  input wire [SEQ_EPOCH_W-1:0] fill_done_epoch;
  input wire flt_refetch;
  input wire flt_refetch_kind;
  input wire [SEQ_FILL_BUF_W-1:0] flt_refetch_buf;
  output reg refetch_done;
  output wire [RZF_Q_BUFS*SEQ_EPOCH_W-1:0] buf_epoch_q;
  output wire [RZF_KV_SLOTS*SEQ_EPOCH_W-1:0] buf_epoch_kv;
  output reg [SEQ_TILE_SEQ_W-1:0] kvfill_tile_seq;
  output wire [RZF_KV_SLOTS-1:0] slot_full;
  output wire [RZF_Q_BUFS-1:0] q_full;
  output wire [RZF_Q_BUFS*SEQ_Q_SEQ_W-1:0] q_owner;

  reg [1:0] slot_state[0:RZF_KV_SLOTS-1];
  reg [SEQ_EPOCH_W-1:0] slot_epoch[0:RZF_KV_SLOTS-1];
  reg [1:0] qbuf_state[0:RZF_Q_BUFS-1];
  reg [SEQ_EPOCH_W-1:0] qbuf_epoch[0:RZF_Q_BUFS-1];
  reg [SEQ_Q_SEQ_W-1:0] qbuf_owner[0:RZF_Q_BUFS-1];

  // Contents of each buffer's last fill, for a refetch
  reg [RZF_HEAD_W-1:0] slot_kv_head[0:RZF_KV_SLOTS-1];
  reg [RZF_POS_W-1:0] slot_block[0:RZF_KV_SLOTS-1];
  reg [SEQ_FILL_TILE_W-1:0] slot_tile[0:RZF_KV_SLOTS-1];
  reg [RZF_HEAD_W-1:0] qbuf_kv_head[0:RZF_Q_BUFS-1];
  reg [RZF_POS_W-1:0] qbuf_block[0:RZF_Q_BUFS-1];

  // Refetch in progress
  reg refetch_req;
  reg refetch_wait;
  reg refetch_kv;
  reg [SEQ_FILL_BUF_W-1:0] refetch_buf;

  reg [SEQ_TILES_W-1:0] kvfill_tile;
  reg [SEQ_TILES_W-1:0] kvfill_left;
  reg kvfill_loaded;

  // After a reload: full slots kept for the K/V cursor to take over, and
  // the tile at which it enters its first block
  reg [RZF_KV_SLOTS-1:0] slot_kept;
  reg kvfill_resume;
  reg [SEQ_TILES_W-1:0] kvfill_resume_tile;

  integer i;

  // Refetch request. A free buffer holds nothing that a slice still needs,
  // so it is reported done at once and left to the cursors.
  wire [RZF_SLOT_W-1:0] refetch_slot_in = flt_refetch_buf[RZF_SLOT_W-1:0];
  wire refetch_qbuf_in = flt_refetch_buf[0];
  wire refetch_slot_freed = cmt_valid && cmt_slot_release && (cmt_slot == refetch_slot_in);
  wire refetch_qbuf_freed = cmt_valid && cmt_q_release && (cmt_qbuf == refetch_qbuf_in);
  wire refetch_kv_go = flt_refetch && flt_refetch_kind &&
      (slot_state[refetch_slot_in] != SEQ_BUF_FREE) && !refetch_slot_freed;
  wire refetch_q_go = flt_refetch && !flt_refetch_kind &&
      (qbuf_state[refetch_qbuf_in] != SEQ_BUF_FREE) && !refetch_qbuf_freed;
  wire [RZF_SLOT_W-1:0] refetch_slot = refetch_buf[RZF_SLOT_W-1:0];
  wire refetch_qbuf = refetch_buf[0];

  // A commit that releases the buffer ends the refetch, since no slice needs
  // its contents any more
  wire refetch_released = refetch_wait && cmt_valid && (refetch_kv ?
      cmt_slot_release && (cmt_slot == refetch_slot) : cmt_q_release && (cmt_qbuf == refetch_qbuf));
  wire refetch_issue = refetch_req && !refetch_released && !fill_valid && !job_abort;
  wire refetch_hold = refetch_req || flt_refetch || fill_hold;

  // K/V cursor
  wire [RZF_SLOT_W-1:0] kvfill_slot = kvfill_tile_seq[RZF_SLOT_W-1:0];
  wire [SEQ_TILE_SEQ_W-1:0] kvfill_ahead = kvfill_tile_seq - issue_tile_seq;
  wire kvfill_empty_entry = kvfill_entry_tiles == {SEQ_TILES_W{1'b0}};
  wire kvfill_want = kvfill_entry_valid && kvfill_loaded;
  wire kvfill_go = kvfill_want && !fill_valid && !job_abort && !refetch_hold &&
      (slot_state[kvfill_slot] == SEQ_BUF_FREE) && (kvfill_ahead <= SEQ_KV_AHEAD);
  wire kvfill_adopt = kvfill_want && !job_abort && slot_kept[kvfill_slot] &&
      (kvfill_ahead <= SEQ_KV_AHEAD);
  wire kvfill_step = kvfill_go || kvfill_adopt;

  // Q cursor
  wire qfill_buf = qfill_entry_q_seq[0];
  wire [SEQ_Q_SEQ_W-1:0] qfill_ahead = qfill_entry_q_seq - issue_q_seq;
  wire qfill_empty_entry = qfill_entry_tiles == {SEQ_TILES_W{1'b0}};
  wire qfill_skip = qfill_entry_valid && qfill_empty_entry;
  wire qfill_adopt = qfill_entry_valid && !qfill_empty_entry && !job_abort &&
      (qbuf_state[qfill_buf] == SEQ_BUF_FULL) && (qbuf_owner[qfill_buf] == qfill_entry_q_seq);
  wire qfill_go = qfill_entry_valid && !qfill_empty_entry && !fill_valid && !job_abort &&
      !refetch_hold &&
      !kvfill_go && (qbuf_state[qfill_buf] == SEQ_BUF_FREE) && (qfill_ahead <= SEQ_Q_AHEAD);

  // Returning fills
  wire done_kv = fill_done && (fill_done_kind == SEQ_FILL_KV);
  wire done_q = fill_done && (fill_done_kind == SEQ_FILL_Q);
  wire [RZF_SLOT_W-1:0] done_slot = fill_done_buf[RZF_SLOT_W-1:0];
  wire done_qbuf = fill_done_buf[0];
  wire done_refetch = refetch_wait && !refetch_req && fill_done &&
      (fill_done_kind == (refetch_kv ? SEQ_FILL_KV : SEQ_FILL_Q)) && (refetch_kv ?
      (done_slot == refetch_slot) && (fill_done_epoch == slot_epoch[refetch_slot]) :
      (done_qbuf == refetch_qbuf) && (fill_done_epoch == qbuf_epoch[refetch_qbuf]));

  // Cursors and request register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qfill_ptr <= {SEQ_RING_PTR_W{1'b0}};
      kvfill_ptr <= {SEQ_RING_PTR_W{1'b0}};
      kvfill_tile_seq <= {SEQ_TILE_SEQ_W{1'b0}};
      kvfill_tile <= {SEQ_TILES_W{1'b0}};
      kvfill_left <= {SEQ_TILES_W{1'b0}};
      kvfill_loaded <= 1'b0;
      kvfill_resume <= 1'b0;
      kvfill_resume_tile <= {SEQ_TILES_W{1'b0}};
      fill_valid <= 1'b0;
      fill_kind <= SEQ_FILL_Q;
      fill_buf <= {SEQ_FILL_BUF_W{1'b0}};
      fill_kv_head <= {RZF_HEAD_W{1'b0}};
      fill_block <= {RZF_POS_W{1'b0}};
      fill_tile <= {SEQ_FILL_TILE_W{1'b0}};
      fill_epoch <= {SEQ_EPOCH_W{1'b0}};
    end else if (eng_clear || job_start) begin
      qfill_ptr <= {SEQ_RING_PTR_W{1'b0}};
      kvfill_ptr <= {SEQ_RING_PTR_W{1'b0}};
      kvfill_tile_seq <= {SEQ_TILE_SEQ_W{1'b0}};
      kvfill_tile <= {SEQ_TILES_W{1'b0}};
      kvfill_left <= {SEQ_TILES_W{1'b0}};
      kvfill_loaded <= 1'b0;
      kvfill_resume <= 1'b0;
      if (eng_clear) begin
        fill_valid <= 1'b0;
      end
    end else if (rld_pulse) begin
      // The fault manager reloads only with the fill port idle
      qfill_ptr <= rld_ptr;
      kvfill_ptr <= rld_ptr;
      kvfill_tile_seq <= rld_tile_seq;
      kvfill_loaded <= 1'b0;
      kvfill_resume <= rld_resume;
      kvfill_resume_tile <= {1'b0, rld_tile};
      fill_valid <= 1'b0;
    end else begin
      if (fill_valid && fill_ready) begin
        fill_valid <= 1'b0;
      end

      // Enter a block record
      if (kvfill_entry_valid && !kvfill_loaded) begin
        if (kvfill_empty_entry) begin
          kvfill_ptr <= kvfill_ptr + 1'b1;
        end else begin
          kvfill_loaded <= 1'b1;
          kvfill_resume <= 1'b0;
          kvfill_tile <= kvfill_resume ? kvfill_resume_tile : {SEQ_TILES_W{1'b0}};
          kvfill_left   <= kvfill_resume ? kvfill_entry_tiles - kvfill_resume_tile :
              kvfill_entry_tiles;
        end
      end

      if (qfill_skip || qfill_adopt) begin
        qfill_ptr <= qfill_ptr + 1'b1;
      end

      // K/V cursor, by a fill or by taking over a kept slot
      if (kvfill_step) begin
        kvfill_tile_seq <= kvfill_tile_seq + 1'b1;
        kvfill_tile <= kvfill_tile + 1'b1;
        kvfill_left <= kvfill_left - 1'b1;
        if (kvfill_left == {{(SEQ_TILES_W - 1) {1'b0}}, 1'b1}) begin
          kvfill_loaded <= 1'b0;
          kvfill_ptr <= kvfill_ptr + 1'b1;
        end
      end

      if (refetch_issue) begin
        fill_valid <= 1'b1;
        fill_buf   <= refetch_buf;
        if (refetch_kv) begin
          fill_kind <= SEQ_FILL_KV;
          fill_kv_head <= slot_kv_head[refetch_slot];
          fill_block <= slot_block[refetch_slot];
          fill_tile <= slot_tile[refetch_slot];
          fill_epoch <= slot_epoch[refetch_slot];
        end else begin
          fill_kind <= SEQ_FILL_Q;
          fill_kv_head <= qbuf_kv_head[refetch_qbuf];
          fill_block <= qbuf_block[refetch_qbuf];
          fill_tile <= {SEQ_FILL_TILE_W{1'b0}};
          fill_epoch <= qbuf_epoch[refetch_qbuf];
        end
      end else if (kvfill_go) begin
        fill_valid <= 1'b1;
        fill_kind <= SEQ_FILL_KV;
        fill_buf <= {{(SEQ_FILL_BUF_W - RZF_SLOT_W) {1'b0}}, kvfill_slot};
        fill_kv_head <= kvfill_entry_kv_head;
        fill_block <= kvfill_entry_block;
        fill_tile <= kvfill_tile[SEQ_FILL_TILE_W-1:0];
        fill_epoch <= slot_epoch[kvfill_slot] + 1'b1;
      end else if (qfill_go) begin
        fill_valid <= 1'b1;
        fill_kind <= SEQ_FILL_Q;
        fill_buf <= {{(SEQ_FILL_BUF_W - 1) {1'b0}}, qfill_buf};
        fill_kv_head <= qfill_entry_kv_head;
        fill_block <= qfill_entry_block;
        fill_tile <= {SEQ_FILL_TILE_W{1'b0}};
        fill_epoch <= qbuf_epoch[qfill_buf] + 1'b1;
        qfill_ptr <= qfill_ptr + 1'b1;
      end
    end
  end

  // Slot states and epochs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < RZF_KV_SLOTS; i = i + 1) begin
        slot_state[i] <= SEQ_BUF_FREE;
        slot_epoch[i] <= {SEQ_EPOCH_W{1'b0}};
        slot_kv_head[i] <= {RZF_HEAD_W{1'b0}};
        slot_block[i] <= {RZF_POS_W{1'b0}};
        slot_tile[i] <= {SEQ_FILL_TILE_W{1'b0}};
      end
      slot_kept <= {RZF_KV_SLOTS{1'b0}};
    end else if (eng_clear) begin
      for (i = 0; i < RZF_KV_SLOTS; i = i + 1) begin
        slot_state[i] <= SEQ_BUF_FREE;
        slot_epoch[i] <= {SEQ_EPOCH_W{1'b0}};
        slot_kv_head[i] <= {RZF_HEAD_W{1'b0}};
        slot_block[i] <= {RZF_POS_W{1'b0}};
        slot_tile[i] <= {SEQ_FILL_TILE_W{1'b0}};
      end
      slot_kept <= {RZF_KV_SLOTS{1'b0}};
    end else if (job_start) begin
      // Any fill still out from an aborted job turns stale here
      for (i = 0; i < RZF_KV_SLOTS; i = i + 1) begin
        slot_state[i] <= SEQ_BUF_FREE;
        slot_epoch[i] <= slot_epoch[i] + 1'b1;
      end
      slot_kept <= {RZF_KV_SLOTS{1'b0}};
    end else if (rld_pulse) begin
      // Full slots stay for the cursor to take over, the others are abandoned
      for (i = 0; i < RZF_KV_SLOTS; i = i + 1) begin
        slot_state[i] <= rld_slot_full[i] ? SEQ_BUF_FULL : SEQ_BUF_FREE;
        slot_epoch[i] <= rld_slot_epoch[i*SEQ_EPOCH_W+:SEQ_EPOCH_W] +
            {{(SEQ_EPOCH_W - 1) {1'b0}}, !rld_slot_full[i]};
      end
      slot_kept <= rld_slot_full;
    end else begin
      for (i = 0; i < RZF_KV_SLOTS; i = i + 1) begin
        if (kvfill_adopt && kvfill_slot == i[RZF_SLOT_W-1:0]) begin
          slot_kept[i] <= 1'b0;
          slot_kv_head[i] <= kvfill_entry_kv_head;
          slot_block[i] <= kvfill_entry_block;
          slot_tile[i] <= kvfill_tile[SEQ_FILL_TILE_W-1:0];
        end
        if (kvfill_go && kvfill_slot == i[RZF_SLOT_W-1:0]) begin
          slot_state[i] <= SEQ_BUF_FILLING;
          slot_epoch[i] <= slot_epoch[i] + 1'b1;
          slot_kv_head[i] <= kvfill_entry_kv_head;
          slot_block[i] <= kvfill_entry_block;
          slot_tile[i] <= kvfill_tile[SEQ_FILL_TILE_W-1:0];
        end else if (refetch_kv_go && refetch_slot_in == i[RZF_SLOT_W-1:0]) begin
          slot_state[i] <= SEQ_BUF_FILLING;
          slot_epoch[i] <= slot_epoch[i] + 1'b1;
        end else if (done_kv && done_slot == i[RZF_SLOT_W-1:0] &&
                     slot_state[i] == SEQ_BUF_FILLING &&
                     fill_done_epoch == slot_epoch[i]) begin
          slot_state[i] <= SEQ_BUF_FULL;
        end else if (cmt_valid && cmt_slot_release && cmt_slot == i[RZF_SLOT_W-1:0]) begin
          slot_state[i] <= SEQ_BUF_FREE;
        end
      end
    end
  end

  // Q buffer states and epochs
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < RZF_Q_BUFS; i = i + 1) begin
        qbuf_state[i]   <= SEQ_BUF_FREE;
        qbuf_epoch[i]   <= {SEQ_EPOCH_W{1'b0}};
        qbuf_owner[i]   <= {SEQ_Q_SEQ_W{1'b0}};
        qbuf_kv_head[i] <= {RZF_HEAD_W{1'b0}};
        qbuf_block[i]   <= {RZF_POS_W{1'b0}};
      end
    end else if (eng_clear) begin
      for (i = 0; i < RZF_Q_BUFS; i = i + 1) begin
        qbuf_state[i]   <= SEQ_BUF_FREE;
        qbuf_epoch[i]   <= {SEQ_EPOCH_W{1'b0}};
        qbuf_owner[i]   <= {SEQ_Q_SEQ_W{1'b0}};
        qbuf_kv_head[i] <= {RZF_HEAD_W{1'b0}};
        qbuf_block[i]   <= {RZF_POS_W{1'b0}};
      end
    end else if (job_start) begin
      for (i = 0; i < RZF_Q_BUFS; i = i + 1) begin
        qbuf_state[i] <= SEQ_BUF_FREE;
        qbuf_epoch[i] <= qbuf_epoch[i] + 1'b1;
      end
    end else if (rld_pulse) begin
      for (i = 0; i < RZF_Q_BUFS; i = i + 1) begin
        qbuf_state[i] <= rld_q_full[i] ? SEQ_BUF_FULL : SEQ_BUF_FREE;
        qbuf_epoch[i] <= rld_q_epoch[i*SEQ_EPOCH_W+:SEQ_EPOCH_W] +
            {{(SEQ_EPOCH_W - 1) {1'b0}}, !rld_q_full[i]};
        qbuf_owner[i] <= rld_q_owner[i*SEQ_Q_SEQ_W+:SEQ_Q_SEQ_W];
      end
    end else begin
      for (i = 0; i < RZF_Q_BUFS; i = i + 1) begin
        if (qfill_adopt && qfill_buf == i[0]) begin
          qbuf_kv_head[i] <= qfill_entry_kv_head;
          qbuf_block[i]   <= qfill_entry_block;
        end
        if (qfill_go && qfill_buf == i[0]) begin
          qbuf_state[i]   <= SEQ_BUF_FILLING;
          qbuf_epoch[i]   <= qbuf_epoch[i] + 1'b1;
          qbuf_owner[i]   <= qfill_entry_q_seq;
          qbuf_kv_head[i] <= qfill_entry_kv_head;
          qbuf_block[i]   <= qfill_entry_block;
        end else if (refetch_q_go && refetch_qbuf_in == i[0]) begin
          qbuf_state[i] <= SEQ_BUF_FILLING;
          qbuf_epoch[i] <= qbuf_epoch[i] + 1'b1;
        end else if (done_q && done_qbuf == i[0] && qbuf_state[i] == SEQ_BUF_FILLING &&
                     fill_done_epoch == qbuf_epoch[i]) begin
          qbuf_state[i] <= SEQ_BUF_FULL;
        end else if (cmt_valid && cmt_q_release && cmt_qbuf == i[0]) begin
          qbuf_state[i] <= SEQ_BUF_FREE;
        end
      end
    end
  end

  // Refetch progress
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refetch_req  <= 1'b0;
      refetch_wait <= 1'b0;
      refetch_kv   <= 1'b0;
      refetch_buf  <= {SEQ_FILL_BUF_W{1'b0}};
      refetch_done <= 1'b0;
    end else if (eng_clear || job_start || rld_pulse) begin
      refetch_req  <= 1'b0;
      refetch_wait <= 1'b0;
      refetch_done <= 1'b0;
    end else begin
      refetch_done <= 1'b0;
      if (flt_refetch) begin
        refetch_req <= refetch_kv_go || refetch_q_go;
        refetch_wait <= refetch_kv_go || refetch_q_go;
        refetch_kv <= flt_refetch_kind;
        refetch_buf <= flt_refetch_kind ? flt_refetch_buf :
            {{(SEQ_FILL_BUF_W - 1) {1'b0}}, refetch_qbuf_in};
        refetch_done <= !(refetch_kv_go || refetch_q_go);
      end else begin
        if (refetch_issue) begin
          refetch_req <= 1'b0;
        end
        if (done_refetch || refetch_released) begin
          refetch_req  <= 1'b0;
          refetch_wait <= 1'b0;
          refetch_done <= 1'b1;
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < RZF_KV_SLOTS; g = g + 1) begin : g_slot
      assign buf_epoch_kv[g*SEQ_EPOCH_W+:SEQ_EPOCH_W] = slot_epoch[g];
      assign slot_full[g] = slot_state[g] == SEQ_BUF_FULL;
    end
    for (g = 0; g < RZF_Q_BUFS; g = g + 1) begin : g_qbuf
      assign buf_epoch_q[g*SEQ_EPOCH_W+:SEQ_EPOCH_W] = qbuf_epoch[g];
      assign q_full[g] = qbuf_state[g] == SEQ_BUF_FULL;
      assign q_owner[g*SEQ_Q_SEQ_W+:SEQ_Q_SEQ_W] = qbuf_owner[g];
    end
  endgenerate

endmodule
