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

export SIM_RUN SIM_RUN_ONCE SIM_RANDOM_START VERILATOR

.PHONY: all lint lint-verilator lint-slang budgets test test-vlt soak elab regs model \
        coverage coverage-report formal formal-m49 mutants synth synth-unit pnr gate-test gate-reset clean

all: lint elab test

# =============================================================================
# Lint
# =============================================================================

LINT_BUILDS  := FULL REDUCED LAYOUT
LINT_RUNS    := $(foreach build,$(LINT_BUILDS),lint-verilator-$(build) lint-slang-$(build)) budgets

# The seven runs are independent, so they go in parallel
LINT_JOBS    := -j7

lint: regs
	$(MAKE) --no-print-directory $(LINT_JOBS) $(LINT_RUNS)
	@echo "lint: PASS"

# Port budgets of the layout constraints on every wire between units of mcc_top
budgets:
	$(PYTHON) syn/check_budgets.py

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
	$(PYTHON) dv/run_tests.py --kinds sim,py,vlt --record-times $(TAIL_OPTION); \
	status=$$?; $(MARK_END) exit $$status

test-vlt:
	$(PYTHON) dv/run_tests.py --kinds vlt

# Every soak row on seeds 1 to 8, outside CI, with a table of the results
soak:
	$(PYTHON) dv/soak_table.py --seeds 1-8

# =============================================================================
# Elaboration by the synthesis tool
# =============================================================================

elab:
	$(ELAB_LINT) --top $(TOP) -f $(RTL_F) $(BUILD_FULL)
	$(ELAB_LINT) --top $(TOP) -f $(RTL_F) $(BUILD_REDUCED)
	@echo "elab: PASS"

# =============================================================================
# Protocol models, coverage, formal and mutants
# =============================================================================

model:
	bash model/run_models.sh

coverage:
	$(PYTHON) dv/coverage.py

coverage-report:
	$(WAIT_END) $(PYTHON) dv/coverage.py --report

formal:
	$(WAIT_TAIL) $(PYTHON) dv/formal/run_formal.py
	@echo "formal: PASS"

# Mutant m49 is proved on its function alone, because the whole burst check
# gave no answer
formal-m49:
	$(PYTHON) dv/formal/gran_mask_proof.py --mutant m49

mutants:
	$(WAIT_END) $(PYTHON) dv/mutants/run_mutants.py
	@echo "mutants: PASS"

# =============================================================================
# Steps that share the test run
# =============================================================================

# Called together with test, as in CI, the goals run in parallel. formal
# waits until the test runner's last rows leave half of the cores idle, and
# coverage-report and mutants wait until the runner has ended. Mutants do not
# share the cores, because an equivalence proof of a mutant ran past its 300 s
# limit on a loaded machine. The test recipe writes both marks whatever the
# runner's result, so that every step keeps its own verdict, and each call
# has marks of its own. The lint runs share the call's job slots.
ifneq ($(filter test,$(MAKECMDGOALS)),)
ifneq ($(filter coverage-report formal mutants,$(MAKECMDGOALS)),)
MARKS       := $(BUILD)/tests/marks/$(shell date +%s%N)
TAIL_OPTION := --tail-mark $(MARKS).tail
MARK_END    := mkdir -p $(dir $(MARKS)) && touch $(MARKS).tail $(MARKS).end;
WAIT_TAIL   := while [ ! -e $(MARKS).tail ]; do sleep 5; done;
WAIT_END    := while [ ! -e $(MARKS).end ]; do sleep 5; done;
MAKEFLAGS   += -j12 --output-sync=target
LINT_JOBS   :=
endif
endif

# =============================================================================
# Synthesis and layout
# =============================================================================

synth:
	$(MAKE) -f tools/synth.mk synth

# One unit alone at full size, the descriptor cache unless UNIT names another
synth-unit:
	$(MAKE) -f tools/synth.mk synth-unit $(if $(UNIT),UNIT=$(UNIT))

pnr:
	$(MAKE) -f tools/synth.mk pnr

# Synthesized layout netlist in the simulator, outside CI
gate-test:
	$(MAKE) -f tools/synth.mk gate-test

gate-reset:
	$(MAKE) -f tools/synth.mk gate-reset

clean:
	rm -rf $(BUILD)
