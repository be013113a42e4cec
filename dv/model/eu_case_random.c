/* =============================================================================
 * eu_case_random.c : constrained-random descriptor ring on a fixed seed
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, ahead of its case table, because
 * it builds its ring with the case state and helpers of that file. */

int  eu_rand_plan(int index, int *tag, int *count, int *delay, long long *addr, int *write);
void eu_rand_event(int index, int kind, long long cycle);
int  eu_rand_resolve(void);

#define RAND_VALID      36
#define RAND_ABORTS     4
#define RAND_ABORT_ERRS 4
#define RAND_RULES      13
#define RAND_SNAP_MAX   3000
#define RAND_REC_MAX    600

/* Reads are answered no sooner than RAND_RD_LAT_MIN cycles after their
 * address, so an ABORT written up to RAND_READ_DELAY cycles after a read
 * address of a job lands before that job can end */
#define RAND_RD_LAT_MIN 120
#define RAND_READ_DELAY 100

/* An ABORT whose handshake falls this many cycles or fewer before the
 * completion write appears on AW or W may be taken or ignored */
#define RAND_CPL_LEAD   4

/* Abort triggers, as in tb_random.svh */
enum { TRIG_NONE = 0, TRIG_FETCH, TRIG_BURST, TRIG_ERR_ISSUE, TRIG_ERR_RESP };

/* Order of the abort and the error response on one descriptor */
enum { ORDER_ERR_FIRST = 0, ORDER_ISSUED, ORDER_ABORT_FIRST, ORDERS };

/* Job events seen on the bus, as reported by the testbench */
enum {
  EV_FETCH = 0,
  EV_FETCH_END,
  EV_DATA,
  EV_DOPPLER_WR,
  EV_RANGE,
  EV_CPL,
  EV_CPL_ISSUE,
  EV_ERR_ISSUE,
  EV_ERR_RESP,
  EV_ABORT,
  EV_AFTER,
  EV_LAST_AFTER,
  EV_COUNT
};

/* What a planned abort did */
enum { EFFECT_NONE = 0, EFFECT_ABORTED, EFFECT_AXI, EFFECT_IGNORED, EFFECT_MISSED };

typedef enum {
  ROLE_NORMAL = 0,
  ROLE_BIG,
  ROLE_WIDE_RANGE,
  ROLE_WIDE_DOPPLER,
  ROLE_INJECT,
  ROLE_ABORT,
  ROLE_ABORT_ERR,
  ROLE_INVALID
} role_t;

typedef struct {
  role_t   role;
  int      inject;     /* access class of an injected error, or -1 */
  int      inj;        /* its entry in the case's injection list, or -1 */
  unsigned rule;       /* validation rule an invalid descriptor breaks */
  int      order;      /* abort and error order of an abort-and-error job */
  int      trig;       /* abort trigger */
  unsigned trig_tag;   /* buffer whose bursts are counted */
  unsigned trig_count; /* burst of that buffer that sets off the abort */
  unsigned trig_delay; /* cycles from the trigger to the ABORT write */
  uint32_t bursts[EU_ACC_TAGS];
  int64_t  ev[EV_COUNT];
  int      effect;
  unsigned detections;
  int      mid_row;
  int      near_page;
  int      crosses_page;
  int      padded;
  char     outcome[96];
} rand_job_t;

/* Decks deal every listed value once, in random order, before repeating */
typedef struct {
  unsigned value[16];
  unsigned count;
  unsigned next;
} deck_t;

static struct {
  rand_job_t job[MAX_JOBS];
  unsigned   jobs;
  int        errors;
  deck_t     dmode, rmode, combine, log2d, nlog2, kcat, gcat, pcat, edge, pass, order;
  eu_desc_t  poison;
  eu_rng_t   bfp;
} R;

static unsigned pick(unsigned n) { return eu_rng_below(&S.rng, n); }
static unsigned pick_in(unsigned lo, unsigned hi) { return lo + pick(hi - lo + 1); }
static int      chance(unsigned percent) { return pick(100) < percent; }

static void deck_init(deck_t *deck, const unsigned *values, unsigned count) {
  memset(deck, 0, sizeof(*deck));
  memcpy(deck->value, values, count * sizeof(unsigned));
  deck->count = count;
  deck->next  = count;
}

static unsigned deck_draw(deck_t *deck) {
  if (deck->next == deck->count) {
    for (unsigned i = deck->count - 1; i > 0; i--) {
      unsigned j = pick(i + 1), t = deck->value[i];
      deck->value[i] = deck->value[j];
      deck->value[j] = t;
    }
    deck->next = 0;
  }
  return deck->value[deck->next++];
}

/* ===========================================================================
 * Buffer placement
 * =========================================================================== */

/* Buffers start just below a 4-KB boundary, on one, or anywhere in a page */
static uint64_t rand_alloc(uint64_t size, rand_job_t *rj) {
  uint64_t page = round_up(S.next, 4096), base;
  switch (pick(4)) {
    case 0: base = page + 4096 - 16ull * (1 + pick(8)); break;
    case 1: base = page + 4096 - 16ull * (9 + pick(56)); break;
    case 2: base = page; break;
    default: base = page + 16ull * pick(256); break;
  }
  if (rj && (base & 4095) >= 4096 - 1024) rj->near_page = 1;
  if (rj && size > 0 && (base >> 12) != ((base + size - 1) >> 12)) rj->crosses_page = 1;
  S.next = base + size + 4096;
  return base;
}

static void place_doppler(eu_desc_t *d, rand_job_t *rj) {
  unsigned D = dsize(d), R_ = d->range_count, C = d->chan, rs = d->range_start;
  unsigned pad = chance(50);
  uint64_t run = 4ull * R_, size;
  rj->padded |= pad;

  if (chance(70)) {
    d->cube_chirp_stride = (uint32_t)(run + 4ull * pad * pick(6));
    d->cube_chan_stride  = (uint32_t)((uint64_t)d->cube_chirp_stride * D + 4ull * pad * pick(9));
    size                 = (uint64_t)d->cube_chan_stride * C;
  } else {
    d->cube_chan_stride  = (uint32_t)(run + 4ull * pad * pick(6));
    d->cube_chirp_stride = (uint32_t)((uint64_t)d->cube_chan_stride * C + 4ull * pad * pick(9));
    size                 = (uint64_t)d->cube_chirp_stride * D;
  }
  uint64_t area = rand_alloc(size + 64, rj) + 4ull * pick(4);
  d->cube_base  = (area - 4ull * rs) & EU_MEM_ADDR_MASK;

  if (chance(70)) {
    d->dc_range_stride = (uint32_t)(4ull * D + 16ull * pad * pick(3));
    d->dc_chan_stride  = (uint32_t)((uint64_t)d->dc_range_stride * R_ + 16ull * pad * pick(4));
    size               = (uint64_t)d->dc_chan_stride * C;
  } else {
    d->dc_chan_stride  = (uint32_t)(4ull * D + 16ull * pad * pick(3));
    d->dc_range_stride = (uint32_t)((uint64_t)d->dc_chan_stride * C + 16ull * pad * pick(4));
    size               = (uint64_t)d->dc_range_stride * R_;
  }
  area       = rand_alloc(size, rj);
  d->dc_base = (area - (uint64_t)rs * d->dc_range_stride) & EU_MEM_ADDR_MASK;
  d->win_base = rand_alloc(2ull * D, rj);
}

static void place_power_map(eu_desc_t *d, rand_job_t *rj) {
  unsigned pad = chance(50);
  uint64_t row = round_up(4ull * d->range_count, 16);
  if (pad) row += 16ull * (chance(20) ? pick_in(64, 300) : pick_in(1, 3));
  rj->padded |= pad;
  uint64_t area    = rand_alloc(row * dsize(d) + 32, rj);
  d->pm_row_stride = (uint32_t)row;
  d->pm_base       = (area - (4ull * d->range_start & ~15ull)) & EU_MEM_ADDR_MASK;
}

