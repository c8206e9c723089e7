UNIT_TESTS += softmax_slices softmax_pair
softmax_slices_TOP := tb_softmax_slices
softmax_slices_FILES := rtl/prim.f rtl/fp/fp.f rtl/softmax/softmax.f dv/checkers/rzf_prim_queue_chk.sv \
	dv/checkers/rzf_fifo_chk.sv dv/checkers/rzf_skid_chk.sv dv/checkers/rzf_softmax_chk.sv \
	dv/unit/softmax_slices/tb_softmax_slices.sv
# A plain C++ build: the optimized one takes minutes for a sub-second run
softmax_slices_ARGS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# The same testbench on the lockstep pair
softmax_pair_TOP := tb_softmax_slices
softmax_pair_FILES := rtl/prim.f rtl/fp/fp.f rtl/softmax/softmax.f rtl/lockstep/lockstep.f \
	dv/checkers/rzf_prim_queue_chk.sv dv/checkers/rzf_fifo_chk.sv dv/checkers/rzf_skid_chk.sv \
	dv/checkers/rzf_softmax_chk.sv dv/checkers/rzf_lockstep_chk.sv dv/unit/softmax_slices/tb_softmax_slices.sv
softmax_pair_ARGS := $(softmax_slices_ARGS) +define+RZF_SOFTMAX_PAIR

# Both again with the bias hardware, adding the jobs with the bias stream
UNIT_TESTS += softmax_bias
# Outside CI: it adds no line or branch to the CI set and no mutant row uses it
FULL_TESTS += softmax_pair_bias
softmax_bias_TOP := tb_softmax_slices
softmax_bias_FILES := $(softmax_slices_FILES)
softmax_bias_ARGS := $(softmax_slices_ARGS) -GBias=1
softmax_bias_GEN := --bias
softmax_pair_bias_TOP := tb_softmax_slices
softmax_pair_bias_FILES := $(softmax_pair_FILES)
softmax_pair_bias_ARGS := $(softmax_pair_ARGS) -GBias=1
softmax_pair_bias_GEN := --bias

# Vectors first: slice sequences through the model's softmax steps
define softmax_slices_rule
$(BUILD)/unit/$(1)/result: FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	@if $(PYTHON) dv/unit/softmax_slices/gen_vectors.py $$(@D)/vectors --seed $(or $($(1)_SEED),$(UNIT_SEED)) \
	    $($(1)_GEN) > $$(@D)/vectors.log 2>&1; then \
	  $(PYTHON) scripts/run_tests.py unit --name $(1) --top '$($(1)_TOP)' --out $$(@D) \
	    --seed $(or $($(1)_SEED),$(UNIT_SEED)) --timeout $(UNIT_TIMEOUT) --verilator $(VERILATOR) \
	    --extra='$($(1)_ARGS)' --plusargs='+vectors=$$(@D)/vectors' --files $($(1)_FILES); \
	else \
	  echo "FAIL vector generation, see $$(@D)/vectors.log" > $$@; \
	  echo "FAIL $(1): vector generation, see $$(@D)/vectors.log"; \
	fi
endef
$(eval $(call softmax_slices_rule,softmax_slices))
$(eval $(call softmax_slices_rule,softmax_pair))
$(eval $(call softmax_slices_rule,softmax_bias))
$(eval $(call softmax_slices_rule,softmax_pair_bias))
