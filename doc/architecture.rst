.. =============================================================================
.. architecture.rst : Eupen-RSP microarchitecture
.. =============================================================================

###########################
Eupen-RSP microarchitecture
###########################

1. Design
=========

Eupen-RSP is built from thirteen units around two AXI engines. The Doppler
pass streams the cube through the corner turn, the FFT and the channel
integrator, and the range pass streams the power map through the line
buffer, the shared estimator and the peak check. With angle estimation
enabled, eu_ang works on the snapshot that eu_det gathers for each record,
in accumulator banks that eu_nci lends for the range pass. With the clutter
map enabled, eu_cm tests every cell against its history on the way from the
estimator to the threshold. With ambiguity resolution enabled, eu_dar reads
the power map of an earlier job through eu_det's gather client and gives
every record its Doppler fold. With the block-floating-point Doppler cube
selected, eu_fft encodes the Doppler cube two bins to a word and eu_det
decodes the words it gathers. One job runs at a time, and eu_job sequences
its passes. The block has one clock domain at 425 MHz and one asynchronous
active-low reset.

The data flow is shown below.

.. code-block:: text

               APB4 --> eu_job --> irq_o
                          |  shadow config, pass control, flush
      AXI R --> eu_rd --+--> eu_ct --> eu_fft --+--> eu_nci <-----------+
                        |    (window table) ^   |      | line stream    | Doppler
                        |                   |   |      v                | decisions
                        +--> eu_pk --- row stream --> eu_cfe --> eu_thr-+
                        |     ^ |                                  | candidates
                        |     | +<---------------------------------+
                        |     v confirmed detections
                        +--> eu_det <--> eu_ang <-- channel table (eu_rd)
                             ^ |           ^
                  eu_dar <---+ |           +-- accumulator banks lent by eu_nci
                               |
      AXI AW/W/B <-- eu_wr <---+-- Doppler cube (eu_fft), power map (eu_nci),
                                   records and snapshots (eu_det),
                                   completion (eu_job)

The units are listed below.

=======  =====================================================================
Unit     Function
=======  =====================================================================
eu_job   APB4 registers, ring, descriptor fetch and validation, shadow
         configuration, sequencing, abort and flush, completion, interrupt
eu_rd    AXI read engine: 3-D strided fetch, gather, 32 outstanding bursts,
         lane realignment, per-client routing
eu_wr    AXI write engine: per-client bursts, write-data FIFO, 32 outstanding
         bursts, response counting, failing address
eu_ct    Corner-turn buffer of 16 range bins by 512 chirps, single-buffered
         with address rotation
eu_fft   Window multiply, 2-parallel radix-2 FFT of 32 to 512 points,
         per-stage scaling, Doppler-cube writer with block-floating-point
         encoder
eu_nci   Square law, tile accumulator, Doppler CFAR sweep, power-map write-out
eu_cfe   CFAR estimator shared by both passes: window, side sums, sorted
         group-sum lists
eu_thr   Exact threshold compare, edge scale, pass combination, margin
eu_pk    Power-map row fetch, three-row line buffer, estimator feed, 3 by 3
         peak confirmation
eu_det   Reported-range filter, record limit, snapshot gather and decode,
         snapshot hold, record writes
eu_ang   Angle estimation on the gathered snapshots: calibration, TDM
         rotation, scatter, azimuth and elevation FFTs, peak search
eu_cm    Clutter-map CFAR: map prefetch, update and decision of every cell,
         map writer
eu_dar   Doppler ambiguity resolution: hypothesis bins, cell reads through
         eu_det's gather client, scoring, one fold result per record
=======  =====================================================================

2. Unit interfaces
==================

Every unit interface is a valid/ready stream or a command and response pair
of packed structs from eu_pkg. A payload is held stable while valid is high
and ready is low, except that a flush withdraws every waiting payload from
its second cycle. Valids and readies due early in the cycle are not gated by
flush, so a handshake can still happen in the flush's first cycle. It is
void, because both sides give the flush priority over it. No unit starts
new work while flush is high, and a unit must not see flush fall before its
idle output is high.

2.1 Job control
---------------

eu_job broadcasts the shadow configuration and a set of pulses. job_start
clears the per-job counters. win_start asks eu_fft to load the window table
and win_done reports it loaded. dop_start starts eu_ct and eu_nci, and
eu_nci reports dop_done when its last power-map write has been handed to
eu_wr. range_pass is high through the range pass and selects the estimator
source and the parameter set. rng_start starts eu_pk and eu_det, and eu_det
reports rng_done. Between passes and before the completion eu_job waits
until every unit is idle, as at the end of a flush, and eu_wr is idle only
once it has collected every write response. eu_wr's idle alone would not
cover work that a client still holds, such as a half-line of eu_fft's
Doppler-cube writer not yet handed over when eu_nci reports dop_done, or
eu_ang's table read or result when eu_det reports rng_done.

flush is a level. While it is high every unit drops its queued work and
lowers busy_o once idle. eu_rd drains its outstanding reads and discards
their data, and eu_wr completes every burst whose address it issued. eu_job
holds flush until every unit is idle.

2.2 Read engine
---------------

A read client sends a three-dimensional fetch command of 4-byte elements.
Before each burst eu_rd presents a reservation with the number of useful
elements the burst carries, and the client accepts it only when it has room.
Read data is then pushed to the client without back-pressure, so the corner
turn needs no separate read-data FIFO. Each run is fetched with INCR bursts
from the 16-byte aligned address at or below its start, split only at 16
beats and at 4-KB boundaries, and eu_rd drops unused lanes so the client
receives packed elements. In gather mode, elements of consecutive runs are
packed together. Bursts are arbitrated round-robin among clients with a
reserved burst. A FIFO of 32 entries (client, lanes skipped in the first and
last beats, address) routes returning data and names the address of an
error. R beats go straight into the packer, which holds up to three
elements per client. The desc, window and row clients fetch one run and
the gather client walks two dimensions, so their burst generators keep only
the state they use.

Each generator registers the shape of its next burst (the element count and
whether the burst ends its run) when it takes a command and when it issues a
burst, so the reservation and the command ready leave eu_rd from flops and
neither is gated by flush. The flush clears every generator at its first
edge, so the command ready of an idle generator stays high through the
flush. No client presents a command after the flush's first cycle.

=========  ========  ===============================================
Client     Unit      Use
=========  ========  ===============================================
desc       eu_job    Descriptor fetch, 24 elements, or 44 with
                     DESC_SIZE = 256 followed by 4 with DAR_EN
window     eu_fft    Window table, D/2 elements (Doppler pass)
window     eu_ang    Channel table, 2C elements (range pass, ANG_EN)
window     eu_cm     In map, D runs of 2R elements (range pass, CM_EN)
tile       eu_ct     One command per tile row: V bins, D chirps, C channels
row        eu_pk     One command per power-map row, R elements
gather     eu_det    Snapshot gather, one element per channel
gather     eu_dar    DAR cells through eu_det, one element per cell
=========  ========  ===============================================

