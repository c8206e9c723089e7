// Softmax unit against model slices: P rows, alpha, commands, row-state
// reads and writes, with stalls on every port, a reset and a flush in
// mid-slice. Built with RZF_SOFTMAX_PAIR it drives the lockstep pair instead
// and adds the test inputs, shadow injections and a forced main-copy flop.
// Bias = 1 builds the bias hardware and runs the jobs with the bias stream.
module tb_softmax_slices #(
    parameter int Bias = 0
);

  localparam int KEYS = 16;
  localparam int ROWS = 16;
  localparam int RD_LAT = 2;
  localparam int CMD_W = 81;
  localparam int COPIES = 3;
  localparam int STATE_ROWS = 128;
  localparam int TIMEOUT = 200000;
  localparam int FLUSH_SETTLE = 16;
  localparam int FORCE_AFTER = 40;
  localparam int MISMATCH_WAIT = 100;

  logic clk;
  logic rst_n;
  initial begin
    clk = 0;
    forever #5 clk = ~clk;
  end

  // DUT
  logic [1023:0] job_desc;
  logic job_start;
  logic eng_clear;
  logic flt_flush;
  logic sc_valid;
  logic sc_ready;
  logic [3:0] sc_row;
  logic [KEYS*32-1:0] sc_data;
  logic [CMD_W-1:0] sc_cmd;
  logic [KEYS*16-1:0] sc_bias;
  logic p_valid;
  logic p_ready;
  logic [3:0] p_row;
  logic [KEYS*24-1:0] p_data;
  logic [31:0] p_alpha;
  logic [CMD_W-1:0] p_cmd;
  logic [KEYS:0] p_par;
  logic rs_rd_en;
  logic rs_rd_gnt;
  logic [1:0] rs_rd_copy;
  logic [6:0] rs_rd_row;
  logic [63:0] rs_rd_ml;
  logic rs_wr_en;
  logic [1:0] rs_wr_copy;
  logic [6:0] rs_wr_row;
  logic [63:0] rs_wr_ml;

`ifdef RZF_SOFTMAX_PAIR
  logic p_wr_par;
  logic rs_wr_par;
  logic ls_mismatch;
  logic ls_selftest;
  logic ls_inject_cmp;
  logic ls_inject_shadow;

  rzf_softmax_pair #(
      .RZF_HAS_BIAS(Bias)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .job_desc        (job_desc),
      .job_start       (job_start),
      .eng_clear       (eng_clear),
      .flt_flush       (flt_flush),
      .sc_valid        (sc_valid),
      .sc_ready        (sc_ready),
      .sc_row          (sc_row),
      .sc_data         (sc_data),
      .sc_cmd          (sc_cmd),
      .sc_bias         (sc_bias),
      .p_valid         (p_valid),
      .p_ready         (p_ready),
      .p_row           (p_row),
      .p_data          (p_data),
      .p_alpha         (p_alpha),
      .p_cmd           (p_cmd),
      .p_par           (p_par),
      .p_wr_par        (p_wr_par),
      .rs_rd_en        (rs_rd_en),
      .rs_rd_gnt       (rs_rd_gnt),
      .rs_rd_copy      (rs_rd_copy),
      .rs_rd_row       (rs_rd_row),
      .rs_rd_ml        (rs_rd_ml),
      .rs_wr_en        (rs_wr_en),
      .rs_wr_copy      (rs_wr_copy),
      .rs_wr_row       (rs_wr_row),
      .rs_wr_ml        (rs_wr_ml),
      .rs_wr_par       (rs_wr_par),
      .ls_mismatch     (ls_mismatch),
      .ls_selftest     (ls_selftest),
      .ls_inject_cmp   (ls_inject_cmp),
      .ls_inject_shadow(ls_inject_shadow)
  );
`else
  rzf_softmax #(
      .RZF_HAS_BIAS(Bias)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_desc  (job_desc),
      .job_start (job_start),
      .eng_clear (eng_clear),
      .flt_flush (flt_flush),
      .sc_valid  (sc_valid),
      .sc_ready  (sc_ready),
      .sc_row    (sc_row),
      .sc_data   (sc_data),
      .sc_cmd    (sc_cmd),
      .sc_bias   (sc_bias),
      .p_valid   (p_valid),
      .p_ready   (p_ready),
      .p_row     (p_row),
      .p_data    (p_data),
      .p_alpha   (p_alpha),
      .p_cmd     (p_cmd),
      .p_par     (p_par),
      .rs_rd_en  (rs_rd_en),
      .rs_rd_gnt (rs_rd_gnt),
      .rs_rd_copy(rs_rd_copy),
      .rs_rd_row (rs_rd_row),
      .rs_rd_ml  (rs_rd_ml),
      .rs_wr_en  (rs_wr_en),
      .rs_wr_copy(rs_wr_copy),
      .rs_wr_row (rs_wr_row),
      .rs_wr_ml  (rs_wr_ml)
  );
