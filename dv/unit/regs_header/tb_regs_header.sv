// The C register header against the shared localparams of the RTL
module tb_regs_header;
  // Every localparam of these files is compared; none is used otherwise.
  /* verilator lint_off UNUSEDPARAM */
  `include "rzf_params.vh"
  `include "rzf_regs.vh"
  `include "rzf_desc.vh"
  `include "rzf_status.vh"
  /* verilator lint_on UNUSEDPARAM */

  import "DPI-C" function int rzf_header_has(string name);
  import "DPI-C" function longint rzf_header_value(string name);

  int checks = 0;
  int errors = 0;

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %s", what);
    end
  endfunction

  function automatic longint header(string name);
    check(rzf_header_has(name) != 0, $sformatf("%s missing from the header", name));
    return rzf_header_value(name);
  endfunction

  // Same name, same value
  function automatic void same(string name, longint want);
    longint got = header(name);
    check(got == want, $sformatf("%s is %0h in the header, %0h in the RTL", name, got, want));
  endfunction

  // A bit position in the RTL is NAME_SHIFT in the header, and NAME_MASK or
  // NAME itself, where present, is the one-bit mask
  function automatic void bit_field(string name, longint position);
    same({name, "_SHIFT"}, position);
    if (rzf_header_has({name, "_MASK"}) != 0) same({name, "_MASK"}, longint'(1) << position);
    else if (rzf_header_has(name) != 0) same(name, longint'(1) << position);
  endfunction

  // A field width in the RTL against the header's mask (and shift)
  function automatic void field_width(string mask, string shift, longint width);
    longint position = (shift == "") ? 0 : header(shift);
    same(mask, ((longint'(1) << width) - 1) << position);
  endfunction

  initial begin
    same("RZF_R_ID", longint'(RZF_R_ID));
    same("RZF_R_VERSION", longint'(RZF_R_VERSION));
    same("RZF_R_BUILD_CFG", longint'(RZF_R_BUILD_CFG));
    same("RZF_R_CTRL", longint'(RZF_R_CTRL));
    same("RZF_R_STATUS", longint'(RZF_R_STATUS));
    same("RZF_R_IRQ_STATUS", longint'(RZF_R_IRQ_STATUS));
    same("RZF_R_IRQ_ENABLE", longint'(RZF_R_IRQ_ENABLE));
    same("RZF_R_RING_BASE_LO", longint'(RZF_R_RING_BASE_LO));
    same("RZF_R_RING_BASE_HI", longint'(RZF_R_RING_BASE_HI));
    same("RZF_R_RING_SIZE", longint'(RZF_R_RING_SIZE));
    same("RZF_R_RING_HEAD", longint'(RZF_R_RING_HEAD));
    same("RZF_R_RING_TAIL", longint'(RZF_R_RING_TAIL));
    same("RZF_R_JOBS_DONE", longint'(RZF_R_JOBS_DONE));
    same("RZF_R_LAST_STATUS", longint'(RZF_R_LAST_STATUS));
    same("RZF_R_LAST_ERR_ADDR_LO", longint'(RZF_R_LAST_ERR_ADDR_LO));
    same("RZF_R_LAST_ERR_ADDR_HI", longint'(RZF_R_LAST_ERR_ADDR_HI));
    same("RZF_R_FAULT_STATUS", longint'(RZF_R_FAULT_STATUS));
    same("RZF_R_FAULT_CAUSE", longint'(RZF_R_FAULT_CAUSE));
    same("RZF_R_FAULT_CORRECTED", longint'(RZF_R_FAULT_CORRECTED));
    same("RZF_R_FAULT_RECOVERED", longint'(RZF_R_FAULT_RECOVERED));
    same("RZF_R_FAULT_REFETCHED", longint'(RZF_R_FAULT_REFETCHED));
    same("RZF_R_FAULT_ECC_ADDR", longint'(RZF_R_FAULT_ECC_ADDR));
    same("RZF_R_WATCHDOG_LIMIT", longint'(RZF_R_WATCHDOG_LIMIT));
    same("RZF_R_DEADLINE_MARGIN", longint'(RZF_R_DEADLINE_MARGIN));
    same("RZF_R_SCRUB_INTERVAL", longint'(RZF_R_SCRUB_INTERVAL));
    same("RZF_R_SELFTEST", longint'(RZF_R_SELFTEST));
    same("RZF_R_INJ_CTRL", longint'(RZF_R_INJ_CTRL));
    same("RZF_R_INJ_MASK", longint'(RZF_R_INJ_MASK));
    same("RZF_R_INJ_ADDR", longint'(RZF_R_INJ_ADDR));
    same("RZF_R_PERF_CTRL", longint'(RZF_R_PERF_CTRL));
    same("RZF_R_PERF_BUSY_LO", longint'(RZF_R_PERF_BUSY_LO));
    same("RZF_R_PERF_SCORE_LO", longint'(RZF_R_PERF_SCORE_LO));
    same("RZF_R_PERF_OUT_LO", longint'(RZF_R_PERF_OUT_LO));
    same("RZF_R_PERF_STALL_KV_LO", longint'(RZF_R_PERF_STALL_KV_LO));
    same("RZF_R_PERF_STALL_Q_LO", longint'(RZF_R_PERF_STALL_Q_LO));
    same("RZF_R_PERF_STALL_BANK_LO", longint'(RZF_R_PERF_STALL_BANK_LO));
    same("RZF_R_PERF_STALL_WR_LO", longint'(RZF_R_PERF_STALL_WR_LO));
    same("RZF_R_PERF_MACS_LO", longint'(RZF_R_PERF_MACS_LO));
    same("RZF_PERF_COUNTERS", longint'(RZF_PERF_COUNTERS));
    same("RZF_ID_VALUE", longint'(RZF_ID_VALUE));
    same("RZF_VERSION_VALUE", longint'(RZF_VERSION_VALUE));
    bit_field("RZF_BUILD_FP8", longint'(RZF_BUILD_FP8));
    bit_field("RZF_BUILD_BIAS", longint'(RZF_BUILD_BIAS));
    bit_field("RZF_BUILD_SAFETY", longint'(RZF_BUILD_SAFETY));
    same("RZF_BUILD_KV_SLOTS_SHIFT", longint'(RZF_BUILD_KV_SLOTS_LSB));
    field_width("RZF_BUILD_KV_SLOTS_MASK", "RZF_BUILD_KV_SLOTS_SHIFT",
                longint'(RZF_BUILD_KV_SLOTS_W));
    same("RZF_BUILD_D_MAX16_SHIFT", longint'(RZF_BUILD_D_MAX16_LSB));
    field_width("RZF_BUILD_D_MAX16_MASK", "RZF_BUILD_D_MAX16_SHIFT", longint'(RZF_BUILD_D_MAX16_W));
    bit_field("RZF_CTRL_ENABLE", longint'(RZF_CTRL_ENABLE));
    bit_field("RZF_CTRL_STOP_ON_ERROR", longint'(RZF_CTRL_STOP_ON_ERROR));
    bit_field("RZF_CTRL_ENGINE_RESET", longint'(RZF_CTRL_ENGINE_RESET));
    bit_field("RZF_CTRL_RESUME", longint'(RZF_CTRL_RESUME));
    bit_field("RZF_STAT_BUSY", longint'(RZF_STAT_BUSY));
    bit_field("RZF_STAT_HALTED", longint'(RZF_STAT_HALTED));
    bit_field("RZF_STAT_RESETTING", longint'(RZF_STAT_RESETTING));
    bit_field("RZF_STAT_FATAL", longint'(RZF_STAT_FATAL));
    bit_field("RZF_STAT_QUEUE_EMPTY", longint'(RZF_STAT_QUEUE_EMPTY));
    field_width("RZF_IRQ_ALL_MASK", "", longint'(RZF_IRQ_W));
    bit_field("RZF_IRQ_JOB_DONE", longint'(RZF_IRQ_JOB_DONE));
    bit_field("RZF_IRQ_JOB_ERROR", longint'(RZF_IRQ_JOB_ERROR));
    bit_field("RZF_IRQ_HALT", longint'(RZF_IRQ_HALT));
    bit_field("RZF_IRQ_FATAL", longint'(RZF_IRQ_FATAL));
    bit_field("RZF_IRQ_FAULT_EVENT", longint'(RZF_IRQ_FAULT_EVENT));
    bit_field("RZF_IRQ_DOORBELL_ERROR", longint'(RZF_IRQ_DOORBELL_ERROR));
    same("RZF_RING_LOG2_MIN", longint'(RZF_RING_LOG2_MIN));
    same("RZF_RING_LOG2_MAX", longint'(RZF_RING_LOG2_MAX));
    field_width("RZF_RING_INDEX_MASK", "", longint'(RZF_RING_IDX_W));
    field_width("RZF_FS_ALL_MASK", "", longint'(RZF_FS_W));
    bit_field("RZF_FS_CORRECTED", longint'(RZF_FS_CORRECTED));
    bit_field("RZF_FS_UNCORRECTABLE", longint'(RZF_FS_UNCORRECTABLE));
    bit_field("RZF_FS_SCORE_CHECKSUM", longint'(RZF_FS_SCORE_CHECKSUM));
    bit_field("RZF_FS_OUT_CHECKSUM", longint'(RZF_FS_OUT_CHECKSUM));
    bit_field("RZF_FS_LOCKSTEP", longint'(RZF_FS_LOCKSTEP));
    bit_field("RZF_FS_DEADLINE", longint'(RZF_FS_DEADLINE));
    bit_field("RZF_FS_WATCHDOG", longint'(RZF_FS_WATCHDOG));
    bit_field("RZF_FS_CONFIG_PARITY", longint'(RZF_FS_CONFIG_PARITY));
    bit_field("RZF_FS_FATAL", longint'(RZF_FS_FATAL));
    bit_field("RZF_FS_SELFTEST_PASS", longint'(RZF_FS_SELFTEST_PASS));
    bit_field("RZF_FS_SELFTEST_FAIL", longint'(RZF_FS_SELFTEST_FAIL));
    bit_field("RZF_FS_REFETCH", longint'(RZF_FS_REFETCH));
    same("RZF_CAUSE_EVENT_SHIFT", longint'(RZF_CAUSE_EVENT_LSB));
    field_width("RZF_CAUSE_EVENT_MASK", "RZF_CAUSE_EVENT_SHIFT", longint'(RZF_FCLASS_W));
    same("RZF_CAUSE_FATAL_CLASS_SHIFT", longint'(RZF_CAUSE_FATAL_CLASS_LSB));
    field_width("RZF_CAUSE_FATAL_CLASS_MASK", "RZF_CAUSE_FATAL_CLASS_SHIFT",
                longint'(RZF_FCLASS_W));
    same("RZF_CAUSE_FATAL_UNIT_SHIFT", longint'(RZF_CAUSE_FATAL_UNIT_LSB));
    field_width("RZF_CAUSE_FATAL_UNIT_MASK", "RZF_CAUSE_FATAL_UNIT_SHIFT",
                longint'(RZF_CAUSE_FATAL_UNIT_W));
    same("RZF_CAUSE_UNIT_SPAD", longint'(RZF_CAUSE_U_SPAD));
    same("RZF_CAUSE_UNIT_SPAD_PARITY", longint'(RZF_CAUSE_U_SPAD_PARITY));
    same("RZF_ECC_ADDR_WORD_SHIFT", longint'(RZF_ECC_ADDR_WORD_LSB));
    field_width("RZF_ECC_ADDR_WORD_MASK", "RZF_ECC_ADDR_WORD_SHIFT", longint'(RZF_ECC_ADDR_WORD_W));
    same("RZF_ECC_ADDR_REGION_SHIFT", longint'(RZF_ECC_ADDR_REGION_LSB));
    field_width("RZF_ECC_ADDR_REGION_MASK", "RZF_ECC_ADDR_REGION_SHIFT",
                longint'(RZF_ECC_ADDR_REGION_W));
    bit_field("RZF_SELFTEST_START", longint'(RZF_SELFTEST_START));
    same("RZF_SELFTEST_PASS_SHIFT", longint'(RZF_SELFTEST_PASS_LSB));
    field_width("RZF_SELFTEST_PASS_MASK", "RZF_SELFTEST_PASS_SHIFT", longint'(RZF_LS_ST_UNITS));
    same("RZF_SELFTEST_FAIL_SHIFT", longint'(RZF_SELFTEST_FAIL_LSB));
    field_width("RZF_SELFTEST_FAIL_MASK", "RZF_SELFTEST_FAIL_SHIFT", longint'(RZF_LS_ST_UNITS));
    same("RZF_SELFTEST_SEQ", longint'(RZF_LS_SEQ));
    same("RZF_SELFTEST_RDMA", longint'(RZF_LS_RDMA));
    same("RZF_SELFTEST_WDMA", longint'(RZF_LS_WDMA));
    same("RZF_SELFTEST_SOFTMAX", longint'(RZF_LS_SOFTMAX));
    same("RZF_SELFTEST_NORM", longint'(RZF_LS_NORM));
    same("RZF_SELFTEST_JOBQ", longint'(RZF_LS_PAIRS));
    same("RZF_ECC_REGION_Q", longint'(RZF_REGION_Q));
    same("RZF_ECC_REGION_KV", longint'(RZF_REGION_KV));
    same("RZF_ECC_REGION_O", longint'(RZF_REGION_O));
    same("RZF_ECC_REGION_RS", longint'(RZF_REGION_RS));
    same("RZF_ECC_REGION_DESC", longint'(RZF_ECC_REGION_DESC));
    bit_field("RZF_INJ_ARM", longint'(RZF_INJ_ARM_BIT));
    same("RZF_INJ_TARGET_SHIFT", longint'(RZF_INJ_TARGET_LSB));
    field_width("RZF_INJ_TARGET_MASK", "RZF_INJ_TARGET_SHIFT", longint'(RZF_INJ_TARGET_W));
    same("RZF_INJ_UNIT_SHIFT", longint'(RZF_INJ_UNIT_LSB));
    field_width("RZF_INJ_UNIT_MASK", "RZF_INJ_UNIT_SHIFT", longint'(RZF_INJ_UNIT_W));
    same("RZF_INJ_DELAY_SHIFT", longint'(RZF_INJ_DELAY_LSB));
    field_width("RZF_INJ_DELAY_MASK", "RZF_INJ_DELAY_SHIFT", longint'(RZF_INJ_DELAY_W));
    same("RZF_INJ_TARGET_SPAD_WRITE", longint'(RZF_INJ_T_SPAD));
    same("RZF_INJ_TARGET_COMPARATOR", longint'(RZF_INJ_T_CMP));
    same("RZF_INJ_TARGET_CHECKSUM", longint'(RZF_INJ_T_CHECK));
    same("RZF_INJ_TARGET_SHADOW", longint'(RZF_INJ_T_SHADOW));
    same("RZF_INJ_UNIT_SEQ", longint'(RZF_INJ_U_SEQ));
    same("RZF_INJ_UNIT_RDMA", longint'(RZF_INJ_U_RDMA));
    same("RZF_INJ_UNIT_WDMA", longint'(RZF_INJ_U_WDMA));
    same("RZF_INJ_UNIT_SOFTMAX", longint'(RZF_INJ_U_SOFTMAX));
    same("RZF_INJ_UNIT_NORM", longint'(RZF_INJ_U_NORM));
    same("RZF_INJ_UNIT_SCORE", longint'(RZF_INJ_U_SCORE));
    same("RZF_INJ_UNIT_OUT", longint'(RZF_INJ_U_OUT));
    same("RZF_INJ_ADDR_WORD_SHIFT", longint'(RZF_INJ_ADDR_WORD_LSB));
    field_width("RZF_INJ_ADDR_WORD_MASK", "RZF_INJ_ADDR_WORD_SHIFT", longint'(RZF_INJ_ADDR_WORD_W));
    same("RZF_INJ_ADDR_REGION_SHIFT", longint'(RZF_INJ_ADDR_REGION_LSB));
    field_width("RZF_INJ_ADDR_REGION_MASK", "RZF_INJ_ADDR_REGION_SHIFT",
                longint'(RZF_INJ_ADDR_REGION_W));
    same("RZF_INJ_ADDR_GROUP_SHIFT", longint'(RZF_INJ_ADDR_GROUP_LSB));
    field_width("RZF_INJ_ADDR_GROUP_MASK", "RZF_INJ_ADDR_GROUP_SHIFT",
                longint'(RZF_INJ_ADDR_GROUP_W));
    same("RZF_WATCHDOG_RESET", longint'(RZF_WATCHDOG_RESET));
    same("RZF_DEADLINE_RESET", longint'(RZF_DEADLINE_RESET));
    same("RZF_SCRUB_RESET", longint'(RZF_SCRUB_RESET));
    same("RZF_DESC_BYTES", longint'(RZF_DESC_BYTES));
    same("RZF_DESC_BYTES", RZF_DESC_W / 8);
    same("RZF_DESC_WORDS", longint'(RZF_DESC_WORDS));
    same("RZF_DESC_BYTES", longint'(RZF_DESC_WORDS * RZF_DESC_WORD_W / 8));
    same("RZF_DW_FLAGS", longint'(RZF_DW_FLAGS));
    same("RZF_DW_KV_HEADS", longint'(RZF_DW_KV_HEADS));
    same("RZF_DW_LEN_Q", longint'(RZF_DW_LEN_Q));
    same("RZF_DW_LEN_K", longint'(RZF_DW_LEN_K));
    same("RZF_DW_CAUSAL_OFFSET", longint'(RZF_DW_CAUSAL_OFFSET));
    same("RZF_DW_SCALE", longint'(RZF_DW_SCALE));
    same("RZF_DW_Q_BASE", longint'(RZF_DW_Q_BASE));
    same("RZF_DW_K_BASE", longint'(RZF_DW_K_BASE));
    same("RZF_DW_V_BASE", longint'(RZF_DW_V_BASE));
    same("RZF_DW_O_BASE", longint'(RZF_DW_O_BASE));
    same("RZF_DW_LSE_BASE", longint'(RZF_DW_LSE_BASE));
    same("RZF_DW_BIAS_BASE", longint'(RZF_DW_BIAS_BASE));
    same("RZF_DW_COMPLETION", longint'(RZF_DW_COMPLETION));
    same("RZF_DW_Q_ROW_STRIDE", longint'(RZF_DW_Q_ROW_STRIDE));
    same("RZF_DW_Q_HEAD_STRIDE", longint'(RZF_DW_Q_HEAD_STRIDE));
    same("RZF_DW_K_ROW_STRIDE", longint'(RZF_DW_K_ROW_STRIDE));
    same("RZF_DW_K_HEAD_STRIDE", longint'(RZF_DW_K_HEAD_STRIDE));
    same("RZF_DW_V_ROW_STRIDE", longint'(RZF_DW_V_ROW_STRIDE));
    same("RZF_DW_V_HEAD_STRIDE", longint'(RZF_DW_V_HEAD_STRIDE));
    same("RZF_DW_O_ROW_STRIDE", longint'(RZF_DW_O_ROW_STRIDE));
    same("RZF_DW_O_HEAD_STRIDE", longint'(RZF_DW_O_HEAD_STRIDE));
    same("RZF_DW_LSE_HEAD_STRIDE", longint'(RZF_DW_LSE_HEAD_STRIDE));
    same("RZF_DW_BIAS_HEAD_STRIDE", longint'(RZF_DW_BIAS_HEAD_STRIDE));
    same("RZF_DW_TAG", longint'(RZF_DW_TAG));
    same("RZF_DW_RESERVED", longint'(RZF_DW_RESERVED));
    same("RZF_DF_D_SHIFT", longint'(RZF_DF_D_LSB));
    field_width("RZF_DF_D_MASK", "RZF_DF_D_SHIFT", longint'(RZF_DF_D_W));
    same("RZF_DF_G_SHIFT", longint'(RZF_DF_G_LSB));
    field_width("RZF_DF_G_MASK", "RZF_DF_G_SHIFT", longint'(RZF_DF_G_W));
    bit_field("RZF_DF_CAUSAL", longint'(RZF_DF_CAUSAL));
    bit_field("RZF_DF_BIAS", longint'(RZF_DF_BIAS));
    bit_field("RZF_DF_Q_E4M3", longint'(RZF_DF_Q_E4M3));
    bit_field("RZF_DF_K_E4M3", longint'(RZF_DF_K_E4M3));
    bit_field("RZF_DF_V_E4M3", longint'(RZF_DF_V_E4M3));
    bit_field("RZF_DF_OUT_FP32", longint'(RZF_DF_OUT_FP32));
    bit_field("RZF_DF_LSE", longint'(RZF_DF_LSE));
    bit_field("RZF_DF_IRQ_ON_DONE", longint'(RZF_DF_IRQ_ON_DONE));
    same("RZF_DF_DEFINED", longint'(RZF_DF_DEFINED));
    same("RZF_CPL_BYTES", longint'(RZF_CPL_BYTES));
    same("RZF_CW_STATUS", longint'(RZF_CW_STATUS));
    same("RZF_CW_TAG", longint'(RZF_CW_TAG));
    same("RZF_CW_INDEX", longint'(RZF_CW_INDEX));
    same("RZF_CW_MASKED_COUNT", longint'(RZF_CW_MASKED_COUNT));
    same("RZF_CW_ERR_ADDR", longint'(RZF_CW_ERR_ADDR));
    same("RZF_CW_CYCLES", longint'(RZF_CW_CYCLES));
    same("RZF_CW_RECOVERIES", longint'(RZF_CW_RECOVERIES));
    field_width("RZF_CPL_STATUS_MASK", "", longint'(RZF_STATUS_W));
    same("RZF_ST_OK", longint'(RZF_ST_OK));
    same("RZF_ST_DESC_ERROR", longint'(RZF_ST_DESC_ERROR));
    same("RZF_ST_READ_ERROR", longint'(RZF_ST_READ_ERROR));
    same("RZF_ST_WRITE_ERROR", longint'(RZF_ST_WRITE_ERROR));
    same("RZF_ST_UNCORRECTABLE", longint'(RZF_ST_UNCORRECTABLE));
    same("RZF_ST_TIMEOUT", longint'(RZF_ST_TIMEOUT));
    same("RZF_ST_FATAL", longint'(RZF_ST_FATAL));
    bit_field("RZF_CPL_NAN_BIT", longint'(RZF_CPL_NAN_BIT));
    bit_field("RZF_CPL_MASKED_BIT", longint'(RZF_CPL_MASKED_BIT));
    bit_field("RZF_CPL_OVERFLOW_BIT", longint'(RZF_CPL_OVERFLOW_BIT));
    bit_field("RZF_CPL_RECOVERED_BIT", longint'(RZF_CPL_RECOVERED_BIT));
    bit_field("RZF_CPL_CORRECTED_BIT", longint'(RZF_CPL_CORRECTED_BIT));
    field_width("RZF_CAUSE_EVENT_MASK", "", longint'(RZF_FCLASS_W));
    same("RZF_FC_NONE", longint'(RZF_FC_NONE));
    same("RZF_FC_ECC_CORRECTED", longint'(RZF_FC_ECC_CORRECTED));
    same("RZF_FC_SCORE_CHECKSUM", longint'(RZF_FC_SCORE_CHECKSUM));
    same("RZF_FC_OUT_CHECKSUM", longint'(RZF_FC_OUT_CHECKSUM));
    same("RZF_FC_LOCKSTEP", longint'(RZF_FC_LOCKSTEP));
    same("RZF_FC_DEADLINE", longint'(RZF_FC_DEADLINE));
    same("RZF_FC_REFETCH", longint'(RZF_FC_REFETCH));
    same("RZF_FC_UNCORRECTABLE", longint'(RZF_FC_UNCORRECTABLE));
    same("RZF_FC_SELFTEST", longint'(RZF_FC_SELFTEST));
    same("RZF_FC_RESTART_LIMIT", longint'(RZF_FC_RESTART_LIMIT));
    same("RZF_FC_RECOVERY_LIMIT", longint'(RZF_FC_RECOVERY_LIMIT));
    same("RZF_FC_FATAL", longint'(RZF_FC_FATAL));
    if (errors == 0) $display("PASS tb_regs_header: %0d checks", checks);
    else $display("FAIL tb_regs_header: %0d of %0d checks failed", errors, checks);
    $finish;
  end

endmodule
