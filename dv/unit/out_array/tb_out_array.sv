// Output array against model O writes, row-state writes and checks at four
// head dimensions
module tb_out_array #(
    parameter int Safety = 1
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"

  localparam int Lat = RZF_SPAD_RD_LAT;
  localparam int Rows = RZF_SUB_ROWS;
  localparam int HeadDims[4] = '{32, 48, 64, 128};
  localparam int PhaseReset = 0;
  localparam int PhaseClean = 1;
  localparam int PhaseStress = 2;
  localparam int PhaseFlush = 3;
  localparam int PhaseAfterFlush = 4;
  localparam int ResetSlice = 6;
  localparam int FlushSlice = 9;
  localparam int RsLat = RZF_RS_RD_LAT;
  localparam int MaxTiles = 32;
  localparam int StallLimit = 4000;

  logic clk = 0;
  always #1 clk = ~clk;

  logic rst_n;
  logic eng_clear;
  logic flt_flush;
  logic inj_chk_out;
  logic job_start;
  logic [RZF_DESC_W-1:0] job_desc;
  logic vtile_valid;
  logic vtile_ready;
  logic [RZF_SLOT_W-1:0] vtile_slot;
  logic vtile_opset;
  logic p_valid;
  logic p_ready;
  logic [RZF_ROW_W-1:0] p_row;
  logic [16*24-1:0] p_data;
  logic [31:0] p_alpha;
  logic [RZF_CMD_W-1:0] p_cmd;
  logic [16:0] p_par;
  logic p_wr_par;
  logic o_wr_par;
  logic ca_wr_par;
  logic v_rd_en;
  logic [RZF_SLOT_W-1:0] v_rd_slot;
  logic [RZF_SLOT_PAIR_W-1:0] v_rd_pair;
  logic v_rd_gnt;
  logic [RZF_KV_RD_W-1:0] v_rd_data;
  logic o_rd_en;
  logic [RZF_O_BANK_W-1:0] o_rd_bank;
  logic [RZF_O_ADDR_W-1:0] o_rd_addr;
  logic o_rd_gnt;
  logic [RZF_O_WORD_W-1:0] o_rd_data;
  logic o_wr_en;
  logic [RZF_O_BANK_W-1:0] o_wr_bank;
  logic [RZF_O_ADDR_W-1:0] o_wr_addr;
  logic [RZF_O_WORD_W-1:0] o_wr_data;
  logic ca_rd_en;
  logic [1:0] ca_rd_copy;
  logic [RZF_BROW_W-1:0] ca_rd_row;
  logic ca_rd_gnt;
  logic [63:0] ca_rd_data;
  logic ca_wr_en;
  logic [1:0] ca_wr_copy;
  logic [RZF_BROW_W-1:0] ca_wr_row;
  logic [63:0] ca_wr_data;
  logic oa_done;
  logic [RZF_TAG_W-1:0] oa_done_tag;
  logic oa_done_fail;
  logic oa_busy;

  rzf_out_array #(
      .RZF_HAS_SAFETY(Safety)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .eng_clear   (eng_clear),
      .flt_flush   (flt_flush),
      .inj_chk_out (inj_chk_out),
      .job_start   (job_start),
      .job_desc    (job_desc),
      .vtile_valid (vtile_valid),
      .vtile_ready (vtile_ready),
      .vtile_slot  (vtile_slot),
      .vtile_opset (vtile_opset),
      .p_valid     (p_valid),
      .p_ready     (p_ready),
      .p_row       (p_row),
      .p_data      (p_data),
      .p_alpha     (p_alpha),
      .p_cmd       (p_cmd),
      .p_par       (p_par),
      .p_wr_par    (p_wr_par),
      .v_rd_en     (v_rd_en),
      .v_rd_slot   (v_rd_slot),
      .v_rd_pair   (v_rd_pair),
      .v_rd_gnt    (v_rd_gnt),
      .v_rd_data   (v_rd_data),
      .o_rd_en     (o_rd_en),
      .o_rd_bank   (o_rd_bank),
      .o_rd_addr   (o_rd_addr),
      .o_rd_gnt    (o_rd_gnt),
      .o_rd_data   (o_rd_data),
      .o_wr_en     (o_wr_en),
      .o_wr_bank   (o_wr_bank),
      .o_wr_addr   (o_wr_addr),
      .o_wr_data   (o_wr_data),
      .o_wr_par    (o_wr_par),
      .ca_rd_en    (ca_rd_en),
      .ca_rd_copy  (ca_rd_copy),
      .ca_rd_row   (ca_rd_row),
      .ca_rd_gnt   (ca_rd_gnt),
      .ca_rd_data  (ca_rd_data),
      .ca_wr_en    (ca_wr_en),
      .ca_wr_copy  (ca_wr_copy),
      .ca_wr_row   (ca_wr_row),
      .ca_wr_data  (ca_wr_data),
      .ca_wr_par   (ca_wr_par),
      .oa_done     (oa_done),
      .oa_done_tag (oa_done_tag),
      .oa_done_fail(oa_done_fail),
      .oa_busy     (oa_busy)
  );

  // Place parity of the P stream's write bank and sub-block. Slices with tag 3
  // get it inverted, which their O and CA writes must carry unchanged.
  function automatic logic place_parity(logic [RZF_CMD_W-1:0] cmd);
    return ^{cmd[RZF_CMD_WRBANK_LSB+:RZF_O_BANK_W], cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W]} ^
        (cmd[RZF_CMD_TAG_LSB+:RZF_TAG_W] == 3);
  endfunction

  assign p_wr_par = place_parity(p_cmd);
  int parity_checked = 0;

  // ---------------------------------------------------------------------
  // Scratchpad: V read port, O read and write ports, row-state CA ports. A
  // slot holds the tile of the last tile command taken for it.

  logic [2047:0] v_mem[0:MaxTiles*16-1];
  logic [511:0] vsum_mem[MaxTiles];
  logic [511:0] vabs_mem[MaxTiles];
  logic [2:0] flag_mem[MaxTiles];
  int slot_tile[4];
  logic [RZF_O_WORD_W-1:0] o_mem[0:3*256-1];
  logic [63:0] ca_mem[0:3*128-1];
  logic [63:0] ca_pipe[RsLat];
  int grant_percent;
  logic [RZF_KV_RD_W-1:0] v_pipe[Lat];
  logic [RZF_O_WORD_W-1:0] o_pipe[Lat];

  always @(negedge clk) begin
    v_rd_gnt <= $urandom_range(0, 99) < grant_percent;
    o_rd_gnt <= $urandom_range(0, 99) < grant_percent;
  end

  function automatic logic [RZF_O_WORD_W-1:0] junk();
    logic [RZF_O_WORD_W-1:0] word;
    for (int i = 0; i < RZF_O_WORD_W / 32; i++) word[32*i+:32] = $urandom();
    return word;
  endfunction

  function automatic logic [RZF_KV_RD_W-1:0] v_word(logic [1:0] slot, logic [7:0] pair);
    int tile;
    tile = slot_tile[slot];
    if (int'(pair) >= 64 && int'(pair) < 128)
      return v_mem[16*tile+int'(pair[5:2])][512*pair[1:0]+:512];
    if (int'(pair) == RZF_SLOT_VSUM_WORD / 2) return vsum_mem[tile];
    if (int'(pair) == RZF_SLOT_VABS_WORD / 2) return vabs_mem[tile];
    if (int'(pair) == RZF_SLOT_FLAG_WORD / 2) return RZF_KV_RD_W'(flag_mem[tile]);
    return RZF_KV_RD_W'(junk());
  endfunction

  always @(posedge clk) begin
    for (int stage = Lat - 1; stage > 0; stage--) begin
      v_pipe[stage] <= v_pipe[stage-1];
      o_pipe[stage] <= o_pipe[stage-1];
    end
    for (int stage = RsLat - 1; stage > 0; stage--) ca_pipe[stage] <= ca_pipe[stage-1];
    v_pipe[0]  <= (v_rd_en && v_rd_gnt) ? v_word(v_rd_slot, v_rd_pair) : RZF_KV_RD_W'(junk());
    o_pipe[0]  <= (o_rd_en && o_rd_gnt) ? o_mem[256*o_rd_bank+o_rd_addr] : junk();
    ca_pipe[0] <= ca_rd_en ? ca_mem[128*ca_rd_copy+ca_rd_row] : 64'(junk());
  end

  assign v_rd_data  = v_pipe[Lat-1];
  assign o_rd_data  = o_pipe[Lat-1];
  assign ca_rd_data = ca_pipe[RsLat-1];
  assign ca_rd_gnt  = ca_rd_en;

  // ---------------------------------------------------------------------
  // Scenario

  int sl_phase[$];
  int sl_tile[$];
  int sl_slot[$];
  int sl_opset[$];
  int sl_fail[$];
  int sl_fault[$];
  logic [RZF_CMD_W-1:0] sl_cmd[$];
  int ca_copy_expected[$];
  int ca_row_expected[$];
  logic [63:0] ca_data_expected[$];
  logic [16*24-1:0] p_rows[$];
  logic [31:0] p_alphas[$];
  logic [16:0] p_pars[$];
  int wr_bank_expected[$];
  int wr_addr_expected[$];
  logic [RZF_O_WORD_W-1:0] wr_data_expected[$];
  int words;

  task automatic load_case(string dir);
    int fd;
    int phase, tile, slot, opset, bank, addr, fail, fault, flag, tiles;
    logic [511:0] vsum, vabs;
    logic [63:0] state;
    logic [RZF_CMD_W-1:0] cmd;
    logic [16*24-1:0] row;
    logic [31:0] alpha;
    logic [16:0] par;
    logic [RZF_O_WORD_W-1:0] data;
    string line;
    sl_phase.delete();
    sl_tile.delete();
    sl_slot.delete();
    sl_opset.delete();
    sl_fail.delete();
    sl_fault.delete();
    sl_cmd.delete();
    ca_copy_expected.delete();
    ca_row_expected.delete();
    ca_data_expected.delete();
    p_rows.delete();
    p_alphas.delete();
    p_pars.delete();
    wr_bank_expected.delete();
    wr_addr_expected.delete();
    wr_data_expected.delete();
    $readmemh({dir, "/v.hex"}, v_mem);
    $readmemh({dir, "/o.hex"}, o_mem);
    $readmemh({dir, "/ca.hex"}, ca_mem);
    fd = $fopen({dir, "/sums.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s/sums.txt", dir);
    tiles = 0;
    while ($fscanf(
        fd, "%h %h %d", vsum, vabs, flag
    ) == 3) begin
      if (tiles == MaxTiles) $fatal(1, "FAIL %s/sums.txt holds more than %0d tiles", dir, MaxTiles);
      vsum_mem[tiles] = vsum;
      vabs_mem[tiles] = vabs;
      flag_mem[tiles] = 3'(flag);
      tiles++;
    end
    $fclose(fd);
    fd = $fopen({dir, "/slices.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s/slices.txt", dir);
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%d %d %d %d %h %d %d", phase, tile, slot, opset, cmd, fail, fault) != 7)
        $fatal(1, "FAIL unparsed line in %s/slices.txt: %s", dir, line);
      if (tile >= tiles) $fatal(1, "FAIL %s/slices.txt names tile %0d beyond sums.txt", dir, tile);
      sl_phase.push_back(phase);
      sl_tile.push_back(tile);
      sl_slot.push_back(slot);
      sl_opset.push_back(opset);
      sl_cmd.push_back(cmd);
      sl_fail.push_back(fail);
      sl_fault.push_back(fault);
    end
    $fclose(fd);
    fd = $fopen({dir, "/p.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s/p.txt", dir);
    while ($fscanf(
        fd, "%h %h %h", row, alpha, par
    ) == 3) begin
      p_rows.push_back(row);
      p_alphas.push_back(alpha);
      p_pars.push_back(par);
    end
    $fclose(fd);
    fd = $fopen({dir, "/writes.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s/writes.txt", dir);
    while ($fscanf(
        fd, "%d %h %h", bank, addr, data
    ) == 3) begin
      wr_bank_expected.push_back(bank);
      wr_addr_expected.push_back(addr);
      wr_data_expected.push_back(data);
    end
    $fclose(fd);
    fd = $fopen({dir, "/ca_writes.txt"}, "r");
    if (fd == 0) $fatal(1, "FAIL cannot open %s/ca_writes.txt", dir);
    while ($fscanf(
        fd, "%d %h %h", bank, addr, state
    ) == 3) begin
      ca_copy_expected.push_back(bank);
      ca_row_expected.push_back(addr);
      ca_data_expected.push_back(state);
    end
    $fclose(fd);
    if (sl_cmd.size() == 0 || p_rows.size() != Rows * sl_cmd.size() ||
        wr_data_expected.size() != words * sl_cmd.size() ||
        ca_data_expected.size() != Rows * sl_cmd.size())
      $fatal(
          1,
          "FAIL %s holds %0d slices, %0d P rows, %0d writes and %0d row-state writes",
          dir,
          sl_cmd.size(),
          p_rows.size(),
          wr_data_expected.size(),
          ca_data_expected.size()
      );
  endtask

  // ---------------------------------------------------------------------
  // O write and completion checker

  int cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  int pending[$];  // slices whose P was sent and which are not yet done
  int word_next;
  int done_ready;  // slices whose last write has been seen
  int ca_next;
  int ca_ready;  // slices whose last row-state write has been seen
  int inj_slice;  // the slice that an injected failure must fail, or -1
  int errors = 0;
  int slices_checked = 0;
  int words_checked = 0;
  int ca_checked = 0;
  int fails_seen = 0;
  int inj_fails_seen = 0;
  int parity_fails_seen = 0;
  int parity_faults_run = 0;
  int first_write_cycle[int];
  int last_progress = 0;

  always @(posedge clk) begin
    if (rst_n && o_wr_en) begin
      last_progress <= cycle;
      o_mem[256*o_wr_bank+o_wr_addr] <= o_wr_data;
      if (pending.size() <= done_ready) begin
        errors++;
        $display("ERROR O write to bank %0d address %h with no slice due", o_wr_bank, o_wr_addr);
      end else begin
        int index;
        int at;
        index = pending[done_ready];
        at = words * index + word_next;
        if (word_next == 0) first_write_cycle[index] = cycle;
        if (int'(o_wr_bank) != wr_bank_expected[at] || int'(o_wr_addr) != wr_addr_expected[at] ||
            o_wr_data !== wr_data_expected[at]) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR slice %0d word %0d: bank %0d address %h, expected bank %0d address %h",
                     index, word_next, o_wr_bank, o_wr_addr, wr_bank_expected[at],
                     wr_addr_expected[at]);
            for (int element = 0; element < 64; element++)
            if (o_wr_data[32*element+:32] !== wr_data_expected[at][32*element+:32])
              $display(
                  "  row %0d column %0d got %h expected %h",
                  element / 4,
                  element % 4,
                  o_wr_data[32*element+:32],
                  wr_data_expected[at][32*element+:32]
              );
          end
        end
        if (o_wr_par !== place_parity(sl_cmd[index])) begin
          errors++;
          $display("ERROR slice %0d word %0d: o_wr_par %b, expected %b", index, word_next, o_wr_par,
                   place_parity(sl_cmd[index]));
        end
        parity_checked++;
        words_checked++;
        word_next++;
        if (word_next == words) begin
          word_next = 0;
          done_ready++;
        end
      end
    end
    if (rst_n && ca_wr_en) begin
      if (Safety == 0 || pending.size() <= ca_ready) begin
        errors++;
        $display("ERROR row-state write to copy %0d row %h with no slice due", ca_wr_copy,
                 ca_wr_row);
      end else begin
        int index;
        int at;
        index = pending[ca_ready];
        at = Rows * index + ca_next;
        ca_mem[128*ca_wr_copy+ca_wr_row] <= ca_wr_data;
        if (int'(ca_wr_copy) != ca_copy_expected[at] || int'(ca_wr_row) != ca_row_expected[at] ||
            ca_wr_data !== ca_data_expected[at]) begin
          errors++;
          if (errors <= 10)
            $display(
                "ERROR slice %0d row-state write %0d: copy %0d row %h {A, C} %h, expected copy %0d row %h %h",
                index,
                ca_next,
                ca_wr_copy,
                ca_wr_row,
                ca_wr_data,
                ca_copy_expected[at],
                ca_row_expected[at],
                ca_data_expected[at]
            );
        end
        if (ca_wr_par !== place_parity(sl_cmd[index])) begin
          errors++;
          $display("ERROR slice %0d row-state write %0d: ca_wr_par %b, expected %b", index, ca_next,
                   ca_wr_par, place_parity(sl_cmd[index]));
        end
        parity_checked++;
        ca_checked++;
        ca_next++;
        if (ca_next == Rows) begin
          ca_next = 0;
          ca_ready++;
        end
      end
    end
    if (rst_n && Safety == 0 && (ca_rd_en || oa_done_fail)) begin
      errors++;
      $display("ERROR row-state read or oa_done_fail without the safety layer");
    end
    if (rst_n && oa_done) begin
      if (done_ready == 0 || (Safety != 0 && ca_ready == 0)) begin
        errors++;
        $display("ERROR oa_done with tag %0d before the slice's writes", oa_done_tag);
      end else begin
        logic expected_fail;
        expected_fail = Safety != 0 && (sl_fail[pending[0]] != 0 || pending[0] == inj_slice);
        if (oa_done_tag !== sl_cmd[pending[0]][RZF_CMD_TAG_LSB+:RZF_TAG_W]) begin
          errors++;
          $display("ERROR oa_done tag %0d, expected %0d", oa_done_tag,
                   sl_cmd[pending[0]][RZF_CMD_TAG_LSB+:RZF_TAG_W]);
        end
        if (oa_done_fail !== expected_fail) begin
          errors++;
          $display("ERROR slice %0d: oa_done_fail %0d, expected %0d", pending[0], oa_done_fail,
                   expected_fail);
        end
        if (oa_done_fail) fails_seen++;
        if (oa_done_fail && pending[0] == inj_slice) inj_fails_seen++;
        if (sl_fault[pending[0]] != 0) begin
          parity_faults_run++;
          if (oa_done_fail) parity_fails_seen++;
        end
        void'(pending.pop_front());
        done_ready--;
        if (Safety != 0) ca_ready--;
        slices_checked++;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Sequencer and softmax side: a V tile command before the first slice of
  // each tile, the next one as soon as that is taken, and P rows of every
  // slice in order

  int vtile_done  [int];
  int gap_percent;

  task automatic send_vtile(int index);
    @(negedge clk);
    vtile_slot  = RZF_SLOT_W'(sl_slot[index]);
    vtile_opset = sl_opset[index][0];
    vtile_valid = 1;
    #0.1;
    while (!vtile_ready) @(negedge clk);
    slot_tile[sl_slot[index]] = sl_tile[index];
    @(negedge clk);
    vtile_valid = 0;
    vtile_done[sl_tile[index]] = 1;
  endtask

  task automatic tile_sender(int first, int last);
    for (int index = first; index < last; index++)
      if (index == first || sl_tile[index] != sl_tile[index-1]) send_vtile(index);
  endtask

  // The sequencer's scoreboard: a slice is issued once the slice before it
  // in its sub-block has completed
  function automatic logic sub_busy(logic [RZF_CMD_W-1:0] cmd);
    foreach (pending[i])
    if (sl_cmd[pending[i]][RZF_CMD_SUB_LSB+:RZF_SUB_W] == cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W])
      return 1'b1;
    return 1'b0;
  endfunction

  task automatic p_sender(int first, int last);
    for (int index = first; index < last; index++) begin
      if (index == first || sl_tile[index] != sl_tile[index-1])
        wait (vtile_done.exists(sl_tile[index]));
      while (sub_busy(sl_cmd[index])) @(negedge clk);
      for (int row = 0; row < Rows; row++) begin
        @(negedge clk);
        while ($urandom_range(0, 99) < gap_percent) @(negedge clk);
        p_row   = RZF_ROW_W'(row);
        p_data  = p_rows[Rows*index+row];
        p_alpha = p_alphas[Rows*index+row];
        p_par   = p_pars[Rows*index+row];
        p_cmd   = sl_cmd[index];
        p_valid = 1;
        #0.1;
        while (!p_ready) @(negedge clk);
        if (row == 0) pending.push_back(index);
        @(posedge clk);
        #0.1 p_valid = 0;
      end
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

  task automatic wait_done(string what);
    last_progress = cycle;
    while (pending.size() > 0) begin
      @(negedge clk);
      if (cycle - last_progress > StallLimit) begin
        $display("FAIL %s: no O write for %0d cycles with %0d slices pending", what, StallLimit,
                 pending.size());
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
    for (int index = first + 1; index < last; index++) begin
      if (sl_tile[index] == sl_tile[first]) continue;
      excess = first_write_cycle[index] - first_write_cycle[index-1] - period;
      if (excess > worst_excess[run]) worst_excess[run] = excess;
      if (sl_tile[index] != sl_tile[index-1] && excess > tile_excess[run])
        tile_excess[run] = excess;
    end
  endtask

  // ---------------------------------------------------------------------

  task automatic clear_expectations();
    pending.delete();
    word_next = 0;
    done_ready = 0;
    ca_next = 0;
    ca_ready = 0;
    vtile_done.delete();
  endtask

  // Quiet ports: no request, write or completion while nothing is due
  task automatic expect_quiet(string what, int cycles);
    repeat (cycles) begin
      @(negedge clk);
      if (o_wr_en || o_rd_en || v_rd_en || ca_rd_en || ca_wr_en || oa_done || oa_busy) begin
        errors++;
        $display("ERROR %s: an output is active", what);
      end
    end
  endtask

  // An injected failure while a slice writes its rows: the next row checked
  // is one of that slice's
  task automatic inject_in_slice();
    repeat ($urandom_range(100, 300)) @(negedge clk);
    while (!(ca_wr_en && ca_wr_row[3:0] <= 4'd13 && pending.size() > ca_ready)) @(negedge clk);
    inj_slice   = pending[ca_ready];
    inj_chk_out = 1;
    @(negedge clk);
    inj_chk_out = 0;
  endtask

  initial begin
    string dir;
    // A falling edge on the reset, so the flops take it before the first clock
    rst_n = 1;
    #0.2 rst_n = 0;
    eng_clear = 0;
    flt_flush = 0;
    inj_chk_out = 0;
    inj_slice = -1;
    job_start = 0;
    job_desc = '0;
    vtile_valid = 0;
    vtile_slot = '0;
    vtile_opset = 0;
    p_valid = 0;
    p_row = '0;
    p_data = '0;
    p_alpha = '0;
    p_par = '0;
    p_cmd = '0;
    grant_percent = 100;
    gap_percent = 0;
    clear_expectations();
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "FAIL no +vectors=<folder>");
    repeat (3) @(negedge clk);
    rst_n = 1;

    for (int run = 0; run < 4; run++) begin
      int d;
      int first;
      int last;
      int start_cycle;
      d = HeadDims[run];
      words = d / 4;
      load_case($sformatf("%s/d%0d", dir, d));
      job_desc[RZF_DW_FLAGS*32+RZF_DF_D_LSB+:RZF_DF_D_W] = RZF_DF_D_W'(d);
      @(negedge clk);
      job_start = 1;
      @(negedge clk);
      job_start = 0;
      vtile_done.delete();

      // Phase 0: a reset while slice ResetSlice runs
      grant_percent = 90;
      gap_percent = 10;
      first = phase_start(PhaseReset);
      last = phase_end(PhaseReset);
      fork
        tile_sender(first, last);
        p_sender(first, last);
      join_none
      wait (pending.size() > 0 && pending[$] == first + ResetSlice);
      wait (oa_busy);
      repeat ($urandom_range(2, 12)) @(negedge clk);
      #0.3 rst_n = 0;
      disable fork;
      vtile_valid = 0;
      p_valid = 0;
      repeat (3) begin
        @(negedge clk);
        if (o_wr_en || o_rd_en || v_rd_en || ca_rd_en || ca_wr_en || oa_done || p_ready ||
            vtile_ready) begin
          errors++;
          $display("ERROR d %0d: an output is active during reset", d);
        end
      end
      clear_expectations();
      @(negedge clk);
      rst_n = 1;

      // Phase 1: clean back-to-back tiles, presented from the first cycle
      // after the reset
      grant_percent = 100;
      gap_percent = 0;
      first = phase_start(PhaseClean);
      last = phase_end(PhaseClean);
      start_cycle = cycle;
      fork
        tile_sender(first, last);
        p_sender(first, last);
      join
      wait_done($sformatf("d %0d clean phase", d));
      clean_cycles[run] = cycle - start_cycle;
      measure_period(run, d, first, last);

      // Phase 2: missing grants, gaps in the P stream and, with the safety
      // layer, one injected failure
      grant_percent = 85;
      gap_percent = 30;
      first = phase_start(PhaseStress);
      last = phase_end(PhaseStress);
      inj_slice = -1;
      fork
        tile_sender(first, last);
        p_sender(first, last);
        if (Safety != 0) inject_in_slice();
      join
      wait_done($sformatf("d %0d stress phase", d));
      if (Safety != 0 && inj_slice < 0) begin
        errors++;
        $display("ERROR d %0d: no failure was injected", d);
      end

      // Phase 3: a flush while slice FlushSlice runs; the slices it squashes
      // report nothing
      first = phase_start(PhaseFlush);
      last  = phase_end(PhaseFlush);
      fork
        tile_sender(first, last);
        p_sender(first, last);
      join_none
      wait (pending.size() > 0 && pending[$] == first + FlushSlice);
      wait (oa_busy);
      repeat ($urandom_range(2, 30)) @(negedge clk);
      flt_flush = 1;
      disable fork;
      vtile_valid = 0;
      p_valid = 0;
      @(negedge clk);
      flt_flush = 0;
      clear_expectations();
      expect_quiet($sformatf("d %0d after the flush", d), 2);

      // Phase 4: normal slices straight after the flush, while reads made
      // before it still return
      first = phase_start(PhaseAfterFlush);
      last  = phase_end(PhaseAfterFlush);
      fork
        tile_sender(first, last);
        p_sender(first, last);
      join
      wait_done($sformatf("d %0d after-flush phase", d));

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

    $display(
        "checked %0d slices, %0d O words, %0d row-state writes, %0d failing reports, %0d errors",
        slices_checked, words_checked, ca_checked, fails_seen, errors);
    $display("%0d slices with a parity fault, %0d of them failing; %0d injected failures seen",
             parity_faults_run, parity_fails_seen, inj_fails_seen);
    $display("%0d O and row-state writes with their place parity checked", parity_checked);
    if (parity_faults_run != 8) begin
      errors++;
      $display("ERROR %0d slices with a parity fault ran, expected 8", parity_faults_run);
    end
    if (Safety != 0 && (inj_fails_seen != 4 || parity_fails_seen != 8)) begin
      errors++;
      $display("ERROR expected the 4 injected failures and 8 parity failures");
    end
    if (errors == 0 && slices_checked > 0 && (Safety == 0 || ca_checked > 0))
      $display("PASS tb_out_array");
    else $display("FAIL tb_out_array");
    $finish;
  end

endmodule
