/* =============================================================================
 * stats_dar.c : Doppler ambiguity resolution rate over generated scenes
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <string.h>
#include <time.h>

#include "eu_dar.h"
#include "eu_gen.h"
#include "eu_model.h"
#include "eu_regs.h"

#define SCENES      64
#define TARGETS     16
#define SPACING     16
#define RANGE_START 100
#define RANGE_BINS  (TARGETS * SPACING)
#define CHANNELS    4
#define LOG2D       7
#define FOLDS       3
#define RATIO       18432u
#define SNR_DB      20.0
#define NOISE       400.0
#define RATE_TARGET 0.90
#define SEED        23

#define DESC_A 0x1000u
#define DESC_B 0x1100u
#define BASE   0x0100000000ull

static double seconds(void) {
  struct timespec ts;
  clock_gettime(CLOCK_MONOTONIC, &ts);
  return (double)ts.tv_sec + 1e-9 * (double)ts.tv_nsec;
}

static void write_desc(eu_mem_t *mem, uint64_t addr, const eu_desc_t *d) {
  uint32_t w[EU_DESC_WORDS_LARGE];
  eu_desc_encode(d, w);
  for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(mem, addr + 4 * i, w[i]);
}

/* Closest spacing of the H hypotheses modulo D_A, over every bin of B */
static unsigned hypothesis_spacing(const eu_dar_cfg *cfg) {
  unsigned size = 1u << cfg->log2d, closest = size;
  for (unsigned k = 0; k < (1u << cfg->fft_log2); k++) {
    for (unsigned i = 0; i < (1u << cfg->folds); i++) {
      for (unsigned j = 0; j < i; j++) {
        unsigned a = eu_dar_centre(cfg, k, eu_dar_fold_at(cfg->folds, i));
        unsigned b = eu_dar_centre(cfg, k, eu_dar_fold_at(cfg->folds, j));
        unsigned d = (a + size - b) % size;
        if (size - d < d) d = size - d;
        if (d < closest) closest = d;
      }
    }
  }
  return closest;
}

int main(void) {
  double   start = seconds();
  eu_rng_t rng;
  unsigned targets = 0, detected = 0, right = 0, hit = 0, multi = 0, extra = 0;
  unsigned wrong_fold[16] = {0};

  eu_rng_seed(&rng, SEED);
  for (unsigned s = 0; s < SCENES; s++) {
    eu_mem_t      *mem = eu_mem_new(EU_FILL_PATTERN);
    eu_dar_scene_t scene;
    eu_desc_t      a, b;
    eu_job_res_t   res_a, res_b;

    eu_dar_scene_init(&scene, LOG2D, LOG2D, RATIO, NOISE);
    eu_dar_scene_random(&scene, &rng, RANGE_START + SPACING / 2, RANGE_START + RANGE_BINS, SPACING,
                        TARGETS, FOLDS, SNR_DB, 0, 0);
    eu_dar_descs(mem, &scene, CHANNELS, RANGE_START, RANGE_BINS, FOLDS, BASE, &a, &b);
    if (s == 0) {
      eu_dar_cfg cfg;
      eu_desc_dar_cfg(&b, &cfg);
      printf("D_A = D_B = %u, H = %u, DAR_RATIO = %u, hypotheses at least %u bins apart\n",
             1u << LOG2D, 1u << FOLDS, RATIO, hypothesis_spacing(&cfg));
      printf("%u scenes of %u targets, SNR %.0f dB per channel and bin in both jobs, C = %u\n",
             SCENES, TARGETS, SNR_DB, CHANNELS);
    }
    eu_gen_dar_cube(mem, &rng, &a, &scene, EU_DAR_JOB_A, NULL, RANGE_START,
                    RANGE_START + RANGE_BINS);
    eu_gen_dar_cube(mem, &rng, &b, &scene, EU_DAR_JOB_B, NULL, RANGE_START,
                    RANGE_START + RANGE_BINS);
    write_desc(mem, DESC_A, &a);
    write_desc(mem, DESC_B, &b);
    eu_model_job_size(mem, DESC_A, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res_a, NULL, NULL);
    eu_model_job_size(mem, DESC_B, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res_b, NULL, NULL);
    if (res_a.rule || res_b.rule) {
      printf("ERROR: scene %u: validation rules %u and %u\n", s, res_a.rule, res_b.rule);
      printf("TEST FAILED\n");
      return 1;
    }

    /* each target's strongest record of B within one bin of its own */
    unsigned size  = 1u << LOG2D;
    unsigned found = 0;
    for (unsigned t = 0; t < scene.targets; t++) {
      const eu_dar_target_t *tg  = &scene.target[t];
      unsigned               bin = eu_dar_target_bin(&scene, tg, EU_DAR_JOB_B);
      long                   best = -1;
      uint32_t               top  = 0;
      for (uint32_t i = 0; i < res_b.records; i++) {
        uint64_t at = b.rec_base + (uint64_t)EU_REC_BYTES * i;
        uint32_t w0 = eu_mem_rd32(mem, at), power = eu_mem_rd32(mem, at + 4);
        unsigned dk = (EU_REC_DOPPLER(w0) + size - bin) % size;
        if (EU_REC_RANGE(w0) != tg->r || (dk > 1 && dk < size - 1)) continue;
        if (best < 0 || power > top) {
          best = (long)i;
          top  = power;
        }
      }
      targets++;
      if (best < 0) continue;
      uint32_t w0   = eu_mem_rd32(mem, b.rec_base + (uint64_t)EU_REC_BYTES * (uint64_t)best);
      int      fold = eu_dar_true_fold(&scene, tg, EU_REC_DOPPLER(w0));
      detected++;
      found++;
      hit += (w0 & EU_REC_DAR_HIT) != 0;
      multi += (w0 & EU_REC_DAR_MULTI) != 0;
      if ((w0 & EU_REC_DAR_HIT) && EU_REC_DAR_FOLD(w0) == fold)
        right++;
      else
        wrong_fold[(unsigned)(fold + 8) & 15u]++;
    }
    extra += res_b.records > found ? res_b.records - found : 0;
    eu_mem_free(mem);
  }

  double rate = detected ? (double)right / detected : 0.0;
  printf("targets %u, detected %u (%.1f%%), other records of B %u\n", targets, detected,
         100.0 * detected / targets, extra);
  printf("DAR_HIT on %u, DAR_MULTI on %u of the detected targets\n", hit, multi);
  printf("wrong or missing fold by true fold:");
  for (int n = -(1 << FOLDS) / 2; n < (1 << FOLDS) / 2; n++) printf(" %d:%u", n, wrong_fold[n + 8]);
  printf("\nresolution rate %.2f%% (%u of %u detected targets), target at least %.0f%%\n",
         100.0 * rate, right, detected, 100.0 * RATE_TARGET);
  printf("run time %.1f s\n", seconds() - start);

  int failed = detected == 0 || rate < RATE_TARGET;
  printf("%s\n", failed ? "TEST FAILED" : "TEST PASSED");
  return failed;
}
