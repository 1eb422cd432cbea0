# Synthesis and layout on ASAP7

REPO     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
BUILD    ?= $(REPO)/build/syn
PYTHON   ?= python3

include $(REPO)/syn/units.mk

# make synth defaults to the whole block, make pnr to every unit of the list
SYNTH_DESIGN := $(if $(DESIGN),$(DESIGN),tky_lsu)
PNR_DESIGNS  := $(if $(DESIGN),$(DESIGN),$(PNR_UNITS))

ORFS = $(MAKE) -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(REPO)/syn/config.mk \
	DESIGN_NAME=$(1) \
	WORK_HOME=$(BUILD)/$(1)

# Netlists of the unit-by-unit synthesis of the whole block
SYNTH_JOBS    ?= 2
ASAP7_LIBS     = $(FLOW_HOME)/platforms/asap7/lib/NLDM
MACRO_LIBS     = $(ASAP7_LIBS)/fakeregfile_64x64.lib $(ASAP7_LIBS)/fakeregfile_128x64.lib
UNIT_NETLIST   = $(BUILD)/$(1)/results/asap7/$(or $(VARIANT_UNIT_$(1)),$(1))/base/1_2_yosys.v
TOP_NETLIST    = $(call UNIT_NETLIST,tky_lsu)
BLOCK_NETLIST  = $(BUILD)/tky_lsu/results/asap7/tky_lsu/base/tky_lsu_units.v

# Units instantiated with their own parameters, written by the unit check
VARIANTS_MK = $(BUILD)/tky_lsu/unit_check/variants.mk
-include $(VARIANTS_MK)

# Write the last commit that changed the RTL of a unit, and a second line when
# the checkout differs from it
define write_commit
	rtl_files="$$($(PYTHON) $(REPO)/syn/scripts/unit_hash.py --unit $(1) --list-rtl)" && \
	  { git -C $(REPO) log -1 --format=%h -- $$rtl_files; \
	    git -C $(REPO) diff --quiet HEAD -- $$rtl_files || echo "RTL differs from the commit"; } > $(BUILD)/$(2)/commit.txt
endef

# List the ports of a unit that are wired to the block's own ports, for its
# SDC, in the folder of the unit or of the variant given second
EDGE_PORTS = $(BUILD)/$(1)/edge_ports.txt
define find_edge_ports
	$(PYTHON) $(REPO)/syn/scripts/edge_ports.py --top tky_lsu --unit $(1) --units "$(SYNTH_UNITS)" \
	  --macro-libs "$(MACRO_LIBS)" --out $(call EDGE_PORTS,$(or $(2),$(1)))
endef

.PHONY: synth synth-unit synth-block synth-netlists synth-timing pnr pnr-units pnr-report gates gates-join gates-top clean check-flow \
	$(PNR_DESIGNS:%=pnr-%) $(SYNTH_UNITS:%=netlist-%) netlist-top $(SYNTH_UNITS:%=timing-%)

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }

ifeq ($(SYNTH_DESIGN),tky_lsu)
synth: synth-block
else
synth: synth-unit
endif

# Synthesize one unit, then count cells and time the netlist
synth-unit: check-flow
	@echo "synthesizing $(SYNTH_DESIGN) into $(BUILD)/$(SYNTH_DESIGN)"
	$(call find_edge_ports,$(SYNTH_DESIGN))
	$(call ORFS,$(SYNTH_DESIGN)) synth TKY_EDGE_PORTS=$(call EDGE_PORTS,$(SYNTH_DESIGN))
	$(call ORFS,$(SYNTH_DESIGN)) run RUN_SCRIPT=$(REPO)/syn/scripts/synth_report.tcl RUN_LOG_NAME_STEM=1_3_synth_report

# Map every unit alone and the top with the units as blackboxes, then join
# the netlists and time the block
synth-block: check-flow
	$(PYTHON) $(REPO)/syn/scripts/unit_params.py --top tky_lsu --units "$(SYNTH_UNITS)" \
	  --parents "$(SYNTH_PARENTS)" --macro-libs "$(MACRO_LIBS)" --work $(dir $(VARIANTS_MK))
	$(MAKE) -j$(SYNTH_JOBS) synth-netlists
	$(PYTHON) $(REPO)/syn/scripts/stitch_units.py --top tky_lsu --top-netlist $(TOP_NETLIST) \
	  --units "$(SYNTH_UNITS)" --unit-netlist "$(BUILD)/{name}/results/asap7/{unit}/base/1_2_yosys.v" \
	  --variants $(VARIANTS_MK) \
	  --libs $(ASAP7_LIBS) --out $(BLOCK_NETLIST)
	$(call ORFS,tky_lsu) run RUN_SCRIPT=$(REPO)/syn/scripts/block_timing.tcl \
	  RUN_LOG_NAME_STEM=1_4_block_timing TKY_BLOCK_NETLIST=$(BLOCK_NETLIST)
	$(MAKE) -j$(SYNTH_JOBS) synth-timing
	$(PYTHON) $(REPO)/syn/scripts/timing_table.py --build $(BUILD) --out $(TIMING_TABLE) \
	  $(SYNTH_UNITS) $(SYNTH_VARIANTS)

