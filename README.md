# Eupen-RSP

Eupen-RSP is a radar detection block in SystemVerilog. It reads a range-FFT
cube of up to 1,024 range bins, 512 chirps and 256 virtual channels over one
AXI4 manager, writes a windowed Doppler cube, a channel-integrated power map
with Doppler CFAR decisions and a list of CFAR-confirmed detections with
optional channel snapshots and azimuth and elevation estimates, and can
test every cell against its own clutter history across frames and resolve
the Doppler fold of every detection from a second chirp configuration. It is
programmed over APB4 through a descriptor ring in memory and runs at two
complex samples per cycle, for a 425 MHz clock on ASAP7.

```
            APB4 ──► eu_job ──► irq_o
                       │ shadow config, pass control, flush
   AXI R ──► eu_rd ──┬──► eu_ct ──► eu_fft ──┬──► eu_nci ◄──────────────────────┐
                     │  (window table)▲      │      │ line stream               │ Doppler
                     │                │      │      ▼                           │ decisions
                     ├──► eu_pk ─── row stream ──► eu_cfe ──► eu_cm ──► eu_thr ─┘
                     │     ▲ │                          ▲ map words      │ candidates
                     │     │ └◄────────────────────────────────────────────┘
                     ├─────┼────────────────────────────┘ (window client, lent banks)
                     │     ▼ confirmed detections
                     └──► eu_det ◄──► eu_ang (angles, in eu_nci's lent banks)
                           ▲   │
                        eu_dar │ (fold of every record, cells read through eu_det)
                               │
   AXI AW/W/B ◄── eu_wr ◄──────┴────── Doppler cube, power map, clutter map,
                                       records and snapshots, completion
```

## Features

- One AXI4 manager (128-bit data, 40-bit address, INCR bursts of up to 16
  beats, 32 reads and 32 writes outstanding), one 32-bit APB4 subordinate and
  one level interrupt.
- Descriptor ring with validation, shadowed per-job configuration, abort,
  completion status written back into the descriptor, and error capture. An
  AXI error ends the job cleanly and the next descriptor runs.
- Doppler pass: 3-D strided fetch, single-buffered corner turn of 16 range
  bins by 512 chirps, run-time window, 32- to 512-point fixed-point FFT with
  per-stage scaling and saturation count, Doppler-cube write, square-law
  integration over the channels and a circular Doppler CFAR.
- Range pass: power-map rows through a three-row line buffer, range CFAR with
  mirrored or one-sided edges, pass combination (AND, OR, either pass alone),
  3 by 3 peak confirmation, reported-range filter, record limit with
  overflow and dropped count, and snapshot gather.
- CFAR modes: CA, GO, SO, OS, censored mean and ordered-sum (Sum-n, n of 1,
  2, 4 or 8), with P from 2 to 64, G from 0 to 8 and an exact threshold
  compare against a 16-bit mantissa and a biased 5-bit exponent.
- Angle estimation (ANG_EN, rings of 256-byte descriptors selected by
  DESC_SIZE): per-channel calibration and TDM Doppler rotation from a
  channel table in memory, scatter onto a grid of up to 16 rows by 128
  columns, azimuth FFTs of every row, elevation FFT of up to 32 points at
  the azimuth peak, and the peak bins with six log powers in 32-byte
  records. eu_ang works in tile-accumulator banks that eu_nci lends for the
  range pass, so it adds no SRAM. Rings of 128-byte descriptors run as in
  release 1.0.
- Clutter-map CFAR (CM_EN, 256-byte descriptors): a per-cell background
  estimate in a 64-bit map word (Q31.32) read from an in map and written,
  updated by a single-pole filter of weight 2^-W (W from 1 to 8), to an out
  map, with the exact test x > α_cm·μ ANDed or ORed with the release 1.0
  decision or used alone, and CM_INIT to start a map. eu_cm prefetches the
  map into eu_nci's lent banks 18 to 25 through eu_rd's window client, holds
  the updated words in lent banks 26 to 31 and writes them through eu_wr's
  power-map client, so it adds no SRAM. Jobs
  without CM_EN run as in release 1.1.
- Doppler ambiguity resolution (DAR_EN, 256-byte descriptors): a job B
  tests 2 to 16 fold hypotheses of every record's Doppler bin against the
  power map and Doppler decisions that a job A of another chirp
  configuration left in memory, three cells per hypothesis, and writes the
  chosen fold, DAR_HIT and DAR_MULTI into bits 15:10 of record word 0. With
  ANG_EN the TDM rotation uses the unfolded bin. eu_dar reads the cells
  through eu_det's gather client, record by record ahead of the record
  writes, with a shift-and-add product in place of a multiplier, and adds
  no SRAM. Descriptors without DAR_EN fetch, run and count cycles as in
  release 1.2.
- Block-floating-point Doppler cube (DC_BFP, CTRL bit 28, both descriptor
  sizes): two Doppler bins of a line share a 4-bit exponent and keep 7-bit
  mantissas in one 32-bit word, so the cube and its write traffic are
  halved. eu_fft encodes each half-line stream after the point where eu_nci
  takes its pairs, so the power map, the decisions and the records do not
  change, and eu_det decodes the gathered words of SNAP_EN and ANG_EN into
  32-bit samples. It adds no SRAM. Jobs without DC_BFP run cycle for cycle
  as in release 1.3.

The specification is doc/interface.rst, the microarchitecture
doc/architecture.rst and the review of the plan doc/design_review.rst.
Software sees the block through include/eu_regs.h. VERSION reads 1.4.
No release is declared yet. The known issues list what keeps releases 1.0,
1.1, 1.2, 1.3 and 1.4 open.

## Layout

The repository is laid out as follows.

| Folder       | Contents                                                        |
|--------------|-----------------------------------------------------------------|
| rtl/         | Package, top level, one folder per unit, common library, rtl/eu.f |
| dv/model/    | C reference model, scene generator, memory, DPI glue, test cases |
| dv/top/      | Top-level testbench (APB driver, AXI memory model) and tests    |
| dv/unit/     | Unit testbenches of the hardest units                            |
| dv/stats/    | FFT accuracy, CFAR multipliers and the detector comparison      |
| dv/formal/   | SymbiYosys proofs and the same properties as bound SVA          |
| dv/coverage/ | Cover points, exclusions and the coverage check                 |
| dv/mutants/  | Mutant table (deliberate test bugs), runner and equivalence proofs |
| syn/         | Elaboration checks, macro models, synthesis, layout and gate-level checks |
| doc/         | Specification, architecture, design review                     |

## Test command

```
make lint test elab coverage formal mutants
```

`.ci/run` installs what is missing and runs these targets, with make test
before make coverage because the tests leave the coverage data. It needs
Verilator 5 with verilator_coverage, slang, Yosys with read_slang, sby with
yosys-smtbmc, yosys-abc and bitwuzla, gcc, ccache and Python 3 with NumPy.
Verilator's C++ is compiled through ccache, so a mutant build recompiles
only the files its fault changes. The targets are listed below.

