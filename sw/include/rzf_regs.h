/* Ruzizi-FA register map, job descriptor and completion record */
#ifndef RZF_REGS_H
#define RZF_REGS_H

/* Register offsets (AXI4-Lite, 4 KiB space) */
#define RZF_R_ID                 0x000u
#define RZF_R_VERSION            0x004u
#define RZF_R_BUILD_CFG          0x008u
#define RZF_R_CTRL               0x010u
#define RZF_R_STATUS             0x014u
#define RZF_R_IRQ_STATUS         0x018u
#define RZF_R_IRQ_ENABLE         0x01Cu
#define RZF_R_RING_BASE_LO       0x020u
#define RZF_R_RING_BASE_HI       0x024u
#define RZF_R_RING_SIZE          0x028u
#define RZF_R_RING_HEAD          0x02Cu
#define RZF_R_RING_TAIL          0x030u
#define RZF_R_JOBS_DONE          0x034u
#define RZF_R_LAST_STATUS        0x038u
#define RZF_R_LAST_ERR_ADDR_LO   0x03Cu
#define RZF_R_LAST_ERR_ADDR_HI   0x040u
#define RZF_R_FAULT_STATUS       0x100u
#define RZF_R_FAULT_CAUSE        0x104u
#define RZF_R_FAULT_CORRECTED    0x108u
#define RZF_R_FAULT_RECOVERED    0x10Cu
#define RZF_R_FAULT_REFETCHED    0x110u
#define RZF_R_FAULT_ECC_ADDR     0x114u
#define RZF_R_WATCHDOG_LIMIT     0x118u
#define RZF_R_DEADLINE_MARGIN    0x11Cu
#define RZF_R_SCRUB_INTERVAL     0x120u
#define RZF_R_SELFTEST           0x124u
#define RZF_R_INJ_CTRL           0x128u
#define RZF_R_INJ_MASK           0x12Cu
#define RZF_R_INJ_ADDR           0x130u
#define RZF_R_PERF_CTRL          0x200u
#define RZF_R_PERF_BUSY_LO       0x208u
#define RZF_R_PERF_SCORE_LO      0x210u
#define RZF_R_PERF_OUT_LO        0x218u
#define RZF_R_PERF_STALL_KV_LO   0x220u
#define RZF_R_PERF_STALL_Q_LO    0x228u
#define RZF_R_PERF_STALL_BANK_LO 0x230u
#define RZF_R_PERF_STALL_WR_LO   0x238u
#define RZF_R_PERF_MACS_LO       0x240u

/* Each _HI word follows its _LO word; reading _LO latches _HI. */
#define RZF_PERF_HI_OFFSET       0x4u
#define RZF_PERF_COUNTERS        8u
#define RZF_PERF_MACS_UNIT       1024u

/* Identification */
#define RZF_ID_VALUE             0x525A4641u
#define RZF_VERSION_VALUE        0x00010000u
#define RZF_VERSION_MAJOR_SHIFT  16u
#define RZF_VERSION_MAJOR_MASK   0xFFFF0000u
#define RZF_VERSION_MINOR_SHIFT  0u
#define RZF_VERSION_MINOR_MASK   0x0000FFFFu

/* BUILD_CFG */
#define RZF_BUILD_FP8_SHIFT      0u
#define RZF_BUILD_FP8_MASK       0x00000001u
#define RZF_BUILD_BIAS_SHIFT     1u
#define RZF_BUILD_BIAS_MASK      0x00000002u
#define RZF_BUILD_SAFETY_SHIFT   2u
#define RZF_BUILD_SAFETY_MASK    0x00000004u
#define RZF_BUILD_KV_SLOTS_SHIFT 8u
#define RZF_BUILD_KV_SLOTS_MASK  0x00000F00u
#define RZF_BUILD_D_MAX16_SHIFT  16u
#define RZF_BUILD_D_MAX16_MASK   0x00FF0000u

/* CTRL */
#define RZF_CTRL_ENABLE_SHIFT          0u
#define RZF_CTRL_ENABLE_MASK           0x00000001u
#define RZF_CTRL_STOP_ON_ERROR_SHIFT   1u
#define RZF_CTRL_STOP_ON_ERROR_MASK    0x00000002u
#define RZF_CTRL_ENGINE_RESET_SHIFT    2u
#define RZF_CTRL_ENGINE_RESET_MASK     0x00000004u
#define RZF_CTRL_RESUME_SHIFT          3u
#define RZF_CTRL_RESUME_MASK           0x00000008u

