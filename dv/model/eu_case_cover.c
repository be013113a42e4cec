/* =============================================================================
 * eu_case_cover.c : range-pass configuration cross and phase aborts
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, whose case state it shares. */

/* ===========================================================================
 * Range pass: mode x edge policy x combine
 * =========================================================================== */

/* Every range mode under both edge policies and all four combine rules, as
 * small jobs of one channel. The ordered modes take the ranks of edge_jobs. */
static void range_cross(unsigned pass) {
  eu_scene_t s;
  const struct {
    unsigned mode, p, g, nlog2, k, ke;
  } cfg[] = {{EU_MODE_CA, 8, 2, 0, 1, 1},  {EU_MODE_GO, 6, 1, 0, 1, 1},
             {EU_MODE_SO, 6, 1, 0, 1, 1},  {EU_MODE_OS, 8, 2, 0, 12, 6},
             {EU_MODE_CM, 8, 0, 0, 10, 5}, {EU_MODE_SUM, 8, 2, 1, 6, 3}};
  new_ring(0, 64);
  for (unsigned n = 0; n < 48; n++) {
    unsigned  mode    = n % 6;
    unsigned  edge    = (n / 6) % 2;
    unsigned  combine = n / 12;
    unsigned  count   = 24 + (n * 7) % 17;
    eu_desc_t d       = job_default(5, 1, 16 + 40 * (n % 24), count);
    d.pass            = pass;
    d.edge            = edge;
    d.combine         = combine;
    d.peak_en         = (n / 3) & 1;
    double sc         = ca_scale(cfg[mode].p, 1e-3);
    if (cfg[mode].mode == EU_MODE_OS) sc = 6.0;
    if (cfg[mode].mode == EU_MODE_CM || cfg[mode].mode == EU_MODE_SUM)
      sc = 8.0 / cfg[mode].k / (1u << cfg[mode].nlog2);
    set_cfar(&d.rcfar, cfg[mode].mode, cfg[mode].p, cfg[mode].g, cfg[mode].nlog2, cfg[mode].k, sc);
    eu_scale(cfg[mode].mode <= EU_MODE_SO ? sc * 2.2 : sc * 1.7, &d.edge_m, &d.edge_e);
    d.edge_k   = cfg[mode].ke;
    layout_t l = layout_for(&d);
    place(&d, &l);
    unsigned lo = d.range_start, hi = lo + d.range_count;
    if (pass == EU_PASS_RANGE) {
      eu_scene_init(&s, 20000);
      eu_scene_target(&s, lo, 3, 400000);
      eu_scene_target(&s, lo + 5, 12, 300000);
      eu_scene_target(&s, hi - 1, 20, 350000);
      eu_scene_target(&s, hi - 7, 27, 250000);
      eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.2, 0, 0);
    } else {
      standard_scene(&s, &d, 1500, 5);
      eu_scene_target(&s, lo, 4, 6000);
      eu_scene_target(&s, hi - 1, 21, 7000);
      fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
    }
    add_job(0, &d);
  }
}

static void case_range_cross(void) { range_cross(EU_PASS_RANGE); }
static void case_range_cross_both(void) { range_cross(EU_PASS_BOTH); }

/* ===========================================================================
 * Aborts and errors in short sequencer phases
 * =========================================================================== */

/* Testbench variants, one nibble per descriptor in the knobs variants_lo
 * (descriptors 0 to 15) and variants_hi (16 to 31), as in tb_top.sv */
#define VAR_FETCH_CMD   1
#define VAR_FETCH_END   2 /* 2 to 5: ABORT 0 to 3 cycles after the last fetch beat */
#define VAR_DRAIN_ABORT 7
#define VAR_DRAIN_ERR   8
#define VAR_FLUSH_RDERR 9
#define VAR_CPL_CMD     10
#define VAR_CPL_DATA    11
#define VAR_SNAP_HOLD   12

static void set_variant(unsigned n, unsigned variant) {
  const char *key  = n < 16 ? "variants_lo" : "variants_hi";
  uint64_t    bits = (uint64_t)eu_case_knob(key);
  bits &= ~(0xFull << (4 * (n % 16)));
  bits |= (uint64_t)variant << (4 * (n % 16));
  set_knob(key, (int64_t)bits);
}

