// O and its checksum rescale identically. Both read their alpha from the P
// buffer's alpha store: the O base multipliers every row of oa_mul_pbuf, the
// checksum column row oa_ck_p_row of oa_ck_p_buf (oa_ck_alpha at oa_ck_load,
// which feeds alpha (*) C and alpha (*) A and so the tolerance from A). The
// checksum column must read a buffer row that the O multipliers have read
// and that has not been written since, so both took the same value.
module rzf_formal_out_alpha #(
    parameter int ROWS  = 16,
    parameter int ROW_W = 4,
    parameter int BUF_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic oa_fill_valid,
    input logic [BUF_W-1:0] oa_fill_buf,
    input logic [ROW_W-1:0] p_row,
    input logic oa_mul_valid,
    input logic [BUF_W-1:0] oa_mul_pbuf,
    input logic oa_ck_load,
    input logic [BUF_W-1:0] oa_ck_p_buf,
    input logic [ROW_W-1:0] oa_ck_p_row
);
  localparam int BUFS = 1 << BUF_W;

  // Reset in the first cycle
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb if (first_cycle) assume (!rst_n);

  // Buffer rows that the O multipliers have read since each was written
  logic [ROWS-1:0] o_alpha_seen[BUFS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BUFS; b++) o_alpha_seen[b] <= '0;
    end else begin
      if (oa_fill_valid) o_alpha_seen[oa_fill_buf][p_row] <= 1'b0;
      if (oa_mul_valid) o_alpha_seen[oa_mul_pbuf] <= '1;
    end
  end

  always @(posedge clk) begin
    if (rst_n && !first_cycle) begin
      f_ck_row_seen : assert (!(oa_ck_load && !o_alpha_seen[oa_ck_p_buf][oa_ck_p_row]));
    end
  end

endmodule
