/* =============================================================================
 * stats_bfp.c : block-floating-point Doppler cube quality
 * ============================================================================= */

#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <time.h>

#include "eu_bfp.h"
#include "eu_gen.h"
#include "eu_model.h"
#include "eu_regs.h"

/* ===========================================================================
 * Targets and sizes
 * =========================================================================== */

#define LINE_TARGET_DB   35.0
#define RECORD_TARGET_DB 30.0
#define ANGLE_TARGET     0.99

#define LINE_BINS    256
#define LINE_SAMPLES (1u << 17)

#define SCENES        48
#define SCENE_LOG2D   6
#define SCENE_CHAN    8
#define SCENE_START   100
#define SCENE_BINS    64
#define SCENE_NOISE   100.0
#define SCENE_TARGETS 24
#define SCENE_RECORDS 1000

#define ANGLE_LOG2D   5
#define ANGLE_CHAN    192
#define ANGLE_SLOTS   12
#define ANGLE_ROWS    4
#define ANGLE_A_LOG2  6
#define ANGLE_E_LOG2  4
#define ANGLE_START   300
#define ANGLE_BINS    64
#define ANGLE_NOISE   16.0
#define ANGLE_PER_BIN 4
#define ANGLE_LEVELS  6
#define ANGLE_RECORDS 1000

#define DESC_ADDR 0x1000u
#define SEED      1400

static const double line_sigma[] = {2,   5,    10,   20,   50,   100,  200,
                                    500, 1000, 2000, 5000, 10000};
#define LINE_LEVELS (sizeof(line_sigma) / sizeof(line_sigma[0]))

/* ===========================================================================
 * Checks
 * =========================================================================== */

/* The angle-equality target is a known failure, so it is judged only in its own
 * run (argument angle) and cannot hide a regression of the other checks. */
typedef enum { CHECK_QUALITY, CHECK_ANGLE } check_t;

static check_t judged = CHECK_QUALITY;
static int     failed;

/* Result of one check, which fails the run only where it is judged */
static const char *judge(check_t check, int pass) {
  if (check != judged) return pass ? "(met)" : "(missed)";
  failed |= !pass;
  return pass ? "met" : "MISSED";
}

/* ===========================================================================
 * Samples and jobs
 * =========================================================================== */

static double seconds(void) {
  struct timespec ts;
  clock_gettime(CLOCK_MONOTONIC, &ts);
  return (double)ts.tv_sec + 1e-9 * (double)ts.tv_nsec;
}

static int32_t sample_i(uint32_t s) { return (int16_t)(s & 0xFFFFu); }
static int32_t sample_q(uint32_t s) { return (int16_t)(s >> 16); }

static uint32_t pack(double re, double im) {
  long i = lround(re), q = lround(im);
  i      = i > 32767 ? 32767 : i < -32768 ? -32768 : i;
  q      = q > 32767 ? 32767 : q < -32768 ? -32768 : q;
  return (uint32_t)(uint16_t)i | ((uint32_t)(uint16_t)q << 16);
}

static double power_of(uint32_t s) {
  double i = sample_i(s), q = sample_q(s);
  return i * i + q * q;
}

static double error_of(uint32_t a, uint32_t b) {
  double i = sample_i(a) - sample_i(b), q = sample_q(a) - sample_q(b);
  return i * i + q * q;
}

/* Signal over error in dB, infinite for an exact copy */
static double ratio_db(double signal, double error) {
  return error > 0 ? 10.0 * log10(signal / error) : INFINITY;
}

static void write_desc(eu_mem_t *mem, const eu_desc_t *d) {
  uint32_t w[EU_DESC_WORDS_LARGE];
  eu_desc_encode(d, w);
  for (unsigned i = 0; i < EU_DESC_WORDS_LARGE; i++) eu_mem_wr32(mem, DESC_ADDR + 4 * i, w[i]);
}

static void run_job(eu_mem_t *mem, const eu_desc_t *d, eu_job_res_t *res) {
  write_desc(mem, d);
  eu_model_job_size(mem, DESC_ADDR, EU_DESC_SIZE_LARGE, EU_PASS_BOTH, res, NULL, NULL);
  if (res->rule != 0) {
    printf("ERROR: descriptor fails validation rule %u\n", res->rule);
    failed = 1;
  }
}

/* ===========================================================================
 * Complex Gaussian lines
 * =========================================================================== */