2.3 Write engine
----------------

A write client sends a command of up to 64 beats and then its beats with
strobes. eu_wr splits a command into bursts of up to 16 beats that never
cross 4 KB, collects each burst in the write-data FIFO and issues its
address only when all its beats are there, so W beats are never held up by
a burst whose data is missing. Bursts are arbitrated round-robin between
clients, and the W beats of a burst go out only after its address is
presented, so a flush can drop the bursts not yet issued. Up to four
complete bursts wait for the address channel, and a FIFO of 32 entries
(client, address, command boundaries) holds the issued bursts until their
responses and names the address of an error. Both engines take their
outstanding depth from the parameter MaxOutstanding, which defaults to the
specification's 32. Each client receives one acknowledgement per command,
in order, once every burst of it has its response. A command cut short by a
flush is never acknowledged, so no client waits for an acknowledgement while
flushing.

2.4 Streams
-----------

The streams between data units carry the types below.

================  ==============  =============================================
Stream            Type            Content
================  ==============  =============================================
eu_ct to eu_fft   fft_in_t        Pairs (bitrev(t), bitrev(t) + D/2) of a line
eu_fft to eu_nci  fft_out_t       Pairs (k, k + D/2) of a line, with the tag
estimator feed    cfe_in_t        Cells in segments, with side and index
eu_cfe to eu_thr  cfe_out_t       Cell under test and statistic Z
eu_thr to eu_nci  dop_dec_t       Doppler decision per bin
eu_thr to eu_pk   cand_t          Candidates and row-end markers
eu_pk to eu_det   det_t           Confirmed detections and the end marker
eu_det to eu_ang  ang_smp_t       Gathered elements, channels in order
eu_ang to eu_det  ang_res_t       Angle result of each record, in order
eu_det to eu_dar  dar_req_t       Cell (k, r) of each record, in order
eu_dar to eu_det  dar_cmd_t       Cell read commands, last marking a record's
                                  final command
eu_det to eu_dar  rd_beat_t       Read beats of eu_dar's commands
eu_dar to eu_det  dar_res_t       Fold result of each record, in order
================  ==============  =============================================

3. Doppler pass
===============

3.1 Fetch and corner turn
-------------------------

The computed range is processed in tile rows of 16 range bins from
range_start, and each tile row in channel order. A tile is one channel of a
tile row, 16 bins by D chirps. The last tile row can hold V < 16 valid
bins. Its absent bins are never fetched, written, read or transformed, and
their corner-turn slots count as free at once.

eu_ct holds 8192 samples. Slots are reused in the order they are freed. The
k-th sample written for a tile goes to the slot that held the k-th sample
read from the tile before it in the same region. Because both the write order
(chirp-major) and the read order (bin-major, in FFT input order) are bit
permutations of the sample index, the slot address of every tile is a bit
permutation of its write index, composed once more at each reuse. At D = 512
one tile fills the buffer. At smaller D the buffer holds 8192/(16·D) regions,
so tile t+1 is written while tile t is read. Storage is 16 banks of 512
samples with an XOR bank function whose columns are distinct and non-zero.
This keeps the four samples of a write beat and the two samples of an FFT
read in different banks under every permutation. A write that meets a read on
a bank waits in a short queue, and the FFT read has priority.

A flush clears the slot credits, the read and write positions and the
output queue of eu_ct in one cycle. eu_ct accepts no reservation while
flush is high, so a reservation that eu_rd still offers in the first cycle
of the flush is never taken.

3.2 FFT
-------

The FFT is a 2-parallel radix-2 decimation-in-time pipeline with a
delay-commutator of 2^s samples between stage s and stage s+1. The input
pair at time t is (A[2t], A[2t+1]) of the specification, which eu_ct
produces by addressing, and the output at time k is (X[k], X[k + D/2]), so
no reorder memory is needed. The twiddles of a stage do not depend on D, so
a smaller FFT uses the leading stages and bypasses the rest. Stages 0 and 1
are multiplier-free. The delays of 8 samples and more (stages 3 to 7) are
held in register-file macros, because a register-file bit costs far less
than a flop with its enable. The shorter delays are flops.

The window table is two register files of D/16 beats, one for the lower
half of the window and one for the upper half, read at the same address so
that one read cycle serves both lanes. The table is fetched as one run of
D/2 elements and each beat is written on arrival, so eu_fft accepts every
reservation at once and the whole table can be in flight. At D = 512 with
200 cycles of read latency the load takes about 275 cycles (make tb_fft).

The saturation count takes three pipeline steps: each source counts its
flags, the sources are added, and the sum is accumulated.

The Doppler-cube writer collects the bins below D/2 and the bins from D/2 as
two streams of beats and writes each half-line as one command. A line
address waits in a FIFO of four entries until its upper command is loaded.
The next command is loaded into the command register in the cycle in which the last
beat of the one before is taken, so the register costs no cycle between
half-lines, and beats are offered only once their command has been taken.
The output register of the buffer RAM holds the beat being offered, and the
last flag of its half-line is stored beside it when the word is read.

With DC_BFP one encoder in the writer serves both half-line streams. The
even bin of each stream waits in a register, the lower block word is formed
in the cycle in which the odd bin is taken, and the upper word in the next
cycle, which never carries an odd bin. The upper odd bin waits meanwhile in
the last upper lane register, which without DC_BFP holds the last upper
sample of a beat, and the upper word of that lane goes straight to the
write port. The words take the place of samples in the same beat
registers, four to a beat, and a half-line is written as D/16 beats, the
upper one D bytes above the line address. The writer checks its room at
the last pair of a beat (k mod 8 = 7) and its buffer is half used. Without
DC_BFP the encoder takes no pair and eu_fft runs cycle for cycle as without
the feature (make tb_fft and make top_perf_aligned give the same logs and
cycle counts as before it).

The first form had one encoder per stream, each holding its own even bin
and forming its word with the odd bin. A form that rounds the odd bin as
it arrives and the even bin in the next cycle halves the rounders of each
encoder, but needs 18 more flops and 36 multiplexers, and gave the same
area. The shared encoder keeps one exponent search and four rounders in
all and adds a 64-bit input multiplexer and three flops. make synth
SYNTH_TOP=eu_fft_dcw gives 769.4 µm² for the writer with the shared
encoder, against 831.5 µm² for the writer and the two encoders before
(693.7 µm² and 68.9 µm² each).

Every eu_fft output to another unit is driven from a register, as listed
below, and only the readies (in_ready_o, win_rsv_ready_o) are combinational.
The window command passes through a register of its own, which adds one
cycle to the table load. The writer decides its room for the next output
pair one cycle ahead, from a counter of the bin at the head of the output
register, because pairs leave in bin order. busy_o is registered from the
next state of every term, so it is high in exactly the cycles in which
eu_fft holds a pair, a line tag, a window load, a Doppler-cube write or its
response, or a saturation not yet in sat_count_o.

