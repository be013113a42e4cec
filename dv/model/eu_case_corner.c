/* =============================================================================
 * eu_case_corner.c : corner cases, frame job and window-load case
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, whose case state it shares. */

/* Plans of the stepped ring beyond those of eu_case.h, plus an access tag */
#define PLAN_ABORT_WRITES 16
#define PLAN_ERR_WRITES   32

#define CORNER_JOBS       16
#define FRAME_MS_LIMIT    16.0
#define WIN_LOAD_LIMIT    600

typedef enum {
  CHECK_NONE = 0,
  CHECK_SUM_KP,
  CHECK_SUM,
  CHECK_RANK
} tie_kind_t;

typedef struct {
  unsigned   job;
  tie_kind_t kind;
  unsigned   tag;
  uint32_t   found;
  uint32_t   limit;
  uint32_t   split[2][4];
} corner_job_t;

static struct {
  corner_job_t job[CORNER_JOBS];
  unsigned     jobs;
} C;

static corner_job_t *corner_add(unsigned job) {
  corner_job_t *c = &C.job[C.jobs++];
  memset(c, 0, sizeof(*c));
  c->job = job;
  return c;
}

static uint32_t pm_cell(const eu_mem_t *mem, const eu_desc_t *d, unsigned k, unsigned r) {
  return eu_mem_rd32(mem, d->pm_base + (uint64_t)k * d->pm_row_stride + 4ull * r);
}

static uint64_t rec_z(const uint32_t w[4]) { return w[2] | ((uint64_t)(w[3] & 0x3F) << 32); }

static void read_record(const eu_mem_t *mem, const eu_desc_t *d, uint32_t i, uint32_t w[4]) {
  for (unsigned j = 0; j < 4; j++) w[j] = eu_mem_rd32(mem, d->rec_base + 16ull * i + 4 * j);
}

/* ===========================================================================
 * Doppler windows across bin 0
 * =========================================================================== */

/* Doppler decisions near bin 0 that a window without the wrap would change.
 * The missing cells are read as zero for the comparison. Every such CUT must
 * carry the wrapped decision in the DUT power map. */
static int wrap_sensitive(const job_t *j, unsigned *sensitive, unsigned *wrong) {
  const eu_desc_t     *d = &j->desc;
  const eu_cfar_cfg_t *f = &d->dcfar;
  unsigned             dn = dsize(d), w = f->p + f->g;
  uint32_t             line[512], lead[2][64], lag[2][64];
  *sensitive = *wrong = 0;
  for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++) {
    for (unsigned k = 0; k < dn; k++) line[k] = pm_cell(S.dut, d, k, r) & 0x7FFFFFFFu;
    for (unsigned k = 0; k < dn; k++) {
      if (k >= w && k + w < dn) continue;
      for (unsigned x = 0; x < f->p; x++) {
        int a = (int)k - (int)w + (int)x, b = (int)k + (int)f->g + 1 + (int)x;
        lead[0][x] = line[(a + (int)dn) % (int)dn];
        lag[0][x]  = line[b % (int)dn];
        lead[1][x] = a < 0 ? 0 : line[a];
        lag[1][x]  = b >= (int)dn ? 0 : line[b];
      }
      int wrapped = eu_cfar_decide(line[k], eu_cfar_stat(f->mode, f->k, f->nlog2, lead[0], lag[0], f->p),
                                   f->m, f->e);
      int flat = eu_cfar_decide(line[k], eu_cfar_stat(f->mode, f->k, f->nlog2, lead[1], lag[1], f->p),
                                f->m, f->e);
      if (wrapped == flat) continue;
      (*sensitive)++;
      *wrong += (int)((pm_cell(S.dut, d, k, r) >> 31) & 1) != wrapped;
    }
  }
  return *sensitive == 0 || *wrong != 0;
}

