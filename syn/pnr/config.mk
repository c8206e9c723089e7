# One flow configuration for every unit that goes through layout. syn/pnr/run.sh
# sets PNR_ROOT, PNR_TOP, PNR_FILES, PNR_PARAMS (the unit's parameter overrides
# as keys and values) and, for a scratchpad bank, PNR_MACROS.
export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)

export VERILOG_FILES = $(PNR_FILES)
export VERILOG_INCLUDE_DIRS = $(PNR_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = $(PNR_PARAMS)
export SDC_FILE = $(PNR_ROOT)/syn/pnr/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
# At 0.55 the output PE placed and routed globally, then failed in detailed
# routing, so cells are spread further to leave the router more room
export PLACE_DENSITY ?= 0.45
export HOLD_SLACK_MARGIN ?= 10

# Scratchpad macros from the platform's fakeram
ifneq ($(strip $(PNR_MACROS)),)
export VERILOG_DEFINES = -D RZF_ASAP7
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
export CORE_UTILIZATION = 30
endif
