UNIT_TESTS += softmax_fp32
softmax_fp32_TOP := tb_softmax_fp32
softmax_fp32_FILES := rtl/fp/fp.f dv/unit/softmax_fp32/tb_softmax_fp32.sv

# Vectors first: FP32 add and multiply through the model
$(BUILD)/unit/softmax_fp32/result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@if $(PYTHON) dv/unit/softmax_fp32/gen_vectors.py $(@D)/vectors --seed $(or $(softmax_fp32_SEED),$(UNIT_SEED)) \
	    > $(@D)/vectors.log 2>&1; then \
	  $(PYTHON) scripts/run_tests.py unit --name softmax_fp32 --top '$(softmax_fp32_TOP)' --out $(@D) \
	    --seed $(or $(softmax_fp32_SEED),$(UNIT_SEED)) --timeout $(UNIT_TIMEOUT) --verilator $(VERILATOR) \
	    --extra='$(softmax_fp32_ARGS)' --plusargs='+vectors=$(@D)/vectors' --files $(softmax_fp32_FILES); \
	else \
	  echo "FAIL vector generation, see $(@D)/vectors.log" > $@; \
	  echo "FAIL softmax_fp32: vector generation, see $(@D)/vectors.log"; \
	fi
