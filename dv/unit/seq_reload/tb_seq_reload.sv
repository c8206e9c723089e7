// Sequencer pair reload: each job runs once without a fault and once with a
// mismatch that the bench's fault-manager stand-in recovers by a reload, or
// by a restart where the record cannot back one. The compared commits, the
// compared bank releases and the drain commands of the two runs must be the
// same lists, and the recovered run must finish.
module tb_seq_reload;

  localparam int CMD_W = 81;
  localparam int HALF_PERIOD = 5;
  localparam longint JOB_TIMEOUT = 400_000;
  localparam int SETTLE = 16;
  localparam logic [1:0] KIND_Q = 2'd0;

  // Fault to place in a job
  typedef enum {
    F_NONE,
    F_SHADOW,         // flip of the shadow's job_start at a cycle offset
    F_CMP,            // comparator flip at a cycle offset
    F_AT_COMMIT,      // shadow flip in the cycle after a compared commit
    F_IN_DRAIN,       // shadow flip while a drain is being written
    F_IN_FILL,        // shadow flip while a fill is outstanding
    F_DROP_HEAD,      // shadow flip, reload abandoning the oldest uncommitted slot
    F_FILL_FLIP,      // flip of bit 0 of a compared fill waiting in its release queue
    F_DRAIN_FLIP,     // the same in the drain release queue
    F_DRAIN_LEFT,     // shadow flip in the cycle after a drain leaves the pair
    F_DRAIN_DROPPED,  // comparator flip after a drain handed over at once
    F_DRAIN_WAITING,  // comparator flip while a drain waits for a full queue
    F_REC_DOUBLE      // double error in the reload record, then a shadow flip
  } fault_t;

  typedef struct {
    string name;
    longint d;
    longint g;
    bit causal;
    longint kv_heads;
    longint len_q;
    longint len_k;
    longint offset;
    fault_t fault;
    longint at;
  } job_t;

  typedef struct {
    logic [3:0] tag;
    longint due;
  } pending_slice_t;

  typedef struct {
    logic [1:0] kind;
    logic [1:0] buffer;
    logic [3:0] epoch;
    longint due;
  } pending_fill_t;

  // DUT signals
  logic clk;
  logic rst_n;
  logic [1023:0] job_desc;
  logic job_active;
  logic job_start;
  logic job_abort;
  logic eng_clear;
  logic seq_done;
  logic seq_idle;
  logic fill_valid;
  logic fill_ready;
  logic [1:0] fill_kind;
  logic [1:0] fill_buf;
  logic [15:0] fill_kv_head;
  logic [31:0] fill_block;
  logic [27:0] fill_tile;
  logic [3:0] fill_epoch;
  logic fill_done;
  logic [1:0] fill_done_kind;
  logic [1:0] fill_done_buf;
  logic [3:0] fill_done_epoch;
  logic [7:0] buf_epoch_q;
  logic [15:0] buf_epoch_kv;
  logic seq_refetch_done;
  logic seq_slc_valid;
  logic seq_slc_ready;
  logic [CMD_W-1:0] slc_cmd;
  logic [1:0] slc_entry;
  logic slc_tile_end;
  logic slc_block_end;
  logic arr_slc_valid;
  logic arr_slc_ready;
  logic ktile_valid;
  logic ktile_ready;
  logic [1:0] ktile_slot;
  logic ktile_opset;
  logic vtile_valid;
  logic vtile_ready;
  logic [1:0] vtile_slot;
  logic vtile_opset;
  logic drn_valid;
  logic drn_ready;
  logic [1:0] drn_bank;
  logic [2:0] drn_sub;
  logic [15:0] drn_head;
  logic [31:0] drn_row_pos;
  logic [4:0] drn_rows;
  logic drn_empty;
  logic drn_block_last;
  logic oa_done;
  logic [3:0] oa_done_tag;
  logic wr_drain_done;
  logic cmt_cmp_valid;
  logic [2:0] cmt_cmp_sub;
  logic cmt_cmp_last;
  logic [1:0] cmt_cmp_wrbank;
  logic cmt_cmp_slot_release;
  logic cmt_cmp_bank_release;
  logic [1:0] cmt_cmp_bank;
  logic cmt_drains_idle;
  logic seq_drains_idle;
  logic cmt_uncorrectable;
  logic ls_mismatch;
  logic ls_inject_cmp;
  logic ls_inject_shadow;
  logic flt_flush;
  logic flt_reload;
  logic flt_reload_drop_head;
  logic hold;
  logic fill_hold;
  logic seq_rld_ok;
  logic seq_fill_idle;

  // Outputs the bench does not look at
  /* verilator lint_off UNUSEDSIGNAL */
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
  logic cmt_halted;
  logic cmt_timeout;
  logic cmt_rec_corrected;
  logic cmt_head_valid;
  logic [1:0] cmt_head_slot;
  logic cmt_head_qbuf;
  logic cmt_replay_valid;
  logic [CMD_W-1:0] cmt_replay_cmd;
  logic [1:0] cmt_replay_entry;
  logic cmt_replay_tile_end;
  logic cmt_replay_block_end;
  logic seq_stall_kv;
  logic seq_stall_q;
  logic seq_stall_bank;
  /* verilator lint_on UNUSEDSIGNAL */

  // The bench has no replay unit: the arrays take nothing while the hold is up
  assign arr_slc_valid = seq_slc_valid && !hold;
  assign seq_slc_ready = arr_slc_ready && !hold;

  rzf_seq_pair #(
      .RZF_HAS_SAFETY(1)
  ) u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_active          (job_active),
      .job_start           (job_start),
      .job_abort           (job_abort),
      .eng_clear           (eng_clear),
      .seq_done            (seq_done),
      .seq_idle            (seq_idle),
      .fill_valid          (fill_valid),
      .fill_ready          (fill_ready),
      .fill_kind           (fill_kind),
      .fill_buf            (fill_buf),
      .fill_kv_head        (fill_kv_head),
      .fill_block          (fill_block),
      .fill_tile           (fill_tile),
      .fill_epoch          (fill_epoch),
      .fill_done           (fill_done),
      .fill_done_kind      (fill_done_kind),
      .fill_done_buf       (fill_done_buf),
      .fill_done_epoch     (fill_done_epoch),
      .fill_done_nonfinite ('0),
      .flt_refetch         (1'b0),
      .flt_refetch_kind    (1'b0),
      .flt_refetch_buf     (2'd0),
      .seq_refetch_done    (seq_refetch_done),
      .buf_epoch_q         (buf_epoch_q),
      .buf_epoch_kv        (buf_epoch_kv),
      .seq_slc_valid       (seq_slc_valid),
      .seq_slc_ready       (seq_slc_ready),
      .seq_slc_cmd         (slc_cmd),
      .seq_slc_entry       (slc_entry),
      .seq_slc_tile_end    (slc_tile_end),
      .seq_slc_block_end   (slc_block_end),
      .seq_ktile_valid     (ktile_valid),
      .seq_ktile_ready     (ktile_ready && !hold),
      .seq_ktile_slot      (ktile_slot),
      .seq_ktile_opset     (ktile_opset),
      .seq_vtile_valid     (vtile_valid),
      .seq_vtile_ready     (vtile_ready && !hold),
      .seq_vtile_slot      (vtile_slot),
      .seq_vtile_opset     (vtile_opset),
      .drn_valid           (drn_valid),
      .drn_ready           (drn_ready),
      .drn_bank            (drn_bank),
      .drn_sub             (drn_sub),
      .drn_head            (drn_head),
      .drn_row_pos         (drn_row_pos),
      .drn_rows            (drn_rows),
      .drn_empty           (drn_empty),
      .drn_block_last      (drn_block_last),
      .seq_stall_kv        (seq_stall_kv),
      .seq_stall_q         (seq_stall_q),
      .seq_stall_bank      (seq_stall_bank),
      .cfg_deadline_margin (32'h0001_0000),
      .err_pending         (hold),
      .slc_valid           (arr_slc_valid),
      .slc_ready           (seq_slc_ready),
      .slc_cmd             (slc_cmd),
      .slc_entry           (slc_entry),
      .slc_tile_end        (slc_tile_end),
      .slc_block_end       (slc_block_end),
      .oa_done             (oa_done),
      .oa_done_tag         (oa_done_tag),
      .oa_done_fail        (1'b0),
      .sa_chk_valid        (oa_done),
      .sa_chk_tag          (oa_done_tag),
      .sa_chk_fail         (1'b0),
      .flt_flush           (flt_flush),
      .wr_drain_done       (wr_drain_done),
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
      .cmt_cmp_valid       (cmt_cmp_valid),
      .cmt_cmp_sub         (cmt_cmp_sub),
      .cmt_cmp_last        (cmt_cmp_last),
      .cmt_cmp_wrbank      (cmt_cmp_wrbank),
      .cmt_cmp_slot_release(cmt_cmp_slot_release),
      .cmt_cmp_bank_release(cmt_cmp_bank_release),
      .cmt_cmp_bank        (cmt_cmp_bank),
      .cmt_drain_room      (cmt_drain_room),
      .cmt_drains_idle     (cmt_drains_idle),
      .seq_drains_idle     (seq_drains_idle),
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
      .cmt_replay_block_end(cmt_replay_block_end),
      .ls_mismatch         (ls_mismatch),
      .ls_selftest         (1'b0),
      .ls_inject_cmp       (ls_inject_cmp),
      .ls_inject_shadow    (ls_inject_shadow),
      .flt_reload          (flt_reload),
      .flt_reload_drop_head(flt_reload_drop_head),
      .flt_reload_drop_q   (2'b00),
      .flt_reload_drop_kv  (4'b0000),
      .flt_fill_hold       (fill_hold),
      .seq_rld_ok          (seq_rld_ok),
      .seq_fill_idle       (seq_fill_idle)
  );

  rzf_seq_chk u_seq_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_clear       (eng_clear),
      .job_start       (job_start),
      .job_abort       (job_abort),
      .seq_done        (seq_done),
      .seq_idle        (seq_idle),
      .fill_valid      (fill_valid),
      .fill_ready      (fill_ready),
      .fill_kind       (fill_kind),
      .fill_buf        (fill_buf),
      .fill_kv_head    (fill_kv_head),
      .fill_block      (fill_block),
      .fill_tile       (fill_tile),
      .fill_epoch      (fill_epoch),
      .fill_done       (fill_done),
      .fill_done_kind  (fill_done_kind),
      .fill_done_buf   (fill_done_buf),
      .fill_done_epoch (fill_done_epoch),
      .buf_epoch_q     (buf_epoch_q),
      .buf_epoch_kv    (buf_epoch_kv),
      .slc_valid       (seq_slc_valid),
      .slc_ready       (seq_slc_ready),
      .slc_cmd         (slc_cmd),
      .slc_entry       (slc_entry),
      .slc_tile_end    (slc_tile_end),
      .slc_block_end   (slc_block_end),
      .ktile_valid     (ktile_valid),
      .ktile_ready     (ktile_ready && !hold),
      .ktile_slot      (ktile_slot),
      .ktile_opset     (ktile_opset),
      .vtile_valid     (vtile_valid),
      .vtile_ready     (vtile_ready && !hold),
      .vtile_slot      (vtile_slot),
      .vtile_opset     (vtile_opset),
      .drn_valid       (drn_valid),
      .drn_ready       (drn_ready),
      .drn_bank        (drn_bank),
      .drn_sub         (drn_sub),
      .drn_head        (drn_head),
      .drn_row_pos     (drn_row_pos),
      .drn_rows        (drn_rows),
      .drn_empty       (drn_empty),
      .drn_block_last  (drn_block_last),
      .cmt_valid       (cmt_valid),
      .cmt_sub         (cmt_sub),
      .cmt_slot_release(cmt_slot_release),
      .cmt_slot        (cmt_slot),
      .cmt_q_release   (cmt_q_release),
      .cmt_qbuf        (cmt_qbuf),
      .cmt_drain_room  (cmt_drain_room),
      .rld_pulse       (flt_reload),
      .rld_slot_full   (u_dut.u_main_seq.rld_slot_full),
      .rld_q_full      (u_dut.u_main_seq.rld_q_full),
      .fill_drop       (u_dut.fill_rel_error),
      .drn_drop        (u_dut.drn_rel_error)
  );

  // Bench state
  job_t job;
  int errors;
  longint cycle;
  pending_slice_t slices_out[$];
  pending_fill_t fills_out[$];
  longint drains_out[$];
  logic [7:0] run_commits[$];
  logic [1:0] run_releases[$];
  logic [55:0] run_drains[$];
  logic [7:0] ref_commits[$];
  logic [1:0] ref_releases[$];
  logic [55:0] ref_drains[$];
  longint drain_busy_since;
  longint fill_busy_since;
  longint last_cmp_commit;
  bit armed;
  bit injected;
  longint inject_cycle;
  longint recover_end;
  int reloads;
  int restarts;
  int uncorrectable_pulses;
  bit rec_flipped;
  int late_mismatches;
  bit in_recovery;
  longint reload_cycle;
  longint first_command;

  initial begin
    clk = 1'b0;
    forever #HALF_PERIOD clk = ~clk;
  end

  function automatic longint rand_range(longint low, longint high);
    return (high <= low) ? low : low + longint'($urandom_range(32'(high - low), 0));
  endfunction

  function automatic bit chance(longint pct);
    return longint'($urandom_range(99, 0)) < pct;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR [%0d] %s: %s", cycle, job.name, what);
  endtask

  function automatic logic [1023:0] make_desc();
    logic [1023:0] desc;
    desc = '0;
    desc[7:0] = 8'(job.d);
    desc[11:8] = 4'(job.g);
    desc[16] = job.causal;
    desc[32+:16] = 16'(job.kv_heads);
    desc[64+:32] = 32'(job.len_q);
    desc[96+:32] = 32'(job.len_k);
    desc[128+:32] = 32'(job.offset);
    return desc;
  endfunction

  // Stand-ins for the arrays, the read DMA and the normalizer with the write
  // DMA, and the lists the two runs are compared on
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      fill_ready <= 1'b0;
      fill_done <= 1'b0;
      arr_slc_ready <= 1'b0;
      ktile_ready <= 1'b0;
      vtile_ready <= 1'b0;
      drn_ready <= 1'b0;
      oa_done <= 1'b0;
      wr_drain_done <= 1'b0;
    end else begin
      // Arrays: a slice completes and passes its checks after 60 to 120
      // cycles; the flush drops every slice they hold
      arr_slc_ready <= chance(80);
      ktile_ready   <= chance(70);
      vtile_ready   <= chance(70);
      if (flt_flush) slices_out.delete();
      if (arr_slc_valid && seq_slc_ready)
        slices_out.push_back('{slc_cmd[3:0], cycle + rand_range(60, 120)});
      oa_done <= 1'b0;
      if (slices_out.size() > 0 && slices_out[0].due <= cycle && !flt_flush) begin
        oa_done <= 1'b1;
        oa_done_tag <= slices_out[0].tag;
        void'(slices_out.pop_front());
      end

      // Read DMA: answers in any order after 20 to 200 cycles
      fill_ready <= chance(60);
      if (fill_valid && fill_ready) begin
        fills_out.push_back('{fill_kind, fill_buf, fill_epoch, cycle + rand_range(20, 200)});
      end
      fill_done <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (fills_out[k]) if (pick < 0 && fills_out[k].due <= cycle) pick = k;
        if (pick >= 0) begin
          fill_done <= 1'b1;
          fill_done_kind <= fills_out[pick].kind;
          fill_done_buf <= fills_out[pick].buffer;
          fill_done_epoch <= fills_out[pick].epoch;
          fills_out.delete(pick);
        end
      end

      // Normalizer and write DMA: answers in order after 40 to 150 cycles
      drn_ready <= chance(70) && !drain_stall;
      if (drn_valid && drn_ready) begin
        drains_out.push_back(cycle + rand_range(40, 150));
        run_drains.push_back({
                             1'b0,
                             drn_bank,
                             drn_sub,
                             drn_head,
                             drn_row_pos[26:0],
                             drn_rows,
                             drn_empty,
                             drn_block_last
                             });
      end
      wr_drain_done <= 1'b0;
      if (drains_out.size() > 0 && drains_out[0] <= cycle) begin
        wr_drain_done <= 1'b1;
        void'(drains_out.pop_front());
      end

      // Compared actions
      if (cmt_cmp_valid) begin
        run_commits.push_back({cmt_cmp_sub, cmt_cmp_last, cmt_cmp_wrbank, cmt_cmp_slot_release, 1'b1
                              });
        last_cmp_commit = cycle;
      end
      if (cmt_cmp_bank_release) run_releases.push_back(cmt_cmp_bank);

      // First fill or drain that the reloaded main copy hands over
      if (reload_cycle >= 0 && first_command < 0 && cycle >= reload_cycle &&
          ((u_dut.main_fill_valid && u_dut.main_fill_ready) ||
           (u_dut.main_drn_valid && u_dut.main_drn_ready)))
        first_command = cycle - reload_cycle;

      // Trigger conditions
      drain_busy_since = drains_out.size() > 0 ? drain_busy_since : cycle;
      fill_busy_since  = fills_out.size() > 0 ? fill_busy_since : cycle;
      if (cmt_uncorrectable && rec_flipped) uncorrectable_pulses++;
      else if (cmt_uncorrectable) fail("reload record reports an uncorrectable word");
      drn_waited <= u_dut.main_drn_valid && !u_dut.main_drn_ready;
    end
  end

  // Injection, at the job's offset once its trigger holds
  always @(posedge clk) begin
    ls_inject_cmp <= 1'b0;
    ls_inject_shadow <= 1'b0;
    if (rst_n && armed && !injected && cycle >= inject_cycle) begin
      bit go;
      case (job.fault)
        F_AT_COMMIT: go = cmt_cmp_valid;
        F_IN_DRAIN: go = drains_out.size() > 0 && cycle - drain_busy_since >= 10 && !drn_valid;
        F_IN_FILL: go = fills_out.size() > 0 && cycle - fill_busy_since >= 10 && !fill_valid;
        F_FILL_FLIP, F_DRAIN_FLIP: go = 1'b0;
        F_DRAIN_LEFT: go = drn_valid && drn_ready;
        F_DRAIN_DROPPED: go = u_dut.main_drn_valid && u_dut.main_drn_ready && !drn_waited;
        F_DRAIN_WAITING: begin
          // Stall the normalizer until the main copy's next drain has
          // waited eight cycles for room in the queue
          drain_stall = 1'b1;
          if (u_dut.main_drn_valid && !u_dut.main_drn_ready) drain_waits++;
          go = drain_waits >= 8;
        end
        default: go = 1'b1;
      endcase
      if (go) drain_stall = 1'b0;
      if (go) begin
        if (job.fault == F_CMP || job.fault == F_DRAIN_DROPPED || job.fault == F_DRAIN_WAITING)
          ls_inject_cmp <= 1'b1;
        else ls_inject_shadow <= 1'b1;
        injected = 1'b1;
      end
    end
  end

  // Two data bits of the record's first word flipped between clock edges, 200
  // cycles ahead of the shadow flip. The record must report the word once and
  // refuse the reload for the rest of the job.
  always @(negedge clk) begin
    if (rst_n && armed && job.fault == F_REC_DOUBLE && !rec_flipped && cycle >= inject_cycle - 200) begin
      u_dut.g_pair.u_record.rec_word[0] = u_dut.g_pair.u_record.rec_word[0] ^ 72'h3;
      rec_flipped = 1'b1;
    end
  end

  // Planted flip of a stored release-queue entry, the head of a queue whose
  // head has passed its comparison, placed between clock edges. The queue
  // must drop it, so the flipped command may never leave.
  logic [83:0] flipped_fill;
  logic [59:0] flipped_drain;
  bit fill_flipped;
  bit drain_flipped;
  bit drain_stall;
  bit drn_waited;
  int drain_waits;

  always @(negedge clk) begin
    if (rst_n && armed && !injected && cycle >= inject_cycle) begin
      if (job.fault == F_FILL_FLIP && u_dut.g_pair.u_fill_release.rel_passed != 0) begin
        flipped_fill = u_dut.g_pair.u_fill_release.rel_entry[0] ^ 84'd1;
        u_dut.g_pair.u_fill_release.rel_entry[0] = flipped_fill;
        fill_flipped = 1'b1;
        injected = 1'b1;
      end
      if (job.fault == F_DRAIN_FLIP && u_dut.g_pair.u_drn_release.rel_passed != 0) begin
        flipped_drain = u_dut.g_pair.u_drn_release.rel_entry[0] ^ 60'd1;
        u_dut.g_pair.u_drn_release.rel_entry[0] = flipped_drain;
        drain_flipped = 1'b1;
        injected = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && fill_flipped && fill_valid && fill_ready &&
        {fill_kind, fill_buf, fill_kv_head, fill_block, fill_tile, fill_epoch} == flipped_fill)
      fail("the flipped fill left the pair");
    if (rst_n && drain_flipped && drn_valid && drn_ready &&
        {drn_bank, drn_sub, drn_head, drn_row_pos, drn_rows, drn_empty, drn_block_last} == flipped_drain)
      fail("the flipped drain left the pair");
  end

  // Fault-manager stand-in, with the cycle numbers of the Fault manager page:
  // hold, flush, the wait for the drains handed out, the settle time, an idle
  // fill port, the reload pulse and four cycles for the shadow to follow. The
  // fill hold ends with the reload pulse, as in the fault manager, so the
  // reloaded main copy can ask for fills while the shadow catches up.
  task automatic recover();
    in_recovery = 1'b1;
    hold <= 1'b1;
    fill_hold <= 1'b1;
    @(posedge clk);
    flt_flush <= 1'b1;
    @(posedge clk);
    flt_flush <= 1'b0;
    while (!(seq_drains_idle && !drn_valid)) @(posedge clk);
    if (!seq_rld_ok) begin
      // The record cannot vouch for a drain: restart the job as the job
      // queue would, and expect every list from the start again
      restarts++;
      eng_clear <= 1'b1;
      @(posedge clk);
      eng_clear <= 1'b0;
      hold <= 1'b0;
      fill_hold <= 1'b0;
      slices_out.delete();
      fills_out.delete();
      run_commits.delete();
      run_releases.delete();
      run_drains.delete();
      repeat (4) @(posedge clk);
      job_start <= 1'b1;
      @(posedge clk);
      job_start <= 1'b0;
      in_recovery = 1'b0;
      return;
    end
    repeat (SETTLE) @(posedge clk);
    while (!seq_fill_idle) @(posedge clk);
    flt_reload <= 1'b1;
    flt_reload_drop_head <= job.fault == F_DROP_HEAD;
    reload_cycle = cycle;
    #1;
    if (u_dut.g_pair.rel_owed > 3)
      fail($sformatf(
           "the record owes %0d bank releases, more than the three banks", u_dut.g_pair.rel_owed));
    @(posedge clk);
    flt_reload <= 1'b0;
    fill_hold <= 1'b0;
    flt_reload_drop_head <= 1'b0;
    repeat (4) @(posedge clk);
    hold <= 1'b0;
    reloads++;
    recover_end = cycle;
    in_recovery = 1'b0;
  endtask

  task automatic run_job(job_t j, bit with_fault, output longint cycles);
    longint start;
    bit waiting;
    job = j;
    job_desc <= make_desc();
    run_commits.delete();
    run_releases.delete();
    run_drains.delete();
    drain_busy_since = cycle;
    fill_busy_since = cycle;
    inject_cycle = cycle + JOB_TIMEOUT;
    armed = with_fault && j.fault != F_NONE;
    injected = 1'b0;
    fill_flipped = 1'b0;
    drain_stall = 1'b0;
    drain_waits = 0;
    drain_flipped = 1'b0;
    reloads = 0;
    restarts = 0;
    uncorrectable_pulses = 0;
    rec_flipped = 1'b0;
    late_mismatches = 0;
    recover_end = -1;
    reload_cycle = -1;
    first_command = -1;
    @(posedge clk);
    job_active <= 1'b1;
    job_start  <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    start = cycle;
    inject_cycle = start + j.at;
    waiting = 1'b1;
    while (waiting && cycle - start < JOB_TIMEOUT) begin
      @(posedge clk);
      if (seq_done) waiting = 1'b0;
      if (ls_mismatch && !in_recovery) begin
        if (!injected) fail("ls_mismatch without a fault");
        else if (recover_end >= 0 && cycle > recover_end + 2) late_mismatches++;
        else if (recover_end < 0) recover();
      end
    end
    cycles = cycle - start;
    if (waiting) fail($sformatf("no seq_done within %0d cycles", JOB_TIMEOUT));
    repeat (20) @(posedge clk);
    job_active <= 1'b0;
    repeat (10) @(posedge clk);
    if (fills_out.size() > 0 || slices_out.size() > 0 || drains_out.size() > 0) begin
      // Abandoned fills may still answer; let them drain before the next job
      repeat (400) @(posedge clk);
    end
  endtask

  task automatic compare_runs(longint ref_cycles, longint run_cycles);
    if (run_commits.size() != ref_commits.size())
      fail($sformatf(
           "%0d compared commits, %0d without the fault", run_commits.size(), ref_commits.size()));
    foreach (ref_commits[k])
      if (k < run_commits.size() && run_commits[k] !== ref_commits[k]) begin
        fail($sformatf(
             "compared commit %0d is %h, %h without the fault", k, run_commits[k], ref_commits[k]));
        break;
      end
    if (run_releases.size() != ref_releases.size())
      fail($sformatf(
           "%0d compared bank releases, %0d without the fault",
           run_releases.size(),
           ref_releases.size()
           ));
    foreach (ref_releases[k])
      if (k < run_releases.size() && run_releases[k] !== ref_releases[k]) begin
        fail($sformatf(
             "bank release %0d is bank %0d, %0d without the fault",
             k,
             run_releases[k],
             ref_releases[k]
             ));
        break;
      end
    if (run_drains.size() != ref_drains.size())
      fail($sformatf("%0d drains, %0d without the fault", run_drains.size(), ref_drains.size()));
    foreach (ref_drains[k])
      if (k < run_drains.size() && run_drains[k] !== ref_drains[k]) begin
        fail($sformatf("drain %0d is %h, %h without the fault", k, run_drains[k], ref_drains[k]));
        break;
      end
    if (!injected) fail("the fault was never placed");
    if (reloads + restarts != 1)
      fail($sformatf("%0d reloads and %0d restarts, expected one recovery", reloads, restarts));
    if (late_mismatches != 0) fail($sformatf("%0d mismatches after the reload", late_mismatches));
    if (job.fault == F_REC_DOUBLE) begin
      if (!rec_flipped) fail("the record was never flipped");
      if (uncorrectable_pulses != 1)
        fail($sformatf("%0d uncorrectable reports of the record, expected one", uncorrectable_pulses
             ));
      if (restarts != 1) fail("a reload from a record with an uncorrectable word");
    end
    if ((job.fault == F_DRAIN_LEFT || job.fault == F_DRAIN_DROPPED) && reloads != 1)
      fail("a drain that passed or was dropped at its verdict must not stop the reload");
    if (job.fault == F_DRAIN_WAITING && restarts != 1)
      fail("a drain the record shows but the queue dropped must restart the job");
    if (job.fault == F_FILL_FLIP && reloads != 1)
      fail("a fill dropped on its parity must be reloaded");
    if (job.fault == F_DRAIN_FLIP && restarts != 1)
      fail("a drain dropped on its parity after its comparison must restart the job");
    $display("%-28s %0d commits, %0d drains, %s, %0d cycles against %0d (%0d more)%s", job.name,
             run_commits.size(), run_drains.size(), restarts != 0 ? "restart" : "reload",
             run_cycles, ref_cycles, run_cycles - ref_cycles, first_command >= 0 ? $sformatf
             (", first command P+%0d", first_command) : "");
  endtask

  task automatic check_job(job_t j);
    longint ref_cycles;
    longint run_cycles;
    int errors_before;
    run_job(j, 1'b0, ref_cycles);
    ref_commits = run_commits;
    ref_releases = run_releases;
    ref_drains = run_drains;
    errors_before = errors;
    run_job(j, 1'b1, run_cycles);
    compare_runs(ref_cycles, run_cycles);
    if (errors != errors_before) $display("%-28s FAILED", j.name);
  endtask

  initial begin
    job_t jobs[$];
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    job_desc = '0;
    job_active = 1'b0;
    job_start = 1'b0;
    job_abort = 1'b0;
    eng_clear = 1'b0;
    hold = 1'b0;
    fill_hold = 1'b0;
    flt_flush = 1'b0;
    flt_reload = 1'b0;
    flt_reload_drop_head = 1'b0;
    in_recovery = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);

    jobs.push_back('{"shadow_early", 64, 1, 0, 2, 256, 128, 0, F_SHADOW, 150});
    jobs.push_back('{"shadow_mid", 64, 1, 0, 2, 256, 128, 0, F_SHADOW, 1700});
    jobs.push_back('{"shadow_late", 64, 1, 0, 2, 256, 128, 0, F_SHADOW, 4100});
    jobs.push_back('{"cmp_mid", 64, 1, 0, 2, 256, 128, 0, F_CMP, 2300});
    jobs.push_back('{"at_commit", 128, 1, 0, 1, 256, 96, 0, F_AT_COMMIT, 900});
    jobs.push_back('{"in_drain", 64, 1, 0, 2, 256, 64, 0, F_IN_DRAIN, 600});
    jobs.push_back('{"in_fill", 64, 1, 0, 1, 128, 256, 0, F_IN_FILL, 700});
    jobs.push_back('{"causal_g2", 64, 2, 1, 2, 200, 300, 37, F_SHADOW, 1300});
    jobs.push_back('{"drop_head", 64, 1, 0, 1, 128, 160, 0, F_DROP_HEAD, 800});
    jobs.push_back('{"long_kv", 32, 1, 0, 1, 64, 2048, 0, F_SHADOW, 9000});
    jobs.push_back('{"rec_double", 64, 1, 0, 2, 256, 128, 0, F_REC_DOUBLE, 1700});
    jobs.push_back('{"fill_queue_flip", 64, 1, 0, 1, 128, 256, 0, F_FILL_FLIP, 700});
    jobs.push_back('{"drain_queue_flip", 64, 1, 0, 2, 256, 64, 0, F_DRAIN_FLIP, 600});
    jobs.push_back('{"drain_left", 64, 1, 0, 2, 256, 64, 0, F_DRAIN_LEFT, 600});
    jobs.push_back('{"drain_dropped", 64, 1, 0, 2, 256, 64, 0, F_DRAIN_DROPPED, 600});
    jobs.push_back('{"drain_waiting", 64, 1, 0, 2, 256, 64, 0, F_DRAIN_WAITING, 600});
    foreach (jobs[k]) check_job(jobs[k]);

    if (errors == 0) $display("PASS seq_reload: %0d jobs", jobs.size());
    else $display("FAIL seq_reload: %0d errors", errors);
    $finish;
  end

endmodule