static void gaussian_lines(eu_rng_t *rng) {
  printf("\nComplex Gaussian lines, blocks of bins 2j and 2j+1 of %u-bin lines\n", LINE_BINS);
  printf("%10s %10s %12s %12s %10s %8s %s\n", "sigma LSB", "samples", "signal", "error",
         "ratio dB", "target", "result");

  for (unsigned level = 0; level < LINE_LEVELS; level++) {
    double   sigma = line_sigma[level], signal = 0, error = 0;
    uint32_t line[LINE_BINS];
    for (unsigned n = 0; n < LINE_SAMPLES; n += LINE_BINS) {
      for (unsigned k = 0; k < LINE_BINS; k++)
        line[k] = pack(sigma * eu_rng_gauss(rng), sigma * eu_rng_gauss(rng));
      for (unsigned k = 0; k < LINE_BINS; k += 2) {
        uint32_t word = eu_bfp_encode(line[k], line[k + 1]);
        for (unsigned odd = 0; odd < 2; odd++) {
          signal += power_of(line[k + odd]);
          error += error_of(eu_bfp_decode(word, odd), line[k + odd]);
        }
      }
    }
    double ratio = ratio_db(signal, error);
    printf("%10.0f %10u %12.4g %12.4g %10.2f %8.0f %s\n", sigma, LINE_SAMPLES,
           signal / LINE_SAMPLES, error / LINE_SAMPLES, ratio, LINE_TARGET_DB,
           judge(CHECK_QUALITY, ratio >= LINE_TARGET_DB));
  }
}

/* ===========================================================================
 * Records of generated scenes
 * =========================================================================== */

typedef struct {
  unsigned records;
  unsigned exact;
  unsigned below;
  double   worst;
  double   sum_db;
} record_tally_t;

static void tally_record(record_tally_t *t, double ratio) {
  t->records++;
  t->below += ratio < RECORD_TARGET_DB;
  if (t->records == 1 || ratio < t->worst) t->worst = ratio;
  if (isinf(ratio))
    t->exact++;
  else
    t->sum_db += ratio;
}

static eu_desc_t scene_desc(unsigned bfp) {
  eu_desc_t d;
  memset(&d, 0, sizeof(d));
  d.desc_size         = EU_DESC_SIZE_LARGE;
  d.pass              = EU_PASS_BOTH;
  d.dc_bfp            = bfp;
  d.snap_en           = 1;
  d.peak_en           = 1;
  d.combine           = EU_COMBINE_AND;
  d.log2d             = SCENE_LOG2D;
  d.chan              = SCENE_CHAN;
  d.stage_scale       = (1u << SCENE_LOG2D) - 1u;
  d.range_start       = SCENE_START;
  d.range_count       = SCENE_BINS;
  d.rep_start         = SCENE_START;
  d.rep_count         = SCENE_BINS;
  d.rec_limit         = 100000;
  d.dcfar.p           = 8;
  d.dcfar.g           = 2;
  d.dcfar.mode        = EU_MODE_CA;
  d.rcfar             = d.dcfar;
  d.cube_base         = 0x0100000000ull;
  d.cube_chirp_stride = 0x1000;
  d.cube_chan_stride  = 0x100000;
  d.dc_base           = 0x0200000000ull;
  d.dc_range_stride   = bfp ? 2u << SCENE_LOG2D : 4u << SCENE_LOG2D;
  d.dc_chan_stride    = 0x100000;
  d.pm_base           = 0x0300000000ull;
  d.pm_row_stride     = 0x1000;
  d.rec_base          = 0x0400000000ull;
  d.snap_base         = 0x0500000000ull;
  d.snap_stride       = 4 * SCENE_CHAN;
  d.win_base          = 0x0600000000ull;

  /* CA scale of both passes */
  eu_scale(0.13, &d.dcfar.m, &d.dcfar.e);
  d.rcfar.m = d.dcfar.m;
  d.rcfar.e = d.dcfar.e;
  return d;
}

/* Exponential background with a clutter edge, an interferer cluster and targets from
 * 10 to 60 dB SNR per channel and bin (rectangular window), at fractional Doppler bins */
