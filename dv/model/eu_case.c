/* =============================================================================
 * eu_case.c : named top-level test cases, expected image and comparison
 * ============================================================================= */

#include "eu_case.h"

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "eu_gen.h"
#include "eu_mc.h"
#include "eu_model.h"
#include "eu_regs.h"

#define MAX_PHASES   2
#define MAX_JOBS     2048
#define MAX_INJECT   256
#define MAX_KNOBS    24
#define MAX_WATCH    8
#define MAX_GROUPS   8
#define SHOW_MISMATCH 12
#define MAX_NEED     512
#define MAX_TRACKED  4096

/* ===========================================================================
 * Case state
 * =========================================================================== */

typedef struct {
  uint64_t base;
  unsigned size;
  unsigned count;
  unsigned desc_bytes;
} ring_t;

typedef struct {
  uint64_t addr;
  int      write;
  unsigned resp;
  /* DUT side */
  int      dut_fired;
  uint64_t dut_addr;
  unsigned dut_order;
  /* model side */
  int      model_fired;
  eu_acc_t tag;
  uint32_t index;
} inject_t;

/* Record and snapshot beats of a job whose write bursts were acknowledged
 * with OKAY. A job is tracked when its record and snapshot buffers overlap no
 * other job's, so every such beat belongs to it. */
typedef struct {
  int       tracked;
  unsigned  records;
  unsigned  snap_beats;
  uint8_t  *record;
  uint64_t *snapshot;
} acked_t;

typedef struct {
  unsigned  phase;
  unsigned  slot;
  uint64_t  desc_addr;
  eu_desc_t desc;
  unsigned  note;
  unsigned  plan;
  int       placed;
  unsigned  code;
  uint32_t  cpl_bursts;
  uint32_t  model_records;
  uint64_t  err_addr;
  uint32_t  err_info;
  uint64_t  words[EU_ACC_TAGS];
  uint32_t  perf_job;
  int       perf_valid;
  acked_t   acked;
} job_t;

typedef struct {
  char     key[24];
  int64_t  value;
} knob_t;

typedef struct {
  uint64_t lo;
  uint64_t hi;
  uint64_t hits;
} watch_t;

typedef enum { INV_NONE = 0, INV_SLICES, INV_SCALE } inv_kind_t;

typedef struct {
  unsigned job;
  unsigned k;
  unsigned r;
  int      strict;
} cell_t;

typedef struct {
  char       name[48];
  uint32_t   seed;
  eu_rng_t   rng;
  eu_mem_t  *init;
  eu_mem_t  *dut;
  eu_mem_t  *exp;
  eu_mem_t  *mask;
  uint64_t   next;
  ring_t     ring[MAX_PHASES];
  unsigned   phases;
  job_t      job[MAX_PHASES][MAX_JOBS];
  inject_t   inj[MAX_INJECT];
  unsigned   injects;
  unsigned   fire_order;
  knob_t     knob[MAX_KNOBS];
  unsigned   knobs;
  watch_t    watch[MAX_WATCH];
  unsigned   watches;
  inv_kind_t inv;
  unsigned   inv_group[MAX_GROUPS][8];
  unsigned   inv_groups;
  unsigned   inv_size;
  unsigned   inv_shift;
  uint64_t   work;
  int        step;
  int        perf_seen;
  int        explicit_status;
  int        (*post)(void);
  cell_t     need[MAX_NEED];
  unsigned   needs;
  unsigned   twin[2];
  uint32_t   exp_irq;
  uint32_t   exp_jobs;
  int        checked;
} case_t;

static case_t S;

static void track_free(void);
static void track_setup(void);

/* ===========================================================================
 * Utilities
 * =========================================================================== */

static uint64_t round_up(uint64_t v, uint64_t a) { return (v + a - 1) / a * a; }

static void set_knob(const char *key, int64_t value) {
  for (unsigned i = 0; i < S.knobs; i++) {
    if (strcmp(S.knob[i].key, key) == 0) {
      S.knob[i].value = value;
      return;
    }
  }
  if (S.knobs < MAX_KNOBS) {
    snprintf(S.knob[S.knobs].key, sizeof(S.knob[0].key), "%s", key);
    S.knob[S.knobs++].value = value;
  }
}

int64_t eu_case_knob(const char *key) {
  for (unsigned i = 0; i < S.knobs; i++) {
    if (strcmp(S.knob[i].key, key) == 0) return S.knob[i].value;
  }
  return 0;
}

/* Buffers are placed at a random 16-byte offset inside fresh pages, with an
 * untouched page between neighbours. */
static uint64_t alloc(uint64_t size) {
  uint64_t base = round_up(S.next, 4096) + 16 * eu_rng_below(&S.rng, 200);
  S.next        = base + size + 4096;
  return base;
}

/* A ring of 256-byte descriptors has the testbench write DESC_SIZE first */
static void new_ring_sized(unsigned phase, unsigned size, unsigned bytes) {
  char key[24];
  S.ring[phase].base       = round_up(alloc((uint64_t)size * bytes + 128), 128);
  S.ring[phase].size       = size;
  S.ring[phase].count      = 0;
  S.ring[phase].desc_bytes = bytes;
  S.next                   = S.ring[phase].base + (uint64_t)size * bytes + 4096;
  if (phase + 1 > S.phases) S.phases = phase + 1;
  snprintf(key, sizeof(key), "desc_size%u", phase);
  if (bytes != EU_DESC_SIZE_SMALL) set_knob(key, bytes);
}

static void new_ring(unsigned phase, unsigned size) {
  new_ring_sized(phase, size, EU_DESC_SIZE_SMALL);
}

static uint64_t slot_addr(unsigned phase, unsigned n) {
  return S.ring[phase].base + (uint64_t)S.ring[phase].desc_bytes * (n % S.ring[phase].size);
}

static unsigned desc_bytes(const eu_desc_t *d) {
  return d->desc_size == EU_DESC_SIZE_LARGE ? EU_DESC_SIZE_LARGE : EU_DESC_SIZE_SMALL;
}

/* Bytes of the descriptor fetch and of one record */
static unsigned fetch_bytes(const eu_desc_t *d) {
  return eu_fetch_bytes(desc_bytes(d));
}
static unsigned rec_bytes(const eu_desc_t *d) {
  return d->ang_en ? EU_REC_BYTES_ANG : EU_REC_BYTES;
}

static unsigned dsize(const eu_desc_t *d) { return 1u << d->log2d; }

/* ---------------------------------------------------------------------------
 * Descriptors and buffers
 * --------------------------------------------------------------------------- */

typedef struct {
  unsigned lo;         /* first range bin the buffers cover */
  unsigned hi;         /* one past the last */
  int      packed_pm;  /* power-map rows hold exactly the computed range */
  int      pad;        /* stride padding */
  unsigned cube_off;   /* cube base offset, multiple of 4 */
  unsigned records;    /* record capacity */
} layout_t;

static layout_t layout_for(const eu_desc_t *d) {
  layout_t l = {d->range_start, d->range_start + d->range_count, 0, 1, 0, 0};
  l.records  = d->rec_limit < 2048 ? d->rec_limit : 2048;
  return l;
}

static void set_cfar(eu_cfar_cfg_t *c, unsigned mode, unsigned p, unsigned g, unsigned nlog2,
                     unsigned k, double scale) {
  c->mode  = mode;
  c->p     = p;
  c->g     = g;
  c->nlog2 = nlog2;
  c->k     = k;
  eu_scale(scale, &c->m, &c->e);
}

/* Scales for a nominal false-alarm rate on exponential cells */
static double closed_scale(unsigned mode, unsigned p, unsigned k, double pfa) {
  const eu_mc_det_t det = {mode, p, 0, k};
  return eu_mc_closed_scale(&det, pfa);
}

static double ca_scale(unsigned p, double pfa) { return closed_scale(EU_MODE_CA, p, 1, pfa); }

static double os_scale(unsigned p, unsigned k, double pfa) {
  return closed_scale(EU_MODE_OS, p, k, pfa);
}

static eu_desc_t job_default(unsigned log2d, unsigned chan, unsigned rs, unsigned rc) {
  eu_desc_t d;
  memset(&d, 0, sizeof(d));
  d.pass        = EU_PASS_BOTH;
  d.irq_en      = 1;
  d.peak_en     = 1;
  d.combine     = EU_COMBINE_AND;
  d.log2d       = log2d;
  d.nci_shift   = 2;
  d.chan        = chan;
  d.stage_scale = 0x1FF;
  d.range_start = rs;
  d.range_count = rc;
  d.rep_start   = rs;
  d.rep_count   = rc;
  d.rec_limit   = 1024;
  unsigned dp   = 8, dg = 2;
  while (2 * (dp + dg) + 1 > (1u << log2d)) dp--;
  unsigned rp = 8, rg = 2;
  while (rc >= 5 && 2 * (rp + rg) + 1 > rc && rp > 2) rp--;
  set_cfar(&d.dcfar, EU_MODE_CA, dp, dg, 0, 1, ca_scale(dp, 1e-2));
  set_cfar(&d.rcfar, EU_MODE_CA, rp, rg, 0, 1, ca_scale(rp, 1e-2));
  eu_scale(ca_scale(rp, 1e-2) * 2.0, &d.edge_m, &d.edge_e);
  d.edge_k = 1;
  return d;
}

static void place(eu_desc_t *d, const layout_t *l) {
  unsigned n      = dsize(d);
  unsigned bins   = l->hi - l->lo;
  unsigned pad    = l->pad ? 1 : 0;
  uint64_t chirp  = 4ull * bins + 4ull * pad * (1 + eu_rng_below(&S.rng, 6));
  uint64_t chan   = chirp * n + 16ull * pad * eu_rng_below(&S.rng, 5);
  uint64_t area   = alloc(chan * d->chan + 64) + l->cube_off;
  d->cube_chirp_stride = (uint32_t)chirp;
  d->cube_chan_stride  = (uint32_t)chan;
  d->cube_base         = (area - 4ull * l->lo) & EU_MEM_ADDR_MASK;

  uint64_t drange     = 4ull * n + 16ull * pad * eu_rng_below(&S.rng, 3);
  uint64_t dchan      = drange * bins + 16ull * pad * eu_rng_below(&S.rng, 4);
  area                = alloc(dchan * d->chan);
  d->dc_range_stride  = (uint32_t)drange;
  d->dc_chan_stride   = (uint32_t)dchan;
  d->dc_base          = (area - drange * l->lo) & EU_MEM_ADDR_MASK;

  uint64_t row = l->packed_pm ? round_up(4ull * d->range_count, 16)
                              : round_up(4ull * bins, 16) + 16ull * pad * eu_rng_below(&S.rng, 3);
  area             = alloc(row * n + 32);
  d->pm_row_stride = (uint32_t)row;
  d->pm_base       = (area - (4ull * (l->packed_pm ? d->range_start : l->lo) & ~15ull)) &
                     EU_MEM_ADDR_MASK;

  d->rec_base    = alloc(16ull * (l->records + 1));
  d->snap_stride = (uint32_t)(round_up(4ull * d->chan, 16) + 16ull * pad * eu_rng_below(&S.rng, 2));
  d->snap_base   = alloc((uint64_t)d->snap_stride * (l->records + 1));
  d->win_base    = alloc(2ull * n);
}

/* The status words of a 256-byte descriptor keep the fill pattern */
static void write_desc(uint64_t addr, const eu_desc_t *d) {
  uint32_t w[EU_DESC_WORDS_LARGE];
  unsigned words = desc_bytes(d) == EU_DESC_SIZE_LARGE ? EU_DESC_WORDS_LARGE : EU_DESC_WORDS;
  eu_desc_encode(d, w);
  for (unsigned i = 0; i < words; i++)
    if (i < EU_DESC_WORDS || i >= EU_DESC_BYTES / 4) eu_mem_wr32(S.init, addr + 4 * i, w[i]);
}

static unsigned add_job(unsigned phase, const eu_desc_t *d) {
  unsigned n = S.ring[phase].count++;
  job_t   *j = &S.job[phase][n];
  memset(j, 0, sizeof(*j));
  j->phase     = phase;
  j->slot      = n % S.ring[phase].size;
  j->desc_addr = slot_addr(phase, n);
  j->desc      = *d;
  j->desc.desc_size = S.ring[phase].desc_bytes;
  d            = &j->desc;
  write_desc(j->desc_addr, d);
  if (eu_desc_validate(d) == 0) {
    uint64_t tiles = (uint64_t)(d->range_count + 15) / 16;
    uint64_t work  = 3000;
    if (d->pass & EU_PASS_DOPPLER) work += (uint64_t)d->range_count * dsize(d) * d->chan / 2 + tiles * d->chan * 400 + tiles * dsize(d) * 40;
    if (d->pass & EU_PASS_RANGE) work += (uint64_t)dsize(d) * (d->range_count + 300);
    S.work += work;
  }
  return n;
}

/* Cube, window and scene of one job */
static void fill_doppler_inputs(const eu_desc_t *d, const eu_scene_t *scene, eu_win_kind_t win,
                                unsigned lo, unsigned hi) {
  eu_gen_window(S.init, d->win_base, dsize(d), win);
  eu_gen_cube(S.init, &S.rng, d, lo, hi, scene);
}

static void fill_random(uint64_t addr, uint64_t bytes) {
  for (uint64_t i = 0; i < bytes; i += 4) {
    uint32_t v = (uint32_t)eu_rng_next(&S.rng);
    eu_mem_wr32(S.init, addr + i, v);
  }
}