synth-netlists: $(SYNTH_UNITS:%=netlist-%) $(SYNTH_VARIANTS:%=netlist-%) netlist-top

# Time each unit netlist alone at the WC corner with its own port budgets.
# A report is kept while the netlist, the SDC, the unit's budget and macro
# rows, its edge ports and the timing scripts hash the same.
TIMING_TABLE   = $(BUILD)/tky_lsu/unit_timing.md
TIMING_REPORT  = $(BUILD)/$(1)/unit_timing.rpt
TIMING_SCRIPTS = $(REPO)/syn/constraints.sdc $(REPO)/syn/scripts/unit_timing.tcl $(REPO)/syn/scripts/fanout_buffers.tcl \
                 $(REPO)/syn/scripts/mapped_netlist.tcl

synth-timing: $(SYNTH_UNITS:%=timing-%) $(SYNTH_VARIANTS:%=timing-%)

$(SYNTH_UNITS:%=timing-%) $(SYNTH_VARIANTS:%=timing-%): timing-%: netlist-%
	$(call find_edge_ports,$(or $(VARIANT_UNIT_$*),$*),$*)
	@$(call write_commit,$(or $(VARIANT_UNIT_$*),$*),$*)
	@{ cat $(BUILD)/$*/source_hash.txt $(TIMING_SCRIPTS) $(call EDGE_PORTS,$*); \
	   awk -F, -v unit=$(or $(VARIANT_UNIT_$*),$*) '$$1 == unit || $$4 == unit' $(REPO)/syn/port_budgets.csv; \
	   awk -F, -v unit=$(or $(VARIANT_UNIT_$*),$*) '$$1 == unit' $(REPO)/syn/macro_ports.csv; } \
	  | sha256sum > $(BUILD)/$*/timing_hash.new
	@if [ -f $(call TIMING_REPORT,$*) ] && cmp -s $(BUILD)/$*/timing_hash.new $(BUILD)/$*/timing_hash.txt; then \
	  echo "reusing the timing report of $*, whose inputs hash the same"; \
	else \
	  echo "timing unit $* at the WC corner"; \
	  rm -f $(call TIMING_REPORT,$*) && \
	  $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(REPO)/syn/config.mk DESIGN_NAME=$(or $(VARIANT_UNIT_$*),$*) \
	    WORK_HOME=$(BUILD)/$* run RUN_SCRIPT=$(REPO)/syn/scripts/unit_timing.tcl RUN_LOG_NAME_STEM=1_5_unit_timing \
	    TKY_EDGE_PORTS=$(call EDGE_PORTS,$*) TKY_UNIT_NETLIST=$(call UNIT_NETLIST,$*) \
	    TKY_UNIT_REPORT=$(call TIMING_REPORT,$*) TKY_UNIT=$* && \
	  mv $(BUILD)/$*/timing_hash.new $(BUILD)/$*/timing_hash.txt; \
	fi

# Map a unit again only when the hash of what its synthesis reads changes.
# The flow's own timestamps are not used, because every edit of the SDC
# would map every unit again.
UNIT_HASH_INPUTS = $(REPO)/syn/config.mk $(REPO)/syn/scripts/synth_no_fsm.tcl

