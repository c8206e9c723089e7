// Normalizer. Each accepted drain takes one of eight slots. Its rows' m and l
// are read first and turned into recip(l), the log-sum-exp and the row flags.
// The sub-block's O words are then read in passes of eight rows (BF16) or
// four rows (FP32). Every word is scaled by the pass's reciprocals, rounded and
// written into one of four transpose buffers, from which the rows leave in
// row order, one 64-byte beat per cycle, followed by the log-sum-exp group.
// With CHECK set, each pass's rows of O are summed as they are read and
// compared with the rows' C before the buffer may be sent; a failing pass is
// held and reported on nrm_chk_fail, and the pair re-drains. ls_flush drops
// every drain and returns the unit to idle with the job's constants kept, and
// eng_clear does the same and forgets the job.
module rzf_norm #(
    parameter CHECK = 1
) (
    clk,
    rst_n,
    job_desc,
    job_start,
    eng_clear,
    ls_flush,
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
    nrm_nan,
    nrm_overflow,
    nrm_masked,
    nrm_chk_fail,
    nrm_rd_first
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_fp.vh"

  localparam FP_W = RZF_FP32_W;
  localparam ML_W = 2 * FP_W;
  localparam ROWS = RZF_SUB_ROWS;
  localparam ROWS_W = RZF_ROW_W + 1;
  localparam COPY_W = RZF_O_BANK_W;
  localparam BEAT_W = 3;
  localparam DATA_W = RZF_AXI_DATA_W;
  localparam WORD_W = RZF_O_WORD_W;
  localparam WORDS_W = 6;
  localparam WORD_INDEX_W = 5;
  localparam SLOTS = 8;
  localparam SLOT_W = 3;
  // Four buffers, so the buffer index wraps by itself
  localparam BUFFERS = 4;
  localparam BUF_W = 2;
  localparam UNITS = 8;
  localparam UNIT_W = 64;
  localparam UNIT_ADDR_W = 5;
  localparam PASS_W = 2;
  localparam STATE_LAT = 20;
  localparam SCALE_LAT = 3;
  localparam BF16_ROWS_PER_PASS = 8;
  localparam FP32_ROWS_PER_PASS = 4;
  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_FILL = 2'd1;
  localparam [1:0] BUF_FULL = 2'd2;
  localparam [1:0] BUF_CHECK = 2'd3;
  localparam [FP_W-1:0] FP32_ZERO = {FP_W{1'b0}};
  localparam [RZF_BF16_W-2:0] BF16_INF_MAG = 15'h7F80;

  input wire clk;
  input wire rst_n;

  // Only the head dimension, OUT_FP32 and LSE are decoded here
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RZF_DESC_W-1:0] job_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire job_start;
  input wire eng_clear;
  input wire ls_flush;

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
  // {A, C}, used only with CHECK
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ML_W-1:0] n_rs_ca;
  /* verilator lint_on UNUSEDSIGNAL */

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

  output reg nrm_nan;
  output reg nrm_overflow;
  output reg [ROWS_W-1:0] nrm_masked;
  output wire nrm_chk_fail;
  output wire nrm_rd_first;

  integer item;
  genvar unit;

  // ---------------------------------------------------------------------------
  // Job constants

  reg nrm_cfg_ready;
  reg nrm_cfg_fp32;
  reg nrm_cfg_lse;
  reg [RZF_D_W-1:0] nrm_cfg_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrm_cfg_ready <= 1'b0;
    end else if (eng_clear) begin
      nrm_cfg_ready <= 1'b0;
    end else if (job_start) begin
      nrm_cfg_ready <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (job_start) begin
      nrm_cfg_fp32 <= job_desc[RZF_DESC_WORD_W*RZF_DW_FLAGS+RZF_DF_OUT_FP32];
      nrm_cfg_lse <= job_desc[RZF_DESC_WORD_W*RZF_DW_FLAGS+RZF_DF_LSE];
      nrm_cfg_d <= job_desc[RZF_DESC_WORD_W*RZF_DW_FLAGS+RZF_DF_D_LSB+:RZF_D_W];
    end
  end

  // Words of a sub-block, beats of a row, rows of a pass
  wire [WORDS_W-1:0] nrm_words = nrm_cfg_d[RZF_D_W-1:2];
  wire [BEAT_W:0] nrm_beats = nrm_cfg_fp32 ? nrm_cfg_d[RZF_D_W-1:4]
                                          : nrm_cfg_d[RZF_D_W-1:5] + {3'd0, nrm_cfg_d[4]};
  wire [RZF_ROW_W-1:0] nrm_pass_rows = nrm_cfg_fp32 ? FP32_ROWS_PER_PASS[RZF_ROW_W-1:0]
                                                    : BF16_ROWS_PER_PASS[RZF_ROW_W-1:0];

  // ---------------------------------------------------------------------------
  // Drain slots

  reg [SLOT_W:0] nrm_alloc_ptr;
  reg [SLOT_W:0] nrm_free_ptr;
  reg [COPY_W-1:0] nrm_slot_bank[0:SLOTS-1];
  reg [RZF_SUB_W-1:0] nrm_slot_sub[0:SLOTS-1];
  reg [RZF_HEAD_W-1:0] nrm_slot_head[0:SLOTS-1];
  reg [RZF_POS_W-1:0] nrm_slot_row_pos[0:SLOTS-1];
  reg [ROWS_W-1:0] nrm_slot_rows[0:SLOTS-1];
  reg [SLOTS-1:0] nrm_slot_empty;
  reg [ROWS_W-1:0] nrm_slot_done[0:SLOTS-1];

  // Flush. Control state stays cleared until the output skid buffer is empty,
  // so a beat that waits in stage e1 is pushed and purged rather than withdrawn.
  // eng_clear flushes too, because a drain that job_abort held at the closed
  // write DMA must not go out once the abort ends.
  reg nrm_purge;
  wire nrm_clear = ls_flush | eng_clear | nrm_purge;

  wire [SLOT_W:0] nrm_slots_used = nrm_alloc_ptr - nrm_free_ptr;
  assign drn_ready = nrm_cfg_ready & (nrm_slots_used < SLOTS) & ~nrm_clear;
  wire nrm_drn_fire = drn_valid & drn_ready;
  wire [SLOT_W-1:0] nrm_alloc_slot = nrm_alloc_ptr[SLOT_W-1:0];

  // Slot contents, without reset because a slot is read only while allocated
  always @(posedge clk) begin
    if (nrm_drn_fire) begin
      nrm_slot_bank[nrm_alloc_slot] <= drn_bank;
      nrm_slot_sub[nrm_alloc_slot] <= drn_sub;
      nrm_slot_head[nrm_alloc_slot] <= drn_head;
      nrm_slot_row_pos[nrm_alloc_slot] <= drn_row_pos;
      nrm_slot_rows[nrm_alloc_slot] <= drn_rows;
      nrm_slot_empty[nrm_alloc_slot] <= drn_empty;
    end
  end

  // Passes of a slot
  function [PASS_W:0] passes_of;
    input [ROWS_W-1:0] rows;
    input fp32;
    begin
      passes_of = fp32 ? rows[ROWS_W-1:2] + {2'd0, rows[1:0] != 2'd0}
                       : {1'b0, rows[ROWS_W-1:3]} + {2'd0, rows[2:0] != 3'd0};
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Row constants, one state read per row, results into the slot's table

  reg [SLOT_W:0] nrm_st_ptr;
  reg [RZF_ROW_W-1:0] nrm_st_row;
  wire [SLOT_W-1:0] nrm_st_slot = nrm_st_ptr[SLOT_W-1:0];
  wire nrm_st_pending = nrm_st_ptr != nrm_alloc_ptr;
  wire nrm_st_skip = nrm_slot_empty[nrm_st_slot];

  assign n_rs_en   = nrm_st_pending & ~nrm_st_skip & ~nrm_clear;
  assign n_rs_copy = nrm_slot_bank[nrm_st_slot];
  assign n_rs_row  = {nrm_slot_sub[nrm_st_slot], nrm_st_row};
  wire nrm_rs_fire = n_rs_en & n_rs_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrm_st_ptr <= {(SLOT_W + 1) {1'b0}};
      nrm_st_row <= {RZF_ROW_W{1'b0}};
    end else if (nrm_clear) begin
      nrm_st_ptr <= {(SLOT_W + 1) {1'b0}};
      nrm_st_row <= {RZF_ROW_W{1'b0}};
    end else if (nrm_st_pending && nrm_st_skip) begin
      nrm_st_ptr <= nrm_st_ptr + 1'b1;
    end else if (nrm_rs_fire) begin
      nrm_st_row <= nrm_st_row + 1'b1;
      if (nrm_st_row == {RZF_ROW_W{1'b1}}) begin
        nrm_st_ptr <= nrm_st_ptr + 1'b1;
      end
    end
  end

  // Tags of reads in flight (valid, slot, row)
  localparam ST_TAG_W = 1 + SLOT_W + RZF_ROW_W;
  localparam ST_TAG_LAT = RZF_RS_RD_LAT + STATE_LAT;
  reg [ST_TAG_W-1:0] nrm_st_tag[0:ST_TAG_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (item = 0; item < ST_TAG_LAT; item = item + 1) begin
        nrm_st_tag[item] <= {ST_TAG_W{1'b0}};
      end
    end else if (nrm_clear) begin
      for (item = 0; item < ST_TAG_LAT; item = item + 1) begin
        nrm_st_tag[item] <= {ST_TAG_W{1'b0}};
      end
    end else begin
      nrm_st_tag[0] <= {nrm_rs_fire, nrm_st_slot, nrm_st_row};
      for (item = 1; item < ST_TAG_LAT; item = item + 1) begin
        nrm_st_tag[item] <= nrm_st_tag[item-1];
      end
    end
  end

  wire [FP_W-1:0] nrm_st_recip;
  wire [FP_W-1:0] nrm_st_lse;
  wire nrm_st_nan;
  wire nrm_st_masked;

  rzf_norm_state u_state (
      .clk         (clk),
      .state_ml    (n_rs_ml),
      .state_recip (nrm_st_recip),
      .state_lse   (nrm_st_lse),
      .state_nan   (nrm_st_nan),
      .state_masked(nrm_st_masked)
  );

  wire [ST_TAG_W-1:0] nrm_st_out = nrm_st_tag[ST_TAG_LAT-1];
  wire nrm_st_out_valid = nrm_st_out[ST_TAG_W-1];
  wire [SLOT_W-1:0] nrm_st_out_slot = nrm_st_out[RZF_ROW_W+:SLOT_W];
  wire [RZF_ROW_W-1:0] nrm_st_out_row = nrm_st_out[RZF_ROW_W-1:0];

  // Table of row constants, slot-major
  reg [FP_W-1:0] nrm_tab_recip[0:SLOTS*ROWS-1];
  reg [FP_W-1:0] nrm_tab_lse[0:SLOTS*ROWS-1];
  reg [ROWS-1:0] nrm_tab_nan[0:SLOTS-1];
  reg [ROWS-1:0] nrm_tab_masked[0:SLOTS-1];

  always @(posedge clk) begin
    if (nrm_st_out_valid) begin
      nrm_tab_recip[{nrm_st_out_slot, nrm_st_out_row}] <= nrm_st_recip;
      nrm_tab_lse[{nrm_st_out_slot, nrm_st_out_row}] <= nrm_st_lse;
      nrm_tab_nan[nrm_st_out_slot][nrm_st_out_row] <= nrm_st_nan;
      nrm_tab_masked[nrm_st_out_slot][nrm_st_out_row] <= nrm_st_masked;
    end
  end

  // A slot is ready for its passes once all 16 rows are in (or it is empty)
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (item = 0; item < SLOTS; item = item + 1) begin
        nrm_slot_done[item] <= {ROWS_W{1'b0}};
      end
    end else if (nrm_clear) begin
      for (item = 0; item < SLOTS; item = item + 1) begin
        nrm_slot_done[item] <= {ROWS_W{1'b0}};
      end
    end else begin
      for (item = 0; item < SLOTS; item = item + 1) begin
        if (nrm_drn_fire && nrm_alloc_slot == item[SLOT_W-1:0]) begin
          nrm_slot_done[item] <= drn_empty ? ROWS[ROWS_W-1:0] : {ROWS_W{1'b0}};
        end else if (nrm_st_out_valid && nrm_st_out_slot == item[SLOT_W-1:0]) begin
          nrm_slot_done[item] <= nrm_slot_done[item] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Passes, O reads into the transpose buffers

  wire nrm_chk_pass;
  wire [BUF_W-1:0] nrm_chk_buf;
  reg [1:0] nrm_buf_state[0:BUFFERS-1];
  reg [SLOT_W-1:0] nrm_buf_slot[0:BUFFERS-1];
  reg [PASS_W-1:0] nrm_buf_pass[0:BUFFERS-1];
  reg [WORDS_W-1:0] nrm_buf_count[0:BUFFERS-1];

  reg [SLOT_W:0] nrm_fill_ptr;
  reg [PASS_W-1:0] nrm_fill_pass;
  reg [BUF_W-1:0] nrm_fill_buf;
  reg [WORD_INDEX_W-1:0] nrm_fill_word;
  reg nrm_fill_active;

  wire [SLOT_W-1:0] nrm_fill_slot = nrm_fill_ptr[SLOT_W-1:0];
  wire nrm_fill_empty = nrm_slot_empty[nrm_fill_slot];
  wire nrm_fill_claim = ~nrm_fill_active & (nrm_fill_ptr != nrm_alloc_ptr)
      & (nrm_slot_done[nrm_fill_slot] == ROWS[ROWS_W-1:0])
      & (nrm_buf_state[nrm_fill_buf] == BUF_FREE);
  wire nrm_fill_last_pass = {1'b0, nrm_fill_pass} == passes_of(
      nrm_slot_rows[nrm_fill_slot], nrm_cfg_fp32
  ) - 1'b1;

  // The cycle that claims a buffer already reads the pass's first word
  wire [WORD_INDEX_W-1:0] nrm_fill_word_now = nrm_fill_active ? nrm_fill_word
                                                               : {WORD_INDEX_W{1'b0}};
  wire nrm_fill_last_word = {1'b0, nrm_fill_word_now} == nrm_words - 1'b1;

  assign n_rd_en   = (nrm_fill_active | (nrm_fill_claim & ~nrm_fill_empty)) & ~nrm_clear;
  assign n_rd_bank = nrm_slot_bank[nrm_fill_slot];
  assign n_rd_addr = {nrm_slot_sub[nrm_fill_slot], nrm_fill_word_now};
  wire nrm_rd_fire = n_rd_en & n_rd_gnt;

  // An empty drain needs no O, so its pass is full at once
  wire nrm_fill_done = (nrm_fill_claim & nrm_fill_empty) | (nrm_rd_fire & nrm_fill_last_word);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrm_fill_ptr <= {(SLOT_W + 1) {1'b0}};
      nrm_fill_pass <= {PASS_W{1'b0}};
      nrm_fill_buf <= {BUF_W{1'b0}};
      nrm_fill_word <= {WORD_INDEX_W{1'b0}};
      nrm_fill_active <= 1'b0;
    end else if (nrm_clear) begin
      nrm_fill_ptr <= {(SLOT_W + 1) {1'b0}};
      nrm_fill_pass <= {PASS_W{1'b0}};
      nrm_fill_buf <= {BUF_W{1'b0}};
      nrm_fill_word <= {WORD_INDEX_W{1'b0}};
      nrm_fill_active <= 1'b0;
    end else begin
      if (nrm_rd_fire) begin
        nrm_fill_word   <= nrm_fill_word_now + 1'b1;
        nrm_fill_active <= ~nrm_fill_last_word;
      end else if (nrm_fill_claim && !nrm_fill_empty) begin
        nrm_fill_word   <= {WORD_INDEX_W{1'b0}};
        nrm_fill_active <= 1'b1;
      end
      if (nrm_fill_done) begin
        nrm_fill_buf <= nrm_fill_buf + 1'b1;
        if (nrm_fill_last_pass) begin
          nrm_fill_pass <= {PASS_W{1'b0}};
          nrm_fill_ptr  <= nrm_fill_ptr + 1'b1;
        end else begin
          nrm_fill_pass <= nrm_fill_pass + 1'b1;
        end
      end
    end
  end

  // Read tags (valid, buffer, word)
  localparam RD_TAG_W = 1 + BUF_W + WORD_INDEX_W;
  reg [RD_TAG_W-1:0] nrm_rd_tag[0:RZF_SPAD_RD_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (item = 0; item < RZF_SPAD_RD_LAT; item = item + 1) begin
        nrm_rd_tag[item] <= {RD_TAG_W{1'b0}};
      end
    end else if (nrm_clear) begin
      for (item = 0; item < RZF_SPAD_RD_LAT; item = item + 1) begin
        nrm_rd_tag[item] <= {RD_TAG_W{1'b0}};
      end
    end else begin
      nrm_rd_tag[0] <= {nrm_rd_fire, nrm_fill_buf, nrm_fill_word_now};
      for (item = 1; item < RZF_SPAD_RD_LAT; item = item + 1) begin
        nrm_rd_tag[item] <= nrm_rd_tag[item-1];
      end
    end
  end

  wire [RD_TAG_W-1:0] nrm_rd_back = nrm_rd_tag[RZF_SPAD_RD_LAT-1];
  wire [BUF_W-1:0] nrm_rd_back_buf = nrm_rd_back[WORD_INDEX_W+:BUF_W];
  wire [SLOT_W-1:0] nrm_rd_back_slot = nrm_buf_slot[nrm_rd_back_buf];
  wire [PASS_W-1:0] nrm_rd_back_pass = nrm_buf_pass[nrm_rd_back_buf];

  // The returned word is taken, and its first element (row 0) is used
  assign nrm_rd_first = nrm_rd_back[RD_TAG_W-1] & ~nrm_clear
      & (nrm_cfg_fp32 ? nrm_rd_back_pass == {PASS_W{1'b0}} : ~nrm_rd_back_pass[0]);

  // Stage n0, the pass's rows of the returned word and their reciprocals
  reg [32*FP_W-1:0] nrm_o_pick;
  reg [UNITS*FP_W-1:0] nrm_recip_pick;
  reg [RZF_ROW_W-1:0] nrm_pick_row;

  always @(*) begin
    for (item = 0; item < UNITS; item = item + 1) begin
      if (nrm_cfg_fp32) begin
        nrm_pick_row = {nrm_rd_back_pass, item[2:1]};
        nrm_o_pick[4*FP_W*item+:4*FP_W] = {
          {2 * FP_W{1'b0}}, n_rd_data[4*FP_W*nrm_pick_row+2*FP_W*item[0]+:2*FP_W]
        };
      end else begin
        nrm_pick_row = {nrm_rd_back_pass[0], item[2:0]};
        nrm_o_pick[4*FP_W*item+:4*FP_W] = n_rd_data[4*FP_W*nrm_pick_row+:4*FP_W];
      end
      nrm_recip_pick[FP_W*item+:FP_W] = nrm_tab_recip[{nrm_rd_back_slot, nrm_pick_row}];
    end
  end

  reg [32*FP_W-1:0] nrm_o_n0;
  reg [UNITS*FP_W-1:0] nrm_recip_n0;
  reg [RD_TAG_W-1:0] nrm_tag_n0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrm_tag_n0 <= {RD_TAG_W{1'b0}};
    end else if (nrm_clear) begin
      nrm_tag_n0 <= {RD_TAG_W{1'b0}};
    end else begin
      nrm_tag_n0 <= nrm_rd_back;
    end
  end

  always @(posedge clk) begin
    nrm_o_n0 <= nrm_o_pick;
    nrm_recip_n0 <= nrm_recip_pick;
  end

  // Stages n1 to n3, scale and round
  wire [UNITS*UNIT_W-1:0] nrm_units;
  reg [RD_TAG_W-1:0] nrm_tag_n[1:SCALE_LAT];

  rzf_norm_scale u_scale (
      .clk        (clk),
      .scale_fp32 (nrm_cfg_fp32),
      .scale_o    (nrm_o_n0),
      .scale_recip(nrm_recip_n0),
      .scale_units(nrm_units)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (item = 1; item <= SCALE_LAT; item = item + 1) begin
        nrm_tag_n[item] <= {RD_TAG_W{1'b0}};
      end
    end else if (nrm_clear) begin
      for (item = 1; item <= SCALE_LAT; item = item + 1) begin
        nrm_tag_n[item] <= {RD_TAG_W{1'b0}};
      end
    end else begin
      nrm_tag_n[1] <= nrm_tag_n0;
      for (item = 2; item <= SCALE_LAT; item = item + 1) begin
        nrm_tag_n[item] <= nrm_tag_n[item-1];
      end
    end
  end

  // Buffer write. Unit u of word g goes to bank (u + rot) mod 8 at the
  // address of its row and beat
  wire [RD_TAG_W-1:0] nrm_wr_tag = nrm_tag_n[SCALE_LAT];
  wire nrm_wr_en = nrm_wr_tag[RD_TAG_W-1];
  wire [BUF_W-1:0] nrm_wr_buf = nrm_wr_tag[WORD_INDEX_W+:BUF_W];
  wire [WORD_INDEX_W-1:0] nrm_wr_word = nrm_wr_tag[WORD_INDEX_W-1:0];
  wire [2:0] nrm_wr_rot = nrm_cfg_fp32 ? {nrm_wr_word[1:0], 1'b0} : nrm_wr_word[2:0];
  wire [UNITS*UNIT_ADDR_W-1:0] nrm_wr_addr;

  generate
    for (unit = 0; unit < UNITS; unit = unit + 1) begin : g_unit_addr
      assign nrm_wr_addr[UNIT_ADDR_W*unit+:UNIT_ADDR_W] = nrm_cfg_fp32
          ? {unit[2:1], nrm_wr_word[4:2]} : {unit[2:0], nrm_wr_word[4:3]};
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Pass check. The rows of the pass are summed as their words return, with
  // the output array's sum16 tree, and |S (-) C| is compared with the
  // tolerance (A (*) 2^-17) (+) 2^-116 of the row. A fault-free read gives
  // S = C exactly, because C is the output array's sum of the same O.

  generate
    if (CHECK != 0) begin : g_check
      localparam [FP_W-1:0] TOL_REL = 32'h3700_0000;  // 2^-17
      localparam [FP_W-1:0] TOL_ABS = 32'h0580_0000;  // 2^-116
      localparam [7:0] EXP_MAX = 8'hFF;
      localparam QUARTER_W = 2;
      localparam CHUNK_W = WORD_INDEX_W - QUARTER_W;
      localparam LANES = 4;
      localparam WORD_ROW_W = LANES * FP_W;
      // Row sums from the word's return, as in the output array's check
      localparam WORD_AT = 4;
      localparam PAIR_AT = 6;
      localparam CHUNK_AT = 8;
      localparam SUM_AT = 10;
      // Tolerance from the state read's data: multiply, then add
      localparam TOL_TAP = RZF_RS_RD_LAT - 1 + 5;
      localparam CA_TAP = RZF_RS_RD_LAT - 1;

      // C and tolerance of every row, beside the row constants
      reg [FP_W-1:0] ck_tab_c[0:SLOTS*ROWS-1];
      reg [FP_W-1:0] ck_tab_tol[0:SLOTS*ROWS-1];
      wire [FP_W-1:0] ck_scaled;
      wire [FP_W-1:0] ck_tol_new;
      wire [ST_TAG_W-1:0] ck_ca_tag = nrm_st_tag[CA_TAP];
      wire [ST_TAG_W-1:0] ck_tol_tag = nrm_st_tag[TOL_TAP];

      rzf_fp32_mul u_tol_scale (
          .clk   (clk),
          .en    (1'b1),
          .a     (n_rs_ca[FP_W+:FP_W]),
          .b     (TOL_REL),
          .result(ck_scaled)
      );

      rzf_acc_add u_tol_add (
          .clk    (clk),
          .in_a   (ck_scaled),
          .in_b   (TOL_ABS),
          .out_sum(ck_tol_new)
      );

      always @(posedge clk) begin
        if (ck_ca_tag[ST_TAG_W-1]) begin
          ck_tab_c[ck_ca_tag[ST_TAG_W-2:0]] <= n_rs_ca[FP_W-1:0];
        end
        if (ck_tol_tag[ST_TAG_W-1]) begin
          ck_tab_tol[ck_tol_tag[ST_TAG_W-2:0]] <= ck_tol_new;
        end
      end

      // Word positions behind the return
      reg [SUM_AT:1] ck_valid;
      reg [SUM_AT:1] ck_last;
      reg [WORD_INDEX_W-1:0] ck_word[1:SUM_AT];
      reg [BUF_W-1:0] ck_buf[1:SUM_AT];
      integer stage;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ck_valid <= {SUM_AT{1'b0}};
        end else if (nrm_clear) begin
          ck_valid <= {SUM_AT{1'b0}};
        end else begin
          ck_valid <= {ck_valid[SUM_AT-1:1], nrm_rd_back[RD_TAG_W-1]};
        end
      end

      always @(posedge clk) begin
        ck_last <= {ck_last[SUM_AT-1:1], {1'b0, nrm_rd_back[WORD_INDEX_W-1:0]} == nrm_words - 1'b1};
        ck_word[1] <= nrm_rd_back[WORD_INDEX_W-1:0];
        ck_buf[1] <= nrm_rd_back_buf;
        for (stage = 2; stage <= SUM_AT; stage = stage + 1) begin
          ck_word[stage] <= ck_word[stage-1];
          ck_buf[stage]  <= ck_buf[stage-1];
        end
      end

      wire [QUARTER_W-1:0] ck_quarter_pair = ck_word[PAIR_AT][QUARTER_W-1:0];
      wire [QUARTER_W-1:0] ck_quarter_chunk = ck_word[CHUNK_AT][QUARTER_W-1:0];
      wire [QUARTER_W-1:0] ck_quarter_sum = ck_word[SUM_AT][QUARTER_W-1:0];
      wire ck_chunk_zero = ck_word[CHUNK_AT][WORD_INDEX_W-1:QUARTER_W] == {CHUNK_W{1'b0}};
      wire ck_sum_zero = ck_word[SUM_AT][WORD_INDEX_W-1:QUARTER_W] == {CHUNK_W{1'b0}};
      wire ck_hold_b = ck_valid[WORD_AT] & ~ck_word[WORD_AT][0];
      wire ck_hold_c = ck_valid[PAIR_AT] & (ck_quarter_pair == 2'd1);
      wire ck_total_chunk = ck_valid[CHUNK_AT] & (ck_quarter_chunk == 2'd3) & ck_chunk_zero;
      wire ck_total_sum = ck_valid[SUM_AT] & (ck_quarter_sum == 2'd3) & ~ck_sum_zero;
      wire ck_final = ck_valid[SUM_AT] & ck_last[SUM_AT];

      // Operands of the comparison, one cycle after the final sum
      reg ck_cmp_valid;
      reg [BUF_W-1:0] ck_cmp_buf;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ck_cmp_valid <= 1'b0;
        end else if (nrm_clear) begin
          ck_cmp_valid <= 1'b0;
        end else begin
          ck_cmp_valid <= ck_final;
        end
      end

      always @(posedge clk) begin
        if (ck_final) begin
          ck_cmp_buf <= ck_buf[SUM_AT];
        end
      end

      wire [SLOT_W-1:0] ck_cmp_slot = nrm_buf_slot[ck_cmp_buf];
      wire [PASS_W-1:0] ck_cmp_pass = nrm_buf_pass[ck_cmp_buf];

      // Result two cycles later, after the subtract
      reg [2:1] ck_res_valid;
      reg [BUF_W-1:0] ck_res_buf[1:2];
      reg [UNITS-1:0] ck_res_live[1:2];
      reg [UNITS*FP_W-1:0] ck_res_tol[1:2];
      wire [UNITS*FP_W-1:0] ck_diff;
      reg [UNITS-1:0] ck_live;
      reg [UNITS*FP_W-1:0] ck_tol;
      reg [RZF_ROW_W-1:0] ck_cmp_row;

      always @(*) begin
        for (item = 0; item < UNITS; item = item + 1) begin
          ck_cmp_row = nrm_cfg_fp32 ? {ck_cmp_pass, item[1:0]} : {ck_cmp_pass[0], item[2:0]};
          ck_live[item] = (nrm_cfg_fp32 ? item < FP32_ROWS_PER_PASS : 1'b1)
              & ({1'b0, ck_cmp_row} < nrm_slot_rows[ck_cmp_slot]);
          ck_tol[FP_W*item+:FP_W] = ck_tab_tol[{ck_cmp_slot, ck_cmp_row}];
        end
      end

      genvar row;
      for (row = 0; row < UNITS; row = row + 1) begin : g_row
        // Row of the pass for this sum, picked from the returned word
        wire [RZF_ROW_W-1:0] pick_row = nrm_cfg_fp32 ? {nrm_rd_back_pass, row[1:0]}
                                                    : {nrm_rd_back_pass[0], row[2:0]};
        wire [WORD_ROW_W-1:0] values = n_rd_data[WORD_ROW_W*pick_row+:WORD_ROW_W];
        wire [FP_W-1:0] total;
        wire [RZF_ROW_W-1:0] cmp_row = nrm_cfg_fp32 ? {ck_cmp_pass, row[1:0]}
                                                   : {ck_cmp_pass[0], row[2:0]};
        wire [FP_W-1:0] row_c = ck_tab_c[{ck_cmp_slot, cmp_row}];

        rzf_out_rowsum u_sum (
            .clk           (clk),
            .in_word       (values),
            .in_hold_b     (ck_hold_b),
            .in_hold_c     (ck_hold_c),
            .in_total_chunk(ck_total_chunk),
            .in_total_sum  (ck_total_sum),
            .in_final      (ck_final),
            .out_total     (total)
        );

        rzf_acc_add u_diff (
            .clk    (clk),
            .in_a   (total),
            .in_b   ({~row_c[FP_W-1], row_c[FP_W-2:0]}),
            .out_sum(ck_diff[FP_W*row+:FP_W])
        );
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ck_res_valid <= 2'b00;
        end else if (nrm_clear) begin
          ck_res_valid <= 2'b00;
        end else begin
          ck_res_valid <= {ck_res_valid[1], ck_cmp_valid};
        end
      end

      always @(posedge clk) begin
        ck_res_buf[1]  <= ck_cmp_buf;
        ck_res_live[1] <= ck_live;
        ck_res_tol[1]  <= ck_tol;
        ck_res_buf[2]  <= ck_res_buf[1];
        ck_res_live[2] <= ck_res_live[1];
        ck_res_tol[2]  <= ck_res_tol[1];
      end

      // A row fails when its tolerance is finite and the difference is not
      // within it (a NaN difference fails)
      reg [UNITS-1:0] ck_row_fail;
      reg [ FP_W-1:0] ck_row_tol;
      reg [ FP_W-1:0] ck_row_diff;

      always @(*) begin
        for (item = 0; item < UNITS; item = item + 1) begin
          ck_row_tol = ck_res_tol[2][FP_W*item+:FP_W];
          ck_row_diff = {1'b0, ck_diff[FP_W*item+:FP_W-1]};
          ck_row_fail[item] = ck_res_live[2][item] &
              (ck_row_tol[FP_W-2-:8] != EXP_MAX) & ~fp32_le(ck_row_diff, ck_row_tol);
        end
      end

      // A passing pass releases its buffer at once. A failure is reported
      // from a register, because the pair flushes on it within the cycle.
      reg ck_fail_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ck_fail_q <= 1'b0;
        end else if (nrm_clear) begin
          ck_fail_q <= 1'b0;
        end else begin
          ck_fail_q <= ck_res_valid[2] & (|ck_row_fail);
        end
      end

      assign nrm_chk_pass = ck_res_valid[2] & ~(|ck_row_fail);
      assign nrm_chk_buf  = ck_res_buf[2];
      assign nrm_chk_fail = ck_fail_q;
    end else begin : g_no_check
      assign nrm_chk_pass = 1'b0;
      assign nrm_chk_buf  = {BUF_W{1'b0}};
      assign nrm_chk_fail = 1'b0;
    end
  endgenerate

  // ---------------------------------------------------------------------------
  // Emission of each full buffer's rows in order, then the log-sum-exp group

  reg [BUF_W-1:0] nrm_emit_buf;
  reg [RZF_ROW_W-1:0] nrm_emit_index;
  reg [BEAT_W-1:0] nrm_emit_beat;
  reg nrm_emit_lse;
  reg [SLOT_W-1:0] nrm_lse_slot;

  wire nrm_skid_ready;
  reg nrm_valid_e1;
  wire nrm_push = nrm_valid_e1 & nrm_skid_ready;
  wire nrm_e1_free = ~nrm_valid_e1 | nrm_push;

  wire [SLOT_W-1:0] nrm_emit_slot = nrm_buf_slot[nrm_emit_buf];
  wire [PASS_W-1:0] nrm_emit_pass = nrm_buf_pass[nrm_emit_buf];
  wire [RZF_ROW_W-1:0] nrm_emit_row = nrm_cfg_fp32 ? {nrm_emit_pass, nrm_emit_index[1:0]}
                                                   : {nrm_emit_pass[0], nrm_emit_index[2:0]};
  wire [ROWS_W-1:0] nrm_emit_rows = nrm_slot_rows[nrm_emit_slot];
  wire nrm_emit_last_beat = {1'b0, nrm_emit_beat} == nrm_beats - 1'b1;
  wire nrm_emit_last_row = ({1'b0, nrm_emit_row} == nrm_emit_rows - 1'b1)
      | (nrm_emit_index == nrm_pass_rows - 1'b1);
  wire nrm_emit_last_pass = {1'b0, nrm_emit_pass} == passes_of(nrm_emit_rows, nrm_cfg_fp32) - 1'b1;

  wire nrm_emit_row_go = ~nrm_emit_lse & (nrm_buf_state[nrm_emit_buf] == BUF_FULL) & nrm_e1_free;
  wire nrm_emit_lse_go = nrm_emit_lse & nrm_e1_free;
  wire nrm_buf_done = nrm_emit_row_go & nrm_emit_last_beat & nrm_emit_last_row;
  wire nrm_row_eod = nrm_buf_done & nrm_emit_last_pass & ~nrm_cfg_lse;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrm_emit_buf   <= {BUF_W{1'b0}};
      nrm_emit_index <= {RZF_ROW_W{1'b0}};
      nrm_emit_beat  <= {BEAT_W{1'b0}};
      nrm_emit_lse   <= 1'b0;
    end else if (nrm_clear) begin
      nrm_emit_buf   <= {BUF_W{1'b0}};
      nrm_emit_index <= {RZF_ROW_W{1'b0}};
      nrm_emit_beat  <= {BEAT_W{1'b0}};
      nrm_emit_lse   <= 1'b0;
    end else if (nrm_emit_lse_go) begin
      nrm_emit_lse <= 1'b0;
    end else if (nrm_emit_row_go) begin
      if (!nrm_emit_last_beat) begin
        nrm_emit_beat <= nrm_emit_beat + 1'b1;
      end else begin
        nrm_emit_beat <= {BEAT_W{1'b0}};
        if (!nrm_emit_last_row) begin
          nrm_emit_index <= nrm_emit_index + 1'b1;
        end else begin
          nrm_emit_index <= {RZF_ROW_W{1'b0}};
          nrm_emit_buf   <= nrm_emit_buf + 1'b1;
          nrm_emit_lse   <= nrm_emit_last_pass & nrm_cfg_lse;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (nrm_buf_done) begin
      nrm_lse_slot <= nrm_emit_slot;
    end
  end

  // Buffer states
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (item = 0; item < BUFFERS; item = item + 1) begin
        nrm_buf_state[item] <= BUF_FREE;
        nrm_buf_count[item] <= {WORDS_W{1'b0}};
      end
    end else if (nrm_clear) begin
      for (item = 0; item < BUFFERS; item = item + 1) begin
        nrm_buf_state[item] <= BUF_FREE;
        nrm_buf_count[item] <= {WORDS_W{1'b0}};
      end
    end else begin
      for (item = 0; item < BUFFERS; item = item + 1) begin
        if (nrm_fill_claim && nrm_fill_buf == item[BUF_W-1:0]) begin
          nrm_buf_state[item] <= nrm_fill_empty ? BUF_FULL : BUF_FILL;
          nrm_buf_count[item] <= {WORDS_W{1'b0}};
        end else if (nrm_wr_en && nrm_wr_buf == item[BUF_W-1:0]) begin
          nrm_buf_count[item] <= nrm_buf_count[item] + 1'b1;
          if (nrm_buf_count[item] == nrm_words - 1'b1) begin
            nrm_buf_state[item] <= (CHECK != 0) ? BUF_CHECK : BUF_FULL;
          end
        end else if (nrm_chk_pass && nrm_chk_buf == item[BUF_W-1:0]) begin
          nrm_buf_state[item] <= BUF_FULL;
        end else if (nrm_buf_done && nrm_emit_buf == item[BUF_W-1:0]) begin
          nrm_buf_state[item] <= BUF_FREE;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (nrm_fill_claim) begin
      nrm_buf_slot[nrm_fill_buf] <= nrm_fill_slot;
      nrm_buf_pass[nrm_fill_buf] <= nrm_fill_pass;
    end
  end

  // Buffer read of row i, beat b at i * 8 + b (FP32) or i * 4 + b (BF16)
  wire [UNIT_ADDR_W-1:0] nrm_rd_addr = nrm_cfg_fp32 ? {nrm_emit_index[1:0], nrm_emit_beat}
                                                    : {nrm_emit_index[2:0], nrm_emit_beat[1:0]};
  wire [2:0] nrm_rd_rot = nrm_cfg_fp32 ? {nrm_emit_index[1:0], 1'b0} : nrm_emit_index[2:0];
  wire [UNITS*UNIT_W-1:0] nrm_beat_data;

  rzf_norm_buffer u_buffer (
      .clk(clk),
      .buf_wr_en(nrm_wr_en),
      .buf_wr_sel(nrm_wr_buf),
      .buf_wr_rot(nrm_wr_rot),
      .buf_wr_addr(nrm_wr_addr),
      .buf_wr_data(nrm_units),
      .buf_rd_en(nrm_emit_row_go),
      .buf_rd_sel(nrm_emit_buf),
      .buf_rd_addr(nrm_rd_addr),
      .buf_rd_rot(nrm_rd_rot),
      .buf_rd_data(nrm_beat_data)
  );

  // Stage e1, the beat with its fields and row flags
  reg nrm_kind_e1;
  reg [SLOT_W-1:0] nrm_slot_e1;
  reg [RZF_ROW_W-1:0] nrm_row_e1;
  reg [BEAT_W-1:0] nrm_beat_e1;
  reg nrm_last_e1;
  reg nrm_eod_e1;
  reg [RZF_POS_W-1:0] nrm_pos_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrm_valid_e1 <= 1'b0;
    end else if (nrm_clear) begin
      nrm_valid_e1 <= nrm_valid_e1 & ~nrm_skid_ready;
    end else if (nrm_e1_free) begin
      nrm_valid_e1 <= nrm_emit_row_go | nrm_emit_lse_go;
    end
  end

  always @(posedge clk) begin
    if (nrm_emit_lse_go) begin
      nrm_kind_e1 <= 1'b1;
      nrm_slot_e1 <= nrm_lse_slot;
      nrm_row_e1  <= {RZF_ROW_W{1'b0}};
      nrm_beat_e1 <= {BEAT_W{1'b0}};
      nrm_last_e1 <= 1'b1;
      nrm_eod_e1  <= 1'b1;
      nrm_pos_e1  <= nrm_slot_row_pos[nrm_lse_slot];
    end else if (nrm_emit_row_go) begin
      nrm_kind_e1 <= 1'b0;
      nrm_slot_e1 <= nrm_emit_slot;
      nrm_row_e1 <= nrm_emit_row;
      nrm_beat_e1 <= nrm_emit_beat;
      nrm_last_e1 <= nrm_emit_last_beat;
      nrm_eod_e1 <= nrm_row_eod;
      nrm_pos_e1 <= nrm_slot_row_pos[nrm_emit_slot] + {{(RZF_POS_W - RZF_ROW_W) {1'b0}}, nrm_emit_row};
    end
  end

  // Row flags (an empty drain is fully masked)
  wire nrm_empty_e1 = nrm_slot_empty[nrm_slot_e1];
  wire [ROWS-1:0] nrm_masked_rows = nrm_empty_e1 ? {ROWS{1'b1}} : nrm_tab_masked[nrm_slot_e1];
  wire [ROWS-1:0] nrm_nan_rows = nrm_empty_e1 ? {ROWS{1'b0}} : nrm_tab_nan[nrm_slot_e1];
  wire [ROWS_W-1:0] nrm_rows_e1 = nrm_slot_rows[nrm_slot_e1];

  // Output beat, zero past the row end
  reg [DATA_W-1:0] nrm_row_data;
  reg [DATA_W-1:0] nrm_lse_data;
  reg nrm_lse_nan;
  reg [ROWS_W-1:0] nrm_masked_count;
  reg [RZF_D_W+1:0] nrm_piece_col;

  always @(*) begin
    for (item = 0; item < UNITS; item = item + 1) begin
      nrm_piece_col = nrm_cfg_fp32 ? {3'b000, nrm_beat_e1, 4'd0} + {1'b0, item[7:0], 1'b0}
                                   : {2'b00, nrm_beat_e1, 5'd0} + {item[7:0], 2'b00};
      if (nrm_piece_col >= {2'b00, nrm_cfg_d}) begin
        nrm_row_data[UNIT_W*item+:UNIT_W] = {UNIT_W{1'b0}};
      end else if (nrm_nan_rows[nrm_row_e1]) begin
        nrm_row_data[UNIT_W*item+:UNIT_W] = nrm_cfg_fp32 ? {2{RZF_FP32_QNAN}} : {4{RZF_BF16_QNAN}};
      end else if (nrm_masked_rows[nrm_row_e1]) begin
        nrm_row_data[UNIT_W*item+:UNIT_W] = {UNIT_W{1'b0}};
      end else begin
        nrm_row_data[UNIT_W*item+:UNIT_W] = nrm_beat_data[UNIT_W*item+:UNIT_W];
      end
    end

    nrm_lse_nan = 1'b0;
    nrm_masked_count = {ROWS_W{1'b0}};
    for (item = 0; item < ROWS; item = item + 1) begin
      if (item < nrm_rows_e1) begin
        nrm_lse_data[FP_W*item+:FP_W] = nrm_empty_e1 ? RZF_FP32_NEG_INF
                                                      : nrm_tab_lse[{nrm_slot_e1, item[3:0]}];
        nrm_lse_nan = nrm_lse_nan | nrm_nan_rows[item];
        nrm_masked_count = nrm_masked_count + {{(ROWS_W - 1) {1'b0}}, nrm_masked_rows[item]};
      end else begin
        nrm_lse_data[FP_W*item+:FP_W] = FP32_ZERO;
      end
    end
  end

  // Non-finite elements of the beat. The helpers are called outside any
  // condition, because Yosys infers latches for a function result that is
  // assigned only under one.
  wire [DATA_W/FP_W-1:0] nrm_fp32_nan;
  wire [DATA_W/FP_W-1:0] nrm_fp32_inf;
  wire [DATA_W/RZF_BF16_W-1:0] nrm_bf16_nan;
  wire [DATA_W/RZF_BF16_W-1:0] nrm_bf16_inf;
  genvar element;

  generate
    for (element = 0; element < DATA_W / FP_W; element = element + 1) begin : g_fp32_flags
      assign nrm_fp32_nan[element] = fp32_is_nan(nrm_row_data[FP_W*element+:FP_W-1]);
      assign nrm_fp32_inf[element] = fp32_is_inf(nrm_row_data[FP_W*element+:FP_W-1]);
    end
    for (element = 0; element < DATA_W / RZF_BF16_W; element = element + 1) begin : g_bf16_flags
      assign nrm_bf16_nan[element] = bf16_is_nan(nrm_row_data[RZF_BF16_W*element+:RZF_BF16_W-1]);
      assign nrm_bf16_inf[element] = bf16_is_inf(nrm_row_data[RZF_BF16_W*element+:RZF_BF16_W-1]);
    end
  endgenerate

  wire nrm_beat_nan = nrm_cfg_fp32 ? |nrm_fp32_nan : |nrm_bf16_nan;
  wire nrm_beat_inf = nrm_cfg_fp32 ? |nrm_fp32_inf : |nrm_bf16_inf;

  // The drain's status travels with its last beat
  reg nrm_drain_nan;
  reg nrm_drain_inf;
  wire nrm_push_nan = nrm_kind_e1 ? nrm_lse_nan : nrm_beat_nan;
  wire nrm_push_inf = ~nrm_kind_e1 & nrm_beat_inf;

  wire nrm_skid_valid;
  wire nrm_out_nan;
  wire nrm_out_inf;
  wire [ROWS_W-1:0] nrm_out_masked;

  rzf_skid #(
      .WIDTH(1 + RZF_HEAD_W + RZF_POS_W + BEAT_W + 1 + 1 + ROWS_W + DATA_W + 2 + ROWS_W)
  ) u_skid (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(nrm_valid_e1),
      .in_ready(nrm_skid_ready),
      .in_data({
        nrm_kind_e1,
        nrm_slot_head[nrm_slot_e1],
        nrm_pos_e1,
        nrm_beat_e1,
        nrm_last_e1,
        nrm_eod_e1,
        nrm_rows_e1,
        nrm_kind_e1 ? nrm_lse_data : nrm_row_data,
        nrm_drain_nan | nrm_push_nan,
        nrm_drain_inf | nrm_push_inf,
        nrm_masked_count
      }),
      .out_valid(nrm_skid_valid),
      .out_ready(nw_ready | nrm_clear),
      .out_data({
        nw_kind,
        nw_head,
        nw_row,
        nw_beat,
        nw_last,
        nw_eod,
        nw_rows,
        nw_data,
        nrm_out_nan,
        nrm_out_inf,
        nrm_out_masked
      })
  );

  assign nw_valid = nrm_skid_valid & ~nrm_clear;
  wire nrm_nw_fire = nw_valid & nw_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrm_purge <= 1'b0;
    end else begin
      nrm_purge <= ls_flush | eng_clear | (nrm_purge & (nrm_valid_e1 | nrm_skid_valid | ~nrm_skid_ready));
    end
  end

  // ---------------------------------------------------------------------------
  // Slot release once the drain's last beat is in the skid buffer, status once
  // it has left

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nrm_alloc_ptr <= {(SLOT_W + 1) {1'b0}};
      nrm_free_ptr <= {(SLOT_W + 1) {1'b0}};
      nrm_drain_nan <= 1'b0;
      nrm_drain_inf <= 1'b0;
      nrm_nan <= 1'b0;
      nrm_overflow <= 1'b0;
      nrm_masked <= {ROWS_W{1'b0}};
    end else if (nrm_clear) begin
      // A beat waiting in stage e1 keeps its status bits until it is pushed
      nrm_alloc_ptr <= {(SLOT_W + 1) {1'b0}};
      nrm_free_ptr <= {(SLOT_W + 1) {1'b0}};
      nrm_drain_nan <= nrm_drain_nan & nrm_valid_e1;
      nrm_drain_inf <= nrm_drain_inf & nrm_valid_e1;
      nrm_nan <= 1'b0;
      nrm_overflow <= 1'b0;
      nrm_masked <= {ROWS_W{1'b0}};
    end else begin
      if (nrm_drn_fire) begin
        nrm_alloc_ptr <= nrm_alloc_ptr + 1'b1;
      end
      nrm_nan <= nrm_nw_fire & nw_eod & nrm_out_nan;
      nrm_overflow <= nrm_nw_fire & nw_eod & nrm_out_inf;
      nrm_masked <= (nrm_nw_fire & nw_eod) ? nrm_out_masked : {ROWS_W{1'b0}};
      if (nrm_push) begin
        if (nrm_eod_e1) begin
          nrm_free_ptr  <= nrm_free_ptr + 1'b1;
          nrm_drain_nan <= 1'b0;
          nrm_drain_inf <= 1'b0;
        end else begin
          nrm_drain_nan <= nrm_drain_nan | nrm_push_nan;
          nrm_drain_inf <= nrm_drain_inf | nrm_push_inf;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Functions

  function fp32_is_nan;
    input [FP_W-2:0] magnitude;
    begin
      fp32_is_nan = (magnitude[30:23] == 8'hFF) && (magnitude[22:0] != 23'd0);
    end
  endfunction

  function fp32_is_inf;
    input [FP_W-2:0] magnitude;
    begin
      fp32_is_inf = magnitude == RZF_FP32_POS_INF[30:0];
    end
  endfunction

  function bf16_is_nan;
    input [RZF_BF16_W-2:0] magnitude;
    begin
      bf16_is_nan = (magnitude[14:7] == 8'hFF) && (magnitude[6:0] != 7'd0);
    end
  endfunction

  // a <= b for FP32, false when either is NaN
  function fp32_le;
    input [FP_W-1:0] a;
    input [FP_W-1:0] b;
    reg nan;
    begin
      nan = (a[30:23] == 8'hFF && a[22:0] != 23'd0) || (b[30:23] == 8'hFF && b[22:0] != 23'd0);
      if (nan) begin
        fp32_le = 1'b0;
      end else if (a[30:0] == 31'd0 && b[30:0] == 31'd0) begin
        fp32_le = 1'b1;
      end else if (a[31] != b[31]) begin
        fp32_le = a[31];
      end else if (!a[31]) begin
        fp32_le = a[30:0] <= b[30:0];
      end else begin
        fp32_le = a[30:0] >= b[30:0];
      end
    end
  endfunction

  function bf16_is_inf;
    input [RZF_BF16_W-2:0] magnitude;
    begin
      bf16_is_inf = magnitude == BF16_INF_MAG;
    end
  endfunction

endmodule
