# =============================================================================
# synth.mk : gatesyn, laypnr, eqcheck and poppy steps of make synth and pnr
# =============================================================================

include tools/tools.mk

ROOT      := $(abspath .)
SYN_BUILD ?= $(ROOT)/build/syn
RTL_F     ?= rtl/mcc_rtl.f
TOP       := mcc_top
PYTHON    ?= python3

export TMPDIR := /tmp

# -----------------------------------------------------------------------------
# Builds
# -----------------------------------------------------------------------------

LAYOUT_DESC_ENTRIES ?= 512
LAYOUT_TRACKERS     ?= 32

FULL_PARAMS   := DESC_ENTRIES=2048 TRACKERS=128
LAYOUT_PARAMS := DESC_ENTRIES=$(LAYOUT_DESC_ENTRIES) TRACKERS=$(LAYOUT_TRACKERS)

# Every unit of mcc_top is laid out whole, smallest first
PNR_UNITS ?= mcc_scrubber mcc_regfile mcc_desc_prefetch mcc_host_port mcc_space_mgr \
             mcc_burst_writer mcc_mem_arbiter mcc_tracker_pool mcc_desc_cache

UNIT_PARAMS_mcc_regfile       := ERR_SOURCES=5
UNIT_PARAMS_mcc_host_port     := TRACKERS=$(LAYOUT_TRACKERS)
UNIT_PARAMS_mcc_tracker_pool  := TRACKERS=$(LAYOUT_TRACKERS)
UNIT_PARAMS_mcc_desc_cache    := DESC_ENTRIES=$(LAYOUT_DESC_ENTRIES) TRACKERS=$(LAYOUT_TRACKERS) \
                                 PREFETCH_EN=1
UNIT_PARAMS_mcc_burst_writer  := TRACKERS=$(LAYOUT_TRACKERS)
UNIT_PARAMS_mcc_space_mgr     := TRACKERS=$(LAYOUT_TRACKERS)
UNIT_PARAMS_mcc_mem_arbiter   := ROWHAMMER_EN=1 REQUESTERS=5
UNIT_PARAMS_mcc_scrubber      := TRACKERS=$(LAYOUT_TRACKERS)
UNIT_PARAMS_mcc_desc_prefetch :=

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7_DIR)/lib/NLDM

CELL_GROUPS    := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz
SLOW_CELL_LIBS := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,$(CELL_GROUPS))
FAST_CELL_LIBS := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,$(subst _SS_,_FF_,$(CELL_GROUPS)))
MEMORY_MACROS  := fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 \
                  fakeram7_128x64 fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 \
                  fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
MACRO_LIBS     := $(foreach macro,$(MEMORY_MACROS),$(ASAP7_LIB)/$(macro).lib)
SYN_LEF_FILES  := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                  $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef
CELL_MODELS    := $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) \
                  $(ASAP7_DIR)/verilog/stdcell/empty.v

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------

SYN_THREADS ?= 4

export SYN_TOP             := $(TOP)
export SYN_FILE_LIST        = $(RTL_F)
export SYN_EXTRA_RTL       := $(filter-out $(shell cat $(RTL_F) 2>/dev/null),rtl/mcc_ram_macro_array.sv)
export SYN_SDC             := syn/constraints.sdc
export SYN_CELL_LIBS       := $(SLOW_CELL_LIBS)
export SYN_MACRO_LIBS      := $(MACRO_LIBS)
export SYN_LEFS            := $(SYN_LEF_FILES)
export SYN_DONT_USE        := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
# The wrapper rule: arrays over 4,096 bits go through the RAM wrappers to
# macros, and no register array may pass it
export SYN_MEMORY_MAX_BITS ?= 4096
export SYN_EFFORT          ?= medium
export SYN_THREADS

FULL_DIR   := $(SYN_BUILD)/full
LAYOUT_DIR := $(SYN_BUILD)/layout

.PHONY: synth synth-unit pnr synth-layout layout-units eqcheck gate-reset gate-test ram-map \
        pnr-summary eq-rtl layout-estimate full-estimate budgets assembled-timing FORCE

# Steps leave their files for the summary and for reruns of single units
.SECONDARY:

# The full build is synthesized with a setup margin of FULL_CLOCK_MARGIN ps,
# so that its adders and selects near the clock are built with room to spare
FULL_CLOCK_MARGIN ?= 50

