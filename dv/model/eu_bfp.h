/* =============================================================================
 * eu_bfp.h : block-floating-point Doppler cube word
 * ============================================================================= */

#ifndef EU_BFP_H
#define EU_BFP_H

#include <stdint.h>

/* Word fields */
#define EU_BFP_EXPO_LSB   0u
#define EU_BFP_EVEN_I_LSB 4u
#define EU_BFP_EVEN_Q_LSB 11u
#define EU_BFP_ODD_I_LSB  18u
#define EU_BFP_ODD_Q_LSB  25u
#define EU_BFP_EXPO_MAX   9u

/* Word of the block (even, odd); samples hold I in 15:0 and Q in 31:16 */
uint32_t eu_bfp_encode(uint32_t even, uint32_t odd);

/* The same, with bit n of *clipped set where mantissa n (even I, even Q, odd I,
 * odd Q) was clipped at 63 */
uint32_t eu_bfp_encode_clipped(uint32_t even, uint32_t odd, unsigned *clipped);

/* Sample of bin parity odd (0 or 1) decoded from a word */
uint32_t eu_bfp_decode(uint32_t word, unsigned odd);

#endif
