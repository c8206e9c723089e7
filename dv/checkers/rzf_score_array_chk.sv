// Bound checker for rzf_score_array
module rzf_score_array_chk #(
    parameter int SAFETY = 1,
    parameter int BIAS   = 1
) (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic flt_flush,
    input logic sa_chk_valid,
    input logic [3:0] sa_chk_tag,
    input logic [7:0] d,
    input logic job_bias,
    input logic slc_valid,
    input logic slc_ready,
    input logic [80:0] slc_cmd,
    input logic ktile_valid,
    input logic ktile_ready,
    input logic [1:0] ktile_slot,
    input logic ktile_opset,
    input logic q_rd_en,
    input logic [7:0] q_rd_addr,
    input logic k_rd_en,
    input logic [7:0] k_rd_pair,
    input logic sc_valid,
    input logic sc_ready,
    input logic [3:0] sc_row,
    input logic [511:0] sc_data,
    input logic [80:0] sc_cmd,
    input logic [255:0] sc_bias,
    input logic [2:0] queue_head,
    input logic [2:0] queue_read,
    input logic [2:0] queue_tail,
    input logic [2:0] landed_even,
    input logic [2:0] landed_odd,
    input logic [3:0] drain_owed,
    input logic fifo_in_valid,
    input logic fifo_in_ready,
    input logic alloc_valid,
    input logic [1:0] bank_free,
    input logic alloc_bank,
    input logic kt_pending,
    input logic kt_loading,
    input logic [15:0] pe_valid,
    input logic [15:0] pe_first,
    input logic [15:0] pe_start
);

  localparam logic [2:0] QUEUE = 3'd4;
  localparam logic [3:0] OUT_CREDITS = 4'd8;
  localparam int ROWS = 16;
  // Queue, two score buffer banks and the check pipeline
  localparam int UNREPORTED_MAX = 7;

  // Handshakes: payload held while valid waits. A rollback may withdraw a
  // waiting slice or tile command, in the cycle of the flush or the one
  // before it (when the hold rises).
  logic slc_waited;
  logic ktile_waited;
  logic [80:0] slc_cmd_held;
  logic [2:0] ktile_held;
  logic slc_dropped;
  logic ktile_dropped;
  logic slc_dropped_q;
  logic ktile_dropped_q;

  assign slc_dropped   = slc_waited && !(slc_valid && slc_cmd == slc_cmd_held);
  assign ktile_dropped = ktile_waited && !(ktile_valid && {ktile_slot, ktile_opset} == ktile_held);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slc_waited <= 1'b0;
      ktile_waited <= 1'b0;
      slc_dropped_q <= 1'b0;
      ktile_dropped_q <= 1'b0;
    end else begin
      slc_waited <= slc_valid && !slc_ready;
      ktile_waited <= ktile_valid && !ktile_ready;
      slc_dropped_q <= slc_dropped && !flt_flush;
      ktile_dropped_q <= ktile_dropped && !flt_flush;
    end
  end

  always_ff @(posedge clk) begin
    slc_cmd_held <= slc_cmd;
    ktile_held   <= {ktile_slot, ktile_opset};
  end

  a_slc_held :
  assert property (@(posedge clk) disable iff (!rst_n) slc_dropped_q |-> flt_flush);

  a_ktile_held :
  assert property (@(posedge clk) disable iff (!rst_n) ktile_dropped_q |-> flt_flush);

  // A flush drops the row on offer
  a_sc_held :
  assert property (@(posedge clk) disable iff (!rst_n || flt_flush)
      sc_valid && !sc_ready |=> flt_flush || (sc_valid && $stable(
      {sc_row, sc_data, sc_cmd, sc_bias}
  )));

  // Bias rows only with the hardware and the job's BIAS flag
  a_bias_zero :
  assert property (@(posedge clk) disable iff (!rst_n) sc_valid && !(BIAS != 0 && job_bias) |-> sc_bias == '0);

  // Nothing is taken or offered in the cycle of a flush
  a_flush_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) flt_flush |-> !slc_ready && !ktile_ready && !sc_valid && !sa_chk_valid);

  // The flush leaves no load and no queued slice behind
  a_flush_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      flt_flush |=> !kt_pending && queue_head == queue_tail && queue_read == queue_tail);

  // Without the safety layer there are no check reports
  a_no_reports :
  assert property (@(posedge clk) disable iff (!rst_n) SAFETY == 0 |-> !sa_chk_valid);

  // Nothing moves in reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !slc_ready && !ktile_ready && !sc_valid && !q_rd_en && !k_rd_en);

  // One tile load at a time
  a_ktile_busy :
  assert property (@(posedge clk) disable iff (!rst_n) kt_pending |-> !ktile_ready);

  a_kload_pending :
  assert property (@(posedge clk) disable iff (!rst_n) kt_loading |-> kt_pending);

  // Reads stay inside the slice's chunks and the tile's key pairs
  a_q_chunk :
  assert property (@(posedge clk) disable iff (!rst_n) q_rd_en |-> {1'b0, q_rd_addr[2:0], 4'b0000} < d);

  // With the safety layer also the d/16 pairs of ksum and of kabs and the flag
  // pair, and on a job with bias rows the bias pairs of every sub-block
  logic k_pair_key;
  logic k_pair_sum;
  logic k_pair_bias;
  assign k_pair_key = k_rd_pair < 8'd64 && {1'b0, k_rd_pair[1:0], 5'b00000} < d;
  assign k_pair_sum = (k_rd_pair >= 8'd192 && k_rd_pair < 8'd200 && {1'b0, k_rd_pair[2:0], 4'b0000} < d) ||
      (k_rd_pair >= 8'd200 && k_rd_pair < 8'd208 && {1'b0, k_rd_pair[2:0], 4'b0000} < d) ||
      k_rd_pair == 8'd210;
  assign k_pair_bias = BIAS != 0 && job_bias && k_rd_pair >= 8'd128 && k_rd_pair < 8'd192;

  a_k_pair :
  assert property (@(posedge clk) disable iff (!rst_n) k_rd_en |-> k_pair_key || (SAFETY != 0 && k_pair_sum) || k_pair_bias);

  // Queue and buffer bounds
  logic [2:0] queue_count;
  logic [2:0] queue_unread;
  assign queue_count  = queue_tail - queue_head;
  assign queue_unread = queue_tail - queue_read;

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= QUEUE && queue_unread <= queue_count);

  a_landed_bound :
  assert property (@(posedge clk) disable iff (!rst_n) landed_even <= 3'd4 && landed_odd <= 3'd4);

  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) drain_owed <= OUT_CREDITS);

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_in_valid |-> fifo_in_ready);

  a_claim_free_bank :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> bank_free[alloc_bank]);

  // Slices leave in the order they came, sixteen rows each, nothing lost
  // or duplicated. Each accepted slice is reported once by the check, in the
  // same order, and a flush drops every slice with its rows and report.
  logic [80:0] order[$];
  logic [3:0] unreported[$];
  int row_expected;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order.delete();
      unreported.delete();
      row_expected <= 0;
    end else if (eng_clear || flt_flush) begin
      order.delete();
      unreported.delete();
      row_expected <= 0;
    end else begin
      if (slc_valid && slc_ready) begin
        order.push_back(slc_cmd);
        if (SAFETY != 0) unreported.push_back(slc_cmd[3:0]);
      end
      if (sa_chk_valid) begin
        a_chk_expected :
        assert (unreported.size() > 0)
        else $error("check report for tag %0d with no unreported slice", sa_chk_tag);
        if (unreported.size() > 0) begin
          a_chk_order :
          assert (sa_chk_tag == unreported[0])
          else
            $error(
                "check report for tag %0d, the oldest unreported slice is %0d",
                sa_chk_tag,
                unreported[0]
            );
          void'(unreported.pop_front());
        end
      end
      a_chk_bound :
      assert (unreported.size() <= UNREPORTED_MAX)
      else $error("%0d accepted slices without a check report", unreported.size());
      if (sc_valid && sc_ready) begin
        a_sc_expected :
        assert (order.size() > 0)
        else $error("score row out with no slice accepted");
        a_sc_row :
        assert (int'(sc_row) == row_expected)
        else $error("score row %0d out where row %0d was due", sc_row, row_expected);
        if (order.size() > 0) begin
          a_sc_cmd :
          assert (sc_cmd == order[0])
          else $error("score row carries command %h, the oldest slice is %h", sc_cmd, order[0]);
        end
        if (row_expected == ROWS - 1) begin
          if (order.size() > 0) void'(order.pop_front());
          row_expected <= 0;
        end else begin
          row_expected <= row_expected + 1;
        end
      end
    end
  end

  // The per-row copies of the slot flags always agree
  a_pe_flag_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pe_valid == '0 || pe_valid == '1) && (pe_first == '0 || pe_first == '1) &&
    (pe_start == '0 || pe_start == '1));

