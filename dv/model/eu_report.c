/* =============================================================================
 * eu_report.c : reference model report of the CFAR multipliers
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <time.h>

#include "eu_gen.h"
#include "eu_mc.h"
#include "eu_regs.h"

#define PFA             1e-4
#define TRIALS          1000000ull
#define WINDOWS         200000u
#define MATCHED_WINDOWS 100000u
#define SIDE            16u
#define CELLS           (2 * SIDE)
#define INTERFERERS     8u
#define PD              0.5

#define SEED_ALPHA   31
#define SEED_CLEAR   32
#define SEED_FIXED   33
#define SEED_MATCHED 36
#define SEED_FALSE   1

/* ===========================================================================
 * Detectors of the comparison
 * =========================================================================== */

/* The six detectors at the three CFAR orders of the N = 32 results of
 * "A CFAR Algorithm Based on Summations Processing" (section 4). Order 19 is
 * not a multiple of n, so its Sum-n rows take kn = n·ceil(19/n). */
enum { KIND_CA, KIND_OS, KIND_CCA, KIND_SUM2, KIND_SUM4, KIND_SUM8, KINDS };
enum { ORDERS = 3, DETECTORS = 1 + ORDERS * (KINDS - 1) };

static const char *const kind_name[KINDS] = {"CA", "OS", "CCA", "Sum_2", "Sum_4", "Sum_8"};
static const unsigned    order[ORDERS]    = {16, 19, 24};

static const eu_mc_det_t det[DETECTORS] = {
    {EU_MODE_CA, SIDE, 0, 0},

    {EU_MODE_OS, SIDE, 0, 16}, {EU_MODE_CM, SIDE, 0, 16}, {EU_MODE_SUM, SIDE, 1, 8},
    {EU_MODE_SUM, SIDE, 2, 4}, {EU_MODE_SUM, SIDE, 3, 2},

    {EU_MODE_OS, SIDE, 0, 19}, {EU_MODE_CM, SIDE, 0, 19}, {EU_MODE_SUM, SIDE, 1, 10},
    {EU_MODE_SUM, SIDE, 2, 5}, {EU_MODE_SUM, SIDE, 3, 3},

    {EU_MODE_OS, SIDE, 0, 24}, {EU_MODE_CM, SIDE, 0, 24}, {EU_MODE_SUM, SIDE, 1, 12},
    {EU_MODE_SUM, SIDE, 2, 6}, {EU_MODE_SUM, SIDE, 3, 3},
};

/* CA serves every order */
static unsigned det_index(unsigned o, unsigned kind) {
  return kind == KIND_CA ? 0 : 1 + o * (KINDS - 1) + kind - 1;
}

static unsigned cfar_order(const eu_mc_det_t *d) {
  if (d->mode == EU_MODE_CA) return CELLS;
  return d->mode == EU_MODE_SUM ? d->k << d->nlog2 : d->k;
}

/* Interferer powers in dB above the noise, none first. The last column puts
 * the interferers at the target's own power. */
enum { POWERS = 6, COLUMNS = POWERS + 1, COLUMN_15DB = 3 };

static const double power_db[POWERS] = {-INFINITY, 5, 10, 15, 20, 25};

static const double shown_db[] = {5, 10, 12, 14, 16, 18, 20, 25, 30};
#define SHOWN (sizeof(shown_db) / sizeof(shown_db[0]))

/* ===========================================================================
 * Results
 * =========================================================================== */

static double scale[DETECTORS];
static double pfa_fresh[DETECTORS];
static double snr_db[DETECTORS][COLUMNS];
static double pd_shown[2][DETECTORS][SHOWN];

static double *alloc_levels(unsigned count, unsigned windows) {
  double *level = malloc((size_t)count * windows * sizeof(double));
  if (!level) {
    fprintf(stderr, "eu_report: out of memory\n");
    exit(2);
  }
  return level;
}

/* Loss at Pd = 0.5 against CA without interference */
static double loss(unsigned d, unsigned column) { return snr_db[d][column] - snr_db[0][0]; }

static void print_db(double value) {
  if (isnan(value)) {
    printf(" %7s", "none");
  } else {
    printf(" %7.2f", value);
  }
}

static const char *label(unsigned d, char *buf, unsigned len) {
  return eu_mc_det_name(&det[d], buf, len);
}

/* ===========================================================================
 * 1. Monte Carlo multipliers
 * =========================================================================== */

