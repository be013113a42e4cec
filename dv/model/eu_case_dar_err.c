/* =============================================================================
 * eu_case_dar_err.c : ambiguity-resolution errors, aborts, reset and budgets
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, whose case state it shares. */

#include "eu_dar.h"

static int64_t acked_prefix(const job_t *j);

#define DE_WORD_BYTES    4u
#define DE_FLAG          0x80000000u
#define DE_POWER         0x7FFFFFFFu
#define DE_RATIO_ONE     (1u << 14)
#define DE_MAX_SPANS     128
#define DE_NOISE         20000.0

/* Error placements of dar_err_sweep and dar_err_states */
#define DE_PLACE_MAX     100

/* Abort sweep: every DE_SWEEP_EVERY-th cycle of the first DE_SWEEP_SPAN of
 * the SWEEP_CM window, which runs to past the completion write */
#define DE_SWEEP_SPAN    900
#define DE_SWEEP_EVERY   4
#define DE_SWEEP_MIN_HITS 4

/* Range-pass budget of dar_perf */
#define DE_PERF_LIMIT_PCT 10
#define DE_PERF_TARGETS   64

/* ===========================================================================
 * State shared with the testbench hooks
 * =========================================================================== */

typedef struct {
  unsigned    job;
  unsigned    record;
  unsigned    cell;
  int         fold;
  unsigned    resp;
  unsigned    inject;
  int         need_writes;
  int         seen;
  int         pending;
  const char *what;
} de_place_t;

static struct {
  int        bus;
  de_place_t place[DE_PLACE_MAX];
  unsigned   places;

  /* spans of the maps that DAR jobs read */
  int        spans_built;
  unsigned   spans;
  uint64_t   span_lo[DE_MAX_SPANS];
  uint64_t   span_hi[DE_MAX_SPANS];

  /* DAR read bursts of every job at its completion address, by job index */
  int        reads_seen[MAX_PHASES][MAX_JOBS];
  unsigned   bursts[MAX_PHASES][MAX_JOBS];
  unsigned   long_bursts[MAX_PHASES][MAX_JOBS];

  /* bursts that read a descriptor's beat at 0xB0, by job index */
  unsigned   dar_beat_reads[MAX_PHASES][MAX_JOBS];
  unsigned   dar_beat_long[MAX_PHASES][MAX_JOBS];

  /* failing fetch beats of dar_fetch_err */
  unsigned   fetch_job[DE_PLACE_MAX];
  uint64_t   fetch_addr[DE_PLACE_MAX];
  unsigned   fetch_resp[DE_PLACE_MAX];
  unsigned   fetches;

  /* bus state at every ABORT write, by job index of phase 0 */
  int        abort_seen[MAX_JOBS];
  unsigned   abort_in_flight[MAX_JOBS];
  unsigned   abort_reads[MAX_JOBS];
  unsigned   abort_records[MAX_JOBS];

  /* twins of dar_perf: plain, DAR, snapshots, snapshots and DAR */
  unsigned   perf[4];
  int        truth_fold[DE_PERF_TARGETS];
  unsigned   truth_k[DE_PERF_TARGETS];
  unsigned   truth_r[DE_PERF_TARGETS];
  unsigned   truths;
} E;

/* ===========================================================================
 * Descriptors and maps
 * =========================================================================== */

static void de_require(int ok, const char *what) {
  if (!ok) {
    fprintf(stderr, "%s: %s\n", S.name, what);
    abort();
  }
}

static unsigned de_hyp(const eu_desc_t *d) { return 1u << d->dar_folds; }

static void de_cfg(const eu_desc_t *d, eu_dar_cfg *c) {
  c->folds      = d->dar_folds;
  c->log2d      = d->dar_log2d;
  c->fft_log2   = d->log2d;
  c->ratio      = d->dar_ratio;
  c->pm_base    = d->dar_pm_base;
  c->row_stride = d->dar_row_stride;
}

static unsigned de_cells(const eu_desc_t *d, unsigned k, unsigned r, uint64_t *addr, int *fold) {
  eu_dar_cfg c;
  de_cfg(d, &c);
  return eu_dar_cells(&c, k, r, addr, fold);
}

static void de_set(eu_desc_t *d, unsigned folds, unsigned log2d, uint32_t ratio) {
  d->desc_size = EU_DESC_SIZE_LARGE;
  d->dar_en    = 1;
  d->dar_folds = folds;
  d->dar_log2d = log2d;
  d->dar_ratio = ratio;
}

/* Job A's power map for the computed range of d, with absolute range bins.
 * pad adds whole beats to the row stride. */
static void de_map(eu_desc_t *d, unsigned pad) {
  uint64_t lead = DE_WORD_BYTES * (uint64_t)d->range_start & ~15ull;
  uint64_t row  = round_up(DE_WORD_BYTES * (uint64_t)(d->range_start + d->range_count) - lead, 16) +
                 16ull * pad;
  uint64_t area = alloc(row * (1u << d->dar_log2d) + 32);
  d->dar_row_stride = (uint32_t)row;
  d->dar_pm_base    = (area - lead) & EU_MEM_ADDR_MASK;
}

static uint64_t de_word_addr(const eu_desc_t *d, unsigned bin, unsigned r) {
  eu_dar_cfg c;
  de_cfg(d, &c);
  return eu_dar_cell_addr(&c, bin, r);
}

/* Exponential powers, each word a hit with probability hit_pct */
static void de_fill_map(const eu_desc_t *d, unsigned hit_pct) {
  for (unsigned b = 0; b < (1u << d->dar_log2d); b++)
    for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++) {
      uint32_t w = (uint32_t)(DE_NOISE * eu_rng_expo(&S.rng)) & DE_POWER;
      if (pick(100) < hit_pct) w |= DE_FLAG;
      eu_mem_wr32(S.init, de_word_addr(d, b, r), w);
    }
}

/* A copy of job A's map in fresh pages, so that an injected read error on
 * one job's cell is not reached by another job first */
static void de_move_map(eu_desc_t *d) {
  uint64_t lead = DE_WORD_BYTES * (uint64_t)d->range_start & ~15ull;
  uint64_t span = (uint64_t)d->dar_row_stride * (1u << d->dar_log2d) + 32;
  d->dar_pm_base =
      (move_area((d->dar_pm_base + lead) & EU_MEM_ADDR_MASK, span, 1) - lead) & EU_MEM_ADDR_MASK;
}

/* Job B: a range-only job whose detections are the cells flagged by
 * de_flag, with the Doppler decision alone and no peak confirmation */
