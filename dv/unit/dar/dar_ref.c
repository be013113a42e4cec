/* =============================================================================
 * dar_ref.c : fold hypotheses, cell commands and result, from the specification
 * ============================================================================= */

#include <stdint.h>

#include "dar_ref.h"

/* ===========================================================================
 * Hypotheses
 * =========================================================================== */

/* Visiting order 0, -1, +1, -2, +2, ..., -H/2 */
static int fold_of(unsigned folds, unsigned index) {
  int half = 1 << (folds - 1);
  int m    = (int)(index + 1) / 2;
  if (index == 0) return 0;
  if (m == half) return -half;
  return (index % 2) ? -m : m;
}

/* The bin is the two's-complement field above the 14 fraction bits, which is
 * floor((u*rho + 2^13) / 2^14) mod D_A for either sign */
static unsigned centre_bin(const dar_ref_cfg *cfg, unsigned k, int fold) {
  int64_t size   = INT64_C(1) << cfg->fft_log2;
  int64_t signed_k = (int64_t)k >= size / 2 ? (int64_t)k - size : (int64_t)k;
  int64_t u      = signed_k + fold * size;
  int64_t p      = u * (int64_t)cfg->ratio + 8192;
  uint64_t field = (uint64_t)p >> 14;
  return (unsigned)(field & ((UINT64_C(1) << cfg->log2d) - 1));
}

static uint64_t cell_addr(const dar_ref_cfg *cfg, unsigned bin, unsigned r) {
  uint64_t sum = cfg->pm_base + (uint64_t)bin * (uint64_t)cfg->row_stride + 4 * (uint64_t)r;
  return sum & ((UINT64_C(1) << 40) - 1);
}

/* ===========================================================================
 * Commands
 * =========================================================================== */

unsigned dar_ref_cells(const dar_ref_cfg *cfg, unsigned k, unsigned r, int fold, uint64_t addr[3]) {
  unsigned size = 1u << cfg->log2d;
  unsigned a    = centre_bin(cfg, k, fold);
  addr[0]       = cell_addr(cfg, (a + size - 1) % size, r);
  addr[1]       = cell_addr(cfg, a, r);
  addr[2]       = cell_addr(cfg, (a + 1) % size, r);
  return a;
}

unsigned dar_ref_plan(const dar_ref_cfg *cfg, unsigned k, unsigned r, dar_ref_cmd *cmd) {
  unsigned size  = 1u << cfg->log2d;
  unsigned count = 0;
  for (unsigned index = 0; index < (1u << cfg->folds); index++) {
    int      fold = fold_of(cfg->folds, index);
    unsigned a    = centre_bin(cfg, k, fold);
    if (a == 0) {
      cmd[count++] = (dar_ref_cmd){cell_addr(cfg, size - 1, r), 1, 0};
      cmd[count++] = (dar_ref_cmd){cell_addr(cfg, 0, r), 2, 0};
    } else if (a == size - 1) {
      cmd[count++] = (dar_ref_cmd){cell_addr(cfg, size - 2, r), 2, 0};
      cmd[count++] = (dar_ref_cmd){cell_addr(cfg, 0, r), 1, 0};
    } else {
      cmd[count++] = (dar_ref_cmd){cell_addr(cfg, a - 1, r), 3, 0};
    }
  }
  cmd[count - 1].last = 1;
  return count;
}

/* ===========================================================================
 * Result
 * =========================================================================== */

void dar_ref_resolve(const dar_ref_cfg *cfg, unsigned k, unsigned r, uint32_t (*word)(uint64_t),
                     int *fold, int *hit, int *multi) {
  int      scored    = 0;
  int      best_fold = 0;
  uint32_t best      = 0;

  for (unsigned index = 0; index < (1u << cfg->folds); index++) {
    int      n = fold_of(cfg->folds, index);
    uint64_t addr[3];
    int      any   = 0;
    uint32_t score = 0;

    dar_ref_cells(cfg, k, r, n, addr);
    for (int cell = 0; cell < 3; cell++) {
      uint32_t w = word(addr[cell]);
      if (w & 0x80000000u) {
        uint32_t power = w & 0x7fffffffu;
        score          = (!any || power > score) ? power : score;
        any            = 1;
      }
    }

    if (any) {
      if (scored == 0 || score > best) {
        best      = score;
        best_fold = n;
      }
      scored++;
    }
  }

  *fold  = best_fold;
  *hit   = scored >= 1;
  *multi = scored >= 2;
}
