// Fill table of the read DMA: one entry per fill from acceptance to
// fill_done. An entry counts its bursts in flight, turns stale when its
// buffer's epoch moves on, and is handed to the finisher once it is planned
// and has nothing in flight. An age matrix tells whether the K/V fill at the
// head of the request queue is the oldest one still open, and picks the
// oldest abandoned fill of each stream after a planner mismatch.
module rzf_rdma_fills (
    clk,
    rst_n,
    eng_clear,
    halt,
    buf_epoch_q,
    buf_epoch_kv,
    take,
    take_kv,
    take_buf,
    take_epoch,
    kv_setup_done,
    kv_setup_rows,
    kv_setup_fill,
    kv_planned,
    kv_planned_fill,
    kv_head_fill,
    q_setup_done,
    q_setup_rows,
    q_setup_fill,
    q_planned,
    q_planned_fill,
    kv_start,
    kv_start_fill,
    q_start,
    q_start_fill,
    take_kv_head,
    take_block,
    take_tile,
    issue,
    issue_fill,
    burst_done,
    burst_done_fill,
    finish_take,
    refetch,
    refetch_fill,
    sum_refetch,
    sum_fatal,
    abandon,
    abandon_count,
    rec_limit,
    finish_hold,
    replan,
    replan_fill,
    fill_done,
    done_fill,
    unit_take,
    unit_fill,
    unit_kind,
    unit_qrow,
    unit_nonfinite,
    tbl_valid,
    fill_stale,
    fill_drop,
    free_any,
    free_fill,
    finish_any,
    finish_fill,
    finish_kv,
    finish_buf,
    finish_epoch,
    finish_rows,
    finish_nonfinite,
    kv_oldest,
    unit_buf,
    unit_epoch,
    lost_kv,
    lost_kv_fill,
    lost_q,
    lost_q_fill,
    lost_q_kv_head,
    lost_q_block,
    lost_q_tile
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam FILLS = 8;
  localparam FILL_W = 3;
  localparam EPOCH_W = 4;
  localparam ROWS_W = 8;
  localparam OUTSTANDING_W = 5;
  localparam BLOCK_W = 32;
  localparam TILE_W = 28;
  localparam [1:0] SUM_TRIES_LAST = 2'd2;
  localparam [1:0] REC_TRIES_LAST = 2'd2;
  localparam [1:0] KIND_Q = 2'd0;
  localparam [1:0] KIND_BIAS = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire halt;
  input wire [RZF_Q_BUFS*EPOCH_W-1:0] buf_epoch_q;
  input wire [RZF_KV_SLOTS*EPOCH_W-1:0] buf_epoch_kv;
  input wire take;
  input wire take_kv;
  input wire [RZF_SLOT_W-1:0] take_buf;
  input wire [EPOCH_W-1:0] take_epoch;
  input wire kv_setup_done;
  input wire [ROWS_W-1:0] kv_setup_rows;
  input wire [FILL_W-1:0] kv_setup_fill;
  input wire kv_planned;
  input wire [FILL_W-1:0] kv_planned_fill;
  input wire [FILL_W-1:0] kv_head_fill;
  input wire q_setup_done;
  input wire [ROWS_W-1:0] q_setup_rows;
  input wire [FILL_W-1:0] q_setup_fill;
  input wire q_planned;
  input wire [FILL_W-1:0] q_planned_fill;
  input wire kv_start;
  input wire [FILL_W-1:0] kv_start_fill;
  input wire q_start;
  input wire [FILL_W-1:0] q_start_fill;
  input wire [RZF_HEAD_W-1:0] take_kv_head;
  input wire [BLOCK_W-1:0] take_block;
  input wire [TILE_W-1:0] take_tile;
  input wire issue;
  input wire [FILL_W-1:0] issue_fill;
  input wire burst_done;
  input wire [FILL_W-1:0] burst_done_fill;
  input wire finish_take;
  input wire refetch;
  input wire [FILL_W-1:0] refetch_fill;
  input wire sum_refetch;
  output wire sum_fatal;
  input wire abandon;
  input wire abandon_count;
  output wire rec_limit;
  input wire finish_hold;
  input wire replan;
  input wire [FILL_W-1:0] replan_fill;
  input wire fill_done;
  input wire [FILL_W-1:0] done_fill;
  input wire unit_take;
  input wire [FILL_W-1:0] unit_fill;
  input wire [1:0] unit_kind;
  input wire [RZF_BROW_W-1:0] unit_qrow;
  input wire unit_nonfinite;
  output reg [FILLS-1:0] tbl_valid;
  output wire [FILLS-1:0] fill_stale;
  output wire [FILLS-1:0] fill_drop;
  output reg free_any;
  output reg [FILL_W-1:0] free_fill;
  output reg finish_any;
  output reg [FILL_W-1:0] finish_fill;
  output wire finish_kv;
  output wire [RZF_SLOT_W-1:0] finish_buf;
  output wire [EPOCH_W-1:0] finish_epoch;
  output wire [ROWS_W-1:0] finish_rows;
  output wire [RZF_BLOCK_ROWS-1:0] finish_nonfinite;
  output wire kv_oldest;
  output wire [RZF_SLOT_W-1:0] unit_buf;
  output wire [EPOCH_W-1:0] unit_epoch;
  output reg lost_kv;
  output reg [FILL_W-1:0] lost_kv_fill;
  output reg lost_q;
  output reg [FILL_W-1:0] lost_q_fill;
  output wire [RZF_HEAD_W-1:0] lost_q_kv_head;
  output wire [BLOCK_W-1:0] lost_q_block;
  output wire [TILE_W-1:0] lost_q_tile;

  reg [FILLS-1:0] tbl_kv;
  reg [FILLS-1:0] tbl_planned;
  reg [FILLS-1:0] tbl_finishing;
  reg [FILLS-1:0] tbl_started;
  reg [FILLS-1:0] tbl_lost;
  reg [1:0] tbl_sum_tries[0:FILLS-1];
  reg [1:0] tbl_rec_tries[0:FILLS-1];
  reg [FILLS-1:0] rec_hit;
  reg [FILLS-1:0] rec_last;
  reg [RZF_HEAD_W-1:0] tbl_kv_head[0:FILLS-1];
  reg [BLOCK_W-1:0] tbl_block[0:FILLS-1];
  reg [TILE_W-1:0] tbl_tile[0:FILLS-1];
  reg [FILLS-1:0] lost_has_older;
  reg [RZF_SLOT_W-1:0] tbl_buf[0:FILLS-1];
  reg [EPOCH_W-1:0] tbl_epoch[0:FILLS-1];
  reg [OUTSTANDING_W-1:0] tbl_outstanding[0:FILLS-1];
  reg [ROWS_W-1:0] tbl_rows[0:FILLS-1];
  reg [RZF_BLOCK_ROWS-1:0] tbl_nonfinite[0:FILLS-1];
  reg [FILLS-1:0] tbl_older[0:FILLS-1];
  reg [FILLS-1:0] kv_older_pending;
  wire [FILLS-1:0] fill_finish_ready;
  integer entry;

  // Entry state for the rest of the read DMA
  genvar slot;
  generate
    for (slot = 0; slot < FILLS; slot = slot + 1) begin : g_fill
      wire [EPOCH_W-1:0] current = tbl_kv[slot] ? buf_epoch_kv[tbl_buf[slot]*EPOCH_W+:EPOCH_W] :
          buf_epoch_q[tbl_buf[slot][0]*EPOCH_W+:EPOCH_W];
      assign fill_stale[slot] = tbl_valid[slot] & (current != tbl_epoch[slot]);
      assign fill_drop[slot] = fill_stale[slot] | halt | tbl_lost[slot];
      assign fill_finish_ready[slot] = tbl_valid[slot] & tbl_planned[slot] & ~tbl_finishing[slot] &
          (tbl_outstanding[slot] == {OUTSTANDING_W{1'b0}}) & ~finish_hold;
    end
  endgenerate

  always @(*) begin
    free_any = 1'b0;
    free_fill = {FILL_W{1'b0}};
    finish_any = 1'b0;
    finish_fill = {FILL_W{1'b0}};
    for (entry = FILLS - 1; entry >= 0; entry = entry - 1) begin
      if (!tbl_valid[entry]) begin
        free_any  = 1'b1;
        free_fill = entry[FILL_W-1:0];
      end
      if (fill_finish_ready[entry]) begin
        finish_any  = 1'b1;
        finish_fill = entry[FILL_W-1:0];
      end
    end
    for (entry = 0; entry < FILLS; entry = entry + 1) begin
      kv_older_pending[entry] = tbl_older[entry][kv_head_fill];
    end
  end

  // Oldest abandoned fill of each stream: no other abandoned fill of the
  // same stream is older
  integer other;

  always @(*) begin
    lost_kv = 1'b0;
    lost_kv_fill = {FILL_W{1'b0}};
    lost_q = 1'b0;
    lost_q_fill = {FILL_W{1'b0}};
    for (entry = 0; entry < FILLS; entry = entry + 1) begin
      lost_has_older[entry] = 1'b0;
      for (other = 0; other < FILLS; other = other + 1) begin
        if (tbl_lost[other] && tbl_kv[other] == tbl_kv[entry] && tbl_older[other][entry]) begin
          lost_has_older[entry] = 1'b1;
        end
      end
    end
    for (entry = FILLS - 1; entry >= 0; entry = entry - 1) begin
      if (tbl_lost[entry] && !lost_has_older[entry]) begin
        if (tbl_kv[entry]) begin
          lost_kv = 1'b1;
          lost_kv_fill = entry[FILL_W-1:0];
        end else begin
          lost_q = 1'b1;
          lost_q_fill = entry[FILL_W-1:0];
        end
      end
    end
  end

  assign kv_oldest = ~|(kv_older_pending & tbl_valid & tbl_kv);
  assign finish_kv = tbl_kv[finish_fill];
  assign finish_buf = tbl_buf[finish_fill];
  assign finish_epoch = tbl_epoch[finish_fill];
  assign finish_rows = tbl_rows[finish_fill];
  assign finish_nonfinite = tbl_nonfinite[finish_fill];
  assign unit_buf = tbl_buf[unit_fill];
  assign unit_epoch = tbl_epoch[unit_fill];
  assign lost_q_kv_head = tbl_kv_head[lost_q_fill];
  assign lost_q_block = tbl_block[lost_q_fill];
  assign lost_q_tile = tbl_tile[lost_q_fill];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_valid <= {FILLS{1'b0}};
      tbl_planned <= {FILLS{1'b0}};
      tbl_finishing <= {FILLS{1'b0}};
      tbl_started <= {FILLS{1'b0}};
      tbl_lost <= {FILLS{1'b0}};
    end else if (eng_clear) begin
      tbl_valid <= {FILLS{1'b0}};
      tbl_planned <= {FILLS{1'b0}};
      tbl_finishing <= {FILLS{1'b0}};
      tbl_started <= {FILLS{1'b0}};
      tbl_lost <= {FILLS{1'b0}};
    end else begin
      // Every fill that a planner has taken and the finisher has not is
      // abandoned, and none of it is finished until it is planned again
      if (abandon) begin
        for (entry = 0; entry < FILLS; entry = entry + 1) begin
          if (tbl_valid[entry] && tbl_started[entry] && !tbl_finishing[entry]) begin
            tbl_lost[entry] <= 1'b1;
            tbl_planned[entry] <= 1'b0;
            tbl_started[entry] <= 1'b0;
          end
        end
      end
      if (take) begin
        tbl_valid[free_fill] <= 1'b1;
        tbl_planned[free_fill] <= 1'b0;
        tbl_finishing[free_fill] <= 1'b0;
        tbl_started[free_fill] <= 1'b0;
        tbl_lost[free_fill] <= 1'b0;
      end
      if (kv_start) begin
        tbl_started[kv_start_fill] <= 1'b1;
      end
      if (q_start) begin
        tbl_started[q_start_fill] <= 1'b1;
      end
      if (kv_planned) begin
        tbl_planned[kv_planned_fill] <= 1'b1;
      end
      if (q_planned) begin
        tbl_planned[q_planned_fill] <= 1'b1;
      end
      if (finish_take) begin
        tbl_finishing[finish_fill] <= 1'b1;
      end
      if (refetch) begin
        tbl_planned[refetch_fill] <= 1'b0;
        tbl_finishing[refetch_fill] <= 1'b0;
        tbl_started[refetch_fill] <= 1'b0;
        tbl_lost[refetch_fill] <= 1'b0;
      end
      if (replan) begin
        tbl_lost[replan_fill] <= 1'b0;
      end
      if (fill_done) begin
        tbl_valid[done_fill] <= 1'b0;
      end
    end
  end

  // Tile-sum refetches of a fill since it was taken; from the third on each
  // one is reported as fatal
  always @(posedge clk) begin
    if (take) begin
      tbl_sum_tries[free_fill] <= 2'd0;
    end
    if (sum_refetch && tbl_sum_tries[refetch_fill] != SUM_TRIES_LAST) begin
      tbl_sum_tries[refetch_fill] <= tbl_sum_tries[refetch_fill] + 2'd1;
    end
  end

  assign sum_fatal = sum_refetch & (tbl_sum_tries[refetch_fill] == SUM_TRIES_LAST);

  // Recoveries that found a fill open, counted per fill from its take, so a
  // fill of the other stream that completes meanwhile clears nothing. A fill
  // still waiting to be planned again counts as open. The self-test walk's
  // recovery abandons fills but counts for none.
  always @(*) begin
    for (entry = 0; entry < FILLS; entry = entry + 1) begin
      rec_hit[entry]  = tbl_valid[entry] & ((tbl_started[entry] & ~tbl_finishing[entry]) | tbl_lost[entry]);
      rec_last[entry] = tbl_rec_tries[entry] == REC_TRIES_LAST;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      tbl_rec_tries[free_fill] <= 2'd0;
    end
    if (abandon_count) begin
      for (entry = 0; entry < FILLS; entry = entry + 1) begin
        if (rec_hit[entry] && !rec_last[entry]) begin
          tbl_rec_tries[entry] <= tbl_rec_tries[entry] + 2'd1;
        end
      end
    end
  end

  assign rec_limit = abandon_count & |(rec_hit & rec_last);

  // Entry contents, meaningful while the entry is valid
  always @(posedge clk) begin
    if (take) begin
      tbl_kv[free_fill] <= take_kv;
      tbl_buf[free_fill] <= take_buf;
      tbl_epoch[free_fill] <= take_epoch;
      tbl_nonfinite[free_fill] <= {RZF_BLOCK_ROWS{1'b0}};
      for (entry = 0; entry < FILLS; entry = entry + 1) begin
        tbl_older[entry][free_fill] <= tbl_valid[entry];
      end
      tbl_older[free_fill] <= {FILLS{1'b0}};
    end
    if (take) begin
      tbl_kv_head[free_fill] <= take_kv_head;
      tbl_block[free_fill] <= take_block;
      tbl_tile[free_fill] <= take_tile;
    end
    if (kv_setup_done) begin
      tbl_rows[kv_setup_fill] <= kv_setup_rows;
    end
    if (q_setup_done) begin
      tbl_rows[q_setup_fill] <= q_setup_rows;
    end
    if (refetch) begin
      tbl_nonfinite[refetch_fill] <= {RZF_BLOCK_ROWS{1'b0}};
    end
    if (replan) begin
      tbl_nonfinite[replan_fill] <= {RZF_BLOCK_ROWS{1'b0}};
    end
    if (unit_take && unit_nonfinite) begin
      if (unit_kind == KIND_Q) begin
        tbl_nonfinite[unit_fill][unit_qrow] <= 1'b1;
      end else if (unit_kind != KIND_BIAS) begin
        tbl_nonfinite[unit_fill][0] <= 1'b1;
      end
    end
  end

  generate
    for (slot = 0; slot < FILLS; slot = slot + 1) begin : g_count
      localparam [FILL_W-1:0] FILL = slot;
      wire up = issue & (issue_fill == FILL);
      wire down = burst_done & (burst_done_fill == FILL);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tbl_outstanding[slot] <= {OUTSTANDING_W{1'b0}};
        end else if (eng_clear | (take & (free_fill == FILL))) begin
          tbl_outstanding[slot] <= {OUTSTANDING_W{1'b0}};
        end else if (up & ~down) begin
          tbl_outstanding[slot] <= tbl_outstanding[slot] + 1'b1;
        end else if (down & ~up) begin
          tbl_outstanding[slot] <= tbl_outstanding[slot] - 1'b1;
        end
      end
    end
  endgenerate

endmodule
