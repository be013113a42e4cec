/* =============================================================================
 * dar_ref.h : second implementation of the fold resolution
 * ============================================================================= */

#ifndef DAR_REF_H
#define DAR_REF_H

#include <stdint.h>

typedef struct {
  unsigned folds;
  unsigned log2d;
  unsigned fft_log2;
  uint32_t ratio;
  uint64_t pm_base;
  uint32_t row_stride;
} dar_ref_cfg;

typedef struct {
  uint64_t addr;
  unsigned cells;
  int      last;
} dar_ref_cmd;

/* Cells a-1, a, a+1 of hypothesis fold; returns a */
unsigned dar_ref_cells(const dar_ref_cfg *cfg, unsigned k, unsigned r, int fold, uint64_t addr[3]);

/* Read commands of a record in issue order; returns their count */
unsigned dar_ref_plan(const dar_ref_cfg *cfg, unsigned k, unsigned r, dar_ref_cmd *cmd);

void dar_ref_resolve(const dar_ref_cfg *cfg, unsigned k, unsigned r, uint32_t (*word)(uint64_t),
                     int *fold, int *hit, int *multi);

#endif
