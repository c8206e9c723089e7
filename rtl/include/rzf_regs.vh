// Register offsets, fields and reset values

// Each including module uses only some of these.
/* verilator lint_off UNUSEDPARAM */

localparam [11:0] RZF_R_ID = 12'h000;
localparam [11:0] RZF_R_VERSION = 12'h004;
localparam [11:0] RZF_R_BUILD_CFG = 12'h008;
localparam [11:0] RZF_R_CTRL = 12'h010;
localparam [11:0] RZF_R_STATUS = 12'h014;
localparam [11:0] RZF_R_IRQ_STATUS = 12'h018;
localparam [11:0] RZF_R_IRQ_ENABLE = 12'h01C;
localparam [11:0] RZF_R_RING_BASE_LO = 12'h020;
localparam [11:0] RZF_R_RING_BASE_HI = 12'h024;
localparam [11:0] RZF_R_RING_SIZE = 12'h028;
localparam [11:0] RZF_R_RING_HEAD = 12'h02C;
localparam [11:0] RZF_R_RING_TAIL = 12'h030;
localparam [11:0] RZF_R_JOBS_DONE = 12'h034;
localparam [11:0] RZF_R_LAST_STATUS = 12'h038;
localparam [11:0] RZF_R_LAST_ERR_ADDR_LO = 12'h03C;
localparam [11:0] RZF_R_LAST_ERR_ADDR_HI = 12'h040;
localparam [11:0] RZF_R_FAULT_STATUS = 12'h100;
localparam [11:0] RZF_R_FAULT_CAUSE = 12'h104;
localparam [11:0] RZF_R_FAULT_CORRECTED = 12'h108;
localparam [11:0] RZF_R_FAULT_RECOVERED = 12'h10C;
localparam [11:0] RZF_R_FAULT_REFETCHED = 12'h110;
localparam [11:0] RZF_R_FAULT_ECC_ADDR = 12'h114;
localparam [11:0] RZF_R_WATCHDOG_LIMIT = 12'h118;
localparam [11:0] RZF_R_DEADLINE_MARGIN = 12'h11C;
localparam [11:0] RZF_R_SCRUB_INTERVAL = 12'h120;
localparam [11:0] RZF_R_SELFTEST = 12'h124;
localparam [11:0] RZF_R_INJ_CTRL = 12'h128;
localparam [11:0] RZF_R_INJ_MASK = 12'h12C;
localparam [11:0] RZF_R_INJ_ADDR = 12'h130;
localparam [11:0] RZF_R_PERF_CTRL = 12'h200;
localparam [11:0] RZF_R_PERF_BUSY_LO = 12'h208;
localparam [11:0] RZF_R_PERF_SCORE_LO = 12'h210;
localparam [11:0] RZF_R_PERF_OUT_LO = 12'h218;
localparam [11:0] RZF_R_PERF_STALL_KV_LO = 12'h220;
localparam [11:0] RZF_R_PERF_STALL_Q_LO = 12'h228;
localparam [11:0] RZF_R_PERF_STALL_BANK_LO = 12'h230;
localparam [11:0] RZF_R_PERF_STALL_WR_LO = 12'h238;
localparam [11:0] RZF_R_PERF_MACS_LO = 12'h240;
localparam RZF_PERF_COUNTERS = 8;

localparam [31:0] RZF_ID_VALUE = 32'h525A_4641;
localparam [31:0] RZF_VERSION_VALUE = 32'h0001_0000;

// BUILD_CFG
localparam RZF_BUILD_FP8 = 0;
localparam RZF_BUILD_BIAS = 1;
localparam RZF_BUILD_SAFETY = 2;
localparam RZF_BUILD_KV_SLOTS_LSB = 8;
localparam RZF_BUILD_KV_SLOTS_W = 4;
localparam RZF_BUILD_D_MAX16_LSB = 16;
localparam RZF_BUILD_D_MAX16_W = 8;

// CTRL
localparam RZF_CTRL_ENABLE = 0;
localparam RZF_CTRL_STOP_ON_ERROR = 1;
localparam RZF_CTRL_ENGINE_RESET = 2;
localparam RZF_CTRL_RESUME = 3;

// STATUS
localparam RZF_STAT_BUSY = 0;
localparam RZF_STAT_HALTED = 1;
localparam RZF_STAT_RESETTING = 2;
localparam RZF_STAT_FATAL = 3;
localparam RZF_STAT_QUEUE_EMPTY = 4;

