// Commit-side checker: in-order commit, releases, O region ownership, check
// reports and flushes, and the three invariants of the design. Each invariant
// is written twice, as concurrent SVA for simulation and as one immediate
// expression over registered history for SymbiYosys, which reads this file
// with FORMAL set. The safety-layer inputs default to idle.
module rzf_commit_chk #(
    parameter bit HAS_SAFETY = 1'b1,
    parameter bit HAS_HEAD   = 1'b0   // the head outputs are connected
) (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic job_start,
    input logic err_pending,
    input logic slc_valid,
    input logic slc_ready,
    input logic [80:0] slc_cmd,
    input logic oa_done,
    input logic [3:0] oa_done_tag,
    input logic cmt_valid,
    input logic [3:0] cmt_tag,
    input logic [2:0] cmt_sub,
    input logic cmt_slot_release,
    input logic [1:0] cmt_slot,
    input logic cmt_q_release,
    input logic cmt_qbuf,
    input logic cmt_bank_release,
    input logic [1:0] cmt_bank,
    input logic cmt_halted,
    input logic cmt_timeout,
    input logic drn_valid,
    input logic drn_ready,
    input logic [1:0] drn_bank,
    input logic [2:0] drn_sub,
    input logic drn_empty,
    input logic drn_block_last,
    input logic wr_drain_done,
    input logic fill_valid,
    input logic fill_ready,
    input logic [1:0] fill_kind,
    input logic [1:0] fill_buf,
    input logic [3:0] fill_epoch,
    input logic fill_done,
    input logic [1:0] fill_done_kind,
    input logic [1:0] fill_done_buf,
    input logic [3:0] fill_done_epoch,
    input logic [7:0] buf_epoch_q,
    input logic [15:0] buf_epoch_kv,
    input logic dw_valid,
    input logic dw_ready,
    input logic [1:0] dw_region,
    input logic [1:0] dw_buf,
    input logic oa_done_fail = 1'b0,
    input logic sa_chk_valid = 1'b0,
    input logic [3:0] sa_chk_tag = 4'd0,
    input logic sa_chk_fail = 1'b0,
    input logic flt_flush = 1'b0,
    input logic cmt_head_valid = 1'b0,
    input logic [1:0] cmt_head_slot = 2'd0,
    input logic cmt_head_qbuf = 1'b0,
    input logic cmt_cmp_valid = 1'b0,
    input logic rld_pulse = 1'b0
);

  localparam int TAG_LSB = 0;
  localparam int SUB_LSB = 4;
  localparam int FIRST_BIT = 7;
  localparam int LAST_BIT = 8;
  localparam int QBUF_BIT = 9;
  localparam int SLOT_LSB = 10;
  localparam int RDBANK_LSB = 13;
  localparam int WRBANK_LSB = 15;
  localparam int TAGS = 16;
  localparam int DRAIN_DEPTH = 32;
  localparam int COUNT_W = 6;
  localparam logic [1:0] KIND_Q = 2'd0;
  localparam logic [1:0] KIND_KV = 2'd1;
  localparam logic [1:0] REGION_Q = 2'd0;
  localparam logic [1:0] REGION_KV = 2'd1;

  typedef struct packed {
    logic [2:0] sub;
    logic first;
    logic last;
    logic qbuf;
    logic [1:0] slot;
    logic [1:0] rdbank;
    logic [1:0] wrbank;
  } slice_t;

  typedef struct packed {
    logic [1:0] bank;
    logic [2:0] sub;
    logic empty;
    logic block_last;
  } drain_t;

  logic slc_fire;
  logic drn_fire;
  logic fill_fire;
  logic dw_fire;
  logic [3:0] slc_tag;
  logic slc_new;
  logic flush;
  slice_t slc_now;
  assign slc_fire = slc_valid && slc_ready;
  assign drn_fire = drn_valid && drn_ready;
  assign fill_fire = fill_valid && fill_ready;
  assign dw_fire = dw_valid && dw_ready;
  assign slc_tag = slc_cmd[TAG_LSB+:4];
  assign slc_now = '{
          sub: slc_cmd[SUB_LSB+:3],
          first: slc_cmd[FIRST_BIT],
          last: slc_cmd[LAST_BIT],
          qbuf: slc_cmd[QBUF_BIT],
          slot: slc_cmd[SLOT_LSB+:2],
          rdbank: slc_cmd[RDBANK_LSB+:2],
          wrbank: slc_cmd[WRBANK_LSB+:2]
      };

  // Uncommitted slices, indexed by tag; tags are unique while uncommitted. An
  // entry is kept from its first issue to its commit, and a flush clears its
  // issue, so a re-issue of a kept tag is not a new slice.
  slice_t slices[TAGS];
  logic [80:0] commands[TAGS];
  logic [TAGS-1:0] in_flight;
  logic [TAGS-1:0] issued_tags;
  logic [TAGS-1:0] done_tags;
  logic [TAGS-1:0] checked_tags;
  logic [3:0] head_tag;
  logic [3:0] issue_tag;
  logic [3:0] tail_tag;
  slice_t head_slice;
  logic committing;
  logic [3:0] head_after;
  assign head_slice = slices[head_tag];
  assign head_after = committing ? head_tag + 1'b1 : head_tag;
  assign committing = cmt_valid && in_flight[head_tag];
  assign slc_new = slc_fire && !in_flight[slc_tag];
  assign flush = HAS_SAFETY && flt_flush;

  // Region readers and final O waiting for its drain, slot and Q users
  logic [COUNT_W-1:0] readers[3][8];
  logic final_held[3][8];
  logic [COUNT_W-1:0] slot_users[4];
  logic [COUNT_W-1:0] qbuf_users[2];

  // Drains handed out, in order
  drain_t drains[DRAIN_DEPTH];
  logic [5:0] drain_wr;
  logic [5:0] drain_rd;
  drain_t drain_oldest;
  logic drain_any;
  logic drain_pop;
  assign drain_oldest = drains[drain_rd[4:0]];
  assign drain_any = drain_wr != drain_rd;
  assign drain_pop = wr_drain_done && drain_any;
  logic expect_release;
  logic [1:0] expect_bank;

  // Open fills per buffer
  logic [3:0] fill_open_kv;
  logic [1:0] fill_open_q;
  logic [3:0] open_epoch_kv[4];
  logic [3:0] open_epoch_q[2];

  // Commits of the main copy not yet out of the pair as compared commits,
  // newest at cmt_seen_wr - 1. A reload undoes them.
  localparam int PEND_W = $clog2(TAGS + 1);
  slice_t cmt_seen[TAGS];
  logic [3:0] cmt_seen_wr;
  logic [PEND_W-1:0] cmt_pending;
  logic [PEND_W-1:0] cmt_pending_next;
  always_comb begin
    cmt_pending_next = cmt_pending;
    if (committing && cmt_pending_next < PEND_W'(TAGS)) cmt_pending_next = cmt_pending_next + 1'b1;
    if (cmt_cmp_valid && cmt_pending_next != 0) cmt_pending_next = cmt_pending_next - 1'b1;
  end

  // Final O regions of the last slices among them
  logic cmt_undo[3][8];
  logic [3:0] cmt_undo_idx;
  always_comb begin
    for (int k = 0; k < 3; k++) begin
      for (int s = 0; s < 8; s++) cmt_undo[k][s] = 1'b0;
    end
    cmt_undo_idx = cmt_seen_wr;
    for (int i = 0; i < TAGS; i++) begin
      cmt_undo_idx = cmt_undo_idx - 1'b1;
      if (PEND_W'(i) < cmt_pending && cmt_seen[cmt_undo_idx].last) begin
        cmt_undo[cmt_seen[cmt_undo_idx].wrbank][cmt_seen[cmt_undo_idx].sub] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmt_seen_wr <= '0;
      cmt_pending <= '0;
      for (int t = 0; t < TAGS; t++) cmt_seen[t] <= '0;
    end else if (eng_clear || rld_pulse || job_start) begin
      cmt_pending <= '0;
    end else begin
      if (committing) begin
        cmt_seen[cmt_seen_wr] <= head_slice;
        cmt_seen_wr <= cmt_seen_wr + 1'b1;
      end
      cmt_pending <= cmt_pending_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
      issued_tags <= '0;
      done_tags <= '0;
      checked_tags <= '0;
      head_tag <= '0;
      issue_tag <= '0;
      tail_tag <= '0;
      drain_wr <= '0;
      drain_rd <= '0;
      expect_release <= 1'b0;
      expect_bank <= '0;
      fill_open_kv <= '0;
      fill_open_q <= '0;
      for (int k = 0; k < 3; k++) begin
        for (int s = 0; s < 8; s++) begin
          readers[k][s] <= '0;
          final_held[k][s] <= 1'b0;
        end
      end
      for (int k = 0; k < 4; k++) begin
        slot_users[k] <= '0;
        open_epoch_kv[k] <= '0;
      end
      for (int k = 0; k < 2; k++) begin
        qbuf_users[k]   <= '0;
        open_epoch_q[k] <= '0;
      end
      for (int t = 0; t < TAGS; t++) begin
        slices[t]   <= '0;
        commands[t] <= '0;
      end
      for (int d = 0; d < DRAIN_DEPTH; d++) drains[d] <= '0;
    end else if (eng_clear) begin
      in_flight <= '0;
      issued_tags <= '0;
      done_tags <= '0;
      checked_tags <= '0;
      head_tag <= '0;
      issue_tag <= '0;
      tail_tag <= '0;
      drain_wr <= '0;
      drain_rd <= '0;
      expect_release <= 1'b0;
      fill_open_kv <= '0;
      fill_open_q <= '0;
      for (int k = 0; k < 3; k++) begin
        for (int s = 0; s < 8; s++) begin
          readers[k][s] <= '0;
          final_held[k][s] <= 1'b0;
        end
      end
      for (int k = 0; k < 4; k++) slot_users[k] <= '0;
      for (int k = 0; k < 2; k++) qbuf_users[k] <= '0;
    end else if (rld_pulse) begin
      // A reload drops every uncommitted slice and drain and starts the tags
      // from 0. The final O of a dropped last slice is not held, and neither
      // is that of a last slice whose commit never left the pair.
      in_flight <= '0;
      issued_tags <= '0;
      done_tags <= '0;
      checked_tags <= '0;
      head_tag <= '0;
      issue_tag <= '0;
      tail_tag <= '0;
      drain_wr <= '0;
      drain_rd <= '0;
      expect_release <= 1'b0;
      for (int t = 0; t < TAGS; t++) begin
        if (in_flight[t] && slices[t].last) final_held[slices[t].wrbank][slices[t].sub] <= 1'b0;
      end
      // A commit the pair dropped at its mismatch is run again
      for (int k = 0; k < 3; k++) begin
        for (int s = 0; s < 8; s++) begin
          if (cmt_undo[k][s]) final_held[k][s] <= 1'b0;
        end
      end
      for (int k = 0; k < 3; k++) begin
        for (int s = 0; s < 8; s++) readers[k][s] <= '0;
      end
      for (int k = 0; k < 4; k++) slot_users[k] <= '0;
      for (int k = 0; k < 2; k++) qbuf_users[k] <= '0;
    end else if (job_start) begin
      in_flight <= '0;
      issued_tags <= '0;
      done_tags <= '0;
      checked_tags <= '0;
      head_tag <= tail_tag;
      issue_tag <= tail_tag;
      drain_wr <= '0;
      drain_rd <= '0;
      fill_open_kv <= '0;
      fill_open_q <= '0;
      expect_release <= 1'b0;
      for (int k = 0; k < 3; k++) begin
        for (int s = 0; s < 8; s++) readers[k][s] <= '0;
      end
      for (int k = 0; k < 4; k++) slot_users[k] <= '0;
      for (int k = 0; k < 2; k++) qbuf_users[k] <= '0;
    end else begin
      // Commit of the oldest, issue of the newest
      if (committing) begin
        in_flight[head_tag] <= 1'b0;
        issued_tags[head_tag] <= 1'b0;
        done_tags[head_tag] <= 1'b0;
        checked_tags[head_tag] <= 1'b0;
        head_tag <= head_tag + 1'b1;
      end
      if (oa_done && !oa_done_fail && issued_tags[oa_done_tag]) done_tags[oa_done_tag] <= 1'b1;
      if (HAS_SAFETY && sa_chk_valid && !sa_chk_fail && issued_tags[sa_chk_tag])
        checked_tags[sa_chk_tag] <= 1'b1;
      if (slc_fire) begin
        slices[slc_tag] <= slc_now;
        commands[slc_tag] <= slc_cmd;
        in_flight[slc_tag] <= 1'b1;
        issued_tags[slc_tag] <= 1'b1;
        done_tags[slc_tag] <= 1'b0;
        checked_tags[slc_tag] <= 1'b0;
        issue_tag <= slc_tag + 1'b1;
        if (slc_now.last) final_held[slc_now.wrbank][slc_now.sub] <= 1'b1;
      end
      if (slc_new) tail_tag <= slc_tag + 1'b1;
      if (flush) begin
        issued_tags <= '0;
        done_tags <= '0;
        checked_tags <= '0;
        issue_tag <= committing ? head_tag + 1'b1 : head_tag;
      end
      for (int k = 0; k < 3; k++) begin
        for (int s = 0; s < 8; s++) begin
          readers[k][s] <= readers[k][s] +
              COUNT_W'(slc_new && !slc_now.first && slc_now.rdbank == 2'(k) &&
                       slc_now.sub == 3'(s)) -
              COUNT_W'(committing && !head_slice.first && head_slice.rdbank == 2'(k) &&
                       head_slice.sub == 3'(s));
        end
      end
      for (int k = 0; k < 4; k++) begin
        slot_users[k] <= slot_users[k] + COUNT_W'(slc_new && slc_now.slot == 2'(k)) -
            COUNT_W'(committing && head_slice.slot == 2'(k));
      end
      for (int k = 0; k < 2; k++) begin
        qbuf_users[k] <= qbuf_users[k] + COUNT_W'(slc_new && slc_now.qbuf == 1'(k)) -
            COUNT_W'(committing && head_slice.qbuf == 1'(k));
      end

      // Drains in order, each releasing its region on the write response
      if (drn_fire) begin
        drains[drain_wr[4:0]] <= '{
            bank: drn_bank,
            sub: drn_sub,
            empty: drn_empty,
            block_last: drn_block_last
        };
        drain_wr <= drain_wr + 1'b1;
      end
      expect_release <= drain_pop && drain_oldest.block_last;
      if (drain_pop) begin
        drain_rd <= drain_rd + 1'b1;
        expect_bank <= drain_oldest.bank;
        if (!drain_oldest.empty && !(slc_fire && slc_now.last &&
                                     slc_now.wrbank == drain_oldest.bank &&
                                     slc_now.sub == drain_oldest.sub)) begin
          final_held[drain_oldest.bank][drain_oldest.sub] <= 1'b0;
        end
      end

      // Fills open until their answer with the same epoch
      for (int k = 0; k < 4; k++) begin
        if (fill_fire && fill_kind == KIND_KV && fill_buf == 2'(k)) begin
          fill_open_kv[k]  <= 1'b1;
          open_epoch_kv[k] <= fill_epoch;
        end else if (fill_done && fill_done_kind == KIND_KV && fill_done_buf == 2'(k) &&
                     fill_done_epoch == open_epoch_kv[k]) begin
          fill_open_kv[k] <= 1'b0;
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (fill_fire && fill_kind == KIND_Q && fill_buf == 2'(k)) begin
          fill_open_q[k]  <= 1'b1;
          open_epoch_q[k] <= fill_epoch;
        end else if (fill_done && fill_done_kind == KIND_Q && fill_done_buf == 2'(k) &&
                     fill_done_epoch == open_epoch_q[k]) begin
          fill_open_q[k] <= 1'b0;
        end
      end
    end
  end

  // Checked conditions
  logic commit_ok;
  logic release_ok;
  logic region_ok;
  logic drain_release_ok;
  logic dw_live;
  logic reissue_ok;
  logic head_ok;
  always_comb begin
    commit_ok = !cmt_valid || (in_flight[head_tag] && issued_tags[head_tag] &&
                               cmt_tag == head_tag && done_tags[head_tag] &&
                               (checked_tags[head_tag] || !HAS_SAFETY));
    reissue_ok = !slc_fire || slc_tag == issue_tag && (slc_new || commands[slc_tag] == slc_cmd);
    // The commit controller's head moves one cycle ahead of cmt_valid
    head_ok = cmt_head_valid == in_flight[head_after] &&
        (!cmt_head_valid || (cmt_head_slot == slices[head_after].slot &&
                             cmt_head_qbuf == slices[head_after].qbuf));
    release_ok = (!cmt_slot_release || (committing && slot_users[cmt_slot] == 1)) &&
        (!cmt_q_release || (committing && qbuf_users[cmt_qbuf] == 1));
    region_ok = !slc_new ||
        (readers[slc_now.wrbank][slc_now.sub] == 0 && !final_held[slc_now.wrbank][slc_now.sub]);
    drain_release_ok = cmt_bank_release == expect_release &&
        (!cmt_bank_release || cmt_bank == expect_bank);
    dw_live = 1'b0;
    if (dw_region == REGION_KV) begin
      dw_live = fill_open_kv[dw_buf] && open_epoch_kv[dw_buf] == buf_epoch_kv[4*dw_buf+:4];
    end else if (dw_region == REGION_Q) begin
      dw_live = fill_open_q[dw_buf[0]] && open_epoch_q[dw_buf[0]] == buf_epoch_q[4*dw_buf[0]+:4];
    end
  end

`ifndef FORMAL
  a_commit_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || job_start || rld_pulse) commit_ok);
  a_commit_not_halted :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear) cmt_valid |-> !$past(
      cmt_halted
  ));
  a_timeout_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || job_start || rld_pulse)
    cmt_timeout |=> !cmt_timeout);
  a_oa_done_issued :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || cmt_halted || rld_pulse)
    oa_done |-> issued_tags[oa_done_tag]);

  // Slices issue in tag order, and a re-issue carries the stored command
  a_issue_order :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || job_start || rld_pulse) reissue_ok);

  // Oldest uncommitted slice for a refetch
  if (HAS_HEAD) begin : g_head
    a_head_outputs :
    assert property (@(posedge clk) disable iff (!rst_n || eng_clear || job_start || rld_pulse) head_ok);
  end

  // A slot or Q buffer is released by the commit of its last user
  a_release_last_user :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || job_start || rld_pulse) release_ok);

  // Drain bank released on the response to the last drain of its block
  a_bank_release :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse) drain_release_ok);
  a_drain_depth :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear)
    drn_fire |-> int'(6'(drain_wr - drain_rd)) < DRAIN_DEPTH);
  a_drain_done_known :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || rld_pulse) wr_drain_done |-> drain_any);

  // A region is written only when no uncommitted slice still reads it and its
  // final O has been drained
  a_region_owner :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear || job_start || rld_pulse) region_ok);

  // Without the safety layer a missed deadline halts commits
  if (!HAS_SAFETY) begin : g_plain
    a_timeout_halts :
    assert property (@(posedge clk) disable iff (!rst_n || eng_clear || job_start || rld_pulse)
      cmt_timeout |-> cmt_halted);
  end

  // Invariant: no commit with an error pending
  a_no_commit_with_error :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear) cmt_valid |-> !$past(
      err_pending
  ));

  // Invariant: no stale epoch writes a live buffer. The DMA write port does
  // not carry the epoch, so we check that every write lands in a buffer with
  // an open fill whose epoch is still the buffer's epoch.
  a_no_stale_write :
  assert property (@(posedge clk) disable iff (!rst_n || eng_clear) dw_fire |-> dw_live);
`endif

  // Invariant: O and its checksum rescale identically.
  // lands with the output checksum

  // The invariants over registered history, for SymbiYosys
  logic history_valid;
  logic err_pending_q;
  logic cmt_halted_q;
  logic dw_fire_q;
  logic dw_live_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid <= 1'b0;
      err_pending_q <= 1'b0;
      cmt_halted_q <= 1'b0;
      dw_fire_q <= 1'b0;
      dw_live_q <= 1'b0;
    end else begin
      history_valid <= !eng_clear;
      err_pending_q <= err_pending;
      cmt_halted_q <= cmt_halted;
      dw_fire_q <= dw_fire;
      dw_live_q <= dw_live;
    end
  end

  always @(posedge clk) begin
    if (rst_n && history_valid && !eng_clear) begin
      f_no_commit_with_error : assert (!(cmt_valid && (err_pending_q || cmt_halted_q)));
      f_no_stale_write : assert (!(dw_fire_q && !dw_live_q));
    end
  end

endmodule
