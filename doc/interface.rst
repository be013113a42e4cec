.. =============================================================================
.. interface.rst : Eupen-RSP interface specification
.. =============================================================================

###################################
Eupen-RSP interface specification
###################################

1. Function
===========

Eupen-RSP turns a range-FFT cube of up to 1,024 range bins, 512 chirps and
256 virtual channels into a windowed Doppler cube, a channel-integrated power
map and a list of CFAR-confirmed detections with optional channel snapshots.
It processes one job at a time. A job is one radar frame, or one range slice
of a frame, and is described by a descriptor in a ring in system memory.

A job has two passes. The Doppler pass reads the cube, multiplies every
(range bin, channel) line by a window, transforms it with a D-point FFT,
writes the Doppler cube, sums the square-law power of all channels into a
power map, runs a circular CFAR along Doppler and writes the power map with
the Doppler decision in bit 31 of each word. The range pass reads the power
map row by row (one Doppler bin at a time), runs a CFAR along range, combines
both decisions, confirms local maxima and writes detection records. A
descriptor selects both passes, the Doppler pass alone or the range pass
alone, in which case the power map is taken from memory. With angle
estimation enabled, the range pass also estimates the azimuth and elevation
of every record from its channel snapshot and writes them with the record
(section 14). With the clutter map enabled, the range pass also tests every
cell against its own background estimate from earlier frames, held in memory,
and writes the updated estimate back (section 15). With Doppler ambiguity
resolution enabled, the range pass tests the fold hypotheses of every record
against the power map of an earlier job with another chirp configuration and
writes the chosen fold with the record (section 16). With the
block-floating-point Doppler cube selected, the Doppler pass stores the
Doppler cube at half its size, two bins to a 32-bit word, and the gathers of
the range pass decode it (section 17).

All coordinates are frame coordinates. The descriptor gives a computed range
[range_start, range_start + range_count) and a reported range inside it.
Instances that work on overlapping slices of one frame therefore write
identical values to the cells they share, and no byte outside the buffers
of section 8, restricted to the computed range, is ever written. Slices
whose reported ranges tile a frame, and whose computed ranges reach W + 1
bins beyond the reported range on each side (W = P + G of the range CFAR)
or to the edge of the frame, give the records of one job over the frame.

2. Ports
========

The block has one clock and one active-low reset. The ports are listed in
the table below. Directions are seen from the block.

=================  =====  =====  ==============================================
Port               Dir    Width  Function
=================  =====  =====  ==============================================
clk_i              in     1      Clock, 425 MHz
rst_ni             in     1      Asynchronous reset, active low, released
                                 synchronously to clk_i
psel_i             in     1      APB4 select
penable_i          in     1      APB4 enable
pwrite_i           in     1      APB4 write
paddr_i            in     12     APB4 byte address
pwdata_i           in     32     APB4 write data
pstrb_i            in     4      APB4 write strobes (ignored, every write is a
                                 full word)
pprot_i            in     3      APB4 protection (ignored)
pready_o           out    1      APB4 ready
prdata_o           out    32     APB4 read data
pslverr_o          out    1      APB4 error, for an offset that is not mapped
awid_o             out    4      AXI write ID, always 0
awaddr_o           out    40     AXI write address, 16-byte aligned
awlen_o            out    8      Beats minus one, 0 to 15
awsize_o           out    3      Always 4 (16 bytes)
awburst_o          out    2      Always INCR (01)
awlock_o           out    1      Always 0
awcache_o          out    4      Always 0011
awprot_o           out    3      Always 000
awqos_o            out    4      Always 0
awregion_o         out    4      Always 0
awvalid_o          out    1      Write address valid
awready_i          in     1      Write address ready
wdata_o            out    128    Write data
wstrb_o            out    16     Write strobes
wlast_o            out    1      Last beat of a burst
wvalid_o           out    1      Write data valid
wready_i           in     1      Write data ready
bid_i              in     4      Write response ID (not checked)
bresp_i            in     2      Write response
bvalid_i           in     1      Write response valid
bready_o           out    1      Write response ready
arid_o             out    4      AXI read ID, always 0
araddr_o           out    40     Read address, 16-byte aligned
arlen_o            out    8      Beats minus one, 0 to 15
arsize_o           out    3      Always 4
arburst_o          out    2      Always INCR
arlock_o           out    1      Always 0
arcache_o          out    4      Always 0011
arprot_o           out    3      Always 000
arqos_o            out    4      Always 0
arregion_o         out    4      Always 0
arvalid_o          out    1      Read address valid
arready_i          in     1      Read address ready
rid_i              in     4      Read ID (not checked)
rdata_i            in     128    Read data
rresp_i            in     2      Read response
rlast_i            in     1      Last beat of a burst
rvalid_i           in     1      Read data valid
rready_o           out    1      Read data ready
irq_o              out    1      Interrupt, active high level
=================  =====  =====  ==============================================

2.1 AXI rules
-------------

Every burst is INCR with 16-byte beats, carries at most 16 beats and never
crosses a 4-KB boundary. One ID is used in each direction, so read data and
write responses return in issue order. At most 32 read bursts and at most 32
write bursts are outstanding. W beats follow the order of their AW requests
and can be presented before the matching AW handshake, as AXI allows. A
response of SLVERR or DECERR is an error. EXOKAY is treated as OKAY. The
block can hold rready_o low for a cycle between beats. bready_o rises at the
first clock edge after reset and then stays high.

2.2 Reset
---------

rst_ni resets all control state. RAM contents are not reset, and no value read
from a RAM is used before it was written within the job. While rst_ni is low no port
accepts or starts a transfer: pready_o, awvalid_o, wvalid_o, bready_o,
arvalid_o and rready_o are low and irq_o is low. Because AXI requires both
ends of an interface to be reset together, rst_ni must be asserted together
with the reset of the AXI subordinate, so that no response to a request
issued before the reset reaches the block after it. An APB access whose
setup phase is in the first cycle after rst_ni rises is served normally.

3. Registers
============

The registers are 32 bits wide at the offsets below. An access to any other
offset reads 0, writes nothing and completes with pslverr_o high. Writes to
read-only registers are ignored without an error. Every access completes
with no wait state. A read returns the value that the register holds in the
setup cycle of the access.

=======  ==============  ======  ==========================================
Offset   Name            Access  Function
=======  ==============  ======  ==========================================
0x000    ID              RO      0x45555250
0x004    VERSION         RO      0x00010004
0x008    CTRL            RW      Enable and abort
0x00C    STATUS          RO      Engine state
0x010    RING_BASE_LO    RW      Ring base address, bits 31:7
0x014    RING_BASE_HI    RW      Ring base address, bits 39:32 in bits 7:0
0x018    RING_SIZE       RW      Number of descriptors in the ring
0x01C    PROD_IDX        RW      Producer index, written by software
0x020    CONS_IDX        RO      Consumer index, advanced by the block
0x024    IRQ_STATUS      W1C     Interrupt causes
0x028    IRQ_ENABLE      RW      Interrupt enables
0x02C    ERR_ADDR_LO     RO      Address of the most recent error response
0x030    ERR_ADDR_HI     RO      Bits 39:32 of that address in bits 7:0
0x034    ERR_INFO        RO      Source and response of that error
0x038    JOB_COUNT       RO      Descriptors completed since reset
0x03C    DESC_SIZE       RW      Bytes per descriptor in the ring
0x040    PERF_SAMPLES    RO      Samples accepted at the FFT input
0x044    PERF_SPAN       RO      Cycles from the first to the last sample
0x048    PERF_STALL      RO      Cycles of the Doppler CFAR stall
0x04C    PERF_JOB        RO      Cycles of the most recent job
=======  ==============  ======  ==========================================

The fields are listed below. Every field not listed reads 0.

=============  ======  =====  ======  ====================================
Register       Bits    Reset  Access  Field
=============  ======  =====  ======  ====================================
VERSION        31:16   1      RO      MAJOR. Release major number
VERSION        15:0    4      RO      MINOR. Release minor number
CTRL           0       0      RW      ENABLE. The block starts descriptors
                                      while it is set.
CTRL           1       0      WO      ABORT. Writing 1 aborts the running
                                      job. Reads 0.
STATUS         0       0      RO      BUSY. A descriptor is being fetched,
                                      run or completed.
STATUS         1       0      RO      PENDING. PROD_IDX differs from
                                      CONS_IDX.
