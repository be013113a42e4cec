/* =============================================================================
 * stats_scale.c : descriptor threshold scale from the Monte Carlo multiplier
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "eu_gen.h"
#include "eu_mc.h"
#include "eu_model.h"
#include "eu_regs.h"

#define TRIAL_SEED 1
#define CHECK_SEED 2

/* False alarms allowed in 100/Pfa fresh trials, as for the RTL range pass */
#define ALARMS_LOW  60
#define ALARMS_HIGH 140

/* ===========================================================================
 * Fresh trials through the model's compare
 * =========================================================================== */

/* Independent form of x·2^26 > M·Z·2^E */
static int exceeds(uint32_t x, uint64_t z, uint32_t m, uint32_t e) {
  unsigned __int128 left  = (unsigned __int128)x << 26;
  unsigned __int128 right = (unsigned __int128)z * m;
  return left > (right << e);
}

/* Also returns the conditional false-alarm probability exp(-s·Z/mean) averaged
 * over the trials, which estimates the true rate far more tightly than the count. */
static unsigned check_alarms(const eu_mc_det_t *det, uint32_t m, uint32_t e, uint64_t trials,
                             unsigned *mismatches, double *rate) {
  double      scale = ldexp((double)m, (int)e - 26);
  double      sum   = 0.0;
  eu_rng_t rng;
  uint32_t    lead[64], lag[64];
  unsigned    alarms = 0;

  *mismatches = 0;
  eu_rng_seed(&rng, CHECK_SEED);
  for (uint64_t t = 0; t < trials; t++) {
    uint32_t x = eu_mc_cell(&rng, EU_MC_NOISE_MEAN);
    for (unsigned j = 0; j < det->p; j++) lead[j] = eu_mc_cell(&rng, EU_MC_NOISE_MEAN);
    for (unsigned j = 0; j < det->p; j++) lag[j] = eu_mc_cell(&rng, EU_MC_NOISE_MEAN);
    uint64_t z        = eu_mc_det_stat(det, lead, lag);
    int      decision = eu_cfar_decide(x, z, m, e);
    if (decision != exceeds(x, z, m, e)) (*mismatches)++;
    alarms += decision;
    sum += exp(-scale * (double)z / EU_MC_NOISE_MEAN);
  }
  *rate = sum / (double)trials;
  return alarms;
}

/* ===========================================================================
 * Main
 * =========================================================================== */

/* Arguments: MODE P NLOG2 K [PFA], by default the false-alarm test's Sum_2 */
int main(int argc, char **argv) {
  const eu_mc_det_t test = {EU_MODE_SUM, EU_FALSE_ALARM_P, EU_FALSE_ALARM_NLOG2, EU_FALSE_ALARM_K};
  eu_mc_det_t       det  = test;
  double      pfa = 1e-4;
  char        name[32];
  uint32_t    m, e;
  unsigned    mismatches;
  double      rate;

  if (argc >= 5) {
    det = (eu_mc_det_t){(unsigned)atoi(argv[1]), (unsigned)atoi(argv[2]),
                        (unsigned)atoi(argv[3]), (unsigned)atoi(argv[4])};
  }
  if (argc >= 6) pfa = atof(argv[5]);
  if (det.p < 2 || det.p > 64 || det.mode > EU_MODE_SUM || pfa <= 0.0 || pfa >= 0.01) {
    fprintf(stderr, "usage: %s [MODE P NLOG2 K [PFA]]\n", argv[0]);
    return 2;
  }
  uint64_t trials = (uint64_t)llround(100.0 / pfa);

  double scale = eu_mc_scale(&det, pfa, trials, TRIAL_SEED);
  eu_scale(scale, &m, &e);
  double quantized = ldexp((double)m, (int)e - 26);

  printf("detector   %s, P = %u per side, Pfa = %g, %llu trials\n",
         eu_mc_det_name(&det, name, sizeof(name)), det.p, pfa, (unsigned long long)trials);
  printf("alpha      %.6f\n", eu_mc_det_alpha(&det, scale));
  printf("scale      %.8f\n", scale);
  printf("scale_m    %u (0x%04X)\n", m, m);
  printf("scale_e    %u\n", e);
  printf("quantized  %.8f\n", quantized);

  /* Precision, and the count the RTL range pass must also meet */
  int      failed = fabs(quantized - scale) > scale * 0x1.0p-15;
  unsigned alarms = check_alarms(&det, m, e, trials, &mismatches, &rate);
  printf("fresh trials: %u false alarms in %llu, expected %d to %d\n", alarms,
         (unsigned long long)trials, ALARMS_LOW, ALARMS_HIGH);
  printf("true Pfa of the quantized scale about %.3g (%.1f per %llu cells)\n", rate,
         rate * (double)trials, (unsigned long long)trials);
  if (alarms < ALARMS_LOW || alarms > ALARMS_HIGH) failed = 1;
  if (mismatches) {
    printf("eu_cfar_decide differs from the wide compare on %u trials\n", mismatches);
    failed = 1;
  }
  if (m < 32768 && e > 0) {
    printf("mantissa %u leaves a bit unused\n", m);
    failed = 1;
  }

  /* Scale that top_false_alarm takes from eu_mc.h */
  if (det.mode == test.mode && det.p == test.p && det.nlog2 == test.nlog2 && det.k == test.k &&
      pfa == 1e-4) {
    int differs = m != EU_FALSE_ALARM_M || e != EU_FALSE_ALARM_E;
    printf("false-alarm test scale M %u, E %u in eu_mc.h: %s\n", EU_FALSE_ALARM_M,
           EU_FALSE_ALARM_E, differs ? "DIFFERENT" : "equal");
    if (differs) failed = 1;
  } else {
    printf("false-alarm test scale not compared, the detector or Pfa is not the test's\n");
  }

  printf("%s\n", failed ? "TEST FAILED" : "TEST PASSED");
  return failed;
}
