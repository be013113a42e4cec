/* =============================================================================
 * eu_model.h : Eupen-RSP transaction-level reference model
 * ============================================================================= */

#ifndef EU_MODEL_H
#define EU_MODEL_H

/* Descriptor size: a 128-byte ring keeps the 1.0 calls. A 256-byte ring uses
 *   eu_model_fetch(mem, desc_addr, desc_size, desc)
 *   eu_model_job_size(mem, desc_addr, desc_size, pass_mask, res, fn, arg)
 *   eu_model_ring(mem, ring_base, ring_size, desc_size, first, count)
 * with desc_size 128 or 256. eu_model_job is eu_model_job_size at 128.
 * eu_desc_encode writes EU_DESC_WORDS_LARGE words when desc->desc_size is 256
 * and EU_DESC_WORDS otherwise; eu_desc_decode reads 24 words as a 128-byte
 * descriptor, eu_desc_decode_size reads 48 at 256, words 44 to 47 only with
 * DAR_EN. */

#include <stdint.h>

#include "eu_bfp.h"
#include "eu_dar.h"
#include "eu_mem.h"
#include "eu_regs.h"

/* ---------------------------------------------------------------------------
 * Descriptor
 * --------------------------------------------------------------------------- */

#define EU_DESC_WORDS       24
#define EU_DESC_WORDS_LARGE 48 /* eu_desc_decode/encode handle 24 words, or 48 with desc_size 256 */

/* Bytes of a descriptor fetch's first run, 96 or 176 */
unsigned eu_fetch_bytes(unsigned desc_size);

typedef struct {
  unsigned p;
  unsigned g;
  unsigned nlog2;
  unsigned mode;
  unsigned k;
  uint32_t m;
  uint32_t e;
} eu_cfar_cfg_t;

typedef struct {
  unsigned      pass;
  unsigned      irq_en;
  unsigned      snap_en;
  unsigned      peak_en;
  unsigned      edge;
  unsigned      combine;
  unsigned      log2d;
  unsigned      nci_shift;
  unsigned      chan;
  unsigned      stage_scale;
  unsigned      range_start;
  unsigned      range_count;
  unsigned      rep_start;
  unsigned      rep_count;
  uint32_t      rec_limit;
  eu_cfar_cfg_t dcfar;
  eu_cfar_cfg_t rcfar;
  uint32_t      edge_m;
  uint32_t      edge_e;
  unsigned      edge_k;
  uint64_t      cube_base;
  uint32_t      cube_chirp_stride;
  uint32_t      cube_chan_stride;
  uint64_t      dc_base;
  uint32_t      dc_range_stride;
  uint32_t      dc_chan_stride;
  uint64_t      pm_base;
  uint32_t      pm_row_stride;
  uint64_t      rec_base;
  uint64_t      snap_base;
  uint32_t      snap_stride;
  uint64_t      win_base;
  unsigned      desc_size; /* 128 or 256, the ring's DESC_SIZE, set by the caller (0 reads as 128) */
  unsigned      ang_en;
  unsigned      a_log2;
  unsigned      rows;
  unsigned      e_log2;
  unsigned      az_scale;
  unsigned      el_scale;
  uint64_t      tbl_base;
  unsigned      cm_en;
  unsigned      cm_init;
  unsigned      cm_wlog2;
  unsigned      cm_comb;
  uint32_t      cm_m;
  uint32_t      cm_e;
  uint64_t      cm_in_base;
  uint64_t      cm_out_base;
  uint32_t      cm_row_stride;
  unsigned      dar_en;
  unsigned      dar_folds;
  unsigned      dar_log2d;
  uint32_t      dar_ratio; /* the whole DAR_RATIO word */
  uint64_t      dar_pm_base;
  uint32_t      dar_row_stride;
  unsigned      dc_bfp;
} eu_desc_t;

void     eu_desc_decode(const uint32_t word[EU_DESC_WORDS], eu_desc_t *desc);
void     eu_desc_decode_size(const uint32_t *word, unsigned desc_size, eu_desc_t *desc);
void     eu_desc_encode(const eu_desc_t *desc, uint32_t *word);
unsigned eu_desc_validate(const eu_desc_t *desc);

/* Largest FFT_LOG2 and P of the build under test, 9 and 64 unless set */
void     eu_desc_limits(unsigned log2d_max, unsigned p_max);
unsigned eu_desc_log2d_max(void);
unsigned eu_desc_p_max(void);

/* 1 when the fetch adds one beat at descriptor + 0xB0 after the first run */
int      eu_fetch_dar(const eu_desc_t *desc);

