/* =============================================================================
 * eu_case_dar_cov.c : aborts and read errors across eu_dar's states
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, after eu_case_dar_err.c, whose
 * helpers and hook state it shares. */

/* Burst of records in Doppler row 0 of job B */
#define DC_BURST         8
#define DC_RANGE_START   300

/* Abort sweep: every DC_SWEEP_EVERY-th cycle of the SWEEP_CM window, which
 * must hold the range pass, so the read latency is short */
#define DC_SWEEP_SPAN    1200
#define DC_SWEEP_EVERY   2

/* Read latency long enough that four records are read ahead before the
 * first result returns, so every result credit is taken */
#define DC_LATENCY       150

/* ===========================================================================
 * Job
 * =========================================================================== */

/* Job B at D_B = 32 with DC_BURST records at bin 0 of row 0, gap range bins
 * apart, and job A's map at D_A = 32. The records enter eu_dar together, so
 * its queue fills, and bin 0 sits at the wrap of A's rows. */
static eu_desc_t dc_burst_job(unsigned folds, uint32_t ratio, unsigned range_count, unsigned gap) {
  static uint32_t rec[64][4];
  eu_desc_t       d = de_b_job(5, DC_RANGE_START, range_count);
  for (unsigned i = 0; i < DC_BURST; i++) de_flag(&d, 0, DC_RANGE_START + 1 + gap * i);
  de_set(&d, folds, 5, ratio);
  de_map(&d, 0);
  de_fill_map(&d, 30);
  d.rec_limit = 2 * DC_BURST;
  de_require(de_dry(&d, rec, 64).records == DC_BURST, "burst job without its records");
  return d;
}

/* ===========================================================================
 * Aborts
 * =========================================================================== */

static int post_dar_abort_states(void) { return post_sweep() + de_check_reads(); }

/* Each swept descriptor runs behind a clean copy of the job */
static void dc_sweep(const eu_desc_t *t, unsigned kind, unsigned span, unsigned every) {
  add_step(t, SWEEP_CLEAN, 0);
  eu_desc_t d = de_sweep_copy(t);
  add_step(&d, SWEEP_CLEAN, 1);
  for (unsigned i = 0; i < span; i += every) {
    d = de_sweep_copy(t);
    add_step(&d, SWEEP_CLEAN, 0);
    d = de_sweep_copy(t);
    add_step(&d, kind, i);
  }
  d = de_sweep_copy(t);
  add_step(&d, SWEEP_CLEAN, 0);
}

/* With rho = 1 and D_A = D_B every hypothesis of a record at bin 0 reads
 * bins 31, 0 and 1, so every hypothesis is split in two commands. Aborts are
 * swept every other cycle over the range pass. */
static void case_dar_abort_states(void) {
  memset(&W, 0, sizeof(W));
  memset(&E, 0, sizeof(E));
  new_ring_sized(0, 2 * (DC_SWEEP_SPAN / DC_SWEEP_EVERY) + 8, EU_DESC_SIZE_LARGE);
  eu_desc_t t = dc_burst_job(2, DE_RATIO_ONE, 10, 1);
  W.records   = DC_BURST;
  dc_sweep(&t, SWEEP_CM, DC_SWEEP_SPAN, DC_SWEEP_EVERY);
  S.post = post_dar_abort_states;
  sweep_knobs();
  set_knob("dar_watch", 1);
}

/* The same job at a read latency of DC_LATENCY, with aborts spread evenly
 * from the first row read to the last record address, so that some land
 * while every result credit is taken */
static void case_dar_abort_ahead(void) {
  memset(&W, 0, sizeof(W));
  memset(&E, 0, sizeof(E));
  new_ring_sized(0, 2 * SWEEP_RANGE_STEPS + 8, EU_DESC_SIZE_LARGE);
  eu_desc_t t = dc_burst_job(2, DE_RATIO_ONE, 10, 1);
  W.records   = DC_BURST;
  dc_sweep(&t, SWEEP_RANGE, SWEEP_RANGE_STEPS, 1);
  S.post = post_dar_abort_states;
  sweep_knobs();
  set_knob("dar_watch", 1);
  set_knob("rd_lat_min", DC_LATENCY);
  set_knob("rd_lat_max", DC_LATENCY);
}

/* ===========================================================================
 * Read errors
 * =========================================================================== */

/* An error on every cell of the first records of the burst, and on the
 * first row read before any record, each job followed by a clean one. With
 * rho = 9/8 the four hypotheses lie four bins apart and that of n = 0 wraps
 * at bin 0. The latency and stalls are random, so the errors land at many
 * points of the walk. */
static void case_dar_err_states(void) {
  static uint32_t rec[64][4];
  memset(&E, 0, sizeof(E));
  new_ring_sized(0, 2 * DE_PLACE_MAX + 8, EU_DESC_SIZE_LARGE);
  eu_desc_t t = dc_burst_job(2, DE_RATIO_ONE + DE_RATIO_ONE / 8, 36, 4);
  de_dry(&t, rec, 64);
  unsigned cells = 3u << t.dar_folds;

  for (unsigned e = 0; e < DC_BURST && E.places < DE_PLACE_MAX - 2; e++)
    for (unsigned c = 0; c < cells && E.places < DE_PLACE_MAX - 2; c++) {
      eu_desc_t d = t;
      d.rec_base  = alloc(16ull * (t.rec_limit + 1));
      de_move_map(&d);
      unsigned n = de_add(0, &d);
      de_place(n, rec, e, c, 2 + (c & 1), 0, "cell of the burst");
      eu_desc_t next = t;
      next.rec_base  = alloc(16ull * (t.rec_limit + 1));
      de_add(0, &next);
    }

  /* the first row read, row D - 1, while eu_dar is still idle */
  eu_desc_t r = t;
  r.rec_base  = alloc(16ull * (t.rec_limit + 1));
  r.pm_base   = de_sweep_copy(&t).pm_base;
  unsigned n  = de_add(0, &r);
  add_inject(r.pm_base + (uint64_t)(dsize(&r) - 1) * r.pm_row_stride + 4ull * r.range_start, 0, 2);
  de_describe(0, n, "SLVERR on the first row read");
  eu_desc_t next = t;
  next.rec_base  = alloc(16ull * (t.rec_limit + 1));
  de_add(0, &next);

  S.step            = 1;
  S.explicit_status = 1;
  S.post            = post_dar_err;
  set_knob("step", 1);
  set_knob("dar_watch", 1);
  set_knob("rd_lat_min", 100);
  set_knob("rd_lat_max", 200);
  set_knob("wr_lat_min", 20);
  set_knob("wr_lat_max", 60);
  set_knob("stall_pct", 10);
}