=================  ==========================================================
Output             Driven from
=================  ==========================================================
win_cmd_valid_o    Window command register
win_cmd_o          Window command register
win_done_o         Window load flop
out_valid_o        Output register valid, ANDed with the writer's room flop
out_o              Output register (pair, line tag, last) and bin counter
dc_cmd_valid_o     Writer command register
dc_cmd_o           Writer command register
dc_beat_valid_o    Writer beat-valid flop
dc_beat_o          Buffer RAM output register and last-flag flop
in_fire_o          Handshake flop, one cycle after the input handshake
sat_count_o        Saturation accumulator
busy_o             Busy flop
=================  ==========================================================

3.3 Accumulation and Doppler CFAR
---------------------------------

eu_nci adds the square-law power of every output pair into the tile
accumulator (16 by 512 words). The first channel writes and later channels
read, add and write back the pair (k, k + D/2) every cycle. Bit 31 of each
word is kept for the Doppler decision. After the last channel of a tile row
eu_nci streams each valid line to the estimator in circular order and
writes the returned decision into bit 31. It then writes the tile row out
Doppler-major, one command per Doppler bin, starting each bin as soon as the
last line's decision for it is in.

The accumulator holds 512/D tile rows. At D = 512 the sweep and write-out run
between tile rows and stall the FFT for 16·(D + 2W) cycles of sweep plus the
part of the power-map write-out that does not overlap the last line's sweep.
With 32 writes outstanding at 200 cycles of response latency the write-out of
512 bursts takes about 3,300 cycles, so the stall is up to about 1.7% at 192
channels. The measured stall is 7,608 cycles per tile row at W = 8 (make
top_perf_d512). It is less than the 8,448 cycles of the sweep, because
PERF_STALL counts only the cycles in which an FFT output is waiting. At
smaller D the tile row just finished is swept and written out from one
region while the next one accumulates in another. The port
budget per cycle is two reads and two writes for accumulation, with priority,
two reads and one write for the sweep (the power of a cell is read again when
its decision is written) and up to four reads for the write-out. The
accumulator has 32 banks of 256 words, selected by two bits of the tile slot,
the half of the line and two bits of the pair index, which keeps accumulation
free of conflicts.

Every user chooses its banks one cycle ahead and drives mask, rows and write
data from its own registers, so only the one-hot selection among the users
and the loan multiplexer sit in front of the macro pins. The accumulation
decodes its read masks from the input register and its write-back masks from
the stage before the sum, and each write-back follows its read by exactly
three cycles. The sweep and write-out check each choice against the
accumulation's banks of the next cycle and against the choices of the users
ahead of them (flag write, flag read, stream, then write-out), and retry on a
conflict. Read data returns two cycles after the choice, so the stream, flag
and beat queues hold one entry more (5, 3 and 3) to keep one cell and one
beat per cycle.

A flush clears the mask registers of every user, so no bank is requested in
the cycle after a flush. The accumulation's masks of the next cycle are
decoded from its pipeline registers without flush, which keeps flush off the
conflict checks of the sweep and write-out and off the write-out's address
register behind them. In a flush cycle these masks can name banks that will
not be used, and the choices made against them are dropped by the flush.

The flag queue fills only when the flag write loses its bank to the
accumulation in two cycles running while three words are in flight. Only the
write-back of pair p followed by the read of pair p + 4 blocks one bank twice
running, and the flag read two cycles earlier then escapes the read of pair
p + 2 only when that pair belongs to the first channel. The queue can
therefore fill only at the step from channel 0 to channel 1 of a tile row of
1, 5, 9 or 13 lines, while the flags of the row before are written.

4. Range pass
=============

eu_pk reads the power map one Doppler row at a time in the order D-1, 0, 1,
..., D-1, 0 into a three-row line buffer (3 by 1024 words). The first and
last rows are neighbours only. Row k+2 replaces row k-1 once every
candidate of row k has been checked. Each row is streamed to the estimator
under the edge policy: mirrored as one segment, full side alone as three
segments that each refill the estimator.

eu_thr compares each cell with its threshold, combines the range decision
with the Doppler decision from bit 31 and sends candidates to eu_pk through
a FIFO. eu_pk confirms each candidate against its eight neighbours. A full
candidate FIFO stalls only the estimator feed, because the check of row k
needs rows k-1, k and k+1 only. eu_det filters the reported range, numbers
the detections, gathers the snapshots and writes the records.

Because a line-buffer slot is refilled only after the candidates of its
row have been checked, the range pass with PEAK_EN slows as candidates
become dense at long read latencies.

5. CFAR estimator
=================

eu_cfe accepts one cell per cycle. A running sum over n cells forms the
group sums, which pass through a delay line of segments P, G, CUT, G and P.
The segment boundaries give the group sums that enter and leave each side.
CA, GO and SO use sliding side sums. The ordered modes keep n sorted lists,
one per CUT phase modulo n, each with 2P/n group sums, in one array of up
to 128 entries partitioned at run time. Values stay in fixed slots and each
slot carries its rank in its list. The slots written at a step are the ones
whose group sums leave the window, so a removal needs no search, and every
rank moves by at most two, computed from per-entry compares without a
carry chain across the list. Each compare is a borrow chain of majority
gates whose upper half is evaluated for either borrow and then selected,
and a refill clears one fill flag per slot instead of the values.
The update takes one cycle at n = 1.

Each list keeps the sum of its k smallest entries and corrects it at every
step, so no list is summed again per CUT. The correction holds the removed
and inserted entries below rank k and at most two staying entries that
cross rank k, which two 128-way selects supply. OS reads the entry of rank
k through one of the same selects after the CUT's step. Either result is
ready three cycles after the CUT's step.

eu_thr compares x·2^26 with M·Z·2^E exactly, so no scaling of the power
map by a power of two can change a decision. The margin is formed from
leading-one positions and a 32-entry table. Because Lq(x) is at most 7,930
for a 31-bit cell and Lq(M·Z) at most 13,818 for the 54-bit product, the
difference stays within [-15,098, 14,586] for every exponent, so the margin
always fits its 16 bits and the clip of the specification is never needed.
An assertion in eu_thr checks the bound.

6. Budgets
==========

SRAM is counted as the bits of the macros that the RAM wrappers select.
Arrays of 4,096 bits or less are flops, except where an instance asks for a
macro (the FFT delays and window table). The planned stores are listed
below.

=================  ========================  ======
Store              Contents                  kbit
=================  ========================  ======
Corner turn        8192 x 32, banked         256
Tile accumulator   8192 x 32, banked         256
Line buffer        3 x 1024 x 32             96
FFT delay lines    stages 3 to 7, 8 RFs      20.6
Window table       2 x 32 x 128              8.6
Doppler-cube buf   128 x 128                 16
Write-data FIFO    64 x 145, 3 macros        12
CFAR delay line    64 x 110, 2 macros        8
Total                                        673
=================  ========================  ======

