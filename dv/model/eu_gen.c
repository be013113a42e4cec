/* =============================================================================
 * eu_gen.c : stimulus generator for cubes, power maps and buffers
 * ============================================================================= */

#include "eu_gen.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "eu_regs.h"

/* ===========================================================================
 * Random numbers
 * =========================================================================== */

static uint64_t splitmix64(uint64_t *x) {
  uint64_t z = (*x += 0x9e3779b97f4a7c15ull);
  z          = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z          = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

void eu_rng_seed(eu_rng_t *rng, uint64_t seed) {
  for (int i = 0; i < 4; i++) rng->s[i] = splitmix64(&seed);
}

uint64_t eu_rng_next(eu_rng_t *rng) {
  uint64_t *s      = rng->s;
  uint64_t  result = rotl(s[1] * 5, 7) * 9;
  uint64_t  t      = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double eu_rng_uniform(eu_rng_t *rng) { return ((eu_rng_next(rng) >> 11) + 0.5) * 0x1.0p-53; }

double eu_rng_gauss(eu_rng_t *rng) {
  double u = eu_rng_uniform(rng), v = eu_rng_uniform(rng);
  return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

double eu_rng_expo(eu_rng_t *rng) { return -log(eu_rng_uniform(rng)); }

unsigned eu_rng_below(eu_rng_t *rng, unsigned n) {
  return n ? (unsigned)(((eu_rng_next(rng) >> 32) * n) >> 32) : 0;
}

/* ===========================================================================
 * Scenes
 * =========================================================================== */

void eu_scene_init(eu_scene_t *scene, double noise) {
  memset(scene, 0, sizeof(*scene));
  scene->noise = noise;
}

void eu_scene_target(eu_scene_t *scene, unsigned r, double k, double amp) {
  if (scene->targets >= EU_SCENE_TARGETS) return;
  eu_target_t *t = &scene->target[scene->targets++];
  t->r          = r;
  t->k          = k;
  t->amp        = amp;
  t->chan_phase = 0.37 * (double)(scene->targets) + 0.11 * r;
}

/* Interferers packed into neighbouring range and Doppler bins */
void eu_scene_cluster(eu_scene_t *scene, eu_rng_t *rng, unsigned r, double k, unsigned count,
                      double amp) {
  for (unsigned i = 0; i < count; i++) {
    unsigned dr = eu_rng_below(rng, 4);
    double   dk = (double)eu_rng_below(rng, 5) - 2.0 + 0.5 * eu_rng_uniform(rng);
    eu_scene_target(scene, r + dr, k + dk, amp * (0.5 + eu_rng_uniform(rng)));
  }
}

void eu_scene_random(eu_scene_t *scene, eu_rng_t *rng, unsigned r0, unsigned r1, unsigned d,
                     unsigned count, double amp_lo, double amp_hi) {
  for (unsigned i = 0; i < count; i++) {
    unsigned r   = r0 + eu_rng_below(rng, r1 - r0);
    double   k   = (double)eu_rng_below(rng, d);
    double   amp = amp_lo + (amp_hi - amp_lo) * eu_rng_uniform(rng);
    eu_scene_target(scene, r, k, amp);
  }
}

/* ===========================================================================
 * Memory contents
 * =========================================================================== */

void eu_gen_window(eu_mem_t *mem, uint64_t addr, unsigned d, eu_win_kind_t kind) {
  for (unsigned m = 0; m < d; m++) {
    double hann = 0.5 - 0.5 * cos(2.0 * M_PI * (m + 0.5) / d);
    double w    = 32768.0;
    if (kind == EU_WIN_HANN) w = 32768.0 * hann;
    if (kind == EU_WIN_LOUD) w = 32768.0 * 1.9 * hann;
    long v = lround(w);
    if (v > 65535) v = 65535;
    eu_mem_wr16(mem, addr + 2 * m, (uint16_t)v);
  }
}

static int16_t clip16(double v) {
  long q = lround(v);
  if (q > 32767) q = 32767;
  if (q < -32768) q = -32768;
  return (int16_t)q;
}

/* Cube data for range bins [r0, r1): noise plus complex exponentials along the
 * chirps, so a target lands in its Doppler bin after the FFT. */
void eu_gen_cube(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0, unsigned r1,
                 const eu_scene_t *scene) {
  unsigned d = 1u << desc->log2d;
  for (unsigned c = 0; c < desc->chan; c++) {
    for (unsigned m = 0; m < d; m++) {
      for (unsigned r = r0; r < r1; r++) {
        double sigma = scene->noise;
        if (scene->edge_gain > 0 && r >= scene->edge_bin) sigma *= scene->edge_gain;
        double re = sigma * eu_rng_gauss(rng);
        double im = sigma * eu_rng_gauss(rng);
        for (unsigned t = 0; t < scene->targets; t++) {
          const eu_target_t *tg = &scene->target[t];
          if (tg->r != r) continue;
          double phase = 2.0 * M_PI * tg->k * m / d + tg->chan_phase * c;
          re += tg->amp * cos(phase);
          im += tg->amp * sin(phase);
        }
        uint32_t s = (uint16_t)clip16(re) | ((uint32_t)(uint16_t)clip16(im) << 16);
        uint64_t a = desc->cube_base + (uint64_t)c * desc->cube_chan_stride +
                     (uint64_t)m * desc->cube_chirp_stride + 4ull * r;
        eu_mem_wr32(mem, a, s);
      }
    }
  }
}

/* Exponential power map for bins [r0, r1), every Doppler row. Cells are kept
 * below 2^(31 - headroom) and then shifted left by shift, so maps that differ
 * only in shift are exact power-of-two scalings of each other. */
void eu_gen_power_map(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0,
                      unsigned r1, const eu_scene_t *scene, double flag_prob, unsigned shift,
                      unsigned headroom) {
  unsigned d   = 1u << desc->log2d;
  double   cap = (double)((1u << (31 - headroom)) - 1u);
  for (unsigned k = 0; k < d; k++) {
    for (unsigned r = r0; r < r1; r++) {
      double mean = scene->noise;
      if (scene->edge_gain > 0 && r >= scene->edge_bin) mean *= scene->edge_gain;
      double x    = mean * eu_rng_expo(rng);
      int    flag = eu_rng_uniform(rng) < flag_prob;
      for (unsigned t = 0; t < scene->targets; t++) {
        const eu_target_t *tg = &scene->target[t];
        int                dk = (int)k - (int)lround(tg->k);
        int                dr = (int)r - (int)tg->r;
        if (dk > (int)d / 2) dk -= (int)d;
        if (dk < -(int)d / 2) dk += (int)d;
        if (abs(dk) > 1 || abs(dr) > 1) continue;
        double spread = (dk == 0 && dr == 0) ? 1.0 : 0.2;
        x += tg->amp * spread;
        if (dk == 0 && dr == 0) flag = 1;
      }
      if (x > cap) x = cap;
      uint32_t v = (uint32_t)x;
      if (scene->quantum > 1) v -= v % scene->quantum;
      v <<= shift;
      uint64_t a = desc->pm_base + (uint64_t)k * desc->pm_row_stride + 4ull * r;
      eu_mem_wr32(mem, a, v | (flag ? 0x80000000u : 0));
    }
  }
}

void eu_scale(double value, uint32_t *m, uint32_t *e) {
  int exp = EU_SCALE_BIAS;
  if (value <= 0) {
    *m = 0;
    *e = 0;
    return;
  }
  /* value = M·2^(E-26): take the largest E with M < 2^16 */
  for (exp = 31; exp >= 0; exp--) {
    double mant = value * pow(2.0, EU_SCALE_BIAS - exp);
    if (mant >= 32768.0 && mant < 65535.5) break;
    if (mant >= 65535.5) {
      exp++;
      break;
    }
  }
  if (exp > 31) exp = 31;
  if (exp < 0) exp = 0;
  double mant = value * pow(2.0, EU_SCALE_BIAS - exp);
  long   q    = lround(mant);
  if (q > 65535) q = 65535;
  if (q < 1) q = 1;
  *m = (uint32_t)q;
  *e = (uint32_t)exp;
}
