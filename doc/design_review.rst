.. =============================================================================
.. design_review.rst : review findings and their coverage
.. =============================================================================

#############
Design review
#############

1. Findings
===========

The plan was reviewed by working concrete cases through it: operations that
meet on the same state, full queues, errors and resets in mid-operation, and
a recomputation of its budgets. Every finding below was shown with its
failing case, and the plan was fixed before the RTL was written. The last
column names the test or run that covers the case. A test marked "not yet
written" or listed in the known-issues list of the README does not yet show
the fix.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - A slice of 294 bins at D = 256 leaves 6 valid bins in its last tile row.
       Sweeping and writing out all 16 lines overwrote 10 power-map bins of
       the next slice with stale accumulator words and sent stale lines
       through the FFT.
     - High
     - Absent bins of a partial tile row are never fetched, written, read,
       transformed, swept or written out. Their corner-turn slots count as
       free at once, and the write-out uses byte strobes inside the computed
       range.
     - top_partial_packed, tb_ct (partial rows), tb_nci
   * - 2
     - With an unaligned range start each 64-byte run became two bursts, so 32
       outstanding bursts carried only 1 KB and the FFT input fell to 64 to
       80%.
     - High
     - Each run is one INCR burst from the aligned-down address (five beats
       when unaligned), split only at 4 KB. eu_rd drops the unused lanes.
     - top_perf_aligned, top_perf_unaligned
   * - 3
     - A 2-parallel FFT emits one final butterfly per cycle, that is bins
       (k, k + D/2). Two consecutive bins per cycle, as first planned, would
       have scrambled every Doppler-cube line and accumulator row.
     - High
     - The FFT output is defined as the pairs (k, k + D/2). eu_nci banks for
       that pair and the Doppler-cube writer assembles two half-lines.
     - tb_fft, top_fft_d32, top_fft_d512
   * - 4
     - Four accumulator banks meet the line-pair and write-out rules but
       put accumulation reads and write-backs on the same banks every cycle,
       which halves accumulation and drops the FFT input to about 53%.
     - High
     - The port budget is fixed (accumulation 2 reads and 2 writes with
       priority, sweep 2 reads and 1 write, write-out up to 4 reads in
       another region) and the banking keeps accumulation free of conflicts.
       An assertion checks that accumulation never waits.
     - top_perf_aligned, tb_nci, and the eu_nci assertions that accumulation
       never shares a bank
   * - 5
     - A reset of the block alone, with read bursts outstanding and a write
       burst half sent, left stale R beats and B responses in the memory
       system. The next descriptor fetch received tile data.
     - High
     - rst_ni is asserted together with the reset of the AXI subordinate, as
       AXI requires, and the testbench memory drops in-flight transfers on
       reset.
     - top_reset_mid
   * - 6
     - Record 3's write returns SLVERR while records 4 and 5 return OKAY, or a
       snapshot gather fails after its record was written. The count
       included records that were never written or lacked their snapshot.
     - High
     - The snapshot is written before its record. REC_COUNT is the in-order
       prefix of fully acknowledged records and freezes at the first error.
     - top_err_records
   * - 7
     - An error on a descriptor fetch or a completion write stopped the ring,
       so later descriptors never ran and the failed one had no completion.
     - High
     - A fetch error writes an AXI completion to the descriptor and the ring
       continues. A completion-write error is recorded with a sticky flag and
       the ring continues.
     - top_err_ring
   * - 8
     - Four full jobs on overlapping slices compute about 294 bins each, 19.5
       ms at 90% of the FFT rate against about 16 ms.
     - Medium
     - A descriptor can select one pass. A frame runs as four Doppler-only
       jobs on disjoint slices and four range-only jobs on overlapping
       slices, and partial tile rows cost only their valid lines.
     - top_perf_aligned (rate and frame-time estimate), top_slices
   * - 9
     - Snapshot gathers were missing from the time budget: 192 single-element
       reads take about 1,200 cycles per detection.
     - Medium
     - No change in hardware, since the read depth is fixed at 32. The budget
       states about 2.8 µs per detection.
     - top_snapshots
   * - 10
     - At D = 512 the power-map write-out is 512 bursts per tile row, and 16
       outstanding writes at 200 cycles of response latency stall the FFT for
       about 6,500 cycles per tile row.
     - Medium
     - eu_wr keeps 32 bursts outstanding, and each Doppler bin is written out
       as soon as its last decision is in.
     - top_perf_d512 (PERF_STALL per tile row)
   * - 11
     - D = 32 with P = 32 and G = 2 streamed bins outside the line, and a
       16-bin job with P = 16 and G = 2 read past the line-buffer row.
     - Medium
     - Validation rejects 2W + 1 > D and R < 2W + 1 with a CONFIG completion
       and no data access.
     - top_config_fail
   * - 12
     - An unsigned 5-bit exponent caps the scale at 65,535, but OS with k = 1
       at N = 128 needs about 1.3·10^6.
     - Medium
     - The exponent is biased by 26 and the compare stays exact.
     - tb_cfe, top_ordered_modes
   * - 13
     - Abort while idle or while the completion write is outstanding had no
       outcome, and eu_wr could not name a failing write address.
     - Low
     - Abort is ignored when idle and once the completion write is issued.
       eu_wr keeps the address of each outstanding burst.
     - top_abort_mid, top_abort_phases, tb_wr
   * - 14
     - Round half up in every FFT stage adds a bias that leaves little margin
       on the 80-dB bound, and a total error power over all bins cannot meet
       it with 16-bit outputs.
     - Low
     - Round half to even. Error power is the mean squared error per output
       bin against the output power of a full-scale tone's bin.
     - stats_fft
   * - 15
     - With the mirrored range edge, P = 4 and G = 1, the earlier reference
       cells of a target at range index 2 were mapped onto cells 0 to 3,
       which hold the target and its guard cells. The threshold was then at least
       2.16·x, so a target near the edge was never detected.
     - High
     - A missing cell at -d is replaced by cell P + 2G + 1 - d and a missing
       cell at R - 1 + d by cell R - 2 - P - 2G + d, so the missing side is
       taken from the opposite side and the CUT never enters its own
       estimate.
     - top_edge_cut_self, top_edge_mirror
   * - 16
     - An error response received during the flush of an abort, or an abort
       during an error flush, had two possible outcomes, and the failing
       address could be lost.
     - Medium
     - Any data error received before the completion write gives code AXI
       with the first failing address, whether the abort came before or
       after it.
     - top_abort_err

