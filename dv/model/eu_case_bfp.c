/* =============================================================================
 * eu_case_bfp.c : block-floating-point Doppler cube at the top level
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, after the cases it borrows from. */

#define BFP_EXPO_CODES  16
#define BFP_EXPO_MAX    9
#define BFP_MIN_PARITY  2
#define BFP_PAGE        4096u
#define BFP_CLIP_QUIET  1
#define BFP_CLIP_SAT    2

/* ===========================================================================
 * Case state
 * =========================================================================== */

static struct {
  unsigned     parity[MAX_JOBS];     /* records must show both Doppler parities */
  int          need_range;           /* exponents 0 and 9 must both be written */
  unsigned     need_split;           /* half-lines that must cross a 4-KB boundary */
  int          (*next_post)(void);
  uint64_t     reset_writes;
  unsigned     clip_want[MAX_JOBS];  /* BFP_CLIP_QUIET or BFP_CLIP_SAT */
  eu_job_res_t clip_res[MAX_JOBS];   /* the model's counts for the job */
} B;

static void bfp_reset(void) { memset(&B, 0, sizeof(B)); }

static void bfp_require(int ok, const char *what) {
  if (!ok) {
    fprintf(stderr, "%s: %s\n", S.name, what);
    abort();
  }
}

/* ===========================================================================
 * Doppler-cube layout
 * =========================================================================== */

/* Compressed Doppler cube for range bins from lo, bins lines per channel.
 * Range-major lines by default, channel-major with chan_major. page_off places
 * the first line at that byte of a fresh page, or anywhere when negative. */
static void bfp_dc_area(eu_desc_t *d, unsigned lo, unsigned bins, int page_off, unsigned pad,
                        int chan_major) {
  uint64_t line = eu_dc_line_bytes(d), size;
  if (chan_major) {
    d->dc_chan_stride  = (uint32_t)(line + 16ull * pad);
    d->dc_range_stride = (uint32_t)((uint64_t)d->dc_chan_stride * d->chan + 16ull * pad);
    size               = (uint64_t)d->dc_range_stride * bins;
  } else {
    d->dc_range_stride = (uint32_t)(line + 16ull * pad);
    d->dc_chan_stride  = (uint32_t)((uint64_t)d->dc_range_stride * bins + 16ull * pad);
    size               = (uint64_t)d->dc_chan_stride * d->chan;
  }
  uint64_t base = round_up(S.next, BFP_PAGE) + (page_off >= 0 ? (uint64_t)page_off : 16ull * pick(256));
  S.next        = base + size + BFP_PAGE;
  d->dc_base    = (base - (uint64_t)lo * d->dc_range_stride) & EU_MEM_ADDR_MASK;
}

/* Half-lines of a job that cross a 4-KB boundary, so their bursts split */
static unsigned bfp_split_halves(const eu_desc_t *d) {
  uint64_t half = eu_dc_line_bytes(d) / 2;
  unsigned n    = 0;
  for (unsigned c = 0; c < d->chan; c++)
    for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++)
      for (unsigned h = 0; h < 2; h++) {
        uint64_t s = eu_dc_addr(d, c, r, 0) + h * half;
        n += (s >> 12) != ((s + half - 1) >> 12);
      }
  return n;
}

/* First beat after a 4-KB boundary inside a half-line, or 0 */
static uint64_t bfp_split_beat(const eu_desc_t *d) {
  uint64_t half = eu_dc_line_bytes(d) / 2;
  for (unsigned c = 0; c < d->chan; c++)
    for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++)
      for (unsigned h = 0; h < 2; h++) {
        uint64_t s = eu_dc_addr(d, c, r, 0) + h * half;
        if ((s >> 12) != ((s + half - 1) >> 12)) return (s | 4095ull) + 1;
      }
  return 0;
}

/* Compressed two-pass job with its own buffers */
static eu_desc_t bfp_job(unsigned log2d, unsigned chan, unsigned rs, unsigned rc, int page_off,
                         unsigned pad, int chan_major) {
  eu_desc_t d = job_default(log2d, chan, rs, rc);
  d.dc_bfp    = 1;
  layout_t l  = layout_for(&d);
  l.pad       = pad;
  place(&d, &l);
  bfp_dc_area(&d, rs, rc, page_off, pad, chan_major);
  return d;
}

/* An existing two-pass job moved to a compressed Doppler cube */
static void bfp_convert(eu_desc_t *d, int page_off, unsigned pad) {
  d->dc_bfp = 1;
  bfp_dc_area(d, d->range_start, d->range_count, page_off, pad, 0);
}

/* Targets at alternating Doppler parity, so records land on both bins of a block */
static void bfp_scene(eu_scene_t *s, const eu_desc_t *d, double noise, unsigned targets,
                      double amp) {
  unsigned half = dsize(d) / 2;
  eu_scene_init(s, noise);
  for (unsigned t = 0; t < targets; t++)
    eu_scene_target(s, d->range_start + pick(d->range_count), 2.0 * pick(half) + (t & 1),
                    amp * (1.0 + eu_rng_uniform(&S.rng)));
}

static unsigned bfp_add(const eu_desc_t *d, int parity) {
  unsigned n  = d->cm_en ? cm_add(0, d) : d->ang_en ? ang_add(0, d) : add_job(0, d);
  B.parity[n] = parity;
  printf("%s job %u: pass %u, DC_BFP %u, D %u, C %u, R %u from %u, SNAP_EN %u, ANG_EN %u, CM_EN %u, "
         "DAR_EN %u, Doppler cube %010llx range stride %u channel stride %u, %u split half-lines\n",
         S.name, n, d->pass, d->dc_bfp, dsize(d), d->chan, d->range_count, d->range_start,
         d->snap_en, d->ang_en, d->cm_en, d->dar_en, (unsigned long long)d->dc_base,
         d->dc_range_stride, d->dc_chan_stride, bfp_split_halves(d));
  return n;
}

/* ===========================================================================
 * Checks after the run
 * =========================================================================== */

