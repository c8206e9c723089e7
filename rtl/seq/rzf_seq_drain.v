// Drain cursor of the tile sequencer. It follows the block ring one record
// behind the issue cursor and hands each sub-block with rows below L_q to the
// normalizer in sub-block order, once the sub-block's last slice has
// committed. A sub-block with no active tile is ready at once and drains as
// fully masked.
module rzf_seq_drain (
    clk,
    rst_n,
    eng_clear,
    job_start,
    job_abort,
    rld_pulse,
    rld_sub,
    rld_walked,
    cfg_group_log,
    drain_ptr,
    drain_sub,
    drain_pop,
    drain_entry_valid,
    drain_entry_passed,
    drain_entry_subs,
    drain_entry_empty,
    drain_entry_done,
    drain_entry_rows,
    drain_entry_kv_head,
    drain_entry_row0,
    drain_entry_bank,
    drain_room,
    drn_valid,
    drn_ready,
    drn_bank,
    drn_sub,
    drn_head,
    drn_row_pos,
    drn_rows,
    drn_empty,
    drn_block_last
);
  // Shared constants, each module uses a few of them
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_seq.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [RZF_SUB_W-1:0] LAST_SUB = {RZF_SUB_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire job_start;
  input wire job_abort;
  input wire rld_pulse;
  input wire [RZF_SUB_W-1:0] rld_sub;
  input wire rld_walked;
  input wire [SEQ_GROUP_LOG_W-1:0] cfg_group_log;
  output reg [SEQ_RING_PTR_W-1:0] drain_ptr;
  output reg [RZF_SUB_W-1:0] drain_sub;
  output reg drain_pop;
  input wire drain_entry_valid;
  input wire drain_entry_passed;
  input wire [RZF_SUBS-1:0] drain_entry_subs;
  input wire [RZF_SUBS-1:0] drain_entry_empty;
  input wire [RZF_SUBS-1:0] drain_entry_done;
  input wire [RZF_SUBS*SEQ_ROWS_W-1:0] drain_entry_rows;
  input wire [RZF_HEAD_W-1:0] drain_entry_kv_head;
  input wire [RZF_POS_W-1:0] drain_entry_row0;
  input wire [RZF_O_BANK_W-1:0] drain_entry_bank;
  input wire drain_room;
  output reg drn_valid;
  input wire drn_ready;
  output reg [RZF_O_BANK_W-1:0] drn_bank;
  output reg [RZF_SUB_W-1:0] drn_sub;
  output reg [RZF_HEAD_W-1:0] drn_head;
  output reg [RZF_POS_W-1:0] drn_row_pos;
  output reg [SEQ_ROWS_W-1:0] drn_rows;
  output reg drn_empty;
  output reg drn_block_last;

  wire [RZF_SUB_W-1:0] sub_mask = SEQ_SUB_MASK_G1 >> cfg_group_log;
  wire [SEQ_GROUP_LOG_W-1:0] head_shift = RZF_SUB_W - cfg_group_log;
  wire [RZF_SUBS-1:0] sub_onehot = {{(RZF_SUBS - 1) {1'b0}}, 1'b1} << drain_sub;
  wire [RZF_SUBS-1:0] sub_and_below = (sub_onehot << 1) - 1'b1;
  wire sub_valid = drain_entry_subs[drain_sub];
  wire sub_ready = drain_entry_empty[drain_sub] || drain_entry_done[drain_sub];
  wire sub_is_block_last = (drain_entry_subs & ~sub_and_below) == {RZF_SUBS{1'b0}};
  wire drain_walk = drain_entry_valid && !drain_pop && !job_start && !rld_pulse;
  wire drain_go = drain_walk && sub_valid && sub_ready && !drn_valid && drain_room && !job_abort;
  wire drain_step = drain_walk && (!sub_valid || drain_go);

  wire [RZF_HEAD_W-1:0] sub_head = (drain_entry_kv_head << cfg_group_log) |
      {{(RZF_HEAD_W - RZF_SUB_W) {1'b0}}, drain_sub >> head_shift};
  wire [RZF_POS_W-1:0] sub_row_pos = drain_entry_row0 |
      ({{(RZF_POS_W - RZF_SUB_W) {1'b0}}, drain_sub & sub_mask} << 4);

  // Cursor
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_ptr <= {SEQ_RING_PTR_W{1'b0}};
      drain_sub <= {RZF_SUB_W{1'b0}};
      drain_pop <= 1'b0;
    end else if (eng_clear || job_start) begin
      drain_ptr <= {SEQ_RING_PTR_W{1'b0}};
      drain_sub <= {RZF_SUB_W{1'b0}};
      drain_pop <= 1'b0;
    end else if (rld_pulse) begin
      drain_ptr <= {SEQ_RING_PTR_W{1'b0}};
      drain_sub <= rld_sub;
      drain_pop <= rld_walked;
    end else begin
      if (drain_step) begin
        drain_sub <= drain_sub + 1'b1;
        if (drain_sub == LAST_SUB) begin
          drain_pop <= 1'b1;
        end
      end
      if (drain_pop && drain_entry_passed) begin
        drain_pop <= 1'b0;
        drain_ptr <= drain_ptr + 1'b1;
      end
    end
  end

  // Drain command register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drn_valid <= 1'b0;
      drn_bank <= {RZF_O_BANK_W{1'b0}};
      drn_sub <= {RZF_SUB_W{1'b0}};
      drn_head <= {RZF_HEAD_W{1'b0}};
      drn_row_pos <= {RZF_POS_W{1'b0}};
      drn_rows <= {SEQ_ROWS_W{1'b0}};
      drn_empty <= 1'b0;
      drn_block_last <= 1'b0;
    end else if (eng_clear) begin
      drn_valid <= 1'b0;
      drn_bank <= {RZF_O_BANK_W{1'b0}};
      drn_sub <= {RZF_SUB_W{1'b0}};
      drn_head <= {RZF_HEAD_W{1'b0}};
      drn_row_pos <= {RZF_POS_W{1'b0}};
      drn_rows <= {SEQ_ROWS_W{1'b0}};
      drn_empty <= 1'b0;
      drn_block_last <= 1'b0;
    end else if (rld_pulse) begin
      drn_valid <= 1'b0;
    end else begin
      if (drn_valid && drn_ready) begin
        drn_valid <= 1'b0;
      end
      if (drain_go) begin
        drn_valid <= 1'b1;
        drn_bank <= drain_entry_bank;
        drn_sub <= drain_sub;
        drn_head <= sub_head;
        drn_row_pos <= sub_row_pos;
        drn_rows <= drain_entry_rows[drain_sub*SEQ_ROWS_W+:SEQ_ROWS_W];
        drn_empty <= drain_entry_empty[drain_sub];
        drn_block_last <= sub_is_block_last;
      end
    end
  end

endmodule
