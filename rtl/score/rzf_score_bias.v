// Bias rows of the score array. On a job with BIAS every accepted slice
// queues its slot and sub-block, and the reader fetches the slice's 16 bias
// rows as eight word pairs through the K read port into one of three row
// buffers. The drain takes a slice's rows only once its buffer is full, reads
// one row a cycle beside the scores, and frees the buffer with row 15.
module rzf_score_bias (
    clk,
    rst_n,
    eng_clear,
    flt_flush,
    sa_job_bias,
    sa_slc_fire,
    sa_slc_cmd,
    sa_bias_rd_en,
    sa_bias_rd_slot,
    sa_bias_rd_pair,
    sa_bias_rd_gnt,
    k_rd_data,
    sa_dr_take,
    sa_dr_take_row,
    sa_bias_ready,
    sa_bias_row
);
  `include "rzf_params.vh"

  localparam ROWS = RZF_SUB_ROWS;
  localparam ROW_BITS = RZF_TILE_KEYS * RZF_BF16_W;
  localparam BUF_BITS = ROWS * ROW_BITS;
  localparam PAIR_W = 3;  // word pair of a slice's bias rows
  localparam [PAIR_W-1:0] LAST_PAIR = 3'd7;
  localparam CMD_W = RZF_SLOT_W + RZF_SUB_W;
  localparam PEND_W = 3;
  localparam PEND = 1 << PEND_W;
  // Three buffers let the reads of a slice run while the two slices ahead of
  // it still hold their score banks, so a refused or shared K port rarely
  // reaches the drain.
  localparam BUFS = 3;
  localparam BUF_W = 2;
  localparam [BUF_W-1:0] BUF_LAST = 2'd2;
  localparam [BUF_W-1:0] BUF_COUNT = 2'd3;
  localparam LAT = RZF_SPAD_RD_LAT;
  localparam integer BIAS_PAIR_INT = RZF_SLOT_BIAS_WORD / 2;
  localparam [RZF_SLOT_PAIR_W-1:0] BIAS_PAIR = BIAS_PAIR_INT[RZF_SLOT_PAIR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire flt_flush;
  input wire sa_job_bias;
  input wire sa_slc_fire;
  // Only the sub-block and slot fields are used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RZF_CMD_W-1:0] sa_slc_cmd;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire sa_bias_rd_en;
  output wire [RZF_SLOT_W-1:0] sa_bias_rd_slot;
  output wire [RZF_SLOT_PAIR_W-1:0] sa_bias_rd_pair;
  input wire sa_bias_rd_gnt;
  input wire [RZF_KV_RD_W-1:0] k_rd_data;
  input wire sa_dr_take;
  input wire [RZF_ROW_W-1:0] sa_dr_take_row;
  output wire sa_bias_ready;
  output reg [ROW_BITS-1:0] sa_bias_row;

  wire sa_clear = eng_clear | flt_flush;

  // Slices waiting for their bias reads
  reg [CMD_W-1:0] sa_bq_cmd[0:PEND-1];
  reg [PEND_W:0] sa_bq_head;
  reg [PEND_W:0] sa_bq_tail;

  wire sa_bq_push = sa_slc_fire & sa_job_bias;
  wire sa_bq_valid = sa_bq_head != sa_bq_tail;
  wire [CMD_W-1:0] sa_bq_front = sa_bq_cmd[sa_bq_head[PEND_W-1:0]];

  always @(posedge clk) begin
    if (sa_bq_push) begin
      sa_bq_cmd[sa_bq_tail[PEND_W-1:0]] <= {
        sa_slc_cmd[RZF_CMD_SLOT_LSB+:RZF_SLOT_W], sa_slc_cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W]
      };
    end
  end

  // Reads into the next free buffer
  reg [PAIR_W-1:0] sa_br_pair;
  reg [BUF_W-1:0] sa_br_buf;
  reg [BUF_W-1:0] sa_bo_buf;
  reg [BUF_W-1:0] sa_b_used;
  reg [BUFS-1:0] sa_b_full;

  wire sa_br_fire = sa_bias_rd_en & sa_bias_rd_gnt;
  wire sa_br_last = sa_br_fire & (sa_br_pair == LAST_PAIR);
  wire sa_bo_release = sa_dr_take & sa_job_bias & (sa_dr_take_row == {RZF_ROW_W{1'b1}});

  assign sa_bias_rd_en = sa_bq_valid & (sa_b_used != BUF_COUNT);
  assign sa_bias_rd_slot = sa_bq_front[RZF_SUB_W+:RZF_SLOT_W];
  assign sa_bias_rd_pair = BIAS_PAIR +
      {{(RZF_SLOT_PAIR_W - RZF_SUB_W - PAIR_W) {1'b0}}, sa_bq_front[RZF_SUB_W-1:0], sa_br_pair};

  // Reads in flight
  reg [LAT-1:0] sa_bl_pipe_valid;
  reg [BUF_W*LAT-1:0] sa_bl_pipe_buf;
  reg [PAIR_W*LAT-1:0] sa_bl_pipe_pair;

  wire sa_bl_valid = sa_bl_pipe_valid[LAT-1];
  wire [BUF_W-1:0] sa_bl_buf = sa_bl_pipe_buf[BUF_W*LAT-1-:BUF_W];
  wire [PAIR_W-1:0] sa_bl_pair = sa_bl_pipe_pair[PAIR_W*LAT-1-:PAIR_W];

  always @(posedge clk) begin
    sa_bl_pipe_buf  <= {sa_bl_pipe_buf[BUF_W*(LAT-1)-1:0], sa_br_buf};
    sa_bl_pipe_pair <= {sa_bl_pipe_pair[PAIR_W*(LAT-1)-1:0], sa_br_pair};
  end

  integer buffer;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_bq_head <= {(PEND_W + 1) {1'b0}};
      sa_bq_tail <= {(PEND_W + 1) {1'b0}};
      sa_br_pair <= {PAIR_W{1'b0}};
      sa_br_buf <= {BUF_W{1'b0}};
      sa_bo_buf <= {BUF_W{1'b0}};
      sa_b_used <= {BUF_W{1'b0}};
      sa_b_full <= {BUFS{1'b0}};
      sa_bl_pipe_valid <= {LAT{1'b0}};
    end else if (sa_clear) begin
      sa_bq_head <= {(PEND_W + 1) {1'b0}};
      sa_bq_tail <= {(PEND_W + 1) {1'b0}};
      sa_br_pair <= {PAIR_W{1'b0}};
      sa_br_buf <= {BUF_W{1'b0}};
      sa_bo_buf <= {BUF_W{1'b0}};
      sa_b_used <= {BUF_W{1'b0}};
      sa_b_full <= {BUFS{1'b0}};
      sa_bl_pipe_valid <= {LAT{1'b0}};
    end else begin
      if (sa_bq_push) begin
        sa_bq_tail <= sa_bq_tail + 1'b1;
      end

      // A buffer counts as used from its last read until the drain frees it
      if (sa_br_fire) begin
        sa_br_pair <= sa_br_pair + 1'b1;
      end
      if (sa_br_last) begin
        sa_bq_head <= sa_bq_head + 1'b1;
        sa_br_buf  <= (sa_br_buf == BUF_LAST) ? {BUF_W{1'b0}} : sa_br_buf + 1'b1;
      end
      sa_b_used <= sa_b_used + {{(BUF_W - 1) {1'b0}}, sa_br_last} - {{(BUF_W - 1) {1'b0}}, sa_bo_release};

      if (sa_bo_release) begin
        sa_bo_buf <= (sa_bo_buf == BUF_LAST) ? {BUF_W{1'b0}} : sa_bo_buf + 1'b1;
      end

      sa_bl_pipe_valid <= {sa_bl_pipe_valid[LAT-2:0], sa_br_fire};

      for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
        if (sa_bo_release && sa_bo_buf == buffer[BUF_W-1:0]) begin
          sa_b_full[buffer] <= 1'b0;
        end else if (sa_bl_valid && sa_bl_pair == LAST_PAIR && sa_bl_buf == buffer[BUF_W-1:0]) begin
          sa_b_full[buffer] <= 1'b1;
        end
      end
    end
  end

  // Row buffers, two rows a landing pair
  reg [BUF_BITS-1:0] sa_b_rows[0:BUFS-1];

  always @(posedge clk) begin
    if (sa_bl_valid) begin
      sa_b_rows[sa_bl_buf][RZF_KV_RD_W*sa_bl_pair+:RZF_KV_RD_W] <= k_rd_data;
    end
  end

  // Row read beside the score banks; a job without BIAS reads zero
  assign sa_bias_ready = ~sa_job_bias | sa_b_full[sa_bo_buf];

  always @(posedge clk) begin
    sa_bias_row <= sa_job_bias ? sa_b_rows[sa_bo_buf][ROW_BITS*sa_dr_take_row+:ROW_BITS] : {ROW_BITS{1'b0}};
  end

endmodule
