/* =============================================================================
 * eu_selftest.c : reference model self-test
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eu_case.h"
#include "eu_dar.h"
#include "eu_gen.h"
#include "eu_mc.h"
#include "eu_model.h"
#include "eu_regs.h"

static int failures;
static int checks;

#define CHECK(cond, ...)          \
  do {                            \
    checks++;                     \
    if (!(cond)) {                \
      failures++;                 \
      printf("FAIL: " __VA_ARGS__); \
      printf("\n");               \
    }                             \
  } while (0)

/* ===========================================================================
 * Rounding, saturation, twiddles and the log table
 * =========================================================================== */

static void test_arith(void) {
  static const struct {
    int64_t v;
    unsigned n;
    int64_t r;
  } rhe[] = {{3, 1, 2},   {5, 1, 2},   {-3, 1, -2}, {-5, 1, -2}, {7, 1, 4},  {6, 2, 2},
             {10, 2, 2},  {14, 2, 4},  {-6, 2, -2}, {-10, 2, -2}, {9, 2, 2}, {11, 2, 3},
             {-9, 2, -2}, {-11, 2, -3}, {12345, 0, 12345}, {(1 << 14) * 3 + (1 << 13), 14, 4}};
  for (unsigned i = 0; i < sizeof(rhe) / sizeof(rhe[0]); i++) {
    CHECK(eu_rhe(rhe[i].v, rhe[i].n) == rhe[i].r, "rhe(%lld, %u) = %lld, expected %lld",
          (long long)rhe[i].v, rhe[i].n, (long long)eu_rhe(rhe[i].v, rhe[i].n),
          (long long)rhe[i].r);
  }

  /* exhaustive against a floating reference on small shifts */
  for (int64_t v = -5000; v <= 5000; v++) {
    for (unsigned n = 1; n <= 4; n++) {
      double  x = (double)v / (1 << n);
      int64_t r = (int64_t)nearbyint(x);
      if (eu_rhe(v, n) != r) {
        CHECK(0, "rhe(%lld, %u) = %lld, nearbyint gives %lld", (long long)v, n,
              (long long)eu_rhe(v, n), (long long)r);
        return;
      }
    }
  }

  uint64_t sat = 0;
  CHECK(eu_sat16(40000, &sat) == 32767 && eu_sat16(-40000, &sat) == -32768 &&
            eu_sat16(-32768, &sat) == -32768 && sat == 2,
        "sat16 clipping or count");

  for (unsigned j = 0; j < 256; j++) {
    int32_t c, s;
    eu_twiddle(j, &c, &s);
    double fc = 16384.0 * cos(2 * M_PI * j / 512), fs = -16384.0 * sin(2 * M_PI * j / 512);
    CHECK(fabs(c - fc) <= 0.5 && fabs(s - fs) <= 0.5, "twiddle %u", j);
    CHECK(fabs(fabs(fc - floor(fc)) - 0.5) > 1e-9 && fabs(fabs(fs - floor(fs)) - 0.5) > 1e-9,
          "twiddle %u is a tie", j);
  }

  for (unsigned f = 0; f < 32; f++) {
    int32_t lt = eu_log2q(32 + f) - 256 * 5;
    CHECK(lt == (int32_t)lround(256.0 * log2(1.0 + f / 32.0)), "log table entry %u", f);
  }
  CHECK(eu_margin(0, 5, 1, 26) == -32768, "margin at x = 0");
  CHECK(eu_margin(7, 0, 1, 26) == 32767, "margin at Z = 0");
  CHECK(eu_margin(1024, 256, 1, 26) == 512, "margin of 4x");
  CHECK(eu_margin(1u << 30, 1, 1, 0) == 14336, "margin at the largest ratio");
  CHECK(eu_margin(1, 1ull << 37, 65535, 31) == -14842, "margin at the smallest ratio");
  CHECK(eu_cfar_decide(3, 3, 1u << 15, 11) == 0 && eu_cfar_decide(4, 3, 1u << 15, 11) == 1 &&
            eu_cfar_decide(0x7FFFFFFF, 0, 0, 0) == 1 && eu_cfar_decide(0, 0, 0, 0) == 0,
        "threshold compare at equality");
}

/* ===========================================================================
 * FFT against a direct DFT
 * =========================================================================== */

static void fft_case(eu_rng_t *rng, unsigned log2d, unsigned scale, double amp, int tone,
                     int hann, double rms_bound, double max_bound) {
  unsigned d = 1u << log2d;
  uint32_t x[512], out[512];
  uint16_t win[512];
  double   xr[512], xi[512];
  uint64_t sat = 0;
  int      halvings = 0;
  unsigned k0 = eu_rng_below(rng, d);

  for (unsigned s = 0; s < log2d; s++) halvings += (scale >> s) & 1;
  for (unsigned m = 0; m < d; m++) {
    double w = hann ? lround(32768.0 * (0.5 - 0.5 * cos(2 * M_PI * m / d))) : 32768.0;
    win[m]   = (uint16_t)w;
    double re, im;
    if (tone) {
      re = amp * cos(2 * M_PI * k0 * m / d);
      im = amp * sin(2 * M_PI * k0 * m / d);
    } else {
      re = amp * eu_rng_gauss(rng);
      im = amp * eu_rng_gauss(rng);
    }
    long qi = lround(re), qq = lround(im);
    if (qi > 32767) qi = 32767;
    if (qi < -32768) qi = -32768;
    if (qq > 32767) qq = 32767;
    if (qq < -32768) qq = -32768;
    x[m]  = (uint32_t)(uint16_t)qi | ((uint32_t)(uint16_t)qq << 16);
    xr[m] = (double)qi * win[m] / 32768.0;
    xi[m] = (double)qq * win[m] / 32768.0;
  }
  eu_fft_line(x, win, log2d, scale, out, &sat);

  double err2 = 0, errmax = 0, sig2 = 0, peak = 0;
  unsigned peak_bin = 0;
  for (unsigned k = 0; k < d; k++) {
    double re = 0, im = 0;
    for (unsigned m = 0; m < d; m++) {
      double a = -2 * M_PI * (double)((uint64_t)k * m % d) / d;
      re += xr[m] * cos(a) - xi[m] * sin(a);
      im += xr[m] * sin(a) + xi[m] * cos(a);
    }
    re = ldexp(re, -halvings);
    im = ldexp(im, -halvings);
    double gr = (int16_t)(out[k] & 0xFFFF), gi = (int16_t)(out[k] >> 16);
    double e  = (gr - re) * (gr - re) + (gi - im) * (gi - im);
    err2 += e;
    sig2 += re * re + im * im;
    if (sqrt(e) > errmax) errmax = sqrt(e);
    if (gr * gr + gi * gi > peak) {
      peak     = gr * gr + gi * gi;
      peak_bin = k;
    }
  }
  double rms = sqrt(err2 / d);
  CHECK(sat == 0, "FFT D=%u scale %03x: %llu saturations", d, scale, (unsigned long long)sat);
  CHECK(rms <= rms_bound && errmax <= max_bound,
        "FFT D=%u scale %03x %s: rms error %.3f, max %.3f (signal rms %.1f)", d, scale,
        tone ? "tone" : "noise", rms, errmax, sqrt(sig2 / d));
  if (tone) CHECK(peak_bin == k0, "FFT D=%u tone at bin %u peaks at %u", d, k0, peak_bin);
}

static void test_fft(void) {
  eu_rng_t rng;
  eu_rng_seed(&rng, 11);
  for (unsigned log2d = 5; log2d <= 9; log2d++) {
    unsigned full = (1u << log2d) - 1;
    for (int trial = 0; trial < 4; trial++) {
      fft_case(&rng, log2d, full, 9000, 0, trial & 1, 1.0, 4.0);
      fft_case(&rng, log2d, full, 30000, 1, trial & 1, 1.5, 6.0);
      fft_case(&rng, log2d, 0x0AA & full, 300.0 / (1 << (log2d / 2)), 0, trial & 1,
               0.1 * (1 << (log2d / 2)) + 1.0, 0.5 * (1 << (log2d / 2)) + 4.0);
    }
  }

  /* STAGE_SCALE bits above L-1 change nothing */
  uint32_t x[32], a[32], b[32];
  uint16_t w[32];
  uint64_t sat = 0;
  for (unsigned m = 0; m < 32; m++) {
    x[m] = (uint32_t)(m * 2654435761u);
    w[m] = 32768;
  }
  eu_fft_line(x, w, 5, 0x01F, a, &sat);
  eu_fft_line(x, w, 5, 0x1FF, b, &sat);
  CHECK(memcmp(a, b, sizeof(a)) == 0, "stage scale bits above L-1 are ignored");

  /* window of exactly 1.0 passes samples unchanged through a 1-point check */
  uint64_t sat2 = 0;
  for (unsigned m = 0; m < 32; m++) x[m] = 0;
  x[0] = (uint32_t)(uint16_t)(-32768) | ((uint32_t)(uint16_t)32767 << 16);
  eu_fft_line(x, w, 5, 0x1F, a, &sat2);
  CHECK(sat2 == 0, "impulse saturates");
}

/* ===========================================================================
 * CFAR statistic against a brute-force sort
 * =========================================================================== */

static int cmp64(const void *a, const void *b) {
  uint64_t x = *(const uint64_t *)a, y = *(const uint64_t *)b;
  return x < y ? -1 : x > y;
}

static uint64_t brute_stat(unsigned mode, unsigned rank, unsigned nlog2, const uint32_t *lead,
                           const uint32_t *lag, unsigned p) {
  uint64_t v[128];
  unsigned n = 0, g = (mode == EU_MODE_SUM) ? 1u << nlog2 : 1u;
  uint64_t sl = 0, sg = 0;
  for (unsigned i = 0; i < p; i++) {
    sl += lead ? lead[i] : 0;
    sg += lag ? lag[i] : 0;
  }
  if (mode == EU_MODE_CA) return sl + sg;
  if (mode == EU_MODE_GO) return (lead && lag) ? (sl > sg ? sl : sg) : sl + sg;
  if (mode == EU_MODE_SO) return (lead && lag) ? (sl < sg ? sl : sg) : sl + sg;
  const uint32_t *side[2] = {lead, lag};
  for (int s = 0; s < 2; s++) {
    if (!side[s]) continue;
    for (unsigned i = 0; i < p; i += g) {
      uint64_t sum = 0;
      for (unsigned j = i; j < i + g; j++) sum += side[s][j];
      v[n++] = sum;
    }
  }
  qsort(v, n, sizeof(uint64_t), cmp64);
  if (mode == EU_MODE_OS) return v[rank - 1];
  uint64_t z = 0;
  for (unsigned i = 0; i < rank; i++) z += v[i];
  return z;
}

static void test_cfar(void) {
  eu_rng_t rng;
  uint32_t lead[64], lag[64];
  eu_rng_seed(&rng, 23);
  for (int trial = 0; trial < 20000; trial++) {
    unsigned mode  = eu_rng_below(&rng, 6);
    unsigned nlog2 = mode == EU_MODE_SUM ? eu_rng_below(&rng, 4) : 0;
    unsigned n     = 1u << nlog2;
    unsigned p     = n * (1 + eu_rng_below(&rng, 64 / n));
    if (p < 2) p = 2;
    int      sides = eu_rng_below(&rng, 3); /* 0 both, 1 lead, 2 lag */
    unsigned cells = (sides ? p : 2 * p) / n;
    unsigned rank  = 1 + eu_rng_below(&rng, cells);
    if (trial % 7 == 0) rank = cells;
    unsigned range = (trial % 3 == 0) ? 4 : 0x7FFFFFFF;
    for (unsigned i = 0; i < p; i++) {
      lead[i] = (uint32_t)(eu_rng_next(&rng) % range);
      lag[i]  = (uint32_t)(eu_rng_next(&rng) % range);
    }
    const uint32_t *a = sides == 2 ? NULL : lead, *b = sides == 1 ? NULL : lag;
    uint64_t        m = eu_cfar_stat(mode, rank, nlog2, a, b, p);
    uint64_t        r = brute_stat(mode, rank, nlog2, a, b, p);
    if (m != r) {
      CHECK(0, "CFAR mode %u p %u n %u rank %u sides %d: model %llu, sort %llu", mode, p, n,
            rank, sides, (unsigned long long)m, (unsigned long long)r);
      return;
    }
    if ((mode == EU_MODE_SUM || mode == EU_MODE_CM) && rank == cells) {
      CHECK(m == brute_stat(EU_MODE_CA, 1, 0, a, b, p), "K = p differs from the CA sum");
    }
  }
  checks++;

  /* circular Doppler window and range edges against direct indexing */
  for (int trial = 0; trial < 300; trial++) {
    eu_desc_t d;
    memset(&d, 0, sizeof(d));
    uint32_t  line[1024];
    eu_cut_t  cut[1024];
    d.rcfar.mode = eu_rng_below(&rng, 6);
    d.rcfar.nlog2 = d.rcfar.mode == EU_MODE_SUM ? eu_rng_below(&rng, 3) : 0;
    unsigned n    = 1u << d.rcfar.nlog2;
    d.rcfar.p     = n * (1 + eu_rng_below(&rng, 16 / n));
    if (d.rcfar.p < 2) d.rcfar.p = 2;
    d.rcfar.g = eu_rng_below(&rng, 9);
    d.rcfar.k = 1 + eu_rng_below(&rng, 2 * d.rcfar.p / n);
    d.rcfar.m = 20000 + eu_rng_below(&rng, 40000);
    d.rcfar.e = 20 + eu_rng_below(&rng, 6);
    d.edge    = trial & 1;
    d.edge_k  = 1 + eu_rng_below(&rng, d.rcfar.p / n);
    d.edge_m  = 30000;
    d.edge_e  = 24;
    unsigned w = d.rcfar.p + d.rcfar.g;
    unsigned r = 2 * w + 1 + eu_rng_below(&rng, 40);
    for (unsigned i = 0; i < r; i++) line[i] = (uint32_t)(eu_rng_expo(&rng) * 1e6);
    eu_range_cfar_line(line, r, &d, cut);
    for (unsigned i = 0; i < r; i++) {
      uint32_t a[64], b[64];
      int      two = !d.edge || (i >= w && i + w <= r - 1);
      int      lead_only = d.edge && !two && i >= w;
      for (unsigned j = 0; j < d.rcfar.p; j++) {
        long li = (long)i - (long)w + j, gi = (long)i + d.rcfar.g + 1 + j;
        /* mirrored: the cell at the same place in the opposite side */
        if (li < 0) li = (long)i + d.rcfar.g + 1 + j;
        if (gi > (long)r - 1) gi = (long)i - (long)w + j;
        a[j] = line[li];
        b[j] = line[gi];
      }
      uint64_t z;
      if (two) {
        z = brute_stat(d.rcfar.mode, d.rcfar.k, d.rcfar.nlog2, a, b, d.rcfar.p);
      } else {
        z = brute_stat(d.rcfar.mode, d.edge_k, d.rcfar.nlog2, lead_only ? a : NULL,
                       lead_only ? NULL : b, d.rcfar.p);
      }
      if (z != cut[i].z || cut[i].one_sided != !two) {
        CHECK(0, "range line edge %u r %u CUT %u: model Z %llu, direct %llu", d.edge, r, i,
              (unsigned long long)cut[i].z, (unsigned long long)z);
        return;
      }
    }

    unsigned dd  = 32u << eu_rng_below(&rng, 5);
    eu_cfar_cfg_t c = d.rcfar;
    eu_doppler_cfar_line(line, dd, &c, cut);
    for (unsigned i = 0; i < dd && 2 * w + 1 <= dd; i++) {
      uint32_t a[64], b[64];
      for (unsigned j = 0; j < c.p; j++) {
        a[j] = line[(i + 4 * dd - w + j) & (dd - 1)];
        b[j] = line[(i + c.g + 1 + j) & (dd - 1)];
      }
      uint64_t z = brute_stat(c.mode, c.k, c.nlog2, a, b, c.p);
      if (z != cut[i].z) {
        CHECK(0, "Doppler line D %u CUT %u: model Z %llu, direct %llu", dd, i,
              (unsigned long long)cut[i].z, (unsigned long long)z);
        return;
      }
    }
  }
  checks++;
}

static void count_fetch(void *arg, uint64_t addr, unsigned len, int write, eu_acc_t tag,
                        uint32_t index) {
  unsigned *beats = arg;
  (void)addr;
  (void)index;
  if (tag == EU_ACC_FETCH && len == 16 && !write)
    beats[0]++;
  else
    beats[1]++;
}

/* ===========================================================================
 * Angle estimation
 * =========================================================================== */

static uint32_t pack16(long i, long q) {
  return (uint32_t)(uint16_t)i | ((uint32_t)(uint16_t)q << 16);
}

static eu_desc_t ang_desc(unsigned log2d, unsigned chan, unsigned rows, unsigned a_log2,
                          unsigned e_log2) {
  eu_desc_t d;
  memset(&d, 0, sizeof(d));
  d.desc_size = EU_DESC_SIZE_LARGE;
  d.pass      = EU_PASS_RANGE;
  d.ang_en    = 1;
  d.log2d     = log2d;
  d.chan      = chan;
  d.rows      = rows;
  d.a_log2    = a_log2;
  d.e_log2    = e_log2;
  d.az_scale  = 0x7F;
  d.el_scale  = 0x1F;
  d.dc_base   = 0x100000;
  d.dc_chan_stride  = 0x10000;
  d.dc_range_stride = 4u << log2d;
  return d;
}

static int same_result(const eu_ang_res_t *a, const eu_ang_res_t *b) {
  return a->valid == b->valid && a->az_bin == b->az_bin && a->el_bin == b->el_bin &&
         memcmp(a->lq, b->lq, sizeof(a->lq)) == 0;
}

/* One cell of a scene through the generator and eu_ang_record */
static void scene_result(const eu_desc_t *d, const eu_grid_t *g, const eu_ang_target_t *t,
                         unsigned k, double noise, uint64_t seed, eu_ang_res_t *res,
                         uint64_t *sat) {
  eu_mem_t *mem = eu_mem_new(EU_FILL_ZERO);
  eu_rng_t  rng;
  uint32_t  table[512], x[256];

  eu_rng_seed(&rng, seed);
  eu_gen_ang_cell(mem, &rng, d, g, t->r, k, t, 1, noise);
  for (unsigned c = 0; c < d->chan; c++)
    x[c] = eu_mem_rd32(mem, d->dc_base + (uint64_t)c * d->dc_chan_stride +
                                (uint64_t)t->r * d->dc_range_stride + 4ull * k);
  eu_grid_words(g, table);
  eu_ang_record(d, table, x, k, res, sat);
  eu_mem_free(mem);
}