// IRQ_STATUS and IRQ_ENABLE
localparam RZF_IRQ_W = 6;
localparam RZF_IRQ_JOB_DONE = 0;
localparam RZF_IRQ_JOB_ERROR = 1;
localparam RZF_IRQ_HALT = 2;
localparam RZF_IRQ_FATAL = 3;
localparam RZF_IRQ_FAULT_EVENT = 4;
localparam RZF_IRQ_DOORBELL_ERROR = 5;

// Ring
localparam RZF_RING_LOG2_MIN = 1;
localparam RZF_RING_LOG2_MAX = 12;
localparam RZF_RING_IDX_W = 13;

// FAULT_STATUS
localparam RZF_FS_W = 12;
localparam RZF_FS_CORRECTED = 0;
localparam RZF_FS_UNCORRECTABLE = 1;
localparam RZF_FS_SCORE_CHECKSUM = 2;
localparam RZF_FS_OUT_CHECKSUM = 3;
localparam RZF_FS_LOCKSTEP = 4;
localparam RZF_FS_DEADLINE = 5;
localparam RZF_FS_WATCHDOG = 6;
localparam RZF_FS_CONFIG_PARITY = 7;
localparam RZF_FS_FATAL = 8;
localparam RZF_FS_SELFTEST_PASS = 9;
localparam RZF_FS_SELFTEST_FAIL = 10;
localparam RZF_FS_REFETCH = 11;

// FAULT_CAUSE
localparam RZF_CAUSE_EVENT_LSB = 0;
localparam RZF_CAUSE_FATAL_CLASS_LSB = 8;
localparam RZF_CAUSE_FATAL_UNIT_LSB = 16;
localparam RZF_CAUSE_FATAL_UNIT_W = 8;
// Units of a refused scratchpad write: into a committed region, or with a
// failed place parity
localparam [7:0] RZF_CAUSE_U_SPAD = 8'd8;
localparam [7:0] RZF_CAUSE_U_SPAD_PARITY = 8'd10;

// FAULT_ECC_ADDR
localparam RZF_ECC_ADDR_WORD_LSB = 0;
localparam RZF_ECC_ADDR_WORD_W = 16;
localparam RZF_ECC_ADDR_REGION_LSB = 16;
localparam RZF_ECC_ADDR_REGION_W = 8;
localparam [7:0] RZF_ECC_REGION_DESC = 8'd4;  // job queue's running descriptor copy

// SELFTEST
localparam RZF_SELFTEST_START = 0;
localparam RZF_SELFTEST_PASS_LSB = 8;  // one bit per comparator, RZF_LS_ST_UNITS
localparam RZF_SELFTEST_FAIL_LSB = 16;

// INJ_CTRL and INJ_ADDR fields
localparam RZF_INJ_ARM_BIT = 0;
localparam RZF_INJ_TARGET_LSB = 1;
localparam RZF_INJ_TARGET_W = 3;
localparam RZF_INJ_UNIT_LSB = 8;
localparam RZF_INJ_UNIT_W = 8;
localparam RZF_INJ_DELAY_LSB = 16;
localparam RZF_INJ_DELAY_W = 16;
localparam [2:0] RZF_INJ_T_SPAD = 3'd1;
localparam [2:0] RZF_INJ_T_CMP = 3'd2;
localparam [2:0] RZF_INJ_T_CHECK = 3'd3;
localparam [2:0] RZF_INJ_T_SHADOW = 3'd4;
localparam [7:0] RZF_INJ_U_SEQ = 8'd1;
localparam [7:0] RZF_INJ_U_RDMA = 8'd2;
localparam [7:0] RZF_INJ_U_WDMA = 8'd3;
localparam [7:0] RZF_INJ_U_SOFTMAX = 8'd4;
localparam [7:0] RZF_INJ_U_NORM = 8'd5;
localparam [7:0] RZF_INJ_U_SCORE = 8'd6;
localparam [7:0] RZF_INJ_U_OUT = 8'd7;
localparam RZF_INJ_ADDR_WORD_LSB = 0;
localparam RZF_INJ_ADDR_WORD_W = 16;
localparam RZF_INJ_ADDR_REGION_LSB = 16;
localparam RZF_INJ_ADDR_REGION_W = 8;
localparam RZF_INJ_ADDR_GROUP_LSB = 24;
localparam RZF_INJ_ADDR_GROUP_W = 5;

// Reset values
localparam [31:0] RZF_WATCHDOG_RESET = 32'h0000_0100;
localparam [31:0] RZF_DEADLINE_RESET = 32'h0000_0100;
localparam [31:0] RZF_SCRUB_RESET = 32'h0000_0400;
/* verilator lint_on UNUSEDPARAM */