/* Doppler cube contents for a range-only job with snapshots */
static void fill_dc(const eu_desc_t *d) {
  for (unsigned c = 0; c < d->chan; c++)
    for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++)
      fill_random(eu_dc_addr(d, c, r, 0), eu_dc_line_bytes(d));
}

static void standard_scene(eu_scene_t *s, const eu_desc_t *d, double noise, unsigned targets) {
  eu_scene_init(s, noise);
  eu_scene_random(s, &S.rng, d->range_start, d->range_start + d->range_count, dsize(d), targets,
                  2.0 * noise, 5.0 * noise);
  if (d->range_count > 8) {
    eu_scene_cluster(s, &S.rng, d->range_start + d->range_count / 3, dsize(d) / 4.0, 3, 3.0 * noise);
  }
}

/* Records of one job as the model sees them, on a copy of the inputs */
static unsigned dry_records(const eu_desc_t *d, uint32_t (*rec)[4], unsigned max,
                            eu_job_res_t *res_out) {
  eu_mem_t    *tmp  = eu_mem_new(EU_FILL_PATTERN);
  uint64_t     addr = 0xFF00000000ull;
  eu_desc_t    big  = *d;
  eu_job_res_t res;
  eu_mem_copy(tmp, S.init);
  big.rec_limit = 0xFFFFF;
  big.snap_en   = 0;
  uint32_t w[EU_DESC_WORDS];
  eu_desc_encode(&big, w);
  for (unsigned i = 0; i < EU_DESC_WORDS; i++) eu_mem_wr32(tmp, addr + 4 * i, w[i]);
  eu_model_job(tmp, addr, EU_PASS_BOTH, &res, NULL, NULL);
  unsigned n = res.records < max ? res.records : max;
  for (unsigned i = 0; i < n; i++)
    for (unsigned j = 0; j < 4; j++) rec[i][j] = eu_mem_rd32(tmp, d->rec_base + 16ull * i + 4 * j);
  if (res_out) *res_out = res;
  eu_mem_free(tmp);
  return res.records;
}

static void add_inject(uint64_t addr, int write, unsigned resp) {
  inject_t *in = &S.inj[S.injects++];
  memset(in, 0, sizeof(*in));
  in->addr  = addr & ~15ull & EU_MEM_ADDR_MASK;
  in->write = write;
  in->resp  = resp;
}

/* ===========================================================================
 * Cases
 * =========================================================================== */

static void case_ca_small(void) {
  eu_scene_t s;
  new_ring(0, 4);
  eu_desc_t d = job_default(5, 4, 100, 48);
  layout_t  l = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 1500);
  eu_scene_target(&s, 110, 5, 6000);
  eu_scene_target(&s, 125, 20, 4500);
  eu_scene_target(&s, 140, 29, 7000);
  eu_scene_target(&s, 147, 0, 5000);
  eu_scene_cluster(&s, &S.rng, 115, 12, 3, 4000);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);
}

static void case_go_so(void) {
  eu_scene_t s;
  new_ring(0, 4);
  eu_desc_t d = job_default(5, 4, 60, 48);
  d.dcfar.mode = EU_MODE_GO;
  d.rcfar.mode = EU_MODE_GO;
  layout_t l  = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 6);
  s.edge_bin  = 84;
  s.edge_gain = 3.0;
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);

  eu_desc_t so = d;
  so.dcfar.mode = EU_MODE_SO;
  so.rcfar.mode = EU_MODE_SO;
  eu_scale(ca_scale(so.rcfar.p, 1e-3) * 2.0, &so.rcfar.m, &so.rcfar.e);
  layout_t l2 = layout_for(&so);
  eu_desc_t tmp = so;
  place(&tmp, &l2);
  so.dc_base  = tmp.dc_base;
  so.dc_range_stride = tmp.dc_range_stride;
  so.dc_chan_stride  = tmp.dc_chan_stride;
  so.pm_base  = tmp.pm_base;
  so.pm_row_stride = tmp.pm_row_stride;
  so.rec_base = tmp.rec_base;
  add_job(0, &so);
}

static void case_fft_d32(void) {
  eu_scene_t s;
  new_ring(0, 4);
  eu_desc_t d  = job_default(5, 3, 7, 20);
  d.stage_scale = 0x0A;
  d.nci_shift   = 6;
  set_cfar(&d.dcfar, EU_MODE_CA, 4, 1, 0, 1, ca_scale(4, 1e-2));
  set_cfar(&d.rcfar, EU_MODE_CA, 6, 2, 0, 1, ca_scale(6, 1e-2));
  layout_t l = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 500);
  eu_scene_target(&s, 10, 3, 3000);
  eu_scene_target(&s, 18, 17.5, 9000);
  eu_scene_target(&s, 24, 31, 20000);
  fill_doppler_inputs(&d, &s, EU_WIN_LOUD, l.lo, l.hi);
  add_job(0, &d);
}

static void case_fft_d512(void) {
  eu_scene_t s;
  new_ring(0, 4);
  eu_desc_t d = job_default(9, 2, 64, 32);
  set_cfar(&d.dcfar, EU_MODE_CA, 32, 4, 0, 1, ca_scale(32, 1e-3));
  layout_t l = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 2500);
  eu_scene_target(&s, 70, 100, 3000);
  eu_scene_target(&s, 80, 511, 2500);
  eu_scene_target(&s, 90, 256, 4000);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);
}

static void case_partial_packed(void) {
  eu_scene_t s;
  new_ring(0, 4);
  eu_desc_t d = job_default(6, 2, 237, 40);
  set_cfar(&d.dcfar, EU_MODE_CA, 16, 2, 0, 1, ca_scale(16, 1e-2));
  set_cfar(&d.rcfar, EU_MODE_CA, 8, 3, 0, 1, ca_scale(8, 1e-2));
  layout_t l  = layout_for(&d);
  l.packed_pm = 1;
  place(&d, &l);
  standard_scene(&s, &d, 1500, 6);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);
}

static void case_unaligned_start(void) {
  eu_scene_t s;
  new_ring(0, 4);
  eu_desc_t d = job_default(5, 5, 493, 35);
  set_cfar(&d.rcfar, EU_MODE_CA, 10, 2, 0, 1, ca_scale(10, 1e-2));
  d.rep_start = 497;
  d.rep_count = 25;
  layout_t l  = layout_for(&d);
  l.cube_off  = 4;
  place(&d, &l);
  standard_scene(&s, &d, 1200, 6);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);
}

static void case_pass_select(void) {
  eu_scene_t s;
  new_ring(0, 8);

  /* Doppler only, then range only on its outputs with snapshots */
  eu_desc_t d0 = job_default(5, 4, 300, 40);
  d0.pass      = EU_PASS_DOPPLER;
  layout_t l0  = layout_for(&d0);
  place(&d0, &l0);
  standard_scene(&s, &d0, 1500, 7);
  fill_doppler_inputs(&d0, &s, EU_WIN_HANN, l0.lo, l0.hi);
  add_job(0, &d0);

  eu_desc_t d1 = d0;
  d1.pass      = EU_PASS_RANGE;
  d1.snap_en   = 1;
  d1.rec_base  = alloc(16 * 1025);
  d1.snap_base = alloc((uint64_t)d1.snap_stride * 1025);
  add_job(0, &d1);

  /* both passes on another cube */
  eu_desc_t d2 = job_default(6, 2, 40, 24);
  set_cfar(&d2.rcfar, EU_MODE_CA, 6, 1, 0, 1, ca_scale(6, 1e-2));
  layout_t l2 = layout_for(&d2);
  place(&d2, &l2);
  standard_scene(&s, &d2, 1500, 5);
  fill_doppler_inputs(&d2, &s, EU_WIN_RECT, l2.lo, l2.hi);
  add_job(0, &d2);

  /* range only from a supplied power map */
  eu_desc_t d3 = job_default(7, 3, 600, 64);
  d3.pass      = EU_PASS_RANGE;
  d3.combine   = EU_COMBINE_OR;
  layout_t l3  = layout_for(&d3);
  place(&d3, &l3);
  eu_scene_init(&s, 5000);
  eu_scene_random(&s, &S.rng, 600, 664, 128, 10, 100000, 400000);
  eu_gen_power_map(S.init, &S.rng, &d3, 600, 664, &s, 0.01, 0, 0);
  add_job(0, &d3);
}

/* Descriptors one past each validation limit, with valid ones at the limit */
static void case_config_fail(void) {
  eu_desc_t base = job_default(5, 1, 0, 25);
  set_cfar(&base.dcfar, EU_MODE_CA, 4, 1, 0, 1, ca_scale(4, 1e-2));
  set_cfar(&base.rcfar, EU_MODE_CA, 4, 1, 0, 1, ca_scale(4, 1e-2));
  new_ring(0, 64);

  uint64_t lo = round_up(S.next, 4096);
  S.next      = lo;
  layout_t  lp = layout_for(&base);
  eu_desc_t poison = base;
  place(&poison, &lp);
  S.watch[S.watches].lo = lo;
  S.watch[S.watches].hi = S.next;
  S.watches++;

  struct {
    unsigned rule;
    int      kind;
  } bad[] = {{1, 0},  {2, 1},  {2, 2},  {3, 3},  {3, 4},  {4, 5},  {4, 6},  {5, 7},
             {5, 8},  {6, 9},  {6, 10}, {6, 11}, {6, 12}, {7, 13}, {7, 14}, {7, 15},
             {7, 16}, {7, 17}, {8, 18}, {9, 19}, {9, 20}, {9, 21}, {10, 22}, {10, 23},
             {11, 24}, {12, 25}, {12, 26}, {13, 27}, {13, 28}, {3, 29}};
  for (unsigned i = 0; i < sizeof(bad) / sizeof(bad[0]); i++) {
    eu_desc_t d = poison;
    switch (bad[i].kind) {
      case 0: d.pass = 0; break;
      case 1: d.log2d = 4; break;
      case 2: d.log2d = 10; break;
      case 3: d.chan = 0; break;
      case 4: d.chan = 257; break;
      case 5: d.range_start = 1000; d.rep_start = 1000; d.rep_count = 1; break;
      case 6: d.range_count = 0; d.rep_count = 0; break;
      case 7: d.rep_start = d.range_start + 1; d.rep_count = d.range_count; break;
      case 8: d.range_start = 4; d.rep_start = 3; d.rep_count = 4; break;
      case 9: d.cube_base += 2; break;
      case 10: d.pm_row_stride += 8; break;
      case 11: d.snap_stride += 4; break;
      case 12: d.win_base += 8; break;
      case 13: d.dcfar.p = 65; break;
      case 14: d.dcfar.g = 9; break;
      case 15: d.dcfar.mode = 6; break;
      case 16: d.dcfar.mode = EU_MODE_SUM; d.dcfar.p = 6; d.dcfar.nlog2 = 2; d.dcfar.k = 1; break;
      case 17: d.dcfar.p = 1; break;
      case 18: d.dcfar.p = 14; d.dcfar.g = 2; break;
      case 19: d.dcfar.mode = EU_MODE_OS; d.dcfar.k = 2 * d.dcfar.p + 1; break;
      case 20: d.dcfar.mode = EU_MODE_SUM; d.dcfar.p = 8; d.dcfar.nlog2 = 1; d.dcfar.k = 9; break;
      case 21: d.dcfar.mode = EU_MODE_CM; d.dcfar.k = 0; break;
      case 22: d.rcfar.p = 1; break;
      case 23: d.rcfar.g = 9; break;
      case 24: d.rcfar.p = 11; d.rcfar.g = 2; break;
      case 25: d.rcfar.mode = EU_MODE_CM; d.rcfar.k = 2 * d.rcfar.p + 1; break;
      case 26: d.rcfar.mode = EU_MODE_SUM; d.rcfar.p = 8; d.rcfar.nlog2 = 2; d.rcfar.k = 5; break;
      case 27: d.edge = 1; d.rcfar.mode = EU_MODE_OS; d.rcfar.k = 3; d.edge_k = d.rcfar.p + 1; break;
      case 28: d.edge = 1; d.rcfar.mode = EU_MODE_SUM; d.rcfar.p = 8; d.rcfar.nlog2 = 1;
               d.rcfar.k = 4; d.edge_k = 5; break;
      default: d.chan = 300; d.cube_base += 1; break;
    }
    if (eu_desc_validate(&d) != bad[i].rule) {
      fprintf(stderr, "config_fail: variant %d gives rule %u, not %u\n", bad[i].kind,
              eu_desc_validate(&d), bad[i].rule);
      abort();
    }
    add_job(0, &d);
  }

  /* valid at each limit, each with its own buffers */
  for (int kind = 0; kind < 6; kind++) {
    eu_desc_t  d = base;
    eu_scene_t s;
    switch (kind) {
      case 0: d.dcfar.p = 13; d.dcfar.g = 2; break;
      case 1: d.rcfar.p = 10; d.rcfar.g = 2; break;
      case 2: d.pass = EU_PASS_DOPPLER; d.rcfar.p = 1; d.rcfar.g = 9; break;
      case 3: d.pass = EU_PASS_RANGE; d.dcfar.p = 65; d.dcfar.mode = 7; break;
      case 4: d.edge = 0; d.rcfar.mode = EU_MODE_OS; d.rcfar.k = 2 * d.rcfar.p; d.edge_k = 0; break;
      default: d.rcfar.mode = EU_MODE_CA; d.rcfar.k = 0; d.range_start = 999;
               d.rep_start = 999; d.rep_count = 25; break;
    }
    if (eu_desc_validate(&d) != 0) {
      fprintf(stderr, "config_fail: limit %d rejected by rule %u\n", kind, eu_desc_validate(&d));
      abort();
    }
    layout_t l = layout_for(&d);
    place(&d, &l);
    standard_scene(&s, &d, 1500, 3);
    if (d.pass & EU_PASS_DOPPLER) {
      fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
    } else {
      eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.3, 0, 0);
    }
    add_job(0, &d);
  }
}

