/* =============================================================================
 * eu_case_sweep.c : cycle sweep of aborts over a small job
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, whose case state it shares. */

/* Sweep steps, as in tb_top */
#define SWEEP_CLEAN  0
#define SWEEP_FETCH  1 /* cycles after the previous completion address */
#define SWEEP_MID    2 /* evenly spread from the window load to the last record */
#define SWEEP_CPL    3 /* cycles after the last record address */
#define SWEEP_PASS   4 /* cycles after the fetch address, around the pass change */
#define SWEEP_ERR    5 /* error responses on the last record writes */
#define SWEEP_RANGE  6 /* evenly spread from the first row read to the last record */
#define SWEEP_ENGINE 7 /* cycles after a record address, in eu_case_ang_abort.c */
#define SWEEP_CM     8 /* every cycle from the first row read past the completion write */

/* An ABORT whose APB handshake falls in the last four cycles before the
 * completion write appears on AW or W may be taken or ignored, because the
 * write is issued inside the block that many cycles earlier */
#define EU_CPL_ISSUE_LEAD 4

/* Events of a swept descriptor, as in tb_top */
#define EV_SWEEP_ABORT     0
#define EV_SWEEP_PREV_CPLB 1
#define EV_SWEEP_FETCH     2
#define EV_SWEEP_FETCH_END 3
#define EV_SWEEP_DOPPLER   4
#define EV_SWEEP_LAST_B    5
#define EV_SWEEP_CPL_ISSUE 6
#define EV_SWEEP_READS     7
#define EV_SWEEP_WRITES    8
#define EV_SWEEP_PREV_B    9
#define EV_SWEEP_EVENTS    10
#define EV_SWEEP_JUDGED    ((1u << EV_SWEEP_PREV_B) - 1)

#define SWEEP_FETCH_STEPS 44
#define SWEEP_MID_STEPS   8
#define SWEEP_CPL_STEPS   24
#define SWEEP_PASS_STEPS  24
#define SWEEP_ERR_STEPS   8
#define SWEEP_ERR_SINGLE  2
#define SWEEP_RANGE_STEPS 36
#define SWEEP_CM_STEPS    1200

/* Ring of the sweeps of release 1.0 and 1.1, whose buffer layout depends on it */
#define SWEEP_RING 256

static struct {
  unsigned kind[MAX_JOBS];
  unsigned index[MAX_JOBS];
  int64_t  ev[MAX_JOBS][EV_SWEEP_EVENTS];
  unsigned seen[MAX_JOBS];
  char     outcome[MAX_JOBS][64];
  unsigned records;
  int      errors;
} W;

/* ===========================================================================
 * Jobs
 * =========================================================================== */

/* A buffer moved to a fresh page at the same offset in its page, so that
 * every copy of the job splits its bursts alike. Inputs keep their data. */
static uint64_t move_area(uint64_t area, uint64_t size, int input) {
  uint64_t to = round_up(S.next, 4096) + (area & 4095);
  uint8_t  buf[256];
  S.next = to + size + 4096;
  for (uint64_t i = 0; input && i < size; i += sizeof(buf)) {
    size_t n = size - i < sizeof(buf) ? (size_t)(size - i) : sizeof(buf);
    eu_mem_read(S.init, area + i, buf, n);
    eu_mem_write(S.init, to + i, buf, n);
  }
  return to;
}

static eu_desc_t sweep_copy(const eu_desc_t *t) {
  eu_desc_t d  = *t;
  unsigned  lo = t->range_start;
  uint64_t  a;

  a           = (t->cube_base + 4ull * lo) & EU_MEM_ADDR_MASK;
  d.cube_base = (move_area(a, (uint64_t)t->chan * t->cube_chan_stride + 64, 1) - 4ull * lo) &
                EU_MEM_ADDR_MASK;
  a           = (t->dc_base + (uint64_t)t->dc_range_stride * lo) & EU_MEM_ADDR_MASK;
  d.dc_base   = (move_area(a, (uint64_t)t->dc_chan_stride * t->chan, 0) -
               (uint64_t)t->dc_range_stride * lo) & EU_MEM_ADDR_MASK;
  a           = (t->pm_base + (4ull * lo & ~15ull)) & EU_MEM_ADDR_MASK;
  d.pm_base   = (move_area(a, (uint64_t)t->pm_row_stride * dsize(t) + 32, 0) - (4ull * lo & ~15ull)) &
              EU_MEM_ADDR_MASK;
  d.rec_base  = move_area(t->rec_base, (uint64_t)rec_bytes(t) * (t->rec_limit + 1), 0);
  d.snap_base = move_area(t->snap_base, (uint64_t)t->snap_stride * (t->rec_limit + 1), 0);
  d.win_base  = move_area(t->win_base, 2ull * dsize(t), 1);
  return d;
}

