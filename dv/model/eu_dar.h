/* =============================================================================
 * eu_dar.h : Doppler ambiguity resolution model
 * ============================================================================= */

#ifndef EU_DAR_H
#define EU_DAR_H

#include <stdint.h>

#define EU_DAR_MAX_FOLDS 16u
#define EU_DAR_MAX_CELLS (3u * EU_DAR_MAX_FOLDS)
#define EU_DAR_RATIO_MAX ((1u << 20) - 1u)
#define EU_DAR_ADDR_MASK ((UINT64_C(1) << 40) - 1u)

typedef struct {
  unsigned folds;
  unsigned log2d;
  unsigned fft_log2;
  uint32_t ratio;
  uint64_t pm_base;
  uint32_t row_stride;
} eu_dar_cfg;

typedef struct {
  int fold;
  int hit;
  int multi;
} eu_dar_res;

/* One read command of a record, a run of cells one row stride apart */
typedef struct {
  uint64_t addr;
  unsigned cells;
  int      fold;
  int      last;
} eu_dar_cmd;

/* Fold of the i-th hypothesis visited (0, -1, +1, -2, ..., -H/2) */
int eu_dar_fold_at(unsigned folds, unsigned i);

/* Doppler bin of job B as a signed frequency */
int eu_dar_signed_bin(unsigned fft_log2, unsigned k);

/* Centre bin a_n of hypothesis n in job A's power map */
unsigned eu_dar_centre(const eu_dar_cfg *cfg, unsigned k, int fold);

/* Byte address of the cell at bin b, range bin r */
uint64_t eu_dar_cell_addr(const eu_dar_cfg *cfg, unsigned bin, unsigned r);

/* Cell addresses of a record in issue order, with the fold of each; returns 3·H */
unsigned eu_dar_cells(const eu_dar_cfg *cfg, unsigned k, unsigned r, uint64_t *addr, int *fold);

/* Read commands of a record in issue order; returns their count (at most 2·H) */
unsigned eu_dar_cmds(const eu_dar_cfg *cfg, unsigned k, unsigned r, eu_dar_cmd *cmd);

/* Result of a record, reading each cell word through rd32 */
void eu_dar_resolve(const eu_dar_cfg *cfg, unsigned k, unsigned r,
                    uint32_t (*rd32)(void *ctx, uint64_t addr), void *ctx, eu_dar_res *res);

/* Result from the 3·H cell words in issue order */
void eu_dar_score(unsigned folds, const uint32_t *word, eu_dar_res *res);

/* Record word 0 bits 13:10, 14 and 15 */
uint32_t eu_dar_word0(const eu_dar_res *res);

/* Doppler frequency v = k_s + n·D_B of the angle rotation */
int eu_dar_velocity(unsigned fft_log2, unsigned k, int fold);

/* Flat forms that DPI-C can import under their own names:
 *   import "DPI-C" function longint unsigned eu_dar_flat_cell(int unsigned folds,
 *     int unsigned log2d, int unsigned fft_log2, int unsigned ratio,
 *     longint unsigned pm_base, int unsigned row_stride, int unsigned k,
 *     int unsigned r, int unsigned index);
 *   import "DPI-C" function int unsigned eu_dar_flat_word0(int unsigned folds,
 *     input int unsigned word[48]);
 * eu_dar_flat_cell gives the address of cell index in issue order (0 past 3·H), and
 * eu_dar_flat_word0 the result bits of record word 0 from the cell words in issue order. */
uint64_t eu_dar_flat_cell(uint32_t folds, uint32_t log2d, uint32_t fft_log2, uint32_t ratio,
                          uint64_t pm_base, uint32_t row_stride, uint32_t k, uint32_t r,
                          uint32_t index);
uint32_t eu_dar_flat_word0(uint32_t folds, const uint32_t *word);

#endif
