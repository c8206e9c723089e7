// Normalizer lockstep pair against the model's normalizer rows, with a write
// DMA model that drops the open part of a drain on nw_drop. Jobs without
// faults must show no mismatch; jobs with a forced main-copy flop, a flipped
// shadow input or a comparator flip at a drain's last beat or status cycle
// must show one recovery and still deliver every drain once and bit-exact.
// A shadow injection at any time must give exactly one recovery, and the
// comparator's self-test walk in mid-job must recover without counting as a
// re-drain. A corrupted O word on the drain read must fail the drain check
// and show a re-drain without a mismatch. An engine clear at a closed write
// DMA must drop the job's beats, and the next job must run as usual.
module tb_norm_pair #(
    parameter int RZF_HAS_SAFETY = 1
);

  localparam int ROWS = 16;
  localparam int D_MAX = 128;
  localparam int WORD_W = 2048;
  localparam int O_BANKS = 3;
  localparam int O_DEPTH = 256;
  localparam int STATE_ROWS = 128;
  localparam int RS_LAT = 2;
  localparam int RD_LAT = 3;
  localparam int TIMEOUT = 100000;
  localparam longint WATCHDOG_CYCLES = 60000;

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
  logic nw_drop;
  logic wr_redrain;
  logic wr_drain_taken;
  logic wr_held;
  logic nrm_redrain_fatal;
  logic nrm_chk_redrain;
  logic nrm_nan;
  logic nrm_overflow;
  logic [4:0] nrm_masked;
  logic ls_mismatch;
  logic ls_selftest;
  logic ls_inject_cmp;
  logic ls_inject_shadow;

  rzf_norm_pair #(
      .RZF_HAS_SAFETY(RZF_HAS_SAFETY)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_desc         (job_desc),
      .job_start        (job_start),
      .eng_clear        (eng_clear),
      .drn_valid        (drn_valid),
      .drn_ready        (drn_ready),
      .drn_bank         (drn_bank),
      .drn_sub          (drn_sub),
      .drn_head         (drn_head),
      .drn_row_pos      (drn_row_pos),
      .drn_rows         (drn_rows),
      .drn_empty        (drn_empty),
      .n_rs_en          (n_rs_en),
      .n_rs_gnt         (n_rs_gnt),
      .n_rs_copy        (n_rs_copy),
      .n_rs_row         (n_rs_row),
      .n_rs_ml          (n_rs_ml),
      .n_rs_ca          (n_rs_ca),
      .n_rd_en          (n_rd_en),
      .n_rd_gnt         (n_rd_gnt),
      .n_rd_bank        (n_rd_bank),
      .n_rd_addr        (n_rd_addr),
      .n_rd_data        (n_rd_data),
      .nw_valid         (nw_valid),
      .nw_ready         (nw_ready),
      .nw_kind          (nw_kind),
      .nw_head          (nw_head),
      .nw_row           (nw_row),
      .nw_beat          (nw_beat),
      .nw_last          (nw_last),
      .nw_eod           (nw_eod),
      .nw_rows          (nw_rows),
      .nw_data          (nw_data),
      .nw_drop          (nw_drop),
      .wr_redrain       (wr_redrain),
      .wr_drain_taken   (wr_drain_taken),
      .wr_held          (wr_held),
      .nrm_redrain_fatal(nrm_redrain_fatal),
      .nrm_chk_redrain  (nrm_chk_redrain),
      .nrm_nan          (nrm_nan),
      .nrm_overflow     (nrm_overflow),
      .nrm_masked       (nrm_masked),
      .ls_mismatch      (ls_mismatch),
      .ls_selftest      (ls_selftest),
      .ls_inject_cmp    (ls_inject_cmp),
      .ls_inject_shadow (ls_inject_shadow)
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
  row_t zero_groups [int][$];  // rows with an all-zero O, same key
  int   errors;
  int   checks;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t %s", $time, what);
    end
  endtask

  task automatic load(string path, bit zero = 0);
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
      if (zero) zero_groups[int'(d)*2+int'(fp32[0])].push_back(r);
      else groups[int'(d)*2+int'(fp32[0])].push_back(r);
    end
    $fclose(fd);
    if ((zero ? zero_groups.size() : groups.size()) == 0) check(0, {"no rows in ", path});
  endtask

  // ---------------------------------------------------------------------------
  // Scratchpad model: O banks and row state, fixed latency, random grants

  logic [WORD_W-1:0] o_mem[O_BANKS][O_DEPTH];
  logic [63:0] rs_mem[O_BANKS][STATE_ROWS];
  logic [63:0] ca_mem[O_BANKS][STATE_ROWS];
  logic [63:0] ca_pipe[RS_LAT];
  logic [WORD_W-1:0] o_flip;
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
  // A planted corruption of the returned O word, on both copies' read data
  assign n_rd_data = rd_pipe[RD_LAT-1] ^ o_flip;

  // The write DMA's comparison: a beat passes four cycles after it is taken,
  // and a drain is reported taken when its last beat passes
  localparam int WR_LAG = 4;
  logic [WR_LAG-1:0] wr_fire_pipe;
  logic [WR_LAG-1:0] wr_eod_pipe;

  always @(posedge clk) begin
    if (!rst_n || eng_clear) begin
      wr_fire_pipe <= '0;
      wr_eod_pipe  <= '0;
    end else begin
      wr_fire_pipe <= {wr_fire_pipe[WR_LAG-2:0], nw_valid && nw_ready};
      wr_eod_pipe  <= {wr_eod_pipe[WR_LAG-2:0], nw_valid && nw_ready && nw_eod};
    end
  end
  assign wr_drain_taken = wr_eod_pipe[WR_LAG-1];
  assign wr_held = |wr_fire_pipe[WR_LAG-2:0];

  always @(negedge clk) begin
    n_rs_gnt <= ($urandom_range(99) < grant_pct);
    n_rd_gnt <= ($urandom_range(99) < grant_pct);
    nw_ready <= ($urandom_range(99) < ready_pct);
  end

  // ---------------------------------------------------------------------------
  // Write DMA model. Beats are checked in order against the expected list; a
  // drop takes the position back to the first beat of the oldest drain that
  // wr_drain_taken has not reported, as the write DMA discards what it has
  // not issued. Status pulses must come in drain order, each the cycle after
  // a drain's last beat was taken for the first time.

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
  int beat_index;
  int drain_start;
  int taken_starts[$];
  int status_index;
  int drains_done;
  int drops;
  int mismatches;
  int fatals;
  int chk_redrains;
  int beats_seen;
  int gaps;
  bit count_gaps;
  bit eod_taken;
  logic [63:0] cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && wr_drain_taken) begin
      if (taken_starts.size() == 0) check(0, "wr_drain_taken model without a drain");
      else drain_start = taken_starts.pop_front();
      drains_done++;
    end
    if (rst_n && nw_drop) begin
      drops++;
      beat_index = drain_start;
      taken_starts.delete();
    end
    if (rst_n && (nrm_nan || nrm_overflow || nrm_masked != 0)) begin
      check(eod_taken, "status pulse not the cycle after a drain's last beat");
      if (status_index >= status_expect.size()) check(0, "status pulse with nothing expected");
      else begin
        status_t e;
        e = status_expect[status_index];
        status_index++;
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
    eod_taken = 0;
    if (rst_n && nw_valid && nw_ready) begin
      if (beat_index >= beat_expect.size()) check(0, "beat with nothing expected");
      else begin
        beat_t e;
        e = beat_expect[beat_index];
        beat_index++;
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
              "beat data of row %0d beat %0d kind %0d", e.row, e.beat, e.kind));
        if (e.eod) begin
          taken_starts.push_back(beat_index);
          eod_taken = 1;
        end
      end
      beats_seen++;
    end
    if (rst_n && count_gaps && beats_seen > 0 && beat_index < beat_expect.size() && !nw_valid)
      gaps++;
    if (rst_n && ls_mismatch && !walk_in) mismatches++;
    if (rst_n && nrm_redrain_fatal) fatals++;
    if (rst_n && nrm_chk_redrain) chk_redrains++;
  end

  // ---------------------------------------------------------------------------
  // Walk window of the comparator, cycles 1 to 139 after an accepted
  // ls_selftest pulse. The fault manager reads ls_mismatch there as the
  // comparator's level: a report within eight cycles of the pulse and none
  // in cycles 133 to 139 pass the comparator. Outside the window a report
  // counts as a mismatch.

  localparam int WALK_LAST = 139;
  localparam int WATCH_LAST = 8;
  localparam int REPORT_FIRST = 133;
  int walk_step;
  bit walk_in;
  bit walk_seen;
  bit walk_reported;
  int walks;

  assign walk_in = walk_step != 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_step <= 0;
    end else begin
      if (walk_in) begin
        if (ls_mismatch && walk_step <= WATCH_LAST) walk_seen <= 1;
        if (ls_mismatch && walk_step >= REPORT_FIRST) walk_reported <= 1;
