/* =============================================================================
 * eu_gen.h : stimulus generator for cubes, power maps and buffers
 * ============================================================================= */

#ifndef EU_GEN_H
#define EU_GEN_H

#include <stdint.h>

#include "eu_mem.h"
#include "eu_model.h"

/* ---------------------------------------------------------------------------
 * Random numbers (xoshiro256**, seeded by splitmix64)
 * --------------------------------------------------------------------------- */

typedef struct {
  uint64_t s[4];
} eu_rng_t;

void     eu_rng_seed(eu_rng_t *rng, uint64_t seed);
uint64_t eu_rng_next(eu_rng_t *rng);
double   eu_rng_uniform(eu_rng_t *rng);
double   eu_rng_gauss(eu_rng_t *rng);
double   eu_rng_expo(eu_rng_t *rng);
unsigned eu_rng_below(eu_rng_t *rng, unsigned n);

/* ---------------------------------------------------------------------------
 * Scenes
 * --------------------------------------------------------------------------- */

#define EU_SCENE_TARGETS 96

typedef struct {
  unsigned r;
  double   k;
  double   amp;
  double   chan_phase;
} eu_target_t;

typedef struct {
  double      noise;      /* I/Q standard deviation, or mean power of a map */
  unsigned    edge_bin;   /* clutter edge: bins from here on are louder */
  double      edge_gain;  /* amplitude (cube) or power (map) factor, 0 for none */
  unsigned    quantum;    /* map cells rounded down to a multiple, for ties */
  unsigned    clutter_r;  /* one cell of louder clutter, range bin */
  unsigned    clutter_k;  /* and Doppler bin */
  double      clutter_gain; /* its clutter power over the noise, 0 for none */
  eu_target_t target[EU_SCENE_TARGETS];
  unsigned    targets;
} eu_scene_t;

void eu_scene_init(eu_scene_t *scene, double noise);
void eu_scene_target(eu_scene_t *scene, unsigned r, double k, double amp);
void eu_scene_cluster(eu_scene_t *scene, eu_rng_t *rng, unsigned r, double k, unsigned count,
                      double amp);
void eu_scene_random(eu_scene_t *scene, eu_rng_t *rng, unsigned r0, unsigned r1, unsigned d,
                     unsigned count, double amp_lo, double amp_hi);

/* ---------------------------------------------------------------------------
 * Scenes across frames
 * --------------------------------------------------------------------------- */

/* The base scene holds what stays from frame to frame: noise, a clutter edge and
 * fixed targets. A mover steps move_dr range bins and move_dk Doppler bins per
 * frame from (move_r, move_k), and from rise_frame on the clutter of cell
 * (rise_r, rise_k) is rise_gain times the noise power. */
typedef struct {
  eu_scene_t base;
  double     move_r;
  double     move_k;
  double     move_dr;
  double     move_dk;
  double     move_amp;   /* 0 for no mover */
  unsigned   rise_r;
  unsigned   rise_k;
  unsigned   rise_frame;
  double     rise_gain;  /* 0 for no rise */
} eu_frames_t;

void eu_frames_init(eu_frames_t *frames, double noise);
void eu_frames_edge(eu_frames_t *frames, unsigned edge_bin, double edge_gain);
void eu_frames_mover(eu_frames_t *frames, double r, double k, double dr, double dk, double amp);
void eu_frames_rise(eu_frames_t *frames, unsigned r, unsigned k, unsigned frame, double gain);

/* The scene of frame f at D = d, and the mover's cell in it (range bin, Doppler bin 0 to d-1) */
void eu_frames_scene(const eu_frames_t *frames, unsigned f, unsigned d, eu_scene_t *scene);
void eu_frames_mover_cell(const eu_frames_t *frames, unsigned f, unsigned d, unsigned *r,
                          unsigned *k);

/* ---------------------------------------------------------------------------
 * Memory contents
 * --------------------------------------------------------------------------- */

typedef enum { EU_WIN_RECT = 0, EU_WIN_HANN = 1, EU_WIN_LOUD = 2 } eu_win_kind_t;

void eu_gen_window(eu_mem_t *mem, uint64_t addr, unsigned d, eu_win_kind_t kind);
void eu_gen_cube(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0, unsigned r1,
                 const eu_scene_t *scene);
void eu_gen_power_map(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0,
                      unsigned r1, const eu_scene_t *scene, double flag_prob, unsigned shift,
                      unsigned headroom);

/* Complex Gaussian noise of I/Q deviation noise in every line of range bins [r0, r1) of the
 * Doppler cube, in the descriptor's format, for range-only jobs */
void eu_gen_dc_noise(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0,
                     unsigned r1, double noise);
/* Bin k of Doppler-cube line (c, r) in the descriptor's format. With DC_BFP the block word
 * is encoded from the sample and the decoded value of the other bin, so the block must hold
 * defined data first (eu_gen_dc_noise): a loud other bin, or a fill pattern, coarsens the
 * new sample. */