STATUS         2       0      RO      FLUSHING. A job is being ended early.
RING_BASE_LO   31:7    0      RW      Ring base bits 31:7 (128-byte aligned)
RING_BASE_HI   7:0     0      RW      Ring base bits 39:32
RING_SIZE      12:0    0      RW      Descriptors in the ring, 2 to 4096
PROD_IDX       11:0    0      RW      Index of the next free slot
CONS_IDX       11:0    0      RO      Index of the next descriptor to run
IRQ_STATUS     0       0      W1C     DONE. A descriptor with IRQ_EN set
                                      completed.
IRQ_STATUS     1       0      W1C     JOB_ERR. A descriptor completed with
                                      a code other than OK.
IRQ_STATUS     2       0      W1C     FETCH_ERR. A descriptor fetch
                                      received an error response.
IRQ_STATUS     3       0      W1C     CPL_ERR. A completion write received
                                      an error response.
IRQ_STATUS     4       0      W1C     PROD_ERR. PROD_IDX was written with a
                                      value not below RING_SIZE.
IRQ_ENABLE     4:0     0      RW      One enable per IRQ_STATUS bit
ERR_ADDR_LO    31:0    0      RO      Address bits 31:0 of the error
ERR_ADDR_HI    7:0     0      RO      Address bits 39:32 of the error
ERR_INFO       1:0     0      RO      Response (2 SLVERR, 3 DECERR)
ERR_INFO       6:4     0      RO      Source: 0 descriptor fetch, 1 data
                                      read, 2 data write, 3 completion write
ERR_INFO       8       0      RO      VALID. Set by the first error after
                                      reset.
JOB_COUNT      31:0    0      RO      Completions, wrapping
DESC_SIZE      8:0     128    RW      Descriptor size in bytes, 128 or
                                      256 (section 5)
PERF_SAMPLES   31:0    0      RO      See section 13
PERF_SPAN      31:0    0      RO      See section 13
PERF_STALL     31:0    0      RO      See section 13
PERF_JOB       31:0    0      RO      See section 13
=============  ======  =====  ======  ====================================

irq_o is high while any IRQ_STATUS bit and its IRQ_ENABLE bit are both set.
The ERR registers always hold the most recent error response of any source.
The address reported for a read error is the 16-byte aligned address of the
first beat that returned the error. The address reported for a write error
is the AWADDR of the burst whose response was the error.

3.1 Requests that meet
----------------------

The outcome wherever two requests meet on one register or resource is given
below.

=====================================================  ==========================================
Case                                                   Outcome
=====================================================  ==========================================
PROD_IDX written while a descriptor is fetched or run  The running descriptor is not affected.
                                                       The block compares PROD_IDX with CONS_IDX
                                                       again after each completion.
PROD_IDX written with a value of RING_SIZE or more     The write is ignored and PROD_ERR is set.
RING_BASE or RING_SIZE written while ENABLE or BUSY    The write is ignored.
RING_SIZE written while neither ENABLE nor BUSY        RING_SIZE takes the value, and PROD_IDX
                                                       and CONS_IDX are cleared. A value outside
                                                       2 to 4096 is ignored.
DESC_SIZE written while ENABLE or BUSY                 The write is ignored.
DESC_SIZE written while neither ENABLE nor BUSY        DESC_SIZE takes the value if it is 128 or
                                                       256. Any other value is ignored. PROD_IDX
                                                       and CONS_IDX are not changed.
ENABLE cleared while BUSY                              The running descriptor completes normally.
                                                       No further descriptor is started.
ABORT and ENABLE cleared in one write while BUSY       The job ends as for ABORT, and no further
                                                       descriptor starts.
ABORT written while not BUSY                           No effect.
ABORT written during the fetch or validation           No flush is needed. The descriptor
                                                       completes with CONFIG if it fails
                                                       validation, otherwise with ABORTED, and
                                                       makes no data access.
ABORT written after the completion write is issued     No effect. The descriptor completes with
                                                       the code it already had. The write is
                                                       issued up to four cycles before its
                                                       address or first data beat is presented,
                                                       so an ABORT whose APB handshake falls in
                                                       those four cycles can go either way. One
                                                       that falls earlier ends the job with
                                                       ABORTED, or AXI after an error.
ABORT written again during a flush                     No effect.
Hardware sets an IRQ_STATUS bit in the cycle that      The bit stays set.
software clears it
Descriptor changed in memory while it runs             No effect, except that the block
                                                       overwrites its status words at the end.
A clutter-map word read and rewritten by one job       The read data of the word is received
(CM_IN_BASE = CM_OUT_BASE)                             before the write burst of its updated word
                                                       is issued.
Channel-table read and clutter-map read of one range   Every burst of the table read is issued
pass                                                   before the first burst of the map read.
Clutter-map reads and power-map reads of one range     The order is free.
pass
Clutter-map writes and record or snapshot writes       The order is free.
DAR reads and the gather of the same record            Every DAR read burst of the record is
                                                       issued before the first gather burst of
                                                       the record.
DAR reads among themselves, and against the            The order is free.
power-map, clutter-map and channel-table reads and
the gathers of other records
DAR reads and record, snapshot or clutter-map writes   The order is free. The host rules of
                                                       section 16.5 keep them on different
                                                       addresses.
=====================================================  ==========================================

The values of RING_SIZE, PROD_IDX and DESC_SIZE in the table are those of
the whole 32-bit word written, so 0x10002 is no legal RING_SIZE.

4. Descriptor ring
==================

The ring is an array of RING_SIZE descriptors of DESC_SIZE bytes at
RING_BASE. DESC_SIZE is 128 after reset, so software written for 128-byte
descriptors runs unchanged. Software fills descriptors, then writes PROD_IDX
with the index of the slot after the last filled one, modulo RING_SIZE. The
ring holds at most RING_SIZE - 1 pending descriptors. While ENABLE is set and
PROD_IDX differs from CONS_IDX, the block runs the descriptor at
RING_BASE + DESC_SIZE·CONS_IDX.

A descriptor is handled in these steps:

1. The first 96 bytes are fetched as one burst of six beats, or with
   DESC_SIZE = 256 the first 176 bytes as one run of eleven beats. That run
   is one burst, split in two only where it crosses a 4-KB boundary, which
   happens when RING_BASE is not a multiple of 256. With DESC_SIZE = 256 and
   DAR_EN set in the CTRL word of that run, the 16 bytes at offset 0xB0
   follow as a second burst of one beat. Without DAR_EN they are not
   fetched and the run is the whole fetch. An error response on any beat of
   the fetch is a descriptor fetch error (section 12). After an error
   response on a beat of the first run, the 16 bytes at 0xB0 are not read,
   whatever the CTRL word holds, and the descriptor completes with code AXI
   and the address of the first failing beat of the run. Where the run is
   split, whether its second burst is issued after an error on the first is
   free.
2. The fields are validated (section 6). A descriptor that fails is not run.
3. The configuration is latched for the job. Per-job counters are cleared.
4. If the Doppler pass is selected, the window table is read, then the
   Doppler pass runs and every write of it is acknowledged.
5. If the range pass is selected, it runs and every write of it is
   acknowledged. With ANG_EN it includes the channel-table read and the angle
   estimation of every record (section 14), with CM_EN the clutter-map
   reads and writes (section 15), and with DAR_EN the reads of the power map
   of an earlier job (section 16).
6. The 32-byte completion status (section 7) is written at descriptor offset
   0x60 as one burst of two beats, and its response is awaited.
7. CONS_IDX advances by one, modulo RING_SIZE. JOB_COUNT increments. The
   interrupt causes of the descriptor are set in IRQ_STATUS in the same
   cycle.

Jobs never overlap, so every write of a job is in memory before its
completion status is written and before the next descriptor is fetched.

5. Descriptor layout
====================

A 128-byte descriptor is 24 words of configuration followed by 8 words of
status. A 256-byte descriptor holds the same 32 words in its first half and
further configuration words from offset 0x80, which the block reads only
with DESC_SIZE = 256. Of these, the words from 0xB0 to 0xBC are read only
when DAR_EN is also set, and the words from 0xC0 are never read. Reserved
bits are ignored and should be written as 0, except that ANG_EN, CM_EN and
DAR_EN are checked in both sizes (rules 14, 18 and 23). DC_BFP needs no
word of its own and takes effect in both sizes. The words are listed below.

======  =================  =============================================
Offset  Word               Fields
======  =================  =============================================
0x00    CTRL               PASS 1:0, IRQ_EN 2, SNAP_EN 3, PEAK_EN 4,
                           EDGE 5, COMBINE 7:6, FFT_LOG2 11:8,
                           NCI_SHIFT 20:16, ANG_EN 24, CM_EN 25,
                           CM_INIT 26, DAR_EN 27, DC_BFP 28