static eu_desc_t de_b_job(unsigned log2d, unsigned rs, unsigned rc) {
  eu_scene_t s;
  eu_desc_t  d = job_default(log2d, 1, rs, rc);
  d.pass       = EU_PASS_RANGE;
  d.peak_en    = 0;
  d.combine    = EU_COMBINE_DOPPLER;
  set_cfar(&d.rcfar, EU_MODE_CA, 2, 0, 0, 1, 2.0);
  layout_t l = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, DE_NOISE);
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.0, 0, 0);
  return d;
}

static void de_flag(const eu_desc_t *d, unsigned k, unsigned r) {
  uint64_t a = d->pm_base + (uint64_t)k * d->pm_row_stride + DE_WORD_BYTES * (uint64_t)r;
  eu_mem_wr32(S.init, a, eu_mem_rd32(S.init, a) | DE_FLAG);
}

/* Records and counts of a job as the model sees them, on a copy of the
 * inputs, without a record limit or snapshots */
static eu_job_res_t de_dry(const eu_desc_t *d, uint32_t (*rec)[4], unsigned max) {
  eu_mem_t    *tmp  = eu_mem_new(EU_FILL_PATTERN);
  uint64_t     addr = 0xFF00000000ull;
  eu_desc_t    big  = *d;
  eu_job_res_t res;
  uint32_t     w[EU_DESC_WORDS_LARGE];
  eu_mem_copy(tmp, S.init);
  big.desc_size = EU_DESC_SIZE_LARGE;
  big.rec_limit = 0xFFFFF;
  big.snap_en   = 0;
  eu_desc_encode(&big, w);
  for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(tmp, addr + 4 * i, w[i]);
  eu_model_job_size(tmp, addr, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res, NULL, NULL);
  for (unsigned i = 0; rec && i < res.records && i < max; i++)
    for (unsigned j = 0; j < 4; j++)
      rec[i][j] = eu_mem_rd32(tmp, d->rec_base + (uint64_t)rec_bytes(d) * i + 4 * j);
  eu_mem_free(tmp);
  return res;
}

static unsigned de_hits(uint32_t (*rec)[4], unsigned n) {
  unsigned hits = 0;
  for (unsigned i = 0; i < n; i++) hits += (rec[i][0] & EU_REC_DAR_HIT) != 0;
  return hits;
}

static unsigned de_add(unsigned phase, const eu_desc_t *d) {
  unsigned n = add_job(phase, d);
  if (eu_desc_validate(&S.job[phase][n].desc) == 0 && d->dar_en)
    S.work += 200ull * d->rec_limit / 16 + 64ull * de_hyp(d) * 3;
  return n;
}

static void de_describe(unsigned phase, unsigned n, const char *what) {
  const eu_desc_t *d = &S.job[phase][n].desc;
  printf("%s phase %u descriptor %u: %s, %u-byte, PASS %u, DAR_EN %u, FOLDS %u, LOG2D %u, "
         "RATIO %u, map %010llx, stride %u, rule %u\n",
         S.name, phase, n, what, desc_bytes(d), d->pass, d->dar_en, d->dar_folds, d->dar_log2d,
         d->dar_ratio, (unsigned long long)d->dar_pm_base, d->dar_row_stride, eu_desc_validate(d));
}

/* ===========================================================================
 * Testbench hooks
 * =========================================================================== */

/* Spans of the maps of every valid DAR job, rows 0 to D_A - 1 */
static void de_spans(void) {
  E.spans_built = 1;
  for (unsigned p = 0; p < S.phases; p++)
    for (unsigned n = 0; n < S.ring[p].count; n++) {
      const eu_desc_t *d = &S.job[p][n].desc;
      if (!d->dar_en || desc_bytes(d) != EU_DESC_SIZE_LARGE || eu_desc_validate(d) != 0) continue;
      uint64_t lo  = de_word_addr(d, 0, d->range_start) & ~15ull;
      uint64_t hi  = de_word_addr(d, (1u << d->dar_log2d) - 1, d->range_start + d->range_count);
      unsigned i   = 0;
      while (i < E.spans && (E.span_lo[i] != lo || E.span_hi[i] != hi)) i++;
      if (i < E.spans) continue;
      de_require(E.spans < DE_MAX_SPANS, "too many DAR maps");
      E.span_lo[E.spans]   = lo;
      E.span_hi[E.spans++] = hi;
    }
}

/* The testbench watches the DAR reads of this case */
void eu_dar_bus_on(void) { E.bus = 1; }

/* A read of some DAR job's map cells */
int eu_dar_map_read(long long bus_addr) {
  uint64_t addr = (uint64_t)bus_addr & EU_MEM_ADDR_MASK;
  if (!E.spans_built) de_spans();
  for (unsigned i = 0; i < E.spans; i++)
    if (addr >= E.span_lo[i] && addr < E.span_hi[i]) return 1;
  return 0;
}

/* A read error response, with the record writes then outstanding */
void eu_dar_err_read(int pending) {
  const inject_t *last = NULL;
  for (unsigned i = 0; i < S.injects; i++)
    if (!S.inj[i].write && S.inj[i].dut_fired && (!last || S.inj[i].dut_order > last->dut_order))
      last = &S.inj[i];
  for (unsigned p = 0; last && p < E.places; p++)
    if (&S.inj[E.place[p].inject] == last && !E.place[p].seen) {
      E.place[p].seen    = 1;
      E.place[p].pending = pending;
    }
}

/* DAR read bursts of the job whose completion address is issued */
void eu_dar_job_reads(long long cpl_addr, int bursts, int long_bursts) {
  for (unsigned p = 0; p < S.phases; p++)
    for (unsigned n = 0; n < S.ring[p].count && n < MAX_JOBS; n++)
      if (((S.job[p][n].desc_addr + EU_CPL_WORD) & EU_MEM_ADDR_MASK) ==
          ((uint64_t)cpl_addr & EU_MEM_ADDR_MASK)) {
        E.reads_seen[p][n]  = 1;
        E.bursts[p][n]      = (unsigned)bursts;
        E.long_bursts[p][n] = (unsigned)long_bursts;
      }
}

/* A read burst, which may cover some descriptor's beat at 0xB0 */
void eu_dar_fetch_read(long long bus_addr, int beats) {
  uint64_t addr = (uint64_t)bus_addr & EU_MEM_ADDR_MASK;
  for (unsigned p = 0; p < S.phases; p++)
    for (unsigned n = 0; n < S.ring[p].count && n < MAX_JOBS; n++) {
      uint64_t beat = (S.job[p][n].desc_addr + EU_DESC_DAR) & EU_MEM_ADDR_MASK;
      if (beat < addr || beat >= addr + 16ull * (unsigned)beats) continue;
      E.dar_beat_reads[p][n]++;
      if (beats != 1) E.dar_beat_long[p][n]++;
    }
}

