// Functional models of the ASAP7 flops for the Verilator gate build
//
// In Verilator 5.052 the vendor models' sequential UDPs update in the active
// region, so a flop whose D comes from another flop takes that flop's new
// value on the same edge. These models update with nonblocking assignments
// instead. Icarus keeps the vendor models. The set input wins when both
// asynchronous inputs are low, as in the vendor table, but a release of SETN
// while RESETN stays low is not seen until the next edge, which the netlists
// never do because they tie one of the two high.

module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input RESETN,
    input SETN,
    input CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN)
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
endmodule

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(posedge CLK) Q <= D;
endmodule

module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input D,
    input CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input D,
    input CLK
);
  always @(negedge CLK) Q <= D;
endmodule
