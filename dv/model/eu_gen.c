/* =============================================================================
 * eu_gen.c : stimulus generator for cubes, power maps and buffers
 * ============================================================================= */

#include "eu_gen.h"

#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "eu_regs.h"

/* ===========================================================================
 * Random numbers
 * =========================================================================== */

static uint64_t splitmix64(uint64_t *x) {
  uint64_t z = (*x += 0x9e3779b97f4a7c15ull);
  z          = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z          = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static uint64_t rotl(uint64_t x, int k) { return (x << k) | (x >> (64 - k)); }

void eu_rng_seed(eu_rng_t *rng, uint64_t seed) {
  for (int i = 0; i < 4; i++) rng->s[i] = splitmix64(&seed);
}

uint64_t eu_rng_next(eu_rng_t *rng) {
  uint64_t *s      = rng->s;
  uint64_t  result = rotl(s[1] * 5, 7) * 9;
  uint64_t  t      = s[1] << 17;
  s[2] ^= s[0];
  s[3] ^= s[1];
  s[1] ^= s[2];
  s[0] ^= s[3];
  s[2] ^= t;
  s[3] = rotl(s[3], 45);
  return result;
}

double eu_rng_uniform(eu_rng_t *rng) { return ((eu_rng_next(rng) >> 11) + 0.5) * 0x1.0p-53; }

double eu_rng_gauss(eu_rng_t *rng) {
  double u = eu_rng_uniform(rng), v = eu_rng_uniform(rng);
  return sqrt(-2.0 * log(u)) * cos(2.0 * M_PI * v);
}

double eu_rng_expo(eu_rng_t *rng) { return -log(eu_rng_uniform(rng)); }

unsigned eu_rng_below(eu_rng_t *rng, unsigned n) {
  return n ? (unsigned)(((eu_rng_next(rng) >> 32) * n) >> 32) : 0;
}

/* ===========================================================================
 * Scenes
 * =========================================================================== */

void eu_scene_init(eu_scene_t *scene, double noise) {
  memset(scene, 0, sizeof(*scene));
  scene->noise = noise;
}

void eu_scene_target(eu_scene_t *scene, unsigned r, double k, double amp) {
  if (scene->targets >= EU_SCENE_TARGETS) return;
  eu_target_t *t = &scene->target[scene->targets++];
  t->r          = r;
  t->k          = k;
  t->amp        = amp;
  t->chan_phase = 0.37 * (double)(scene->targets) + 0.11 * r;
}

/* Interferers packed into neighbouring range and Doppler bins */
void eu_scene_cluster(eu_scene_t *scene, eu_rng_t *rng, unsigned r, double k, unsigned count,
                      double amp) {
  for (unsigned i = 0; i < count; i++) {
    unsigned dr = eu_rng_below(rng, 4);
    double   dk = (double)eu_rng_below(rng, 5) - 2.0 + 0.5 * eu_rng_uniform(rng);
    eu_scene_target(scene, r + dr, k + dk, amp * (0.5 + eu_rng_uniform(rng)));
  }
}

void eu_scene_random(eu_scene_t *scene, eu_rng_t *rng, unsigned r0, unsigned r1, unsigned d,
                     unsigned count, double amp_lo, double amp_hi) {
  for (unsigned i = 0; i < count; i++) {
    unsigned r   = r0 + eu_rng_below(rng, r1 - r0);
    double   k   = (double)eu_rng_below(rng, d);
    double   amp = amp_lo + (amp_hi - amp_lo) * eu_rng_uniform(rng);
    eu_scene_target(scene, r, k, amp);
  }
}

/* ===========================================================================
 * Scenes across frames
 * =========================================================================== */

void eu_frames_init(eu_frames_t *frames, double noise) {
  memset(frames, 0, sizeof(*frames));
  eu_scene_init(&frames->base, noise);
}

void eu_frames_edge(eu_frames_t *frames, unsigned edge_bin, double edge_gain) {
  frames->base.edge_bin  = edge_bin;
  frames->base.edge_gain = edge_gain;
}

void eu_frames_mover(eu_frames_t *frames, double r, double k, double dr, double dk, double amp) {
  frames->move_r   = r;
  frames->move_k   = k;
  frames->move_dr  = dr;
  frames->move_dk  = dk;
  frames->move_amp = amp;
}

void eu_frames_rise(eu_frames_t *frames, unsigned r, unsigned k, unsigned frame, double gain) {
  frames->rise_r     = r;
  frames->rise_k     = k;
  frames->rise_frame = frame;
  frames->rise_gain  = gain;
}

void eu_frames_mover_cell(const eu_frames_t *frames, unsigned f, unsigned d, unsigned *r,
                          unsigned *k) {
  double kf = fmod((double)lround(frames->move_k + f * frames->move_dk), (double)d);
  *r        = (unsigned)lround(frames->move_r + f * frames->move_dr);
  *k        = (unsigned)(kf < 0 ? kf + d : kf);
}

void eu_frames_scene(const eu_frames_t *frames, unsigned f, unsigned d, eu_scene_t *scene) {
  *scene = frames->base;
  if (frames->move_amp > 0) {
    unsigned r, k;
    eu_frames_mover_cell(frames, f, d, &r, &k);
    eu_scene_target(scene, r, k, frames->move_amp);
  }
  if (frames->rise_gain > 0 && f >= frames->rise_frame) {
    scene->clutter_r    = frames->rise_r;
    scene->clutter_k    = frames->rise_k;
    scene->clutter_gain = frames->rise_gain;
  }
}

void eu_gen_frame_cube(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0,
                       unsigned r1, const eu_frames_t *frames, unsigned f) {
  eu_scene_t scene;
  eu_frames_scene(frames, f, 1u << desc->log2d, &scene);
  eu_gen_cube(mem, rng, desc, r0, r1, &scene);
}

void eu_gen_frame_power_map(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0,
                            unsigned r1, const eu_frames_t *frames, unsigned f, double flag_prob,
                            unsigned shift, unsigned headroom) {
  eu_scene_t scene;
  eu_frames_scene(frames, f, 1u << desc->log2d, &scene);
  eu_gen_power_map(mem, rng, desc, r0, r1, &scene, flag_prob, shift, headroom);
}

/* ===========================================================================
 * Memory contents
 * =========================================================================== */

void eu_gen_window(eu_mem_t *mem, uint64_t addr, unsigned d, eu_win_kind_t kind) {
  for (unsigned m = 0; m < d; m++) {
    double hann = 0.5 - 0.5 * cos(2.0 * M_PI * (m + 0.5) / d);
    double w    = 32768.0;
    if (kind == EU_WIN_HANN) w = 32768.0 * hann;
    if (kind == EU_WIN_LOUD) w = 32768.0 * 1.9 * hann;
    long v = lround(w);
    if (v > 65535) v = 65535;
    eu_mem_wr16(mem, addr + 2 * m, (uint16_t)v);
  }
}

static int16_t clip16(double v) {
  long q = lround(v);
  if (q > 32767) q = 32767;
  if (q < -32768) q = -32768;
  return (int16_t)q;
}

/* Cube data for range bins [r0, r1): noise plus complex exponentials along the
 * chirps, so a target lands in its Doppler bin after the FFT. */
void eu_gen_cube(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0, unsigned r1,
                 const eu_scene_t *scene) {
  unsigned d       = 1u << desc->log2d;
  int      clutter = scene->clutter_gain > 0 && scene->clutter_r >= r0 && scene->clutter_r < r1;
  for (unsigned c = 0; c < desc->chan; c++) {
    /* The clutter cell is one complex Gaussian tone per channel at its bin, with
     * clutter_gain times the bin's noise power after a rectangular window */
    double clutter_re = 0.0, clutter_im = 0.0;
    if (clutter) {
      double sigma = scene->noise * sqrt(scene->clutter_gain / d);
      if (scene->edge_gain > 0 && scene->clutter_r >= scene->edge_bin) sigma *= scene->edge_gain;
      clutter_re = sigma * eu_rng_gauss(rng);
      clutter_im = sigma * eu_rng_gauss(rng);
    }
    for (unsigned m = 0; m < d; m++) {
      for (unsigned r = r0; r < r1; r++) {
        double sigma = scene->noise;
        if (scene->edge_gain > 0 && r >= scene->edge_bin) sigma *= scene->edge_gain;
        double re = sigma * eu_rng_gauss(rng);
        double im = sigma * eu_rng_gauss(rng);
        if (clutter && r == scene->clutter_r) {
          double phase = 2.0 * M_PI * (double)scene->clutter_k * m / d;
          re += clutter_re * cos(phase) - clutter_im * sin(phase);
          im += clutter_re * sin(phase) + clutter_im * cos(phase);
        }
        for (unsigned t = 0; t < scene->targets; t++) {
          const eu_target_t *tg = &scene->target[t];
          if (tg->r != r) continue;
          double phase = 2.0 * M_PI * tg->k * m / d + tg->chan_phase * c;
          re += tg->amp * cos(phase);
          im += tg->amp * sin(phase);
        }
        uint32_t s = (uint16_t)clip16(re) | ((uint32_t)(uint16_t)clip16(im) << 16);
        uint64_t a = desc->cube_base + (uint64_t)c * desc->cube_chan_stride +
                     (uint64_t)m * desc->cube_chirp_stride + 4ull * r;
        eu_mem_wr32(mem, a, s);
      }
    }
  }
}

void eu_gen_dc_sample(eu_mem_t *mem, const eu_desc_t *desc, unsigned c, unsigned r, unsigned k,
                      uint32_t sample) {
  uint64_t a = eu_dc_addr(desc, c, r, k);
  if (!desc->dc_bfp) {
    eu_mem_wr32(mem, a, sample);
    return;
  }
  uint32_t other = eu_bfp_decode(eu_mem_rd32(mem, a), (k & 1u) ^ 1u);
  eu_mem_wr32(mem, a, (k & 1u) ? eu_bfp_encode(other, sample) : eu_bfp_encode(sample, other));
}

void eu_gen_dc_line(eu_mem_t *mem, const eu_desc_t *desc, unsigned c, unsigned r,
                    const uint32_t *line) {
  unsigned d = 1u << desc->log2d;
  for (unsigned k = 0; k < d; k++) {
    if (!desc->dc_bfp)
      eu_mem_wr32(mem, eu_dc_addr(desc, c, r, k), line[k]);
    else if (k & 1u)
      eu_mem_wr32(mem, eu_dc_addr(desc, c, r, k), eu_bfp_encode(line[k - 1], line[k]));
  }
}

void eu_gen_dc_noise(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0,
                     unsigned r1, double noise) {
  uint32_t line[512];
  for (unsigned c = 0; c < desc->chan; c++)
    for (unsigned r = r0; r < r1; r++) {
      for (unsigned k = 0; k < (1u << desc->log2d); k++) {
        double re = noise * eu_rng_gauss(rng);
        double im = noise * eu_rng_gauss(rng);
        line[k]   = (uint16_t)clip16(re) | ((uint32_t)(uint16_t)clip16(im) << 16);
      }
      eu_gen_dc_line(mem, desc, c, r, line);
    }
}

/* Exponential power map for bins [r0, r1), every Doppler row. Cells are kept
 * below 2^(31 - headroom) and then shifted left by shift, so maps that differ
 * only in shift are exact power-of-two scalings of each other. */
void eu_gen_power_map(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, unsigned r0,
                      unsigned r1, const eu_scene_t *scene, double flag_prob, unsigned shift,
                      unsigned headroom) {
  unsigned d   = 1u << desc->log2d;
  double   cap = (double)((1u << (31 - headroom)) - 1u);
  for (unsigned k = 0; k < d; k++) {
    for (unsigned r = r0; r < r1; r++) {
      double mean = scene->noise;
      if (scene->edge_gain > 0 && r >= scene->edge_bin) mean *= scene->edge_gain;
      if (scene->clutter_gain > 0 && r == scene->clutter_r && k == scene->clutter_k)
        mean *= 1.0 + scene->clutter_gain;
      double x    = mean * eu_rng_expo(rng);
      int    flag = eu_rng_uniform(rng) < flag_prob;
      for (unsigned t = 0; t < scene->targets; t++) {
        const eu_target_t *tg = &scene->target[t];
        int                dk = (int)k - (int)lround(tg->k);
        int                dr = (int)r - (int)tg->r;
        if (dk > (int)d / 2) dk -= (int)d;
        if (dk < -(int)d / 2) dk += (int)d;
        if (abs(dk) > 1 || abs(dr) > 1) continue;
        double spread = (dk == 0 && dr == 0) ? 1.0 : 0.2;
        x += tg->amp * spread;
        if (dk == 0 && dr == 0) flag = 1;
      }
      if (x > cap) x = cap;
      uint32_t v = (uint32_t)x;
      if (scene->quantum > 1) v -= v % scene->quantum;
      v <<= shift;
      uint64_t a = desc->pm_base + (uint64_t)k * desc->pm_row_stride + 4ull * r;
      eu_mem_wr32(mem, a, v | (flag ? 0x80000000u : 0));
    }
  }
}

void eu_scale(double value, uint32_t *m, uint32_t *e) {
  int exp = EU_SCALE_BIAS;
  if (value <= 0) {
    *m = 0;
    *e = 0;
    return;
  }
  /* value = M·2^(E-26): take the largest E with M < 2^16 */
  for (exp = 31; exp >= 0; exp--) {
    double mant = value * pow(2.0, EU_SCALE_BIAS - exp);
    if (mant >= 32768.0 && mant < 65535.5) break;
    if (mant >= 65535.5) {
      exp++;
      break;
    }
  }
  if (exp > 31) exp = 31;
  if (exp < 0) exp = 0;
  double mant = value * pow(2.0, EU_SCALE_BIAS - exp);
  long   q    = lround(mant);
  if (q > 65535) q = 65535;
  if (q < 1) q = 1;
  *m = (uint32_t)q;
  *e = (uint32_t)exp;
}

/* ===========================================================================
 * Angle scenes
 * =========================================================================== */

void eu_grid_init(eu_grid_t *g, const eu_desc_t *desc, unsigned slots) {
  unsigned a_cols = 1u << desc->a_log2;
  memset(g, 0, sizeof(*g));
  g->rows   = desc->rows;
  g->a_log2 = desc->a_log2;
  g->e_log2 = desc->e_log2;
  g->chan   = desc->chan > EU_GRID_CHANNELS ? EU_GRID_CHANNELS : desc->chan;
  g->slots  = slots ? slots : 1;
  for (unsigned c = 0; c < g->chan; c++) {
    g->row[c]    = g->rows ? (c / a_cols) % g->rows : 0;
    g->col[c]    = c % a_cols;
    g->en[c]     = 1;
    g->slot[c]   = c * g->slots / g->chan;
    g->frac[c]   = (uint32_t)lround(4096.0 * g->slot[c] / g->slots) & 0xFFFu;
    g->err_re[c] = 1.0;
    g->err_im[c] = 0.0;
    g->gain[c]   = 32767u;
  }
}

void eu_grid_place(eu_grid_t *g, unsigned c, unsigned row, unsigned col, unsigned en) {
  if (c >= g->chan) return;
  g->row[c] = row;
  g->col[c] = col;
  g->en[c]  = en;
}

void eu_grid_shuffle(eu_grid_t *g, eu_rng_t *rng) {
  unsigned cells = g->rows << g->a_log2;
  unsigned order[512];
  if (g->chan > cells) return;
  for (unsigned i = 0; i < cells; i++) order[i] = i;
  for (unsigned i = cells - 1; i > 0; i--) {
    unsigned j = eu_rng_below(rng, i + 1), t = order[i];
    order[i]   = order[j];
    order[j]   = t;
  }
  for (unsigned c = 0; c < g->chan; c++) {
    g->row[c] = order[c] >> g->a_log2;
    g->col[c] = order[c] & ((1u << g->a_log2) - 1u);
  }
}

void eu_grid_errors(eu_grid_t *g, eu_rng_t *rng, double gain_spread, double phase_spread) {
  for (unsigned c = 0; c < g->chan; c++) {
    double mag   = 1.0 + gain_spread * eu_rng_uniform(rng);
    double phase = phase_spread * (2.0 * eu_rng_uniform(rng) - 1.0);
    g->err_re[c] = mag * cos(phase);
    g->err_im[c] = mag * sin(phase);

    /* the inverse has magnitude at most 1, so only the +1 corner needs clipping */
    double   inv_re = cos(-phase) / mag, inv_im = sin(-phase) / mag;
    uint32_t gi     = (uint16_t)clip16(32768.0 * inv_re);
    uint32_t gq     = (uint16_t)clip16(32768.0 * inv_im);
    g->gain[c]      = gi | (gq << 16);
  }
}

void eu_grid_words(const eu_grid_t *g, uint32_t *table) {
  for (unsigned c = 0; c < g->chan; c++) {
    table[2 * c]     = g->gain[c];
    table[2 * c + 1] = EU_TBL_POS(g->col[c], g->row[c], g->en[c], g->frac[c]);
  }
}

void eu_grid_table(eu_mem_t *mem, const eu_grid_t *g, uint64_t tbl_base) {
  uint32_t table[2 * EU_GRID_CHANNELS];
  eu_grid_words(g, table);
  for (unsigned n = 0; n < 2 * g->chan; n++) eu_mem_wr32(mem, tbl_base + 4ull * n, table[n]);
}

/* Phase of channel c for a target: its grid position, and the TDM phase of a
 * target at signed Doppler bin ks, exp(2πi·ks·t_c/(N_tx·D)), because slot t_c
 * is sent t_c/N_tx of a chirp period after slot 0. The block's rotation by
 * θ_c removes it. */
static double channel_phase(const eu_grid_t *g, unsigned c, const eu_ang_target_t *t, double ks,
                            unsigned d) {
  double a_cols = (double)(1u << g->a_log2);
  double e_pts  = (double)(1u << g->e_log2);
  double space  = 2.0 * M_PI * (t->az * g->col[c] / a_cols + t->el * g->row[c] / e_pts);
  double tdm    = 2.0 * M_PI * ks * g->slot[c] / ((double)g->slots * d);
  return space + tdm + t->phase;
}

static double signed_bin(double k, unsigned d) {
  double w = fmod(k, (double)d);
  if (w < 0) w += d;
  return w >= d / 2.0 ? w - d : w;
}

static uint32_t erred_sample(const eu_grid_t *g, unsigned c, double re, double im) {
  double er = re * g->err_re[c] - im * g->err_im[c];
  double ei = re * g->err_im[c] + im * g->err_re[c];
  return (uint16_t)clip16(er) | ((uint32_t)(uint16_t)clip16(ei) << 16);
}

void eu_gen_ang_cell(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, const eu_grid_t *g,
                     unsigned r, unsigned k, const eu_ang_target_t *target, unsigned targets,
                     double noise) {
  unsigned d = 1u << desc->log2d;
  for (unsigned c = 0; c < desc->chan && c < g->chan; c++) {
    double re = noise * eu_rng_gauss(rng);
    double im = noise * eu_rng_gauss(rng);
    for (unsigned n = 0; n < targets; n++) {
      const eu_ang_target_t *t = &target[n];
      double                 w = fmod(t->k, (double)d);
      if (w < 0) w += d;
      if (t->r != r || lround(w) % d != k) continue;
      double phase = channel_phase(g, c, t, signed_bin(t->k, d), d);
      re += t->amp * cos(phase);
      im += t->amp * sin(phase);
    }
    eu_gen_dc_sample(mem, desc, c, r, k, erred_sample(g, c, re, im));
  }
}

void eu_gen_ang_cube(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc, const eu_grid_t *g,
                     unsigned r0, unsigned r1, const eu_ang_target_t *target, unsigned targets,
                     double noise) {
  unsigned d = 1u << desc->log2d;
  for (unsigned c = 0; c < desc->chan && c < g->chan; c++) {
    for (unsigned m = 0; m < d; m++) {
      for (unsigned r = r0; r < r1; r++) {
        double re = noise * eu_rng_gauss(rng);
        double im = noise * eu_rng_gauss(rng);
        for (unsigned n = 0; n < targets; n++) {
          const eu_ang_target_t *t = &target[n];
          if (t->r != r) continue;
          double phase = 2.0 * M_PI * t->k * m / d + channel_phase(g, c, t, signed_bin(t->k, d), d);
          re += t->amp * cos(phase);
          im += t->amp * sin(phase);
        }
        uint64_t a = desc->cube_base + (uint64_t)c * desc->cube_chan_stride +
                     (uint64_t)m * desc->cube_chirp_stride + 4ull * r;
        eu_mem_wr32(mem, a, erred_sample(g, c, re, im));
      }
    }
  }
}

/* ===========================================================================
 * Two chirp configurations
 * =========================================================================== */

uint32_t eu_dar_ratio(unsigned log2d_a, double t_a, unsigned log2d_b, double t_b) {
  double ratio = 16384.0 * ldexp(t_a, (int)log2d_a) / ldexp(t_b, (int)log2d_b);
  return (uint32_t)lround(ratio);
}

void eu_dar_scene_init(eu_dar_scene_t *scene, unsigned log2d_a, unsigned log2d_b, uint32_t ratio,
                       double noise) {
  memset(scene, 0, sizeof(*scene));
  scene->log2d_a = log2d_a;
  scene->log2d_b = log2d_b;
  scene->ratio   = ratio;
  scene->noise   = noise;
}

void eu_dar_scene_target(eu_dar_scene_t *scene, unsigned r, double u, double snr_db, double az,
                         double el) {
  if (scene->targets >= EU_DAR_SCENE_TARGETS) return;
  eu_dar_target_t *t = &scene->target[scene->targets++];
  t->r      = r;
  t->u      = u;
  t->snr_db = snr_db;
  t->az     = az;
  t->el     = el;
  t->phase  = 0.61 * scene->targets + 0.23 * r;
}

void eu_dar_scene_random(eu_dar_scene_t *scene, eu_rng_t *rng, unsigned r0, unsigned r1,
                         unsigned spacing, unsigned count, unsigned folds, double snr_db,
                         unsigned a_log2, unsigned e_log2) {
  double   d_b   = (double)(1u << scene->log2d_b);
  double   h     = (double)(1u << folds);
  unsigned slots = spacing ? (r1 - r0 + spacing - 1) / spacing : r1 - r0;
  unsigned used[1024];

  /* range slots drawn without repetition */
  if (slots > 1024) slots = 1024;
  for (unsigned i = 0; i < slots; i++) used[i] = i;
  for (unsigned n = 0; n < count && n < slots; n++) {
    unsigned j    = n + eu_rng_below(rng, slots - n), slot = used[j];
    used[j]       = used[n];
    used[n]       = slot;
    unsigned r    = r0 + slot * (spacing ? spacing : 1);
    double   u    = d_b * (h * eu_rng_uniform(rng) - (h + 1.0) / 2.0) - 0.5;
    double   az   = a_log2 ? eu_rng_uniform(rng) * (1u << a_log2) : 0.0;
    double   el   = e_log2 ? eu_rng_uniform(rng) * (1u << e_log2) : 0.0;
    eu_dar_scene_target(scene, r, u, snr_db, az, el);
  }
}

double eu_dar_target_u(const eu_dar_scene_t *scene, const eu_dar_target_t *t, eu_dar_job_t job) {
  return job == EU_DAR_JOB_B ? t->u : t->u * scene->ratio / 16384.0;
}

unsigned eu_dar_target_bin(const eu_dar_scene_t *scene, const eu_dar_target_t *t,
                           eu_dar_job_t job) {
  long d = 1L << (job == EU_DAR_JOB_B ? scene->log2d_b : scene->log2d_a);
  long k = lround(eu_dar_target_u(scene, t, job)) % d;
  return (unsigned)(k < 0 ? k + d : k);
}

int eu_dar_true_fold(const eu_dar_scene_t *scene, const eu_dar_target_t *t, unsigned k) {
  double d_b = (double)(1u << scene->log2d_b);
  double ks  = k < (1u << scene->log2d_b) / 2 ? (double)k : (double)k - d_b;
  return (int)lround((t->u - ks) / d_b);
}

double eu_dar_target_amp(const eu_dar_scene_t *scene, const eu_dar_target_t *t, eu_dar_job_t job) {
  double d = (double)(1u << (job == EU_DAR_JOB_B ? scene->log2d_b : scene->log2d_a));
  return scene->noise * sqrt(2.0 * pow(10.0, t->snr_db / 10.0) / d);
}

void eu_gen_dar_cube(eu_mem_t *mem, eu_rng_t *rng, const eu_desc_t *desc,
                     const eu_dar_scene_t *scene, eu_dar_job_t job, const eu_grid_t *grid,
                     unsigned r0, unsigned r1) {
  unsigned d = 1u << desc->log2d;
  for (unsigned c = 0; c < desc->chan; c++) {
    for (unsigned m = 0; m < d; m++) {
      for (unsigned r = r0; r < r1; r++) {
        double re = scene->noise * eu_rng_gauss(rng);
        double im = scene->noise * eu_rng_gauss(rng);
        for (unsigned n = 0; n < scene->targets; n++) {
          const eu_dar_target_t *t = &scene->target[n];
          if (t->r != r) continue;

          /* the channel phase takes the unfolded bin, as the TDM phase grows with it */
          double u     = eu_dar_target_u(scene, t, job);
          double phase = 2.0 * M_PI * u * m / d + t->phase;
          if (grid) {
            eu_ang_target_t at = {r, u, t->az, t->el, 0.0, 0.0};
            phase += channel_phase(grid, c, &at, u, d);
          } else {
            phase += 0.37 * c;
          }
          double amp = eu_dar_target_amp(scene, t, job);
          re += amp * cos(phase);
          im += amp * sin(phase);
        }
        uint32_t s = (uint16_t)clip16(re) | ((uint32_t)(uint16_t)clip16(im) << 16);
        if (grid && c < grid->chan) s = erred_sample(grid, c, re, im);
        uint64_t a = desc->cube_base + (uint64_t)c * desc->cube_chan_stride +
                     (uint64_t)m * desc->cube_chirp_stride + 4ull * r;
        eu_mem_wr32(mem, a, s);
      }
    }
  }
}

void eu_dar_link(eu_desc_t *b, const eu_desc_t *a, unsigned folds, uint32_t ratio) {
  b->desc_size      = EU_DESC_SIZE_LARGE;
  b->dar_en         = 1;
  b->dar_folds      = folds;
  b->dar_ratio      = ratio;
  b->dar_log2d      = a->log2d;
  b->dar_pm_base    = a->pm_base;
  b->dar_row_stride = a->pm_row_stride;
}

uint64_t eu_dar_area(uint64_t base, eu_dar_job_t job, unsigned area) {
  return (base + ((uint64_t)job << 36) + ((uint64_t)area << 32)) & EU_MEM_ADDR_MASK;
}

static void dar_job_desc(eu_mem_t *mem, unsigned log2d, unsigned chan, unsigned r0,
                         unsigned count, uint64_t base, eu_dar_job_t job, eu_desc_t *d) {
  unsigned size = 1u << log2d;

  memset(d, 0, sizeof(*d));
  d->desc_size   = EU_DESC_SIZE_LARGE;
  d->pass        = EU_PASS_BOTH;
  d->peak_en     = job == EU_DAR_JOB_B;
  d->combine     = EU_COMBINE_AND;
  d->log2d       = log2d;
  d->chan        = chan;
  d->stage_scale = (1u << log2d) - 1u;
  d->range_start = r0;
  d->range_count = count;
  d->rep_start   = r0;
  d->rep_count   = count;
  d->rec_limit   = 4096;
  d->dcfar       = (eu_cfar_cfg_t){8, 2, 0, EU_MODE_CA, 0, 0, 0};
  d->rcfar       = (eu_cfar_cfg_t){4, 1, 0, EU_MODE_CA, 0, 0, 0};

  /* (1 + s)^-N = 10^-4 over N exponential cells */
  eu_scale(pow(10.0, 4.0 / 16.0) - 1.0, &d->dcfar.m, &d->dcfar.e);
  eu_scale(pow(10.0, 4.0 / 8.0) - 1.0, &d->rcfar.m, &d->rcfar.e);

  d->cube_base         = eu_dar_area(base, job, EU_DAR_AREA_CUBE);
  d->cube_chirp_stride = 4096;
  d->cube_chan_stride  = 4096u * size;
  d->dc_base           = eu_dar_area(base, job, EU_DAR_AREA_DC);
  d->dc_range_stride   = 4u * size;
  d->dc_chan_stride    = 4096u * size;
  d->pm_base           = eu_dar_area(base, job, EU_DAR_AREA_PM);
  d->pm_row_stride     = 4096;
  d->rec_base          = eu_dar_area(base, job, EU_DAR_AREA_REC);
  d->win_base          = eu_dar_area(base, job, EU_DAR_AREA_WIN);
  d->snap_base         = eu_dar_area(base, job, EU_DAR_AREA_SNAP);
  d->snap_stride       = 1024;
  d->tbl_base          = eu_dar_area(base, job, EU_DAR_AREA_TBL);
  eu_gen_window(mem, d->win_base, size, EU_WIN_RECT);
}

void eu_dar_descs(eu_mem_t *mem, const eu_dar_scene_t *scene, unsigned chan, unsigned r0,
                  unsigned count, unsigned folds, uint64_t base, eu_desc_t *a, eu_desc_t *b) {
  dar_job_desc(mem, scene->log2d_a, chan, r0, count, base, EU_DAR_JOB_A, a);
  dar_job_desc(mem, scene->log2d_b, chan, r0, count, base, EU_DAR_JOB_B, b);
  eu_dar_link(b, a, folds, scene->ratio);
}
