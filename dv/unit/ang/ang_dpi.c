/* =============================================================================
 * ang_dpi.c : channel tables, samples and expected angle results
 * ============================================================================= */

#include <math.h>
#include <stdint.h>
#include <string.h>

#include "eu_model.h"

/* ---------------------------------------------------------------------------
 * Table and sample kinds, shared with tb_ang.sv
 * --------------------------------------------------------------------------- */

#define TBL_DUPLICATE 0x01u /* some channels reuse another channel's cell */
#define TBL_DISABLED  0x02u /* some channels have EN = 0 */
#define TBL_OUTSIDE   0x04u /* some channels lie outside the grid */
#define TBL_TDM       0x08u /* F_c of a TDM slot, or random, instead of 0 */
#define TBL_CAL       0x10u /* calibration with gain and phase errors */
#define TBL_RAIL_GAIN 0x20u /* some gains at -1.0 or at the rails */

enum {
  SMP_NOISE = 0, /* full-scale random words */
  SMP_SMALL,     /* low-level noise */
  SMP_TARGET,    /* one target at a random azimuth and elevation */
  SMP_RAILS,     /* parts drawn from -32768, 32767, 0 and -1 */
  SMP_ZERO,      /* every element zero */
  SMP_DELTA,     /* one populated cell, the rest zero: equal powers */
  SMP_CONST,     /* the same element on every channel */
  SMP_MIRROR,    /* a real cosine over the columns: equal powers at u and A - u */
  SMP_KINDS
};

#define MAX_CHAN 256

static uint64_t  rng_state = 1;
static eu_desc_t job_desc;
static uint32_t  job_table[2 * MAX_CHAN];

/* ---------------------------------------------------------------------------
 * Random numbers
 * --------------------------------------------------------------------------- */

static uint32_t draw(void)
{
  uint64_t z = (rng_state += 0x9E3779B97F4A7C15ull);
  z = (z ^ (z >> 30)) * 0xBF58476D1CE4E5B9ull;
  z = (z ^ (z >> 27)) * 0x94D049BB133111EBull;
  return (uint32_t)((z ^ (z >> 31)) >> 16);
}

/* uniform in [low, high] */
static int draw_range(int low, int high)
{
  return low + (int)(draw() % (uint32_t)(high - low + 1));
}

static double draw_unit(void)
{
  return (double)draw() / 4294967296.0;
}

static int clip16(double value)
{
  long rounded = lround(value);
  if (rounded > 32767) return 32767;
  if (rounded < -32768) return -32768;
  return (int)rounded;
}

static uint32_t pack(int re, int im)
{
  return ((uint32_t)(uint16_t)im << 16) | (uint16_t)re;
}

static int part_re(uint32_t word) { return (int16_t)(word & 0xffffu); }
static int part_im(uint32_t word) { return (int16_t)(word >> 16); }

static unsigned entry_row(unsigned c) { return (job_table[2 * c + 1] >> 8) & 0xfu; }
static unsigned entry_col(unsigned c) { return job_table[2 * c + 1] & 0x7fu; }
static unsigned entry_en(unsigned c) { return (job_table[2 * c + 1] >> 15) & 1u; }
static unsigned entry_frac(unsigned c) { return (job_table[2 * c + 1] >> 16) & 0xfffu; }

static int entry_in_grid(unsigned c)
{
  return entry_en(c) && entry_row(c) < job_desc.rows &&
         entry_col(c) < (1u << job_desc.a_log2);
}

/* ---------------------------------------------------------------------------
 * Job
 * --------------------------------------------------------------------------- */

void ang_seed(int seed)
{
  rng_state = 0x5EEDull * 1000003ull + (uint64_t)(uint32_t)seed;
}