0x04    GEOM               CHANNELS 8:0, STAGE_SCALE 24:16
0x08    RANGE              RANGE_START 9:0, RANGE_COUNT 26:16
0x0C    REPORT             REP_START 9:0, REP_COUNT 26:16
0x10    REC_LIMIT          REC_LIMIT 19:0
0x14    DCFAR              Doppler CFAR: P 6:0, G 11:8, NLOG2 13:12,
                           MODE 18:16, K 27:20
0x18    DSCALE             Doppler scale: M 15:0, E 20:16
0x1C    RCFAR              Range CFAR, laid out as DCFAR
0x20    RSCALE             Range two-sided scale: M 15:0, E 20:16
0x24    RESCALE            Range edge scale: M 15:0, E 20:16, KE 30:24
0x28    BASE_HI0           Bits 39:32 of CUBE_BASE 7:0, DC_BASE 15:8,
                           PM_BASE 23:16, REC_BASE 31:24
0x2C    BASE_HI1           Bits 39:32 of SNAP_BASE 7:0, WIN_BASE 15:8
0x30    CUBE_BASE          Cube base, bits 31:0
0x34    CUBE_CHIRP_STRIDE  Bytes between chirps of the cube
0x38    CUBE_CHAN_STRIDE   Bytes between channels of the cube
0x3C    DC_BASE            Doppler cube base, bits 31:0
0x40    DC_RANGE_STRIDE    Bytes between range bins of the Doppler cube
0x44    DC_CHAN_STRIDE     Bytes between channels of the Doppler cube
0x48    PM_BASE            Power map base, bits 31:0
0x4C    PM_ROW_STRIDE      Bytes between Doppler rows of the power map
0x50    REC_BASE           Record buffer base, bits 31:0
0x54    SNAP_BASE          Snapshot buffer base, bits 31:0
0x58    SNAP_STRIDE        Bytes between snapshots
0x5C    WIN_BASE           Window table base, bits 31:0
0x60    STATUS             Written by the block (section 7)
0x80    ANG                A_LOG2 2:0, ROWS 8:4, E_LOG2 14:12,
                           AZ_SCALE 22:16, EL_SCALE 28:24
0x84    TBL_BASE           Channel table base, bits 31:0
0x88    TBL_BASE_HI        Channel table base bits 39:32 in 7:0
0x8C    reserved           Read by the block, ignored
0x90    CM                 CM_WLOG2 3:0, CM_COMB 9:8
0x94    CM_SCALE           Clutter-map scale: M 15:0, E 20:16
0x98    CM_IN_BASE         Base of the map read, bits 31:0
0x9C    CM_OUT_BASE        Base of the map written, bits 31:0
0xA0    CM_BASE_HI         Bits 39:32 of CM_IN_BASE 7:0,
                           CM_OUT_BASE 15:8
0xA4    CM_ROW_STRIDE      Bytes between Doppler rows of both maps
0xA8    reserved           Read by the block, ignored
0xAC    reserved           Read by the block, ignored
0xB0    DAR                DAR_FOLDS 2:0, DAR_LOG2D 11:8, bits 39:32 of
                           DAR_PM_BASE 23:16
0xB4    DAR_RATIO          DAR_RATIO, the whole word
0xB8    DAR_PM_BASE        Base of the power map of job A, bits 31:0
0xBC    DAR_ROW_STRIDE     Bytes between Doppler rows of the power map of
                           job A
======  =================  =============================================

The meaning and legal values of the fields are given below.

==============  ===========================================================
Field           Meaning
==============  ===========================================================
PASS            1 Doppler pass only, 2 range pass only, 3 both
IRQ_EN          Set IRQ_STATUS.DONE when this descriptor completes
SNAP_EN         Gather a channel snapshot for every record
PEAK_EN         Confirm candidates as 3 by 3 local maxima (section 11.1)
EDGE            Range-edge policy: 0 mirrored, 1 full side alone
COMBINE         0 AND, 1 OR, 2 Doppler decision only, 3 range decision only
FFT_LOG2        log2 of the FFT size D (5 to 9). The chirp count equals D.
NCI_SHIFT       Right shift of the square-law power, 0 to 31
CHANNELS        Virtual channels C, 1 to 256
STAGE_SCALE     Bit s halves the output of FFT stage s (section 9.2)
RANGE_START     First computed range bin
RANGE_COUNT     Computed range bins R, 1 to 1024, RANGE_START + R at most 1024
REP_START       First reported range bin
REP_COUNT       Reported range bins, 0 to R
REC_LIMIT       Maximum number of records written by the job
P               Reference cells per side, 2 to 64
G               Guard cells per side, 0 to 8
NLOG2           log2 of the group size n for Sum-n (0 to 3)
MODE            0 CA, 1 GO, 2 SO, 3 OS, 4 censored mean (CM), 5 Sum-n (SUM)
K               Rank k for OS, CM and SUM
M, E            Threshold scale M·2^(E-26), M unsigned 16 bits, E 0 to 31
KE              Rank at a one-sided range edge for OS, CM and SUM
ANG_EN          Estimate azimuth and elevation for every record (section 14)
A_LOG2          log2 of the azimuth columns A of the channel grid (3 to 7)
ROWS            Elevation rows of the channel grid (1 to 16)
E_LOG2          log2 of the elevation FFT size E (0 to 5). E = 1 turns the
                elevation FFT off.
AZ_SCALE        Bit s halves the output of azimuth FFT stage s
EL_SCALE        Bit s halves the output of elevation FFT stage s
TBL_BASE        Channel table base (section 8)
CM_EN           Clutter-map test in the range pass (section 15)
CM_INIT         Start the clutter map from the powers of this frame. The in
                map is not read.
CM_WLOG2        Update shift W of the clutter map (1 to 8)
CM_COMB         0 AND, 1 OR, 2 clutter-map decision alone (section 15.4)
CM_IN_BASE      Base of the clutter map read by the job (in map)
CM_OUT_BASE     Base of the clutter map written by the job (out map)
CM_ROW_STRIDE   Bytes between Doppler rows, the same for both maps
DAR_EN          Resolve the Doppler fold of every record against the power
                map of job A (section 16)
DAR_FOLDS       log2 of the number of fold hypotheses H (1 to 4)
DAR_LOG2D       log2 of the FFT size D_A of job A (5 to 9)
DAR_RATIO       ρ, the width of a Doppler bin of this job in bins of job A,
                unsigned with 14 fraction bits (1 to 2^20 - 1)
DAR_PM_BASE     Base of the power map of job A
DAR_ROW_STRIDE  Bytes between Doppler rows of the power map of job A
DC_BFP          Store the Doppler cube in block floating point and decode
                the gathered words (section 17)
==============  ===========================================================

6. Validation
=============

A descriptor is checked against the rules below, in the order given. The
first rule that fails ends the descriptor with code CONFIG and the rule
number in the status word. Such a descriptor makes no data access, so its
only bus traffic is its fetch and its completion write. Rules on the Doppler
CFAR apply only when the Doppler pass is selected, rules on the range CFAR
only when the range pass is selected. D = 2^FFT_LOG2, R = RANGE_COUNT and,
for each pass, W = P + G.

====  ==========================================================================
Rule  Condition for acceptance
====  ==========================================================================
1     PASS is not 0
2     FFT_LOG2 is 5 to 9
3     CHANNELS is 1 to 256
4     RANGE_COUNT is 1 to 1024 and RANGE_START + RANGE_COUNT is at most 1024
5     REP_START ≥ RANGE_START and REP_START + REP_COUNT ≤ RANGE_START + R
6     CUBE_BASE, CUBE_CHIRP_STRIDE and CUBE_CHAN_STRIDE are multiples of 4.
      DC_BASE, DC_RANGE_STRIDE, DC_CHAN_STRIDE, PM_BASE, PM_ROW_STRIDE,
      REC_BASE, SNAP_BASE, SNAP_STRIDE and WIN_BASE are multiples of 16
7     Doppler CFAR: P is 2 to 64, G is 0 to 8, MODE is 0 to 5, and for SUM
      n divides P
8     Doppler CFAR: 2W + 1 ≤ D
9     Doppler CFAR: for OS and CM 1 ≤ K ≤ 2P, for SUM 1 ≤ K ≤ 2P/n
10    Range CFAR: P is 2 to 64, G is 0 to 8, MODE is 0 to 5, and for SUM n
      divides P
11    Range CFAR: R ≥ 2W + 1
12    Range CFAR: for OS and CM 1 ≤ K ≤ 2P, for SUM 1 ≤ K ≤ 2P/n
13    Range CFAR with EDGE = 1: for OS and CM 1 ≤ KE ≤ P, for SUM
      1 ≤ KE ≤ P/n
