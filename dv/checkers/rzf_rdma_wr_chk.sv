// Write-side rules of the read DMA, as proven by the rdma_wr proof. The first
// three are what the proof assumes of the planners and the unpacker, the
// others are its invariants and the stale-epoch rule itself.
module rzf_rdma_wr_chk (
    input logic clk,
    input logic rst_n,
    input logic fill_take,
    input logic free_any,
    input logic unit_valid,
    input logic [2:0] unit_fill,
    input logic [1:0] unit_kind,
    input logic kv_replan,
    input logic [2:0] lost_kv_fill,
    input logic fin_take,
    input logic [2:0] finish_fill,
    input logic [7:0] tbl_valid,
    input logic [7:0] tbl_finishing,
    input logic [7:0] tbl_kv,
    input logic [1:0] tbl_buf[8],
    input logic [3:0] tbl_epoch[8],
    input logic [7:0] fill_stale,
    input logic [2:0] fin_state,
    input logic [2:0] fin_fill,
    input logic fin_kv,
    input logic [1:0] fin_buf,
    input logic [3:0] fin_epoch,
    input logic dw_pending,
    input logic dw_valid,
    input logic dw_ready,
    input logic [2:0] dw_fill,
    input logic [3:0] dw_epoch,
    input logic [1:0] dw_region,
    input logic [1:0] dw_buf
);
  localparam logic [1:0] KIND_Q = 2'd0;
  localparam logic [1:0] REGION_KV = 2'd1;

  function automatic logic entry_matches(logic [2:0] fill, logic kv, logic [1:0] buffer,
                                         logic [3:0] epoch);
    return tbl_valid[fill] && tbl_kv[fill] == kv && tbl_buf[fill] == buffer && tbl_epoch[fill] == epoch;
  endfunction

  // Rules of the planners and the unpacker
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) fill_take |-> free_any);

  a_unit_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      unit_valid |-> tbl_valid[unit_fill] && !tbl_finishing[unit_fill] &&
      (unit_kind == KIND_Q) == !tbl_kv[unit_fill]);

  a_replan_not_finishing :
  assert property (@(posedge clk) disable iff (!rst_n)
      kv_replan |-> !tbl_finishing[lost_kv_fill] && !(fin_take && finish_fill == lost_kv_fill));

  // Invariants and the rule
  a_fin_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fin_state != 3'd0 |-> entry_matches(
      fin_fill, fin_kv, fin_buf, fin_epoch
  ) && tbl_finishing[fin_fill]);

  a_dw_entry :
  assert property (@(posedge clk) disable iff (!rst_n) dw_pending |-> entry_matches(
      dw_fill, dw_region == REGION_KV, dw_buf, dw_epoch
  ) && !dw_region[1]);

  a_no_stale_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      dw_valid && dw_ready |-> tbl_valid[dw_fill] && !fill_stale[dw_fill]);

endmodule

bind rzf_rdma rzf_rdma_wr_chk u_rzf_rdma_wr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .fill_take    (fill_take),
    .free_any     (free_any),
    .unit_valid   (unit_valid),
    .unit_fill    (unit_fill),
    .unit_kind    (unit_kind),
    .kv_replan    (kv_replan),
    .lost_kv_fill (lost_kv_fill),
    .fin_take     (fin_take),
    .finish_fill  (finish_fill),
    .tbl_valid    (tbl_valid),
    .tbl_finishing(u_fills.tbl_finishing),
    .tbl_kv       (u_fills.tbl_kv),
    .tbl_buf      (u_fills.tbl_buf),
    .tbl_epoch    (u_fills.tbl_epoch),
    .fill_stale   (fill_stale),
    .fin_state    (u_write.u_fin.fin_state),
    .fin_fill     (u_write.u_fin.fin_fill),
    .fin_kv       (u_write.u_fin.fin_kv),
    .fin_buf      (u_write.u_fin.fin_buf),
    .fin_epoch    (u_write.u_fin.fin_epoch),
    .dw_pending   (dw_pending),
    .dw_valid     (dw_valid),
    .dw_ready     (dw_ready),
    .dw_fill      (dw_fill),
    .dw_epoch     (dw_epoch),
    .dw_region    (dw_region),
    .dw_buf       (dw_buf)
);
