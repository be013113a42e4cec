/* =============================================================================
 * eu_model.c : Eupen-RSP transaction-level reference model
 * ============================================================================= */

#include "eu_model.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eu_regs.h"

const char *const eu_acc_name[EU_ACC_TAGS] = {
    "descriptor fetch", "window table",  "cube read",     "Doppler cube write",
    "power-map write",  "power-map read", "snapshot gather", "snapshot write",
    "record write",     "completion write", "channel-table read", "clutter-map read",
    "clutter-map write", "DAR read"};

#define U32_MAX_SAT 0xFFFFFFFFull
#define POWER_MAX   0x7FFFFFFFu

/* ===========================================================================
 * Descriptor
 * =========================================================================== */

static unsigned field(uint32_t word, unsigned lsb, unsigned width) {
  return (word >> lsb) & ((1u << width) - 1u);
}

static void decode_cfar(uint32_t word, uint32_t scale, eu_cfar_cfg_t *cfg) {
  cfg->p     = field(word, 0, 7);
  cfg->g     = field(word, 8, 4);
  cfg->nlog2 = field(word, 12, 2);
  cfg->mode  = field(word, 16, 3);
  cfg->k     = field(word, 20, 8);
  cfg->m     = field(scale, 0, 16);
  cfg->e     = field(scale, 16, 5);
}

void eu_desc_decode(const uint32_t w[EU_DESC_WORDS], eu_desc_t *d) {
  eu_desc_decode_size(w, EU_DESC_SIZE_SMALL, d);
}

void eu_desc_decode_size(const uint32_t *w, unsigned desc_size, eu_desc_t *d) {
  memset(d, 0, sizeof(*d));
  d->desc_size   = desc_size == EU_DESC_SIZE_LARGE ? EU_DESC_SIZE_LARGE : EU_DESC_SIZE_SMALL;
  d->ang_en      = field(w[0], 24, 1);
  d->cm_en       = field(w[0], 25, 1);
  d->cm_init     = field(w[0], 26, 1);
  d->dar_en      = field(w[0], 27, 1);
  d->dc_bfp      = field(w[0], 28, 1);
  d->pass        = field(w[0], 0, 2);
  d->irq_en      = field(w[0], 2, 1);
  d->snap_en     = field(w[0], 3, 1);
  d->peak_en     = field(w[0], 4, 1);
  d->edge        = field(w[0], 5, 1);
  d->combine     = field(w[0], 6, 2);
  d->log2d       = field(w[0], 8, 4);
  d->nci_shift   = field(w[0], 16, 5);
  d->chan        = field(w[1], 0, 9);
  d->stage_scale = field(w[1], 16, 9);
  d->range_start = field(w[2], 0, 10);
  d->range_count = field(w[2], 16, 11);
  d->rep_start   = field(w[3], 0, 10);
  d->rep_count   = field(w[3], 16, 11);
  d->rec_limit   = field(w[4], 0, 20);
  decode_cfar(w[5], w[6], &d->dcfar);
  decode_cfar(w[7], w[8], &d->rcfar);
  d->edge_m = field(w[9], 0, 16);
  d->edge_e = field(w[9], 16, 5);
  d->edge_k = field(w[9], 24, 7);

  d->cube_base         = ((uint64_t)field(w[10], 0, 8) << 32) | w[12];
  d->dc_base           = ((uint64_t)field(w[10], 8, 8) << 32) | w[15];
  d->pm_base           = ((uint64_t)field(w[10], 16, 8) << 32) | w[18];
  d->rec_base          = ((uint64_t)field(w[10], 24, 8) << 32) | w[20];
  d->snap_base         = ((uint64_t)field(w[11], 0, 8) << 32) | w[21];
  d->win_base          = ((uint64_t)field(w[11], 8, 8) << 32) | w[23];
  d->cube_chirp_stride = w[13];
  d->cube_chan_stride  = w[14];
  d->dc_range_stride   = w[16];
  d->dc_chan_stride    = w[17];
  d->pm_row_stride     = w[19];
  d->snap_stride       = w[22];

  /* words 24 to 31 are the status words, ignored */
  if (d->desc_size == EU_DESC_SIZE_LARGE) {
    d->a_log2   = field(w[32], 0, 3);
    d->rows     = field(w[32], 4, 5);
    d->e_log2   = field(w[32], 12, 3);
    d->az_scale = field(w[32], 16, 7);
    d->el_scale = field(w[32], 24, 5);
    d->tbl_base = ((uint64_t)field(w[34], 0, 8) << 32) | w[33];

    /* words 42 and 43 are reserved */
    d->cm_wlog2      = field(w[36], 0, 4);
    d->cm_comb       = field(w[36], 8, 2);
    d->cm_m          = field(w[37], 0, 16);
    d->cm_e          = field(w[37], 16, 5);
    d->cm_in_base    = ((uint64_t)field(w[40], 0, 8) << 32) | w[38];
    d->cm_out_base   = ((uint64_t)field(w[40], 8, 8) << 32) | w[39];
    d->cm_row_stride = w[41];

    /* words 44 to 47 are fetched only with DAR_EN */
    if (d->dar_en) {
      d->dar_folds      = field(w[44], 0, 3);
      d->dar_log2d      = field(w[44], 8, 4);
      d->dar_ratio      = w[45];
      d->dar_pm_base    = ((uint64_t)field(w[44], 16, 8) << 32) | w[46];
      d->dar_row_stride = w[47];
    }
  }
}

unsigned eu_fetch_bytes(unsigned desc_size) { return desc_size == EU_DESC_SIZE_LARGE ? 176 : 96; }

int eu_fetch_dar(const eu_desc_t *d) { return d->desc_size == EU_DESC_SIZE_LARGE && d->dar_en; }

void eu_desc_dar_cfg(const eu_desc_t *d, eu_dar_cfg *cfg) {
  cfg->folds      = d->dar_folds;
  cfg->log2d      = d->dar_log2d;
  cfg->fft_log2   = d->log2d;
  cfg->ratio      = d->dar_ratio;
  cfg->pm_base    = d->dar_pm_base;
  cfg->row_stride = d->dar_row_stride;
}

static uint32_t encode_cfar(const eu_cfar_cfg_t *cfg) {
  return EU_CFAR(cfg->p, cfg->g, cfg->nlog2, cfg->mode, cfg->k);
}

