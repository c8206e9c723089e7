UNIT_TESTS += norm_drain
norm_drain_TOP := tb_norm_drain
norm_drain_FILES := rtl/prim.f rtl/fp/fp.f rtl/norm/norm.f dv/checkers/rzf_prim_queue_chk.sv \
	dv/checkers/rzf_fifo_chk.sv dv/checkers/rzf_skid_chk.sv dv/checkers/rzf_norm_chk.sv \
	dv/unit/norm_drain/tb_norm_drain.sv
# A plain C++ build: the optimized one takes minutes for a sub-second run
norm_drain_ARGS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# Vectors first: the model's normalizer_row.txt
$(BUILD)/unit/norm_drain/result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@if $(PYTHON) dv/model/rzf_vectors.py $(@D)/vectors --count 4000 --seed $(or $(norm_drain_SEED),$(UNIT_SEED)) \
	    > $(@D)/vectors.log 2>&1; then \
	  $(PYTHON) scripts/run_tests.py unit --name norm_drain --top '$(norm_drain_TOP)' --out $(@D) \
	    --seed $(or $(norm_drain_SEED),$(UNIT_SEED)) --timeout $(UNIT_TIMEOUT) --verilator $(VERILATOR) \
	    --extra='$(norm_drain_ARGS)' --plusargs='+vectors=$(@D)/vectors' --files $(norm_drain_FILES); \
	else \
	  echo "FAIL vector generation, see $(@D)/vectors.log" > $@; \
	  echo "FAIL norm_drain: vector generation, see $(@D)/vectors.log"; \
	fi
