// Write DMA packer, which turns runs of up to 64 bytes at 4-byte aligned
// addresses into 64-byte bus beats with a strobe per 4-byte word. Stage 1
// rotates the bytes into bus lanes and flags whether the run starts where the
// previous one ended. Stage 2 keeps one open, partly filled beat, merges each
// contiguous run into it and sends it once it is full, once the next run is not
// contiguous, or at the end of a drain. A run marked with a drop discards the
// open beat, and the next beat sent carries the drop on to the buffer.
module rzf_wdma_pack (
    clk,
    rst_n,
    flush,
    in_valid,
    in_ready,
    in_addr,
    in_len,
    in_eod,
    in_drop,
    in_data,
    out_valid,
    out_ready,
    out_index,
    out_mask,
    out_eod,
    out_drop,
    out_data,
    busy
);
  `include "rzf_params.vh"

  localparam LEN_W = 7;
  localparam LANE_W = 6;
  localparam WORD_BITS = 32;
  localparam WORD_SHIFT = 2;
  localparam WORDS = RZF_AXI_DATA_W / WORD_BITS;
  localparam WORD_SEL_W = 4;
  localparam INDEX_W = RZF_ADDR_W - LANE_W;
  localparam BEAT_OUT_W = INDEX_W + WORDS + 2 + RZF_AXI_DATA_W;
  localparam [LEN_W:0] BEAT_BYTES = 8'd64;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  output wire in_ready;
  input wire [RZF_ADDR_W-1:0] in_addr;
  input wire [LEN_W-1:0] in_len;
  input wire in_eod;
  input wire in_drop;
  input wire [RZF_AXI_DATA_W-1:0] in_data;
  output wire out_valid;
  input wire out_ready;
  output wire [INDEX_W-1:0] out_index;
  output wire [WORDS-1:0] out_mask;
  output wire out_eod;
  output wire out_drop;
  output wire [RZF_AXI_DATA_W-1:0] out_data;
  output wire busy;

  // Word mask of lanes first .. first + count - 1, count up to 16
  function [WORDS-1:0] word_span;
    input [WORD_SEL_W-1:0] first;
    input [WORD_SEL_W:0] count;
    begin
      word_span = (~({WORDS{1'b1}} << count)) << first;
    end
  endfunction

  // Stage 1: lane rotation and contiguity
  reg pack_valid_s1;
  reg [INDEX_W-1:0] pack_index_s1;
  reg [INDEX_W-1:0] pack_index_next_s1;
  reg [WORDS-1:0] pack_mask_s1;
  reg [WORDS-1:0] pack_spill_mask_s1;
  reg pack_fill_s1;
  reg pack_spill_s1;
  reg pack_eod_s1;
  reg pack_drop_s1;
  reg pack_contig_s1;
  reg [RZF_AXI_DATA_W-1:0] pack_data_s1;
  reg pack_end_valid;
  reg [RZF_ADDR_W-1:0] pack_end_addr;

  // Stage 2: open beat
  reg pack_open_valid;
  reg [INDEX_W-1:0] pack_open_index;
  reg [WORDS-1:0] pack_open_mask;
  reg [RZF_AXI_DATA_W-1:0] pack_open_data;
  reg pack_tail_pending;
  reg pack_drop_owed;

  wire skid_in_ready;
  reg emit_valid;
  reg [INDEX_W-1:0] emit_index;
  reg [WORDS-1:0] emit_mask;
  reg emit_eod;
  reg emit_drop;
  reg [RZF_AXI_DATA_W-1:0] emit_data;
  reg take_s1;

  wire [WORD_SEL_W-1:0] in_first = in_addr[LANE_W-1:WORD_SHIFT];
  wire [LEN_W:0] in_end = {2'b00, in_addr[LANE_W-1:0]} + {1'b0, in_len};
  wire in_fill = in_end >= BEAT_BYTES;
  wire in_spill = in_end > BEAT_BYTES;
  // Past the end of the beat, the spilled length is the low bits of the end.
  wire [WORD_SEL_W-1:0] in_spill_words = in_end[LANE_W-1:WORD_SHIFT];
  wire [WORD_SEL_W:0] in_words = in_len[LEN_W-1:WORD_SHIFT];
  wire [WORD_SEL_W:0] in_head_words = in_fill ? ({1'b0, ~in_first} + 1'b1) : in_words;
  wire [RZF_AXI_DATA_W-1:0] in_rotated;

  // Rotate left by whole words, so byte b of the run lands on lane (start + b) mod 64
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_rotate
      wire [WORD_SEL_W-1:0] source = word[WORD_SEL_W-1:0] - in_first;
      assign in_rotated[WORD_BITS*word+:WORD_BITS] = in_data[WORD_BITS*source+:WORD_BITS];
    end
  endgenerate

  // A flush waits for a beat already offered to the output register, so the
  // offer is never withdrawn.
  wire pack_clear = flush & (~emit_valid | skid_in_ready);
  wire s1_free = ~pack_valid_s1 | take_s1;
  wire in_fire = in_valid & s1_free & ~flush;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_valid_s1  <= 1'b0;
      pack_end_valid <= 1'b0;
    end else if (pack_clear) begin
      pack_valid_s1  <= 1'b0;
      pack_end_valid <= 1'b0;
    end else if (~flush) begin
      if (in_fire) begin
        pack_valid_s1  <= 1'b1;
        pack_end_valid <= ~in_eod;
      end else if (take_s1) begin
        pack_valid_s1 <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (in_fire) begin
      pack_index_s1 <= in_addr[RZF_ADDR_W-1:LANE_W];
      pack_index_next_s1 <= in_addr[RZF_ADDR_W-1:LANE_W] + 1'b1;
      pack_mask_s1 <= word_span(in_first, in_head_words);
      pack_spill_mask_s1 <= word_span({WORD_SEL_W{1'b0}}, {1'b0, in_spill_words});
      pack_fill_s1 <= in_fill;
      pack_spill_s1 <= in_spill;
      pack_eod_s1 <= in_eod;
      pack_drop_s1 <= in_drop;
      pack_contig_s1 <= ~in_drop & pack_end_valid & (in_addr == pack_end_addr);
      pack_data_s1 <= in_rotated;
      pack_end_addr <= in_addr + {{(RZF_ADDR_W - LEN_W) {1'b0}}, in_len};
    end
  end

  // Stage 2 decisions
  wire open_merge = pack_open_valid & pack_contig_s1;
  wire [WORDS-1:0] merged_mask = pack_mask_s1 | (open_merge ? pack_open_mask : {WORDS{1'b0}});
  wire [RZF_AXI_DATA_W-1:0] merged_data;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_merge
      assign merged_data[WORD_BITS*word+:WORD_BITS] =
          pack_mask_s1[word] ? pack_data_s1[WORD_BITS*word+:WORD_BITS] : pack_open_data[WORD_BITS*word+:WORD_BITS];
    end
  endgenerate

  always @(*) begin
    emit_valid = 1'b0;
    emit_index = pack_open_index;
    emit_mask = pack_open_mask;
    emit_eod = 1'b0;
    emit_drop = pack_drop_owed;
    emit_data = pack_open_data;
    take_s1 = 1'b0;
    if (pack_tail_pending) begin
      emit_valid = 1'b1;
      emit_eod   = 1'b1;
    end else if (pack_valid_s1 & pack_open_valid & ~pack_contig_s1 & ~pack_drop_s1) begin
      emit_valid = 1'b1;
    end else if (pack_valid_s1) begin
      emit_index = pack_index_s1;
      emit_mask = merged_mask;
      emit_data = merged_data;
      emit_eod = pack_eod_s1 & ~pack_spill_s1;
      emit_drop = pack_drop_owed | pack_drop_s1;
      emit_valid = pack_fill_s1 | pack_eod_s1;
      take_s1 = ~emit_valid | skid_in_ready;
    end
  end

  wire emit_fire = emit_valid & skid_in_ready;

  // A dropped run that sends no beat of its own leaves the drop owed
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_drop_owed <= 1'b0;
    end else if (pack_clear) begin
      pack_drop_owed <= 1'b0;
    end else if (~flush) begin
      if (emit_fire) begin
        pack_drop_owed <= 1'b0;
      end else if (take_s1 & pack_drop_s1) begin
        pack_drop_owed <= 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_open_valid   <= 1'b0;
      pack_tail_pending <= 1'b0;
    end else if (pack_clear) begin
      pack_open_valid   <= 1'b0;
      pack_tail_pending <= 1'b0;
    end else if (~flush) begin
      if (pack_tail_pending) begin
        if (emit_fire) begin
          pack_open_valid   <= 1'b0;
          pack_tail_pending <= 1'b0;
        end
      end else if (pack_valid_s1 & pack_open_valid & ~pack_contig_s1 & ~pack_drop_s1) begin
        if (emit_fire) begin
          pack_open_valid <= 1'b0;
        end
      end else if (take_s1) begin
        pack_open_valid   <= pack_spill_s1 | (~pack_fill_s1 & ~pack_eod_s1);
        pack_tail_pending <= pack_spill_s1 & pack_eod_s1;
      end
    end
  end

  always @(posedge clk) begin
    if (take_s1 & ~flush) begin
      if (pack_spill_s1) begin
        pack_open_index <= pack_index_next_s1;
        pack_open_mask  <= pack_spill_mask_s1;
        pack_open_data  <= pack_data_s1;
      end else begin
        pack_open_index <= pack_index_s1;
        pack_open_mask  <= merged_mask;
        pack_open_data  <= merged_data;
      end
    end
  end

  // Output register pair, whose input ready is a flop
  wire [BEAT_OUT_W-1:0] skid_out;
  wire skid_out_valid;

  rzf_skid #(
      .WIDTH(BEAT_OUT_W)
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (emit_valid),
      .in_ready (skid_in_ready),
      .in_data  ({emit_index, emit_mask, emit_eod, emit_drop, emit_data}),
      .out_valid(skid_out_valid),
      .out_ready(out_ready | flush),
      .out_data (skid_out)
  );

  assign in_ready = s1_free | flush;
  assign out_valid = skid_out_valid & ~flush;
  assign out_data = skid_out[RZF_AXI_DATA_W-1:0];
  assign out_drop = skid_out[RZF_AXI_DATA_W];
  assign out_eod = skid_out[RZF_AXI_DATA_W+1];
  assign out_mask = skid_out[RZF_AXI_DATA_W+2+:WORDS];
  assign out_index = skid_out[BEAT_OUT_W-1-:INDEX_W];
  assign busy = pack_valid_s1 | pack_open_valid | pack_tail_pending | skid_out_valid;

endmodule