void eu_desc_encode(const eu_desc_t *d, uint32_t *w) {
  int large = d->desc_size == EU_DESC_SIZE_LARGE;
  memset(w, 0, (large ? EU_DESC_WORDS_LARGE : EU_DESC_WORDS) * sizeof(uint32_t));
  w[0] = EU_CTRL_PASS(d->pass) | (d->irq_en ? EU_CTRL_IRQ_EN : 0) | (d->ang_en ? EU_CTRL_ANG_EN : 0) |
         (d->cm_en ? EU_CTRL_CM_EN : 0) | (d->cm_init ? EU_CTRL_CM_INIT : 0) |
         (d->dar_en ? EU_CTRL_DAR_EN : 0) | (d->dc_bfp ? EU_CTRL_DC_BFP : 0) |
         (d->snap_en ? EU_CTRL_SNAP_EN : 0) | (d->peak_en ? EU_CTRL_PEAK_EN : 0) |
         (d->edge ? EU_CTRL_EDGE_ONESIDE : 0) | EU_CTRL_COMBINE(d->combine) |
         EU_CTRL_FFT_LOG2(d->log2d) | EU_CTRL_NCI_SHIFT(d->nci_shift);
  w[1]  = EU_GEOM(d->chan, d->stage_scale);
  w[2]  = EU_SPAN(d->range_start, d->range_count);
  w[3]  = EU_SPAN(d->rep_start, d->rep_count);
  w[4]  = d->rec_limit & 0xFFFFFu;
  w[5]  = encode_cfar(&d->dcfar);
  w[6]  = EU_SCALE(d->dcfar.m, d->dcfar.e);
  w[7]  = encode_cfar(&d->rcfar);
  w[8]  = EU_SCALE(d->rcfar.m, d->rcfar.e);
  w[9]  = EU_EDGE_SCALE(d->edge_m, d->edge_e, d->edge_k);
  w[10] = (uint32_t)((d->cube_base >> 32) & 0xFF) | (uint32_t)((d->dc_base >> 32) & 0xFF) << 8 |
          (uint32_t)((d->pm_base >> 32) & 0xFF) << 16 | (uint32_t)((d->rec_base >> 32) & 0xFF) << 24;
  w[11] = (uint32_t)((d->snap_base >> 32) & 0xFF) | (uint32_t)((d->win_base >> 32) & 0xFF) << 8;
  w[12] = (uint32_t)d->cube_base;
  w[13] = d->cube_chirp_stride;
  w[14] = d->cube_chan_stride;
  w[15] = (uint32_t)d->dc_base;
  w[16] = d->dc_range_stride;
  w[17] = d->dc_chan_stride;
  w[18] = (uint32_t)d->pm_base;
  w[19] = d->pm_row_stride;
  w[20] = (uint32_t)d->rec_base;
  w[21] = (uint32_t)d->snap_base;
  w[22] = d->snap_stride;
  w[23] = (uint32_t)d->win_base;
  if (large) {
    w[32] = EU_ANG(d->a_log2, d->rows, d->e_log2, d->az_scale, d->el_scale);
    w[33] = (uint32_t)d->tbl_base;
    w[34] = (uint32_t)((d->tbl_base >> 32) & 0xFF);
    w[36] = EU_CM(d->cm_wlog2, d->cm_comb);
    w[37] = EU_SCALE(d->cm_m, d->cm_e);
    w[38] = (uint32_t)d->cm_in_base;
    w[39] = (uint32_t)d->cm_out_base;
    w[40] = EU_CM_BASE_HI(d->cm_in_base >> 32, d->cm_out_base >> 32);
    w[41] = d->cm_row_stride;
    w[44] = EU_DAR(d->dar_folds, d->dar_log2d, d->dar_pm_base >> 32);
    w[45] = d->dar_ratio;
    w[46] = (uint32_t)d->dar_pm_base;
    w[47] = d->dar_row_stride;
  }
}

/* ---------------------------------------------------------------------------
 * Validation rules
 * --------------------------------------------------------------------------- */

static unsigned limit_log2d = 9;
static unsigned limit_p     = 64;

void eu_desc_limits(unsigned log2d_max, unsigned p_max) {
  limit_log2d = log2d_max;
  limit_p     = p_max;
}

unsigned eu_desc_log2d_max(void) { return limit_log2d; }
unsigned eu_desc_p_max(void) { return limit_p; }

static int cfar_fields_ok(const eu_cfar_cfg_t *c) {
  if (c->p < 2 || c->p > limit_p || c->g > 8 || c->mode > EU_MODE_SUM) return 0;
  if (c->mode == EU_MODE_SUM && (c->p % (1u << c->nlog2)) != 0) return 0;
  return 1;
}

static int rank_ok(unsigned mode, unsigned k, unsigned cells, unsigned nlog2) {
  if (mode == EU_MODE_OS || mode == EU_MODE_CM) return k >= 1 && k <= cells;
  if (mode == EU_MODE_SUM) return k >= 1 && k <= (cells >> nlog2);
  return 1;
}

