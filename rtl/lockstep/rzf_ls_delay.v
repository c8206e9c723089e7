// Delay line of a lockstep pair, DEPTH flops deep, reset to zero
module rzf_ls_delay #(
    parameter WIDTH = 1,
    parameter DEPTH = 2
) (
    input wire clk,
    input wire rst_n,
    input wire [WIDTH-1:0] delay_in,
    output wire [WIDTH-1:0] delay_out
);

  reg [WIDTH-1:0] delay_stage[0:DEPTH-1];

  integer stage;

  generate
    if (DEPTH < 1) begin : g_depth_check
      rzf_ls_delay_error_depth_below_one u_depth_error ();
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < DEPTH; stage = stage + 1) begin
        delay_stage[stage] <= {WIDTH{1'b0}};
      end
    end else begin
      delay_stage[0] <= delay_in;
      for (stage = 1; stage < DEPTH; stage = stage + 1) begin
        delay_stage[stage] <= delay_stage[stage-1];
      end
    end
  end

  assign delay_out = delay_stage[DEPTH-1];

endmodule
