// Lockstep pair of a read-DMA burst planner. The main copy talks to the
// request queue directly; the shadow runs two cycles behind on delayed
// copies of every input. The main copy's outputs, delayed by the same two
// cycles, are both the comparator's main side and the compared stream that
// the read DMA passes on, so a request is forwarded exactly as it was
// compared.
module rzf_rdma_plan_pair #(
    parameter Q_STREAM = 0,
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    ls_flush,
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
    br_valid,
    br_ready,
    planned,
    cmp_take,
    cmp_setup_done,
    cmp_setup_rows,
    cmp_planned,
    cmp_chain_drop,
    cmp_fill,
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
    cmp_qrow,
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

  // Planner inputs, halt first
  localparam IN_W = 2 + RZF_D_W + 2 + 1 + 3 * RZF_POS_W + 4 * RZF_ADDR_W + 7 * STRIDE_W + 3 + 1 +
      FILL_W + RZF_HEAD_W + BLOCK_W + TILE_W + FILLS + 1;
  // Request fields of a burst, compared while br_valid is high
  localparam BR_W = RZF_ADDR_W + RZF_AXI_LEN_W + 2 + 2 + 3 + 3 + 4 + 3 + 3 + 2 * DEST_W + 4 + 2 +
      ROWS_W + RZF_BROW_W;
  localparam OUT_W = 2 + FILL_W + 1 + ROWS_W + 2 + 1 + BR_W;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire ls_flush;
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
  output wire br_valid;
  input wire br_ready;
  output wire planned;
  output wire cmp_take;
  output wire cmp_setup_done;
  output wire [ROWS_W-1:0] cmp_setup_rows;
  output wire cmp_planned;
  output wire cmp_chain_drop;
  output wire [FILL_W-1:0] cmp_fill;
  output wire [RZF_ADDR_W-1:0] cmp_addr;
  output wire [RZF_AXI_LEN_W-1:0] cmp_len;
  output wire cmp_chain_in;
  output wire cmp_chain_out;
  output wire [1:0] cmp_kind;
  output wire [2:0] cmp_pos;
  output wire [2:0] cmp_unit;
  output wire [3:0] cmp_upr;
  output wire [2:0] cmp_full;
  output wire [2:0] cmp_tail;
  output wire [DEST_W-1:0] cmp_dest;
  output wire [DEST_W-1:0] cmp_dest_row;
  output wire [3:0] cmp_row_pitch;
  output wire [1:0] cmp_unit_pitch;
  output wire [ROWS_W-1:0] cmp_rows;
  output wire [RZF_BROW_W-1:0] cmp_qrow;
  output wire ls_mismatch;
  input wire ls_selftest;
  input wire ls_inject_cmp;
  input wire ls_inject_shadow;
  input wire ls_inject_end;

  // Main copy
  wire main_clear = eng_clear | ls_flush;
  wire [FILL_W-1:0] main_cur_fill;
  wire main_setup_done;
  wire [ROWS_W-1:0] main_setup_rows;
  wire main_planned;
  wire main_chain_drop;
  wire main_br_valid;

  assign br_valid = main_br_valid;
  assign planned  = main_planned;
  wire [BR_W-1:0] main_br;
  // The request queue tracks chain IDs itself, so the planner's copies of
  // them and its fill number on bursts (equal to cur_fill) go unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RZF_AXI_ID_W-1:0] main_chain_drop_id;
  wire [RZF_AXI_ID_W-1:0] main_br_chain_id;
  wire [FILL_W-1:0] main_br_fill;
  /* verilator lint_on UNUSEDSIGNAL */

  rzf_rdma_plan #(
      .Q_STREAM(Q_STREAM)
  ) u_main (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_clear           (main_clear),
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
      .cur_fill            (main_cur_fill),
      .setup_done          (main_setup_done),
      .setup_rows          (main_setup_rows),
      .planned             (main_planned),
      .chain_drop          (main_chain_drop),
      .chain_drop_id       (main_chain_drop_id),
      .br_valid            (main_br_valid),
      .br_ready            (br_ready),
      .br_id               ({RZF_AXI_ID_W{1'b0}}),
      .br_addr             (main_br[BR_W-1-:RZF_ADDR_W]),
      .br_len              (main_br[BR_W-RZF_ADDR_W-1-:RZF_AXI_LEN_W]),
      .br_chain_in         (main_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-1]),
      .br_chain_id         (main_br_chain_id),
      .br_chain_out        (main_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-2]),
      .br_fill             (main_br_fill),
      .br_kind             (main_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-3-:2]),
      .br_pos              (main_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-5-:3]),
      .br_unit             (main_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-8-:3]),
      .br_upr              (main_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-11-:4]),
      .br_full             (main_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-15-:3]),
      .br_tail             (main_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-18-:3]),
      .br_dest             (main_br[2*DEST_W+4+2+ROWS_W+RZF_BROW_W-1-:DEST_W]),
      .br_dest_row         (main_br[DEST_W+4+2+ROWS_W+RZF_BROW_W-1-:DEST_W]),
      .br_row_pitch        (main_br[4+2+ROWS_W+RZF_BROW_W-1-:4]),
      .br_unit_pitch       (main_br[2+ROWS_W+RZF_BROW_W-1-:2]),
      .br_rows             (main_br[ROWS_W+RZF_BROW_W-1-:ROWS_W]),
      .br_qrow             (main_br[RZF_BROW_W-1:0])
  );

  // Compared outputs of a copy: in_ready and busy, the fill, the setup
  // count, the end of a fill, and a burst with its fields
  wire [OUT_W-1:0] ls_out_main = {
    in_ready,
    busy,
    main_cur_fill,
    main_setup_done,
    {ROWS_W{main_setup_done}} & main_setup_rows,
    main_planned,
    main_chain_drop,
    main_br_valid,
    {BR_W{main_br_valid}} & main_br
  };
  wire [OUT_W-1:0] ls_out_stream;
  wire stream_ready;

  assign cmp_fill = ls_out_stream[OUT_W-3-:FILL_W];
  assign cmp_setup_done = ls_out_stream[OUT_W-3-FILL_W];
  assign cmp_setup_rows = ls_out_stream[OUT_W-4-FILL_W-:ROWS_W];
  assign cmp_planned = ls_out_stream[BR_W+2];
  assign cmp_chain_drop = ls_out_stream[BR_W+1];
  assign cmp_take = ls_out_stream[BR_W] & stream_ready;
  assign {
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
  } = ls_out_stream[BR_W-1:0];

  generate
    if (RZF_HAS_SAFETY == 0) begin : g_single
      assign ls_out_stream = ls_out_main;
      assign stream_ready  = br_ready;
      assign ls_mismatch   = 1'b0;

      // Test inputs of an absent pair
      /* verilator lint_off UNUSEDSIGNAL */
      wire ls_unused = ls_selftest | ls_inject_cmp | ls_inject_shadow | ls_inject_end |
          (|ls_out_stream[OUT_W-1-:2]);
      /* verilator lint_on UNUSEDSIGNAL */

    end else begin : g_pair
      // Shadow inputs, halt first
      wire [IN_W-1:0] ls_in_main = {
        halt,
        main_clear,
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
        in_fill,
        in_kv_head,
        in_block,
        in_tile,
        fill_stale,
        br_ready
      };
      wire [IN_W-1:0] ls_in_delayed;

      rzf_ls_delay #(
          .WIDTH(IN_W),
          .DEPTH(RZF_LS_DELAY)
      ) u_in_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (ls_in_main),
          .delay_out(ls_in_delayed)
      );

      wire sh_halt_delayed;
      wire sh_clear;
      wire [RZF_D_W-1:0] sh_cfg_d;
      wire [1:0] sh_cfg_group_log;
      wire sh_cfg_bias;
      wire [RZF_POS_W-1:0] sh_cfg_len_q;
      wire [RZF_POS_W-1:0] sh_cfg_len_k;
      wire [RZF_POS_W-1:0] sh_cfg_nkb;
      wire [RZF_ADDR_W-1:0] sh_cfg_q_base;
      wire [RZF_ADDR_W-1:0] sh_cfg_k_base;
      wire [RZF_ADDR_W-1:0] sh_cfg_v_base;
      wire [RZF_ADDR_W-1:0] sh_cfg_bias_base;
      wire [STRIDE_W-1:0] sh_cfg_q_row_stride;
      wire [STRIDE_W-1:0] sh_cfg_q_head_stride;
      wire [STRIDE_W-1:0] sh_cfg_k_row_stride;
      wire [STRIDE_W-1:0] sh_cfg_k_head_stride;
      wire [STRIDE_W-1:0] sh_cfg_v_row_stride;
      wire [STRIDE_W-1:0] sh_cfg_v_head_stride;
      wire [STRIDE_W-1:0] sh_cfg_bias_head_stride;
      wire sh_cfg_q_byte;
      wire sh_cfg_k_byte;
      wire sh_cfg_v_byte;
      wire sh_in_valid;
      wire [FILL_W-1:0] sh_in_fill;
      wire [RZF_HEAD_W-1:0] sh_in_kv_head;
      wire [BLOCK_W-1:0] sh_in_block;
      wire [TILE_W-1:0] sh_in_tile;
      wire [FILLS-1:0] sh_fill_stale;
      wire sh_br_ready;

      assign {
        sh_halt_delayed,
        sh_clear,
        sh_cfg_d,
        sh_cfg_group_log,
        sh_cfg_bias,
        sh_cfg_len_q,
        sh_cfg_len_k,
        sh_cfg_nkb,
        sh_cfg_q_base,
        sh_cfg_k_base,
        sh_cfg_v_base,
        sh_cfg_bias_base,
        sh_cfg_q_row_stride,
        sh_cfg_q_head_stride,
        sh_cfg_k_row_stride,
        sh_cfg_k_head_stride,
        sh_cfg_v_row_stride,
        sh_cfg_v_head_stride,
        sh_cfg_bias_head_stride,
        sh_cfg_q_byte,
        sh_cfg_k_byte,
        sh_cfg_v_byte,
        sh_in_valid,
        sh_in_fill,
        sh_in_kv_head,
        sh_in_block,
        sh_in_tile,
        sh_fill_stale,
        sh_br_ready
      } = ls_in_delayed;

      // Shadow injection. The planner reads halt only at a segment start and
      // at a burst waiting to issue, so we hold the flip until the read DMA
      // acts on a mismatch or an engine clear comes (ls_inject_end). A flip
      // that meets no such point before the fill ends waits for the next
      // fill. The self-test walk's mismatches and its flush do not end it,
      // so a flip in the walk shows once the planners run again.
      reg  sh_inject_hold;
      wire sh_inject = ls_inject_shadow | sh_inject_hold;
      wire sh_halt = sh_halt_delayed ^ sh_inject;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sh_inject_hold <= 1'b0;
        end else begin
          sh_inject_hold <= sh_inject & ~ls_inject_end;
        end
      end

      // The shadow leaves reset as many cycles late as its inputs
      wire sh_rst_n;
      wire ls_cmp_enable;

      rzf_reset_sync #(
          .STAGES(RZF_LS_DELAY)
      ) u_shadow_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .sync_rst_n(sh_rst_n)
      );

      rzf_ls_delay #(
          .WIDTH(1),
          .DEPTH(RZF_LS_DELAY)
      ) u_enable_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (1'b1),
          .delay_out(ls_cmp_enable)
      );

      // Shadow copy
      wire sh_in_ready;
      wire sh_busy;
      wire [FILL_W-1:0] sh_cur_fill;
      wire sh_setup_done;
      wire [ROWS_W-1:0] sh_setup_rows;
      wire sh_planned;
      wire sh_chain_drop;
      wire sh_br_valid;
      wire [BR_W-1:0] sh_br;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [RZF_AXI_ID_W-1:0] sh_chain_drop_id;
      wire [RZF_AXI_ID_W-1:0] sh_br_chain_id;
      wire [FILL_W-1:0] sh_br_fill;
      /* verilator lint_on UNUSEDSIGNAL */

      rzf_rdma_plan #(
          .Q_STREAM(Q_STREAM)
      ) u_shadow (
          .clk                 (clk),
          .rst_n               (sh_rst_n),
          .eng_clear           (sh_clear),
          .halt                (sh_halt),
          .cfg_d               (sh_cfg_d),
          .cfg_group_log       (sh_cfg_group_log),
          .cfg_bias            (sh_cfg_bias),
          .cfg_len_q           (sh_cfg_len_q),
          .cfg_len_k           (sh_cfg_len_k),
          .cfg_nkb             (sh_cfg_nkb),
          .cfg_q_base          (sh_cfg_q_base),
          .cfg_k_base          (sh_cfg_k_base),
          .cfg_v_base          (sh_cfg_v_base),
          .cfg_bias_base       (sh_cfg_bias_base),
          .cfg_q_row_stride    (sh_cfg_q_row_stride),
          .cfg_q_head_stride   (sh_cfg_q_head_stride),
          .cfg_k_row_stride    (sh_cfg_k_row_stride),
          .cfg_k_head_stride   (sh_cfg_k_head_stride),
          .cfg_v_row_stride    (sh_cfg_v_row_stride),
          .cfg_v_head_stride   (sh_cfg_v_head_stride),
          .cfg_bias_head_stride(sh_cfg_bias_head_stride),
          .cfg_q_byte          (sh_cfg_q_byte),
          .cfg_k_byte          (sh_cfg_k_byte),
          .cfg_v_byte          (sh_cfg_v_byte),
          .in_valid            (sh_in_valid),
          .in_ready            (sh_in_ready),
          .in_fill             (sh_in_fill),
          .in_kv_head          (sh_in_kv_head),
          .in_block            (sh_in_block),
          .in_tile             (sh_in_tile),
          .fill_stale          (sh_fill_stale),
          .busy                (sh_busy),
          .cur_fill            (sh_cur_fill),
          .setup_done          (sh_setup_done),
          .setup_rows          (sh_setup_rows),
          .planned             (sh_planned),
          .chain_drop          (sh_chain_drop),
          .chain_drop_id       (sh_chain_drop_id),
          .br_valid            (sh_br_valid),
          .br_ready            (sh_br_ready),
          .br_id               ({RZF_AXI_ID_W{1'b0}}),
          .br_addr             (sh_br[BR_W-1-:RZF_ADDR_W]),
          .br_len              (sh_br[BR_W-RZF_ADDR_W-1-:RZF_AXI_LEN_W]),
          .br_chain_in         (sh_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-1]),
          .br_chain_id         (sh_br_chain_id),
          .br_chain_out        (sh_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-2]),
          .br_fill             (sh_br_fill),
          .br_kind             (sh_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-3-:2]),
          .br_pos              (sh_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-5-:3]),
          .br_unit             (sh_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-8-:3]),
          .br_upr              (sh_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-11-:4]),
          .br_full             (sh_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-15-:3]),
          .br_tail             (sh_br[BR_W-RZF_ADDR_W-RZF_AXI_LEN_W-18-:3]),
          .br_dest             (sh_br[2*DEST_W+4+2+ROWS_W+RZF_BROW_W-1-:DEST_W]),
          .br_dest_row         (sh_br[DEST_W+4+2+ROWS_W+RZF_BROW_W-1-:DEST_W]),
          .br_row_pitch        (sh_br[4+2+ROWS_W+RZF_BROW_W-1-:4]),
          .br_unit_pitch       (sh_br[2+ROWS_W+RZF_BROW_W-1-:2]),
          .br_rows             (sh_br[ROWS_W+RZF_BROW_W-1-:ROWS_W]),
          .br_qrow             (sh_br[RZF_BROW_W-1:0])
      );

      wire [OUT_W-1:0] ls_out_shadow = {
        sh_in_ready,
        sh_busy,
        sh_cur_fill,
        sh_setup_done,
        {ROWS_W{sh_setup_done}} & sh_setup_rows,
        sh_planned,
        sh_chain_drop,
        sh_br_valid,
        {BR_W{sh_br_valid}} & sh_br
      };

      // The main copy's outputs and its handshake, two cycles late
      rzf_ls_delay #(
          .WIDTH(OUT_W + 1),
          .DEPTH(RZF_LS_DELAY)
      ) u_out_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in ({ls_out_main, br_ready}),
          .delay_out({ls_out_stream, stream_ready})
      );

      rzf_ls_cmp #(
          .WIDTH(OUT_W)
      ) u_cmp (
          .clk          (clk),
          .rst_n        (rst_n),
          .cmp_enable   (ls_cmp_enable),
          .cmp_main     (ls_out_stream),
          .cmp_shadow   (ls_out_shadow),
          .ls_selftest  (ls_selftest),
          .ls_inject_cmp(ls_inject_cmp),
          .ls_mismatch  (ls_mismatch)
      );
    end
  endgenerate

endmodule
