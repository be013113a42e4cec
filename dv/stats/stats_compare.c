/* =============================================================================
 * stats_compare.c : detection probability of the CFAR modes at N = 32
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "eu_mc.h"
#include "eu_regs.h"

#define PFA           1e-4
#define ALPHA_TRIALS  1000000ull
#define WINDOWS       200000u
#define SIDE          16u
#define CELLS         (2 * SIDE)
#define INTERFERERS   8u
#define INTERFERER_DB 15.0
#define DETECTORS     6

/* CFAR order 16 at N = 32, as in the results section of "A CFAR Algorithm Based on
 * Summations Processing" */
static const eu_mc_det_t det[DETECTORS] = {
    {EU_MODE_CA, SIDE, 0, 0},  {EU_MODE_OS, SIDE, 0, 16},  {EU_MODE_CM, SIDE, 0, 16},
    {EU_MODE_SUM, SIDE, 1, 8}, {EU_MODE_SUM, SIDE, 2, 4}, {EU_MODE_SUM, SIDE, 3, 2},
};

static int failures;

/* Levels of every detector on one set of windows */
static double *levels(const double *scale, unsigned interferers, double inr, uint64_t seed) {
  eu_mc_windows_t win;
  double         *level = malloc((size_t)DETECTORS * WINDOWS * sizeof(double));
  if (!level) {
    fprintf(stderr, "out of memory\n");
    exit(2);
  }
  eu_mc_windows(&win, WINDOWS, SIDE, interferers, seed);
  eu_mc_levels(det, DETECTORS, scale, &win, inr, level);
  eu_mc_windows_free(&win);
  return level;
}

int main(void) {
  double scale[DETECTORS], clear_db[DETECTORS], interfered_db[DETECTORS];
  char   name[32];

  eu_mc_scales(det, DETECTORS, PFA, ALPHA_TRIALS, 31, scale);
  double *clear      = levels(scale, 0, 0.0, 32);
  double *interfered = levels(scale, INTERFERERS, pow(10.0, INTERFERER_DB / 10.0), 33);

  printf("N = %u, Pfa = %g, %llu Monte Carlo trials, %u windows per background\n", CELLS, PFA,
         ALPHA_TRIALS, WINDOWS);
  printf("  %-12s %12s %10s %10s %12s\n", "detector", "scale on Z", "Pfa", "SNR dB", "with 15 dB");
  for (unsigned d = 0; d < DETECTORS; d++) {
    const double *level = clear + (size_t)d * WINDOWS;
    double        pfa   = eu_mc_pfa(level, WINDOWS);
    clear_db[d]         = eu_mc_snr_at(level, WINDOWS, 0.5);
    interfered_db[d]    = eu_mc_snr_at(interfered + (size_t)d * WINDOWS, WINDOWS, 0.5);
    printf("  %-12s %12.6f %10.3g %10.2f %12.2f\n", eu_mc_det_name(&det[d], name, sizeof(name)),
           scale[d], pfa, clear_db[d], interfered_db[d]);

    /* Rate of each multiplier on fresh homogeneous windows */
    if (pfa < 0.5 * PFA || pfa > 2.0 * PFA) {
      printf("FAIL: %s false-alarm rate %.3g on fresh windows\n", name, pfa);
      failures++;
    }
  }

  /* CA detection probability has the closed form (1 + s/(1 + snr))^-N */
  double worst = 0.0;
  for (double snr_db = 0.0; snr_db <= 40.0; snr_db += 0.25) {
    double closed = pow(1.0 + scale[0] / (1.0 + pow(10.0, snr_db / 10.0)), -(double)CELLS);
    worst         = fmax(worst, fabs(eu_mc_pd(clear, WINDOWS, snr_db) - closed));
  }
  printf("CA Pd against its closed form: largest difference %.2g\n", worst);
  if (!(worst <= 0.01)) failures++;

  /* No mode beats CA in a homogeneous background, and interferers cost CA dearly */
  for (unsigned d = 1; d < DETECTORS; d++) {
    if (!(clear_db[d] >= clear_db[0] - 0.1)) {
      printf("FAIL: %s beats CA without interference\n",
             eu_mc_det_name(&det[d], name, sizeof(name)));
      failures++;
    }
  }
  if (!(interfered_db[0] - clear_db[0] > 3.0)) {
    printf("FAIL: interferers cost CA less than 3 dB\n");
    failures++;
  }

  free(clear);
  free(interfered);
  printf("\n%s\n", failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}
