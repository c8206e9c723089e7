// Commit controller: ordering, check reports, flushes, deadlines, releases
// and the protected record
module tb_commit_order #(
    parameter int SAFETY = 1
);

  localparam int HALF_PERIOD = 5;
  localparam int TAGS = 16;
  localparam int REC_WORDS = 9;
  localparam int REC_GLOBAL = 8;
  localparam int CODE_BITS = 72;
  // Deadline rule of the commit controller page: eight slice periods, a fixed
  // 128 cycles and DEADLINE_MARGIN after the issue
  localparam longint LAT_PERIODS = 8;
  localparam longint LAT_FIXED = 128;

  typedef struct {
    logic [3:0] tag;
    logic [2:0] sub;
    logic [1:0] entry;
    logic last;
    logic [1:0] slot;
    logic qbuf;
    logic [1:0] wrbank;
    logic [27:0] tile;
    logic tile_end;
    logic block_end;
    logic [80:0] cmd;
    longint issued_at;
  } slice_t;

  typedef struct {
    logic [1:0] bank;
    logic block_last;
  } drain_t;

  logic clk;
  logic rst_n;
  logic [1023:0] job_desc;
  logic job_start;
  logic eng_clear;
  logic [31:0] deadline_margin;
  logic err_pending;
  logic slc_valid;
  logic slc_ready;
  logic [80:0] slc_cmd;
  logic [1:0] slc_entry;
  logic slc_tile_end;
  logic slc_block_end;
  logic oa_done;
  logic [3:0] oa_done_tag;
  logic oa_done_fail;
  logic sa_chk_valid;
  logic [3:0] sa_chk_tag;
  logic sa_chk_fail;
  logic flt_flush;
  logic cmt_head_valid;
  logic [1:0] cmt_head_slot;
  logic cmt_head_qbuf;
  logic cmt_replay_valid;
  logic [80:0] cmt_replay_cmd;
  logic [1:0] cmt_replay_entry;
  logic cmt_replay_tile_end;
  logic cmt_replay_block_end;
  logic drn_valid;
  logic drn_ready;
  logic [1:0] drn_bank;
  logic drn_block_last;
  logic wr_drain_done;
  logic [REC_WORDS*CODE_BITS-1:0] rec_flip;
  logic [3:0] rec_rd_idx;
  logic [63:0] rec_rd_data;
  logic cmt_valid;
  logic [3:0] cmt_tag;
  logic [2:0] cmt_sub;
  logic [1:0] cmt_entry;
  logic cmt_last;
  logic [1:0] cmt_wrbank;
  logic cmt_slot_release;
  logic [1:0] cmt_slot;
  logic cmt_q_release;
  logic cmt_qbuf;
  logic cmt_bank_release;
  logic [1:0] cmt_bank;
  logic cmt_drain_room;
  logic cmt_drains_idle;
  logic cmt_halted;
  logic cmt_timeout;
  logic cmt_uncorrectable;
  logic cmt_rec_corrected;

  rzf_commit #(
      .RZF_HAS_SAFETY(SAFETY)
  ) u_commit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_start           (job_start),
      .eng_clear           (eng_clear),
      .cfg_deadline_margin (deadline_margin),
      .err_pending         (err_pending),
      .slc_valid           (slc_valid),
      .slc_ready           (slc_ready),
      .slc_cmd             (slc_cmd),
      .slc_entry           (slc_entry),
      .slc_tile_end        (slc_tile_end),
      .slc_block_end       (slc_block_end),
      .oa_done             (oa_done),
      .oa_done_tag         (oa_done_tag),
      .oa_done_fail        (oa_done_fail),
      .sa_chk_valid        (sa_chk_valid),
      .sa_chk_tag          (sa_chk_tag),
      .sa_chk_fail         (sa_chk_fail),
      .flt_flush           (flt_flush),
      .rld_pulse           (1'b0),
      .drn_valid           (drn_valid),
      .drn_ready           (drn_ready),
      .drn_bank            (drn_bank),
      .drn_block_last      (drn_block_last),
      .wr_drain_done       (wr_drain_done),
      .rec_flip            (rec_flip),
      .rec_rd_idx          (rec_rd_idx),
      .rec_rd_data         (rec_rd_data),
      .cmt_valid           (cmt_valid),
      .cmt_tag             (cmt_tag),
      .cmt_sub             (cmt_sub),
      .cmt_entry           (cmt_entry),
      .cmt_last            (cmt_last),
      .cmt_wrbank          (cmt_wrbank),
      .cmt_slot_release    (cmt_slot_release),
      .cmt_slot            (cmt_slot),
      .cmt_q_release       (cmt_q_release),
      .cmt_qbuf            (cmt_qbuf),
      .cmt_bank_release    (cmt_bank_release),
      .cmt_bank            (cmt_bank),
      .cmt_drain_room      (cmt_drain_room),
      .cmt_drains_idle     (cmt_drains_idle),
      .cmt_halted          (cmt_halted),
      .cmt_timeout         (cmt_timeout),
      .cmt_uncorrectable   (cmt_uncorrectable),
      .cmt_rec_corrected   (cmt_rec_corrected),
      .cmt_head_valid      (cmt_head_valid),
      .cmt_head_slot       (cmt_head_slot),
      .cmt_head_qbuf       (cmt_head_qbuf),
      .cmt_replay_valid    (cmt_replay_valid),
      .cmt_replay_cmd      (cmt_replay_cmd),
      .cmt_replay_entry    (cmt_replay_entry),
      .cmt_replay_tile_end (cmt_replay_tile_end),
      .cmt_replay_block_end(cmt_replay_block_end)
  );

  rzf_commit_chk #(
      .HAS_SAFETY(SAFETY != 0),
      .HAS_HEAD  (1'b1)
  ) u_commit_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_clear       (eng_clear),
      .job_start       (job_start),
      .err_pending     (err_pending),
      .slc_valid       (slc_valid),
      .slc_ready       (slc_ready),
      .slc_cmd         (slc_cmd),
      .oa_done         (oa_done),
      .oa_done_tag     (oa_done_tag),
      .cmt_valid       (cmt_valid),
      .cmt_tag         (cmt_tag),
      .cmt_sub         (cmt_sub),
      .cmt_slot_release(cmt_slot_release),
      .cmt_slot        (cmt_slot),
      .cmt_q_release   (cmt_q_release),
      .cmt_qbuf        (cmt_qbuf),
      .cmt_bank_release(cmt_bank_release),
      .cmt_bank        (cmt_bank),
      .cmt_halted      (cmt_halted),
      .cmt_timeout     (cmt_timeout),
      .drn_valid       (drn_valid),
      .drn_ready       (drn_ready),
      .drn_bank        (drn_bank),
      .drn_sub         (3'd0),
      .drn_empty       (1'b1),
      .drn_block_last  (drn_block_last),
      .wr_drain_done   (wr_drain_done),
      .fill_valid      (1'b0),
      .fill_ready      (1'b0),
      .fill_kind       (2'd0),
      .fill_buf        (2'd0),
      .fill_epoch      (4'd0),
      .fill_done       (1'b0),
      .fill_done_kind  (2'd0),
      .fill_done_buf   (2'd0),
      .fill_done_epoch (4'd0),
      .buf_epoch_q     (8'd0),
      .buf_epoch_kv    (16'd0),
      .dw_valid        (1'b0),
      .dw_ready        (1'b0),
      .dw_region       (2'd0),
      .dw_buf          (2'd0),
      .oa_done_fail    (oa_done_fail),
      .sa_chk_valid    (sa_chk_valid),
      .sa_chk_tag      (sa_chk_tag),
      .sa_chk_fail     (sa_chk_fail),
      .flt_flush       (flt_flush),
      .cmt_head_valid  (cmt_head_valid),
      .cmt_head_slot   (cmt_head_slot),
      .cmt_head_qbuf   (cmt_head_qbuf)
  );

  int errors;
  longint cycle;
  slice_t issued[$];
  logic [TAGS-1:0] oa_seen;
  logic [TAGS-1:0] sa_seen;
  logic [TAGS-1:0] failed;
  // Issued since the last flush; a flushed slice waits for its re-issue
  logic [TAGS-1:0] live;
  logic [3:0] next_tag;
  logic [27:0] tile_counter;
  int slices_in_tile;
  int tiles_in_block;
  logic [1:0] next_slot;
  logic next_qbuf;
  drain_t drains_out[$];
  logic expect_bank_release;
  logic [1:0] expect_bank;
  int commits;
  int bank_releases;
  int flushes;
  int failing_reports;
  logic err_pending_q;

  // Committed state that the record must hold
  logic sub_valid[8];
  logic [27:0] sub_tile[8];
  logic [1:0] sub_bank[8];
  logic [1:0] sub_entry[8];
  logic [3:0] retained_slots;
  logic [1:0] retained_qbufs;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR [%0d] %s", cycle, what);
  endtask

  function automatic bit chance(int pct);
    return int'($urandom_range(99, 0)) < pct;
  endfunction

  function automatic bit complete(logic [3:0] tag);
    return live[tag] && oa_seen[tag] && (sa_seen[tag] || SAFETY == 0);
  endfunction

  // Monitor: commits in issue order, only for completed slices; the oldest
  // uncommitted slice on the head outputs
  always @(posedge clk) begin
    cycle <= cycle + 1;
    err_pending_q <= err_pending;
    if (rst_n && !eng_clear && !job_start) begin
      if (cmt_valid) begin
        slice_t e;
        commits++;
        if (issued.size() == 0) begin
          fail("commit with nothing issued");
        end else begin
          e = issued.pop_front();
          if (cmt_tag != e.tag) fail($sformatf("commit of tag %0d, expected %0d", cmt_tag, e.tag));
          if (!complete(e.tag))
            fail($sformatf("tag %0d committed without its passing reports", e.tag));
          if (err_pending_q) fail("commit with an error pending");
          if (cmt_sub != e.sub || cmt_entry != e.entry || cmt_last != e.last ||
              cmt_wrbank != e.wrbank)
            fail($sformatf("commit fields of tag %0d", e.tag));
          if (cmt_slot_release != e.tile_end || (e.tile_end && cmt_slot != e.slot))
            fail($sformatf("slot release of tag %0d", e.tag));
          if (cmt_q_release != e.block_end || (e.block_end && cmt_qbuf != e.qbuf))
            fail($sformatf("Q release of tag %0d", e.tag));
          live[e.tag] = 1'b0;
          oa_seen[e.tag] = 1'b0;
          sa_seen[e.tag] = 1'b0;
          sub_valid[e.sub] = 1'b1;
          sub_tile[e.sub] = e.tile;
          sub_bank[e.sub] = e.wrbank;
          sub_entry[e.sub] = e.entry;
          if (e.tile_end) retained_slots[e.slot] = 1'b0;
          if (e.block_end) retained_qbufs[e.qbuf] = 1'b0;
        end
      end else if (cmt_slot_release || cmt_q_release) begin
        fail("release without a commit");
      end
      if (cmt_bank_release != expect_bank_release || (cmt_bank_release && cmt_bank != expect_bank))
        fail($sformatf(
             "bank release %0d bank %0d, expected %0d bank %0d",
             cmt_bank_release,
             cmt_bank,
             expect_bank_release,
             expect_bank
             ));
      if (cmt_bank_release) bank_releases++;
    end
  end

  // The head outputs follow the commit state of the previous edge
  always @(posedge clk) begin
    if (rst_n && !eng_clear && !job_start && !$past(job_start) && !cmt_valid) begin
      if (cmt_head_valid != (issued.size() > 0))
        fail($sformatf("head valid %0d with %0d uncommitted", cmt_head_valid, issued.size()));
      else if (cmt_head_valid && (cmt_head_slot != issued[0].slot || cmt_head_qbuf != issued[0].qbuf))
        fail($sformatf(
             "head slot %0d qbuf %0d, expected %0d %0d",
             cmt_head_slot,
             cmt_head_qbuf,
             issued[0].slot,
             issued[0].qbuf
             ));
    end
  end

  // One slice on the handshake, with random ready
  task automatic send_slice(ref slice_t e);
    bit ready_now;
    slc_cmd = e.cmd;
    slc_entry = e.entry;
    slc_tile_end = e.tile_end;
    slc_block_end = e.block_end;
    // The commit controller only observes the handshake
    slc_valid = 1'b1;
    ready_now = chance(60);
    slc_ready = ready_now;
    @(negedge clk);
    while (!ready_now) begin
      ready_now = chance(60);
      slc_ready = ready_now;
      @(negedge clk);
    end
    // The handshake happened at the rising edge before this falling one
    e.issued_at = cycle - 1;
    slc_valid   = 1'b0;
    slc_ready   = 1'b0;
  endtask

  // Slice issue as the sequencer would do it
  task automatic issue_slice();
    slice_t e;
    e.tag = next_tag;
    e.sub = 3'($urandom_range(7, 0));
    e.entry = 2'($urandom_range(3, 0));
    // A last slice would hold its region until a drain, which this test does not model
    e.last = 1'b0;
    e.slot = next_slot;
    e.qbuf = next_qbuf;
    e.wrbank = 2'($urandom_range(2, 0));
    e.tile = tile_counter;
    slices_in_tile++;
    e.tile_end = slices_in_tile == 3 || chance(20);
    e.block_end = e.tile_end && (tiles_in_block == 2);
    e.cmd = '0;
    e.cmd[3:0] = e.tag;
    e.cmd[6:4] = e.sub;
    // First slices read no region, which keeps the region rules out of this test
    e.cmd[7] = 1'b1;
    e.cmd[8] = e.last;
    e.cmd[9] = e.qbuf;
    e.cmd[11:10] = e.slot;
    e.cmd[12] = e.slot[0];
    e.cmd[16:15] = e.wrbank;
    e.cmd[48:17] = {e.tile, 4'b0000};
    e.cmd[80:49] = $urandom();
    send_slice(e);
    issued.push_back(e);
    live[e.tag] = 1'b1;
    oa_seen[e.tag] = 1'b0;
    sa_seen[e.tag] = 1'b0;
    failed[e.tag] = 1'b0;
    retained_slots[e.slot] = 1'b1;
    retained_qbufs[e.qbuf] = 1'b1;
    next_tag = next_tag + 1'b1;
    if (e.tile_end) begin
      slices_in_tile = 0;
      tile_counter = tile_counter + 1'b1;
      next_slot = next_slot + 1'b1;
      tiles_in_block = e.block_end ? 0 : tiles_in_block + 1;
      if (e.block_end) next_qbuf = !next_qbuf;
    end
  endtask

  // Like the sequencer, a new tile waits for its slot and a new block for its
  // Q buffer
  function automatic bit can_issue();
    if (issued.size() >= TAGS) return 1'b0;
    if (slices_in_tile == 0 && retained_slots[next_slot]) return 1'b0;
    if (slices_in_tile == 0 && tiles_in_block == 0 && retained_qbufs[next_qbuf]) return 1'b0;
    return 1'b1;
  endfunction

  // One report for one live slice: the output array's or the score array's,
  // failing with the given chance
  task automatic report_random(int fail_pct);
    int candidates[$];
    slice_t e;
    bit use_sa;
    bit failing;
    foreach (issued[k]) begin
      if (live[issued[k].tag] && !failed[issued[k].tag] &&
          !(oa_seen[issued[k].tag] && (sa_seen[issued[k].tag] || SAFETY == 0)))
        candidates.push_back(k);
    end
    if (candidates.size() == 0) return;
    e = issued[candidates[$urandom_range(candidates.size()-1, 0)]];
    if (SAFETY == 0) use_sa = 1'b0;
    else if (oa_seen[e.tag]) use_sa = 1'b1;
    else if (sa_seen[e.tag]) use_sa = 1'b0;
    else use_sa = chance(50);
    failing = chance(fail_pct);
    if (use_sa) begin
      sa_chk_valid = 1'b1;
      sa_chk_tag   = e.tag;
      sa_chk_fail  = failing;
    end else begin
      oa_done = 1'b1;
      oa_done_tag = e.tag;
      oa_done_fail = failing;
    end
    @(negedge clk);
    sa_chk_valid = 1'b0;
    sa_chk_fail = 1'b0;
    oa_done = 1'b0;
    oa_done_fail = 1'b0;
    if (failing) begin
      failed[e.tag] = 1'b1;
      failing_reports++;
    end else if (use_sa) begin
      sa_seen[e.tag] = 1'b1;
    end else begin
      oa_seen[e.tag] = 1'b1;
    end
  endtask

  task automatic complete_random();
    report_random(0);
  endtask

  // Rollback as the fault manager runs it: error pending, flush one cycle
  // later, a settle time, then the replay clears the error and re-issues
  task automatic flush_now();
    flt_flush = 1'b1;
    @(negedge clk);
    flt_flush = 1'b0;
    flushes++;
    live = '0;
    oa_seen = '0;
    sa_seen = '0;
    failed = '0;
  endtask

  task automatic reissue_all();
    // Re-issued slices may commit while later ones go out, so walk a copy
    slice_t todo[$];
    todo = issued;
    foreach (todo[k]) begin
      slice_t e;
      e = todo[k];
      if (!cmt_replay_valid) fail($sformatf("replay port empty before tag %0d", e.tag));
      else if (cmt_replay_cmd != e.cmd || cmt_replay_entry != e.entry ||
               cmt_replay_tile_end != e.tile_end || cmt_replay_block_end != e.block_end)
        fail($sformatf("replay port holds %h for tag %0d, expected %h", cmt_replay_cmd, e.tag, e.cmd
             ));
      send_slice(e);
      foreach (issued[j]) if (issued[j].tag == e.tag) issued[j].issued_at = e.issued_at;
      live[e.tag] = 1'b1;
      if (chance(30)) complete_random();
    end
    if (cmt_replay_valid) fail("replay port still offers a command after the re-issue");
  endtask

  task automatic rollback();
    err_pending = 1'b1;
    @(negedge clk);
    flush_now();
    repeat (16) @(negedge clk);
    if (cmt_timeout) fail("deadline reported for a flushed slice");
    err_pending = 1'b0;
    reissue_all();
  endtask

  task automatic start_job(int d, int margin);
    job_desc = '0;
    job_desc[7:0] = 8'(d);
    deadline_margin = 32'(margin);
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
    issued.delete();
    live = '0;
    oa_seen = '0;
    sa_seen = '0;
    failed = '0;
    retained_slots = '0;
    retained_qbufs = '0;
    for (int s = 0; s < 8; s++) sub_valid[s] = 1'b0;
    @(negedge clk);
  endtask

  task automatic drain_all();
    int guard;
    guard = 0;
    while (issued.size() > 0 && guard < 10000) begin
      complete_random();
      @(negedge clk);
      guard++;
    end
    repeat (4) @(negedge clk);
    if (issued.size() != 0) fail($sformatf("%0d slices never committed", issued.size()));
  endtask

  // Record words as the commit controller page lays them out
  task automatic check_record(string when);
    for (int w = 0; w < REC_WORDS; w++) begin
      logic [63:0] expect_word;
      rec_rd_idx = 4'(w);
      @(negedge clk);
      @(negedge clk);
      if (w == REC_GLOBAL) begin
        expect_word = '0;
        expect_word[3:0] = next_tag;
        expect_word[8:4] = 5'(issued.size());
        expect_word[12:9] = retained_slots;
        expect_word[14:13] = retained_qbufs;
      end else if (sub_valid[w]) begin
        expect_word = '0;
        expect_word[27:0] = sub_tile[w];
        expect_word[29:28] = sub_bank[w];
        expect_word[31:30] = sub_entry[w];
        expect_word[32] = 1'b1;
      end else begin
        expect_word = '0;
      end
      if (rec_rd_data != expect_word)
        fail($sformatf(
             "%s: record word %0d reads %h, expected %h", when, w, rec_rd_data, expect_word));
    end
  endtask

  // Every output, for the comparison of eng_clear with reset
  function automatic logic [180:0] outputs_now();
    return {
      cmt_valid,
      cmt_tag,
      cmt_sub,
      cmt_entry,
      cmt_last,
      cmt_wrbank,
      cmt_slot_release,
      cmt_slot,
      cmt_q_release,
      cmt_qbuf,
      cmt_bank_release,
      cmt_bank,
      cmt_drain_room,
      cmt_drains_idle,
      cmt_halted,
      cmt_timeout,
      cmt_uncorrectable,
      cmt_rec_corrected,
      cmt_head_valid,
      cmt_head_slot,
      cmt_head_qbuf,
      cmt_replay_valid,
      cmt_replay_cmd,
      cmt_replay_entry,
      cmt_replay_tile_end,
      cmt_replay_block_end,
      rec_rd_data
    };
  endfunction

  // Time from the issue to the first timeout pulse, or -1
  task automatic wait_timeout(longint limit, output longint timeout_at);
    timeout_at = -1;
    while (cycle < limit) begin
      @(negedge clk);
      if (cmt_timeout) begin
        if (timeout_at >= 0) fail("second timeout pulse");
        else timeout_at = cycle;
      end
    end
  endtask

  initial begin
    int unsigned seed;
    longint expected_deadline;
    longint timeout_at;
    longint budget;
    logic [180:0] after_reset;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    commits = 0;
    bank_releases = 0;
    flushes = 0;
    failing_reports = 0;
    next_tag = '0;
    tile_counter = '0;
    slices_in_tile = 0;
    tiles_in_block = 0;
    next_slot = '0;
    next_qbuf = 1'b0;
    live = '0;
    oa_seen = '0;
    sa_seen = '0;
    failed = '0;
    rst_n = 1'b0;
    job_desc = '0;
    job_start = 1'b0;
    eng_clear = 1'b0;
    deadline_margin = 32'h100;
    err_pending = 1'b0;
    slc_valid = 1'b0;
    slc_ready = 1'b0;
    slc_cmd = '0;
    slc_entry = '0;
    slc_tile_end = 1'b0;
    slc_block_end = 1'b0;
    oa_done = 1'b0;
    oa_done_tag = '0;
    oa_done_fail = 1'b0;
    sa_chk_valid = 1'b0;
    sa_chk_tag = '0;
    sa_chk_fail = 1'b0;
    flt_flush = 1'b0;
    drn_valid = 1'b0;
    drn_ready = 1'b0;
    drn_bank = '0;
    drn_block_last = 1'b0;
    wr_drain_done = 1'b0;
    rec_flip = '0;
    rec_rd_idx = '0;
    expect_bank_release = 1'b0;
    expect_bank = '0;
    retained_slots = '0;
    retained_qbufs = '0;
    for (int s = 0; s < 8; s++) sub_valid[s] = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    after_reset = outputs_now();

    // In-order commit under random report order and error-pending windows
    start_job(128, 4000);
    for (int n = 0; n < 600; n++) begin
      if (can_issue() && chance(60)) issue_slice();
      if (chance(50)) complete_random();
      err_pending = chance(10);
      @(negedge clk);
    end
    err_pending = 1'b0;
    drain_all();
    $display("ordering: %0d commits", commits);
    check_record("after ordering");

    if (SAFETY != 0) begin
      int commits_before;

      // Failing reports never complete a slice; each one starts a rollback
      // that re-issues every uncommitted slice with its stored command
      commits_before = commits;
      for (int n = 0; n < 800; n++) begin
        if (failed != '0 && chance(20)) rollback();
        if (can_issue() && chance(60)) issue_slice();
        if (chance(50)) report_random(8);
        @(negedge clk);
      end
      if (failed != '0) rollback();
      drain_all();
      $display("reports: %0d commits, %0d failing reports, %0d flushes", commits - commits_before,
               failing_reports, flushes);
      if (failing_reports == 0 || flushes == 0) fail("no failing report or flush exercised");
      check_record("after failing reports");

      // Flush with entries in every state: issued only, output reported,
      // checked, complete but held by a pending error, and failed
      commits_before = commits;
      err_pending = 1'b1;
      while (issued.size() < 12 && can_issue()) issue_slice();
      $display("flush in every state: %0d slices", issued.size());
      for (int k = 0; k < issued.size(); k++) begin
        logic [3:0] tag;
        tag = issued[k].tag;
        case (k % 6)
          1: oa_seen[tag] = 1'b1;
          2: sa_seen[tag] = 1'b1;
          3, 4: begin
            oa_seen[tag] = 1'b1;
            sa_seen[tag] = 1'b1;
          end
          5: failed[tag] = 1'b1;
          default: ;
        endcase
        if (oa_seen[tag] || k % 6 == 5) begin
          oa_done = 1'b1;
          oa_done_tag = tag;
          oa_done_fail = k % 6 == 5;
        end
        if (sa_seen[tag]) begin
          sa_chk_valid = 1'b1;
          sa_chk_tag   = tag;
        end
        @(negedge clk);
        oa_done = 1'b0;
        oa_done_fail = 1'b0;
        sa_chk_valid = 1'b0;
      end
      repeat (4) @(negedge clk);
      if (commits != commits_before) fail("commit with an error pending commits_before the flush");
      // Reports that meet the flush no longer count: the first slice has its
      // output report and gets its check in the flush cycle
      oa_done = 1'b1;
      oa_done_tag = issued[2].tag;
      sa_chk_valid = 1'b1;
      sa_chk_tag = issued[1].tag;
      flush_now();
      oa_done = 1'b0;
      sa_chk_valid = 1'b0;
      err_pending = 1'b0;
      repeat (20) @(negedge clk);
      if (commits != commits_before) fail("flushed slice committed commits_before its re-issue");
      if (!cmt_head_valid) fail("head not valid with flushed slices");
      reissue_all();
      drain_all();
      if (commits - commits_before < 6)
        fail($sformatf("only %0d flushed slices committed", commits - commits_before));
      $display("flush in every state: %0d commits after the re-issue", commits - commits_before);
      check_record("after the flush");

      // A re-issued slice gets a fresh deadline, and a miss is reported once
      // without halting commits
      start_job(64, 40);
      budget = LAT_PERIODS * 16 + LAT_FIXED + 40;
      issue_slice();
      while (cycle < issued[0].issued_at + budget - 20) @(negedge clk);
      err_pending = 1'b1;
      @(negedge clk);
      flush_now();
      repeat (30) begin
        @(negedge clk);
        if (cmt_timeout) fail("deadline reported for a flushed slice");
      end
      err_pending = 1'b0;
      reissue_all();
      expected_deadline = issued[0].issued_at + budget;
      wait_timeout(expected_deadline + 20, timeout_at);
      if (timeout_at < 0) fail("no timeout after the re-issue");
      else if (timeout_at < expected_deadline || timeout_at > expected_deadline + 3)
        fail($sformatf("timeout at %0d, fresh deadline %0d", timeout_at, expected_deadline));
      repeat (50) begin
        @(negedge clk);
        if (cmt_timeout) fail("timeout pulse repeated commits_before a flush");
      end
      if (cmt_halted) fail("halted after a timeout with the safety layer");
      $display("fresh deadline: re-issued at %0d, timed out at %0d (deadline %0d)",
               issued[0].issued_at, timeout_at, expected_deadline);
      drain_all();
      if (commits == 0) fail("no commit");
    end

    // Single flips in every word are corrected and reported
    for (int w = 0; w < REC_WORDS; w++) begin
      int bit_index;
      bit_index = int'($urandom_range(CODE_BITS - 1, 0));
      rec_flip = '0;
      rec_flip[w*CODE_BITS+bit_index] = 1'b1;
      @(negedge clk);
      rec_flip = '0;
      @(negedge clk);
      if (!cmt_rec_corrected)
        fail($sformatf("single flip in word %0d bit %0d not reported", w, bit_index));
      @(negedge clk);
      if (cmt_uncorrectable) fail("single flip reported as uncorrectable");
    end
    check_record("after single flips");
    if (cmt_halted) fail("halted after single flips");

    // Drains: bank release one cycle after the answer to a block's last drain
    for (int n = 0; n < 40; n++) begin
      drain_t e;
      bit ready_now;
      e.bank = 2'($urandom_range(2, 0));
      e.block_last = chance(30);
      drn_bank = e.bank;
      drn_block_last = e.block_last;
      drn_valid = 1'b1;
      ready_now = chance(50);
      drn_ready = ready_now;
      @(negedge clk);
      while (!ready_now) begin
        ready_now = chance(50);
        drn_ready = ready_now;
        @(negedge clk);
      end
      drn_valid = 1'b0;
      drn_ready = 1'b0;
      drains_out.push_back(e);
      if (cmt_drains_idle) fail("drains idle with a drain outstanding");
      // A flush leaves drains alone
      if (SAFETY != 0 && chance(20)) flush_now();
      if (chance(40) && drains_out.size() > 0) begin
        drain_t d;
        d = drains_out.pop_front();
        wr_drain_done = 1'b1;
        @(negedge clk);
        wr_drain_done = 1'b0;
        expect_bank_release = d.block_last;
        expect_bank = d.bank;
        @(negedge clk);
        expect_bank_release = 1'b0;
      end
    end
    while (drains_out.size() > 0) begin
      drain_t d;
      d = drains_out.pop_front();
      wr_drain_done = 1'b1;
      @(negedge clk);
      wr_drain_done = 1'b0;
      expect_bank_release = d.block_last;
      expect_bank = d.bank;
      @(negedge clk);
      expect_bank_release = 1'b0;
    end
    @(negedge clk);
    if (!cmt_drains_idle) fail("drains not idle after every answer");
    $display("drains: %0d bank releases", bank_releases);

    // A double flip is uncorrectable and stops commits
    issue_slice();
    rec_flip = '0;
    rec_flip[3*CODE_BITS+5] = 1'b1;
    rec_flip[3*CODE_BITS+40] = 1'b1;
    @(negedge clk);
    rec_flip = '0;
    @(negedge clk);
    if (!cmt_uncorrectable) fail("double flip not reported");
    @(negedge clk);
    if (!cmt_halted) fail("not halted after an uncorrectable record");
    complete_random();
    complete_random();
    repeat (10) @(negedge clk);
    if (issued.size() != 1) fail("commit after an uncorrectable record");

    // A drain left unanswered by an aborted job is dropped at the next start
    drn_bank = 2'd1;
    drn_block_last = 1'b1;
    drn_valid = 1'b1;
    drn_ready = 1'b1;
    @(negedge clk);
    drn_valid = 1'b0;
    drn_ready = 1'b0;
    @(negedge clk);
    if (cmt_drains_idle) fail("drain outstanding, drains idle");

    // Deadline: a slice that never completes times out at issue + latency +
    // margin; without the safety layer that halts commits
    start_job(64, 40);
    if (!cmt_drains_idle) fail("drain of the previous job still outstanding after job start");
    issue_slice();
    expected_deadline = issued[0].issued_at + LAT_PERIODS * 16 + LAT_FIXED + 40;
    wait_timeout(expected_deadline + 20, timeout_at);
    if (timeout_at < 0) fail("no timeout");
    else if (timeout_at < expected_deadline || timeout_at > expected_deadline + 3)
      fail($sformatf("timeout at %0d, deadline %0d", timeout_at, expected_deadline));
    if (SAFETY == 0) begin
      if (!cmt_halted) fail("not halted after the timeout");
      complete_random();
      repeat (10) @(negedge clk);
      if (issued.size() != 1) fail("commit after the timeout");
    end else begin
      if (cmt_halted) fail("halted after the timeout with the safety layer");
      drain_all();
    end
    $display("deadline: issued at %0d, timed out at %0d (deadline %0d)",
             expected_deadline - (LAT_PERIODS * 16 + LAT_FIXED + 40), timeout_at,
             expected_deadline);

    // The next job starts clean, and slices completed in time commit
    start_job(128, 0);
    if (cmt_halted) fail("still halted after job start");
    for (int n = 0; n < 100; n++) begin
      if (can_issue() && chance(50)) issue_slice();
      if (chance(60)) complete_random();
      @(negedge clk);
    end
    drain_all();
    check_record("second job");

    // eng_clear after traffic returns every output to its value after reset
    eng_clear = 1'b1;
    @(negedge clk);
    eng_clear = 1'b0;
    repeat (3) @(negedge clk);
    if (outputs_now() != after_reset)
      fail($sformatf("outputs after eng_clear %h, after reset %h", outputs_now(), after_reset));
    issued.delete();
    next_tag = '0;
    live = '0;
    retained_slots = '0;
    retained_qbufs = '0;
    for (int s = 0; s < 8; s++) sub_valid[s] = 1'b0;
    check_record("after eng_clear");

    // Reset in mid-traffic
    for (int n = 0; n < 8; n++) if (can_issue()) issue_slice();
    rst_n = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (cmt_valid || cmt_bank_release || cmt_timeout) fail("output active in reset");
    rst_n = 1'b1;
    issued.delete();
    next_tag = '0;
    live = '0;
    oa_seen = '0;
    sa_seen = '0;
    failed = '0;
    retained_slots = '0;
    retained_qbufs = '0;
    for (int s = 0; s < 8; s++) sub_valid[s] = 1'b0;
    @(negedge clk);
    start_job(32, 256);
    for (int n = 0; n < 50; n++) begin
      if (can_issue() && chance(50)) issue_slice();
      if (chance(60)) complete_random();
      @(negedge clk);
    end
    drain_all();
    check_record("after reset");

    if (errors == 0) $display("PASS tb_commit_order");
    else $display("FAIL tb_commit_order: %0d errors", errors);
    $finish;
  end

endmodule
