# =============================================================================
# test.mk : model accuracy, CFAR statistics and the model report
# =============================================================================

STATS_DIR    := $(BUILD)/stats
STATS_CFLAGS := -O2 -Wall -Wextra -Werror -Iinclude -Idv/model -Idv/stats
STATS_LIBSRC := dv/model/eu_mc.c dv/model/eu_model.c dv/model/eu_mem.c dv/model/eu_gen.c \
                dv/model/eu_dar.c dv/model/eu_bfp.c

# A rule sets STATS_PROG and optionally STATS_RUN, the command that checks it,
# and STATS_EXE where two tests build one program
STATS_EXE   = $(STATS_PROG)
STATS_BUILD = mkdir -p $(STATS_DIR) && gcc $(STATS_CFLAGS) -o $(STATS_DIR)/$(STATS_EXE) \
  dv/stats/$(STATS_PROG).c $(STATS_LIBSRC) -lm
STATS_TEST  = scripts/run_test.sh $@ sh -c '$(STATS_BUILD) && $(STATS_RUN)'

TESTS += stats_fft stats_ang stats_alpha stats_compare stats_scale stats_cm_alpha stats_dar bfp_quality \
         bfp_quality_angle

stats_fft: STATS_PROG = stats_fft
stats_fft: STATS_RUN  = $(STATS_DIR)/stats_fft $(STATS_DIR)/fft_cases.txt && \
  python3 dv/stats/stats_fft.py $(STATS_DIR)/fft_cases.txt
stats_fft:
	@$(STATS_TEST)

# Angle FFT at A = 128 against NumPy, and whole grids against its peaks and Lq
stats_ang: STATS_PROG = stats_ang
stats_ang: STATS_RUN  = $(STATS_DIR)/stats_ang $(STATS_DIR)/ang_cases.txt && \
  python3 dv/stats/stats_ang.py $(STATS_DIR)/ang_cases.txt
stats_ang:
	@$(STATS_TEST)

stats_alpha: STATS_PROG = stats_alpha
stats_alpha: STATS_RUN  = $(STATS_DIR)/stats_alpha
stats_alpha:
	@$(STATS_TEST)

stats_compare: STATS_PROG = stats_compare
stats_compare: STATS_RUN  = $(STATS_DIR)/stats_compare
stats_compare:
	@$(STATS_TEST)

# The Sum_2 scale of the RTL false-alarm test, from the detector of eu_mc.h,
# which fails when it differs from EU_FALSE_ALARM_M and EU_FALSE_ALARM_E
stats_scale: STATS_PROG = stats_scale
stats_scale: STATS_RUN  = $(STATS_DIR)/stats_scale
stats_scale:
	@$(STATS_TEST)

# Steady-state clutter-map alpha at every W against the closed form, and the
# W = 3 scale that the RTL false-alarm test takes from eu_mc.h
stats_cm_alpha: STATS_PROG = stats_cm_alpha
stats_cm_alpha: STATS_RUN  = $(STATS_DIR)/stats_cm_alpha
stats_cm_alpha:
	@$(STATS_TEST)

# Share of detected targets given their true fold, over scenes generated in two
# chirp configurations, which fails below the requirement's 90%
stats_dar: STATS_PROG = stats_dar
stats_dar: STATS_RUN  = $(STATS_DIR)/stats_dar
stats_dar:
	@$(STATS_TEST)

# Quality of the block-floating-point Doppler cube against the uncompressed one:
# Gaussian lines level by level, every record's snapshot of generated scenes, and
# the records of 192-channel angle jobs at every SNR level. bfp_quality_angle
# judges only the share of angle records whose u* and v* are unchanged, which is
# a known failure, and bfp_quality judges everything else. Each links its own
# copy of the program, so the two can run in parallel.
bfp_quality: STATS_PROG = stats_bfp
bfp_quality: STATS_RUN  = $(STATS_DIR)/stats_bfp
bfp_quality:
	@$(STATS_TEST)

bfp_quality_angle: STATS_PROG = stats_bfp
bfp_quality_angle: STATS_EXE  = stats_bfp_angle
bfp_quality_angle: STATS_RUN  = $(STATS_DIR)/stats_bfp_angle angle
bfp_quality_angle:
	@$(STATS_TEST)

# =============================================================================
# Model report
# =============================================================================

# Printed for reading and not one of the tests. It fails only when its Sum_2
# scale differs from the one that top_false_alarm uses.
.PHONY: model_report

model_report:
	@mkdir -p $(BUILD)/model_report
	gcc $(STATS_CFLAGS) -o $(BUILD)/model_report/eu_report dv/model/eu_report.c $(STATS_LIBSRC) -lm
	set -o pipefail; $(BUILD)/model_report/eu_report | tee $(BUILD)/model_report/report.txt
