// Ruzizi-FA top level. Every unit is connected by name over the unit
// interfaces, and all of them run on the reset released by the two-flop
// synchronizer. The replay unit sits on the slice and tile-command channels
// between the sequencer and the arrays, and the fault manager collects every
// check, lockstep and memory error and runs the rollback.
module rzf_top #(
    parameter RZF_HAS_FP8 = 1,
    parameter RZF_HAS_BIAS = 1,
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_bresp,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_rvalid,
    s_axil_rready,
    s_axil_rdata,
    s_axil_rresp,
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
    m_axi_rlast,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp,
    irq,
    fc_event_valid,
    fc_event_class,
    fc_fatal_p,
    fc_fatal_n
);
  // Shared constants, each module uses a few of them
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_regs.vh"
  `include "rzf_status.vh"
  `include "rzf_prim.vh"
  `include "rzf_seq.vh"
  `include "rzf_commit.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Inter-unit widths without a shared name
  localparam IDX_W = RZF_RING_IDX_W;
  localparam LOG2_W = 4;
  localparam ROWS_W = 5;
  localparam BEAT_W = 3;
  localparam MASKED_INC_W = 5;
  localparam DW_ADDR_W = 11;
  localparam DW_DATA_W = 2 * RZF_WORD_W;
  localparam ML_W = 2 * RZF_FP32_W;
  localparam SC_W = RZF_TILE_KEYS * RZF_FP32_W;
  localparam P_W = RZF_TILE_KEYS * RZF_P16_W;
  localparam BIAS_W = RZF_TILE_KEYS * RZF_BF16_W;
  localparam ERR_COUNT_W = 6;
  localparam ERR_ADDR_W = 16;
  localparam INJ_MASK_W = 32;
  localparam [RZF_LS_PAIRS-1:0] LS_BUILT = {RZF_LS_PAIRS{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [RZF_AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [RZF_AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [RZF_AXIL_DATA_W/8-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [RZF_AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [RZF_AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire m_axi_arvalid;
  input wire m_axi_arready;
  output wire [RZF_AXI_ID_W-1:0] m_axi_arid;
  output wire [RZF_ADDR_W-1:0] m_axi_araddr;
  output wire [RZF_AXI_LEN_W-1:0] m_axi_arlen;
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
  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [RZF_AXI_ID_W-1:0] m_axi_awid;
  output wire [RZF_ADDR_W-1:0] m_axi_awaddr;
  output wire [RZF_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [RZF_AXI_DATA_W-1:0] m_axi_wdata;
  output wire [RZF_AXI_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  input wire [RZF_AXI_ID_W-1:0] m_axi_bid;
  input wire [1:0] m_axi_bresp;
  output wire irq;
  output wire fc_event_valid;
  output wire [RZF_FCLASS_W-1:0] fc_event_class;
  output wire fc_fatal_p;
  output wire fc_fatal_n;

  // Reset
  wire rst_sync_n;

  // Register file and job queue
  wire reg_enable;
  wire reg_stop_on_error;
  wire reg_eng_reset;
  wire reg_resume;
  wire [RZF_ADDR_W-1:0] reg_ring_base;
  wire [LOG2_W-1:0] reg_ring_log2;
  wire reg_ring_size_wr;
  wire reg_tail_wr;
  wire [IDX_W-1:0] reg_tail_value;
  wire [IDX_W-1:0] jq_head;
  wire [IDX_W-1:0] jq_tail;
  wire jq_busy;
  wire jq_halted;
  wire jq_resetting;
  wire jq_queue_empty;
  wire jq_doorbell_err;
  wire jq_done;
  wire [RZF_DESC_WORD_W-1:0] jq_done_word0;
  wire jq_done_irq;
  wire jq_done_bus_err;
  wire [RZF_ADDR_W-1:0] jq_done_err_addr;
  wire jq_halt;
  wire jq_cleared;
  wire [RZF_FS_W-1:0] flt_status_set;
  wire [RZF_AXIL_DATA_W-1:0] reg_deadline_margin;
  wire [RZF_AXIL_DATA_W-1:0] reg_scrub_interval;
  wire [RZF_AXIL_DATA_W-1:0] reg_watchdog_limit;
  wire reg_selftest_run;
  wire [RZF_AXIL_DATA_W-1:0] reg_inj_ctrl;
  wire [RZF_AXIL_DATA_W-1:0] reg_inj_mask;
  wire [RZF_AXIL_DATA_W-1:0] reg_inj_addr;
  wire jq_ecc_corrected;
  wire jq_ecc_uncorrectable;
  wire [3:0] jq_ecc_word;
  wire jq_selftest;
  wire jq_st_mismatch;
  wire wr_redrain_fatal;
  wire [RZF_LS_ST_UNITS-1:0] flt_selftest_pass;
  wire [RZF_LS_ST_UNITS-1:0] flt_selftest_fail;

  // Fault manager
  wire flt_err_pending;
  wire flt_hold;
  wire flt_abort_done;
  wire flt_flush;
  wire flt_refetch;
  wire flt_refetch_kind;
  wire [RZF_SLOT_W-1:0] flt_refetch_buf;
  wire seq_refetch_done;
  wire flt_replay;
  wire rp_done;
  wire flt_fatal;
  wire flt_rollback;
  wire flt_corrected;
  wire flt_uncorrectable;
  wire [RZF_FS_W-1:0] flt_fault_status;
  wire [RZF_FS_W-1:0] flt_base_status;
  wire flt_event_valid;
  wire [RZF_FCLASS_W-1:0] flt_event_class;
  wire flt_fatal_event;
  wire [RZF_FCLASS_W-1:0] flt_fatal_class;
  wire [RZF_CAUSE_FATAL_UNIT_W-1:0] flt_fatal_unit;
  wire flt_corrected_inc;
  wire flt_recovered_inc;
  wire flt_refetched_inc;
  wire flt_ecc_log;
  wire [RZF_ECC_ADDR_REGION_W-1:0] flt_ecc_region;
  wire [RZF_ECC_ADDR_WORD_W-1:0] flt_ecc_word;
  wire flt_selftest_done;
  wire flt_inj_done;
  wire spad_inj_arm;
  wire [RZF_REGION_W-1:0] spad_inj_region;
  wire [ERR_ADDR_W-1:0] spad_inj_addr;
  wire [RZF_INJ_ADDR_GROUP_W-1:0] spad_inj_group;
  wire [INJ_MASK_W-1:0] spad_inj_mask;
  wire [RZF_LS_PAIRS-1:0] ls_mismatch;
  wire rd_sum_fatal;
  wire rd_rec_fatal;
  wire nrm_redrain_fatal;
  wire nrm_chk_redrain;
  wire reg_par_err;
  wire jq_par_err;
  wire jq_ctl_err;
  wire flt_restart;
  wire jq_restarted;
  wire flt_reload;
  wire flt_reload_drop_head;
  wire [RZF_Q_BUFS-1:0] flt_reload_drop_q;
  wire [RZF_KV_SLOTS-1:0] flt_reload_drop_kv;
  wire flt_fill_hold;
  wire seq_rld_ok;
  wire seq_fill_idle;
  wire [RZF_LS_PAIRS-1:0] ls_selftest;
  wire [RZF_LS_PAIRS-1:0] ls_inject_cmp;
  wire [RZF_LS_PAIRS-1:0] ls_inject_shadow;
  wire inj_chk_score;
  wire inj_chk_out;
  wire axi_activity;
  wire slc_fire;
  wire rd_sum_refetch;
  wire [RZF_KV_SLOTS-1:0] rd_sum_refetch_slot;
  wire rd_par_err;
  wire wr_redrain;
  wire wr_drain_taken;
  wire wr_held;
  wire spad_wr_refused;
  wire spad_wr_refused_par;
  // The bank and sub-block of a refusal are for checkers and the testbench
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RZF_O_BANK_W-1:0] spad_wr_refused_bank;
  wire [RZF_SUB_W-1:0] spad_wr_refused_sub;
  /* verilator lint_on UNUSEDSIGNAL */
  wire job_uncorrectable;
  wire job_timeout;

  // Job configuration
  wire [RZF_DESC_W-1:0] job_desc;
  wire job_active;
  wire job_start;
  wire job_abort;
  wire job_abort_due;
  wire eng_clear;
  wire seq_done;
  wire seq_idle;
  wire jq_seq_idle;
  wire rd_idle;
  wire wr_idle;

  // Descriptor fetch and completion
  wire dsc_req_valid;
  wire dsc_req_ready;
  wire [RZF_ADDR_W-1:0] dsc_req_addr;
  wire dsc_rsp_valid;
  wire [RZF_AXI_DATA_W-1:0] dsc_rsp_data;
  wire dsc_rsp_last;
  wire dsc_rsp_err;
  wire cpl_valid;
  wire cpl_ready;
  wire [RZF_ADDR_W-1:0] cpl_addr;
  wire [RZF_AXI_DATA_W-1:0] cpl_data;
  wire cpl_done;
  wire cpl_err;

  // Errors to the job queue
  wire rd_err;
  wire [RZF_ADDR_W-1:0] rd_err_addr;
  wire wr_err;
  wire [RZF_ADDR_W-1:0] wr_err_addr;
  wire spad_uncorrectable;
  wire cmt_timeout;
  wire nrm_nan;
  wire nrm_overflow;
  wire [MASKED_INC_W-1:0] nrm_masked;

  // Fills
  wire fill_valid;
  wire fill_ready;
  wire [SEQ_FILL_KIND_W-1:0] fill_kind;
  wire [SEQ_FILL_BUF_W-1:0] fill_buf;
  wire [RZF_HEAD_W-1:0] fill_kv_head;
  wire [RZF_POS_W-1:0] fill_block;
  wire [SEQ_FILL_TILE_W-1:0] fill_tile;
  wire [SEQ_EPOCH_W-1:0] fill_epoch;
  wire fill_done;
  wire [SEQ_FILL_KIND_W-1:0] fill_done_kind;
  wire [SEQ_FILL_BUF_W-1:0] fill_done_buf;
  wire [SEQ_EPOCH_W-1:0] fill_done_epoch;
  wire [SEQ_NONFINITE_W-1:0] fill_done_nonfinite;
  wire [RZF_Q_BUFS*SEQ_EPOCH_W-1:0] buf_epoch_q;
  wire [RZF_KV_SLOTS*SEQ_EPOCH_W-1:0] buf_epoch_kv;

  // Slices and tile commands from the sequencer, ahead of the replay unit
  wire seq_slc_valid;
  wire seq_slc_ready;
  wire [RZF_CMD_W-1:0] seq_slc_cmd;
  wire [CMT_ENTRY_W-1:0] seq_slc_entry;
  wire seq_slc_tile_end;
  wire seq_slc_block_end;
  wire seq_ktile_valid;
  wire seq_ktile_ready;
  wire [RZF_SLOT_W-1:0] seq_ktile_slot;
  wire seq_ktile_opset;
  wire seq_vtile_valid;
  wire seq_vtile_ready;
  wire [RZF_SLOT_W-1:0] seq_vtile_slot;
  wire seq_vtile_opset;

  // Slices, tile commands and completions as the arrays see them
  wire slc_valid;
  wire slc_ready;
  wire [RZF_CMD_W-1:0] slc_cmd;
  wire [CMT_ENTRY_W-1:0] slc_entry;
  wire slc_tile_end;
  wire slc_block_end;
  wire ktile_valid;
  wire ktile_ready;
  wire [RZF_SLOT_W-1:0] ktile_slot;
  wire ktile_opset;
  wire vtile_valid;
  wire vtile_ready;
  wire [RZF_SLOT_W-1:0] vtile_slot;
  wire vtile_opset;
  wire sc_valid;
  wire sc_ready;
  wire [RZF_ROW_W-1:0] sc_row;
  wire [SC_W-1:0] sc_data;
  wire [RZF_CMD_W-1:0] sc_cmd;
  wire [BIAS_W-1:0] sc_bias;
  wire p_valid;
  wire p_ready;
  wire [RZF_ROW_W-1:0] p_row;
  wire [P_W-1:0] p_data;
  wire [RZF_FP32_W-1:0] p_alpha;
  wire [RZF_CMD_W-1:0] p_cmd;
  wire [RZF_TILE_KEYS:0] p_par;
  wire p_wr_par;
  wire oa_done;
  wire [RZF_TAG_W-1:0] oa_done_tag;
  wire oa_done_fail;
  wire sa_chk_valid;
  wire [RZF_TAG_W-1:0] sa_chk_tag;
  wire sa_chk_fail;
  wire sa_busy;
  // Kept for the testbench's cycle accounting
  /* verilator lint_off UNUSEDSIGNAL */
  wire oa_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // Performance events
  wire perf_out_word;
  wire seq_stall_kv;
  wire seq_stall_q;
  wire seq_stall_bank;
  reg perf_stall_wr;

  // Commit reports used at the top
  wire cmt_uncorrectable;
  wire cmt_head_valid;
  wire [RZF_SLOT_W-1:0] cmt_head_slot;
  wire cmt_replay_valid;
  wire [RZF_CMD_W-1:0] cmt_replay_cmd;
  wire [CMT_ENTRY_W-1:0] cmt_replay_entry;
  wire cmt_replay_tile_end;
  wire cmt_replay_block_end;
  // Compared commits and releases, for the write guard and the fault manager
  wire cmt_cmp_valid;
  wire [RZF_SUB_W-1:0] cmt_cmp_sub;
  wire cmt_cmp_last;
  wire [RZF_O_BANK_W-1:0] cmt_cmp_wrbank;
  wire cmt_cmp_slot_release;
  wire cmt_cmp_bank_release;
  wire [RZF_O_BANK_W-1:0] cmt_cmp_bank;
  // The commit controller talks to the sequencer inside their lockstep pair;
  // the pair still drives the main copy's nets for the bound checkers
  /* verilator lint_off UNUSEDSIGNAL */
  wire cmt_valid;
  wire cmt_slot_release;
  wire [RZF_SUB_W-1:0] cmt_sub;
  wire [CMT_ENTRY_W-1:0] cmt_entry;
  wire cmt_last;
  wire [RZF_SLOT_W-1:0] cmt_slot;
  wire cmt_q_release;
  wire cmt_qbuf;
  wire cmt_bank_release;
  wire cmt_drain_room;
  wire cmt_drains_idle;
  wire cmt_halted;
  wire drn_block_last;
  wire [RZF_TAG_W-1:0] cmt_tag;
  wire [RZF_O_BANK_W-1:0] cmt_wrbank;
  wire [RZF_O_BANK_W-1:0] cmt_bank;
  wire cmt_rec_corrected;
  wire [SECDED_DATA_BITS-1:0] cmt_rec_data;
  wire cmt_head_qbuf;
  /* verilator lint_on UNUSEDSIGNAL */

  // Drains and output beats
  wire drn_valid;
  wire seq_drains_idle;
  wire drn_ready;
  wire [RZF_O_BANK_W-1:0] drn_bank;
  wire [RZF_SUB_W-1:0] drn_sub;
  wire [RZF_HEAD_W-1:0] drn_head;
  wire [RZF_POS_W-1:0] drn_row_pos;
  wire [ROWS_W-1:0] drn_rows;
  wire drn_empty;
  wire nw_valid;
  wire nw_ready;
  wire nw_drop;
  wire nw_kind;
  wire [RZF_HEAD_W-1:0] nw_head;
  wire [RZF_POS_W-1:0] nw_row;
  wire [BEAT_W-1:0] nw_beat;
  wire nw_last;
  wire nw_eod;
  wire [ROWS_W-1:0] nw_rows;
  wire [RZF_AXI_DATA_W-1:0] nw_data;
  wire wr_drain_done;

  // Scratchpad ports
  wire q_rd_en;
  wire q_rd_buf;
  wire [RZF_BANK_ADDR_W-1:0] q_rd_addr;
  wire q_rd_gnt;
  wire [RZF_Q_RD_W-1:0] q_rd_data;
  wire [RZF_Q_PAR_W-1:0] q_rd_par;
  wire k_rd_en;
  wire [RZF_SLOT_W-1:0] k_rd_slot;
  wire [RZF_SLOT_PAIR_W-1:0] k_rd_pair;
  wire k_rd_gnt;
  wire [RZF_KV_RD_W-1:0] k_rd_data;
  wire v_rd_en;
  wire [RZF_SLOT_W-1:0] v_rd_slot;
  wire [RZF_SLOT_PAIR_W-1:0] v_rd_pair;
  wire v_rd_gnt;
  wire [RZF_KV_RD_W-1:0] v_rd_data;
  wire o_rd_en;
  wire [RZF_O_BANK_W-1:0] o_rd_bank;
  wire [RZF_O_ADDR_W-1:0] o_rd_addr;
  wire o_rd_gnt;
  wire [RZF_O_WORD_W-1:0] o_rd_data;
  wire o_wr_en;
  wire [RZF_O_BANK_W-1:0] o_wr_bank;
  wire [RZF_O_ADDR_W-1:0] o_wr_addr;
  wire [RZF_O_WORD_W-1:0] o_wr_data;
  wire o_wr_par;
  wire n_rd_en;
  wire [RZF_O_BANK_W-1:0] n_rd_bank;
  wire [RZF_O_ADDR_W-1:0] n_rd_addr;
  wire n_rd_gnt;
  wire [RZF_O_WORD_W-1:0] n_rd_data;
  wire rs_rd_en;
  wire [RZF_O_BANK_W-1:0] rs_rd_copy;
  wire [RZF_BROW_W-1:0] rs_rd_row;
  wire rs_rd_gnt;
  wire [ML_W-1:0] rs_rd_ml;
  wire rs_wr_en;
  wire [RZF_O_BANK_W-1:0] rs_wr_copy;
  wire [RZF_BROW_W-1:0] rs_wr_row;
  wire [ML_W-1:0] rs_wr_ml;
  wire rs_wr_par;
  wire n_rs_en;
  wire [RZF_O_BANK_W-1:0] n_rs_copy;
  wire [RZF_BROW_W-1:0] n_rs_row;
  wire n_rs_gnt;
  wire [ML_W-1:0] n_rs_ml;
  wire [ML_W-1:0] n_rs_ca;
  wire dw_valid;
  wire dw_ready;
  wire [RZF_REGION_W-1:0] dw_region;
  wire [RZF_SLOT_W-1:0] dw_buf;
  wire [DW_ADDR_W-1:0] dw_addr;
  wire [DW_DATA_W-1:0] dw_data;
  wire [RZF_SLOT_W-1:0] dw_tag_buf;
  wire [DW_ADDR_W-1:0] dw_tag_addr;
  wire ca_rd_en;
  wire [RZF_O_BANK_W-1:0] ca_rd_copy;
  wire [RZF_BROW_W-1:0] ca_rd_row;
  wire ca_rd_gnt;
  wire [ML_W-1:0] ca_rd_data;
  wire ca_wr_en;
  wire [RZF_O_BANK_W-1:0] ca_wr_copy;
  wire [RZF_BROW_W-1:0] ca_wr_row;
  wire [ML_W-1:0] ca_wr_data;
  wire ca_wr_par;
  wire [ERR_COUNT_W-1:0] spad_err_single;
  wire spad_err_double;
  wire [RZF_REGION_W-1:0] spad_err_region;
  wire [ERR_ADDR_W-1:0] spad_err_addr;
  wire spad_inj_done;
  // The init sweep is seen by the units through their grants
  /* verilator lint_off UNUSEDSIGNAL */
  wire spad_init_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  rzf_reset_sync #(
      .STAGES(2)
  ) u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .sync_rst_n(rst_sync_n)
  );

  // Register file
  rzf_regs #(
      .RZF_HAS_FP8   (RZF_HAS_FP8),
      .RZF_HAS_BIAS  (RZF_HAS_BIAS),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .irq                (irq),
      .reg_enable         (reg_enable),
      .reg_stop_on_error  (reg_stop_on_error),
      .reg_eng_reset      (reg_eng_reset),
      .reg_resume         (reg_resume),
      .reg_ring_base      (reg_ring_base),
      .reg_ring_log2      (reg_ring_log2),
      .reg_ring_size_wr   (reg_ring_size_wr),
      .reg_tail_wr        (reg_tail_wr),
      .reg_tail_value     (reg_tail_value),
      .jq_head            (jq_head),
      .jq_tail            (jq_tail),
      .jq_busy            (jq_busy),
      .jq_halted          (jq_halted),
      .jq_resetting       (jq_resetting),
      .jq_queue_empty     (jq_queue_empty),
      .jq_doorbell_err    (jq_doorbell_err),
      .jq_done            (jq_done),
      .jq_done_word0      (jq_done_word0),
      .jq_done_irq        (jq_done_irq),
      .jq_done_bus_err    (jq_done_bus_err),
      .jq_done_err_addr   (jq_done_err_addr),
      .jq_halt            (jq_halt),
      .jq_cleared         (jq_cleared),
      .flt_status_set     (flt_status_set),
      .flt_event_valid    (flt_event_valid),
      .flt_event_class    (flt_event_class),
      .flt_fatal_event    (flt_fatal_event),
      .flt_fatal_class    (flt_fatal_class),
      .flt_fatal_unit     (flt_fatal_unit),
      .flt_corrected_inc  (flt_corrected_inc),
      .flt_recovered_inc  (flt_recovered_inc),
      .flt_refetched_inc  (flt_refetched_inc),
      .flt_ecc_log        (flt_ecc_log),
      .flt_ecc_region     (flt_ecc_region),
      .flt_ecc_word       (flt_ecc_word),
      .flt_selftest_done  (flt_selftest_done),
      .flt_selftest_pass  (flt_selftest_pass),
      .flt_selftest_fail  (flt_selftest_fail),
      .flt_inj_done       (flt_inj_done),
      .reg_watchdog_limit (reg_watchdog_limit),
      .reg_par_err        (reg_par_err),
      .reg_deadline_margin(reg_deadline_margin),
      .reg_scrub_interval (reg_scrub_interval),
      .reg_selftest_run   (reg_selftest_run),
      .reg_inj_ctrl       (reg_inj_ctrl),
      .reg_inj_mask       (reg_inj_mask),
      .reg_inj_addr       (reg_inj_addr),
      .perf_score         (sa_busy),
      .perf_out           (perf_out_word),
      .perf_stall_kv      (seq_stall_kv),
      .perf_stall_q       (seq_stall_q),
      .perf_stall_bank    (seq_stall_bank),
      .perf_stall_wr      (perf_stall_wr)
  );

  // Job queue
  rzf_jobq #(
      .RZF_HAS_FP8   (RZF_HAS_FP8),
      .RZF_HAS_BIAS  (RZF_HAS_BIAS),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_jobq (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .reg_enable          (reg_enable),
      .reg_stop_on_error   (reg_stop_on_error),
      .reg_eng_reset       (reg_eng_reset),
      .reg_resume          (reg_resume),
      .reg_ring_base       (reg_ring_base),
      .reg_ring_log2       (reg_ring_log2),
      .reg_ring_size_wr    (reg_ring_size_wr),
      .reg_tail_wr         (reg_tail_wr),
      .reg_tail_value      (reg_tail_value),
      .jq_head             (jq_head),
      .jq_tail             (jq_tail),
      .jq_busy             (jq_busy),
      .jq_halted           (jq_halted),
      .jq_resetting        (jq_resetting),
      .jq_queue_empty      (jq_queue_empty),
      .jq_doorbell_err     (jq_doorbell_err),
      .jq_done             (jq_done),
      .jq_done_word0       (jq_done_word0),
      .jq_done_irq         (jq_done_irq),
      .jq_done_bus_err     (jq_done_bus_err),
      .jq_done_err_addr    (jq_done_err_addr),
      .jq_halt             (jq_halt),
      .jq_cleared          (jq_cleared),
      .job_desc            (job_desc),
      .job_active          (job_active),
      .job_start           (job_start),
      .job_abort           (job_abort),
      .job_abort_due       (job_abort_due),
      .eng_clear           (eng_clear),
      .seq_done            (seq_done),
      .seq_idle            (jq_seq_idle),
      .rd_idle             (rd_idle),
      .wr_idle             (wr_idle),
      .dsc_req_valid       (dsc_req_valid),
      .dsc_req_ready       (dsc_req_ready),
      .dsc_req_addr        (dsc_req_addr),
      .dsc_rsp_valid       (dsc_rsp_valid),
      .dsc_rsp_data        (dsc_rsp_data),
      .dsc_rsp_last        (dsc_rsp_last),
      .dsc_rsp_err         (dsc_rsp_err),
      .cpl_valid           (cpl_valid),
      .cpl_ready           (cpl_ready),
      .cpl_addr            (cpl_addr),
      .cpl_data            (cpl_data),
      .cpl_done            (cpl_done),
      .cpl_err             (cpl_err),
      .rd_err              (rd_err),
      .rd_err_addr         (rd_err_addr),
      .wr_err              (wr_err),
      .wr_err_addr         (wr_err_addr),
      .spad_uncorrectable  (job_uncorrectable),
      .cmt_timeout         (job_timeout),
      .nrm_nan             (nrm_nan),
      .nrm_overflow        (nrm_overflow),
      .nrm_masked          (nrm_masked),
      .flt_fatal           (flt_fatal),
      .flt_restart         (flt_restart),
      .jq_restarted        (jq_restarted),
      .spad_init_busy      (spad_init_busy),
      .jq_par_err          (jq_par_err),
      .jq_ctl_err          (jq_ctl_err),
      .flt_rollback        (flt_rollback),
      .flt_corrected       (flt_corrected),
      .jq_ecc_corrected    (jq_ecc_corrected),
      .jq_ecc_uncorrectable(jq_ecc_uncorrectable),
      .jq_ecc_word         (jq_ecc_word),
      .jq_selftest         (jq_selftest),
      .jq_st_mismatch      (jq_st_mismatch)
  );

  // Read DMA
  rzf_rdma #(
      .RZF_HAS_FP8   (RZF_HAS_FP8),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_rdma (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .job_desc           (job_desc),
      .job_active         (job_active),
      .job_start          (job_start),
      .job_abort          (job_abort),
      .eng_clear          (eng_clear),
      .dsc_req_valid      (dsc_req_valid),
      .dsc_req_ready      (dsc_req_ready),
      .dsc_req_addr       (dsc_req_addr),
      .dsc_rsp            (dsc_rsp_valid),
      .dsc_rsp_data       (dsc_rsp_data),
      .dsc_rsp_last       (dsc_rsp_last),
      .dsc_rsp_err        (dsc_rsp_err),
      .fill_valid         (fill_valid),
      .fill_ready         (fill_ready),
      .fill_kind          (fill_kind),
      .fill_buf           (fill_buf),
      .fill_kv_head       (fill_kv_head),
      .fill_block         (fill_block),
      .fill_tile          (fill_tile),
      .fill_epoch         (fill_epoch),
      .fill_done          (fill_done),
      .fill_done_kind     (fill_done_kind),
      .fill_done_buf      (fill_done_buf),
      .fill_done_epoch    (fill_done_epoch),
      .fill_done_nonfinite(fill_done_nonfinite),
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
      .rd_err             (rd_err),
      .rd_err_addr        (rd_err_addr),
      .rd_idle            (rd_idle),
      .rd_sum_refetch     (rd_sum_refetch),
      .rd_sum_refetch_slot(rd_sum_refetch_slot),
      .rd_sum_fatal       (rd_sum_fatal),
      .rd_par_err         (rd_par_err),
      .rd_rec_fatal       (rd_rec_fatal),
      .ls_mismatch        (ls_mismatch[RZF_LS_RDMA]),
      .ls_selftest        (ls_selftest[RZF_LS_RDMA]),
      .ls_inject_cmp      (ls_inject_cmp[RZF_LS_RDMA]),
      .ls_inject_shadow   (ls_inject_shadow[RZF_LS_RDMA]),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast)
  );

  // Write DMA
  rzf_wdma #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_wdma (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .job_desc     (job_desc),
      .job_abort    (job_abort),
      .eng_clear    (eng_clear),
      .flt_fatal    (flt_fatal),
      .nw_valid     (nw_valid),
      .nw_ready     (nw_ready),
      .nw_kind      (nw_kind),
      .nw_head      (nw_head),
      .nw_row       (nw_row),
      .nw_beat      (nw_beat),
      .nw_last      (nw_last),
      .nw_eod       (nw_eod),
      .nw_rows      (nw_rows),
      .nw_data      (nw_data),
      .nw_drop      (nw_drop),
      .cpl_valid    (cpl_valid),
      .cpl_ready    (cpl_ready),
      .cpl_addr     (cpl_addr),
      .cpl_data     (cpl_data),
      .cpl_done     (cpl_done),
      .cpl_err      (cpl_err),
      .wr_err       (wr_err),
      .wr_err_addr  (wr_err_addr),
      .wr_drain_done(wr_drain_done),
      .wr_idle      (wr_idle),
      .wr_redrain   (wr_redrain),
      .wr_drain_taken(wr_drain_taken),
      .wr_held      (wr_held),
      .wr_redrain_fatal(wr_redrain_fatal),
      .ls_mismatch  (ls_mismatch[RZF_LS_WDMA]),
      .ls_selftest  (ls_selftest[RZF_LS_WDMA]),
      .ls_inject_cmp(ls_inject_cmp[RZF_LS_WDMA]),
      .ls_inject_shadow(ls_inject_shadow[RZF_LS_WDMA]),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

  // Scratchpad
  rzf_spad #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_spad (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .eng_clear         (eng_clear),
      .scrub_interval    (reg_scrub_interval),
      .spad_init_busy    (spad_init_busy),
      .q_rd_en           (q_rd_en),
      .q_rd_buf          (q_rd_buf),
      .q_rd_addr         (q_rd_addr),
      .q_rd_gnt          (q_rd_gnt),
      .q_rd_data         (q_rd_data),
      .q_rd_par          (q_rd_par),
      .cmt_valid         (cmt_cmp_valid),
      .cmt_sub           (cmt_cmp_sub),
      .cmt_last          (cmt_cmp_last),
      .cmt_wrbank        (cmt_cmp_wrbank),
      .cmt_bank_release  (cmt_cmp_bank_release),
      .cmt_bank          (cmt_cmp_bank),
      .spad_wr_refused   (spad_wr_refused),
      .spad_wr_refused_bank(spad_wr_refused_bank),
      .spad_wr_refused_sub(spad_wr_refused_sub),
      .spad_wr_refused_par(spad_wr_refused_par),
      .k_rd_en           (k_rd_en),
      .k_rd_slot         (k_rd_slot),
      .k_rd_pair         (k_rd_pair),
      .k_rd_gnt          (k_rd_gnt),
      .k_rd_data         (k_rd_data),
      .v_rd_en           (v_rd_en),
      .v_rd_slot         (v_rd_slot),
      .v_rd_pair         (v_rd_pair),
      .v_rd_gnt          (v_rd_gnt),
      .v_rd_data         (v_rd_data),
      .o_rd_en           (o_rd_en),
      .o_rd_bank         (o_rd_bank),
      .o_rd_addr         (o_rd_addr),
      .o_rd_gnt          (o_rd_gnt),
      .o_rd_data         (o_rd_data),
      .o_wr_en           (o_wr_en),
      .o_wr_bank         (o_wr_bank),
      .o_wr_addr         (o_wr_addr),
      .o_wr_data         (o_wr_data),
      .o_wr_par          (o_wr_par),
      .n_rd_en           (n_rd_en),
      .n_rd_bank         (n_rd_bank),
      .n_rd_addr         (n_rd_addr),
      .n_rd_gnt          (n_rd_gnt),
      .n_rd_data         (n_rd_data),
      .rs_rd_en          (rs_rd_en),
      .rs_rd_copy        (rs_rd_copy),
      .rs_rd_row         (rs_rd_row),
      .rs_rd_gnt         (rs_rd_gnt),
      .rs_rd_ml          (rs_rd_ml),
      .rs_wr_en          (rs_wr_en),
      .rs_wr_copy        (rs_wr_copy),
      .rs_wr_row         (rs_wr_row),
      .rs_wr_ml          (rs_wr_ml),
      .rs_wr_par         (rs_wr_par),
      .n_rs_en           (n_rs_en),
      .n_rs_copy         (n_rs_copy),
      .n_rs_row          (n_rs_row),
      .n_rs_gnt          (n_rs_gnt),
      .n_rs_ml           (n_rs_ml),
      .n_rs_ca           (n_rs_ca),
      .ca_rd_en          (ca_rd_en),
      .ca_rd_copy        (ca_rd_copy),
      .ca_rd_row         (ca_rd_row),
      .ca_rd_gnt         (ca_rd_gnt),
      .ca_rd_data        (ca_rd_data),
      .ca_wr_en          (ca_wr_en),
      .ca_wr_copy        (ca_wr_copy),
      .ca_wr_row         (ca_wr_row),
      .ca_wr_data        (ca_wr_data),
      .ca_wr_par         (ca_wr_par),
      .dw_valid          (dw_valid),
      .dw_ready          (dw_ready),
      .dw_region         (dw_region),
      .dw_buf            (dw_buf),
      .dw_addr           (dw_addr),
      .dw_data           (dw_data),
      .dw_tag_buf        (dw_tag_buf),
      .dw_tag_addr       (dw_tag_addr),
      .spad_err_single   (spad_err_single),
      .spad_err_double   (spad_err_double),
      .spad_err_region   (spad_err_region),
      .spad_err_addr     (spad_err_addr),
      .spad_uncorrectable(spad_uncorrectable),
      .spad_inj_arm      (spad_inj_arm),
      .spad_inj_region   (spad_inj_region),
      .spad_inj_addr     (spad_inj_addr),
      .spad_inj_group    (spad_inj_group),
      .spad_inj_mask     (spad_inj_mask),
      .spad_inj_done     (spad_inj_done)
  );

  // Tile sequencer and commit controller, lockstep pair
  rzf_seq_pair #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_seq (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .job_desc            (job_desc),
      .job_active          (job_active),
      .job_start           (job_start),
      .job_abort           (job_abort),
      .eng_clear           (eng_clear),
      .seq_done            (seq_done),
      .seq_idle            (seq_idle),
      .fill_valid          (fill_valid),
      .fill_ready          (fill_ready),
      .fill_kind           (fill_kind),
      .fill_buf            (fill_buf),
      .fill_kv_head        (fill_kv_head),
      .fill_block          (fill_block),
      .fill_tile           (fill_tile),
      .fill_epoch          (fill_epoch),
      .fill_done           (fill_done),
      .fill_done_kind      (fill_done_kind),
      .fill_done_buf       (fill_done_buf),
      .fill_done_epoch     (fill_done_epoch),
      .fill_done_nonfinite (fill_done_nonfinite),
      .flt_refetch         (flt_refetch),
      .flt_refetch_kind    (flt_refetch_kind),
      .flt_refetch_buf     (flt_refetch_buf),
      .seq_refetch_done    (seq_refetch_done),
      .buf_epoch_q         (buf_epoch_q),
      .buf_epoch_kv        (buf_epoch_kv),
      .seq_slc_valid       (seq_slc_valid),
      .seq_slc_ready       (seq_slc_ready),
      .seq_slc_cmd         (seq_slc_cmd),
      .seq_slc_entry       (seq_slc_entry),
      .seq_slc_tile_end    (seq_slc_tile_end),
      .seq_slc_block_end   (seq_slc_block_end),
      .seq_ktile_valid     (seq_ktile_valid),
      .seq_ktile_ready     (seq_ktile_ready),
      .seq_ktile_slot      (seq_ktile_slot),
      .seq_ktile_opset     (seq_ktile_opset),
      .seq_vtile_valid     (seq_vtile_valid),
      .seq_vtile_ready     (seq_vtile_ready),
      .seq_vtile_slot      (seq_vtile_slot),
      .seq_vtile_opset     (seq_vtile_opset),
      .drn_valid           (drn_valid),
      .drn_ready           (drn_ready),
      .drn_bank            (drn_bank),
      .drn_sub             (drn_sub),
      .drn_head            (drn_head),
      .drn_row_pos         (drn_row_pos),
      .drn_rows            (drn_rows),
      .drn_empty           (drn_empty),
      .drn_block_last      (drn_block_last),
      .seq_drains_idle     (seq_drains_idle),
      .seq_stall_kv        (seq_stall_kv),
      .seq_stall_q         (seq_stall_q),
      .seq_stall_bank      (seq_stall_bank),
      .cfg_deadline_margin (reg_deadline_margin),
      .err_pending         (flt_err_pending),
      .slc_valid           (slc_valid),
      .slc_ready           (slc_ready),
      .slc_cmd             (slc_cmd),
      .slc_entry           (slc_entry),
      .slc_tile_end        (slc_tile_end),
      .slc_block_end       (slc_block_end),
      .oa_done             (oa_done),
      .oa_done_tag         (oa_done_tag),
      .oa_done_fail        (oa_done_fail),
      .sa_chk_valid        (sa_chk_valid),
      .sa_chk_tag          (sa_chk_tag),
      .sa_chk_fail         (sa_chk_fail),
      .flt_flush           (flt_flush),
      .wr_drain_done       (wr_drain_done),
      .rec_flip            ({(CMT_REC_WORDS * SECDED_CODE_BITS) {1'b0}}),
      .rec_rd_idx          ({CMT_REC_IDX_W{1'b0}}),
      .rec_rd_data         (cmt_rec_data),
      .cmt_valid           (cmt_valid),
      .cmt_tag             (cmt_tag),
      .cmt_sub             (cmt_sub),
      .cmt_entry           (cmt_entry),
      .cmt_last            (cmt_last),
      .cmt_wrbank          (cmt_wrbank),
      .cmt_slot_release    (cmt_slot_release),
      .cmt_slot            (cmt_slot),
      .cmt_q_release       (cmt_q_release),
      .cmt_qbuf            (cmt_qbuf),
      .cmt_bank_release    (cmt_bank_release),
      .cmt_bank            (cmt_bank),
      .cmt_cmp_valid       (cmt_cmp_valid),
      .cmt_cmp_sub         (cmt_cmp_sub),
      .cmt_cmp_last        (cmt_cmp_last),
      .cmt_cmp_wrbank      (cmt_cmp_wrbank),
      .cmt_cmp_slot_release(cmt_cmp_slot_release),
      .cmt_cmp_bank_release(cmt_cmp_bank_release),
      .cmt_cmp_bank        (cmt_cmp_bank),
      .cmt_drain_room      (cmt_drain_room),
      .cmt_drains_idle     (cmt_drains_idle),
      .cmt_halted          (cmt_halted),
      .cmt_timeout         (cmt_timeout),
      .cmt_uncorrectable   (cmt_uncorrectable),
      .cmt_rec_corrected   (cmt_rec_corrected),
      .cmt_head_valid      (cmt_head_valid),
      .cmt_head_slot       (cmt_head_slot),
      .cmt_head_qbuf       (cmt_head_qbuf),
      .cmt_replay_valid    (cmt_replay_valid),
      .cmt_replay_cmd      (cmt_replay_cmd),
      .cmt_replay_entry    (cmt_replay_entry),
      .cmt_replay_tile_end (cmt_replay_tile_end),
      .cmt_replay_block_end(cmt_replay_block_end),
      .ls_mismatch         (ls_mismatch[RZF_LS_SEQ]),
      .ls_selftest         (ls_selftest[RZF_LS_SEQ]),
      .ls_inject_cmp       (ls_inject_cmp[RZF_LS_SEQ]),
      .ls_inject_shadow    (ls_inject_shadow[RZF_LS_SEQ]),
      .flt_reload          (flt_reload),
      .flt_reload_drop_head(flt_reload_drop_head),
      .flt_reload_drop_q   (flt_reload_drop_q),
      .flt_reload_drop_kv  (flt_reload_drop_kv),
      .flt_fill_hold       (flt_fill_hold),
      .seq_rld_ok          (seq_rld_ok),
      .seq_fill_idle       (seq_fill_idle)
  );

  // Replay unit between the sequencer and the arrays
  rzf_replay #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_replay (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .job_start           (job_start),
      .eng_clear           (eng_clear),
      .flt_hold            (flt_hold),
      .flt_flush           (flt_flush),
      .flt_replay          (flt_replay),
      .flt_reload          (flt_reload),
      .rp_done             (rp_done),
      .seq_slc_valid       (seq_slc_valid),
      .seq_slc_ready       (seq_slc_ready),
      .seq_slc_cmd         (seq_slc_cmd),
      .seq_slc_entry       (seq_slc_entry),
      .seq_slc_tile_end    (seq_slc_tile_end),
      .seq_slc_block_end   (seq_slc_block_end),
      .seq_ktile_valid     (seq_ktile_valid),
      .seq_ktile_ready     (seq_ktile_ready),
      .seq_ktile_slot      (seq_ktile_slot),
      .seq_ktile_opset     (seq_ktile_opset),
      .seq_vtile_valid     (seq_vtile_valid),
      .seq_vtile_ready     (seq_vtile_ready),
      .seq_vtile_slot      (seq_vtile_slot),
      .seq_vtile_opset     (seq_vtile_opset),
      .slc_valid           (slc_valid),
      .slc_ready           (slc_ready),
      .slc_cmd             (slc_cmd),
      .slc_entry           (slc_entry),
      .slc_tile_end        (slc_tile_end),
      .slc_block_end       (slc_block_end),
      .ktile_valid         (ktile_valid),
      .ktile_ready         (ktile_ready),
      .ktile_slot          (ktile_slot),
      .ktile_opset         (ktile_opset),
      .vtile_valid         (vtile_valid),
      .vtile_ready         (vtile_ready),
      .vtile_slot          (vtile_slot),
      .vtile_opset         (vtile_opset),
      .cmt_replay_valid    (cmt_replay_valid),
      .cmt_replay_cmd      (cmt_replay_cmd),
      .cmt_replay_entry    (cmt_replay_entry),
      .cmt_replay_tile_end (cmt_replay_tile_end),
      .cmt_replay_block_end(cmt_replay_block_end)
  );

  // Score array
  rzf_score_array #(
      .RZF_HAS_BIAS  (RZF_HAS_BIAS),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_score (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .eng_clear    (eng_clear),
      .flt_flush    (flt_flush),
      .inj_chk_score(inj_chk_score),
      .job_desc     (job_desc),
      .slc_valid    (slc_valid),
      .slc_ready    (slc_ready),
      .slc_cmd      (slc_cmd),
      .ktile_valid  (ktile_valid),
      .ktile_ready  (ktile_ready),
      .ktile_slot   (ktile_slot),
      .ktile_opset  (ktile_opset),
      .q_rd_en      (q_rd_en),
      .q_rd_buf     (q_rd_buf),
      .q_rd_addr    (q_rd_addr),
      .q_rd_gnt     (q_rd_gnt),
      .q_rd_data    (q_rd_data),
      .q_rd_par     (q_rd_par),
      .k_rd_en      (k_rd_en),
      .k_rd_slot    (k_rd_slot),
      .k_rd_pair    (k_rd_pair),
      .k_rd_gnt     (k_rd_gnt),
      .k_rd_data    (k_rd_data),
      .sc_valid     (sc_valid),
      .sc_ready     (sc_ready),
      .sc_row       (sc_row),
      .sc_data      (sc_data),
      .sc_cmd       (sc_cmd),
      .sc_bias      (sc_bias),
      .sa_chk_valid (sa_chk_valid),
      .sa_chk_tag   (sa_chk_tag),
      .sa_chk_fail  (sa_chk_fail),
      .sa_busy      (sa_busy)
  );

  // Softmax lockstep pair
  rzf_softmax_pair #(
      .RZF_HAS_BIAS  (RZF_HAS_BIAS),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_softmax (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .job_desc        (job_desc),
      .job_start       (job_start),
      .eng_clear       (eng_clear),
      .flt_flush       (flt_flush),
      .sc_valid        (sc_valid),
      .sc_ready        (sc_ready),
      .sc_row          (sc_row),
      .sc_data         (sc_data),
      .sc_cmd          (sc_cmd),
      .sc_bias         (sc_bias),
      .p_valid         (p_valid),
      .p_ready         (p_ready),
      .p_row           (p_row),
      .p_data          (p_data),
      .p_alpha         (p_alpha),
      .p_cmd           (p_cmd),
      .p_par           (p_par),
      .p_wr_par        (p_wr_par),
      .rs_rd_en        (rs_rd_en),
      .rs_rd_gnt       (rs_rd_gnt),
      .rs_rd_copy      (rs_rd_copy),
      .rs_rd_row       (rs_rd_row),
      .rs_rd_ml        (rs_rd_ml),
      .rs_wr_en        (rs_wr_en),
      .rs_wr_copy      (rs_wr_copy),
      .rs_wr_row       (rs_wr_row),
      .rs_wr_ml        (rs_wr_ml),
      .rs_wr_par       (rs_wr_par),
      .ls_mismatch     (ls_mismatch[RZF_LS_SOFTMAX]),
      .ls_selftest     (ls_selftest[RZF_LS_SOFTMAX]),
      .ls_inject_cmp   (ls_inject_cmp[RZF_LS_SOFTMAX]),
      .ls_inject_shadow(ls_inject_shadow[RZF_LS_SOFTMAX])
  );

  // Output array
  rzf_out_array #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_out (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .eng_clear   (eng_clear),
      .flt_flush   (flt_flush),
      .inj_chk_out (inj_chk_out),
      .job_start   (job_start),
      .job_desc    (job_desc),
      .p_valid     (p_valid),
      .p_ready     (p_ready),
      .p_row       (p_row),
      .p_data      (p_data),
      .p_alpha     (p_alpha),
      .p_cmd       (p_cmd),
      .p_par       (p_par),
      .p_wr_par    (p_wr_par),
      .vtile_valid (vtile_valid),
      .vtile_ready (vtile_ready),
      .vtile_slot  (vtile_slot),
      .vtile_opset (vtile_opset),
      .v_rd_en     (v_rd_en),
      .v_rd_slot   (v_rd_slot),
      .v_rd_pair   (v_rd_pair),
      .v_rd_gnt    (v_rd_gnt),
      .v_rd_data   (v_rd_data),
      .o_rd_en     (o_rd_en),
      .o_rd_bank   (o_rd_bank),
      .o_rd_addr   (o_rd_addr),
      .o_rd_gnt    (o_rd_gnt),
      .o_rd_data   (o_rd_data),
      .o_wr_en     (o_wr_en),
      .o_wr_bank   (o_wr_bank),
      .o_wr_addr   (o_wr_addr),
      .o_wr_data   (o_wr_data),
      .o_wr_par    (o_wr_par),
      .ca_rd_en    (ca_rd_en),
      .ca_rd_copy  (ca_rd_copy),
      .ca_rd_row   (ca_rd_row),
      .ca_rd_gnt   (ca_rd_gnt),
      .ca_rd_data  (ca_rd_data),
      .ca_wr_en    (ca_wr_en),
      .ca_wr_copy  (ca_wr_copy),
      .ca_wr_row   (ca_wr_row),
      .ca_wr_data  (ca_wr_data),
      .ca_wr_par   (ca_wr_par),
      .oa_done     (oa_done),
      .oa_done_tag (oa_done_tag),
      .oa_done_fail(oa_done_fail),
      .oa_busy     (oa_busy)
  );

  // Normalizer lockstep pair
  rzf_norm_pair #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_norm (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .eng_clear       (eng_clear),
      .job_desc        (job_desc),
      .job_start       (job_start),
      .drn_valid       (drn_valid),
      .drn_ready       (drn_ready),
      .drn_bank        (drn_bank),
      .drn_sub         (drn_sub),
      .drn_head        (drn_head),
      .drn_row_pos     (drn_row_pos),
      .drn_rows        (drn_rows),
      .drn_empty       (drn_empty),
      .n_rd_en         (n_rd_en),
      .n_rd_bank       (n_rd_bank),
      .n_rd_addr       (n_rd_addr),
      .n_rd_gnt        (n_rd_gnt),
      .n_rd_data       (n_rd_data),
      .n_rs_en         (n_rs_en),
      .n_rs_copy       (n_rs_copy),
      .n_rs_row        (n_rs_row),
      .n_rs_gnt        (n_rs_gnt),
      .n_rs_ml         (n_rs_ml),
      .n_rs_ca         (n_rs_ca),
      .nw_valid        (nw_valid),
      .nw_ready        (nw_ready),
      .nw_kind         (nw_kind),
      .nw_head         (nw_head),
      .nw_row          (nw_row),
      .nw_beat         (nw_beat),
      .nw_last         (nw_last),
      .nw_eod          (nw_eod),
      .nw_rows         (nw_rows),
      .nw_data         (nw_data),
      .nrm_nan         (nrm_nan),
      .nrm_overflow    (nrm_overflow),
      .nrm_masked      (nrm_masked),
      .nw_drop         (nw_drop),
      .wr_redrain      (wr_redrain),
      .wr_drain_taken  (wr_drain_taken),
      .wr_held         (wr_held),
      .nrm_redrain_fatal(nrm_redrain_fatal),
      .nrm_chk_redrain (nrm_chk_redrain),
      .ls_mismatch     (ls_mismatch[RZF_LS_NORM]),
      .ls_selftest     (ls_selftest[RZF_LS_NORM]),
      .ls_inject_cmp   (ls_inject_cmp[RZF_LS_NORM]),
      .ls_inject_shadow(ls_inject_shadow[RZF_LS_NORM])
  );

  // Pairs not built yet report no mismatch

  // Activity for the job watchdog and the injection timer
  assign axi_activity = (m_axi_arvalid && m_axi_arready) || (m_axi_rvalid && m_axi_rready) ||
      (m_axi_awvalid && m_axi_awready) || (m_axi_wvalid && m_axi_wready) ||
      (m_axi_bvalid && m_axi_bready);
  assign slc_fire = slc_valid && slc_ready;

  // Fault manager
  rzf_fault #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY),
      .LS_BUILT      (LS_BUILT)
  ) u_fault (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .eng_clear         (eng_clear),
      .job_active        (job_active),
      .job_start         (job_start),
      .job_abort         (job_abort),
      .job_abort_due     (job_abort_due),
      .jq_busy           (jq_busy),
      .sa_chk_valid      (sa_chk_valid),
      .sa_chk_fail       (sa_chk_fail),
      .oa_done           (oa_done),
      .oa_done_fail      (oa_done_fail),
      .ls_mismatch       (ls_mismatch),
      .cmt_timeout       (cmt_timeout),
      .cmt_valid         (cmt_cmp_valid),
      .cmt_slot_release  (cmt_cmp_slot_release),
      .cmt_head_valid    (cmt_head_valid),
      .cmt_head_slot     (cmt_head_slot),
      .seq_drains_idle   (seq_drains_idle),
      .drn_valid         (drn_valid),
      .spad_err_single   (spad_err_single),
      .spad_err_double   (spad_err_double),
      .spad_err_region   (spad_err_region),
      .spad_err_addr     (spad_err_addr),
      .rd_sum_refetch    (rd_sum_refetch | rd_par_err),
      .rd_sum_refetch_slot(rd_sum_refetch_slot),
      .rd_sum_fatal      (rd_sum_fatal),
      .rd_rec_fatal      (rd_rec_fatal),
      .spad_wr_refused   (spad_wr_refused),
      .spad_wr_refused_par(spad_wr_refused_par),
      .nrm_redrain_fatal (nrm_redrain_fatal),
      .nrm_chk_redrain   (nrm_chk_redrain),
      .wr_redrain_fatal  (wr_redrain_fatal),
      .jq_ecc_corrected  (jq_ecc_corrected),
      .jq_ecc_uncorrectable(jq_ecc_uncorrectable),
      .jq_ecc_word       (jq_ecc_word),
      .reg_par_err       (reg_par_err | jq_par_err | jq_ctl_err),
      .axi_activity      (axi_activity),
      .slc_fire          (slc_fire),
      .flt_err_pending   (flt_err_pending),
      .flt_hold          (flt_hold),
      .flt_abort_done    (flt_abort_done),
      .flt_flush         (flt_flush),
      .flt_refetch       (flt_refetch),
      .flt_refetch_kind  (flt_refetch_kind),
      .flt_refetch_buf   (flt_refetch_buf),
      .seq_refetch_done  (seq_refetch_done),
      .flt_replay        (flt_replay),
      .rp_done           (rp_done),
      .flt_restart       (flt_restart),
      .jq_restarted      (jq_restarted),
      .flt_reload        (flt_reload),
      .flt_reload_drop_head(flt_reload_drop_head),
      .flt_reload_drop_q (flt_reload_drop_q),
      .flt_reload_drop_kv(flt_reload_drop_kv),
      .flt_fill_hold     (flt_fill_hold),
      .seq_rld_ok        (seq_rld_ok),
      .seq_fill_idle     (seq_fill_idle),
      .flt_fatal         (flt_fatal),
      .flt_rollback      (flt_rollback),
      .flt_corrected     (flt_corrected),
      .flt_uncorrectable (flt_uncorrectable),
      .fc_event_valid    (fc_event_valid),
      .fc_event_class    (fc_event_class),
      .fc_fatal_p        (fc_fatal_p),
      .fc_fatal_n        (fc_fatal_n),
      .flt_status_set    (flt_fault_status),
      .flt_event_valid   (flt_event_valid),
      .flt_event_class   (flt_event_class),
      .flt_fatal_event   (flt_fatal_event),
      .flt_fatal_class   (flt_fatal_class),
      .flt_fatal_unit    (flt_fatal_unit),
      .flt_corrected_inc (flt_corrected_inc),
      .flt_recovered_inc (flt_recovered_inc),
      .flt_refetched_inc (flt_refetched_inc),
      .flt_ecc_log       (flt_ecc_log),
      .flt_ecc_region    (flt_ecc_region),
      .flt_ecc_word      (flt_ecc_word),
      .flt_selftest_done (flt_selftest_done),
      .flt_selftest_pass (flt_selftest_pass),
      .flt_selftest_fail (flt_selftest_fail),
      .flt_inj_done      (flt_inj_done),
      .reg_watchdog_limit(reg_watchdog_limit),
      .reg_selftest_run  (reg_selftest_run),
      .reg_inj_ctrl      (reg_inj_ctrl),
      .reg_inj_mask      (reg_inj_mask),
      .reg_inj_addr      (reg_inj_addr),
      .spad_inj_arm      (spad_inj_arm),
      .spad_inj_region   (spad_inj_region),
      .spad_inj_addr     (spad_inj_addr),
      .spad_inj_group    (spad_inj_group),
      .spad_inj_mask     (spad_inj_mask),
      .spad_inj_done     (spad_inj_done),
      .ls_selftest       (ls_selftest),
      .jq_selftest       (jq_selftest),
      .jq_st_mismatch    (jq_st_mismatch),
      .ls_inject_cmp     (ls_inject_cmp),
      .ls_inject_shadow  (ls_inject_shadow),
      .inj_chk_score     (inj_chk_score),
      .inj_chk_out       (inj_chk_out)
  );

  // Job endings. With the safety layer a missed deadline is rolled back and
  // a double-bit error ends the job only where it hit committed state, which
  // the fault manager sorts out; without it both end the job.
  assign job_uncorrectable = cmt_uncorrectable || (RZF_HAS_SAFETY != 0 ? flt_uncorrectable : spad_uncorrectable);
  assign job_timeout = (RZF_HAS_SAFETY == 0) && cmt_timeout;

  // Nothing commits under the fault manager's hold, so a held abort's drain
  // waits for the flush of the arrays instead of the sequencer.
  assign jq_seq_idle = seq_idle || flt_abort_done;

  // Status bits raised in every build, and those of the fault manager
  assign flt_base_status = ({{(RZF_FS_W - 1) {1'b0}}, cmt_uncorrectable || (RZF_HAS_SAFETY == 0 && spad_uncorrectable)}
      << RZF_FS_UNCORRECTABLE) | ({{(RZF_FS_W - 1) {1'b0}}, job_timeout} << RZF_FS_DEADLINE);
  assign flt_status_set = flt_base_status | flt_fault_status;

  // Output array work. We count O words written, 1,024 multiply-accumulates
  // each, and not oa_busy, which stays high while the first and last pairs of
  // a slice keep only some of the four PE groups working.
  assign perf_out_word = o_wr_en;

  // Normalizer held up by the write DMA
  always @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      perf_stall_wr <= 1'b0;
    end else begin
      perf_stall_wr <= nw_valid && !nw_ready;
    end
  end

endmodule
