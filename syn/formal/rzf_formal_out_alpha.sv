// O and its checksum take one alpha per row and slice, bound into rzf_out_array
module rzf_formal_out_alpha #(
    parameter int ROWS = 16,
    parameter int ROW_W = 4,
    parameter int BUF_W = 2,
    parameter int ALPHA_W = 32,
    parameter int PBUFS = 3,
    parameter int DONE_AT = 15,
    parameter int RELEASE_AT = 8,
    parameter bit VALUE = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic eng_clear,
    input logic flt_flush,
    input logic p_valid,
    input logic p_ready,
    input logic [ROW_W-1:0] p_row,
    input logic oa_fill_valid,
    input logic [BUF_W-1:0] oa_fill_buf,
    input logic oa_mul_valid,
    input logic [BUF_W-1:0] oa_mul_pbuf,
    input logic [ROWS*ALPHA_W-1:0] oa_alpha,
    input logic oa_ck_load,
    input logic [BUF_W-1:0] oa_ck_p_buf,
    input logic [ROW_W-1:0] oa_ck_p_row,
    input logic [ALPHA_W-1:0] oa_ck_alpha,
    input logic [ALPHA_W-1:0] oa_pb_alpha[PBUFS][ROWS],
    input logic [1:0] oa_pb_state[PBUFS],
    input logic [BUF_W-1:0] oa_fill_ptr,
    input logic [BUF_W-1:0] oa_run_ptr,
    input logic [DONE_AT:1] oa_pe_valid,
    input logic [DONE_AT:1] oa_pe_last,
    input logic [BUF_W-1:0] oa_pe_pbuf[1:DONE_AT]
);
  localparam int BUFS = 1 << BUF_W;
  localparam logic [1:0] PB_FILL = 2'd1;
  localparam logic [1:0] PB_TAIL = 2'd3;

  // Reset in the first cycle
  logic first_cycle = 1'b1;
  always_ff @(posedge clk) first_cycle <= 1'b0;
  always_comb if (first_cycle) assume (!rst_n);

  // P rows 0 to 15 in order, restarting after a clear or a flush
  // (Architecture, Scores, probabilities and completions). The bound checker
  // asserts the same rule as a_p_row.
  logic [ROW_W-1:0] p_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p_next <= '0;
    end else if (eng_clear || flt_flush) begin
      p_next <= '0;
    end else if (p_valid && p_ready) begin
      p_next <= p_next + 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !eng_clear && !flt_flush && p_valid && p_ready) assume (p_row == p_next);
  end

  // Buffer rows that the O multipliers have read since each was written. A
  // read in the cycle of the write took the old value, so the write wins.
  logic [ROWS-1:0] o_alpha_seen[BUFS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BUFS; b++) o_alpha_seen[b] <= '0;
    end else begin
      if (oa_mul_valid) o_alpha_seen[oa_mul_pbuf] <= '1;
      if (oa_fill_valid) o_alpha_seen[oa_fill_buf][p_row] <= 1'b0;
    end
  end

  // One watched buffer row, picked by the solver and held. Its flops have no
  // reset, so every buffer and row is covered by some trace.
  logic [BUF_W-1:0] watch_buf;
  logic [ROW_W-1:0] watch_row;
  logic [ALPHA_W-1:0] watch_alpha;

  always_ff @(posedge clk) begin
    watch_buf <= watch_buf;
    watch_row <= watch_row;
  end

  always_comb assume (watch_buf < PBUFS);

  wire watch_mul = oa_mul_valid && oa_mul_pbuf == watch_buf;
  wire watch_ck = oa_ck_load && oa_ck_p_buf == watch_buf && oa_ck_p_row == watch_row;
  wire watch_seen = o_alpha_seen[watch_buf][watch_row];
  wire [ALPHA_W-1:0] watch_mul_alpha = oa_alpha[ALPHA_W*watch_row+:ALPHA_W];

  always_ff @(posedge clk) begin
    if (watch_mul) watch_alpha <= watch_mul_alpha;
  end

  wire ck_row_seen = !(oa_ck_load && !o_alpha_seen[oa_ck_p_buf][oa_ck_p_row]);
  wire watch_stored = !(watch_seen && oa_pb_alpha[watch_buf][watch_row] != watch_alpha);

  // Buffer invariants of the control that make the proof inductive: only the
  // buffer at the fill pointer is partly filled, and a last pair on its way
  // to the release belongs to a buffer in its tail
  logic buffers_held;
  always_comb begin
    buffers_held = oa_fill_ptr < PBUFS && oa_run_ptr < PBUFS &&
        (p_next != '0) == (oa_pb_state[oa_fill_ptr] == PB_FILL);
    for (int b = 0; b < PBUFS; b++) begin
      if (oa_pb_state[b] == PB_FILL && oa_fill_ptr != b) buffers_held = 1'b0;
    end
    for (int k = 1; k <= RELEASE_AT; k++) begin
      if (oa_pe_valid[k] && oa_pe_last[k] &&
          !(oa_pe_pbuf[k] < PBUFS && oa_pb_state[oa_pe_pbuf[k]] == PB_TAIL)) begin
        buffers_held = 1'b0;
      end
    end
  end

  generate
    if (!VALUE) begin : g_index
      always @(posedge clk) begin
        if (rst_n && !first_cycle) begin
          f_buffers_held : assert (buffers_held);
          f_ck_row_seen : assert (ck_row_seen);
        end
      end
    end else begin : g_value
      always_comb begin
        if (rst_n && !first_cycle) assume (ck_row_seen);
      end
      always @(posedge clk) begin
        if (rst_n && !first_cycle) begin
          f_watch_stored : assert (watch_stored);
          f_mul_alpha_kept : assert (!(watch_mul && watch_seen && watch_mul_alpha != watch_alpha));
          f_ck_alpha_same : assert (!(watch_ck && oa_ck_alpha != watch_alpha));
        end
      end
    end
  endgenerate

endmodule
