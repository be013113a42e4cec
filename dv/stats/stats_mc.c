/* =============================================================================
 * stats_mc.c : Monte Carlo CFAR threshold search and closed forms
 * ============================================================================= */

#include "stats_mc.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "eu_model.h"
#include "eu_regs.h"

/* ===========================================================================
 * Random numbers (xoshiro256**, seeded by splitmix64)
 * =========================================================================== */

static uint64_t rotl(uint64_t x, unsigned k) { return (x << k) | (x >> (64 - k)); }

void stats_rng_seed(stats_rng_t *rng, uint64_t seed) {
  for (unsigned i = 0; i < 4; i++) {
    seed += 0x9E3779B97F4A7C15ull;
    uint64_t z = seed;
    z          = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
    z          = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
    rng->s[i]  = z ^ (z >> 31);
  }
}

uint64_t stats_rng_next(stats_rng_t *rng) {
  uint64_t *s      = rng->s;
  uint64_t  result = rotl(s[1] * 5, 7) * 9;
  uint64_t  t      = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

/* Uniform on (0, 1], so the logarithm below is always finite */
double stats_rng_uniform(stats_rng_t *rng) {
  return (double)((stats_rng_next(rng) >> 11) + 1) * 0x1.0p-53;
}

uint32_t stats_rng_cell(stats_rng_t *rng, double mean) {
  double value = -mean * log(stats_rng_uniform(rng));
  if (value > 2147483647.0) return 0x7FFFFFFFu;
  return (uint32_t)llround(value);
}

/* ===========================================================================
 * Detectors
 * =========================================================================== */

const char *stats_det_name(const stats_det_t *det, char *buf, unsigned len) {
  switch (det->mode) {
    case EU_MODE_CA:
      snprintf(buf, len, "CA");
      break;
    case EU_MODE_GO:
      snprintf(buf, len, "GO");
      break;
    case EU_MODE_SO:
      snprintf(buf, len, "SO");
      break;
    case EU_MODE_OS:
      snprintf(buf, len, "OS k=%u", det->k);
      break;
    case EU_MODE_CM:
      snprintf(buf, len, "CM k=%u", det->k);
      break;
    default:
      snprintf(buf, len, "Sum_%u k=%u", 1u << det->nlog2, det->k);
      break;
  }
  return buf;
}

uint64_t stats_det_stat(const stats_det_t *det, const uint32_t *lead, const uint32_t *lag) {
  return eu_cfar_stat(det->mode, det->k, det->nlog2, lead, lag, det->p);
}

double stats_det_alpha(const stats_det_t *det, double scale) {
  switch (det->mode) {
    case EU_MODE_CA:
      return scale * 2.0 * det->p;
    case EU_MODE_GO:
    case EU_MODE_SO:
      return scale * det->p;
    case EU_MODE_OS:
      return scale;
    case EU_MODE_CM:
      return scale * det->k;
    default:
      return scale * det->k * (double)(1u << det->nlog2);
  }
}

/* ===========================================================================
 * Threshold search
 * =========================================================================== */

static int compare_desc(const void *a, const void *b) {
  double x = *(const double *)a, y = *(const double *)b;
  return (x < y) - (x > y);
}

void stats_mc_scales(const stats_det_t *det, unsigned count, double pfa, uint64_t trials,
                     uint64_t seed, double *scale) {
  stats_rng_t rng;
  uint32_t    lead[64], lag[64];
  uint64_t    hits  = (uint64_t)llround(pfa * (double)trials);
  double     *ratio = malloc((size_t)count * trials * sizeof(double));

  if (!ratio || hits < 1 || hits >= trials || det[0].p > 64) {
    fprintf(stderr, "stats_mc_scales: bad arguments\n");
    exit(2);
  }
  for (unsigned i = 1; i < count; i++) {
    if (det[i].p != det[0].p) {
      fprintf(stderr, "stats_mc_scales: window sizes differ\n");
      exit(2);
    }
  }

  /* CUT and window of every trial, shared by every detector */
  stats_rng_seed(&rng, seed);
  for (uint64_t t = 0; t < trials; t++) {
    uint32_t x = stats_rng_cell(&rng, STATS_NOISE_MEAN);
    for (unsigned j = 0; j < det[0].p; j++) lead[j] = stats_rng_cell(&rng, STATS_NOISE_MEAN);
    for (unsigned j = 0; j < det[0].p; j++) lag[j] = stats_rng_cell(&rng, STATS_NOISE_MEAN);
    for (unsigned i = 0; i < count; i++) {
      uint64_t z            = stats_det_stat(&det[i], lead, lag);
      ratio[i * trials + t] = z ? (double)x / (double)z : HUGE_VAL;
    }
  }

  /* Exactly hits trials lie above the midpoint of the two ratios around it */
  for (unsigned i = 0; i < count; i++) {
    double *list = ratio + i * trials;
    qsort(list, trials, sizeof(double), compare_desc);
    scale[i] = 0.5 * (list[hits - 1] + list[hits]);
  }
  free(ratio);
}

double stats_mc_scale(const stats_det_t *det, double pfa, uint64_t trials, uint64_t seed) {
  double scale;
  stats_mc_scales(det, 1, pfa, trials, seed, &scale);
  return scale;
}

/* ===========================================================================
 * Closed forms
 * =========================================================================== */

/* Rank-ordered detector, rank k of N cells, threshold alpha times that cell
 * ("Combatting Inherent Vulnerabilities of CFAR Algorithms and a New Robust CFAR
 * Design", chapter on CFAR architectures, section on the ordered statistics CFAR) */
double stats_pfa_os(unsigned cells, unsigned rank, double alpha) {
  double pfa = 1.0;
  for (unsigned i = 0; i < rank; i++) pfa *= (cells - i) / (cells - i + alpha);
  return pfa;
}

/* Cell averaging, threshold scale times the sum of N cells */
double stats_pfa_ca(unsigned cells, double scale) { return pow(1.0 + scale, -(double)cells); }

/* Smallest of two side sums of P cells each */
double stats_pfa_so(unsigned side, double scale) {
  double sum = 0.0, binom = 1.0;
  for (unsigned j = 0; j < side; j++) {
    if (j > 0) binom *= (double)(side - 1 + j) / j;
    sum += binom * pow(2.0 + scale, -(double)(side + j));
  }
  return 2.0 * sum;
}

/* Greatest of two side sums, since exp(-s·max) + exp(-s·min) = exp(-s·X) + exp(-s·Y) */
double stats_pfa_go(unsigned side, double scale) {
  return 2.0 * pow(1.0 + scale, -(double)side) - stats_pfa_so(side, scale);
}

double stats_solve(double (*pfa_fn)(const unsigned *arg, double alpha), const unsigned *arg,
                   double pfa) {
  double low = 0.0, high = 1.0;
  while (pfa_fn(arg, high) > pfa) high *= 2.0;
  for (unsigned i = 0; i < 200; i++) {
    double mid = 0.5 * (low + high);
    if (pfa_fn(arg, mid) > pfa) {
      low = mid;
    } else {
      high = mid;
    }
  }
  return 0.5 * (low + high);
}

int stats_quantize(double scale, uint32_t *m, uint32_t *e) {
  for (unsigned exponent = 0; exponent < 32; exponent++) {
    double mantissa = nearbyint(ldexp(scale, 26 - (int)exponent));
    if (mantissa <= 65535.0) {
      *m = (uint32_t)mantissa;
      *e = exponent;
      return 0;
    }
  }
  return -1;
}
