// Score array against model scores and check results at four head dimensions
module tb_score_array #(
    parameter int Safety  = 1,
    parameter int HasBias = 1,
    parameter int Bias    = 0
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"

  localparam int Lat = RZF_SPAD_RD_LAT;
  localparam int Rows = RZF_SUB_ROWS;
  localparam int HeadDims[4] = '{32, 48, 64, 128};
  localparam int PhaseReset = 0;
  localparam int PhaseClean = 1;
  localparam int PhaseStress = 2;
  localparam int ResetSlice = 4;  // the reset lands while this slice feeds
  localparam int StallLimit = 4000;
  localparam int WatchdogCycles = 60000;
  localparam int FlushSlice = 3;  // the first flush lands while this slice of the stress phase feeds
  localparam int FlushLater = 14;  // and the second once this one is taken
  localparam int KPairs = 64;
  localparam int KsumPair = RZF_SLOT_KSUM_WORD / 2;
  localparam int KabsPair = RZF_SLOT_KABS_WORD / 2;
  localparam int FlagPair = RZF_SLOT_FLAG_WORD / 2;
  localparam int BiasPair = RZF_SLOT_BIAS_WORD / 2;
  localparam int BiasPairs = 64;
  localparam int ParSlice = 5;  // the clean phase's slice that gets a flipped Q bit
  localparam bit BiasRows = HasBias != 0 && Bias != 0;

  logic clk = 0;
  always #1 clk = ~clk;

  logic rst_n;
  logic eng_clear;
  logic flt_flush;
  logic inj_chk_score;
  logic [RZF_DESC_W-1:0] job_desc;
  logic slc_valid;
  logic slc_ready;
  logic [RZF_CMD_W-1:0] slc_cmd;
  logic ktile_valid;
  logic ktile_ready;
  logic [RZF_SLOT_W-1:0] ktile_slot;
  logic ktile_opset;
  logic q_rd_en;
  logic q_rd_buf;
  logic [RZF_BANK_ADDR_W-1:0] q_rd_addr;
  logic q_rd_gnt;
  logic [RZF_Q_RD_W-1:0] q_rd_data;
  logic [RZF_Q_RD_W/64-1:0] q_rd_par;
  logic k_rd_en;
  logic [RZF_SLOT_W-1:0] k_rd_slot;
  logic [RZF_SLOT_PAIR_W-1:0] k_rd_pair;
  logic k_rd_gnt;
  logic [RZF_KV_RD_W-1:0] k_rd_data;
  logic sc_valid;
  logic sc_ready;
  logic [RZF_ROW_W-1:0] sc_row;
  logic [16*32-1:0] sc_data;
  logic [RZF_CMD_W-1:0] sc_cmd;
  logic [16*16-1:0] sc_bias;
  logic sa_busy;
  logic sa_chk_valid;
  logic [RZF_TAG_W-1:0] sa_chk_tag;
  logic sa_chk_fail;

  rzf_score_array #(
      .RZF_HAS_BIAS  (HasBias),
      .RZF_HAS_SAFETY(Safety)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .eng_clear    (eng_clear),
      .flt_flush    (flt_flush),
      .inj_chk_score(inj_chk_score),
      .job_desc     (job_desc),
      .slc_valid    (slc_valid),
      .slc_ready    (slc_ready),
      .slc_cmd      (slc_cmd),
      .ktile_valid  (ktile_valid),
      .ktile_ready  (ktile_ready),
      .ktile_slot   (ktile_slot),
      .ktile_opset  (ktile_opset),
      .q_rd_en      (q_rd_en),
      .q_rd_buf     (q_rd_buf),
      .q_rd_addr    (q_rd_addr),
      .q_rd_gnt     (q_rd_gnt),
      .q_rd_data    (q_rd_data),
      .q_rd_par     (q_rd_par),
      .k_rd_en      (k_rd_en),
      .k_rd_slot    (k_rd_slot),
      .k_rd_pair    (k_rd_pair),
      .k_rd_gnt     (k_rd_gnt),
      .k_rd_data    (k_rd_data),
      .sc_valid     (sc_valid),
      .sc_ready     (sc_ready),
      .sc_row       (sc_row),
      .sc_data      (sc_data),
      .sc_cmd       (sc_cmd),
      .sc_bias      (sc_bias),
      .sa_chk_valid (sa_chk_valid),
      .sa_chk_tag   (sa_chk_tag),
      .sa_chk_fail  (sa_chk_fail),
      .sa_busy      (sa_busy)
  );

  // ---------------------------------------------------------------------
  // Scratchpad read ports: grant in the request cycle, data Lat cycles later

  logic [2047:0] q_mem[0:2*128-1];
  logic [2047:0] k_mem[0:4*16-1];
  logic [4095:0] ksum_mem[0:3];
  logic [4095:0] kabs_mem[0:3];
  logic [1:0] slot_flag[4];
  logic [255:0] bias_mem[4][8][16];  // slot, sub-block, row
  int bad_k_reads = 0;
  int bias_reads = 0;
  int grant_percent;
  int q_fires = 0;
  int flip_fire = -1;
  int flip_bit;
  logic [RZF_Q_RD_W-1:0] q_pipe[Lat];
  logic [RZF_Q_RD_W/64-1:0] q_par_pipe[Lat];
  logic [RZF_KV_RD_W-1:0] k_pipe[Lat];

  always @(negedge clk) begin
    q_rd_gnt <= $urandom_range(0, 99) < grant_percent;
    k_rd_gnt <= $urandom_range(0, 99) < grant_percent;
  end

  function automatic logic [RZF_Q_RD_W-1:0] q_word(logic buffer, logic [7:0] addr);
    logic [RZF_Q_RD_W-1:0] word;
    for (int i = 0; i < 4; i++)
    word[256*i+:256] = q_mem[128*buffer+4*addr[7:3]+i][256*addr[2:0]+:256];
    return word;
  endfunction

  function automatic logic [RZF_Q_RD_W/64-1:0] q_parity(logic [RZF_Q_RD_W-1:0] word);
    logic [RZF_Q_RD_W/64-1:0] parity;
    for (int group = 0; group < RZF_Q_RD_W / 64; group++) parity[group] = ^word[64*group+:64];
    return parity;
  endfunction

  function automatic logic [RZF_Q_RD_W-1:0] junk(int bits);
    logic [RZF_Q_RD_W-1:0] word;
    for (int i = 0; i < RZF_Q_RD_W / 32; i++) word[32*i+:32] = $urandom();
    return word;
  endfunction

  // The slot's K words, tile sums and flag word, by word pair
  function automatic logic [RZF_KV_RD_W-1:0] k_pair_data(logic [1:0] slot, int pair);
    logic [RZF_KV_RD_W-1:0] data;
    if (pair < KPairs) return k_mem[16*slot+pair/4][512*(pair%4)+:512];
    if (BiasRows && pair >= BiasPair && pair < BiasPair + BiasPairs) begin
      bias_reads++;
      return {
        bias_mem[slot][(pair-BiasPair)/8][2*((pair-BiasPair)%8)+1],
        bias_mem[slot][(pair-BiasPair)/8][2*((pair-BiasPair)%8)]
      };
    end
    if (Safety != 0 && pair >= KsumPair && pair < KsumPair + 8)
      return ksum_mem[slot][512*(pair-KsumPair)+:512];
    if (Safety != 0 && pair >= KabsPair && pair < KabsPair + 8)
      return kabs_mem[slot][512*(pair-KabsPair)+:512];
    data = RZF_KV_RD_W'(junk(RZF_KV_RD_W));
    // The V flush flag stays junk, because the score array must ignore it
    if (Safety != 0 && pair == FlagPair) begin
      data[RZF_SLOT_FLAG_NONFINITE] = slot_flag[slot][0];
      data[RZF_SLOT_FLAG_KFLUSH] = slot_flag[slot][1];
    end else begin
      bad_k_reads++;
    end
    return data;
  endfunction

  // Data in flight at a flush is replaced by junk, which the array must drop.
  // Parity is formed from the word as read, so the one bit flipped at the
  // port for the parity test keeps its old parity.
  always @(posedge clk) begin
    logic [RZF_Q_RD_W-1:0] word;
    for (int stage = Lat - 1; stage > 0; stage--) begin
      word = junk(RZF_Q_RD_W);
      q_pipe[stage] <= flt_flush ? word : q_pipe[stage-1];
      q_par_pipe[stage] <= flt_flush ? q_parity(word) : q_par_pipe[stage-1];
      k_pipe[stage] <= flt_flush ? RZF_KV_RD_W'(junk(RZF_KV_RD_W)) : k_pipe[stage-1];
    end
    word = (q_rd_en && q_rd_gnt && !flt_flush) ? q_word(q_rd_buf, q_rd_addr) : junk(RZF_Q_RD_W);
    q_par_pipe[0] <= q_parity(word);
    if (q_rd_en && q_rd_gnt && !flt_flush) begin
      if (q_fires == flip_fire) word[flip_bit] = ~word[flip_bit];
      q_fires++;
    end
    q_pipe[0] <= word;
    k_pipe[0] <= (k_rd_en && k_rd_gnt && !flt_flush) ? k_pair_data(
        k_rd_slot, int'(k_rd_pair)
    ) : RZF_KV_RD_W'(junk(
        RZF_KV_RD_W
    ));
  end

  assign q_rd_data = q_pipe[Lat-1];
  assign q_rd_par  = q_par_pipe[Lat-1];
  assign k_rd_data = k_pipe[Lat-1];

  // ---------------------------------------------------------------------
  // Scenario

  int sl_phase[$];
  int sl_tile[$];
  int sl_slot[$];
  int sl_opset[$];
  logic [RZF_CMD_W-1:0] sl_cmd[$];
  logic [511:0] expected_row[$];
  logic expected_fail[$];

  task automatic load_case(string dir);
    int fd;
    int phase, tile, slot, opset, sub, qbuf;
    logic [RZF_CMD_W-1:0] cmd;
    logic [511:0] row;
    string line;
    sl_phase.delete();
    sl_tile.delete();
    sl_slot.delete();
    sl_opset.delete();
    sl_cmd.delete();
    expected_row.delete();
    expected_fail.delete();
    $readmemh({dir, "/q.hex"}, q_mem);
    $readmemh({dir, "/k.hex"}, k_mem);
    $readmemh({dir, "/ksum.hex"}, ksum_mem);
    $readmemh({dir, "/kabs.hex"}, kabs_mem);
    foreach (bias_mem[slot, sub, row])
      for (int part = 0; part < 8; part++) bias_mem[slot][sub][row][32*part+:32] = $urandom();
    fd = $fopen({dir, "/flags.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s/flags.txt", dir);
    for (int slot_index = 0; slot_index < 4; slot_index++) begin
      int flag;
      if ($fscanf(fd, "%d", flag) != 1) $fatal(1, "FAIL unparsed %s/flags.txt", dir);
      slot_flag[slot_index] = flag[1:0];
    end
    $fclose(fd);
    fd = $fopen({dir, "/checks.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s/checks.txt", dir);
    while ($fgets(
        line, fd
    ) > 0) begin
      int fail, rows_run;
      if ($sscanf(line, "%d %d", fail, rows_run) != 2)
        $fatal(1, "FAIL unparsed line in %s/checks.txt: %s", dir, line);
      expected_fail.push_back(fail[0]);
    end
    $fclose(fd);
    fd = $fopen({dir, "/slices.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s/slices.txt", dir);
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%d %d %d %d %d %d %h", phase, tile, slot, opset, sub, qbuf, cmd) != 7)
        $fatal(1, "FAIL unparsed line in %s/slices.txt: %s", dir, line);
      sl_phase.push_back(phase);
      sl_tile.push_back(tile);
      sl_slot.push_back(slot);
      sl_opset.push_back(opset);
      sl_cmd.push_back(cmd);
    end
    $fclose(fd);
    fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s/expected.txt", dir);
    while ($fscanf(fd, "%h", row) == 1) expected_row.push_back(row);
    $fclose(fd);
    if (sl_cmd.size() == 0 || expected_row.size() != Rows * sl_cmd.size() ||
        expected_fail.size() != sl_cmd.size())
      $fatal(
          1,
          "FAIL %s holds %0d slices and %0d expected rows",
          dir,
          sl_cmd.size(),
          expected_row.size()
      );
  endtask

  // ---------------------------------------------------------------------
  // Score checker

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog, +watchdog_cycles=N overrides
  int watchdog_cycles = WatchdogCycles;
  initial void'($value$plusargs("watchdog_cycles=%d", watchdog_cycles));
  always @(posedge clk) begin
    if (cycle > watchdog_cycles)
      $fatal(1, "FAIL tb_score_array: watchdog, no finish after %0d cycles", watchdog_cycles);
  end

  int pending[$];  // slices accepted and not yet fully drained
  int chk_pending[$];  // slices accepted and not yet reported by the check
  int inj_slice = -1;  // the slice whose first checked row is made to fail
  int par_slice = -1;  // the slice that takes a Q bit flipped at the port
  int bias_rows_checked = 0;
  int chk_reports = 0;
  int chk_fails = 0;
  int chk_errors = 0;
  int row_next;
  int errors = 0;
  int flushed_slices = 0;
  int last_accepted = -1;
  int slices_checked = 0;
  int rows_checked = 0;
  int first_row_cycle[int];
  int last_progress = 0;
  int backpressure_percent;

  always @(negedge clk) sc_ready <= $urandom_range(0, 99) >= backpressure_percent;

  always @(posedge clk) begin
    if (rst_n && sc_valid && sc_ready) begin
      last_progress <= cycle;
      if (pending.size() == 0) begin
        errors++;
        $display("ERROR row %0d out with no slice pending", sc_row);
      end else begin
        int index;
        logic [255:0] bias;
        index = pending[0];
        if (row_next == 0) first_row_cycle[index] = cycle;
        bias = BiasRows ? bias_mem[sl_slot[index]][sl_cmd[index][RZF_CMD_SUB_LSB+:RZF_SUB_W]][row_next] : '0;
        if (BiasRows) bias_rows_checked++;
        // The flipped slice's scores are wrong by design; only its check is compared
        if (sc_row !== RZF_ROW_W'(row_next) || sc_cmd !== sl_cmd[index] || sc_bias !== bias ||
            (index != par_slice && sc_data !== expected_row[Rows*index+row_next])) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR slice %0d row %0d: got row %0d cmd %h", index, row_next, sc_row,
                     sc_cmd);
            if (sc_bias !== bias) $display("  bias got %h expected %h", sc_bias, bias);
            for (int key = 0; key < 16; key++)
            if (sc_data[32*key+:32] !== expected_row[Rows*index+row_next][32*key+:32])
              $display(
                  "  key %0d got %h expected %h",
                  key,
                  sc_data[32*key+:32],
                  expected_row[Rows*index+row_next][32*key+:32]
              );
          end
        end
        rows_checked++;
        row_next++;
        if (row_next == Rows) begin
          row_next = 0;
          slices_checked++;
          void'(pending.pop_front());
        end
      end
    end
  end

  // Check reports: one per accepted slice, in order, against the model
  always @(posedge clk) begin
    if (rst_n && sa_chk_valid) begin
      if (Safety == 0) begin
        errors++;
        $display("ERROR check report without the safety layer");
      end else if (chk_pending.size() == 0) begin
        errors++;
        $display("ERROR check report for tag %0d with no slice pending", sa_chk_tag);
      end else begin
        int   index;
        logic fail;
        index = chk_pending.pop_front();
        fail  = expected_fail[index] | (index == inj_slice) | (index == par_slice);
        chk_reports++;
        if (sa_chk_fail) chk_fails++;
        if (sa_chk_tag !== sl_cmd[index][RZF_TAG_W-1:0] || sa_chk_fail !== fail) begin
          errors++;
          chk_errors++;
          if (chk_errors <= 10)
            $display(
                "ERROR slice %0d check: tag %0d fail %0d, expected tag %0d fail %0d",
                index,
                sa_chk_tag,
                sa_chk_fail,
                sl_cmd[index][RZF_TAG_W-1:0],
                fail
            );
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Sequencer side: a tile command before the first slice of each tile, and
  // the next tile's command once that first slice is accepted

  int ktile_done  [int];
  int slice_done  [int];
  int gap_percent;

  // Handshakes are driven and decided at the falling edge: a request seen
  // with ready high there transfers at the next rising edge.
  task automatic send_ktile(int index);
    @(negedge clk);
    ktile_slot  = RZF_SLOT_W'(sl_slot[index]);
    ktile_opset = sl_opset[index][0];
    ktile_valid = 1;
    #0.1;
    while (!ktile_ready) @(negedge clk);
    @(negedge clk);
    ktile_valid = 0;
    ktile_done[sl_tile[index]] = 1;
  endtask

  task automatic tile_sender(int first, int last);
    int previous_first;
    previous_first = -1;
    for (int index = first; index < last; index++) begin
      if (index == first || sl_tile[index] != sl_tile[index-1]) begin
        if (previous_first >= 0) wait (slice_done.exists(previous_first));
        send_ktile(index);
        previous_first = index;
      end
    end
  endtask

  task automatic slice_sender(int first, int last);
    for (int index = first; index < last; index++) begin
      if (index == first || sl_tile[index] != sl_tile[index-1])
        wait (ktile_done.exists(sl_tile[index]));
      @(negedge clk);
      while ($urandom_range(0, 99) < gap_percent) @(negedge clk);
      slc_cmd   = sl_cmd[index];
      slc_valid = 1;
      #0.1;
      while (!slc_ready) @(negedge clk);
      pending.push_back(index);
      last_accepted = index;
      if (Safety != 0) chk_pending.push_back(index);
      slice_done[index] = 1;
      // Hold valid across the rising edge that takes it
      @(posedge clk);
      #0.1 slc_valid = 0;
    end
  endtask

  function automatic int phase_end(int phase);
    int last;
    last = 0;
    for (int index = 0; index < sl_phase.size(); index++)
    if (sl_phase[index] <= phase) last = index + 1;
    return last;
  endfunction

  function automatic int phase_start(int phase);
    for (int index = 0; index < sl_phase.size(); index++)
    if (sl_phase[index] == phase) return index;
    return sl_phase.size();
  endfunction

  task automatic wait_drained(string what);
    last_progress = cycle;
    while (pending.size() > 0 || chk_pending.size() > 0) begin
      @(negedge clk);
      if (cycle - last_progress > StallLimit) begin
        $display("FAIL %s: no score row for %0d cycles with %0d slices pending, %0d unchecked",
                 what, StallLimit, pending.size(), chk_pending.size());
        $finish;
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Slice period at tile changes in the clean phase

  int worst_excess[4];
  int tile_excess [4];
  int clean_cycles[4];

  task automatic measure_period(int run, int d, int first, int last);
    int period;
    int excess;
    period = (d / 4 > 16) ? d / 4 : 16;
    worst_excess[run] = 0;
    tile_excess[run] = 0;
    // The first tile fills the pipeline; every later slice must keep pace
    for (int index = first + 1; index < last; index++) begin
      if (sl_tile[index] == sl_tile[first]) continue;
      excess = first_row_cycle[index] - first_row_cycle[index-1] - period;
      if (excess > worst_excess[run]) worst_excess[run] = excess;
      if (sl_tile[index] != sl_tile[index-1] && excess > tile_excess[run])
        tile_excess[run] = excess;
    end
  endtask

  // ---------------------------------------------------------------------

  initial begin
    string dir;
    // A falling edge on the reset, so the flops take it before the first clock
    rst_n = 1;
    #0.2 rst_n = 0;
    eng_clear = 0;
    flt_flush = 0;
    inj_chk_score = 0;
    job_desc = '0;
    slc_valid = 0;
    slc_cmd = '0;
    ktile_valid = 0;
    ktile_slot = '0;
    ktile_opset = 0;
    grant_percent = 100;
    backpressure_percent = 0;
    gap_percent = 0;
    row_next = 0;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "FAIL no +vectors=<folder>");
    repeat (3) @(negedge clk);
    rst_n = 1;

    for (int run = 0; run < 4; run++) begin
      int d;
      int first;
      int last;
      int resume;
      int start_cycle;
      d = HeadDims[run];
      load_case($sformatf("%s/d%0d", dir, d));
      job_desc[RZF_DW_FLAGS*32+RZF_DF_D_LSB+:RZF_DF_D_W] = RZF_DF_D_W'(d);
      job_desc[RZF_DW_FLAGS*32+RZF_DF_BIAS] = Bias != 0;
      par_slice = -1;
      ktile_done.delete();
      slice_done.delete();

      // Phase 0: a reset while slice ResetSlice feeds
      grant_percent = 90;
      backpressure_percent = 20;
      gap_percent = 0;
      first = phase_start(PhaseReset);
      last = phase_end(PhaseReset);
      fork
        tile_sender(first, last);
        slice_sender(first, last);
      join_none
      wait (slice_done.exists(first + ResetSlice));
      wait (sa_busy);
      repeat ($urandom_range(1, d / 8)) @(negedge clk);
      #0.3 rst_n = 0;
      disable fork;
      slc_valid   = 0;
      ktile_valid = 0;
      // Outputs are quiet and nothing is accepted while in reset
      repeat (3) begin
        @(negedge clk);
        if (sc_valid || q_rd_en || k_rd_en || slc_ready || ktile_ready) begin
          errors++;
          $display("ERROR d %0d: an output is active during reset", d);
        end
      end
      pending.delete();
      chk_pending.delete();
      row_next = 0;
      ktile_done.delete();
      slice_done.delete();
      @(negedge clk);
      rst_n = 1;

      // Phase 1: clean back-to-back tiles, presented from the first cycle
      // after the reset. A check failure requested while the array is idle
      // lands on the first row of the phase's first slice. One Q read of
      // slice ParSlice has the low significand bit of one element flipped at
      // the port, which the check alone would pass, so only the parity check
      // fails that slice.
      grant_percent = 100;
      backpressure_percent = 0;
      first = phase_start(PhaseClean);
      last = phase_end(PhaseClean);
      if (Safety != 0) begin
        inj_slice = first;
        inj_chk_score = 1;
        @(negedge clk);
        inj_chk_score = 0;
        par_slice = first + ParSlice;
        q_fires = 0;
        flip_fire = ParSlice * (d / 4) + $urandom_range(0, d / 4 - 1);
        flip_bit = 16 * $urandom_range(0, RZF_Q_RD_W / 16 - 1);
      end
      start_cycle = cycle;
      fork
        tile_sender(first, last);
        slice_sender(first, last);
      join
      wait_drained($sformatf("d %0d clean phase", d));
      flip_fire = -1;
      clean_cycles[run] = cycle - start_cycle;
      measure_period(run, d, first, last);

      // Phase 2: missing grants, backpressure and gaps, and two flushes: one
      // while slice FlushSlice feeds, one once slice FlushLater is taken and
      // a score row waits on sc. After each, the slices that have not left
      // the array in full and been reported are sent again, each tile after
      // its tile command, as the replay does.
      grant_percent = 85;
      backpressure_percent = 35;
      gap_percent = 30;
      first = phase_start(PhaseStress);
      last = phase_end(PhaseStress);
      inj_slice = -1;
      resume = first;
      for (int flush = 0; flush < 2; flush++) begin
        int flush_slice;
        flush_slice = (flush == 0) ? first + FlushSlice : first + FlushLater;
        ktile_done.delete();
        slice_done.delete();
        fork
          tile_sender(resume, last);
          slice_sender(resume, last);
        join_none
        wait (slice_done.exists(flush_slice));
        if (flush == 0) begin
          wait (sa_busy);
          repeat ($urandom_range(1, d / 8)) @(negedge clk);
        end else begin
          int waited;
          waited = 0;
          do begin
            @(negedge clk);
            #0.1 waited++;
          end while (!(sc_valid && !sc_ready) && waited < StallLimit);
          if (waited >= StallLimit) begin
            errors++;
            $display("ERROR d %0d: no score row waited on sc before the second flush", d);
          end
        end
        disable fork;
        slc_valid   = 0;
        ktile_valid = 0;
        flt_flush   = 1;
        @(negedge clk);
        flt_flush = 0;
        resume = flush_slice;
        if (pending.size() > 0 && pending[0] < resume) resume = pending[0];
        if (chk_pending.size() > 0 && chk_pending[0] < resume) resume = chk_pending[0];
        flushed_slices += last_accepted + 1 - resume;
        pending.delete();
        chk_pending.delete();
        row_next = 0;
        // Nothing of the squashed slices may come out
        repeat (40) begin
          @(negedge clk);
          if (sc_valid || sa_chk_valid || q_rd_en || k_rd_en) begin
            errors++;
            $display("ERROR d %0d: the array is active after the flush", d);
          end
        end
      end
      ktile_done.delete();
      slice_done.delete();
      fork
        tile_sender(resume, last);
        slice_sender(resume, last);
      join
      wait_drained($sformatf("d %0d stress phase", d));

      // Back to the reset state between head dimensions
      repeat (4) @(negedge clk);
      eng_clear = 1;
      @(negedge clk);
      eng_clear = 0;
      @(negedge clk);
      $display(
          "d %0d: slice period excess worst %0d cycles, at tile changes %0d cycles, clean phase %0d cycles",
          d, worst_excess[run], tile_excess[run], clean_cycles[run]);
      if (tile_excess[run] != 0) begin
        errors++;
        $display("ERROR d %0d: a tile change cost %0d cycles", d, tile_excess[run]);
      end
    end

    $display("checked %0d slices, %0d rows, %0d errors in %0d cycles", slices_checked,
             rows_checked, errors, cycle);
    $display("%0d check reports, %0d failing, %0d slices sent again after flushes", chk_reports,
             chk_fails, flushed_slices);
    if (BiasRows)
      $display(
          "%0d bias pair reads, %0d bias rows checked against the slots",
          bias_reads,
          bias_rows_checked
      );
    else $display("no bias pair reads expected, every sc_bias row checked for zero");
    if (BiasRows && (bias_reads == 0 || bias_rows_checked == 0)) begin
      errors++;
      $display("ERROR no bias rows were read or checked");
    end
    if (bad_k_reads != 0) begin
      errors++;
      $display("ERROR %0d K port reads outside the slot's K words%s%s", bad_k_reads,
               Safety != 0 ? ", tile sums and flag word" : "", BiasRows ? " and bias rows" : "");
    end
    if (Safety != 0 && (chk_reports == 0 || chk_fails == 0)) begin
      errors++;
      $display("ERROR the check reports did not cover both outcomes");
    end
    if (errors == 0 && slices_checked > 0) $display("PASS tb_score_array");
    else $display("FAIL tb_score_array");
    $finish;
  end

endmodule