unsigned eu_desc_validate(const eu_desc_t *d) {
  unsigned dsize  = 1u << (d->log2d & 15);
  int      dopp   = (d->pass & EU_PASS_DOPPLER) != 0;
  int      rng    = (d->pass & EU_PASS_RANGE) != 0;
  unsigned r      = d->range_count;
  unsigned dwidth = d->dcfar.p + d->dcfar.g;
  unsigned rwidth = d->rcfar.p + d->rcfar.g;

  if (d->pass == 0) return 1;
  if (d->log2d < 5 || d->log2d > limit_log2d) return 2;
  if (d->chan < 1 || d->chan > 256) return 3;
  if (r < 1 || r > 1024 || d->range_start + r > 1024) return 4;
  if (d->rep_start < d->range_start || d->rep_start + d->rep_count > d->range_start + r) return 5;
  if ((d->cube_base | d->cube_chirp_stride | d->cube_chan_stride) & 3u) return 6;
  if ((d->dc_base | d->dc_range_stride | d->dc_chan_stride | d->pm_base | d->pm_row_stride |
       d->rec_base | d->snap_base | d->snap_stride | d->win_base) & 15u)
    return 6;
  if (dopp) {
    if (!cfar_fields_ok(&d->dcfar)) return 7;
    if (2 * dwidth + 1 > dsize) return 8;
    if (!rank_ok(d->dcfar.mode, d->dcfar.k, 2 * d->dcfar.p, d->dcfar.nlog2)) return 9;
  }
  if (rng) {
    if (!cfar_fields_ok(&d->rcfar)) return 10;
    if (r < 2 * rwidth + 1) return 11;
    if (!rank_ok(d->rcfar.mode, d->rcfar.k, 2 * d->rcfar.p, d->rcfar.nlog2)) return 12;
    if (d->edge && !rank_ok(d->rcfar.mode, d->edge_k, d->rcfar.p, d->rcfar.nlog2)) return 13;
  }
  if (d->ang_en) {
    if (d->desc_size != EU_DESC_SIZE_LARGE) return 14;
    if (!rng) return 15;
    if (d->a_log2 < 3 || d->a_log2 > 7 || d->rows < 1 || d->rows > 16 ||
        (d->rows << d->a_log2) > 512 || d->e_log2 > 5 ||
        (d->e_log2 != 0 && (1u << d->e_log2) < d->rows))
      return 16;
    if (d->tbl_base & 15u) return 17;
  }
  if (d->cm_en) {
    if (d->desc_size != EU_DESC_SIZE_LARGE) return 18;
    if (!rng) return 19;
    if (d->cm_wlog2 < 1 || d->cm_wlog2 > 8 || d->cm_comb > EU_CM_COMB_ALONE) return 20;
    if ((d->cm_in_base | d->cm_out_base | d->cm_row_stride) & 15u) return 21;
    if ((uint64_t)d->cm_row_stride < 8ull * r) return 22;
  }
  if (d->dar_en) {
    if (d->desc_size != EU_DESC_SIZE_LARGE) return 23;
    if (!rng) return 24;
    if (d->dar_folds < 1 || d->dar_folds > 4) return 25;
    if (d->dar_ratio < 1 || d->dar_ratio > EU_DAR_RATIO_MAX) return 26;
    if (d->dar_log2d < 5 || d->dar_log2d > 9) return 27;
    if ((d->dar_pm_base | d->dar_row_stride) & 15u) return 28;
  }
  return 0;
}

/* ===========================================================================
 * Doppler cube layout
 * =========================================================================== */

uint64_t eu_dc_addr(const eu_desc_t *d, unsigned c, unsigned r, unsigned k) {
  uint64_t line = d->dc_base + (uint64_t)c * d->dc_chan_stride + (uint64_t)r * d->dc_range_stride;
  return line + (d->dc_bfp ? 4ull * (k >> 1) : 4ull * k);
}

uint64_t eu_dc_line_bytes(const eu_desc_t *d) { return (d->dc_bfp ? 2ull : 4ull) << d->log2d; }

uint32_t eu_dc_sample(const eu_mem_t *mem, const eu_desc_t *d, unsigned c, unsigned r,
                      unsigned k) {
  uint32_t word = eu_mem_rd32(mem, eu_dc_addr(d, c, r, k));
  return d->dc_bfp ? eu_bfp_decode(word, k & 1u) : word;
}

/* ===========================================================================
 * Doppler pass arithmetic
 * =========================================================================== */

int64_t eu_rhe(int64_t v, unsigned n) {
  if (n == 0) return v;
  int64_t q    = v >> n;
  int64_t rem  = v - q * ((int64_t)1 << n);
  int64_t half = (int64_t)1 << (n - 1);
  if (rem > half || (rem == half && (q & 1))) return q + 1;
  return q;
}

int32_t eu_sat16(int64_t v, uint64_t *sat) {
  if (v > 32767) {
    (*sat)++;
    return 32767;
  }
  if (v < -32768) {
    (*sat)++;
    return -32768;
  }
  return (int32_t)v;
}

void eu_twiddle(unsigned j, int32_t *cos_q, int32_t *sin_q) {
  double angle = 2.0 * M_PI * (double)j / 512.0;
  *cos_q       = (int32_t)lround(16384.0 * cos(angle));
  *sin_q       = (int32_t)lround(-16384.0 * sin(angle));
}

static int32_t sample_i(uint32_t s) { return (int16_t)(s & 0xFFFF); }
static int32_t sample_q(uint32_t s) { return (int16_t)(s >> 16); }
static uint32_t pack_sample(int32_t i, int32_t q) {
  return ((uint32_t)(uint16_t)i) | ((uint32_t)(uint16_t)q << 16);
}

static unsigned bitrev(unsigned v, unsigned bits) {
  unsigned r = 0;
  for (unsigned b = 0; b < bits; b++) r |= ((v >> b) & 1u) << (bits - 1 - b);
  return r;
}

void eu_fft_line(const uint32_t *x, const uint16_t *win, unsigned log2d, unsigned stage_scale,
                 uint32_t *out, uint64_t *sat) {
  int32_t  re[512], im[512];
  unsigned d = 1u << log2d;

  /* window, then bit-reversed placement */
  for (unsigned p = 0; p < d; p++) {
    unsigned m = bitrev(p, log2d);
    re[p]      = eu_sat16(eu_rhe((int64_t)sample_i(x[m]) * win[m], 15), sat);
    im[p]      = eu_sat16(eu_rhe((int64_t)sample_q(x[m]) * win[m], 15), sat);
  }

  eu_fft_stages(re, im, log2d, stage_scale, sat);
  for (unsigned k = 0; k < d; k++) out[k] = pack_sample(re[k], im[k]);
}

void eu_fft_stages(int32_t *re, int32_t *im, unsigned log2d, unsigned stage_scale,
                   uint64_t *sat) {
  static int     table_ready;
  static int32_t tw_c[256], tw_s[256];
  unsigned       d = 1u << log2d;

  if (!table_ready) {
    for (unsigned j = 0; j < 256; j++) eu_twiddle(j, &tw_c[j], &tw_s[j]);
    table_ready = 1;
  }

  for (unsigned s = 0; s < log2d; s++) {
    unsigned span  = 1u << s;
    unsigned shift = 14 + ((stage_scale >> s) & 1u);
    for (unsigned p = 0; p < d; p++) {
      if (p & span) continue;
      unsigned q  = p + span;
      unsigned j  = (p & (span - 1)) << (8 - s);
      int64_t  c  = tw_c[j];
      int64_t  dd = tw_s[j];
      int64_t  tr = (int64_t)re[q] * c - (int64_t)im[q] * dd;
      int64_t  ti = (int64_t)re[q] * dd + (int64_t)im[q] * c;
      int64_t  pr = (int64_t)re[p] * 16384;
      int64_t  pi = (int64_t)im[p] * 16384;
      re[p]       = eu_sat16(eu_rhe(pr + tr, shift), sat);
      im[p]       = eu_sat16(eu_rhe(pi + ti, shift), sat);
      re[q]       = eu_sat16(eu_rhe(pr - tr, shift), sat);
      im[q]       = eu_sat16(eu_rhe(pi - ti, shift), sat);
    }
  }
}

