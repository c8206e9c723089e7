// Behavioural one-port RAM
module rzf_sram_1p_model #(
    parameter DEPTH = 256,
    parameter WIDTH = 256
) (
    input wire clk,
    input wire ce,
    input wire we,
    input wire [$clog2(DEPTH)-1:0] addr,
    input wire [WIDTH-1:0] wdata,
    output reg [WIDTH-1:0] rdata
);

  // The array has no reset and powers up random in simulation.
  reg [WIDTH-1:0] model_mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce & we) begin
      model_mem[addr] <= wdata;
    end
  end

  always @(posedge clk) begin
    if (ce & ~we) begin
      rdata <= model_mem[addr];
    end
  end

endmodule