/* Record and snapshot buffers for up to records records. A limit above the
 * buffer is given address space that no other buffer uses, because the bus
 * monitor attributes every address below REC_BASE + 16 * REC_LIMIT to it. */
static void place_records(eu_desc_t *d, unsigned records, rand_job_t *rj) {
  uint64_t span = 16ull * (d->rec_limit > records ? d->rec_limit : records);
  d->rec_base   = rand_alloc(16ull * (records + 1), rj);
  if (S.next < d->rec_base + span + 4096) S.next = d->rec_base + span + 4096;
  if (d->snap_en) {
    unsigned pad   = chance(40);
    d->snap_stride = (uint32_t)(round_up(4ull * d->chan, 16) + 16ull * pad * pick_in(1, 3));
    d->snap_base   = rand_alloc((uint64_t)d->snap_stride * (records + 1), rj);
    span           = (uint64_t)d->snap_stride * (d->rec_limit > records ? d->rec_limit : records);
    if (S.next < d->snap_base + span + 4096) S.next = d->snap_base + span + 4096;
  } else {
    d->snap_stride = 16u * pick(8);
    d->snap_base   = 0;
  }
}

/* ===========================================================================
 * CFAR parameters
 * =========================================================================== */

/* Mean statistic on unit-mean exponential cells, by a short Monte Carlo */
static double mean_stat(unsigned mode, unsigned rank, unsigned nlog2, unsigned p, int one_sided) {
  const eu_mc_det_t det  = {mode, p, nlog2, rank};
  double            mean = eu_mc_mean_stat(&det, one_sided, 40, &S.rng);
  return mean > 1e-6 ? mean : 1e-6;
}

/* Scale for a threshold of t times the cell mean, t log-uniform in [2.5, 12] */
static void draw_scale(unsigned mode, unsigned rank, unsigned nlog2, unsigned p, int one_sided,
                       uint32_t *m, uint32_t *e) {
  double t = 2.5 * pow(12.0 / 2.5, eu_rng_uniform(&S.rng));
  eu_scale(t / mean_stat(mode, rank, nlog2, p, one_sided), m, e);
}

/* One pass's estimator. wmax bounds P + G. Fields a mode does not use are
 * drawn at random, since the block must ignore them. */
static void draw_cfar(eu_cfar_cfg_t *c, unsigned mode, unsigned wmax, unsigned force_p) {
  unsigned gcat = deck_draw(&R.gcat);
  unsigned gmax = wmax >= 10 ? 8 : wmax - 2;
  c->mode       = mode;
  c->g          = gcat == 0 ? 0 : gcat == 1 ? gmax : pick_in(0, gmax);
  unsigned pmax = wmax - c->g < 64 ? wmax - c->g : 64;
  unsigned pcat = deck_draw(&R.pcat);
  if (force_p || pcat == 1) c->p = pmax;
  else if (pcat == 0) c->p = 2;
  else if (pcat == 2) c->p = pick_in(2, pmax < 8 ? pmax : 8);
  else c->p = pick_in(2, pmax);

  c->nlog2 = pick(4);
  if (mode == EU_MODE_SUM) {
    c->nlog2 = deck_draw(&R.nlog2);
    if ((1u << c->nlog2) > pmax && (1u << c->nlog2) <= wmax) {
      c->g = 0;
      pmax = wmax < 64 ? wmax : 64;
    }
    while ((1u << c->nlog2) > pmax) c->nlog2--;
    unsigned n = 1u << c->nlog2;
    c->p -= c->p % n;
    if (c->p < n) c->p = n;
    if (c->p < 2) c->p = 2;
  }

  unsigned cells = mode == EU_MODE_SUM ? 2 * c->p >> c->nlog2 : 2 * c->p;
  unsigned kcat  = deck_draw(&R.kcat);
  if (mode == EU_MODE_OS || mode == EU_MODE_CM || mode == EU_MODE_SUM) {
    c->k = kcat == 0 ? 1 : kcat == 1 ? cells : pick_in(1, cells);
  } else {
    c->k = pick(256);
  }
  unsigned rank = c->k ? c->k : 1;
  draw_scale(mode, rank, c->nlog2, c->p, 0, &c->m, &c->e);
}

/* ===========================================================================
 * Descriptors
 * =========================================================================== */

static unsigned draw_channels(void) {
  if (chance(70)) return pick_in(1, 6);
  if (chance(65)) return pick_in(7, 16);
  return pick_in(17, 64);
}

/* Work of a job in cycles, roughly, for the summary */
static uint64_t job_cycles(const eu_desc_t *d, unsigned records) {
  uint64_t D = dsize(d), cycles = 600;
  if (eu_desc_validate(d) != 0) return cycles;
  if (d->pass & EU_PASS_DOPPLER) {
    uint64_t tiles = (d->range_count + 15) / 16;
    cycles += D * 13 + (uint64_t)d->range_count * D * d->chan / 2 +
              tiles * (16 * (D + 2 * (d->dcfar.p + d->dcfar.g)) + 800);
  }
  if (d->pass & EU_PASS_RANGE) {
    cycles += D * (d->range_count + 2 * (d->rcfar.p + d->rcfar.g) + 40);
    if (d->snap_en) cycles += (uint64_t)records * d->chan * 7;
  }
  return cycles;
}

static void fill_scene_cube(const eu_desc_t *d) {
  eu_scene_t s;
  double     noise = 200.0 + pick(2800);
  unsigned   lo = d->range_start, hi = lo + d->range_count;
  eu_scene_init(&s, noise);
  eu_scene_random(&s, &S.rng, lo, hi, dsize(d), pick_in(1, 6), 2.0 * noise, 6.0 * noise);
  if (d->range_count > 8 && chance(50))
    eu_scene_cluster(&s, &S.rng, lo + pick(d->range_count - 4), pick(dsize(d)), 3, 3.0 * noise);
  if (chance(30)) {
    s.edge_bin  = lo + pick(d->range_count);
    s.edge_gain = 2.0 + 2.0 * eu_rng_uniform(&S.rng);
  }
  fill_doppler_inputs(d, &s, (eu_win_kind_t)pick(3), lo, hi);
}

static void fill_scene_map(const eu_desc_t *d) {
  eu_scene_t s;
  double     mean = 1000.0 * pow(1000.0, eu_rng_uniform(&S.rng));
  unsigned   lo = d->range_start, hi = lo + d->range_count;
  eu_scene_init(&s, mean);
  if (chance(30)) s.quantum = 1u << pick_in(4, 12);
  eu_scene_random(&s, &S.rng, lo, hi, dsize(d), pick_in(2, 10), 8.0 * mean, 40.0 * mean);
  if (chance(30)) {
    s.edge_bin  = lo + pick(d->range_count);
    s.edge_gain = 3.0;
  }
  eu_gen_power_map(S.init, &S.rng, d, lo, hi, &s, 0.3 * eu_rng_uniform(&S.rng), 0, 0);
}

/* A random access of one class in the model's run of a descriptor */
typedef struct {
  eu_acc_t tag;
  uint64_t seen;
  uint64_t addr;
} sample_t;

static void sample_access(void *arg, uint64_t addr, unsigned len, int write, eu_acc_t tag,
                          uint32_t index) {
  sample_t *s = arg;
  (void)len;
  (void)write;
  (void)index;
  if (tag != s->tag) return;
  s->seen++;
  if (pick((unsigned)(s->seen < 0xFFFFFFFFull ? s->seen : 0xFFFFFFFFull)) == 0) s->addr = addr;
}

