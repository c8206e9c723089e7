// Request side of the read DMA: the job configuration, the K/V and Q planner
// streams, the descriptor queue, the read IDs and the address arbiter that
// drives AR. Every burst it issues hands its tracker fields to both
// unpackers in the cycle of issue.
module rzf_rdma_issue #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    job_desc,
    job_start,
    halt,
    rec_flush,
    rec_stop,
    cfg_ok,
    cfg_chunks,
    cfg_group_log,
    cfg_q_byte,
    cfg_k_byte,
    cfg_v_byte,
    kv_plan_valid,
    kv_plan_ready,
    kv_plan_data,
    q_plan_valid,
    q_plan_ready,
    q_plan_data,
    kv_plan_take,
    q_plan_take,
    fill_stale,
    fill_drop,
    kv_oldest,
    kv_setup_done,
    kv_setup_rows,
    kv_setup_fill,
    q_setup_done,
    q_setup_rows,
    q_setup_fill,
    kv_planned,
    q_planned,
    kv_head_fill,
    q_head_fill,
    cmp_mismatch,
    dsc_req_valid,
    dsc_req_ready,
    dsc_req_addr,
    m_axi_arvalid,
    m_axi_arready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arcache,
    m_axi_arprot,
    ar_pick_kv,
    ar_pick_q,
    init_valid,
    init_id,
    init_chain_only,
    init_addr,
    init_desc,
    init_fill,
    init_kind,
    init_pos,
    init_unit,
    init_upr,
    init_full,
    init_tail,
    init_dest,
    init_dest_row,
    init_row_pitch,
    init_unit_pitch,
    init_rows,
    init_qrow,
    fill_issue,
    burst_done,
    burst_done_id,
    burst_done_desc,
    id_busy,
    id_chain_ready,
    id_desc,
    idle,
    ls_selftest,
    ls_inject_cmp,
    ls_inject_shadow,
    ls_inject_end
);
  // Shared sizes and layouts, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FILLS = 8;
  localparam FILL_W = 3;
  localparam DEST_W = 11;
  localparam ROWS_W = 8;
  localparam STRIDE_W = 32;
  localparam TILE_W = 28;
  localparam BLOCK_W = 32;
  localparam IDS = RZF_AXI_RD_IDS;
  localparam DSC_DEPTH = 2;
  localparam CFG_SETTLE = 2;
  localparam PLAN_IN_W = FILL_W + RZF_HEAD_W + BLOCK_W + TILE_W;
  localparam [2:0] AR_SIZE_64 = 3'd6;
  localparam [1:0] AR_BURST_INCR = 2'b01;
  localparam [3:0] AR_CACHE = 4'b0011;
  localparam [2:0] AR_PROT = 3'b000;
  localparam [RZF_AXI_LEN_W-1:0] DSC_LEN = 8'd1;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  // Only the fields the read DMA needs are decoded
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RZF_DESC_W-1:0] job_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire job_start;
  input wire halt;
  input wire rec_flush;
  input wire rec_stop;
  output reg cfg_ok;
  output wire [3:0] cfg_chunks;
  output reg [1:0] cfg_group_log;
  output reg cfg_q_byte;
  output reg cfg_k_byte;
  output reg cfg_v_byte;
  input wire kv_plan_valid;
  output wire kv_plan_ready;
  input wire [PLAN_IN_W-1:0] kv_plan_data;
  input wire q_plan_valid;
  output wire q_plan_ready;
  input wire [PLAN_IN_W-1:0] q_plan_data;
  output wire kv_plan_take;
  output wire q_plan_take;
  input wire [FILLS-1:0] fill_stale;
  input wire [FILLS-1:0] fill_drop;
  input wire kv_oldest;
  output wire kv_setup_done;
  output wire [ROWS_W-1:0] kv_setup_rows;
  output wire [FILL_W-1:0] kv_setup_fill;
  output wire q_setup_done;
  output wire [ROWS_W-1:0] q_setup_rows;
  output wire [FILL_W-1:0] q_setup_fill;
  output wire kv_planned;
  output wire q_planned;
  output wire [FILL_W-1:0] kv_head_fill;
  output wire [FILL_W-1:0] q_head_fill;
  output wire cmp_mismatch;
  input wire dsc_req_valid;
  output wire dsc_req_ready;
  input wire [RZF_ADDR_W-1:0] dsc_req_addr;
  output reg m_axi_arvalid;
  input wire m_axi_arready;
  output reg [RZF_AXI_ID_W-1:0] m_axi_arid;
  output reg [RZF_ADDR_W-1:0] m_axi_araddr;
  output reg [RZF_AXI_LEN_W-1:0] m_axi_arlen;
  output wire [2:0] m_axi_arsize;
  output wire [1:0] m_axi_arburst;
  output wire [3:0] m_axi_arcache;
  output wire [2:0] m_axi_arprot;
  output wire ar_pick_kv;
  output wire ar_pick_q;
  output wire init_valid;
  output wire [RZF_AXI_ID_W-1:0] init_id;
  output wire init_chain_only;
  output wire [RZF_ADDR_W-1:0] init_addr;
  output wire init_desc;
  output wire [FILL_W-1:0] init_fill;
  output wire [1:0] init_kind;
  output wire [2:0] init_pos;
  output wire [2:0] init_unit;
  output wire [3:0] init_upr;
  output wire [2:0] init_full;
  output wire [2:0] init_tail;
  output wire [DEST_W-1:0] init_dest;
  output wire [DEST_W-1:0] init_dest_row;
  output wire [3:0] init_row_pitch;
  output wire [1:0] init_unit_pitch;
  output wire [ROWS_W-1:0] init_rows;
  output wire [RZF_BROW_W-1:0] init_qrow;
  output wire fill_issue;
  input wire burst_done;
  input wire [RZF_AXI_ID_W-1:0] burst_done_id;
  output wire burst_done_desc;
  output reg [IDS-1:0] id_busy;
  output reg [IDS-1:0] id_chain_ready;
  output reg [IDS-1:0] id_desc;
  output wire idle;
  input wire ls_selftest;
  input wire ls_inject_cmp;
  input wire ls_inject_shadow;
  input wire ls_inject_end;

  // Job configuration, taken at job start
  reg [CFG_SETTLE-1:0] cfg_wait;
  reg [RZF_D_W-1:0] cfg_d;
  reg cfg_bias;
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

  // Planner pairs and their request queues. Every request and every end
  // of a fill reaches the address arbiter from the compared stream, and
  // only while the comparators report no mismatch.

  reg [RZF_AXI_ID_W-1:0] ar_new_id;
  wire kv_plan_in_ready;
  wire q_plan_in_ready;

  wire cmp_drop;

  // K/V stream
  wire kv_busy;
  wire kv_head_valid;
  wire kv_head_end;
  wire kv_head_chain_drop;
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
      .drop                (cmp_drop),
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
      .ls_inject_shadow    (ls_inject_shadow),
      .ls_inject_end       (ls_inject_end)
  );

  // Q stream
  wire q_busy;
  wire q_head_valid;
  wire q_head_end;
  wire q_head_chain_drop;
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
      .drop                (cmp_drop),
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
      .ls_inject_shadow    (ls_inject_shadow),
      .ls_inject_end       (ls_inject_end)
  );

  assign kv_plan_ready = kv_plan_in_ready & ~rec_flush;
  assign q_plan_ready = q_plan_in_ready & ~rec_flush;
  assign cmp_mismatch = kv_ls_mismatch | q_ls_mismatch;

  // Once stopped, a mismatch no longer drops the compared entries, so the
  // end markers of the halted fills still reach the fill table. The halt
  // keeps every burst from AR.
  assign cmp_drop = cmp_mismatch & ~rec_stop;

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
  assign ar_pick_kv = kv_can & (kv_oldest | ~dsc_can);
  wire ar_pick_dsc = dsc_can & ~(kv_can & kv_oldest);
  assign ar_pick_q = q_can & ~ar_pick_kv & ~ar_pick_dsc;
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
  assign kv_planned = kv_end_pop;
  assign q_planned = q_end_pop;
  wire kv_chain_drop = kv_chain_open & ((kv_end_pop & kv_head_chain_drop) |
      (kv_discard & kv_br_chain_in));
  wire q_chain_drop = q_chain_open & ((q_end_pop & q_head_chain_drop) |
      (q_discard & q_br_chain_in));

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

  assign m_axi_arsize = AR_SIZE_64;
  assign m_axi_arburst = AR_BURST_INCR;
  assign m_axi_arcache = AR_CACHE;
  assign m_axi_arprot = AR_PROT;


  // Tracker fields of the burst being issued, for both unpackers
  assign init_valid = ar_free & ar_issue;
  assign init_addr = ar_pick_kv ? kv_br_addr : ar_pick_q ? q_br_addr : dsc_fifo_addr;
  assign init_fill = ar_pick_kv ? kv_br_fill : q_br_fill;
  assign init_kind = ar_pick_kv ? kv_br_kind : q_br_kind;
  assign init_pos = ar_pick_kv ? kv_br_pos : q_br_pos;
  assign init_unit = ar_pick_kv ? kv_br_unit : q_br_unit;
  assign init_upr = ar_pick_kv ? kv_br_upr : q_br_upr;
  assign init_full = ar_pick_kv ? kv_br_full : q_br_full;
  assign init_tail = ar_pick_kv ? kv_br_tail : q_br_tail;
  assign init_dest = ar_pick_kv ? kv_br_dest : q_br_dest;
  assign init_dest_row = ar_pick_kv ? kv_br_dest_row : q_br_dest_row;
  assign init_row_pitch = ar_pick_kv ? kv_br_row_pitch : q_br_row_pitch;
  assign init_unit_pitch = ar_pick_kv ? kv_br_unit_pitch : q_br_unit_pitch;
  assign init_rows = ar_pick_kv ? kv_br_rows : q_br_rows;
  assign init_qrow = ar_pick_kv ? kv_br_qrow : q_br_qrow;

  // Read IDs. An ID is busy while a burst is in flight on it or a stream's
  // open chain holds it. We keep the two apart so that a chain can be given
  // up in any cycle, the one in which its burst ends included.
  reg [IDS-1:0] id_flight;
  reg [IDS-1:0] id_hold;
  reg [IDS-1:0] id_issue;
  reg [IDS-1:0] id_done;

  always @(*) begin
    id_hold = {IDS{1'b0}};
    if (kv_chain_open) begin
      id_hold[kv_br_chain_id] = 1'b1;
    end
    if (q_chain_open) begin
      id_hold[q_br_chain_id] = 1'b1;
    end
  end

  always @(*) begin
    id_issue = {IDS{1'b0}};
    id_done  = {IDS{1'b0}};
    if (ar_free & ar_issue) begin
      id_issue[ar_new_id] = 1'b1;
    end
    if (burst_done) begin
      id_done[burst_done_id] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_flight <= {IDS{1'b0}};
    end else if (eng_clear) begin
      id_flight <= {IDS{1'b0}};
    end else begin
      id_flight <= (id_flight & ~id_done) | id_issue;
    end
  end

  always @(*) begin
    id_busy = id_flight | id_hold;
    id_chain_ready = id_hold & ~id_flight;
  end

  assign fill_issue = ar_free & (ar_pick_kv | ar_pick_q);
  assign burst_done_desc = id_desc[burst_done_id];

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

  assign idle = ~|id_busy & ~m_axi_arvalid & ~dsc_fifo_valid & ~kv_busy & ~q_busy & kv_req_idle &
      q_req_idle;

  assign cfg_chunks = cfg_d[7:4];
  assign init_id = ar_new_id;
  assign init_chain_only = ar_chain_in;
  assign init_desc = ar_pick_dsc;


endmodule
