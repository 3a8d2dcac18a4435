# Coari-TOE synthesis and static timing

FLOW_HOME ?= /opt/orfs/flow
LIB_DIR   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
LEF_DIR   := $(FLOW_HOME)/platforms/asap7/lef
BUILD     ?= ../build/synth
TOP       ?= coa_toe
PARAMS    ?= SESSION_WIDTH=6 TEMPLATE_WIDTH=5 RING_WIDTH=13
SOURCES   ?= $(wildcard ../rtl/*.v)
SDC       := pnr/constraint.sdc
OUT       := $(BUILD)/$(TOP)

CELL_GZ    := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120
CELL_LIBS  := $(foreach lib,$(CELL_GZ),$(BUILD)/lib/asap7sc7p5t_$(lib).lib) \
              $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
MACROS     := fakeram7_2048x39 fakeram7_256x32 fakeregfile_128x64
MACRO_LIBS := $(foreach macro,$(MACROS),$(LIB_DIR)/$(macro).lib)
LEFS       := $(LEF_DIR)/asap7_tech_1x_201209.lef $(LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef \
              $(foreach macro,$(MACROS),$(LEF_DIR)/$(macro).lef)

# Parameters each unit takes, and their values in the large and small builds
PARAMS_OF_coa_toe            := SESSION_WIDTH TEMPLATE_WIDTH RING_WIDTH
PARAMS_OF_coa_session_table  := SESSION_WIDTH RING_WIDTH
PARAMS_OF_coa_template_store := SESSION_WIDTH TEMPLATE_WIDTH
PARAMS_OF_coa_launch         := SESSION_WIDTH TEMPLATE_WIDTH RING_WIDTH
PARAMS_OF_coa_rtx            := SESSION_WIDTH RING_WIDTH
PARAMS_OF_coa_timer_wheel    := SESSION_WIDTH
PARAMS_OF_coa_tx_arbiter     := SESSION_WIDTH
PARAMS_OF_coa_rx_parser      := SESSION_WIDTH RING_WIDTH
PARAMS_OF_coa_ctrl           := SESSION_WIDTH TEMPLATE_WIDTH RING_WIDTH
PARAMS_OF_coa_risk_gate      := SESSION_WIDTH TEMPLATE_WIDTH INSTRUMENT_WIDTH
PARAMS_OF_coa_risk_regs      := SESSION_WIDTH TEMPLATE_WIDTH INSTRUMENT_WIDTH
PARAMS_OF_coa_risk_tables    := SESSION_WIDTH TEMPLATE_WIDTH INSTRUMENT_WIDTH
PARAMS_OF_coa_risk_exposure  := SESSION_WIDTH INSTRUMENT_WIDTH
PARAMS_OF_coa_risk_check     := SESSION_WIDTH
PARAMS_OF_coa_risk_rate      := SESSION_WIDTH
PARAMS_OF_coa_risk_track     := SESSION_WIDTH TEMPLATE_WIDTH INSTRUMENT_WIDTH
PARAMS_OF_coa_risk_fields    :=
LARGE_SESSION_WIDTH    := 6
LARGE_TEMPLATE_WIDTH   := 5
LARGE_RING_WIDTH       := 13
LARGE_INSTRUMENT_WIDTH := 8
SMALL_SESSION_WIDTH    := 2
SMALL_TEMPLATE_WIDTH   := 3
SMALL_RING_WIDTH       := 12
SMALL_INSTRUMENT_WIDTH := 4
large_params = $(foreach param,$(PARAMS_OF_$(1)),$(param)=$(LARGE_$(param)))
small_params = $(foreach param,$(PARAMS_OF_$(1)),$(param) $(SMALL_$(param)))

# Units of the large builds of the engine and the risk gate, longest run first
UNITS       ?= coa_session_table coa_rtx coa_ctrl coa_launch coa_template_store coa_timer_wheel \
               coa_rx_parser coa_tx_arbiter
GATE_UNITS  ?= coa_risk_rate coa_risk_tables coa_risk_exposure coa_risk_regs coa_risk_check \
               coa_risk_track coa_risk_fields
LARGE_BUILD := $(BUILD)/large
# Fail a recipe when any command of a pipe fails
SHELL       := /bin/bash
.SHELLFLAGS := -o pipefail -c

# Synthesize one top: $(1) top, $(2) parameters, $(3) output folder, $(4) units kept as black boxes
define yosys_run
	@mkdir -p $(3)
	@echo "synth: yosys, top $(1), $(2)"
	TMPDIR=/tmp TOP=$(1) PARAMS="$(2)" SOURCES="$(SOURCES)" OUT=$(3) BLACKBOX="$(4)" \
	  CELL_LIBS="$(CELL_LIBS)" MACRO_LIBS="$(MACRO_LIBS)" \
	  yosys -q -l $(3)/yosys.log -c synth.tcl
endef

# Time one netlist: $(1) top, $(2) output folder, $(3) buffered unit netlists joined by the top
define sta_run
	@echo "synth: openroad timing, top $(1)"
	rm -f $(2)/report.txt
	TOP=$(1) OUT=$(2) SDC=$(SDC) LEFS="$(LEFS)" CELL_LIBS="$(CELL_LIBS)" MACRO_LIBS="$(MACRO_LIBS)" \
	  UNIT_NETLISTS="$(3)" \
	  openroad -no_init -no_splash -exit sta.tcl 2>&1 | grep --line-buffered -v STA-1212 | tee $(2)/sta.log | grep --line-buffered "^timing:"
	@test -s $(2)/report.txt
endef

.PHONY: synth synth-toe synth-gate netlist timing pnr pnr-signoff clean

# Time every unit of the large builds of the engine and the risk gate, then the units of each
# joined by its top to time the paths between them
synth: synth-toe synth-gate

synth-toe: $(foreach unit,$(UNITS),$(LARGE_BUILD)/$(unit)/report.txt) $(LARGE_BUILD)/coa_toe/report.txt
	python3 synth_summary.py $(LARGE_BUILD) $(UNITS) coa_toe | tee $(LARGE_BUILD)/summary.txt

synth-gate: $(foreach unit,$(GATE_UNITS),$(LARGE_BUILD)/$(unit)/report.txt) $(LARGE_BUILD)/coa_risk_gate/report.txt
	python3 synth_summary.py $(LARGE_BUILD) $(GATE_UNITS) coa_risk_gate | tee $(LARGE_BUILD)/risk_gate_summary.txt

# Unpack the compressed cell libraries once
$(BUILD)/lib/%.lib: $(LIB_DIR)/%.lib.gz
	@mkdir -p $(dir $@)
	zcat $< > $@

$(LARGE_BUILD)/%/netlist.v: $(SOURCES) $(CELL_LIBS) synth.tcl
	$(call yosys_run,$*,$(call large_params,$*),$(LARGE_BUILD)/$*)

$(LARGE_BUILD)/%/report.txt: $(LARGE_BUILD)/%/netlist.v sta.tcl $(SDC)
	$(call sta_run,$*,$(LARGE_BUILD)/$*)

# The wiring of the top, with every unit a black box
$(LARGE_BUILD)/coa_toe/netlist.v: $(SOURCES) $(CELL_LIBS) synth.tcl
	$(call yosys_run,coa_toe,$(call large_params,coa_toe),$(LARGE_BUILD)/coa_toe,$(UNITS))

$(LARGE_BUILD)/coa_toe/report.txt: $(LARGE_BUILD)/coa_toe/netlist.v \
    $(foreach unit,$(UNITS),$(LARGE_BUILD)/$(unit)/report.txt) sta.tcl $(SDC)
	$(call sta_run,coa_toe,$(LARGE_BUILD)/coa_toe,$(foreach unit,$(UNITS),$(LARGE_BUILD)/$(unit)/buffered.v))

$(LARGE_BUILD)/coa_risk_gate/netlist.v: $(SOURCES) $(CELL_LIBS) synth.tcl
	$(call yosys_run,coa_risk_gate,$(call large_params,coa_risk_gate),$(LARGE_BUILD)/coa_risk_gate,$(GATE_UNITS))

$(LARGE_BUILD)/coa_risk_gate/report.txt: $(LARGE_BUILD)/coa_risk_gate/netlist.v \
    $(foreach unit,$(GATE_UNITS),$(LARGE_BUILD)/$(unit)/report.txt) sta.tcl $(SDC)
	$(call sta_run,coa_risk_gate,$(LARGE_BUILD)/coa_risk_gate,$(foreach unit,$(GATE_UNITS),$(LARGE_BUILD)/$(unit)/buffered.v))

# One top with any parameters, for gate-level simulation and quick looks
netlist: $(OUT)/netlist.v

$(OUT)/params.txt: FORCE
	@mkdir -p $(OUT)
	@echo "$(PARAMS)" | cmp -s - $@ || echo "$(PARAMS)" > $@

$(OUT)/netlist.v: $(SOURCES) $(CELL_LIBS) synth.tcl $(OUT)/params.txt
	$(call yosys_run,$(TOP),$(PARAMS),$(OUT))

timing: $(OUT)/netlist.v sta.tcl $(SDC)
	$(call sta_run,$(TOP),$(OUT))
	@cat $(OUT)/report.txt

.PHONY: FORCE
FORCE:

.PRECIOUS: $(LARGE_BUILD)/%/netlist.v

# Lay out each unit at the small size. Units are independent runs that make -j can start
# together (NUM_CORES sets the threads of each). Each flow runs serially, because under
# make -j it looks for the SDC files that a step writes before the step has run.
PNR_BUILD := $(abspath $(BUILD)/../pnr)
PNR_UNITS ?= $(UNITS)

# The 166.6 um fakeram7_2048x39 sets the die of the units that hold one
PNR_AREA_coa_template_store := DIE_AREA="0 0 200 200" CORE_AREA="2 2 198 198"
PNR_AREA_coa_rtx            := DIE_AREA="0 0 240 240" CORE_AREA="2 2 238 238"

# Repair hold in the template store with a wider margin. Its message RAM's write data pins are
# driven straight from flops, and the flow repairs hold with the slow corner's delays, which left
# these paths 24 ps better at WC than at BC.
PNR_HOLD_coa_template_store := HOLD_SLACK_MARGIN=60

PNR_FLOW_ARGS = DESIGN_CONFIG=$(CURDIR)/pnr/config.mk WORK_HOME=$(PNR_BUILD) \
                DESIGN_NAME=$* VERILOG_TOP_PARAMS="$(call small_params,$*)" $(PNR_AREA_$*) $(PNR_HOLD_$*)

pnr: $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit).done)
	python3 pnr_report.py $(PNR_BUILD) $(PNR_UNITS)

$(PNR_BUILD)/%.done: $(SOURCES) pnr/config.mk pnr/constraint.sdc
	@mkdir -p $(PNR_BUILD)
	@echo "pnr: $*, small build"
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile $(PNR_FLOW_ARGS) finish 2>&1 | tee $(PNR_BUILD)/$*.log
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile $(PNR_FLOW_ARGS) run RUN_SCRIPT=$(CURDIR)/pnr/corners.tcl \
	  RUN_LOG_NAME_STEM=coa_corners 2>&1 | tee -a $(PNR_BUILD)/$*.log
	touch $@

# Time finished layouts again at both corners with the current SDC, after a change of the
# constraints alone
pnr-signoff: $(foreach unit,$(PNR_UNITS),$(PNR_BUILD)/$(unit).signoff)
	python3 pnr_report.py $(PNR_BUILD) $(PNR_UNITS)

$(PNR_BUILD)/%.signoff: FORCE
	@test -f $(PNR_BUILD)/$*.done || { echo "pnr: $* has no finished layout to time"; exit 1; }
	@echo "pnr: $*, timing the layout again with the current SDC"
	$(MAKE) -j1 -f $(FLOW_HOME)/Makefile $(PNR_FLOW_ARGS) run RUN_SCRIPT=$(CURDIR)/pnr/corners.tcl \
	  RUN_LOG_NAME_STEM=coa_corners 2>&1 | tee -a $(PNR_BUILD)/$*.log

clean:
	rm -rf $(BUILD) $(PNR_BUILD)
