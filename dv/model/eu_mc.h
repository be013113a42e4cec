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