static int bfp_post(void) {
  uint64_t expo[BFP_EXPO_CODES] = {0};
  unsigned split = 0;
  int      errors = 0;

  for (unsigned p = 0; p < S.phases; p++) {
    for (unsigned n = 0; n < S.ring[p].count; n++) {
      const job_t     *j    = &S.job[p][n];
      const eu_desc_t *d    = &j->desc;
      uint32_t         cpl  = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_WORD);
      uint32_t         count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
      if (eu_desc_validate(d) != 0 || j->note == EU_NOTE_RESET) continue;

      /* exponents of every word the Doppler pass wrote */
      if (d->dc_bfp && (d->pass & EU_PASS_DOPPLER) && EU_CPL_CODE(cpl) == EU_CODE_OK) {
        uint64_t bad = 0, words = eu_dc_line_bytes(d) / 4;
        split += bfp_split_halves(d);
        for (unsigned c = 0; c < d->chan; c++)
          for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++)
            for (uint64_t w = 0; w < words; w++) {
              unsigned e = eu_mem_rd32(S.dut, eu_dc_addr(d, c, r, 0) + 4 * w) & 15u;
              expo[e]++;
              bad += e > BFP_EXPO_MAX;
            }
        if (bad) {
          printf("ERROR: %s job %u: %llu Doppler-cube words carry an exponent code above 9\n",
                 S.name, n, (unsigned long long)bad);
          errors++;
        }
      }

      /* records on even and odd bins, with their snapshots */
      if (p == 0 && B.parity[n]) {
        unsigned side[2] = {0, 0};
        for (uint32_t i = 0; i < count && i < 4096; i++) {
          uint32_t w0 = eu_mem_rd32(S.dut, d->rec_base + (uint64_t)rec_bytes(d) * i);
          if (!d->snap_en || (w0 & EU_REC_SNAP)) side[EU_REC_DOPPLER(w0) & 1]++;
        }
        printf("%s job %u: %u records at even and %u at odd Doppler bins%s\n", S.name, n,
               side[0], side[1], d->snap_en ? ", each with its snapshot" : "");
        if (side[0] < BFP_MIN_PARITY || side[1] < BFP_MIN_PARITY) {
          printf("ERROR: %s job %u: fewer than %u records at one Doppler parity\n", S.name, n,
                 BFP_MIN_PARITY);
          errors++;
        }
      }
    }
  }

  printf("%s: Doppler-cube exponents", S.name);
  for (unsigned e = 0; e <= BFP_EXPO_MAX; e++) printf(" %u:%llu", e, (unsigned long long)expo[e]);
  printf(", %u half-lines across a 4-KB boundary\n", split);
  if (B.need_range && (expo[0] == 0 || expo[BFP_EXPO_MAX] == 0)) {
    printf("ERROR: %s: the stimulus did not reach both exponent 0 and exponent 9\n", S.name);
    errors++;
  }
  if (split < B.need_split) {
    printf("ERROR: %s: %u half-lines cross a 4-KB boundary, at least %u required\n", S.name, split,
           B.need_split);
    errors++;
  }
  if (B.next_post) errors += B.next_post();
  return errors;
}

static void bfp_post_on(void) {
  B.next_post = S.post;
  S.post      = bfp_post;
}

/* ===========================================================================
 * Each FFT size
 * =========================================================================== */

/* D = 32: a packed cube whose first line splits a half-line at 4 KB, an
 * unaligned partial tile row at full scale without stage halving, an
 * uncompressed job between them, and a quiet job for exponent 0 */
static void case_bfp_d32(void) {
  eu_scene_t s;
  bfp_reset();
  new_ring(0, 8);

  eu_desc_t a = bfp_job(5, 4, 64, 48, BFP_PAGE - 48, 0, 0);
  a.snap_en   = 1;
  a.combine   = EU_COMBINE_OR;
  bfp_scene(&s, &a, 1500, 8, 6000);
  fill_doppler_inputs(&a, &s, EU_WIN_HANN, 64, 112);
  bfp_add(&a, 1);

  eu_desc_t b   = job_default(5, 1, 237, 41);
  b.stage_scale = 0;
  b.nci_shift   = 12;
  layout_t l    = layout_for(&b);
  l.cube_off    = 4;
  l.pad         = 1;
  place(&b, &l);
  bfp_convert(&b, -1, 1);
  bfp_scene(&s, &b, 3000, 6, 30000);
  fill_doppler_inputs(&b, &s, EU_WIN_LOUD, l.lo, l.hi);
  bfp_add(&b, 0);

  eu_desc_t c = job_default(5, 2, 500, 20);
  l           = layout_for(&c);
  place(&c, &l);
  bfp_scene(&s, &c, 1500, 4, 6000);
  fill_doppler_inputs(&c, &s, EU_WIN_HANN, l.lo, l.hi);
  bfp_add(&c, 0);

  eu_desc_t q = bfp_job(5, 3, 800, 24, -1, 1, 0);
  q.nci_shift = 0;
  set_cfar(&q.dcfar, EU_MODE_CA, 4, 1, 0, 1, ca_scale(4, 1e-2));
  set_cfar(&q.rcfar, EU_MODE_CA, 4, 1, 0, 1, ca_scale(4, 1e-2));
  bfp_scene(&s, &q, 20, 4, 300);
  fill_doppler_inputs(&q, &s, EU_WIN_RECT, 800, 824);
  bfp_add(&q, 0);

  B.need_range = 1;
  B.need_split = 1;
  bfp_post_on();
}

/* D = 64: 256 channels with their snapshots, an unaligned partial tile row
 * of one channel, and a channel-major cube */
static void case_bfp_d64(void) {
  eu_scene_t s;
  bfp_reset();
  new_ring(0, 4);

  eu_desc_t a = bfp_job(6, 256, 16, 16, -1, 1, 0);
  a.snap_en   = 1;
  a.combine   = EU_COMBINE_OR;
  a.rec_limit = 12;
  bfp_scene(&s, &a, 1500, 4, 5000);
  fill_doppler_inputs(&a, &s, EU_WIN_HANN, 16, 32);
  bfp_add(&a, 0);

  eu_desc_t b = bfp_job(6, 1, 493, 35, BFP_PAGE - 80, 0, 0);
  b.snap_en   = 1;
  b.combine   = EU_COMBINE_OR;
  layout_t l  = layout_for(&b);
  bfp_scene(&s, &b, 1500, 8, 6000);
  fill_doppler_inputs(&b, &s, EU_WIN_HANN, l.lo, l.hi);
  bfp_add(&b, 1);

  eu_desc_t c = bfp_job(6, 3, 0, 16, -1, 1, 1);
  bfp_scene(&s, &c, 1500, 5, 6000);
  fill_doppler_inputs(&c, &s, EU_WIN_RECT, 0, 16);
  bfp_add(&c, 0);

  B.need_split = 1;
  bfp_post_on();
}

/* D = 128: an aligned packed cube across 4 KB and an unaligned partial tile
 * row with snapshots in padded lines */
static void case_bfp_d128(void) {
  eu_scene_t s;
  bfp_reset();
  new_ring(0, 4);

  eu_desc_t a = bfp_job(7, 8, 0, 32, BFP_PAGE - 176, 0, 0);
  bfp_scene(&s, &a, 1500, 6, 5000);
  fill_doppler_inputs(&a, &s, EU_WIN_HANN, 0, 32);
  bfp_add(&a, 0);

  eu_desc_t b = bfp_job(7, 2, 301, 27, -1, 1, 0);
  b.snap_en   = 1;
  b.combine   = EU_COMBINE_OR;
  bfp_scene(&s, &b, 1500, 8, 6000);
  fill_doppler_inputs(&b, &s, EU_WIN_HANN, 301, 328);
  bfp_add(&b, 1);

  B.need_split = 1;
  bfp_post_on();
}