/* Both passes over one tile row of one channel at D = 32. A target sits in
 * the last Doppler row near the end of the range, so the last record is
 * written as the range pass ends. */
static eu_desc_t sweep_template(void) {
  eu_scene_t s;
  uint32_t   rec[32][4];
  eu_desc_t  d = job_default(5, 1, 300, 16);
  d.combine    = EU_COMBINE_OR;
  d.rec_limit  = 32;
  layout_t l   = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 1500);
  eu_scene_target(&s, 303, 6, 9000);
  eu_scene_target(&s, 308, 17, 7000);
  eu_scene_target(&s, 313, 31, 12000);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  W.records = dry_records(&d, rec, 32, NULL);
  if (W.records < 2 || W.records > 16 || EU_REC_DOPPLER(rec[W.records - 1][0]) != 31 ||
      EU_REC_DOPPLER(rec[W.records - 2][0]) >= 30) {
    fprintf(stderr, "%s: %u records, expected 2 to 16, the last two in row 31 and below row 30\n",
            S.name, W.records);
    abort();
  }
  return d;
}

static unsigned add_step(const eu_desc_t *d, unsigned kind, unsigned index) {
  unsigned n  = add_job(0, d);
  W.kind[n]   = kind;
  W.index[n]  = index;
  return n;
}

static void sweep_knobs(void) {
  S.step            = 1;
  S.explicit_status = 1;
  set_knob("sweep", 1);
  set_knob("rd_lat_min", 12);
  set_knob("rd_lat_max", 12);
  set_knob("wr_lat_min", 8);
  set_knob("wr_lat_max", 8);
  set_knob("stall_pct", 0);
}

/* ===========================================================================
 * Outcome of each swept abort
 * =========================================================================== */

static unsigned sweep_code(unsigned n) {
  return EU_CPL_CODE(eu_mem_rd32(S.dut, S.job[0][n].desc_addr + EU_CPL_WORD));
}

static void sweep_fail(unsigned n, const char *what) {
  const int64_t *e = W.ev[n];
  printf("ERROR: sweep: descriptor %u, ABORT at cycle %lld (previous completion response %lld, "
         "fetch address %lld, last fetch beat %lld, Doppler pass acknowledged %lld, last record "
         "response %lld, completion presented %lld): %s, code %u\n",
         n, (long long)e[EV_SWEEP_ABORT], (long long)e[EV_SWEEP_PREV_CPLB],
         (long long)e[EV_SWEEP_FETCH], (long long)e[EV_SWEEP_FETCH_END],
         (long long)e[EV_SWEEP_DOPPLER], (long long)e[EV_SWEEP_LAST_B],
         (long long)e[EV_SWEEP_CPL_ISSUE], what, sweep_code(n));
  W.errors++;
}

/* Expectation of one swept descriptor from the cycle of its ABORT write
 * against its own bus events. Both outcomes are allowed only where the
 * specification leaves the order open: an abort in the cycles between the
 * previous completion response and the fetch request, or one written in the
 * cycle before the completion write appears, which no register can act on. */
