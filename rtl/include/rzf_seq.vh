// Tile sequencer sizes, derived from rzf_params.vh (include that first)

// Each including module uses only some of these.
/* verilator lint_off UNUSEDPARAM */

// Job loops
localparam SEQ_PERIOD_W = $clog2(RZF_D_MAX / 4) + 1;  // slice period up to d/4
localparam SEQ_MIN_PERIOD = RZF_SUB_ROWS;  // softmax rate, one row per cycle
localparam SEQ_GROUP_LOG_W = $clog2(RZF_SUB_W + 1);  // log2 of G, up to 8 heads per group
localparam SEQ_BLOCK_LOG = RZF_BROW_W;
localparam [RZF_SUB_W-1:0] SEQ_SUB_MASK_G1 = {RZF_SUB_W{1'b1}};  // every sub-block
localparam SEQ_TILE_W = RZF_POS_W - $clog2(RZF_TILE_KEYS);  // tile index
localparam SEQ_TILES_W = SEQ_TILE_W + 1;  // tile counts reach 2^28
localparam SEQ_ROWS_W = RZF_ROW_W + 1;

// Block ring
localparam SEQ_RING_DEPTH = 4;
localparam SEQ_RING_IDX_W = $clog2(SEQ_RING_DEPTH);
localparam SEQ_RING_PTR_W = SEQ_RING_IDX_W + 1;
localparam SEQ_BLOCK_SEQ_W = 4;
localparam SEQ_Q_SEQ_W = 3;
localparam SEQ_TILE_SEQ_W = 3;

// Look-ahead
localparam SEQ_KV_AHEAD = 2;  // K/V tiles fetched beyond the issuing one
localparam SEQ_Q_AHEAD = 1;  // query blocks fetched beyond the issuing one

// Buffers and fills
localparam SEQ_EPOCH_W = 4;
localparam SEQ_FILL_KIND_W = 2;
localparam [1:0] SEQ_FILL_Q = 2'd0;
localparam [1:0] SEQ_FILL_KV = 2'd1;
localparam SEQ_FILL_BUF_W = RZF_SLOT_W;
localparam SEQ_FILL_TILE_W = SEQ_TILE_W;
localparam SEQ_NONFINITE_W = RZF_BLOCK_ROWS;
localparam [1:0] SEQ_BUF_FREE = 2'd0;
localparam [1:0] SEQ_BUF_FILLING = 2'd1;
localparam [1:0] SEQ_BUF_FULL = 2'd2;

// Slices in flight (one per tag)
localparam SEQ_INFLIGHT_W = RZF_TAG_W + 1;
localparam SEQ_MAX_INFLIGHT = 1 << RZF_TAG_W;

// Drain bank bookkeeping: a block may write its drain bank once the block
// three back has drained, and its other bank once the block two back has.
localparam SEQ_DRAIN_LAG_D = 2;
localparam SEQ_DRAIN_LAG_X = 1;
/* verilator lint_on UNUSEDPARAM */
