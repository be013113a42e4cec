/* =============================================================================
 * eu_case_cm_close.c : clutter-map errors, odd rows and Doppler-pass drain
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, whose case state it shares. */

/* Steps, as in tb_cm_close.svh */
#define CMC_CLEAN       0
#define CMC_ERR_RD      1 /* map read error on read beat index */
#define CMC_ERR_WR      2 /* map write error on the burst of write beat index */
#define CMC_ERR_PM      3 /* power-map read error on the first beat of row 0 */
#define CMC_ABORT_START 4 /* abort at the first range-pass read address */
#define CMC_ABORT_RD    5 /* abort once read beat index is received */
#define CMC_ABORT_WR    6 /* abort once write beat index is sent */
#define CMC_ABORT_LASTB 7 /* abort with the response of the last map write held */
#define CMC_HOLD        8 /* write channels held around the last Doppler-cube writes */
#define CMC_KINDS       9

/* Arguments of a step, as in tb_cm_close.svh */
#define CMC_ARG_RD_BEATS 0
#define CMC_ARG_WR_BEATS 1
#define CMC_ARG_DC_BEATS 2
#define CMC_ARG_LEAD     3
#define CMC_ARG_MASK     4
#define CMC_ARG_CYCLES   5
#define CMC_ARG_CHECK    6
#define CMC_ARGS         7

/* Bus state of the map traffic where an error or abort landed */
#define CMC_AT_NONE      0 /* no map beat yet */
#define CMC_AT_READS     1 /* map reads, no map write beat */
#define CMC_AT_BOTH      2 /* map reads (or with CM_INIT writes) under way */
#define CMC_AT_LAST_READ 3 /* every map word received, write beats to go */
#define CMC_AT_RESPONSES 4 /* every map write beat sent, responses outstanding */
#define CMC_AT_STATES    5

#define CMC_VARIANTS     4

static struct {
  unsigned kind[MAX_JOBS];
  unsigned index[MAX_JOBS];
  unsigned variant[MAX_JOBS];
  int64_t  arg[MAX_JOBS][CMC_ARGS];
  int      armed[MAX_JOBS];
  int      landed[MAX_JOBS];
  unsigned state[MAX_JOBS];
  uint32_t records[MAX_JOBS];
  uint64_t words[MAX_JOBS];
  int      completed[MAX_JOBS];
  unsigned hit[CMC_VARIANTS][CMC_KINDS][CMC_AT_STATES];
  unsigned variants;
  char     what[CMC_VARIANTS][64];
  unsigned completions;
  unsigned holds;
  unsigned hold_reads;
  unsigned reads_wanted;
  int      hold_read[MAX_JOBS];
  int      errors;
  int      bus_seen;
  eu_mem_t *exp;
} CC;

static const char *const cmc_state_name[CMC_AT_STATES] = {
    "no map beat yet", "map reads only", "map traffic under way", "every map word received",
    "every map write beat sent"};

static const char *const cmc_kind_name[CMC_KINDS] = {
    "clean",       "read error",  "write error", "row error",  "abort at start",
    "abort on read", "abort on write", "abort, last response held", "write hold"};

static void cmc_reset(void) {
  eu_mem_free(CC.exp);
  memset(&CC, 0, sizeof(CC));
}

/* ===========================================================================
 * Map beats
 * =========================================================================== */

/* Beats of the row runs of one map, in the order the rows are processed */
static uint64_t cmc_beats(const eu_desc_t *d, uint64_t base) {
  uint64_t beats = 0;
  for (unsigned k = 0; k < dsize(d); k++) {
    uint64_t lo, hi;
    cms_run(d, base, k, &lo, &hi);
    beats += (hi - lo) / 16;
  }
  return beats;
}

/* Address of beat index (from 1) of that sequence */
static uint64_t cmc_beat(const eu_desc_t *d, uint64_t base, uint64_t index) {
  for (unsigned k = 0; k < dsize(d); k++) {
    uint64_t lo, hi;
    cms_run(d, base, k, &lo, &hi);
    if (index <= (hi - lo) / 16) return lo + 16 * (index - 1);
    index -= (hi - lo) / 16;
  }
  cm_require(0, "map beat out of range");
  return 0;
}

