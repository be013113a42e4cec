/* =============================================================================
 * eu_case_review.c : held write address, row runs, window-load aborts
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, whose case state it shares. */

/* Plans of the stepped ring, as in tb_top, plus an access tag or a cycle */
#define PLAN_AW_HELD         48
#define PLAN_AW_HELD_PARTIAL 64
#define PLAN_WIN_CYCLE       80

/* Facts of a placed abort, as in tb_top */
#define FACT_ABORT_AT     0
#define FACT_WIN_FIRST_AR 1
#define FACT_WIN_BURSTS   2
#define FACT_HELD_ADDR    3
#define FACT_HELD_BEATS   4
#define FACT_W_AHEAD      5
#define FACT_STILL_HELD   6
#define FACT_HELD_CYCLES  7
#define FACTS             8

#define PORT_BURSTS_MAX   (1u << 20)

typedef struct {
  uint64_t addr;
  uint32_t beats;
  uint32_t write;
} port_burst_t;

typedef enum { RUN_NONE = 0, RUN_READ, RUN_WRITE } run_kind_t;

static struct {
  port_burst_t *burst;
  unsigned      bursts;
  int           overrun;
  int64_t       fact[MAX_JOBS][FACTS];
  unsigned      fact_set[MAX_JOBS];
  run_kind_t    rows[MAX_JOBS];
  unsigned      crossing[MAX_JOBS];
  int           gather[MAX_JOBS];
} V;

static void review_reset(void) {
  free(V.burst);
  memset(&V, 0, sizeof(V));
  V.burst = calloc(PORT_BURSTS_MAX, sizeof(port_burst_t));
  set_knob("port_log", 1);
}

/* ===========================================================================
 * Port hooks
 * =========================================================================== */

void eu_case_port_burst(long long addr, int beats, int write) {
  if (V.burst == NULL) return;
  if (V.bursts == PORT_BURSTS_MAX) {
    V.overrun = 1;
    return;
  }
  V.burst[V.bursts++] = (port_burst_t){(uint64_t)addr & EU_MEM_ADDR_MASK, (uint32_t)beats,
                                       (uint32_t)(write != 0)};
}

void eu_case_port_fact(int index, int kind, long long value) {
  if (index < 0 || index >= MAX_JOBS || kind < 0 || kind >= FACTS) return;
  V.fact[index][kind] = value;
  V.fact_set[index] |= 1u << kind;
}

/* The model self-test runs the cases without a bus, so nothing was logged */
static int no_bus_run(void) {
  if (V.bursts != 0) return 0;
  printf("NOTE: no bus run, the port checks of %s are skipped\n", S.name);
  return 1;
}

static int have_facts(unsigned n, unsigned mask) { return (V.fact_set[n] & mask) == mask; }

/* Data bursts of one descriptor on its own buffers, by access tag */
static unsigned bursts_of(unsigned n, int write, unsigned tag) {
  unsigned count = 0;
  for (unsigned i = 0; i < V.bursts; i++) {
    if ((int)V.burst[i].write != write) continue;
    if (eu_case_classify(V.burst[i].addr, write) == (int)(n * 16 + tag)) count++;
  }
  return count;
}

static unsigned data_writes_of(unsigned n) {
  return bursts_of(n, 1, EU_ACC_DC) + bursts_of(n, 1, EU_ACC_PM_WR) + bursts_of(n, 1, EU_ACC_REC) +
         bursts_of(n, 1, EU_ACC_SNAP);
}

/* ===========================================================================
 * Abort with a write address held
 * =========================================================================== */

