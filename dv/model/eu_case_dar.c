/* =============================================================================
 * eu_case_dar.c : Doppler ambiguity resolution across two jobs
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, whose case state it shares. */

#define DAR_REC_FOLD(w0)  ((int)EU_REC_DAR_FOLD(w0))
#define DAR_REC_HIT(w0)   (((w0) & EU_REC_DAR_HIT) != 0)
#define DAR_REC_MULTI(w0) (((w0) & EU_REC_DAR_MULTI) != 0)
#define DAR_REC_BITS      (0xFu << 10 | EU_REC_DAR_HIT | EU_REC_DAR_MULTI)

#define DAR_WANTS   32
#define DAR_PLANTS  512
#define DAR_ANY     (-100)
#define DAR_NOISE   3000.0
#define DAR_STRONG  400000u
#define DAR_ONE     16384u
#define DAR_RANDOM_RECORDS 48

/* ===========================================================================
 * Case state
 * =========================================================================== */

/* What the records of one job must show. The counts are minimums over the
 * DUT records, so a case meant to exercise a result fails without it. */
typedef struct {
  unsigned job;
  unsigned min_hit;
  unsigned min_fold;
  unsigned min_multi;
  unsigned min_tie;
  unsigned min_miss;
  int      edges;
} dar_want_t;

/* A read burst seen at the bus while a DAR job ran */
typedef struct {
  uint64_t addr;
  unsigned beats;
  unsigned job;
} dar_ar_t;

/* A record placed by the case, with its intended result */
typedef struct {
  unsigned job;
  unsigned k;
  unsigned r;
  int      fold;
  int      hit;
  int      multi;
  int      az;
  int      el;
} dar_plant_t;

static struct {
  dar_want_t  want[DAR_WANTS];
  unsigned    wants;
  dar_plant_t plant[DAR_PLANTS];
  unsigned    plants;
  unsigned    same[DAR_WANTS][2];
  unsigned    sames;
  unsigned    ring_hit;
  unsigned    ring_fold;
  dar_ar_t   *ar;
  unsigned    ars;
  unsigned    ar_room;
  unsigned    bursts;
  unsigned    running;
  int         scanned;
  int         active;
} dar;

static void dar_reset(void) {
  free(dar.ar);
  memset(&dar, 0, sizeof(dar));
}

static void dar_require(int ok, const char *what) {
  if (!ok) {
    fprintf(stderr, "%s: %s\n", S.name, what);
    abort();
  }
}

/* ===========================================================================
 * Arithmetic of the hypotheses
 * =========================================================================== */

static int dar_signed(unsigned k, unsigned db) { return k < db / 2 ? (int)k : (int)k - (int)db; }

/* n of the i-th hypothesis visited: 0, -1, +1, -2, +2, ..., -H/2 */
static int dar_order(unsigned i) { return i == 0 ? 0 : (i & 1) ? -(int)((i + 1) / 2) : (int)(i / 2); }

/* A bin of unfolded bin u: floor((u·ρ + 2^13) / 2^14), low DAR_LOG2D bits */
static unsigned dar_bin(int u, uint32_t ratio, unsigned log2da) {
  int64_t p = (int64_t)u * (int64_t)ratio + 8192;
  int64_t a = p >= 0 ? p / 16384 : -((-p + 16383) / 16384);
  return (unsigned)((uint64_t)a & ((1ull << log2da) - 1));
}

static unsigned dar_wrap_bin(int bin, unsigned da) { return (unsigned)(((bin % (int)da) + (int)da) % (int)da); }

/* Smallest circular distance between two hypotheses of one record, over
 * every Doppler bin of B */
static unsigned dar_spread(unsigned db, unsigned folds, uint32_t ratio, unsigned log2da) {
  unsigned h = 1u << folds, da = 1u << log2da, least = da;
  for (unsigned k = 0; k < db; k++) {
    int ks = dar_signed(k, db);
    for (int n = -(int)h / 2; n < (int)h / 2; n++)
      for (int m = n + 1; m < (int)h / 2; m++) {
        unsigned x = dar_bin(ks + n * (int)db, ratio, log2da);
        unsigned y = dar_bin(ks + m * (int)db, ratio, log2da);
        unsigned d = x > y ? x - y : y - x;
        if (da - d < d) d = da - d;
        if (d < least) least = d;
      }
  }
  return least;
}

typedef struct {
  int      fold;
  int      hit;
  int      multi;
  int      tie;
  unsigned scored;
} dar_out_t;

static uint64_t dar_cell_addr(const eu_desc_t *d, unsigned bin, unsigned r) {
  return (d->dar_pm_base + (uint64_t)bin * d->dar_row_stride + 4ull * r) & EU_MEM_ADDR_MASK;
}

/* Result of the record at (k, r) from the map words in mem */
static dar_out_t dar_eval(const eu_mem_t *mem, const eu_desc_t *d, unsigned k, unsigned r) {
  dar_out_t o    = {0, 0, 0, 0, 0};
  unsigned  h    = 1u << d->dar_folds, db = dsize(d), da = 1u << d->dar_log2d;
  int       ks   = dar_signed(k, db);
  int       have = 0;
  uint32_t  best = 0;
  for (unsigned i = 0; i < h; i++) {
    int      n     = dar_order(i);
    unsigned a     = dar_bin(ks + n * (int)db, d->dar_ratio, d->dar_log2d);
    int      hit   = 0;
    uint32_t score = 0;
    for (int off = -1; off <= 1; off++) {
      uint32_t w = eu_mem_rd32(mem, dar_cell_addr(d, dar_wrap_bin((int)a + off, da), r));
      if (!(w >> 31)) continue;
      if (!hit || (w & 0x7FFFFFFFu) > score) score = w & 0x7FFFFFFFu;
      hit = 1;
    }
    if (!hit) continue;
    o.scored++;
    if (have && score == best) o.tie = 1;
    if (!have || score > best) {
      best   = score;
      o.fold = n;
      o.tie  = 0;
      have   = 1;
    }
  }
  o.hit   = o.scored > 0;
  o.multi = o.scored > 1;
  return o;
}

/* ===========================================================================
 * Jobs and maps
 * =========================================================================== */

static void dar_set(eu_desc_t *b, unsigned folds, uint32_t ratio, const eu_desc_t *a) {
  b->desc_size      = EU_DESC_SIZE_LARGE;
  b->dar_en         = 1;
  b->dar_folds      = folds;
  b->dar_ratio      = ratio;
  b->dar_log2d      = a->log2d;
  b->dar_pm_base    = a->pm_base;
  b->dar_row_stride = a->pm_row_stride;
}

/* Job A over [lo, hi): a range-only job on a noise map whose Doppler flags
 * are the planted cells, and with flag_prob a sprinkle of weak ones */
static eu_desc_t dar_map_job(unsigned log2da, unsigned lo, unsigned hi, double flag_prob) {
  eu_scene_t s;
  eu_desc_t  a = job_default(log2da, 1, lo, hi - lo);
  a.pass       = EU_PASS_RANGE;
  a.combine    = EU_COMBINE_OR;
  layout_t l   = layout_for(&a);
  place(&a, &l);
  eu_scene_init(&s, DAR_NOISE);
  eu_gen_power_map(S.init, &S.rng, &a, lo, hi, &s, flag_prob, 0, 0);
  return a;
}

/* Job B: range-only, Doppler flags alone decide, so the records are exactly
 * the flagged cells of its map */
static eu_desc_t dar_record_job(unsigned log2db, unsigned chan, unsigned rs, unsigned rc,
                                double flag_prob) {
  eu_scene_t s;
  eu_desc_t  b = job_default(log2db, chan, rs, rc);
  b.pass       = EU_PASS_RANGE;
  b.combine    = EU_COMBINE_DOPPLER;
  b.peak_en    = 0;
  layout_t l   = layout_for(&b);
  place(&b, &l);
  eu_scene_init(&s, DAR_NOISE);
  eu_gen_power_map(S.init, &S.rng, &b, rs, rs + rc, &s, flag_prob, 0, 0);
  return b;
}

static void dar_put(const eu_desc_t *d, unsigned k, unsigned r, uint32_t power, int flag) {
  eu_mem_wr32(S.init, d->pm_base + (uint64_t)k * d->pm_row_stride + 4ull * r,
              (power & 0x7FFFFFFFu) | (flag ? 0x80000000u : 0));
}

/* A cell of hypothesis n of the record at signed bin ks, offset -1, 0 or +1
 * within its three bins */