/* D = 256: the slice start of the review at 237 with a partial tile row and
 * snapshots, and an aligned line whose second half-line splits at 4 KB */
static void case_bfp_d256(void) {
  eu_scene_t s;
  bfp_reset();
  new_ring(0, 4);

  eu_desc_t a = bfp_job(8, 2, 237, 38, -1, 1, 0);
  a.snap_en   = 1;
  a.combine   = EU_COMBINE_OR;
  layout_t l  = layout_for(&a);
  l.cube_off  = 4;
  bfp_scene(&s, &a, 1500, 8, 6000);
  fill_doppler_inputs(&a, &s, EU_WIN_HANN, l.lo, l.hi);
  bfp_add(&a, 1);

  eu_desc_t b = bfp_job(8, 1, 512, 16, BFP_PAGE - 320, 0, 0);
  bfp_scene(&s, &b, 1500, 4, 6000);
  fill_doppler_inputs(&b, &s, EU_WIN_HANN, 512, 528);
  bfp_add(&b, 0);

  B.need_split = 1;
  bfp_post_on();
}

/* D = 512: 1-KB lines, every fourth across a page, and the last range bins
 * of the frame from an unaligned start */
static void case_bfp_d512(void) {
  eu_scene_t s;
  bfp_reset();
  new_ring(0, 4);

  eu_desc_t a = bfp_job(9, 2, 64, 32, BFP_PAGE - 640, 0, 0);
  a.snap_en   = 1;
  a.combine   = EU_COMBINE_OR;
  set_cfar(&a.dcfar, EU_MODE_CA, 32, 4, 0, 1, ca_scale(32, 1e-3));
  bfp_scene(&s, &a, 2500, 8, 5000);
  fill_doppler_inputs(&a, &s, EU_WIN_HANN, 64, 96);
  bfp_add(&a, 1);

  eu_desc_t b = bfp_job(9, 1, 999, 25, -1, 1, 0);
  bfp_scene(&s, &b, 2500, 4, 5000);
  fill_doppler_inputs(&b, &s, EU_WIN_HANN, 999, 1024);
  bfp_add(&b, 0);

  B.need_split = 8;
  bfp_post_on();
}

/* ===========================================================================
 * Gathers: snapshots, angles, ambiguity resolution and clutter maps
 * =========================================================================== */

/* Range-only job whose Doppler cube holds random words, exponent codes 10
 * to 15 among them, with detections from its power map */
static eu_desc_t bfp_range_job(unsigned log2d, unsigned chan, unsigned rs, unsigned rc) {
  eu_scene_t s;
  eu_desc_t  d = job_default(log2d, chan, rs, rc);
  d.pass       = EU_PASS_RANGE;
  d.peak_en    = 0;
  d.combine    = EU_COMBINE_OR;
  d.dc_bfp     = 1;
  layout_t l   = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 3000);
  eu_scene_random(&s, &S.rng, rs, rs + rc, dsize(&d), 12, 50000, 300000);
  eu_gen_power_map(S.init, &S.rng, &d, rs, rs + rc, &s, 0.004, 0, 0);
  fill_dc(&d);
  return d;
}

static void case_bfp_snap(void) {
  eu_scene_t s;
  bfp_reset();
  new_ring(0, 4);

  eu_desc_t a = bfp_job(6, 6, 120, 40, -1, 0, 0);
  a.snap_en   = 1;
  a.combine   = EU_COMBINE_OR;
  bfp_scene(&s, &a, 1500, 10, 6000);
  fill_doppler_inputs(&a, &s, EU_WIN_HANN, 120, 160);
  bfp_add(&a, 1);

  eu_desc_t b = bfp_job(5, 5, 333, 29, -1, 1, 0);
  b.snap_en   = 1;
  b.peak_en   = 0;
  b.combine   = EU_COMBINE_OR;
  bfp_scene(&s, &b, 1500, 8, 5000);
  fill_doppler_inputs(&b, &s, EU_WIN_HANN, 333, 362);
  bfp_add(&b, 1);

  eu_desc_t c = bfp_range_job(7, 7, 610, 48);
  c.snap_en   = 1;
  bfp_add(&c, 1);
  bfp_post_on();
}

/* Two-pass angle job of twelve transmit slots, targets at alternating parity */
static eu_desc_t bfp_ang_job(unsigned log2d, unsigned chan, unsigned rs, unsigned a_log2,
                             unsigned rows, unsigned e_log2, eu_grid_t *grid) {
  eu_ang_target_t target[8];
  eu_desc_t       d = job_default(log2d, chan, rs, 32);
  d.combine         = EU_COMBINE_OR;
  ang_set(&d, a_log2, rows, e_log2, 0x7F, 0x1F);
  layout_t l = layout_for(&d);
  ang_place(&d, &l);
  bfp_convert(&d, -1, 0);
  eu_grid_init(grid, &d, 12);
  eu_grid_errors(grid, &S.rng, 0.2, 0.4);
  eu_grid_table(S.init, grid, d.tbl_base);
  unsigned n = ang_targets(&d, target, 8, 900.0, 0);
  for (unsigned t = 0; t < n; t++)
    target[t].k = (double)(((unsigned)lround(target[t].k) & ~1u) | (t & 1u));
  eu_gen_window(S.init, d.win_base, dsize(&d), EU_WIN_HANN);
  eu_gen_ang_cube(S.init, &S.rng, &d, grid, l.lo, l.hi, target, n, 300.0);
  return d;
}

static void bfp_ang_case(int snap) {
  eu_grid_t grid;
  bfp_reset();
  new_ring_sized(0, 4, EU_DESC_SIZE_LARGE);

  /* 12 transmitters by 4 receivers on one row, and by 8 on two rows */
  eu_desc_t a = bfp_ang_job(5, 48, 140, 6, 1, 0, &grid);
  a.snap_en   = snap;
  bfp_add(&a, 1);

  eu_desc_t b = bfp_ang_job(6, 96, 420, 6, 2, 1, &grid);
  b.snap_en   = snap;
  bfp_add(&b, 1);
  bfp_post_on();
}

static void case_bfp_ang(void) { bfp_ang_case(0); }
static void case_bfp_snap_ang(void) { bfp_ang_case(1); }

/* B jobs of one A map with snapshots, angles or both, from random cube words,
 * then both passes with every feature */
