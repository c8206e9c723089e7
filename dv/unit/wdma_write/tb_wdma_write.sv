// Write DMA against an AXI write slave with latency, backpressure and errors
module tb_wdma_write #(
    parameter int HasSafety = 1
);

  // Layout constants from the Interface chapter
  localparam int BEAT = 64;
  localparam int W_FLAGS = 0;
  localparam int W_O_BASE = 12;
  localparam int W_LSE_BASE = 14;
  localparam int W_O_ROW_STRIDE = 26;
  localparam int W_O_HEAD_STRIDE = 27;
  localparam int W_LSE_HEAD_STRIDE = 28;
  localparam int F_OUT_FP32 = 21;
  localparam int F_LSE = 22;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam longint ADDR_MASK = (64'd1 << 40) - 1;
  localparam longint CPL_REGION = 64'hF0_0000_0000;
  localparam int TIMEOUT = 200000;
  // Longest hold of the stuck shadow input
  localparam int STUCK_CYCLES = 20000;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  // Reset starts high so that its fall reaches the asynchronous resets.
  logic rst_n = 1'b1;

  // Design ports
  logic [1023:0] job_desc = '0;
  logic job_abort = 1'b0;
  logic eng_clear = 1'b0;
  logic flt_fatal = 1'b0;
  logic nw_valid = 1'b0;
  logic nw_ready;
  logic nw_kind = 1'b0;
  logic [15:0] nw_head = '0;
  logic [31:0] nw_row = '0;
  logic [2:0] nw_beat = '0;
  logic nw_last = 1'b0;
  logic nw_eod = 1'b0;
  logic [4:0] nw_rows = '0;
  logic [511:0] nw_data = '0;
  logic nw_drop = 1'b0;
  logic wr_redrain;
  logic wr_drain_taken;
  logic wr_held;
  logic wr_redrain_fatal;
  logic ls_mismatch;
  logic ls_selftest = 1'b0;
  logic ls_inject_cmp = 1'b0;
  logic ls_inject_shadow = 1'b0;
  logic cpl_valid = 1'b0;
  logic cpl_ready;
  logic [39:0] cpl_addr = '0;
  logic [511:0] cpl_data = '0;
  logic cpl_done;
  logic cpl_err;
  logic wr_err;
  logic [39:0] wr_err_addr;
  logic wr_drain_done;
  logic wr_idle;
  logic awvalid;
  logic awready = 1'b0;
  logic [3:0] awid;
  logic [39:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready = 1'b0;
  logic [511:0] wdata;
  logic [63:0] wstrb;
  logic wlast;
  logic bvalid = 1'b0;
  logic bready;
  logic [1:0] bresp = RESP_OKAY;

  rzf_wdma #(
      .RZF_HAS_SAFETY(HasSafety)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_desc        (job_desc),
      .job_abort       (job_abort),
      .eng_clear       (eng_clear),
      .flt_fatal       (flt_fatal),
      .nw_valid        (nw_valid),
      .nw_ready        (nw_ready),
      .nw_kind         (nw_kind),
      .nw_head         (nw_head),
      .nw_row          (nw_row),
      .nw_beat         (nw_beat),
      .nw_last         (nw_last),
      .nw_eod          (nw_eod),
      .nw_rows         (nw_rows),
      .nw_data         (nw_data),
      .nw_drop         (nw_drop),
      .wr_redrain      (wr_redrain),
      .wr_drain_taken  (wr_drain_taken),
      .wr_held         (wr_held),
      .wr_redrain_fatal(wr_redrain_fatal),
      .cpl_valid       (cpl_valid),
      .cpl_ready       (cpl_ready),
      .cpl_addr        (cpl_addr),
      .cpl_data        (cpl_data),
      .cpl_done        (cpl_done),
      .cpl_err         (cpl_err),
      .wr_err          (wr_err),
      .wr_err_addr     (wr_err_addr),
      .wr_drain_done   (wr_drain_done),
      .wr_idle         (wr_idle),
      .ls_mismatch     (ls_mismatch),
      .ls_selftest     (ls_selftest),
      .ls_inject_cmp   (ls_inject_cmp),
      .ls_inject_shadow(ls_inject_shadow),
      .m_axi_awvalid   (awvalid),
      .m_axi_awready   (awready),
      .m_axi_awid      (awid),
      .m_axi_awaddr    (awaddr),
      .m_axi_awlen     (awlen),
      .m_axi_awsize    (awsize),
      .m_axi_awburst   (awburst),
      .m_axi_awcache   (awcache),
      .m_axi_awprot    (awprot),
      .m_axi_wvalid    (wvalid),
      .m_axi_wready    (wready),
      .m_axi_wdata     (wdata),
      .m_axi_wstrb     (wstrb),
      .m_axi_wlast     (wlast),
      .m_axi_bvalid    (bvalid),
      .m_axi_bready    (bready),
      .m_axi_bid       (4'd0),
      .m_axi_bresp     (bresp)
  );

  int checks = 0;
  int errors = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 30) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // AXI write slave: random AW and W backpressure, B latency, SLVERR on a range

  typedef struct {
    longint addr;
    int beats;
  } aw_entry_t;
  typedef struct {
    int due;
    logic [1:0] resp;
    bit record;
  } b_entry_t;

  byte unsigned mem[longint];
  int write_count[longint];
  aw_entry_t aw_queue[$];
  logic [511:0] w_data_queue[$];
  logic [63:0] w_strb_queue[$];
  int w_burst_sizes[$];
  int w_current = 0;
  b_entry_t b_queue[$];
  bit b_presenting = 0;
  int cycle = 0;
  int aw_pct = 100;
  int w_pct = 100;
  int b_min = 1;
  int b_max = 1;
  longint bad_lo = -1;
  longint bad_hi = -1;
  longint expected_err_addrs[$];
  int data_aw_count = 0;
  int data_b_count = 0;
  int record_writes = 0;
  int w_beats_seen = 0;
  int first_w_cycle = -1;
  int last_w_cycle = -1;

  function automatic bit is_record(longint addr);
    return addr >= CPL_REGION;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_data_queue.delete();
      w_strb_queue.delete();
      w_burst_sizes.delete();
      b_queue.delete();
      w_current = 0;
      b_presenting = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      cycle++;

      // Address
      if (awvalid && awready) begin
        aw_entry_t entry;
        entry.addr  = longint'(awaddr);
        entry.beats = int'(awlen) + 1;
        aw_queue.push_back(entry);
        if (is_record(entry.addr)) begin
          check(data_aw_count == data_b_count, $sformatf(
                "record AW with %0d data bursts unanswered", data_aw_count - data_b_count));
        end else begin
          data_aw_count++;
        end
      end

      // Data
      if (wvalid && wready) begin
        w_data_queue.push_back(wdata);
        w_strb_queue.push_back(wstrb);
        w_current++;
        w_beats_seen++;
        if (first_w_cycle < 0) first_w_cycle = cycle;
        last_w_cycle = cycle;
        if (wlast) begin
          w_burst_sizes.push_back(w_current);
          w_current = 0;
        end
      end

      // Match complete bursts with their addresses
      while (aw_queue.size() > 0 && w_burst_sizes.size() > 0) begin
        aw_entry_t entry;
        int beats;
        bit bad;
        b_entry_t response;
        entry = aw_queue.pop_front();
        beats = w_burst_sizes.pop_front();
        check(beats == entry.beats, $sformatf(
              "burst at %h: %0d W beats for awlen+1 %0d", entry.addr, beats, entry.beats));
        bad = 0;
        for (int i = 0; i < beats; i++) begin
          logic [511:0] data;
          logic [63:0] strb;
          longint beat_addr;
          data = w_data_queue.pop_front();
          strb = w_strb_queue.pop_front();
          beat_addr = entry.addr + 64 * i;
          if (beat_addr >= bad_lo && beat_addr < bad_hi) bad = 1;
          for (int j = 0; j < BEAT; j++) begin
            if (strb[j]) begin
              mem[(beat_addr+longint'(j))&ADDR_MASK] = data[8*j+:8];
              write_count[(beat_addr+longint'(j))&ADDR_MASK]++;
            end
          end
        end
        response.due = cycle + $urandom_range(b_max, b_min);
        response.resp = bad ? RESP_SLVERR : RESP_OKAY;
        response.record = is_record(entry.addr);
        if (response.record) record_writes++;
        if (bad && !response.record) expected_err_addrs.push_back(entry.addr);
        b_queue.push_back(response);
      end

      // Response
      if (bvalid && bready) begin
        b_entry_t done;
        done = b_queue.pop_front();
        if (!done.record) data_b_count++;
        b_presenting = 0;
      end
      if (!b_presenting && b_queue.size() > 0 && b_queue[0].due <= cycle) begin
        bvalid <= 1'b1;
        bresp  <= b_queue[0].resp;
        b_presenting = 1;
      end else if (!b_presenting) begin
        bvalid <= 1'b0;
      end

      awready <= ($urandom_range(99) < aw_pct);
      wready  <= ($urandom_range(99) < w_pct);
    end
  end

  // ---------------------------------------------------------------------------
  // Monitors of the design's reports

  longint seen_err_addrs[$];
  int drain_done_count = 0;
  int drain_taken_count = 0;
  int mismatch_count = 0;
  int redrain_count = 0;
  int redrain_fatal_count = 0;
  int fatal_redrains[$];
  int drop_pulses = 0;
  int skipped_beats = 0;
  int cpl_done_count = 0;
  int cpl_err_count = 0;

  // Walk window of the pair's comparator, cycles 1 to 139 after an accepted
  // ls_selftest pulse. The fault manager reads ls_mismatch there as the
  // comparator's level: a report within eight cycles of the pulse and none
  // in cycles 133 to 139 pass the comparator. Outside the window a report
  // counts as a mismatch.
  localparam int WALK_LAST = 139;
  localparam int WATCH_LAST = 8;
  localparam int REPORT_FIRST = 133;
  int walk_step = 0;
  bit walk_in;
  bit walk_seen = 1'b0;
  bit walk_reported = 1'b0;

  assign walk_in = walk_step != 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_step <= 0;
    end else begin
      if (walk_in) begin
        if (ls_mismatch && walk_step <= WATCH_LAST) walk_seen <= 1'b1;
        if (ls_mismatch && walk_step >= REPORT_FIRST) walk_reported <= 1'b1;
        check(ls_mismatch == u_dut.u_addr_pair.ls_mismatch, $sformatf(
              "walk cycle %0d: ls_mismatch %0d, comparator %0d", walk_step, ls_mismatch,
              u_dut.u_addr_pair.ls_mismatch));
      end
      if (ls_selftest && !walk_in && HasSafety != 0) begin
        walk_step <= 1;
        walk_seen <= 1'b0;
        walk_reported <= 1'b0;
      end else if (walk_step == WALK_LAST) begin
        walk_step <= 0;
      end else if (walk_in) begin
        walk_step <= walk_step + 1;
      end
    end
  end

  // Bytes of every drain, to check at its wr_drain_done
  longint drain_addr_list[$];
  int drain_first[$];
  int drain_size[$];
  int drains_sent = 0;

  byte unsigned expected[longint];

  always @(posedge clk) begin
    if (rst_n) begin
      if (wr_err) seen_err_addrs.push_back(longint'(wr_err_addr));
      if (cpl_done) cpl_done_count++;
      if (cpl_err) cpl_err_count++;
      if (wr_drain_taken) drain_taken_count++;
      if (ls_mismatch && !walk_in) mismatch_count++;
      if (wr_redrain) redrain_count++;
      if (wr_redrain_fatal) begin
        redrain_fatal_count++;
        fatal_redrains.push_back(redrain_count);
        check(wr_redrain, "wr_redrain_fatal without its wr_redrain");
      end
      if (nw_drop) drop_pulses++;
      if (wr_drain_done) begin
        if (drain_done_count < drain_first.size()) begin
          automatic int missing = 0;
          for (int i = 0; i < drain_size[drain_done_count]; i++) begin
            automatic longint addr = drain_addr_list[drain_first[drain_done_count]+i];
            if (!mem.exists(addr) || mem[addr] != expected[addr]) missing++;
          end
          check(missing == 0, $sformatf(
                "drain %0d done with %0d bytes missing or wrong", drain_done_count, missing));
        end else begin
          check(0, "wr_drain_done without a drain");
        end
        drain_done_count++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Jobs and drains

  typedef struct {
    int d;
    bit fp32;
    bit lse;
    longint o_base;
    longint o_row_stride;
    longint o_head_stride;
    longint lse_base;
    longint lse_head_stride;
  } config_t;

  typedef struct {
    bit kind;
    int head;
    int row;
    int beat;
    bit last;
    bit eod;
    int rows;
    logic [511:0] data;
  } beat_t;

  beat_t beats[$];
  int gap_pct = 0;
  bit stop_sending = 0;

  function automatic logic [511:0] random_beat();
    logic [511:0] value;
    for (int i = 0; i < 16; i++) value[32*i+:32] = $urandom;
    return value;
  endfunction

  function automatic void set_job(config_t cfg);
    job_desc = '0;
    job_desc[32*W_FLAGS+:8] = 8'(cfg.d);
    job_desc[32*W_FLAGS+F_OUT_FP32] = cfg.fp32;
    job_desc[32*W_FLAGS+F_LSE] = cfg.lse;
    job_desc[32*W_O_BASE+:32] = cfg.o_base[31:0];
    job_desc[32*(W_O_BASE+1)+:8] = cfg.o_base[39:32];
    job_desc[32*W_LSE_BASE+:32] = cfg.lse_base[31:0];
    job_desc[32*(W_LSE_BASE+1)+:8] = cfg.lse_base[39:32];
    job_desc[32*W_O_ROW_STRIDE+:32] = cfg.o_row_stride[31:0];
    job_desc[32*W_O_HEAD_STRIDE+:32] = cfg.o_head_stride[31:0];
    job_desc[32*W_LSE_HEAD_STRIDE+:32] = cfg.lse_head_stride[31:0];
  endfunction

  // One drain: rows row_pos .. row_pos + rows - 1 of head h, then the
  // log-sum-exp group when enabled. The expected image follows the layout of
  // the Interface chapter.
  function automatic void add_drain(config_t cfg, int head, int row_pos, int rows);
    int row_bytes = cfg.d * (cfg.fp32 ? 4 : 2);
    int row_beats = (row_bytes + BEAT - 1) / BEAT;
    drain_first.push_back(drain_addr_list.size());
    for (int r = 0; r < rows; r++) begin
      longint row_addr = cfg.o_base + longint'(head) * cfg.o_head_stride + longint'(row_pos) * cfg.o_row_stride + longint'(r) * cfg.o_row_stride;
      for (int b = 0; b < row_beats; b++) begin
        beat_t beat;
        beat.kind = 0;
        beat.head = head;
        beat.row  = row_pos + r;
        beat.beat = b;
        beat.last = (b == row_beats - 1);
        beat.eod  = beat.last && (r == rows - 1) && !cfg.lse;
        beat.rows = $urandom_range(31);
        beat.data = random_beat();
        for (int j = 0; j < BEAT; j++) begin
          if (BEAT * b + j < row_bytes) begin
            longint addr = (row_addr + longint'(BEAT * b) + longint'(j)) & ADDR_MASK;
            expected[addr] = beat.data[8*j+:8];
            drain_addr_list.push_back(addr);
          end
        end
        beats.push_back(beat);
      end
    end
    if (cfg.lse) begin
      beat_t beat;
      longint lse_addr = cfg.lse_base + longint'(head) * cfg.lse_head_stride + longint'(4 * row_pos);
      beat.kind = 1;
      beat.head = head;
      beat.row  = row_pos;
      beat.beat = 0;
      beat.last = 1;
      beat.eod  = 1;
      beat.rows = rows;
      beat.data = random_beat();
      for (int j = 0; j < 4 * rows; j++) begin
        longint addr = (lse_addr + longint'(j)) & ADDR_MASK;
        expected[addr] = beat.data[8*j+:8];
        drain_addr_list.push_back(addr);
      end
      beats.push_back(beat);
    end
    drain_size.push_back(drain_addr_list.size() - drain_first[drain_first.size()-1]);
  endfunction

  // Drive the queued beats; a ready seen at the falling edge means the
  // transfer happens at the next rising edge.
  // With drop_after set, the beats of the drain in progress after that many
  // beats are dropped and sent again from the drain's first beat.
  // On wr_redrain the driver acts as the normalizer pair: it stops, waits
  // until the write DMA holds no uncompared beat, pulses nw_drop and sends
  // again every drain whose last beat wr_drain_taken has not yet reported.
  task automatic send_beats(int abort_after, int drop_after = -1);
    int sent = 0;
    int redrains_handled = redrain_count;
    int taken_handled = drain_taken_count;
    beat_t drain_sent[$];
    beat_t untaken[$];
    int untaken_sizes[$];
    @(negedge clk);
    while (beats.size() > 0 || redrains_handled != redrain_count) begin
      beat_t beat;
      while (taken_handled != drain_taken_count && untaken_sizes.size() > 0) begin
        int size = untaken_sizes.pop_front();
        repeat (size) void'(untaken.pop_front());
        taken_handled++;
      end
      if (redrains_handled != redrain_count) begin
        nw_valid = 1'b0;
        @(negedge clk);
        while (wr_held) @(negedge clk);
        while (taken_handled != drain_taken_count && untaken_sizes.size() > 0) begin
          int size = untaken_sizes.pop_front();
          repeat (size) void'(untaken.pop_front());
          taken_handled++;
        end
        redrains_handled = redrain_count;
        nw_drop = 1'b1;
        @(negedge clk);
        nw_drop = 1'b0;
        drains_sent -= untaken_sizes.size();
        $display("wr_redrain: %0d beats sent again, %0d of them in %0d whole drains",
                 untaken.size(), untaken.size() - drain_sent.size(), untaken_sizes.size());
        for (int i = untaken.size() - 1; i >= 0; i--) beats.push_front(untaken[i]);
        untaken.delete();
        untaken_sizes.delete();
        drain_sent.delete();
        continue;
      end
      if (stop_sending || (abort_after >= 0 && sent == abort_after)) begin
        nw_valid = 1'b0;
        beats.delete();
        return;
      end
      if (drop_after >= 0 && sent == drop_after) begin
        nw_valid = 1'b0;
        nw_drop  = 1'b1;
        @(negedge clk);
        nw_drop = 1'b0;
        for (int i = drain_sent.size() - 1; i >= 0; i--) beats.push_front(drain_sent[i]);
        repeat (drain_sent.size()) void'(untaken.pop_back());
        drops_sent++;
        $display("drop after %0d beats, %0d of them in the drain", sent, drain_sent.size());
        drain_sent.delete();
        drop_after = -1;
      end
      while ($urandom_range(
          99
      ) < gap_pct) begin
        nw_valid = 1'b0;
        @(negedge clk);
      end
      beat = beats.pop_front();
      nw_valid = 1'b1;
      nw_kind = beat.kind;
      nw_head = 16'(beat.head);
      nw_row = 32'(beat.row);
      nw_beat = 3'(beat.beat);
      nw_last = beat.last;
      nw_eod = beat.eod;
      nw_rows = 5'(beat.rows);
      nw_data = beat.data;
      while (!nw_ready && !stop_sending) @(negedge clk);
      if (stop_sending) continue;
      @(negedge clk);
      sent++;
      drain_sent.push_back(beat);
      untaken.push_back(beat);
      if (beat.eod) begin
        drains_sent++;
        untaken_sizes.push_back(drain_sent.size());
        drain_sent.delete();
      end
      if (beats.size() == 0) begin
        // A redrain may still come while the last beats are compared
        nw_valid = 1'b0;
        @(negedge clk);
        while (wr_held) @(negedge clk);
        repeat (2) @(negedge clk);
      end
    end
    nw_valid = 1'b0;
  endtask

  task automatic wait_idle(string what);
    int waited = 0;
    @(negedge clk);
    while (!(wr_idle && b_queue.size() == 0 && !bvalid) && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(waited < TIMEOUT, $sformatf("%s: write DMA never went idle", what));
  endtask

  // Completion record, offered only when the write DMA is idle, as the job
  // queue does
  task automatic send_record(longint addr);
    int done_before = cpl_done_count;
    int waited = 0;
    wait_idle("before the record");
    cpl_valid = 1'b1;
    cpl_addr  = addr[39:0];
    cpl_data  = random_beat();
    for (int j = 0; j < BEAT; j++) expected[(addr+longint'(j))&ADDR_MASK] = cpl_data[8*j+:8];
    while (!cpl_ready) @(negedge clk);
    @(negedge clk);
    cpl_valid = 1'b0;
    while (cpl_done_count == done_before && waited < TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(cpl_done_count == done_before + 1, "no cpl_done for the record");
  endtask

  // Memory against the expected image: every expected byte written with its
  // value, and nothing else written
  function automatic void compare_memory(string what, bit subset_only = 0);
    int wrong = 0;
    int missing = 0;
    int stray = 0;
    foreach (expected[addr]) begin
      if (!mem.exists(addr)) missing++;
      else if (mem[addr] != expected[addr]) wrong++;
    end
    foreach (mem[addr]) begin
      if (!expected.exists(addr)) stray++;
      else if (subset_only && mem[addr] != expected[addr]) wrong++;
    end
    check(wrong == 0, $sformatf("%s: %0d bytes with wrong values", what, wrong));
    check(stray == 0, $sformatf("%s: %0d bytes written outside the image", what, stray));
    if (!subset_only)
      check(missing == 0, $sformatf("%s: %0d expected bytes not written", what, missing));
    $display("%s: %0d bytes expected, %0d written", what, expected.size(), mem.size());
  endfunction

  // Every byte of the image written exactly once
  function automatic void check_once(string what);
    int twice = 0;
    foreach (expected[addr]) if (write_count.exists(addr) && write_count[addr] != 1) twice++;
    check(twice == 0, $sformatf("%s: %0d bytes written more than once", what, twice));
  endfunction

  function automatic void reset_images();
    mem.delete();
    write_count.delete();
    expected.delete();
    drain_addr_list.delete();
    drain_first.delete();
    drain_size.delete();
    drain_done_count = 0;
    drains_sent = 0;
    expected_err_addrs.delete();
    seen_err_addrs.delete();
  endfunction

  function automatic config_t make_config(int d, bit fp32, bit lse, longint o_base, longint o_row,
                                          longint o_head, longint lse_base, longint lse_head);
    config_t cfg;
    cfg.d = d;
    cfg.fp32 = fp32;
    cfg.lse = lse;
    cfg.o_base = o_base;
    cfg.o_row_stride = o_row;
    cfg.o_head_stride = o_head;
    cfg.lse_base = lse_base;
    cfg.lse_head_stride = lse_head;
    return cfg;
  endfunction

  // ---------------------------------------------------------------------------
  // Scenarios: a plan built up front and run by one loop, so that Verilator
  // expands every task once

  typedef enum int {
    PLAIN,
    ABORT,
    RESET,
    THROUGHPUT,
    DROP,
    DROP_ONCE,
    FAULT_CMP,
    FAULT_SHADOW,
    FAULT_SHADOW_GAP,
    FAULT_TRIPLE,
    FAULT_STUCK,
    FAULT_WALK,
    FAULT_WALK_FAIL,
    FATAL
  } mode_t;

  typedef struct {
    string name;
    mode_t mode;
    config_t cfg;
    int first_drain;
    int drain_count;
    int aw_pct;
    int w_pct;
    int b_min;
    int b_max;
    int gap_pct;
    longint bad_lo;
    longint bad_hi;
    int drop_drain;
  } scenario_t;

  typedef struct {
    int head;
    int row_pos;
    int rows;
  } drain_plan_t;

  scenario_t scenarios[$];
  drain_plan_t plan[$];
  int plan_aw_pct = 100;
  int plan_w_pct = 100;
  int plan_b_min = 1;
  int plan_b_max = 1;
  int plan_gap_pct = 0;
  longint plan_bad_lo = -1;
  longint plan_bad_hi = -1;
  int expected_cpl_errs = 0;
  int plan_drop_drain = -1;
  int drops_sent = 0;

  function automatic void plan_drain(int head, int row_pos, int rows);
    drain_plan_t entry;
    entry.head = head;
    entry.row_pos = row_pos;
    entry.rows = rows;
    plan.push_back(entry);
  endfunction

  // Adds a scenario holding the drains planned since first_drain
  function automatic void plan_scenario(string name, mode_t mode, config_t cfg, int first_drain);
    scenario_t entry;
    entry.name = name;
    entry.mode = mode;
    entry.cfg = cfg;
    entry.first_drain = first_drain;
    entry.drain_count = plan.size() - first_drain;
    entry.aw_pct = plan_aw_pct;
    entry.w_pct = plan_w_pct;
    entry.b_min = plan_b_min;
    entry.b_max = plan_b_max;
    entry.gap_pct = plan_gap_pct;
    entry.bad_lo = plan_bad_lo;
    entry.bad_hi = plan_bad_hi;
    entry.drop_drain = plan_drop_drain;
    scenarios.push_back(entry);
  endfunction

  // Random layout: rows of 16-byte aligned stride at least one row, heads
  // apart, the log-sum-exp vectors in their own region; every 16-row group
  // of every head drained once, in random order
  function automatic void plan_random(string name, mode_t mode, int heads, int rows_per_head);
    config_t cfg;
    int row_bytes;
    int order[$];
    int first_drain = plan.size();
    cfg.d = 32 + 16 * $urandom_range(6);
    cfg.fp32 = 1'($urandom_range(1));
    cfg.lse = 1'($urandom_range(1));
    row_bytes = cfg.d * (cfg.fp32 ? 4 : 2);
    cfg.o_row_stride = longint'(row_bytes) + longint'(16 * $urandom_range(3) * $urandom_range(1));
    if ($urandom_range(3) == 0) begin
      // Interleaved heads
      cfg.o_head_stride = cfg.o_row_stride;
      cfg.o_row_stride  = cfg.o_row_stride * heads;
    end else begin
      cfg.o_head_stride = cfg.o_row_stride * rows_per_head + 16 * $urandom_range(8);
    end
    cfg.o_base = 64'h0_1000_0000 + 4096 * $urandom_range(64) + 16 * $urandom_range(255);
    cfg.lse_base = 64'h0_8000_0000 + 4 * $urandom_range(4095);
    cfg.lse_head_stride = 4 * rows_per_head + 4 * $urandom_range(40);
    for (int h = 0; h < heads; h++) begin
      for (int g = 0; g < (rows_per_head + 15) / 16; g++) order.push_back(h * 1000 + g);
    end
    order.shuffle();
    foreach (order[i]) begin
      int group = order[i] % 1000;
      int rows = rows_per_head - 16 * group;
      plan_drain(order[i] / 1000, 16 * group, rows > 16 ? 16 : rows);
    end
    plan_scenario(name, mode, cfg, first_drain);
  endfunction

  // Throughput figures of the last THROUGHPUT scenario
  int stalls = 0;
  int accepted = 0;
  int start_cycle = -1;

  // Runs next to the beat driver: a reset in mid-traffic, or the input count
  int faults_placed = 0;
  int stuck_reports = 0;
  int stuck_fatal_at = 0;

  // The shadow copy is ready for a beat in this cycle
  logic shadow_ready;

  // Beats of a drain presented again that the buffer skips, because closed
  // bursts already hold them
  always @(posedge clk) begin
    if (rst_n && u_dut.u_buf.skip_do) skipped_beats++;
  end

  generate
    if (HasSafety != 0) begin : g_shadow_probe
      assign shadow_ready = u_dut.u_addr_pair.g_pair.sh_nw_ready;
    end else begin : g_no_shadow
      assign shadow_ready = 1'b0;
    end
  endgenerate

  // The comparator's failure flag held set, as after a failed walk step
  generate
    if (HasSafety != 0) begin : g_walk_fail
      task automatic set(bit fail);
        if (fail) force u_dut.u_addr_pair.g_pair.u_cmp.st_fail = 1'b1;
        else release u_dut.u_addr_pair.g_pair.u_cmp.st_fail;
      endtask
    end else begin : g_walk_fail
      task automatic set(bit fail);
      endtask
    end
  endgenerate

  task automatic disturb(mode_t mode);
    if (mode == FAULT_TRIPLE || mode == FAULT_WALK) begin
      // One comparator flip with a 64-beat burst half sent, then one more a
      // few cycles into each of the next two presentations of the same drain.
      // With FAULT_WALK the first is the comparator's self-test walk, which
      // recovers but does not count, so nothing is fatal.
      int waited = 0;
      @(negedge clk);
      while (!(w_current == 32 && beats.size() > 0) && waited < TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      check(waited < TIMEOUT, "no 64-beat burst half sent for the first fault");
      for (int attempt = 0; attempt < 3; attempt++) begin
        if (attempt > 0 && HasSafety != 0) begin
          int drops = drop_pulses;
          waited = 0;
          while (drop_pulses == drops && waited < TIMEOUT) begin
            @(negedge clk);
            waited++;
          end
          check(waited < TIMEOUT, "no nw_drop after a fault");
          repeat (6) @(negedge clk);
          // The flips after a walk come once its window has ended
          while (walk_in) @(negedge clk);
        end
        $display("fault %s, attempt %0d, %0d beats still to send",
                 mode == FAULT_WALK && attempt == 0 ? "walk" : "cmp", attempt + 1, beats.size());
        if (mode == FAULT_WALK && attempt == 0) ls_selftest = 1'b1;
        else ls_inject_cmp = 1'b1;
        @(negedge clk);
        ls_selftest   = 1'b0;
        ls_inject_cmp = 1'b0;
      end
      faults_placed += mode == FAULT_WALK ? 2 : 3;
    end else if (mode == FAULT_WALK_FAIL) begin
      // A comparator that fails its walk, pulsed with a 64-beat burst half
      // sent, and a comparator flip in the two cycles before its report, so
      // that the report follows a mismatch without a low cycle
      int waited = 0;
      @(negedge clk);
      while (!(w_current == 32 && beats.size() > 0) && waited < TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      check(waited < TIMEOUT, "no 64-beat burst half sent for the failing walk");
      $display("failing walk, %0d beats still to send", beats.size());
      ls_selftest = 1'b1;
      @(negedge clk);
      ls_selftest = 1'b0;
      if (HasSafety != 0) g_walk_fail.set(1'b1);
      repeat (REPORT_FIRST - 5) @(negedge clk);
      ls_inject_cmp = 1'b1;
      repeat (2) @(negedge clk);
      ls_inject_cmp = 1'b0;
      while (walk_in) @(negedge clk);
      if (HasSafety != 0) g_walk_fail.set(1'b0);
    end else if (mode == FAULT_STUCK) begin
      // The shadow's nw_valid held inverted from the middle of a 64-beat
      // burst until the first wr_redrain_fatal, or for STUCK_CYCLES
      int waited = 0;
      int mismatches = mismatch_count;
      int redrains = redrain_count;
      int fatals = fatal_redrains.size();
      @(negedge clk);
      while (!(w_current == 32 && beats.size() > 0) && waited < TIMEOUT) begin
        @(negedge clk);
        waited++;
      end
      check(waited < TIMEOUT, "no 64-beat burst half sent for the stuck fault");
      $display("fault stuck shadow, %0d beats still to send", beats.size());
      ls_inject_shadow = 1'b1;
      waited = 0;
      while (fatal_redrains.size() == fatals && waited < STUCK_CYCLES) begin
        @(negedge clk);
        waited++;
      end
      ls_inject_shadow = 1'b0;
      if (HasSafety != 0) begin
        stuck_fatal_at = fatal_redrains.size() > fatals ? fatal_redrains[fatals] - redrains : 0;
        check(stuck_fatal_at == 3, $sformatf(
              "stuck shadow: wr_redrain_fatal with wr_redrain %0d, expected 3 (%0d reports in %0d cycles)",
              stuck_fatal_at, mismatch_count - mismatches, waited));
      end
      // Reports still in flight at the release belong to the fault
      repeat (16) @(negedge clk);
      stuck_reports += mismatch_count - mismatches;
      $display("fault stuck shadow: fatal with wr_redrain %0d, %0d reports", stuck_fatal_at,
               mismatch_count - mismatches);
    end else if (mode == FAULT_CMP || mode == FAULT_SHADOW || mode == FAULT_SHADOW_GAP) begin
      // Half of a 64-beat burst on W, with beats still to come from the
      // normalizer. A gap fault lands in the second half, in a cycle in
      // which the shadow is not ready and so does not read nw_valid.
      int waited = 0;
      @(negedge clk);
      while (!(mode == FAULT_SHADOW_GAP ? w_current >= 32 && !shadow_ready : w_current == 32) ||
             beats.size() == 0) begin
        if (waited >= TIMEOUT) break;
        @(negedge clk);
        waited++;
      end
      check(waited < TIMEOUT, "no 64-beat burst half sent for the fault");
      $display("fault %s with %0d beats still to send", mode == FAULT_CMP ? "cmp" : "shadow",
               beats.size());
      if (mode == FAULT_CMP) ls_inject_cmp = 1'b1;
      else ls_inject_shadow = 1'b1;
      @(negedge clk);
      ls_inject_cmp = 1'b0;
      ls_inject_shadow = 1'b0;
      faults_placed++;
    end else if (mode == RESET) begin
      repeat (40 + $urandom_range(40)) @(negedge clk);
      stop_sending = 1;
      rst_n = 1'b0;
    end else if (mode == THROUGHPUT) begin
      stalls = 0;
      accepted = 0;
      start_cycle = -1;
      @(negedge clk);
      while (beats.size() > 0 || nw_valid) begin
        if (nw_valid && !nw_ready) stalls++;
        if (nw_valid && nw_ready) begin
          if (start_cycle < 0) start_cycle = cycle;
          accepted++;
        end
        @(negedge clk);
      end
    end
  endtask

  task automatic run_scenario(scenario_t sc);
    string what = sc.name;
    int drop_after = -1;
    int mismatches_before = mismatch_count;
    int redrains_before = redrain_count;
    int fatals_before = redrain_fatal_count;
    aw_pct  = sc.aw_pct;
    w_pct   = sc.w_pct;
    b_min   = sc.b_min;
    b_max   = sc.b_max;
    gap_pct = sc.gap_pct;
    bad_lo  = sc.bad_lo;
    bad_hi  = sc.bad_hi;
    if (bad_lo == CPL_REGION) expected_cpl_errs++;
    $display("%s: d=%0d fp32=%0d lse=%0d base=%h row=%0d head=%0d, %0d drains", what, sc.cfg.d,
             sc.cfg.fp32, sc.cfg.lse, sc.cfg.o_base, sc.cfg.o_row_stride, sc.cfg.o_head_stride,
             sc.drain_count);
    set_job(sc.cfg);
    for (int i = sc.first_drain; i < sc.first_drain + sc.drain_count; i++) begin
      int first_beat = beats.size();
      add_drain(sc.cfg, plan[i].head, plan[i].row_pos, plan[i].rows);
      // The drop falls anywhere in the chosen drain before its last beat
      if (i - sc.first_drain == sc.drop_drain)
        drop_after = first_beat + $urandom_range(beats.size() - first_beat - 1);
    end
    w_beats_seen  = 0;
    first_w_cycle = -1;
    stop_sending  = 0;
    fork
      send_beats(sc.mode == ABORT || sc.mode == FATAL ? $urandom_range(beats.size() - 1) : -1,
                 drop_after);
      disturb(sc.mode);
    join
    stop_sending = 0;

    if (sc.mode == ABORT) begin
      // What was written must belong to the image, and the design goes idle
      job_abort = 1'b1;
      wait_idle(what);
      repeat ($urandom_range(5)) @(negedge clk);
      job_abort = 1'b0;
      compare_memory(what, 1);
    end else if (sc.mode == FATAL) begin
      // As the job queue ends a job after a fatal fault: no eng_clear before
      // the record, so the beat the normalizer still offers must wait for the
      // engine reset, and no data burst may follow the record
      int bursts_before;
      flt_fatal = 1'b1;
      @(negedge clk);
      job_abort = 1'b1;
      wait_idle(what);
      job_abort = 1'b0;
      bursts_before = data_aw_count;
      nw_valid = 1'b1;
      nw_eod = 1'b0;
      nw_data = random_beat();
      send_record(CPL_REGION + 64 * ($urandom_range(1000)));
      repeat (100) begin
        check(!nw_ready, $sformatf("%s: nw_ready while fatal", what));
        @(negedge clk);
      end
      check(data_aw_count == bursts_before, $sformatf(
            "%s: %0d data bursts after the record", what, data_aw_count - bursts_before));
      eng_clear = 1'b1;
      @(negedge clk);
      eng_clear = 1'b0;
      flt_fatal = 1'b0;
      nw_valid  = 1'b0;
      repeat (4) @(negedge clk);
      check(data_aw_count == bursts_before, $sformatf(
            "%s: %0d data bursts after the engine reset", what, data_aw_count - bursts_before));
      data_aw_count = 0;
      data_b_count  = 0;
      compare_memory(what, 1);
    end else if (sc.mode == RESET) begin
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      repeat (2) @(negedge clk);
      data_aw_count = 0;
      data_b_count  = 0;
    end else begin
      if (sc.mode == THROUGHPUT) begin
        // The last W beat may trail the input by one buffered burst of 64
        // beats and the pipeline latency.
        wait_idle(what);
        $display(
            "%s: %0d beats in with %0d stall cycles; %0d W beats, the last %0d cycles after the first input",
            what, accepted, stalls, w_beats_seen, last_w_cycle - start_cycle);
        check(stalls * 20 <= accepted, $sformatf(
              "input stalled %0d cycles for %0d beats", stalls, accepted));
        check(last_w_cycle - start_cycle <= accepted + 64 + 32, $sformatf(
              "last W beat %0d cycles after the first input beat", last_w_cycle - start_cycle));
      end
      send_record(CPL_REGION + 64 * ($urandom_range(1000)));
      compare_memory(what, 0);
      if (sc.mode == DROP_ONCE || sc.mode == DROP || sc.mode == FAULT_CMP ||
          sc.mode == FAULT_SHADOW || sc.mode == FAULT_SHADOW_GAP || sc.mode == FAULT_TRIPLE ||
          sc.mode == FAULT_STUCK || sc.mode == FAULT_WALK || sc.mode == FAULT_WALK_FAIL)
        check_once(what);
      if (HasSafety != 0 && sc.mode == FAULT_WALK) begin
        check(walk_seen && !walk_reported, $sformatf(
              "%s: walk window with report %0d in the first %0d cycles and %0d in cycles %0d to %0d",
              what, walk_seen, WATCH_LAST, walk_reported, REPORT_FIRST, WALK_LAST));
        check(mismatch_count == mismatches_before + 2, $sformatf(
              "%s: %0d ls_mismatch outside the walk for two faults", what,
              mismatch_count - mismatches_before));
        check(redrain_count == redrains_before + 3, $sformatf(
              "%s: %0d wr_redrain for a walk and two faults", what, redrain_count - redrains_before));
      end else if (HasSafety != 0 && sc.mode == FAULT_WALK_FAIL) begin
        check(walk_seen && walk_reported, $sformatf(
              "%s: failing walk window with report %0d in the first %0d cycles and %0d in cycles %0d to %0d",
              what, walk_seen, WATCH_LAST, walk_reported, REPORT_FIRST, WALK_LAST));
        check(mismatch_count == mismatches_before, $sformatf(
              "%s: %0d ls_mismatch outside the walk", what, mismatch_count - mismatches_before));
        check(redrain_count > redrains_before, $sformatf("%s: no wr_redrain for the walk", what));
      end else if (HasSafety != 0 && sc.mode == FAULT_TRIPLE) begin
        check(mismatch_count == mismatches_before + 3, $sformatf(
              "%s: %0d ls_mismatch for three faults", what, mismatch_count - mismatches_before));
        check(redrain_count == redrains_before + 3, $sformatf(
              "%s: %0d wr_redrain for three faults", what, redrain_count - redrains_before));
        check(redrain_fatal_count == fatals_before + 1, $sformatf(
              "%s: %0d wr_redrain_fatal for three faults on one drain", what,
              redrain_fatal_count - fatals_before));
      end else if (HasSafety != 0 && sc.mode == FAULT_STUCK) begin
        check(redrain_count == redrains_before + mismatch_count - mismatches_before, $sformatf(
              "%s: %0d wr_redrain for %0d ls_mismatch", what, redrain_count - redrains_before,
              mismatch_count - mismatches_before));
        check(redrain_fatal_count >= fatals_before + 1, $sformatf(
              "%s: no wr_redrain_fatal", what));
      end else if (HasSafety != 0 && (sc.mode == FAULT_CMP || sc.mode == FAULT_SHADOW ||
                                      sc.mode == FAULT_SHADOW_GAP)) begin
        check(mismatch_count == mismatches_before + 1, $sformatf(
              "%s: %0d ls_mismatch for one fault", what, mismatch_count - mismatches_before));
        check(redrain_count == redrains_before + 1, $sformatf(
              "%s: %0d wr_redrain for one fault", what, redrain_count - redrains_before));
      end else begin
        check(mismatch_count == mismatches_before, $sformatf(
              "%s: %0d ls_mismatch without a fault", what, mismatch_count - mismatches_before));
        check(redrain_count == redrains_before, $sformatf(
              "%s: %0d wr_redrain without a fault", what, redrain_count - redrains_before));
      end
      if (sc.mode != FAULT_TRIPLE && (sc.mode != FAULT_STUCK || HasSafety == 0)) begin
        check(redrain_fatal_count == fatals_before, $sformatf(
              "%s: %0d wr_redrain_fatal", what, redrain_fatal_count - fatals_before));
      end
      check(drain_done_count == drains_sent, $sformatf(
            "%s: %0d wr_drain_done for %0d drains", what, drain_done_count, drains_sent));
      check(seen_err_addrs.size() == expected_err_addrs.size(), $sformatf(
            "%s: %0d wr_err for %0d failing bursts",
            what,
            seen_err_addrs.size(),
            expected_err_addrs.size()
            ));
      for (int i = 0; i < seen_err_addrs.size() && i < expected_err_addrs.size(); i++) begin
        check(seen_err_addrs[i] == expected_err_addrs[i], $sformatf(
              "%s: wr_err address %h, burst %h", what, seen_err_addrs[i], expected_err_addrs[i]));
      end
    end
    beats.delete();
    reset_images();
  endtask

  // ---------------------------------------------------------------------------

  initial begin
    config_t cfg;
    int first;

    // Head-major BF16, d = 64, 64-byte aligned, with log-sum-exp
    first = plan.size();
    plan_drain(0, 0, 16);
    plan_drain(1, 16, 16);
    plan_drain(0, 16, 16);
    plan_scenario("bf16 d=64 head-major", PLAIN, make_config(
                  64, 0, 1, 64'h01_0000_0000, 128, 128 * 32, 64'h02_0000_0000, 128), first);

    // BF16, d = 48 (rows end half way into a beat), rows start 16 bytes in
    first = plan.size();
    plan_drain(0, 0, 16);
    plan_drain(1, 0, 5);
    plan_scenario("bf16 d=48 offset 16", PLAIN, make_config(
                  48, 0, 1, 64'h01_0000_0010, 96, 96 * 16, 64'h02_0000_000C, 68), first);

    // FP32, d = 32, heads interleaved (row stride = heads * row)
    first = plan.size();
    for (int h = 0; h < 4; h++) plan_drain(h, 0, 16);
    plan_scenario("fp32 d=32 interleaved heads", PLAIN, make_config(
                  32, 1, 0, 64'h01_0000_0030, 4 * 128, 128, 0, 0), first);

    // Bursts crossing 4 KiB pages: d = 128 rows from 96 bytes below a page end
    first = plan.size();
    plan_drain(0, 0, 16);
    plan_drain(0, 16, 16);
    plan_drain(1, 48, 16);
    plan_scenario("4 KiB crossing", PLAIN, make_config(
                  128, 0, 0, 64'h01_0000_0FA0, 256, 256 * 64, 0, 0), first);

    // Log-sum-exp groups with partial rows at 4-byte starts
    first = plan.size();
    plan_drain(0, 0, 3);
    plan_drain(0, 16, 16);
    plan_drain(1, 32, 7);
    plan_drain(2, 0, 1);
    plan_scenario("log-sum-exp groups", PLAIN, make_config(
                  32, 0, 1, 64'h01_0000_0000, 64, 64 * 64, 64'h02_0000_0FF4, 4 * 40), first);

    // Random layouts with backpressure on every channel
    plan_aw_pct  = 60;
    plan_w_pct   = 70;
    plan_b_min   = 1;
    plan_b_max   = 40;
    plan_gap_pct = 20;
    for (int i = 0; i < 12; i++) begin
      plan_random($sformatf("random %0d", i), PLAIN, 1 + $urandom_range(3), 1 + $urandom_range(47));
    end

    // Error responses: every burst touching one range answers SLVERR and the
    // write DMA keeps draining; then an error on a record
    plan_bad_lo = 64'h01_0000_0400;
    plan_bad_hi = 64'h01_0000_0C00;
    first = plan.size();
    for (int g = 0; g < 4; g++) plan_drain(0, 16 * g, 16);
    plan_scenario("SLVERR", PLAIN, make_config(
                  64, 0, 1, 64'h01_0000_0000, 128, 128 * 64, 64'h01_0040_0000, 256), first);
    plan_bad_lo = CPL_REGION;
    plan_bad_hi = CPL_REGION + 64'h10_0000;
    first = plan.size();
    plan_drain(0, 0, 16);
    plan_scenario("record SLVERR", PLAIN, make_config(32, 0, 0, 64'h01_0000_0000, 64, 64 * 16, 0, 0
                  ), first);
    plan_bad_lo = -1;
    plan_bad_hi = -1;

    // Abort in mid-drain, each followed by a clean job; a reset in
    // mid-traffic, followed by a clean job
    for (int i = 0; i < 4; i++) begin
      plan_random($sformatf("abort %0d", i), ABORT, 2, 32);
      plan_random($sformatf("after abort %0d", i), PLAIN, 2, 20);
    end
    plan_random("reset in mid-traffic", RESET, 2, 32);
    plan_random("after reset", PLAIN, 2, 32);

    // Drops in mid-drain, the drain then sent again from its first beat. With
    // 2 KiB drains at page starts the dropped beats are all in the open burst,
    // so every byte is written once; in the other layouts closed bursts of the
    // drain stay and are written twice with the same bytes. The bus is slow,
    // so earlier drains are still queued when the drop comes.
    plan_aw_pct  = 30;
    plan_w_pct   = 60;
    plan_b_min   = 1;
    plan_b_max   = 60;
    plan_gap_pct = 0;
    for (int i = 0; i < 4; i++) begin
      plan_drop_drain = 1 + i % 2;
      first = plan.size();
      for (int g = 0; g < 4; g++) plan_drain(g % 2, 16 * (g / 2), 16);
      plan_scenario($sformatf("drop in open burst %0d", i), DROP_ONCE, make_config(
                    64, 0, 0, 64'h01_0000_0000, 128, 128 * 32, 0, 0), first);
    end
    for (int i = 0; i < 4; i++) begin
      plan_drop_drain = i % 3;
      first = plan.size();
      plan_drain(0, 0, 16);
      plan_drain(0, 16, 16);
      plan_drain(1, 48, 16);
      plan_scenario($sformatf("drop across pages %0d", i), DROP, make_config(
                    128, 0, 1, 64'h01_0000_0FA0, 256, 256 * 64, 64'h02_0000_0FF4, 4 * 80), first);
    end
    plan_gap_pct = 20;
    for (int i = 0; i < 4; i++) begin
      plan_drop_drain = $urandom_range(1);
      plan_random($sformatf("drop random %0d", i), DROP, 1 + $urandom_range(2), 17 + $urandom_range(
                  30));
    end
    plan_drop_drain = -1;

    // Pair faults while a 64-beat burst is half sent: page-aligned drains of
    // 4 KiB, so each drain is one full burst. Every row must end at its own
    // address and every drain complete once.
    plan_aw_pct = 80;
    plan_w_pct = 70;
    plan_b_min = 1;
    plan_b_max = 30;
    plan_gap_pct = 10;
    for (int i = 0; i < 6; i++) begin
      mode_t fault_mode;
      fault_mode = i >= 4 ? FAULT_SHADOW_GAP : i % 2 == 0 ? FAULT_CMP : FAULT_SHADOW;
      first = plan.size();
      for (int h = 0; h < 6; h++) plan_drain(h, 0, 16);
      plan_scenario($sformatf("fault %s %0d", i >= 4 ? "shadow gap" : i % 2 == 0 ? "cmp" : "shadow",
                              i >= 4 ? i - 4 : i / 2), fault_mode, make_config(
                    128, 0, 0, 64'h04_0000_0000, 256, 256 * 16, 0, 0), first);
    end

    // The same faults on FP32 drains of 8 KiB at page starts, two 64-beat
    // bursts each, so the drain presented again has a closed burst whose
    // beats the buffer must skip
    for (int i = 0; i < 4; i++) begin
      mode_t fault_mode;
      fault_mode = i % 2 == 0 ? FAULT_CMP : FAULT_SHADOW;
      first = plan.size();
      for (int h = 0; h < 4; h++) plan_drain(h, 0, 16);
      plan_scenario($sformatf("two-burst fault %s %0d", i % 2 == 0 ? "cmp" : "shadow", i / 2),
                    fault_mode, make_config(128, 1, 0, 64'h05_0000_0000, 512, 512 * 16, 0, 0),
                    first);
    end

    // Three comparator flips on one drain: the third is fatal, and the drain
    // is still written once on its fourth presentation
    for (int i = 0; i < 2; i++) begin
      first = plan.size();
      for (int h = 0; h < 4; h++) plan_drain(h, 0, 16);
      plan_scenario($sformatf("three faults on one drain %0d", i), FAULT_TRIPLE, make_config(
                    128, 1, 0, 64'h06_0000_0000, 512, 512 * 16, 0, 0), first);
    end

    // A stuck shadow input: every presentation of the drain mismatches, the
    // third wr_redrain is fatal, and once the input is released the drain
    // is still written once
    first = plan.size();
    for (int h = 0; h < 4; h++) plan_drain(h, 0, 16);
    plan_scenario("stuck shadow input", FAULT_STUCK, make_config(
                  128, 1, 0, 64'h07_0000_0000, 512, 512 * 16, 0, 0), first);

    // Throughput: head-major d = 128 rows with the bus always ready
    plan_aw_pct = 100;
    plan_w_pct = 100;
    plan_b_min = 40;
    plan_b_max = 40;
    plan_gap_pct = 0;
    first = plan.size();
    for (int h = 0; h < 8; h++) plan_drain(h, 0, 16);
    plan_scenario("throughput", THROUGHPUT, make_config(
                  128, 0, 0, 64'h03_0000_0000, 256, 256 * 16, 0, 0), first);

    // The self-test walk and then two comparator flips on one drain: the
    // walk is not counted, so none is fatal
    plan_aw_pct = 80;
    plan_w_pct = 70;
    plan_b_min = 1;
    plan_b_max = 30;
    plan_gap_pct = 10;
    first = plan.size();
    for (int h = 0; h < 4; h++) plan_drain(h, 0, 16);
    plan_scenario("walk and two faults on one drain", FAULT_WALK, make_config(
                  128, 1, 0, 64'h06_0000_0000, 512, 512 * 16, 0, 0), first);

    // A comparator that fails its walk in mid-drain, with a difference just
    // before its report
    first = plan.size();
    for (int h = 0; h < 4; h++) plan_drain(h, 0, 16);
    plan_scenario("failing walk on one drain", FAULT_WALK_FAIL, make_config(
                  128, 1, 0, 64'h07_0000_0000, 512, 512 * 16, 0, 0), first);

    // A fatal fault in mid-drain, each followed by a clean job
    plan_gap_pct = 0;
    for (int i = 0; i < 2; i++) begin
      plan_random($sformatf("fatal %0d", i), FATAL, 2, 32);
      plan_random($sformatf("after fatal %0d", i), PLAIN, 2, 20);
    end

    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    foreach (scenarios[i]) run_scenario(scenarios[i]);
    check(cpl_err_count == expected_cpl_errs, $sformatf(
          "%0d cpl_err for %0d failing records", cpl_err_count, expected_cpl_errs));
    check(drops_sent == 12, $sformatf("%0d drops sent for 12 drop scenarios", drops_sent));
    check(faults_placed == 18, $sformatf(
          "%0d pair faults placed for 11 fault scenarios", faults_placed));
    if (HasSafety != 0) begin
      check(skipped_beats > 0, "no beat of a drain presented again was skipped");
      $display("%0d beats skipped in drains presented again", skipped_beats);
    end
    check(mismatch_count == (HasSafety != 0 ? faults_placed + stuck_reports : 0), $sformatf(
          "%0d ls_mismatch in the run for %0d faults and %0d stuck-input reports", mismatch_count,
          faults_placed, stuck_reports));

    repeat (10) @(negedge clk);
    if (errors == 0) $display("PASS tb_wdma_write: %0d checks", checks);
    else $display("FAIL tb_wdma_write: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  initial begin
    repeat (1000000) @(posedge clk);
    $display("FAIL tb_wdma_write: timed out");
    $finish;
  end

endmodule
