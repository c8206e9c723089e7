// A PE netlist placed PE_COUNT times as a hierarchical block, on random operands
`timescale 1ns/1ps
module pe_count_tb;
  localparam int COUNT = `PE_COUNT;
  localparam int CYCLES = 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [63:0] stimulus = 64'h9e37_79b9_7f4a_7c15;
  logic [31:0] acc[COUNT];
  logic [31:0] fold;

  always #1 clk = ~clk;

  genvar index;
  generate
    for (index = 0; index < COUNT; index++) begin : g_pe
      rzf_score_pe u_pe (
          .clk     (clk),
          .rst_n   (rst_n),
          .in_q    (stimulus ^ 64'(index)),
          .in_k    ({stimulus[31:0], stimulus[63:32]}),
          .in_valid(stimulus[index%64]),
          .in_first(stimulus[(index+7)%64] & stimulus[3]),
          .out_acc (acc[index])
      );
    end
  endgenerate

  always @(posedge clk) stimulus <= {stimulus[62:0], stimulus[63] ^ stimulus[62] ^ stimulus[60] ^ stimulus[59]};

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) @(posedge clk);
    fold = '0;
    for (int i = 0; i < COUNT; i++) fold ^= acc[i];
    $display("PE_COUNT %0d fold %h", COUNT, fold);
    $finish;
  end
endmodule
