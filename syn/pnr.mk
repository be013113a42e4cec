# =============================================================================
# pnr.mk : unit layout on ASAP7 with the OpenROAD flow
# =============================================================================

# The whole design is too large to route here, so each unit is laid out alone.
# eu_cfe and eu_fft are laid out with the reduced sizes of EU_REDUCED.
PNR_ALL     := eu_thr eu_job eu_pk eu_det eu_ct eu_nci eu_rd eu_wr eu_cfe eu_fft
PNR_UNITS   ?= $(PNR_ALL)
PNR_REDUCED ?= eu_cfe eu_fft
PNR_CORES   ?= 4
PNR_DIR     ?= $(abspath $(BUILD))/pnr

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

.PHONY: pnr $(addprefix pnr-,$(PNR_ALL))

# Every unit runs, and the target fails at the end if any unit failed
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "FAIL:$$failed"; exit 1; fi; \
	echo "PASS: $(PNR_UNITS)"

$(addprefix pnr-,$(PNR_ALL)): pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*
	cd $(PNR_DIR)/$* && /usr/bin/time -f 'Run time %e s, peak memory %M kB' -o run_time.txt \
	  $(PNR_FLOW) PNR_UNIT=$* \
	  PNR_DEFINES="$(if $(filter $*,$(PNR_REDUCED)),-D EU_REDUCED)" > flow.log 2>&1; \
	  status=$$?; cat run_time.txt; test $$status -eq 0 || { tail -n 30 flow.log; exit 1; }
	cd $(PNR_DIR)/$* && rm -f corners.rpt && echo '$(PNR_QUERY)' | \
	  $(PNR_FLOW) PNR_UNIT=$* PNR_DEFINES="$(if $(filter $*,$(PNR_REDUCED)),-D EU_REDUCED)" \
	  GUI_TIMING=1 open_final > query.log 2>&1
	syn/pnr/pnr_report.py $(PNR_DIR)/$* $*
