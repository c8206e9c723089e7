UNIT_TESTS += jobq_ring jobq_ring_min
jobq_ring_TOP := tb_jobq_ring
jobq_ring_FILES := rtl/prim.f rtl/lockstep/rzf_ls_cmp.v rtl/jobq/rzf_jobq_store.v rtl/jobq/rzf_jobq_check.v \
	rtl/jobq/rzf_jobq_fetch.v rtl/jobq/rzf_jobq_record.v rtl/jobq/rzf_jobq_ctrl.v rtl/jobq/rzf_jobq.v \
	dv/checkers/rzf_jobq_chk.sv dv/unit/jobq_ring/tb_jobq_ring.sv
jobq_ring_PLUSARGS := +cases=$(BUILD)/unit/jobq_ring/desc_cases.txt
# The runs take a second; an unoptimized build saves most of the build time.
jobq_ring_ARGS := -CFLAGS -O0
jobq_ring_min_TOP := tb_jobq_ring
jobq_ring_min_FILES := $(jobq_ring_FILES)
jobq_ring_min_ARGS := $(jobq_ring_ARGS) -GRZF_HAS_FP8=0 -GRZF_HAS_BIAS=0
jobq_ring_min_PLUSARGS := $(jobq_ring_PLUSARGS)

# Descriptor cases with the reference model's verdict, for both builds
$(BUILD)/unit/jobq_ring/result $(BUILD)/unit/jobq_ring_min/result: $(BUILD)/unit/jobq_ring/desc_cases.txt
$(BUILD)/unit/jobq_ring/desc_cases.txt: dv/model/rzf_model.py dv/unit/jobq_ring/gen_desc_cases.py
	@mkdir -p $(@D)
	@$(PYTHON) dv/unit/jobq_ring/gen_desc_cases.py $@
