// Bound checker for rzf_ls_cmp: ls_mismatch follows the masked difference,
// the self-test and the comparator injection by exactly the comparator
// latency, so it stays low while both sides agree
module rzf_lockstep_chk #(
    parameter int WIDTH   = 64,
    parameter int LATENCY = 2
) (
    input logic clk,
    input logic rst_n,
    input logic cmp_enable,
    input logic [WIDTH-1:0] cmp_main,
    input logic [WIDTH-1:0] cmp_shadow,
    input logic ls_selftest,
    input logic ls_inject_cmp,
    input logic ls_mismatch
);

  logic [WIDTH-1:0] flip;
  logic differ;
  logic [LATENCY-1:0] differ_q;
  int unsigned cycles;

  assign flip   = WIDTH'(ls_inject_cmp);
  assign differ = (cmp_enable && (cmp_main ^ flip) != cmp_shadow) || ls_selftest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_q <= '0;
      cycles   <= 0;
    end else begin
      differ_q <= {differ_q[LATENCY-2:0], differ};
      if (cycles < LATENCY) cycles <= cycles + 1;
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ls_mismatch == differ_q[LATENCY-1]);

  a_quiet_from_reset :
  assert property (@(posedge clk) disable iff (!rst_n) cycles < LATENCY |-> !ls_mismatch);

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ls_mismatch));

endmodule

bind rzf_ls_cmp rzf_lockstep_chk #(
    .WIDTH  (WIDTH),
    .LATENCY(RZF_LS_CMP_LAT)
) u_rzf_lockstep_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cmp_enable   (cmp_enable),
    .cmp_main     (cmp_main),
    .cmp_shadow   (cmp_shadow),
    .ls_selftest  (ls_selftest),
    .ls_inject_cmp(ls_inject_cmp),
    .ls_mismatch  (ls_mismatch)
);