2. Area and window-load changes
===============================

The second version of the plan moves the FFT delay lines of stages 3 to 7
into register-file macros, splits the window table into two halves that are
written as beats arrive, pipelines the saturation count, keeps the censored
sum of each estimator list incrementally, and trims the tracking and queue
storage of eu_rd and eu_wr. It was reviewed in the same way, from the
requirements and the plan alone. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 17
     - A flush arrives while a write burst's address is presented but not
       accepted and three of its W beats already are. If "issued" meant the
       address handshake, the burst would be dropped, awvalid_o would fall
       before awready_i and the orphan beats would pair with the next burst.
     - Medium
     - A burst counts as issued from the first cycle its address is
       presented. Its W beats are sent and its response collected, and only
       bursts never presented are dropped.
     - top_abort_aw_held
   * - 18
     - The SRAM table gave the FFT delay lines as 20.6 kbit, which holds only
       with a mix of 128x64, 64x64 and 32x46 register files, while the text
       named the 32x46 tile alone (25.9 kbit).
     - Low
     - The table names the macro of each stage. Both totals are inside
       704 kbit.
     - make synth macro report
   * - 19
     - The tracking FIFO keeps the unused lanes of a burst's last beat but
       not where a run ends. With a range start of 1, R = 63 and R = 1023
       give the same first-burst entry, yet the packer must flush three held
       words in one case and carry them on in the other.
     - Low
     - The packer's run end must come from the client's own run count, not
       from the burst entry. Row runs of both lengths, a row across 4 KB and
       a gather with C = 5 are run against the model.
     - top_row_runs
   * - 20
     - At D = 512 the power-map write-out of 512 bursts takes about 3,300
       cycles at 200 cycles of response latency, and only the last line's
       sweep overlaps it. The stall per tile row is therefore larger than
       the 16·(D + 2W) of the sweep alone.
     - Low
     - The stall is stated as the sweep plus the write-out beyond it, up to
       about 1.7% at 192 channels. The frame budget uses D = 256, where the
       sweep overlaps accumulation.
     - top_perf_d512 (7,608 cycles per tile row), top_frame
   * - 21
     - The window-load bound named the end of the table load, which cannot
       be seen at the ports.
     - Low
     - The bound is stated from port events. The last data beat of the
       window run returns within 600 cycles of its first read address at
       D = 512 and a fixed latency of 200 cycles.
     - top_win_load, tb_fft
   * - 22
     - An abort arrives in the first cycles of a D = 512 window load. The
       read engine withdraws a waiting reservation in the first flush cycle,
       so a client that still accepted one in that cycle would disagree with
       it by one burst and never go idle.
     - Low
     - The read engine holds every reservation valid low while flush is
       high, so no reservation handshake completes during a flush. eu_fft,
       eu_ct and the snapshot gather also hold their ready low then.
     - top_abort_window, tb_ct flush_held_d512

