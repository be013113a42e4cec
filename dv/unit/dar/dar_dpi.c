/* =============================================================================
 * dar_dpi.c : power-map memory and expected values for tb_dar
 * ============================================================================= */

#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "dar_ref.h"
#include "eu_dar.h"

/* ===========================================================================
 * Memory of job A's power map
 * =========================================================================== */

/* A word is a hash of its address unless the case wrote it, so the map needs
 * no storage. Hits come at hit_rate/1024; power_mode selects full-range
 * powers, a few small values (ties) or zero powers. */

#define OVERRIDES 8192u

static uint64_t mem_seed;
static unsigned mem_hit_rate;
static unsigned mem_power_mode;
static uint64_t over_addr[OVERRIDES];
static uint32_t over_word[OVERRIDES];
static uint8_t  over_used[OVERRIDES];

static uint64_t mix(uint64_t x) {
  x += UINT64_C(0x9e3779b97f4a7c15);
  x = (x ^ (x >> 30)) * UINT64_C(0xbf58476d1ce4e5b9);
  x = (x ^ (x >> 27)) * UINT64_C(0x94d049bb133111eb);
  return x ^ (x >> 31);
}

static unsigned slot_of(uint64_t addr) {
  return (unsigned)(mix(addr) % OVERRIDES);
}

void dar_mem_setup(unsigned seed, unsigned hit_rate, unsigned power_mode) {
  mem_seed       = mix(seed);
  mem_hit_rate   = hit_rate;
  mem_power_mode = power_mode;
  memset(over_used, 0, sizeof over_used);
}

int dar_mem_set(uint64_t addr, uint32_t word) {
  unsigned slot = slot_of(addr >> 2);
  for (unsigned probe = 0; probe < OVERRIDES; probe++) {
    unsigned s = (slot + probe) % OVERRIDES;
    if (!over_used[s] || over_addr[s] == addr >> 2) {
      over_used[s] = 1;
      over_addr[s] = addr >> 2;
      over_word[s] = word;
      return 0;
    }
  }
  return 1;
}

uint32_t dar_mem_word(uint64_t addr) {
  uint64_t word_addr = (addr & ((UINT64_C(1) << 40) - 1)) >> 2;
  unsigned slot      = slot_of(word_addr);
  for (unsigned probe = 0; probe < OVERRIDES && over_used[(slot + probe) % OVERRIDES]; probe++) {
    unsigned s = (slot + probe) % OVERRIDES;
    if (over_addr[s] == word_addr) return over_word[s];
  }

  uint64_t h     = mix(mem_seed ^ word_addr);
  uint32_t hit   = (uint32_t)(h & 1023u) < mem_hit_rate;
  uint32_t power = (uint32_t)(h >> 10) & 0x7fffffffu;
  if (mem_power_mode == 1) power &= 7u;
  if (mem_power_mode == 2) power = 0;
  return hit << 31 | power;
}

static uint32_t model_rd32(void *ctx, uint64_t addr) {
  (void)ctx;
  return dar_mem_word(addr);
}

/* ===========================================================================
 * Configuration
 * =========================================================================== */

static eu_dar_cfg  model_cfg;
static dar_ref_cfg ref_cfg;

void dar_configure(unsigned folds, unsigned log2d, unsigned fft_log2, unsigned ratio, uint64_t base,
                   unsigned stride) {
  model_cfg.folds      = folds;
  model_cfg.log2d      = log2d;
  model_cfg.fft_log2   = fft_log2;
  model_cfg.ratio      = ratio;
  model_cfg.pm_base    = base;
  model_cfg.row_stride = stride;

  ref_cfg.folds      = folds;
  ref_cfg.log2d      = log2d;
  ref_cfg.fft_log2   = fft_log2;
  ref_cfg.ratio      = ratio;
  ref_cfg.pm_base    = base;
  ref_cfg.row_stride = stride;
}

/* ===========================================================================
 * Expected commands and results
 * =========================================================================== */

/* The model gives the expected values. The second implementation must agree
 * with it, and a disagreement is returned as an error of the test. */

static eu_dar_cmd  plan_model[2 * EU_DAR_MAX_FOLDS];
static dar_ref_cmd plan_ref[2 * EU_DAR_MAX_FOLDS];

int dar_plan(unsigned k, unsigned r) {
  unsigned count = eu_dar_cmds(&model_cfg, k, r, plan_model);
  unsigned check = dar_ref_plan(&ref_cfg, k, r, plan_ref);
  int      agree = (count == check);
  for (unsigned i = 0; agree && i < count; i++) {
    agree = plan_model[i].addr == plan_ref[i].addr && plan_model[i].cells == plan_ref[i].cells &&
            (plan_model[i].last != 0) == (plan_ref[i].last != 0);
  }
  if (!agree) {
    printf("model and reference disagree on the commands of k %u, r %u\n", k, r);
    return -1;
  }
  return (int)count;
}

uint64_t dar_plan_addr(int index) {
  return plan_model[index].addr;
}

unsigned dar_plan_cells(int index) {
  return plan_model[index].cells;
}

int dar_plan_last(int index) {
  return plan_model[index].last != 0;
}

uint64_t dar_cell(unsigned k, unsigned r, int fold, unsigned cell) {
  uint64_t addr[3];
  dar_ref_cells(&ref_cfg, k, r, fold, addr);
  return addr[cell % 3];
}

int dar_expect(unsigned k, unsigned r, int *fold, int *hit, int *multi) {
  eu_dar_res res;
  int        ref_fold;
  int        ref_hit;
  int        ref_multi;

  eu_dar_resolve(&model_cfg, k, r, model_rd32, NULL, &res);
  dar_ref_resolve(&ref_cfg, k, r, dar_mem_word, &ref_fold, &ref_hit, &ref_multi);
  *fold  = res.fold;
  *hit   = res.hit;
  *multi = res.multi;
  if (res.fold != ref_fold || (res.hit != 0) != ref_hit || (res.multi != 0) != ref_multi) {
    printf("model and reference disagree on k %u, r %u: model %d/%d/%d, reference %d/%d/%d\n", k, r,
           res.fold, res.hit, res.multi, ref_fold, ref_hit, ref_multi);
    return 1;
  }
  return 0;
}