static void dar_put_hyp(const eu_desc_t *b, const eu_desc_t *a, int ks, int n, int offset,
                        unsigned r, uint32_t power, int flag) {
  unsigned bin = dar_bin(ks + n * (int)dsize(b), b->dar_ratio, b->dar_log2d);
  dar_put(a, dar_wrap_bin((int)bin + offset, dsize(a)), r, power, flag);
}

static void dar_expect(unsigned job, unsigned k, unsigned r, int fold, int hit, int multi) {
  dar_require(dar.plants < DAR_PLANTS, "too many planted records");
  dar.plant[dar.plants++] = (dar_plant_t){job, k, r, fold, hit, multi, -1, -1};
}

/* A record of B at (ks, r) whose true fold n shows in A at the given offset */
static void dar_target(unsigned job, const eu_desc_t *b, const eu_desc_t *a, int ks, int n,
                       int offset, unsigned r, uint32_t power) {
  unsigned k = dar_wrap_bin(ks, dsize(b));
  dar_put(b, k, r, DAR_STRONG, 1);
  dar_put_hyp(b, a, ks, n, offset, r, power, 1);
  dar_expect(job, k, r, n, 1, DAR_ANY);
}

static dar_want_t *dar_want(unsigned job) {
  dar_require(dar.wants < DAR_WANTS, "too many checked jobs");
  dar_want_t *w = &dar.want[dar.wants++];
  memset(w, 0, sizeof(*w));
  w->job = job;
  return w;
}

/* DAR reads and scoring are not in add_job's estimate of the run time */
static unsigned dar_add(const eu_desc_t *d, unsigned records) {
  unsigned n;
  if (d->cm_en) n = cm_add(0, d);
  else if (d->ang_en) n = ang_add(0, d);
  else n = add_job(0, d);
  if (d->dar_en) S.work += (uint64_t)records * (60u << d->dar_folds) + 2000;
  return n;
}

static void dar_describe(unsigned n, const eu_desc_t *d, const char *what) {
  printf("%s job %u: %s, D %u, R %u from %u (reported %u from %u), SNAP_EN %u, ANG_EN %u, "
         "CM_EN %u, REC_LIMIT %u", S.name, n, what, dsize(d), d->range_count, d->range_start,
         d->rep_count, d->rep_start, d->snap_en, d->ang_en, d->cm_en, d->rec_limit);
  if (d->dar_en)
    printf(", DAR_EN, H %u, rho %u, D_A %u, map %010llx stride %u", 1u << d->dar_folds,
           d->dar_ratio, 1u << d->dar_log2d, (unsigned long long)d->dar_pm_base,
           d->dar_row_stride);
  printf("\n");
}

/* Distinct range bins of [lo, hi) in random order */
static unsigned dar_ranges(unsigned lo, unsigned hi, unsigned *out, unsigned max) {
  unsigned n = 0;
  for (unsigned r = lo; r < hi && n < max; r++) out[n++] = r;
  for (unsigned i = n; i > 1; i--) {
    unsigned j = pick(i), t = out[i - 1];
    out[i - 1] = out[j];
    out[j]     = t;
  }
  return n;
}

/* A pair of jobs: A over the range [rs - 4, rs + rc + 4), B over [rs, rs + rc)
 * at folds and ratio, with records placed by the caller */
typedef struct {
  eu_desc_t a;
  eu_desc_t b;
  unsigned  ja;
  unsigned  jb;
} dar_pair_t;

static dar_pair_t dar_pair(unsigned log2da, unsigned log2db, unsigned folds, uint32_t ratio,
                           unsigned rs, unsigned rc, double a_flags, int spread) {
  dar_pair_t p;
  p.a = dar_map_job(log2da, rs - 4, rs + rc + 4, a_flags);
  p.b = dar_record_job(log2db, 1, rs, rc, 0.0);
  dar_set(&p.b, folds, ratio, &p.a);
  if (spread) {
    unsigned gap = dar_spread(dsize(&p.b), folds, ratio, log2da);
    printf("%s: D_A %u, D_B %u, H %u, rho %u: hypotheses at least %u bins apart\n", S.name,
           1u << log2da, 1u << log2db, 1u << folds, ratio, gap);
    dar_require(gap >= 3, "hypotheses closer than three bins");
  }
  return p;
}

/* Both jobs go into the ring. The maps are filled afterwards, which is
 * allowed because add_job writes only the descriptor. */
static void dar_pair_add(dar_pair_t *p, unsigned records, const char *what) {
  p->ja = dar_add(&p->a, 0);
  dar_describe(p->ja, &p->a, "job A");
  p->jb = dar_add(&p->b, records);
  dar_describe(p->jb, &p->b, what);
}

/* Targets at random signed bins and distinct range bins, each fold drawn from
 * folds[], found in A at a random offset of its three bins */
static void dar_targets(const dar_pair_t *p, const int *folds, unsigned count, unsigned *ranges,
                        unsigned *used) {
  unsigned db = dsize(&p->b);
  for (unsigned t = 0; t < count; t++) {
    int ks = (int)pick(db) - (int)db / 2;
    dar_target(p->jb, &p->b, &p->a, ks, folds[t], (int)pick(3) - 1, ranges[(*used)++],
               200000u + pick(800000));
  }
}

/* ===========================================================================
 * Read bursts at the bus
 * =========================================================================== */

/* Called over DPI for every read address the memory accepts. The fetch names
 * the job, and the bursts of DAR jobs are kept. */
void eu_dar_case_ar(long long bus_addr, int beats) {
  uint64_t addr = (uint64_t)bus_addr & EU_MEM_ADDR_MASK;
  if (!dar.scanned) {
    dar.scanned = 1;
    for (unsigned n = 0; n < S.ring[0].count; n++) dar.active |= S.job[0][n].desc.dar_en != 0;
  }
  if (!dar.active) return;
  int where = eu_case_classify(addr, 0);
  dar.bursts++;
  if (where >= 0 && where % 16 == EU_ACC_FETCH) dar.running = (unsigned)where / 16 + 1;
  if (!dar.running || !S.job[0][dar.running - 1].desc.dar_en) return;
  if (dar.ars == dar.ar_room) {
    dar.ar_room = dar.ar_room ? 2 * dar.ar_room : 4096;
    dar.ar      = realloc(dar.ar, dar.ar_room * sizeof(dar_ar_t));
  }
  dar.ar[dar.ars++] = (dar_ar_t){addr, (unsigned)beats, dar.running - 1};
}

/* Beats of A's map that hold cells of B's reported range */
static int dar_in_map(const eu_desc_t *d, uint64_t addr) {
  uint64_t off = (addr - (d->dar_pm_base & ~15ull)) & EU_MEM_ADDR_MASK;
  uint64_t end = (uint64_t)d->dar_row_stride * ((1u << d->dar_log2d) - 1) +
                 4ull * (d->rep_start + d->rep_count) + 16;
  return off >= (4ull * d->rep_start & ~15ull) && off < end;
}

/* Next record from first that still needs beat, or -1 */
static int dar_claim(uint64_t *need, unsigned per, unsigned records, unsigned first, uint64_t beat) {
  for (unsigned i = first; i < records; i++)
    for (unsigned c = 0; c < per; c++)
      if (need[(uint64_t)i * per + c] == beat) {
        need[(uint64_t)i * per + c] = ~0ull;
        return (int)i;
      }
  return -1;
}

static int dar_claimed(const uint64_t *need, unsigned per, unsigned i) {
  for (unsigned c = 0; c < per; c++)
    if (need[(uint64_t)i * per + c] != ~0ull) return 0;
  return 1;
}

/* Every DAR cell is its own single-beat read of the beat that holds it, the
 * 3H cells of every counted record and no others are read, and every DAR read
 * of a record comes before the record's first gather read */
