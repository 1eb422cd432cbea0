# Synthesis and layout on ASAP7

REPO     := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
DESIGN   ?= tky_lsu
BUILD    ?= $(REPO)/build/syn

ORFS = $(MAKE) -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(REPO)/syn/config.mk \
	DESIGN_NAME=$(DESIGN) \
	WORK_HOME=$(BUILD)/$(DESIGN)

.PHONY: synth pnr clean

# Synthesize, then count cells and time the netlist
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@echo "synthesizing $(DESIGN) into $(BUILD)/$(DESIGN)"
	$(ORFS) synth
	$(ORFS) run RUN_SCRIPT=$(REPO)/syn/scripts/synth_report.tcl RUN_LOG_NAME_STEM=1_3_synth_report

# Run the whole flow to a routed block
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@echo "placing and routing $(DESIGN) into $(BUILD)/$(DESIGN)"
	$(ORFS) finish

clean:
	rm -rf $(BUILD)/$(DESIGN)
