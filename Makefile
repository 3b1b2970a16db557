# =============================================================================
# Makefile : lint, test, elaboration, formal, mutants and synthesis
# =============================================================================

PYTHON ?= python3
JOBS   ?= $(shell nproc)

export TMPDIR ?= /tmp

.PHONY: all ci lint test elab formal mutants mutants-draw stats synth pnr clean

all: lint test elab

# per-landing checks
ci: lint test elab formal mutants

lint:
	bash scripts/lint.sh

test:
	$(PYTHON) -m pytest dv -n $(JOBS) -q -p no:cacheprovider

elab:
	bash scripts/elab.sh

formal:
	bash scripts/formal.sh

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

clean:
	rm -rf build
