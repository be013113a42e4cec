/* =============================================================================
 * eu_case_cm.c : clutter-map CFAR jobs across frames
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, whose case state it shares. */

#define CM_ALPHA       4.0
#define CM_WORD_BYTES  8u
#define CM_FRAMES      4
#define CM_SLICE_JOBS  5
#define CM_ONE         4294967296.0

/* Abort sweep over the range pass of a small clutter-map job */
#define CM_SWEEP_RING  1536
#define CM_SWEEP_CLEAN 40

/* ===========================================================================
 * Descriptors and maps
 * =========================================================================== */

static void cm_set(eu_desc_t *d, unsigned wlog2, unsigned comb, double alpha) {
  d->desc_size = EU_DESC_SIZE_LARGE;
  d->cm_en     = 1;
  d->cm_init   = 0;
  d->cm_wlog2  = wlog2;
  d->cm_comb   = comb;
  eu_scale(alpha, &d->cm_m, &d->cm_e);
}

static uint64_t cm_addr(uint64_t base, const eu_desc_t *d, unsigned k, unsigned r) {
  return (base + (uint64_t)k * d->cm_row_stride + (uint64_t)CM_WORD_BYTES * r) & EU_MEM_ADDR_MASK;
}

static uint64_t cm_word(const eu_mem_t *mem, uint64_t addr) {
  return eu_mem_rd32(mem, addr) | (uint64_t)eu_mem_rd32(mem, addr + 4) << 32;
}

static void cm_put(eu_mem_t *mem, uint64_t addr, uint64_t value) {
  eu_mem_wr32(mem, addr, (uint32_t)value);
  eu_mem_wr32(mem, addr + 4, (uint32_t)(value >> 32));
}

/* Map base for absolute range bins. With before set, row cross_row starts that
 * many bytes ahead of a 4-KB boundary, rounded to keep the base 16-aligned. */
static uint64_t cm_map_alloc(const eu_desc_t *d, unsigned cross_row, unsigned before) {
  uint64_t off  = (uint64_t)CM_WORD_BYTES * d->range_start;
  uint64_t span = (uint64_t)d->cm_row_stride * dsize(d) + 64;
  uint64_t base;
  if (before) {
    if ((off + before) & 15) before += 8;
    uint64_t lead = (uint64_t)cross_row * d->cm_row_stride + off + before;
    base          = round_up(S.next + lead + 4096, 4096) - lead;
    S.next        = base + off + span + 4096;
  } else {
    base = (alloc(span) - off) & ~15ull;
  }
  return base & EU_MEM_ADDR_MASK;
}

static void cm_place(eu_desc_t *d, unsigned pad, int in_place) {
  d->cm_row_stride = (uint32_t)(round_up((uint64_t)CM_WORD_BYTES * d->range_count, 16) + 16ull * pad);
  d->cm_in_base    = cm_map_alloc(d, 0, 0);
  d->cm_out_base   = in_place ? d->cm_in_base : cm_map_alloc(d, 0, 0);
}

/* Power map of a job as its range pass reads it, after the Doppler pass */
static eu_mem_t *cm_powers(const eu_desc_t *d) {
  eu_mem_t *tmp = eu_mem_new(EU_FILL_PATTERN);
  eu_mem_copy(tmp, S.init);
  if (d->pass & EU_PASS_DOPPLER) {
    uint64_t     addr = 0xFF00000000ull;
    uint32_t     w[EU_DESC_WORDS_LARGE];
    eu_desc_t    plain = *d;
    eu_job_res_t res;
    plain.desc_size = EU_DESC_SIZE_LARGE;
    plain.cm_en     = 0;
    plain.ang_en    = 0;
    plain.snap_en   = 0;
    eu_desc_encode(&plain, w);
    for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(tmp, addr + 4 * i, w[i]);
    eu_model_job_size(tmp, addr, EU_DESC_SIZE_LARGE, EU_PASS_DOPPLER, &res, NULL, NULL);
  }
  return tmp;
}

static uint32_t cm_power(const eu_mem_t *mem, const eu_desc_t *d, unsigned k, unsigned r) {
  return eu_mem_rd32(mem, d->pm_base + (uint64_t)k * d->pm_row_stride + 4ull * r) & 0x7FFFFFFFu;
}

/* In map around the threshold of every cell, with zero, small, large and
 * equal words among them and bit 63 set on a few */
static void cm_fill_in(const eu_desc_t *d, double alpha) {
  eu_mem_t *pw = cm_powers(d);
  for (unsigned k = 0; k < dsize(d); k++) {
    for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++) {
      uint32_t x = cm_power(pw, d, k, r);
      unsigned u = pick(100);
      uint64_t m;
      if (u < 4) m = 0;
      else if (u < 9) m = eu_rng_next(&S.rng) & 0x7FFFull;
      else if (u < 12) m = (eu_rng_next(&S.rng) >> 2) | 1ull << 61;
      else if (u < 20) m = (uint64_t)x << 32;
      else {
        double g = exp2(2.0 * eu_rng_uniform(&S.rng) - 1.0);
        m        = (uint64_t)((double)x * CM_ONE * g / alpha) ^ (eu_rng_next(&S.rng) & 0xFFFFull);
      }
      m &= EU_CM_MU_MASK;
      if (chance(5)) m |= 1ull << 63;
      cm_put(S.init, cm_addr(d->cm_in_base, d, k, r), m);
    }
  }
  eu_mem_free(pw);
}

/* Records and counts of a job as the model sees them, on a copy of the
 * inputs, without a record limit */
