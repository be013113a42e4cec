/* =============================================================================
 * stats_cm_alpha.c : clutter-map multiplier against the closed form
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <time.h>

#include "eu_gen.h"
#include "eu_mc.h"
#include "eu_model.h"
#include "eu_regs.h"

#define PFA         1e-4
#define TOLERANCE   0.10
#define TRIAL_SEED  11
#define CHECK_SEED  12

/* False alarms allowed in 100/Pfa fresh trials, as for the RTL range pass */
#define ALARMS_LOW  60
#define ALARMS_HIGH 140

static double seconds(void) {
  struct timespec now;
  clock_gettime(CLOCK_MONOTONIC, &now);
  return (double)now.tv_sec + 1e-9 * (double)now.tv_nsec;
}

/* ===========================================================================
 * Monte Carlo against the closed form
 * =========================================================================== */

static int compare(unsigned wlog2, uint64_t trials, double *alpha) {
  double start  = seconds();
  double mc     = eu_mc_cm_alpha(wlog2, PFA, trials, TRIAL_SEED + wlog2);
  double time   = seconds() - start;
  double closed = eu_mc_cm_closed_alpha(wlog2, PFA);
  double diff   = mc / closed - 1.0;
  int    pass   = fabs(diff) <= TOLERANCE;

  printf("  %2u %12.4f %12.4f %+8.2f%% %8.2f  %s\n", wlog2, mc, closed, 100.0 * diff, time,
         pass ? "ok" : "FAIL");
  *alpha = mc;
  return pass;
}

/* ===========================================================================
 * Main
 * =========================================================================== */

/* Argument: W, by default every W from 1 to 8 with the false-alarm test's W checked in full */
int main(int argc, char **argv) {
  uint64_t trials = (uint64_t)llround(100.0 / PFA);
  unsigned first = 1, last = 8;
  int      failed = 0;
  double   alpha[9], start = seconds();

  if (argc >= 2) {
    first = last = (unsigned)atoi(argv[1]);
    if (first < 1 || first > 8) {
      fprintf(stderr, "usage: %s [W]\n", argv[0]);
      return 2;
    }
  }

  printf("Clutter-map alpha at Pfa = %g, %llu steady-state trials per W\n", PFA,
         (unsigned long long)trials);
  printf("  %2s %12s %12s %9s %8s\n", "W", "Monte Carlo", "closed form", "diff", "seconds");
  for (unsigned w = first; w <= last; w++) failed |= !compare(w, trials, &alpha[w]);

  if (first <= EU_CM_FALSE_ALARM_W && EU_CM_FALSE_ALARM_W <= last) {
    unsigned w = EU_CM_FALSE_ALARM_W;
    uint32_t m, e;
    double   rate;

    eu_scale(alpha[w], &m, &e);
    double   quantized = ldexp((double)m, (int)e - EU_SCALE_BIAS);
    uint64_t alarms    = eu_mc_cm_alarms(w, m, e, trials, CHECK_SEED, &rate);

    printf("\nW = %u\n", w);
    printf("alpha_cm   %.6f\n", alpha[w]);
    printf("scale_m    %u (0x%04X)\n", m, m);
    printf("scale_e    %u\n", e);
    printf("quantized  %.8f\n", quantized);
    printf("fresh trials: %llu false alarms in %llu, expected %d to %d\n",
           (unsigned long long)alarms, (unsigned long long)trials, ALARMS_LOW, ALARMS_HIGH);
    printf("true Pfa of the quantized scale about %.3g (%.1f per %llu cells)\n", rate,
           rate * (double)trials, (unsigned long long)trials);
    if (fabs(quantized - alpha[w]) > alpha[w] * 0x1.0p-15) failed = 1;
    if (alarms < ALARMS_LOW || alarms > ALARMS_HIGH) failed = 1;

    /* Scale that the RTL false-alarm test takes from eu_mc.h */
    int differs = m != EU_CM_FALSE_ALARM_M || e != EU_CM_FALSE_ALARM_E;
    printf("false-alarm test scale M %u, E %u in eu_mc.h: %s\n", EU_CM_FALSE_ALARM_M,
           EU_CM_FALSE_ALARM_E, differs ? "DIFFERENT" : "equal");
    if (differs) failed = 1;
  }

  printf("run time %.1f s\n", seconds() - start);
  printf("%s\n", failed ? "TEST FAILED" : "TEST PASSED");
  return failed;
}
