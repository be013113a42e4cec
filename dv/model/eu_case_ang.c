/* =============================================================================
 * eu_case_ang.c : angle estimation jobs and 256-byte rings
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, whose case state it shares. */

#define ANG_TARGETS 64
#define ANG_WR_LATE 6000

static int post_ang_order(void);

/* Clutter-map draws of the cm_random ring, in eu_case_cm.c */
static int  ang_random_cm;
static void cm_random_draw(eu_desc_t *d);
static void cm_random_inject(const eu_desc_t *d, unsigned injects_before);

/* ===========================================================================
 * Jobs
 * =========================================================================== */

static void ang_set(eu_desc_t *d, unsigned a_log2, unsigned rows, unsigned e_log2,
                    unsigned az_scale, unsigned el_scale) {
  d->desc_size = EU_DESC_SIZE_LARGE;
  d->ang_en    = 1;
  d->a_log2    = a_log2;
  d->rows      = rows;
  d->e_log2    = e_log2;
  d->az_scale  = az_scale;
  d->el_scale  = el_scale;
}

/* Buffers of a job with 32-byte records and its channel table */
static void ang_place(eu_desc_t *d, const layout_t *l) {
  place(d, l);
  d->rec_base = alloc((uint64_t)EU_REC_BYTES_ANG * (l->records + 1));
  d->tbl_base = alloc((uint64_t)EU_TBL_ENTRY_BYTES * d->chan + 16);
}

/* Records, saturations and detections of a job as the model sees them, on a
 * copy of the inputs, without a record limit */
static eu_job_res_t ang_dry(const eu_desc_t *d) {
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
  eu_mem_free(tmp);
  return res;
}

/* Gathers and angles are not in add_job's estimate of the run time */
static unsigned ang_add(unsigned phase, const eu_desc_t *d) {
  unsigned n = add_job(phase, d);
  if (eu_desc_validate(&S.job[phase][n].desc) == 0 && d->ang_en) {
    eu_job_res_t res = ang_dry(d);
    uint32_t     rec = res.records < d->rec_limit ? res.records : d->rec_limit;
    S.work += (uint64_t)rec * (8u * d->chan + (1u << (d->a_log2 + 4)) * d->rows + 2000);
  }
  return n;
}

static void ang_require(int ok, const char *what) {
  if (!ok) {
    fprintf(stderr, "%s: %s\n", S.name, what);
    abort();
  }
}

/* A range-only job from a power map whose Doppler flags mark exactly the
 * target cells, each holding its channel samples in the Doppler cube */
static void ang_range_inputs(const eu_desc_t *d, const eu_grid_t *grid,
                             const eu_ang_target_t *target, unsigned targets, double noise) {
  eu_scene_t s;
  eu_scene_init(&s, 3000);
  for (unsigned t = 0; t < targets; t++) eu_scene_target(&s, target[t].r, target[t].k, 400000);
  eu_gen_power_map(S.init, &S.rng, d, d->range_start, d->range_start + d->range_count, &s, 0.0,
                   0, 0);
  for (unsigned t = 0; t < targets; t++)
    eu_gen_ang_cell(S.init, &S.rng, d, grid, target[t].r, (unsigned)lround(target[t].k) % dsize(d),
                    &target[t], 1, noise);
}

static eu_desc_t ang_range_job(unsigned log2d, unsigned chan, unsigned rs, unsigned rc) {
  eu_desc_t d = job_default(log2d, chan, rs, rc);
  d.pass      = EU_PASS_RANGE;
  d.peak_en   = 0;
  d.combine   = EU_COMBINE_DOPPLER;
  return d;
}

/* Targets on distinct cells, at bin-centred or random angles */
static unsigned ang_targets(const eu_desc_t *d, eu_ang_target_t *target, unsigned count,
                            double amp, int centred) {
  unsigned a = 1u << d->a_log2, e = 1u << d->e_log2, n = 0;
  for (unsigned t = 0; t < count && n < ANG_TARGETS; t++) {
    eu_ang_target_t g;
    int             taken = 0;
    memset(&g, 0, sizeof(g));
    g.r     = d->range_start + eu_rng_below(&S.rng, d->range_count);
    g.k     = eu_rng_below(&S.rng, dsize(d));
    g.az    = centred ? eu_rng_below(&S.rng, a) : eu_rng_uniform(&S.rng) * a;
    g.el    = centred ? eu_rng_below(&S.rng, e) : eu_rng_uniform(&S.rng) * e;
    g.amp   = amp * (0.5 + eu_rng_uniform(&S.rng));
    g.phase = 2.0 * M_PI * eu_rng_uniform(&S.rng);
    for (unsigned i = 0; i < n; i++)
      taken |= target[i].r == g.r && lround(target[i].k) == lround(g.k);
    if (!taken) target[n++] = g;
  }
  return n;
}

