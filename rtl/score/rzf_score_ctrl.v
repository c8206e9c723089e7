// Score array control. Accepted slices wait in a four-entry queue, and a read
// cursor walks the queue asking for one Q word (four rows of one chunk) a
// cycle into a pair of staging buffers. The feed starts a buffer once all
// sixteen rows of its chunk have landed and spends four cycles on it. A K tile
// command loads its operand set through the K read port once no queued slice
// still needs the set's old tile, followed with the safety layer by the
// tile's ksum, kabs and flag words. A flush drops every slice and tile command
// and leaves both sets unloaded.
module rzf_score_ctrl #(
    parameter RZF_HAS_SAFETY = 1
) (
    clk,
    rst_n,
    eng_clear,
    flt_flush,
    job_desc,
    slc_valid,
    slc_ready,
    slc_cmd,
    ktile_valid,
    ktile_ready,
    ktile_slot,
    ktile_opset,
    q_rd_en,
    q_rd_buf,
    q_rd_addr,
    q_rd_gnt,
    k_rd_en,
    k_rd_slot,
    k_rd_pair,
    k_rd_gnt,
    sa_land_valid,
    sa_land_buf,
    sa_land_group,
    sa_kland_valid,
    sa_kland_set,
    sa_kland_key,
    sa_kland_pair,
    sa_sland_valid,
    sa_sland_kind,
    sa_sland_index,
    sa_fc_valid,
    sa_fc_first,
    sa_fc_buf,
    sa_fc_step,
    sa_fc_set,
    sa_fc_group,
    sa_fc_set_next,
    sa_fc_group_next,
    sa_bank_free,
    sa_alloc_valid,
    sa_alloc_bank,
    sa_alloc_cmd,
    sa_cap_first,
    sa_cap_second,
    sa_cap_bank,
    sa_cap_flag,
    sa_cap_flag_bank
);
  `include "rzf_params.vh"
  `include "rzf_desc.vh"

  localparam QUEUE_W = 2;
  localparam QUEUE = 1 << QUEUE_W;
  localparam CHUNK_W = 3;  // chunk of 16 elements within d
  localparam CHUNK_SHIFT = 4;
  localparam GROUP_W = 2;  // four-row group within a sub-block
  localparam STEP_W = 2;  // four-element step within a chunk
  localparam ELEM_GROUP_W = CHUNK_W + STEP_W;
  localparam SEQ_W = 2;  // chunk sequence number, two buffers in flight
  localparam LAND_W = 3;  // landed four-row groups of a staged chunk
  localparam [LAND_W-1:0] LAND_FULL = 3'd4;
  localparam KEY_W = 4;
  localparam KPAIR_W = 2;  // 32-element pair within a key
  localparam KPAIR_SHIFT = 5;
  localparam [1:0] K_PAIR_BASE = 2'b00;  // K key j starts at word pair 4j
  localparam SETS = 2;
  localparam STAGE_BUFS = 2;
  localparam BANKS = 2;
  localparam LAT = RZF_SPAD_RD_LAT;
  // The PE shows a slice's two partial sums 5 and 6 cycles after its last
  // feed-control cycle (feed register, three dot4 stages, two adder stages).
  localparam CAP_FIRST = 5;
  localparam CAP_SECOND = 6;
  // The row drivers hold a slice's last element group 1 cycle after the
  // feed-control cycle, so its Q row flags are complete one cycle later.
  localparam CAP_FLAG = 2;
  // Tile load parts, the K words and then the ksum, kabs and flag words
  localparam PART_W = 2;
  localparam SUM_PARTS = 3;
  localparam [PART_W-1:0] PART_K = 2'd0;
  localparam INDEX_W = 3;
  localparam integer KSUM_PAIR_INT = RZF_SLOT_KSUM_WORD / 2;
  localparam integer KABS_PAIR_INT = RZF_SLOT_KABS_WORD / 2;
  localparam integer FLAG_PAIR_INT = RZF_SLOT_FLAG_WORD / 2;
  localparam [RZF_SLOT_PAIR_W-1:0] KSUM_PAIR = KSUM_PAIR_INT[RZF_SLOT_PAIR_W-1:0];
  localparam [RZF_SLOT_PAIR_W-1:0] KABS_PAIR = KABS_PAIR_INT[RZF_SLOT_PAIR_W-1:0];
  localparam [RZF_SLOT_PAIR_W-1:0] FLAG_PAIR = FLAG_PAIR_INT[RZF_SLOT_PAIR_W-1:0];
  localparam D_LSB = RZF_DW_FLAGS * RZF_DESC_WORD_W + RZF_DF_D_LSB;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire flt_flush;
  // Only the head dimension is used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [RZF_DESC_W-1:0] job_desc;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire slc_valid;
  output wire slc_ready;
  input wire [RZF_CMD_W-1:0] slc_cmd;
  input wire ktile_valid;
  output wire ktile_ready;
  input wire [RZF_SLOT_W-1:0] ktile_slot;
  input wire ktile_opset;
  output wire q_rd_en;
  output wire q_rd_buf;
  output wire [RZF_BANK_ADDR_W-1:0] q_rd_addr;
  input wire q_rd_gnt;
  output wire k_rd_en;
  output wire [RZF_SLOT_W-1:0] k_rd_slot;
  output wire [RZF_SLOT_PAIR_W-1:0] k_rd_pair;
  input wire k_rd_gnt;
  output wire sa_land_valid;
  output wire sa_land_buf;
  output wire [GROUP_W-1:0] sa_land_group;
  output wire sa_kland_valid;
  output wire sa_kland_set;
  output wire [KEY_W-1:0] sa_kland_key;
  output wire [KPAIR_W-1:0] sa_kland_pair;
  output wire sa_sland_valid;
  output wire [PART_W-1:0] sa_sland_kind;
  output wire [INDEX_W-1:0] sa_sland_index;
  output reg sa_fc_valid;
  output reg sa_fc_first;
  output reg sa_fc_buf;
  output reg [STEP_W-1:0] sa_fc_step;
  output reg sa_fc_set;
  output wire [ELEM_GROUP_W-1:0] sa_fc_group;
  output wire sa_fc_set_next;
  output wire [ELEM_GROUP_W-1:0] sa_fc_group_next;
  input wire [BANKS-1:0] sa_bank_free;
  output wire sa_alloc_valid;
  output wire sa_alloc_bank;
  output wire [RZF_CMD_W-1:0] sa_alloc_cmd;
  output wire sa_cap_first;
  output wire sa_cap_second;
  output wire sa_cap_bank;
  output wire sa_cap_flag;
  output wire sa_cap_flag_bank;

  // Chunks per slice from the head dimension
  wire [RZF_D_W-1:0] sa_d = job_desc[D_LSB+:RZF_D_W];
  // d / 16 - 1, where d = 128 wraps to 8 - 1 = 7 in three bits
  wire [CHUNK_W-1:0] sa_last_chunk = sa_d[CHUNK_SHIFT+:CHUNK_W] - 1'b1;
  wire [KPAIR_W:0] sa_kpairs = sa_d[RZF_D_W-1:KPAIR_SHIFT] + {{KPAIR_W{1'b0}}, |sa_d[KPAIR_SHIFT-1:0]};

  // Slice queue

  reg [RZF_CMD_W-1:0] sa_queue_cmd[0:QUEUE-1];
  reg [QUEUE-1:0] sa_queue_gen;
  reg [QUEUE_W:0] sa_queue_head;
  reg [QUEUE_W:0] sa_queue_read;
  reg [QUEUE_W:0] sa_queue_tail;
  reg [SETS-1:0] sa_set_gen;  // generation of the latest tile command per set
  reg [SETS-1:0] sa_set_have;  // generation the set holds
  wire [SETS-1:0] sa_set_ready;

  wire sa_queue_full = (sa_queue_tail[QUEUE_W-1:0] == sa_queue_head[QUEUE_W-1:0]) &
      (sa_queue_tail[QUEUE_W] != sa_queue_head[QUEUE_W]);
  wire sa_slc_fire = slc_valid & slc_ready;
  wire sa_slc_opset = slc_cmd[RZF_CMD_OPSET_BIT];

  // No transfer is accepted until the first clock edge after reset
  reg sa_alive;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_alive <= 1'b0;
    end else begin
      sa_alive <= 1'b1;
    end
  end

  // Nothing is taken in the cycle of a flush, which drops every slice
  wire sa_clear = eng_clear | flt_flush;
  assign slc_ready = ~sa_queue_full & sa_alive & ~flt_flush;

  always @(posedge clk) begin
    if (sa_slc_fire) begin
      sa_queue_cmd[sa_queue_tail[QUEUE_W-1:0]] <= slc_cmd;
    end
  end

  // Q reads

  reg [CHUNK_W-1:0] sa_rd_chunk;
  reg [GROUP_W-1:0] sa_rd_group;
  reg [SEQ_W-1:0] sa_rd_seq;
  reg [SEQ_W-1:0] sa_feed_seq;

  wire [QUEUE_W-1:0] sa_rd_entry = sa_queue_read[QUEUE_W-1:0];
  wire [RZF_CMD_W-1:0] sa_rd_cmd = sa_queue_cmd[sa_rd_entry];
  wire [SEQ_W-1:0] sa_rd_ahead = sa_rd_seq - sa_feed_seq;
  wire sa_rd_pending = sa_queue_read != sa_queue_tail;
  // The buffer that chunk rd_seq lands in must have started feeding the
  // chunk before it, two sequence numbers back.
  wire sa_rd_room = sa_rd_ahead <= {{(SEQ_W - 1) {1'b0}}, 1'b1};
  wire sa_rd_fire = q_rd_en & q_rd_gnt;
  wire sa_rd_chunk_done = sa_rd_group == {GROUP_W{1'b1}};
  wire sa_rd_slice_done = sa_rd_chunk_done & (sa_rd_chunk == sa_last_chunk);

  assign q_rd_en   = sa_rd_pending & sa_rd_room;
  assign q_rd_buf  = sa_rd_cmd[RZF_CMD_QBUF_BIT];
  assign q_rd_addr = {sa_rd_cmd[RZF_CMD_SUB_LSB+:RZF_SUB_W], sa_rd_group, sa_rd_chunk};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_rd_chunk <= {CHUNK_W{1'b0}};
      sa_rd_group <= {GROUP_W{1'b0}};
      sa_rd_seq   <= {SEQ_W{1'b0}};
    end else if (sa_clear) begin
      sa_rd_chunk <= {CHUNK_W{1'b0}};
      sa_rd_group <= {GROUP_W{1'b0}};
      sa_rd_seq   <= {SEQ_W{1'b0}};
    end else if (sa_rd_fire) begin
      sa_rd_group <= sa_rd_group + 1'b1;
      if (sa_rd_chunk_done) begin
        sa_rd_seq   <= sa_rd_seq + 1'b1;
        sa_rd_chunk <= sa_rd_slice_done ? {CHUNK_W{1'b0}} : sa_rd_chunk + 1'b1;
      end
    end
  end

  // Staged chunk tags, written with the first read of the chunk
  reg [QUEUE_W-1:0] sa_tag_entry[0:STAGE_BUFS-1];
  reg [CHUNK_W-1:0] sa_tag_chunk[0:STAGE_BUFS-1];
  reg [STAGE_BUFS-1:0] sa_tag_last;

  always @(posedge clk) begin
    if (sa_rd_fire && sa_rd_group == {GROUP_W{1'b0}}) begin
      sa_tag_entry[sa_rd_seq[0]] <= sa_rd_entry;
      sa_tag_chunk[sa_rd_seq[0]] <= sa_rd_chunk;
      sa_tag_last[sa_rd_seq[0]]  <= sa_rd_chunk == sa_last_chunk;
    end
  end

  // Reads in flight, landing LAT cycles after the grant
  reg [LAT-1:0] sa_land_pipe_valid;
  reg [LAT-1:0] sa_land_pipe_buf;
  reg [GROUP_W*LAT-1:0] sa_land_pipe_group;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_land_pipe_valid <= {LAT{1'b0}};
    end else if (sa_clear) begin
      sa_land_pipe_valid <= {LAT{1'b0}};
    end else begin
      sa_land_pipe_valid <= {sa_land_pipe_valid[LAT-2:0], sa_rd_fire};
    end
  end

  always @(posedge clk) begin
    sa_land_pipe_buf   <= {sa_land_pipe_buf[LAT-2:0], sa_rd_seq[0]};
    sa_land_pipe_group <= {sa_land_pipe_group[GROUP_W*(LAT-1)-1:0], sa_rd_group};
  end

  assign sa_land_valid = sa_land_pipe_valid[LAT-1];
  assign sa_land_buf   = sa_land_pipe_buf[LAT-1];
  assign sa_land_group = sa_land_pipe_group[GROUP_W*LAT-1-:GROUP_W];

  // Feed

  reg [LAND_W-1:0] sa_landed[0:STAGE_BUFS-1];
  reg sa_phase;
  reg [CHUNK_W-1:0] sa_fc_chunk;
  reg sa_fc_last;
  reg sa_alloc_ptr;

  wire sa_next_buf = sa_feed_seq[0];
  wire [QUEUE_W-1:0] sa_next_entry = sa_tag_entry[sa_next_buf];
  wire [RZF_CMD_W-1:0] sa_next_cmd = sa_queue_cmd[sa_next_entry];
  wire sa_next_set = sa_next_cmd[RZF_CMD_OPSET_BIT];
  wire sa_next_last = sa_tag_last[sa_next_buf];
  wire sa_next_set_ok = sa_set_ready[sa_next_set] & (sa_queue_gen[sa_next_entry] == sa_set_have[sa_next_set]);
  wire sa_feed_free = ~sa_fc_valid | (sa_fc_step == {STEP_W{1'b1}});
  // Chunks start on even phase only, so every gap inside a slice is even and
  // each term still meets its own partial sum in the PE's two-slot loop.
  wire sa_feed_start = sa_feed_free & ~sa_phase & (sa_landed[sa_next_buf] == LAND_FULL) & sa_next_set_ok &
      (~sa_next_last | sa_bank_free[sa_alloc_ptr]);
  wire sa_retire = sa_feed_start & sa_next_last;

  assign sa_alloc_valid = sa_retire;
  assign sa_alloc_bank = sa_alloc_ptr;
  assign sa_alloc_cmd = sa_next_cmd;
  assign sa_fc_group = {sa_fc_chunk, sa_fc_step};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_phase <= 1'b0;
      sa_feed_seq <= {SEQ_W{1'b0}};
      sa_fc_valid <= 1'b0;
      sa_fc_step <= {STEP_W{1'b0}};
      sa_alloc_ptr <= 1'b0;
      sa_landed[0] <= {LAND_W{1'b0}};
      sa_landed[1] <= {LAND_W{1'b0}};
    end else if (sa_clear) begin
      sa_phase <= 1'b0;
      sa_feed_seq <= {SEQ_W{1'b0}};
      sa_fc_valid <= 1'b0;
      sa_fc_step <= {STEP_W{1'b0}};
      sa_alloc_ptr <= 1'b0;
      sa_landed[0] <= {LAND_W{1'b0}};
      sa_landed[1] <= {LAND_W{1'b0}};
    end else begin
      sa_phase <= ~sa_phase;

      // Landing counts, cleared as the buffer starts to feed
      if (sa_feed_start) begin
        sa_landed[sa_next_buf] <= {LAND_W{1'b0}};
      end
      if (sa_land_valid) begin
        sa_landed[sa_land_buf] <= sa_landed[sa_land_buf] + 1'b1;
      end

      if (sa_feed_start) begin
        sa_feed_seq <= sa_feed_seq + 1'b1;
        sa_fc_valid <= 1'b1;
        sa_fc_step  <= {STEP_W{1'b0}};
      end else if (sa_fc_valid) begin
        sa_fc_step  <= sa_fc_step + 1'b1;
        sa_fc_valid <= ~(sa_fc_step == {STEP_W{1'b1}});
      end

      if (sa_retire) begin
        sa_alloc_ptr <= ~sa_alloc_ptr;
      end
    end
  end

  always @(posedge clk) begin
    if (sa_feed_start) begin
      sa_fc_buf   <= sa_next_buf;
      sa_fc_set   <= sa_next_set;
      sa_fc_chunk <= sa_tag_chunk[sa_next_buf];
      sa_fc_last  <= sa_next_last;
    end
  end

  // The first two element groups of a slice start each partial sum from +0
  always @(*) begin
    sa_fc_first = (sa_fc_chunk == {CHUNK_W{1'b0}}) & ~sa_fc_step[1];
  end

  // Set and element group of the next cycle's feed, for the registered
  // tile-sum selects. They are only right when that cycle feeds.
  assign sa_fc_set_next = sa_feed_start ? sa_next_set : sa_fc_set;
  assign sa_fc_group_next = sa_feed_start ? {sa_tag_chunk[sa_next_buf], {STEP_W{1'b0}}} :
      {sa_fc_chunk, sa_fc_step + 1'b1};

  // Capture timing, counted from the slice's last feed-control cycle
  reg [CAP_SECOND-1:0] sa_cap_pipe_valid;
  reg [CAP_SECOND-1:0] sa_cap_pipe_bank;
  wire sa_fc_end = sa_fc_valid & sa_fc_last & (sa_fc_step == {STEP_W{1'b1}});
  reg sa_fc_bank;

  always @(posedge clk) begin
    if (sa_retire) begin
      sa_fc_bank <= sa_alloc_ptr;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_cap_pipe_valid <= {CAP_SECOND{1'b0}};
    end else if (sa_clear) begin
      sa_cap_pipe_valid <= {CAP_SECOND{1'b0}};
    end else begin
      sa_cap_pipe_valid <= {sa_cap_pipe_valid[CAP_SECOND-2:0], sa_fc_end};
    end
  end

  always @(posedge clk) begin
    sa_cap_pipe_bank <= {sa_cap_pipe_bank[CAP_SECOND-2:0], sa_fc_bank};
  end

  assign sa_cap_first = sa_cap_pipe_valid[CAP_FIRST-1];
  assign sa_cap_second = sa_cap_pipe_valid[CAP_SECOND-1];
  assign sa_cap_bank = sa_cap_pipe_bank[CAP_SECOND-1];
  assign sa_cap_flag = sa_cap_pipe_valid[CAP_FLAG-1];
  assign sa_cap_flag_bank = sa_cap_pipe_bank[CAP_FLAG-1];

  // K tile loads

  wire sa_kt_fire = ktile_valid & ktile_ready;
  // Load state for the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire sa_kt_pending;
  wire sa_kt_loading;
  /* verilator lint_on UNUSEDSIGNAL */
  wire sa_kt_set;
  wire sa_kt_done;
  wire sa_kland_any;

  // A queued slice of the set's previous generation still needs its tile
  wire [QUEUE_W:0] sa_queue_count = sa_queue_tail - sa_queue_head;
  reg sa_kt_old_user;
  reg [QUEUE_W-1:0] sa_kt_offset;
  integer entry;
  always @(*) begin
    sa_kt_old_user = 1'b0;
    for (entry = 0; entry < QUEUE; entry = entry + 1) begin
      sa_kt_offset = entry[QUEUE_W-1:0] - sa_queue_head[QUEUE_W-1:0];
      if ({1'b0, sa_kt_offset} < sa_queue_count && sa_queue_cmd[entry][RZF_CMD_OPSET_BIT] == sa_kt_set &&
          sa_queue_gen[entry] != sa_set_gen[sa_kt_set]) begin
        sa_kt_old_user = 1'b1;
      end
    end
  end

  // After the K words come d/16 pairs each of ksum and kabs and the flag pair
  wire [SUM_PARTS*INDEX_W-1:0] sa_sum_last = {{INDEX_W{1'b0}}, sa_last_chunk, sa_last_chunk};
  wire [SUM_PARTS*RZF_SLOT_PAIR_W-1:0] sa_sum_base = {FLAG_PAIR, KABS_PAIR, KSUM_PAIR};
  wire [PART_W-1:0] sa_kl_part;
  wire [KEY_W-1:0] sa_kl_key;
  wire [INDEX_W-1:0] sa_kl_index;

  rzf_tile_loader #(
      .KEY_W    (KEY_W),
      .PAIR_W   (KPAIR_W),
      .PART_W   (PART_W),
      .INDEX_W  (INDEX_W),
      .WORD_BASE(K_PAIR_BASE),
      .SUMS     (RZF_HAS_SAFETY)
  ) u_loader (
      .clk          (clk),
      .rst_n        (rst_n),
      .tl_clear     (sa_clear),
      .tl_restart   (1'b0),
      .tl_open      (sa_alive & ~flt_flush),
      .tile_valid   (ktile_valid),
      .tile_ready   (ktile_ready),
      .tile_slot    (ktile_slot),
      .tile_opset   (ktile_opset),
      .tl_start_ok  (~sa_kt_old_user),
      .tl_pairs     (sa_kpairs),
      .tl_sum_last  (sa_sum_last),
      .tl_sum_base  (sa_sum_base),
      .rd_en        (k_rd_en),
      .rd_slot      (k_rd_slot),
      .rd_pair      (k_rd_pair),
      .rd_gnt       (k_rd_gnt),
      .tl_pending   (sa_kt_pending),
      .tl_loading   (sa_kt_loading),
      .tl_set       (sa_kt_set),
      .tl_set_ready (sa_set_ready),
      .tl_done      (sa_kt_done),
      .tl_land_valid(sa_kland_any),
      .tl_land_part (sa_kl_part),
      .tl_land_key  (sa_kl_key),
      .tl_land_pair (sa_kland_pair),
      .tl_land_index(sa_kl_index)
  );

  assign sa_kland_valid = sa_kland_any & (sa_kl_part == PART_K);
  assign sa_kland_set   = sa_kt_set;
  assign sa_kland_key   = (sa_kl_part == PART_K) ? sa_kl_key : {1'b0, sa_kl_index};
  assign sa_sland_valid = sa_kland_any & (sa_kl_part != PART_K);
  assign sa_sland_kind  = sa_kl_part;
  assign sa_sland_index = sa_kland_key[INDEX_W-1:0];

  // Tile generations of the two sets
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_set_gen  <= {SETS{1'b0}};
      sa_set_have <= {SETS{1'b0}};
    end else if (sa_clear) begin
      sa_set_gen  <= {SETS{1'b0}};
      sa_set_have <= {SETS{1'b0}};
    end else begin
      if (sa_kt_fire) begin
        sa_set_gen[ktile_opset] <= ~sa_set_gen[ktile_opset];
      end
      if (sa_kt_done) begin
        sa_set_have[sa_kt_set] <= sa_set_gen[sa_kt_set];
      end
    end
  end

  // Queue pointers

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sa_queue_head <= {(QUEUE_W + 1) {1'b0}};
      sa_queue_read <= {(QUEUE_W + 1) {1'b0}};
      sa_queue_tail <= {(QUEUE_W + 1) {1'b0}};
      sa_queue_gen  <= {QUEUE{1'b0}};
    end else if (sa_clear) begin
      sa_queue_head <= {(QUEUE_W + 1) {1'b0}};
      sa_queue_read <= {(QUEUE_W + 1) {1'b0}};
      sa_queue_tail <= {(QUEUE_W + 1) {1'b0}};
      sa_queue_gen  <= {QUEUE{1'b0}};
    end else begin
      if (sa_slc_fire) begin
        sa_queue_tail <= sa_queue_tail + 1'b1;
        // A slice accepted together with a tile command for its set belongs
        // to the new tile, because the sequencer sends the command first.
        sa_queue_gen[sa_queue_tail[QUEUE_W-1:0]] <=
            sa_set_gen[sa_slc_opset] ^ (sa_kt_fire & (ktile_opset == sa_slc_opset));
      end
      if (sa_rd_fire && sa_rd_slice_done) begin
        sa_queue_read <= sa_queue_read + 1'b1;
      end
      if (sa_retire) begin
        sa_queue_head <= sa_queue_head + 1'b1;
      end
    end
  end

endmodule
