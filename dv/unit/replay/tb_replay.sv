// Replay unit with the commit controller: hold, flush, re-issue and tile
// command re-send, against a sequencer script, random arrays and a fault
// manager model
module tb_replay;

  localparam int HALF_PERIOD = 5;
  localparam int TAGS = 16;
  localparam int SETTLE = 16;
  localparam int GUARD = 20000;

  typedef struct {
    bit is_tile;
    int tile;
    bit tile_end;
  } item_t;

  typedef struct {
    logic [3:0] tag;
    logic [80:0] cmd;
    logic [1:0] entry;
    logic tile_end;
  } slice_t;

  typedef struct {
    logic [3:0] tag;
    longint due;
    int epoch;
  } report_t;

  logic clk;
  logic rst_n;
  logic job_start;
  logic eng_clear;
  logic flt_hold;
  logic flt_flush;
  logic flt_replay;
  logic err_pending;
  logic rp_done;

  // Sequencer side
  logic seq_slc_valid;
  logic seq_slc_ready;
  logic [80:0] seq_slc_cmd;
  logic [1:0] seq_slc_entry;
  logic seq_slc_tile_end;
  logic seq_slc_block_end;
  logic seq_ktile_valid;
  logic seq_ktile_ready;
  logic [1:0] seq_ktile_slot;
  logic seq_ktile_opset;
  logic seq_vtile_valid;
  logic seq_vtile_ready;
  logic [1:0] seq_vtile_slot;
  logic seq_vtile_opset;

  // Array side
  logic slc_valid;
  logic slc_ready;
  logic [80:0] slc_cmd;
  logic [1:0] slc_entry;
  logic slc_tile_end;
  logic slc_block_end;
  logic ktile_valid;
  logic ktile_ready;
  logic [1:0] ktile_slot;
  logic ktile_opset;
  logic vtile_valid;
  logic vtile_ready;
  logic [1:0] vtile_slot;
  logic vtile_opset;

  // Reports and commit
  logic oa_done;
  logic [3:0] oa_done_tag;
  logic sa_chk_valid;
  logic [3:0] sa_chk_tag;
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
  logic [63:0] rec_rd_data;
  logic cmt_head_valid;
  logic [1:0] cmt_head_slot;
  logic cmt_head_qbuf;
  logic cmt_replay_valid;
  logic [80:0] cmt_replay_cmd;
  logic [1:0] cmt_replay_entry;
  logic cmt_replay_tile_end;
  logic cmt_replay_block_end;
  logic [1023:0] job_desc;

  rzf_replay u_replay (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_start           (job_start),
      .eng_clear           (eng_clear),
      .flt_hold            (flt_hold),
      .flt_flush           (flt_flush),
      .flt_replay          (flt_replay),
      .flt_reload          (1'b0),
      .rp_done             (rp_done),
      .seq_slc_valid       (seq_slc_valid),
      .seq_slc_ready       (seq_slc_ready),
      .seq_slc_cmd         (seq_slc_cmd),
      .seq_slc_entry       (seq_slc_entry),
      .seq_slc_tile_end    (seq_slc_tile_end),
      .seq_slc_block_end   (seq_slc_block_end),
      .seq_ktile_valid     (seq_ktile_valid),
      .seq_ktile_ready     (seq_ktile_ready),
      .seq_ktile_slot      (seq_ktile_slot),
      .seq_ktile_opset     (seq_ktile_opset),
      .seq_vtile_valid     (seq_vtile_valid),
      .seq_vtile_ready     (seq_vtile_ready),
      .seq_vtile_slot      (seq_vtile_slot),
      .seq_vtile_opset     (seq_vtile_opset),
      .slc_valid           (slc_valid),
      .slc_ready           (slc_ready),
      .slc_cmd             (slc_cmd),
      .slc_entry           (slc_entry),
      .slc_tile_end        (slc_tile_end),
      .slc_block_end       (slc_block_end),
      .ktile_valid         (ktile_valid),
      .ktile_ready         (ktile_ready),
      .ktile_slot          (ktile_slot),
      .ktile_opset         (ktile_opset),
      .vtile_valid         (vtile_valid),
      .vtile_ready         (vtile_ready),
      .vtile_slot          (vtile_slot),
      .vtile_opset         (vtile_opset),
      .cmt_replay_valid    (cmt_replay_valid),
      .cmt_replay_cmd      (cmt_replay_cmd),
      .cmt_replay_entry    (cmt_replay_entry),
      .cmt_replay_tile_end (cmt_replay_tile_end),
      .cmt_replay_block_end(cmt_replay_block_end)
  );

  rzf_commit u_commit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_start           (job_start),
      .eng_clear           (eng_clear),
      .cfg_deadline_margin (32'h0010_0000),
      .err_pending         (err_pending),
      .slc_valid           (slc_valid),
      .slc_ready           (slc_ready),
      .slc_cmd             (slc_cmd),
      .slc_entry           (slc_entry),
      .slc_tile_end        (slc_tile_end),
      .slc_block_end       (slc_block_end),
      .oa_done             (oa_done),
      .oa_done_tag         (oa_done_tag),
      .oa_done_fail        (1'b0),
      .sa_chk_valid        (sa_chk_valid),
      .sa_chk_tag          (sa_chk_tag),
      .sa_chk_fail         (1'b0),
      .flt_flush           (flt_flush),
      .rld_pulse           (1'b0),
      .drn_valid           (1'b0),
      .drn_ready           (1'b0),
      .drn_bank            (2'd0),
      .drn_block_last      (1'b0),
      .wr_drain_done       (1'b0),
      .rec_flip            ('0),
      .rec_rd_idx          (4'd0),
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
      .HAS_HEAD(1'b1)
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
      .drn_valid       (1'b0),
      .drn_ready       (1'b0),
      .drn_bank        (2'd0),
      .drn_sub         (3'd0),
      .drn_empty       (1'b1),
      .drn_block_last  (1'b0),
      .wr_drain_done   (1'b0),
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
      .oa_done_fail    (1'b0),
      .sa_chk_valid    (sa_chk_valid),
      .sa_chk_tag      (sa_chk_tag),
      .sa_chk_fail     (1'b0),
      .flt_flush       (flt_flush),
      .cmt_head_valid  (cmt_head_valid),
      .cmt_head_slot   (cmt_head_slot),
      .cmt_head_qbuf   (cmt_head_qbuf)
  );

  rzf_replay_chk u_replay_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .eng_clear      (eng_clear),
      .job_start      (job_start),
      .flt_hold       (flt_hold),
      .flt_flush      (flt_flush),
      .flt_replay     (flt_replay),
      .rp_done        (rp_done),
      .seq_slc_valid  (seq_slc_valid),
      .seq_slc_ready  (seq_slc_ready),
      .seq_ktile_valid(seq_ktile_valid),
      .seq_ktile_ready(seq_ktile_ready),
      .seq_vtile_valid(seq_vtile_valid),
      .seq_vtile_ready(seq_vtile_ready),
      .slc_valid      (slc_valid),
      .slc_ready      (slc_ready),
      .slc_cmd        (slc_cmd),
      .slc_entry      (slc_entry),
      .slc_tile_end   (slc_tile_end),
      .slc_block_end  (slc_block_end),
      .ktile_valid    (ktile_valid),
      .ktile_ready    (ktile_ready),
      .ktile_slot     (ktile_slot),
      .ktile_opset    (ktile_opset),
      .vtile_valid    (vtile_valid),
      .vtile_ready    (vtile_ready),
      .vtile_slot     (vtile_slot),
      .vtile_opset    (vtile_opset),
      .cmt_valid      (cmt_valid),
      .cmt_tag        (cmt_tag)
  );

  int errors;
  longint cycle;

  // Sequencer script and its progress
  item_t script[$];
  int script_pos;
  int item_limit;
  logic [3:0] next_tag;
  int seq_issued;
  slice_t seq_slices[$];
  int seq_tiles_k[$];
  int seq_tiles_v[$];

  // Array side: uncommitted slices, streams outside replays, replay streams
  slice_t uncommitted[$];
  slice_t pass_slices[$];
  int pass_tiles_k[$];
  int pass_tiles_v[$];
  logic [80:0] rp_slices[$];
  int rp_tiles_k[$];
  int rp_tiles_v[$];
  bit recording;
  int commits;

  // Last two tile commands each array accepted from the sequencer
  int k_hist[$];
  int v_hist[$];

  // Array readiness and reports
  int ready_pct;
  bit kt_block;
  bit vt_block;
  bit slc_block;
  bit ready_override;
  bit reports_on;
  int flush_epoch;
  report_t oa_pending[$];
  report_t sa_pending[$];

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR [%0d] %s", cycle, what);
  endtask

  function automatic bit chance(int pct);
    return int'($urandom_range(99, 0)) < pct;
  endfunction

  // Tile t uses slot t mod 4 and operand set t mod 2
  function automatic int tile_code(int tile);
    return ((tile % 4) << 1) | (tile % 2);
  endfunction

  task automatic wait_script(int position);
    int guard;
    guard = 0;
    while (script_pos < position && guard < GUARD) begin
      @(negedge clk);
      guard++;
    end
    if (script_pos < position)
      fail($sformatf("script stuck at item %0d of %0d", script_pos, position));
  endtask

  function automatic int slice_code(logic [80:0] cmd);
    return int'({cmd[11:10], cmd[12]});
  endfunction

  function automatic logic [80:0] make_cmd(logic [3:0] tag, int tile, int index);
    logic [80:0] cmd;
    cmd = '0;
    cmd[3:0] = tag;
    cmd[6:4] = 3'(index % 8);
    cmd[7] = 1'b1;
    cmd[11:10] = 2'(tile % 4);
    cmd[12] = 1'(tile % 2);
    cmd[16:15] = 2'(index % 3);
    cmd[48:17] = 32'(tile * 16);
    cmd[80:49] = $urandom();
    return cmd;
  endfunction

  function automatic int pos_slice(int tile, int index);
    int n;
    n = 0;
    foreach (script[k]) begin
      if (!script[k].is_tile && script[k].tile == tile) begin
        if (n == index) return k;
        n++;
      end
    end
    $fatal(1, "no slice %0d of tile %0d in the script", index, tile);
    return -1;
  endfunction

  function automatic int pos_tile(int tile);
    foreach (script[k]) if (script[k].is_tile && script[k].tile == tile) return k;
    $fatal(1, "no tile command %0d in the script", tile);
    return -1;
  endfunction

  // The sequencer's order: the tile command of t+1 follows the first slice of t
  task automatic add_tiles(int first, int count, int slices);
    if (first == 0) script.push_back('{is_tile: 1'b1, tile: 0, tile_end: 1'b0});
    for (int t = first; t < first + count; t++) begin
      for (int n = 0; n < slices; n++) begin
        script.push_back('{is_tile: 1'b0, tile: t, tile_end: n == slices - 1});
        if (n == 0) script.push_back('{is_tile: 1'b1, tile: t + 1, tile_end: 1'b0});
      end
    end
  endtask

  // Sequencer model: one script item at a time, each held until accepted
  task automatic seq_tile(int tile);
    fork
      begin
        seq_ktile_slot  = 2'(tile % 4);
        seq_ktile_opset = 1'(tile % 2);
        seq_ktile_valid = 1'b1;
        do @(posedge clk); while (!seq_ktile_ready);
        @(negedge clk);
        seq_ktile_valid = 1'b0;
      end
      begin
        seq_vtile_slot  = 2'(tile % 4);
        seq_vtile_opset = 1'(tile % 2);
        seq_vtile_valid = 1'b1;
        do @(posedge clk); while (!seq_vtile_ready);
        @(negedge clk);
        seq_vtile_valid = 1'b0;
      end
    join
  endtask

  task automatic seq_slice(int tile, bit tile_end);
    slice_t e;
    e.tag = next_tag;
    e.cmd = make_cmd(next_tag, tile, seq_issued);
    e.entry = 2'(tile % 4);
    e.tile_end = tile_end;
    seq_slc_cmd = e.cmd;
    seq_slc_entry = e.entry;
    seq_slc_tile_end = e.tile_end;
    seq_slc_block_end = 1'b0;
    seq_slc_valid = 1'b1;
    do @(posedge clk); while (!seq_slc_ready);
    @(negedge clk);
    seq_slc_valid = 1'b0;
    seq_slices.push_back(e);
    next_tag = next_tag + 1'b1;
    seq_issued++;
  endtask

  initial begin
    seq_slc_valid = 1'b0;
    seq_ktile_valid = 1'b0;
    seq_vtile_valid = 1'b0;
    seq_slc_cmd = '0;
    seq_slc_entry = '0;
    seq_slc_tile_end = 1'b0;
    seq_slc_block_end = 1'b0;
    seq_ktile_slot = '0;
    seq_ktile_opset = 1'b0;
    seq_vtile_slot = '0;
    seq_vtile_opset = 1'b0;
    forever begin
      @(negedge clk);
      if (rst_n && script_pos < script.size() && script_pos < item_limit) begin
        item_t it;
        it = script[script_pos];
        if (it.is_tile) begin
          seq_tile(it.tile);
          script_pos++;
        end else if (seq_slices.size() - commits < TAGS) begin
          seq_slice(it.tile, it.tile_end);
          script_pos++;
        end
      end
    end
  end

  // Arrays: random ready, and blocks to keep a command waiting
  always @(negedge clk) begin
    if (!ready_override) slc_ready <= chance(ready_pct) && !slc_block;
    ktile_ready <= chance(ready_pct) && !kt_block;
    vtile_ready <= chance(ready_pct) && !vt_block;
  end

  // Reports some cycles after a slice enters the arrays; a flush drops them
  always @(negedge clk) begin
    oa_done <= 1'b0;
    sa_chk_valid <= 1'b0;
    while (oa_pending.size() > 0 && oa_pending[0].epoch != flush_epoch)
    void'(oa_pending.pop_front());
    while (sa_pending.size() > 0 && sa_pending[0].epoch != flush_epoch)
    void'(sa_pending.pop_front());
    if (reports_on && !flt_flush) begin
      if (oa_pending.size() > 0 && oa_pending[0].due <= cycle && chance(70)) begin
        report_t r;
        r = oa_pending.pop_front();
        oa_done <= 1'b1;
        oa_done_tag <= r.tag;
      end
      if (sa_pending.size() > 0 && sa_pending[0].due <= cycle && chance(70)) begin
        report_t r;
        r = sa_pending.pop_front();
        sa_chk_valid <= 1'b1;
        sa_chk_tag   <= r.tag;
      end
    end
  end

  // Monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (seq_ktile_valid && seq_ktile_ready) begin
        seq_tiles_k.push_back(int'({seq_ktile_slot, seq_ktile_opset}));
        k_hist.push_back(int'({seq_ktile_slot, seq_ktile_opset}));
        if (k_hist.size() > 2) void'(k_hist.pop_front());
      end
      if (seq_vtile_valid && seq_vtile_ready) begin
        seq_tiles_v.push_back(int'({seq_vtile_slot, seq_vtile_opset}));
        v_hist.push_back(int'({seq_vtile_slot, seq_vtile_opset}));
        if (v_hist.size() > 2) void'(v_hist.pop_front());
      end
      if (slc_valid && slc_ready) begin
        slice_t e;
        e.tag = slc_cmd[3:0];
        e.cmd = slc_cmd;
        e.entry = slc_entry;
        e.tile_end = slc_tile_end;
        if (recording) rp_slices.push_back(slc_cmd);
        else begin
          pass_slices.push_back(e);
          uncommitted.push_back(e);
        end
        oa_pending.push_back('{tag: e.tag, due: cycle + longint'($urandom_range(30, 3)),
                             epoch: flush_epoch});
        sa_pending.push_back('{tag: e.tag, due: cycle + longint'($urandom_range(30, 3)),
                             epoch: flush_epoch});
      end
      if (ktile_valid && ktile_ready) begin
        if (recording) rp_tiles_k.push_back(int'({ktile_slot, ktile_opset}));
        else pass_tiles_k.push_back(int'({ktile_slot, ktile_opset}));
      end
      if (vtile_valid && vtile_ready) begin
        if (recording) rp_tiles_v.push_back(int'({vtile_slot, vtile_opset}));
        else pass_tiles_v.push_back(int'({vtile_slot, vtile_opset}));
      end
      if (cmt_valid) begin
        commits++;
        if (uncommitted.size() == 0)
          fail($sformatf("commit of tag %0d with nothing uncommitted", cmt_tag));
        else begin
          if (cmt_tag != uncommitted[0].tag)
            fail($sformatf("commit of tag %0d, expected %0d", cmt_tag, uncommitted[0].tag));
          void'(uncommitted.pop_front());
        end
      end
    end
  end

  // Expected re-send of one array's remembered tile commands after the slices
  function automatic void expect_tiles(int hist[$], bit any, int last, ref int list[$]);
    int newer;
    int older;
    newer = hist.size() > 0 ? hist[hist.size()-1] : -1;
    older = hist.size() > 1 ? hist[hist.size()-2] : -1;
    if (any && newer >= 0 && last == newer) return;
    if (any && older >= 0 && last == older) begin
      list.push_back(newer);
      return;
    end
    if (older >= 0) list.push_back(older);
    if (newer >= 0) list.push_back(newer);
  endfunction

  function automatic string show(int list[$]);
    string text;
    text = "";
    foreach (list[k]) text = {text, $sformatf(" %0d/%0d", list[k] >> 1, list[k] & 1)};
    return text;
  endfunction

  task automatic wait_cycles_for(string what, ref bit flag);
    int guard;
    guard = 0;
    while (!flag && guard < GUARD) begin
      @(negedge clk);
      guard++;
    end
    if (!flag) fail({"timed out waiting for ", what});
  endtask

  task automatic run_to(int limit);
    int guard;
    item_limit = limit;
    guard = 0;
    while (script_pos < limit && guard < GUARD) begin
      @(negedge clk);
      guard++;
    end
    if (script_pos < limit) fail($sformatf("script stuck at item %0d of %0d", script_pos, limit));
    repeat (2) @(negedge clk);
  endtask

  task automatic quiesce();
    int guard;
    guard = 0;
    while (uncommitted.size() > 0 && guard < GUARD) begin
      @(negedge clk);
      guard++;
    end
    if (uncommitted.size() > 0) fail($sformatf("%0d slices never committed", uncommitted.size()));
  endtask

  // Fault manager model. The replay is checked against the uncommitted
  // slices and the tile commands remembered at the flush; with a second error
  // the replay is flushed again after that many re-issued slices.
  task automatic rollback(string name, int second_after, int expect_slices,
                          bit take_in_hold = 1'b0);
    logic [80:0] want_slices[$];
    int want_k[$];
    int want_v[$];
    bit any;
    int last;
    int guard;
    bit done_seen;
    int rounds;
    rounds = second_after >= 0 ? 2 : 1;
    if (take_in_hold) begin
      // The score array takes the waiting slice in the first hold cycle
      ready_override = 1'b1;
      @(negedge clk);
      slc_ready = 1'b1;
    end else begin
      @(negedge clk);
    end
    flt_hold = 1'b1;
    err_pending = 1'b1;
    for (int round = 0; round < rounds; round++) begin
      @(negedge clk);
      flt_flush = 1'b1;
      flush_epoch++;
      if (take_in_hold) begin
        slc_ready = 1'b0;
        ready_override = 1'b0;
      end
      @(negedge clk);
      flt_flush = 1'b0;
      kt_block  = 1'b0;
      vt_block  = 1'b0;
      slc_block = 1'b0;
      repeat (SETTLE) @(negedge clk);

      // Expected streams from the model
      want_slices.delete();
      want_k.delete();
      want_v.delete();
      any  = 1'b0;
      last = -1;
      foreach (uncommitted[k]) begin
        int code;
        code = slice_code(uncommitted[k].cmd);
        want_slices.push_back(uncommitted[k].cmd);
        if (!any || code != last) begin
          want_k.push_back(code);
          want_v.push_back(code);
        end
        any  = 1'b1;
        last = code;
      end
      expect_tiles(k_hist, any, last, want_k);
      expect_tiles(v_hist, any, last, want_v);
      if (round == 0 && want_slices.size() != expect_slices)
        fail($sformatf(
             "%s: %0d uncommitted slices at the flush, scenario wants %0d",
             name,
             want_slices.size(),
             expect_slices
             ));

      rp_slices.delete();
      rp_tiles_k.delete();
      rp_tiles_v.delete();
      recording   = 1'b1;
      flt_replay  = 1'b1;
      err_pending = 1'b0;
      @(negedge clk);
      flt_replay = 1'b0;
      guard = 0;
      done_seen = 1'b0;
      while (guard < GUARD) begin
        if (rp_done) done_seen = 1'b1;
        if (done_seen) break;
        if (round == 0 && rounds == 2 && rp_slices.size() >= second_after) break;
        @(negedge clk);
        guard++;
      end
      if (round == 0 && rounds == 2) begin
        if (done_seen) fail($sformatf("%s: replay ended before the second error", name));
        // Second error in the middle of the replay
        err_pending = 1'b1;
        recording   = 1'b0;
        $display("%s: second error after %0d re-issued slices", name, rp_slices.size());
        // Slices re-issued before the second flush are uncommitted again
        continue;
      end
      if (!done_seen) fail($sformatf("%s: no rp_done", name));
      recording = 1'b0;
      if (rp_slices != want_slices)
        fail($sformatf(
             "%s: %0d slices re-issued, expected %0d or different commands",
             name,
             rp_slices.size(),
             want_slices.size()
             ));
      if (rp_tiles_k != want_k)
        fail($sformatf("%s: ktile%s, expected%s", name, show(rp_tiles_k), show(want_k)));
      if (rp_tiles_v != want_v)
        fail($sformatf("%s: vtile%s, expected%s", name, show(rp_tiles_v), show(want_v)));
      $display("%s: %0d slices, ktile%s, vtile%s", name, rp_slices.size(), show(rp_tiles_k), show(
               rp_tiles_v));
    end
    @(negedge clk);
    flt_hold = 1'b0;
  endtask

  initial begin
    int unsigned seed;
    int mark;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    commits = 0;
    script_pos = 0;
    item_limit = 0;
    next_tag = '0;
    seq_issued = 0;
    recording = 1'b0;
    ready_pct = 70;
    ready_override = 1'b0;
    kt_block = 1'b0;
    vt_block = 1'b0;
    slc_block = 1'b0;
    reports_on = 1'b1;
    flush_epoch = 0;
    rst_n = 1'b0;
    job_start = 1'b0;
    eng_clear = 1'b0;
    flt_hold = 1'b0;
    flt_flush = 1'b0;
    flt_replay = 1'b0;
    err_pending = 1'b0;
    oa_done_tag = '0;
    sa_chk_tag = '0;
    job_desc = '0;
    job_desc[7:0] = 8'd64;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;

    // Tiles 0 to 4 with 4 slices each, 5 and 6 with 8, then 7
    add_tiles(0, 5, 4);
    add_tiles(5, 2, 8);
    add_tiles(7, 1, 4);
    // Tile commands of 9 ahead of any slice of 8, which the re-send rule
    // still has to cover, then the sequencer's order again
    script.push_back('{is_tile: 1'b1, tile: 9, tile_end: 1'b0});
    for (int n = 0; n < 3; n++) script.push_back('{is_tile: 1'b0, tile: 8, tile_end: n == 2});
    for (int n = 0; n < 3; n++) begin
      script.push_back('{is_tile: 1'b0, tile: 9, tile_end: n == 2});
      if (n == 0) script.push_back('{is_tile: 1'b1, tile: 10, tile_end: 1'b0});
    end
    for (int n = 0; n < 3; n++) script.push_back('{is_tile: 1'b0, tile: 10, tile_end: n == 2});

    // No uncommitted slice: both remembered tile commands go again. The
    // sequencer's next slice is offered to the array when the hold starts
    // and waits through the whole rollback.
    run_to(pos_tile(2) + 1);
    quiesce();
    slc_block  = 1'b1;
    item_limit = pos_slice(1, 1) + 1;
    repeat (10) @(negedge clk);
    if (!slc_valid) fail("sequencer slice not on offer before the hold");
    rollback("none uncommitted", -1, 0);
    wait_script(pos_slice(1, 1) + 1);
    quiesce();

    // One slice of the older remembered tile: the newer one goes again
    reports_on = 1'b0;
    run_to(pos_slice(1, 2) + 1);
    rollback("one uncommitted, older tile", -1, 1);
    reports_on = 1'b1;
    quiesce();

    // A slice of the newer remembered tile with the next tile command held
    // back by the arrays across the rollback: nothing goes again
    run_to(pos_slice(2, 0));
    quiesce();
    reports_on = 1'b0;
    kt_block   = 1'b1;
    vt_block   = 1'b1;
    item_limit = pos_slice(2, 1) + 1;
    wait_script(pos_tile(3));
    repeat (10) @(negedge clk);
    rollback("newer tile, next tile command held", -1, 1);
    reports_on = 1'b1;
    wait_script(pos_slice(2, 1) + 1);
    quiesce();

    // The score array took the next tile command, the output array not yet
    run_to(pos_slice(3, 0));
    quiesce();
    reports_on = 1'b0;
    vt_block   = 1'b1;
    item_limit = pos_slice(3, 1) + 1;
    wait_script(pos_tile(4));
    repeat (20) @(negedge clk);
    rollback("ktile ahead of vtile", -1, 1);
    reports_on = 1'b1;
    wait_script(pos_slice(3, 1) + 1);
    quiesce();

    // Sixteen uncommitted slices across two tiles, then again with a second
    // error after five re-issued slices
    run_to(pos_slice(5, 0));
    quiesce();
    reports_on = 1'b0;
    run_to(pos_slice(6, 7) + 1);
    rollback("sixteen uncommitted", -1, 16);
    rollback("sixteen uncommitted, second error", 5, 16);
    reports_on = 1'b1;
    quiesce();

    // The last re-issued tile comes before both remembered ones: both go again
    run_to(pos_slice(7, 3));
    quiesce();
    reports_on = 1'b0;
    run_to(pos_tile(9) + 1);
    rollback("tile before both remembered", -1, 1);
    reports_on = 1'b1;
    quiesce();

    // A slice on offer when the hold rises is taken in that cycle, so it
    // counts as issued and goes out again in the replay
    slc_block  = 1'b1;
    reports_on = 1'b0;
    item_limit = pos_slice(8, 0) + 1;
    repeat (10) @(negedge clk);
    if (!slc_valid) fail("sequencer slice not on offer before the hold");
    mark = pass_slices.size();
    rollback("taken in the hold cycle", -1, 1, 1'b1);
    if (pass_slices.size() != mark + 1) fail("slice not taken in the hold cycle");
    reports_on = 1'b1;
    quiesce();

    // Random readiness with reports on to the end of the script
    ready_pct = 40;
    run_to(script.size());
    quiesce();

    // Outside the replays the arrays saw exactly the sequencer's commands
    if (pass_slices.size() != seq_slices.size())
      fail($sformatf("%0d slices passed through, %0d issued", pass_slices.size(), seq_slices.size()
           ));
    else
      foreach (seq_slices[k])
      if (pass_slices[k].cmd != seq_slices[k].cmd || pass_slices[k].entry != seq_slices[k].entry ||
            pass_slices[k].tile_end != seq_slices[k].tile_end)
        fail($sformatf("slice %0d passed through changed", k));
    if (pass_tiles_k != seq_tiles_k) fail("ktile commands passed through changed");
    if (pass_tiles_v != seq_tiles_v) fail("vtile commands passed through changed");
    if (commits != seq_slices.size())
      fail($sformatf("%0d commits for %0d slices", commits, seq_slices.size()));
    $display("%0d slices committed, %0d tile commands", commits, seq_tiles_k.size());

    if (errors == 0) $display("PASS tb_replay");
    else $display("FAIL tb_replay: %0d errors", errors);
    $finish;
  end

endmodule