/* Range-only angle job of one grid with its own table */
static eu_desc_t grid_job(unsigned chan, unsigned a_log2, unsigned rows, unsigned e_log2,
                          unsigned rs, unsigned targets, unsigned slots, int shuffle,
                          eu_grid_t *grid) {
  eu_ang_target_t target[ANG_TARGETS];
  eu_desc_t       d = ang_range_job(5, chan, rs, 40);
  ang_set(&d, a_log2, rows, e_log2, 0x7F, 0x1F);
  layout_t l = layout_for(&d);
  ang_place(&d, &l);
  eu_grid_init(grid, &d, slots);
  if (shuffle && chan <= rows << a_log2) eu_grid_shuffle(grid, &S.rng);
  eu_grid_errors(grid, &S.rng, 0.3, 0.5);
  eu_grid_table(S.init, grid, d.tbl_base);
  unsigned n = ang_targets(&d, target, targets, 6000.0, targets % 2);
  ang_range_inputs(&d, grid, target, n, 200.0);
  return d;
}

/* Two-pass angle job from a cube with targets at chosen angles */
static eu_desc_t ang_both_job(unsigned chan, unsigned rs, unsigned a_log2, unsigned rows,
                              unsigned e_log2, unsigned slots, eu_grid_t *grid) {
  eu_ang_target_t target[8];
  eu_desc_t       d = job_default(5, chan, rs, 32);
  d.combine         = EU_COMBINE_OR;
  ang_set(&d, a_log2, rows, e_log2, 0x7F, 0x1F);
  layout_t l = layout_for(&d);
  ang_place(&d, &l);
  eu_grid_init(grid, &d, slots);
  eu_grid_errors(grid, &S.rng, 0.2, 0.4);
  eu_grid_table(S.init, grid, d.tbl_base);
  unsigned n = ang_targets(&d, target, 6, 900.0, 0);
  eu_gen_window(S.init, d.win_base, dsize(&d), EU_WIN_HANN);
  eu_gen_ang_cube(S.init, &S.rng, &d, grid, l.lo, l.hi, target, n, 300.0);
  return d;
}

/* ===========================================================================
 * Descriptor formats and validation
 * =========================================================================== */

/* A 1.0 ring of 128-byte descriptors, with ANG_EN failing rule 14 in it, then
 * a ring of 256-byte descriptors with angle jobs, a 1.0 job and each angle
 * rule one past its limit */
static void case_ang_formats(void) {
  eu_scene_t s;
  eu_grid_t  grid;

  new_ring(0, 8);
  eu_desc_t d = job_default(5, 4, 100, 40);
  layout_t  l = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 6);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);

  eu_desc_t bad = d;
  ang_set(&bad, 3, 1, 0, 0x7F, 0x1F);
  bad.desc_size = EU_DESC_SIZE_SMALL;
  ang_require(eu_desc_validate(&bad) == 14, "ANG_EN in a 128-byte ring does not fail rule 14");
  add_job(0, &bad);

  eu_desc_t next = d;
  next.pass      = EU_PASS_RANGE;
  next.snap_en   = 1;
  next.rec_base  = alloc(16 * 1025);
  next.snap_base = alloc((uint64_t)next.snap_stride * 1025);
  add_job(0, &next);

  new_ring_sized(1, 16, EU_DESC_SIZE_LARGE);
  eu_desc_t a = ang_both_job(8, 200, 3, 1, 0, 2, &grid);
  a.snap_en   = 1;
  ang_add(1, &a);

  eu_desc_t plain = job_default(5, 2, 300, 32);
  layout_t  lp    = layout_for(&plain);
  place(&plain, &lp);
  standard_scene(&s, &plain, 1500, 5);
  fill_doppler_inputs(&plain, &s, EU_WIN_HANN, lp.lo, lp.hi);
  add_job(1, &plain);

  const struct {
    unsigned rule;
    int      kind;
  } rules[] = {{15, 0}, {16, 1}, {16, 2}, {16, 3}, {16, 4}, {16, 5}, {16, 6}, {16, 7}, {17, 8}};
  for (unsigned i = 0; i < sizeof(rules) / sizeof(rules[0]); i++) {
    eu_desc_t v = a;
    v.desc_size = EU_DESC_SIZE_LARGE;
    switch (rules[i].kind) {
      case 0: v.pass = EU_PASS_DOPPLER; break;
      case 1: v.a_log2 = 2; break;
      case 2: v.a_log2 = 0; v.rows = 16; break;
      case 3: v.rows = 0; break;
      case 4: v.rows = 17; v.e_log2 = 5; break;
      case 5: v.a_log2 = 6; v.rows = 9; v.e_log2 = 4; break;
      case 6: v.rows = 5; v.e_log2 = 2; break;
      case 7: v.rows = 2; v.e_log2 = 6; break;
      default: v.tbl_base += 8; break;
    }
    if (eu_desc_validate(&v) != rules[i].rule) {
      fprintf(stderr, "ang_formats: variant %d gives rule %u, not %u\n", rules[i].kind,
              eu_desc_validate(&v), rules[i].rule);
      abort();
    }
    add_job(1, &v);
  }

  /* at the limits: 8 x 64 with E = 8, and 5 rows with E = 1 */
  eu_desc_t wide = grid_job(64, 6, 8, 3, 500, 4, 1, 1, &grid);
  ang_add(1, &wide);
  eu_desc_t flat = grid_job(20, 3, 5, 0, 600, 3, 4, 0, &grid);
  ang_add(1, &flat);
  set_knob("desc_checks", 1);
  set_knob("desc_busy", 1);
}

