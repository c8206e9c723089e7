// AXI4-Lite register file. The slave port serves one write and one read at a
// time, and a read executing together with a write returns the value before
// the write. The queue state lives in the job queue, the status and log
// registers in rzf_regs_status, and this block keeps the configuration
// registers, the decode, the read mux and the counters. With the safety layer
// every configuration register has a parity bit, written with it and checked
// every cycle.
module rzf_regs #(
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
    irq,
    reg_enable,
    reg_stop_on_error,
    reg_eng_reset,
    reg_resume,
    reg_ring_base,
    reg_ring_log2,
    reg_ring_size_wr,
    reg_tail_wr,
    reg_tail_value,
    jq_head,
    jq_tail,
    jq_busy,
    jq_halted,
    jq_resetting,
    jq_queue_empty,
    jq_doorbell_err,
    jq_done,
    jq_done_word0,
    jq_done_irq,
    jq_done_bus_err,
    jq_done_err_addr,
    jq_halt,
    jq_cleared,
    flt_status_set,
    flt_event_valid,
    flt_event_class,
    flt_fatal_event,
    flt_fatal_class,
    flt_fatal_unit,
    flt_corrected_inc,
    flt_recovered_inc,
    flt_refetched_inc,
    flt_ecc_log,
    flt_ecc_region,
    flt_ecc_word,
    flt_selftest_done,
    flt_selftest_pass,
    flt_selftest_fail,
    flt_inj_done,
    reg_watchdog_limit,
    reg_deadline_margin,
    reg_scrub_interval,
    reg_selftest_run,
    reg_inj_ctrl,
    reg_inj_mask,
    reg_inj_addr,
    reg_par_err,
    perf_score,
    perf_out,
    perf_stall_kv,
    perf_stall_q,
    perf_stall_bank,
    perf_stall_wr
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_regs.vh"
  `include "rzf_status.vh"

  localparam AW = RZF_AXIL_ADDR_W;
  localparam DW = RZF_AXIL_DATA_W;
  localparam SW = DW / 8;
  localparam IDX_W = RZF_RING_IDX_W;
  localparam LOG2_W = 4;
  localparam BASE_LSB = 7;
  localparam ADDR_HI_W = RZF_ADDR_W - DW;
  localparam CLASS_W = RZF_FCLASS_W;
  localparam UNIT_W = RZF_CAUSE_FATAL_UNIT_W;
  localparam REGION_W = RZF_ECC_ADDR_REGION_W;
  localparam WORD_ADDR_W = RZF_ECC_ADDR_WORD_W;
  localparam TAIL_BYTES = (IDX_W + 7) / 8;

  localparam PERF_CLEAR_BIT = 0;

  // Parity bits, one per configuration register
  localparam PAR_CTRL = 0;
  localparam PAR_IRQ_ENABLE = 1;
  localparam PAR_BASE_LO = 2;
  localparam PAR_BASE_HI = 3;
  localparam PAR_SIZE = 4;
  localparam PAR_WATCHDOG = 5;
  localparam PAR_DEADLINE = 6;
  localparam PAR_SCRUB = 7;
  localparam PAR_SELFTEST = 8;
  localparam PAR_W = 9;

  localparam SAFETY_ON = (RZF_HAS_SAFETY != 0);
  localparam [DW-1:0] INJ_CTRL_FIELDS =
      (((1 << RZF_INJ_DELAY_W) - 1) << RZF_INJ_DELAY_LSB) |
      (((1 << RZF_INJ_UNIT_W) - 1) << RZF_INJ_UNIT_LSB) |
      (((1 << RZF_INJ_TARGET_W) - 1) << RZF_INJ_TARGET_LSB) |
      (1 << RZF_INJ_ARM_BIT);
  localparam [DW-1:0] INJ_ADDR_FIELDS =
      (((1 << RZF_INJ_ADDR_GROUP_W) - 1) << RZF_INJ_ADDR_GROUP_LSB) |
      (((1 << RZF_INJ_ADDR_REGION_W) - 1) << RZF_INJ_ADDR_REGION_LSB) |
      (((1 << RZF_INJ_ADDR_WORD_W) - 1) << RZF_INJ_ADDR_WORD_LSB);
  localparam [DW-1:0] BUILD_CFG_VALUE =
      ((RZF_D_MAX / RZF_D_STEP) << RZF_BUILD_D_MAX16_LSB) |
      (RZF_KV_SLOTS << RZF_BUILD_KV_SLOTS_LSB) |
      ((SAFETY_ON ? 1 : 0) << RZF_BUILD_SAFETY) |
      (((RZF_HAS_BIAS != 0) ? 1 : 0) << RZF_BUILD_BIAS) |
      (((RZF_HAS_FP8 != 0) ? 1 : 0) << RZF_BUILD_FP8);

  input wire clk;
  input wire rst_n;

  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AW-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  input wire [DW-1:0] s_axil_wdata;
  input wire [SW-1:0] s_axil_wstrb;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  output wire [1:0] s_axil_bresp;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  input wire [AW-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  output wire s_axil_rvalid;
  input wire s_axil_rready;
  output wire [DW-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire irq;

  output wire reg_enable;
  output wire reg_stop_on_error;
  output wire reg_eng_reset;
  output wire reg_resume;
  output wire [RZF_ADDR_W-1:0] reg_ring_base;
  output wire [LOG2_W-1:0] reg_ring_log2;
  output wire reg_ring_size_wr;
  output wire reg_tail_wr;
  output wire [IDX_W-1:0] reg_tail_value;

  input wire [IDX_W-1:0] jq_head;
  input wire [IDX_W-1:0] jq_tail;
  input wire jq_busy;
  input wire jq_halted;
  input wire jq_resetting;
  input wire jq_queue_empty;
  input wire jq_doorbell_err;
  input wire jq_done;
  input wire [RZF_DESC_WORD_W-1:0] jq_done_word0;
  input wire jq_done_irq;
  input wire jq_done_bus_err;
  input wire [RZF_ADDR_W-1:0] jq_done_err_addr;
  input wire jq_halt;
  input wire jq_cleared;

  input wire [RZF_FS_W-1:0] flt_status_set;
  input wire flt_event_valid;
  input wire [CLASS_W-1:0] flt_event_class;
  input wire flt_fatal_event;
  input wire [CLASS_W-1:0] flt_fatal_class;
  input wire [UNIT_W-1:0] flt_fatal_unit;
  input wire flt_corrected_inc;
  input wire flt_recovered_inc;
  input wire flt_refetched_inc;
  input wire flt_ecc_log;
  input wire [REGION_W-1:0] flt_ecc_region;
  input wire [WORD_ADDR_W-1:0] flt_ecc_word;
  input wire flt_selftest_done;
  input wire [RZF_LS_ST_UNITS-1:0] flt_selftest_pass;
  input wire [RZF_LS_ST_UNITS-1:0] flt_selftest_fail;
  input wire flt_inj_done;
  output wire [DW-1:0] reg_watchdog_limit;
  output wire [DW-1:0] reg_deadline_margin;
  output wire [DW-1:0] reg_scrub_interval;
  output wire reg_selftest_run;
  output wire [DW-1:0] reg_inj_ctrl;
  output wire [DW-1:0] reg_inj_mask;
  output wire [DW-1:0] reg_inj_addr;
  output wire reg_par_err;

  input wire perf_score;
  input wire perf_out;
  input wire perf_stall_kv;
  input wire perf_stall_q;
  input wire perf_stall_bank;
  input wire perf_stall_wr;

  // Byte-strobe merge of a write into an old value
  function [DW-1:0] merge_bytes;
    input [DW-1:0] old_value;
    input [DW-1:0] new_value;
    input [SW-1:0] strobe;
    reg [DW-1:0] merged;
    integer byte_index;
    begin
      merged = old_value;
      for (byte_index = 0; byte_index < SW; byte_index = byte_index + 1) begin
        if (strobe[byte_index]) begin
          merged[8*byte_index+:8] = new_value[8*byte_index+:8];
        end
      end
      merge_bytes = merged;
    end
  endfunction

  // AXI4-Lite slave port
  wire axil_wr_do;
  wire [AW-1:0] wr_offset;
  wire [DW-1:0] axil_w_data;
  wire [SW-1:0] axil_w_strb;
  wire wr_mapped;
  wire axil_rd_do;
  wire [AW-1:0] rd_offset;
  wire [DW-1:0] rd_value;
  wire rd_mapped;

  rzf_regs_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .wr_do         (axil_wr_do),
      .wr_offset     (wr_offset),
      .wr_data       (axil_w_data),
      .wr_strb       (axil_w_strb),
      .wr_mapped     (wr_mapped),
      .rd_do         (axil_rd_do),
      .rd_offset     (rd_offset),
      .rd_value      (rd_value),
      .rd_mapped     (rd_mapped)
  );

  // Register storage
  reg ctrl_enable;
  reg ctrl_stop;
  reg [RZF_IRQ_W-1:0] irq_enable;
  reg [DW-1:BASE_LSB] ring_base_lo;
  reg [ADDR_HI_W-1:0] ring_base_hi;
  reg [LOG2_W-1:0] ring_log2;
  reg [DW-1:0] watchdog_limit;
  reg [DW-1:0] deadline_margin;
  reg [DW-1:0] scrub_interval;
  reg selftest_run;
  reg [DW-1:0] inj_ctrl;
  reg [DW-1:0] inj_mask;
  reg [DW-1:0] inj_addr;
  reg [PAR_W-1:0] par_bits;
  reg par_err_q;

  // Write decode
  wire wr_sel_ctrl = axil_wr_do & (wr_offset == RZF_R_CTRL);
  wire wr_sel_irq_status = axil_wr_do & (wr_offset == RZF_R_IRQ_STATUS);
  wire wr_sel_irq_enable = axil_wr_do & (wr_offset == RZF_R_IRQ_ENABLE);
  wire wr_sel_base_lo = axil_wr_do & (wr_offset == RZF_R_RING_BASE_LO);
  wire wr_sel_base_hi = axil_wr_do & (wr_offset == RZF_R_RING_BASE_HI);
  wire wr_sel_size = axil_wr_do & (wr_offset == RZF_R_RING_SIZE);
  wire wr_sel_tail = axil_wr_do & (wr_offset == RZF_R_RING_TAIL);
  wire wr_sel_fault_status = axil_wr_do & (wr_offset == RZF_R_FAULT_STATUS);
  wire wr_sel_watchdog = axil_wr_do & (wr_offset == RZF_R_WATCHDOG_LIMIT);
  wire wr_sel_deadline = axil_wr_do & (wr_offset == RZF_R_DEADLINE_MARGIN);
  wire wr_sel_scrub = axil_wr_do & (wr_offset == RZF_R_SCRUB_INTERVAL);
  wire wr_sel_selftest = axil_wr_do & (wr_offset == RZF_R_SELFTEST);
  wire wr_sel_inj_ctrl = axil_wr_do & (wr_offset == RZF_R_INJ_CTRL);
  wire wr_sel_inj_mask = axil_wr_do & (wr_offset == RZF_R_INJ_MASK);
  wire wr_sel_inj_addr = axil_wr_do & (wr_offset == RZF_R_INJ_ADDR);
  wire wr_sel_perf_ctrl = axil_wr_do & (wr_offset == RZF_R_PERF_CTRL);

  wire wr_byte0 = axil_w_strb[0];
  wire [DW-1:0] wr_strobe_mask;
  genvar lane;
  generate
    for (lane = 0; lane < SW; lane = lane + 1) begin : g_strobe_mask
      assign wr_strobe_mask[8*lane+:8] = {8{axil_w_strb[lane]}};
    end
  endgenerate

  // CTRL writes are refused while an engine reset runs.
  wire ctrl_wr = wr_sel_ctrl & wr_byte0 & ~jq_resetting;
  wire ring_cfg_open = ~ctrl_enable & ~jq_busy;

  wire [LOG2_W-1:0] size_written = axil_w_data[LOG2_W-1:0];
  wire [LOG2_W-1:0] size_clamped =
      (size_written < RZF_RING_LOG2_MIN) ? RZF_RING_LOG2_MIN[LOG2_W-1:0] :
      (size_written > RZF_RING_LOG2_MAX) ? RZF_RING_LOG2_MAX[LOG2_W-1:0] :
      size_written;

  wire [DW-1:BASE_LSB] base_lo_merged =
      (ring_base_lo & ~wr_strobe_mask[DW-1:BASE_LSB]) | (axil_w_data[DW-1:BASE_LSB] & wr_strobe_mask[DW-1:BASE_LSB]);
  wire [ADDR_HI_W-1:0] base_hi_merged =
      (ring_base_hi & ~wr_strobe_mask[ADDR_HI_W-1:0]) | (axil_w_data[ADDR_HI_W-1:0] & wr_strobe_mask[ADDR_HI_W-1:0]);
  wire [IDX_W-1:0] tail_merged = (jq_tail & ~wr_strobe_mask[IDX_W-1:0]) | (axil_w_data[IDX_W-1:0] & wr_strobe_mask[IDX_W-1:0]);

  // Configuration writes, shared by the registers and their parity bits
  wire irq_enable_wr = wr_sel_irq_enable & wr_byte0;
  wire base_lo_wr = wr_sel_base_lo & ring_cfg_open;
  wire base_hi_wr = wr_sel_base_hi & ring_cfg_open;
  wire size_wr = wr_sel_size & wr_byte0 & ring_cfg_open;
  wire watchdog_wr = wr_sel_watchdog & SAFETY_ON;
  wire deadline_wr = wr_sel_deadline & SAFETY_ON;
  wire scrub_wr = wr_sel_scrub & SAFETY_ON;
  wire selftest_set = wr_sel_selftest & wr_byte0 & axil_w_data[RZF_SELFTEST_START] & SAFETY_ON;
  wire [DW-1:0] watchdog_merged = merge_bytes(watchdog_limit, axil_w_data, axil_w_strb);
  wire [DW-1:0] deadline_merged = merge_bytes(deadline_margin, axil_w_data, axil_w_strb);
  wire [DW-1:0] scrub_merged = merge_bytes(scrub_interval, axil_w_data, axil_w_strb);

  wire [RZF_IRQ_W-1:0] irq_clear = wr_sel_irq_status & wr_byte0 ? axil_w_data[RZF_IRQ_W-1:0] : {RZF_IRQ_W{1'b0}};

  // Control, ring and interrupt enable registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      ctrl_stop <= 1'b0;
      irq_enable <= {RZF_IRQ_W{1'b0}};
      ring_base_lo <= {(DW - BASE_LSB) {1'b0}};
      ring_base_hi <= {ADDR_HI_W{1'b0}};
      ring_log2 <= RZF_RING_LOG2_MIN[LOG2_W-1:0];
    end else begin
      if (ctrl_wr) begin
        ctrl_enable <= axil_w_data[RZF_CTRL_ENABLE];
        ctrl_stop   <= axil_w_data[RZF_CTRL_STOP_ON_ERROR];
      end
      if (irq_enable_wr) begin
        irq_enable <= axil_w_data[RZF_IRQ_W-1:0];
      end

      if (base_lo_wr) begin
        ring_base_lo <= base_lo_merged;
      end
      if (base_hi_wr) begin
        ring_base_hi <= base_hi_merged;
      end
      if (size_wr) begin
        ring_log2 <= size_clamped;
      end
    end
  end

  // Status and log registers
  wire [RZF_FS_W-1:0] fault_clear =
      wr_sel_fault_status ? axil_w_data[RZF_FS_W-1:0] & wr_strobe_mask[RZF_FS_W-1:0] : {RZF_FS_W{1'b0}};
  wire [RZF_IRQ_W-1:0] irq_status;
  wire status_fatal;
  wire [DW-1:0] jobs_done;
  wire [DW-1:0] last_status;
  wire [RZF_ADDR_W-1:0] last_err_addr;
  wire [RZF_FS_W-1:0] fault_status;
  wire [CLASS_W-1:0] cause_event;
  wire [CLASS_W-1:0] cause_fatal;
  wire [UNIT_W-1:0] cause_unit;
  wire [DW-1:0] fault_corrected;
  wire [DW-1:0] fault_recovered;
  wire [DW-1:0] fault_refetched;
  wire [REGION_W-1:0] ecc_region;
  wire [WORD_ADDR_W-1:0] ecc_word;

  rzf_regs_status #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_status (
      .clk              (clk),
      .rst_n            (rst_n),
      .irq_clear        (irq_clear),
      .irq_enable       (irq_enable),
      .fault_clear      (fault_clear),
      .jq_doorbell_err  (jq_doorbell_err),
      .jq_done          (jq_done),
      .jq_done_word0    (jq_done_word0),
      .jq_done_irq      (jq_done_irq),
      .jq_done_bus_err  (jq_done_bus_err),
      .jq_done_err_addr (jq_done_err_addr),
      .jq_halt          (jq_halt),
      .jq_cleared       (jq_cleared),
      .flt_status_set   (flt_status_set),
      .flt_event_valid  (flt_event_valid),
      .flt_event_class  (flt_event_class),
      .flt_fatal_event  (flt_fatal_event),
      .flt_fatal_class  (flt_fatal_class),
      .flt_fatal_unit   (flt_fatal_unit),
      .flt_corrected_inc(flt_corrected_inc),
      .flt_recovered_inc(flt_recovered_inc),
      .flt_refetched_inc(flt_refetched_inc),
      .flt_ecc_log      (flt_ecc_log),
      .flt_ecc_region   (flt_ecc_region),
      .flt_ecc_word     (flt_ecc_word),
      .irq              (irq),
      .irq_status       (irq_status),
      .status_fatal     (status_fatal),
      .jobs_done        (jobs_done),
      .last_status      (last_status),
      .last_err_addr    (last_err_addr),
      .fault_status     (fault_status),
      .cause_event      (cause_event),
      .cause_fatal      (cause_fatal),
      .cause_unit       (cause_unit),
      .fault_corrected  (fault_corrected),
      .fault_recovered  (fault_recovered),
      .fault_refetched  (fault_refetched),
      .ecc_region       (ecc_region),
      .ecc_word         (ecc_word)
  );

  // Safety configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watchdog_limit <= RZF_WATCHDOG_RESET;
      deadline_margin <= RZF_DEADLINE_RESET;
      scrub_interval <= RZF_SCRUB_RESET;
      selftest_run <= 1'b0;
      inj_ctrl <= {DW{1'b0}};
      inj_mask <= {DW{1'b0}};
      inj_addr <= {DW{1'b0}};
    end else begin
      if (watchdog_wr) begin
        watchdog_limit <= watchdog_merged;
      end
      if (deadline_wr) begin
        deadline_margin <= deadline_merged;
      end
      if (scrub_wr) begin
        scrub_interval <= scrub_merged;
      end

      if (selftest_set) begin
        selftest_run <= 1'b1;
      end else if (flt_selftest_done) begin
        selftest_run <= 1'b0;
      end

      // Hardware clears ARM when the flip is made, unless software rewrites it.
      if (wr_sel_inj_ctrl & SAFETY_ON) begin
        inj_ctrl <= merge_bytes(inj_ctrl, axil_w_data, axil_w_strb) & INJ_CTRL_FIELDS;
      end else if (flt_inj_done) begin
        inj_ctrl[RZF_INJ_ARM_BIT] <= 1'b0;
      end
      if (wr_sel_inj_mask & SAFETY_ON) begin
        inj_mask <= merge_bytes(inj_mask, axil_w_data, axil_w_strb);
      end
      if (wr_sel_inj_addr & SAFETY_ON) begin
        inj_addr <= merge_bytes(inj_addr, axil_w_data, axil_w_strb) & INJ_ADDR_FIELDS;
      end
    end
  end

  // Configuration parity
  localparam [DW-1:0] WATCHDOG_RESET = RZF_WATCHDOG_RESET;
  localparam [DW-1:0] DEADLINE_RESET = RZF_DEADLINE_RESET;
  localparam [DW-1:0] SCRUB_RESET = RZF_SCRUB_RESET;
  localparam [LOG2_W-1:0] SIZE_RESET = RZF_RING_LOG2_MIN;
  // Parity of the reset values, bit PAR_SELFTEST down to PAR_CTRL
  localparam [PAR_W-1:0] PAR_RESET = {
    1'b0, ^SCRUB_RESET, ^DEADLINE_RESET, ^WATCHDOG_RESET, ^SIZE_RESET, 1'b0, 1'b0, 1'b0, 1'b0
  };

  wire [PAR_W-1:0] par_now;
  assign par_now[PAR_CTRL] = ctrl_enable ^ ctrl_stop;
  assign par_now[PAR_IRQ_ENABLE] = ^irq_enable;
  assign par_now[PAR_BASE_LO] = ^ring_base_lo;
  assign par_now[PAR_BASE_HI] = ^ring_base_hi;
  assign par_now[PAR_SIZE] = ^ring_log2;
  assign par_now[PAR_WATCHDOG] = ^watchdog_limit;
  assign par_now[PAR_DEADLINE] = ^deadline_margin;
  assign par_now[PAR_SCRUB] = ^scrub_interval;
  assign par_now[PAR_SELFTEST] = selftest_run;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      par_bits  <= PAR_RESET;
      par_err_q <= 1'b0;
    end else begin
      if (ctrl_wr) begin
        par_bits[PAR_CTRL] <= axil_w_data[RZF_CTRL_ENABLE] ^ axil_w_data[RZF_CTRL_STOP_ON_ERROR];
      end
      if (irq_enable_wr) begin
        par_bits[PAR_IRQ_ENABLE] <= ^axil_w_data[RZF_IRQ_W-1:0];
      end
      if (base_lo_wr) begin
        par_bits[PAR_BASE_LO] <= ^base_lo_merged;
      end
      if (base_hi_wr) begin
        par_bits[PAR_BASE_HI] <= ^base_hi_merged;
      end
      if (size_wr) begin
        par_bits[PAR_SIZE] <= ^size_clamped;
      end
      if (watchdog_wr) begin
        par_bits[PAR_WATCHDOG] <= ^watchdog_merged;
      end
      if (deadline_wr) begin
        par_bits[PAR_DEADLINE] <= ^deadline_merged;
      end
      if (scrub_wr) begin
        par_bits[PAR_SCRUB] <= ^scrub_merged;
      end
      if (selftest_set) begin
        par_bits[PAR_SELFTEST] <= 1'b1;
      end else if (flt_selftest_done) begin
        par_bits[PAR_SELFTEST] <= 1'b0;
      end
      par_err_q <= SAFETY_ON & (par_now != par_bits);
    end
  end

  // Performance counters
  wire perf_clear = wr_sel_perf_ctrl & wr_byte0 & axil_w_data[PERF_CLEAR_BIT];
  wire rd_perf_hit;
  wire [DW-1:0] rd_perf_value;
  wire wr_perf_hit;

  rzf_regs_perf u_perf (
      .clk            (clk),
      .rst_n          (rst_n),
      .count_enable   (ctrl_enable),
      .perf_clear     (perf_clear),
      .jq_busy        (jq_busy),
      .perf_score     (perf_score),
      .perf_out       (perf_out),
      .perf_stall_kv  (perf_stall_kv),
      .perf_stall_q   (perf_stall_q),
      .perf_stall_bank(perf_stall_bank),
      .perf_stall_wr  (perf_stall_wr),
      .rd_do          (axil_rd_do),
      .rd_offset      (rd_offset),
      .wr_offset      (wr_offset),
      .rd_perf_hit    (rd_perf_hit),
      .rd_perf_value  (rd_perf_value),
      .wr_perf_hit    (wr_perf_hit)
  );

  // Read mux
  reg [DW-1:0] rd_value_map;
  reg rd_mapped_map;

  always @(*) begin
    rd_value_map  = {DW{1'b0}};
    rd_mapped_map = 1'b1;
    case (rd_offset)
      RZF_R_ID: rd_value_map = RZF_ID_VALUE;
      RZF_R_VERSION: rd_value_map = RZF_VERSION_VALUE;
      RZF_R_BUILD_CFG: rd_value_map = BUILD_CFG_VALUE;
      RZF_R_CTRL: begin
        rd_value_map[RZF_CTRL_ENABLE] = ctrl_enable;
        rd_value_map[RZF_CTRL_STOP_ON_ERROR] = ctrl_stop;
        rd_value_map[RZF_CTRL_ENGINE_RESET] = jq_resetting;
      end
      RZF_R_STATUS: begin
        rd_value_map[RZF_STAT_BUSY] = jq_busy;
        rd_value_map[RZF_STAT_HALTED] = jq_halted;
        rd_value_map[RZF_STAT_RESETTING] = jq_resetting;
        rd_value_map[RZF_STAT_FATAL] = status_fatal;
        rd_value_map[RZF_STAT_QUEUE_EMPTY] = jq_queue_empty;
      end
      RZF_R_IRQ_STATUS: rd_value_map[RZF_IRQ_W-1:0] = irq_status;
      RZF_R_IRQ_ENABLE: rd_value_map[RZF_IRQ_W-1:0] = irq_enable;
      RZF_R_RING_BASE_LO: rd_value_map = {ring_base_lo, {BASE_LSB{1'b0}}};
      RZF_R_RING_BASE_HI: rd_value_map[ADDR_HI_W-1:0] = ring_base_hi;
      RZF_R_RING_SIZE: rd_value_map[LOG2_W-1:0] = ring_log2;
      RZF_R_RING_HEAD: rd_value_map[IDX_W-1:0] = jq_head;
      RZF_R_RING_TAIL: rd_value_map[IDX_W-1:0] = jq_tail;
      RZF_R_JOBS_DONE: rd_value_map = jobs_done;
      RZF_R_LAST_STATUS: rd_value_map = last_status;
      RZF_R_LAST_ERR_ADDR_LO: rd_value_map = last_err_addr[DW-1:0];
      RZF_R_LAST_ERR_ADDR_HI: rd_value_map[ADDR_HI_W-1:0] = last_err_addr[RZF_ADDR_W-1:DW];
      RZF_R_FAULT_STATUS: rd_value_map[RZF_FS_W-1:0] = fault_status;
      RZF_R_FAULT_CAUSE: begin
        rd_value_map[RZF_CAUSE_EVENT_LSB+:CLASS_W] = cause_event;
        rd_value_map[RZF_CAUSE_FATAL_CLASS_LSB+:CLASS_W] = cause_fatal;
        rd_value_map[RZF_CAUSE_FATAL_UNIT_LSB+:UNIT_W] = cause_unit;
      end
      RZF_R_FAULT_CORRECTED: rd_value_map = fault_corrected;
      RZF_R_FAULT_RECOVERED: rd_value_map = fault_recovered;
      RZF_R_FAULT_REFETCHED: rd_value_map = fault_refetched;
      RZF_R_FAULT_ECC_ADDR: begin
        rd_value_map[RZF_ECC_ADDR_WORD_LSB+:WORD_ADDR_W] = ecc_word;
        rd_value_map[RZF_ECC_ADDR_REGION_LSB+:REGION_W]  = ecc_region;
      end
      RZF_R_WATCHDOG_LIMIT: rd_value_map = watchdog_limit;
      RZF_R_DEADLINE_MARGIN: rd_value_map = deadline_margin;
      RZF_R_SCRUB_INTERVAL: rd_value_map = scrub_interval;
      RZF_R_SELFTEST: begin
        rd_value_map[RZF_SELFTEST_START] = selftest_run;
        rd_value_map[RZF_SELFTEST_PASS_LSB+:RZF_LS_ST_UNITS] = SAFETY_ON ? flt_selftest_pass : {RZF_LS_ST_UNITS{1'b0}};
        rd_value_map[RZF_SELFTEST_FAIL_LSB+:RZF_LS_ST_UNITS] = SAFETY_ON ? flt_selftest_fail : {RZF_LS_ST_UNITS{1'b0}};
      end
      RZF_R_INJ_CTRL: rd_value_map = inj_ctrl;
      RZF_R_INJ_MASK: rd_value_map = inj_mask;
      RZF_R_INJ_ADDR: rd_value_map = inj_addr;
      RZF_R_PERF_CTRL: rd_value_map = {DW{1'b0}};
      default: begin
        rd_mapped_map = rd_perf_hit;
        rd_value_map  = rd_perf_value;
      end
    endcase
  end

  // Without the safety layer the fault block reads 0 apart from the two
  // FAULT_STATUS bits that every build keeps.
  wire rd_fault_block = (rd_offset >= RZF_R_FAULT_STATUS) & (rd_offset <= RZF_R_INJ_ADDR);
  wire rd_fault_status = rd_offset == RZF_R_FAULT_STATUS;
  assign rd_value  = (SAFETY_ON | ~rd_fault_block | rd_fault_status) ? rd_value_map : {DW{1'b0}};
  assign rd_mapped = rd_mapped_map;

  // Write response decode
  reg wr_mapped_map;
  always @(*) begin
    case (wr_offset)
      RZF_R_ID, RZF_R_VERSION, RZF_R_BUILD_CFG, RZF_R_CTRL, RZF_R_STATUS, RZF_R_IRQ_STATUS,
      RZF_R_IRQ_ENABLE, RZF_R_RING_BASE_LO, RZF_R_RING_BASE_HI, RZF_R_RING_SIZE, RZF_R_RING_HEAD,
      RZF_R_RING_TAIL, RZF_R_JOBS_DONE, RZF_R_LAST_STATUS, RZF_R_LAST_ERR_ADDR_LO,
      RZF_R_LAST_ERR_ADDR_HI, RZF_R_FAULT_STATUS, RZF_R_FAULT_CAUSE, RZF_R_FAULT_CORRECTED,
      RZF_R_FAULT_RECOVERED, RZF_R_FAULT_REFETCHED, RZF_R_FAULT_ECC_ADDR, RZF_R_WATCHDOG_LIMIT,
      RZF_R_DEADLINE_MARGIN, RZF_R_SCRUB_INTERVAL, RZF_R_SELFTEST, RZF_R_INJ_CTRL, RZF_R_INJ_MASK,
      RZF_R_INJ_ADDR, RZF_R_PERF_CTRL:
      wr_mapped_map = 1'b1;
      default: wr_mapped_map = wr_perf_hit;
    endcase
  end
  assign wr_mapped = wr_mapped_map;

  // Outputs
  assign reg_enable = ctrl_enable;
  assign reg_stop_on_error = ctrl_stop;
  assign reg_eng_reset = ctrl_wr & axil_w_data[RZF_CTRL_ENGINE_RESET];
  assign reg_resume = ctrl_wr & axil_w_data[RZF_CTRL_RESUME];
  assign reg_ring_base = {ring_base_hi, ring_base_lo, {BASE_LSB{1'b0}}};
  assign reg_ring_log2 = ring_log2;
  assign reg_ring_size_wr = wr_sel_size & wr_byte0 & ring_cfg_open;
  assign reg_tail_wr = wr_sel_tail & (|axil_w_strb[TAIL_BYTES-1:0]);
  assign reg_tail_value = tail_merged;

  assign reg_watchdog_limit = SAFETY_ON ? watchdog_limit : {DW{1'b0}};
  assign reg_deadline_margin = SAFETY_ON ? deadline_margin : {DW{1'b0}};
  assign reg_scrub_interval = SAFETY_ON ? scrub_interval : {DW{1'b0}};
  assign reg_selftest_run = SAFETY_ON & selftest_run;
  assign reg_inj_ctrl = SAFETY_ON ? inj_ctrl : {DW{1'b0}};
  assign reg_inj_mask = SAFETY_ON ? inj_mask : {DW{1'b0}};
  assign reg_inj_addr = SAFETY_ON ? inj_addr : {DW{1'b0}};
  assign reg_par_err = SAFETY_ON & par_err_q;

endmodule
