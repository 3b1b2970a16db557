# =============================================================================
# config.mk : flow configuration for bk_dtof_sensor on IHP SG13G2
# =============================================================================

SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(DESIGN_CONFIG))))
ROOT_DIR := $(abspath $(SYN_DIR)/..)
RTL_DIR  := $(ROOT_DIR)/rtl
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# =============================================================================
# Design
# =============================================================================

NUM_CH   ?= 32
FILELIST ?= $(RTL_DIR)/bk_dtof_sensor.f

export DESIGN_NAME     = bk_dtof_sensor
export DESIGN_NICKNAME = bk_dtof_sensor
export PLATFORM        = ihp-sg13g2
export FLOW_VARIANT    = ch$(NUM_CH)

ifeq ($(wildcard $(FILELIST)),)
  $(error file list $(FILELIST) not found)
endif

# File list entries are relative to rtl/, comments and blank lines skipped
# One level of nested -f lists, resolved relative to rtl/
FILELIST_LINES := $(shell cd $(RTL_DIR) && awk '/^-f /{while ((getline line < $$2) > 0) print line; next} {print}' \
                    $(FILELIST) | sed -e 's|//.*||' -e 's|\#.*||')

FILELIST_OPTIONS := $(filter +% -%,$(FILELIST_LINES))
ifneq ($(filter-out +incdir+% +define+%,$(FILELIST_OPTIONS)),)
  $(error file list option $(filter-out +incdir+% +define+%,$(FILELIST_OPTIONS)) is not supported)
endif

export VERILOG_FILES        = $(addprefix $(RTL_DIR)/,$(filter-out +% -%,$(FILELIST_LINES)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(RTL_DIR)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(FILELIST_LINES))))
export VERILOG_DEFINES      = -D BK_SG13G2_MACROS \
  $(addprefix -D ,$(patsubst +define+%,%,$(filter +define+%,$(FILELIST_LINES))))
export VERILOG_TOP_PARAMS   = NUM_CH $(NUM_CH)
export SDC_FILE             = $(SYN_DIR)/constraint.sdc

# =============================================================================
# Synthesis
# =============================================================================

# The generic ABC pass of Yosys is skipped because it can turn adders into
# ripple chains. Every module is kept, so cells are counted per unit.
export SYNTH_HDL_FRONTEND      = slang
export SYNTH_ARGS              = -noabc
export SYNTH_HIERARCHICAL      = 1
export SYNTH_MINIMUM_KEEP_SIZE = 0
export SYNTH_MEMORY_MAX_BITS   = 4096

# =============================================================================
# SRAM macros
# =============================================================================

# The macros are the ones that the RAM wrappers instantiate
RAM_WRAPPERS := $(RTL_DIR)/common/bk_ram_1p.sv $(RTL_DIR)/common/bk_ram_2p.sv
SRAMS := $(sort $(shell grep -ho 'RM_IHPSG13_[12]P_[0-9]*x[0-9]*_c[0-9]_bm_bist' $(RAM_WRAPPERS)))

ifeq ($(SRAMS),)
  $(error no SRAM macro found in $(RAM_WRAPPERS))
endif
ifneq ($(filter-out $(notdir $(basename $(wildcard $(SRAM_DIR)/lef/*.lef))),$(SRAMS)),)
  $(error no LEF in the kit for $(filter-out $(notdir $(basename $(wildcard $(SRAM_DIR)/lef/*.lef))),$(SRAMS)))
endif

export ADDITIONAL_LEFS      += $(foreach m,$(SRAMS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS += $(foreach m,$(SRAMS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS  += $(foreach m,$(SRAMS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS += $(foreach m,$(SRAMS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_LIBS      += $(ADDITIONAL_TYP_LIBS)
export ADDITIONAL_GDS       += $(foreach m,$(SRAMS),$(SRAM_DIR)/gds/$(m).gds)

# =============================================================================
# Corners
# =============================================================================

# slow 1.08 V 125 C, fast 1.32 V -40 C (macros characterised at -55 C)
export CORNERS = slow fast

# Hold repair aims 0.2 ns past zero, which the constraint file leaves out
export HOLD_SLACK_MARGIN = 0.2

# =============================================================================
# Layout (make pnr, NUM_CH = 8)
# =============================================================================

# The macros (19 at 8 channels, about 4.7 mm2) make up most of the area, so
# utilisation is kept low enough to leave room for their halos and channels.
# The power ring needs a margin of 20 um inside the die edge.
export CORE_UTILIZATION ?= 40
export CORE_MARGIN      ?= 20
export PDN_TCL           = $(SYN_DIR)/pdn.tcl
export USE_FILL          = 1

# Decap cells break rule M1.b of the kit's DRC deck, so rows are filled with
# fill cells alone.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2
