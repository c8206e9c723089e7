# Fault-injection campaign on the flattened flip build (not part of CI): flop
# flips drawn over every flop of the design and single-bit scratchpad flips
# through the injection registers, from one seed. Any silent corruption, hang
# or unclassified run fails the target; the summary is in $(BUILD)/campaign.
CAMPAIGN_FLOPS ?= 2000
CAMPAIGN_SRAMS ?= 500
CAMPAIGN_SEED ?= 1
CAMPAIGN_JOBS ?= 2

.PHONY: top-campaign
top-campaign:
	@$(PYTHON) dv/tests/campaign.py --build-dir $(BUILD)/campaign --flops $(CAMPAIGN_FLOPS) \
		--srams $(CAMPAIGN_SRAMS) --seed $(CAMPAIGN_SEED) --jobs $(CAMPAIGN_JOBS)

# The campaign under the name the requirements use
.PHONY: inject
inject: top-campaign
