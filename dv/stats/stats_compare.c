/* =============================================================================
 * stats_compare.c : detection probability of the CFAR modes at N = 32
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "eu_regs.h"
#include "stats_mc.h"

#define PFA            1e-4
#define ALPHA_TRIALS   1000000ull
#define WINDOW_TRIALS  200000u
#define SIDE           16u
#define CELLS          (2 * SIDE)
#define INTERFERERS    8u
#define INTERFERER_DB  15.0
#define SNR_LOW_DB     0.0
#define SNR_STEP_DB    0.25
#define SNR_POINTS     161
#define DETECTORS      6

/* CFAR order 16 at N = 32, as in the results section of "A CFAR Algorithm Based on
 * Summations Processing" */
static const stats_det_t det[DETECTORS] = {
    {EU_MODE_CA, SIDE, 0, 0},  {EU_MODE_OS, SIDE, 0, 16},  {EU_MODE_CM, SIDE, 0, 16},
    {EU_MODE_SUM, SIDE, 1, 8}, {EU_MODE_SUM, SIDE, 2, 4}, {EU_MODE_SUM, SIDE, 3, 2},
};

static int failures;

/* ===========================================================================
 * Detection probability of Swerling I targets
 * =========================================================================== */

static double snr_db(unsigned i) { return SNR_LOW_DB + SNR_STEP_DB * i; }

/* Given Z, an exponential CUT of mean mu·(1 + snr) exceeds s·Z with probability
 * exp(-s·Z / (mu·(1 + snr))), so averaging that over windows needs no CUT draws. */
static void detection(const double *scale, int interference, uint64_t seed,
                      double pd[DETECTORS][SNR_POINTS], double *pfa) {
  stats_rng_t rng;
  uint32_t    window[CELLS];
  double      gain[SNR_POINTS];
  double      interferer = STATS_NOISE_MEAN * (1.0 + pow(10.0, INTERFERER_DB / 10.0));

  for (unsigned i = 0; i < SNR_POINTS; i++) gain[i] = 1.0 + pow(10.0, snr_db(i) / 10.0);
  for (unsigned d = 0; d < DETECTORS; d++) {
    pfa[d] = 0.0;
    for (unsigned i = 0; i < SNR_POINTS; i++) pd[d][i] = 0.0;
  }

  stats_rng_seed(&rng, seed);
  for (unsigned t = 0; t < WINDOW_TRIALS; t++) {
    for (unsigned j = 0; j < CELLS; j++) window[j] = stats_rng_cell(&rng, STATS_NOISE_MEAN);

    /* One block of adjacent interferer cells at a random place in the window */
    if (interference) {
      unsigned start = (unsigned)(stats_rng_uniform(&rng) * (CELLS - INTERFERERS + 1)) %
                       (CELLS - INTERFERERS + 1);
      for (unsigned j = 0; j < INTERFERERS; j++) {
        window[start + j] = stats_rng_cell(&rng, interferer);
      }
    }

    for (unsigned d = 0; d < DETECTORS; d++) {
      double level = scale[d] * (double)stats_det_stat(&det[d], window, window + SIDE) /
                     STATS_NOISE_MEAN;
      pfa[d] += exp(-level);
      for (unsigned i = 0; i < SNR_POINTS; i++) pd[d][i] += exp(-level / gain[i]);
    }
  }

  for (unsigned d = 0; d < DETECTORS; d++) {
    pfa[d] /= WINDOW_TRIALS;
    for (unsigned i = 0; i < SNR_POINTS; i++) pd[d][i] /= WINDOW_TRIALS;
  }
}

/* SNR in dB at which a curve crosses Pd = 0.5, by linear interpolation */
static double snr_at_half(const double *pd) {
  for (unsigned i = 1; i < SNR_POINTS; i++) {
    if (pd[i - 1] < 0.5 && pd[i] >= 0.5) {
      return snr_db(i - 1) + SNR_STEP_DB * (0.5 - pd[i - 1]) / (pd[i] - pd[i - 1]);
    }
  }
  return NAN;
}

/* ===========================================================================
 * Report
 * =========================================================================== */