static int sample_inject(const eu_desc_t *d, eu_acc_t tag, uint64_t *addr) {
  eu_mem_t    *tmp  = eu_mem_new(EU_FILL_PATTERN);
  uint64_t     desc = 0xFF00000000ull;
  uint32_t     w[EU_DESC_WORDS];
  eu_job_res_t res;
  sample_t     s = {tag, 0, 0};
  eu_mem_copy(tmp, S.init);
  eu_desc_encode(d, w);
  for (unsigned i = 0; i < EU_DESC_WORDS; i++) eu_mem_wr32(tmp, desc + 4 * i, w[i]);
  eu_model_job(tmp, desc, EU_PASS_BOTH, &res, sample_access, &s);
  eu_mem_free(tmp);
  *addr = s.addr;
  return s.seen != 0;
}

/* Beats of every buffer in the model's run of a descriptor */
typedef struct {
  uint64_t *beat[EU_ACC_TAGS];
  size_t    count[EU_ACC_TAGS];
  size_t    room[EU_ACC_TAGS];
} beats_t;

static void beat_access(void *arg, uint64_t addr, unsigned len, int write, eu_acc_t tag,
                        uint32_t index) {
  beats_t *b = arg;
  (void)write;
  (void)index;
  if (len == 0) return;
  for (uint64_t a = addr & ~15ull; a <= ((addr + len - 1) & ~15ull); a += 16) {
    if (b->count[tag] == b->room[tag]) {
      b->room[tag] = b->room[tag] ? 2 * b->room[tag] : 1024;
      b->beat[tag] = realloc(b->beat[tag], b->room[tag] * sizeof(uint64_t));
    }
    b->beat[tag][b->count[tag]++] = a;
  }
}

static int cmp_beat(const void *a, const void *b) {
  uint64_t x = *(const uint64_t *)a, y = *(const uint64_t *)b;
  return x < y ? -1 : x > y;
}

/* Fewest bursts that can carry every beat of each buffer. A burst covers at
 * most 16 beats in one 4-KB page, so the greedy cover of the sorted beats is
 * a lower bound whatever the block's burst plan. */
static void fewest_bursts(const eu_desc_t *d, uint32_t bursts[EU_ACC_TAGS]) {
  eu_mem_t    *tmp  = eu_mem_new(EU_FILL_PATTERN);
  uint64_t     desc = 0xFF00000000ull;
  uint32_t     w[EU_DESC_WORDS];
  eu_job_res_t res;
  beats_t      b;
  memset(&b, 0, sizeof(b));
  eu_mem_copy(tmp, S.init);
  eu_desc_encode(d, w);
  for (unsigned i = 0; i < EU_DESC_WORDS; i++) eu_mem_wr32(tmp, desc + 4 * i, w[i]);
  eu_model_job(tmp, desc, EU_PASS_BOTH, &res, beat_access, &b);
  eu_mem_free(tmp);

  for (unsigned t = 0; t < EU_ACC_TAGS; t++) {
    bursts[t] = 0;
    if (b.count[t] == 0) continue;
    qsort(b.beat[t], b.count[t], sizeof(uint64_t), cmp_beat);
    for (size_t i = 0; i < b.count[t];) {
      uint64_t end  = b.beat[t][i] + 256;
      uint64_t page = (b.beat[t][i] | 4095) + 1;
      if (end > page) end = page;
      while (i < b.count[t] && b.beat[t][i] < end) i++;
      bursts[t]++;
    }
    free(b.beat[t]);
  }
}

static int needs_doppler(int inject) {
  return inject == EU_ACC_WIN || inject == EU_ACC_CUBE || inject == EU_ACC_DC ||
         inject == EU_ACC_PM_WR;
}
static int needs_records(int inject) {
  return inject == EU_ACC_GATHER || inject == EU_ACC_SNAP || inject == EU_ACC_REC;
}

