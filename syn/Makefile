# =============================================================================
# Makefile : synthesis, timing and layout through the OpenROAD flow
# =============================================================================

SYN_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT_DIR  := $(abspath $(SYN_DIR)/..)
BUILD_DIR ?= $(ROOT_DIR)/build/syn

NUM_CH     ?= 32
PNR_NUM_CH ?= 8
FILELIST   ?= $(ROOT_DIR)/rtl/bk_dtof_sensor.f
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

# $(1) channel count, $(2) flow targets and settings, $(3) timing stage
flow = cd $(BUILD_DIR) && STA_STAGE=$(3) $(MAKE) --no-print-directory \
  -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(SYN_DIR)/config.mk \
  WORK_HOME=$(BUILD_DIR) \
  FILELIST=$(FILELIST) \
  NUM_CH=$(1) \
  $(2)

reports = $(BUILD_DIR)/reports/$(PLATFORM)/$(DESIGN)/ch$(1)

.PHONY: synth sta report pnr pnr-report clean check-flow

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "syn: FLOW_HOME is not set"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "syn: no flow at $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(BUILD_DIR)

# -----------------------------------------------------------------------------
# Synthesis and timing at NUM_CH channels
# -----------------------------------------------------------------------------

synth: check-flow
	$(call flow,$(NUM_CH),synth)
	$(MAKE) --no-print-directory sta report NUM_CH=$(NUM_CH)

sta: check-flow
	$(call flow,$(NUM_CH),run RUN_SCRIPT=$(SYN_DIR)/sta.tcl RUN_LOG_NAME_STEM=1_9_sta,synth)

report:
	$(PYTHON) $(SYN_DIR)/report.py $(call reports,$(NUM_CH)) \
	  | tee $(call reports,$(NUM_CH))/summary.txt

# -----------------------------------------------------------------------------
# Layout at PNR_NUM_CH channels
# -----------------------------------------------------------------------------

pnr: check-flow
	$(call flow,$(PNR_NUM_CH),finish)
	$(call flow,$(PNR_NUM_CH),run RUN_SCRIPT=$(SYN_DIR)/sta.tcl RUN_LOG_NAME_STEM=6_9_sta,layout)
	$(MAKE) --no-print-directory pnr-report

pnr-report:
	$(PYTHON) $(SYN_DIR)/report.py --layout $(call reports,$(PNR_NUM_CH)) \
	  | tee $(call reports,$(PNR_NUM_CH))/layout_summary.txt

clean:
	rm -rf $(BUILD_DIR)
