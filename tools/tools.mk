# =============================================================================
# tools.mk : commands of the team's simulator, synthesis and equivalence tools
# =============================================================================

# Simulator: compile and run in one call; the test runner adds --seed
SIM_RUN       ?= poppy sim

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