/* A valid descriptor of the given role, with its inputs and buffers */
static eu_desc_t draw_valid(rand_job_t *rj) {
  eu_desc_t d;
  memset(&d, 0, sizeof(d));
  d.pass = deck_draw(&R.pass);
  if (needs_doppler(rj->inject) && !(d.pass & EU_PASS_DOPPLER)) d.pass = EU_PASS_BOTH;
  if ((rj->inject == EU_ACC_PM_RD || needs_records(rj->inject)) && !(d.pass & EU_PASS_RANGE))
    d.pass = EU_PASS_RANGE;
  if (rj->role == ROLE_BIG) d.pass = chance(50) ? EU_PASS_DOPPLER : EU_PASS_BOTH;
  if (rj->role == ROLE_WIDE_RANGE) d.pass = EU_PASS_RANGE;
  if (rj->role == ROLE_WIDE_DOPPLER) d.pass = chance(50) ? EU_PASS_DOPPLER : EU_PASS_BOTH;
  if (rj->role == ROLE_ABORT) d.pass = chance(70) ? EU_PASS_BOTH : EU_PASS_DOPPLER;
  if (rj->role == ROLE_ABORT_ERR && rj->trig == TRIG_BURST) d.pass = EU_PASS_BOTH;

  d.irq_en    = chance(70);
  d.snap_en   = needs_records(rj->inject) && rj->inject != EU_ACC_REC ? 1 : chance(35);
  d.peak_en   = chance(50);
  d.edge      = deck_draw(&R.edge);
  d.combine   = deck_draw(&R.combine);
  d.log2d     = rj->role == ROLE_BIG ? 5 : rj->role == ROLE_WIDE_DOPPLER ? 8 + pick(2)
              : rj->role == ROLE_WIDE_RANGE ? 5 : deck_draw(&R.log2d);
  d.nci_shift   = chance(85) ? pick_in(0, 10) : pick(32);
  d.stage_scale = chance(80) ? 0x1FF : pick(512);
  d.chan        = rj->role == ROLE_BIG ? pick_in(64, 256) : draw_channels();
  unsigned D    = dsize(&d);

  /* computed range */
  unsigned rc;
  if (rj->role == ROLE_BIG) rc = pick_in(1, 5);
  else if (rj->role == ROLE_WIDE_RANGE) rc = pick_in(2 * 72 + 1, 260);
  else if (rj->role == ROLE_WIDE_DOPPLER) rc = pick_in(1, 4);
  else if (d.pass == EU_PASS_RANGE) rc = chance(80) ? pick_in(5, 64) : pick_in(65, 200);
  else if (d.pass == EU_PASS_DOPPLER) rc = chance(25) ? pick_in(1, 4) : pick_in(5, 48);
  else rc = pick_in(5, 48);
  if ((d.pass & EU_PASS_RANGE) && rc < 5) rc = pick_in(5, 8);
  if (d.log2d >= 8 && (d.pass & EU_PASS_DOPPLER) && rc > 12) rc = pick_in(5, 12);
  if (d.log2d >= 8 && d.pass == EU_PASS_RANGE && rc > 64) rc = pick_in(5, 64);
  if (d.log2d >= 8 && d.chan > 8) d.chan = pick_in(1, 8);
  if (rj->role != ROLE_BIG && d.pass == EU_PASS_BOTH && d.chan * rc * D > 40000)
    d.chan = 1 + 40000 / (rc * D);
  if (d.chan > 256) d.chan = 256;
  d.range_count = rc;
  d.range_start = chance(25) ? 16 * pick((1024 - rc) / 16 + 1) : pick(1024 - rc + 1);
  if (d.range_start + rc > 1024) d.range_start = 1024 - rc;

  /* reported range */
  if (chance(60) || needs_records(rj->inject)) {
    d.rep_start = d.range_start;
    d.rep_count = rc;
  } else {
    d.rep_start = d.range_start + pick(rc + 1);
    d.rep_count = chance(5) ? 0 : pick(d.range_start + rc - d.rep_start + 1);
  }

  /* estimators */
  if (d.pass & EU_PASS_DOPPLER) {
    draw_cfar(&d.dcfar, deck_draw(&R.dmode), (D - 1) / 2, rj->role == ROLE_WIDE_DOPPLER);
  } else {
    d.dcfar.p = pick(128), d.dcfar.g = pick(16), d.dcfar.nlog2 = pick(4);
    d.dcfar.mode = pick(8), d.dcfar.k = pick(256), d.dcfar.m = pick(65536), d.dcfar.e = pick(32);
  }
  if (d.pass & EU_PASS_RANGE) {
    draw_cfar(&d.rcfar, deck_draw(&R.rmode), (rc - 1) / 2, rj->role == ROLE_WIDE_RANGE);
    if (rj->role == ROLE_WIDE_RANGE) {
      d.rcfar.mode  = EU_MODE_SUM;
      d.rcfar.nlog2 = 3;
      d.rcfar.k     = pick_in(1, 2 * d.rcfar.p / 8);
      draw_scale(EU_MODE_SUM, d.rcfar.k, 3, d.rcfar.p, 0, &d.rcfar.m, &d.rcfar.e);
    }
    unsigned side = d.rcfar.mode == EU_MODE_SUM ? d.rcfar.p >> d.rcfar.nlog2 : d.rcfar.p;
    unsigned kcat = deck_draw(&R.kcat);
    d.edge_k      = kcat == 0 ? 1 : kcat == 1 ? side : pick_in(1, side);
    if (d.rcfar.mode <= EU_MODE_SO) d.edge_k = pick(128);
    draw_scale(d.rcfar.mode, d.edge_k ? d.edge_k : 1, d.rcfar.nlog2, d.rcfar.p, 1, &d.edge_m,
               &d.edge_e);
  } else {
    d.rcfar.p = pick(128), d.rcfar.g = pick(16), d.rcfar.nlog2 = pick(4);
    d.rcfar.mode = pick(8), d.rcfar.k = pick(256), d.rcfar.m = pick(65536), d.rcfar.e = pick(32);
    d.edge_k = pick(128), d.edge_m = pick(65536), d.edge_e = pick(32);
  }

  /* inputs */
  if (d.pass & EU_PASS_DOPPLER) {
    place_doppler(&d, rj);
    place_power_map(&d, rj);
    fill_scene_cube(&d);
  } else {
    place_power_map(&d, rj);
    fill_scene_map(&d);
    if (d.snap_en) {
      d.dc_range_stride = (uint32_t)(4ull * D + 16ull * pick(3));
      d.dc_chan_stride  = (uint32_t)((uint64_t)d.dc_range_stride * rc + 16ull * pick(4));
      d.dc_base = (rand_alloc((uint64_t)d.dc_chan_stride * d.chan, rj) -
                   (uint64_t)d.range_start * d.dc_range_stride) & EU_MEM_ADDR_MASK;
      fill_dc(&d);
    }
  }

  /* record limit, from the detections of the model */
  if (d.pass & EU_PASS_RANGE) {
    static uint32_t rec[4096][4];
    unsigned        found = dry_records(&d, rec, 4096, NULL);
    for (unsigned tries = 0; needs_records(rj->inject) && found < 2 && tries < 6; tries++) {
      d.combine  = EU_COMBINE_RANGE;
      d.peak_en  = 0;
      d.rcfar.m  = d.rcfar.m / 8 ? d.rcfar.m / 8 : 1;
      d.edge_m   = d.edge_m / 8 ? d.edge_m / 8 : 1;
      found      = dry_records(&d, rec, 4096, NULL);
    }
    if (needs_records(rj->inject) && found < 2) {
      d.rcfar.m = 0;
      d.edge_m  = 0;
      found     = dry_records(&d, rec, 4096, NULL);
    }
    rj->detections = found;
    unsigned limit = found;
    switch (pick(6)) {
      case 0: limit = 0xFFFFF; break;
      case 1: limit = found; break;
      case 2:
      case 3:
        for (unsigned i = 1 + pick(found > 2 ? found / 2 : 1); i + 1 < found && i < 4096; i++) {
          if (EU_REC_DOPPLER(rec[i][0]) == EU_REC_DOPPLER(rec[i - 1][0])) {
            limit       = i;
            rj->mid_row = 1;
            break;
          }
        }
        break;
      case 4: limit = pick(found + 1); break;
      default: limit = chance(50) ? 0 : found + pick_in(1, 40); break;
    }
    if (needs_records(rj->inject) && limit < 2) limit = found;
    unsigned cap = limit < found ? limit : found;
    if (cap > RAND_REC_MAX) cap = RAND_REC_MAX;
    if (d.snap_en && (uint64_t)cap * d.chan > RAND_SNAP_MAX) cap = RAND_SNAP_MAX / d.chan;
    if (cap < 2 && needs_records(rj->inject)) cap = 2;
    if (cap < limit && cap < found) {
      limit       = cap;
      rj->mid_row = 0;
    }
    if (limit == 0xFFFFF && d.snap_en) limit = found + pick(20);
    d.rec_limit = limit;
    place_records(&d, cap, rj);
  } else {
    d.rec_limit = pick(1u << 20);
    d.rec_base  = 0;
    d.snap_base = 0;
    d.snap_stride = 0;
  }

  /* DC_BFP comes from a generator of its own, so every other draw of the ring
   * stays as it was. A job whose error address or abort trigger is drawn from
   * its Doppler-cube accesses keeps it clear, because their number changes. */
  if (rj->inject != EU_ACC_DC && rj->inject != EU_ACC_GATHER && rj->role != ROLE_ABORT &&
      rj->role != ROLE_ABORT_ERR)
    d.dc_bfp = eu_rng_below(&R.bfp, 2);
  return d;
}