/* Bus state of a job at its ABORT write, with the record beats written so
 * far, one per record of 16 bytes */
void eu_dar_abort_seen(int job, int in_flight, int reads, int records) {
  if (job < 0 || job >= MAX_JOBS) return;
  E.abort_seen[job]      = 1;
  E.abort_in_flight[job] = (unsigned)in_flight;
  E.abort_reads[job]     = (unsigned)reads;
  E.abort_records[job]   = (unsigned)records;
}

/* Every job that completed OK read each cell of each record in a burst of
 * its own, 3·H per record */
static int de_check_reads(void) {
  int errors = 0, checked = 0;
  if (!E.bus) {
    printf("NOTE: no bus run, the DAR read bursts of %s are not counted\n", S.name);
    return 0;
  }
  for (unsigned p = 0; p < S.phases; p++)
    for (unsigned n = 0; n < S.ring[p].count && n < MAX_JOBS; n++) {
      const job_t     *j = &S.job[p][n];
      const eu_desc_t *d = &j->desc;
      if (j->code != EU_CODE_OK || !d->dar_en || eu_desc_validate(d) != 0) continue;
      unsigned want = j->model_records * 3 * de_hyp(d);
      checked++;
      if (!E.reads_seen[p][n] || E.bursts[p][n] != want || E.long_bursts[p][n] != 0) {
        printf("ERROR: %s phase %u descriptor %u: %u DAR read bursts (%u longer than one beat), "
               "expected %u for %u records at H = %u%s\n",
               S.name, p, n, E.bursts[p][n], E.long_bursts[p][n], want, j->model_records,
               de_hyp(d), E.reads_seen[p][n] ? "" : ", no completion seen");
        errors++;
      }
    }
  printf("%s: DAR read bursts counted on %d descriptors that completed OK\n", S.name, checked);
  return errors;
}

/* ===========================================================================
 * Validation
 * =========================================================================== */

/* A valid range-only DAR job with its own buffers and a map with hits */
static eu_desc_t de_valid_job(unsigned log2d, unsigned rs, unsigned folds, unsigned dar_log2d,
                              uint32_t ratio) {
  eu_desc_t d = de_b_job(log2d, rs, 24);
  de_flag(&d, 1, rs + 3);
  de_flag(&d, 1, rs + 4);
  de_flag(&d, (1u << log2d) / 2, rs + 11);
  de_flag(&d, (1u << log2d) - 1, rs + 20);
  de_set(&d, folds, dar_log2d, ratio);
  de_map(&d, 0);
  de_fill_map(&d, 30);
  return d;
}

/* Rules 23 to 28 at and one past each limit. Every failing descriptor is
 * followed by one that runs, and the buffers of the failing ones are
 * watched for any access. */