/* ===========================================================================
 * Grids
 * =========================================================================== */

static void case_ang_grids(void) {
  eu_grid_t grid;
  const struct {
    unsigned chan, a_log2, rows, e_log2, targets, slots, shuffle;
  } g[] = {{8, 3, 1, 0, 5, 1, 0},   {12, 4, 1, 0, 4, 3, 1},   {192, 6, 4, 4, 4, 12, 0},
           {256, 5, 16, 5, 3, 16, 1}, {192, 7, 4, 2, 3, 12, 1}, {24, 3, 3, 5, 4, 3, 0}};
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);
  for (unsigned n = 0; n < sizeof(g) / sizeof(g[0]); n++) {
    eu_desc_t d = grid_job(g[n].chan, g[n].a_log2, g[n].rows, g[n].e_log2, 40 + 120 * n,
                           g[n].targets, g[n].slots, (int)g[n].shuffle, &grid);
    d.snap_en   = n & 1;
    ang_require(eu_desc_validate(&d) == 0, "grid job fails validation");
    ang_add(0, &d);
  }
  review_reset();
  S.post = post_ang_order;
}

/* ANG_EN with and without SNAP_EN, in range-only and two-pass jobs */
static void case_ang_modes(void) {
  eu_grid_t grid;
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);
  for (unsigned n = 0; n < 4; n++) {
    eu_desc_t d = (n < 2) ? ang_both_job(16, 100 + 150 * n, 3, 2, 1, 2, &grid)
                          : grid_job(16, 3, 2, 1, 100 + 150 * n, 6, 2, 1, &grid);
    d.snap_en   = n & 1;
    ang_add(0, &d);
  }
  review_reset();
  S.post = post_ang_order;
}

/* ===========================================================================
 * Channel tables and arithmetic corners
 * =========================================================================== */

/* Targets at chosen Doppler bins, including -D/2 and D/2 - 1 */
static unsigned moving_targets(const eu_desc_t *d, eu_ang_target_t *target) {
  const unsigned D = dsize(d);
  const unsigned bins[] = {0, 1, D / 2 - 1, D / 2, D / 2 + 1, D - 1, D / 4, 3 * D / 4};
  unsigned       n      = 0;
  for (unsigned i = 0; i < sizeof(bins) / sizeof(bins[0]); i++) {
    eu_ang_target_t *g = &target[n++];
    memset(g, 0, sizeof(*g));
    g->r     = d->range_start + 3 + 4 * i;
    g->k     = bins[i];
    g->az    = eu_rng_below(&S.rng, 1u << d->a_log2);
    g->el    = eu_rng_below(&S.rng, 1u << d->e_log2);
    g->amp   = 5000.0;
    g->phase = 2.0 * M_PI * eu_rng_uniform(&S.rng);
  }
  return n;
}