static int post_doppler_wrap(void) {
  int errors = 0;
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    unsigned sensitive, wrong;
    int      bad = wrap_sensitive(&S.job[0][n], &sensitive, &wrong);
    printf("%s descriptor %u: %u Doppler decisions near bin 0 change without the wrap, %u of them "
           "differ from the wrapped decision in the DUT power map\n",
           bad ? "ERROR: wrap:" : "wrap:", S.job[0][n].slot, sensitive, wrong);
    errors += bad;
  }
  for (unsigned n = 0; n < S.needs; n++) {
    const job_t     *j = &S.job[0][S.need[n].job];
    const eu_desc_t *d = &j->desc;
    unsigned         k = S.need[n].k, r = S.need[n].r, dn = dsize(d);
    unsigned         w = d->dcfar.p + d->dcfar.g;
    uint32_t         count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    uint32_t         word = pm_cell(S.dut, d, k, r), peak = 0;
    for (unsigned m = 0; m < dn; m++) {
      uint32_t v = pm_cell(S.dut, d, m, r) & 0x7FFFFFFFu;
      if (m != k && v > peak) peak = v;
    }
    int wraps    = k < w || k + w >= dn;
    int at_bin   = (word & 0x7FFFFFFFu) > peak;
    int flagged  = (word >> 31) & 1;
    int in_dut   = 0, in_model = 0;
    for (uint32_t i = 0; i < count; i++) {
      uint32_t rw[4];
      read_record(S.dut, d, i, rw);
      if (EU_REC_DOPPLER(rw[0]) == k && EU_REC_RANGE(rw[0]) == r && (rw[0] & EU_REC_DFLAG)) in_dut = 1;
    }
    for (uint32_t i = 0; i < j->model_records; i++) {
      uint32_t rw[4];
      read_record(S.exp, d, i, rw);
      if (EU_REC_DOPPLER(rw[0]) == k && EU_REC_RANGE(rw[0]) == r && (rw[0] & EU_REC_DFLAG)) in_model = 1;
    }
    int ok = wraps && at_bin && flagged && in_dut && in_model;
    printf("%s descriptor %u D %u %s P %u G %u: target k=%u r=%u, window wraps %d, peak of its "
           "line %d, Doppler decision %d, DUT record %d, model record %d\n",
           ok ? "wrap:" : "ERROR: wrap:", j->slot, dn, d->dcfar.mode == EU_MODE_CA ? "CA" : "OS",
           d->dcfar.p, d->dcfar.g, k, r, wraps, at_bin, flagged, in_dut, in_model);
    errors += !ok;
  }
  return errors;
}

static void wrap_job(unsigned log2d, unsigned chan, unsigned rs, unsigned mode, unsigned p,
                     unsigned g) {
  eu_scene_t s;
  unsigned   dn = 1u << log2d, rc = 32;
  eu_desc_t  d  = job_default(log2d, chan, rs, rc);
  d.combine     = EU_COMBINE_DOPPLER;
  if (mode == EU_MODE_CA) set_cfar(&d.dcfar, EU_MODE_CA, p, g, 0, 1, ca_scale(p, 1e-3));
  else set_cfar(&d.dcfar, EU_MODE_OS, p, g, 0, 3 * p / 2, os_scale(p, 3 * p / 2, 1e-3));
  layout_t l = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 1500);
  const unsigned bins[4] = {0, 1, dn - 2, dn - 1};
  for (unsigned t = 0; t < 4; t++) eu_scene_target(&s, rs + 2 + 6 * t, bins[t], 5000);

  /* A target at bin 1 hidden by interferers that only the wrapped leading
   * side sees */
  eu_scene_target(&s, rs + 27, 1, 5000);
  if (mode == EU_MODE_CA) {
    eu_scene_target(&s, rs + 27, dn - g - p / 2, log2d == 5 ? 8000 : 15000);
  } else if (log2d == 5) {
    for (unsigned b = g + 1; b + 1 < p + g; b += 3) eu_scene_target(&s, rs + 27, dn - b, 5000);
  }
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  unsigned job = add_job(0, &d);
  for (unsigned t = 0; t < 4; t++) S.need[S.needs++] = (cell_t){job, bins[t], rs + 2 + 6 * t, 1};
}