static void test_ang_desc(void) {
  eu_desc_t d = ang_desc(6, 32, 4, 3, 2), back;
  uint32_t  w[EU_DESC_WORDS_LARGE];

  d.rcfar.p = 4;
  d.rcfar.mode = EU_MODE_CA;
  d.range_count = 64;
  d.rep_count   = 64;
  d.rec_limit   = 10;
  d.tbl_base    = 0xAB12345670ull;
  d.az_scale    = 0x55;
  d.el_scale    = 0x0A;
  eu_desc_encode(&d, w);
  eu_desc_decode_size(w, EU_DESC_SIZE_LARGE, &back);
  CHECK(memcmp(&d, &back, sizeof(d)) == 0, "256-byte descriptor encode and decode differ");
  CHECK(w[32] == EU_ANG(3, 4, 2, 0x55, 0x0A) && w[33] == 0x12345670u && w[34] == 0xAB,
        "angle words of the 256-byte layout");
  CHECK(eu_desc_validate(&d) == 0, "angle descriptor rejected by rule %u", eu_desc_validate(&d));

  /* a 128-byte ring sees ANG_EN but none of the words from 0x80 */
  eu_desc_decode_size(w, EU_DESC_SIZE_SMALL, &back);
  CHECK(back.ang_en == 1 && back.rows == 0 && back.tbl_base == 0 && eu_desc_validate(&back) == 14,
        "ANG_EN in a 128-byte ring gives rule %u", eu_desc_validate(&back));

  static const struct {
    unsigned field, value, rule;
  } bad[] = {{0, 1, 15}, {1, 2, 16}, {1, 8, 16}, {2, 0, 16}, {2, 17, 16}, {3, 6, 16},
             {4, 3, 16}, {5, 8, 17}, {6, 0, 0},  {7, 0, 0},  {8, 0, 0},  {9, 0, 0}};
  for (unsigned i = 0; i < sizeof(bad) / sizeof(bad[0]); i++) {
    eu_desc_t t = d;
    switch (bad[i].field) {
      case 0: t.pass = EU_PASS_DOPPLER; t.dcfar = t.rcfar; break;
      case 1: t.a_log2 = bad[i].value; break;
      case 2: t.rows = bad[i].value; break;
      case 3: t.e_log2 = bad[i].value; break;
      case 4: t.rows = 16; t.a_log2 = 6; t.e_log2 = 4; break; /* 1024 cells */
      case 5: t.tbl_base += bad[i].value; break;
      case 6: t.rows = 16; t.a_log2 = 5; t.e_log2 = 4; break; /* 512 cells, E = 16 */
      case 7: t.rows = 5; t.e_log2 = 0; break;                 /* E = 1 with 5 rows */
      case 8: t.rows = 1; t.a_log2 = 7; t.e_log2 = 5; break;
      default: t.ang_en = 0; t.desc_size = EU_DESC_SIZE_SMALL; t.rows = 0; break;
    }
    CHECK(eu_desc_validate(&t) == bad[i].rule, "angle validation case %u gives rule %u, expected %u",
          i, eu_desc_validate(&t), bad[i].rule);
  }
  eu_desc_t t = d;
  t.rows = 5;
  t.e_log2 = 2;
  CHECK(eu_desc_validate(&t) == 16, "E = 4 below 5 rows accepted");
  t = d;
  t.pass = 0;
  CHECK(eu_desc_validate(&t) == 1, "rule 1 must come before rule 15");

  /* the fetch is six beats, or eleven with 256-byte descriptors */
  eu_mem_t *mem = eu_mem_new(EU_FILL_PATTERN);
  for (unsigned size = EU_DESC_SIZE_SMALL; size <= EU_DESC_SIZE_LARGE; size *= 2) {
    eu_desc_t     f = d;
    eu_job_res_t  res;
    unsigned      beats[2] = {0, 0};
    f.desc_size          = size;
    f.pass               = 0;
    eu_desc_encode(&f, w);
    for (unsigned i = 0; i < (size == EU_DESC_SIZE_LARGE ? 44u : 24u); i++) eu_mem_wr32(mem, 0x4000 + 4 * i, w[i]);
    eu_model_job_size(mem, 0x4000, size, EU_PASS_BOTH, &res, count_fetch, beats);
    CHECK(beats[0] == (size == EU_DESC_SIZE_LARGE ? 11u : 6u) && beats[1] == 0 && res.rule == 1,
          "%u-byte fetch: %u beats, other accesses %u, rule %u", size, beats[0], beats[1], res.rule);
  }
  eu_mem_free(mem);
}


/* A strong target at a bin-centred azimuth and elevation lands in those bins, for every
 * grid of the angle tests, with calibration errors, a shuffled mapping and TDM slots */
static void test_ang_targets(void) {
  static const struct {
    unsigned rows, a_log2, e_log2, chan, log2d, slots;
  } grid[] = {{1, 3, 0, 8, 5, 1},   {1, 4, 0, 12, 6, 3},  {4, 6, 4, 192, 7, 3},
              {16, 5, 4, 256, 6, 4}, {4, 7, 5, 256, 9, 2}, {4, 6, 0, 192, 6, 3},
              {2, 3, 5, 16, 5, 2}};
  eu_rng_t rng;
  eu_rng_seed(&rng, 77);

  for (unsigned i = 0; i < sizeof(grid) / sizeof(grid[0]); i++) {
    eu_desc_t d = ang_desc(grid[i].log2d, grid[i].chan, grid[i].rows, grid[i].a_log2,
                           grid[i].e_log2);
    unsigned  a_cols = 1u << d.a_log2, e_pts = 1u << d.e_log2, dsize = 1u << d.log2d;
    eu_grid_t g;
    eu_grid_init(&g, &d, grid[i].slots);
    eu_grid_shuffle(&g, &rng);
    eu_grid_errors(&g, &rng, 0.5, M_PI);

    for (unsigned trial = 0; trial < 6; trial++) {
      eu_ang_target_t t;
      unsigned        k;
      memset(&t, 0, sizeof(t));
      t.r     = 3 + trial;
      t.az    = eu_rng_below(&rng, a_cols);
      t.el    = e_pts > 1 ? eu_rng_below(&rng, e_pts) : 0;
      t.amp   = 6000;
      t.phase = 2 * M_PI * eu_rng_uniform(&rng);

      /* moving targets near both ends of the signed Doppler range */
      k   = trial == 0 ? dsize / 2 : trial == 1 ? dsize / 2 - 1 : eu_rng_below(&rng, dsize);
      t.k = k;

      eu_ang_res_t res;
      uint64_t     sat = 0;
      scene_result(&d, &g, &t, k, 20.0, 1000 + 10 * i + trial, &res, &sat);
      CHECK(res.valid && res.az_bin == (unsigned)t.az && res.el_bin == (unsigned)t.el && sat == 0,
            "grid %ux%u C=%u k=%u: target at (%u, %u) found at (%u, %u), valid %u, %llu clips",
            d.rows, a_cols, d.chan, k, (unsigned)t.az, (unsigned)t.el, res.az_bin, res.el_bin,
            res.valid, (unsigned long long)sat);
      CHECK(res.lq[1] >= res.lq[0] && res.lq[1] >= res.lq[2] && res.lq[4] >= res.lq[3] &&
                res.lq[4] >= res.lq[5],
            "grid %ux%u: peak Lq below a neighbour", d.rows, a_cols);
    }
  }
}

/* Steps 1 and 2: F = 0 leaves the calibrated sample alone, g = -1 negates exactly,
 * the table's g_c undoes the generator's error, and F_c undoes the TDM phase */
static void test_ang_input(void) {
  eu_rng_t rng;
  eu_rng_seed(&rng, 5);

  for (unsigned n = 0; n < 20000; n++) {
    uint32_t s    = (uint32_t)eu_rng_next(&rng);
    uint32_t gain = (uint32_t)eu_rng_next(&rng);
    unsigned log2d = 5 + eu_rng_below(&rng, 5);
    unsigned k    = eu_rng_below(&rng, 1u << log2d);
    uint64_t sat  = 0, own = 0;

    /* step 1 computed here on its own */
    int64_t si = (int16_t)(s & 0xFFFF), sq = (int16_t)(s >> 16);
    int64_t gi = (int16_t)(gain & 0xFFFF), gq = (int16_t)(gain >> 16);
    int32_t yi = eu_sat16(eu_rhe(si * gi - sq * gq, 15), &own);
    int32_t yq = eu_sat16(eu_rhe(si * gq + sq * gi, 15), &own);
    uint32_t y = eu_ang_input(s, gain, EU_TBL_POS(eu_rng_below(&rng, 128), 0, 1, 0), k, log2d, &sat);
    if (y != pack16(yi, yq) || sat != own) {
      CHECK(0, "F = 0 changes sample %08x gain %08x: %08x against %08x", s, gain, y, pack16(yi, yq));
      break;
    }
    if (si != -32768 && sq != -32768) {
      y = eu_ang_input(s, pack16(-32768, 0), 0, k, log2d, &sat);
      if (y != pack16(-si, -sq)) {
        CHECK(0, "g = -1 does not negate %08x", s);
        break;
      }
    }
  }

  /* a clip in step 1 and in step 2 counts once per part */
  uint64_t sat = 0;
  eu_ang_input(pack16(-32768, 0), pack16(-32768, 0), 0, 0, 5, &sat);
  CHECK(sat == 1, "step 1 clip counted %llu times", (unsigned long long)sat);
  sat = 0;
  /* k_s = 4 at D = 32 with F = 1024 gives θ = rhe(4096, 8) = 16 */
  uint32_t r = eu_ang_input(pack16(32767, 0), pack16(-32768, 0), EU_TBL_POS(0, 0, 1, 1024), 4, 5,
                            &sat);
  int32_t c16, s16;
  eu_twiddle(16, &c16, &s16);
  CHECK(r == pack16(eu_rhe(-32767ll * c16, 14), eu_rhe(-32767ll * s16, 14)) && sat == 0,
        "rotation by T[16] gives %08x", r);
  sat = 0;
  /* θ = 64 rotates (-32768, -32768) by 45 degrees past full scale: one clip */
  r = eu_ang_input(pack16(32767, 32767), pack16(-32768, 0), EU_TBL_POS(0, 0, 1, 4096 - 1024), 4, 5,
                   &sat);
  CHECK(sat == 1, "45 degree rotation of a full-scale corner: %llu clips, result %08x",
        (unsigned long long)sat, r);
  sat = 0;
  /* θ ≥ 256 takes the negated table entry */
  r = eu_ang_input(pack16(1000, 0), pack16(-32768, 0), EU_TBL_POS(0, 0, 1, 4095), 16, 5, &sat);
  CHECK(r == pack16(1000, 0), "half-turn rotation of -1000 gives %08x", r);

  /* calibration and TDM against the generator's scene, channel by channel */
  eu_desc_t d = ang_desc(6, 48, 4, 4, 2);
  eu_grid_t g;
  eu_grid_init(&g, &d, 3);
  eu_grid_errors(&g, &rng, 0.6, M_PI);
  eu_ang_target_t t;
  memset(&t, 0, sizeof(t));
  t.r   = 9;
  t.az  = 5.0;
  t.el  = 1.0;
  t.amp = 9000;
  for (unsigned k = 0; k < 64; k += 7) {
    eu_mem_t *mem = eu_mem_new(EU_FILL_ZERO);
    uint32_t  table[96];
    double    worst = 0, raw_worst = 0;
    t.k = k;
    eu_gen_ang_cell(mem, &rng, &d, &g, t.r, k, &t, 1, 0.0);
    eu_grid_words(&g, table);
    for (unsigned c = 0; c < d.chan; c++) {
      uint32_t s     = eu_mem_rd32(mem, d.dc_base + c * d.dc_chan_stride + t.r * d.dc_range_stride + 4 * k);
      uint64_t sat2  = 0;
      uint32_t y     = eu_ang_input(s, table[2 * c], table[2 * c + 1], k, d.log2d, &sat2);
      double   phase = 2 * M_PI * (t.az * g.col[c] / 16.0 + t.el * g.row[c] / 4.0);
      double   ei = (int16_t)(y & 0xFFFF) - t.amp * cos(phase);
      double   eq = (int16_t)(y >> 16) - t.amp * sin(phase);
      double   ri = (int16_t)(s & 0xFFFF) - t.amp * cos(phase);
      double   rq = (int16_t)(s >> 16) - t.amp * sin(phase);
      if (sqrt(ei * ei + eq * eq) > worst) worst = sqrt(ei * ei + eq * eq);
      if (sqrt(ri * ri + rq * rq) > raw_worst) raw_worst = sqrt(ri * ri + rq * rq);
    }
    /* θ steps of 1/512 turn leave up to amp·π/512 of phase error */
    CHECK(worst < t.amp * M_PI / 512 + 4.0 && raw_worst > 1000.0,
          "k=%u: calibrated and rotated samples %.2f from the ideal, raw ones %.1f", k, worst,
          raw_worst);
    eu_mem_free(mem);
  }

  /* without F_c a fast target seen through three slots loses its peak */
  eu_desc_t d2 = ang_desc(6, 24, 1, 5, 0);
  eu_grid_t g2, flat;
  eu_grid_init(&g2, &d2, 3);
  flat = g2;
  for (unsigned c = 0; c < flat.chan; c++) flat.frac[c] = 0;
  memset(&t, 0, sizeof(t));
  t.r  = 2;
  t.k  = 31;
  t.az = 3;
  t.amp = 8000;
  eu_ang_res_t with, without, still;
  uint64_t     sat3 = 0;
  scene_result(&d2, &g2, &t, 31, 0.0, 3, &with, &sat3);
  scene_result(&d2, &flat, &t, 31, 0.0, 3, &without, &sat3);
  t.k = 0;
  scene_result(&d2, &g2, &t, 0, 0.0, 3, &still, &sat3);
  CHECK(with.az_bin == 3 && abs((int)with.lq[1] - (int)still.lq[1]) < 32 &&
            with.lq[1] > without.lq[1] + 100,
        "TDM compensation: bin %u Lq %u, stationary Lq %u, uncompensated Lq %u", with.az_bin,
        with.lq[1], still.lq[1], without.lq[1]);
}

/* Scatter: disabled channels, cells outside the grid and earlier duplicates change nothing */
static void test_ang_scatter(void) {
  eu_rng_t rng;
  eu_rng_seed(&rng, 9);
  for (unsigned trial = 0; trial < 50; trial++) {
    eu_desc_t d = ang_desc(5, 8, 2, 3, 1);
    uint32_t  ref_tab[32], ref_x[16], tab[64], x[32];
    unsigned  n = 0;

    /* reference: eight channels in row 0 and 1, cell (1, 3) left empty */
    for (unsigned c = 0; c < 8; c++) {
      ref_tab[2 * c]     = pack16(-32768, 0);
      ref_tab[2 * c + 1] = EU_TBL_POS(c == 3 ? 2 * c : c, c == 3 ? 1 : c & 1, 1, 0);
      ref_x[c]           = pack16((long)eu_rng_below(&rng, 20000) - 10000,
                                  (long)eu_rng_below(&rng, 20000) - 10000);
    }
    d.chan = 8;
    eu_ang_res_t ref, got, poked;
    uint64_t     sat = 0;
    eu_ang_record(&d, ref_tab, ref_x, 3, &ref, &sat);

    /* the same channels among distractors */
    for (unsigned c = 0; c < 8; c++) {
      uint32_t pos = ref_tab[2 * c + 1];
      tab[2 * n] = pack16(-32768, 0);
      tab[2 * n + 1] = pos;                                   /* overwritten below */
      x[n++]         = (uint32_t)eu_rng_next(&rng);
      tab[2 * n]     = pack16(-32768, 0);
      tab[2 * n + 1] = EU_TBL_POS(3, 1, 0, eu_rng_below(&rng, 4096)); /* disabled, empty cell */
      x[n++]         = (uint32_t)eu_rng_next(&rng);
      tab[2 * n]     = ref_tab[2 * c];
      tab[2 * n + 1] = pos;
      x[n++]         = ref_x[c];
      if (c == 2) {
        tab[2 * n]     = pack16(-32768, 0);
        tab[2 * n + 1] = EU_TBL_POS(8 + eu_rng_below(&rng, 120), 0, 1, 0); /* column outside */
        x[n++]         = (uint32_t)eu_rng_next(&rng);
        tab[2 * n]     = pack16(-32768, 0);
        tab[2 * n + 1] = EU_TBL_POS(1, 2 + eu_rng_below(&rng, 14), 1, 0);  /* row outside */
        x[n++]         = (uint32_t)eu_rng_next(&rng);
      }
    }
    d.chan = n;
    eu_ang_record(&d, tab, x, 3, &got, &sat);
    CHECK(same_result(&ref, &got), "scatter trial %u: distractors change the result", trial);

    /* the check can fail: enabling the disabled channel changes the result */
    tab[3] |= 1u << 15;
    x[1] = pack16(9000, -7000);
    eu_ang_record(&d, tab, x, 3, &poked, &sat);
    CHECK(!same_result(&ref, &poked), "scatter trial %u: an enabled channel changes nothing",
          trial);
  }
}

/* Ties go to the lowest index, Lq(0) is 0xFFFF, E = 1 takes row 0 alone, and AZ_SCALE
 * bits from A_LOG2 up are ignored */
static void test_ang_corner(void) {
  eu_desc_t    d = ang_desc(5, 4, 3, 3, 2);
  uint32_t     tab[8], x[4];
  eu_ang_res_t res;
  uint64_t     sat = 0;

  /* rows 0 and 2 hold +c at column 0 and -c at column 4: P ties at odd u, Q at v = 1, 3 */
  tab[0] = pack16(-32768, 0);
  tab[1] = EU_TBL_POS(0, 0, 1, 0);
  tab[2] = pack16(-32768, 0);
  tab[3] = EU_TBL_POS(4, 0, 1, 0);
  tab[4] = pack16(-32768, 0);
  tab[5] = EU_TBL_POS(0, 2, 1, 0);
  tab[6] = pack16(-32768, 0);
  tab[7] = EU_TBL_POS(4, 2, 1, 0);
  x[0]   = pack16(-1000, 0);
  x[1]   = pack16(1000, 0);
  x[2]   = pack16(1000, 0);
  x[3]   = pack16(-1000, 0);
  eu_ang_record(&d, tab, x, 0, &res, &sat);
  CHECK(res.valid && res.az_bin == 1 && res.el_bin == 1 && sat == 0,
        "ties: bins (%u, %u), expected (1, 1)", res.az_bin, res.el_bin);
  /* P[u] = 2·250² at odd u and 0 at even u; Q = 125² at v = 1 and 3, 0 at v = 0 and 2 */
  CHECK(res.lq[0] == 0xFFFF && res.lq[2] == 0xFFFF && res.lq[1] == eu_log2q(2 * 250 * 250) &&
            res.lq[3] == 0xFFFF && res.lq[4] == eu_log2q(125 * 125) && res.lq[5] == 0xFFFF,
        "tie Lq values %04x %04x %04x %04x %04x %04x", res.lq[0], res.lq[1], res.lq[2], res.lq[3],
        res.lq[4], res.lq[5]);

  /* nothing in the grid */
  memset(x, 0, sizeof(x));
  eu_ang_record(&d, tab, x, 0, &res, &sat);
  CHECK(!res.valid && res.az_bin == 0 && res.el_bin == 0 && res.lq[0] == 0xFFFF &&
            res.lq[1] == 0xFFFF && res.lq[2] == 0xFFFF && res.lq[3] == 0xFFFF &&
            res.lq[4] == 0xFFFF && res.lq[5] == 0xFFFF,
        "empty grid: valid %u, Lq not 0xFFFF", res.valid);
  CHECK(eu_ang_lq(0) == 0xFFFF && eu_ang_lq(1) == 0 && eu_ang_lq(1ull << 35) == 35 * 256 &&
            eu_ang_lq(3) == 256 + 150,
        "Lq of 0, 1, 2^35, 3");

  /* E = 1: Q[0] is row 0's power at u*, whatever the other rows hold */
  eu_rng_t rng;
  eu_rng_seed(&rng, 21);
  for (unsigned trial = 0; trial < 40; trial++) {
    eu_desc_t e1 = ang_desc(5, 24, 3, 3, 0);
    uint32_t  t2[48], x2[24], row0[8], spec0[8];
    e1.az_scale = eu_rng_below(&rng, 128);
    memset(row0, 0, sizeof(row0));
    for (unsigned c = 0; c < 24; c++) {
      t2[2 * c]     = pack16(-32768, 0);
      t2[2 * c + 1] = EU_TBL_POS(c % 8, c / 8, 1, 0);
      x2[c]         = pack16((long)eu_rng_below(&rng, 4000) - 2000, (long)eu_rng_below(&rng, 4000) - 2000);
      if (c < 8) row0[c] = pack16(-(int16_t)(x2[c] & 0xFFFF), -(int16_t)(x2[c] >> 16));
    }
    uint64_t s1 = 0, s2 = 0;
    eu_ang_record(&e1, t2, x2, 0, &res, &s1);
    eu_ang_fft(row0, 3, e1.az_scale, spec0, &s2);
    int64_t  re = (int16_t)(spec0[res.az_bin] & 0xFFFF), im = (int16_t)(spec0[res.az_bin] >> 16);
    uint16_t q  = eu_ang_lq((uint64_t)(re * re + im * im));
    CHECK(res.el_bin == 0 && res.lq[3] == q && res.lq[4] == q && res.lq[5] == q,
          "E = 1 trial %u: v* %u, Lq %04x %04x %04x against %04x", trial, res.el_bin, res.lq[3],
          res.lq[4], res.lq[5], q);

    /* AZ_SCALE and EL_SCALE bits above their sizes */
    eu_ang_res_t wide;
    eu_desc_t    e2 = e1;
    e2.az_scale |= 0x78;
    e1.az_scale &= 0x07;
    eu_ang_record(&e1, t2, x2, 0, &res, &s1);
    eu_ang_record(&e2, t2, x2, 0, &wide, &s1);
    CHECK(same_result(&res, &wide), "AZ_SCALE bits from A_LOG2 up change the result");
  }

  /* saturation in the azimuth FFT is counted: a full-scale row without halving */
  eu_desc_t s = ang_desc(5, 8, 1, 3, 0);
  uint32_t  t3[16], x3[8];
  s.az_scale = 0;
  for (unsigned c = 0; c < 8; c++) {
    t3[2 * c]     = pack16(-32768, 0);
    t3[2 * c + 1] = EU_TBL_POS(c, 0, 1, 0);
    x3[c]         = pack16(-20000, 0);
  }
  sat = 0;
  eu_ang_record(&s, t3, x3, 0, &res, &sat);
  CHECK(sat > 0 && res.az_bin == 0, "unscaled full-scale azimuth FFT: %llu clips, bin %u",
        (unsigned long long)sat, res.az_bin);
}

