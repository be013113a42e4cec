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
# Testbench build
# =============================================================================

PKG_RTL    := rtl/eu_pkg.sv
COMMON_RTL := $(sort $(wildcard rtl/common/*.sv))

TB_BUILD_JOBS ?= 4

TB_FLAGS := --binary --assert --timing -Wall --timescale 1ns/1ps \
            --x-initial unique --x-assign unique --threads 1 --build-jobs $(TB_BUILD_JOBS) \
            -CFLAGS -O2 -Irtl/common $(WAIVERS)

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

test:
	@$(MAKE) --no-print-directory -k $(TESTS) || true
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
