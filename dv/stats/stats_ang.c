/* =============================================================================
 * stats_ang.c : angle FFT and grid outputs for the NumPy comparison
 * ============================================================================= */

#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "eu_gen.h"
#include "eu_model.h"
#include "eu_regs.h"

#define FULL_SCALE  32767.0
#define RANDOM_RUNS 6
#define GRID_RUNS   40
#define NEGATE      0x8000u

static uint32_t pack(long i, long q) { return (uint32_t)(uint16_t)i | (uint32_t)(uint16_t)q << 16; }
static int      part_i(uint32_t s) { return (int16_t)(s & 0xFFFF); }
static int      part_q(uint32_t s) { return (int16_t)(s >> 16); }

/* ===========================================================================
 * One transform through the model, every stage halving
 * =========================================================================== */

static void emit(FILE *out, const char *name, double freq, unsigned log2n, const uint32_t *x) {
  uint32_t y[128];
  uint64_t sat = 0;
  unsigned n   = 1u << log2n;

  eu_ang_fft(x, log2n, 0x7F, y, &sat);
  fprintf(out, "case %s %u %.6f %llu\n", name, n, freq, (unsigned long long)sat);
  for (unsigned m = 0; m < n; m++)
    fprintf(out, "%d %d %d %d\n", part_i(x[m]), part_q(x[m]), part_i(y[m]), part_q(y[m]));
}

static void tone(FILE *out, eu_rng_t *rng, unsigned log2n, double freq) {
  uint32_t x[128];
  unsigned n     = 1u << log2n;
  double   phase = 2.0 * M_PI * eu_rng_uniform(rng);
  for (unsigned m = 0; m < n; m++) {
    double angle = 2.0 * M_PI * freq * m / n + phase;
    x[m]         = pack(lround(FULL_SCALE * cos(angle)), lround(FULL_SCALE * sin(angle)));
  }
  emit(out, "tone", freq, log2n, x);
}

static void noise(FILE *out, eu_rng_t *rng, unsigned log2n, int constant_modulus) {
  uint32_t x[128];
  unsigned n = 1u << log2n;
  for (unsigned m = 0; m < n; m++) {
    double radius = constant_modulus ? 1.0 : sqrt(eu_rng_uniform(rng));
    double angle  = 2.0 * M_PI * eu_rng_uniform(rng);
    x[m] = pack(lround(FULL_SCALE * radius * cos(angle)), lround(FULL_SCALE * radius * sin(angle)));
  }
  emit(out, constant_modulus ? "phase" : "disc", 0.0, log2n, x);
}

/* ===========================================================================
 * Whole records on a ROWS x 128 grid
 * =========================================================================== */

/* Every channel has g = -1 and F = 0, so the grid is exactly the negated samples */
static void grid(FILE *out, eu_rng_t *rng, unsigned rows, unsigned e_log2) {
  eu_desc_t    d;
  uint32_t     table[512], x[256], cell[16][128];
  eu_ang_res_t res;
  uint64_t     sat = 0;
  unsigned     chan = 0;
  double       az = eu_rng_below(rng, 128), el = eu_rng_uniform(rng) * (1u << e_log2);
  double       amp = 2000.0 + 6000.0 * eu_rng_uniform(rng), sigma = 300.0 * eu_rng_uniform(rng);

  memset(&d, 0, sizeof(d));
  memset(cell, 0, sizeof(cell));
  d.log2d    = 6;
  d.rows     = rows;
  d.a_log2   = 7;
  d.e_log2   = e_log2;
  d.az_scale = 0x7F;
  d.el_scale = 0x1F;
  for (unsigned e = 0; e < rows; e++) {
    for (unsigned a = 0; a < 128 && chan < 256; a++) {
      /* a few holes, as a sparse array leaves them */
      if (eu_rng_below(rng, 8) == 0) continue;
      double phase = 2.0 * M_PI * (az * a / 128.0 + el * e / (1u << e_log2));
      long   i     = lround(amp * cos(phase) + sigma * eu_rng_gauss(rng));
      long   q     = lround(amp * sin(phase) + sigma * eu_rng_gauss(rng));
      table[2 * chan]     = NEGATE;
      table[2 * chan + 1] = EU_TBL_POS(a, e, 1, 0);
      x[chan++]           = pack(-i, -q);
      cell[e][a]          = pack(i, q);
    }
  }
  d.chan = chan;
  eu_ang_record(&d, table, x, 0, &res, &sat);

  fprintf(out, "grid %u %u %u %llu %u %u %u", rows, 128u, 1u << e_log2, (unsigned long long)sat,
          res.valid, res.az_bin, res.el_bin);
  for (unsigned n = 0; n < 6; n++) fprintf(out, " %u", res.lq[n]);
  fprintf(out, "\n");
  for (unsigned e = 0; e < rows; e++)
    for (unsigned a = 0; a < 128; a++) fprintf(out, "%d %d\n", part_i(cell[e][a]), part_q(cell[e][a]));
}

int main(int argc, char **argv) {
  eu_rng_t rng;
  FILE    *out = argc > 1 ? fopen(argv[1], "w") : stdout;

  if (!out) {
    perror("stats_ang");
    return 2;
  }
  eu_rng_seed(&rng, 2025);

  for (unsigned log2n = 1; log2n <= 7; log2n++) {
    double n      = (double)(1u << log2n);
    double freq[] = {0.0, 1.0, n / 4.0, n / 2.0 - 1.0, n / 2.0, 0.5, n / 8.0 + 0.25, 0.3711 * n,
                     -n / 3.0 + 0.5, -1.0};
    for (unsigned i = 0; i < sizeof(freq) / sizeof(freq[0]); i++) tone(out, &rng, log2n, freq[i]);
    for (unsigned i = 0; i < RANDOM_RUNS; i++) noise(out, &rng, log2n, 0);
    for (unsigned i = 0; i < RANDOM_RUNS; i++) noise(out, &rng, log2n, 1);
  }

  for (unsigned i = 0; i < GRID_RUNS; i++) {
    static const unsigned shape[][2] = {{1, 0}, {2, 1}, {4, 2}, {4, 5}, {3, 2}, {4, 0}};
    grid(out, &rng, shape[i % 6][0], shape[i % 6][1]);
  }

  if (out != stdout) fclose(out);
  return 0;
}
