// Register file over AXI4-Lite: reset values, access types, strobes, latches
module tb_regs_map #(
    parameter int RZF_HAS_FP8 = 1,
    parameter int RZF_HAS_BIAS = 1,
    parameter int RZF_HAS_SAFETY = 1
);

  // Register map of the Interface chapter
  localparam int R_ID = 'h000;
  localparam int R_VERSION = 'h004;
  localparam int R_BUILD_CFG = 'h008;
  localparam int R_CTRL = 'h010;
  localparam int R_STATUS = 'h014;
  localparam int R_IRQ_STATUS = 'h018;
  localparam int R_IRQ_ENABLE = 'h01C;
  localparam int R_RING_BASE_LO = 'h020;
  localparam int R_RING_BASE_HI = 'h024;
  localparam int R_RING_SIZE = 'h028;
  localparam int R_RING_HEAD = 'h02C;
  localparam int R_RING_TAIL = 'h030;
  localparam int R_JOBS_DONE = 'h034;
  localparam int R_LAST_STATUS = 'h038;
  localparam int R_LAST_ERR_LO = 'h03C;
  localparam int R_LAST_ERR_HI = 'h040;
  localparam int R_FAULT_STATUS = 'h100;
  localparam int R_FAULT_CAUSE = 'h104;
  localparam int R_FAULT_CORRECTED = 'h108;
  localparam int R_FAULT_RECOVERED = 'h10C;
  localparam int R_FAULT_REFETCHED = 'h110;
  localparam int R_FAULT_ECC_ADDR = 'h114;
  localparam int R_WATCHDOG = 'h118;
  localparam int R_DEADLINE = 'h11C;
  localparam int R_SCRUB = 'h120;
  localparam int R_SELFTEST = 'h124;
  localparam int R_INJ_CTRL = 'h128;
  localparam int R_INJ_MASK = 'h12C;
  localparam int R_INJ_ADDR = 'h130;
  localparam int R_PERF_CTRL = 'h200;
  localparam int R_PERF_BUSY = 'h208;
  localparam int R_PERF_MACS = 'h240;
  localparam int PERF_COUNTERS = 8;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam bit SAFE = RZF_HAS_SAFETY != 0;
  localparam logic [31:0] BUILD_CFG = 32'h0008_0400 | (SAFE ? 32'h4 : 32'h0) | (RZF_HAS_BIAS != 0 ? 32'h2 : 32'h0) |
                                      (RZF_HAS_FP8 != 0 ? 32'h1 : 32'h0);

  typedef enum int {
    RO,
    RW,
    W1C,
    SPECIAL
  } access_t;
  typedef struct {
    int offset;
    access_t access;
    logic [31:0] reset;
    logic [31:0] mask;  // bits that a write may change, for RW
    bit fault;  // in the fault and safety block
  } reg_t;

  reg_t regs[$];

  function automatic void add(int offset, access_t access, logic [31:0] reset, logic [31:0] mask,
                              bit fault = 0);
    reg_t entry;
    entry.offset = offset;
    entry.access = access;
    entry.reset  = (fault && !SAFE) ? 32'h0 : reset;
    entry.mask   = (fault && !SAFE) ? 32'h0 : mask;
    entry.fault  = fault;
    regs.push_back(entry);
  endfunction

  function automatic void build_map();
    add(R_ID, RO, 32'h525A_4641, 0);
    add(R_VERSION, RO, 32'h0001_0000, 0);
    add(R_BUILD_CFG, RO, BUILD_CFG, 0);
    add(R_CTRL, SPECIAL, 0, 32'h3);
    add(R_STATUS, RO, 32'h10, 0);
    add(R_IRQ_STATUS, W1C, 0, 32'h3F);
    add(R_IRQ_ENABLE, RW, 0, 32'h3F);
    add(R_RING_BASE_LO, RW, 0, 32'hFFFF_FF80);
    add(R_RING_BASE_HI, RW, 0, 32'hFF);
    add(R_RING_SIZE, SPECIAL, 1, 32'hF);
    add(R_RING_HEAD, RO, 0, 0);
    add(R_RING_TAIL, SPECIAL, 0, 32'h1FFF);
    add(R_JOBS_DONE, RO, 0, 0);
    add(R_LAST_STATUS, RO, 0, 0);
    add(R_LAST_ERR_LO, RO, 0, 0);
    add(R_LAST_ERR_HI, RO, 0, 0);
    add(R_FAULT_STATUS, W1C, 0, 32'hFFF, 1);
    add(R_FAULT_CAUSE, RO, 0, 0, 1);
    add(R_FAULT_CORRECTED, RO, 0, 0, 1);
    add(R_FAULT_RECOVERED, RO, 0, 0, 1);
    add(R_FAULT_REFETCHED, RO, 0, 0, 1);
    add(R_FAULT_ECC_ADDR, RO, 0, 0, 1);
    add(R_WATCHDOG, RW, 32'h100, 32'hFFFF_FFFF, 1);
    add(R_DEADLINE, RW, 32'h100, 32'hFFFF_FFFF, 1);
    add(R_SCRUB, RW, 32'h400, 32'hFFFF_FFFF, 1);
    add(R_SELFTEST, SPECIAL, 0, 32'h1, 1);
    add(R_INJ_CTRL, RW, 0, 32'hFFFF_FF0F, 1);
    add(R_INJ_MASK, RW, 0, 32'hFFFF_FFFF, 1);
    add(R_INJ_ADDR, RW, 0, 32'h1FFF_FFFF, 1);
    add(R_PERF_CTRL, SPECIAL, 0, 0);
    for (int i = 0; i < 2 * PERF_COUNTERS; i++) add(R_PERF_BUSY + 4 * i, RO, 0, 0);
  endfunction

  function automatic bit mapped(int offset);
    foreach (regs[i]) if (regs[i].offset == offset) return 1;
    return 0;
  endfunction

  logic clk = 1'b0;
  always #5 clk = ~clk;
  // The external reset starts high so that its fall reaches every flop.
  logic ext_rst_n = 1'b1;
  logic rst_n;

  rzf_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (ext_rst_n),
      .sync_rst_n(rst_n)
  );

  // AXI4-Lite
  logic awvalid = 1'b0;
  logic awready;
  logic [11:0] awaddr = '0;
  logic wvalid = 1'b0;
  logic wready;
  logic [31:0] wdata = '0;
  logic [3:0] wstrb = '0;
  logic bvalid;
  logic bready = 1'b0;
  logic [1:0] bresp;
  logic arvalid = 1'b0;
  logic arready;
  logic [11:0] araddr = '0;
  logic rvalid;
  logic rready = 1'b0;
  logic [31:0] rdata;
  logic [1:0] rresp;
  logic irq;

  // Job queue stand-in
  logic reg_enable;
  logic reg_stop_on_error;
  logic reg_eng_reset;
  logic reg_resume;
  logic [39:0] reg_ring_base;
  logic [3:0] reg_ring_log2;
  logic reg_ring_size_wr;
  logic reg_tail_wr;
  logic [12:0] reg_tail_value;
  logic [12:0] jq_head = '0;
  logic [12:0] jq_tail = '0;
  logic jq_busy = 1'b0;
  logic jq_halted = 1'b0;
  logic jq_resetting = 1'b0;
  logic jq_doorbell_err = 1'b0;
  logic jq_done = 1'b0;
  logic [31:0] jq_done_word0 = '0;
  logic jq_done_irq = 1'b0;
  logic jq_done_bus_err = 1'b0;
  logic [39:0] jq_done_err_addr = '0;
  logic jq_halt = 1'b0;
  logic jq_cleared = 1'b0;

  // Fault stand-in
  logic [11:0] flt_status_set = '0;
  logic flt_event_valid = 1'b0;
  logic [3:0] flt_event_class = '0;
  logic flt_fatal_event = 1'b0;
  logic [3:0] flt_fatal_class = '0;
  logic [7:0] flt_fatal_unit = '0;
  logic flt_corrected_inc = 1'b0;
  logic flt_recovered_inc = 1'b0;
  logic flt_refetched_inc = 1'b0;
  logic flt_ecc_log = 1'b0;
  logic [7:0] flt_ecc_region = '0;
  logic [15:0] flt_ecc_word = '0;
  logic flt_selftest_done = 1'b0;
  logic [5:0] flt_selftest_pass = 6'b000000;
  logic [5:0] flt_selftest_fail = 6'b000000;
  logic flt_inj_done = 1'b0;
  logic [31:0] reg_watchdog_limit;
  logic [31:0] reg_deadline_margin;
  logic [31:0] reg_scrub_interval;
  logic reg_selftest_run;
  logic [31:0] reg_inj_ctrl;
  logic [31:0] reg_inj_mask;
  logic [31:0] reg_inj_addr;
  logic reg_par_err;

  // Performance events
  logic perf_score = 1'b0;
  logic perf_out = 1'b0;
  logic perf_stall_kv = 1'b0;
  logic perf_stall_q = 1'b0;
  logic perf_stall_bank = 1'b0;
  logic perf_stall_wr = 1'b0;

  rzf_regs #(
      .RZF_HAS_FP8   (RZF_HAS_FP8),
      .RZF_HAS_BIAS  (RZF_HAS_BIAS),
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awvalid     (awvalid),
      .s_axil_awready     (awready),
      .s_axil_awaddr      (awaddr),
      .s_axil_awprot      (3'b000),
      .s_axil_wvalid      (wvalid),
      .s_axil_wready      (wready),
      .s_axil_wdata       (wdata),
      .s_axil_wstrb       (wstrb),
      .s_axil_bvalid      (bvalid),
      .s_axil_bready      (bready),
      .s_axil_bresp       (bresp),
      .s_axil_arvalid     (arvalid),
      .s_axil_arready     (arready),
      .s_axil_araddr      (araddr),
      .s_axil_arprot      (3'b000),
      .s_axil_rvalid      (rvalid),
      .s_axil_rready      (rready),
      .s_axil_rdata       (rdata),
      .s_axil_rresp       (rresp),
      .irq                (irq),
      .reg_enable         (reg_enable),
      .reg_stop_on_error  (reg_stop_on_error),
      .reg_eng_reset      (reg_eng_reset),
      .reg_resume         (reg_resume),
      .reg_ring_base      (reg_ring_base),
      .reg_ring_log2      (reg_ring_log2),
      .reg_ring_size_wr   (reg_ring_size_wr),
      .reg_tail_wr        (reg_tail_wr),
      .reg_tail_value     (reg_tail_value),
      .jq_head            (jq_head),
      .jq_tail            (jq_tail),
      .jq_busy            (jq_busy),
      .jq_halted          (jq_halted),
      .jq_resetting       (jq_resetting),
      .jq_queue_empty     (jq_head == jq_tail),
      .jq_doorbell_err    (jq_doorbell_err),
      .jq_done            (jq_done),
      .jq_done_word0      (jq_done_word0),
      .jq_done_irq        (jq_done_irq),
      .jq_done_bus_err    (jq_done_bus_err),
      .jq_done_err_addr   (jq_done_err_addr),
      .jq_halt            (jq_halt),
      .jq_cleared         (jq_cleared),
      .flt_status_set     (flt_status_set),
      .flt_event_valid    (flt_event_valid),
      .flt_event_class    (flt_event_class),
      .flt_fatal_event    (flt_fatal_event),
      .flt_fatal_class    (flt_fatal_class),
      .flt_fatal_unit     (flt_fatal_unit),
      .flt_corrected_inc  (flt_corrected_inc),
      .flt_recovered_inc  (flt_recovered_inc),
      .flt_refetched_inc  (flt_refetched_inc),
      .flt_ecc_log        (flt_ecc_log),
      .flt_ecc_region     (flt_ecc_region),
      .flt_ecc_word       (flt_ecc_word),
      .flt_selftest_done  (flt_selftest_done),
      .flt_selftest_pass  (flt_selftest_pass),
      .flt_selftest_fail  (flt_selftest_fail),
      .flt_inj_done       (flt_inj_done),
      .reg_watchdog_limit (reg_watchdog_limit),
      .reg_deadline_margin(reg_deadline_margin),
      .reg_scrub_interval (reg_scrub_interval),
      .reg_selftest_run   (reg_selftest_run),
      .reg_inj_ctrl       (reg_inj_ctrl),
      .reg_inj_mask       (reg_inj_mask),
      .reg_inj_addr       (reg_inj_addr),
      .reg_par_err        (reg_par_err),
      .perf_score         (perf_score),
      .perf_out           (perf_out),
      .perf_stall_kv      (perf_stall_kv),
      .perf_stall_q       (perf_stall_q),
      .perf_stall_bank    (perf_stall_bank),
      .perf_stall_wr      (perf_stall_wr)
  );

  int checks = 0;
  int errors = 0;
  string stage = "reset";

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 40) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  // Job queue stand-in: the tail follows the doorbell, a ring-size write
  // clears head and tail, an engine reset runs for a few cycles
  int resets_seen = 0;
  int resumes_seen = 0;
  int reset_left = 0;
  always @(posedge clk) begin
    jq_cleared <= 1'b0;
    if (reg_tail_wr) jq_tail <= reg_tail_value;
    if (reg_ring_size_wr) begin
      jq_head <= '0;
      jq_tail <= '0;
    end
    if (reg_resume) resumes_seen++;
    if (reg_eng_reset) begin
      resets_seen++;
      check(!jq_resetting, "engine reset pulse while one runs");
      jq_resetting <= 1'b1;
      reset_left = 80;
    end else if (reset_left > 0) begin
      reset_left--;
      if (reset_left == 0) begin
        jq_resetting <= 1'b0;
        jq_cleared   <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AXI4-Lite master. Signals change at the falling edge; a ready or valid
  // seen there holds until the next rising edge, where the transfer happens.

  int ready_pct = 100;

  task automatic write_reg(int offset, logic [31:0] data, logic [3:0] strb, output logic [1:0] resp,
                           input int order = 0);
    fork
      begin
        if (order == 2) repeat ($urandom_range(1, 4)) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = 12'(offset);
        while (!awready) @(negedge clk);
        @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        if (order == 1) repeat ($urandom_range(1, 4)) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        while (!wready) @(negedge clk);
        @(negedge clk);
        wvalid = 1'b0;
      end
    join
    bready = ($urandom_range(99) < ready_pct);
    while (!(bvalid && bready)) begin
      @(negedge clk);
      bready = ($urandom_range(99) < ready_pct);
    end
    resp = bresp;
    @(negedge clk);
    bready = 1'b0;
  endtask

  task automatic read_reg(int offset, output logic [31:0] data, output logic [1:0] resp);
    arvalid = 1'b1;
    araddr  = 12'(offset);
    while (!arready) @(negedge clk);
    @(negedge clk);
    arvalid = 1'b0;
    rready  = ($urandom_range(99) < ready_pct);
    while (!(rvalid && rready)) begin
      @(negedge clk);
      rready = ($urandom_range(99) < ready_pct);
    end
    data = rdata;
    resp = rresp;
    @(negedge clk);
    rready = 1'b0;
  endtask

  task automatic expect_read(int offset, logic [31:0] want, string what,
                             logic [1:0] want_resp = OKAY);
    logic [31:0] data;
    logic [ 1:0] resp;
    read_reg(offset, data, resp);
    check(data === want && resp === want_resp, $sformatf(
          "%s: read %03h gave %h/%0d, expected %h/%0d", what, offset, data, resp, want, want_resp));
  endtask

  task automatic do_write(int offset, logic [31:0] data, logic [3:0] strb = 4'hF,
                          logic [1:0] want_resp = OKAY);
    logic [1:0] resp;
    write_reg(offset, data, strb, resp, $urandom_range(2));
    check(resp === want_resp, $sformatf(
          "write %03h answered %0d, expected %0d", offset, resp, want_resp));
  endtask

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Pulse a stand-in input for one cycle
  task automatic pulse_event(ref logic signal);
    @(negedge clk);
    signal = 1'b1;
    @(negedge clk);
    signal = 1'b0;
  endtask

  // Reads a counter pair, LO first
  task automatic read_counter(int index, output longint value);
    logic [31:0] low;
    logic [31:0] high;
    logic [ 1:0] resp;
    read_reg(R_PERF_BUSY + 8 * index, low, resp);
    check(resp == OKAY, "counter LO read answered an error");
    read_reg(R_PERF_BUSY + 8 * index + 4, high, resp);
    check(resp == OKAY, "counter HI read answered an error");
    value = {high, low};
  endtask

  // Configuration parity: no error in any cycle of the normal accesses
  bit par_watch = 1'b1;
  int par_err_cycles = 0;
  always @(posedge clk) begin
    if (par_watch && ext_rst_n && reg_par_err) par_err_cycles++;
  end

  // Flip one stored bit of a configuration register with a force, then put
  // it right with a register write
  task automatic parity_flip(string name, int index, int bit_index);
    logic [31:0] value;
    @(negedge clk);
    case (index)
      0: begin
        value = 32'(u_dut.ctrl_stop);
        force u_dut.ctrl_stop = ~value[0];
      end
      1: begin
        value = 32'(u_dut.irq_enable);
        value[bit_index] = ~value[bit_index];
        force u_dut.irq_enable = value[5:0];
      end
      2: begin
        value = 32'(u_dut.ring_base_lo);
        value[bit_index] = ~value[bit_index];
        force u_dut.ring_base_lo = value[24:0];
      end
      3: begin
        value = 32'(u_dut.ring_base_hi);
        value[bit_index] = ~value[bit_index];
        force u_dut.ring_base_hi = value[7:0];
      end
      4: begin
        value = 32'(u_dut.ring_log2);
        value[bit_index] = ~value[bit_index];
        force u_dut.ring_log2 = value[3:0];
      end
      5: begin
        value = u_dut.watchdog_limit;
        value[bit_index] = ~value[bit_index];
        force u_dut.watchdog_limit = value;
      end
      6: begin
        value = u_dut.deadline_margin;
        value[bit_index] = ~value[bit_index];
        force u_dut.deadline_margin = value;
      end
      7: begin
        value = u_dut.scrub_interval;
        value[bit_index] = ~value[bit_index];
        force u_dut.scrub_interval = value;
      end
      default: begin
        value = 32'(u_dut.selftest_run);
        force u_dut.selftest_run = ~value[0];
      end
    endcase
    @(negedge clk);
    case (index)
      0: release u_dut.ctrl_stop;
      1: release u_dut.irq_enable;
      2: release u_dut.ring_base_lo;
      3: release u_dut.ring_base_hi;
      4: release u_dut.ring_log2;
      5: release u_dut.watchdog_limit;
      6: release u_dut.deadline_margin;
      7: release u_dut.scrub_interval;
      default: release u_dut.selftest_run;
    endcase
    repeat (3) @(negedge clk);
    check(reg_par_err === SAFE, $sformatf("%s bit %0d flipped: reg_par_err %b", name, bit_index, reg_par_err));
    repeat (5) @(negedge clk);
    check(reg_par_err === SAFE, $sformatf("%s: reg_par_err stays while the bit is wrong", name));

    // A write recomputes the parity
    case (index)
      0: do_write(R_CTRL, 0);
      1: do_write(R_IRQ_ENABLE, 0);
      2: do_write(R_RING_BASE_LO, 0);
      3: do_write(R_RING_BASE_HI, 0);
      4: do_write(R_RING_SIZE, 1);
      5: do_write(R_WATCHDOG, 32'h100);
      6: do_write(R_DEADLINE, 32'h100);
      7: do_write(R_SCRUB, 32'h400);
      default: pulse_event(flt_selftest_done);
    endcase
    repeat (3) @(negedge clk);
    if (SAFE || index < 5) begin
      check(reg_par_err === 1'b0, $sformatf("%s: a write clears the error", name));
    end
  endtask

  // ---------------------------------------------------------------------------

  logic [31:0] stored[int];

  initial begin
    logic [31:0] data;
    logic [1:0] resp;
    logic [31:0] value;
    longint counter_value;
    longint previous;
    longint events;
    automatic
    int
    unmapped_offsets[] = '{
        'h00C,
        'h044,
        'h048,
        'h0FC,
        'h134,
        'h1FC,
        'h204,
        'h248,
        'h24C,
        'h300,
        'hFFC
    };
    automatic int ring_sizes[] = '{0, 1, 5, 12, 13, 15};

    build_map();
    #1 ext_rst_n = 1'b0;
    repeat (3) @(negedge clk);

    // A request in the first cycle after the reset rises is served
    stage = "first cycle after reset";
    @(negedge clk);
    ext_rst_n = 1'b1;
    awvalid = 1'b1;
    awaddr = 12'(R_IRQ_ENABLE);
    wvalid = 1'b1;
    wdata = 32'h15;
    wstrb = 4'hF;
    arvalid = 1'b1;
    araddr = 12'(R_ID);
    check(!awready && !wready && !arready, "ready while the synchronized reset is held");
    while (!(awready && wready && arready)) @(negedge clk);
    @(negedge clk);
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    bready  = 1'b1;
    rready  = 1'b1;
    while (!(bvalid && rvalid)) @(negedge clk);
    check(bresp == OKAY && rresp == OKAY && rdata == 32'h525A_4641, "first access after reset");
    @(negedge clk);
    bready = 1'b0;
    rready = 1'b0;
    expect_read(R_IRQ_ENABLE, 32'h15, "write in the first cycle after reset");
    do_write(R_IRQ_ENABLE, 0);

    // Reset values
    stage = "reset values";
    foreach (regs[i]) expect_read(regs[i].offset, regs[i].reset, "reset value");

    // Unmapped offsets: 0 with SLVERR, writes ignored with SLVERR
    stage = "unmapped";
    foreach (unmapped_offsets[i]) begin
      automatic int offset = unmapped_offsets[i];
      check(!mapped(offset), "unmapped list holds a mapped offset");
      expect_read(offset, 0, "unmapped", SLVERR);
      do_write(offset, 32'hFFFF_FFFF, 4'hF, SLVERR);
    end
    for (int i = 0; i < 40; i++) begin
      automatic int offset = 4 * $urandom_range(1023);
      if (mapped(offset)) continue;
      expect_read(offset, 0, "random unmapped", SLVERR);
      do_write(offset, $urandom, 4'hF, SLVERR);
    end
    foreach (regs[i]) expect_read(regs[i].offset, regs[i].reset, "after unmapped writes");

    // Read-write registers with random values and strobes, under backpressure
    stage = "read-write and strobes";
    ready_pct = 60;
    foreach (regs[i]) if (regs[i].access == RW) stored[regs[i].offset] = regs[i].reset;
    for (int round = 0; round < 12; round++) begin
      foreach (regs[i]) begin
        if (regs[i].access != RW) continue;
        begin
          automatic
          logic [3:0]
          strb = (round < 4) ? 4'hF : (round < 8) ? 4'(1 << (round - 4)) : 4'($urandom);
          automatic logic [31:0] bits = strobe_mask(strb) & regs[i].mask;
          value = $urandom;
          do_write(regs[i].offset, value, strb);
          stored[regs[i].offset] = (stored[regs[i].offset] & ~bits) | (value & bits);
          expect_read(regs[i].offset, stored[regs[i].offset], $sformatf("RW strobe %h", strb));
        end
      end
    end
    check(
        reg_watchdog_limit == (SAFE ? stored[R_WATCHDOG] : 0) && reg_inj_mask == (SAFE ? stored[R_INJ_MASK] : 0),
        "fault settings reach their outputs");
    check(reg_ring_base == {stored[R_RING_BASE_HI][7:0], stored[R_RING_BASE_LO]},
          "ring base output");

    // Read-only registers ignore writes with OKAY
    stage = "read-only";
    foreach (regs[i]) begin
      if (regs[i].access != RO) continue;
      do_write(regs[i].offset, $urandom, 4'hF);
      expect_read(regs[i].offset, regs[i].reset, "read-only after a write");
    end

    // Ring configuration: ignored while ENABLE or BUSY, size clamped, size
    // write clears head and tail
    stage = "ring";
    do_write(R_RING_TAIL, 32'h0000_1234, 4'h1);
    expect_read(R_RING_TAIL, 32'h34, "tail low byte");
    do_write(R_RING_TAIL, 32'h0000_1F00, 4'h2);
    expect_read(R_RING_TAIL, 32'h1F34, "tail high byte");
    do_write(R_RING_TAIL, 32'hFFFF_FFFF, 4'h0);
    expect_read(R_RING_TAIL, 32'h1F34, "tail with no strobe");
    foreach (ring_sizes[i]) begin
      automatic int n = ring_sizes[i];
      do_write(R_RING_SIZE, n);
      expect_read(R_RING_SIZE, n < 1 ? 1 : n > 12 ? 12 : n, $sformatf("ring size %0d clamped", n));
      expect_read(R_RING_TAIL, 0, "size write clears the tail");
    end
    do_write(R_RING_SIZE, 32'hFFFF_FF03, 4'hE);
    expect_read(R_RING_SIZE, 12, "size write without byte 0");
    do_write(R_CTRL, 1);
    do_write(R_RING_BASE_LO, 32'h1234_5680);
    do_write(R_RING_BASE_HI, 32'h55);
    do_write(R_RING_SIZE, 3);
    expect_read(R_RING_BASE_LO, stored[R_RING_BASE_LO], "base ignored while enabled");
    expect_read(R_RING_BASE_HI, stored[R_RING_BASE_HI], "base high ignored while enabled");
    expect_read(R_RING_SIZE, 12, "size ignored while enabled");
    do_write(R_CTRL, 0);
    jq_busy = 1'b1;
    do_write(R_RING_BASE_LO, 32'h1234_5680);
    do_write(R_RING_SIZE, 3);
    expect_read(R_RING_BASE_LO, stored[R_RING_BASE_LO], "base ignored while busy");
    expect_read(R_RING_SIZE, 12, "size ignored while busy");
    jq_busy = 1'b0;
    do_write(R_RING_BASE_LO, 32'h1234_56FF);
    expect_read(R_RING_BASE_LO, 32'h1234_5680, "base low bits read 0");
    stored[R_RING_BASE_LO] = 32'h1234_5680;

    // CTRL: W1S pulses, ENGINE_RESET reads 1 while it runs, CTRL writes wait
    stage = "CTRL";
    do_write(R_CTRL, 32'h3);
    expect_read(R_CTRL, 32'h3, "ENABLE and STOP_ON_ERROR");
    check(reg_enable && reg_stop_on_error, "control outputs");
    do_write(R_CTRL, 32'hB);
    check(resumes_seen == 1, "RESUME pulse");
    expect_read(R_CTRL, 32'h3, "RESUME reads 0");
    do_write(R_CTRL, 32'h7);
    check(resets_seen == 1, "ENGINE_RESET pulse");
    expect_read(R_CTRL, 32'h7, "ENGINE_RESET reads 1 while the reset runs");
    expect_read(R_STATUS, 32'h14, "STATUS.RESETTING");
    do_write(R_CTRL, 32'h4);
    check(resets_seen == 1, "second ENGINE_RESET while one runs has no effect");
    expect_read(R_CTRL, 32'h7, "CTRL write ignored during an engine reset");
    do_write(R_IRQ_ENABLE, 32'h3F);
    expect_read(R_IRQ_ENABLE, 32'h3F, "other writes served during an engine reset");
    while (jq_resetting) @(negedge clk);
    expect_read(R_CTRL, 32'h3, "ENGINE_RESET reads 0 when done");
    do_write(R_CTRL, 0);
    do_write(R_IRQ_ENABLE, 0);

    // Interrupt: W1C, hardware set wins over a clear in the same cycle
    stage = "interrupt";
    jq_done_word0 = 32'h0000_0102;
    jq_done_irq = 1'b1;
    jq_done_bus_err = 1'b1;
    jq_done_err_addr = 40'hAB_1234_5678;
    pulse_event(jq_done);
    expect_read(R_IRQ_STATUS, 32'h03, "JOB_DONE and JOB_ERROR");
    expect_read(R_JOBS_DONE, 1, "JOBS_DONE");
    expect_read(R_LAST_STATUS, 32'h102, "LAST_STATUS");
    expect_read(R_LAST_ERR_LO, 32'h1234_5678, "LAST_ERR_ADDR_LO");
    expect_read(R_LAST_ERR_HI, 32'hAB, "LAST_ERR_ADDR_HI");
    jq_done_word0 = 32'h0000_0000;
    jq_done_irq = 1'b0;
    jq_done_bus_err = 1'b0;
    pulse_event(jq_done);
    expect_read(R_LAST_ERR_LO, 32'h1234_5678, "LAST_ERR_ADDR kept on a job without bus error");
    pulse_event(jq_halt);
    pulse_event(jq_doorbell_err);
    flt_event_class = 4'd3;
    pulse_event(flt_event_valid);
    expect_read(R_IRQ_STATUS, SAFE ? 32'h37 : 32'h27, "HALT, FAULT_EVENT and DOORBELL_ERROR");
    check(!irq, "no interrupt while every enable is 0");
    do_write(R_IRQ_ENABLE, 32'h04);
    repeat (2) @(negedge clk);
    check(irq, "interrupt follows IRQ_STATUS & IRQ_ENABLE");
    do_write(R_IRQ_STATUS, 32'h04, 4'h1);
    repeat (2) @(negedge clk);
    check(!irq, "interrupt drops after W1C");
    do_write(R_IRQ_STATUS, 32'h01, 4'h2);
    expect_read(R_IRQ_STATUS, SAFE ? 32'h33 : 32'h23, "W1C needs the strobe");
    // A clear in the same cycle as a set: the write executes in the cycle
    // after both its address and data are held.
    fork
      begin
        logic [1:0] unused_resp;
        write_reg(R_IRQ_STATUS, 32'h3F, 4'h1, unused_resp, 0);
      end
      begin
        while (!(awvalid && awready)) @(negedge clk);
        @(negedge clk);
        jq_doorbell_err = 1'b1;
        @(negedge clk);
        jq_doorbell_err = 1'b0;
      end
    join
    expect_read(R_IRQ_STATUS, 32'h20, "set in the same cycle as W1C stays set");
    do_write(R_IRQ_STATUS, 32'h3F);
    expect_read(R_IRQ_STATUS, 0, "all cleared");
    pulse_event(jq_cleared);
    expect_read(R_JOBS_DONE, 0, "JOBS_DONE cleared by an engine reset");
    expect_read(R_LAST_STATUS, 0, "LAST_STATUS cleared by an engine reset");
    do_write(R_IRQ_ENABLE, 0);

    // A read and a write accepted in the same cycle: the read sees the old value
    stage = "read with write";
    for (int i = 0; i < 4; i++) begin
      automatic logic [31:0] old_value = stored[R_INJ_MASK];
      automatic logic [31:0] new_value = $urandom;
      automatic int target = SAFE ? R_INJ_MASK : R_IRQ_ENABLE;
      if (!SAFE) old_value = 0;
      if (!SAFE) new_value = new_value & 32'h3F;
      @(negedge clk);
      awvalid = 1'b1;
      awaddr  = 12'(target);
      wvalid  = 1'b1;
      wdata   = new_value;
      wstrb   = 4'hF;
      arvalid = 1'b1;
      araddr  = 12'(target);
      check(awready && wready && arready, "all three channels ready together");
      @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      arvalid = 1'b0;
      bready  = 1'b1;
      rready  = 1'b1;
      while (!rvalid) @(negedge clk);
      check(rdata == old_value, $sformatf(
            "read with write returned %h, expected the old %h", rdata, old_value));
      while (!bvalid) @(negedge clk);
      @(negedge clk);
      bready = 1'b0;
      rready = 1'b0;
      expect_read(target, new_value, "value after the write");
      if (SAFE) stored[R_INJ_MASK] = new_value;
      else do_write(R_IRQ_ENABLE, 0);
    end

    // Fault block
    stage = "faults";
    flt_status_set = 12'hFFF;
    @(negedge clk);
    flt_status_set = 12'h000;
    expect_read(R_FAULT_STATUS, SAFE ? 32'hFFF : 32'h022, "FAULT_STATUS set by pulses");
    do_write(R_FAULT_STATUS, 32'h0000_0F22, 4'h1);
    expect_read(R_FAULT_STATUS, SAFE ? 32'hFDD : 32'h000, "FAULT_STATUS W1C with strobes");
    do_write(R_FAULT_STATUS, 32'hFFF);
    flt_fatal_class = 4'd15;
    flt_fatal_unit  = 8'd3;
    pulse_event(flt_fatal_event);
    expect_read(R_STATUS, SAFE ? 32'h18 : 32'h10, "STATUS.FATAL");
    expect_read(R_FAULT_CAUSE, SAFE ? 32'h0003_0F03 : 0, "FAULT_CAUSE");
    repeat (3) pulse_event(flt_corrected_inc);
    pulse_event(flt_recovered_inc);
    repeat (2) pulse_event(flt_refetched_inc);
    flt_ecc_region = 8'd2;
    flt_ecc_word   = 16'hBEEF;
    pulse_event(flt_ecc_log);
    expect_read(R_FAULT_CORRECTED, SAFE ? 3 : 0, "FAULT_CORRECTED");
    expect_read(R_FAULT_RECOVERED, SAFE ? 1 : 0, "FAULT_RECOVERED");
    expect_read(R_FAULT_REFETCHED, SAFE ? 2 : 0, "FAULT_REFETCHED");
    expect_read(R_FAULT_ECC_ADDR, SAFE ? 32'h0002_BEEF : 0, "FAULT_ECC_ADDR");
    if (SAFE) begin
      u_dut.fault_corrected = 32'hFFFF_FFFE;
      repeat (3) pulse_event(flt_corrected_inc);
      expect_read(R_FAULT_CORRECTED, 32'hFFFF_FFFF, "FAULT_CORRECTED saturates");
    end
    do_write(R_SELFTEST, 1);
    expect_read(R_SELFTEST, SAFE ? 1 : 0, "SELFTEST.START reads 1 while running");
    check(reg_selftest_run == SAFE, "self-test request output");
    pulse_event(flt_selftest_done);
    expect_read(R_SELFTEST, 0, "SELFTEST.START clears when done");
    flt_selftest_pass = 6'b101011;
    flt_selftest_fail = 6'b010100;
    expect_read(R_SELFTEST, SAFE ? 32'h0014_2B00 : 0, "SELFTEST.PASS and FAIL per comparator");
    flt_selftest_pass = 6'b000000;
    flt_selftest_fail = 6'b000000;
    do_write(R_INJ_CTRL, 32'hFFFF_FFFF);
    expect_read(R_INJ_CTRL, SAFE ? 32'hFFFF_FF0F : 0, "INJ_CTRL fields");
    pulse_event(flt_inj_done);
    expect_read(R_INJ_CTRL, SAFE ? 32'hFFFF_FF0E : 0, "ARM cleared by the flip");
    do_write(R_INJ_CTRL, 0);

    // Counters: count while ENABLE, LO then HI is consistent across a carry
    stage = "counters";
    do_write(R_PERF_CTRL, 1);
    for (int i = 0; i < PERF_COUNTERS; i++) begin
      read_counter(i, counter_value);
      check(counter_value == 0, $sformatf("counter %0d cleared", i));
    end
    perf_score = 1'b1;
    repeat (20) @(negedge clk);
    perf_score = 1'b0;
    read_counter(1, counter_value);
    check(counter_value == 0, "no counting while ENABLE is 0");
    do_write(R_CTRL, 1);
    @(negedge clk);
    events = 0;
    perf_score = 1'b1;
    perf_out = 1'b1;
    perf_stall_q = 1'b1;
    repeat (37) begin
      @(negedge clk);
      events++;
    end
    perf_score = 1'b0;
    perf_out = 1'b0;
    perf_stall_q = 1'b0;
    read_counter(1, counter_value);
    check(counter_value == events, $sformatf(
          "score counter %0d for %0d cycles", counter_value, events));
    read_counter(2, counter_value);
    check(counter_value == events, "output counter");
    read_counter(4, counter_value);
    check(counter_value == events, "Q stall counter");
    read_counter(7, counter_value);
    check(counter_value == 2 * events, $sformatf(
          "MAC counter %0d, expected %0d", counter_value, 2 * events));
    read_counter(3, counter_value);
    check(counter_value == 0, "idle counter stays 0");

    // Carry into the high word, read in pairs while the count runs
    u_dut.u_perf.g_perf[0].u_counter.perf_lo = 32'hFFFF_FFC0;
    u_dut.u_perf.g_perf[0].u_counter.perf_hi = 32'h0000_0007;
    jq_busy = 1'b1;
    previous = 0;
    for (int i = 0; i < 30; i++) begin
      read_counter(0, counter_value);
      check(counter_value > previous, $sformatf("busy count %h after %h", counter_value, previous));
      check(counter_value[63:32] == (counter_value[31:0] >= 32'hFFFF_FFC0 ? 32'h7 : 32'h8),
            $sformatf("busy count %h: high word inconsistent with the low word", counter_value));
      previous = counter_value;
    end
    check(previous[63:32] == 32'h8, "the count passed the carry");
    jq_busy = 1'b0;
    repeat (3) @(negedge clk);
    read_counter(0, counter_value);
    read_counter(0, previous);
    check(counter_value == previous, "a stopped counter reads the same twice");
    do_write(R_PERF_CTRL, 1);
    read_counter(0, counter_value);
    check(counter_value == 0, "PERF_CTRL clears the counters");
    expect_read(R_PERF_CTRL, 0, "PERF_CTRL reads 0");
    do_write(R_CTRL, 0);

    // Reset in mid-transfer, then a normal access
    stage = "reset in mid-transfer";
    fork
      begin
        logic [1:0] unused_resp;
        ready_pct = 20;
        write_reg(R_IRQ_ENABLE, 32'h3F, 4'hF, unused_resp, 1);
      end
      begin
        repeat (2) @(negedge clk);
        ext_rst_n = 1'b0;
      end
    join_any
    disable fork;
    awvalid = 1'b0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    repeat (3) @(negedge clk);
    check(!awready && !wready && !arready && !bvalid && !rvalid && !irq,
          "every port quiet in reset");
    ext_rst_n = 1'b1;
    ready_pct = 100;
    repeat (3) @(negedge clk);
    foreach (regs[i]) begin
      if (regs[i].offset == R_RING_TAIL || regs[i].offset == R_STATUS) continue;
      expect_read(regs[i].offset, regs[i].reset, "reset value after a reset in mid-transfer");
    end

    // Configuration parity
    stage = "configuration parity";
    repeat (3) @(negedge clk);
    check(par_err_cycles == 0, $sformatf("reg_par_err in %0d cycles of normal accesses", par_err_cycles));
    par_watch = 1'b0;
    parity_flip("CTRL", 0, 1);
    parity_flip("IRQ_ENABLE", 1, 4);
    parity_flip("RING_BASE_LO", 2, 0);
    parity_flip("RING_BASE_LO", 2, 24);
    parity_flip("RING_BASE_HI", 3, 7);
    parity_flip("RING_SIZE", 4, 2);
    parity_flip("WATCHDOG_LIMIT", 5, 31);
    parity_flip("DEADLINE_MARGIN", 6, 8);
    parity_flip("SCRUB_INTERVAL", 7, 3);
    parity_flip("SELFTEST", 8, 0);

    // Injection registers carry no parity
    par_watch = 1'b1;
    par_err_cycles = 0;
    force u_dut.inj_mask = 32'h0000_0010;
    @(negedge clk);
    release u_dut.inj_mask;
    repeat (5) @(negedge clk);
    check(par_err_cycles == 0, "a changed INJ_MASK raises no parity error");
    do_write(R_INJ_MASK, 0);

    repeat (5) @(negedge clk);
    if (errors == 0) $display("PASS tb_regs_map: %0d checks", checks);
    else $display("FAIL tb_regs_map: %0d of %0d checks failed", errors, checks);
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $display("FAIL tb_regs_map: timed out in %s", stage);
    $finish;
  end

endmodule
