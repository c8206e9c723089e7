// No K tile command is offered in the cycle after eng_clear (the assumption
// of the proof replay_kt)
module rzf_formal_seq_ktile (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic ktile_valid
);

  // Reset in the first cycle
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb if (first_cycle) assume (!rst_n);

  logic clear_seen = 1'b0;
  always_ff @(posedge clk) clear_seen <= eng_clear;

  always @(posedge clk) begin
    if (!first_cycle && clear_seen) begin
      f_ktile_cleared : assert (!ktile_valid);
    end
  end

endmodule
