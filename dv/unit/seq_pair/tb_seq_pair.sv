// Sequencer pair on the schedule test's stimulus, against plain copies
module tb_seq_pair #(
    parameter bit SAFETY = 1'b1
);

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
    longint fill_lat_min;
    longint fill_lat_max;
    longint drain_lat_min;
    longint drain_lat_max;
    longint oa_latency;
    bit stale_dones;
    bit check_bubble;
    longint reset_at;
    longint clear_at;
    longint refetches;
    longint selftest_lead;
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
  logic sa_chk_valid;
  logic [3:0] sa_chk_tag;
  logic ls_mismatch;
  logic ls_selftest;
  logic ls_inject_cmp;
  logic ls_inject_shadow;
  logic seq_rld_ok;
  logic seq_fill_idle;
  // The checkpoint and the reload are exercised by seq_reload
  /* verilator lint_off UNUSEDSIGNAL */
  logic [173:0] ref_ckp_data;
  /* verilator lint_on UNUSEDSIGNAL */

  logic cmt_head_valid;
  logic [1:0] cmt_head_slot;
  logic cmt_head_qbuf;
  logic cmt_cmp_valid;
  logic [2:0] cmt_cmp_sub;
  logic cmt_cmp_last;
  logic [1:0] cmt_cmp_wrbank;
  logic cmt_cmp_slot_release;
  logic cmt_cmp_bank_release;
  logic [1:0] cmt_cmp_bank;
  logic cmt_replay_valid;
  logic [CMD_W-1:0] cmt_replay_cmd;
  logic [1:0] cmt_replay_entry;
  logic cmt_replay_tile_end;
  logic cmt_replay_block_end;

  logic seq_drains_idle;

  // Outputs of the plain copies, and the ready of their fills and drains
  logic ref_fill_ready;
  logic ref_drn_ready;
  logic ref_seq_done;
  logic ref_seq_idle;
  logic ref_fill_valid;
  logic [1:0] ref_fill_kind;
  logic [1:0] ref_fill_buf;
  logic [15:0] ref_fill_kv_head;
  logic [31:0] ref_fill_block;
  logic [27:0] ref_fill_tile;
  logic [3:0] ref_fill_epoch;
  logic ref_seq_refetch_done;
  logic [7:0] ref_buf_epoch_q;
  logic [15:0] ref_buf_epoch_kv;
  logic ref_slc_valid;
  logic [CMD_W-1:0] ref_slc_cmd;
  logic [1:0] ref_slc_entry;
  logic ref_slc_tile_end;
  logic ref_slc_block_end;
  logic ref_ktile_valid;
  logic [1:0] ref_ktile_slot;
  logic ref_ktile_opset;
  logic ref_vtile_valid;
  logic [1:0] ref_vtile_slot;
  logic ref_vtile_opset;
  logic ref_drn_valid;
  logic [1:0] ref_drn_bank;
  logic [2:0] ref_drn_sub;
  logic [15:0] ref_drn_head;
  logic [31:0] ref_drn_row_pos;
  logic [4:0] ref_drn_rows;
  logic ref_drn_empty;
  logic ref_drn_block_last;
  logic ref_seq_stall_kv;
  logic ref_seq_stall_q;
  logic ref_seq_stall_bank;
  logic [63:0] ref_rec_rd_data;
  logic ref_cmt_valid;
  logic [3:0] ref_cmt_tag;
  logic [2:0] ref_cmt_sub;
  logic [1:0] ref_cmt_entry;
  logic ref_cmt_last;
  logic [1:0] ref_cmt_wrbank;
  logic ref_cmt_slot_release;
  logic [1:0] ref_cmt_slot;
  logic ref_cmt_q_release;
  logic ref_cmt_qbuf;
  logic ref_cmt_bank_release;
  logic [1:0] ref_cmt_bank;
  logic ref_cmt_drain_room;
  logic ref_cmt_drains_idle;
  logic ref_cmt_halted;
  logic ref_cmt_timeout;
  logic ref_cmt_uncorrectable;
  logic ref_cmt_rec_corrected;
  logic ref_cmt_head_valid;
  logic [1:0] ref_cmt_head_slot;
  logic ref_cmt_head_qbuf;
  logic ref_cmt_replay_valid;
  logic [CMD_W-1:0] ref_cmt_replay_cmd;
  logic [1:0] ref_cmt_replay_entry;
  logic ref_cmt_replay_tile_end;
  logic ref_cmt_replay_block_end;

  // Every slice passes its score check with its output report
  assign sa_chk_valid = oa_done;
  assign sa_chk_tag   = oa_done_tag;

  // Self-test window: from a pulse that finds the comparator idle to the
  // end of the walk's report, RZF_LS_ST_CYCLES cycles. We raise the pair's
  // fill hold through it, as the fault manager does through the whole
  // self-test, and hold the plain copy's fills and drains alike.
  localparam int ST_CYCLES = 140;
  int st_left;
  wire st_window = st_left != 0;
  wire ref_hold = SAFETY && (ls_selftest || st_window);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) st_left <= 0;
    else if (ls_selftest && !st_window) st_left <= ST_CYCLES - 1;
    else if (st_window) st_left <= st_left - 1;
  end

  // Pair under test; the bench has no replay unit, so the commit controller
  // sees the sequencer's slices as the arrays take them
  rzf_seq_pair #(
      .RZF_HAS_SAFETY(SAFETY)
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
      .fill_done_nonfinite (fill_done_nonfinite),
      .flt_refetch         (flt_refetch),
      .flt_refetch_kind    (flt_refetch_kind),
      .flt_refetch_buf     (flt_refetch_buf),
      .seq_refetch_done    (seq_refetch_done),
      .buf_epoch_q         (buf_epoch_q),
      .buf_epoch_kv        (buf_epoch_kv),
      .seq_slc_valid       (slc_valid),
      .seq_slc_ready       (slc_ready),
      .seq_slc_cmd         (slc_cmd),
      .seq_slc_entry       (slc_entry),
      .seq_slc_tile_end    (slc_tile_end),
      .seq_slc_block_end   (slc_block_end),
      .seq_ktile_valid     (ktile_valid),
      .seq_ktile_ready     (ktile_ready),
      .seq_ktile_slot      (ktile_slot),
      .seq_ktile_opset     (ktile_opset),
      .seq_vtile_valid     (vtile_valid),
      .seq_vtile_ready     (vtile_ready),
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
      .seq_drains_idle     (seq_drains_idle),
      .seq_stall_kv        (seq_stall_kv),
      .seq_stall_q         (seq_stall_q),
      .seq_stall_bank      (seq_stall_bank),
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
      .sa_chk_valid        (sa_chk_valid),
      .sa_chk_tag          (sa_chk_tag),
      .sa_chk_fail         (1'b0),
      .flt_flush           (1'b0),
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
      .ls_selftest         (ls_selftest),
      .ls_inject_cmp       (ls_inject_cmp),
      .ls_inject_shadow    (ls_inject_shadow),
      .flt_reload          (1'b0),
      .flt_reload_drop_head(1'b0),
      .flt_reload_drop_q   (2'b00),
      .flt_reload_drop_kv  (4'b0000),
      .flt_fill_hold       (ref_hold),
      .seq_rld_ok          (seq_rld_ok),
      .seq_fill_idle       (seq_fill_idle)
  );

  // Plain copies on the same inputs
  rzf_seq u_ref_seq (
      .clk                (clk),
      .rst_n              (rst_n),
      .job_desc           (job_desc),
      .job_active         (job_active),
      .job_start          (job_start),
      .job_abort          (job_abort),
      .eng_clear          (eng_clear),
      .seq_done           (ref_seq_done),
      .seq_idle           (ref_seq_idle),
      .fill_valid         (ref_fill_valid),
      .fill_ready         (ref_fill_ready),
      .fill_kind          (ref_fill_kind),
      .fill_buf           (ref_fill_buf),
      .fill_kv_head       (ref_fill_kv_head),
      .fill_block         (ref_fill_block),
      .fill_tile          (ref_fill_tile),
      .fill_epoch         (ref_fill_epoch),
      .fill_done          (fill_done),
      .fill_done_kind     (fill_done_kind),
      .fill_done_buf      (fill_done_buf),
      .fill_done_epoch    (fill_done_epoch),
      .fill_done_nonfinite(fill_done_nonfinite),
      .flt_refetch        (flt_refetch),
      .flt_refetch_kind   (flt_refetch_kind),
      .flt_refetch_buf    (flt_refetch_buf),
      .seq_refetch_done   (ref_seq_refetch_done),
      .buf_epoch_q        (ref_buf_epoch_q),
      .buf_epoch_kv       (ref_buf_epoch_kv),
      .slc_valid          (ref_slc_valid),
      .slc_ready          (slc_ready),
      .slc_cmd            (ref_slc_cmd),
      .slc_entry          (ref_slc_entry),
      .slc_tile_end       (ref_slc_tile_end),
      .slc_block_end      (ref_slc_block_end),
      .ktile_valid        (ref_ktile_valid),
      .ktile_ready        (ktile_ready),
      .ktile_slot         (ref_ktile_slot),
      .ktile_opset        (ref_ktile_opset),
      .vtile_valid        (ref_vtile_valid),
      .vtile_ready        (vtile_ready),
      .vtile_slot         (ref_vtile_slot),
      .vtile_opset        (ref_vtile_opset),
      .drn_valid          (ref_drn_valid),
      .drn_ready          (ref_drn_ready),
      .drn_bank           (ref_drn_bank),
      .drn_sub            (ref_drn_sub),
      .drn_head           (ref_drn_head),
      .drn_row_pos        (ref_drn_row_pos),
      .drn_rows           (ref_drn_rows),
      .drn_empty          (ref_drn_empty),
      .drn_block_last     (ref_drn_block_last),
      .cmt_valid          (ref_cmt_valid),
      .cmt_sub            (ref_cmt_sub),
      .cmt_entry          (ref_cmt_entry),
      .cmt_last           (ref_cmt_last),
      .cmt_slot_release   (ref_cmt_slot_release),
      .cmt_slot           (ref_cmt_slot),
      .cmt_q_release      (ref_cmt_q_release),
      .cmt_qbuf           (ref_cmt_qbuf),
      .cmt_bank_release   (ref_cmt_bank_release),
      .cmt_drain_room     (ref_cmt_drain_room),
      .cmt_drains_idle    (ref_cmt_drains_idle),
      .cmt_halted         (ref_cmt_halted),
      .drn_hold           (ref_hold),
      .seq_stall_kv       (ref_seq_stall_kv),
      .seq_stall_q        (ref_seq_stall_q),
      .seq_stall_bank     (ref_seq_stall_bank),
      .fill_hold          (ref_hold),
      .ckp_data           (ref_ckp_data),
      .rld_pulse          (1'b0),
      .rld_data           ('0)
  );

  rzf_commit #(
      .RZF_HAS_SAFETY(SAFETY)
  ) u_ref_commit (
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
      .sa_chk_valid        (sa_chk_valid),
      .sa_chk_tag          (sa_chk_tag),
      .sa_chk_fail         (1'b0),
      .flt_flush           (1'b0),
      .rld_pulse           (1'b0),
      .drn_valid           (ref_drn_valid),
      .drn_ready           (ref_drn_ready),
      .drn_bank            (ref_drn_bank),
      .drn_block_last      (ref_drn_block_last),
      .wr_drain_done       (wr_drain_done),
      .rec_flip            ('0),
      .rec_rd_idx          (4'd0),
      .rec_rd_data         (ref_rec_rd_data),
      .cmt_valid           (ref_cmt_valid),
      .cmt_tag             (ref_cmt_tag),
      .cmt_sub             (ref_cmt_sub),
      .cmt_entry           (ref_cmt_entry),
      .cmt_last            (ref_cmt_last),
      .cmt_wrbank          (ref_cmt_wrbank),
      .cmt_slot_release    (ref_cmt_slot_release),
      .cmt_slot            (ref_cmt_slot),
      .cmt_q_release       (ref_cmt_q_release),
      .cmt_qbuf            (ref_cmt_qbuf),
      .cmt_bank_release    (ref_cmt_bank_release),
      .cmt_bank            (ref_cmt_bank),
      .cmt_drain_room      (ref_cmt_drain_room),
      .cmt_drains_idle     (ref_cmt_drains_idle),
      .cmt_halted          (ref_cmt_halted),
      .cmt_timeout         (ref_cmt_timeout),
      .cmt_uncorrectable   (ref_cmt_uncorrectable),
      .cmt_rec_corrected   (ref_cmt_rec_corrected),
      .cmt_head_valid      (ref_cmt_head_valid),
      .cmt_head_slot       (ref_cmt_head_slot),
      .cmt_head_qbuf       (ref_cmt_head_qbuf),
      .cmt_replay_valid    (ref_cmt_replay_valid),
      .cmt_replay_cmd      (ref_cmt_replay_cmd),
      .cmt_replay_entry    (ref_cmt_replay_entry),
      .cmt_replay_tile_end (ref_cmt_replay_tile_end),
      .cmt_replay_block_end(ref_cmt_replay_block_end)
  );

  // Checkers on the pair's outputs, which are the main copy's. The shadow
  // gets none, because an injection makes it diverge on purpose.
  rzf_seq_chk u_seq_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .eng_clear       (eng_clear),
      .job_start       (job_start),
      .job_abort       (job_abort),
      .seq_done        (ref_seq_done),
      .seq_idle        (u_dut.main_seq_idle),
      .fill_valid      (u_dut.main_fill_valid),
      .fill_ready      (u_dut.main_fill_ready),
      .fill_kind       (u_dut.main_fill_kind),
      .fill_buf        (u_dut.main_fill_buf),
      .fill_kv_head    (u_dut.main_fill_kv_head),
      .fill_block      (u_dut.main_fill_block),
      .fill_tile       (u_dut.main_fill_tile),
      .fill_epoch      (u_dut.main_fill_epoch),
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
      .drn_valid       (u_dut.main_drn_valid),
      .drn_ready       (u_dut.main_drn_ready),
      .drn_bank        (u_dut.main_drn_bank),
      .drn_sub         (u_dut.main_drn_sub),
      .drn_head        (u_dut.main_drn_head),
      .drn_row_pos     (u_dut.main_drn_row_pos),
      .drn_rows        (u_dut.main_drn_rows),
      .drn_empty       (u_dut.main_drn_empty),
      .drn_block_last  (u_dut.main_drn_block_last),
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

  rzf_commit_chk #(
      .HAS_SAFETY(SAFETY)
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
      .drn_valid       (u_dut.main_drn_valid),
      .drn_ready       (u_dut.main_drn_ready),
      .drn_bank        (u_dut.main_drn_bank),
      .drn_sub         (u_dut.main_drn_sub),
      .drn_empty       (u_dut.main_drn_empty),
      .drn_block_last  (u_dut.main_drn_block_last),
      .wr_drain_done   (wr_drain_done),
      .fill_valid      (u_dut.main_fill_valid),
      .fill_ready      (u_dut.main_fill_ready),
      .fill_kind       (u_dut.main_fill_kind),
      .fill_buf        (u_dut.main_fill_buf),
      .fill_epoch      (u_dut.main_fill_epoch),
      .fill_done       (fill_done),
      .fill_done_kind  (fill_done_kind),
      .fill_done_buf   (fill_done_buf),
      .fill_done_epoch (fill_done_epoch),
      .buf_epoch_q     (buf_epoch_q),
      .buf_epoch_kv    (buf_epoch_kv),
      .dw_valid        (1'b0),
      .dw_ready        (1'b0),
      .dw_region       (2'd0),
      .dw_buf          (2'd0),
      .sa_chk_valid    (sa_chk_valid),
      .sa_chk_tag      (sa_chk_tag),
      .sa_chk_fail     (1'b0),
      .flt_flush       (1'b0)
  );

  // Pair against the plain copies: every output equal in every cycle, with
  // payloads compared while their valid is high, and seq_done the plain
  // copy's of four cycles before (of the same cycle without the safety layer)
  localparam int DONE_DELAY = SAFETY ? 4 : 0;
  localparam longint CMP_LAT = 2;

  // Injection modes of a job
  localparam int INJ_NONE = 0;
  localparam int INJ_CMP = 1;
  localparam int INJ_SHADOW = 2;
  localparam int INJ_CMP_AT_DONE = 3;
  localparam int INJ_CMP_AT_FILL = 4;
  localparam int INJ_CMP_AT_DRAIN = 5;

  int inj_mode;
  longint inj_offset;
  longint inj_job_start;
  bit inj_sent;
  longint inj_cycle;
  bit mismatch_allowed;
  longint mismatch_cycles;
  longint mismatch_first;
  longint mismatch_total;
  longint pair_dones;
  longint ref_done_at;
  logic [7:0] ref_done_hist;
  logic [1:0] rst_hist;
  longint shadow_releases;
  longint reset_releases;

  function automatic logic [511:0] seq_outputs(
      logic done, logic idle, logic fv, logic [1:0] fk, logic [1:0] fb, logic [15:0] fh,
      logic [31:0] fblk, logic [27:0] ft, logic [3:0] fe, logic rfd, logic [7:0] eq,
      logic [15:0] ekv, logic sv, logic [CMD_W-1:0] sc, logic [1:0] se, logic ste, logic sbe,
      logic kv, logic [1:0] ks, logic ko, logic vv, logic [1:0] vs, logic vo, logic dv,
      logic [1:0] db, logic [2:0] ds, logic [15:0] dh, logic [31:0] dp, logic [4:0] dr, logic de,
      logic dl, logic skv, logic sq, logic sb);
    return 512'({
      done,
      idle,
      fv,
      fk,
      fb,
      fh,
      fblk,
      ft,
      fe,
      rfd,
      eq,
      ekv,
      sv,
      sc,
      se,
      ste,
      sbe,
      kv,
      ks,
      ko,
      vv,
      vs,
      vo,
      dv,
      db,
      ds,
      dh,
      dp,
      dr,
      de,
      dl,
      skv,
      sq,
      sb
    });
  endfunction

  function automatic logic [511:0] commit_outputs(
      logic [63:0] rec, logic cv, logic [3:0] ct, logic [2:0] cs, logic [1:0] ce, logic cl,
      logic [1:0] cw, logic csr, logic [1:0] csl, logic cqr, logic cq, logic cbr, logic [1:0] cb,
      logic room, logic didle, logic halted, logic timeout, logic unc, logic corr, logic hv,
      logic [1:0] hs, logic hq, logic rv, logic [CMD_W-1:0] rc, logic [1:0] re, logic rte,
      logic rbe);
    return 512'({
      rec,
      cv,
      cv ? {ct, cs, ce, cl, cw, csr, csl, cqr, cq} : 17'd0,
      cbr,
      cbr ? cb : 2'd0,
      room,
      didle,
      halted,
      timeout,
      unc,
      corr,
      hv,
      hv ? {hs, hq} : 3'd0,
      rv,
      rv ? {rc, re, rte, rbe} : 85'd0
    });
  endfunction

  wire [511:0] dut_seq_out = seq_outputs(
      1'b0,
      seq_idle,
      fill_valid,
      fill_kind,
      fill_buf,
      fill_kv_head,
      fill_block,
      fill_tile,
      fill_epoch,
      seq_refetch_done,
      buf_epoch_q,
      buf_epoch_kv,
      slc_valid,
      slc_cmd,
      slc_entry,
      slc_tile_end,
      slc_block_end,
      ktile_valid,
      ktile_slot,
      ktile_opset,
      vtile_valid,
      vtile_slot,
      vtile_opset,
      drn_valid,
      drn_bank,
      drn_sub,
      drn_head,
      drn_row_pos,
      drn_rows,
      drn_empty,
      drn_block_last,
      seq_stall_kv,
      seq_stall_q,
      seq_stall_bank
  );
  // Without the safety layer the pair offers nothing in the cycle of
  // eng_clear
  wire ref_fill_offer = ref_fill_valid && (SAFETY || !eng_clear);
  wire ref_drn_offer = ref_drn_valid && (SAFETY || !eng_clear);
  wire ref_pair_idle = ref_seq_idle;
  wire [511:0] ref_seq_out = seq_outputs(
      1'b0,
      ref_pair_idle,
      ref_fill_offer,
      ref_fill_kind,
      ref_fill_buf,
      ref_fill_kv_head,
      ref_fill_block,
      ref_fill_tile,
      ref_fill_epoch,
      ref_seq_refetch_done,
      ref_buf_epoch_q,
      ref_buf_epoch_kv,
      ref_slc_valid,
      ref_slc_cmd,
      ref_slc_entry,
      ref_slc_tile_end,
      ref_slc_block_end,
      ref_ktile_valid,
      ref_ktile_slot,
      ref_ktile_opset,
      ref_vtile_valid,
      ref_vtile_slot,
      ref_vtile_opset,
      ref_drn_offer,
      ref_drn_bank,
      ref_drn_sub,
      ref_drn_head,
      ref_drn_row_pos,
      ref_drn_rows,
      ref_drn_empty,
      ref_drn_block_last,
      ref_seq_stall_kv,
      ref_seq_stall_q,
      ref_seq_stall_bank
  );
  wire [511:0] dut_cmt_out = commit_outputs(
      rec_rd_data,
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
      cmt_replay_block_end
  );
  wire [511:0] ref_cmt_out = commit_outputs(
      ref_rec_rd_data,
      ref_cmt_valid,
      ref_cmt_tag,
      ref_cmt_sub,
      ref_cmt_entry,
      ref_cmt_last,
      ref_cmt_wrbank,
      ref_cmt_slot_release,
      ref_cmt_slot,
      ref_cmt_q_release,
      ref_cmt_qbuf,
      ref_cmt_bank_release,
      ref_cmt_bank,
      ref_cmt_drain_room,
      ref_cmt_drains_idle,
      ref_cmt_halted,
      ref_cmt_timeout,
      ref_cmt_uncorrectable,
      ref_cmt_rec_corrected,
      ref_cmt_head_valid,
      ref_cmt_head_slot,
      ref_cmt_head_qbuf,
      ref_cmt_replay_valid,
      ref_cmt_replay_cmd,
      ref_cmt_replay_entry,
      ref_cmt_replay_tile_end,
      ref_cmt_replay_block_end
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ref_done_hist <= '0;
    else ref_done_hist <= {ref_done_hist[6:0], ref_seq_done};
  end

  // The plain copy's fill and drain handshakes, which the injections at a
  // fill and at a drain meet in the comparator as the one at seq_done does
  logic [1:0] ref_fill_hist;
  logic [1:0] ref_drn_hist;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_fill_hist <= '0;
      ref_drn_hist  <= '0;
    end else begin
      ref_fill_hist <= {ref_fill_hist[0], ref_fill_valid && ref_fill_ready};
      ref_drn_hist  <= {ref_drn_hist[0], ref_drn_valid && ref_drn_ready};
    end
  end

  // Compared commits and releases: the plain copy's of four cycles before,
  // dropped while ls_mismatch is high or has been outside a self-test window
  // since the last job_start or eng_clear, and dropped when an eng_clear came in the same cycle or
  // in the four after the plain copy's action
  localparam int ACT_AGE = SAFETY ? 3 : 0;
  localparam logic [8:0] CLEAR_MASK = 9'((1 << DONE_DELAY) - 1);
  logic [7:0] act_hist[8];
  logic [8:0] clear_hist;
  logic act_blocked;
  longint act_commits;
  longint act_releases;
  longint act_clear_drops;
  wire [7:0] ref_act = {
    ref_cmt_valid,
    ref_cmt_valid ? {ref_cmt_sub, ref_cmt_last, ref_cmt_wrbank} : 6'd0,
    ref_cmt_valid & ref_cmt_slot_release
  };
  wire ref_bank_act = ref_cmt_bank_release;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (act_hist[k]) act_hist[k] <= '0;
      clear_hist  <= '0;
      act_blocked <= 1'b0;
    end else begin
      act_hist[0] <= ref_act;
      for (int k = 1; k < 8; k++) act_hist[k] <= act_hist[k-1];
      clear_hist <= {clear_hist[7:0], eng_clear};
      if (ls_mismatch && !st_window) act_blocked <= 1'b1;
      else if (eng_clear || job_start) act_blocked <= 1'b0;
    end
  end

  logic [2:0] bank_hist[8];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (bank_hist[k]) bank_hist[k] <= '0;
    end else begin
      bank_hist[0] <= {ref_bank_act, ref_bank_act ? ref_cmt_bank : 2'd0};
      for (int k = 1; k < 8; k++) bank_hist[k] <= bank_hist[k-1];
    end
  end

  always @(posedge clk) begin
    logic [7:0] expect_act;
    logic [2:0] expect_bank;
    logic [7:0] dut_act;
    logic [2:0] dut_bank;
    logic pass;
    if (DONE_DELAY == 0) begin
      expect_act  = ref_act;
      expect_bank = {ref_bank_act, ref_bank_act ? ref_cmt_bank : 2'd0};
      pass = 1'b1;
    end else begin
      expect_act = act_hist[ACT_AGE];
      expect_bank = bank_hist[ACT_AGE];
      pass = !ls_mismatch && !act_blocked && !eng_clear && (clear_hist & CLEAR_MASK) == '0;
    end
    if (!pass) begin
      if (rst_n && expect_act[7] && !ls_mismatch && !act_blocked) act_clear_drops++;
      expect_act  = '0;
      expect_bank = '0;
    end
    dut_act = {
      cmt_cmp_valid,
      cmt_cmp_valid ? {cmt_cmp_sub, cmt_cmp_last, cmt_cmp_wrbank} : 6'd0,
      cmt_cmp_slot_release
    };
    dut_bank = {cmt_cmp_bank_release, cmt_cmp_bank_release ? cmt_cmp_bank : 2'd0};
    if (rst_n) begin
      if (dut_act !== expect_act)
        fail($sformatf("compared commit %h, expected %h", dut_act, expect_act));
      if (dut_bank !== expect_bank)
        fail($sformatf("compared bank release %h, expected %h", dut_bank, expect_bank));
      if (cmt_cmp_valid) act_commits++;
      if (cmt_cmp_bank_release) act_releases++;
    end
  end

  // With the safety layer the fills, the drains and seq_idle are checked
  // against the release model below instead
  localparam logic [511:0] QUEUED_FIELDS = seq_outputs(
      1'b0, 1'b1, 1'b1, '1, '1, '1, '1, '1, '1, 1'b0, '0, '0, 1'b0, '0, '0, 1'b0, 1'b0, 1'b0, '0,
      1'b0, 1'b0, '0, 1'b0, 1'b1, '1, '1, '1, '1, '1, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0);
  localparam logic [511:0] DIRECT_FIELDS = SAFETY ? ~QUEUED_FIELDS : '1;

  always @(posedge clk) begin
    logic expect_done;
    expect_done = (DONE_DELAY == 0) ? ref_seq_done : ref_done_hist[DONE_DELAY-1];
    if (rst_n) begin
      if ((dut_seq_out & DIRECT_FIELDS) !== (ref_seq_out & DIRECT_FIELDS))
        fail("sequencer outputs differ from the plain copy");
      if (dut_cmt_out !== ref_cmt_out) fail("commit outputs differ from the plain copy");
      if (seq_done) pair_dones++;
      if (ref_seq_done) ref_done_at = cycle;
      if (inj_mode == INJ_NONE && seq_done !== expect_done)
        fail($sformatf(
             "seq_done %0d, the plain copy's of %0d cycles before %0d",
             seq_done,
             DONE_DELAY,
             expect_done
             ));
      if (ls_mismatch) begin
        mismatch_total++;
        mismatch_cycles++;
        if (mismatch_first < 0) mismatch_first = cycle;
        if (!mismatch_allowed) fail("ls_mismatch without a fault");
      end
    end

    // Injections, one per job at an offset from its start, or on the cycle
    // in which the main copy's seq_done reaches the comparator
    ls_inject_cmp <= 1'b0;
    ls_inject_shadow <= 1'b0;
    if (ls_inject_cmp || ls_inject_shadow) inj_cycle = cycle;
    if (rst_n && !inj_sent && inj_job_start >= 0) begin
      if ((inj_mode == INJ_CMP || inj_mode == INJ_SHADOW) && cycle == inj_job_start + inj_offset)
          begin
        if (inj_mode == INJ_CMP) ls_inject_cmp <= 1'b1;
        else ls_inject_shadow <= 1'b1;
        inj_sent = 1'b1;
      end else if (inj_mode == INJ_CMP_AT_DONE && ref_done_hist[0]) begin
        ls_inject_cmp <= 1'b1;
        inj_sent = 1'b1;
      end else if (((inj_mode == INJ_CMP_AT_FILL && ref_fill_hist[0]) ||
                    (inj_mode == INJ_CMP_AT_DRAIN && ref_drn_hist[0])) &&
                   cycle >= inj_job_start + inj_offset) begin
        ls_inject_cmp <= 1'b1;
        inj_sent = 1'b1;
      end
    end
  end

  // Release queues of the fills and drains. A command of the plain copy is
  // offered four cycles after it was made if the comparison passes in that
  // cycle (ls_mismatch low and not blocked since the last job_start or
  // eng_clear), and dropped with every later one otherwise. eng_clear drops
  // them all. The plain copy's ready is the room of a five-entry queue.
  localparam int REL_DEPTH = DONE_DELAY + 1;

  class release_model;
    string name;
    logic [127:0] data[$];
    longint due[$];
    bit passed[$];
    longint offered;
    longint dropped;

    function new(string stream);
      name = stream;
    endfunction

    function void clear();
      data.delete();
      due.delete();
      passed.delete();
    endfunction

    // Verdicts of this cycle; returns 1 when a command failed
    function bit judge(longint now, bit pass);
      for (int k = 0; k < due.size(); k++) begin
        if (!passed[k] && due[k] == now) begin
          if (pass) begin
            passed[k] = 1'b1;
          end else begin
            dropped += longint'(due.size()) - longint'(k);
            while (due.size() > k) begin
              void'(data.pop_back());
              void'(due.pop_back());
              void'(passed.pop_back());
            end
            return 1'b1;
          end
        end
      end
      return 1'b0;
    endfunction

    function bit ready();
      return data.size() < REL_DEPTH;
    endfunction

    function void push(logic [127:0] command, longint now);
      data.push_back(command);
      due.push_back(now + longint'(DONE_DELAY));
      passed.push_back(1'b0);
    endfunction

    // The pair's offer in this cycle; returns what was wrong, if anything
    function string offer(logic valid, logic ready, logic [127:0] command);
      if (data.size() == 0 || !passed[0]) begin
        if (valid !== 1'b0)
          return $sformatf(
              "%s offered without a passing comparison four cycles after the plain copy's", name);
        return "";
      end
      if (valid !== 1'b1) return $sformatf("%s that passed its comparison not offered", name);
      if (command !== data[0])
        return $sformatf("%s %h offered, the plain copy's %h", name, command, data[0]);
      if (ready) begin
        void'(data.pop_front());
        void'(due.pop_front());
        void'(passed.pop_front());
        offered++;
      end
      return "";
    endfunction
  endclass

  release_model fill_model = new("fill");
  release_model drn_model = new("drain");
  logic model_fill_ready;
  logic model_drn_ready;

  assign ref_fill_ready = SAFETY ? model_fill_ready : fill_ready;
  assign ref_drn_ready  = SAFETY ? model_drn_ready : drn_ready;

  always @(posedge clk) begin
    bit pass;
    bit fill_reject;
    bit drn_reject;
    bit fill_empty;
    bit drn_empty_model;
    logic [127:0] dut_fill;
    logic [127:0] dut_drn;
    logic [127:0] ref_fill;
    logic [127:0] ref_drn;
    string report;
    dut_fill = 128'({fill_kind, fill_buf, fill_kv_head, fill_block, fill_tile, fill_epoch});
    ref_fill = 128'({
      ref_fill_kind, ref_fill_buf, ref_fill_kv_head, ref_fill_block, ref_fill_tile, ref_fill_epoch
    });
    dut_drn = 128'({drn_bank, drn_sub, drn_head, drn_row_pos, drn_rows, drn_empty, drn_block_last});
    ref_drn = 128'({
      ref_drn_bank,
      ref_drn_sub,
      ref_drn_head,
      ref_drn_row_pos,
      ref_drn_rows,
      ref_drn_empty,
      ref_drn_block_last
    });
    if (!SAFETY) begin
      model_fill_ready <= 1'b1;
      model_drn_ready  <= 1'b1;
    end else if (!rst_n) begin
      fill_model.clear();
      drn_model.clear();
      model_fill_ready <= 1'b1;
      model_drn_ready  <= 1'b1;
    end else begin
      fill_empty = fill_model.data.size() == 0;
      drn_empty_model = drn_model.data.size() == 0;
      if (seq_idle !== (ref_seq_idle && (job_abort || (fill_empty && drn_empty_model))))
        fail($sformatf("seq_idle %0d with the plain copy's %0d and queues empty %0d %0d", seq_idle,
                       ref_seq_idle, fill_empty, drn_empty_model));

      pass = !ls_mismatch && !act_blocked;
      fill_reject = fill_model.judge(cycle, pass);
      drn_reject  = drn_model.judge(cycle, pass);

      // Offers, none in a cycle of eng_clear
      if (eng_clear) begin
        if (fill_valid !== 1'b0 || drn_valid !== 1'b0) fail("command offered at eng_clear");
      end else begin
        report = fill_model.offer(fill_valid, fill_ready, dut_fill);
        if (report != "") fail(report);
        report = drn_model.offer(drn_valid, drn_ready, dut_drn);
        if (report != "") fail(report);
      end

      // The plain copy's commands
      if (eng_clear) begin
        fill_model.clear();
        drn_model.clear();
      end else begin
        if (ref_fill_valid && ref_fill_ready && !fill_reject) fill_model.push(ref_fill, cycle);
        if (ref_drn_valid && ref_drn_ready && !drn_reject) drn_model.push(ref_drn, cycle);
      end
      model_fill_ready <= fill_model.ready();
      model_drn_ready  <= drn_model.ready();
    end
  end

  // The shadow leaves reset RZF_LS_DELAY edges after rst_n, and with it
  always @(posedge clk) begin
    rst_hist <= {rst_hist[0], rst_n};
  end

  generate
    if (SAFETY) begin : g_shadow_reset
      logic shadow_rst_n;
      logic shadow_rst_q;
      assign shadow_rst_n = u_dut.g_pair.sh_rst_n;
      always @(posedge clk) begin
        shadow_rst_q <= shadow_rst_n;
        if (cycle > 2 && shadow_rst_n !== (rst_n && rst_hist[0] && rst_hist[1]))
          fail($sformatf(
               "shadow reset %0d with rst_n %0d, one edge ago %0d, two edges ago %0d",
               shadow_rst_n,
               rst_n,
               rst_hist[0],
               rst_hist[1]
               ));
        // The history flops start from random values, so count from cycle 3
        if (cycle > 2 && shadow_rst_n && !shadow_rst_q) shadow_releases++;
        if (cycle > 2 && rst_hist[0] && !rst_hist[1]) reset_releases++;
      end
    end
  endgenerate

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
  longint stall_counts[3];

  // Refetch stand-in of the fault manager: the buffer, the contents and epoch
  // its fill must carry, and when the done pulse is due
  bit rf_active;
  bit rf_moves;
  bit rf_free_req;
  bit rf_kv;
  logic [1:0] rf_buf;
  bit rf_fill_seen;
  int rf_pending_first;

  // Fills the plain copy has made that the pair has not yet handed out
  longint fills_made;
  longint fills_taken;
  longint st_pulse_at;
  longint first_fill_at;
  longint first_drain_at;

  always @(posedge clk) begin
    if (fill_valid && first_fill_at < 0) first_fill_at = cycle;
    if (drn_valid && first_drain_at < 0) first_drain_at = cycle;
  end

  always @(posedge clk) begin
    if (!rst_n || eng_clear) begin
      fills_made  <= 0;
      fills_taken <= 0;
    end else begin
      if (ref_fill_valid && ref_fill_ready) fills_made <= fills_made + 1;
      if (fill_valid && fill_ready) fills_taken <= fills_taken + 1;
    end
  end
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

  // Abort stand-in of the job queue: the normalizer and then the read DMA
  // close, and the slices issued and not yet committed are counted
  bit drains_closed = 1'b0;
  bit fills_closed = 1'b0;
  longint uncommitted;
  longint last_commit_cycle;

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
    rf_pending_first = 0;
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
      // first fill after a refetch is the refetch, unless requests were
      // already made when the refetch arrived: the one on offer at the
      // sequencer and those in the pair's release queue.
      if (flt_refetch && rf_active)
        rf_pending_first = int'(fills_made - fills_taken) + int'(ref_fill_valid);
      if (fill_valid && fill_ready && rf_active && !rf_fill_seen && rf_pending_first == 0) begin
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
        if (rf_pending_first > 0) rf_pending_first--;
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
      // the cycle the refetch arrives, the buffer keeps its epoch. A release
      // in the cycle the refetch fill is answered ends it one cycle sooner.
      if (rf_active && (rf_done_due < 0 || rf_done_due > cycle + 1) &&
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
        rf_pending_first = 0;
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

  // A job with an injection ends on the plain copy's seq_done, which the pair
  // must not pass on
  function automatic bit job_over();
    if (inj_mode == INJ_NONE) return seq_done;
    return ref_done_at >= 0 && cycle >= ref_done_at + 8;
  endfunction

  // After a mismatch the engine is cleared, as the job queue does in a
  // restart, and the shadow must agree again from then on
  task automatic resync();
    repeat (8) @(posedge clk);
    eng_clear <= 1'b1;
    @(posedge clk);
    eng_clear <= 1'b0;
    repeat (8) @(posedge clk);
    mismatch_allowed = 1'b0;
    inj_mode = INJ_NONE;
    inj_job_start = -1;
    next_tag = '0;
  endtask

  task automatic check_injection(string what);
    if (!inj_sent) begin
      fail($sformatf("%s: injection not sent", what));
    end else if (mismatch_first < 0) begin
      fail($sformatf("%s: no ls_mismatch", what));
    end else if (inj_selftest ?
                 mismatch_first != inj_cycle + CMP_LAT + 1 || mismatch_cycles != SELFTEST_HIGH :
                 inj_mode == INJ_SHADOW ? mismatch_first < inj_cycle + CMP_LAT :
                 mismatch_first != inj_cycle + CMP_LAT || mismatch_cycles != 1) begin
      fail($sformatf(
           "%s: ls_mismatch first at +%0d for %0d cycles",
           what,
           mismatch_first - inj_cycle,
           mismatch_cycles
           ));
    end else begin
      $display("%-28s ls_mismatch at +%0d, %0d cycles, %0d seq_done passed", what,
               mismatch_first - inj_cycle, mismatch_cycles, pair_dones);
    end
    if (pair_dones != 0) fail($sformatf("%s: seq_done passed after a mismatch", what));
  endtask

  // One injection while the pair is idle
  // The self-test walk of a healthy comparator holds ls_mismatch from its
  // cycle 3 to cycle 66 + GROUPS, with 10 groups of 64 over the 625 bits
  localparam longint SELFTEST_HIGH = 64 + 10;
  bit inj_selftest = 1'b0;

  task automatic idle_injection(string what, int kind);
    inj_mode = kind;
    inj_selftest = kind != INJ_SHADOW && kind != INJ_CMP;
    mismatch_allowed = 1'b1;
    mismatch_first = -1;
    mismatch_cycles = 0;
    pair_dones = 0;
    inj_sent = 1'b1;
    repeat (4) @(posedge clk);
    if (kind == INJ_SHADOW) ls_inject_shadow <= 1'b1;
    else if (kind == INJ_CMP) ls_inject_cmp <= 1'b1;
    else ls_selftest <= 1'b1;
    @(posedge clk);
    ls_selftest <= 1'b0;
    inj_cycle = cycle;
    repeat (300) @(posedge clk);
    if (kind != INJ_SHADOW) inj_mode = INJ_CMP;
    check_injection(what);
    inj_selftest = 1'b0;
    resync();
  endtask

  localparam longint RESTART_WAIT_LIMIT = 20000;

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

  // The job queue's abort with the normalizer and then the read DMA closed
  // first, so drains and fills wait in both release queues (or on offer without the
  // safety layer) and are never taken. seq_idle must rise once the slices in
  // flight have committed, fall while job_abort is low, as after the error
  // drain of a fatal fault, and rise again when it returns. The clear drops
  // every queued command.
  task automatic abort_job(job_t j);
    longint waited;
    longint in_flight;
    drains_closed = 1'b1;
    waited = 0;
    while (!(drn_valid && (!SAFETY || drn_model.data.size() > 1)) && waited < 50_000) begin
      @(posedge clk);
      waited++;
    end
    fills_closed = 1'b1;
    waited = 0;
    while (!(fill_valid && (!SAFETY || fill_model.data.size() > 1)) && waited < 2_000) begin
      @(posedge clk);
      waited++;
    end
    if (!fill_valid || !drn_valid) fail("no fill and drain on offer to abort with");
    if (seq_idle) fail("idle with fills and drains queued before the abort");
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
    if (SAFETY && (fill_model.data.size() < 2 || drn_model.data.size() < 2))
      fail("release queues emptied in the abort");
    $display("%-28s aborted with %0d slices in flight, %0d fills and %0d drains queued", j.name,
             in_flight, fill_model.data.size(), drn_model.data.size());
    $display("%-28s idle %0d cycles after the last commit", j.name, cycle - last_commit_cycle);
    repeat (10) begin
      @(posedge clk);
      if (!seq_idle) fail("idle fell in the abort");
    end
    job_abort <= 1'b0;
    @(posedge clk);
    repeat (5) begin
      @(posedge clk);
      if (seq_idle) fail("idle with commands queued and no abort");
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
    slices_out.delete();
    fills_out.delete();
    drains_out.delete();
    clear_tracking();
    exp_slices.delete();
    exp_drains.delete();
    exp_kv_fills.delete();
    exp_q_fills.delete();
    next_tag = '0;
    repeat (4) @(posedge clk);
    if (!seq_idle) fail("not idle after eng_clear");
  endtask

  task automatic run_job(job_t j);
    longint start;
    bit done;
    job = j;
    period = (j.d / 4 > MIN_PERIOD) ? j.d / 4 : MIN_PERIOD;
    clear_tracking();
    build_schedule();
    job_desc <= make_desc();
    if (j.selftest_lead >= 0) begin
      ls_selftest <= 1'b1;
      @(posedge clk);
      ls_selftest <= 1'b0;
      st_pulse_at = cycle;
      repeat (int'(j.selftest_lead)) @(posedge clk);
    end
    @(posedge clk);
    job_active <= 1'b1;
    job_start  <= 1'b1;
    @(posedge clk);
    job_start <= 1'b0;
    start = cycle;
    done = 1'b0;
    inj_job_start = start;
    inj_sent = 1'b0;
    pair_dones = 0;
    ref_done_at = -1;
    mismatch_first = -1;
    mismatch_cycles = 0;
    while (!done && !job_over() && cycle - start < JOB_TIMEOUT) begin
      @(posedge clk);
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

      if (j.abort_at > 0 && cycle - start >= j.abort_at) begin
        abort_job(j);
        done = 1'b1;
      end

      // An engine clear in the cycle after a commit of the plain copy, as in
      // a restart; the commit must not leave the pair
      if (j.clear_at > 0 && cycle - start >= j.clear_at && ref_cmt_valid) begin
        longint drops;
        drops = act_clear_drops;
        eng_clear <= 1'b1;
        @(posedge clk);
        eng_clear  <= 1'b0;
        job_active <= 1'b0;
        repeat (8) @(posedge clk);
        clear_tracking();
        exp_slices.delete();
        exp_drains.delete();
        exp_kv_fills.delete();
        exp_q_fills.delete();
        if (!seq_idle) fail("not idle after eng_clear");
        if (act_clear_drops == drops) fail("no commit dropped at the eng_clear");
        $display("%-28s eng_clear after %0d cycles, %0d commits dropped", j.name,
                 cycle - start, act_clear_drops - drops);
        done = 1'b1;
      end

      // After a mismatch in mid-job the pair lets no fill or drain go, so the
      // job ends as in a restart: the fault manager waits for the drains that
      // left the pair, and the job queue clears the engine
      if (SAFETY && inj_mode != INJ_NONE && mismatch_first >= 0 && ref_done_at < 0 &&
          cycle >= mismatch_first + 3) begin
        longint wait_start;
        wait_start = cycle;
        while (!seq_drains_idle && cycle - wait_start < RESTART_WAIT_LIMIT) @(posedge clk);
        if (!seq_drains_idle) fail("drains that left the pair still outstanding after the mismatch");
        wait_start = cycle;
        repeat (6) @(posedge clk);

        // The arrays and DMAs are cleared too, so their stand-ins answer
        // nothing more, also for a slice, fill or drain taken in the cycle
        // of the clear
        eng_clear <= 1'b1;
        slices_out.delete();
        fills_out.delete();
        drains_out.delete();
        @(posedge clk);
        eng_clear  <= 1'b0;
        job_active <= 1'b0;
        @(posedge clk);
        slices_out.delete();
        fills_out.delete();
        drains_out.delete();
        repeat (7) @(posedge clk);
        clear_tracking();
        exp_slices.delete();
        exp_drains.delete();
        exp_kv_fills.delete();
        exp_q_fills.delete();
        if (!seq_idle) fail("not idle after the restart's eng_clear");
        $display("%-28s drains idle %0d cycles after the mismatch, then eng_clear", j.name,
                 wait_start - mismatch_first);
        done = 1'b1;
      end
    end
    if (done) return;
    if (inj_mode == INJ_NONE && !seq_done) fail("no seq_done before the time-out");
    if (inj_mode != INJ_NONE && ref_done_at < 0) fail("no seq_done of the plain copy");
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

  // A job taken some cycles after a self-test pulse. Its first fill and its
  // first drain leave the pair only after the window.
  localparam longint FIRST_FILL_LAG = longint'(ST_CYCLES) + longint'(DONE_DELAY);

  task automatic selftest_job(longint lead, bit empty_block);
    job_t j;
    longint mismatches;
    j = base_job(empty_block ? "selftest_then_empty_block" : $sformatf("selftest_then_job_%0d", lead));
    j.d = 32;
    j.len_q = 64;
    j.len_k = 64;
    if (empty_block) begin
      j.causal = 1'b1;
      j.offset = -128;
      j.len_q = 256;
    end
    j.selftest_lead = lead;
    mismatches = mismatch_total;
    mismatch_allowed = 1'b1;
    first_fill_at = -1;
    first_drain_at = -1;
    run_job(j);
    mismatch_allowed = 1'b0;
    if (mismatch_total - mismatches != SELFTEST_HIGH)
      fail($sformatf("%0d mismatch cycles during the job, the walk's %0d",
                     mismatch_total - mismatches, SELFTEST_HIGH));
    if (first_fill_at < st_pulse_at + FIRST_FILL_LAG)
      fail($sformatf("first fill offered %0d cycles after the self-test pulse",
                     first_fill_at - st_pulse_at));
    if (first_drain_at < st_pulse_at + FIRST_FILL_LAG)
      fail($sformatf("first drain offered %0d cycles after the self-test pulse",
                     first_drain_at - st_pulse_at));
    $display("%-28s first fill %0d and first drain %0d cycles after the self-test pulse", j.name,
             first_fill_at - st_pulse_at, first_drain_at - st_pulse_at);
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
    j.fill_lat_min = 20;
    j.fill_lat_max = 260;
    j.drain_lat_min = 10;
    j.drain_lat_max = 120;
    j.oa_latency = 90;
    j.stale_dones = 1'b1;
    j.check_bubble = 1'b0;
    j.reset_at = 0;
    j.clear_at = 0;
    j.refetches = 0;
    j.selftest_lead = -1;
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
    ls_selftest = 1'b0;
    ls_inject_cmp = 1'b0;
    ls_inject_shadow = 1'b0;
    inj_mode = INJ_NONE;
    inj_job_start = -1;
    inj_sent = 1'b0;
    mismatch_allowed = 1'b0;
    mismatch_total = 0;
    mismatch_first = -1;
    mismatch_cycles = 0;
    shadow_releases = 0;
    reset_releases = 0;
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

    // Reset in mid-job, then a full job again
    j = base_job("reset_mid_job");
    j.len_q = 256;
    j.len_k = 256;
    j.reset_at = 3000;
    run_job(j);
    next_tag = '0;
    if (SAFETY) begin
      j = base_job("clear_mid_job");
      j.len_q = 256;
      j.len_k = 256;
      j.clear_at = 2000;
      run_job(j);
      next_tag = '0;
    end
    j = base_job("after_reset");
    j.causal = 1'b1;
    j.len_q = 200;
    j.len_k = 200;
    run_job(j);

    // Injections: the comparator input at several points of a job and at
    // the main copy's seq_done, the shadow's input at several points and
    // while idle, and the self-test. Each job must end without seq_done.
    if (SAFETY) begin
      automatic longint cmp_points[3] = '{40, 500, 900};
      automatic longint shadow_points[3] = '{5, 300, 800};
      automatic int command_modes[2] = '{INJ_CMP_AT_FILL, INJ_CMP_AT_DRAIN};
      automatic string command_names[2] = '{"inject_cmp_at_fill", "inject_cmp_at_drain"};
      if (reset_releases == 0 || shadow_releases != reset_releases)
        fail($sformatf("%0d shadow reset releases for %0d of rst_n", shadow_releases, reset_releases
             ));
      else
        $display("%-28s %0d releases, each two edges after rst_n", "shadow_reset", shadow_releases);
      foreach (cmp_points[k]) begin
        j = base_job($sformatf("inject_cmp_at_%0d", cmp_points[k]));
        inj_mode = INJ_CMP;
        inj_offset = cmp_points[k];
        mismatch_allowed = 1'b1;
        run_job(j);
        check_injection(j.name);
        resync();
      end
      // A comparator flip that fails the comparison of a fill and of a
      // drain: the command must never leave the pair
      foreach (command_modes[k]) begin
        j = base_job(command_names[k]);
        inj_mode = command_modes[k];
        inj_offset = 300;
        mismatch_allowed = 1'b1;
        run_job(j);
        inj_mode = INJ_CMP;
        check_injection(j.name);
        resync();
      end
      j = base_job("inject_cmp_at_seq_done");
      inj_mode = INJ_CMP_AT_DONE;
      mismatch_allowed = 1'b1;
      run_job(j);
      inj_mode = INJ_CMP;
      check_injection(j.name);
      resync();
      foreach (shadow_points[k]) begin
        j = base_job($sformatf("inject_shadow_at_%0d", shadow_points[k]));
        j.causal = k == 2;
        inj_mode = INJ_SHADOW;
        inj_offset = shadow_points[k];
        mismatch_allowed = 1'b1;
        run_job(j);
        check_injection(j.name);
        resync();
      end
      idle_injection("inject_shadow_idle", INJ_SHADOW);
      idle_injection("inject_cmp_idle", INJ_CMP);
      idle_injection("selftest_idle", INJ_NONE);

      // A job taken during the walk runs to its end. Its fills and drains
      // wait for the window, and the walk's mismatches block nothing after
      // it.
      selftest_job(0, 1'b0);
      selftest_job(13, 1'b0);
      selftest_job(30, 1'b0);

      // The pair agrees again after the clears
      j = base_job("after_injections");
      j.kv_heads = 2;
      j.len_q = 200;
      j.len_k = 150;
      j.refetches = 4;
      run_job(j);

      // The first block of this one has no key tiles, so it drains without
      // a fill
      selftest_job(0, 1'b1);
      $display("%-28s %0d mismatch cycles in all, none without a fault", "summary", mismatch_total);
    end

    // Aborts with fills and drains left queued, then a full job again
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

    $display("%-28s %0d commits and %0d bank releases passed, each as expected", "compared_actions",
             act_commits, act_releases);
    if (SAFETY) begin
      $display("%-28s %0d fills and %0d drains offered, %0d and %0d dropped, each as expected",
               "released_commands", fill_model.offered, drn_model.offered, fill_model.dropped,
               drn_model.dropped);
      if (fill_model.offered == 0 || drn_model.offered == 0)
        fail("no fill or no drain left the release queues");
      if (fill_model.dropped == 0 || drn_model.dropped == 0)
        fail("no fill or no drain dropped after a mismatch");
    end

    if (errors == 0) $display("PASS tb_seq_pair");
    else $display("FAIL tb_seq_pair: %0d errors", errors);
    $finish;
  end

endmodule
