// Bound checker for rzf_regs: interrupt, control pulses and fault-register gating
module rzf_regs_chk #(
    parameter bit SAFETY = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic irq,
    input logic [5:0] irq_status,
    input logic [5:0] irq_enable,
    input logic reg_eng_reset,
    input logic jq_resetting,
    input logic reg_ring_size_wr,
    input logic reg_enable,
    input logic jq_busy,
    input logic [3:0] ring_log2,
    input logic [11:0] fault_status
);

  a_irq :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 irq == $past(
      |(irq_status & irq_enable)
  ));
  a_no_reset_while_resetting :
  assert property (@(posedge clk) disable iff (!rst_n) reg_eng_reset |-> !jq_resetting);
  a_size_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) reg_ring_size_wr |-> !reg_enable && !jq_busy);
  a_size_range :
  assert property (@(posedge clk) disable iff (!rst_n) ring_log2 >= 4'd1 && ring_log2 <= 4'd12);
  a_fault_status_build :
  assert property (@(posedge clk) disable iff (!rst_n) SAFETY || (fault_status & ~12'h022) == 12'h000);

endmodule

bind rzf_regs rzf_regs_chk #(
    .SAFETY(RZF_HAS_SAFETY != 0)
) u_rzf_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .irq             (irq),
    .irq_status      (irq_status),
    .irq_enable      (irq_enable),
    .reg_eng_reset   (reg_eng_reset),
    .jq_resetting    (jq_resetting),
    .reg_ring_size_wr(reg_ring_size_wr),
    .reg_enable      (reg_enable),
    .jq_busy         (jq_busy),
    .ring_log2       (reg_ring_log2),
    .fault_status    (fault_status)
);
