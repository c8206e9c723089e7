// Tile sequencer and commit controller sizes

// Job loops
localparam SEQ_PERIOD_W = 6;
localparam SEQ_MIN_PERIOD = 16;  // softmax rate, one row per cycle
localparam SEQ_GROUP_LOG_W = 2;
localparam SEQ_BLOCK_LOG = 7;  // 128-row query block
localparam [2:0] SEQ_SUB_MASK_G1 = 3'd7;
localparam SEQ_TILES_W = 29;  // tile counts reach 2^28
localparam SEQ_TILE_W = 28;  // tile index
localparam SEQ_ROWS_W = 5;

// Block ring
localparam SEQ_RING_DEPTH = 4;
localparam SEQ_RING_IDX_W = 2;
localparam SEQ_RING_PTR_W = 3;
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
localparam SEQ_FILL_BUF_W = 2;
localparam SEQ_FILL_TILE_W = 28;
localparam SEQ_NONFINITE_W = 128;
localparam [1:0] SEQ_BUF_FREE = 2'd0;
localparam [1:0] SEQ_BUF_FILLING = 2'd1;
localparam [1:0] SEQ_BUF_FULL = 2'd2;

// Slices in flight (one per tag)
localparam SEQ_INFLIGHT_W = 5;
localparam SEQ_MAX_INFLIGHT = 16;

// Drain bank bookkeeping: a block may write its drain bank once the block
// three back has drained, and its other bank once the block two back has.
localparam SEQ_DRAIN_LAG_D = 2;
localparam SEQ_DRAIN_LAG_X = 1;
