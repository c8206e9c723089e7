// Bound checker for rzf_softmax: handshakes, row order, occupancy, the order
// of row-state traffic against P rows, and the flush
module rzf_softmax_chk #(
    parameter int CMD_W = 81,
    parameter int DEPTH = 31
) (
    input logic clk,
    input logic rst_n,
    input logic flt_flush,
    input logic sc_valid,
    input logic sc_ready,
    input logic [3:0] sc_row,
    input logic [16*32-1:0] sc_data,
    input logic [CMD_W-1:0] sc_cmd,
    input logic p_valid,
    input logic p_ready,
    input logic [3:0] p_row,
    input logic [16*24-1:0] p_data,
    input logic [31:0] p_alpha,
    input logic [CMD_W-1:0] p_cmd,
    input logic [16:0] p_par,
    input logic rs_rd_en,
    input logic rs_rd_gnt,
    input logic [1:0] rs_rd_copy,
    input logic [6:0] rs_rd_row,
    input logic rs_wr_en,
    input logic [1:0] rs_wr_copy
);

  localparam int FIRST_BIT = 7;
  localparam int SKID_ROWS = 2;
  localparam int REQ_ENTRIES = 8;
  localparam int COPIES = 3;

  logic sc_fire;
  logic p_fire;
  logic rd_fire;
  assign sc_fire = sc_valid && sc_ready;
  assign p_fire  = p_valid && p_ready;
  assign rd_fire = rs_rd_en && rs_rd_gnt;

  // Running counts; a flush drops every row in flight, so it starts them over
  int unsigned accepted;
  int unsigned delivered;
  int unsigned written;
  int unsigned reads_owed;
  logic flushed;
  logic [3:0] sc_next_row;
  logic [3:0] p_next_row;
  logic [CMD_W-1:0] sc_slice_cmd;
  logic [CMD_W-1:0] p_slice_cmd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted <= 0;
      delivered <= 0;
      written <= 0;
      reads_owed <= 0;
      sc_next_row <= '0;
      p_next_row <= '0;
      flushed <= 1'b0;
    end else if (flt_flush) begin
      accepted <= 0;
      delivered <= 0;
      written <= 0;
      reads_owed <= 0;
      sc_next_row <= '0;
      p_next_row <= '0;
      flushed <= 1'b1;
    end else begin
      accepted <= accepted + int'(sc_fire);
      delivered <= delivered + int'(p_fire);
      written <= written + int'(rs_wr_en);
      reads_owed <= reads_owed + int'(sc_fire && !sc_cmd[FIRST_BIT]) - int'(rd_fire);
      flushed <= 1'b0;
      if (sc_fire) sc_next_row <= sc_row + 4'd1;
      if (p_fire) p_next_row <= p_row + 4'd1;
      if (sc_fire && sc_row == 0) sc_slice_cmd <= sc_cmd;
      if (p_fire && p_row == 0) p_slice_cmd <= p_cmd;
    end
  end

  // Score side; the sender drops its row at a flush
  a_sc_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_valid && !sc_ready && !flt_flush |=> sc_valid || flt_flush);

  a_sc_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_valid && !sc_ready && !flt_flush |=> flt_flush || $stable(
      {sc_row, sc_data, sc_cmd}
  ));

  a_no_sc_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) flt_flush |-> !sc_ready);

  a_sc_row_order :
  assert property (@(posedge clk) disable iff (!rst_n) sc_fire |-> sc_row == sc_next_row);

  a_sc_cmd_per_slice :
  assert property (@(posedge clk) disable iff (!rst_n) sc_fire && sc_row != 0 |-> sc_cmd == sc_slice_cmd);

  // Probability side; the flush empties the skid in the next cycle
  a_p_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    p_valid && !p_ready && !flt_flush |=> p_valid);

  a_p_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    p_valid && !p_ready && !flt_flush |=> $stable(
      {p_row, p_data, p_alpha, p_cmd, p_par}
  ));

  // Nothing of the flushed rows comes out after the flush: no P row, no
  // row-state write and no read request
  a_flush_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
    flushed |-> !p_valid && !rs_wr_en && !rs_rd_en);

  a_p_row_order :
  assert property (@(posedge clk) disable iff (!rst_n) p_fire |-> p_row == p_next_row);

  a_p_cmd_per_slice :
  assert property (@(posedge clk) disable iff (!rst_n) p_fire && p_row != 0 |-> p_cmd == p_slice_cmd);

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {sc_ready, p_valid, rs_rd_en, rs_wr_en}
  ));

  // Occupancy: the pipeline and the skid
  a_rows_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
    accepted - delivered <= DEPTH + SKID_ROWS && accepted >= delivered);

  a_nothing_from_nothing :
  assert property (@(posedge clk) disable iff (!rst_n) p_valid |-> accepted > delivered);

  // Row state: a row's write lands no later than the cycle its P row shows,
  // and at most the skid's rows are written but not yet delivered
  a_write_before_p :
  assert property (@(posedge clk) disable iff (!rst_n) p_valid |-> written + int'(rs_wr_en) > delivered);

  a_writes_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    written >= delivered && written - delivered <= SKID_ROWS);

  a_write_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rs_wr_en |-> rs_wr_copy < 2'(COPIES));

  a_read_copy :
  assert property (@(posedge clk) disable iff (!rst_n) rs_rd_en |-> rs_rd_copy < 2'(COPIES));

  a_read_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rs_rd_en && !rs_rd_gnt && !flt_flush |=> rs_rd_en && $stable(
      {rs_rd_copy, rs_rd_row}
  ));

  a_reads_owed :
  assert property (@(posedge clk) disable iff (!rst_n) reads_owed <= REQ_ENTRIES);

  a_read_only_when_owed :
  assert property (@(posedge clk) disable iff (!rst_n) rs_rd_en |-> reads_owed != 0);

endmodule

bind rzf_softmax rzf_softmax_chk #(
    .CMD_W(RZF_CMD_W),
    .DEPTH(LAST + 1)
) u_rzf_softmax_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .flt_flush (flt_flush),
    .sc_valid  (sc_valid),
    .sc_ready  (sc_ready),
    .sc_row    (sc_row),
    .sc_data   (sc_data),
    .sc_cmd    (sc_cmd),
    .p_valid   (p_valid),
    .p_ready   (p_ready),
    .p_row     (p_row),
    .p_data    (p_data),
    .p_alpha   (p_alpha),
    .p_cmd     (p_cmd),
    .p_par     (p_par),
    .rs_rd_en  (rs_rd_en),
    .rs_rd_gnt (rs_rd_gnt),
    .rs_rd_copy(rs_rd_copy),
    .rs_rd_row (rs_rd_row),
    .rs_wr_en  (rs_wr_en),
    .rs_wr_copy(rs_wr_copy)
);