static void case_doppler_wrap(void) {
  new_ring(0, 8);
  wrap_job(5, 4, 60, EU_MODE_CA, 8, 2);
  wrap_job(5, 4, 130, EU_MODE_OS, 8, 2);
  wrap_job(9, 2, 300, EU_MODE_CA, 32, 4);
  wrap_job(9, 2, 400, EU_MODE_OS, 32, 4);
  S.post = post_doppler_wrap;
}

/* ===========================================================================
 * Equal group sums and tied ranks
 * =========================================================================== */

static int cmp_u32(const void *a, const void *b) {
  uint32_t x = *(const uint32_t *)a, y = *(const uint32_t *)b;
  return x < y ? -1 : x > y;
}

static int cmp_u64v(const void *a, const void *b) {
  uint64_t x = *(const uint64_t *)a, y = *(const uint64_t *)b;
  return x < y ? -1 : x > y;
}

/* Ties of the two-sided CUTs of one input map, counted from the inputs */
static int post_ties(void) {
  int errors = 0;
  for (unsigned c = 0; c < C.jobs; c++) {
    const corner_job_t  *cj = &C.job[c];
    const job_t         *j  = &S.job[0][cj->job];
    const eu_desc_t     *d  = &j->desc;
    const eu_cfar_cfg_t *f  = &d->rcfar;
    unsigned             p = f->p, g = f->g, w = p + g, n = 1u << f->nlog2, groups = p / n;
    unsigned             rc = d->range_count, dn = dsize(d);
    uint64_t             cuts = 0, same = 0, across = 0, rank_ties = 0;

    for (unsigned k = 0; k < dn; k++) {
      for (unsigned i = w; i + w < rc; i++) {
        uint32_t cell[2][64];
        for (unsigned x = 0; x < p; x++) {
          cell[0][x] = pm_cell(S.init, d, k, d->range_start + i - w + x) & 0x7FFFFFFFu;
          cell[1][x] = pm_cell(S.init, d, k, d->range_start + i + g + 1 + x) & 0x7FFFFFFFu;
        }
        cuts++;
        if (cj->kind == CHECK_RANK) {
          /* the K-th smallest is tied, and its value sits on both sides */
          uint32_t all[128];
          int      side[2] = {0, 0};
          memcpy(all, cell[0], 4 * p);
          memcpy(all + p, cell[1], 4 * p);
          qsort(all, 2 * p, 4, cmp_u32);
          uint32_t v    = all[f->k - 1];
          int      tied = (f->k >= 2 && all[f->k - 2] == v) || (f->k < 2 * p && all[f->k] == v);
          for (unsigned x = 0; x < p; x++) {
            side[0] |= cell[0][x] == v;
            side[1] |= cell[1][x] == v;
          }
          rank_ties += tied && side[0] && side[1];
          continue;
        }
        uint64_t sum[2][64];
        int      same_here = 0, across_here = 0;
        for (unsigned s = 0; s < 2; s++)
          for (unsigned q = 0; q < groups; q++) {
            sum[s][q] = 0;
            for (unsigned x = 0; x < n; x++) sum[s][q] += cell[s][q * n + x];
          }
        for (unsigned s = 0; s < 2; s++)
          for (unsigned a = 0; a < groups; a++)
            for (unsigned b = a + 1; b < groups; b++) same_here |= sum[s][a] == sum[s][b];
        for (unsigned a = 0; a < groups; a++)
          for (unsigned b = 0; b < groups; b++) across_here |= sum[0][a] == sum[1][b];
        same += same_here;
        across += across_here;
        /* the K-th smallest group sum is tied */
        uint64_t all[128];
        memcpy(all, sum[0], 8 * groups);
        memcpy(all + groups, sum[1], 8 * groups);
        qsort(all, 2 * groups, 8, cmp_u64v);
        uint64_t v = all[f->k - 1];
        rank_ties += (f->k >= 2 && all[f->k - 2] == v) || (f->k < 2 * groups && all[f->k] == v);
      }
    }

    /* With K = p the statistic is the CA sum, checked on the DUT records */
    uint32_t count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    unsigned ca_checked = 0, ca_bad = 0;
    if (cj->kind == CHECK_SUM_KP) {
      for (uint32_t i = 0; i < count; i++) {
        uint32_t rw[4];
        read_record(S.dut, d, i, rw);
        unsigned k = EU_REC_DOPPLER(rw[0]), idx = EU_REC_RANGE(rw[0]) - d->range_start;
        int      lead = idx >= w || !d->edge, lag = idx + w < rc || !d->edge;
        if (!d->edge && (idx < w || idx + w >= rc)) continue;
        uint64_t z = 0;
        for (unsigned x = 0; x < p; x++) {
          if (lead) z += pm_cell(S.init, d, k, d->range_start + idx - w + x) & 0x7FFFFFFFu;
          if (lag) z += pm_cell(S.init, d, k, d->range_start + idx + g + 1 + x) & 0x7FFFFFFFu;
        }
        ca_checked++;
        if (z != rec_z(rw)) {
          if (ca_bad < 4)
            printf("ERROR: ties descriptor %u record %u k=%u r=%u: Z %llu, CA sum %llu\n", j->slot,
                   i, k, idx + d->range_start, (unsigned long long)rec_z(rw),
                   (unsigned long long)z);
          ca_bad++;
        }
      }
    }

    int bad = count == 0 || ca_bad != 0;
    if (cj->kind == CHECK_RANK) {
      bad |= rank_ties * 2 < cuts;
      printf("%s descriptor %u %s P %u K %u edge %u: %llu two-sided CUTs, %llu with the K-th cell "
             "tied and its value on both sides, %u records\n",
             bad ? "ERROR: ties" : "ties:", j->slot, f->mode == EU_MODE_OS ? "OS" : "CM", p, f->k,
             d->edge, (unsigned long long)cuts, (unsigned long long)rank_ties, count);
    } else {
      bad |= same * 10 < cuts || across * 10 < cuts;
      if (cj->kind == CHECK_SUM) bad |= rank_ties * 10 < cuts;
      if (cj->kind == CHECK_SUM_KP) bad |= ca_checked == 0;
      printf("%s descriptor %u SUM n %u P %u K %u edge %u: %llu two-sided CUTs, %llu with equal "
             "group sums on one side, %llu across the sides, %llu with the K-th sum tied, %u "
             "records, %u Z checked against the CA sum\n",
             bad ? "ERROR: ties" : "ties:", j->slot, n, p, f->k, d->edge, (unsigned long long)cuts,
             (unsigned long long)same, (unsigned long long)across, (unsigned long long)rank_ties,
             count, ca_checked);
    }
    errors += bad;
  }
  return errors;
}