static void case_bfp_dar(void) {
  eu_grid_t  grid;
  dar_true_t target[12];
  unsigned   ranges[64];
  dar_reset();
  bfp_reset();
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);

  dar_pair_t p = dar_pair(7, 5, 2, 23552, 80, 40, 0.02, 1);
  dar_ranges(80, 120, ranges, 64);
  for (unsigned t = 0; t < 12; t++) {
    int ks    = 2 * (int)pick(16) - 16 + (int)(t & 1);
    target[t] = (dar_true_t){ks, t < 2 ? -2 : t < 4 ? 1 : (int)pick(4) - 2, ranges[t]};
    dar_put_hyp(&p.b, &p.a, target[t].ks, target[t].n, (int)pick(3) - 1, target[t].r,
                200000u + pick(100000), 1);
  }
  p.ja = dar_add(&p.a, 0);
  dar_describe(p.ja, &p.a, "job A");

  for (unsigned f = 0; f < 3; f++) {
    static const char *const what[3] = {"DAR_EN and DC_BFP with SNAP_EN",
                                        "DAR_EN and DC_BFP with ANG_EN",
                                        "DAR_EN and DC_BFP with SNAP_EN and ANG_EN"};
    eu_desc_t b = dar_record_job(5, 6, 80, 40, 0.0);
    b.dc_bfp    = 1;
    b.snap_en   = f != 1;
    if (f >= 1) {
      ang_set(&b, 3, 1, 0, 0x7F, 0x1F);
      b.rec_base = alloc((uint64_t)EU_REC_BYTES_ANG * 1025);
      b.tbl_base = alloc((uint64_t)EU_TBL_ENTRY_BYTES * b.chan + 16);
      eu_grid_init(&grid, &b, 3);
      eu_grid_table(S.init, &grid, b.tbl_base);
    }
    fill_dc(&b);
    dar_set(&b, 2, 23552, &p.a);
    dar_copy_targets(&b, S.ring[0].count, target, 12);
    unsigned n = dar_add(&b, 12);
    B.parity[n] = 1;
    dar_describe(n, &b, what[f]);
    dar_want_t *w = dar_want(n);
    w->min_hit    = 12;
    w->min_fold   = 6;
    w->edges      = 1;
  }

  /* both passes from cubes, B with snapshots, angles and a clutter map */
  eu_scene_t sa, sb;
  eu_desc_t  a = job_default(6, 2, 300, 36);
  a.combine    = EU_COMBINE_OR;
  layout_t la  = layout_for(&a);
  place(&a, &la);
  bfp_convert(&a, -1, 0);
  eu_desc_t b = job_default(5, 4, 302, 32);
  b.combine   = EU_COMBINE_AND;
  b.snap_en   = 1;
  ang_set(&b, 3, 1, 0, 0x7F, 0x1F);
  layout_t lb = layout_for(&b);
  ang_place(&b, &lb);
  bfp_convert(&b, -1, 1);
  eu_grid_init(&grid, &b, 2);
  eu_grid_table(S.init, &grid, b.tbl_base);
  dar_set(&b, 1, 24576, &a);
  cm_set(&b, 2, 1, CM_ALPHA);
  cm_place(&b, 0, 0);
  dar_require(dar_spread(32, 1, 24576, 6) >= 3, "two-pass hypotheses too close");
  eu_scene_init(&sa, 1500);
  eu_scene_init(&sb, 1500);
  dar_ranges(306, 330, ranges, 64);
  int first = (int)pick(4);
  for (unsigned t = 0; t < 5; t++) {
    int ks = first - 14 + 5 * (int)t, n = t < 3 ? -1 : 0;
    eu_scene_target(&sb, ranges[t], (double)dar_wrap_bin(ks, 32), 9000);
    eu_scene_target(&sa, ranges[t], (double)dar_bin(ks + 32 * n, 24576, 6), 9000);
    dar_expect(S.ring[0].count + 1, dar_wrap_bin(ks, 32), ranges[t], n, 1, DAR_ANY);
  }
  fill_doppler_inputs(&a, &sa, EU_WIN_HANN, la.lo, la.hi);
  fill_doppler_inputs(&b, &sb, EU_WIN_HANN, lb.lo, lb.hi);
  dar_describe(dar_add(&a, 0), &a, "job A, both passes, DC_BFP");
  b.cm_init  = 1;
  unsigned n = dar_add(&b, 8);
  B.parity[n] = 1;
  dar_describe(n, &b, "every feature with DC_BFP, both passes");
  dar_want_t *w = dar_want(n);
  w->min_hit    = 5;
  w->min_fold   = 3;
  S.post        = post_dar;
  bfp_post_on();
}

/* One channel, so that a snapshot is one gather read and its beat can meet a
 * DAR beat in the next cycle. Records at k = 0 open with a DAR command of one
 * cell, bin D_A - 1 of the wrapped window, so a snapshot beat can also be
 * followed at once by a DAR beat. */
static void case_bfp_dar_beats(void) {
  static const int folds[4] = {-2, -1, 0, 1};
  unsigned         ranges[64];
  dar_reset();
  bfp_reset();
  new_ring_sized(0, 4, EU_DESC_SIZE_LARGE);

  dar_pair_t p = dar_pair(7, 5, 2, 23552, 80, 40, 0.02, 1);
  p.b.dc_bfp   = 1;
  p.b.snap_en  = 1;
  fill_dc(&p.b);
  dar_pair_add(&p, 32, "DAR_EN and DC_BFP with SNAP_EN, one channel");
  B.parity[p.jb] = 1;

  dar_ranges(80, 120, ranges, 64);
  for (unsigned t = 0; t < 32; t++) {
    int ks = t < 16 ? 0 : (int)pick(32) - 16;
    dar_target(p.jb, &p.b, &p.a, ks, folds[pick(4)], (int)pick(3) - 1, ranges[t],
               200000u + pick(800000));
  }

  dar_want_t *w = dar_want(p.jb);
  w->min_hit    = 32;
  w->min_fold   = 8;
  set_knob("rd_lat_min", 20);
  set_knob("rd_lat_max", 200);
  S.post = post_dar;
  bfp_post_on();
}

/* Range-only job with angles on a grid, its cells in the compressed cube */
static eu_desc_t bfp_grid_job(unsigned chan, unsigned a_log2, unsigned rows, unsigned e_log2,
                              unsigned rs, unsigned targets, unsigned slots, eu_grid_t *grid) {
  eu_ang_target_t target[ANG_TARGETS];
  eu_desc_t       d = ang_range_job(5, chan, rs, 40);
  d.dc_bfp          = 1;
  ang_set(&d, a_log2, rows, e_log2, 0x7F, 0x1F);
  layout_t l = layout_for(&d);
  ang_place(&d, &l);
  eu_grid_init(grid, &d, slots);
  eu_grid_errors(grid, &S.rng, 0.3, 0.5);
  eu_grid_table(S.init, grid, d.tbl_base);
  unsigned n = ang_targets(&d, target, targets, 6000.0, 0);
  for (unsigned t = 0; t < n; t++)
    target[t].k = (double)(((unsigned)lround(target[t].k) & ~1u) | (t & 1u));
  ang_range_inputs(&d, grid, target, n, 200.0);
  return d;
}