uint32_t eu_power(uint32_t s, unsigned nci_shift) {
  int64_t i = sample_i(s);
  int64_t q = sample_q(s);
  return (uint32_t)((uint64_t)(i * i + q * q) >> nci_shift);
}

/* ===========================================================================
 * CFAR
 * =========================================================================== */

/* Ascending insertion, so equal values keep no particular order */
static void insert_sorted(uint64_t *list, unsigned *count, uint64_t value) {
  unsigned i = *count;
  while (i > 0 && list[i - 1] > value) {
    list[i] = list[i - 1];
    i--;
  }
  list[i] = value;
  (*count)++;
}

static void add_groups(uint64_t *list, unsigned *count, const uint32_t *side, unsigned p,
                       unsigned n) {
  for (unsigned g = 0; g < p; g += n) {
    uint64_t sum = 0;
    for (unsigned j = 0; j < n; j++) sum += side[g + j];
    insert_sorted(list, count, sum);
  }
}

uint64_t eu_cfar_stat(unsigned mode, unsigned rank, unsigned nlog2, const uint32_t *lead,
                      const uint32_t *lag, unsigned p) {
  uint64_t sum_lead = 0, sum_lag = 0, list[128], z = 0;
  unsigned count = 0;
  unsigned n     = (mode == EU_MODE_SUM) ? (1u << nlog2) : 1u;

  for (unsigned j = 0; j < p; j++) {
    if (lead) sum_lead += lead[j];
    if (lag) sum_lag += lag[j];
  }

  switch (mode) {
    case EU_MODE_CA:
      return sum_lead + sum_lag;
    case EU_MODE_GO:
      if (lead && lag) return sum_lead > sum_lag ? sum_lead : sum_lag;
      return sum_lead + sum_lag;
    case EU_MODE_SO:
      if (lead && lag) return sum_lead < sum_lag ? sum_lead : sum_lag;
      return sum_lead + sum_lag;
    default:
      break;
  }

  if (lead) add_groups(list, &count, lead, p, n);
  if (lag) add_groups(list, &count, lag, p, n);
  if (rank < 1 || rank > count) {
    fprintf(stderr, "eu_cfar_stat: rank %u outside 1 to %u\n", rank, count);
    abort();
  }
  if (mode == EU_MODE_OS) return list[rank - 1];
  for (unsigned j = 0; j < rank; j++) z += list[j];
  return z;
}

int eu_cfar_decide(uint32_t x, uint64_t z, uint32_t m, uint32_t e) {
  unsigned __int128 lhs = (unsigned __int128)x << 26;
  unsigned __int128 rhs = ((unsigned __int128)m * z) << e;
  return lhs > rhs;
}

static const int32_t log_table[32] = {0,   11,  22,  33,  44,  54,  63,  73,  82,  92,  100,
                                      109, 118, 126, 134, 142, 150, 157, 165, 172, 179, 186,
                                      193, 200, 207, 213, 220, 226, 232, 238, 244, 250};

int32_t eu_log2q(uint64_t v) {
  int      e = 63 - __builtin_clzll(v);
  unsigned f = (unsigned)(((unsigned __int128)v << 5) >> e) & 31u;
  return 256 * e + log_table[f];
}

int32_t eu_margin(uint32_t x, uint64_t z, uint32_t m, uint32_t e) {
  uint64_t mz = (uint64_t)m * z;
  if (x == 0) return -32768;
  if (mz == 0) return 32767;
  int64_t margin = (int64_t)eu_log2q(x) - eu_log2q(mz) - 256 * ((int64_t)e - EU_SCALE_BIAS);
  if (margin > 32767) return 32767;
  if (margin < -32768) return -32768;
  return (int32_t)margin;
}

void eu_doppler_cfar_line(const uint32_t *power, unsigned d, const eu_cfar_cfg_t *cfg,
                          eu_cut_t *out) {
  uint32_t lead[64], lag[64];
  unsigned w = cfg->p + cfg->g;
  for (unsigned i = 0; i < d; i++) {
    for (unsigned j = 0; j < cfg->p; j++) {
      lead[j] = power[(i + d * 2 - w + j) % d];
      lag[j]  = power[(i + cfg->g + 1 + j) % d];
    }
    out[i].z         = eu_cfar_stat(cfg->mode, cfg->k, cfg->nlog2, lead, lag, cfg->p);
    out[i].decision  = eu_cfar_decide(power[i], out[i].z, cfg->m, cfg->e);
    out[i].one_sided = 0;
    out[i].margin    = eu_margin(power[i], out[i].z, cfg->m, cfg->e);
  }
}

/* Mirrored extension: a missing cell is the cell at the same place in the
 * opposite reference side, a fixed shift of P + 2G + 1. */
static uint32_t mirrored(const uint32_t *power, int r, int index, int p, int g) {
  if (index < 0) index += p + 2 * g + 1;
  if (index > r - 1) index -= p + 2 * g + 1;
  return power[index];
}

void eu_range_cfar_line(const uint32_t *power, unsigned r, const eu_desc_t *desc, eu_cut_t *out) {
  const eu_cfar_cfg_t *cfg = &desc->rcfar;
  uint32_t             lead[64], lag[64];
  int                  p = (int)cfg->p, g = (int)cfg->g, w = p + g;

  for (int i = 0; i < (int)r; i++) {
    int use_lead = 1, use_lag = 1;
    if (desc->edge) {
      if (i < w) {
        use_lead = 0;
      } else if (i > (int)r - 1 - w) {
        use_lag = 0;
      }
    }
    for (int j = 0; j < p; j++) {
      int li = i - w + j, gi = i + g + 1 + j;
      lead[j] = (use_lead) ? mirrored(power, (int)r, li, p, g) : 0;
      lag[j]  = (use_lag) ? mirrored(power, (int)r, gi, p, g) : 0;
    }
    eu_cut_t *cut  = &out[i];
    cut->one_sided = !(use_lead && use_lag);
    uint32_t m = cut->one_sided ? desc->edge_m : cfg->m;
    uint32_t e = cut->one_sided ? desc->edge_e : cfg->e;
    unsigned k = cut->one_sided ? desc->edge_k : cfg->k;
    cut->z = eu_cfar_stat(cfg->mode, k, cfg->nlog2, use_lead ? lead : NULL, use_lag ? lag : NULL,
                          (unsigned)p);
    cut->decision = eu_cfar_decide(power[i], cut->z, m, e);
    cut->margin   = eu_margin(power[i], cut->z, m, e);
  }
}