/* A range-only job with ANG_EN: access order, 32-byte records, ANG_SAT */
typedef struct {
  unsigned fetch, tbl, pm, gather, snap, rec, other, order_bad;
  unsigned rec_len;
  eu_acc_t last;
} job_trace_t;

static void trace_job(void *arg, uint64_t addr, unsigned len, int write, eu_acc_t tag,
                      uint32_t index) {
  job_trace_t *t = arg;
  (void)addr;
  (void)write;
  (void)index;
  switch (tag) {
    case EU_ACC_FETCH: t->fetch++; break;
    case EU_ACC_TBL:
      if (t->pm || t->gather) t->order_bad++;
      t->tbl++;
      break;
    case EU_ACC_PM_RD: t->pm++; break;
    case EU_ACC_GATHER: t->gather++; break;
    case EU_ACC_SNAP: t->snap++; break;
    case EU_ACC_REC:
      t->rec++;
      t->rec_len = len;
      if (t->last != EU_ACC_GATHER && t->last != EU_ACC_SNAP) t->order_bad++;
      break;
    default: t->other++; break;
  }
  t->last = tag;
}

static void test_ang_job(void) {
  for (unsigned snap = 0; snap < 2; snap++) {
    eu_mem_t *mem = eu_mem_new(EU_FILL_PATTERN);
    eu_rng_t  rng;
    eu_desc_t d   = ang_desc(5, 12, 1, 4, 0);
    eu_rng_seed(&rng, 31 + snap);
    d.snap_en       = snap;
    d.range_start   = 10;
    d.range_count   = 40;
    d.rep_start     = 10;
    d.rep_count     = 40;
    d.rec_limit     = 1000;
    d.combine       = EU_COMBINE_RANGE;
    d.rcfar.p       = 4;
    d.rcfar.g       = 1;
    d.rcfar.mode    = EU_MODE_CA;
    d.rcfar.m       = 3;
    d.rcfar.e       = 26;
    d.pm_base       = 0x200000;
    d.pm_row_stride = 0x1000;
    d.rec_base      = 0x300000;
    d.snap_base     = 0x310000;
    d.snap_stride   = 0x400;
    d.tbl_base      = 0x320010;
    d.az_scale      = snap ? 0x0F : 0;

    eu_scene_t scene;
    eu_scene_init(&scene, 1000.0);
    for (unsigned n = 0; n < 12; n++)
      eu_scene_target(&scene, 12 + 3 * n, n < 2 ? 15.0 + n : (double)((7 * n) % 32), 4e6);
    eu_gen_power_map(mem, &rng, &d, 10, 50, &scene, 0.0, 0, 4);
    eu_grid_t g;
    eu_grid_init(&g, &d, 2);
    eu_grid_errors(&g, &rng, 0.3, 1.0);
    eu_grid_table(mem, &g, d.tbl_base);
    for (unsigned k = 0; k < 32; k++)
      for (unsigned r = 10; r < 50; r++) {
        eu_ang_target_t t = {r, (double)k, (double)((r + k) % 16), 0, 2000 + 100.0 * k, 0};
        eu_gen_ang_cell(mem, &rng, &d, &g, r, k, &t, 1, 30.0);
      }

    uint32_t w[EU_DESC_WORDS_LARGE];
    eu_desc_encode(&d, w);
    for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(mem, 0x1000 + 4 * i, w[i]);

    job_trace_t  tr;
    eu_job_res_t res;
    memset(&tr, 0, sizeof(tr));
    tr.last = EU_ACC_TAGS;
    eu_model_job_size(mem, 0x1000, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res, trace_job, &tr);
    eu_model_cpl(mem, 0x1000, EU_CODE_OK, &res, 0, 0);
    CHECK(res.rule == 0 && res.records > 5, "angle job: rule %u, %u records", res.rule, res.records);
    CHECK(tr.fetch == 11 && tr.tbl == 24 && tr.pm == 32 * 40 && tr.gather == 12 * res.records &&
              tr.snap == (snap ? 12 * res.records : 0) && tr.rec == res.records && tr.rec_len == 32 &&
              tr.other == 0 && tr.order_bad == 0,
          "angle job accesses: fetch %u table %u map %u gather %u snapshot %u records %u of %u bytes, "
          "other %u, out of order %u",
          tr.fetch, tr.tbl, tr.pm, tr.gather, tr.snap, tr.rec, tr.rec_len, tr.other, tr.order_bad);

    /* every record's angle words from its own cell */
    uint32_t table[24];
    uint64_t sat = 0;
    unsigned wrong = 0, hits = 0;
    eu_grid_words(&g, table);
    for (unsigned i = 0; i < res.records; i++) {
      uint64_t a  = d.rec_base + 32ull * i;
      uint32_t w0 = eu_mem_rd32(mem, a);
      unsigned r = EU_REC_RANGE(w0), k = EU_REC_DOPPLER(w0);
      uint32_t x[12], words[4];
      eu_ang_res_t ang;
      for (unsigned c = 0; c < 12; c++)
        x[c] = eu_mem_rd32(mem, d.dc_base + c * d.dc_chan_stride + r * d.dc_range_stride + 4 * k);
      eu_ang_record(&d, table, x, k, &ang, &sat);
      eu_ang_words(&ang, words);
      for (unsigned n = 0; n < 4; n++) wrong += eu_mem_rd32(mem, a + 16 + 4 * n) != words[n];
      wrong += ((w0 & EU_REC_SNAP) != 0) != snap;
      hits += ang.az_bin == (r + k) % 16;
      if (snap)
        for (unsigned c = 0; c < 12; c++) wrong += eu_mem_rd32(mem, d.snap_base + i * d.snap_stride + 4 * c) != x[c];
    }
    CHECK(wrong == 0 && hits == res.records, "angle job: %u wrong words, %u of %u bins right", wrong,
          hits, res.records);
    CHECK(eu_mem_rd32(mem, 0x1000 + EU_CPL_ANG_SAT) == sat && res.ang_sat == sat && (snap || sat > 0),
          "ANG_SAT %u, res %u, records give %llu", eu_mem_rd32(mem, 0x1000 + EU_CPL_ANG_SAT),
          res.ang_sat, (unsigned long long)sat);

    /* the same ring slot read as a 128-byte descriptor fails rule 14 without data access */
    memset(&tr, 0, sizeof(tr));
    eu_model_job(mem, 0x1000, EU_PASS_BOTH, &res, trace_job, &tr);
    CHECK(res.rule == 14 && tr.fetch == 6 && tr.tbl + tr.pm + tr.gather + tr.other == 0,
          "ANG_EN in a 128-byte ring: rule %u", res.rule);
    eu_mem_free(mem);
  }
}


/* Both passes: targets in the range cube come out of the Doppler pass in the right bins */
static void test_ang_cube(void) {
  eu_mem_t *mem = eu_mem_new(EU_FILL_PATTERN);
  eu_rng_t  rng;
  eu_desc_t d = ang_desc(5, 16, 2, 3, 1);
  eu_rng_seed(&rng, 41);

  d.pass              = EU_PASS_BOTH;
  d.snap_en           = 1;
  d.peak_en           = 1;
  d.combine           = EU_COMBINE_RANGE;
  d.stage_scale       = 0x1F;
  d.range_start       = 100;
  d.range_count       = 24;
  d.rep_start         = 100;
  d.rep_count         = 24;
  d.rec_limit         = 4096;
  d.dcfar.p           = 4;
  d.dcfar.g           = 1;
  d.dcfar.m           = 1;
  d.dcfar.e           = 26;
  d.rcfar             = d.dcfar;
  d.rcfar.m           = 2;
  d.cube_base         = 0x400000;
  d.cube_chirp_stride = 0x1000;
  d.cube_chan_stride  = 0x20000;
  d.dc_range_stride   = 0x80;
  d.pm_base           = 0x600000;
  d.pm_row_stride     = 0x1000;
  d.rec_base          = 0x700000;
  d.snap_base         = 0x710000;
  d.snap_stride       = 0x40;
  d.win_base          = 0x720000;
  d.tbl_base          = 0x730000;
  CHECK(eu_desc_validate(&d) == 0, "two-pass angle descriptor fails rule %u", eu_desc_validate(&d));

  eu_grid_t g;
  eu_grid_init(&g, &d, 2);
  eu_grid_errors(&g, &rng, 0.4, 1.5);
  eu_grid_table(mem, &g, d.tbl_base);
  eu_gen_window(mem, d.win_base, 32, EU_WIN_RECT);

  eu_ang_target_t t[4] = {{104, -16.0, 2, 1, 3000, 0.3}, {109, 15.0, 6, 0, 3000, 1.1},
                          {114, 3.0, 0, 1, 3000, 2.0},   {119, -5.0, 5, 0, 3000, 0.7}};
  eu_gen_ang_cube(mem, &rng, &d, &g, 100, 124, t, 4, 20.0);

  uint32_t w[EU_DESC_WORDS_LARGE];
  eu_desc_encode(&d, w);
  for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(mem, 0x2000 + 4 * i, w[i]);
  eu_job_res_t res;
  eu_model_job_size(mem, 0x2000, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res, NULL, NULL);

  unsigned found = 0;
  for (unsigned i = 0; i < res.records; i++) {
    uint32_t w0 = eu_mem_rd32(mem, d.rec_base + 32ull * i);
    uint32_t w4 = eu_mem_rd32(mem, d.rec_base + 32ull * i + 16);
    for (unsigned n = 0; n < 4; n++) {
      unsigned k = (unsigned)((int)t[n].k + 32) % 32;
      if (EU_REC_RANGE(w0) != t[n].r || EU_REC_DOPPLER(w0) != k) continue;
      found++;
      CHECK(EU_REC_AZ_BIN(w4) == (unsigned)t[n].az && EU_REC_EL_BIN(w4) == (unsigned)t[n].el &&
                (w4 & EU_REC_ANG_VALID),
            "two-pass target %u at (%u, %u): bins (%u, %u)", n, (unsigned)t[n].az,
            (unsigned)t[n].el, EU_REC_AZ_BIN(w4), EU_REC_EL_BIN(w4));
    }
  }
  CHECK(res.rule == 0 && found == 4 && res.ang_sat == 0,
        "two-pass angle job: %u of 4 targets recorded among %u records, %u angle clips", found,
        res.records, res.ang_sat);
  eu_mem_free(mem);
}

/* ===========================================================================
 * Clutter-map update and decision
 * =========================================================================== */

#define MU(v) ((uint64_t)(v) << 32)

/* Wide form of the decision, x·2^58 > M·mt·2^(E+sh), which equals the floor form */
static int cm_decide_wide(uint64_t m, uint32_t x, uint32_t scale_m, uint32_t scale_e) {
  if (m == 0) return x > 0;
  int      top   = 63 - __builtin_clzll(m);
  int      shift = top >= 15 ? top - 15 : 0;
  unsigned __int128 left  = (unsigned __int128)x << 58;
  unsigned __int128 right = (unsigned __int128)(scale_m * (m >> shift)) << (scale_e + shift);
  return left > right;
}

static void test_cm_update(void) {
  static const struct {
    uint64_t m;
    uint32_t x;
    int      wlog2;
    int      init;
    uint64_t expect;
  } cases[] = {
      /* mu 5 to 16.875 with x = 100 and W = 3 */
      {MU(5), 100, 3, 0, 72477573120ull},
      {0, 3, 1, 0, 6442450944ull},
      {0, 0, 8, 0, 0},
      /* negative differences round down, not toward zero */
      {MU(10), 2, 8, 0, 42815455232ull},
      {7, 0, 1, 0, 3},
      {1, 0, 8, 0, 0},
      {255, 0, 8, 0, 254},
      {256, 0, 8, 0, 255},
      /* largest word against the largest cell */
      {EU_CM_MU_MASK, 0x7FFFFFFFu, 8, 0, 9223372036837998591ull},
      {EU_CM_MU_MASK, 0, 1, 0, 0x3FFFFFFFFFFFFFFFull},
      /* bit 63 of the word and bit 31 of the cell are ignored */
      {(1ull << 63) | 5, 0, 1, 0, 2},
      {0, 0x80000004u, 2, 0, MU(1)},
      /* CM_INIT takes the cell alone */
      {MU(5), 100, 3, 1, MU(100)},
      {EU_CM_MU_MASK, 0xFFFFFFFFu, 8, 1, MU(0x7FFFFFFF)},
  };

  for (unsigned i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    uint64_t got = eu_cm_update(cases[i].m, cases[i].x, cases[i].wlog2, cases[i].init);
    CHECK(got == cases[i].expect, "cm update %u: m 0x%016llx x %u W %d init %d gives 0x%016llx, "
          "expected 0x%016llx", i, (unsigned long long)cases[i].m, cases[i].x, cases[i].wlog2,
          cases[i].init, (unsigned long long)got, (unsigned long long)cases[i].expect);
  }

  /* m' is the floor of m + (x·2^32 - m)/2^W, at every W */
  eu_rng_t rng;
  eu_rng_seed(&rng, 41);
  for (unsigned t = 0; t < 100000; t++) {
    uint64_t m     = eu_rng_next(&rng) >> (1 + eu_rng_below(&rng, 63));
    uint32_t x     = (uint32_t)(eu_rng_next(&rng) >> (33 + eu_rng_below(&rng, 31)));
    int      wlog2 = 1 + (int)eu_rng_below(&rng, 8);
    uint64_t next  = eu_cm_update(m, x, wlog2, 0);
    __int128 step  = ((__int128)next - (__int128)m) << wlog2;
    __int128 diff  = (__int128)MU(x) - (__int128)m;
    if (step > diff || diff >= step + ((__int128)1 << wlog2) || next > EU_CM_MU_MASK) {
      CHECK(0, "cm update m 0x%016llx x %u W %d gives 0x%016llx", (unsigned long long)m, x, wlog2,
            (unsigned long long)next);
      return;
    }
  }
}

static void test_cm_decide(void) {
  static const struct {
    uint64_t m;
    uint32_t x, scale_m, scale_e;
    int      expect;
  } cases[] = {
      /* m = 0: any power above zero passes */
      {0, 0, 65535, 31, 0},
      {0, 1, 65535, 31, 1},
      {0, 1, 0, 0, 1},
      /* L < 15: mt = m, floor(65535·30000 / 2^27) = 14 */
      {30000, 14, 65535, 31, 0},
      {30000, 15, 65535, 31, 1},
      {1, 0, 65535, 31, 0},
      {1, 1, 65535, 31, 1},
      /* L >= 15, d < 0: mu 5, alpha 12.25, floor(50176·40960 / 2^25) = 61 */
      {MU(5), 61, 50176, 14, 0},
      {MU(5), 62, 50176, 14, 1},
      /* mu 16.875, mt 34560, sh 21, floor(50176·34560 / 2^23) = 206 */
      {72477573120ull, 206, 50176, 14, 0},
      {72477573120ull, 207, 50176, 14, 1},
      /* L >= 15, d >= 0: mu 2^18, alpha 32, mt 2^15, sh 35, d = 8 */
      {1ull << 50, 8388608, 1, 31, 0},
      {1ull << 50, 8388609, 1, 31, 1},
      /* bits below the mantissa are dropped, so this passes though x < 32·mu */
      {(1ull << 50) | (1ull << 34) | 12345, 8388609, 1, 31, 1},
      /* d = 0 exactly: mt 2^15, sh 27, E 31, threshold M·2^15 */
      {1ull << 42, 65535u << 15, 65535, 31, 0},
      {1ull << 42, (65535u << 15) + 1, 65535, 31, 1},
      /* d = -58 at the smallest scale and word */
      {1, 1, 1, 0, 1},
      {MU(0x7FFFFFFF), 0x7FFFFFFF, 32768, 11, 1},
      {MU(0x7FFFFFFF), 0x7FFFFFFF, 32768, 27, 0},
      /* bit 63 of the word and bit 31 of the cell are ignored */
      {(1ull << 63) | MU(5), 0x80000000u | 62, 50176, 14, 1},
      {1ull << 63, 0x80000000u, 1, 0, 0},
      /* zero scale: passes on any power above zero */
      {MU(1000), 1, 0, 31, 1},
      {MU(1000), 0, 0, 31, 0},
  };

  for (unsigned i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    int got = eu_cm_decide(cases[i].m, cases[i].x, cases[i].scale_m, cases[i].scale_e);
    CHECK(got == cases[i].expect, "cm decide %u: m 0x%016llx x %u M %u E %u gives %d", i,
          (unsigned long long)cases[i].m, cases[i].x, cases[i].scale_m, cases[i].scale_e, got);
  }

  /* Random words near the threshold against the wide form, and the same
   * decision with x and m both times 2^s when no bit is lost */
  eu_rng_t rng;
  unsigned passes = 0, trials = 200000, wrong = 0, variant = 0;
  eu_rng_seed(&rng, 43);
  for (unsigned t = 0; t < trials; t++) {
    uint32_t scale_m = 1 + (uint32_t)eu_rng_below(&rng, 65535);
    uint32_t scale_e = (uint32_t)eu_rng_below(&rng, 32);
    unsigned s       = eu_rng_below(&rng, 31);
    double   alpha   = ldexp((double)scale_m, (int)scale_e - 26);
    uint32_t x       = (uint32_t)(eu_rng_next(&rng) >> 32) >> (1 + s + eu_rng_below(&rng, 31 - s));

    /* mu within 10% of x / alpha, at it, or a low word of L < 15 */
    double   spread  = eu_rng_below(&rng, 64) == 0 ? 1.0 : 0.9 + 0.2 * eu_rng_uniform(&rng);
    double   mu      = ldexp((double)x / alpha * spread, 32);
    double   top     = ldexp(1.0, 63 - (int)s);
    uint64_t m       = mu >= top ? (uint64_t)top - 1 : (uint64_t)mu;
    if (eu_rng_below(&rng, 16) == 0) m = eu_rng_below(&rng, 1u << 15);

    int      base    = eu_cm_decide(m, x, scale_m, scale_e);
    int      scaled  = eu_cm_decide(m << s, x << s, scale_m, scale_e);
    passes += base;
    if (base != cm_decide_wide(m, x, scale_m, scale_e)) {
      if (wrong++ < 4)
        printf("cm decide m 0x%016llx x %u M %u E %u differs from the wide form\n",
               (unsigned long long)m, x, scale_m, scale_e);
    }
    if (base != scaled) {
      if (variant++ < 4)
        printf("cm decide m 0x%016llx x %u M %u E %u changes at s = %u\n",
               (unsigned long long)m, x, scale_m, scale_e, s);
    }
  }
  CHECK(wrong == 0, "cm decide differs from the wide form on %u of %u trials", wrong, trials);
  CHECK(variant == 0, "cm decide changes under 2^s scaling on %u of %u trials", variant, trials);
  CHECK(passes > trials / 5 && passes < trials * 4 / 5, "cm decide passes %u of %u random trials",
        passes, trials);
}

