# Eupen-RSP

Eupen-RSP is a radar detection block in SystemVerilog. It reads a range-FFT
cube of up to 1,024 range bins, 512 chirps and 256 virtual channels over one
AXI4 manager, writes a windowed Doppler cube, a channel-integrated power map
with Doppler CFAR decisions and a list of CFAR-confirmed detections with
optional channel snapshots. It is programmed over APB4 through a descriptor
ring in memory and runs at two complex samples per cycle, for a 425 MHz
clock on ASAP7.

```
            APB4 ──► eu_job ──► irq_o
                       │ shadow config, pass control, flush
   AXI R ──► eu_rd ──┬──► eu_ct ──► eu_fft ──┬──► eu_nci ◄──────────┐
                     │  (window table)▲      │      │ line stream   │ Doppler
                     │                │      │      ▼               │ decisions
                     ├──► eu_pk ─── row stream ──► eu_cfe ──► eu_thr┘
                     │     ▲ │                                  │ candidates
                     │     │ └◄─────────────────────────────────┘
                     │     ▼ confirmed detections
                     └──► eu_det ──┐
   AXI AW/W/B ◄── eu_wr ◄──────────┴── Doppler cube, power map,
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

The specification is doc/interface.rst, the microarchitecture
doc/architecture.rst and the review of the plan doc/design_review.rst.
Software sees the block through include/eu_regs.h. Release 1.0 is not
declared: the open items are in the known issues below.

## Layout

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
yosys-smtbmc, yosys-abc and bitwuzla, gcc and Python 3 with NumPy.

| Target | What it runs |
|---|---|
| lint | Verilator -Wall and slang on the simulation and synthesis builds |
| test | Unit, model and top-level tests, including four constrained-random rings (top_random_1 to top_random_4), with assertions and the bound formal properties on |
| elab | Yosys elaboration: no latch, loop, undriven or multiply driven net |
| coverage | Line and branch coverage of rtl/ from the test run, at least 90% overall and per unit, and every test-plan cover point hit |
| formal | 14 SymbiYosys proofs of eu_fifo, eu_rr_arb, eu_wr, eu_rd and eu_job |
| mutants | 30 one-line faults (dv/mutants/mutants.tsv), each killed by its test or proved equivalent, at most two waived |

## Measured results

The figures below were measured by the make target named in each row, on
fixed seeds.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| FFT input rate, 256 x 128 x 16 job, read latency 120 to 200, random stalls, aligned start | at least 90% | 99.6% | `make top_perf_aligned` |
| Same job, range start 237 | at least 90% | 99.6% | `make top_perf_unaligned` |
| Frame of 1,024 x 256 x 192: one instance's 256 x 256 x 192 job, both passes, OS range CFAR, read latency 120 to 200, random stalls | about 16 ms | 15.0 ms (6,382,240 cycles) | `make top_frame` |
| Window-table load, D = 512, fixed read latency of 200 cycles | about 600 cycles | 265 cycles | `make top_win_load` |
| False alarms in 1,000,448 exponential cells, Sum-2, P = 16, kn = 16, RTL range pass | 60 to 140 | 116 | `make top_false_alarm` |
| FFT error power below a full-scale tone's bin, D = 512 | at least 80 dB | 91.2 dB | `make stats_fft` |
| OS multiplier, Monte Carlo against closed form, N = 32, k = 24 | within 10% | 0.4% | `make stats_alpha` |
| Doppler CFAR stall per tile row, D = 512, W = 8 | reported | 7,603 cycles | `make top_perf_d512` |
| Snapshot gather per detection, 192 channels | reported | 1,169 cycles (2.75 µs) | `make top_snapshots` |
| SRAM macros per instance | at most 704 kbit | 673.2 kbit | `make synth` |
| Standard-cell area per instance | at most 40,000 µm² | 32,421.5 µm² | `make synth` |
| Setup slack at 425 MHz, slow corner, before placement | at least 235 ps (10% of the period, kept for layout) | +363.3 ps | `make synth` |
| make synth netlist leaving reset from X in Icarus | every control output known | 8 of 8 known | `make gate_x` |
| Line and branch coverage of rtl/ | at least 90% each | 99.8% of lines, 98.6% of branches | `make coverage` |

Coverage by unit, from the whole test suite, is listed below. Four
exclusions, each with its reason, are in dv/coverage/exclusions.tsv.

| Unit | Lines | Branches |
|---|---|---|
| eu_job | 100.0% | 99.3% |
| eu_rd | 100.0% | 91.0% |
| eu_wr | 100.0% | 100.0% |
| eu_ct | 99.7% | 99.4% |
| eu_fft | 100.0% | 98.9% |
| eu_nci | 100.0% | 99.7% |
| eu_cfe | 100.0% | 100.0% |
| eu_thr | 97.4% | 97.0% |
| eu_pk | 100.0% | 100.0% |
| eu_det | 100.0% | 98.7% |
| common | 100.0% | 98.9% |

The frame row was measured on the RTL before the area changes of eu_cfe,
eu_fft, eu_rd and eu_wr; top_perf_aligned gives the same FFT input rate
(99.6%) before and after them.

`make synth` runs Yosys and OpenSTA with the slow-corner RVT Liberty files
and the SRAM macros of the ASAP7 platform in the OpenROAD flow ($FLOW_HOME),
and is not part of the test command. It reads the cells to avoid from
syn/dont_use.txt, which the layout flow reads too. It fails while the
standard-cell area or SRAM is above its limit or any path has less than
235 ps of setup slack. Hold is not checked before the clock tree is built.
It took 33 minutes on a loaded 8-core machine for 261,787 cells. The units
are listed below.

| Unit | Area (µm²) | Flops | Worst setup slack (ps) |
|---|---|---|---|
| eu_cfe | 10,184.4 | 8,667 | 363.3 |
| eu_fft | 8,856.1 | 4,758 | 996.5 |
| eu_nci | 2,663.3 | 1,344 | 851.5 |
| eu_ct | 2,383.3 | 2,341 | 830.1 |
| eu_rd | 2,197.2 | 2,941 | 1,082.6 |
| eu_wr | 1,500.4 | 2,129 | 861.2 |
| eu_pk | 1,369.1 | 1,207 | 1,357.6 |
| eu_thr | 1,304.2 | 1,244 | 1,217.9 |
| eu_det | 1,161.0 | 1,649 | 817.3 |
| eu_job | 792.6 | 1,124 | 992.7 |
| Total | 32,421.5 | 27,404 | 363.3 |

`make pnr` lays out each unit alone with the stock OpenROAD flow on ASAP7,
from syn/pnr/config.mk and syn/pnr/eu_unit.sdc (425 MHz, separate minimum
and maximum delays on every port, no exceptions), at the WC and BC corners,
because the whole design of about 262,000 cells is far past what routes on
these machines. eu_job, eu_thr, eu_pk, eu_det, eu_ct, eu_nci, eu_rd and eu_wr
are laid out at full size, eu_cfe and eu_fft at the reduced sizes of the
EU_REDUCED define (RefMax 8, 64-point FFT). syn/pnr/pnr_report.py fails on an
unrouted net, a router DRC violation, negative setup or hold slack at either
corner, or a missing or unparsed report. The runs finished so far are listed
below; each took the committed RTL of its day.

| Unit | Size | Cells | Area (µm²) | WC setup / hold (ps) | BC setup / hold (ps) | Run time | Result |
|---|---|---|---|---|---|---|---|
| eu_thr | full | 10,901 | 1,418.9 | +651.4 / +24.1 | +847.4 / +16.4 | 107 min | pass |
| eu_job | full | 8,844 | 1,012.9 | +736.8 / +23.4 | +836.3 / +16.6 | 46 min | pass |
| eu_det | full | 12,024 | 1,402.2 | +213.8 / +42.0 | +599.7 / +17.1 | 31 min | pass |

Two checks of the synthesized netlist run outside the test command.
`make gate_x` starts the make synth netlist from X in Icarus with the ASAP7
cell models and checks that awvalid, wvalid, bready, arvalid, rready,
pready, pslverr and irq are known through reset and for 64 cycles after it;
it passed on the make synth netlist whose figures are given above. `make gate_sim`
runs top_ca_small on the netlist in Verilator; it has not been run to the
end.

## Known issues

| Item | Reason |
|---|---|
| Layout not complete | `make pnr` has passed for eu_thr, eu_job and eu_det only. eu_pk, eu_ct, eu_nci, eu_rd, eu_wr and the reduced eu_cfe have not finished a run, at 45 to 110 minutes per unit on a shared machine. eu_thr was run before syn/dont_use.txt existed, with the platform's own list and without the hold margin, and must be run again. |
| eu_fft not laid out | At a 64-point FFT eu_fft still has 62,228 cells, over the 40,000 that route here, because its four multiplier stages and twiddle tables do not shrink with the FFT size. It needs a smaller layout build of the multipliers, so `make pnr` fails on it. |
| eu_cfe layout size | The reduced build uses RefMax 8, because at RefMax 16 eu_cfe has 53,925 cells. |
| `make gate_sim` not run to the end | The Verilator build of the full netlist took about 70 CPU minutes and 8 GB before its compile, and was stopped to protect a layout run. |
| Cover points not yet hit | Six abort and error points of narrow sequencer states (FetchCmd, Start, RangeDrain, CplCmd, CplData and a write error in RangeDrain) are listed in dv/coverage/known_unhit.tsv with their reasons. They need cycle-timed aborts from the ports. make coverage reports them and fails on any other unhit point. |
| Formal depth | The eu_wr and eu_rd proofs of `make formal` are bounded (depth 10 to 16, at MaxOutstanding = 2); deeper runs cost minutes per step. rd_route reads eu_rd's internal issue vector to know which client a burst was issued for. |
| Random test limits | top_random_* never puts an abort and an error on the same descriptor (top_abort_err does), and about one planned abort per seed lands too late to take effect. |
| False-alarm count | top_false_alarm gives 116 on seed 1; seeds 2 and 3 gave 122 and 131. The quantized Sum-2 scale has a true false-alarm probability of about 1.17e-4, so another seed could exceed 140. |
| Frame figure | `make top_frame` was measured on the RTL before the area changes and takes about 25 minutes of wall time, so it is not in the test command. |
| CI time on two cores | Not measured. On this 8-core machine, with a layout running beside it, `.ci/run` took 32 minutes and 147 CPU minutes, of which make mutants alone reports 5,200 CPU seconds, so a two-core machine needs at least 74 minutes of the 120 allowed. |
| Reference model scope | The Monte Carlo multiplier search and the reproduction of the Sum-CFAR paper's N = 32 comparison are in dv/stats and use the model's estimator, rather than being printed by the model program itself. |
