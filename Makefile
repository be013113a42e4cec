# =============================================================================
# Makefile : lint, tests and elaboration checks
# =============================================================================

SHELL := /bin/bash

BUILD    := build
FILELIST ?= rtl/eu.f
TOP      ?= eu_top
WAIVERS  := rtl/lint_waivers.vlt
MACROS   := syn/asap7_macros.sv
SEED     ?= 1

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

export BUILD

# =============================================================================
# Compiler cache
# =============================================================================

# Verilator's generated makefiles put OBJCACHE before every compile. The cache
# is shared by every build of this checkout, mutant copies included, and the
# base directory makes their paths relative, so equal files hit across copies.
# Generated headers are only seconds old when they are compiled, so their
# time stamps are not checked; their contents still are.
OBJCACHE          ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR        ?= $(abspath $(BUILD))/ccache
CCACHE_BASEDIR    ?= $(CURDIR)
CCACHE_NOHASHDIR  ?= 1
CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime

export OBJCACHE CCACHE_DIR CCACHE_BASEDIR CCACHE_NOHASHDIR CCACHE_SLOPPINESS

# =============================================================================
# Testbench build
# =============================================================================

PKG_RTL    := rtl/eu_pkg.sv rtl/common/eu_math_pkg.sv rtl/common/eu_bfp_pkg.sv
COMMON_RTL := $(sort $(filter-out %_pkg.sv,$(wildcard rtl/common/*.sv)))

TB_BUILD_JOBS ?= 4

# C++ optimisation of the model: TB_OPT for the evaluation code and the
# Verilator runtime, TB_OPT_SLOW for construction and the first settle, which
# run once
TB_OPT      ?= -O1
TB_OPT_SLOW ?= -O0

# Every generated file is compiled on its own, so a rebuild after a one-line
# change recompiles only the files that changed when ccache is in use
TB_FLAGS = --binary --assert --timing -Wall --timescale 1ns/1ps \
           --x-initial unique --x-assign unique --threads 1 --build-jobs $(TB_BUILD_JOBS) \
           --output-groups 0 -MAKEFLAGS OPT_FAST=$(TB_OPT) -MAKEFLAGS OPT_GLOBAL=$(TB_OPT) \
           -MAKEFLAGS OPT_SLOW=$(TB_OPT_SLOW) -Irtl/common $(WAIVERS)

TB_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Tests are built with line, branch and cover-point coverage, which make
# coverage merges (dv/coverage/coverage.mk). COVERAGE=0 builds without it.
COVERAGE ?= 1

# A test rule sets TB_TOP and TB_SRCS, and optionally TB_DEFINES, TB_INCLUDES
# and TB_ARGS (no single quotes), then runs $(VERILATOR_TEST) as its recipe.
VERILATOR_TEST = scripts/run_test.sh $@ sh -c '$(VERILATOR) $(TB_FLAGS) $(COV_FLAGS) $(TB_INCLUDES) \
  $(TB_DEFINES) --top-module $(TB_TOP) -Mdir $(BUILD)/$@/obj -o sim $(TB_SRCS) $(COV_SRCS) \
  && $(BUILD)/$@/obj/sim $(TB_RUN_FLAGS) $(COV_RUN) $(TB_ARGS)'

TESTS :=

include $(sort $(wildcard dv/*/test.mk dv/*/*/test.mk))
include $(wildcard syn/*.mk dv/mutants/*.mk dv/formal/*.mk dv/coverage/*.mk)

# =============================================================================
# Targets
# =============================================================================

.PHONY: all lint lint-verilator lint-slang lint-synth test elab elab-sim elab-synth \
        clean $(TESTS)

all: lint test elab

lint: lint-verilator lint-slang lint-synth

lint-verilator:
	$(VERILATOR) --lint-only -Wall --assert $(WAIVERS) --top-module $(TOP) -f $(FILELIST)

lint-slang:
	$(SLANG) --quiet -f $(FILELIST) --top $(TOP)

# Synthesis build, with assertions compiled out and RAMs on the ASAP7 macros
lint-synth:
	$(VERILATOR) --lint-only -Wall +define+SYNTHESIS +define+EU_ASAP7_MACROS $(WAIVERS) \
	  --top-module $(TOP) $(MACROS) -f $(FILELIST)
	$(SLANG) --quiet -D SYNTHESIS -D EU_ASAP7_MACROS $(MACROS) -f $(FILELIST) --top $(TOP)

# make -j starts the goals in order and comes back to a deferred one only after
# the last, so the model library is built first and the top-level testbench,
# the longest build, is the first goal
test:
	@$(MAKE) --no-print-directory $(VERIF_LIB) || true
	@$(MAKE) --no-print-directory -k $(VERIF_OBJ)/Vtb_top $(TESTS) || true
	@scripts/test_summary.sh $(TESTS)

elab: elab-sim elab-synth

ELAB_SIM   = read_slang -f $(FILELIST) --top $(TOP)
ELAB_SYNTH = read_slang -D EU_ASAP7_MACROS $(MACROS) -f $(FILELIST) --top $(TOP)
ELAB_CHECK = hierarchy -check -top $(TOP); script syn/elab.ys

elab-sim:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/sim.log \
	  -p '$(ELAB_SIM); write_rtlil $(BUILD)/elab/sim.il; $(ELAB_CHECK)'
	scripts/check_undriven.sh $(BUILD)/elab/sim.il

# The macro models carry the blackbox attribute, so they stay cells as in synthesis
elab-synth:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/synth.log \
	  -p '$(ELAB_SYNTH); write_rtlil $(BUILD)/elab/synth.il; $(ELAB_CHECK)'
	scripts/check_undriven.sh $(BUILD)/elab/synth.il

clean:
	rm -rf $(BUILD)
