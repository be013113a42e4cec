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
Software sees the block through include/eu_regs.h.

## Layout

| Folder      | Contents                                                      |
|-------------|---------------------------------------------------------------|
| rtl/        | Package, top level, one folder per unit, common library, rtl/eu.f |
| dv/model/   | C reference model, scene generator, memory, DPI glue          |
| dv/top/     | Top-level testbench (APB driver, AXI memory model) and tests  |
| dv/unit/    | Unit testbenches of the hardest units                          |
| dv/stats/   | FFT accuracy, CFAR multipliers and the detector comparison    |
| syn/        | Elaboration checks, macro models and synthesis scripts        |
| doc/        | Specification, architecture, design review                   |

## Test command

```
make lint test elab
```

`.ci/run` installs what is missing and runs this command. It needs
Verilator 5, slang, Yosys with read_slang, gcc and Python 3 with NumPy.

## Measured results

The figures below were measured by the make target named in each row, on
fixed seeds.

| Target | Requirement | Measured | Make target |
|---|---|---|---|
| FFT input rate, 256 x 128 x 16 job, read latency 120 to 200, random stalls, aligned start | at least 90% | 99.6% | `make top_perf_aligned` |
| Same job, range start 237 | at least 90% | 99.6% | `make top_perf_unaligned` |
| Frame of 1,024 x 256 x 192 in four Doppler-only jobs, estimate from the measured rate | about 16 ms | 14.9 ms | `make top_perf_aligned` |
| False alarms in 1,000,448 exponential cells, Sum-2, P = 16, kn = 16, RTL range pass | 60 to 140 | 116 | `make top_false_alarm` |
| FFT error power below a full-scale tone's bin, D = 512 | at least 80 dB | 91.2 dB | `make stats_fft` |
| OS multiplier, Monte Carlo against closed form, N = 32, k = 24 | within 10% | 0.4% | `make stats_alpha` |
| Doppler CFAR stall per tile row, D = 512, W = 8 | reported | 7,608 cycles | `make top_perf_d512` |
| Snapshot gather per detection, 192 channels | reported | 1,174 cycles (2.8 µs) | `make top_snapshots` |
| SRAM macros per instance | at most 704 kbit | 660 kbit | `make synth` |
| Standard-cell area per instance | at most 40,000 µm² | 43,798 µm² (missed) | `make synth` |
| Setup slack at 425 MHz, slow corner, before placement | not negative | +129 ps | `make synth` |

`make synth` runs Yosys and OpenSTA with the slow-corner RVT Liberty files
and the SRAM macros of the ASAP7 platform in the OpenROAD flow ($FLOW_HOME),
in about 17 minutes, and is not part of the test command. It fails while the
standard-cell area is above its limit. eu_cfe takes 15,673 µm² and eu_fft
13,267 µm² of the total. Hold is not checked before the clock tree is built.

## Known issues

| Item | Reason |
|---|---|
| Standard-cell area | 43,798 µm² against 40,000 µm² in `make synth`, 9.5% over. The largest users are eu_cfe (sorted lists and adder tree) and eu_fft (delay lines of stages 0 to 6 kept in flops). No reduction has been attempted yet. |
| Mutant M15 survives | `make mutants` (30 one-line faults, table in dv/mutants/mutants.tsv) kills 25, two are proved equivalent and two are waived with a reason. M15 in eu_rd survives and needs a tb_rd case with an error response in the first burst after a reset. `make mutants` is therefore not yet part of the test command. |
| Window load time | eu_fft keeps one pair of window beats in flight, about 6,700 cycles per job at D = 512 with 200 cycles of read latency. |
| `make pnr`, coverage and formal targets | Not yet built or run. |
| Gate-level check from X in Icarus | Not yet run. |
| Reference model scope | The Monte Carlo multiplier search and the reproduction of the Sum-CFAR paper's N = 32 comparison are in dv/stats and use the model's estimator, rather than being printed by the model program itself. |
