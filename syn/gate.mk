# =============================================================================
# gate.mk : gate-level checks of the make synth netlist
# =============================================================================

IVERILOG ?= iverilog
VVP      ?= vvp

GATE_DIR     ?= $(abspath $(BUILD))/gate
GATE_NETLIST ?= $(abspath $(BUILD))/synth/eu_top.v
GATE_CELLS    = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v))
GATE_FLOPS    = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_*.v)
GATE_SIM_CELLS = $(filter-out $(GATE_FLOPS),$(GATE_CELLS)) $(abspath syn/gate/asap7_flops.v)

# Verilator build of the netlist, about 260,000 cells. Coverage and the
# checkers bound into the RTL units are left out, because the units' internal
# signals no longer exist. Verilator stays resident (about 5.3 GB) while it
# compiles, so the C++ is compiled one group of files at a time and without
# optimisation, which keeps the peak near 6 GB.
GATE_SIM_FLAGS = --build-jobs 1 --verilate-jobs 1 --output-groups 8 \
                 --output-split 8000 --output-split-cfuncs 1000 \
                 -Wno-lint -Wno-style -CFLAGS -O0

.PHONY: gate_sim gate_x gate-inputs

# The netlist comes from make synth, which is not rerun here
gate-inputs:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "$(GATE_NETLIST) is missing, run make synth first"; exit 1; }
	@test -n "$(GATE_CELLS)" || { echo "no ASAP7 RVT cell models in $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(GATE_DIR)
	@printf '%s\n' $(GATE_NETLIST) $(GATE_CELLS) $(abspath $(MACROS)) > $(GATE_DIR)/gate.f
	@printf '%s\n' $(GATE_NETLIST) $(GATE_SIM_CELLS) $(abspath $(MACROS)) > $(GATE_DIR)/gate_sim.f

# One top-level test on the netlist, with the testbench of the RTL tests.
# The cell models' specify blocks are ignored, so the netlist runs with zero
# delay and the flops start from random state.
gate_sim: gate-inputs
	syn/gate/flop_check.py $(GATE_NETLIST)
	@$(MAKE) --no-print-directory top_ca_small VERIF_RTL_F=$(GATE_DIR)/gate_sim.f \
	  VERIF_DIR=$(GATE_DIR)/verif BUILD=$(GATE_DIR) COVERAGE=0 TOP_BIND_SRC= \
	  TOP_BUILD_FLAGS="$(GATE_SIM_FLAGS)"

# Icarus keeps every flop and macro word at X until reset reaches it
gate_x: gate-inputs
	$(IVERILOG) -g2012 -o $(GATE_DIR)/gate_x.vvp -s eu_gate_x_tb \
	  -f $(GATE_DIR)/gate.f syn/gate/eu_gate_x_tb.sv > $(GATE_DIR)/gate_x_build.log 2>&1 \
	  || { tail -n 20 $(GATE_DIR)/gate_x_build.log; exit 1; }
	@BUILD=$(GATE_DIR) scripts/run_test.sh gate_x $(VVP) -n $(GATE_DIR)/gate_x.vvp