`ifndef RZF_NORM_SINGLE
        check(ls_mismatch == u_dut.g_pair.ls_raw, $sformatf(
              "walk cycle %0d: ls_mismatch %0d, comparator %0d", walk_step, ls_mismatch,
              u_dut.g_pair.ls_raw));
`endif
      end
      if (ls_selftest && !walk_in) begin
        walk_step <= 1;
        walk_seen <= 0;
        walk_reported <= 0;
        walks <= walks + 1;
      end else if (walk_step == WALK_LAST) begin
        walk_step <= 0;
      end else if (walk_in) begin
        walk_step <= walk_step + 1;
      end
    end
  end

  // What the fault manager would conclude from the last walk window
  task automatic check_walk(string what, bit fails);
    while (walk_in) @(negedge clk);
    check(walk_seen, $sformatf("%s: no report within %0d cycles of the pulse", what, WATCH_LAST));
    if (fails)
      check(walk_reported, $sformatf(
            "%s: no report in cycles %0d to %0d of the walk", what, REPORT_FIRST, WALK_LAST));
    else
      check(!walk_reported, $sformatf(
            "%s: a report in cycles %0d to %0d of the walk", what, REPORT_FIRST, WALK_LAST));
  endtask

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

  // ---------------------------------------------------------------------------
  // Faults

  typedef enum int {
    F_NONE,
    F_FORCE,
    F_SHADOW,
    F_LAST,
    F_STATUS,
    F_MASKED,
    F_REDRAIN,
    F_STUCK,
    F_OFLIP,
    F_OSTUCK,
    F_SHADOW_HELD,
    F_WALK
  } fault_t;

  string fault_name[fault_t] = '{
      F_NONE: "none",
      F_FORCE: "forced main flop",
      F_SHADOW: "shadow input flip",
      F_LAST: "last beat",
      F_STATUS: "status cycle",
      F_MASKED: "forced status",
      F_REDRAIN: "write DMA re-drain",
      F_STUCK: "comparator flip on every attempt",
      F_OFLIP: "O word flip on the drain read",
      F_OSTUCK: "O word flip on every attempt",
      F_SHADOW_HELD: "shadow injection held",
      F_WALK: "self-test walk and two comparator flips"
  };