3. Angle estimation
===================

The plan for angle estimation (eu_ang, the bank loan, 256-byte descriptors
and 32-byte records) was reviewed in the same way, from the requirements and
the plan alone, for ordinary operation, limits, errors and mode changes, and
budgets. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 23
     - At C = 192 and a 4 x 64 grid the gather takes about 740 cycles per
       detection at a read latency of 120, not the 1,167 that top_snapshots
       measures with the memory model of the requirements. The engine
       estimate left out the real cost of the power sweep (four squares per
       two words) and the drains of ten stages, so the engine needs 1,050 to
       1,130 cycles and the 10% target had no fixed figure to be checked
       against.
     - High
     - The budget gives the gather at both latency bounds and the engine at
       900 to 1,150 cycles. The 10% target is measured with the memory model
       of the requirements. The sweep may overlap the next transform from a
       third scratch pair with squaring multipliers of its own. The figures
       at a fixed latency of 120 and for the 4 x 128 grid are reported.
     - top_ang_perf (+4.4%), top_ang_perf_fixed, top_ang_perf_wide,
       tb_ang_eng
   * - 24
     - A range-only job with a read latency of 50 cycles confirms its first
       detection near cycle 130 and scatters samples from cycle 190, while
       the clear of the grid banks runs to cycle 255 and zeroes cells that
       were already written.
     - Medium
     - The first sample is scattered only after both the table load and the
       grid clear are complete.
     - top_ang_latency (reads of 8 to 40 cycles), tb_ang (first sample in
       the cycle after start, table latency 200)
   * - 25
     - With ANG_EN and SNAP_EN, record i waits about 1,000 cycles for its
       angle while snapshot i+1 is written. An SLVERR on snapshot i+1 that
       returns before the OKAY of record i freezes the in-order counter at
       i, where the rule gives i + 1.
     - Medium
     - The write order of release 1.0 is kept. The samples of later
       detections are held in lent banks and written as their snapshot only
       after the previous record is issued.
     - top_ang_errors, tb_pkdet (SLVERR on snapshot j after record j-1
       waited for its angle)
   * - 26
     - A release 1.0 driver with a ring of 128-byte descriptors on a block
       with 256-byte slots has its descriptor 2 run as descriptor 1, and
       descriptor 1 never completes.
     - Medium
     - The ring keeps 128-byte descriptors by default. DESC_SIZE selects 256
       bytes and is written only while the ring is disabled. ANG_EN in a
       128-byte ring fails validation (rule 14).
     - top_ang_formats, top_ang_ring_4k, tb_job
   * - 27
     - Lesser points. Two table entries per 128-bit beat went to one
       single-port bank, which takes two cycles per beat. Steps 2 and 4 read
       the twiddle table in the same cycle. "parity(w)" read as w mod 2 puts
       both butterfly operands in one bank. The accumulator section still
       allowed 16 banks or two-port macros.
     - Low
     - The even and odd entries of a beat go to separate banks, the twiddle
       ROM has two read ports, parity is the XOR of all bits of w, and the
       accumulator is stated as 32 single-port banks as built.
     - tb_ang, tb_ang_eng (bank-conflict assertions), make synth

4. Clutter-map CFAR
===================

