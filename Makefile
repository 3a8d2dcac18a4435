# Coari-TOE build and check targets

PYTHON  ?= python3
BUILD   ?= $(if $(COA_BUILD),$(COA_BUILD),build)
RTL_INC := -Irtl
FLOW_HOME ?= /opt/orfs/flow
LIBDIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
BUILDS  := large small
JOBS    ?= $(shell nproc)
SYNTH_JOBS ?= 3

.PHONY: all lint lint-verilator lint-slang lint-format test elab model synth synth-gate pnr pnr-signoff gate gate-toe gate-risk mutants \
        formal clean

all: lint elab test coverage mutants

lint: lint-verilator lint-slang lint-format

# Verilator -Wall on each shipped build of the engine and the risk gate, with every waiver and its
# reason in the source
lint-verilator:
	@for b in $(BUILDS); do \
	  echo "lint: verilator -Wall, $$b build"; \
	  verilator --lint-only -Wall $(RTL_INC) --top-module coa_toe -F rtl/coa_toe_$$b.f dv/models/*.v || exit 1; \
	done
	@for b in $(BUILDS); do \
	  echo "lint: verilator -Wall, risk gate $$b build"; \
	  verilator --lint-only -Wall $(RTL_INC) --top-module coa_risk_gate -F rtl/coa_risk_gate_$$b.f dv/models/*.v || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  echo "lint: slang, $$b build"; \
	  slang --top coa_toe $(RTL_INC) -F rtl/coa_toe_$$b.f dv/models/*.v -Werror --quiet || exit 1; \
	done
	@for b in $(BUILDS); do \
	  echo "lint: slang, risk gate $$b build"; \
	  slang --top coa_risk_gate $(RTL_INC) -F rtl/coa_risk_gate_$$b.f dv/models/*.v -Werror --quiet || exit 1; \
	done

# Verible formatting of every RTL file. Any message fails the check, because
# --verify exits 0 on a syntax error.
lint-format:
	@command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format not found"; exit 1; }
	@echo "lint: verible-verilog-format, rtl/*.v"
	@status=0; for file in rtl/*.v; do \
	  message=$$(verible-verilog-format --indentation_spaces=4 --verify $$file 2>&1 > /dev/null) && [ -z "$$message" ] \
	    || { echo "lint: $${message:-$$file: verible-verilog-format failed}"; status=1; }; \
	done; exit $$status

.PHONY: test-long coverage

# Run every test once, leaving the coverage data of each simulation under $(BUILD)/coverage
test:
	rm -rf $(BUILD)/coverage
	$(PYTHON) -m pytest -q -rA -n $(JOBS) -m "not long" --maxschedchunk 1 --durations=15 dv

# Tests that simulate about a second of idle time, outside CI
test-long:
	$(PYTHON) -m pytest -q -rA -n $(JOBS) -m long --maxschedchunk 1 --durations=15 dv

# Merge the coverage of make test and check figures and cover points
coverage:
	$(PYTHON) dv/coverage/report.py --build-dir $(BUILD)

# Macros behind the RAM wrappers of the engine and the risk gate
ELAB_LIBS := $(LIBDIR)/fakeram7_2048x39.lib $(LIBDIR)/fakeram7_256x32.lib $(LIBDIR)/fakeregfile_128x64.lib

elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elab: yosys, $$b build"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$b.log -p "read_liberty -lib $(ELAB_LIBS); read_slang --top coa_toe $(RTL_INC) -F rtl/coa_toe_$$b.f; tcl syn/elab.tcl" || exit 1; \
	done
	@for b in $(BUILDS); do \
	  echo "elab: yosys, risk gate $$b build"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/risk_gate_$$b.log -p "read_liberty -lib $(ELAB_LIBS); read_slang --top coa_risk_gate $(RTL_INC) -F rtl/coa_risk_gate_$$b.f; tcl syn/elab.tcl coa_risk_gate" || exit 1; \
	done

model:
	$(MAKE) -C dv/murphi

# SymbiYosys proofs at small sizes, one job per proof. An undecided proof or a time-out fails.
FORMAL_PROOFS := coa_session_table coa_fifo coa_tx_arbiter coa_launch coa_ctrl_counters coa_ctrl_counters_bytes coa_rx_fifo coa_timer_wheel \
                 coa_timer_wheel_send coa_risk_track coa_risk_exposure coa_risk_rate
FORMAL_JOBS   ?= 8
SBY_JOBS      ?= 3

formal:
	@mkdir -p $(BUILD)/formal
	@$(MAKE) --no-print-directory -j$(FORMAL_JOBS) -k $(FORMAL_PROOFS:%=formal-%); \
	  status=$$?; \
	  for p in $(FORMAL_PROOFS); do grep -h "DONE" $(BUILD)/formal/$$p.log | sed "s/^/formal: $$p: /"; done; \
	  exit $$status

formal-%:
	@echo "formal: proving $*"
	@mkdir -p $(BUILD)/formal
	@TMPDIR=/tmp sby -f -j $(SBY_JOBS) --prefix $(BUILD)/formal/$* dv/formal/$*.sby > $(BUILD)/formal/$*.log 2>&1 \
	  || { echo "formal: $* failed, see $(BUILD)/formal/$*.log"; grep -h "summary:" $(BUILD)/formal/$*.log; exit 1; }

# Synthesize and time every unit of the large builds of the engine and the risk gate, a few at a
# time on a shared machine
synth:
	$(MAKE) -C syn -j$(SYNTH_JOBS) synth

synth-gate:
	$(MAKE) -C syn -j$(SYNTH_JOBS) synth-gate

pnr:
	$(MAKE) -C syn pnr

pnr-signoff:
	$(MAKE) -C syn pnr-signoff

# Synthesize the small builds and run their netlists in Icarus with the ASAP7 cell models, the risk
# gate's in front of the engine's RTL
GATE_BUILD       := $(abspath $(BUILD))/gate
GATE_PARAMS      := SESSION_WIDTH=2 TEMPLATE_WIDTH=3 RING_WIDTH=12
GATE_RISK_PARAMS := SESSION_WIDTH=2 TEMPLATE_WIDTH=3 INSTRUMENT_WIDTH=4

gate: gate-toe gate-risk

gate-toe:
	$(MAKE) -C syn netlist BUILD=$(GATE_BUILD) PARAMS="$(GATE_PARAMS)"
	FLOW_HOME=$(FLOW_HOME) $(PYTHON) dv/gate/run_gate.py $(GATE_BUILD)/coa_toe/netlist.v

gate-risk:
	$(MAKE) -C syn netlist BUILD=$(GATE_BUILD) TOP=coa_risk_gate PARAMS="$(GATE_RISK_PARAMS)"
	FLOW_HOME=$(FLOW_HOME) $(PYTHON) dv/gate/run_gate.py --top coa_risk_gate $(GATE_BUILD)/coa_risk_gate/netlist.v

mutants:
	$(PYTHON) dv/mutants/run_mutants.py

clean:
	rm -rf $(BUILD)
