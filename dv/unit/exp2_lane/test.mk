UNIT_TESTS += exp2_lane
exp2_lane_TOP := tb_exp2_lane
exp2_lane_FILES := rtl/softmax/softmax.f dv/unit/exp2_lane/tb_exp2_lane.sv
exp2_lane_VECTORS = $(PYTHON) dv/model/rzf_vectors.py $(1) --seed $(2) && \
	$(PYTHON) dv/unit/exp2_lane/gen_vectors.py $(1) --seed $(2)

# Vectors first: the model's exp2.txt and a dense sweep through the model
$(BUILD)/unit/exp2_lane/result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@if ( $(call exp2_lane_VECTORS,$(@D)/vectors,$(or $(exp2_lane_SEED),$(UNIT_SEED))) ) > $(@D)/vectors.log 2>&1; then \
	  $(PYTHON) scripts/run_tests.py unit --name exp2_lane --top '$(exp2_lane_TOP)' --out $(@D) \
	    --seed $(or $(exp2_lane_SEED),$(UNIT_SEED)) --timeout $(UNIT_TIMEOUT) --verilator $(VERILATOR) \
	    --extra='$(exp2_lane_ARGS)' --plusargs='+vectors=$(@D)/vectors' --files $(exp2_lane_FILES); \
	else \
	  echo "FAIL vector generation, see $(@D)/vectors.log" > $@; \
	  echo "FAIL exp2_lane: vector generation, see $(@D)/vectors.log"; \
	fi