static void case_ang_table(void) {
  eu_grid_t       grid;
  eu_ang_target_t target[ANG_TARGETS];
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);

  for (unsigned n = 0; n < 7; n++) {
    eu_desc_t d = ang_range_job(6, 16, 50 + 90 * n, 40);
    ang_set(&d, 3, 2, 1, 0x7F, 0x1F);
    layout_t l = layout_for(&d);
    ang_place(&d, &l);
    eu_grid_init(&grid, &d, n == 1 ? 1 : 4);
    eu_grid_errors(&grid, &S.rng, 0.3, 0.6);
    double   noise = 150.0;
    unsigned count = moving_targets(&d, target);
    switch (n) {
      case 0:
        /* duplicate cells, disabled channels, rows and columns outside the grid */
        for (unsigned c = 8; c < 12; c++)
          eu_grid_place(&grid, c, grid.row[c - 8], grid.col[c - 8], 1);
        eu_grid_place(&grid, 12, 0, 3, 0);
        eu_grid_place(&grid, 13, 2, 1, 1);
        eu_grid_place(&grid, 14, 1, 8, 1);
        eu_grid_place(&grid, 15, 15, 127, 1);
        break;
      case 1:
        /* F = 0 on every channel */
        break;
      case 2:
        /* one channel at column 0 gives equal powers in every azimuth bin */
        for (unsigned c = 0; c < 16; c++) eu_grid_place(&grid, c, 0, 0, c == 5);
        break;
      case 3:
        /* no channel enabled: every power is 0 */
        for (unsigned c = 0; c < 16; c++) eu_grid_place(&grid, c, grid.row[c], grid.col[c], 0);
        break;
      case 4:
        /* columns 0 and A/2 in both rows: equal powers in pairs of bins */
        for (unsigned c = 0; c < 16; c++) eu_grid_place(&grid, c, c & 1, (c & 2) ? 4 : 0, c < 4);
        break;
      case 5:
        /* full-scale samples without halving saturate the calibration and the transforms */
        d.az_scale = 0;
        d.el_scale = 0;
        for (unsigned t = 0; t < count; t++) target[t].amp = 60000.0;
        noise = 9000.0;
        break;
      default:
        /* E = 1 with full scale in the azimuth transform alone */
        d.e_log2   = 0;
        d.az_scale = 0x2;
        for (unsigned t = 0; t < count; t++) target[t].amp = 30000.0;
        break;
    }
    eu_grid_table(S.init, &grid, d.tbl_base);
    ang_range_inputs(&d, &grid, target, count, noise);
    if (n == 5) {
      /* g = -1 against a sample of -32768 clips in the calibration */
      eu_mem_wr32(S.init, d.tbl_base, 0x00008000u);
      uint64_t cell = d.dc_base + (uint64_t)target[0].r * d.dc_range_stride +
                      4ull * ((unsigned)target[0].k % dsize(&d));
      eu_mem_wr32(S.init, cell, 0x80008000u);
    }
    d.snap_en = n & 1;
    ang_add(0, &d);
  }
  review_reset();
  S.post = post_ang_order;
}

/* ===========================================================================
 * Read latency below the grid clear
 * =========================================================================== */

/* With short reads the first detection, on row 0 at the start of the range,
 * reaches its gather before the grid clear could have ended */
static void case_ang_latency(void) {
  eu_grid_t       grid;
  eu_ang_target_t target[ANG_TARGETS];
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);
  for (unsigned n = 0; n < 3; n++) {
    eu_desc_t d = ang_range_job(5, n == 2 ? 64 : 8, 20 + 100 * n, 32);
    ang_set(&d, n == 2 ? 5 : 3, 2, 1, 0x7F, 0x1F);
    layout_t l = layout_for(&d);
    ang_place(&d, &l);
    eu_grid_init(&grid, &d, 2);
    eu_grid_errors(&grid, &S.rng, 0.2, 0.3);
    eu_grid_table(S.init, &grid, d.tbl_base);
    unsigned count = ang_targets(&d, target, 5, 5000.0, 1);
    target[0].r    = d.range_start;
    target[0].k    = 0;
    target[1].r    = d.range_start + 1;
    target[1].k    = 1;
    ang_range_inputs(&d, &grid, target, count, 100.0);
    d.snap_en = n == 1;
    ang_add(0, &d);
  }

  /* Write responses 20,000 cycles late: sixteen records and their snapshots
   * fill the write engine's outstanding bursts, so the later snapshots wait,
   * every hold is claimed and the next gather waits for a hold */
  eu_desc_t held = grid_job(64, 3, 2, 1, 320, 40, 4, 0, &grid);
  held.snap_en   = 1;
  ang_require(ang_dry(&held).records >= 24, "hold job has fewer than 24 records");
  ang_add(0, &held);
  S.work += 4 * ANG_WR_LATE;
  set_knob("wr_lat_min", ANG_WR_LATE);
  set_knob("wr_lat_max", ANG_WR_LATE);
  set_knob("rd_lat_min", 8);
  set_knob("rd_lat_max", 40);
  set_knob("stall_pct", 0);
  review_reset();
  S.post = post_ang_order;
}

/* ===========================================================================
 * Errors, record limit and reset
 * =========================================================================== */

static eu_desc_t err_job(unsigned rs, unsigned chan, int snap, eu_grid_t *grid) {
  eu_desc_t d = grid_job(chan, 3, 2, 1, rs, 8, 2, 1, grid);
  d.snap_en   = snap;
  ang_require(ang_dry(&d).records >= 6, "error job has fewer than 6 records");
  return d;
}

/* Snapshot 2 fails after record 1 was held for its angle, then errors on the
 * channel table and on gathers with angles pending */