void eu_gen_dc_sample(eu_mem_t *mem, const eu_desc_t *desc, unsigned c, unsigned r, unsigned k,
                      uint32_t sample);
/* All D bins of line (c, r) in the descriptor's format */
void eu_gen_dc_line(eu_mem_t *mem, const eu_desc_t *desc, unsigned c, unsigned r,
                    const uint32_t *line);

/* Frame f of a scene, as eu_gen_cube and eu_gen_power_map build a single scene.
 * The caller's generator carries on from frame to frame, so every frame draws
 * fresh noise. */
void eu_gen_frame_cube(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0,
                       unsigned r1, const eu_frames_t *frames, unsigned f);
void eu_gen_frame_power_map(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0,
                            unsigned r1, const eu_frames_t *frames, unsigned f, double flag_prob,
                            unsigned shift, unsigned headroom);

/* Scale M·2^(E-26) nearest to value, with M as large as E allows */
void eu_scale(double value, uint32_t *m, uint32_t *e);

/* ---------------------------------------------------------------------------
 * Angle scenes
 * --------------------------------------------------------------------------- */

#define EU_GRID_CHANNELS 256

/* Channel geometry of a ROWS x A grid. A channel's row and column may lie outside
 * the grid, and several channels may share a cell. */
typedef struct {
  unsigned rows;
  unsigned a_log2;
  unsigned e_log2;
  unsigned chan;
  unsigned slots;                     /* TDM transmit slots N_tx */
  unsigned row[EU_GRID_CHANNELS];
  unsigned col[EU_GRID_CHANNELS];
  unsigned en[EU_GRID_CHANNELS];
  unsigned slot[EU_GRID_CHANNELS];    /* t_c */
  uint32_t frac[EU_GRID_CHANNELS];    /* F_c as written to the table */
  double   err_re[EU_GRID_CHANNELS];  /* calibration error of the channel */
  double   err_im[EU_GRID_CHANNELS];
  uint32_t gain[EU_GRID_CHANNELS];    /* g_c, I | Q << 16, undoes the error */
} eu_grid_t;

typedef struct {
  unsigned r;      /* range bin */
  double   k;      /* Doppler bin, 0 to D-1 or signed; whole for a bin-centred target */
  double   az;     /* azimuth bin of A, fractional between bins */
  double   el;     /* elevation bin of E */
  double   amp;
  double   phase;
} eu_ang_target_t;

/* Geometry and angle fields from the descriptor (rows, a_log2, e_log2, chan). Channel c
 * sits at row (c / A) mod ROWS and column c mod A, enabled, in slot c·slots/C with
 * F_c = round(4096·t_c/slots), and without calibration error (g_c = 32767). */
void eu_grid_init(eu_grid_t *grid, const eu_desc_t *desc, unsigned slots);
void eu_grid_place(eu_grid_t *grid, unsigned c, unsigned row, unsigned col, unsigned en);
/* Random mapping of channels to distinct cells, when C ≤ ROWS·A */
void eu_grid_shuffle(eu_grid_t *grid, eu_rng_t *rng);
/* Random gain in [1, 1 + gain_spread) and phase within ±phase_spread radians per channel,
 * and g_c its rounded inverse */
void eu_grid_errors(eu_grid_t *grid, eu_rng_t *rng, double gain_spread, double phase_spread);
/* The table of 2C words, as memory holds it at TBL_BASE */
void eu_grid_words(const eu_grid_t *grid, uint32_t *table);
void eu_grid_table(eu_mem_t *mem, const eu_grid_t *grid, uint64_t tbl_base);

/* The C Doppler-cube elements of cell (r, k): noise plus every target of that cell,
 * with its grid phase, the channel's calibration error and the TDM phase of bin k */
void eu_gen_ang_cell(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, const eu_grid_t *grid,
                     unsigned r, unsigned k, const eu_ang_target_t *target, unsigned targets,
                     double noise);
/* Range cube for range bins [r0, r1) with the same per-channel phases, for the Doppler pass */
void eu_gen_ang_cube(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, const eu_grid_t *grid,
                     unsigned r0, unsigned r1, const eu_ang_target_t *target, unsigned targets,
                     double noise);

/* ---------------------------------------------------------------------------
 * One scene in two chirp configurations (Doppler ambiguity resolution)
 * --------------------------------------------------------------------------- */

#define EU_DAR_SCENE_TARGETS 64

typedef enum { EU_DAR_JOB_A = 0, EU_DAR_JOB_B = 1 } eu_dar_job_t;

/* A target's velocity is its unfolded Doppler bin u in configuration B, so it sits
 * at u·ρ/2^14 in A. Its SNR holds in both configurations, per channel in one
 * Doppler bin of a bin-centred target after a rectangular window, so a
 * configuration of D chirps gets the amplitude noise·sqrt(2·SNR/D). */
