# Top-level end-to-end cases: dv/tests/run_top.py builds tb_rzf_top once per
# configuration under $(BUILD)/toptb, runs one case against the reference
# model and writes the result file that the summary reads.
TOP_CASES := $(shell $(PYTHON) dv/tests/run_top.py --list --suite ci)
UNIT_TESTS += $(addprefix top_,$(TOP_CASES))

$(addprefix $(BUILD)/unit/top_,$(addsuffix /result,$(TOP_CASES))): $(BUILD)/unit/top_%/result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(PYTHON) dv/tests/run_top.py --build-dir $(BUILD)/toptb --result $@ $* > $(@D)/run.log 2>&1 || true
	@if [ -f $@ ]; then sed 's/^/top_$*: /' $@; else echo "top_$*: no result, see $(@D)/run.log"; fi

# The directed cases in one run with a line each, and the throughput runs
.PHONY: top-test top-perf top-perf-full
top-test:
	@$(PYTHON) dv/tests/run_top.py --build-dir $(BUILD)/toptb --suite directed

top-perf:
	@$(PYTHON) dv/tests/run_top.py --build-dir $(BUILD)/toptb --suite perf

top-perf-full:
	@$(PYTHON) dv/tests/run_top.py --build-dir $(BUILD)/toptb --suite perf-full --timeout 36000

# Safety cases alone, and the bit-flip runs on their own build (not part of CI)
.PHONY: top-safety top-inject
top-safety:
	@$(PYTHON) dv/tests/run_top.py --build-dir $(BUILD)/toptb --suite safety

top-inject:
	@$(PYTHON) dv/tests/run_top.py --build-dir $(BUILD)/toptb --suite inject

include dv/unit/top_e2e/campaign.mk
