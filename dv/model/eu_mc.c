/* =============================================================================
 * eu_mc.c : Monte Carlo CFAR multipliers and detection probability
 * ============================================================================= */

#include "eu_mc.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "eu_model.h"
#include "eu_regs.h"

/* ===========================================================================
 * Random draws and cells
 * =========================================================================== */

static uint32_t cell_value(double value) {
  if (value > 2147483647.0) return 0x7FFFFFFFu;
  return (uint32_t)llround(value);
}

double eu_mc_uniform(eu_rng_t *rng) {
  return (double)((eu_rng_next(rng) >> 11) + 1) * 0x1.0p-53;
}

static double unit_draw(eu_rng_t *rng) { return -log(eu_mc_uniform(rng)); }

uint32_t eu_mc_cell(eu_rng_t *rng, double mean) { return cell_value(mean * unit_draw(rng)); }

/* ===========================================================================
 * Detectors
 * =========================================================================== */

const char *eu_mc_det_name(const eu_mc_det_t *det, char *buf, unsigned len) {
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

uint64_t eu_mc_det_stat(const eu_mc_det_t *det, const uint32_t *lead, const uint32_t *lag) {
  return eu_cfar_stat(det->mode, det->k, det->nlog2, lead, lag, det->p);
}

double eu_mc_det_alpha(const eu_mc_det_t *det, double scale) {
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

void eu_mc_scales(const eu_mc_det_t *det, unsigned count, double pfa, uint64_t trials,
                  uint64_t seed, double *scale) {
  eu_rng_t  rng;
  uint32_t  lead[64], lag[64];
  uint64_t  hits  = (uint64_t)llround(pfa * (double)trials);
  double   *ratio = malloc((size_t)count * trials * sizeof(double));

  if (!ratio || hits < 1 || hits >= trials || det[0].p > 64) {
    fprintf(stderr, "eu_mc_scales: bad arguments\n");
    exit(2);
  }
  for (unsigned i = 1; i < count; i++) {
    if (det[i].p != det[0].p) {
      fprintf(stderr, "eu_mc_scales: window sizes differ\n");
      exit(2);
    }
  }

  /* CUT and window of every trial, shared by every detector */
  eu_rng_seed(&rng, seed);
  for (uint64_t t = 0; t < trials; t++) {
    uint32_t x = eu_mc_cell(&rng, EU_MC_NOISE_MEAN);
    for (unsigned j = 0; j < det[0].p; j++) lead[j] = eu_mc_cell(&rng, EU_MC_NOISE_MEAN);
    for (unsigned j = 0; j < det[0].p; j++) lag[j] = eu_mc_cell(&rng, EU_MC_NOISE_MEAN);
    for (unsigned i = 0; i < count; i++) {
      uint64_t z            = eu_mc_det_stat(&det[i], lead, lag);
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

double eu_mc_scale(const eu_mc_det_t *det, double pfa, uint64_t trials, uint64_t seed) {
  double scale;
  eu_mc_scales(det, 1, pfa, trials, seed, &scale);
  return scale;
}

/* ===========================================================================
 * Closed forms
 * =========================================================================== */

/* Rank-ordered detector, rank k of N cells, threshold alpha times that cell
 * ("Combatting Inherent Vulnerabilities of CFAR Algorithms and a New Robust CFAR
 * Design", chapter on CFAR architectures, section on the ordered statistics CFAR) */
double eu_pfa_os(unsigned cells, unsigned rank, double alpha) {
  double pfa = 1.0;
  for (unsigned i = 0; i < rank; i++) pfa *= (cells - i) / (cells - i + alpha);
  return pfa;
}

/* Cell averaging, threshold scale times the sum of N cells */
double eu_pfa_ca(unsigned cells, double scale) { return pow(1.0 + scale, -(double)cells); }

/* Smallest of two side sums of P cells each */
double eu_pfa_so(unsigned side, double scale) {
  double sum = 0.0, binom = 1.0;
  for (unsigned j = 0; j < side; j++) {
    if (j > 0) binom *= (double)(side - 1 + j) / j;
    sum += binom * pow(2.0 + scale, -(double)(side + j));
  }
  return 2.0 * sum;
}

/* Greatest of two side sums, since exp(-s·max) + exp(-s·min) = exp(-s·X) + exp(-s·Y) */
double eu_pfa_go(unsigned side, double scale) {
  return 2.0 * pow(1.0 + scale, -(double)side) - eu_pfa_so(side, scale);
}

/* Root of pfa_fn(arg, s) = pfa by bisection, pfa_fn decreasing in s */
static double solve(double (*pfa_fn)(const unsigned *arg, double s), const unsigned *arg,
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

static double pfa_os(const unsigned *arg, double s) { return eu_pfa_os(arg[0], arg[1], s); }
static double pfa_ca(const unsigned *arg, double s) { return eu_pfa_ca(arg[0], s); }
static double pfa_go(const unsigned *arg, double s) { return eu_pfa_go(arg[0], s); }
static double pfa_so(const unsigned *arg, double s) { return eu_pfa_so(arg[0], s); }

double eu_mc_closed_scale(const eu_mc_det_t *det, double pfa) {
  unsigned side[1] = {det->p}, cells[2] = {2 * det->p, det->k};
  switch (det->mode) {
    case EU_MODE_CA:
      return solve(pfa_ca, cells, pfa);
    case EU_MODE_GO:
      return solve(pfa_go, side, pfa);
    case EU_MODE_SO:
      return solve(pfa_so, side, pfa);
    case EU_MODE_OS:
      return solve(pfa_os, cells, pfa);
    default:
      return NAN;
  }
}

/* ===========================================================================
 * Clutter map
 * =========================================================================== */

#define CM_CELL_FRAMES 100

unsigned eu_mc_cm_frames(unsigned wlog2) { return 20u << wlog2; }

uint64_t eu_mc_cm_steady(eu_rng_t *rng, unsigned wlog2, double mean, unsigned frames) {
  uint64_t m = 0;
  for (unsigned f = 0; f < frames; f++) m = eu_cm_update(m, eu_mc_cell(rng, mean), (int)wlog2, f == 0);
  return m;
}

void eu_mc_cm_map(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *d, uint64_t base, double mean) {
  unsigned frames = eu_mc_cm_frames(d->cm_wlog2);
  for (unsigned k = 0; k < (1u << d->log2d); k++) {
    for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++)
      eu_cm_set_word(mem, base, d->cm_row_stride, k, r, eu_mc_cm_steady(rng, d->cm_wlog2, mean, frames));
  }
}

/* Every trial of one cell after the map has settled: cell value and the map
 * word it is decided against. Returns the trials written. */
static uint64_t cm_trials(unsigned wlog2, uint64_t trials, uint64_t seed, uint32_t *x,
                          uint64_t *mu) {
  eu_rng_t rng;
  unsigned frames = eu_mc_cm_frames(wlog2);
  uint64_t n      = 0;

  eu_rng_seed(&rng, seed);
  while (n < trials) {
    uint64_t m = eu_mc_cm_steady(&rng, wlog2, EU_MC_NOISE_MEAN, frames);
    for (unsigned f = 0; f < CM_CELL_FRAMES && n < trials; f++, n++) {
      x[n]  = eu_mc_cell(&rng, EU_MC_NOISE_MEAN);
      mu[n] = m;
      m     = eu_cm_update(m, x[n], (int)wlog2, 0);
    }
  }
  return n;
}

double eu_mc_cm_alpha(unsigned wlog2, double pfa, uint64_t trials, uint64_t seed) {
  uint64_t  hits  = (uint64_t)llround(pfa * (double)trials);
  uint32_t *x     = malloc(trials * sizeof(uint32_t));
  uint64_t *mu    = malloc(trials * sizeof(uint64_t));
  double   *ratio = malloc(trials * sizeof(double));

  if (!x || !mu || !ratio || hits < 1 || hits >= trials || wlog2 < 1 || wlog2 > 8) {
    fprintf(stderr, "eu_mc_cm_alpha: bad arguments\n");
    exit(2);
  }
  cm_trials(wlog2, trials, seed, x, mu);
  for (uint64_t t = 0; t < trials; t++)
    ratio[t] = mu[t] ? (double)x[t] / ldexp((double)mu[t], -32) : HUGE_VAL;

  /* Exactly hits trials lie above the midpoint of the two ratios around it */
  qsort(ratio, trials, sizeof(double), compare_desc);
  double alpha = 0.5 * (ratio[hits - 1] + ratio[hits]);
  free(x);
  free(mu);
  free(ratio);
  return alpha;
}

/* mu = sum over j of w(1-w)^j times an exponential cell, so its Laplace
 * transform at alpha gives Pfa ("Clutter Map CFAR Analysis", Nitzberg) */
double eu_pfa_cm(unsigned wlog2, double alpha) {
  double w = ldexp(1.0, -(int)wlog2), pfa = 1.0, term = alpha * w;
  while (term > 1e-18) {
    pfa /= 1.0 + term;
    term *= 1.0 - w;
  }
  return pfa;
}

static double pfa_cm(const unsigned *arg, double s) { return eu_pfa_cm(arg[0], s); }

double eu_mc_cm_closed_alpha(unsigned wlog2, double pfa) {
  unsigned arg[1] = {wlog2};
  return solve(pfa_cm, arg, pfa);
}

uint64_t eu_mc_cm_alarms(unsigned wlog2, uint32_t m, uint32_t e, uint64_t trials, uint64_t seed,
                         double *rate) {
  uint32_t *x     = malloc(trials * sizeof(uint32_t));
  uint64_t *mu    = malloc(trials * sizeof(uint64_t));
  double    alpha = ldexp((double)m, (int)e - EU_SCALE_BIAS), sum = 0.0;
  uint64_t  alarms = 0;

  if (!x || !mu) {
    fprintf(stderr, "eu_mc_cm_alarms: out of memory\n");
    exit(2);
  }
  cm_trials(wlog2, trials, seed, x, mu);
  for (uint64_t t = 0; t < trials; t++) {
    alarms += (uint64_t)eu_cm_decide(mu[t], x[t], m, e);
    sum += exp(-alpha * ldexp((double)mu[t], -32) / EU_MC_NOISE_MEAN);
  }
  *rate = sum / (double)trials;
  free(x);
  free(mu);
  return alarms;
}

/* ===========================================================================
 * Mean statistic
 * =========================================================================== */

double eu_mc_mean_stat(const eu_mc_det_t *det, int one_sided, unsigned trials, eu_rng_t *rng) {
  uint32_t lead[64], lag[64];
  double   sum = 0.0;

  if (det->p > 64 || trials == 0) {
    fprintf(stderr, "eu_mc_mean_stat: bad arguments\n");
    exit(2);
  }
  for (unsigned t = 0; t < trials; t++) {
    for (unsigned j = 0; j < det->p; j++) {
      lead[j] = (uint32_t)(EU_MC_WINDOW_MEAN * eu_rng_expo(rng));
      lag[j]  = (uint32_t)(EU_MC_WINDOW_MEAN * eu_rng_expo(rng));
    }
    sum += (double)eu_cfar_stat(det->mode, det->k, det->nlog2, one_sided ? NULL : lead, lag,
                                det->p);
  }
  return sum / trials / EU_MC_WINDOW_MEAN;
}

/* ===========================================================================
 * Detection probability
 * =========================================================================== */

void eu_mc_windows(eu_mc_windows_t *win, unsigned count, unsigned side, unsigned interferers,
                   uint64_t seed) {
  unsigned cells = 2 * side;
  eu_rng_t rng;

  win->count       = count;
  win->side        = side;
  win->interferers = interferers;
  win->noise       = malloc((size_t)count * cells * sizeof(uint32_t));
  win->unit        = malloc((size_t)count * (interferers ? interferers : 1) * sizeof(double));
  win->start       = malloc((size_t)count * sizeof(unsigned));
  if (!win->noise || !win->unit || !win->start || side > 64 || interferers > cells) {
    fprintf(stderr, "eu_mc_windows: bad arguments\n");
    exit(2);
  }

  eu_rng_seed(&rng, seed);
  for (unsigned w = 0; w < count; w++) {
    uint32_t *noise = win->noise + (size_t)w * cells;
    for (unsigned j = 0; j < cells; j++) noise[j] = eu_mc_cell(&rng, EU_MC_WINDOW_MEAN);
    win->start[w] = 0;
    if (!interferers) continue;

    /* One block of adjacent interferer cells at a random place in the window */
    unsigned places = cells - interferers + 1;
    win->start[w]   = (unsigned)(eu_mc_uniform(&rng) * places) % places;
    for (unsigned j = 0; j < interferers; j++) {
      win->unit[(size_t)w * interferers + j] = unit_draw(&rng);
    }
  }
}

void eu_mc_windows_free(eu_mc_windows_t *win) {
  free(win->noise);
  free(win->unit);
  free(win->start);
}

void eu_mc_levels(const eu_mc_det_t *det, unsigned count, const double *scale,
                  const eu_mc_windows_t *win, double inr, double *level) {
  unsigned cells = 2 * win->side;
  double   mean  = EU_MC_WINDOW_MEAN * (1.0 + inr);
  uint32_t window[128];

  for (unsigned d = 0; d < count; d++) {
    if (det[d].p != win->side) {
      fprintf(stderr, "eu_mc_levels: window sizes differ\n");
      exit(2);
    }
  }

  for (unsigned w = 0; w < win->count; w++) {
    const uint32_t *noise = win->noise + (size_t)w * cells;
    for (unsigned j = 0; j < cells; j++) window[j] = noise[j];
    for (unsigned j = 0; j < win->interferers; j++) {
      window[win->start[w] + j] = cell_value(mean * win->unit[(size_t)w * win->interferers + j]);
    }
    for (unsigned d = 0; d < count; d++) {
      uint64_t z = eu_mc_det_stat(&det[d], window, window + win->side);
      level[(size_t)d * win->count + w] = scale[d] * (double)z / EU_MC_WINDOW_MEAN;
    }
  }
}

static double gain(double snr_db) { return 1.0 + pow(10.0, snr_db / 10.0); }

double eu_mc_pd(const double *level, unsigned count, double snr_db) {
  double g = gain(snr_db), sum = 0.0;
  for (unsigned w = 0; w < count; w++) sum += exp(-level[w] / g);
  return sum / count;
}

double eu_mc_pfa(const double *level, unsigned count) { return eu_mc_pd(level, count, -INFINITY); }

/* Detection probability rises with the SNR at a fixed threshold */
double eu_mc_snr_at(const double *level, unsigned count, double pd) {
  double low = -20.0, high = 40.0;
  if (eu_mc_pd(level, count, high) < pd) return NAN;
  for (unsigned i = 0; i < 40; i++) {
    double mid = 0.5 * (low + high);
    if (eu_mc_pd(level, count, mid) < pd) {
      low = mid;
    } else {
      high = mid;
    }
  }
  return 0.5 * (low + high);
}

/* With the interferers at the target's power the threshold rises with the
 * SNR too, so the curve need not rise everywhere. A scan in 1 dB steps finds
 * the first crossing, and bisection refines it on the same windows. */
double eu_mc_snr_at_matched(const eu_mc_det_t *det, double scale, const eu_mc_windows_t *win,
                            double pd) {
  double *level = malloc((size_t)win->count * sizeof(double));
  double  low = NAN, high = NAN;

  if (!level) {
    fprintf(stderr, "eu_mc_snr_at_matched: out of memory\n");
    exit(2);
  }
  for (double snr_db = 0.0; snr_db <= 40.0; snr_db += 1.0) {
    eu_mc_levels(det, 1, &scale, win, gain(snr_db) - 1.0, level);
    if (eu_mc_pd(level, win->count, snr_db) >= pd) {
      low  = snr_db - 1.0;
      high = snr_db;
      break;
    }
  }
  for (unsigned i = 0; !isnan(high) && i < 12; i++) {
    double mid = 0.5 * (low + high);
    eu_mc_levels(det, 1, &scale, win, gain(mid) - 1.0, level);
    if (eu_mc_pd(level, win->count, mid) < pd) {
      low = mid;
    } else {
      high = mid;
    }
  }
  free(level);
  return isnan(high) ? NAN : 0.5 * (low + high);
}