static void case_bfp_cm(void) {
  eu_grid_t  grid;
  eu_scene_t s;
  bfp_reset();
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);

  eu_desc_t a = bfp_grid_job(64, 4, 4, 2, 300, 10, 4, &grid);
  a.snap_en   = 1;
  a.combine   = EU_COMBINE_OR;
  cm_set(&a, 3, 1, CM_ALPHA);
  cm_place(&a, 1, 0);
  cm_fill_in(&a, CM_ALPHA);
  bfp_add(&a, 1);

  eu_desc_t b = bfp_ang_job(5, 8, 501, 3, 1, 0, &grid);
  b.snap_en   = 1;
  cm_set(&b, 2, 0, 2.0);
  cm_place(&b, 0, 0);
  cm_fill_in(&b, 2.0);
  bfp_add(&b, 1);

  eu_desc_t c = bfp_job(6, 4, 700, 40, -1, 1, 0);
  c.snap_en   = 1;
  c.combine   = EU_COMBINE_OR;
  bfp_scene(&s, &c, 1500, 10, 6000);
  fill_doppler_inputs(&c, &s, EU_WIN_HANN, 700, 740);
  cm_set(&c, 5, 1, 1.5);
  c.cm_init = 1;
  cm_place(&c, 0, 1);
  bfp_add(&c, 1);
  bfp_post_on();
}

/* ===========================================================================
 * Split flows and mismatched writers
 * =========================================================================== */

/* A Doppler-only job, then a range-only job on its compressed cube, with
 * snapshots, and again with angles of twelve slots */
static void case_bfp_chain(void) {
  eu_scene_t s;
  eu_grid_t  grid;
  bfp_reset();
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);

  eu_desc_t d = bfp_job(6, 4, 32, 40, -1, 0, 0);
  d.pass      = EU_PASS_DOPPLER;
  bfp_scene(&s, &d, 1500, 10, 6000);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, 32, 72);
  bfp_add(&d, 0);

  eu_desc_t r = d;
  r.pass      = EU_PASS_RANGE;
  r.snap_en   = 1;
  r.combine   = EU_COMBINE_OR;
  r.rec_base  = alloc(16 * 1025);
  r.snap_base = alloc((uint64_t)r.snap_stride * 1025);
  bfp_add(&r, 1);

  eu_desc_t a = bfp_ang_job(5, 24, 610, 5, 1, 0, &grid);
  eu_desc_t w = a;
  w.pass      = EU_PASS_DOPPLER;
  w.ang_en    = 0;
  bfp_add(&w, 0);
  a.pass      = EU_PASS_RANGE;
  a.snap_en   = 1;
  a.rec_base  = alloc((uint64_t)EU_REC_BYTES_ANG * 1025);
  a.snap_base = alloc((uint64_t)a.snap_stride * 1025);
  bfp_add(&a, 1);
  bfp_post_on();
}

/* Doppler-only writers and range-only readers whose DC_BFP differ: the
 * gathers read the elements of their own format, decoded only with DC_BFP */
static void case_bfp_mismatch(void) {
  eu_scene_t s;
  eu_grid_t  grid;
  bfp_reset();
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);

  /* compressed writer, uncompressed reader */
  eu_desc_t d = bfp_job(6, 3, 200, 32, -1, 0, 0);
  d.pass      = EU_PASS_DOPPLER;
  bfp_scene(&s, &d, 1500, 10, 6000);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, 200, 232);
  bfp_add(&d, 0);
  eu_desc_t r = d;
  r.pass      = EU_PASS_RANGE;
  r.dc_bfp    = 0;
  r.snap_en   = 1;
  r.combine   = EU_COMBINE_OR;
  r.rec_base  = alloc(16 * 1025);
  r.snap_base = alloc((uint64_t)r.snap_stride * 1025);
  bfp_add(&r, 1);

  /* uncompressed writer, compressed reader with snapshots and angles */
  eu_desc_t a = bfp_ang_job(5, 24, 400, 5, 1, 0, &grid);
  a.dc_bfp    = 0;
  bfp_dc_area(&a, a.range_start, a.range_count, -1, 1, 0);
  eu_desc_t w = a;
  w.pass      = EU_PASS_DOPPLER;
  w.ang_en    = 0;
  bfp_add(&w, 0);
  a.pass      = EU_PASS_RANGE;
  a.dc_bfp    = 1;
  a.snap_en   = 1;
  a.rec_base  = alloc((uint64_t)EU_REC_BYTES_ANG * 1025);
  a.snap_base = alloc((uint64_t)a.snap_stride * 1025);
  bfp_add(&a, 1);
  bfp_post_on();
}

/* Gather addresses of records 0 to i - 1 that fall in the beat of addr */
static int bfp_beat_taken(const eu_desc_t *d, uint32_t (*rec)[4], unsigned i, uint64_t addr) {
  for (unsigned x = 0; x < i; x++)
    for (unsigned c = 0; c < d->chan; c++) {
      uint64_t a = eu_dc_addr(d, c, EU_REC_RANGE(rec[x][0]), EU_REC_DOPPLER(rec[x][0]));
      if ((a & ~15ull) == (addr & ~15ull)) return 1;
    }
  return 0;
}

/* Record from first on, at Doppler parity odd (or any when negative), whose
 * gather of channel c is the first read of its beat */
static unsigned bfp_gather_record(const eu_desc_t *d, uint32_t (*rec)[4], unsigned records,
                                  unsigned first, int odd, unsigned c, int upper) {
  for (unsigned i = first; i < records; i++) {
    unsigned k = EU_REC_DOPPLER(rec[i][0]);
    if (odd >= 0 && (int)(k & 1) != odd) continue;
    if (upper && k < dsize(d) / 2) continue;
    if (!bfp_beat_taken(d, rec, i, eu_dc_addr(d, c, EU_REC_RANGE(rec[i][0]), k))) return i;
  }
  bfp_require(0, "no record whose gather is the first read of its beat");
  return 0;
}

/* Review row 30: the gathers of a reader whose DC_BFP differs from the
 * writer's fail, in both directions, each followed by a clean job */