static unsigned cmc_add(const eu_desc_t *d, unsigned kind, unsigned index, unsigned variant) {
  unsigned n = cm_add(0, d);
  const eu_desc_t *e = &S.job[0][n].desc;
  CC.kind[n]    = kind;
  CC.index[n]   = index;
  CC.variant[n] = variant;
  if (cm_active(e)) {
    CC.arg[n][CMC_ARG_RD_BEATS] = e->cm_init ? 0 : (int64_t)cmc_beats(e, e->cm_in_base);
    CC.arg[n][CMC_ARG_WR_BEATS] = (int64_t)cmc_beats(e, e->cm_out_base);
  }
  if (e->pass & EU_PASS_DOPPLER)
    CC.arg[n][CMC_ARG_DC_BEATS] = (int64_t)e->chan * e->range_count * dsize(e) / 4;
  CC.arg[n][CMC_ARG_CHECK] = kind == CMC_CLEAN || kind == CMC_HOLD;
  return n;
}

/* Expected outputs of every job, for the check at its completion. Jobs own
 * their buffers, so one run over the ring gives each job's own. */
static void cmc_expect(void) {
  eu_job_res_t res;
  CC.exp = eu_mem_new(EU_FILL_PATTERN);
  eu_mem_copy(CC.exp, S.init);
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    const job_t *j = &S.job[0][n];
    eu_model_job_size(CC.exp, j->desc_addr, desc_bytes(&j->desc), EU_PASS_BOTH, &res, NULL, NULL);
    CC.arg[n][CMC_ARG_CHECK] &= res.rule == 0;
    CC.records[n] = res.records;
  }
}

/* ===========================================================================
 * Testbench hooks
 * =========================================================================== */

int eu_cmc_step(int index) {
  if (index < 0 || index >= MAX_JOBS) return 0;
  return (int)(CC.kind[index] << 16 | CC.index[index]);
}

long long eu_cmc_arg(int index, int which) {
  if (index < 0 || index >= MAX_JOBS || which < 0 || which >= CMC_ARGS) return 0;
  return (long long)CC.arg[index][which];
}

/* The error of a step is injected when its descriptor is released, so that
 * the model self-test, which has no bus, runs the ring clean */
void eu_cmc_arm(int index) {
  if (index < 0 || (unsigned)index >= S.ring[0].count || CC.armed[index]) return;
  const eu_desc_t *d = &S.job[0][index].desc;
  CC.armed[index]    = 1;
  CC.bus_seen        = 1;
  switch (CC.kind[index]) {
    case CMC_ERR_RD:
      add_inject(cmc_beat(d, d->cm_in_base, CC.index[index]), 0, 2 + (CC.index[index] & 1));
      break;
    case CMC_ERR_WR:
      add_inject(cmc_beat(d, d->cm_out_base, CC.index[index]), 1, 3 - (CC.index[index] & 1));
      break;
    case CMC_ERR_PM:
      add_inject(d->pm_base + 4ull * d->range_start, 0, 2);
      break;
    default: break;
  }
}

/* Map beats of the job when its error response or abort landed */
void eu_cmc_landed(int index, long long rd_beats, long long wr_beats) {
  if (index < 0 || (unsigned)index >= S.ring[0].count) return;
  const int64_t *a     = CC.arg[index];
  unsigned       state = CMC_AT_BOTH;
  if (rd_beats == 0 && wr_beats == 0) state = CMC_AT_NONE;
  else if (wr_beats >= a[CMC_ARG_WR_BEATS]) state = CMC_AT_RESPONSES;
  else if (a[CMC_ARG_RD_BEATS] != 0 && rd_beats >= a[CMC_ARG_RD_BEATS]) state = CMC_AT_LAST_READ;
  else if (wr_beats == 0) state = CMC_AT_READS;
  if (CC.landed[index]) return;
  CC.landed[index] = 1;
  CC.state[index]  = state;
  CC.hit[CC.variant[index]][CC.kind[index]][state]++;
}

/* Whole words of a job's buffers committed by the memory, the completion
 * status aside */