static int dar_bus_check(unsigned job) {
  const job_t     *j     = &S.job[0][job];
  const eu_desc_t *d     = &j->desc;
  uint32_t         cpl   = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_WORD);
  uint32_t         count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
  unsigned         h     = 1u << d->dar_folds, chan = d->chan, errors = 0;
  unsigned         reads = 0, form = 0, stray = 0, late = 0, lost = 0;
  int              whole = EU_CPL_CODE(cpl) == EU_CODE_OK;
  if (eu_desc_validate(d) != 0) {
    for (unsigned s = 0; s < dar.ars; s++) reads += dar.ar[s].job == job && dar_in_map(d, dar.ar[s].addr);
    if (reads) printf("ERROR: %u DAR reads of job %u, which failed validation\n", reads, job);
    return reads != 0;
  }
  if (count > 4096) count = 4096;

  int       gathers   = d->snap_en || d->ang_en;
  uint64_t *cells     = malloc(((uint64_t)count * 3 * h + 1) * sizeof(uint64_t));
  uint64_t *beats     = malloc(((uint64_t)count * chan + 1) * sizeof(uint64_t));
  long     *last_dar  = malloc((count + 1) * sizeof(long));
  long     *first_gat = malloc((count + 1) * sizeof(long));
  for (uint32_t i = 0; i < count; i++) {
    uint32_t w0 = eu_mem_rd32(S.dut, d->rec_base + (uint64_t)rec_bytes(d) * i);
    unsigned k = EU_REC_DOPPLER(w0), r = EU_REC_RANGE(w0), da = 1u << d->dar_log2d;
    for (unsigned n = 0; n < h; n++) {
      unsigned a = dar_bin(dar_signed(k, dsize(d)) + dar_order(n) * (int)dsize(d), d->dar_ratio,
                           d->dar_log2d);
      for (int off = -1; off <= 1; off++)
        cells[(uint64_t)i * 3 * h + 3 * n + (unsigned)(off + 1)] =
            dar_cell_addr(d, dar_wrap_bin((int)a + off, da), r) & ~15ull;
    }
    for (unsigned c = 0; c < chan; c++)
      beats[(uint64_t)i * chan + c] = eu_dc_addr(d, c, r, k) & EU_MEM_ADDR_MASK & ~15ull;
    last_dar[i]  = -1;
    first_gat[i] = -1;
  }

  unsigned dar_from = 0, gather_from = 0;
  for (unsigned s = 0; s < dar.ars; s++) {
    const dar_ar_t *ar = &dar.ar[s];
    if (ar->job != job) continue;
    if (dar_in_map(d, ar->addr)) {
      reads++;
      form += ar->beats != 1 || (ar->addr & 15) != 0;
      int i = dar_claim(cells, 3 * h, count, dar_from, ar->addr & ~15ull);
      if (i < 0) {
        stray++;
        continue;
      }
      last_dar[i] = (long)s;
      while (dar_from < count && dar_claimed(cells, 3 * h, dar_from)) dar_from++;
    } else if (gathers && ar->beats == 1) {
      int i = dar_claim(beats, chan, count, gather_from, ar->addr & ~15ull);
      if (i >= 0 && first_gat[i] < 0) first_gat[i] = (long)s;
      while (gather_from < count && dar_claimed(beats, chan, gather_from)) gather_from++;
    }
  }
  for (uint32_t i = 0; i < count; i++) {
    for (unsigned c = 0; c < 3 * h; c++) lost += cells[(uint64_t)i * 3 * h + c] != ~0ull;
    late += gathers && first_gat[i] >= 0 && last_dar[i] > first_gat[i];
  }
  if (!whole) lost = stray = 0;
  errors = form + stray + late + lost;
  printf("%sDAR reads of job %u: %u single-beat reads for %u records of %u cells, %u not of one "
         "aligned beat, %u for no counted record, %u cells of counted records unread%s, %u records "
         "whose gather began before their last DAR read\n",
         errors ? "ERROR: " : "", job, reads, count, 3 * h, form, stray, lost,
         whole ? "" : " (not counted, the job ended early)", late);
  free(cells);
  free(beats);
  free(last_dar);
  free(first_gat);
  return errors != 0;
}

/* ===========================================================================
 * Checks on the DUT records
 * =========================================================================== */

static int post_dar(void) {
  int      errors = 0;
  unsigned ring_hit = 0, ring_fold = 0;

  for (unsigned w = 0; w < dar.wants; w++) {
    const dar_want_t *want = &dar.want[w];
    const job_t      *j    = &S.job[0][want->job];
    const eu_desc_t  *d    = &j->desc;
    uint32_t          count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    unsigned          h = 1u << d->dar_folds, hit = 0, fold = 0, multi = 0, tie = 0, miss = 0;
    unsigned          low = 0, high = 0, wrong = 0;
    for (uint32_t i = 0; i < count && i < 4096; i++) {
      uint32_t w0 = eu_mem_rd32(S.dut, d->rec_base + (uint64_t)rec_bytes(d) * i);
      unsigned k  = EU_REC_DOPPLER(w0), r = EU_REC_RANGE(w0);
      if (!d->dar_en) {
        if (w0 & DAR_REC_BITS) {
          if (wrong++ < SHOW_MISMATCH)
            printf("ERROR: %s job %u record %u: DAR bits %04x without DAR_EN\n", S.name, want->job,
                   i, w0 & DAR_REC_BITS);
        }
        continue;
      }
      dar_out_t o = dar_eval(S.exp, d, k, r);
      if ((int)DAR_REC_HIT(w0) != o.hit || (int)DAR_REC_MULTI(w0) != o.multi ||
          DAR_REC_FOLD(w0) != o.fold) {
        if (wrong++ < SHOW_MISMATCH)
          printf("ERROR: %s job %u record %u at k=%u r=%u: n %d HIT %u MULTI %u, the map gives "
                 "n %d HIT %d MULTI %d\n", S.name, want->job, i, k, r, DAR_REC_FOLD(w0),
                 DAR_REC_HIT(w0), DAR_REC_MULTI(w0), o.fold, o.hit, o.multi);
      }
      hit += o.hit;
      miss += !o.hit;
      fold += o.hit && o.fold != 0;
      multi += o.multi;
      tie += o.tie;
      low += o.hit && o.fold == -(int)h / 2;
      high += o.hit && o.fold == (int)h / 2 - 1;
    }
    int short_of = hit < want->min_hit || fold < want->min_fold || multi < want->min_multi ||
                   tie < want->min_tie || miss < want->min_miss ||
                   (want->edges && (low == 0 || high == 0));
    printf("%s%s job %u: %u records, %u with DAR_HIT, %u with n != 0, %u with DAR_MULTI, %u "
           "ties, %u without a hit, %u at n = %d and %u at n = %d; required at least %u, %u, "
           "%u, %u, %u%s\n",
           short_of || wrong ? "ERROR: " : "DAR: ", S.name, want->job, count, hit, fold, multi,
           tie, miss, low, -(int)h / 2, high, (int)h / 2 - 1, want->min_hit, want->min_fold,
           want->min_multi, want->min_tie, want->min_miss, want->edges ? " and both edge folds" : "");
    errors += short_of + (wrong != 0);
    if (d->dar_en && dar.bursts) errors += dar_bus_check(want->job);
    ring_hit += hit;
    ring_fold += fold;
  }
  if (dar.wants && !dar.bursts) printf("NOTE: %s: no bus run, the DAR read bursts are not checked\n", S.name);
  if (dar.ring_hit || dar.ring_fold) {
    int short_of = ring_hit < dar.ring_hit || ring_fold < dar.ring_fold;
    printf("%s%s: %u records with DAR_HIT and %u with n != 0 in the ring, required at least %u "
           "and %u\n", short_of ? "ERROR: " : "DAR: ", S.name, ring_hit, ring_fold, dar.ring_hit,
           dar.ring_fold);
    errors += short_of;
  }

  /* planted records */
  unsigned planted_bad = 0;
  for (unsigned p = 0; p < dar.plants; p++) {
    const dar_plant_t *pl    = &dar.plant[p];
    const job_t       *j     = &S.job[0][pl->job];
    const eu_desc_t   *d     = &j->desc;
    uint32_t           count = eu_mem_rd32(S.dut, j->desc_addr + EU_CPL_REC_COUNT);
    int                found = -1;
    for (uint32_t i = 0; i < count && i < 4096 && found < 0; i++) {
      uint32_t w0 = eu_mem_rd32(S.dut, d->rec_base + (uint64_t)rec_bytes(d) * i);
      if (EU_REC_DOPPLER(w0) == pl->k && EU_REC_RANGE(w0) == pl->r) found = (int)i;
    }
    const char *bad = NULL;
    uint32_t    w0 = 0, w4 = 0;
    if (found < 0) {
      bad = "no record";
    } else {
      uint64_t at = d->rec_base + (uint64_t)rec_bytes(d) * (unsigned)found;
      w0          = eu_mem_rd32(S.dut, at);
      if (d->ang_en) w4 = eu_mem_rd32(S.dut, at + 16);
      if ((int)DAR_REC_HIT(w0) != pl->hit) bad = "DAR_HIT";
      else if (DAR_REC_FOLD(w0) != pl->fold) bad = "fold";
      else if (pl->multi != DAR_ANY && (int)DAR_REC_MULTI(w0) != pl->multi) bad = "DAR_MULTI";
      else if (pl->az >= 0 && !(w4 & EU_REC_ANG_VALID)) bad = "angle validity";
      else if (pl->az >= 0 && (int)EU_REC_AZ_BIN(w4) != pl->az) bad = "azimuth";
      else if (pl->el >= 0 && (int)EU_REC_EL_BIN(w4) != pl->el) bad = "elevation";
    }
    if (bad && planted_bad++ < SHOW_MISMATCH)
      printf("ERROR: %s job %u: planted record k=%u r=%u (n %d, HIT %d, MULTI %d, azimuth %d, "
             "elevation %d): %s, record word 0 %08x, word 4 %08x\n", S.name, pl->job, pl->k,
             pl->r, pl->fold, pl->hit, pl->multi, pl->az, pl->el, bad, w0, w4);
  }
  if (dar.plants)
    printf("%s%s: %u of %u planted records carry their intended result\n",
           planted_bad ? "ERROR: " : "DAR: ", S.name, dar.plants - planted_bad, dar.plants);
  errors += planted_bad != 0;

  /* jobs whose records must be identical */
  for (unsigned s = 0; s < dar.sames; s++) {
    const job_t *x = &S.job[0][dar.same[s][0]], *y = &S.job[0][dar.same[s][1]];
    uint32_t     nx = eu_mem_rd32(S.dut, x->desc_addr + EU_CPL_REC_COUNT);
    uint32_t     ny = eu_mem_rd32(S.dut, y->desc_addr + EU_CPL_REC_COUNT);
    int          bad = nx != ny;
    for (uint32_t i = 0; !bad && i < nx; i++)
      for (unsigned w = 0; w < rec_bytes(&x->desc) / 4; w++)
        bad |= eu_mem_rd32(S.dut, x->desc.rec_base + (uint64_t)rec_bytes(&x->desc) * i + 4 * w) !=
               eu_mem_rd32(S.dut, y->desc.rec_base + (uint64_t)rec_bytes(&y->desc) * i + 4 * w);
    printf("%s%s: jobs %u and %u, %u and %u records: %s\n", bad ? "ERROR: " : "DAR: ", S.name,
           dar.same[s][0], dar.same[s][1], nx, ny, bad ? "DIFFER" : "identical");
    errors += bad;
  }
  return errors;
}

