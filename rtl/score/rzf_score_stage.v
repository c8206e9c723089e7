// Q staging for the score array, two buffers of 16 rows by one 16-element
// chunk. Q words land four rows at a time, and the feed drives four elements of
// every row per cycle into the row feed registers. The checksum columns take
// the same elements from the select in front of those registers. With the
// safety layer each four-element group keeps its parity bit beside it.
module rzf_score_stage #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    q_rd_data,
    q_rd_par,
    sa_land_valid,
    sa_land_buf,
    sa_land_group,
    sa_fc_valid,
    sa_fc_buf,
    sa_fc_step,
    sa_row_q,
    sa_row_q_next,
    sa_row_par
);
  `include "rzf_params.vh"

  localparam ROWS = RZF_SUB_ROWS;
  localparam WORD_W = RZF_WORD_W;
  localparam GROUP_ROWS = RZF_Q_BANKS;
  localparam GROUP_W = 2;
  localparam STEP_W = 2;
  localparam FEED_W = 4 * RZF_BF16_W;
  localparam STEPS = 4;
  localparam PAR_W = RZF_Q_RD_W / FEED_W;

  input wire clk;
  input wire [RZF_Q_RD_W-1:0] q_rd_data;
  input wire [PAR_W-1:0] q_rd_par;
  input wire sa_land_valid;
  input wire sa_land_buf;
  input wire [GROUP_W-1:0] sa_land_group;
  input wire sa_fc_valid;
  input wire sa_fc_buf;
  input wire [STEP_W-1:0] sa_fc_step;
  output wire [ROWS*FEED_W-1:0] sa_row_q;
  output wire [ROWS*FEED_W-1:0] sa_row_q_next;
  output wire [ROWS-1:0] sa_row_par;

  reg [WORD_W-1:0] sa_stage_word[0:1][0:ROWS-1];
  reg [FEED_W-1:0] sa_feed_q[0:ROWS-1];

  genvar row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      localparam integer GROUP = row / GROUP_ROWS;
      localparam LANE = row % GROUP_ROWS;

      // Landing
      always @(posedge clk) begin
        if (sa_land_valid && sa_land_group == GROUP[GROUP_W-1:0]) begin
          sa_stage_word[sa_land_buf][row] <= q_rd_data[WORD_W*LANE+:WORD_W];
        end
      end

      // Row driver
      wire [FEED_W-1:0] sa_pick = sa_stage_word[sa_fc_buf][row][FEED_W*sa_fc_step+:FEED_W];

      always @(posedge clk) begin
        if (sa_fc_valid) begin
          sa_feed_q[row] <= sa_pick;
        end
      end

      assign sa_row_q[FEED_W*row+:FEED_W] = sa_feed_q[row];
      assign sa_row_q_next[FEED_W*row+:FEED_W] = sa_pick;

      // Parity of every group, one bit a step, and of the group on the driver
      if (RZF_HAS_SAFETY != 0) begin : g_par
        reg [STEPS-1:0] sa_stage_par[0:1];
        reg sa_feed_par;

        always @(posedge clk) begin
          if (sa_land_valid && sa_land_group == GROUP[GROUP_W-1:0]) begin
            sa_stage_par[sa_land_buf] <= q_rd_par[STEPS*LANE+:STEPS];
          end
          if (sa_fc_valid) begin
            sa_feed_par <= sa_stage_par[sa_fc_buf][sa_fc_step];
          end
        end

        assign sa_row_par[row] = sa_feed_par;
      end else begin : g_no_par
        assign sa_row_par[row] = 1'b0;
      end
    end
  endgenerate

  generate
    if (RZF_HAS_SAFETY == 0) begin : g_plain
      /* verilator lint_off UNUSEDSIGNAL */
      wire sa_unused = ^q_rd_par;
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

endmodule
