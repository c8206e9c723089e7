// One planner stream of the read DMA: the planner, as a lockstep pair with
// the safety layer, and the request queue that holds its compared bursts
// and fill ends for the address arbiter.
module rzf_rdma_stream #(
    parameter Q_STREAM = 0,
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    flush,
    drop,
    halt,
    cfg_d,
    cfg_group_log,
    cfg_bias,
    cfg_len_q,
    cfg_len_k,
    cfg_nkb,
    cfg_q_base,
    cfg_k_base,
    cfg_v_base,
    cfg_bias_base,
    cfg_q_row_stride,
    cfg_q_head_stride,
    cfg_k_row_stride,
    cfg_k_head_stride,
    cfg_v_row_stride,
    cfg_v_head_stride,
    cfg_bias_head_stride,
    cfg_q_byte,
    cfg_k_byte,
    cfg_v_byte,
    in_valid,
    in_ready,
    in_fill,
    in_kv_head,
    in_block,
    in_tile,
    fill_stale,
    busy,
    plan_take,
    setup_done,
    setup_rows,
    setup_fill,
    head_valid,
    head_end,
    head_chain_drop,
    head_fill,
    head_addr,
    head_len,
    head_chain_in,
    head_chain_out,
    head_kind,
    head_pos,
    head_unit,
    head_upr,
    head_full,
    head_tail,
    head_dest,
    head_dest_row,
    head_row_pitch,
    head_unit_pitch,
    head_rows,
    head_qrow,
    pop,
    idle,
    ls_mismatch,
    ls_selftest,
    ls_inject_cmp,
    ls_inject_shadow,
    ls_inject_end
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FILL_W = 3;
  localparam FILLS = 8;
  localparam STRIDE_W = 32;
  localparam DEST_W = 11;
  localparam ROWS_W = 8;
  localparam BLOCK_W = 32;
  localparam TILE_W = 28;
  localparam REQ_CMP_LAT = (RZF_HAS_SAFETY != 0) ? RZF_LS_CMP_LAT : 0;
  localparam BR_W = RZF_ADDR_W + RZF_AXI_LEN_W + 2 + 2 + 3 + 3 + 4 + 3 + 3 + 2 * DEST_W + 4 + 2 +
      ROWS_W + RZF_BROW_W;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire flush;
  input wire drop;
  input wire halt;
  input wire [RZF_D_W-1:0] cfg_d;
  input wire [1:0] cfg_group_log;
  input wire cfg_bias;
  input wire [RZF_POS_W-1:0] cfg_len_q;
  input wire [RZF_POS_W-1:0] cfg_len_k;
  input wire [RZF_POS_W-1:0] cfg_nkb;
  input wire [RZF_ADDR_W-1:0] cfg_q_base;
  input wire [RZF_ADDR_W-1:0] cfg_k_base;
  input wire [RZF_ADDR_W-1:0] cfg_v_base;
  input wire [RZF_ADDR_W-1:0] cfg_bias_base;
  input wire [STRIDE_W-1:0] cfg_q_row_stride;
  input wire [STRIDE_W-1:0] cfg_q_head_stride;
  input wire [STRIDE_W-1:0] cfg_k_row_stride;
  input wire [STRIDE_W-1:0] cfg_k_head_stride;
  input wire [STRIDE_W-1:0] cfg_v_row_stride;
  input wire [STRIDE_W-1:0] cfg_v_head_stride;
  input wire [STRIDE_W-1:0] cfg_bias_head_stride;
  input wire cfg_q_byte;
  input wire cfg_k_byte;
  input wire cfg_v_byte;
  input wire in_valid;
  output wire in_ready;
  input wire [FILL_W-1:0] in_fill;
  input wire [RZF_HEAD_W-1:0] in_kv_head;
  input wire [BLOCK_W-1:0] in_block;
  input wire [TILE_W-1:0] in_tile;
  input wire [FILLS-1:0] fill_stale;
  output wire busy;
  output wire plan_take;
  output wire setup_done;
  output wire [ROWS_W-1:0] setup_rows;
  output wire [FILL_W-1:0] setup_fill;
  output wire head_valid;
  output wire head_end;
  output wire head_chain_drop;
  output wire [FILL_W-1:0] head_fill;
  output wire [RZF_ADDR_W-1:0] head_addr;
  output wire [RZF_AXI_LEN_W-1:0] head_len;
  output wire head_chain_in;
  output wire head_chain_out;
  output wire [1:0] head_kind;
  output wire [2:0] head_pos;
  output wire [2:0] head_unit;
  output wire [3:0] head_upr;
  output wire [2:0] head_full;
  output wire [2:0] head_tail;
  output wire [DEST_W-1:0] head_dest;
  output wire [DEST_W-1:0] head_dest_row;
  output wire [3:0] head_row_pitch;
  output wire [1:0] head_unit_pitch;
  output wire [ROWS_W-1:0] head_rows;
  output wire [RZF_BROW_W-1:0] head_qrow;
  input wire pop;
  output wire idle;
  output wire ls_mismatch;
  input wire ls_selftest;
  input wire ls_inject_cmp;
  input wire ls_inject_shadow;
  input wire ls_inject_end;

  wire plan_br_valid;
  wire plan_br_ready;
  wire plan_end;
  wire cmp_take;
  wire cmp_setup_done;
  wire [ROWS_W-1:0] cmp_setup_rows;
  wire cmp_planned;
  wire cmp_chain_drop;
  wire [FILL_W-1:0] cmp_fill;
  wire [RZF_ADDR_W-1:0] cmp_addr;
  wire [RZF_AXI_LEN_W-1:0] cmp_len;
  wire cmp_chain_in;
  wire cmp_chain_out;
  wire [1:0] cmp_kind;
  wire [2:0] cmp_pos;
  wire [2:0] cmp_unit;
  wire [3:0] cmp_upr;
  wire [2:0] cmp_full;
  wire [2:0] cmp_tail;
  wire [DEST_W-1:0] cmp_dest;
  wire [DEST_W-1:0] cmp_dest_row;
  wire [3:0] cmp_row_pitch;
  wire [1:0] cmp_unit_pitch;
  wire [ROWS_W-1:0] cmp_rows;
  wire [RZF_BROW_W-1:0] cmp_qrow;
  wire [BR_W-1:0] head_burst;

  rzf_rdma_plan_pair #(
      .Q_STREAM      (Q_STREAM),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_plan (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_clear           (eng_clear),
      .ls_flush            (flush),
      .halt                (halt),
      .cfg_d               (cfg_d),
      .cfg_group_log       (cfg_group_log),
      .cfg_bias            (cfg_bias),
      .cfg_len_q           (cfg_len_q),
      .cfg_len_k           (cfg_len_k),
      .cfg_nkb             (cfg_nkb),
      .cfg_q_base          (cfg_q_base),
      .cfg_k_base          (cfg_k_base),
      .cfg_v_base          (cfg_v_base),
      .cfg_bias_base       (cfg_bias_base),
      .cfg_q_row_stride    (cfg_q_row_stride),
      .cfg_q_head_stride   (cfg_q_head_stride),
      .cfg_k_row_stride    (cfg_k_row_stride),
      .cfg_k_head_stride   (cfg_k_head_stride),
      .cfg_v_row_stride    (cfg_v_row_stride),
      .cfg_v_head_stride   (cfg_v_head_stride),
      .cfg_bias_head_stride(cfg_bias_head_stride),
      .cfg_q_byte          (cfg_q_byte),
      .cfg_k_byte          (cfg_k_byte),
      .cfg_v_byte          (cfg_v_byte),
      .in_valid            (in_valid),
      .in_ready            (in_ready),
      .in_fill             (in_fill),
      .in_kv_head          (in_kv_head),
      .in_block            (in_block),
      .in_tile             (in_tile),
      .fill_stale          (fill_stale),
      .busy                (busy),
      .br_valid            (plan_br_valid),
      .br_ready            (plan_br_ready),
      .planned             (plan_end),
      .cmp_take            (cmp_take),
      .cmp_setup_done      (cmp_setup_done),
      .cmp_setup_rows      (cmp_setup_rows),
      .cmp_planned         (cmp_planned),
      .cmp_chain_drop      (cmp_chain_drop),
      .cmp_fill            (cmp_fill),
      .cmp_addr            (cmp_addr),
      .cmp_len             (cmp_len),
      .cmp_chain_in        (cmp_chain_in),
      .cmp_chain_out       (cmp_chain_out),
      .cmp_kind            (cmp_kind),
      .cmp_pos             (cmp_pos),
      .cmp_unit            (cmp_unit),
      .cmp_upr             (cmp_upr),
      .cmp_full            (cmp_full),
      .cmp_tail            (cmp_tail),
      .cmp_dest            (cmp_dest),
      .cmp_dest_row        (cmp_dest_row),
      .cmp_row_pitch       (cmp_row_pitch),
      .cmp_unit_pitch      (cmp_unit_pitch),
      .cmp_rows            (cmp_rows),
      .cmp_qrow            (cmp_qrow),
      .ls_mismatch         (ls_mismatch),
      .ls_selftest         (ls_selftest),
      .ls_inject_cmp       (ls_inject_cmp),
      .ls_inject_shadow    (ls_inject_shadow),
      .ls_inject_end       (ls_inject_end)
  );

  rzf_rdma_req #(
      .CMP_LAT(REQ_CMP_LAT),
      .BR_W   (BR_W)
  ) u_req (
      .clk(clk),
      .rst_n(rst_n),
      .eng_clear(eng_clear),
      .flush(flush),
      .drop(drop),
      .plan_valid(plan_br_valid),
      .plan_ready(plan_br_ready),
      .plan_end(plan_end),
      .cmp_take(cmp_take),
      .cmp_setup_done(cmp_setup_done),
      .cmp_setup_rows(cmp_setup_rows),
      .cmp_planned(cmp_planned),
      .cmp_chain_drop(cmp_chain_drop),
      .cmp_fill(cmp_fill),
      .cmp_burst({
        cmp_addr,
        cmp_len,
        cmp_chain_in,
        cmp_chain_out,
        cmp_kind,
        cmp_pos,
        cmp_unit,
        cmp_upr,
        cmp_full,
        cmp_tail,
        cmp_dest,
        cmp_dest_row,
        cmp_row_pitch,
        cmp_unit_pitch,
        cmp_rows,
        cmp_qrow
      }),
      .setup_done(setup_done),
      .setup_rows(setup_rows),
      .setup_fill(setup_fill),
      .head_valid(head_valid),
      .head_end(head_end),
      .head_chain_drop(head_chain_drop),
      .head_fill(head_fill),
      .head_burst(head_burst),
      .pop(pop),
      .idle(idle)
  );

  assign plan_take = plan_br_valid & plan_br_ready;
  assign {
    head_addr,
    head_len,
    head_chain_in,
    head_chain_out,
    head_kind,
    head_pos,
    head_unit,
    head_upr,
    head_full,
    head_tail,
    head_dest,
    head_dest_row,
    head_row_pitch,
    head_unit_pitch,
    head_rows,
    head_qrow
  } = head_burst;

endmodule
