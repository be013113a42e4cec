/* =============================================================================
 * eu_mc.h : Monte Carlo CFAR multipliers and detection probability
 * ============================================================================= */

#ifndef EU_MC_H
#define EU_MC_H

#include <stdint.h>

#include "eu_gen.h"

/* Mean power of a noise cell in the threshold search */
#define EU_MC_NOISE_MEAN 1048576.0

/* Mean power of a noise cell in the detection windows, low enough that an
 * interferer at 40 dB stays in 31 bits */
#define EU_MC_WINDOW_MEAN 4096.0

/* Sum_2 estimator of the RTL false-alarm test and its scale M·2^(E-26), the
 * Monte Carlo multiplier for Pfa = 10^-4 that make model_report computes. The
 * report fails when its own figure differs from M and E. */
#define EU_FALSE_ALARM_P     16u
#define EU_FALSE_ALARM_NLOG2 1u
#define EU_FALSE_ALARM_K     8u
#define EU_FALSE_ALARM_M     49304u
#define EU_FALSE_ALARM_E     11u

/* Clutter-map scale of the RTL false-alarm test at W = 3, the quantized
 * Monte Carlo alpha_cm for Pfa = 10^-4 that make stats_cm_alpha computes. That
 * test fails when its own figure differs from M and E. */
#define EU_CM_FALSE_ALARM_W  3u
#define EU_CM_FALSE_ALARM_M  50611u
#define EU_CM_FALSE_ALARM_E  14u

/* Uniform on (0, 1], so that its logarithm is always finite */
double eu_mc_uniform(eu_rng_t *rng);

/* Exponential cell of the given mean */
uint32_t eu_mc_cell(eu_rng_t *rng, double mean);

/* ===========================================================================
 * Detectors
 * =========================================================================== */

typedef struct {
  unsigned mode;
  unsigned p;
  unsigned nlog2;
  unsigned k;
} eu_mc_det_t;

const char *eu_mc_det_name(const eu_mc_det_t *det, char *buf, unsigned len);
uint64_t    eu_mc_det_stat(const eu_mc_det_t *det, const uint32_t *lead, const uint32_t *lag);

/* Multiplier on the mean-level estimate of the papers, from the multiplier on Z */
double eu_mc_det_alpha(const eu_mc_det_t *det, double scale);

/* ===========================================================================
 * Threshold search
 * =========================================================================== */

/* Multiplier s on the model's statistic Z such that, over the given number of
 * homogeneous exponential trials, the fraction of CUTs with x > s·Z is exactly pfa */
double eu_mc_scale(const eu_mc_det_t *det, double pfa, uint64_t trials, uint64_t seed);

/* The same for several detectors of one window size, on shared trials */
void eu_mc_scales(const eu_mc_det_t *det, unsigned count, double pfa, uint64_t trials,
                  uint64_t seed, double *scale);

/* ===========================================================================
 * Closed forms, exponential cells of unit mean
 * =========================================================================== */

double eu_pfa_os(unsigned cells, unsigned rank, double alpha);
double eu_pfa_ca(unsigned cells, double scale);
double eu_pfa_go(unsigned side, double scale);
double eu_pfa_so(unsigned side, double scale);

/* Multiplier on Z from the closed form of CA, GO, SO or OS, NAN for the others */
double eu_mc_closed_scale(const eu_mc_det_t *det, double pfa);

/* ===========================================================================
 * Clutter map
 * =========================================================================== */

/* Frames after CM_INIT that bring a map to steady state, 20·2^W, which leaves
 * (1 - 2^-W)^frames below e^-20 of the first frame in the estimate */
unsigned eu_mc_cm_frames(unsigned wlog2);

/* Map word of one cell after the given frames of exponential cells of the
 * given mean, the first with CM_INIT, through the model's own update */
uint64_t eu_mc_cm_steady(eu_rng_t *rng, unsigned wlog2, double mean, unsigned frames);

/* Steady-state map for every cell of rows 0 to D-1 of the descriptor's computed
 * range, at base with its CM_ROW_STRIDE, W from CM_WLOG2 and eu_mc_cm_frames */
void     eu_mc_cm_map(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, uint64_t base,
                      double mean);

/* alpha_cm such that, over the given number of steady-state trials (a cell x
 * against its map word from before the frame), the fraction with x > alpha·mu
 * is exactly pfa. Trials come from trials/100 cells of 100 frames each. */
double   eu_mc_cm_alpha(unsigned wlog2, double pfa, uint64_t trials, uint64_t seed);

/* Closed form of the single-pole map at steady state, exponential cells */
double   eu_pfa_cm(unsigned wlog2, double alpha);
double   eu_mc_cm_closed_alpha(unsigned wlog2, double pfa);

/* False alarms of eu_cm_decide at the scale M·2^(E-26) in fresh steady-state
 * trials, drawn as eu_mc_cm_alpha draws them; *rate is the mean conditional
 * probability exp(-alpha·mu/mean) of the same trials */
uint64_t eu_mc_cm_alarms(unsigned wlog2, uint32_t m, uint32_t e, uint64_t trials, uint64_t seed,
                         double *rate);

/* ===========================================================================
 * Mean statistic
 * =========================================================================== */

/* Mean of Z in units of the cell mean, over the given number of windows drawn
 * from the caller's generator at EU_MC_WINDOW_MEAN. Cells are truncated rather
 * than rounded, and with one_sided the earlier side is drawn but left out. */
double eu_mc_mean_stat(const eu_mc_det_t *det, int one_sided, unsigned trials, eu_rng_t *rng);

/* ===========================================================================
 * Detection probability of Swerling I targets
 * =========================================================================== */

/* Reference windows of two sides, with an optional block of adjacent
 * interferer cells at a random place, kept as unit-mean draws so that one
 * set of windows serves every interferer power */
typedef struct {
  unsigned  count;
  unsigned  side;
  unsigned  interferers;
  uint32_t *noise;
  double   *unit;
  unsigned *start;
} eu_mc_windows_t;

void eu_mc_windows(eu_mc_windows_t *win, unsigned count, unsigned side, unsigned interferers,
                   uint64_t seed);
void eu_mc_windows_free(eu_mc_windows_t *win);

/* Threshold of every detector on every window in units of the noise mean,
 * level[d·win->count + w] = scale[d]·Z / EU_MC_WINDOW_MEAN. Interferer cells have the mean
 * noise·(1 + inr), inr as a power ratio. */
void eu_mc_levels(const eu_mc_det_t *det, unsigned count, const double *scale,
                  const eu_mc_windows_t *win, double inr, double *level);

/* Given the threshold, a CUT of mean noise·(1 + snr) exceeds it with
 * probability exp(-level / (1 + snr)), so no CUT is drawn */
double eu_mc_pd(const double *level, unsigned count, double snr_db);

/* False-alarm probability, the same at zero SNR */
double eu_mc_pfa(const double *level, unsigned count);

/* SNR in dB where the detection probability first reaches pd, NAN above 40 dB */
double eu_mc_snr_at(const double *level, unsigned count, double pd);

/* The same with the interferers at the target's own power */
double eu_mc_snr_at_matched(const eu_mc_det_t *det, double scale, const eu_mc_windows_t *win,
                            double pd);

#endif
