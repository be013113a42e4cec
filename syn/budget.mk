# =============================================================================
# budget.mk : unit port budgets across eu_top
# =============================================================================

BUDGET_DIR     ?= $(abspath $(BUILD))/port_budget
BUDGET_NETLIST ?= $(abspath $(BUILD))/synth/eu_top.v

# Ports of one layout leaf as the flow elaborates it, with its logic removed
budget_params  = $(if $(call pnr_params,$1),-G $(word 1,$(call pnr_params,$1))=$(word 2,$(call pnr_params,$1)))
budget_defines = $(if $(filter $1,$(PNR_REDUCED)),-D EU_REDUCED) $(PNR_DEFINE_$1)
budget_ports   = $(YOSYS) -q -l $(BUDGET_DIR)/$1.log -p 'read_slang -D SYNTHESIS -D EU_ASAP7_MACROS \
  $(call budget_defines,$1) $(MACROS) --ignore-assertions -f $(FILELIST) --top $(call pnr_top,$1) \
  $(call budget_params,$1); hierarchy -top $(call pnr_top,$1); delete $(call pnr_top,$1)/c:* \
  $(call pnr_top,$1)/p:*; opt_clean -purge; hierarchy -top $(call pnr_top,$1); \
  write_verilog -noattr $(BUDGET_DIR)/$1.v'

BUDGET_ENV = EU_SYNTH_LIBS="$(SYNTH_LIBS)" EU_UNIT_SDC=syn/pnr/eu_unit.sdc EU_TOP_SDC=syn/eu_top.sdc \
  EU_BUDGET_NETLIST=$(BUDGET_NETLIST) EU_BUDGET_DIR=$(BUDGET_DIR) \
  EU_BUDGET_LEAVES="$(foreach leaf,$(PNR_LEAVES),$(leaf):$(call pnr_top,$(leaf)))"

.PHONY: port_budget

# Reads the netlist of make synth and fails when a connection between units
# does not fit in the period or the unit SDC leaves a port of a layout leaf
# unconstrained
port_budget:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(BUDGET_NETLIST) || { echo "run make synth first"; exit 1; }
	@rm -rf $(BUDGET_DIR) && mkdir -p $(BUDGET_DIR)
	@$(foreach leaf,$(PNR_LEAVES),$(call budget_ports,$(leaf)) || exit 1;)
	$(BUDGET_ENV) $(STA) -no_init -no_splash -exit syn/port_budget.tcl | tee $(BUDGET_DIR)/port_budget.rpt; \
	  exit $${PIPESTATUS[0]}