/* Cells of one, two or three quanta, with one strong cell per Doppler row */
static void tie_job(unsigned mode, unsigned p, unsigned g, unsigned nlog2, unsigned k,
                    double scale, unsigned edge, unsigned ke, tie_kind_t kind) {
  const uint32_t q = 4096;
  eu_desc_t      d = job_default(5, 1, 40 + 90 * C.jobs, 96);
  d.pass         = EU_PASS_RANGE;
  d.peak_en      = C.jobs & 1;
  d.combine      = (C.jobs % 3 == 2) ? EU_COMBINE_AND : EU_COMBINE_RANGE;
  d.edge         = edge;
  set_cfar(&d.rcfar, mode, p, g, nlog2, k, scale);
  eu_scale(scale * 1.3, &d.edge_m, &d.edge_e);
  d.edge_k   = ke;
  layout_t l = layout_for(&d);
  place(&d, &l);
  for (unsigned row = 0; row < dsize(&d); row++) {
    unsigned strong = l.lo + eu_rng_below(&S.rng, d.range_count);
    for (unsigned r = l.lo; r < l.hi; r++) {
      uint32_t v    = q * (1 + eu_rng_below(&S.rng, 3));
      uint32_t flag = eu_rng_below(&S.rng, 2);
      if (r == strong) {
        v    = q * (30 + eu_rng_below(&S.rng, 20));
        flag = 1;
      }
      eu_mem_wr32(S.init, d.pm_base + (uint64_t)row * d.pm_row_stride + 4ull * r, v | flag << 31);
    }
  }
  corner_job_t *c = corner_add(add_job(0, &d));
  c->kind         = kind;
}