`endif

  // ---------------------------------------------------------------------------
  // Vectors

  typedef struct {
    logic [CMD_W-1:0] cmd;
    logic [KEYS*32-1:0] scores[ROWS];
    logic [KEYS*16-1:0] bias[ROWS];
    logic [31:0] m_new[ROWS];
    logic [31:0] l_new[ROWS];
    logic [31:0] alpha[ROWS];
    logic [KEYS*24-1:0] p[ROWS];
  } slice_t;

  typedef struct {
    logic [31:0] scale;
    logic [31:0] len_k;
    logic [31:0] offset;
    bit causal;
    bit bias;
    int slices;
    int reset_after;
    int p_ready_pct;
    int sc_valid_pct;
    int grant_pct;
    int flush_after;
    int first_slice;
  } job_t;

  job_t jobs[$];
  slice_t slices[$];
  int main_jobs;
  int errors;
  int checks;

  function automatic logic [CMD_W-1:0] pack_cmd(logic [31:0] f[8]);
    logic [CMD_W-1:0] cmd;
    cmd = '0;
    cmd[3:0] = f[0][3:0];
    cmd[6:4] = f[1][2:0];
    cmd[7] = f[2][0];
    cmd[8] = f[3][0];
    cmd[9] = 1'($urandom);
    cmd[11:10] = 2'($urandom);
    cmd[12] = 1'($urandom);
    cmd[14:13] = f[4][1:0];
    cmd[16:15] = f[5][1:0];
    cmd[48:17] = f[6];
    cmd[80:49] = f[7];
    return cmd;
  endfunction

  task automatic load_vectors(string path);
    int fd;
    int count;
    logic [31:0] h[11];
    logic [31:0] c[8];
    logic [31:0] w[19];
    slice_t s;
    job_t j;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open %s", path);
      errors++;
      return;
    end
    if ($fscanf(fd, "%h", count) != 1) count = 0;
    for (int job = 0; job < count; job++) begin
      if ($fscanf(
              fd,
              "%h %h %h %h %h %h %h %h %h %h %h",
              h[0],
              h[1],
              h[2],
              h[3],
              h[4],
              h[5],
              h[6],
              h[7],
              h[8],
              h[9],
              h[10]
          ) != 11) begin
        $display("ERROR bad job header %0d", job);
        errors++;
        break;
      end
      j.scale = h[0];
      j.len_k = h[1];
      j.offset = h[2];
      j.causal = h[3][0];
      j.slices = h[4];
      j.reset_after = h[5];
      j.p_ready_pct = h[6];
      j.sc_valid_pct = h[7];
      j.grant_pct = h[8];
      j.flush_after = h[9];
      j.bias = h[10][0];
      if (j.bias && Bias == 0) begin
        $display("ERROR job %0d has the bias flag in a build without bias hardware", job);
        errors++;
      end
      j.first_slice = slices.size();
      for (int n = 0; n < j.slices; n++) begin
        if ($fscanf(
                fd, "%h %h %h %h %h %h %h %h", c[0], c[1], c[2], c[3], c[4], c[5], c[6], c[7]
            ) != 8) begin
          $display("ERROR bad slice command");
          errors++;
          break;
        end
        s.cmd = pack_cmd(c);
        for (int r = 0; r < ROWS; r++) begin
          for (int k = 0; k < KEYS; k++) begin
            if ($fscanf(fd, "%h", w[0]) != 1) errors++;
            s.scores[r][32*k+:32] = w[0];
          end
        end
        for (int r = 0; r < ROWS; r++) begin
          for (int k = 0; k < KEYS; k++) begin
            if ($fscanf(fd, "%h", w[0]) != 1) errors++;
            s.bias[r][16*k+:16] = w[0][15:0];
          end
        end
        for (int r = 0; r < ROWS; r++) begin
          for (int k = 0; k < 19; k++) begin
            if ($fscanf(fd, "%h", w[k]) != 1) errors++;
          end
          s.m_new[r] = w[0];
          s.l_new[r] = w[1];
          s.alpha[r] = w[2];
          for (int k = 0; k < KEYS; k++) s.p[r][24*k+:24] = w[3+k][23:0];
        end
        slices.push_back(s);
      end
      jobs.push_back(j);
    end
    $fclose(fd);
    if (jobs.size() == 0) begin
      $display("ERROR no jobs in %s", path);
      errors++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Row-state register file: a read sees every write of earlier cycles

  logic [63:0] state_mem[COPIES][STATE_ROWS];
  logic [63:0] read_pipe[RD_LAT];
  int grant_pct;

  initial begin
    for (int c = 0; c < COPIES; c++)
    for (int r = 0; r < STATE_ROWS; r++) state_mem[c][r] = {$urandom, $urandom};
  end

  always @(posedge clk) begin
    read_pipe[0] <= (rs_rd_en && rs_rd_gnt) ? state_mem[rs_rd_copy][rs_rd_row] : {$urandom, $urandom};
    for (int i = 1; i < RD_LAT; i++) read_pipe[i] <= read_pipe[i-1];
    if (rs_wr_en) state_mem[rs_wr_copy][rs_wr_row] <= rs_wr_ml;
  end
  assign rs_rd_ml = read_pipe[RD_LAT-1];

  always @(negedge clk) begin
    rs_rd_gnt <= ($urandom_range(99) < grant_pct);
  end

  // ---------------------------------------------------------------------------
  // Expected traffic

  typedef struct {
    logic [3:0] row;
    logic [KEYS*24-1:0] p;
    logic [31:0] alpha;
    logic [CMD_W-1:0] cmd;
  } p_exp_t;

  typedef struct {
    logic [1:0]  copy;
    logic [6:0]  row;
    logic [63:0] ml;
  } ml_exp_t;

  p_exp_t p_expect[$];
  ml_exp_t wr_expect[$];
  ml_exp_t rd_expect[$];
  int writes_pending[8];
  int p_done;
  int p_ready_pct;
  int wr_count;
  int p_shown;
  bit unchecked;

  // Bit j the parity of P value j, bit 16 that of alpha
  function automatic logic [KEYS:0] parity(logic [KEYS*24-1:0] p, logic [31:0] alpha);
    for (int k = 0; k < KEYS; k++) parity[k] = ^p[24*k+:24];
    parity[KEYS] = ^alpha;
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t %s", $time, what);
    end
  endtask

  always @(posedge clk) begin
    if (unchecked) begin
      // Outputs of a copy with a forced flop until the flush
    end else if (rst_n && p_valid && p_ready) begin
      if (p_expect.size() == 0) check(0, "p row with nothing expected");
      else begin
        p_exp_t e;
        e = p_expect.pop_front();
        check(p_row == e.row, $sformatf("p_row %0d, expected %0d", p_row, e.row));
        check(p_data == e.p, $sformatf(
              "p_data of row %0d (slice tag %0d): %h, expected %h", e.row, e.cmd[3:0], p_data, e.p
              ));
        check(p_alpha == e.alpha, $sformatf(
              "p_alpha of row %0d: %h, expected %h", e.row, p_alpha, e.alpha));
        check(p_cmd == e.cmd, $sformatf("p_cmd of row %0d: %h, expected %h", e.row, p_cmd, e.cmd));
        check(p_par == parity(e.p, e.alpha), $sformatf(
              "p_par of row %0d: %h, expected %h", e.row, p_par, parity(e.p, e.alpha)));
`ifdef RZF_SOFTMAX_PAIR
        // Place parity: write bank (command bits 16:15) and sub-block (6:4)
        check(p_wr_par == ^{e.cmd[16:15], e.cmd[6:4]}, $sformatf(
              "p_wr_par of row %0d: %b, expected %b", e.row, p_wr_par, ^{e.cmd[16:15], e.cmd[6:4]}));
