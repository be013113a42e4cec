# =============================================================================
# synth.mk : ASAP7 synthesis, area and timing of the full-size design
# =============================================================================

STA ?= sta

# SYNTH_TOP selects one unit for a quick area and timing look; the limits are
# checked only on eu_top
SYNTH_TOP  ?= eu_top
SYNTH_DIR  ?= $(abspath $(BUILD))/$(if $(filter eu_top,$(SYNTH_TOP)),synth,synth_$(SYNTH_TOP))
ASAP7_NLDM := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS  = $(wildcard $(ASAP7_NLDM)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*) \
              $(wildcard $(ASAP7_NLDM)/fake*.lib)

SYNTH_ENV = EU_SYNTH_DIR=$(SYNTH_DIR) EU_SYNTH_LIBS="$(SYNTH_LIBS)" \
            EU_SYNTH_SDC=syn/eu_top.sdc EU_SYNTH_NETLIST=$(SYNTH_DIR)/$(SYNTH_TOP).v \
            EU_SYNTH_TOP=$(SYNTH_TOP)

.PHONY: synth

# Area and timing are both reported before either failure ends the target
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	$(SYNTH_ENV) $(YOSYS) -q -l $(SYNTH_DIR)/synth.log -c syn/synth.tcl
	EU_SYNTH_TOP=$(SYNTH_TOP) syn/synth_report.py $(SYNTH_DIR)/stat.json $(SYNTH_DIR)/area.rpt $(SYNTH_LIBS); area=$$?; \
	$(SYNTH_ENV) $(STA) -no_init -no_splash -exit syn/sta.tcl | tee $(SYNTH_DIR)/timing.rpt; \
	timing=$${PIPESTATUS[0]}; \
	test $$area -eq 0 && test $$timing -eq 0
