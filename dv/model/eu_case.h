/* =============================================================================
 * eu_case.h : named top-level test cases, expected image and comparison
 * ============================================================================= */

#ifndef EU_CASE_H
#define EU_CASE_H

#include <stdint.h>

#include "eu_mem.h"

#define EU_NOTE_NONE  0
#define EU_NOTE_ABORT 1
#define EU_NOTE_RESET 2
#define EU_NOTE_PLACED 3

/* Where the testbench places an abort, per descriptor of a stepped ring */
#define EU_PLAN_NONE      0
#define EU_PLAN_IDLE      1
#define EU_PLAN_FETCH     2
#define EU_PLAN_WINDOW    3
#define EU_PLAN_DOPPLER   4
#define EU_PLAN_DRAIN     5
#define EU_PLAN_BETWEEN   6
#define EU_PLAN_RANGE     7
#define EU_PLAN_AFTER_CPL 8
#define EU_PLAN_ABORT_ERR 9
#define EU_PLAN_ERR_ABORT 10

int         eu_case_build(const char *name, uint32_t seed);
const char *eu_case_name(unsigned index);

unsigned    eu_case_phases(void);
uint64_t    eu_case_ring_base(unsigned phase);
unsigned    eu_case_ring_size(unsigned phase);
unsigned    eu_case_ring_count(unsigned phase);
unsigned    eu_case_ring_desc(unsigned phase);
int64_t     eu_case_knob(const char *key);

eu_mem_t   *eu_case_dut(void);
eu_mem_t   *eu_case_init(void);
unsigned    eu_case_err_read(uint64_t addr);
unsigned    eu_case_err_write(uint64_t addr, unsigned beats);
void        eu_case_access(uint64_t addr, int write);
void        eu_case_burst(uint64_t addr, unsigned beats);
void        eu_case_acked(long long bus_addr, int beats, int resp);
void        eu_case_note(unsigned phase, unsigned index, unsigned what);
unsigned    eu_case_plan(unsigned phase, unsigned index);
int         eu_case_classify(uint64_t addr, int write);
void        eu_case_wrote(uint64_t addr, unsigned strb);
int         eu_case_doppler_written(unsigned phase, unsigned index);
void        eu_case_job_cycles(unsigned phase, unsigned index, uint32_t cycles);

/* Expected image of every phase, then a byte comparison with the DUT image */
int         eu_case_check(void);
uint64_t    eu_case_mismatches(void);
uint32_t    eu_case_expect_irq(void);
uint32_t    eu_case_expect_jobs(void);
uint64_t    eu_case_expect_err_addr(void);
uint32_t    eu_case_expect_err_info(void);

#endif