14    ANG_EN = 0, or DESC_SIZE = 256
15    ANG_EN = 0, or PASS is 2 or 3
16    With ANG_EN: A_LOG2 is 3 to 7, ROWS is 1 to 16, ROWS·2^A_LOG2 ≤ 512,
      E_LOG2 is 0 to 5, and 2^E_LOG2 ≥ ROWS unless E_LOG2 = 0
17    With ANG_EN: TBL_BASE is a multiple of 16
18    CM_EN = 0, or DESC_SIZE = 256
19    CM_EN = 0, or PASS is 2 or 3
20    With CM_EN: CM_WLOG2 is 1 to 8 and CM_COMB is 0 to 2
21    With CM_EN: CM_IN_BASE, CM_OUT_BASE and CM_ROW_STRIDE are multiples of
      16
22    With CM_EN: CM_ROW_STRIDE ≥ 8·R
23    DAR_EN = 0, or DESC_SIZE = 256
24    DAR_EN = 0, or PASS is 2 or 3
25    With DAR_EN: DAR_FOLDS is 1 to 4
26    With DAR_EN: DAR_RATIO, the whole 32-bit word, is 1 to 2^20 - 1
27    With DAR_EN: DAR_LOG2D is 5 to 9
28    With DAR_EN: DAR_PM_BASE and DAR_ROW_STRIDE are multiples of 16
====  ==========================================================================

K and KE are not used in CA, GO and SO, and NLOG2 is used only in SUM. OS
and CM always work on single cells. Rule 26 looks at the whole word, so a
ratio of 0x00100000 fails. Without DAR_EN the words from 0xB0 are not read,
and rules 25 to 28 are not applied.

7. Completion status
====================

The block writes eight words at descriptor offset 0x60 when the descriptor
ends, in one burst of two beats. The words are listed below.

======  ===============  ======================================================
Offset  Word             Fields
======  ===============  ======================================================
0x60    CPL              CODE 7:0, OVERFLOW 8, RULE 23:16, DONE 31 (always 1)
0x64    REC_COUNT        Records counted (section 11.3)
0x68    DROPPED          Detections dropped at the record limit, saturating
0x6C    FFT_SAT          FFT and window saturations, saturating (section 9)
0x70    NCI_SAT          Accumulator saturations, saturating (section 9.4)
0x74    ERR_ADDR         Failing address bits 31:0
0x78    ERR_INFO         Failing address bits 39:32 in 7:0, write 8,
                         response 10:9
0x7C    ANG_SAT          Angle saturations, saturating (section 14). 0 without
                         ANG_EN.
======  ===============  ======================================================

The codes are listed below.

====  ========  ============================================================
Code  Name      Meaning
====  ========  ============================================================
1     OK        The job ran to the end.
2     CONFIG    Validation failed. RULE gives the rule.
3     AXI       An error response was received. ERR_ADDR and ERR_INFO name
                the first one.
4     ABORTED   Software aborted the job.
====  ========  ============================================================

The counts are those of the job up to its end. For a descriptor that ended
before its job started (CONFIG, a fetch error, or an abort during the fetch
or validation) they are 0, and RULE is 0 unless the code is CONFIG. For
ABORTED and AXI the counts and OVERFLOW depend on timing, except that
REC_COUNT still obeys section 11.3. ERR_ADDR and ERR_INFO are 0 unless the
code is AXI.

After an ABORTED or AXI completion, the Doppler cube and the power map of
the computed range are undefined if the job ended before its Doppler pass
finished, and records and snapshots beyond REC_COUNT are undefined. The
clutter maps of a CM_EN job are undefined as section 15.7 gives. Every other
byte of memory is as the specification gives it.

8. Memory formats
=================

Every sample is a 32-bit element with I in bits 15:0 and Q in bits 31:16,
both two's complement. With DC_BFP the Doppler cube holds instead one
32-bit block word for each two bins (section 17.1). Little-endian byte order
is used throughout. The buffers of a job are listed below, with r an
absolute range bin, m a chirp, k a Doppler bin and c a channel.

===============  ============================================================  ==============
Buffer           Address of one element                                        Access
===============  ============================================================  ==============
Cube             CUBE_BASE + c·CUBE_CHAN_STRIDE + m·CUBE_CHIRP_STRIDE + 4r     read
Window table     WIN_BASE + 2m, 16-bit unsigned, 1.0 is 32768                  read
Doppler cube     DC_BASE + c·DC_CHAN_STRIDE + r·DC_RANGE_STRIDE + 4k           write, gather
BFP cube         DC_BASE + c·DC_CHAN_STRIDE + r·DC_RANGE_STRIDE + 4·(k >> 1)   write, gather
Power map        PM_BASE + k·PM_ROW_STRIDE + 4r                                write or read
Records          REC_BASE + 16·i for record i, REC_BASE + 32·i with ANG_EN     write
Snapshots        SNAP_BASE + i·SNAP_STRIDE + 4c for record i                   write
Channel table    TBL_BASE + 8c, two words per channel                          read
Clutter map in   CM_IN_BASE + k·CM_ROW_STRIDE + 8r, one 64-bit word            read
Clutter map out  CM_OUT_BASE + k·CM_ROW_STRIDE + 8r, one 64-bit word           write
Power map of A   DAR_PM_BASE + b·DAR_ROW_STRIDE + 4r, b a Doppler bin of A     read
===============  ============================================================  ==============

The Doppler cube of a job with DC_BFP is the BFP cube, whose word holds bins
k and k XOR 1.

The cells read with DAR_EN are addressed modulo 2^40 (section 16.2). Every
other buffer of a job lies below 2^40.

The Doppler pass reads the cube only for r in the computed range, m from 0
to D-1 and c from 0 to C-1, and writes the Doppler cube and the power map
only for r in the computed range. A line of the Doppler cube takes 4D bytes,
or 2D bytes with DC_BFP, and no byte outside them is written. The power-map
word is the accumulated power in bits 30:0 and the Doppler decision in bit
31. The range pass reads the power map for the computed range and every
Doppler bin, and reads the Doppler cube only for the gathers of SNAP_EN and
ANG_EN. With ANG_EN it also reads the channel table once. With CM_EN it
reads the in map, except with CM_INIT, and writes the out map, both for the
computed range and every Doppler bin (section 15.1). With DAR_EN it reads
cells of the power map of an earlier job A (section 16.2). Bytes of a
partial beat outside the computed range are written with their strobes low.

A record is 16 bytes, or 32 bytes with ANG_EN, laid out as below.

======  =====  ==========================================================
Word    Bits   Field
======  =====  ==========================================================
0       9:0    Range bin r (absolute)
0       13:10  Fold n, two's complement (DAR_EN only)
0       14     DAR_HIT (DAR_EN only)
0       15     DAR_MULTI (DAR_EN only)
0       24:16  Doppler bin k
0       28     Doppler decision (bit 31 of the power-map word)
0       29     Range decision
0       30     One-sided range edge (EDGE = 1 only)
0       31     Snapshot written
1       30:0   Power x
2       31:0   Noise statistic Z, bits 31:0
3       5:0    Noise statistic Z, bits 37:32
3       31:16  Threshold margin (section 10.6)
4       6:0    Azimuth bin u* (ANG_EN only, words 4 to 7)
4       20:16  Elevation bin v*
4       31     ANG_VALID. P[u*] is not 0.
5       15:0   Lq(P[u* - 1])
5       31:16  Lq(P[u*])
6       15:0   Lq(P[u* + 1])
6       31:16  Lq(Q[v* - 1])
7       15:0   Lq(Q[v*])
7       31:16  Lq(Q[v* + 1])
======  =====  ==========================================================

The fold result is defined in section 16 and the angle words in section 14.

A snapshot holds the C samples of the record's cell, channel 0 first,
gathered from the Doppler cube in memory. With DC_BFP each is the sample
decoded from the block word that was read (section 17.3), so a snapshot
keeps 4 bytes per channel. The last beat of a snapshot is written with the
strobes of its valid elements only. With SNAP_STRIDE below 4·C a later
snapshot overwrites the bytes it shares with an earlier one, and after an
ABORTED or AXI completion each shared byte holds that of either snapshot.

The channel table has one entry of two words for each channel c, 0 to C-1,
laid out as below.

======  =====  ==========================================================
Word    Bits   Field
======  =====  ==========================================================
0       15:0   Calibration g_c, I part, Q1.15 two's complement
0       31:16  Calibration g_c, Q part
1       6:0    COL. Azimuth column of the channel in the grid
1       11:8   ROW. Elevation row of the channel in the grid
1       15     EN. The channel takes part in angle estimation
1       27:16  F_c. TDM phase fraction, 4096·t_c/N_tx for transmit slot t_c
======  =====  ==========================================================