/* STATUS */
#define RZF_STAT_BUSY_SHIFT            0u
#define RZF_STAT_BUSY_MASK             0x00000001u
#define RZF_STAT_HALTED_SHIFT          1u
#define RZF_STAT_HALTED_MASK           0x00000002u
#define RZF_STAT_RESETTING_SHIFT       2u
#define RZF_STAT_RESETTING_MASK        0x00000004u
#define RZF_STAT_FATAL_SHIFT           3u
#define RZF_STAT_FATAL_MASK            0x00000008u
#define RZF_STAT_QUEUE_EMPTY_SHIFT     4u
#define RZF_STAT_QUEUE_EMPTY_MASK      0x00000010u
#define RZF_STATUS_RESET               0x00000010u

/* IRQ_STATUS (W1C) and IRQ_ENABLE */
#define RZF_IRQ_JOB_DONE_SHIFT         0u
#define RZF_IRQ_JOB_DONE_MASK          0x00000001u
#define RZF_IRQ_JOB_ERROR_SHIFT        1u
#define RZF_IRQ_JOB_ERROR_MASK         0x00000002u
#define RZF_IRQ_HALT_SHIFT             2u
#define RZF_IRQ_HALT_MASK              0x00000004u
#define RZF_IRQ_FATAL_SHIFT            3u
#define RZF_IRQ_FATAL_MASK             0x00000008u
#define RZF_IRQ_FAULT_EVENT_SHIFT      4u
#define RZF_IRQ_FAULT_EVENT_MASK       0x00000010u
#define RZF_IRQ_DOORBELL_ERROR_SHIFT   5u
#define RZF_IRQ_DOORBELL_ERROR_MASK    0x00000020u
#define RZF_IRQ_ALL_MASK               0x0000003Fu

/* Descriptor ring */
#define RZF_RING_BASE_LO_MASK          0xFFFFFF80u
#define RZF_RING_BASE_HI_MASK          0x000000FFu
#define RZF_RING_SIZE_MASK             0x0000000Fu
#define RZF_RING_SIZE_RESET            1u
#define RZF_RING_LOG2_MIN              1u
#define RZF_RING_LOG2_MAX              12u
#define RZF_RING_INDEX_MASK            0x00001FFFu
#define RZF_LAST_ERR_ADDR_HI_MASK      0x000000FFu

/* FAULT_STATUS (W1C) */
#define RZF_FS_CORRECTED_SHIFT         0u
#define RZF_FS_UNCORRECTABLE_SHIFT     1u
#define RZF_FS_SCORE_CHECKSUM_SHIFT    2u
#define RZF_FS_OUT_CHECKSUM_SHIFT      3u
#define RZF_FS_LOCKSTEP_SHIFT          4u
#define RZF_FS_DEADLINE_SHIFT          5u
#define RZF_FS_WATCHDOG_SHIFT          6u
#define RZF_FS_CONFIG_PARITY_SHIFT     7u
#define RZF_FS_FATAL_SHIFT             8u
#define RZF_FS_SELFTEST_PASS_SHIFT     9u
#define RZF_FS_SELFTEST_FAIL_SHIFT     10u
#define RZF_FS_REFETCH_SHIFT           11u
#define RZF_FS_CORRECTED_MASK          0x00000001u
#define RZF_FS_UNCORRECTABLE_MASK      0x00000002u
#define RZF_FS_SCORE_CHECKSUM_MASK     0x00000004u
#define RZF_FS_OUT_CHECKSUM_MASK       0x00000008u
#define RZF_FS_LOCKSTEP_MASK           0x00000010u
#define RZF_FS_DEADLINE_MASK           0x00000020u
#define RZF_FS_WATCHDOG_MASK           0x00000040u
#define RZF_FS_CONFIG_PARITY_MASK      0x00000080u
#define RZF_FS_FATAL_MASK              0x00000100u
#define RZF_FS_SELFTEST_PASS_MASK      0x00000200u
#define RZF_FS_SELFTEST_FAIL_MASK      0x00000400u
#define RZF_FS_REFETCH_MASK            0x00000800u
#define RZF_FS_ALL_MASK                0x00000FFFu

/* FAULT_CAUSE */
#define RZF_CAUSE_EVENT_SHIFT          0u
#define RZF_CAUSE_EVENT_MASK           0x0000000Fu
#define RZF_CAUSE_FATAL_CLASS_SHIFT    8u
#define RZF_CAUSE_FATAL_CLASS_MASK     0x00000F00u
#define RZF_CAUSE_FATAL_UNIT_SHIFT     16u
#define RZF_CAUSE_FATAL_UNIT_MASK      0x00FF0000u
/* FAULT_CAUSE units of a refused scratchpad write */
#define RZF_CAUSE_UNIT_SPAD            8u
#define RZF_CAUSE_UNIT_SPAD_PARITY     10u

