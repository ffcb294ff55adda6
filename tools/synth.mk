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

# Units laid out whole, and units above the cell limit that are laid out as
# their sub-units and their own logic (the glue)
PNR_WHOLE ?= mcc_regfile mcc_host_port mcc_burst_writer mcc_space_mgr mcc_scrubber \
             mcc_desc_prefetch
PNR_SPLIT ?= mcc_desc_cache mcc_mem_arbiter mcc_tracker_pool
PNR_MAX_CELLS ?= 40000

SUBUNITS_mcc_desc_cache   := mcc_dc_place mcc_dc_mshr mcc_dc_wbuf mcc_dc_wbq mcc_dc_probe \
                             mcc_dc_outq mcc_dc_mark mcc_dc_flush mcc_dc_state mcc_dc_select
SUBUNITS_mcc_mem_arbiter  := mcc_addr_map mcc_ma_select mcc_ma_idpool mcc_ck_encode mcc_ma_resp
SUBUNITS_mcc_tracker_pool := mcc_tp_alloc mcc_compressor mcc_tp_line_check mcc_tp_burst_check \
                             mcc_decompressor mcc_tp_oldest

# Kept apart in synthesis but laid out inside the glue. The 32 slots would add
# 2,560 port bits to the tracker pool's glue, more than its edge holds.
GLUE_KEEP_mcc_tracker_pool := mcc_tp_slot

SUBUNITS  := $(foreach unit,$(PNR_SPLIT),$(SUBUNITS_$(unit)))
GLUE_KEEP := $(foreach unit,$(PNR_SPLIT),$(GLUE_KEEP_$(unit)))
PNR_UNITS := $(PNR_WHOLE) $(SUBUNITS) $(addsuffix _glue,$(PNR_SPLIT))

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

# Sub-unit parameters as their parents set them in the layout build (512
# descriptor entries in 64 sets, 32 trackers); a value that differs from the
# parent's fails the equivalence proof of that sub-unit
UNIT_PARAMS_mcc_dc_place       :=
UNIT_PARAMS_mcc_dc_mshr        := ENTRIES=38 SET_W=6 SLOTS=36 WBQ=4
UNIT_PARAMS_mcc_dc_wbuf        := ENTRIES=16 SET_W=6
UNIT_PARAMS_mcc_dc_wbq         := ENTRIES=4
UNIT_PARAMS_mcc_dc_probe       := ENTRIES=16 ID_W=6 SETS=64
UNIT_PARAMS_mcc_dc_outq        :=
UNIT_PARAMS_mcc_dc_mark        := WBQ=4
UNIT_PARAMS_mcc_dc_flush       := SETS=64
UNIT_PARAMS_mcc_dc_state       := SETS=64
UNIT_PARAMS_mcc_dc_select      := SET_W=6
UNIT_PARAMS_mcc_addr_map       := CHECKS=9 ROWHAMMER_EN=1
UNIT_PARAMS_mcc_ma_select      := CANDIDATES=9 SHARE=8
UNIT_PARAMS_mcc_ma_idpool      := IDS=256
UNIT_PARAMS_mcc_ck_encode      :=
UNIT_PARAMS_mcc_ma_resp        :=
UNIT_PARAMS_mcc_tp_alloc       := TRACKERS=32 WRITE_CAP=24
UNIT_PARAMS_mcc_compressor     := META_W=6
UNIT_PARAMS_mcc_tp_line_check  := TRACKERS=32
UNIT_PARAMS_mcc_tp_burst_check := GROUPS=16 TRACKERS=32
UNIT_PARAMS_mcc_decompressor   := META_W=12
UNIT_PARAMS_mcc_tp_oldest      := ENTRIES=32 PORTS=2

# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB := $(ASAP7_DIR)/lib/NLDM

CELL_GROUPS    := AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz \
                  OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib \
                  SIMPLE_RVT_SS_nldm_211120.lib.gz
SLOW_CELL_LIBS := $(addprefix $(ASAP7_LIB)/asap7sc7p5t_,$(CELL_GROUPS))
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
        pnr-summary

# Steps leave their files for the summary and for reruns of single units
.SECONDARY:

synth:
	rm -rf $(FULL_DIR)
	mkdir -p $(SYN_BUILD)
	SYN_OUT=$(FULL_DIR) SYN_PARAMS="$(FULL_PARAMS)" SYN_KEEP_UNITS="" \
	  $(SYNTH) $(SYNTH_SCRIPT) > $(SYN_BUILD)/full.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/full.log; exit 1; }
	grep -h "FLOW-040\|FLOW-046" $(SYN_BUILD)/full.log
	cat $(FULL_DIR)/results.txt
	grep "^Path from" $(FULL_DIR)/estimate.txt