`endif
      end
      p_done++;
    end
    if (!unchecked && rst_n && rs_wr_en) begin
      if (wr_expect.size() == 0) check(0, "row-state write with nothing expected");
      else begin
        ml_exp_t e;
        e = wr_expect.pop_front();
        check({rs_wr_copy, rs_wr_row} == {e.copy, e.row}, $sformatf(
              "row-state write to %0d/%0d, expected %0d/%0d", rs_wr_copy, rs_wr_row, e.copy, e.row
              ));
        check(rs_wr_ml == e.ml, $sformatf(
              "row-state write of row %0d: {l, m} %h, expected %h", e.row, rs_wr_ml, e.ml));
`ifdef RZF_SOFTMAX_PAIR
        check(rs_wr_par == ^{1'b1, e.copy, e.row}, $sformatf(
              "rs_wr_par of row %0d: %b, expected %b", e.row, rs_wr_par, ^{1'b1, e.copy, e.row}));
`endif
        writes_pending[e.row[6:4]]--;
      end
    end
`ifdef RZF_SOFTMAX_PAIR
    // The ML parity covers the enable, so it holds in every cycle
    if (!unchecked && rst_n && !rs_wr_en)
      check(rs_wr_par == ^{rs_wr_copy, rs_wr_row}, "rs_wr_par without a row-state write");
`endif
    if (!unchecked && rst_n && rs_rd_en && rs_rd_gnt) begin
      if (rd_expect.size() == 0) check(0, "row-state read with nothing expected");
      else begin
        ml_exp_t e;
        e = rd_expect.pop_front();
        check({rs_rd_copy, rs_rd_row} == {e.copy, e.row}, $sformatf(
              "row-state read of %0d/%0d, expected %0d/%0d", rs_rd_copy, rs_rd_row, e.copy, e.row));
      end
    end
  end

  // A row's m and l are written no later than the cycle its P row shows
  logic p_valid_q;
  logic p_moved_q;
  always @(posedge clk) begin
    p_valid_q <= p_valid;
    p_moved_q <= p_valid && p_ready;
    if (!rst_n) begin
      p_shown  = 0;
      wr_count = 0;
    end else begin
      if (rs_wr_en) wr_count++;
      if (!unchecked && p_valid && (!p_valid_q || p_moved_q)) begin
        p_shown++;
        check(wr_count >= p_shown, "P row shown before its row-state write");
      end
    end
  end

  always @(negedge clk) begin
    p_ready <= ($urandom_range(99) < p_ready_pct);
  end

  // ---------------------------------------------------------------------------
  // Driver

  bit abort;
  bit hold_input;
  bit driver_done;
  int stalls_full_rate;
  bit full_rate;
  bit accepted_any;

  always @(posedge clk) begin
    if (full_rate && accepted_any && sc_valid && !sc_ready) stalls_full_rate++;
    if (sc_valid && sc_ready) accepted_any = 1;
  end

  // Leaves sc_valid high after the transfer; the next row or idle() follows
  task automatic present_row(logic [3:0] row, logic [KEYS*32-1:0] data, logic [KEYS*16-1:0] bias,
                             logic [CMD_W-1:0] cmd, int valid_pct);
    while (hold_input || $urandom_range(
        99
    ) >= valid_pct) begin
      idle();
      @(negedge clk);
      if (abort) return;
    end
    sc_valid = 1'b1;
    sc_row   = row;
    sc_data  = data;
    sc_cmd   = cmd;
    sc_bias  = bias;
    do begin
      @(posedge clk);
      if (abort) return;
    end while (!sc_ready);
    @(negedge clk);
  endtask

  task automatic idle();
    sc_valid = 1'b0;
    sc_row   = 4'($urandom);
    sc_data  = {16{$urandom}};
    sc_bias  = {8{$urandom}};
  endtask

  task automatic run_slices(job_t j);
    for (int n = 0; n < j.slices; n++) begin
      slice_t s;
      int sub;
      s   = slices[j.first_slice+n];
      sub = int'(s.cmd[6:4]);
      // Interlock of the sequencer: earlier writes of this sub-block land first
      while (writes_pending[sub] != 0) begin
        idle();
        @(negedge clk);
        if (abort) return;
      end
      for (int r = 0; r < ROWS; r++) begin
        p_exp_t  pe;
        ml_exp_t we;
        ml_exp_t re;
        pe.row = 4'(r);
        pe.p = s.p[r];
        pe.alpha = s.alpha[r];
        pe.cmd = s.cmd;
        p_expect.push_back(pe);
        we.copy = s.cmd[16:15];
        we.row  = {sub[2:0], 4'(r)};
        we.ml   = {s.l_new[r], s.m_new[r]};
        wr_expect.push_back(we);
        if (!s.cmd[7]) begin
          re.copy = s.cmd[14:13];
          re.row  = {sub[2:0], 4'(r)};
          re.ml   = 0;
          rd_expect.push_back(re);
        end
      end
      writes_pending[sub] += ROWS;
      for (int r = 0; r < ROWS; r++) begin
        present_row(4'(r), s.scores[r], s.bias[r], s.cmd, j.sc_valid_pct);
        if (abort) return;
      end
    end
    idle();
  endtask

  task automatic start_job(job_t j);
    job_desc = {32{$urandom}};
    job_desc[31:0] = {14'd0, j.bias, j.causal, 16'h0040};
    job_desc[32*3+:32] = j.len_k;
    job_desc[32*4+:32] = j.offset;
    job_desc[32*5+:32] = j.scale;
    job_start <= 1'b1;
    @(negedge clk);
    job_start <= 1'b0;
    job_desc = {32{$urandom}};
    job_desc[32*5+:32] = ~j.scale;
  endtask

  task automatic clear_expectations();
    p_expect.delete();
    wr_expect.delete();
    rd_expect.delete();
    for (int s = 0; s < 8; s++) writes_pending[s] = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Lockstep pair: mismatch monitor, shadow-input flip and forced flop

  bit mismatch_allowed;
  int mismatch_cycles;
  int cycle_count;

`ifdef RZF_SOFTMAX_PAIR
  int inject_cycle;
  int inject_after;
  bit injected;
  int landed;
  logic [3:0] landed_row;
  logic [3:0] landed_tag;
  logic [KEYS*24-1:0] landed_p;
  bit hold_at_flush;
  logic [31:0] forced_c;

  always @(posedge clk) begin
    cycle_count++;
    if (rst_n && ls_mismatch) begin
      if (mismatch_allowed) mismatch_cycles++;
      else check(0, "ls_mismatch in a fault-free run");
    end

    // Where the injected flip meets a P row of the shadow
    if (u_dut.g_pair.sh_inject_now) begin
      landed++;
      landed_row = u_dut.g_pair.sh_p_row;
      landed_tag = u_dut.g_pair.sh_p_cmd[3:0];
      landed_p   = u_dut.g_pair.sh_p_data;
    end
    if (u_dut.g_pair.sh_flt_flush) hold_at_flush = u_dut.g_pair.sh_inject_hold;
  end

  always @(negedge clk) begin
    ls_inject_shadow <= (cycle_count == inject_cycle);
  end

  // Pulse ls_inject_shadow in the next cycle
  task automatic inject_shadow();
    mismatch_allowed = 1;
    mismatch_cycles = 0;
    landed = 0;
    inject_cycle = cycle_count + 1;
  endtask

  // A shadow injection gives exactly one cycle of ls_mismatch, from the P row
  // it lands on. With a job given, that is the job's first P row.
  task automatic check_injection(string what, int job);
    repeat (8) @(negedge clk);
    check(landed == 1, $sformatf("%s: the flip met %0d P rows", what, landed));
    check(mismatch_cycles == 1, $sformatf("%s: %0d cycles of ls_mismatch", what, mismatch_cycles));
    if (job >= 0) begin
      slice_t first;
      first = slices[jobs[job].first_slice];
      check(landed_row == 0 && landed_tag == first.cmd[3:0], $sformatf(
            "%s: the flip met row %0d of slice tag %0d, not the job's first P row",
            what,
            landed_row,
            landed_tag
            ));
      check(landed_p == first.p[0], $sformatf(
            "%s: the shadow's P row %h, expected %h", what, landed_p, first.p[0]));
    end
    injections_caught += int'(landed == 1 && mismatch_cycles == 1);
    $display("%s: the flip met row %0d of slice tag %0d (P %h), ls_mismatch for %0d cycles", what,
             landed_row, landed_tag, landed_p[23:0], mismatch_cycles);
    mismatch_allowed = 0;
  endtask

  // A one-cycle pulse of a test input while the pair is idle must give one
  // cycle of ls_mismatch
  task automatic pulse_test_input(bit flip, string what);
    mismatch_allowed = 1;
    mismatch_cycles  = 0;
    if (flip) ls_inject_cmp = 1'b1;
    else ls_selftest = 1'b1;
    @(negedge clk);
    ls_inject_cmp = 1'b0;
    ls_selftest   = 1'b0;
    // The self-test walk takes RZF_LS_ST_CYCLES (140) cycles and holds
    // ls_mismatch for 64 + GROUPS of them
    repeat (flip ? 6 : 160) @(negedge clk);
    check(mismatch_cycles == (flip ? 1 : 64 + u_dut.g_pair.u_cmp.GROUPS),
          $sformatf("%s: %0d cycles of ls_mismatch", what, mismatch_cycles));
    mismatch_allowed = 0;
  endtask

  task automatic force_main_c();
    forced_c = u_dut.u_main.sm_cfg_c ^ 32'h0000_0400;
    force u_dut.u_main.sm_cfg_c = forced_c;
    @(negedge clk);
    release u_dut.u_main.sm_cfg_c;
  endtask
`else
  always @(posedge clk) cycle_count++;
`endif

  // ---------------------------------------------------------------------------
  // Jobs

  typedef enum int {
    RUN_CUT,     // with the job's reset or flush
    RUN_PLAIN,   // from job_start to the end
    RUN_AGAIN,   // after a flush, without a new job_start
    RUN_INJECT,  // shadow injection after a random number of P rows
    RUN_INJECT_FLUSH,  // shadow injection held across a flush, then a flush
    RUN_FORCE    // one-cycle force of a main-copy flop, then a flush
  } run_t;

  localparam int CUT_NONE = 0;
  localparam int CUT_RESET = 1;
  localparam int CUT_FLUSH = 2;

  int flushes;
  int flushes_with_read;
  int injections_caught;
  int forces_caught;

  // Drops the slices in flight as a rollback does: the score array stops
  // offering its row in the cycle of flt_flush
  task automatic flush_job(bit read_in_flight);
    abort = 1;
    flt_flush = 1'b1;
    idle();
    @(negedge clk);
    flt_flush = 1'b0;
    wait fork;
    clear_expectations();
    p_shown   = 0;
    wr_count  = 0;
    unchecked = 0;
    flushes++;
    flushes_with_read += int'(read_in_flight);
    repeat (FLUSH_SETTLE) begin
      @(negedge clk);
      check(!p_valid && !rs_wr_en && !rs_rd_en, "output or row-state access after the flush");
    end
  endtask

  task automatic run_job(input int index, input run_t mode, output int cut);
    job_t j;
    int   cycles;
    int   forced_at;
    j = jobs[index];
    cut = CUT_NONE;
    forced_at = 0;
    p_ready_pct = j.p_ready_pct;
    grant_pct = j.grant_pct;
    full_rate = (j.p_ready_pct == 100 && j.sc_valid_pct == 100 && j.grant_pct == 100);
    accepted_any = 0;
    abort = 0;
    p_done = 0;
    if (mode != RUN_AGAIN) start_job(j);
`ifdef RZF_SOFTMAX_PAIR
    injected = 0;
`endif
    driver_done = 0;
    fork
      begin
        run_slices(j);
        driver_done = 1;
      end
    join_none
    cycles = 0;
    while (1) begin
      @(negedge clk);
      #1;
      cycles++;
      if (mode == RUN_CUT && j.reset_after != 0 && p_done >= j.reset_after) begin
        // Reset while rows of the job are in flight
        abort = 1;
        wait fork;
        idle();
        rst_n <= 1'b0;
        repeat (3) @(negedge clk);
        clear_expectations();
        rst_n <= 1'b1;
        @(negedge clk);
        $display("job %0d: reset after %0d P rows", index, p_done);
        cut = CUT_RESET;
        return;
      end
      // Flush in a cycle in which a row-state read is granted, so that its
      // word returns after the flush
      if (mode == RUN_CUT && j.flush_after != 0 && p_done >= j.flush_after &&
          ((rs_rd_en && rs_rd_gnt) || p_done >= j.flush_after + 64)) begin
        $display("job %0d: flush after %0d P rows%s", index, p_done,
                 rs_rd_en && rs_rd_gnt ? " with a read granted" : "");
        flush_job(rs_rd_en && rs_rd_gnt);
        cut = CUT_FLUSH;
        return;
      end
`ifdef RZF_SOFTMAX_PAIR
      if (mode == RUN_INJECT && !injected && p_done >= inject_after) begin
        inject_shadow();
        injected = 1;
      end
      // Stop the scores until the main copy has offered no P row for two
      // cycles, then flush. The shadow sees the pulse one cycle after the
      // flush and offers no P row before its own flush two cycles later, so
      // the flip is held across it.
      if (mode == RUN_INJECT_FLUSH && p_done >= inject_after) begin
        hold_input = 1;
        if (!p_valid && !p_valid_q) begin
          $display("job %0d: shadow injection and flush after %0d P rows", index, p_done);
          inject_shadow();
          hold_at_flush = 0;
          flush_job(0);
          hold_input = 0;
          check(landed == 0 && hold_at_flush, $sformatf(
                "the flip was not held across the flush (%0d P rows met)", landed));
          cut = CUT_FLUSH;
          return;
        end
      end
      if (mode == RUN_FORCE && forced_at == 0 && p_done >= FORCE_AFTER) begin
        // The main copy's outputs are wrong from here until the flush
        mismatch_allowed = 1;
        mismatch_cycles = 0;
        unchecked = 1;
        force_main_c();
        forced_at = cycles;
      end
      if (mode == RUN_FORCE && forced_at != 0 &&
          (mismatch_cycles != 0 || cycles > forced_at + MISMATCH_WAIT)) begin
        $display("job %0d: forced bit 10 of the main copy's c, ls_mismatch for %0d cycles", index,
                 mismatch_cycles);
        check(mismatch_cycles != 0, "no ls_mismatch after forcing a main-copy flop");
        forces_caught += int'(mismatch_cycles != 0);
        flush_job(0);
        // The shadow flushes two cycles later and the comparator follows
        mismatch_allowed = 0;
        cut = CUT_FLUSH;
        return;
      end
`endif
      // Done once every row is presented and everything it owes has come out
      if (driver_done && p_expect.size() == 0 && wr_expect.size() == 0 && rd_expect.size() == 0)
        break;
      if (cycles > TIMEOUT) begin
        check(0, $sformatf(
              "job %0d timed out with %0d P rows and %0d writes outstanding",
              index,
              p_expect.size(),
              wr_expect.size()
              ));
        abort = 1;
        wait fork;
        clear_expectations();
        break;
      end
    end
    wait fork;
    $display("job %0d: %0d slices in %0d cycles", index, j.slices, cycles);
  endtask

  // An engine clear between jobs, while the unit is idle
  task automatic clear_engine();
    eng_clear = 1'b1;
    @(negedge clk);
    eng_clear = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  initial begin
    string dir;
    errors = 0;
    checks = 0;
    stalls_full_rate = 0;
    // A falling edge, so that the shadow's reset chain clears before the
    // first clock edge whatever its initial state
    rst_n = 1;
    #1 rst_n = 0;
    job_start = 0;
    eng_clear = 0;
    flt_flush = 0;
    sc_valid = 0;
    sc_row = 0;
    sc_data = 0;
    sc_cmd = 0;
    sc_bias = 0;
    job_desc = 0;
    p_ready_pct = 100;
    grant_pct = 100;
    unchecked = 0;
    hold_input = 0;
    mismatch_allowed = 0;
    mismatch_cycles = 0;
    cycle_count = 0;
    flushes = 0;
    flushes_with_read = 0;
    injections_caught = 0;
    forces_caught = 0;
`ifdef RZF_SOFTMAX_PAIR
    ls_selftest = 0;
    ls_inject_cmp = 0;
    ls_inject_shadow = 0;
    inject_cycle = -1;
    landed = 0;
    hold_at_flush = 0;
`endif
    for (int s = 0; s < 8; s++) writes_pending[s] = 0;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    load_vectors({dir, "/softmax.hex"});
    main_jobs = jobs.size();
`ifdef RZF_SOFTMAX_PAIR
    load_vectors({dir, "/inject.hex"});
`endif
    repeat (3) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    for (int i = 0; i < main_jobs; i++) begin
      int cut;
      run_job(i, RUN_CUT, cut);
      if (cut == CUT_RESET) run_job(i, RUN_PLAIN, cut);
      if (cut == CUT_FLUSH) run_job(i, RUN_AGAIN, cut);
      if (i % 3 == 2) clear_engine();
    end
    check(flushes_with_read != 0, $sformatf(
          "none of %0d flushes met a granted row-state read", flushes));
`ifdef RZF_SOFTMAX_PAIR
    begin
      int cut;
      pulse_test_input(0, "ls_selftest");
      pulse_test_input(1, "ls_inject_cmp");

      // Random scores, after a random number of P rows
      inject_after = $urandom_range(1, 300);
      run_job(0, RUN_INJECT, cut);
      check_injection($sformatf("job 0: shadow injection after %0d P rows", inject_after), -1);

      // While idle the flip waits for the next job's first P row: a row of
      // zero scores, then a fully masked row
      for (int k = 0; k < 2; k++) begin
        inject_shadow();
        repeat (40) @(negedge clk);
        check(landed == 0 && mismatch_cycles == 0, "the flip took effect while no P row came");
        run_job(main_jobs + k, RUN_PLAIN, cut);
        check_injection($sformatf("job %0d: shadow injection while idle", main_jobs + k),
                        main_jobs + k);
      end
      run_job(0, RUN_PLAIN, cut);

      // Held across a flush, the flip meets the first P row after it
      inject_after = 50;
      run_job(0, RUN_INJECT_FLUSH, cut);
      if (cut == CUT_FLUSH) run_job(0, RUN_AGAIN, cut);
      else check(0, "the injection run ended without a flush");
      check_injection("job 0: shadow injection across a flush", 0);

      // An engine clear drops it
      inject_shadow();
      repeat (4) @(negedge clk);
      check(u_dut.g_pair.sh_inject_hold, "the flip is not held while idle");
      mismatch_allowed = 0;
      clear_engine();
      run_job(0, RUN_PLAIN, cut);
      repeat (8) @(negedge clk);
      check(landed == 0, "the flip met a P row after an engine clear");
      $display("job 0: shadow injection dropped by an engine clear, the flip met %0d P rows",
               landed);

      run_job(0, RUN_FORCE, cut);
      if (cut == CUT_FLUSH) run_job(0, RUN_AGAIN, cut);
      else check(0, "the forced run ended without a flush");
      check(injections_caught == 4 && forces_caught == 1, "pair faults not caught");
    end
`endif
    check(stalls_full_rate == 0, $sformatf("%0d sc stalls in a full-rate job", stalls_full_rate));
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