/* ===========================================================================
 * Clutter map
 * =========================================================================== */

uint64_t eu_cm_update(uint64_t m, uint32_t x, int wlog2, int init) {
  int64_t target = (int64_t)((uint64_t)(x & POWER_MAX) << 32);

  if (init) return (uint64_t)target;

  /* Both terms are below 2^63, so the difference fits and >> is a floor */
  int64_t mu   = (int64_t)(m & EU_CM_MU_MASK);
  int64_t diff = target - mu;
  return (uint64_t)(mu + (diff >> wlog2));
}

int eu_cm_decide(uint64_t m, uint32_t x, uint32_t scale_m, uint32_t scale_e) {
  uint64_t mu   = m & EU_CM_MU_MASK;
  uint64_t cell = x & POWER_MAX;

  if (mu == 0) return cell > 0;

  /* 16-bit mantissa of mu, truncated */
  int      top   = 63 - __builtin_clzll(mu);
  int      shift = top >= 15 ? top - 15 : 0;
  uint64_t mant  = mu >> shift;

  uint64_t product  = (uint64_t)(scale_m & 0xFFFFu) * mant;
  int      exponent = (int)(scale_e & 0x1Fu) + shift - 58;
  if (exponent >= 0) return (unsigned __int128)cell > ((unsigned __int128)product << exponent);
  return cell > (product >> -exponent);
}

void eu_cm_row_span(const eu_desc_t *d, unsigned k, int out, uint64_t *addr, uint64_t *bytes) {
  uint64_t base = out ? d->cm_out_base : d->cm_in_base;
  *addr         = base + (uint64_t)k * d->cm_row_stride + 8ull * d->range_start;
  *bytes        = 8ull * d->range_count;
}

uint64_t eu_cm_word(const eu_mem_t *mem, uint64_t base, uint32_t row_stride, unsigned k,
                    unsigned r) {
  uint64_t a = base + (uint64_t)k * row_stride + 8ull * r;
  return (uint64_t)eu_mem_rd32(mem, a) | ((uint64_t)eu_mem_rd32(mem, a + 4) << 32);
}

void eu_cm_set_word(eu_mem_t *mem, uint64_t base, uint32_t row_stride, unsigned k, unsigned r,
                    uint64_t word) {
  uint64_t a = base + (uint64_t)k * row_stride + 8ull * r;
  eu_mem_wr32(mem, a, (uint32_t)word);
  eu_mem_wr32(mem, a + 4, (uint32_t)(word >> 32));
}

/* ===========================================================================
 * Angle estimation
 * =========================================================================== */

void eu_ang_fft(const uint32_t *in, unsigned log2n, unsigned scale, uint32_t *out,
                uint64_t *sat) {
  int32_t  re[128], im[128];
  unsigned n = 1u << log2n;
  for (unsigned p = 0; p < n; p++) {
    unsigned m = bitrev(p, log2n);
    re[p]      = sample_i(in[m]);
    im[p]      = sample_q(in[m]);
  }
  eu_fft_stages(re, im, log2n, scale, sat);
  for (unsigned u = 0; u < n; u++) out[u] = pack_sample(re[u], im[u]);
}

uint16_t eu_ang_lq(uint64_t v) { return v == 0 ? EU_LQ_OF_ZERO : (uint16_t)eu_log2q(v); }

/* Exact complex product, each part rounded by shift and clipped */
static uint32_t cmul_round(uint32_t a, int32_t b_re, int32_t b_im, unsigned shift,
                           uint64_t *sat) {
  int64_t ar = sample_i(a), ai = sample_q(a);
  int64_t re = ar * b_re - ai * b_im;
  int64_t im = ar * b_im + ai * b_re;
  return pack_sample(eu_sat16(eu_rhe(re, shift), sat), eu_sat16(eu_rhe(im, shift), sat));
}

static uint64_t cpower(uint32_t s) {
  int64_t i = sample_i(s), q = sample_q(s);
  return (uint64_t)(i * i + q * q);
}

uint32_t eu_ang_input(uint32_t sample, uint32_t gain, uint32_t pos, unsigned k, unsigned log2d,
                      uint64_t *sat) {
  return eu_ang_input_v(sample, gain, pos, eu_dar_signed_bin(log2d, k), log2d, sat);
}

uint32_t eu_ang_input_v(uint32_t sample, uint32_t gain, uint32_t pos, int v, unsigned log2d,
                        uint64_t *sat) {
  int64_t theta = eu_rhe((int64_t)v * (int64_t)field(pos, 16, 12), log2d + 3) & 511;
  int32_t t_re, t_im;

  eu_twiddle((unsigned)(theta & 255), &t_re, &t_im);
  if (theta >= 256) {
    t_re = -t_re;
    t_im = -t_im;
  }
  uint32_t y = cmul_round(sample, sample_i(gain), sample_q(gain), 15, sat);
  return cmul_round(y, t_re, t_im, 14, sat);
}

void eu_ang_record(const eu_desc_t *d, const uint32_t *table, const uint32_t *samples,
                   unsigned k, eu_ang_res_t *res, uint64_t *sat) {
  eu_ang_record_fold(d, table, samples, k, 0, res, sat);
}