static eu_job_res_t cm_dry(const eu_desc_t *d, uint32_t (*rec)[4], unsigned max) {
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

/* The in map of a CM_INIT job, which must not be read */
static void cm_watch_in(const eu_desc_t *d) {
  S.watch[S.watches].lo = cm_addr(d->cm_in_base, d, 0, d->range_start) & ~15ull;
  S.watch[S.watches].hi = cm_addr(d->cm_in_base, d, dsize(d) - 1, d->range_start + d->range_count);
  S.watches++;
}

static void cm_require(int ok, const char *what) {
  if (!ok) {
    fprintf(stderr, "%s: %s\n", S.name, what);
    abort();
  }
}

/* Map traffic and clutter-map updates are not in add_job's estimate */
static unsigned cm_add(unsigned phase, const eu_desc_t *d) {
  unsigned n = d->ang_en ? ang_add(phase, d) : add_job(phase, d);
  if (eu_desc_validate(&S.job[phase][n].desc) == 0 && d->cm_en)
    S.work += (uint64_t)dsize(d) * (d->range_count + 400);
  return n;
}

static void cm_describe(unsigned n, const eu_desc_t *d, const char *what) {
  printf("%s job %u: %s, D %u, R %u from %u, CM_EN %u, CM_INIT %u, W %u, CM_COMB %u, "
         "alpha %u*2^(%u-26), in %010llx, out %010llx, stride %u, COMBINE %u, PEAK_EN %u, EDGE %u\n",
         S.name, n, what, dsize(d), d->range_count, d->range_start, d->cm_en, d->cm_init,
         d->cm_wlog2, d->cm_comb, d->cm_m, d->cm_e, (unsigned long long)d->cm_in_base,
         (unsigned long long)d->cm_out_base, d->cm_row_stride, d->combine, d->peak_en, d->edge);
}

static int cm_active(const eu_desc_t *d) {
  return desc_bytes(d) == EU_DESC_SIZE_LARGE && d->cm_en && (d->pass & EU_PASS_RANGE);
}

/* ===========================================================================
 * Frames
 * =========================================================================== */

/* Frame f of a moving scene: a clutter edge that stays, a target that
 * crosses a range cell per frame and drifts in Doppler, and a cell whose
 * clutter rises in frame rise and stays */
static void cm_scene(eu_scene_t *s, const eu_desc_t *d, unsigned f, double noise, unsigned rise) {
  unsigned    rs = d->range_start, rc = d->range_count, D = dsize(d);
  eu_frames_t frames;
  eu_frames_init(&frames, noise);
  eu_frames_edge(&frames, rs + rc / 2 + 3, 4.0);
  eu_scene_target(&frames.base, rs + rc / 4, (double)(D / 2), 4.0 * noise);
  eu_frames_mover(&frames, rs + 4, D / 4, 3.0, 1.0, 6.0 * noise);
  eu_frames_rise(&frames, rs + rc / 3, D / 8, rise, 8.0);
  eu_frames_scene(&frames, f, D, s);
}

/* Cube or power map of frame f for one job, into its own input buffers.
 * Targets of a power map are five times louder, as it holds power rather
 * than amplitude. */
static void cm_frame_inputs(const eu_desc_t *d, const layout_t *l, unsigned f, double noise,
                            unsigned rise) {
  eu_scene_t s;
  cm_scene(&s, d, f, noise, rise);
  if (d->pass & EU_PASS_DOPPLER) {
    fill_doppler_inputs(d, &s, EU_WIN_HANN, l->lo, l->hi);
  } else {
    for (unsigned t = 0; t < s.targets; t++) s.target[t].amp *= 5.0;
    eu_gen_power_map(S.init, &S.rng, d, l->lo, l->hi, &s, 0.2, 0, 0);
  }
}

/* An init frame, then detection frames on alternating maps */
static void cm_flow(const eu_desc_t *t, unsigned frames, int in_place, double noise,
                    unsigned rise, const char *what) {
  eu_desc_t d   = *t;
  layout_t  l   = layout_for(&d);
  uint64_t  map[2];
  place(&d, &l);
  cm_place(&d, 1, in_place);
  map[0] = d.cm_in_base;
  map[1] = d.cm_out_base;
  for (unsigned f = 0; f < frames; f++) {
    eu_desc_t e = d;
    if (f > 0) place(&e, &l);
    e.cm_init     = f == 0;
    e.cm_in_base  = map[f & 1];
    e.cm_out_base = map[(f + 1) & 1];
    cm_frame_inputs(&e, &l, f, noise, rise);
    cm_describe(cm_add(0, &e), &e, what);
  }
}

static void case_cm_frames(void) {
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);

  /* both passes from cubes */
  eu_desc_t d = job_default(6, 2, 201, 60);
  d.combine   = EU_COMBINE_OR;
  cm_set(&d, 2, 0, 3.0);
  cm_flow(&d, 5, 0, 1500.0, 3, "cube frames");

  /* range only from power maps, every CM_COMB value */
  for (unsigned comb = 0; comb < 3; comb++) {
    eu_desc_t r = job_default(7, 1, 610 + 3 * comb, 48 + comb);
    r.pass      = EU_PASS_RANGE;
    r.combine   = comb == 1 ? EU_COMBINE_AND : EU_COMBINE_OR;
    cm_set(&r, 1 + 3 * comb, comb, 2.5 + comb);
    cm_flow(&r, 3, 0, 30000.0, 1, "power-map frames");
  }
}

static void case_cm_inplace(void) {
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);

  eu_desc_t r = job_default(6, 1, 333, 57);
  r.pass      = EU_PASS_RANGE;
  r.combine   = EU_COMBINE_OR;
  cm_set(&r, 3, 1, CM_ALPHA);
  cm_flow(&r, 5, 1, 30000.0, 2, "in place");

  eu_desc_t d = job_default(5, 3, 64, 40);
  cm_set(&d, 1, 2, 2.0);
  cm_flow(&d, 3, 1, 1500.0, 1, "in place, both passes");

  /* an in-place map read from memory rather than written by an init frame */
  eu_desc_t m = job_default(5, 1, 777, 33);
  m.pass      = EU_PASS_RANGE;
  cm_set(&m, 8, 0, CM_ALPHA);
  layout_t l = layout_for(&m);
  place(&m, &l);
  cm_place(&m, 0, 1);
  cm_frame_inputs(&m, &l, 0, 30000.0, 0);
  cm_fill_in(&m, CM_ALPHA);
  cm_describe(cm_add(0, &m), &m, "in place from memory");
}

