/* =============================================================================
 * eu_case_reduced.c : jobs within the limits of the reduced build
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, after the cases it borrows from.
 * Every valid job keeps to FFT_LOG2 6 and P 8, the limits of the reduced
 * build, so the cases run on either build. */

static void reduced_require(int ok, const char *what) {
  if (!ok) {
    fprintf(stderr, "%s: %s\n", S.name, what);
    abort();
  }
}

static int reduced_has_record(uint32_t (*rec)[4], unsigned count, unsigned r, unsigned k) {
  for (unsigned i = 0; i < count; i++)
    if (EU_REC_RANGE(rec[i][0]) == r && EU_REC_DOPPLER(rec[i][0]) == k) return 1;
  return 0;
}

static void reduced_describe(unsigned n, const eu_desc_t *d, const char *what) {
  printf("%s job %u: %s, pass %u, D %u, C %u, R %u from %u, Doppler mode %u P %u G %u, "
         "range mode %u P %u G %u, SNAP_EN %u, DC_BFP %u, ANG_EN %u, CM_EN %u, DAR_EN %u, rule %u\n",
         S.name, n, what, d->pass, dsize(d), d->chan, d->range_count, d->range_start, d->dcfar.mode,
         d->dcfar.p, d->dcfar.g, d->rcfar.mode, d->rcfar.p, d->rcfar.g, d->snap_en, d->dc_bfp,
         d->ang_en, d->cm_en, d->dar_en, eu_desc_validate(d));
}

/* Every valid job ends OK and every range pass gives records, so a match with
 * the model cannot come from jobs that did nothing */
static int reduced_post(void) {
  int errors = 0;
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    const job_t     *j     = &S.job[0][n];
    const eu_desc_t *d     = &j->desc;
    uint32_t         cpl   = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_WORD);
    uint32_t         count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    unsigned         rule  = eu_desc_validate(d);
    int              bad   = rule ? EU_CPL_CODE(cpl) != EU_CODE_CONFIG || EU_CPL_RULE(cpl) != rule
                                  : EU_CPL_CODE(cpl) != EU_CODE_OK ||
                                        ((d->pass & EU_PASS_RANGE) && count == 0);
    printf("%s%s job %u: CPL %08x, REC_COUNT %u, FFT_SAT %08x, NCI_SAT %08x\n", bad ? "ERROR: " : "",
           S.name, n, cpl, count, eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_FFT_SAT),
           eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_NCI_SAT));
    errors += bad;
  }
  return errors + (dar.wants ? post_dar() : 0);
}

/* ===========================================================================
 * One small job through both passes
 * =========================================================================== */

/* Sixteen range bins by D chirps of two channels, both CFARs CA with P = 4
 * and G = 1, a unity window and two targets on noise. Memory answers reads
 * after 20 to 60 cycles. */
static void reduced_small(unsigned log2d) {
  eu_scene_t s;
  uint32_t   rec[256][4];
  unsigned   D = 1u << log2d;
  dar_reset();
  new_ring(0, 4);

  eu_desc_t d   = job_default(log2d, 2, 0, 16);
  d.peak_en     = 0;
  d.combine     = EU_COMBINE_RANGE;
  d.stage_scale = 0x1F;
  d.nci_shift   = 4;
  set_cfar(&d.dcfar, EU_MODE_CA, 4, 1, 0, 1, ca_scale(4, 1e-2));
  set_cfar(&d.rcfar, EU_MODE_CA, 4, 1, 0, 1, ca_scale(4, 1e-2));
  layout_t l = layout_for(&d);
  place(&d, &l);

  eu_scene_init(&s, 1500);
  eu_scene_target(&s, 5, D / 4 - 1, 16000);
  eu_scene_target(&s, 11, D - 5, 24000);
  fill_doppler_inputs(&d, &s, EU_WIN_RECT, l.lo, l.hi);

  eu_job_res_t res;
  unsigned     found = dry_records(&d, rec, 256, &res);
  printf("%s: model gives %u records and FFT_SAT %u\n", S.name, found, res.fft_sat);
  reduced_require(reduced_has_record(rec, found, 5, D / 4 - 1) &&
                      reduced_has_record(rec, found, 11, D - 5),
                  "the model does not detect both targets");
  reduced_describe(add_job(0, &d), &d, "both passes");

  set_knob("rd_lat_min", 20);
  set_knob("rd_lat_max", 60);
  S.post = reduced_post;
}

static void case_reduced_ca(void) { reduced_small(5); }
static void case_reduced_ca_d64(void) { reduced_small(6); }

/* ===========================================================================
 * Ring of 256-byte descriptors
 * =========================================================================== */

/* Two-pass angle job at D with targets at chosen angles */
static eu_desc_t reduced_ang_job(unsigned log2d, unsigned chan, unsigned rs, unsigned rc,
                                 eu_grid_t *grid) {
  eu_ang_target_t target[8];
  eu_desc_t       d = job_default(log2d, chan, rs, rc);
  d.combine         = EU_COMBINE_OR;
  ang_set(&d, 3, 2, 1, 0x7F, 0x1F);
  layout_t l = layout_for(&d);
  ang_place(&d, &l);
  eu_grid_init(grid, &d, 2);
  eu_grid_errors(grid, &S.rng, 0.2, 0.4);
  eu_grid_table(S.init, grid, d.tbl_base);
  unsigned n = ang_targets(&d, target, 6, 900.0, 0);
  eu_gen_window(S.init, d.win_base, dsize(&d), EU_WIN_HANN);
  eu_gen_ang_cube(S.init, &S.rng, &d, grid, l.lo, l.hi, target, n, 300.0);
  return d;
}

