/* =============================================================================
 * eu_case_cm_stress.c : clutter-map jobs under long write stalls
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, whose case state it shares. */

#define CMS_JOBS       16
#define CMS_SHOW       6
#define CMS_HOLD_MIN   200
#define CMS_GAP_MIN    150

/* Jobs whose map is larger than this are checked for a pause of the map
 * reads, because a smaller map can fit the prefetch queue whole */
#define CMS_GAP_WORDS  2048

/* Port accounting of the map traffic of every job, filled by the testbench */
typedef struct {
  eu_mem_t *rd_beats;
  eu_mem_t *wr_beats;
  eu_mem_t *wr_bytes;
  uint64_t  rd_total;
  uint64_t  wr_total;
  uint64_t  wr_strobed;
  uint64_t  hold;
  uint64_t  gap;
  uint64_t  order_errors;
} cms_job_t;

static struct {
  int       on;
  cms_job_t job[CMS_JOBS];
  uint64_t  aw_wait;
  uint64_t  w_wait;
  uint64_t  b_delay;
  uint64_t  spans;
  int       bus_seen;
} CMS;

static void cms_reset(void) {
  for (unsigned n = 0; n < CMS_JOBS; n++) {
    eu_mem_free(CMS.job[n].rd_beats);
    eu_mem_free(CMS.job[n].wr_beats);
    eu_mem_free(CMS.job[n].wr_bytes);
  }
  memset(&CMS, 0, sizeof(CMS));
  for (unsigned n = 0; n < CMS_JOBS; n++) {
    CMS.job[n].rd_beats = eu_mem_new(EU_FILL_ZERO);
    CMS.job[n].wr_beats = eu_mem_new(EU_FILL_ZERO);
    CMS.job[n].wr_bytes = eu_mem_new(EU_FILL_ZERO);
  }
  CMS.on = 1;
}

/* ===========================================================================
 * Map spans
 * =========================================================================== */

/* Beats of the run of row k, from the aligned beat at or below its first word */
static void cms_run(const eu_desc_t *d, uint64_t base, unsigned k, uint64_t *lo, uint64_t *hi) {
  uint64_t first = base + (uint64_t)k * d->cm_row_stride + 8ull * d->range_start;
  *lo            = first & ~15ull;
  *hi            = round_up(first + 8ull * d->range_count, 16);
}

/* Beats from the first run of a map to the end of its last */
static int cms_in_map(const eu_desc_t *d, uint64_t base, uint64_t addr) {
  uint64_t lo, hi, last_lo, last_hi;
  cms_run(d, base, 0, &lo, &hi);
  cms_run(d, base, dsize(d) - 1, &last_lo, &last_hi);
  return addr >= lo && addr < last_hi;
}

static const job_t *cms_of(int job) {
  if (!CMS.on || job < 0 || job >= CMS_JOBS || (unsigned)job >= S.ring[0].count) return NULL;
  const job_t *j = &S.job[0][job];
  return cm_active(&j->desc) && eu_desc_validate(&j->desc) == 0 ? j : NULL;
}

static void cms_bump(eu_mem_t *mem, uint64_t addr) {
  uint8_t v = eu_mem_rd8(mem, addr);
  if (v < 255) eu_mem_wr8(mem, addr, (uint8_t)(v + 1));
}

/* ===========================================================================
 * Port hooks
 * =========================================================================== */

/* One R beat received or one W beat with its burst address, for the job
 * whose descriptor was fetched last */
void eu_cm_stress_beat(int job, long long bus_addr, int strb, int write) {
  const job_t *j = cms_of(job);
  if (!j) return;
  const eu_desc_t *d    = &j->desc;
  cms_job_t       *c    = &CMS.job[job];
  uint64_t         addr = (uint64_t)bus_addr & EU_MEM_ADDR_MASK;
  if (!write) {
    if (!cms_in_map(d, d->cm_in_base, addr)) return;
    cms_bump(c->rd_beats, addr);
    c->rd_total++;
    return;
  }
  if (!cms_in_map(d, d->cm_out_base, addr)) return;
  cms_bump(c->wr_beats, addr);
  c->wr_total++;
  for (unsigned b = 0; b < 16; b++) {
    if (!((unsigned)strb >> b & 1)) continue;
    cms_bump(c->wr_bytes, addr + b);
    c->wr_strobed++;
  }
}