/* Range-only job with a few records, so its writes fit in flight */
static eu_desc_t few_records_job(unsigned rs, unsigned *records) {
  eu_scene_t s;
  uint32_t   rec[64][4];
  eu_desc_t  d = job_default(5, 2, rs, 40);
  d.pass       = EU_PASS_RANGE;
  d.peak_en    = 1;
  d.combine    = EU_COMBINE_RANGE;
  set_cfar(&d.rcfar, EU_MODE_CA, 8, 2, 0, 1, ca_scale(8, 1e-6));
  layout_t l   = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 3000);
  eu_scene_target(&s, rs + 6, 4, 300000);
  eu_scene_target(&s, rs + 17, 11, 250000);
  eu_scene_target(&s, rs + 29, 23, 400000);
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.0, 0, 0);
  *records = dry_records(&d, rec, 64, NULL);
  if (*records < 2 || *records > 12) {
    fprintf(stderr, "%s: %u records in the range-only job at %u, expected 2 to 12\n", S.name,
            *records, rs);
    abort();
  }
  return d;
}

static void add_variant(const eu_desc_t *d, unsigned plan, unsigned variant) {
  unsigned n       = add_job(0, d);
  S.job[0][n].plan = plan;
  set_variant(n, variant);
}

static void case_abort_states(void) {
  unsigned records;
  new_ring(0, 32);

  /* fetch span measured on the first descriptor */
  eu_desc_t d = few_records_job(20, &records);
  add_variant(&d, EU_PLAN_NONE, 0);

  /* descriptor read address held, then ABORT just after the last fetch beat */
  /* Four cycles after the beat the job has started, so the sweep ends at three. */
  for (unsigned v = 0; v < 5; v++) {
    d = few_records_job(80 + 60 * v, &records);
    add_variant(&d, EU_PLAN_FETCH, VAR_FETCH_CMD + v);
  }

  /* range pass drained with its responses held */
  d = few_records_job(460, &records);
  add_variant(&d, EU_PLAN_RANGE, VAR_DRAIN_ABORT);
  d = few_records_job(520, &records);
  add_variant(&d, EU_PLAN_NONE, VAR_DRAIN_ERR);
  add_inject(d.rec_base + 16ull * (records - 1), 1, 2);

  /* cube read outstanding at the abort answered with DECERR */
  d                 = flow_job(600);
  uint64_t cube_err = d.cube_base + 2ull * d.cube_chan_stride + 20ull * d.cube_chirp_stride +
                      4ull * (d.range_start + 16);
  add_variant(&d, EU_PLAN_NONE, VAR_FLUSH_RDERR);
  add_inject(cube_err, 0, 3);
  set_knob("read_err_addr", (int64_t)(cube_err & ~15ull & EU_MEM_ADDR_MASK));

  /* completion address presented, then completion data presented */
  d = few_records_job(680, &records);
  add_variant(&d, EU_PLAN_AFTER_CPL, VAR_CPL_CMD);
  d = few_records_job(740, &records);
  add_variant(&d, EU_PLAN_AFTER_CPL, VAR_CPL_DATA);

  /* the next descriptor runs as if nothing had happened */
  d = flow_job(800);
  add_variant(&d, EU_PLAN_NONE, 0);

  S.step            = 1;
  S.explicit_status = 1;
  set_knob("step", 1);
  set_knob("rd_lat_min", 60);
  set_knob("rd_lat_max", 60);
  set_knob("wr_lat_min", 40);
  set_knob("wr_lat_max", 120);
  set_knob("stall_pct", 0);
}

/* Snapshot writes held while the gathers of a 192-channel job go on */
static void case_snap_hold(void) {
  eu_scene_t s;
  new_ring(0, 4);
  eu_desc_t d = job_default(5, 192, 500, 40);
  d.pass      = EU_PASS_RANGE;
  d.peak_en   = 0;
  d.combine   = EU_COMBINE_OR;
  d.snap_en   = 1;
  layout_t l  = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 3000);
  eu_scene_random(&s, &S.rng, l.lo, l.hi, 32, 20, 50000, 300000);
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.002, 0, 0);
  fill_dc(&d);
  add_variant(&d, EU_PLAN_NONE, VAR_SNAP_HOLD);

  d = flow_job(100);
  add_variant(&d, EU_PLAN_NONE, 0);

  S.step = 1;
  set_knob("step", 1);
}
