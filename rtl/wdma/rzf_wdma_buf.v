// Write DMA beat buffer and burst builder. Beats are written in order into a
// 512-entry buffer of two one-port banks (even and odd entries), and beats with
// consecutive addresses join the open burst until a gap, the end of a 4 KiB
// page or the end of a drain closes it. A closed burst is offered for AW once
// all of its beats are in the buffer, and the read side streams the beats of
// every burst whose AW has been loaded. A read and a write that meet on one
// bank give way to the read, so W never starves within a burst. A beat marked
// with a drop first takes the write pointer back to the start of the open
// burst, which is discarded. The drain is then presented again from its first
// beat, and we skip its leading beats that closed bursts already hold, so each
// of them is written once.
module rzf_wdma_buf (
    clk,
    rst_n,
    flush,
    in_valid,
    in_ready,
    in_index,
    in_mask,
    in_eod,
    in_drop,
    in_data,
    bq_valid,
    bq_ready,
    bq_index,
    bq_beats_m1,
    bq_eod,
    w_valid,
    w_ready,
    w_data,
    w_mask,
    w_last,
    busy
);
  `include "rzf_params.vh"
  `include "rzf_prim.vh"

  localparam LANE_W = 6;
  localparam INDEX_W = RZF_ADDR_W - LANE_W;
  localparam WORD_BITS = 32;
  localparam WORDS = RZF_AXI_DATA_W / WORD_BITS;
  localparam BURST_W = 6;
  localparam BANKS = 2;
  localparam BANK_ADDR_W = ECC_BANK_ADDR_BITS;
  localparam SLOT_W = BANK_ADDR_W + 1;
  localparam PTR_W = SLOT_W + 1;
  localparam HALVES = RZF_AXI_DATA_W / SRAM_MACRO_WIDE_BITS;
  localparam MASK_RAM_W = SRAM_MACRO_NARROW_BITS;
  localparam BQ_W = INDEX_W + BURST_W + 1;
  localparam BQ_DEPTH = 16;
  localparam LENGTH_DEPTH = 8;
  localparam W_FIFO_DEPTH = 4;
  localparam W_FIFO_W = RZF_AXI_DATA_W + WORDS + 1;
  localparam W_FIFO_COUNT_W = 3;
  localparam [BURST_W-1:0] PAGE_LAST = {BURST_W{1'b1}};
  localparam POS_W = 9;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire in_valid;
  output wire in_ready;
  input wire [INDEX_W-1:0] in_index;
  input wire [WORDS-1:0] in_mask;
  input wire in_eod;
  input wire in_drop;
  input wire [RZF_AXI_DATA_W-1:0] in_data;
  output wire bq_valid;
  input wire bq_ready;
  output wire [INDEX_W-1:0] bq_index;
  output wire [BURST_W-1:0] bq_beats_m1;
  output wire bq_eod;
  output wire w_valid;
  input wire w_ready;
  output wire [RZF_AXI_DATA_W-1:0] w_data;
  output wire [WORDS-1:0] w_mask;
  output wire w_last;
  output wire busy;

  reg [PTR_W-1:0] buf_wr_ptr;
  reg [PTR_W-1:0] buf_rd_ptr;
  reg [PTR_W-1:0] buf_load_ptr;
  reg buf_open_valid;
  reg [PTR_W-1:0] buf_open_start;
  reg [INDEX_W-1:0] buf_open_index;
  reg [INDEX_W-1:0] buf_open_next;
  reg [BURST_W-1:0] buf_open_beats_m1;
  reg buf_rd_active;
  reg [BURST_W-1:0] buf_rd_left;
  reg buf_rd_valid_s1;
  reg buf_rd_bank_s1;
  reg buf_rd_last_s1;
  reg [POS_W-1:0] buf_drain_pos;
  reg [POS_W-1:0] buf_drain_formed;

  wire bq_in_ready;
  wire bq_out_valid;
  wire [BQ_W-1:0] bq_out;
  wire length_out_valid;
  wire [BURST_W-1:0] length_out;
  wire w_fifo_valid;
  wire [W_FIFO_COUNT_W-1:0] w_fifo_count;
  wire [W_FIFO_W-1:0] w_fifo_out;

  // Read side, one beat per cycle while the W FIFO has room for it
  wire [PTR_W-1:0] buf_used = buf_wr_ptr - buf_rd_ptr;
  wire buf_full = buf_used[PTR_W-1];
  wire rd_credit = ({1'b0, w_fifo_count} + {{W_FIFO_COUNT_W{1'b0}}, buf_rd_valid_s1}) < W_FIFO_DEPTH;
  wire rd_do = buf_rd_active & rd_credit;
  wire rd_burst_end = rd_do & (buf_rd_left == {BURST_W{1'b0}});
  wire length_pop = length_out_valid & (~buf_rd_active | rd_burst_end);

  // Position of the beat in its drain. A drop beat is the first of a drain
  // presented again, and its beats below buf_drain_formed are skipped.
  wire [POS_W-1:0] in_pos = in_drop ? {POS_W{1'b0}} : buf_drain_pos;
  wire in_skip = in_pos < buf_drain_formed;

  // Burst building
  wire in_join = buf_open_valid & (in_index == buf_open_next) & (in_index[BURST_W-1:0] != {BURST_W{1'b0}});
  wire in_close = in_eod | (in_index[BURST_W-1:0] == PAGE_LAST);
  wire close_old = in_valid & buf_open_valid & ~in_join;
  wire close_both = close_old & in_close;
  wire bank_conflict = rd_do & (buf_rd_ptr[0] == buf_wr_ptr[0]);
  wire push_needed = close_old | in_close;
  wire drop_open = in_valid & in_drop & ~flush & buf_open_valid;
  wire skip_do = in_valid & ~flush & ~drop_open & in_skip;
  wire write_do = in_valid & ~flush & ~drop_open & ~in_skip & ~close_both & ~buf_full & ~bank_conflict &
                  (~push_needed | bq_in_ready);
  wire old_only = in_valid & ~flush & ~drop_open & ~in_skip & close_both & bq_in_ready;
  wire bq_push = old_only | (write_do & push_needed);

  wire [BQ_W-1:0] bq_in =
      close_old ? {buf_open_index, buf_open_beats_m1, 1'b0} :
      in_join ? {buf_open_index, buf_open_beats_m1 + 1'b1, in_eod} :
      {in_index, {BURST_W{1'b0}}, in_eod};

  wire bq_fire = bq_valid & bq_ready;
  wire bq_drop = flush & bq_out_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_ptr <= {PTR_W{1'b0}};
      buf_load_ptr <= {PTR_W{1'b0}};
      buf_open_valid <= 1'b0;
    end else if (flush) begin
      // Drop every beat whose burst has not been loaded into AW.
      buf_wr_ptr <= buf_load_ptr;
      buf_open_valid <= 1'b0;
    end else begin
      if (drop_open) begin
        buf_wr_ptr <= buf_open_start;
      end else if (write_do) begin
        buf_wr_ptr <= buf_wr_ptr + 1'b1;
      end
      if (bq_fire) begin
        buf_load_ptr <= buf_load_ptr + {{(PTR_W - BURST_W) {1'b0}}, bq_beats_m1} + 1'b1;
      end
      if (old_only | drop_open) begin
        buf_open_valid <= 1'b0;
      end else if (write_do) begin
        buf_open_valid <= ~in_close;
      end
    end
  end

  always @(posedge clk) begin
    if (write_do) begin
      if (in_join) begin
        buf_open_beats_m1 <= buf_open_beats_m1 + 1'b1;
      end else begin
        buf_open_start <= buf_wr_ptr;
        buf_open_index <= in_index;
        buf_open_beats_m1 <= {BURST_W{1'b0}};
      end
      buf_open_next <= in_index + 1'b1;
    end
  end

  // Drain position and the beats of the drain that closed bursts hold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_drain_pos <= {POS_W{1'b0}};
      buf_drain_formed <= {POS_W{1'b0}};
    end else if (flush | ((write_do | skip_do) & in_eod)) begin
      buf_drain_pos <= {POS_W{1'b0}};
      buf_drain_formed <= {POS_W{1'b0}};
    end else begin
      if (write_do | skip_do) begin
        buf_drain_pos <= in_pos + 1'b1;
      end
      if (write_do & in_close) begin
        buf_drain_formed <= in_pos + 1'b1;
      end else if (old_only | (write_do & close_old)) begin
        buf_drain_formed <= in_pos;
      end
    end
  end

  // Reader
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd_ptr <= {PTR_W{1'b0}};
      buf_rd_active <= 1'b0;
      buf_rd_left <= {BURST_W{1'b0}};
      buf_rd_valid_s1 <= 1'b0;
      buf_rd_bank_s1 <= 1'b0;
      buf_rd_last_s1 <= 1'b0;
    end else begin
      buf_rd_valid_s1 <= rd_do;
      if (rd_do) begin
        buf_rd_ptr <= buf_rd_ptr + 1'b1;
        buf_rd_bank_s1 <= buf_rd_ptr[0];
        buf_rd_last_s1 <= rd_burst_end;
        buf_rd_left <= buf_rd_left - 1'b1;
      end
      if (length_pop) begin
        buf_rd_active <= 1'b1;
        buf_rd_left   <= length_out;
      end else if (rd_burst_end) begin
        buf_rd_active <= 1'b0;
      end
    end
  end

  // Beat storage
  wire [BANKS*RZF_AXI_DATA_W-1:0] bank_rdata;
  wire [BANKS*WORDS-1:0] bank_rmask;
  genvar bank;
  genvar half;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire bank_we = write_do & (buf_wr_ptr[0] == bank);
      wire bank_re = rd_do & (buf_rd_ptr[0] == bank);
      wire [BANK_ADDR_W-1:0] bank_addr = bank_we ? buf_wr_ptr[SLOT_W-1:1] : buf_rd_ptr[SLOT_W-1:1];
      wire [MASK_RAM_W-1:0] mask_rdata;

      for (half = 0; half < HALVES; half = half + 1) begin : g_half
        rzf_sram_1p #(
            .DEPTH(ECC_BANK_DEPTH),
            .WIDTH(SRAM_MACRO_WIDE_BITS)
        ) u_data (
            .clk  (clk),
            .ce   (bank_we | bank_re),
            .we   (bank_we),
            .addr (bank_addr),
            .wdata(in_data[SRAM_MACRO_WIDE_BITS*half+:SRAM_MACRO_WIDE_BITS]),
            .rdata(bank_rdata[RZF_AXI_DATA_W*bank+SRAM_MACRO_WIDE_BITS*half+:SRAM_MACRO_WIDE_BITS])
        );
      end

      rzf_sram_1p #(
          .DEPTH(ECC_BANK_DEPTH),
          .WIDTH(MASK_RAM_W)
      ) u_mask (
          .clk  (clk),
          .ce   (bank_we | bank_re),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata({{(MASK_RAM_W - WORDS) {1'b0}}, in_mask}),
          .rdata(mask_rdata)
      );

      // The upper half of the mask word is never written with anything but 0.
      /* verilator lint_off UNUSEDSIGNAL */
      wire [MASK_RAM_W-WORDS-1:0] mask_spare = mask_rdata[MASK_RAM_W-1:WORDS];
      /* verilator lint_on UNUSEDSIGNAL */
      assign bank_rmask[WORDS*bank+:WORDS] = mask_rdata[WORDS-1:0];
    end
  endgenerate

  wire [RZF_AXI_DATA_W-1:0] rd_data_s1 = buf_rd_bank_s1 ? bank_rdata[RZF_AXI_DATA_W+:RZF_AXI_DATA_W] : bank_rdata[0+:RZF_AXI_DATA_W];
  wire [WORDS-1:0] rd_mask_s1 = buf_rd_bank_s1 ? bank_rmask[WORDS+:WORDS] : bank_rmask[0+:WORDS];

  // Queues
  rzf_fifo #(
      .WIDTH(BQ_W),
      .DEPTH(BQ_DEPTH)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bq_push),
      .in_ready (bq_in_ready),
      .in_data  (bq_in),
      .out_valid(bq_out_valid),
      .out_ready(bq_fire | bq_drop),
      .out_data (bq_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // At most eight bursts are loaded and unanswered, so this FIFO never fills.
  rzf_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(LENGTH_DEPTH)
  ) u_length_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bq_fire),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (bq_beats_m1),
      .out_valid(length_out_valid),
      .out_ready(length_pop),
      .out_data (length_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The read credit keeps this FIFO from filling.
  rzf_fifo #(
      .WIDTH(W_FIFO_W),
      .DEPTH(W_FIFO_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buf_rd_valid_s1),
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  ({buf_rd_last_s1, rd_mask_s1, rd_data_s1}),
      .out_valid(w_fifo_valid),
      .out_ready(w_ready),
      .out_data (w_fifo_out),
      .count    (w_fifo_count)
  );

  assign in_ready = flush | write_do | skip_do;
  assign bq_valid = bq_out_valid & ~flush;
  assign bq_index = bq_out[BQ_W-1-:INDEX_W];
  assign bq_beats_m1 = bq_out[1+:BURST_W];
  assign bq_eod = bq_out[0];
  assign w_valid = w_fifo_valid;
  assign w_data = w_fifo_out[RZF_AXI_DATA_W-1:0];
  assign w_mask = w_fifo_out[RZF_AXI_DATA_W+:WORDS];
  assign w_last = w_fifo_out[W_FIFO_W-1];
  assign busy = (buf_wr_ptr != buf_rd_ptr) | buf_open_valid | bq_out_valid | length_out_valid |
                buf_rd_active | buf_rd_valid_s1 | w_fifo_valid;

endmodule
