// Job decode and block planner of the tile sequencer. At job start we latch
// the descriptor fields the loops need, then walk K/V heads and query blocks
// and work out every sub-block's row position, rows below L_q and number of
// active key tiles, one sub-block per cycle. Each finished block record goes
// into the sequencer's block ring, where the fill, issue and drain cursors
// pick it up.
module rzf_seq_plan (
    clk,
    rst_n,
    eng_clear,
    job_start,
    job_abort,
    job_desc,
    rld_pulse,
    rld_kv_head,
    rld_block,
    rld_row0,
    rld_bank,
    rld_block_seq,
    rld_q_seq,
    rld_none,
    ring_full,
    cfg_period,
    cfg_group_log,
    plan_sub_we,
    plan_sub,
    plan_sub_tiles,
    plan_sub_rows,
    plan_sub_valid,
    plan_push,
    plan_kv_head,
    plan_block,
    plan_row0,
    plan_block_tiles,
    plan_drain_bank,
    plan_bank,
    plan_block_seq,
    plan_q_seq,
    plan_last,
    plan_done
);
  // Shared constants, each module uses a few of them
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_desc.vh"
  `include "rzf_seq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [RZF_SUB_W-1:0] LAST_SUB = {RZF_SUB_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire job_start;
  input wire job_abort;
  input wire [RZF_DESC_W-1:0] job_desc;
  input wire rld_pulse;
  input wire [RZF_HEAD_W-1:0] rld_kv_head;
  input wire [RZF_POS_W-1:0] rld_block;
  input wire [RZF_POS_W-1:0] rld_row0;
  input wire [RZF_O_BANK_W-1:0] rld_bank;
  input wire [SEQ_BLOCK_SEQ_W-1:0] rld_block_seq;
  input wire [SEQ_Q_SEQ_W-1:0] rld_q_seq;
  input wire rld_none;
  input wire ring_full;
  output reg [SEQ_PERIOD_W-1:0] cfg_period;
  output reg [SEQ_GROUP_LOG_W-1:0] cfg_group_log;
  output reg plan_sub_we;
  output reg [RZF_SUB_W-1:0] plan_sub;
  output reg [SEQ_TILES_W-1:0] plan_sub_tiles;
  output reg [SEQ_ROWS_W-1:0] plan_sub_rows;
  output reg plan_sub_valid;
  output reg plan_push;
  output reg [RZF_HEAD_W-1:0] plan_kv_head;
  output reg [RZF_POS_W-1:0] plan_block;
  output reg [RZF_POS_W-1:0] plan_row0;
  output reg [SEQ_TILES_W-1:0] plan_block_tiles;
  output reg [RZF_O_BANK_W-1:0] plan_drain_bank;
  output wire [RZF_O_BANK_W-1:0] plan_bank;
  output reg [SEQ_BLOCK_SEQ_W-1:0] plan_block_seq;
  output reg [SEQ_Q_SEQ_W-1:0] plan_q_seq;
  output reg plan_last;
  output reg plan_done;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DECODE = 4'd1;
  localparam [3:0] ST_DECODE_KEY = 4'd2;
  localparam [3:0] ST_WAIT = 4'd3;
  localparam [3:0] ST_SUBS = 4'd4;
  localparam [3:0] ST_FLUSH = 4'd5;
  localparam [3:0] ST_PUSH = 4'd6;
  localparam [3:0] ST_NEXT = 4'd7;
  localparam [3:0] ST_DONE = 4'd8;

  localparam KEY_W = RZF_POS_W + 2;  // signed last visible key
  localparam KEY_TILE_W = KEY_W - 4;
  localparam [SEQ_ROWS_W-1:0] FULL_ROWS = RZF_SUB_ROWS;
  localparam [KEY_W-1:0] LAST_ROW_OFFSET = RZF_SUB_ROWS - 1;
  localparam [RZF_POS_W-1:0] BLOCK_ROWS = RZF_BLOCK_ROWS;

  // Descriptor fields
  wire [RZF_D_W-3:0] desc_quads = job_desc[32*RZF_DW_FLAGS+RZF_DF_D_LSB+2+:RZF_DF_D_W-2];
  wire [RZF_DF_G_W-1:0] desc_g = job_desc[32*RZF_DW_FLAGS+RZF_DF_G_LSB+:RZF_DF_G_W];
  wire desc_causal = job_desc[32*RZF_DW_FLAGS+RZF_DF_CAUSAL];
  wire [RZF_HEAD_W-1:0] desc_kv_heads = job_desc[32*RZF_DW_KV_HEADS+:RZF_HEAD_W];
  wire [RZF_POS_W-1:0] desc_len_q = job_desc[32*RZF_DW_LEN_Q+:RZF_POS_W];
  wire [RZF_POS_W-1:0] desc_len_k = job_desc[32*RZF_DW_LEN_K+:RZF_POS_W];
  wire [RZF_POS_W-1:0] desc_offset = job_desc[32*RZF_DW_CAUSAL_OFFSET+:RZF_POS_W];

  reg [3:0] plan_state;
  reg [RZF_D_W-3:0] cfg_quads;
  reg cfg_causal;
  reg [RZF_HEAD_W-1:0] cfg_kv_heads;
  reg [RZF_POS_W-1:0] cfg_len_q;
  reg [RZF_POS_W-1:0] cfg_len_k;
  reg [RZF_POS_W-1:0] cfg_offset;
  reg [SEQ_TILES_W-1:0] cfg_tiles;
  reg [RZF_POS_W-1:0] cfg_last_block;
  reg [KEY_W-1:0] cfg_key_reach;
  reg [KEY_W-1:0] cfg_last_key;
  reg [RZF_POS_W-1:0] cfg_last_row;
  reg [RZF_POS_W-1:0] cfg_block_rows;
  reg [RZF_SUB_W-1:0] cfg_sub_mask;

  reg [RZF_SUB_W-1:0] plan_next_sub;
  reg [1:0] plan_bank_count;
  reg plan_none;

  assign plan_bank = plan_bank_count;

  // Sub-block pipeline
  reg plan_valid_s1;
  reg [RZF_SUB_W-1:0] plan_sub_s1;
  reg [RZF_POS_W-1:0] plan_rows_left_s1;
  reg plan_in_range_s1;
  reg [KEY_W-1:0] plan_last_key_s1;

  wire [RZF_POS_W-1:0] plan_row_pos = plan_row0 | ({{(RZF_POS_W-RZF_SUB_W){1'b0}},
                                                    plan_next_sub & cfg_sub_mask} << 4);
  wire [KEY_TILE_W-1:0] plan_key_tile_s1 = plan_last_key_s1[KEY_W-1:4];
  wire plan_key_negative_s1 = plan_last_key_s1[KEY_W-1];
  wire plan_key_beyond_s1 = plan_key_tile_s1 >= {{(KEY_TILE_W - SEQ_TILES_W) {1'b0}}, cfg_tiles};
  wire [SEQ_TILES_W-1:0] plan_key_count_s1 = plan_key_tile_s1[SEQ_TILES_W-1:0] + 1'b1;
  wire [SEQ_TILES_W-1:0] plan_causal_tiles_s1 = plan_key_negative_s1 ? {SEQ_TILES_W{1'b0}} :
      plan_key_beyond_s1 ? cfg_tiles : plan_key_count_s1;
  wire [SEQ_TILES_W-1:0] plan_tiles_s1 = !plan_in_range_s1 ? {SEQ_TILES_W{1'b0}} :
      cfg_causal ? plan_causal_tiles_s1 : cfg_tiles;
  wire plan_few_rows_s1 = plan_rows_left_s1 < RZF_SUB_ROWS;

  wire [RZF_POS_W-1:0] plan_rows_left = cfg_len_q - plan_row_pos;
  wire plan_block_is_last_of_head = plan_block == cfg_last_block;
  wire plan_head_is_last = plan_kv_head == cfg_kv_heads - 1'b1;

  // Job decode
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_quads <= {(RZF_D_W - 2) {1'b0}};
      cfg_group_log <= {SEQ_GROUP_LOG_W{1'b0}};
      cfg_causal <= 1'b0;
      cfg_kv_heads <= {RZF_HEAD_W{1'b0}};
      cfg_len_q <= {RZF_POS_W{1'b0}};
      cfg_len_k <= {RZF_POS_W{1'b0}};
      cfg_offset <= {RZF_POS_W{1'b0}};
      cfg_period <= {SEQ_PERIOD_W{1'b0}};
      cfg_tiles <= {SEQ_TILES_W{1'b0}};
      cfg_last_block <= {RZF_POS_W{1'b0}};
      cfg_key_reach <= {KEY_W{1'b0}};
      cfg_last_key <= {KEY_W{1'b0}};
      cfg_last_row <= {RZF_POS_W{1'b0}};
      cfg_block_rows <= {RZF_POS_W{1'b0}};
      cfg_sub_mask <= {RZF_SUB_W{1'b0}};
    end else if (eng_clear) begin
      cfg_quads <= {(RZF_D_W - 2) {1'b0}};
      cfg_group_log <= {SEQ_GROUP_LOG_W{1'b0}};
      cfg_causal <= 1'b0;
      cfg_kv_heads <= {RZF_HEAD_W{1'b0}};
      cfg_len_q <= {RZF_POS_W{1'b0}};
      cfg_len_k <= {RZF_POS_W{1'b0}};
      cfg_offset <= {RZF_POS_W{1'b0}};
      cfg_period <= {SEQ_PERIOD_W{1'b0}};
      cfg_tiles <= {SEQ_TILES_W{1'b0}};
      cfg_last_block <= {RZF_POS_W{1'b0}};
      cfg_key_reach <= {KEY_W{1'b0}};
      cfg_last_key <= {KEY_W{1'b0}};
      cfg_last_row <= {RZF_POS_W{1'b0}};
      cfg_block_rows <= {RZF_POS_W{1'b0}};
      cfg_sub_mask <= {RZF_SUB_W{1'b0}};
    end else if (job_start || rld_pulse) begin
      cfg_quads <= desc_quads;
      case (desc_g)
        4'd2: cfg_group_log <= 2'd1;
        4'd4: cfg_group_log <= 2'd2;
        4'd8: cfg_group_log <= 2'd3;
        default: cfg_group_log <= 2'd0;
      endcase
      cfg_causal <= desc_causal;
      cfg_kv_heads <= desc_kv_heads;
      cfg_len_q <= desc_len_q;
      cfg_len_k <= desc_len_k;
      cfg_offset <= desc_offset;
    end else if (plan_state == ST_DECODE) begin
      cfg_period <= (cfg_quads > SEQ_MIN_PERIOD) ? cfg_quads : SEQ_MIN_PERIOD;
      cfg_tiles <= {1'b0, cfg_len_k[RZF_POS_W-1:4]} + (cfg_len_k[3:0] != 4'd0);
      cfg_last_row <= cfg_len_q - 1'b1;
      cfg_last_block <= (cfg_len_q - 1'b1) >> (SEQ_BLOCK_LOG - cfg_group_log);
      cfg_key_reach <= {{2{cfg_offset[RZF_POS_W-1]}}, cfg_offset} + LAST_ROW_OFFSET;
      cfg_block_rows <= BLOCK_ROWS >> cfg_group_log;
      cfg_sub_mask <= SEQ_SUB_MASK_G1 >> cfg_group_log;
    end else if (plan_state == ST_DECODE_KEY) begin
      cfg_last_key <= {2'b00, cfg_last_row} + {{2{cfg_offset[RZF_POS_W-1]}}, cfg_offset};
    end
  end

  // Block loop
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_state <= ST_IDLE;
      plan_kv_head <= {RZF_HEAD_W{1'b0}};
      plan_block <= {RZF_POS_W{1'b0}};
      plan_row0 <= {RZF_POS_W{1'b0}};
      plan_next_sub <= {RZF_SUB_W{1'b0}};
      plan_bank_count <= 2'd0;
      plan_block_seq <= {SEQ_BLOCK_SEQ_W{1'b0}};
      plan_q_seq <= {SEQ_Q_SEQ_W{1'b0}};
      plan_block_tiles <= {SEQ_TILES_W{1'b0}};
      plan_push <= 1'b0;
      plan_last <= 1'b0;
      plan_done <= 1'b0;
      plan_none <= 1'b0;
      plan_drain_bank <= {RZF_O_BANK_W{1'b0}};
    end else if (eng_clear) begin
      plan_state <= ST_IDLE;
      plan_kv_head <= {RZF_HEAD_W{1'b0}};
      plan_block <= {RZF_POS_W{1'b0}};
      plan_row0 <= {RZF_POS_W{1'b0}};
      plan_next_sub <= {RZF_SUB_W{1'b0}};
      plan_bank_count <= 2'd0;
      plan_block_seq <= {SEQ_BLOCK_SEQ_W{1'b0}};
      plan_q_seq <= {SEQ_Q_SEQ_W{1'b0}};
      plan_block_tiles <= {SEQ_TILES_W{1'b0}};
      plan_push <= 1'b0;
      plan_last <= 1'b0;
      plan_done <= 1'b0;
      plan_none <= 1'b0;
      plan_drain_bank <= {RZF_O_BANK_W{1'b0}};
    end else begin
      plan_push <= 1'b0;
      if (job_start) begin
        plan_state <= ST_DECODE;
        plan_kv_head <= {RZF_HEAD_W{1'b0}};
        plan_block <= {RZF_POS_W{1'b0}};
        plan_row0 <= {RZF_POS_W{1'b0}};
        plan_bank_count <= 2'd0;
        plan_block_seq <= {SEQ_BLOCK_SEQ_W{1'b0}};
        plan_q_seq <= {SEQ_Q_SEQ_W{1'b0}};
        plan_done <= 1'b0;
        plan_none <= 1'b0;
        plan_last <= 1'b0;
      end else if (rld_pulse) begin
        // Plan again from the record's oldest live block
        plan_state <= ST_DECODE;
        plan_kv_head <= rld_kv_head;
        plan_block <= rld_block;
        plan_row0 <= rld_row0;
        plan_bank_count <= rld_bank;
        plan_block_seq <= rld_block_seq;
        plan_q_seq <= rld_q_seq;
        plan_done <= 1'b0;
        plan_none <= rld_none;
        plan_last <= 1'b0;
      end else if (job_abort) begin
        plan_state <= ST_IDLE;
      end else begin
        case (plan_state)
          ST_DECODE: begin
            plan_state <= ST_DECODE_KEY;
          end
          ST_DECODE_KEY: begin
            plan_state <= plan_none ? ST_DONE : ST_WAIT;
            plan_done  <= plan_none;
          end
          ST_WAIT: begin
            if (!ring_full) begin
              plan_state <= ST_SUBS;
              plan_next_sub <= {RZF_SUB_W{1'b0}};
              plan_block_tiles <= {SEQ_TILES_W{1'b0}};
              plan_drain_bank <= plan_bank_count;
              plan_last <= plan_block_is_last_of_head && plan_head_is_last;
            end
          end
          ST_SUBS: begin
            plan_next_sub <= plan_next_sub + 1'b1;
            if (plan_next_sub == LAST_SUB) begin
              plan_state <= ST_FLUSH;
            end
          end
          ST_FLUSH: begin
            if (!plan_valid_s1 && !plan_sub_we) begin
              plan_state <= ST_PUSH;
            end
          end
          ST_PUSH: begin
            plan_push  <= 1'b1;
            plan_state <= ST_NEXT;
          end
          ST_NEXT: begin
            plan_state <= plan_last ? ST_DONE : ST_WAIT;
            plan_done <= plan_last;
            plan_bank_count <= (plan_bank_count == RZF_O_BANKS - 1) ? 2'd0 : plan_bank_count + 1'b1;
            if (plan_block_is_last_of_head) begin
              plan_block <= {RZF_POS_W{1'b0}};
              plan_row0 <= {RZF_POS_W{1'b0}};
              plan_kv_head <= plan_kv_head + 1'b1;
            end else begin
              plan_block <= plan_block + 1'b1;
              plan_row0  <= plan_row0 + cfg_block_rows;
            end
          end
          default: begin
          end
        endcase
      end

      // Sequence numbers advance once the record has been pushed
      if (plan_push && !job_start && !rld_pulse) begin
        plan_block_seq <= plan_block_seq + 1'b1;
        if (plan_block_tiles != {SEQ_TILES_W{1'b0}}) begin
          plan_q_seq <= plan_q_seq + 1'b1;
        end
      end

      // Block tile count is the largest sub-block count
      if (plan_sub_we && plan_sub_tiles > plan_block_tiles) begin
        plan_block_tiles <= plan_sub_tiles;
      end
    end
  end

  // Stage 1: row position, rows left and last visible key
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_valid_s1 <= 1'b0;
      plan_sub_s1 <= {RZF_SUB_W{1'b0}};
      plan_rows_left_s1 <= {RZF_POS_W{1'b0}};
      plan_in_range_s1 <= 1'b0;
      plan_last_key_s1 <= {KEY_W{1'b0}};
    end else if (eng_clear) begin
      plan_valid_s1 <= 1'b0;
      plan_sub_s1 <= {RZF_SUB_W{1'b0}};
      plan_rows_left_s1 <= {RZF_POS_W{1'b0}};
      plan_in_range_s1 <= 1'b0;
      plan_last_key_s1 <= {KEY_W{1'b0}};
    end else begin
      plan_valid_s1 <= (plan_state == ST_SUBS) && !job_abort && !job_start && !rld_pulse;
      plan_sub_s1 <= plan_next_sub;
      plan_rows_left_s1 <= plan_rows_left;
      plan_in_range_s1 <= plan_row_pos < cfg_len_q;
      // The prefix ends at the diagonal of the last row below L_q, so we never
      // fetch a tile that only the padding rows of a sub-block could see
      plan_last_key_s1 <= plan_rows_left < RZF_SUB_ROWS ? cfg_last_key :
          {2'b00, plan_row_pos} + cfg_key_reach;
    end
  end

  // Stage 2: active tile count and rows below L_q
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_sub_we <= 1'b0;
      plan_sub <= {RZF_SUB_W{1'b0}};
      plan_sub_tiles <= {SEQ_TILES_W{1'b0}};
      plan_sub_rows <= {SEQ_ROWS_W{1'b0}};
      plan_sub_valid <= 1'b0;
    end else if (eng_clear) begin
      plan_sub_we <= 1'b0;
      plan_sub <= {RZF_SUB_W{1'b0}};
      plan_sub_tiles <= {SEQ_TILES_W{1'b0}};
      plan_sub_rows <= {SEQ_ROWS_W{1'b0}};
      plan_sub_valid <= 1'b0;
    end else begin
      plan_sub_we <= plan_valid_s1 && !job_abort && !job_start && !rld_pulse;
      plan_sub <= plan_sub_s1;
      plan_sub_tiles <= plan_tiles_s1;
      plan_sub_rows <= plan_few_rows_s1 ? plan_rows_left_s1[SEQ_ROWS_W-1:0] : FULL_ROWS;
      plan_sub_valid <= plan_in_range_s1;
    end
  end

endmodule