synth:
	rm -rf $(FULL_DIR)
	mkdir -p $(SYN_BUILD)
	SYN_OUT=$(FULL_DIR) SYN_PARAMS="$(FULL_PARAMS)" SYN_KEEP_UNITS="" SYN_CLOCK_MARGIN=$(FULL_CLOCK_MARGIN) \
	  $(SYNTH) $(SYNTH_SCRIPT) > $(SYN_BUILD)/full.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/full.log; exit 1; }
	grep -h "FLOW-040\|FLOW-046" $(SYN_BUILD)/full.log
	cat $(FULL_DIR)/results.txt
	grep "^Path from" $(FULL_DIR)/estimate.txt
	@$(MAKE) -f tools/synth.mk --no-print-directory full-estimate

# Full-size estimate against the clock: FLOW-040 of full.log counts the
# synthesis margin as uncertainty, so the slack against the clock is its
# figure plus FULL_CLOCK_MARGIN. A negative slack against the clock fails, and
# so does a log without the line or with a line that does not give the slack.
FULL_ESTIMATE := $(SYN_BUILD)/full_estimate.txt

full-estimate:
	@line=$$(grep -h "\[FLOW-040\]" $(SYN_BUILD)/full.log 2>/dev/null | head -1); \
	  met=$$(echo "$$line" | sed -n 's/.*the clock of [0-9.]* ps is met with \([0-9.][0-9.]*\) ps to spare.*/\1/p'); \
	  missed=$$(echo "$$line" | sed -n 's/.*the clock of [0-9.]* ps is missed by \([0-9.][0-9.]*\) ps.*/\1/p'); \
	  if [ -n "$$met" ]; then beyond="$$met"; \
	  elif [ -n "$$missed" ]; then beyond="-$$missed"; \
	  else beyond=""; fi; \
	  if [ -n "$$beyond" ]; then \
	    clock=$$(awk -v b="$$beyond" -v m=$(FULL_CLOCK_MARGIN) 'BEGIN {print b + m}'); \
	    verdict=$$(awk -v c="$$clock" 'BEGIN {print (c >= 0) ? "PASS" : "FAIL"}'); \
	    result="slack $$clock ps against the clock ($$beyond ps beyond the synthesis margin of $(FULL_CLOCK_MARGIN) ps) $$verdict"; \
	  elif [ -n "$$line" ]; then result="FAIL (FLOW-040 line not understood)"; \
	  else result="FAIL (no FLOW-040 line in $(SYN_BUILD)/full.log)"; fi; \
	  echo "full-size estimate $$result" | tee $(FULL_ESTIMATE); \
	  case "$$result" in *PASS) ;; *) exit 1;; esac

# One unit alone at full size, for its own timing. Its parameters default to
# those of the full build that it has: both for the descriptor cache, TRACKERS
# for the units that have it, and none for the others, which take their own
# defaults.
UNIT        ?= mcc_desc_cache
UNIT_FULL_PARAMS_mcc_desc_cache   := $(FULL_PARAMS)
UNIT_FULL_PARAMS_mcc_tracker_pool := TRACKERS=128
UNIT_FULL_PARAMS_mcc_host_port    := TRACKERS=128
UNIT_FULL_PARAMS_mcc_burst_writer := TRACKERS=128
UNIT_FULL_PARAMS_mcc_space_mgr    := TRACKERS=128
UNIT_FULL_PARAMS_mcc_scrubber     := TRACKERS=128
UNIT_PARAMS ?= $(UNIT_FULL_PARAMS_$(UNIT))
UNIT_DIR    := $(SYN_BUILD)/unit_$(UNIT)

synth-unit:
	rm -rf $(UNIT_DIR)
	mkdir -p $(SYN_BUILD)
	SYN_TOP=$(UNIT) SYN_OUT=$(UNIT_DIR) SYN_PARAMS="$(UNIT_PARAMS)" SYN_KEEP_UNITS="" \
	  $(SYNTH) $(SYNTH_SCRIPT) > $(SYN_BUILD)/unit_$(UNIT).log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/unit_$(UNIT).log; exit 1; }
	grep -h "FLOW-040\|FLOW-046" $(SYN_BUILD)/unit_$(UNIT).log
	cat $(UNIT_DIR)/results.txt
	grep "^Path from" $(UNIT_DIR)/estimate.txt

# The layout build keeps the units apart, with the ports of their text; pnr
# always builds it anew, and the unit steps take the netlist as it stands
# The sources are copied first, so that each unit is proved against the text
# it was built from while the RTL moves on
SNAPSHOT   := $(LAYOUT_DIR)/src
SNAPSHOT_F := $(SNAPSHOT)/files.f
SNAPSHOT_EXTRA := $(addprefix $(SNAPSHOT)/,$(SYN_EXTRA_RTL))

