# =============================================================================
# test.mk : model self-test and top-level tests
# =============================================================================

VERIF_DIR    ?= build/verif
VERIF_OBJ    := $(VERIF_DIR)/obj
VERIF_RTL_F  ?= rtl/eu.f
VERIF_SEED   ?= 1
VERILATOR    ?= verilator

MODEL_SRC    := dv/model/eu_mem.c dv/model/eu_model.c dv/model/eu_gen.c dv/model/eu_mc.c \
                dv/model/eu_case.c dv/model/eu_dar.c dv/model/eu_bfp.c
MODEL_HDR    := $(wildcard dv/model/*.h) include/eu_regs.h dv/model/eu_case_corner.c \
                dv/model/eu_case_random.c dv/model/eu_case_review.c dv/model/eu_case_cover.c \
                dv/model/eu_case_sweep.c dv/model/eu_case_ang.c \
                dv/model/eu_case_ring4k.c dv/model/eu_case_ang_abort.c dv/model/eu_case_cm.c \
                dv/model/eu_case_cm_stress.c dv/model/eu_case_cm_close.c dv/model/eu_case_dar.c
MODEL_CFLAGS := -O2 -Wall -Wextra -Iinclude -Idv/model
TOP_TB_SRC       := dv/top/tb_dpi_pkg.sv dv/top/tb_axi_mem.sv dv/top/tb_top.sv

# Checkers bound into the RTL units, left out of the gate-level build
TOP_BIND_SRC     := $(addprefix dv/formal/,eu_fifo_sva.sv eu_rr_arb_sva.sv eu_rd_sva.sv eu_wr_sva.sv \
                      eu_job_sva.sv eu_nci_sva.sv eu_ang_sva.sv eu_ang_eng_sva.sv eu_cm_sva.sv \
                      eu_loan_sva.sv eu_dar_sva.sv eu_det_share_sva.sv)
TOP_BIND_SRC     += dv/top/eu_loan_check.sv dv/top/eu_drain_check.sv
# The top-level tests are long runs of one build, so its evaluation code keeps
# TOP_OPT while the code that runs once follows TB_OPT_SLOW
TOP_OPT          ?= -O2
TOP_BUILD_FLAGS  ?= -j 3 -MAKEFLAGS OPT_FAST=$(TOP_OPT) -MAKEFLAGS OPT_GLOBAL=$(TOP_OPT) \
                    -MAKEFLAGS OPT_SLOW=$(TB_OPT_SLOW)

TOP_TB_DEPS      := $(TOP_TB_SRC) $(TOP_BIND_SRC) dv/top/eu_regs.svh dv/top/tb_random.svh dv/top/tb_sweep.svh dv/top/tb_ring4k.svh \
                    dv/top/tb_ang_abort.svh dv/top/tb_cm.svh dv/top/tb_cm_stress.svh dv/top/tb_cm_close.svh dv/top/tb_dar.svh $(MODEL_SRC) dv/model/eu_dpi.c $(MODEL_HDR) \
                $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null) \
                $(VERIF_RTL_F)

TOP_TESTS    := ca_small go_so fft_d32 fft_d512 partial_packed unaligned_start \
                pass_select config_fail apb_regs reset_mid err_ring err_records \
                abort_mid overflow snapshots edge_mirror edge_oneside ordered_modes \
                slices scale_inv perf_aligned perf_unaligned perf_d512 edge_cut_self \
                abort_err false_alarm abort_phases doppler_wrap tie_sums overflow_tile \
                abort_writes err_writes win_load abort_aw_held row_runs abort_window \
                range_cross range_cross_both abort_states snap_hold \
                abort_sweep err_last_write

.PHONY: model_selftest top-build $(addprefix top_,$(TOP_TESTS))

# =============================================================================
# Model self-test
# =============================================================================

$(VERIF_DIR)/eu_selftest: $(MODEL_SRC) dv/model/eu_selftest.c $(MODEL_HDR)
	@mkdir -p $(@D)
	gcc $(MODEL_CFLAGS) -o $@ $(MODEL_SRC) dv/model/eu_selftest.c -lm

TESTS += model_selftest

model_selftest: $(VERIF_DIR)/eu_selftest
	@scripts/run_test.sh $@ $<

# =============================================================================
# Top-level tests, one Verilator build selected by +TEST
# =============================================================================

# The model is C, so it is compiled by gcc into a library rather than by
# Verilator, which would compile it as C++.
VERIF_LIB    := $(VERIF_DIR)/libeu_model.a
VERIF_EXTRA  ?=
SVDPI_INC    := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd

$(VERIF_LIB): $(MODEL_SRC) dv/model/eu_dpi.c $(MODEL_HDR) $(VERIF_EXTRA)
	@rm -rf $(VERIF_DIR)/lib && mkdir -p $(VERIF_DIR)/lib
	cd $(VERIF_DIR)/lib && gcc -O2 -Wall -Wextra -I$(abspath include) -I$(abspath dv/model) \
	  -I$(SVDPI_INC) -c $(abspath $(MODEL_SRC) dv/model/eu_dpi.c $(VERIF_EXTRA))
	rm -f $@ && ar rcs $@ $(VERIF_DIR)/lib/*.o

# Verilator's own make does not see the model library, so the binary is
# removed first to have it linked again after a change of the model alone
$(VERIF_OBJ)/Vtb_top: $(TOP_TB_DEPS) $(VERIF_LIB)
	@mkdir -p $(VERIF_OBJ)
	rm -f $@
	$(VERILATOR) --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
	  --x-initial unique --x-assign unique --top-module tb_top \
	  -Mdir $(VERIF_OBJ) -o Vtb_top -f $(VERIF_RTL_F) -Idv/top $(COV_FLAGS) \
	  $(TOP_TB_SRC) $(TOP_BIND_SRC) $(COV_TOP_SRCS) $(abspath $(VERIF_LIB)) $(TOP_BUILD_FLAGS) -LDFLAGS -lm \
	  > $(VERIF_DIR)/build.log 2>&1 || (tail -40 $(VERIF_DIR)/build.log; exit 1)

top-build: $(VERIF_OBJ)/Vtb_top

TESTS += $(addprefix top_,$(TOP_TESTS))

$(addprefix top_,$(TOP_TESTS)): top_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=$* +SEED=$(VERIF_SEED) \
	  +verilator+seed+$(VERIF_SEED) +verilator+rand+reset+2 $(COV_RUN)

# =============================================================================
# Constrained-random rings, one target per fixed seed
# =============================================================================

RANDOM_SEEDS := 1 2 3 4
RANDOM_TESTS := $(addprefix top_random_,$(RANDOM_SEEDS))

.PHONY: $(RANDOM_TESTS)

TESTS += $(RANDOM_TESTS)

$(RANDOM_TESTS): top_random_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=random +SEED=$* \
	  +verilator+seed+$* +verilator+rand+reset+2 $(COV_RUN)

# =============================================================================
# Angle estimation
# =============================================================================

# Rings of 256-byte descriptors with ANG_EN, 32-byte records and channel
# tables, each job compared with the model. make list-ang-tests names them.
TOP_ANG_TESTS := ang_formats ang_grids ang_modes ang_table ang_latency ang_errors \
                 ang_overflow ang_reset ang_abort_sweep ang_perf ang_abort_engine \
                 ang_ring_4k
ANG_RANDOM_SEEDS := 1 2 3 4
ANG_TESTS := $(addprefix top_,$(TOP_ANG_TESTS)) $(addprefix top_ang_random_,$(ANG_RANDOM_SEEDS))

.PHONY: $(ANG_TESTS) list-ang-tests ang_perf

TESTS += $(ANG_TESTS)

$(addprefix top_,$(TOP_ANG_TESTS)): top_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=$* +SEED=$(VERIF_SEED) \
	  +verilator+seed+$(VERIF_SEED) +verilator+rand+reset+2 $(COV_RUN)

$(addprefix top_ang_random_,$(ANG_RANDOM_SEEDS)): top_ang_random_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=ang_random +SEED=$* \
	  +verilator+seed+$* +verilator+rand+reset+2 $(COV_RUN)

list-ang-tests:
	@echo $(ANG_TESTS)

# Cycles per detection of the range pass with ANG_EN and SNAP_EN against
# SNAP_EN alone at C = 192: the requirements' memory model with a 4 x 64 grid
# (limit +10%), then a fixed read latency of 120 and the 4 x 128 grid
ANG_PERF_RUNS := ang_perf ang_perf_fixed ang_perf_wide

.PHONY: $(addprefix top_,$(filter-out ang_perf,$(ANG_PERF_RUNS)))

$(addprefix top_,$(filter-out ang_perf,$(ANG_PERF_RUNS))): top_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=$* +SEED=$(VERIF_SEED) \
	  +verilator+seed+$(VERIF_SEED) +verilator+rand+reset+2 $(COV_RUN)

ang_perf: $(addprefix top_,$(ANG_PERF_RUNS))
	@grep -h '^ANG PERF' $(addprefix $(BUILD)/top_,$(addsuffix /test.log,$(ANG_PERF_RUNS)))

# The window abort ring again from another random initial state, which once
# exposed an estimator assertion that read stale list ranks outside a step
.PHONY: top_abort_window_init2

TESTS += top_abort_window_init2

top_abort_window_init2: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=abort_window +SEED=$(VERIF_SEED) \
	  +verilator+seed+2 +verilator+rand+reset+2 $(COV_RUN)

# =============================================================================
# Clutter-map CFAR
# =============================================================================

# Rings of 256-byte descriptors with CM_EN, each job compared with the model,
# the clutter maps included. The random rings are the angle rings with map
# fields drawn as well.
TOP_CM_TESTS   := cm_frames cm_inplace cm_comb cm_edges cm_ang cm_overflow cm_errors \
                  cm_abort_sweep cm_switch cm_slices cm_d32_peak cm_validation cm_reset \
                  cm_stall cm_stall_snap cm_stall_err cm_stall_rows
# Errors and aborts placed by map beat, odd rows at every CM_COMB, and the
# ordering of the completion behind held writes at the end of the Doppler pass
TOP_CM_TESTS   += cm_err_sweep cm_comb_odd dc_drain
CM_RANDOM_SEEDS := 1 2
CM_TESTS       := $(addprefix top_,$(TOP_CM_TESTS)) $(addprefix top_cm_random_,$(CM_RANDOM_SEEDS))

# Cycles of the range pass with CM_EN against the same job without (limit
# +10%), and 10^6 cells against a steady-state map (60 to 140 false alarms)
CM_BUDGET_TESTS := top_cm_perf top_cm_false_alarm

.PHONY: $(CM_TESTS) $(CM_BUDGET_TESTS) list-cm-tests

TESTS += $(CM_TESTS) $(CM_BUDGET_TESTS)

$(addprefix top_,$(TOP_CM_TESTS)) $(CM_BUDGET_TESTS): top_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=$* +SEED=$(VERIF_SEED) \
	  +verilator+seed+$(VERIF_SEED) +verilator+rand+reset+2 $(COV_RUN)

$(addprefix top_cm_random_,$(CM_RANDOM_SEEDS)): top_cm_random_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=cm_random +SEED=$* \
	  +verilator+seed+$* +verilator+rand+reset+2 $(COV_RUN)

list-cm-tests:
	@echo $(CM_TESTS) $(CM_BUDGET_TESTS)

# =============================================================================
# Doppler ambiguity resolution
# =============================================================================

# Rings of 256-byte descriptors in which job A leaves its power map and job B
# resolves its folds against it, each job compared with the model. The random
# rings are the clutter-map rings with DAR fields drawn as well.
TOP_DAR_TESTS    := dar_folds dar_ratio dar_wrap dar_hits dar_features dar_ang12 dar_limit \
                    dar_slices dar_scale
DAR_RANDOM_SEEDS := 1 2
DAR_TESTS        := $(addprefix top_,$(TOP_DAR_TESTS)) $(addprefix top_dar_random_,$(DAR_RANDOM_SEEDS))

.PHONY: $(DAR_TESTS) list-dar-tests

TESTS += $(DAR_TESTS)

$(addprefix top_,$(TOP_DAR_TESTS)): top_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=$* +SEED=$(VERIF_SEED) \
	  +verilator+seed+$(VERIF_SEED) +verilator+rand+reset+2 $(COV_RUN)

$(addprefix top_dar_random_,$(DAR_RANDOM_SEEDS)): top_dar_random_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=dar_random +SEED=$* \
	  +verilator+seed+$* +verilator+rand+reset+2 $(COV_RUN)

list-dar-tests:
	@echo $(DAR_TESTS)

# =============================================================================
# Frame job, outside the test command
# =============================================================================

# One instance's quarter of a 1,024 x 256 x 192 frame with both passes, about
# 6.5 M cycles, compared with the model like every other case.
.PHONY: top_frame

top_frame: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=frame +SEED=$(VERIF_SEED) \
	  +verilator+seed+$(VERIF_SEED) +verilator+rand+reset+2

# =============================================================================
# Ambiguity resolution: errors, aborts, reset, validation and budget
# =============================================================================

# Rules 23 to 28 at and past their limits, DAR read errors at several
# placements with record writes outstanding and on the fetch beat at 0xB0,
# errors on the first fetch run of DAR_EN descriptors (no read at 0xB0),
# aborts swept over a DAR job, a reset with DAR reads in flight, and the
# range-pass budget. make list-dar-err-tests names them.
TOP_DAR_ERR_TESTS := dar_validation dar_err_sweep dar_fetch_err dar_abort_sweep dar_reset dar_perf
DAR_ERR_TESTS     := $(addprefix top_,$(TOP_DAR_ERR_TESTS))

.PHONY: $(DAR_ERR_TESTS) list-dar-err-tests perf_dar

TESTS += $(DAR_ERR_TESTS)

$(VERIF_LIB) $(VERIF_DIR)/eu_selftest: dv/model/eu_case_dar_err.c
$(VERIF_OBJ)/Vtb_top: dv/top/tb_dar_err.svh dv/model/eu_case_dar_err.c

$(DAR_ERR_TESTS): top_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=$* +SEED=$(VERIF_SEED) \
	  +verilator+seed+$(VERIF_SEED) +verilator+rand+reset+2 $(COV_RUN)

list-dar-err-tests:
	@echo $(DAR_ERR_TESTS)

# Range-pass cycles with DAR_EN at H = 16 against the same job without
# (limit +10%), and with SNAP_EN at C = 192 (reported)
perf_dar: top_dar_perf
	@grep -h 'DAR PERF' $(BUILD)/top_dar_perf/test.log

# =============================================================================
# Block-floating-point Doppler cube
# =============================================================================

# Jobs with DC_BFP at every FFT size, with snapshots, angles, ambiguity
# resolution and clutter maps, split flows, readers whose DC_BFP differs from
# the writer's, slices, the abort and error sweeps, a reset, and FFT_SAT with
# clipped mantissas, each job compared with the model. make list-bfp-tests
# names them.
TOP_BFP_TESTS := bfp_d32 bfp_d64 bfp_d128 bfp_d256 bfp_d512 bfp_snap bfp_ang bfp_snap_ang \
                 bfp_dar bfp_dar_beats bfp_cm bfp_chain bfp_mismatch bfp_mismatch_err \
                 bfp_slices bfp_abort_sweep bfp_err_sweep bfp_reset bfp_fft_sat

# FFT input rate with DC_BFP on the 256 x 128 x 16 job (at least 90%), and its
# Doppler-cube write bytes against the same job without DC_BFP (exactly half)
TOP_BFP_PERF  := perf_bfp_aligned perf_bfp_unaligned
BFP_TESTS     := $(addprefix top_,$(TOP_BFP_TESTS) $(TOP_BFP_PERF))

.PHONY: $(BFP_TESTS) list-bfp-tests

TESTS += $(BFP_TESTS)

$(VERIF_LIB) $(VERIF_DIR)/eu_selftest: dv/model/eu_case_bfp.c
$(VERIF_OBJ)/Vtb_top: dv/top/tb_bfp.svh dv/model/eu_case_bfp.c

$(BFP_TESTS): top_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=$* +SEED=$(VERIF_SEED) \
	  +verilator+seed+$(VERIF_SEED) +verilator+rand+reset+2 $(COV_RUN)

list-bfp-tests:
	@echo $(BFP_TESTS)

# =============================================================================
# Ambiguity resolution: aborts and read errors across eu_dar's states
# =============================================================================

# A burst of records at bin 0 of row 0, with aborts swept every other cycle
# over the range pass, aborts spread over it at a read latency of 150, and
# read errors on every cell of the burst's records and on the first row
# read. The cover points of eu_dar_stop_cov count them by eu_dar state.
TOP_DAR_COV_TESTS := dar_abort_states dar_abort_ahead dar_err_states
DAR_COV_TESTS     := $(addprefix top_,$(TOP_DAR_COV_TESTS))

.PHONY: $(DAR_COV_TESTS)

TESTS += $(DAR_COV_TESTS)

$(VERIF_LIB) $(VERIF_DIR)/eu_selftest: dv/model/eu_case_dar_cov.c
$(VERIF_OBJ)/Vtb_top: dv/model/eu_case_dar_cov.c

$(DAR_COV_TESTS): top_%: $(VERIF_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(VERIF_OBJ)/Vtb_top +TEST=$* +SEED=$(VERIF_SEED) \
	  +verilator+seed+$(VERIF_SEED) +verilator+rand+reset+2 $(COV_RUN)

# =============================================================================
# Reduced layout build
# =============================================================================

# The testbench again on EU_REDUCED, the build in which make pnr lays out
# eu_fft and eu_cfe whole, with the SRAM macro models. It is built without
# coverage, so its tests leave no data for make coverage. Its tests run for
# seconds, so its C++ is compiled without optimisation, in about one minute
# of CPU time against five at -O2.
REDUCED_OBJ         := $(VERIF_DIR)/reduced
REDUCED_OPT         ?= -O0
REDUCED_BUILD_FLAGS ?= -j 3 -MAKEFLAGS OPT_FAST=$(REDUCED_OPT) -MAKEFLAGS OPT_GLOBAL=$(REDUCED_OPT) \
                       -MAKEFLAGS OPT_SLOW=$(REDUCED_OPT)
TOP_REDUCED_TESTS   := reduced_ca reduced_ca_d64 reduced_ring
REDUCED_TESTS       := $(addprefix top_,$(TOP_REDUCED_TESTS))

.PHONY: $(REDUCED_TESTS) reduced-build

TESTS += $(REDUCED_TESTS)

$(VERIF_LIB) $(VERIF_DIR)/eu_selftest: dv/model/eu_case_reduced.c

$(REDUCED_OBJ)/Vtb_top: $(TOP_TB_DEPS) $(wildcard dv/top/*.svh) $(MACROS) $(VERIF_LIB)
	@mkdir -p $(REDUCED_OBJ)
	rm -f $@
	$(VERILATOR) --binary --timing --assert -Wno-fatal --timescale 1ns/1ps \
	  --x-initial unique --x-assign unique --top-module tb_top \
	  +define+EU_REDUCED +define+EU_ASAP7_MACROS \
	  -Mdir $(REDUCED_OBJ) -o Vtb_top $(MACROS) -f $(VERIF_RTL_F) -Idv/top \
	  $(TOP_TB_SRC) $(TOP_BIND_SRC) $(abspath $(VERIF_LIB)) $(REDUCED_BUILD_FLAGS) -LDFLAGS -lm \
	  > $(REDUCED_OBJ)/build.log 2>&1 || (tail -40 $(REDUCED_OBJ)/build.log; exit 1)

reduced-build: $(REDUCED_OBJ)/Vtb_top

$(REDUCED_TESTS): top_%: $(REDUCED_OBJ)/Vtb_top
	@scripts/run_test.sh $@ $(REDUCED_OBJ)/Vtb_top +TEST=$* +SEED=$(VERIF_SEED) \
	  +verilator+seed+$(VERIF_SEED) +verilator+rand+reset+2
