// K operand registers of the score array, two sets of one whole 16-key tile
// each, written one word pair at a time by the tile load, and the column
// drivers that pick four elements of every key per cycle for the feed.
module rzf_score_kregs (
    clk,
    k_rd_data,
    sa_kland_valid,
    sa_kland_set,
    sa_kland_key,
    sa_kland_pair,
    sa_fc_valid,
    sa_fc_set,
    sa_fc_group,
    sa_col_k
);
  `include "rzf_params.vh"

  localparam KEYS = RZF_TILE_KEYS;
  localparam KEY_W = 4;
  localparam PAIR_W = 2;
  localparam GROUP_W = 5;
  localparam ROW_W = RZF_D_MAX * RZF_BF16_W;
  localparam FEED_W = 4 * RZF_BF16_W;

  input wire clk;
  input wire [RZF_KV_RD_W-1:0] k_rd_data;
  input wire sa_kland_valid;
  input wire sa_kland_set;
  input wire [KEY_W-1:0] sa_kland_key;
  input wire [PAIR_W-1:0] sa_kland_pair;
  input wire sa_fc_valid;
  input wire sa_fc_set;
  input wire [GROUP_W-1:0] sa_fc_group;
  output wire [KEYS*FEED_W-1:0] sa_col_k;

  reg [ROW_W-1:0] sa_kreg[0:1][0:KEYS-1];
  reg [FEED_W-1:0] sa_feed_k[0:KEYS-1];

  genvar key;
  generate
    for (key = 0; key < KEYS; key = key + 1) begin : g_key
      // Tile load, 32 elements of one key a word pair
      always @(posedge clk) begin
        if (sa_kland_valid && sa_kland_key == key) begin
          sa_kreg[sa_kland_set][key][RZF_KV_RD_W*sa_kland_pair+:RZF_KV_RD_W] <= k_rd_data;
        end
      end

      // Column driver
      always @(posedge clk) begin
        if (sa_fc_valid) begin
          sa_feed_k[key] <= sa_kreg[sa_fc_set][key][FEED_W*sa_fc_group+:FEED_W];
        end
      end

      assign sa_col_k[FEED_W*key+:FEED_W] = sa_feed_k[key];
    end
  endgenerate

endmodule
