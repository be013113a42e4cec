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
 * Memory contents
 * --------------------------------------------------------------------------- */

typedef enum { EU_WIN_RECT = 0, EU_WIN_HANN = 1, EU_WIN_LOUD = 2 } eu_win_kind_t;

void eu_gen_window(eu_mem_t *mem, uint64_t addr, unsigned d, eu_win_kind_t kind);
void eu_gen_cube(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0, unsigned r1,
                 const eu_scene_t *scene);
void eu_gen_power_map(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0,
                      unsigned r1, const eu_scene_t *scene, double flag_prob, unsigned shift,
                      unsigned headroom);

/* Scale M·2^(E-26) nearest to value, with M as large as E allows */
void eu_scale(double value, uint32_t *m, uint32_t *e);

#endif
