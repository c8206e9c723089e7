# Ruzizi-FA lint, elaboration and test entry points

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
UNIT_SEED ?= 1
UNIT_TIMEOUT ?= 300
UNIT_BUILD_TIMEOUT ?= 1800
MUTANT_JOBS ?= 2
MUTANT_IDS ?=
MUTANT_TABLE := dv/mutants/mutants.tsv
COVERAGE ?= 0
FORMAL_TIMEOUT ?= 300

# Recipes start builds of their own (Verilator runs make), and those must not
# join this make's jobserver, where a child waiting for a slot can hang the run
unexport MAKEFLAGS MFLAGS

# Verilator's makefiles put OBJCACHE in front of the compiler. With ccache the
# runtime library, which every unit test and mutant compiles, is compiled once
# per option set. The cache stays under the build folder of the tree that
# started the run, so the mutants' copies of the tree share it.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1
endif

comma := ,
empty :=
space := $(empty) $(empty)

# RTL search path: every folder under rtl/ except the include folder
RTL_DIRS := $(filter-out rtl/include,$(patsubst %/,%,$(sort $(dir $(wildcard rtl/*/*.v)))))
RTL_SEARCH := $(addprefix -y ,$(RTL_DIRS)) +incdir+rtl/include $(addprefix +incdir+,$(RTL_DIRS))

# Lint and elaboration tops, one per line as top or top@NAME=VALUE,NAME=VALUE
LINT_TOPS := \
	rzf_secded72_enc \
	rzf_secded72_dec \
	rzf_ecc256_enc \
	rzf_ecc256_dec \
	rzf_sram_1p_model \
	rzf_sram_1p \
	rzf_sram_1p@DEPTH=256,WIDTH=32 \
	rzf_sram_1p@DEPTH=16,WIDTH=64 \
	rzf_ecc_bank \
	rzf_reset_sync \
	rzf_reset_sync@STAGES=3 \
	rzf_fifo \
	rzf_fifo@WIDTH=8,DEPTH=2 \
	rzf_skid

# Units, each alone, and the two shipped builds of the top, which are also
# elaborated
UNIT_TOPS := \
	rzf_fp32_add \
	rzf_fp32_mul \
	rzf_dot4@PROD_W=24,EXP_BIAS=276 \
	rzf_dot4@PROD_W=24,EXP_W=8,EXP_BIAS=150 \
	rzf_score_array \
	rzf_score_array@RZF_HAS_SAFETY=0 \
	rzf_out_array \
	rzf_out_array@RZF_HAS_SAFETY=0 \
	rzf_softmax \
	rzf_softmax_pair \
	rzf_softmax_pair@RZF_HAS_SAFETY=0 \
	rzf_softmax@RZF_HAS_BIAS=1 \
	rzf_softmax_pair@RZF_HAS_BIAS=1 \
	rzf_norm \
	rzf_norm_pair \
	rzf_norm_pair@RZF_HAS_SAFETY=0 \
	rzf_ls_delay \
	rzf_ls_cmp \
	rzf_ls_release \
	rzf_spad \
	rzf_spad@RZF_HAS_SAFETY=0 \
	rzf_ecc256_addr \
	rzf_spad_guard \
	rzf_tile_loader \
	rzf_fifo_clear \
	rzf_skid_clear \
	rzf_fp8 \
	rzf_rdma \
	rzf_rdma@RZF_HAS_FP8=0,RZF_HAS_SAFETY=0 \
	rzf_rdma_plan_pair \
	rzf_rdma_plan_pair@RZF_HAS_SAFETY=0 \
	rzf_rdma_stream \
	rzf_wdma \
	rzf_wdma@RZF_HAS_SAFETY=0 \
	rzf_wdma_addr_pair \
	rzf_wdma_addr_pair@RZF_HAS_SAFETY=0 \
	rzf_regs \
	rzf_regs@RZF_HAS_FP8=0,RZF_HAS_BIAS=0,RZF_HAS_SAFETY=0 \
	rzf_jobq \
	rzf_jobq@RZF_HAS_FP8=0,RZF_HAS_BIAS=0 \
	rzf_jobq@RZF_HAS_SAFETY=0 \
	rzf_seq \
	rzf_commit \
	rzf_commit@RZF_HAS_SAFETY=0 \
	rzf_seq_pair \
	rzf_seq_pair@RZF_HAS_SAFETY=0 \
	rzf_replay \
	rzf_replay@RZF_HAS_SAFETY=0 \
	rzf_fault \
	rzf_fault@RZF_HAS_SAFETY=0 \
	rzf_score_array@RZF_HAS_BIAS=0
BUILD_TOPS := \
	rzf_top \
	rzf_top@RZF_HAS_FP8=0,RZF_HAS_BIAS=0,RZF_HAS_SAFETY=0
LINT_TOPS += $(UNIT_TOPS) $(BUILD_TOPS)

# The other six option combinations of the top, linted by make lint-all only,
# because each takes as long as a shipped build
OPTION_TOPS := \
	rzf_top@RZF_HAS_FP8=0 \
	rzf_top@RZF_HAS_BIAS=0 \
	rzf_top@RZF_HAS_SAFETY=0 \
	rzf_top@RZF_HAS_FP8=0,RZF_HAS_BIAS=0 \
	rzf_top@RZF_HAS_FP8=0,RZF_HAS_SAFETY=0 \
	rzf_top@RZF_HAS_BIAS=0,RZF_HAS_SAFETY=0

# The tops elaborate every unit, so elaboration reads the primitives alone and
# then the two builds. The 512 score and output PEs, which hold the 2,048
# multipliers, are black boxes in the builds and are elaborated alone, once
# each, because they have no parameters.
ELAB_PES := rzf_score_pe rzf_out_pe
ELAB_TOPS := $(filter-out $(UNIT_TOPS),$(LINT_TOPS)) $(ELAB_PES)
elab_blackboxes = $(if $(filter rzf_top,$(call top_of,$(1))),$(addprefix --blackboxed-module ,$(ELAB_PES)))

top_of = $(word 1,$(subst @,$(space),$(1)))
params_of = $(subst $(comma),$(space),$(word 2,$(subst @,$(space),$(1))))
config_name = $(subst $(comma),_,$(subst =,-,$(subst @,__,$(1))))
top_file = $(firstword $(wildcard $(addsuffix /$(call top_of,$(1)).v,$(RTL_DIRS))))

# Tool command lines for one configuration; the second argument adds sources
# or defines
verilator_lint = $(VERILATOR) --lint-only -Wall --default-language 1364-2005 $(RTL_SEARCH) \
	--top-module $(call top_of,$(1)) $(addprefix -G,$(call params_of,$(1))) $(call top_file,$(1))
slang_lint = $(SLANG) --std 1364-2005 -Wextra -Wconversion -Werror $(RTL_SEARCH) $(2) \
	--top $(call top_of,$(1)) $(addprefix -G ,$(call params_of,$(1))) $(call top_file,$(1))
yosys_elab = $(YOSYS) -q -l $(3) -p 'read_slang --std 1364-2005 $(RTL_SEARCH) $(2) $(call elab_blackboxes,$(1)) --top $(call top_of,$(1)) $(addprefix -G ,$(call params_of,$(1))) $(call top_file,$(1)); script syn/elab.ys'

LINT_STAMPS := $(foreach config,$(LINT_TOPS),$(BUILD)/lint/$(call config_name,$(config)).ok)
OPTION_STAMPS := $(foreach config,$(OPTION_TOPS),$(BUILD)/lint/$(call config_name,$(config)).ok)
ELAB_STAMPS := $(foreach config,$(ELAB_TOPS),$(BUILD)/elab/$(call config_name,$(config)).ok)

# Unit tests: each dv/unit/<name>/test.mk adds its name to UNIT_TESTS and sets
# <name>_TOP and <name>_FILES (sources or .f lists, from the repository root),
# and optionally <name>_ARGS (Verilator), <name>_PLUSARGS and <name>_SEED.
# A test passes when it exits 0 with a closing line that starts with PASS. A
# fragment may instead give its own recipe for $(BUILD)/unit/<name>/result
# that writes PASS, or FAIL and a reason, into that file. A fragment adds the
# long builds that its tests wait for to TEST_FIRST, which make test starts
# ahead of the tests. A test that runs in make test-full only goes into
# FULL_TESTS instead of UNIT_TESTS.
UNIT_TESTS :=
FULL_TESTS :=
TEST_FIRST :=
include $(sort $(wildcard dv/unit/*/test.mk))
UNIT_RESULTS := $(foreach name,$(UNIT_TESTS),$(BUILD)/unit/$(name)/result)
FULL_RESULTS := $(foreach name,$(FULL_TESTS),$(BUILD)/unit/$(name)/result)

.PHONY: all lint lint-all elab test test-full ci-select coverage model-test model-stress mutants mutants-check clean lint-asap7 synth-unit synth FORCE

# make test COVERAGE=1 builds every unit test and the default build of the
# top-level testbench with line and branch coverage, and make coverage then
# reads what that run left
ifeq ($(COVERAGE),1)
export RZF_COVERAGE := 1
else
unexport RZF_COVERAGE
endif

all: lint elab test

# Lint
define lint_rule
$(BUILD)/lint/$(call config_name,$(1)).ok: FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	@test -n "$(call top_file,$(1))" || { echo "lint FAILED: $(1): no file for $(call top_of,$(1)) under rtl/"; exit 1; }
	@if $(call verilator_lint,$(1)) > $$(@:.ok=.verilator.log) 2>&1 && \
	    $(call slang_lint,$(1)) > $$(@:.ok=.slang.log) 2>&1; then \
	  echo "lint ok: $(1)"; touch $$@; \
	else \
	  echo "lint FAILED: $(1)"; cat $$(@:.ok=).*.log; exit 1; \
	fi
endef
$(foreach config,$(LINT_TOPS) $(OPTION_TOPS),$(eval $(call lint_rule,$(config))))

lint: $(LINT_STAMPS)
	@echo "lint passed on $(words $(LINT_TOPS)) tops"

lint-all: $(LINT_STAMPS) $(OPTION_STAMPS)
	@echo "lint passed on $(words $(LINT_TOPS) $(OPTION_TOPS)) tops, every option combination of rzf_top among them"

# Elaboration
define elab_rule
$(BUILD)/elab/$(call config_name,$(1)).ok: FORCE
	@mkdir -p $$(@D)
	@rm -f $$@
	@test -n "$(call top_file,$(1))" || { echo "elab FAILED: $(1): no file for $(call top_of,$(1)) under rtl/"; exit 1; }
	@if $(call yosys_elab,$(1),,$$(@:.ok=.log)) > /dev/null 2>&1; then \
	  echo "elab ok: $(1)"; touch $$@; \
	else \
	  echo "elab FAILED: $(1)"; grep -E "ERROR|[Ww]arning|error" $$(@:.ok=.log); exit 1; \
	fi
endef
$(foreach config,$(ELAB_TOPS),$(eval $(call elab_rule,$(config))))

elab: $(ELAB_STAMPS)
	@echo "elab passed on $(words $(ELAB_TOPS)) tops"

# Macro mapping, read against the platform's black-box models. It needs
# FLOW_HOME, so it is not part of CI.
ASAP7_STUBS = $(FLOW_HOME)/platforms/asap7/verilog/fakeram7_256x256.sv \
	$(FLOW_HOME)/platforms/asap7/verilog/fakeram7_256x32.sv
ASAP7_TOPS := rzf_sram_1p rzf_sram_1p@DEPTH=256,WIDTH=32 rzf_sram_1p@DEPTH=16,WIDTH=64 rzf_ecc_bank
ASAP7_OVERSIZED := rzf_sram_1p@DEPTH=256,WIDTH=64
ASAP7_DIR = $(BUILD)/asap7

define asap7_check
	@$(call slang_lint,$(1),-DRZF_ASAP7 $(ASAP7_STUBS)) > $(ASAP7_DIR)/$(call config_name,$(1)).log 2>&1 \
	  || { echo "asap7 FAILED: $(1)"; cat $(ASAP7_DIR)/$(call config_name,$(1)).log; exit 1; }
	@$(call yosys_elab,$(1),-DRZF_ASAP7 $(ASAP7_STUBS),$(ASAP7_DIR)/$(call config_name,$(1)).yosys.log) > /dev/null 2>&1 \
	  || { echo "asap7 FAILED: $(1)"; grep -E "ERROR|[Ww]arning|error" $(ASAP7_DIR)/$(call config_name,$(1)).yosys.log; exit 1; }
	@echo "asap7 ok: $(1)"

endef

lint-asap7:
	@test -n "$(FLOW_HOME)" && test -f "$(word 1,$(ASAP7_STUBS))" \
	  || { echo "lint-asap7 FAILED: FLOW_HOME does not hold the asap7 platform"; exit 1; }
	@mkdir -p $(ASAP7_DIR)
	$(foreach config,$(ASAP7_TOPS),$(call asap7_check,$(config)))
	@if $(call slang_lint,$(ASAP7_OVERSIZED),-DRZF_ASAP7 $(ASAP7_STUBS)) > $(ASAP7_DIR)/oversized.log 2>&1; then \
	  echo "asap7 FAILED: $(ASAP7_OVERSIZED) elaborated although it exceeds the flop limit"; exit 1; \
	elif grep -q rzf_sram_1p_error_flop_array_over_4096_bits $(ASAP7_DIR)/oversized.log; then \
	  echo "asap7 ok: $(ASAP7_OVERSIZED) is stopped by the size check"; \
	else \
	  echo "asap7 FAILED: $(ASAP7_OVERSIZED) failed for another reason"; cat $(ASAP7_DIR)/oversized.log; exit 1; \
	fi

# Tests
$(BUILD)/unit/%/result: FORCE
	@$(PYTHON) scripts/run_tests.py unit --name $* --top '$($*_TOP)' --out $(BUILD)/unit/$* \
	  --seed $(or $($*_SEED),$(UNIT_SEED)) --timeout $(UNIT_TIMEOUT) \
	  --build-timeout $(UNIT_BUILD_TIMEOUT) --verilator $(VERILATOR) \
	  --extra='$($*_ARGS)' --plusargs='$($*_PLUSARGS)' --files $($*_FILES)

$(BUILD)/pytest/result: FORCE
	@$(PYTHON) scripts/run_tests.py pytest --dir dv/model --out $(BUILD)/pytest

test: $(TEST_FIRST) $(UNIT_RESULTS) $(BUILD)/pytest/result
	@$(PYTHON) scripts/run_tests.py summary --build $(BUILD) --known dv/known_failures.txt $(UNIT_TESTS)

# Every test: the CI set of make test and the tests outside CI
test-full: $(TEST_FIRST) $(UNIT_RESULTS) $(FULL_RESULTS) $(BUILD)/pytest/result
	@$(PYTHON) scripts/run_tests.py summary --build $(BUILD) --known dv/known_failures.txt $(UNIT_TESTS) $(FULL_TESTS)

# The CI set of top-level cases, chosen again from the data that make
# test-full COVERAGE=1 left, and marked in the case files
ci-select:
	@$(PYTHON) scripts/ci_select.py --build $(BUILD) --units $(filter-out top_%,$(UNIT_TESTS))

coverage:
	@$(PYTHON) scripts/coverage.py --build $(BUILD)

model-test:
	@if $(PYTHON) scripts/run_tests.py has-model-tests dv/model; then \
	  $(PYTHON) -m pytest -q -p no:cacheprovider dv/model; \
	else \
	  echo "no model tests in dv/model"; \
	fi

# False-alarm stress of the checks' arithmetic, a million checks
model-stress:
	@mkdir -p $(BUILD)/model-stress
	@cd dv/model && $(PYTHON) rzf_stress.py --checks $(or $(STRESS_CHECKS),1000000) \
	  --dump $(abspath $(BUILD))/model-stress > $(abspath $(BUILD))/model-stress/report.txt; \
	  status=$$?; cat $(abspath $(BUILD))/model-stress/report.txt; exit $$status

# make mutants runs the rows marked for CI, or the rows in MUTANT_IDS
mutants:
	@if [ -f scripts/mutants.py ] && [ -f $(MUTANT_TABLE) ]; then \
	  $(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) $(addprefix --id ,$(MUTANT_IDS)); \
	else \
	  echo "no mutant table exists yet ($(MUTANT_TABLE)), so there is nothing to run"; \
	fi

mutants-check:
	@$(PYTHON) scripts/mutants.py check

# Unit synthesis of the PEs and the exp2 lane at 480 MHz on the ASAP7 slow
# corner; needs FLOW_HOME, so it is not part of CI
include syn/pe/pe.mk
include syn/top/synth.mk

# Gate-level check of the units in syn/gate/units.txt: each unit's netlist
# from reset at X in Icarus, then in place of its RTL in one top-level case.
# Needs FLOW_HOME, so it is not part of CI; GATE_UNITS picks some units.
GATE_DIR ?= $(BUILD)/gate
GATE_CASE ?= d32
GATE_UNITS ?=

.PHONY: gate
gate:
	@$(PYTHON) syn/gate/gate.py --build $(GATE_DIR) --case $(GATE_CASE) $(GATE_UNITS)

# One unit's netlist in the default top build, on a fault-free case and two
# recovery cases (GATE_UNIT without its rzf_ prefix). Not part of CI.
GATE_UNIT ?= commit
GATE_TOP_CASES ?= d32,inj_score_check,ls_seq_cmp_commit

.PHONY: gate-top
gate-top:
	@$(PYTHON) syn/gate/gate.py --build $(GATE_DIR) --case $(GATE_TOP_CASES) rzf_$(GATE_UNIT)

# The flop race of the vendor's models in Verilator, on a chain of three flops
.PHONY: gate-flops
gate-flops:
	@syn/gate/flop_chain.sh $(GATE_DIR)/flop_chain

# Verilator memory of the score PE's netlist placed PE_COUNT times, after make
# gate has prepared it, for the estimate of a gate build of a whole PE array
PE_COUNT ?= 64

.PHONY: gate-pe-count
gate-pe-count:
	@GATE_NETLIST=$(GATE_DIR)/rzf_score_pe/rzf_score_pe_gate.v syn/gate/pe_count.sh $(GATE_DIR)/pe_count $(PE_COUNT)

synth-unit: synth-unit-pe
	@syn/exp2/run.sh $(BUILD)/syn_exp2

clean:
	rm -rf $(BUILD)

FORCE:

# Formal proofs, one SymbiYosys job per file in syn/formal, as many at a time
# as make has jobs. A proof passes only when its job ends in PASS within
# FORMAL_TIMEOUT seconds of wall-clock time, so a failed, undecided or
# timed-out proof fails the target.
SBY ?= sby
FORMAL_PROOFS := $(basename $(notdir $(wildcard syn/formal/*.sby)))
FORMAL_STAMPS := $(addprefix $(BUILD)/formal/,$(addsuffix .ok,$(FORMAL_PROOFS)))

$(FORMAL_STAMPS): $(BUILD)/formal/%.ok: FORCE
	@mkdir -p $(@D)
	@rm -rf $@ $(BUILD)/formal/$*
	@start=$$(date +%s); \
	timeout -k 10 $(FORMAL_TIMEOUT) $(SBY) -f -d $(BUILD)/formal/$* syn/formal/$*.sby > $(BUILD)/formal/$*.log 2>&1; \
	code=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$code -eq 0 ] && [ -f $(BUILD)/formal/$*/PASS ]; then \
	  echo "formal ok: $* ($$seconds s)"; touch $@; \
	else \
	  if [ $$code -eq 124 ] || [ $$code -eq 137 ]; then \
	    result="no result within $(FORMAL_TIMEOUT) s"; \
	  else \
	    result="$$(cut -d' ' -f1 $(BUILD)/formal/$*/status 2>/dev/null || echo no result), $$seconds s"; \
	  fi; \
	  if grep -q "^formal_$*:" dv/known_failures.txt; then \
	    echo "formal FAILED (listed in dv/known_failures.txt): $* ($$result)"; \
	  else \
	    echo "formal FAILED: $* ($$result)"; exit 1; \
	  fi; \
	fi

.PHONY: formal
formal: $(FORMAL_STAMPS)
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs run, every one not listed in dv/known_failures.txt proved"

# Layout of the units listed in syn/pnr/units.txt with the stock
# OpenROAD flow, one unit after another, and a table of the results. Needs
# FLOW_HOME, so it is not part of CI; PNR_UNITS picks some of the units.
PNR_DIR ?= $(BUILD)/pnr
PNR_UNITS ?= $(shell awk '!/^\#/ && NF { print $$1 }' syn/pnr/units.txt)

.PHONY: pnr
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  syn/pnr/run.sh $$unit $(PNR_DIR)/$$unit || failed="$$failed $$unit"; \
	done; \
	$(PYTHON) syn/pnr/report.py $(PNR_DIR) $(PNR_UNITS) || failed="$$failed report"; \
	test -z "$$failed" || { echo "pnr FAILED:$$failed"; exit 1; }
