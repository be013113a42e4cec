/* =============================================================================
 * stats_alpha.c : Monte Carlo CFAR multipliers against closed forms
 * ============================================================================= */

#include <math.h>
#include <stdio.h>

#include "eu_mc.h"
#include "eu_regs.h"

#define PFA       1e-4
#define TRIALS    1000000ull
#define TOLERANCE 0.10

static int failures;

static void compare(const char *label, double monte_carlo, double closed) {
  double ratio = monte_carlo / closed;
  int    pass  = fabs(ratio - 1.0) <= TOLERANCE;
  printf("  %-16s %12.5f %12.5f %8.4f  %s\n", label, monte_carlo, closed, ratio,
         pass ? "ok" : "FAIL");
  if (!pass) failures++;
}

/* ===========================================================================
 * Rank-ordered detector against its closed form
 * =========================================================================== */

static void os_ranks(unsigned cells, const unsigned *rank, unsigned count, uint64_t seed) {
  eu_mc_det_t det[4];
  double      scale[4];

  for (unsigned i = 0; i < count; i++) {
    det[i] = (eu_mc_det_t){EU_MODE_OS, cells / 2, 0, rank[i]};
  }
  eu_mc_scales(det, count, PFA, TRIALS, seed, scale);
  for (unsigned i = 0; i < count; i++) {
    char label[32];
    snprintf(label, sizeof(label), "OS N=%u k=%u", cells, rank[i]);
    compare(label, scale[i], eu_mc_closed_scale(&det[i], PFA));
  }
}

static void os_pairs(void) {
  static const unsigned rank16[] = {12, 4};
  static const unsigned rank32[] = {24, 16};
  static const unsigned rank64[] = {48, 8};
  static const unsigned rank128[] = {96};

  printf("OS multiplier at Pfa = %g, %llu trials\n", PFA, TRIALS);
  printf("  %-16s %12s %12s %8s\n", "detector", "Monte Carlo", "closed form", "ratio");
  os_ranks(16, rank16, 2, 101);
  os_ranks(32, rank32, 2, 102);
  os_ranks(64, rank64, 2, 103);
  os_ranks(128, rank128, 1, 104);
}

/* ===========================================================================
 * Every mode at N = 32
 * =========================================================================== */

enum { CA, GO, SO, OS, CM, CM_ALL, SUM_ALL, SUM2, SUM4, SUM8, MODES };

static void every_mode(void) {
  static const eu_mc_det_t det[MODES] = {
      [CA] = {EU_MODE_CA, 16, 0, 0},       [GO] = {EU_MODE_GO, 16, 0, 0},
      [SO] = {EU_MODE_SO, 16, 0, 0},       [OS] = {EU_MODE_OS, 16, 0, 24},
      [CM] = {EU_MODE_CM, 16, 0, 24},      [CM_ALL] = {EU_MODE_CM, 16, 0, 32},
      [SUM_ALL] = {EU_MODE_SUM, 16, 1, 16}, [SUM2] = {EU_MODE_SUM, 16, 1, 8},
      [SUM4] = {EU_MODE_SUM, 16, 2, 4},    [SUM8] = {EU_MODE_SUM, 16, 3, 2},
  };
  double scale[MODES];

  eu_mc_scales(det, MODES, PFA, TRIALS, 7, scale);

  printf("\nEvery mode at N = 32, Pfa = %g, %llu trials\n", PFA, TRIALS);
  printf("  %-16s %12s %12s\n", "detector", "scale on Z", "alpha");
  for (unsigned i = 0; i < MODES; i++) {
    char name[32];
    printf("  %-16s %12.6f %12.4f\n", eu_mc_det_name(&det[i], name, sizeof(name)), scale[i],
           eu_mc_det_alpha(&det[i], scale[i]));
  }

  printf("\nMean-level multipliers on Z against their closed forms\n");
  printf("  %-16s %12s %12s %8s\n", "detector", "Monte Carlo", "closed form", "ratio");
  compare("CA", scale[CA], eu_mc_closed_scale(&det[CA], PFA));
  compare("GO", scale[GO], eu_mc_closed_scale(&det[GO], PFA));
  compare("SO", scale[SO], eu_mc_closed_scale(&det[SO], PFA));
  compare("OS k=24", scale[OS], eu_mc_closed_scale(&det[OS], PFA));

  /* Same trials, so the uncensored ordered modes must give the CA value exactly */
  if (scale[CM_ALL] != scale[CA] || scale[SUM_ALL] != scale[CA]) {
    printf("FAIL: uncensored CM %.6f or Sum_2 %.6f differs from CA %.6f\n", scale[CM_ALL],
           scale[SUM_ALL], scale[CA]);
    failures++;
  }

  /* On every trial Z_GO >= Z_CA/2 >= Z_SO and Z_CM(24) <= Z_CA */
  if (!(scale[GO] <= 2.0 * scale[CA] && 2.0 * scale[CA] <= scale[SO] &&
        scale[CM] >= scale[CA])) {
    printf("FAIL: multipliers out of order, GO %.6f, 2 CA %.6f, SO %.6f, CM %.6f\n", scale[GO],
           2.0 * scale[CA], scale[SO], scale[CM]);
    failures++;
  }
}

int main(void) {
  os_pairs();
  every_mode();
  printf("\n%s\n", failures ? "TEST FAILED" : "TEST PASSED");
  return failures ? 1 : 0;
}