static void sweep_judge(unsigned n) {
  job_t         *j    = &S.job[0][n];
  const int64_t *e    = W.ev[n];
  unsigned       code = sweep_code(n);
  int64_t        at   = e[EV_SWEEP_ABORT];
  int64_t        dop  = e[EV_SWEEP_DOPPLER] < 0 ? INT64_MAX : e[EV_SWEEP_DOPPLER];
  if (!(j->desc.pass & EU_PASS_DOPPLER)) dop = e[EV_SWEEP_FETCH_END];
  int64_t        cpl  = e[EV_SWEEP_CPL_ISSUE];
  uint32_t       count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
  int            either = 0;
  const char    *where;

  if ((W.seen[n] & EV_SWEEP_JUDGED) != EV_SWEEP_JUDGED || cpl < 0 || e[EV_SWEEP_FETCH] < 0) {
    sweep_fail(n, "events missing");
    j->note = EU_NOTE_ABORT;
    return;
  }

  /* where the abort landed */
  if (at < e[EV_SWEEP_PREV_CPLB]) where = "previous completion outstanding";
  else if (at < e[EV_SWEEP_FETCH]) where = "between descriptors", either = 1;
  else if (at <= e[EV_SWEEP_FETCH_END]) where = "descriptor fetch";
  else if (at <= dop) where = "Doppler pass";
  else if (at < cpl - EU_CPL_ISSUE_LEAD) where = "range pass or its drain";
  else if (at < cpl) where = "last cycles before the completion write", either = 1;
  else where = "completion issued";
  snprintf(W.outcome[n], sizeof(W.outcome[n]), "%s", where);

  int aborted = code == EU_CODE_ABORTED;
  int no_effect = at < e[EV_SWEEP_PREV_CPLB] || at >= cpl;
  if (code != EU_CODE_OK && code != EU_CODE_ABORTED) {
    sweep_fail(n, "code is neither OK nor ABORTED");
    j->note = EU_NOTE_ABORT;
    return;
  }
  if (!either && no_effect && aborted) sweep_fail(n, "aborted although the abort must have no effect");
  if (!either && !no_effect && !aborted) sweep_fail(n, "the abort was ignored");

  j->placed = 1;
  if (!aborted) {
    j->plan = EU_PLAN_NONE;
    return;
  }

  /* an abort in the fetch ends the job before it starts */
  if (at <= e[EV_SWEEP_FETCH_END]) {
    j->plan = EU_PLAN_FETCH;
    if (e[EV_SWEEP_READS] + e[EV_SWEEP_WRITES] != 0)
      sweep_fail(n, "data accessed after an abort in the fetch");
  } else if (at <= dop) {
    j->plan = EU_PLAN_DOPPLER;
  } else {
    /* every issued record write completes in the flush, so the count is
     * every record written, and all of them once the last was answered */
    j->plan = EU_PLAN_RANGE;
    if ((uint64_t)count * rec_bytes(&j->desc) / 4 != j->words[EU_ACC_REC])
      sweep_fail(n, "REC_COUNT is not the number of records written");
    if (e[EV_SWEEP_LAST_B] >= 0 && at > e[EV_SWEEP_LAST_B] && count != W.records)
      sweep_fail(n, "REC_COUNT short after every record was answered");
  }
}

/* ===========================================================================
 * Testbench hooks
 * =========================================================================== */

int eu_sweep_step(int index) {
  if (index < 0 || index >= MAX_JOBS) return 0;
  return (int)(W.kind[index] << 16 | W.index[index]);
}

int eu_sweep_steps(int kind) {
  switch (kind) {
    case SWEEP_FETCH: return SWEEP_FETCH_STEPS;
    case SWEEP_MID: return SWEEP_MID_STEPS;
    case SWEEP_CPL: return SWEEP_CPL_STEPS;
    case SWEEP_PASS: return SWEEP_PASS_STEPS;
    case SWEEP_ERR: return SWEEP_ERR_STEPS;
    case SWEEP_RANGE: return SWEEP_RANGE_STEPS;
    case SWEEP_CM: return SWEEP_CM_STEPS;
    default: return 0;
  }
}

void eu_sweep_event(int index, int kind, long long at) {
  if (index < 0 || index >= MAX_JOBS || kind < 0 || kind >= EV_SWEEP_EVENTS) return;
  W.ev[index][kind] = at;
  W.seen[index] |= 1u << kind;
}

int eu_sweep_resolve(void) {
  int before = W.errors;
  for (unsigned n = 0; n < S.ring[0].count; n++)
    if (W.kind[n] != SWEEP_CLEAN && W.kind[n] != SWEEP_ERR) sweep_judge(n);
  return W.errors - before;
}