static void case_dar_validation(void) {
  static uint32_t rec[64][4];
  memset(&E, 0, sizeof(E));

  /* Release 1.2 descriptors in a ring of 128-byte descriptors, and DAR_EN
   * there (rule 23) */
  new_ring(0, 8);
  for (unsigned v = 0; v < 3; v++) {
    eu_desc_t d = v == 0 ? flow_job(600) : de_b_job(5 + v, 200 + 100 * v, 24);
    if (v > 0) {
      de_flag(&d, 3, d.range_start + 5);
      de_flag(&d, 20, d.range_start + 7);
      d.snap_en = v == 2;
    }
    de_describe(0, add_job(0, &d), "release 1.2 descriptor in a 128-byte ring");
  }

  uint64_t  lo   = round_up(S.next, 4096);
  S.next         = lo;
  eu_desc_t base = de_b_job(5, 40, 24);
  de_flag(&base, 2, 45);
  de_set(&base, 2, 5, DE_RATIO_ONE + DE_RATIO_ONE / 4);
  de_map(&base, 0);
  S.watch[S.watches].lo = lo;
  S.watch[S.watches].hi = S.next;
  S.watches++;

  eu_desc_t bad = base;
  bad.desc_size = EU_DESC_SIZE_SMALL;
  de_require(eu_desc_validate(&bad) == 23, "DAR_EN in a 128-byte ring does not fail rule 23");
  de_describe(0, add_job(0, &bad), "DAR_EN in a 128-byte ring");
  eu_desc_t after = flow_job(700);
  de_describe(0, add_job(0, &after), "after rule 23");

  /* 256-byte ring: each variant one past a limit, then a valid job */
  new_ring_sized(1, 64, EU_DESC_SIZE_LARGE);
  const struct {
    unsigned    rule;
    const char *what;
  } rules[] = {{24, "PASS 1"},
               {24, "PASS 1 and DAR_FOLDS 0"},
               {25, "DAR_FOLDS 0"},
               {25, "DAR_FOLDS 5"},
               {25, "DAR_FOLDS 7 and DAR_RATIO 0"},
               {26, "DAR_RATIO 0"},
               {26, "DAR_RATIO 2^20"},
               {26, "DAR_RATIO 2^20 + 1, low 20 bits 1"},
               {26, "DAR_RATIO 0x80000000"},
               {26, "DAR_RATIO 0 and DAR_LOG2D 4"},
               {27, "DAR_LOG2D 4"},
               {27, "DAR_LOG2D 10"},
               {27, "DAR_LOG2D 15 and DAR_PM_BASE + 8"},
               {28, "DAR_PM_BASE + 8"},
               {28, "DAR_PM_BASE + 4"},
               {28, "DAR_ROW_STRIDE + 8"},
               {28, "DAR_ROW_STRIDE + 4"},
               {22, "CM_ROW_STRIDE below 8 R and DAR_FOLDS 0"},
               {16, "ANG_EN with ROWS 0 and DAR_LOG2D 4"}};
  for (unsigned i = 0; i < sizeof(rules) / sizeof(rules[0]); i++) {
    eu_desc_t v = base;
    switch (i) {
      case 0: v.pass = EU_PASS_DOPPLER; break;
      case 1: v.pass = EU_PASS_DOPPLER; v.dar_folds = 0; break;
      case 2: v.dar_folds = 0; break;
      case 3: v.dar_folds = 5; break;
      case 4: v.dar_folds = 7; v.dar_ratio = 0; break;
      case 5: v.dar_ratio = 0; break;
      case 6: v.dar_ratio = 1u << 20; break;
      case 7: v.dar_ratio = (1u << 20) + 1; break;
      case 8: v.dar_ratio = 0x80000000u; break;
      case 9: v.dar_ratio = 0; v.dar_log2d = 4; break;
      case 10: v.dar_log2d = 4; break;
      case 11: v.dar_log2d = 10; break;
      case 12: v.dar_log2d = 15; v.dar_pm_base += 8; break;
      case 13: v.dar_pm_base += 8; break;
      case 14: v.dar_pm_base += 4; break;
      case 15: v.dar_row_stride += 8; break;
      case 16: v.dar_row_stride += 4; break;
      case 17:
        cm_set(&v, 3, 0, CM_ALPHA);
        cm_place(&v, 0, 0);
        v.cm_row_stride = 8 * v.range_count - 16;
        v.dar_folds     = 0;
        break;
      default:
        ang_set(&v, 3, 1, 0, 0x7F, 0x1F);
        v.rows      = 0;
        v.dar_log2d = 4;
        break;
    }
    v.desc_size = EU_DESC_SIZE_LARGE;
    if (eu_desc_validate(&v) != rules[i].rule) {
      fprintf(stderr, "dar_validation: %s gives rule %u, not %u\n", rules[i].what,
              eu_desc_validate(&v), rules[i].rule);
      abort();
    }
    de_describe(1, de_add(1, &v), rules[i].what);

    /* the next descriptor runs as if nothing had happened */
    eu_desc_t next = de_valid_job(5, 60 + 3 * i, 3, 5, DE_RATIO_ONE + DE_RATIO_ONE / 8);
    de_describe(1, de_add(1, &next), "valid, after a failing one");
  }

  /* valid at each limit, each with its own buffers */
  const char *limits[] = {"DAR_FOLDS 1",     "DAR_FOLDS 4",         "DAR_RATIO 1",
                          "DAR_RATIO 2^20 - 1", "DAR_LOG2D 5 at D_B 512", "DAR_LOG2D 9 at D_B 32",
                          "DAR_ROW_STRIDE 16", "DAR_ROW_STRIDE 0",   "DAR_EN with both passes",
                          "DAR_EN 0 with words one past every limit"};
  unsigned    with_hits = 0;
  for (unsigned kind = 0; kind < sizeof(limits) / sizeof(limits[0]); kind++) {
    eu_desc_t d;
    switch (kind) {
      case 0: d = de_valid_job(6, 300, 1, 6, 3 * DE_RATIO_ONE + 77); break;
      case 1: d = de_valid_job(6, 330, 4, 6, DE_RATIO_ONE + DE_RATIO_ONE / 16); break;
      case 2: d = de_valid_job(5, 360, 4, 7, 1); break;
      case 3: d = de_valid_job(5, 390, 4, 9, EU_DAR_RATIO_MAX); break;
      case 4: d = de_valid_job(9, 420, 3, 5, DE_RATIO_ONE / 16 + 5); break;
      case 5: d = de_valid_job(5, 450, 4, 9, 16 * DE_RATIO_ONE + 1000); break;
      case 6:
        d = de_valid_job(5, 480, 3, 6, DE_RATIO_ONE + DE_RATIO_ONE / 8);
        d.dar_row_stride = 16;
        de_fill_map(&d, 30);
        break;
      case 7:
        d = de_valid_job(5, 510, 2, 6, DE_RATIO_ONE + DE_RATIO_ONE / 8);
        d.dar_row_stride = 0;
        de_fill_map(&d, 50);
        break;
      case 8: {
        d = flow_job(800);
        de_set(&d, 3, 5, DE_RATIO_ONE + DE_RATIO_ONE / 8);
        de_map(&d, 1);
        de_fill_map(&d, 40);
        break;
      }
      default:
        d = de_valid_job(5, 540, 2, 5, DE_RATIO_ONE);
        d.dar_en    = 0;
        d.dar_folds = 0;
        d.dar_log2d = 15;
        d.dar_ratio = 1u << 20;
        d.dar_pm_base += 4;
        d.dar_row_stride += 8;
        break;
    }
    d.desc_size = EU_DESC_SIZE_LARGE;
    if (eu_desc_validate(&d) != 0) {
      fprintf(stderr, "dar_validation: %s rejected by rule %u\n", limits[kind], eu_desc_validate(&d));
      abort();
    }
    unsigned n = de_add(1, &d);
    de_describe(1, n, limits[kind]);
    unsigned found = de_dry(&d, rec, 64).records;
    de_require(found > 0 && found <= 64, "a valid job without records");
    if (d.dar_en) with_hits += de_hits(rec, found) > 0;

    /* Without DAR_EN the words at 0xB0 are not fetched */
    if (!d.dar_en) {
      S.watch[S.watches].lo = S.job[1][n].desc_addr + EU_DESC_DAR;
      S.watch[S.watches].hi = S.job[1][n].desc_addr + EU_DESC_DAR + 16;
      S.watches++;
    }
  }
  de_require(with_hits >= 7, "fewer than seven valid DAR jobs with a hit");
  set_knob("dar_watch", 1);
  S.explicit_status = 1;
  S.post            = de_check_reads;
}

/* ===========================================================================
 * Errors
 * =========================================================================== */

/* Job B with rows of adjacent detections, so that record writes are still
 * outstanding when a later record's DAR read returns its error */
static eu_desc_t de_dense_job(unsigned rs, unsigned *records) {
  static uint32_t rec[128][4];
  static const struct {
    unsigned k, beat, count;
  } runs[] = {{3, 0, 6}, {21, 6, 8}, {40, 14, 6}, {63, 20, 5}};
  eu_desc_t d = de_b_job(6, rs, 100);

  /* each record alone in its beat of the map, four range bins apart */
  de_require(rs % 4 == 0, "dense job at a range start that is not a multiple of 4");
  for (unsigned i = 0; i < sizeof(runs) / sizeof(runs[0]); i++)
    for (unsigned c = 0; c < runs[i].count; c++)
      de_flag(&d, runs[i].k, rs + 4 * (runs[i].beat + c) + 1 + i % 3);
  de_set(&d, 4, 6, DE_RATIO_ONE + DE_RATIO_ONE / 16);
  de_map(&d, 1);
  de_fill_map(&d, 25);
  *records = de_dry(&d, rec, 128).records;
  de_require(*records == 25, "dense job without its 25 records");
  return d;
}