synth-layout:
	rm -rf $(LAYOUT_DIR)
	mkdir -p $(SYN_BUILD) $(SNAPSHOT)
	tar -cf - $(RTL_F) $$(grep -v '^[+-]' $(RTL_F)) $(SYN_EXTRA_RTL) | tar -xf - -C $(SNAPSHOT)
	sed -e '/^[+-]/!s|^\([^ /]\)|$(SNAPSHOT)/\1|' $(RTL_F) > $(SNAPSHOT_F)
	SYN_OUT=$(LAYOUT_DIR) SYN_PARAMS="$(LAYOUT_PARAMS)" \
	  SYN_KEEP_UNITS="$(PNR_UNITS)" \
	  SYN_FILE_LIST=$(SNAPSHOT_F) SYN_EXTRA_RTL="$(SNAPSHOT_EXTRA)" \
	  $(SYNTH) $(SYNTH_SCRIPT) > $(SYN_BUILD)/layout.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/layout.log; exit 1; }
	grep -h "FLOW-040" $(SYN_BUILD)/layout.log

$(LAYOUT_DIR)/$(TOP).v:
	$(MAKE) -f tools/synth.mk synth-layout

# Whole-design estimate of the layout build (FLOW-040 of layout.log): the
# units timed together across their ports, with the wires of the estimate.
# On its own, a missed clock fails, and so does a log without the line or with
# a line that does not give the slack; pnr prints it without failing on it.
LAYOUT_ESTIMATE := $(SYN_BUILD)/layout_estimate.txt

layout-estimate:
	@line=$$(grep -h "\[FLOW-040\]" $(SYN_BUILD)/layout.log 2>/dev/null | head -1); \
	  met=$$(echo "$$line" | sed -n 's/.*the clock of [0-9.]* ps is met with \([0-9.][0-9.]*\) ps to spare.*/\1/p'); \
	  missed=$$(echo "$$line" | sed -n 's/.*the clock of [0-9.]* ps is missed by \([0-9.][0-9.]*\) ps.*/\1/p'); \
	  if [ -n "$$met" ]; then result="slack $$met ps PASS"; \
	  elif [ -n "$$missed" ]; then result="slack -$$missed ps FAIL"; \
	  elif [ -n "$$line" ]; then result="FAIL (FLOW-040 line not understood)"; \
	  else result="FAIL (no FLOW-040 line in $(SYN_BUILD)/layout.log)"; fi; \
	  echo "whole-design estimate of the layout build $$result" | tee $(LAYOUT_ESTIMATE); \
	  case "$$result" in *PASS) ;; *) exit 1;; esac

# Port budgets of the wires between the units, on the sources of the layout build
BUDGETS := $(SYN_BUILD)/budgets.txt

budgets:
	@$(PYTHON) syn/check_budgets.py --files $(SNAPSHOT_F) > $(BUDGETS) 2>&1; \
	  status=$$?; tail -3 $(BUDGETS); test $$status -eq 0

# -----------------------------------------------------------------------------
# Layout, unit by unit
# -----------------------------------------------------------------------------

PNR_DIR  := $(SYN_BUILD)/pnr

# Schedule: PNR_LANES units at once, each through layout, check and proof in
# turn, longest first by the last run's layout and proof times. The units of
# PNR_WIDE_UNITS take PNR_JOBS threads in the router and the proof, the others
# PNR_UNIT_JOBS, so the defaults keep to 8 threads (4 + 2 + 2).
PNR_JOBS       ?= 4
PNR_UNIT_JOBS  ?= 2
PNR_LANES      ?= 3
PNR_WIDE_UNITS ?= mcc_desc_cache
PNR_ORDER      ?= mcc_desc_cache mcc_tracker_pool mcc_mem_arbiter mcc_space_mgr mcc_host_port \
                  mcc_burst_writer mcc_desc_prefetch mcc_regfile mcc_scrubber

ifneq ($(sort $(PNR_ORDER)),$(sort $(PNR_UNITS)))
$(error PNR_ORDER and PNR_UNITS name different units)
endif

unit_threads = $(if $(filter $(1),$(PNR_WIDE_UNITS)),$(PNR_JOBS),$(PNR_UNIT_JOBS))

unit_dir     = $(PNR_DIR)/$(1)
unit_results = $(PNR_DIR)/$(1)/results/asap7/mcc/$(1)
unit_reports = $(PNR_DIR)/$(1)/reports/asap7/mcc/$(1)
unit_logs    = $(PNR_DIR)/$(1)/logs/asap7/mcc/$(1)

