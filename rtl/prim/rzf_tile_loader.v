// Operand tile loader of the score and output arrays. A tile command is taken
// while no load is pending, and its load starts once the user reports that
// the set's old tile has no more users. The load reads one word pair a granted
// cycle, key by key, and with SUMS then the tile's checksum parts, one part
// after the other. The set is ready again once the last pair has landed.
module rzf_tile_loader #(
    parameter KEY_W = 4,
    parameter PAIR_W = 2,
    parameter PART_W = 1,
    parameter INDEX_W = 2,
    parameter WORD_BASE = 0,
    parameter SUMS = 1
) (
    clk,
    rst_n,
    tl_clear,
    tl_restart,
    tl_open,
    tile_valid,
    tile_ready,
    tile_slot,
    tile_opset,
    tl_start_ok,
    tl_pairs,
    tl_sum_last,
    tl_sum_base,
    rd_en,
    rd_slot,
    rd_pair,
    rd_gnt,
    tl_pending,
    tl_loading,
    tl_set,
    tl_set_ready,
    tl_done,
    tl_land_valid,
    tl_land_part,
    tl_land_key,
    tl_land_pair,
    tl_land_index
);
  `include "rzf_params.vh"

  localparam SETS = 2;
  localparam PARTS = (1 << PART_W) - 1;
  localparam LOAD_W = KEY_W + PAIR_W + 1;
  localparam BASE_W = RZF_SLOT_PAIR_W - KEY_W - PAIR_W;
  localparam [BASE_W-1:0] WORD_BASE_BITS = WORD_BASE[BASE_W-1:0];
  localparam LAT = RZF_SPAD_RD_LAT;
  localparam [PART_W-1:0] PART_WORDS = {PART_W{1'b0}};
  localparam [PART_W-1:0] PART_LAST = {PART_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire tl_clear;
  input wire tl_restart;
  input wire tl_open;
  input wire tile_valid;
  output wire tile_ready;
  input wire [RZF_SLOT_W-1:0] tile_slot;
  input wire tile_opset;
  input wire tl_start_ok;
  input wire [PAIR_W:0] tl_pairs;
  input wire [PARTS*INDEX_W-1:0] tl_sum_last;
  input wire [PARTS*RZF_SLOT_PAIR_W-1:0] tl_sum_base;
  output wire rd_en;
  output wire [RZF_SLOT_W-1:0] rd_slot;
  output wire [RZF_SLOT_PAIR_W-1:0] rd_pair;
  input wire rd_gnt;
  output reg tl_pending;
  output reg tl_loading;
  output reg tl_set;
  output reg [SETS-1:0] tl_set_ready;
  output wire tl_done;
  output wire tl_land_valid;
  output wire [PART_W-1:0] tl_land_part;
  output wire [KEY_W-1:0] tl_land_key;
  output wire [PAIR_W-1:0] tl_land_pair;
  output wire [INDEX_W-1:0] tl_land_index;

  reg [RZF_SLOT_W-1:0] tl_slot;
  reg [KEY_W-1:0] tl_key;
  reg [PAIR_W-1:0] tl_pair;
  reg [PART_W-1:0] tl_part;
  reg [INDEX_W-1:0] tl_index;
  reg tl_issued;
  reg [LOAD_W-1:0] tl_left;

  wire tl_fire = tile_valid & tile_ready;
  wire tl_rd_fire = rd_en & rd_gnt;
  wire tl_start = tl_pending & ~tl_loading & tl_start_ok;
  wire [PAIR_W-1:0] tl_last_pair = tl_pairs[PAIR_W-1:0] - 1'b1;
  wire tl_words_last = (tl_key == {KEY_W{1'b1}}) & (tl_pair == tl_last_pair);

  // Last index and base pair of the current checksum part
  reg [INDEX_W-1:0] tl_part_last;
  reg [RZF_SLOT_PAIR_W-1:0] tl_part_base;
  integer part;
  always @(*) begin
    tl_part_last = {INDEX_W{1'b0}};
    tl_part_base = {RZF_SLOT_PAIR_W{1'b0}};
    for (part = 1; part <= PARTS; part = part + 1) begin
      if (tl_part == part[PART_W-1:0]) begin
        tl_part_last = tl_sum_last[(part-1)*INDEX_W+:INDEX_W];
        tl_part_base = tl_sum_base[(part-1)*RZF_SLOT_PAIR_W+:RZF_SLOT_PAIR_W];
      end
    end
  end
  wire tl_part_done = tl_index == tl_part_last;

  // Word pairs of a load: 16 keys of the pairs, then every checksum part
  reg [LOAD_W-1:0] tl_sum_words;
  integer sum_part;
  always @(*) begin
    tl_sum_words = {LOAD_W{1'b0}};
    for (sum_part = 1; sum_part <= PARTS; sum_part = sum_part + 1) begin
      tl_sum_words = tl_sum_words + {{(LOAD_W - INDEX_W) {1'b0}}, tl_sum_last[(sum_part-1)*INDEX_W+:INDEX_W]} + 1'b1;
    end
  end
  wire [LOAD_W-1:0] tl_words = {tl_pairs, {KEY_W{1'b0}}} + (SUMS != 0 ? tl_sum_words : {LOAD_W{1'b0}});
  wire tl_rd_last = (SUMS != 0) ? (tl_part == PART_LAST) & tl_part_done : tl_words_last;

  assign tile_ready = ~tl_pending & tl_open;
  assign rd_en = tl_loading & ~tl_issued;
  assign rd_slot = tl_slot;
  assign rd_pair = (tl_part == PART_WORDS) ? {WORD_BASE_BITS, tl_key, tl_pair} :
      tl_part_base + {{(RZF_SLOT_PAIR_W - INDEX_W) {1'b0}}, tl_index};

  // Loads in flight
  reg [LAT-1:0] tl_pipe_valid;
  reg [PART_W*LAT-1:0] tl_pipe_part;
  reg [KEY_W*LAT-1:0] tl_pipe_key;
  reg [PAIR_W*LAT-1:0] tl_pipe_pair;
  reg [INDEX_W*LAT-1:0] tl_pipe_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_pipe_valid <= {LAT{1'b0}};
    end else if (tl_clear) begin
      tl_pipe_valid <= {LAT{1'b0}};
    end else begin
      tl_pipe_valid <= {tl_pipe_valid[LAT-2:0], tl_rd_fire};
    end
  end

  always @(posedge clk) begin
    tl_pipe_part  <= {tl_pipe_part[PART_W*(LAT-1)-1:0], tl_part};
    tl_pipe_key   <= {tl_pipe_key[KEY_W*(LAT-1)-1:0], tl_key};
    tl_pipe_pair  <= {tl_pipe_pair[PAIR_W*(LAT-1)-1:0], tl_pair};
    tl_pipe_index <= {tl_pipe_index[INDEX_W*(LAT-1)-1:0], tl_index};
  end

  assign tl_land_valid = tl_pipe_valid[LAT-1];
  assign tl_land_part = tl_pipe_part[PART_W*LAT-1-:PART_W];
  assign tl_land_key = tl_pipe_key[KEY_W*LAT-1-:KEY_W];
  assign tl_land_pair = tl_pipe_pair[PAIR_W*LAT-1-:PAIR_W];
  assign tl_land_index = tl_pipe_index[INDEX_W*LAT-1-:INDEX_W];
  assign tl_done = tl_land_valid & (tl_left == {{(LOAD_W - 1) {1'b0}}, 1'b1});

  // Load state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_pending <= 1'b0;
      tl_loading <= 1'b0;
      tl_issued <= 1'b0;
      tl_key <= {KEY_W{1'b0}};
      tl_pair <= {PAIR_W{1'b0}};
      tl_part <= PART_WORDS;
      tl_index <= {INDEX_W{1'b0}};
      tl_left <= {LOAD_W{1'b0}};
      tl_set_ready <= {SETS{1'b0}};
    end else if (tl_clear || tl_restart) begin
      tl_pending <= 1'b0;
      tl_loading <= 1'b0;
      tl_issued <= 1'b0;
      tl_key <= {KEY_W{1'b0}};
      tl_pair <= {PAIR_W{1'b0}};
      tl_part <= PART_WORDS;
      tl_index <= {INDEX_W{1'b0}};
      tl_left <= {LOAD_W{1'b0}};
      tl_set_ready <= {SETS{1'b0}};
    end else begin
      // The set keeps serving its old tile until the load starts
      if (tl_fire) begin
        tl_pending <= 1'b1;
      end

      if (tl_start) begin
        tl_loading <= 1'b1;
        tl_issued <= 1'b0;
        tl_key <= {KEY_W{1'b0}};
        tl_pair <= {PAIR_W{1'b0}};
        tl_part <= PART_WORDS;
        tl_index <= {INDEX_W{1'b0}};
        tl_left <= tl_words;
        tl_set_ready[tl_set] <= 1'b0;
      end

      // One pair a granted cycle, key by key, then part by part
      if (tl_rd_fire) begin
        tl_issued <= tl_rd_last;
        if (tl_part == PART_WORDS) begin
          tl_pair <= (tl_pair == tl_last_pair) ? {PAIR_W{1'b0}} : tl_pair + 1'b1;
          tl_key  <= tl_key + {{(KEY_W - 1) {1'b0}}, tl_pair == tl_last_pair};
          if (SUMS != 0 && tl_words_last) begin
            tl_part <= tl_part + 1'b1;
          end
        end else begin
          tl_index <= tl_part_done ? {INDEX_W{1'b0}} : tl_index + 1'b1;
          if (tl_part_done) begin
            tl_part <= tl_part + 1'b1;
          end
        end
      end

      if (tl_land_valid) begin
        tl_left <= tl_left - 1'b1;
      end
      if (tl_done) begin
        tl_pending <= 1'b0;
        tl_loading <= 1'b0;
        tl_set_ready[tl_set] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (tl_fire) begin
      tl_set  <= tile_opset;
      tl_slot <= tile_slot;
    end
  end

endmodule
