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

export SIM_RUN SIM_RANDOM_START VERILATOR

.PHONY: all lint lint-verilator lint-slang test test-vlt elab regs model \
        coverage coverage-report formal mutants synth pnr gate-test gate-reset clean

all: lint elab test

# =============================================================================
# Lint
# =============================================================================

LINT_BUILDS  := FULL REDUCED LAYOUT
LINT_RUNS    := $(foreach build,$(LINT_BUILDS),lint-verilator-$(build) lint-slang-$(build))

# The six runs are independent, so they go in parallel
lint: regs
	$(MAKE) --no-print-directory -j6 $(LINT_RUNS)

lint-verilator: $(addprefix lint-verilator-,$(LINT_BUILDS))

lint-slang: $(addprefix lint-slang-,$(LINT_BUILDS))

lint-verilator-%:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(RTL_F) $(BUILD_$*)

lint-slang-%:
	$(SLANG) -q --top $(TOP) -f $(RTL_F) $(BUILD_$*)

regs:
	$(PYTHON) scripts/gen_regs.py --check

# =============================================================================
# Tests
# =============================================================================

# Every suite row in one run. The Verilator rows write the coverage data that
# coverage-report checks, so CI builds each Verilator model once.
test:
	$(PYTHON) dv/run_tests.py --kinds sim,py,vlt

test-vlt:
	$(PYTHON) dv/run_tests.py --kinds vlt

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

coverage-report:
	$(PYTHON) dv/coverage.py --report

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
