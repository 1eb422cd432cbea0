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

# List the ports of a unit that are wired to the block's own ports, for its SDC
EDGE_PORTS = $(BUILD)/$(1)/edge_ports.txt
define find_edge_ports
	$(PYTHON) $(REPO)/syn/scripts/edge_ports.py --top tky_lsu --unit $(1) --units "$(SYNTH_UNITS)" \
	  --macro-libs "$(MACRO_LIBS)" --out $(call EDGE_PORTS,$(1))
endef

.PHONY: synth synth-unit synth-block synth-netlists pnr pnr-report gates gates-top clean check-flow \
	$(PNR_DESIGNS:%=pnr-%) $(SYNTH_UNITS:%=netlist-%) netlist-top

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

synth-netlists: $(SYNTH_UNITS:%=netlist-%) $(SYNTH_VARIANTS:%=netlist-%) netlist-top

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

# Run each unit through the whole flow to a routed block, one after another
pnr: $(PNR_DESIGNS:%=pnr-%)
	@echo "layouts done: $(PNR_DESIGNS)"

$(PNR_DESIGNS:%=pnr-%): pnr-%: check-flow
	@echo "placing and routing $* into $(BUILD)/$*"
	@mkdir -p $(BUILD)/$*
	@git -C $(REPO) log -1 --format=%h -- rtl > $(BUILD)/$*/commit.txt
	@git -C $(REPO) diff --quiet HEAD -- rtl || echo "RTL differs from the commit" >> $(BUILD)/$*/commit.txt
	$(call find_edge_ports,$*)
	$(call ORFS,$*) finish TKY_EDGE_PORTS=$(call EDGE_PORTS,$*)
	$(call ORFS,$*) run RUN_SCRIPT=$(REPO)/syn/scripts/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners

# Tabulate the layout reports of every unit that has them
pnr-report:
	$(PYTHON) $(REPO)/syn/scripts/pnr_table.py --build $(BUILD) $(PNR_DESIGNS)

# Reset a synthesized netlist from X in Icarus and check its control outputs
NETLIST ?= $(if $(filter tky_lsu,$(SYNTH_DESIGN)),$(BLOCK_NETLIST),$(call UNIT_NETLIST,$(SYNTH_DESIGN)))

gates: check-flow
	$(PYTHON) $(REPO)/syn/scripts/gate_check.py --netlist $(NETLIST) --top $(SYNTH_DESIGN) \
	  --work $(BUILD)/$(SYNTH_DESIGN)/gates

# Run top-level cocotb tests on the synthesized netlist of the whole block
TESTS     ?= smoke
GATES_SIM ?= icarus

gates-top: check-flow
	$(PYTHON) $(REPO)/syn/scripts/gate_top_test.py --netlist $(NETLIST) --tests $(TESTS) --simulator $(GATES_SIM) \
	  --work $(BUILD)/$(SYNTH_DESIGN)/gates_top

clean:
	rm -rf $(BUILD)/$(SYNTH_DESIGN)
