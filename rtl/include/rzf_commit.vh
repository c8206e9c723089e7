// Commit controller sizes and commit record layout, derived from
// rzf_params.vh and rzf_seq.vh (include both first)

// Each including module uses only some of these.
/* verilator lint_off UNUSEDPARAM */

// Sizes shared with the sequencer
localparam CMT_ENTRY_W = SEQ_RING_IDX_W;  // block ring entry
localparam CMT_TILE_W = SEQ_TILE_W;
localparam CMT_COUNT_W = SEQ_INFLIGHT_W;  // slices in flight, up to one per tag
localparam CMT_PERIOD_W = SEQ_PERIOD_W;
localparam CMT_MIN_PERIOD = SEQ_MIN_PERIOD;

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
localparam CMT_DRAIN_IDX_W = $clog2(CMT_DRAIN_DEPTH);

// Commit record: one word per sub-block, then the global word
localparam CMT_REC_WORDS = RZF_SUBS + 1;
localparam CMT_REC_IDX_W = $clog2(CMT_REC_WORDS);
localparam CMT_REC_GLOBAL = RZF_SUBS;
localparam CMT_RS_TILE_LSB = 0;
localparam CMT_RS_BANK_LSB = CMT_RS_TILE_LSB + CMT_TILE_W;
localparam CMT_RS_ENTRY_LSB = CMT_RS_BANK_LSB + RZF_O_BANK_W;
localparam CMT_RS_VALID_BIT = CMT_RS_ENTRY_LSB + CMT_ENTRY_W;
localparam CMT_RG_OLDEST_LSB = 0;
localparam CMT_RG_INFLIGHT_LSB = CMT_RG_OLDEST_LSB + RZF_TAG_W;
localparam CMT_RG_SLOTS_LSB = CMT_RG_INFLIGHT_LSB + CMT_COUNT_W;
localparam CMT_RG_QBUFS_LSB = CMT_RG_SLOTS_LSB + RZF_KV_SLOTS;
/* verilator lint_on UNUSEDPARAM */
