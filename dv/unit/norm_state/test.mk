UNIT_TESTS += norm_state
norm_state_TOP := tb_norm_state
norm_state_FILES := rtl/fp/fp.f rtl/norm/norm.f dv/unit/norm_state/tb_norm_state.sv

# Vectors first: the model's recip_lg.txt and normalizer_row.txt
$(BUILD)/unit/norm_state/result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@if $(PYTHON) dv/model/rzf_vectors.py $(@D)/vectors --count 4000 --seed $(or $(norm_state_SEED),$(UNIT_SEED)) \
	    > $(@D)/vectors.log 2>&1; then \
	  $(PYTHON) scripts/run_tests.py unit --name norm_state --top '$(norm_state_TOP)' --out $(@D) \
	    --seed $(or $(norm_state_SEED),$(UNIT_SEED)) --timeout $(UNIT_TIMEOUT) --verilator $(VERILATOR) \
	    --extra='$(norm_state_ARGS)' --plusargs='+vectors=$(@D)/vectors' --files $(norm_state_FILES); \
	else \
	  echo "FAIL vector generation, see $(@D)/vectors.log" > $@; \
	  echo "FAIL norm_state: vector generation, see $(@D)/vectors.log"; \
	fi