$(SYNTH_UNITS:%=netlist-%) $(SYNTH_VARIANTS:%=netlist-%): netlist-%:
	@mkdir -p $(BUILD)/$*
	@$(PYTHON) $(REPO)/syn/scripts/unit_hash.py --unit $(or $(VARIANT_UNIT_$*),$*) --scripts $(UNIT_HASH_INPUTS) \
	  --params "$(VARIANT_PARAMS_$*)" > $(BUILD)/$*/source_hash.new
	@if [ -f $(call UNIT_NETLIST,$*) ] && cmp -s $(BUILD)/$*/source_hash.new $(BUILD)/$*/source_hash.txt; then \
	  echo "reusing the netlist of $*, whose sources hash the same"; \
	else \
	  echo "mapping unit $* into $(BUILD)/$*"; \
	  rm -rf $(BUILD)/$*/results $(BUILD)/$*/objects $(BUILD)/$*/logs $(BUILD)/$*/reports && \
	  $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(REPO)/syn/config.mk DESIGN_NAME=$(or $(VARIANT_UNIT_$*),$*) \
	    WORK_HOME=$(BUILD)/$* VERILOG_TOP_PARAMS="$(VARIANT_PARAMS_$*)" $(call UNIT_NETLIST,$*) && \
	  mv $(BUILD)/$*/source_hash.new $(BUILD)/$*/source_hash.txt; \
	fi

netlist-top:
	@echo "mapping tky_lsu with its units as blackboxes into $(BUILD)/tky_lsu"
	$(call ORFS,tky_lsu) $(TOP_NETLIST)

# Lay out the units two at a time by default, because a large unit takes up
# to 18 GB, and share the machine's cores between them
PNR_JOBS        ?= 2
PNR_CORES       ?= $(shell n=$$(( $$(nproc) / $(PNR_JOBS) )); [ $$n -ge 1 ] && echo $$n || echo 1)
PNR_IMPORT      ?=
PNR_IMPORT_REPO ?=
PNR_FINAL        = $(BUILD)/$(1)/results/asap7/$(1)/base/6_final.spef
PNR_HASH         = $(PYTHON) $(REPO)/syn/scripts/pnr_hash.py --unit $(1) --edge-ports $(2)
CORNERS_SCRIPT   = $(REPO)/syn/scripts/pnr_corners.tcl

# Lay out every unit, also after one fails, then tabulate them all. The
# target fails when a unit did not finish or misses a figure.
pnr: check-flow
	@status=0; \
	$(MAKE) -k -j$(PNR_JOBS) pnr-units || status=1; \
	$(PYTHON) $(REPO)/syn/scripts/pnr_table.py --build $(BUILD) $(PNR_DESIGNS) || status=1; \
	if [ $$status -ne 0 ]; then echo "make pnr: a layout failed or missed a figure, see the table above"; fi; \
	exit $$status

pnr-units: $(PNR_DESIGNS:%=pnr-%)

# Lay a unit out again only when the hash of what its layout reads changes.
# A unit whose hash matches that of a unit in PNR_IMPORT takes that result.
# After synthesis the stages run through the flow's do- targets, which skip
# its timestamp checks. Those checks synthesize the unit again when any RTL
# file of the block is touched during a run, and a make run of the whole flow
# looks for the floorplan and global route SDC files before the steps that
# write them have run. The corner report runs again whenever its script
# changes.
$(PNR_DESIGNS:%=pnr-%): pnr-%:
	@mkdir -p $(BUILD)/$*
	$(call find_edge_ports,$*)
	@$(call PNR_HASH,$*,$(call EDGE_PORTS,$*)) > $(BUILD)/$*/pnr_hash.new
	@if [ -f $(call PNR_FINAL,$*) ] && cmp -s $(BUILD)/$*/pnr_hash.new $(BUILD)/$*/pnr_hash.txt; then \
	  echo "reusing the layout of $*, whose inputs hash the same"; \
	elif [ -n "$(PNR_IMPORT)" ] && $(PYTHON) $(REPO)/syn/scripts/pnr_import.py --unit $* \
	    --hash $(BUILD)/$*/pnr_hash.new --from $(PNR_IMPORT)/$* --to $(BUILD)/$* \
	    $(if $(PNR_IMPORT_REPO),--repo $(PNR_IMPORT_REPO)); then \
	  rm -f $(BUILD)/$*/corners_hash.txt && mv $(BUILD)/$*/pnr_hash.new $(BUILD)/$*/pnr_hash.txt; \
	else \
	  echo "placing and routing $* into $(BUILD)/$*"; \
	  rm -rf $(BUILD)/$*/results $(BUILD)/$*/objects $(BUILD)/$*/logs $(BUILD)/$*/reports \
	    $(BUILD)/$*/pnr_hash.txt $(BUILD)/$*/corners_hash.txt && \
	  $(call write_commit,$*,$*) && \
	  for stage in synth do-floorplan do-place do-cts do-route do-finish; do \
	    $(call ORFS,$*) -j1 $$stage TKY_EDGE_PORTS=$(call EDGE_PORTS,$*) NUM_CORES=$(PNR_CORES) || exit 1; \
	  done && \
	  mv $(BUILD)/$*/pnr_hash.new $(BUILD)/$*/pnr_hash.txt; \
	fi
	@sha256sum $(CORNERS_SCRIPT) | cut -d' ' -f1 > $(BUILD)/$*/corners_hash.new
	@if cmp -s $(BUILD)/$*/corners_hash.new $(BUILD)/$*/corners_hash.txt; then \
	  echo "keeping the corner report of $*"; \
	else \
	  $(call ORFS,$*) -j1 run RUN_SCRIPT=$(CORNERS_SCRIPT) RUN_LOG_NAME_STEM=6_corners NUM_CORES=$(PNR_CORES) && \
	  mv $(BUILD)/$*/corners_hash.new $(BUILD)/$*/corners_hash.txt; \
	fi

