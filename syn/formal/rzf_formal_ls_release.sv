// Mutant row 57 against the release queue as written: every entry resets to
// all ones. Both copies take the same inputs, and the proof script gives the
// entry flops of u_mutant their reset value after elaboration.
module rzf_formal_ls_release (
    clk,
    rst_n,
    rel_clear,
    rel_pass,
    in_valid,
    in_data,
    out_ready
);
  localparam WIDTH = 8;
  localparam LATENCY = 4;
  localparam DEPTH = LATENCY + 1;

  input wire clk;
  input wire rst_n;
  input wire rel_clear;
  input wire rel_pass;
  input wire in_valid;
  input wire [WIDTH-1:0] in_data;
  input wire out_ready;

  // Reset in the first cycle
  reg first_cycle = 1'b1;
  always @(posedge clk) first_cycle <= 1'b0;
  always @(*) if (first_cycle) assume (!rst_n);

  wire gold_in_ready;
  wire gold_out_valid;
  wire [WIDTH-1:0] gold_out_data;
  wire gold_rel_empty;
  wire mutant_in_ready;
  wire mutant_out_valid;
  wire [WIDTH-1:0] mutant_out_data;
  wire mutant_rel_empty;

  rzf_ls_release #(
      .WIDTH  (WIDTH),
      .LATENCY(LATENCY)
  ) u_gold (
      .clk      (clk),
      .rst_n    (rst_n),
      .rel_clear(rel_clear),
      .rel_pass (rel_pass),
      .in_valid (in_valid),
      .in_ready (gold_in_ready),
      .in_data  (in_data),
      .out_valid(gold_out_valid),
      .out_ready(out_ready),
      .out_data (gold_out_data),
      .rel_empty(gold_rel_empty)
  );

  rzf_ls_release #(
      .WIDTH  (WIDTH),
      .LATENCY(LATENCY)
  ) u_mutant (
      .clk      (clk),
      .rst_n    (rst_n),
      .rel_clear(rel_clear),
      .rel_pass (rel_pass),
      .in_valid (in_valid),
      .in_ready (mutant_in_ready),
      .in_data  (in_data),
      .out_valid(mutant_out_valid),
      .out_ready(out_ready),
      .out_data (mutant_out_data),
      .rel_empty(mutant_rel_empty)
  );

  // State of the two copies, which makes the output equality inductive. An
  // entry at or above the count may still hold its reset value.
  always @(posedge clk) begin
    if (!first_cycle) begin
      f_count : assert (u_gold.rel_count == u_mutant.rel_count);
      f_passed : assert (u_gold.rel_passed == u_mutant.rel_passed);
      f_due : assert (u_gold.rel_due == u_mutant.rel_due);
      f_passed_in_count : assert (u_gold.rel_passed <= u_gold.rel_count);
      f_awaiting :
      assert ({1'b0, u_gold.rel_count} == {1'b0, u_gold.rel_passed} + u_gold.rel_due[0] +
                           u_gold.rel_due[1] + u_gold.rel_due[2] + u_gold.rel_due[3]);
      f_count_in_depth : assert (u_gold.rel_count <= DEPTH);
      f_entry_0 : assert (u_gold.rel_count <= 0 || u_gold.rel_entry[0] == u_mutant.rel_entry[0]);
      f_entry_1 : assert (u_gold.rel_count <= 1 || u_gold.rel_entry[1] == u_mutant.rel_entry[1]);
      f_entry_2 : assert (u_gold.rel_count <= 2 || u_gold.rel_entry[2] == u_mutant.rel_entry[2]);
      f_entry_3 : assert (u_gold.rel_count <= 3 || u_gold.rel_entry[3] == u_mutant.rel_entry[3]);
      f_entry_4 : assert (u_gold.rel_count <= 4 || u_gold.rel_entry[4] == u_mutant.rel_entry[4]);
      f_parity_0 : assert (u_gold.rel_count <= 0 || u_gold.rel_parity[0] == u_mutant.rel_parity[0]);
      f_parity_1 : assert (u_gold.rel_count <= 1 || u_gold.rel_parity[1] == u_mutant.rel_parity[1]);
      f_parity_2 : assert (u_gold.rel_count <= 2 || u_gold.rel_parity[2] == u_mutant.rel_parity[2]);
      f_parity_3 : assert (u_gold.rel_count <= 3 || u_gold.rel_parity[3] == u_mutant.rel_parity[3]);
      f_parity_4 : assert (u_gold.rel_count <= 4 || u_gold.rel_parity[4] == u_mutant.rel_parity[4]);
      f_ctl_parity :
      assert (!(^{u_gold.rel_count, u_gold.rel_passed, u_gold.rel_due, u_gold.rel_ctl_parity}));
      f_ctl_parity_same : assert (u_gold.rel_ctl_parity == u_mutant.rel_ctl_parity);
      f_held : assert (u_gold.rel_held == u_mutant.rel_held);
      f_held_pair : assert (u_gold.rel_held[0] == u_gold.rel_held[1]);
      f_held_passed : assert (!u_gold.rel_held[0] || u_gold.rel_passed != 0);
      f_entry_parity_0 : assert (u_gold.rel_count <= 0 || !(^{u_gold.rel_entry[0], u_gold.rel_parity[0]}));
      f_entry_parity_1 : assert (u_gold.rel_count <= 1 || !(^{u_gold.rel_entry[1], u_gold.rel_parity[1]}));
      f_entry_parity_2 : assert (u_gold.rel_count <= 2 || !(^{u_gold.rel_entry[2], u_gold.rel_parity[2]}));
      f_entry_parity_3 : assert (u_gold.rel_count <= 3 || !(^{u_gold.rel_entry[3], u_gold.rel_parity[3]}));
      f_entry_parity_4 : assert (u_gold.rel_count <= 4 || !(^{u_gold.rel_entry[4], u_gold.rel_parity[4]}));
      f_hold_data : assert (!u_gold.rel_held[0] || u_gold.rel_hold_data == u_gold.rel_entry[0]);
      f_hold_data_same : assert (!u_gold.rel_held[0] || u_mutant.rel_hold_data == u_mutant.rel_entry[0]);
    end
  end

  // Outputs equal in every cycle after reset, the data while it is valid
  always @(posedge clk) begin
    if (!first_cycle) begin
      f_in_ready : assert (gold_in_ready == mutant_in_ready);
      f_out_valid : assert (gold_out_valid == mutant_out_valid);
      f_rel_empty : assert (gold_rel_empty == mutant_rel_empty);
      f_out_data : assert (!gold_out_valid || gold_out_data == mutant_out_data);
    end
  end

endmodule
