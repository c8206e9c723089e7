// Output array control. P rows fill three buffers, one slice each, and the
// oldest full buffer whose V tile is loaded issues its d/4 O words in order,
// one a cycle, reading O unless the slice is a sub-block's first. Two
// consecutive words form a pair that the next of four PE groups runs over
// eight cycles, and every later step of a pair is timed from the grant of
// its second word. With the safety layer the first words of two slices, and
// their last words, are granted at least 16 cycles apart, so that the
// row-serial checksum column and row check keep up with the slices.
module rzf_out_ctrl #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    flt_flush,
    job_start,
    job_desc,
    vtile_valid,
    vtile_ready,
    vtile_slot,
    vtile_opset,
    p_valid,
    p_ready,
    p_row,
    p_cmd,
    p_wr_par,
    v_rd_en,
    v_rd_slot,
    v_rd_pair,
    v_rd_gnt,
    o_rd_en,
    o_rd_bank,
    o_rd_addr,
    o_rd_gnt,
    oa_fill_valid,
    oa_fill_buf,
    oa_vland_valid,
    oa_vland_set,
    oa_vland_key,
    oa_vland_pair,
    oa_vland_sum,
    oa_vbus_valid,
    oa_vbus_set,
    oa_vbus_word,
    oa_vbus_group,
    oa_vbus_second,
    oa_grp_active,
    oa_grp_step,
    oa_grp_pbuf,
    oa_mul_valid,
    oa_mul_pbuf,
    oa_base_valid,
    oa_base_zero,
    oa_base_first_word,
    oa_wr_valid,
    oa_wr_group,
    oa_wr_bank,
    oa_wr_addr,
    oa_wr_par,
    oa_last_word,
    oa_ck_start,
    oa_ck_buf,
    oa_ck_set,
    oa_ck_sub,
    oa_ck_rdbank,
    oa_ck_first,
    oa_done,
    oa_done_tag,
    oa_done_sub,
    oa_done_bank,
    oa_done_place_par,
    oa_done_pbuf,
    oa_busy
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"

  localparam BUFS = 3;
  localparam BUF_W = 2;
  localparam GROUPS = 4;
  localparam GROUP_W = 2;
  localparam STEP_W = 3;  // eight cycles of a pair
  localparam WORD_W = 5;  // O word within a sub-block, d/4 of them
  localparam WORD_SHIFT = 2;
  localparam TILE_W = 2;  // tile number modulo 4, counted from job start
  localparam KEY_W = 4;
  localparam VPAIR_W = 2;
  localparam VPAIR_SHIFT = 5;  // 32 columns per word pair
  localparam SETS = 2;
  localparam [1:0] V_PAIR_BASE = 2'b01;  // V key j starts at word pair 64 + 4j
  localparam LAT = RZF_SPAD_RD_LAT;
  localparam MUL_LAT = 3;
  localparam BASE_AT = LAT + MUL_LAT;  // grant to alpha (*) O_old
  // Pair events count from the grant of the pair's second word. Driver step 0
  // comes one cycle later and P is free after driver step 7. The two O words
  // are on the PE outputs after 13 and 14 cycles, one register before the
  // write port.
  localparam RELEASE_AT = 8;
  localparam WRITE_FIRST_AT = 13;
  localparam WRITE_SECOND_AT = 14;
  localparam DONE_AT = 15;
  localparam D_LSB = RZF_DW_FLAGS * RZF_DESC_WORD_W + RZF_DF_D_LSB;
  localparam SAFETY = RZF_HAS_SAFETY != 0;
  // Checksum words of the slot, loaded after the V words
  localparam SUM_INDEX_W = 2;
  localparam [SUM_INDEX_W-1:0] SUM_LAST = 2'd2;
  localparam [RZF_SLOT_PAIR_W-1:0] SUM_PAIR = RZF_SLOT_VSUM_WORD[RZF_SLOT_PAIR_W:1];
  localparam PART_W = 1;
  localparam [PART_W-1:0] PART_V = 1'b0;
  // The checksum column and the row check take one row a cycle, so slices
  // are spaced by the 16 rows of a sub-block
  localparam SPACE_W = 4;
  localparam [SPACE_W-1:0] SPACE_START = {SPACE_W{1'b1}};
  localparam PB_STATE_W = 2;
  localparam [PB_STATE_W-1:0] PB_FREE = 2'd0;
  localparam [PB_STATE_W-1:0] PB_FILL = 2'd1;
  localparam [PB_STATE_W-1:0] PB_FULL = 2'd2;
  localparam [PB_STATE_W-1:0] PB_TAIL = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire flt_flush;
  input wire job_start;
  // Only the head dimension is used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RZF_DESC_W-1:0] job_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire vtile_valid;
  output wire vtile_ready;
  input wire [RZF_SLOT_W-1:0] vtile_slot;
  input wire vtile_opset;
  input wire p_valid;
  output wire p_ready;
  input wire [RZF_ROW_W-1:0] p_row;
  input wire [RZF_CMD_W-1:0] p_cmd;
  input wire p_wr_par;
  output wire v_rd_en;
  output wire [RZF_SLOT_W-1:0] v_rd_slot;
  output wire [RZF_SLOT_PAIR_W-1:0] v_rd_pair;
  input wire v_rd_gnt;
  output wire o_rd_en;
  output wire [RZF_O_BANK_W-1:0] o_rd_bank;
  output wire [RZF_O_ADDR_W-1:0] o_rd_addr;
  input wire o_rd_gnt;
  output wire oa_fill_valid;
  output wire [BUF_W-1:0] oa_fill_buf;
  output wire oa_vland_valid;
  output wire oa_vland_set;
  output wire [KEY_W-1:0] oa_vland_key;
  output wire [VPAIR_W-1:0] oa_vland_pair;
  output wire oa_vland_sum;
  output wire oa_vbus_valid;
  output wire oa_vbus_set;
  output wire [WORD_W-1:0] oa_vbus_word;
  output wire [GROUP_W-1:0] oa_vbus_group;
  output wire oa_vbus_second;
  output reg [GROUPS-1:0] oa_grp_active;
  output wire [GROUPS*STEP_W-1:0] oa_grp_step;
  output wire [GROUPS*BUF_W-1:0] oa_grp_pbuf;
  output wire oa_mul_valid;
  output wire [BUF_W-1:0] oa_mul_pbuf;
  output wire oa_base_valid;
  output wire oa_base_zero;
  output wire oa_base_first_word;
  output wire oa_wr_valid;
  output wire [GROUP_W-1:0] oa_wr_group;
  output wire [RZF_O_BANK_W-1:0] oa_wr_bank;
  output wire [RZF_O_ADDR_W-1:0] oa_wr_addr;
  output wire oa_wr_par;
  output wire [WORD_W-1:0] oa_last_word;
  output wire oa_ck_start;
  output wire [BUF_W-1:0] oa_ck_buf;
  output wire oa_ck_set;
  output wire [RZF_SUB_W-1:0] oa_ck_sub;
  output wire [RZF_O_BANK_W-1:0] oa_ck_rdbank;
  output wire oa_ck_first;
  output reg oa_done;
  output reg [RZF_TAG_W-1:0] oa_done_tag;
  output reg [RZF_SUB_W-1:0] oa_done_sub;
  output reg [RZF_O_BANK_W-1:0] oa_done_bank;
  output reg oa_done_place_par;
  output reg [BUF_W-1:0] oa_done_pbuf;
  output wire oa_busy;

  wire [RZF_D_W-1:0] oa_d = job_desc[D_LSB+:RZF_D_W];
  assign oa_last_word = oa_d[WORD_SHIFT+:WORD_W] - 1'b1;  // d = 128 wraps to 32 - 1
  wire [  VPAIR_W:0] oa_vpairs = oa_d[RZF_D_W-1:VPAIR_SHIFT] + {{VPAIR_W{1'b0}}, |oa_d[VPAIR_SHIFT-1:0]};

  function [BUF_W-1:0] next_buf;
    input [BUF_W-1:0] index;
    begin
      next_buf = (index == BUFS - 1) ? {BUF_W{1'b0}} : index + 1'b1;
    end
  endfunction

  // No transfer is accepted until the first clock edge after reset
  reg oa_alive;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oa_alive <= 1'b0;
    end else begin
      oa_alive <= 1'b1;
    end
  end

  // P buffers

  reg [PB_STATE_W-1:0] oa_pb_state[0:BUFS-1];
  reg [RZF_CMD_W-1:0] oa_pb_cmd[0:BUFS-1];
  reg oa_pb_wr_par[0:BUFS-1];
  reg [TILE_W-1:0] oa_pb_tile[0:BUFS-1];
  reg [BUF_W-1:0] oa_fill_ptr;
  reg [BUF_W-1:0] oa_run_ptr;

  // Tile numbers in the P stream. Sets alternate tile by tile, so a change of
  // operand set between slices starts the next tile.
  reg oa_st_any;
  reg oa_st_opset;
  reg [TILE_W-1:0] oa_st_tile;

  wire oa_p_fire = p_valid & p_ready;
  wire oa_p_first_row = p_row == {RZF_ROW_W{1'b0}};
  wire oa_p_last_row = p_row == {RZF_ROW_W{1'b1}};
  wire oa_p_opset = p_cmd[RZF_CMD_OPSET_BIT];
  wire [TILE_W-1:0] oa_p_tile =
      !oa_st_any ? {TILE_W{1'b0}} : oa_st_tile + {{(TILE_W - 1) {1'b0}}, oa_p_opset != oa_st_opset};
  wire oa_fill_open = (oa_pb_state[oa_fill_ptr] == PB_FREE) | (oa_pb_state[oa_fill_ptr] == PB_FILL);

  assign p_ready = oa_fill_open & oa_alive & ~flt_flush;
  assign oa_fill_valid = oa_p_fire;
  assign oa_fill_buf = oa_fill_ptr;

  always @(posedge clk) begin
    if (oa_p_fire && oa_p_first_row) begin
      oa_pb_cmd[oa_fill_ptr] <= p_cmd;
      oa_pb_wr_par[oa_fill_ptr] <= p_wr_par;
      oa_pb_tile[oa_fill_ptr] <= oa_p_tile;
    end
  end

  // V operand sets and tile loads

  wire [SETS-1:0] oa_set_ready;
  reg [SETS-1:0] oa_set_valid;
  reg [TILE_W-1:0] oa_set_tile[0:SETS-1];
  reg [TILE_W-1:0] oa_vt_count;
  reg [TILE_W-1:0] oa_vt_tile;
  // Load state for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire oa_vt_pending;
  wire oa_vt_loading;
  /* verilator lint_on UNUSEDSIGNAL */
  wire oa_vt_set;
  wire oa_vt_done;

  wire oa_vt_fire = vtile_valid & vtile_ready;
  wire oa_vt_restart = eng_clear | flt_flush | job_start;

  // The set's previous tile is two back. Its users are gone once the P
  // stream has reached the tile after it and no buffer still holds one.
  wire [TILE_W-1:0] oa_vt_old_tile = oa_vt_tile - SETS[TILE_W-1:0];
  reg oa_vt_old_held;
  integer buffer;
  always @(*) begin
    oa_vt_old_held = 1'b0;
    for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
      if (oa_pb_state[buffer] != PB_FREE && oa_pb_state[buffer] != PB_TAIL && oa_pb_tile[buffer] == oa_vt_old_tile) begin
        oa_vt_old_held = 1'b1;
      end
    end
  end
  wire oa_vt_stream_past = oa_st_any & (oa_st_tile == oa_vt_tile - 1'b1);
  wire oa_vt_clear = ~oa_set_valid[oa_vt_set] | (oa_vt_stream_past & ~oa_vt_old_held);

  // The checksum words follow the V words, and their landings carry the
  // word index in the pair field
  wire [PART_W-1:0] oa_vl_part;
  wire [VPAIR_W-1:0] oa_vl_pair;
  wire [SUM_INDEX_W-1:0] oa_vl_index;

  rzf_tile_loader #(
      .KEY_W    (KEY_W),
      .PAIR_W   (VPAIR_W),
      .PART_W   (PART_W),
      .INDEX_W  (SUM_INDEX_W),
      .WORD_BASE(V_PAIR_BASE),
      .SUMS     (RZF_HAS_SAFETY)
  ) u_loader (
      .clk          (clk),
      .rst_n        (rst_n),
      .tl_clear     (eng_clear | flt_flush),
      .tl_restart   (job_start),
      .tl_open      (oa_alive & ~flt_flush),
      .tile_valid   (vtile_valid),
      .tile_ready   (vtile_ready),
      .tile_slot    (vtile_slot),
      .tile_opset   (vtile_opset),
      .tl_start_ok  (oa_vt_clear),
      .tl_pairs     (oa_vpairs),
      .tl_sum_last  (SUM_LAST),
      .tl_sum_base  (SUM_PAIR),
      .rd_en        (v_rd_en),
      .rd_slot      (v_rd_slot),
      .rd_pair      (v_rd_pair),
      .rd_gnt       (v_rd_gnt),
      .tl_pending   (oa_vt_pending),
      .tl_loading   (oa_vt_loading),
      .tl_set       (oa_vt_set),
      .tl_set_ready (oa_set_ready),
      .tl_done      (oa_vt_done),
      .tl_land_valid(oa_vland_valid),
      .tl_land_part (oa_vl_part),
      .tl_land_key  (oa_vland_key),
      .tl_land_pair (oa_vl_pair),
      .tl_land_index(oa_vl_index)
  );

  assign oa_vland_set  = oa_vt_set;
  assign oa_vland_sum  = oa_vl_part != PART_V;
  assign oa_vland_pair = oa_vland_sum ? oa_vl_index : oa_vl_pair;

  // Tile numbers of the loads and the sets
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oa_vt_count  <= {TILE_W{1'b0}};
      oa_set_valid <= {SETS{1'b0}};
    end else if (oa_vt_restart) begin
      oa_vt_count  <= {TILE_W{1'b0}};
      oa_set_valid <= {SETS{1'b0}};
    end else begin
      if (oa_vt_fire) begin
        oa_vt_count <= oa_vt_count + 1'b1;
      end
      if (oa_vt_done) begin
        oa_set_valid[oa_vt_set] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (oa_vt_fire) begin
      oa_vt_tile <= oa_vt_count;
    end
    if (oa_vt_done) begin
      oa_set_tile[oa_vt_set] <= oa_vt_tile;
    end
  end

  // Word issue

  reg [WORD_W-1:0] oa_word;
  reg [GROUP_W-1:0] oa_pair_group;

  wire [RZF_CMD_W-1:0] oa_run_cmd = oa_pb_cmd[oa_run_ptr];
  wire oa_run_set = oa_run_cmd[RZF_CMD_OPSET_BIT];
  wire oa_run_first = oa_run_cmd[RZF_CMD_FIRST_BIT];
  // Slice spacing for the checksum column and the row check
  reg [SPACE_W-1:0] oa_first_wait;
  reg [SPACE_W-1:0] oa_last_wait;
  wire oa_first_free = (oa_word != {WORD_W{1'b0}}) | (oa_first_wait == {SPACE_W{1'b0}});
  wire oa_last_free = (oa_word != oa_last_word) | (oa_last_wait == {SPACE_W{1'b0}});
  wire oa_space_ok = ~SAFETY | (oa_first_free & oa_last_free);

  wire oa_run_ok = (oa_pb_state[oa_run_ptr] == PB_FULL) & oa_set_ready[oa_run_set] &
      (oa_set_tile[oa_run_set] == oa_pb_tile[oa_run_ptr]) & oa_space_ok;
  // A first slice reads no state, so each of its words is granted at once
  wire oa_grant = oa_run_ok & (oa_run_first | o_rd_gnt);
  wire oa_grant_second = oa_grant & oa_word[0];
  wire oa_grant_last = oa_grant & (oa_word == oa_last_word);
  wire oa_grant_first = oa_grant & (oa_word == {WORD_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oa_first_wait <= {SPACE_W{1'b0}};
      oa_last_wait  <= {SPACE_W{1'b0}};
    end else if (eng_clear || flt_flush || !SAFETY) begin
      oa_first_wait <= {SPACE_W{1'b0}};
      oa_last_wait  <= {SPACE_W{1'b0}};
    end else begin
      if (oa_grant_first) begin
        oa_first_wait <= SPACE_START;
      end else if (oa_first_wait != {SPACE_W{1'b0}}) begin
        oa_first_wait <= oa_first_wait - 1'b1;
      end
      if (oa_grant_last) begin
        oa_last_wait <= SPACE_START;
      end else if (oa_last_wait != {SPACE_W{1'b0}}) begin
        oa_last_wait <= oa_last_wait - 1'b1;
      end
    end
  end

  // Checksum pass of the slice, from the grant of its first word
  assign oa_ck_start  = oa_grant_first;
  assign oa_ck_buf    = oa_run_ptr;
  assign oa_ck_set    = oa_run_set;
  assign oa_ck_sub    = oa_run_cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W];
  assign oa_ck_rdbank = oa_run_cmd[RZF_CMD_RDBANK_LSB+:RZF_O_BANK_W];
  assign oa_ck_first  = oa_run_first;

  assign o_rd_en   = oa_run_ok & ~oa_run_first;
  assign o_rd_bank = oa_run_cmd[RZF_CMD_RDBANK_LSB+:RZF_O_BANK_W];
  assign o_rd_addr = {oa_run_cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W], oa_word};

  // Granted words. The V bus is loaded one cycle on, the alphas reach the
  // multipliers LAT cycles on and the base is ready BASE_AT cycles on.
  reg [BASE_AT:1] oa_gr_valid;
  reg [BASE_AT:1] oa_gr_zero;
  reg [BASE_AT:1] oa_gr_first_word;
  reg [BUF_W-1:0] oa_gr_pbuf[1:BASE_AT];
  reg oa_gr_set_s1;
  reg [WORD_W-1:0] oa_gr_word_s1;
  reg [GROUP_W-1:0] oa_gr_group_s1;

  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oa_gr_valid <= {BASE_AT{1'b0}};
    end else if (eng_clear || flt_flush) begin
      oa_gr_valid <= {BASE_AT{1'b0}};
    end else begin
      oa_gr_valid <= {oa_gr_valid[BASE_AT-1:1], oa_grant};
    end
  end

  always @(posedge clk) begin
    oa_gr_zero <= {oa_gr_zero[BASE_AT-1:1], oa_run_first};
    oa_gr_first_word <= {oa_gr_first_word[BASE_AT-1:1], ~oa_word[0]};
    oa_gr_pbuf[1] <= oa_run_ptr;
    for (stage = 2; stage <= BASE_AT; stage = stage + 1) begin
      oa_gr_pbuf[stage] <= oa_gr_pbuf[stage-1];
    end
    oa_gr_set_s1   <= oa_run_set;
    oa_gr_word_s1  <= oa_word;
    oa_gr_group_s1 <= oa_pair_group;
  end

  assign oa_vbus_valid = oa_gr_valid[1];
  assign oa_vbus_set = oa_gr_set_s1;
  assign oa_vbus_word = oa_gr_word_s1;
  assign oa_vbus_group = oa_gr_group_s1;
  assign oa_vbus_second = ~oa_gr_first_word[1];
  assign oa_mul_valid = oa_gr_valid[LAT];
  assign oa_mul_pbuf = oa_gr_pbuf[LAT];
  assign oa_base_valid = oa_gr_valid[BASE_AT];
  assign oa_base_zero = oa_gr_zero[BASE_AT];
  assign oa_base_first_word = oa_gr_first_word[BASE_AT];

  // Pair events, timed from the grant of the second word. They carry the
  // write fields, because the P buffer and its command are released first.
  localparam FIELDS_W = 1 + RZF_SUB_W + RZF_O_BANK_W + RZF_TAG_W;

  reg [DONE_AT:1] oa_pe_valid;
  reg [DONE_AT:1] oa_pe_last;
  reg [GROUP_W-1:0] oa_pe_group[1:DONE_AT];
  reg [BUF_W-1:0] oa_pe_pbuf[1:DONE_AT];
  reg [WORD_W-1:0] oa_pe_word[1:DONE_AT];
  reg [FIELDS_W-1:0] oa_pe_fields[1:DONE_AT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oa_pe_valid <= {DONE_AT{1'b0}};
    end else if (eng_clear || flt_flush) begin
      oa_pe_valid <= {DONE_AT{1'b0}};
    end else begin
      oa_pe_valid <= {oa_pe_valid[DONE_AT-1:1], oa_grant_second};
    end
  end

  always @(posedge clk) begin
    oa_pe_last <= {oa_pe_last[DONE_AT-1:1], oa_grant_last};
    oa_pe_group[1] <= oa_pair_group;
    oa_pe_pbuf[1] <= oa_run_ptr;
    oa_pe_word[1] <= oa_word;
    oa_pe_fields[1] <= {
      oa_pb_wr_par[oa_run_ptr],
      oa_run_cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W],
      oa_run_cmd[RZF_CMD_WRBANK_LSB+:RZF_O_BANK_W],
      oa_run_cmd[RZF_CMD_TAG_LSB+:RZF_TAG_W]
    };
    for (stage = 2; stage <= DONE_AT; stage = stage + 1) begin
      oa_pe_group[stage]  <= oa_pe_group[stage-1];
      oa_pe_pbuf[stage]   <= oa_pe_pbuf[stage-1];
      oa_pe_word[stage]   <= oa_pe_word[stage-1];
      oa_pe_fields[stage] <= oa_pe_fields[stage-1];
    end
  end

  // O writes of the two words of a pair
  wire oa_wr_first = oa_pe_valid[WRITE_FIRST_AT];
  localparam PLACE_W = 1 + RZF_SUB_W + RZF_O_BANK_W;
  wire [PLACE_W-1:0] oa_wr_place = oa_wr_first ? oa_pe_fields[WRITE_FIRST_AT][FIELDS_W-1:RZF_TAG_W] :
      oa_pe_fields[WRITE_SECOND_AT][FIELDS_W-1:RZF_TAG_W];
  wire [WORD_W-1:0] oa_wr_word = oa_wr_first ? oa_pe_word[WRITE_FIRST_AT] - 1'b1 : oa_pe_word[WRITE_SECOND_AT];

  assign oa_wr_valid = oa_pe_valid[WRITE_FIRST_AT] | oa_pe_valid[WRITE_SECOND_AT];
  assign oa_wr_group = oa_wr_first ? oa_pe_group[WRITE_FIRST_AT] : oa_pe_group[WRITE_SECOND_AT];
  assign oa_wr_bank  = oa_wr_place[RZF_O_BANK_W-1:0];
  assign oa_wr_addr  = {oa_wr_place[PLACE_W-2-:RZF_SUB_W], oa_wr_word};
  assign oa_wr_par   = oa_wr_place[PLACE_W-1];

  // Done once the slice's last write has gone out
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oa_done <= 1'b0;
      oa_done_tag <= {RZF_TAG_W{1'b0}};
      oa_done_sub <= {RZF_SUB_W{1'b0}};
      oa_done_bank <= {RZF_O_BANK_W{1'b0}};
      oa_done_place_par <= 1'b0;
      oa_done_pbuf <= {BUF_W{1'b0}};
    end else if (eng_clear || flt_flush) begin
      oa_done <= 1'b0;
      oa_done_tag <= {RZF_TAG_W{1'b0}};
      oa_done_sub <= {RZF_SUB_W{1'b0}};
      oa_done_bank <= {RZF_O_BANK_W{1'b0}};
      oa_done_place_par <= 1'b0;
      oa_done_pbuf <= {BUF_W{1'b0}};
    end else begin
      oa_done <= oa_pe_valid[DONE_AT] & oa_pe_last[DONE_AT];
      oa_done_tag <= oa_pe_fields[DONE_AT][RZF_TAG_W-1:0];
      oa_done_sub <= oa_pe_fields[DONE_AT][FIELDS_W-2-:RZF_SUB_W];
      oa_done_place_par <= oa_pe_fields[DONE_AT][FIELDS_W-1];
      oa_done_bank <= oa_pe_fields[DONE_AT][RZF_TAG_W+:RZF_O_BANK_W];
      oa_done_pbuf <= oa_pe_pbuf[DONE_AT];
    end
  end

  // Group drivers, one pair each for eight cycles
  reg [STEP_W-1:0] oa_grp_step_r[0:GROUPS-1];
  reg [ BUF_W-1:0] oa_grp_pbuf_r[0:GROUPS-1];

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          oa_grp_active[group] <= 1'b0;
          oa_grp_step_r[group] <= {STEP_W{1'b0}};
        end else if (eng_clear || flt_flush) begin
          oa_grp_active[group] <= 1'b0;
          oa_grp_step_r[group] <= {STEP_W{1'b0}};
        end else if (oa_grant_second && oa_pair_group == group) begin
          oa_grp_active[group] <= 1'b1;
          oa_grp_step_r[group] <= {STEP_W{1'b0}};
        end else if (oa_grp_active[group]) begin
          oa_grp_step_r[group] <= oa_grp_step_r[group] + 1'b1;
          oa_grp_active[group] <= oa_grp_step_r[group] != {STEP_W{1'b1}};
        end
      end

      always @(posedge clk) begin
        if (oa_grant_second && oa_pair_group == group) begin
          oa_grp_pbuf_r[group] <= oa_run_ptr;
        end
      end

      assign oa_grp_step[STEP_W*group+:STEP_W] = oa_grp_step_r[group];
      assign oa_grp_pbuf[BUF_W*group+:BUF_W]   = oa_grp_pbuf_r[group];
    end
  endgenerate

  assign oa_busy = |oa_grp_active;

  // Buffer states and pointers

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oa_fill_ptr <= {BUF_W{1'b0}};
      oa_run_ptr <= {BUF_W{1'b0}};
      oa_word <= {WORD_W{1'b0}};
      oa_pair_group <= {GROUP_W{1'b0}};
      oa_st_any <= 1'b0;
      oa_st_opset <= 1'b0;
      oa_st_tile <= {TILE_W{1'b0}};
      for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
        oa_pb_state[buffer] <= PB_FREE;
      end
    end else if (eng_clear || flt_flush) begin
      oa_fill_ptr <= {BUF_W{1'b0}};
      oa_run_ptr <= {BUF_W{1'b0}};
      oa_word <= {WORD_W{1'b0}};
      oa_pair_group <= {GROUP_W{1'b0}};
      oa_st_any <= 1'b0;
      oa_st_opset <= 1'b0;
      oa_st_tile <= {TILE_W{1'b0}};
      for (buffer = 0; buffer < BUFS; buffer = buffer + 1) begin
        oa_pb_state[buffer] <= PB_FREE;
      end
    end else begin
      if (job_start) begin
        oa_st_any <= 1'b0;
      end else if (oa_p_fire && oa_p_first_row) begin
        oa_st_any   <= 1'b1;
        oa_st_opset <= oa_p_opset;
        oa_st_tile  <= oa_p_tile;
      end

      // Fill
      if (oa_p_fire) begin
        oa_pb_state[oa_fill_ptr] <= oa_p_last_row ? PB_FULL : PB_FILL;
        if (oa_p_last_row) begin
          oa_fill_ptr <= next_buf(oa_fill_ptr);
        end
      end

      // Issue
      if (oa_grant) begin
        oa_word <= oa_grant_last ? {WORD_W{1'b0}} : oa_word + 1'b1;
        if (oa_grant_second) begin
          oa_pair_group <= oa_pair_group + 1'b1;
        end
        if (oa_grant_last) begin
          oa_pb_state[oa_run_ptr] <= PB_TAIL;
          oa_run_ptr <= next_buf(oa_run_ptr);
        end
      end

      // The drivers are done with the buffer after the last pair's step 7
      if (oa_pe_valid[RELEASE_AT] && oa_pe_last[RELEASE_AT]) begin
        oa_pb_state[oa_pe_pbuf[RELEASE_AT]] <= PB_FREE;
      end
    end
  end

endmodule
