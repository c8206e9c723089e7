// Performance counter bank of the register file: eight 64-bit counters that
// count while CTRL.ENABLE is set, with their read decode. A read of a low
// word latches the high word of the same counter.
module rzf_regs_perf (
    clk,
    rst_n,
    count_enable,
    perf_clear,
    jq_busy,
    perf_score,
    perf_out,
    perf_stall_kv,
    perf_stall_q,
    perf_stall_bank,
    perf_stall_wr,
    rd_do,
    rd_offset,
    wr_offset,
    rd_perf_hit,
    rd_perf_value,
    wr_perf_hit
);
  `include "rzf_params.vh"
  `include "rzf_regs.vh"

  localparam AW = RZF_AXIL_ADDR_W;
  localparam DW = RZF_AXIL_DATA_W;
  localparam PERF_INC_W = 2;
  localparam [AW-1:0] PERF_STRIDE = 12'h008;
  localparam [AW-1:0] PERF_HI_OFFSET = 12'h004;
  localparam PERF_INDEX_W = 3;
  localparam PERF_INDEX_LSB = 3;
  localparam PERF_HI_BIT = 2;
  localparam [AW-1:0] PERF_SPAN = 2 * RZF_PERF_COUNTERS * PERF_HI_OFFSET;

  input wire clk;
  input wire rst_n;
  input wire count_enable;
  input wire perf_clear;
  input wire jq_busy;
  input wire perf_score;
  input wire perf_out;
  input wire perf_stall_kv;
  input wire perf_stall_q;
  input wire perf_stall_bank;
  input wire perf_stall_wr;
  input wire rd_do;
  input wire [AW-1:0] rd_offset;
  input wire [AW-1:0] wr_offset;
  output wire rd_perf_hit;
  output wire [DW-1:0] rd_perf_value;
  output wire wr_perf_hit;

  // Counters
  wire [RZF_PERF_COUNTERS-1:0] perf_event = {
    1'b0, perf_stall_wr, perf_stall_bank, perf_stall_q, perf_stall_kv, perf_out, perf_score, jq_busy
  };
  wire [PERF_INC_W-1:0] perf_macs_inc = {1'b0, perf_score} + {1'b0, perf_out};
  wire [DW*RZF_PERF_COUNTERS-1:0] perf_lo;
  wire [DW*RZF_PERF_COUNTERS-1:0] perf_hi;

  genvar counter;
  generate
    for (counter = 0; counter < RZF_PERF_COUNTERS; counter = counter + 1) begin : g_perf
      localparam [AW-1:0] LO_OFFSET = RZF_R_PERF_BUSY_LO + counter * PERF_STRIDE;
      wire [PERF_INC_W-1:0] raw_inc = (counter == RZF_PERF_COUNTERS - 1) ? perf_macs_inc : {1'b0, perf_event[counter]};

      rzf_perf_counter u_counter (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (perf_clear),
          .increment (count_enable ? raw_inc : {PERF_INC_W{1'b0}}),
          .latch     (rd_do & (rd_offset == LO_OFFSET)),
          .count_lo  (perf_lo[DW*counter+:DW]),
          .latched_hi(perf_hi[DW*counter+:DW])
      );
    end
  endgenerate

  // Read decode
  wire [AW-1:0] rd_perf_rel = rd_offset - RZF_R_PERF_BUSY_LO;
  wire [AW-1:0] wr_perf_rel = wr_offset - RZF_R_PERF_BUSY_LO;
  wire [PERF_INDEX_W-1:0] rd_perf_index = rd_perf_rel[PERF_INDEX_LSB+:PERF_INDEX_W];

  assign rd_perf_hit = rd_perf_rel < PERF_SPAN;
  assign wr_perf_hit = wr_perf_rel < PERF_SPAN;
  assign rd_perf_value =
      rd_perf_rel[PERF_HI_BIT] ? perf_hi[DW*rd_perf_index+:DW] : perf_lo[DW*rd_perf_index+:DW];

endmodule