endmodule

bind rzf_score_array rzf_score_array_chk #(
    .SAFETY(RZF_HAS_SAFETY),
    .BIAS  (RZF_HAS_BIAS)
) u_rzf_score_array_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .eng_clear    (eng_clear),
    .flt_flush    (flt_flush),
    .sa_chk_valid (sa_chk_valid),
    .sa_chk_tag   (sa_chk_tag),
    .d            (u_ctrl.sa_d),
    .job_bias     (job_desc[BIAS_BIT]),
    .slc_valid    (slc_valid),
    .slc_ready    (slc_ready),
    .slc_cmd      (slc_cmd),
    .ktile_valid  (ktile_valid),
    .ktile_ready  (ktile_ready),
    .ktile_slot   (ktile_slot),
    .ktile_opset  (ktile_opset),
    .q_rd_en      (q_rd_en),
    .q_rd_addr    (q_rd_addr),
    .k_rd_en      (k_rd_en),
    .k_rd_pair    (k_rd_pair),
    .sc_valid     (sc_valid),
    .sc_ready     (sc_ready),
    .sc_row       (sc_row),
    .sc_data      (sc_data),
    .sc_cmd       (sc_cmd),
    .sc_bias      (sc_bias),
    .queue_head   (u_ctrl.sa_queue_head),
    .queue_read   (u_ctrl.sa_queue_read),
    .queue_tail   (u_ctrl.sa_queue_tail),
    .landed_even  (u_ctrl.sa_landed[0]),
    .landed_odd   (u_ctrl.sa_landed[1]),
    .drain_owed   (u_drain.sa_dr_owed),
    .fifo_in_valid(u_drain.sa_dr_valid_pipe[1]),
    .fifo_in_ready(u_drain.sa_out_in_ready),
    .alloc_valid  (sa_alloc_valid),
    .bank_free    (sa_bank_free),
    .alloc_bank   (sa_alloc_bank),
    .kt_pending   (u_ctrl.sa_kt_pending),
    .kt_loading   (u_ctrl.sa_kt_loading),
    .pe_valid     (sa_pe_valid),
    .pe_first     (sa_pe_first),
    .pe_start     (sa_pe_start)
);

