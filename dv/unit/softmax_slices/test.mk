UNIT_TESTS += softmax_slices
softmax_slices_TOP := tb_softmax_slices
softmax_slices_FILES := rtl/prim.f rtl/fp/fp.f rtl/softmax/softmax.f dv/checkers/rzf_prim_queue_chk.sv \
	dv/checkers/rzf_fifo_chk.sv dv/checkers/rzf_skid_chk.sv dv/checkers/rzf_softmax_chk.sv \
	dv/unit/softmax_slices/tb_softmax_slices.sv
# A plain C++ build: the optimized one takes minutes for a sub-second run
softmax_slices_ARGS := -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# Vectors first: slice sequences through the model's softmax steps
$(BUILD)/unit/softmax_slices/result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@if $(PYTHON) dv/unit/softmax_slices/gen_vectors.py $(@D)/vectors --seed $(or $(softmax_slices_SEED),$(UNIT_SEED)) \
	    > $(@D)/vectors.log 2>&1; then \
	  $(PYTHON) scripts/run_tests.py unit --name softmax_slices --top '$(softmax_slices_TOP)' --out $(@D) \
	    --seed $(or $(softmax_slices_SEED),$(UNIT_SEED)) --timeout $(UNIT_TIMEOUT) --verilator $(VERILATOR) \
	    --extra='$(softmax_slices_ARGS)' --plusargs='+vectors=$(@D)/vectors' --files $(softmax_slices_FILES); \
	else \
	  echo "FAIL vector generation, see $(@D)/vectors.log" > $@; \
	  echo "FAIL softmax_slices: vector generation, see $(@D)/vectors.log"; \
	fi