static int post_aw_held(void) {
  int errors = 0;
  if (no_bus_run()) return 0;
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    const job_t *j    = &S.job[0][n];
    unsigned     plan = j->plan;
    if (plan < PLAN_AW_HELD || plan >= PLAN_AW_HELD_PARTIAL + EU_ACC_TAGS) continue;
    int      partial = plan >= PLAN_AW_HELD_PARTIAL;
    unsigned tag     = plan - (partial ? PLAN_AW_HELD_PARTIAL : PLAN_AW_HELD);
    int64_t *f       = V.fact[n];
    unsigned mask    = (1u << FACT_HELD_ADDR) | (1u << FACT_HELD_BEATS) | (1u << FACT_W_AHEAD) |
                    (1u << FACT_STILL_HELD) | (1u << FACT_HELD_CYCLES);
    if (!j->placed || !have_facts(n, mask)) {
      printf("ERROR: held address: descriptor %u, the abort on a held %s address was not placed\n",
             j->slot, eu_acc_name[tag]);
      errors++;
      continue;
    }

    /* the held burst is one of this descriptor's buffer and was issued once */
    uint64_t addr     = (uint64_t)f[FACT_HELD_ADDR];
    int      where    = eu_case_classify(addr, 1);
    unsigned accepted = 0;
    for (unsigned i = 0; i < V.bursts; i++)
      accepted += V.burst[i].write && V.burst[i].addr == addr;
    uint32_t count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    int64_t  beats = f[FACT_HELD_BEATS], ahead = f[FACT_W_AHEAD];
    int      ahead_ok = partial ? ahead >= 1 && ahead < beats : ahead >= beats;
    int      bad = where != (int)(n * 16 + tag) || !ahead_ok || f[FACT_STILL_HELD] != 1 ||
              accepted != 1 || count != 0 || j->code != EU_CODE_ABORTED;
    printf("%s descriptor %u: %s burst at %010llx of %lld beats held %lld cycles, %lld W beats "
           "accepted ahead of it, address still presented after the abort %lld, accepted %u "
           "times, code %u, REC_COUNT %u\n",
           bad ? "ERROR: held address:" : "held address:", j->slot, eu_acc_name[tag],
           (unsigned long long)addr, (long long)beats, (long long)f[FACT_HELD_CYCLES],
           (long long)ahead, (long long)f[FACT_STILL_HELD], accepted, j->code, count);
    errors += bad;
  }
  return errors;
}

static void case_abort_aw_held(void) {
  const unsigned plans[4] = {PLAN_AW_HELD + EU_ACC_DC, PLAN_AW_HELD_PARTIAL + EU_ACC_DC,
                             PLAN_AW_HELD + EU_ACC_PM_WR, PLAN_AW_HELD_PARTIAL + EU_ACC_PM_WR};
  review_reset();
  new_ring(0, 16);
  for (unsigned i = 0; i < 4; i++) {
    eu_desc_t d = writes_doppler_job(60 + 120 * i);
    add_planned(&d, plans[i]);

    /* the next descriptor must run as if nothing had happened */
    eu_desc_t next = flow_job(120 + 120 * i);
    add_planned(&next, EU_PLAN_NONE);
  }
  S.post            = post_aw_held;
  S.step            = 1;
  S.explicit_status = 1;
  set_knob("step", 1);
  set_knob("wr_lat_min", 100);
  set_knob("wr_lat_max", 300);
}

/* ===========================================================================
 * Row runs and gathers
 * =========================================================================== */

static uint64_t row_start(const eu_desc_t *d, unsigned k) {
  return (d->pm_base + (uint64_t)k * d->pm_row_stride + 4ull * d->range_start) & EU_MEM_ADDR_MASK;
}

static uint64_t row_end(const eu_desc_t *d, unsigned k) {
  return row_start(d, k) + 4ull * d->range_count;
}

static unsigned rows_crossing(const eu_desc_t *d) {
  unsigned count = 0;
  for (unsigned k = 0; k < dsize(d); k++)
    count += (row_start(d, k) >> 12) != ((row_end(d, k) - 1) >> 12);
  return count;
}

/* Every beat of every row moved once at least, and no beat of the power-map
 * area outside the rows */