// Bound checker for the bias reads of rzf_score_array
module rzf_score_bias_chk (
    input logic clk,
    input logic rst_n,
    input logic job_bias,
    input logic [3:0] pend_head,
    input logic [3:0] pend_tail,
    input logic [1:0] used,
    input logic [2:0] full,
    input logic [1:0] out_buf,
    input logic [1:0] read_buf,
    input logic rd_en,
    input logic dr_take,
    input logic ready
);

  // Four slices in the slice queue and two in the score banks
  localparam logic [3:0] PENDING_MAX = 4'd6;

  logic [3:0] pending;
  assign pending = pend_tail - pend_head;

  a_bias_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending <= PENDING_MAX);

  a_bias_buffer_index :
  assert property (@(posedge clk) disable iff (!rst_n) out_buf <= 2'd2 && read_buf <= 2'd2);

  a_bias_no_job :
  assert property (@(posedge clk) disable iff (!rst_n) !job_bias |-> !rd_en && pending == 4'd0 && ready);

  // The drain never takes a row whose buffer has not landed in full
  a_bias_take_full :
  assert property (@(posedge clk) disable iff (!rst_n) dr_take && job_bias |-> full[out_buf]);

  // Reads go only into a buffer that is neither full nor waiting to drain
  a_bias_read_free :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> !full[read_buf] && used != 2'd3);

endmodule

bind rzf_score_bias rzf_score_bias_chk u_rzf_score_bias_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .job_bias (sa_job_bias),
    .pend_head(sa_bq_head),
    .pend_tail(sa_bq_tail),
    .used     (sa_b_used),
    .full     (sa_b_full),
    .out_buf  (sa_bo_buf),
    .read_buf (sa_br_buf),
    .rd_en    (sa_bias_rd_en),
    .dr_take  (sa_dr_take),
    .ready    (sa_bias_ready)
);