/* An invalid descriptor that breaks exactly the given rule */
static eu_desc_t draw_invalid(unsigned rule) {
  for (unsigned tries = 0; tries < 200; tries++) {
    eu_desc_t d = R.poison;
    d.pass      = rule >= 10 ? (chance(50) ? EU_PASS_RANGE : EU_PASS_BOTH)
                : rule >= 7  ? (chance(50) ? EU_PASS_DOPPLER : EU_PASS_BOTH)
                             : pick_in(1, 3);
    eu_cfar_cfg_t *c = rule >= 10 ? &d.rcfar : &d.dcfar;
    switch (rule) {
      case 1: d.pass = 0; break;
      case 2: d.log2d = chance(50) ? pick(5) : pick_in(10, 15); break;
      case 3: d.chan = chance(30) ? 0 : pick_in(257, 511); break;
      case 4:
        if (chance(30)) d.range_count = 0;
        else if (chance(40)) d.range_count = pick_in(1025, 2047);
        else d.range_start = pick_in(1024 - d.range_count + 1, 1023);
        d.rep_start = d.range_start;
        d.rep_count = 0;
        break;
      case 5:
        if (chance(50)) d.rep_start = d.range_start - 1 - pick(d.range_start);
        else d.rep_count = d.range_count + 1 + pick(8) - (d.rep_start - d.range_start);
        break;
      case 6:
        switch (pick(6)) {
          case 0: d.cube_base += pick_in(1, 3); break;
          case 1: d.cube_chirp_stride += pick_in(1, 3); break;
          case 2: d.dc_chan_stride += 4 * pick_in(1, 3); break;
          case 3: d.pm_row_stride += 4 * pick_in(1, 3); break;
          case 4: d.snap_stride += 4 * pick_in(1, 3); break;
          default: d.win_base += 4 * pick_in(1, 3); break;
        }
        break;
      case 7:
      case 10:
        switch (pick(5)) {
          case 0: c->p = chance(50) ? pick(2) : pick_in(65, 127); break;
          case 1: c->g = pick_in(9, 15); break;
          case 2: c->mode = pick_in(6, 7); break;
          case 3: c->mode = EU_MODE_SUM; c->nlog2 = pick_in(1, 3); c->p = (1u << c->nlog2) + 1;
                  c->k = 1; break;
          default: c->p = 1; break;
        }
        break;
      case 8: c->g = pick(9); c->p = pick_in(2, 64); d.log2d = pick_in(5, 7); break;
      case 11: c->g = pick(9); c->p = pick_in(2, 64); break;
      case 9:
      case 12:
        c->p     = pick_in(2, 8);
        c->g     = pick(3);
        c->mode  = pick_in(EU_MODE_OS, EU_MODE_SUM);
        c->nlog2 = c->mode == EU_MODE_SUM ? (c->p % 2 ? 0 : 1) : pick(4);
        c->k     = chance(30) ? 0
                 : (c->mode == EU_MODE_SUM ? (2 * c->p >> c->nlog2) : 2 * c->p) + pick_in(1, 20);
        break;
      default:
        d.edge     = 1;
        c->p       = pick_in(2, 8);
        c->g       = pick(3);
        c->mode    = pick_in(EU_MODE_OS, EU_MODE_SUM);
        c->nlog2   = c->mode == EU_MODE_SUM ? (c->p % 2 ? 0 : 1) : 0;
        c->k       = 1;
        d.edge_k   = chance(30) ? 0 : (c->p >> c->nlog2) + pick_in(1, 20);
        break;
    }
    if (eu_desc_validate(&d) == rule) return d;
  }
  fprintf(stderr, "random: no descriptor found for validation rule %u\n", rule);
  abort();
}

/* ===========================================================================
 * Ring
 * =========================================================================== */

static void shuffle_units(unsigned (*unit)[2], unsigned count) {
  for (unsigned i = count - 1; i > 0; i--) {
    unsigned j = pick(i + 1);
    unsigned a = unit[i][0], b = unit[i][1];
    unit[i][0] = unit[j][0], unit[i][1] = unit[j][1];
    unit[j][0] = a, unit[j][1] = b;
  }
}

static void describe(unsigned n, const eu_desc_t *d, const rand_job_t *rj) {
  static const char *const role[] = {"",      "many channels",   "wide range", "wide Doppler",
                                     "error", "abort",           "abort and error",
                                     "invalid"};
  static const char *const mode[] = {"CA", "GO", "SO", "OS", "CM", "SUM", "?6", "?7"};
  unsigned                 rule   = eu_desc_validate(d);
  printf("draw %2u: pass %u D %3u C %3u R [%4u, +%4u) rep [%4u, +%4u)", n, d->pass, 1u << (d->log2d & 15),
         d->chan, d->range_start, d->range_count, d->rep_start, d->rep_count);
  if (rule == 0 && (d->pass & EU_PASS_DOPPLER))
    printf(" | dop %s P %u G %u n %u k %u", mode[d->dcfar.mode & 7], d->dcfar.p, d->dcfar.g,
           d->dcfar.mode == EU_MODE_SUM ? 1u << d->dcfar.nlog2 : 1, d->dcfar.k);
  if (rule == 0 && (d->pass & EU_PASS_RANGE))
    printf(" | rng %s P %u G %u n %u k %u edge %u ke %u comb %u peak %u snap %u limit %u of %u",
           mode[d->rcfar.mode & 7], d->rcfar.p, d->rcfar.g,
           d->rcfar.mode == EU_MODE_SUM ? 1u << d->rcfar.nlog2 : 1, d->rcfar.k, d->edge,
           d->edge_k, d->combine, d->peak_en, d->snap_en, d->rec_limit, rj->detections);
  printf(" | about %llu cycles", (unsigned long long)job_cycles(d, rj->detections));
  if (rj->role != ROLE_NORMAL) printf(" | %s", role[rj->role]);
  if (rule) printf(" rule %u", rule);
  if (rj->inject >= 0) printf(" on %s", eu_acc_name[rj->inject]);
  if (rule == 0 && d->dc_bfp) printf(" | DC_BFP");
  printf("\n");
}

/* ---------------------------------------------------------------------------
 * What each seed must draw
 * --------------------------------------------------------------------------- */

static void require(int ok, const char *what) {
  if (ok) return;
  printf("ERROR: random draw of seed %u lacks %s\n", S.seed, what);
  R.errors++;
}

static void summarize(void) {
  unsigned dmode = 0, rmode = 0, comb = 0, dsizes = 0, nsum = 0, pass = 0, edge = 0, rules = 0;
  unsigned injects = 0, aborts = 0, big = 0, pmin = 0, pmax = 0, g0 = 0, g8 = 0, k1 = 0, kp = 0;
  unsigned partial = 0, unaligned = 0, packed = 0, padded = 0, near = 0, cross = 0, peak = 0;
  unsigned snap = 0, mid = 0, narrow = 0, valid = 0, orders = 0;
  for (unsigned n = 0; n < R.jobs; n++) {
    const eu_desc_t  *d  = &S.job[0][n].desc;
    const rand_job_t *rj = &R.job[n];
    unsigned          rule = eu_desc_validate(d);
    if (rj->inject >= 0) injects |= 1u << rj->inject;
    if (rj->role == ROLE_ABORT) aborts++;
    if (rj->role == ROLE_ABORT_ERR) orders |= 1u << rj->order;
    if (rule) {
      rules |= 1u << rule;
      continue;
    }
    valid++;
    pass |= 1u << d->pass;
    dsizes |= 1u << d->log2d;
    big += d->chan >= 64;
    partial += d->range_count % 16 != 0;
    unaligned += d->range_start % 16 != 0;
    padded += rj->padded;
    near += rj->near_page;
    cross += rj->crosses_page;
    const eu_cfar_cfg_t *c[2] = {(d->pass & 1) ? &d->dcfar : NULL, (d->pass & 2) ? &d->rcfar : NULL};
    for (unsigned i = 0; i < 2; i++) {
      if (!c[i]) continue;
      unsigned cells = c[i]->mode == EU_MODE_SUM ? 2 * c[i]->p >> c[i]->nlog2 : 2 * c[i]->p;
      if (i) rmode |= 1u << c[i]->mode;
      else dmode |= 1u << c[i]->mode;
      pmin += c[i]->p == 2;
      pmax += c[i]->p == 64;
      g0 += c[i]->g == 0;
      g8 += c[i]->g == 8;
      if (c[i]->mode >= EU_MODE_OS) {
        k1 += c[i]->k == 1;
        kp += c[i]->k == cells;
      }
      if (c[i]->mode == EU_MODE_SUM) nsum |= 1u << c[i]->nlog2;
    }
    if (d->pass & EU_PASS_RANGE) {
      comb |= 1u << d->combine;
      edge |= 1u << d->edge;
      peak |= 1u << d->peak_en;
      snap |= 1u << d->snap_en;
      mid += rj->mid_row;
      narrow += d->rep_count < d->range_count;
      packed += d->pm_row_stride == round_up(4ull * d->range_count, 16);
    }
  }
  printf("draw summary, seed %u: %u descriptors, %u valid; Doppler modes %02x, range modes %02x, "
         "combine %x, FFT sizes %03x, Sum-n group sizes %x, edge policies %x, peak %x, snapshots "
         "%x\n",
         S.seed, R.jobs, valid, dmode, rmode, comb, dsizes >> 5, nsum, edge, peak, snap);
  printf("draw summary, seed %u: %u with 64 or more channels, P = 2 in %u and P = 64 in %u "
         "passes, G = 0 in %u and G = 8 in %u, k = 1 in %u and k = p in %u, %u partial tile rows, "
         "%u unaligned starts, %u narrower reported ranges, %u packed and %u padded layouts, %u "
         "buffers near and %u across a 4-KB boundary, %u limits inside a Doppler row, rules %04x, "
         "errors on %03x, %u aborts, abort and error orders %x\n",
         S.seed, big, pmin, pmax, g0, g8, k1, kp, partial, unaligned, narrow, packed, padded, near,
         cross, mid, rules >> 1, injects, aborts, orders);

  require(R.jobs >= 24 && valid >= 24, "a ring of at least 24 valid jobs");
  require(pass == 0x0E, "every pass selection");
  require(dmode == 0x3F, "all six Doppler modes");
  require(rmode == 0x3F, "all six range modes");
  require(comb == 0x0F, "every combine mode");
  require(dsizes == 0x3E0, "every FFT size");
  require(nsum == 0x0F, "every Sum-n group size");
  require(edge == 3 && peak == 3 && snap == 3, "both edge policies, peak and snapshot settings");
  require(big >= 1, "a job with 64 or more channels");
  require(pmin && pmax && g0 && g8 && k1 && kp, "P, G and k at both ends");
  require(partial && unaligned && narrow, "partial tile rows, unaligned starts, narrow reports");
  require(packed && padded && near && cross, "packed and padded layouts near 4-KB boundaries");
  require(mid >= 1, "a record limit inside a Doppler row");
  require(rules == 0x3FFE, "one invalid descriptor for every validation rule");
  require(injects == 0x3FF, "an error on every access class");
  require(aborts == RAND_ABORTS, "every planned abort");
  require(orders == (1u << ORDERS) - 1, "an abort and an error on one descriptor in every order");
}

