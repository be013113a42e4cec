# =============================================================================
# pnr.mk : unit layout on ASAP7 with the OpenROAD flow
# =============================================================================

# The whole design is too large to route here, so each unit is laid out alone.
# eu_cfe and eu_fft are laid out whole in the reduced build of EU_REDUCED
# (RefMax 8, 64 points), and again at full size: eu_fft by its parts and
# eu_cfe whole at RefMax 32. PNR_UNITS can name a subset of either list.
PNR_ALL     := eu_thr eu_job eu_pk eu_det eu_ct eu_nci eu_rd eu_wr eu_cfe eu_fft eu_ang eu_cm eu_dar
PNR_FULL    := eu_fft_parts eu_cfe32
PNR_UNITS   ?= $(PNR_ALL) $(PNR_FULL)
PNR_REDUCED ?= eu_cfe eu_fft
PNR_CORES   ?= 4
PNR_DIR     ?= $(abspath $(BUILD))/pnr

# =============================================================================
# Parts
# =============================================================================

# eu_fft at 512 points is several times what routes here, so each instance
# below eu_fft is also laid out alone with the parameters it has in eu_fft at
# full size (make pnr-eu_fft_parts).
FFT_STAGES := 0 1 2 3 4 5 6 7 8
FFT_DELAYS := 1 2 4 8 16 32 64 128

PNR_PARTS_eu_fft_parts := eu_fft_window $(addprefix eu_fft_stage,$(FFT_STAGES)) \
                          $(addprefix eu_fft_delay,$(FFT_DELAYS)) eu_fft_dcw

# eu_cfe_list holds the worst path of make synth. At full size (RefMax 64,
# 63,899 cells after the flow's synthesis) its layout needs more memory than
# the machine's 24 GB, judging by the peaks of eu_nci and eu_ct, so it is laid
# out at RefMax 32 (EU_REFMAX32), whose sorted-list update at N = 64 has the
# fan-out that the reduced build's RefMax 8 does not.
PNR_EXTRA := eu_cfe_list eu_cfe32
PNR_DEFINE_eu_cfe_list := -D EU_REFMAX32

# eu_cfe whole at RefMax 32 times the sorted-list update as built, from its
# launching register through the list into eu_cfe_rank. eu_cfe_list alone has
# an input-to-output path through the list that eu_top does not have.
PNR_DEFINE_eu_cfe32 := -D EU_REFMAX32

PNR_SPLIT  := eu_fft_parts
PNR_LEAVES := $(PNR_ALL) $(PNR_EXTRA) $(PNR_PARTS_eu_fft_parts)

# module laid out for a part, and its parameters
pnr_top    = $(strip $(if $(filter eu_fft_stage%,$1),eu_fft_bfly, \
                     $(if $(filter eu_fft_delay%,$1),eu_fft_commutator, \
                     $(if $(filter eu_cfe32,$1),eu_cfe,$1))))
pnr_params = $(strip $(if $(filter eu_fft_stage%,$1),Stage $(1:eu_fft_stage%=%), \
                     $(if $(filter eu_fft_delay%,$1),Delay $(1:eu_fft_delay%=%))))

# Floorplan settings that differ from config.mk, each with its reason
#   PNR_UTILIZATION_<part>  core utilization in percent
#   PNR_DENSITY_<part>      placement density
#   PNR_HALO_<part>         macro halo, x and y in um
#   PNR_HOLD_BUFFERS_<part> hold-repair buffer budget, percent of the cells
#   PNR_SETUP_MARGIN_<part> setup slack kept in timing repair, ps
pnr_floorplan = $(if $(PNR_UTILIZATION_$1),CORE_UTILIZATION=$(PNR_UTILIZATION_$1)) \
                $(if $(PNR_DENSITY_$1),PLACE_DENSITY=$(PNR_DENSITY_$1)) \
                $(if $(PNR_HALO_$1),MACRO_PLACE_HALO="$(PNR_HALO_$1)") \
                $(if $(PNR_HOLD_BUFFERS_$1),EU_HOLD_BUFFERS=$(PNR_HOLD_BUFFERS_$1)) \
                $(if $(PNR_SETUP_MARGIN_$1),SETUP_SLACK_MARGIN=$(PNR_SETUP_MARGIN_$1))

# One register-file macro (28 and 33.6 um tall) is nearly all of these parts,
# so the square core that 40 percent gives is shorter than the macro.
PNR_UTILIZATION_eu_fft_delay64  := 15
PNR_UTILIZATION_eu_fft_delay128 := 15