The write-data FIFO keeps the strobes and the last flag with each beat, so
it takes three 64 x 64 register-file macros. The FFT delay lines of stages 3
to 5 take two 32 x 46 register files each, stage 6 one 64 x 64 and stage 7
one 128 x 64, and each window half takes three 32 x 46 register files. The
limit is 704 kbit of SRAM and 40,000 square microns of standard cells per
instance, measured by make synth.

The FFT reads a tile in 8·D cycles and a tile row in 8·D·C cycles. For the
256-bin, 128-chirp, 16-channel job a tile row takes 16,384 cycles, and the
sweep and write-out of the previous tile row (about 2,700 cycles) run from
the other accumulator region, so the FFT input rate is bound by memory
latency and stalls, not by the estimator. 32 outstanding reads of 64 useful
bytes carry 2 KB, which sustains 10 bytes per cycle at 200 cycles of
latency against the 8 bytes per cycle the FFT consumes.

A frame of 1,024 bins, 256 chirps and 192 channels split into four
Doppler-only jobs of 256 bins takes 6.3 million cycles per instance, 14.8 ms
at 425 MHz at the full FFT rate and 16.4 ms at 90%. The four range-only
jobs add about 0.2 ms each, plus about 2.8 µs per detection with snapshots.

7. Angle estimation
===================

With ANG_EN the range pass runs section 14 of the specification on every
record. eu_det gathers the C elements of the record's cell as before and
passes each to eu_ang, which returns one result per record in record order.
eu_det holds the record until its result arrives and writes it as 32 bytes.

7.1 Memory on loan
------------------

The tile accumulator of eu_nci is idle for the whole range pass, so all 32
of its banks (LoanBanks) are lent to eu_ang, eu_det and eu_cm while eu_job
holds loan high. No SRAM is added. The loan starts with the range pass of an
ANG_EN or CM_EN job and ends once the pass, or its flush, is over and every
borrower is idle. eu_nci asserts that it makes no access of its own while the
banks are lent. The banks are used as below.

=========  =======  ====================================================
Banks      Owner    Use
=========  =======  ====================================================
0, 1       eu_ang   Calibration words of even and of odd channels
2, 3       eu_ang   Position words of even and of odd channels
4 to 7     eu_ang   Two grid pairs, filled and transformed in turn
8 to 13    eu_ang   Three scratch pairs for the FFT stages and z
14 to 17   eu_det   Snapshot holds, one record each
18 to 25   eu_cm    Clutter-map prefetch queue (section 8.2)
26 to 31   eu_cm    Clutter-map writer's words (section 8.3)
=========  =======  ====================================================

A 128-bit table beat carries two entries, and its four words go to banks 0
to 3 in one cycle. Within a grid or scratch pair, word w = e·A + a lies in
bank parity(w), the XOR of every bit of w, at address w >> 1. The two words
of a butterfly differ in one bit and so always fall in different banks, and
the engine needs no arbitration.

7.2 Input path
--------------

At the start of the range pass eu_ang issues the table read on the window
client and clears all four grid banks. It grants every reservation of the
read at once, because the table banks hold the whole table. No element is
taken before both the load and the clear are complete, whatever the read
latency. Each element is calibrated and rotated by one complex multiplier
of three real products, used twice per element, so the path takes at most
one element every two cycles against about one every five from the gather.
The rotation angle comes from the product k_s·F_c, or v·F_c with the
unfolded bin v of section 9.5, and the twiddle ROM has two read ports, one
giving T' over the full circle for the rotation and one for the engine. The
ROM holds the first 128 entries of the Doppler FFT's table and forms the
rest by quarter turns. An element of an enabled channel inside the grid is
written to the grid pair that the input path owns. Because the
channel-to-cell map is fixed for the job, cells that no channel reaches stay
zero after the clear, and each record rewrites only its own cells.

7.3 Engine
----------

When the last element of a record is scattered, the grid pair passes to the
engine and the input path fills the other pair for the next record. The
engine is one pipelined radix-2 butterfly with the three-multiplier product
and the Doppler FFT's rounding. It runs stage by stage over all rows of the
record, so its pipeline drains once per stage. Stage 0 reads the grid pair
in bit-reversed column order and returns the pair to the input path as soon
as its last read is issued. Later stages go back and forth between scratch
pairs 0 and 1. The last stage issues a butterfly every other cycle so that
two squaring multipliers form the powers of both outputs as they are
written, and the azimuth power P[u] is summed over the rows and searched
for its maximum as it goes. A second pass reads X at u* - 1, u* and u* + 1
in every row, keeps the two neighbour powers, and writes z into scratch
pair 2. The same butterfly then runs the elevation FFT, whose powers are
searched in the same way, and the six Lq values are formed one after
another. A 4 x 64 grid with E = 16 takes about 1,060 cycles and a 4 x 128
grid about 2,220 (make tb_ang_eng).

7.4 Records and snapshots
-------------------------

The write order of release 1.0 is kept: snapshot i, record i, snapshot
i + 1, record i + 1. eu_det_hold splits each gathered beat into elements for
eu_ang and, with SNAP_EN, writes them into the snapshot holds in record
order, one bank per record with element c at address c. The oldest full
hold is read back four words to a beat as that record's snapshot, once the
previous record has been issued, and is freed when its last beat is handed
to eu_wr. A record waits in the record queue, five deep in angle jobs and
two deep otherwise, until its angle result is present, and the result is
taken with the record's second beat. The gather waits only when no hold is
free or eu_ang cannot take an element. Without SNAP_EN the elements go to
eu_ang alone.

8. Clutter-map CFAR
===================

With CM_EN the range pass runs section 15 of the specification. A new unit,
eu_cm (rtl/cm), sits on the cell stream between eu_cfe and eu_thr. It
prefetches the in map into lent accumulator banks, computes the update and
the decision of every cell, passes the decision to eu_thr with the cell, and
collects the updated words in other lent banks until eu_wr takes them. No
SRAM is added.

8.1 Cell stream
---------------

eu_cm takes cfe_out_t cells from eu_cfe and hands thr_in_t to eu_thr, which
adds the clutter-map flag (cmflag) to the cell. Doppler-pass cells, and
every cell of a job without CM_EN, pass through with cmflag low and take no
map word. With CM_INIT the cells take no map word but still produce map
writes. eu_pk does not stream its neighbour-only loads of rows D-1 and 0 to
the estimator, so the cells reach eu_cm as rows 0 to D-1, each once, in the
order of the map. eu_cm holds the stream when the queue has no word or the
writer has no room, which back-pressures eu_cfe as a full candidate FIFO
does.