The plan for the clutter map (eu_cm, the map prefetch in lent banks, the map
writer and the host rules) was reviewed in the same way, from the
requirements and the plan alone. The reviewer also recomputed the bus load,
the latency that the queue covers, the bank schedule, the 10% cycle target,
the run time of the false-alarm test and the Monte Carlo against the closed
form, and found no fault there. The findings are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 28
     - Slices [0, 294) and [237, 531) of one frame run one after the other
       on the same instance with CM_IN_BASE = CM_OUT_BASE. The first job
       updates cell 260 from μ = 5 to 16.875 (x = 100, W = 3). The second
       job reads 16.875 as μ, its threshold rises from 61 to 207, and a
       detection that a single job over the whole range finds is lost.
     - Medium
     - A map is updated in place only when no other job of the same frame,
       on any instance or the same one, overlaps the computed range.
       Overlapping slices use separate in and out maps. This is a host rule
       of the specification (section 15.6).
     - top_cm_slices (two overlapping slices on separate maps against one
       job over the whole range)
   * - 29
     - eu_pk loads rows D-1, 0, ..., D-1, 0. If the first and last loads
       reach the estimator, eu_cm gives map row 0 to the load of row D-1,
       every row is one off, and at the 33rd row of a D = 32 job the queue
       stays empty and the job hangs.
     - Medium
     - The two neighbour-only loads take no map word. eu_pk does not stream
       them to the estimator.
     - top_cm_d32_peak (D = 32 with peak confirmation on and off, against
       the model, with the cycle watchdog)
   * - 30
     - An in-place CM job is reset at row 100 of 256. Rows 0 to 99 are
       updated and the job has no completion. Software that is not told to
       start again decides those rows against this frame's estimate, and
       with alternating maps the next frame reads rows from two frames back.
     - Low
     - After any CM_EN job that does not complete with OK, a reset
       included, the map is undefined and the next frame of those cells
       runs with CM_INIT (specification section 15.7).
     - top_cm_reset (reset in the middle of a CM job, then a CM_INIT job
       against the model)
   * - 31
     - Instance 2 starts frame f+1 (reads map B, writes map A) while the
       frame-f job of instance 1 still waits behind corner-radar jobs.
       Instance 2 writes the overlap cells of A before instance 1 reads
       them for frame f.
     - Low
     - No job of frame f+1 whose computed range overlaps a job of frame f
       starts before that job completes. This is a host rule of the
       specification.
     - Specification section 15.6 (host rules), top_cm_slices (frames run
       in that order)

5. Clutter-map writer storage
=============================

The change that moves the map writer's beats into lent banks was reviewed in
the same way, from the requirements and the plan alone, with the plan for
Doppler ambiguity resolution. The two findings on the writer are listed
below, and those on ambiguity resolution in section 7.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 32
     - The writer's 1,024 beat flops with their load and read muxes are
       about 500 µm² of eu_cm's 1,877 µm². The update, normalizer,
       multiplier and pipeline need about 1,000 µm² before any storage, so
       1,000 µm² for eu_cm and 1,500 µm² for the feature cannot be met by
       moving the beats into banks alone.
     - High
     - The beats move into banks 26 to 31, and the landing, staging and
       pipeline registers are cut. eu_cm's budget becomes 1,300 µm² and the
       feature's 1,800 µm², taken from the headroom for later features. The
       block limit is unchanged.
     - make synth (eu_cm's own row and the feature's growth)
   * - 33
     - RANGE_START = 301 puts the first word of a row in the upper half of
       the beat at 8·300. The lower half's bank word is never written in
       the job but is read with the beat. The bus is safe because its
       strobes are low, but a RAM word is read before it is written in the
       job, and with ECC the read would report a false error.
     - Low
     - The writer stores only map words, so the empty half of a row-end or
       odd-start beat has no bank word and is never read. Its strobes come
       from the row's word count.
     - tb_cm write_stall_odd with its read-before-write check, the
       read-before-write assertion of eu_cm_wr, eu_loan_check in every
       top-level test, top_cm_stall_rows

6. Pass drain
=============