/* Sum_8 k=3 serves orders 19 and 24 */
static int repeats(unsigned d) {
  for (unsigned i = 0; i < d; i++) {
    if (det[i].mode == det[d].mode && det[i].nlog2 == det[d].nlog2 && det[i].k == det[d].k) {
      return 1;
    }
  }
  return 0;
}

static void report_multipliers(void) {
  char name[32];

  printf("1. Monte Carlo multipliers\n\n");
  printf("N = %u cells (P = %u per side), Pfa = %g, %llu homogeneous trials (100/Pfa),\n", CELLS,
         SIDE, PFA, (unsigned long long)TRIALS);
  printf("seed %d, shared by every detector. The scale multiplies the model's Z, alpha\n",
         SEED_ALPHA);
  printf("the mean-level estimate, and M, E give the scale as M·2^(E-26). Pfa is the rate\n");
  printf("of the scale on %u fresh windows. CM is the paper's CCA.\n\n", WINDOWS);
  printf("  %-12s %5s %11s %10s %11s %7s %6s %3s %10s\n", "detector", "order", "scale on Z",
         "alpha", "closed form", "ratio", "M", "E", "Pfa");
  for (unsigned d = 0; d < DETECTORS; d++) {
    if (repeats(d)) continue;
    double   closed = eu_mc_closed_scale(&det[d], PFA);
    uint32_t m, e;
    eu_scale(scale[d], &m, &e);
    printf("  %-12s %5u %11.6f %10.4f", label(d, name, sizeof(name)), cfar_order(&det[d]),
           scale[d], eu_mc_det_alpha(&det[d], scale[d]));
    if (isnan(closed)) {
      printf(" %11s %7s", "-", "-");
    } else {
      printf(" %11.6f %7.4f", closed, scale[d] / closed);
    }
    printf(" %6u %3u %10.3g\n", m, e, pfa_fresh[d]);
  }
}

/* ===========================================================================
 * 2. Scale of the false-alarm test
 * =========================================================================== */

/* Returns 1 when the scale differs from the one the test uses */
static int report_false_alarm(void) {
  const eu_mc_det_t sum2 = {EU_MODE_SUM, EU_FALSE_ALARM_P, EU_FALSE_ALARM_NLOG2, EU_FALSE_ALARM_K};
  eu_mc_windows_t   win;
  uint32_t          m, e;
  double            level_pfa;

  double s = eu_mc_scale(&sum2, PFA, TRIALS, SEED_FALSE);
  eu_scale(s, &m, &e);
  double quantized = ldexp((double)m, (int)e - EU_SCALE_BIAS);

  double *level = alloc_levels(1, WINDOWS);
  eu_mc_windows(&win, WINDOWS, sum2.p, 0, SEED_CLEAR);
  eu_mc_levels(&sum2, 1, &quantized, &win, 0.0, level);
  level_pfa = eu_mc_pfa(level, WINDOWS);
  eu_mc_windows_free(&win);
  free(level);

  printf("\n2. Scale of the RTL false-alarm test\n\n");
  printf("Sum_%u, P = %u per side, k = %u (kn = %u), Pfa = %g, %llu trials, seed %d\n",
         1u << sum2.nlog2, sum2.p, sum2.k, sum2.k << sum2.nlog2, PFA, (unsigned long long)TRIALS,
         SEED_FALSE);
  printf("  alpha            %.6f\n", eu_mc_det_alpha(&sum2, s));
  printf("  scale on Z       %.8f\n", s);
  printf("  M, E             %u (0x%04X), %u\n", m, m, e);
  printf("  quantized scale  %.8f\n", quantized);
  printf("  Pfa on %u fresh windows  %.3g\n", WINDOWS, level_pfa);

  int differs = m != EU_FALSE_ALARM_M || e != EU_FALSE_ALARM_E;
  printf("  M, E of the test %u, %u (%s)\n", EU_FALSE_ALARM_M, EU_FALSE_ALARM_E,
         differs ? "DIFFERENT" : "equal");
  return differs;
}

/* ===========================================================================
 * 3. Detection probability at CFAR order 16
 * =========================================================================== */