void eu_ang_record_fold(const eu_desc_t *d, const uint32_t *table, const uint32_t *samples,
                        unsigned k, int fold, eu_ang_res_t *res, uint64_t *sat) {
  int      v      = eu_dar_velocity(d->log2d, k, fold);
  unsigned a_cols = 1u << d->a_log2;
  unsigned e_pts  = 1u << d->e_log2;
  uint32_t grid[16][128], spec[16][128], z[32], zf[32];
  uint64_t pow_az[128], pow_el[32];

  if (d->rows > 16 || d->a_log2 > 7 || d->e_log2 > 5 || d->chan > 256) {
    fprintf(stderr, "eu_ang_record: grid %u x 2^%u, E 2^%u, C %u outside the model's arrays\n",
            d->rows, d->a_log2, d->e_log2, d->chan);
    abort();
  }
  memset(grid, 0, sizeof(grid));
  memset(res, 0, sizeof(*res));

  /* calibration, TDM rotation, scatter */
  for (unsigned c = 0; c < d->chan; c++) {
    uint32_t pos = table[2 * c + 1];
    unsigned col = field(pos, 0, 7), row = field(pos, 8, 4), en = field(pos, 15, 1);
    uint32_t y   = eu_ang_input_v(samples[c], table[2 * c], pos, v, d->log2d, sat);
    if (en && row < d->rows && col < a_cols) grid[row][col] = y;
  }

  /* azimuth FFTs and power */
  for (unsigned e = 0; e < d->rows; e++) eu_ang_fft(grid[e], d->a_log2, d->az_scale, spec[e], sat);
  unsigned u_best = 0;
  for (unsigned u = 0; u < a_cols; u++) {
    pow_az[u] = 0;
    for (unsigned e = 0; e < d->rows; e++) pow_az[u] += cpower(spec[e][u]);
    if (pow_az[u] > pow_az[u_best]) u_best = u;
  }

  /* elevation FFT and power */
  for (unsigned e = 0; e < e_pts; e++) z[e] = e < d->rows ? spec[e][u_best] : 0;
  eu_ang_fft(z, d->e_log2, d->el_scale, zf, sat);
  unsigned v_best = 0;
  for (unsigned v = 0; v < e_pts; v++) {
    pow_el[v] = cpower(zf[v]);
    if (pow_el[v] > pow_el[v_best]) v_best = v;
  }

  res->valid  = pow_az[u_best] != 0;
  res->az_bin = u_best;
  res->el_bin = v_best;
  res->lq[0]  = eu_ang_lq(pow_az[(u_best + a_cols - 1) % a_cols]);
  res->lq[1]  = eu_ang_lq(pow_az[u_best]);
  res->lq[2]  = eu_ang_lq(pow_az[(u_best + 1) % a_cols]);
  res->lq[3]  = eu_ang_lq(pow_el[(v_best + e_pts - 1) % e_pts]);
  res->lq[4]  = eu_ang_lq(pow_el[v_best]);
  res->lq[5]  = eu_ang_lq(pow_el[(v_best + 1) % e_pts]);
}

void eu_ang_words(const eu_ang_res_t *res, uint32_t w[4]) {
  w[0] = (res->az_bin & 0x7Fu) | ((res->el_bin & 0x1Fu) << 16) | (res->valid ? EU_REC_ANG_VALID : 0);
  w[1] = (uint32_t)res->lq[0] | ((uint32_t)res->lq[1] << 16);
  w[2] = (uint32_t)res->lq[2] | ((uint32_t)res->lq[3] << 16);
  w[3] = (uint32_t)res->lq[4] | ((uint32_t)res->lq[5] << 16);
}

/* ===========================================================================
 * Jobs
 * =========================================================================== */

typedef struct {
  eu_mem_t    *mem;
  eu_access_fn fn;
  void        *arg;
} job_ctx_t;

static uint32_t job_rd32(job_ctx_t *ctx, uint64_t addr, eu_acc_t tag, uint32_t index) {
  if (ctx->fn) ctx->fn(ctx->arg, addr & EU_MEM_ADDR_MASK, 4, 0, tag, index);
  return eu_mem_rd32(ctx->mem, addr);
}

static void job_wr32(job_ctx_t *ctx, uint64_t addr, uint32_t value, eu_acc_t tag, uint32_t index) {
  if (ctx->fn) ctx->fn(ctx->arg, addr & EU_MEM_ADDR_MASK, 4, 1, tag, index);
  eu_mem_wr32(ctx->mem, addr, value);
}

typedef struct {
  job_ctx_t *ctx;
  uint32_t   index;
} dar_ctx_t;

static uint32_t dar_rd32(void *arg, uint64_t addr) {
  dar_ctx_t *dar = arg;
  return job_rd32(dar->ctx, addr, EU_ACC_DAR, dar->index);
}

static uint32_t sat32(uint64_t v) { return v > U32_MAX_SAT ? (uint32_t)U32_MAX_SAT : (uint32_t)v; }

void eu_model_fetch(const eu_mem_t *mem, uint64_t desc_addr, unsigned desc_size,
                    eu_desc_t *desc) {
  uint32_t word[EU_DESC_WORDS_LARGE];
  unsigned words = desc_size == EU_DESC_SIZE_LARGE ? EU_DESC_WORDS_LARGE : EU_DESC_WORDS;
  for (unsigned i = 0; i < words; i++) word[i] = eu_mem_rd32(mem, desc_addr + 4 * i);
  eu_desc_decode_size(word, desc_size, desc);
}

/* ---------------------------------------------------------------------------
 * Doppler pass
 * --------------------------------------------------------------------------- */