/* 1 when addr falls in the out map (write) or the in map (read) of the job */
int eu_cm_stress_map(int job, long long bus_addr, int write) {
  const job_t *j = cms_of(job);
  if (!j) return 0;
  uint64_t addr = (uint64_t)bus_addr & EU_MEM_ADDR_MASK;
  return cms_in_map(&j->desc, write ? j->desc.cm_out_base : j->desc.cm_in_base, addr);
}

/* A write address presented for the first time. In place, every beat of the
 * map that it writes must have been received as read data before. */
void eu_cm_stress_aw(int job, long long bus_addr, int beats) {
  const job_t *j = cms_of(job);
  if (!j) return;
  const eu_desc_t *d    = &j->desc;
  cms_job_t       *c    = &CMS.job[job];
  uint64_t         addr = (uint64_t)bus_addr & EU_MEM_ADDR_MASK;
  if (d->cm_init || d->cm_in_base != d->cm_out_base) return;
  for (int i = 0; i < beats; i++) {
    uint64_t beat = addr + 16ull * (unsigned)i;
    if (!cms_in_map(d, d->cm_out_base, beat) || eu_mem_rd8(c->rd_beats, beat) != 0) continue;
    if (c->order_errors++ < CMS_SHOW)
      printf("ERROR: %s job %d: map write burst %010llx of %d beats presented before the read "
             "data of its beat %010llx was received\n",
             S.name, job, (unsigned long long)addr, beats, (unsigned long long)beat);
  }
}

/* Longest hold of one map write address, and longest gap between two map
 * read addresses, of a job */
void eu_cm_stress_hold(int job, long long cycles) {
  if (cms_of(job) && (uint64_t)cycles > CMS.job[job].hold) CMS.job[job].hold = (uint64_t)cycles;
}

void eu_cm_stress_gap(int job, long long cycles) {
  if (cms_of(job) && (uint64_t)cycles > CMS.job[job].gap) CMS.job[job].gap = (uint64_t)cycles;
}

/* Longest waits the memory model imposed over the whole run */
void eu_cm_stress_bus(long long aw_wait, long long w_wait, long long b_delay, long long spans) {
  CMS.aw_wait  = (uint64_t)aw_wait;
  CMS.w_wait   = (uint64_t)w_wait;
  CMS.b_delay  = (uint64_t)b_delay;
  CMS.spans    = (uint64_t)spans;
  CMS.bus_seen = 1;
}

/* ===========================================================================
 * Check
 * =========================================================================== */

/* Beat counts of the row runs of one map against those seen on the bus */
static unsigned cms_runs(const eu_desc_t *d, uint64_t base, const eu_mem_t *seen, uint64_t total,
                         const char *what, unsigned job) {
  eu_mem_t *want   = eu_mem_new(EU_FILL_ZERO);
  uint64_t  expect = 0;
  unsigned  bad    = 0;
  for (unsigned k = 0; k < dsize(d); k++) {
    uint64_t lo, hi;
    cms_run(d, base, k, &lo, &hi);
    for (uint64_t a = lo; a < hi; a += 16) {
      cms_bump(want, a);
      expect++;
    }
  }
  for (unsigned k = 0; k < dsize(d); k++) {
    uint64_t lo, hi;
    cms_run(d, base, k, &lo, &hi);
    for (uint64_t a = lo; a < hi; a += 16) {
      unsigned got = eu_mem_rd8(seen, a), exp = eu_mem_rd8(want, a);
      if (got == exp) continue;
      if (bad++ < CMS_SHOW)
        printf("ERROR: %s job %u: map %s beat %010llx of row %u seen %u times, expected %u\n",
               S.name, job, what, (unsigned long long)a, k, got, exp);
    }
  }
  if (total != expect) {
    printf("ERROR: %s job %u: %llu map %s beats on the bus, the row runs have %llu\n", S.name, job,
           (unsigned long long)total, what, (unsigned long long)expect);
    bad++;
  }
  eu_mem_free(want);
  return bad;
}