static uint64_t cmc_words(int index) {
  uint64_t words = 0;
  for (unsigned tag = 0; tag < EU_ACC_TAGS; tag++)
    if (tag != EU_ACC_CPL) words += S.job[0][index].words[tag];
  return words;
}

/* Writes committed for a job after its completion address */
static int cmc_late_writes(void) {
  int errors = 0;
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    if (!CC.completed[n]) {
      printf("ERROR: %s descriptor %u: no completion address seen\n", S.name, n);
      errors++;
    } else if (cmc_words((int)n) != CC.words[n]) {
      printf("ERROR: %s descriptor %u: %llu words of its buffers written after its completion "
             "address\n",
             S.name, n, (unsigned long long)(cmc_words((int)n) - CC.words[n]));
      errors++;
    }
  }
  return errors;
}

/* Bytes of one output span of a job in the DUT image against the model */
typedef struct {
  uint64_t    bad;
  uint64_t    first;
  const char *what;
} cmc_diff_t;

static void cmc_compare(uint64_t addr, uint64_t len, const char *what, cmc_diff_t *diff) {
  for (uint64_t b = 0; b < len; b++) {
    uint64_t a = (addr + b) & EU_MEM_ADDR_MASK;
    if (eu_mem_rd8(S.dut, a) == eu_mem_rd8(CC.exp, a)) continue;
    if (diff->bad++ == 0) {
      diff->first = a;
      diff->what  = what;
    }
  }
}

/* Outputs of a job against the model when its completion address is
 * accepted, by which time every other write of the job must be answered */
int eu_cmc_completion(int index) {
  if (index < 0 || (unsigned)index >= S.ring[0].count) return 0;
  CC.words[index]     = cmc_words(index);
  CC.completed[index] = 1;
  if (!CC.exp || !CC.arg[index][CMC_ARG_CHECK]) return 0;
  const eu_desc_t *d    = &S.job[0][index].desc;
  uint32_t         rec  = CC.records[index] < d->rec_limit ? CC.records[index] : d->rec_limit;
  unsigned         D    = dsize(d);
  cmc_diff_t       diff = {0, 0, ""};

  if (d->pass & EU_PASS_DOPPLER) {
    for (unsigned c = 0; c < d->chan; c++)
      for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++)
        cmc_compare(d->dc_base + (uint64_t)c * d->dc_chan_stride + (uint64_t)r * d->dc_range_stride,
                    4ull * D, "Doppler cube", &diff);
    for (unsigned k = 0; k < D; k++)
      cmc_compare(d->pm_base + (uint64_t)k * d->pm_row_stride + 4ull * d->range_start,
                  4ull * d->range_count, "power map", &diff);
  }
  if (d->pass & EU_PASS_RANGE) {
    cmc_compare(d->rec_base, (uint64_t)rec_bytes(d) * rec, "records", &diff);
    for (uint32_t i = 0; d->snap_en && i < rec; i++)
      cmc_compare(d->snap_base + (uint64_t)i * d->snap_stride, 4ull * d->chan, "snapshots", &diff);
    for (unsigned k = 0; cm_active(d) && k < D; k++)
      cmc_compare(cm_addr(d->cm_out_base, d, k, d->range_start), 8ull * d->range_count,
                  "clutter map", &diff);
  }

  CC.completions++;
  if (diff.bad) {
    printf("ERROR: %s descriptor %d: at its completion address %llu bytes of its outputs differ "
           "from the model, the first at %010llx in the %s (dut %02x expected %02x)\n",
           S.name, index, (unsigned long long)diff.bad, (unsigned long long)diff.first, diff.what,
           eu_mem_rd8(S.dut, diff.first), eu_mem_rd8(CC.exp, diff.first));
    CC.errors++;
  }
  return diff.bad ? 1 : 0;
}

/* Facts of one write hold: Doppler-cube beats accepted when it began and
 * ended, reads accepted and cycles a write waited while it lasted */