/* ===========================================================================
 * Folds, ratios and wraps
 * =========================================================================== */

/* Targets at both extreme folds, at H = 2 and at H = 16 */
static void case_dar_folds(void) {
  unsigned ranges[64], used;
  dar_reset();
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);

  dar_pair_t two = dar_pair(6, 6, 1, 20480, 300, 40, 0.0, 1);
  dar_pair_add(&two, 8, "H = 2");
  const int two_folds[8] = {-1, -1, -1, -1, 0, 0, 0, -1};
  used = 0;
  dar_ranges(300, 340, ranges, 64);
  dar_targets(&two, two_folds, 8, ranges, &used);
  dar_want_t *w = dar_want(two.jb);
  w->min_hit    = 8;
  w->min_fold   = 5;
  w->edges      = 1;

  /* weak flags all over A give extra hits that the planted cells outscore */
  dar_pair_t sixteen = dar_pair(9, 5, 4, 49152, 600, 40, 0.03, 1);
  dar_pair_add(&sixteen, 14, "H = 16");
  const int folds[14] = {-8, -8, -8, 7, 7, 7, -1, 1, 3, -5, 6, -7, 0, 2};
  used = 0;
  dar_ranges(600, 640, ranges, 64);
  dar_targets(&sixteen, folds, 14, ranges, &used);
  w           = dar_want(sixteen.jb);
  w->min_hit  = 14;
  w->min_fold = 13;
  w->min_multi = 1;
  w->edges    = 1;
  S.post      = post_dar;
}

/* D_A against D_B, rho below and above one, D_A = 512 with D_B = 32, and the
 * largest legal ratio */
static void case_dar_ratio(void) {
  unsigned ranges[64], used;
  dar_reset();
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);
  const struct {
    unsigned log2da, log2db, folds;
    uint32_t ratio;
    int      spread;
    unsigned rs;
  } cfg[] = {{7, 6, 2, 11264, 1, 100},   /* rho 0.6875, D_A = 2 D_B */
             {5, 7, 1, 23040, 1, 220},   /* rho 1.40625, D_A = D_B / 4 */
             {9, 5, 3, 294912, 1, 360},  /* rho 18, D_A = 512, D_B = 32 */
             {8, 5, 1, 1048575, 0, 500}, /* 2^20 - 1: both hypotheses meet */
             {6, 8, 2, 1, 0, 640}};      /* rho 2^-14: every hypothesis reads bin 0's window */
  for (unsigned c = 0; c < sizeof(cfg) / sizeof(cfg[0]); c++) {
    unsigned   h = 1u << cfg[c].folds;
    dar_pair_t p = dar_pair(cfg[c].log2da, cfg[c].log2db, cfg[c].folds, cfg[c].ratio, cfg[c].rs,
                            40, 0.0, cfg[c].spread);
    dar_pair_add(&p, 10, "ratio");
    int folds[10];
    for (unsigned t = 0; t < 10; t++) folds[t] = t < 2 ? -(int)h / 2 : t < 4 ? (int)h / 2 - 1 : (int)pick(h) - (int)h / 2;
    used = 0;
    dar_ranges(cfg[c].rs, cfg[c].rs + 40, ranges, 64);
    dar_want_t *w = dar_want(p.jb);
    w->min_hit    = 10;
    if (cfg[c].spread) {
      dar_targets(&p, folds, 10, ranges, &used);
      for (unsigned t = 0; t < 10; t++) w->min_fold += folds[t] != 0;
      w->edges = 1;
    } else {
      /* Defined but not resolved: every record sees its cell from more than
       * one hypothesis, so the case checks the result against the map only. */
      for (unsigned t = 0; t < 10; t++) {
        int      ks = (int)pick(dsize(&p.b)) - (int)dsize(&p.b) / 2;
        unsigned r  = ranges[used++];
        dar_put(&p.b, dar_wrap_bin(ks, dsize(&p.b)), r, DAR_STRONG, 1);
        dar_put_hyp(&p.b, &p.a, ks, folds[t], 0, r, 300000u + pick(1000), 1);
      }
      w->min_multi = 10;
      w->min_tie   = 10;
    }
  }
  S.post = post_dar;
}

/* Windows across A's bins 0 and D_A - 1, records at B's bins D_B/2 - 1 and
 * D_B/2, and halves rounded up for negative products */
static void case_dar_wrap(void) {
  unsigned ranges[64], used;
  dar_reset();
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);

  /* rho 1.5 puts every odd u on a half */
  dar_pair_t p = dar_pair(6, 5, 2, 24576, 140, 48, 0.0, 1);
  dar_pair_add(&p, 40, "wraps in A");
  used = 0;
  dar_ranges(140, 188, ranges, 64);
  unsigned db = dsize(&p.b), da = dsize(&p.a), edge = 0, halves = 0;
  int64_t  half = DAR_ONE / 2;
  for (unsigned target = 0; target < 2; target++) {
    unsigned want_bin = target ? da - 1 : 0;
    for (int n = -2; n < 2 && used < 36; n++)
      for (int ks = -(int)db / 2; ks < (int)db / 2 && used < 36; ks++) {
        if (dar_bin(ks + n * (int)db, p.b.dar_ratio, p.b.dar_log2d) != want_bin) continue;
        for (int off = -1; off <= 1; off++)
          dar_target(p.jb, &p.b, &p.a, ks, n, off, ranges[used++], 250000u + pick(1000));
        int64_t u = ks + n * (int)db;
        halves += u < 0 && (u * (int64_t)p.b.dar_ratio) % DAR_ONE == -half;
        edge++;
      }
  }
  /* B's bins either side of the sign change, at every fold */
  for (int n = -2; n < 2; n++) {
    dar_target(p.jb, &p.b, &p.a, (int)db / 2 - 1, n, (int)pick(3) - 1, ranges[used++], 300000);
    dar_target(p.jb, &p.b, &p.a, -(int)db / 2, n, (int)pick(3) - 1, ranges[used++], 300000);
  }
  printf("%s: %u unfolded bins on windows that wrap, %u of them negative halves\n", S.name, edge,
         halves);
  dar_require(edge >= 4 && halves > 0, "too few wrapping windows");
  dar_want_t *w = dar_want(p.jb);
  w->min_hit    = used;
  w->min_fold   = 6;
  w->edges      = 1;

  /* D_B = 512, so the sign change lies between bins 255 and 256 */
  dar_pair_t q = dar_pair(5, 9, 1, 10752, 700, 24, 0.0, 1);
  dar_pair_add(&q, 8, "D_B = 512");
  used = 0;
  dar_ranges(700, 724, ranges, 64);
  const int qk[8] = {255, -256, 255, -256, 0, -1, 254, -255};
  for (unsigned t = 0; t < 8; t++)
    dar_target(q.jb, &q.b, &q.a, qk[t], t & 1 ? 0 : -1, (int)t % 3 - 1, ranges[used++], 300000);
  w           = dar_want(q.jb);
  w->min_hit  = 8;
  w->min_fold = 4;
  w->edges    = 1;
  S.post      = post_dar;
}

