/* =============================================================================
 * stats_mc.h : Monte Carlo CFAR threshold search and closed forms
 * ============================================================================= */

#ifndef STATS_MC_H
#define STATS_MC_H

#include <stdint.h>

/* ===========================================================================
 * Random numbers
 * =========================================================================== */

typedef struct {
  uint64_t s[4];
} stats_rng_t;

void     stats_rng_seed(stats_rng_t *rng, uint64_t seed);
uint64_t stats_rng_next(stats_rng_t *rng);
double   stats_rng_uniform(stats_rng_t *rng);
uint32_t stats_rng_cell(stats_rng_t *rng, double mean);

/* Mean power of a noise cell, low enough that a 15 dB interferer stays in 31 bits */
#define STATS_NOISE_MEAN 1048576.0

/* ===========================================================================
 * Detectors
 * =========================================================================== */

typedef struct {
  unsigned mode;
  unsigned p;
  unsigned nlog2;
  unsigned k;
} stats_det_t;

const char *stats_det_name(const stats_det_t *det, char *buf, unsigned len);
uint64_t    stats_det_stat(const stats_det_t *det, const uint32_t *lead, const uint32_t *lag);

/* Multiplier on the mean-level estimate of the papers, from the multiplier on Z */
double stats_det_alpha(const stats_det_t *det, double scale);

/* ===========================================================================
 * Threshold search
 * =========================================================================== */

/* Multiplier s on the model's statistic Z such that, over the given number of
 * homogeneous exponential trials, the fraction of CUTs with x > s·Z is exactly pfa */
double stats_mc_scale(const stats_det_t *det, double pfa, uint64_t trials, uint64_t seed);

/* The same for several detectors of one window size, on shared trials */
void stats_mc_scales(const stats_det_t *det, unsigned count, double pfa, uint64_t trials,
                     uint64_t seed, double *scale);

/* ===========================================================================
 * Closed forms, exponential cells of unit mean
 * =========================================================================== */

double stats_pfa_os(unsigned cells, unsigned rank, double alpha);
double stats_pfa_ca(unsigned cells, double scale);
double stats_pfa_go(unsigned side, double scale);
double stats_pfa_so(unsigned side, double scale);

/* Root of pfa_fn(alpha) = pfa by bisection, pfa_fn decreasing in alpha */
double stats_solve(double (*pfa_fn)(const unsigned *arg, double alpha), const unsigned *arg,
                   double pfa);

/* Multiplier M·2^(E-26) nearest to scale with the smallest E that keeps M in 16 bits */
int stats_quantize(double scale, uint32_t *m, uint32_t *e);

#endif