# One unit alone at full size, for its own timing. Its parameters default to
# the full build's, which the descriptor cache and the tracker pool take.
UNIT        ?= mcc_desc_cache
UNIT_PARAMS ?= $(FULL_PARAMS)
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
	  SYN_KEEP_UNITS="$(PNR_WHOLE) $(PNR_SPLIT) $(SUBUNITS) $(GLUE_KEEP)" \
	  SYN_FILE_LIST=$(SNAPSHOT_F) SYN_EXTRA_RTL="$(SNAPSHOT_EXTRA)" \
	  $(SYNTH) $(SYNTH_SCRIPT) > $(SYN_BUILD)/layout.log 2>&1 \
	  || { tail -20 $(SYN_BUILD)/layout.log; exit 1; }
	grep -h "FLOW-040" $(SYN_BUILD)/layout.log

$(LAYOUT_DIR)/$(TOP).v:
	$(MAKE) -f tools/synth.mk synth-layout

# -----------------------------------------------------------------------------
# Layout, unit by unit
# -----------------------------------------------------------------------------

PNR_DIR  := $(SYN_BUILD)/pnr
PNR_JOBS ?= 4

unit_dir     = $(PNR_DIR)/$(1)
unit_results = $(PNR_DIR)/$(1)/results/asap7/mcc/$(1)
unit_reports = $(PNR_DIR)/$(1)/reports/asap7/mcc/$(1)
unit_logs    = $(PNR_DIR)/$(1)/logs/asap7/mcc/$(1)

# One module of the hierarchical netlist
$(PNR_DIR)/%/netlist.v: $(LAYOUT_DIR)/$(TOP).v
	mkdir -p $(dir $@)
	awk '/^module $*[ (]/ {keep = 1} keep {print} keep && /^endmodule/ {keep = 0}' $< > $@
	test -s $@ || { echo "$*: module missing from the layout netlist"; exit 1; }

# The glue of a split unit: its own cells, with a port for every net that
# crosses to a sub-unit. The parent is written beside it, holding the glue and
# the sub-units, for the equivalence check.
YOSYS     ?= yosys
GLUE_LIBS := $(SLOW_CELL_LIBS) $(MACRO_LIBS)

$(PNR_DIR)/%_glue/netlist.v: $(LAYOUT_DIR)/$(TOP).v syn/split_glue.tcl
	rm -rf $(dir $@)
	mkdir -p $(dir $@)
	awk -v names="$* $(GLUE_KEEP_$*)" '$(MODULE_AWK)' $< > $(dir $@)parent_in.v
	awk -v names="$(SUBUNITS_$*)" '$(MODULE_AWK)' $< > $(dir $@)subunits_in.v
	test -s $(dir $@)parent_in.v && test -s $(dir $@)subunits_in.v
	cd $(dir $@) && GLUE_PARENT=$* GLUE_NAME=$*_glue GLUE_CUT="$(SUBUNITS_$*)" \
	  GLUE_OUT=. GLUE_LIBS="$(GLUE_LIBS)" GLUE_CUT_NETLIST=subunits_in.v \
	  GLUE_NETLIST=parent_in.v $(YOSYS) -q -l split.log -c $(ROOT)/syn/split_glue.tcl \
	  > /dev/null 2>&1 || { tail -20 split.log; exit 1; }
	grep -q '^module $*_glue[ (]' $@ && grep -q '^module $*[ (]' $(dir $@)parent.v