static void case_bfp_mismatch_err(void) {
  static uint32_t rec[256][4];
  eu_scene_t      s;
  bfp_reset();
  new_ring(0, 8);

  for (unsigned way = 0; way < 2; way++) {
    eu_desc_t d = way == 0 ? bfp_job(6, 2, 100 + 300 * way, 32, -1, 0, 0)
                           : job_default(6, 2, 100 + 300 * way, 32);
    if (way == 1) {
      layout_t l = layout_for(&d);
      place(&d, &l);
    }
    d.pass = EU_PASS_DOPPLER;
    bfp_scene(&s, &d, 1500, 12, 6000);
    fill_doppler_inputs(&d, &s, EU_WIN_HANN, d.range_start, d.range_start + 32);
    add_planned(&d, EU_PLAN_NONE);

    eu_desc_t r = d;
    r.pass      = EU_PASS_RANGE;
    r.dc_bfp    = !d.dc_bfp;
    r.snap_en   = 1;
    r.peak_en   = 0;
    r.combine   = EU_COMBINE_OR;
    r.rec_base  = alloc(16 * 1025);
    r.snap_base = alloc((uint64_t)r.snap_stride * 1025);

    /* the dry run needs the writer's cube, so it runs on a copy of both */
    eu_mem_t *keep = eu_mem_new(EU_FILL_PATTERN);
    eu_mem_copy(keep, S.init);
    {
      eu_job_res_t res;
      uint64_t     addr = 0xFF00000000ull;
      uint32_t     wd[EU_DESC_WORDS];
      eu_desc_encode(&d, wd);
      for (unsigned i = 0; i < EU_DESC_WORDS; i++) eu_mem_wr32(S.init, addr + 4 * i, wd[i]);
      eu_model_job(S.init, addr, EU_PASS_BOTH, &res, NULL, NULL);
    }
    unsigned found = dry_records(&r, rec, 256, NULL);
    eu_mem_copy(S.init, keep);
    eu_mem_free(keep);
    bfp_require(found >= 4, "mismatched reader with fewer than four records");

    /* an uncompressed reader of a compressed cube fails in the next line or
     * past the buffer, a compressed reader of an uncompressed one in its line */
    unsigned i    = bfp_gather_record(&r, rec, found, 1, -1, 1, way == 0);
    uint64_t addr = eu_dc_addr(&r, 1, EU_REC_RANGE(rec[i][0]), EU_REC_DOPPLER(rec[i][0]));
    add_planned(&r, EU_PLAN_NONE);
    add_inject(addr, 0, way == 0 ? 3 : 2);
    printf("%s: reader DC_BFP %u, record %u at k=%u r=%u, channel 1 gather at %010llx fails\n",
           S.name, r.dc_bfp, i, EU_REC_DOPPLER(rec[i][0]), EU_REC_RANGE(rec[i][0]),
           (unsigned long long)addr);

    eu_desc_t next = r;
    next.rec_base  = alloc(16 * 1025);
    next.snap_base = alloc((uint64_t)next.snap_stride * 1025);
    add_planned(&next, EU_PLAN_NONE);
  }
  S.step            = 1;
  S.explicit_status = 1;
  set_knob("step", 1);
  set_knob("wr_lat_min", 100);
  set_knob("wr_lat_max", 300);
  bfp_post_on();
}

/* Four overlapping slices against one instance, with snapshots, and the
 * split flow of disjoint Doppler-only jobs and overlapping range-only jobs */
static void case_bfp_slices(void) {
  eu_scene_t     s;
  const unsigned frame = 128, slice = 32;
  bfp_reset();
  new_ring(0, 16);
  eu_desc_t full = bfp_job(5, 2, 0, frame, -1, 1, 0);
  full.snap_en   = 1;
  set_cfar(&full.rcfar, EU_MODE_CA, 8, 2, 0, 1, ca_scale(8, 1e-2));
  layout_t l = layout_for(&full);
  eu_scene_init(&s, 1500);
  eu_scene_random(&s, &S.rng, 0, frame, 32, 14, 3000, 8000);
  for (unsigned b = slice; b < frame; b += slice) {
    eu_scene_target(&s, b - 1, 4 + b / 8, 6000);
    eu_scene_target(&s, b, 9 + b / 8, 6000);
  }
  fill_doppler_inputs(&full, &s, EU_WIN_HANN, l.lo, l.hi);
  unsigned  j0   = bfp_add(&full, 1);
  unsigned  over = full.rcfar.p + full.rcfar.g + 1;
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

  S.inv             = INV_SLICES;
  S.inv_groups      = 3;
  S.inv_size        = 4;
  S.inv_group[0][0] = j0;

  for (unsigned i = 0; i < 4; i++) {
    eu_desc_t d = slice_desc[i];
    d.rec_base  = alloc(16 * 1025);
    d.snap_base = alloc((uint64_t)d.snap_stride * 1025);
    S.inv_group[1][i] = bfp_add(&d, 0);
  }
  for (unsigned i = 0; i < 4; i++) {
    eu_desc_t d   = full;
    d.pass        = EU_PASS_DOPPLER;
    d.range_start = i * slice;
    d.range_count = slice;
    d.rep_start   = i * slice;
    d.rep_count   = slice;
    bfp_add(&d, 0);
  }
  for (unsigned i = 0; i < 4; i++) {
    eu_desc_t d = slice_desc[i];
    d.pass      = EU_PASS_RANGE;
    d.rec_base  = alloc(16 * 1025);
    d.snap_base = alloc((uint64_t)d.snap_stride * 1025);
    S.inv_group[2][i] = bfp_add(&d, 0);
  }
  bfp_post_on();
}

/* ===========================================================================
 * FFT saturation and mantissa clips
 * =========================================================================== */

/* One line of exactly known spectrum. With every stage halving and a unity
 * window, D·v at chirp bD/4 adds v·(-j)^(bk) to every bin k, and a·j^(bm)
 * along the chirps adds a to bin bD/4 alone, with no rounding anywhere. */
typedef struct {
  int16_t impulse[4][2];
  int16_t tone[4][2];
} bfp_line_t;

static const bfp_line_t bfp_clip_lines[] = {
    {{{127, 0}}, {{0}}},                                /* e = 1, I clips in every bin */
    {{{-128, 127}}, {{0}}},                             /* e = 1, Q clips, I is -64 */
    {{{200, 40}, {0, 0}, {55, -20}}, {{0}}},            /* e = 2, even bins clip */
    {{{300, -100}, {0, 0}, {-208, 300}}, {{0}}},        /* e = 3, odd bins clip on the tie */
    {{{1015, -1024}}, {{0}}},                           /* e = 4, one below the clip */
    {{{1016, 0}}, {{0}}},                               /* e = 4, the tie clips */
    {{{0, 0}, {0, 1020}}, {{0}}},                       /* e = 4, bins 4i and 4i + 1 clip */
    {{{0, 1023}}, {{0, 0}, {0, 0}, {-2048, 0}}},        /* bin D/2 lifts its block to e = 5 */
    {{{63, -64}}, {{0}}},                               /* e = 0, exact */
    {{{0}}, {{32512, -32768}}},                         /* e = 9 at bin 0 */
    {{{0}}, {{0, 0}, {8128, -8192}}},                   /* e = 7 at bin D/4 */
    {{{0}}, {{0, 0}, {0, 0}, {16383, 16256}}},          /* e = 8 at bin D/2 */
    {{{0}}, {{0, 0}, {0, 0}, {0, 0}, {-4096, 4095}}},   /* e = 6 at bin 3D/4 */
    {{{0}}, {{0, 0}, {0, 0}, {20000, -20000}}}          /* e = 9 at bin D/2, no clip */
};

