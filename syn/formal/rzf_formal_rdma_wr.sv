// Stale-epoch rule of the read DMA's scratchpad writes, bound into rzf_rdma
module rzf_formal_rdma_wr (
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
    input logic fin_refetch,
    input logic fill_done,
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
  localparam logic [2:0] FIN_IDLE = 3'd0;
  localparam logic [2:0] FIN_DONE = 3'd4;

  // Reset in the first cycle
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb if (first_cycle) assume (!rst_n);

  wire fin_busy = fin_state != FIN_IDLE;

  function automatic logic entry_matches(input logic [2:0] fill, input logic kv,
                                         input logic [1:0] buffer, input logic [3:0] epoch);
    entry_matches = tbl_valid[fill] && tbl_kv[fill] == kv && tbl_buf[fill] == buffer &&
        tbl_epoch[fill] == epoch;
  endfunction

  // Rules of the unpacker and the recovery unit: a unit belongs to a live
  // entry of its kind that is not being finished, and a K/V replan never
  // hands back a fill that the finisher holds or takes
  always_comb begin
    if (rst_n) begin
      assume (!(unit_valid && !(tbl_valid[unit_fill] && !tbl_finishing[unit_fill] &&
                                (unit_kind == KIND_Q) == !tbl_kv[unit_fill])));
      assume (!(kv_replan && (tbl_finishing[lost_kv_fill] || (fin_take && finish_fill == lost_kv_fill))));
    end
  end

  // Invariants of the write side and the rule
  always @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      f_take_free : assert (!(fill_take && !free_any));
      f_fin_entry :
      assert (!(fin_busy && !(entry_matches(fin_fill, fin_kv, fin_buf, fin_epoch) &&
                              tbl_finishing[fin_fill])));
      f_done_idle : assert (!((fill_done || fin_refetch) && fin_busy));
      f_done_entry :
      assert (!((fill_done || fin_refetch) && !(tbl_valid[fin_fill] && tbl_finishing[fin_fill])));
      f_dw_entry :
      assert (!(dw_pending && !(entry_matches(dw_fill, dw_region == REGION_KV, dw_buf, dw_epoch) &&
                                !dw_region[1])));
      f_dw_not_done : assert (!(dw_pending && (fill_done || fin_state == FIN_DONE) && dw_fill == fin_fill));
      f_no_stale_write :
      assert (!(dw_valid && dw_ready && (!tbl_valid[dw_fill] || fill_stale[dw_fill])));
    end
  end

endmodule