/* Sets the job's geometry and draws its channel table */
void ang_job(int chan, int log2d, int a_log2, int rows, int e_log2, int az_scale, int el_scale,
             long long tbl_base, int flags)
{
  unsigned columns = 1u << a_log2;
  unsigned cells   = (unsigned)rows * columns;
  unsigned order[512];
  unsigned slots   = (unsigned)draw_range(2, 12);

  memset(&job_desc, 0, sizeof job_desc);
  job_desc.pass      = 2;
  job_desc.chan      = (unsigned)chan;
  job_desc.log2d     = (unsigned)log2d;
  job_desc.desc_size = 256;
  job_desc.ang_en    = 1;
  job_desc.a_log2    = (unsigned)a_log2;
  job_desc.rows      = (unsigned)rows;
  job_desc.e_log2    = (unsigned)e_log2;
  job_desc.az_scale  = (unsigned)az_scale;
  job_desc.el_scale  = (unsigned)el_scale;
  job_desc.tbl_base  = (uint64_t)tbl_base;

  /* cells in random order, reused once every cell has a channel */
  for (unsigned i = 0; i < cells; i++) order[i] = i;
  for (unsigned i = cells - 1; i > 0; i--) {
    unsigned j   = draw() % (i + 1);
    unsigned tmp = order[i];
    order[i]     = order[j];
    order[j]     = tmp;
  }

  for (unsigned c = 0; c < (unsigned)chan; c++) {
    unsigned cell = order[c % cells];
    unsigned row  = cell / columns;
    unsigned col  = cell % columns;
    unsigned en   = 1;
    unsigned frac = 0;
    int      g_re = 32767;
    int      g_im = 0;

    if ((flags & TBL_DUPLICATE) && c > 0 && draw_range(0, 5) == 0) {
      unsigned other = draw() % c;
      row = (job_table[2 * other + 1] >> 8) & 0xfu;
      col = job_table[2 * other + 1] & 0x7fu;
    }
    if ((flags & TBL_DISABLED) && draw_range(0, 7) == 0) en = 0;
    if ((flags & TBL_OUTSIDE) && draw_range(0, 7) == 0) {
      if (rows < 16 && (columns == 128 || draw_range(0, 1)))
        row = (unsigned)draw_range(rows, 15);
      else if (columns < 128)
        col = (unsigned)draw_range((int)columns, 127);
    }
    if (flags & TBL_TDM) {
      if (draw_range(0, 9) == 0)
        frac = draw() & 0xfffu;
      else
        frac = (4096u * ((c * slots) / (unsigned)chan)) / slots;
    }
    if (flags & TBL_CAL) {
      double gain  = 0.6 + 0.4 * draw_unit();
      double phase = (draw_unit() - 0.5) * 1.2;
      g_re         = clip16(32768.0 * gain * cos(phase));
      g_im         = clip16(32768.0 * gain * sin(phase));
    }
    if ((flags & TBL_RAIL_GAIN) && draw_range(0, 3) == 0) {
      static const int rails[4] = {-32768, 32767, 0, -32768};
      g_re = rails[draw() & 3u];
      g_im = rails[draw() & 3u];
    }

    job_table[2 * c]     = pack(g_re, g_im);
    job_table[2 * c + 1] = (frac << 16) | (en << 15) | (row << 8) | col;
  }
}

unsigned ang_table_word(int index)
{
  return job_table[index];
}

/* ---------------------------------------------------------------------------
 * Records
 * --------------------------------------------------------------------------- */