static void doppler_pass(job_ctx_t *ctx, const eu_desc_t *d, eu_job_res_t *res) {
  unsigned  dsize = 1u << d->log2d;
  uint16_t  win[512];
  uint32_t  x[512], spec[512], acc[512];
  eu_cut_t  cut[512];
  uint64_t  fft_sat = 0, nci_sat = 0;
  uint64_t  clips[2][2] = {{0, 0}, {0, 0}};

  for (unsigned m = 0; m < dsize; m++) {
    uint64_t a = d->win_base + 2 * m;
    if (ctx->fn) ctx->fn(ctx->arg, a & EU_MEM_ADDR_MASK, 2, 0, EU_ACC_WIN, 0);
    win[m] = eu_mem_rd16(ctx->mem, a);
  }

  for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++) {
    memset(acc, 0, sizeof(acc));
    for (unsigned c = 0; c < d->chan; c++) {
      for (unsigned m = 0; m < dsize; m++) {
        uint64_t a = d->cube_base + (uint64_t)c * d->cube_chan_stride +
                     (uint64_t)m * d->cube_chirp_stride + 4ull * r;
        x[m] = job_rd32(ctx, a, EU_ACC_CUBE, 0);
      }
      eu_fft_line(x, win, d->log2d, d->stage_scale, spec, &fft_sat);
      for (unsigned k = 0; k < dsize; k++) {
        if (!d->dc_bfp) {
          job_wr32(ctx, eu_dc_addr(d, c, r, k), spec[k], EU_ACC_DC, 0);
        } else if (k & 1u) {
          unsigned clipped;
          uint32_t word = eu_bfp_encode_clipped(spec[k - 1], spec[k], &clipped);
          unsigned half = k >= dsize / 2;
          clips[half][0] += (clipped & 1u) + (clipped >> 1 & 1u);
          clips[half][1] += (clipped >> 2 & 1u) + (clipped >> 3 & 1u);
          job_wr32(ctx, eu_dc_addr(d, c, r, k), word, EU_ACC_DC, 0);
        }
        uint64_t sum = (uint64_t)acc[k] + eu_power(spec[k], d->nci_shift);
        if (sum > POWER_MAX) {
          sum = POWER_MAX;
          nci_sat++;
        }
        acc[k] = (uint32_t)sum;
      }
    }
    eu_doppler_cfar_line(acc, dsize, &d->dcfar, cut);
    for (unsigned k = 0; k < dsize; k++) {
      uint64_t a = d->pm_base + (uint64_t)k * d->pm_row_stride + 4ull * r;
      job_wr32(ctx, a, acc[k] | (cut[k].decision ? 0x80000000u : 0), EU_ACC_PM_WR, 0);
    }
  }
  res->fft_sat = sat32(fft_sat);
  res->nci_sat = sat32(nci_sat);
  for (unsigned half = 0; half < 2; half++)
    for (unsigned odd = 0; odd < 2; odd++) res->bfp_clips[half][odd] = sat32(clips[half][odd]);
}

/* ---------------------------------------------------------------------------
 * Range pass
 * --------------------------------------------------------------------------- */

static int combine(unsigned mode, int dflag, int rflag) {
  switch (mode) {
    case EU_COMBINE_AND:
      return dflag && rflag;
    case EU_COMBINE_OR:
      return dflag || rflag;
    case EU_COMBINE_DOPPLER:
      return dflag;
    default:
      return rflag;
  }
}

static int cm_combine(const eu_desc_t *d, int r10, int cmflag) {
  if (!d->cm_en || d->cm_init) return r10;
  switch (d->cm_comb) {
    case EU_CM_COMB_AND:
      return r10 && cmflag;
    case EU_CM_COMB_OR:
      return r10 || cmflag;
    default:
      return cmflag;
  }
}

static int is_peak(uint32_t *const *row, unsigned dsize, unsigned r, unsigned k, unsigned i) {
  uint32_t x    = row[k][i] & POWER_MAX;
  unsigned prev = (k + dsize - 1) % dsize, next = (k + 1) % dsize;
  for (int di = -1; di <= 1; di++) {
    int j = (int)i + di;
    if (j < 0 || j >= (int)r) continue;
    if (!(x > (row[prev][j] & POWER_MAX))) return 0;
    if (!(x >= (row[next][j] & POWER_MAX))) return 0;
  }
  if (i > 0 && !(x > (row[k][i - 1] & POWER_MAX))) return 0;
  if (i + 1 < r && !(x >= (row[k][i + 1] & POWER_MAX))) return 0;
  return 1;
}

static void range_pass(job_ctx_t *ctx, const eu_desc_t *d, eu_job_res_t *res) {
  unsigned  dsize = 1u << d->log2d;
  unsigned  r     = d->range_count;
  uint32_t *row[512];
  uint32_t  power[1024];
  eu_cut_t  cut[1024];
  uint64_t  dropped = 0, ang_sat = 0;
  uint32_t  index   = 0;
  uint32_t  table[512], gathered[256];
  int       gather  = d->snap_en || d->ang_en;
  uint64_t *map     = NULL;
  uint8_t   cmflag[1024];

  if (d->ang_en) {
    for (unsigned n = 0; n < 2 * d->chan; n++)
      table[n] = job_rd32(ctx, d->tbl_base + 4ull * n, EU_ACC_TBL, n);
  }

  for (unsigned k = 0; k < dsize; k++) {
    row[k] = malloc(r * sizeof(uint32_t));
    for (unsigned i = 0; i < r; i++) {
      uint64_t a = d->pm_base + (uint64_t)k * d->pm_row_stride + 4ull * (d->range_start + i);
      row[k][i]  = job_rd32(ctx, a, EU_ACC_PM_RD, k);
    }
  }

  /* in map, every word read before any is written */
  if (d->cm_en) {
    map = calloc((size_t)dsize * r, sizeof(uint64_t));
    for (unsigned k = 0; k < dsize && !d->cm_init; k++) {
      for (unsigned i = 0; i < r; i++) {
        uint64_t a = d->cm_in_base + (uint64_t)k * d->cm_row_stride + 8ull * (d->range_start + i);
        if (ctx->fn) ctx->fn(ctx->arg, a & EU_MEM_ADDR_MASK, 8, 0, EU_ACC_CM_RD, k);
        map[(size_t)k * r + i] =
            eu_cm_word(ctx->mem, d->cm_in_base, d->cm_row_stride, k, d->range_start + i);
      }
    }
  }

  for (unsigned k = 0; k < dsize; k++) {
    for (unsigned i = 0; i < r; i++) power[i] = row[k][i] & POWER_MAX;
    eu_range_cfar_line(power, r, d, cut);

    /* clutter-map flags and the out map row */
    memset(cmflag, 0, sizeof(cmflag));
    for (unsigned i = 0; d->cm_en && i < r; i++) {
      uint64_t mu   = map[(size_t)k * r + i];
      uint64_t next = eu_cm_update(mu, power[i], (int)d->cm_wlog2, (int)d->cm_init);
      uint64_t a    = d->cm_out_base + (uint64_t)k * d->cm_row_stride + 8ull * (d->range_start + i);
      cmflag[i]     = (uint8_t)eu_cm_decide(mu, power[i], d->cm_m, d->cm_e);
      if (ctx->fn) ctx->fn(ctx->arg, a & EU_MEM_ADDR_MASK, 8, 1, EU_ACC_CM_WR, k);
      eu_cm_set_word(ctx->mem, d->cm_out_base, d->cm_row_stride, k, d->range_start + i, next);
    }

    for (unsigned i = 0; i < r; i++) {
      unsigned rbin  = d->range_start + i;
      int      dflag = (row[k][i] >> 31) & 1;
      if (!cm_combine(d, combine(d->combine, dflag, cut[i].decision), cmflag[i])) continue;
      if (d->peak_en && !is_peak(row, dsize, r, k, i)) continue;
      if (rbin < d->rep_start || rbin >= d->rep_start + d->rep_count) continue;
      res->detections++;
      if (index >= d->rec_limit) {
        res->overflow = 1;
        dropped++;
        continue;
      }
      eu_dar_res fold = {0, 0, 0};
      if (d->dar_en) {
        eu_dar_cfg cfg;
        dar_ctx_t  dar = {ctx, index};
        eu_desc_dar_cfg(d, &cfg);
        eu_dar_resolve(&cfg, k, rbin, dar_rd32, &dar, &fold);
      }
      if (gather) {
        for (unsigned c = 0; c < d->chan; c++) {
          uint32_t word = job_rd32(ctx, eu_dc_addr(d, c, rbin, k), EU_ACC_GATHER, index);
          gathered[c]   = d->dc_bfp ? eu_bfp_decode(word, k & 1u) : word;
          if (d->snap_en)
            job_wr32(ctx, d->snap_base + (uint64_t)index * d->snap_stride + 4ull * c, gathered[c],
                     EU_ACC_SNAP, index);
        }
      }
      uint32_t w0 = (rbin & 0x3FFu) | ((k & 0x1FFu) << 16) | (dflag ? EU_REC_DFLAG : 0) |
                    (cut[i].decision ? EU_REC_RFLAG : 0) | (cut[i].one_sided ? EU_REC_EDGE : 0) |
                    (d->snap_en ? EU_REC_SNAP : 0) | (d->dar_en ? eu_dar_word0(&fold) : 0);
      uint32_t w3 = (uint32_t)((cut[i].z >> 32) & 0x3Fu) |
                    ((uint32_t)(uint16_t)(int16_t)cut[i].margin << 16);
      unsigned bytes = d->ang_en ? EU_REC_BYTES_ANG : EU_REC_BYTES;
      uint64_t a     = d->rec_base + (uint64_t)bytes * index;
      if (ctx->fn) ctx->fn(ctx->arg, a & EU_MEM_ADDR_MASK, bytes, 1, EU_ACC_REC, index);
      eu_mem_wr32(ctx->mem, a, w0);
      eu_mem_wr32(ctx->mem, a + 4, power[i]);
      eu_mem_wr32(ctx->mem, a + 8, (uint32_t)cut[i].z);
      eu_mem_wr32(ctx->mem, a + 12, w3);
      if (d->ang_en) {
        eu_ang_res_t ang;
        uint32_t     w[4];
        eu_ang_record_fold(d, table, gathered, k, fold.fold, &ang, &ang_sat);
        eu_ang_words(&ang, w);
        for (unsigned n = 0; n < 4; n++) eu_mem_wr32(ctx->mem, a + 16 + 4 * n, w[n]);
      }
      index++;
    }
  }
  res->records = index;
  res->dropped = sat32(dropped);
  res->ang_sat = sat32(ang_sat);
  for (unsigned k = 0; k < dsize; k++) free(row[k]);
  free(map);
}

