// Output side of the read DMA: the finisher, which closes every fill with
// its zero rows, tile words and fill_done, and the scratchpad write register
// that it shares with the units, finisher writes first. The write register
// holds the buffer and address twice: dw_buf and dw_addr place the write,
// and dw_tag_buf and dw_tag_addr, on flops of their own, tag its check bits.
module rzf_rdma_write #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    cfg_chunks,
    cfg_group_log,
    finish_any,
    fin_req_ready,
    finish_fill,
    finish_kv,
    finish_buf,
    finish_epoch,
    finish_rows,
    finish_nonfinite,
    fill_drop,
    sum_busy,
    sum_pair,
    sum_data,
    sum_mismatch,
    sum_ready,
    fin_refetch,
    fin_refetch_fill,
    fin_refetch_buf,
    unit_valid,
    unit_ready,
    unit_fill,
    unit_kind,
    unit_buf,
    unit_epoch,
    unit_dest,
    unit_data,
    buf_epoch_q,
    buf_epoch_kv,
    dw_valid,
    dw_ready,
    dw_region,
    dw_buf,
    dw_addr,
    dw_data,
    dw_tag_buf,
    dw_tag_addr,
    dw_pending,
    dw_fill,
    dw_epoch,
    fill_done,
    fill_done_kind,
    fill_done_buf,
    fill_done_epoch,
    fill_done_nonfinite,
    fin_done_fill
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FILLS = 8;
  localparam FILL_W = 3;
  localparam EPOCH_W = 4;
  localparam DEST_W = 11;
  localparam ROWS_W = 8;
  localparam PAIR_W = 2 * RZF_WORD_W;
  localparam [1:0] KIND_Q = 2'd0;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire [3:0] cfg_chunks;
  input wire [1:0] cfg_group_log;
  input wire finish_any;
  output wire fin_req_ready;
  input wire [FILL_W-1:0] finish_fill;
  input wire finish_kv;
  input wire [RZF_SLOT_W-1:0] finish_buf;
  input wire [EPOCH_W-1:0] finish_epoch;
  input wire [ROWS_W-1:0] finish_rows;
  input wire [RZF_BLOCK_ROWS-1:0] finish_nonfinite;
  input wire [FILLS-1:0] fill_drop;
  input wire sum_busy;
  output wire [4:0] sum_pair;
  input wire [PAIR_W-1:0] sum_data;
  input wire sum_mismatch;
  input wire sum_ready;
  output wire fin_refetch;
  output wire [FILL_W-1:0] fin_refetch_fill;
  output wire [RZF_SLOT_W-1:0] fin_refetch_buf;
  input wire unit_valid;
  output wire unit_ready;
  input wire [FILL_W-1:0] unit_fill;
  input wire [1:0] unit_kind;
  input wire [RZF_SLOT_W-1:0] unit_buf;
  input wire [EPOCH_W-1:0] unit_epoch;
  input wire [DEST_W-1:0] unit_dest;
  input wire [PAIR_W-1:0] unit_data;
  input wire [RZF_Q_BUFS*EPOCH_W-1:0] buf_epoch_q;
  input wire [RZF_KV_SLOTS*EPOCH_W-1:0] buf_epoch_kv;
  output wire dw_valid;
  input wire dw_ready;
  output reg [RZF_REGION_W-1:0] dw_region;
  output reg [RZF_SLOT_W-1:0] dw_buf;
  output reg [DEST_W-1:0] dw_addr;
  output reg [PAIR_W-1:0] dw_data;
  (* keep *) output reg [RZF_SLOT_W-1:0] dw_tag_buf;
  (* keep *) output reg [DEST_W-1:0] dw_tag_addr;
  output reg dw_pending;
  output reg [FILL_W-1:0] dw_fill;
  output reg [EPOCH_W-1:0] dw_epoch;
  output wire fill_done;
  output wire [1:0] fill_done_kind;
  output wire [RZF_SLOT_W-1:0] fill_done_buf;
  output wire [EPOCH_W-1:0] fill_done_epoch;
  output wire [RZF_BLOCK_ROWS-1:0] fill_done_nonfinite;
  output wire [FILL_W-1:0] fin_done_fill;

  wire fin_out_valid;
  wire [FILL_W-1:0] fin_out_fill;
  wire [RZF_REGION_W-1:0] fin_out_region;
  wire [RZF_SLOT_W-1:0] fin_out_buf;
  wire [DEST_W-1:0] fin_out_dest;
  wire [2*RZF_WORD_W-1:0] fin_out_data;
  wire [EPOCH_W-1:0] fin_out_epoch;
  wire [FILLS-1:0] fill_writing;
  wire dw_live;
  wire dw_free = ~dw_pending | dw_ready | ~dw_live;

  genvar slot;
  generate
    for (slot = 0; slot < FILLS; slot = slot + 1) begin : g_writing
      localparam [FILL_W-1:0] FILL = slot;
      assign fill_writing[slot] = dw_pending & (dw_fill == FILL);
    end
  endgenerate

  rzf_rdma_fin #(
      .SUMS(RZF_HAS_SAFETY)
  ) u_fin (
      .clk                (clk),
      .rst_n              (rst_n),
      .eng_clear          (eng_clear),
      .cfg_chunks         (cfg_chunks),
      .cfg_group_log      (cfg_group_log),
      .req_valid          (finish_any),
      .req_ready          (fin_req_ready),
      .req_fill           (finish_fill),
      .req_kv             (finish_kv),
      .req_buf            (finish_buf),
      .req_epoch          (finish_epoch),
      .req_rows           (finish_rows),
      .req_nonfinite      (finish_nonfinite),
      .fill_drop          (fill_drop),
      .fill_writing       (fill_writing),
      .sum_busy           (sum_busy),
      .sum_pair           (sum_pair),
      .sum_data           (sum_data),
      .sum_mismatch       (sum_mismatch),
      .refetch            (fin_refetch),
      .refetch_fill       (fin_refetch_fill),
      .out_valid          (fin_out_valid),
      .out_ready          (dw_free),
      .out_fill           (fin_out_fill),
      .out_region         (fin_out_region),
      .out_buf            (fin_out_buf),
      .out_epoch          (fin_out_epoch),
      .out_dest           (fin_out_dest),
      .out_data           (fin_out_data),
      .fill_done          (fill_done),
      .fill_done_kind     (fill_done_kind),
      .fill_done_buf      (fill_done_buf),
      .fill_done_epoch    (fill_done_epoch),
      .fill_done_nonfinite(fill_done_nonfinite),
      .done_fill          (fin_done_fill)
  );

  // Scratchpad write register, finisher writes first. The buffer's epoch is
  // compared again in the cycle of the write, and a write whose epoch has
  // moved on while it waited is withdrawn rather than performed.
  wire unit_take = unit_valid & unit_ready;
  wire [EPOCH_W-1:0] dw_buf_epoch = (dw_region == RZF_REGION_Q) ?
      buf_epoch_q[dw_buf[0]*EPOCH_W+:EPOCH_W] : buf_epoch_kv[dw_buf*EPOCH_W+:EPOCH_W];

  assign dw_live = dw_buf_epoch == dw_epoch;
  assign dw_valid = dw_pending & dw_live;
  assign unit_ready = dw_free & ~fin_out_valid & sum_ready;

  // The finisher keeps the refetched fill's slot until it takes the next fill
  assign fin_refetch_buf = fin_out_buf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dw_pending <= 1'b0;
      dw_fill <= {FILL_W{1'b0}};
      dw_epoch <= {EPOCH_W{1'b0}};
    end else if (eng_clear) begin
      dw_pending <= 1'b0;
    end else if (dw_free) begin
      dw_pending <= fin_out_valid | unit_take;
      dw_fill <= fin_out_valid ? fin_out_fill : unit_fill;
      dw_epoch <= fin_out_valid ? fin_out_epoch : unit_epoch;
    end
  end

  always @(posedge clk) begin
    if (dw_free) begin
      dw_region <=
          fin_out_valid ? fin_out_region : (unit_kind == KIND_Q) ? RZF_REGION_Q : RZF_REGION_KV;
      dw_buf <= fin_out_valid ? fin_out_buf : unit_buf;
      dw_addr <= fin_out_valid ? fin_out_dest : unit_dest;
      dw_data <= fin_out_valid ? fin_out_data : unit_data;
    end
  end

  // Tag copy of the place. Synthesis must not merge these flops with dw_buf
  // and dw_addr (keep), since a shared flop would move a write together with
  // its tag.
  always @(posedge clk) begin
    if (dw_free) begin
      dw_tag_buf  <= fin_out_valid ? fin_out_buf : unit_buf;
      dw_tag_addr <= fin_out_valid ? fin_out_dest : unit_dest;
    end
  end

endmodule