/* The cell nearest to cell want of record e whose beat no earlier read of
 * the job touches, so that the error is taken on record e */
static unsigned de_first_cell(const eu_desc_t *d, uint32_t (*rec)[4], unsigned e, unsigned want) {
  uint64_t mine[EU_DAR_MAX_CELLS], other[EU_DAR_MAX_CELLS];
  unsigned cells = de_cells(d, EU_REC_DOPPLER(rec[e][0]), EU_REC_RANGE(rec[e][0]), mine, NULL);
  for (unsigned step = 0; step < 2 * cells; step++) {
    int c = (int)want + ((step & 1) ? -(int)(step + 1) / 2 : (int)step / 2);
    if (c < 0 || c >= (int)cells) continue;
    int clash = 0;
    for (int i = 0; i < c; i++) clash |= (mine[i] & ~15ull) == (mine[c] & ~15ull);
    for (unsigned x = 0; x < e && !clash; x++) {
      unsigned n = de_cells(d, EU_REC_DOPPLER(rec[x][0]), EU_REC_RANGE(rec[x][0]), other, NULL);
      for (unsigned i = 0; i < n; i++) clash |= (other[i] & ~15ull) == (mine[c] & ~15ull);
    }
    if (!clash) return (unsigned)c;
  }
  de_require(0, "no cell of the record that only it reads");
  return 0;
}

static int post_dar_err(void) {
  int errors = 0;
  if (!E.bus) {
    printf("NOTE: no bus run, the DAR error placements are not checked\n");
    return 0;
  }
  for (unsigned p = 0; p < E.places; p++) {
    const de_place_t *pl = &E.place[p];
    const job_t      *j  = &S.job[0][pl->job];
    uint32_t          count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    unsigned          after = 0;

    /* the failing record cannot be issued, so neither it nor a later one is written */
    for (unsigned i = pl->record; j->acked.tracked && i < j->acked.records; i++)
      after += j->acked.record[i] != 0;
    int bad = !pl->seen || (pl->need_writes && pl->pending == 0) || after != 0 || !j->acked.tracked;
    printf("%s descriptor %u: %s, record %u cell %u (n %+d), response %u at %010llx, %d record "
           "writes outstanding at the error, code %u, REC_COUNT %u, acknowledged prefix %lld, %u "
           "records from the failing one written\n",
           bad ? "ERROR: DAR error" : "DAR error", pl->job, pl->what, pl->record, pl->cell, pl->fold,
           pl->resp, (unsigned long long)S.inj[pl->inject].addr, pl->seen ? pl->pending : -1,
           EU_CPL_CODE(eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_WORD)), count,
           (long long)acked_prefix(j), after);
    errors += bad;
  }
  return errors + de_check_reads();
}

static void de_place(unsigned job, uint32_t (*rec)[4], unsigned e, unsigned c, unsigned resp,
                     int need_writes, const char *what) {
  const eu_desc_t *d = &S.job[0][job].desc;
  uint64_t         addr[EU_DAR_MAX_CELLS];
  int              fold[EU_DAR_MAX_CELLS];
  de_place_t      *pl = &E.place[E.places++];
  c                   = de_first_cell(d, rec, e, c);
  de_cells(d, EU_REC_DOPPLER(rec[e][0]), EU_REC_RANGE(rec[e][0]), addr, fold);
  pl->job         = job;
  pl->record      = e;
  pl->cell        = c;
  pl->fold        = fold[c];
  pl->resp        = resp;
  pl->inject      = S.injects;
  pl->need_writes = need_writes;
  pl->what        = what;
  add_inject(addr[c], 0, resp);
}

/* A read error on DAR reads early, in the middle and on the last record,
 * with record writes outstanding, an error on the second descriptor fetch
 * beat, and an abort with the failing DAR read outstanding. Each is
 * followed by a job that runs normally. */
static void case_dar_err_sweep(void) {
  static uint32_t rec[128][4];
  static const struct {
    unsigned    record;
    unsigned    cell;
    unsigned    resp;
    int         need_writes;
    const char *what;
  } at[] = {{2, 0, 2, 1, "early, first cell of the record"},
            {4, 47, 3, 1, "early, last cell of the record"},
            {12, 0, 2, 1, "middle, first cell"},
            {13, 22, 3, 1, "middle, a cell of a later hypothesis"},
            {19, 5, 2, 1, "middle of a row of records"},
            {24, 0, 2, 1, "the last record, first cell"},
            {24, 47, 3, 1, "the last record, last cell"}};
  unsigned        records;
  memset(&E, 0, sizeof(E));
  new_ring_sized(0, 32, EU_DESC_SIZE_LARGE);
  eu_desc_t t = de_dense_job(300, &records);
  de_dry(&t, rec, 128);

  for (unsigned i = 0; i < sizeof(at) / sizeof(at[0]); i++) {
    eu_desc_t d = t;
    d.rec_base  = alloc(16ull * (t.rec_limit + 1));
    de_move_map(&d);
    unsigned n = de_add(0, &d);
    de_place(n, rec, at[i].record, at[i].cell, at[i].resp, at[i].need_writes, at[i].what);
    de_describe(0, n, at[i].what);

    eu_desc_t next = t;
    next.rec_base  = alloc(16ull * (t.rec_limit + 1));
    de_describe(0, de_add(0, &next), "after the error");
  }

  /* SLVERR on the words at 0xB0, a descriptor fetch error */
  eu_desc_t f = t;
  f.rec_base  = alloc(16ull * (t.rec_limit + 1));
  unsigned n  = de_add(0, &f);
  add_inject(S.job[0][n].desc_addr + EU_DESC_DAR, 0, 2);
  de_describe(0, n, "SLVERR on the fetch beat at 0xB0");
  eu_desc_t next = t;
  next.rec_base  = alloc(16ull * (t.rec_limit + 1));
  de_describe(0, de_add(0, &next), "after the fetch error");

  /* ABORT while the failing DAR read is outstanding: the error still
   * arrives before the completion, so the code is AXI */
  eu_desc_t a = t;
  a.rec_base  = alloc(16ull * (t.rec_limit + 1));
  de_move_map(&a);
  n = de_add(0, &a);
  set_variant(n, VAR_FLUSH_RDERR);
  de_place(n, rec, 8, 3, 3, 0, "ABORT with the failing read outstanding");
  set_knob("read_err_addr", (int64_t)(S.inj[S.injects - 1].addr & ~15ull & EU_MEM_ADDR_MASK));
  de_describe(0, n, "ABORT with the failing DAR read outstanding");
  next          = t;
  next.rec_base = alloc(16ull * (t.rec_limit + 1));
  de_describe(0, de_add(0, &next), "after the abort");

  S.step            = 1;
  S.explicit_status = 1;
  S.post            = post_dar_err;
  set_knob("step", 1);
  set_knob("dar_watch", 1);
  set_knob("rd_lat_min", 40);
  set_knob("rd_lat_max", 120);
  set_knob("wr_lat_min", 200);
  set_knob("wr_lat_max", 400);
}