/* ---------------------------------------------------------------------------
 * Clutter-map descriptor and validation
 * --------------------------------------------------------------------------- */

static eu_desc_t cm_desc(void) {
  eu_desc_t d;
  memset(&d, 0, sizeof(d));
  d.desc_size     = EU_DESC_SIZE_LARGE;
  d.pass          = EU_PASS_RANGE;
  d.combine       = EU_COMBINE_RANGE;
  d.log2d         = 5;
  d.chan          = 4;
  d.range_start   = 100;
  d.range_count   = 40;
  d.rep_start     = 100;
  d.rep_count     = 40;
  d.rec_limit     = 4096;
  d.rcfar         = (eu_cfar_cfg_t){4, 1, 0, EU_MODE_CA, 0, 49152, 11};
  d.pm_base       = 0x0100000000ull;
  d.pm_row_stride = 0x1000;
  d.rec_base      = 0x0200000000ull;
  d.cm_en         = 1;
  d.cm_wlog2      = 3;
  d.cm_comb       = EU_CM_COMB_ALONE;
  d.cm_m          = 32768;
  d.cm_e          = 13;
  d.cm_in_base    = 0xA300001000ull;
  d.cm_out_base   = 0x5C00402000ull;
  d.cm_row_stride = 0x800;
  return d;
}

static void test_cm_desc(void) {
  eu_desc_t d = cm_desc(), back;
  uint32_t  w[EU_DESC_WORDS_LARGE];

  d.cm_init = 1;
  eu_desc_encode(&d, w);
  CHECK(w[0] == (EU_CTRL_PASS(2) | EU_CTRL_COMBINE(3) | EU_CTRL_FFT_LOG2(5) | (1u << 25) | (1u << 26)),
        "CTRL word 0x%08x", w[0]);
  CHECK(w[EU_DESC_CM / 4] == 0x203u && w[EU_DESC_CM_SCALE / 4] == 0x000D8000u &&
            w[EU_DESC_CM_IN_BASE / 4] == 0x00001000u && w[EU_DESC_CM_OUT_BASE / 4] == 0x00402000u &&
            w[EU_DESC_CM_BASE_HI / 4] == 0x5CA3u && w[EU_DESC_CM_ROW / 4] == 0x800u &&
            w[42] == 0 && w[43] == 0,
        "clutter-map words %08x %08x %08x %08x %08x %08x", w[36], w[37], w[38], w[39], w[40], w[41]);

  /* reserved words 0xA8 and 0xAC are ignored */
  w[42] = 0xFFFFFFFFu;
  w[43] = 0x12345678u;
  eu_desc_decode_size(w, EU_DESC_SIZE_LARGE, &back);
  CHECK(memcmp(&d, &back, sizeof(d)) == 0, "clutter-map descriptor encode and decode differ");
  CHECK(eu_desc_validate(&d) == 0, "clutter-map descriptor rejected by rule %u", eu_desc_validate(&d));

  /* a 128-byte ring sees CM_EN and CM_INIT but no word from 0x80 */
  eu_desc_decode_size(w, EU_DESC_SIZE_SMALL, &back);
  CHECK(back.cm_en == 1 && back.cm_init == 1 && back.cm_wlog2 == 0 && back.cm_in_base == 0 &&
            eu_desc_validate(&back) == 18,
        "CM_EN in a 128-byte ring gives rule %u", eu_desc_validate(&back));

  static const struct {
    unsigned field, value, rule;
  } bad[] = {{0, 0, 18}, {1, 0, 19}, {2, 0, 20}, {2, 9, 20}, {2, 15, 20}, {3, 3, 20},
             {4, 8, 21}, {5, 4, 21}, {6, 8, 21}, {7, 0, 22}, {7, 1, 0},  {8, 0, 0},
             {9, 0, 17}, {10, 0, 0}, {2, 1, 0},  {2, 8, 0},   {3, 1, 0},  {3, 0, 0}};
  for (unsigned i = 0; i < sizeof(bad) / sizeof(bad[0]); i++) {
    eu_desc_t t = d;
    switch (bad[i].field) {
      case 0: t.desc_size = EU_DESC_SIZE_SMALL; t.pass = EU_PASS_DOPPLER; t.dcfar = t.rcfar; break;
      case 1: t.pass = EU_PASS_DOPPLER; t.dcfar = t.rcfar; t.cm_wlog2 = 0; break;
      case 2: t.cm_wlog2 = bad[i].value; break;
      case 3: t.cm_comb = bad[i].value; break;
      case 4: t.cm_in_base += bad[i].value; break;
      case 5: t.cm_out_base += bad[i].value; break;
      case 6: t.cm_row_stride += 8; break;
      case 7: t.cm_row_stride = 8 * t.range_count - 16 * (1 - bad[i].value); break;
      /* every clutter-map word is ignored without CM_EN */
      case 8: t.cm_en = 0; t.cm_wlog2 = 0; t.cm_comb = 3; t.cm_in_base = 4; t.cm_row_stride = 8; t.desc_size = EU_DESC_SIZE_SMALL; break;
      case 9: t.ang_en = 1; t.a_log2 = 3; t.rows = 1; t.tbl_base = 8; t.cm_wlog2 = 0; break;
      default: t.pass = EU_PASS_BOTH; t.dcfar = t.rcfar; t.chan = 1; break;
    }
    CHECK(eu_desc_validate(&t) == bad[i].rule, "clutter-map validation case %u gives rule %u, expected %u",
          i, eu_desc_validate(&t), bad[i].rule);
  }
}

/* ---------------------------------------------------------------------------
 * Clutter-map job
 * --------------------------------------------------------------------------- */

#define CM_TEST_CELLS (32 * 40)

typedef struct {
  uint64_t rd_lo, rd_hi, wr_lo, wr_hi;
  unsigned reads, writes, order_bad, rec_before;
  int      rows_read[32], rows_written[32];
  const eu_desc_t *d;
} cm_trace_t;

static void cm_trace(void *arg, uint64_t addr, unsigned len, int write, eu_acc_t tag,
                     uint32_t index) {
  cm_trace_t      *t = arg;
  const eu_desc_t *d = t->d;
  uint64_t         span, bytes;
  if (tag != EU_ACC_CM_RD && tag != EU_ACC_CM_WR) return;
  eu_cm_row_span(d, index, tag == EU_ACC_CM_WR, &span, &bytes);
  if (len != 8 || addr < span || addr + len > span + bytes || write != (tag == EU_ACC_CM_WR))
    t->order_bad++;
  if (tag == EU_ACC_CM_RD) {
    if (t->writes) t->order_bad++;
    t->reads++;
    t->rows_read[index & 31]++;
  } else {
    t->writes++;
    t->rows_written[index & 31]++;
  }
}

/* Record cells (k, r) of a finished job as a bit per cell */
static void cm_record_cells(const eu_mem_t *mem, const eu_desc_t *d, const eu_job_res_t *res,
                            uint8_t *cell) {
  memset(cell, 0, CM_TEST_CELLS);
  for (uint32_t n = 0; n < res->records; n++) {
    uint32_t w0 = eu_mem_rd32(mem, d->rec_base + 16ull * n);
    unsigned r  = EU_REC_RANGE(w0) - d->range_start, k = EU_REC_DOPPLER(w0);
    if (r < d->range_count && k < 32) cell[k * d->range_count + r] = 1;
  }
}

static eu_mem_t *cm_run(const eu_mem_t *init, const eu_desc_t *d, eu_job_res_t *res,
                        cm_trace_t *trace) {
  eu_mem_t *mem = eu_mem_new(EU_FILL_PATTERN);
  uint32_t  w[EU_DESC_WORDS_LARGE];
  eu_mem_copy(mem, init);
  eu_desc_encode(d, w);
  for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(mem, 0x3000 + 4 * i, w[i]);
  memset(trace, 0, sizeof(*trace));
  trace->d = d;
  eu_model_job_size(mem, 0x3000, d->desc_size, EU_PASS_BOTH, res, cm_trace, trace);
  return mem;
}

static void test_cm_job(void) {
  eu_desc_t    d = cm_desc();
  eu_scene_t   scene;
  eu_rng_t     rng;
  eu_job_res_t res, plain_res;
  cm_trace_t   tr;
  unsigned     dn = 32, r = d.range_count;
  uint8_t      plain[CM_TEST_CELLS], cells[CM_TEST_CELLS], flag[CM_TEST_CELLS];
  uint64_t     in_word[CM_TEST_CELLS];
  uint32_t     power[CM_TEST_CELLS];

  /* power map with targets, and an in map around its mean with a few odd words */
  eu_mem_t *init = eu_mem_new(EU_FILL_PATTERN);
  eu_rng_seed(&rng, 47);
  eu_scene_init(&scene, 1000.0);
  eu_scene_random(&scene, &rng, d.range_start, d.range_start + r, dn, 12, 4000.0, 40000.0);
  eu_gen_power_map(init, &rng, &d, d.range_start, d.range_start + r, &scene, 0.3, 0, 0);
  for (unsigned k = 0; k < dn; k++) {
    for (unsigned i = 0; i < r; i++) {
      unsigned n    = k * r + i;
      uint64_t word = (uint64_t)(1000.0 * (0.25 + 2.0 * eu_rng_uniform(&rng)) * 4294967296.0);
      if (n % 97 == 5) word = 0;
      if (n % 89 == 7) word |= 1ull << 63;
      if (n % 83 == 11) word = eu_rng_below(&rng, 1u << 15);
      eu_cm_set_word(init, d.cm_in_base, d.cm_row_stride, k, d.range_start + i, word);
      in_word[n] = word;
      power[n]   = eu_mem_rd32(init, d.pm_base + (uint64_t)k * d.pm_row_stride + 4ull * (d.range_start + i)) &
                 0x7FFFFFFFu;
      flag[n] = (uint8_t)cm_decide_wide(word & EU_CM_MU_MASK, power[n], d.cm_m, d.cm_e);
    }
  }

  /* release 1.0 decisions, from the same descriptor without CM_EN */
  eu_desc_t off = d;
  off.cm_en     = 0;
  eu_mem_t *mem = cm_run(init, &off, &plain_res, &tr);
  cm_record_cells(mem, &off, &plain_res, plain);
  CHECK(plain_res.rule == 0 && plain_res.records > 10 && tr.reads == 0 && tr.writes == 0,
        "plain job: rule %u, %u records, %u map reads, %u map writes", plain_res.rule,
        plain_res.records, tr.reads, tr.writes);
  eu_mem_free(mem);

  for (unsigned mode = 0; mode < 5; mode++) {
    eu_desc_t t = d;
    if (mode < 3) t.cm_comb = mode;
    if (mode == 3) t.cm_init = 1;
    if (mode == 4) t.cm_out_base = t.cm_in_base;
    mem = cm_run(init, &t, &res, &tr);
    cm_record_cells(mem, &t, &res, cells);

    /* records against the combination of the two flag sets */
    unsigned wrong = 0, cm_passes = 0;
    for (unsigned n = 0; n < dn * r; n++) {
      int expect = flag[n];
      if (t.cm_init) expect = plain[n];
      else if (t.cm_comb == EU_CM_COMB_AND) expect = plain[n] && flag[n];
      else if (t.cm_comb == EU_CM_COMB_OR) expect = plain[n] || flag[n];
      wrong += cells[n] != expect;
      cm_passes += flag[n];
    }
    CHECK(res.rule == 0 && wrong == 0 && res.records > 0 && cm_passes > 10 && cm_passes < dn * r / 2,
          "clutter-map job %u: rule %u, %u records, %u cells differ, %u pass the map test", mode,
          res.rule, res.records, wrong, cm_passes);

    /* out map words, exact and with bit 63 clear */
    unsigned bad_words = 0;
    for (unsigned k = 0; k < dn; k++) {
      for (unsigned i = 0; i < r; i++) {
        unsigned n    = k * r + i;
        uint64_t word = eu_cm_word(mem, t.cm_out_base, t.cm_row_stride, k, t.range_start + i);
        uint64_t mu   = in_word[n] & EU_CM_MU_MASK;
        __int128 diff = ((__int128)power[n] << 32) - (__int128)mu;
        __int128 next = t.cm_init ? (__int128)power[n] << 32 : (__int128)mu + (diff >> t.cm_wlog2);
        bad_words += word != (uint64_t)next;
      }
    }
    CHECK(bad_words == 0, "clutter-map job %u: %u out map words differ", mode, bad_words);

    /* one read of every in map word before any write, one write of every out map word */
    unsigned rows_ok = 1;
    for (unsigned k = 0; k < dn; k++)
      rows_ok &= tr.rows_written[k] == (int)r && tr.rows_read[k] == (t.cm_init ? 0 : (int)r);
    CHECK(rows_ok && tr.order_bad == 0 && tr.writes == dn * r && tr.reads == (t.cm_init ? 0 : dn * r),
          "clutter-map job %u: %u reads, %u writes, %u outside the row spans or out of order", mode,
          tr.reads, tr.writes, tr.order_bad);

    /* nothing else of either map changes: bytes around each row and in the gaps */
    unsigned stray = 0;
    for (unsigned k = 0; k < dn; k++) {
      uint64_t span, bytes;
      eu_cm_row_span(&t, k, 1, &span, &bytes);
      for (uint64_t a = span - 64; a < span + bytes + 64; a++) {
        int inside = a >= span && a < span + bytes;
        if (!inside && eu_mem_rd8(mem, a) != eu_mem_rd8(init, a)) stray++;
      }
    }
    CHECK(stray == 0, "clutter-map job %u: %u bytes written next to the out map rows", mode, stray);
    eu_mem_free(mem);
  }

  /* no data access at all for CM_EN in a 128-byte ring */
  eu_desc_t small = d;
  small.desc_size = EU_DESC_SIZE_SMALL;
  unsigned  beats[2] = {0, 0};
  eu_mem_t *img      = eu_mem_new(EU_FILL_PATTERN);
  uint32_t  w[EU_DESC_WORDS_LARGE];
  eu_mem_copy(img, init);
  eu_desc_encode(&small, w);
  for (unsigned i = 0; i < EU_DESC_WORDS; i++) eu_mem_wr32(img, 0x3000 + 4 * i, w[i]);
  eu_model_job_size(img, 0x3000, EU_DESC_SIZE_SMALL, EU_PASS_BOTH, &res, count_fetch, beats);
  CHECK(res.rule == 18 && beats[0] == 6 && beats[1] == 0,
        "CM_EN in a 128-byte ring: rule %u, %u fetch beats, %u other accesses", res.rule, beats[0],
        beats[1]);
  eu_mem_free(img);
  eu_mem_free(init);
}

/* Steady-state map: every cell of the computed range, mean near the cell mean
 * and spread near the closed form's, sqrt(w / (2 - w)) of the mean */
static void test_cm_steady(void) {
  eu_desc_t d   = cm_desc();
  eu_mem_t *mem = eu_mem_new(EU_FILL_PATTERN);
  eu_rng_t  rng;
  double    sum = 0.0, squares = 0.0, mean = 4096.0;
  unsigned  cells = 0, stray = 0;

  eu_rng_seed(&rng, 53);
  eu_mc_cm_map(mem, &rng, &d, d.cm_in_base, mean);
  for (unsigned k = 0; k < 32; k++) {
    uint64_t span, bytes;
    eu_cm_row_span(&d, k, 0, &span, &bytes);
    for (uint64_t a = span - 16; a < span; a++) stray += eu_mem_rd8(mem, a) != eu_mem_fill_byte(mem, a);
    for (uint64_t a = span + bytes; a < span + bytes + 16; a++)
      stray += eu_mem_rd8(mem, a) != eu_mem_fill_byte(mem, a);
    for (unsigned r = d.range_start; r < d.range_start + d.range_count; r++) {
      uint64_t word = eu_cm_word(mem, d.cm_in_base, d.cm_row_stride, k, r);
      double   mu   = ldexp((double)word, -32) / mean;
      sum += mu;
      squares += mu * mu;
      cells++;
      stray += (word >> 63) != 0;
    }
  }
  double avg = sum / cells, spread = sqrt(squares / cells - avg * avg);
  double w   = 1.0 / 8.0, expect = sqrt(w / (2.0 - w));
  CHECK(stray == 0 && fabs(avg - 1.0) < 0.05 && fabs(spread / expect - 1.0) < 0.1,
        "steady-state map: mean %.4f, spread %.4f against %.4f, %u stray bytes or words", avg,
        spread, expect, stray);
  eu_mem_free(mem);
}

/* A scene across frames through CM jobs with alternating maps, from CM_INIT:
 * the mover is found in every frame, the edge and the risen cell are learned,
 * and false alarms stay rare once the map has settled. The generator spreads
 * the mover into its eight neighbours at a fifth of its power, so those count
 * as hits and not as false alarms. */
static void test_cm_frames(void) {
  eu_desc_t    d = cm_desc();
  eu_frames_t  frames;
  eu_rng_t     rng;
  eu_job_res_t res;
  cm_trace_t   tr;
  uint8_t      cells[CM_TEST_CELLS];
  unsigned     dn = 32, r = d.range_count, last = 60, rise = 30;
  unsigned     missed = 0, alarms = 0, rise_hits = 0, rise_late = 0;
  uint64_t     maps[2] = {d.cm_in_base, d.cm_out_base};
  eu_mem_t    *mem = eu_mem_new(EU_FILL_PATTERN);

  d.cm_m = EU_CM_FALSE_ALARM_M;
  d.cm_e = EU_CM_FALSE_ALARM_E;
  eu_frames_init(&frames, 1000.0);
  eu_frames_edge(&frames, 120, 20.0);
  eu_frames_mover(&frames, 104, 3, 0.5, 2, 1000000.0);
  eu_frames_rise(&frames, 110, 20, rise, 1000.0);
  eu_rng_seed(&rng, 59);

  for (unsigned f = 0; f < last; f++) {
    eu_desc_t t    = d;
    t.cm_init      = f == 0;
    t.cm_in_base   = maps[(f + 1) % 2];
    t.cm_out_base  = maps[f % 2];
    eu_gen_frame_power_map(mem, &rng, &t, t.range_start, t.range_start + r, &frames, f, 0.0, 0, 0);
    eu_mem_t *out = cm_run(mem, &t, &res, &tr);
    eu_mem_copy(mem, out);
    eu_mem_free(out);
    cm_record_cells(mem, &t, &res, cells);

    unsigned mr, mk;
    eu_frames_mover_cell(&frames, f, dn, &mr, &mk);
    unsigned mover = mk * r + (mr - t.range_start), riser = 20 * r + 10;
    if (f == 0) continue;
    missed += !cells[mover];
    if (f == rise) rise_hits += cells[riser];
    if (f >= rise + 25) rise_late += cells[riser];
    for (unsigned n = 0; f >= 25 && n < dn * r; n++) {
      int dk = (int)(n / r) - (int)mk, dr = (int)(n % r) - (int)(mover % r);
      int near = (abs(dk) <= 1 || abs(dk) == (int)dn - 1) && abs(dr) <= 1;
      alarms += cells[n] && !near && n != riser;
    }
  }

  /* map words of the edge beyond the mover's reach and of the risen cell against their means */
  double edge = 0.0;
  for (unsigned k = 0; k < dn; k++)
    for (unsigned i = 136; i < 140; i++)
      edge += ldexp((double)eu_cm_word(mem, maps[(last - 1) % 2], d.cm_row_stride, k, i), -32);
  edge /= dn * 4 * 20000.0;
  double risen = ldexp((double)eu_cm_word(mem, maps[(last - 1) % 2], d.cm_row_stride, 20, 110), -32) /
                 1001000.0;

  CHECK(missed == 0 && rise_hits == 1 && rise_late == 0 && alarms <= 15 && fabs(edge - 1.0) < 0.1 &&
            risen > 0.5 && risen < 2.0,
        "clutter-map frames: mover missed %u times, rise found %u, %u late hits, %u false alarms, "
        "edge map %.3f and risen cell %.3f of their means",
        missed, rise_hits, rise_late, alarms, edge, risen);
  printf("clutter-map frames: %u false alarms in %u settled cells, edge map %.3f, risen cell %.3f\n",
         alarms, (last - 25) * dn * r, edge, risen);
  eu_mem_free(mem);
}

