// Synchronous flop FIFO with valid/ready on both sides and a synchronous
// clear. The pointers carry one wrap bit, so full and empty come straight from
// comparing them, and a push and a pop can both happen in every cycle while
// the FIFO is neither full nor empty. in_ready is held low in reset and until
// the first clock edge after it, so no word is taken while the block is in
// reset. A clear empties the FIFO and refuses the word offered in the same
// cycle.
module rzf_fifo_clear #(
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
    output wire [WIDTH-1:0] out_data,
    output wire [$clog2(DEPTH):0] count
);

  localparam INDEX_BITS = $clog2(DEPTH);

  reg fifo_ready_enable;
  reg [INDEX_BITS:0] fifo_wr_ptr;
  reg [INDEX_BITS:0] fifo_rd_ptr;
  reg [WIDTH-1:0] fifo_mem[0:DEPTH-1];

  wire fifo_push = in_valid & in_ready;
  wire fifo_pop = out_valid & out_ready;
  wire fifo_same_index = fifo_wr_ptr[INDEX_BITS-1:0] == fifo_rd_ptr[INDEX_BITS-1:0];
  wire fifo_same_wrap = fifo_wr_ptr[INDEX_BITS] == fifo_rd_ptr[INDEX_BITS];

  generate
    if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_depth_check
      rzf_fifo_error_depth_not_power_of_two u_depth_error ();
    end
  endgenerate

  // Pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_ready_enable <= 1'b0;
      fifo_wr_ptr <= {(INDEX_BITS + 1) {1'b0}};
      fifo_rd_ptr <= {(INDEX_BITS + 1) {1'b0}};
    end else if (clear) begin
      fifo_ready_enable <= 1'b1;
      fifo_wr_ptr <= {(INDEX_BITS + 1) {1'b0}};
      fifo_rd_ptr <= {(INDEX_BITS + 1) {1'b0}};
    end else begin
      fifo_ready_enable <= 1'b1;
      if (fifo_push) begin
        fifo_wr_ptr <= fifo_wr_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_ptr <= fifo_rd_ptr + 1'b1;
      end
    end
  end

  // Storage
  always @(posedge clk) begin
    if (fifo_push) begin
      fifo_mem[fifo_wr_ptr[INDEX_BITS-1:0]] <= in_data;
    end
  end

  assign in_ready = fifo_ready_enable & ~clear & ~(fifo_same_index & ~fifo_same_wrap);
  assign out_valid = ~(fifo_same_index & fifo_same_wrap);
  assign out_data = fifo_mem[fifo_rd_ptr[INDEX_BITS-1:0]];
  assign count = fifo_wr_ptr - fifo_rd_ptr;

endmodule
