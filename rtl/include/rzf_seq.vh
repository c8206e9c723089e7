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
// Checkpoint for the sequencer pair's reload record, lowest field first
localparam SEQ_CKP_MODE_W = 2;
localparam [SEQ_CKP_MODE_W-1:0] SEQ_CKP_START = 2'd0;  // issue cursor at a block start
localparam [SEQ_CKP_MODE_W-1:0] SEQ_CKP_RESUME = 2'd1;  // inside a tile
localparam [SEQ_CKP_MODE_W-1:0] SEQ_CKP_DONE = 2'd2;  // every block issued
localparam SEQ_CKP_HEAD_LSB = 0;
localparam SEQ_CKP_BLOCK_LSB = SEQ_CKP_HEAD_LSB + RZF_HEAD_W;
localparam SEQ_CKP_ROW0_LSB = SEQ_CKP_BLOCK_LSB + RZF_POS_W;
localparam SEQ_CKP_BANK_LSB = SEQ_CKP_ROW0_LSB + RZF_POS_W;
localparam SEQ_CKP_BSEQ_LSB = SEQ_CKP_BANK_LSB + RZF_O_BANK_W;
localparam SEQ_CKP_QSEQ_LSB = SEQ_CKP_BSEQ_LSB + SEQ_BLOCK_SEQ_W;
localparam SEQ_CKP_NONE_BIT = SEQ_CKP_QSEQ_LSB + SEQ_Q_SEQ_W;
localparam SEQ_CKP_DSUB_LSB = SEQ_CKP_NONE_BIT + 1;
localparam SEQ_CKP_DPOP_BIT = SEQ_CKP_DSUB_LSB + RZF_SUB_W;
localparam SEQ_CKP_MODE_LSB = SEQ_CKP_DPOP_BIT + 1;
localparam SEQ_CKP_OFS_LSB = SEQ_CKP_MODE_LSB + SEQ_CKP_MODE_W;
localparam SEQ_CKP_TILE_LSB = SEQ_CKP_OFS_LSB + SEQ_RING_PTR_W;
localparam SEQ_CKP_TSEQ_LSB = SEQ_CKP_TILE_LSB + SEQ_TILE_W;
localparam SEQ_CKP_LEFT_LSB = SEQ_CKP_TSEQ_LSB + SEQ_TILE_SEQ_W;
localparam SEQ_CKP_SFULL_LSB = SEQ_CKP_LEFT_LSB + RZF_SUBS;
localparam SEQ_CKP_SEPOCH_LSB = SEQ_CKP_SFULL_LSB + RZF_KV_SLOTS;
localparam SEQ_CKP_QFULL_LSB = SEQ_CKP_SEPOCH_LSB + RZF_KV_SLOTS * SEQ_EPOCH_W;
localparam SEQ_CKP_QOWNER_LSB = SEQ_CKP_QFULL_LSB + RZF_Q_BUFS;
localparam SEQ_CKP_QEPOCH_LSB = SEQ_CKP_QOWNER_LSB + RZF_Q_BUFS * SEQ_Q_SEQ_W;
localparam SEQ_CKP_W = SEQ_CKP_QEPOCH_LSB + RZF_Q_BUFS * SEQ_EPOCH_W;
/* verilator lint_on UNUSEDPARAM */