static void case_tie_sums(void) {
  new_ring(0, 16);
  /* K = p for n = 2, 4 and 8, one of them one-sided at the edges */
  tie_job(EU_MODE_SUM, 8, 2, 1, 8, 4.0 / 16, 0, 1, CHECK_SUM_KP);
  tie_job(EU_MODE_SUM, 16, 2, 2, 8, 4.0 / 32, 1, 4, CHECK_SUM_KP);
  tie_job(EU_MODE_SUM, 32, 1, 3, 8, 4.0 / 64, 0, 1, CHECK_SUM_KP);
  /* K below p, where the tie decides which sums are kept */
  tie_job(EU_MODE_SUM, 8, 2, 1, 5, 0.4 / 2, 0, 1, CHECK_SUM);
  tie_job(EU_MODE_SUM, 16, 0, 2, 5, 0.4 / 4, 0, 1, CHECK_SUM);
  tie_job(EU_MODE_SUM, 32, 2, 3, 5, 0.4 / 8, 1, 2, CHECK_SUM);
  /* ordered statistic and censored mean on tied cells */
  tie_job(EU_MODE_OS, 16, 2, 0, 24, 3.0, 1, 12, CHECK_RANK);
  tie_job(EU_MODE_OS, 16, 1, 0, 32, 2.5, 0, 1, CHECK_RANK);
  tie_job(EU_MODE_CM, 16, 2, 0, 20, 4.0 / 20, 0, 1, CHECK_RANK);
  tie_job(EU_MODE_CM, 16, 2, 0, 32, 4.0 / 32, 1, 16, CHECK_RANK);
  S.post = post_ties;
}

/* ===========================================================================
 * Record overflow inside a tile row
 * =========================================================================== */

static int post_overflow_tile(void) {
  int errors = 0;
  for (unsigned c = 0; c < C.jobs; c++) {
    const corner_job_t *cj = &C.job[c];
    const job_t        *j  = &S.job[0][cj->job];
    const eu_desc_t    *d  = &j->desc;
    uint32_t            cpl     = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_WORD);
    uint32_t            count   = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    uint32_t            dropped = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_DROPPED);
    uint32_t            last[4];
    read_record(S.dut, d, cj->limit - 1, last);
    unsigned k0 = EU_REC_DOPPLER(cj->split[0][0]), r0 = EU_REC_RANGE(cj->split[0][0]);
    unsigned k1 = EU_REC_DOPPLER(cj->split[1][0]), r1 = EU_REC_RANGE(cj->split[1][0]);
    int      inside = k0 == k1 && (r0 - d->range_start) / 16 == (r1 - d->range_start) / 16;
    /* the snapshot bit is not in the dry run's records */
    int same = (last[0] & ~EU_REC_SNAP) == cj->split[0][0] && last[1] == cj->split[0][1] &&
               last[2] == cj->split[0][2] && last[3] == cj->split[0][3];
    int bad = !(cpl & EU_CPL_OVERFLOW) || count != cj->limit || dropped != cj->found - cj->limit ||
              !same || !inside;
    printf("%s descriptor %u snapshots %u: limit %u of %u detections, last record k=%u r=%u, first "
           "dropped k=%u r=%u (tile row %u), DUT OVERFLOW %u REC_COUNT %u DROPPED %u (expected %u)\n",
           bad ? "ERROR: overflow" : "overflow:", j->slot, d->snap_en, cj->limit, cj->found, k0, r0,
           k1, r1, (r1 - d->range_start) / 16, (cpl & EU_CPL_OVERFLOW) ? 1 : 0, count, dropped,
           cj->found - cj->limit);
    errors += bad;
  }
  return errors;
}