static void scene_build(eu_rng_t *rng, eu_scene_t *scene) {
  unsigned d = 1u << SCENE_LOG2D;
  eu_scene_init(scene, SCENE_NOISE);
  scene->edge_bin  = SCENE_START + 16 + eu_rng_below(rng, SCENE_BINS - 32);
  scene->edge_gain = pow(10.0, (10.0 + 10.0 * eu_rng_uniform(rng)) / 20.0);
  for (unsigned t = 0; t < SCENE_TARGETS; t++) {
    double snr_db = 10.0 + 50.0 * eu_rng_uniform(rng);
    double amp    = SCENE_NOISE * sqrt(2.0 * pow(10.0, snr_db / 10.0) / d);
    eu_scene_target(scene, SCENE_START + eu_rng_below(rng, SCENE_BINS), d * eu_rng_uniform(rng),
                    amp);
  }
  eu_scene_cluster(scene, rng, SCENE_START + eu_rng_below(rng, SCENE_BINS - 4),
                   d * eu_rng_uniform(rng), 3 + eu_rng_below(rng, 4),
                   SCENE_NOISE * sqrt(2.0 * 1000.0 / d));
}

static void scene_records(eu_rng_t *rng) {
  record_tally_t all = {0}, near = {0}, other = {0};
  unsigned       differ = 0;

  for (unsigned s = 0; s < SCENES; s++) {
    eu_desc_t  plain = scene_desc(0), bfp = scene_desc(1);
    eu_scene_t scene;
    eu_mem_t  *mem[2];
    eu_job_res_t res[2];

    scene_build(rng, &scene);
    mem[0] = eu_mem_new(EU_FILL_PATTERN);
    eu_gen_window(mem[0], plain.win_base, 1u << SCENE_LOG2D, EU_WIN_RECT);
    eu_gen_cube(mem[0], rng, &plain, SCENE_START, SCENE_START + SCENE_BINS, &scene);
    mem[1] = eu_mem_new(EU_FILL_PATTERN);
    eu_mem_copy(mem[1], mem[0]);
    run_job(mem[0], &plain, &res[0]);
    run_job(mem[1], &bfp, &res[1]);

    /* power map and record words do not depend on DC_BFP */
    differ += res[0].records != res[1].records;
    for (unsigned k = 0; k < (1u << SCENE_LOG2D); k++)
      for (unsigned r = SCENE_START; r < SCENE_START + SCENE_BINS; r++) {
        uint64_t a = plain.pm_base + (uint64_t)k * plain.pm_row_stride + 4ull * r;
        differ += eu_mem_rd32(mem[0], a) != eu_mem_rd32(mem[1], a);
      }
    for (unsigned i = 0; i < res[0].records && i < res[1].records; i++)
      for (unsigned n = 0; n < 4; n++) {
        uint64_t a = plain.rec_base + 16ull * i + 4 * n;
        differ += eu_mem_rd32(mem[0], a) != eu_mem_rd32(mem[1], a);
      }

    for (unsigned i = 0; i < res[0].records; i++) {
      uint32_t w0 = eu_mem_rd32(mem[0], plain.rec_base + 16ull * i);
      double   signal = 0, error = 0;
      for (unsigned c = 0; c < SCENE_CHAN; c++) {
        uint64_t a = plain.snap_base + (uint64_t)i * plain.snap_stride + 4 * c;
        uint32_t x = eu_mem_rd32(mem[0], a), y = eu_mem_rd32(mem[1], a);
        signal += power_of(x);
        error += error_of(y, x);
      }

      /* within one range bin and one Doppler bin of a target or interferer */
      int at_target = 0;
      for (unsigned t = 0; t < scene.targets; t++) {
        double dk = fabs(fmod(EU_REC_DOPPLER(w0) - scene.target[t].k + 1.5 * (1u << SCENE_LOG2D),
                              (double)(1u << SCENE_LOG2D)) -
                         0.5 * (1u << SCENE_LOG2D));
        at_target |= abs((int)EU_REC_RANGE(w0) - (int)scene.target[t].r) <= 1 && dk <= 1.0;
      }
      double ratio = ratio_db(signal, error);
      tally_record(&all, ratio);
      tally_record(at_target ? &near : &other, ratio);
    }
    for (unsigned b = 0; b < 2; b++) eu_mem_free(mem[b]);
  }

  printf("\nSnapshot of every record, %u scenes of %u x %u x %u (D x R x C), PEAK_EN = 1\n", SCENES,
         1u << SCENE_LOG2D, SCENE_BINS, SCENE_CHAN);
  printf("%-24s %8s %8s %12s %12s %8s %8s\n", "records", "count", "exact", "worst dB", "mean dB",
         "below", "target");
  const record_tally_t *rows[3]  = {&near, &other, &all};
  const char           *names[3] = {"at targets", "background and edges", "all"};
  for (unsigned n = 0; n < 3; n++) {
    const record_tally_t *t       = rows[n];
    unsigned              inexact = t->records - t->exact;
    printf("%-24s %8u %8u %12.2f %12.2f %8u %8.0f\n", names[n], t->records, t->exact, t->worst,
           inexact ? t->sum_db / inexact : 0.0, t->below, RECORD_TARGET_DB);
  }
  printf("The mean is over the records whose snapshot is not decoded exactly.\n");
  printf("records, record words or power-map words that differ with DC_BFP: %u\n", differ);

  int pass = all.records >= SCENE_RECORDS && all.below == 0 && differ == 0;
  printf("every record at least %.0f dB, over at least %u records: %s\n", RECORD_TARGET_DB,
         SCENE_RECORDS, judge(CHECK_QUALITY, pass));
}