/* ===========================================================================
 * Combination, edges, peaks and angles
 * =========================================================================== */

/* A range-only job with Doppler flags and an in map around the threshold */
static eu_desc_t cm_range_job(unsigned log2d, unsigned rs, unsigned rc, unsigned pad) {
  eu_scene_t s;
  eu_desc_t  d = job_default(log2d, 1, rs, rc);
  d.pass       = EU_PASS_RANGE;
  cm_set(&d, 3, 0, CM_ALPHA);
  layout_t l = layout_for(&d);
  place(&d, &l);
  cm_place(&d, pad, 0);
  eu_scene_init(&s, 20000);
  eu_scene_random(&s, &S.rng, l.lo, l.hi, dsize(&d), 6 + rc / 8, 100000, 500000);
  s.edge_bin  = rs + rc / 2;
  s.edge_gain = 3.0;
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.3, 0, 0);
  return d;
}

static void case_cm_comb(void) {
  static const unsigned combine[3] = {EU_COMBINE_AND, EU_COMBINE_OR, EU_COMBINE_RANGE};
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);
  for (unsigned init = 0; init < 2; init++) {
    for (unsigned comb = 0; comb < 3; comb++) {
      eu_desc_t d = cm_range_job(5, 100 + 90 * (3 * init + comb), 40 + comb, comb);
      d.combine   = combine[comb];
      d.peak_en   = comb != 1;
      d.cm_comb   = comb;
      d.cm_init   = init;
      d.cm_wlog2  = 1 + 3 * comb + init;
      cm_fill_in(&d, CM_ALPHA);
      if (init) cm_watch_in(&d);
      cm_describe(cm_add(0, &d), &d, init ? "CM_INIT" : "detection");
    }
  }

  /* both passes with the clutter-map test alone */
  eu_desc_t d = job_default(5, 2, 700, 32);
  d.combine   = EU_COMBINE_OR;
  cm_set(&d, 2, 2, CM_ALPHA);
  layout_t l  = layout_for(&d);
  place(&d, &l);
  cm_place(&d, 2, 0);
  cm_frame_inputs(&d, &l, 2, 1500.0, 1);
  cm_fill_in(&d, CM_ALPHA);
  cm_describe(cm_add(0, &d), &d, "both passes");
}

/* Both edge policies at odd and even starts and counts. Rows start and end
 * on half beats, packed maps share a beat between rows, and a row of each
 * map crosses a 4-KB boundary. */
static void case_cm_edges(void) {
  static const unsigned start[4] = {100, 101, 100, 101}, count[4] = {40, 40, 41, 41};
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);
  for (unsigned edge = 0; edge < 2; edge++) {
    for (unsigned v = 0; v < 4; v++) {
      eu_scene_t s;
      eu_desc_t  d = job_default(5, 1, start[v] + 200 * v, count[v]);
      unsigned   lo = d.range_start, hi = lo + d.range_count;
      d.pass       = EU_PASS_RANGE;
      d.edge       = edge;
      d.combine    = v & 1 ? EU_COMBINE_RANGE : EU_COMBINE_OR;
      cm_set(&d, 2 + v, v % 3, CM_ALPHA);
      layout_t l = layout_for(&d);
      place(&d, &l);
      d.cm_row_stride = (uint32_t)(round_up(8ull * d.range_count, 16) + (v == 2 ? 16 : 0));
      d.cm_in_base    = cm_map_alloc(&d, 3 + v, 8 * (2 + v));
      d.cm_out_base   = cm_map_alloc(&d, 20 - v, 8 * (d.range_count - 2 - v));
      eu_scene_init(&s, 20000);
      eu_scene_target(&s, lo, 3, 400000);
      eu_scene_target(&s, lo + 1, 9, 300000);
      eu_scene_target(&s, hi - 1, 5, 400000);
      eu_scene_target(&s, hi - 2, 14, 300000);
      s.edge_bin  = lo + 25;
      s.edge_gain = 4.0;
      eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.2, 0, 0);
      cm_fill_in(&d, CM_ALPHA);
      cm_describe(cm_add(0, &d), &d, edge ? "one-sided edges" : "mirrored edges");
    }
  }
}

static void case_cm_d32_peak(void) {
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);
  for (unsigned peak = 0; peak < 2; peak++) {
    eu_desc_t d = job_default(5, 2, 50 + 300 * peak, 30);
    d.peak_en   = peak;
    d.combine   = EU_COMBINE_OR;
    cm_set(&d, 2, peak, 2.0);
    cm_flow(&d, 3, 0, 1500.0, 1, peak ? "D 32 with peaks" : "D 32 without peaks");

    eu_desc_t r = cm_range_job(5, 600 + 150 * peak, 35, 1);
    r.peak_en   = peak;
    r.cm_comb   = 1;
    cm_fill_in(&r, CM_ALPHA);
    cm_describe(cm_add(0, &r), &r, "range only at D 32");
  }
}

/* Every lent bank in use: the channel table and angles, snapshots and the
 * map queue in one range pass */
static void case_cm_ang(void) {
  eu_grid_t grid;
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);

  eu_desc_t d = grid_job(64, 4, 4, 2, 300, 10, 4, 1, &grid);
  d.snap_en   = 1;
  d.combine   = EU_COMBINE_OR;
  cm_set(&d, 3, 1, CM_ALPHA);
  cm_place(&d, 1, 0);
  cm_fill_in(&d, CM_ALPHA);
  cm_describe(cm_add(0, &d), &d, "angles and snapshots");

  eu_desc_t b = ang_both_job(8, 501, 3, 1, 0, 2, &grid);
  b.snap_en   = 1;
  cm_set(&b, 2, 0, 2.0);
  cm_place(&b, 0, 0);
  cm_fill_in(&b, 2.0);
  cm_describe(cm_add(0, &b), &b, "both passes with angles");

  eu_desc_t w = grid_job(192, 6, 4, 4, 701, 6, 12, 0, &grid);
  w.snap_en   = 1;
  cm_set(&w, 5, 2, 1.5);
  w.cm_init   = 1;
  cm_place(&w, 0, 1);
  cm_describe(cm_add(0, &w), &w, "CM_INIT with angles");
}