static void case_apb_regs(void) {
  eu_scene_t s;
  new_ring(0, 2);
  eu_desc_t d = job_default(5, 1, 0, 24);
  layout_t  l = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 3);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);
  set_knob("apb_checks", 1);
}

static void case_reset_mid(void) {
  eu_scene_t s;
  new_ring(0, 4);
  eu_desc_t d = job_default(6, 4, 20, 48);
  layout_t  l = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 6);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);

  /* after the reset the same ring runs again and must match */
  S.ring[1] = S.ring[0];
  S.ring[1].count = 0;
  S.phases        = 2;
  add_job(1, &d);
  S.work *= 2;
  set_knob("reset_wbeats", 300);
}

static void case_err_ring(void) {
  eu_scene_t s;
  new_ring(0, 8);
  for (unsigned n = 0; n < 5; n++) {
    eu_desc_t d = job_default(5, 2, 32 * n + 3, 32);
    layout_t  l = layout_for(&d);
    place(&d, &l);
    standard_scene(&s, &d, 1500, 4);
    fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
    unsigned idx = add_job(0, &d);
    uint64_t desc = S.job[0][idx].desc_addr;
    switch (n) {
      case 0: /* data read: one cube element */
        add_inject(d.cube_base + 1ull * d.cube_chan_stride + 7ull * d.cube_chirp_stride +
                       4ull * (d.range_start + 5), 0, 2);
        break;
      case 1: /* data write: one Doppler-cube element */
        add_inject(d.dc_base + (uint64_t)(d.range_start + 20) * d.dc_range_stride + 12, 1, 3);
        break;
      case 2: /* descriptor fetch, first beat */
        add_inject(desc, 0, 2);
        break;
      case 4: /* last power-map row of the last tile, answered while the Doppler pass drains */
        add_inject(d.pm_base + 31ull * d.pm_row_stride + 4ull * (d.range_start + 31), 1, 2);
        break;
      default: /* completion write */
        add_inject(desc + EU_CPL_WORD, 1, 3);
        break;
    }
  }
}

static void case_err_records(void) {
  eu_scene_t s;
  uint32_t   rec[64][4];
  new_ring(0, 8);
  for (unsigned n = 0; n < 5; n++) {
    eu_desc_t d = job_default(6, 3, 100 + 50 * n, 40);
    d.pass      = EU_PASS_RANGE;
    d.snap_en   = (n == 1 || n == 2 || n == 4);
    d.peak_en   = 0;
    d.combine   = EU_COMBINE_OR;
    layout_t l  = layout_for(&d);
    place(&d, &l);
    eu_scene_init(&s, 3000);
    eu_scene_random(&s, &S.rng, l.lo, l.hi, 64, 12, 50000, 300000);
    eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.004, 0, 0);
    if (d.snap_en) fill_dc(&d);
    unsigned found = dry_records(&d, rec, 64, NULL);
    if (found < 8) {
      fprintf(stderr, "err_records: only %u detections in job %u\n", found, n);
      abort();
    }
    add_job(0, &d);
    unsigned r2 = EU_REC_RANGE(rec[2][0]), k2 = EU_REC_DOPPLER(rec[2][0]);
    switch (n) {
      case 0: add_inject(d.rec_base + 16 * 3, 1, 2); break;
      case 1:
        add_inject(d.dc_base + 1ull * d.dc_chan_stride + (uint64_t)r2 * d.dc_range_stride + 4ull * k2, 0, 3);
        break;
      case 2: add_inject(d.snap_base + 4ull * d.snap_stride, 1, 2); break;
      case 3: add_inject(d.pm_base + 5ull * d.pm_row_stride + 4ull * (d.range_start + 16), 0, 2); break;
      default: break;
    }
  }
}

static void case_abort_mid(void) {
  eu_scene_t s;
  new_ring(0, 4);
  eu_desc_t d = job_default(6, 8, 10, 64);
  layout_t  l = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 6);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);

  eu_desc_t d1 = job_default(5, 2, 200, 32);
  layout_t  l1 = layout_for(&d1);
  place(&d1, &l1);
  standard_scene(&s, &d1, 1500, 4);
  fill_doppler_inputs(&d1, &s, EU_WIN_HANN, l1.lo, l1.hi);
  add_job(0, &d1);
  set_knob("abort_wbeats", 1000);
}

static void case_overflow(void) {
  eu_scene_t s;
  uint32_t   rec[512][4];
  new_ring(0, 4);
  eu_desc_t d = job_default(6, 2, 400, 48);
  d.pass      = EU_PASS_RANGE;
  d.peak_en   = 0;
  d.combine   = EU_COMBINE_OR;
  layout_t l  = layout_for(&d);
  l.records   = 512;
  place(&d, &l);
  eu_scene_init(&s, 3000);
  eu_scene_random(&s, &S.rng, l.lo, l.hi, 64, 30, 50000, 300000);
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.02, 0, 0);
  unsigned found = dry_records(&d, rec, 512, NULL);

  /* the limit falls between two detections of one Doppler row */
  unsigned limit = 0;
  for (unsigned i = 1; i + 1 < found && i < 512; i++) {
    if (i > found / 3 && EU_REC_DOPPLER(rec[i][0]) == EU_REC_DOPPLER(rec[i - 1][0]) &&
        EU_REC_DOPPLER(rec[i][0]) == EU_REC_DOPPLER(rec[i + 1][0])) {
      limit = i;
      break;
    }
  }
  if (limit == 0) {
    fprintf(stderr, "overflow: no row with three detections (%u found)\n", found);
    abort();
  }
  d.rec_limit = limit;
  add_job(0, &d);

  eu_desc_t none = d;
  none.rec_limit = 0;
  none.rec_base  = alloc(64);
  add_job(0, &none);

  eu_desc_t exact = d;
  exact.rec_limit = found;
  exact.rec_base  = alloc(16ull * (found + 1));
  add_job(0, &exact);
}

static int post_snapshots(void) {
  const job_t *with = &S.job[0][S.twin[0]], *without = &S.job[0][S.twin[1]];
  uint32_t     records = eu_mem_rd32(S.dut, with->desc_addr + EU_CPL_REC_COUNT);
  if (!S.perf_seen) {
    printf("NOTE: no bus run, the cost of a gather is not measured\n");
    return 0;
  }
  if (!with->perf_valid || !without->perf_valid || records == 0) {
    printf("ERROR: no PERF_JOB reading for the snapshot twins (%d, %d) or no records (%u)\n",
           with->perf_valid, without->perf_valid, records);
    return 1;
  }
  double per = ((double)with->perf_job - (double)without->perf_job) / records;
  printf("SNAP: PERF_JOB %u cycles with snapshots and %u without, %u records of %u channels: "
         "%.0f cycles (%.2f us at 425 MHz) per gathered detection, read latency 120 to 200\n",
         with->perf_job, without->perf_job, records, with->desc.chan, per, per / 425.0);
  if (per <= 0) {
    printf("ERROR: snapshots cost no cycles\n");
    return 1;
  }
  return 0;
}

static void case_snapshots(void) {
  eu_scene_t     s;
  const unsigned chans[3] = {5, 8, 1};
  new_ring(0, 8);
  for (unsigned n = 0; n < 3; n++) {
    eu_desc_t d = job_default(5, chans[n], 150 + 40 * n, 32);
    d.snap_en   = 1;
    layout_t l  = layout_for(&d);
    l.pad       = (n == 1);
    place(&d, &l);
    standard_scene(&s, &d, 1500, 6);
    fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
    add_job(0, &d);
  }

  /* Range-only twins at 192 channels, with and without snapshots, for the
   * cost of a gather */
  eu_desc_t d = job_default(5, 192, 500, 40);
  d.pass      = EU_PASS_RANGE;
  d.peak_en   = 0;
  d.combine   = EU_COMBINE_OR;
  d.snap_en   = 1;
  layout_t l  = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 3000);
  eu_scene_random(&s, &S.rng, l.lo, l.hi, 32, 20, 50000, 300000);
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.002, 0, 0);
  fill_dc(&d);
  S.twin[0] = add_job(0, &d);

  eu_desc_t plain = d;
  plain.snap_en   = 0;
  plain.rec_base  = alloc(16ull * (l.records + 1));
  S.twin[1]       = add_job(0, &plain);
  S.post          = post_snapshots;

  /* one descriptor at a time, so PERF_JOB is read with nothing else running */
  S.step = 1;
  set_knob("step", 1);
  set_knob("rd_lat_min", 120);
  set_knob("rd_lat_max", 200);
}

/* Range-only jobs with targets on the first and last cells */
static void edge_jobs(unsigned edge) {
  eu_scene_t s;
  const struct {
    unsigned mode, p, g, nlog2, k, ke;
  } cfg[] = {{EU_MODE_CA, 8, 2, 0, 1, 1},   {EU_MODE_GO, 6, 1, 0, 1, 1},
             {EU_MODE_SO, 6, 1, 0, 1, 1},   {EU_MODE_OS, 8, 2, 0, 12, 6},
             {EU_MODE_CM, 8, 0, 0, 10, 5},  {EU_MODE_SUM, 8, 2, 1, 6, 3},
             {EU_MODE_SUM, 16, 3, 2, 8, 4}};
  new_ring(0, 8);
  for (unsigned n = 0; n < 7; n++) {
    eu_desc_t d = job_default(5, 2, 20 + 60 * n, 50);
    d.pass      = EU_PASS_RANGE;
    d.edge      = edge;
    d.combine   = (n & 1) ? EU_COMBINE_RANGE : EU_COMBINE_AND;
    double sc   = ca_scale(cfg[n].p, 1e-3);
    if (cfg[n].mode == EU_MODE_OS) sc = 6.0;
    if (cfg[n].mode == EU_MODE_CM || cfg[n].mode == EU_MODE_SUM) sc = 8.0 / cfg[n].k / (1u << cfg[n].nlog2);
    set_cfar(&d.rcfar, cfg[n].mode, cfg[n].p, cfg[n].g, cfg[n].nlog2, cfg[n].k, sc);
    eu_scale(cfg[n].mode <= EU_MODE_SO ? sc * 2.2 : sc * 1.7, &d.edge_m, &d.edge_e);
    d.edge_k   = cfg[n].ke;
    layout_t l = layout_for(&d);
    place(&d, &l);
    eu_scene_init(&s, 20000);
    unsigned lo = d.range_start, hi = lo + d.range_count;
    eu_scene_target(&s, lo, 3, 400000);
    eu_scene_target(&s, lo + 1, 9, 300000);
    eu_scene_target(&s, lo + 4, 20, 250000);
    eu_scene_target(&s, hi - 1, 5, 400000);
    eu_scene_target(&s, hi - 2, 14, 300000);
    eu_scene_target(&s, hi - 6, 27, 250000);
    s.edge_bin  = lo + 30;
    s.edge_gain = 4.0;
    eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.2, 0, 0);
    add_job(0, &d);
  }
}

static void case_edge_mirror(void) { edge_jobs(0); }
static void case_edge_oneside(void) { edge_jobs(1); }

static void case_ordered_modes(void) {
  eu_scene_t s;
  const struct {
    unsigned mode, p, g, nlog2, k;
    double   scale;
    unsigned quantum;
  } cfg[] = {{EU_MODE_OS, 16, 2, 0, 24, 5.0, 64},        {EU_MODE_CM, 16, 2, 0, 20, 0.35, 64},
             {EU_MODE_SUM, 16, 2, 0, 24, 0.3, 64},       {EU_MODE_SUM, 16, 1, 1, 8, 0.3, 64},
             {EU_MODE_SUM, 32, 2, 2, 16, 0.08, 1024},    {EU_MODE_SUM, 64, 0, 3, 10, 0.15, 4096},
             {EU_MODE_SUM, 64, 8, 3, 16, 0.07, 64},      {EU_MODE_OS, 64, 0, 0, 1, 1.3e6, 1},
             {EU_MODE_CA, 64, 0, 0, 1, -1.0, 1},          {EU_MODE_CM, 64, 4, 0, 128, 0.04, 16}};
  new_ring(0, 16);
  for (unsigned n = 0; n < sizeof(cfg) / sizeof(cfg[0]); n++) {
    eu_desc_t d = job_default(5, 1, 10 + 5 * n, 160);
    d.pass      = EU_PASS_RANGE;
    d.peak_en   = n & 1;
    d.combine   = (n % 3 == 0) ? EU_COMBINE_RANGE : EU_COMBINE_AND;
    set_cfar(&d.rcfar, cfg[n].mode, cfg[n].p, cfg[n].g, cfg[n].nlog2, cfg[n].k, cfg[n].scale);
    if (cfg[n].scale < 0) {
      d.rcfar.m = 1;
      d.rcfar.e = 0;
    }
    layout_t l = layout_for(&d);
    place(&d, &l);
    eu_scene_init(&s, 3000);
    s.quantum = cfg[n].quantum;
    eu_scene_random(&s, &S.rng, l.lo, l.hi, 32, 10, 60000, 200000);
    eu_scene_cluster(&s, &S.rng, l.lo + 70, 10, 4, 100000);
    if (cfg[n].mode == EU_MODE_OS && cfg[n].k == 1) {
      s.noise = 20;
      for (unsigned t = 0; t < s.targets; t++) s.target[t].amp = 2e9;
    }
    eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.3, 0, 0);
    add_job(0, &d);
  }

  /* ordered Doppler CFAR through both passes */
  eu_desc_t d = job_default(6, 2, 700, 32);
  set_cfar(&d.dcfar, EU_MODE_SUM, 16, 2, 2, 6, 0.25);
  set_cfar(&d.rcfar, EU_MODE_OS, 8, 1, 0, 12, 5.0);
  layout_t l = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 6);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);

  /* Sum_8 Doppler CFAR, four groups of eight */
  d = job_default(6, 2, 800, 32);
  set_cfar(&d.dcfar, EU_MODE_SUM, 16, 2, 3, 3, 0.25);
  set_cfar(&d.rcfar, EU_MODE_OS, 8, 1, 0, 12, 5.0);
  l = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 6);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);
}