# Tabulate the layout reports of every unit that has them
pnr-report:
	$(PYTHON) $(REPO)/syn/scripts/pnr_table.py --build $(BUILD) $(PNR_DESIGNS)

# Reset a synthesized netlist from X in Icarus and check its control outputs
NETLIST ?= $(if $(filter tky_lsu,$(SYNTH_DESIGN)),$(BLOCK_NETLIST),$(call UNIT_NETLIST,$(SYNTH_DESIGN)))

# Cap the address space of each Icarus step, so that a netlist too large for
# the machine fails the check instead of pushing other runs out of memory
GATES_MEMORY_GB ?= 10

# Units of the block to run as RTL, built with the macro models, or all of
# them. The block's netlists are then joined again without those units, so a
# unit whose netlist is missing can still be run.
GATES_RTL_UNITS ?=
GATES_RTL_LIST   = $(if $(filter all,$(GATES_RTL_UNITS)),$(SYNTH_UNITS),$(GATES_RTL_UNITS))
GATES_UNIT_ARGS  = --rtl-units "$(GATES_RTL_LIST)" --variants $(VARIANTS_MK)
GATES_JOIN       = $(BUILD)/tky_lsu/gates_join/tky_lsu_units.v
GATES_REJOIN     = $(and $(GATES_RTL_UNITS),$(filter file,$(origin NETLIST)),$(filter tky_lsu,$(SYNTH_DESIGN)))
GATES_NETLIST    = $(if $(GATES_REJOIN),$(GATES_JOIN),$(NETLIST))

gates-join:
	$(PYTHON) $(REPO)/syn/scripts/stitch_units.py --top tky_lsu --top-netlist $(TOP_NETLIST) \
	  --units "$(SYNTH_UNITS)" --unit-netlist "$(BUILD)/{name}/results/asap7/{unit}/base/1_2_yosys.v" \
	  --variants $(VARIANTS_MK) --libs $(ASAP7_LIBS) --out $(GATES_JOIN) --rtl-units "$(GATES_RTL_LIST)"

gates: check-flow $(if $(GATES_REJOIN),gates-join)
	$(PYTHON) $(REPO)/syn/scripts/gate_check.py --netlist $(GATES_NETLIST) --top $(SYNTH_DESIGN) \
	  --work $(BUILD)/$(SYNTH_DESIGN)/gates --memory-gb $(GATES_MEMORY_GB) $(GATES_UNIT_ARGS)

# Run top-level cocotb tests on the synthesized netlist of the whole block
TESTS     ?= smoke
GATES_SIM ?= icarus

# GATES_SOURCE=rtl runs the same tests on the RTL, whose registers also start unknown in Icarus
GATES_SOURCE ?= netlist

gates-top: check-flow $(if $(GATES_REJOIN),gates-join)
	@test "$(SYNTH_DESIGN)" = tky_lsu || { echo "gates-top runs the tests of tky_lsu and takes no DESIGN"; exit 1; }
ifeq ($(GATES_SOURCE),rtl)
	$(PYTHON) $(REPO)/syn/scripts/gate_top_test.py --rtl --tests $(TESTS) --simulator $(GATES_SIM) \
	  --work $(BUILD)/tky_lsu/rtl_top --memory-gb $(GATES_MEMORY_GB)
else
	$(PYTHON) $(REPO)/syn/scripts/gate_top_test.py --netlist $(GATES_NETLIST) --tests $(TESTS) --simulator $(GATES_SIM) \
	  --work $(BUILD)/tky_lsu/gates_top --memory-gb $(GATES_MEMORY_GB) $(GATES_UNIT_ARGS)
endif

clean:
	rm -rf $(BUILD)/$(SYNTH_DESIGN)
