# =============================================================================
# coverage.mk : coverage build flags and the coverage check
# =============================================================================

# Every Verilator test writes $(BUILD)/<test>/coverage.dat when built with
# COVERAGE=1, the default. make coverage merges the data that make test left
# and fails if any test's data is missing or older than the sources.

COV_DIR  := $(BUILD)/coverage
COV_SV   := $(sort $(wildcard dv/coverage/*.sv))
COV_UNIT := dv/coverage/eu_fifo_cov.sv dv/coverage/eu_det_cov.sv dv/coverage/eu_ring_cov.sv
COV_ANG  := dv/coverage/eu_ang_in_cov.sv dv/coverage/eu_ang_eng_cov.sv
COV_CM   := dv/coverage/eu_cm_cov.sv
COV_DAR  := dv/coverage/eu_dar_cov.sv

ifeq ($(COVERAGE),1)
COV_FLAGS    := --coverage-line --coverage-user -Wno-UNOPTFLAT dv/coverage/coverage.vlt
COV_TOP_SRCS := $(COV_SV)
# The job's configuration, error and abort points count only where the whole
# block runs the job, so the unit tests leave them out
COV_SRCS     := $(COV_UNIT)
COV_RUN       = +verilator+coverage+file+$(BUILD)/$@/coverage.dat
# tb_ang names its eu_ang as eu_top does, so its angle points count with the
# top-level tests'. tb_ang_eng holds the engine under another name and does
# not take them.
tb_ang: COV_SRCS = $(COV_UNIT) $(COV_ANG)
# tb_cm names its eu_cm as eu_top does too. It leaves out the CM_COMB points,
# which count only where eu_thr applies the combination.
tb_cm: COV_SRCS = $(COV_UNIT) $(COV_CM)
tb_cm: COV_FLAGS += +define+EU_CM_COV_UNIT
# tb_dar names its eu_dar u_dut, which counts as eu_top's u_dar. The abort
# and error points by state need eu_job and stay with the top-level tests.
tb_dar: COV_SRCS = $(COV_UNIT) $(COV_DAR)
endif

# The top-level build follows the switch and the cover points
COV_STAMP := $(VERIF_DIR)/coverage.flag
$(shell mkdir -p $(VERIF_DIR) && (echo $(COVERAGE) | cmp -s - $(COV_STAMP) || echo $(COVERAGE) > $(COV_STAMP)))

$(VERIF_OBJ)/Vtb_top: $(COV_STAMP) $(COV_SV) dv/coverage/coverage.vlt

# Tests run by Verilator on the instrumented builds, which are the tests that
# leave coverage data
COV_TESTS = $(filter-out stats_% model_selftest bfp_quality bfp_quality_angle top_reduced_%,$(TESTS))

.PHONY: coverage

coverage:
	@python3 dv/coverage/cov_report.py --build $(BUILD) --out $(COV_DIR) $(COV_TESTS)
