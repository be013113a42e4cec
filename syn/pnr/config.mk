# =============================================================================
# config.mk : OpenROAD flow settings for one unit on ASAP7
# =============================================================================

# Set by syn/pnr.mk
#   EU_ROOT     repository root
#   PNR_UNIT    unit or part laid out, for example eu_job or eu_fft_stage4
#   PNR_TOP     module of the part, for example eu_fft_bfly
#   PNR_PARAMS  parameters of that module, for example Stage 4
#   PNR_DEFINES extra defines, for example -D EU_REDUCED

PNR_TOP ?= $(PNR_UNIT)

export PLATFORM           = asap7
export DESIGN_NAME        = $(PNR_TOP)
export DESIGN_NICKNAME    = $(PNR_UNIT)
export VERILOG_TOP_PARAMS = $(PNR_PARAMS)

# =============================================================================
# Sources
# =============================================================================

# Every file of rtl/eu.f is read, and slang elaborates the unit alone
EU_FILELIST := $(shell cd $(EU_ROOT) && awk '/^-f/ { while ((getline line < $$2) > 0) \
                 if (line !~ /^[+]/) print line; next } /^[^+]/ { print }' rtl/eu.f)

export VERILOG_FILES        = $(addprefix $(EU_ROOT)/,$(EU_FILELIST))
export VERILOG_INCLUDE_DIRS = $(EU_ROOT)/rtl/common
export VERILOG_DEFINES      = -D EU_ASAP7_MACROS $(PNR_DEFINES)
export SDC_FILE             = $(EU_ROOT)/syn/pnr/eu_unit.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     :=

# RAMs over 4,096 bits are macros behind the wrappers. The limit is raised so
# that eu_fft's twiddle ROM (256 x 48 bits), a constant table, is built as logic.
export SYNTH_MEMORY_MAX_BITS = 12288

# =============================================================================
# SRAM macros
# =============================================================================

# Black boxes from LEF and Liberty. The project's simulation models in
# syn/asap7_macros.sv are not read, only their module names.
EU_MACROS := $(shell sed -n 's/^module \([a-z0-9_]*\).*/\1/p' $(EU_ROOT)/syn/asap7_macros.sv)

export ADDITIONAL_LEFS = $(foreach macro,$(EU_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(EU_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# =============================================================================
# Corners
# =============================================================================

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# =============================================================================
# Cells
# =============================================================================

# The platform assigns its own list after this file is read, so the project's
# list is set with override to win over it.
EU_DONT_USE_FILE := $(EU_ROOT)/syn/dont_use.txt
EU_HASH          := \#
ifeq ($(wildcard $(EU_DONT_USE_FILE)),)
  $(error $(EU_DONT_USE_FILE) is missing)
endif
override export DONT_USE_CELLS := $(shell sed -e 's/$(EU_HASH).*//' $(EU_DONT_USE_FILE))

# =============================================================================
# Floorplan and placement
# =============================================================================

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.60
export MACRO_PLACE_HALO  = 2 2

# Hold is repaired with 20 ps to spare, because the routed parasitics move hold
# slack after the repair that follows global routing.
export HOLD_SLACK_MARGIN = 20

# Port delays follow the unit's clock tree, and hold repair may take more
# buffers than the resizer's default budget (see repair.tcl).
export EU_HOLD_BUFFERS     ?= 60
export PRE_CTS_TCL          = $(EU_ROOT)/syn/pnr/repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(EU_ROOT)/syn/pnr/repair.tcl
