// Bound checker for rzf_seq: handshakes, tags, epochs, buffer ownership and
// refetches. The refetch and reload inputs default to idle. A reload drops
// the offered commands and starts the tags from 0, and the buffers its data
// shows full are held and loaded, the others free.
module rzf_seq_chk (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic job_start,
    input logic job_abort,
    input logic seq_done,
    input logic seq_idle,
    input logic fill_valid,
    input logic fill_ready,
    input logic [1:0] fill_kind,
    input logic [1:0] fill_buf,
    input logic [15:0] fill_kv_head,
    input logic [31:0] fill_block,
    input logic [27:0] fill_tile,
    input logic [3:0] fill_epoch,
    input logic fill_done,
    input logic [1:0] fill_done_kind,
    input logic [1:0] fill_done_buf,
    input logic [3:0] fill_done_epoch,
    input logic [7:0] buf_epoch_q,
    input logic [15:0] buf_epoch_kv,
    input logic slc_valid,
    input logic slc_ready,
    input logic [80:0] slc_cmd,
    input logic [1:0] slc_entry,
    input logic slc_tile_end,
    input logic slc_block_end,
    input logic ktile_valid,
    input logic ktile_ready,
    input logic [1:0] ktile_slot,
    input logic ktile_opset,
    input logic vtile_valid,
    input logic vtile_ready,
    input logic [1:0] vtile_slot,
    input logic vtile_opset,
    input logic drn_valid,
    input logic drn_ready,
    input logic [1:0] drn_bank,
    input logic [2:0] drn_sub,
    input logic [15:0] drn_head,
    input logic [31:0] drn_row_pos,
    input logic [4:0] drn_rows,
    input logic drn_empty,
    input logic drn_block_last,
    input logic cmt_valid,
    input logic [2:0] cmt_sub,
    input logic cmt_slot_release,
    input logic [1:0] cmt_slot,
    input logic cmt_q_release,
    input logic cmt_qbuf,
    input logic cmt_drain_room,
    input logic flt_refetch = 1'b0,
    input logic flt_refetch_kind = 1'b0,
    input logic [1:0] flt_refetch_buf = 2'd0,
    input logic seq_refetch_done = 1'b0,
    input logic rld_pulse = 1'b0,
    input logic [3:0] rld_slot_full = 4'h0,
    input logic [1:0] rld_q_full = 2'h0,
    input logic fill_drop = 1'b0,
    input logic drn_drop = 1'b0
);

  localparam int TAG_LSB = 0;
  localparam int SUB_LSB = 4;
  localparam int QBUF_BIT = 9;
  localparam int SLOT_LSB = 10;
  localparam int OPSET_BIT = 12;
  localparam int MAX_INFLIGHT = 16;
  localparam logic [1:0] KIND_Q = 2'd0;
  localparam logic [1:0] KIND_KV = 2'd1;

  logic slc_fire;
  logic fill_fire;
  logic [3:0] slc_tag;
  logic [2:0] slc_sub;
  logic [1:0] slc_slot;
  logic slc_qbuf;
  assign slc_fire  = slc_valid && slc_ready;
  assign fill_fire = fill_valid && fill_ready;
  assign slc_tag   = slc_cmd[TAG_LSB+:4];
  assign slc_sub   = slc_cmd[SUB_LSB+:3];
  assign slc_slot  = slc_cmd[SLOT_LSB+:2];
  assign slc_qbuf  = slc_cmd[QBUF_BIT];

  // Tracking
  logic [3:0] next_tag;
  logic [7:0] sub_pending;
  int inflight;
  logic [3:0] slot_held;
  logic [3:0] slot_loaded;
  logic [1:0] qbuf_held;
  logic [1:0] qbuf_loaded;

  // Refetch: the buffer, whether its fill has been asked for, and the epoch
  logic refetch_open;
  logic refetch_asked;
  logic refetch_kv;
  logic [1:0] refetch_buf;
  logic [3:0] refetch_epoch;
  logic refetch_held;
  logic refetch_fill;
  logic refetch_answer;
  logic refetch_release;
  // A refetch fill on offer when a release ended its refetch
  logic refetch_dropped;
  always_comb begin
    // A buffer counts as held from its fill request until its release
    if (flt_refetch_kind) begin
      refetch_held = (slot_held[flt_refetch_buf] ||
                      (fill_valid && fill_kind == KIND_KV && fill_buf == flt_refetch_buf)) &&
          !(cmt_valid && cmt_slot_release && cmt_slot == flt_refetch_buf);
    end else begin
      refetch_held = (qbuf_held[flt_refetch_buf[0]] ||
                      (fill_valid && fill_kind == KIND_Q && fill_buf[0] == flt_refetch_buf[0])) &&
          !(cmt_valid && cmt_q_release && cmt_qbuf == flt_refetch_buf[0]);
    end
    refetch_fill = refetch_open && !refetch_asked && fill_valid &&
        fill_kind == (refetch_kv ? KIND_KV : KIND_Q) &&
        (refetch_kv ? fill_buf == refetch_buf : fill_buf[0] == refetch_buf[0]);
    refetch_answer = refetch_open && refetch_asked && fill_done &&
        fill_done_kind == (refetch_kv ? KIND_KV : KIND_Q) &&
        (refetch_kv ? fill_done_buf == refetch_buf : fill_done_buf[0] == refetch_buf[0]) &&
        fill_done_epoch == refetch_epoch;
    refetch_release = refetch_open && cmt_valid && (refetch_kv ?
        cmt_slot_release && cmt_slot == refetch_buf : cmt_q_release && cmt_qbuf == refetch_buf[0]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refetch_dropped <= 1'b0;
      refetch_open <= 1'b0;
      refetch_asked <= 1'b0;
      refetch_kv <= 1'b0;
      refetch_buf <= '0;
      refetch_epoch <= '0;
      next_tag <= '0;
      sub_pending <= '0;
      inflight <= 0;
      slot_held <= '0;
      slot_loaded <= '0;
      qbuf_held <= '0;
      qbuf_loaded <= '0;
    end else if (eng_clear) begin
      refetch_dropped <= 1'b0;
      refetch_open <= 1'b0;
      refetch_asked <= 1'b0;
      next_tag <= '0;
      sub_pending <= '0;
      inflight <= 0;
      slot_held <= '0;
      slot_loaded <= '0;
      qbuf_held <= '0;
      qbuf_loaded <= '0;
    end else if (rld_pulse) begin
      refetch_dropped <= 1'b0;
      refetch_open <= 1'b0;
      refetch_asked <= 1'b0;
      next_tag <= '0;
      sub_pending <= '0;
      inflight <= 0;
      slot_held <= rld_slot_full;
      slot_loaded <= rld_slot_full;
      qbuf_held <= rld_q_full;
      qbuf_loaded <= rld_q_full;
    end else if (job_start) begin
      refetch_dropped <= 1'b0;
      refetch_open <= 1'b0;
      refetch_asked <= 1'b0;
      sub_pending <= '0;
      inflight <= 0;
      slot_held <= '0;
      slot_loaded <= '0;
      qbuf_held <= '0;
      qbuf_loaded <= '0;
    end else begin
      if (slc_fire) next_tag <= next_tag + 1'b1;
      for (int s = 0; s < 8; s++) begin
        if (slc_fire && slc_sub == 3'(s)) sub_pending[s] <= 1'b1;
        else if (cmt_valid && cmt_sub == 3'(s)) sub_pending[s] <= 1'b0;
      end
      inflight <= inflight + int'(slc_fire) - int'(cmt_valid);
      if (fill_fire) refetch_dropped <= 1'b0;
      else if (refetch_release && refetch_fill) refetch_dropped <= 1'b1;
      if (flt_refetch) begin
        refetch_open <= refetch_held;
        refetch_asked <= 1'b0;
        refetch_kv <= flt_refetch_kind;
        refetch_buf <= flt_refetch_buf;
      end else if (refetch_fill && fill_ready) begin
        refetch_asked <= 1'b1;
        refetch_epoch <= fill_epoch;
      end else if (refetch_answer || refetch_release) begin
        refetch_open <= 1'b0;
      end
      // A release goes first: a regular fill never meets the release of its
      // slot, and a refetch fill that meets it, or goes out after it, fills a
      // free slot
      for (int k = 0; k < 4; k++) begin
        if (cmt_valid && cmt_slot_release && cmt_slot == 2'(k)) begin
          slot_held[k]   <= 1'b0;
          slot_loaded[k] <= 1'b0;
        end else if (flt_refetch && flt_refetch_kind && flt_refetch_buf == 2'(k) && slot_held[k]) begin
          slot_loaded[k] <= 1'b0;
        end else if (fill_fire && fill_kind == KIND_KV && fill_buf == 2'(k) &&
                     !(refetch_dropped && refetch_kv && refetch_buf == 2'(k))) begin
          slot_held[k]   <= 1'b1;
          slot_loaded[k] <= 1'b0;
        end else if (fill_done && fill_done_kind == KIND_KV && fill_done_buf == 2'(k) &&
                     fill_done_epoch == buf_epoch_kv[4*k+:4] && slot_held[k]) begin
          slot_loaded[k] <= 1'b1;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (cmt_valid && cmt_q_release && cmt_qbuf == 1'(k)) begin
          qbuf_held[k]   <= 1'b0;
          qbuf_loaded[k] <= 1'b0;
        end else if (flt_refetch && !flt_refetch_kind && flt_refetch_buf[0] == 1'(k) &&
                     qbuf_held[k]) begin
          qbuf_loaded[k] <= 1'b0;
        end else if (fill_fire && fill_kind == KIND_Q && fill_buf == 2'(k) &&
                     !(refetch_dropped && !refetch_kv && refetch_buf[0] == 1'(k))) begin
          qbuf_held[k]   <= 1'b1;
          qbuf_loaded[k] <= 1'b0;
        end else if (fill_done && fill_done_kind == KIND_Q && fill_done_buf == 2'(k) &&
                     fill_done_epoch == buf_epoch_q[4*k+:4] && qbuf_held[k]) begin
          qbuf_loaded[k] <= 1'b1;
        end
      end
    end
  end

  // Handshakes hold valid and payload until ready
  a_slc_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    slc_valid && !slc_ready |=> slc_valid && $stable(
      slc_cmd
  ) && $stable(
      slc_entry
  ) && $stable(
      slc_tile_end
  ) && $stable(
      slc_block_end
  ));
  // A release queue of the pair withdraws a command whose parity fails
  a_fill_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse || fill_drop)
    fill_valid && !fill_ready |=> fill_valid && $stable(
      fill_kind
  ) && $stable(
      fill_buf
  ) && $stable(
      fill_kv_head
  ) && $stable(
      fill_block
  ) && $stable(
      fill_tile
  ) && $stable(
      fill_epoch
  ));
  a_ktile_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    ktile_valid && !ktile_ready |=> ktile_valid && $stable(
      ktile_slot
  ) && $stable(
      ktile_opset
  ));
  a_vtile_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    vtile_valid && !vtile_ready |=> vtile_valid && $stable(
      vtile_slot
  ) && $stable(
      vtile_opset
  ));
  a_drn_hold :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse || drn_drop)
    drn_valid && !drn_ready |=> drn_valid && $stable(
      drn_bank
  ) && $stable(
      drn_sub
  ) && $stable(
      drn_head
  ) && $stable(
      drn_row_pos
  ) && $stable(
      drn_rows
  ) && $stable(
      drn_empty
  ) && $stable(
      drn_block_last
  ));

  // Tags in issue order, one uncommitted slice per sub-block, at most 16 in flight
  a_tag_order :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    slc_fire |-> slc_tag == next_tag);
  a_sub_single :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    slc_fire |-> !sub_pending[slc_sub]);
  a_inflight_cap :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse) inflight <= MAX_INFLIGHT);

  // Slices use loaded buffers, and the operand set follows the slot
  a_slice_tile_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    slc_fire |-> slot_loaded[slc_slot]);
  a_slice_q_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    slc_fire |-> qbuf_loaded[slc_qbuf]);
  a_slice_opset :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    slc_valid |-> slc_cmd[OPSET_BIT] == slc_slot[0]);
  a_tile_cmd_loaded :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse) $rose(
      ktile_valid
  ) |-> slot_loaded[ktile_slot]);
  a_tile_cmd_pair :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse) $rose(
      ktile_valid
  ) |-> $rose(
      vtile_valid
  ) && vtile_slot == ktile_slot && vtile_opset == ktile_opset && ktile_opset == ktile_slot[0]);

  // Fills only into free buffers, tagged with the epoch the buffer now has
  a_fill_kind :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    fill_valid |-> (fill_kind == KIND_KV) || (fill_kind == KIND_Q && fill_buf < 2));
  a_fill_kv_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    fill_valid && fill_kind == KIND_KV |-> fill_epoch == buf_epoch_kv[4*fill_buf+:4]);
  a_fill_q_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    fill_valid && fill_kind == KIND_Q |-> fill_epoch == buf_epoch_q[4*fill_buf[0]+:4]);
  a_fill_kv_free :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse) $rose(
      fill_valid
  ) && fill_kind == KIND_KV && !refetch_fill |-> !slot_held[fill_buf]);
  a_fill_q_free :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse) $rose(
      fill_valid
  ) && fill_kind == KIND_Q && !refetch_fill |-> !qbuf_held[fill_buf[0]]);

  // A refetch moves the epoch on at once, its fill is the next one asked
  // for, and its done pulse follows the answer with the new epoch or the
  // release of the buffer
  a_refetch_epoch :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || job_start || rld_pulse)
    flt_refetch && refetch_held |=> (flt_refetch_kind ?
      buf_epoch_kv[4*flt_refetch_buf+:4] != $past(
      buf_epoch_kv[4*flt_refetch_buf+:4]
  ) : buf_epoch_q[4*flt_refetch_buf[0]+:4] != $past(
      buf_epoch_q[4*flt_refetch_buf[0]+:4]
  )));
  a_refetch_first :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || job_start || rld_pulse) $rose(
      fill_valid
  ) && refetch_open && !refetch_asked |-> refetch_fill);
  a_refetch_done :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || job_start || rld_pulse)
    seq_refetch_done |-> $past(
      refetch_answer || refetch_release || (flt_refetch && !refetch_held)
  ));

  // Drains only with room to track them
  a_drn_room :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse) $rose(
      drn_valid
  ) |-> $past(
      cmt_drain_room
  ));
  a_drn_rows :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    drn_valid |-> drn_rows >= 5'd1 && drn_rows <= 5'd16);

  // Done and idle
  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse) seq_done |=> !seq_done);
  // During an abort a fill or drain left on offer does not hold up seq_idle,
  // which is a flop and follows job_abort one cycle late
  logic abort_seen;
  always_ff @(posedge clk) abort_seen <= job_abort;

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse)
    seq_idle |-> !slc_valid && !ktile_valid && !vtile_valid &&
        ((!fill_valid && !drn_valid) || job_abort || abort_seen));

  // No valid output while reset is asserted, from its first clock edge on
  logic reset_held;
  always @(posedge clk) begin
    reset_held <= !rst_n;
    if (!rst_n && reset_held) begin
      a_reset_quiet :
      assert (!slc_valid && !fill_valid && !ktile_valid && !vtile_valid && !drn_valid && !seq_done);
    end
  end

endmodule