static void report_pd_table(const char *title, unsigned table, unsigned column) {
  char   name[32];
  double best = INFINITY;

  for (unsigned kind = 0; kind < KINDS; kind++) {
    best = fmin(best, snr_db[det_index(0, kind)][column]);
  }
  printf("\n%s\n", title);
  printf("  %-12s", "detector");
  for (unsigned s = 0; s < SHOWN; s++) printf(" %5.0fdB", shown_db[s]);
  printf(" %7s %7s\n", "loss", "to best");
  for (unsigned kind = 0; kind < KINDS; kind++) {
    unsigned d = det_index(0, kind);
    printf("  %-12s", label(d, name, sizeof(name)));
    for (unsigned s = 0; s < SHOWN; s++) printf(" %7.3f", pd_shown[table][d][s]);
    print_db(loss(d, column));
    print_db(snr_db[d][column] - best);
    printf("\n");
  }
}

/* ===========================================================================
 * 4. CFAR loss against the interferer power
 * =========================================================================== */

static void report_losses(void) {
  printf("\n4. CFAR loss at Pd = %.1f against CA without interference, in dB\n\n", PD);
  printf("%u adjacent interferer cells at a random place in the window. The fixed powers\n",
         INTERFERERS);
  printf("share %u windows (seed %d); the last column puts the interferers at the\n", WINDOWS,
         SEED_FIXED);
  printf("target's power, on %u windows (seed %d). \"none\" means Pd stays below %.1f\n",
         MATCHED_WINDOWS, SEED_MATCHED, PD);
  printf("up to 40 dB SNR.\n");

  for (unsigned o = 0; o < ORDERS; o++) {
    char name[32];
    printf("\nCFAR order %u\n", order[o]);
    printf("  %-12s %7s", "detector", "none");
    for (unsigned p = 1; p < POWERS; p++) printf(" %5.0fdB", power_db[p]);
    printf(" %7s\n", "matched");
    for (unsigned kind = 0; kind < KINDS; kind++) {
      unsigned d = det_index(o, kind);
      printf("  %-12s", label(d, name, sizeof(name)));
      for (unsigned c = 0; c < COLUMNS; c++) print_db(loss(d, c));
      printf("\n");
    }
  }
}

/* ===========================================================================
 * 5. Figures the paper's text gives
 * =========================================================================== */

/* Detector of the lowest loss at one order and column */
static unsigned best_kind(unsigned o, unsigned column) {
  unsigned best = KIND_CA;
  for (unsigned kind = 1; kind < KINDS; kind++) {
    if (!(snr_db[det_index(o, kind)][column] >= snr_db[det_index(o, best)][column])) best = kind;
  }
  return best;
}

static double to_best(unsigned o, unsigned kind, unsigned column) {
  return snr_db[det_index(o, kind)][column] - snr_db[det_index(o, best_kind(o, column))][column];
}

static void paper_row(const char *what, double paper, double model) {
  printf("  %-44s %6.1f", what, paper);
  print_db(model);
  printf("\n");
}

static void report_paper(void) {
  printf("\n5. Figures of the paper's section 4 against the model, in dB\n\n");
  printf("Without interference the loss is against CA. With interference it is read\n");
  printf("as the distance to the best detector of the same order.\n\n");
  printf("  %-44s %6s %7s\n", "case", "paper", "model");

  paper_row("order 16, no interference, Sum_4", 0.5, loss(det_index(0, KIND_SUM4), 0));
  paper_row("order 16, no interference, OS", 0.7, loss(det_index(0, KIND_OS), 0));
  paper_row("order 16, no interference, CCA", 0.9, loss(det_index(0, KIND_CCA), 0));
  paper_row("order 16, 15 dB, OS", 1.0, to_best(0, KIND_OS, COLUMN_15DB));
  paper_row("order 16, 15 dB, CCA", 1.0, to_best(0, KIND_CCA, COLUMN_15DB));
  paper_row("order 16, 15 dB, CA", 5.6, to_best(0, KIND_CA, COLUMN_15DB));
  paper_row("order 19, 15 dB, Sum_2", 0.2, to_best(1, KIND_SUM2, COLUMN_15DB));
  paper_row("order 19, 15 dB, CCA", 0.7, to_best(1, KIND_CCA, COLUMN_15DB));
  paper_row("order 19, 15 dB, OS", 1.0, to_best(1, KIND_OS, COLUMN_15DB));
  paper_row("order 19, 15 dB, Sum_8", 2.2, to_best(1, KIND_SUM8, COLUMN_15DB));
  paper_row("order 19, 15 dB, CA", 5.5, to_best(1, KIND_CA, COLUMN_15DB));

  printf("\n  %-44s %6s %7s\n", "best detector at 15 dB", "paper", "model");
  static const char *const paper_best[ORDERS] = {"Sum_8", "Sum_4", "Sum_2"};
  for (unsigned o = 0; o < ORDERS; o++) {
    char what[48];
    snprintf(what, sizeof(what), "order %u", order[o]);
    printf("  %-44s %6s %7s\n", what, paper_best[o], kind_name[best_kind(o, COLUMN_15DB)]);
  }

  printf("\n  Order 24, powers where CCA beats every Sum-n (paper: above 17 dB):");
  unsigned shown = 0;
  for (unsigned p = 1; p < POWERS; p++) {
    double cca = snr_db[det_index(2, KIND_CCA)][p];
    int    wins = 1;
    for (unsigned kind = KIND_SUM2; kind <= KIND_SUM8; kind++) {
      if (!(cca < snr_db[det_index(2, kind)][p])) wins = 0;
    }
    if (wins) {
      printf(" %.0f dB", power_db[p]);
      shown++;
    }
  }
  printf("%s\n", shown ? "" : " none");
}

