UNIT_TESTS += fault_mgr fault_mgr_nosafety fault_mgr_pairs
fault_mgr_TOP := tb_fault_mgr
fault_mgr_FILES := rtl/fault/rzf_fault_events.v rtl/fault/rzf_fault_selftest.v rtl/fault/rzf_fault_inject.v \
	rtl/fault/rzf_fault.v dv/checkers/rzf_fault_chk.sv dv/checkers/rzf_bind.sv dv/unit/fault_mgr/tb_fault_mgr.sv
# Expected values are written as plain integers against narrower ports.
fault_mgr_ARGS := +incdir+rtl/include --timescale 1ns/10ps -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -CFLAGS -O0
fault_mgr_nosafety_TOP := tb_fault_mgr
fault_mgr_nosafety_FILES := $(fault_mgr_FILES)
fault_mgr_nosafety_ARGS := $(fault_mgr_ARGS) -GRZF_HAS_SAFETY=0
fault_mgr_pairs_TOP := tb_fault_mgr
fault_mgr_pairs_FILES := $(fault_mgr_FILES)
fault_mgr_pairs_ARGS := $(fault_mgr_ARGS) -GLS_BUILT=31
