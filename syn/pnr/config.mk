# Coari-TOE layout of one unit at the small size with the stock OpenROAD flow

export PLATFORM        = asap7
export DESIGN_NAME    ?= coa_toe
export DESIGN_NICKNAME = $(DESIGN_NAME)_small

COA_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)

export VERILOG_FILES        = $(sort $(wildcard $(COA_ROOT)/rtl/*.v))
export VERILOG_INCLUDE_DIRS = $(COA_ROOT)/rtl
export VERILOG_TOP_PARAMS  ?=
export SDC_FILE             = $(COA_ROOT)/syn/pnr/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# RAM wrapper macros
COA_MACROS       = fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(COA_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(COA_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for optimization, both corners for sign-off
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Keep the platform's adder cells out, so that Yosys builds its own adders
export ADDER_MAP_FILE :=

# Size units with a tall RAM macro by an explicit die, the others by utilization.
# At 40 % and a density of 0.55 the detailed router left thousands of
# violations in the session table and control after its first pass, so the
# cells are spread further.
ifeq ($(strip $(DIE_AREA)),)
export CORE_UTILIZATION ?= 30
endif
export CORE_ASPECT_RATIO  = 1
export PLACE_DENSITY     ?= 0.45
export MACRO_PLACE_HALO   = 2 2
export TNS_END_PERCENT    = 100
export HOLD_SLACK_MARGIN ?= 20
