# =============================================================================
# tools.mk : commands of the team's simulator, synthesis and equivalence tools
# =============================================================================

# Simulator: compile and run in one call; the test runner adds --seed. The
# cache keeps compiled work, so rows that differ only in plusargs compile once.
# One thread each, because the runner already runs one test per core.
SIM_RUN       ?= poppy sim --threads 1 --build-threads 1 --cache build/sim_cache

# The same without the cache, for designs that are compiled once: each mutant
# is a design of its own, whose cached work (0.4 to 1.1 GB) would never be
# used again
SIM_RUN_ONCE  ?= poppy sim --threads 1 --build-threads 1

# Random two-state start of the design for rows marked start=random; the
# runner puts the row's seed in place of {seed}
SIM_RANDOM_START ?= --two-state=random:{seed} --two-state-module mcc_top

# Synthesis tool: design-rule reading of the whole design for make elab
ELAB_LINT     ?= gatesyn lint --rules chip --no-latches --portable
ELAB_REPORT   ?= gatesyn counts

# Synthesis and layout
SYNTH         ?= gatesyn
SYNTH_SCRIPT  ?= tools/synth.tcl
PNR_EXE       ?= laypnr

# Equivalence of synthesized and routed netlists against the RTL
EQCHECK       ?= eqcheck

# Versions are recorded in tools/README.rst
TOOL_VERSIONS  = gatesyn --version; laypnr -version; poppy --version; eqcheck --version