/* ===========================================================================
 * Switching, overflow and errors
 * =========================================================================== */

static void case_cm_switch(void) {
  eu_grid_t grid;
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);
  for (unsigned n = 0; n < 3; n++) {
    eu_desc_t plain = job_default(5, 2, 400, 36);
    plain.combine   = EU_COMBINE_OR;
    layout_t l      = layout_for(&plain);
    place(&plain, &l);
    cm_frame_inputs(&plain, &l, n, 1500.0, 1);
    add_job(0, &plain);

    eu_desc_t d = plain;
    place(&d, &l);
    cm_set(&d, 1 + n, n, 2.0);
    d.cm_init = n == 1;
    cm_place(&d, n, 0);
    cm_frame_inputs(&d, &l, n + 1, 1500.0, 1);
    if (!d.cm_init) cm_fill_in(&d, 2.0);
    cm_describe(cm_add(0, &d), &d, "after a job without CM_EN");
  }

  /* range only, then angles without and with the map */
  eu_desc_t r = cm_range_job(6, 150, 44, 0);
  eu_desc_t p = r;
  p.cm_en     = 0;
  p.rec_base  = alloc(16 * 1025);
  add_job(0, &p);
  cm_fill_in(&r, CM_ALPHA);
  cm_add(0, &r);
  p.rec_base = alloc(16 * 1025);
  add_job(0, &p);

  eu_desc_t a = grid_job(16, 3, 2, 1, 820, 6, 2, 1, &grid);
  ang_add(0, &a);
  eu_desc_t c = a;
  c.rec_base  = alloc((uint64_t)EU_REC_BYTES_ANG * 1025);
  cm_set(&c, 4, 1, CM_ALPHA);
  cm_place(&c, 0, 0);
  cm_fill_in(&c, CM_ALPHA);
  cm_add(0, &c);
  eu_desc_t e = a;
  e.rec_base  = alloc((uint64_t)EU_REC_BYTES_ANG * 1025);
  ang_add(0, &e);
}

/* The limit between two records of one Doppler row, a limit of 0 and the
 * exact count */
static void case_cm_overflow(void) {
  static uint32_t rec[2048][4];
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);
  eu_desc_t d = cm_range_job(6, 400, 48, 1);
  d.peak_en   = 0;
  d.combine   = EU_COMBINE_DOPPLER;
  cm_fill_in(&d, CM_ALPHA);
  unsigned found = cm_dry(&d, rec, 2048).records;
  unsigned limit = 0;
  for (unsigned i = found / 3; i + 1 < found && i < 2048 && !limit; i++)
    if (EU_REC_DOPPLER(rec[i][0]) == EU_REC_DOPPLER(rec[i - 1][0]) &&
        EU_REC_DOPPLER(rec[i][0]) == EU_REC_DOPPLER(rec[i + 1][0]))
      limit = i;
  cm_require(limit != 0, "no Doppler row with three records");
  printf("%s: %u records, limit %u in row %u\n", S.name, found, limit, EU_REC_DOPPLER(rec[limit][0]));
  d.rec_limit = limit;
  cm_add(0, &d);

  eu_desc_t none = d;
  none.rec_limit = 0;
  none.rec_base  = alloc(64);
  none.cm_out_base = cm_map_alloc(&none, 0, 0);
  cm_add(0, &none);

  eu_desc_t exact = d;
  exact.rec_limit   = found;
  exact.rec_base    = alloc(16ull * (found + 1));
  exact.cm_out_base = cm_map_alloc(&exact, 0, 0);
  cm_add(0, &exact);
}

/* Map read and write errors in mid-row with record writes outstanding, in
 * place too, each followed by a job that must run normally */
static void case_cm_errors(void) {
  static uint32_t rec[1024][4];
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);
  for (unsigned v = 0; v < 4; v++) {
    eu_desc_t d = cm_range_job(6, 120 + 200 * v, 50 + (v & 1), v);
    d.peak_en   = 0;
    d.combine   = EU_COMBINE_DOPPLER;
    d.snap_en   = v == 1;
    if (v >= 2) d.cm_out_base = d.cm_in_base;
    if (d.snap_en) fill_dc(&d);
    cm_fill_in(&d, CM_ALPHA);
    unsigned found = cm_dry(&d, rec, 1024).records;
    unsigned k     = EU_REC_DOPPLER(rec[found / 2][0]);
    unsigned r     = d.range_start + d.range_count / 2 + 1;
    cm_require(found >= 20, "fewer than 20 records before the map error");
    cm_describe(cm_add(0, &d), &d, v & 1 ? "map write error" : "map read error");
    add_inject(cm_addr(v & 1 ? d.cm_out_base : d.cm_in_base, &d, k, r), v & 1, 2 + (v >> 1));

    eu_desc_t next = cm_range_job(6, 150 + 200 * v, 40, 0);
    cm_fill_in(&next, CM_ALPHA);
    cm_add(0, &next);
  }
  set_knob("wr_lat_min", 100);
  set_knob("wr_lat_max", 300);
}

/* ===========================================================================
 * Slices across frames
 * =========================================================================== */

/* One instance over the frame and four overlapping slices, over an init
 * frame and two detection frames. The slices share one pair of maps and
 * write identical words to the cells they share. */
static struct {
  unsigned frames;
  unsigned job[CM_FRAMES][CM_SLICE_JOBS];
  uint64_t single_map;
  uint64_t slice_map;
} CS;

typedef struct {
  uint32_t w[4];
} cm_rec_t;

