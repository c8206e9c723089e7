// Three ASAP7 reset flops in a chain against an RTL shift register
`timescale 1ns/1ps
module flop_chain_tb;
  reg clk = 0;
  reg rst_n = 0;
  reg din = 0;
  wire qn0, qn1, qn2, d1, d2;
  reg [2:0] ref_q;
  integer cycle;
  integer bad = 0;

  DFFASRHQNx1_ASAP7_75t_R u_f0 (.QN(qn0), .D(din), .RESETN(rst_n), .SETN(1'b1), .CLK(clk));
  INVx1_ASAP7_75t_R u_i0 (.Y(d1), .A(qn0));
  DFFASRHQNx1_ASAP7_75t_R u_f1 (.QN(qn1), .D(d1), .RESETN(rst_n), .SETN(1'b1), .CLK(clk));
  INVx1_ASAP7_75t_R u_i1 (.Y(d2), .A(qn1));
  DFFASRHQNx1_ASAP7_75t_R u_f2 (.QN(qn2), .D(d2), .RESETN(rst_n), .SETN(1'b1), .CLK(clk));

  always @(posedge clk or negedge rst_n)
    if (!rst_n) ref_q <= 3'b000;
    else ref_q <= {ref_q[1:0], din};

  always #1 clk = ~clk;

  initial begin
    repeat (2) @(posedge clk);
    #0.3 rst_n = 1;
    for (cycle = 0; cycle < 40; cycle = cycle + 1) begin
      @(negedge clk) din = $random;
      @(posedge clk) #0.5;
      if ({~qn2, ~qn1, ~qn0} !== ref_q) begin
        bad = bad + 1;
        $display("cycle %0d gate %b%b%b ref %b", cycle, ~qn2, ~qn1, ~qn0, ref_q);
      end
    end
    $display("FLOP_CHAIN mismatches %0d of 40", bad);
    $finish;
  end
endmodule