/* Table of every swept descriptor once the images were compared */
static int post_sweep(void) {
  unsigned landed[SWEEP_CM + 1] = {0}, took = 0;
  static const char *const kinds[] = {"clean", "fetch", "mid",    "completion", "pass",
                                      "error", "range", "engine", "map"};
  if (S.ring[0].count == 0 || W.seen[1] == 0) {
    printf("NOTE: no bus run, the sweep checks of %s are skipped\n", S.name);
    return 0;
  }
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    const int64_t *e = W.ev[n];
    if (W.kind[n] == SWEEP_CLEAN) continue;
    if (W.kind[n] == SWEEP_ERR) {
      printf("sweep: descriptor %3u error step %2u: last record response at cycle %lld, %lld "
             "cycles after the one before, code %u, REC_COUNT %u\n",
             n, W.index[n], (long long)e[EV_SWEEP_LAST_B],
             (long long)(e[EV_SWEEP_LAST_B] - e[EV_SWEEP_PREV_B]), sweep_code(n),
             eu_mem_rd32(S.dut, S.job[0][n].desc_addr + EU_CPL_REC_COUNT));
      continue;
    }
    took += sweep_code(n) == EU_CODE_ABORTED;
    landed[W.kind[n]]++;
    printf("sweep: descriptor %3u %-10s step %2u: ABORT %+lld from the fetch address, %+lld from "
           "the completion write, %s, code %u, REC_COUNT %u\n",
           n, kinds[W.kind[n]], W.index[n], (long long)(e[EV_SWEEP_ABORT] - e[EV_SWEEP_FETCH]),
           (long long)(e[EV_SWEEP_ABORT] - e[EV_SWEEP_CPL_ISSUE]), W.outcome[n], sweep_code(n),
           eu_mem_rd32(S.dut, S.job[0][n].desc_addr + EU_CPL_REC_COUNT));
  }
  printf("sweep: %u fetch, %u mid, %u pass, %u range, %u map and %u completion steps, %u ended "
         "with ABORTED\n",
         landed[SWEEP_FETCH], landed[SWEEP_MID], landed[SWEEP_PASS], landed[SWEEP_RANGE],
         landed[SWEEP_CM], landed[SWEEP_CPL], took);
  return 0;
}

/* ===========================================================================
 * Cases
 * =========================================================================== */

/* A reference pair, then every swept descriptor behind a clean copy of the
 * job, which must match the model whatever the abort before it did */
static void case_abort_sweep(void) {
  static const unsigned kinds[] = {SWEEP_FETCH, SWEEP_MID, SWEEP_PASS, SWEEP_CPL};
  memset(&W, 0, sizeof(W));
  new_ring(0, SWEEP_RING);
  eu_desc_t t = sweep_template();
  add_step(&t, SWEEP_CLEAN, 0);
  eu_desc_t d = sweep_copy(&t);
  add_step(&d, SWEEP_CLEAN, 1);
  for (unsigned k = 0; k < sizeof(kinds) / sizeof(kinds[0]); k++) {
    for (unsigned i = 0; i < (unsigned)eu_sweep_steps((int)kinds[k]); i++) {
      d = sweep_copy(&t);
      add_step(&d, SWEEP_CLEAN, 0);
      d = sweep_copy(&t);
      add_step(&d, kinds[k], i);
    }
  }
  d = sweep_copy(&t);
  add_step(&d, SWEEP_CLEAN, 0);
  S.post = post_sweep;
  sweep_knobs();
}

/* SLVERR on the last record write, first as it comes and then with the
 * responses held past its due cycle. Then SLVERR and DECERR on the last two
 * record writes, both outstanding, answered a growing number of cycles apart. */
static void case_err_last_write(void) {
  memset(&W, 0, sizeof(W));
  new_ring(0, 2 * SWEEP_ERR_STEPS + 4);
  eu_desc_t t = sweep_template();
  add_step(&t, SWEEP_CLEAN, 0);
  for (unsigned i = 0; i < SWEEP_ERR_STEPS; i++) {
    eu_desc_t d = sweep_copy(&t);
    add_step(&d, SWEEP_ERR, i);
    if (i >= SWEEP_ERR_SINGLE) add_inject(d.rec_base + 16ull * (W.records - 2), 1, 2);
    add_inject(d.rec_base + 16ull * (W.records - 1), 1, i >= SWEEP_ERR_SINGLE ? 3 : 2);

    /* the model stops at the first error of a job, so the second, which the
     * ERR registers show last, is named as a record write here */
    S.inj[S.injects - 1].tag = EU_ACC_REC;
    d = sweep_copy(&t);
    add_step(&d, SWEEP_CLEAN, 0);
  }
  S.post = post_sweep;
  sweep_knobs();
}
