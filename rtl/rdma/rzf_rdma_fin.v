// Fill finisher. Once every burst of a fill has come back, we write zeros into
// the rows the fill did not fetch (queries at or beyond L_q, keys at or beyond
// L_k), then for a K/V tile the checksum words and the flag word (non-finite
// and flush flags), and answer the fill with fill_done after its last write has
// been taken by the scratchpad. With the tile sums, a K/V tile first waits
// until its sums are complete, and if the two copies differ in any word the
// fill is handed back for a refetch instead of being answered.
module rzf_rdma_fin #(
    parameter SUMS = 1
) (
    clk,
    rst_n,
    eng_clear,
    cfg_chunks,
    cfg_group_log,
    req_valid,
    req_ready,
    req_fill,
    req_kv,
    req_buf,
    req_epoch,
    req_rows,
    req_nonfinite,
    fill_drop,
    fill_writing,
    sum_busy,
    sum_pair,
    sum_data,
    sum_mismatch,
    refetch,
    refetch_fill,
    out_valid,
    out_ready,
    out_fill,
    out_region,
    out_buf,
    out_epoch,
    out_dest,
    out_data,
    fill_done,
    fill_done_kind,
    fill_done_buf,
    fill_done_epoch,
    fill_done_nonfinite,
    done_fill
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FILL_W = 3;
  localparam FILLS = 8;
  localparam DEST_W = 11;
  localparam ROWS_W = 8;
  localparam EPOCH_W = 4;
  localparam PAIR_W = 2 * RZF_WORD_W;

  // Tile words as pair addresses: 18 checksum pairs, then the flag pair
  localparam [DEST_W-1:0] SUM_FIRST = RZF_SLOT_KSUM_WORD / 2;
  localparam [DEST_W-1:0] FLAG_PAIR = RZF_SLOT_FLAG_WORD / 2;
  localparam SUM_PAIRS = (RZF_SLOT_FLAG_WORD - RZF_SLOT_KSUM_WORD) / 2;
  localparam [DEST_W-1:0] V_FIRST = RZF_SLOT_V_WORD / 2;
  localparam [ROWS_W-1:0] TILE_ROWS = RZF_TILE_KEYS;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ZERO = 3'd1;
  localparam [2:0] ST_TILE = 3'd2;
  localparam [2:0] ST_WAIT = 3'd3;
  localparam [2:0] ST_DONE = 3'd4;
  localparam [2:0] ST_SUMS = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire [3:0] cfg_chunks;
  input wire [1:0] cfg_group_log;
  input wire req_valid;
  output wire req_ready;
  input wire [FILL_W-1:0] req_fill;
  input wire req_kv;
  input wire [RZF_SLOT_W-1:0] req_buf;
  input wire [EPOCH_W-1:0] req_epoch;
  input wire [ROWS_W-1:0] req_rows;
  input wire [RZF_BLOCK_ROWS-1:0] req_nonfinite;
  input wire [FILLS-1:0] fill_drop;
  input wire [FILLS-1:0] fill_writing;
  input wire sum_busy;
  output wire [4:0] sum_pair;
  input wire [PAIR_W-1:0] sum_data;
  input wire sum_mismatch;
  output reg refetch;
  output wire [FILL_W-1:0] refetch_fill;
  output wire out_valid;
  input wire out_ready;
  output wire [FILL_W-1:0] out_fill;
  output wire [RZF_REGION_W-1:0] out_region;
  output wire [RZF_SLOT_W-1:0] out_buf;
  output wire [EPOCH_W-1:0] out_epoch;
  output reg [DEST_W-1:0] out_dest;
  output reg [PAIR_W-1:0] out_data;
  output reg fill_done;
  output reg [1:0] fill_done_kind;
  output reg [RZF_SLOT_W-1:0] fill_done_buf;
  output reg [EPOCH_W-1:0] fill_done_epoch;
  output reg [RZF_BLOCK_ROWS-1:0] fill_done_nonfinite;
  output wire [FILL_W-1:0] done_fill;

  reg [2:0] fin_state;
  reg [FILL_W-1:0] fin_fill;
  reg fin_kv;
  reg [RZF_SLOT_W-1:0] fin_buf;
  reg [EPOCH_W-1:0] fin_epoch;
  reg [ROWS_W-1:0] fin_rows;
  reg [RZF_BLOCK_ROWS-1:0] fin_nonfinite;
  reg [2:0] fin_part;
  reg [ROWS_W-1:0] fin_row;
  reg [2:0] fin_unit;
  reg [4:0] fin_pair;
  reg fin_mismatch;

  wire [2:0] units_per_row = cfg_chunks[3:1] + {2'b00, cfg_chunks[0]};
  wire [RZF_BROW_W-1:0] zero_q_row =
      ({fin_part, 4'b0000} << (2'd3 - cfg_group_log)) + fin_row[RZF_BROW_W-1:0];
  wire [ROWS_W-1:0] rows_per_part = fin_kv ? TILE_ROWS : (8'd128 >> cfg_group_log);
  wire [2:0] last_part = fin_kv ? 3'd1 : (3'd1 << cfg_group_log) - 1'b1;
  wire fin_drop = fill_drop[fin_fill];
  wire zero_needed = fin_rows != rows_per_part;

  // Zero units walk part (head or K/V), row, unit
  wire zero_row_end = fin_unit == units_per_row - 1'b1;
  wire zero_part_end = zero_row_end & (fin_row == rows_per_part - 1'b1);
  wire zero_last = zero_part_end & (fin_part == last_part);
  wire tile_last = fin_pair == SUM_PAIRS[4:0];
  wire step = fin_drop | out_ready;

  always @(*) begin
    if (fin_kv) begin
      out_dest =
          (fin_part[0] ? V_FIRST : {DEST_W{1'b0}}) + {1'b0, fin_row, 2'b00} + {8'b0, fin_unit};
    end else begin
      out_dest = {zero_q_row, 3'b000} + {7'b0, fin_unit, 1'b0};
    end
    out_data = {PAIR_W{1'b0}};
    if (fin_state == ST_TILE) begin
      out_dest = SUM_FIRST + {6'b0, fin_pair};
      out_data = (SUMS != 0) ? sum_data : {PAIR_W{1'b0}};
      if (tile_last) begin
        out_dest = FLAG_PAIR;
        out_data = {PAIR_W{1'b0}};
        out_data[RZF_SLOT_FLAG_NONFINITE] = fin_nonfinite[0];
        if (SUMS != 0) begin
          out_data[RZF_SLOT_FLAG_KFLUSH] = sum_data[RZF_SLOT_FLAG_KFLUSH];
          out_data[RZF_SLOT_FLAG_VFLUSH] = sum_data[RZF_SLOT_FLAG_VFLUSH];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_state <= ST_IDLE;
      fin_fill  <= {FILL_W{1'b0}};
      fill_done <= 1'b0;
      refetch   <= 1'b0;
    end else if (eng_clear) begin
      fin_state <= ST_IDLE;
      fin_fill  <= {FILL_W{1'b0}};
      fill_done <= 1'b0;
      refetch   <= 1'b0;
    end else begin
      fill_done <= 1'b0;
      refetch   <= 1'b0;
      case (fin_state)
        ST_IDLE: begin
          if (req_valid) begin
            fin_fill  <= req_fill;
            fin_state <= ST_ZERO;
          end
        end
        ST_ZERO: begin
          if (!zero_needed || fin_drop || (out_ready && zero_last)) begin
            fin_state <= !fin_kv ? ST_WAIT : (SUMS != 0) ? ST_SUMS : ST_TILE;
          end
        end
        ST_SUMS: begin
          // Units already taken are summed even for a dropped fill, because
          // the set is handed on at fill_done
          if (!sum_busy) begin
            fin_state <= ST_TILE;
          end
        end
        ST_TILE: begin
          if (fin_drop || (out_ready && tile_last)) begin
            fin_state <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (!fill_writing[fin_fill]) begin
            if (fin_mismatch && !fin_drop) begin
              refetch   <= 1'b1;
              fin_state <= ST_IDLE;
            end else begin
              fin_state <= ST_DONE;
            end
          end
        end
        default: begin
          fill_done <= 1'b1;
          fin_state <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (fin_state == ST_IDLE && req_valid) begin
      fin_kv <= req_kv;
      fin_buf <= req_buf;
      fin_epoch <= req_epoch;
      fin_rows <= req_rows;
      fin_nonfinite <= req_nonfinite;
      fin_part <= 3'd0;
      fin_row <= req_rows;
      fin_unit <= 3'd0;
      fin_pair <= 5'd0;
      fin_mismatch <= 1'b0;
    end

    if (fin_state == ST_ZERO && zero_needed && step) begin
      fin_unit <= zero_row_end ? 3'd0 : fin_unit + 1'b1;
      if (zero_part_end) begin
        fin_row  <= fin_rows;
        fin_part <= fin_part + 1'b1;
      end else if (zero_row_end) begin
        fin_row <= fin_row + 1'b1;
      end
    end

    if (fin_state == ST_TILE && step) begin
      fin_pair <= fin_pair + 1'b1;
      if (SUMS != 0 && sum_mismatch) begin
        fin_mismatch <= 1'b1;
      end
    end

    if (fin_state == ST_DONE) begin
      fill_done_kind <= {1'b0, fin_kv};
      fill_done_buf <= fin_buf;
      fill_done_epoch <= fin_epoch;
      fill_done_nonfinite <=
          fin_kv ? {{(RZF_BLOCK_ROWS - 1) {1'b0}}, fin_nonfinite[0]} : fin_nonfinite;
    end
  end

  assign req_ready = fin_state == ST_IDLE;
  assign out_valid = ((fin_state == ST_ZERO & zero_needed) | fin_state == ST_TILE) & ~fin_drop;
  assign out_fill = fin_fill;
  assign out_region = fin_kv ? RZF_REGION_KV : RZF_REGION_Q;
  assign out_buf = fin_buf;
  assign out_epoch = fin_epoch;
  assign done_fill = fin_fill;
  assign sum_pair = fin_pair;
  assign refetch_fill = fin_fill;

endmodule