# In these parts the input pairs go straight to the data pins of one small
# register file, and the hold padding of those pins takes more buffers than
# 60 percent of their few hundred cells.
PNR_HOLD_BUFFERS_eu_fft_delay8  := 100
PNR_HOLD_BUFFERS_eu_fft_delay16 := 100
PNR_HOLD_BUFFERS_eu_fft_delay32 := 100

# eu_fft_delay32's swap select fans out to 64 output multiplexers, and
# detailed routing took 17.7 ps from the +3.2 ps that timing repair left
# after global routing on that path.
PNR_SETUP_MARGIN_eu_fft_delay32 := 40

# eu_fft whole in the reduced build routed with no overflow at the default
# density, but the incremental global route after timing repair then stopped
# on congestion (GRT-0232), so its cells are spread further.
PNR_DENSITY_eu_fft := 0.50

# eu_cm has 2,574 ports, mostly its bank request and read ports, and the core
# that 40 percent gives has a perimeter of 240 um, where they need 247 um.
PNR_UTILIZATION_eu_cm := 30

# The macro halo is also a placement blockage. With the 2-um halo of
# config.mk the placer set a row of eu_nci's banks with their halos meeting
# across the core, and a clock-tree buffer among them found no legal site
# within reach of the legalizer. The 3-um halo gives a floorplan in which
# every buffer is placed.
PNR_HALO_eu_nci := 3 3

# With the loan of all 32 banks, hold repair after the clock tree stopped at
# the budget of 60 percent (27,985 buffers) with 2,726 input paths still
# short of padding, so eu_nci gets the whole cell count as its budget.
PNR_HOLD_BUFFERS_eu_nci := 100

# =============================================================================
# Flow
# =============================================================================

# Read back from the routed design with the flow's own loader: the worst slack
# at each corner, and the signal nets that carry no wire.
PNR_QUERY = set out [open corners.rpt w]; \
  foreach corner {WC BC} { foreach check {max min} { \
    puts $$out "slack $$corner $$check [worst_slack -corner $$corner -$$check]" } }; \
  set unrouted 0; \
  foreach net [[ord::get_db_block] getNets] { \
    if {[$$net isSpecial] || [$$net getITermCount] + [$$net getBTermCount] < 2} continue; \
    if {[$$net getWire] eq "NULL"} { incr unrouted } }; \
  puts $$out "unrouted $$unrouted"; close $$out

PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/pnr/config.mk) EU_ROOT=$(CURDIR) NUM_CORES=$(PNR_CORES)

pnr_args = PNR_UNIT=$1 PNR_TOP=$(call pnr_top,$1) PNR_PARAMS="$(call pnr_params,$1)" \
  PNR_DEFINES="$(if $(filter $1,$(PNR_REDUCED)),-D EU_REDUCED) $(PNR_DEFINE_$1)" \
  $(call pnr_floorplan,$1)

.PHONY: pnr $(addprefix pnr-,$(PNR_SPLIT) $(PNR_LEAVES))

# Every unit runs, and the target fails at the end if any unit failed
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL:$$failed"; exit 1; fi; \
	echo "PASS: $(PNR_UNITS)"

# A split unit runs every part, then checks them together. A part whose run
# stops before its folder is cleared would leave the reports of an older run,
# so a failed part fails the target whatever the reports say.
$(addprefix pnr-,$(PNR_SPLIT)): pnr-%:
	@failed=""; \
	for part in $(PNR_PARTS_$*); do \
	  $(MAKE) --no-print-directory pnr-$$part || failed="$$failed $$part"; \
	done; \
	syn/pnr/pnr_report.py $(PNR_DIR) $(PNR_PARTS_$*); report=$$?; \
	if [ -n "$$failed" ]; then echo "FAIL:$$failed"; exit 1; fi; \
	exit $$report

# PNR_RESUME=1 continues a stopped run from its last saved step
$(addprefix pnr-,$(PNR_LEAVES)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@$(if $(PNR_RESUME),test -d $(PNR_DIR)/$*,rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*)
	cd $(PNR_DIR)/$* && /usr/bin/time -f 'Run time %e s, peak memory %M kB' -o run_time.txt \
	  $(PNR_FLOW) $(call pnr_args,$*) > flow.log 2>&1; \
	  status=$$?; cat run_time.txt; test $$status -eq 0 || { tail -n 30 flow.log; exit 1; }
	cd $(PNR_DIR)/$* && rm -f corners.rpt && echo '$(PNR_QUERY)' | \
	  $(PNR_FLOW) $(call pnr_args,$*) GUI_TIMING=1 open_final > query.log 2>&1
	syn/pnr/pnr_report.py $(PNR_DIR) $*
