// Flop FIFO of the softmax unit: rzf_fifo with a synchronous clear for
// flt_flush. A clear empties the queue and refuses the word offered in the
// same cycle.
module rzf_softmax_queue #(
    parameter WIDTH = 32,
    parameter DEPTH = 4
) (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire in_valid,
    output wire in_ready,
    input wire [WIDTH-1:0] in_data,
    output wire out_valid,
    input wire out_ready,
    output wire [WIDTH-1:0] out_data
);

  localparam INDEX_BITS = $clog2(DEPTH);

  reg queue_ready_enable;
  reg [INDEX_BITS:0] queue_wr_ptr;
  reg [INDEX_BITS:0] queue_rd_ptr;
  reg [WIDTH-1:0] queue_mem[0:DEPTH-1];

  wire queue_push = in_valid & in_ready;
  wire queue_pop = out_valid & out_ready;
  wire queue_same_index = queue_wr_ptr[INDEX_BITS-1:0] == queue_rd_ptr[INDEX_BITS-1:0];
  wire queue_same_wrap = queue_wr_ptr[INDEX_BITS] == queue_rd_ptr[INDEX_BITS];

  generate
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
      rzf_softmax_queue_error_depth_not_power_of_two u_depth_error ();
    end
  endgenerate

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_ready_enable <= 1'b0;
      queue_wr_ptr <= {(INDEX_BITS + 1) {1'b0}};
      queue_rd_ptr <= {(INDEX_BITS + 1) {1'b0}};
    end else if (clear) begin
      queue_ready_enable <= 1'b1;
      queue_wr_ptr <= {(INDEX_BITS + 1) {1'b0}};
      queue_rd_ptr <= {(INDEX_BITS + 1) {1'b0}};
    end else begin
      queue_ready_enable <= 1'b1;
      if (queue_push) begin
        queue_wr_ptr <= queue_wr_ptr + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_ptr <= queue_rd_ptr + 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (queue_push) begin
      queue_mem[queue_wr_ptr[INDEX_BITS-1:0]] <= in_data;
    end
  end

  assign in_ready  = queue_ready_enable & ~clear & ~(queue_same_index & ~queue_same_wrap);
  assign out_valid = ~(queue_same_index & queue_same_wrap);
  assign out_data  = queue_mem[queue_rd_ptr[INDEX_BITS-1:0]];

endmodule
