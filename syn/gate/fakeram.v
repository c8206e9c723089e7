// Functional models of the fakeram7 macros for the gate-level simulations

// The platform's own models are empty black boxes. The read data changes only
// on a read, as in our behavioural RAM, and the array starts at X.
module fakeram7_256x256 (
    output reg [255:0] rd_out,
    input [7:0] addr_in,
    input we_in,
    input [255:0] wd_in,
    input clk,
    input ce_in
);
  reg [255:0] macro_mem[0:255];

  always @(posedge clk) begin
    if (ce_in & we_in) macro_mem[addr_in] <= wd_in;
    if (ce_in & ~we_in) rd_out <= macro_mem[addr_in];
  end
endmodule

module fakeram7_256x32 (
    output reg [31:0] rd_out,
    input [7:0] addr_in,
    input we_in,
    input [31:0] wd_in,
    input clk,
    input ce_in
);
  reg [31:0] macro_mem[0:255];

  always @(posedge clk) begin
    if (ce_in & we_in) macro_mem[addr_in] <= wd_in;
    if (ce_in & ~we_in) rd_out <= macro_mem[addr_in];
  end
endmodule
