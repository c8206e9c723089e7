// Write DMA for output rows, log-sum-exp groups and completion records.
// Normalizer beats get their addresses in rzf_wdma_addr, are packed into bus
// beats in rzf_wdma_pack and are collected into bursts in rzf_wdma_buf. This
// level issues AW for complete bursts with at most eight unanswered, sends
// their beats on W and matches the responses in order. A completion record is
// taken only when nothing else is buffered or outstanding, and goes straight to
// the AW and W registers as a one-beat burst. With the safety layer the
// address generator runs as a lockstep pair, and only its compared stream
// reaches the packer, so a burst and its beats leave only once compared.
module rzf_wdma #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    job_desc,
    job_abort,
    eng_clear,
    flt_fatal,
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
    wr_redrain,
    wr_drain_taken,
    wr_held,
    wr_redrain_fatal,
    cpl_valid,
    cpl_ready,
    cpl_addr,
    cpl_data,
    cpl_done,
    cpl_err,
    wr_err,
    wr_err_addr,
    wr_drain_done,
    wr_idle,
    ls_mismatch,
    ls_selftest,
    ls_inject_cmp,
    ls_inject_shadow,
    m_axi_awvalid,
    m_axi_awready,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_wvalid,
    m_axi_wready,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_bvalid,
    m_axi_bready,
    m_axi_bid,
    m_axi_bresp
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"

  localparam LANE_W = 6;
  localparam INDEX_W = RZF_ADDR_W - LANE_W;
  localparam WORD_BYTES = 4;
  localparam WORDS = RZF_AXI_STRB_W / WORD_BYTES;
  localparam LEN_W = 7;
  localparam BEAT_FIELDS_W = RZF_ADDR_W + LEN_W + 2 + RZF_AXI_DATA_W;
  localparam BURST_W = 6;
  localparam BEAT_W = 3;
  localparam ROWS_W = 5;
  localparam COUNT_W = 4;
  localparam TRACK_W = RZF_ADDR_W + 2;
  localparam [RZF_AXI_ID_W-1:0] WRITE_ID = 0;
  localparam [2:0] SIZE_64 = 3'd6;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam [2:0] PROT_DATA = 3'b000;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RESP_DECERR = 2'b11;
  localparam [COUNT_W-1:0] MAX_OUTSTANDING = RZF_AXI_WR_OUTSTANDING;

  input wire clk;
  input wire rst_n;
  input wire [RZF_DESC_W-1:0] job_desc;
  input wire job_abort;
  input wire eng_clear;
  input wire flt_fatal;
  input wire nw_valid;
  output wire nw_ready;
  input wire nw_kind;
  input wire [RZF_HEAD_W-1:0] nw_head;
  input wire [RZF_POS_W-1:0] nw_row;
  input wire [BEAT_W-1:0] nw_beat;
  input wire nw_last;
  input wire nw_eod;
  input wire [ROWS_W-1:0] nw_rows;
  input wire [RZF_AXI_DATA_W-1:0] nw_data;
  input wire nw_drop;
  output wire wr_redrain;
  output wire wr_drain_taken;
  output wire wr_held;
  output wire wr_redrain_fatal;
  input wire cpl_valid;
  output wire cpl_ready;
  input wire [RZF_ADDR_W-1:0] cpl_addr;
  input wire [RZF_AXI_DATA_W-1:0] cpl_data;
  output wire cpl_done;
  output wire cpl_err;
  output wire wr_err;
  output wire [RZF_ADDR_W-1:0] wr_err_addr;
  output wire wr_drain_done;
  output wire wr_idle;
  output wire ls_mismatch;
  input wire ls_selftest;
  input wire ls_inject_cmp;
  input wire ls_inject_shadow;

  output wire m_axi_awvalid;
  input wire m_axi_awready;
  output wire [RZF_AXI_ID_W-1:0] m_axi_awid;
  output wire [RZF_ADDR_W-1:0] m_axi_awaddr;
  output wire [RZF_AXI_LEN_W-1:0] m_axi_awlen;
  output wire [2:0] m_axi_awsize;
  output wire [1:0] m_axi_awburst;
  output wire [3:0] m_axi_awcache;
  output wire [2:0] m_axi_awprot;
  output wire m_axi_wvalid;
  input wire m_axi_wready;
  output wire [RZF_AXI_DATA_W-1:0] m_axi_wdata;
  output wire [RZF_AXI_STRB_W-1:0] m_axi_wstrb;
  output wire m_axi_wlast;
  input wire m_axi_bvalid;
  output wire m_axi_bready;
  // Every write uses ID 0, so responses arrive in order and the ID says nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RZF_AXI_ID_W-1:0] m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [1:0] m_axi_bresp;

  // A fatal engine gets no eng_clear before its record, so flt_fatal keeps the
  // write DMA closed after job_abort falls, until the engine reset clears the
  // drain that the normalizer still holds.
  wire wdma_flush = job_abort | eng_clear | flt_fatal;

  wire addr_valid;
  wire addr_ready;
  wire [RZF_ADDR_W-1:0] addr_addr;
  wire [LEN_W-1:0] addr_len;
  wire addr_eod;
  wire addr_drop;
  wire [RZF_AXI_DATA_W-1:0] addr_data;
  wire pack_valid;
  wire pack_ready;
  wire [INDEX_W-1:0] pack_index;
  wire [WORDS-1:0] pack_mask;
  wire pack_eod;
  wire pack_drop;
  wire [RZF_AXI_DATA_W-1:0] pack_data;
  wire pack_busy;
  wire bq_valid;
  wire bq_ready;
  wire [INDEX_W-1:0] bq_index;
  wire [BURST_W-1:0] bq_beats_m1;
  wire bq_eod;
  wire buf_w_valid;
  wire buf_w_ready;
  wire [RZF_AXI_DATA_W-1:0] buf_w_data;
  wire [WORDS-1:0] buf_w_mask;
  wire buf_w_last;
  wire buf_busy;

  // Address generator pair
  wire pair_nw_valid;
  wire pair_nw_ready;
  wire pair_ls_flush;
  wire pair_out_valid;
  wire pair_out_ready;
  wire pair_busy;
  wire pair_take;
  wire [BEAT_FIELDS_W-1:0] pair_beat;
  wire pair_mismatch;

  rzf_wdma_addr_pair #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_addr_pair (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_desc        (job_desc),
      .flush           (wdma_flush),
      .ls_flush        (pair_ls_flush),
      .nw_valid        (pair_nw_valid),
      .nw_ready        (pair_nw_ready),
      .nw_kind         (nw_kind),
      .nw_head         (nw_head),
      .nw_row          (nw_row),
      .nw_beat         (nw_beat),
      .nw_last         (nw_last),
      .nw_eod          (nw_eod),
      .nw_rows         (nw_rows),
      .nw_data         (nw_data),
      .nw_drop         (nw_drop),
      .out_valid       (pair_out_valid),
      .out_ready       (pair_out_ready),
      .busy            (pair_busy),
      .cmp_take        (pair_take),
      .cmp_addr        (pair_beat[BEAT_FIELDS_W-1-:RZF_ADDR_W]),
      .cmp_len         (pair_beat[RZF_AXI_DATA_W+2+:LEN_W]),
      .cmp_eod         (pair_beat[RZF_AXI_DATA_W+1]),
      .cmp_drop        (pair_beat[RZF_AXI_DATA_W]),
      .cmp_data        (pair_beat[RZF_AXI_DATA_W-1:0]),
      .ls_mismatch     (pair_mismatch),
      .ls_selftest     (ls_selftest),
      .ls_inject_cmp   (ls_inject_cmp),
      .ls_inject_shadow(ls_inject_shadow)
  );

  reg  wdma_taken_q;
  wire gate_busy;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire wdma_gate_push;
  wire wdma_rec_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (RZF_HAS_SAFETY == 0) begin : g_single
      // The main copy feeds the packer directly
      assign pair_nw_valid = nw_valid;
      assign nw_ready = pair_nw_ready;
      assign pair_ls_flush = 1'b0;
      assign pair_out_ready = addr_ready;
      assign addr_valid = pair_out_valid;
      assign {addr_addr, addr_len, addr_eod, addr_drop, addr_data} = pair_beat;
      assign gate_busy = pair_busy;
      assign wdma_gate_push = pair_take;
      assign wdma_rec_busy = 1'b0;
      assign ls_mismatch = 1'b0;
      assign wr_redrain = 1'b0;
      assign wr_held = 1'b0;
      assign wr_redrain_fatal = 1'b0;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wdma_taken_q <= 1'b0;
        end else begin
          wdma_taken_q <= pair_take & addr_eod & ~wdma_flush;
        end
      end

      // The comparator's signals of an absent pair
      /* verilator lint_off UNUSEDSIGNAL */
      wire gate_unused = pair_mismatch;
      /* verilator lint_on UNUSEDSIGNAL */

    end else begin : g_pair
      localparam LAG = RZF_LS_DELAY + RZF_LS_CMP_LAT;
      localparam SETTLE_W = 3;
      localparam [SETTLE_W-1:0] SETTLE = LAG + 2;
      localparam GATE_DEPTH = 8;
      localparam GATE_W = 4;
      localparam WALK_W = 8;
      localparam [WALK_W-1:0] WALK_LAST = RZF_LS_ST_CYCLES - 1;

      // Comparator wait. A beat leaves it when the comparator has passed the
      // cycle that it was compared in.
      wire wait_take;
      wire [BEAT_FIELDS_W-1:0] wait_beat;

      rzf_ls_delay #(
          .WIDTH(1 + BEAT_FIELDS_W),
          .DEPTH(RZF_LS_CMP_LAT)
      ) u_cmp_wait (
          .clk      (clk),
          .rst_n    (rst_n),
          .delay_in ({pair_take, pair_beat}),
          .delay_out({wait_take, wait_beat})
      );

      // Recovery. It holds the pair flushed and passes no beat on until the
      // comparator has stayed low for LAG + 2 cycles and the main copy is
      // empty. From the mismatch to the normalizer's nw_drop every beat
      // offered is taken and discarded, because the normalizer presents the
      // drain again behind that drop.
      reg rec_q;
      reg [SETTLE_W-1:0] rec_settle;
      reg rec_discard_q;
      reg rec_report_q;
      reg rec_fatal_q;
      reg [1:0] rec_tries;
      wire rec_busy = rec_q | pair_mismatch;
      wire rec_start = pair_mismatch & ~rec_q;
      wire rec_end = rec_q & ~pair_mismatch & (rec_settle == {SETTLE_W{1'b0}}) & ~pair_busy;
      wire rec_discard = rec_discard_q & ~nw_drop;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_q <= 1'b0;
          rec_settle <= {SETTLE_W{1'b0}};
          rec_discard_q <= 1'b0;
          rec_report_q <= 1'b0;
        end else begin
          rec_q <= rec_busy & ~rec_end;
          if (pair_mismatch) begin
            rec_settle <= SETTLE;
          end else if (rec_settle != {SETTLE_W{1'b0}}) begin
            rec_settle <= rec_settle - 1'b1;
          end
          rec_discard_q <= ~wdma_flush & (rec_start | rec_discard);
          rec_report_q  <= rec_start;
        end
      end

      assign pair_ls_flush = rec_busy;
      assign pair_nw_valid = nw_valid & ~rec_discard;
      assign nw_ready = pair_nw_ready | rec_discard;
      assign wr_redrain = rec_report_q;
      assign wr_redrain_fatal = rec_fatal_q;

      // Compared beats wait for the packer here. The count runs from the
      // main copy's handshake to the packer, so the queue never overflows.
      wire gate_push = wait_take & ~rec_busy;
      wire gate_lost = wait_take & rec_busy;
      wire gate_out_valid;
      wire [BEAT_FIELDS_W-1:0] gate_out;
      wire gate_pop = gate_out_valid & addr_ready;
      wire main_take = pair_out_valid & pair_out_ready;
      reg [GATE_W-1:0] gate_count;
      reg [GATE_W-1:0] gate_open;
      reg gate_ready_q;
      reg gate_held_q;
      wire [GATE_W-1:0] gate_count_next = gate_count + {{(GATE_W - 1) {1'b0}}, main_take} -
          {{(GATE_W - 1) {1'b0}}, gate_pop} - {{(GATE_W - 1) {1'b0}}, gate_lost};
      wire [GATE_W-1:0] gate_open_next = gate_open + {{(GATE_W - 1) {1'b0}}, main_take} -
          {{(GATE_W - 1) {1'b0}}, wait_take};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          gate_count <= {GATE_W{1'b0}};
          gate_open <= {GATE_W{1'b0}};
          gate_ready_q <= 1'b0;
          gate_held_q <= 1'b0;
          wdma_taken_q <= 1'b0;
        end else begin
          gate_count <= gate_count_next;
          gate_open <= gate_open_next;
          gate_ready_q <= gate_count_next < GATE_DEPTH;
          gate_held_q <= rec_busy | pair_busy | (pair_nw_valid & pair_nw_ready) |
              (gate_open_next != {GATE_W{1'b0}});
          wdma_taken_q <= gate_push & wait_beat[RZF_AXI_DATA_W+1] & ~wdma_flush;
        end
      end

      // Self-test walk of the pair's comparator, which ignores further
      // pulses while it runs
      reg [WALK_W-1:0] walk_count;
      wire walk_live = walk_count != {WALK_W{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          walk_count <= {WALK_W{1'b0}};
        end else if (ls_selftest && !walk_live) begin
          walk_count <= {{(WALK_W - 1) {1'b0}}, 1'b1};
        end else if (walk_count == WALK_LAST) begin
          walk_count <= {WALK_W{1'b0}};
        end else if (walk_live) begin
          walk_count <= walk_count + 1'b1;
        end
      end

      // The fault manager judges the walk from the comparator's level in
      // the window, because our recovery can still be settling when the
      // report of a failed walk comes and would start no new one
      assign ls_mismatch = walk_live ? pair_mismatch : rec_report_q;

      // A drain stays open from its first compared beat until its last one
      // passes, also while its compared beats wait for a slow W channel
      reg drain_open_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          drain_open_q <= 1'b0;
        end else if (wdma_flush) begin
          drain_open_q <= 1'b0;
        end else if (gate_push) begin
          drain_open_q <= ~wait_beat[RZF_AXI_DATA_W+1];
        end
      end

      // Recoveries of one drain. A mismatch counts when a beat was held or
      // a drain is open, so a shadow flip while idle does not, and the count
      // clears when a drain's last beat passes. A walk's mismatches recover
      // a job's drain as usual but do not count. The third counted recovery
      // and every later one is fatal, together with its wr_redrain.
      wire rec_counted = rec_start & (gate_held_q | drain_open_q) & ~walk_live;
      wire [1:0] rec_tries_base = wdma_taken_q ? 2'd0 : rec_tries;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rec_tries   <= 2'd0;
          rec_fatal_q <= 1'b0;
        end else begin
          rec_fatal_q <= rec_counted & ~wdma_flush & (rec_tries_base == 2'd2);
          if (wdma_flush) begin
            rec_tries <= 2'd0;
          end else if (rec_counted & (rec_tries_base != 2'd2)) begin
            rec_tries <= rec_tries_base + 1'b1;
          end else begin
            rec_tries <= rec_tries_base;
          end
        end
      end

      rzf_fifo #(
          .WIDTH(BEAT_FIELDS_W),
          .DEPTH(GATE_DEPTH)
      ) u_gate_fifo (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (gate_push),
          /* verilator lint_off PINCONNECTEMPTY */
          // The count above keeps the queue from filling up.
          .in_ready (),
          /* verilator lint_on PINCONNECTEMPTY */
          .in_data  (wait_beat),
          .out_valid(gate_out_valid),
          .out_ready(addr_ready),
          .out_data (gate_out),
          /* verilator lint_off PINCONNECTEMPTY */
          .count    ()
          /* verilator lint_on PINCONNECTEMPTY */
      );

      assign pair_out_ready = gate_ready_q;
      assign addr_valid = gate_out_valid;
      assign {addr_addr, addr_len, addr_eod, addr_drop, addr_data} = gate_out;
      assign gate_busy = rec_q | rec_discard_q | gate_held_q | (gate_count != {GATE_W{1'b0}});
      assign wr_held = gate_held_q;
      assign wdma_gate_push = gate_push;
      assign wdma_rec_busy = rec_busy;
    end
  endgenerate

  assign wr_drain_taken = wdma_taken_q;

  rzf_wdma_pack u_pack (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (wdma_flush),
      .in_valid (addr_valid),
      .in_ready (addr_ready),
      .in_addr  (addr_addr),
      .in_len   (addr_len),
      .in_eod   (addr_eod),
      .in_drop  (addr_drop),
      .in_data  (addr_data),
      .out_valid(pack_valid),
      .out_ready(pack_ready),
      .out_index(pack_index),
      .out_mask (pack_mask),
      .out_eod  (pack_eod),
      .out_drop (pack_drop),
      .out_data (pack_data),
      .busy     (pack_busy)
  );

  rzf_wdma_buf u_buf (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (wdma_flush),
      .in_valid   (pack_valid),
      .in_ready   (pack_ready),
      .in_index   (pack_index),
      .in_mask    (pack_mask),
      .in_eod     (pack_eod),
      .in_drop    (pack_drop),
      .in_data    (pack_data),
      .bq_valid   (bq_valid),
      .bq_ready   (bq_ready),
      .bq_index   (bq_index),
      .bq_beats_m1(bq_beats_m1),
      .bq_eod     (bq_eod),
      .w_valid    (buf_w_valid),
      .w_ready    (buf_w_ready),
      .w_data     (buf_w_data),
      .w_mask     (buf_w_mask),
      .w_last     (buf_w_last),
      .busy       (buf_busy)
  );

  // AW register and the outstanding count
  reg wdma_aw_valid_q;
  reg [RZF_ADDR_W-1:0] wdma_aw_addr_q;
  reg [BURST_W-1:0] wdma_aw_len_q;
  reg [COUNT_W-1:0] wdma_outstanding;
  reg wdma_w_valid_q;
  reg [RZF_AXI_DATA_W-1:0] wdma_w_data_q;
  reg [RZF_AXI_STRB_W-1:0] wdma_w_strb_q;
  reg wdma_w_last_q;
  reg wdma_bready_q;
  reg wdma_idle_q;
  reg wdma_cpl_done_q;
  reg wdma_cpl_err_q;
  reg wdma_wr_err_q;
  reg [RZF_ADDR_W-1:0] wdma_wr_err_addr_q;
  reg wdma_drain_done_q;

  wire cpl_fire = cpl_valid & wdma_idle_q;
  wire aw_free = ~wdma_aw_valid_q | m_axi_awready;
  wire aw_room = wdma_outstanding < MAX_OUTSTANDING;
  wire b_fire = m_axi_bvalid & wdma_bready_q;
  wire aw_load_burst = bq_valid & aw_free & aw_room & ~cpl_fire;
  wire aw_load = aw_load_burst | cpl_fire;
  wire [RZF_ADDR_W-1:0] bq_addr = {bq_index, {LANE_W{1'b0}}};

  assign bq_ready = aw_load_burst;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdma_aw_valid_q  <= 1'b0;
      wdma_outstanding <= {COUNT_W{1'b0}};
    end else begin
      if (aw_load) begin
        wdma_aw_valid_q <= 1'b1;
      end else if (m_axi_awready) begin
        wdma_aw_valid_q <= 1'b0;
      end
      wdma_outstanding <= wdma_outstanding + {{(COUNT_W - 1) {1'b0}}, aw_load} - {{(COUNT_W - 1) {1'b0}}, b_fire};
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      wdma_aw_addr_q <= cpl_fire ? cpl_addr : bq_addr;
      wdma_aw_len_q  <= cpl_fire ? {BURST_W{1'b0}} : bq_beats_m1;
    end
  end

  // W register. A record's beat goes in directly, because W is empty then.
  wire w_free = ~wdma_w_valid_q | m_axi_wready;
  wire w_load_buf = buf_w_valid & w_free & ~cpl_fire;
  wire [RZF_AXI_STRB_W-1:0] buf_w_strb;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_strobe
      assign buf_w_strb[WORD_BYTES*word+:WORD_BYTES] = {WORD_BYTES{buf_w_mask[word]}};
    end
  endgenerate

  assign buf_w_ready = w_load_buf;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdma_w_valid_q <= 1'b0;
    end else if (cpl_fire | w_load_buf) begin
      wdma_w_valid_q <= 1'b1;
    end else if (m_axi_wready) begin
      wdma_w_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (cpl_fire) begin
      wdma_w_data_q <= cpl_data;
      wdma_w_strb_q <= {RZF_AXI_STRB_W{1'b1}};
      wdma_w_last_q <= 1'b1;
    end else if (w_load_buf) begin
      wdma_w_data_q <= buf_w_data;
      wdma_w_strb_q <= buf_w_strb;
      wdma_w_last_q <= buf_w_last;
    end
  end

  // Responses, matched in order with what each burst was
  wire track_valid;
  wire [TRACK_W-1:0] track_out;
  wire track_cpl = track_out[TRACK_W-1];
  wire track_eod = track_out[TRACK_W-2];
  wire [RZF_ADDR_W-1:0] track_addr = track_out[RZF_ADDR_W-1:0];
  wire b_error = (m_axi_bresp == RESP_SLVERR) | (m_axi_bresp == RESP_DECERR);

  rzf_fifo #(
      .WIDTH(TRACK_W),
      .DEPTH(RZF_AXI_WR_OUTSTANDING)
  ) u_track_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_load),
      /* verilator lint_off PINCONNECTEMPTY */
      // The outstanding limit keeps the tracker from filling.
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  ({cpl_fire, ~cpl_fire & bq_eod, cpl_fire ? cpl_addr : bq_addr}),
      .out_valid(track_valid),
      .out_ready(b_fire),
      .out_data (track_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  wire idle_now = ~gate_busy & ~pack_busy & ~buf_busy & ~wdma_aw_valid_q & ~wdma_w_valid_q &
                  (wdma_outstanding == {COUNT_W{1'b0}}) & ~(nw_valid & nw_ready);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdma_bready_q <= 1'b0;
      wdma_idle_q <= 1'b0;
      wdma_cpl_done_q <= 1'b0;
      wdma_cpl_err_q <= 1'b0;
      wdma_wr_err_q <= 1'b0;
      wdma_wr_err_addr_q <= {RZF_ADDR_W{1'b0}};
      wdma_drain_done_q <= 1'b0;
    end else begin
      wdma_bready_q <= 1'b1;
      wdma_idle_q <= idle_now & ~cpl_fire;
      wdma_cpl_done_q <= b_fire & track_valid & track_cpl;
      wdma_cpl_err_q <= b_fire & track_valid & track_cpl & b_error;
      wdma_wr_err_q <= b_fire & track_valid & ~track_cpl & b_error;
      wdma_drain_done_q <= b_fire & track_valid & track_eod;
      if (b_fire & track_valid & ~track_cpl & b_error) begin
        wdma_wr_err_addr_q <= track_addr;
      end
    end
  end

  assign cpl_ready = wdma_idle_q;
  assign cpl_done = wdma_cpl_done_q;
  assign cpl_err = wdma_cpl_err_q;
  assign wr_err = wdma_wr_err_q;
  assign wr_err_addr = wdma_wr_err_addr_q;
  assign wr_drain_done = wdma_drain_done_q;
  assign wr_idle = wdma_idle_q;

  assign m_axi_awvalid = wdma_aw_valid_q;
  assign m_axi_awid = WRITE_ID;
  assign m_axi_awaddr = wdma_aw_addr_q;
  assign m_axi_awlen = {{(RZF_AXI_LEN_W - BURST_W) {1'b0}}, wdma_aw_len_q};
  assign m_axi_awsize = SIZE_64;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awcache = CACHE_MODIFIABLE;
  assign m_axi_awprot = PROT_DATA;
  assign m_axi_wvalid = wdma_w_valid_q;
  assign m_axi_wdata = wdma_w_data_q;
  assign m_axi_wstrb = wdma_w_strb_q;
  assign m_axi_wlast = wdma_w_last_q;
  assign m_axi_bready = wdma_bready_q;

endmodule