/* Frames of a scene as a cube: after the Doppler pass the mover peaks in its
 * own cell in each frame, and the clutter cell is loud only from its frame on */
static void test_cm_frame_cube(void) {
  eu_desc_t    d = cm_desc();
  eu_frames_t  frames;
  eu_rng_t     rng;
  eu_job_res_t res;
  uint32_t     w[EU_DESC_WORDS_LARGE];
  unsigned     dn = 32, wrong = 0;
  double       clutter[3];

  d.pass              = EU_PASS_DOPPLER;
  d.chan              = 2;
  d.stage_scale       = 0x1F;
  d.nci_shift         = 2;
  d.dcfar             = (eu_cfar_cfg_t){8, 2, 0, EU_MODE_CA, 1, 49152, 11};
  d.cube_base         = 0x0300000000ull;
  d.cube_chirp_stride = 0x1000;
  d.cube_chan_stride  = 0x40000;
  d.dc_base           = 0x0400000000ull;
  d.dc_range_stride   = 0x100;
  d.dc_chan_stride    = 0x40000;
  d.win_base          = 0x0500000000ull;
  d.cm_en             = 0;

  eu_frames_init(&frames, 100.0);
  eu_frames_mover(&frames, 104, 3, 1, -5, 3000.0);
  eu_frames_rise(&frames, 110, 20, 1, 1000.0);
  eu_rng_seed(&rng, 61);

  for (unsigned f = 0; f < 3; f++) {
    eu_mem_t *mem = eu_mem_new(EU_FILL_PATTERN);
    eu_gen_window(mem, d.win_base, dn, EU_WIN_RECT);
    eu_gen_frame_cube(mem, &rng, &d, d.range_start, d.range_start + d.range_count, &frames, f);
    eu_desc_encode(&d, w);
    for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(mem, 0x3000 + 4 * i, w[i]);
    eu_model_job_size(mem, 0x3000, d.desc_size, EU_PASS_BOTH, &res, NULL, NULL);

    unsigned mr, mk, best = 0;
    double   sum = 0.0;
    eu_frames_mover_cell(&frames, f, dn, &mr, &mk);
    for (unsigned k = 0; k < dn; k++) {
      uint32_t x  = eu_mem_rd32(mem, d.pm_base + (uint64_t)k * d.pm_row_stride + 4ull * mr) & 0x7FFFFFFFu;
      uint32_t xb = eu_mem_rd32(mem, d.pm_base + (uint64_t)best * d.pm_row_stride + 4ull * mr) & 0x7FFFFFFFu;
      if (x > xb) best = k;
      sum += eu_mem_rd32(mem, d.pm_base + (uint64_t)k * d.pm_row_stride + 4ull * 130) & 0x7FFFFFFFu;
    }
    wrong += res.rule != 0 || best != mk;
    clutter[f] = (eu_mem_rd32(mem, d.pm_base + 20ull * d.pm_row_stride + 4ull * 110) & 0x7FFFFFFFu) /
                 (sum / dn);
    eu_mem_free(mem);
  }
  CHECK(wrong == 0 && clutter[0] < 20.0 && clutter[1] > 50.0 && clutter[2] > 50.0,
        "scene frames as cubes: %u frames without the mover at its cell, clutter cell at %.1f, "
        "%.1f and %.1f of the noise",
        wrong, clutter[0], clutter[1], clutter[2]);
}

/* ===========================================================================
 * Cases, expected image and comparison
 * =========================================================================== */

/* Runs every phase with the model standing in for the DUT, so a case without
 * injected faults or notes must compare clean. */
static int model_dut(void) {
  eu_mem_t *dut = eu_case_dut();
  for (unsigned p = 0; p < eu_case_phases(); p++) {
    uint64_t base = eu_case_ring_base(p);
    unsigned size = eu_case_ring_size(p);
    for (unsigned n = 0; n < eu_case_ring_count(p); n++) {
      uint64_t desc = base + (uint64_t)eu_case_ring_desc(p) * (n % size);
      eu_model_ring(dut, base, size, eu_case_ring_desc(p), n, 1);
      eu_case_burst(desc + EU_CPL_WORD, 2);
    }
  }
  return eu_case_check();
}

static void test_cases(void) {
  for (unsigned i = 0; eu_case_name(i); i++) {
    const char *name = eu_case_name(i);
    /* Cases with injected errors, resets or aborts, and cases whose own
     * checks read what the testbench saw at the ports, cannot compare clean
     * with the model standing in for the DUT */
    int faulty = strncmp(name, "err_", 4) == 0 || strcmp(name, "reset_mid") == 0 ||
                 strcmp(name, "abort_mid") == 0 || strcmp(name, "abort_err") == 0 ||
                 strcmp(name, "abort_writes") == 0 || strcmp(name, "abort_states") == 0 ||
                 strcmp(name, "random") == 0 || strcmp(name, "overflow_tile") == 0 ||
                 strcmp(name, "ang_errors") == 0 || strcmp(name, "ang_reset") == 0 ||
                 strcmp(name, "ang_random") == 0 || strcmp(name, "cm_errors") == 0 ||
                 strcmp(name, "cm_reset") == 0 || strcmp(name, "cm_random") == 0 ||
                 strcmp(name, "cm_stall_err") == 0 || strcmp(name, "dar_err_sweep") == 0 ||
                 strcmp(name, "dar_err_states") == 0 || strcmp(name, "dar_fetch_err") == 0 ||
                 strcmp(name, "bfp_mismatch_err") == 0 || strcmp(name, "bfp_err_sweep") == 0 ||
                 strcmp(name, "dar_random") == 0;
    if (strncmp(name, "perf_", 5) == 0 || strcmp(name, "cm_false_alarm") == 0) continue;
    CHECK(eu_case_build(name, 1) == 0, "case %s does not build", name);
    printf("--- case %s: %u descriptors, budget %lld cycles\n", name, eu_case_ring_count(0),
           (long long)eu_case_knob("budget"));
    int errors = model_dut();
    if (!faulty) CHECK(errors == 0, "case %s: model against itself gives %d errors", name, errors);

    /* every job of the case: code and record count */
    for (unsigned n = 0; n < eu_case_ring_count(0); n++) {
      uint64_t desc = eu_case_ring_base(0) + (uint64_t)eu_case_ring_desc(0) * (n % eu_case_ring_size(0));
      uint32_t cpl  = eu_mem_rd32(eu_case_dut(), desc + EU_CPL_WORD);
      printf("    descriptor %2u: code %u rule %2u records %4u dropped %u fft_sat %u nci_sat %u\n", n,
             EU_CPL_CODE(cpl), EU_CPL_RULE(cpl), eu_mem_rd32(eu_case_dut(), desc + EU_CPL_REC_COUNT),
             eu_mem_rd32(eu_case_dut(), desc + EU_CPL_DROPPED),
             eu_mem_rd32(eu_case_dut(), desc + EU_CPL_FFT_SAT),
             eu_mem_rd32(eu_case_dut(), desc + EU_CPL_NCI_SAT));
    }
  }

  /* a corrupted record and a stray write are both found and named */
  eu_case_build("ca_small", 2);
  model_dut();
  uint64_t desc = eu_case_ring_base(0);
  eu_desc_t d;
  eu_model_fetch(eu_case_dut(), desc, EU_DESC_SIZE_SMALL, &d);
  uint32_t count = eu_mem_rd32(eu_case_dut(), desc + EU_CPL_REC_COUNT);
  CHECK(count > 0, "ca_small has no records");
  eu_mem_wr8(eu_case_dut(), d.rec_base + 16 * (count - 1) + 5, 0x5A ^ eu_mem_rd8(eu_case_dut(), d.rec_base + 16 * (count - 1) + 5));
  eu_mem_wr32(eu_case_dut(), 0x0000001000ull, 0);
  int errors = eu_case_check();
  CHECK(errors == 1 && eu_case_mismatches() == 5, "corruption gives %d errors and %llu mismatching bytes",
        errors, (unsigned long long)eu_case_mismatches());
}

/* ---------------------------------------------------------------------------
 * Port accounting of the clutter-map stall cases
 * --------------------------------------------------------------------------- */

/* Hooks of eu_case_cm_stress.c that the testbench calls over DPI */
void eu_cm_stress_beat(int job, long long addr, int strb, int write);
void eu_cm_stress_aw(int job, long long addr, int beats);
void eu_cm_stress_hold(int job, long long cycles);
void eu_cm_stress_gap(int job, long long cycles);
void eu_cm_stress_bus(long long aw_wait, long long w_wait, long long b_delay, long long spans);

enum { PORT_CLEAN, PORT_LOST, PORT_TWICE, PORT_MOVED, PORT_STROBE, PORT_UNREAD, PORT_EARLY };

/* Map beats of every row run as a correct block would show them at the
 * ports, with one fault planted in job 1, which works in place */
static int cm_stall_port_run(int fault) {
  eu_mem_t *dut   = eu_case_dut();
  uint64_t  base  = eu_case_ring_base(0);
  unsigned  count = eu_case_ring_count(0);
  eu_model_ring(dut, base, eu_case_ring_size(0), eu_case_ring_desc(0), 0, count);
  for (unsigned n = 0; n < count; n++) {
    uint64_t  desc = base + (uint64_t)eu_case_ring_desc(0) * n;
    eu_desc_t d;
    eu_model_fetch(dut, desc, eu_case_ring_desc(0), &d);
    eu_case_burst(desc + EU_CPL_WORD, 2);
    for (unsigned k = 0; k < (1u << d.log2d); k++) {
      uint64_t first = 8ull * d.range_start + (uint64_t)k * d.cm_row_stride;
      uint64_t end   = first + 8ull * d.range_count;
      uint64_t last  = (end - 1) & ~15ull;
      for (uint64_t off = first & ~15ull; off < end; off += 16) {
        int planted = n == 1 && k == 5 && off == (fault == PORT_STROBE ? last : (first & ~15ull) + 32);
        unsigned strb = (off >= first ? 0x00FFu : 0) | (off + 8 < end ? 0xFF00u : 0);
        if (!(planted && fault == PORT_UNREAD))
          eu_cm_stress_beat((int)n, (long long)(d.cm_in_base + off), 0, 0);
        if (planted && fault == PORT_EARLY) eu_cm_stress_aw((int)n, (long long)(d.cm_out_base + off + 16), 1);
        eu_cm_stress_aw((int)n, (long long)(d.cm_out_base + off), 1);
        if (planted && fault == PORT_LOST) continue;
        if (planted && fault == PORT_STROBE) strb = 0xFFFFu;
        uint64_t to = planted && fault == PORT_MOVED ? off + d.cm_row_stride : off;
        eu_cm_stress_beat((int)n, (long long)(d.cm_out_base + to), (int)strb, 1);
        if (planted && fault == PORT_TWICE)
          eu_cm_stress_beat((int)n, (long long)(d.cm_out_base + off), (int)strb, 1);
      }
      eu_cm_stress_hold((int)n, 1000);
      eu_cm_stress_gap((int)n, 1000);
    }
  }
  eu_cm_stress_bus(1000, 1000, 1000, 10);
  return eu_case_check();
}

static void test_cm_stall_ports(void) {
  static const char *const name[] = {"a clean run", "a lost write beat", "a write beat seen twice",
                                     "a write beat one row off", "a half beat with strobes high",
                                     "an unread beat", "a write before its read in place"};
  for (int fault = PORT_CLEAN; fault <= PORT_EARLY; fault++) {
    CHECK(eu_case_build("cm_stall_rows", 1) == 0, "cm_stall_rows does not build");
    int errors = cm_stall_port_run(fault);
    if (fault == PORT_CLEAN) CHECK(errors == 0, "cm_stall_rows: %s gives %d errors", name[fault], errors);
    else CHECK(errors != 0, "cm_stall_rows: %s is not found", name[fault]);
  }
}

/* ===========================================================================
 * Doppler ambiguity resolution
 * =========================================================================== */

#define DAR_WORDS 64

typedef struct {
  unsigned count;
  uint64_t addr[DAR_WORDS];
  uint32_t word[DAR_WORDS];
} dar_map_t;

static uint32_t dar_read(void *ctx, uint64_t addr) {
  const dar_map_t *map = ctx;
  for (unsigned i = 0; i < map->count; i++)
    if (map->addr[i] == addr) return map->word[i];
  return 0;
}

static void dar_put(dar_map_t *map, const eu_dar_cfg *cfg, unsigned bin, unsigned r,
                    uint32_t word) {
  uint64_t addr = eu_dar_cell_addr(cfg, bin, r);
  for (unsigned i = 0; i < map->count; i++) {
    if (map->addr[i] == addr) {
      map->word[i] = word;
      return;
    }
  }
  map->addr[map->count]   = addr;
  map->word[map->count++] = word;
}

static eu_dar_cfg dar_cfg(unsigned folds, unsigned log2d, unsigned fft_log2, uint32_t ratio) {
  return (eu_dar_cfg){folds, log2d, fft_log2, ratio, UINT64_C(0x1200000000), 1u << 12};
}

/* Centre bin by floating floor and a positive residue, written apart from the model */
static unsigned dar_centre_ref(const eu_dar_cfg *cfg, unsigned k, int n) {
  long d_b = 1L << cfg->fft_log2;
  long d_a = 1L << cfg->log2d;
  long ks  = (long)k < d_b / 2 ? (long)k : (long)k - d_b;
  long a   = (long)floor(((double)(ks + n * d_b) * cfg->ratio + 8192.0) / 16384.0);
  return (unsigned)(((a % d_a) + d_a) % d_a);
}

static eu_dar_res dar_run(const eu_dar_cfg *cfg, unsigned k, unsigned r, dar_map_t *map) {
  eu_dar_res res = {99, 99, 99};
  eu_dar_resolve(cfg, k, r, dar_read, map, &res);
  return res;
}

static void test_dar_arith(void) {
  /* floor of negative products, D_A = 128, D_B = 32, k = 31 gives k_s = -1 */
  static const struct {
    uint32_t ratio;
    unsigned k;
    int      n;
    unsigned a;
  } round[] = {{8192, 31, 0, 0},   {8193, 31, 0, 127}, {8192, 29, 0, 127}, {24577, 31, 0, 126},
               {24575, 31, 0, 127}, {8192, 1, 0, 1},   {8191, 1, 0, 0},     {16384, 31, -2, 63},
               {16384, 0, -1, 96}, {16384, 16, 0, 112}, {16384, 15, 0, 15}};
  for (unsigned i = 0; i < sizeof(round) / sizeof(round[0]); i++) {
    eu_dar_cfg cfg = dar_cfg(2, 7, 5, round[i].ratio);
    unsigned   a   = eu_dar_centre(&cfg, round[i].k, round[i].n);
    CHECK(a == round[i].a, "dar centre rho %u k %u n %d = %u, expected %u", round[i].ratio,
          round[i].k, round[i].n, a, round[i].a);
  }

  /* the extreme ratio and the largest |u|, -4352·(2^20 - 1) needs 34 bits */
  eu_dar_cfg wide = dar_cfg(4, 9, 9, EU_DAR_RATIO_MAX);
  CHECK(eu_dar_velocity(9, 256, -8) == -4352 && eu_dar_centre(&wide, 256, -8) == 0,
        "dar centre at u = -4352 and rho = 2^20 - 1");
  CHECK(eu_dar_centre(&wide, 255, 7) == 448, "dar centre at u = 3839 and rho = 2^20 - 1");

  /* against the floating reference over every k, n and a spread of ratios */
  unsigned bad = 0;
  for (unsigned log2d = 5; log2d <= 9; log2d++) {
    for (unsigned fft_log2 = 5; fft_log2 <= 9; fft_log2++) {
      for (unsigned step = 0; step < 40; step++) {
        uint32_t ratio = step < 20 ? 1u + step * 977u : EU_DAR_RATIO_MAX - (step - 20) * 52361u;
        eu_dar_cfg cfg = dar_cfg(4, log2d, fft_log2, ratio);
        for (unsigned k = 0; k < (1u << fft_log2); k++)
          for (int n = -8; n < 8; n++)
            if (eu_dar_centre(&cfg, k, n) != dar_centre_ref(&cfg, k, n) && bad++ == 0)
              CHECK(0, "dar centre log2d %u fft_log2 %u rho %u k %u n %d", log2d, fft_log2, ratio,
                    k, n);
      }
    }
  }
  CHECK(bad == 0, "dar centre differs from the reference in %u cases", bad);
}

static void test_dar_cells(void) {
  static const int order16[16] = {0, -1, 1, -2, 2, -3, 3, -4, 4, -5, 5, -6, 6, -7, 7, -8};
  uint64_t   addr[EU_DAR_MAX_CELLS];
  int        fold[EU_DAR_MAX_CELLS];
  eu_dar_cmd cmd[2 * EU_DAR_MAX_FOLDS];

  /* visiting order for every H */
  for (unsigned folds = 1; folds <= 4; folds++) {
    unsigned h = 1u << folds;
    for (unsigned i = 0; i < h; i++) {
      int expect = i + 1 == h ? -(int)h / 2 : order16[i];
      CHECK(eu_dar_fold_at(folds, i) == expect, "dar fold %u of H = %u is %d, expected %d", i, h,
            eu_dar_fold_at(folds, i), expect);
    }
  }

  /* D_A = 512 with D_B = 32, H = 16, cells in issue order */
  eu_dar_cfg cfg   = dar_cfg(4, 9, 5, 16384);
  unsigned   count = eu_dar_cells(&cfg, 3, 7, addr, fold);
  CHECK(count == 48, "dar cells of H = 16: %u", count);
  for (unsigned i = 0; i < count; i++) {
    unsigned bin = (unsigned)(3 + 32 * order16[i / 3] + (int)(i % 3) - 1 + 512) % 512;
    CHECK(fold[i] == order16[i / 3] && addr[i] == UINT64_C(0x1200000000) + bin * 4096u + 28u,
          "dar cell %u of k 3 r 7: fold %d addr 0x%llx", i, fold[i], (unsigned long long)addr[i]);
  }

  /* wraps at bin 0 and D_A - 1 split the command; D_A = 64, D_B = 32, rho = 1 */
  cfg            = dar_cfg(1, 6, 5, 16384);
  cfg.pm_base    = UINT64_C(0xfffffff000);
  cfg.row_stride = 0x100;
  count          = eu_dar_cells(&cfg, 0, 1, addr, fold);
  CHECK(count == 6 && fold[0] == 0 && fold[3] == -1, "dar cells of H = 2");
  CHECK(addr[0] == UINT64_C(0xfffffff000) + 63u * 0x100 - (UINT64_C(1) << 40) + 4u &&
            addr[1] == UINT64_C(0xfffffff004) && addr[2] == UINT64_C(0xfffffff104),
        "dar cells around bin 0 wrap the bin and the address");
  CHECK(addr[3] == UINT64_C(0xf04), "dar cell of n = -1 at bin 31");
  count = eu_dar_cmds(&cfg, 0, 1, cmd);
  CHECK(count == 3 && cmd[0].cells == 1 && cmd[0].addr == addr[0] && cmd[1].cells == 2 &&
            cmd[1].addr == addr[1] && cmd[1].fold == 0 && !cmd[1].last && cmd[2].cells == 3 &&
            cmd[2].fold == -1 && cmd[2].last,
        "dar commands around bin 0");

  count = eu_dar_cmds(&cfg, 31, 0, cmd);
  CHECK(count == 3 && cmd[0].cells == 2 && cmd[0].addr == UINT64_C(0x2e00) &&
            cmd[1].cells == 1 && cmd[1].addr == cfg.pm_base && cmd[1].fold == 0 &&
            cmd[2].cells == 3 && cmd[2].fold == -1 && cmd[2].last,
        "dar commands around bin D_A - 1");
}

