// Completion record of the running job, the record awaiting its write
// response and the completion events to the register file. The record is
// formed from the running job's flops, which stop changing once it is offered.
module rzf_jobq_record (
    clk,
    rst_n,
    desc_irq,
    desc_tag,
    record_addr,
    run_status,
    run_err_addr,
    run_nan,
    run_overflow,
    run_corrected,
    run_masked,
    run_cycles,
    run_recoveries,
    run_idx,
    cpl_fire,
    record_direct,
    cpl_addr,
    cpl_data,
    cpl_done,
    cpl_err,
    out_pending,
    jq_done,
    jq_done_word0,
    jq_done_irq,
    jq_done_bus_err,
    jq_done_err_addr,
    rec_state
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_regs.vh"
  `include "rzf_status.vh"

  localparam IDX_W = RZF_RING_IDX_W;
  localparam WORD_W = RZF_DESC_WORD_W;
  localparam ADDR_HI_W = RZF_ADDR_W - WORD_W;
  localparam CPL_WORDS = RZF_AXI_DATA_W / WORD_W;
  localparam CPL_USED_WORDS = 8;
  localparam STATE_W = 6 + 3 * RZF_ADDR_W + 2 * WORD_W;

  input wire clk;
  input wire rst_n;
  input wire desc_irq;
  input wire [WORD_W-1:0] desc_tag;
  input wire [RZF_ADDR_W-1:0] record_addr;
  input wire [RZF_STATUS_W-1:0] run_status;
  input wire [RZF_ADDR_W-1:0] run_err_addr;
  input wire run_nan;
  input wire run_overflow;
  input wire run_corrected;
  input wire [WORD_W-1:0] run_masked;
  input wire [WORD_W-1:0] run_cycles;
  input wire [WORD_W-1:0] run_recoveries;
  input wire [IDX_W-1:0] run_idx;
  input wire cpl_fire;
  input wire record_direct;
  output wire [RZF_ADDR_W-1:0] cpl_addr;
  output wire [RZF_AXI_DATA_W-1:0] cpl_data;
  input wire cpl_done;
  input wire cpl_err;
  output wire out_pending;
  output wire jq_done;
  output wire [WORD_W-1:0] jq_done_word0;
  output wire jq_done_irq;
  output wire jq_done_bus_err;
  output wire [RZF_ADDR_W-1:0] jq_done_err_addr;
  output wire [STATE_W-1:0] rec_state;

  // Record awaiting its response
  reg out_pending_q;
  reg [WORD_W-1:0] out_word0;
  reg out_irq;
  reg out_bus_err;
  reg [RZF_ADDR_W-1:0] out_err_addr;
  reg [RZF_ADDR_W-1:0] out_addr;

  // Events to the register file
  reg done_q;
  reg [WORD_W-1:0] done_word0_q;
  reg done_irq_q;
  reg done_bus_err_q;
  reg [RZF_ADDR_W-1:0] done_err_addr_q;

  // Record contents
  wire out_answered = out_pending_q & cpl_done;

  wire [WORD_W-1:0] record_word0;
  assign record_word0[RZF_STATUS_W-1:0] = run_status;
  assign record_word0[RZF_CPL_NAN_BIT] = run_nan;
  assign record_word0[RZF_CPL_MASKED_BIT] = run_masked != 0;
  assign record_word0[RZF_CPL_OVERFLOW_BIT] = run_overflow;
  assign record_word0[RZF_CPL_RECOVERED_BIT] = run_recoveries != 0;
  assign record_word0[RZF_CPL_CORRECTED_BIT] = run_corrected;
  assign record_word0[WORD_W-1:RZF_CPL_CORRECTED_BIT+1] = {(WORD_W - RZF_CPL_CORRECTED_BIT - 1) {1'b0}};

  wire record_bus_err = (run_status == RZF_ST_READ_ERROR) | (run_status == RZF_ST_WRITE_ERROR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pending_q <= 1'b0;
      out_word0 <= {WORD_W{1'b0}};
      out_irq <= 1'b0;
      out_bus_err <= 1'b0;
      out_err_addr <= {RZF_ADDR_W{1'b0}};
      out_addr <= {RZF_ADDR_W{1'b0}};
      done_q <= 1'b0;
      done_word0_q <= {WORD_W{1'b0}};
      done_irq_q <= 1'b0;
      done_bus_err_q <= 1'b0;
      done_err_addr_q <= {RZF_ADDR_W{1'b0}};
    end else begin
      done_q <= out_answered | record_direct;

      if (cpl_fire) begin
        out_pending_q <= 1'b1;
        out_word0 <= record_word0;
        out_irq <= desc_irq;
        out_bus_err <= record_bus_err;
        out_err_addr <= run_err_addr;
        out_addr <= record_addr;
      end else if (out_answered) begin
        out_pending_q <= 1'b0;
      end

      // A failed record write is reported as a write error on the record.
      if (record_direct) begin
        done_word0_q <= record_word0;
        done_irq_q <= desc_irq;
        done_bus_err_q <= record_bus_err;
        done_err_addr_q <= run_err_addr;
      end else if (out_answered) begin
        done_word0_q <= cpl_err ? {out_word0[WORD_W-1:RZF_STATUS_W], RZF_ST_WRITE_ERROR} : out_word0;
        done_irq_q <= out_irq;
        done_bus_err_q <= out_bus_err | cpl_err;
        done_err_addr_q <= cpl_err ? out_addr : out_err_addr;
      end
    end
  end

  // Outputs
  assign cpl_addr = record_addr;
  assign cpl_data = {
    {(CPL_WORDS - CPL_USED_WORDS) * WORD_W{1'b0}},
    run_recoveries,
    run_cycles,
    {{(WORD_W - ADDR_HI_W) {1'b0}}, run_err_addr[RZF_ADDR_W-1:WORD_W]},
    run_err_addr[WORD_W-1:0],
    run_masked,
    {{(WORD_W - IDX_W) {1'b0}}, run_idx},
    desc_tag,
    record_word0
  };

  assign out_pending = out_pending_q;
  assign jq_done = done_q;
  assign jq_done_word0 = done_word0_q;
  assign jq_done_irq = done_irq_q;
  assign jq_done_bus_err = done_bus_err_q;
  assign jq_done_err_addr = done_err_addr_q;

  assign rec_state = {
    out_pending_q,
    out_word0,
    out_irq,
    out_bus_err,
    out_err_addr,
    out_addr,
    done_q,
    done_word0_q,
    done_irq_q,
    done_bus_err_q,
    done_err_addr_q
  };

endmodule