/* One full job, four overlapping slices, then four Doppler-only jobs on
 * disjoint slices and four range-only jobs on overlapping ones. */
static void case_slices(void) {
  eu_scene_t s;
  const unsigned frame = 128, slice = 32;
  new_ring(0, 16);
  eu_desc_t full = job_default(5, 2, 0, frame);
  set_cfar(&full.rcfar, EU_MODE_CA, 8, 2, 0, 1, ca_scale(8, 1e-2));
  layout_t l = layout_for(&full);
  place(&full, &l);
  eu_scene_init(&s, 1500);
  eu_scene_random(&s, &S.rng, 0, frame, 32, 14, 3000, 8000);
  for (unsigned b = slice; b < frame; b += slice) {
    eu_scene_target(&s, b - 1, 4 + b / 8, 6000);
    eu_scene_target(&s, b, 9 + b / 8, 6000);
  }
  fill_doppler_inputs(&full, &s, EU_WIN_HANN, 0, frame);
  unsigned j0   = add_job(0, &full);
  unsigned over = full.rcfar.p + full.rcfar.g + 1;
  eu_desc_t slice_desc[4];

  for (unsigned i = 0; i < 4; i++) {
    eu_desc_t d  = full;
    unsigned  a  = i * slice, b = a + slice;
    unsigned  lo = a >= over ? a - over : 0;
    unsigned  hi = b + over <= frame ? b + over : frame;
    d.range_start = lo;
    d.range_count = hi - lo;
    d.rep_start   = a;
    d.rep_count   = slice;
    slice_desc[i] = d;
  }

  S.inv        = INV_SLICES;
  S.inv_groups = 3;
  S.inv_size   = 4;
  S.inv_group[0][0] = j0;

  /* four full jobs on overlapping slices */
  for (unsigned i = 0; i < 4; i++) {
    eu_desc_t d = slice_desc[i];
    d.rec_base  = alloc(16 * 1025);
    S.inv_group[1][i] = add_job(0, &d);
  }

  /* Doppler-only jobs on disjoint 16-aligned slices, then range-only jobs */
  for (unsigned i = 0; i < 4; i++) {
    eu_desc_t d   = full;
    d.pass        = EU_PASS_DOPPLER;
    d.range_start = i * slice;
    d.range_count = slice;
    d.rep_start   = i * slice;
    d.rep_count   = slice;
    add_job(0, &d);
  }
  for (unsigned i = 0; i < 4; i++) {
    eu_desc_t d = slice_desc[i];
    d.pass      = EU_PASS_RANGE;
    d.rec_base  = alloc(16 * 1025);
    S.inv_group[2][i] = add_job(0, &d);
  }
}

static void case_scale_inv(void) {
  eu_scene_t s;
  const unsigned shift = 5;
  const struct {
    unsigned mode, p, g, nlog2, k;
    double   scale;
  } cfg[] = {{EU_MODE_CA, 8, 2, 0, 1, 0.45},
             {EU_MODE_SUM, 16, 2, 1, 8, 0.28},
             {EU_MODE_OS, 12, 1, 0, 18, 5.0},
             {EU_MODE_GO, 8, 1, 0, 1, 1.0}};
  new_ring(0, 16);
  S.inv        = INV_SCALE;
  S.inv_shift  = shift;
  S.inv_size   = 2;
  S.inv_groups = 4;
  for (unsigned n = 0; n < 4; n++) {
    eu_desc_t d = job_default(5, 1, 50, 96);
    d.pass      = EU_PASS_RANGE;
    d.edge      = n & 1;
    set_cfar(&d.rcfar, cfg[n].mode, cfg[n].p, cfg[n].g, cfg[n].nlog2, cfg[n].k, cfg[n].scale);
    d.edge_k   = cfg[n].k / 2 ? cfg[n].k / 2 : 1;
    layout_t l = layout_for(&d);
    place(&d, &l);
    eu_scene_init(&s, 20000);
    eu_scene_random(&s, &S.rng, l.lo, l.hi, 32, 12, 200000, 900000);
    eu_rng_t saved = S.rng;
    eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.4, 0, shift + 1);
    S.inv_group[n][0] = add_job(0, &d);

    eu_desc_t scaled = d;
    layout_t  l2     = layout_for(&scaled);
    place(&scaled, &l2);
    S.rng = saved;
    eu_gen_power_map(S.init, &S.rng, &scaled, l2.lo, l2.hi, &s, 0.4, shift, shift + 1);
    S.inv_group[n][1] = add_job(0, &scaled);
  }
}

static void perf_case(unsigned log2d, unsigned chan, unsigned rs, unsigned rc, int check) {
  eu_scene_t s;
  new_ring(0, 2);
  eu_desc_t d = job_default(log2d, chan, rs, rc);
  set_cfar(&d.dcfar, EU_MODE_CA, 16, 2, 0, 1, ca_scale(16, 1e-3));
  set_cfar(&d.rcfar, EU_MODE_CA, 16, 2, 0, 1, ca_scale(16, 1e-3));
  d.nci_shift = 4;
  layout_t l  = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 12);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);
  set_knob("perf", check ? 1 : 2);
  set_knob("perf_samples", (int64_t)rc * (1u << log2d) * chan);
  set_knob("perf_rows", (rc + 15) / 16);
  set_knob("rd_lat_min", 120);
  set_knob("rd_lat_max", 200);
  set_knob("stall_pct", 10);
}

static void case_perf_aligned(void) { perf_case(7, 16, 0, 256, 1); }
static void case_perf_unaligned(void) { perf_case(7, 16, 237, 256, 1); }
static void case_perf_d512(void) { perf_case(9, 8, 16, 48, 0); }

/* ===========================================================================
 * Range edges, false alarms, aborts and errors
 * =========================================================================== */

/* Records of a job in one image that hold a range detection at (k, r) */
static int has_record(const eu_mem_t *mem, const eu_desc_t *d, uint32_t count, unsigned k,
                      unsigned r) {
  for (uint32_t i = 0; i < count; i++) {
    uint32_t w0 = eu_mem_rd32(mem, d->rec_base + 16ull * i);
    if (EU_REC_DOPPLER(w0) == k && EU_REC_RANGE(w0) == r && (w0 & EU_REC_RFLAG)) return 1;
  }
  return 0;
}

/* CA decision of a CUT with the mirror taken about the edge cell itself
 * (index -j read as j), which puts CUTs near an edge into their own estimate */
static int reflected_decision(const eu_desc_t *d, unsigned k, unsigned i) {
  const eu_cfar_cfg_t *c = &d->rcfar;
  int                  r = (int)d->range_count, w = (int)(c->p + c->g);
  uint64_t             z = 0;
  for (int j = 0; j < (int)c->p; j++) {
    int at[2] = {(int)i - w + j, (int)i + (int)c->g + 1 + j};
    for (int e = 0; e < 2; e++) {
      int x = at[e] < 0 ? -at[e] : at[e] > r - 1 ? 2 * (r - 1) - at[e] : at[e];
      z += eu_mem_rd32(S.init, d->pm_base + (uint64_t)k * d->pm_row_stride +
                                   4ull * (d->range_start + (unsigned)x)) & 0x7FFFFFFFu;
    }
  }
  uint32_t x = eu_mem_rd32(S.init, d->pm_base + (uint64_t)k * d->pm_row_stride +
                                       4ull * (d->range_start + i)) & 0x7FFFFFFFu;
  return eu_cfar_decide(x, z, c->m, c->e);
}

static int post_targets(void) {
  int      errors = 0;
  unsigned n      = 0;
  while (n < S.needs) {
    const job_t *j     = &S.job[0][S.need[n].job];
    uint32_t     count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    unsigned     total = 0, dut_found = 0, model_found = 0, reflected = 0;
    int          strict = S.need[n].strict;
    for (; n < S.needs && &S.job[0][S.need[n].job] == j; n++, total++) {
      reflected += reflected_decision(&j->desc, S.need[n].k, S.need[n].r - j->desc.range_start);
      int in_dut   = has_record(S.dut, &j->desc, count, S.need[n].k, S.need[n].r);
      int in_model = has_record(S.exp, &j->desc, j->model_records, S.need[n].k, S.need[n].r);
      dut_found += in_dut;
      model_found += in_model;
      if ((!in_dut || !in_model) && errors < SHOW_MISMATCH)
        printf("ERROR: descriptor %u: target at k=%u r=%u (index %u) missing from the %s records\n",
               j->slot, S.need[n].k, S.need[n].r, S.need[n].r - j->desc.range_start,
               !in_dut && !in_model ? "DUT and model" : !in_dut ? "DUT" : "model");
      errors += !in_dut || !in_model;
    }
    printf("edge targets, descriptor %u (P %u, G %u, R %u): %u of %u in the DUT records, %u in "
           "the model records, %u records in all, %u detected with the mirror about the edge cell\n",
           j->slot, j->desc.rcfar.p, j->desc.rcfar.g, j->desc.range_count, dut_found, total,
           model_found, count, reflected);

    /* The stimulus must tell the two mirrors apart where it is meant to. A
     * CA scale below 1 lets a lone target survive its own estimate, so point
     * targets at P = 16 cannot. */
    if (strict && reflected != 0) {
      printf("ERROR: descriptor %u: %u targets survive the mirror about the edge cell\n", j->slot,
             reflected);
      errors++;
    }
  }
  return errors;
}

/* Quiet exponential map with strong targets next to both range edges. Each
 * Doppler row holds one target per edge, at index 2 + (k mod span) from the
 * start and as far from the end. With a guard gain the target also fills its
 * own guard cells, which the mirror must keep out of the estimate as well. */
static void edge_self_job(unsigned p, unsigned g, unsigned rs, unsigned rc, unsigned span,
                          double guard_gain, int strict) {
  eu_scene_t  s;
  const double mean = 40000.0;
  eu_desc_t   d    = job_default(5, 1, rs, rc);
  d.pass           = EU_PASS_RANGE;
  d.edge           = 0;
  d.peak_en        = 0;
  d.combine        = EU_COMBINE_RANGE;
  set_cfar(&d.rcfar, EU_MODE_CA, p, g, 0, 1, ca_scale(p, 1e-4));
  layout_t l = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, mean);
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.0, 0, 0);
  unsigned job = add_job(0, &d);
  for (unsigned k = 0; k < dsize(&d); k++) {
    unsigned index[2] = {2 + k % span, rc - 3 - k % span};
    for (unsigned e = 0; e < 2; e++) {
      unsigned r   = rs + index[e];
      uint64_t row = d.pm_base + (uint64_t)k * d.pm_row_stride;
      for (unsigned x = r - (guard_gain > 0 ? g : 0); x <= r + (guard_gain > 0 ? g : 0); x++)
        eu_mem_wr32(S.init, row + 4ull * x, (uint32_t)((x == r ? 1000.0 : guard_gain) * mean));
      S.need[S.needs++] = (cell_t){job, k, r, strict};
    }
  }
}

static void case_edge_cut_self(void) {
  new_ring(0, 4);
  edge_self_job(4, 1, 100, 40, 1, 0.0, 1);
  edge_self_job(16, 2, 300, 80, 8, 0.0, 0);
  edge_self_job(16, 2, 500, 80, 8, 1200.0, 1);
  S.post = post_targets;
}

/* Requirement 5: Sum_2 with 16 cells per side and kn = 16 over about 10^6
 * exponential cells. The scale is the model's Monte Carlo multiplier for
 * Pfa = 10^-4 with 10^6 trials (alpha 24.07), which make model_report checks. */
#define FALSE_ALARM_MIN 60
#define FALSE_ALARM_MAX 140

