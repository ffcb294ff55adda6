# =============================================================================
# Makefile : lint, test, elaboration, models, coverage, formal and layout
# =============================================================================

include tools/tools.mk

PYTHON      ?= python3
VERILATOR   ?= verilator
SLANG       ?= slang
SBY         ?= sby
RTL_F       := rtl/mcc_rtl.f
TOP         := mcc_top
BUILD       := build

# Shipped builds: full, and with the prefetcher, row-hammer tracker and
# scrubber left out
BUILD_FULL    :=
BUILD_REDUCED := -GPREFETCH_EN=0 -GROWHAMMER_EN=0 -GSCRUB_EN=0
BUILD_LAYOUT  := -GDESC_ENTRIES=512 -GTRACKERS=32

export SIM_RUN VERILATOR

.PHONY: all lint lint-verilator lint-slang test test-vlt elab regs model \
        coverage formal mutants synth pnr gate-test gate-reset clean

all: lint elab test

# =============================================================================
# Lint
# =============================================================================

lint: regs lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_F) $(BUILD_FULL)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_F) $(BUILD_REDUCED)
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_F) $(BUILD_LAYOUT)

lint-slang:
	$(SLANG) -q --top $(TOP) -f $(RTL_F) $(BUILD_FULL)
	$(SLANG) -q --top $(TOP) -f $(RTL_F) $(BUILD_REDUCED)
	$(SLANG) -q --top $(TOP) -f $(RTL_F) $(BUILD_LAYOUT)

regs:
	$(PYTHON) scripts/gen_regs.py --check

# =============================================================================
# Tests
# =============================================================================

test:
	$(PYTHON) dv/run_tests.py --kinds sim,py
	$(PYTHON) dv/run_tests.py --kinds vlt --only '^verif_' --timeout 3000

test-vlt:
	$(PYTHON) dv/run_tests.py --kinds vlt --timeout 3000

# =============================================================================
# Elaboration by the synthesis tool
# =============================================================================

elab:
	$(ELAB_LINT) --top $(TOP) -f $(RTL_F) $(BUILD_FULL)
	$(ELAB_LINT) --top $(TOP) -f $(RTL_F) $(BUILD_REDUCED)

# =============================================================================
# Protocol models, coverage, formal and mutants
# =============================================================================

model:
	bash model/run_models.sh

coverage:
	$(PYTHON) dv/coverage.py

formal:
	$(PYTHON) dv/formal/run_formal.py

mutants:
	$(PYTHON) dv/mutants/run_mutants.py

# =============================================================================
# Synthesis and layout
# =============================================================================

synth:
	$(MAKE) -f tools/synth.mk synth

pnr:
	$(MAKE) -f tools/synth.mk pnr

# Synthesized layout netlist in the simulator, outside CI
gate-test:
	$(MAKE) -f tools/synth.mk gate-test

gate-reset:
	$(MAKE) -f tools/synth.mk gate-reset

clean:
	rm -rf $(BUILD)