/* ===========================================================================
 * Errors on the first fetch run
 * =========================================================================== */

/* Slots 0 and 16 start 128 bytes below a 4-KB boundary, so their first run
 * is split after eight beats */
#define DE_FETCH_SLOTS   21
#define DE_FETCH_SPLIT   16

static int post_dar_fetch_err(void) {
  int errors = 0;
  if (!E.bus) {
    printf("ERROR: %s: no bus run, the reads of the beats at 0xB0 are not checked\n", S.name);
    return 1;
  }

  /* one single-beat burst at 0xB0 for a fetch that goes on, none after an error */
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    const job_t *j      = &S.job[0][n];
    int          failed = 0;
    for (unsigned f = 0; f < E.fetches; f++) failed |= E.fetch_job[f] == n;
    unsigned want = !failed && eu_fetch_dar(&j->desc);
    int      bad  = E.dar_beat_reads[0][n] != want || E.dar_beat_long[0][n] != 0;
    printf("%s%s descriptor %u at %010llx: DAR_EN %u, %s, %u bursts read the beat at 0xB0 "
           "(%u of them longer than one beat), expected %u\n",
           bad ? "ERROR: " : "", S.name, n, (unsigned long long)j->desc_addr, j->desc.dar_en,
           failed ? "fetch error on the first run" : "fetched", E.dar_beat_reads[0][n],
           E.dar_beat_long[0][n], want);
    errors += bad;
  }

  /* status words of a failed fetch: AXI, the first failing beat, counts 0 */
  for (unsigned f = 0; f < E.fetches; f++) {
    const job_t *j = &S.job[0][E.fetch_job[f]];
    uint32_t     got[8];
    uint32_t     want[8] = {EU_CPL_DONE | EU_CODE_AXI, 0, 0, 0, 0, (uint32_t)E.fetch_addr[f],
                            (uint32_t)((E.fetch_addr[f] >> 32) & 0xFFu) | (E.fetch_resp[f] << 9), 0};
    int          bad = 0;
    for (unsigned w = 0; w < 8; w++) {
      got[w] = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_WORD + 4 * w);
      bad |= got[w] != want[w];
    }
    printf("%s%s descriptor %u status: %08x %08x %08x %08x %08x %08x %08x %08x\n",
           bad ? "ERROR: " : "", S.name, E.fetch_job[f], got[0], got[1], got[2], got[3], got[4],
           got[5], got[6], got[7]);
    if (bad)
      printf("ERROR: %s descriptor %u status expected: %08x 0 0 0 0 %08x %08x 0\n", S.name,
             E.fetch_job[f], want[0], want[5], want[6]);
    errors += bad;
  }
  return errors + de_check_reads();
}

/* Error responses on beats of the first fetch run of 256-byte descriptors,
 * most of them with DAR_EN, each followed by a DAR job that runs. The
 * failing descriptors' own buffers are watched for any access. */
static void case_dar_fetch_err(void) {
  static const struct {
    unsigned    beat;
    unsigned    resp;
    unsigned    later;
    int         dar_en;
    const char *what;
  } at[] = {{9, 3, 0, 1, "DECERR on beat 9, in the second burst of a split run"},
            {0, 2, 0, 1, "SLVERR on beat 0, the CTRL word"},
            {0, 2, 0, 0, "SLVERR on beat 0 of a descriptor without DAR_EN"},
            {5, 3, 0, 1, "DECERR on beat 5"},
            {10, 2, 0, 1, "SLVERR on beat 10, the last of the run"},
            {10, 3, 0, 0, "DECERR on beat 10 of a descriptor without DAR_EN"},
            {4, 2, 7, 1, "SLVERR on beat 4 and DECERR on beat 7"},
            {8, 3, 0, 1, "DECERR on beat 8, the angle words"},
            {7, 2, 0, 1, "SLVERR on beat 7, the last of the first burst of a split run"},
            {1, 2, 0, 1, "SLVERR on beat 1"}};
  const unsigned places = sizeof(at) / sizeof(at[0]);
  eu_desc_t      bad[sizeof(at) / sizeof(at[0])];
  memset(&E, 0, sizeof(E));

  uint64_t base = round_up(S.next, 4096) + 4096 - 128;
  ring4k_at(0, base, DE_FETCH_SLOTS, EU_DESC_SIZE_LARGE);

  /* The testbench returns 0xDEADBEEF on an error beat, which has DAR_EN set,
   * so an error on beat 0 also checks that its data are not used. */
  uint64_t lo = round_up(S.next, 4096);
  S.next      = lo;
  for (unsigned i = 0; i < places; i++) {
    bad[i]        = de_valid_job(5, 40 + 30 * i, 3, 5 + i % 3, DE_RATIO_ONE + DE_RATIO_ONE / 8);
    bad[i].dar_en = at[i].dar_en;
  }
  S.watch[S.watches].lo = lo;
  S.watch[S.watches].hi = S.next;
  S.watches++;

  for (unsigned i = 0; i < places; i++) {
    unsigned n = de_add(0, &bad[i]);
    uint64_t a = S.job[0][n].desc_addr;
    de_require(ring4k_straddles(0, n) == (n % DE_FETCH_SPLIT == 0), "split run not where planned");
    de_require(!at[i].later || at[i].later > at[i].beat, "second error before the first");
    add_inject(a + 16ull * at[i].beat, 0, at[i].resp);
    if (at[i].later) {
      add_inject(a + 16ull * at[i].later, 0, at[i].resp ^ 1);
      S.inj[S.injects - 1].tag = EU_ACC_FETCH;
    }
    E.fetch_job[E.fetches]    = n;
    E.fetch_addr[E.fetches]   = (a + 16ull * at[i].beat) & EU_MEM_ADDR_MASK;
    E.fetch_resp[E.fetches++] = at[i].resp;
    de_describe(0, n, at[i].what);

    eu_desc_t next = de_valid_job(5 + i % 2, 400 + 50 * i, 2 + i % 3, 5 + i % 4,
                                  DE_RATIO_ONE + DE_RATIO_ONE / 16);
    de_describe(0, de_add(0, &next), "after the fetch error");
  }

  S.explicit_status = 1;
  S.post            = post_dar_fetch_err;
  set_knob("dar_watch", 1);
}