void eu_cmc_hold(int index, long long dc_from, long long dc_to, long long reads, long long waited) {
  if (index < 0 || (unsigned)index >= S.ring[0].count) return;
  const int64_t *a = CC.arg[index];
  CC.holds++;
  CC.bus_seen = 1;
  CC.hold_reads += reads != 0;
  CC.hold_read[index] = reads != 0;
  printf("HOLD descriptor %d: mask %lld for %lld cycles from %lld of %lld Doppler-cube beats "
         "(lead %lld) to %lld, %lld reads accepted and %lld cycles of held writes meanwhile\n",
         index, (long long)a[CMC_ARG_MASK], (long long)a[CMC_ARG_CYCLES], dc_from,
         (long long)a[CMC_ARG_DC_BEATS], (long long)a[CMC_ARG_LEAD], dc_to, reads, waited);
  if (waited == 0) {
    printf("ERROR: %s descriptor %d: no write was held by the hold\n", S.name, index);
    CC.errors++;
  }
}

/* ===========================================================================
 * Summaries
 * =========================================================================== */

static int post_cm_err_sweep(void) {
  int errors = CC.errors;
  if (!CC.bus_seen) {
    printf("NOTE: no bus run, the placement checks of %s are skipped\n", S.name);
    return 0;
  }
  errors += cmc_late_writes();
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    const job_t *j = &S.job[0][n];
    if (CC.kind[n] == CMC_CLEAN) continue;
    uint32_t cpl = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_WORD);
    printf("CM SWEEP descriptor %3u variant %u %-26s at beat %3u: %s, code %u, REC_COUNT %u\n", n,
           CC.variant[n], cmc_kind_name[CC.kind[n]], CC.index[n],
           CC.landed[n] ? cmc_state_name[CC.state[n]] : "not landed", EU_CPL_CODE(cpl),
           eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT));
    if (!CC.landed[n]) {
      printf("ERROR: %s descriptor %u: the %s was never seen on the bus\n", S.name, n,
             cmc_kind_name[CC.kind[n]]);
      errors++;
    }
  }

  /* where each family landed, per variant */
  for (unsigned v = 0; v < CC.variants; v++) {
    for (unsigned k = CMC_ERR_RD; k < CMC_HOLD; k++) {
      unsigned total = 0;
      char     line[256];
      int      used = snprintf(line, sizeof(line), "CM SWEEP %s, %s:", CC.what[v], cmc_kind_name[k]);
      for (unsigned s = 0; s < CMC_AT_STATES; s++) {
        total += CC.hit[v][k][s];
        used += snprintf(line + used, sizeof(line) - (size_t)used, " %u %s%s", CC.hit[v][k][s],
                         cmc_state_name[s], s + 1 < CMC_AT_STATES ? "," : "");
      }
      if (total) printf("%s\n", line);
    }

    /* aborts must reach every state the variant has, errors the states
     * their beats can reach */
    unsigned aborts[CMC_AT_STATES] = {0};
    for (unsigned k = CMC_ABORT_START; k <= CMC_ABORT_LASTB; k++)
      for (unsigned s = 0; s < CMC_AT_STATES; s++) aborts[s] += CC.hit[v][k][s];
    int init = strstr(CC.what[v], "CM_INIT 1") != NULL;
    for (unsigned s = 0; s < CMC_AT_STATES; s++) {
      if (init && (s == CMC_AT_READS || s == CMC_AT_LAST_READ)) continue;
      if (aborts[s] == 0) {
        printf("ERROR: %s %s: no abort landed %s\n", S.name, CC.what[v], cmc_state_name[s]);
        errors++;
      }
    }
    if (!init && CC.hit[v][CMC_ERR_RD][CMC_AT_BOTH] == 0) {
      printf("ERROR: %s %s: no read error landed with map writes under way\n", S.name, CC.what[v]);
      errors++;
    }
    if (CC.hit[v][CMC_ERR_WR][CMC_AT_BOTH] == 0 || CC.hit[v][CMC_ERR_WR][CMC_AT_RESPONSES] == 0) {
      printf("ERROR: %s %s: write errors did not land both mid-map and after the last write beat\n",
             S.name, CC.what[v]);
      errors++;
    }
  }
  return errors;
}

