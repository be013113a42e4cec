/* =============================================================================
 * eu_case_ang_abort.c : aborts in every cycle of one angle engine run
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, after eu_case_sweep.c and
 * eu_case_ang.c, whose sweep state and helpers it shares. */

/* Sweep step of this case: cycles after the address of record ENGINE_RECORD - 1 */
#define SWEEP_ENGINE   7
#define ENGINE_STEPS   100
#define ENGINE_RECORD  2
#define ENGINE_TARGETS 5

/* Both passes at D = 32 over one tile row of eight channels on a 2 x 8 grid
 * with E = 4. Five targets share Doppler row 12, three range bins apart, so
 * their records follow one another and each gather is done while the engine
 * still works on the record before. */
static eu_desc_t engine_template(void) {
  eu_grid_t       grid;
  eu_ang_target_t target[ENGINE_TARGETS];
  eu_desc_t       d = job_default(5, 8, 300, 16);
  d.combine         = EU_COMBINE_OR;
  d.rec_limit       = 32;
  ang_set(&d, 3, 2, 2, 0x7F, 0x1F);
  layout_t l = layout_for(&d);
  ang_place(&d, &l);
  eu_grid_init(&grid, &d, 2);
  eu_grid_errors(&grid, &S.rng, 0.2, 0.3);
  eu_grid_table(S.init, &grid, d.tbl_base);
  for (unsigned t = 0; t < ENGINE_TARGETS; t++) {
    memset(&target[t], 0, sizeof(target[t]));
    target[t].r   = 301 + 3 * t;
    target[t].k   = 12;
    target[t].az  = 1 + t;
    target[t].el  = t % 4;
    target[t].amp = 4000.0 + 500.0 * t;
  }
  eu_gen_window(S.init, d.win_base, dsize(&d), EU_WIN_HANN);
  eu_gen_ang_cube(S.init, &S.rng, &d, &grid, l.lo, l.hi, target, ENGINE_TARGETS, 600.0);
  eu_job_res_t res = ang_dry(&d);
  W.records        = res.records;
  ang_require(W.records >= ENGINE_RECORD + 2 && W.records <= 24,
              "engine template needs 4 to 24 records");
  printf("engine template: %u records\n", W.records);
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

/* A reference pair, then every swept descriptor followed by a clean copy of
 * the job, which must match the model whatever the abort before it did */
static void case_ang_abort_engine(void) {
  memset(&W, 0, sizeof(W));
  new_ring_sized(0, MAX_JOBS, EU_DESC_SIZE_LARGE);
  eu_desc_t t = engine_template();
  add_step(&t, SWEEP_CLEAN, 0);
  eu_desc_t d = sweep_copy(&t);
  add_step(&d, SWEEP_CLEAN, 1);
  for (unsigned i = 0; i < ENGINE_STEPS; i++) {
    d = sweep_copy(&t);
    add_step(&d, SWEEP_ENGINE, i);
    d = sweep_copy(&t);
    add_step(&d, SWEEP_CLEAN, 0);
  }
  S.post = post_engine;
  sweep_knobs();
  set_knob("engine_steps", ENGINE_STEPS);
  set_knob("engine_record", ENGINE_RECORD);
  set_knob("engine_gathers", (int64_t)t.chan * (ENGINE_RECORD + 1));
}