static int check_rows(unsigned n) {
  const job_t     *j     = &S.job[0][n];
  const eu_desc_t *d     = &j->desc;
  int              write = V.rows[n] == RUN_WRITE;
  unsigned         dn    = dsize(d);
  uint64_t         first = row_start(d, 0) & ~15ull;
  uint64_t         area  = (row_end(d, dn - 1) + 15 - first) & ~15ull;
  uint8_t         *seen  = calloc(area / 16, 1);
  unsigned         bursts = 0, stray = 0, full_last = 0, page_end = 0, missing = 0;

  for (unsigned i = 0; i < V.bursts; i++) {
    const port_burst_t *b = &V.burst[i];
    if ((int)b->write != write || b->addr < first || b->addr >= first + area) continue;
    bursts++;
    for (unsigned beat = 0; beat < b->beats; beat++) {
      uint64_t a = b->addr + 16ull * beat;
      if (a >= first + area) {
        stray++;
        continue;
      }
      uint64_t k    = (a + 15 - row_start(d, 0)) / d->pm_row_stride;
      int      inside = k < dn && a + 16 > row_start(d, (unsigned)k) && a < row_end(d, (unsigned)k);
      if (!inside && k > 0) {
        k--;
        inside = a + 16 > row_start(d, (unsigned)k) && a < row_end(d, (unsigned)k);
      }
      if (!inside) {
        stray++;
        continue;
      }
      seen[(a - first) / 16] = 1;
    }
    uint64_t last = b->addr + 16ull * (b->beats - 1);
    for (unsigned k = 0; k < dn; k++) {
      if (last < row_start(d, k) || last >= row_end(d, k)) continue;
      if (b->beats == 16 && last + 16 >= row_end(d, k)) full_last++;
      if (((last + 16) & 4095) == 0 && last + 16 < row_end(d, k)) page_end++;
    }
  }
  for (unsigned k = 0; k < dn; k++)
    for (uint64_t a = row_start(d, k) & ~15ull; a < row_end(d, k); a += 16) missing += !seen[(a - first) / 16];
  free(seen);

  uint32_t cpl = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_WORD);
  int bad = missing != 0 || stray != 0 || EU_CPL_CODE(cpl) != EU_CODE_OK ||
            (V.crossing[n] && rows_crossing(d) == 0);
  printf("%s descriptor %u: power-map %s of %u rows at RANGE_START %u, R %u, stride %u: %u "
         "bursts, %u beats of a row never %s, %u beats outside the rows, %u bursts of 16 beats "
         "ending a row, %u bursts ending at a 4 KB boundary inside a row, %u rows across 4 KB, "
         "code %u\n",
         bad ? "ERROR: rows:" : "rows:", j->slot, write ? "writes" : "reads", dn, d->range_start,
         d->range_count, d->pm_row_stride, bursts, missing, write ? "written" : "read", stray,
         full_last, page_end, rows_crossing(d), EU_CPL_CODE(cpl));
  return bad;
}

/* Every element of every counted snapshot was read from the Doppler cube */
static int check_gathers(unsigned n) {
  const job_t     *j     = &S.job[0][n];
  const eu_desc_t *d     = &j->desc;
  uint32_t         count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
  unsigned         missing = 0, flagged = 0, gathers = bursts_of(n, 0, EU_ACC_GATHER);
  for (uint32_t i = 0; i < count; i++) {
    uint32_t w0 = eu_mem_rd32(S.dut, d->rec_base + 16ull * i);
    flagged += (w0 & EU_REC_SNAP) != 0;
    for (unsigned c = 0; c < d->chan; c++) {
      uint64_t a = eu_dc_addr(d, c, EU_REC_RANGE(w0), EU_REC_DOPPLER(w0)) & EU_MEM_ADDR_MASK & ~15ull;
      int read = 0;
      for (unsigned b = 0; b < V.bursts && !read; b++)
        read = !V.burst[b].write && a >= V.burst[b].addr && a < V.burst[b].addr + 16ull * V.burst[b].beats;
      missing += !read;
    }
  }
  int bad = count == 0 || flagged != count || missing != 0 || count != j->model_records;
  printf("%s descriptor %u: %u records of %u channels (model %u), %u with the snapshot flag, %u "
         "gather bursts, %u snapshot elements never read\n",
         bad ? "ERROR: gathers:" : "gathers:", j->slot, count, d->chan, j->model_records, flagged,
         gathers, missing);
  return bad;
}

