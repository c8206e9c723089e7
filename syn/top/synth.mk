# Whole-design synthesis of the default build at 480 MHz on the ASAP7 slow
# corner, with a report of area, flops, macros and the worst paths. Needs
# FLOW_HOME, so it is not part of CI. A timing miss does not fail the target.
SYN_TOP_DIR ?= $(BUILD)/synth

.PHONY: synth
synth:
	@syn/top/run.sh $(SYN_TOP_DIR)