static void test_dar_resolve(void) {
  dar_map_t  map;
  eu_dar_res res;

  /* H = 4, D_B = 32, D_A = 128, rho = 1: centres 5, 101, 37, 69 for n = 0, -1, +1, -2 */
  eu_dar_cfg cfg = dar_cfg(2, 7, 5, 16384);

  memset(&map, 0, sizeof(map));
  res = dar_run(&cfg, 5, 9, &map);
  CHECK(res.hit == 0 && res.multi == 0 && res.fold == 0, "dar without hits");

  dar_put(&map, &cfg, 38, 9, 0x7fffffffu);
  res = dar_run(&cfg, 5, 9, &map);
  CHECK(res.hit == 0, "dar counts a word without bit 31");

  dar_put(&map, &cfg, 38, 9, 0x80000000u);
  res = dar_run(&cfg, 5, 9, &map);
  CHECK(res.hit == 1 && res.multi == 0 && res.fold == 1, "dar hit with power 0");

  dar_put(&map, &cfg, 100, 9, 0x80000000u);
  res = dar_run(&cfg, 5, 9, &map);
  CHECK(res.hit && res.multi && res.fold == -1, "dar tie of +1 and -1 gives %d", res.fold);

  dar_put(&map, &cfg, 6, 9, 0x80000000u);
  res = dar_run(&cfg, 5, 9, &map);
  CHECK(res.hit && res.multi && res.fold == 0, "dar tie of 0 and -1 gives %d", res.fold);

  dar_put(&map, &cfg, 36, 9, 0x80000001u);
  res = dar_run(&cfg, 5, 9, &map);
  CHECK(res.hit && res.multi && res.fold == 1, "dar strict maximum at +1 gives %d", res.fold);

  dar_put(&map, &cfg, 70, 9, 0xfffffffeu);
  res = dar_run(&cfg, 5, 9, &map);
  CHECK(res.fold == -2 && eu_dar_word0(&res) == (0xeu << 10 | 3u << 14), "dar fold -H/2 in word 0");

  /* other range bins are not read */
  res = dar_run(&cfg, 5, 8, &map);
  CHECK(res.hit == 0, "dar reads the record's own range bin");

  /* H = 2, wrap at bin 0: k = 0 puts n = 0 at bins 127, 0, 1 */
  cfg = dar_cfg(1, 7, 5, 16384);
  memset(&map, 0, sizeof(map));
  dar_put(&map, &cfg, 127, 0, 0x80000010u);
  res = dar_run(&cfg, 0, 0, &map);
  CHECK(res.hit && !res.multi && res.fold == 0, "dar hit at bin D_A - 1 from centre 0");

  /* rho = 1 puts every hypothesis at bin 0, so a shared cell scores all of them */
  cfg = dar_cfg(3, 7, 5, 1);
  memset(&map, 0, sizeof(map));
  dar_put(&map, &cfg, 1, 4, 0x80000100u);
  res = dar_run(&cfg, 20, 4, &map);
  CHECK(res.hit && res.multi && res.fold == 0, "dar shared cell at rho = 1");

  /* H = 16, D_A = 512, D_B = 32, best at n = -8 */
  cfg = dar_cfg(4, 9, 5, 16384);
  memset(&map, 0, sizeof(map));
  for (int n = -8; n < 8; n++)
    dar_put(&map, &cfg, (unsigned)(10 + 32 * n + 512) % 512, 2, 0x80000000u | (unsigned)(n + 100));
  dar_put(&map, &cfg, (unsigned)(10 - 256 + 512 + 1) % 512, 2, 0x80001000u);
  res = dar_run(&cfg, 10, 2, &map);
  CHECK(res.hit && res.multi && res.fold == -8, "dar H = 16 best at -8 gives %d", res.fold);
  CHECK(eu_dar_word0(&res) == (0x8u << 10 | 3u << 14), "dar word 0 of n = -8");
}

/* Best by score, then smaller |n|, then negative n, written apart from the visiting order */
static void test_dar_random(void) {
  eu_rng_t rng;
  unsigned bad = 0;
  eu_rng_seed(&rng, 7);
  for (unsigned trial = 0; trial < 20000; trial++) {
    eu_dar_cfg cfg;
    cfg.folds      = 1 + eu_rng_below(&rng, 4);
    cfg.log2d      = 5 + eu_rng_below(&rng, 5);
    cfg.fft_log2   = 5 + eu_rng_below(&rng, 5);
    cfg.ratio      = 1 + eu_rng_below(&rng, EU_DAR_RATIO_MAX);
    cfg.pm_base    = (eu_rng_next(&rng) & EU_DAR_ADDR_MASK) & ~UINT64_C(15);
    cfg.row_stride = (uint32_t)eu_rng_next(&rng) & ~15u;
    unsigned k     = eu_rng_below(&rng, 1u << cfg.fft_log2);
    unsigned r     = eu_rng_below(&rng, 4096);
    int      h     = 1 << cfg.folds;

    dar_map_t map;
    memset(&map, 0, sizeof(map));
    for (int n = -h / 2; n < h / 2; n++) {
      unsigned a = dar_centre_ref(&cfg, k, n);
      for (int c = -1; c <= 1; c++) {
        unsigned bin = (a + (1u << cfg.log2d) + (unsigned)c) % (1u << cfg.log2d);
        if (eu_rng_below(&rng, 4) == 0)
          dar_put(&map, &cfg, bin, r, 0x80000000u | eu_rng_below(&rng, 8));
        else if (eu_rng_below(&rng, 4) == 0)
          dar_put(&map, &cfg, bin, r, eu_rng_below(&rng, 8));
      }
    }

    int      scored = 0, best = 0;
    uint32_t top = 0;
    for (int n = -h / 2; n < h / 2; n++) {
      unsigned a   = dar_centre_ref(&cfg, k, n);
      int      hit = 0;
      uint32_t score = 0;
      for (int c = -1; c <= 1; c++) {
        unsigned bin  = (a + (1u << cfg.log2d) + (unsigned)c) % (1u << cfg.log2d);
        uint64_t addr = cfg.pm_base + (uint64_t)bin * cfg.row_stride + 4u * r;
        uint32_t word = dar_read(&map, addr % (UINT64_C(1) << 40));
        if (word >> 31 && (!hit || (word & 0x7fffffffu) > score)) score = word & 0x7fffffffu;
        hit |= (int)(word >> 31);
      }
      if (!hit) continue;
      int better = !scored || score > top ||
                   (score == top && (abs(n) < abs(best) || (abs(n) == abs(best) && n < best)));
      if (better) {
        best = n;
        top  = score;
      }
      scored++;
    }

    eu_dar_res res = dar_run(&cfg, k, r, &map);

    /* the flat forms read the same cells and give the same bits */
    uint32_t words[EU_DAR_MAX_CELLS];
    for (unsigned c = 0; c < 3u * (unsigned)h; c++)
      words[c] = dar_read(&map, eu_dar_flat_cell(cfg.folds, cfg.log2d, cfg.fft_log2, cfg.ratio,
                                                 cfg.pm_base, cfg.row_stride, k, r, c));
    if ((eu_dar_flat_word0(cfg.folds, words) != eu_dar_word0(&res) ||
         eu_dar_flat_cell(cfg.folds, cfg.log2d, cfg.fft_log2, cfg.ratio, cfg.pm_base,
                          cfg.row_stride, k, r, 3u * (unsigned)h) != 0) &&
        bad++ == 0)
      CHECK(0, "dar trial %u: flat forms differ", trial);
    /* commands expand to the cells, split only where the bins wrap */
    eu_dar_cmd cmd[2 * EU_DAR_MAX_FOLDS];
    uint64_t   cells[EU_DAR_MAX_CELLS];
    unsigned   commands = eu_dar_cmds(&cfg, k, r, cmd), at = 0, split = 0, wraps = 0;
    unsigned   size = 1u << cfg.log2d;
    eu_dar_cells(&cfg, k, r, cells, NULL);
    for (int n = -h / 2; n < h / 2; n++) wraps += dar_centre_ref(&cfg, k, n) % (size - 1) == 0;
    for (unsigned c = 0; c < commands; c++) {
      unsigned first = 0;
      for (unsigned e = 0; e < cmd[c].cells; e++, at++) {
        if (at >= 3u * (unsigned)h) {
          split++;
          break;
        }
        int      n   = eu_dar_fold_at(cfg.folds, at / 3);
        unsigned bin = (dar_centre_ref(&cfg, k, n) + size + at % 3 - 1) % size;
        if (e == 0) first = bin;
        split += cells[at] != ((cmd[c].addr + (uint64_t)e * cfg.row_stride) & EU_DAR_ADDR_MASK) ||
                 bin != first + e || cmd[c].fold != n;
      }
      split += cmd[c].last != (c + 1 == commands);
    }
    if ((split || at != 3u * (unsigned)h || commands != (unsigned)h + wraps) && bad++ == 0)
      CHECK(0, "dar trial %u: commands do not match the cells", trial);
    if ((res.hit != (scored > 0) || res.multi != (scored > 1) || res.fold != best) && bad++ == 0)
      CHECK(0, "dar trial %u: folds %u log2d %u fft_log2 %u rho %u k %u gives %d %d %d, "
            "expected %d %d %d",
            trial, cfg.folds, cfg.log2d, cfg.fft_log2, cfg.ratio, k, res.fold, res.hit, res.multi,
            best, scored > 0, scored > 1);
  }
  CHECK(bad == 0, "dar differs from the reference in %u of 20000 records", bad);
}

static eu_desc_t dar_desc(void) {
  eu_desc_t d = cm_desc();
  d.cm_en          = 0;
  d.dar_en         = 1;
  d.dar_folds      = 2;
  d.dar_log2d      = 6;
  d.dar_ratio      = 20480;
  d.dar_pm_base    = 0x7700003000ull;
  d.dar_row_stride = 0x1000;
  return d;
}

static void test_dar_desc(void) {
  eu_desc_t d = dar_desc(), back;
  uint32_t  w[EU_DESC_WORDS_LARGE];

  eu_desc_encode(&d, w);
  CHECK(w[0] >> 27 == 1 && w[44] == (2u | 6u << 8 | 0x77u << 16) && w[45] == 20480 &&
            w[46] == 0x3000 && w[47] == 0x1000,
        "DAR words %08x %08x %08x %08x %08x", w[0], w[44], w[45], w[46], w[47]);
  eu_desc_decode_size(w, EU_DESC_SIZE_LARGE, &back);
  CHECK(back.dar_en == 1 && back.dar_folds == 2 && back.dar_log2d == 6 && back.dar_ratio == 20480 &&
            back.dar_pm_base == d.dar_pm_base && back.dar_row_stride == 0x1000 &&
            eu_desc_validate(&back) == 0,
        "DAR descriptor round trip, rule %u", eu_desc_validate(&back));

  /* without DAR_EN the words are neither decoded nor checked */
  w[0] &= ~EU_CTRL_DAR_EN;
  w[44] = 0xFFFFFFFFu;
  w[45] = 0;
  eu_desc_decode_size(w, EU_DESC_SIZE_LARGE, &back);
  CHECK(back.dar_en == 0 && back.dar_folds == 0 && back.dar_ratio == 0 && back.dar_pm_base == 0 &&
            eu_desc_validate(&back) == 0,
        "DAR words decoded or checked without DAR_EN");

  /* rules 23 to 28, one field at a time */
  static const struct {
    unsigned field;
    uint64_t value;
    unsigned rule;
  } bad[] = {{0, 128, 23},     {1, EU_PASS_DOPPLER, 24}, {1, 0, 1},          {1, EU_PASS_BOTH, 0},
             {2, 0, 25},       {2, 5, 25},               {2, 1, 0},          {2, 4, 0},
             {3, 0, 26},       {3, 1u << 20, 26},        {3, 0xFFFFFFFFu, 26}, {3, 1, 0},
             {3, 0xFFFFF, 0},  {4, 4, 27},               {4, 10, 27},        {4, 5, 0},
             {4, 9, 0},        {5, 0x7700003008ull, 28}, {5, 0x10, 0},       {6, 0x1004, 28},
             {6, 0, 0}};
  for (unsigned i = 0; i < sizeof(bad) / sizeof(bad[0]); i++) {
    eu_desc_t t = dar_desc();
    t.dcfar     = (eu_cfar_cfg_t){4, 1, 0, EU_MODE_CA, 0, 49152, 11};
    switch (bad[i].field) {
      case 0: t.desc_size = (unsigned)bad[i].value; break;
      case 1: t.pass = (unsigned)bad[i].value; break;
      case 2: t.dar_folds = (unsigned)bad[i].value; break;
      case 3: t.dar_ratio = (uint32_t)bad[i].value; break;
      case 4: t.dar_log2d = (unsigned)bad[i].value; break;
      case 5: t.dar_pm_base = bad[i].value; break;
      default: t.dar_row_stride = (uint32_t)bad[i].value; break;
    }
    /* a round trip through memory words, as the block reads it */
    eu_desc_encode(&t, w);
    eu_desc_decode_size(w, t.desc_size, &back);
    unsigned rule = eu_desc_validate(&back);
    CHECK(rule == bad[i].rule, "DAR field %u = 0x%llx: rule %u, expected %u", bad[i].field,
          (unsigned long long)bad[i].value, rule, bad[i].rule);
  }

  /* earlier rules first, and DAR_EN beside the other features */
  d = dar_desc();
  d.dar_folds     = 0;
  d.cm_en         = 1;
  d.cm_row_stride = 16;
  CHECK(eu_desc_validate(&d) == 22, "rule 22 ahead of rule 25: %u", eu_desc_validate(&d));
  d.cm_row_stride = 0x800;
  CHECK(eu_desc_validate(&d) == 25, "rule 25 with CM_EN: %u", eu_desc_validate(&d));
  d           = dar_desc();
  d.dar_ratio = 0;
  d.dar_log2d = 3;
  CHECK(eu_desc_validate(&d) == 26, "rule 26 ahead of rule 27: %u", eu_desc_validate(&d));
  d        = dar_desc();
  d.cm_en  = 1;
  d.ang_en = 1;
  d.snap_en = 1;
  d.chan   = 8;
  d.rows   = 1;
  d.a_log2 = 3;
  CHECK(eu_desc_validate(&d) == 0, "DAR_EN with SNAP_EN, ANG_EN and CM_EN: rule %u",
        eu_desc_validate(&d));
}

/* Accesses of a DAR job in model order */
typedef struct {
  unsigned count;
  uint64_t addr[4096];
  eu_acc_t tag[4096];
  uint32_t index[4096];
  unsigned len[4096];
} dar_trace_t;

static void dar_trace(void *arg, uint64_t addr, unsigned len, int write, eu_acc_t tag,
                      uint32_t index) {
  dar_trace_t *t = arg;
  (void)write;
  if (tag == EU_ACC_PM_RD || t->count >= 4096) return;
  t->addr[t->count]  = addr;
  t->tag[t->count]   = tag;
  t->index[t->count] = index;
  t->len[t->count++] = len;
}

static uint32_t dar_mem_read(void *ctx, uint64_t addr) { return eu_mem_rd32(ctx, addr); }

/* Job B against a random map of job A, with DAR_EN off and on */
static void test_dar_job(void) {
  for (unsigned ang = 0; ang < 2; ang++) {
    eu_mem_t *mem = eu_mem_new(EU_FILL_PATTERN);
    eu_rng_t  rng;
    eu_desc_t d = dar_desc();
    eu_grid_t g;
    eu_rng_seed(&rng, 61 + ang);
    d.snap_en     = 1;
    d.snap_base   = 0x0210000000ull;
    d.snap_stride = 0x40;
    d.dc_base     = 0x0300000000ull;
    d.dc_chan_stride  = 0x100000;
    d.dc_range_stride = 0x80;
    if (ang) {
      d.ang_en   = 1;
      d.rows     = 1;
      d.a_log2   = 3;
      d.tbl_base = 0x0400000000ull;
      eu_grid_init(&g, &d, 3);
      eu_grid_table(mem, &g, d.tbl_base);
    }

    eu_scene_t scene;
    eu_scene_init(&scene, 1000.0);
    for (unsigned n = 0; n < 10; n++)
      eu_scene_target(&scene, 102 + 4 * n, n < 2 ? (double)n : (double)((11 * n) % 32), 4e6);
    eu_gen_power_map(mem, &rng, &d, 100, 140, &scene, 0.0, 0, 4);
    for (unsigned c = 0; c < d.chan; c++)
      for (unsigned r = 100; r < 140; r++)
        for (unsigned k = 0; k < 32; k++)
          eu_mem_wr32(mem, d.dc_base + c * d.dc_chan_stride + r * d.dc_range_stride + 4 * k,
                      (uint32_t)eu_rng_next(&rng));

    /* A's map, a third of the cells flagged */
    for (unsigned k = 0; k < 64; k++)
      for (unsigned r = 100; r < 140; r++)
        eu_mem_wr32(mem, d.dar_pm_base + k * d.dar_row_stride + 4 * r,
                    (eu_rng_below(&rng, 3) == 0 ? 0x80000000u : 0) | eu_rng_below(&rng, 1000));

    eu_mem_t    *off = eu_mem_new(EU_FILL_PATTERN);
    eu_job_res_t res, res_off;
    uint32_t     w[EU_DESC_WORDS_LARGE];
    static dar_trace_t tr, tr_off;
    eu_mem_copy(off, mem);
    eu_desc_encode(&d, w);
    for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(mem, 0x1000 + 4 * i, w[i]);
    d.dar_en = 0;
    eu_desc_encode(&d, w);
    for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(off, 0x1000 + 4 * i, w[i]);
    d.dar_en = 1;

    memset(&tr, 0, sizeof(tr));
    memset(&tr_off, 0, sizeof(tr_off));
    eu_model_job_size(mem, 0x1000, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res, dar_trace, &tr);
    eu_model_job_size(off, 0x1000, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res_off, dar_trace, &tr_off);
    CHECK(res.rule == 0 && res.records >= 8 && res.records == res_off.records,
          "DAR job: rule %u, %u records, %u without DAR_EN", res.rule, res.records,
          res_off.records);

    /* the fetch adds one beat at 0xB0 */
    CHECK(tr.count > 12 && tr.tag[11] == EU_ACC_FETCH && tr.addr[11] == 0x10B0 &&
              tr.len[11] == 16 && tr.tag[12] != EU_ACC_FETCH && tr_off.tag[11] != EU_ACC_FETCH,
          "DAR fetch beat");

    /* per record: 12 DAR cells in issue order, then its gathers, snapshot and record */
    eu_dar_cfg cfg;
    unsigned   at = 12, bad_order = 0, bad_word = 0, folded = 0, angle_moved = 0, hits = 0;
    eu_desc_dar_cfg(&d, &cfg);
    while (at < tr.count && tr.tag[at] != EU_ACC_DAR) at++;
    for (uint32_t i = 0; i < res.records; i++) {
      uint64_t a   = d.rec_base + (uint64_t)(ang ? 32 : 16) * i;
      uint32_t w0  = eu_mem_rd32(mem, a);
      unsigned k   = EU_REC_DOPPLER(w0), r = EU_REC_RANGE(w0);
      uint64_t cells[EU_DAR_MAX_CELLS];
      unsigned count = eu_dar_cells(&cfg, k, r, cells, NULL);
      for (unsigned c = 0; c < count; c++, at++)
        bad_order += at >= tr.count || tr.tag[at] != EU_ACC_DAR || tr.index[at] != i ||
                     tr.addr[at] != cells[c] || tr.len[at] != 4;
      unsigned gathers = 0;
      for (; at < tr.count && (tr.tag[at] == EU_ACC_GATHER || tr.tag[at] == EU_ACC_SNAP); at++) {
        gathers += tr.tag[at] == EU_ACC_GATHER;
        bad_order += tr.index[at] != i;
      }
      bad_order += gathers != d.chan;
      bad_order += at >= tr.count || tr.tag[at] != EU_ACC_REC || tr.index[at] != i;
      at++;

      eu_dar_res fold;
      eu_dar_resolve(&cfg, k, r, dar_mem_read, mem, &fold);
      uint32_t w0_off = eu_mem_rd32(off, a);
      bad_word += w0 != (w0_off | eu_dar_word0(&fold)) || (w0_off & 0xFC00u) != 0;
      bad_word += EU_REC_DAR_FOLD(w0) != fold.fold;
      folded += fold.fold != 0;
      hits += fold.hit;
      for (unsigned n = 1; n < (ang ? 8u : 4u); n++)
        bad_word += eu_mem_rd32(mem, a + 4 * n) != eu_mem_rd32(off, a + 4 * n) &&
                    (n < 4 || fold.fold == 0);
      if (ang) {
        uint32_t table[16], x[4], words[4];
        eu_ang_res_t res_ang;
        uint64_t     sat = 0;
        eu_grid_words(&g, table);
        for (unsigned c = 0; c < 4; c++)
          x[c] = eu_mem_rd32(mem, d.dc_base + c * d.dc_chan_stride + r * d.dc_range_stride + 4 * k);
        eu_ang_record_fold(&d, table, x, k, fold.fold, &res_ang, &sat);
        eu_ang_words(&res_ang, words);
        for (unsigned n = 0; n < 4; n++) {
          bad_word += eu_mem_rd32(mem, a + 16 + 4 * n) != words[n];
          angle_moved += n == 0 && eu_mem_rd32(off, a + 16) != words[0];
        }
      }
    }
    CHECK(bad_order == 0 && at == tr.count, "DAR job order: %u bad, %u of %u accesses walked",
          bad_order, at, tr.count);
    CHECK(bad_word == 0 && folded > 0 && hits > 0, "DAR job records: %u wrong, %u folded, %u hit",
          bad_word, folded, hits);
    if (ang) CHECK(angle_moved > 0, "DAR job: no angle moved by a fold");

    /* nothing else in memory differs */
    eu_mem_t *fix = eu_mem_new(EU_FILL_PATTERN);
    eu_mem_copy(fix, off);
    for (uint32_t i = 0; i < res.records; i++)
      for (unsigned n = 0; n < (ang ? 8u : 4u); n++) {
        uint64_t a = d.rec_base + (uint64_t)(ang ? 32 : 16) * i + 4 * n;
        eu_mem_wr32(fix, a, eu_mem_rd32(mem, a));
      }
    for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++)
      eu_mem_wr32(fix, 0x1000 + 4 * i, eu_mem_rd32(mem, 0x1000 + 4 * i));
    uint64_t pages[4096];
    size_t   np = eu_mem_pages(mem, pages, 4096), diff = 0;
    for (size_t p = 0; p < np; p++)
      diff += memcmp(eu_mem_page(mem, pages[p]), eu_mem_page(fix, pages[p]), EU_MEM_PAGE_BYTES) !=
              0;
    CHECK(diff == 0 && eu_mem_page_count(fix) == np, "DAR job changes %zu other pages", diff);

    /* past the record limit no cell is read */
    uint32_t dar_reads = 0, high_index = 0;
    for (unsigned i = 0; i < tr.count; i++) dar_reads += tr.tag[i] == EU_ACC_DAR;
    d.rec_limit = 3;
    eu_desc_encode(&d, w);
    for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(mem, 0x1000 + 4 * i, w[i]);
    memset(&tr, 0, sizeof(tr));
    eu_model_job_size(mem, 0x1000, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res_off, dar_trace, &tr);
    unsigned limited = 0;
    for (unsigned i = 0; i < tr.count; i++) {
      limited += tr.tag[i] == EU_ACC_DAR;
      high_index |= tr.tag[i] == EU_ACC_DAR && tr.index[i] >= 3;
    }
    CHECK(dar_reads == 12 * res.records && limited == 36 && !high_index && res_off.overflow,
          "DAR reads %u for %u records, %u with a limit of 3", dar_reads, res.records, limited);

    /* DAR_EN in a 128-byte ring: rule 23, no data access */
    memset(&tr, 0, sizeof(tr));
    eu_model_job(mem, 0x1000, EU_PASS_BOTH, &res, dar_trace, &tr);
    CHECK(res.rule == (ang ? 14u : 23u) && tr.count == 6,
          "DAR_EN in a 128-byte ring: rule %u, %u accesses", res.rule, tr.count);
    eu_mem_free(fix);
    eu_mem_free(off);
    eu_mem_free(mem);
  }
}