static int cm_rec_order(const void *a, const void *b) {
  const cm_rec_t *x = a, *y = b;
  uint32_t        kx = EU_REC_DOPPLER(x->w[0]), ky = EU_REC_DOPPLER(y->w[0]);
  uint32_t        rx = EU_REC_RANGE(x->w[0]), ry = EU_REC_RANGE(y->w[0]);
  if (kx != ky) return kx < ky ? -1 : 1;
  return rx < ry ? -1 : rx > ry;
}

static unsigned cm_records(const job_t *j, cm_rec_t *out, unsigned max) {
  uint32_t count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
  if (count > max) count = max;
  for (unsigned i = 0; i < count; i++)
    for (unsigned w = 0; w < 4; w++)
      out[i].w[w] = eu_mem_rd32(S.dut, j->desc.rec_base + 16ull * i + 4 * w);
  return count;
}

static int post_cm_slices(void) {
  enum { MAXR = 4096 };
  int       errors = 0;
  cm_rec_t *a = malloc(MAXR * sizeof(cm_rec_t)), *b = malloc(MAXR * sizeof(cm_rec_t));
  for (unsigned f = 0; f < CS.frames; f++) {
    unsigned na = cm_records(&S.job[0][CS.job[f][0]], a, MAXR), nb = 0;
    for (unsigned i = 1; i < CM_SLICE_JOBS; i++)
      nb += cm_records(&S.job[0][CS.job[f][i]], b + nb, MAXR - nb);
    qsort(a, na, sizeof(cm_rec_t), cm_rec_order);
    qsort(b, nb, sizeof(cm_rec_t), cm_rec_order);
    int bad = na != nb;
    for (unsigned i = 0; !bad && i < na; i++) bad = memcmp(&a[i], &b[i], sizeof(cm_rec_t)) != 0;
    printf("slice invariant, frame %u: %u records from four slices against %u of one instance: %s\n",
           f, nb, na, bad ? "DIFFER" : "equal");
    errors += bad;
  }

  /* the last frame's out maps, cell by cell */
  const eu_desc_t *one = &S.job[0][CS.job[CS.frames - 1][0]].desc;
  unsigned         differ = 0;
  for (unsigned k = 0; k < dsize(one); k++)
    for (unsigned r = one->range_start; r < one->range_start + one->range_count; r++) {
      uint64_t x = cm_word(S.dut, cm_addr(CS.single_map, one, k, r));
      uint64_t y = cm_word(S.dut, cm_addr(CS.slice_map, one, k, r));
      if (x != y && differ++ < 4)
        printf("ERROR: out map k=%u r=%u: %016llx from one instance, %016llx from the slices\n", k,
               r, (unsigned long long)x, (unsigned long long)y);
    }
  printf("slice invariant, out maps: %u of %u cells differ\n", differ,
         dsize(one) * one->range_count);
  free(a);
  free(b);
  return errors + (differ != 0);
}

static void case_cm_slices(void) {
  const unsigned frame = 160, slice = 40, first = 300;
  uint64_t       single[2], sliced[2];
  new_ring_sized(0, 32, EU_DESC_SIZE_LARGE);
  eu_desc_t full = job_default(5, 1, first, frame);
  full.pass      = EU_PASS_RANGE;
  full.combine   = EU_COMBINE_OR;
  set_cfar(&full.rcfar, EU_MODE_CA, 8, 2, 0, 1, ca_scale(8, 1e-2));
  cm_set(&full, 2, 0, 3.0);
  layout_t l = layout_for(&full);
  place(&full, &l);
  cm_place(&full, 0, 0);
  single[0] = full.cm_in_base;
  single[1] = full.cm_out_base;
  cm_place(&full, 0, 0);
  sliced[0] = full.cm_in_base;
  sliced[1] = full.cm_out_base;
  unsigned over = full.rcfar.p + full.rcfar.g + 1;

  CS.frames = 3;
  for (unsigned f = 0; f < CS.frames; f++) {
    eu_desc_t d = full;
    place(&d, &l);
    d.cm_init = f == 0;
    cm_frame_inputs(&d, &l, f, 30000.0, 1);
    for (unsigned i = 0; i < CM_SLICE_JOBS; i++) {
      eu_desc_t e  = d;
      uint64_t *map = i ? sliced : single;
      if (i > 0) {
        unsigned a = first + (i - 1) * slice, b = a + slice;
        unsigned lo = a >= first + over ? a - over : first;
        unsigned hi = b + over <= first + frame ? b + over : first + frame;
        e.range_start = lo;
        e.range_count = hi - lo;
        e.rep_start   = a;
        e.rep_count   = slice;
        e.rec_base    = alloc(16 * 1025);
      }
      e.cm_in_base  = map[f & 1];
      e.cm_out_base = map[(f + 1) & 1];
      CS.job[f][i]  = cm_add(0, &e);
      cm_describe(CS.job[f][i], &e, i ? "slice" : "one instance");
    }
  }
  CS.single_map = single[CS.frames & 1];
  CS.slice_map  = sliced[CS.frames & 1];
  S.post        = post_cm_slices;
}

/* ===========================================================================
 * Validation, reset and abort sweep
 * =========================================================================== */

/* Rules 18 to 22 at and one past each limit, against buffers that are
 * watched for any access */