/* Ambiguity-resolution configuration of a job B descriptor */
void     eu_desc_dar_cfg(const eu_desc_t *desc, eu_dar_cfg *cfg);

/* ---------------------------------------------------------------------------
 * Doppler cube layout
 * --------------------------------------------------------------------------- */

/* Element of bin k of line (c, r): 4k, or the word of block k >> 1 with DC_BFP */
uint64_t eu_dc_addr(const eu_desc_t *desc, unsigned c, unsigned r, unsigned k);

/* Bytes of one line, 4D, or 2D with DC_BFP */
uint64_t eu_dc_line_bytes(const eu_desc_t *desc);

/* Sample of bin k of line (c, r) as the job's gather sees it, decoded with DC_BFP */
uint32_t eu_dc_sample(const eu_mem_t *mem, const eu_desc_t *desc, unsigned c, unsigned r,
                      unsigned k);

/* ---------------------------------------------------------------------------
 * Doppler pass arithmetic
 * --------------------------------------------------------------------------- */

int64_t eu_rhe(int64_t value, unsigned shift);
int32_t eu_sat16(int64_t value, uint64_t *sat);
void    eu_twiddle(unsigned j, int32_t *cos_q, int32_t *sin_q);
void    eu_fft_line(const uint32_t *x, const uint16_t *win, unsigned log2d, unsigned stage_scale,
                    uint32_t *out, uint64_t *sat);
uint32_t eu_power(uint32_t sample, unsigned nci_shift);

/* Stages of section 9.2 on A, already in bit-reversed order, in place */
void    eu_fft_stages(int32_t *re, int32_t *im, unsigned log2n, unsigned stage_scale,
                      uint64_t *sat);

/* ---------------------------------------------------------------------------
 * Angle estimation
 * --------------------------------------------------------------------------- */

typedef struct {
  unsigned valid, az_bin, el_bin;
  uint16_t lq[6];
} eu_ang_res_t;

/* One record's angle result from its C gathered elements, the 2C table words, and its Doppler
   bin k; *sat is incremented by every clip (steps 1, 2, 4, 6). */
void eu_ang_record(const eu_desc_t *desc, const uint32_t *table, const uint32_t *samples,
                   unsigned k, eu_ang_res_t *res, uint64_t *sat);

/* As eu_ang_record, rotating by v = k_s + fold·D instead of k_s (DAR_EN) */
void eu_ang_record_fold(const eu_desc_t *desc, const uint32_t *table, const uint32_t *samples,
                        unsigned k, int fold, eu_ang_res_t *res, uint64_t *sat);

/* Steps 1 and 2 for one channel: y'_c from s_c, its two table words and the record's bin k */
uint32_t eu_ang_input(uint32_t sample, uint32_t gain, uint32_t pos, unsigned k, unsigned log2d,
                      uint64_t *sat);
/* The same with the signed Doppler frequency v of the rotation given */
uint32_t eu_ang_input_v(uint32_t sample, uint32_t gain, uint32_t pos, int v, unsigned log2d,
                        uint64_t *sat);
/* Natural-order transform of n = 2^log2n packed samples (steps 4 and 6) */
void     eu_ang_fft(const uint32_t *in, unsigned log2n, unsigned scale, uint32_t *out,
                    uint64_t *sat);
/* Lq of section 10.6, 0xFFFF for 0 */
uint16_t eu_ang_lq(uint64_t value);
/* Record words 4 to 7 */
void     eu_ang_words(const eu_ang_res_t *res, uint32_t word[4]);

/* ---------------------------------------------------------------------------
 * CFAR
 * --------------------------------------------------------------------------- */

/* One side may be NULL for a one-sided CUT; rank is K or KE as the CUT needs */
uint64_t eu_cfar_stat(unsigned mode, unsigned rank, unsigned nlog2, const uint32_t *lead,
                      const uint32_t *lag, unsigned p);
int      eu_cfar_decide(uint32_t x, uint64_t z, uint32_t m, uint32_t e);
int32_t  eu_log2q(uint64_t value);
int32_t  eu_margin(uint32_t x, uint64_t z, uint32_t m, uint32_t e);

typedef struct {
  uint64_t z;
  int      decision;
  int      one_sided;
  int32_t  margin;
} eu_cut_t;

void eu_doppler_cfar_line(const uint32_t *power, unsigned d, const eu_cfar_cfg_t *cfg,
                          eu_cut_t *out);
void eu_range_cfar_line(const uint32_t *power, unsigned r, const eu_desc_t *desc, eu_cut_t *out);

/* ---------------------------------------------------------------------------
 * Clutter map
 * --------------------------------------------------------------------------- */

