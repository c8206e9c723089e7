// Softmax unit against model slices: P rows, alpha, commands, row-state
// reads and writes, with stalls on every port and a reset in mid-slice
module tb_softmax_slices;

  localparam int KEYS = 16;
  localparam int ROWS = 16;
  localparam int RD_LAT = 2;
  localparam int CMD_W = 81;
  localparam int COPIES = 3;
  localparam int STATE_ROWS = 128;
  localparam int TIMEOUT = 200000;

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
  logic rs_rd_en;
  logic rs_rd_gnt;
  logic [1:0] rs_rd_copy;
  logic [6:0] rs_rd_row;
  logic [63:0] rs_rd_ml;
  logic rs_wr_en;
  logic [1:0] rs_wr_copy;
  logic [6:0] rs_wr_row;
  logic [63:0] rs_wr_ml;

  rzf_softmax u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .job_desc  (job_desc),
      .job_start (job_start),
      .eng_clear (eng_clear),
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

  // ---------------------------------------------------------------------------
  // Vectors

  typedef struct {
    logic [CMD_W-1:0] cmd;
    logic [KEYS*32-1:0] scores[ROWS];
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
    int slices;
    int reset_after;
    int p_ready_pct;
    int sc_valid_pct;
    int grant_pct;
    int first_slice;
  } job_t;

  job_t jobs[$];
  slice_t slices[$];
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
    logic [31:0] h[9];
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
              fd, "%h %h %h %h %h %h %h %h %h", h[0], h[1], h[2], h[3], h[4], h[5], h[6], h[7], h[8]
          ) != 9) begin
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

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t %s", $time, what);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && p_valid && p_ready) begin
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
      end
      p_done++;
    end
    if (rst_n && rs_wr_en) begin
      if (wr_expect.size() == 0) check(0, "row-state write with nothing expected");
      else begin
        ml_exp_t e;
        e = wr_expect.pop_front();
        check({rs_wr_copy, rs_wr_row} == {e.copy, e.row}, $sformatf(
              "row-state write to %0d/%0d, expected %0d/%0d", rs_wr_copy, rs_wr_row, e.copy, e.row
              ));
        check(rs_wr_ml == e.ml, $sformatf(
              "row-state write of row %0d: {l, m} %h, expected %h", e.row, rs_wr_ml, e.ml));
        writes_pending[e.row[6:4]]--;
      end
    end
    if (rst_n && rs_rd_en && rs_rd_gnt) begin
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
      if (p_valid && (!p_valid_q || p_moved_q)) begin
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
  bit driver_done;
  int stalls_full_rate;
  bit full_rate;
  bit accepted_any;

  always @(posedge clk) begin
    if (full_rate && accepted_any && sc_valid && !sc_ready) stalls_full_rate++;
    if (sc_valid && sc_ready) accepted_any = 1;
  end

  // Leaves sc_valid high after the transfer; the next row or idle() follows
  task automatic present_row(logic [3:0] row, logic [KEYS*32-1:0] data, logic [CMD_W-1:0] cmd,
                             int valid_pct);
    while ($urandom_range(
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
    sc_bias  = {8{$urandom}};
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
        present_row(4'(r), s.scores[r], s.cmd, j.sc_valid_pct);
        if (abort) return;
      end
    end
    idle();
  endtask

  task automatic start_job(job_t j);
    job_desc = {32{$urandom}};
    job_desc[31:0] = {15'd0, j.causal, 16'h0040};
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

  // Returns 1 when the job was cut short by a reset
  task automatic run_job(input int index, input bit allow_reset, output bit was_reset);
    job_t j;
    int   cycles;
    j = jobs[index];
    was_reset = 0;
    p_ready_pct = j.p_ready_pct;
    grant_pct = j.grant_pct;
    full_rate = (j.p_ready_pct == 100 && j.sc_valid_pct == 100 && j.grant_pct == 100);
    accepted_any = 0;
    abort = 0;
    p_done = 0;
    start_job(j);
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
      cycles++;
      if (allow_reset && j.reset_after != 0 && p_done >= j.reset_after) begin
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
        was_reset = 1;
        return;
      end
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

  initial begin
    string dir;
    errors = 0;
    checks = 0;
    stalls_full_rate = 0;
    rst_n = 0;
    job_start = 0;
    eng_clear = 0;
    sc_valid = 0;
    sc_row = 0;
    sc_data = 0;
    sc_cmd = 0;
    sc_bias = 0;
    job_desc = 0;
    p_ready_pct = 100;
    grant_pct = 100;
    for (int s = 0; s < 8; s++) writes_pending[s] = 0;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    load_vectors({dir, "/softmax.hex"});
    repeat (3) @(negedge clk);
    rst_n = 1;
    @(negedge clk);
    foreach (jobs[i]) begin
      bit was_reset;
      run_job(i, 1, was_reset);
      if (was_reset) run_job(i, 0, was_reset);
    end
    check(stalls_full_rate == 0, $sformatf("%0d sc stalls in a full-rate job", stalls_full_rate));
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