# Modules named in the awk variable names, whole
MODULE_AWK = BEGIN {split(names, list, " "); for (i in list) wanted[list[i]] = 1} \
             /^module / {name = $$2; sub(/[ (].*/, "", name); keep = (name in wanted)} \
             keep {print} keep && /^endmodule/ {keep = 0}

$(PNR_DIR)/%/cells.txt: $(PNR_DIR)/%/netlist.v
	awk '/^ *[A-Za-z0-9_]+ +[^ ]+ *\(/ && $$1 != "module" {cells++} END {print cells + 0}' $< > $@

# Stock flow with the router as its OpenROAD
$(PNR_DIR)/%/layout.done: $(PNR_DIR)/%/netlist.v $(PNR_DIR)/%/cells.txt syn/config.mk \
                          syn/constraints.sdc syn/reset_timing.tcl syn/hold_repair.tcl \
                          syn/signoff_report.tcl syn/macro_place.tcl
	@cells=$$(cat $(PNR_DIR)/$*/cells.txt); \
	if [ $$cells -gt $(PNR_MAX_CELLS) ]; then \
	  echo "$*: $$cells cells, over $(PNR_MAX_CELLS); not laid out"; exit 1; fi
	rm -rf $(call unit_results,$*) $(call unit_reports,$*) $(call unit_logs,$*)
	cd $(call unit_dir,$*) && MAKEFLAGS= $(MAKE) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(ROOT)/syn/config.mk DESIGN_NAME=$* FLOW_VARIANT=$* \
	  WORK_HOME=$(call unit_dir,$*) SYNTH_NETLIST_FILES=$(call unit_dir,$*)/netlist.v \
	  OPENROAD_EXE=$$(command -v $(PNR_EXE)) NUM_CORES=$(PNR_JOBS) finish \
	  > $(call unit_dir,$*)/flow.log 2>&1 \
	  || { tail -30 $(call unit_dir,$*)/flow.log; exit 1; }
	touch $@

$(PNR_DIR)/%/check.done: $(PNR_DIR)/%/layout.done syn/check_reports.py
	$(PYTHON) syn/check_reports.py --reports $(call unit_reports,$*) \
	  --corners WC BC > $(PNR_DIR)/$*/check.txt; \
	  status=$$?; cat $(PNR_DIR)/$*/check.txt; test $$status -eq 0
	touch $@

# -----------------------------------------------------------------------------
# Equivalence of each routed unit against its RTL
# -----------------------------------------------------------------------------

EQ_DIR       := $(SYN_BUILD)/eq
EQ_TEMPLATE  := tools/eqcheck/routed_unit.yaml
EQ_CELL_LIBS := $(SLOW_CELL_LIBS) $(MACRO_LIBS)

$(EQ_DIR)/%/eq.done: $(PNR_DIR)/%/check.done $(EQ_TEMPLATE)
	rm -rf $(EQ_DIR)/$*
	mkdir -p $(EQ_DIR)/$*/in
	$(SYNTH) ref --top $* -D MCC_RAM_MACROS=1 $(addprefix -G ,$(UNIT_PARAMS_$*)) \
	  $(addprefix --lib ,$(EQ_CELL_LIBS)) -o $(EQ_DIR)/$*/in/ref.v \
	  --findings $(EQ_DIR)/$*/ref.found -f $(SNAPSHOT_F) $(SNAPSHOT_EXTRA) \
	  > $(EQ_DIR)/$*/ref.log 2>&1 \
	  || { tail -20 $(EQ_DIR)/$*/ref.log; exit 1; }
	test -f $(EQ_DIR)/$*/in/ref.v.boxes || touch $(EQ_DIR)/$*/in/ref.v.boxes
	cp $(call unit_results,$*)/6_final.v $(EQ_DIR)/$*/in/routed.v
	sed -e 's|@TOP@|$*|g' -e 's|@LIBS@|$(subst $(space),$(comma) ,$(strip $(EQ_CELL_LIBS)))|g' \
	  -e "s|@CLOCKS@|$$(grep -q '^ *input i_clk;' $(PNR_DIR)/$*/netlist.v && echo "'i_clk'")|" \
	  $(EQ_TEMPLATE) > $(EQ_DIR)/$*/job.yaml
	cd $(EQ_DIR)/$* && $(EQCHECK) --config job.yaml > eq.log 2>&1; \
	  status=$$?; tail -5 $(EQ_DIR)/$*/eq.log; \
	  echo "$*: $(EQCHECK) exit $$status"; test $$status -eq 0
	touch $@

# The glue, with the routed glue flattened into the parent and the sub-units
# left as boxes on both sides; each sub-unit has its own proof above. Macros
# in the glue get back the names they have in the parent, so the proof pairs
# them.
$(EQ_DIR)/%_glue/eq.done: $(PNR_DIR)/%_glue/check.done $(EQ_TEMPLATE) syn/join_glue.tcl
	rm -rf $(EQ_DIR)/$*_glue
	mkdir -p $(EQ_DIR)/$*_glue/in
	$(SYNTH) ref --top $* -D MCC_RAM_MACROS=1 $(addprefix -G ,$(UNIT_PARAMS_$*)) \
	  $(addprefix --blackbox ,$(SUBUNITS_$*)) \
	  $(addprefix --lib ,$(EQ_CELL_LIBS)) -o $(EQ_DIR)/$*_glue/in/ref.v \
	  --findings $(EQ_DIR)/$*_glue/ref.found -f $(SNAPSHOT_F) $(SNAPSHOT_EXTRA) \
	  > $(EQ_DIR)/$*_glue/ref.log 2>&1 \
	  || { tail -20 $(EQ_DIR)/$*_glue/ref.log; exit 1; }
	test -s $(EQ_DIR)/$*_glue/in/ref.v.boxes
	cd $(PNR_DIR)/$*_glue && GLUE_PARENT=$* GLUE_LIBS="$(GLUE_LIBS)" \
	  GLUE_CUT_NETLIST=subunits_in.v GLUE_PARENT_NETLIST=parent.v \
	  GLUE_ROUTED=$(call unit_results,$*_glue)/6_final.v GLUE_OUT=joined.v \
	  $(YOSYS) -q -l join.log -c $(ROOT)/syn/join_glue.tcl > /dev/null 2>&1 \
	  || { tail -20 join.log; exit 1; }
	sed -E 's/^( *fake[A-Za-z0-9_]+ )\\$*_glue\./\1\\/' $(PNR_DIR)/$*_glue/joined.v \
	  > $(EQ_DIR)/$*_glue/in/routed.v
	sed -e 's|@TOP@|$*|g' -e 's|@LIBS@|$(subst $(space),$(comma) ,$(strip $(EQ_CELL_LIBS)))|g' \
	  -e "s|@CLOCKS@|'i_clk'|" $(EQ_TEMPLATE) > $(EQ_DIR)/$*_glue/job.yaml
	cd $(EQ_DIR)/$*_glue && $(EQCHECK) --config job.yaml > eq.log 2>&1; \
	  status=$$?; tail -5 $(EQ_DIR)/$*_glue/eq.log; \
	  echo "$*_glue: $(EQCHECK) exit $$status"; test $$status -eq 0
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
GATE_TEST    ?= bringup_line
GATE_NETLIST := $(GATE_DIR)/$(TOP)_netlist.v
GATE_TB      := dv/tb/mcc_tb_pkg.sv dv/tb/mcc_host_axi.sv dv/tb/mcc_lite_bfm.sv \
                dv/tb/mcc_ddr5_model.sv dv/tb/tb_top.sv
GATE_DEFINES := MCC_TRACKERS=$(LAYOUT_TRACKERS) MCC_DESC_ENTRIES=$(LAYOUT_DESC_ENTRIES) \
                MCC_NETLIST_TRACKERS=$(LAYOUT_TRACKERS) \
                MCC_NETLIST_DESC_ENTRIES=$(LAYOUT_DESC_ENTRIES)

$(GATE_NETLIST): $(LAYOUT_DIR)/$(TOP).v
	mkdir -p $(GATE_DIR)
	sed -e 's/^module $(TOP)\([ (]\)/module $(TOP)_netlist\1/' $< > $@
	grep -q '^module $(TOP)_netlist[ (]' $@

$(GATE_DIR)/test.done: $(GATE_NETLIST) dv/gate/mcc_top_gate.sv $(GATE_TB) dv/tb/mcc_tb_util.svh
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

pnr: synth-layout
	$(MAKE) -f tools/synth.mk -k ram-map layout-units eqcheck gate-reset gate-test; \
	  status=$$?; $(MAKE) -f tools/synth.mk pnr-summary; exit $$status

pnr-summary:
	@printf '%-22s %7s %9s %9s %9s %9s %8s %4s %-10s %s\n' unit cells "WC setup" "WC hold" \
	  "BC setup" "BC hold" unrouted DRC proof result
	@for unit in $(PNR_UNITS); do \
	  check=$(PNR_DIR)/$$unit/check.txt; \
	  figures=$$(awk '$(SUMMARY_AWK)' $$check 2>/dev/null || echo "- - - - - -"); \
	  proof=$$(test -f $(EQ_DIR)/$$unit/eq.done && echo EQUIVALENT || echo none); \
	  result=$$(test -f $(PNR_DIR)/$$unit/check.done && test -f $(EQ_DIR)/$$unit/eq.done \
	            && echo PASS || echo FAIL); \
	  printf '%-22s %7s %9s %9s %9s %9s %8s %4s %-10s %s\n' $$unit \
	    "$$(cat $(PNR_DIR)/$$unit/cells.txt 2>/dev/null || echo -)" $$figures $$proof $$result; \
	done
	@printf 'RAM macro mapping %s\n' "$$(test -f $(GATE_DIR)/ram_map.done && echo ok || echo FAIL)"
	@printf 'gate-level reset from X %s\n' "$$(test -f $(GATE_DIR)/reset.done && echo ok || echo FAIL)"
	@printf 'gate-level test $(GATE_TEST) %s\n' "$$(test -f $(GATE_DIR)/test.done && echo ok || echo FAIL)"
