# Coari-TOE build and check targets

PYTHON  ?= python3
BUILD   ?= $(if $(COA_BUILD),$(COA_BUILD),build)
RTL_INC := -Irtl
FLOW_HOME ?= /opt/orfs/flow
LIBDIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
BUILDS  := large small
JOBS    ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang test elab model synth pnr mutants clean

all: lint elab test coverage mutants

lint: lint-verilator lint-slang

# Verilator -Wall on each shipped build; waivers sit in the source with a reason
lint-verilator:
	@for b in $(BUILDS); do \
	  echo "lint: verilator -Wall, $$b build"; \
	  verilator --lint-only -Wall $(RTL_INC) --top-module coa_toe -F rtl/coa_toe_$$b.f dv/models/*.v || exit 1; \
	done

lint-slang:
	@for b in $(BUILDS); do \
	  echo "lint: slang, $$b build"; \
	  slang --top coa_toe $(RTL_INC) -F rtl/coa_toe_$$b.f dv/models/*.v -Werror --quiet || exit 1; \
	done

.PHONY: test-long coverage

# One instrumented run: every simulation leaves its coverage data under $(BUILD)/coverage
test:
	rm -rf $(BUILD)/coverage
	$(PYTHON) -m pytest -q -rA -n $(JOBS) -m "not long" --maxschedchunk 1 --durations=15 dv

# Tests that simulate about a second of idle time, outside CI
test-long:
	$(PYTHON) -m pytest -q -rA -n $(JOBS) -m long --maxschedchunk 1 --durations=15 dv

# Merge the coverage of make test and check figures and cover points
coverage:
	$(PYTHON) dv/coverage/report.py --build-dir $(BUILD)

elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do \
	  echo "elab: yosys, $$b build"; \
	  TMPDIR=/tmp yosys -q -l $(BUILD)/elab/$$b.log -p "read_liberty -lib $(LIBDIR)/fakeram7_2048x39.lib $(LIBDIR)/fakeram7_256x32.lib $(LIBDIR)/fakeregfile_128x64.lib; read_slang --top coa_toe $(RTL_INC) -F rtl/coa_toe_$$b.f; tcl syn/elab.tcl" || exit 1; \
	done

model:
	$(MAKE) -C dv/murphi

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

mutants:
	$(PYTHON) dv/mutants/run_mutants.py

clean:
	rm -rf $(BUILD)