eu_thr forms the release 1.0 combination as before and then applies
CM_COMB to it and cmflag. The map word is prepared in two register stages
(eu_cm_upd) before its cell arrives. The first finds the leading one of μ
and keeps a 16-bit normalized mantissa with its shift, and the second holds
the 16 x 16 product of the mantissa and M with the shift that aligns it.
The cell then needs the threshold T, the product shifted to 31 bits and held
at 2^31 - 1 when it is larger, one compare (x > T) and the update, one
64-bit add of μ, the complement of μ >> W and x·2^(32-W).

8.2 Prefetch
------------

The in map is read on eu_rd's window client, which eu_fft uses in the
Doppler pass and eu_ang for its channel table at the start of the range
pass. eu_cm owns the client once the range pass has started and the table
load is complete (rd_grant). It sends one command for the whole map: 2R
elements per run from CM_IN_BASE + 8·RANGE_START, D runs at CM_ROW_STRIDE.
The start address is registered when the job starts, so the command port
is driven from flops. The queue accepts a reservation only when it has
credits for the words of the burst, as eu_ct does with its slot credits, so
read data is never refused. No command is sent with CM_INIT.

The queue lives in accumulator banks 18 to 25 (BankCm, CmBanks), lent with
the banks of eu_ang and eu_det. The eight banks of 256 x 32 bits hold 1,024
map words. That covers 200 cycles of read latency at one word per cycle with
room for a whole row in flight. The banks are used as four pairs, the low
bank holding bits 31:0 of a word and the high bank bits 62:32. Word w of the
queue lies in pair w mod 4 at row w div 4, with no gap at row ends, so the
two words of a beat go to neighbouring pairs. Each pair has a 64-bit staging
register that drives its bank write.

A beat of two words is written and one word is read per cycle. The read
wins its pair, and a staged word that meets it is written in the next cycle.
Reads take consecutive words, so a word is held back at most once, and
words from the oldest held one onwards are not readable yet. Every bank
request is driven from eu_cm's own registers, as the bank interface
requires, so a lent bank returns its data in the cycle after the request,
as for the other borrowers.

A word read from the banks enters the first stage of the update pipeline in
the cycle its data is valid, so the queue has no landing register. When the
pipeline cannot take it, the word is dropped with the read issued behind it,
and it is read again from its bank. A word keeps its credit until the
pipeline takes it, so its bank row is not rewritten while it may be read
again.

8.3 Map writer
--------------

eu_nci's power-map client of eu_wr (WrPm) is idle in the range pass and is
switched to eu_cm there. Each row goes out as one run from the 16-byte
aligned address at or below CM_OUT_BASE + k·CM_ROW_STRIDE + 8·RANGE_START,
in commands of four beats, fewer at the row's end or before a 4-KB
boundary. The half beat outside the row at either end carries no strobes.
A cell's word has always left the queue before its update is written, so an
in-place map is read before it is rewritten. The range pass ends only after
every map write is acknowledged, as for every other write.

A command is offered only once all its beats are held in the writer.
eu_wr gives a client its data FIFO for a whole burst, and a burst waiting on
cells that eu_thr cannot take until eu_det has written would never finish.
The writer holds up to eight complete beats and one partial beat, so the
fill goes on while a command waits. Eight beats meet the range-pass figure
of section 8.4, and a deeper buffer would only widen the counters.

The words are held in accumulator banks 26 to 31 (BankCmWr, CmWrBanks),
used as three pairs. The low bank of a pair holds bits 31:0 of a word and
the high bank bits 62:32. Every word takes one slot in arrival order, and
slot s lies in pair s mod 3, at row s div 3 of a ring of 24 slots. A beat
is one or two consecutive slots, so a beat read uses at most two pairs. Only
map words have slots. The empty half of a row-end or odd-start beat is
therefore neither written nor read, and its strobes come from the read
side's count of the row's words. Every bank word that the writer reads has
been written earlier in the job, which a simulation-only shadow of the
written words asserts.

The writer decides the bank requests of the next cycle into its own
registers, with the rules below.

=============  ==============================================================
Request        Rule
=============  ==============================================================
Word write     The word that arrives, always in the next cycle
Beat read      The oldest complete beat not yet read, once an output register
               is free for it, counting the reads in flight, and only when
               the arriving word goes to neither of its pairs
=============  ==============================================================

A single 63-bit data register drives the write data of all three pairs,
because no word waits. A read that meets the arriving word on one of its
pairs waits, and the fill moves to the next pair with every word, so the
read goes within two cycles, which the writer asserts. With one word a
cycle the reads settle into every other cycle, the rate at which beats are
completed. Every slot is written in the cycle after its word arrives, before
any read of it.

Bank data is valid in the cycle after the request and enters the output
registers at the end of that cycle. The head register drives eu_wr's beat
port, and the command comes from registers as well. With two output
registers and three cycles from a read decision to its beat, a command's
beats go out at two in three cycles, above the fill's one beat in two.

The command address is the only address register of the writer. After a
row's last command it steps by the command's beats plus CM_ROW_STRIDE less
the row's beats. A row of even length that starts at an odd bin shares a
beat with the next row when CM_ROW_STRIDE = 8R, so that step falls one beat
short of the command.

The storage of eu_cm is listed below.

==================  ==============  ======================================
Store               Size            Contents
==================  ==============  ======================================
Banks 18 to 25      1,024 words     Prefetch queue
Staging             4 x 64 bits     Map words from eu_rd, one per pair
Pipeline            2 x 63 bits     Copies of μ in stages 2 and 3
Cell register       thr_in_t        Cell to eu_thr
Banks 26 to 31      24 words        Words of the beats held
Word data           63 bits         Word being written
Output registers    2 x 128 bits    Beats read, head beat to eu_wr
==================  ==============  ======================================

A map read or write error ends the job through the usual flush. eu_cm drops
its queue and its pending words on flush, and the loan ends with the range
pass.

8.4 Budgets
-----------

The figures below are the targets of the feature.

============================================  ===================================
Item                                          Target
============================================  ===================================
eu_cm area in make synth                      at most 1,300 µm²
Growth of the block for the feature           at most 1,800 µm²
SRAM added                                    none (banks 18 to 31 on loan)
Bus load per cell in the range pass           12 bytes read, 8 bytes written
Cycles of a 294 x 256 range-only job, OS      at most 10% more with CM_EN than
range CFAR (P = 16, G = 2), no snapshots,     without
and a clutter-map decision that adds no
candidate (as with CM_COMB = 0)
False alarms in 10^6 exponential cells,       60 to 140
CM_COMB = 2, W = 3, α_cm from the model
============================================  ===================================

The cycle figure is taken with the memory model of the requirements, in
which reads return after 120 to 200 cycles and every ready and every valid
that the memory drives is held low with probability 0.1 in each cycle, on
every channel. A clutter-map decision that adds candidates costs cycles
through the candidates (section 4), not through the map, so the target is
set for a decision that adds none.