#define BFP_CLIP_LINES (sizeof(bfp_clip_lines) / sizeof(bfp_clip_lines[0]))

/* Input sample of chirp m. *fits is cleared when a part leaves 16 bits. */
static uint32_t bfp_clip_sample(const bfp_line_t *line, unsigned size, unsigned m, int *fits) {
  int32_t part[2] = {0, 0};
  for (unsigned b = 0; b < 4; b++) {
    int32_t re = line->tone[b][0], im = line->tone[b][1];
    switch ((b * m) & 3u) {
      case 0: part[0] += re; part[1] += im; break;
      case 1: part[0] -= im; part[1] += re; break;
      case 2: part[0] -= re; part[1] -= im; break;
      default: part[0] += im; part[1] -= re; break;
    }
    if (m == b * size / 4) {
      part[0] += (int32_t)size * line->impulse[b][0];
      part[1] += (int32_t)size * line->impulse[b][1];
    }
  }
  for (unsigned i = 0; i < 2; i++)
    if (part[i] < -32768 || part[i] > 32767) *fits = 0;
  return (uint32_t)(uint16_t)part[0] | (uint32_t)(uint16_t)part[1] << 16;
}

/* Lines of the table that fit 16-bit inputs at the job's D, in turn from a
 * random start */
static void bfp_clip_inputs(const eu_desc_t *d) {
  unsigned size = dsize(d), usable[BFP_CLIP_LINES], count = 0;
  for (unsigned i = 0; i < BFP_CLIP_LINES; i++) {
    int fits = 1;
    for (unsigned m = 0; m < size; m++) bfp_clip_sample(&bfp_clip_lines[i], size, m, &fits);
    if (fits) usable[count++] = i;
  }
  bfp_require(count > 0, "no clip line fits the FFT size");

  unsigned next = pick(count);
  eu_gen_window(S.init, d->win_base, size, EU_WIN_RECT);
  for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++)
    for (unsigned c = 0; c < d->chan; c++) {
      const bfp_line_t *line = &bfp_clip_lines[usable[next++ % count]];
      int               fits = 1;
      for (unsigned m = 0; m < size; m++) {
        uint64_t a = d->cube_base + (uint64_t)c * d->cube_chan_stride +
                     (uint64_t)m * d->cube_chirp_stride + 4ull * r;
        eu_mem_wr32(S.init, a & EU_MEM_ADDR_MASK, bfp_clip_sample(line, size, m, &fits));
      }
    }
}

/* A clip job with the model's counts kept for the check after the run */
static void bfp_clip_add(eu_desc_t *d, unsigned want) {
  eu_job_res_t res;
  d->nci_shift = 8;
  d->combine   = EU_COMBINE_OR;
  bfp_clip_inputs(d);
  dry_records(d, NULL, 0, &res);
  unsigned n     = bfp_add(d, 0);
  B.clip_want[n] = want;
  B.clip_res[n]  = res;
  printf("%s job %u: model FFT_SAT %u, clipped mantissas %u and %u (even and odd bins) below "
         "D/2, %u and %u from D/2\n",
         S.name, n, res.fft_sat, res.bfp_clips[0][0], res.bfp_clips[0][1], res.bfp_clips[1][0],
         res.bfp_clips[1][1]);
}

/* FFT_SAT leaves out the clip of a mantissa at 63 and keeps the FFT's own
 * saturations, and every word written must match the model */
static int bfp_clip_post(void) {
  int errors = 0;
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    if (!B.clip_want[n]) continue;
    const job_t        *j   = &S.job[0][n];
    const eu_desc_t    *d   = &j->desc;
    const eu_job_res_t *res = &B.clip_res[n];
    uint32_t cpl     = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_WORD);
    uint32_t sat     = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_FFT_SAT);
    uint32_t sat_exp = eu_mem_rd32(S.exp, j->desc_addr + EU_CPL_FFT_SAT);
    uint64_t words = 0, wrong = 0;

    for (unsigned c = 0; c < d->chan; c++)
      for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++)
        for (uint64_t w = 0; w < eu_dc_line_bytes(d) / 4; w++) {
          uint64_t a = eu_dc_addr(d, c, r, 0) + 4 * w;
          wrong += eu_mem_rd32(S.dut, a) != eu_mem_rd32(S.exp, a);
          words++;
        }

    printf("%s job %u: code %u, FFT_SAT %u (model %u), %llu of %llu Doppler-cube words differ "
           "from the model\n",
           S.name, n, EU_CPL_CODE(cpl), sat, sat_exp, (unsigned long long)wrong,
           (unsigned long long)words);
    if (EU_CPL_CODE(cpl) != EU_CODE_OK || sat != sat_exp || sat_exp != res->fft_sat || wrong) {
      printf("ERROR: %s job %u: completion or Doppler cube differs from the model\n", S.name, n);
      errors++;
    }

    /* the scene itself must clip in both half-lines and at both parities */
    for (unsigned half = 0; half < 2; half++)
      for (unsigned odd = 0; odd < 2; odd++)
        if (res->bfp_clips[half][odd] == 0) {
          printf("ERROR: %s job %u: the model clipped no mantissa at %s bins %s D/2\n", S.name,
                 n, odd ? "odd" : "even", half ? "from" : "below");
          errors++;
        }
    if ((B.clip_want[n] == BFP_CLIP_SAT) != (res->fft_sat != 0)) {
      printf("ERROR: %s job %u: the model counts %u FFT saturations, expected %s\n", S.name, n,
             res->fft_sat, B.clip_want[n] == BFP_CLIP_SAT ? "some" : "none");
      errors++;
    }
  }
  return errors;
}

/* Mantissa clips without FFT saturation at D = 32 over partial tile rows and
 * at D = 256, then clips beside saturations of the last stage, which keeps
 * its output */
static void case_bfp_fft_sat(void) {
  bfp_reset();
  new_ring(0, 4);

  eu_desc_t a = bfp_job(5, 3, 301, 24, -1, 1, 0);
  bfp_clip_add(&a, BFP_CLIP_QUIET);

  eu_desc_t b = bfp_job(8, 2, 700, 10, -1, 1, 0);
  bfp_clip_add(&b, BFP_CLIP_QUIET);

  eu_desc_t c   = bfp_job(5, 2, 64, 16, -1, 0, 0);
  c.stage_scale = 0x0F;
  bfp_clip_add(&c, BFP_CLIP_SAT);

  bfp_post_on();
  B.next_post = bfp_clip_post;
}