static void make_samples(int kind, unsigned k, int fold, uint32_t *samples)
{
  const double pi = acos(-1.0);
  unsigned     chan = job_desc.chan;
  unsigned     d    = 1u << job_desc.log2d;
  int          k_s  = (k < d / 2) ? (int)k : (int)k - (int)d;
  int          v    = k_s + fold * (int)d;

  for (unsigned c = 0; c < chan; c++) samples[c] = 0;

  switch (kind) {
  case SMP_NOISE:
    for (unsigned c = 0; c < chan; c++) samples[c] = draw();
    break;
  case SMP_SMALL:
    for (unsigned c = 0; c < chan; c++)
      samples[c] = pack(draw_range(-600, 600), draw_range(-600, 600));
    break;
  case SMP_TARGET: {
    /* Steering phase of the cell, less the TDM phase and the calibration
     * phase that the block removes, plus some noise */
    double az        = draw_unit();
    double el        = draw_unit() * 0.5;
    double amplitude = 2000.0 + 28000.0 * draw_unit();
    double noise     = amplitude * 0.05 * draw_unit();
    if (draw_range(0, 2) == 0) az = (double)draw_range(0, (1 << job_desc.a_log2) - 1) /
                                    (double)(1 << job_desc.a_log2);
    for (unsigned c = 0; c < chan; c++) {
      double g_re   = part_re(job_table[2 * c]);
      double g_im   = part_im(job_table[2 * c]);
      double phase  = 2.0 * pi * (az * entry_col(c) + el * entry_row(c));
      double tdm    = 2.0 * pi * (double)v * (double)entry_frac(c) / (4096.0 * (double)d);
      double g_arg  = (g_re == 0.0 && g_im == 0.0) ? 0.0 : atan2(g_im, g_re);
      double angle  = phase - tdm - g_arg;
      samples[c] = pack(clip16(amplitude * cos(angle) + noise * (draw_unit() - 0.5)),
                        clip16(amplitude * sin(angle) + noise * (draw_unit() - 0.5)));
    }
    break;
  }
  case SMP_RAILS: {
    static const int rails[4] = {-32768, 32767, 0, -1};
    for (unsigned c = 0; c < chan; c++) samples[c] = pack(rails[draw() & 3u], rails[draw() & 3u]);
    break;
  }
  case SMP_DELTA: {
    /* The last in-grid channel of a cell in column 0 and row 0 wins the cell;
     * a delta there transforms to equal values in every bin. */
    int chosen = -1;
    for (unsigned c = 0; c < chan; c++)
      if (entry_in_grid(c) && entry_row(c) == 0 && entry_col(c) == 0) chosen = (int)c;
    if (chosen < 0)
      for (unsigned c = 0; c < chan; c++)
        if (entry_in_grid(c)) chosen = (int)c;
    if (chosen >= 0) samples[chosen] = pack(draw_range(-20000, 20000), draw_range(-20000, 20000));
    break;
  }
  case SMP_CONST: {
    uint32_t word = pack(draw_range(-3000, 3000), draw_range(-3000, 3000));
    for (unsigned c = 0; c < chan; c++) samples[c] = word;
    break;
  }
  case SMP_MIRROR: {
    unsigned columns = 1u << job_desc.a_log2;
    unsigned bin     = (unsigned)draw_range(1, (int)columns - 1);
    double   amp     = 1000.0 + 20000.0 * draw_unit();
    for (unsigned c = 0; c < chan; c++)
      samples[c] = pack(clip16(amp * cos(2.0 * pi * bin * entry_col(c) / columns)), 0);
    break;
  }
  default:
    break;
  }
}

/* Draws the samples of one record at Doppler bin k and fold n and returns
 * the expected result as valid, az_bin, el_bin and the six Lq values, with
 * the record's clip count in sat. */
void ang_record(int k, int fold, int kind, uint32_t *samples, uint32_t *expect, int64_t *sat)
{
  eu_ang_res_t res;
  uint64_t     clips = 0;

  make_samples(kind, (unsigned)k, fold, samples);
  memset(&res, 0, sizeof res);
  eu_ang_record_fold(&job_desc, job_table, samples, (unsigned)k, fold, &res, &clips);

  expect[0] = res.valid;
  expect[1] = res.az_bin;
  expect[2] = res.el_bin;
  for (unsigned i = 0; i < 6; i++) expect[3 + i] = res.lq[i];
  *sat = (int64_t)clips;
}
