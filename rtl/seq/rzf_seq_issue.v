// Slice issue of the tile sequencer. The cursor walks each block record tile
// by tile and issues the active sub-blocks of a tile with the even tile
// counts first and the odd ones second, so the O banks change direction once
// per tile. A slice goes out every cfg_period cycles once its Q block and
// tile are loaded, the previous slice of its sub-block has committed and its
// write bank has been released by the drain two or three blocks back.
module rzf_seq_issue (
    clk,
    rst_n,
    eng_clear,
    job_start,
    job_abort,
    rld_pulse,
    rld_mode,
    rld_ptr,
    rld_tile,
    rld_tile_seq,
    rld_left,
    rld_drained,
    cfg_period,
    cfg_group_log,
    issue_ptr,
    issue_entry_valid,
    issue_entry_tiles,
    issue_entry_active,
    issue_entry_row0,
    issue_entry_drain_bank,
    issue_entry_block_seq,
    issue_entry_q_seq,
    issue_entry_last,
    kvfill_tile_seq,
    slot_full,
    q_full,
    q_owner,
    cmt_valid,
    cmt_sub,
    cmt_bank_release,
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
    issue_tile_seq,
    issue_q_seq,
    issue_done,
    issue_inflight,
    seq_stall_kv,
    seq_stall_q,
    seq_stall_bank,
    ckp_mode,
    ckp_ptr,
    ckp_tile,
    ckp_tile_seq,
    ckp_left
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
  input wire rld_pulse;
  input wire [SEQ_CKP_MODE_W-1:0] rld_mode;
  input wire [SEQ_RING_PTR_W-1:0] rld_ptr;
  input wire [SEQ_TILE_W-1:0] rld_tile;
  input wire [SEQ_TILE_SEQ_W-1:0] rld_tile_seq;
  input wire [RZF_SUBS-1:0] rld_left;
  input wire [SEQ_BLOCK_SEQ_W-1:0] rld_drained;
  input wire [SEQ_PERIOD_W-1:0] cfg_period;
  input wire [SEQ_GROUP_LOG_W-1:0] cfg_group_log;
  output reg [SEQ_RING_PTR_W-1:0] issue_ptr;
  input wire issue_entry_valid;
  input wire [RZF_SUBS*SEQ_TILES_W-1:0] issue_entry_tiles;
  input wire [RZF_SUBS-1:0] issue_entry_active;
  input wire [RZF_POS_W-1:0] issue_entry_row0;
  input wire [RZF_O_BANK_W-1:0] issue_entry_drain_bank;
  input wire [SEQ_BLOCK_SEQ_W-1:0] issue_entry_block_seq;
  input wire [SEQ_Q_SEQ_W-1:0] issue_entry_q_seq;
  input wire issue_entry_last;
  input wire [SEQ_TILE_SEQ_W-1:0] kvfill_tile_seq;
  input wire [RZF_KV_SLOTS-1:0] slot_full;
  input wire [RZF_Q_BUFS-1:0] q_full;
  input wire [RZF_Q_BUFS*SEQ_Q_SEQ_W-1:0] q_owner;
  input wire cmt_valid;
  input wire [RZF_SUB_W-1:0] cmt_sub;
  input wire cmt_bank_release;
  output reg slc_valid;
  input wire slc_ready;
  output reg [RZF_CMD_W-1:0] slc_cmd;
  output reg [SEQ_RING_IDX_W-1:0] slc_entry;
  output reg slc_tile_end;
  output reg slc_block_end;
  output reg ktile_valid;
  input wire ktile_ready;
  output reg [RZF_SLOT_W-1:0] ktile_slot;
  output reg ktile_opset;
  output reg vtile_valid;
  input wire vtile_ready;
  output reg [RZF_SLOT_W-1:0] vtile_slot;
  output reg vtile_opset;
  output reg [SEQ_TILE_SEQ_W-1:0] issue_tile_seq;
  output reg [SEQ_Q_SEQ_W-1:0] issue_q_seq;
  output wire issue_done;
  output reg [SEQ_INFLIGHT_W-1:0] issue_inflight;
  output reg seq_stall_kv;
  output reg seq_stall_q;
  output reg seq_stall_bank;
  output reg [SEQ_CKP_MODE_W-1:0] ckp_mode;
  output reg [SEQ_RING_PTR_W-1:0] ckp_ptr;
  output reg [SEQ_TILE_W-1:0] ckp_tile;
  output reg [SEQ_TILE_SEQ_W-1:0] ckp_tile_seq;
  output reg [RZF_SUBS-1:0] ckp_left;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ENTER = 3'd1;
  localparam [2:0] ST_PREP = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;
  localparam [2:0] ST_RESUME = 3'd5;
  localparam TAGS = 1 << RZF_TAG_W;

  reg [2:0] issue_state;
  reg [SEQ_TILES_W-1:0] issue_tile;
  reg [SEQ_TILES_W-1:0] issue_tile_next;
  reg [RZF_SUBS-1:0] issue_left;
  reg [RZF_SUBS-1:0] issue_act_next;
  reg issue_started;
  reg [RZF_SUBS-1:0] issue_pending;
  reg [RZF_TAG_W-1:0] issue_tag;
  reg [SEQ_PERIOD_W-1:0] issue_pace;
  reg [SEQ_BLOCK_SEQ_W-1:0] issue_drained;
  reg [SEQ_TILE_SEQ_W-1:0] tcmd_seq;
  reg tcmd_busy;

  // Issue position of every slice in flight, by tag, for the checkpoint
  reg [SEQ_RING_PTR_W-1:0] pos_ptr[0:TAGS-1];
  reg [SEQ_TILE_W-1:0] pos_tile[0:TAGS-1];
  reg [SEQ_TILE_SEQ_W-1:0] pos_tile_seq[0:TAGS-1];
  reg [RZF_SUBS-1:0] pos_left[0:TAGS-1];

  integer i;

  // Sub-block masks of the record
  reg [RZF_SUBS-1:0] entry_odd;
  reg [RZF_SUBS-1:0] entry_beyond_next;
  always @(*) begin
    for (i = 0; i < RZF_SUBS; i = i + 1) begin
      entry_odd[i] = issue_entry_tiles[i*SEQ_TILES_W];
      entry_beyond_next[i] = issue_entry_tiles[i*SEQ_TILES_W+:SEQ_TILES_W] > issue_tile_next;
    end
  end

  // Next sub-block: even tile counts first, then odd, each in index order
  wire [ RZF_SUBS-1:0] pick_even = issue_left & ~entry_odd;
  wire [ RZF_SUBS-1:0] pick_pool = (pick_even != {RZF_SUBS{1'b0}}) ? pick_even : issue_left;
  reg  [RZF_SUB_W-1:0] pick_sub;
  always @(*) begin
    pick_sub = {RZF_SUB_W{1'b0}};
    for (i = RZF_SUBS - 1; i >= 0; i = i - 1) begin
      if (pick_pool[i]) begin
        pick_sub = i[RZF_SUB_W-1:0];
      end
    end
  end

  wire [RZF_SUBS-1:0] pick_onehot = {{(RZF_SUBS - 1) {1'b0}}, 1'b1} << pick_sub;
  wire [RZF_SUBS-1:0] pick_left = issue_left & ~pick_onehot;
  wire pick_tile_end = pick_left == {RZF_SUBS{1'b0}};
  wire pick_block_end = pick_tile_end && (issue_act_next == {RZF_SUBS{1'b0}});
  wire pick_last = !issue_act_next[pick_sub];
  wire pick_first = issue_tile == {SEQ_TILES_W{1'b0}};

  // The last slice of a sub-block writes the drain bank, so banks alternate
  // back from there
  wire pick_to_drain = entry_odd[pick_sub] ^ issue_tile[0];
  wire [RZF_O_BANK_W-1:0] other_bank = (issue_entry_drain_bank == RZF_O_BANKS - 1) ?
      {RZF_O_BANK_W{1'b0}} : issue_entry_drain_bank + 1'b1;
  wire [RZF_O_BANK_W-1:0] pick_wrbank = pick_to_drain ? issue_entry_drain_bank : other_bank;
  wire [RZF_O_BANK_W-1:0] pick_rdbank = pick_to_drain ? other_bank : issue_entry_drain_bank;

  wire [RZF_SUB_W-1:0] sub_mask = SEQ_SUB_MASK_G1 >> cfg_group_log;
  wire [RZF_POS_W-1:0] pick_row_pos = issue_entry_row0 |
      ({{(RZF_POS_W - RZF_SUB_W) {1'b0}}, pick_sub & sub_mask} << 4);
  wire [RZF_POS_W-1:0] pick_key_base = {issue_tile[SEQ_TILE_W-1:0], 4'b0000};
  wire [RZF_SLOT_W-1:0] issue_slot = issue_tile_seq[RZF_SLOT_W-1:0];
  wire issue_opset = issue_tile_seq[0];
  wire issue_qbuf = issue_q_seq[0];

  // Issue conditions
  wire [SEQ_BLOCK_SEQ_W-1:0] drain_lag = issue_entry_block_seq - issue_drained;
  wire q_ok = q_full[issue_qbuf] && (q_owner[issue_qbuf*SEQ_Q_SEQ_W+:SEQ_Q_SEQ_W] == issue_q_seq);
  wire kv_ok = tcmd_seq != issue_tile_seq;
  wire sb_ok = !issue_pending[pick_sub];
  wire bank_ok = pick_to_drain ? (drain_lag <= SEQ_DRAIN_LAG_D) : (drain_lag <= SEQ_DRAIN_LAG_X);
  wire cap_ok = issue_inflight < SEQ_MAX_INFLIGHT;
  wire pace_ok = issue_pace <= {{(SEQ_PERIOD_W - 1) {1'b0}}, 1'b1};
  wire issue_try = (issue_state == ST_RUN) && pace_ok && !slc_valid && !job_abort && !job_start &&
      !rld_pulse;
  wire issue_go = issue_try && q_ok && kv_ok && sb_ok && bank_ok && cap_ok;
  wire slc_fire = slc_valid && slc_ready;
  wire [RZF_SUBS-1:0] issue_onehot = issue_go ? pick_onehot : {RZF_SUBS{1'b0}};
  wire [RZF_SUBS-1:0] commit_onehot = cmt_valid ? ({{(RZF_SUBS - 1) {1'b0}}, 1'b1} << cmt_sub) :
      {RZF_SUBS{1'b0}};

  // Tile commands follow the first slice of the tile before
  wire [SEQ_TILE_SEQ_W-1:0] tcmd_ahead = tcmd_seq - issue_tile_seq;
  wire [SEQ_TILE_SEQ_W-1:0] tcmd_fill_ahead = kvfill_tile_seq - tcmd_seq;
  wire tcmd_go = !tcmd_busy && !job_abort && !job_start && !rld_pulse &&
      (tcmd_fill_ahead != {SEQ_TILE_SEQ_W{1'b0}}) && slot_full[tcmd_seq[RZF_SLOT_W-1:0]] &&
      (tcmd_ahead <= {{(SEQ_TILE_SEQ_W - 1) {1'b0}}, issue_started});

  assign issue_done = issue_state == ST_DONE;

  // Cursor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_state <= ST_IDLE;
      issue_ptr <= {SEQ_RING_PTR_W{1'b0}};
      issue_tile <= {SEQ_TILES_W{1'b0}};
      issue_tile_next <= {SEQ_TILES_W{1'b0}};
      issue_left <= {RZF_SUBS{1'b0}};
      issue_act_next <= {RZF_SUBS{1'b0}};
      issue_started <= 1'b0;
      issue_tile_seq <= {SEQ_TILE_SEQ_W{1'b0}};
      issue_q_seq <= {SEQ_Q_SEQ_W{1'b0}};
    end else if (eng_clear) begin
      issue_state <= ST_IDLE;
      issue_ptr <= {SEQ_RING_PTR_W{1'b0}};
      issue_tile <= {SEQ_TILES_W{1'b0}};
      issue_tile_next <= {SEQ_TILES_W{1'b0}};
      issue_left <= {RZF_SUBS{1'b0}};
      issue_act_next <= {RZF_SUBS{1'b0}};
      issue_started <= 1'b0;
      issue_tile_seq <= {SEQ_TILE_SEQ_W{1'b0}};
      issue_q_seq <= {SEQ_Q_SEQ_W{1'b0}};
    end else if (job_start) begin
      issue_state <= ST_ENTER;
      issue_ptr <= {SEQ_RING_PTR_W{1'b0}};
      issue_left <= {RZF_SUBS{1'b0}};
      issue_started <= 1'b0;
      issue_tile_seq <= {SEQ_TILE_SEQ_W{1'b0}};
      issue_q_seq <= {SEQ_Q_SEQ_W{1'b0}};
    end else if (rld_pulse) begin
      // Enter the record's block at its start, inside its tile, or be done
      issue_ptr <= rld_ptr;
      issue_tile_seq <= rld_tile_seq;
      issue_started <= 1'b0;
      issue_tile <= {1'b0, rld_tile};
      issue_tile_next <= {1'b0, rld_tile} + 1'b1;
      issue_left <= rld_left;
      case (rld_mode)
        SEQ_CKP_RESUME: issue_state <= ST_RESUME;
        SEQ_CKP_DONE: issue_state <= ST_DONE;
        default: issue_state <= ST_ENTER;
      endcase
    end else if (job_abort) begin
      issue_state <= ST_IDLE;
    end else begin
      case (issue_state)
        ST_RESUME: begin
          if (issue_entry_valid) begin
            issue_q_seq <= issue_entry_q_seq;
            issue_state <= ST_PREP;
          end
        end
        ST_ENTER: begin
          if (issue_entry_valid) begin
            issue_q_seq <= issue_entry_q_seq;
            issue_tile <= {SEQ_TILES_W{1'b0}};
            issue_tile_next <= {{(SEQ_TILES_W - 1) {1'b0}}, 1'b1};
            issue_left <= issue_entry_active;
            issue_started <= 1'b0;
            if (issue_entry_active != {RZF_SUBS{1'b0}}) begin
              issue_state <= ST_PREP;
            end else begin
              issue_ptr <= issue_ptr + 1'b1;
              if (issue_entry_last) begin
                issue_state <= ST_DONE;
              end
            end
          end
        end
        ST_PREP: begin
          issue_act_next <= entry_beyond_next;
          issue_state <= ST_RUN;
        end
        ST_RUN: begin
          if (issue_go) begin
            issue_started <= 1'b1;
            issue_left <= pick_left;
            if (pick_tile_end) begin
              issue_tile_seq <= issue_tile_seq + 1'b1;
              issue_started  <= 1'b0;
              if (!pick_block_end) begin
                issue_tile <= issue_tile_next;
                issue_tile_next <= issue_tile_next + 1'b1;
                issue_left <= issue_act_next;
                issue_state <= ST_PREP;
              end else begin
                issue_ptr   <= issue_ptr + 1'b1;
                issue_state <= issue_entry_last ? ST_DONE : ST_ENTER;
              end
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Slice command register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slc_valid <= 1'b0;
      slc_cmd <= {RZF_CMD_W{1'b0}};
      slc_entry <= {SEQ_RING_IDX_W{1'b0}};
      slc_tile_end <= 1'b0;
      slc_block_end <= 1'b0;
      issue_tag <= {RZF_TAG_W{1'b0}};
    end else if (eng_clear) begin
      slc_valid <= 1'b0;
      slc_cmd <= {RZF_CMD_W{1'b0}};
      slc_entry <= {SEQ_RING_IDX_W{1'b0}};
      slc_tile_end <= 1'b0;
      slc_block_end <= 1'b0;
      issue_tag <= {RZF_TAG_W{1'b0}};
    end else if (rld_pulse) begin
      // The commit controller starts its tags from 0 again as well
      slc_valid <= 1'b0;
      issue_tag <= {RZF_TAG_W{1'b0}};
    end else begin
      if (slc_fire) begin
        slc_valid <= 1'b0;
      end
      if (issue_go) begin
        slc_valid <= 1'b1;
        slc_cmd[RZF_CMD_TAG_LSB+:RZF_TAG_W] <= issue_tag;
        slc_cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W] <= pick_sub;
        slc_cmd[RZF_CMD_FIRST_BIT] <= pick_first;
        slc_cmd[RZF_CMD_LAST_BIT] <= pick_last;
        slc_cmd[RZF_CMD_QBUF_BIT] <= issue_qbuf;
        slc_cmd[RZF_CMD_SLOT_LSB+:RZF_SLOT_W] <= issue_slot;
        slc_cmd[RZF_CMD_OPSET_BIT] <= issue_opset;
        slc_cmd[RZF_CMD_RDBANK_LSB+:RZF_O_BANK_W] <= pick_rdbank;
        slc_cmd[RZF_CMD_WRBANK_LSB+:RZF_O_BANK_W] <= pick_wrbank;
        slc_cmd[RZF_CMD_KEYBASE_LSB+:RZF_POS_W] <= pick_key_base;
        slc_cmd[RZF_CMD_ROWPOS_LSB+:RZF_POS_W] <= pick_row_pos;
        slc_entry <= issue_ptr[SEQ_RING_IDX_W-1:0];
        slc_tile_end <= pick_tile_end;
        slc_block_end <= pick_block_end;
        issue_tag <= issue_tag + 1'b1;
      end
    end
  end

  // Scoreboard, slices in flight, pacing and drained blocks
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_pending <= {RZF_SUBS{1'b0}};
      issue_inflight <= {SEQ_INFLIGHT_W{1'b0}};
      issue_pace <= {SEQ_PERIOD_W{1'b0}};
      issue_drained <= {SEQ_BLOCK_SEQ_W{1'b0}};
    end else if (eng_clear || job_start) begin
      issue_pending <= {RZF_SUBS{1'b0}};
      issue_inflight <= {SEQ_INFLIGHT_W{1'b0}};
      issue_pace <= {SEQ_PERIOD_W{1'b0}};
      issue_drained <= {SEQ_BLOCK_SEQ_W{1'b0}};
    end else if (rld_pulse) begin
      issue_pending <= {RZF_SUBS{1'b0}};
      issue_inflight <= {SEQ_INFLIGHT_W{1'b0}};
      issue_pace <= {SEQ_PERIOD_W{1'b0}};
      issue_drained <= rld_drained;
    end else begin
      issue_pending <= (issue_pending & ~commit_onehot) | issue_onehot;
      if (issue_go && !cmt_valid) begin
        issue_inflight <= issue_inflight + 1'b1;
      end else if (!issue_go && cmt_valid) begin
        issue_inflight <= issue_inflight - 1'b1;
      end
      if (slc_fire) begin
        issue_pace <= cfg_period - 1'b1;
      end else if (issue_pace != {SEQ_PERIOD_W{1'b0}}) begin
        issue_pace <= issue_pace - 1'b1;
      end
      if (cmt_bank_release) begin
        issue_drained <= issue_drained + 1'b1;
      end
    end
  end

  // Tile commands
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ktile_valid <= 1'b0;
      ktile_slot <= {RZF_SLOT_W{1'b0}};
      ktile_opset <= 1'b0;
      vtile_valid <= 1'b0;
      vtile_slot <= {RZF_SLOT_W{1'b0}};
      vtile_opset <= 1'b0;
      tcmd_seq <= {SEQ_TILE_SEQ_W{1'b0}};
      tcmd_busy <= 1'b0;
    end else if (eng_clear) begin
      ktile_valid <= 1'b0;
      ktile_slot <= {RZF_SLOT_W{1'b0}};
      ktile_opset <= 1'b0;
      vtile_valid <= 1'b0;
      vtile_slot <= {RZF_SLOT_W{1'b0}};
      vtile_opset <= 1'b0;
      tcmd_seq <= {SEQ_TILE_SEQ_W{1'b0}};
      tcmd_busy <= 1'b0;
    end else if (job_start) begin
      tcmd_seq  <= {SEQ_TILE_SEQ_W{1'b0}};
      tcmd_busy <= 1'b0;
    end else if (rld_pulse) begin
      ktile_valid <= 1'b0;
      vtile_valid <= 1'b0;
      tcmd_seq <= rld_tile_seq;
      tcmd_busy <= 1'b0;
    end else begin
      if (ktile_valid && ktile_ready) begin
        ktile_valid <= 1'b0;
      end
      if (vtile_valid && vtile_ready) begin
        vtile_valid <= 1'b0;
      end
      if (tcmd_busy && !ktile_valid && !vtile_valid) begin
        tcmd_busy <= 1'b0;
        tcmd_seq  <= tcmd_seq + 1'b1;
      end
      if (tcmd_go) begin
        ktile_valid <= 1'b1;
        ktile_slot  <= tcmd_seq[RZF_SLOT_W-1:0];
        ktile_opset <= tcmd_seq[0];
        vtile_valid <= 1'b1;
        vtile_slot  <= tcmd_seq[RZF_SLOT_W-1:0];
        vtile_opset <= tcmd_seq[0];
        tcmd_busy   <= 1'b1;
      end
    end
  end

  // Issue positions by tag, written as the slice register is loaded
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < TAGS; i = i + 1) begin
        pos_ptr[i] <= {SEQ_RING_PTR_W{1'b0}};
        pos_tile[i] <= {SEQ_TILE_W{1'b0}};
        pos_tile_seq[i] <= {SEQ_TILE_SEQ_W{1'b0}};
        pos_left[i] <= {RZF_SUBS{1'b0}};
      end
    end else if (issue_go) begin
      pos_ptr[issue_tag] <= issue_ptr;
      pos_tile[issue_tag] <= issue_tile[SEQ_TILE_W-1:0];
      pos_tile_seq[issue_tag] <= issue_tile_seq;
      pos_left[issue_tag] <= issue_left;
    end
  end

  // Checkpoint: the oldest uncommitted slice, or the cursor when none is in
  // flight. A commit on cmt_valid counts already, so the checkpoint of a
  // cycle matches the commits made up to it.
  wire [SEQ_INFLIGHT_W-1:0] ckp_inflight = issue_inflight -
      {{(SEQ_INFLIGHT_W - 1) {1'b0}}, cmt_valid};
  wire [RZF_TAG_W-1:0] ckp_oldest = issue_tag - issue_inflight[RZF_TAG_W-1:0] +
      {{(RZF_TAG_W - 1) {1'b0}}, cmt_valid};
  always @(*) begin
    ckp_mode = SEQ_CKP_RESUME;
    ckp_ptr = issue_ptr;
    ckp_tile = issue_tile[SEQ_TILE_W-1:0];
    ckp_tile_seq = issue_tile_seq;
    ckp_left = issue_left;
    if (ckp_inflight != {SEQ_INFLIGHT_W{1'b0}}) begin
      ckp_ptr = pos_ptr[ckp_oldest];
      ckp_tile = pos_tile[ckp_oldest];
      ckp_tile_seq = pos_tile_seq[ckp_oldest];
      ckp_left = pos_left[ckp_oldest];
    end else if (issue_state == ST_DONE) begin
      ckp_mode = SEQ_CKP_DONE;
    end else if (issue_state == ST_ENTER || issue_state == ST_IDLE) begin
      ckp_mode = SEQ_CKP_START;
      ckp_tile = {SEQ_TILE_W{1'b0}};
      ckp_left = {RZF_SUBS{1'b0}};
    end
  end

  // Stall causes, first one wins
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_stall_kv <= 1'b0;
      seq_stall_q <= 1'b0;
      seq_stall_bank <= 1'b0;
    end else if (eng_clear) begin
      seq_stall_kv <= 1'b0;
      seq_stall_q <= 1'b0;
      seq_stall_bank <= 1'b0;
    end else begin
      seq_stall_q <= issue_try && !q_ok;
      seq_stall_kv <= issue_try && q_ok && !kv_ok;
      seq_stall_bank <= issue_try && q_ok && kv_ok && !(sb_ok && bank_ok && cap_ok);
    end
  end

endmodule