/* ===========================================================================
 * Aborts, errors and reset
 * =========================================================================== */

/* The sweep job of release 1.0 with a compressed cube of two channels and
 * snapshots, so the swept aborts land on compressed writes and gathers */
static eu_desc_t bfp_sweep_template(void) {
  eu_scene_t s;
  uint32_t   rec[32][4];
  eu_desc_t  d = bfp_job(5, 2, 300, 16, BFP_PAGE - 48, 0, 0);
  d.combine    = EU_COMBINE_OR;
  d.snap_en    = 1;
  d.rec_limit  = 32;
  layout_t l   = layout_for(&d);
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

static void case_bfp_abort_sweep(void) {
  static const unsigned kinds[] = {SWEEP_MID, SWEEP_PASS, SWEEP_RANGE};
  memset(&W, 0, sizeof(W));
  bfp_reset();
  new_ring(0, SWEEP_RING);
  eu_desc_t t = bfp_sweep_template();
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
  B.need_split = 1;
  bfp_post_on();
}

/* Errors on compressed writes (the first beat, a second half-line, the beat
 * after a 4-KB split and the last line) and on gathers (an even bin on the
 * first channel, an odd bin on the last, a later record on the middle one),
 * each job followed by a clean copy */
static void case_bfp_err_sweep(void) {
  static uint32_t rec[256][4];
  eu_scene_t      s;
  bfp_reset();
  new_ring(0, 32);

  eu_desc_t t = bfp_job(5, 3, 300, 40, BFP_PAGE - 48, 0, 0);
  t.snap_en   = 1;
  t.combine   = EU_COMBINE_OR;
  layout_t l  = layout_for(&t);
  bfp_scene(&s, &t, 1500, 12, 6000);
  fill_doppler_inputs(&t, &s, EU_WIN_HANN, l.lo, l.hi);
  unsigned found = dry_records(&t, rec, 256, NULL);
  bfp_require(found >= 6, "error job with fewer than six records");
  add_planned(&t, EU_PLAN_NONE);

  const unsigned D = dsize(&t), C = t.chan, last = t.range_start + t.range_count - 1;
  for (unsigned e = 0; e < 7; e++) {
    eu_desc_t d = sweep_copy(&t);
    uint64_t  addr;
    int       write = e < 4;
    unsigned  plan  = EU_PLAN_NONE, i;
    switch (e) {
      case 0: addr = eu_dc_addr(&d, 0, d.range_start, 0); break;
      case 1:
        addr = eu_dc_addr(&d, 1, d.range_start + 5, D / 2);
        plan = PLAN_ERR_WRITES + EU_ACC_DC;
        break;
      case 2:
        addr = bfp_split_beat(&d);
        bfp_require(addr != 0, "no half-line across a 4-KB boundary");
        plan = PLAN_ERR_WRITES + EU_ACC_DC;
        break;
      case 3: addr = eu_dc_addr(&d, C - 1, last, D - 2); break;
      case 4:
        i    = bfp_gather_record(&d, rec, found, 0, 0, 0, 0);
        addr = eu_dc_addr(&d, 0, EU_REC_RANGE(rec[i][0]), EU_REC_DOPPLER(rec[i][0]));
        break;
      case 5:
        i    = bfp_gather_record(&d, rec, found, 1, 1, C - 1, 0);
        addr = eu_dc_addr(&d, C - 1, EU_REC_RANGE(rec[i][0]), EU_REC_DOPPLER(rec[i][0]));
        break;
      default:
        i    = bfp_gather_record(&d, rec, found, found / 2, -1, 1, 0);
        addr = eu_dc_addr(&d, 1, EU_REC_RANGE(rec[i][0]), EU_REC_DOPPLER(rec[i][0]));
        break;
    }
    add_planned(&d, plan);
    add_inject(addr, write, 2 + (e & 1));
    printf("%s: descriptor %u, %s error %u at %010llx\n", S.name, S.ring[0].count - 1,
           write ? "Doppler-cube write" : "gather read", 2 + (e & 1), (unsigned long long)addr);

    eu_desc_t next = sweep_copy(&t);
    add_planned(&next, EU_PLAN_NONE);
  }
  S.step            = 1;
  S.explicit_status = 1;
  set_knob("step", 1);
  set_knob("rd_lat_min", 40);
  set_knob("rd_lat_max", 120);
  set_knob("wr_lat_min", 100);
  set_knob("wr_lat_max", 300);
  B.need_split = 1;
  bfp_post_on();
}

/* Reset with compressed Doppler-cube writes in flight, then the same ring */
static void case_bfp_reset(void) {
  eu_scene_t s;
  bfp_reset();
  new_ring(0, 4);
  eu_desc_t d = bfp_job(6, 4, 20, 48, -1, 1, 0);
  d.snap_en   = 1;
  d.combine   = EU_COMBINE_OR;
  bfp_scene(&s, &d, 1500, 8, 6000);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, 20, 68);
  add_job(0, &d);

  S.ring[1]       = S.ring[0];
  S.ring[1].count = 0;
  S.phases        = 2;
  add_job(1, &d);
  S.work *= 2;
  set_knob("reset_dc_writes", 40 + pick(200));
  bfp_post_on();
}

/* ===========================================================================
 * Throughput and write bytes
 * =========================================================================== */

/* The 256 x 128 x 16 job without DC_BFP, then with it. The counters hold the
 * second Doppler pass, and the testbench counts the Doppler-cube bytes of both. */
static void perf_bfp(unsigned rs) {
  eu_scene_t s;
  bfp_reset();
  new_ring(0, 4);
  eu_desc_t d = job_default(7, 16, rs, 256);
  set_cfar(&d.dcfar, EU_MODE_CA, 16, 2, 0, 1, ca_scale(16, 1e-3));
  set_cfar(&d.rcfar, EU_MODE_CA, 16, 2, 0, 1, ca_scale(16, 1e-3));
  d.nci_shift = 4;
  layout_t l  = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 12);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  bfp_add(&d, 0);

  eu_desc_t b = d;
  bfp_convert(&b, -1, 0);
  b.rec_base = alloc(16ull * (l.records + 1));
  bfp_add(&b, 0);

  set_knob("perf", 1);
  set_knob("perf_samples", 256ll * 128 * 16);
  set_knob("perf_rows", 16);
  set_knob("rd_lat_min", 120);
  set_knob("rd_lat_max", 200);
  set_knob("stall_pct", 10);
  set_knob("bfp_bytes", 4ll * 256 * 128 * 16);
  bfp_post_on();
}

static void case_perf_bfp_aligned(void) { perf_bfp(0); }
static void case_perf_bfp_unaligned(void) { perf_bfp(237); }
