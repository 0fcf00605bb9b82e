# Rosella-DCOH build and check targets

include tools/tools.mk

BUILD      := build
RTL_F      := rtl/rdc_top.f
MACROS_F   := rtl/rdc_macros_sim.f
TOP        := rdc_top
VERILATOR  ?= verilator
SLANG      ?= slang
JOBS       ?= $(shell nproc)
CI_JOBS    ?= 4

.PHONY: all ci lint lint-verilator lint-slang elab test test-unit test-top coverage model synth pnr-synth pnr mutants formal clean

all: ci

# The checks of CI share no files, so they run side by side. Coverage
# reads the data of the Verilator runs of the tests, so it follows them.
ci:
	$(MAKE) -j$(CI_JOBS) --no-print-directory lint elab test-unit test-top mutants formal
	$(MAKE) --no-print-directory coverage

# Lint the shipped file list
lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: verilator -Wall on $(RTL_F)"
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(MACROS_F) -f $(RTL_F)

lint-slang:
	@echo "lint: slang on $(RTL_F)"
	$(SLANG) --top $(TOP) -f $(MACROS_F) -f $(RTL_F)

# Synthesis read of the whole design
elab:
	@echo "elab: synthesis lint of $(TOP)"
	$(ELAB_CMD) --ours rtl/macros/fakeram7_256x256.sv --ours rtl/macros/fakeram7_64x256.sv \
	  --ours rtl/macros/fakeregfile_64x64.sv -f $(RTL_F)

# Unit and top-level tests in both simulators
test: test-unit test-top

test-unit:
	dv/unit/run_unit.sh

test-top:
	dv/run_tests.sh all

# Line, branch and cover point coverage of the last unit and top-level runs
coverage:
	dv/coverage/report.py

# Protocol models, outside CI
model:
	model/run_models.sh

# Full-size synthesis and timing at 575 MHz
synth:
	tools/synth.sh

# Synthesis of every unit against the interface budgets, without layout.
# PNR_UNITS picks some units.
pnr-synth:
	tools/pnr.sh --synth $(PNR_UNITS)

# Layout of every unit with its routed equivalence, then the gate-level
# checks of the whole netlist, outside CI. PNR_UNITS picks some units.
pnr:
	@status=0; PNR_EXE=$(PNR_EXE) tools/pnr.sh $(PNR_UNITS) || status=1; \
	  tools/gate_sim.sh || status=1; exit $$status

# Formal proofs at small sizes
formal:
	formal/run_formal.sh

# Planted-fault runs
mutants:
	dv/mutants/run_mutants.sh

clean:
	rm -rf $(BUILD)
