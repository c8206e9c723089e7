// 64-bit performance counter with a latched high word
module rzf_perf_counter (
    clk,
    rst_n,
    clear,
    increment,
    latch,
    count_lo,
    latched_hi
);
  `include "rzf_params.vh"

  localparam INC_W = 2;
  localparam HALF_W = RZF_AXIL_DATA_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire [INC_W-1:0] increment;
  input wire latch;
  output wire [HALF_W-1:0] count_lo;
  output wire [HALF_W-1:0] latched_hi;

  reg [HALF_W-1:0] perf_lo;
  reg [HALF_W-1:0] perf_hi;
  reg perf_carry;
  reg [HALF_W-1:0] perf_latch;

  // The carry out of the low word is registered and reaches the high word a
  // cycle later, so no stage holds more than a 32-bit add.
  wire [HALF_W:0] perf_lo_sum = {1'b0, perf_lo} + {{(HALF_W + 1 - INC_W) {1'b0}}, increment};
  wire [HALF_W-1:0] perf_hi_sum = perf_hi + {{(HALF_W - 1) {1'b0}}, perf_carry};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_lo <= {HALF_W{1'b0}};
      perf_hi <= {HALF_W{1'b0}};
      perf_carry <= 1'b0;
    end else if (clear) begin
      perf_lo <= {HALF_W{1'b0}};
      perf_hi <= {HALF_W{1'b0}};
      perf_carry <= 1'b0;
    end else begin
      perf_lo <= perf_lo_sum[HALF_W-1:0];
      perf_carry <= perf_lo_sum[HALF_W];
      perf_hi <= perf_hi_sum;
    end
  end

  // High word latch. It takes the pending carry too, so a LO then HI read
  // pair stays consistent.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_latch <= {HALF_W{1'b0}};
    end else if (latch) begin
      perf_latch <= perf_hi_sum;
    end
  end

  assign count_lo   = perf_lo;
  assign latched_hi = perf_latch;

endmodule
