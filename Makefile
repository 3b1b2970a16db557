# =============================================================================
# Makefile : lint, test, elaboration, formal, mutants and synthesis
# =============================================================================

PYTHON ?= python3
JOBS   ?= $(shell nproc)

export TMPDIR ?= /tmp

.PHONY: all ci lint test elab formal mutants mutants-draw stats synth pnr clean

all: lint test elab

# per-landing checks, with the suite run once under coverage
ci: lint coverage elab formal mutants

lint:
	bash scripts/lint.sh

# PYTEST_ARGS adds options such as --durations=0 to a run
test:
	$(PYTHON) -m pytest dv -n $(JOBS) -q -p no:cacheprovider $(PYTEST_ARGS)

elab:
	bash scripts/elab.sh

formal:
	bash scripts/formal.sh

# The suite once more, built with line and user coverage, then the merged
# report of scripts/coverage.py. CI runs this in place of test, so the suite
# runs once, and a failed test still gets its report before the target fails.
.PHONY: coverage
coverage: COVERAGE_DIR = build/coverage
coverage:
	rm -rf $(COVERAGE_DIR)/data
	BK_COVERAGE_DIR=$(abspath $(COVERAGE_DIR))/data $(PYTHON) -m pytest dv -n $(JOBS) -q \
	  -p no:cacheprovider $(PYTEST_ARGS); status=$$?; \
	$(PYTHON) scripts/coverage.py $(COVERAGE_DIR)/data $(COVERAGE_DIR) && exit $$status

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

mutants-draw:
	$(PYTHON) scripts/mutants.py draw

# long model-only counts of false echoes and the target study, outside CI
stats:
	cd dv/model && $(PYTHON) -m bk_model.false_echo
	cd dv/model && $(PYTHON) -m bk_model.targets

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

# gate-level runs of the 8-channel netlist, outside CI
.PHONY: gls
gls:
	test -f build/syn/results/ihp-sg13g2/bk_dtof_sensor/ch8/1_2_yosys.v || $(MAKE) -C syn synth NUM_CH=8
	PYTHON=$(PYTHON) bash dv/gls/gls.sh

clean:
	rm -rf build