static void case_cm_validation(void) {
  eu_scene_t s;
  new_ring(0, 8);
  eu_desc_t base = job_default(5, 1, 200, 26);
  base.pass      = EU_PASS_RANGE;
  set_cfar(&base.rcfar, EU_MODE_CA, 4, 1, 0, 1, ca_scale(4, 1e-2));

  uint64_t  lo = round_up(S.next, 4096);
  S.next       = lo;
  layout_t  lp = layout_for(&base);
  eu_desc_t poison = base;
  place(&poison, &lp);
  cm_set(&poison, 3, 0, CM_ALPHA);
  cm_place(&poison, 0, 0);
  S.watch[S.watches].lo = lo;
  S.watch[S.watches].hi = S.next;
  S.watches++;

  /* CM_EN in a ring of 128-byte descriptors, CM_INIT alone is ignored */
  eu_desc_t bad = poison;
  bad.desc_size = EU_DESC_SIZE_SMALL;
  cm_require(eu_desc_validate(&bad) == 18, "CM_EN in a 128-byte ring does not fail rule 18");
  add_job(0, &bad);
  eu_desc_t ok = base;
  layout_t  l  = layout_for(&ok);
  place(&ok, &l);
  ok.cm_init = 1;
  eu_scene_init(&s, 20000);
  eu_gen_power_map(S.init, &S.rng, &ok, l.lo, l.hi, &s, 0.3, 0, 0);
  add_job(0, &ok);

  new_ring_sized(1, 32, EU_DESC_SIZE_LARGE);
  const struct {
    unsigned rule;
    int      kind;
  } rules[] = {{19, 0}, {19, 1}, {20, 2}, {20, 3}, {20, 4}, {20, 5}, {21, 6},
               {21, 7}, {21, 8}, {22, 9}, {15, 10}, {19, 11}, {21, 12}};
  for (unsigned i = 0; i < sizeof(rules) / sizeof(rules[0]); i++) {
    eu_desc_t v = poison;
    switch (rules[i].kind) {
      case 0: v.pass = EU_PASS_DOPPLER; break;
      case 1: v.pass = EU_PASS_DOPPLER; v.cm_wlog2 = 0; v.cm_in_base += 8; break;
      case 2: v.cm_wlog2 = 0; break;
      case 3: v.cm_wlog2 = 9; break;
      case 4: v.cm_wlog2 = 15; v.cm_comb = 3; break;
      case 5: v.cm_comb = 3; break;
      case 6: v.cm_in_base += 8; break;
      case 7: v.cm_out_base += 8; break;
      case 8: v.cm_row_stride += 8; break;
      case 9: v.cm_row_stride = 8 * v.range_count - 16; break;
      case 10: ang_set(&v, 3, 1, 0, 0x7F, 0x1F); v.pass = EU_PASS_DOPPLER; v.cm_comb = 3; break;
      case 11: v.pass = EU_PASS_DOPPLER; v.cm_init = 1; break;
      default: v.cm_row_stride = 8 * v.range_count - 8; break;
    }
    v.desc_size = EU_DESC_SIZE_LARGE;
    if (eu_desc_validate(&v) != rules[i].rule) {
      fprintf(stderr, "cm_validation: variant %d gives rule %u, not %u\n", rules[i].kind,
              eu_desc_validate(&v), rules[i].rule);
      abort();
    }
    add_job(1, &v);
  }

  /* valid at each limit, each with its own buffers */
  for (int kind = 0; kind < 8; kind++) {
    eu_desc_t d = base;
    d.range_count = d.rep_count = 26 + 2 * (kind & 1);
    cm_set(&d, 3, 0, CM_ALPHA);
    switch (kind) {
      case 0: d.pass = EU_PASS_BOTH; break;
      case 1: d.cm_wlog2 = 1; break;
      case 2: d.cm_wlog2 = 8; break;
      case 3: d.cm_comb = 2; break;
      case 4: d.cm_init = 1; d.cm_comb = 2; break;
      case 5: d.cm_en = 0; d.cm_wlog2 = 0; d.cm_comb = 3; break;
      case 6: d.cm_en = 0; d.cm_init = 1; break;
      default: d.cm_comb = 1; break;
    }
    layout_t lv = layout_for(&d);
    place(&d, &lv);
    cm_place(&d, 0, 0);
    if (kind == 5) {
      d.cm_in_base += 8;
      d.cm_row_stride = 8;
    }
    d.desc_size = EU_DESC_SIZE_LARGE;
    if (eu_desc_validate(&d) != 0) {
      fprintf(stderr, "cm_validation: limit %d rejected by rule %u\n", kind, eu_desc_validate(&d));
      abort();
    }
    eu_scene_init(&s, 1500);
    if (d.pass & EU_PASS_DOPPLER) {
      standard_scene(&s, &d, 1500, 3);
      fill_doppler_inputs(&d, &s, EU_WIN_HANN, lv.lo, lv.hi);
    } else {
      eu_scene_init(&s, 20000);
      eu_scene_random(&s, &S.rng, lv.lo, lv.hi, 32, 4, 100000, 400000);
      eu_gen_power_map(S.init, &S.rng, &d, lv.lo, lv.hi, &s, 0.3, 0, 0);
    }
    if (d.cm_en && !d.cm_init) cm_fill_in(&d, CM_ALPHA);
    cm_describe(cm_add(1, &d), &d, "valid at a limit");
  }

  /* CM_ROW_STRIDE exactly 8·R at R = 26 */
  eu_desc_t e = base;
  cm_set(&e, 3, 0, CM_ALPHA);
  layout_t le = layout_for(&e);
  place(&e, &le);
  cm_place(&e, 0, 0);
  e.desc_size = EU_DESC_SIZE_LARGE;
  cm_require(e.cm_row_stride == 8 * e.range_count && eu_desc_validate(&e) == 0,
             "CM_ROW_STRIDE of 8 R is not valid");
  eu_scene_init(&s, 20000);
  eu_gen_power_map(S.init, &S.rng, &e, le.lo, le.hi, &s, 0.3, 0, 0);
  cm_fill_in(&e, CM_ALPHA);
  cm_add(1, &e);
}

/* Reset with map reads and writes in flight in an in-place job, then an
 * init job on the same cells and a detection job that reads its map */
