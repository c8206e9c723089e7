// Write DMA input stage, which finds the address of every normalizer beat.
// Output rows start at O_BASE + head * O_HEAD_STRIDE + row * O_ROW_STRIDE and
// log-sum-exp groups at LSE_BASE + head * LSE_HEAD_STRIDE + 4 * row, and the
// sum is formed in a six-stage multiply-add pipeline that never stalls. Beat
// data waits in a FIFO alongside, and nw_ready is granted only while that FIFO
// has room for every beat in flight, so the pipeline can always hand its result
// to the metadata FIFO. An nw_drop pulse marks the next beat, and the stages
// behind discard the open part of the drain when that beat reaches them.
module rzf_wdma_addr (
    clk,
    rst_n,
    job_desc,
    flush,
    nw_valid,
    nw_ready,
    nw_kind,
    nw_head,
    nw_row,
    nw_beat,
    nw_last,
    nw_eod,
    nw_rows,
    nw_data,
    nw_drop,
    out_valid,
    out_ready,
    out_addr,
    out_len,
    out_eod,
    out_drop,
    out_data,
    busy
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"

  localparam WORD_W = RZF_DESC_WORD_W;
  localparam HALF_W = 16;
  localparam ADDR_HI_W = RZF_ADDR_W - WORD_W;
  localparam PART_W = 24;
  localparam BYTE_W = 8;
  localparam BEAT_W = 3;
  localparam ROWS_W = 5;
  localparam LEN_W = 7;
  localparam BEAT_SHIFT = 6;
  localparam FIFO_DEPTH = 8;
  localparam COUNT_W = 4;
  localparam META_W = RZF_ADDR_W + LEN_W + 2;
  localparam [WORD_W-1:0] LSE_ROW_BYTES = 4;
  localparam LSE_ROW_SHIFT = 2;
  localparam HALF_ROW_D_BIT = 4;  // set when d mod 32 = 16
  localparam [LEN_W-1:0] FULL_BEAT = 7'd64;
  localparam [LEN_W-1:0] HALF_BEAT = 7'd32;

  input wire clk;
  input wire rst_n;
  // Only the output fields of the descriptor are used here.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RZF_DESC_W-1:0] job_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire flush;
  input wire nw_valid;
  output wire nw_ready;
  input wire nw_kind;
  input wire [RZF_HEAD_W-1:0] nw_head;
  input wire [RZF_POS_W-1:0] nw_row;
  input wire [BEAT_W-1:0] nw_beat;
  input wire nw_last;
  input wire nw_eod;
  input wire [ROWS_W-1:0] nw_rows;
  input wire [RZF_AXI_DATA_W-1:0] nw_data;
  input wire nw_drop;
  output wire out_valid;
  input wire out_ready;
  output wire [RZF_ADDR_W-1:0] out_addr;
  output wire [LEN_W-1:0] out_len;
  output wire out_eod;
  output wire out_drop;
  output wire [RZF_AXI_DATA_W-1:0] out_data;
  output wire busy;

  // Descriptor fields
  wire [WORD_W-1:0] desc_flags = job_desc[WORD_W*RZF_DW_FLAGS+:WORD_W];
  wire [RZF_ADDR_W-1:0] desc_o_base = {
    job_desc[WORD_W*(RZF_DW_O_BASE+1)+:ADDR_HI_W], job_desc[WORD_W*RZF_DW_O_BASE+:WORD_W]
  };
  wire [RZF_ADDR_W-1:0] desc_lse_base = {
    job_desc[WORD_W*(RZF_DW_LSE_BASE+1)+:ADDR_HI_W], job_desc[WORD_W*RZF_DW_LSE_BASE+:WORD_W]
  };
  wire [WORD_W-1:0] desc_o_row_stride = job_desc[WORD_W*RZF_DW_O_ROW_STRIDE+:WORD_W];
  wire [WORD_W-1:0] desc_o_head_stride = job_desc[WORD_W*RZF_DW_O_HEAD_STRIDE+:WORD_W];
  wire [WORD_W-1:0] desc_lse_head_stride = job_desc[WORD_W*RZF_DW_LSE_HEAD_STRIDE+:WORD_W];

  // A BF16 row of d = 16 (mod 32) elements ends half way into its last beat.
  wire addr_half_row = ~desc_flags[RZF_DF_OUT_FP32] & desc_flags[RZF_DF_D_LSB+HALF_ROW_D_BIT];

  wire data_out_valid;
  wire [COUNT_W-1:0] data_count;
  wire meta_out_valid;
  wire [META_W-1:0] meta_out;
  reg addr_ready_q;

  wire nw_fire = nw_valid & addr_ready_q;
  wire out_fire = out_valid & out_ready;
  wire drop_fire = flush & meta_out_valid;
  wire pop = out_fire | drop_fire;

  // Room check one cycle ahead. The entries held after this cycle, plus the
  // one that may arrive in the next, must fit.
  wire [COUNT_W:0] data_next = {1'b0, data_count} + {{COUNT_W{1'b0}}, nw_fire} - {{COUNT_W{1'b0}}, pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_ready_q <= 1'b0;
    end else begin
      addr_ready_q <= ~flush & (data_next < FIFO_DEPTH);
    end
  end

  // A drop applies to the beats taken before it, so it marks the next beat
  reg  addr_drop_pending;
  wire addr_drop_now = nw_drop | addr_drop_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_drop_pending <= 1'b0;
    end else if (flush) begin
      addr_drop_pending <= 1'b0;
    end else begin
      addr_drop_pending <= addr_drop_now & ~nw_fire;
    end
  end

  // Stage 1: operands
  reg addr_valid_s1;
  reg addr_drop_s1;
  reg addr_eod_s1;
  reg [LEN_W-1:0] addr_len_s1;
  reg [BEAT_W-1:0] addr_beat_s1;
  reg [RZF_HEAD_W-1:0] addr_head_s1;
  reg [RZF_POS_W-1:0] addr_row_s1;
  reg [WORD_W-1:0] addr_row_stride_s1;
  reg [WORD_W-1:0] addr_head_stride_s1;
  reg [RZF_ADDR_W-1:0] addr_base_s1;

  // Stage 2: partial products
  reg addr_valid_s2;
  reg addr_drop_s2;
  reg addr_eod_s2;
  reg [LEN_W-1:0] addr_len_s2;
  reg [BEAT_W-1:0] addr_beat_s2;
  reg [RZF_ADDR_W-1:0] addr_base_s2;
  reg [WORD_W-1:0] addr_p0_s2;
  reg [PART_W-1:0] addr_p1_s2;
  reg [PART_W-1:0] addr_p2_s2;
  reg [BYTE_W-1:0] addr_p3_s2;
  reg [WORD_W-1:0] addr_q0_s2;
  reg [PART_W-1:0] addr_q1_s2;

  // Stage 3: first sums
  reg addr_valid_s3;
  reg addr_drop_s3;
  reg addr_eod_s3;
  reg [LEN_W-1:0] addr_len_s3;
  reg [RZF_ADDR_W-1:0] addr_base_s3;
  reg [PART_W-1:0] addr_cross_s3;
  reg [BYTE_W-1:0] addr_p3_s3;
  reg [WORD_W:0] addr_low_s3;
  reg [RZF_ADDR_W-1:0] addr_head_off_s3;

  // Stage 4: row offset upper part, base plus head offset
  reg addr_valid_s4;
  reg addr_drop_s4;
  reg addr_eod_s4;
  reg [LEN_W-1:0] addr_len_s4;
  reg [PART_W-1:0] addr_upper_s4;
  reg [WORD_W:0] addr_low_s4;
  reg [RZF_ADDR_W-1:0] addr_base_head_s4;

  // Stage 5: row offset
  reg addr_valid_s5;
  reg addr_drop_s5;
  reg addr_eod_s5;
  reg [LEN_W-1:0] addr_len_s5;
  reg [RZF_ADDR_W-1:0] addr_row_off_s5;
  reg [RZF_ADDR_W-1:0] addr_base_head_s5;

  // Stage 6: beat address
  reg addr_valid_s6;
  reg addr_drop_s6;
  reg addr_eod_s6;
  reg [LEN_W-1:0] addr_len_s6;
  reg [RZF_ADDR_W-1:0] addr_sum_s6;

  wire [LEN_W-1:0] lse_len = {nw_rows, {LSE_ROW_SHIFT{1'b0}}};
  wire [LEN_W-1:0] row_len = (addr_half_row & nw_last) ? HALF_BEAT : FULL_BEAT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_valid_s1 <= 1'b0;
      addr_valid_s2 <= 1'b0;
      addr_valid_s3 <= 1'b0;
      addr_valid_s4 <= 1'b0;
      addr_valid_s5 <= 1'b0;
      addr_valid_s6 <= 1'b0;
    end else begin
      addr_valid_s1 <= nw_fire;
      addr_valid_s2 <= addr_valid_s1;
      addr_valid_s3 <= addr_valid_s2;
      addr_valid_s4 <= addr_valid_s3;
      addr_valid_s5 <= addr_valid_s4;
      addr_valid_s6 <= addr_valid_s5;
    end
  end

  always @(posedge clk) begin
    if (nw_fire) begin
      addr_drop_s1 <= addr_drop_now;
      addr_eod_s1 <= nw_eod;
      addr_len_s1 <= nw_kind ? lse_len : row_len;
      addr_beat_s1 <= nw_kind ? {BEAT_W{1'b0}} : nw_beat;
      addr_head_s1 <= nw_head;
      addr_row_s1 <= nw_row;
      addr_row_stride_s1 <= nw_kind ? LSE_ROW_BYTES : desc_o_row_stride;
      addr_head_stride_s1 <= nw_kind ? desc_lse_head_stride : desc_o_head_stride;
      addr_base_s1 <= nw_kind ? desc_lse_base : desc_o_base;
    end

    // Only address bits below 40 are kept, so the high partial products are
    // cut to the bits that land there.
    addr_drop_s2 <= addr_drop_s1;
    addr_eod_s2 <= addr_eod_s1;
    addr_len_s2 <= addr_len_s1;
    addr_beat_s2 <= addr_beat_s1;
    addr_base_s2 <= addr_base_s1;
    addr_p0_s2 <= addr_row_s1[HALF_W-1:0] * addr_row_stride_s1[HALF_W-1:0];
    addr_p1_s2 <= addr_row_s1[HALF_W-1:0] * addr_row_stride_s1[WORD_W-1:HALF_W];
    addr_p2_s2 <= addr_row_s1[WORD_W-1:HALF_W] * addr_row_stride_s1[HALF_W-1:0];
    addr_p3_s2 <= addr_row_s1[HALF_W+BYTE_W-1:HALF_W] * addr_row_stride_s1[HALF_W+BYTE_W-1:HALF_W];
    addr_q0_s2 <= addr_head_s1 * addr_head_stride_s1[HALF_W-1:0];
    addr_q1_s2 <= addr_head_s1 * addr_head_stride_s1[WORD_W-1:HALF_W];

    addr_drop_s3 <= addr_drop_s2;
    addr_eod_s3 <= addr_eod_s2;
    addr_len_s3 <= addr_len_s2;
    addr_base_s3 <= addr_base_s2;
    addr_cross_s3 <= addr_p1_s2 + addr_p2_s2;
    addr_p3_s3 <= addr_p3_s2;
    addr_low_s3 <= {1'b0, addr_p0_s2} + {{(WORD_W + 1 - BEAT_W - BEAT_SHIFT) {1'b0}}, addr_beat_s2, {BEAT_SHIFT{1'b0}}};
    addr_head_off_s3 <= {addr_q1_s2, {HALF_W{1'b0}}} + {{ADDR_HI_W{1'b0}}, addr_q0_s2};

    addr_drop_s4 <= addr_drop_s3;
    addr_eod_s4 <= addr_eod_s3;
    addr_len_s4 <= addr_len_s3;
    addr_upper_s4 <= addr_cross_s3 + {addr_p3_s3, {HALF_W{1'b0}}};
    addr_low_s4 <= addr_low_s3;
    addr_base_head_s4 <= addr_base_s3 + addr_head_off_s3;

    addr_drop_s5 <= addr_drop_s4;
    addr_eod_s5 <= addr_eod_s4;
    addr_len_s5 <= addr_len_s4;
    addr_row_off_s5 <= {addr_upper_s4, {HALF_W{1'b0}}} + {{(ADDR_HI_W - 1) {1'b0}}, addr_low_s4};
    addr_base_head_s5 <= addr_base_head_s4;

    addr_drop_s6 <= addr_drop_s5;
    addr_eod_s6 <= addr_eod_s5;
    addr_len_s6 <= addr_len_s5;
    addr_sum_s6 <= addr_base_head_s5 + addr_row_off_s5;
  end

  // Beat data and results
  rzf_fifo #(
      .WIDTH(RZF_AXI_DATA_W),
      .DEPTH(FIFO_DEPTH)
  ) u_data_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nw_fire),
      /* verilator lint_off PINCONNECTEMPTY */
      // The room check above keeps both FIFOs from filling up.
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (nw_data),
      .out_valid(data_out_valid),
      .out_ready(pop),
      .out_data (out_data),
      .count    (data_count)
  );

  rzf_fifo #(
      .WIDTH(META_W),
      .DEPTH(FIFO_DEPTH)
  ) u_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (addr_valid_s6),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  ({addr_drop_s6, addr_eod_s6, addr_len_s6, addr_sum_s6}),
      .out_valid(meta_out_valid),
      .out_ready(pop),
      .out_data (meta_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign nw_ready = addr_ready_q;
  assign out_valid = meta_out_valid & ~flush;
  assign out_addr = meta_out[RZF_ADDR_W-1:0];
  assign out_len = meta_out[RZF_ADDR_W+:LEN_W];
  assign out_eod = meta_out[META_W-2];
  assign out_drop = meta_out[META_W-1];
  assign busy = data_out_valid | addr_valid_s1 | addr_valid_s2 | addr_valid_s3 |
                addr_valid_s4 | addr_valid_s5 | addr_valid_s6;

endmodule
