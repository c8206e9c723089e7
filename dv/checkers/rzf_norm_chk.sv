// Bound checker for rzf_norm: handshakes, read requests, beat order within a
// drain, slot and buffer bookkeeping, status pulses. A flush or eng_clear may
// withdraw an offer and restarts the beat order.
module rzf_norm_chk #(
    parameter int SLOTS   = 8,
    parameter int BUFFERS = 4
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic drn_valid,
    input logic drn_ready,
    input logic [1:0] drn_bank,
    input logic [2:0] drn_sub,
    input logic [15:0] drn_head,
    input logic [31:0] drn_row_pos,
    input logic [4:0] drn_rows,
    input logic drn_empty,
    input logic n_rs_en,
    input logic n_rs_gnt,
    input logic [1:0] n_rs_copy,
    input logic [6:0] n_rs_row,
    input logic n_rd_en,
    input logic n_rd_gnt,
    input logic [1:0] n_rd_bank,
    input logic [7:0] n_rd_addr,
    input logic nw_valid,
    input logic nw_ready,
    input logic nw_kind,
    input logic [15:0] nw_head,
    input logic [31:0] nw_row,
    input logic [2:0] nw_beat,
    input logic nw_last,
    input logic nw_eod,
    input logic [4:0] nw_rows,
    input logic [511:0] nw_data,
    input logic nrm_nan,
    input logic nrm_overflow,
    input logic [4:0] nrm_masked,
    input logic [3:0] slots_used,
    input logic buf_wr_en,
    input logic [1:0] buf_wr_sel,
    input logic buf_rd_en,
    input logic [1:0] buf_rd_sel
);

  localparam int COPIES = 3;

  logic drn_fire;
  logic nw_fire;
  assign drn_fire = drn_valid && drn_ready;
  assign nw_fire  = nw_valid && nw_ready;

  // Drains accepted and finished
  int unsigned accepted;
  int unsigned finished;
  logic in_row;
  logic [31:0] row_now;
  logic [2:0] beat_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= 0;
      finished <= 0;
      in_row <= 1'b0;
      beat_next <= '0;
    end else if (flush) begin
      accepted <= 0;
      finished <= 0;
      in_row <= 1'b0;
      beat_next <= '0;
    end else begin
      accepted <= accepted + int'(drn_fire);
      finished <= finished + int'(nw_fire && nw_eod);
      if (nw_fire && !nw_kind) begin
        in_row <= !nw_last;
        row_now <= nw_row;
        beat_next <= nw_last ? 3'd0 : nw_beat + 1'b1;
      end
    end
  end

  // Drain side
  a_drn_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) drn_valid && !drn_ready |=> drn_valid || flush);

  a_drn_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) drn_valid && !drn_ready && !flush |=> flush || $stable(
      {drn_bank, drn_sub, drn_head, drn_row_pos, drn_rows, drn_empty}
  ));

  // A flush or clear silences every request and offer in its own cycle
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) flush |-> !drn_ready && !n_rs_en && !n_rd_en
                   && !nw_valid);

  a_drn_rows :
  assert property (@(posedge clk) disable iff (!rst_n) drn_fire |-> drn_rows >= 1 && drn_rows <= 16);

  a_drn_bank :
  assert property (@(posedge clk) disable iff (!rst_n) drn_fire |-> drn_bank < 2'(COPIES));

  // Read requests wait for their grant unchanged
  a_rs_held :
  assert property (@(posedge clk) disable iff (!rst_n) n_rs_en && !n_rs_gnt |=> flush || n_rs_en && $stable(
      {n_rs_copy, n_rs_row}
  ));

  a_rd_held :
  assert property (@(posedge clk) disable iff (!rst_n) n_rd_en && !n_rd_gnt |=> flush || n_rd_en && $stable(
      {n_rd_bank, n_rd_addr}
  ));

  a_rd_only_for_drains :
  assert property (@(posedge clk) disable iff (!rst_n) n_rs_en || n_rd_en |-> accepted > finished);

  // Write side
  a_nw_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) nw_valid && !nw_ready |=> nw_valid || flush);

  a_nw_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) nw_valid && !nw_ready |=> flush || $stable(
      {nw_kind, nw_head, nw_row, nw_beat, nw_last, nw_eod, nw_rows, nw_data}
  ));

  a_nw_only_for_drains :
  assert property (@(posedge clk) disable iff (!rst_n) nw_valid |-> accepted > finished);

  // Beats of a row in order, one row at a time, the group only between rows
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n) nw_fire && !nw_kind |-> nw_beat == beat_next);

  a_row_kept :
  assert property (@(posedge clk) disable iff (!rst_n) nw_fire && !nw_kind && in_row |-> nw_row == row_now);

  a_group_between_rows :
  assert property (@(posedge clk) disable iff (!rst_n) nw_fire && nw_kind |-> !in_row && nw_last && nw_eod
                   && nw_beat == 0);

  a_eod_ends_row :
  assert property (@(posedge clk) disable iff (!rst_n) nw_fire && nw_eod |-> nw_last);

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {drn_ready, n_rs_en, n_rd_en, nw_valid}
  ));

  // Bookkeeping: slots, and a buffer never written and read in one cycle
  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) slots_used <= 4'(SLOTS));

  a_slots_track :
  assert property (@(posedge clk) disable iff (!rst_n) drn_ready |-> slots_used < 4'(SLOTS));

  a_buffer_one_port :
  assert property (@(posedge clk) disable iff (!rst_n) buf_wr_en && buf_rd_en |-> buf_wr_sel != buf_rd_sel);

  a_buffer_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!buf_wr_en || int'(buf_wr_sel) < BUFFERS) && (!buf_rd_en || int'(buf_rd_sel) < BUFFERS));

  // Status pulses only follow the last beat of a drain, once it has left
  a_status_after_eod :
  assert property (@(posedge clk) disable iff (!rst_n)
    nrm_nan || nrm_overflow || nrm_masked != 0 |-> $past(
      nw_fire && nw_eod
  ));

  a_masked_bound :
  assert property (@(posedge clk) disable iff (!rst_n) nrm_masked <= 16);

