/* =============================================================================
 * eu_dar.c : Doppler ambiguity resolution model
 * ============================================================================= */

#include "eu_dar.h"

#include <stddef.h>

/* ===========================================================================
 * Hypotheses
 * =========================================================================== */

int eu_dar_fold_at(unsigned folds, unsigned i) {
  int half = (int)(1u << folds) / 2;
  if (i == 0) return 0;
  if (i == 2u * (unsigned)half - 1u) return -half;
  int m = (int)(i + 1u) / 2;
  return (i & 1u) ? -m : m;
}

int eu_dar_signed_bin(unsigned fft_log2, unsigned k) {
  int size = 1 << fft_log2;
  int bin  = (int)(k & (unsigned)(size - 1));
  return bin < size / 2 ? bin : bin - size;
}

int eu_dar_velocity(unsigned fft_log2, unsigned k, int fold) {
  return eu_dar_signed_bin(fft_log2, k) + fold * (1 << fft_log2);
}

unsigned eu_dar_centre(const eu_dar_cfg *cfg, unsigned k, int fold) {
  int64_t product = (int64_t)eu_dar_velocity(cfg->fft_log2, k, fold) * (int64_t)cfg->ratio;

  /* Floor division, so halves round up for negative products too */
  int64_t unit    = INT64_C(1) << 14;
  int64_t sum     = product + unit / 2;
  int64_t rounded = sum >= 0 ? sum / unit : -((-sum + unit - 1) / unit);

  return (unsigned)((uint64_t)rounded & ((UINT64_C(1) << cfg->log2d) - 1u));
}

uint64_t eu_dar_cell_addr(const eu_dar_cfg *cfg, unsigned bin, unsigned r) {
  return (cfg->pm_base + (uint64_t)bin * cfg->row_stride + 4u * (uint64_t)r) & EU_DAR_ADDR_MASK;
}

static unsigned hypotheses(const eu_dar_cfg *cfg) {
  if (cfg->folds < 1 || cfg->folds > 4) return 0;
  return 1u << cfg->folds;
}

/* ===========================================================================
 * Cells and commands
 * =========================================================================== */

unsigned eu_dar_cells(const eu_dar_cfg *cfg, unsigned k, unsigned r, uint64_t *addr, int *fold) {
  unsigned mask  = (1u << cfg->log2d) - 1u;
  unsigned count = 0;
  for (unsigned i = 0; i < hypotheses(cfg); i++) {
    int      n      = eu_dar_fold_at(cfg->folds, i);
    unsigned centre = eu_dar_centre(cfg, k, n);
    for (unsigned c = 0; c < 3; c++) {
      unsigned bin = (centre + mask + c) & mask;
      if (addr) addr[count] = eu_dar_cell_addr(cfg, bin, r);
      if (fold) fold[count] = n;
      count++;
    }
  }
  return count;
}

unsigned eu_dar_cmds(const eu_dar_cfg *cfg, unsigned k, unsigned r, eu_dar_cmd *cmd) {
  unsigned mask  = (1u << cfg->log2d) - 1u;
  unsigned count = 0;
  for (unsigned i = 0; i < hypotheses(cfg); i++) {
    int      n     = eu_dar_fold_at(cfg->folds, i);
    unsigned first = (eu_dar_centre(cfg, k, n) + mask) & mask;

    /* Split where the bins wrap past D_A - 1 */
    unsigned before = mask + 1u - first < 3u ? mask + 1u - first : 3u;
    cmd[count++]    = (eu_dar_cmd){eu_dar_cell_addr(cfg, first, r), before, n, 0};
    if (before < 3u) cmd[count++] = (eu_dar_cmd){eu_dar_cell_addr(cfg, 0, r), 3u - before, n, 0};
  }
  if (count) cmd[count - 1].last = 1;
  return count;
}

/* ===========================================================================
 * Resolution
 * =========================================================================== */

void eu_dar_resolve(const eu_dar_cfg *cfg, unsigned k, unsigned r,
                    uint32_t (*rd32)(void *ctx, uint64_t addr), void *ctx, eu_dar_res *res) {
  uint64_t addr[EU_DAR_MAX_CELLS];
  uint32_t word[EU_DAR_MAX_CELLS];
  unsigned cells = eu_dar_cells(cfg, k, r, addr, NULL);

  for (unsigned c = 0; c < cells; c++) word[c] = rd32(ctx, addr[c]);
  eu_dar_score(cells / 3 ? cfg->folds : 0, word, res);
}

void eu_dar_score(unsigned folds, const uint32_t *word, eu_dar_res *res) {
  unsigned cells  = folds >= 1 && folds <= 4 ? 3u << folds : 0;
  int      scored = 0;
  int      best   = 0;
  uint32_t top    = 0;

  for (unsigned h = 0; h < cells; h += 3) {
    int      hit   = 0;
    uint32_t score = 0;
    for (unsigned c = 0; c < 3; c++) {
      if (!(word[h + c] >> 31)) continue;
      uint32_t power = word[h + c] & 0x7fffffffu;
      if (!hit || power > score) score = power;
      hit = 1;
    }
    if (!hit) continue;

    /* Strictly greater wins, so ties keep the hypothesis visited first */
    if (!scored || score > top) {
      best = eu_dar_fold_at(folds, h / 3);
      top  = score;
    }
    scored++;
  }

  res->hit   = scored > 0;
  res->multi = scored > 1;
  res->fold  = scored ? best : 0;
}

uint32_t eu_dar_word0(const eu_dar_res *res) {
  return ((uint32_t)res->fold & 0xfu) << 10 | (uint32_t)(res->hit != 0) << 14 |
         (uint32_t)(res->multi != 0) << 15;
}

/* ===========================================================================
 * Flat forms for DPI-C
 * =========================================================================== */

uint64_t eu_dar_flat_cell(uint32_t folds, uint32_t log2d, uint32_t fft_log2, uint32_t ratio,
                          uint64_t pm_base, uint32_t row_stride, uint32_t k, uint32_t r,
                          uint32_t index) {
  eu_dar_cfg cfg = {folds, log2d, fft_log2, ratio, pm_base, row_stride};
  uint64_t   addr[EU_DAR_MAX_CELLS];
  unsigned   cells = eu_dar_cells(&cfg, k, r, addr, NULL);
  return index < cells ? addr[index] : 0;
}

uint32_t eu_dar_flat_word0(uint32_t folds, const uint32_t *word) {
  eu_dar_res res;
  eu_dar_score(folds, word, &res);
  return eu_dar_word0(&res);
}