/* Every word of the out map written exactly once with all its strobes */
static unsigned cms_words(const eu_desc_t *d, const cms_job_t *c, unsigned job) {
  unsigned bad = 0;
  for (unsigned k = 0; k < dsize(d); k++) {
    for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++) {
      uint64_t a = cm_addr(d->cm_out_base, d, k, r);
      for (unsigned b = 0; b < CM_WORD_BYTES; b++) {
        unsigned got = eu_mem_rd8(c->wr_bytes, a + b);
        if (got == 1) continue;
        if (bad++ < CMS_SHOW)
          printf("ERROR: %s job %u: byte %u of map word k=%u r=%u at %010llx written %u times\n",
                 S.name, job, b, k, r, (unsigned long long)a, got);
        break;
      }
    }
  }
  uint64_t want = (uint64_t)CM_WORD_BYTES * d->range_count * dsize(d);
  if (c->wr_strobed != want) {
    printf("ERROR: %s job %u: %llu map bytes written with strobes high, the out map has %llu\n",
           S.name, job, (unsigned long long)c->wr_strobed, (unsigned long long)want);
    bad++;
  }
  return bad;
}

static int post_cm_stress(void) {
  int      errors = 0;
  uint64_t beats  = 0;
  for (unsigned n = 0; n < CMS_JOBS; n++) beats += CMS.job[n].rd_total + CMS.job[n].wr_total;

  /* the model self-test runs the cases without a bus */
  if (!CMS.bus_seen && beats == 0) {
    printf("NOTE: no bus run, the port checks of %s are skipped\n", S.name);
    return 0;
  }
  if (!CMS.bus_seen) {
    printf("ERROR: %s: map beats seen but no bus summary from the testbench\n", S.name);
    errors++;
  }
  for (unsigned n = 0; n < S.ring[0].count && n < CMS_JOBS; n++) {
    const job_t     *j = cms_of((int)n);
    const cms_job_t *c = &CMS.job[n];
    if (!j) continue;
    const eu_desc_t *d = &j->desc;
    uint32_t records = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    printf("CM STALL job %u: code %u, REC_COUNT %u, %llu map read beats, %llu map write beats, "
           "longest held map write address %llu cycles, longest gap between map reads %llu "
           "cycles\n",
           n, j->code, records, (unsigned long long)c->rd_total, (unsigned long long)c->wr_total,
           (unsigned long long)c->hold, (unsigned long long)c->gap);
    errors += c->order_errors != 0;
    if (j->code != EU_CODE_OK) continue;
    if (d->cm_init) {
      if (c->rd_total != 0) {
        printf("ERROR: %s job %u: CM_INIT job read %llu beats of its in map\n", S.name, n,
               (unsigned long long)c->rd_total);
        errors++;
      }
    } else {
      errors += cms_runs(d, d->cm_in_base, c->rd_beats, c->rd_total, "read", n) != 0;
    }
    errors += cms_runs(d, d->cm_out_base, c->wr_beats, c->wr_total, "write", n) != 0;
    errors += cms_words(d, c, n) != 0;

    /* the stalls must have reached the map writer and, through it, the reads */
    int64_t hold_min = eu_case_knob("cms_hold_min"), gap_min = eu_case_knob("cms_gap_min");
    if (c->hold < (uint64_t)hold_min) {
      printf("ERROR: %s job %u: no map write address held for %lld cycles (longest %llu)\n",
             S.name, n, (long long)hold_min, (unsigned long long)c->hold);
      errors++;
    }
    if (!d->cm_init && (uint64_t)dsize(d) * d->range_count > CMS_GAP_WORDS &&
        c->gap < (uint64_t)gap_min) {
      printf("ERROR: %s job %u: map reads never paused for %lld cycles (longest %llu), so the "
             "prefetch queue never filled\n",
             S.name, n, (long long)gap_min, (unsigned long long)c->gap);
      errors++;
    }
  }
  printf("CM STALL bus: %llu write stall spans, longest wait of a write address %llu cycles, of "
         "a write beat %llu, longest write response delay %llu\n",
         (unsigned long long)CMS.spans, (unsigned long long)CMS.aw_wait,
         (unsigned long long)CMS.w_wait, (unsigned long long)CMS.b_delay);
  if (CMS.aw_wait < (uint64_t)eu_case_knob("hold_min") ||
      CMS.w_wait < (uint64_t)eu_case_knob("hold_min")) {
    printf("ERROR: %s: the write channels were not held as long as the stall knobs ask\n",
           S.name);
    errors++;
  }
  return errors;
}

