# SymbiYosys proofs

FORMAL_BUILD ?= build/formal
SBY_TIMEOUT  ?= 1800
SBY          ?= sby

# Proof file and task, one target each
PROOFS := tky_sq_fwd.prove tky_sq_fwd.cover tky_csb_fwd.prove tky_csb_fwd.threads tky_csb_fwd.cover \
          tky_lq_viol.record tky_lq_viol.pick tky_lq_viol.cover \
          tky_alloc_reclaim.prove tky_alloc_reclaim.request tky_alloc_reclaim.cover \
          tky_alloc_bound.safety tky_alloc_bound.credit tky_alloc_bound.seen tky_alloc_bound.cover

.PHONY: formal $(PROOFS)

formal: $(PROOFS)
	@echo "formal: every proof passed"

# Run one task; a failure, an undecided result or a timeout stops make
$(PROOFS):
	@mkdir -p $(FORMAL_BUILD)
	@echo "formal: $@ started"
	@timeout $(SBY_TIMEOUT) $(SBY) -f --prefix $(abspath $(FORMAL_BUILD))/$(basename $@) \
	  dv/formal/$(basename $@).sby $(subst .,,$(suffix $@)) > $(FORMAL_BUILD)/$@.log 2>&1 || \
	  { tail -n 20 $(FORMAL_BUILD)/$@.log; echo "formal: $@ did not pass"; exit 1; }
	@grep -q "DONE (PASS" $(FORMAL_BUILD)/$@.log || { echo "formal: $@ did not report a pass"; exit 1; }
	@grep "summary: Elapsed clock time" $(FORMAL_BUILD)/$@.log | sed 's/^.*summary: /formal: $@ /'