The false-alarm run uses the memory model's default timing (reads after 30
to 120 cycles, stall probability 0.2), because the decisions do not depend
on bus timing. It starts from a
steady-state map that the model writes into memory and continues with the
RTL's own updates, frame by frame on alternating maps. The model sets α_cm
by Monte Carlo at Pfa = 10^-4 with 100/Pfa trials on a map at steady state,
and checks it against the steady-state closed form of the single-pole
clutter map, Pfa = Π over j ≥ 0 of 1/(1 + α·w·(1-w)^j) with w = 2^-W,
within 10%.

9. Doppler ambiguity resolution
===============================

With DAR_EN the range pass runs section 16 of the specification on every
record. A new unit, eu_dar (rtl/dar), sits beside eu_det, which hands it
the cell of every record. eu_dar reads the cells of each fold hypothesis
from the power map of job A through eu_det's gather client of eu_rd and
returns one result per record, in record order, which eu_det merges into
record word 0. No SRAM is added.

9.1 Ports
---------

The ports of eu_dar are listed below.

=======================  =====  =========  ==================================
Port                     Dir    Type       Function
=======================  =====  =========  ==================================
clk_i                    in     logic      Clock
rst_ni                   in     logic      Asynchronous reset, active low
cfg_i                    in     cfg_t      Shadow configuration, stable
                                           during the job
start_i                  in     logic      One cycle at the start of the
                                           range pass
flush_i                  in     logic      Job flush, as eu_det's
req_valid_i              in     logic      Record cell valid
req_ready_o              out    logic      Record cell ready
req_i                    in     dar_req_t  Doppler bin and absolute range
                                           bin of a record, in record order,
                                           only with DAR_EN
cmd_valid_o              out    logic      Read command valid
cmd_ready_i              in     logic      Read command ready
cmd_o                    out    dar_cmd_t  Gather command, last on the final
                                           command of the record
data_valid_i             in     logic      Beat of one of eu_dar's commands,
                                           taken in the cycle it arrives
data_i                   in     rd_beat_t  Packed elements of that beat
res_valid_o              out    logic      Result valid
res_ready_i              in     logic      Result ready
res_o                    out    dar_res_t  n, DAR_HIT and DAR_MULTI of one
                                           record, in record order
busy_o                   out    logic      Anything queued, in flight or
                                           not yet returned
=======================  =====  =========  ==================================

busy_o is ORed into units_idle of eu_top, so the range-pass drain and a
flush wait for eu_dar as for every other unit.

9.2 Hypothesis pipeline
-----------------------

Record cells wait in a queue of two entries, beside the record being
worked on. eu_dar has no multiplier. For the record it works on, it forms
k_s·ρ by shift and add over eight cycles, and then steps through the
hypotheses in visiting order, adding or subtracting the shifted ρ·D_B for
each, so u_n·ρ = k_s·ρ + n·D_B·ρ is exact without a product per hypothesis.
Only bits 22:0 of u_n·ρ + 2^13 can reach a bin, because D_A is at most 512,
so one 23-bit adder suffices. a_n is the low DAR_LOG2D bits of the sum
shifted by 14. The first bin (a_n - 1) mod D_A shows whether the three bins
wrap past D_A - 1. bin·DAR_ROW_STRIDE is formed by shift and add, one bit a
cycle over nine cycles, and the sum with DAR_PM_BASE and 4r is registered
into the command, so the next hypothesis starts while the command waits.
A hypothesis takes nine cycles, three for each of its single-beat reads,
and one more where its bins wrap, so a record takes 144 cycles at H = 16.
Four result credits hold the read-ahead to four records, so every returned
beat finds a place for its result.

9.3 Commands
------------

Each hypothesis is one gather command of three cells, or two where its bins
wrap, the cells up to bin D_A - 1 first and then those from bin 0. A command
has run_elems = 1, runs1 = its cells, stride1 = DAR_ROW_STRIDE, runs2 = 1 and
gather set, so eu_rd fetches every cell as a single-beat burst and packs the
elements of the command into beats from lane 0. dar_cmd_t.last marks the
final command of a record.

eu_det owns the gather client and serves it in record order: the commands of
record i up to the one marked last, then the snapshot gather of record i
(SNAP_EN or ANG_EN), then record i + 1. eu_rd serves the commands of one
client in order, so eu_det keeps a queue of the owners of the commands it
has issued and routes every reservation and every returned beat to the
owner of its command. It grants the reservations of eu_dar's commands at
once, because eu_dar takes every beat in the cycle it arrives. The queue of
eu_dar holds records ahead of the record writes, so the reads of record
i + 1 start while record i still waits for its data, its snapshot or its
angle, and the read latency of one record overlaps the next.

9.4 Scoring and results
-----------------------

Beats return in command order, so the elements arrive in the order of the
hypotheses and of their cells. Each element is scored as it arrives. Bit 31
is the hit and bits 30:0 the power. The best score so far is replaced only
by a strictly greater one, and a count of the hypotheses with a score,
held at 2, gives DAR_MULTI. After the last beat of the record's last
command the result goes to eu_det through a small result queue, so a
result that eu_det is not ready for never holds up the beats behind it.

9.5 Changes in eu_det, eu_ang and eu_job
----------------------------------------

eu_det hands eu_dar the cell of every record after the reported-range filter
and the record limit, in record order. A record is issued for writing only
once its DAR result, its snapshot and, with ANG_EN, its angle are present,
so the write order of the specification is unchanged. The result is merged
into bits 15:10 of record word 0. With ANG_EN, every sample that eu_det
passes to eu_ang carries the record's n in ang_smp_t.fold. Scoring ends a
few cycles after the last DAR beat of the record, so the first sample of a
record is held until its result is present. Without DAR_EN, fold and the
record bits are 0 and no cycle changes.

eu_ang forms the rotation angle from v = k_s + fold·D_B in place of k_s.
The input path holds v scaled to the largest FFT size, v·2^(9−L), which is
the fold offset placed above k shifted up to nine bits. No adder is needed,
and the angle is always rounded at the same bit of the product with the
12-bit F_c. Only the low 21 bits of that product are built, because no
higher bit reaches the angle modulo 512. The pipeline timing stays as it is.

eu_job decodes CTRL bit 27 and, in a ring of 256-byte descriptors with that
bit set in the first beat, fetches the beat at descriptor + 0xB0 as a second
command of four elements into words 44 to 47 of the raw descriptor. It
applies rules 23 to 28 after rule 22 and reports VERSION 1.3. Without
DAR_EN the descriptor fetch is exactly that of earlier releases.

9.6 Flush and errors
--------------------