9. Doppler pass arithmetic
==========================

The arithmetic below is exact. The reference model must reproduce it bit
for bit.

Rounding is round half to even. For an integer v and a shift n ≥ 1, let
q = floor(v / 2^n) and rem = v - q·2^n. The result is q + 1 when rem is
greater than 2^(n-1), or when rem equals 2^(n-1) and q is odd. Otherwise it
is q. A shift of 0 returns v. sat16(v) clips v to [-32768, 32767], and each
clip of a real value (I or Q) increments the FFT saturation count.

9.1 Window
----------

For the line of range bin r and channel c, the input sample of chirp m is
x[m]. Both of its parts are multiplied by the window coefficient w[m] and
rounded: a = sat16(rhe(x·w[m], 15)). With w[m] = 32768 the sample passes
unchanged.

The D coefficients are read once per job as one run of D/2 elements from
WIN_BASE, with every burst of it allowed in flight. At D = 512, with a fixed
read latency of 200 cycles and no stalls, the last data beat of the run
returns within 600 cycles of its first read address.

9.2 FFT
-------

The FFT is a radix-2 decimation-in-time transform with D = 2^L points,
L = FFT_LOG2, computed in place on an array A:

1. A[p] = windowed x[bitrev_L(p)] for p = 0 to D-1, where bitrev_L reverses
   the L low bits of p.
2. For stage s = 0 to L-1, and for every p with bit s clear, let
   q = p + 2^s and j = (p mod 2^s)·2^(8-s). With the twiddle T[j] = (c, d),
   compute the exact complex product t = A[q]·T[j], that is
   t.re = A[q].re·c - A[q].im·d and t.im = A[q].re·d + A[q].im·c. With
   h = 14 + STAGE_SCALE[s], the new values are
   A[p] = sat16(rhe(A[p]·2^14 + t, h)) and
   A[q] = sat16(rhe(A[p]·2^14 - t, h)), each part separately, both from the
   old A[p].
3. The output is X[k] = A[k].

The twiddle table has 256 entries, T[j] = (round(16384·cos(2πj/512)),
round(-16384·sin(2πj/512))), rounded to the nearest integer (no entry is a
tie). Stage s uses the same twiddles for every D, so a smaller FFT is the
first L stages of the largest. STAGE_SCALE bits above L-1 are ignored.
A full-scale tone needs STAGE_SCALE bits set in every used stage to avoid
saturation.

The accuracy target applies at D = 512 with every stage halving and a unity
window. The error power, the mean over the output bins of the squared
difference from a floating-point DFT of the same input scaled by 2^-9, must
be at least 80 dB below the output power of the bin of a full-scale tone.

The FFT output of a line is produced as the pairs (X[k], X[k + D/2]) for
k = 0 to D/2-1. This order is internal but fixes nothing visible at the
ports.

9.3 Doppler cube
----------------

Every output X[k] of line (r, c) is written as an element of the Doppler
cube (section 8). With DC_BFP the outputs X[2j] and X[2j + 1] are encoded
together into block word j of the line (section 17.2). The order in which
the block writes the Doppler cube is free.

9.4 Power and accumulation
--------------------------

For every output, p = (I² + Q²) >> NCI_SHIFT, truncated. For each cell
(r, k), the accumulator starts at 0 and adds p of channel 0 to C-1 in turn.
When a sum exceeds 2^31 - 1 it is replaced by 2^31 - 1 and the NCI
saturation count increments. The result is the cell's power x(k, r), 31
bits.

10. CFAR
========

10.1 Window
-----------

For a cell under test (CUT) i in a line of cells, the window has P
reference cells and G guard cells on each side. With W = P + G, the leading
side is the cells i-W to i-G-1 and the lagging side is the cells i+G+1 to
i+W. Each side holds P cells.

In the Doppler pass the line is the D powers of one range bin, and indices
are taken modulo D, so windows wrap across Doppler bin 0.

In the range pass the line is the R powers of one Doppler row, indexed
0 to R-1 from RANGE_START. Near the edges the window needs cells outside
the line. With EDGE = 0 (mirrored) the line is extended so that the missing
part of a window is taken from the opposite reference side: a cell at index
-d, for d = 1 to W, is replaced by cell P + 2G + 1 - d, and a cell at index
R - 1 + d by cell R - 2 - P - 2G + d. The CUT and its own guard cells
therefore never enter its estimate. With EDGE = 1 (full side alone) the CUTs
0 to W-1 use only their lagging side, the CUTs R-W to R-1 only their
leading side, and the others both. One-sided CUTs use the edge rank KE and
the edge scale of RESCALE. When R < 2W, a CUT that is both within W of the
start and within W of the end uses the lagging side. Validation rule 11
prevents this case.

10.2 Statistic
--------------

The statistic Z of a CUT is computed from its reference cells as below.
Sums are exact. Z is at most 38 bits.

=====  ===============================================  ==================================
Mode   Two-sided Z                                      One-sided Z
=====  ===============================================  ==================================
CA     sum of both sides                                sum of the side
GO     larger of the two side sums                      sum of the side
SO     smaller of the two side sums                     sum of the side
OS     K-th smallest of the 2P cells                    KE-th smallest of the P cells
CM     sum of the K smallest of the 2P cells            sum of the KE smallest of the P
                                                        cells
SUM    sum of the K smallest of the 2P/n group sums     sum of the KE smallest of the P/n
                                                        group sums of the side
=====  ===============================================  ==================================

These are the cell-averaging, greatest-of, smallest-of, ordered-statistic and
censored mean-level detectors of the CFAR thesis ("Combatting Inherent
Vulnerabilities of CFAR Algorithms and a New Robust CFAR Design", chapter IV,
sections B and C), and the ordered-sum detector of the Sum-CFAR paper ("A
CFAR Algorithm Based on Summations Processing", section 2). For SUM each side
is divided into P/n groups of n adjacent cells, which tile the side from end
to end (cells i-W to i-W+n-1 form one leading group, cells i+G+1 to i+G+n one
lagging group). Equal values are legal everywhere. With K = p the result
equals the CA sum.

10.3 Threshold and decision
---------------------------

Each pass has a two-sided scale (DSCALE, RSCALE) and the range pass has an
edge scale (RESCALE). With a scale of M·2^(E-26), a cell x is a detection of
that pass exactly when x·2^26 > M·Z·2^E. The compare uses wide integers and
drops no bit, so multiplying every cell of a line by 2^s never changes a
decision while no cell exceeds 31 bits. For Sum-n, the scale is α/(k·n),
with α the multiplier of the Sum-CFAR paper.

10.4 Doppler decision
---------------------

The Doppler decision of cell (k, r) is the Doppler-pass decision of CUT k in
the line of range bin r. It is stored in bit 31 of the power-map word.

10.5 Combination
----------------

A range-pass CUT is a candidate when the combination of its Doppler
decision d (bit 31 of its word) and its range decision g is true: d AND g
for COMBINE = 0, d OR g for 1, d for 2 and g for 3. With CM_EN this result
is combined with the clutter-map decision as section 15.4 gives.

10.6 Margin
-----------

The margin is log2(x) - log2(threshold) in signed fixed point with 8
fraction bits. For an integer v ≥ 1 let e = floor(log2 v), f the five bits
below the leading one of v (v·2^5 / 2^e truncated, modulo 32), and
Lq(v) = 256·e + LT[f], with the table below
(LT[f] = round(256·log2(1 + f/32))).

.. code-block:: text

   f      0    1    2    3    4    5    6    7    8    9   10   11   12   13   14   15
   LT     0   11   22   33   44   54   63   73   82   92  100  109  118  126  134  142
   f     16   17   18   19   20   21   22   23   24   25   26   27   28   29   30   31
   LT   150  157  165  172  179  186  193  200  207  213  220  226  232  238  244  250

With the scale of the CUT, the margin is -32768 when x = 0, otherwise 32767
when M·Z = 0, and otherwise Lq(x) - Lq(M·Z) - 256·(E - 26), clipped to
[-32768, 32767].

11. Detections
==============

11.1 Peak confirmation
----------------------

With PEAK_EN = 0 every candidate is a detection. With PEAK_EN = 1 a
candidate at (k, r) is a detection when its power is strictly greater than
the powers of (k-1, r-1), (k-1, r), (k-1, r+1) and (k, r-1), and greater
than or equal to the powers of (k, r+1), (k+1, r-1), (k+1, r) and
(k+1, r+1). Doppler neighbours wrap modulo D. Range neighbours outside the
computed range are absent and always pass. Powers are bits 30:0 of the
power-map words. Of two equal neighbours exactly one can survive.

11.2 Reported range and record limit
------------------------------------

Detections outside [REP_START, REP_START + REP_COUNT) are discarded and not
counted anywhere. The others are numbered in (Doppler, range) order, that is
by k first and then by r, from 0. Detection i is written as record i when
i < REC_LIMIT. A detection with i ≥ REC_LIMIT is dropped, which sets
OVERFLOW and increments DROPPED. Nothing is read or written for it.

With SNAP_EN = 1 or ANG_EN = 1 the C elements of every record's cell are
gathered from the Doppler cube and, with DC_BFP, decoded (section 17.3).
With SNAP_EN = 1 the samples are written as the record's snapshot. The
writes of records and snapshots are issued in the order snapshot 0,
record 0, snapshot 1, record 1 and so on, with no snapshot when
SNAP_EN = 0. With ANG_EN = 1 a record is issued only once its angle result
is known, and the snapshot that follows it is issued after it. With
DAR_EN = 1 a record is issued only once the data of all its DAR reads has
been received (section 16.2).

11.3 Record count
-----------------

REC_COUNT is the number of records, from record 0 upwards, whose record
write, whose gather reads (with SNAP_EN = 1 or ANG_EN = 1), whose DAR reads
(with DAR_EN = 1) and whose snapshot write (with SNAP_EN = 1) were all
acknowledged without error. It stops at the first record that fails. Memory
beyond the counted records is undefined after an error or an abort.

A record whose write was not issued when a flush started is not written
(section 12) and is not counted. With DAR_EN the reads of later records can
be issued before earlier records are written, so which records are written
before an error depends on timing. The count still follows the rule above.

12. Errors, abort and flush
===========================

The events that end a descriptor early are listed below.

===============================================  ==============================================
Event                                            Action
===============================================  ==============================================
Validation fails                                 No data access. Completion with CONFIG. The
                                                 next descriptor runs.
SLVERR or DECERR on a data read or write of a    Flush. Completion with AXI and the first
job (window table, cube, power map, channel      failing address. The next descriptor runs.
table, clutter map, gather, DAR cell, Doppler
cube, power map, clutter map, snapshot or
record write)
Abort while BUSY and before the completion       Flush. Completion with ABORTED, or with AXI
write is issued                                  if an error response of the job arrives
                                                 before the completion write. The next
                                                 descriptor runs while ENABLE is set.
Error response on the descriptor fetch           The error is recorded in the ERR registers.
                                                 A completion with AXI and the address of the
                                                 first failing beat is written to the
                                                 descriptor's status words.
                                                 CONS_IDX advances, JOB_COUNT increments,
                                                 FETCH_ERR and JOB_ERR are set and the next
                                                 descriptor runs.
Error response on the completion write           The error is recorded in the ERR registers.
                                                 CONS_IDX advances, JOB_COUNT increments,
                                                 CPL_ERR is set together with the
                                                 descriptor's own causes (DONE with IRQ_EN,
                                                 JOB_ERR for a code other than OK) and the
                                                 next descriptor runs.