static int post_dc_drain(void) {
  unsigned holds = 0;
  if (!CC.bus_seen) {
    printf("NOTE: no bus run, the drain checks of %s are skipped\n", S.name);
    return 0;
  }
  for (unsigned n = 0; n < S.ring[0].count; n++) holds += CC.kind[n] == CMC_HOLD;
  int late = cmc_late_writes();
  printf("DRAIN: %u of %u holds placed, %u with reads accepted during the hold, %u outputs "
         "checked at their completion address\n",
         CC.holds, holds, CC.hold_reads, CC.completions);
  if (CC.holds != holds || CC.completions != S.ring[0].count || !CC.hold_read[CC.reads_wanted]) {
    printf("ERROR: %s: every hold must be placed, reads must run during the hold of descriptor "
           "%u and every job must be checked at its completion\n",
           S.name, CC.reads_wanted);
    return CC.errors + late + 1;
  }
  return CC.errors + late;
}

/* ===========================================================================
 * Cases
 * =========================================================================== */

/* Map read and write errors on every stride-th beat and on the first and
 * last, a power-map read error, and aborts on the same beats, at the start
 * and with the last map response held. Rows start and end in half beats. The
 * map of the first variant is larger than the prefetch queue, the others fit
 * it, and the last is in place. Every step is followed by a short clean job
 * on its own maps. */
/* A copy of a sweep job, in place again when the job is */
static eu_desc_t cmc_copy(const eu_desc_t *t) {
  eu_desc_t d = cm_copy(t);
  if (t->cm_in_base == t->cm_out_base) d.cm_out_base = d.cm_in_base;
  return d;
}

static void cmc_sweep_variant(unsigned variant, unsigned rs, unsigned rc, unsigned init,
                              unsigned comb, int in_place, unsigned stride) {
  static uint32_t rec[2048][4];
  static const unsigned kinds[] = {CMC_ERR_RD,   CMC_ERR_WR,   CMC_ERR_PM,     CMC_ABORT_START,
                                   CMC_ABORT_RD, CMC_ABORT_WR, CMC_ABORT_LASTB};
  eu_desc_t t = cm_range_job(5, rs, rc, 1);
  t.combine   = comb == 2 ? EU_COMBINE_RANGE : EU_COMBINE_OR;
  t.cm_comb   = comb;
  t.cm_init   = init;
  t.cm_wlog2  = 2 + comb;
  t.rec_limit = 2048;
  if (in_place) t.cm_out_base = t.cm_in_base;
  if (!init) cm_fill_in(&t, CM_ALPHA);
  unsigned found = cm_dry(&t, rec, 2048).records;
  cm_require(found >= 8, "sweep job needs eight records");

  eu_desc_t next = cm_range_job(5, rs + rc + 20, 6, 0);
  set_cfar(&next.rcfar, EU_MODE_CA, 2, 0, 0, 1, 2.5);
  next.combine = EU_COMBINE_OR;
  cm_fill_in(&next, CM_ALPHA);

  snprintf(CC.what[variant], sizeof(CC.what[0]), "CM_INIT %u CM_COMB %u%s", init, comb,
           in_place ? " in place" : "");
  printf("%s variant %u: %s, R %u from %u, %u records, %llu map read and %llu write beats, "
         "every %u beats\n",
         S.name, variant, CC.what[variant], t.range_count, t.range_start, found,
         (unsigned long long)(init ? 0 : cmc_beats(&t, t.cm_in_base)),
         (unsigned long long)cmc_beats(&t, t.cm_out_base), stride);

  eu_desc_t d = cmc_copy(&t);
  cmc_add(&d, CMC_CLEAN, 0, variant);
  for (unsigned k = 0; k < sizeof(kinds) / sizeof(kinds[0]); k++) {
    unsigned kind  = kinds[k];
    int      reads = kind == CMC_ERR_RD || kind == CMC_ABORT_RD;
    int      swept = reads || kind == CMC_ERR_WR || kind == CMC_ABORT_WR;
    if (init && reads) continue;
    uint64_t beats = reads ? cmc_beats(&t, t.cm_in_base) : cmc_beats(&t, t.cm_out_base);
    for (uint64_t index = 1;; index += stride) {
      if (index > beats) index = beats;
      d = cmc_copy(&t);
      cmc_add(&d, kind, swept ? (unsigned)index : 0, variant);
      d = cm_copy(&next);
      cmc_add(&d, CMC_CLEAN, 0, variant);
      if (!swept || index == beats) break;
    }
  }
}