`ifndef RZF_NORM_SINGLE
  logic [4:0] forced_word;
  logic [4:0] forced_masked;

  // Waits for drain target_drain to be in progress, then disturbs it
  task automatic inject_fault(fault_t kind, int target_drain);
    int seen;
    while (drains_done < target_drain) @(negedge clk);
    case (kind)
      F_FORCE: begin
        // The O word index of the pass being read, one cycle
        while (!(u_dut.g_pair.u_main.nrm_fill_active && u_dut.g_pair.u_main.nrm_fill_word > 1))
        @(negedge clk);
        forced_word = u_dut.g_pair.u_main.nrm_fill_word ^ 5'd1;
        force u_dut.g_pair.u_main.nrm_fill_word = forced_word;
        @(posedge clk);
        #1 release u_dut.g_pair.u_main.nrm_fill_word;
      end
      F_SHADOW: begin
        // One pulse while the shadow reads a first pass
        while (!(u_dut.g_pair.u_shadow.nrm_rd_back[7] && u_dut.g_pair.u_shadow.nrm_rd_back_pass == 0))
        @(negedge clk);
        ls_inject_shadow = 1;
        @(negedge clk);
        ls_inject_shadow = 0;
      end
      F_SHADOW_HELD: begin
        // One pulse at a random cycle, before the first drain for drain 0;
        // the pair holds it until the shadow reads a first pass
        if (target_drain != 0) repeat ($urandom_range(40)) @(negedge clk);
        ls_inject_shadow = 1;
        @(negedge clk);
        ls_inject_shadow = 0;
      end
      F_WALK: begin
        // The walk in mid-drain recovers and re-drains once; two comparator
        // flips on the re-drained drain's next attempts after the walk
        // window would then make the third re-drain fatal if the walk
        // counted
        while (!(u_dut.g_pair.u_main.nw_valid && u_dut.g_pair.u_main.nw_ready)) @(negedge clk);
        seen = drops;
        ls_selftest = 1;
        @(negedge clk);
        ls_selftest = 0;
        while (drops == seen) @(negedge clk);
        check_walk("walk in mid-drain", 0);
        for (int attempt = 0; attempt < 2; attempt++) begin
          seen = drops;
          while (!(u_dut.g_pair.u_main.nw_valid && u_dut.g_pair.u_main.nw_ready)) @(negedge clk);
          ls_inject_cmp = 1;
          @(negedge clk);
          ls_inject_cmp = 0;
          while (drops == seen) @(negedge clk);
        end
      end
      F_REDRAIN: begin
        // A write-DMA mismatch in mid-drain, a few beats after the drain's
        // first one was handed over
        while (beat_index < drain_start + 3) @(negedge clk);
        wr_redrain = 1;
        @(negedge clk);
        wr_redrain = 0;
      end
      F_STUCK: begin
        // A comparator flip on the first main-copy beat of each of four
        // attempts: the third re-drain of the oldest drain is fatal, the
        // fourth attempt gets through
        for (int attempt = 0; attempt < 4; attempt++) begin
          seen = drops;
          while (!(u_dut.g_pair.u_main.nw_valid && u_dut.g_pair.u_main.nw_ready)) @(negedge clk);
          if (attempt < 3) begin
            ls_inject_cmp = 1;
            @(negedge clk);
            ls_inject_cmp = 0;
            while (drops == seen) @(negedge clk);
          end
        end
      end
      F_OFLIP, F_OSTUCK: begin
        // The top exponent bit of every element of one returned O word, which
        // moves every live row of the pass far outside its tolerance. Stuck,
        // three attempts fail and the fourth gets through.
        for (int attempt = 0; attempt < (kind == F_OFLIP ? 1 : 3); attempt++) begin
          seen = drops;
          while (!u_dut.g_pair.u_main.nrm_rd_back[7]) @(negedge clk);
          for (int e = 0; e < WORD_W / 32; e++) o_flip[32*e+30] = 1'b1;
          @(negedge clk);
          o_flip = '0;
          while (drops == seen) @(negedge clk);
        end
      end
      F_MASKED: begin
        // The main copy's masked count in the cycle after a drain's last
        // beat, released before the edge so that it lasts one cycle
        while (!(u_dut.g_pair.u_main.nw_valid && u_dut.g_pair.u_main.nw_ready &&
                 u_dut.g_pair.u_main.nw_eod))
        @(negedge clk);
        @(negedge clk);
        forced_masked = u_dut.g_pair.u_main.nrm_masked == 0 ? 5'd1 :
            u_dut.g_pair.u_main.nrm_masked - 5'd1;
        force u_dut.g_pair.u_main.nrm_masked = forced_masked;
        #4 release u_dut.g_pair.u_main.nrm_masked;
      end
      default: begin
        // A comparator flip at the cycle of a drain's last beat, or the next
        // one that carries its status
        while (!(u_dut.g_pair.u_main.nw_valid && u_dut.g_pair.u_main.nw_ready &&
                 u_dut.g_pair.u_main.nw_eod))
        @(negedge clk);
        seen = (kind == F_LAST) ? 2 : 3;
        repeat (seen) @(negedge clk);
        ls_inject_cmp = 1;
        @(negedge clk);
        ls_inject_cmp = 0;
      end
    endcase
  endtask
`endif

  // Row 0 of every drain: from the model rows as they come, fully masked,
  // or with an all-zero O (zero V rows)
  typedef enum int {
    ROW0_MODEL,
    ROW0_MASKED,
    ROW0_ZERO
  } row0_t;

  task automatic run_job(int d, bit fp32, bit lse, int drains, int empties, int partial,
                         int valid_pct, int ready_percent, int grants, fault_t fault = F_NONE,
                         int target_drain = 0, row0_t row0 = ROW0_MODEL);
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
    have_masked = 0;
    foreach (groups[g])
      foreach (groups[g][i])
        if (groups[g][i].flags[1]) begin
          masked_row  = groups[g][i];
          have_masked = 1;
        end

    for (int n = 0; n < drains; n++) begin
      drain_t dr;
      dr.bank = 2'(n % 3);
      dr.sub = 3'((n / 3) % 8);
      dr.head = 16'($urandom);
      dr.row_pos = $urandom & 32'h0FFF_FFF0;
      dr.empty = (n % drains) < empties;
      dr.rows = (n >= drains - partial) ? 1 + $urandom_range(14) : ROWS;
      for (int r = 0; r < ROWS; r++) dr.r[r] = pool[(n*ROWS+r)%pool.size()];
      // Row 0 holds the first element of every O word
      if (row0 == ROW0_MASKED) begin
        int found = -1;
        foreach (pool[i]) if (pool[i].flags[1]) found = i;
        if (found < 0) begin
          check(0, "no fully masked model row for row 0");
          return;
        end
        dr.r[0] = pool[found];
      end else if (row0 == ROW0_ZERO) begin
        if (!zero_groups.exists(key)) begin
          check(0, $sformatf("no zero-O model row for d %0d fp32 %0d", d, fp32));
          return;
        end
        dr.r[0] = zero_groups[key][n%zero_groups[key].size()];
      end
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
    beat_expect.delete();
    status_expect.delete();
    foreach (list[n]) prepare(list[n], d, fp32, lse);

    grant_pct = grants;
    ready_pct = ready_percent;
    count_gaps = (ready_percent == 100 && grants == 100 && valid_pct == 100 && fault == F_NONE);
    gaps = 0;
    beats_seen = 0;
    beat_index = 0;
    drain_start = 0;
    taken_starts.delete();
    status_index = 0;
    drains_done = 0;
    drops = 0;
    mismatches = 0;
    fatals = 0;
    chk_redrains = 0;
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
`ifndef RZF_NORM_SINGLE
      if (fault != F_NONE) inject_fault(fault, target_drain);
`endif
    join_none
    cycles = 0;
    while (beat_index < beat_expect.size() || status_index < status_expect.size()) begin
      @(negedge clk);
      cycles++;
      if (cycles > TIMEOUT) begin
        check(0, $sformatf(
              "d %0d fp32 %0d lse %0d: timed out at beat %0d of %0d",
              d,
              fp32,
              lse,
              beat_index,
              beat_expect.size()
              ));
        break;
      end
    end
    wait fork;
    repeat (20) @(negedge clk);
    check(beat_index == beat_expect.size(), "every beat delivered");
    check(status_index == status_expect.size(), "every status pulse delivered");
    check(drains_done == drains, $sformatf("%0d drains completed of %0d", drains_done, drains));
    if (fault == F_NONE) begin
      check(mismatches == 0, $sformatf("%0d mismatches without a fault", mismatches));
      check(drops == 0, $sformatf("%0d drops without a fault", drops));
    end else begin
      int reports;
      reports = (fault == F_REDRAIN || fault == F_OFLIP || fault == F_OSTUCK) ? 0 :
          fault == F_STUCK ? 3 : fault == F_WALK ? 2 : 1;
      check(mismatches == reports, $sformatf(
            "%s: %0d mismatch reports, expected %0d", fault_name[fault], mismatches, reports));
      check(drops >= 1, $sformatf("%s: no drop", fault_name[fault]));
    end
    check(fatals == ((fault == F_STUCK || fault == F_OSTUCK) ? 1 : 0), $sformatf(
          "%s: %0d re-drain escalations", fault_name[fault], fatals));
    check(chk_redrains == (fault == F_OFLIP ? 1 : fault == F_OSTUCK ? 3 : 0), $sformatf(
          "%s: %0d drain check re-drains", fault_name[fault], chk_redrains));
    if (count_gaps)
      check(gaps == 0, $sformatf("d %0d fp32 %0d: %0d idle write cycles at full rate", d, fp32, gaps
            ));
    $display(
        "job d %0d fp32 %0d lse %0d fault %s: %0d drains, %0d beats taken in %0d cycles, %0d idle, %0d drops, %0d mismatches",
        d, fp32, lse, fault_name[fault], drains, beats_seen, cycles, gaps, drops, mismatches);
    if (row0 == ROW0_ZERO) $display("  row 0 of every drain zero");
    if (row0 == ROW0_MASKED) $display("  row 0 of every drain fully masked");
    if (fault == F_STUCK || fault == F_OSTUCK) $display("  re-drain escalations: %0d", fatals);
    if (chk_redrains != 0) $display("  drain check re-drains: %0d", chk_redrains);
  endtask

  // Cycle watchdog, +watchdog_cycles=N overrides
  longint watchdog_cycles = WATCHDOG_CYCLES;
  initial void'($value$plusargs("watchdog_cycles=%d", watchdog_cycles));
  always @(posedge clk) begin
    if (cycle > watchdog_cycles)
      $fatal(1, "FAIL norm_pair: watchdog, no finish after %0d cycles", watchdog_cycles);
  end

  // An engine clear while beats wait at a closed write DMA, with or without a
  // write-DMA re-drain pending: nothing of the job may be offered afterwards
  task automatic clear_job(int d, bit fp32, bit lse, bit redrain_first);
    drain_t dr;
    row_t pool[$];
    int cycles;
    pool = groups[d*2+int'(fp32)];
    dr.bank = 2'd2;
    dr.sub = 3'd5;
    dr.head = 16'($urandom);
    dr.row_pos = $urandom & 32'h0FFF_FFF0;
    dr.empty = 0;
    dr.rows = ROWS;
    for (int r = 0; r < ROWS; r++) dr.r[r] = pool[r%pool.size()];
    beat_expect.delete();
    status_expect.delete();
    prepare(dr, d, fp32, lse);
    beat_expect.delete();
    status_expect.delete();
    beat_index = 0;
    status_index = 0;
    beats_seen = 0;
    count_gaps = 0;

    grant_pct = 100;
    ready_pct = 0;
    job_desc = {32{$urandom}};
    job_desc[31:0] = {8'd0, 1'b0, lse, fp32, 5'd0, 4'd0, 4'd1, 8'(d)};
    job_start = 1;
    @(negedge clk);
    job_start = 0;
    for (int n = 0; n < 3; n++) begin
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
    if (redrain_first) begin
      wr_redrain = 1;
      @(negedge clk);
      wr_redrain = 0;
    end
    repeat (10) @(negedge clk);

    eng_clear = 1;
    @(negedge clk);
    eng_clear = 0;
    ready_pct = 100;
    repeat (300) begin
      @(negedge clk);
      check(!nw_valid, "clear: beat offered after the clear");
    end
    check(beats_seen == 0, $sformatf("clear: %0d beats taken after the clear", beats_seen));
    check(status_index == 0, "clear: status pulse after the clear");
    $display("clear d %0d fp32 %0d lse %0d re-drain %0d: beat held %0d cycles, then dropped", d, fp32,
             lse, redrain_first, cycles);
  endtask

  // A test input while idle: one report and one drop, nothing sent
  task automatic idle_pulse(bit selftest);
    int mismatch_before = mismatches;
    int drops_before = drops;
    int beats_before = beats_seen;
    if (selftest) ls_selftest = 1;
    else ls_inject_cmp = 1;
    @(negedge clk);
    ls_selftest   = 0;
    ls_inject_cmp = 0;
    // The self-test walk and its report take RZF_LS_ST_CYCLES (140) cycles
    repeat (selftest ? 160 : 30) @(negedge clk);
    if (selftest) check_walk("self-test while idle", 0);
    check(mismatches == mismatch_before + (selftest ? 0 : 1), $sformatf(
          "%s while idle: %0d reports outside a walk",
          selftest ? "self-test" : "comparator flip",
          mismatches - mismatch_before
          ));
    check(drops == drops_before + 1, $sformatf("one drop while idle: %0d", drops - drops_before));
    check(beats_seen == beats_before, "no beat while idle");
  endtask

`ifndef RZF_NORM_SINGLE
  // A comparator that fails its walk while idle, with a comparator flip in
  // the two cycles before its report, so that the report follows a mismatch
  // without a low cycle
  task automatic idle_walk_fail();
    int mismatch_before = mismatches;
    int beats_before = beats_seen;
    ls_selftest = 1;
    @(negedge clk);
    ls_selftest = 0;
    force u_dut.g_pair.u_cmp.st_fail = 1'b1;
    repeat (REPORT_FIRST - 5) @(negedge clk);
    ls_inject_cmp = 1;
    repeat (2) @(negedge clk);
    ls_inject_cmp = 0;
    check_walk("failing walk after a difference", 1);
    release u_dut.g_pair.u_cmp.st_fail;
    repeat (30) @(negedge clk);
    check(mismatches == mismatch_before, $sformatf(
          "failing walk: %0d reports outside the walk", mismatches - mismatch_before));
    check(beats_seen == beats_before, "no beat while idle");
    $display("failing walk while idle: seen %0d, reported %0d", walk_seen, walk_reported);
  endtask
`endif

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
    ls_selftest = 0;
    ls_inject_cmp = 0;
    ls_inject_shadow = 0;
    wr_redrain = 0;
    o_flip = '0;
    if (!$value$plusargs("vectors=%s", dir)) dir = ".";
    load({dir, "/normalizer_row.txt"});
    load({dir, "/normalizer_zero_row.txt"}, 1);
    repeat (3) @(negedge clk);
    rst_n = 1;
    @(negedge clk);

    // No fault: full rate at both ends of the head dimension, then stalls,
    // partial and empty drains
    run_job(32, 0, 1, 12, 0, 0, 100, 100, 100);
    run_job(128, 1, 1, 8, 0, 0, 100, 100, 100);
    run_job(32, 1, 0, 12, 0, 0, 100, 100, 100);
    clear_job(64, 0, 1, 0);
    run_job(64, 0, 1, 6, 0, 0, 100, 100, 100);
    foreach (dims[i]) begin
      if (i % 2 == 0) run_job(dims[i], 0, 1, 5, 1, 1, 70, 60, 85);
      else run_job(dims[i], 1, 0, 5, 1, 1, 80, 50, 75);
    end

`ifndef RZF_NORM_SINGLE
    // Faults in back-to-back drains, each delivered once and bit-exact
    run_job(64, 0, 1, 6, 0, 0, 100, 100, 100, F_FORCE, 2);
    run_job(96, 1, 1, 6, 0, 1, 100, 60, 100, F_FORCE, 1);
    run_job(64, 1, 0, 6, 0, 0, 100, 100, 100, F_SHADOW, 1);
    run_job(128, 1, 1, 6, 0, 0, 100, 70, 90, F_SHADOW, 3);
    run_job(32, 0, 0, 8, 1, 2, 100, 100, 100, F_LAST, 3);
    run_job(80, 1, 1, 6, 0, 1, 100, 60, 100, F_LAST, 0);
    run_job(32, 0, 1, 8, 1, 2, 100, 100, 100, F_STATUS, 2);
    run_job(48, 0, 1, 6, 2, 1, 100, 50, 100, F_STATUS, 4);
    run_job(32, 0, 1, 8, 1, 2, 100, 100, 100, F_MASKED, 2);
    run_job(64, 1, 0, 6, 1, 1, 100, 60, 100, F_MASKED, 0);
    run_job(64, 0, 1, 6, 0, 0, 100, 100, 100, F_REDRAIN, 2);
    run_job(128, 1, 1, 6, 0, 1, 100, 70, 90, F_REDRAIN, 4);
    run_job(64, 0, 1, 6, 0, 0, 100, 100, 100, F_STUCK, 2);
    run_job(96, 1, 0, 6, 0, 1, 100, 60, 100, F_STUCK, 1);
    run_job(128, 0, 1, 6, 0, 0, 100, 100, 100, F_OFLIP, 3);
    run_job(64, 1, 1, 6, 0, 1, 100, 60, 90, F_OFLIP, 2);
    run_job(32, 0, 0, 8, 1, 2, 100, 100, 100, F_OFLIP, 3);
    run_job(64, 0, 1, 6, 0, 0, 100, 100, 100, F_OSTUCK, 2);
    run_job(64, 0, 1, 6, 0, 0, 100, 100, 100);
    run_job(48, 0, 1, 6, 0, 0, 100, 100, 100, F_SHADOW_HELD, 0);
    run_job(64, 1, 0, 6, 0, 1, 100, 60, 90, F_SHADOW_HELD, 2);
    run_job(96, 0, 1, 8, 1, 1, 100, 100, 100, F_SHADOW_HELD, 4);
    run_job(64, 0, 1, 6, 0, 0, 100, 100, 100, F_WALK, 1);
    run_job(32, 1, 1, 6, 0, 0, 100, 70, 100, F_WALK, 2);
    clear_job(64, 0, 1, 0);
    run_job(64, 0, 1, 6, 0, 0, 100, 100, 100);
    clear_job(128, 1, 0, 1);
    run_job(48, 1, 1, 6, 1, 1, 80, 60, 85);
    idle_pulse(1);
    idle_pulse(0);
    idle_walk_fail();
    idle_pulse(1);

    // Shadow injections while row 0, which holds the first element of every
    // O word, is zero or fully masked: each must still give one mismatch
    run_job(64, 0, 1, 6, 0, 0, 100, 100, 100, F_SHADOW, 1, ROW0_ZERO);
    run_job(128, 1, 1, 6, 0, 0, 100, 70, 90, F_SHADOW, 3, ROW0_ZERO);
    run_job(32, 1, 0, 6, 0, 0, 100, 70, 90, F_SHADOW_HELD, 0, ROW0_ZERO);
    run_job(96, 0, 1, 6, 0, 1, 100, 100, 100, F_SHADOW_HELD, 3, ROW0_ZERO);
    run_job(64, 0, 1, 6, 0, 0, 100, 100, 100, F_SHADOW, 1, ROW0_MASKED);
`endif

    $display("%0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0 && checks > 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
