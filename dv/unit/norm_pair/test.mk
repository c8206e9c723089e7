UNIT_TESTS += norm_pair norm_pair_single
norm_pair_TOP := tb_norm_pair
norm_pair_FILES := rtl/prim.f rtl/fp/fp.f rtl/norm/norm.f rtl/lockstep/lockstep.f \
	dv/checkers/rzf_prim_queue_chk.sv dv/checkers/rzf_fifo_chk.sv dv/checkers/rzf_skid_chk.sv \
	dv/checkers/rzf_norm_chk.sv dv/checkers/rzf_lockstep_chk.sv dv/unit/norm_pair/tb_norm_pair.sv
# A plain C++ build: the optimized one takes minutes for a sub-second run
norm_pair_ARGS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# The same testbench on the pair built without the safety layer, faults left out
norm_pair_single_TOP := tb_norm_pair
norm_pair_single_FILES := $(norm_pair_FILES)
norm_pair_single_ARGS := $(norm_pair_ARGS) -GRZF_HAS_SAFETY=0 +define+RZF_NORM_SINGLE

# Vectors first: the model's normalizer_row.txt and rows with a zero O
define norm_pair_rule
$(BUILD)/unit/$(1)/result: FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	@if $(PYTHON) dv/model/rzf_vectors.py $$(@D)/vectors --count 4000 --seed $(or $($(1)_SEED),$(UNIT_SEED)) \
	    > $$(@D)/vectors.log 2>&1 && \
	  $(PYTHON) dv/unit/norm_pair/zero_rows.py $$(@D)/vectors --seed $(or $($(1)_SEED),$(UNIT_SEED)) \
	    >> $$(@D)/vectors.log 2>&1; then \
	  $(PYTHON) scripts/run_tests.py unit --name $(1) --top '$($(1)_TOP)' --out $$(@D) \
	    --seed $(or $($(1)_SEED),$(UNIT_SEED)) --timeout $(UNIT_TIMEOUT) --verilator $(VERILATOR) \
	    --extra='$($(1)_ARGS)' --plusargs='+vectors=$$(@D)/vectors' --files $($(1)_FILES); \
	else \
	  echo "FAIL vector generation, see $$(@D)/vectors.log" > $$@; \
	  echo "FAIL $(1): vector generation, see $$(@D)/vectors.log"; \
	fi
endef
$(eval $(call norm_pair_rule,norm_pair))
$(eval $(call norm_pair_rule,norm_pair_single))
