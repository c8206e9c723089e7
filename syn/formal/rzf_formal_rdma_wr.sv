// Read DMA write side: the write register and finisher (rzf_rdma_write) with
// the fill table (rzf_rdma_fills), connected as in rzf_rdma. Every other
// input is free, constrained only by the rules that the planners and the
// unpacker must keep, and rzf_rdma_wr_chk checks the same rules in
// simulation.
module rzf_formal_rdma_wr (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic halt,
    input logic [3:0] cfg_chunks,
    input logic [1:0] cfg_group_log,
    input logic [7:0] buf_epoch_q,
    input logic [15:0] buf_epoch_kv,
    input logic take,
    input logic take_kv,
    input logic [1:0] take_buf,
    input logic [3:0] take_epoch,
    input logic kv_setup_done,
    input logic [7:0] kv_setup_rows,
    input logic [2:0] kv_setup_fill,
    input logic kv_planned,
    input logic [2:0] kv_head_fill,
    input logic q_setup_done,
    input logic [7:0] q_setup_rows,
    input logic [2:0] q_setup_fill,
    input logic q_planned,
    input logic [2:0] q_planned_fill,
    input logic kv_start,
    input logic [2:0] kv_start_fill,
    input logic q_start,
    input logic [2:0] q_start_fill,
    input logic issue,
    input logic [2:0] issue_fill,
    input logic burst_done,
    input logic [2:0] burst_done_fill,
    input logic kv_replan,
    input logic abandon,
    input logic finish_hold,
    input logic replan,
    input logic sum_busy,
    input logic [511:0] sum_data,
    input logic sum_mismatch,
    input logic sum_ready,
    input logic unit_valid,
    input logic [2:0] unit_fill,
    input logic [1:0] unit_kind,
    input logic [10:0] unit_dest,
    input logic [511:0] unit_data,
    input logic [6:0] unit_qrow,
    input logic unit_nonfinite,
    input logic dw_ready
);
  localparam int FILLS = 8;
  localparam logic [1:0] KIND_Q = 2'd0;
  localparam logic [1:0] REGION_KV = 2'd1;

  logic [FILLS-1:0] tbl_valid;
  logic [FILLS-1:0] fill_stale;
  logic [FILLS-1:0] fill_drop;
  logic free_any;
  logic [2:0] free_fill;
  logic finish_any;
  logic [2:0] finish_fill;
  logic finish_kv;
  logic [1:0] finish_buf;
  logic [3:0] finish_epoch;
  logic [7:0] finish_rows;
  logic [127:0] finish_nonfinite;
  logic [1:0] unit_buf;
  logic [3:0] unit_epoch;
  logic lost_kv;
  logic [2:0] lost_kv_fill;
  logic lost_q;
  logic [2:0] lost_q_fill;
  logic fin_req_ready;
  logic fin_refetch;
  logic [2:0] fin_refetch_fill;
  logic unit_ready;
  logic dw_valid;
  logic [1:0] dw_region;
  logic [1:0] dw_buf;
  logic [10:0] dw_addr;
  logic [511:0] dw_data;
  logic [1:0] dw_tag_buf;
  logic [10:0] dw_tag_addr;
  logic dw_pending;
  logic [2:0] dw_fill;
  logic [3:0] dw_epoch;
  logic fill_done;
  logic [1:0] fill_done_kind;
  logic [1:0] fill_done_buf;
  logic [3:0] fill_done_epoch;
  logic [127:0] fill_done_nonfinite;
  logic [2:0] fin_done_fill;
  logic [4:0] sum_pair;

  // Glue of rzf_rdma
  wire fin_take = finish_any & fin_req_ready;
  wire unit_take = unit_valid & unit_ready;
  wire kv_replan_go = kv_replan & lost_kv & ~fin_refetch;
  wire tbl_refetch = fin_refetch | kv_replan_go;
  wire [2:0] tbl_refetch_fill = fin_refetch ? fin_refetch_fill : lost_kv_fill;
  wire q_replan = replan & lost_q;

  rzf_rdma_write #(
      .RZF_HAS_SAFETY(1)
  ) u_write (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_clear          (eng_clear),
      .cfg_chunks         (cfg_chunks),
      .cfg_group_log      (cfg_group_log),
      .finish_any         (finish_any),
      .fin_req_ready      (fin_req_ready),
      .finish_fill        (finish_fill),
      .finish_kv          (finish_kv),
      .finish_buf         (finish_buf),
      .finish_epoch       (finish_epoch),
      .finish_rows        (finish_rows),
      .finish_nonfinite   (finish_nonfinite),
      .fill_drop          (fill_drop),
      .sum_busy           (sum_busy),
      .sum_pair           (sum_pair),
      .sum_data           (sum_data),
      .sum_mismatch       (sum_mismatch),
      .sum_ready          (sum_ready),
      .fin_refetch        (fin_refetch),
      .fin_refetch_fill   (fin_refetch_fill),
      .unit_valid         (unit_valid),
      .unit_ready         (unit_ready),
      .unit_fill          (unit_fill),
      .unit_kind          (unit_kind),
      .unit_buf           (unit_buf),
      .unit_epoch         (unit_epoch),
      .unit_dest          (unit_dest),
      .unit_data          (unit_data),
      .buf_epoch_q        (buf_epoch_q),
      .buf_epoch_kv       (buf_epoch_kv),
      .dw_valid           (dw_valid),
      .dw_ready           (dw_ready),
      .dw_region          (dw_region),
      .dw_buf             (dw_buf),
      .dw_addr            (dw_addr),
      .dw_data            (dw_data),
      .dw_tag_buf         (dw_tag_buf),
      .dw_tag_addr        (dw_tag_addr),
      .dw_pending         (dw_pending),
      .dw_fill            (dw_fill),
      .dw_epoch           (dw_epoch),
      .fill_done          (fill_done),
      .fill_done_kind     (fill_done_kind),
      .fill_done_buf      (fill_done_buf),
      .fill_done_epoch    (fill_done_epoch),
      .fill_done_nonfinite(fill_done_nonfinite),
      .fin_done_fill      (fin_done_fill)
  );

  rzf_rdma_fills u_fills (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_clear       (eng_clear),
      .halt            (halt),
      .buf_epoch_q     (buf_epoch_q),
      .buf_epoch_kv    (buf_epoch_kv),
      .take            (take),
      .take_kv         (take_kv),
      .take_buf        (take_buf),
      .take_epoch      (take_epoch),
      .kv_setup_done   (kv_setup_done),
      .kv_setup_rows   (kv_setup_rows),
      .kv_setup_fill   (kv_setup_fill),
      .kv_planned      (kv_planned),
      .kv_planned_fill (kv_head_fill),
      .kv_head_fill    (kv_head_fill),
      .q_setup_done    (q_setup_done),
      .q_setup_rows    (q_setup_rows),
      .q_setup_fill    (q_setup_fill),
      .q_planned       (q_planned),
      .q_planned_fill  (q_planned_fill),
      .kv_start        (kv_start),
      .kv_start_fill   (kv_start_fill),
      .q_start         (q_start),
      .q_start_fill    (q_start_fill),
      .take_kv_head    (16'd0),
      .take_block      (32'd0),
      .take_tile       (28'd0),
      .issue           (issue),
      .issue_fill      (issue_fill),
      .burst_done      (burst_done),
      .burst_done_fill (burst_done_fill),
      .finish_take     (fin_take),
      .refetch         (tbl_refetch),
      .refetch_fill    (tbl_refetch_fill),
      .sum_refetch     (fin_refetch),
      .sum_fatal       (),
      .abandon         (abandon),
      .finish_hold     (finish_hold),
      .replan          (q_replan),
      .replan_fill     (lost_q_fill),
      .fill_done       (fill_done),
      .done_fill       (fin_done_fill),
      .unit_take       (unit_take),
      .unit_fill       (unit_fill),
      .unit_kind       (unit_kind),
      .unit_qrow       (unit_qrow),
      .unit_nonfinite  (unit_nonfinite),
      .tbl_valid       (tbl_valid),
      .fill_stale      (fill_stale),
      .fill_drop       (fill_drop),
      .free_any        (free_any),
      .free_fill       (free_fill),
      .finish_any      (finish_any),
      .finish_fill     (finish_fill),
      .finish_kv       (finish_kv),
      .finish_buf      (finish_buf),
      .finish_epoch    (finish_epoch),
      .finish_rows     (finish_rows),
      .finish_nonfinite(finish_nonfinite),
      .kv_oldest       (),
      .unit_buf        (unit_buf),
      .unit_epoch      (unit_epoch),
      .lost_kv         (lost_kv),
      .lost_kv_fill    (lost_kv_fill),
      .lost_q          (lost_q),
      .lost_q_fill     (lost_q_fill),
      .lost_q_kv_head  (),
      .lost_q_block    (),
      .lost_q_tile     ()
  );

  // Reset in the first cycle
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb if (first_cycle) assume (!rst_n);

  // Table state seen by name
  wire [2:0] fin_state = u_write.u_fin.fin_state;
  wire [2:0] fin_fill = u_write.u_fin.fin_fill;
  wire fin_busy = fin_state != 3'd0;
  wire [FILLS-1:0] tbl_finishing = u_fills.tbl_finishing;

  function automatic logic entry_matches(input logic [2:0] fill, input logic kv,
                                         input logic [1:0] buffer, input logic [3:0] epoch);
    entry_matches = tbl_valid[fill] && u_fills.tbl_kv[fill] == kv && u_fills.tbl_buf[fill] == buffer &&
        u_fills.tbl_epoch[fill] == epoch;
  endfunction

  // Rules of the planners and the unpacker: a new fill takes a free entry, a
  // unit belongs to a live entry of its kind that is not being finished, and
  // a K/V replan never hands back a fill that the finisher holds
  always_comb begin
    if (rst_n) begin
      assume (!(take && !free_any));
      assume (!(unit_valid && !(tbl_valid[unit_fill] && !tbl_finishing[unit_fill] &&
                                (unit_kind == KIND_Q) == !u_fills.tbl_kv[unit_fill])));
      assume (!(kv_replan_go && (tbl_finishing[lost_kv_fill] || (fin_take && finish_fill == lost_kv_fill))));
    end
  end

  // Invariants of the write side
  always @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      f_fin_entry :
      assert (!(fin_busy && !(entry_matches(
          fin_fill, u_write.u_fin.fin_kv, u_write.u_fin.fin_buf, u_write.u_fin.fin_epoch
      ) && tbl_finishing[fin_fill])));
      f_done_idle : assert (!((fill_done || fin_refetch) && fin_busy));
      f_done_entry :
      assert (!((fill_done || fin_refetch) && !(tbl_valid[fin_fill] && tbl_finishing[fin_fill])));
      f_dw_entry :
      assert (!(dw_pending && !(entry_matches(
          dw_fill, dw_region == REGION_KV, dw_buf, dw_epoch
      ) && !dw_region[1])));
      f_dw_not_done :
      assert (!(dw_pending && (fill_done || fin_state == 3'd4) && dw_fill == fin_fill));
      f_no_stale_write :
      assert (!(dw_valid && dw_ready && (!tbl_valid[dw_fill] || fill_stale[dw_fill])));
    end
  end

endmodule
