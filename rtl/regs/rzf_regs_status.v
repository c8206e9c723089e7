// Status and log registers of the register file: IRQ_STATUS and irq,
// STATUS.FATAL, the queue results and the fault log. Hardware events set
// them, and software only clears the W1C bits. Fault events count only with
// the safety layer.
module rzf_regs_status #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    irq_clear,
    irq_enable,
    fault_clear,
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
    irq,
    irq_status,
    status_fatal,
    jobs_done,
    last_status,
    last_err_addr,
    fault_status,
    cause_event,
    cause_fatal,
    cause_unit,
    fault_corrected,
    fault_recovered,
    fault_refetched,
    ecc_region,
    ecc_word
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_regs.vh"
  `include "rzf_status.vh"

  localparam DW = RZF_AXIL_DATA_W;
  localparam CLASS_W = RZF_FCLASS_W;
  localparam UNIT_W = RZF_CAUSE_FATAL_UNIT_W;
  localparam REGION_W = RZF_ECC_ADDR_REGION_W;
  localparam WORD_ADDR_W = RZF_ECC_ADDR_WORD_W;

  localparam SAFETY_ON = (RZF_HAS_SAFETY != 0);
  localparam [RZF_FS_W-1:0] FS_ALWAYS = (1 << RZF_FS_UNCORRECTABLE) | (1 << RZF_FS_DEADLINE);
  localparam [RZF_FS_W-1:0] FS_STORED = SAFETY_ON ? {RZF_FS_W{1'b1}} : FS_ALWAYS;

  input wire clk;
  input wire rst_n;
  input wire [RZF_IRQ_W-1:0] irq_clear;
  input wire [RZF_IRQ_W-1:0] irq_enable;
  input wire [RZF_FS_W-1:0] fault_clear;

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

  output reg irq;
  output reg [RZF_IRQ_W-1:0] irq_status;
  output reg status_fatal;
  output reg [DW-1:0] jobs_done;
  output reg [DW-1:0] last_status;
  output reg [RZF_ADDR_W-1:0] last_err_addr;
  output reg [RZF_FS_W-1:0] fault_status;
  output reg [CLASS_W-1:0] cause_event;
  output reg [CLASS_W-1:0] cause_fatal;
  output reg [UNIT_W-1:0] cause_unit;
  output reg [DW-1:0] fault_corrected;
  output reg [DW-1:0] fault_recovered;
  output reg [DW-1:0] fault_refetched;
  output reg [REGION_W-1:0] ecc_region;
  output reg [WORD_ADDR_W-1:0] ecc_word;

  function [DW-1:0] saturating_inc;
    input [DW-1:0] value;
    begin
      saturating_inc = (&value) ? value : value + 1'b1;
    end
  endfunction

  // Hardware events, where fault inputs count only with the safety layer
  wire done_error = jq_done & (jq_done_word0[RZF_STATUS_W-1:0] != RZF_ST_OK);
  wire safe_event = SAFETY_ON & flt_event_valid;
  wire safe_fatal = SAFETY_ON & flt_fatal_event;
  wire [RZF_IRQ_W-1:0] irq_set;
  assign irq_set[RZF_IRQ_JOB_DONE] = jq_done & jq_done_irq;
  assign irq_set[RZF_IRQ_JOB_ERROR] = done_error;
  assign irq_set[RZF_IRQ_HALT] = jq_halt;
  assign irq_set[RZF_IRQ_FATAL] = safe_fatal;
  assign irq_set[RZF_IRQ_FAULT_EVENT] = safe_event;
  assign irq_set[RZF_IRQ_DOORBELL_ERROR] = jq_doorbell_err;

  wire [RZF_IRQ_W-1:0] irq_status_nxt = (irq_status & ~irq_clear) | irq_set;

  // Interrupt, fatal flag and queue results
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_fatal <= 1'b0;
      irq_status <= {RZF_IRQ_W{1'b0}};
      irq <= 1'b0;
      jobs_done <= {DW{1'b0}};
      last_status <= {DW{1'b0}};
      last_err_addr <= {RZF_ADDR_W{1'b0}};
    end else begin
      if (safe_fatal) begin
        status_fatal <= 1'b1;
      end else if (jq_cleared) begin
        status_fatal <= 1'b0;
      end

      irq_status <= irq_status_nxt;
      irq <= |(irq_status & irq_enable);

      if (jq_cleared) begin
        jobs_done <= {DW{1'b0}};
        last_status <= {DW{1'b0}};
        last_err_addr <= {RZF_ADDR_W{1'b0}};
      end else if (jq_done) begin
        jobs_done   <= jobs_done + 1'b1;
        last_status <= jq_done_word0;
        if (jq_done_bus_err) begin
          last_err_addr <= jq_done_err_addr;
        end
      end
    end
  end

  // Fault log
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_status <= {RZF_FS_W{1'b0}};
      cause_event <= {CLASS_W{1'b0}};
      cause_fatal <= {CLASS_W{1'b0}};
      cause_unit <= {UNIT_W{1'b0}};
      fault_corrected <= {DW{1'b0}};
      fault_recovered <= {DW{1'b0}};
      fault_refetched <= {DW{1'b0}};
      ecc_region <= {REGION_W{1'b0}};
      ecc_word <= {WORD_ADDR_W{1'b0}};
    end else begin
      fault_status <= ((fault_status & ~fault_clear) | flt_status_set) & FS_STORED;

      if (safe_event) begin
        cause_event <= flt_event_class;
      end
      if (safe_fatal) begin
        cause_fatal <= flt_fatal_class;
        cause_unit  <= flt_fatal_unit;
      end
      if (SAFETY_ON & flt_corrected_inc) begin
        fault_corrected <= saturating_inc(fault_corrected);
      end
      if (SAFETY_ON & flt_recovered_inc) begin
        fault_recovered <= saturating_inc(fault_recovered);
      end
      if (SAFETY_ON & flt_refetched_inc) begin
        fault_refetched <= saturating_inc(fault_refetched);
      end
      if (SAFETY_ON & flt_ecc_log) begin
        ecc_region <= flt_ecc_region;
        ecc_word   <= flt_ecc_word;
      end
    end
  end

endmodule