/* FAULT_ECC_ADDR */
#define RZF_ECC_ADDR_WORD_SHIFT        0u
#define RZF_ECC_ADDR_WORD_MASK         0x0000FFFFu
#define RZF_ECC_ADDR_REGION_SHIFT      16u
#define RZF_ECC_ADDR_REGION_MASK       0x00FF0000u
/* FAULT_ECC_ADDR regions */
#define RZF_ECC_REGION_Q               0u
#define RZF_ECC_REGION_KV              1u
#define RZF_ECC_REGION_O               2u
#define RZF_ECC_REGION_RS              3u
#define RZF_ECC_REGION_DESC            4u

/* Watchdog, deadline and scrubber */
#define RZF_WATCHDOG_RESET             0x00000100u
#define RZF_WATCHDOG_UNIT_CYCLES       1024u
#define RZF_DEADLINE_RESET             0x00000100u
#define RZF_SCRUB_RESET                0x00000400u

/* SELFTEST */
#define RZF_SELFTEST_START_SHIFT       0u
#define RZF_SELFTEST_START_MASK        0x00000001u
#define RZF_SELFTEST_PASS_SHIFT        8u
#define RZF_SELFTEST_PASS_MASK         0x00003F00u
#define RZF_SELFTEST_FAIL_SHIFT        16u
#define RZF_SELFTEST_FAIL_MASK         0x003F0000u
/* Comparator bits within the PASS and FAIL fields */
#define RZF_SELFTEST_SEQ               0u
#define RZF_SELFTEST_RDMA              1u
#define RZF_SELFTEST_WDMA              2u
#define RZF_SELFTEST_SOFTMAX           3u
#define RZF_SELFTEST_NORM              4u
#define RZF_SELFTEST_JOBQ              5u

/* INJ_CTRL */
#define RZF_INJ_ARM_SHIFT              0u
#define RZF_INJ_ARM_MASK               0x00000001u
#define RZF_INJ_TARGET_SHIFT           1u
#define RZF_INJ_TARGET_MASK            0x0000000Eu
#define RZF_INJ_UNIT_SHIFT             8u
#define RZF_INJ_UNIT_MASK              0x0000FF00u
#define RZF_INJ_DELAY_SHIFT            16u
#define RZF_INJ_DELAY_MASK             0xFFFF0000u
#define RZF_INJ_TARGET_SPAD_WRITE      1u
#define RZF_INJ_TARGET_COMPARATOR      2u
#define RZF_INJ_TARGET_CHECKSUM        3u
#define RZF_INJ_TARGET_SHADOW          4u
#define RZF_INJ_UNIT_SEQ               1u
#define RZF_INJ_UNIT_RDMA              2u
#define RZF_INJ_UNIT_WDMA              3u
#define RZF_INJ_UNIT_SOFTMAX           4u
#define RZF_INJ_UNIT_NORM              5u
#define RZF_INJ_UNIT_SCORE             6u
#define RZF_INJ_UNIT_OUT               7u

/* INJ_ADDR */
#define RZF_INJ_ADDR_WORD_SHIFT        0u
#define RZF_INJ_ADDR_WORD_MASK         0x0000FFFFu
#define RZF_INJ_ADDR_REGION_SHIFT      16u
#define RZF_INJ_ADDR_REGION_MASK       0x00FF0000u
#define RZF_INJ_ADDR_GROUP_SHIFT       24u
#define RZF_INJ_ADDR_GROUP_MASK        0x1F000000u

/* PERF_CTRL (W1S) */
#define RZF_PERF_CLEAR_SHIFT           0u
#define RZF_PERF_CLEAR_MASK            0x00000001u

/* Job descriptor: 128 bytes, 32 little-endian words; word indices */
#define RZF_DESC_BYTES           128u
#define RZF_DESC_WORDS           32u
#define RZF_DW_FLAGS             0u
#define RZF_DW_KV_HEADS          1u
#define RZF_DW_LEN_Q             2u
#define RZF_DW_LEN_K             3u
#define RZF_DW_CAUSAL_OFFSET     4u
#define RZF_DW_SCALE             5u
#define RZF_DW_Q_BASE            6u
#define RZF_DW_K_BASE            8u
#define RZF_DW_V_BASE            10u
#define RZF_DW_O_BASE            12u
#define RZF_DW_LSE_BASE          14u
#define RZF_DW_BIAS_BASE         16u
#define RZF_DW_COMPLETION        18u
#define RZF_DW_Q_ROW_STRIDE      20u
#define RZF_DW_Q_HEAD_STRIDE     21u
#define RZF_DW_K_ROW_STRIDE      22u
#define RZF_DW_K_HEAD_STRIDE     23u
#define RZF_DW_V_ROW_STRIDE      24u
#define RZF_DW_V_HEAD_STRIDE     25u
#define RZF_DW_O_ROW_STRIDE      26u
#define RZF_DW_O_HEAD_STRIDE     27u
#define RZF_DW_LSE_HEAD_STRIDE   28u
#define RZF_DW_BIAS_HEAD_STRIDE  29u
#define RZF_DW_TAG               30u
#define RZF_DW_RESERVED          31u

