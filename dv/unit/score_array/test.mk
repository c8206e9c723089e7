SCORE_ARRAY_RTL := rtl/score/rzf_bf16_mul4.v rtl/score/rzf_lzc.v rtl/score/rzf_dot4.v rtl/score/rzf_acc_add.v \
	rtl/score/rzf_score_pe.v rtl/score/rzf_score_csum_pe.v rtl/score/rzf_score_ctrl.v rtl/score/rzf_score_stage.v \
	rtl/score/rzf_score_kregs.v rtl/score/rzf_score_sums.v rtl/score/rzf_score_drain.v rtl/score/rzf_score_check.v \
	rtl/score/rzf_score_bias.v rtl/score/rzf_score_array.v rtl/prim/rzf_fifo_clear.v rtl/prim/rzf_fifo.v \
	rtl/prim/rzf_tile_loader.v
SCORE_ARRAY_DV := dv/checkers/rzf_prim_queue_chk.sv dv/checkers/rzf_fifo_chk.sv dv/checkers/rzf_score_array_chk.sv \
	dv/unit/score_array/tb_score_array.sv

UNIT_TESTS += score_array
score_array_TOP := tb_score_array
score_array_FILES := dv/unit/score_array/sim.vlt $(SCORE_ARRAY_RTL) $(SCORE_ARRAY_DV)
score_array_ARGS := +incdir+rtl/include --hierarchical -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
score_array_PLUSARGS := +vectors=$(BUILD)/unit/score_array/vectors

# The same without the safety layer and without the bias hardware, on jobs
# that ask for bias rows
UNIT_TESTS += score_array_plain
score_array_plain_TOP := tb_score_array
score_array_plain_FILES := $(score_array_FILES)
score_array_plain_ARGS := $(score_array_ARGS) -GSafety=0 -GHasBias=0 -GBias=1
score_array_plain_PLUSARGS := +vectors=$(BUILD)/unit/score_array/vectors

# Jobs with bias rows, with and without the safety layer
UNIT_TESTS += score_array_bias
score_array_bias_TOP := tb_score_array
score_array_bias_FILES := $(score_array_FILES)
score_array_bias_ARGS := $(score_array_ARGS) -GBias=1
score_array_bias_PLUSARGS := +vectors=$(BUILD)/unit/score_array/vectors

UNIT_TESTS += score_array_bias_plain
score_array_bias_plain_TOP := tb_score_array
score_array_bias_plain_FILES := $(score_array_FILES)
score_array_bias_plain_ARGS := $(score_array_ARGS) -GSafety=0 -GBias=1
score_array_bias_plain_PLUSARGS := +vectors=$(BUILD)/unit/score_array/vectors

# Scenario, expected scores and check results from the reference model
$(BUILD)/unit/score_array/result $(BUILD)/unit/score_array_plain/result $(BUILD)/unit/score_array_bias/result \
		$(BUILD)/unit/score_array_bias_plain/result: \
		$(BUILD)/unit/score_array/vectors/d128/expected.txt
$(BUILD)/unit/score_array/vectors/d128/expected.txt: dv/unit/score_array/gen_score_array.py dv/model/rzf_arith.py \
		rtl/include/rzf_params.vh
	@mkdir -p $(@D)
	$(PYTHON) dv/unit/score_array/gen_score_array.py $(BUILD)/unit/score_array/vectors --seed 21

# Start from an empty object folder: with --hierarchical, Verilator's own
# makefile keeps remaking itself after a source edit that leaves the
# generated makefile unchanged, until the wrapper stops it.
.PHONY: score_array_fresh score_array_plain_fresh score_array_bias_fresh score_array_bias_plain_fresh
$(BUILD)/unit/score_array/result: score_array_fresh
$(BUILD)/unit/score_array_plain/result: score_array_plain_fresh
$(BUILD)/unit/score_array_bias/result: score_array_bias_fresh
$(BUILD)/unit/score_array_bias_plain/result: score_array_bias_plain_fresh
score_array_fresh:
	@rm -rf $(BUILD)/unit/score_array/obj
score_array_plain_fresh:
	@rm -rf $(BUILD)/unit/score_array_plain/obj
score_array_bias_fresh:
	@rm -rf $(BUILD)/unit/score_array_bias/obj
score_array_bias_plain_fresh:
	@rm -rf $(BUILD)/unit/score_array_bias_plain/obj