static int post_false_alarm(void) {
  int      errors = 0;
  uint64_t cells = 0, dut_total = 0, model_total = 0;
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    const job_t *j       = &S.job[0][n];
    uint32_t     count   = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    uint32_t     dropped = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_DROPPED);
    cells += (uint64_t)dsize(&j->desc) * j->desc.range_count;
    dut_total += count;
    model_total += j->model_records;
    printf("false alarms, descriptor %u: %u in %u cells (model %u), %u dropped\n", j->slot, count,
           dsize(&j->desc) * j->desc.range_count, j->model_records, dropped);
    if (dropped != 0 || count != j->model_records) errors++;
  }
  int in_range = dut_total >= FALSE_ALARM_MIN && dut_total <= FALSE_ALARM_MAX;
  printf("%s: %llu false alarms in %llu cells (model %llu), required %d to %d\n",
         in_range && dut_total == model_total ? "FALSE ALARMS" : "ERROR: FALSE ALARMS",
         (unsigned long long)dut_total, (unsigned long long)cells,
         (unsigned long long)model_total, FALSE_ALARM_MIN, FALSE_ALARM_MAX);
  return errors + !in_range + (dut_total != model_total);
}

static void case_false_alarm(void) {
  eu_scene_t     s;
  const unsigned start[2] = {23, 41}, guard[2] = {0, 2};
  new_ring(0, 4);
  for (unsigned n = 0; n < 2; n++) {
    eu_desc_t d = job_default(9, 1, start[n], 977);
    d.pass      = EU_PASS_RANGE;
    d.edge      = 0;
    d.peak_en   = 0;
    d.combine   = EU_COMBINE_RANGE;
    d.rec_limit = 4096;
    set_cfar(&d.rcfar, EU_MODE_SUM, EU_FALSE_ALARM_P, guard[n], EU_FALSE_ALARM_NLOG2,
             EU_FALSE_ALARM_K, 1.0);
    d.rcfar.m  = EU_FALSE_ALARM_M;
    d.rcfar.e  = EU_FALSE_ALARM_E;
    layout_t l = layout_for(&d);
    place(&d, &l);
    eu_scene_init(&s, 1048576.0);
    eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.0, 0, 0);
    add_job(0, &d);
  }
  S.post = post_false_alarm;
}

/* A full job with enough detections for an abort in mid range pass */
static eu_desc_t flow_job(unsigned rs) {
  eu_scene_t   s;
  uint32_t     rec[16][4];
  eu_desc_t    d = job_default(5, 3, rs, 40);
  d.combine      = EU_COMBINE_OR;
  layout_t l     = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 14);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  if (dry_records(&d, rec, 16, NULL) < 6) {
    fprintf(stderr, "%s: fewer than 6 detections in the job at %u\n", S.name, rs);
    abort();
  }
  return d;
}

static void add_planned(const eu_desc_t *d, unsigned plan) {
  unsigned n       = add_job(0, d);
  S.job[0][n].plan = plan;
}

static void case_abort_phases(void) {
  const unsigned plans[] = {EU_PLAN_FETCH,   EU_PLAN_WINDOW, EU_PLAN_DOPPLER,
                            EU_PLAN_DRAIN,   EU_PLAN_BETWEEN, EU_PLAN_RANGE,
                            EU_PLAN_AFTER_CPL, EU_PLAN_IDLE};
  new_ring(0, 32);
  for (unsigned i = 0; i < sizeof(plans) / sizeof(plans[0]); i++) {
    eu_desc_t d = flow_job(40 * i + 5);
    add_planned(&d, plans[i]);

    /* the next descriptor must run as if nothing had happened */
    eu_desc_t next = flow_job(40 * i + 25);
    add_planned(&next, EU_PLAN_NONE);
  }
  S.step            = 1;
  S.explicit_status = 1;
  set_knob("step", 1);
  set_knob("rd_lat_min", 100);
  set_knob("rd_lat_max", 200);
  set_knob("wr_lat_min", 40);
  set_knob("wr_lat_max", 200);
}

static void case_abort_err(void) {
  eu_scene_t s;
  new_ring(0, 16);

  /* Doppler-cube write error, abort before and after its response */
  for (unsigned order = 0; order < 2; order++) {
    eu_desc_t d = job_default(6, 4, 100 + 200 * order, 48);
    layout_t  l = layout_for(&d);
    place(&d, &l);
    standard_scene(&s, &d, 1500, 6);
    fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
    add_planned(&d, order ? EU_PLAN_ERR_ABORT : EU_PLAN_ABORT_ERR);
    add_inject(d.dc_base + 2ull * d.dc_chan_stride + (uint64_t)(d.range_start + 30) * d.dc_range_stride +
                   4ull * 5,
               1, order ? 3 : 2);

    eu_desc_t next = flow_job(150 + 200 * order);
    add_planned(&next, EU_PLAN_NONE);
  }

  /* record write error with the abort ahead of its response */
  uint32_t  rec[64][4];
  eu_desc_t d = job_default(6, 3, 600, 40);
  d.pass      = EU_PASS_RANGE;
  d.peak_en   = 0;
  d.combine   = EU_COMBINE_OR;
  layout_t l  = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 3000);
  eu_scene_random(&s, &S.rng, l.lo, l.hi, 64, 12, 50000, 300000);
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.004, 0, 0);
  if (dry_records(&d, rec, 64, NULL) < 8) {
    fprintf(stderr, "abort_err: too few detections in the range-only job\n");
    abort();
  }
  add_planned(&d, EU_PLAN_ABORT_ERR);
  add_inject(d.rec_base + 16 * 3, 1, 2);

  eu_desc_t next = flow_job(700);
  add_planned(&next, EU_PLAN_NONE);

  S.step            = 1;
  S.explicit_status = 1;
  set_knob("step", 1);
  set_knob("wr_lat_min", 100);
  set_knob("wr_lat_max", 300);
}

#include "eu_case_corner.c"
#include "eu_case_random.c"
#include "eu_case_review.c"
#include "eu_case_cover.c"
#include "eu_case_sweep.c"
#include "eu_case_ang.c"
#include "eu_case_ang_abort.c"
#include "eu_case_ring4k.c"
#include "eu_case_cm.c"
#include "eu_case_cm_stress.c"
#include "eu_case_cm_close.c"
#include "eu_case_dar.c"
#include "eu_case_dar_err.c"
#include "eu_case_bfp.c"
#include "eu_case_dar_cov.c"
#include "eu_case_reduced.c"

typedef struct {
  const char *name;
  void (*build)(void);
} case_entry_t;

static const case_entry_t cases[] = {
    {"ca_small", case_ca_small},           {"go_so", case_go_so},
    {"fft_d32", case_fft_d32},             {"fft_d512", case_fft_d512},
    {"partial_packed", case_partial_packed}, {"unaligned_start", case_unaligned_start},
    {"pass_select", case_pass_select},     {"config_fail", case_config_fail},
    {"apb_regs", case_apb_regs},           {"reset_mid", case_reset_mid},
    {"err_ring", case_err_ring},           {"err_records", case_err_records},
    {"abort_mid", case_abort_mid},         {"overflow", case_overflow},
    {"snapshots", case_snapshots},         {"edge_mirror", case_edge_mirror},
    {"edge_oneside", case_edge_oneside},   {"ordered_modes", case_ordered_modes},
    {"slices", case_slices},               {"scale_inv", case_scale_inv},
    {"perf_aligned", case_perf_aligned},   {"perf_unaligned", case_perf_unaligned},
    {"perf_d512", case_perf_d512},         {"edge_cut_self", case_edge_cut_self},
    {"abort_err", case_abort_err},         {"false_alarm", case_false_alarm},
    {"abort_phases", case_abort_phases},
    {"doppler_wrap", case_doppler_wrap},   {"tie_sums", case_tie_sums},
    {"overflow_tile", case_overflow_tile}, {"abort_writes", case_abort_writes},
    {"err_writes", case_err_writes},       {"win_load", case_win_load},
    {"frame", case_frame},                 {"random", case_random},
    {"abort_aw_held", case_abort_aw_held}, {"row_runs", case_row_runs},
    {"abort_window", case_abort_window},
    {"range_cross", case_range_cross},     {"range_cross_both", case_range_cross_both},
    {"abort_states", case_abort_states},   {"snap_hold", case_snap_hold},
    {"abort_sweep", case_abort_sweep},     {"err_last_write", case_err_last_write},
    {"ang_formats", case_ang_formats},     {"ang_grids", case_ang_grids},
    {"ang_modes", case_ang_modes},         {"ang_table", case_ang_table},
    {"ang_latency", case_ang_latency},     {"ang_errors", case_ang_errors},
    {"ang_overflow", case_ang_overflow},   {"ang_reset", case_ang_reset},
    {"ang_abort_sweep", case_ang_abort_sweep}, {"ang_random", case_ang_random},
    {"ang_perf", case_ang_perf},           {"ang_perf_fixed", case_ang_perf_fixed},
    {"ang_perf_wide", case_ang_perf_wide}, {"ang_abort_engine", case_ang_abort_engine},
    {"ang_ring_4k", case_ang_ring_4k},
    {"cm_frames", case_cm_frames},         {"cm_inplace", case_cm_inplace},
    {"cm_comb", case_cm_comb},             {"cm_edges", case_cm_edges},
    {"cm_ang", case_cm_ang},               {"cm_overflow", case_cm_overflow},
    {"cm_errors", case_cm_errors},         {"cm_abort_sweep", case_cm_abort_sweep},
    {"cm_switch", case_cm_switch},         {"cm_slices", case_cm_slices},
    {"cm_d32_peak", case_cm_d32_peak},     {"cm_validation", case_cm_validation},
    {"cm_reset", case_cm_reset},           {"cm_perf", case_cm_perf},
    {"cm_false_alarm", case_cm_false_alarm}, {"cm_random", case_cm_random},
    {"cm_stall", case_cm_stall},           {"cm_stall_snap", case_cm_stall_snap},
    {"cm_stall_err", case_cm_stall_err},   {"cm_stall_rows", case_cm_stall_rows},
    {"cm_err_sweep", case_cm_err_sweep},   {"cm_comb_odd", case_cm_comb_odd}, {"dc_drain", case_dc_drain},
    {"dar_folds", case_dar_folds},         {"dar_ratio", case_dar_ratio},
    {"dar_wrap", case_dar_wrap},           {"dar_hits", case_dar_hits},
    {"dar_features", case_dar_features},   {"dar_ang12", case_dar_ang12},
    {"dar_limit", case_dar_limit},         {"dar_slices", case_dar_slices},
    {"dar_scale", case_dar_scale},         {"dar_random", case_dar_random},
    {"dar_validation", case_dar_validation}, {"dar_err_sweep", case_dar_err_sweep},
    {"dar_abort_sweep", case_dar_abort_sweep}, {"dar_reset", case_dar_reset},
    {"dar_perf", case_dar_perf},
    {"bfp_d32", case_bfp_d32},             {"bfp_d64", case_bfp_d64},
    {"bfp_d128", case_bfp_d128},           {"bfp_d256", case_bfp_d256},
    {"bfp_d512", case_bfp_d512},           {"bfp_snap", case_bfp_snap},
    {"bfp_ang", case_bfp_ang},             {"bfp_snap_ang", case_bfp_snap_ang},
    {"bfp_dar", case_bfp_dar},             {"bfp_cm", case_bfp_cm},
    {"bfp_chain", case_bfp_chain},         {"bfp_mismatch", case_bfp_mismatch},
    {"bfp_mismatch_err", case_bfp_mismatch_err}, {"bfp_slices", case_bfp_slices},
    {"bfp_abort_sweep", case_bfp_abort_sweep}, {"bfp_err_sweep", case_bfp_err_sweep},
    {"bfp_reset", case_bfp_reset},         {"bfp_fft_sat", case_bfp_fft_sat},
    {"perf_bfp_aligned", case_perf_bfp_aligned},
    {"perf_bfp_unaligned", case_perf_bfp_unaligned},
    {"dar_abort_states", case_dar_abort_states}, {"dar_abort_ahead", case_dar_abort_ahead},
    {"dar_err_states", case_dar_err_states}, {"dar_fetch_err", case_dar_fetch_err},
    {"bfp_dar_beats", case_bfp_dar_beats},
    {"reduced_ca", case_reduced_ca},       {"reduced_ca_d64", case_reduced_ca_d64},
    {"reduced_ring", case_reduced_ring}};

const char *eu_case_name(unsigned index) {
  return index < sizeof(cases) / sizeof(cases[0]) ? cases[index].name : NULL;
}

/* ===========================================================================
 * Build
 * =========================================================================== */

static void free_images(void) {
  eu_mem_free(S.init);
  eu_mem_free(S.dut);
  eu_mem_free(S.exp);
  eu_mem_free(S.mask);
}

int eu_case_build(const char *name, uint32_t seed) {
  const case_entry_t *entry = NULL;
  for (unsigned i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    if (strcmp(cases[i].name, name) == 0) entry = &cases[i];
  }
  if (entry == NULL) {
    fprintf(stderr, "eu_case: no case named '%s'\n", name);
    return -1;
  }
  free_images();
  track_free();
  memset(&S, 0, sizeof(S));
  snprintf(S.name, sizeof(S.name), "%s", name);
  S.seed = seed;
  eu_rng_seed(&S.rng, ((uint64_t)seed << 20) ^ 0x5eed0000ull ^ (uint64_t)(entry - cases));
  S.init = eu_mem_new(EU_FILL_PATTERN);
  S.dut  = eu_mem_new(EU_FILL_PATTERN);
  S.exp  = eu_mem_new(EU_FILL_PATTERN);
  S.mask = eu_mem_new(EU_FILL_ZERO);
  S.next = ((uint64_t)(1 + eu_rng_below(&S.rng, 0xFE)) << 32) + 0x10000000ull * eu_rng_below(&S.rng, 15);
  set_knob("rd_lat_min", 30);
  set_knob("rd_lat_max", 120);
  set_knob("wr_lat_min", 10);
  set_knob("wr_lat_max", 200);
  set_knob("stall_pct", 20);
  entry->build();
  track_setup();
  set_knob("budget", (int64_t)(S.work * 4 + 200000));
  eu_mem_copy(S.dut, S.init);
  return 0;
}