static void case_cm_reset(void) {
  new_ring_sized(0, 4, EU_DESC_SIZE_LARGE);
  eu_desc_t d = cm_range_job(7, 250, 100, 1);
  d.cm_out_base = d.cm_in_base;
  d.combine     = EU_COMBINE_OR;
  cm_fill_in(&d, CM_ALPHA);
  cm_add(0, &d);

  /* The jobs after the reset take a ring of their own, because their
   * descriptors would otherwise replace the one that runs before it. */
  new_ring_sized(1, 4, EU_DESC_SIZE_LARGE);
  eu_desc_t init = d;
  init.cm_init   = 1;
  init.rec_base  = alloc(16 * 1025);
  cm_add(1, &init);
  eu_desc_t next = d;
  next.cm_out_base = cm_map_alloc(&next, 0, 0);
  next.rec_base    = alloc(16 * 1025);
  cm_add(1, &next);
  set_knob("reset_cm_writes", 20 + eu_rng_below(&S.rng, 20));
}

/* A job moved to fresh pages at the same page offsets, with its power map
 * and in map copied */
static eu_desc_t cm_copy(const eu_desc_t *t) {
  eu_desc_t d   = *t;
  uint64_t  pm  = 4ull * t->range_start & ~15ull;
  uint64_t  cm  = (uint64_t)CM_WORD_BYTES * t->range_start & ~15ull;
  uint64_t  pms = (uint64_t)t->pm_row_stride * dsize(t) + 32;
  uint64_t  cms = (uint64_t)t->cm_row_stride * dsize(t) + 32;
  d.pm_base     = (move_area((t->pm_base + pm) & EU_MEM_ADDR_MASK, pms, 1) - pm) & EU_MEM_ADDR_MASK;
  d.cm_in_base  = (move_area((t->cm_in_base + cm) & EU_MEM_ADDR_MASK, cms, 1) - cm) & EU_MEM_ADDR_MASK;
  d.cm_out_base = (move_area((t->cm_out_base + cm) & EU_MEM_ADDR_MASK, cms, 0) - cm) & EU_MEM_ADDR_MASK;
  d.rec_base    = move_area(t->rec_base, (uint64_t)rec_bytes(t) * (t->rec_limit + 1), 0);
  return d;
}

/* An abort in every cycle from before the first power-map row read to past
 * the completion write of a short range-only job, with a clean copy of the
 * job now and then */
static void case_cm_abort_sweep(void) {
  static uint32_t rec[64][4];
  memset(&W, 0, sizeof(W));
  new_ring_sized(0, CM_SWEEP_RING, EU_DESC_SIZE_LARGE);
  eu_desc_t t = cm_range_job(5, 301, 6, 0);
  t.peak_en   = 0;
  t.combine   = EU_COMBINE_DOPPLER;
  t.rec_limit = 64;
  set_cfar(&t.rcfar, EU_MODE_CA, 2, 0, 0, 1, 2.0);
  cm_fill_in(&t, CM_ALPHA);
  W.records = cm_dry(&t, rec, 64).records;
  cm_require(W.records >= 2 && W.records < 64, "sweep job needs 2 to 63 records");
  add_step(&t, SWEEP_CLEAN, 0);
  eu_desc_t d = cm_copy(&t);
  add_step(&d, SWEEP_CLEAN, 1);
  for (unsigned i = 0; i < SWEEP_CM_STEPS; i++) {
    d = cm_copy(&t);
    add_step(&d, SWEEP_CM, i);
    if (i % CM_SWEEP_CLEAN == CM_SWEEP_CLEAN - 1) {
      d = cm_copy(&t);
      add_step(&d, SWEEP_CLEAN, 0);
    }
  }
  d = cm_copy(&t);
  add_step(&d, SWEEP_CLEAN, 0);
  S.post = post_sweep;
  sweep_knobs();
}

/* ===========================================================================
 * Budgets
 * =========================================================================== */

/* Cycles of the range pass with CM_EN against the same job without */
#define CM_PERF_LIMIT_PCT 10

static int post_cm_perf(void) {
  const job_t *plain = &S.job[0][S.twin[0]], *cm = &S.job[0][S.twin[1]];
  if (!S.perf_seen) {
    printf("NOTE: no bus run, the cycles of the range pass are not measured\n");
    return 0;
  }
  if (!plain->perf_valid || !cm->perf_valid || plain->perf_job == 0) {
    printf("ERROR: no PERF_JOB reading for the clutter-map twins\n");
    return 1;
  }
  double ratio = (double)cm->perf_job / plain->perf_job;
  printf("CM PERF: R %u, D %u, OS P %u G %u, read latency %lld to %lld, stalls %lld%%: "
         "%u cycles without CM_EN, %u with, ratio %.3f (%+.1f%%), limit +%d%%\n",
         cm->desc.range_count, dsize(&cm->desc), cm->desc.rcfar.p, cm->desc.rcfar.g,
         (long long)eu_case_knob("rd_lat_min"), (long long)eu_case_knob("rd_lat_max"),
         (long long)eu_case_knob("stall_pct"), plain->perf_job, cm->perf_job, ratio,
         100.0 * (ratio - 1.0), CM_PERF_LIMIT_PCT);
  if (ratio > 1.0 + CM_PERF_LIMIT_PCT / 100.0) {
    printf("ERROR: the range pass with CM_EN takes %.1f%% more cycles, limit %d%%\n",
           100.0 * (ratio - 1.0), CM_PERF_LIMIT_PCT);
    return 1;
  }
  return 0;
}

static void case_cm_perf(void) {
  eu_scene_t s;
  new_ring_sized(0, 4, EU_DESC_SIZE_LARGE);
  eu_desc_t d = job_default(8, 1, 237, 294);
  d.pass      = EU_PASS_RANGE;
  set_cfar(&d.rcfar, EU_MODE_OS, 16, 2, 0, 24, os_scale(16, 24, 1e-3));
  layout_t l = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 20000);
  eu_scene_random(&s, &S.rng, l.lo, l.hi, 256, 40, 100000, 500000);
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.3, 0, 0);
  d.desc_size = EU_DESC_SIZE_LARGE;
  S.twin[0]   = add_job(0, &d);

  eu_desc_t c = d;
  c.rec_base  = alloc(16 * 1025);
  cm_set(&c, 3, 0, CM_ALPHA);
  cm_place(&c, 0, 0);
  cm_fill_in(&c, CM_ALPHA);
  S.twin[1] = cm_add(0, &c);
  S.post    = post_cm_perf;
  S.step    = 1;
  set_knob("step", 1);
  set_knob("rd_lat_min", 120);
  set_knob("rd_lat_max", 200);
  set_knob("stall_pct", 10);
}

