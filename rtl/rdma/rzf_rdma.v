// Read DMA. Fills from the sequencer enter a table of eight entries and a
// planner per stream (K/V tiles, Q blocks) turns each into AXI bursts. The
// address arbiter serves the K/V fill the sequencer waits for, descriptor
// fetches, further K/V fills and Q fills, in that order, on 16 IDs with one
// burst each. Read data of any ID is cut into scratchpad units by the
// unpacker, converted from E4M3 where the tensor is E4M3, written through
// one output register, and the finisher closes every fill with its zero
// rows, tile words and fill_done. A second unpacker feeds the tile sums from
// a register of its own at the port. A fill whose buffer epoch moves on is
// planned no further, its beats are dropped, and a write already in the
// output register is withdrawn. With the safety layer each planner runs as a
// lockstep pair whose bursts reach AR only once compared, and a pair
// mismatch, a tracker parity error or a difference between the two R
// registers abandons every fill in progress and plans it again.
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
    dw_tag_buf,
    dw_tag_addr,
    rd_err,
    rd_err_addr,
    rd_sum_refetch,
    rd_sum_refetch_slot,
    rd_sum_fatal,
    rd_par_err,
    rd_rec_fatal,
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
  localparam TILE_W = 28;
  localparam BLOCK_W = 32;
  localparam IDS = RZF_AXI_RD_IDS;
  localparam PLAN_IN_W = FILL_W + RZF_HEAD_W + BLOCK_W + TILE_W;
  localparam R_W = RZF_AXI_ID_W + RZF_AXI_DATA_W + 2 + 1;
  localparam PAIR_W = 2 * RZF_WORD_W;
  localparam [1:0] FILL_KIND_KV = 2'd1;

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
  output wire [RZF_REGION_W-1:0] dw_region;
  output wire [RZF_SLOT_W-1:0] dw_buf;
  output wire [DEST_W-1:0] dw_addr;
  output wire [2*RZF_WORD_W-1:0] dw_data;
  output wire [RZF_SLOT_W-1:0] dw_tag_buf;
  output wire [DEST_W-1:0] dw_tag_addr;
  output wire rd_err;
  output wire [RZF_ADDR_W-1:0] rd_err_addr;
  output wire rd_sum_refetch;
  output wire [RZF_KV_SLOTS-1:0] rd_sum_refetch_slot;
  output wire rd_sum_fatal;
  output wire rd_par_err;
  output wire rd_rec_fatal;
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

  // Request side
  wire cfg_ok;
  wire [3:0] cfg_chunks;
  wire [1:0] cfg_group_log;
  wire cfg_q_byte;
  wire cfg_k_byte;
  wire cfg_v_byte;
  wire rec_flush;
  wire rec_replan;
  wire rec_start;
  wire rec_count;
  wire rec_real;
  wire rec_hold;
  wire rec_idle;
  wire rec_limit;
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
  wire q_plan_valid;
  wire q_plan_ready;
  wire [PLAN_IN_W-1:0] q_plan_data;
  // Seen by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire kv_plan_take;
  wire q_plan_take;
  wire [IDS-1:0] id_chain_ready;
  wire ar_pick_kv;
  wire ar_pick_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire kv_setup_done;
  wire [ROWS_W-1:0] kv_setup_rows;
  wire [FILL_W-1:0] kv_setup_fill;
  wire q_setup_done;
  wire [ROWS_W-1:0] q_setup_rows;
  wire [FILL_W-1:0] q_setup_fill;
  wire kv_planned;
  wire q_planned;
  wire [FILL_W-1:0] kv_head_fill;
  wire [FILL_W-1:0] q_head_fill;
  wire init_valid;
  wire [RZF_AXI_ID_W-1:0] init_id;
  wire init_chain_only;
  wire [RZF_ADDR_W-1:0] init_addr;
  wire init_desc;
  wire [FILL_W-1:0] init_fill;
  wire [1:0] init_kind;
  wire [2:0] init_pos;
  wire [2:0] init_unit;
  wire [3:0] init_upr;
  wire [2:0] init_full;
  wire [2:0] init_tail;
  wire [DEST_W-1:0] init_dest;
  wire [DEST_W-1:0] init_dest_row;
  wire [3:0] init_row_pitch;
  wire [1:0] init_unit_pitch;
  wire [ROWS_W-1:0] init_rows;
  wire [RZF_BROW_W-1:0] init_qrow;
  wire fill_issue;
  wire burst_done_desc;
  wire [IDS-1:0] id_busy;
  wire [IDS-1:0] id_desc;
  wire issue_idle;

  // Response side
  wire r_busy;
  wire r_split_err;
  // Unused without the tile sums
  /* verilator lint_off UNUSEDSIGNAL */
  wire r_sum_valid;
  wire [R_W-1:0] r_sum_data;
  wire [IDS-1:0] r_sum_id_hot;
  wire r_sum_hot_push;
  wire [IDS-1:0] r_sum_hot_in;
  wire r_sum_hot_pop;
  /* verilator lint_on UNUSEDSIGNAL */
  wire unit_valid;
  wire unit_ready;
  wire [FILL_W-1:0] unit_fill;
  wire [1:0] unit_kind;
  wire [DEST_W-1:0] unit_dest;
  wire [PAIR_W-1:0] unit_data;
  wire [RZF_BROW_W-1:0] unit_qrow;
  wire unit_nonfinite;
  wire burst_done;
  wire [RZF_AXI_ID_W-1:0] burst_done_id;
  wire [FILL_W-1:0] burst_done_fill;
  wire unpack_par_err;

  // Stop after a read error until the next job, from the cycle of rd_err on
  reg err_stop;
  reg rec_stop;
  wire halt = rd_err | err_stop | rec_stop | job_abort | ~job_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_stop <= 1'b0;
    end else if (eng_clear | job_start) begin
      err_stop <= 1'b0;
    end else if (rd_err) begin
      err_stop <= 1'b1;
    end
  end

  // Stop after rd_rec_fatal until eng_clear. A stuck pair fault would
  // otherwise mismatch on every replan of the drain, so we halt as on an
  // abort and ignore the comparators and the tracker and split checks. The
  // stop ends only once the clear has reached the shadows and their
  // comparison, because a shadow can be out of step when the clear comes.
  wire stop_clear;

  rzf_ls_delay #(
      .WIDTH(1),
      .DEPTH(RZF_LS_DELAY + RZF_LS_CMP_LAT)
  ) u_stop_clear (
      .clk      (clk),
      .rst_n    (rst_n),
      .delay_in (eng_clear),
      .delay_out(stop_clear)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_stop <= 1'b0;
    end else if (stop_clear) begin
      rec_stop <= 1'b0;
    end else if (rd_rec_fatal) begin
      rec_stop <= 1'b1;
    end
  end

  // Self-test walk of the planner comparators, which ignore further pulses
  // while it runs
  localparam WALK_W = 8;
  localparam [WALK_W-1:0] WALK_LAST = RZF_LS_ST_CYCLES - 1;
  reg [WALK_W-1:0] walk_left;
  wire walk_live = walk_left != {WALK_W{1'b0}};
  wire walk_start = ls_selftest & ~walk_live & (RZF_HAS_SAFETY != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_left <= {WALK_W{1'b0}};
    end else if (walk_start) begin
      walk_left <= WALK_LAST;
    end else if (walk_live) begin
      walk_left <= walk_left - 1'b1;
    end
  end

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

  rzf_rdma_issue #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .eng_clear(eng_clear),
      .job_desc(job_desc),
      .job_start(job_start),
      .halt(halt),
      .rec_flush(rec_flush),
      .rec_stop(rec_stop),
      .cfg_ok(cfg_ok),
      .cfg_chunks(cfg_chunks),
      .cfg_group_log(cfg_group_log),
      .cfg_q_byte(cfg_q_byte),
      .cfg_k_byte(cfg_k_byte),
      .cfg_v_byte(cfg_v_byte),
      .kv_plan_valid(kv_plan_valid),
      .kv_plan_ready(kv_plan_ready),
      .kv_plan_data(kv_plan_data),
      .q_plan_valid(q_plan_valid),
      .q_plan_ready(q_plan_ready),
      .q_plan_data(q_plan_data),
      .kv_plan_take(kv_plan_take),
      .q_plan_take(q_plan_take),
      .fill_stale(fill_stale),
      .fill_drop(fill_drop),
      .kv_oldest(kv_oldest),
      .kv_setup_done(kv_setup_done),
      .kv_setup_rows(kv_setup_rows),
      .kv_setup_fill(kv_setup_fill),
      .q_setup_done(q_setup_done),
      .q_setup_rows(q_setup_rows),
      .q_setup_fill(q_setup_fill),
      .kv_planned(kv_planned),
      .q_planned(q_planned),
      .kv_head_fill(kv_head_fill),
      .q_head_fill(q_head_fill),
      .cmp_mismatch(cmp_mismatch),
      .dsc_req_valid(dsc_req_valid),
      .dsc_req_ready(dsc_req_ready),
      .dsc_req_addr(dsc_req_addr),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .ar_pick_kv(ar_pick_kv),
      .ar_pick_q(ar_pick_q),
      .init_valid(init_valid),
      .init_id(init_id),
      .init_chain_only(init_chain_only),
      .init_addr(init_addr),
      .init_desc(init_desc),
      .init_fill(init_fill),
      .init_kind(init_kind),
      .init_pos(init_pos),
      .init_unit(init_unit),
      .init_upr(init_upr),
      .init_full(init_full),
      .init_tail(init_tail),
      .init_dest(init_dest),
      .init_dest_row(init_dest_row),
      .init_row_pitch(init_row_pitch),
      .init_unit_pitch(init_unit_pitch),
      .init_rows(init_rows),
      .init_qrow(init_qrow),
      .fill_issue(fill_issue),
      .burst_done(burst_done),
      .burst_done_id(burst_done_id),
      .burst_done_desc(burst_done_desc),
      .id_busy(id_busy),
      .id_chain_ready(id_chain_ready),
      .id_desc(id_desc),
      .idle(issue_idle),
      .ls_selftest(ls_selftest),
      .ls_inject_cmp(ls_inject_cmp),
      .ls_inject_shadow(ls_inject_shadow),
      .ls_inject_end(eng_clear | rec_real)
  );

  rzf_rdma_rdata #(
      .RZF_HAS_FP8   (RZF_HAS_FP8),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_rdata (
      .clk(clk),
      .rst_n(rst_n),
      .eng_clear(eng_clear),
      .cfg_q_byte(cfg_q_byte),
      .cfg_k_byte(cfg_k_byte),
      .cfg_v_byte(cfg_v_byte),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .r_busy(r_busy),
      .sum_valid(r_sum_valid),
      .sum_data(r_sum_data),
      .sum_id_hot(r_sum_id_hot),
      .sum_hot_push(r_sum_hot_push),
      .sum_hot_in(r_sum_hot_in),
      .sum_hot_pop(r_sum_hot_pop),
      .split_err(r_split_err),
      .init_valid(init_valid),
      .init_id(init_id),
      .init_chain_only(init_chain_only),
      .init_addr(init_addr),
      .init_desc(init_desc),
      .init_fill(init_fill),
      .init_kind(init_kind),
      .init_pos(init_pos),
      .init_unit(init_unit),
      .init_upr(init_upr),
      .init_full(init_full),
      .init_tail(init_tail),
      .init_dest(init_dest),
      .init_dest_row(init_dest_row),
      .init_row_pitch(init_row_pitch),
      .init_unit_pitch(init_unit_pitch),
      .init_rows(init_rows),
      .init_qrow(init_qrow),
      .fill_drop(fill_drop),
      .unit_valid(unit_valid),
      .unit_ready(unit_ready),
      .unit_fill(unit_fill),
      .unit_kind(unit_kind),
      .unit_dest(unit_dest),
      .unit_data(unit_data),
      .unit_qrow(unit_qrow),
      .unit_nonfinite(unit_nonfinite),
      .burst_done(burst_done),
      .burst_done_id(burst_done_id),
      .burst_done_fill(burst_done_fill),
      .rd_err(rd_err),
      .rd_err_addr(rd_err_addr),
      .dsc_rsp(dsc_rsp),
      .dsc_rsp_data(dsc_rsp_data),
      .dsc_rsp_last(dsc_rsp_last),
      .dsc_rsp_err(dsc_rsp_err),
      .par_err(unpack_par_err)
  );

  // Tile sums, on a branch of their own from the port on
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
  wire [RZF_SLOT_W-1:0] fin_refetch_buf;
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
          .in_valid       (r_sum_valid),
          .in_id          (r_sum_data[R_W-1-:RZF_AXI_ID_W]),
          .in_id_hot      (r_sum_id_hot),
          .hot_push       (r_sum_hot_push),
          .hot_in         (r_sum_hot_in),
          .hot_pop        (r_sum_hot_pop),
          .in_data        (r_sum_data[RZF_AXI_DATA_W-1:0]),
          .in_resp        (r_sum_data[RZF_AXI_DATA_W+1+:2]),
          .in_last        (r_sum_data[RZF_AXI_DATA_W]),
          .init_valid     (init_valid),
          .init_id        (init_id),
          .init_chain_only(init_chain_only),
          .init_desc      (init_desc),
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
  assign kv_plan_valid = sum_plan_valid | (kv_fifo_valid & sum_set_free);
  assign kv_plan_data = sum_plan_valid ? sum_plan_data : kv_fifo_data;
  assign kv_fifo_ready = kv_plan_ready & ~sum_plan_valid & sum_set_free;
  assign sum_plan_take = kv_plan_ready & sum_plan_valid;
  assign rd_sum_refetch = fin_refetch;
  assign rd_sum_refetch_slot = {{(RZF_KV_SLOTS - 1) {1'b0}}, fin_refetch} << fin_refetch_buf;

  wire lost_q_go = rec_replan & lost_q;
  assign q_plan_valid = lost_q_go | q_fifo_valid;
  assign q_plan_data = lost_q_go ? {lost_q_fill, lost_q_kv_head, lost_q_block, lost_q_tile} :
      q_fifo_data;
  assign q_fifo_ready = q_plan_ready & ~lost_q_go;
  wire q_replan = lost_q_go & q_plan_ready;

  wire kv_replan = rec_replan & lost_kv & ~sum_plan_valid & ~fin_refetch;
  assign tbl_refetch = fin_refetch | kv_replan;
  assign tbl_refetch_fill = fin_refetch ? fin_refetch_fill : lost_kv_fill;

  // Finisher and scratchpad write register
  wire fin_req_ready;
  wire [EPOCH_W-1:0] unit_epoch;
  wire dw_pending;
  // Seen by the bound checkers only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FILL_W-1:0] dw_fill;
  wire [EPOCH_W-1:0] dw_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fin_take = finish_any & fin_req_ready;
  wire unit_take = unit_valid & unit_ready;

  rzf_rdma_write #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_write (
      .clk(clk),
      .rst_n(rst_n),
      .eng_clear(eng_clear),
      .cfg_chunks(cfg_chunks),
      .cfg_group_log(cfg_group_log),
      .finish_any(finish_any),
      .fin_req_ready(fin_req_ready),
      .finish_fill(finish_fill),
      .finish_kv(finish_kv),
      .finish_buf(finish_buf),
      .finish_epoch(finish_epoch),
      .finish_rows(finish_rows),
      .finish_nonfinite(finish_nonfinite),
      .fill_drop(fill_drop),
      .sum_busy(sum_busy),
      .sum_pair(sum_pair),
      .sum_data(sum_data),
      .sum_mismatch(sum_mismatch),
      .sum_ready(sum_ready),
      .fin_refetch(fin_refetch),
      .fin_refetch_fill(fin_refetch_fill),
      .fin_refetch_buf(fin_refetch_buf),
      .unit_valid(unit_valid),
      .unit_ready(unit_ready),
      .unit_fill(unit_fill),
      .unit_kind(unit_kind),
      .unit_buf(unit_buf),
      .unit_epoch(unit_epoch),
      .unit_dest(unit_dest),
      .unit_data(unit_data),
      .buf_epoch_q(buf_epoch_q),
      .buf_epoch_kv(buf_epoch_kv),
      .dw_valid(dw_valid),
      .dw_ready(dw_ready),
      .dw_region(dw_region),
      .dw_buf(dw_buf),
      .dw_addr(dw_addr),
      .dw_data(dw_data),
      .dw_tag_buf(dw_tag_buf),
      .dw_tag_addr(dw_tag_addr),
      .dw_pending(dw_pending),
      .dw_fill(dw_fill),
      .dw_epoch(dw_epoch),
      .fill_done(fill_done),
      .fill_done_kind(fill_done_kind),
      .fill_done_buf(fill_done_buf),
      .fill_done_epoch(fill_done_epoch),
      .fill_done_nonfinite(fill_done_nonfinite),
      .fin_done_fill(fin_done_fill)
  );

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
      .issue           (fill_issue),
      .issue_fill      (init_fill),
      .burst_done      (burst_done & ~burst_done_desc),
      .burst_done_fill (burst_done_fill),
      .finish_take     (fin_take),
      .refetch         (tbl_refetch),
      .refetch_fill    (tbl_refetch_fill),
      .sum_refetch     (fin_refetch),
      .sum_fatal       (rd_sum_fatal),
      .abandon         (rec_start),
      .abandon_count   (rec_count),
      .rec_limit       (rec_limit),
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

  // Recovery from a planner mismatch, a tracker parity error or a split
  // difference
  rzf_rdma_rec u_rec (
      .clk(clk),
      .rst_n(rst_n),
      .eng_clear(eng_clear),
      .cmp_mismatch(cmp_mismatch & ~rec_stop),
      .par_err((unpack_par_err | sum_par_err | r_split_err) & ~rec_stop),
      .walk_start(walk_start & ~rec_stop),
      .walk_live(walk_live),
      .fill_limit(rec_limit),
      .fill_ids_busy(|(id_busy & ~id_desc)),
      .sum_idle(sum_idle),
      .fin_req_ready(fin_req_ready),
      .lost_kv(lost_kv),
      .lost_q(lost_q),
      .sum_plan_valid(sum_plan_valid),
      .rec_start(rec_start),
      .rec_count(rec_count),
      .rec_real(rec_real),
      .rec_flush(rec_flush),
      .rec_replan(rec_replan),
      .rec_hold(rec_hold),
      .rec_idle(rec_idle),
      .ls_mismatch(ls_mismatch),
      .rd_par_err(rd_par_err),
      .rec_fatal(rd_rec_fatal)
  );

  // A fill taken now reaches the request queues only in the next cycle, and
  // eng_clear does not empty them, so the take itself keeps us busy
  assign rd_idle = ~fill_take & ~|tbl_valid & issue_idle & ~r_busy & ~dw_pending & rec_idle;

endmodule
