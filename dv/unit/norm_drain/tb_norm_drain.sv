// Normalizer against the model's normalizer rows: sub-blocks of 16 rows are
// placed in the O banks and the row state, drained, and every output beat,
// log-sum-exp group and status pulse is compared. Jobs cover every head
// dimension in BF16 and FP32, with and without log-sum-exp, partial and
// empty drains, and stalls on the write side and on both read ports.
module tb_norm_drain;

  localparam int ROWS = 16;
  localparam int D_MAX = 128;
  localparam int WORD_W = 2048;
  localparam int O_BANKS = 3;
  localparam int O_DEPTH = 256;
  localparam int STATE_ROWS = 128;
  localparam int RS_LAT = 2;
  localparam int RD_LAT = 3;
  localparam int TIMEOUT = 100000;
  localparam longint WATCHDOG_CYCLES = 36000;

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
  logic drn_valid;
  logic drn_ready;
  logic [1:0] drn_bank;
  logic [2:0] drn_sub;
  logic [15:0] drn_head;
  logic [31:0] drn_row_pos;
  logic [4:0] drn_rows;
  logic drn_empty;
  logic n_rs_en;
  logic n_rs_gnt;
  logic [1:0] n_rs_copy;
  logic [6:0] n_rs_row;
  logic [63:0] n_rs_ml;
  logic [63:0] n_rs_ca;
  logic n_rd_en;
  logic n_rd_gnt;
  logic [1:0] n_rd_bank;
  logic [7:0] n_rd_addr;
  logic [WORD_W-1:0] n_rd_data;
  logic nw_valid;
  logic nw_ready;
  logic nw_kind;
  logic [15:0] nw_head;
  logic [31:0] nw_row;
  logic [2:0] nw_beat;
  logic nw_last;
  logic nw_eod;
  logic [4:0] nw_rows;
  logic [511:0] nw_data;
  logic nrm_nan;
  logic nrm_overflow;
  logic [4:0] nrm_masked;
  logic nrm_chk_fail;
  logic nrm_rd_first;

  rzf_norm u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_desc    (job_desc),
      .job_start   (job_start),
      .eng_clear   (eng_clear),
      .ls_flush    (1'b0),
      .drn_valid   (drn_valid),
      .drn_ready   (drn_ready),
      .drn_bank    (drn_bank),
      .drn_sub     (drn_sub),
      .drn_head    (drn_head),
      .drn_row_pos (drn_row_pos),
      .drn_rows    (drn_rows),
      .drn_empty   (drn_empty),
      .n_rs_en     (n_rs_en),
      .n_rs_gnt    (n_rs_gnt),
      .n_rs_copy   (n_rs_copy),
      .n_rs_row    (n_rs_row),
      .n_rs_ml     (n_rs_ml),
      .n_rs_ca     (n_rs_ca),
      .n_rd_en     (n_rd_en),
      .n_rd_gnt    (n_rd_gnt),
      .n_rd_bank   (n_rd_bank),
      .n_rd_addr   (n_rd_addr),
      .n_rd_data   (n_rd_data),
      .nw_valid    (nw_valid),
      .nw_ready    (nw_ready),
      .nw_kind     (nw_kind),
      .nw_head     (nw_head),
      .nw_row      (nw_row),
      .nw_beat     (nw_beat),
      .nw_last     (nw_last),
      .nw_eod      (nw_eod),
      .nw_rows     (nw_rows),
      .nw_data     (nw_data),
      .nrm_nan     (nrm_nan),
      .nrm_overflow(nrm_overflow),
      .nrm_masked  (nrm_masked),
      .nrm_chk_fail(nrm_chk_fail),
      .nrm_rd_first(nrm_rd_first)
  );

  // ---------------------------------------------------------------------------
  // Model rows, grouped by head dimension and output format

  typedef struct {
    logic [31:0] m;
    logic [31:0] l;
    logic [D_MAX*32-1:0] o;
    logic [D_MAX*32-1:0] out;
    logic [31:0] lse;
    logic [3:0] flags;
    logic [31:0] c;
    logic [31:0] a;
  } row_t;

  row_t groups [int][$];  // key: d * 2 + out_fp32
  int   errors;
  int   checks;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t %s", $time, what);
    end
  endtask

  task automatic load(string path);
    int fd;
    logic [7:0] d;
    logic [3:0] fp32;
    row_t r;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      check(0, {"cannot open ", path});
      return;
    end
    while ($fscanf(
        fd, "%h %h %h %h %h %h %h %h %h %h", d, fp32, r.m, r.l, r.o, r.out, r.lse, r.flags, r.c, r.a
    ) == 10) begin
      groups[int'(d)*2+int'(fp32[0])].push_back(r);
    end
    $fclose(fd);
    if (groups.size() == 0) check(0, {"no rows in ", path});
  endtask

  // ---------------------------------------------------------------------------
  // Scratchpad model: O banks and row state, fixed latency, random grants

  logic [WORD_W-1:0] o_mem[O_BANKS][O_DEPTH];
  logic [63:0] rs_mem[O_BANKS][STATE_ROWS];
  logic [63:0] ca_mem[O_BANKS][STATE_ROWS];
  logic [63:0] ca_pipe[RS_LAT];
  logic [63:0] rs_pipe[RS_LAT];
  logic [WORD_W-1:0] rd_pipe[RD_LAT];
  int grant_pct;
  int ready_pct;

  always @(posedge clk) begin
    rs_pipe[0] <= (n_rs_en && n_rs_gnt) ? rs_mem[n_rs_copy][n_rs_row] : {$urandom, $urandom};
    for (int i = 1; i < RS_LAT; i++) rs_pipe[i] <= rs_pipe[i-1];
    ca_pipe[0] <= (n_rs_en && n_rs_gnt) ? ca_mem[n_rs_copy][n_rs_row] : {$urandom, $urandom};
    for (int i = 1; i < RS_LAT; i++) ca_pipe[i] <= ca_pipe[i-1];
    rd_pipe[0] <= (n_rd_en && n_rd_gnt) ? o_mem[n_rd_bank][n_rd_addr] : {64{$urandom}};
    for (int i = 1; i < RD_LAT; i++) rd_pipe[i] <= rd_pipe[i-1];
  end
  assign n_rs_ml   = rs_pipe[RS_LAT-1];
  assign n_rs_ca   = ca_pipe[RS_LAT-1];
  assign n_rd_data = rd_pipe[RD_LAT-1];

  // The rows' C is the model's sum of the same O, so the check never fails
  always @(posedge clk) begin
    if (rst_n && nrm_chk_fail) check(0, "drain check failed on a fault-free read");
  end

  // Words of a drain's first pass taken back, the ones whose row 0 is used
  int firsts;
  always @(posedge clk) begin
    if (rst_n && nrm_rd_first) firsts++;
  end

  always @(negedge clk) begin
    n_rs_gnt <= ($urandom_range(99) < grant_pct);
    n_rd_gnt <= ($urandom_range(99) < grant_pct);
    nw_ready <= ($urandom_range(99) < ready_pct);
  end

  // ---------------------------------------------------------------------------
  // Expected beats and status

  typedef struct {
    logic kind;
    logic [15:0] head;
    logic [31:0] row;
    logic [2:0] beat;
    logic last;
    logic eod;
    logic [4:0] rows;
    logic [511:0] data;
  } beat_t;

  typedef struct {
    bit nan;
    bit overflow;
    logic [4:0] masked;
  } status_t;

  beat_t beat_expect[$];
  status_t status_expect[$];
  int beats_seen;
  int gaps;
  bit count_gaps;
  logic [63:0] cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && nw_valid && nw_ready) begin
      if (beat_expect.size() == 0) check(0, "beat with nothing expected");
      else begin
        beat_t e;
        e = beat_expect.pop_front();
        check(
            {nw_kind, nw_head, nw_row, nw_beat, nw_last, nw_eod, nw_rows} ==
                  {e.kind, e.head, e.row, e.beat, e.last, e.eod, e.rows},
            $sformatf(
            "beat fields kind %0d head %0d row %0d beat %0d last %0d eod %0d rows %0d, expected %0d %0d %0d %0d %0d %0d %0d",
            nw_kind,
            nw_head,
            nw_row,
            nw_beat,
            nw_last,
            nw_eod,
            nw_rows,
            e.kind,
            e.head,
            e.row,
            e.beat,
            e.last,
            e.eod,
            e.rows
            ));
        check(nw_data == e.data, $sformatf(
              "beat data of row %0d beat %0d kind %0d:\n got %h\n exp %h",
              e.row,
              e.beat,
              e.kind,
              nw_data,
              e.data
              ));
      end
      beats_seen++;
    end
    if (rst_n && count_gaps && beats_seen > 0 && beat_expect.size() != 0 && !nw_valid) gaps++;
    if (rst_n && (nrm_nan || nrm_overflow || nrm_masked != 0)) begin
      if (status_expect.size() == 0) check(0, "status pulse with nothing expected");
      else begin
        status_t e;
        e = status_expect.pop_front();
        check({nrm_nan, nrm_overflow, nrm_masked} == {e.nan, e.overflow, e.masked}, $sformatf(
              "status nan %0d overflow %0d masked %0d, expected %0d %0d %0d",
              nrm_nan,
              nrm_overflow,
              nrm_masked,
              e.nan,
              e.overflow,
              e.masked
              ));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Drains

  typedef struct {
    logic [1:0] bank;
    logic [2:0] sub;
    logic [15:0] head;
    logic [31:0] row_pos;
    int rows;
    bit empty;
    row_t r[ROWS];
  } drain_t;

  function automatic bit bf16_nan(logic [15:0] x);
    return x[14:7] == 8'hFF && x[6:0] != 0;
  endfunction
  function automatic bit bf16_inf(logic [15:0] x);
    return x[14:0] == 15'h7F80;
  endfunction
  function automatic bit fp32_nan(logic [31:0] x);
    return x[30:23] == 8'hFF && x[22:0] != 0;
  endfunction
  function automatic bit fp32_inf(logic [31:0] x);
    return x[30:0] == 31'h7F800000;
  endfunction

  // Places a drain's O rows and row state, and queues what it must produce
  task automatic prepare(drain_t dr, int d, bit fp32, bit lse);
    int beats;
    status_t st;
    beats = fp32 ? d / 16 : (d + 31) / 32;
    for (int g = 0; g < 32; g++) begin
      logic [WORD_W-1:0] w;
      w = {64{$urandom}};
      for (int r = 0; r < ROWS; r++)
      for (int k = 0; k < 4; k++) if (4 * g + k < d) w[32*(4*r+k)+:32] = dr.r[r].o[32*(4*g+k)+:32];
      o_mem[dr.bank][{dr.sub, 5'(g)}] = w;
    end
    for (int r = 0; r < ROWS; r++) begin
      rs_mem[dr.bank][{dr.sub, 4'(r)}] = {dr.r[r].l, dr.r[r].m};
      ca_mem[dr.bank][{dr.sub, 4'(r)}] = {dr.r[r].a, dr.r[r].c};
    end
    st = '{nan: 0, overflow: 0, masked: 0};
    for (int r = 0; r < dr.rows; r++) begin
      logic [D_MAX*32-1:0] out;
      out = dr.r[r].out;
      if (fp32) begin
        for (int c = 0; c < d; c++) begin
          st.nan |= fp32_nan(out[32*c+:32]);
          st.overflow |= fp32_inf(out[32*c+:32]);
        end
      end else begin
        for (int c = 0; c < d; c++) begin
          st.nan |= bf16_nan(out[16*c+:16]);
          st.overflow |= bf16_inf(out[16*c+:16]);
        end
      end
      st.masked += 5'(dr.r[r].flags[1]);
      for (int b = 0; b < beats; b++) begin
        beat_t e;
        int bytes;
        bytes  = (fp32 ? 4 : 2) * d;
        e.kind = 0;
        e.head = dr.head;
        e.row  = dr.row_pos + 32'(r);
        e.beat = 3'(b);
        e.last = (b == beats - 1);
        e.eod  = !lse && r == dr.rows - 1 && b == beats - 1;
        e.rows = 5'(dr.rows);
        e.data = '0;
        for (int byte_index = 0; byte_index < 64; byte_index++)
        if (64 * b + byte_index < bytes) e.data[8*byte_index+:8] = out[8*(64*b+byte_index)+:8];
        beat_expect.push_back(e);
      end
    end
    if (lse) begin
      beat_t e;
      e.kind = 1;
      e.head = dr.head;
      e.row  = dr.row_pos;
      e.beat = 0;
      e.last = 1;
      e.eod  = 1;
      e.rows = 5'(dr.rows);
      e.data = '0;
      for (int r = 0; r < dr.rows; r++) begin
        e.data[32*r+:32] = dr.r[r].lse;
        st.nan |= fp32_nan(dr.r[r].lse);
      end
      beat_expect.push_back(e);
    end
    if (st.nan || st.overflow || st.masked != 0) status_expect.push_back(st);
  endtask

  task automatic run_job(int d, bit fp32, bit lse, int drains, int empties, int partial,
                         int valid_pct, int ready_percent, int grants);
    int firsts_expect;
    drain_t list[$];
    row_t pool[$];
    row_t masked_row;
    bit have_masked;
    int cycles;
    int key;
    key = d * 2 + int'(fp32);
    if (!groups.exists(key) || groups[key].size() < ROWS) begin
      check(0, $sformatf("too few model rows for d %0d fp32 %0d", d, fp32));
      return;
    end
    pool = groups[key];
    // A fully masked row writes zeros whatever its width, so any will do
    have_masked = 0;
    foreach (groups[g])
      foreach (groups[g][i])
        if (groups[g][i].flags[1]) begin
          masked_row  = groups[g][i];
          have_masked = 1;
        end

    // Sub-blocks from consecutive model rows; empty drains take the model's
    // fully masked row for every row
    for (int n = 0; n < drains; n++) begin
      drain_t dr;
      dr.bank = 2'(n % 3);
      dr.sub = 3'((n / 3) % 8);
      dr.head = 16'($urandom);
      dr.row_pos = $urandom & 32'h0FFF_FFF0;
      dr.empty = (n % drains) < empties;
      dr.rows = (n >= drains - partial) ? 1 + $urandom_range(14) : ROWS;
      for (int r = 0; r < ROWS; r++) dr.r[r] = pool[(n*ROWS+r)%pool.size()];
      if (dr.empty) begin
        if (!have_masked) begin
          check(0, "no fully masked model row for an empty drain");
          return;
        end
        for (int r = 0; r < ROWS; r++) begin
          dr.r[r]   = masked_row;
          dr.r[r].m = {$urandom};
          dr.r[r].l = {$urandom};
          dr.r[r].o = {128{$urandom}};
        end
      end
      list.push_back(dr);
    end
    foreach (list[n]) prepare(list[n], d, fp32, lse);
    firsts_expect = 0;
    foreach (list[n]) if (!list[n].empty) firsts_expect += d / 4;
    firsts = 0;

    grant_pct = grants;
    ready_pct = ready_percent;
    count_gaps = (ready_percent == 100 && grants == 100 && valid_pct == 100);
    gaps = 0;
    beats_seen = 0;
    job_desc = {32{$urandom}};
    job_desc[31:0] = {8'd0, 1'b0, lse, fp32, 5'd0, 4'd0, 4'd1, 8'(d)};
    job_start = 1;
    @(negedge clk);
    job_start = 0;
    job_desc  = {32{$urandom}};

    fork
      begin
        foreach (list[n]) begin
          while ($urandom_range(
              99
          ) >= valid_pct) begin
            drn_valid = 0;
            @(negedge clk);
          end
          drn_valid = 1;
          drn_bank = list[n].bank;
          drn_sub = list[n].sub;
          drn_head = list[n].head;
          drn_row_pos = list[n].row_pos;
          drn_rows = 5'(list[n].rows);
          drn_empty = list[n].empty;
          do @(posedge clk); while (!drn_ready);
          @(negedge clk);
        end
        drn_valid = 0;
      end
    join_none
    cycles = 0;
    while (beat_expect.size() != 0 || status_expect.size() != 0) begin
      @(negedge clk);
      cycles++;
      if (cycles > TIMEOUT) begin
        check(0, $sformatf(
              "d %0d fp32 %0d lse %0d: timed out with %0d beats outstanding",
              d,
              fp32,
              lse,
              beat_expect.size()
              ));
        beat_expect.delete();
        status_expect.delete();
        break;
      end
    end
    wait fork;
    repeat (4) @(negedge clk);
    check(firsts == firsts_expect, $sformatf(
          "d %0d fp32 %0d: %0d first-pass words taken, expected %0d", d, fp32, firsts, firsts_expect));
    if (count_gaps)
      check(gaps == 0, $sformatf("d %0d fp32 %0d: %0d idle write cycles at full rate", d, fp32, gaps
            ));
    $display("job d %0d fp32 %0d lse %0d: %0d drains, %0d beats in %0d cycles, %0d idle", d, fp32,
             lse, drains, beats_seen, cycles, gaps);
  endtask

  // An engine clear while a drain waits at a closed write side: the beat on
  // offer and everything behind it are dropped, nothing more is offered and
  // no drain is taken before the next job_start.
  task automatic clear_job(int d, bit fp32, bit lse);
    drain_t dr;
    row_t pool[$];
    int cycles;
    pool = groups[d*2+int'(fp32)];
    dr.bank = 2'd1;
    dr.sub = 3'd2;
    dr.head = 16'($urandom);
    dr.row_pos = $urandom & 32'h0FFF_FFF0;
    dr.empty = 0;
    dr.rows = ROWS;
    for (int r = 0; r < ROWS; r++) dr.r[r] = pool[r%pool.size()];
    prepare(dr, d, fp32, lse);
    beat_expect.delete();
    status_expect.delete();

    grant_pct = 100;
    ready_pct = 0;
    job_desc = {32{$urandom}};
    job_desc[31:0] = {8'd0, 1'b0, lse, fp32, 5'd0, 4'd0, 4'd1, 8'(d)};
    job_start = 1;
    @(negedge clk);
    job_start = 0;
    for (int n = 0; n < 2; n++) begin
      drn_valid = 1;
      drn_bank = dr.bank;
      drn_sub = dr.sub;
      drn_head = dr.head;
      drn_row_pos = dr.row_pos;
      drn_rows = 5'(dr.rows);
      drn_empty = 0;
      do @(posedge clk); while (!drn_ready);
      @(negedge clk);
    end
    drn_valid = 0;
    cycles = 0;
    while (!nw_valid && cycles < 1000) begin
      @(negedge clk);
      cycles++;
    end
    check(nw_valid, "clear: no beat on offer before the clear");
    repeat (5) @(negedge clk);

    eng_clear = 1;
    #1;
    check(!nw_valid && !drn_ready && !n_rd_en && !n_rs_en, "clear: requests and offer in the clear cycle");
    @(negedge clk);
    eng_clear = 0;
    ready_pct = 100;
    beats_seen = 0;
    repeat (300) begin
      @(negedge clk);
      check(!nw_valid && !drn_ready && !n_rd_en && !n_rs_en, "clear: activity after the clear");
    end
    check(beats_seen == 0, $sformatf("clear: %0d beats taken after the clear", beats_seen));
    check(u_dut.nrm_slots_used == 0, "clear: slots left in use");
    $display("clear d %0d fp32 %0d lse %0d: beat dropped after %0d cycles at a closed write side", d,
             fp32, lse, cycles);
  endtask

  // Cycle watchdog, +watchdog_cycles=N overrides
  longint watchdog_cycles = WATCHDOG_CYCLES;
  initial void'($value$plusargs("watchdog_cycles=%d", watchdog_cycles));
  always @(posedge clk) begin
    if (cycle > watchdog_cycles)
      $fatal(1, "FAIL norm_drain: watchdog, no finish after %0d cycles", watchdog_cycles);
  end

  initial begin
    string dir;
    int dims[7];
    dims = '{32, 48, 64, 80, 96, 112, 128};
    errors = 0;
    checks = 0;
    cycle = 0;
    rst_n = 0;
    job_start = 0;
    eng_clear = 0;
    drn_valid = 0;
    job_desc = 0;
    grant_pct = 100;
    ready_pct = 100;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    load({dir, "/normalizer_row.txt"});
    repeat (3) @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    // Full rate at both ends of the head dimension
    run_job(32, 0, 1, 12, 0, 0, 100, 100, 100);
    run_job(128, 0, 1, 8, 0, 0, 100, 100, 100);
    run_job(128, 1, 1, 8, 0, 0, 100, 100, 100);
    run_job(32, 1, 0, 12, 0, 0, 100, 100, 100);
    // Every head dimension and format, stalls, partial and empty drains
    foreach (dims[i]) begin
      run_job(dims[i], 0, (i % 2) == 0, 6, 1, 1, 70, 60, 85);
      run_job(dims[i], 1, (i % 2) == 1, 6, 1, 1, 80, 50, 75);
    end
    run_job(64, 0, 1, 5, 5, 2, 50, 30, 50);
    // An engine clear at a closed write side, then a job as usual
    clear_job(64, 0, 1);
    run_job(64, 0, 1, 6, 0, 0, 100, 100, 100);
    clear_job(128, 1, 0);
    run_job(48, 1, 1, 6, 1, 1, 80, 60, 85);

    $display("%0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
