# =============================================================================
# config.mk : flow configuration for bk_dtof_sensor on IHP SG13G2
# =============================================================================

COMMA    := ,
SYN_DIR  := $(patsubst %/,%,$(dir $(abspath $(DESIGN_CONFIG))))
ROOT_DIR := $(abspath $(SYN_DIR)/..)
RTL_DIR  := $(ROOT_DIR)/rtl
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

# =============================================================================
# Design
# =============================================================================

NUM_CH   ?= 32
FILELIST ?= $(RTL_DIR)/bk_dtof_sensor.f
BLOCK    ?=

export DESIGN_NICKNAME = bk_dtof_sensor
export PLATFORM        = ihp-sg13g2

# A layout block is one unit taken from blocks.txt. Its row gives the top
# module, its parameters (comma separated, - for none) and either the
# utilisation in percent or, for a block limited by its pins, the side of
# its square core in um. An optional fifth field holds flow settings of the
# block alone (comma separated), which config.mk applies last.
ifeq ($(BLOCK),)
  export DESIGN_NAME        = bk_dtof_sensor
  export FLOW_VARIANT       = ch$(NUM_CH)
  export VERILOG_TOP_PARAMS = NUM_CH $(NUM_CH)
else
  BLOCK_ROW := $(shell awk '$$1 == "$(BLOCK)"' $(SYN_DIR)/blocks.txt)
  ifeq ($(filter 4 5,$(words $(BLOCK_ROW))),)
    $(error block $(BLOCK) has no row of four or five fields in blocks.txt)
  endif
  export DESIGN_NAME        = $(word 2,$(BLOCK_ROW))
  export FLOW_VARIANT       = block_$(BLOCK)
  export VERILOG_TOP_PARAMS = $(subst =, ,$(subst $(COMMA), ,$(filter-out -,$(word 3,$(BLOCK_ROW)))))
  BLOCK_SIZE := $(word 4,$(BLOCK_ROW))
  ifeq ($(patsubst %um,,$(BLOCK_SIZE)),)
    CORE_SIDE := $(patsubst %um,%,$(BLOCK_SIZE))
    export CORE_AREA = 20 20 $(shell echo $$(( $(CORE_SIDE) + 20 ))) $(shell echo $$(( $(CORE_SIDE) + 20 )))
    export DIE_AREA  = 0 0 $(shell echo $$(( $(CORE_SIDE) + 40 ))) $(shell echo $$(( $(CORE_SIDE) + 40 )))
  else
    export CORE_UTILIZATION = $(BLOCK_SIZE)
  endif
endif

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
# Layout (make pnr BLOCK=<name>)
# =============================================================================

# Utilisation or core size comes from the block's row. Blocks with SRAM
# macros keep utilisation at 40 % or less to leave room for the macro halos
# and channels. The power ring needs a margin of 20 um inside the die edge
# and a core of 100 um or more, which sets the size of the smallest block.
export CORE_MARGIN ?= 20

# Several blocks carry 2,000 to 6,000 port bits, so pins may sit on
# adjacent tracks to keep the die from growing for them alone.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export PDN_TCL           = $(SYN_DIR)/pdn.tcl
export PRE_CTS_TCL          = $(SYN_DIR)/repair_limits.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_DIR)/repair_limits.tcl
export USE_FILL          = 1

# Decap cells break rule M1.b of the kit's DRC deck, so rows are filled with
# fill cells alone.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# =============================================================================
# Block settings
# =============================================================================

$(foreach setting,$(subst $(COMMA), ,$(word 5,$(BLOCK_ROW))),$(eval export $(setting)))