static void overflow_tile_job(unsigned log2d, unsigned chan, unsigned rs, unsigned rc, int snap) {
  eu_scene_t s;
  uint32_t   rec[1024][4];
  eu_desc_t  d = job_default(log2d, chan, rs, rc);
  d.peak_en    = 0;
  d.combine    = EU_COMBINE_OR;
  d.snap_en    = snap;
  set_cfar(&d.dcfar, EU_MODE_CA, 8, 2, 0, 1, ca_scale(8, 2e-2));
  layout_t l = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 1500);
  eu_scene_random(&s, &S.rng, l.lo, l.hi, dsize(&d), 24, 3000, 7000);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  unsigned found = dry_records(&d, rec, 1024, NULL);

  /* the last kept and the first dropped detection share a row and a tile */
  unsigned limit = 0;
  for (unsigned i = found / 3; i + 1 < found && i < 1024; i++) {
    if (EU_REC_DOPPLER(rec[i - 1][0]) == EU_REC_DOPPLER(rec[i][0]) &&
        (EU_REC_RANGE(rec[i - 1][0]) - rs) / 16 == (EU_REC_RANGE(rec[i][0]) - rs) / 16) {
      limit = i;
      break;
    }
  }
  if (limit == 0) {
    fprintf(stderr, "overflow_tile: no split inside a tile row (%u detections)\n", found);
    abort();
  }
  d.rec_limit     = limit;
  corner_job_t *c = corner_add(add_job(0, &d));
  c->found        = found;
  c->limit        = limit;
  memcpy(c->split[0], rec[limit - 1], sizeof(c->split[0]));
  memcpy(c->split[1], rec[limit], sizeof(c->split[1]));
}

static void case_overflow_tile(void) {
  new_ring(0, 8);
  overflow_tile_job(5, 4, 128, 64, 0);
  overflow_tile_job(5, 5, 301, 48, 1);
  overflow_tile_job(6, 3, 517, 40, 0);
  overflow_tile_job(6, 7, 700, 40, 1);
  S.post = post_overflow_tile;
}

/* ===========================================================================
 * Abort or error with writes of one class outstanding
 * =========================================================================== */

static int post_writes(void) {
  int errors = 0;
  for (unsigned c = 0; c < C.jobs; c++) {
    const corner_job_t *cj = &C.job[c];
    const job_t        *j  = &S.job[0][cj->job];
    uint32_t            count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    int                 bad   = !j->placed;
    if ((cj->tag == EU_ACC_DC || cj->tag == EU_ACC_PM_WR) && count != 0) bad = 1;
    printf("%s descriptor %u, %s writes outstanding: placed %d, code %u, REC_COUNT %u\n",
           bad ? "ERROR: writes" : "writes:", j->slot, eu_acc_name[cj->tag], j->placed, j->code,
           count);
    errors += bad;
  }
  return errors;
}

/* Both passes, dense enough that Doppler-cube and power-map writes queue */
static eu_desc_t writes_doppler_job(unsigned rs) {
  eu_scene_t s;
  eu_desc_t  d = job_default(6, 6, rs, 48);
  layout_t   l = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 6);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  return d;
}

/* Range only, with detections in nearly every row */
static eu_desc_t writes_range_job(unsigned rs, unsigned chan, int snap, unsigned *found) {
  eu_scene_t s;
  uint32_t   rec[256][4];
  eu_desc_t  d = job_default(6, chan, rs, 48);
  d.pass       = EU_PASS_RANGE;
  d.peak_en    = 0;
  d.combine    = EU_COMBINE_OR;
  d.snap_en    = snap;
  layout_t l   = layout_for(&d);
  place(&d, &l);
  eu_scene_init(&s, 3000);
  eu_scene_random(&s, &S.rng, l.lo, l.hi, 64, 40, 50000, 300000);
  eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.02, 0, 0);
  if (snap) fill_dc(&d);
  *found = dry_records(&d, rec, 256, NULL);
  if (*found < 40) {
    fprintf(stderr, "%s: only %u detections in the range-only job\n", S.name, *found);
    abort();
  }
  return d;
}

