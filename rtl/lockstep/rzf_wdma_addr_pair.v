// Lockstep pair of the write DMA's address generator. The main copy takes the
// normalizer beats as a single generator did, and the shadow runs two cycles
// behind on delayed copies of every input. The main copy's outputs, delayed by
// the same two cycles, are both the comparator's main side and the compared
// stream that the write DMA passes on.
module rzf_wdma_addr_pair #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    job_desc,
    flush,
    ls_flush,
    nw_valid,
    nw_ready,
    nw_kind,
    nw_head,
    nw_row,
    nw_beat,
    nw_last,
    nw_eod,
    nw_rows,
    nw_data,
    nw_drop,
    out_valid,
    out_ready,
    busy,
    cmp_take,
    cmp_addr,
    cmp_len,
    cmp_eod,
    cmp_drop,
    cmp_data,
    ls_mismatch,
    ls_selftest,
    ls_inject_cmp,
    ls_inject_shadow
);
  `include "rzf_params.vh"
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam BEAT_W = 3;
  localparam ROWS_W = 5;
  localparam LEN_W = 7;
  localparam DATA_W = RZF_AXI_DATA_W;
  localparam BEAT_FIELDS_W = RZF_ADDR_W + LEN_W + 2 + DATA_W;
  localparam IN_W = 1 + RZF_DESC_W + 1 + 1 + RZF_HEAD_W + RZF_POS_W + BEAT_W + 3 + ROWS_W + DATA_W + 1;
  localparam OUT_W = 3 + BEAT_FIELDS_W;

  input wire clk;
  input wire rst_n;
  input wire [RZF_DESC_W-1:0] job_desc;
  input wire flush;
  input wire ls_flush;
  input wire nw_valid;
  output wire nw_ready;
  input wire nw_kind;
  input wire [RZF_HEAD_W-1:0] nw_head;
  input wire [RZF_POS_W-1:0] nw_row;
  input wire [BEAT_W-1:0] nw_beat;
  input wire nw_last;
  input wire nw_eod;
  input wire [ROWS_W-1:0] nw_rows;
  input wire [DATA_W-1:0] nw_data;
  input wire nw_drop;
  output wire out_valid;
  input wire out_ready;
  output wire busy;
  output wire cmp_take;
  output wire [RZF_ADDR_W-1:0] cmp_addr;
  output wire [LEN_W-1:0] cmp_len;
  output wire cmp_eod;
  output wire cmp_drop;
  output wire [DATA_W-1:0] cmp_data;
  output wire ls_mismatch;
  input wire ls_selftest;
  input wire ls_inject_cmp;
  input wire ls_inject_shadow;

  // Main copy
  wire main_flush = flush | ls_flush;
  wire [BEAT_FIELDS_W-1:0] main_beat;

  rzf_wdma_addr u_main (
      .clk      (clk),
      .rst_n    (rst_n),
      .job_desc (job_desc),
      .flush    (main_flush),
      .nw_valid (nw_valid),
      .nw_ready (nw_ready),
      .nw_kind  (nw_kind),
      .nw_head  (nw_head),
      .nw_row   (nw_row),
      .nw_beat  (nw_beat),
      .nw_last  (nw_last),
      .nw_eod   (nw_eod),
      .nw_rows  (nw_rows),
      .nw_data  (nw_data),
      .nw_drop  (nw_drop),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_addr (main_beat[BEAT_FIELDS_W-1-:RZF_ADDR_W]),
      .out_len  (main_beat[DATA_W+2+:LEN_W]),
      .out_eod  (main_beat[DATA_W+1]),
      .out_drop (main_beat[DATA_W]),
      .out_data (main_beat[DATA_W-1:0]),
      .busy     (busy)
  );

  // Compared outputs of a copy. The beat fields come from FIFO heads and are
  // ANDed with out_valid, because what a FIFO shows while empty is not
  // defined.
  wire [OUT_W-1:0] ls_out_main = {
    nw_ready, busy, out_valid, {BEAT_FIELDS_W{out_valid}} & main_beat
  };
  wire [OUT_W-1:0] ls_out_stream;
  wire stream_ready;

  assign cmp_take = ls_out_stream[BEAT_FIELDS_W] & stream_ready;
  assign {cmp_addr, cmp_len, cmp_eod, cmp_drop, cmp_data} = ls_out_stream[BEAT_FIELDS_W-1:0];

  generate
    if (RZF_HAS_SAFETY == 0) begin : g_single
      assign ls_out_stream = ls_out_main;
      assign stream_ready  = out_ready;
      assign ls_mismatch   = 1'b0;

      // Test inputs of an absent pair
      /* verilator lint_off UNUSEDSIGNAL */
      wire ls_unused = ls_selftest | ls_inject_cmp | ls_inject_shadow | (|ls_out_stream[OUT_W-1-:2]);
      /* verilator lint_on UNUSEDSIGNAL */

    end else begin : g_pair
      // Shadow inputs, nw_valid first
      wire [IN_W-1:0] ls_in_main = {
        nw_valid,
        job_desc,
        main_flush,
        nw_kind,
        nw_head,
        nw_row,
        nw_beat,
        nw_last,
        nw_eod,
        nw_drop,
        nw_rows,
        nw_data,
        out_ready
      };
      wire [IN_W-1:0] ls_in_delayed;

      rzf_ls_delay #(
          .WIDTH(IN_W),
          .DEPTH(RZF_LS_DELAY)
      ) u_in_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (ls_in_main),
          .delay_out(ls_in_delayed)
      );

      wire sh_valid_delayed;
      wire [RZF_DESC_W-1:0] sh_job_desc;
      wire sh_flush;
      wire sh_nw_kind;
      wire [RZF_HEAD_W-1:0] sh_nw_head;
      wire [RZF_POS_W-1:0] sh_nw_row;
      wire [BEAT_W-1:0] sh_nw_beat;
      wire sh_nw_last;
      wire sh_nw_eod;
      wire sh_nw_drop;
      wire [ROWS_W-1:0] sh_nw_rows;
      wire [DATA_W-1:0] sh_nw_data;
      wire sh_out_ready;

      assign {
        sh_valid_delayed,
        sh_job_desc,
        sh_flush,
        sh_nw_kind,
        sh_nw_head,
        sh_nw_row,
        sh_nw_beat,
        sh_nw_last,
        sh_nw_eod,
        sh_nw_drop,
        sh_nw_rows,
        sh_nw_data,
        sh_out_ready
      } = ls_in_delayed;

      // Shadow injection. The generator reads nw_valid only while it is
      // ready, so we hold the flip until a cycle in which the shadow is ready,
      // where it adds a beat to the shadow or takes one away. A flush that
      // reaches the shadow first ends it.
      reg  sh_inject_hold;
      wire sh_nw_ready;
      wire sh_inject = ls_inject_shadow | sh_inject_hold;
      wire sh_nw_valid = sh_valid_delayed ^ sh_inject;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sh_inject_hold <= 1'b0;
        end else begin
          sh_inject_hold <= sh_inject & ~sh_nw_ready & ~sh_flush;
        end
      end

      // The shadow leaves reset as many cycles late as its inputs
      wire sh_rst_n;
      wire ls_cmp_enable;

      rzf_reset_sync #(
          .STAGES(RZF_LS_DELAY)
      ) u_shadow_reset (
          .clk       (clk),
          .rst_n     (rst_n),
          .sync_rst_n(sh_rst_n)
      );

      rzf_ls_delay #(
          .WIDTH(1),
          .DEPTH(RZF_LS_DELAY)
      ) u_enable_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in (1'b1),
          .delay_out(ls_cmp_enable)
      );

      // Shadow copy
      wire sh_out_valid;
      wire sh_busy;
      wire [BEAT_FIELDS_W-1:0] sh_beat;

      rzf_wdma_addr u_shadow (
          .clk      (clk),
          .rst_n    (sh_rst_n),
          .job_desc (sh_job_desc),
          .flush    (sh_flush),
          .nw_valid (sh_nw_valid),
          .nw_ready (sh_nw_ready),
          .nw_kind  (sh_nw_kind),
          .nw_head  (sh_nw_head),
          .nw_row   (sh_nw_row),
          .nw_beat  (sh_nw_beat),
          .nw_last  (sh_nw_last),
          .nw_eod   (sh_nw_eod),
          .nw_rows  (sh_nw_rows),
          .nw_data  (sh_nw_data),
          .nw_drop  (sh_nw_drop),
          .out_valid(sh_out_valid),
          .out_ready(sh_out_ready),
          .out_addr (sh_beat[BEAT_FIELDS_W-1-:RZF_ADDR_W]),
          .out_len  (sh_beat[DATA_W+2+:LEN_W]),
          .out_eod  (sh_beat[DATA_W+1]),
          .out_drop (sh_beat[DATA_W]),
          .out_data (sh_beat[DATA_W-1:0]),
          .busy     (sh_busy)
      );

      wire [OUT_W-1:0] ls_out_shadow = {
        sh_nw_ready, sh_busy, sh_out_valid, {BEAT_FIELDS_W{sh_out_valid}} & sh_beat
      };

      // The main copy's outputs and its handshake, two cycles late
      rzf_ls_delay #(
          .WIDTH(OUT_W + 1),
          .DEPTH(RZF_LS_DELAY)
      ) u_out_delay (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in ({ls_out_main, out_ready}),
          .delay_out({ls_out_stream, stream_ready})
      );

      rzf_ls_cmp #(
          .WIDTH(OUT_W)
      ) u_cmp (
          .clk          (clk),
          .rst_n        (rst_n),
          .cmp_enable   (ls_cmp_enable),
          .cmp_main     (ls_out_stream),
          .cmp_shadow   (ls_out_shadow),
          .ls_selftest  (ls_selftest),
          .ls_inject_cmp(ls_inject_cmp),
          .ls_mismatch  (ls_mismatch)
      );
    end
  endgenerate

endmodule
