// Bound checker for rzf_out_array
module rzf_out_array_chk (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic flt_flush,
    input logic safety,
    input logic [7:0] d,
    input logic vtile_valid,
    input logic vtile_ready,
    input logic [1:0] vtile_slot,
    input logic vtile_opset,
    input logic p_valid,
    input logic p_ready,
    input logic [3:0] p_row,
    input logic [383:0] p_data,
    input logic [31:0] p_alpha,
    input logic [80:0] p_cmd,
    input logic [16:0] p_par,
    input logic v_rd_en,
    input logic [7:0] v_rd_pair,
    input logic o_rd_en,
    input logic o_rd_gnt,
    input logic [1:0] o_rd_bank,
    input logic [7:0] o_rd_addr,
    input logic o_wr_en,
    input logic [1:0] o_wr_bank,
    input logic [7:0] o_wr_addr,
    input logic ca_rd_en,
    input logic ca_rd_gnt,
    input logic [1:0] ca_rd_copy,
    input logic [6:0] ca_rd_row,
    input logic ca_wr_en,
    input logic [1:0] ca_wr_copy,
    input logic [6:0] ca_wr_row,
    input logic oa_done,
    input logic [3:0] oa_done_tag,
    input logic oa_done_fail,
    input logic fill_valid,
    input logic [1:0] fill_buf,
    input logic mul_valid,
    input logic [1:0] mul_pbuf,
    input logic [511:0] mul_alpha,
    input logic ck_load,
    input logic [1:0] ck_buf,
    input logic [3:0] ck_row,
    input logic [31:0] ck_alpha,
    input logic vland_valid,
    input logic vland_sum,
    input logic vland_set,
    input logic [1:0] ck_set_busy,
    input logic vt_pending,
    input logic vt_loading,
    input logic grant_second,
    input logic [1:0] pair_group,
    input logic [3:0] grp_active,
    input logic [11:0] grp_step,
    input logic issue_first,
    input logic issue_last,
    input logic [1:0] issue_buf,
    input logic wr_done,
    input logic [1:0] wr_done_pbuf,
    input logic [15:0] drv_first,
    input logic [1:0] pb_state[3],
    input logic [1:0] fill_ptr,
    input logic [15:1] pe_valid,
    input logic [15:1] pe_last,
    input logic [1:0] pe_pbuf[1:15]
);

  localparam int ROWS = 16;
  localparam int TAG_LSB = 0;
  localparam int SUB_LSB = 4;
  localparam int FIRST_BIT = 7;
  localparam int RDBANK_LSB = 13;
  localparam int WRBANK_LSB = 15;

  logic [5:0] words;
  assign words = d[7:2];

  // Handshakes: payload held while valid waits, until a flush drops it
  a_vtile_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vtile_valid && !vtile_ready && !flt_flush |=> flt_flush || vtile_valid && $stable(
      {vtile_slot, vtile_opset}
  ));

  a_p_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      p_valid && !p_ready && !flt_flush |=> flt_flush || p_valid && $stable(
      {p_row, p_data, p_alpha, p_cmd, p_par}
  ));

  // A P buffer's parity mark is cleared at the first word of its next slice,
  // so that must never come before the write completion of its last slice
  logic [2:0] par_awaiting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_awaiting <= '0;
    end else if (eng_clear || flt_flush) begin
      par_awaiting <= '0;
    end else begin
      for (int buffer = 0; buffer < 3; buffer++) begin
        if (issue_last && issue_buf == 2'(buffer)) par_awaiting[buffer] <= 1'b1;
        else if (wr_done && wr_done_pbuf == 2'(buffer)) par_awaiting[buffer] <= 1'b0;
      end
    end
  end

  a_par_mark_held :
  assert property (@(posedge clk) disable iff (!rst_n) issue_first |-> !par_awaiting[issue_buf]);

  a_done_pbuf_awaited :
  assert property (@(posedge clk) disable iff (!rst_n) wr_done |-> par_awaiting[wr_done_pbuf]);

  // Nothing moves in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !p_ready && !vtile_ready && !o_rd_en && !o_wr_en && !v_rd_en && !ca_rd_en && !ca_wr_en &&
      !oa_done);

  // Nothing is taken in the cycle of a flush
  a_flush_ready :
  assert property (@(posedge clk) disable iff (!rst_n) flt_flush |-> !p_ready && !vtile_ready);

  // Without the safety layer there is no row-state traffic and no failure
  a_no_safety_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !safety |-> !ca_rd_en && !ca_wr_en && !oa_done_fail);

  a_done_fail_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) oa_done_fail |-> oa_done);

  // Row-state reads are always granted
  a_ca_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) ca_rd_en |-> ca_rd_gnt);

  // O and its checksum rescale identically: the alpha that the checksum
  // column takes for a row is the one the O base multipliers took for that
  // row of the same buffer. The history of a row is dropped when the P buffer
  // row is written again.
  logic [31:0] o_alpha_hist[3][ROWS];
  logic [ROWS-1:0] o_alpha_seen[3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 3; b++) o_alpha_seen[b] <= '0;
    end else begin
      if (fill_valid) o_alpha_seen[fill_buf][p_row] <= 1'b0;
      if (mul_valid) begin
        for (int r = 0; r < ROWS; r++) o_alpha_hist[mul_pbuf][r] <= mul_alpha[32*r+:32];
        o_alpha_seen[mul_pbuf] <= '1;
      end
    end
  end

  a_same_alpha :
  assert property (@(posedge clk) disable iff (!rst_n)
      ck_load |-> o_alpha_seen[ck_buf][ck_row] && ck_alpha == o_alpha_hist[ck_buf][ck_row]);

  function automatic logic alpha_kept(logic [1:0] buffer, logic [511:0] alpha);
    for (int r = 0; r < ROWS; r++) if (alpha[32*r+:32] != o_alpha_hist[buffer][r]) return 1'b0;
    return 1'b1;
  endfunction

  // A tile's checksum words never land in an operand set whose vsum and
  // vabs a checksum row still has to read
  a_sums_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      vland_valid && vland_sum |-> !ck_set_busy[vland_set]);

  a_o_alpha_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      mul_valid && o_alpha_seen[mul_pbuf] == '1 |-> alpha_kept(
      mul_pbuf, mul_alpha
  ));

  // One tile load at a time
  a_vtile_busy :
  assert property (@(posedge clk) disable iff (!rst_n) vt_pending |-> !vtile_ready);

  a_vload_pending :
  assert property (@(posedge clk) disable iff (!rst_n) vt_loading |-> vt_pending);

  // V reads stay in the V words of the slot, inside d, or read the tile's
  // vsum, vabs and flag words with the safety layer
  a_v_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      v_rd_en |-> (v_rd_pair[7:6] == 2'b01 && {1'b0, v_rd_pair[1:0], 5'b00000} < d) ||
      (safety && v_rd_pair >= 8'd208 && v_rd_pair <= 8'd210));

  // Pairs: at most every second cycle, and a group is free when it gets one
  a_pair_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) grant_second |=> !grant_second);

  a_group_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      grant_second |-> !grp_active[pair_group] || grp_step[3*pair_group+:3] == 3'd7);

  // Slices: P rows in order with one command, then the slice's O reads (none
  // for a first slice), its d/4 O writes in order, and oa_done with its tag
  logic [80:0] rd_order[$];
  logic [80:0] wr_order[$];
  logic [80:0] done_order[$];
  logic [80:0] ca_rd_order[$];
  logic [80:0] ca_wr_order[$];
  int p_next;
  int rd_next;
  int wr_next;
  int ca_rd_next;
  int ca_wr_next;
  logic [80:0] p_slice_cmd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_order.delete();
      wr_order.delete();
      done_order.delete();
      ca_rd_order.delete();
      ca_wr_order.delete();
      p_next <= 0;
      rd_next <= 0;
      wr_next <= 0;
      ca_rd_next <= 0;
      ca_wr_next <= 0;
    end else if (eng_clear || flt_flush) begin
      rd_order.delete();
      wr_order.delete();
      done_order.delete();
      ca_rd_order.delete();
      ca_wr_order.delete();
      p_next <= 0;
      rd_next <= 0;
      wr_next <= 0;
      ca_rd_next <= 0;
      ca_wr_next <= 0;
    end else begin
      if (p_valid && p_ready) begin
        a_p_row :
        assert (int'(p_row) == p_next)
        else $error("P row %0d where row %0d was due", p_row, p_next);
        if (p_next == 0) p_slice_cmd = p_cmd;
        a_p_cmd :
        assert (p_cmd == p_slice_cmd)
        else $error("P row %0d changes the slice command", p_row);
        if (p_next == ROWS - 1) begin
          if (!p_slice_cmd[FIRST_BIT]) rd_order.push_back(p_slice_cmd);
          wr_order.push_back(p_slice_cmd);
          done_order.push_back(p_slice_cmd);
          if (safety) begin
            if (!p_slice_cmd[FIRST_BIT]) ca_rd_order.push_back(p_slice_cmd);
            ca_wr_order.push_back(p_slice_cmd);
          end
          p_next <= 0;
        end else begin
          p_next <= p_next + 1;
        end
      end

      if (o_rd_en && o_rd_gnt) begin
        a_rd_expected :
        assert (rd_order.size() > 0)
        else $error("O read with no continuing slice buffered");
        if (rd_order.size() > 0) begin
          a_rd_place :
          assert (o_rd_bank == rd_order[0][RDBANK_LSB+:2] &&
                  o_rd_addr == {rd_order[0][SUB_LSB+:3], 5'(rd_next)})
          else $error("O read of bank %0d address %h out of order", o_rd_bank, o_rd_addr);
          if (rd_next == int'(words) - 1) begin
            void'(rd_order.pop_front());
            rd_next <= 0;
          end else begin
            rd_next <= rd_next + 1;
          end
        end
      end

      if (o_wr_en) begin
        a_wr_expected :
        assert (wr_order.size() > 0)
        else $error("O write with no slice buffered");
        if (wr_order.size() > 0) begin
          a_wr_place :
          assert (o_wr_bank == wr_order[0][WRBANK_LSB+:2] &&
                  o_wr_addr == {wr_order[0][SUB_LSB+:3], 5'(wr_next)})
          else $error("O write of bank %0d address %h out of order", o_wr_bank, o_wr_addr);
          if (wr_next == int'(words) - 1) begin
            void'(wr_order.pop_front());
            wr_next <= 0;
          end else begin
            wr_next <= wr_next + 1;
          end
        end
      end

      // Row-state reads and writes: 16 rows in order, one a cycle
      if (ca_rd_en) begin
        a_ca_rd_expected :
        assert (ca_rd_order.size() > 0)
        else $error("row-state read with no continuing slice buffered");
        if (ca_rd_order.size() > 0) begin
          a_ca_rd_place :
          assert (ca_rd_copy == ca_rd_order[0][RDBANK_LSB+:2] &&
                  ca_rd_row == {ca_rd_order[0][SUB_LSB+:3], 4'(ca_rd_next)})
          else $error("row-state read of copy %0d row %h out of order", ca_rd_copy, ca_rd_row);
          if (ca_rd_next == ROWS - 1) begin
            void'(ca_rd_order.pop_front());
            ca_rd_next <= 0;
          end else begin
            ca_rd_next <= ca_rd_next + 1;
          end
        end
      end
      a_ca_rd_burst :
      assert (ca_rd_next == 0 || ca_rd_en)
      else $error("row-state reads of a slice with a gap");

      if (ca_wr_en) begin
        a_ca_wr_expected :
        assert (ca_wr_order.size() > 0)
        else $error("row-state write with no slice buffered");
        if (ca_wr_order.size() > 0) begin
          a_ca_wr_place :
          assert (ca_wr_copy == ca_wr_order[0][WRBANK_LSB+:2] &&
                  ca_wr_row == {ca_wr_order[0][SUB_LSB+:3], 4'(ca_wr_next)})
          else $error("row-state write of copy %0d row %h out of order", ca_wr_copy, ca_wr_row);
          if (ca_wr_next == ROWS - 1) begin
            void'(ca_wr_order.pop_front());
            ca_wr_next <= 0;
          end else begin
            ca_wr_next <= ca_wr_next + 1;
          end
        end
      end

      if (oa_done) begin
        a_done_expected :
        assert (done_order.size() > wr_order.size() && done_order.size() > ca_wr_order.size())
        else $error("oa_done before the slice's last O or row-state write");
        if (done_order.size() > 0) begin
          a_done_tag :
          assert (oa_done_tag == done_order[0][TAG_LSB+:4])
          else
            $error(
                "oa_done tag %0d, the oldest slice has tag %0d",
                oa_done_tag,
                done_order[0][TAG_LSB+:4]
            );
          void'(done_order.pop_front());
        end
      end
    end
  end

  // Buffer invariants that the out_alpha proof relies on: only the buffer at
  // the fill pointer is partly filled, exactly while its rows are coming, and
  // a last pair before its release belongs to a buffer in its tail
  localparam logic [1:0] PB_FILL = 2'd1;
  localparam logic [1:0] PB_TAIL = 2'd3;
  localparam int RELEASE_AT = 8;

  logic buffers_held;
  always_comb begin
    buffers_held = fill_ptr < 2'd3 && (p_next != 0) == (pb_state[fill_ptr] == PB_FILL);
    for (int b = 0; b < 3; b++) begin
      if (pb_state[b] == PB_FILL && fill_ptr != 2'(b)) buffers_held = 1'b0;
    end
    for (int k = 1; k <= RELEASE_AT; k++) begin
      if (pe_valid[k] && pe_last[k] && !(pe_pbuf[k] < 2'd3 && pb_state[pe_pbuf[k]] == PB_TAIL)) begin
        buffers_held = 1'b0;
      end
    end
  end

  a_buffers_held :
  assert property (@(posedge clk) disable iff (!rst_n) buffers_held);

  // The band copies of each group's chain start flag always agree
  a_first_copies :
  assert property (@(posedge clk) disable iff (!rst_n) drv_first[15:4] == {3{drv_first[3:0]}});

endmodule

bind rzf_out_array rzf_out_array_chk u_rzf_out_array_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .eng_clear   (eng_clear),
    .flt_flush   (flt_flush),
    .safety      (SAFETY),
    .d           (u_ctrl.oa_d),
    .vtile_valid (vtile_valid),
    .vtile_ready (vtile_ready),
    .vtile_slot  (vtile_slot),
    .vtile_opset (vtile_opset),
    .p_valid     (p_valid),
    .p_ready     (p_ready),
    .p_row       (p_row),
    .p_data      (p_data),
    .p_alpha     (p_alpha),
    .p_cmd       (p_cmd),
    .p_par       (p_par),
    .v_rd_en     (v_rd_en),
    .v_rd_pair   (v_rd_pair),
    .o_rd_en     (o_rd_en),
    .o_rd_gnt    (o_rd_gnt),
    .o_rd_bank   (o_rd_bank),
    .o_rd_addr   (o_rd_addr),
    .o_wr_en     (o_wr_en),
    .o_wr_bank   (o_wr_bank),
    .o_wr_addr   (o_wr_addr),
    .ca_rd_en    (ca_rd_en),
    .ca_rd_gnt   (ca_rd_gnt),
    .ca_rd_copy  (ca_rd_copy),
    .ca_rd_row   (ca_rd_row),
    .ca_wr_en    (ca_wr_en),
    .ca_wr_copy  (ca_wr_copy),
    .ca_wr_row   (ca_wr_row),
    .oa_done     (oa_done),
    .oa_done_tag (oa_done_tag),
    .oa_done_fail(oa_done_fail),
    .fill_valid  (oa_fill_valid),
    .fill_buf    (oa_fill_buf),
    .mul_valid   (oa_mul_valid),
    .mul_pbuf    (oa_mul_pbuf),
    .mul_alpha   (oa_alpha),
    .ck_load     (oa_ck_load),
    .ck_buf      (oa_ck_p_buf),
    .ck_row      (oa_ck_p_row),
    .ck_alpha    (oa_ck_alpha),
    .vland_valid (oa_vland_valid),
    .vland_sum   (oa_vland_sum),
    .vland_set   (oa_vland_set),
    .ck_set_busy (oa_ck_set_busy),
    .vt_pending  (u_ctrl.oa_vt_pending),
    .vt_loading  (u_ctrl.oa_vt_loading),
    .grant_second(u_ctrl.oa_grant_second),
    .pair_group  (u_ctrl.oa_pair_group),
    .grp_active  (oa_grp_active),
    .grp_step    (oa_grp_step),
    .issue_first (u_ctrl.oa_grant_first),
    .issue_last  (u_ctrl.oa_grant_last),
    .issue_buf   (u_ctrl.oa_run_ptr),
    .wr_done     (oa_wr_done),
    .wr_done_pbuf(oa_wr_done_pbuf),
    .drv_first   (oa_drv_first),
    .pb_state    (u_ctrl.oa_pb_state),
    .fill_ptr    (u_ctrl.oa_fill_ptr),
    .pe_valid    (u_ctrl.oa_pe_valid),
    .pe_last     (u_ctrl.oa_pe_last),
    .pe_pbuf     (u_ctrl.oa_pe_pbuf)
);