static void print_table(const char *title, double pd[DETECTORS][SNR_POINTS], const double *pfa,
                        double reference_db) {
  static const double shown_db[] = {5, 10, 12, 14, 16, 18, 20, 25, 30};
  char                name[32];
  double              best = INFINITY;

  for (unsigned d = 0; d < DETECTORS; d++) best = fmin(best, snr_at_half(pd[d]));
  printf("\n%s\n", title);
  printf("  %-12s %9s", "detector", "Pfa");
  for (unsigned s = 0; s < sizeof(shown_db) / sizeof(shown_db[0]); s++) {
    printf(" %5.0fdB", shown_db[s]);
  }
  printf(" %8s %8s\n", "loss dB", "to best");
  for (unsigned d = 0; d < DETECTORS; d++) {
    printf("  %-12s %9.3g", stats_det_name(&det[d], name, sizeof(name)), pfa[d]);
    for (unsigned s = 0; s < sizeof(shown_db) / sizeof(shown_db[0]); s++) {
      unsigned i = (unsigned)lround((shown_db[s] - SNR_LOW_DB) / SNR_STEP_DB);
      printf(" %7.3f", pd[d][i]);
    }
    printf(" %8.2f %8.2f\n", snr_at_half(pd[d]) - reference_db, snr_at_half(pd[d]) - best);
  }
}

int main(void) {
  static double pd_clear[DETECTORS][SNR_POINTS], pd_interfered[DETECTORS][SNR_POINTS];
  double        scale[DETECTORS], pfa_clear[DETECTORS], pfa_interfered[DETECTORS];
  char          name[32];

  stats_mc_scales(det, DETECTORS, PFA, ALPHA_TRIALS, 31, scale);
  printf("Multipliers at N = %u, Pfa = %g, %llu Monte Carlo trials\n", CELLS, PFA, ALPHA_TRIALS);
  printf("  %-12s %12s %12s\n", "detector", "scale on Z", "alpha");
  for (unsigned d = 0; d < DETECTORS; d++) {
    printf("  %-12s %12.6f %12.4f\n", stats_det_name(&det[d], name, sizeof(name)), scale[d],
           stats_det_alpha(&det[d], scale[d]));
  }

  detection(scale, 0, 32, pd_clear, pfa_clear);
  detection(scale, 1, 33, pd_interfered, pfa_interfered);

  /* CFAR loss against CA in a homogeneous background, at Pd = 0.5 */
  double reference_db = snr_at_half(pd_clear[0]);
  printf("\nSwerling I targets, %u windows per background, loss against CA without\n",
         WINDOW_TRIALS);
  printf("interference at Pd = 0.5 (CA crosses it at %.2f dB)\n", reference_db);
  print_table("Homogeneous background", pd_clear, pfa_clear, reference_db);
  print_table("Eight adjacent interferer cells at 15 dB", pd_interfered, pfa_interfered,
              reference_db);

  /* ==========================================================================
   * Checks of the method, not of the paper's figures
   * ========================================================================== */

  /* Rate of each multiplier on fresh homogeneous windows */
  for (unsigned d = 0; d < DETECTORS; d++) {
    if (pfa_clear[d] < 0.5 * PFA || pfa_clear[d] > 2.0 * PFA) {
      printf("FAIL: %s false-alarm rate %.3g on fresh windows\n",
             stats_det_name(&det[d], name, sizeof(name)), pfa_clear[d]);
      failures++;
    }
  }

  /* CA detection probability has the closed form (1 + s/(1 + snr))^-N */
  double worst = 0.0;
  for (unsigned i = 0; i < SNR_POINTS; i++) {
    double closed = pow(1.0 + scale[0] / (1.0 + pow(10.0, snr_db(i) / 10.0)), -(double)CELLS);
    worst         = fmax(worst, fabs(pd_clear[0][i] - closed));
  }
  printf("\nCA Pd against its closed form: largest difference %.4f\n", worst);
  if (worst > 0.01) failures++;

  /* No mode beats CA in a homogeneous background, and interferers cost CA dearly */
  for (unsigned d = 1; d < DETECTORS; d++) {
    if (snr_at_half(pd_clear[d]) < reference_db - 0.1) {
      printf("FAIL: %s beats CA without interference\n",
             stats_det_name(&det[d], name, sizeof(name)));
      failures++;
    }
  }
  if (!(snr_at_half(pd_interfered[0]) - reference_db > 3.0)) {
    printf("FAIL: interferers cost CA less than 3 dB\n");
    failures++;
  }

  printf("\n%s\n", failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}