/* ---------------------------------------------------------------------------
 * Descriptor handling
 * --------------------------------------------------------------------------- */

void eu_model_job(eu_mem_t *mem, uint64_t desc_addr, unsigned pass_mask, eu_job_res_t *res,
                  eu_access_fn fn, void *arg) {
  eu_model_job_size(mem, desc_addr, EU_DESC_SIZE_SMALL, pass_mask, res, fn, arg);
}

void eu_model_job_size(eu_mem_t *mem, uint64_t desc_addr, unsigned desc_size, unsigned pass_mask,
                       eu_job_res_t *res, eu_access_fn fn, void *arg) {
  job_ctx_t ctx   = {mem, fn, arg};
  unsigned  beats = eu_fetch_bytes(desc_size) / 16;
  eu_desc_t desc;

  memset(res, 0, sizeof(*res));
  if (fn) {
    for (unsigned b = 0; b < beats; b++)
      fn(arg, (desc_addr + 16 * b) & EU_MEM_ADDR_MASK, 16, 0, EU_ACC_FETCH, 0);
  }
  eu_model_fetch(mem, desc_addr, desc_size, &desc);
  if (fn && eu_fetch_dar(&desc))
    fn(arg, (desc_addr + EU_DESC_DAR) & EU_MEM_ADDR_MASK, 16, 0, EU_ACC_FETCH, 0);
  res->rule = eu_desc_validate(&desc);
  if (res->rule != 0) return;

  if ((desc.pass & pass_mask) & EU_PASS_DOPPLER) {
    doppler_pass(&ctx, &desc, res);
    res->passes |= EU_PASS_DOPPLER;
  }
  if ((desc.pass & pass_mask) & EU_PASS_RANGE) {
    range_pass(&ctx, &desc, res);
    res->passes |= EU_PASS_RANGE;
  }
}

void eu_model_cpl(eu_mem_t *mem, uint64_t desc_addr, unsigned code, const eu_job_res_t *res,
                  uint64_t err_addr, uint32_t err_info) {
  uint64_t a = desc_addr + EU_CPL_WORD;
  eu_mem_wr32(mem, a + 0x00, (code & 0xFFu) | (res->overflow ? EU_CPL_OVERFLOW : 0) |
                                 ((res->rule & 0xFFu) << 16) | EU_CPL_DONE);
  eu_mem_wr32(mem, a + 0x04, res->records);
  eu_mem_wr32(mem, a + 0x08, res->dropped);
  eu_mem_wr32(mem, a + 0x0C, res->fft_sat);
  eu_mem_wr32(mem, a + 0x10, res->nci_sat);
  eu_mem_wr32(mem, a + 0x14, (uint32_t)err_addr);
  eu_mem_wr32(mem, a + 0x18, err_info);
  eu_mem_wr32(mem, a + 0x1C, res->ang_sat);
}

void eu_model_ring(eu_mem_t *mem, uint64_t ring_base, unsigned ring_size, unsigned desc_size,
                   unsigned first, unsigned count) {
  for (unsigned n = 0; n < count; n++) {
    uint64_t     desc = ring_base + (uint64_t)desc_size * ((first + n) % ring_size);
    eu_job_res_t res;
    eu_model_job_size(mem, desc, desc_size, EU_PASS_BOTH, &res, NULL, NULL);
    eu_model_cpl(mem, desc, res.rule ? EU_CODE_CONFIG : EU_CODE_OK, &res, 0, 0);
  }
}