/* ===========================================================================
 * Reset
 * =========================================================================== */

/* Reset with DAR reads in flight, then a DAR job in a ring of its own */
static void case_dar_reset(void) {
  unsigned records;
  memset(&E, 0, sizeof(E));
  new_ring_sized(0, 4, EU_DESC_SIZE_LARGE);
  eu_desc_t d = de_dense_job(500, &records);
  de_add(0, &d);

  new_ring_sized(1, 4, EU_DESC_SIZE_LARGE);
  eu_desc_t again = d;
  again.rec_base  = alloc(16ull * (d.rec_limit + 1));
  de_add(1, &again);
  eu_desc_t other = de_valid_job(7, 700, 3, 8, 3 * DE_RATIO_ONE / 2);
  de_add(1, &other);
  set_knob("dar_watch", 1);
  set_knob("reset_dar_reads", 150 + eu_rng_below(&S.rng, 300));
  S.post = de_check_reads;
}

/* ===========================================================================
 * Abort sweep
 * =========================================================================== */

static int post_dar_abort_sweep(void) {
  unsigned during = 0, waiting = 0, between = 0, swept = 0;
  int      errors = post_sweep();
  if (S.ring[0].count == 0 || W.seen[1] == 0) return errors;
  for (unsigned n = 0; n < S.ring[0].count && n < MAX_JOBS; n++) {
    const eu_desc_t *d = &S.job[0][n].desc;
    unsigned         per = 3 * de_hyp(d);
    if (W.kind[n] != SWEEP_CM || !E.abort_seen[n] || sweep_code(n) != EU_CODE_ABORTED) continue;
    swept++;
    if (E.abort_in_flight[n] != 0) during++;
    if (E.abort_reads[n] > per * E.abort_records[n]) waiting++;
    if (E.abort_in_flight[n] == 0 && E.abort_reads[n] == per * E.abort_records[n] &&
        E.abort_records[n] > 0 && E.abort_records[n] < W.records)
      between++;
  }
  printf("%s: %u aborts ended ABORTED: %u with DAR reads in flight, %u with a record waiting for "
         "its result, %u between records; at least %d of each required\n",
         S.name, swept, during, waiting, between, DE_SWEEP_MIN_HITS);
  if (during < DE_SWEEP_MIN_HITS || waiting < DE_SWEEP_MIN_HITS || between < DE_SWEEP_MIN_HITS) {
    printf("ERROR: %s: the sweep missed a phase of the DAR reads\n", S.name);
    errors++;
  }
  return errors + de_check_reads();
}

/* A copy of the sweep job whose power map and records lie in fresh pages at
 * the same page offsets, so that its bus traffic is classified as its own
 * and every copy runs with the same timing. Job A's map is shared. */
static eu_desc_t de_sweep_copy(const eu_desc_t *t) {
  eu_desc_t d   = *t;
  uint64_t  pm  = DE_WORD_BYTES * (uint64_t)t->range_start & ~15ull;
  uint64_t  pms = (uint64_t)t->pm_row_stride * dsize(t) + 32;
  d.pm_base     = (move_area((t->pm_base + pm) & EU_MEM_ADDR_MASK, pms, 1) - pm) & EU_MEM_ADDR_MASK;
  d.rec_base    = move_area(t->rec_base, (uint64_t)rec_bytes(t) * (t->rec_limit + 1), 0);
  return d;
}

/* Aborts every few cycles from before the first row read of a small DAR job
 * to past its completion write, each behind and ahead of a clean copy */
static void case_dar_abort_sweep(void) {
  static uint32_t rec[16][4];
  memset(&W, 0, sizeof(W));
  memset(&E, 0, sizeof(E));
  new_ring_sized(0, 2 * (DE_SWEEP_SPAN / DE_SWEEP_EVERY) + 8, EU_DESC_SIZE_LARGE);
  eu_desc_t t = de_b_job(5, 301, 6);
  de_flag(&t, 2, 302);
  de_flag(&t, 2, 304);
  de_flag(&t, 11, 303);
  de_flag(&t, 25, 305);
  t.rec_limit = 16;
  de_set(&t, 3, 5, DE_RATIO_ONE + DE_RATIO_ONE / 8);
  de_map(&t, 0);
  de_fill_map(&t, 30);
  W.records = de_dry(&t, rec, 16).records;
  de_require(W.records == 4, "sweep job without its four records");
  add_step(&t, SWEEP_CLEAN, 0);
  eu_desc_t d = de_sweep_copy(&t);
  add_step(&d, SWEEP_CLEAN, 1);
  for (unsigned i = 0; i < DE_SWEEP_SPAN; i += DE_SWEEP_EVERY) {
    d = de_sweep_copy(&t);
    add_step(&d, SWEEP_CLEAN, 0);
    d = de_sweep_copy(&t);
    add_step(&d, SWEEP_CM, i);
  }
  d = de_sweep_copy(&t);
  add_step(&d, SWEEP_CLEAN, 0);
  S.post = post_dar_abort_sweep;
  sweep_knobs();
  set_knob("dar_watch", 1);
}

/* ===========================================================================
 * Range-pass budget
 * =========================================================================== */

static unsigned de_dut_records(const job_t *j, unsigned *hits, unsigned *resolved) {
  uint32_t count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
  *hits          = 0;
  *resolved      = 0;
  for (uint32_t i = 0; i < count; i++) {
    uint32_t w0 = eu_mem_rd32(S.dut, j->desc.rec_base + (uint64_t)rec_bytes(&j->desc) * i);
    if (!(w0 & EU_REC_DAR_HIT)) continue;
    (*hits)++;
    for (unsigned t = 0; t < E.truths; t++)
      if (E.truth_k[t] == EU_REC_DOPPLER(w0) && E.truth_r[t] == EU_REC_RANGE(w0) &&
          E.truth_fold[t] == EU_REC_DAR_FOLD(w0))
        (*resolved)++;
  }
  return count;
}