/* ===========================================================================
 * Hits, several hits and ties
 * =========================================================================== */

typedef struct {
  int      n;
  int      offset;
  uint32_t power;
  int      flag;
} dar_cell_t;

/* One record of B at ks whose hypotheses find the given cells */
static void dar_record(const dar_pair_t *p, int ks, unsigned r, const dar_cell_t *cell,
                       unsigned cells, int fold, int hit, int multi) {
  unsigned k = dar_wrap_bin(ks, dsize(&p->b));
  dar_put(&p->b, k, r, DAR_STRONG, 1);
  for (unsigned c = 0; c < cells; c++)
    dar_put_hyp(&p->b, &p->a, ks, cell[c].n, cell[c].offset, r, cell[c].power, cell[c].flag);
  dar_expect(p->jb, k, r, fold, hit, multi);
}

static void case_dar_hits(void) {
  unsigned ranges[64], used = 0;
  dar_reset();
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);

  /* H = 8, hypotheses at least three bins apart */
  dar_pair_t p = dar_pair(7, 5, 3, 18432, 400, 48, 0.0, 1);
  dar_pair_add(&p, 40, "hits and ties");
  dar_ranges(400, 448, ranges, 64);
  const uint32_t top = 0x7FFFFFFFu;
  const struct {
    int        fold, hit, multi;
    unsigned   cells;
    dar_cell_t cell[4];
  } rec[] = {
      /* no hit, with loud unflagged cells in the windows */
      {0, 0, 0, 2, {{0, 0, top, 0}, {-1, 1, 900000, 0}}},
      {0, 0, 0, 0, {{0, 0, 0, 0}}},
      /* several hits, the loudest wins */
      {2, 1, 1, 3, {{0, 0, 5000, 1}, {2, -1, 90000, 1}, {-3, 1, 40000, 1}}},
      {-4, 1, 1, 2, {{3, 0, 70000, 1}, {-4, 0, 70001, 1}}},
      /* equal scores: smaller |n| first, then the negative n */
      {-1, 1, 1, 2, {{1, 0, 70000, 1}, {-1, 1, 70000, 1}}},
      {0, 1, 1, 2, {{0, -1, 70000, 1}, {-1, 0, 70000, 1}}},
      {-1, 1, 1, 2, {{2, 0, 50000, 1}, {-1, -1, 50000, 1}}},
      {3, 1, 1, 2, {{-4, 1, 50000, 1}, {3, 0, 50000, 1}}},
      {-3, 1, 1, 2, {{3, 1, 50000, 1}, {-3, 0, 50000, 1}}},
      {0, 1, 1, 4, {{0, 0, 8, 1}, {-2, 0, 8, 1}, {2, 1, 8, 1}, {-4, -1, 8, 1}}},
      /* only flagged words score */
      {1, 1, 1, 3, {{0, 0, top, 0}, {0, 1, 100, 1}, {1, -1, 200, 1}}},
      /* 31-bit powers */
      {-2, 1, 1, 2, {{-2, 1, top, 1}, {1, 0, top - 1, 1}}},
      {2, 1, 1, 2, {{-2, 0, 0x40000000u, 1}, {2, 0, 0x40000001u, 1}}},
      /* a flagged power of zero still scores */
      {1, 1, 0, 1, {{1, 0, 0, 1}}},
      {0, 1, 1, 2, {{0, 1, 0, 1}, {-1, 0, 0, 1}}},
      /* the largest of one hypothesis's three words */
      {-1, 1, 1, 4, {{-1, -1, 1000, 1}, {-1, 0, 60000, 1}, {-1, 1, 2000, 1}, {0, 0, 59999, 1}}},
  };
  unsigned ties = 0;
  for (unsigned i = 0; i < sizeof(rec) / sizeof(rec[0]); i++) {
    for (unsigned rep = 0; rep < 2; rep++) {
      int ks = (int)pick(dsize(&p.b)) - (int)dsize(&p.b) / 2;
      dar_record(&p, ks, ranges[used++], rec[i].cell, rec[i].cells, rec[i].fold, rec[i].hit,
                 rec[i].multi);
    }
    ties += i >= 4 && i <= 9;
  }
  dar_want_t *w = dar_want(p.jb);
  w->min_hit    = 2 * (sizeof(rec) / sizeof(rec[0]) - 2);
  w->min_fold   = 16;
  w->min_multi  = 24;
  w->min_tie    = 2 * ties;
  w->min_miss   = 4;
  w->edges      = 1;

  /* Hypotheses two bins apart, so their windows share a cell. A hit on the
   * shared cell counts for both. */
  dar_pair_t q = dar_pair(5, 5, 1, 17408, 800, 32, 0.0, 0);
  dar_pair_add(&q, 12, "windows that share a cell");
  used = 0;
  dar_ranges(800, 832, ranges, 64);
  for (unsigned t = 0; t < 4; t++) {
    int              ks = (int)pick(32) - 16;
    const dar_cell_t shared[1] = {{0, -1, 50000, 1}};
    const dar_cell_t own[1]    = {{-1, -1, 50000, 1}};
    const dar_cell_t mine[1]   = {{0, 1, 50000, 1}};
    dar_record(&q, ks, ranges[used++], shared, 1, 0, 1, 1);
    dar_record(&q, (int)pick(32) - 16, ranges[used++], own, 1, -1, 1, 0);
    dar_record(&q, (int)pick(32) - 16, ranges[used++], mine, 1, 0, 1, 0);
  }
  w            = dar_want(q.jb);
  w->min_hit   = 12;
  w->min_fold  = 4;
  w->min_multi = 4;
  w->min_tie   = 4;

  /* the same map read without DAR_EN leaves the bits at 0 */
  eu_desc_t off = p.b;
  off.dar_en    = 0;
  off.rec_base  = alloc(16ull * 1025);
  unsigned n    = dar_add(&off, 0);
  dar_describe(n, &off, "without DAR_EN");
  dar_want(n);
  S.post = post_dar;
}

/* ===========================================================================
 * Angles
 * =========================================================================== */

/* The C Doppler-cube elements of cell (r, k) of a target at unfolded bin u.
 * The TDM phase of slot t_c follows u, as the true velocity does. */
static void dar_ang_cell(const eu_desc_t *d, const eu_grid_t *g, unsigned r, int u, double az,
                         double el, double amp, double noise) {
  unsigned db = dsize(d), k = dar_wrap_bin(u, db);
  double   phase0 = 2.0 * M_PI * eu_rng_uniform(&S.rng);
  for (unsigned c = 0; c < d->chan && c < g->chan; c++) {
    double space = 2.0 * M_PI * (az * g->col[c] / (double)(1u << g->a_log2) +
                                 el * g->row[c] / (double)(1u << g->e_log2));
    double tdm   = 2.0 * M_PI * (double)u * g->slot[c] / ((double)g->slots * db);
    double re    = noise * eu_rng_gauss(&S.rng) + amp * cos(space + tdm + phase0);
    double im    = noise * eu_rng_gauss(&S.rng) + amp * sin(space + tdm + phase0);
    double er    = re * g->err_re[c] - im * g->err_im[c];
    double ei    = re * g->err_im[c] + im * g->err_re[c];
    long   qi    = lround(er), qq = lround(ei);
    qi           = qi > 32767 ? 32767 : qi < -32768 ? -32768 : qi;
    qq           = qq > 32767 ? 32767 : qq < -32768 ? -32768 : qq;
    eu_mem_wr32(S.init,
                d->dc_base + (uint64_t)c * d->dc_chan_stride + (uint64_t)r * d->dc_range_stride + 4ull * k,
                (uint32_t)(uint16_t)qi | (uint32_t)(uint16_t)qq << 16);
  }
}

