# SymbiYosys proofs

FORMAL_BUILD ?= build/formal
SBY_TIMEOUT  ?= 1800
SBY          ?= sby
FORMAL_DIR   := $(dir $(lastword $(MAKEFILE_LIST)))

# Take every task of every proof file, so a new task cannot be left out
task_names = $(shell sed -n '/^\[tasks\]/,/^\[/{/^\[/d;/^[[:space:]]*$$/d;s/[[:space:]].*//;p}' $(1))
PROOFS := $(foreach file,$(wildcard $(FORMAL_DIR)*.sby),\
            $(addprefix $(basename $(notdir $(file))).,$(call task_names,$(file))))

.PHONY: formal $(PROOFS)

formal: $(PROOFS)
	@echo "formal: all $(words $(PROOFS)) tasks passed"

# Run one task; a failure, an undecided result or a timeout stops make
$(PROOFS):
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal: $@ started, depth $$(sed -n 's/^$(subst .,,$(suffix $@)):[[:space:]]*depth[[:space:]]*//p' \
	  $(FORMAL_DIR)$(basename $@).sby)"
	@timeout $(SBY_TIMEOUT) $(SBY) -f --prefix $(abspath $(FORMAL_BUILD))/$(basename $@) \
	  $(FORMAL_DIR)$(basename $@).sby $(subst .,,$(suffix $@)) > $(FORMAL_BUILD)/$@.log 2>&1 || \
	  { tail -n 20 $(FORMAL_BUILD)/$@.log; echo "formal: $@ did not pass"; exit 1; }
	@grep -q "DONE (PASS" $(FORMAL_BUILD)/$@.log || { echo "formal: $@ did not report a pass"; exit 1; }
	@grep "summary: Elapsed clock time" $(FORMAL_BUILD)/$@.log | sed 's/^.*summary: /formal: $@ /'