endmodule

bind rzf_norm rzf_norm_chk #(
    .SLOTS  (SLOTS),
    .BUFFERS(BUFFERS)
) u_rzf_norm_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .flush       (ls_flush | eng_clear),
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
    .n_rd_en     (n_rd_en),
    .n_rd_gnt    (n_rd_gnt),
    .n_rd_bank   (n_rd_bank),
    .n_rd_addr   (n_rd_addr),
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
    .slots_used  (nrm_slots_used),
    .buf_wr_en   (nrm_wr_en),
    .buf_wr_sel  (nrm_wr_buf),
    .buf_rd_en   (nrm_emit_row_go),
    .buf_rd_sel  (nrm_emit_buf)
);

// Bound checker for rzf_norm_pair: the beats and status pulses it hands to
// the write DMA, and its drop and mismatch pulses
module rzf_norm_pair_chk #(
    parameter int WalkLast = 139
) (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic drn_ready,
    input logic nw_valid,
    input logic nw_ready,
    input logic nw_eod,
    input logic [570:0] nw_payload,
    input logic nw_drop,
    input logic nrm_nan,
    input logic nrm_overflow,
    input logic [4:0] nrm_masked,
    input logic ls_mismatch,
    input logic ls_selftest
);

  logic nw_fire;
  assign nw_fire = nw_valid && nw_ready;

  // Compared beats are never withdrawn, not even by a recovery. eng_clear
  // withdraws them on purpose, because they belong to the aborted job: in its
  // own cycle without the pair, in the next one with it.
  a_pair_nw_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    nw_valid && !nw_ready && !eng_clear |=> nw_valid || eng_clear);

  a_pair_nw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    nw_valid && !nw_ready && !eng_clear |=> eng_clear || $stable(
      nw_payload
  ));

  a_pair_nw_cleared :
  assert property (@(posedge clk) disable iff (!rst_n) eng_clear |=> !nw_valid);

  // The drop comes between beats, never with one on offer
  a_pair_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n) nw_drop |-> !nw_valid);

  // Status once per drain, the cycle after its last beat is taken
  a_pair_status_after_eod :
  assert property (@(posedge clk) disable iff (!rst_n)
    nrm_nan || nrm_overflow || nrm_masked != 0 |-> $past(
      nw_fire && nw_eod
  ));

  // Walk window of the comparator, in which the report is the comparator's
  // level
  logic [7:0] walk_left;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_left <= '0;
    else if (ls_selftest && walk_left == 0) walk_left <= 8'(WalkLast);
    else if (walk_left != 0) walk_left <= walk_left - 8'd1;
  end

  // Outside the walk window one report per recovery, and no drain taken from
  // the sequencer meanwhile
  a_pair_mismatch_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    walk_left == 0 && ls_mismatch |=> !ls_mismatch || walk_left != 0);

  a_pair_no_drain_in_recovery :
  assert property (@(posedge clk) disable iff (!rst_n) ls_mismatch |-> !drn_ready);

  a_pair_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {drn_ready, nw_valid, nw_drop, ls_mismatch}
  ));

endmodule

bind rzf_norm_pair rzf_norm_pair_chk #(
    .WalkLast(RZF_LS_ST_CYCLES - 1)
) u_rzf_norm_pair_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .eng_clear   (eng_clear),
    .drn_ready   (drn_ready),
    .nw_valid    (nw_valid),
    .nw_ready    (nw_ready),
    .nw_eod      (nw_eod),
    .nw_payload  ({nw_kind, nw_head, nw_row, nw_beat, nw_last, nw_eod, nw_rows, nw_data}),
    .nw_drop     (nw_drop),
    .nrm_nan     (nrm_nan),
    .nrm_overflow(nrm_overflow),
    .nrm_masked  (nrm_masked),
    .ls_mismatch (ls_mismatch),
    .ls_selftest (ls_selftest)
);