/* ===========================================================================
 * Bus settings
 * =========================================================================== */

/* Fast reads, write channels held for hundreds of cycles at a time and
 * responses hundreds of cycles late */
static void cms_knobs(unsigned channels) {
  set_knob("rd_lat_min", 6);
  set_knob("rd_lat_max", 24);
  set_knob("stall_pct", 3);
  set_knob("wr_lat_min", 200);
  set_knob("wr_lat_max", 450);
  set_knob("hold_min", 250);
  set_knob("hold_max", 600);
  set_knob("open_min", 40);
  set_knob("open_max", 250);
  set_knob("hold_mask", channels);
  set_knob("cms_on", 1);
  set_knob("cms_hold_min", CMS_HOLD_MIN);
  set_knob("cms_gap_min", CMS_GAP_MIN);
  S.post = post_cm_stress;
}

/* The range pass runs at the rate the stalled writes allow */
static unsigned cms_add(const eu_desc_t *d) {
  unsigned n = cm_add(0, d);
  S.work += 3ull * dsize(d) * (d->range_count + 300);
  cm_describe(n, d, d->snap_en || d->ang_en ? "stalled writes, gathers" : "stalled writes");
  return n;
}

/* A range-only job with many candidates, so records meet the map writes */
static eu_desc_t cms_range_job(unsigned log2d, unsigned chan, unsigned rs, unsigned rc,
                               unsigned comb) {
  eu_scene_t s;
  eu_desc_t  d = job_default(log2d, chan, rs, rc);
  d.pass       = EU_PASS_RANGE;
  d.combine    = EU_COMBINE_OR;
  cm_set(&d, 2 + comb, comb, CM_ALPHA);
  layout_t l = layout_for(&d);
  place(&d, &l);
  cm_place(&d, 1, 0);
  eu_scene_init(&s, 20000);
  eu_scene_random(&s, &S.rng, l.lo, l.hi, dsize(&d), 6 + rc / 8, 100000, 500000);
  s.edge_bin  = rs + rc / 2;
  s.edge_gain = 3.0;
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.3, 0, 0);
  return d;
}

/* Range-only angle job on a 2 by 8 grid with its own table, Doppler flags on
 * its targets only */
static eu_desc_t cms_grid_job(unsigned log2d, unsigned rs, unsigned rc, eu_grid_t *grid) {
  eu_ang_target_t target[ANG_TARGETS];
  eu_desc_t       d = ang_range_job(log2d, 16, rs, rc);
  ang_set(&d, 3, 2, 1, 0x7F, 0x1F);
  layout_t l = layout_for(&d);
  ang_place(&d, &l);
  eu_grid_init(grid, &d, 4);
  eu_grid_shuffle(grid, &S.rng);
  eu_grid_errors(grid, &S.rng, 0.3, 0.5);
  eu_grid_table(S.init, grid, d.tbl_base);
  unsigned n = ang_targets(&d, target, 12, 6000.0, 0);
  ang_range_inputs(&d, grid, target, n, 200.0);
  return d;
}