static void writes_cases(int error) {
  const unsigned tags[4] = {EU_ACC_DC, EU_ACC_PM_WR, EU_ACC_REC, EU_ACC_SNAP};
  new_ring(0, 16);
  for (unsigned t = 0; t < 4; t++) {
    unsigned  rs = 60 + 110 * t, found = 0;
    eu_desc_t d  = t < 2 ? writes_doppler_job(rs) : writes_range_job(rs, 16, t == 3, &found);
    unsigned  plan = (error ? PLAN_ERR_WRITES : PLAN_ABORT_WRITES) + tags[t];
    unsigned  n    = add_job(0, &d);
    S.job[0][n].plan = plan;
    corner_job_t *c  = corner_add(n);
    c->tag           = tags[t];
    if (error) {
      switch (tags[t]) {
        case EU_ACC_DC:
          add_inject(d.dc_base + 3ull * d.dc_chan_stride + (uint64_t)(rs + 20) * d.dc_range_stride + 48,
                     1, 2);
          break;
        case EU_ACC_PM_WR:
          add_inject(d.pm_base + 37ull * d.pm_row_stride + 4ull * (rs + 19), 1, 3);
          break;
        case EU_ACC_REC: add_inject(d.rec_base + 16ull * (found / 2), 1, 2); break;
        default: add_inject(d.snap_base + (uint64_t)(found / 2) * d.snap_stride + 16, 1, 3); break;
      }
    }
    eu_desc_t next = flow_job(rs + 60);
    add_planned(&next, EU_PLAN_NONE);
  }
  S.post            = post_writes;
  S.step            = 1;
  S.explicit_status = 1;
  set_knob("step", 1);
  set_knob("wr_lat_min", 100);
  set_knob("wr_lat_max", 300);
}

static void case_abort_writes(void) { writes_cases(0); }
static void case_err_writes(void) { writes_cases(1); }

/* ===========================================================================
 * Window-table load time and the frame job
 * =========================================================================== */

static void case_win_load(void) {
  eu_scene_t s;
  new_ring(0, 2);
  eu_desc_t d = job_default(9, 1, 32, 16);
  layout_t  l = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 3);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);
  S.step = 1;
  set_knob("step", 1);
  set_knob("rd_lat_min", 200);
  set_knob("rd_lat_max", 200);
  set_knob("stall_pct", 0);
  set_knob("win_limit", WIN_LOAD_LIMIT);
}

static int post_frame(void) {
  const job_t *j       = &S.job[0][0];
  uint32_t     count   = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
  uint32_t     cpl     = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_WORD);
  int          bad     = EU_CPL_CODE(cpl) != EU_CODE_OK || count == 0 || count != j->model_records;
  printf("%s code %u, %u records (model %u)\n", bad ? "ERROR: frame:" : "frame:", EU_CPL_CODE(cpl),
         count, j->model_records);
  return bad;
}

/* One instance's quarter of a 1,024 x 256 x 192 frame, as one job */
static void case_frame(void) {
  eu_scene_t s;
  new_ring(0, 2);
  eu_desc_t d = job_default(8, 192, 256, 256);
  set_cfar(&d.dcfar, EU_MODE_CA, 16, 2, 0, 1, ca_scale(16, 1e-3));
  set_cfar(&d.rcfar, EU_MODE_OS, 16, 2, 0, 24, os_scale(16, 24, 1e-4));
  d.nci_shift = 4;
  layout_t l  = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 40);
  fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  add_job(0, &d);
  S.post = post_frame;
  set_knob("frame_ms_x100", (int64_t)(FRAME_MS_LIMIT * 100));
  set_knob("perf_samples", 256ll * 256 * 192);
  set_knob("rd_lat_min", 120);
  set_knob("rd_lat_max", 200);
  set_knob("stall_pct", 10);
}