static void case_ang_errors(void) {
  eu_grid_t grid;
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);

  eu_desc_t d = err_job(40, 16, 1, &grid);
  ang_add(0, &d);
  add_inject(d.snap_base + 2ull * d.snap_stride, 1, 2);

  /* snapshots 1 and 4, whose write responses come back out of step with
   * those of the records before them */
  d = err_job(920, 40, 1, &grid);
  ang_add(0, &d);
  add_inject(d.snap_base + 1ull * d.snap_stride + 16, 1, 2);
  d = err_job(960, 8, 1, &grid);
  ang_add(0, &d);
  add_inject(d.snap_base + 4ull * d.snap_stride, 1, 3);

  d = err_job(140, 8, 1, &grid);
  ang_add(0, &d);

  d = err_job(240, 16, 0, &grid);
  ang_add(0, &d);
  add_inject(d.tbl_base, 0, 2);

  d = err_job(340, 32, 1, &grid);
  ang_add(0, &d);
  add_inject(d.tbl_base + 8ull * 31, 0, 3);

  /* gathers of records 2 and 3, found from the model's records */
  for (unsigned g = 0; g < 2; g++) {
    eu_desc_t e = err_job(540 + 100 * g, 16, (int)g, &grid);
    unsigned  n = ang_add(0, &e);
    eu_mem_t *tmp = eu_mem_new(EU_FILL_PATTERN);
    uint64_t  addr = 0xFF00000000ull;
    uint32_t  w[EU_DESC_WORDS_LARGE];
    eu_job_res_t res;
    eu_mem_copy(tmp, S.init);
    eu_desc_encode(&S.job[0][n].desc, w);
    for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(tmp, addr + 4 * i, w[i]);
    eu_model_job_size(tmp, addr, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, &res, NULL, NULL);
    uint32_t w0 = eu_mem_rd32(tmp, e.rec_base + EU_REC_BYTES_ANG * (2ull + g));
    eu_mem_free(tmp);
    unsigned r = EU_REC_RANGE(w0), k = EU_REC_DOPPLER(w0);
    add_inject(e.dc_base + 5ull * e.dc_chan_stride + (uint64_t)r * e.dc_range_stride + 4ull * k, 0,
               2 + g);
  }

  d = err_job(760, 8, 1, &grid);
  ang_add(0, &d);

  /* a record write error: the first beat of record 3 */
  d = err_job(860, 8, 1, &grid);
  ang_add(0, &d);
  add_inject(d.rec_base + 3ull * EU_REC_BYTES_ANG, 1, 2);

  /* the ninth beat of a 256-byte descriptor fetch, and a completion write */
  d = err_job(60, 8, 0, &grid);
  unsigned n = ang_add(0, &d);
  add_inject(S.job[0][n].desc_addr + EU_DESC_ANG, 0, 3);
  d = err_job(160, 8, 1, &grid);
  n = ang_add(0, &d);
  add_inject(S.job[0][n].desc_addr + EU_CPL_WORD + 16, 1, 2);
  d = err_job(260, 8, 1, &grid);
  ang_add(0, &d);
}

/* The limit between two records of one Doppler row, a limit of 0 and the
 * exact count, with SNAP_EN */
static void case_ang_overflow(void) {
  eu_grid_t       grid;
  eu_ang_target_t target[ANG_TARGETS];
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);
  eu_desc_t d = ang_range_job(5, 12, 300, 40);
  ang_set(&d, 4, 1, 0, 0x7F, 0x1F);
  d.snap_en  = 1;
  layout_t l = layout_for(&d);
  ang_place(&d, &l);
  eu_grid_init(&grid, &d, 3);
  eu_grid_errors(&grid, &S.rng, 0.2, 0.3);
  eu_grid_table(S.init, &grid, d.tbl_base);
  unsigned count = 0;
  for (unsigned k = 3; k < 6; k++)
    for (unsigned i = 0; i < 4; i++) {
      eu_ang_target_t *g = &target[count++];
      memset(g, 0, sizeof(*g));
      g->r   = d.range_start + 2 + 9 * i + k;
      g->k   = k;
      g->az  = eu_rng_uniform(&S.rng) * 16;
      g->amp = 4000.0;
    }
  ang_range_inputs(&d, &grid, target, count, 100.0);
  ang_require(ang_dry(&d).records == count, "overflow job does not give one record per target");

  d.rec_limit = 6;
  ang_add(0, &d);

  eu_desc_t none = d;
  none.rec_limit = 0;
  none.rec_base  = alloc(64);
  ang_add(0, &none);

  eu_desc_t exact = d;
  exact.rec_limit = count;
  exact.rec_base  = alloc((uint64_t)EU_REC_BYTES_ANG * (count + 1));
  exact.snap_base = alloc((uint64_t)exact.snap_stride * (count + 1));
  ang_add(0, &exact);
}

/* Reset with gathers and angles in flight, then the ring again from a block
 * whose DESC_SIZE is back at 128 */
static void case_ang_reset(void) {
  eu_grid_t grid;
  new_ring_sized(0, 4, EU_DESC_SIZE_LARGE);
  eu_desc_t d = grid_job(64, 4, 4, 2, 100, 12, 4, 1, &grid);
  d.snap_en   = 1;
  ang_require(ang_dry(&d).records >= 8, "reset job has fewer than 8 records");
  ang_add(0, &d);

  S.ring[1]       = S.ring[0];
  S.ring[1].count = 0;
  S.phases        = 2;
  ang_add(1, &d);
  set_knob("desc_size1", EU_DESC_SIZE_LARGE);
  set_knob("reset_gathers", 64 * 3 + 17);
  set_knob("reset_delay", 1 + eu_rng_below(&S.rng, 40));
}