/* Row runs of a map that cross a 4-KB boundary, and those that cross it
 * right after their first half beat or right before their last */
static unsigned cms_crossings(const eu_desc_t *d, uint64_t base, unsigned *after_first,
                              unsigned *before_last) {
  unsigned count = 0;
  for (unsigned k = 0; k < dsize(d); k++) {
    uint64_t lo, hi;
    cms_run(d, base, k, &lo, &hi);
    if (lo >> 12 == (hi - 1) >> 12) continue;
    count++;
    if ((d->range_start & 1) && (lo & 4095) == 4080) ++*after_first;
    if (((d->range_start + d->range_count) & 1) && (hi & 4095) == 16) ++*before_last;
  }
  return count;
}

/* The next frame of a range-only job on the same maps, with its own power
 * map and records */
static void cms_next_frame(eu_desc_t *d, unsigned comb, double alpha) {
  eu_scene_t s;
  uint64_t   in = d->cm_in_base, out = d->cm_out_base;
  layout_t   l  = layout_for(d);
  place(d, &l);
  d->cm_in_base  = in;
  d->cm_out_base = out;
  cm_set(d, d->cm_wlog2, comb, alpha);
  eu_scene_init(&s, 20000);
  eu_scene_random(&s, &S.rng, l.lo, l.hi, dsize(d), 6 + d->range_count / 8, 100000, 500000);
  eu_gen_power_map(S.init, &S.rng, d, l.lo, l.hi, &s, 0.3, 0, 0);
}

/* Jobs with gathers need records enough for their writes to meet the map
 * writes */
#define CMS_RECORDS_MIN 8

static void cms_records(const eu_desc_t *d) {
  unsigned records = cm_dry(d, NULL, 0).records;
  printf("%s: %u records from the model, %u written\n", S.name, records,
         records < d->rec_limit ? records : d->rec_limit);
  cm_require(records >= CMS_RECORDS_MIN, "too few records to meet the map writes");
}

/* ===========================================================================
 * Cases
 * =========================================================================== */

/* Odd starts with odd and even counts and every CM_COMB, one job in place and
 * one CM_INIT, all under stalled writes and fast reads */
static void case_cm_stall(void) {
  cms_reset();
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);
  for (unsigned comb = 0; comb < 3; comb++) {
    for (unsigned odd = 0; odd < 2; odd++) {
      unsigned  v = 2 * comb + odd;
      eu_desc_t d = cms_range_job(6, 1, 301 + 110 * v, 70 + v, comb);
      if (comb == 1 && odd) d.cm_out_base = d.cm_in_base;
      if (comb == 2 && odd) {
        d.peak_en   = 0;
        d.rec_limit = 300;
      }
      cm_fill_in(&d, CM_ALPHA);
      cms_add(&d);
    }
  }
  eu_desc_t init = cms_range_job(6, 1, 37, 101, 0);
  init.cm_init   = 1;
  cm_watch_in(&init);
  cms_add(&init);
  cms_knobs(3);
}

/* Map, snapshot and record writes meet in eu_wr: snapshots alone, angles
 * with snapshots, and both passes with angles and snapshots */
static void case_cm_stall_snap(void) {
  eu_grid_t grid;
  cms_reset();
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);

  eu_desc_t s = cms_range_job(6, 24, 303, 77, 1);
  s.snap_en   = 1;
  fill_dc(&s);
  cm_fill_in(&s, CM_ALPHA);
  cms_records(&s);
  cms_add(&s);

  for (unsigned v = 0; v < 2; v++) {
    eu_desc_t a = cms_grid_job(6, 511 + 2 * v, 41 + v, &grid);
    a.snap_en   = 1;
    a.peak_en   = v;
    a.combine   = EU_COMBINE_OR;
    a.rec_limit = 96;
    cm_set(&a, 3, 2 * v, CM_ALPHA);
    cm_place(&a, v, 0);
    cm_fill_in(&a, CM_ALPHA);
    cms_records(&a);
    cms_add(&a);
  }

  eu_desc_t b = ang_both_job(8, 701, 3, 1, 0, 2, &grid);
  b.snap_en   = 1;
  cm_set(&b, 2, 1, 2.0);
  cm_place(&b, 0, 0);
  cm_fill_in(&b, 2.0);
  cms_records(&b);
  cms_add(&b);
  cms_knobs(7);
}

