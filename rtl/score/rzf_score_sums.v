// Tile sums of the score array's checksum columns: ksum, kabs and the tile's
// flag (non-finite, or a flushed K sum) in two operand sets beside the K
// registers, written by the tile load one word pair (16 FP32) at a time. The
// column drivers of the checksum PEs are registers holding four elements of
// each sum, selected a cycle ahead from the next feed position.
module rzf_score_sums (
    clk,
    k_rd_data,
    sa_sland_valid,
    sa_sland_set,
    sa_sland_kind,
    sa_sland_index,
    sa_fc_set_next,
    sa_fc_group_next,
    sa_col_ksum,
    sa_col_kabs,
    sa_set_kflag
);
  `include "rzf_params.vh"

  localparam SETS = 2;
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_KSUM = 2'd1;
  localparam [KIND_W-1:0] KIND_KABS = 2'd2;
  localparam [KIND_W-1:0] KIND_FLAG = 2'd3;
  localparam INDEX_W = 3;
  localparam GROUP_W = 5;
  localparam SUM_W = RZF_D_MAX * RZF_FP32_W;
  localparam FEED_W = 4 * RZF_FP32_W;

  input wire clk;
  // Only two bits of the flag word are read
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RZF_KV_RD_W-1:0] k_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire sa_sland_valid;
  input wire sa_sland_set;
  input wire [KIND_W-1:0] sa_sland_kind;
  input wire [INDEX_W-1:0] sa_sland_index;
  input wire sa_fc_set_next;
  input wire [GROUP_W-1:0] sa_fc_group_next;
  output reg [FEED_W-1:0] sa_col_ksum;
  output reg [FEED_W-1:0] sa_col_kabs;
  output wire [SETS-1:0] sa_set_kflag;

  reg [SUM_W-1:0] sa_ksum[0:SETS-1];
  reg [SUM_W-1:0] sa_kabs[0:SETS-1];
  reg [SETS-1:0] sa_kflag;

  // Tile load
  wire sa_flag_in = k_rd_data[RZF_SLOT_FLAG_NONFINITE] | k_rd_data[RZF_SLOT_FLAG_KFLUSH];

  always @(posedge clk) begin
    if (sa_sland_valid) begin
      case (sa_sland_kind)
        KIND_KSUM: sa_ksum[sa_sland_set][RZF_KV_RD_W*sa_sland_index+:RZF_KV_RD_W] <= k_rd_data;
        KIND_KABS: sa_kabs[sa_sland_set][RZF_KV_RD_W*sa_sland_index+:RZF_KV_RD_W] <= k_rd_data;
        KIND_FLAG: sa_kflag[sa_sland_set] <= sa_flag_in;
        default:   ;
      endcase
    end
  end

  // Column drivers, selected a cycle before the feed. The sums of a set are
  // never written in that cycle, because a slice feeds only after its flag
  // pair has landed and a new load's sums land long after the old tile's
  // last feed.
  always @(posedge clk) begin
    sa_col_ksum <= sa_ksum[sa_fc_set_next][FEED_W*sa_fc_group_next+:FEED_W];
    sa_col_kabs <= sa_kabs[sa_fc_set_next][FEED_W*sa_fc_group_next+:FEED_W];
  end

  assign sa_set_kflag = sa_kflag;

endmodule
