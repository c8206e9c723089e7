module rzf_formal_commit #(
    parameter int TAG_W = 4
) (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic job_start,
    input logic rld_pulse,
    input logic err_pending,
    input logic cmt_valid,
    input logic [TAG_W-1:0] cmt_tag,
    input logic cmt_halted,
    input logic [TAG_W-1:0] commit_head
);

  // Reset in the first cycle
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb if (first_cycle) assume (!rst_n);

  // Registered history
  logic history_valid;
  logic err_pending_q;
  logic cmt_halted_q;
  logic order_armed;
  logic [TAG_W-1:0] order_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid <= 1'b0;
      err_pending_q <= 1'b0;
      cmt_halted_q <= 1'b0;
    end else begin
      history_valid <= !eng_clear;
      err_pending_q <= err_pending;
      cmt_halted_q <= cmt_halted;
    end
  end

  // Tag of the next commit, known after the first commit of a job or of a
  // reload, which starts the tags from 0 again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_armed <= 1'b0;
      order_next <= '0;
    end else if (eng_clear || job_start || rld_pulse) begin
      order_armed <= 1'b0;
    end else if (cmt_valid) begin
      order_armed <= 1'b1;
      order_next <= cmt_tag + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && history_valid && !eng_clear) begin
      f_no_commit_with_error : assert (!(cmt_valid && (err_pending_q || cmt_halted_q)));
    end
    if (rst_n) begin
      f_commit_in_order : assert (!(order_armed && cmt_valid && cmt_tag != order_next));

      // The head moves one cycle ahead of cmt_valid, which makes the order
      // inductive
      f_head_after_commit : assert (!(cmt_valid && commit_head != cmt_tag + 1'b1));
      f_head_between_commits : assert (!(order_armed && !cmt_valid && commit_head != order_next));
    end
  end

endmodule
