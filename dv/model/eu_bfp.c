/* =============================================================================
 * eu_bfp.c : block-floating-point encode and decode
 * ============================================================================= */

#include "eu_bfp.h"

static int32_t low_half(uint32_t sample) { return (int16_t)(sample & 0xFFFFu); }
static int32_t high_half(uint32_t sample) { return (int16_t)(sample >> 16); }

static int32_t round_half_even(int32_t value, unsigned shift) {
  if (shift == 0) return value;
  int32_t quotient = value >> shift;
  int32_t rest     = value - quotient * (1 << shift);
  int32_t half     = 1 << (shift - 1);
  if (rest > half || (rest == half && (quotient & 1))) quotient++;
  return quotient;
}

static int fits(int32_t value, unsigned expo) {
  int32_t limit = 64 << expo;
  return value >= -limit && value < limit;
}

/* ===========================================================================
 * Encode
 * =========================================================================== */

uint32_t eu_bfp_encode(uint32_t even, uint32_t odd) {
  unsigned clipped;
  return eu_bfp_encode_clipped(even, odd, &clipped);
}

uint32_t eu_bfp_encode_clipped(uint32_t even, uint32_t odd, unsigned *clipped) {
  static const unsigned lsb[4] = {EU_BFP_EVEN_I_LSB, EU_BFP_EVEN_Q_LSB, EU_BFP_ODD_I_LSB,
                                  EU_BFP_ODD_Q_LSB};
  int32_t value[4] = {low_half(even), high_half(even), low_half(odd), high_half(odd)};

  unsigned expo = 0;
  while (expo < EU_BFP_EXPO_MAX &&
         !(fits(value[0], expo) && fits(value[1], expo) && fits(value[2], expo) &&
           fits(value[3], expo)))
    expo++;

  uint32_t word = expo << EU_BFP_EXPO_LSB;
  *clipped      = 0;
  for (unsigned i = 0; i < 4; i++) {
    int32_t mant = round_half_even(value[i], expo);
    if (mant > 63) {
      mant = 63;
      *clipped |= 1u << i;
    }
    word |= ((uint32_t)mant & 0x7Fu) << lsb[i];
  }
  return word;
}

/* ===========================================================================
 * Decode
 * =========================================================================== */

static int32_t mantissa(uint32_t word, unsigned lsb) {
  int32_t field = (int32_t)((word >> lsb) & 0x7Fu);
  return field >= 64 ? field - 128 : field;
}

uint32_t eu_bfp_decode(uint32_t word, unsigned odd) {
  /* Codes 10 to 15 are never written but decode as 9, so every word is defined */
  unsigned expo = word & 0xFu;
  if (expo > EU_BFP_EXPO_MAX) expo = EU_BFP_EXPO_MAX;

  odd &= 1u;
  unsigned lsb_i = odd ? EU_BFP_ODD_I_LSB : EU_BFP_EVEN_I_LSB;
  unsigned lsb_q = odd ? EU_BFP_ODD_Q_LSB : EU_BFP_EVEN_Q_LSB;
  int32_t  i     = mantissa(word, lsb_i) * (1 << expo);
  int32_t  q     = mantissa(word, lsb_q) * (1 << expo);
  return ((uint32_t)q & 0xFFFFu) << 16 | ((uint32_t)i & 0xFFFFu);
}