/* Angle records of targets at given folds; with check set the stimulus must
 * show that an angle taken from the folded bin alone misses the azimuth */
static void dar_ang_targets(const dar_pair_t *p, const eu_grid_t *g, const int *folds,
                            unsigned count, unsigned *ranges, unsigned *used, int check) {
  const eu_desc_t *b  = &p->b;
  unsigned         db = dsize(b), misses = 0, folded = 0;
  uint32_t         table[2 * EU_GRID_CHANNELS], samples[EU_GRID_CHANNELS];
  eu_grid_words(g, table);
  for (unsigned t = 0; t < count; t++) {
    int      ks = (int)pick(db) - (int)db / 2, u = ks + folds[t] * (int)db;
    unsigned r  = ranges[(*used)++], k = dar_wrap_bin(ks, db);
    unsigned az = pick(1u << b->a_log2), el = pick(1u << b->e_log2);
    dar_put(b, k, r, DAR_STRONG, 1);
    dar_put_hyp(b, &p->a, ks, folds[t], (int)pick(3) - 1, r, 300000u + pick(100000), 1);
    dar_ang_cell(b, g, r, u, az, el, 5000.0, 150.0);
    dar_expect(p->jb, k, r, folds[t], 1, DAR_ANY);
    dar.plant[dar.plants - 1].az = (int)az;
    dar.plant[dar.plants - 1].el = (int)el;
    if (!check || folds[t] == 0) continue;

    /* the same samples with the rotation of the folded bin, as release 1.2 does */
    eu_desc_t    plain = *b;
    eu_ang_res_t res;
    uint64_t     sat = 0;
    plain.dar_en     = 0;
    for (unsigned c = 0; c < b->chan; c++)
      samples[c] = eu_mem_rd32(S.init, b->dc_base + (uint64_t)c * b->dc_chan_stride +
                                           (uint64_t)r * b->dc_range_stride + 4ull * k);
    eu_ang_record(&plain, table, samples, k, &res, &sat);
    folded++;
    misses += res.az_bin != az || res.el_bin != el;
  }
  if (check) {
    printf("%s: %u of %u folded targets get a wrong angle from the folded bin alone\n", S.name,
           misses, folded);
    dar_require(folded > 0 && 4 * misses >= 3 * folded,
                "folded targets keep their angle without the fold, so the check cannot fail");
  }
}

/* Angle job B with its grid and table, twelve transmit slots */
static void dar_ang_job(dar_pair_t *p, unsigned chan, unsigned a_log2, unsigned rows,
                        unsigned e_log2, eu_grid_t *g) {
  p->b.chan = chan;
  ang_set(&p->b, a_log2, rows, e_log2, 0x7F, 0x1F);
  layout_t l = layout_for(&p->b);
  ang_place(&p->b, &l);
  eu_scene_t s;
  eu_scene_init(&s, DAR_NOISE);
  eu_gen_power_map(S.init, &S.rng, &p->b, p->b.range_start,
                   p->b.range_start + p->b.range_count, &s, 0.0, 0, 0);
  eu_grid_init(g, &p->b, 12);
  eu_grid_errors(g, &S.rng, 0.2, 0.3);
  eu_grid_table(S.init, g, p->b.tbl_base);
  dar_set(&p->b, p->b.dar_folds, p->b.dar_ratio, &p->a);
}

static void case_dar_ang12(void) {
  eu_grid_t grid;
  unsigned  ranges[64], used;
  dar_reset();
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);

  /* 12 transmitters by 4 receivers on one row of 64 columns */
  dar_pair_t p = dar_pair(7, 6, 2, 20480, 260, 40, 0.0, 1);
  dar_ang_job(&p, 48, 6, 1, 0, &grid);
  dar_pair_add(&p, 12, "12 slots, 48 channels");
  const int folds[12] = {1, -1, -2, 1, -1, -2, 1, -1, 0, 0, -2, 1};
  used = 0;
  dar_ranges(260, 300, ranges, 64);
  dar_ang_targets(&p, &grid, folds, 12, ranges, &used, 1);
  dar_want_t *w = dar_want(p.jb);
  w->min_hit    = 12;
  w->min_fold   = 10;
  w->edges      = 1;

  /* 12 by 8 on two rows of 64, with elevation */
  dar_pair_t q = dar_pair(6, 5, 3, 45056, 520, 32, 0.0, 1);
  dar_ang_job(&q, 96, 6, 2, 1, &grid);
  q.b.snap_en = 1;
  dar_pair_add(&q, 10, "12 slots, 96 channels, two rows");
  const int more[10] = {-4, 3, 2, -3, 1, -1, -2, 0, 3, -4};
  used = 0;
  dar_ranges(520, 552, ranges, 64);
  dar_ang_targets(&q, &grid, more, 10, ranges, &used, 1);
  w           = dar_want(q.jb);
  w->min_hit  = 10;
  w->min_fold = 9;
  w->edges    = 1;
  S.post      = post_dar;
}

/* ===========================================================================
 * Features together
 * =========================================================================== */

/* Targets of one list planted in a further job B that reads the same A map */
typedef struct {
  int      ks;
  int      n;
  unsigned r;
} dar_true_t;

static void dar_copy_targets(const eu_desc_t *b, unsigned job, const dar_true_t *t,
                             unsigned count) {
  for (unsigned i = 0; i < count; i++) {
    unsigned k = dar_wrap_bin(t[i].ks, dsize(b));
    dar_put(b, k, t[i].r, DAR_STRONG, 1);
    dar_expect(job, k, t[i].r, b->dar_en ? t[i].n : 0, b->dar_en, DAR_ANY);
  }
}

/* Most cells of the in map far above the threshold, so the clutter-map test
 * adds a few records to the flagged ones rather than hundreds */
static void dar_cm_quiet(const eu_desc_t *d) {
  for (unsigned k = 0; k < dsize(d); k++)
    for (unsigned r = d->range_start; r < d->range_start + d->range_count; r++)
      if (!chance(3)) cm_put(S.init, cm_addr(d->cm_in_base, d, k, r), EU_CM_MU_MASK >> pick(3));
}