/* ===========================================================================
 * Abort sweep over an angle job
 * =========================================================================== */

/* Both passes at D = 32 over one tile row of eight channels on a 2 x 8 grid
 * with E = 2. The last record is the target in the last Doppler row. */
static eu_desc_t ang_sweep_template(void) {
  eu_grid_t       grid;
  eu_ang_target_t target[3];
  eu_desc_t       d = job_default(5, 8, 300, 16);
  d.combine         = EU_COMBINE_OR;
  d.rec_limit       = 32;
  ang_set(&d, 3, 2, 1, 0x7F, 0x1F);
  layout_t l = layout_for(&d);
  ang_place(&d, &l);
  eu_grid_init(&grid, &d, 2);
  eu_grid_errors(&grid, &S.rng, 0.2, 0.3);
  eu_grid_table(S.init, &grid, d.tbl_base);
  const unsigned r[3] = {303, 308, 313}, k[3] = {6, 17, 31};
  for (unsigned t = 0; t < 3; t++) {
    memset(&target[t], 0, sizeof(target[t]));
    target[t].r   = r[t];
    target[t].k   = k[t];
    target[t].az  = 1 + 2 * t;
    target[t].el  = t & 1;
    target[t].amp = 3000.0 + 1500.0 * t;
  }
  eu_gen_window(S.init, d.win_base, dsize(&d), EU_WIN_HANN);
  eu_gen_ang_cube(S.init, &S.rng, &d, &grid, l.lo, l.hi, target, 3, 600.0);
  eu_job_res_t res = ang_dry(&d);
  W.records        = res.records;
  ang_require(W.records >= 2 && W.records <= 16, "sweep template needs 2 to 16 records");
  return d;
}

static void case_ang_abort_sweep(void) {
  static const unsigned kinds[] = {SWEEP_PASS, SWEEP_RANGE, SWEEP_CPL};
  memset(&W, 0, sizeof(W));
  new_ring_sized(0, SWEEP_RING, EU_DESC_SIZE_LARGE);
  eu_desc_t t = ang_sweep_template();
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

/* ===========================================================================
 * Random rings
 * =========================================================================== */

static void ang_random_table(eu_grid_t *grid, const eu_desc_t *d) {
  unsigned a = 1u << d->a_log2;
  if (d->chan <= d->rows * a && chance(60)) eu_grid_shuffle(grid, &S.rng);
  if (chance(70))
    eu_grid_errors(grid, &S.rng, 0.4 * eu_rng_uniform(&S.rng), eu_rng_uniform(&S.rng));
  for (unsigned c = 0; c < d->chan; c++) {
    unsigned row = grid->row[c], col = grid->col[c], en = 1;
    if (chance(5)) en = 0;
    if (chance(4)) row = pick_in(d->rows, 15);
    if (chance(4)) col = pick_in(a, 127);
    if (c > 0 && chance(5)) {
      unsigned o = pick(c);
      row = grid->row[o];
      col = grid->col[o];
    }
    eu_grid_place(grid, c, row, col, en);
  }
}

static void case_ang_random(void) {
  eu_grid_t       grid;
  eu_ang_target_t target[ANG_TARGETS];
  unsigned        jobs = 10;
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);
  for (unsigned n = 0; n < jobs; n++) {
    unsigned  both  = chance(40);
    unsigned  chan  = chance(60) ? pick_in(1, 24) : chance(70) ? pick_in(25, 96) : pick_in(97, 256);
    unsigned  log2d = both ? 5 + pick(2) : 5 + pick(4);
    unsigned  rc    = both ? pick_in(21, 32) : pick_in(21, 64);
    unsigned  rs    = pick(1024 - rc + 1);
    eu_desc_t d     = both ? job_default(log2d, chan, rs, rc) : ang_range_job(log2d, chan, rs, rc);
    if (both && chan * rc * (1u << log2d) > 40000) d.chan = chan = 1 + 40000 / (rc << log2d);

    /* grid and transforms */
    unsigned a_log2 = pick_in(3, 7);
    unsigned rows   = pick_in(1, (512u >> a_log2) < 16 ? 512u >> a_log2 : 16);
    unsigned e_min  = 0;
    while ((1u << e_min) < rows) e_min++;
    unsigned e_log2 = (rows == 1 && chance(50)) ? 0 : pick_in(e_min, 5);
    if (chance(20)) e_log2 = 0;
    ang_set(&d, a_log2, rows, e_log2, chance(70) ? 0x7F : pick(128), chance(70) ? 0x1F : pick(32));
    d.snap_en   = chance(50);
    d.rec_limit = chance(15) ? pick(6) : 1024;
    d.combine   = both ? EU_COMBINE_OR : EU_COMBINE_DOPPLER;
    layout_t l  = layout_for(&d);
    ang_place(&d, &l);
    eu_grid_init(&grid, &d, pick_in(1, 16 < chan ? 16 : chan));
    ang_random_table(&grid, &d);
    eu_grid_table(S.init, &grid, d.tbl_base);
    double   amp   = chance(15) ? 40000.0 : 1000.0 + pick(8000);
    int      centred = chance(50);
    unsigned wanted  = both ? pick_in(1, 5) : pick_in(1, 10);
    unsigned count   = ang_targets(&d, target, wanted, amp, centred);
    if (both) {
      eu_gen_window(S.init, d.win_base, dsize(&d), (eu_win_kind_t)pick(3));
      eu_gen_ang_cube(S.init, &S.rng, &d, &grid, l.lo, l.hi, target, count, 100.0 + pick(600));
    } else {
      ang_range_inputs(&d, &grid, target, count, 50.0 + pick(500));
    }
    if (ang_random_cm) cm_random_draw(&d);
    if (chance(15)) d.ang_en = 0;
    if (!d.ang_en) d.rec_base = alloc((uint64_t)EU_REC_BYTES * (l.records + 1));
    unsigned idx = d.ang_en ? ang_add(0, &d) : add_job(0, &d);
    printf("ang_random job %u: %s, C %u, D %u, R %u, grid %u x %u, E %u, AZ_SCALE %02x, "
           "EL_SCALE %02x, SNAP_EN %u, ANG_EN %u, REC_LIMIT %u, %u targets\n",
           idx, both ? "both passes" : "range only", d.chan, dsize(&d), rc, rows, 1u << a_log2,
           1u << e_log2, d.az_scale, d.el_scale, d.snap_en, d.ang_en, d.rec_limit, count);

    /* an error on the table or a gather now and then */
    unsigned injects = S.injects;
    if (d.ang_en && chance(20) && eu_desc_validate(&d) == 0) {
      if (both || d.rec_limit < count || (d.cm_en && !d.cm_init) || chance(50))
        add_inject(d.tbl_base + 16ull * pick((d.chan + 1) / 2), 0, 2 + pick(2));
      else if (count > 0)
        add_inject(d.dc_base + (uint64_t)pick(d.chan) * d.dc_chan_stride +
                       (uint64_t)target[0].r * d.dc_range_stride +
                       4ull * ((unsigned)lround(target[0].k) % dsize(&d)),
                   0, 2 + pick(2));
    }
    if (ang_random_cm) cm_random_inject(&d, injects);
  }
  set_knob("stall_pct", 10 + pick(20));
}