/* Both are pure and can be imported over DPI-C under their own names:
 *   import "DPI-C" function longint unsigned eu_cm_update(longint unsigned m,
 *     int unsigned x, int wlog2, int init);
 *   import "DPI-C" function int eu_cm_decide(longint unsigned m, int unsigned x,
 *     int unsigned scale_m, int unsigned scale_e);
 * Bit 63 of m and bit 31 of x are ignored, as the block ignores them on read. */

/* Updated map word m' (63 bits) from m and the cell's power x, W = wlog2 */
uint64_t eu_cm_update(uint64_t m, uint32_t x, int wlog2, int init);

/* 1 when x passes the clutter-map test against m with the scale M·2^(E-26) */
int      eu_cm_decide(uint64_t m, uint32_t x, uint32_t scale_m, uint32_t scale_e);

/* Bytes of Doppler row k that a CM_EN job reads from the in map (out = 0) or
 * writes to the out map (out = 1), R words from the row's RANGE_START word.
 * The job touches no other byte of either map, and reads nothing with CM_INIT. */
void     eu_cm_row_span(const eu_desc_t *desc, unsigned k, int out, uint64_t *addr,
                        uint64_t *bytes);

/* Map word of cell (k, r) in a memory image, bit 63 included */
uint64_t eu_cm_word(const eu_mem_t *mem, uint64_t base, uint32_t row_stride, unsigned k,
                    unsigned r);
void     eu_cm_set_word(eu_mem_t *mem, uint64_t base, uint32_t row_stride, unsigned k,
                        unsigned r, uint64_t word);

/* ---------------------------------------------------------------------------
 * Jobs
 * --------------------------------------------------------------------------- */

typedef enum {
  EU_ACC_FETCH = 0,
  EU_ACC_WIN,
  EU_ACC_CUBE,
  EU_ACC_DC,
  EU_ACC_PM_WR,
  EU_ACC_PM_RD,
  EU_ACC_GATHER,
  EU_ACC_SNAP,
  EU_ACC_REC,
  EU_ACC_CPL,
  EU_ACC_TBL,
  EU_ACC_CM_RD,
  EU_ACC_CM_WR,
  EU_ACC_DAR,
  EU_ACC_TAGS
} eu_acc_t;

extern const char *const eu_acc_name[EU_ACC_TAGS];

/* Called for every element the job reads or writes, in model order. index is the record for
 * gathers, DAR cell reads, snapshots and records, the Doppler row for power-map reads and for
 * clutter-map reads and writes, the table element (0 to 2C-1) for EU_ACC_TBL and 0 otherwise.
 * A record is one call of 16 bytes, or 32 with ANG_EN, and a clutter-map word one call of 8
 * bytes. A DAR cell is one call of 4 bytes at the word's address, in issue order, before the
 * record's gathers; its bus burst is the 16-byte beat holding the word. With DAR_EN the fetch
 * adds one EU_ACC_FETCH call of 16 bytes at descriptor + 0xB0. With DC_BFP the Doppler pass
 * makes one EU_ACC_DC call per block word, after the block's odd bin, and a gather reads the
 * block word of its bin. */
typedef void (*eu_access_fn)(void *arg, uint64_t addr, unsigned len, int write, eu_acc_t tag,
                             uint32_t index);

typedef struct {
  unsigned rule;
  unsigned passes;
  uint32_t detections;
  uint32_t records;
  uint32_t dropped;
  uint32_t fft_sat;
  uint32_t nci_sat;
  uint32_t ang_sat;
  int      overflow;
  /* Mantissas clipped at 63 with DC_BFP, by half-line and bin parity. Not
   * part of the completion status. */
  uint32_t bfp_clips[2][2];
} eu_job_res_t;

void eu_model_fetch(const eu_mem_t *mem, uint64_t desc_addr, unsigned desc_size,
                    eu_desc_t *desc);
void eu_model_job(eu_mem_t *mem, uint64_t desc_addr, unsigned pass_mask, eu_job_res_t *res,
                  eu_access_fn fn, void *arg);
void eu_model_job_size(eu_mem_t *mem, uint64_t desc_addr, unsigned desc_size, unsigned pass_mask,
                       eu_job_res_t *res, eu_access_fn fn, void *arg);
void eu_model_cpl(eu_mem_t *mem, uint64_t desc_addr, unsigned code, const eu_job_res_t *res,
                  uint64_t err_addr, uint32_t err_info);
void eu_model_ring(eu_mem_t *mem, uint64_t ring_base, unsigned ring_size, unsigned desc_size,
                   unsigned first, unsigned count);

#endif