static void case_dar_features(void) {
  eu_grid_t  grid;
  dar_true_t target[12];
  unsigned   ranges[64];
  dar_reset();
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);

  /* one A map, read by B jobs with each feature */
  dar_pair_t p = dar_pair(7, 5, 2, 23552, 80, 40, 0.02, 1);
  dar_ranges(80, 120, ranges, 64);
  for (unsigned t = 0; t < 12; t++) {
    target[t] = (dar_true_t){(int)pick(32) - 16, t < 2 ? -2 : t < 4 ? 1 : (int)pick(4) - 2, ranges[t]};
    dar_put_hyp(&p.b, &p.a, target[t].ks, target[t].n, (int)pick(3) - 1, target[t].r,
                200000u + pick(100000), 1);
  }
  p.ja = dar_add(&p.a, 0);
  dar_describe(p.ja, &p.a, "job A");

  for (unsigned f = 0; f < 5; f++) {
    static const char *const what[5] = {"DAR_EN with SNAP_EN", "DAR_EN with ANG_EN",
                                        "DAR_EN with CM_EN", "DAR_EN with all three",
                                        "all three without DAR_EN"};
    eu_desc_t b = dar_record_job(5, 6, 80, 40, 0.0);
    b.snap_en   = f == 0 || f >= 3;
    if (f == 1 || f >= 3) {
      ang_set(&b, 3, 1, 0, 0x7F, 0x1F);
      b.rec_base = alloc((uint64_t)EU_REC_BYTES_ANG * 1025);
      b.tbl_base = alloc((uint64_t)EU_TBL_ENTRY_BYTES * b.chan + 16);
      eu_grid_init(&grid, &b, 3);
      eu_grid_table(S.init, &grid, b.tbl_base);
    }
    if (b.snap_en || b.ang_en) fill_dc(&b);
    dar_set(&b, 2, 23552, &p.a);
    b.dar_en = f != 4;
    dar_copy_targets(&b, S.ring[0].count, target, 12);
    if (f >= 2) {
      cm_set(&b, 3, 1, CM_ALPHA);
      cm_place(&b, 1, 0);
      cm_fill_in(&b, CM_ALPHA);
      dar_cm_quiet(&b);
    }
    unsigned n = dar_add(&b, 12);
    dar_describe(n, &b, what[f]);
    dar_want_t *w = dar_want(n);
    if (b.dar_en) {
      w->min_hit  = 12;
      w->min_fold = 6;
      w->edges    = 1;
    }
  }

  /* both passes from cubes: A's flags come from its own Doppler CFAR */
  eu_scene_t sa, sb;
  eu_desc_t  a = job_default(6, 2, 300, 36);
  a.combine    = EU_COMBINE_OR;
  layout_t la  = layout_for(&a);
  place(&a, &la);
  eu_desc_t b = job_default(5, 4, 302, 32);
  b.combine   = EU_COMBINE_AND;
  b.snap_en   = 1;
  ang_set(&b, 3, 1, 0, 0x7F, 0x1F);
  layout_t lb = layout_for(&b);
  ang_place(&b, &lb);
  eu_grid_init(&grid, &b, 2);
  eu_grid_table(S.init, &grid, b.tbl_base);
  dar_set(&b, 1, 24576, &a);
  cm_set(&b, 2, 1, CM_ALPHA);
  cm_place(&b, 0, 0);
  dar_require(dar_spread(32, 1, 24576, 6) >= 3, "two-pass hypotheses too close");
  eu_scene_init(&sa, 1500);
  eu_scene_init(&sb, 1500);
  dar_ranges(306, 330, ranges, 64);
  /* one target per Doppler row, so none masks another in the range CFAR */
  int first = (int)pick(4);
  for (unsigned t = 0; t < 5; t++) {
    int ks = first - 14 + 5 * (int)t, n = t < 3 ? -1 : 0;
    eu_scene_target(&sb, ranges[t], (double)dar_wrap_bin(ks, 32), 9000);
    eu_scene_target(&sa, ranges[t], (double)dar_bin(ks + 32 * n, 24576, 6), 9000);
    dar_expect(S.ring[0].count + 1, dar_wrap_bin(ks, 32), ranges[t], n, 1, DAR_ANY);
  }
  fill_doppler_inputs(&a, &sa, EU_WIN_HANN, la.lo, la.hi);
  fill_doppler_inputs(&b, &sb, EU_WIN_HANN, lb.lo, lb.hi);
  unsigned n = dar_add(&a, 0);
  dar_describe(n, &a, "job A, both passes");
  /* the clutter map needs B's own power map, which its Doppler pass writes */
  b.cm_init = 1;
  n         = dar_add(&b, 8);
  dar_describe(n, &b, "all features, both passes");
  dar_want_t *w = dar_want(n);
  w->min_hit    = 5;
  w->min_fold   = 3;
  S.post        = post_dar;
}

/* ===========================================================================
 * Record limit, slices and scaling
 * =========================================================================== */

static void case_dar_limit(void) {
  eu_grid_t grid;
  dar_reset();
  new_ring_sized(0, 8, EU_DESC_SIZE_LARGE);
  for (unsigned v = 0; v < 2; v++) {
    dar_pair_t p = dar_pair(7, 5, 2, 23552, 200 + 300 * v, 40, 0.0, 1);
    if (v) dar_ang_job(&p, 8, 3, 1, 0, &grid);
    p.b.rec_limit = 9;
    dar_pair_add(&p, 9, v ? "limit in row 9, angles" : "limit in row 9");

    /* the same records with every one written */
    eu_desc_t all = p.b;
    all.rec_limit = 1024;
    all.rec_base  = alloc((uint64_t)rec_bytes(&all) * 1025);
    unsigned  n   = dar_add(&all, 17);
    dar_describe(n, &all, "no limit");

    /* Six records on rows 3 and 9 and five on row 17, so the limit falls
     * between the third and fourth record of row 9 */
    const int rows[3] = {3, 9, 17};
    unsigned  r = p.b.range_start + 2, count = 0;
    for (unsigned i = 0; i < 3; i++)
      for (unsigned j = 0; j < (i == 2 ? 5u : 6u); j++, count++, r += 2) {
        int fold = (int)(count % 4) - 2, ks = dar_signed((unsigned)rows[i], dsize(&p.b));
        dar_put(&p.b, (unsigned)rows[i], r, DAR_STRONG, 1);
        dar_put_hyp(&p.b, &p.a, ks, fold, (int)j % 3 - 1, r, 300000u + count, 1);
        if (v) dar_ang_cell(&p.b, &grid, r, ks + fold * 32, 1.0, 0.0, 5000.0, 150.0);
        if (count < 9) dar_expect(p.jb, (unsigned)rows[i], r, fold, 1, DAR_ANY);
        dar_expect(n, (unsigned)rows[i], r, fold, 1, DAR_ANY);
      }
    dar_want_t *w = dar_want(p.jb);
    w->min_hit    = 9;
    w->min_fold   = 6;
    w             = dar_want(n);
    w->min_hit    = 17;
    w->min_fold   = 12;
  }
  S.post = post_dar;
}

/* One job B over a frame of 128 range bins and four overlapping slices of it,
 * all reading one A map */
static void case_dar_slices(void) {
  eu_scene_t     s;
  const unsigned frame = 128, slice = 32;
  dar_reset();
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);

  eu_desc_t a = dar_map_job(6, 0, frame, 0.01);
  unsigned  ja = dar_add(&a, 0);
  dar_describe(ja, &a, "job A");

  eu_desc_t full = job_default(5, 2, 0, frame);
  full.pass      = EU_PASS_RANGE;
  full.combine   = EU_COMBINE_AND;
  set_cfar(&full.rcfar, EU_MODE_CA, 8, 2, 0, 1, ca_scale(8, 1e-2));
  layout_t l = layout_for(&full);
  place(&full, &l);
  dar_set(&full, 2, 20480, &a);
  dar_require(dar_spread(32, 2, 20480, 6) >= 3, "slice hypotheses too close");
  eu_scene_init(&s, DAR_NOISE);
  /* Every target on a Doppler row of its own, three rows from the previous
   * target's, so no target masks another in the range CFAR or in the peak
   * confirmation */
  unsigned n = 0, offset = pick(32);
  int      ks[32], fold[32];
  for (unsigned b = 7; b < frame - 4; b += 9, n++) {
    ks[n]   = dar_signed((offset + 3 * n) % 32, 32);
    fold[n] = (int)pick(4) - 2;
    eu_scene_target(&s, b, (double)dar_wrap_bin(ks[n], 32), 400000);
  }
  for (unsigned b = slice; b < frame; b += slice) {
    for (unsigned side = 0; side < 2; side++, n++) {
      ks[n]   = dar_signed((offset + 3 * n) % 32, 32);
      fold[n] = side ? 1 : -2;
      eu_scene_target(&s, b - 1 + side, (double)dar_wrap_bin(ks[n], 32), 400000);
    }
  }
  eu_gen_power_map(S.init, &S.rng, &full, 0, frame, &s, 0.05, 0, 0);
  unsigned j0 = dar_add(&full, s.targets * 2);
  for (unsigned t = 0; t < s.targets; t++) {
    dar_put_hyp(&full, &a, ks[t], fold[t], (int)pick(3) - 1, s.target[t].r, 500000u + pick(1000), 1);
    dar_expect(j0, dar_wrap_bin(ks[t], 32), s.target[t].r, fold[t], 1, DAR_ANY);
  }
  dar_describe(j0, &full, "one instance");
  dar_want_t *w = dar_want(j0);
  w->min_hit    = s.targets;
  w->min_fold   = s.targets / 2;

  unsigned over = full.rcfar.p + full.rcfar.g + 1;
  S.inv              = INV_SLICES;
  S.inv_groups       = 2;
  S.inv_size         = 4;
  S.inv_group[0][0]  = j0;
  for (unsigned i = 0; i < 4; i++) {
    eu_desc_t d  = full;
    unsigned  lo = i * slice, hi = lo + slice;
    d.range_start = lo >= over ? lo - over : 0;
    d.range_count = (hi + over <= frame ? hi + over : frame) - d.range_start;
    d.rep_start   = lo;
    d.rep_count   = slice;
    d.rec_base    = alloc(16 * 1025);
    S.inv_group[1][i] = dar_add(&d, s.targets);
    dar_describe(S.inv_group[1][i], &d, "slice");
    dar_want(S.inv_group[1][i]);
  }
  S.post = post_dar;
}

