/* =============================================================================
 * eu_case_ring4k.c : descriptor rings across 4-KB boundaries
 * ============================================================================= */

/* This file is compiled as part of eu_case.c, whose case state it shares. */

#define RING4K_SLOTS 65

/* ===========================================================================
 * Ring placement
 * =========================================================================== */

/* A ring at a chosen base. The buffers of its jobs are placed above it. */
static void ring4k_at(unsigned phase, uint64_t base, unsigned size, unsigned bytes) {
  char key[24];
  S.ring[phase].base       = base;
  S.ring[phase].size       = size;
  S.ring[phase].count      = 0;
  S.ring[phase].desc_bytes = bytes;
  if (S.next < base + (uint64_t)size * bytes + 4096) S.next = base + (uint64_t)size * bytes + 4096;
  if (phase + 1 > S.phases) S.phases = phase + 1;
  snprintf(key, sizeof(key), "desc_size%u", phase);
  if (bytes != EU_DESC_SIZE_SMALL) set_knob(key, bytes);
}

static int ring4k_straddles(unsigned phase, unsigned n) {
  unsigned fetch = eu_fetch_bytes(S.ring[phase].desc_bytes);
  return (slot_addr(phase, n) & 0xFFFu) + fetch > 4096;
}

/* Fetches split at a 4-KB boundary, for the testbench's own count */
static void ring4k_splits(unsigned phase) {
  char     key[24];
  unsigned splits = 0;
  for (unsigned n = 0; n < S.ring[phase].count; n++) {
    splits += (unsigned)ring4k_straddles(phase, n);
    if (ring4k_straddles(phase, n) || n % S.ring[phase].size == 0)
      printf("ring4k phase %u run %u: slot %u at %010llx, DESC_SIZE %u%s\n", phase, n,
             n % S.ring[phase].size, (unsigned long long)slot_addr(phase, n),
             S.ring[phase].desc_bytes, ring4k_straddles(phase, n) ? ", fetch split at 4 KB" : "");
  }
  snprintf(key, sizeof(key), "ring4k_splits%u", phase);
  set_knob(key, splits);
}

/* ===========================================================================
 * Jobs
 * =========================================================================== */

/* A release 1.0 job with snapshots. In a 256-byte ring its angle words hold
 * values that would fail rules 16 and 17 with ANG_EN. */
static eu_desc_t ring4k_plain(unsigned rs, unsigned pass) {
  eu_scene_t s;
  eu_desc_t  d = job_default(5, 4, rs, 32);
  d.pass       = pass;
  d.snap_en    = 1;
  d.combine    = pass == EU_PASS_RANGE ? EU_COMBINE_OR : EU_COMBINE_AND;
  layout_t l   = layout_for(&d);
  place(&d, &l);
  standard_scene(&s, &d, 1500, 6);
  if (pass & EU_PASS_DOPPLER) {
    fill_doppler_inputs(&d, &s, EU_WIN_HANN, l.lo, l.hi);
  } else {
    eu_gen_power_map(S.init, &S.rng, &d, l.lo, l.hi, &s, 0.01, 0, 0);
    fill_dc(&d);
  }
  d.a_log2   = 1;
  d.rows     = 0;
  d.e_log2   = 7;
  d.tbl_base = 0x8;
  return d;
}

/* A descriptor that fails one validation rule, cheap filler between the
 * slots that cross a boundary */
static eu_desc_t ring4k_filler(const eu_desc_t *t, unsigned kind, unsigned *rule) {
  eu_desc_t v = *t;
  switch (kind % 6) {
    case 0: v.tbl_base += 8; *rule = 17; break;
    case 1: v.rows = 0; *rule = 16; break;
    case 2: v.pass = EU_PASS_DOPPLER; *rule = 15; break;
    case 3: v.rows = 3; v.e_log2 = 1; *rule = 16; break;
    case 4: v.pass = 0; *rule = 1; break;
    default: v.rec_base += 8; *rule = 6; break;
  }
  return v;
}

