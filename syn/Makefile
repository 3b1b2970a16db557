# =============================================================================
# Makefile : synthesis, timing and layout through the OpenROAD flow
# =============================================================================

SYN_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT_DIR  := $(abspath $(SYN_DIR)/..)
BUILD_DIR ?= $(ROOT_DIR)/build/syn

NUM_CH     ?= 32
COMMA      := ,

# A block row may name another file list in its settings (FILELIST=name.f),
# for the units of the host-attached variant
BLOCK_SETTINGS = $(if $(BLOCK),$(shell awk '$$1 == "$(BLOCK)" { print $$5 }' $(SYN_DIR)/blocks.txt))
BLOCK_FILELIST = $(patsubst FILELIST=%,%,$(filter FILELIST=%,$(subst $(COMMA), ,$(BLOCK_SETTINGS))))
FILELIST      ?= $(ROOT_DIR)/rtl/$(or $(BLOCK_FILELIST),bk_dtof_sensor.f)
PYTHON     ?= python3

# Yosys's ABC can hang when TMPDIR is a long path, so it is kept short
export TMPDIR    = /tmp
export NUM_CORES ?= $(shell nproc)

SHELL       := bash
.SHELLFLAGS := -o pipefail -c

PLATFORM := ihp-sg13g2
DESIGN   := bk_dtof_sensor

# -----------------------------------------------------------------------------
# Flow call
# -----------------------------------------------------------------------------

# $(1) build selection (NUM_CH=n or BLOCK=name), $(2) flow targets and
# settings, $(3) timing stage
flow = cd $(BUILD_DIR) && STA_STAGE=$(3) $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk \
  WORK_HOME=$(BUILD_DIR) \
  FILELIST=$(FILELIST) \
  $(1) \
  $(2)

reports = $(BUILD_DIR)/reports/$(PLATFORM)/$(DESIGN)/$(1)

BLOCK  ?=
BLOCKS := $(shell awk '!/^\#/ && NF { print $$1 }' $(SYN_DIR)/blocks.txt)

.PHONY: synth sta report pnr pnr-report block-diff clean check-flow

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "syn: FLOW_HOME is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "syn: no flow at $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(BUILD_DIR)

# -----------------------------------------------------------------------------
# Synthesis and timing at NUM_CH channels
# -----------------------------------------------------------------------------

# The revision of the RTL, with +dirty for changes in rtl/ or syn/, is
# written next to the netlist once the flow has made it. Make expands the
# recipe before its first line runs, so the revision is the one the flow
# started from, and a failed run leaves no revision behind.
REVISION = $(or $(shell cd $(ROOT_DIR) && git rev-parse --short HEAD 2>/dev/null),unknown)$(if \
  $(shell cd $(ROOT_DIR) && git status --porcelain rtl syn 2>/dev/null),+dirty)
revision_file = $(BUILD_DIR)/results/$(PLATFORM)/$(DESIGN)/ch$(NUM_CH)/revision.txt

synth: check-flow
	rm -f $(revision_file)
	$(call flow,NUM_CH=$(NUM_CH),synth)
	echo $(REVISION) > $(revision_file)
	$(MAKE) --no-print-directory sta report NUM_CH=$(NUM_CH)

sta: check-flow
	$(call flow,NUM_CH=$(NUM_CH),run RUN_SCRIPT=$(SYN_DIR)/sta.tcl RUN_LOG_NAME_STEM=1_9_sta,synth)

report:
	$(PYTHON) $(SYN_DIR)/report.py synth $(call reports,ch$(NUM_CH)) \
	  | tee $(call reports,ch$(NUM_CH))/summary.txt

# -----------------------------------------------------------------------------
# Layout, one block of blocks.txt at a time
# -----------------------------------------------------------------------------

# Without BLOCK every block is laid out in turn, and the run fails at the end
# if any block failed.
pnr: check-flow
ifeq ($(BLOCK),)
	status=0; for block in $(BLOCKS); do \
	  $(MAKE) --no-print-directory pnr BLOCK=$$block || status=1; \
	done; exit $$status
else
	$(call flow,BLOCK=$(BLOCK),finish)
	$(call flow,BLOCK=$(BLOCK),run RUN_SCRIPT=$(SYN_DIR)/sta.tcl RUN_LOG_NAME_STEM=6_9_sta,layout)
	$(MAKE) --no-print-directory pnr-report
endif

pnr-report:
	$(PYTHON) $(SYN_DIR)/report.py layout $(BUILD_DIR) $(or $(BLOCK),$(BLOCKS))

# -----------------------------------------------------------------------------
# Changes to a block since a layout run
# -----------------------------------------------------------------------------

# slang lists every file that the block's top module reads, packages
# included, and git compares them and the flow settings with revision REV. A
# run stands for a later revision only while this prints no change.
BLOCK_TOP    = $(shell awk '$$1 == "$(BLOCK)" { print $$2 }' $(SYN_DIR)/blocks.txt)
BLOCK_PARAMS = $(shell awk '$$1 == "$(BLOCK)" && $$3 != "-" { print $$3 }' $(SYN_DIR)/blocks.txt)
BLOCK_DEPS   = $(BUILD_DIR)/block_$(BLOCK).files
FLOW_FILES   = syn/config.mk syn/constraint.sdc syn/pdn.tcl syn/repair_limits.tcl syn/sta.tcl

block-diff:
	@test -n "$(BLOCK_TOP)" || { echo "syn: block-diff needs BLOCK, a row of blocks.txt"; exit 1; }
	@test -n "$(REV)" || { echo "syn: block-diff needs REV, the revision of the run"; exit 1; }
	@mkdir -p $(BUILD_DIR)
	cd $(ROOT_DIR)/rtl && slang --quiet -f $(FILELIST) --top $(BLOCK_TOP) \
	  $(addprefix -G ,$(subst $(COMMA), ,$(BLOCK_PARAMS))) -D BK_SG13G2_MACROS --ignore-unknown-modules \
	  --depfile-trim --Mall $(BLOCK_DEPS)
	@echo "syn: $(BLOCK) reads $$(wc -l < $(BLOCK_DEPS)) files, changes since $(REV):"
	@cd $(ROOT_DIR) && git diff --stat $(REV) HEAD -- $$(sed 's|^|rtl/|' $(BLOCK_DEPS)) $(FLOW_FILES) \
	  $$(awk '$$1 == "$(BLOCK)"' $(SYN_DIR)/blocks.txt | grep -o '[a-z_]*\.tcl' | sed 's|^|syn/|')
	@cd $(ROOT_DIR) && awk '$$1 == "$(BLOCK)"' syn/blocks.txt > $(BUILD_DIR)/block_$(BLOCK).row && \
	  git show $(REV):syn/blocks.txt | awk '$$1 == "$(BLOCK)"' | diff - $(BUILD_DIR)/block_$(BLOCK).row \
	  > /dev/null || echo "syn: the row of $(BLOCK) in blocks.txt changed since $(REV)"

clean:
	rm -rf $(BUILD_DIR)
