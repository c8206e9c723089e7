// Reset synchronizer, asynchronous assert and synchronous release
module rzf_reset_sync #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_n,
    output wire sync_rst_n
);

  // The last stage is the block's asynchronous reset while the chain itself
  // is clocked, which is what a reset synchronizer is for.
  /* verilator lint_off SYNCASYNCNET */
  reg [STAGES-1:0] sync_chain;
  /* verilator lint_on SYNCASYNCNET */

  generate
    if (STAGES < 2) begin : g_stages_check
      rzf_reset_sync_error_fewer_than_two_stages u_stages_error ();
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_chain <= {STAGES{1'b0}};
    end else begin
      sync_chain <= {sync_chain[STAGES-2:0], 1'b1};
    end
  end

  assign sync_rst_n = sync_chain[STAGES-1];

endmodule
