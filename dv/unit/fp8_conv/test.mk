UNIT_TESTS += fp8_conv
fp8_conv_TOP := tb_fp8_conv
fp8_conv_FILES := rtl/fp8/rzf_fp8.v dv/unit/fp8_conv/tb_fp8_conv.sv
fp8_conv_ARGS := +incdir+rtl/include

# Table first: every E4M3 code through the model
$(BUILD)/unit/fp8_conv/result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@if $(PYTHON) dv/unit/fp8_conv/gen_table.py $(@D)/vectors > $(@D)/vectors.log 2>&1; then \
	  $(PYTHON) scripts/run_tests.py unit --name fp8_conv --top '$(fp8_conv_TOP)' --out $(@D) \
	    --seed $(or $(fp8_conv_SEED),$(UNIT_SEED)) --timeout $(UNIT_TIMEOUT) --verilator $(VERILATOR) \
	    --extra='$(fp8_conv_ARGS)' --plusargs='+vectors=$(@D)/vectors' --files $(fp8_conv_FILES); \
	else \
	  echo "FAIL table generation, see $(@D)/vectors.log" > $@; \
	  echo "FAIL fp8_conv: table generation, see $(@D)/vectors.log"; \
	fi