A flush empties the record queue, the hypothesis pipeline, the count of
beats still to come and the result queue. eu_det stops routing beats to
eu_dar, and eu_rd discards the data of the outstanding reads. An error
response on a DAR read reaches eu_job through eu_rd as any gather error does,
and the beat carries the error flag. eu_det sees the flag on the beat it
routes to eu_dar and issues no further record until the flush, so a record
whose DAR read failed is never written, as one whose snapshot beat carries
the flag is never written. The record counter of eu_det therefore
keeps counting acknowledged record writes in order and needs no change.

9.7 Budgets
-----------

The figures below are the targets of the feature.

=============================================  ===================================
Item                                           Target
=============================================  ===================================
eu_dar area in make synth                      at most 700 µm²
Growth of the block for the feature            at most 900 µm²
SRAM added                                     none
Range-pass cycles of a 294 x 256 range-only    at most 10% more with DAR_EN at
job, OS range CFAR (P = 16, G = 2), 64         H = 16 than without
targets at random cells, no snapshots
The same job with SNAP_EN at C = 192           measured and reported
Targets given their true fold in the model     at least 90% of those detected
=============================================  ===================================

The cycle figures are taken with the memory model of section 8.4. The fold
figure comes from two generated configurations of one scene with
D_A = D_B = 128, H = 8, ρ placing the hypotheses at least 8 bins apart, and
targets 20 dB above the noise in both configurations at velocities drawn
uniformly within the H folds.

10. Block-floating-point Doppler cube
=====================================

With DC_BFP the Doppler pass stores the Doppler cube in the block format of
section 17 of the specification, two bins to a 32-bit word, and the gathers
of the range pass decode it. The Doppler cube is the largest buffer the
block writes, as large as the input cube, and at two samples per cycle it
is half of the block's write traffic. The feature halves the buffer and its
share of the traffic. The encoder
sits in eu_fft after the point where eu_nci takes its pairs, so the power
map, the decisions and words 0 to 3 of the records do not change. The
decoder sits in eu_det. No SRAM is added.

10.1 Block size
---------------

A block of two bins costs no more bits per value than one of four or eight.
A 64-bit word of four bins or a beat of eight bins still leaves 7 bits per
value once the exponent is paid. The two-bin block has the finest exponent,
and every block lies inside one 4-byte element, so a gather still reads one
element per channel.

10.2 Encoders
-------------

The 2-parallel FFT delivers a line as two half-line streams, bins 0 to
D/2 - 1 and bins D/2 to D - 1, one bin of each per cycle. Both half-lines
start at an even bin, so every block lies in one stream. The block words
are formed in the Doppler-cube writer by one encoder that takes the lower
stream's block in the cycle of its odd bin and the upper stream's in the
next, so each stream yields one word every two cycles at the FFT rate.
The exponent is found from the magnitudes of the four values and the
mantissas are rounded half to even and clipped at 63. The encode and decode
are functions of eu_bfp_pkg (bfp_encode, bfp_decode), used by the encoder
and the decoder alike. Without DC_BFP the writer takes the bins unencoded,
as before.

10.3 Doppler-cube writer
------------------------

The writer packs four words (eight bins) per beat and writes each half-line
as D/16 beats, under the same burst and 4-KB rules as the uncompressed
cube. A line then takes 2D bytes, and its upper half-line starts D bytes
after the line base. D ≥ 32 keeps every half-line to whole beats, and
DC_BASE and both strides are multiples of 16, so every beat is written with
all strobes high, as without DC_BFP. The buffer keeps its size of 128 by
128 bits and is half used with DC_BFP.

10.4 Decoder
------------

With DC_BFP the gather of a record at Doppler bin k reads element k >> 1 of
every channel, at DC_BASE + r·DC_RANGE_STRIDE + 4·(k >> 1) + c·DC_CHAN_STRIDE.
Only the start address of the gather command changes, so eu_rd fetches and
packs the elements as before, four channels to a beat from lane 0. The
elements read are always those that the job's own DC_BFP addresses,
whatever wrote the cube.

The decode, eu_det_bfp, sits on the head beat of the snapshot beat buffer
(eu_det_snap). eu_det_share has already routed eu_dar's power-map beats
elsewhere, so they are never decoded. The snapshot write without ANG_EN and
eu_det_hold, which feeds eu_ang and the snapshot holds, both take the
decoded beat, so every path downstream sees 32-bit samples (I in 15:0, Q in
31:16). All four lanes are decoded with the same bin parity k & 1, because
a beat holds the elements of one record only. Without DC_BFP the beat passes
unchanged and no cycle changes.

The parity is not queued separately. Beats leave the buffer in record
order, and every beat of a record leaves before the first beat of the next
one. The record that owns the head beat is therefore known from the stage
that consumes it, as listed below.

========================  ====================================================
Job                       Owner of the head beat
========================  ====================================================
ANG_EN set                Head of eu_det_hold's queue of Doppler bins, the
                          record being split into angle samples
ANG_EN clear, SNAP_EN     Head of the record queue, the record whose snapshot
                          is being written
========================  ====================================================

A record leaves either queue only after its last beat has left the buffer,
so the parity of every beat still in flight is held in one of them. A flush
empties the buffer and both queues together, so no parity can outlive its
gather. Read errors and aborts therefore need no handling of their own.

10.5 Changes in eu_job
----------------------

eu_job decodes CTRL bit 28 into cfg_t.dc_bfp in both descriptor sizes. The
bit needs no descriptor word and no validation rule, so the fetch and the
validation are those of release 1.3. The completion status is unchanged,
and VERSION reads 1.4.

10.6 Flush and errors
---------------------

An abort or an error flushes the encoder, the writer and the decoder with
the rest of the block. A Doppler-cube write error or a gather error ends the
job with code AXI and its address, as for the uncompressed cube. A gather
that reads outside a compressed cube, because the job's DC_BFP differs from
that of the job that wrote the cube, is an ordinary gather and fails only
where memory returns an error.

10.7 Checks
-----------

The assertions of eu_det below check the gathers against a scoreboard of
their own, which records k & 1 of every gather command as it is issued.

======================  ======================================================
Assertion               Property
======================  ======================================================
gather_address          Every gather command starts at the address of the
                        first paragraph of section 10.4, with and without
                        DC_BFP
parity_has_gather       A beat in the buffer belongs to an issued gather
                        whose last beat has not yet left
parity_held_by_queue    The gathers still open never outnumber the records
                        in the record queue
parity_in_record_order  The parity used on a consumed beat is that of the
                        oldest open gather
parity_drained          No gather is open when the range pass finishes
decode_before_split     Every consumed beat equals bfp_decode of the raw
                        beat with the scoreboard's parity, or the raw beat
                        without DC_BFP
======================  ======================================================

eu_det_bfp also checks that the data pass unchanged without DC_BFP, and
holds the cover points decoded_even and decoded_odd.

