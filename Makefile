# =============================================================================
# Makefile : lint, test, elaboration, formal, mutants and synthesis
# =============================================================================

PYTHON ?= python3
JOBS   ?= $(shell nproc)

export TMPDIR ?= /tmp

.PHONY: all ci lint test elab formal mutants mutants-draw planted stats synth pnr clean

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

# deliberate test bugs of dv/mutants/planted.tsv, outside CI
planted:
	$(PYTHON) scripts/mutants.py run --table dv/mutants/planted.tsv --jobs $(JOBS)

# long model-only counts of false echoes and the target study, outside CI
stats:
	cd dv/model && $(PYTHON) -m bk_model.false_echo
	cd dv/model && $(PYTHON) -m bk_model.targets

synth:
	$(MAKE) -C syn synth

pnr:
	$(MAKE) -C syn pnr

# -----------------------------------------------------------------------------
# Gate-level runs of the 8-channel netlist, outside CI
# -----------------------------------------------------------------------------

BUILD ?= build

GLS_RESULTS := $(BUILD)/syn/results/ihp-sg13g2/bk_dtof_sensor/ch8
GLS_NETLIST := $(GLS_RESULTS)/1_2_yosys.v

# an rtl/ file list, then its entries and those of the lists it includes
rtl_list = rtl/$(1) $(foreach entry,$(shell sed -e 's|//.*||' -e 's|^ *-f  *|-f:|' rtl/$(1)),\
  $(if $(filter -f:%,$(entry)),$(call rtl_list,$(patsubst -f:%,%,$(entry))),\
  $(if $(filter +% -%,$(entry)),,rtl/$(entry))))

# The flow rebuilds its netlist only for newer RTL or SDC files, so the old
# results of the synthesis step are removed to make it run again.
$(GLS_NETLIST): $(call rtl_list,bk_dtof_sensor.f) syn/config.mk syn/constraint.sdc
	rm -f $(GLS_RESULTS)/1_*
	$(MAKE) -C syn synth NUM_CH=8 BUILD_DIR=$(abspath $(BUILD))/syn

.PHONY: gls
gls: $(GLS_NETLIST)
	GLS_NETLIST=$(abspath $(GLS_NETLIST)) BK_BUILD_ROOT=$(abspath $(BUILD)) \
	  PYTHON=$(PYTHON) bash dv/gls/gls.sh

clean:
	rm -rf build