===============================================  ==============================================

Any data error response received before the completion write gives code AXI
with the first failing address, whether an abort came before it or after
it. Of several errors the first received is reported, and a read error and
a write error received in the same cycle count as the read error first. A
descriptor whose fetch failed is treated as having IRQ_EN clear.

A flush ends a job early. No unit starts new work. Outstanding reads are
completed on the bus and their data discarded. Every write burst whose
address was issued is completed with its data, and every response is
collected. Only then is the completion written, so an error or abort that
arrives while writes are outstanding still completes the descriptor exactly
once. Writes of the job that were not yet issued are dropped.

13. Performance counters
========================

The counters below are read over APB. PERF_SAMPLES, PERF_SPAN and PERF_STALL
are cleared when a Doppler pass starts, count during it and hold their value
until the next Doppler pass starts. PERF_JOB is cleared when a descriptor
fetch starts, counts during the descriptor and holds its value until the
next fetch starts.

============  ================================================================
Register      Value
============  ================================================================
PERF_SAMPLES  Complex samples accepted at the FFT input in the Doppler pass
PERF_SPAN     Cycles from the first to the last accepted sample, inclusive
PERF_STALL    Cycles in the Doppler pass in which FFT output was held because
              the accumulator region was still in use by the Doppler CFAR
              sweep or the power-map write-out
PERF_JOB      Cycles from three cycles before arvalid_o first rises for the
              descriptor's fetch to the cycle after the B handshake of its
              completion write, inclusive, of the most recent descriptor
              (updated by every descriptor)
============  ================================================================

The FFT input rate is PERF_SAMPLES / (2·PERF_SPAN), against two samples per
cycle.

14. Angle estimation
====================

With ANG_EN = 1 the range pass estimates the azimuth and elevation of every
record from the C gathered samples of its cell. The virtual channels are
placed on a grid of ROWS elevation rows by A = 2^A_LOG2 azimuth columns by
the channel table. E = 2^E_LOG2 is the elevation FFT size, D = 2^FFT_LOG2
and L = FFT_LOG2. The arithmetic below is exact, uses rhe, sat16 and the
twiddle table T of section 9, and must be reproduced bit for bit.

14.1 Channel table
------------------

The table (section 8) is read once per job, at the start of the range pass,
as one run of 2C elements from TBL_BASE. Its order against the power-map
reads of the range pass is free. The table must not change in memory while
the job runs.

14.2 Arithmetic
---------------

For the record at (k, r), s_c is the sample of (k, r) for channel c as
gathered, decoded with DC_BFP (section 17.3), and k_s is k for k < D/2 and
k - D otherwise. Complex products are exact, with
re = a.re·b.re - a.im·b.im and im = a.re·b.im + a.im·b.re, and rhe and
sat16 apply to each part.

1. Calibration: y_c = sat16(rhe(s_c·g_c, 15)).
2. TDM Doppler compensation: θ_c = rhe(v·F_c, L + 3) mod 512, taken in
   0 to 511, where v = k_s + n·D with DAR_EN = 1, n being the record's fold
   of section 16.3 (0 when DAR_HIT = 0), and v = k_s with DAR_EN = 0. The
   product v·F_c is exact. T'(θ) is T[θ] for θ < 256 and the negated
   T[θ - 256] (both parts) otherwise. y'_c = sat16(rhe(y_c·T'(θ_c), 14)).
   With F_c = 0 the sample is unchanged. A channel of transmit slot t_c is
   taken to be sent t_c/N_tx of a chirp period after slot 0, so a target at
   the unfolded Doppler bin v gives it an extra phase of
   2π·v·t_c/(N_tx·D). Because T[θ] = exp(-2πi·θ/512), the product with
   T'(θ_c) removes that phase.
3. Scatter: the grid G[e][a], e < ROWS and a < A, starts at 0. For c = 0 to
   C-1 in turn, a channel with EN = 1, ROW < ROWS and COL < A sets
   G[ROW][COL] = y'_c, so a later channel overwrites an earlier one on the
   same cell. Other channels are not used.
4. Azimuth FFT: every row e is transformed by the procedure of section 9.2
   with A_LOG2 stages, A[p] = G[e][bitrev_A_LOG2(p)] and AZ_SCALE in place of
   STAGE_SCALE, giving X_e[u] for u = 0 to A-1. Bits of AZ_SCALE from A_LOG2
   upwards are ignored.
5. Azimuth power: P[u] = Σ over e < ROWS of (X_e[u].re² + X_e[u].im²),
   exact (at most 36 bits). u* is the lowest u with the largest P[u].
6. Elevation FFT: z[e] = X_e[u*] for e < ROWS and e < E, and 0 for
   ROWS ≤ e < E. Z is the E-point transform of z by the procedure of
   section 9.2 with E_LOG2 stages and EL_SCALE in place of STAGE_SCALE. With
   E = 1 there is no stage and Z[0] = z[0] = X_0[u*].
   Q[v] = Z[v].re² + Z[v].im² (at most 32 bits), and v* is the lowest v with
   the largest Q[v].
7. Result: u*, v*, ANG_VALID = (P[u*] ≠ 0), and the six values
   Lq(P[u* - 1]), Lq(P[u*]), Lq(P[u* + 1]), Lq(Q[v* - 1]), Lq(Q[v*]) and
   Lq(Q[v* + 1]), with the neighbours of u* taken modulo A and those of v*
   modulo E. Lq is that of section 10.6, and Lq(0) is written as 0xFFFF.

Steps 1 and 2 are computed for every channel 0 to C-1, including channels
that step 3 does not use. Every clip of a real value by sat16 in steps 1, 2,
4 and 6 increments the angle saturation count, which the completion status reports as ANG_SAT,
saturating at 2^32 - 1.

