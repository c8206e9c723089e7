# Top-level end-to-end cases: dv/tests/run_top.py runs one case against the
# reference model and writes the result file that the summary reads. The
# testbench is built once per configuration under $(BUILD)/toptb by a target
# of its own, which make test starts ahead of everything else; a case waits
# for the build of its configuration and, if that build failed, fails at once.
# make test runs the cases marked "ci" in the case files, and make test-full
# runs the others as well.
TOP_CONFIGS := full lean
TOP_CASES := $(shell $(PYTHON) dv/tests/run_top.py --list --suite ci)
TOP_CASES_FULL := $(shell $(PYTHON) dv/tests/run_top.py --list --suite full)
UNIT_TESTS += $(addprefix top_,$(TOP_CASES))
FULL_TESTS += $(addprefix top_,$(filter-out $(TOP_CASES),$(TOP_CASES_FULL)))
TOP_BUILDS := $(foreach config,$(TOP_CONFIGS),$(BUILD)/toptb/$(config).built)
TEST_FIRST += $(TOP_BUILDS)

$(TOP_BUILDS): $(BUILD)/toptb/%.built: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@start=$$(date +%s); \
	if $(PYTHON) dv/tests/run_top.py --build-dir $(BUILD)/toptb --suite full --config $* --build-only \
	    > $(BUILD)/toptb/$*.build.log 2>&1; then \
	  touch $@; echo "toptb: $* ready ($$(( $$(date +%s) - start )) s)"; \
	else \
	  echo "toptb: $* FAILED ($$(( $$(date +%s) - start )) s), see $(BUILD)/toptb/$*.build.log"; \
	fi

define top_config_cases
$(addprefix $(BUILD)/unit/top_,$(addsuffix /result,$(shell $(PYTHON) dv/tests/run_top.py --list --suite full --config $(1)))): \
	$(BUILD)/toptb/$(1).built
endef
$(foreach config,$(TOP_CONFIGS),$(eval $(call top_config_cases,$(config))))

$(addprefix $(BUILD)/unit/top_,$(addsuffix /result,$(TOP_CASES_FULL))): $(BUILD)/unit/top_%/result: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(PYTHON) dv/tests/run_top.py --build-dir $(BUILD)/toptb --suite full --after-build --result $@ $* > $(@D)/run.log 2>&1 || true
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