unsigned  eu_case_phases(void) { return S.phases; }
uint64_t  eu_case_ring_base(unsigned phase) { return phase < S.phases ? S.ring[phase].base : 0; }
unsigned  eu_case_ring_size(unsigned phase) { return phase < S.phases ? S.ring[phase].size : 0; }
unsigned  eu_case_ring_count(unsigned phase) { return phase < S.phases ? S.ring[phase].count : 0; }
unsigned  eu_case_ring_desc(unsigned phase) {
  return phase < S.phases ? S.ring[phase].desc_bytes : EU_DESC_SIZE_SMALL;
}
eu_mem_t *eu_case_dut(void) { return S.dut; }
eu_mem_t *eu_case_init(void) { return S.init; }

/* ===========================================================================
 * DUT-side hooks
 * =========================================================================== */

unsigned eu_case_err_read(uint64_t addr) {
  addr &= EU_MEM_ADDR_MASK & ~15ull;
  for (unsigned i = 0; i < S.injects; i++) {
    inject_t *in = &S.inj[i];
    if (!in->write && !in->dut_fired && in->addr == addr) {
      in->dut_fired = 1;
      in->dut_addr  = addr;
      in->dut_order = ++S.fire_order;
      return in->resp;
    }
  }
  return 0;
}

unsigned eu_case_err_write(uint64_t addr, unsigned beats) {
  addr &= EU_MEM_ADDR_MASK;
  for (unsigned i = 0; i < S.injects; i++) {
    inject_t *in = &S.inj[i];
    if (in->write && !in->dut_fired && in->addr >= addr && in->addr < addr + 16ull * beats) {
      in->dut_fired = 1;
      in->dut_addr  = addr;
      in->dut_order = ++S.fire_order;
      return in->resp;
    }
  }
  return 0;
}

void eu_case_access(uint64_t addr, int write) {
  (void)write;
  for (unsigned i = 0; i < S.watches; i++) {
    if (addr + 16 > S.watch[i].lo && addr < S.watch[i].hi) S.watch[i].hits++;
  }
}

void eu_case_burst(uint64_t addr, unsigned beats) {
  (void)beats;
  for (unsigned p = 0; p < S.phases; p++)
    for (unsigned n = 0; n < S.ring[p].count; n++)
      if (S.job[p][n].desc_addr + EU_CPL_WORD == addr) S.job[p][n].cpl_bursts++;
}

/* ---------------------------------------------------------------------------
 * Acknowledged record and snapshot writes
 * --------------------------------------------------------------------------- */

static uint64_t snap_span(const eu_desc_t *d, unsigned records) {
  return d->snap_en ? (uint64_t)d->snap_stride * records : 0;
}

static int spans_meet(uint64_t a, uint64_t alen, uint64_t b, uint64_t blen) {
  return alen && blen && a < b + blen && b < a + alen;
}

static void track_free(void) {
  for (unsigned p = 0; p < MAX_PHASES; p++)
    for (unsigned n = 0; n < MAX_JOBS; n++) {
      free(S.job[p][n].acked.record);
      free(S.job[p][n].acked.snapshot);
    }
}

static void track_setup(void) {
  for (unsigned p = 0; p < S.phases; p++) {
    for (unsigned n = 0; n < S.ring[p].count; n++) {
      job_t           *j = &S.job[p][n];
      const eu_desc_t *d = &j->desc;
      acked_t         *a = &j->acked;
      if (eu_desc_validate(d) != 0 || !(d->pass & EU_PASS_RANGE)) continue;
      a->records    = d->rec_limit < MAX_TRACKED ? d->rec_limit : MAX_TRACKED;
      a->snap_beats = d->snap_en ? (4 * d->chan + 15) / 16 : 0;
      a->tracked    = !d->snap_en || d->snap_stride >= 16 * a->snap_beats;
      if (spans_meet(d->rec_base, (uint64_t)rec_bytes(d) * a->records, d->snap_base,
                     snap_span(d, a->records)))
        a->tracked = 0;
    }
  }

  /* a buffer shared with another job leaves both untracked */
  for (unsigned p = 0; p < S.phases; p++) {
    for (unsigned n = 0; n < S.ring[p].count; n++) {
      job_t *j = &S.job[p][n];
      if (!j->acked.records) continue;
      for (unsigned q = 0; q < S.phases; q++) {
        for (unsigned m = 0; m < S.ring[q].count; m++) {
          job_t           *k = &S.job[q][m];
          const eu_desc_t *x = &j->desc, *y = &k->desc;
          unsigned         rx = j->acked.records, ry = k->acked.records;
          if (k == j || !ry) continue;
          uint64_t         bx = rec_bytes(x), by = rec_bytes(y);
          if (spans_meet(x->rec_base, bx * rx, y->rec_base, by * ry) ||
              spans_meet(x->rec_base, bx * rx, y->snap_base, snap_span(y, ry)) ||
              spans_meet(x->snap_base, snap_span(x, rx), y->rec_base, by * ry) ||
              spans_meet(x->snap_base, snap_span(x, rx), y->snap_base, snap_span(y, ry)))
            j->acked.tracked = 0;
        }
      }
    }
  }
  for (unsigned p = 0; p < S.phases; p++) {
    for (unsigned n = 0; n < S.ring[p].count; n++) {
      acked_t *a = &S.job[p][n].acked;
      if (!a->tracked) continue;
      a->record   = calloc(a->records + 1, 1);
      a->snapshot = calloc(a->records + 1, sizeof(uint64_t));
    }
  }
}

static void acked_beat(job_t *j, uint64_t beat) {
  const eu_desc_t *d = &j->desc;
  acked_t         *a = &j->acked;
  uint64_t         off;
  if (beat >= d->rec_base && (off = beat - d->rec_base) < (uint64_t)rec_bytes(d) * a->records) {
    a->record[off / rec_bytes(d)] |= (uint8_t)(1u << (off % rec_bytes(d) / 16));
    return;
  }
  if (d->snap_en && beat >= d->snap_base && (off = beat - d->snap_base) < snap_span(d, a->records)) {
    uint64_t rest = off % d->snap_stride;
    if (rest < 16ull * a->snap_beats) a->snapshot[off / d->snap_stride] |= 1ull << (rest / 16);
  }
}

/* Called over DPI for every write response the memory gives */
void eu_case_acked(long long bus_addr, int beats, int resp) {
  uint64_t addr = (uint64_t)bus_addr & EU_MEM_ADDR_MASK;
  if (resp >= 2 || beats <= 0) return;
  for (unsigned p = 0; p < S.phases; p++) {
    for (unsigned n = 0; n < S.ring[p].count; n++) {
      job_t           *j = &S.job[p][n];
      const eu_desc_t *d = &j->desc;
      if (!j->acked.tracked) continue;
      uint64_t end = addr + 16ull * (unsigned)beats;
      if (!spans_meet(addr, end - addr, d->rec_base, (uint64_t)rec_bytes(d) * j->acked.records) &&
          !spans_meet(addr, end - addr, d->snap_base, snap_span(d, j->acked.records)))
        continue;
      for (uint64_t b = addr; b < end; b += 16) acked_beat(j, b);
      return;
    }
  }
}

/* Leading records whose record beat and every snapshot beat were acknowledged
 * with OKAY, or -1 when the job is not tracked that far */
static int64_t acked_prefix(const job_t *j) {
  const acked_t *a    = &j->acked;
  uint64_t       full = a->snap_beats >= 64 ? ~0ull : (1ull << a->snap_beats) - 1;
  unsigned       beats = (1u << (rec_bytes(&j->desc) / 16)) - 1;
  if (!a->tracked) return -1;
  for (unsigned i = 0; i < a->records; i++)
    if (a->record[i] != beats || (a->snapshot[i] & full) != full) return i;
  return a->records < j->desc.rec_limit ? -1 : (int64_t)a->records;
}

void eu_case_note(unsigned phase, unsigned index, unsigned what) {
  if (phase >= S.phases || index >= S.ring[phase].count) return;
  if (what == EU_NOTE_PLACED) S.job[phase][index].placed = 1;
  else S.job[phase][index].note = what;
}

unsigned eu_case_plan(unsigned phase, unsigned index) {
  return phase < S.phases && index < S.ring[phase].count ? S.job[phase][index].plan : 0;
}

static int in_span(uint64_t addr, uint64_t lo, uint64_t hi) {
  return addr >= (lo & ~15ull) && addr < hi;
}

/* Job and buffer of a bus address, as job * 16 + access tag, or -1 */
int eu_case_classify(uint64_t addr, int write) {
  addr &= EU_MEM_ADDR_MASK;
  for (unsigned p = 0; p < S.phases; p++) {
    for (unsigned n = 0; n < S.ring[p].count; n++) {
      const job_t     *j = &S.job[p][n];
      const eu_desc_t *d = &j->desc;
      uint64_t         c = d->chan ? d->chan - 1 : 0;
      uint64_t         rs = d->range_start, re = d->range_start + d->range_count;
      uint64_t         dn = dsize(d);
      int              tag = -1;
      if (in_span(addr, j->desc_addr, j->desc_addr + EU_CPL_WORD) && !write) tag = EU_ACC_FETCH;
      else if (in_span(addr, j->desc_addr + EU_CPL_WORD, j->desc_addr + EU_DESC_BYTES) && write)
        tag = EU_ACC_CPL;
      else if (eu_desc_validate(d) != 0) continue;
      else if (!write && d->ang_en && in_span(addr, d->tbl_base, d->tbl_base + 8 * (c + 1)))
        tag = EU_ACC_TBL;
      else if (!write && in_span(addr, d->win_base, d->win_base + 2 * dn)) tag = EU_ACC_WIN;
      else if (!write && in_span(addr, d->cube_base + 4 * rs,
                                 d->cube_base + c * d->cube_chan_stride +
                                     (dn - 1) * d->cube_chirp_stride + 4 * re))
        tag = EU_ACC_CUBE;
      else if (in_span(addr, d->dc_base + rs * d->dc_range_stride,
                       d->dc_base + c * d->dc_chan_stride + (re - 1) * d->dc_range_stride +
                           eu_dc_line_bytes(d)))
        tag = write ? EU_ACC_DC : EU_ACC_GATHER;
      else if (in_span(addr, d->pm_base + 4 * rs, d->pm_base + (dn - 1) * d->pm_row_stride + 4 * re))
        tag = write ? EU_ACC_PM_WR : EU_ACC_PM_RD;
      else if (d->cm_en && write &&
               in_span(addr, d->cm_out_base + 8 * rs, d->cm_out_base + (dn - 1) * d->cm_row_stride + 8 * re))
        tag = EU_ACC_CM_WR;
      else if (d->cm_en && !write && !d->cm_init &&
               in_span(addr, d->cm_in_base + 8 * rs, d->cm_in_base + (dn - 1) * d->cm_row_stride + 8 * re))
        tag = EU_ACC_CM_RD;
      else if (write && in_span(addr, d->rec_base, d->rec_base + (uint64_t)rec_bytes(d) * d->rec_limit))
        tag = EU_ACC_REC;
      else if (write && d->snap_en &&
               in_span(addr, d->snap_base, d->snap_base + (uint64_t)d->snap_stride * d->rec_limit))
        tag = EU_ACC_SNAP;
      if (tag >= 0) return (int)(n * 16 + (unsigned)tag);
    }
  }
  return -1;
}

/* Whole words committed to memory, per job and buffer */
void eu_case_wrote(uint64_t addr, unsigned strb) {
  if (!S.step) return;
  int where = eu_case_classify(addr, 1);
  if (where < 0) return;
  unsigned words = 0;
  for (unsigned lane = 0; lane < 4; lane++) words += ((strb >> (4 * lane)) & 15u) == 15u;
  S.job[0][where / 16].words[where % 16] += words;
}

int eu_case_doppler_written(unsigned phase, unsigned index) {
  if (phase >= S.phases || index >= S.ring[phase].count) return 0;
  const job_t     *j  = &S.job[phase][index];
  const eu_desc_t *d  = &j->desc;
  uint64_t         pm = (uint64_t)dsize(d) * d->range_count;
  uint64_t         dc = eu_dc_line_bytes(d) / 4 * d->range_count * d->chan;
  return j->words[EU_ACC_PM_WR] >= pm && j->words[EU_ACC_DC] >= dc;
}

void eu_case_job_cycles(unsigned phase, unsigned index, uint32_t cycles) {
  if (phase >= S.phases || index >= S.ring[phase].count) return;
  S.job[phase][index].perf_job   = cycles;
  S.job[phase][index].perf_valid = 1;
  S.perf_seen                    = 1;
}

/* ===========================================================================
 * Expected image
 * =========================================================================== */

typedef struct {
  int      hit;
  unsigned inj;
} trace_t;