14.3 Records and writes
-----------------------

With ANG_EN the records are 32 bytes, with the angle words 4 to 7 of
section 8, and the gather runs whether or not SNAP_EN is set. Without
SNAP_EN the gathered samples are used for the angle alone, no snapshot is
written and bit 31 of record word 0 is 0. The write order and REC_COUNT
follow sections 11.2 and 11.3. An error response on the channel-table read
ends the job with AXI, as any data read error does.

15. Clutter-map CFAR
====================

With CM_EN = 1 the range pass keeps a background estimate μ for every cell
(k, r) of the computed range from one frame to the next, and tests the power
x of the cell against α_cm·μ. This is the clutter-mapping detector of the
CFAR thesis ("Combatting Inherent Vulnerabilities of CFAR Algorithms and a
New Robust CFAR Design", chapter IV, section D.2). A job reads the estimates
of its cells from the in map at CM_IN_BASE, decides every cell against them
and writes the updated estimates to the out map at CM_OUT_BASE. The host
normally alternates two maps from frame to frame. CM_EN needs a 256-byte
descriptor and the range pass (rules 18 and 19). With CM_EN = 0 no map is
accessed, and CM_INIT and the CM words are ignored.

In this section x is bits 30:0 of the power-map word of the cell, W is
CM_WLOG2, and M and E are the fields of CM_SCALE, so α_cm = M·2^(E-26).

15.1 Map
--------

A map holds one 64-bit little-endian word per cell, at the address given in
section 8. The word is laid out as below.

=====  ================================================================
Bits   Field
=====  ================================================================
62:0   m = μ·2^32, the estimate as an unsigned Q31.32 number
63     Written as 0, ignored on read
=====  ================================================================

A job uses the words of rows 0 to D-1 and of the range bins of its computed
range from the in map, each exactly once, and writes the same words of the
out map, each exactly once. Rows are processed in order from 0 to D-1. No
other word of the out map is written, and the bus reads of the in map are
those of section 15.5. With CM_INIT the in map is not read.

15.2 Update
-----------

The word written for a cell is m' = m + floor((x·2^32 - m) / 2^W), where
the difference is exact and signed, so the division is an arithmetic shift.
m' lies between m and x·2^32 and needs no clip. For example, μ = 5,
x = 100 and W = 3 give μ' = 16.875. With CM_INIT, m' = x·2^32.

15.3 Decision
-------------

The clutter-map decision c of a cell is computed from m, the word read
before the update, in the steps below. All values are integers.

1. If m = 0, c = (x > 0).
2. Otherwise let L = floor(log2 m). For L ≥ 15, mt = floor(m / 2^(L-15))
   and sh = L - 15. For L < 15, mt = m and sh = 0.
3. With prod = M·mt (at most 32 bits) and d = E + sh - 58, c = (x > prod·2^d)
   when d ≥ 0 and c = (x > floor(prod / 2^(-d))) when d < 0.

This is the exact comparison x > α_cm·μ_t, where μ_t = mt·2^sh / 2^32 is μ
truncated to 16 significant bits. Multiplying x and μ by the same power of
two, without losing a bit of either, therefore leaves every decision
unchanged. With CM_INIT, c is not used.

15.4 Combination
----------------

Let a be the result of section 10.5, the COMBINE of the Doppler and range
decisions. A range-pass CUT is a candidate as given below.

=====  =======  =======  =========
CM_EN  CM_INIT  CM_COMB  Candidate
=====  =======  =======  =========
0      any      any      a
1      1        any      a
1      0        0        a AND c
1      0        1        a OR c
1      0        2        c
=====  =======  =======  =========

Peak confirmation, the reported range, the record limit, records, snapshots
and angles then follow sections 11 and 14 unchanged. The record format does
not change and does not show c. Its Doppler and range decisions, statistic
and margin are those of sections 10.4 to 10.6.

15.5 Map traffic
----------------

The in map is read in the range pass, row by row from k = 0, each row as one
run of 8·R bytes from CM_IN_BASE + k·CM_ROW_STRIDE + 8·RANGE_START. A run is
read in bursts from the 16-byte aligned address at or below its start, so up
to 8 bytes before and after the row can be read. Where CM_ROW_STRIDE is 8·R
and RANGE_START is odd, the beat that holds the last word of one row and the
first of the next is read by both rows. With ANG_EN the channel-table read
comes first (section 3.1).

Each row of the out map is written as one run from the 16-byte aligned
address at or below CM_OUT_BASE + k·CM_ROW_STRIDE + 8·RANGE_START, in bursts
of up to 16 beats that never cross a 4-KB boundary. Where a row starts or
ends in the middle of a beat, the 8-byte half outside the row is written
with its strobes low. The job completes only after the response of its last
map write.

15.6 Host rules
---------------

The block does not check the rules below. Software must keep them for the
maps to hold the values of sections 15.2 and 15.3.

1. CM_IN_BASE = CM_OUT_BASE is allowed only for a job whose computed range
   overlaps that of no other job of the same frame, on any instance or on
   the same one. A job reads every word before it rewrites it, but another
   job of the frame would read words already updated for this frame.
2. Jobs of one frame whose computed ranges overlap use separate in and out
   maps. Given the same in map and power map, they write identical words to
   the cells they share.
3. With alternating maps, no job of frame f+1 whose computed range overlaps
   a job of frame f starts before that job has completed, because it writes
   the map that the job of frame f still reads.
4. The words that a job uses in its in map and in its out map are either the
   same words (CM_IN_BASE = CM_OUT_BASE) or have no byte in common.
5. After a CM_EN job that did not complete with OK, a reset of the block
   included, the next frame of its cells runs with CM_INIT (section 15.7).

15.7 Errors, abort and reset
----------------------------

An error response on a map read or a map write ends the job with code AXI
and the failing address, as for any data access (section 12). ERR_INFO
gives source 1 for a map read and 2 for a map write. A map access belongs to
no record, so REC_COUNT keeps the definition of section 11.3.

After a CM_EN job that completes with ABORTED or AXI, or that is cut short
by a reset of the block, the words of its computed range in the out map are
undefined, and with CM_IN_BASE = CM_OUT_BASE so are those of the in map.
Software must then run the next frame of those cells with CM_INIT. A
descriptor that completes with CONFIG makes no data access and leaves both
maps unchanged.

16. Doppler ambiguity resolution
================================

With DAR_EN = 1 the range pass resolves the Doppler fold of every record.
The host runs two jobs over the same range bins of the same scene with two
chirp configurations A and B, whose chirp repetition periods differ and
whose Doppler sizes can differ. Job A runs without DAR_EN and leaves its
power map, with the Doppler decisions in bit 31, in memory. Job B runs with
DAR_EN, and DAR_PM_BASE and DAR_ROW_STRIDE locate the power map of job A.
For every record of job B the block tests H fold hypotheses of the record's
Doppler bin against that map and writes the chosen fold n into the record,
so software can form the unfolded Doppler bin k_s + n·D_B. DAR_EN needs a
256-byte descriptor and the range pass (rules 23 and 24), and it combines
with SNAP_EN, ANG_EN and CM_EN.

In this section H = 2^DAR_FOLDS, D_A = 2^DAR_LOG2D is the FFT size of job A,
D_B = 2^FFT_LOG2 is that of job B, and ρ = DAR_RATIO. ρ is the width of a
Doppler bin of B measured in bins of A, with 14 fraction bits. For chirp
repetition periods T_A and T_B the host sets it to 2^14·D_A·T_A/(D_B·T_B).
All arithmetic below is on exact integers and must be reproduced bit for
bit.

16.1 Hypotheses
---------------

For a record at Doppler bin k and range bin r of job B, k_s is k for
k < D_B/2 and k - D_B otherwise. Hypothesis n, for n from -H/2 to H/2 - 1,
is the unfolded bin u_n = k_s + n·D_B, which fits in 14 bits signed. Its
centre bin in job A is

.. code-block:: text

   a_n = floor((u_n·ρ + 2^13) / 2^14) mod D_A

The product u_n·ρ is exact and signed (at most 34 bits). The floor is taken
towards minus infinity for negative values too, so halves round up, and the
modulo gives the residue from 0 to D_A - 1, which is the low DAR_LOG2D bits
of the two's-complement value. For example, u_n = -3 and ρ = 18,432 give
u_n·ρ = -55,296 and floor(-47,104 / 16,384) = -3, so a_n = D_A - 3, and a
product of -8,192 gives a_n = 0.

Hypothesis n covers three cells of the power map of job A, all at range bin
r, at the Doppler bins (a_n - 1) mod D_A, a_n and (a_n + 1) mod D_A. At
a_n = 0 these are the bins D_A - 1, 0 and 1, and at a_n = D_A - 1 the bins
D_A - 2, D_A - 1 and 0.

16.2 Cell reads
---------------

The word of the cell at Doppler bin b of job A is at the power-map address
of section 8, taken modulo 2^40. Every cell is read as a burst of one beat
of its own, at the 16-byte aligned address of the beat that holds the word.
A record therefore takes 3H reads, one for each cell of each hypothesis, and
a cell that two hypotheses share is read once for each of them. Only records
are resolved, so a detection outside the reported range or dropped at the
record limit causes no read.

Every DAR read burst of a record is issued before the first gather burst of
the same record (SNAP_EN or ANG_EN). Any other order of the DAR reads,
among themselves and against the other reads of the range pass, is free
(section 3.1).

16.3 Result
-----------

A cell hits when bit 31 of its word, the Doppler decision of job A, is 1.
Its power is bits 30:0. The score of a hypothesis is the largest power among
its hits. A hypothesis without a hit has no score, while a hit of power 0
gives a score of 0.

The hypotheses are visited in the order n = 0, -1, +1, -2, +2, ...,
-(H/2 - 1), +(H/2 - 1), -H/2, so for H = 4 the order is 0, -1, +1, -2. The
best starts empty. A hypothesis with a score becomes the best when the best
is empty or when its score is strictly greater than that of the best. Ties
therefore go to the n nearer 0, and between n and -n to the negative one.

The result of a record is given below. It is written in record word 0
(section 8), and every other bit and the size of the record are unchanged.

=========  ================================================================
Result     Value
=========  ================================================================
DAR_HIT    1 when at least one hypothesis has a score
DAR_MULTI  1 when more than one hypothesis has a score. Two hypotheses that
           share a cell both count.
n          n of the best hypothesis, or 0 when DAR_HIT = 0
=========  ================================================================

Without DAR_EN the three fields are 0.

16.4 Angles
-----------

With ANG_EN = 1 as well, the TDM compensation of section 14.2 (step 2) uses
the unfolded bin of the chosen hypothesis, because the phase between
transmit slots follows the true Doppler frequency, not the folded one. The
rest of section 14 is unchanged.

16.5 Host rules
---------------

The block does not check the rules below. Rules 1 and 2 make every word
read one that job A wrote in this frame, and rule 3 is needed for the result
to resolve the fold.

1. Job A has completed before the range pass of job B starts, and the
   computed range of job A contains the reported range of job B.
2. Job B writes no byte of the cells of the power map of job A that it
   reads. Its own power map, Doppler cube, clutter maps, records and
   snapshots lie elsewhere. Otherwise the words read are undefined.
3. The centre bins of the H hypotheses lie at least three bins apart modulo
   D_A. Otherwise the result is still defined by section 16.3 but does not
   resolve the fold.

A result depends only on the record's cell and on the map of job A at its
range bin, so range slices on four instances give the records of one
instance.

16.6 Errors, abort and reset
----------------------------

An SLVERR or DECERR on a DAR read ends the job with code AXI and the 16-byte
aligned address of the failing beat, with source 1 (data read) in ERR_INFO,
as for every data read (section 12). A DAR read belongs to its record, so a
record is counted in REC_COUNT only when its DAR reads were acknowledged
without error as well (section 11.3).

An abort or an error flushes the DAR reads with the rest of the job. No DAR
read is issued once the flush has started, the data of the outstanding ones
is discarded, and no record that was not yet issued is written. A reset of
the block ends them as any other transfer (section 2.2).

17. Block-floating-point Doppler cube
=====================================

With DC_BFP = 1 the Doppler pass stores the Doppler cube in block floating
point at half its size, and the gathers of SNAP_EN and ANG_EN decode it. A
block is the two bins 2j and 2j + 1 of one line (range bin r, channel c),
held in one 32-bit word with a shared exponent. DC_BFP needs no descriptor
word, so it is accepted in rings of 128- and 256-byte descriptors, no
validation rule applies to it, and it combines with every other feature.

The power map, the Doppler decisions, words 0 to 3 of every record and
REC_COUNT do not depend on DC_BFP, because the power is formed from the FFT
outputs before they are encoded. The completion status keeps its format.
FFT_SAT counts the same saturations as without DC_BFP, and the clip of a
mantissa at 63 (section 17.2) is not counted.

17.1 Block word
---------------

Word j of line (r, c), for j from 0 to D/2 - 1, is at
DC_BASE + c·DC_CHAN_STRIDE + r·DC_RANGE_STRIDE + 4j, so a line takes 2D
bytes. Mantissas are 7-bit two's complement. The word is laid out as below.

=====  =============================================================
Bits   Field
=====  =============================================================
3:0    e, the shared exponent. The block writes 0 to 9.
10:4   Mantissa of X[2j], I part
17:11  Mantissa of X[2j], Q part
24:18  Mantissa of X[2j + 1], I part
31:25  Mantissa of X[2j + 1], Q part
=====  =============================================================

17.2 Encode
-----------

The four values v of block j are the I and Q parts of X[2j] and X[2j + 1],
the 16-bit outputs of section 9.2. The exponent e is the smallest integer
from 0 to 9 for which every v satisfies -64·2^e ≤ v ≤ 64·2^e - 1. Such an e
always exists, because the range at e = 9 is that of 16 bits. Each mantissa
is m = min(rhe(v, e), 63), with rhe of section 9, where a shift of 0
returns v. A value of at least -64·2^e never rounds below -64, so only the
upper end is clipped, where rounding reaches 64.

For example, the values 100, -3, 0 and 64 (I and Q of X[2j], then of
X[2j + 1]) give e = 1 and the mantissas 50, -2 (a tie, rounded to even), 0
and 32, so the word is 0x4003F321. The value 32767 gives e = 9 and rounds
to 64, which is clipped to 63.

17.3 Decode
-----------

Every 32-bit word decodes to two samples, whatever wrote it. The exponent
used is e for a code from 0 to 9 and 9 for the codes 10 to 15, which the
block never writes. Each part of the sample is the sign-extended mantissa
times 2^e, which always fits 16 bits (-32768 to 32256). The sample of bin k
is formed from the two mantissas of bin k AND 1 of the word (0 for X[2j],
1 for X[2j + 1]), with I in bits 15:0 and Q in bits 31:16, as every sample
of section 8. The word 0x4003F321 of the example
decodes to 0xFFFC0064 for bin 2j (I = 100, Q = -4) and to 0x00400000 for
bin 2j + 1 (I = 0, Q = 64).

For a word that the block wrote, each decoded value differs from its v by
at most 2^(e-1), and by less than 2^e where the mantissa was clipped.

17.4 Gathers
------------

The gathers of a job read, for each channel c, the element that the job's
own DC_BFP addresses for the record's cell (k, r):
DC_BASE + c·DC_CHAN_STRIDE + r·DC_RANGE_STRIDE + 4k without DC_BFP, and
DC_BASE + c·DC_CHAN_STRIDE + r·DC_RANGE_STRIDE + 4·(k >> 1) with it. With
DC_BFP the 32-bit word read is decoded as in section 17.3 and the sample of
bin k is kept. Without DC_BFP the element is used as read. The snapshot
write and the angle estimation both receive the decoded samples. The cell
reads of DAR_EN (section 16.2) read a power map and are never decoded.

17.5 Host rule
--------------

The block does not check the rule below. Snapshots and angles are
meaningful only when the gathers read a Doppler cube in the format in which
it was written. A job with both passes always does. A range-only job that
reads the Doppler cube of an earlier Doppler-only job must set DC_BFP,
DC_BASE, DC_RANGE_STRIDE and DC_CHAN_STRIDE as that job did.

A job that breaks the rule still runs as specified. Its gathers read the
elements that its own DC_BFP addresses and decode them only with DC_BFP, so
its snapshots and angle words follow exactly from the bytes in memory, and
words 0 to 3 of its records are those of a job that keeps the rule. A read
error on such a gather ends the job as section 17.6 gives. For example, a cube written with DC_BFP and DC_RANGE_STRIDE = 2D and
gathered by a job without DC_BFP is read at 4k, which for k ≥ D/2 lies in
line r + 1 or past the end of the buffer.

17.6 Errors, abort and reset
----------------------------

An error response on a Doppler-cube write or on a gather read ends the job
with code AXI and the address of the failing beat, as section 12 gives for
the uncompressed cube. A gather read that fails because the format did not
match is a gather error like any other, and REC_COUNT follows section 11.3.
Abort, flush and reset act as without DC_BFP, and after an ABORTED or AXI
completion the Doppler cube is undefined as section 7 gives.