/* ===========================================================================
 * Cycles per detection
 * =========================================================================== */

static int post_ang_perf(void) {
  const job_t *snap = &S.job[0][S.twin[0]], *ang = &S.job[0][S.twin[1]];
  uint32_t     ns = eu_mem_rd32(S.dut, snap->desc_addr + EU_CPL_REC_COUNT);
  uint32_t     na = eu_mem_rd32(S.dut, ang->desc_addr + EU_CPL_REC_COUNT);
  int64_t      limit = eu_case_knob("ang_perf_limit");
  if (!S.perf_seen) {
    printf("NOTE: no bus run, the cycles per detection are not measured\n");
    return 0;
  }
  if (!snap->perf_valid || !ang->perf_valid || ns == 0 || na != ns) {
    printf("ERROR: no PERF_JOB reading for the angle twins or unequal records (%u, %u)\n", ns, na);
    return 1;
  }
  double per_snap = (double)snap->perf_job / ns, per_ang = (double)ang->perf_job / na;
  double ratio    = per_ang / per_snap;
  printf("ANG PERF: C %u, grid %u x %u, E %u, read latency %lld to %lld, stalls %lld%%: "
         "%u records, SNAP_EN alone %u cycles (%.0f per detection), ANG_EN and SNAP_EN %u cycles "
         "(%.0f per detection), %+.1f%%%s\n",
         ang->desc.chan, ang->desc.rows, 1u << ang->desc.a_log2, 1u << ang->desc.e_log2,
         (long long)eu_case_knob("rd_lat_min"), (long long)eu_case_knob("rd_lat_max"),
         (long long)eu_case_knob("stall_pct"), na, snap->perf_job, per_snap, ang->perf_job,
         per_ang, 100.0 * (ratio - 1.0), limit ? ", limit +10.0%" : ", reported");
  if (limit && ratio > 1.0 + limit / 100.0) {
    printf("ERROR: the range pass with ANG_EN takes %.1f%% more cycles per detection, "
           "limit %lld%%\n",
           100.0 * (ratio - 1.0), (long long)limit);
    return 1;
  }
  return 0;
}

/* Range-only twins on one power map and Doppler cube at 192 channels, with
 * SNAP_EN alone and with ANG_EN and SNAP_EN */