/* Range-only job on a power map with targets, an edge and ties */
static eu_desc_t reduced_range_job(unsigned rs, unsigned rc, unsigned mode, unsigned p,
                                   unsigned g, unsigned nlog2, unsigned k, double scale) {
  eu_scene_t s;
  eu_desc_t  d = job_default(5, 1, rs, rc);
  d.pass       = EU_PASS_RANGE;
  set_cfar(&d.rcfar, mode, p, g, nlog2, k, scale);
  layout_t l = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 3000);
  s.quantum = 64;
  eu_scene_random(&s, &S.rng, l.lo, l.hi, 32, 10, 60000, 200000);
  eu_scene_cluster(&s, &S.rng, l.lo + rc / 2, 10, 4, 100000);
  s.edge_bin  = l.lo + rc / 3;
  s.edge_gain = 3.0;
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.3, 0, 0);
  return d;
}

static void case_reduced_ring(void) {
  eu_scene_t s;
  eu_grid_t  grid;
  unsigned   ranges[64], used = 0;
  dar_reset();
  bfp_reset();
  new_ring_sized(0, 32, EU_DESC_SIZE_LARGE);

  /* seven tile rows from an unaligned start, with snapshots */
  eu_desc_t d   = job_default(6, 3, 37, 100);
  d.snap_en     = 1;
  d.stage_scale = 0x3F;
  set_cfar(&d.rcfar, EU_MODE_OS, 8, 1, 0, 12, os_scale(8, 12, 1e-2));
  layout_t l    = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 8);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  reduced_describe(add_job(0, &d), &d, "tile rows and snapshots");

  /* compressed Doppler cube with Sum-n in both CFARs */
  d = bfp_job(5, 4, 300, 70, -1, 1, 0);
  d.snap_en = 1;
  set_cfar(&d.dcfar, EU_MODE_SUM, 8, 2, 3, 2, 0.25);
  set_cfar(&d.rcfar, EU_MODE_SUM, 8, 2, 2, 3, 0.3);
  bfp_scene(&s, &d, 1500, 6, 8000);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, d.range_start, d.range_start + d.range_count);
  reduced_describe(bfp_add(&d, 0), &d, "DC_BFP and Sum-n");

  /* angles at D = 64 with the Doppler CM mode */
  d = reduced_ang_job(6, 16, 420, 40, &grid);
  d.snap_en = 1;
  set_cfar(&d.dcfar, EU_MODE_CM, 8, 2, 0, 12, 0.35);
  reduced_describe(ang_add(0, &d), &d, "ANG_EN");

  /* clutter map with the Doppler OS mode at its largest rank */
  d = job_default(5, 2, 560, 48);
  d.combine = EU_COMBINE_OR;
  set_cfar(&d.dcfar, EU_MODE_OS, 8, 1, 0, 16, os_scale(8, 16, 1e-2));
  set_cfar(&d.rcfar, EU_MODE_GO, 8, 2, 0, 1, ca_scale(8, 1e-3));
  cm_set(&d, 2, 1, CM_ALPHA);
  l = layout_for(&d);
  place(&d, &l);
  cm_place(&d, 1, 0);
  cm_frame_inputs(&d, &l, 2, 1500.0, 1);
  cm_fill_in(&d, CM_ALPHA);
  reduced_describe(cm_add(0, &d), &d, "CM_EN");

  /* ambiguity resolution against a map of D = 64 */
  static const int folds[8] = {-1, -1, 0, 0, -1, 0, -1, 0};
  dar_pair_t pair = dar_pair(6, 6, 1, 20480, 700, 40, 0.0, 1);
  dar_pair_add(&pair, 8, "DAR_EN");
  dar_ranges(700, 740, ranges, 64);
  dar_targets(&pair, folds, 8, ranges, &used);
  dar_want_t *want = dar_want(pair.jb);
  want->min_hit    = 8;
  want->min_fold   = 4;
  want->edges      = 1;

  /* ordered range CFARs at P = 8 over ten tile rows */
  const struct {
    unsigned mode, g, nlog2, k;
    double   scale;
  } cfg[] = {{EU_MODE_OS, 2, 0, 12, 5.0},
             {EU_MODE_CM, 1, 0, 10, 0.35},
             {EU_MODE_SUM, 2, 3, 2, 0.25},
             {EU_MODE_SUM, 0, 1, 6, 0.3}};
  for (unsigned n = 0; n < sizeof(cfg) / sizeof(cfg[0]); n++) {
    d = reduced_range_job(100 + 170 * n, 160, cfg[n].mode, 8, cfg[n].g, cfg[n].nlog2, cfg[n].k,
                          cfg[n].scale);
    d.edge    = n & 1;
    d.peak_en = n >= 2;
    d.edge_k  = cfg[n].mode == EU_MODE_SUM ? 2 : 4;
    reduced_describe(add_job(0, &d), &d, "ordered range CFAR");
  }

  /* one past each size limit of the build */
  unsigned log2d_bad = eu_desc_log2d_max() + 1, p_bad = eu_desc_p_max() + 1;
  for (unsigned v = 0; v < 3; v++) {
    static const unsigned rule[3] = {2, 7, 10};
    d = job_default(5, 2, 900, 32);
    l = layout_for(&d);
    place(&d, &l);
    if (v == 0) d.log2d = log2d_bad;
    if (v == 1) d.dcfar.p = p_bad;
    if (v == 2) d.rcfar.p = p_bad;
    reduced_require(eu_desc_validate(&d) == rule[v], "a size limit gives another rule");
    reduced_describe(add_job(0, &d), &d, "past a size limit");
  }
  S.post = reduced_post;
}