/* ===========================================================================
 * Main
 * =========================================================================== */

/* Levels of every detector on one window set at one power, then the SNR
 * where each reaches Pd, and the Pd of a table where one is asked for */
static void measure(const eu_mc_windows_t *win, double *level, unsigned column, double inr,
                    int table) {
  eu_mc_levels(det, DETECTORS, scale, win, inr, level);
  for (unsigned d = 0; d < DETECTORS; d++) {
    const double *own = level + (size_t)d * win->count;
    snr_db[d][column] = eu_mc_snr_at(own, win->count, PD);
    if (column == 0) pfa_fresh[d] = eu_mc_pfa(own, win->count);
    for (unsigned s = 0; table >= 0 && s < SHOWN; s++) {
      pd_shown[table][d][s] = eu_mc_pd(own, win->count, shown_db[s]);
    }
  }
}

int main(void) {
  eu_mc_windows_t win;
  clock_t         start = clock();
  double         *level = alloc_levels(DETECTORS, WINDOWS);

  printf("Eupen-RSP reference model: CFAR multipliers and the N = 32 comparison of\n");
  printf("\"A CFAR Algorithm Based on Summations Processing\", computed with the model's\n");
  printf("estimator (eu_cfar_stat) on exponential cells and Swerling I targets.\n\n");

  eu_mc_scales(det, DETECTORS, PFA, TRIALS, SEED_ALPHA, scale);

  eu_mc_windows(&win, WINDOWS, SIDE, 0, SEED_CLEAR);
  measure(&win, level, 0, 0.0, 0);
  eu_mc_windows_free(&win);

  eu_mc_windows(&win, WINDOWS, SIDE, INTERFERERS, SEED_FIXED);
  for (unsigned p = 1; p < POWERS; p++) {
    measure(&win, level, p, pow(10.0, power_db[p] / 10.0), p == COLUMN_15DB ? 1 : -1);
  }
  eu_mc_windows_free(&win);
  free(level);

  eu_mc_windows(&win, MATCHED_WINDOWS, SIDE, INTERFERERS, SEED_MATCHED);
  for (unsigned d = 0; d < DETECTORS; d++) {
    snr_db[d][POWERS] = eu_mc_snr_at_matched(&det[d], scale[d], &win, PD);
  }
  eu_mc_windows_free(&win);

  report_multipliers();
  int failed = report_false_alarm();
  printf("\n3. Detection probability at CFAR order 16, %u windows per background\n", WINDOWS);
  printf("\nCA reaches Pd = %.1f at %.2f dB SNR without interference.\n", PD, snr_db[0][0]);
  report_pd_table("Homogeneous background", 0, 0);
  report_pd_table("Eight adjacent interferer cells at 15 dB", 1, COLUMN_15DB);
  report_losses();
  report_paper();

  printf("\nComputed in %.0f s of CPU time.\n", (double)(clock() - start) / CLOCKS_PER_SEC);
  if (failed) {
    printf("\nERROR: the scale of section 2 differs from EU_FALSE_ALARM_M and EU_FALSE_ALARM_E,\n");
    printf("which the false-alarm test uses (dv/model/eu_mc.h).\n");
  }
  return failed;
}