# One module of the hierarchical netlist
$(PNR_DIR)/%/netlist.v: $(LAYOUT_DIR)/$(TOP).v
	mkdir -p $(dir $@)
	awk '/^module $*[ (]/ {keep = 1} keep {print} keep && /^endmodule/ {keep = 0}' $< > $@
	test -s $@ || { echo "$*: module missing from the layout netlist"; exit 1; }

# Cells, flip-flops and RAM macros of the synthesized unit
$(PNR_DIR)/%/cells.txt: $(PNR_DIR)/%/netlist.v
	awk '/^ *[A-Za-z0-9_]+ +[^ ]+ *\(/ && $$1 != "module" {cells++; \
	       if ($$1 ~ /^(DFF|SDF|ASYNC_DFF)/) flops++; if ($$1 ~ /^fake/) macros++} \
	     END {print cells + 0, flops + 0, macros + 0}' $< > $@

# Stock flow with the router as its OpenROAD; a flow that runs past
# PNR_TIMEOUT seconds fails
PNR_TIMEOUT ?= 5400

$(PNR_DIR)/%/layout.done: $(PNR_DIR)/%/netlist.v $(PNR_DIR)/%/cells.txt syn/config.mk \
                          syn/constraints.sdc syn/reset_timing.tcl syn/hold_repair.tcl \
                          syn/signoff_report.tcl syn/macro_place.tcl
	rm -rf $(call unit_results,$*) $(call unit_reports,$*) $(call unit_logs,$*)
	cd $(call unit_dir,$*) && start=$$(date +%s) && MAKEFLAGS= timeout $(PNR_TIMEOUT) \
	  $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/syn/config.mk DESIGN_NAME=$* FLOW_VARIANT=$* \
	  WORK_HOME=$(call unit_dir,$*) SYNTH_NETLIST_FILES=$(call unit_dir,$*)/netlist.v \
	  OPENROAD_EXE=$$(command -v $(PNR_EXE)) NUM_CORES=$(call unit_threads,$*) finish \
	  > $(call unit_dir,$*)/flow.log 2>&1 \
	  || { tail -30 $(call unit_dir,$*)/flow.log; echo "$*: layout failed or ran past $(PNR_TIMEOUT) s"; exit 1; }; \
	  echo "$$(( $$(date +%s) - start ))" > $(call unit_dir,$*)/seconds.txt
	touch $@

$(PNR_DIR)/%/check.done: $(PNR_DIR)/%/layout.done syn/check_reports.py
	$(PYTHON) syn/check_reports.py --reports $(call unit_reports,$*) \
	  --corners WC BC > $(PNR_DIR)/$*/check.txt; \
	  status=$$?; cat $(PNR_DIR)/$*/check.txt; test $$status -eq 0
	touch $@

# -----------------------------------------------------------------------------
# The routed units timed together
# -----------------------------------------------------------------------------

# mcc_top of the layout build with each unit's routed netlist and wires, one
# run of the router's timer per corner, both corners at once. It needs every
# unit's layout, and lays out none: a unit without one fails the step.
ASSEMBLED_DIR     := $(SYN_BUILD)/assembled
ASSEMBLED_CORNERS := WC BC
ASSEMBLED_LIBS_WC := $(SLOW_CELL_LIBS) $(MACRO_LIBS)
ASSEMBLED_LIBS_BC := $(FAST_CELL_LIBS) $(MACRO_LIBS)
ASSEMBLED_REPORTS := $(foreach corner,$(ASSEMBLED_CORNERS),$(ASSEMBLED_DIR)/assembled_$(corner).rpt)
ASSEMBLED_THREADS ?= $(PNR_UNIT_JOBS)
ASSEMBLED_TIMEOUT ?= 1800

$(ASSEMBLED_DIR)/$(TOP).v: $(LAYOUT_DIR)/$(TOP).v
	mkdir -p $(dir $@)
	awk '/^module $(TOP)[ (]/ {keep = 1} keep {print} keep && /^endmodule/ {keep = 0}' $< > $@
	test -s $@ || { echo "$(TOP): module missing from the layout netlist"; exit 1; }