/* ---------------------------------------------------------------------------
 * Abort plans
 * --------------------------------------------------------------------------- */

static int read_tag(unsigned tag) {
  return tag == EU_ACC_WIN || tag == EU_ACC_CUBE || tag == EU_ACC_PM_RD || tag == EU_ACC_GATHER;
}
static int range_tag(unsigned tag) {
  return tag == EU_ACC_PM_RD || tag == EU_ACC_GATHER || tag == EU_ACC_SNAP || tag == EU_ACC_REC;
}

/* Abort on a burst of one of the given buffers, at most the fewest bursts the
 * job makes to it, so the trigger comes before the job can end */
static int plan_burst(rand_job_t *rj, const unsigned *tags, unsigned count) {
  unsigned usable[EU_ACC_TAGS], n = 0;
  for (unsigned i = 0; i < count; i++)
    if (rj->bursts[tags[i]] > 0) usable[n++] = tags[i];
  if (n == 0) return 0;
  rj->trig       = TRIG_BURST;
  rj->trig_tag   = usable[pick(n)];
  rj->trig_count = pick_in(1, rj->bursts[rj->trig_tag]);
  rj->trig_delay = read_tag(rj->trig_tag) ? pick(RAND_READ_DELAY + 1) : 0;
  return 1;
}

static void plan_abort(rand_job_t *rj) {
  static const unsigned data[]    = {EU_ACC_WIN,    EU_ACC_CUBE,   EU_ACC_DC,   EU_ACC_PM_WR,
                                     EU_ACC_PM_RD,  EU_ACC_GATHER, EU_ACC_SNAP, EU_ACC_REC};
  static const unsigned doppler[] = {EU_ACC_CUBE, EU_ACC_DC, EU_ACC_PM_WR};
  static const unsigned window[]  = {EU_ACC_WIN};
  int                   ahead     = rj->trig == TRIG_BURST;

  rj->trig       = TRIG_FETCH;
  rj->trig_tag   = EU_ACC_FETCH;
  rj->trig_count = 1;
  rj->trig_delay = pick(RAND_READ_DELAY + 1);
  if (rj->role == ROLE_ABORT) {
    if (chance(80)) plan_burst(rj, data, 8);
    return;
  }
  switch (rj->order) {
    case ORDER_ERR_FIRST:
      rj->trig       = TRIG_ERR_RESP;
      rj->trig_tag   = (unsigned)rj->inject;
      rj->trig_delay = 0;
      break;
    case ORDER_ISSUED:
      rj->trig       = TRIG_ERR_ISSUE;
      rj->trig_tag   = (unsigned)rj->inject;
      rj->trig_delay = 0;
      break;
    default:
      /* in the fetch, or in a pass that ends before the failing access */
      if (ahead && range_tag((unsigned)rj->inject)) plan_burst(rj, doppler, 3);
      else if (ahead) plan_burst(rj, window, 1);
      break;
  }
}

static void describe_plan(unsigned n, const rand_job_t *rj) {
  static const char *const order[] = {"error response, then the abort",
                                      "abort after the failing address, before its response",
                                      "abort ahead of the failing access"};
  if (rj->trig == TRIG_NONE) return;
  printf("abort plan %2u: ", n);
  switch (rj->trig) {
    case TRIG_FETCH: printf("%u cycles after the fetch address", rj->trig_delay); break;
    case TRIG_BURST:
      printf("%u cycles after %s burst %u of at least %u", rj->trig_delay,
             eu_acc_name[rj->trig_tag], rj->trig_count, rj->bursts[rj->trig_tag]);
      break;
    case TRIG_ERR_ISSUE: printf("at the address of the failing burst"); break;
    default: printf("at the error response, completion write held"); break;
  }
  if (rj->role == ROLE_ABORT_ERR)
    printf(" | %s error, %s", eu_acc_name[rj->inject], order[rj->order]);
  printf("\n");
}

static int post_random(void);