static unsigned ring4k_add_filler(unsigned phase, const eu_desc_t *t, unsigned kind) {
  unsigned  rule;
  eu_desc_t v = ring4k_filler(t, kind, &rule);
  v.desc_size = S.ring[phase].desc_bytes;
  ang_require(eu_desc_validate(&v) == rule, "filler does not fail its rule");
  return add_job(phase, &v);
}

/* ===========================================================================
 * Case
 * =========================================================================== */

/* Slots 0, 16, 32, 48 and 64 of a 256-byte ring start 128 bytes below a 4-KB
 * boundary, slot 64 below a 4-GB one. Their fetch splits after eight beats,
 * and the last three hold the angle and clutter-map words. RING_BASE is 128-byte aligned, so no
 * other split is possible. The ring runs 67 descriptors and wraps. A 128-byte
 * ring at the same page offset follows, whose fetch ends at the boundary. */
static void case_ang_ring_4k(void) {
  eu_grid_t grid;
  uint64_t  high = S.next >> 32;
  uint64_t  base = ((high + 1) << 32) - 128 - (uint64_t)(RING4K_SLOTS - 1) * EU_DESC_SIZE_LARGE;
  unsigned  filler = 0;

  ring4k_at(0, base, RING4K_SLOTS, EU_DESC_SIZE_LARGE);

  eu_desc_t plain = ring4k_plain(700, EU_PASS_BOTH);
  plain.desc_size = EU_DESC_SIZE_LARGE;
  ang_require(eu_desc_validate(&plain) == 0, "1.0 job with stray angle words fails validation");

  eu_desc_t near = grid_job(32, 4, 2, 1, 100, 6, 2, 1, &grid);
  near.snap_en   = 1;
  ang_require(ang_dry(&near).records >= 4, "angle job of slot 16 has fewer than 4 records");

  eu_desc_t tall = grid_job(24, 3, 3, 2, 400, 5, 3, 0, &grid);
  ang_require(ang_dry(&tall).records >= 3, "angle job of slot 48 has fewer than 3 records");

  eu_desc_t below = grid_job(12, 3, 1, 0, 600, 4, 3, 0, &grid);
  ang_require(ang_dry(&below).records >= 2, "angle job of slot 63 has fewer than 2 records");

  eu_desc_t top = ang_both_job(8, 800, 3, 2, 1, 2, &grid);
  top.snap_en   = 1;
  ang_require(ang_dry(&top).records >= 2, "angle job of slot 64 has fewer than 2 records");

  for (unsigned n = 0; n < RING4K_SLOTS + 2; n++) {
    switch (n % RING4K_SLOTS) {
      case 0: add_job(0, &plain); break;
      case 16: ang_add(0, &near); break;
      case 32: ring4k_add_filler(0, &near, 0); break;
      case 48: ang_add(0, &tall); break;
      case 63: ang_add(0, &below); break;
      case 64: ang_add(0, &top); break;
      default:
        /* slot 1 again after the wrap, with its first filler */
        ring4k_add_filler(0, &near, n < RING4K_SLOTS ? filler++ : 0);
        break;
    }
  }

  /* the reserved word of every slot is set and must be ignored */
  for (unsigned n = 0; n < RING4K_SLOTS; n++)
    eu_mem_wr32(S.init, slot_addr(0, n) + EU_DESC_TBL_BASE_HI + 4, 0xA5C3F00Fu ^ n);

  /* 128-byte descriptors: a 1.0 job, ANG_EN failing rule 14, the 1.0 job again */
  ring4k_at(1, round_up(S.next, 4096) + 4096 - 128, 2, EU_DESC_SIZE_SMALL);
  eu_desc_t small = ring4k_plain(200, EU_PASS_RANGE);
  add_job(1, &small);
  eu_desc_t bad = near;
  bad.desc_size = EU_DESC_SIZE_SMALL;
  ang_require(eu_desc_validate(&bad) == 14, "ANG_EN in a 128-byte ring does not fail rule 14");
  add_job(1, &bad);
  add_job(1, &small);

  ring4k_splits(0);
  ring4k_splits(1);
  set_knob("ring4k", 1);
  review_reset();
  S.post = post_ang_order;
}