static int post_dar_perf(void) {
  static const char *const name[4] = {"without DAR_EN", "with DAR_EN at H = 16",
                                      "SNAP_EN at C = 192 without DAR_EN",
                                      "SNAP_EN at C = 192 with DAR_EN"};
  int errors = 0;
  if (!S.perf_seen) {
    printf("NOTE: no bus run, the cycles of the range pass are not measured\n");
    return 0;
  }
  for (unsigned i = 0; i < 4; i++) {
    const job_t *j = &S.job[0][E.perf[i]];
    unsigned     hits, resolved;
    unsigned     count = de_dut_records(j, &hits, &resolved);
    int          bad   = !j->perf_valid || count != DE_PERF_TARGETS ||
               (j->desc.dar_en ? hits != DE_PERF_TARGETS || resolved != DE_PERF_TARGETS : hits != 0);
    printf("%sDAR PERF: %s: %u cycles, %u records, %u with DAR_HIT, %u at the true fold\n",
           bad ? "ERROR: " : "", name[i], j->perf_job, count, hits, resolved);
    errors += bad;
  }
  const job_t *plain = &S.job[0][E.perf[0]], *dar = &S.job[0][E.perf[1]];
  const job_t *snap = &S.job[0][E.perf[2]], *snap_dar = &S.job[0][E.perf[3]];
  double       ratio = plain->perf_job ? (double)dar->perf_job / plain->perf_job : 0.0;
  double       snap_ratio = snap->perf_job ? (double)snap_dar->perf_job / snap->perf_job : 0.0;
  printf("DAR PERF: R %u, D %u, OS P %u G %u, %u targets, read latency %lld to %lld, stalls "
         "%lld%%: %u cycles without DAR_EN, %u with at H = %u, ratio %.3f (%+.1f%%), limit +%d%%\n",
         dar->desc.range_count, dsize(&dar->desc), dar->desc.rcfar.p, dar->desc.rcfar.g,
         DE_PERF_TARGETS, (long long)eu_case_knob("rd_lat_min"),
         (long long)eu_case_knob("rd_lat_max"), (long long)eu_case_knob("stall_pct"),
         plain->perf_job, dar->perf_job, de_hyp(&dar->desc), ratio, 100.0 * (ratio - 1.0),
         DE_PERF_LIMIT_PCT);
  printf("DAR PERF: with SNAP_EN at C = %u: %u cycles without DAR_EN, %u with, ratio %.3f "
         "(%+.1f%%), reported only\n",
         snap->desc.chan, snap->perf_job, snap_dar->perf_job, snap_ratio,
         100.0 * (snap_ratio - 1.0));
  if (ratio == 0.0 || ratio > 1.0 + DE_PERF_LIMIT_PCT / 100.0) {
    printf("ERROR: the range pass with DAR_EN takes %.1f%% more cycles, limit %d%%\n",
           100.0 * (ratio - 1.0), DE_PERF_LIMIT_PCT);
    errors++;
  }
  return errors + de_check_reads();
}

/* Targets at distinct range bins, each planted in job A's map at the cell of
 * a drawn fold, and nothing else flagged there, so every record resolves */
static void case_dar_perf(void) {
  static uint32_t rec[256][4];
  eu_scene_t      s;
  memset(&E, 0, sizeof(E));
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);
  eu_desc_t d = job_default(8, 1, 237, 294);
  d.pass      = EU_PASS_RANGE;
  d.combine   = EU_COMBINE_RANGE;
  set_cfar(&d.rcfar, EU_MODE_OS, 16, 2, 0, 24, os_scale(16, 24, 1e-7));
  layout_t l = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, DE_NOISE);
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.0, 0, 0);

  /* the ratio 17/16 puts the 16 hypotheses 16 bins apart at D_A = D_B = 256 */
  de_set(&d, 4, 8, DE_RATIO_ONE + DE_RATIO_ONE / 16);
  de_map(&d, 0);
  de_fill_map(&d, 0);
  unsigned used[1024] = {0};
  E.truths            = 0;
  while (E.truths < DE_PERF_TARGETS) {
    unsigned r = d.range_start + pick(d.range_count);
    unsigned k = pick(dsize(&d));
    if (used[r]) continue;
    used[r] = 1;
    uint32_t power = (uint32_t)(DE_NOISE * (200.0 + 300.0 * eu_rng_uniform(&S.rng)));
    eu_mem_wr32(S.init, d.pm_base + (uint64_t)k * d.pm_row_stride + 4ull * r, power);
    int      fold = (int)pick(16) - 8;
    eu_dar_cfg c;
    de_cfg(&d, &c);
    eu_mem_wr32(S.init, de_word_addr(&d, eu_dar_centre(&c, k, fold), r),
                DE_FLAG | (uint32_t)(DE_NOISE * 50.0));
    E.truth_k[E.truths]    = k;
    E.truth_r[E.truths]    = r;
    E.truth_fold[E.truths] = fold;
    E.truths++;
  }
  eu_job_res_t res = de_dry(&d, rec, 256);
  printf("%s: %u records in the model, %u with DAR_HIT\n", S.name, res.records,
         de_hits(rec, res.records < 256 ? res.records : 256));
  de_require(res.records == DE_PERF_TARGETS && de_hits(rec, DE_PERF_TARGETS) == DE_PERF_TARGETS,
             "the model does not detect and resolve every target");

  eu_desc_t plain = d;
  plain.dar_en    = 0;
  E.perf[0]       = de_add(0, &plain);
  eu_desc_t dar   = d;
  dar.rec_base    = alloc(16ull * (d.rec_limit + 1));
  E.perf[1]       = de_add(0, &dar);

  /* the same job with snapshots of 192 channels, reported only */
  eu_desc_t snap = d;
  snap.chan      = 192;
  snap.snap_en   = 1;
  layout_t  ls   = layout_for(&snap);
  eu_desc_t tmp  = snap;
  place(&tmp, &ls);
  snap.dc_base         = tmp.dc_base;
  snap.dc_range_stride = tmp.dc_range_stride;
  snap.dc_chan_stride  = tmp.dc_chan_stride;
  snap.snap_base       = tmp.snap_base;
  snap.snap_stride     = tmp.snap_stride;
  snap.rec_base        = tmp.rec_base;
  snap.dar_en          = 0;
  E.perf[2]            = de_add(0, &snap);
  eu_desc_t snap_dar   = snap;
  snap_dar.dar_en      = 1;
  snap_dar.rec_base    = alloc(16ull * (d.rec_limit + 1));
  snap_dar.snap_base   = alloc((uint64_t)snap.snap_stride * (d.rec_limit + 1));
  E.perf[3]            = de_add(0, &snap_dar);

  S.post = post_dar_perf;
  S.step = 1;
  set_knob("step", 1);
  set_knob("dar_watch", 1);
  set_knob("rd_lat_min", 120);
  set_knob("rd_lat_max", 200);
  set_knob("stall_pct", 10);
}