static void case_random(void) {
  static const unsigned modes[6] = {0, 1, 2, 3, 4, 5}, four[4] = {0, 1, 2, 3};
  static const unsigned sizes[5] = {5, 6, 7, 8, 9}, three[3] = {0, 1, 2}, two[2] = {0, 1};
  static const unsigned passes[6] = {1, 2, 3, 3, 2, 3};
  static const unsigned records[3] = {EU_ACC_GATHER, EU_ACC_SNAP, EU_ACC_REC};
  unsigned              unit[MAX_JOBS][2], units = 0;
  role_t                role[MAX_JOBS];
  int                   inject[MAX_JOBS], order[MAX_JOBS];
  unsigned              rule[MAX_JOBS], valid = 0;

  memset(&R, 0, sizeof(R));
  eu_rng_seed(&R.bfp, ((uint64_t)S.seed << 20) ^ 0xBF9000ull);
  deck_init(&R.dmode, modes, 6);
  deck_init(&R.rmode, modes, 6);
  deck_init(&R.combine, four, 4);
  deck_init(&R.nlog2, four, 4);
  deck_init(&R.log2d, sizes, 5);
  deck_init(&R.kcat, three, 3);
  deck_init(&R.gcat, three, 3);
  deck_init(&R.pcat, four, 4);
  deck_init(&R.edge, two, 2);
  deck_init(&R.pass, passes, 6);
  deck_init(&R.order, three, 3);

  /* Units of one or two descriptors: an abort is followed by an ordinary
   * job, which must run as if nothing had happened. */
  unsigned slots = 0;
#define ADD_SLOT(r, i, v) \
  (role[slots] = (r), inject[slots] = (i), rule[slots] = (v), order[slots] = 0, slots++)
  for (unsigned v = 1; v <= RAND_RULES; v++) {
    unit[units][0] = slots, unit[units++][1] = 1;
    ADD_SLOT(ROLE_INVALID, -1, v);
  }
  /* The channel table is read only with ANG_EN, which ang_random draws */
  for (int c = 0; c < EU_ACC_TBL; c++) {
    /* a fetch or completion error lands on an invalid descriptor half the time */
    if ((c == EU_ACC_FETCH || c == EU_ACC_CPL) && chance(50)) {
      unsigned k = pick(RAND_RULES);
      if (inject[k] < 0) {
        inject[k] = c;
        continue;
      }
    }
    unit[units][0] = slots, unit[units++][1] = 1;
    ADD_SLOT(ROLE_INJECT, c, 0);
    valid++;
  }
  for (unsigned a = 0; a < RAND_ABORTS; a++) {
    unit[units][0] = slots, unit[units++][1] = 2;
    ADD_SLOT(ROLE_ABORT, -1, 0);
    ADD_SLOT(ROLE_NORMAL, -1, 0);
    valid += 2;
  }

  /* A data error and an abort on one descriptor, once in every order and
   * once more between the failing address and its response on a record,
   * snapshot or gather access. There the abort can drop earlier record
   * writes that were not yet issued, so REC_COUNT may stop below the failing
   * record. The access of that last one turns with the seed, so seeds 1 to 3
   * cover all three. */
  for (unsigned a = 0; a < RAND_ABORT_ERRS; a++) {
    int o = a < ORDERS ? (int)deck_draw(&R.order) : ORDER_ISSUED;
    int c = a < ORDERS ? (int)pick_in(EU_ACC_WIN, EU_ACC_REC) : (int)records[S.seed % 3];
    unit[units][0] = slots, unit[units++][1] = 2;
    ADD_SLOT(ROLE_ABORT_ERR, c, 0);
    order[slots - 1] = o;
    ADD_SLOT(ROLE_NORMAL, -1, 0);
    valid += 2;
  }
  const role_t extra[3] = {ROLE_BIG, ROLE_WIDE_RANGE, ROLE_WIDE_DOPPLER};
  for (unsigned i = 0; i < 3; i++) {
    unit[units][0] = slots, unit[units++][1] = 1;
    ADD_SLOT(extra[i], -1, 0);
    valid++;
  }
  while (valid < RAND_VALID) {
    unit[units][0] = slots, unit[units++][1] = 1;
    ADD_SLOT(ROLE_NORMAL, -1, 0);
    valid++;
  }
#undef ADD_SLOT
  shuffle_units(unit, units);

  /* The first descriptor starts while the ring is still being handed over,
   * so it carries no abort */
  for (unsigned u = 1; unit[0][1] == 2 && u < units; u++) {
    if (unit[u][1] == 1) {
      unsigned a = unit[0][0], b = unit[0][1];
      unit[0][0] = unit[u][0], unit[0][1] = unit[u][1];
      unit[u][0] = a, unit[u][1] = b;
    }
  }

  /* invalid descriptors share one set of buffers, watched for any access */
  new_ring(0, slots + 1 + pick(24));
  R.poison = job_default(5, 1 + pick(4), 0, 25);
  set_cfar(&R.poison.dcfar, EU_MODE_CA, 4, 1, 0, 1, ca_scale(4, 1e-2));
  set_cfar(&R.poison.rcfar, EU_MODE_CA, 4, 1, 0, 1, ca_scale(4, 1e-2));
  R.poison.range_start = pick_in(1, 900);
  R.poison.rep_start   = R.poison.range_start;
  uint64_t   lo        = round_up(S.next, 4096);
  layout_t   lp        = layout_for(&R.poison);
  S.next               = lo;
  place(&R.poison, &lp);
  S.watch[S.watches].lo = lo;
  S.watch[S.watches].hi = S.next;
  S.watches++;

  for (unsigned u = 0; u < units; u++) {
    for (unsigned i = 0; i < unit[u][1]; i++) {
      unsigned    s  = unit[u][0] + i;
      unsigned    n  = S.ring[0].count;
      rand_job_t *rj = &R.job[n];
      eu_desc_t   d;
      memset(rj, 0, sizeof(*rj));
      rj->role   = role[s];
      rj->inject = inject[s];
      rj->inj    = -1;
      rj->rule   = rule[s];
      rj->order  = order[s];
      for (unsigned e = 0; e < EV_COUNT; e++) rj->ev[e] = -1;
      if (rj->role == ROLE_ABORT_ERR && rj->order == ORDER_ABORT_FIRST &&
          (range_tag((unsigned)rj->inject) || rj->inject == EU_ACC_DC ||
           rj->inject == EU_ACC_PM_WR) && chance(65))
        rj->trig = TRIG_BURST;
      d = rj->role == ROLE_INVALID ? draw_invalid(rj->rule) : draw_valid(rj);
      add_job(0, &d);
      R.jobs = S.ring[0].count;

      uint64_t desc = S.job[0][n].desc_addr, addr = 0;
      unsigned before = S.injects;
      if (rj->inject == EU_ACC_FETCH) {
        add_inject(desc + 16ull * pick(6), 0, 2 + pick(2));
      } else if (rj->inject == EU_ACC_CPL) {
        add_inject(desc + EU_CPL_WORD + 16ull * pick(2), 1, 2 + pick(2));
      } else if (rj->inject >= 0) {
        if (!sample_inject(&d, (eu_acc_t)rj->inject, &addr)) {
          printf("ERROR: random draw of seed %u: descriptor %u makes no %s access\n", S.seed, n,
                 eu_acc_name[rj->inject]);
          R.errors++;
        } else {
          int write = rj->inject == EU_ACC_DC || rj->inject == EU_ACC_PM_WR ||
                      rj->inject == EU_ACC_SNAP || rj->inject == EU_ACC_REC;
          add_inject(addr, write, 2 + pick(2));
        }
      }
      if (S.injects > before) {
        rj->inj = (int)S.injects - 1;
        printf("error %s on descriptor %u: %s %010llx, response %u\n", eu_acc_name[rj->inject], n,
               S.inj[S.injects - 1].write ? "write" : "read",
               (unsigned long long)S.inj[S.injects - 1].addr, S.inj[S.injects - 1].resp);
      }
      if (rj->role == ROLE_ABORT || rj->role == ROLE_ABORT_ERR) {
        fewest_bursts(&d, rj->bursts);
        plan_abort(rj);
      }
      describe(n, &d, rj);
      describe_plan(n, rj);
    }
  }
  summarize();
  fflush(stdout);

  S.post = post_random;
  set_knob("random", 1);
  set_knob("rd_lat_min", RAND_RD_LAT_MIN);
  set_knob("rd_lat_max", 200);
  set_knob("wr_lat_min", 10);
  set_knob("wr_lat_max", 200);
  set_knob("stall_pct", 15 + pick(16));
}

/* ===========================================================================
 * Outcome of each planned abort
 * =========================================================================== */

int eu_rand_plan(int index, int *tag, int *count, int *delay, long long *addr, int *write) {
  *tag = *count = *delay = *write = 0;
  *addr = 0;
  if (index < 0 || (unsigned)index >= R.jobs) return TRIG_NONE;
  const rand_job_t *rj = &R.job[index];
  *tag   = (int)rj->trig_tag;
  *count = (int)rj->trig_count;
  *delay = (int)rj->trig_delay;
  if (rj->inj >= 0) {
    *addr  = (long long)S.inj[rj->inj].addr;
    *write = S.inj[rj->inj].write;
  }
  return rj->trig;
}

void eu_rand_event(int index, int kind, long long cycle) {
  if (index >= 0 && (unsigned)index < R.jobs && kind >= 0 && kind < EV_COUNT)
    R.job[index].ev[kind] = cycle;
}

static unsigned dut_code(unsigned n) {
  return EU_CPL_CODE(eu_mem_rd32(S.dut, S.job[0][n].desc_addr + EU_CPL_WORD));
}