/* Both maps scaled by 2^5, and A's map alone scaled */
static void case_dar_scale(void) {
  const unsigned shift = 5;
  eu_scene_t     s;
  dar_true_t     target[16];
  unsigned       ranges[64];
  dar_reset();
  new_ring_sized(0, 16, EU_DESC_SIZE_LARGE);

  eu_desc_t a[2], b[2];
  eu_scene_init(&s, DAR_NOISE);
  eu_rng_t saved = S.rng;
  for (unsigned v = 0; v < 2; v++) {
    a[v]       = job_default(7, 1, 396, 48);
    a[v].pass  = EU_PASS_RANGE;
    a[v].combine = EU_COMBINE_OR;
    layout_t l = layout_for(&a[v]);
    place(&a[v], &l);
    b[v]       = job_default(5, 1, 400, 40);
    b[v].pass  = EU_PASS_RANGE;
    b[v].combine = EU_COMBINE_DOPPLER;
    b[v].peak_en = 0;
    l          = layout_for(&b[v]);
    place(&b[v], &l);
    dar_set(&b[v], 3, 18432, &a[v]);
  }
  dar_require(dar_spread(32, 3, 18432, 7) >= 3, "scaled hypotheses too close");
  for (unsigned v = 0; v < 2; v++) {
    S.rng = saved;
    eu_gen_power_map(S.init, &S.rng, &a[v], 396, 444, &s, 0.03, v ? shift : 0, shift + 1);
    eu_gen_power_map(S.init, &S.rng, &b[v], 400, 440, &s, 0.0, v ? shift : 0, shift + 1);
  }
  dar_ranges(400, 440, ranges, 64);
  for (unsigned t = 0; t < 16; t++) {
    target[t] = (dar_true_t){(int)pick(32) - 16, t < 2 ? -4 : t < 4 ? 3 : (int)pick(8) - 4, ranges[t]};
    uint32_t pa = 100000u + pick(200000), pb = 100000u + pick(200000);
    int      offset = (int)pick(3) - 1;
    for (unsigned v = 0; v < 2; v++) {
      unsigned k = dar_wrap_bin(target[t].ks, 32);
      dar_put(&b[v], k, target[t].r, pb << (v ? shift : 0), 1);
      dar_put_hyp(&b[v], &a[v], target[t].ks, target[t].n, offset, target[t].r,
                  pa << (v ? shift : 0), 1);
      /* a rival of equal score on ranges 10 to 15, which the tie rule settles */
      if (t >= 10) {
        int rival = target[t].n == 0 ? 1 : -target[t].n;
        if (rival < -4 || rival > 3) rival = 0;
        dar_put_hyp(&b[v], &a[v], target[t].ks, rival, 0, target[t].r, pa << (v ? shift : 0), 1);
      }
    }
  }
  unsigned ja[2], jb[3];
  for (unsigned v = 0; v < 2; v++) {
    ja[v] = dar_add(&a[v], 0);
    dar_describe(ja[v], &a[v], v ? "job A scaled by 2^5" : "job A");
    jb[v] = dar_add(&b[v], 16);
    dar_describe(jb[v], &b[v], v ? "job B scaled by 2^5" : "job B");
    dar_want_t *w = dar_want(jb[v]);
    w->min_hit    = 16;
    w->min_fold   = 10;
    w->min_multi  = 6;
    w->min_tie    = 3;
  }

  /* B's own map unscaled against the scaled A map */
  eu_desc_t mixed = b[0];
  mixed.rec_base  = alloc(16ull * 1025);
  dar_set(&mixed, 3, 18432, &a[1]);
  jb[2] = dar_add(&mixed, 16);
  dar_describe(jb[2], &mixed, "job B against the scaled A map");
  dar_want(jb[2]);

  S.inv             = INV_SCALE;
  S.inv_shift       = shift;
  S.inv_size        = 2;
  S.inv_groups      = 1;
  S.inv_group[0][0] = jb[0];
  S.inv_group[0][1] = jb[1];
  dar.same[0][0]    = jb[0];
  dar.same[0][1]    = jb[2];
  dar.sames         = 1;
  S.post            = post_dar;
}

/* ===========================================================================
 * Random rings
 * =========================================================================== */

/* An A map of D_A rows over B's computed range, drawn with flags and powers
 * of every kind, at a base and stride that are multiples of 16 */
static void dar_random_map(eu_desc_t *d) {
  unsigned da   = 1u << d->dar_log2d, lo = d->range_start, hi = lo + d->range_count;
  uint64_t row  = round_up(4ull * (hi - lo) + 16, 16) + 16ull * pick(4);
  uint64_t area = alloc(row * da + 64);
  unsigned prob = pick_in(1, 40);
  d->dar_row_stride = (uint32_t)row;
  d->dar_pm_base    = (area - (4ull * lo & ~15ull)) & EU_MEM_ADDR_MASK;
  for (unsigned k = 0; k < da; k++)
    for (unsigned r = lo; r < hi; r++) {
      uint32_t w = (uint32_t)eu_rng_next(&S.rng) >> (1 + pick(31));
      if (chance(5)) w = 0x7FFFFFFFu - pick(2);
      if (chance(5)) w = 1000;
      if (chance(prob)) w |= 0x80000000u;
      eu_mem_wr32(S.init, dar_cell_addr(d, k, r), w);
    }
}

static void dar_random_draw(eu_desc_t *d, int keep_valid) {
  d->dar_folds = pick_in(1, 4);
  d->dar_log2d = pick_in(5, 9);
  switch (pick(4)) {
    case 0: d->dar_ratio = pick_in(1, 1048575); break;
    case 1: d->dar_ratio = pick_in(4096, 65536); break;
    case 2: d->dar_ratio = (uint32_t)pick_in(1, 64) << 13; break;
    default: d->dar_ratio = pick_in(8192, 294912); break;
  }
  d->dar_en = 1;
  dar_random_map(d);
  if (!keep_valid && chance(6)) {
    switch (pick(5)) {
      case 0: d->dar_folds = chance(50) ? 0 : pick_in(5, 7); break;
      case 1: d->dar_ratio = chance(50) ? 0 : 1048576u + pick(1000); break;
      case 2: d->dar_log2d = chance(50) ? pick(5) : pick_in(10, 15); break;
      case 3: d->dar_pm_base += 4 * pick_in(1, 3); break;
      default: d->dar_row_stride += 4 * pick_in(1, 3); break;
    }
  }
}

/* The clutter-map ring of angle jobs with DAR fields drawn for most of its
 * descriptors, each reading an A map of its own that no job writes */
static void case_dar_random(void) {
  dar_reset();
  ang_random_cm = 1;
  case_ang_random();
  ang_random_cm = 0;
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    job_t     *j        = &S.job[0][n];
    eu_desc_t  d        = j->desc;
    int        injected = 0, drawn = chance(75);

    /* a job with an error planted in it must still reach it */
    for (unsigned i = 0; i < S.injects; i++)
      injected |= eu_case_classify(S.inj[i].addr, S.inj[i].write) / 16 == (int)n;
    if (drawn) dar_random_draw(&d, injected || eu_desc_validate(&d) != 0);

    /* A job of hundreds of records gets a record limit in their midst,
     * unless an error is planted in it, so the ring stays short. The DAR
     * reads of a job stay near 12,000, with fewer folds for more records. */
    if (eu_desc_validate(&d) == 0) {
      eu_job_res_t res     = cm_dry(&d, NULL, 0);
      uint32_t     records = res.records < d.rec_limit ? res.records : d.rec_limit;
      if (records > DAR_RANDOM_RECORDS && !injected) {
        d.rec_limit = pick_in(DAR_RANDOM_RECORDS / 2, DAR_RANDOM_RECORDS);
        records     = d.rec_limit;
      }
      while (d.dar_en && d.dar_folds > 1 && (uint64_t)records * (3u << d.dar_folds) > 12000)
        d.dar_folds--;
      if (d.dar_en) S.work += (uint64_t)records * (60u << d.dar_folds);
    }
    j->desc = d;
    write_desc(j->desc_addr, &j->desc);
    if (!drawn) continue;
    dar_want(n);
    printf("dar_random job %u: DAR_EN, H %u, rho %u, D_A %u, map %010llx stride %u, REC_LIMIT %u, "
           "rule %u\n", n, 1u << d.dar_folds, d.dar_ratio, 1u << d.dar_log2d,
           (unsigned long long)d.dar_pm_base, d.dar_row_stride, d.rec_limit,
           eu_desc_validate(&j->desc));
  }
  dar.ring_hit  = 1;
  dar.ring_fold = 1;
  S.post        = post_dar;
}