$(ASSEMBLED_REPORTS): $(ASSEMBLED_DIR)/assembled_%.rpt: $(ASSEMBLED_DIR)/$(TOP).v \
                      syn/assembled_timing.tcl syn/constraints.sdc syn/reset_timing.tcl FORCE
	rm -f $@
	missing=$$(for unit in $(PNR_UNITS); do test -f $(PNR_DIR)/$$unit/layout.done || echo $$unit; done); \
	  test -z "$$missing" || { echo "assembled timing $*: no layout of" $$missing; exit 1; }
	cd $(ASSEMBLED_DIR) && start=$$(date +%s) && \
	  ASSEMBLED_CORNER=$* ASSEMBLED_LIBS="$(ASSEMBLED_LIBS_$*)" ASSEMBLED_TOP=$(ASSEMBLED_DIR)/$(TOP).v \
	  ASSEMBLED_UNITS="$(PNR_UNITS)" ASSEMBLED_PNR=$(PNR_DIR) ASSEMBLED_OUT=$(ASSEMBLED_DIR) \
	  timeout $(ASSEMBLED_TIMEOUT) $(PNR_EXE) -threads $(ASSEMBLED_THREADS) -no_splash -exit \
	  $(ROOT)/syn/assembled_timing.tcl > $(ASSEMBLED_DIR)/assembled_$*.log 2>&1 \
	  || { tail -20 $(ASSEMBLED_DIR)/assembled_$*.log; rm -f $@; \
	       echo "assembled timing $*: failed or ran past $(ASSEMBLED_TIMEOUT) s"; exit 1; }; \
	  echo "$$(( $$(date +%s) - start ))" > $(ASSEMBLED_DIR)/seconds_$*.txt
	grep -h "^assembled timing" $(ASSEMBLED_DIR)/assembled_$*.log

FORCE:

# Both corners run even if one fails; the check then fails on the missing report
assembled-timing:
	mkdir -p $(ASSEMBLED_DIR)
	rm -f $(ASSEMBLED_DIR)/check.txt
	-$(MAKE) -f tools/synth.mk -k -j $(words $(ASSEMBLED_CORNERS)) $(ASSEMBLED_REPORTS)
	@$(PYTHON) syn/check_assembled.py --reports $(ASSEMBLED_DIR) --corners $(ASSEMBLED_CORNERS) \
	  --units $(PNR_UNITS) > $(ASSEMBLED_DIR)/check.txt; \
	  status=$$?; cat $(ASSEMBLED_DIR)/check.txt; test $$status -eq 0

# -----------------------------------------------------------------------------
# Equivalence of each routed unit against its RTL
# -----------------------------------------------------------------------------

EQ_DIR       := $(SYN_BUILD)/eq
EQ_TEMPLATE  := tools/eqcheck/routed_unit.yaml
EQ_CELL_LIBS := $(SLOW_CELL_LIBS) $(MACRO_LIBS)

# The proof needs the routed netlist only, so it runs also when the unit's
# timing check fails
$(EQ_DIR)/%/eq.done: $(PNR_DIR)/%/layout.done $(EQ_TEMPLATE)
	rm -rf $(EQ_DIR)/$*
	mkdir -p $(EQ_DIR)/$*/in
	$(SYNTH) ref --top $* -D MCC_RAM_MACROS=1 $(addprefix -G ,$(UNIT_PARAMS_$*)) \
	  $(addprefix --lib ,$(EQ_CELL_LIBS)) -o $(EQ_DIR)/$*/in/ref.v \
	  --findings $(EQ_DIR)/$*/ref.found -f $(SNAPSHOT_F) $(SNAPSHOT_EXTRA) \
	  > $(EQ_DIR)/$*/ref.log 2>&1 \
	  || { tail -20 $(EQ_DIR)/$*/ref.log; exit 1; }
	test -f $(EQ_DIR)/$*/in/ref.v.boxes || touch $(EQ_DIR)/$*/in/ref.v.boxes
	cp $(call unit_results,$*)/6_final.v $(EQ_DIR)/$*/in/routed.v
	sed -e 's|@TOP@|$*|g' -e 's|@THREADS@|$(call unit_threads,$*)|' -e 's|@LIBS@|$(subst $(space),$(comma) ,$(strip $(EQ_CELL_LIBS)))|g' \
	  -e "s|@CLOCKS@|$$(grep -q '^ *input i_clk;' $(PNR_DIR)/$*/netlist.v && echo "'i_clk'")|" \
	  $(EQ_TEMPLATE) > $(EQ_DIR)/$*/job.yaml
	cd $(EQ_DIR)/$* && $(EQCHECK) --config job.yaml > eq.log 2>&1; \
	  status=$$?; tail -5 $(EQ_DIR)/$*/eq.log; \
	  echo "$*: $(EQCHECK) exit $$status"; test $$status -eq 0
	touch $@