/* Angle rotation by v = k_s + n·D (D_B = 128, F_c = 1024: v = 138 turns by 138/512) */
static void test_dar_angle(void) {
  uint64_t sat = 0;
  int32_t  c, s;
  uint32_t one = pack16(32767, 0), minus = pack16(-32768, 0);

  eu_twiddle(138, &c, &s);
  uint32_t y = eu_ang_input_v(one, minus, EU_TBL_POS(0, 0, 1, 1024), 138, 7, &sat);
  CHECK(y == pack16(eu_rhe(-32767ll * c, 14), eu_rhe(-32767ll * s, 14)),
        "rotation at v = 138: %08x", y);
  CHECK(eu_dar_velocity(7, 10, 1) == 138 && eu_dar_velocity(7, 118, -1) == -138, "v of k and n");

  /* v = -4352, F = 4095, L = 9: rhe(-17821440, 12) = -4351, 257 mod 512, the negated T[1] */
  eu_twiddle(1, &c, &s);
  y = eu_ang_input_v(one, minus, EU_TBL_POS(0, 0, 1, 4095), -4352, 9, &sat);
  CHECK(y == pack16(eu_rhe(32767ll * c, 14), eu_rhe(32767ll * s, 14)),
        "rotation at v = -4352: %08x", y);

  /* fold 0 is the release 1.2 rotation */
  eu_rng_t rng;
  unsigned bad = 0;
  eu_rng_seed(&rng, 9);
  for (unsigned n = 0; n < 5000; n++) {
    unsigned log2d = 5 + eu_rng_below(&rng, 5), k = eu_rng_below(&rng, 1u << log2d);
    uint32_t sample = (uint32_t)eu_rng_next(&rng), gain = (uint32_t)eu_rng_next(&rng);
    uint32_t pos = EU_TBL_POS(0, 0, 1, eu_rng_below(&rng, 4096));
    uint64_t s1 = 0, s2 = 0;
    bad += eu_ang_input(sample, gain, pos, k, log2d, &s1) !=
               eu_ang_input_v(sample, gain, pos, eu_dar_velocity(log2d, k, 0), log2d, &s2) ||
           s1 != s2;
  }
  CHECK(bad == 0, "fold 0 changes %u rotations", bad);
}

/* Jobs A and B of one scene, each written as a 256-byte descriptor and run by the model */
static void dar_pair_run(eu_mem_t *mem, const eu_desc_t *a, const eu_desc_t *b,
                         eu_job_res_t *res_a, eu_job_res_t *res_b) {
  uint32_t w[EU_DESC_WORDS_LARGE];
  eu_desc_encode(a, w);
  for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(mem, 0x1000 + 4 * i, w[i]);
  eu_desc_encode(b, w);
  for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(mem, 0x1100 + 4 * i, w[i]);
  eu_model_job_size(mem, 0x1000, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, res_a, NULL, NULL);
  eu_model_job_size(mem, 0x1100, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, res_b, NULL, NULL);
}

/* The strongest record of B within one bin of a target, or -1 */
static long dar_target_record(const eu_mem_t *mem, const eu_desc_t *b, uint32_t records,
                              const eu_dar_scene_t *scene, const eu_dar_target_t *t) {
  unsigned size = 1u << b->log2d, bin = eu_dar_target_bin(scene, t, EU_DAR_JOB_B);
  unsigned bytes = b->ang_en ? 32 : 16;
  long     best  = -1;
  uint32_t top   = 0;
  for (uint32_t i = 0; i < records; i++) {
    uint32_t w0 = eu_mem_rd32(mem, b->rec_base + (uint64_t)bytes * i);
    unsigned k  = EU_REC_DOPPLER(w0);
    unsigned dk = (k + size - bin) % size;
    if (EU_REC_RANGE(w0) != t->r || (dk > 1 && dk < size - 1)) continue;
    uint32_t power = eu_mem_rd32(mem, b->rec_base + (uint64_t)bytes * i + 4);
    if (best < 0 || power > top) {
      best = (long)i;
      top  = power;
    }
  }
  return best;
}

static void test_dar_scene(void) {
  eu_dar_scene_t scene;

  /* ratio, folds and bins of the generator */
  CHECK(eu_dar_ratio(7, 1.125, 7, 1.0) == 18432 && eu_dar_ratio(9, 1.0, 7, 1.0) == 65536 &&
            eu_dar_ratio(8, 9.0, 6, 8.0) == 73728,
        "DAR_RATIO of the generator");
  eu_dar_scene_init(&scene, 6, 5, 36864, 500.0);
  eu_dar_scene_target(&scene, 10, 63.7, 20.0, 0, 0);
  eu_dar_scene_target(&scene, 10, -80.2, 20.0, 0, 0);
  CHECK(eu_dar_target_bin(&scene, &scene.target[0], EU_DAR_JOB_B) == 0 &&
            eu_dar_true_fold(&scene, &scene.target[0], 0) == 2 &&
            eu_dar_true_fold(&scene, &scene.target[0], 31) == 2 &&
            eu_dar_target_bin(&scene, &scene.target[0], EU_DAR_JOB_A) == 15 &&
            eu_dar_target_bin(&scene, &scene.target[1], EU_DAR_JOB_B) == 16 &&
            eu_dar_true_fold(&scene, &scene.target[1], 16) == -2,
        "DAR scene bins and folds");

  eu_rng_t rng;
  eu_rng_seed(&rng, 71);
  int lo = 0, hi = 0, outside = 0;
  eu_dar_scene_init(&scene, 7, 7, 18432, 500.0);
  for (unsigned n = 0; n < 20; n++) {
    scene.targets = 0;
    eu_dar_scene_random(&scene, &rng, 0, 1024, 16, 64, 3, 20.0, 0, 0);
    for (unsigned i = 0; i < scene.targets; i++) {
      const eu_dar_target_t *t = &scene.target[i];
      int fold = eu_dar_true_fold(&scene, t, eu_dar_target_bin(&scene, t, EU_DAR_JOB_B));
      lo |= fold == -4;
      hi |= fold == 3;
      outside += fold < -4 || fold > 3 || t->r % 16 != 0 || (i > 0 && t->r == scene.target[0].r);
    }
  }
  CHECK(lo && hi && !outside && scene.targets == 64, "random DAR scene: %d targets outside",
        outside);

  /* two jobs of one scene: D_A = 64, D_B = 32, T_A/T_B = 9/8 puts hypotheses 8 bins apart */
  for (unsigned ang = 0; ang < 2; ang++) {
    eu_mem_t    *mem = eu_mem_new(EU_FILL_PATTERN);
    eu_desc_t    a, b;
    eu_grid_t    g;
    eu_job_res_t res_a, res_b;
    static const double u[4] = {-141.0, 45.3, 102.0, -7.6};
    eu_dar_scene_init(&scene, 6, 5, eu_dar_ratio(6, 9.0, 5, 8.0), 400.0);
    for (unsigned n = 0; n < 4; n++)
      eu_dar_scene_target(&scene, 110 + 12 * n, u[n], 22.0, ang ? 20.0 + 9 * n : 0, 0);
    eu_dar_descs(mem, &scene, ang ? 48 : 4, 100, 48, 3, 0x1000000000ull, &a, &b);
    CHECK(b.dar_en && b.dar_pm_base == a.pm_base && b.dar_log2d == 6 && b.dar_ratio == 36864 &&
              eu_desc_validate(&a) == 0 && eu_desc_validate(&b) == 0,
          "DAR descriptors: rules %u and %u", eu_desc_validate(&a), eu_desc_validate(&b));
    if (ang) {
      b.ang_en = 1;
      b.rows   = 1;
      b.a_log2 = 6;
      b.e_log2 = 0;
      b.az_scale = 0x3F;
      eu_grid_init(&g, &b, 12);
      eu_grid_table(mem, &g, b.tbl_base);
    }
    eu_gen_dar_cube(mem, &rng, &a, &scene, EU_DAR_JOB_A, ang ? &g : NULL, 100, 148);
    eu_gen_dar_cube(mem, &rng, &b, &scene, EU_DAR_JOB_B, ang ? &g : NULL, 100, 148);
    dar_pair_run(mem, &a, &b, &res_a, &res_b);
    CHECK(res_a.rule == 0 && res_b.rule == 0 && res_b.records >= 4 && res_b.records < 12,
          "DAR pair: rules %u %u, %u records of B", res_a.rule, res_b.rule, res_b.records);

    unsigned right = 0, az_right = 0, az_unfolded = 0;
    for (unsigned n = 0; n < 4; n++) {
      const eu_dar_target_t *t = &scene.target[n];
      long i = dar_target_record(mem, &b, res_b.records, &scene, t);
      if (i < 0) continue;
      uint64_t at = b.rec_base + (uint64_t)(ang ? 32 : 16) * (uint64_t)i;
      uint32_t w0 = eu_mem_rd32(mem, at);
      unsigned k  = EU_REC_DOPPLER(w0);
      right += (w0 & EU_REC_DAR_HIT) && EU_REC_DAR_FOLD(w0) == eu_dar_true_fold(&scene, t, k);
      if (ang) {
        /* the fold moves the peak back to the true azimuth */
        uint32_t     table[96], x[48];
        eu_ang_res_t fold0;
        uint64_t     sat = 0;
        eu_grid_words(&g, table);
        for (unsigned c = 0; c < 48; c++)
          x[c] = eu_mem_rd32(mem, b.dc_base + c * b.dc_chan_stride + t->r * b.dc_range_stride +
                                      4 * k);
        eu_ang_record_fold(&b, table, x, k, 0, &fold0, &sat);
        az_right += EU_REC_AZ_BIN(eu_mem_rd32(mem, at + 16)) == (unsigned)lround(t->az);
        az_unfolded += fold0.az_bin == (unsigned)lround(t->az);
      }
    }
    CHECK(right == 4, "DAR pair%s: %u of 4 targets given their true fold",
          ang ? " with angles" : "", right);
    if (ang)
      CHECK(az_right == 4 && az_unfolded < 4,
            "DAR angles: %u of 4 at the true azimuth, %u without the fold", az_right, az_unfolded);
    eu_mem_free(mem);
  }
}

/* ===========================================================================
 * Block-floating-point Doppler cube
 * =========================================================================== */

static int32_t bfp_i(uint32_t s) { return (int16_t)(s & 0xFFFFu); }
static int32_t bfp_q(uint32_t s) { return (int16_t)(s >> 16); }

/* Smallest e with every value in [-64·2^e, 64·2^e), from the values alone */
static unsigned bfp_expo_of(const int32_t *v) {
  for (unsigned e = 0; e < 9; e++) {
    int fits = 1;
    for (unsigned n = 0; n < 4; n++) fits &= v[n] >= -(64 << e) && v[n] < (64 << e);
    if (fits) return e;
  }
  return 9;
}

/* Exponent and error bounds of one block; returns the number of broken rules */
static unsigned bfp_block_faults(uint32_t even, uint32_t odd) {
  uint32_t word    = eu_bfp_encode(even, odd);
  int32_t  v[4]    = {bfp_i(even), bfp_q(even), bfp_i(odd), bfp_q(odd)};
  uint32_t back[2] = {eu_bfp_decode(word, 0), eu_bfp_decode(word, 1)};
  int32_t  w[4]    = {bfp_i(back[0]), bfp_q(back[0]), bfp_i(back[1]), bfp_q(back[1])};
  unsigned e = word & 15u, faults = e != bfp_expo_of(v);
  for (unsigned n = 0; n < 4; n++) {
    int32_t err  = w[n] - v[n];
    int32_t half = e ? 1 << (e - 1) : 0;
    int     sat  = v[n] >= (63 << e) + half;
    faults += sat ? (w[n] != (63 << e)) : (abs(err) > half);
    faults += (w[n] & ((1 << e) - 1)) != 0;
  }
  return faults;
}

static void test_bfp_word(void) {
#define S16(i, q) ((uint32_t)(uint16_t)(i) | ((uint32_t)(uint16_t)(q) << 16))
  static const struct {
    uint32_t even, odd, word;
    unsigned clipped;
  } known[] = {
      {S16(0, 0), S16(0, 0), 0x00000000u, 0},           /* all zero */
      {S16(63, -64), S16(1, -1), 0xFE0603F0u, 0},       /* e = 0 at its limits */
      {S16(64, 0), S16(0, 0), 0x00000201u, 0},          /* 64 needs e = 1 */
      {S16(-65, 0), S16(0, 0), 0x00000601u, 0},         /* -32.5 rounds to even, -32 */
      {S16(64, 3), S16(5, -1), 0x00081201u, 0},         /* 1.5 up to 2, 2.5 and -0.5 down */
      {S16(127, 0), S16(1, 0), 0x000003F1u, 1},         /* 63.5 reaches 64, saturates to 63 */
      {S16(32767, -32768), S16(0, 0), 0x000203F9u, 1},  /* full scale, e = 9 */
      {S16(0, 253), S16(254, 255), 0x7EFDF802u, 0xC},   /* 63.25 stays, the odd bin clips */
      {S16(-256, 0), S16(253, 0), 0x00FC0402u, 0}       /* -256 fits e = 2 as -64 */
  };
  for (unsigned i = 0; i < sizeof(known) / sizeof(known[0]); i++) {
    unsigned clipped;
    uint32_t word = eu_bfp_encode_clipped(known[i].even, known[i].odd, &clipped);
    CHECK(word == known[i].word && clipped == known[i].clipped,
          "BFP encode %08x %08x gives %08x with clip mask %x, expected %08x and %x", known[i].even,
          known[i].odd, word, clipped, known[i].word, known[i].clipped);
  }
  CHECK(eu_bfp_decode(0x000203F9u, 0) == S16(32256, -32768) && eu_bfp_decode(0x000003F1u, 0) == S16(126, 0),
        "BFP decode of the full-scale and saturated words");

  /* every single value alone in a block, at every position */
  unsigned faults = 0;
  for (int32_t v = -32768; v <= 32767; v++) {
    faults += bfp_block_faults(S16(v, 0), 0) + bfp_block_faults(0, S16(0, v));
    faults += bfp_block_faults(S16(0, v), S16(v, 0));
  }
  CHECK(faults == 0, "BFP sweep of single values: %u broken rules", faults);

  /* random blocks at every exponent */
  eu_rng_t rng;
  eu_rng_seed(&rng, 1400);
  faults = 0;
  for (unsigned n = 0; n < 200000; n++) {
    unsigned e   = n % 10;
    int32_t  lim = 64 << e;
    int32_t  v[4];
    for (unsigned m = 0; m < 4; m++) {
      v[m] = (int32_t)eu_rng_below(&rng, 2u * (unsigned)lim) - lim;
      if (v[m] > 32767) v[m] = 32767;
    }
    faults += bfp_block_faults(S16(v[0], v[1]), S16(v[2], v[3]));
  }
  CHECK(faults == 0, "BFP random blocks: %u broken rules", faults);

  /* codes 10 to 15 decode as 9 */
  unsigned wrong = 0;
  for (unsigned n = 0; n < 20000; n++) {
    uint32_t word = (uint32_t)eu_rng_next(&rng) & ~15u;
    for (unsigned code = 10; code < 16; code++)
      for (unsigned odd = 0; odd < 2; odd++)
        wrong += eu_bfp_decode(word | code, odd) != eu_bfp_decode(word | 9u, odd);
    wrong += eu_bfp_decode(word | 9u, 2) != eu_bfp_decode(word | 9u, 0);
  }
  CHECK(wrong == 0, "BFP exponent codes 10 to 15: %u decodes differ from code 9", wrong);
#undef S16
}