The encode and the decode are proved in make formal for every block of four
16-bit values and every 32-bit word. The checker (eu_bfp_sva) calls
bfp_encode and bfp_decode as the Doppler-cube writer and eu_det_bfp do, and compares them
with a reference of its own, written from the range test, the rounding rule
and the decode of the specification. Its properties are listed below, with
e the exponent that bfp_encode writes and v each of the four input values.

================  ============================================================
Assertion         Property
================  ============================================================
bfp_expo_fits     e is 0 to 9, and every v satisfies
                  -64·2^e ≤ v ≤ 64·2^e - 1
bfp_expo_least    For e > 0, at least one v lies outside the range of e - 1
bfp_round_error   Every decoded value is within 2^(e-1) of its v, or its
                  mantissa is 63 and it is within 2^e - 1 of v
bfp_round_even    Every mantissa equals min(rhe(v, e), 63), with rhe formed
                  from q = floor(v / 2^e) and rem = v - q·2^e as section 9 of
                  the specification defines it
bfp_exact         When every v lies from -64 to 63, both decoded samples
                  equal the input samples
bfp_decode_value  For every word and both bins, each part of the decoded
                  sample equals the sign-extended mantissa times
                  2^min(code, 9)
================  ============================================================

The checker has no state, so each proof is decided in one step with every
input free. Undefined constants are turned into free values before the
proof, so a decode that leaves a bit undefined fails bfp_decode_value.
bfp_round_even implies bfp_round_error, and both are kept because the error
bound is the figure that section 17.3 of the specification states. The same
properties run as concurrent assertions in tb_bfp, on every block and word
that it checks against the model. The proofs cover the package functions,
not the even-bin registers of the Doppler-cube writer or the lane wiring of eu_det_bfp,
which tb_fft and the top_bfp tests check against the model.

10.8 Budgets
------------

The figures below are the targets of the feature. Quality is measured in
the model against the uncompressed cube, and each figure is judged on its
own, never pooled over levels or records.

=============================================  ===================================
Item                                           Target
=============================================  ===================================
FFT input rate of the 256 x 128 x 16 job with  at least 90% of two samples per
DC_BFP, read latency 120 to 200 cycles,        cycle
random stalls
Doppler-cube bytes written by that job         exactly half of those without
                                               DC_BFP
Error power of the decoded values, complex     at least 35 dB below their signal
Gaussian lines, each level from σ = 2 to       power at every level
σ = 10,000 LSB alone, at least 10^5 samples
per level
Error power of every record's decoded          at least 30 dB below that record's
snapshot, generator scenes with targets from   own snapshot power
10 to 60 dB SNR, PEAK_EN = 1, at least 1,000
records
u* and v* in angle scenes (C = 192, 12         equal to those of the uncompressed
transmitters, targets from 10 to 60 dB SNR,    cube for at least 99% of the
at least 1,000 records per level)              records at every level
Lq words in the same angle scenes              differences of the six words
                                               reported per level (largest and
                                               mean)
Growth of the block in make synth (encoder,    at most 250 µm²
writer changes, decoder, descriptor bit)
SRAM added                                     none
=============================================  ===================================

The block stays within 40,000 µm² and 704 kbit. The cell headroom left
after the feature is not enough for ECC on every SRAM, and neither is the
SRAM, because the 673 kbit of 32-bit words would need about 820 kbit with
seven check bits per word. ECC's plan has to find both.

The decode adds no flops. eu_det measures 1,698.0 µm² before the change and
1,790.0 µm² after it in make synth SYNTH_TOP=eu_det, so the gathers take
92.0 µm² of the feature's 250 µm². Nearly all of it is the four lane
decoders with their bypass. A version with a queue of parities beside the
gather commands measured 1,789.4 µm², so taking the parity from the
consuming record is chosen for having no state of its own to flush or to
overflow, not for its area.

11. Reference model statistics
==============================

The reference model sets every CFAR multiplier as the Sum-CFAR paper does
("A CFAR Algorithm Based on Summations Processing", section 3). Homogeneous
trials of exponential cells are drawn, 100/Pfa of them at Pfa = 10^-4, and
the multiplier s on the statistic Z is placed so that exactly the fraction
Pfa of the trials gives x > s·Z. Z comes from eu_cfar_stat, the function
that the DPI model uses for the comparison with the RTL. The search, the
closed forms of the CA, GO, SO and OS detectors and the
detection-probability estimate are in dv/model/eu_mc.c, and the programs
below share them.

==============  ==============  ==============================================
Program         Make target     Result
==============  ==============  ==============================================
eu_report       model_report    Report, not a test: the multipliers at N = 32,
                                the Sum_2 scale of the false-alarm test and the
                                paper's N = 32 comparison
stats_alpha     stats_alpha     OS multiplier within 10% of its closed form
stats_compare   stats_compare   Rate of each multiplier on fresh windows, CA
                                detection against its closed form
stats_scale     stats_scale     Sum_2 scale in M and E, 60 to 140 false alarms
                                in 10^6 fresh trials
stats_cm_alpha  stats_cm_alpha  Clutter-map α_cm within 10% of its closed form
                                at W = 1 to 8, the W = 3 scale in M and E, 60
                                to 140 false alarms in 10^6 fresh trials
stats_fft       stats_fft       FFT error power against NumPy
stats_ang       stats_ang       Angle FFT error power at A = 128 against
                                NumPy, peaks and Lq values of whole grids
==============  ==============  ==============================================

A clutter-map trial is one cell against the map word it is decided on.
Each simulated cell starts with CM_INIT and runs 20·2^W frames of
exponential cells through the model's own update before it gives 100
consecutive trials, so 10^6 trials come from 10^4 cells. The steady-state
map that a test writes into memory is built the same way.

The comparison follows section 4 of the paper. Targets are Swerling I, so a
cell under test exceeds a threshold T with probability exp(-T/(μ(1+σ))), and
the detection probability is that value averaged over 200,000 reference
windows. Eight adjacent cells of the window, at a random place, carry
interference at 5 to 25 dB, or at the target's own power. The CFAR loss is
the extra SNR that a detector needs for Pd = 0.5 against CA without
interference. CFAR order 19 is not a multiple of the group size, so the
Sum-n rows of that order use kn = 20, 20 and 24. The report takes about
80 s of CPU time on one core.

The report names the paper's best detector at 15 dB for each CFAR order,
ranks the six detectors of order 19 in the paper's order, and puts the point
where CCA overtakes every Sum-n at order 24 between 15 and 20 dB, where the
paper gives 17 dB. Its losses without interference are within 0.1 dB of the
paper's. Two figures differ. With 15 dB interference, CA is 8.2 dB from the
best detector where the paper gives 5.6 dB. The model's CA loss against CA
without interference is 5.6 dB at 10 dB interference and 9.6 dB at 15 dB,
and the paper does not define its interference power further. Sum_8 at order
19 is 3.8 dB from the best against the paper's 2.2 dB, because the model
uses kn = 24 there. Window lengths 16 and 100 are not computed.
