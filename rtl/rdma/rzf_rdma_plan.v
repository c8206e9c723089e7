// Burst planner for one stream of fills (Q blocks, or K/V tiles with their
// bias blocks). A fill is first turned into segments, each a run of rows of
// one head with a start address from the multiplier. A walker then steps
// through a segment one row per cycle and closes a burst at the end of the
// segment, at every row when rows are not contiguous, and at every 4 KiB
// boundary. A burst that starts inside a 64-byte unit of a row continues on
// the ID of the burst before it, after that burst has completed, so the
// unpacker keeps the partial unit in that ID's carry. Walking starts as soon
// as the products of the first segment are in, and a segment whose products
// are still in the multiplier waits at its start.
module rzf_rdma_plan (
    clk,
    rst_n,
    eng_clear,
    halt,
    cfg_d,
    cfg_group_log,
    cfg_bias,
    cfg_len_q,
    cfg_len_k,
    cfg_nkb,
    cfg_q_base,
    cfg_k_base,
    cfg_v_base,
    cfg_bias_base,
    cfg_q_row_stride,
    cfg_q_head_stride,
    cfg_k_row_stride,
    cfg_k_head_stride,
    cfg_v_row_stride,
    cfg_v_head_stride,
    cfg_bias_head_stride,
    cfg_q_byte,
    cfg_k_byte,
    cfg_v_byte,
    in_valid,
    in_ready,
    in_fill,
    in_kv_head,
    in_block,
    in_tile,
    fill_stale,
    busy,
    cur_fill,
    setup_done,
    setup_rows,
    planned,
    chain_drop,
    chain_drop_id,
    br_valid,
    br_ready,
    br_id,
    br_addr,
    br_len,
    br_chain_in,
    br_chain_id,
    br_chain_out,
    br_fill,
    br_kind,
    br_pos,
    br_unit,
    br_upr,
    br_full,
    br_tail,
    br_dest,
    br_dest_row,
    br_row_pitch,
    br_unit_pitch,
    br_rows,
    br_qrow
);
  // Shared sizes, only part of them used here
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  parameter Q_STREAM = 0;

  localparam FILL_W = 3;
  localparam FILLS = 8;
  localparam STRIDE_W = 32;
  localparam DEST_W = 11;
  localparam ROWS_W = 8;
  localparam REL_W = 14;
  localparam PAGE_BYTES = 4096;
  localparam ROW_BYTES_W = 10;
  localparam BIAS_BLOCK_BYTES = 512;
  localparam BIAS_SHIFT = 9;
  localparam [ROWS_W-1:0] TILE_ROWS = RZF_TILE_KEYS;

  // Unit kinds, as the unpacker knows them
  localparam [1:0] KIND_Q = 2'd0;
  localparam [1:0] KIND_K = 2'd1;
  localparam [1:0] KIND_V = 2'd2;
  localparam [1:0] KIND_BIAS = 2'd3;

  // Segments: Q heads 0 to G-1, or K, V and the eight bias blocks
  localparam SEG_W = 4;
  localparam [SEG_W-1:0] SEG_K = 4'd0;
  localparam [SEG_W-1:0] SEG_V = 4'd1;
  localparam [SEG_W-1:0] SEG_BIAS0 = 4'd2;
  localparam [SEG_W-1:0] SEG_LAST_KV = 4'd9;

  // Slot word map as pair addresses
  localparam [DEST_W-1:0] DEST_V = RZF_SLOT_V_WORD / 2;
  localparam [DEST_W-1:0] DEST_BIAS = RZF_SLOT_BIAS_WORD / 2;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SETUP = 4'd1;
  localparam [3:0] ST_COUNT = 4'd2;
  localparam [3:0] ST_SEG_A = 4'd3;
  localparam [3:0] ST_SEG_B = 4'd4;
  localparam [3:0] ST_START = 4'd5;
  localparam [3:0] ST_WALK = 4'd6;
  localparam [3:0] ST_ISSUE = 4'd7;
  localparam [3:0] ST_DONE = 4'd8;

  localparam PRODUCTS = 6;
  localparam STEP_W = 4;
  localparam MUL_LATENCY = 3;
  // Products 0 and 1 are in once step 1 has passed the multiplier, in time
  // for the segment start that follows ST_COUNT
  localparam [STEP_W-1:0] SETUP_STEPS = 1 + MUL_LATENCY - 1;

  input wire clk;
  input wire rst_n;
  input wire eng_clear;
  input wire halt;
  input wire [RZF_D_W-1:0] cfg_d;
  input wire [1:0] cfg_group_log;
  input wire cfg_bias;
  input wire [RZF_POS_W-1:0] cfg_len_q;
  input wire [RZF_POS_W-1:0] cfg_len_k;
  input wire [RZF_POS_W-1:0] cfg_nkb;
  input wire [RZF_ADDR_W-1:0] cfg_q_base;
  input wire [RZF_ADDR_W-1:0] cfg_k_base;
  input wire [RZF_ADDR_W-1:0] cfg_v_base;
  input wire [RZF_ADDR_W-1:0] cfg_bias_base;
  input wire [STRIDE_W-1:0] cfg_q_row_stride;
  input wire [STRIDE_W-1:0] cfg_q_head_stride;
  input wire [STRIDE_W-1:0] cfg_k_row_stride;
  input wire [STRIDE_W-1:0] cfg_k_head_stride;
  input wire [STRIDE_W-1:0] cfg_v_row_stride;
  input wire [STRIDE_W-1:0] cfg_v_head_stride;
  input wire [STRIDE_W-1:0] cfg_bias_head_stride;
  input wire cfg_q_byte;
  input wire cfg_k_byte;
  input wire cfg_v_byte;
  input wire in_valid;
  output wire in_ready;
  input wire [FILL_W-1:0] in_fill;
  input wire [RZF_HEAD_W-1:0] in_kv_head;
  input wire [31:0] in_block;
  input wire [27:0] in_tile;
  input wire [FILLS-1:0] fill_stale;
  output wire busy;
  output wire [FILL_W-1:0] cur_fill;
  output reg setup_done;
  output reg [ROWS_W-1:0] setup_rows;
  output reg planned;
  output reg chain_drop;
  output reg [RZF_AXI_ID_W-1:0] chain_drop_id;
  output wire br_valid;
  input wire br_ready;
  input wire [RZF_AXI_ID_W-1:0] br_id;
  output reg [RZF_ADDR_W-1:0] br_addr;
  output reg [RZF_AXI_LEN_W-1:0] br_len;
  output reg br_chain_in;
  output reg [RZF_AXI_ID_W-1:0] br_chain_id;
  output reg br_chain_out;
  output wire [FILL_W-1:0] br_fill;
  output reg [1:0] br_kind;
  output reg [2:0] br_pos;
  output reg [2:0] br_unit;
  output reg [3:0] br_upr;
  output reg [2:0] br_full;
  output reg [2:0] br_tail;
  output reg [DEST_W-1:0] br_dest;
  output reg [DEST_W-1:0] br_dest_row;
  output reg [3:0] br_row_pitch;
  output reg [1:0] br_unit_pitch;
  output reg [ROWS_W-1:0] br_rows;
  output reg [RZF_BROW_W-1:0] br_qrow;

  reg [3:0] plan_state;
  reg [FILL_W-1:0] plan_fill;
  reg [RZF_HEAD_W-1:0] plan_kv_head;
  reg [31:0] plan_block;
  reg [27:0] plan_tile;
  reg [STEP_W-1:0] plan_step;
  reg [RZF_ADDR_W-1:0] plan_product[0:PRODUCTS-1];
  reg [ROWS_W-1:0] plan_q_rows;
  reg [ROWS_W-1:0] plan_k_rows;
  reg [RZF_ADDR_W-1:0] plan_bias_offset;

  // Segment in hand
  reg [SEG_W-1:0] seg_index;
  reg [RZF_ADDR_W-1:0] seg_sum;
  reg [RZF_ADDR_W-1:0] seg_addr;
  reg [RZF_ADDR_W-1:0] seg_head_base;

  // Walker
  reg [RZF_ADDR_W-1:0] walk_row_addr;
  reg [RZF_ADDR_W-1:4] walk_cursor;
  reg [RZF_ADDR_W-1:0] walk_burst;
  reg [ROWS_W-1:0] walk_row;
  reg [ROWS_W-1:0] walk_rows_left;
  reg [2:0] walk_unit;
  reg walk_chained;
  reg [RZF_AXI_ID_W-1:0] walk_chain_id;
  reg walk_more;

  // Job geometry
  wire [2:0] glog = {1'b0, cfg_group_log};
  wire [3:0] units_per_row = {1'b0, cfg_d[7:5]} + {3'b000, cfg_d[4]};
  wire [RZF_BROW_W:0] q_rows_per_head = 8'd128 >> glog;
  wire [3:0] subs_per_head = 4'd8 >> glog;

  // Fill geometry
  wire [RZF_POS_W+RZF_BROW_W-1:0] q_first_wide = {plan_block, {RZF_BROW_W{1'b0}}} >> glog;
  wire [RZF_POS_W:0] q_left = {1'b0, cfg_len_q} - {1'b0, q_first_wide[RZF_POS_W-1:0]};
  wire q_none =
      (|q_first_wide[RZF_POS_W+RZF_BROW_W-1:RZF_POS_W]) | q_left[RZF_POS_W] | (q_left == 0);
  wire [RZF_POS_W-1:0] k_first = {plan_tile, 4'b0000};
  wire [RZF_POS_W:0] k_left = {1'b0, cfg_len_k} - {1'b0, k_first};
  wire k_none = k_left[RZF_POS_W] | (k_left == 0);

  // Segment parameters
  reg seg_byte;
  reg [ROW_BYTES_W-1:0] seg_row_bytes;
  reg [STRIDE_W-1:0] seg_stride;
  reg [ROWS_W-1:0] seg_rows;
  reg [1:0] seg_kind;
  reg [DEST_W-1:0] seg_dest;
  reg [RZF_BROW_W-1:0] seg_qrow;
  reg seg_active;
  reg seg_last;
  reg [3:0] seg_upr;
  reg [2:0] seg_full;
  reg [2:0] seg_tail;
  reg [3:0] seg_row_pitch;
  reg [1:0] seg_unit_pitch;
  wire seg_contig =
      (seg_kind != KIND_BIAS) & (seg_stride == {{(STRIDE_W - ROW_BYTES_W) {1'b0}}, seg_row_bytes});
  wire [2:0] seg_sub = seg_index[2:0] - SEG_BIAS0[2:0];
  wire [3:0] seg_sub_in_head = {1'b0, seg_sub} & (subs_per_head - 1'b1);
  wire [DEST_W-1:0] q_seg_dest = {1'b0, seg_index[2:0], 7'b0} >> glog;
  wire [RZF_BROW_W-1:0] q_seg_row = {seg_index[2:0], 4'b0} << (3'd3 - glog);

  always @(*) begin
    seg_byte = cfg_q_byte;
    seg_kind = KIND_Q;
    seg_row_bytes = {2'b00, cfg_d} << ~cfg_q_byte;
    seg_stride = cfg_q_row_stride;
    seg_rows = plan_q_rows;
    seg_dest = q_seg_dest << 3;
    seg_qrow = q_seg_row;
    seg_upr = units_per_row;
    seg_full = cfg_q_byte ? 3'd2 : 3'd4;
    seg_tail = cfg_d[4] ? (cfg_q_byte ? 3'd1 : 3'd2) : seg_full;
    seg_row_pitch = 4'd8;
    seg_unit_pitch = 2'd2;
    seg_active = plan_q_rows != 0;
    seg_last = seg_index == ((4'd1 << glog) - 4'd1);
    if (Q_STREAM == 0) begin
      seg_row_pitch = 4'd4;
      seg_unit_pitch = 2'd1;
      seg_qrow = {RZF_BROW_W{1'b0}};
      seg_rows = plan_k_rows;
      seg_active = plan_k_rows != 0;
      seg_last = seg_index == SEG_LAST_KV || (seg_index == SEG_V && !cfg_bias);
      if (seg_index == SEG_K) begin
        seg_byte = cfg_k_byte;
        seg_kind = KIND_K;
        seg_row_bytes = {2'b00, cfg_d} << ~cfg_k_byte;
        seg_stride = cfg_k_row_stride;
        seg_dest = {DEST_W{1'b0}};
      end else if (seg_index == SEG_V) begin
        seg_byte = cfg_v_byte;
        seg_kind = KIND_V;
        seg_row_bytes = {2'b00, cfg_d} << ~cfg_v_byte;
        seg_stride = cfg_v_row_stride;
        seg_dest = DEST_V;
      end else begin
        // A bias block is one 512-byte row of eight full units
        seg_byte = 1'b0;
        seg_kind = KIND_BIAS;
        seg_row_bytes = BIAS_BLOCK_BYTES;
        seg_stride = {STRIDE_W{1'b0}};
        seg_rows = 8'd1;
        seg_dest = DEST_BIAS + {5'b0, seg_sub, 3'b000};
        seg_upr = 4'd8;
        seg_active = {seg_sub_in_head, 4'b0000} < plan_q_rows;
      end
      seg_full = seg_byte ? 3'd2 : 3'd4;
      seg_tail = (cfg_d[4] && seg_kind != KIND_BIAS) ? (seg_byte ? 3'd1 : 3'd2) : seg_full;
    end
  end

  // Setup products: operands by step
  reg mul_in_valid;
  reg [31:0] mul_a;
  reg [31:0] mul_b;
  wire mul_out_valid;
  wire [RZF_ADDR_W-1:0] mul_product;
  reg [STEP_W-1:0] plan_result_step;

  always @(*) begin
    mul_in_valid = (plan_state != ST_IDLE) & (plan_step < PRODUCTS);
    mul_a = {{(32 - RZF_HEAD_W) {1'b0}}, plan_kv_head};
    mul_b = cfg_k_head_stride;
    if (Q_STREAM != 0) begin
      mul_a = {{(32 - RZF_HEAD_W) {1'b0}}, plan_kv_head} << glog;
      mul_b = cfg_q_head_stride;
      if (plan_step == 4'd1) begin
        mul_a = q_first_wide[31:0];
        mul_b = cfg_q_row_stride;
      end
    end else begin
      case (plan_step)
        4'd1: begin
          mul_a = k_first;
          mul_b = cfg_k_row_stride;
        end
        4'd2: begin
          mul_b = cfg_v_head_stride;
        end
        4'd3: begin
          mul_a = k_first;
          mul_b = cfg_v_row_stride;
        end
        4'd4: begin
          mul_a = {{(32 - RZF_HEAD_W) {1'b0}}, plan_kv_head} << glog;
          mul_b = cfg_bias_head_stride;
        end
        4'd5: begin
          mul_a = plan_block << (3'd3 - glog);
          mul_b = cfg_nkb;
        end
        default: begin
        end
      endcase
    end
  end

  rzf_rdma_mul u_mul (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (mul_in_valid),
      .in_a       (mul_a),
      .in_b       (mul_b),
      .out_valid  (mul_out_valid),
      .out_product(mul_product)
  );

  always @(posedge clk) begin
    if (mul_out_valid) begin
      plan_product[plan_result_step[2:0]] <= mul_product;
    end
  end

  // Products that a segment start needs: K or the first Q head 0 and 1,
  // V 2 and 3, the first bias block 4 and the offset formed from 5; the
  // other segments step from the one before
  reg seg_products_ready;
  reg plan_bias_ready;

  always @(*) begin
    seg_products_ready = 1'b1;
    if (Q_STREAM != 0) begin
      if (seg_index == 0) begin
        seg_products_ready = plan_result_step >= 4'd2;
      end
    end else if (seg_index == SEG_K) begin
      seg_products_ready = plan_result_step >= 4'd2;
    end else if (seg_index == SEG_V) begin
      seg_products_ready = plan_result_step >= 4'd4;
    end else begin
      seg_products_ready = plan_bias_ready;
    end
  end

  // Segment sums: two adds per segment
  reg [RZF_ADDR_W-1:0] seg_op_a;
  reg [RZF_ADDR_W-1:0] seg_op_b;
  reg [RZF_ADDR_W-1:0] seg_op_c;
  wire seg_first_of_head = seg_sub_in_head == 4'd0;
  wire [RZF_ADDR_W-1:0] seg_addr_next = seg_sum + seg_op_c;

  always @(*) begin
    seg_op_a = seg_addr;
    seg_op_b = {{(RZF_ADDR_W - STRIDE_W) {1'b0}}, cfg_q_head_stride};
    seg_op_c = {RZF_ADDR_W{1'b0}};
    if (Q_STREAM != 0) begin
      if (seg_index == 0) begin
        seg_op_a = cfg_q_base;
        seg_op_b = plan_product[0];
        seg_op_c = plan_product[1];
      end
    end else if (seg_index == SEG_K) begin
      seg_op_a = cfg_k_base;
      seg_op_b = plan_product[0];
      seg_op_c = plan_product[1];
    end else if (seg_index == SEG_V) begin
      seg_op_a = cfg_v_base;
      seg_op_b = plan_product[2];
      seg_op_c = plan_product[3];
    end else if (seg_index == SEG_BIAS0) begin
      seg_op_a = cfg_bias_base;
      seg_op_b = plan_product[4];
      seg_op_c = plan_bias_offset;
    end else if (seg_first_of_head) begin
      seg_op_a = seg_head_base;
      seg_op_b = {{(RZF_ADDR_W - STRIDE_W) {1'b0}}, cfg_bias_head_stride};
      seg_op_c = plan_bias_offset;
    end else begin
      seg_op_b = {cfg_nkb[RZF_ADDR_W-BIAS_SHIFT-1:0], {BIAS_SHIFT{1'b0}}};
    end
  end

  // Walker arithmetic on the low bits: a burst never spans more than a page
  // plus one row, so 14 bits hold every distance.
  wire [REL_W-1:0] walk_row_end =
      walk_row_addr[REL_W-1:0] + {{(REL_W - ROW_BYTES_W) {1'b0}}, seg_row_bytes} -
      walk_burst[REL_W-1:0];
  wire [REL_W-1:0] walk_page_left = PAGE_BYTES - {2'b00, walk_burst[11:0]};
  wire walk_fits = walk_row_end <= walk_page_left;
  // A split lands inside the row, at most 511 bytes in
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REL_W-1:0] walk_into_row =
      walk_burst[REL_W-1:0] + walk_page_left - walk_row_addr[REL_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */
  wire walk_unit_aligned = seg_byte ? (walk_into_row[4:0] == 5'd0) : (walk_into_row[5:0] == 6'd0);
  wire [REL_W-1:0] walk_end_bytes = walk_fits ? walk_row_end : walk_page_left;
  wire [RZF_AXI_LEN_W-1:0] walk_beats = walk_end_bytes[REL_W-1:6] + {7'd0, |walk_end_bytes[5:0]};
  wire [RZF_ADDR_W-1:0] walk_next_row_addr =
      walk_row_addr + {{(RZF_ADDR_W - STRIDE_W) {1'b0}}, seg_stride};
  wire plan_cancel = halt | fill_stale[plan_fill];
  wire walk_grow = walk_fits & (walk_rows_left != 1) & seg_contig;

  // Tracker fields of a burst that starts at the cursor
  wire [DEST_W-1:0] start_dest_row =
      seg_dest + ({{(DEST_W - ROWS_W) {1'b0}}, walk_row} << (seg_row_pitch == 4'd8 ? 3 : 2));
  wire [DEST_W-1:0] start_dest =
      start_dest_row + ({{(DEST_W - 3) {1'b0}}, walk_unit} << (seg_unit_pitch - 1'b1));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      plan_state <= ST_IDLE;
      plan_fill <= {FILL_W{1'b0}};
      plan_step <= {STEP_W{1'b0}};
      plan_result_step <= {STEP_W{1'b0}};
      plan_bias_ready <= 1'b0;
      seg_index <= {SEG_W{1'b0}};
      walk_chained <= 1'b0;
      walk_chain_id <= {RZF_AXI_ID_W{1'b0}};
      setup_done <= 1'b0;
      planned <= 1'b0;
      chain_drop <= 1'b0;
      chain_drop_id <= {RZF_AXI_ID_W{1'b0}};
    end else if (eng_clear) begin
      plan_state <= ST_IDLE;
      plan_fill <= {FILL_W{1'b0}};
      plan_step <= {STEP_W{1'b0}};
      plan_result_step <= {STEP_W{1'b0}};
      plan_bias_ready <= 1'b0;
      seg_index <= {SEG_W{1'b0}};
      walk_chained <= 1'b0;
      walk_chain_id <= {RZF_AXI_ID_W{1'b0}};
      setup_done <= 1'b0;
      planned <= 1'b0;
      chain_drop <= 1'b0;
      chain_drop_id <= {RZF_AXI_ID_W{1'b0}};
    end else begin
      setup_done <= 1'b0;
      planned <= 1'b0;
      chain_drop <= 1'b0;
      if (mul_out_valid) begin
        plan_result_step <= plan_result_step + 1'b1;
      end
      if (plan_state != ST_IDLE && plan_step < PRODUCTS) begin
        plan_step <= plan_step + 1'b1;
      end
      if (plan_result_step == PRODUCTS) begin
        plan_bias_ready <= 1'b1;
      end

      case (plan_state)
        ST_IDLE: begin
          if (in_valid && plan_result_step == plan_step) begin
            plan_state <= ST_SETUP;
            plan_fill <= in_fill;
            plan_step <= {STEP_W{1'b0}};
            plan_result_step <= {STEP_W{1'b0}};
            plan_bias_ready <= 1'b0;
            walk_chained <= 1'b0;
          end
        end

        ST_SETUP: begin
          if (plan_step == SETUP_STEPS) begin
            plan_state <= ST_COUNT;
          end
        end

        ST_COUNT: begin
          setup_done <= 1'b1;
          seg_index  <= {SEG_W{1'b0}};
          plan_state <= ST_SEG_A;
        end

        ST_SEG_A: begin
          if (plan_cancel) begin
            plan_state <= ST_DONE;
          end else if (!seg_products_ready) begin
            plan_state <= ST_SEG_A;
          end else if (!seg_active) begin
            plan_state <= seg_last ? ST_DONE : ST_SEG_A;
            seg_index  <= seg_index + 1'b1;
          end else begin
            plan_state <= ST_SEG_B;
          end
        end

        ST_SEG_B: begin
          plan_state <= ST_START;
        end

        ST_START: begin
          plan_state <= ST_WALK;
        end

        ST_WALK: begin
          if (!walk_grow) begin
            plan_state <= ST_ISSUE;
          end
        end

        ST_ISSUE: begin
          if (plan_cancel) begin
            plan_state <= ST_DONE;
          end else if (br_ready) begin
            walk_chain_id <= br_id;
            walk_chained  <= br_chain_out;
            if (br_chain_out) begin
              plan_state <= ST_WALK;
            end else if (walk_more) begin
              plan_state <= ST_START;
            end else if (seg_last) begin
              plan_state <= ST_DONE;
            end else begin
              seg_index  <= seg_index + 1'b1;
              plan_state <= ST_SEG_A;
            end
          end
        end

        ST_DONE: begin
          planned <= 1'b1;
          chain_drop <= walk_chained;
          chain_drop_id <= walk_chain_id;
          walk_chained <= 1'b0;
          plan_state <= ST_IDLE;
        end

        default: begin
          plan_state <= ST_IDLE;
        end
      endcase
    end
  end

  // Datapath registers of the planner
  always @(posedge clk) begin
    if (plan_state == ST_IDLE && in_valid) begin
      plan_kv_head <= in_kv_head;
      plan_block <= in_block;
      plan_tile <= in_tile;
    end

    if (plan_state == ST_SETUP) begin
      plan_q_rows <= q_none ? {ROWS_W{1'b0}} :
          (q_left[RZF_POS_W-1:0] > {{(RZF_POS_W - RZF_BROW_W - 1) {1'b0}}, q_rows_per_head}) ?
          {{(ROWS_W - RZF_BROW_W - 1) {1'b0}}, q_rows_per_head} : q_left[ROWS_W-1:0];
      plan_k_rows <= k_none ? {ROWS_W{1'b0}} :
          (k_left[RZF_POS_W-1:0] > RZF_TILE_KEYS) ? TILE_ROWS : k_left[ROWS_W-1:0];
    end

    if (plan_state == ST_COUNT) begin
      setup_rows <= (Q_STREAM != 0) ? plan_q_rows : plan_k_rows;
    end

    if (plan_result_step == PRODUCTS) begin
      plan_bias_offset <= (plan_product[5] + {12'b0, plan_tile}) << BIAS_SHIFT;
    end

    if (plan_state == ST_SEG_A) begin
      seg_sum <= seg_op_a + seg_op_b;
    end

    if (plan_state == ST_SEG_B) begin
      seg_addr <= seg_addr_next;
      if (seg_index == SEG_BIAS0 || seg_first_of_head) begin
        seg_head_base <= seg_sum;
      end
      walk_row_addr <= seg_addr_next;
      walk_cursor <= seg_addr_next[RZF_ADDR_W-1:4];
      walk_row <= {ROWS_W{1'b0}};
      walk_rows_left <= seg_rows;
      walk_unit <= 3'd0;
    end

    // Tracker fields are taken where a burst starts
    if (plan_state == ST_START) begin
      walk_burst <= {walk_cursor[RZF_ADDR_W-1:6], 6'b0};
      br_pos <= {1'b0, walk_cursor[5:4]};
      br_unit <= walk_unit;
      br_upr <= seg_upr;
      br_full <= seg_full;
      br_tail <= seg_tail;
      br_kind <= seg_kind;
      br_dest <= start_dest;
      br_dest_row <= start_dest_row;
      br_row_pitch <= seg_row_pitch;
      br_unit_pitch <= seg_unit_pitch;
      br_rows <= seg_contig ? walk_rows_left : 8'd1;
      br_qrow <= seg_qrow + walk_row[RZF_BROW_W-1:0];
    end

    if (plan_state == ST_WALK && walk_grow) begin
      walk_row_addr <= walk_next_row_addr;
      walk_row <= walk_row + 1'b1;
      walk_rows_left <= walk_rows_left - 1'b1;
    end

    if (plan_state == ST_ISSUE && br_ready && br_chain_out) begin
      walk_burst <= walk_burst + {{(RZF_ADDR_W - REL_W) {1'b0}}, walk_page_left};
    end

    if (plan_state == ST_WALK && !walk_grow) begin
      br_addr <= walk_burst;
      br_len <= walk_beats[RZF_AXI_LEN_W-1:0] - 1'b1;
      br_chain_in <= walk_chained;
      br_chain_id <= walk_chain_id;
      br_chain_out <= ~walk_fits & ~walk_unit_aligned;
      walk_more <= walk_fits ? (walk_rows_left != 1) : 1'b1;
      if (walk_fits) begin
        // Next burst at the next row
        walk_row_addr <= walk_next_row_addr;
        walk_cursor <= walk_next_row_addr[RZF_ADDR_W-1:4];
        walk_row <= walk_row + 1'b1;
        walk_rows_left <= walk_rows_left - 1'b1;
        walk_unit <= 3'd0;
      end else begin
        // Next burst at the page boundary, inside this row
        walk_cursor <=
            walk_burst[RZF_ADDR_W-1:4] + {{(RZF_ADDR_W - REL_W) {1'b0}}, walk_page_left[REL_W-1:4]};
        walk_unit <= seg_byte ? walk_into_row[7:5] : walk_into_row[8:6];
      end
    end
  end

  // A new fill waits for the products of a cancelled one to leave the
  // multiplier
  assign in_ready = (plan_state == ST_IDLE) & (plan_result_step == plan_step);
  assign busy = plan_state != ST_IDLE;
  assign cur_fill = plan_fill;
  assign br_valid = (plan_state == ST_ISSUE) & ~plan_cancel;
  assign br_fill = plan_fill;

endmodule
