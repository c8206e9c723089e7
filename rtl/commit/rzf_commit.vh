// Commit controller sizes and commit record layout

// Sizes shared with the sequencer's own constants
localparam CMT_ENTRY_W = 2;  // block ring entry
localparam CMT_TILE_W = 28;
localparam CMT_COUNT_W = 5;  // slices in flight, up to one per tag
localparam CMT_PERIOD_W = 6;
localparam CMT_MIN_PERIOD = 16;

// Completion deadline: issue time plus this latency plus DEADLINE_MARGIN.
// A slice can wait for its operand load, then for each stage ahead of it, so
// the latency allows eight slice periods and a fixed allowance for pipeline
// depth and scratchpad grant bubbles.
localparam CMT_LAT_PERIODS_LOG = 3;
localparam CMT_LAT_FIXED = 128;
localparam CMT_TIME_W = 26;
localparam CMT_BUDGET_W = 24;  // budgets saturate here, about 35 ms

// Drains handed to the normalizer and not yet written
localparam CMT_DRAIN_DEPTH = 32;
localparam CMT_DRAIN_IDX_W = 5;

// Commit record: words 0 to 7 per sub-block, word 8 global
localparam CMT_REC_WORDS = 9;
localparam CMT_REC_IDX_W = 4;
localparam CMT_REC_GLOBAL = 8;
localparam CMT_RS_TILE_LSB = 0;
localparam CMT_RS_BANK_LSB = 28;
localparam CMT_RS_ENTRY_LSB = 30;
localparam CMT_RS_VALID_BIT = 32;
localparam CMT_RG_OLDEST_LSB = 0;
localparam CMT_RG_INFLIGHT_LSB = 4;
localparam CMT_RG_SLOTS_LSB = 9;
localparam CMT_RG_QBUFS_LSB = 13;