/* A 40-bit address takes two words: bits [31:0], then bits [39:32] in [7:0]. */
#define RZF_ADDR_HI_MASK         0x000000FFu

/* Descriptor FLAGS word; bits not listed must be 0 */
#define RZF_DF_D_SHIFT           0u
#define RZF_DF_D_MASK            0x000000FFu
#define RZF_DF_G_SHIFT           8u
#define RZF_DF_G_MASK            0x00000F00u
#define RZF_DF_CAUSAL_SHIFT      16u
#define RZF_DF_BIAS_SHIFT        17u
#define RZF_DF_Q_E4M3_SHIFT      18u
#define RZF_DF_K_E4M3_SHIFT      19u
#define RZF_DF_V_E4M3_SHIFT      20u
#define RZF_DF_OUT_FP32_SHIFT    21u
#define RZF_DF_LSE_SHIFT         22u
#define RZF_DF_IRQ_ON_DONE_SHIFT 23u
#define RZF_DF_CAUSAL            0x00010000u
#define RZF_DF_BIAS              0x00020000u
#define RZF_DF_Q_E4M3            0x00040000u
#define RZF_DF_K_E4M3            0x00080000u
#define RZF_DF_V_E4M3            0x00100000u
#define RZF_DF_OUT_FP32          0x00200000u
#define RZF_DF_LSE               0x00400000u
#define RZF_DF_IRQ_ON_DONE       0x00800000u
#define RZF_DF_DEFINED           0x00FF0FFFu
#define RZF_KV_HEADS_MASK        0x0000FFFFu

/* Alignment the descriptor check asks for, in bytes */
#define RZF_ALIGN_TENSOR         16u
#define RZF_ALIGN_LSE            4u
#define RZF_ALIGN_BIAS           64u
#define RZF_ALIGN_COMPLETION     64u

/* Completion record: one 64-byte beat, 16 words; word indices */
#define RZF_CPL_BYTES            64u
#define RZF_CW_STATUS            0u
#define RZF_CW_TAG               1u
#define RZF_CW_INDEX             2u
#define RZF_CW_MASKED_COUNT      3u
#define RZF_CW_ERR_ADDR          4u
#define RZF_CW_CYCLES            6u
#define RZF_CW_RECOVERIES        7u

/* Record word 0; LAST_STATUS reads the same layout */
#define RZF_CPL_STATUS_SHIFT     0u
#define RZF_CPL_STATUS_MASK      0x000000FFu
#define RZF_CPL_NAN_BIT_SHIFT        8u
#define RZF_CPL_MASKED_BIT_SHIFT     9u
#define RZF_CPL_OVERFLOW_BIT_SHIFT   10u
#define RZF_CPL_RECOVERED_BIT_SHIFT  11u
#define RZF_CPL_CORRECTED_BIT_SHIFT  12u
#define RZF_CPL_NAN              0x00000100u
#define RZF_CPL_MASKED_ROWS      0x00000200u
#define RZF_CPL_OVERFLOW         0x00000400u
#define RZF_CPL_RECOVERED        0x00000800u
#define RZF_CPL_CORRECTED        0x00001000u
#define RZF_CPL_INDEX_MASK       0x00001FFFu

/* Status codes */
#define RZF_ST_OK                0x00u
#define RZF_ST_DESC_ERROR        0x01u
#define RZF_ST_READ_ERROR        0x02u
#define RZF_ST_WRITE_ERROR       0x03u
#define RZF_ST_UNCORRECTABLE     0x04u
#define RZF_ST_TIMEOUT           0x05u
#define RZF_ST_FATAL             0x06u

/* Fault classes (fc_event_class, FAULT_CAUSE) */
#define RZF_FC_NONE              0u
#define RZF_FC_ECC_CORRECTED     1u
#define RZF_FC_SCORE_CHECKSUM    2u
#define RZF_FC_OUT_CHECKSUM      3u
#define RZF_FC_LOCKSTEP          4u
#define RZF_FC_DEADLINE          5u
#define RZF_FC_REFETCH           6u
#define RZF_FC_UNCORRECTABLE     7u
#define RZF_FC_SELFTEST          8u
#define RZF_FC_RESTART_LIMIT     9u
#define RZF_FC_RECOVERY_LIMIT    10u
#define RZF_FC_FATAL             15u

#endif /* RZF_REGS_H */