static void resolve_fail(unsigned n, const char *what) {
  const int64_t *e = R.job[n].ev;
  printf("ERROR: random abort on descriptor %u at cycle %lld (fetch address %lld, last fetch beat "
         "%lld, first data address %lld, first range-pass address %lld, failing address %lld, "
         "error response %lld, completion presented %lld): %s, code %u\n",
         n, (long long)e[EV_ABORT], (long long)e[EV_FETCH], (long long)e[EV_FETCH_END],
         (long long)e[EV_DATA], (long long)e[EV_RANGE], (long long)e[EV_ERR_ISSUE],
         (long long)e[EV_ERR_RESP], (long long)e[EV_CPL_ISSUE], what, dut_code(n));
  R.errors++;
}

/* An injected error that an abort kept the job from reaching leaves the
 * list, so the check does not ask for it */
static void drop_inject(int index) {
  for (unsigned i = (unsigned)index; i + 1 < S.injects; i++) S.inj[i] = S.inj[i + 1];
  S.injects--;
  for (unsigned n = 0; n < R.jobs; n++)
    if (R.job[n].inj > index) R.job[n].inj--;
}

/* The outcome of one planned abort from the DUT's code and the bus events
 * around it. An error response received before the completion write gives
 * AXI whatever the abort did. Otherwise an ABORT written more than
 * RAND_CPL_LEAD cycles before the completion write appears must end the job
 * with ABORTED, one written in those cycles may, and a later one must not. */
static void judge(unsigned n) {
  job_t         *j     = &S.job[0][n];
  rand_job_t    *rj    = &R.job[n];
  const int64_t *e     = rj->ev;
  unsigned       code  = dut_code(n);
  int64_t        at    = e[EV_ABORT];
  int64_t        cpl   = e[EV_CPL_ISSUE];
  int            fired = rj->inj >= 0 && S.inj[rj->inj].dut_fired;
  int            must  = at >= 0 && cpl >= 0 && at < cpl - RAND_CPL_LEAD;

  if (at < 0) {
    rj->effect = EFFECT_MISSED;
    snprintf(rj->outcome, sizeof(rj->outcome), "trigger never seen, no abort written");
    resolve_fail(n, "the planned abort was never written");
    return;
  }
  if (cpl < 0 || e[EV_FETCH] < 0) {
    rj->effect = EFFECT_MISSED;
    snprintf(rj->outcome, sizeof(rj->outcome), "bus events missing");
    resolve_fail(n, "bus events of the job missing");
    j->note = EU_NOTE_ABORT;
    return;
  }

  /* an error response arrived: AXI, the first failing address, and the
   * model's expectation for that error */
  if (fired) {
    int first = e[EV_ERR_RESP] >= 0 && e[EV_ERR_RESP] <= at;
    rj->effect = EFFECT_AXI;
    snprintf(rj->outcome, sizeof(rj->outcome), "%s, AXI expected",
             first ? "abort after the error response" : "abort before the error response");
    if (code != EU_CODE_AXI)
      resolve_fail(n, "an error response was received, so the code must be AXI");
    if (rj->trig == TRIG_ERR_RESP && !first)
      resolve_fail(n, "the abort placed after the error response came before it");
    if (rj->trig == TRIG_ERR_ISSUE && first)
      resolve_fail(n, "the abort placed before the error response came after it");
    if (rj->role == ROLE_ABORT_ERR && rj->order == ORDER_ABORT_FIRST)
      resolve_fail(n, "the failing access was made after an abort in an earlier step of the job");
    return;
  }
  if (rj->inj >= 0 && code == EU_CODE_ABORTED) drop_inject(rj->inj);

  if (code != EU_CODE_OK && code != EU_CODE_ABORTED) {
    snprintf(rj->outcome, sizeof(rj->outcome), "no error response, code %u", code);
    resolve_fail(n, "no error response was received, so the code must be OK or ABORTED");
    j->note = EU_NOTE_ABORT;
    return;
  }
  if (must && code != EU_CODE_ABORTED) resolve_fail(n, "the abort was ignored");
  if (!must)
    printf("NOTE: random abort on descriptor %u landed %lld cycles before its completion write, "
           "where it need not take effect\n", n, (long long)(cpl - at));
  if (at >= cpl && code == EU_CODE_ABORTED)
    resolve_fail(n, "aborted although the completion write was already issued");
  if (code == EU_CODE_OK) {
    rj->effect = EFFECT_IGNORED;
    snprintf(rj->outcome, sizeof(rj->outcome), "no effect, %lld cycles before the completion",
             (long long)(cpl - at));
    return;
  }

  /* ABORTED: what the job may have written */
  rj->effect = EFFECT_ABORTED;
  if (at <= e[EV_FETCH_END] && e[EV_DATA] >= 0)
    resolve_fail(n, "data accessed after an abort in the fetch");
  if (rj->trig == TRIG_BURST && rj->trig_tag == EU_ACC_WIN && e[EV_DOPPLER_WR] >= 0)
    resolve_fail(n, "Doppler-pass writes after an abort in the window load");
  if (rj->trig == TRIG_BURST && !range_tag(rj->trig_tag) && e[EV_RANGE] >= 0)
    resolve_fail(n, "range-pass accesses after an abort in the Doppler pass");
  if (e[EV_DATA] < 0) {
    snprintf(rj->outcome, sizeof(rj->outcome), "aborted before any data access");
    j->plan   = EU_PLAN_FETCH;
    j->placed = 1;
  } else if (e[EV_RANGE] >= 0 && e[EV_RANGE] < at) {
    snprintf(rj->outcome, sizeof(rj->outcome), "aborted in the range pass");
    j->plan   = EU_PLAN_RANGE;
    j->placed = 1;
  } else {
    snprintf(rj->outcome, sizeof(rj->outcome), "aborted in the window load or Doppler pass");
    j->note = EU_NOTE_ABORT;
  }
}

int eu_rand_resolve(void) {
  int before = R.errors;
  for (unsigned n = 0; n < R.jobs; n++)
    if (R.job[n].trig != TRIG_NONE) judge(n);
  return R.errors - before;
}

static int post_random(void) {
  unsigned planned = 0, count[EFFECT_MISSED + 1] = {0};
  for (unsigned n = 0; n < R.jobs; n++) {
    const rand_job_t *rj = &R.job[n];
    const int64_t    *e  = rj->ev;
    if (rj->trig == TRIG_NONE) continue;
    planned++;
    count[rj->effect]++;
    printf("abort on descriptor %u at cycle %lld, %lld after the fetch address and %lld before "
           "the completion write, %lld data addresses accepted after it (the last %lld cycles "
           "after it): %s, code %u\n",
           n, (long long)e[EV_ABORT], (long long)(e[EV_ABORT] - e[EV_FETCH]),
           (long long)(e[EV_CPL_ISSUE] - e[EV_ABORT]), (long long)e[EV_AFTER],
           (long long)(e[EV_AFTER] > 0 ? e[EV_LAST_AFTER] - e[EV_ABORT] : 0), rj->outcome,
           dut_code(n));
  }
  printf("random seed %u: %u aborts planned, %u ended their job with ABORTED, %u met an error "
         "response of their job, which then ended with AXI as required, %u ignored, %u never "
         "written\n",
         S.seed, planned, count[EFFECT_ABORTED], count[EFFECT_AXI], count[EFFECT_IGNORED],
         count[EFFECT_MISSED]);
  if (planned != RAND_ABORTS + RAND_ABORT_ERRS) {
    printf("ERROR: random seed %u planned %u aborts, expected %u\n", S.seed, planned,
           RAND_ABORTS + RAND_ABORT_ERRS);
    return R.errors + 1;
  }
  return R.errors;
}
