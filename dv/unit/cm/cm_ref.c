/* =============================================================================
 * cm_ref.c : clutter-map update and decision, from the specification
 * ============================================================================= */

#include <stdint.h>

/* The simulator builds this file as C++ and calls it with C linkage */
#ifdef __cplusplus
extern "C" {
#endif
uint64_t eu_cm_update(uint64_t m, uint32_t x, int wlog2, int init);
int eu_cm_decide(uint64_t m, uint32_t x, uint32_t scale_m, uint32_t scale_e);
#ifdef __cplusplus
}
#endif

#define MU_MASK ((UINT64_C(1) << 63) - 1)
#define POWER_MASK ((UINT32_C(1) << 31) - 1)

typedef __int128 wide;
typedef unsigned __int128 uwide;

/* floor(a / 2^s) for a signed a, without relying on the shift of a negative */
static wide floor_shift(wide a, int s) {
  wide unit = (wide)1 << s;
  if (a >= 0) return a / unit;
  return -((-a + unit - 1) / unit);
}

uint64_t eu_cm_update(uint64_t m, uint32_t x, int wlog2, int init) {
  wide mu = (wide)(m & MU_MASK);
  wide target = (wide)(x & POWER_MASK) << 32;
  if (init) return (uint64_t)target;
  return (uint64_t)(mu + floor_shift(target - mu, wlog2));
}

int eu_cm_decide(uint64_t m, uint32_t x, uint32_t scale_m, uint32_t scale_e) {
  uint64_t mu = m & MU_MASK;
  uint32_t power = x & POWER_MASK;
  int lead = 62;
  uint64_t mant;
  int sh;
  int d;
  uint64_t prod;

  if (mu == 0) return power > 0;

  while (!((mu >> lead) & 1)) lead--;
  if (lead >= 15) {
    mant = mu >> (lead - 15);
    sh = lead - 15;
  } else {
    mant = mu;
    sh = 0;
  }

  prod = (uint64_t)(scale_m & 0xFFFF) * mant;
  d = (int)(scale_e & 0x1F) + sh - 58;
  if (d >= 0) return (uwide)power > ((uwide)prod << d);
  if (-d >= 64) return power > 0;
  return (uint64_t)power > (prod >> -d);
}
