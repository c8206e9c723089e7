// Bound checker for rzf_rdma
module rzf_rdma_chk #(
    parameter int CmpDelay = 4,
    parameter int WalkLast = 139
) (
    input logic clk,
    input logic rst_n,

    input logic        fill_valid,
    input logic        fill_ready,
    input logic [ 1:0] fill_kind,
    input logic [ 1:0] fill_buf,
    input logic [15:0] fill_kv_head,
    input logic [31:0] fill_block,
    input logic [27:0] fill_tile,
    input logic [ 3:0] fill_epoch,

    input logic        dsc_req_valid,
    input logic        dsc_req_ready,
    input logic [39:0] dsc_req_addr,
    input logic        dsc_rsp,
    input logic        dsc_rsp_last,

    input logic         dw_valid,
    input logic         dw_ready,
    input logic         dw_pending,
    input logic [  3:0] dw_epoch,
    input logic [  7:0] buf_epoch_q,
    input logic [ 15:0] buf_epoch_kv,
    input logic [  1:0] dw_region,
    input logic [  1:0] dw_buf,
    input logic [ 10:0] dw_addr,
    input logic [511:0] dw_data,

    input logic rd_idle,
    input logic fill_done,

    input logic        unit_valid,
    input logic        unit_ready,
    input logic [ 2:0] unit_fill,
    input logic [ 7:0] fill_drop,
    input logic [ 7:0] tbl_valid,
    input logic [15:0] id_busy,
    input logic [15:0] id_chain_ready,
    input logic        m_axi_arvalid,
    input logic        burst_done,
    input logic [ 3:0] burst_done_id,

    input logic kv_plan_take,
    input logic q_plan_take,
    input logic ar_pick_kv,
    input logic ar_pick_q,
    input logic cmp_mismatch,
    input logic rec_flush,
    input logic ls_mismatch,
    input logic ls_selftest,
    input logic rd_par_err,
    input logic rd_rec_fatal,
    input logic rec_stop,
    input logic stop_clear,
    input logic rd_err,
    input logic err_stop
);

  // Fill requests
  a_fill_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid && !fill_ready |=> fill_valid);

  a_fill_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid && !fill_ready |=> $stable(
      {fill_kind, fill_buf, fill_kv_head, fill_block, fill_tile, fill_epoch}
  ));

  a_fill_kind :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid |-> fill_kind <= 2'd1);

  a_fill_q_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid && fill_kind == 2'd0 |-> fill_buf <= 2'd1);

  // Descriptor requests and responses
  a_dsc_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dsc_req_valid && !dsc_req_ready |=> dsc_req_valid);

  a_dsc_addr_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_req_valid && !dsc_req_ready |=> $stable(
      dsc_req_addr
  ));

  a_dsc_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_req_valid |-> dsc_req_addr[6:0] == 7'd0);

  // Two beats per descriptor, last on the second
  logic dsc_second;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dsc_second <= 1'b0;
    else if (dsc_rsp) dsc_second <= !dsc_second;
  end

  a_dsc_last_on_second :
  assert property (@(posedge clk) disable iff (!rst_n) dsc_rsp |-> dsc_rsp_last == dsc_second);

  // Scratchpad writes. A waiting write is withdrawn only when the epoch of
  // its buffer moves on.
  logic [3:0] dw_buf_epoch;
  assign dw_buf_epoch =
      (dw_region == 2'd0) ? buf_epoch_q[4*dw_buf[0]+:4] : buf_epoch_kv[4*dw_buf+:4];

  a_dw_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      dw_valid && !dw_ready |=> dw_valid || $changed(
      buf_epoch_q
  ) || $changed(
      buf_epoch_kv
  ));

  a_dw_payload_stable :
  assert property (@(posedge clk) disable iff (!rst_n) dw_valid && !dw_ready |=>
      !dw_valid || $stable(
      {dw_region, dw_buf, dw_addr, dw_data}
  ));

  // A stale epoch never writes a live buffer
  a_dw_live_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) dw_valid |-> dw_epoch == dw_buf_epoch);

  a_dw_valid_from_pending :
  assert property (@(posedge clk) disable iff (!rst_n) dw_valid |-> dw_pending);

  a_dw_regions :
  assert property (@(posedge clk) disable iff (!rst_n)
    dw_valid |->
        (dw_region == 2'd0 && dw_buf <= 2'd1 && dw_addr[0] == 1'b0 && dw_addr[10] == 1'b0) ||
    (dw_region == 2'd1 && dw_addr[10:8] == 3'd0));

  // A unit of a stale or stopped fill is never taken for writing
  a_no_stale_unit :
  assert property (@(posedge clk) disable iff (!rst_n) unit_valid |-> !fill_drop[unit_fill]);

  a_unit_live_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_valid && unit_ready |-> tbl_valid[unit_fill]);

  // IDs
  a_done_on_busy_id :
  assert property (@(posedge clk) disable iff (!rst_n) burst_done |-> id_busy[burst_done_id]);

  a_chain_ready_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (id_chain_ready & ~id_busy) == '0);

  // Idle means nothing left anywhere
  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    rd_idle |-> !dw_valid && !m_axi_arvalid && tbl_valid == '0 && id_busy == '0);

  // Planner requests. A burst reaches AR only from the compared stream, so
  // the bursts issued of a stream never outnumber the bursts that the main
  // planner handed over CmpDelay cycles or more before, and none is issued
  // while a comparator reports a mismatch or a recovery flushes the queues.
  int unsigned kv_taken;
  int unsigned q_taken;
  int unsigned kv_issued;
  int unsigned q_issued;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kv_taken  <= 0;
      q_taken   <= 0;
      kv_issued <= 0;
      q_issued  <= 0;
    end else begin
      kv_taken  <= kv_taken + 32'(kv_plan_take);
      q_taken   <= q_taken + 32'(q_plan_take);
      kv_issued <= kv_issued + 32'(ar_pick_kv);
      q_issued  <= q_issued + 32'(ar_pick_q);
    end
  end

  // Counts up to and including this cycle
  int unsigned kv_taken_now;
  int unsigned q_taken_now;
  assign kv_taken_now = kv_taken + 32'(kv_plan_take);
  assign q_taken_now  = q_taken + 32'(q_plan_take);

  generate
    if (CmpDelay == 0) begin : g_direct
      a_kv_ar_compared :
      assert property (@(posedge clk) disable iff (!rst_n) ar_pick_kv |-> kv_issued < kv_taken_now);

      a_q_ar_compared :
      assert property (@(posedge clk) disable iff (!rst_n) ar_pick_q |-> q_issued < q_taken_now);
    end else begin : g_compared
      a_kv_ar_compared :
      assert property (@(posedge clk) disable iff (!rst_n) ar_pick_kv |-> kv_issued < $past(
          kv_taken_now, CmpDelay
      ));

      a_q_ar_compared :
      assert property (@(posedge clk) disable iff (!rst_n) ar_pick_q |-> q_issued < $past(
          q_taken_now, CmpDelay
      ));
    end
  endgenerate

  a_no_ar_on_mismatch :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmp_mismatch || rec_flush |-> !ar_pick_kv && !ar_pick_q);

  // Walk window of the planner comparators, in which the report is their
  // level. A walk needs the safety layer, whose comparator delay is not 0.
  logic [7:0] walk_left;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) walk_left <= '0;
    else if (ls_selftest && walk_left == 0 && CmpDelay != 0) walk_left <= 8'(WalkLast);
    else if (walk_left != 0) walk_left <= walk_left - 8'd1;
  end

  a_one_report_per_recovery :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_left == 0 && ls_mismatch |=> !ls_mismatch || walk_left != 0);

  a_walk_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_left != 0 |-> ls_mismatch == (cmp_mismatch && !rec_stop));

  // Stop after a recovery fatal
  a_stop_after_fatal :
  assert property (@(posedge clk) disable iff (!rst_n) rd_rec_fatal && !stop_clear |=> rec_stop);

  a_stop_held :
  assert property (@(posedge clk) disable iff (!rst_n) rec_stop && !stop_clear |=> rec_stop);

  a_stop_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      rec_stop |-> !ls_mismatch && !rd_par_err && !rd_rec_fatal);

  a_stop_no_ar :
  assert property (@(posedge clk) disable iff (!rst_n) rec_stop |-> !ar_pick_kv && !ar_pick_q);

  // No fill burst from the cycle of rd_err until the next job
  a_no_ar_after_read_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_err || err_stop |-> !ar_pick_kv && !ar_pick_q);

  a_fill_done_from_table :
  assert property (@(posedge clk) disable iff (!rst_n) fill_done |-> tbl_valid != '0);

endmodule

bind rzf_rdma rzf_rdma_chk #(
    .CmpDelay((RZF_HAS_SAFETY != 0) ? RZF_LS_DELAY + RZF_LS_CMP_LAT : 0),
    .WalkLast(RZF_LS_ST_CYCLES - 1)
) u_rzf_rdma_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .fill_valid    (fill_valid),
    .fill_ready    (fill_ready),
    .fill_kind     (fill_kind),
    .fill_buf      (fill_buf),
    .fill_kv_head  (fill_kv_head),
    .fill_block    (fill_block),
    .fill_tile     (fill_tile),
    .fill_epoch    (fill_epoch),
    .dsc_req_valid (dsc_req_valid),
    .dsc_req_ready (dsc_req_ready),
    .dsc_req_addr  (dsc_req_addr),
    .dsc_rsp       (dsc_rsp),
    .dsc_rsp_last  (dsc_rsp_last),
    .dw_valid      (dw_valid),
    .dw_ready      (dw_ready),
    .dw_pending    (dw_pending),
    .dw_epoch      (dw_epoch),
    .buf_epoch_q   (buf_epoch_q),
    .buf_epoch_kv  (buf_epoch_kv),
    .dw_region     (dw_region),
    .dw_buf        (dw_buf),
    .dw_addr       (dw_addr),
    .dw_data       (dw_data),
    .rd_idle       (rd_idle),
    .fill_done     (fill_done),
    .unit_valid    (unit_valid),
    .unit_ready    (unit_ready),
    .unit_fill     (unit_fill),
    .fill_drop     (fill_drop),
    .tbl_valid     (tbl_valid),
    .id_busy       (id_busy),
    .id_chain_ready(id_chain_ready),
    .m_axi_arvalid (m_axi_arvalid),
    .burst_done    (burst_done),
    .burst_done_id (burst_done_id),
    .kv_plan_take  (kv_plan_take),
    .q_plan_take   (q_plan_take),
    .ar_pick_kv    (ar_pick_kv),
    .ar_pick_q     (ar_pick_q),
    .cmp_mismatch  (cmp_mismatch),
    .rec_flush     (rec_flush),
    .ls_mismatch   (ls_mismatch),
    .ls_selftest   (ls_selftest),
    .rd_par_err    (rd_par_err),
    .rd_rec_fatal  (rd_rec_fatal),
    .rec_stop      (rec_stop),
    .stop_clear    (stop_clear),
    .rd_err        (rd_err),
    .err_stop      (err_stop)
);