/* Exponential cells against the model's steady-state map of the same mean,
 * with the clutter-map test alone and the model's Monte Carlo scale */
#define CM_FALSE_ALARM_MIN 60
#define CM_FALSE_ALARM_MAX 140

static struct timespec cm_fa_start;

static int post_cm_false_alarm(void) {
  struct timespec now;
  uint64_t        cells = 0, dut_total = 0, model_total = 0;
  int             errors = 0;
  clock_gettime(CLOCK_MONOTONIC, &now);
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    const job_t *j     = &S.job[0][n];
    uint32_t     count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    cells += (uint64_t)dsize(&j->desc) * j->desc.range_count;
    dut_total += count;
    model_total += j->model_records;
    printf("clutter-map false alarms, frame %u: %u in %u cells (model %u)\n", n, count,
           dsize(&j->desc) * j->desc.range_count, j->model_records);
    if (count != j->model_records) errors++;
  }
  int in_range = dut_total >= CM_FALSE_ALARM_MIN && dut_total <= CM_FALSE_ALARM_MAX;
  printf("%s: %llu false alarms in %llu cells (model %llu), required %d to %d, W %u, alpha "
         "%u*2^(%u-26), %.1f s from the case build to the check\n",
         in_range && !errors ? "CM FALSE ALARMS" : "ERROR: CM FALSE ALARMS",
         (unsigned long long)dut_total, (unsigned long long)cells,
         (unsigned long long)model_total, CM_FALSE_ALARM_MIN, CM_FALSE_ALARM_MAX,
         EU_CM_FALSE_ALARM_W, EU_CM_FALSE_ALARM_M, EU_CM_FALSE_ALARM_E,
         (double)(now.tv_sec - cm_fa_start.tv_sec) + 1e-9 * (now.tv_nsec - cm_fa_start.tv_nsec));
  return errors + !in_range;
}

static void case_cm_false_alarm(void) {
  eu_scene_t s;
  uint64_t   map[2];
  clock_gettime(CLOCK_MONOTONIC, &cm_fa_start);
  new_ring_sized(0, 4, EU_DESC_SIZE_LARGE);
  eu_desc_t d = job_default(9, 1, 23, 977);
  d.pass      = EU_PASS_RANGE;
  d.peak_en   = 0;
  d.combine   = EU_COMBINE_RANGE;
  d.rec_limit = 4096;
  cm_set(&d, EU_CM_FALSE_ALARM_W, 2, 1.0);
  d.cm_m     = EU_CM_FALSE_ALARM_M;
  d.cm_e     = EU_CM_FALSE_ALARM_E;
  layout_t l = layout_for(&d);
  place(&d, &l);
  cm_place(&d, 0, 0);
  map[0] = d.cm_in_base;
  map[1] = d.cm_out_base;
  eu_mc_cm_map(S.init, &S.rng, &d, d.cm_in_base, EU_MC_NOISE_MEAN);
  eu_scene_init(&s, EU_MC_NOISE_MEAN);
  for (unsigned f = 0; f < 2; f++) {
    eu_desc_t e = d;
    if (f > 0) place(&e, &l);
    e.cm_in_base  = map[f & 1];
    e.cm_out_base = map[(f + 1) & 1];
    eu_gen_power_map(S.init, &S.rng, &e, l.lo, l.hi, &s, 0.0, 0, 0);
    cm_add(0, &e);
  }
  S.post = post_cm_false_alarm;
}

/* ===========================================================================
 * Random draws
 * =========================================================================== */

/* Clutter-map fields of a random angle-ring job: most with CM_EN, some
 * in place or with CM_INIT, a few breaking one rule, and now and then a map
 * read or write error */
static void cm_random_draw(eu_desc_t *d) {
  if (!chance(75)) return;
  S.work += (uint64_t)dsize(d) * (d->range_count + 400);
  double alpha = 1.0 + 15.0 * eu_rng_uniform(&S.rng);
  cm_set(d, pick_in(1, 8), pick(3), alpha);
  d->cm_init   = chance(20);
  int in_place = chance(25);
  cm_place(d, chance(50) ? 0 : pick_in(1, 40), in_place);
  if (chance(30)) {
    d->cm_row_stride = (uint32_t)(round_up(8ull * d->range_count, 16) + 16ull * pick(300));
    d->cm_in_base    = cm_map_alloc(d, pick(dsize(d)), 8 * pick_in(1, d->range_count));
    d->cm_out_base   = in_place ? d->cm_in_base
                                : cm_map_alloc(d, pick(dsize(d)), 8 * pick_in(1, d->range_count));
  }
  if (!d->cm_init) cm_fill_in(d, alpha);
  if (chance(8)) {
    switch (pick(4)) {
      case 0: d->cm_wlog2 = chance(50) ? 0 : pick_in(9, 15); break;
      case 1: d->cm_comb = 3; break;
      case 2: d->cm_out_base += 8; break;
      default: d->cm_row_stride = 8 * d->range_count - 16; break;
    }
  }
}

static void cm_random_inject(const eu_desc_t *d, unsigned injects_before) {
  if (!cm_active(d) || eu_desc_validate(d) != 0 || S.injects != injects_before || !chance(15))
    return;
  int      write = d->cm_init || chance(50);
  unsigned k     = pick(dsize(d)), r = d->range_start + pick(d->range_count);
  add_inject(cm_addr(write ? d->cm_out_base : d->cm_in_base, d, k, r), write, 2 + pick(2));
  printf("ang_random: map %s error at k=%u r=%u\n", write ? "write" : "read", k, r);
}

static void case_cm_random(void) {
  ang_random_cm = 1;
  case_ang_random();
  ang_random_cm = 0;
}
