// Read DMA. Fills from the sequencer enter a table of eight entries and a
// planner per stream (K/V tiles, Q blocks) turns each into AXI bursts. The
// address arbiter serves the K/V fill the sequencer waits for, descriptor
// fetches, further K/V fills and Q fills, in that order, on 16 IDs with one
// burst each. Read data of any ID is cut into scratchpad units by the
// unpacker, converted from E4M3 where the tensor is E4M3, written through
// one output register, and the finisher closes every fill with its zero
// rows, tile words and fill_done. A second unpacker feeds the tile sums from
// the same beats. A fill whose buffer epoch moves on is planned no further,
// its beats are dropped, and a write already in the output register is
// withdrawn. With the safety layer each planner runs as a lockstep pair
// whose bursts reach AR only once compared, and a pair mismatch or a
// tracker parity error abandons every fill in progress and plans it again.
module rzf_rdma #(
    parameter RZF_HAS_FP8 = 1,
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    job_desc,
    job_active,
    job_start,
    job_abort,
    rd_idle,
    dsc_req_valid,
    dsc_req_ready,
    dsc_req_addr,
    dsc_rsp,
    dsc_rsp_data,
    dsc_rsp_last,
    dsc_rsp_err,
    fill_valid,
    fill_ready,
    fill_kind,
    fill_buf,
    fill_kv_head,
    fill_block,
    fill_tile,
    fill_epoch,
    fill_done,
    fill_done_kind,
    fill_done_buf,
    fill_done_epoch,
    fill_done_nonfinite,
    buf_epoch_q,
    buf_epoch_kv,
    dw_valid,
    dw_ready,
    dw_region,
    dw_buf,
    dw_addr,
    dw_data,
    rd_err,
    rd_err_addr,
    rd_sum_refetch,
    rd_sum_fatal,
    rd_par_err,
    ls_mismatch,
    ls_selftest,
    ls_inject_cmp,
    ls_inject_shadow,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_rvalid,
    m_axi_rready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast
);
  // Shared sizes and layouts, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FILLS = 8;
  localparam FILL_W = 3;
  localparam EPOCH_W = 4;
  localparam DEST_W = 11;
  localparam ROWS_W = 8;
  localparam STRIDE_W = 32;
  localparam TILE_W = 28;
  localparam BLOCK_W = 32;
  localparam IDS = RZF_AXI_RD_IDS;
  localparam DSC_DEPTH = 2;
  localparam CFG_SETTLE = 2;
  localparam PLAN_IN_W = FILL_W + RZF_HEAD_W + BLOCK_W + TILE_W;
  localparam R_W = RZF_AXI_ID_W + RZF_AXI_DATA_W + 2 + 1;
  localparam PAIR_W = 2 * RZF_WORD_W;
  localparam UNIT_LANES = PAIR_W / RZF_BF16_W;
  localparam [1:0] KIND_Q = 2'd0;
  localparam [1:0] KIND_K = 2'd1;
  localparam [1:0] KIND_V = 2'd2;
  localparam [2:0] AR_SIZE_64 = 3'd6;
  localparam [1:0] AR_BURST_INCR = 2'b01;
  localparam [3:0] AR_CACHE = 4'b0011;
  localparam [2:0] AR_PROT = 3'b000;
  localparam [RZF_AXI_LEN_W-1:0] DSC_LEN = 8'd1;
  localparam [1:0] FILL_KIND_KV = 2'd1;
  localparam [1:0] REC_IDLE = 2'd0;
  localparam [1:0] REC_DRAIN = 2'd1;
  localparam [1:0] REC_REPLAN = 2'd2;
  localparam REC_QUIET_W = 3;
  // Comparator-quiet cycles before a recovery plans again: the flush has
  // reached the shadow and both copies have compared idle
  localparam [REC_QUIET_W-1:0] REC_QUIET = RZF_LS_DELAY + RZF_LS_CMP_LAT + 2;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  // Only the fields the read DMA needs are decoded
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RZF_DESC_W-1:0] job_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire job_active;
  input wire job_start;
  input wire job_abort;
  output wire rd_idle;
  input wire dsc_req_valid;
  output wire dsc_req_ready;
  input wire [RZF_ADDR_W-1:0] dsc_req_addr;
  output wire dsc_rsp;
  output wire [RZF_AXI_DATA_W-1:0] dsc_rsp_data;
  output wire dsc_rsp_last;
  output wire dsc_rsp_err;
  input wire fill_valid;
  output wire fill_ready;
  input wire [1:0] fill_kind;
  input wire [RZF_SLOT_W-1:0] fill_buf;
  input wire [RZF_HEAD_W-1:0] fill_kv_head;
  input wire [BLOCK_W-1:0] fill_block;
  input wire [TILE_W-1:0] fill_tile;
  input wire [EPOCH_W-1:0] fill_epoch;
  output wire fill_done;
  output wire [1:0] fill_done_kind;
  output wire [RZF_SLOT_W-1:0] fill_done_buf;
  output wire [EPOCH_W-1:0] fill_done_epoch;
  output wire [RZF_BLOCK_ROWS-1:0] fill_done_nonfinite;
  input wire [RZF_Q_BUFS*EPOCH_W-1:0] buf_epoch_q;
  input wire [RZF_KV_SLOTS*EPOCH_W-1:0] buf_epoch_kv;
  output wire dw_valid;
  input wire dw_ready;
  output reg [RZF_REGION_W-1:0] dw_region;
  output reg [RZF_SLOT_W-1:0] dw_buf;
  output reg [DEST_W-1:0] dw_addr;
  output reg [2*RZF_WORD_W-1:0] dw_data;
  output wire rd_err;
  output wire [RZF_ADDR_W-1:0] rd_err_addr;
  output wire rd_sum_refetch;
  output wire rd_sum_fatal;
  output wire rd_par_err;
  output wire ls_mismatch;
  input wire ls_selftest;
  input wire ls_inject_cmp;
  input wire ls_inject_shadow;
  output reg m_axi_arvalid;
  input wire m_axi_arready;
  output reg [RZF_AXI_ID_W-1:0] m_axi_arid;
  output reg [RZF_ADDR_W-1:0] m_axi_araddr;
  output reg [RZF_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  input wire m_axi_rvalid;
  output wire m_axi_rready;
  input wire [RZF_AXI_ID_W-1:0] m_axi_rid;
  input wire [RZF_AXI_DATA_W-1:0] m_axi_rdata;
  input wire [1:0] m_axi_rresp;
  input wire m_axi_rlast;

  // Job configuration, taken at job start
  reg [CFG_SETTLE-1:0] cfg_wait;
  reg cfg_ok;
  reg [RZF_D_W-1:0] cfg_d;
  reg [1:0] cfg_group_log;
  reg cfg_bias;
  reg cfg_q_byte;
  reg cfg_k_byte;
  reg cfg_v_byte;
  reg [RZF_POS_W-1:0] cfg_len_q;
  reg [RZF_POS_W-1:0] cfg_len_k;
  reg [RZF_POS_W-1:0] cfg_nkb;
  reg [RZF_ADDR_W-1:0] cfg_q_base;
  reg [RZF_ADDR_W-1:0] cfg_k_base;
  reg [RZF_ADDR_W-1:0] cfg_v_base;
  reg [RZF_ADDR_W-1:0] cfg_bias_base;
  reg [STRIDE_W-1:0] cfg_q_row_stride;
  reg [STRIDE_W-1:0] cfg_q_head_stride;
  reg [STRIDE_W-1:0] cfg_k_row_stride;
  reg [STRIDE_W-1:0] cfg_k_head_stride;
  reg [STRIDE_W-1:0] cfg_v_row_stride;
  reg [STRIDE_W-1:0] cfg_v_head_stride;
  reg [STRIDE_W-1:0] cfg_bias_head_stride;

  wire [31:0] desc_flags = job_desc[RZF_DW_FLAGS*32+:32];
  wire [3:1] desc_group = desc_flags[RZF_DF_G_LSB+1+:RZF_DF_G_W-1];
  wire [RZF_POS_W-1:0] desc_len_k = job_desc[RZF_DW_LEN_K*32+:32];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_wait <= {CFG_SETTLE{1'b0}};
      cfg_ok   <= 1'b0;
    end else if (eng_clear) begin
      cfg_wait <= {CFG_SETTLE{1'b0}};
      cfg_ok   <= 1'b0;
    end else begin
      cfg_wait <= {cfg_wait[CFG_SETTLE-2:0], job_start};
      if (job_start) begin
        cfg_ok <= 1'b0;
      end else if (cfg_wait[CFG_SETTLE-1]) begin
        cfg_ok <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (job_start) begin
      cfg_d <= desc_flags[RZF_DF_D_LSB+:RZF_DF_D_W];
      cfg_group_log <= {desc_group[3] | desc_group[2], desc_group[3] | desc_group[1]};
      cfg_bias <= desc_flags[RZF_DF_BIAS];
      cfg_q_byte <= desc_flags[RZF_DF_Q_E4M3];
      cfg_k_byte <= desc_flags[RZF_DF_K_E4M3];
      cfg_v_byte <= desc_flags[RZF_DF_V_E4M3];
      cfg_len_q <= job_desc[RZF_DW_LEN_Q*32+:32];
      cfg_len_k <= job_desc[RZF_DW_LEN_K*32+:32];
      cfg_nkb <=
          {4'b0000, desc_len_k[RZF_POS_W-1:4]} + {{(RZF_POS_W - 1) {1'b0}}, |desc_len_k[3:0]};
      cfg_q_base <= job_desc[RZF_DW_Q_BASE*32+:RZF_ADDR_W];
      cfg_k_base <= job_desc[RZF_DW_K_BASE*32+:RZF_ADDR_W];
      cfg_v_base <= job_desc[RZF_DW_V_BASE*32+:RZF_ADDR_W];
      cfg_bias_base <= job_desc[RZF_DW_BIAS_BASE*32+:RZF_ADDR_W];
      cfg_q_row_stride <= job_desc[RZF_DW_Q_ROW_STRIDE*32+:32];
      cfg_q_head_stride <= job_desc[RZF_DW_Q_HEAD_STRIDE*32+:32];
      cfg_k_row_stride <= job_desc[RZF_DW_K_ROW_STRIDE*32+:32];
      cfg_k_head_stride <= job_desc[RZF_DW_K_HEAD_STRIDE*32+:32];
      cfg_v_row_stride <= job_desc[RZF_DW_V_ROW_STRIDE*32+:32];
      cfg_v_head_stride <= job_desc[RZF_DW_V_HEAD_STRIDE*32+:32];
      cfg_bias_head_stride <= job_desc[RZF_DW_BIAS_HEAD_STRIDE*32+:32];
    end
  end

  // Stop after a read error until the next job
  reg err_stop;
  wire halt = err_stop | job_abort | ~job_active;

  // Fill table
  wire [FILLS-1:0] tbl_valid;
  wire [FILLS-1:0] fill_stale;
  wire [FILLS-1:0] fill_drop;
  wire free_any;
  wire [FILL_W-1:0] free_fill;
  wire finish_any;
  wire [FILL_W-1:0] finish_fill;
  wire finish_kv;
  wire [RZF_SLOT_W-1:0] finish_buf;
  wire [EPOCH_W-1:0] finish_epoch;
  wire [ROWS_W-1:0] finish_rows;
  wire [RZF_BLOCK_ROWS-1:0] finish_nonfinite;
  wire kv_oldest;
  wire [RZF_SLOT_W-1:0] unit_buf;

  assign fill_ready = cfg_ok & free_any;
  wire fill_take = fill_valid & fill_ready;
  wire fill_is_kv = fill_kind == FILL_KIND_KV;

  // Streams
  wire kv_fifo_valid;
  wire kv_fifo_ready;
  wire [PLAN_IN_W-1:0] kv_fifo_data;
  wire kv_plan_valid;
  wire kv_plan_ready;
  wire [PLAN_IN_W-1:0] kv_plan_data;
  wire q_fifo_valid;
  wire q_fifo_ready;
  wire [PLAN_IN_W-1:0] q_fifo_data;

  rzf_fifo #(
      .WIDTH(PLAN_IN_W),
      .DEPTH(FILLS)
  ) u_kv_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_take & fill_is_kv),
      /* verilator lint_off PINCONNECTEMPTY */
      // A free table entry always finds room here.
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  ({free_fill, fill_kv_head, fill_block, fill_tile}),
      .out_valid(kv_fifo_valid),
      .out_ready(kv_fifo_ready),
      .out_data (kv_fifo_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  rzf_fifo #(
      .WIDTH(PLAN_IN_W),
      .DEPTH(FILLS)
  ) u_q_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_take & ~fill_is_kv),
      /* verilator lint_off PINCONNECTEMPTY */
      // A free table entry always finds room here.
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  ({free_fill, fill_kv_head, fill_block, fill_tile}),
      .out_valid(q_fifo_valid),
      .out_ready(q_fifo_ready),
      .out_data (q_fifo_data),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Planner pairs and their request queues. Every request and every end
  // of a fill reaches the address arbiter from the compared stream, and
  // only while the comparators report no mismatch.

  reg [RZF_AXI_ID_W-1:0] ar_new_id;
  wire rec_flush;
  wire rec_replan;
  wire rec_start;
  wire rec_hold;
  wire cmp_mismatch;
  wire lost_kv;
  wire [FILL_W-1:0] lost_kv_fill;
  wire lost_q;
  wire [FILL_W-1:0] lost_q_fill;
  wire [RZF_HEAD_W-1:0] lost_q_kv_head;
  wire [BLOCK_W-1:0] lost_q_block;
  wire [TILE_W-1:0] lost_q_tile;
  wire tbl_refetch;
  wire [FILL_W-1:0] tbl_refetch_fill;
  wire kv_plan_in_ready;
  wire q_plan_in_ready;
  wire q_plan_valid;
  wire q_plan_ready;
  wire [PLAN_IN_W-1:0] q_plan_data;

  // K/V stream
  wire kv_busy;
  // Seen by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire kv_plan_take;
  /* verilator lint_on UNUSEDSIGNAL */
  wire kv_setup_done;
  wire [ROWS_W-1:0] kv_setup_rows;
  wire [FILL_W-1:0] kv_setup_fill;
  wire kv_head_valid;
  wire kv_head_end;
  wire kv_head_chain_drop;
  wire [FILL_W-1:0] kv_head_fill;
  wire kv_pop;
  wire kv_req_idle;
  wire kv_ls_mismatch;
  wire [RZF_ADDR_W-1:0] kv_br_addr;
  wire [RZF_AXI_LEN_W-1:0] kv_br_len;
  wire kv_br_chain_in;
  wire kv_br_chain_out;
  wire [1:0] kv_br_kind;
  wire [2:0] kv_br_pos;
  wire [2:0] kv_br_unit;
  wire [3:0] kv_br_upr;
  wire [2:0] kv_br_full;
  wire [2:0] kv_br_tail;
  wire [DEST_W-1:0] kv_br_dest;
  wire [DEST_W-1:0] kv_br_dest_row;
  wire [3:0] kv_br_row_pitch;
  wire [1:0] kv_br_unit_pitch;
  wire [ROWS_W-1:0] kv_br_rows;
  wire [RZF_BROW_W-1:0] kv_br_qrow;

  rzf_rdma_stream #(
      .Q_STREAM      (0),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_kv_stream (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_clear           (eng_clear),
      .flush               (rec_flush),
      .drop                (cmp_mismatch),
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
      .in_valid            (kv_plan_valid & ~rec_flush),
      .in_ready            (kv_plan_in_ready),
      .in_fill             (kv_plan_data[PLAN_IN_W-1-:FILL_W]),
      .in_kv_head          (kv_plan_data[BLOCK_W+TILE_W+:RZF_HEAD_W]),
      .in_block            (kv_plan_data[TILE_W+:BLOCK_W]),
      .in_tile             (kv_plan_data[TILE_W-1:0]),
      .fill_stale          (fill_stale),
      .busy                (kv_busy),
      .plan_take           (kv_plan_take),
      .setup_done          (kv_setup_done),
      .setup_rows          (kv_setup_rows),
      .setup_fill          (kv_setup_fill),
      .head_valid          (kv_head_valid),
      .head_end            (kv_head_end),
      .head_chain_drop     (kv_head_chain_drop),
      .head_fill           (kv_head_fill),
      .head_addr           (kv_br_addr),
      .head_len            (kv_br_len),
      .head_chain_in       (kv_br_chain_in),
      .head_chain_out      (kv_br_chain_out),
      .head_kind           (kv_br_kind),
      .head_pos            (kv_br_pos),
      .head_unit           (kv_br_unit),
      .head_upr            (kv_br_upr),
      .head_full           (kv_br_full),
      .head_tail           (kv_br_tail),
      .head_dest           (kv_br_dest),
      .head_dest_row       (kv_br_dest_row),
      .head_row_pitch      (kv_br_row_pitch),
      .head_unit_pitch     (kv_br_unit_pitch),
      .head_rows           (kv_br_rows),
      .head_qrow           (kv_br_qrow),
      .pop                 (kv_pop),
      .idle                (kv_req_idle),
      .ls_mismatch         (kv_ls_mismatch),
      .ls_selftest         (ls_selftest),
      .ls_inject_cmp       (ls_inject_cmp),
      .ls_inject_shadow    (ls_inject_shadow)
  );

  // Q stream
  wire q_busy;
  // Seen by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire q_plan_take;
  /* verilator lint_on UNUSEDSIGNAL */
  wire q_setup_done;
  wire [ROWS_W-1:0] q_setup_rows;
  wire [FILL_W-1:0] q_setup_fill;
  wire q_head_valid;
  wire q_head_end;
  wire q_head_chain_drop;
  wire [FILL_W-1:0] q_head_fill;
  wire q_pop;
  wire q_req_idle;
  wire q_ls_mismatch;
  wire [RZF_ADDR_W-1:0] q_br_addr;
  wire [RZF_AXI_LEN_W-1:0] q_br_len;
  wire q_br_chain_in;
  wire q_br_chain_out;
  wire [1:0] q_br_kind;
  wire [2:0] q_br_pos;
  wire [2:0] q_br_unit;
  wire [3:0] q_br_upr;
  wire [2:0] q_br_full;
  wire [2:0] q_br_tail;
  wire [DEST_W-1:0] q_br_dest;
  wire [DEST_W-1:0] q_br_dest_row;
  wire [3:0] q_br_row_pitch;
  wire [1:0] q_br_unit_pitch;
  wire [ROWS_W-1:0] q_br_rows;
  wire [RZF_BROW_W-1:0] q_br_qrow;

  rzf_rdma_stream #(
      .Q_STREAM      (1),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_q_stream (
      .clk                 (clk),
      .rst_n               (rst_n),
      .eng_clear           (eng_clear),
      .flush               (rec_flush),
      .drop                (cmp_mismatch),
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
      .in_valid            (q_plan_valid & ~rec_flush),
      .in_ready            (q_plan_in_ready),
      .in_fill             (q_plan_data[PLAN_IN_W-1-:FILL_W]),
      .in_kv_head          (q_plan_data[BLOCK_W+TILE_W+:RZF_HEAD_W]),
      .in_block            (q_plan_data[TILE_W+:BLOCK_W]),
      .in_tile             (q_plan_data[TILE_W-1:0]),
      .fill_stale          (fill_stale),
      .busy                (q_busy),
      .plan_take           (q_plan_take),
      .setup_done          (q_setup_done),
      .setup_rows          (q_setup_rows),
      .setup_fill          (q_setup_fill),
      .head_valid          (q_head_valid),
      .head_end            (q_head_end),
      .head_chain_drop     (q_head_chain_drop),
      .head_fill           (q_head_fill),
      .head_addr           (q_br_addr),
      .head_len            (q_br_len),
      .head_chain_in       (q_br_chain_in),
      .head_chain_out      (q_br_chain_out),
      .head_kind           (q_br_kind),
      .head_pos            (q_br_pos),
      .head_unit           (q_br_unit),
      .head_upr            (q_br_upr),
      .head_full           (q_br_full),
      .head_tail           (q_br_tail),
      .head_dest           (q_br_dest),
      .head_dest_row       (q_br_dest_row),
      .head_row_pitch      (q_br_row_pitch),
      .head_unit_pitch     (q_br_unit_pitch),
      .head_rows           (q_br_rows),
      .head_qrow           (q_br_qrow),
      .pop                 (q_pop),
      .idle                (q_req_idle),
      .ls_mismatch         (q_ls_mismatch),
      .ls_selftest         (ls_selftest),
      .ls_inject_cmp       (ls_inject_cmp),
      .ls_inject_shadow    (ls_inject_shadow)
  );

  assign kv_plan_ready = kv_plan_in_ready & ~rec_flush;
  assign q_plan_ready  = q_plan_in_ready & ~rec_flush;
  assign cmp_mismatch  = kv_ls_mismatch | q_ls_mismatch;
  wire [FILL_W-1:0] kv_br_fill = kv_head_fill;
  wire [FILL_W-1:0] q_br_fill = q_head_fill;

  // Descriptor requests
  wire dsc_fifo_valid;
  wire [RZF_ADDR_W-1:0] dsc_fifo_addr;
  wire dsc_fifo_ready;

  rzf_fifo #(
      .WIDTH(RZF_ADDR_W),
      .DEPTH(DSC_DEPTH)
  ) u_dsc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dsc_req_valid),
      .in_ready (dsc_req_ready),
      .in_data  (dsc_req_addr),
      .out_valid(dsc_fifo_valid),
      .out_ready(dsc_fifo_ready),
      .out_data (dsc_fifo_addr),
      /* verilator lint_off PINCONNECTEMPTY */
      // Only empty or not matters here.
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Read IDs: busy from issue to the last beat, or held for the burst that
  // continues a unit across a 4 KiB boundary
  reg [IDS-1:0] id_busy;
  reg [IDS-1:0] id_chain_ready;
  reg [IDS-1:0] id_orphan;
  reg [IDS-1:0] id_desc;

  // dsc_rsp carries no tag, so one descriptor is read at a time and its two
  // beats never mix with another's
  reg dsc_in_flight;
  reg id_free_any;
  reg [RZF_AXI_ID_W-1:0] id_lowest_free;
  integer id_index;

  always @(*) begin
    id_free_any = 1'b0;
    id_lowest_free = {RZF_AXI_ID_W{1'b0}};
    for (id_index = IDS - 1; id_index >= 0; id_index = id_index - 1) begin
      if (!id_busy[id_index]) begin
        id_free_any = 1'b1;
        id_lowest_free = id_index[RZF_AXI_ID_W-1:0];
      end
    end
  end

  // Address arbitration: the K/V fill the sequencer waits for, descriptors,
  // other K/V fills, Q fills. A refetch stream from the fault manager would
  // go ahead of all of them. A queued burst of a halted or stale fill is
  // discarded rather than issued, and so is a burst that would continue a
  // chain that is no longer open.
  wire ar_free = ~m_axi_arvalid | m_axi_arready;
  reg kv_chain_open;
  reg q_chain_open;
  reg [RZF_AXI_ID_W-1:0] kv_br_chain_id;
  reg [RZF_AXI_ID_W-1:0] q_br_chain_id;
  wire kv_head_live = kv_head_valid & ~rec_flush;
  wire q_head_live = q_head_valid & ~rec_flush;
  wire kv_discard = kv_head_live & ~kv_head_end &
      (halt | fill_drop[kv_head_fill] | (kv_br_chain_in & ~kv_chain_open));
  wire q_discard = q_head_live & ~q_head_end &
      (halt | fill_drop[q_head_fill] | (q_br_chain_in & ~q_chain_open));
  wire kv_end_pop = kv_head_live & kv_head_end;
  wire q_end_pop = q_head_live & q_head_end;
  wire kv_br_valid = kv_head_live & ~kv_head_end & ~kv_discard;
  wire q_br_valid = q_head_live & ~q_head_end & ~q_discard;
  wire kv_id_ok = kv_br_chain_in ? id_chain_ready[kv_br_chain_id] : id_free_any;
  wire q_id_ok = q_br_chain_in ? id_chain_ready[q_br_chain_id] : id_free_any;
  wire kv_can = ar_free & kv_br_valid & kv_id_ok;
  wire q_can = ar_free & q_br_valid & q_id_ok;
  wire dsc_can = ar_free & dsc_fifo_valid & id_free_any & ~dsc_in_flight;
  wire ar_pick_kv = kv_can & (kv_oldest | ~dsc_can);
  wire ar_pick_dsc = dsc_can & ~(kv_can & kv_oldest);
  wire ar_pick_q = q_can & ~ar_pick_kv & ~ar_pick_dsc;
  wire ar_issue = ar_pick_kv | ar_pick_dsc | ar_pick_q;
  wire ar_chain_in = (ar_pick_kv & kv_br_chain_in) | (ar_pick_q & q_br_chain_in);

  always @(*) begin
    ar_new_id = id_lowest_free;
    if (ar_pick_kv & kv_br_chain_in) begin
      ar_new_id = kv_br_chain_id;
    end else if (ar_pick_q & q_br_chain_in) begin
      ar_new_id = q_br_chain_id;
    end
  end

  assign kv_pop = ar_pick_kv | kv_discard | kv_end_pop;
  assign q_pop = ar_pick_q | q_discard | q_end_pop;
  assign dsc_fifo_ready = ar_pick_dsc;

  // End of a fill, and an open chain given up by a fill's end or by a
  // discarded continuation
  wire kv_planned = kv_end_pop;
  wire q_planned = q_end_pop;
  wire kv_chain_drop = kv_chain_open & ((kv_end_pop & kv_head_chain_drop) |
      (kv_discard & kv_br_chain_in));
  wire q_chain_drop = q_chain_open & ((q_end_pop & q_head_chain_drop) |
      (q_discard & q_br_chain_in));
  wire [RZF_AXI_ID_W-1:0] kv_chain_drop_id = kv_br_chain_id;
  wire [RZF_AXI_ID_W-1:0] q_chain_drop_id = q_br_chain_id;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kv_chain_open  <= 1'b0;
      q_chain_open   <= 1'b0;
      kv_br_chain_id <= {RZF_AXI_ID_W{1'b0}};
      q_br_chain_id  <= {RZF_AXI_ID_W{1'b0}};
    end else if (eng_clear | rec_flush) begin
      kv_chain_open <= 1'b0;
      q_chain_open  <= 1'b0;
    end else begin
      if (ar_pick_kv) begin
        kv_chain_open  <= kv_br_chain_out;
        kv_br_chain_id <= ar_new_id;
      end else if (kv_chain_drop) begin
        kv_chain_open <= 1'b0;
      end
      if (ar_pick_q) begin
        q_chain_open  <= q_br_chain_out;
        q_br_chain_id <= ar_new_id;
      end else if (q_chain_drop) begin
        q_chain_open <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_arid <= {RZF_AXI_ID_W{1'b0}};
      m_axi_araddr <= {RZF_ADDR_W{1'b0}};
      m_axi_arlen <= {RZF_AXI_LEN_W{1'b0}};
    end else if (eng_clear) begin
      m_axi_arvalid <= 1'b0;
    end else if (ar_free) begin
      m_axi_arvalid <= ar_issue;
      if (ar_issue) begin
        m_axi_arid   <= ar_new_id;
        m_axi_araddr <= ar_pick_kv ? kv_br_addr : ar_pick_q ? q_br_addr : dsc_fifo_addr;
        m_axi_arlen  <= ar_pick_kv ? kv_br_len : ar_pick_q ? q_br_len : DSC_LEN;
      end
    end
  end

  assign m_axi_arsize  = AR_SIZE_64;
  assign m_axi_arburst = AR_BURST_INCR;
  assign m_axi_arcache = AR_CACHE;
  assign m_axi_arprot  = AR_PROT;

  // Read data. The skid's ready is high out of reset, so the port is held
  // off until the first cycle after reset. With the safety layer, read data
  // is SECDED-encoded in front of this skid, the first register it meets.
  reg r_live;
  wire r_skid_ready;
  wire r_valid;
  wire r_ready;
  wire [R_W-1:0] r_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_live <= 1'b0;
    end else begin
      r_live <= 1'b1;
    end
  end

  assign m_axi_rready = r_live & r_skid_ready;

  rzf_skid #(
      .WIDTH(R_W)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_axi_rvalid & r_live),
      .in_ready (r_skid_ready),
      .in_data  ({m_axi_rid, m_axi_rresp, m_axi_rlast, m_axi_rdata}),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data (r_data)
  );

  wire unit_valid;
  wire unit_ready;
  wire [FILL_W-1:0] unit_fill;
  wire [1:0] unit_kind;
  wire [DEST_W-1:0] unit_dest;
  wire [PAIR_W-1:0] unit_raw;
  wire [PAIR_W-1:0] unit_data;
  wire [RZF_BROW_W-1:0] unit_qrow;
  wire unit_raw_nonfinite;
  wire unit_nonfinite;
  wire burst_done;
  wire [RZF_AXI_ID_W-1:0] burst_done_id;
  wire [FILL_W-1:0] burst_done_fill;
  wire burst_done_chain;
  wire unpack_par_err;

  // Tracker fields of the burst being issued, for both unpackers
  wire init_valid = ar_free & ar_issue;
  wire [RZF_ADDR_W-1:0] init_addr = ar_pick_kv ? kv_br_addr : ar_pick_q ? q_br_addr : dsc_fifo_addr;
  wire init_chain_out = (ar_pick_kv & kv_br_chain_out) | (ar_pick_q & q_br_chain_out);
  wire [FILL_W-1:0] init_fill = ar_pick_kv ? kv_br_fill : q_br_fill;
  wire [1:0] init_kind = ar_pick_kv ? kv_br_kind : q_br_kind;
  wire [2:0] init_pos = ar_pick_kv ? kv_br_pos : q_br_pos;
  wire [2:0] init_unit = ar_pick_kv ? kv_br_unit : q_br_unit;
  wire [3:0] init_upr = ar_pick_kv ? kv_br_upr : q_br_upr;
  wire [2:0] init_full = ar_pick_kv ? kv_br_full : q_br_full;
  wire [2:0] init_tail = ar_pick_kv ? kv_br_tail : q_br_tail;
  wire [DEST_W-1:0] init_dest = ar_pick_kv ? kv_br_dest : q_br_dest;
  wire [DEST_W-1:0] init_dest_row = ar_pick_kv ? kv_br_dest_row : q_br_dest_row;
  wire [3:0] init_row_pitch = ar_pick_kv ? kv_br_row_pitch : q_br_row_pitch;
  wire [1:0] init_unit_pitch = ar_pick_kv ? kv_br_unit_pitch : q_br_unit_pitch;
  wire [ROWS_W-1:0] init_rows = ar_pick_kv ? kv_br_rows : q_br_rows;
  wire [RZF_BROW_W-1:0] init_qrow = ar_pick_kv ? kv_br_qrow : q_br_qrow;

  rzf_rdma_unpack #(
      .DEST_PARITY(RZF_HAS_SAFETY)
  ) u_unpack (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_clear       (eng_clear),
      .in_valid        (r_valid),
      .in_ready        (r_ready),
      .in_id           (r_data[R_W-1-:RZF_AXI_ID_W]),
      .in_data         (r_data[RZF_AXI_DATA_W-1:0]),
      .in_resp         (r_data[RZF_AXI_DATA_W+1+:2]),
      .in_last         (r_data[RZF_AXI_DATA_W]),
      .init_valid      (init_valid),
      .init_id         (ar_new_id),
      .init_chain_only (ar_chain_in),
      .init_addr       (init_addr),
      .init_chain_out  (init_chain_out),
      .init_desc       (ar_pick_dsc),
      .init_fill       (init_fill),
      .init_kind       (init_kind),
      .init_pos        (init_pos),
      .init_unit       (init_unit),
      .init_upr        (init_upr),
      .init_full       (init_full),
      .init_tail       (init_tail),
      .init_dest       (init_dest),
      .init_dest_row   (init_dest_row),
      .init_row_pitch  (init_row_pitch),
      .init_unit_pitch (init_unit_pitch),
      .init_rows       (init_rows),
      .init_qrow       (init_qrow),
      .fill_drop       (fill_drop),
      .unit_valid      (unit_valid),
      .unit_ready      (unit_ready),
      .unit_fill       (unit_fill),
      .unit_kind       (unit_kind),
      .unit_dest       (unit_dest),
      .unit_data       (unit_raw),
      .unit_qrow       (unit_qrow),
      .unit_nonfinite  (unit_raw_nonfinite),
      .burst_done      (burst_done),
      .burst_done_id   (burst_done_id),
      .burst_done_fill (burst_done_fill),
      .burst_done_chain(burst_done_chain),
      .rd_err          (rd_err),
      .rd_err_addr     (rd_err_addr),
      .dsc_rsp         (dsc_rsp),
      .dsc_rsp_data    (dsc_rsp_data),
      .dsc_rsp_last    (dsc_rsp_last),
      .dsc_rsp_err     (dsc_rsp_err),
      .par_err         (unpack_par_err)
  );

  // E4M3 units carry 32 bytes in the low half and become 32 BF16 elements
  wire unit_byte = (unit_kind == KIND_Q) ? cfg_q_byte : (unit_kind == KIND_K) ? cfg_k_byte :
      (unit_kind == KIND_V) ? cfg_v_byte : 1'b0;
  wire unit_bf16_nonfinite;

  generate
    if (RZF_HAS_FP8 != 0) begin : g_fp8
      wire [PAIR_W-1:0] unit_bf16;
      reg any_nonfinite;
      integer lane;

      rzf_fp8 #(
          .LANES(UNIT_LANES)
      ) u_fp8 (
          .e4m3(unit_raw[PAIR_W/2-1:0]),
          .bf16(unit_bf16)
      );

      assign unit_data = unit_byte ? unit_bf16 : unit_raw;

      always @(*) begin
        any_nonfinite = 1'b0;
        for (lane = 0; lane < UNIT_LANES; lane = lane + 1) begin
          any_nonfinite = any_nonfinite | (&unit_bf16[RZF_BF16_W*lane+7+:8]);
        end
      end

      assign unit_bf16_nonfinite = any_nonfinite;
    end else begin : g_no_fp8
      assign unit_data = unit_raw;
      assign unit_bf16_nonfinite = 1'b0;
    end
  endgenerate

  assign unit_nonfinite = unit_raw_nonfinite | (unit_byte & unit_bf16_nonfinite);

  // Tile sums, on a branch of their own from the skid output on
  wire sum_ready;
  wire sum_set_free;
  wire sum_plan_valid;
  wire [PLAN_IN_W-1:0] sum_plan_data;
  wire sum_busy;
  // Unused without the tile sums
  /* verilator lint_off UNUSEDSIGNAL */
  wire sum_plan_take;
  wire [4:0] sum_pair;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PAIR_W-1:0] sum_data;
  wire sum_mismatch;
  wire sum_idle;
  wire sum_par_err;
  wire fin_refetch;
  wire [FILL_W-1:0] fin_refetch_fill;
  wire [FILL_W-1:0] fin_done_fill;

  generate
    if (RZF_HAS_SAFETY != 0) begin : g_sum
      wire [FILL_W-1:0] plan_fill;
      wire [RZF_HEAD_W-1:0] plan_kv_head;
      wire [BLOCK_W-1:0] plan_block;
      wire [TILE_W-1:0] plan_tile;

      rzf_rdma_sum #(
          .FP8(RZF_HAS_FP8)
      ) u_sum (
          .clk            (clk),
          .rst_n          (rst_n),
          .eng_clear      (eng_clear),
          .cfg_k_byte     (cfg_k_byte),
          .cfg_v_byte     (cfg_v_byte),
          .in_valid       (r_valid),
          .in_id          (r_data[R_W-1-:RZF_AXI_ID_W]),
          .in_data        (r_data[RZF_AXI_DATA_W-1:0]),
          .in_resp        (r_data[RZF_AXI_DATA_W+1+:2]),
          .in_last        (r_data[RZF_AXI_DATA_W]),
          .init_valid     (init_valid),
          .init_id        (ar_new_id),
          .init_chain_only(ar_chain_in),
          .init_addr      (init_addr),
          .init_chain_out (init_chain_out),
          .init_desc      (ar_pick_dsc),
          .init_fill      (init_fill),
          .init_kind      (init_kind),
          .init_pos       (init_pos),
          .init_unit      (init_unit),
          .init_upr       (init_upr),
          .init_full      (init_full),
          .init_tail      (init_tail),
          .init_dest      (init_dest),
          .init_dest_row  (init_dest_row),
          .init_row_pitch (init_row_pitch),
          .init_unit_pitch(init_unit_pitch),
          .init_rows      (init_rows),
          .init_qrow      (init_qrow),
          .fill_drop      (fill_drop),
          .unit_ready     (unit_ready),
          .ready          (sum_ready),
          .alloc          (kv_fifo_valid & kv_fifo_ready),
          .alloc_fill     (kv_fifo_data[PLAN_IN_W-1-:FILL_W]),
          .alloc_kv_head  (kv_fifo_data[BLOCK_W+TILE_W+:RZF_HEAD_W]),
          .alloc_block    (kv_fifo_data[TILE_W+:BLOCK_W]),
          .alloc_tile     (kv_fifo_data[TILE_W-1:0]),
          .set_free       (sum_set_free),
          .refetch        (tbl_refetch),
          .refetch_fill   (tbl_refetch_fill),
          .plan_valid     (sum_plan_valid),
          .plan_take      (sum_plan_take),
          .plan_fill      (plan_fill),
          .plan_kv_head   (plan_kv_head),
          .plan_block     (plan_block),
          .plan_tile      (plan_tile),
          .done           (fill_done),
          .done_fill      (fin_done_fill),
          .rd_fill        (fin_done_fill),
          .rd_pair        (sum_pair),
          .rd_busy        (sum_busy),
          .rd_data        (sum_data),
          .rd_mismatch    (sum_mismatch),
          .idle           (sum_idle),
          .par_err        (sum_par_err)
      );

      assign sum_plan_data = {plan_fill, plan_kv_head, plan_block, plan_tile};
    end else begin : g_no_sum
      assign sum_ready = 1'b1;
      assign sum_set_free = 1'b1;
      assign sum_plan_valid = 1'b0;
      assign sum_plan_data = {PLAN_IN_W{1'b0}};
      assign sum_busy = 1'b0;
      assign sum_data = {PAIR_W{1'b0}};
      assign sum_mismatch = 1'b0;
      assign sum_idle = 1'b1;
      assign sum_par_err = 1'b0;
    end
  endgenerate

  // A refetch goes to the K/V planner ahead of new fills, and a new fill
  // waits for a free accumulator set. An abandoned K/V fill goes back the
  // same way, and an abandoned Q fill goes to the Q planner ahead of new
  // fills from the table's copy of its command.
  assign kv_plan_valid  = sum_plan_valid | (kv_fifo_valid & sum_set_free);
  assign kv_plan_data   = sum_plan_valid ? sum_plan_data : kv_fifo_data;
  assign kv_fifo_ready  = kv_plan_ready & ~sum_plan_valid & sum_set_free;
  assign sum_plan_take  = kv_plan_ready & sum_plan_valid;
  assign rd_sum_refetch = fin_refetch;

  wire lost_q_go = rec_replan & lost_q;
  assign q_plan_valid = lost_q_go | q_fifo_valid;
  assign q_plan_data = lost_q_go ? {lost_q_fill, lost_q_kv_head, lost_q_block, lost_q_tile} :
      q_fifo_data;
  assign q_fifo_ready = q_plan_ready & ~lost_q_go;
  wire q_replan = lost_q_go & q_plan_ready;

  wire kv_replan = rec_replan & lost_kv & ~sum_plan_valid & ~fin_refetch;
  assign tbl_refetch = fin_refetch | kv_replan;
  assign tbl_refetch_fill = fin_refetch ? fin_refetch_fill : lost_kv_fill;

  // Finisher
  wire fin_req_ready;
  wire fin_out_valid;
  wire [FILL_W-1:0] fin_out_fill;
  wire [RZF_REGION_W-1:0] fin_out_region;
  wire [RZF_SLOT_W-1:0] fin_out_buf;
  wire [DEST_W-1:0] fin_out_dest;
  wire [2*RZF_WORD_W-1:0] fin_out_data;
  wire [EPOCH_W-1:0] fin_out_epoch;
  wire [FILLS-1:0] fill_writing;
  wire [EPOCH_W-1:0] unit_epoch;
  reg dw_pending;
  reg [FILL_W-1:0] dw_fill;
  reg [EPOCH_W-1:0] dw_epoch;
  wire dw_live;
  wire dw_free = ~dw_pending | dw_ready | ~dw_live;
  wire fin_take = finish_any & fin_req_ready;

  genvar slot;
  generate
    for (slot = 0; slot < FILLS; slot = slot + 1) begin : g_writing
      localparam [FILL_W-1:0] FILL = slot;
      assign fill_writing[slot] = dw_pending & (dw_fill == FILL);
    end
  endgenerate

  rzf_rdma_fin #(
      .SUMS(RZF_HAS_SAFETY)
  ) u_fin (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_clear          (eng_clear),
      .cfg_chunks         (cfg_d[7:4]),
      .cfg_group_log      (cfg_group_log),
      .req_valid          (finish_any),
      .req_ready          (fin_req_ready),
      .req_fill           (finish_fill),
      .req_kv             (finish_kv),
      .req_buf            (finish_buf),
      .req_epoch          (finish_epoch),
      .req_rows           (finish_rows),
      .req_nonfinite      (finish_nonfinite),
      .fill_drop          (fill_drop),
      .fill_writing       (fill_writing),
      .sum_busy           (sum_busy),
      .sum_pair           (sum_pair),
      .sum_data           (sum_data),
      .sum_mismatch       (sum_mismatch),
      .refetch            (fin_refetch),
      .refetch_fill       (fin_refetch_fill),
      .out_valid          (fin_out_valid),
      .out_ready          (dw_free),
      .out_fill           (fin_out_fill),
      .out_region         (fin_out_region),
      .out_buf            (fin_out_buf),
      .out_epoch          (fin_out_epoch),
      .out_dest           (fin_out_dest),
      .out_data           (fin_out_data),
      .fill_done          (fill_done),
      .fill_done_kind     (fill_done_kind),
      .fill_done_buf      (fill_done_buf),
      .fill_done_epoch    (fill_done_epoch),
      .fill_done_nonfinite(fill_done_nonfinite),
      .done_fill          (fin_done_fill)
  );

  // Scratchpad write register, finisher writes first. The buffer's epoch is
  // compared again in the cycle of the write, and a write whose epoch has
  // moved on while it waited is withdrawn rather than performed.
  wire unit_take = unit_valid & unit_ready;
  wire [EPOCH_W-1:0] dw_buf_epoch = (dw_region == RZF_REGION_Q) ?
      buf_epoch_q[dw_buf[0]*EPOCH_W+:EPOCH_W] : buf_epoch_kv[dw_buf*EPOCH_W+:EPOCH_W];

  assign dw_live = dw_buf_epoch == dw_epoch;
  assign dw_valid = dw_pending & dw_live;
  assign unit_ready = dw_free & ~fin_out_valid & sum_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dw_pending <= 1'b0;
      dw_fill <= {FILL_W{1'b0}};
      dw_epoch <= {EPOCH_W{1'b0}};
    end else if (eng_clear) begin
      dw_pending <= 1'b0;
    end else if (dw_free) begin
      dw_pending <= fin_out_valid | unit_take;
      dw_fill <= fin_out_valid ? fin_out_fill : unit_fill;
      dw_epoch <= fin_out_valid ? fin_out_epoch : unit_epoch;
    end
  end

  always @(posedge clk) begin
    if (dw_free) begin
      dw_region <=
          fin_out_valid ? fin_out_region : (unit_kind == KIND_Q) ? RZF_REGION_Q : RZF_REGION_KV;
      dw_buf <= fin_out_valid ? fin_out_buf : unit_buf;
      dw_addr <= fin_out_valid ? fin_out_dest : unit_dest;
      dw_data <= fin_out_valid ? fin_out_data : unit_data;
    end
  end

  // Table and ID bookkeeping
  reg [IDS-1:0] id_set;
  reg [IDS-1:0] id_clear;

  always @(*) begin
    id_set   = {IDS{1'b0}};
    id_clear = {IDS{1'b0}};
    if (ar_free & ar_issue & ~ar_chain_in) begin
      id_set[ar_new_id] = 1'b1;
    end
    if (burst_done & (~burst_done_chain | id_orphan[burst_done_id])) begin
      id_clear[burst_done_id] = 1'b1;
    end
    if (kv_chain_drop & id_chain_ready[kv_chain_drop_id]) begin
      id_clear[kv_chain_drop_id] = 1'b1;
    end
    if (q_chain_drop & id_chain_ready[q_chain_drop_id]) begin
      id_clear[q_chain_drop_id] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_busy <= {IDS{1'b0}};
      id_chain_ready <= {IDS{1'b0}};
      id_orphan <= {IDS{1'b0}};
      err_stop <= 1'b0;
    end else if (eng_clear) begin
      id_busy <= {IDS{1'b0}};
      id_chain_ready <= {IDS{1'b0}};
      id_orphan <= {IDS{1'b0}};
      err_stop <= 1'b0;
    end else begin
      id_busy <= (id_busy | id_set) & ~id_clear;
      id_chain_ready <= id_chain_ready & ~id_clear;
      if (burst_done & burst_done_chain & ~id_orphan[burst_done_id]) begin
        id_chain_ready[burst_done_id] <= 1'b1;
      end
      if (ar_free & ar_issue & ar_chain_in) begin
        id_chain_ready[ar_new_id] <= 1'b0;
      end
      if (burst_done) begin
        id_orphan[burst_done_id] <= 1'b0;
      end
      if (kv_chain_drop & ~id_chain_ready[kv_chain_drop_id]) begin
        id_orphan[kv_chain_drop_id] <= 1'b1;
      end
      if (q_chain_drop & ~id_chain_ready[q_chain_drop_id]) begin
        id_orphan[q_chain_drop_id] <= 1'b1;
      end

      // A recovery frees every ID held for a continuation and lets the
      // bursts in flight end without holding their ID for one
      if (rec_start) begin
        id_busy <= (id_busy | id_set) & ~id_clear & ~id_chain_ready;
        id_chain_ready <= {IDS{1'b0}};
        id_orphan <= (id_orphan | (id_busy & ~id_chain_ready)) & ~id_clear;
      end
      if (job_start) begin
        err_stop <= 1'b0;
      end else if (rd_err) begin
        err_stop <= 1'b1;
      end
    end
  end

  wire ar_fill_issue = ar_free & (ar_pick_kv | ar_pick_q);
  wire burst_done_desc = id_desc[burst_done_id];
  wire [FILL_W-1:0] ar_fill = ar_pick_kv ? kv_br_fill : q_br_fill;

  rzf_rdma_fills u_fills (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_clear       (eng_clear),
      .halt            (halt),
      .buf_epoch_q     (buf_epoch_q),
      .buf_epoch_kv    (buf_epoch_kv),
      .take            (fill_take),
      .take_kv         (fill_is_kv),
      .take_buf        (fill_buf),
      .take_epoch      (fill_epoch),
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
      .q_planned_fill  (q_head_fill),
      .kv_start        (kv_plan_valid & kv_plan_ready),
      .kv_start_fill   (kv_plan_data[PLAN_IN_W-1-:FILL_W]),
      .q_start         (q_plan_valid & q_plan_ready),
      .q_start_fill    (q_plan_data[PLAN_IN_W-1-:FILL_W]),
      .take_kv_head    (fill_kv_head),
      .take_block      (fill_block),
      .take_tile       (fill_tile),
      .issue           (ar_fill_issue),
      .issue_fill      (ar_fill),
      .burst_done      (burst_done & ~burst_done_desc),
      .burst_done_fill (burst_done_fill),
      .finish_take     (fin_take),
      .refetch         (tbl_refetch),
      .refetch_fill    (tbl_refetch_fill),
      .sum_refetch     (fin_refetch),
      .sum_fatal       (rd_sum_fatal),
      .abandon         (rec_start),
      .finish_hold     (rec_hold),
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
      .kv_oldest       (kv_oldest),
      .unit_buf        (unit_buf),
      .unit_epoch      (unit_epoch),
      .lost_kv         (lost_kv),
      .lost_kv_fill    (lost_kv_fill),
      .lost_q          (lost_q),
      .lost_q_fill     (lost_q_fill),
      .lost_q_kv_head  (lost_q_kv_head),
      .lost_q_block    (lost_q_block),
      .lost_q_tile     (lost_q_tile)
  );

  // Recovery from a planner mismatch or a tracker parity error. Both
  // planner pairs are flushed and their queues emptied, every fill a
  // planner has taken is abandoned, and the bursts already issued return
  // with their units dropped. Once no fill burst is in flight, the
  // accumulators and the finisher are idle and the comparators have been
  // quiet long enough for the flush to have reached both shadows, the
  // abandoned fills are planned again, oldest first in each stream. No fill
  // is handed to the finisher meanwhile.
  reg [1:0] rec_state;
  reg [REC_QUIET_W-1:0] rec_quiet;
  wire rec_par = unpack_par_err | sum_par_err;
  wire rec_cause = cmp_mismatch | rec_par;
  wire rec_drained = ~|(id_busy & ~id_desc) & sum_idle & fin_req_ready & (rec_quiet == REC_QUIET);

  assign rec_start = rec_cause & (rec_state != REC_DRAIN);
  assign rec_flush = rec_cause | (rec_state == REC_DRAIN);
  assign rec_replan = rec_state == REC_REPLAN;
  assign rec_hold = rec_flush | rec_replan;
  assign ls_mismatch = cmp_mismatch & (rec_state != REC_DRAIN);
  assign rd_par_err = rec_par & (rec_state != REC_DRAIN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_state <= REC_IDLE;
      rec_quiet <= {REC_QUIET_W{1'b0}};
    end else if (eng_clear) begin
      rec_state <= REC_IDLE;
      rec_quiet <= {REC_QUIET_W{1'b0}};
    end else begin
      if (cmp_mismatch) begin
        rec_quiet <= {REC_QUIET_W{1'b0}};
      end else if (rec_quiet != REC_QUIET) begin
        rec_quiet <= rec_quiet + 1'b1;
      end

      case (rec_state)
        REC_IDLE: begin
          if (rec_cause) begin
            rec_state <= REC_DRAIN;
          end
        end
        REC_DRAIN: begin
          if (!rec_cause && rec_drained) begin
            rec_state <= REC_REPLAN;
          end
        end
        REC_REPLAN: begin
          if (rec_cause) begin
            rec_state <= REC_DRAIN;
          end else if (!lost_kv && !lost_q && !sum_plan_valid) begin
            rec_state <= REC_IDLE;
          end
        end
        default: begin
          rec_state <= REC_IDLE;
        end
      endcase
    end
  end

  // Descriptor bursts carry no fill
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_desc <= {IDS{1'b0}};
      dsc_in_flight <= 1'b0;
    end else if (eng_clear) begin
      id_desc <= {IDS{1'b0}};
      dsc_in_flight <= 1'b0;
    end else begin
      if (ar_free & ar_issue & ~ar_chain_in) begin
        id_desc[ar_new_id] <= ar_pick_dsc;
      end
      if (ar_free & ar_pick_dsc) begin
        dsc_in_flight <= 1'b1;
      end else if (burst_done & burst_done_desc) begin
        dsc_in_flight <= 1'b0;
      end
    end
  end

  assign rd_idle =
      ~|tbl_valid & ~|id_busy & ~m_axi_arvalid & ~r_valid & ~dw_pending & ~dsc_fifo_valid &
      ~kv_busy & ~q_busy & kv_req_idle & q_req_idle & (rec_state == REC_IDLE);

endmodule