static void model_access(void *arg, uint64_t addr, unsigned len, int write, eu_acc_t tag,
                         uint32_t index) {
  trace_t *t = arg;
  if (write && eu_mem_page_count(S.mask) > 0) eu_mem_set(S.mask, addr, 0, len);
  if (t->hit || S.injects == 0) return;
  uint64_t beat = addr & ~15ull;
  for (unsigned i = 0; i < S.injects; i++) {
    inject_t *in = &S.inj[i];
    if (!in->model_fired && in->write == write && in->addr == beat) {
      in->model_fired = 1;
      in->tag         = tag;
      in->index       = index;
      t->hit          = 1;
      t->inj          = i;
      return;
    }
  }
}

static void mask_range(uint64_t addr, uint64_t len) { eu_mem_set(S.mask, addr, 1, len); }

static void mask_doppler_outputs(const eu_desc_t *d) {
  unsigned n = dsize(d);
  for (unsigned c = 0; c < d->chan; c++)
    for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++)
      mask_range(eu_dc_addr(d, c, r, 0), eu_dc_line_bytes(d));
  for (unsigned k = 0; k < n; k++)
    mask_range(d->pm_base + (uint64_t)k * d->pm_row_stride + 4ull * d->range_start,
               4ull * d->range_count);
}

/* Out map of a CM_EN job that did not complete OK, and the in map when it is the same */
static void mask_cm_map(const eu_desc_t *d) {
  uint64_t addr, bytes;
  if (!d->cm_en || !(d->pass & EU_PASS_RANGE)) return;
  for (unsigned k = 0; k < dsize(d); k++) {
    eu_cm_row_span(d, k, 1, &addr, &bytes);
    mask_range(addr, bytes);
  }
}

static void mask_records(const eu_desc_t *d, uint32_t from, uint32_t to) {
  for (uint32_t i = from; i < to; i++) {
    mask_range(d->rec_base + (uint64_t)rec_bytes(d) * i, rec_bytes(d));
    if (d->snap_en) mask_range(d->snap_base + (uint64_t)i * d->snap_stride, 4ull * d->chan);
  }
}

static unsigned src_of(eu_acc_t tag) {
  switch (tag) {
    case EU_ACC_FETCH: return EU_ERR_SRC_FETCH;
    case EU_ACC_CPL: return EU_ERR_SRC_CPL;
    case EU_ACC_DC:
    case EU_ACC_PM_WR:
    case EU_ACC_SNAP:
    case EU_ACC_CM_WR:
    case EU_ACC_REC: return EU_ERR_SRC_WRITE;
    default: return EU_ERR_SRC_READ;
  }
}

/* Aborts placed by the testbench in a given phase of the job */
static int plan_aborts(unsigned plan) {
  return plan >= EU_PLAN_FETCH && plan <= EU_PLAN_RANGE;
}
static int plan_after_doppler(unsigned plan) {
  return plan == EU_PLAN_BETWEEN || plan == EU_PLAN_RANGE;
}
static int plan_before_range(unsigned plan) {
  return plan_aborts(plan) && plan != EU_PLAN_RANGE;
}

static uint64_t inject_addr(const inject_t *in) { return in->dut_fired ? in->dut_addr : in->addr; }

static int      check_errors;
static uint64_t last_mismatches;

/* REC_COUNT of a job that ended early. It counts records from 0 up to the
 * first one whose record or snapshot write was not acknowledged with OKAY,
 * and never reaches limit, the first record that failed or could not be
 * written. Records from the count to the model's are undefined. */
static uint32_t early_count(const job_t *j, uint32_t limit, uint32_t records) {
  const eu_desc_t *d      = &j->desc;
  uint32_t         dut    = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
  int64_t          acked  = acked_prefix(j);
  uint32_t         expect = dut;

  if (acked >= 0) {
    expect = acked < (int64_t)limit ? (uint32_t)acked : limit;
    if (dut != expect) {
      printf("ERROR: %s descriptor %u: REC_COUNT %u, expected %u (%lld leading records "
             "acknowledged without error, at most %u can count)\n",
             S.name, j->slot, dut, expect, (long long)acked, limit);
      check_errors++;
    }
    if (expect < limit)
      printf("NOTE: descriptor %u: record %u was not written and acknowledged before the job "
             "ended, so REC_COUNT is %u, below %u\n", j->slot, expect, expect, limit);
  } else {
    if (dut > limit) {
      printf("ERROR: %s descriptor %u: REC_COUNT %u exceeds %u\n", S.name, j->slot, dut, limit);
      check_errors++;
      expect = limit;
    }
    if (limit > 0)
      printf("NOTE: descriptor %u: acknowledgements not tracked, REC_COUNT %u taken from 0 to "
             "%u\n", j->slot, expect, limit);
  }
  printf("NOTE: descriptor %u ended early, records %u to %u are undefined and masked\n", j->slot,
         expect, records);
  if (expect < records) mask_records(d, expect, records);
  return expect < records ? expect : records;
}

static void job_expect(job_t *j) {
  eu_job_res_t res;
  trace_t      t = {0, 0};
  unsigned     code;
  uint64_t     err_addr = 0;
  uint32_t     err_info = 0;
  int          cpl_err  = 0;
  uint8_t      status_before[32];
  const eu_desc_t *d = &j->desc;
  unsigned         plan = j->placed ? j->plan : EU_PLAN_NONE;

  eu_mem_read(S.exp, j->desc_addr + EU_CPL_WORD, status_before, 32);

  if (j->note == EU_NOTE_RESET) {
    if (eu_desc_validate(d) == 0) {
      if (d->pass & EU_PASS_DOPPLER) mask_doppler_outputs(d);
      if (d->pass & EU_PASS_RANGE) mask_records(d, 0, d->rec_limit < 4096 ? d->rec_limit : 4096);
      mask_cm_map(d);
    }
    mask_range(j->desc_addr + EU_CPL_WORD, 32);
    j->code = 0;
    return;
  }

  /* fetch error, on the first run or on the DAR words at 0xB0 */
  for (unsigned i = 0; i < S.injects; i++) {
    inject_t *in = &S.inj[i];
    if (!in->write && !in->model_fired && in->addr >= j->desc_addr &&
        (in->addr < j->desc_addr + fetch_bytes(d) ||
         (eu_fetch_dar(d) && in->addr == j->desc_addr + EU_DESC_DAR))) {
      in->model_fired = 1;
      in->tag         = EU_ACC_FETCH;
      memset(&res, 0, sizeof(res));
      j->code  = EU_CODE_AXI;
      err_addr = inject_addr(in);
      err_info = (uint32_t)((err_addr >> 32) & 0xFF) | (in->resp << 9);
      eu_model_cpl(S.exp, j->desc_addr, EU_CODE_AXI, &res, err_addr, err_info);
      mask_range(j->desc_addr + EU_CPL_WORD + 0x08, 12);
      j->err_addr = err_addr;
      j->err_info = err_info;
      S.exp_irq |= EU_IRQ_FETCH_ERR | EU_IRQ_JOB_ERR;
      return;
    }
  }

  /* aborted in the fetch: no data access, counts and RULE 0 */
  if (plan == EU_PLAN_FETCH) {
    memset(&res, 0, sizeof(res));
    j->code          = EU_CODE_ABORTED;
    j->model_records = 0;
    eu_model_cpl(S.exp, j->desc_addr, EU_CODE_ABORTED, &res, 0, 0);
    eu_mem_set(S.mask, j->desc_addr + EU_CPL_WORD, 0, 32);
    if (d->irq_en) S.exp_irq |= EU_IRQ_DONE;
    S.exp_irq |= EU_IRQ_JOB_ERR;
    return;
  }

  eu_mem_t *before = NULL;
  if (S.injects > 0 || j->note != EU_NOTE_NONE) {
    before = eu_mem_new(EU_FILL_PATTERN);
    eu_mem_copy(before, S.exp);
  }
  eu_model_job_size(S.exp, j->desc_addr, desc_bytes(d), EU_PASS_BOTH, &res, model_access, &t);
  code = res.rule ? EU_CODE_CONFIG : EU_CODE_OK;

  int prefix_only = 0;
  if (t.hit) {
    inject_t *in = &S.inj[t.inj];
    code         = EU_CODE_AXI;
    err_addr     = inject_addr(in);
    err_info     = (uint32_t)((err_addr >> 32) & 0xFF) | (in->write ? 0x100u : 0) | (in->resp << 9);
    switch (in->tag) {
      case EU_ACC_WIN:
      case EU_ACC_CUBE:
      case EU_ACC_DC:
      case EU_ACC_PM_WR:
        /* the range pass never starts */
        if (d->pass & EU_PASS_RANGE) {
          eu_mem_copy(S.exp, before);
          eu_model_job_size(S.exp, j->desc_addr, desc_bytes(d), EU_PASS_DOPPLER, &res,
                            model_access, &t);
        }
        mask_doppler_outputs(d);
        res.records = 0;
        break;
      case EU_ACC_PM_RD:
      case EU_ACC_CM_RD:
      case EU_ACC_CM_WR:
        prefix_only = 1;
        break;
      case EU_ACC_TBL:
        /* no record can be written before the table is loaded */
        res.records = early_count(j, 0, res.records);
        break;
      default:
        res.records = early_count(j, in->index, res.records);
        break;
    }
  } else if (j->note == EU_NOTE_ABORT || plan_aborts(plan)) {
    code = EU_CODE_ABORTED;
    if ((d->pass & EU_PASS_DOPPLER) && !plan_after_doppler(plan)) mask_doppler_outputs(d);
    prefix_only = 1;
  }

  /* aborted before the range pass could write anything */
  if (prefix_only)
    res.records = early_count(j, !t.hit && plan_before_range(plan) ? 0 : res.records, res.records);

  /* completion write error */
  for (unsigned i = 0; i < S.injects; i++) {
    inject_t *in = &S.inj[i];
    if (in->write && !in->model_fired && in->addr >= j->desc_addr + EU_CPL_WORD &&
        in->addr < j->desc_addr + EU_DESC_BYTES) {
      in->model_fired = 1;
      in->tag         = EU_ACC_CPL;
      cpl_err         = 1;
    }
  }

  /* the out map is undefined after any CM_EN job that is not OK */
  if (code == EU_CODE_AXI || code == EU_CODE_ABORTED) mask_cm_map(d);

  j->code          = code;
  j->model_records = res.records;
  j->err_addr      = err_addr;
  j->err_info      = err_info;
  if (cpl_err) {
    eu_mem_write(S.exp, j->desc_addr + EU_CPL_WORD, status_before, 32);
    S.exp_irq |= EU_IRQ_CPL_ERR;
  } else {
    eu_model_cpl(S.exp, j->desc_addr, code, &res, err_addr, err_info);
    eu_mem_set(S.mask, j->desc_addr + EU_CPL_WORD, 0, 32);
    if (code == EU_CODE_AXI || code == EU_CODE_ABORTED) {
      printf("NOTE: descriptor %u code %u, OVERFLOW, DROPPED and saturation counts are "
             "timing dependent and masked\n", j->slot, code);
      mask_range(j->desc_addr + EU_CPL_WORD + 1, 1);
      mask_range(j->desc_addr + EU_CPL_WORD + 0x08, 12);
      if (d->ang_en) mask_range(j->desc_addr + EU_CPL_ANG_SAT, 4);
    }
  }
  if (d->irq_en) S.exp_irq |= EU_IRQ_DONE;
  if (code != EU_CODE_OK) S.exp_irq |= EU_IRQ_JOB_ERR;
  eu_mem_free(before);
}

static void expect_all(void) {
  eu_mem_copy(S.exp, S.init);
  eu_mem_clear(S.mask);
  for (unsigned i = 0; i < S.injects; i++) S.inj[i].model_fired = 0;
  /* the interrupt causes and JOB_COUNT start again only after a reset */
  S.exp_irq  = 0;
  S.exp_jobs = 0;
  for (unsigned p = 0; p < S.phases; p++) {
    for (unsigned n = 0; p > 0 && n < S.ring[p - 1].count; n++) {
      if (S.job[p - 1][n].note == EU_NOTE_RESET) {
        S.exp_irq  = 0;
        S.exp_jobs = 0;
      }
    }
    S.exp_jobs += S.ring[p].count;
    for (unsigned n = 0; n < S.ring[p].count; n++) job_expect(&S.job[p][n]);
  }
}

/* ===========================================================================
 * Comparison
 * =========================================================================== */

static int solve(uint64_t off, uint64_t stride, uint64_t count, uint64_t *index, uint64_t *rest) {
  if (stride == 0) return 0;
  *index = off / stride;
  *rest  = off % stride;
  return *index < count;
}

