// Sequencer and commit controller against an independent schedule model,
// with refetches of Q buffers and K/V slots
module tb_seq_sched;

  localparam int CMD_W = 81;
  localparam longint MIN_PERIOD = 16;
  localparam int HALF_PERIOD = 5;
  localparam longint JOB_TIMEOUT = 3_000_000;
  localparam int BUBBLE_WARMUP = 12;
  localparam logic [1:0] KIND_Q = 2'd0;
  localparam logic [1:0] KIND_KV = 2'd1;

  // Job and stand-in settings
  typedef struct {
    string name;
    longint d;
    longint g;
    bit causal;
    longint kv_heads;
    longint len_q;
    longint len_k;
    longint offset;
    longint slc_ready_pct;
    longint tile_ready_pct;
    longint fill_ready_pct;
    longint drn_ready_pct;
    longint drn_hold_pct;
    longint fill_lat_min;
    longint fill_lat_max;
    longint drain_lat_min;
    longint drain_lat_max;
    longint oa_latency;
    bit stale_dones;
    bit check_bubble;
    longint reset_at;
    longint refetches;
    longint abort_at;
  } job_t;

  typedef struct {
    longint blk;
    longint tile_seq;
    longint q_seq;
    logic [2:0] sub;
    logic first;
    logic last;
    logic qbuf;
    logic [1:0] slot;
    logic opset;
    logic [1:0] rdbank;
    logic [1:0] wrbank;
    logic [31:0] key_base;
    logic [31:0] row_pos;
    logic tile_end;
    logic block_end;
  } slice_t;

  typedef struct {
    longint blk;
    logic [1:0] bank;
    logic [2:0] sub;
    logic [15:0] head;
    logic [31:0] row_pos;
    logic [4:0] rows;
    logic empty;
    logic block_last;
  } drain_t;

  typedef struct {
    logic [1:0] kind;
    logic [1:0] buffer;
    logic [15:0] kv_head;
    logic [31:0] block;
    logic [27:0] tile;
    longint index;
  } fill_t;

  typedef struct {
    logic [1:0] kind;
    logic [1:0] buffer;
    logic [3:0] epoch;
    longint due;
  } pending_fill_t;

  typedef struct {
    logic [3:0] tag;
    longint due;
  } pending_slice_t;

  typedef struct {
    longint blk;
    longint due;
  } pending_drain_t;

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
  logic [127:0] fill_done_nonfinite;
  logic [7:0] buf_epoch_q;
  logic [15:0] buf_epoch_kv;
  logic slc_valid;
  logic slc_ready;
  logic [CMD_W-1:0] slc_cmd;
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
  logic drn_valid;
  logic drn_ready;
  logic [1:0] drn_bank;
  logic [2:0] drn_sub;
  logic [15:0] drn_head;
  logic [31:0] drn_row_pos;
  logic [4:0] drn_rows;
  logic drn_empty;
  logic drn_block_last;
  logic drn_hold = 1'b0;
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
  logic oa_done;
  logic [3:0] oa_done_tag;
  logic wr_drain_done;
  logic flt_refetch;
  logic flt_refetch_kind;
  logic [1:0] flt_refetch_buf;
  logic seq_refetch_done;
  logic seq_stall_kv;
  logic seq_stall_q;
  logic seq_stall_bank;
  // The checkpoint is exercised by the pair's test
  /* verilator lint_off UNUSEDSIGNAL */
  logic [173:0] sched_ckp_data;
  /* verilator lint_on UNUSEDSIGNAL */

  rzf_seq u_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_desc           (job_desc),
      .job_active         (job_active),
      .job_start          (job_start),
      .job_abort          (job_abort),
      .eng_clear          (eng_clear),
      .seq_done           (seq_done),
      .seq_idle           (seq_idle),
      .fill_valid         (fill_valid),
      .fill_ready         (fill_ready),
      .fill_kind          (fill_kind),
      .fill_buf           (fill_buf),
      .fill_kv_head       (fill_kv_head),
      .fill_block         (fill_block),
      .fill_tile          (fill_tile),
      .fill_epoch         (fill_epoch),
      .fill_done          (fill_done),
      .fill_done_kind     (fill_done_kind),
      .fill_done_buf      (fill_done_buf),
      .fill_done_epoch    (fill_done_epoch),
      .fill_done_nonfinite(fill_done_nonfinite),
      .flt_refetch        (flt_refetch),
      .flt_refetch_kind   (flt_refetch_kind),
      .flt_refetch_buf    (flt_refetch_buf),
      .seq_refetch_done   (seq_refetch_done),
      .buf_epoch_q        (buf_epoch_q),
      .buf_epoch_kv       (buf_epoch_kv),
      .slc_valid          (slc_valid),
      .slc_ready          (slc_ready),
      .slc_cmd            (slc_cmd),
      .slc_entry          (slc_entry),
      .slc_tile_end       (slc_tile_end),
      .slc_block_end      (slc_block_end),
      .ktile_valid        (ktile_valid),
      .ktile_ready        (ktile_ready),
      .ktile_slot         (ktile_slot),
      .ktile_opset        (ktile_opset),
      .vtile_valid        (vtile_valid),
      .vtile_ready        (vtile_ready),
      .vtile_slot         (vtile_slot),
      .vtile_opset        (vtile_opset),
      .drn_valid          (drn_valid),
      .drn_ready          (drn_ready),
      .drn_bank           (drn_bank),
      .drn_sub            (drn_sub),
      .drn_head           (drn_head),
      .drn_row_pos        (drn_row_pos),
      .drn_rows           (drn_rows),
      .drn_empty          (drn_empty),
      .drn_block_last     (drn_block_last),
      .cmt_valid          (cmt_valid),
      .cmt_sub            (cmt_sub),
      .cmt_entry          (cmt_entry),
      .cmt_last           (cmt_last),
      .cmt_slot_release   (cmt_slot_release),
      .cmt_slot           (cmt_slot),
      .cmt_q_release      (cmt_q_release),
      .cmt_qbuf           (cmt_qbuf),
      .cmt_bank_release   (cmt_bank_release),
      .cmt_drain_room     (cmt_drain_room),
      .cmt_drains_idle    (cmt_drains_idle),
      .cmt_halted         (cmt_halted),
      .drn_hold           (drn_hold),
      .seq_stall_kv       (seq_stall_kv),
      .seq_stall_q        (seq_stall_q),
      .seq_stall_bank     (seq_stall_bank),
      .fill_hold          (1'b0),
      .ckp_data           (sched_ckp_data),
      .rld_pulse          (1'b0),
      .rld_data           ('0)
  );

  // The sequencer's view of commits does not depend on the safety layer
  rzf_commit #(
      .RZF_HAS_SAFETY(0)
  ) u_commit (
      .clk                 (clk),
      .rst_n               (rst_n),
      .job_desc            (job_desc),
      .job_start           (job_start),
      .eng_clear           (eng_clear),
      .cfg_deadline_margin (32'h0000_0100),
      .err_pending         (1'b0),
      .slc_valid           (slc_valid),
      .slc_ready           (slc_ready),
      .slc_cmd             (slc_cmd),
      .slc_entry           (slc_entry),
      .slc_tile_end        (slc_tile_end),
      .slc_block_end       (slc_block_end),
      .oa_done             (oa_done),
      .oa_done_tag         (oa_done_tag),
      .oa_done_fail        (1'b0),
      .sa_chk_valid        (1'b0),
      .sa_chk_tag          (4'd0),
      .sa_chk_fail         (1'b0),
      .flt_flush           (1'b0),
      .rld_pulse           (1'b0),
      .drn_valid           (drn_valid),
      .drn_ready           (drn_ready),
      .drn_bank            (drn_bank),
      .drn_block_last      (drn_block_last),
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
      .cmt_drain_room      (cmt_drain_room),
      .cmt_drains_idle     (cmt_drains_idle),
      .cmt_halted          (cmt_halted),
      .cmt_timeout         (cmt_timeout),
      .cmt_uncorrectable   (cmt_uncorrectable),
      .cmt_rec_corrected   (cmt_rec_corrected),
      .cmt_head_valid      (),
      .cmt_head_slot       (),
      .cmt_head_qbuf       (),
      .cmt_replay_valid    (),
      .cmt_replay_cmd      (),
      .cmt_replay_entry    (),
      .cmt_replay_tile_end (),
      .cmt_replay_block_end()
  );

  rzf_commit_chk #(
      .HAS_SAFETY(1'b0)
  ) u_commit_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_clear       (eng_clear),
      .job_start       (job_start),
      .err_pending     (1'b0),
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
      .drn_sub         (drn_sub),
      .drn_empty       (drn_empty),
      .drn_block_last  (drn_block_last),
      .wr_drain_done   (wr_drain_done),
      .fill_valid      (fill_valid),
      .fill_ready      (fill_ready),
      .fill_kind       (fill_kind),
      .fill_buf        (fill_buf),
      .fill_epoch      (fill_epoch),
      .fill_done       (fill_done),
      .fill_done_kind  (fill_done_kind),
      .fill_done_buf   (fill_done_buf),
      .fill_done_epoch (fill_done_epoch),
      .buf_epoch_q     (buf_epoch_q),
      .buf_epoch_kv    (buf_epoch_kv),
      .dw_valid        (1'b0),
      .dw_ready        (1'b0),
      .dw_region       (2'd0),
      .dw_buf          (2'd0)
  );

  // Testbench state
  job_t job;
  int errors;
  longint cycle;
  bit running;
  longint period;

  slice_t exp_slices[$];
  drain_t exp_drains[$];
  fill_t exp_kv_fills[$];
  fill_t exp_q_fills[$];

  slice_t fired[16];
  int sub_pending[8];
  int readers[3][8];
  int tile_slices[longint];
  int tile_fired[longint];
  int tile_committed[longint];
  int block_slices[longint];
  int block_committed[longint];
  int block_drains[longint];
  int block_drained[longint];
  int block_bank[longint];
  bit kv_filled[longint];
  bit q_filled[longint];
  bit last_committed[longint];
  longint slot_tile[4];
  logic [3:0] slot_epoch[4];
  longint qbuf_seq[2];
  logic [3:0] qbuf_epoch[2];
  longint ktile_count;
  longint vtile_count;
  longint opset_ktile[2];
  longint opset_vtile[2];
  longint tiles_fully_fired;
  logic fill_valid_seen;
  logic [3:0] next_tag;
  longint fire_cycles[$];
  pending_fill_t fills_out[$];
  pending_slice_t slices_out[$];
  pending_drain_t drains_out[$];
  longint last_drain_due;

  // Abort stand-in of the job queue: the normalizer and then the read DMA
  // close, and the slices issued and not yet committed are counted
  bit drains_closed;
  bit fills_closed;
  longint uncommitted;
  longint last_commit_cycle;
  longint stall_counts[3];

  // Refetch stand-in of the fault manager: the buffer, the contents and epoch
  // its fill must carry, and when the done pulse is due
  bit rf_active;
  bit rf_moves;
  bit rf_free_req;
  bit rf_kv;
  logic [1:0] rf_buf;
  bit rf_fill_seen;
  bit rf_pending_first;
  fill_t rf_want;
  logic [3:0] rf_epoch;
  longint rf_done_due;
  longint rf_next;
  longint rf_count;
  longint rf_stale;
  longint rf_free_count;
  int q_pending[2];
  fill_t last_kv_fill[4];
  fill_t last_q_fill[2];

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

  // No drain command starts in a cycle after drn_hold was high
  logic drn_hold_seen = 1'b0;
  logic drn_valid_seen = 1'b0;
  always @(posedge clk) begin
    drn_hold_seen  <= drn_hold;
    drn_valid_seen <= drn_valid;
    if (rst_n && drn_valid && !drn_valid_seen && drn_hold_seen) fail("drain command started under drn_hold");
  end

  // Expected schedule from the job loops, causal prefixes and bank rotation
  task automatic build_schedule();
    longint rows_per_block;
    longint blocks;
    longint tiles;
    longint blk;
    longint q_seq;
    longint tile_seq;
    longint subs_per_head;
    exp_slices.delete();
    exp_drains.delete();
    exp_kv_fills.delete();
    exp_q_fills.delete();
    rows_per_block = 128 / job.g;
    blocks = (job.len_q + rows_per_block - 1) / rows_per_block;
    tiles = (job.len_k + 15) / 16;
    subs_per_head = 8 / job.g;
    blk = 0;
    q_seq = 0;
    tile_seq = 0;
    for (longint h = 0; h < job.kv_heads; h++) begin
      for (longint b = 0; b < blocks; b++) begin
        longint counts[8];
        longint row_pos[8];
        bit valid[8];
        longint block_tiles;
        int drain_bank;
        int other_bank;
        int valid_subs;
        int last_valid;
        drain_bank  = int'(blk % 3);
        other_bank  = int'((blk + 1) % 3);
        block_tiles = 0;
        valid_subs  = 0;
        last_valid  = 0;
        for (int s = 0; s < 8; s++) begin
          row_pos[s] = b * rows_per_block + (longint'(s) % subs_per_head) * 16;
          valid[s]   = row_pos[s] < job.len_q;
          if (!valid[s]) begin
            counts[s] = 0;
          end else if (!job.causal) begin
            counts[s] = tiles;
          end else begin
            longint last_key;
            // Diagonal of the last row below L_q
            last_key = ((row_pos[s] + 15 < job.len_q) ? row_pos[s] + 15 : job.len_q - 1) +
                longint'(job.offset);
            if (last_key < 0) counts[s] = 0;
            else counts[s] = (last_key / 16 + 1 < tiles) ? last_key / 16 + 1 : tiles;
          end
          if (counts[s] > block_tiles) block_tiles = counts[s];
          if (valid[s]) begin
            valid_subs++;
            last_valid = s;
          end
        end
        block_bank[blk] = drain_bank;
        block_drains[blk] = valid_subs;
        block_drained[blk] = 0;
        block_slices[blk] = 0;
        block_committed[blk] = 0;
        if (block_tiles > 0) begin
          exp_q_fills.push_back('{KIND_Q, 2'(q_seq % 2), 16'(h), 32'(b), 28'd0, q_seq});
        end
        for (longint t = 0; t < block_tiles; t++) begin
          int order[$];
          exp_kv_fills.push_back('{KIND_KV, 2'(tile_seq % 4), 16'(h), 32'(b), 28'(t), tile_seq});
          for (int s = 0; s < 8; s++) if (counts[s] > t && counts[s] % 2 == 0) order.push_back(s);
          for (int s = 0; s < 8; s++) if (counts[s] > t && counts[s] % 2 == 1) order.push_back(s);
          tile_slices[tile_seq] = order.size();
          tile_fired[tile_seq] = 0;
          tile_committed[tile_seq] = 0;
          for (int k = 0; k < order.size(); k++) begin
            slice_t e;
            int s;
            bit to_drain;
            s = order[k];
            to_drain = ((counts[s] - 1 - t) % 2) == 0;
            e.blk = blk;
            e.tile_seq = tile_seq;
            e.q_seq = q_seq;
            e.sub = 3'(s);
            e.first = t == 0;
            e.last = t == counts[s] - 1;
            e.qbuf = 1'(q_seq % 2);
            e.slot = 2'(tile_seq % 4);
            e.opset = 1'(tile_seq % 2);
            e.wrbank = to_drain ? 2'(drain_bank) : 2'(other_bank);
            e.rdbank = to_drain ? 2'(other_bank) : 2'(drain_bank);
            e.key_base = 32'(t * 16);
            e.row_pos = 32'(row_pos[s]);
            e.tile_end = k == order.size() - 1;
            e.block_end = e.tile_end && t == block_tiles - 1;
            exp_slices.push_back(e);
            block_slices[blk]++;
          end
          tile_seq++;
        end
        for (int s = 0; s < 8; s++) begin
          if (valid[s]) begin
            drain_t e;
            longint left;
            left = job.len_q - row_pos[s];
            e.blk = blk;
            e.bank = 2'(drain_bank);
            e.sub = 3'(s);
            e.head = 16'(h * job.g + longint'(s) / subs_per_head);
            e.row_pos = 32'(row_pos[s]);
            e.rows = 5'(left < 16 ? left : 16);
            e.empty = counts[s] == 0;
            e.block_last = s == last_valid;
            exp_drains.push_back(e);
          end
        end
        if (block_tiles > 0) q_seq++;
        blk++;
      end
    end
  endtask

  task automatic clear_tracking();
    fills_out.delete();
    slices_out.delete();
    drains_out.delete();
    fire_cycles.delete();
    tile_slices.delete();
    tile_fired.delete();
    tile_committed.delete();
    block_slices.delete();
    block_committed.delete();
    block_drains.delete();
    block_drained.delete();
    block_bank.delete();
    kv_filled.delete();
    q_filled.delete();
    last_committed.delete();
    for (int s = 0; s < 8; s++) sub_pending[s] = 0;
    for (int k = 0; k < 3; k++) for (int s = 0; s < 8; s++) readers[k][s] = 0;
    for (int k = 0; k < 4; k++) slot_tile[k] = -1;
    for (int k = 0; k < 2; k++) qbuf_seq[k] = -1;
    for (int k = 0; k < 2; k++) opset_ktile[k] = -1;
    for (int k = 0; k < 2; k++) opset_vtile[k] = -1;
    for (int k = 0; k < 3; k++) stall_counts[k] = 0;
    ktile_count = 0;
    vtile_count = 0;
    q_pending[0] = 0;
    q_pending[1] = 0;
    rf_active = 1'b0;
    rf_fill_seen = 1'b0;
    rf_pending_first = 1'b0;
    rf_done_due = -1;
    rf_next = cycle + 500;
    rf_count = 0;
    rf_stale = 0;
    rf_free_count = 0;
    tiles_fully_fired = 0;
    last_drain_due = 0;
    drains_closed = 1'b0;
    fills_closed = 1'b0;
  endtask

  // Stand-ins and monitors
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      fill_valid_seen <= 1'b0;
      fill_ready <= 1'b0;
      fill_done <= 1'b0;
      slc_ready <= 1'b0;
      ktile_ready <= 1'b0;
      vtile_ready <= 1'b0;
      drn_ready <= 1'b0;
      oa_done <= 1'b0;
      wr_drain_done <= 1'b0;
    end else begin
      // A K/V request may run two tiles ahead of the tile being issued, which
      // counts as issued once its last slice is on slc
      if (fill_valid && !fill_valid_seen && fill_kind == KIND_KV && exp_kv_fills.size() > 0 &&
          !(rf_active && !rf_fill_seen)) begin
        longint issued_tiles;
        issued_tiles = tiles_fully_fired + longint'(slc_valid && slc_tile_end);
        if (exp_kv_fills[0].index > issued_tiles + 2)
          fail($sformatf(
               "K/V fill %0d asked with %0d tiles issued", exp_kv_fills[0].index, issued_tiles));
      end
      fill_valid_seen <= fill_valid && !fill_ready;

      // Read DMA: fills come back after a random delay, in any order. The
      // first fill after a refetch is the refetch, unless a request was
      // already on offer when the refetch arrived.
      if (flt_refetch && rf_active) rf_pending_first = fill_valid;
      if (fill_valid && fill_ready && rf_active && !rf_fill_seen && !rf_pending_first) begin
        rf_fill_seen = 1'b1;
        if (fill_kind != rf_want.kind || fill_buf != rf_want.buffer ||
            fill_kv_head != rf_want.kv_head || fill_block != rf_want.block ||
            (rf_kv && fill_tile != rf_want.tile))
          fail($sformatf(
               "refetch fill: got kind %0d buffer %0d head %0d block %0d tile %0d, expected %0d %0d %0d %0d %0d",
               fill_kind,
               fill_buf,
               fill_kv_head,
               fill_block,
               fill_tile,
               rf_want.kind,
               rf_want.buffer,
               rf_want.kv_head,
               rf_want.block,
               rf_want.tile
               ));
        if (fill_epoch != rf_epoch)
          fail($sformatf("refetch fill epoch %0d, expected %0d", fill_epoch, rf_epoch));
        if (rf_kv) slot_epoch[fill_buf] = fill_epoch;
        else qbuf_epoch[fill_buf[0]] = fill_epoch;
        fills_out.push_back('{fill_kind, fill_buf, fill_epoch,
                            cycle + rand_range(job.fill_lat_min, job.fill_lat_max)});
      end else if (fill_valid && fill_ready) begin
        fill_t e;
        rf_pending_first = 1'b0;
        if (fill_kind == KIND_KV) begin
          if (exp_kv_fills.size() == 0) begin
            fail("unexpected K/V fill");
          end else begin
            e = exp_kv_fills.pop_front();
            if (fill_buf != e.buffer || fill_kv_head != e.kv_head || fill_block != e.block ||
                fill_tile != e.tile)
              fail($sformatf(
                   {
                     "K/V fill %0d: got slot %0d head %0d block %0d tile %0d,",
                     " expected %0d %0d %0d %0d"
                   },
                   e.index,
                   fill_buf,
                   fill_kv_head,
                   fill_block,
                   fill_tile,
                   e.buffer,
                   e.kv_head,
                   e.block,
                   e.tile
                   ));
            if (e.index >= 4 && tile_committed[e.index-4] != tile_slices[e.index-4])
              fail($sformatf("K/V fill %0d into a slot still used by tile %0d", e.index, e.index - 4
                   ));
            slot_tile[fill_buf] = e.index;
            slot_epoch[fill_buf] = fill_epoch;
            last_kv_fill[fill_buf] = e;
          end
        end else begin
          if (exp_q_fills.size() == 0) begin
            fail("unexpected Q fill");
          end else begin
            e = exp_q_fills.pop_front();
            if (fill_buf != e.buffer || fill_kv_head != e.kv_head || fill_block != e.block)
              fail($sformatf(
                   "Q fill %0d: got buffer %0d head %0d block %0d",
                   e.index,
                   fill_buf,
                   fill_kv_head,
                   fill_block
                   ));
            qbuf_seq[fill_buf[0]] = e.index;
            qbuf_epoch[fill_buf[0]] = fill_epoch;
            last_q_fill[fill_buf[0]] = e;
          end
        end
        fills_out.push_back('{fill_kind, fill_buf, fill_epoch,
                            cycle + rand_range(job.fill_lat_min, job.fill_lat_max)});
      end
      fill_ready <= chance(job.fill_ready_pct) && !fills_closed;
      fill_done  <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (fills_out[k]) if (pick < 0 && fills_out[k].due <= cycle) pick = k;
        if (pick >= 0) begin
          fill_done <= 1'b1;
          fill_done_kind <= fills_out[pick].kind;
          fill_done_buf <= fills_out[pick].buffer;
          fill_done_epoch <= fills_out[pick].epoch;
          // An answer to a fill that a refetch abandoned fills nothing
          if (fills_out[pick].kind == KIND_KV) begin
            if (fills_out[pick].epoch == slot_epoch[fills_out[pick].buffer])
              kv_filled[slot_tile[fills_out[pick].buffer]] = 1'b1;
            else rf_stale++;
          end else begin
            if (fills_out[pick].epoch == qbuf_epoch[fills_out[pick].buffer[0]])
              q_filled[qbuf_seq[fills_out[pick].buffer[0]]] = 1'b1;
            else rf_stale++;
          end
          if (rf_active && rf_fill_seen && fills_out[pick].kind == rf_want.kind &&
              fills_out[pick].buffer == rf_want.buffer && fills_out[pick].epoch == rf_epoch)
            rf_done_due = cycle + 2;
          fills_out.delete(pick);
        end else if (flt_refetch) begin
          // The old fill of the refetched buffer answers late
          fill_done <= 1'b1;
          fill_done_kind <= flt_refetch_kind ? KIND_KV : KIND_Q;
          fill_done_buf <= flt_refetch_buf;
          fill_done_epoch <= rf_epoch - 4'd1;
          rf_stale++;
        end else if (job.stale_dones && fills_out.size() > 0 && chance(5)) begin
          // A late answer to an abandoned fill must be ignored
          fill_done <= 1'b1;
          fill_done_kind <= fills_out[0].kind;
          fill_done_buf <= fills_out[0].buffer;
          fill_done_epoch <= fills_out[0].epoch - 4'd1;
        end
      end

      // Arrays: accept slices and complete them after a fixed latency
      slc_ready   <= chance(job.slc_ready_pct) && !rf_active;
      ktile_ready <= chance(job.tile_ready_pct);
      vtile_ready <= chance(job.tile_ready_pct);
      if (ktile_valid && ktile_ready) begin
        if (ktile_slot != 2'(ktile_count % 4) || ktile_opset != 1'(ktile_count % 2))
          fail($sformatf("ktile %0d names slot %0d set %0d", ktile_count, ktile_slot, ktile_opset));
        if (!kv_filled.exists(ktile_count))
          fail($sformatf("ktile %0d before its fill", ktile_count));
        opset_ktile[ktile_opset] = ktile_count;
        ktile_count++;
      end
      if (vtile_valid && vtile_ready) begin
        if (vtile_slot != 2'(vtile_count % 4) || vtile_opset != 1'(vtile_count % 2))
          fail($sformatf("vtile %0d names slot %0d set %0d", vtile_count, vtile_slot, vtile_opset));
        opset_vtile[vtile_opset] = vtile_count;
        vtile_count++;
      end
      if (slc_valid && slc_ready) check_slice();
      oa_done <= 1'b0;
      if (slices_out.size() > 0 && slices_out[0].due <= cycle) begin
        pending_slice_t p;
        p = slices_out.pop_front();
        oa_done <= 1'b1;
        oa_done_tag <= p.tag;
      end

      // A commit that releases the buffer ends the refetch: the done pulse
      // follows, and a fill not yet asked for is not asked for. Released in
      // the cycle the refetch arrives, the buffer keeps its epoch.
      if (rf_active && rf_done_due < 0 &&
          ((rf_kv && cmt_valid && cmt_slot_release && cmt_slot == rf_buf) ||
           (!rf_kv && cmt_valid && cmt_q_release && cmt_qbuf == rf_buf[0]))) begin
        rf_fill_seen = 1'b1;
        rf_done_due  = cycle + 1;
        rf_free_count++;
        if (flt_refetch) rf_moves = 1'b0;
      end

      // Commits in order
      if (cmt_valid) check_commit();

      // Normalizer and write DMA: drains finish in order after random delays
      drn_ready <= chance(job.drn_ready_pct) && !drains_closed;
      drn_hold  <= chance(job.drn_hold_pct);
      if (drn_valid && drn_ready) check_drain();
      wr_drain_done <= 1'b0;
      if (drains_out.size() > 0 && drains_out[0].due <= cycle) begin
        pending_drain_t p;
        p = drains_out.pop_front();
        block_drained[p.blk]++;
        wr_drain_done <= 1'b1;
      end

      // Refetch done exactly when its fill is answered
      if (seq_refetch_done) begin
        if (!rf_active || cycle != rf_done_due)
          fail($sformatf("seq_refetch_done at %0d, expected at %0d", cycle, rf_done_due));
        rf_active = 1'b0;
        rf_count++;
        rf_next = cycle + rand_range(100, 600);
      end else if (rf_active && rf_done_due >= 0 && cycle > rf_done_due) begin
        fail("no seq_refetch_done after the refetch fill answered");
        rf_active = 1'b0;
      end

      if (seq_stall_kv) stall_counts[0]++;
      if (seq_stall_q) stall_counts[1]++;
      if (seq_stall_bank) stall_counts[2]++;

      drive_refetch();
      if (rf_active) slc_ready <= 1'b0;
    end
  end

  // Slices issued and not committed, and the cycle of the last commit
  always @(posedge clk) begin
    if (!rst_n || eng_clear) begin
      uncommitted <= 0;
    end else begin
      uncommitted <= uncommitted + longint'(slc_valid && slc_ready) - longint'(cmt_valid);
      if (cmt_valid) last_commit_cycle <= cycle;
    end
  end

  // During an abort seq_idle still waits for every slice issued to commit
  always @(posedge clk) begin
    if (rst_n && job_abort && seq_idle && (uncommitted > 0 || slc_valid))
      fail($sformatf("idle in an abort with %0d slices uncommitted", uncommitted));
  end

  // A refetch of a held buffer moves its epoch on at once
  logic flt_refetch_q;
  always @(posedge clk) begin
    flt_refetch_q <= rst_n && flt_refetch;
    if (rst_n && flt_refetch_q && rf_moves &&
        (rf_kv ? buf_epoch_kv[4*rf_buf+:4] != rf_epoch : buf_epoch_q[4*rf_buf[0]+:4] != rf_epoch))
      fail("buffer epoch not moved on by the refetch");
  end

  // Refetch requests during a job: a buffer still used by a slice, taken when
  // no fill request is waiting. Slices are held from the request to the done
  // pulse, as the replay unit holds them in a rollback.
  task automatic drive_refetch();
    flt_refetch <= 1'b0;
    if (rst_n && rf_free_req) begin
      // A free slot: no fill, the epoch stays, and done follows at once
      rf_free_req = 1'b0;
      flt_refetch <= 1'b1;
      flt_refetch_kind <= 1'b1;
      flt_refetch_buf <= 2'd0;
      rf_active = 1'b1;
      rf_kv = 1'b1;
      rf_buf = 2'd0;
      rf_moves = 1'b0;
      rf_fill_seen = 1'b1;
      rf_done_due = cycle + 2;
      rf_epoch = buf_epoch_kv[3:0] + 4'd1;
    end else if (rst_n && job_active && job.refetches > rf_count && !rf_active && cycle >= rf_next &&
        !fill_valid && !flt_refetch && !cmt_valid) begin
      int pick;
      bit kv;
      kv   = chance(60);
      pick = -1;
      if (kv) begin
        for (int k = 0; k < 4; k++) begin
          if (pick < 0 && slot_tile[k] >= 0 && tile_slices.exists(
                  slot_tile[k]
              ) && tile_committed[slot_tile[k]] < tile_slices[slot_tile[k]] && chance(
                  50
              ))
            pick = k;
        end
      end else begin
        for (int k = 0; k < 2; k++) begin
          if (pick < 0 && qbuf_seq[k] >= 0 && q_filled.exists(
                  qbuf_seq[k]
              ) && chance(
                  50
              ) && q_pending[k] > 0)
            pick = k;
        end
      end
      if (pick >= 0) begin
        flt_refetch <= 1'b1;
        flt_refetch_kind <= kv;
        flt_refetch_buf <= 2'(pick);
        rf_active = 1'b1;
        rf_kv = kv;
        rf_buf = 2'(pick);
        rf_fill_seen = 1'b0;
        rf_pending_first = 1'b0;
        rf_moves = 1'b1;
        rf_done_due = -1;
        if (kv) begin
          rf_want  = last_kv_fill[pick];
          rf_epoch = buf_epoch_kv[4*pick+:4] + 4'd1;
          kv_filled.delete(slot_tile[pick]);
        end else begin
          rf_want  = last_q_fill[pick];
          rf_epoch = buf_epoch_q[4*pick+:4] + 4'd1;
          q_filled.delete(qbuf_seq[pick]);
        end
      end
    end
  endtask

  task automatic check_slice();
    slice_t e;
    logic [3:0] tag;
    logic [2:0] sub;
    tag = slc_cmd[3:0];
    sub = slc_cmd[6:4];
    fire_cycles.push_back(cycle);
    if (exp_slices.size() == 0) begin
      fail("unexpected slice");
      return;
    end
    e = exp_slices.pop_front();
    if (tag != next_tag) fail($sformatf("tag %0d, expected %0d", tag, next_tag));
    next_tag = next_tag + 1'b1;
    if (sub != e.sub || slc_cmd[7] != e.first || slc_cmd[8] != e.last || slc_cmd[9] != e.qbuf ||
        slc_cmd[11:10] != e.slot || slc_cmd[12] != e.opset || slc_cmd[14:13] != e.rdbank ||
        slc_cmd[16:15] != e.wrbank || slc_cmd[48:17] != e.key_base || slc_cmd[80:49] != e.row_pos ||
        slc_tile_end != e.tile_end || slc_block_end != e.block_end)
      fail($sformatf(
           {
             "slice block %0d tile %0d: got sub %0d f%0d l%0d q%0d slot %0d set %0d rd %0d wr %0d",
             " key %0d row %0d te%0d be%0d,",
             " expected sub %0d f%0d l%0d q%0d slot %0d set %0d rd %0d wr %0d",
             " key %0d row %0d te%0d be%0d"
           },
           e.blk,
           e.tile_seq,
           sub,
           slc_cmd[7],
           slc_cmd[8],
           slc_cmd[9],
           slc_cmd[11:10],
           slc_cmd[12],
           slc_cmd[14:13],
           slc_cmd[16:15],
           slc_cmd[48:17],
           slc_cmd[80:49],
           slc_tile_end,
           slc_block_end,
           e.sub,
           e.first,
           e.last,
           e.qbuf,
           e.slot,
           e.opset,
           e.rdbank,
           e.wrbank,
           e.key_base,
           e.row_pos,
           e.tile_end,
           e.block_end
           ));

    // Operands in place
    if (!kv_filled.exists(e.tile_seq)) fail("slice before its K/V fill answered");
    if (!q_filled.exists(e.q_seq)) fail("slice before its Q fill answered");
    if (opset_ktile[e.opset] != e.tile_seq || opset_vtile[e.opset] != e.tile_seq)
      fail($sformatf("slice of tile %0d before its tile commands", e.tile_seq));

    // Previous slice of the sub-block committed
    if (sub_pending[e.sub] != 0)
      fail($sformatf("sub-block %0d issued with a slice uncommitted", e.sub));

    // Bank released by every earlier drain of it, and no uncommitted reader
    for (longint b = e.blk - 6; b < e.blk; b++) begin
      if (b >= 0 && block_bank[b] == int'(e.wrbank) && block_drained[b] != block_drains[b])
        fail($sformatf("block %0d writes bank %0d before block %0d has drained", e.blk, e.wrbank, b
             ));
    end
    if (readers[e.wrbank][e.sub] != 0)
      fail($sformatf(
           "bank %0d sub-block %0d written while an uncommitted slice reads it", e.wrbank, e.sub));

    fired[tag] = e;
    q_pending[e.qbuf]++;
    sub_pending[e.sub]++;
    if (!e.first) readers[e.rdbank][e.sub]++;
    tile_fired[e.tile_seq]++;
    if (tile_fired[e.tile_seq] == tile_slices[e.tile_seq]) tiles_fully_fired = e.tile_seq + 1;
    slices_out.push_back('{tag, cycle + job.oa_latency});
  endtask

  task automatic check_commit();
    slice_t e;
    e = fired[cmt_tag];
    q_pending[e.qbuf]--;
    sub_pending[e.sub]--;
    if (!e.first) readers[e.rdbank][e.sub]--;
    tile_committed[e.tile_seq]++;
    block_committed[e.blk]++;
    if (e.last) last_committed[e.blk*8+longint'(e.sub)] = 1'b1;
    if (cmt_sub != e.sub || cmt_wrbank != e.wrbank || cmt_last != e.last)
      fail($sformatf("commit of tag %0d reports sub %0d bank %0d", cmt_tag, cmt_sub, cmt_wrbank));
    if (cmt_slot_release != (tile_committed[e.tile_seq] == tile_slices[e.tile_seq]))
      fail($sformatf("slot release wrong at commit of tile %0d", e.tile_seq));
    if (cmt_q_release != (block_committed[e.blk] == block_slices[e.blk]))
      fail($sformatf("Q release wrong at commit of block %0d", e.blk));
  endtask

  task automatic check_drain();
    drain_t e;
    if (exp_drains.size() == 0) begin
      fail("unexpected drain");
      return;
    end
    e = exp_drains.pop_front();
    if (drn_bank != e.bank || drn_sub != e.sub || drn_head != e.head || drn_row_pos != e.row_pos ||
        drn_rows != e.rows || drn_empty != e.empty || drn_block_last != e.block_last)
      fail($sformatf(
           {
             "drain block %0d: got bank %0d sub %0d head %0d row %0d rows %0d empty %0d last %0d,",
             " expected %0d %0d %0d %0d %0d %0d %0d"
           },
           e.blk,
           drn_bank,
           drn_sub,
           drn_head,
           drn_row_pos,
           drn_rows,
           drn_empty,
           drn_block_last,
           e.bank,
           e.sub,
           e.head,
           e.row_pos,
           e.rows,
           e.empty,
           e.block_last
           ));
    if (!e.empty && !last_committed.exists(e.blk * 8 + longint'(e.sub)))
      fail($sformatf(
           "drain of block %0d sub-block %0d before its last slice committed", e.blk, e.sub));
    last_drain_due = ((last_drain_due > cycle) ? last_drain_due : cycle) +
        rand_range(job.drain_lat_min, job.drain_lat_max);
    drains_out.push_back('{e.blk, last_drain_due});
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

  task automatic run_job(job_t j);
    longint start;
    bit done;
    job = j;
    period = (j.d / 4 > MIN_PERIOD) ? j.d / 4 : MIN_PERIOD;
    clear_tracking();
    build_schedule();
    job_desc <= make_desc();
    @(posedge clk);
    job_active <= 1'b1;
    job_start  <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    start = cycle;
    done  = 1'b0;
    while (!done && !seq_done && cycle - start < JOB_TIMEOUT) begin
      @(posedge clk);
      if (j.abort_at > 0 && cycle - start >= j.abort_at) begin
        abort_job(j);
        done = 1'b1;
      end
      if (j.reset_at > 0 && cycle - start >= j.reset_at) begin
        rst_n <= 1'b0;
        repeat (3) @(posedge clk);
        if (slc_valid || fill_valid || ktile_valid || vtile_valid || drn_valid || seq_done)
          fail("valid output while in reset");
        clear_tracking();
        exp_slices.delete();
        exp_drains.delete();
        exp_kv_fills.delete();
        exp_q_fills.delete();
        rst_n <= 1'b1;
        job_active <= 1'b0;
        repeat (5) @(posedge clk);
        if (!seq_idle) fail("not idle after reset");
        $display("%-28s reset after %0d cycles, idle again", j.name, j.reset_at);
        done = 1'b1;
      end
    end
    if (done) return;
    if (!seq_done) fail("no seq_done before the time-out");
    if (drains_out.size() != 0) fail("seq_done before every drain was written");
    job_active <= 1'b0;
    // Let the last drains answer, as the job queue waits for wr_idle
    while (drains_out.size() > 0 && cycle - start < JOB_TIMEOUT) @(posedge clk);
    repeat (4) @(posedge clk);
    if (exp_slices.size() != 0) fail($sformatf("%0d slices never issued", exp_slices.size()));
    if (exp_drains.size() != 0) fail($sformatf("%0d drains never issued", exp_drains.size()));
    if (exp_kv_fills.size() != 0) fail($sformatf("%0d K/V fills never asked", exp_kv_fills.size()));
    if (exp_q_fills.size() != 0) fail($sformatf("%0d Q fills never asked", exp_q_fills.size()));
    if (!seq_idle) fail("not idle after the job");
    if (j.refetches > 0) begin
      if (rf_count < j.refetches)
        fail($sformatf("%0d of %0d refetches done", rf_count, j.refetches));
      $display("%-28s %0d refetches (%0d ended by a release), %0d stale answers", j.name, rf_count,
               rf_free_count, rf_stale);
    end
    if (j.check_bubble) begin
      longint widest;
      longint narrowest;
      widest = 0;
      narrowest = 1 << 30;
      for (int k = BUBBLE_WARMUP + 1; k < fire_cycles.size(); k++) begin
        longint gap;
        gap = fire_cycles[k] - fire_cycles[k-1];
        if (gap > widest) widest = gap;
        if (gap < narrowest) narrowest = gap;
      end
      if (widest != period || narrowest != period)
        fail($sformatf("issue interval %0d to %0d cycles, expected %0d", narrowest, widest, period
             ));
      $display("%-28s %0d slices in %0d cycles, issue interval %0d to %0d (period %0d)", j.name,
               fire_cycles.size(), cycle - start, narrowest, widest, period);
    end else begin
      $display("%-28s %0d slices in %0d cycles, stalls kv %0d q %0d bank %0d", j.name,
               fire_cycles.size(), cycle - start, stall_counts[0], stall_counts[1],
               stall_counts[2]);
    end
  endtask

  // The job queue's abort: the normalizer and then the read DMA close
  // first, so a drain and a fill wait on offer and are never taken. seq_idle must rise
  // once the slices in flight have committed, fall while job_abort is low
  // and rise again when it returns. The clear drops both offers.
  task automatic abort_job(job_t j);
    longint waited;
    longint in_flight;
    drains_closed = 1'b1;
    waited = 0;
    while (!drn_valid && waited < 50_000) begin
      @(posedge clk);
      waited++;
    end
    fills_closed = 1'b1;
    waited = 0;
    while (!fill_valid && waited < 2_000) begin
      @(posedge clk);
      waited++;
    end
    if (!fill_valid || !drn_valid) fail("no fill and drain on offer to abort with");
    if (seq_idle) fail("idle with a fill and a drain on offer before the abort");
    job_abort <= 1'b1;
    @(posedge clk);
    in_flight = uncommitted;
    if (in_flight == 0) fail("no slice in flight at the abort");
    waited = 0;
    while (!seq_idle && waited < 5_000) begin
      @(posedge clk);
      waited++;
    end
    if (!seq_idle) fail("not idle in the abort after every slice committed");
    else if (cycle - last_commit_cycle > 4)
      fail($sformatf("idle in the abort %0d cycles after the last commit", cycle - last_commit_cycle
           ));
    if (!fill_valid || !drn_valid) fail("a fill or drain was withdrawn in the abort");
    $display("%-28s aborted with %0d slices in flight, idle %0d cycles after the last commit",
             j.name, in_flight, cycle - last_commit_cycle);
    repeat (10) begin
      @(posedge clk);
      if (!seq_idle) fail("idle fell in the abort");
    end

    // Without the abort the offers count again, as after a fatal fault's
    // error drain
    job_abort <= 1'b0;
    @(posedge clk);
    repeat (5) begin
      @(posedge clk);
      if (seq_idle) fail("idle with a fill and a drain on offer and no abort");
    end
    job_abort <= 1'b1;
    repeat (3) @(posedge clk);
    if (!seq_idle) fail("not idle when the abort returned");

    // Clear, as the job queue ends the abort
    eng_clear <= 1'b1;
    @(posedge clk);
    eng_clear  <= 1'b0;
    job_abort  <= 1'b0;
    job_active <= 1'b0;
    drains_closed = 1'b0;
    fills_closed  = 1'b0;
    @(posedge clk);
    if (fill_valid || drn_valid || slc_valid || ktile_valid || vtile_valid)
      fail("offer left after eng_clear");
    clear_tracking();
    exp_slices.delete();
    exp_drains.delete();
    exp_kv_fills.delete();
    exp_q_fills.delete();
    next_tag = '0;
    repeat (4) @(posedge clk);
    if (!seq_idle) fail("not idle after eng_clear");
  endtask

  function automatic job_t base_job(string name);
    job_t j;
    j.name = name;
    j.d = 64;
    j.g = 1;
    j.causal = 1'b0;
    j.kv_heads = 1;
    j.len_q = 128;
    j.len_k = 64;
    j.offset = 0;
    j.slc_ready_pct = 80;
    j.tile_ready_pct = 70;
    j.fill_ready_pct = 70;
    j.drn_ready_pct = 60;
    j.drn_hold_pct = 0;
    j.fill_lat_min = 20;
    j.fill_lat_max = 260;
    j.drain_lat_min = 10;
    j.drain_lat_max = 120;
    j.oa_latency = 90;
    j.stale_dones = 1'b1;
    j.check_bubble = 1'b0;
    j.reset_at = 0;
    j.refetches = 0;
    j.abort_at = 0;
    return j;
  endfunction

  initial begin
    job_t j;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    next_tag = '0;
    rst_n = 1'b0;
    job_desc = '0;
    job_active = 1'b0;
    job_start = 1'b0;
    job_abort = 1'b0;
    eng_clear = 1'b0;
    fill_done_nonfinite = '0;
    flt_refetch = 1'b0;
    flt_refetch_kind = 1'b0;
    flt_refetch_buf = '0;
    rf_free_req = 1'b0;
    fill_done_kind = '0;
    fill_done_buf = '0;
    fill_done_epoch = '0;
    oa_done_tag = '0;
    job = base_job("reset");
    clear_tracking();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Steady state with no bubble: d = 128 and d = 64, ideal neighbours
    for (longint d = 64; d <= 128; d += 64) begin
      j = base_job($sformatf("steady_d%0d", d));
      j.d = d;
      j.len_q = 384;
      j.len_k = 256;
      j.slc_ready_pct = 100;
      j.tile_ready_pct = 100;
      j.fill_ready_pct = 100;
      j.drn_ready_pct = 100;
      j.fill_lat_min = 20;
      j.fill_lat_max = 60;
      j.stale_dones = 1'b0;
      j.check_bubble = 1'b1;
      run_job(j);
    end

    // Every head dimension
    for (longint d = 32; d <= 128; d += 16) begin
      j = base_job($sformatf("d%0d", d));
      j.d = d;
      j.len_q = 160;
      j.len_k = 72;
      run_job(j);
    end

    // Causal offsets with ragged key and query tails
    begin
      automatic longint offsets[4] = '{0, 37, -16, -128};
      foreach (offsets[k]) begin
        for (longint g = 1; g <= 2; g++) begin
          j = base_job($sformatf("causal_off%0d_g%0d", offsets[k], g));
          j.causal = 1'b1;
          j.offset = offsets[k];
          j.g = g;
          j.len_q = 300;
          j.len_k = 270;
          run_job(j);
        end
      end
    end
    // The last sub-block straddles L_q, and only its padding rows see tile 4
    j = base_job("causal_lq37_lk70_off20");
    j.causal = 1'b1;
    j.offset = 20;
    j.len_q = 37;
    j.len_k = 70;
    run_job(j);
    j = base_job("causal_lq256_lk128_off-128");
    j.causal = 1'b1;
    j.offset = -128;
    j.len_q = 256;
    j.len_k = 128;
    run_job(j);

    // Grouped queries
    for (longint g = 1; g <= 8; g *= 2) begin
      j = base_job($sformatf("group_g%0d", g));
      j.g = g;
      j.kv_heads = 2;
      j.len_q = 100;
      j.len_k = 50;
      run_job(j);
    end

    // Drains held in most cycles, as while an error is pending
    j = base_job("drain_hold");
    j.len_q = 384;
    j.len_k = 96;
    j.drn_hold_pct = 70;
    run_job(j);

    // One active sub-block: the scoreboard interlocks every slice
    j = base_job("one_sub_block");
    j.len_q = 9;
    j.len_k = 120;
    run_job(j);

    // Odd and even tile counts, three blocks back to back
    j = base_job("odd_tiles_lk1000");
    j.len_q = 384;
    j.len_k = 1000;
    j.d = 32;
    run_job(j);
    j = base_job("even_tiles_lk1024");
    j.len_q = 384;
    j.len_k = 1024;
    j.d = 32;
    run_job(j);

    // A block with only sub-block 0 active followed by the next head's block
    j = base_job("lq900_lk1000");
    j.d = 32;
    j.kv_heads = 2;
    j.len_q = 900;
    j.len_k = 1000;
    j.fill_lat_max = 120;
    run_job(j);

    // Refetches of Q buffers and K/V slots during a job, with slices held
    // while a slot refills
    j = base_job("refetch");
    j.kv_heads = 2;
    j.len_q = 384;
    j.len_k = 400;
    j.refetches = 16;
    run_job(j);
    j = base_job("refetch_causal_g2");
    j.g = 2;
    j.causal = 1'b1;
    j.len_q = 300;
    j.len_k = 300;
    j.refetches = 8;
    run_job(j);

    // A free slot between jobs: done at once, no fill
    rf_count = 0;
    @(posedge clk);
    rf_free_req = 1'b1;
    repeat (10) @(posedge clk);
    if (rf_count != 1 || rf_active) fail("refetch of a free slot not done at once");
    else $display("%-28s done after %0d cycles without a fill", "refetch_free_slot", 2);

    // Aborts with a fill and a drain left on offer, then a full job again
    j = base_job("abort_offers");
    j.len_q = 384;
    j.len_k = 256;
    j.oa_latency = 400;
    j.abort_at = 1500;
    run_job(j);
    j = base_job("abort_offers_causal_g2");
    j.causal = 1'b1;
    j.g = 2;
    j.len_q = 300;
    j.len_k = 300;
    j.oa_latency = 400;
    j.abort_at = 900;
    run_job(j);
    j = base_job("after_abort");
    run_job(j);

    // Reset in mid-job, then a full job again
    j = base_job("reset_mid_job");
    j.len_q = 256;
    j.len_k = 256;
    j.reset_at = 3000;
    run_job(j);
    next_tag = '0;
    j = base_job("after_reset");
    j.causal = 1'b1;
    j.len_q = 200;
    j.len_k = 200;
    run_job(j);

    if (errors == 0) $display("PASS tb_seq_sched");
    else $display("FAIL tb_seq_sched: %0d errors", errors);
    $finish;
  end

endmodule

bind rzf_seq rzf_seq_chk u_seq_chk (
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
    .slc_valid       (slc_valid),
    .slc_ready       (slc_ready),
    .slc_cmd         (slc_cmd),
    .slc_entry       (slc_entry),
    .slc_tile_end    (slc_tile_end),
    .slc_block_end   (slc_block_end),
    .ktile_valid     (ktile_valid),
    .ktile_ready     (ktile_ready),
    .ktile_slot      (ktile_slot),
    .ktile_opset     (ktile_opset),
    .vtile_valid     (vtile_valid),
    .vtile_ready     (vtile_ready),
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
    .flt_refetch     (flt_refetch),
    .flt_refetch_kind(flt_refetch_kind),
    .flt_refetch_buf (flt_refetch_buf),
    .seq_refetch_done(seq_refetch_done)
);
