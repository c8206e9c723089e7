// One copy of the tile-sum accumulators, for three tiles at a time (sets).
// A K unit adds its 32 elements and their magnitudes into ksum and kabs; the
// same 64 two-stage adders form the first level of the two sum16 trees of a
// V unit, whose last three levels follow in six more stages. The chunk sums
// of V then wait in a queue per key modulo 4 and are added into vsum and
// vabs in arrival order, one chunk every two cycles and chain. Every
// accumulator loop is one two-stage FP32 add, so a K unit is held back for a
// cycle when the unit before it went to the same columns. Every add that
// flushes a non-zero sum sets the flush flag of its tile, K or V, which the
// finisher writes into the flag word.
module rzf_rdma_acc (
    clk,
    rst_n,
    eng_clear,
    in_valid,
    in_ready,
    in_v,
    in_set,
    in_row,
    in_unit,
    in_data,
    clear,
    busy,
    rd_set,
    rd_pair,
    rd_data
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SETS = 3;
  localparam SET_W = 2;
  localparam LANES = 32;
  localparam FP_W = 32;
  localparam COLS = 128;
  localparam KEYS = RZF_TILE_KEYS;
  localparam CHAINS = 4;
  localparam V_STAGES = 8;
  localparam QUEUE_DEPTH = 16;
  localparam QUEUE_W = SET_W + 4 + 4 * FP_W;
  localparam COUNT_W = 7;
  localparam PAIR_W = 2 * RZF_WORD_W;
  localparam [COUNT_W-1:0] ONE = 1;
  localparam [1:0] PHASE_FIRST = 2'd0;
  localparam [1:0] PHASE_SECOND = 2'd2;
  localparam [1:0] PHASE_LAST = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire in_valid;
  output wire in_ready;
  input wire in_v;
  input wire [SET_W-1:0] in_set;
  input wire [3:0] in_row;
  input wire [1:0] in_unit;
  input wire [LANES*RZF_BF16_W-1:0] in_data;
  input wire [SETS-1:0] clear;
  output wire [SETS-1:0] busy;
  input wire [SET_W-1:0] rd_set;
  input wire [4:0] rd_pair;
  output reg [PAIR_W-1:0] rd_data;

  // Accumulators, index {set, column} or {set, key}
  reg [FP_W-1:0] ksum[0:SETS*COLS-1];
  reg [FP_W-1:0] kabs[0:SETS*COLS-1];
  reg [FP_W-1:0] vsum[0:SETS*KEYS-1];
  reg [FP_W-1:0] vabs[0:SETS*KEYS-1];

  // Input register
  reg s0_valid;
  reg s0_v;
  reg [SET_W-1:0] s0_set;
  reg [3:0] s0_row;
  reg [1:0] s0_unit;
  reg [LANES*RZF_BF16_W-1:0] s0_data;

  wire in_take = in_valid & in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
    end else if (eng_clear) begin
      s0_valid <= 1'b0;
    end else begin
      s0_valid <= in_take;
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      s0_v <= in_v;
      s0_set <= in_set;
      s0_row <= in_row;
      s0_unit <= in_unit;
      s0_data <= in_data;
    end
  end

  // Stages 0 and 1: K accumulation or the first tree level of V
  wire [8:0] k_base = {s0_set, s0_unit, 5'd0};
  reg l1_valid;
  reg l1_v;
  reg [SET_W-1:0] l1_set;
  reg [3:0] l1_row;
  reg [8:0] l1_base;
  wire [LANES*FP_W-1:0] l1_sum;
  wire [LANES*FP_W-1:0] l1_abs;
  wire [2*LANES-1:0] l1_flushed;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam PAIR_LANE = (2 * lane) % LANES;
      wire [FP_W-1:0] element = {s0_data[RZF_BF16_W*lane+:RZF_BF16_W], 16'h0000};
      wire [FP_W-1:0] even = {s0_data[RZF_BF16_W*PAIR_LANE+:RZF_BF16_W], 16'h0000};
      wire [FP_W-1:0] odd = {s0_data[RZF_BF16_W*(PAIR_LANE+1)+:RZF_BF16_W], 16'h0000};
      wire [8:0] k_index = k_base + lane;
      wire [FP_W-1:0] sum_a = s0_v ? even : ksum[k_index];
      wire [FP_W-1:0] sum_b = s0_v ? odd : element;
      wire [FP_W-1:0] abs_a = s0_v ? {1'b0, even[30:0]} : kabs[k_index];
      wire [FP_W-1:0] abs_b = s0_v ? {1'b0, odd[30:0]} : {1'b0, element[30:0]};

      rzf_rdma_add u_sum (
          .clk    (clk),
          .a      (sum_a),
          .b      (sum_b),
          .result (l1_sum[FP_W*lane+:FP_W]),
          .flushed(l1_flushed[2*lane])
      );

      rzf_rdma_add u_abs (
          .clk    (clk),
          .a      (abs_a),
          .b      (abs_b),
          .result (l1_abs[FP_W*lane+:FP_W]),
          .flushed(l1_flushed[2*lane+1])
      );
    end
  endgenerate

  // Stages 2 to 7: the rest of the two sum16 trees, sums and magnitudes,
  // two stages per level
  reg [V_STAGES-1:2] vs_valid;
  reg [SET_W-1:0] vs_set[2:V_STAGES-1];
  reg [3:0] vs_row[2:V_STAGES-1];
  reg [16*FP_W-1:0] s1_sum;
  reg [16*FP_W-1:0] s1_abs;
  reg [8*FP_W-1:0] s2_sum;
  reg [8*FP_W-1:0] s2_abs;
  reg [4*FP_W-1:0] s3_sum;
  reg [4*FP_W-1:0] s3_abs;
  wire [8*FP_W-1:0] l2_sum;
  wire [8*FP_W-1:0] l2_abs;
  wire [4*FP_W-1:0] l3_sum;
  wire [4*FP_W-1:0] l3_abs;
  wire [2*FP_W-1:0] l4_sum;
  wire [2*FP_W-1:0] l4_abs;
  wire [15:0] l2_flushed;
  wire [7:0] l3_flushed;
  wire [3:0] l4_flushed;

  genvar node;
  generate
    for (node = 0; node < 8; node = node + 1) begin : g_level2
      rzf_rdma_add u_sum (
          .clk    (clk),
          .a      (s1_sum[FP_W*(2*node)+:FP_W]),
          .b      (s1_sum[FP_W*(2*node+1)+:FP_W]),
          .result (l2_sum[FP_W*node+:FP_W]),
          .flushed(l2_flushed[2*node])
      );
      rzf_rdma_add u_abs (
          .clk    (clk),
          .a      (s1_abs[FP_W*(2*node)+:FP_W]),
          .b      (s1_abs[FP_W*(2*node+1)+:FP_W]),
          .result (l2_abs[FP_W*node+:FP_W]),
          .flushed(l2_flushed[2*node+1])
      );
    end
    for (node = 0; node < 4; node = node + 1) begin : g_level3
      rzf_rdma_add u_sum (
          .clk    (clk),
          .a      (s2_sum[FP_W*(2*node)+:FP_W]),
          .b      (s2_sum[FP_W*(2*node+1)+:FP_W]),
          .result (l3_sum[FP_W*node+:FP_W]),
          .flushed(l3_flushed[2*node])
      );
      rzf_rdma_add u_abs (
          .clk    (clk),
          .a      (s2_abs[FP_W*(2*node)+:FP_W]),
          .b      (s2_abs[FP_W*(2*node+1)+:FP_W]),
          .result (l3_abs[FP_W*node+:FP_W]),
          .flushed(l3_flushed[2*node+1])
      );
    end
    for (node = 0; node < 2; node = node + 1) begin : g_level4
      rzf_rdma_add u_sum (
          .clk    (clk),
          .a      (s3_sum[FP_W*(2*node)+:FP_W]),
          .b      (s3_sum[FP_W*(2*node+1)+:FP_W]),
          .result (l4_sum[FP_W*node+:FP_W]),
          .flushed(l4_flushed[2*node])
      );
      rzf_rdma_add u_abs (
          .clk    (clk),
          .a      (s3_abs[FP_W*(2*node)+:FP_W]),
          .b      (s3_abs[FP_W*(2*node+1)+:FP_W]),
          .result (l4_abs[FP_W*node+:FP_W]),
          .flushed(l4_flushed[2*node+1])
      );
    end
  endgenerate

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l1_valid <= 1'b0;
      vs_valid <= {(V_STAGES - 2) {1'b0}};
    end else if (eng_clear) begin
      l1_valid <= 1'b0;
      vs_valid <= {(V_STAGES - 2) {1'b0}};
    end else begin
      l1_valid <= s0_valid;
      vs_valid <= {vs_valid[V_STAGES-2:2], l1_valid & l1_v};
    end
  end

  always @(posedge clk) begin
    l1_v <= s0_v;
    l1_set <= s0_set;
    l1_row <= s0_row;
    l1_base <= k_base;
    vs_set[2] <= l1_set;
    vs_row[2] <= l1_row;
    for (stage = 3; stage < V_STAGES; stage = stage + 1) begin
      vs_set[stage] <= vs_set[stage-1];
      vs_row[stage] <= vs_row[stage-1];
    end
    s1_sum <= l1_sum[16*FP_W-1:0];
    s1_abs <= l1_abs[16*FP_W-1:0];
    s2_sum <= l2_sum;
    s2_abs <= l2_abs;
    s3_sum <= l3_sum;
    s3_abs <= l3_abs;
  end

  wire push_valid = vs_valid[V_STAGES-1];
  wire [SET_W-1:0] push_set = vs_set[V_STAGES-1];
  wire [3:0] push_row = vs_row[V_STAGES-1];

  // Chunk sums of V in arrival order, one queue and one chain per key modulo
  // 4: {set, key, abs c+1, sum c+1, abs c, sum c}. A chain adds chunk c in
  // phase 0, writes it in phase 1, adds chunk c+1 in phase 2 and writes it in
  // phase 3. Consecutive keys of a V burst go to different chains, so
  // together they take a unit per cycle although each takes one every four.
  wire [CHAINS-1:0] queue_valid;
  wire [CHAINS-1:0] queue_pop;
  wire [CHAINS*QUEUE_W-1:0] queue_data;
  wire [CHAINS-1:0] queue_room;
  wire [CHAINS*SET_W-1:0] chain_set;
  wire [CHAINS*6-1:0] v_index;
  wire [CHAINS*FP_W-1:0] chain_sum;
  wire [CHAINS*FP_W-1:0] chain_abs;
  wire [CHAINS-1:0] chain_write;
  wire [CHAINS-1:0] chain_done;
  wire [CHAINS*6-1:0] chain_index;
  wire [2*CHAINS-1:0] chain_flushed;
  reg [3:0] v_in_stages;

  integer in_stage;

  always @(*) begin
    v_in_stages = {3'b000, s0_valid & s0_v} + {3'b000, l1_valid & l1_v};
    for (in_stage = 2; in_stage < V_STAGES; in_stage = in_stage + 1) begin
      v_in_stages = v_in_stages + {3'b000, vs_valid[in_stage]};
    end
  end

  genvar chain;
  generate
    for (chain = 0; chain < CHAINS; chain = chain + 1) begin : g_chain
      wire [$clog2(QUEUE_DEPTH):0] count;
      wire [QUEUE_W-1:0] entry = queue_data[QUEUE_W*chain+:QUEUE_W];
      wire [3:0] row = entry[QUEUE_W-SET_W-1-:4];
      reg [1:0] phase;
      reg [5:0] index_s1;
      wire second = phase == PHASE_SECOND;
      wire [FP_W-1:0] sum_in = second ? entry[2*FP_W+:FP_W] : entry[0+:FP_W];
      wire [FP_W-1:0] abs_in = second ? entry[3*FP_W+:FP_W] : entry[FP_W+:FP_W];

      rzf_fifo #(
          .WIDTH(QUEUE_W),
          .DEPTH(QUEUE_DEPTH)
      ) u_queue (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(push_valid & (push_row[1:0] == chain)),
          /* verilator lint_off PINCONNECTEMPTY */
          // in_ready admits a unit only when the queue has room for it.
          .in_ready(),
          /* verilator lint_on PINCONNECTEMPTY */
          .in_data({
            push_set,
            push_row,
            l4_abs[FP_W+:FP_W],
            l4_sum[FP_W+:FP_W],
            l4_abs[0+:FP_W],
            l4_sum[0+:FP_W]
          }),
          .out_valid(queue_valid[chain]),
          .out_ready(queue_pop[chain]),
          .out_data(queue_data[QUEUE_W*chain+:QUEUE_W]),
          .count(count)
      );

      // Room for every V unit still in the stages, whatever its key
      assign queue_room[chain] = {{(COUNT_W - $clog2(
          QUEUE_DEPTH
      ) - 1) {1'b0}}, count} + {{(COUNT_W - 4) {1'b0}}, v_in_stages} < QUEUE_DEPTH;
      assign v_index[6*chain+:6] = {entry[QUEUE_W-1-:SET_W], row};
      assign queue_pop[chain] = queue_valid[chain] & second;
      assign chain_write[chain] = phase[0];
      assign chain_done[chain] = phase == PHASE_LAST;
      assign chain_index[6*chain+:6] = index_s1;
      assign chain_set[SET_W*chain+:SET_W] = index_s1[5:4];

      rzf_rdma_add u_sum (
          .clk    (clk),
          .a      (vsum[v_index[6*chain+:6]]),
          .b      (sum_in),
          .result (chain_sum[FP_W*chain+:FP_W]),
          .flushed(chain_flushed[2*chain])
      );

      rzf_rdma_add u_abs (
          .clk    (clk),
          .a      (vabs[v_index[6*chain+:6]]),
          .b      (abs_in),
          .result (chain_abs[FP_W*chain+:FP_W]),
          .flushed(chain_flushed[2*chain+1])
      );

      // The entry stays at the head until chunk c+1 is added
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phase <= PHASE_FIRST;
        end else if (eng_clear) begin
          phase <= PHASE_FIRST;
        end else if (queue_valid[chain] | (phase != PHASE_FIRST)) begin
          phase <= phase + 2'd1;
        end
      end

      always @(posedge clk) begin
        index_s1 <= v_index[6*chain+:6];
      end
    end
  endgenerate

  // A K unit waits a cycle behind one for the same columns, whose sums are
  // written only at the end of stage 1
  wire k_hazard = ~in_v & s0_valid & ~s0_v & (in_set == s0_set) & (in_unit == s0_unit);

  assign in_ready = &queue_room & ~k_hazard;

  // Accumulator writes; a set is cleared only while it has nothing in flight
  integer index;

  always @(posedge clk) begin
    if (l1_valid && !l1_v) begin
      for (index = 0; index < LANES; index = index + 1) begin
        ksum[l1_base+index[8:0]] <= l1_sum[FP_W*index+:FP_W];
        kabs[l1_base+index[8:0]] <= l1_abs[FP_W*index+:FP_W];
      end
    end
    for (index = 0; index < CHAINS; index = index + 1) begin
      if (chain_write[index]) begin
        vsum[chain_index[6*index+:6]] <= chain_sum[FP_W*index+:FP_W];
        vabs[chain_index[6*index+:6]] <= chain_abs[FP_W*index+:FP_W];
      end
    end
    for (index = 0; index < SETS * COLS; index = index + 1) begin
      if (clear[index/COLS]) begin
        ksum[index] <= {FP_W{1'b0}};
        kabs[index] <= {FP_W{1'b0}};
      end
    end
    for (index = 0; index < SETS * KEYS; index = index + 1) begin
      if (clear[index/KEYS]) begin
        vsum[index] <= {FP_W{1'b0}};
        vabs[index] <= {FP_W{1'b0}};
      end
    end
  end

  // Units in flight per set, from acceptance until their last add
  reg [COUNT_W-1:0] set_count[0:SETS-1];
  genvar set;
  generate
    for (set = 0; set < SETS; set = set + 1) begin : g_count
      wire up = in_take & (in_set == set);
      wire k_down = l1_valid & ~l1_v & (l1_set == set);
      reg [2:0] v_down;
      integer done_chain;

      always @(*) begin
        v_down = 3'd0;
        for (done_chain = 0; done_chain < CHAINS; done_chain = done_chain + 1) begin
          v_down = v_down + {2'b00, chain_done[done_chain] &
              (chain_set[SET_W*done_chain+:SET_W] == set)};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          set_count[set] <= {COUNT_W{1'b0}};
        end else if (eng_clear) begin
          set_count[set] <= {COUNT_W{1'b0}};
        end else begin
          set_count[set] <= set_count[set] + (up ? ONE : {COUNT_W{1'b0}}) -
              (k_down ? ONE : {COUNT_W{1'b0}}) - {{(COUNT_W - 3) {1'b0}}, v_down};
        end
      end

      assign busy[set] = set_count[set] != {COUNT_W{1'b0}};
    end
  endgenerate

  // Flush flags per set
  // A V unit's level-1 lanes 16 to 31 repeat lanes 0 to 15, and a chain adds
  // every cycle but keeps only the results it writes.
  reg [SETS-1:0] kflush;
  reg [SETS-1:0] vflush;
  reg [SETS-1:0] kflush_hit;
  reg [SETS-1:0] vflush_hit;
  integer flag_set;
  integer flag_chain;

  always @(*) begin
    for (flag_set = 0; flag_set < SETS; flag_set = flag_set + 1) begin
      kflush_hit[flag_set] = l1_valid & ~l1_v & (l1_set == flag_set[SET_W-1:0]) & (|l1_flushed);
      vflush_hit[flag_set] = (l1_valid & l1_v & (l1_set == flag_set[SET_W-1:0]) & (|l1_flushed)) |
          (vs_valid[3] & (vs_set[3] == flag_set[SET_W-1:0]) & (|l2_flushed)) |
          (vs_valid[5] & (vs_set[5] == flag_set[SET_W-1:0]) & (|l3_flushed)) |
          (vs_valid[7] & (vs_set[7] == flag_set[SET_W-1:0]) & (|l4_flushed));
      for (flag_chain = 0; flag_chain < CHAINS; flag_chain = flag_chain + 1) begin
        vflush_hit[flag_set] = vflush_hit[flag_set] | (chain_write[flag_chain] &
            (chain_set[SET_W*flag_chain+:SET_W] == flag_set[SET_W-1:0]) &
            (|chain_flushed[2*flag_chain+:2]));
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kflush <= {SETS{1'b0}};
      vflush <= {SETS{1'b0}};
    end else begin
      kflush <= (kflush & ~clear) | kflush_hit;
      vflush <= (vflush & ~clear) | vflush_hit;
    end
  end

  // Tile words as pairs: ksum 0 to 7, kabs 8 to 15, vsum 16, vabs 17, and
  // the flush flags in place of the flag word at 18
  always @(*) begin
    for (index = 0; index < 16; index = index + 1) begin
      if (rd_pair < 5'd8) begin
        rd_data[FP_W*index+:FP_W] = ksum[{rd_set, rd_pair[2:0], index[3:0]}];
      end else if (rd_pair < 5'd16) begin
        rd_data[FP_W*index+:FP_W] = kabs[{rd_set, rd_pair[2:0], index[3:0]}];
      end else if (rd_pair == 5'd16) begin
        rd_data[FP_W*index+:FP_W] = vsum[{rd_set, index[3:0]}];
      end else if (rd_pair == 5'd17) begin
        rd_data[FP_W*index+:FP_W] = vabs[{rd_set, index[3:0]}];
      end else begin
        rd_data[FP_W*index+:FP_W] = {FP_W{1'b0}};
      end
    end
    if (rd_pair > 5'd17) begin
      rd_data[RZF_SLOT_FLAG_KFLUSH] = kflush[rd_set];
      rd_data[RZF_SLOT_FLAG_VFLUSH] = vflush[rd_set];
    end
  end

endmodule
