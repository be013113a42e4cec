/* =============================================================================
 * eu_case_ang_abort.c : aborts in every cycle of one angle engine run
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, after eu_case_sweep.c and
 * eu_case_ang.c, whose sweep state and helpers it shares. */

#define ENGINE_RECORD    2
#define ENGINE_TARGETS   5
#define ENGINE_CHANNELS  8
#define ENGINE_STEPS_EL  62
#define ENGINE_STEPS_ONE 62

/* A range-only job at D = 32 over 16 range bins of eight channels on a grid
 * of one row by 8 columns. Five targets share Doppler row 12, three range bins apart,
 * so their records follow one another and each gather is done while the
 * engine still works on the record before. */
static eu_desc_t engine_template(unsigned e_log2) {
  eu_grid_t       grid;
  eu_ang_target_t target[ENGINE_TARGETS];
  eu_desc_t       d = ang_range_job(5, ENGINE_CHANNELS, 300, 16);
  d.rec_limit       = 32;
  ang_set(&d, 3, 1, e_log2, 0x7F, 0x1F);
  layout_t l = layout_for(&d);
  ang_place(&d, &l);
  eu_grid_init(&grid, &d, 2);
  eu_grid_errors(&grid, &S.rng, 0.2, 0.3);
  eu_grid_table(S.init, &grid, d.tbl_base);
  for (unsigned t = 0; t < ENGINE_TARGETS; t++) {
    memset(&target[t], 0, sizeof(target[t]));
    target[t].r     = 301 + 3 * t;
    target[t].k     = 12;
    target[t].az    = 1 + t;
    target[t].el    = 0;
    target[t].amp   = 4000.0 + 500.0 * t;
    target[t].phase = 2.0 * M_PI * eu_rng_uniform(&S.rng);
  }
  ang_range_inputs(&d, &grid, target, ENGINE_TARGETS, 200.0);
  eu_job_res_t res = ang_dry(&d);
  ang_require(res.records >= ENGINE_RECORD + 2 && res.records <= 24,
              "engine template needs 4 to 24 records");
  ang_require(W.records == 0 || res.records == W.records,
              "engine templates differ in their record counts");
  W.records = res.records;
  printf("engine template: 1 x 8 grid, E = %u, %u records\n", 1u << e_log2, W.records);
  return d;
}

/* A copy of the job on fresh pages at the same page offsets. Its inputs are
 * copied too, so that every bus access names its own descriptor. */
static eu_desc_t engine_copy(const eu_desc_t *t) {
  eu_desc_t d  = *t;
  unsigned  lo = t->range_start;
  uint64_t  a;

  a          = (t->dc_base + (uint64_t)t->dc_range_stride * lo) & EU_MEM_ADDR_MASK;
  d.dc_base  = (move_area(a, (uint64_t)t->dc_chan_stride * t->chan, 1) -
               (uint64_t)t->dc_range_stride * lo) & EU_MEM_ADDR_MASK;
  a          = (t->pm_base + (4ull * lo & ~15ull)) & EU_MEM_ADDR_MASK;
  d.pm_base  = (move_area(a, (uint64_t)t->pm_row_stride * dsize(t) + 32, 1) -
               (4ull * lo & ~15ull)) & EU_MEM_ADDR_MASK;
  d.tbl_base = move_area(t->tbl_base, (uint64_t)EU_TBL_ENTRY_BYTES * t->chan + 16, 1);
  d.rec_base = move_area(t->rec_base, (uint64_t)rec_bytes(t) * (t->rec_limit + 1), 0);
  return d;
}

/* Table of every swept descriptor once the images were compared */
static int post_engine(void) {
  unsigned took = 0, steps = 0;
  if (S.ring[0].count == 0 || W.seen[1] == 0) {
    printf("NOTE: no bus run, the engine sweep checks of %s are skipped\n", S.name);
    return 0;
  }
  for (unsigned n = 0; n < S.ring[0].count; n++) {
    const int64_t *e = W.ev[n];
    if (W.kind[n] != SWEEP_ENGINE) continue;
    steps++;
    took += sweep_code(n) == EU_CODE_ABORTED;
    printf("engine sweep: descriptor %3u step %3u: ABORT %+lld from the fetch address, %+lld "
           "from the completion write, %s, code %u, REC_COUNT %u\n",
           n, W.index[n], (long long)(e[EV_SWEEP_ABORT] - e[EV_SWEEP_FETCH]),
           (long long)(e[EV_SWEEP_ABORT] - e[EV_SWEEP_CPL_ISSUE]), W.outcome[n], sweep_code(n),
           eu_mem_rd32(S.dut, S.job[0][n].desc_addr + EU_CPL_REC_COUNT));
  }
  printf("engine sweep: %u steps, %u ended with ABORTED\n", steps, took);
  return 0;
}

/* Sweeps of the engine run of record ENGINE_RECORD with the elevation FFT
 * (E = 2) and without it (E = 1), each after a reference run of its job.
 * Every swept descriptor is followed by a clean copy of the job, which must
 * match the model whatever the abort before it did. */
static void engine_sweep(unsigned e_log2, unsigned steps, int first) {
  eu_desc_t t = engine_template(e_log2);
  eu_desc_t d;
  if (first) add_step(&t, SWEEP_CLEAN, 0);
  d = engine_copy(&t);
  add_step(&d, SWEEP_CLEAN, 1);
  for (unsigned i = 0; i < steps; i++) {
    d = engine_copy(&t);
    add_step(&d, SWEEP_ENGINE, i);
    d = engine_copy(&t);
    add_step(&d, SWEEP_CLEAN, 0);
  }
}

static void case_ang_abort_engine(void) {
  memset(&W, 0, sizeof(W));
  new_ring_sized(0, SWEEP_RING, EU_DESC_SIZE_LARGE);
  engine_sweep(1, ENGINE_STEPS_EL, 1);
  engine_sweep(0, ENGINE_STEPS_ONE, 0);
  S.post = post_engine;
  sweep_knobs();
  set_knob("engine_steps", ENGINE_STEPS_EL + ENGINE_STEPS_ONE);
  set_knob("engine_record", ENGINE_RECORD);
  set_knob("engine_gathers", ENGINE_CHANNELS * (ENGINE_RECORD + 1));
}
