// Bound checker for rzf_out_array
module rzf_out_array_chk (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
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
    input logic v_rd_en,
    input logic [7:0] v_rd_pair,
    input logic o_rd_en,
    input logic o_rd_gnt,
    input logic [1:0] o_rd_bank,
    input logic [7:0] o_rd_addr,
    input logic o_wr_en,
    input logic [1:0] o_wr_bank,
    input logic [7:0] o_wr_addr,
    input logic oa_done,
    input logic [3:0] oa_done_tag,
    input logic vt_pending,
    input logic vt_loading,
    input logic grant_second,
    input logic [1:0] pair_group,
    input logic [3:0] grp_active,
    input logic [11:0] grp_step
);

  localparam int ROWS = 16;
  localparam int TAG_LSB = 0;
  localparam int SUB_LSB = 4;
  localparam int FIRST_BIT = 7;
  localparam int RDBANK_LSB = 13;
  localparam int WRBANK_LSB = 15;

  logic [5:0] words;
  assign words = d[7:2];

  // Handshakes: payload held while valid waits
  a_vtile_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      vtile_valid && !vtile_ready |=> vtile_valid && $stable(
      {vtile_slot, vtile_opset}
  ));

  a_p_held :
  assert property (@(posedge clk) disable iff (!rst_n) p_valid && !p_ready |=> p_valid && $stable(
      {p_row, p_data, p_alpha, p_cmd}
  ));

  // Nothing moves in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !p_ready && !vtile_ready && !o_rd_en && !o_wr_en && !v_rd_en && !oa_done);

  // One tile load at a time
  a_vtile_busy :
  assert property (@(posedge clk) disable iff (!rst_n) vt_pending |-> !vtile_ready);

  a_vload_pending :
  assert property (@(posedge clk) disable iff (!rst_n) vt_loading |-> vt_pending);

  // V reads stay in the V words of the slot, inside d
  a_v_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      v_rd_en |-> v_rd_pair[7:6] == 2'b01 && {1'b0, v_rd_pair[1:0], 5'b00000} < d);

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
  int p_next;
  int rd_next;
  int wr_next;
  logic [80:0] p_slice_cmd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_order.delete();
      wr_order.delete();
      done_order.delete();
      p_next  <= 0;
      rd_next <= 0;
      wr_next <= 0;
    end else if (eng_clear) begin
      rd_order.delete();
      wr_order.delete();
      done_order.delete();
      p_next  <= 0;
      rd_next <= 0;
      wr_next <= 0;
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

      if (oa_done) begin
        a_done_expected :
        assert (done_order.size() > wr_order.size())
        else $error("oa_done before the slice's last O write");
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

endmodule

bind rzf_out_array rzf_out_array_chk u_rzf_out_array_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .eng_clear   (eng_clear),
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
    .v_rd_en     (v_rd_en),
    .v_rd_pair   (v_rd_pair),
    .o_rd_en     (o_rd_en),
    .o_rd_gnt    (o_rd_gnt),
    .o_rd_bank   (o_rd_bank),
    .o_rd_addr   (o_rd_addr),
    .o_wr_en     (o_wr_en),
    .o_wr_bank   (o_wr_bank),
    .o_wr_addr   (o_wr_addr),
    .oa_done     (oa_done),
    .oa_done_tag (oa_done_tag),
    .vt_pending  (u_ctrl.oa_vt_pending),
    .vt_loading  (u_ctrl.oa_vt_loading),
    .grant_second(u_ctrl.oa_grant_second),
    .pair_group  (u_ctrl.oa_pair_group),
    .grp_active  (oa_grp_active),
    .grp_step    (oa_grp_step)
);