/* A map write error under stalled writes, then CM_INIT on the same cells and
 * a job that reads that map. An abort while map writes are held, then
 * CM_INIT on the in-place map and a job on it in place. */
static void case_cm_stall_err(void) {
  static uint32_t rec[1024][4];
  cms_reset();
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);

  eu_desc_t d = cms_range_job(6, 1, 205, 91, 1);
  cm_fill_in(&d, CM_ALPHA);
  unsigned found = cm_dry(&d, rec, 1024).records;
  cm_require(found >= 20, "fewer than 20 records before the map write error");
  cms_add(&d);
  add_inject(cm_addr(d.cm_out_base, &d, dsize(&d) / 2, d.range_start + d.range_count / 2), 1, 2);

  eu_desc_t init  = d;
  init.cm_init    = 1;
  init.cm_in_base = cm_map_alloc(&init, 0, 0);
  init.rec_base   = alloc(16 * 1025);
  cm_watch_in(&init);
  cms_add(&init);

  eu_desc_t next   = d;
  next.cm_in_base  = d.cm_out_base;
  next.cm_out_base = cm_map_alloc(&next, 0, 0);
  cms_next_frame(&next, 2, 1.5);
  cms_add(&next);

  eu_desc_t a   = cms_range_job(6, 1, 411, 86, 0);
  a.cm_out_base = a.cm_in_base;
  cm_fill_in(&a, CM_ALPHA);
  unsigned aborted = cms_add(&a);

  eu_desc_t again  = a;
  again.cm_init    = 1;
  again.cm_in_base = cm_map_alloc(&again, 0, 0);
  again.rec_base   = alloc(16 * 1025);
  cm_watch_in(&again);
  cms_add(&again);

  eu_desc_t after = a;
  cms_next_frame(&after, 0, 1.5);
  cms_add(&after);

  cms_knobs(7);
  set_knob("cms_abort", aborted + 1);
  set_knob("cms_abort_writes", 40 + eu_rng_below(&S.rng, 40));
  set_knob("cms_abort_hold", 400);
}

/* Rows that start and end in half beats, packed so that neighbours share a
 * beat, and runs across 4-KB boundaries, one right after its first half beat
 * and one right before its last */
static void case_cm_stall_rows(void) {
  static const unsigned start[3] = {301, 237, 300}, count[3] = {250, 186, 251};
  cms_reset();
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);
  for (unsigned v = 0; v < 3; v++) {
    eu_desc_t d     = cms_range_job(5, 1, start[v], count[v], v);
    unsigned  rc    = d.range_count;
    d.cm_row_stride = (uint32_t)round_up(8ull * rc, 16) + (v == 2 ? 16u * 37 : 0);
    d.cm_in_base    = cm_map_alloc(&d, 3 + v, 8);
    d.cm_out_base   = v == 1 ? d.cm_in_base : cm_map_alloc(&d, 11 + v, 8 * (rc - 1));
    cm_fill_in(&d, CM_ALPHA);
    unsigned first = 0, last = 0;
    unsigned in = cms_crossings(&d, d.cm_in_base, &first, &last);
    unsigned out = cms_crossings(&d, d.cm_out_base, &first, &last);
    printf("%s: %u of %u rows of the in map and %u of the out map cross 4 KB, %u right after a "
           "first half beat and %u right before a last half beat\n",
           S.name, in, dsize(&d), out, first, last);
    cm_require(in > 0 && out > 0 && first + last > 0, "no row crosses 4 KB at a half beat");
    cms_add(&d);
  }
  cms_knobs(3);
}
