// Bound checker for rzf_ls_cmp: ls_mismatch follows the masked difference
// (the self-test flip and the comparator injection included) by exactly the
// comparator latency, or the walk's failure report by one cycle, so it stays
// low while both sides agree and no walk has failed
module rzf_lockstep_chk #(
    parameter int WIDTH   = 64,
    parameter int LATENCY = 2
) (
    input logic clk,
    input logic rst_n,
    input logic cmp_enable,
    input logic [WIDTH-1:0] cmp_main_flipped,
    input logic [WIDTH-1:0] cmp_shadow,
    input logic st_force,
    input logic ls_mismatch
);

  logic differ;
  logic [LATENCY-1:0] differ_q;
  logic force_q;
  int unsigned cycles;

  assign differ = cmp_enable && cmp_main_flipped != cmp_shadow;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      differ_q <= '0;
      force_q  <= 1'b0;
      cycles   <= 0;
    end else begin
      differ_q <= {differ_q[LATENCY-2:0], differ};
      force_q  <= st_force;
      if (cycles < LATENCY) cycles <= cycles + 1;
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ls_mismatch == (differ_q[LATENCY-1] || force_q));

  a_quiet_from_reset :
  assert property (@(posedge clk) disable iff (!rst_n) cycles < LATENCY |-> !ls_mismatch);

  a_no_x :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ls_mismatch));

endmodule

bind rzf_ls_cmp rzf_lockstep_chk #(
    .WIDTH  (WIDTH),
    .LATENCY(RZF_LS_CMP_LAT)
) u_rzf_lockstep_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .cmp_enable      (cmp_enable),
    .cmp_main_flipped(cmp_main_flipped),
    .cmp_shadow      (cmp_shadow),
    .st_force        (st_force_q),
    .ls_mismatch     (ls_mismatch)
);
