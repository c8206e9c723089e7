// From reset to the first job_start, eng_clear or reload the block ring of
// rzf_seq stays empty, so the K/V fill cursor sees no record (the assumption
// of the proof seq_kvfill). A reload comes only inside a job.
module rzf_formal_seq_window #(
    parameter int PTR_W = 3
) (
    input logic clk,
    input logic rst_n,
    input logic job_start,
    input logic eng_clear,
    input logic rld_pulse,
    input logic plan_push,
    input logic [PTR_W-1:0] ring_wr_ptr,
    input logic [PTR_W-1:0] kvfill_ptr
);

  // Reset in the first cycle
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb if (first_cycle) assume (!rst_n);

  logic started;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (job_start || eng_clear || rld_pulse) begin
      started <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!first_cycle && !started) begin
      f_ring_empty : assert (kvfill_ptr == ring_wr_ptr);
      // Helpers that make the property inductive
      f_planner_idle : assert (u_plan.plan_state == 4'd0);
      f_no_push : assert (!plan_push);
      f_ring_reset : assert (ring_wr_ptr == '0 && kvfill_ptr == '0);
    end
  end

endmodule
