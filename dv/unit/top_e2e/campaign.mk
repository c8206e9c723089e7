# Fault-injection campaign on the flattened flip build (not part of CI): flop
# flips drawn over every flop of the design and single-bit scratchpad flips
# through the injection registers, from one seed. Any silent corruption past
# the accuracy bound, hang, unclassified run or run not made fails the target;
# the summary is in $(BUILD)/campaign. CAMPAIGN_STOP_AT (UTC HH:MM) starts no
# run after that time and leaves the results reached so far, which a later
# start of the same campaign takes up again. Its build also lists the flops of
# the CI draw, so that the CI draw can run on it (top-campaign-ci-flat).
CAMPAIGN_FLOPS ?= 2000
CAMPAIGN_SRAMS ?= 500
CAMPAIGN_SEED ?= 1
CAMPAIGN_JOBS ?= 2
CAMPAIGN_STOP_AT ?=

.PHONY: top-campaign
top-campaign:
	@$(PYTHON) dv/tests/campaign.py --build-dir $(BUILD)/campaign --flops $(CAMPAIGN_FLOPS) \
		--srams $(CAMPAIGN_SRAMS) --seed $(CAMPAIGN_SEED) --jobs $(CAMPAIGN_JOBS) \
		$(if $(CAMPAIGN_STOP_AT),--stop-at $(CAMPAIGN_STOP_AT)) \
		--build-also $(CAMPAIGN_CI_FLOPS):$(CAMPAIGN_CI_SEED)

# The campaign under the name the requirements use
.PHONY: inject
inject: top-campaign

# The fixed small draw for CI over the same flop population, on a hierarchical
# flip build of the full configuration in which the blocks holding a drawn flop
# are flattened; always a fresh run
CAMPAIGN_CI_FLOPS := 8
CAMPAIGN_CI_SRAMS := 4
CAMPAIGN_CI_SEED := 1

.PHONY: top-campaign-ci
top-campaign-ci:
	@$(PYTHON) dv/tests/campaign.py --build-dir $(BUILD)/campaign_ci --hierarchical --fresh \
		--flops $(CAMPAIGN_CI_FLOPS) --srams $(CAMPAIGN_CI_SRAMS) --seed $(CAMPAIGN_CI_SEED) --jobs 2

# The CI draw on the full campaign's flattened build, which must exist and be
# newer than the RTL; a check of the draw where the hierarchical build is not
# at hand, not a replacement for it
.PHONY: top-campaign-ci-flat
top-campaign-ci-flat:
	@$(PYTHON) dv/tests/campaign.py --build-dir $(BUILD)/campaign_ci_flat --flip-build $(BUILD)/campaign --fresh \
		--flops $(CAMPAIGN_CI_FLOPS) --srams $(CAMPAIGN_CI_SRAMS) --seed $(CAMPAIGN_CI_SEED) --jobs 2

# The same draw as one test of make test, so that CI runs it and the summary
# and the known-failure list apply to it. Its build is a target of its own,
# which make test starts ahead of everything else.
UNIT_TESTS += top_campaign_ci
TEST_FIRST += $(BUILD)/campaign_ci.built

$(BUILD)/campaign_ci.built: FORCE
	@mkdir -p $(BUILD)/campaign_ci
	@rm -f $@
	@start=$$(date +%s); \
	if $(PYTHON) dv/tests/campaign.py --build-dir $(BUILD)/campaign_ci --hierarchical --build-only \
	    --flops $(CAMPAIGN_CI_FLOPS) --srams $(CAMPAIGN_CI_SRAMS) --seed $(CAMPAIGN_CI_SEED) \
	    > $(BUILD)/campaign_ci/build-only.log 2>&1; then \
	  touch $@; echo "campaign_ci: build ready ($$(( $$(date +%s) - start )) s)"; \
	else \
	  echo "campaign_ci: build FAILED ($$(( $$(date +%s) - start )) s), see $(BUILD)/campaign_ci/build-only.log"; \
	fi

$(BUILD)/unit/top_campaign_ci/result: $(BUILD)/campaign_ci.built FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@if $(PYTHON) dv/tests/campaign.py --build-dir $(BUILD)/campaign_ci --hierarchical --fresh \
	    --flops $(CAMPAIGN_CI_FLOPS) --srams $(CAMPAIGN_CI_SRAMS) --seed $(CAMPAIGN_CI_SEED) --jobs 2 \
	    > $(@D)/run.log 2>&1; then \
	  echo "PASS $$(tail -n 1 $(@D)/run.log)" > $@; \
	else \
	  echo "FAIL $$(tail -n 1 $(@D)/run.log), see $(@D)/run.log" > $@; \
	fi
	@sed 's/^/top_campaign_ci: /' $@

# Chosen flip and safety cases (name patterns in INJECT_CASES) on a
# hierarchical flip build with the bound checkers, for when the flattened
# build of make top-inject is not at hand. A flop inside a hierarchical block
# cannot be flipped there, and a case that needs one fails.
INJECT_CASES ?= flip_*
.PHONY: top-inject-hier
top-inject-hier:
	@$(PYTHON) dv/tests/campaign.py --build-dir $(BUILD)/campaign_cases --jobs 2 --cases $(foreach case,$(INJECT_CASES),'$(case)')