typedef struct {
  unsigned r;
  double   u;
  double   snr_db;
  double   az;     /* azimuth bin of A_LOG2, used with a grid */
  double   el;     /* elevation bin of E_LOG2 */
  double   phase;
} eu_dar_target_t;

typedef struct {
  unsigned        log2d_a;
  unsigned        log2d_b;
  uint32_t        ratio;   /* DAR_RATIO, so T_A/T_B = ρ·D_B/(2^14·D_A) */
  double          noise;   /* I/Q standard deviation of a cube sample */
  eu_dar_target_t target[EU_DAR_SCENE_TARGETS];
  unsigned        targets;
} eu_dar_scene_t;

/* DAR_RATIO nearest to 2^14·(D_A·T_A)/(D_B·T_B) */
uint32_t eu_dar_ratio(unsigned log2d_a, double t_a, unsigned log2d_b, double t_b);

void eu_dar_scene_init(eu_dar_scene_t *scene, unsigned log2d_a, unsigned log2d_b, uint32_t ratio,
                       double noise);
void eu_dar_scene_target(eu_dar_scene_t *scene, unsigned r, double u, double snr_db, double az,
                         double el);
/* count targets at range bins of [r0, r1) at least spacing apart, with u uniform over
 * the H = 2^folds folds of B, [-(H+1)·D_B/2 - 1/2, (H-1)·D_B/2 - 1/2), so that every
 * nearest bin has a fold from -H/2 to H/2 - 1, and angles uniform over the given grid
 * sizes (0 leaves them at 0) */
void eu_dar_scene_random(eu_dar_scene_t *scene, eu_rng_t *rng, unsigned r0, unsigned r1,
                         unsigned spacing, unsigned count, unsigned folds, double snr_db,
                         unsigned a_log2, unsigned e_log2);

/* Unfolded bin of a target in job A or B, and its nearest folded bin 0 to D-1 */
double   eu_dar_target_u(const eu_dar_scene_t *scene, const eu_dar_target_t *target,
                         eu_dar_job_t job);
unsigned eu_dar_target_bin(const eu_dar_scene_t *scene, const eu_dar_target_t *target,
                           eu_dar_job_t job);
/* True fold n: the one that puts B's bin k nearest to the target, k_s + n·D_B ≈ u.
 * With k = eu_dar_target_bin(.., EU_DAR_JOB_B) it is the target's own fold. */
int      eu_dar_true_fold(const eu_dar_scene_t *scene, const eu_dar_target_t *target, unsigned k);
/* Cube amplitude of a target in job A or B */
double   eu_dar_target_amp(const eu_dar_scene_t *scene, const eu_dar_target_t *target,
                           eu_dar_job_t job);

/* Range-FFT cube of job A or B (desc->log2d must be that job's) for range bins [r0, r1):
 * noise plus every target as a tone at its unfolded bin. With a grid, each channel also
 * carries its grid phase for the target's azimuth and elevation, its calibration error
 * and the TDM phase exp(2πi·u·t_c/(N_tx·D)) of the true velocity, which a 12-slot grid
 * (eu_grid_init(grid, desc, 12)) gives F_c = 4096·t_c/12. Without one, channel c has
 * the phase 0.37·c. */
void eu_gen_dar_cube(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc,
                     const eu_dar_scene_t *scene, eu_dar_job_t job, const eu_grid_t *grid,
                     unsigned r0, unsigned r1);

/* Point job B's DAR words at job A's power map */
void eu_dar_link(eu_desc_t *b, const eu_desc_t *a, unsigned folds, uint32_t ratio);

/* Jobs A and B of a scene over range bins [r0, r0 + count), both passes, 256-byte
 * descriptors, B linked to A with H = 2^folds. Every FFT stage halves, with a
 * rectangular window written to memory. Doppler CFAR is CA with P = 8, G = 2 and range
 * CFAR CA with P = 4, G = 1, both near Pfa = 10^-4 for exponential cells, combined with
 * AND. B confirms peaks, A does not. Buffers lie apart from base: A's from base, B's from
 * base + 2^36, each a multiple of 2^32 apart (EU_DAR_AREA_*). */
#define EU_DAR_AREA_CUBE 0u
#define EU_DAR_AREA_DC   1u
#define EU_DAR_AREA_PM   2u
#define EU_DAR_AREA_REC  3u
#define EU_DAR_AREA_WIN  4u
#define EU_DAR_AREA_SNAP 5u
#define EU_DAR_AREA_TBL  6u
uint64_t eu_dar_area(uint64_t base, eu_dar_job_t job, unsigned area);
void     eu_dar_descs(eu_mem_t *mem, const eu_dar_scene_t *scene, unsigned chan, unsigned r0,
                      unsigned count, unsigned folds, uint64_t base, eu_desc_t *a, eu_desc_t *b);

#endif