/* ===========================================================================
 * Angle scenes
 * =========================================================================== */

typedef struct {
  unsigned records;
  unsigned same_u;
  unsigned same_v;
  unsigned same;
  unsigned lq_max;
  double   lq_sum;
  int      margin_u; /* largest peak margin of a record whose bin changed */
  int      margin_v;
} angle_tally_t;

/* Lq word n (0 to 5) of a record, from words 5 to 7 */
static int lq_word(const uint32_t *w, unsigned n) {
  return (int)((w[5 + n / 2] >> (16 * (n % 2))) & 0xFFFFu);
}

/* Lq of the peak over its larger neighbour */
static int peak_margin(const uint32_t *w, unsigned first) {
  int below = lq_word(w, first), peak = lq_word(w, first + 1), above = lq_word(w, first + 2);
  return peak - (below > above ? below : above);
}

static eu_desc_t angle_desc(unsigned bfp) {
  eu_desc_t d;
  memset(&d, 0, sizeof(d));
  d.desc_size       = EU_DESC_SIZE_LARGE;
  d.pass            = EU_PASS_RANGE;
  d.dc_bfp          = bfp;
  d.ang_en          = 1;
  d.combine         = EU_COMBINE_DOPPLER;
  d.log2d           = ANGLE_LOG2D;
  d.chan            = ANGLE_CHAN;
  d.rows            = ANGLE_ROWS;
  d.a_log2          = ANGLE_A_LOG2;
  d.e_log2          = ANGLE_E_LOG2;
  d.az_scale        = 0x3F;
  d.el_scale        = 0x0F;
  d.range_start     = ANGLE_START;
  d.range_count     = ANGLE_BINS;
  d.rep_start       = ANGLE_START;
  d.rep_count       = ANGLE_BINS;
  d.rec_limit       = 100000;
  d.rcfar.p         = 2;
  d.rcfar.g         = 1;
  d.rcfar.mode      = EU_MODE_CA;
  d.rcfar.m         = 1;
  d.rcfar.e         = 26;
  d.dc_base         = 0x0200000000ull;
  d.dc_range_stride = 4u << ANGLE_LOG2D;
  d.dc_chan_stride  = 0x10000;
  d.pm_base         = 0x0300000000ull;
  d.pm_row_stride   = 0x1000;
  d.rec_base        = 0x0400000000ull;
  d.tbl_base        = 0x0600000000ull;
  return d;
}

