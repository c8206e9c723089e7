// Checksum branch of the read DMA. It takes the read data from an R
// register of its own at the port, with an unpacker and an E4M3 converter
// of its own, which move in step with the data branch because they see the
// same beats, tracker fields and ready. Each K/V fill holds one of three accumulator sets from planning
// to fill_done, so three tiles can be in flight. Two copies of the
// accumulators take the same units; the finisher reads both pair by pair,
// and a difference makes it fetch the tile again, which this block hands to
// the K/V planner with the fill's own head, block and tile.
module rzf_rdma_sum #(
    parameter FP8 = 1
) (
    clk,
    rst_n,
    eng_clear,
    cfg_k_byte,
    cfg_v_byte,
    in_valid,
    in_id,
    in_id_hot,
    hot_push,
    hot_in,
    hot_pop,
    in_data,
    in_resp,
    in_last,
    init_valid,
    init_id,
    init_chain_only,
    init_desc,
    init_fill,
    init_kind,
    init_pos,
    init_unit,
    init_upr,
    init_full,
    init_tail,
    init_dest,
    init_dest_row,
    init_row_pitch,
    init_unit_pitch,
    init_rows,
    init_qrow,
    fill_drop,
    unit_ready,
    ready,
    alloc,
    alloc_fill,
    alloc_kv_head,
    alloc_block,
    alloc_tile,
    set_free,
    refetch,
    refetch_fill,
    plan_valid,
    plan_take,
    plan_fill,
    plan_kv_head,
    plan_block,
    plan_tile,
    done,
    done_fill,
    rd_fill,
    rd_pair,
    rd_busy,
    rd_data,
    rd_mismatch,
    idle,
    par_err
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SETS = 3;
  localparam SET_W = 2;
  localparam FILL_W = 3;
  localparam FILLS = 8;
  localparam IDS = RZF_AXI_RD_IDS;
  localparam DEST_W = 11;
  localparam ROWS_W = 8;
  localparam LANES = RZF_WORD_ELEMS * 2;
  localparam BLOCK_W = 32;
  localparam TILE_W = 28;
  localparam PAIR_W = 2 * RZF_WORD_W;
  localparam [1:0] KIND_K = 2'd1;
  localparam [1:0] KIND_V = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire cfg_k_byte;
  input wire cfg_v_byte;
  input wire in_valid;
  input wire [RZF_AXI_ID_W-1:0] in_id;
  input wire [IDS-1:0] in_id_hot;
  input wire hot_push;
  input wire [IDS-1:0] hot_in;
  input wire hot_pop;
  input wire [RZF_AXI_DATA_W-1:0] in_data;
  input wire [1:0] in_resp;
  input wire in_last;
  input wire init_valid;
  input wire [RZF_AXI_ID_W-1:0] init_id;
  input wire init_chain_only;
  input wire init_desc;
  input wire [FILL_W-1:0] init_fill;
  input wire [1:0] init_kind;
  input wire [2:0] init_pos;
  input wire [2:0] init_unit;
  input wire [3:0] init_upr;
  input wire [2:0] init_full;
  input wire [2:0] init_tail;
  input wire [DEST_W-1:0] init_dest;
  input wire [DEST_W-1:0] init_dest_row;
  input wire [3:0] init_row_pitch;
  input wire [1:0] init_unit_pitch;
  input wire [ROWS_W-1:0] init_rows;
  input wire [RZF_BROW_W-1:0] init_qrow;
  input wire [FILLS-1:0] fill_drop;
  input wire unit_ready;
  output wire ready;
  input wire alloc;
  input wire [FILL_W-1:0] alloc_fill;
  input wire [RZF_HEAD_W-1:0] alloc_kv_head;
  input wire [BLOCK_W-1:0] alloc_block;
  input wire [TILE_W-1:0] alloc_tile;
  output wire set_free;
  input wire refetch;
  input wire [FILL_W-1:0] refetch_fill;
  output reg plan_valid;
  input wire plan_take;
  output wire [FILL_W-1:0] plan_fill;
  output wire [RZF_HEAD_W-1:0] plan_kv_head;
  output wire [BLOCK_W-1:0] plan_block;
  output wire [TILE_W-1:0] plan_tile;
  input wire done;
  input wire [FILL_W-1:0] done_fill;
  input wire [FILL_W-1:0] rd_fill;
  input wire [4:0] rd_pair;
  output wire rd_busy;
  output wire [PAIR_W-1:0] rd_data;
  output wire rd_mismatch;
  output wire idle;
  output wire par_err;

  // Unpacker of the branch
  wire unit_valid;
  wire [FILL_W-1:0] unit_fill;
  wire [1:0] unit_kind;
  // Key and unit within the row are enough, K and V differ by kind
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DEST_W-1:0] unit_dest;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PAIR_W-1:0] unit_raw;
  wire [PAIR_W-1:0] unit_data;

  /* verilator lint_off PINCONNECTEMPTY */
  rzf_rdma_unpack u_unpack (
      .clk            (clk),
      .rst_n          (rst_n),
      .eng_clear      (eng_clear),
      .in_valid       (in_valid),
      // The data branch releases the beat
      .in_ready       (),
      .in_id          (in_id),
      .in_id_hot      (in_id_hot),
      .hot_push       (hot_push),
      .hot_in         (hot_in),
      .hot_pop        (hot_pop),
      .in_data        (in_data),
      .in_resp        (in_resp),
      .in_last        (in_last),
      .init_valid     (init_valid),
      .init_id        (init_id),
      .init_chain_only(init_chain_only),
      .init_desc      (init_desc),
      .init_fill      (init_fill),
      .init_kind      (init_kind),
      .init_pos       (init_pos),
      .init_unit      (init_unit),
      .init_upr       (init_upr),
      .init_full      (init_full),
      .init_tail      (init_tail),
      .init_dest      (init_dest),
      .init_dest_row  (init_dest_row),
      .init_row_pitch (init_row_pitch),
      .init_unit_pitch(init_unit_pitch),
      .init_rows      (init_rows),
      .init_qrow      (init_qrow),
      .fill_drop      (fill_drop),
      .unit_valid     (unit_valid),
      .unit_ready     (unit_ready),
      .unit_fill      (unit_fill),
      .unit_kind      (unit_kind),
      .unit_dest      (unit_dest),
      .unit_data      (unit_raw),
      .unit_qrow      (),
      .unit_nonfinite (),
      .burst_done     (),
      .burst_done_id  (),
      .burst_done_fill(),
      .dsc_rsp        (),
      .dsc_rsp_data   (),
      .dsc_rsp_last   (),
      .dsc_rsp_err    (),
      .par_err        (par_err)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // E4M3 conversion of the branch
  generate
    if (FP8 != 0) begin : g_fp8
      wire [PAIR_W-1:0] unit_bf16;
      wire unit_byte = (unit_kind == KIND_K) ? cfg_k_byte : (unit_kind == KIND_V) ? cfg_v_byte :
          1'b0;

      rzf_fp8 #(
          .LANES(LANES)
      ) u_fp8 (
          .e4m3(unit_raw[PAIR_W/2-1:0]),
          .bf16(unit_bf16)
      );

      assign unit_data = unit_byte ? unit_bf16 : unit_raw;
    end else begin : g_no_fp8
      // Without the converter the flags are never set
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_flags = cfg_k_byte | cfg_v_byte;
      /* verilator lint_on UNUSEDSIGNAL */

      assign unit_data = unit_raw;
    end
  endgenerate

  // Sets
  reg [SETS-1:0] set_used;
  reg [SETS-1:0] set_summing;
  reg [FILL_W-1:0] set_fill[0:SETS-1];
  reg [RZF_HEAD_W-1:0] set_kv_head[0:SETS-1];
  reg [BLOCK_W-1:0] set_block[0:SETS-1];
  reg [TILE_W-1:0] set_tile[0:SETS-1];
  reg [SET_W-1:0] plan_set;
  reg [SET_W-1:0] alloc_set;
  reg [SET_W-1:0] unit_set;
  reg [SET_W-1:0] rd_set;
  reg [SET_W-1:0] refetch_set;
  reg [SETS-1:0] clear;
  reg [SETS-1:0] set_done;
  reg [SETS-1:0] set_first;
  integer set;

  wire sum_unit = unit_valid & unit_ready & ((unit_kind == KIND_K) | (unit_kind == KIND_V));
  wire sum_offered = unit_valid & ((unit_kind == KIND_K) | (unit_kind == KIND_V));

  // A fill has at most one set, so the lookups are plain ORs
  always @(*) begin
    alloc_set = {SET_W{1'b0}};
    unit_set = {SET_W{1'b0}};
    rd_set = {SET_W{1'b0}};
    refetch_set = {SET_W{1'b0}};
    for (set = SETS - 1; set >= 0; set = set - 1) begin
      if (!set_used[set]) begin
        alloc_set = set[SET_W-1:0];
      end
    end
    for (set = 0; set < SETS; set = set + 1) begin
      if (set_used[set] && set_fill[set] == unit_fill) begin
        unit_set = unit_set | set[SET_W-1:0];
      end
      if (set_used[set] && set_fill[set] == rd_fill) begin
        rd_set = rd_set | set[SET_W-1:0];
      end
      if (set_used[set] && set_fill[set] == refetch_fill) begin
        refetch_set = refetch_set | set[SET_W-1:0];
      end
      // A set is cleared again while the first unit of its pass waits at
      // the accumulators, which wipes an upset taken during the read
      // latency. Nothing of the pass is in flight yet, so the clear can
      // repeat while the unit waits.
      set_first[set] = sum_offered & ~set_summing[set] & (unit_set == set[SET_W-1:0]);
      clear[set] = (alloc & (alloc_set == set[SET_W-1:0])) |
          (plan_take & (plan_set == set[SET_W-1:0])) | set_first[set];
      set_done[set] = done & set_used[set] & (set_fill[set] == done_fill);
    end
  end

  assign set_free = ~&set_used;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      set_used    <= {SETS{1'b0}};
      set_summing <= {SETS{1'b0}};
      plan_valid  <= 1'b0;
      plan_set    <= {SET_W{1'b0}};
    end else if (eng_clear) begin
      set_used    <= {SETS{1'b0}};
      set_summing <= {SETS{1'b0}};
      plan_valid  <= 1'b0;
      plan_set    <= {SET_W{1'b0}};
    end else begin
      set_used <= set_used & ~set_done;

      // Pass started: a unit has entered the set since its last clear at
      // planning
      for (set = 0; set < SETS; set = set + 1) begin
        if ((alloc && alloc_set == set[SET_W-1:0]) ||
            (plan_take && plan_set == set[SET_W-1:0])) begin
          set_summing[set] <= 1'b0;
        end else if (sum_unit && unit_set == set[SET_W-1:0]) begin
          set_summing[set] <= 1'b1;
        end
      end

      if (alloc) begin
        set_used[alloc_set] <= 1'b1;
      end
      if (refetch) begin
        plan_valid <= 1'b1;
        plan_set   <= refetch_set;
      end else if (plan_take) begin
        plan_valid <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      set_fill[alloc_set] <= alloc_fill;
      set_kv_head[alloc_set] <= alloc_kv_head;
      set_block[alloc_set] <= alloc_block;
      set_tile[alloc_set] <= alloc_tile;
    end
  end

  assign plan_fill = set_fill[plan_set];
  assign plan_kv_head = set_kv_head[plan_set];
  assign plan_block = set_block[plan_set];
  assign plan_tile = set_tile[plan_set];

  // Two copies of the accumulators
  wire [SETS-1:0] busy_a;
  wire [SETS-1:0] busy_b;
  wire ready_a;
  wire ready_b;
  wire [PAIR_W-1:0] data_b;

  rzf_rdma_acc u_copy_a (
      .clk      (clk),
      .rst_n    (rst_n),
      .eng_clear(eng_clear),
      .in_valid (sum_unit),
      .in_ready (ready_a),
      .in_v     (unit_kind == KIND_V),
      .in_set   (unit_set),
      .in_row   (unit_dest[5:2]),
      .in_unit  (unit_dest[1:0]),
      .in_data  (unit_data),
      .clear    (clear),
      .busy     (busy_a),
      .rd_set   (rd_set),
      .rd_pair  (rd_pair),
      .rd_data  (rd_data)
  );

  rzf_rdma_acc u_copy_b (
      .clk      (clk),
      .rst_n    (rst_n),
      .eng_clear(eng_clear),
      .in_valid (sum_unit),
      .in_ready (ready_b),
      .in_v     (unit_kind == KIND_V),
      .in_set   (unit_set),
      .in_row   (unit_dest[5:2]),
      .in_unit  (unit_dest[1:0]),
      .in_data  (unit_data),
      .clear    (clear),
      .busy     (busy_b),
      .rd_set   (rd_set),
      .rd_pair  (rd_pair),
      .rd_data  (data_b)
  );

  assign ready = ready_a & ready_b;
  assign rd_busy = busy_a[rd_set] | busy_b[rd_set];
  assign rd_mismatch = rd_data != data_b;
  assign idle = ~|busy_a & ~|busy_b;

endmodule
