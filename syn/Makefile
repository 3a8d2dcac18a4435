# Coari-TOE synthesis and static timing

FLOW_HOME ?= /opt/orfs/flow
LIB_DIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
LEF_DIR   := $(FLOW_HOME)/platforms/asap7/lef
BUILD     ?= ../build/synth
TOP       ?= coa_toe
PARAMS    ?= SESSION_WIDTH=6 TEMPLATE_WIDTH=5 RING_WIDTH=13
SOURCES   ?= $(wildcard ../rtl/*.v)
OUT       := $(BUILD)/$(TOP)

CELL_GZ    := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120
CELL_LIBS  := $(foreach lib,$(CELL_GZ),$(BUILD)/lib/asap7sc7p5t_$(lib).lib) \
              $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
MACROS     := fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64
MACRO_LIBS := $(foreach macro,$(MACROS),$(LIB_DIR)/$(macro).lib)
LEFS       := $(LEF_DIR)/asap7_tech_1x_201209.lef $(LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
              $(foreach macro,$(MACROS),$(LEF_DIR)/$(macro).lef)

# Fail a recipe when any command of a pipe fails
SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c

.PHONY: synth netlist timing pnr clean

synth: timing

# Unpack the compressed cell libraries once
$(BUILD)/lib/%.lib: $(LIB_DIR)/%.lib.gz
	@mkdir -p $(dir $@)
	zcat $< > $@

netlist: $(OUT)/netlist.v

$(OUT)/netlist.v: $(SOURCES) $(CELL_LIBS) synth.tcl
	@mkdir -p $(OUT)
	@echo "synth: yosys, top $(TOP), $(PARAMS)"
	TMPDIR=/tmp TOP=$(TOP) PARAMS="$(PARAMS)" SOURCES="$(SOURCES)" OUT=$(OUT) \
	  CELL_LIBS="$(CELL_LIBS)" MACRO_LIBS="$(MACRO_LIBS)" \
	  yosys -q -l $(OUT)/yosys.log -c synth.tcl

timing: $(OUT)/netlist.v sta.tcl
	@echo "synth: openroad timing, top $(TOP), 3103 ps"
	rm -f $(OUT)/summary.txt
	TOP=$(TOP) OUT=$(OUT) LEFS="$(LEFS)" CELL_LIBS="$(CELL_LIBS)" MACRO_LIBS="$(MACRO_LIBS)" \
	  openroad -no_init -no_splash -exit sta.tcl 2>&1 | grep --line-buffered -v STA-1212 | tee $(OUT)/sta.log
	@cat $(OUT)/summary.txt

# Layout of each unit at the small size, one flow run at a time
PNR_BUILD := $(abspath $(BUILD)/../pnr)
PNR_UNITS ?= coa_session_table coa_template_store coa_launch coa_rtx coa_timer_wheel \
             coa_tx_arbiter coa_rx_parser coa_ctrl
PNR_PARAMS_coa_session_table  := SESSION_WIDTH 2 RING_WIDTH 12
PNR_PARAMS_coa_template_store := SESSION_WIDTH 2 TEMPLATE_WIDTH 3
PNR_PARAMS_coa_launch         := SESSION_WIDTH 2 TEMPLATE_WIDTH 3 RING_WIDTH 12
PNR_PARAMS_coa_rtx            := SESSION_WIDTH 2 RING_WIDTH 12
PNR_PARAMS_coa_timer_wheel    := SESSION_WIDTH 2
PNR_PARAMS_coa_tx_arbiter     := SESSION_WIDTH 2
PNR_PARAMS_coa_rx_parser      := SESSION_WIDTH 2 RING_WIDTH 12
PNR_PARAMS_coa_ctrl           := SESSION_WIDTH 2 TEMPLATE_WIDTH 3 RING_WIDTH 12

# The 166.6 um fakeram7_2048x39 sets the die of the units that hold one
PNR_AREA_coa_template_store := DIE_AREA="0 0 200 200" CORE_AREA="2 2 198 198"
PNR_AREA_coa_rtx            := DIE_AREA="0 0 240 240" CORE_AREA="2 2 238 238"

PNR_FLOW_ARGS = DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(PNR_BUILD) \
                DESIGN_NAME=$* VERILOG_TOP_PARAMS="$(PNR_PARAMS_$*)" $(PNR_AREA_$*)

pnr: $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit).done)
	python3 pnr_report.py $(PNR_BUILD) $(PNR_UNITS)

$(PNR_BUILD)/%.done: $(SOURCES) pnr/config.mk pnr/constraint.sdc
	@mkdir -p $(PNR_BUILD)
	@echo "pnr: $*, small build"
	$(MAKE) -f $(FLOW_HOME)/Makefile $(PNR_FLOW_ARGS) finish 2>&1 | tee $(PNR_BUILD)/$*.log
	$(MAKE) -f $(FLOW_HOME)/Makefile $(PNR_FLOW_ARGS) run RUN_SCRIPT=$(CURDIR)/pnr/corners.tcl \
	  RUN_LOG_NAME_STEM=coa_corners 2>&1 | tee -a $(PNR_BUILD)/$*.log
	touch $@

clean:
	rm -rf $(BUILD) $(PNR_BUILD)
