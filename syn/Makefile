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

.PHONY: synth pnr pnr-report gates gates-top clean check-flow $(PNR_DESIGNS:%=pnr-%)

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }

# Synthesize, then count cells and time the netlist
synth: check-flow
	@echo "synthesizing $(SYNTH_DESIGN) into $(BUILD)/$(SYNTH_DESIGN)"
	$(call ORFS,$(SYNTH_DESIGN)) synth
	$(call ORFS,$(SYNTH_DESIGN)) run RUN_SCRIPT=$(REPO)/syn/scripts/synth_report.tcl RUN_LOG_NAME_STEM=1_3_synth_report

# Run each unit through the whole flow to a routed block, one after another
pnr: $(PNR_DESIGNS:%=pnr-%)
	@echo "layouts done: $(PNR_DESIGNS)"

$(PNR_DESIGNS:%=pnr-%): pnr-%: check-flow
	@echo "placing and routing $* into $(BUILD)/$*"
	@mkdir -p $(BUILD)/$*
	@git -C $(REPO) log -1 --format=%h -- rtl > $(BUILD)/$*/commit.txt
	@git -C $(REPO) diff --quiet HEAD -- rtl || echo "RTL differs from the commit" >> $(BUILD)/$*/commit.txt
	$(call ORFS,$*) finish
	$(call ORFS,$*) run RUN_SCRIPT=$(REPO)/syn/scripts/pnr_corners.tcl RUN_LOG_NAME_STEM=6_corners

# Tabulate the layout reports of every unit that has them
pnr-report:
	$(PYTHON) $(REPO)/syn/scripts/pnr_table.py --build $(BUILD) $(PNR_DESIGNS)

# Reset a synthesized netlist from X in Icarus and check its control outputs
NETLIST ?= $(BUILD)/$(SYNTH_DESIGN)/results/asap7/$(SYNTH_DESIGN)/base/1_2_yosys.v

gates: check-flow
	$(PYTHON) $(REPO)/syn/scripts/gate_check.py --netlist $(NETLIST) --top $(SYNTH_DESIGN) \
	  --work $(BUILD)/$(SYNTH_DESIGN)/gates

# Run top-level cocotb tests on the synthesized netlist of the whole block
TESTS ?= smoke

gates-top: check-flow
	$(PYTHON) $(REPO)/syn/scripts/gate_top_test.py --netlist $(NETLIST) --tests $(TESTS) \
	  --work $(BUILD)/$(SYNTH_DESIGN)/gates_top

clean:
	rm -rf $(BUILD)/$(SYNTH_DESIGN)
