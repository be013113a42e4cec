/* =============================================================================
 * eu_selftest.c : reference model self-test
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eu_case.h"
#include "eu_gen.h"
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
      uint64_t desc = base + EU_DESC_BYTES * (n % size);
      eu_model_ring(dut, base, size, n, 1);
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
                 strcmp(name, "random") == 0 || strcmp(name, "overflow_tile") == 0;
    if (strncmp(name, "perf_", 5) == 0) continue;
    CHECK(eu_case_build(name, 1) == 0, "case %s does not build", name);
    printf("--- case %s: %u descriptors, budget %lld cycles\n", name, eu_case_ring_count(0),
           (long long)eu_case_knob("budget"));
    int errors = model_dut();
    if (!faulty) CHECK(errors == 0, "case %s: model against itself gives %d errors", name, errors);

    /* every job of the case: code and record count */
    for (unsigned n = 0; n < eu_case_ring_count(0); n++) {
      uint64_t desc = eu_case_ring_base(0) + EU_DESC_BYTES * (n % eu_case_ring_size(0));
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
  eu_model_fetch(eu_case_dut(), desc, &d);
  uint32_t count = eu_mem_rd32(eu_case_dut(), desc + EU_CPL_REC_COUNT);
  CHECK(count > 0, "ca_small has no records");
  eu_mem_wr8(eu_case_dut(), d.rec_base + 16 * (count - 1) + 5, 0x5A ^ eu_mem_rd8(eu_case_dut(), d.rec_base + 16 * (count - 1) + 5));
  eu_mem_wr32(eu_case_dut(), 0x0000001000ull, 0);
  int errors = eu_case_check();
  CHECK(errors == 1 && eu_case_mismatches() == 5, "corruption gives %d errors and %llu mismatching bytes",
        errors, (unsigned long long)eu_case_mismatches());
}

int main(int argc, char **argv) {
  (void)argc;
  (void)argv;
  test_arith();
  test_fft();
  test_cfar();
  test_cases();
  printf("model self-test: %d checks, %d failures\n", checks, failures);
  printf(failures ? "TEST FAILED\n" : "TEST PASSED\n");
  return failures ? 1 : 0;
}
