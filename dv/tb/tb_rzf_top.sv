// Top-level testbench: host script, AXI memory, fault collector and watchdog around rzf_top
module tb_rzf_top #(
    parameter int RZF_HAS_FP8 = 1,
    parameter int RZF_HAS_BIAS = 1,
    parameter int RZF_HAS_SAFETY = 1
);

  localparam int HALF_PERIOD = 5;
  localparam int DRIVE_SKEW = 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [11:0] REG_CTRL = 12'h010;
  localparam int CTRL_ENGINE_RESET_BIT = 2;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h018;
  localparam logic [11:0] REG_RING_TAIL = 12'h030;
  localparam logic [11:0] REG_INJ_CTRL = 12'h128;
  localparam logic [11:0] REG_INJ_MASK = 12'h12C;
  localparam logic [11:0] REG_INJ_ADDR = 12'h130;
  localparam logic [11:0] REG_PERF_FIRST = 12'h208;
  localparam int PERF_COUNTERS = 8;
  localparam int RESET_RELEASE_CYCLES = 2;
  localparam int POWER_UP_EDGES = 4;

  logic clk;
  // The reset-window check samples rst_n on the clock while the design uses it asynchronously
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  longint cycle;
  int errors;
  logic fault_free;

  // AXI4-Lite
  logic s_axil_awvalid;
  logic s_axil_awready;
  logic [11:0] s_axil_awaddr;
  logic [2:0] s_axil_awprot;
  logic s_axil_wvalid;
  logic s_axil_wready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_bvalid;
  logic s_axil_bready;
  logic [1:0] s_axil_bresp;
  logic s_axil_arvalid;
  logic s_axil_arready;
  logic [11:0] s_axil_araddr;
  logic [2:0] s_axil_arprot;
  logic s_axil_rvalid;
  logic s_axil_rready;
  logic [31:0] s_axil_rdata;
  logic [1:0] s_axil_rresp;

  // AXI4 master
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [3:0] m_axi_arid;
  logic [39:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [3:0] m_axi_rid;
  logic [511:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [3:0] m_axi_awid;
  logic [39:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [511:0] m_axi_wdata;
  logic [63:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [3:0] m_axi_bid;
  logic [1:0] m_axi_bresp;

  logic irq;
  logic fc_event_valid;
  logic [3:0] fc_event_class;
  logic fc_fatal_p;
  logic fc_fatal_n;

  int mem_errors;
  int fc_errors;
  int fc_events;
  int engine_resets;

  rzf_top #(
      .RZF_HAS_FP8   (RZF_HAS_FP8),
      .RZF_HAS_BIAS  (RZF_HAS_BIAS),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .irq           (irq),
      .fc_event_valid(fc_event_valid),
      .fc_event_class(fc_event_class),
      .fc_fatal_p    (fc_fatal_p),
      .fc_fatal_n    (fc_fatal_n)
  );

  tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n && settled),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .arsize (m_axi_arsize),
      .arburst(m_axi_arburst),
      .arcache(m_axi_arcache),
      .arprot (m_axi_arprot),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awid   (m_axi_awid),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .awsize (m_axi_awsize),
      .awburst(m_axi_awburst),
      .awcache(m_axi_awcache),
      .awprot (m_axi_awprot),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wstrb  (m_axi_wstrb),
      .wlast  (m_axi_wlast),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp),
      .errors (mem_errors)
  );

  tb_fc_mon u_fc (
      .clk           (clk),
      .rst_n         (rst_n),
      .active        (settled),
      .fault_free    (fault_free),
      .cycle         (cycle),
      .fc_event_valid(fc_event_valid),
      .fc_event_class(fc_event_class),
      .fc_fatal_p    (fc_fatal_p),
      .fc_fatal_n    (fc_fatal_n),
      .engine_resets (engine_resets),
      .errors        (fc_errors),
      .events        (fc_events)
  );

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("TB ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic int total_errors();
    return errors + mem_errors + fc_errors;
  endfunction

  task automatic finish_test();
    $display("TB SUMMARY reads=%0d writes=%0d fc_events=%0d slices=%0d", u_mem.ar_count,
             u_mem.aw_count, fc_events, slices_issued);
    if (total_errors() == 0) $display("TB RESULT PASS cycles=%0d", cycle);
    else $display("TB RESULT FAIL errors=%0d cycles=%0d", total_errors(), cycle);
    $finish;
  endtask

  // Reset window: ports quiet until the synchronized reset is released
  int   edges_since_release;
  logic settled;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) edges_since_release <= 0;
    else if (edges_since_release < RESET_RELEASE_CYCLES)
      edges_since_release <= edges_since_release + 1;
  end

  always @(posedge clk) begin
    if (settled && (!rst_n || edges_since_release < RESET_RELEASE_CYCLES)) begin
      if (s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid || s_axil_rvalid)
        fail("AXI4-Lite handshake output high inside the reset window");
      if (m_axi_arvalid || m_axi_awvalid || m_axi_wvalid || m_axi_rready || m_axi_bready)
        fail("AXI4 handshake output high inside the reset window");
      if (irq || fc_event_valid || fc_fatal_p || !fc_fatal_n)
        fail("irq or fault-collector output active inside the reset window");
    end
  end

  // Watchdog
  longint max_cycles = 1000000;

  always @(posedge clk) begin
    if (cycle == max_cycles) begin
      fail($sformatf("watchdog: no finish after %0d cycles", max_cycles));
      finish_test();
    end
  end

  // Host: AXI4-Lite transfers, driven one skew after the edge
  task automatic tick();
    @(posedge clk);
    #DRIVE_SKEW;
  endtask

  // Edge at which the last write's address and data had both been taken
  longint axil_write_taken;

  task automatic axil_write(input logic [11:0] addr, input logic [31:0] data,
                            input logic [3:0] strb, output logic [1:0] resp);
    logic aw_done, w_done;
    s_axil_awvalid = 1'b1;
    s_axil_awaddr = addr;
    s_axil_wvalid = 1'b1;
    s_axil_wdata = data;
    s_axil_wstrb = strb;
    aw_done = 1'b0;
    w_done = 1'b0;
    while (!(aw_done && w_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) aw_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) w_done = 1'b1;
      if (aw_done && w_done) axil_write_taken = cycle;
      #DRIVE_SKEW;
      if (aw_done) s_axil_awvalid = 1'b0;
      if (w_done) s_axil_wvalid = 1'b0;
    end
    s_axil_bready = 1'b1;
    do @(posedge clk); while (!s_axil_bvalid);
    resp = s_axil_bresp;
    #DRIVE_SKEW;
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [11:0] addr, output logic [31:0] data,
                           output logic [1:0] resp);
    s_axil_arvalid = 1'b1;
    s_axil_araddr  = addr;
    do @(posedge clk); while (!s_axil_arready);
    #DRIVE_SKEW;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    do @(posedge clk); while (!s_axil_rvalid);
    data = s_axil_rdata;
    resp = s_axil_rresp;
    #DRIVE_SKEW;
    s_axil_rready = 1'b0;
  endtask

  task automatic reg_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           logic [1:0] want_resp = RESP_OKAY);
    logic [1:0] resp;
    // Counted before the write, because the fatal pair may clear as soon as it is taken
    if (addr == REG_CTRL && strb[0] && data[CTRL_ENGINE_RESET_BIT]) engine_resets++;
    axil_write(addr, data, strb, resp);
    if (addr == REG_CTRL && strb[0] && data[CTRL_ENGINE_RESET_BIT])
      $display("TB ENGINE_RESET cycle=%0d", axil_write_taken);
    if (resp != want_resp)
      fail($sformatf("write %03h: response %0d, expected %0d", addr, resp, want_resp));
  endtask

  task automatic reg_read(logic [11:0] addr, output logic [31:0] data,
                          input logic [1:0] want_resp = RESP_OKAY);
    logic [1:0] resp;
    axil_read(addr, data, resp);
    $display("TB READ %03h %08h %0d cycle=%0d", addr, data, resp, cycle);
    if (resp != want_resp)
      fail($sformatf("read %03h: response %0d, expected %0d", addr, resp, want_resp));
  endtask

  // Slice issues on the sequencer's slc handshake, for timing injections only
  longint slices_issued;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slices_issued <= 0;
    else if (u_dut.slc_valid && u_dut.slc_ready) slices_issued <= slices_issued + 1;
  end

  // Injection requests as the fault manager sends them, for landing checks
  int injects_sent = 0;

  // The done pulse leaves with a pair or check request and when a scratchpad flip is made
  always @(posedge clk) begin
    if (rst_n && settled && u_dut.flt_inj_done) begin
      injects_sent <= injects_sent + 1;
      $display("TB INJECT cmp=%b shadow=%b cycle=%0d", u_dut.ls_inject_cmp, u_dut.ls_inject_shadow,
               cycle);
    end
  end

  // Failing checksum reports, for the cases that time a check failure against a bus error
  always @(posedge clk) begin
    if (rst_n && settled) begin
      if (u_dut.sa_chk_valid && u_dut.sa_chk_fail)
        $display("TB CHECK_FAIL score tag=%0d cycle=%0d", u_dut.sa_chk_tag, cycle);
      if (u_dut.oa_done && u_dut.oa_done_fail)
        $display("TB CHECK_FAIL out tag=%0d cycle=%0d", u_dut.oa_done_tag, cycle);
    end
  end

  // Clears of the job queue, for the cases that time an engine reset against a descriptor fetch
  always @(posedge clk) begin
    if (rst_n && settled && u_dut.eng_clear) $display("TB ENG_CLEAR cycle=%0d", cycle);
  end

  // Memory timing held for an injection to land on: the read latency and the W ready rate
  // that the memory model had before
  int saved_rd_latency = -1;
  int saved_w_ready_pct = -1;

  // Read data beats taken by the engine, for timing flips only
  longint read_beats;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_beats <= 0;
    else if (m_axi_rvalid && m_axi_rready) read_beats <= read_beats + 1;
  end

  // Data reads open at the AXI ports, one bit per read ID: from the AR handshake of a read
  // inside the job's input window (data_reads LO HI) to its last R beat
  logic [39:0] data_read_lo = '0;
  logic [39:0] data_read_hi = '0;
  logic [15:0] data_read_open;

  function automatic bit data_read_issued();
    return m_axi_arvalid && m_axi_arready && m_axi_araddr >= data_read_lo &&
        m_axi_araddr < data_read_hi;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_read_open <= '0;
    end else begin
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) data_read_open[m_axi_rid] <= 1'b0;
      if (data_read_issued()) data_read_open[m_axi_arid] <= 1'b1;
    end
  end

  // Read requests inside the window of the last wait_ar_in, counted at the AR handshake
  logic [39:0] ar_watch_lo = '0;
  logic [39:0] ar_watch_hi = '0;
  longint ar_watch_hits = 0;

  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready && m_axi_araddr >= ar_watch_lo &&
        m_axi_araddr < ar_watch_hi)
      ar_watch_hits <= ar_watch_hits + 1;
  end

  // Latest commit bank of every sub-block, cleared when that bank is released; the
  // misdirected-write hooks use it to find a committed region
  logic [1:0] commit_bank[8];
  logic [7:0] commit_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_held <= '0;
    end else if (u_dut.eng_clear) begin
      commit_held <= '0;
    end else begin
      for (int sub = 0; sub < 8; sub++) begin
        if (u_dut.cmt_valid && u_dut.cmt_sub == 3'(sub)) begin
          commit_held[sub] <= 1'b1;
          commit_bank[sub] <= u_dut.cmt_wrbank;
        end else if (u_dut.cmt_bank_release && commit_bank[sub] == u_dut.cmt_bank) begin
          commit_held[sub] <= 1'b0;
        end
      end
    end
  end

  // Misdirected write: in the first cycle in which the main copy's ML write (kind 0), or the
  // output array's O write (kind 1), goes to sub-block FROM of a bank whose sub-block TO holds
  // the latest commit, its sub-block is forced to TO for that one cycle. The write must be
  // refused in the cycle after. The output array's checker, which follows the O write order,
  // is switched off around the forced write, because that write is out of order by design.
  task automatic misdirect(input int kind, input logic [2:0] from_sub, input logic [2:0] to_sub,
                           input longint limit);
    longint start;
    bit landed;
    logic [6:0] ml_row;
    logic [7:0] o_addr;
    start  = cycle;
    landed = 1'b0;
    while (!landed && cycle - start <= limit) begin
      if (kind == 0 && u_dut.u_softmax.u_main.rs_wr_en &&
          u_dut.u_softmax.u_main.rs_wr_row[6:4] == from_sub && commit_held[to_sub] &&
          commit_bank[to_sub] == u_dut.u_softmax.u_main.rs_wr_copy) begin
        ml_row = {to_sub, u_dut.u_softmax.u_main.rs_wr_row[3:0]};
        $display("TB MISDIRECT ml copy %0d row %0d to %0d cycle=%0d", u_dut.u_softmax.u_main.rs_wr_copy,
                 u_dut.u_softmax.u_main.rs_wr_row, ml_row, cycle);
        force u_dut.u_softmax.u_main.rs_wr_row = ml_row;
        #(2 * HALF_PERIOD - 2 * DRIVE_SKEW);
        release u_dut.u_softmax.u_main.rs_wr_row;
        landed = 1'b1;
      end else if (kind == 1 && u_dut.u_out.o_wr_en && u_dut.u_out.o_wr_addr[7:5] == from_sub &&
                   commit_held[to_sub] && commit_bank[to_sub] == u_dut.u_out.o_wr_bank) begin
        o_addr = {to_sub, u_dut.u_out.o_wr_addr[4:0]};
        $display("TB MISDIRECT o bank %0d addr %0d to %0d cycle=%0d", u_dut.u_out.o_wr_bank,
                 u_dut.u_out.o_wr_addr, o_addr, cycle);
        $assertoff(0, u_dut.u_out.u_rzf_out_array_chk);
        force u_dut.u_out.o_wr_addr = o_addr;
        #(2 * HALF_PERIOD - 2 * DRIVE_SKEW);
        release u_dut.u_out.o_wr_addr;
        landed = 1'b1;
      end else begin
        tick();
      end
    end
    if (!landed) begin
      fail($sformatf("misdirect %0d from sub-block %0d found no write within %0d cycles (held %b)",
                     kind, from_sub, limit, commit_held));
    end else begin
      tick();
      $display("TB MISDIRECT refused=%0d parity=%0d cycle=%0d", u_dut.spad_wr_refused,
               u_dut.spad_wr_refused_par, cycle);
      if (!u_dut.spad_wr_refused) fail("misdirected write was not refused");
      if (kind == 1) $asserton(0, u_dut.u_out.u_rzf_out_array_chk);
    end
  endtask

  // Comparator flip of the sequencer pair in the cycle in which its main copy
  // releases an O bank, so that the release is in the comparison when the
  // mismatch comes. The flip is deposited into the fault manager's injection
  // flop, which drives the pair's ls_inject_cmp for that one cycle as a
  // register injection would. A force on the pair's input port is not seen
  // by the comparator in the Verilator build, where the port is inlined. The
  // mismatch must follow within the comparator's latency.
  localparam int LS_SEQ_PAIR = 0;
  localparam int LS_CMP_LATENCY = 2;

  task automatic seq_cmp_at_release(input longint limit);
    longint start;
    bit seen;
    start = cycle;
    while (!u_dut.cmt_bank_release && cycle - start <= limit) tick();
    if (!u_dut.cmt_bank_release) begin
      fail($sformatf("seq_cmp_at_release found no bank release within %0d cycles", limit));
    end else begin
      $display("TB SEQ_CMP_AT_RELEASE bank %0d cycle=%0d", u_dut.cmt_bank, cycle);
      u_dut.u_fault.u_inject.ls_inject_cmp[LS_SEQ_PAIR] = 1'b1;
      seen = 1'b0;
      repeat (LS_CMP_LATENCY + 1) begin
        tick();
        seen |= u_dut.ls_mismatch[LS_SEQ_PAIR];
      end
      $display("TB SEQ_CMP mismatch=%0d cycle=%0d", seen, cycle);
      if (!seen)
        fail($sformatf("the sequencer pair's comparator flip gave no mismatch within %0d cycles",
                       LS_CMP_LATENCY + 1));
    end
  endtask

  // Slice log for the re-run checks (+slice_log): issues, commits, flushes and job starts
  bit slice_log;

  initial slice_log = $test$plusargs("slice_log");

  always @(posedge clk) begin
    if (slice_log && settled && rst_n) begin
      if (u_dut.slc_valid && u_dut.slc_ready) $display("TB SLC %0d %0h", cycle, u_dut.slc_cmd);
      if (u_dut.cmt_valid) $display("TB CMT %0d", cycle);
      if (u_dut.flt_flush) $display("TB FLUSH %0d", cycle);
      if (u_dut.job_start) $display("TB JOB_START %0d", cycle);
    end
  end

  // Overlap faults: a fault while slice (t-1, s) is uncommitted and (t, s) has issued
  //
  // Slice command fields, as in the shared localparams (Architecture, Slice and tile commands)
  localparam int CMD_TAG_LSB = 0;
  localparam int CMD_SUB_LSB = 4;
  localparam int CMD_FIRST_BIT = 7;
  localparam int CMD_RDBANK_LSB = 13;
  localparam int CMD_KEYBASE_LSB = 17;
  localparam int CMD_ROWPOS_LSB = 49;
  localparam int LS_SOFTMAX_PAIR = 3;
  localparam int OV_SOFTMAX = 0;
  localparam int OV_SEQ = 1;
  localparam int OV_OUT_CHECK = 2;
  localparam int OV_SCORE_CHECK = 3;
  localparam int OV_SOFTMAX_LATENCY = 16;

  // Per tag: sub-block, tile, row position, and whether its score and output checks have
  // reported since its last issue; the uncommitted tags in issue order (commits are in order)
  logic [2:0] ov_sub[16];
  logic [31:0] ov_key[16];
  logic [31:0] ov_row[16];
  bit ov_sa_seen[16];
  bit ov_oa_seen[16];
  int ov_open[$];
  int ov_tag;

  always @(posedge clk) begin
    if (rst_n && settled) begin
      if (u_dut.sa_chk_valid) ov_sa_seen[u_dut.sa_chk_tag] <= 1'b1;
      if (u_dut.oa_done) ov_oa_seen[u_dut.oa_done_tag] <= 1'b1;
      if (u_dut.flt_flush) ov_open.delete();
      else if (u_dut.cmt_valid && ov_open.size() > 0) void'(ov_open.pop_front());
      if (u_dut.slc_valid && u_dut.slc_ready) begin
        ov_tag = int'(u_dut.slc_cmd[CMD_TAG_LSB+:4]);
        ov_sub[ov_tag] <= u_dut.slc_cmd[CMD_SUB_LSB+:3];
        ov_key[ov_tag] <= u_dut.slc_cmd[CMD_KEYBASE_LSB+:32];
        ov_row[ov_tag] <= u_dut.slc_cmd[CMD_ROWPOS_LSB+:32];
        ov_sa_seen[ov_tag] <= 1'b0;
        ov_oa_seen[ov_tag] <= 1'b0;
        ov_open.push_back(ov_tag);
      end
    end
  end

  // The uncommitted slice that an issue in this cycle follows: for WHICH 0 the newest one of
  // the issuing slice's sub-block (SUB, or any with 8), for WHICH 1 the newest one of all when
  // the issue starts the next tile of the same block; -1 for none
  function automatic int ov_older(int which, int sub);
    if (!(u_dut.slc_valid && u_dut.slc_ready) || ov_open.size() == 0) return -1;
    if (u_dut.slc_cmd[CMD_FIRST_BIT]) return -1;
    if (which == 1) begin
      automatic int last = ov_open[ov_open.size()-1];
      if (ov_key[last] < u_dut.slc_cmd[CMD_KEYBASE_LSB+:32]) return last;
      return -1;
    end
    if (sub < 8 && int'(u_dut.slc_cmd[CMD_SUB_LSB+:3]) != sub) return -1;
    for (int position = ov_open.size() - 1; position >= 0; position--) begin
      automatic int tag = ov_open[position];
      if (ov_sub[tag] == u_dut.slc_cmd[CMD_SUB_LSB+:3] && ov_row[tag] == u_dut.slc_cmd[CMD_ROWPOS_LSB+:32])
        return tag;
    end
    return -1;
  endfunction

  // overlap_at KIND WHICH SUB LIMIT: wait for an issue behind an uncommitted slice (ov_older)
  // and make the fault through the fault manager's injection flops, as a register injection
  // would: a comparator flip of the softmax or sequencer pair in the cycle of the issue, or a
  // failing output or score check of the older slice. The pair's mismatch must follow, or a
  // failing check report with the older slice's tag.
  task automatic overlap_at(input int kind, input int which, input int sub, input longint limit);
    longint start, deposit;
    int older, newer, report;
    bit landed, seen;
    start = cycle;
    landed = 1'b0;
    while (!landed && cycle - start <= limit) begin
      older = ov_older(which, sub);
      if (older < 0 || (kind == OV_OUT_CHECK && ov_oa_seen[older]) ||
          (kind == OV_SCORE_CHECK && ov_sa_seen[older])) begin
        tick();
        continue;
      end
      newer = int'(u_dut.slc_cmd[CMD_TAG_LSB+:4]);
      case (kind)
        OV_SEQ: begin
          u_dut.u_fault.u_inject.ls_inject_cmp[LS_SEQ_PAIR] = 1'b1;
          landed = 1'b1;
        end
        OV_SOFTMAX: begin
          u_dut.u_fault.u_inject.ls_inject_cmp[LS_SOFTMAX_PAIR] = 1'b1;
          landed = 1'b1;
        end
        OV_OUT_CHECK: begin
          u_dut.u_fault.u_inject.inj_chk_out = 1'b1;
          landed = 1'b1;
        end
        default: begin
          // Once the slice before the older one has reported its score check and the older
          // one has not, so that the next compared row is one of the older slice's own. The
          // rows are compared behind the sc transfers, so an sc row does not time it.
          tick();
          while (!landed && cycle - start <= limit && !u_dut.flt_flush) begin
            if (ov_sa_seen[(older+15)%16] && !ov_sa_seen[older]) begin
              u_dut.u_fault.u_inject.inj_chk_score = 1'b1;
              landed = 1'b1;
            end else if (ov_sa_seen[older] || ov_open.size() == 0) begin
              break;
            end else begin
              tick();
            end
          end
        end
      endcase
      if (!landed) tick();
    end
    if (!landed) begin
      fail($sformatf("overlap_at %0d found no issue behind an uncommitted slice within %0d cycles",
                     kind, limit));
      return;
    end
    deposit = cycle;
    $display("TB OVERLAP kind %0d older %0d newer %0d sub %0d key %0d row %0d cycle=%0d", kind,
             older, newer, ov_sub[older], ov_key[older], ov_row[older], cycle);
    seen = 1'b0;
    report = -1;
    repeat (kind == OV_SEQ ? LS_CMP_LATENCY + 1 : kind == OV_SOFTMAX ? OV_SOFTMAX_LATENCY : 400) begin
      tick();
      if (seen) continue;
      case (kind)
        OV_SEQ: seen = u_dut.ls_mismatch[LS_SEQ_PAIR];
        OV_SOFTMAX: seen = u_dut.ls_mismatch[LS_SOFTMAX_PAIR];
        OV_OUT_CHECK: if (u_dut.oa_done && u_dut.oa_done_fail) begin
          seen = 1'b1;
          report = int'(u_dut.oa_done_tag);
        end
        default: if (u_dut.sa_chk_valid && u_dut.sa_chk_fail) begin
          seen = 1'b1;
          report = int'(u_dut.sa_chk_tag);
        end
      endcase
    end
    $display("TB OVERLAP_REPORT seen=%0d tag=%0d cycle=%0d", seen, report, cycle);
    if (!seen) fail($sformatf("overlap_at %0d: the upset at cycle %0d gave no report", kind, deposit));
    else if (report >= 0 && report != older)
      fail($sformatf("overlap_at %0d: the failing report names tag %0d, not the older slice's %0d",
                     kind, report, older));
  endtask

  // arm_copy SUB REGION MASK LIMIT: program a scratchpad injection into the copy that the next
  // slice of sub-block SUB will write, so that the slice behind it reads a double-bit error from
  // a working copy. The banks rotate over three copies, so slice (t, s) writes the copy that
  // (t-2, s) read; the injection is armed once (t-1, s) has issued behind a slice that itself
  // read state. REGION 2 targets the sub-block's first O word in ECC bank 0, REGION 3 the
  // {l, m} word of its row 0.
  task automatic arm_copy(input int sub, input int region, input logic [31:0] mask,
                          input longint limit);
    longint start;
    logic [1:0] previous_read;
    bit previous_known;
    logic [15:0] word;
    int bank;
    start = cycle;
    previous_known = 1'b0;
    bank = -1;
    while (bank < 0 && cycle - start <= limit) begin
      if (u_dut.slc_valid && u_dut.slc_ready && int'(u_dut.slc_cmd[CMD_SUB_LSB+:3]) == sub) begin
        if (!u_dut.slc_cmd[CMD_FIRST_BIT] && previous_known) bank = int'(previous_read);
        previous_read = u_dut.slc_cmd[CMD_RDBANK_LSB+:2];
        previous_known = !u_dut.slc_cmd[CMD_FIRST_BIT];
      end
      if (bank < 0) tick();
    end
    if (bank < 0) begin
      fail($sformatf("arm_copy found no two slices of sub-block %0d that read state within %0d cycles",
                     sub, limit));
      return;
    end
    word = region == 2 ? 16'({bank[1:0], 3'd0, 8'(32 * sub)}) : 16'({bank[1:0], 7'(16 * sub), 1'b0});
    $display("TB ARM_COPY region %0d bank %0d word %0h cycle=%0d", region, bank, word, cycle);
    reg_write(REG_INJ_MASK, mask);
    reg_write(REG_INJ_ADDR, {8'd0, 8'(region), word});
    reg_write(REG_INJ_CTRL, 32'h3);
  endtask

  // Bit-flip injector: one flop of the generated list, or one element of an array in it,
  // flipped for one cycle at a chosen cycle after the first doorbell, or after a chosen
  // number of slice issues or read beats, or after a pair's self-test pulse; or one bit held
  // at a value over a range of cycles
  longint first_doorbell = -1;

`ifdef RZF_TB_FLIP
  `include "tb_flip_list.svh"

  localparam longint FLIP_EVENT_LIMIT = 200000;

  // Bursts on one read ID (+flip_burst_id), for a flip that must meet a part-received burst:
  // the cycle of the latest first beat of a burst that is not its last, from a request in
  // [+flip_burst_lo, +flip_burst_hi)
  int flip_burst_id = -1;
  longint flip_burst_lo, flip_burst_hi;
  longint flip_burst_cycle = -1;
  logic [39:0] flip_burst_addr[$];
  int flip_burst_beat = 0;

  initial begin
    flip_burst_lo = 0;
    flip_burst_hi = 0;
    void'($value$plusargs("flip_burst_id=%d", flip_burst_id));
    void'($value$plusargs("flip_burst_lo=%h", flip_burst_lo));
    void'($value$plusargs("flip_burst_hi=%h", flip_burst_hi));
  end

  always @(posedge clk) begin
    if (rst_n && flip_burst_id >= 0) begin
      if (m_axi_arvalid && m_axi_arready && m_axi_arid == 4'(flip_burst_id))
        flip_burst_addr.push_back(m_axi_araddr);
      if (m_axi_rvalid && m_axi_rready && m_axi_rid == 4'(flip_burst_id) && flip_burst_addr.size() > 0)
      begin
        if (flip_burst_beat == 0 && !m_axi_rlast && 64'(flip_burst_addr[0]) >= flip_burst_lo &&
            64'(flip_burst_addr[0]) < flip_burst_hi)
          flip_burst_cycle <= cycle;
        if (m_axi_rlast) begin
          void'(flip_burst_addr.pop_front());
          flip_burst_beat <= 0;
        end else begin
          flip_burst_beat <= flip_burst_beat + 1;
        end
      end
    end
  end

  // Request address of the burst outstanding on each read ID, for the last-beat trigger
  logic [39:0] flip_ar_addr[16];

  always @(posedge clk) begin
    if (rst_n && m_axi_arvalid && m_axi_arready) flip_ar_addr[m_axi_arid] <= m_axi_araddr;
  end

  // The data branch's R skid register: {ID one-hot, ID, resp, last, data}
  localparam int R_WORD_LAST = 512;
  localparam int R_WORD_ID = 515;

  function automatic bit flip_r_last_in_window();
    logic [534:0] word;
    logic [3:0] id;
    word = u_dut.u_rdma.u_rdata.u_r_skid.u_skid.skid_out_data;
    id = word[R_WORD_ID+:4];
    return u_dut.u_rdma.u_rdata.u_r_skid.u_skid.skid_out_valid && word[R_WORD_LAST] &&
        64'(flip_ar_addr[id]) >= flip_burst_lo && 64'(flip_ar_addr[id]) < flip_burst_hi;
  endfunction

  // Scratchpad word registers by port: Q buffer 0 bank 0, K/V slot 0 bank 0 and O bank 0 ECC
  // bank 0 (the bank numbers of the Scratchpad unit page)
  localparam int Q_WORD_BANK = 0;
  localparam int KV_WORD_BANK = 8;
  localparam int O_WORD_BANK = 16;

  // Softmax stage that holds m_new (sm_m_new_s6), numbered as the stage valids count; the
  // bias add puts three stages ahead of it (Softmax unit page, Pipeline)
  localparam int SM_M_NEW_STAGE = RZF_HAS_BIAS != 0 ? 9 : 6;

  // Scratchpad region of the K/V slots on the write port (Scratchpad, regions)
  localparam int DW_REGION_KV = 1;

  function automatic bit flip_event_seen(string name, int unit);
    case (name)
      "q_read": return u_dut.q_rd_en && u_dut.q_rd_gnt && int'(u_dut.q_rd_buf) == unit;
      "k_read": return u_dut.k_rd_en && u_dut.k_rd_gnt && int'(u_dut.k_rd_slot) == unit;
      "v_read": return u_dut.v_rd_en && u_dut.v_rd_gnt && int'(u_dut.v_rd_slot) == unit;
      "o_read": return u_dut.o_rd_en && u_dut.o_rd_gnt && int'(u_dut.o_rd_bank) == unit;
      "n_read": return u_dut.n_rd_en && u_dut.n_rd_gnt && int'(u_dut.n_rd_bank) == unit;
      // A V unit in the third tree level of the tile-sum accumulator's copy A
      "v_tree_s3": return u_dut.u_rdma.g_sum.u_sum.u_copy_a.vs_valid[6];
      // The read DMA's write of pair UNIT of a K/V slot (bias pairs are 128 to 191)
      "kv_pair_write":
      return u_dut.dw_valid && u_dut.dw_ready && int'(u_dut.dw_region) == DW_REGION_KV &&
          int'(u_dut.dw_addr) == unit;
      // A row in the m_new stage of the softmax copy, unit 0 the main and 1 the shadow
      "sm_row":
      return unit == 0 ? u_dut.u_softmax.u_main.sm_valid[SM_M_NEW_STAGE] :
          u_dut.u_softmax.g_pair.u_shadow.sm_valid[SM_M_NEW_STAGE];
      // The data branch's R skid holds the last beat of a burst requested inside
      // [+flip_burst_lo, +flip_burst_hi)
      "r_last": return flip_r_last_in_window();
      "commit": return u_dut.cmt_valid;
      // A granted K-port read of a bias pair (pairs 128 to 191)
      "bias_read":
      return u_dut.k_rd_en && u_dut.k_rd_gnt && int'(u_dut.k_rd_pair) >= 128 &&
          int'(u_dut.k_rd_pair) < 192;
      "o_write": return u_dut.u_out.o_wr_en;
      "ca_write": return u_dut.u_out.g_safety.u_check.ca_wr_en;
      // A fill request or drain command offered by the sequencer pair and not taken
      "fill_wait": return u_dut.fill_valid && !u_dut.fill_ready;
      "drain_wait": return u_dut.drn_valid && !u_dut.drn_ready;
      // The same drain, with the drain release queue full behind it
      "drain_full":
      return u_dut.drn_valid && !u_dut.drn_ready && u_dut.u_seq.g_pair.u_drn_release.rel_count == 3'd5;
      default: return 1'b0;
    endcase
  endfunction

  // Whether the word register that a read trigger aims at holds a word read for a port
  function automatic bit flip_word_held(string name);
    case (name)
      "q_read": return u_dut.u_spad.u_banks.g_ecc[Q_WORD_BANK].u_bank.bank_rvalid_s2;
      "k_read", "v_read": return u_dut.u_spad.u_banks.g_ecc[KV_WORD_BANK].u_bank.bank_rvalid_s2;
      "o_read", "n_read": return u_dut.u_spad.u_banks.g_ecc[O_WORD_BANK].u_bank.bank_rvalid_s2;
      default: return 1'b1;
    endcase
  endfunction

  // Hold (+flip_hold=N, +flip_value=V): the bit reads V for N cycles from the flip. In each of
  // those cycles in which the flop holds the other value, that cycle's flip is made, so every
  // other bit of the flop and the next edge behave as for a single flip. A hold that never
  // meets the other value changes nothing, and the run fails.
  task automatic flip_hold_bit(input int index, input int element, input int bit_index,
                               input int cycles, input bit value);
    logic [FLIP_SAMPLE_BITS-1:0] now;
    int changed;
    changed = 0;
    for (int i = 0; i < cycles; i++) begin
      if (i > 0) tick();
      flip_read(index, element, now);
      if (now[bit_index] != value) begin
        $display("TB HOLD %s bit %0d at %0d cycle=%0d", flip_name(index), bit_index, value, cycle);
        flip_force(index, element * flip_width(index) + bit_index);
        changed++;
      end
    end
    $display("TB HOLD end, %0d of %0d cycles changed cycle=%0d", changed, cycles, cycle);
    if (changed == 0)
      fail($sformatf("flip hold: the bit read %0d in each of its %0d cycles", value, cycles));
  endtask

  function automatic bit flip_trigger_known(string name);
    case (name)
      "q_read", "k_read", "v_read", "o_read", "n_read", "v_tree_s3", "sm_row", "kv_pair_write",
          "r_last", "commit", "bias_read", "o_write", "ca_write", "fill_wait", "drain_wait",
          "drain_full":
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Event trigger (+flip_when=NAME, +flip_when_unit, +flip_when_lag): the flip falls LAG
  // cycles after the next cycle from the arming on in which the named transfer is made. A
  // scratchpad read granted in cycle G holds the bank's word register in cycle G + 2, so the
  // read triggers take a lag of 2; the run fails if the register holds no read at the flip.
  task automatic flip_wait_event(input string name, input int unit, input int lag,
                                 input longint armed);
    longint seen;
    if (!flip_trigger_known(name)) begin
      fail($sformatf("no flip trigger %s", name));
      return;
    end
    while (!flip_event_seen(name, unit) && cycle < armed + FLIP_EVENT_LIMIT) tick();
    if (!flip_event_seen(name, unit)) begin
      fail($sformatf("flip trigger %s unit %0d not seen within %0d cycles", name, unit,
                     FLIP_EVENT_LIMIT));
      return;
    end
    seen = cycle;
    repeat (lag) tick();
    $display("TB WHEN %s unit %0d seen=%0d cycle=%0d", name, unit, seen, cycle);
    if (!flip_word_held(name))
      fail($sformatf("flip trigger %s: the word register holds no read in cycle %0d", name, cycle));
  endtask

  initial begin
    int flip_index, flip_bit, flip_element, flip_count;
    longint flip_delay, flip_slices, flip_read_beats, flip_start, flip_armed;
    string flip_where;
    bit flip_known, flip_on_change;
    logic [FLIP_SAMPLE_BITS-1:0] flip_before;
    logic [FLIP_SAMPLE_BITS-1:0] flip_now;
    string flip_when;
    int flip_when_unit, flip_when_lag, flip_quiet, flip_hold, flip_value, flip_selftest;
    if ($value$plusargs("flip_index=%d", flip_index)) begin
      flip_bit        = 0;
      flip_element    = 0;
      flip_delay      = 1000;
      flip_slices     = 0;
      flip_read_beats = 0;
      flip_on_change  = $test$plusargs("flip_on_change");
      flip_when       = "";
      flip_when_unit  = 0;
      flip_when_lag   = 0;
      flip_quiet      = 0;
      flip_hold       = 0;
      flip_value      = 0;
      flip_selftest   = 0;
      void'($value$plusargs("flip_hold=%d", flip_hold));
      void'($value$plusargs("flip_value=%d", flip_value));
      void'($value$plusargs("flip_selftest=%d", flip_selftest));
      void'($value$plusargs("flip_quiet=%d", flip_quiet));
      void'($value$plusargs("flip_when=%s", flip_when));
      void'($value$plusargs("flip_when_unit=%d", flip_when_unit));
      void'($value$plusargs("flip_when_lag=%d", flip_when_lag));
      void'($value$plusargs("flip_bit=%d", flip_bit));
      void'($value$plusargs("flip_element=%d", flip_element));
      void'($value$plusargs("flip_delay=%d", flip_delay));
      void'($value$plusargs("flip_slices=%d", flip_slices));
      void'($value$plusargs("flip_read_beats=%d", flip_read_beats));
`ifdef RZF_TB_FLIP_ELEMENTS
      flip_count = flip_elements(flip_index);
`else
      flip_count = 1;
`endif
      flip_known = flip_index < FLIP_FLOPS && flip_element < flip_count;
      if (!flip_known || flip_bit >= flip_width(flip_index)) begin
        fail($sformatf(
             "flip %0d element %0d bit %0d is not in the flip list",
             flip_index,
             flip_element,
             flip_bit
             ));
      end else if (flip_selftest < 0 || flip_selftest > 5) begin
        fail($sformatf("flip_selftest: no pair %0d", flip_selftest));
      end else begin
        // Self-test trigger (+flip_selftest=UNIT): the delay counts from the cycle of the
        // ls_selftest pulse of pair UNIT (1 to 5, numbered as in INJ_CTRL), with or without a
        // job. Before the reset the pulse reads its random initial value, which does not count.
        if (flip_selftest > 0) begin
          tick();
          while (!(rst_n && settled && u_dut.ls_selftest[flip_selftest-1]) &&
                 cycle < FLIP_EVENT_LIMIT) begin
            tick();
          end
          if (!(rst_n && settled && u_dut.ls_selftest[flip_selftest-1]))
            fail($sformatf(
                 "flip_selftest: no self-test pulse of pair %0d within %0d cycles",
                 flip_selftest,
                 FLIP_EVENT_LIMIT
                 ));
          flip_start = cycle;
        end else begin
          wait (first_doorbell >= 0);
          while (slices_issued < flip_slices || read_beats < flip_read_beats) tick();
          flip_start = flip_slices > 0 || flip_read_beats > 0 ? cycle : first_doorbell;
        end
        while (cycle < flip_start + flip_delay) tick();

        // Event triggers: the next first beat of a burst in the window, or the next cycle in
        // which the flop took a new value, so that the flip meets live state
        flip_armed = cycle;
        if (flip_burst_id >= 0) begin
          while (flip_burst_cycle < flip_armed && cycle < flip_armed + FLIP_EVENT_LIMIT) tick();
          if (flip_burst_cycle < flip_armed)
            fail($sformatf(
                 "no burst on ID %0d in the flip window within %0d cycles",
                 flip_burst_id,
                 FLIP_EVENT_LIMIT
                 ));
        end
        if (flip_on_change) begin
          flip_read(flip_index, flip_element, flip_before);
          tick();
          flip_read(flip_index, flip_element, flip_now);
          while (flip_now == flip_before && cycle < flip_armed + FLIP_EVENT_LIMIT) begin
            flip_before = flip_now;
            tick();
            flip_read(flip_index, flip_element, flip_now);
          end
          if (flip_now == flip_before)
            fail($sformatf(
                 "flip %0d element %0d took no new value within %0d cycles",
                 flip_index,
                 flip_element,
                 FLIP_EVENT_LIMIT
                 ));
        end
        if (flip_when != "") flip_wait_event(flip_when, flip_when_unit, flip_when_lag, flip_armed);
        flip_where = flip_count > 1 ? $sformatf("[%0d]", flip_element) : "";
        $display("TB FLIP %s%s bit %0d cycle=%0d", flip_name(flip_index), flip_where, flip_bit,
                 cycle);

        // Assertions off for +flip_quiet cycles from the flip, all of them, because Verilator
        // ignores the scope list. A flip into a queue's register breaks its checker's content
        // rule until the entry leaves, which is the upset itself and not a design fault.
        if (flip_quiet > 0) begin
          $display("TB FLIP_QUIET %0d cycles from cycle=%0d", flip_quiet, cycle);
          $assertoff(0);
          fork
            begin
              repeat (flip_quiet) tick();
              $asserton(0);
              $display("TB FLIP_QUIET end cycle=%0d", cycle);
            end
          join_none
        end
        if (flip_hold > 0)
          flip_hold_bit(flip_index, flip_element, flip_bit, flip_hold, flip_value != 0);
        else flip_force(flip_index, flip_element * flip_width(flip_index) + flip_bit);
      end
    end
  end

`define BIAS_RD_DEPOSIT(BANK) \
  u_dut.u_spad.u_banks.g_ecc[BANK].u_bank.u_data_ram.u_model.rdata = \
      u_dut.u_spad.u_banks.g_ecc[BANK].u_bank.u_data_ram.u_model.model_mem[ram_addr]; \
  u_dut.u_spad.u_banks.g_ecc[BANK].u_bank.u_check_ram.u_model.rdata = \
      u_dut.u_spad.u_banks.g_ecc[BANK].u_bank.u_check_ram.u_model.model_mem[ram_addr];

  // Bias read from the wrong place (+bias_rd_flip=BIT): in cycle 0 of a K-port read of a
  // bias pair (pairs 128 to 191), the first one after +bias_rd_reads earlier bias pair reads,
  // the slot's even bank reads the word at its RAM address with one bit flipped, data and
  // check RAM alike. The read port's own pipeline keeps the place it asked for. A force on
  // the RAM address is not seen in the Verilator build, where that input port is inlined, so
  // the word of the flipped address is deposited into both RAM models' read registers in
  // cycle 1 instead; a read changes nothing else in the RAM, so the bank sees the same.
  localparam int BIAS_PAIR_FIRST = 128;
  localparam int BIAS_PAIR_END = 192;
  localparam int KV_BANK_FIRST = 8;

  initial begin
    int bias_rd_bit, bias_rd_reads, seen;
    logic [7:0] ram_addr;
    bit landed, bias_read;
    if ($value$plusargs("bias_rd_flip=%d", bias_rd_bit)) begin
      bias_rd_reads = 0;
      seen = 0;
      landed = 1'b0;
      void'($value$plusargs("bias_rd_reads=%d", bias_rd_reads));
      wait (first_doorbell >= 0);
      tick();
      while (!landed && cycle < first_doorbell + FLIP_EVENT_LIMIT) begin
        bias_read = u_dut.k_rd_en && u_dut.k_rd_gnt && int'(u_dut.k_rd_pair) >= BIAS_PAIR_FIRST &&
            int'(u_dut.k_rd_pair) < BIAS_PAIR_END;
        if (bias_read && seen < bias_rd_reads) begin
          seen = seen + 1;
          tick();
        end else if (bias_read) begin
          case (u_dut.k_rd_slot)
            0: ram_addr = (u_dut.u_spad.u_banks.g_ecc[KV_BANK_FIRST+0].u_bank.u_data_ram.addr);
            1: ram_addr = (u_dut.u_spad.u_banks.g_ecc[KV_BANK_FIRST+2].u_bank.u_data_ram.addr);
            2: ram_addr = (u_dut.u_spad.u_banks.g_ecc[KV_BANK_FIRST+4].u_bank.u_data_ram.addr);
            default:
            ram_addr = (u_dut.u_spad.u_banks.g_ecc[KV_BANK_FIRST+6].u_bank.u_data_ram.addr);
          endcase
          $display("TB FLIP bias read slot %0d pair %0d RAM address %0d bit %0d cycle=%0d",
                   u_dut.k_rd_slot, u_dut.k_rd_pair, ram_addr, bias_rd_bit, cycle);
          ram_addr = ram_addr ^ (8'(1) << bias_rd_bit);
          case (u_dut.k_rd_slot)
            0: begin
              tick();
              `BIAS_RD_DEPOSIT(KV_BANK_FIRST + 0)
            end
            1: begin
              tick();
              `BIAS_RD_DEPOSIT(KV_BANK_FIRST + 2)
            end
            2: begin
              tick();
              `BIAS_RD_DEPOSIT(KV_BANK_FIRST + 4)
            end
            default: begin
              tick();
              `BIAS_RD_DEPOSIT(KV_BANK_FIRST + 6)
            end
          endcase
          landed = 1'b1;
        end else begin
          tick();
        end
      end
      if (!landed)
        fail(
            $sformatf(
            "no bias pair read after %0d of them within %0d cycles", bias_rd_reads, FLIP_EVENT_LIMIT
            ));
    end
  end

  // Interface log for the landing checks of flip cases (+if_log): one line per transfer on
  // the unit interfaces named in the Architecture chapter, with the cycle in which it is made
  bit if_log;

  initial if_log = $test$plusargs("if_log");

  always @(posedge clk) begin
    if (if_log && settled && rst_n) begin
      if (u_dut.slc_valid && u_dut.slc_ready) $display("TB IF slc %0d %0h", cycle, u_dut.slc_cmd);
      if (u_dut.ktile_valid && u_dut.ktile_ready)
        $display("TB IF ktile %0d %0d %0d", cycle, u_dut.ktile_slot, u_dut.ktile_opset);
      if (u_dut.vtile_valid && u_dut.vtile_ready)
        $display("TB IF vtile %0d %0d %0d", cycle, u_dut.vtile_slot, u_dut.vtile_opset);
      if (u_dut.sc_valid && u_dut.sc_ready)
        $display("TB IF sc %0d %0d %0h", cycle, u_dut.sc_row, u_dut.sc_cmd);
      if (u_dut.p_valid && u_dut.p_ready)
        $display("TB IF p %0d %0d %0h", cycle, u_dut.p_row, u_dut.p_cmd);
      if (u_dut.sa_chk_valid)
        $display("TB IF sa_chk %0d %0d %0d", cycle, u_dut.sa_chk_tag, u_dut.sa_chk_fail);
      if (u_dut.oa_done)
        $display("TB IF oa_done %0d %0d %0d", cycle, u_dut.oa_done_tag, u_dut.oa_done_fail);
      if (u_dut.dw_valid && u_dut.dw_ready)
        $display("TB IF dw %0d %0d %0d %0d", cycle, u_dut.dw_region, u_dut.dw_buf, u_dut.dw_addr);
      if (u_dut.q_rd_en && u_dut.q_rd_gnt)
        $display("TB IF q_rd %0d %0d %0d", cycle, u_dut.q_rd_buf, u_dut.q_rd_addr);
      if (u_dut.k_rd_en && u_dut.k_rd_gnt)
        $display("TB IF k_rd %0d %0d %0d", cycle, u_dut.k_rd_slot, u_dut.k_rd_pair);
      if (u_dut.v_rd_en && u_dut.v_rd_gnt)
        $display("TB IF v_rd %0d %0d %0d", cycle, u_dut.v_rd_slot, u_dut.v_rd_pair);
      if (u_dut.o_rd_en && u_dut.o_rd_gnt)
        $display("TB IF o_rd %0d %0d %0d", cycle, u_dut.o_rd_bank, u_dut.o_rd_addr);
      if (u_dut.n_rd_en && u_dut.n_rd_gnt)
        $display("TB IF n_rd %0d %0d %0d", cycle, u_dut.n_rd_bank, u_dut.n_rd_addr);
      if (u_dut.fill_valid && u_dut.fill_ready)
        $display(
            "TB IF fill %0d %0d %0d %0d", cycle, u_dut.fill_kind, u_dut.fill_buf, u_dut.fill_tile
        );
      if (u_dut.fill_done)
        $display("TB IF fill_done %0d %0d %0d", cycle, u_dut.fill_done_kind, u_dut.fill_done_buf);
      if (u_dut.rd_sum_refetch) $display("TB IF rd_sum_refetch %0d", cycle);
      if (u_dut.rd_par_err) $display("TB IF rd_par_err %0d", cycle);
      if (u_dut.spad_err_double)
        $display(
            "TB IF spad_err_double %0d %0d %0d", cycle, u_dut.spad_err_region, u_dut.spad_err_addr
        );
      if (u_dut.flt_refetch)
        $display(
            "TB IF flt_refetch %0d %0d %0d", cycle, u_dut.flt_refetch_kind, u_dut.flt_refetch_buf
        );
      if (u_dut.flt_replay) $display("TB IF flt_replay %0d", cycle);
    end
  end
`endif

  // Job-queue controller flip: one bit of a flop in either copy, deposited
  // after a chosen cycle from the first doorbell, for the control-state
  // comparison of the safety build
  if (RZF_HAS_SAFETY != 0) begin : g_jq_flip
    initial begin
      string jq_flip;
      int jq_flip_bit;
      longint jq_flip_delay;
      if ($value$plusargs("jq_flip=%s", jq_flip)) begin
        jq_flip_bit   = 0;
        jq_flip_delay = 1000;
        void'($value$plusargs("jq_flip_bit=%d", jq_flip_bit));
        void'($value$plusargs("jq_flip_delay=%d", jq_flip_delay));
        wait (first_doorbell >= 0);
        while (cycle < first_doorbell + jq_flip_delay) tick();
        $display("TB FLIP u_jobq.%s bit %0d cycle=%0d", jq_flip, jq_flip_bit, cycle);
        case (jq_flip)
          "run_masked": u_dut.u_jobq.u_ctrl.run_masked[jq_flip_bit] ^= 1'b1;
          "run_state": u_dut.u_jobq.u_ctrl.run_state[jq_flip_bit] ^= 1'b1;
          "shadow_run_state": u_dut.u_jobq.g_shadow.u_ctrl_shadow.run_state[jq_flip_bit] ^= 1'b1;
          "shadow_ring_head": u_dut.u_jobq.g_shadow.u_ctrl_shadow.ring_head[jq_flip_bit] ^= 1'b1;
          default: fail($sformatf("no job-queue flop %s for jq_flip", jq_flip));
        endcase
      end
    end
  end

  // A stuck shadow input of the read DMA's planner pairs, held from a chosen
  // cycle after the first doorbell to the end of the run
  if (RZF_HAS_SAFETY != 0) begin : g_rd_shadow_stuck
    initial begin
      longint stuck_delay;
      if ($value$plusargs("rd_shadow_stuck=%d", stuck_delay)) begin
        wait (first_doorbell >= 0);
        while (cycle < first_doorbell + stuck_delay) tick();
        $display("TB STUCK u_rdma.ls_inject_shadow cycle=%0d", cycle);
        force u_dut.u_rdma.ls_inject_shadow = 1'b1;
        // The port is forced inside a block that Verilator may inline, so we
        // check that the flip reaches the shadow of both planner pairs
        repeat (2) tick();
        if (!u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.sh_inject ||
            !u_dut.u_rdma.u_issue.u_q_stream.u_plan.g_pair.sh_inject)
          fail("the stuck shadow input does not reach both read-DMA planner pairs");
      end
    end
  end

  // Tile-sum flip: one bit of a K column sum in the read DMA's accumulator copy A, in the
  // first cycle in which a sum of any set (or only the one flipped last) takes a new
  // non-zero value. A cleared set reads zero, so the clear before a refetch pass is not
  // taken for live state. The copies then differ at the fill's comparison, and the
  // refetch that follows must name the expected slot.
  localparam int SUM_ELEMENTS = 384;
  bit sum_flip_request = 1'b0;
  bit sum_flip_same;
  int sum_flip_bit;
  int sum_flip_slot;
  int sum_flip_element = -1;
  longint sum_flip_limit;

  if (RZF_HAS_SAFETY != 0) begin : g_sum_flip
    initial begin
      longint start;
      logic [31:0] previous[SUM_ELEMENTS];
      logic [31:0] value;
      int found;
      forever begin
        wait (sum_flip_request);
        start = cycle;
        foreach (previous[element]) previous[element] = u_dut.u_rdma.g_sum.u_sum.u_copy_a.ksum[element];
        found = -1;
        while (found < 0 && cycle - start <= sum_flip_limit) begin
          tick();
          foreach (previous[element]) begin
            value = u_dut.u_rdma.g_sum.u_sum.u_copy_a.ksum[element];
            if (found < 0 && value != previous[element] && value != 0 &&
                (!sum_flip_same || element == sum_flip_element))
              found = element;
            previous[element] = value;
          end
        end
        if (found < 0) begin
          fail($sformatf("sum_flip: no new K column sum within %0d cycles", sum_flip_limit));
        end else begin
          sum_flip_element = found;
          $display("TB SUM_FLIP ksum[%0d] bit %0d value %08h cycle=%0d", found, sum_flip_bit,
                   u_dut.u_rdma.g_sum.u_sum.u_copy_a.ksum[found], cycle);
          u_dut.u_rdma.g_sum.u_sum.u_copy_a.ksum[found][sum_flip_bit] =
              ~u_dut.u_rdma.g_sum.u_sum.u_copy_a.ksum[found][sum_flip_bit];
          while (!u_dut.rd_sum_refetch && cycle - start <= sum_flip_limit) tick();
          $display("TB SUM_REFETCH %0d slots %b cycle=%0d", u_dut.rd_sum_refetch,
                   u_dut.rd_sum_refetch_slot, cycle);
          if (!u_dut.rd_sum_refetch)
            fail($sformatf("sum_flip: no tile-sum refetch within %0d cycles", sum_flip_limit));
          else if (u_dut.rd_sum_refetch_slot != 4'(1 << sum_flip_slot))
            fail($sformatf("sum_flip: refetch of slots %b, expected slot %0d",
                           u_dut.rd_sum_refetch_slot, sum_flip_slot));
        end
        sum_flip_request = 1'b0;
      end
    end
  end

  // Lockstep pair flips and recovery cost
  //
  // A flip inverts one bit of a named state register of either copy of a pair for the rest of
  // its cycle, as an upset of that flop would. The register names are those of the pairs' unit
  // pages; the flip waits for an event of the job first and, if asked, for the register to
  // take a new value or, in a softmax stage register, for the stage to hold a row, so that it
  // meets live state.
  localparam int LS_TRIGGER_NOW = 0;
  localparam int LS_TRIGGER_COMMIT = 1;
  localparam int LS_TRIGGER_WRITE_BEAT = 2;
  localparam int LS_TRIGGER_FILL = 3;
  localparam int LS_TRIGGER_SLICE = 4;
  localparam int LS_TRIGGER_LAST_COMMIT = 5;
  localparam int LS_TRIGGER_DRAIN = 6;
  localparam int LS_TRIGGER_READ_OPEN = 7;

  // What the flip waits for after its trigger
  localparam int LS_AT_TRIGGER = 0;
  localparam int LS_NEW_VALUE = 1;
  localparam int LS_SOFTMAX_ROW = 2;

  string ls_flip_name;
  int ls_flip_bit;
  int ls_flip_trigger;
  int ls_flip_wait;
  longint ls_flip_limit;
  bit ls_flip_request = 1'b0;

  // Job events that time a flip
  function automatic bit ls_event(int trigger, longint beats_before);
    case (trigger)
      LS_TRIGGER_COMMIT: return u_dut.cmt_valid;
      LS_TRIGGER_WRITE_BEAT: return u_mem.w_beats > beats_before;
      LS_TRIGGER_FILL: return u_dut.fill_valid && u_dut.fill_ready;
      LS_TRIGGER_SLICE: return u_dut.slc_valid && u_dut.slc_ready;
      LS_TRIGGER_LAST_COMMIT: return u_dut.cmt_valid && u_dut.cmt_last;
      LS_TRIGGER_DRAIN: return u_dut.drn_valid && u_dut.drn_ready;
      LS_TRIGGER_READ_OPEN: return data_read_open != '0;
      default: return 1'b1;
    endcase
  endfunction

  // Shadow-input flip of the sequencer pair on a job event (ls_event), DELAY cycles after it,
  // deposited into the fault manager's injection flop as in seq_cmp_at_release. The flip is a
  // spurious job_start of the shadow, whose outputs differ a few cycles later.
  localparam int LS_SHADOW_LATENCY = 16;

  task automatic seq_shadow_at(input int trigger, input int delay, input longint limit);
    longint start, beats_before;
    bit found, seen;
    start = cycle;
    beats_before = longint'(u_mem.w_beats);
    found = trigger == LS_TRIGGER_NOW;
    while (!found && cycle - start <= limit) begin
      found = ls_event(trigger, beats_before);
      if (!found) tick();
    end
    if (!found) begin
      fail($sformatf("seq_shadow_at: trigger %0d not met within %0d cycles", trigger, limit));
      return;
    end
    repeat (delay) tick();
    $display("TB SEQ_SHADOW_AT trigger %0d delay %0d open_reads %h cycle=%0d", trigger, delay,
             data_read_open, cycle);
    u_dut.u_fault.u_inject.ls_inject_shadow[LS_SEQ_PAIR] = 1'b1;
    seen = 1'b0;
    repeat (LS_SHADOW_LATENCY) begin
      tick();
      seen |= u_dut.ls_mismatch[LS_SEQ_PAIR];
    end
    $display("TB SEQ_SHADOW mismatch=%0d cycle=%0d", seen, cycle);
    if (!seen)
      fail($sformatf("the sequencer pair's shadow flip gave no mismatch within %0d cycles",
                     LS_SHADOW_LATENCY));
  endtask

  // Self-test pulses of the lockstep pairs, to time flips against a walk
  longint selftest_pulse[5] = '{default: -1};

  always @(posedge clk) begin
    if (rst_n && settled && u_dut.ls_selftest != '0) begin
      $display("TB SELFTEST_PULSE %b cycle=%0d", u_dut.ls_selftest, cycle);
      for (int i = 0; i < 5; i++) if (u_dut.ls_selftest[i]) selftest_pulse[i] = cycle;
    end
  end

  // Waits for cycle S + DELAY, S being the last self-test pulse of pair UNIT (1 to 5, numbered
  // as in INJ_CTRL), so that the next script line acts in that cycle of the pair's walk. The
  // pulse may have come before the line; a cycle already past fails.
  task automatic wait_selftest(input int unit, input int delay, input longint limit);
    longint start;
    start = cycle;
    if (unit < 1 || unit > 5) begin
      fail($sformatf("wait_selftest: no pair %0d", unit));
      return;
    end
    while (selftest_pulse[unit-1] < 0 && cycle - start <= limit) tick();
    if (selftest_pulse[unit-1] < 0) begin
      fail($sformatf("wait_selftest: no self-test pulse of pair %0d within %0d cycles", unit,
                     limit));
      return;
    end
    while (cycle < selftest_pulse[unit-1] + longint'(delay)) tick();
    $display("TB WAIT_SELFTEST unit %0d pulse=%0d delay %0d cycle=%0d", unit,
             selftest_pulse[unit-1], delay, cycle);
    if (cycle != selftest_pulse[unit-1] + longint'(delay))
      fail($sformatf("wait_selftest: cycle %0d already past the pulse of pair %0d plus %0d", cycle,
                     unit, delay));
  endtask

  // One cycle of a comparator (TARGET 2) or shadow (TARGET 4) injection of pair UNIT, deposited
  // into the fault manager's injection flop as in seq_cmp_at_release, so that it needs no slice
  // issue to time it. The mismatch is logged but not required, because a DMA pair's shadow may
  // take the flip later.
  task automatic pair_inject(input int target, input int unit);
    int first;
    if (unit < 1 || unit > 5 || (target != 2 && target != 4)) begin
      fail($sformatf("pair_inject: no target %0d of pair %0d", target, unit));
      return;
    end
    $display("TB PAIR_INJECT target %0d unit %0d mismatch=%0d cycle=%0d", target, unit,
             u_dut.ls_mismatch[unit-1], cycle);
    if (target == 2) u_dut.u_fault.u_inject.ls_inject_cmp[unit-1] = 1'b1;
    else u_dut.u_fault.u_inject.ls_inject_shadow[unit-1] = 1'b1;
    first = -1;
    for (int i = 1; i <= LS_SHADOW_LATENCY && first < 0; i++) begin
      tick();
      if (u_dut.ls_mismatch[unit-1]) first = i;
    end
    $display("TB PAIR_MISMATCH unit %0d after %0d cycle=%0d", unit, first, cycle);
  endtask

  // Job spans: from a job's first job_start (a restart starts none) to its seq_done
  longint job_begin[$];
  longint job_end[$];
  longint job_slices_begin[$];
  longint job_slices_end[$];

  always @(posedge clk) begin
    if (rst_n && settled) begin
      if (u_dut.job_start && job_begin.size() == job_end.size()) begin
        job_begin.push_back(cycle);
        job_slices_begin.push_back(slices_issued);
      end
      if (u_dut.seq_done && job_end.size() < job_begin.size()) begin
        job_end.push_back(cycle);
        job_slices_end.push_back(slices_issued + longint'(u_dut.slc_valid && u_dut.slc_ready));
      end
    end
  end

  // Cycles and slices of job JOB against those of the same-shaped fault-free job REF
  task automatic job_cost(input int job, input int ref_job, input longint cycle_limit,
                          input longint slice_limit);
    longint cycles, ref_cycles, slices, ref_slices;
    if (job >= job_end.size() || ref_job >= job_end.size()) begin
      fail($sformatf("job_cost: jobs %0d and %0d have not both completed (%0d done)", job, ref_job,
                     job_end.size()));
      return;
    end
    cycles = job_end[job] - job_begin[job];
    ref_cycles = job_end[ref_job] - job_begin[ref_job];
    slices = job_slices_end[job] - job_slices_begin[job];
    ref_slices = job_slices_end[ref_job] - job_slices_begin[ref_job];
    $display("TB JOB_COST job=%0d cycles=%0d slices=%0d ref=%0d ref_cycles=%0d ref_slices=%0d lost=%0d",
             job, cycles, slices, ref_job, ref_cycles, ref_slices, cycles - ref_cycles);
    if (cycles - ref_cycles > cycle_limit)
      fail($sformatf("job %0d lost %0d cycles to its fault, more than %0d", job,
                     cycles - ref_cycles, cycle_limit));
    if (slices - ref_slices > slice_limit)
      fail($sformatf("job %0d re-ran %0d slices, more than %0d", job, slices - ref_slices,
                     slice_limit));
  endtask

  if (RZF_HAS_SAFETY != 0) begin : g_ls_flip
    // Registers by the names that the script uses, in either copy
    function automatic logic [63:0] ls_sample(string name);
      case (name)
        "seq_main_issue_tag": return 64'(u_dut.u_seq.u_main_seq.u_issue.issue_tag);
        "seq_shadow_issue_tag": return 64'(u_dut.u_seq.g_pair.u_shadow_seq.u_issue.issue_tag);
        "seq_main_commit_head": return 64'(u_dut.u_seq.u_main_commit.commit_head);
        "seq_shadow_commit_head": return 64'(u_dut.u_seq.g_pair.u_shadow_commit.commit_head);
        "seq_main_drain_ptr": return 64'(u_dut.u_seq.u_main_seq.drain_ptr);
        "seq_shadow_drain_ptr": return 64'(u_dut.u_seq.g_pair.u_shadow_seq.drain_ptr);
        "seq_main_kvfill_tile": return 64'(u_dut.u_seq.u_main_seq.u_fill.kvfill_tile);
        "seq_shadow_kvfill_tile": return 64'(u_dut.u_seq.g_pair.u_shadow_seq.u_fill.kvfill_tile);
        "rdma_main_plan_tile": return 64'(u_dut.u_rdma.u_issue.u_kv_stream.u_plan.u_main.plan_tile);
        "rdma_shadow_plan_tile": return 64'(u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.plan_tile);
        "rdma_main_walk_row": return 64'(u_dut.u_rdma.u_issue.u_kv_stream.u_plan.u_main.walk_row);
        "rdma_shadow_walk_row": return 64'(u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.walk_row);
        "wdma_main_addr_row": return 64'(u_dut.u_wdma.u_addr_pair.u_main.addr_row_s1);
        "wdma_shadow_addr_row": return 64'(u_dut.u_wdma.u_addr_pair.g_pair.u_shadow.addr_row_s1);
        "softmax_main_m_new": return 64'(u_dut.u_softmax.u_main.sm_m_new_s6);
        "softmax_shadow_m_new": return 64'(u_dut.u_softmax.g_pair.u_shadow.sm_m_new_s6);
        "norm_main_rd_addr": return 64'(u_dut.u_norm.g_pair.u_main.nrm_rd_addr);
        "norm_shadow_rd_addr": return 64'(u_dut.u_norm.g_pair.u_shadow.nrm_rd_addr);
        "seq_main_issue_tile": return 64'(u_dut.u_seq.u_main_seq.u_issue.issue_tile);
        "seq_shadow_issue_tile": return 64'(u_dut.u_seq.g_pair.u_shadow_seq.u_issue.issue_tile);
        "rdma_main_seg_addr": return 64'(u_dut.u_rdma.u_issue.u_kv_stream.u_plan.u_main.seg_addr);
        "rdma_shadow_seg_addr": return 64'(u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.seg_addr);
        "wdma_main_addr_sum": return 64'(u_dut.u_wdma.u_addr_pair.u_main.addr_sum_s6);
        "wdma_shadow_addr_sum": return 64'(u_dut.u_wdma.u_addr_pair.g_pair.u_shadow.addr_sum_s6);
        "softmax_main_x": return 64'(u_dut.u_softmax.u_main.sm_x_s6);
        "softmax_shadow_x": return 64'(u_dut.u_softmax.g_pair.u_shadow.sm_x_s6);
        "norm_main_fill_word": return 64'(u_dut.u_norm.g_pair.u_main.nrm_fill_word);
        "norm_shadow_fill_word": return 64'(u_dut.u_norm.g_pair.u_shadow.nrm_fill_word);
        default: return '0;
      endcase
    endfunction
    function automatic int ls_width(string name);
      case (name)
        "seq_main_issue_tag": return $bits(u_dut.u_seq.u_main_seq.u_issue.issue_tag);
        "seq_shadow_issue_tag": return $bits(u_dut.u_seq.g_pair.u_shadow_seq.u_issue.issue_tag);
        "seq_main_commit_head": return $bits(u_dut.u_seq.u_main_commit.commit_head);
        "seq_shadow_commit_head": return $bits(u_dut.u_seq.g_pair.u_shadow_commit.commit_head);
        "seq_main_drain_ptr": return $bits(u_dut.u_seq.u_main_seq.drain_ptr);
        "seq_shadow_drain_ptr": return $bits(u_dut.u_seq.g_pair.u_shadow_seq.drain_ptr);
        "seq_main_kvfill_tile": return $bits(u_dut.u_seq.u_main_seq.u_fill.kvfill_tile);
        "seq_shadow_kvfill_tile": return $bits(u_dut.u_seq.g_pair.u_shadow_seq.u_fill.kvfill_tile);
        "rdma_main_plan_tile": return $bits(u_dut.u_rdma.u_issue.u_kv_stream.u_plan.u_main.plan_tile);
        "rdma_shadow_plan_tile": return $bits(u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.plan_tile);
        "rdma_main_walk_row": return $bits(u_dut.u_rdma.u_issue.u_kv_stream.u_plan.u_main.walk_row);
        "rdma_shadow_walk_row": return $bits(u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.walk_row);
        "wdma_main_addr_row": return $bits(u_dut.u_wdma.u_addr_pair.u_main.addr_row_s1);
        "wdma_shadow_addr_row": return $bits(u_dut.u_wdma.u_addr_pair.g_pair.u_shadow.addr_row_s1);
        "softmax_main_m_new": return $bits(u_dut.u_softmax.u_main.sm_m_new_s6);
        "softmax_shadow_m_new": return $bits(u_dut.u_softmax.g_pair.u_shadow.sm_m_new_s6);
        "norm_main_rd_addr": return $bits(u_dut.u_norm.g_pair.u_main.nrm_rd_addr);
        "norm_shadow_rd_addr": return $bits(u_dut.u_norm.g_pair.u_shadow.nrm_rd_addr);
        "seq_main_issue_tile": return $bits(u_dut.u_seq.u_main_seq.u_issue.issue_tile);
        "seq_shadow_issue_tile": return $bits(u_dut.u_seq.g_pair.u_shadow_seq.u_issue.issue_tile);
        "rdma_main_seg_addr": return $bits(u_dut.u_rdma.u_issue.u_kv_stream.u_plan.u_main.seg_addr);
        "rdma_shadow_seg_addr": return $bits(u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.seg_addr);
        "wdma_main_addr_sum": return $bits(u_dut.u_wdma.u_addr_pair.u_main.addr_sum_s6);
        "wdma_shadow_addr_sum": return $bits(u_dut.u_wdma.u_addr_pair.g_pair.u_shadow.addr_sum_s6);
        "softmax_main_x": return $bits(u_dut.u_softmax.u_main.sm_x_s6);
        "softmax_shadow_x": return $bits(u_dut.u_softmax.g_pair.u_shadow.sm_x_s6);
        "norm_main_fill_word": return $bits(u_dut.u_norm.g_pair.u_main.nrm_fill_word);
        "norm_shadow_fill_word": return $bits(u_dut.u_norm.g_pair.u_shadow.nrm_fill_word);
        default: return 0;
      endcase
    endfunction
    task automatic ls_invert(string name, int index);
      case (name)
        "seq_main_issue_tag": u_dut.u_seq.u_main_seq.u_issue.issue_tag[index] = ~u_dut.u_seq.u_main_seq.u_issue.issue_tag[index];
        "seq_shadow_issue_tag": u_dut.u_seq.g_pair.u_shadow_seq.u_issue.issue_tag[index] = ~u_dut.u_seq.g_pair.u_shadow_seq.u_issue.issue_tag[index];
        "seq_main_commit_head": u_dut.u_seq.u_main_commit.commit_head[index] = ~u_dut.u_seq.u_main_commit.commit_head[index];
        "seq_shadow_commit_head": u_dut.u_seq.g_pair.u_shadow_commit.commit_head[index] = ~u_dut.u_seq.g_pair.u_shadow_commit.commit_head[index];
        "seq_main_drain_ptr": u_dut.u_seq.u_main_seq.drain_ptr[index] = ~u_dut.u_seq.u_main_seq.drain_ptr[index];
        "seq_shadow_drain_ptr": u_dut.u_seq.g_pair.u_shadow_seq.drain_ptr[index] = ~u_dut.u_seq.g_pair.u_shadow_seq.drain_ptr[index];
        "seq_main_kvfill_tile": u_dut.u_seq.u_main_seq.u_fill.kvfill_tile[index] = ~u_dut.u_seq.u_main_seq.u_fill.kvfill_tile[index];
        "seq_shadow_kvfill_tile": u_dut.u_seq.g_pair.u_shadow_seq.u_fill.kvfill_tile[index] = ~u_dut.u_seq.g_pair.u_shadow_seq.u_fill.kvfill_tile[index];
        "rdma_main_plan_tile": u_dut.u_rdma.u_issue.u_kv_stream.u_plan.u_main.plan_tile[index] = ~u_dut.u_rdma.u_issue.u_kv_stream.u_plan.u_main.plan_tile[index];
        "rdma_shadow_plan_tile": u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.plan_tile[index] = ~u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.plan_tile[index];
        "rdma_main_walk_row": u_dut.u_rdma.u_issue.u_kv_stream.u_plan.u_main.walk_row[index] = ~u_dut.u_rdma.u_issue.u_kv_stream.u_plan.u_main.walk_row[index];
        "rdma_shadow_walk_row": u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.walk_row[index] = ~u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.walk_row[index];
        "wdma_main_addr_row": u_dut.u_wdma.u_addr_pair.u_main.addr_row_s1[index] = ~u_dut.u_wdma.u_addr_pair.u_main.addr_row_s1[index];
        "wdma_shadow_addr_row": u_dut.u_wdma.u_addr_pair.g_pair.u_shadow.addr_row_s1[index] = ~u_dut.u_wdma.u_addr_pair.g_pair.u_shadow.addr_row_s1[index];
        "softmax_main_m_new": u_dut.u_softmax.u_main.sm_m_new_s6[index] = ~u_dut.u_softmax.u_main.sm_m_new_s6[index];
        "softmax_shadow_m_new": u_dut.u_softmax.g_pair.u_shadow.sm_m_new_s6[index] = ~u_dut.u_softmax.g_pair.u_shadow.sm_m_new_s6[index];
        "norm_main_rd_addr": u_dut.u_norm.g_pair.u_main.nrm_rd_addr[index] = ~u_dut.u_norm.g_pair.u_main.nrm_rd_addr[index];
        "norm_shadow_rd_addr": u_dut.u_norm.g_pair.u_shadow.nrm_rd_addr[index] = ~u_dut.u_norm.g_pair.u_shadow.nrm_rd_addr[index];
        "seq_main_issue_tile": u_dut.u_seq.u_main_seq.u_issue.issue_tile[index] = ~u_dut.u_seq.u_main_seq.u_issue.issue_tile[index];
        "seq_shadow_issue_tile": u_dut.u_seq.g_pair.u_shadow_seq.u_issue.issue_tile[index] = ~u_dut.u_seq.g_pair.u_shadow_seq.u_issue.issue_tile[index];
        "rdma_main_seg_addr": u_dut.u_rdma.u_issue.u_kv_stream.u_plan.u_main.seg_addr[index] = ~u_dut.u_rdma.u_issue.u_kv_stream.u_plan.u_main.seg_addr[index];
        "rdma_shadow_seg_addr": u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.seg_addr[index] = ~u_dut.u_rdma.u_issue.u_kv_stream.u_plan.g_pair.u_shadow.seg_addr[index];
        "wdma_main_addr_sum": u_dut.u_wdma.u_addr_pair.u_main.addr_sum_s6[index] = ~u_dut.u_wdma.u_addr_pair.u_main.addr_sum_s6[index];
        "wdma_shadow_addr_sum": u_dut.u_wdma.u_addr_pair.g_pair.u_shadow.addr_sum_s6[index] = ~u_dut.u_wdma.u_addr_pair.g_pair.u_shadow.addr_sum_s6[index];
        "softmax_main_x": u_dut.u_softmax.u_main.sm_x_s6[index] = ~u_dut.u_softmax.u_main.sm_x_s6[index];
        "softmax_shadow_x": u_dut.u_softmax.g_pair.u_shadow.sm_x_s6[index] = ~u_dut.u_softmax.g_pair.u_shadow.sm_x_s6[index];
        "norm_main_fill_word": u_dut.u_norm.g_pair.u_main.nrm_fill_word[index] = ~u_dut.u_norm.g_pair.u_main.nrm_fill_word[index];
        "norm_shadow_fill_word": u_dut.u_norm.g_pair.u_shadow.nrm_fill_word[index] = ~u_dut.u_norm.g_pair.u_shadow.nrm_fill_word[index];
        default: ;
      endcase
    endtask
    // Rows in the softmax stages of each copy. The pipeline moves as a whole and takes no row
    // while it holds, so after LS_ROW_RUN back-to-back sc transfers stages 0 to LS_ROW_RUN - 1
    // all hold a row. The shadow's sc handshake is its own, two cycles after the main copy's.
    localparam int LS_ROW_RUN = 10;
    int sm_main_run;
    int sm_shadow_run;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sm_main_run   <= 0;
        sm_shadow_run <= 0;
      end else begin
        sm_main_run <= u_dut.u_softmax.u_main.sc_valid && u_dut.u_softmax.u_main.sc_ready ?
            sm_main_run + 1 : 0;
        sm_shadow_run <= u_dut.u_softmax.g_pair.u_shadow.sc_valid &&
            u_dut.u_softmax.g_pair.u_shadow.sc_ready ? sm_shadow_run + 1 : 0;
      end
    end

    function automatic bit ls_row_held(string name);
      case (name)
        "softmax_main_m_new", "softmax_main_x": return sm_main_run >= LS_ROW_RUN;
        "softmax_shadow_m_new", "softmax_shadow_x": return sm_shadow_run >= LS_ROW_RUN;
        default: return 1'b0;
      endcase
    endfunction

    initial begin
      longint start, beats_before;
      logic [63:0] previous_value;
      bit found;
      forever begin
        wait (ls_flip_request);
        start = cycle;
        beats_before = longint'(u_mem.w_beats);
        if (ls_width(ls_flip_name) == 0 || ls_flip_bit >= ls_width(ls_flip_name)) begin
          fail($sformatf("ls_flip: no register %s with bit %0d", ls_flip_name, ls_flip_bit));
          ls_flip_request = 1'b0;
          continue;
        end
        found = ls_flip_trigger == LS_TRIGGER_NOW;
        while (!found && cycle - start <= ls_flip_limit) begin
          found = ls_event(ls_flip_trigger, beats_before);
          if (!found) tick();
        end
        if (found && ls_flip_wait == LS_NEW_VALUE) begin
          previous_value = ls_sample(ls_flip_name);
          tick();
          while (ls_sample(ls_flip_name) == previous_value && cycle - start <= ls_flip_limit) begin
            previous_value = ls_sample(ls_flip_name);
            tick();
          end
          found = ls_sample(ls_flip_name) != previous_value;
        end
        if (found && ls_flip_wait == LS_SOFTMAX_ROW) begin
          found = ls_row_held(ls_flip_name);
          while (!found && cycle - start <= ls_flip_limit) begin
            tick();
            found = ls_row_held(ls_flip_name);
          end
        end
        if (!found) begin
          fail($sformatf("ls_flip %s: trigger %0d and wait %0d not met within %0d cycles",
                         ls_flip_name, ls_flip_trigger, ls_flip_wait, ls_flip_limit));
        end else begin
          $display("TB LS_FLIP %s bit %0d value %0h trigger %0d cycle=%0d", ls_flip_name,
                   ls_flip_bit, ls_sample(ls_flip_name), ls_flip_trigger, cycle);
          // The copy's own invariants and those of the units it feeds no longer hold once it is
          // upset, so the bound checkers of the engine stay off to the end of the run
          $assertoff(0, u_dut);
          ls_invert(ls_flip_name, ls_flip_bit);
        end
        ls_flip_request = 1'b0;
      end
    end
  end

  // Release-queue flips of the sequencer pair: one bit of the head entry (rel_entry[0]) of the
  // fill queue (QUEUE 0) or the drain queue (QUEUE 1), inverted while the head waits for its
  // verdict (WHEN 0: a command held, none offered) or for the consumer (WHEN 1: offered, ready
  // low). The head must then fail its parity, so nothing may be offered until the pair's
  // mismatch. RECOVERY is what the fault manager must do next, 0 a reload and 1 a restart.
  localparam int REL_FILL = 0;
  localparam int REL_WHEN_VERDICT = 0;
  localparam int REL_RECOVERY_RELOAD = 0;
  localparam longint REL_RECOVERY_LIMIT = 20000;

  int rel_flip_queue;
  int rel_flip_when;
  int rel_flip_bit;
  int rel_flip_recovery;
  longint rel_flip_limit;
  bit rel_flip_request = 1'b0;

  if (RZF_HAS_SAFETY != 0) begin : g_rel_flip
    function automatic int rel_count(int queue);
      return queue == REL_FILL ? int'(u_dut.u_seq.g_pair.u_fill_release.rel_count) :
          int'(u_dut.u_seq.g_pair.u_drn_release.rel_count);
    endfunction

    function automatic int rel_width(int queue);
      return queue == REL_FILL ? $bits(u_dut.u_seq.g_pair.u_fill_release.rel_entry[0]) :
          $bits(u_dut.u_seq.g_pair.u_drn_release.rel_entry[0]);
    endfunction

    function automatic bit rel_offered(int queue);
      return queue == REL_FILL ? u_dut.fill_valid : u_dut.drn_valid;
    endfunction

    function automatic bit rel_ready(int queue);
      return queue == REL_FILL ? u_dut.fill_ready : u_dut.drn_ready;
    endfunction

    function automatic bit rel_waiting(int queue, int when);
      if (when == REL_WHEN_VERDICT) return rel_count(queue) != 0 && !rel_offered(queue);
      return rel_offered(queue) && !rel_ready(queue);
    endfunction

    initial begin
      longint start, flipped;
      bit found, offered, taken, mismatch, reload, restart;
      forever begin
        wait (rel_flip_request);
        start = cycle;
        if (rel_flip_bit >= rel_width(rel_flip_queue)) begin
          fail($sformatf("rel_flip: queue %0d has no bit %0d", rel_flip_queue, rel_flip_bit));
          rel_flip_request = 1'b0;
          continue;
        end

        found = rel_waiting(rel_flip_queue, rel_flip_when);
        while (!found && cycle - start <= rel_flip_limit) begin
          tick();
          found = rel_waiting(rel_flip_queue, rel_flip_when);
        end
        if (!found) begin
          fail($sformatf("rel_flip: queue %0d never waited (%0d) within %0d cycles",
                         rel_flip_queue, rel_flip_when, rel_flip_limit));
          rel_flip_request = 1'b0;
          continue;
        end

        $display("TB REL_FLIP queue %0d when %0d bit %0d count %0d cycle=%0d", rel_flip_queue,
                 rel_flip_when, rel_flip_bit, rel_count(rel_flip_queue), cycle);
        flipped = cycle;
        if (rel_flip_queue == REL_FILL)
          u_dut.u_seq.g_pair.u_fill_release.rel_entry[0][rel_flip_bit] =
              ~u_dut.u_seq.g_pair.u_fill_release.rel_entry[0][rel_flip_bit];
        else
          u_dut.u_seq.g_pair.u_drn_release.rel_entry[0][rel_flip_bit] =
              ~u_dut.u_seq.g_pair.u_drn_release.rel_entry[0][rel_flip_bit];

        // Let the queue's outputs settle on the flipped head before they are read
        #DRIVE_SKEW;
        offered = 1'b0;
        taken = 1'b0;
        mismatch = 1'b0;
        while (!mismatch && cycle - flipped < longint'(LS_SHADOW_LATENCY)) begin
          offered |= rel_offered(rel_flip_queue);
          taken |= rel_offered(rel_flip_queue) && rel_ready(rel_flip_queue);
          tick();
          mismatch = u_dut.ls_mismatch[LS_SEQ_PAIR];
        end
        $display("TB REL_FLIP mismatch=%0d offered=%0d taken=%0d cycle=%0d", mismatch, offered,
                 taken, cycle);
        if (!mismatch)
          fail($sformatf("rel_flip: no mismatch of the sequencer pair within %0d cycles",
                         LS_SHADOW_LATENCY));
        if (offered)
          fail($sformatf("rel_flip: the flipped command was offered%s before the mismatch",
                         taken ? " and taken" : ""));

        reload  = 1'b0;
        restart = 1'b0;
        start   = cycle;
        while (!reload && !restart && cycle - start <= REL_RECOVERY_LIMIT) begin
          tick();
          reload  = u_dut.flt_reload;
          restart = u_dut.flt_restart;
        end
        $display("TB REL_FLIP reload=%0d restart=%0d cycle=%0d", reload, restart, cycle);
        if (!reload && !restart)
          fail($sformatf("rel_flip: no reload or restart within %0d cycles of the mismatch",
                         REL_RECOVERY_LIMIT));
        else if (restart == (rel_flip_recovery == REL_RECOVERY_RELOAD))
          fail($sformatf("rel_flip: %s, expected %s", restart ? "restart" : "reload",
                         rel_flip_recovery == REL_RECOVERY_RELOAD ? "a reload" : "a restart"));
        rel_flip_request = 1'b0;
      end
    end
  end

  // Host script
  string script_file;

  // $sscanf returns -1 when the line ends early, so count the words instead
  function automatic int count_words(string line);
    int words;
    bit in_word;
    words   = 0;
    in_word = 1'b0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r") begin
        in_word = 1'b0;
      end else if (!in_word) begin
        in_word = 1'b1;
        words++;
      end
    end
    return words;
  endfunction

  task automatic run_script(string path);
    int fd, fields;
    string line, op, text;
    logic [63:0] arg[5];
    logic [31:0] data;
    logic [1:0] resp_unused;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open script %s", path));
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 2 || line[0] == "#") continue;
      foreach (arg[i]) arg[i] = '0;
      void'($sscanf(line, "%s %h %h %h %h %h", op, arg[0], arg[1], arg[2], arg[3], arg[4]));
      fields = count_words(line);
      case (op)
        "write": begin
          if (fields < 3) fail($sformatf("bad script line: %s", line));
          reg_write(arg[0][11:0], arg[1][31:0], fields > 3 ? arg[2][3:0] : 4'hF,
                    fields > 4 ? arg[3][1:0] : RESP_OKAY);
        end
        "read": begin
          reg_read(arg[0][11:0], data, fields > 4 ? arg[3][1:0] : RESP_OKAY);
          if (fields > 2) begin
            logic [31:0] mask;
            mask = fields > 3 ? arg[2][31:0] : 32'hFFFF_FFFF;
            if ((data & mask) != (arg[1][31:0] & mask))
              fail($sformatf(
                   "read %03h: %08h, expected %08h under mask %08h",
                   arg[0][11:0],
                   data,
                   arg[1][31:0],
                   mask
                   ));
          end
        end
        "poll": begin
          longint start;
          start = cycle;
          do begin
            axil_read(arg[0][11:0], data, resp_unused);
            if (cycle - start > longint'(arg[3])) begin
              fail($sformatf(
                   "poll %03h for %08h under %08h timed out",
                   arg[0][11:0],
                   arg[2][31:0],
                   arg[1][31:0]
                   ));
              break;
            end
          end while ((data & arg[1][31:0]) != arg[2][31:0]);
          $display("TB READ %03h %08h 0 cycle=%0d", arg[0][11:0], data, cycle);
        end
        "poll_ne": begin
          longint start;
          start = cycle;
          do begin
            axil_read(arg[0][11:0], data, resp_unused);
            if (cycle - start > longint'(arg[3])) begin
              fail($sformatf(
                   "poll %03h away from %08h under %08h timed out",
                   arg[0][11:0],
                   arg[2][31:0],
                   arg[1][31:0]
                   ));
              break;
            end
          end while ((data & arg[1][31:0]) == arg[2][31:0]);
          $display("TB READ %03h %08h 0 cycle=%0d", arg[0][11:0], data, cycle);
        end
        "memw": begin
          logic [ 39:0] line_addr;
          logic [511:0] line_data;
          void'($sscanf(line, "%s %h %h", op, line_addr, line_data));
          if (fields != 3 || line_addr[5:0] != 0) fail($sformatf("bad script line: %s", line));
          else u_mem.mem[line_addr[39:6]] = line_data;
        end
        "irq": begin
          longint start;
          start = cycle;
          while (!irq && cycle - start <= longint'(arg[0])) tick();
          if (!irq) fail($sformatf("no interrupt within %0d cycles", arg[0]));
          reg_read(REG_IRQ_STATUS, data);
          $display("TB IRQ %08h cycle=%0d", data, cycle);
          if (fields > 2) begin
            logic [31:0] mask;
            mask = fields > 3 ? arg[2][31:0] : 32'hFFFF_FFFF;
            if ((data & mask) != (arg[1][31:0] & mask))
              fail($sformatf(
                   "IRQ_STATUS %08h, expected %08h under mask %08h", data, arg[1][31:0], mask));
          end
          reg_write(REG_IRQ_STATUS, data);
        end
        "irq_level": begin
          // irq is registered, so let the last register write settle first
          repeat (3) tick();
          if (irq != arg[0][0]) fail($sformatf("irq is %b, expected %b", irq, arg[0][0]));
        end
        "doorbell": begin
          $display("TB DOORBELL %0h cycle=%0d", arg[0][31:0], cycle);
          if (first_doorbell < 0) first_doorbell = cycle;
          reg_write(REG_RING_TAIL, arg[0][31:0]);
        end
        "wait_slices": begin
          longint start;
          start = cycle;
          while (slices_issued < longint'(arg[0]) && cycle - start <= longint'(arg[1])) tick();
          if (slices_issued < longint'(arg[0]))
            fail($sformatf("wait_slices %0d timed out", arg[0]));
          $display("TB wait_slices slices=%0d cycle=%0d", slices_issued, cycle);
        end
        "wait_fc": begin
          longint start;
          start = cycle;
          while (fc_events < int'(arg[0]) && cycle - start <= longint'(arg[1])) tick();
          if (fc_events < int'(arg[0])) fail($sformatf("wait_fc %0d timed out", arg[0]));
          $display("TB wait_fc events=%0d cycle=%0d", fc_events, cycle);
        end
        "wait":   repeat (int'(arg[0])) tick();
        "reset": begin
          rst_n = 1'b0;
          repeat (int'(arg[0])) tick();
          rst_n = 1'b1;
          $display("TB RESET released cycle=%0d", cycle);
        end
        "mark": begin
          void'($sscanf(line, "%s %s", op, text));
          $display("TB MARK %s cycle=%0d", text, cycle);
        end
        "perf": begin
          logic [31:0] high;
          for (int i = 0; i < PERF_COUNTERS; i++) begin
            reg_read(REG_PERF_FIRST + 12'(8 * i), data);
            reg_read(REG_PERF_FIRST + 12'(8 * i + 4), high);
            $display("TB PERF %03h %0d cycle=%0d", REG_PERF_FIRST + 12'(8 * i), {high, data},
                     cycle);
          end
        end
        "wait_ar", "wait_w": begin
          longint start;
          start = cycle;
          while ((op == "wait_ar" ? u_mem.ar_count : u_mem.w_beats) < longint'(arg[0]) &&
                 cycle - start <= longint'(arg[1]))
          tick();
          if ((op == "wait_ar" ? u_mem.ar_count : u_mem.w_beats) < longint'(arg[0]))
            fail($sformatf("%s %0d timed out", op, arg[0]));
          $display("TB %s reads=%0d write_beats=%0d cycle=%0d", op, u_mem.ar_count, u_mem.w_beats,
                   cycle);
        end
        "wait_ar_in": begin
          // wait_ar_in LO HI LIMIT: the next read request at an address in [LO, HI)
          longint start, hits;
          start = cycle;
          ar_watch_lo = arg[0][39:0];
          ar_watch_hi = arg[1][39:0];
          hits = ar_watch_hits;
          while (ar_watch_hits == hits && cycle - start <= longint'(arg[2])) tick();
          if (ar_watch_hits == hits)
            fail($sformatf("wait_ar_in %010h %010h timed out", arg[0][39:0], arg[1][39:0]));
          $display("TB wait_ar_in reads=%0d cycle=%0d", u_mem.ar_count, cycle);
        end
        "hold_reads": begin
          // Reads accepted from here on return after this many cycles
          if (saved_rd_latency < 0) saved_rd_latency = u_mem.rd_latency;
          u_mem.rd_latency = int'(arg[0]);
          $display("TB hold_reads latency=%0d cycle=%0d", u_mem.rd_latency, cycle);
        end
        "hold_writes": begin
          if (saved_w_ready_pct < 0) saved_w_ready_pct = u_mem.w_ready_pct;
          u_mem.w_ready_pct = 0;
          $display("TB hold_writes cycle=%0d", cycle);
        end
        "w_ready": begin
          u_mem.w_ready_pct = int'(arg[0]);
          $display("TB w_ready pct=%0d cycle=%0d", u_mem.w_ready_pct, cycle);
        end
        "release": begin
          if (saved_rd_latency >= 0) u_mem.rd_latency = saved_rd_latency;
          if (saved_w_ready_pct >= 0) u_mem.w_ready_pct = saved_w_ready_pct;
          saved_rd_latency  = -1;
          saved_w_ready_pct = -1;
          $display("TB release cycle=%0d", cycle);
        end
        "wait_inject": begin
          longint start;
          start = cycle;
          while (injects_sent < int'(arg[0]) && cycle - start <= longint'(arg[1])) tick();
          if (injects_sent < int'(arg[0])) fail($sformatf("wait_inject %0d timed out", arg[0]));
          $display("TB wait_inject injections=%0d cycle=%0d", injects_sent, cycle);
        end
        "inject_until_fatal": begin
          // inject_until_fatal CTRL LIMIT MOST: INJ_CTRL armed again as soon as each request
          // is sent, until the fatal indication; an arming left over then is cleared
          longint start;
          int sent, requests;
          start = cycle;
          sent  = 0;
          while (!fc_fatal_p && sent < int'(arg[2]) && cycle - start <= longint'(arg[1])) begin
            requests = injects_sent;
            reg_write(REG_INJ_CTRL, arg[0][31:0]);
            while (injects_sent == requests && !fc_fatal_p && cycle - start <= longint'(arg[1]))
              tick();
            if (injects_sent != requests) sent++;
          end
          $display("TB INJECT_LOOP sent=%0d fatal=%0d cycle=%0d", sent, fc_fatal_p, cycle);
          if (!fc_fatal_p) fail($sformatf("no fatal indication after %0d injections", sent));
          reg_write(REG_INJ_CTRL, 32'h0);
        end
        "bus_idle": begin
          if (!u_mem.idle())
            fail($sformatf(
                 "AXI traffic still in flight: %0d reads, %0d addresses, %0d beats",
                 u_mem.rd_q.size(),
                 u_mem.aw_q.size(),
                 u_mem.w_q.size()
                 ));
        end
        "faults": fault_free = !arg[0][0];
        "data_reads": begin
          data_read_lo = arg[0][39:0];
          data_read_hi = arg[1][39:0];
        end
        "wdma_stuck": begin
          // Stuck-at-1 of one address bit of the write DMA's main address
          // generator, from here to the end of the run
          automatic int stuck_bit = int'(arg[0]);
          $display("TB WDMA_STUCK bit %0d cycle=%0d", stuck_bit, cycle);
          fork
            forever begin
              @(negedge clk);
              u_dut.u_wdma.u_addr_pair.u_main.addr_sum_s6[stuck_bit] = 1'b1;
            end
          join_none
        end
        "desc_flip": begin
          // Bits of one codeword of the job queue's running descriptor copy
          automatic int codeword = int'(arg[0]);
          $display("TB DESC_FLIP codeword %0d mask %0h cycle=%0d", codeword, arg[1], cycle);
          u_dut.u_jobq.u_store.store_run_data[64*codeword+:64] ^= arg[1];
        end
        "sum_flip": begin
          // sum_flip SAME BIT SLOT LIMIT
          if (fields != 5 || RZF_HAS_SAFETY == 0) begin
            fail($sformatf("bad script line or no tile sums in this build: %s", line));
          end else begin
            sum_flip_same = arg[0][0];
            sum_flip_bit = int'(arg[1][4:0]);
            sum_flip_slot = int'(arg[2][1:0]);
            sum_flip_limit = longint'(arg[3]);
            sum_flip_request = 1'b1;
            wait (!sum_flip_request);
          end
        end
        "misdirect": misdirect(int'(arg[0]), arg[1][2:0], arg[2][2:0], longint'(arg[3]));
        "seq_cmp_at_release": seq_cmp_at_release(longint'(arg[0]));
        "seq_shadow_at": seq_shadow_at(int'(arg[0]), int'(arg[1]), longint'(arg[2]));
        "wait_selftest": wait_selftest(int'(arg[0]), int'(arg[1]), longint'(arg[2]));
        "pair_inject": pair_inject(int'(arg[0]), int'(arg[1]));
        "overlap_at": overlap_at(int'(arg[0]), int'(arg[1]), int'(arg[2]), longint'(arg[3]));
        "arm_copy": arm_copy(int'(arg[0]), int'(arg[1]), arg[2][31:0], longint'(arg[3]));

        // Lockstep pair flips and recovery cost
        "ls_flip": begin
          // ls_flip NAME BIT TRIGGER WAIT LIMIT
          logic [63:0] flip_arg[4];
          foreach (flip_arg[i]) flip_arg[i] = '0;
          void'($sscanf(line, "%s %s %h %h %h %h", op, text, flip_arg[0], flip_arg[1], flip_arg[2],
                        flip_arg[3]));
          if (fields != 6 || RZF_HAS_SAFETY == 0) begin
            fail($sformatf("bad script line or no lockstep pairs in this build: %s", line));
          end else begin
            ls_flip_name = text;
            ls_flip_bit = int'(flip_arg[0]);
            ls_flip_trigger = int'(flip_arg[1]);
            ls_flip_wait = int'(flip_arg[2]);
            ls_flip_limit = longint'(flip_arg[3]);
            ls_flip_request = 1'b1;
            wait (!ls_flip_request);
          end
        end
        "rel_flip": begin
          // rel_flip QUEUE WHEN BIT RECOVERY LIMIT
          if (fields != 6 || RZF_HAS_SAFETY == 0) begin
            fail($sformatf("bad script line or no release queues in this build: %s", line));
          end else begin
            rel_flip_queue = int'(arg[0]);
            rel_flip_when = int'(arg[1]);
            rel_flip_bit = int'(arg[2]);
            rel_flip_recovery = int'(arg[3]);
            rel_flip_limit = longint'(arg[4]);
            rel_flip_request = 1'b1;
            wait (!rel_flip_request);
          end
        end
        "job_cost": job_cost(int'(arg[0]), int'(arg[1]), longint'(arg[2]), longint'(arg[3]));
        "finish": begin
          repeat (4) tick();
          finish_test();
          break;
        end
        default:  fail($sformatf("bad script line: %s", line));
      endcase
    end
    if (op != "finish") begin
      fail("script ended without finish");
      finish_test();
    end
    $fclose(fd);
  endtask

  initial begin
    int reset_cycles;
    errors = 0;
    engine_resets = 0;
    cycle = 0;
    settled = 1'b0;
    fault_free = 1'b1;
    rst_n = 1'b1;
    s_axil_awvalid = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awprot = '0;
    s_axil_wvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_bready = 1'b0;
    s_axil_arvalid = 1'b0;
    s_axil_araddr = '0;
    s_axil_arprot = '0;
    s_axil_rready = 1'b0;
    reset_cycles = 10;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("reset_cycles=%d", reset_cycles));
    if (!$value$plusargs("script=%s", script_file)) begin
      fail("no +script= given");
      finish_test();
    end

    // Power up: a reset flop whose random initial value already reads as reset sees no
    // edge, and would keep a random state until its first clock. So we clock the
    // synchronizer to its released state first, with assertions off and the memory
    // held in reset, and only then assert rst_n, which every reset flop now sees.
    $assertoff;
    repeat (POWER_UP_EDGES) tick();
    rst_n = 1'b0;
    tick();
    settled = 1'b1;
    $asserton;
    repeat (reset_cycles) tick();
    rst_n = 1'b1;
    run_script(script_file);
  end

endmodule