# Slacks, unrouted nets and DRC count from check_reports.py, a dash where absent
SUMMARY_AWK = BEGIN {ws = wh = bs = bh = un = drc = "-"} \
              /^corner WC / {ws = $$5; wh = $$9} /^corner BC / {bs = $$5; bh = $$9} \
              /^signal nets/ {un = $$5} /^router DRC violations/ {drc = $$4} \
              END {print ws, wh, bs, bh, un, drc}

comma := ,
space := $(empty) $(empty)

# -----------------------------------------------------------------------------
# Synthesized netlist from X through reset
# -----------------------------------------------------------------------------

GATE_DIR := $(SYN_BUILD)/gate

$(GATE_DIR)/reset.done: $(LAYOUT_DIR)/$(TOP).v dv/gate/tb_gate_reset.sv
	mkdir -p $(GATE_DIR)
	cd $(GATE_DIR) && $(SIM_RUN) --top tb_gate_reset --seed 1 -nospecify \
	  $(SNAPSHOT)/rtl/mcc_pkg.sv $(CELL_MODELS) $(wildcard $(ROOT)/rtl/macros/*.sv) \
	  $(LAYOUT_DIR)/$(TOP).v $(ROOT)/dv/gate/tb_gate_reset.sv > reset.log 2>&1; \
	  status=$$?; tail -5 reset.log; test $$status -eq 0
	touch $@

gate-reset: $(GATE_DIR)/reset.done

# One top-level test on the synthesized netlist, under the top-level testbench
GATE_TEST    ?= gate_units
GATE_NETLIST := $(GATE_DIR)/$(TOP)_netlist.v
GATE_TB      := dv/tb/mcc_tb_pkg.sv dv/tb/mcc_host_axi.sv dv/tb/mcc_lite_bfm.sv \
                dv/tb/mcc_port_check.sv \
                dv/tb/mcc_ddr5_model.sv dv/tb/tb_top.sv
GATE_DEFINES := MCC_TRACKERS=$(LAYOUT_TRACKERS) MCC_DESC_ENTRIES=$(LAYOUT_DESC_ENTRIES) \
                MCC_NETLIST_TRACKERS=$(LAYOUT_TRACKERS) \
                MCC_NETLIST_DESC_ENTRIES=$(LAYOUT_DESC_ENTRIES)

$(GATE_NETLIST): $(LAYOUT_DIR)/$(TOP).v
	mkdir -p $(GATE_DIR)
	sed -e 's/^module $(TOP)\([ (]\)/module $(TOP)_netlist\1/' $< > $@
	grep -q '^module $(TOP)_netlist[ (]' $@

$(GATE_DIR)/test.done: $(GATE_NETLIST) dv/gate/mcc_top_gate.sv $(GATE_TB) dv/tb/mcc_tb_util.svh \
                      dv/tb/mcc_tests_basic.svh dv/tb/mcc_tests_gate.svh
	rm -rf $(GATE_DIR)/$(GATE_TEST)
	$(SIM_RUN) --top tb_top --seed 1 -nospecify $(addprefix +define+,$(GATE_DEFINES)) \
	  +incdir+dv/tb $(SNAPSHOT)/rtl/mcc_pkg.sv $(SNAPSHOT)/rtl/mcc_reg_pkg.sv \
	  $(CELL_MODELS) $(wildcard rtl/macros/*.sv) $(GATE_NETLIST) dv/gate/mcc_top_gate.sv \
	  $(GATE_TB) +test=$(GATE_TEST) +outdir=$(GATE_DIR)/$(GATE_TEST) \
	  > $(GATE_DIR)/test.log 2>&1; \
	  status=$$?; tail -5 $(GATE_DIR)/test.log; \
	  test $$status -eq 0 && grep -qx 'TEST PASSED' $(GATE_DIR)/test.log \
	  && ! grep -q 'TEST FAILED' $(GATE_DIR)/test.log
	touch $@

gate-test: $(GATE_DIR)/test.done

# RAM wrappers on macro models against a reference array
$(GATE_DIR)/ram_map.done: rtl/mcc_ram_1rw.sv rtl/mcc_ram_1r1w.sv rtl/mcc_ram_1rw_lanes.sv rtl/mcc_ram_1r1w_lanes.sv \
                          rtl/mcc_ram_macro_array.sv \
                          dv/gate/ram_map_check.sv dv/gate/tb_ram_map.sv
	mkdir -p $(GATE_DIR)
	$(SIM_RUN) --top tb_ram_map --seed 1 +define+MCC_RAM_MACROS $(wildcard rtl/macros/*.sv) \
	  $^ > $(GATE_DIR)/ram_map.log 2>&1; \
	  status=$$?; tail -3 $(GATE_DIR)/ram_map.log; test $$status -eq 0
	touch $@

ram-map: $(GATE_DIR)/ram_map.done

# -----------------------------------------------------------------------------
# Whole layout flow
# -----------------------------------------------------------------------------

layout-units: $(foreach unit,$(PNR_UNITS),$(PNR_DIR)/$(unit)/check.done)
eqcheck: $(foreach unit,$(PNR_UNITS),$(EQ_DIR)/$(unit)/eq.done)

# Each lane takes the next step off the list when its last one ends, so a
# failed unit stops only itself; the gate-level checks take one thread each
PNR_STEPS = $(foreach unit,$(PNR_ORDER),unit-$(unit)) gate-test gate-reset ram-map

# One unit through layout, check and proof in one lane; a failed check
# still lets the proof run, and fails the step
unit-%:
	status=0; $(MAKE) -f tools/synth.mk $(PNR_DIR)/$*/check.done || status=1; \
	  $(MAKE) -f tools/synth.mk $(EQ_DIR)/$*/eq.done || status=1; exit $$status

# The routed units timed together and the port budgets are checked once every
# unit has run, and a failure of either fails pnr. The whole-design estimate
# of the layout build is printed beside them as a figure: it times the units
# with the estimate's longer wires and less repair than their layouts, and it
# moved by about 100 ps between builds of nearly the same RTL.
pnr:
	start=$$(date +%s); \
	  rm -f $(LAYOUT_ESTIMATE) $(BUDGETS) $(ASSEMBLED_DIR)/check.txt $(ASSEMBLED_REPORTS); \
	  $(MAKE) -f tools/synth.mk synth-layout && \
	  printf '%s\n' $(PNR_STEPS) | xargs -P $(PNR_LANES) -I{} $(MAKE) -f tools/synth.mk {}; \
	  status=$$?; \
	  $(MAKE) -f tools/synth.mk assembled-timing || status=1; \
	  $(MAKE) -f tools/synth.mk layout-estimate || true; \
	  $(MAKE) -f tools/synth.mk budgets || status=1; \
	  $(MAKE) -f tools/synth.mk pnr-summary; \
	  echo "pnr: $$(( $$(date +%s) - start )) s, $(PNR_LANES) lanes, $(PNR_JOBS) threads for" \
	    "$(PNR_WIDE_UNITS), $(PNR_UNIT_JOBS) for the other units"; \
	  exit $$status

# Verdict, seconds and registers on each side from the proof's JSON report
PROOF_PY = import json, sys; r = json.load(open(sys.argv[1])); \
           print(r["verdict"], round(r["resources"]["wall_s"]), "/".join(map(str, r["counted"]["stores"])))

pnr-summary:
	@printf '%-18s %7s %6s %6s %9s %9s %9s %9s %8s %4s %6s %-12s %6s %11s %s\n' unit cells flops \
	  macros "WC setup" "WC hold" "BC setup" "BC hold" unrouted DRC "pnr s" proof "eq s" \
	  "eq regs" result
	@for unit in $(PNR_UNITS); do \
	  check=$(PNR_DIR)/$$unit/check.txt; \
	  figures=$$(awk '$(SUMMARY_AWK)' $$check 2>/dev/null || echo "- - - - - -"); \
	  counts=$$(cat $(PNR_DIR)/$$unit/cells.txt 2>/dev/null || echo "- - -"); \
	  seconds=$$(cat $(PNR_DIR)/$$unit/seconds.txt 2>/dev/null || echo -); \
	  proof=$$($(PYTHON) -c '$(PROOF_PY)' $(EQ_DIR)/$$unit/report.json 2>/dev/null || echo "none - -"); \
	  result=$$(test -f $(PNR_DIR)/$$unit/check.done && test -f $(EQ_DIR)/$$unit/eq.done \
	            && echo PASS || echo FAIL); \
	  printf '%-18s %7s %6s %6s %9s %9s %9s %9s %8s %4s %6s %-12s %6s %11s %s\n' $$unit $$counts \
	    $$figures $$seconds $$proof $$result; \
	done
	@printf 'RAM macro mapping %s\n' "$$(test -f $(GATE_DIR)/ram_map.done && echo ok || echo FAIL)"
	@printf 'gate-level reset from X %s\n' "$$(test -f $(GATE_DIR)/reset.done && echo ok || echo FAIL)"
	@printf 'gate-level test $(GATE_TEST) %s\n' "$$(test -f $(GATE_DIR)/test.done && echo ok || echo FAIL)"
	@printf 'routed units timed together %s\n' \
	  "$$(grep -h '^assembled' $(ASSEMBLED_DIR)/check.txt 2>/dev/null | awk '{printf "%s setup %s ps hold %s ps, ", $$2, $$5, $$9}')$$(tail -1 $(ASSEMBLED_DIR)/check.txt 2>/dev/null | grep -x PASS || echo FAIL)"
	@cat $(LAYOUT_ESTIMATE) 2>/dev/null || echo "whole-design estimate of the layout build FAIL (not run)"
	@printf 'port budgets of the wires between units %s\n' \
	  "$$(tail -1 $(BUDGETS) 2>/dev/null | grep -x PASS || echo FAIL)"

# -----------------------------------------------------------------------------
# One unit's RTL against the same unit at an earlier revision
# -----------------------------------------------------------------------------

# For a change meant to keep behaviour, such as a split into modules: the
# earlier revision's RTL is the golden reference, and the current RTL,
# synthesized flat, the candidate. Parameters keep the body RAMs small, so no
# macro is needed. The candidate builds its RAMs from registers up to
# EQ_RTL_MEM_BITS, above the wrapper rule's limit, which make synth checks:
# the tracker pool's write line buffers hold 9,216 bits at TRACKERS=16, and
# the descriptor cache's write buffer 8,192 bits at every size.
EQ_RTL_UNIT   ?= mcc_tp_burst_check
EQ_RTL_BASE   ?= HEAD~1
EQ_RTL_PARAMS ?= TRACKERS=16
EQ_RTL_MEM_BITS ?= 16384
# A reset input, such as i_rst_n, held low at the start of both designs
EQ_RTL_RESET  ?=
EQ_RTL_DIR    := $(SYN_BUILD)/eq_rtl/$(EQ_RTL_UNIT)
EQ_RTL_LIBS   := $(SLOW_CELL_LIBS)

eq-rtl:
	rm -rf $(EQ_RTL_DIR)
	mkdir -p $(EQ_RTL_DIR)/in $(EQ_RTL_DIR)/base
	git archive $(EQ_RTL_BASE) rtl | tar -xf - -C $(EQ_RTL_DIR)/base
	cd $(EQ_RTL_DIR)/base && $(SYNTH) ref --top $(EQ_RTL_UNIT) $(addprefix -G ,$(EQ_RTL_PARAMS)) \
	  $(addprefix --lib ,$(EQ_RTL_LIBS)) -o $(EQ_RTL_DIR)/in/golden.v \
	  --findings $(EQ_RTL_DIR)/golden.found -f $(RTL_F) > $(EQ_RTL_DIR)/golden.log 2>&1 \
	  || { tail -20 $(EQ_RTL_DIR)/golden.log; exit 1; }
	test -f $(EQ_RTL_DIR)/in/golden.v.boxes || touch $(EQ_RTL_DIR)/in/golden.v.boxes
	$(SYNTH) --top $(EQ_RTL_UNIT) $(addprefix -G ,$(EQ_RTL_PARAMS)) $(addprefix --lib ,$(EQ_RTL_LIBS)) \
	  --threads 2 --same-polarity --mem-max-bits $(EQ_RTL_MEM_BITS) \
	  $(addprefix --dont-use ,$(SYN_DONT_USE)) -o $(EQ_RTL_DIR)/in/candidate.v -f $(RTL_F) > $(EQ_RTL_DIR)/candidate.log 2>&1 \
	  || { tail -20 $(EQ_RTL_DIR)/candidate.log; exit 1; }
	grep -h "FLOW-040" $(EQ_RTL_DIR)/candidate.log
	sed -e 's|@TOP@|$(EQ_RTL_UNIT)|g' -e 's|@LIBS@|$(subst $(space),$(comma) ,$(strip $(EQ_RTL_LIBS)))|g' \
	  tools/eqcheck/rtl_unit.yaml > $(EQ_RTL_DIR)/job.yaml
	$(if $(EQ_RTL_RESET),printf 'reset: {%s: 0}\nreset_cycles: 1\n' $(EQ_RTL_RESET) >> $(EQ_RTL_DIR)/job.yaml)
	cd $(EQ_RTL_DIR) && $(EQCHECK) --config job.yaml > eq.log 2>&1; \
	  status=$$?; tail -2 $(EQ_RTL_DIR)/eq.log; \
	  echo "$(EQ_RTL_UNIT) against $(EQ_RTL_BASE): $(EQCHECK) exit $$status"; test $$status -eq 0
