/* =============================================================================
 * stats_fft.c : model FFT outputs for the NumPy comparison
 * ============================================================================= */

#include <math.h>
#include <stdint.h>
#include <stdio.h>

#include "eu_mc.h"
#include "eu_model.h"

#define FULL_SCALE  32767.0
#define UNITY       32768u
#define HALVE_ALL   0x1FFu
#define RANDOM_RUNS 4

static uint32_t pack(long i, long q) { return (uint32_t)(uint16_t)i | (uint32_t)(uint16_t)q << 16; }

/* ===========================================================================
 * One line through the model, written as input and output pairs
 * =========================================================================== */

static void emit(FILE *out, const char *name, double freq, unsigned log2d, const uint32_t *x) {
  static uint16_t win[512];
  uint32_t        y[512];
  uint64_t        sat = 0;
  unsigned        d   = 1u << log2d;

  for (unsigned m = 0; m < d; m++) win[m] = UNITY;
  eu_fft_line(x, win, log2d, HALVE_ALL, y, &sat);

  fprintf(out, "case %s %u %.6f %llu\n", name, d, freq, (unsigned long long)sat);
  for (unsigned m = 0; m < d; m++) {
    fprintf(out, "%d %d %d %d\n", (int16_t)(x[m] & 0xFFFF), (int16_t)(x[m] >> 16),
            (int16_t)(y[m] & 0xFFFF), (int16_t)(y[m] >> 16));
  }
}

/* ===========================================================================
 * Stimulus
 * =========================================================================== */

static void tone(FILE *out, eu_rng_t *rng, unsigned log2d, double freq) {
  uint32_t x[512];
  unsigned d     = 1u << log2d;
  double   phase = 2.0 * M_PI * eu_mc_uniform(rng);

  for (unsigned m = 0; m < d; m++) {
    double angle = 2.0 * M_PI * freq * m / d + phase;
    x[m]         = pack(lround(FULL_SCALE * cos(angle)), lround(FULL_SCALE * sin(angle)));
  }
  emit(out, "tone", freq, log2d, x);
}

/* Uniform in the full-scale disc, or full-scale magnitude with random phase */
static void noise(FILE *out, eu_rng_t *rng, unsigned log2d, int constant_modulus) {
  uint32_t x[512];
  unsigned d = 1u << log2d;

  for (unsigned m = 0; m < d; m++) {
    double radius = constant_modulus ? 1.0 : sqrt(eu_mc_uniform(rng));
    double angle  = 2.0 * M_PI * eu_mc_uniform(rng);
    long   i      = lround(FULL_SCALE * radius * cos(angle));
    long   q      = lround(FULL_SCALE * radius * sin(angle));
    x[m]          = pack(i, q);
  }
  emit(out, constant_modulus ? "phase" : "disc", 0.0, log2d, x);
}

int main(int argc, char **argv) {
  eu_rng_t rng;
  FILE       *out = argc > 1 ? fopen(argv[1], "w") : stdout;

  if (!out) {
    perror("stats_fft");
    return 2;
  }
  eu_rng_seed(&rng, 2024);

  for (unsigned log2d = 5; log2d <= 9; log2d++) {
    double d      = (double)(1u << log2d);
    double freq[] = {0.0, 1.0, d / 4.0, d / 2.0 - 1.0, d / 2.0, 3.5, d / 8.0 + 0.25,
                     0.3711 * d, -d / 3.0 + 0.5, -1.0};

    for (unsigned i = 0; i < sizeof(freq) / sizeof(freq[0]); i++) tone(out, &rng, log2d, freq[i]);
    for (unsigned i = 0; i < RANDOM_RUNS; i++) noise(out, &rng, log2d, 0);
    for (unsigned i = 0; i < RANDOM_RUNS; i++) noise(out, &rng, log2d, 1);
  }

  if (out != stdout) fclose(out);
  return 0;
}