typedef struct {
  uint64_t dc_addr[4096];
  unsigned dc;
  unsigned dc_wrong_len;
  uint64_t gather_addr[4096];
  unsigned gather;
} bfp_trace_t;

static void bfp_trace(void *arg, uint64_t addr, unsigned len, int write, eu_acc_t tag,
                      uint32_t index) {
  bfp_trace_t *t = arg;
  (void)index;
  if (tag == EU_ACC_DC && write) {
    if (t->dc < 4096) t->dc_addr[t->dc] = addr;
    t->dc++;
    t->dc_wrong_len += len != 4;
  }
  if (tag == EU_ACC_GATHER && !write) {
    if (t->gather < 4096) t->gather_addr[t->gather] = addr;
    t->gather++;
  }
}

static eu_desc_t bfp_desc(unsigned bfp) {
  eu_desc_t d = ang_desc(5, 8, 2, 3, 1);
  d.pass              = EU_PASS_BOTH;
  d.dc_bfp            = bfp;
  d.snap_en           = 1;
  d.peak_en           = 1;
  d.combine           = EU_COMBINE_RANGE;
  d.stage_scale       = 0x03;
  d.range_start       = 200;
  d.range_count       = 20;
  d.rep_start         = 200;
  d.rep_count         = 20;
  d.rec_limit         = 4096;
  d.dcfar.p           = 4;
  d.dcfar.g           = 1;
  d.dcfar.m           = 1;
  d.dcfar.e           = 26;
  d.rcfar             = d.dcfar;
  d.rcfar.m           = 3;
  d.cube_base         = 0x400000;
  d.cube_chirp_stride = 0x1000;
  d.cube_chan_stride  = 0x20000;
  d.dc_range_stride   = bfp ? 0x40 : 0x80;
  d.pm_base           = 0x600000;
  d.pm_row_stride     = 0x1000;
  d.rec_base          = 0x700000;
  d.snap_base         = 0x710000;
  d.snap_stride       = 0x40;
  d.win_base          = 0x720000;
  d.tbl_base          = 0x730000;
  return d;
}

static void bfp_write_desc(eu_mem_t *mem, uint64_t at, const eu_desc_t *d) {
  uint32_t w[EU_DESC_WORDS_LARGE];
  eu_desc_encode(d, w);
  for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(mem, at + 4 * i, w[i]);
}

/* Records, snapshots and angle words that follow from a Doppler cube in memory */
static unsigned bfp_record_faults(const eu_mem_t *mem, const eu_desc_t *d, unsigned records,
                                  const uint32_t *table) {
  unsigned faults = 0;
  for (unsigned i = 0; i < records; i++) {
    uint64_t     at = d->rec_base + 32ull * i;
    uint32_t     w0 = eu_mem_rd32(mem, at), x[256], words[4];
    unsigned     r = EU_REC_RANGE(w0), k = EU_REC_DOPPLER(w0);
    eu_ang_res_t ang;
    uint64_t     sat = 0;
    for (unsigned c = 0; c < d->chan; c++) {
      x[c] = eu_dc_sample(mem, d, c, r, k);
      faults += eu_mem_rd32(mem, d->snap_base + (uint64_t)i * d->snap_stride + 4 * c) != x[c];
    }
    eu_ang_record(d, table, x, k, &ang, &sat);
    eu_ang_words(&ang, words);
    for (unsigned n = 0; n < 4; n++) faults += eu_mem_rd32(mem, at + 16 + 4 * n) != words[n];
  }
  return faults;
}

/* Both passes with and without DC_BFP on the same cube */
static void test_bfp_job(void) {
  eu_mem_t *init = eu_mem_new(EU_FILL_PATTERN);
  eu_rng_t  rng;
  eu_desc_t plain = bfp_desc(0), bfp = bfp_desc(1);
  eu_rng_seed(&rng, 1401);
  CHECK(eu_desc_validate(&bfp) == 0, "DC_BFP descriptor fails rule %u", eu_desc_validate(&bfp));

  eu_grid_t g;
  uint32_t  table[16];
  eu_grid_init(&g, &plain, 2);
  eu_grid_errors(&g, &rng, 0.3, 1.0);
  eu_grid_table(init, &g, plain.tbl_base);
  eu_grid_words(&g, table);
  eu_gen_window(init, plain.win_base, 32, EU_WIN_HANN);
  eu_ang_target_t t[5] = {{203, 4.0, 2, 1, 600, 0.3},   {207, -9.0, 6, 0, 5000, 1.1},
                          {211, 13.0, 1, 1, 80, 2.0},   {215, -2.0, 5, 0, 20000, 0.7},
                          {218, 7.0, 3, 0, 300, 2.5}};
  eu_gen_ang_cube(init, &rng, &plain, &g, 200, 220, t, 5, 12.0);

  eu_mem_t   *mem[2];
  eu_job_res_t res[2];
  static bfp_trace_t tr[2];
  for (unsigned b = 0; b < 2; b++) {
    mem[b] = eu_mem_new(EU_FILL_PATTERN);
    eu_mem_copy(mem[b], init);
    bfp_write_desc(mem[b], 0x2000, b ? &bfp : &plain);
    memset(&tr[b], 0, sizeof(tr[b]));
    eu_model_job_size(mem[b], 0x2000, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res[b], bfp_trace, &tr[b]);
  }
  CHECK(res[0].rule == 0 && res[1].rule == 0 && res[0].records >= 5 &&
            res[0].records == res[1].records && res[0].fft_sat == res[1].fft_sat &&
            res[0].nci_sat == res[1].nci_sat,
        "DC_BFP job: rules %u %u, records %u %u", res[0].rule, res[1].rule, res[0].records,
        res[1].records);

  /* power map and record words 0 to 3 do not depend on DC_BFP */
  unsigned differ = 0;
  for (unsigned k = 0; k < 32; k++)
    for (unsigned r = 200; r < 220; r++) {
      uint64_t a = plain.pm_base + k * plain.pm_row_stride + 4 * r;
      differ += eu_mem_rd32(mem[0], a) != eu_mem_rd32(mem[1], a);
    }
  for (unsigned i = 0; i < res[0].records; i++)
    for (unsigned n = 0; n < 4; n++) {
      uint64_t a = plain.rec_base + 32ull * i + 4 * n;
      differ += eu_mem_rd32(mem[0], a) != eu_mem_rd32(mem[1], a);
    }
  CHECK(differ == 0, "DC_BFP changes %u power-map or record words", differ);

  /* compressed lines are the encoded pairs of the plain ones, written block by block */
  unsigned wrong = 0, order = 0, n = 0;
  for (unsigned r = 200; r < 220; r++)
    for (unsigned c = 0; c < 8; c++)
      for (unsigned j = 0; j < 16; j++, n++) {
        uint32_t even = eu_dc_sample(mem[0], &plain, c, r, 2 * j);
        uint32_t odd  = eu_dc_sample(mem[0], &plain, c, r, 2 * j + 1);
        uint64_t a    = eu_dc_addr(&bfp, c, r, 2 * j);
        wrong += eu_mem_rd32(mem[1], a) != eu_bfp_encode(even, odd);
        wrong += a != eu_dc_addr(&bfp, c, r, 2 * j + 1) || a != bfp.dc_base + c * bfp.dc_chan_stride +
                                                                   r * 0x40ull + 4 * j;
        order += n >= 4096 || tr[1].dc_addr[n] != a;
      }
  CHECK(wrong == 0 && order == 0 && tr[1].dc == 20 * 8 * 16 && tr[1].dc_wrong_len == 0 &&
            tr[0].dc == 20 * 8 * 32,
        "DC_BFP cube: %u wrong words, %u out of order, %u and %u writes", wrong, order, tr[1].dc,
        tr[0].dc);

  /* the packed lines leave the next line's words and the bytes past the cube alone */
  uint64_t end = eu_dc_addr(&bfp, 7, 219, 31) + 4;
  CHECK(eu_mem_rd32(mem[1], end) == eu_mem_rd32(init, end) && eu_dc_line_bytes(&bfp) == 64 &&
            eu_dc_line_bytes(&plain) == 128,
        "DC_BFP line bytes %llu, word past the cube %08x",
        (unsigned long long)eu_dc_line_bytes(&bfp), eu_mem_rd32(mem[1], end));

  /* gathers read the block word of each record's bin, and decode it */
  unsigned gathers = 0;
  for (unsigned i = 0, at = 0; i < res[1].records; i++) {
    uint32_t w0 = eu_mem_rd32(mem[1], bfp.rec_base + 32ull * i);
    for (unsigned c = 0; c < 8; c++, at++)
      gathers += at < 4096 && tr[1].gather_addr[at] == eu_dc_addr(&bfp, c, EU_REC_RANGE(w0),
                                                                  EU_REC_DOPPLER(w0));
  }
  unsigned odd = 0;
  for (unsigned i = 0; i < res[1].records; i++)
    odd += EU_REC_DOPPLER(eu_mem_rd32(mem[1], bfp.rec_base + 32ull * i)) & 1u;
  CHECK(gathers == 8 * res[1].records && tr[1].gather == gathers && odd > 0 && odd < res[1].records,
        "DC_BFP gathers: %u of %u at the block word, %u records at odd bins", gathers,
        8 * res[1].records, odd);
  unsigned faults = bfp_record_faults(mem[1], &bfp, res[1].records, table) +
                    bfp_record_faults(mem[0], &plain, res[0].records, table);
  CHECK(faults == 0, "DC_BFP snapshots and angle words: %u differ from the decoded cube", faults);

  /* the decoded snapshots stay close to the plain ones */
  double sig = 0, err = 0;
  for (unsigned i = 0; i < res[0].records; i++)
    for (unsigned c = 0; c < 8; c++) {
      uint64_t a = plain.snap_base + i * plain.snap_stride + 4 * c;
      uint32_t x = eu_mem_rd32(mem[0], a), y = eu_mem_rd32(mem[1], a);
      double   di = bfp_i(y) - bfp_i(x), dq = bfp_q(y) - bfp_q(x);
      sig += (double)bfp_i(x) * bfp_i(x) + (double)bfp_q(x) * bfp_q(x);
      err += di * di + dq * dq;
    }
  CHECK(err > 0 && 10.0 * log10(sig / err) > 30.0, "DC_BFP snapshot error %.1f dB below the signal",
        err > 0 ? 10.0 * log10(sig / err) : 0.0);

  for (unsigned b = 0; b < 2; b++) eu_mem_free(mem[b]);
  eu_mem_free(init);
}

/* Range-only jobs whose DC_BFP differs from that of the cube's writer */
static void test_bfp_mismatch(void) {
  for (unsigned writer = 0; writer < 2; writer++) {
    eu_mem_t *mem = eu_mem_new(EU_FILL_PATTERN);
    eu_rng_t  rng;
    eu_desc_t w = bfp_desc(writer), d = bfp_desc(!writer);
    eu_rng_seed(&rng, 1402 + writer);
    w.pass            = EU_PASS_DOPPLER;
    w.ang_en          = 0;
    w.snap_en         = 0;
    d.pass            = EU_PASS_RANGE;
    d.dc_range_stride = w.dc_range_stride;

    eu_grid_t g;
    uint32_t  table[16];
    eu_grid_init(&g, &w, 2);
    eu_grid_table(mem, &g, w.tbl_base);
    eu_grid_words(&g, table);
    eu_gen_window(mem, w.win_base, 32, EU_WIN_RECT);
    eu_ang_target_t t[4] = {{204, 5.0, 2, 1, 900, 0.3},  {208, 20.0, 6, 0, 900, 1.1},
                            {212, 17.0, 1, 1, 900, 2.0}, {216, 30.0, 5, 0, 900, 0.7}};
    eu_gen_ang_cube(mem, &rng, &w, &g, 200, 220, t, 4, 12.0);
    bfp_write_desc(mem, 0x2000, &w);
    bfp_write_desc(mem, 0x3000, &d);

    eu_job_res_t res_w, res;
    static bfp_trace_t tr;
    memset(&tr, 0, sizeof(tr));
    eu_model_job_size(mem, 0x2000, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res_w, NULL, NULL);
    eu_model_job_size(mem, 0x3000, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res, bfp_trace, &tr);

    /* the reader follows its own DC_BFP, whatever wrote the cube */
    unsigned high = 0, faults = bfp_record_faults(mem, &d, res.records, table), at = 0, wrong = 0;
    for (unsigned i = 0; i < res.records; i++) {
      uint32_t w0 = eu_mem_rd32(mem, d.rec_base + 32ull * i);
      unsigned r = EU_REC_RANGE(w0), k = EU_REC_DOPPLER(w0);
      high += k >= 16;
      for (unsigned c = 0; c < 8; c++, at++) {
        uint64_t a = d.dc_base + c * d.dc_chan_stride + (uint64_t)r * d.dc_range_stride +
                     (d.dc_bfp ? 4ull * (k >> 1) : 4ull * k);
        wrong += at >= 4096 || tr.gather_addr[at] != a;
      }
    }
    CHECK(res_w.rule == 0 && res.rule == 0 && res.records >= 4 && (writer == 0 || high > 0) &&
              faults == 0 && wrong == 0 && tr.gather == 8 * res.records,
          "DC_BFP %u reading a cube written with %u: %u records (%u at k >= D/2), %u wrong words, "
          "%u gathers at the wrong address",
          d.dc_bfp, writer, res.records, high, faults, wrong);
    eu_mem_free(mem);
  }
}

/* Compressed cubes written by the generator for range-only jobs */
static void test_bfp_gen(void) {
  eu_mem_t *mem = eu_mem_new(EU_FILL_PATTERN);
  eu_rng_t  rng;
  eu_desc_t d = ang_desc(5, 12, 1, 4, 0);
  eu_rng_seed(&rng, 1404);
  d.dc_bfp          = 1;
  d.dc_range_stride = 64;

  /* a line, then one sample at a time into a block */
  uint32_t line[32];
  unsigned wrong = 0;
  for (unsigned k = 0; k < 32; k++) line[k] = (uint32_t)eu_rng_next(&rng);
  eu_gen_dc_line(mem, &d, 3, 7, line);
  for (unsigned j = 0; j < 16; j++)
    wrong += eu_mem_rd32(mem, eu_dc_addr(&d, 3, 7, 2 * j)) != eu_bfp_encode(line[2 * j], line[2 * j + 1]);
  memset(line, 0, sizeof(line));
  eu_gen_dc_line(mem, &d, 3, 8, line);
  eu_gen_dc_sample(mem, &d, 3, 8, 5, 0x00400040u);
  eu_gen_dc_sample(mem, &d, 3, 8, 4, 0x0003FFFDu);
  wrong += eu_dc_sample(mem, &d, 3, 8, 5) != 0x00400040u || eu_dc_sample(mem, &d, 3, 8, 4) != 0x0004FFFCu;
  eu_gen_dc_sample(mem, &d, 3, 8, 4, 0x00000005u);
  wrong += eu_dc_sample(mem, &d, 3, 8, 4) != 0x00000004u || eu_dc_sample(mem, &d, 3, 8, 5) != 0x00400040u;
  CHECK(wrong == 0, "DC_BFP generator: %u wrong words", wrong);

  /* an angle scene in a compressed cube gives every record its own cell's bins */
  d.snap_en       = 1;
  d.range_start   = 10;
  d.range_count   = 40;
  d.rep_start     = 10;
  d.rep_count     = 40;
  d.rec_limit     = 1000;
  d.combine       = EU_COMBINE_RANGE;
  d.rcfar.p       = 4;
  d.rcfar.g       = 1;
  d.rcfar.mode    = EU_MODE_CA;
  d.rcfar.m       = 3;
  d.rcfar.e       = 26;
  d.pm_base       = 0x200000;
  d.pm_row_stride = 0x1000;
  d.rec_base      = 0x300000;
  d.snap_base     = 0x310000;
  d.snap_stride   = 0x400;
  d.tbl_base      = 0x320010;
  eu_scene_t scene;
  eu_scene_init(&scene, 1000.0);
  for (unsigned n = 0; n < 12; n++)
    eu_scene_target(&scene, 12 + 3 * n, n < 2 ? 15.0 + n : (double)((7 * n) % 32), 4e6);
  eu_gen_power_map(mem, &rng, &d, 10, 50, &scene, 0.0, 0, 4);
  eu_grid_t g;
  uint32_t  table[24];
  eu_grid_init(&g, &d, 2);
  eu_grid_table(mem, &g, d.tbl_base);
  eu_grid_words(&g, table);
  eu_gen_dc_noise(mem, &rng, &d, 10, 50, 30.0);
  for (unsigned n = 0; n < 12; n++) {
    unsigned        r = 12 + 3 * n, k = (unsigned)scene.target[n].k;
    eu_ang_target_t t = {r, (double)k, (double)((r + k) % 16), 0, 2000 + 100.0 * k, 0};
    eu_gen_ang_cell(mem, &rng, &d, &g, r, k, &t, 1, 30.0);
  }
  bfp_write_desc(mem, 0x1000, &d);
  eu_job_res_t res;
  eu_model_job_size(mem, 0x1000, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res, NULL, NULL);
  unsigned cells = 0, hits = 0, faults = 0;
  for (unsigned i = 0; i < res.records; i++) {
    uint32_t w0 = eu_mem_rd32(mem, d.rec_base + 32ull * i);
    uint32_t w4 = eu_mem_rd32(mem, d.rec_base + 32ull * i + 16);
    unsigned r = EU_REC_RANGE(w0), k = EU_REC_DOPPLER(w0);
    if (r < 12 || (r - 12) % 3 != 0 || (r - 12) / 3 >= 12 || k != (unsigned)scene.target[(r - 12) / 3].k)
      continue;
    cells++;
    hits += EU_REC_AZ_BIN(w4) == (r + k) % 16;
  }
  /* the first two targets lie in each other's reference cells and are not detected */
  faults = bfp_record_faults(mem, &d, res.records, table);
  CHECK(res.rule == 0 && cells == 10 && hits == 10 && faults == 0,
        "DC_BFP range-only angle job: %u records, %u of 10 targets, %u at their bins, %u wrong words",
        res.records, cells, hits, faults);
  eu_mem_free(mem);
}

static void test_bfp_desc(void) {
  eu_desc_t d = bfp_desc(1), back;
  uint32_t  w[EU_DESC_WORDS_LARGE];
  eu_desc_encode(&d, w);
  eu_desc_decode_size(w, EU_DESC_SIZE_LARGE, &back);
  CHECK((w[0] & EU_CTRL_DC_BFP) && back.dc_bfp == 1 && memcmp(&d, &back, sizeof(d)) == 0,
        "DC_BFP descriptor encode and decode differ");

  /* accepted in a 128-byte ring, with no other word */
  d.desc_size = EU_DESC_SIZE_SMALL;
  d.ang_en    = 0;
  eu_desc_encode(&d, w);
  eu_desc_decode(w, &back);
  CHECK(back.dc_bfp == 1 && eu_desc_validate(&back) == 0, "DC_BFP in a 128-byte ring: rule %u",
        eu_desc_validate(&back));
}

int main(int argc, char **argv) {
  (void)argc;
  (void)argv;
  test_arith();
  test_fft();
  test_cfar();
  test_cm_update();
  test_cm_decide();
  test_cm_desc();
  test_cm_job();
  test_cm_steady();
  test_cm_frames();
  test_cm_frame_cube();
  test_ang_desc();
  test_ang_targets();
  test_ang_input();
  test_ang_scatter();
  test_ang_corner();
  test_ang_job();
  test_ang_cube();
  test_dar_arith();
  test_dar_cells();
  test_dar_resolve();
  test_dar_random();
  test_dar_desc();
  test_dar_job();
  test_dar_angle();
  test_dar_scene();
  test_bfp_word();
  test_bfp_desc();
  test_bfp_job();
  test_bfp_mismatch();
  test_bfp_gen();
  test_cases();
  test_cm_stall_ports();
  printf("model self-test: %d checks, %d failures\n", checks, failures);
  printf(failures ? "TEST FAILED\n" : "TEST PASSED\n");
  return failures ? 1 : 0;
}