static void case_cm_err_sweep(void) {
  cmc_reset();
  new_ring_sized(0, 1024, EU_DESC_SIZE_LARGE);
  cmc_sweep_variant(0, 301, 40, 0, 0, 0, 48);
  cmc_sweep_variant(1, 431, 22, 0, 2, 0, 32);
  cmc_sweep_variant(2, 563, 22, 1, 1, 0, 32);
  cmc_sweep_variant(3, 695, 22, 0, 1, 1, 32);
  CC.variants = 4;
  cmc_expect();
  S.step            = 1;
  S.explicit_status = 1;
  S.post            = post_cm_err_sweep;
  set_knob("cm_close", 1);
  set_knob("rd_lat_min", 20);
  set_knob("rd_lat_max", 60);
  set_knob("wr_lat_min", 20);
  set_knob("wr_lat_max", 90);
  set_knob("stall_pct", 10);
}

/* Every CM_COMB with and without CM_INIT on rows that start and end in half
 * beats, with a one-bin reported range, the smallest range window, packed
 * rows that share a beat, an in-place map, rows across 4 KB, both passes,
 * and frames that read the maps the block wrote. RANGE_COUNT = 1 is
 * rejected with the range pass selected (rule 11), so it is a CONFIG job
 * whose buffers are watched. */
static void case_cm_comb_odd(void) {
  static const unsigned combine[3] = {EU_COMBINE_AND, EU_COMBINE_OR, EU_COMBINE_RANGE};
  new_ring_sized(0, 32, EU_DESC_SIZE_LARGE);
  for (unsigned init = 0; init < 2; init++) {
    for (unsigned comb = 0; comb < 3; comb++) {
      unsigned  v  = 3 * init + comb;
      unsigned  rc = 36 + 2 * v;
      eu_desc_t d  = cm_range_job(5, 101 + 130 * v, rc, v & 1);
      d.combine    = combine[comb];
      d.peak_en    = comb != 2;
      d.cm_comb    = comb;
      d.cm_init    = init;
      d.cm_wlog2   = 1 + v;
      if (v == 1) {
        d.rep_start = d.range_start + 17;
        d.rep_count = 1;
      }
      if (v == 2) d.cm_out_base = d.cm_in_base;
      if (v == 4) {
        d.cm_row_stride = 8 * rc;
        d.cm_in_base    = cm_map_alloc(&d, 0, 0);
        d.cm_out_base   = cm_map_alloc(&d, 0, 0);
      }
      if (v == 5) {
        d.cm_in_base  = cm_map_alloc(&d, 7, 8 * 5);
        d.cm_out_base = cm_map_alloc(&d, 12, 8 * (rc - 3));
      }
      if (!init) cm_fill_in(&d, CM_ALPHA);
      else cm_watch_in(&d);
      cm_describe(cm_add(0, &d), &d, init ? "odd rows, CM_INIT" : "odd rows");
    }
  }

  /* the smallest range window, P = 2 and G = 0, at R = 5 and 6 */
  for (unsigned v = 0; v < 3; v++) {
    eu_desc_t d = cm_range_job(5, 901 + 20 * v, 5 + (v & 1), 0);
    set_cfar(&d.rcfar, EU_MODE_CA, 2, 0, 0, 1, 2.5);
    d.peak_en = v == 1;
    d.combine = EU_COMBINE_OR;
    d.cm_comb = v;
    d.cm_init = v == 2;
    d.edge    = v & 1;
    eu_scale(5.0, &d.edge_m, &d.edge_e);
    if (!d.cm_init) cm_fill_in(&d, CM_ALPHA);
    else cm_watch_in(&d);
    cm_describe(cm_add(0, &d), &d, "smallest window");
  }

  /* RANGE_COUNT = 1 with CM_EN, every buffer of it watched */
  uint64_t lo = round_up(S.next, 4096);
  S.next      = lo;
  eu_desc_t one = cm_range_job(5, 977, 6, 0);
  one.range_count = 1;
  one.rep_count   = 1;
  cm_require(eu_desc_validate(&one) == 11, "RANGE_COUNT 1 does not fail rule 11");
  S.watch[S.watches].lo = lo;
  S.watch[S.watches].hi = S.next;
  S.watches++;
  cm_describe(cm_add(0, &one), &one, "RANGE_COUNT 1");

  /* both passes from cubes at an odd start */
  for (unsigned v = 0; v < 2; v++) {
    eu_desc_t d = job_default(5, 2, 467 + 40 * v, 22 + 2 * v);
    d.combine   = EU_COMBINE_OR;
    cm_set(&d, 3, 1 + v, 2.0);
    d.cm_init  = v;
    layout_t l = layout_for(&d);
    place(&d, &l);
    cm_place(&d, v, 0);
    cm_frame_inputs(&d, &l, v, 1500.0, 1);
    if (!d.cm_init) cm_fill_in(&d, 2.0);
    cm_describe(cm_add(0, &d), &d, "both passes, odd rows");
  }

  /* an init frame and two detection frames on the maps the block wrote */
  eu_desc_t f = job_default(5, 1, 611, 44);
  f.pass      = EU_PASS_RANGE;
  f.combine   = EU_COMBINE_AND;
  cm_set(&f, 3, 0, 2.5);
  cm_flow(&f, 3, 0, 30000.0, 1, "frames on odd rows");
  S.explicit_status = 1;
}