/* Name the buffer that holds addr, newest job first */
static void classify(uint64_t addr, char *out, size_t len) {
  for (int p = (int)S.phases - 1; p >= 0; p--) {
    for (int n = (int)S.ring[p].count - 1; n >= 0; n--) {
      const job_t     *j = &S.job[p][n];
      const eu_desc_t *d = &j->desc;
      unsigned         dn = dsize(d) <= 512 ? dsize(d) : 512;
      uint64_t         i, rest;
      if (addr >= j->desc_addr && addr < j->desc_addr + desc_bytes(d)) {
        unsigned off = (unsigned)(addr - j->desc_addr);
        if (off >= EU_CPL_WORD)
          snprintf(out, len, "status word 0x%02X of descriptor %u (phase %d)", off & ~3u, j->slot, p);
        else
          snprintf(out, len, "configuration of descriptor %u (phase %d)", j->slot, p);
        return;
      }
      if (eu_desc_validate(d) != 0) continue;
      if ((d->pass & EU_PASS_RANGE) && addr >= d->rec_base &&
          solve(addr - d->rec_base, rec_bytes(d), d->rec_limit, &i, &rest)) {
        snprintf(out, len, "record %llu word %llu of descriptor %u", (unsigned long long)i,
                 (unsigned long long)(rest / 4), j->slot);
        return;
      }
      if ((d->pass & EU_PASS_RANGE) && d->snap_en && addr >= d->snap_base &&
          solve(addr - d->snap_base, d->snap_stride, d->rec_limit, &i, &rest) &&
          rest < 4ull * d->chan) {
        snprintf(out, len, "snapshot %llu channel %llu of descriptor %u", (unsigned long long)i,
                 (unsigned long long)(rest / 4), j->slot);
        return;
      }
      if ((d->pass & EU_PASS_RANGE) && d->cm_en) {
        uint64_t off = (addr - d->cm_out_base) & EU_MEM_ADDR_MASK;
        if (solve(off, d->cm_row_stride, dn, &i, &rest) && rest >= 8ull * d->range_start &&
            rest < 8ull * (d->range_start + d->range_count)) {
          snprintf(out, len, "clutter map k=%llu r=%llu of descriptor %u", (unsigned long long)i,
                   (unsigned long long)(rest / 8), j->slot);
          return;
        }
      }
      if (d->pass & EU_PASS_DOPPLER) {
        uint64_t off = (addr - d->pm_base) & EU_MEM_ADDR_MASK;
        if (solve(off, d->pm_row_stride, dn, &i, &rest) && rest >= 4ull * d->range_start &&
            rest < 4ull * (d->range_start + d->range_count)) {
          snprintf(out, len, "power map k=%llu r=%llu of descriptor %u", (unsigned long long)i,
                   (unsigned long long)(rest / 4), j->slot);
          return;
        }
        for (unsigned c = 0; c < d->chan; c++) {
          uint64_t o = (addr - d->dc_base - (uint64_t)c * d->dc_chan_stride) & EU_MEM_ADDR_MASK;
          for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++) {
            uint64_t o2 = (o - (uint64_t)r * d->dc_range_stride) & EU_MEM_ADDR_MASK;
            if (o2 < eu_dc_line_bytes(d)) {
              snprintf(out, len, "Doppler cube r=%u c=%u %s=%llu of descriptor %u", r, c,
                       d->dc_bfp ? "block" : "k", (unsigned long long)(o2 / 4), j->slot);
              return;
            }
          }
        }
      }
    }
  }
  snprintf(out, len, "outside any buffer");
}

static int cmp_u64(const void *a, const void *b) {
  uint64_t x = *(const uint64_t *)a, y = *(const uint64_t *)b;
  return x < y ? -1 : x > y;
}

static int compare_images(void) {
  size_t    nd = eu_mem_page_count(S.dut), ne = eu_mem_page_count(S.exp);
  uint64_t *pages = malloc((nd + ne + 1) * sizeof(uint64_t));
  size_t    n     = eu_mem_pages(S.dut, pages, nd);
  n += eu_mem_pages(S.exp, pages + n, ne);
  qsort(pages, n, sizeof(uint64_t), cmp_u64);

  uint64_t mismatches = 0, masked = 0, compared = 0;
  for (size_t i = 0; i < n; i++) {
    if (i > 0 && pages[i] == pages[i - 1]) continue;
    uint64_t       base = pages[i] << EU_MEM_PAGE_BITS;
    uint8_t        dut[EU_MEM_PAGE_BYTES], exp[EU_MEM_PAGE_BYTES];
    const uint8_t *mask = eu_mem_page(S.mask, pages[i]);
    eu_mem_read(S.dut, base, dut, EU_MEM_PAGE_BYTES);
    eu_mem_read(S.exp, base, exp, EU_MEM_PAGE_BYTES);
    if (memcmp(dut, exp, EU_MEM_PAGE_BYTES) == 0) {
      compared += EU_MEM_PAGE_BYTES;
      continue;
    }
    for (unsigned b = 0; b < EU_MEM_PAGE_BYTES; b++) {
      if (mask && mask[b]) {
        masked++;
        continue;
      }
      compared++;
      if (dut[b] == exp[b]) continue;
      if (mismatches < SHOW_MISMATCH) {
        char     where[160];
        uint64_t a = base + b;
        uint64_t w = a & ~3ull;
        classify(a, where, sizeof(where));
        printf("MISMATCH %010llx: dut %02x expected %02x (word %010llx dut %08x expected %08x) %s\n",
               (unsigned long long)a, dut[b], exp[b], (unsigned long long)w,
               eu_mem_rd32(S.dut, w), eu_mem_rd32(S.exp, w), where);
      }
      mismatches++;
    }
  }
  free(pages);
  last_mismatches = mismatches;
  printf("compare: %llu bytes compared on %zu pages, %llu mismatching, %llu masked as undefined\n",
         (unsigned long long)compared, n, (unsigned long long)mismatches, (unsigned long long)masked);
  return mismatches ? 1 : 0;
}

/* ---------------------------------------------------------------------------
 * Invariants on the DUT records
 * --------------------------------------------------------------------------- */

typedef struct {
  uint32_t w[4];
} rec_t;

static int cmp_rec(const void *a, const void *b) {
  const rec_t *x = a, *y = b;
  uint32_t     kx = EU_REC_DOPPLER(x->w[0]), ky = EU_REC_DOPPLER(y->w[0]);
  uint32_t     rx = EU_REC_RANGE(x->w[0]), ry = EU_REC_RANGE(y->w[0]);
  if (kx != ky) return kx < ky ? -1 : 1;
  return rx < ry ? -1 : rx > ry;
}

static unsigned dut_records(const job_t *j, rec_t *out, unsigned max) {
  uint32_t count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
  if (count > max) count = max;
  for (unsigned i = 0; i < count; i++)
    for (unsigned w = 0; w < 4; w++) out[i].w[w] = eu_mem_rd32(S.dut, j->desc.rec_base + 16ull * i + 4 * w);
  return count;
}

static int check_invariants(void) {
  enum { MAXR = 4096 };
  int    errors = 0;
  rec_t *a = malloc(MAXR * sizeof(rec_t)), *b = malloc(MAXR * sizeof(rec_t));
  if (S.inv == INV_SLICES) {
    unsigned na = dut_records(&S.job[0][S.inv_group[0][0]], a, MAXR);
    qsort(a, na, sizeof(rec_t), cmp_rec);
    for (unsigned g = 1; g < S.inv_groups; g++) {
      unsigned nb = 0;
      for (unsigned i = 0; i < S.inv_size; i++)
        nb += dut_records(&S.job[0][S.inv_group[g][i]], b + nb, MAXR - nb);
      qsort(b, nb, sizeof(rec_t), cmp_rec);
      int bad = nb != na;
      for (unsigned i = 0; !bad && i < na; i++) bad = memcmp(&a[i], &b[i], sizeof(rec_t)) != 0;
      printf("slice invariant, %s flow: %u records against %u of the single job: %s\n",
             g == 1 ? "overlapping" : "split", nb, na, bad ? "DIFFER" : "equal");
      errors += bad;
    }
  } else if (S.inv == INV_SCALE) {
    for (unsigned g = 0; g < S.inv_groups; g++) {
      unsigned na  = dut_records(&S.job[0][S.inv_group[g][0]], a, MAXR);
      unsigned nb  = dut_records(&S.job[0][S.inv_group[g][1]], b, MAXR);
      int      bad = na != nb;
      for (unsigned i = 0; !bad && i < na; i++) {
        uint64_t za = a[i].w[2] | ((uint64_t)(a[i].w[3] & 0x3F) << 32);
        uint64_t zb = b[i].w[2] | ((uint64_t)(b[i].w[3] & 0x3F) << 32);
        bad = a[i].w[0] != b[i].w[0] || (a[i].w[3] >> 16) != (b[i].w[3] >> 16) ||
              ((uint64_t)a[i].w[1] << S.inv_shift) != b[i].w[1] || (za << S.inv_shift) != zb;
      }
      printf("scaling invariant, pair %u: %u and %u records: %s\n", g, na, nb,
             bad ? "DIFFER" : "equal");
      errors += bad;
    }
  }
  free(a);
  free(b);
  return errors;
}

/* ---------------------------------------------------------------------------
 * Completion status of every descriptor, read back from the DUT image
 * --------------------------------------------------------------------------- */

static const char *plan_name(unsigned plan) {
  static const char *const name[] = {"",
                                     "abort while idle before it",
                                     "abort during the descriptor fetch",
                                     "abort during the window load",
                                     "abort during the Doppler pass",
                                     "abort with the last Doppler-pass responses held",
                                     "abort between the passes",
                                     "abort during the range pass",
                                     "abort after the completion write was issued",
                                     "abort, then a write error in the flush",
                                     "write error, then an abort in the flush"};
  return plan < sizeof(name) / sizeof(name[0]) ? name[plan] : "?";
}

static int check_status_words(void) {
  int errors = 0;
  for (unsigned p = 0; p < S.phases; p++) {
    for (unsigned n = 0; n < S.ring[p].count; n++) {
      const job_t *j    = &S.job[p][n];
      uint64_t     a    = j->desc_addr;
      uint32_t     cpl  = eu_mem_rd32(S.dut, a + EU_CPL_WORD);
      uint32_t     info = eu_mem_rd32(S.dut, a + EU_CPL_ERR_INFO);
      uint64_t     err  = eu_mem_rd32(S.dut, a + EU_CPL_ERR_ADDR) | ((uint64_t)(info & 0xFF) << 32);
      int          bad  = 0;
      if (!(cpl & EU_CPL_DONE) || EU_CPL_CODE(cpl) != j->code) bad = 1;
      if (j->code == EU_CODE_AXI && (err != j->err_addr || info != j->err_info)) bad = 1;
      if (j->code != EU_CODE_AXI && (err != 0 || info != 0)) bad = 1;
      if (j->cpl_bursts != 1) bad = 1;
      printf("%s descriptor %u%s%s: code %u (expected %u), REC_COUNT %u, ERR_ADDR %010llx "
             "ERR_INFO %03x (expected %010llx %03x), %u completion writes\n",
             bad ? "ERROR:" : "status:", j->slot, j->placed ? ", " : "",
             plan_name(j->placed ? j->plan : EU_PLAN_NONE),
             EU_CPL_CODE(cpl), j->code, eu_mem_rd32(S.dut, a + EU_CPL_REC_COUNT),
             (unsigned long long)err, info, (unsigned long long)j->err_addr, j->err_info,
             j->cpl_bursts);
      errors += bad;
    }
  }
  return errors;
}

/* ---------------------------------------------------------------------------
 * Check entry
 * --------------------------------------------------------------------------- */

int eu_case_check(void) {
  int errors   = 0;
  check_errors = 0;
  expect_all();
  errors += compare_images();
  errors += check_errors;

  /* completion writes: one per descriptor run, at most one for a reset one */
  for (unsigned p = 0; p < S.phases; p++) {
    for (unsigned n = 0; n < S.ring[p].count; n++) {
      const job_t *j = &S.job[p][n];
      unsigned     want = 0, extra = 0;
      for (unsigned q = 0; q < S.phases; q++)
        for (unsigned m = 0; m < S.ring[q].count; m++)
          if (S.job[q][m].desc_addr == j->desc_addr) {
            if (S.job[q][m].note == EU_NOTE_RESET) extra++;
            else want++;
          }
      if (j->cpl_bursts < want || j->cpl_bursts > want + extra) {
        printf("ERROR: descriptor %u (phase %u) got %u completion writes, expected %u\n", j->slot,
               p, j->cpl_bursts, want);
        errors++;
      }
    }
  }

  for (unsigned i = 0; i < S.watches; i++) {
    if (S.watch[i].hits) {
      printf("ERROR: %llu data accesses to watched buffers (those of descriptors that failed "
             "validation, or the in map of a CM_INIT job)\n",
             (unsigned long long)S.watch[i].hits);
      errors++;
    }
  }
  for (unsigned i = 0; i < S.injects; i++) {
    if (!S.inj[i].dut_fired) {
      printf("ERROR: injected %s error at %010llx was never reached by the DUT\n",
             S.inj[i].write ? "write" : "read", (unsigned long long)S.inj[i].addr);
      errors++;
    }
  }
  errors += check_invariants();
  if (S.explicit_status) errors += check_status_words();
  if (S.post) errors += S.post();
  S.checked = 1;
  return errors;
}

uint64_t eu_case_mismatches(void) { return last_mismatches; }
uint32_t eu_case_expect_irq(void) { return S.exp_irq; }
uint32_t eu_case_expect_jobs(void) { return S.exp_jobs; }

static const inject_t *last_fired(void) {
  const inject_t *best = NULL;
  for (unsigned i = 0; i < S.injects; i++)
    if (S.inj[i].dut_fired && (!best || S.inj[i].dut_order > best->dut_order)) best = &S.inj[i];
  return best;
}

uint64_t eu_case_expect_err_addr(void) {
  const inject_t *in = last_fired();
  return in ? in->dut_addr : 0;
}

uint32_t eu_case_expect_err_info(void) {
  const inject_t *in = last_fired();
  if (!in) return 0;
  return EU_ERR_INFO_VALID | (src_of(in->tag) << 4) | in->resp;
}