static void angle_scenes(eu_rng_t *rng) {
  unsigned      d = 1u << ANGLE_LOG2D, jobs = 0, other = 0, differ = 0, clips[2] = {0, 0};
  int           counted = 1;
  angle_tally_t tally[ANGLE_LEVELS];
  memset(tally, 0, sizeof(tally));

  /* every level gets a quarter of each Doppler row's cells in turn */
  while (jobs < 1000) {
    unsigned done = 1;
    for (unsigned l = 0; l < ANGLE_LEVELS; l++) done &= tally[l].records >= ANGLE_RECORDS;
    if (done) break;
    jobs++;

    eu_desc_t plain = angle_desc(0), bfp = angle_desc(1);
    eu_mem_t *mem[2] = {eu_mem_new(EU_FILL_PATTERN), eu_mem_new(EU_FILL_PATTERN)};
    eu_grid_t grid;
    eu_grid_init(&grid, &plain, ANGLE_SLOTS);
    eu_grid_errors(&grid, rng, 0.2, 0.5);

    /* targets on every range bin, one per Doppler quarter, each with its level */
    static eu_ang_target_t target[ANGLE_BINS][ANGLE_PER_BIN];
    static unsigned        level[ANGLE_BINS][ANGLE_PER_BIN];
    for (unsigned r = 0; r < ANGLE_BINS; r++) {
      for (unsigned j = 0; j < ANGLE_PER_BIN; j++) {
        unsigned        l   = (r * ANGLE_PER_BIN + j + jobs) % ANGLE_LEVELS;
        double          snr = pow(10.0, (10.0 + 10.0 * l) / 10.0);
        eu_ang_target_t *t  = &target[r][j];
        t->r     = ANGLE_START + r;
        t->k     = (double)(j * (d / ANGLE_PER_BIN) + eu_rng_below(rng, d / ANGLE_PER_BIN));
        t->az    = (double)(1u << ANGLE_A_LOG2) * eu_rng_uniform(rng);
        t->el    = (double)(1u << ANGLE_E_LOG2) * eu_rng_uniform(rng);
        t->amp   = ANGLE_NOISE * sqrt(2.0 * snr);
        t->phase = 2.0 * M_PI * eu_rng_uniform(rng);
        level[r][j] = l;
      }
    }

    /* the target cell and the other bin of its block, and the compressed block word */
    for (unsigned r = 0; r < ANGLE_BINS; r++)
      for (unsigned j = 0; j < ANGLE_PER_BIN; j++) {
        const eu_ang_target_t *t = &target[r][j];
        unsigned               k = (unsigned)t->k;
        eu_gen_ang_cell(mem[0], rng, &plain, &grid, t->r, k ^ 1u, NULL, 0, ANGLE_NOISE);
        eu_gen_ang_cell(mem[0], rng, &plain, &grid, t->r, k, t, 1, ANGLE_NOISE);
        for (unsigned c = 0; c < ANGLE_CHAN; c++) {
          uint32_t even = eu_mem_rd32(mem[0], eu_dc_addr(&plain, c, t->r, k & ~1u));
          uint32_t odd  = eu_mem_rd32(mem[0], eu_dc_addr(&plain, c, t->r, k | 1u));
          eu_mem_wr32(mem[1], eu_dc_addr(&bfp, c, t->r, k), eu_bfp_encode(even, odd));
        }
      }

    /* power map flagged at the target cells only, so every record is a target */
    for (unsigned m = 0; m < 2; m++) {
      eu_grid_table(mem[m], &grid, plain.tbl_base);
      for (unsigned k = 0; k < d; k++)
        for (unsigned r = 0; r < ANGLE_BINS; r++) {
          int flag = 0;
          for (unsigned j = 0; j < ANGLE_PER_BIN; j++) flag |= (unsigned)target[r][j].k == k;
          uint64_t a = plain.pm_base + (uint64_t)k * plain.pm_row_stride + 4ull * (ANGLE_START + r);
          eu_mem_wr32(mem[m], a, flag ? 0x80000000u | 1000000u : 1000u);
        }
    }

    eu_job_res_t res[2];
    run_job(mem[0], &plain, &res[0]);
    run_job(mem[1], &bfp, &res[1]);
    differ += res[0].records != res[1].records;
    clips[0] += res[0].ang_sat;
    clips[1] += res[1].ang_sat;

    for (unsigned i = 0; i < res[0].records && i < res[1].records; i++) {
      uint64_t at = plain.rec_base + (uint64_t)EU_REC_BYTES_ANG * i;
      uint32_t w[2][8];
      for (unsigned m = 0; m < 2; m++)
        for (unsigned n = 0; n < 8; n++) w[m][n] = eu_mem_rd32(mem[m], at + 4 * n);
      for (unsigned n = 0; n < 4; n++) differ += w[0][n] != w[1][n];

      unsigned r = EU_REC_RANGE(w[0][0]) - ANGLE_START, k = EU_REC_DOPPLER(w[0][0]);
      unsigned l = ANGLE_LEVELS;
      for (unsigned j = 0; r < ANGLE_BINS && j < ANGLE_PER_BIN; j++)
        if ((unsigned)target[r][j].k == k) l = level[r][j];
      if (l == ANGLE_LEVELS) {
        other++;
        continue;
      }

      angle_tally_t *t  = &tally[l];
      int            su = EU_REC_AZ_BIN(w[0][4]) == EU_REC_AZ_BIN(w[1][4]);
      int            sv = EU_REC_EL_BIN(w[0][4]) == EU_REC_EL_BIN(w[1][4]);
      t->records++;
      t->same_u += su;
      t->same_v += sv;
      t->same += su && sv;
      if (!su && peak_margin(w[0], 0) > t->margin_u) t->margin_u = peak_margin(w[0], 0);
      if (!sv && peak_margin(w[0], 3) > t->margin_v) t->margin_v = peak_margin(w[0], 3);
      for (unsigned n = 0; n < 6; n++) {
        unsigned diff = (unsigned)abs(lq_word(w[0], n) - lq_word(w[1], n));
        if (diff > t->lq_max) t->lq_max = diff;
        t->lq_sum += diff;
      }
    }
    for (unsigned m = 0; m < 2; m++) eu_mem_free(mem[m]);
  }

  printf("\nAngle records, C = %u, %u transmitters, %u x %u grid, E = %u, %u jobs\n", ANGLE_CHAN,
         ANGLE_SLOTS, ANGLE_ROWS, 1u << ANGLE_A_LOG2, 1u << ANGLE_E_LOG2, jobs);
  printf("%8s %8s %9s %9s %9s %8s %8s %8s %8s %8s %s\n", "SNR dB", "records", "u* same", "v* same",
         "both", "target", "Lq max", "Lq mean", "u* tie", "v* tie", "result");
  for (unsigned l = 0; l < ANGLE_LEVELS; l++) {
    const angle_tally_t *t    = &tally[l];
    double               rate = t->records ? (double)t->same / t->records : 0.0;
    int                  pass = t->records >= ANGLE_RECORDS && rate >= ANGLE_TARGET;
    counted &= t->records >= ANGLE_RECORDS;
    printf("%8u %8u %8.2f%% %8.2f%% %8.2f%% %7.0f%% %8u %8.2f %8d %8d %s\n", 10 + 10 * l,
           t->records,
           100.0 * t->same_u / (t->records ? t->records : 1),
           100.0 * t->same_v / (t->records ? t->records : 1), 100.0 * rate, 100.0 * ANGLE_TARGET,
           t->lq_max, t->records ? t->lq_sum / (6.0 * t->records) : 0.0, t->margin_u, t->margin_v,
           judge(CHECK_ANGLE, pass));
  }
  printf("Lq differences are in Lq LSB (1/256 of a binary log) over all six words of every\n"
         "record.\n");
  printf("The tie columns give the largest margin of the uncompressed peak over its larger\n"
         "neighbour (Lq LSB) among the records whose bin changed.\n");
  printf("records away from a target: %u, records or record words that differ with DC_BFP: %u\n",
         other, differ);
  printf("angle clips (ANG_SAT) without and with DC_BFP: %u and %u\n", clips[0], clips[1]);
  printf("at least %u records at every level: %s\n", ANGLE_RECORDS,
         judge(CHECK_QUALITY, counted));
  printf("every record at its target, record words unchanged: %s\n",
         judge(CHECK_QUALITY, other == 0 && differ == 0));
}

/* ===========================================================================
 * Run
 * =========================================================================== */

int main(int argc, char **argv) {
  if (argc > 2 || (argc == 2 && strcmp(argv[1], "angle") != 0)) {
    fprintf(stderr, "usage: %s [angle]\n", argv[0]);
    return 2;
  }
  judged = argc == 2 ? CHECK_ANGLE : CHECK_QUALITY;

  /* Both runs draw the same scenes, so their figures are the same */
  double   start = seconds();
  eu_rng_t rng;
  eu_rng_seed(&rng, SEED);

  gaussian_lines(&rng);
  scene_records(&rng);
  angle_scenes(&rng);

  printf("\nrun time %.1f s\n", seconds() - start);
  printf("Results in parentheses are judged only %s.\n",
         judged == CHECK_ANGLE ? "without an argument" : "with the argument angle");
  printf("%s\n", failed ? "TEST FAILED" : "TEST PASSED");
  return failed;
}