/* Write channels held for several hundred cycles around the last
 * Doppler-cube writes of both-pass jobs, with and without CM_EN and SNAP_EN,
 * from a few lines before the last Doppler-cube address to after it. Holds
 * are on AW, W, B or all three. */
static void cmc_drain_job(eu_desc_t *d, unsigned feat, unsigned mask, unsigned lead,
                          unsigned cycles) {
  eu_scene_t s;
  d->combine   = EU_COMBINE_OR;
  d->snap_en   = feat & 1;
  d->desc_size = EU_DESC_SIZE_LARGE;
  layout_t l   = layout_for(d);
  place(d, &l);
  standard_scene(&s, d, 1500, 6);
  fill_doppler_inputs(d, &s, EU_WIN_HANN, l.lo, l.hi);
  if (feat & 2) {
    cm_set(d, 2 + mask % 4, mask % 3, 2.0);
    cm_place(d, mask & 1, 0);
    cm_fill_in(d, 2.0);
  }
  cm_require(cm_dry(d, NULL, 0).records >= 2, "drain job needs two records");
  unsigned n = cmc_add(d, CMC_HOLD, mask, 0);
  CC.arg[n][CMC_ARG_LEAD]   = lead;
  CC.arg[n][CMC_ARG_MASK]   = mask;
  CC.arg[n][CMC_ARG_CYCLES] = cycles;
  S.work += cycles;
  cm_describe(n, d, feat & 1 ? "drain, snapshots" : "drain");
}

static void case_dc_drain(void) {
  static const struct {
    unsigned mask;
    unsigned lead;
    unsigned cycles;
  } hold[] = {{1, 96, 400}, {2, 16, 500}, {4, 0, 600}, {7, 40, 350}};
  cmc_reset();
  new_ring_sized(0, 32, EU_DESC_SIZE_LARGE);
  for (unsigned feat = 0; feat < 4; feat++) {
    for (unsigned h = 0; h < sizeof(hold) / sizeof(hold[0]); h++) {
      eu_desc_t d = job_default(6, 4, 203 + 2 * (4 * feat + h), 20 + (h & 1));
      cmc_drain_job(&d, feat, hold[h].mask, hold[h].lead, hold[h].cycles);
    }
  }

  /* B held from four channels before the end of a full last tile row at
   * D = 128, while the corner turn still fetches the last tiles */
  eu_desc_t d = job_default(7, 8, 305, 32);
  cmc_drain_job(&d, 3, 4, 4 * 16 * 32 + 256, 700);
  CC.reads_wanted = S.ring[0].count - 1;

  cmc_expect();
  S.step            = 1;
  S.explicit_status = 1;
  S.post            = post_dc_drain;
  set_knob("cm_close", 2);
  set_knob("rd_lat_min", 30);
  set_knob("rd_lat_max", 120);
  set_knob("wr_lat_min", 10);
  set_knob("wr_lat_max", 200);
  set_knob("stall_pct", 20);
}