| Target | What it runs |
|---|---|
| lint | Verilator -Wall and slang on the simulation and synthesis builds |
| test | Unit, model and top-level tests, including four constrained-random rings (top_random_1 to top_random_4), four with angle estimation (top_ang_random_1 to 4) and two with clutter maps (top_cm_random_1 and 2), the clutter-map tests top_cm_* (the write-stall tests top_cm_stall*, the error and abort sweep top_cm_err_sweep and the odd-row test top_cm_comb_odd among them), the Doppler-drain test top_dc_drain, tb_cm, the ambiguity-resolution tests top_dar_* (two random rings top_dar_random_1 and 2 among them, and aborts and read errors placed across eu_dar's states in top_dar_abort_states, top_dar_abort_ahead and top_dar_err_states) and tb_dar, the block-floating-point tests top_bfp_*, top_perf_bfp_*, tb_bfp, bfp_quality and bfp_quality_angle, the tests top_reduced_ca, top_reduced_ca_d64 and top_reduced_ring on a second top-level build of EU_REDUCED with the SRAM macro models and without coverage, with assertions, the bound formal properties, the lent-bank read-before-write checker and the pass-drain checker on |
| elab | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| coverage | Line and branch coverage of rtl/ from the test run, at least 90% overall and per unit, and every test-plan cover point hit (any unhit point fails) |
| formal | 30 SymbiYosys tasks: proofs of eu_fifo, eu_rr_arb, eu_wr, eu_rd, eu_job, the loan of all 32 banks by eu_nci, the borrowers' requests where they meet on eu_nci's loan port, the bank loans of eu_ang and eu_cm, the registered bank requests of eu_nci, the bank addressing of eu_ang's engine, eu_cm's prefetch queue and map writer (word order and data, credits, bank meetings), the routing of every beat of eu_det's shared gather client, the encode of every block of four 16-bit values and the decode of every 32-bit word of the block-floating-point cube (bfp_expo, bfp_round, bfp_exact, bfp_decode), bounded checks of eu_dar's results and record accounting, and a cover of a flush in mid-record within that bound, each with its run time against its 1,200-s limit in the summary |
| mutants | 46 one-line faults (dv/mutants/mutants.tsv), three in each unit of release 1.0, four each in eu_ang, eu_cm and eu_dar, and four in the block-floating-point cube (one in the word functions, two in the Doppler-cube writer's packing and one in eu_det's gather), each killed by its test or proved equivalent, at most two waived |

## Measured results

The figures below were measured by the make target named in each row, on
fixed seeds. Where a row names random stalls, the testbench memory holds
every ready and every valid that it drives low with probability 0.1 in each
cycle, on every channel.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| FFT input rate, 256 x 128 x 16 job, read latency 120 to 200, random stalls, aligned start | at least 90% | 99.6% | `make top_perf_aligned` |
| Same job, range start 237 | at least 90% | 99.6% | `make top_perf_unaligned` |
| Same job with DC_BFP, aligned start | at least 90% | 99.9% | `make top_perf_bfp_aligned` |
| Same job with DC_BFP, range start 237 | at least 90% | 99.9% | `make top_perf_bfp_unaligned` |
| Doppler-cube bytes written by the same job with DC_BFP, against the job without it in the same ring, counted at the W channel by strobe | exactly half | 1,048,576 against 2,097,152 bytes (65,536 against 131,072 beats), at both range starts | `make top_perf_bfp_aligned` |
| Frame of 1,024 x 256 x 192: one instance's 256 x 256 x 192 job, both passes, OS range CFAR, read latency 120 to 200, random stalls | about 16 ms | 15.01 ms (6,379,626 cycles), 0 mismatching bytes, at commit f81f6ff | `make top_frame` |
| Window-table load, D = 512, fixed read latency of 200 cycles | at most 600 cycles | 265 cycles | `make top_win_load` |
| False alarms in 1,000,448 exponential cells, Sum-2, P = 16, kn = 16, RTL range pass | 60 to 140 | 116 | `make top_false_alarm` |
| FFT error power below a full-scale tone's bin, D = 512 | at least 80 dB | 91.2 dB | `make stats_fft` |
| OS multiplier, Monte Carlo against closed form, N = 32, k = 24 | within 10% | 1.1% (8.672 against 8.580) | `make stats_alpha` |
| Doppler CFAR stall per tile row, D = 512, W = 8 | reported | 7,608 cycles | `make top_perf_d512` |
| Snapshot gather per detection, 192 channels | reported | 1,171 cycles (2.75 µs) | `make top_snapshots` |
| Range pass per detection with ANG_EN and SNAP_EN against SNAP_EN alone, C = 192, 4 x 64 grid, E = 16, read latency 120 to 200, random stalls | at most 10% more | +4.2% (1,275 against 1,224 cycles) | `make top_ang_perf` |
| Same at a fixed read latency of 120, no stalls | reported | +34.3% (1,098 against 818 cycles) | `make top_ang_perf_fixed` |
| Same with a 4 x 128 grid, read latency 120 to 200 | reported | +85.3% (2,270 against 1,225 cycles) | `make top_ang_perf_wide` |
| Angle FFT error power below a full-scale tone's bin, A = 128, against NumPy | at least 80 dB, as for the Doppler FFT | 90.9 dB | `make stats_ang` |
| Range pass with DAR_EN at H = 16 against the same job without, 294 x 256 cells, OS range CFAR, P = 16, G = 2, 64 targets at random cells, no snapshots, read latency 120 to 200, random stalls | at most 10% more | +0.8% (86,165 against 85,457 cycles), all 64 targets at their true fold | `make top_dar_perf` |
| Same job with SNAP_EN at C = 192 | reported | +14.9% (110,714 against 96,384 cycles) | `make perf_dar` |
| Detected targets given their true fold by the model, D_A = D_B = 128, H = 8, ρ = 18,432 (hypotheses 16 bins apart), velocities uniform over the folds, 20 dB above the noise in both configurations | at least 90% | 100.0% (1,024 of 1,024) | `make stats_dar` |
| Range pass with CM_EN against the same job without, 294 x 256 cells, OS range CFAR, P = 16, G = 2, no snapshots, CM_COMB = 0 (the clutter-map decision adds no candidate), read latency 120 to 200, random stalls | at most 10% more | +0.4% (85,728 against 85,406 cycles) | `make top_cm_perf` |
| False alarms in 1,000,448 exponential cells through the range pass, clutter-map test alone, W = 3, α_cm from the model's Monte Carlo, from a steady-state map, frame by frame on alternating maps, read latency 30 to 120, stall probability 0.2 | 60 to 140 | 85, in 150 s | `make top_cm_false_alarm` |
| Clutter-map multiplier α_cm at W = 3, Monte Carlo (10^6 trials) against the closed form of the single-pole clutter map | within 10% | +0.81% (12.356 against 12.257) | `make stats_cm_alpha` |
| Error power of decoded Doppler-cube values below their signal power with DC_BFP, complex Gaussian lines at each σ of 2, 5, 10, 20, 50, 100, 200, 500, 1,000, 2,000, 5,000 and 10,000 LSB, 131,072 samples per level | at least 35 dB at every level | 38.7 dB at the worst level (σ = 50), 39.1 to 39.6 dB from σ = 100 up, 52.1 dB at σ = 20, exact up to σ = 10 | `make bfp_quality` |
| Snapshot error power with DC_BFP below each record's own snapshot power, 1,167 records of 48 generated scenes (exponential background, clutter edge, interferer cluster, 24 targets from 10 to 60 dB SNR, PEAK_EN = 1) | at least 30 dB for every record | 35.9 dB at the worst record, 41.3 dB mean over the 1,155 records not decoded exactly | `make bfp_quality` |
| u* and v* with DC_BFP equal to those from the uncompressed cube, C = 192, 12 transmitters, 4 x 64 grid, E = 16, 1,024 records at each of 10, 20, 30, 40, 50 and 60 dB SNR | at least 99% at every level | 95.0%, 96.9%, 98.8%, 98.9%, 99.8% and 99.7%, missed from 10 to 40 dB (see the known issues). The six Lq words differ by at most 907, 849, 811, 810, 440 and 888 LSB and by 8.7, 4.6, 2.4, 2.5, 1.4 and 2.1 LSB on average | `make bfp_quality_angle` |
| eu_ang standard-cell area | at most 3,000 µm² | 2,944.5 µm² (1,776 flops) | `make synth` |
| eu_cm standard-cell area | at most 1,300 µm² | 1,280.3 µm² | `make synth` |
| eu_dar standard-cell area | at most 700 µm² | 417.1 µm² | `make synth` |
| Growth of the block for ambiguity resolution (eu_dar and its additions to eu_det, eu_ang, eu_job and the glue), against the make synth of f81f6ff | at most 900 µm² | 702.8 µm² (38,598.8 against 37,896.0) | `make synth` |
| Growth of the block for clutter-map CFAR (eu_cm and its additions to eu_rd, eu_job, eu_thr, eu_nci and the glue) | at most 1,800 µm² | 1,609.2 µm² (commit 26de5c5) | `make synth` |
| Growth of the block for the block-floating-point Doppler cube (encoder and writer in eu_fft, decoder in eu_det, the CTRL bit), against the make synth of the RTL before it (commit 414a05c) | at most 250 µm² | 295.7 µm² (38,770.0 against 38,474.3), missed (see the known issues) | `make synth` |
| SRAM macros per instance | at most 704 kbit | 673.2 kbit, no macro added for angles, clutter maps, ambiguity resolution or the block-floating-point cube | `make synth` |
| Standard-cell area per instance | at most 40,000 µm² | 38,691.5 µm² | `make synth` |
| Setup slack at 425 MHz, slow corner, before placement | at least 235 ps (10% of the period, kept for layout) | +350.0 ps | `make synth` |
| make synth netlist leaving reset from X in Icarus | every control output known | 8 of 8 known (netlist of the current RTL, and before it those of 68edd5d, 81eb8ab and f81f6ff) | `make gate_x` |
| top_ca_small on the make synth netlist, Verilator | passes | passed on the netlist of the current RTL and on that of 68edd5d (ambiguity resolution before eu_ang's smaller rotation product) | `make gate_sim` |
| Line and branch coverage of rtl/ | at least 90% each | 4,449 of 4,461 lines, 98.8% of branches | `make coverage` |
| Test-plan cover points | every point hit | 422 of 422, the 35 of the block-floating-point cube among them, one of them excluded with its reason | `make coverage` |
| Monte Carlo multipliers (10^6 trials each) and the Sum-CFAR paper's N = 32 comparison, from the model's estimator | reported | Sum-2 scale M = 49,304, E = 11, and the best detector per CFAR order at 15 dB as in the paper | `make model_report` |
| `.ci/run` on two cores (taskset -c 0,1, every other process moved to the other six), clean clone, empty HOME | at most 80 min (CI limit) | 68 min 24 s, passed, at commit 371fe7c, before ambiguity resolution | `.ci/run` |
| `.ci/run` with all eight cores' jobs, clean clone, empty HOME, idle machine | about 30 min, the requirements' aim for CI | 32 min 8 s, passed, at commit 666f73e, above the aim (22 min 56 s at bc03af9, before the closure tests of the block-floating-point cube and mutant M49) | `.ci/run` |
| `.ci/run` on two cores (taskset), clean clone, empty HOME | at most 80 min, the CI limit | 65 min 18 s, passed, at commit ba6e065, with 2 min 52 s of it paused (see the known issues) | `.ci/run` |

Coverage by unit, from the whole test suite (`make coverage` in the eight-job
`.ci/run` of commit 5206904), is listed below. Six exclusions, each with its
reason, are in dv/coverage/exclusions.tsv.

| Unit | Lines | Branches |
|---|---|---|
| eu_job | 100.0% | 99.5% |
| eu_rd | 100.0% | 92.5% |
| eu_wr | 100.0% | 100.0% |
| eu_ct | 99.7% | 99.4% |
| eu_fft | 100.0% | 99.0% |
| eu_nci | 100.0% | 99.8% |
| eu_cfe | 100.0% | 100.0% |
| eu_cm | 100.0% | 100.0% |
| eu_thr | 100.0% | 100.0% |
| eu_pk | 100.0% | 100.0% |
| eu_det | 100.0% | 98.5% |
| eu_ang | 98.4% | 97.8% |
| eu_dar | 100.0% | 100.0% |
| common | 100.0% | 99.1% |

The block-floating-point cube has 35 cover points of its own in
dv/coverage/eu_bfp_cov.sv, bound at eu_top. The shared encoder of the
Doppler-cube writer forms the lower stream's word with its odd bin and the
upper stream's word one cycle later, and each stream has a point for every
exponent from 0 to 9, for a clipped mantissa (a value that rounds past 63
at its exponent) and for the first and last block of its half-line. The
gather has points for the decode of an even and an odd bin with SNAP_EN
alone and with ANG_EN, and for a DAR beat and a snapshot beat in
consecutive cycles at eu_det's shared gather client with DC_BFP, in both
orders. The last three points take an abort, any data error response and an
error response to a Doppler-cube burst while the writer holds compressed
beats in its buffer or at its output or has a command open. The clip point
also carries an assertion that every clipped value is written as 63.

These points were measured on the 21 block-floating-point tests and the four
top_random rings, run on the default COVERAGE=1 build and merged by
dv/coverage/cov_report.py. Every point was hit, by the tests below. The rings
top_ang_random, top_cm_random and top_dar_random never set DC_BFP and hit
none of them. The subset alone gives eu_rd 88.8% of its branches, below the
limit, because it leaves out most of the suite, so the per-unit table above
comes from the whole suite. `make coverage` over the whole suite, in the
two-core `.ci/run` of commit ba6e065, found every one of them hit.

| Cover points | Tests that hit them |
|---|---|
| Exponents 0 to 2, both streams, and the first and last blocks | every test that writes a compressed cube (top_bfp_* apart from top_bfp_dar_beats, top_perf_bfp_*, top_random_1 to 4) |
| Exponents 3 to 7, both streams | at least 17 of the same tests each |
| Exponent 8, lower and upper stream | top_bfp_d32, top_bfp_d64, top_bfp_fft_sat, top_random_1 and 3, and top_random_2 and 4 in the lower stream |
| Exponent 9, lower and upper stream | top_bfp_d32 (the full-scale job without stage halving), top_bfp_fft_sat, top_random_1 and 3, and top_random_4 in the lower stream |
| Clipped mantissa, lower and upper stream | every test that writes a compressed cube |
| Decode of an even and of an odd bin, SNAP_EN alone | top_bfp_d32 to top_bfp_d512, top_bfp_snap, top_bfp_dar, top_bfp_dar_beats, top_bfp_cm, top_bfp_chain, top_bfp_mismatch_err, top_bfp_slices, top_bfp_abort_sweep, top_bfp_err_sweep, top_bfp_reset, top_random_1 to 4 |
| Decode of an even and of an odd bin, ANG_EN | top_bfp_ang, top_bfp_snap_ang, top_bfp_dar, top_bfp_cm, top_bfp_chain, top_bfp_mismatch |
| DAR beat then snapshot beat, snapshot beat then DAR beat | top_bfp_dar_beats (21 and 6 times) |
| Abort while the writer holds compressed writes | top_bfp_abort_sweep (once) |
| Data error response while the writer holds compressed writes | top_bfp_err_sweep (3 times), top_random_3 (once) |
| Error response to a compressed Doppler-cube burst while the writer holds more | top_bfp_err_sweep (3 times) |

eu_rd packs the elements of one gather command into 128-bit beats, so a
snapshot beat of C channels needs min(C, 4) reads and can follow a DAR beat
in the next cycle only at C = 1. top_bfp_dar_beats therefore runs a DAR job
of one channel with DC_BFP and SNAP_EN, with 16 of its 32 records at
Doppler bin 0, whose first DAR command is the single cell at bin D_A - 1 of
the wrapped window. The abort point is hit once, by one placement of the
sweep.

Every row comes from the current RTL unless it names a commit. The rows of
the test command's targets come from the eight-core `.ci/run` at commit
478da31, and the block-floating-point rows from runs of the current RTL. top_ang_perf_fixed, top_ang_perf_wide and top_frame were
run at f81f6ff, before ambiguity resolution. Without DAR_EN the current RTL
gives the same cycle counts in every test compared (top_perf_d512,
top_ang_perf, top_cm_perf, top_snapshots and others), but those three were
not run again. The make synth rows come from the current RTL. With DC_BFP clear, tb_fft and 21
top-level tests (top_ca_small, top_go_so, top_fft_d32, top_fft_d512,
top_partial_packed, top_unaligned_start, top_pass_select, top_snapshots,
top_slices, top_err_records, top_abort_mid, top_reset_mid, top_overflow,
top_snap_hold, top_abort_sweep, top_perf_aligned, top_perf_unaligned,
top_cm_errors, top_dar_err_sweep, top_ang_formats and top_dar_features)
gave the same logs, cycle counts included, on the RTL with and
without the block-floating-point cube. The rest of the suite was not
compared. The Doppler CFAR stall per tile row was 7,603 cycles before clutter-map CFAR and
7,631 with it, before eu_fft's outputs were registered.

`make model_report` prints the multipliers of every CFAR mode found by Monte
Carlo at Pfa = 10^-4 with 100/Pfa trials, the scale of the false-alarm test
and the Sum-CFAR paper's N = 32 comparison. It is not one of the tests. It
takes about 60 to 80 s of CPU time and fails when its Sum-2 scale differs from
the one top_false_alarm uses (EU_FALSE_ALARM_M and EU_FALSE_ALARM_E in
dv/model/eu_mc.h). Where it differs from the paper is described in the microarchitecture,
section 8.

`make synth` runs Yosys and OpenSTA with the slow-corner RVT Liberty files
and the SRAM macros of the ASAP7 platform in the OpenROAD flow ($FLOW_HOME),
and is not part of the test command. It reads the cells to avoid from
syn/dont_use.txt, which the layout flow reads too. It fails while the
standard-cell area, the area of eu_cm or SRAM is above its limit or any path
has less than 235 ps of setup slack. Hold is not checked before the clock
tree is built. On the current RTL it passed in about 14 minutes beside
layout runs. The units are listed below
(eu_top's glue adds 88.0 µm²).

| Unit | Area (µm²) | Flops | Worst setup slack (ps) |
|---|---|---|---|
| eu_cfe | 10,221.9 | 8,667 | 350.0 |
| eu_fft | 9,075.7 | 4,969 | 990.4 |
| eu_nci | 3,198.2 | 1,945 | 794.6 |
| eu_ang | 2,944.5 | 1,776 | 955.1 |
| eu_ct | 2,388.8 | 2,341 | 1,188.3 |
| eu_rd | 2,108.4 | 2,898 | 1,123.1 |
| eu_det | 1,791.4 | 2,359 | 1,243.0 |
| eu_wr | 1,502.0 | 2,129 | 1,051.8 |
| eu_pk | 1,361.2 | 1,207 | 1,281.4 |
| eu_thr | 1,307.0 | 1,248 | 1,203.9 |
| eu_cm | 1,276.0 | 1,132 | 698.3 |
| eu_job | 1,012.0 | 1,458 | 922.7 |
| eu_dar | 416.4 | 340 | 1,212.9 |
| Total | 38,691.5 | 32,470 | 350.0 |

Ambiguity resolution adds 702.8 µm² to the make synth of f81f6ff: eu_dar
(417.1 µm²), 109.9 µm² to eu_det, 95.0 µm² to eu_job and 74.9 µm² to eu_ang,
whose TDM rotation product widened from 23 to 27 bits for the unfolded bin.
The other units moved by up to 30 µm² with their RTL unchanged.

eu_ang then went over its budget of 3,000 µm² (3,021.7 µm² in the table).
At commit 414a05c the input path holds the unfolded bin scaled to the
largest FFT size and builds only the low 21 bits of the rotation product,
which removes the bin adder and the variable rounding shift. make synth of
that commit (7.5 minutes) gives eu_ang 2,944.5 µm² with 1,776 flops and
1,013.6 ps of worst setup slack, and the block 38,474.3 µm² with 357.5 ps,
against 3,021.7 µm² and 38,598.8 µm² at commit 81eb8ab. `make synth
SYNTH_TOP=eu_ang` gives 2,990.5 µm² (1,782 flops) before the change and
2,943.6 µm² (1,776 flops) after it. tb_ang, top_cm_ang and every top_ang
and top_dar test gave the same simulation output before and after the
change. A proof of equivalence was tried and did not close, as described
in the known issues.

In the make synth of commit 26de5c5, against the one before clutter-map CFAR
(35,687.3 µm²), the feature adds eu_cm (1,285.5 µm²), 125.8 µm² to eu_rd, 92.1 µm² to eu_job, 32.1 µm² to
eu_thr, 30.2 µm² to eu_nci for the loan of banks 26 to 31 and 43.5 µm² of
glue, 1,609.2 µm² in all. eu_cm came down from 1,877.0 µm² because the map
writer keeps its words in lent banks 26 to 31 with two 128-bit output
registers in place of eight beats of flops, and because the prefetch queue
lands its words straight in the update pipeline and the decision is made
against one threshold. eu_fft grew by 118.7 µm² for its registered outputs.
Since then eu_job came down by 3.2 µm², with both pass drains waiting on
every unit being idle, and eu_fft and eu_nci moved by +24.9 and -2.4 µm² with
their RTL unchanged. Synthesis results vary by tens of µm² between runs of
unchanged RTL.

`make pnr` lays out each unit alone with the stock OpenROAD flow on ASAP7,
from syn/pnr/config.mk and syn/pnr/eu_unit.sdc (425 MHz, separate minimum
and maximum delays on every port, no exceptions), at the WC and BC corners.
eu_top as a whole is not laid out, because its 310,743 cells are about
four times the 75,788 of eu_nci, whose layout peaked at 19.1 GB of the
machine's 23 GB. eu_job, eu_thr, eu_pk, eu_det, eu_ct,
eu_nci, eu_rd, eu_wr, eu_ang, eu_cm and eu_dar are laid out at full size, and eu_cfe and
eu_fft whole in the EU_REDUCED build (RefMax 8, 64 points). That build
serves the layouts and the top_reduced tests, which check it against the
model. It accepts FFT_LOG2 of 5 and 6 and P up to 8, and validation rejects
larger values by rules 2, 7 and 10 (specification, section 6). eu_fft is also
laid out at full size (512 points) by its parts (`make pnr-eu_fft_parts`),
each with the parameters it has in eu_fft: the window, the nine butterfly
stages with their twiddle tables (eu_fft_stage0 to 8), the eight delay
commutators (eu_fft_delay1 to 128) and the Doppler-cube writer.
`make pnr-eu_cfe32` lays out eu_cfe whole at RefMax 32 (EU_REFMAX32), which
times the sorted-list update as it is built, from its launching register
through the list into eu_cfe_rank, with the fan-out of N = 64 entries.
eu_cfe at full size (RefMax 64) is not laid out, because the RefMax 32 run
already peaked at 21.5 GB of the machine's 23 GB in detailed routing. `make pnr`
runs both full-size layouts after the units and fails when either of them or
any part of eu_fft fails. `PNR_UNITS` names a subset. `PNR_RESUME=1` continues
a stopped run from its last saved step.
syn/pnr/pnr_report.py fails on an unrouted net, a router DRC violation,
negative setup or hold slack at either corner, a flow that exited with an
error, or a missing or unparsed report.

Paths between units are bounded by port budgets in the unit SDC, because
eu_top is never laid out. Every data port of every unit and part is listed
in one class, by module, and a port left out or a listed name that is not a
port stops the SDC with an error. The classes are listed below, in percent
of the period.

| Class | Maximum delay | Minimum delay | Ports |
|---|---|---|---|
| out_reg | 75 (due by 25) | 0 | Outputs from a register through little logic |
| out_late | 55 (due by 45) | 0 | Outputs behind logic or with a path from an in_reg input |
| out_feed | 35 (due by 65) | 0 | Outputs with a path from an in_late input |
| out_next | 5 | 0 | Outputs of a part of eu_fft that are the next state of one of eu_fft's registers |
| in_reg | 30 | 0 | Inputs driven straight by out_reg outputs |
| in_late | 50 | 0 | Inputs driven by out_late outputs, through eu_top's glue or from eu_top's ports |
| in_feed | 72.5 | 0 | Inputs driven by out_feed outputs |

A connection holds when the sender's output is due (the period less the
20 ps of clock uncertainty and its output delay), plus 5% of the period for
eu_top's unrouted wires and the make synth delay of any glue between them,
no later than the receiver's input delay. in_feed leaves 2.5% for the glue on
the readies of the window client. Outputs need not hold past the clock edge
and inputs assume no later minimum, so the hold padding of a connection is
the receiver's. The reset keeps 30% and 5%, because eu_top.sdc leaves it
untimed.

Until a unit's clock tree exists, the port delays count from the clock
port. From the clock tree on, syn/pnr/repair.tcl moves every port delay onto
the clock pin of the unit's median register (io_latency.tcl) before each
timing repair, so that inputs launch, and outputs are captured, at the
unit's own insertion delay at each corner. In eu_top the registers on both
sides of a connection get the clock at the block's insertion delay, and the
budgets assume that the assembled block delivers it to every unit within the
20 ps of uncertainty. The skew between a unit's registers and its median
register counts against the unit's own paths. repair.tcl also raises the
resizer's buffer budget for hold repair from 20 to 60 percent, set per unit
by PNR_HOLD_BUFFERS_<unit> in syn/pnr.mk.

`make port_budget` (OpenSTA, outside the test command) reads the unit SDC on
the ports of every layout leaf of PNR_LEAVES and fails on an error or on a
port without a maximum and a minimum delay. It times each unit of the
hierarchical make synth netlist alone with the unit SDC and fails on an
output later than its budget or an input whose path to a register does not
fit after its budget. It then walks every net between two units, or between
a unit and eu_top's glue or ports (against eu_top.sdc), and fails on a
connection that does not hold. Glue paths that constants disable are listed
and not checked. The boundaries between eu_fft's parts are not checked,
because make synth does not keep them. Part inputs driven by eu_fft's own
logic take the register classes, since that logic is laid out only in the
reduced build.

The layouts with these budgets are listed below. Each ran on two threads
(eu_nci on four) beside other layouts, helpers' builds and `.ci/run` on one
8-core machine. The RTL and constraints of every unit in the table are those
of the current commit, apart from a comment in eu_ct. The eu_rd and eu_wr runs
started from a tree that differed from commit 5206904 only in the hold-repair
budget of three eu_fft parts.

| Unit or part | Size | Cells | Area (µm²) | WC setup / hold (ps) | BC setup / hold (ps) | Run time | Commit | Result |
|---|---|---|---|---|---|---|---|---|
| eu_job | full | 11,327 | 1,284.8 | +101.0 / +64.8 | +251.5 / +18.4 | 17 min | 9b07d2f | pass |
| eu_ct | full | 30,313 | 3,079.8 | +43.1 / +47.9 | +235.9 / +12.5 | 189 min | 9b07d2f | pass |
| eu_nci | full | 51,643 | 4,512.7 | +20.5 / +44.2 | +186.3 / +9.3 | 91 min | 9b07d2f | pass |
| eu_rd | full | 21,350 | 2,526.7 | +11.3 / +62.8 | +347.4 / +16.1 | 60 min | 5206904 | pass |
| eu_wr | full | 16,436 | 1,874.2 | +112.5 / +73.3 | +233.3 / +7.9 | 51 min | 5206904 | pass |
| eu_cfe | RefMax 8 | 33,417 | 4,230.8 | +72.6 / +63.8 | +273.3 / +15.6 | 116 min | 5206904 | pass |
| eu_cfe | RefMax 32 | 78,314 | 9,731.7 | +29.6 / +62.5 | +209.2 / +16.0 | 88 min | 4c42853 | pass |
| eu_thr | full | 11,897 | 1,420.1 | +62.5 / +63.1 | +372.5 / +16.5 | 21 min | 33c2ba1 | pass |
| eu_pk | full | 16,197 | 1,729.7 | +89.1 / +64.4 | +247.9 / +15.8 | 41 min | 9b07d2f | pass |
| eu_det | full | 18,779 | 2,175.2 | +16.7 / +59.5 | +192.9 / +14.6 | 62 min | 33c2ba1 | pass |
| eu_ang | full | 28,833 | 3,321.4 | +23.1 / +50.1 | +185.4 / +13.8 | 57 min | 9b07d2f | pass |
| eu_cm | full | 14,347 | 1,543.7 | +40.7 / +64.4 | +197.1 / +14.8 | 46 min | 5206904 | pass |
| eu_dar | full | 4,933 | 530.1 | +141.4 / +58.8 | +269.2 / +17.7 | 9 min | 9b07d2f | pass |
| eu_fft | 64 points | 68,610 | 8,206.2 | +90.8 / +63.3 | +214.9 / +16.7 | 83 min | 4c42853 | pass |
| eu_fft_window | 512 points | 9,657 | 1,013.8 | +43.2 / +62.5 | +199.0 / +15.2 | 19 min | 9b07d2f | pass |
| eu_fft_stage0 | 512 points | 1,432 | 149.4 | +371.5 / +75.0 | +495.8 / +21.2 | 7 min | 9b07d2f | pass |
| eu_fft_stage1 | 512 points | 1,776 | 186.0 | +177.1 / +69.8 | +495.0 / +20.4 | 9 min | 9b07d2f | pass |
| eu_fft_stage2 | 512 points | 7,837 | 891.2 | +227.5 / +57.9 | +500.6 / +13.6 | 15 min | 9b07d2f | pass |
| eu_fft_stage3 | 512 points | 9,208 | 1,055.8 | +228.4 / +58.1 | +495.8 / +15.1 | 15 min | 9b07d2f | pass |
| eu_fft_stage4 | 512 points | 9,144 | 1,045.5 | +250.0 / +59.2 | +495.7 / +15.7 | 13 min | 9b07d2f | pass |
| eu_fft_stage5 | 512 points | 9,329 | 1,062.1 | +232.9 / +62.7 | +495.7 / +15.4 | 13 min | 9b07d2f | pass |
| eu_fft_stage6 | 512 points | 9,390 | 1,072.0 | +223.9 / +55.4 | +495.6 / +12.7 | 13 min | 9b07d2f | pass |
| eu_fft_stage7 | 512 points | 9,984 | 1,130.5 | +226.9 / +57.2 | +495.2 / +15.7 | 14 min | 9b07d2f | pass |
| eu_fft_stage8 | 512 points | 10,448 | 1,172.4 | +235.8 / +57.3 | +497.8 / +14.7 | 17 min | 9b07d2f | pass |
| eu_fft_delay1 | 512 points | 712 | 66.4 | +76.9 / +80.3 | +222.3 / +24.8 | 3 min | 9b07d2f | pass |
| eu_fft_delay2 | 512 points | 958 | 104.1 | +81.2 / +68.2 | +222.5 / +19.2 | 4 min | 9b07d2f | pass |
| eu_fft_delay4 | 512 points | 1,531 | 179.7 | +88.3 / +66.8 | +226.6 / +19.4 | 4 min | 9b07d2f | pass |
| eu_fft_delay8 | 512 points | 1,040 | 68.9 | +1.5 / +91.5 | +168.3 / +17.8 | 6 min | 5206904 | pass |
| eu_fft_delay16 | 512 points | 1,064 | 71.2 | +29.2 / +76.1 | +188.5 / +18.0 | 5 min | 5206904 | pass |
| eu_fft_delay32 | 512 points | 1,023 | 68.0 | -14.5 / +95.7 | +158.7 / +15.8 | 9 min | 5206904 | fail, first attempt |
| eu_fft_delay32 | 512 points | 1,023 | 68.1 | +22.6 / +95.7 | +172.4 / +15.9 | 9 min | 4c42853 | pass |
| eu_fft_delay64 | 512 points | 1,111 | 67.4 | +29.3 / +79.3 | +183.2 / +17.6 | 4 min | 9b07d2f | pass |
| eu_fft_delay128 | 512 points | 1,136 | 69.2 | +53.4 / +78.5 | +206.0 / +17.0 | 3 min | 9b07d2f | pass |
| eu_fft_dcw | 512 points | 8,339 | 943.0 | +130.5 / +59.2 | +320.7 / +0.4 | 22 min | 9b07d2f | pass |

Moving the port delays onto the clock tree removed most of the hold
padding that the earlier constraints needed, which launched inputs from
the ideal clock: eu_nci has 51,643 cells against 75,788, eu_ct 30,313
against 30,752. eu_nci's run was stopped by the out-of-memory kill in
detailed routing, beside the eu_ct and eu_ang runs and helpers' builds, and
was continued from its saved global route (PNR_RESUME=1). Its row gives the
15 minutes to global routing, the 29 minutes of the stopped detailed routing
and the 47 minutes from the saved global route to the final report, which
peaked at 16.6 GB. eu_ct was stopped by
hand for about 90 of its 189 minutes, and eu_det for about 20 of its 62,
while eu_nci routed. In eu_fft_delay8, delay16 and delay32 the input pairs
go straight to the data pins of a small register file, and their hold repair
stopped at the buffer budget of 60 percent in a first run, so these parts
get the whole cell count (PNR_HOLD_BUFFERS_<part> in syn/pnr.mk). eu_fft
whole (reduced build, density 0.50) ran on four threads beside eu_cfe's
reduced layout, which was stopped by hand for 34 of its 116 minutes while
eu_fft routed, and peaked at 17.9 GB. eu_cfe at RefMax 32 ran alone on six threads and peaked at 21.8 GB. The first
run of eu_fft_delay32 then missed WC setup by 14.5 ps on the path from
swap_i through its 64 output multiplexers to out1_o, which had +3.2 ps after
global routing, so its timing repair keeps 40 ps of setup margin
(PNR_SETUP_MARGIN_eu_fft_delay32).

The earlier runs below were made with the constraints before these budgets,
which gave every port 30% of the period on both sides from the ideal clock.
They are kept as the record of those runs and no longer sign off the block.

The earlier layout runs are listed below. Run times were taken with up to eight
layouts and the test suite sharing one 8-core machine. Runs that were
stopped and continued from a saved step are named below the table, and
their run times are the sums of the pieces.

| Unit or part | Size | Cells | Area (µm²) | WC setup / hold (ps) | BC setup / hold (ps) | Run time | Commit | Result |
|---|---|---|---|---|---|---|---|---|
| eu_job | full | 10,987 | 1,260.0 | +757.6 / +32.9 | +844.2 / +18.7 | 21 min | a63cc7e | pass |
| eu_rd | full | 21,197 | 2,484.9 | +451.7 / +48.4 | +718.1 / +19.7 | 107 min | b6e840b | pass |
| eu_wr | full | 16,931 | 1,908.8 | +575.5 / +40.1 | +757.9 / +11.6 | 203 min | 51edbfe | pass |
| eu_ct | full | 30,752 | 3,150.7 | +40.1 / +67.1 | +521.7 / +19.0 | 264 min | 51edbfe | pass |
| eu_nci | full | 75,788 | 6,264.9 | +27.9 / +65.6 | +529.5 / +16.9 | 260 min | b6e840b | pass |
| eu_cfe | RefMax 8 | 33,989 | 4,269.6 | +298.7 / +64.4 | +823.3 / +17.3 | 84 min | a3fb3f6 | pass |
| eu_cfe | RefMax 32 | 79,365 | 9,801.5 | +44.1 / +64.4 | +586.7 / +15.9 | 99 min | f062017 | pass |
| eu_cfe_list | RefMax 32 | 32,651 after placement | | -651.8 after clock-tree repair | | stopped | b6e840b | history, see below |
| eu_thr | full | 11,507 | 1,390.9 | +688.2 / +41.8 | +837.7 / +15.2 | 101 min | b6e840b | pass |
| eu_pk | full | 17,680 | 1,839.6 | +703.2 / +49.7 | +819.6 / +5.3 | 189 min | 51edbfe | pass |
| eu_det | full | 18,588 | 2,144.4 | +119.7 / +41.3 | +532.8 / +18.8 | 34 min | a63cc7e | pass |
| eu_ang | full | 29,481 | 3,367.7 | +345.5 / +60.8 | +698.9 / +17.0 | 26 min | 414a05c | pass |
| eu_cm | full | 14,353 | 1,541.2 | +200.2 / +38.6 | +634.5 / +17.3 | 141 min | 7ac0465 | pass |
| eu_dar | full | 4,830 | 521.1 | +565.1 / +27.7 | +866.4 / +18.5 | 29 min | 24e283d | pass |
| eu_fft | 64 points | 63,171 after placement | | -143.5 after global routing | | stopped | 486b938 | fail, first attempt |
| eu_fft | 64 points | 63,637 after flow synthesis | 9,510 | -85.2 / +63.5 | +630.8 / +8.5 | not recorded | f062017 | fail, second attempt |
| eu_fft | 64 points | 71,855 after placement | | +7.1 after global routing | | 43 min, stopped | ad07655 | fail, global routing |
| eu_fft | 64 points | 74,674 | 8,644.5 | +11.9 / +64.8 | +629.5 / +16.7 | 57 min | de5fef3 | pass |
| eu_fft_window | 512 points | 9,408 | 998.1 | +444.4 / +41.3 | +782.7 / +18.0 | 100 min | 82adbdc | pass |
| eu_fft_stage0 | 512 points | 1,618 | 166.2 | +859.0 / +53.6 | +1,283.3 / +24.2 | 20 min | a3fb3f6 | pass |
| eu_fft_stage1 | 512 points | 1,697 | 178.4 | +744.2 / +70.7 | +1,215.2 / +24.3 | 8 min | 82adbdc | pass |
| eu_fft_stage2 | 512 points | 7,710 | 877.5 | +625.7 / +40.7 | +1,186.5 / +17.8 | 25 min | a3fb3f6 | pass |
| eu_fft_stage3 | 512 points | 9,159 | 1,048.2 | +522.9 / +36.3 | +1,162.1 / +18.4 | 29 min | a3fb3f6 | pass |
| eu_fft_stage4 | 512 points | 9,202 | 1,052.2 | +545.8 / +36.4 | +1,154.9 / +19.1 | 32 min | a3fb3f6 | pass |
| eu_fft_stage5 | 512 points | 9,160 | 1,049.1 | +602.9 / +34.9 | +1,175.0 / +19.9 | 27 min | a3fb3f6 | pass |
| eu_fft_stage6 | 512 points | 9,428 | 1,079.5 | +598.1 / +34.6 | +1,171.3 / +21.1 | 51 min | a3fb3f6 | pass |
| eu_fft_stage7 | 512 points | 9,808 | 1,119.0 | +512.8 / +31.3 | +1,132.9 / +18.9 | 69 min | a3fb3f6 | pass |
| eu_fft_stage8 | 512 points | 10,267 | 1,161.5 | +589.7 / +33.2 | +1,160.4 / +22.7 | 101 min | 82adbdc | pass |
| eu_fft_delay1 | 512 points | 578 | 58.0 | +595.3 / +40.4 | +780.1 / +25.4 | 14 min | a3fb3f6 | pass |
| eu_fft_delay2 | 512 points | 848 | 97.6 | +599.0 / +37.0 | +782.6 / +20.3 | 7 min | a3fb3f6 | pass |
| eu_fft_delay4 | 512 points | 1,499 | 177.4 | +572.8 / +28.5 | +778.7 / +20.4 | 8 min | a3fb3f6 | pass |
| eu_fft_delay8 | 512 points | 673 | 42.1 | +585.8 / +19.1 | +772.2 / +17.1 | 5 min | 82adbdc | pass |
| eu_fft_delay16 | 512 points | 676 | 42.8 | +591.6 / +19.0 | +773.9 / +16.9 | 7 min | a3fb3f6 | pass |
| eu_fft_delay32 | 512 points | 678 | 42.7 | +534.9 / +26.7 | +745.7 / +15.9 | 6 min | a3fb3f6 | pass |
| eu_fft_delay64 | 512 points | 796 | 44.3 | +517.2 / +18.8 | +740.2 / +16.7 | 5 min | a3fb3f6 | pass |
| eu_fft_delay128 | 512 points | 805 | 45.0 | +524.7 / +35.1 | +738.4 / +18.3 | 6 min | a3fb3f6 | pass |
| eu_fft_dcw | 512 points | 8,286 | 939.6 | +102.2 / +24.1 | +545.6 / +4.4 | 21 min | ad07655 | pass |

eu_ct takes its number of regions, 512 >> L, and the shift of its
bit-reversed pair index, 9 - L, from the corner-turn buffer's fixed
geometry of 16 bins by 512 chirps in every build. In the default build these
equal the values it used before, and `make synth SYNTH_TOP=eu_ct` of commit
931248c and of commit 4402d6c, which made that change, give byte-identical
netlists (130,946 lines, compared with cmp). The eu_ct run with the port
budgets above is of the changed RTL.

The runs at commits 82adbdc, a3fb3f6, 27af0d9, de9deec, be3bf94, b6e840b,
7ac0465 and f81f6ff and the eu_ct run used the raised hold-repair buffer budget. The runs at 51edbfe and bbac941 came before it, and
none of them reached the default buffer budget, so the setting does not
change them. eu_ct's clock-tree step first stopped at the default budget and
was continued from placement with the raised budget, and its detailed routing
was run again from global routing after the machine ran out of memory. The
eu_pk run was stopped by the memory limit and continued from a saved step.
The eu_cfe run was paused for global routing and continued from the clock
tree. The eu_nci run at de9deec was started on 2 cores and continued from
global routing on 6.

The eu_cfe run at RefMax 32 (`make pnr-eu_cfe32`) ran on four threads beside
the eu_job run on one, 65 of its 99 minutes in detailed routing, and peaked
at 21.5 GB. Its worst WC setup path is the sorted-list update that make synth
names as eu_cfe's worst. The eu_cfe_list row is kept as history. Its two runs
laid out eu_cfe_list alone at RefMax 32 and stopped in the clock-tree step,
the first by the out-of-memory kill and the second by hand at -651.8 ps of WC
setup slack, on paths from the enter_lead_i input straight to the
enter_lead_rank_o output. That path does not exist in eu_top, where the list
is fed from the register c_enter_lead_q and feeds eu_cfe_rank, so the eu_cfe
run replaces them. The eu_job, eu_det and eu_fft_dcw runs of the block-floating-point RTL ran
on two threads each, side by side, and peaked at 5.5, 5.2 and 3.8 GB. eu_job
and eu_det were laid out at a63cc7e, whose eu_job and eu_det are those of
commit 9aa6614. The worst WC setup path of eu_fft_dcw runs from the
dc_bfp_i input to the busy_next_o output, through the choice between
samples and block words. In eu_fft both ends are registers (the shadow
configuration and eu_fft's registered busy).

eu_nci's RTL changed after its passing run at commit be3bf94, for the loan
of all 32 banks and the flush of its bank masks. Its run of the RTL of
commit b6e840b stopped in the clock-tree step after 68 minutes, when hold
repair reached the budget of 60 percent (27,985 buffers, worst hold slack
-36.7 ps against the 20-ps margin). It was continued from placement with
the budget at 100 percent (PNR_HOLD_BUFFERS_eu_nci in syn/pnr.mk, commit
25b4298), which inserted 29,181 buffers, and gave +45.6 ps of WC setup
slack after global routing in 39 minutes. Detailed routing was then run
from the saved global route on five threads and took 153 minutes to the
final report, with 15,105 violations after its first iteration and none at
the end, and a peak of 19.1 GB. The row above gives the sum of the three
pieces. A detailed routing started between the second and third pieces was
stopped unfinished and is not counted.

At be3bf94 eu_nci's bank requests come from registers, so only the one-hot selection among its users
and the loan mux sit in front of the macro pins. The run took 227 minutes on
four threads beside the test suite and other runs and peaked at 16.9 GB. Its
slack was +30.4 ps after the clock tree and +4.1 ps after global routing, on
the path from flush_i through the sweep's and write-out's conflict checks
into u_wout.bin_addr_q, and 22,904 hold buffers were inserted after the
clock tree. The run before it, of the earlier RTL (commit de9deec), missed
setup at the WC corner by 41.7 ps (TNS -83.5 ps) on six paths into the
address pins of banks 9 and 10, two of the banks that eu_nci lends to
eu_ang. The worst runs from u_acc.sum_tag_q through about 30 levels of
bank selection, about 1,900 ps, and then through six hold buffers (about
210 ps) that hold repair put on the pin's net for the loan port's input
path. The loan port adds 756 request input bits, each padded as described
above, and the run has 16,574 hold buffers among its 59,378 cells, where the
release 1.0 run at 263e95a had 33,910 cells in all. Its peak memory was
16.9 GB.

Five earlier runs led to that one. The release 1.0 RTL missed WC setup by
5.8 ps at commit 51edbfe, on the recovery check of the reset input, and by
10.4 ps at commit 263e95a, with 40 ps of setup margin kept in timing repair,
on the path from cfg_i through the 40-bit add of pm_base and the range start
into sweep_addr_q. Both paths started at a unit input that the unit SDC
delays by 30% of the period and hold repair pads with 10 to 15 buffers.
eu_nci now loads pm_base alone at job start and adds the range start in the
next cycle from a register (commit dd8d259), so no configuration input feeds
an adder, and that path is gone. Two runs of the new RTL then stopped in the
clock-tree step, where one buffer among the SRAM macros found no legal site,
a hold buffer at the default utilization of 40% and a clock buffer at 32%.
The macro halo is also the placement blockage, and the placer had set a row
of banks across the whole core with their halos meeting. A run at 36% with
MACRO_BLOCKAGE_HALO = 0.5 stopped the same way, because the flow does not
use that setting. A 3-um halo (PNR_HALO_eu_nci in syn/pnr.mk) at 40% gave
the run in the table.

The RTL that each of these earlier runs laid out was the RTL of the unit's
folder at commit 9aa6614, except for eu_ang, which changed for ambiguity resolution and for the area
of its rotation phase after its run (see the known issues). eu_rd's run of its RTL of
commit b6e840b was stopped by the out-of-memory kill in detailed routing
beside eu_nci's, and its detailed routing was run again from the saved
global route on three threads. The row gives the 49 minutes to global
routing and the 58 minutes from there to the final report, and it peaked at
5.9 GB. eu_dar's run at 24e283d, whose RTL is the current one, ran on two
threads beside the test suite and peaked at 3.6 GB. The eu_job, eu_thr and eu_cm runs of commits f81f6ff,
b6e840b and 7ac0465 ran side by side with 2 cores each, beside eu_nci's run,
make synth and the test suite, and peaked at 3.1, 3.5 and 4.4 GB. eu_cm's
2,574 ports need a longer core edge than the 40% utilization of config.mk
gives, so it is laid out at 30% (PNR_UTILIZATION_eu_cm in syn/pnr.mk). The
first eu_cm run stopped at pin placement for that reason. rtl/eu_pkg.sv
gained the EU_REFMAX32 branch at b6e840b, which leaves the default sizes as
they were, so the runs before it keep their RTL. eu_ang's run at 414a05c,
on four threads beside the test suite and a two-core `.ci/run`, peaked at
8.5 GB. rtl/eu_pkg.sv gained the one-bit field dc_bfp of cfg_t after the
runs in the table at 414a05c and before, which eu_ang does not read, so
eu_ang keeps its RTL.
rtl/eu_pkg.sv gained the angle fields of cfg_t after the runs at 51edbfe,
bbac941, a3fb3f6 and 82adbdc. The units laid out there have the same flop
counts in make synth as before that change, and they were not laid out
again. The eu_ang, eu_det and eu_job runs at commit 27af0d9 ran side by side
with 4, 2 and 2 cores, peaking at 8.2, 4.8 and 2.9 GB.

Two checks of the synthesized netlist run outside the test command.
`make gate_x` starts the make synth netlist from X in Icarus with the ASAP7
cell models and checks that awvalid, wvalid, bready, arvalid, rready,
pready, pslverr and irq are known through reset and for 64 cycles after it.
`make gate_sim` runs top_ca_small in Verilator on the make synth netlist,
with two-state flop models (syn/gate/asap7_flops.v), the platform's
combinational cell models and the flops started from random state.
syn/gate/flop_check.py first checks that every flop type of the netlist has
a model. The build took 27 minutes on the loaded machine, with a peak of 5.9 GB.
make gate_x and make gate_sim passed on the make synth netlist of the
current RTL (commit 876f325, a gate_sim build of about 60 minutes beside
layout runs and `.ci/run`), before it on that of the shared
block-floating-point encoder (commit ad07655,
26 minutes for both beside three layouts), on that of a63cc7e, with one
encoder per stream (a gate_sim build of 22 minutes beside the test suite,
peaking at 6.1 GB), and on that of commit 68edd5d (30 minutes, 6.1 GB).
make gate_x passed before on the netlists of f81f6ff and 81eb8ab, and make
gate_sim on those of f81f6ff, 67112a8, 27af0d9 and 263e95a. Only top_ca_small at seed 1 has run on a netlist,
without the bound checkers or coverage, and with two-state flop models.

## Known issues

The items below keep releases 1.0, 1.1, 1.2, 1.3 and 1.4 undeclared or are
weaknesses that a user should know of.

| Item | Reason |
|---|---|
| Release 1.4 | The closure of the block-floating-point cube was run on the current code. Its 35 cover points are all hit in make coverage over the whole suite. Mutants M46 to M49 are killed. The proofs bfp_expo, bfp_round, bfp_exact and bfp_decode pass, each failing on its planted faults F50 to F56. eu_job, eu_det, eu_fft_dcw and eu_fft whole pass their layouts with the port budgets at both corners. make synth, make gate_x and make gate_sim pass on the netlist of the current RTL. `.ci/run` passes on two cores in 65 min 18 s and with eight jobs in 32 min 8 s. Release 1.4 is still not declared, because release 1.3 is not, and because the feature misses its area budget (295.7 against 250 µm²) and its angle figure (95.0% at 10 dB against 99%), each in its own row. |
| eu_fft whole on the RTL of release 1.3 | `make pnr-eu_fft` lays out eu_fft whole in the reduced build (64 points), control logic included. It passed at commit de5fef3, on the current RTL with the shared block-floating-point encoder, at a placement density of 0.50 (PNR_DENSITY_eu_fft in syn/pnr.mk): WC setup +11.9 ps, WC hold +64.8 ps, BC setup +629.5 ps, BC hold +16.7 ps, 0 DRC and 0 unrouted nets, in 57 minutes on six threads with a peak of 20.2 GB. Its worst WC setup path runs from the cfg_i input into the writer's shift-and-add product of the first line address (u_dcw.product_q), which in eu_top starts at the shadow configuration register. The run before it, at commit ad07655 with the default density of 0.60, had +7.1 ps of WC setup after global routing, but the incremental global route after timing repair stopped on congestion (GRT-0232) although the first global route had no overflow. On the RTL of release 1.3 the layout missed twice. Its first run there, at commit 486b938, showed WC setup slack of -143.5 ps after global routing, on the path from the read pointer of the Doppler-cube writer's line FIFO (u_dcw.u_lines) to the dc_cmd_o output. Every eu_fft output to another unit apart from the two readies was then moved onto a flop, and the second run, at commit f062017, routed every net with no DRC violation but ended at -85.2 ps WC setup (WC hold +63.5 ps, BC setup +630.8 ps, BC hold +8.5 ps). Its worst path was not kept with the run's reports. These were the two attempts the project allows for that RTL, so -85.2 ps stands as its best figure, and release 1.3 stays undeclared. The 512-point parts (`make pnr-eu_fft_parts`) passed, but none of them holds eu_fft's own control logic. With the port budgets, `make pnr-eu_fft` passed again at commit 4c42853 (WC setup +90.8 ps, WC hold +63.3 ps, BC setup +214.9 ps, BC hold +16.7 ps), whose eu_fft is the current one. |
| Angle bins with DC_BFP | `make bfp_quality_angle` finds u* and v* of 192-channel angle records unchanged by compression for only 95.0% (10 dB SNR), 96.9% (20 dB), 98.8% (30 dB) and 98.9% (40 dB) of records, against 99% at every level. The changes are almost all in v*. Every changed record's uncompressed peak exceeds its larger neighbour by at most 70 Lq LSB (about 0.8 dB), so the changes are flips of near-ties in the elevation spectrum of three populated rows zero-padded to 16 points. This test is listed in dv/known_failures.txt, and the other checks of the compressed cube stay in bfp_quality, which must pass. The target is the microarchitecture's (section 10.8) and is not changed, so release 1.4 stays undeclared. The figures follow from the word format that the specification fixes (one 4-bit exponent for two bins and 7-bit mantissas), which the RTL and the model share bit for bit, so no other form can be tried in RTL without changing the format, and this stands as the best figure. |
| Area of the block-floating-point cube | make synth grows by 295.7 µm² with the feature against the 250 µm² of its budget (38,474.3 µm² at commit 414a05c, 38,770.0 µm² with it). The first form, with one encoder per half-line stream, grew by 308.3 µm² (38,782.6 µm²). The current form shares one encoder between the two streams inside the Doppler-cube writer, which takes one exponent search and four rounders out and adds a 64-bit input multiplexer and three flops. `make synth SYNTH_TOP=eu_fft_dcw` gives 769.4 µm² for the writer with it, against 693.7 µm² for the writer and 68.9 µm² for each encoder before. In the make synth of the whole block eu_fft nonetheless came out 50.3 µm² larger than with two encoders (9,101.9 against 9,051.6 µm²), and `make synth SYNTH_TOP=eu_fft` gave 9,122.0 against 9,066.9 µm², while eu_cfe, whose RTL did not change, moved by -76.3 µm². The spread of synthesis between runs is as large as the saving, so the growth is measured only as the difference of the two make synth totals. eu_det's four lane decoders (83.0 µm² in `make synth SYNTH_TOP=eu_det_bfp`) were left as they are, because each beat of the snapshot buffer can be written out in one cycle. These are the two attempts the project allows, so 295.7 µm² stands as the best figure. |
| Closure of ambiguity resolution | The DAR path has cover points for its results (no hit, one, several, a tie between hypotheses, H = 2 and 16), for the gather client's handover between snapshot and DAR reads both ways, and for an abort and a read error in each of 14 states of eu_dar (dv/coverage/eu_dar_stop_cov.sv, bound at eu_top), and `make coverage` found every one of them hit in the two-core `.ci/run` of de25452. eu_dar's result order is checked in `make formal` to a bound of 22 cycles only, and the gather client's routing is proved (see Formal depth). Both properties are also bound as SVA in every top-level test. Each property fails on its planted faults F45 to F49 in `make formal-faults`, and the simulation copies were not run against the planted faults. eu_dar's four mutants M42 to M45 are killed by tb_dar. eu_job, eu_det, eu_ang and eu_dar passed their layouts of the RTL with ambiguity resolution, eu_ang's at 414a05c with its smaller rotation product. Release 1.3 is not declared, because eu_fft whole missed WC setup twice on its RTL (passing only on the current RTL, see its own row) and the result-order proof is bounded. |
| DAR reads with snapshots | With SNAP_EN at C = 192 the range pass takes 14.9% longer with DAR_EN at H = 16 than without (`make perf_dar`). The requirement limits only the job without snapshots, which takes 0.8% longer. |
| CI time | `.ci/run` on a clean clone with an empty HOME took 65 min 18 s on two cores (taskset to cores 0 and 1) at commit ba6e065, against the limit of 80 minutes, and passed. A layout of eu_fft ran on the other cores, and when the machine's memory ran short during make mutants the run was stopped for 2 min 52 s while a swap file was added, so about 62.5 minutes of it ran. Its mutant step reported 1,893 CPU seconds, about 15 minutes on two cores, of which the two top-level builds of M49 and its baseline take about 14 minutes of CPU. The margin to the limit is about 15 minutes. With all eight cores' jobs on an otherwise idle machine, the code of commit 666f73e passed in 32 min 8 s, two minutes above the aim of 30 minutes, where bc03af9 took 22 min 56 s. The formal step and the serial top-level builds of M49's baseline and mutant are the longest parts of it. At commit 5206904, whose code is the current one, `.ci/run` passed on a clean clone with an empty HOME in 48 min 46 s with eight jobs, beside four to six layout runs and a gate-level build. The current code was not timed on two cores. |
| eu_cfe not laid out at full size | eu_cfe is laid out at RefMax 32 (`make pnr-eu_cfe32`) and in the reduced build (RefMax 8), both passed with the port budgets, not at RefMax 64. The RefMax 32 run had 75,993 cells after the flow's synthesis and peaked at 21.5 GB of the machine's 23 GB in detailed routing, and the flow's synthesis of eu_cfe at RefMax 64 gives 98,244 cells (12,149.7 µm²), so its layout cannot run here. The sorted list at RefMax 64 has 128 entries where the laid-out one has 64, so the full-size update has one more level of fan-out and compare reduction than the run that passed with +44.1 ps at WC. |
| Port budgets | `make port_budget` passes on the make synth netlist of commit 876f325: no unit output is later than its budget, no input misses its path to a register, and all 17,256 connections between units hold, the tightest through eu_top's glue being eu_cm rd_cmd_valid_o to eu_rd cmd_valid_i (41.7 ps) and eu_cm rd_rsv_ready_o to eu_rd rsv_ready_i (49.9 ps). On the netlist of commit 931248c it fails on eight outputs (eu_rd rsv_o, rsv_valid_o and cmd_ready_o, eu_det wr_cmd_o, eu_wr beat_ready_o, eu_cm wr_cmd_valid_o and wr_beat_valid_o, eu_thr in_ready_o). make synth has no wires, so the bound between two units holds only where both are laid out with the budgets and pass. Every unit and part of the layout table is laid out with the budgets and passes. |
| eu_fft tag queue full state | The cover point u_fft.u_tags.u_fifo_cov.cov_full is excluded with its reason (dv/coverage/exclusions.tsv). Since eu_fft's output register takes each line's tag with its last pair, no test fills the fourth of the tag queue's four slots, and within a pass the count of held tags depends only on D and the pipeline depth. Three slots may do, which was not tried. |
| Equivalence of the rotation phase | The scaled rotation phase of eu_ang_in was not proved equivalent to the form before it as a whole. SymbiYosys proved, for each FFT size from 32 to 512 held for the whole trace and bins below D, that both forms keep the same control state and hold their phase registers in the scaled relation (k-induction), and that the rounded angle is the same for every bin, fold and F_c (a combinational check of the two forms' arithmetic as transcribed from the RTL). The induction that also carries the product register did not finish in 5 minutes with bitwuzla or in 400 s with abc pdr. The angle tests were compared instead. |
| Repeated logic | The butterfly of eu_ang (eu_ang_bfly) repeats that of eu_fft (eu_fft_bfly) apart from its multiplier function and enable, and the log-power function is written in eu_thr, eu_ang_lq and eu_cm_upd. The unit testbenches of eu_fft, eu_ang and eu_cm each model eu_rd's window client. These were found with `duplicates` and left as they are.. The top-level case files of the block-floating-point cube (dv/model/eu_case_bfp.c) repeat case-building code of the other case files, and tb_fft repeats parts of its job checks. These were left as they are too |
| Hold padding at unit inputs | Outputs need not hold past the clock edge and inputs assume that minimum, so each laid-out unit pads its own input-to-register paths for the hold time, the 20 ps of uncertainty and the 20-ps repair margin, where in eu_top the sender's clock-to-output delay would cover part of it. In eu_fft_delay8, delay16 and delay32 this takes more buffers than 60 percent of their cells. Cell counts and areas of the layouts are larger than inside eu_top for that reason. |
| Abort just before the completion write | An ABORT whose APB handshake falls in the four cycles before the completion write is presented can go either way, as the specification states in section 3.1. top_abort_sweep accepts either outcome there and requires ABORTED earlier. |
| Formal depth | The eu_wr and eu_rd proofs of `make formal` are bounded (depth 10 to 16, at MaxOutstanding = 2), because deeper runs cost minutes per step. rd_route reads eu_rd's internal issue vector to know which client a burst was issued for. dar_order and dar_issue check eu_dar for 22 cycles from reset, at H of 2 or 4 and cell powers of 0 to 3, with the hypothesis bin and the step counters of eu_dar_cmd's two shift-and-add loops cut to free values. That bound holds a flush while beats are owed followed by the result of a record taken after it (dar_reach, reached at step 21), but not eu_dar's full read-ahead of four records, and each further cycle costs minutes. k-induction of these properties does not close without invariants that tie the checker's counts to eu_dar_cmd's walk and to the beats owed, which were not written, and abc pdr did not decide them within 10 minutes. share_route is proved by k-induction. |
| tb_pkdet seed 12 | tb_pkdet runs seed 1 in the test command and passes. At seed 12 its case ang-held-2 fails the testbench's own check that record 4 waits for its angle behind snapshot 5: with the hold fault placed at snapshot 5 and four holds, records 1 to 4 can be issued before snapshot 5 is gathered, which the specification allows, so the case does not always build the scene it is meant to test. The record count is correct. It fails the same way on the RTL before the block-floating-point cube. |
| Random fields of wide packed structs | Verilator 5.052 evaluates the right-hand side of an assignment to a packed-struct field that crosses a 32-bit word boundary once per word, so a $urandom written straight into such a field mixes the bits of two draws. tb_pkdet gave its snapshot stride the value 0 that way, which made counted snapshots overlap after an abort. Verilator can also evaluate one $urandom for two assignments in a row to fields of one word, as a copy of tb_nci's sample function showed by taking I and Q from the two halves of one draw. tb_pkdet, tb_rd, tb_wr, tb_nci and tb_dar now draw every value into a variable before it reaches a packed-struct field. The former command and beat functions of tb_rd and tb_wr, compiled alone with Verilator 5.052, kept every range they were written to keep over 200,000 and 300,000 commands, so only the order of draws changed. With the new draws, tb_rd, tb_wr and tb_dar pass at seeds 1 to 5. tb_nci then failed at seeds 1 and 3 in its case flush_meet3_1, which waited for up to the 9th cycle of a three-way bank meet in a job that had only 2, so its flush was never raised. Both three-way meet cases now flush at the first or the second meet, and tb_nci passes at seeds 1 to 6. |
| FFT_SAT with DC_BFP | The specification leaves the mantissa clip at 63 out of FFT_SAT. top_bfp_fft_sat writes lines of exactly known spectrum whose values reach 64 after rounding at exponents 1 to 9, at even and odd bins of both half-lines. Its two jobs without FFT saturation (D = 32 over partial tile rows, and D = 256) must complete with FFT_SAT 0. Its third job keeps the output of the last stage, so the FFT saturates beside the clipped mantissas, and FFT_SAT must equal the model's count (10 at seed 1). The model counts its clipped mantissas by half-line and bin parity, and the test fails when any of these counts is 0 or when the completion word or the Doppler cube differs from the model. It passed at seeds 1 to 3. It failed, as it should, against a copy of the model that added the clips to FFT_SAT and against a copy whose clip count stayed 0. Saturation is forced in the last stage only, and no snapshot is gathered from the clipped words. |
| Random test limits | Each top_random seed puts an abort and a data error on one descriptor in four placements, one of them between a failing record, snapshot or gather access and its response. REC_COUNT of every job that ends early is checked against the record writes acknowledged on the bus. Write bursts are given to a job by address range alone, and the failing record of a gather error is taken as the model's first record that reads the failing beat, which assumes that records are gathered in index order. Burst-triggered aborts fall in the first part of each buffer's traffic. DC_BFP is drawn from a generator of its own, so each seed draws the same ring as before apart from that bit, and it stays clear on jobs whose error address is drawn from their Doppler-cube writes or gathers and on jobs with an abort, whose trigger counts Doppler-cube bursts. tb_rd sends only single-run window commands, as eu_fft does. |
| False-alarm count | top_false_alarm gives 116 on seed 1, and seeds 2 and 3 gave 122 and 131. The quantized Sum-2 scale has a true false-alarm probability of about 1.17e-4 (`make stats_scale`). Every multiplier of `make model_report` shows 1.04e-4 to 1.22e-4 on fresh windows, so another seed could exceed 140. |
| Model report against the paper | With 15 dB interference the model puts CA 8.2 dB from the best detector where the paper gives 5.6 dB, and Sum_8 at CFAR order 19 uses kn = 24, 3.8 dB from the best against the paper's 2.2 dB. Window lengths 16 and 100 are not computed. |
| Frame figure | `make top_frame` takes about 8 to 11 minutes (787 s in its last run, beside the test suite), so it is not in the test command. |
| Aborts in eu_ang's states | Every state of eu_ang's table load and engine is flushed by tb_ang, which steers a flush into each state in turn. At the top level, top_ang_abort_sweep places 84 aborts over an angle job, and top_ang_abort_engine places one in each of the last 62 cycles of an engine run, with E = 2 and with E = 1, and so lands in all nine engine states. top_ang_latency (reads of 8 to 40 cycles) would catch a scatter before the grid clear only through the bit-exact comparison. |
| Formal assumptions of the loan proofs | nci_loan assumes that a loan starts only while eu_nci is idle and that no Doppler pass or decision reaches it during the loan, and ang_loan that elements and table beats arrive only during the loan, as eu_job sequences them. eu_ang's input path and its busy output each keep requests inside the loan, so a fault in only one of them is masked in the proof. nci_banks leaves the accumulation's read against its own write-back three cycles later to the simulation assertion acc_no_self_conflict, because that relies on the FFT delivering pairs in order. ang_loan and ang_banks are proved by k-induction (depth 10) with the lemmas ang_loan_idle and eng_counts, which are proved with them. abc pdr runs beside k-induction for ang_banks, because a base case of 10 cycles cannot reach the engine's first butterfly after the 256-cycle grid clear, so the planted engine faults F27 and F28 are found by pdr alone, in about 760 s each (`make formal-faults`, not in CI). cm_queue and cm_wr are proved at small sizes (rows of 1 to 9 words, 1 to 4 rows), with the lent banks modelled at one tracked word, by k-induction (depth 6) with lemmas in fv_cm.sv that read eu_cm's registers by hierarchical name. A planted fault breaks a lemma before the property it targets, so faults F36 to F42 are shown by bounded runs of the properties alone (24 and 20 cycles, `make formal-faults`). eu_det's snapshot holds keep their requests inside the loan in simulation only. |
| Formal assumptions of the gather client and eu_dar | share_route assumes that no beat of a command taken before a flush arrives after it, because eu_job holds the flush until eu_rd is idle and eu_rd drops read data meanwhile. dar_order and dar_issue assume one job's configuration from reset and exactly one beat per command, as eu_rd gathers up to three cells into one beat. The shared gather client's checker (dv/formal/eu_det_share_sva.sv) is bound in every top-level test but not in tb_dar, which drives eu_dar alone without eu_det_share. The planted faults F45 to F49 (`make formal-faults`) show each property failing: F45 and F46 in eu_det_share by share_route_bmc, a 40-cycle run without the lemma, and F47 to F49 in eu_dar by dar_order and dar_issue, F49 being a beat that arrives in a flush and is scored after it. In one run beside other jobs, dar_order took 93 s, dar_issue 413 s, dar_reach 6 s and share_route 4 s. |
| Formal scope of the block word | bfp_expo, bfp_round, bfp_exact and bfp_decode prove bfp_encode and bfp_decode of eu_bfp_pkg as the Doppler-cube writer and eu_det_bfp call them, for every block of four 16-bit values and every 32-bit word (microarchitecture, section 10.7). They do not cover the encoder's even-bin registers or the decoder's lanes and parity, which tb_fft and the top_bfp tests check against the model. The concurrent form of the same properties runs in tb_bfp only and is not bound in the top-level tests. Each proof took 2 s or less. Each property fails on its planted faults F50 to F56 (`make formal-faults FAULTS="F50 F51 F52 F53 F54 F55 F56"`), and the concurrent form was tried on the faults of the rounding tie and of the code clamp only. |
| Angle engine rate | The engine issues the butterflies of its last azimuth stage every other cycle, so that two squaring multipliers suffice, and its power sweep does not overlap the next record's transform. A 4 x 128 grid therefore takes about 2,220 cycles per record (`make tb_ang_eng`). At a fixed read latency of 120 the engine, not the gather, bounds the range pass (+34.2%). The 10% target holds with the requirements' memory model. |
| Mutant runs | A mutant's test stops at its first failed check or assertion, so a test that fails and would then hang counts as a kill. No mutant of the table does this. tb_cm's own checks count errors and print TEST FAILED only at the end, so a mutant caught by them (M39) runs the whole of tb_cm, about 19 s more than one caught by an RTL assertion. tb_fft and tb_bfp also report their mismatches at the end, but each runs in about a second (M46 to M48). M49 is the first row whose test is a top-level test (top_bfp_snap), so make mutants builds the top-level testbench twice, for the mutant and for its baseline. With one compile job on a loaded machine the baseline took 447 CPU seconds and the mutant 412, because the compiler cache saves little when eu_det changes. |