static void ang_perf(unsigned a_log2, unsigned lat_min, unsigned lat_max, unsigned stall,
                     int check) {
  eu_grid_t       grid;
  eu_ang_target_t target[ANG_TARGETS];
  new_ring_sized(0, 4, EU_DESC_SIZE_LARGE);
  eu_desc_t d = ang_range_job(5, 192, 500, 48);
  ang_set(&d, a_log2, 4, 4, 0x7F, 0x1F);
  d.snap_en  = 1;
  layout_t l = layout_for(&d);
  ang_place(&d, &l);
  eu_grid_init(&grid, &d, 12);
  eu_grid_errors(&grid, &S.rng, 0.2, 0.4);
  eu_grid_table(S.init, &grid, d.tbl_base);
  unsigned count = ang_targets(&d, target, 40, 5000.0, 0);
  ang_range_inputs(&d, &grid, target, count, 200.0);

  eu_desc_t plain = d;
  plain.ang_en    = 0;
  plain.rec_base  = alloc((uint64_t)EU_REC_BYTES * (l.records + 1));
  plain.snap_base = alloc((uint64_t)plain.snap_stride * (l.records + 1));
  S.twin[0]       = add_job(0, &plain);
  S.twin[1]       = ang_add(0, &d);
  S.post          = post_ang_perf;
  S.step          = 1;
  set_knob("step", 1);
  set_knob("rd_lat_min", lat_min);
  set_knob("rd_lat_max", lat_max);
  set_knob("stall_pct", stall);
  set_knob("ang_perf_limit", check ? 10 : 0);
}

static void case_ang_perf(void) { ang_perf(6, 120, 200, 10, 1); }
static void case_ang_perf_fixed(void) { ang_perf(6, 120, 120, 0, 0); }
static void case_ang_perf_wide(void) { ang_perf(7, 120, 200, 10, 0); }

/* ===========================================================================
 * Write order and table reads at the port
 * =========================================================================== */

/* Snapshot i, then record i, then snapshot i + 1, beat by beat as issued, and
 * the table read exactly once */
static int ang_order(const job_t *j) {
  const eu_desc_t *d         = &j->desc;
  uint64_t         rb        = rec_bytes(d);
  uint64_t         tbl_end   = d->tbl_base + 8ull * d->chan;
  unsigned         per_snap  = (4 * d->chan + 15) / 16;
  unsigned         tbl_beats = 0, want_tbl = (unsigned)((tbl_end - d->tbl_base + 15) / 16);
  int64_t          last_rec  = -1;
  unsigned         snap_seen = 0;
  int              errors    = 0;
  for (unsigned b = 0; b < V.bursts && errors == 0; b++) {
    const port_burst_t *p = &V.burst[b];
    for (uint32_t beat = 0; beat < p->beats; beat++) {
      uint64_t a = p->addr + 16ull * beat, off;
      if (!p->write) {
        tbl_beats += a + 16 > d->tbl_base && a < tbl_end;
        continue;
      }
      if (a >= d->rec_base && (off = a - d->rec_base) < rb * d->rec_limit) {
        int64_t i = (int64_t)(off / rb);
        if (off % rb == 0) {
          if (i != last_rec + 1 || (d->snap_en && snap_seen != per_snap)) {
            printf("ERROR: %s descriptor %u: record %lld issued after record %lld with %u of %u "
                   "beats of its snapshot\n", S.name, j->slot, (long long)i, (long long)last_rec,
                   snap_seen, d->snap_en ? per_snap : 0);
            errors++;
          }
          last_rec  = i;
          snap_seen = 0;
        }
      } else if (d->snap_en && a >= d->snap_base &&
                 (off = a - d->snap_base) < (uint64_t)d->snap_stride * d->rec_limit &&
                 off % d->snap_stride < 16ull * per_snap) {
        int64_t i = (int64_t)(off / d->snap_stride);
        if (i != last_rec + 1) {
          printf("ERROR: %s descriptor %u: snapshot %lld issued after record %lld\n", S.name,
                 j->slot, (long long)i, (long long)last_rec);
          errors++;
        }
        snap_seen++;
      }
    }
  }
  if (tbl_beats != want_tbl) {
    printf("ERROR: %s descriptor %u: %u beats of the channel table read, expected %u\n", S.name,
           j->slot, tbl_beats, want_tbl);
    errors++;
  }
  return errors;
}

static int post_ang_order(void) {
  int      errors = 0;
  unsigned jobs   = 0;
  if (no_bus_run()) return 0;
  for (unsigned p = 0; p < S.phases; p++)
    for (unsigned n = 0; n < S.ring[p].count; n++) {
      const job_t *j = &S.job[p][n];
      if (!j->desc.ang_en || eu_desc_validate(&j->desc) != 0 || j->code != EU_CODE_OK) continue;
      errors += ang_order(j);
      jobs++;
    }
  printf("angle write order and table reads: %u jobs checked, %d errors\n", jobs, errors);
  return errors;
}