static int post_row_runs(void) {
  int errors = 0;
  if (no_bus_run()) return 0;
  if (V.overrun) {
    printf("ERROR: rows: port log full\n");
    errors++;
  }
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    if (V.rows[n] != RUN_NONE) errors += check_rows(n);
    if (V.gather[n]) errors += check_gathers(n);
  }
  return errors;
}

/* Range only, with the power map placed at a given offset in a fresh page */
static eu_desc_t run_job(unsigned rs, unsigned rc, uint32_t stride, unsigned page_offset) {
  eu_scene_t s;
  eu_desc_t  d = job_default(5, 1, rs, rc);
  d.pass       = EU_PASS_RANGE;
  d.peak_en    = 0;
  d.combine    = EU_COMBINE_RANGE;
  d.rec_limit  = 4096;
  set_cfar(&d.rcfar, EU_MODE_CA, 8, 2, 0, 1, ca_scale(8, 5e-2));
  layout_t l = layout_for(&d);
  l.records  = 4096;
  place(&d, &l);

  uint64_t page    = round_up(S.next, 4096);
  S.next           = page + (uint64_t)stride * dsize(&d) + 8192;
  d.pm_row_stride  = stride;
  d.pm_base        = (page + page_offset - 4ull * rs) & ~15ull & EU_MEM_ADDR_MASK;
  eu_scene_init(&s, 3000);
  eu_scene_random(&s, &S.rng, rs, rs + rc, dsize(&d), 12, 50000, 300000);
  eu_gen_power_map(S.init, &S.rng, &d, rs, rs + rc, &s, 0.3, 0, 0);
  return d;
}

static void add_run(const eu_desc_t *d, run_kind_t kind, int crossing) {
  unsigned n   = add_job(0, d);
  V.rows[n]     = kind;
  V.crossing[n] = crossing;
  if (crossing && rows_crossing(d) == 0) {
    fprintf(stderr, "row_runs: no power-map row of descriptor %u crosses 4 KB\n", n);
    abort();
  }
}

static void case_row_runs(void) {
  eu_scene_t s;
  review_reset();
  new_ring(0, 16);

  /* RANGE_START 1: each row ends on a whole 16-beat run from the aligned-down
   * start, inside a page and at the end of a page */
  eu_desc_t short_row = run_job(1, 63, 256, 4);
  add_run(&short_row, RUN_READ, 0);
  eu_desc_t long_row = run_job(1, 1023, 4096, 4);
  add_run(&long_row, RUN_READ, 0);

  /* rows that straddle a page, the crossing 48 bytes earlier on every row */
  eu_desc_t across = run_job(37, 300, 4096 + 48, 2900);
  add_run(&across, RUN_READ, 1);

  /* both passes with the power-map rows across a page, written then read */
  eu_desc_t both = job_default(5, 2, 37, 60);
  layout_t  l    = layout_for(&both);
  place(&both, &l);
  uint64_t page      = round_up(S.next, 4096);
  S.next             = page + 32ull * 4144 + 8192;
  both.pm_row_stride = 4096 + 48;
  both.pm_base       = (page + 3496 - 4ull * 37) & ~15ull & EU_MEM_ADDR_MASK;
  standard_scene(&s, &both, 1500, 6);
  fill_doppler_inputs(&both, &s, EU_WIN_HANN, l.lo, l.hi);
  add_run(&both, RUN_WRITE, 1);

  /* snapshots of five channels, range only and both passes */
  unsigned  found = 0;
  eu_desc_t snap  = writes_range_job(333, 5, 1, &found);
  unsigned  n     = add_job(0, &snap);
  V.gather[n]     = 1;
  V.rows[n]       = RUN_READ;

  eu_desc_t snap_both = job_default(5, 5, 501, 37);
  snap_both.snap_en   = 1;
  snap_both.combine   = EU_COMBINE_OR;
  layout_t ls         = layout_for(&snap_both);
  place(&snap_both, &ls);
  standard_scene(&s, &snap_both, 1500, 8);
  fill_doppler_inputs(&snap_both, &s, EU_WIN_HANN, ls.lo, ls.hi);
  n           = add_job(0, &snap_both);
  V.gather[n] = 1;

  S.post            = post_row_runs;
  S.step            = 1;
  S.explicit_status = 1;
  set_knob("step", 1);
}

