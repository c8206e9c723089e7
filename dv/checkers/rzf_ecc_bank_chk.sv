// Bound checker for rzf_ecc_bank
module rzf_ecc_bank_chk (
    clk,
    rst_n,
    req,
    we,
    rvalid,
    rsingle,
    rdouble
);
  `include "rzf_prim.vh"

  input logic clk;
  input logic rst_n;
  input logic req;
  input logic we;
  input logic rvalid;
  input logic [ECC_CODEWORDS-1:0] rsingle;
  input logic [ECC_CODEWORDS-1:0] rdouble;

  logic [ECC_BANK_LATENCY-1:0] read_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_history <= '0;
    else read_history <= {read_history[ECC_BANK_LATENCY-2:0], req && !we};
  end

  a_read_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid == read_history[ECC_BANK_LATENCY-1]);

  a_flags_only_with_data :
  assert property (@(posedge clk) disable iff (!rst_n) !rvalid |-> rsingle == '0 && rdouble == '0);

  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) (rsingle & rdouble) == '0);

endmodule

bind rzf_ecc_bank rzf_ecc_bank_chk u_rzf_ecc_bank_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .req    (req),
    .we     (we),
    .rvalid (rvalid),
    .rsingle(rsingle),
    .rdouble(rdouble)
);
