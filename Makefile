# Tokay-LSU build

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= 2
TEST_JOBS  ?= 4
PYTHON     ?= python3
TOP        := tky_lsu

# Shipped builds: the default and each parameter end
BUILDS     := tky_lsu tky_lsu_lq32 tky_lsu_lq64 tky_lsu_sq24 tky_lsu_sq48 \
              tky_lsu_mshr8 tky_lsu_mshr16 tky_lsu_t1 tky_lsu_t2

WAIVERS    := rtl/lint_waivers.vlt

# The builds at the upper parameter ends equal the default, so elab skips them
ELAB_BUILDS := tky_lsu tky_lsu_lq32 tky_lsu_sq24 tky_lsu_mshr8 tky_lsu_t1

.PHONY: all lint test test-long elab coverage mutants mutants-open traces mdp-study model formal synth pnr pnr-report gates gates-top clean $(BUILDS:%=lint-%) $(ELAB_BUILDS:%=elab-%)

all: lint test elab

# Lint every shipped build with Verilator and slang
lint: $(BUILDS:%=lint-%)
	@echo "lint: all builds clean"

$(BUILDS:%=lint-%): lint-%:
	@echo "lint: verilator $*"
	@verilator --lint-only -Wall -Irtl $(WAIVERS) -f rtl/$*.f --top-module $(TOP)
	@echo "lint: slang $*"
	@slang -q -Irtl -f rtl/$*.f --top $(TOP)

# Self-checking unit and top-level tests on fixed seeds; the long runs listed in dv/conftest.py wait for test-long
# The test models are built with line coverage, so the runs of make test also give the data of make coverage
COVERAGE   := $(abspath $(BUILD))/coverage
TEST_ENV   := TKY_BUILD_DIR=$(abspath $(BUILD))/sim TKY_JOBS=$(JOBS) TKY_TRACE_DIR=$(abspath $(BUILD))/traces \
              TKY_COVERAGE_DIR=$(COVERAGE)/data TKY_BINS_DIR=$(COVERAGE)/bins
PYTEST     := $(PYTHON) -m pytest -p no:cacheprovider -v -n $(TEST_JOBS) --dist worksteal --durations=0

test: traces
	rm -rf $(COVERAGE)/data $(COVERAGE)/bins
	$(TEST_ENV) $(PYTEST) -m "not long" dv

test-long: traces
	$(TEST_ENV) $(PYTEST) -m long dv

# Merge and judge the coverage that make test wrote; run the tests first only when there is no data
coverage:
	@status=0; \
	if ! ls $(COVERAGE)/data/*.dat > /dev/null 2>&1; then \
	  echo "coverage: no coverage data in $(COVERAGE)/data, running make test first"; \
	  $(MAKE) test || status=$$?; \
	fi; \
	$(PYTHON) scripts/coverage_report.py --data $(COVERAGE)/data --bins $(COVERAGE)/bins \
	  --out $(COVERAGE)/report || status=1; \
	exit $$status

elab: $(ELAB_BUILDS:%=elab-%)

$(ELAB_BUILDS:%=elab-%): elab-%:
	@scripts/elab.sh rtl/$*.f $(TOP) $(BUILD)/elab/$*

# Deliberate one-line RTL faults: every row against its fastest catching test, or through its proof
# Mutant models are compiled without optimization, because the compile takes far longer than their short runs
mutants:
	TKY_JOBS=$(JOBS) TKY_OPT=-O0 $(PYTHON) scripts/mutants.py run --jobs $(TEST_JOBS) \
	  --build $(abspath $(BUILD))/mutants

# Only the rows listed as waived, proved equivalent or open
mutants-open:
	TKY_JOBS=$(JOBS) TKY_OPT=-O0 $(PYTHON) scripts/mutants.py run --listed only --jobs $(TEST_JOBS) \
	  --build $(abspath $(BUILD))/mutants

# RV64 test programs and their QEMU reference traces
traces:
	$(MAKE) -f dv/tests/traces.mk TRACE_BUILD=$(abspath $(BUILD))/traces

# Dependence predictor study on the aliasing traces (outside CI)
mdp-study: traces
	$(PYTHON) scripts/mdp_study.py --traces $(abspath $(BUILD))/traces --out $(abspath $(BUILD))/mdp_study --jobs $(JOBS)

# Protocol models (outside CI)
model:
	$(MAKE) -f dv/rumur/model.mk MODEL_BUILD=$(abspath $(BUILD))/model

# SymbiYosys proofs, every task of dv/formal at its own depth
formal:
	$(MAKE) -f dv/formal/formal.mk FORMAL_BUILD=$(abspath $(BUILD))/formal

# Synthesis and layout (outside CI)
synth:
	$(MAKE) -C syn synth BUILD=$(abspath $(BUILD))/syn

pnr:
	$(MAKE) -C syn pnr BUILD=$(abspath $(BUILD))/pnr

pnr-report:
	$(MAKE) -C syn pnr-report BUILD=$(abspath $(BUILD))/pnr

# Gate-level reset check of a synthesized netlist (outside CI)
gates:
	$(MAKE) -C syn gates BUILD=$(abspath $(BUILD))/syn

gates-top:
	$(MAKE) -C syn gates-top BUILD=$(abspath $(BUILD))/syn

clean:
	rm -rf $(BUILD)