The finding below was made by reasoning on the RTL after its tests had
passed, not from a failing test, and it is fixed in the RTL. It is listed in
the form of the tables above.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 34
     - eu_job ended the Doppler drain once eu_rd and eu_wr were idle, and
       eu_wr's idle does not count a command that a client holds but has not
       handed over. A half-line still in eu_fft's Doppler-cube writer at
       dop_done would not have held the drain. Its write could then land
       during the range pass, whose snapshot gathers read the Doppler cube,
       or after the completion status, in the next job. No test reaches the
       case, because the writer loads each command in the cycle in which
       the last beat of the one before is taken, so eu_wr stays busy from
       the last line's first command to its last response. In the top-level
       tests run with eu_drain_check, the last Doppler-cube command was
       taken at least 175 cycles before dop_done (top_random_2, where one
       job's last Doppler-cube response was still outstanding at dop_done
       and was covered only by eu_wr's count of outstanding bursts).
     - Low
     - Both drains end only when every unit is idle, as a flush does. eu_fft's
       registered busy_o covers its pipeline, the writer and the writer's
       responses, so it holds the Doppler drain.
     - tb_job (a client keeps its last command for up to 80 cycles after
       dop_done or rng_done while eu_wr is idle), eu_drain_check in every
       top-level test

7. Doppler ambiguity resolution
===============================

The plan for ambiguity resolution (eu_dar, the gather client shared with
eu_det, the fold in the record and in the angle rotation, and the DAR
descriptor words) was reviewed in the same way, from the requirements and
the plan alone. The reviewer also worked the hypothesis arithmetic at its
extremes (the product range, the floor for negative u, the wraps at bin 0
and D_A - 1, the tie order, n in four bits), looked for a deadlock among the
shared gather client, the snapshot holds, the clutter-map writer and eu_wr
with every feature on, and recomputed the 10% range-pass budget and the 90%
resolution test, and found no fault there. The findings are listed below.
A test listed in the known-issues list of the README does not yet show the
fix.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 35
     - D_B = 128, a channel in transmit slot 3 of 12 (F_c = 1024), k_s = 10
       and a true fold of n = +1 (u = 138). eu_ang rotates by
       θ = rhe(10·1024, 10) = 10 where the TDM phase of the true velocity
       needs 138, so the angle is 90° off on slot 3, 180° on slot 6 and
       270° on slot 9. The record carries n = +1 beside an angle computed
       for n = 0, and eu_ang receives the samples before the result exists.
     - High
     - Within a record the DAR reads go before the snapshot reads. With
       DAR_EN and ANG_EN the TDM rotation uses v = k_s + n·D_B (n = 0
       without a hit), in RTL and model (specification section 14.2).
     - top_dar_ang12 (a 12-transmitter job with DAR_EN and ANG_EN, targets
       at folds other than 0, records against the model)
   * - 36
     - Record 9's write is outstanding, record 10's DAR reads are back and
       record 11's first DAR read returns SLVERR. Whether record 10 was
       issued before the error depends on timing, so REC_COUNT is 10 or 11
       and the model cannot give one figure.
     - Medium
     - No change in hardware. REC_COUNT keeps its definition, the records
       in order whose own reads and writes were all acknowledged without
       error, record writes acknowledged during the flush included. The
       specification states the timing dependence (section 11.3), and the
       test checks REC_COUNT against the record writes acknowledged on the
       bus and the model's records up to it.
     - top_dar_err_sweep (an error on a DAR read with record writes
       outstanding, at several placements)
   * - 37
     - D_A = 256, D_B = 64 and T_A/T_B = 9/8 need ρ = 73,728, above
       65,535, and D_A = 512, D_B = 128 with T_A = T_B need 65,536. Both
       passed validation but could not be encoded in a 16-bit ratio.
     - Low
     - DAR_RATIO has 20 bits, six integer and fourteen fraction bits.
       Validation rejects 0 and every value from 2^20 (rule 26).
     - top_dar_validation (rules 23 to 28 at and one past their limits),
       top_dar_ratio (D_A unlike D_B, ρ below and above 2^14, and a job at
       D_A = 512, D_B = 32)

8. Block-floating-point Doppler cube
====================================

The plan for the block-floating-point Doppler cube (the block word, its
encode and decode, the encoders in eu_fft, the writer's beats and the
decoder in eu_det) was reviewed in the same way, from the requirements, the
plan and the specification. The reviewer checked that the word format, the
encode and the decode are defined and cannot overflow for every 16-bit
value and every 32-bit word, that a C model can reproduce them bit for bit,
that blocks stay inside one half-line stream at every D from 32 to 512, that
half-lines are whole 16-byte beats split at 4 KB, that overlapping slices
write identical words, that the power map, the decisions, the records and
REC_COUNT do not change, and that the FFT rate and the area are reachable,
and found no fault there. These checks are covered by tb_bfp (every
exponent, both rounding ties, the saturated mantissa, -32768 and 32767 and
200,000 random blocks against the model's encoder, and the decode of every
exponent code), by top_bfp_d32 to top_bfp_d512 (the Doppler cube at every D
against the model) and by the proofs bfp_expo, bfp_round, bfp_exact and
bfp_decode of make formal (the exponent, the rounding and its error, the
round trip of 7-bit values and the decode of every 32-bit word, for every
input). Mutant M46 (the exponent search of the encoder) is killed by
tb_bfp, and M47 and M48 (the writer's lane registers) by tb_fft. The
cover points of eu_bfp_cov show every exponent from 0 to 9, a clipped
mantissa and the first and last block of a half-line in the words of each
half-line stream of the shared encoder, all hit by the block-floating-point
tests. The findings are listed below. Every test named
in the table passes, apart from the angle figure of bfp_quality_angle, and the
feature's growth in make synth is above its budget. Both are listed among
the README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 30 18

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 38
     - The format gives about 40 dB on Gaussian data, so at 20 dB SNR the
       compression noise is 1% of the thermal noise and u* and v* change
       only at near-ties. The quality target never looked at the Lq words,
       at strong records (40 to 60 dB) where compression noise exceeds
       thermal noise, or at one record inside a whole-cube ratio dominated
       by the strongest cells, and a pooled Gaussian sweep measures only its
       largest level. The targets could not fail.
     - Medium
     - Each figure is judged on its own. Gaussian levels are taken one by
       one. Every record's snapshot error must be at least 30 dB below its
       own snapshot power over scenes from 10 to 60 dB. u* and v* must be
       equal for at least 99% of the records at every level from 10 to
       60 dB, and the Lq differences are reported per level.
     - bfp_quality (the model's quality check per Gaussian level and per
       record, with its record counts) and bfp_quality_angle (the angle
       figure per level)
   * - 39
     - Doppler-only jobs write a compressed cube with DC_RANGE_STRIDE = 2D,
       and a range-only job with SNAP_EN leaves DC_BFP clear. For
       k ≥ D/2 its gather reads 4k ≥ 2D, in line r + 1 or past the end of
       the buffer, where a DECERR ends the job with code AXI. Calling such
       snapshots undefined in a job that completes OK would also break the
       rule that every other byte is as the specification gives it, and
       would take them out of the bit-exact check.
     - Medium
     - The gathers always read the elements that the job's own DC_BFP
       addresses and decode only with DC_BFP, so snapshots follow from
       memory exactly and the model reproduces them. A read error there is
       a gather error. Matching DC_BFP is a host rule for meaningful
       snapshots only (specification section 17.5).
     - top_bfp_mismatch (a range-only job with DC_BFP opposite to that of
       the cube's writer, snapshots and completion against the model),
       top_bfp_mismatch_err (an error response on such a gather), and
       mutant M49 (the DC_BFP choice of the gather element inverted),
       killed in top_bfp_snap
   * - 40
     - With SNAP_EN and without ANG_EN the snapshot hold is not used, so a
       decoder placed in front of the hold would let the gathered beats go
       to eu_wr raw. The same gather client carries eu_dar's power-map
       words, which must not be decoded, and the next record's gather
       commands are issued while a record's data return, so k & 1 cannot be
       taken from the address stage.
     - Medium
     - The decoder sits on the head beat of eu_det's snapshot beat buffer,
       after eu_det_share has routed eu_dar's beats and before the snapshot
       write and eu_det_hold split. k & 1 is taken from the record that
       consumes the beat, which the record queue and the hold's bin queue
       keep in record order.
     - top_bfp_snap (SNAP_EN alone), top_bfp_ang (ANG_EN alone),
       top_bfp_snap_ang (both), top_bfp_dar (with DAR_EN), records at odd
       and even bins against the model, and eu_det's parity and decode
       assertions. The cover points of eu_bfp_cov for the decode of an even
       and an odd bin, with SNAP_EN alone and with ANG_EN, are hit by these
       tests. top_bfp_dar_beats (one channel) hits a DAR beat and a
       snapshot beat in consecutive cycles at the shared gather client, in
       both orders
   * - 41
     - With the block at 38,598.8 µm², the plan's 300 µm² for the feature
       left 1,101 µm² below the 40,000-µm² limit as a reserve for ECC. That
       margin is inside the run-to-run noise of synthesis, while ECC on
       about 70 macros needs far more, and 673 kbit of 32-bit words need
       about 820 kbit with seven check bits, above the 704-kbit limit.
     - Medium
     - The feature's budget is cut to 250 µm², and the plan no longer claims
       a reserve. ECC's own plan must find its area and SRAM.
     - make synth (the feature's growth)
