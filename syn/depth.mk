# =============================================================================
# depth.mk : logic levels in front of a unit's outputs
# =============================================================================

.PHONY: output_depth

# Reads the netlist of make synth with the same SYNTH_TOP
output_depth:
	@test -f $(SYNTH_DIR)/$(SYNTH_TOP).v || { echo "run make synth SYNTH_TOP=$(SYNTH_TOP) first"; exit 1; }
	$(SYNTH_ENV) $(STA) -no_init -no_splash -exit syn/output_depth.tcl | tee $(SYNTH_DIR)/output_depth.rpt
