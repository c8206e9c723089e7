OUT_ARRAY_FILES := dv/unit/out_array/sim.vlt rtl/out/rzf_p16_mul4.v rtl/score/rzf_lzc.v \
	rtl/score/rzf_dot4.v rtl/score/rzf_acc_add.v rtl/out/rzf_out_pe.v rtl/fp/rzf_fp32_mul.v rtl/prim/rzf_tile_loader.v rtl/out/rzf_out_ctrl.v \
	rtl/out/rzf_out_pbuf.v rtl/out/rzf_out_vregs.v rtl/out/rzf_out_base.v rtl/out/rzf_out_checksum_pe.v \
	rtl/out/rzf_out_cksum.v rtl/out/rzf_out_rowsum.v rtl/out/rzf_out_check.v rtl/out/rzf_out_parity.v rtl/out/rzf_out_array.v \
	dv/checkers/rzf_out_array_chk.sv dv/unit/out_array/tb_out_array.sv
OUT_ARRAY_ARGS := +incdir+rtl/include --hierarchical -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

UNIT_TESTS += out_array
out_array_TOP := tb_out_array
out_array_FILES := $(OUT_ARRAY_FILES)
out_array_ARGS := $(OUT_ARRAY_ARGS)
out_array_PLUSARGS := +vectors=$(BUILD)/unit/out_array/vectors

# The same scenario without the safety layer
UNIT_TESTS += out_array_nosafety
out_array_nosafety_TOP := tb_out_array
out_array_nosafety_FILES := $(OUT_ARRAY_FILES)
out_array_nosafety_ARGS := $(OUT_ARRAY_ARGS) -GSafety=0
out_array_nosafety_PLUSARGS := +vectors=$(BUILD)/unit/out_array/vectors

# Scenario, expected O and row-state writes and check outcomes from the
# reference model
$(BUILD)/unit/out_array/result $(BUILD)/unit/out_array_nosafety/result: \
		$(BUILD)/unit/out_array/vectors/d128/writes.txt
$(BUILD)/unit/out_array/vectors/d128/writes.txt: dv/unit/out_array/gen_out_array.py dv/model/rzf_arith.py \
		rtl/include/rzf_params.vh
	@mkdir -p $(@D)
	$(PYTHON) dv/unit/out_array/gen_out_array.py $(BUILD)/unit/out_array/vectors --seed 22

# Start from an empty object folder: with --hierarchical, Verilator's own
# makefile keeps remaking itself after a source edit that leaves the
# generated makefile unchanged, until the wrapper stops it.
.PHONY: out_array_fresh out_array_nosafety_fresh
$(BUILD)/unit/out_array/result: out_array_fresh
$(BUILD)/unit/out_array_nosafety/result: out_array_nosafety_fresh
out_array_fresh:
	@rm -rf $(BUILD)/unit/out_array/obj
out_array_nosafety_fresh:
	@rm -rf $(BUILD)/unit/out_array_nosafety/obj