/* ===========================================================================
 * Abort in the first cycles of a D = 512 window load
 * =========================================================================== */

static int post_abort_window(void) {
  int errors = 0;
  if (no_bus_run()) return 0;
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    const job_t *j    = &S.job[0][n];
    unsigned     plan = j->plan;
    if (plan < PLAN_WIN_CYCLE || plan >= PLAN_WIN_CYCLE + 4) continue;
    unsigned delta = plan - PLAN_WIN_CYCLE;
    unsigned mask  = (1u << FACT_ABORT_AT) | (1u << FACT_WIN_FIRST_AR) | (1u << FACT_WIN_BURSTS);
    if (!j->placed || !have_facts(n, mask)) {
      printf("ERROR: window abort: descriptor %u, the abort in cycle %u was not placed\n", j->slot,
             delta);
      errors++;
      continue;
    }
    int64_t  at      = V.fact[n][FACT_ABORT_AT] - V.fact[n][FACT_WIN_FIRST_AR];
    uint32_t count   = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    unsigned win     = bursts_of(n, 0, EU_ACC_WIN);
    unsigned writes  = data_writes_of(n);
    int      bad     = at != (int64_t)delta || j->code != EU_CODE_ABORTED || count != 0 || writes != 0;
    printf("%s descriptor %u: ABORT written %lld cycles after the first window address (planned "
           "%u), %lld window bursts accepted when STATUS was read and %u in all, code %u, "
           "REC_COUNT %u, %u data writes\n",
           bad ? "ERROR: window abort:" : "window abort:", j->slot, (long long)at, delta,
           (long long)V.fact[n][FACT_WIN_BURSTS], win, j->code, count, writes);
    errors += bad;
  }
  return errors;
}

static void case_abort_window(void) {
  eu_scene_t s;
  review_reset();
  new_ring(0, 16);
  for (unsigned delta = 0; delta < 4; delta++) {
    eu_desc_t d = job_default(9, 2, 40 + 100 * delta, 32);
    layout_t  l = layout_for(&d);
    place(&d, &l);
    standard_scene(&s, &d, 1500, 4);
    fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
    add_planned(&d, PLAN_WIN_CYCLE + delta);

    /* the next D = 512 job loads its own window and must match; the last
     * one runs both passes */
    eu_desc_t next = job_default(9, delta == 3 ? 1 : 2, 80 + 100 * delta, 16);
    set_cfar(&next.dcfar, EU_MODE_CA, 32, 4, 0, 1, ca_scale(32, 1e-3));
    if (delta != 3) next.pass = EU_PASS_DOPPLER;
    layout_t ln = layout_for(&next);
    place(&next, &ln);
    standard_scene(&s, &next, 1500, 4);
    fill_doppler_inputs(&next, &s, delta & 1 ? EU_WIN_RECT : EU_WIN_HANN, ln.lo, ln.hi);
    add_planned(&next, EU_PLAN_NONE);
  }
  S.post            = post_abort_window;
  S.step            = 1;
  S.explicit_status = 1;
  set_knob("step", 1);
  set_knob("stall_pct", 0);
  set_knob("rd_lat_min", 100);
  set_knob("rd_lat_max", 200);
}
