/* =============================================================================
 * eu_dpi.c : DPI functions between the testbench and the model
 * ============================================================================= */

#include <stdint.h>

#include "eu_case.h"
#include "eu_mem.h"
#include "eu_model.h"
#include "svdpi.h"

/* ---------------------------------------------------------------------------
 * Case setup
 * --------------------------------------------------------------------------- */

void eu_dpi_limits(int log2d_max, int p_max) { eu_desc_limits((unsigned)log2d_max, (unsigned)p_max); }
int eu_dpi_build(const char *name, int seed) { return eu_case_build(name, (uint32_t)seed); }
int eu_dpi_phases(void) { return (int)eu_case_phases(); }
long long eu_dpi_ring_base(int phase) { return (long long)eu_case_ring_base((unsigned)phase); }
int eu_dpi_ring_size(int phase) { return (int)eu_case_ring_size((unsigned)phase); }
int eu_dpi_ring_count(int phase) { return (int)eu_case_ring_count((unsigned)phase); }
long long eu_dpi_knob(const char *key) { return (long long)eu_case_knob(key); }

/* ---------------------------------------------------------------------------
 * Memory beats
 * --------------------------------------------------------------------------- */

void eu_dpi_mem_read(long long addr, svBitVecVal *data) {
  uint8_t bytes[16];
  eu_mem_read(eu_case_dut(), (uint64_t)addr, bytes, 16);
  for (int w = 0; w < 4; w++) {
    data[w] = (uint32_t)bytes[4 * w] | ((uint32_t)bytes[4 * w + 1] << 8) |
              ((uint32_t)bytes[4 * w + 2] << 16) | ((uint32_t)bytes[4 * w + 3] << 24);
  }
  eu_case_access((uint64_t)addr, 0);
}

void eu_dpi_mem_write(long long addr, const svBitVecVal *data, int strb) {
  for (int b = 0; b < 16; b++) {
    if ((strb >> b) & 1) eu_mem_wr8(eu_case_dut(), (uint64_t)addr + b, (uint8_t)(data[b / 4] >> (8 * (b % 4))));
  }
  eu_case_access((uint64_t)addr, 1);
  eu_case_wrote((uint64_t)addr, (unsigned)strb & 0xFFFFu);
}

/* ---------------------------------------------------------------------------
 * Error injection and bookkeeping
 * --------------------------------------------------------------------------- */

int eu_dpi_err_read(long long addr) { return (int)eu_case_err_read((uint64_t)addr); }
int eu_dpi_err_write(long long addr, int beats) {
  return (int)eu_case_err_write((uint64_t)addr, (unsigned)beats);
}
void eu_dpi_burst(long long addr, int beats) { eu_case_burst((uint64_t)addr, (unsigned)beats); }
void eu_dpi_note(int phase, int index, int what) {
  eu_case_note((unsigned)phase, (unsigned)index, (unsigned)what);
}

/* ---------------------------------------------------------------------------
 * Stepped rings
 * --------------------------------------------------------------------------- */

int eu_dpi_plan(int phase, int index) { return (int)eu_case_plan((unsigned)phase, (unsigned)index); }
int eu_dpi_classify(long long addr, int write) { return eu_case_classify((uint64_t)addr, write); }
int eu_dpi_doppler_written(int phase, int index) {
  return eu_case_doppler_written((unsigned)phase, (unsigned)index);
}
void eu_dpi_job_cycles(int phase, int index, int cycles) {
  eu_case_job_cycles((unsigned)phase, (unsigned)index, (uint32_t)cycles);
}

/* ---------------------------------------------------------------------------
 * Clutter-map arithmetic
 * --------------------------------------------------------------------------- */

long long eu_dpi_cm_update(long long m, int x, int wlog2, int init) {
  return (long long)eu_cm_update((uint64_t)m, (uint32_t)x, wlog2, init);
}
int eu_dpi_cm_decide(long long m, int x, int scale_m, int scale_e) {
  return eu_cm_decide((uint64_t)m, (uint32_t)x, (uint32_t)scale_m, (uint32_t)scale_e);
}

/* ---------------------------------------------------------------------------
 * Results
 * --------------------------------------------------------------------------- */

int eu_dpi_check(void) { return eu_case_check(); }
int eu_dpi_expect_irq(void) { return (int)eu_case_expect_irq(); }
int eu_dpi_expect_jobs(void) { return (int)eu_case_expect_jobs(); }
long long eu_dpi_expect_err_addr(void) { return (long long)eu_case_expect_err_addr(); }
int eu_dpi_expect_err_info(void) { return (int)eu_case_expect_err_info(); }
