.. ============================================================================
.. pf_interface.rst : ports, frames, registers and timing of the correlator
.. ============================================================================

=====================================================
Pericona-JTP Particle-Flow Correlator Interface
=====================================================

1 Block Description
===================

The particle-flow and pile-up correlator joins the tracks of the track
trigger to the clusters of one or more Pericona-JTP jet processors. Every
crossing it aligns its inputs by bunch counter, finds the primary vertex
from a pT-weighted histogram of the track z0, links each track to its
nearest cluster, and forms particle-flow candidates. Every track from the
primary vertex is a charged candidate. A cluster whose calibrated energy is
not explained by its linked tracks yields a neutral candidate, weighted
against pile-up by a PUPPI-style weight computed from the nearby charged
tracks of the primary vertex. Every crossing the block emits one frame of
14 beats with the event sums and the 13 leading candidates at a fixed
latency.

The block has one clock (``clk``, 560 MHz) and one active-low asynchronous
reset (``rst_n``). A crossing lasts 14 clocks, and the block accepts one
crossing every 14 clocks without a gap. The trigger path has no
backpressure. Configuration is over an APB4 port that shares the clock.

The top module is ``pjt_pf_top``. Its parameters are listed in the
following table. The supported sizes are tested at (2, 2), (1, 1), (3, 3)
and (4, 4).

===============  =======  =======  ===============================================
Parameter        Default  Range    Meaning
===============  =======  =======  ===============================================
``NUM_CALO``     2        1 to 4   Number of calorimeter inputs, P
``NUM_TRACK``    2        1 to 4   Number of track links, T
===============  =======  =======  ===============================================

A crossing has up to C = 6P clusters and N = 12T tracks. The clusters are
finished in G groups of four, with G = ceil(C / 4), which is 2, 3, 5 and 6
for P = 1 to 4.

The block is usable without the jet processor. It shares with it the output
frame format that its calorimeter inputs receive, the crossing timer and the
APB access rules, and it shares the frame receiver and the alignment rules
of the classifier.

2 Ports and Timing Conventions
==============================

2.1 Port list
-------------

The ports of ``pjt_pf_top`` are listed in the following table. All inputs
are sampled on the rising edge of ``clk``. All outputs are driven from
flops.

=================  =====  ==========  ==================================================
Port               Dir    Width       Description
=================  =====  ==========  ==================================================
``clk``            in     1           Clock, 560 MHz
``rst_n``          in     1           Asynchronous reset, active low
``calo_valid``     in     P           Cluster beat valid, bit p for calorimeter input p
``calo_data``      in     P x 64      Cluster beats, bits [64p+63:64p] for input p
``track_valid``    in     T           Track beat valid, bit t for track link t
``track_data``     in     T x 64      Track beats, bits [64t+63:64t] for link t
``orbit_marker``   in     1           Orbit marker, one cycle high per marker
``apb_psel``       in     1           APB4 select
``apb_penable``    in     1           APB4 enable
``apb_pwrite``     in     1           APB4 write
``apb_paddr``      in     12          APB4 byte address
``apb_pwdata``     in     32          APB4 write data
``apb_pstrb``      in     4           APB4 write byte strobes
``apb_pprot``      in     3           APB4 protection, accepted and ignored
``apb_prdata``     out    32          APB4 read data
``apb_pready``     out    1           APB4 ready
``apb_pslverr``    out    1           APB4 error
``out_valid``      out    1           Output beat valid
``out_data``       out    64          Output beat
=================  =====  ==========  ==================================================

2.2 Cycle numbering
-------------------

A value is *in cycle n* at an input when it is sampled by the rising edge
that ends cycle n, and at an output when it is driven by the edge that
starts cycle n. An internal register is *written in cycle n* when it takes
its new value at the edge that ends cycle n. Latencies are differences of
cycle numbers.

For crossing b, the cycle in which the crossing timer starts the crossing
is called s(b). While the timer runs, s(b + 1) = s(b) + 14. In the rest of
this document s stands for s(b) where the crossing is clear.

3 Input Frames
==============

3.1 Cluster frames
------------------

Calorimeter input p carries one jet processor output frame per crossing: a
header beat and six jet beats on consecutive cycles with ``calo_valid[p]``
high. The fields that the correlator uses are listed in the following
table. Every other bit is ignored.

======  =========  ============  ==================================================
Beat    Bits       Field         Use
======  =========  ============  ==================================================
0       [11:0]     BC            Bunch counter, selects the buffer slot and the tag
0       [12]       EMPTY         The processor emptied the frame (5.2)
0       [54:52]    JET_COUNT     Number of jet beats with VALID set
1..6    [0]        VALID         Jet present
1..6    [4:1]      ETA           Local eta ring, 0 to 13
1..6    [9:5]      PHI           Phi sector, 0 to 17
1..6    [22:10]    ET            Jet ET, unsigned
======  =========  ============  ==================================================

Jet beat j + 1 (j = 0 to 5) of input p carries cluster c = 6p + j. A jet
beat with VALID clear is an absent cluster whatever its other bits hold. A
jet with ETA above 13 or PHI above 17 is outside the input format, and the
candidates of such a crossing are not specified. It never affects framing,
the verdict or the timing of the frame.

A cluster frame is a run of exactly seven beats with ``calo_valid[p]`` high
followed by a cycle with ``calo_valid[p]`` low. The first beat of a run is
its header. After reset a receiver ignores the input until it has seen a
cycle with ``calo_valid[p]`` low, so a run cut by the reset is not taken as
a frame and is not counted. A run is a framing error in the following
cases, each run counted at most once.

=====================================  ==========================================
Case                                   Cycle c in which the error is shown
=====================================  ==========================================
Run of 1 to 6 beats                    The cycle with ``calo_valid[p]`` low
                                       ending it
Run of 8 or more beats                 The eighth beat
Seven beats whose VALID bits are not   The cycle with ``calo_valid[p]`` low after
a prefix (all set before all clear)    the seventh beat
Seven beats whose number of set VALID  As above
bits differs from JET_COUNT
=====================================  ==========================================

A cluster framing error is recorded in cycle c + 2.

3.2 Track frames
----------------

Track link t delivers one frame per crossing: 14 beats on consecutive
cycles with ``track_valid[t]`` high, a header, 12 track beats and a
trailer. Frames may run back to back with no cycle between them, so every
beat carries its type in bits [63:62], as listed in the following table.

=========  ========  ===================================================
Type       Beat      Content
=========  ========  ===================================================
``2'b01``  Header    BC [11:0], the bunch counter; other bits ignored
``2'b10``  Track     One track in bits [45:0]; bits [61:46] ignored
``2'b11``  Trailer   CRC [15:0]; other bits ignored
``2'b00``  None      Never valid in a frame
=========  ========  ===================================================

Track beat k + 1 (k = 0 to 11) carries track k of the link. Its fields are
listed in the following table.

=========  ============  ===================================================
Bits       Field         Content
=========  ============  ===================================================
[0]        VALID         Track present; any subset of the 12 may be valid
[13:1]     PT            Transverse momentum in the jet processor's ET units
[23:14]    ETA           Global eta in the fine grid, eta ring x 8 + 0 to 7
[31:24]    PHI           Phi in the fine grid, sector x 8 + 0 to 7, 0 to 143
[41:32]    Z0            Longitudinal impact parameter, two's complement
[42]       CHARGE        Charge sign
[45:43]    QUALITY       Track quality, 0 to 7
=========  ============  ===================================================

A track beat with VALID clear is an absent track whatever its other bits
hold. PHI of 144 or more is outside the input format. The candidates of a
crossing with such a track are not specified.

The trailer carries a CRC-16 with the CCITT polynomial 0x1021, initial
value 0xFFFF, no reflection and no final XOR, computed over the header and
the 12 track beats, each beat taken whole as eight bytes from bit 63 down
to bit 0, so the 104 bytes are fed most significant bit first. The type
bits and the ignored bits are covered. Two check values are given. A frame
whose header is 0x4000000000000123 and whose 12 track beats are all
0x8000000000000000 carries the CRC 0x8F2D. With its first track beat
changed to 0x800037FD050940C9 (a valid track of PT 100, ETA 37, PHI 5,
Z0 -3, CHARGE 1, QUALITY 6) it carries 0x2D47.

3.3 Track framing and CRC
-------------------------

A track receiver is hunting, idle or in a frame. It hunts after reset and
after some framing errors. While hunting it writes nothing and counts
nothing, and it becomes idle after a cycle with ``track_valid[t]`` low or
after a valid trailer-typed beat. So a frame cut by the reset is not
counted, and the first frame taken is one whose header follows a cycle
with valid low or a trailer.

While idle, a valid header starts a frame, and any other valid beat is a
framing error after which the receiver hunts. In a frame the receiver
expects a track-typed beat at positions 1 to 12 and a trailer-typed beat at
position 13. The trailer ends the frame, and the receiver is idle in the
next cycle, where a header of the next frame may follow. The framing
errors are listed in the following table. A frame gives at most one framing
error.

=====================================  ===================================  =====================
Case                                   Cycle c in which it is shown         Receiver then
=====================================  ===================================  =====================
``track_valid[t]`` low at a frame      That cycle                           Idle
position (valid dropped in a frame)
A valid beat of the wrong type for     That beat                            Hunting
its position
A valid beat other than a header       That beat                            Hunting
while idle
=====================================  ===================================  =====================

Note that a header arriving in the middle of a frame is a framing error of
the frame and is not taken as the start of a new one. The receiver then
hunts, so the frame it started is lost up to its trailer. A frame whose
valid drops and whose beats then go on is counted twice: once for the cycle
with valid low and once for the next valid beat, which is not a header.

At the trailer the received CRC is compared with the CRC of the header and
the 12 track beats. A mismatch is a CRC error. Framing and CRC errors of a
frame whose deciding beat (or valid-low cycle) is at the pins in cycle c
are recorded in cycle c + 2.

3.4 Elastic buffers
-------------------

Each input has a buffer of four slots. A cluster slot holds the six jets of
a frame (bits [31:0] of each jet beat), the header's EMPTY flag, a 12-bit
tag with a tag valid bit, and a good flag. A track slot holds the 12 tracks
of a frame (bits [45:0] of each track beat), a tag with a tag valid bit and
a good flag. The slot of a frame is its BC modulo 4. The buffers are
written as follows:

* A cluster header writes the slot's tag from BC with the tag valid bit
  set, clears the good flag, stores EMPTY and clears the six jets of the
  slot. Jet beat k writes jet k of the slot. The cycle with
  ``calo_valid[p]`` low after the seventh beat of a run sets the good flag
  unless the run is a framing error.
* A track header writes the slot's tag from BC with the tag valid bit set,
  clears the good flag and clears the VALID bit of the 12 tracks of the
  slot. Track beat k + 1 writes track k of the slot. A trailer with a
  matching CRC sets the good flag.

A track slot is also open from its header until its frame ends. The header
opens it, and the frame's end closes it: a trailer (with a matching CRC or
not), or a framing error of the frame, at the pins in cycle c closes it so
that a read sees it closed from cycle c + 3. A header and a close of one
slot in one cycle leave it open.

A write made from a beat at the pins in cycle c is seen by a read in cycle
c + 2 and later, except the good flag set by a track trailer at the pins in
cycle c, which is seen from cycle c + 3. So the last beat of either kind at
the pins in cycle c is seen by a check in cycle c + 3.

The read side (4.3) clears the tag valid bit and the good flag of the slot
of every crossing that it checks, so a slot is never taken as good for two
crossings. A clear of the read side and a set of the good flag that meet in
one cycle leave the flag clear. A clear of the read side and a header write
that meet in one cycle leave the header's tag valid. Reset clears every tag
valid bit, good flag and open slot, and so does the end of a drain (4.5),
in the cycle after the last drain cycle, where a buffer write is lost. The jets
and tracks of a slot are not reset, and a slot never written since reset is
read as bad.

4 Crossing Timer and Read Side
==============================

4.1 Lock and crossing start
---------------------------

The timer is unlocked after reset. A marker is a cycle in which
``orbit_marker`` is high. The first marker seen while unlocked and not
draining locks the timer. If that marker is in cycle m, crossing 0 starts
with s(0) = m + 1 + D, where D is ALIGN_DELAY (0 to 255) sampled in cycle
m + 1. Crossing 0 has bunch counter 0 and the orbit-start flag. Every
following crossing starts 14 cycles after the previous one, with the bunch
counter incremented modulo 4096 and the orbit-start flag clear.
STATUS.LOCKED is set from cycle s(0).

4.2 Marker acceptance
---------------------

While locked, a marker in cycle m names the crossing that would start in
cycle m + 1 + D, with D as sampled at lock. The marker is accepted when all
of the following hold:

* cycle m + 1 + D is the start cycle of a crossing;
* the bunch counter that crossing would otherwise carry is a multiple of 4
  and at least 8;
* no earlier accepted marker is still waiting for its crossing to start;
* no resync is in progress.

A marker in the start cycle of an earlier accepted marker's crossing finds
that marker no longer pending. An accepted marker makes its crossing bunch
counter 0 with the orbit-start flag. Any other marker while locked, or
while a lock is pending, is an orbit error, recorded two cycles after the
marker in ORBIT_ERROR_COUNT and otherwise ignored. An orbit must be a
multiple of 4 crossings long, because the buffer slot of a crossing is its
bunch counter modulo 4. Orbits of at least 20 crossings are supported at
every alignment delay, because an accepted marker's crossing then always
starts before the next marker.

4.3 Reading a crossing
----------------------

For crossing b the read side uses slot b mod 4 of every input of both
kinds, and reads each slot exactly once. Its schedule is listed in the
following table.

==========================  ======================================================
Cycle                       Action
==========================  ======================================================
s + 1                       First check of every track link: the slot's tag is
                            valid and equals b
s + 1 + k, k = 0 to 11      Track k of every track link read
s + 6                       First check of every calorimeter input: the slot's
                            tag is valid and equals b
s + 7 + j, j = 0 to 5       Jet j of every calorimeter input read
s + 13                      Second check of every input of both kinds, then the
                            clear of its slot's tag valid bit and good flag
==========================  ======================================================

An input is good for crossing b when its first check passes, and in cycle
s + 13 its slot's tag is valid and equals b, its good flag is set and, for
a calorimeter input, the slot's EMPTY flag is clear. For a track link the
good flag means that the trailer has arrived with a matching CRC.

The tracks and clusters flow on before the second check, and the verdict
(5.1) empties the frame when it fails. Every track and jet of an input is
read as absent for crossing b when the input is masked in the crossing's
bank (8.3) or its first check fails. So no stale or unwritten entry reaches
the arithmetic, and a masked or bad input contributes no clusters and no
tracks.

4.4 Arrival windows
-------------------

The arrival window of each kind of input is listed in the following table.
An input is read correctly for crossing b when its header of crossing b is
at the pins in a cycle of its window.

=====================  ===================  ===================  ============================
Input                  Earliest header      Latest header        Last beat at the latest
=====================  ===================  ===================  ============================
Track link             s - 44               s - 3                s + 10 (trailer)
Calorimeter input      s - 44               s + 4                s + 10 (jet beat 6)
=====================  ===================  ===================  ============================

A later calorimeter header is not yet written at the first check in cycle
s + 6. A later track header passes both tag checks, but its frame is still
open in cycle s + 13 (3.4). An earlier header of either kind is overwritten
by the header of crossing b + 4 before the check in cycle s + 13. All three
are alignment errors. At the late edge of both windows the
last beat of the frame is at the pins in cycle s + 10, so both kinds are
checked in the one cycle s + 13, and the latency (9) is the same whichever
kind of input is latest. The minimum alignment delay for a given skew
places the last beat of the latest unmasked input in cycle s + 10.

4.5 Resync and drain
--------------------

Writing 1 to CONTROL.RESYNC starts a resync. If the write completes in
cycle t, no crossing starts after cycle t. Crossings that started at or
before cycle t run to completion and emit their frames. A marker whose
crossing 0 would start after cycle t is dropped with no apply and no orbit
error, and so is a marker in cycle t itself. A marker before cycle t that
is not accepted is still an orbit error. The timer is unlocked from
cycle t + 1 and draining from cycle t + 1 to cycle t + 80. Markers in those
cycles are ignored. Every tag valid bit and good flag of both kinds is
cleared in cycle t + 81, and the first marker from cycle t + 81 on locks
the timer again, as in 4.1. A resync while unlocked only starts the drain,
and a resync during a drain starts it again, with t the cycle of the later
write.

5 Verdict and Errors
====================

5.1 Verdict
-----------

The calorimeter bad-input mask of crossing b has bit p set when calorimeter
input p is not good for it (4.3), masked or not, and the track bad-input
mask has bit t set when track link t is not good. The crossing is EMPTY
when any bad input of either kind is not masked. A bad masked input has
absent clusters or tracks and never empties the crossing. The verdict is
formed in cycle s + 13.

5.2 Error recording
-------------------

An input that is not good for crossing b is recorded in cycle s + 14 as one
of the following, whether it is masked or not:

* an alignment error, in the input's ALIGN_COUNT and ALIGN_STICKY bit, when
  its first check fails or, in cycle s + 13, its tag is not valid or differs
  from b or (track link) its frame is still open;
* an upstream-empty frame (calorimeter inputs only), in UPSTREAM_COUNT and
  UPSTREAM_STICKY, when both checks pass, the good flag is set and EMPTY is
  set;
* nothing more, when both checks pass and the good flag is clear, because
  its frame was a framing or CRC error, already recorded (3.1, 3.3).

5.3 Error cases
---------------

The outcome of every error case is given in the following table.

=====================================  ===========================================================
Case                                   Outcome
=====================================  ===========================================================
Framing error of either kind           Framing error recorded; the slot is not good, so the
                                       crossing read from it has the input bad
CRC error of a track frame             CRC error recorded; the slot is not good
Missing frame, silent input, late      Alignment error; the input is bad for the crossing
or early header, wrong BC, slot
overwritten during the read, slot
never written
Header EMPTY from a jet processor      Upstream-empty recorded; the calorimeter input is bad
Bad unmasked input                     Frame EMPTY (7.3) with the bad-input masks set
Bad masked input                       Its clusters or tracks absent, error recorded, bad-input
                                       mask set, frame not EMPTY
No track passes the cuts, or no        VERTEX_VALID clear, no charged candidates, every PUPPI
three-bin sum reaches VERTEX_MIN       sum zero, NO_VERTEX_COUNT incremented
More than 13 candidates                The 13 leading reported, every candidate counted in the
                                       header counts and in HT, OVERFLOW_COUNT incremented
Marker off phase, closing an orbit     ORBIT_ERROR_COUNT; no other effect
that is not a multiple of 4 or
shorter than 8 crossings, or while
another marker is pending
Register write out of range (8.2)      PSLVERR, no effect
Resync                                 As 4.5
Reset                                  As 10
=====================================  ===========================================================

6 Event Processing
==================

6.1 Tracks and their cuts
-------------------------

A track is present when its VALID bit is set, its input is read (4.3),
QUALITY >= QUALITY_MIN and PT >= PT_MIN, with the crossing's bank. A track
that is not present is absent everywhere below. Track k of link t has the
candidate index 12t + k.

6.2 Clusters
------------

A cluster is present when its jet beat has VALID set and its input is read
(4.3). Its global eta is ETA plus the input's ETA_OFFSET (the offset is at
most 114, so the global eta is at most 127). In the fine grid of the tracks
the cluster sits at the centre of its region:

   eta_f = 8 x (ETA + ETA_OFFSET[p]) + 4, phi_f = 8 x PHI + 4

Its ET is the jet's ET.

6.3 Primary vertex
------------------

Every present track adds min(PT, VERTEX_PT_CAP) to bin i = (Z0 + 512) >> 5
of a 32-bin histogram H, so bin i covers Z0 from 32i - 512 to 32i - 481.
The bins cannot overflow. The three-bin sums are

   W[i] = H[i - 1] + H[i] + H[i + 1], i = 0 to 31,

with H zero beyond both ends. The vertex bin is the i of the largest W[i].
Among equal sums the larger H[i] wins, so a peak that fills one bin is found
on that bin and not on its lower neighbour, and among equal sums and equal
H[i] the lower i wins. With no present track the vertex bin is 0. The
vertex is valid when that largest sum is at least VERTEX_MIN, and the bin is
reported in the header whether the vertex is valid or not. Its position is
z_PV = 32i + 16 - 512. A track is from the primary vertex when the
vertex is valid and abs(Z0 - z_PV) <= DZ_MAX.

6.4 Distance and link
---------------------

For every present track and every present cluster the distance is

   deta = min(abs(eta_f,track - eta_f,cluster), 16)

   d = abs(phi_f,track - phi_f,cluster), dphi = min(d, 144 - d, 16)

   dr2 = deta^2 + dphi^2 (0 to 512)

so phi wraps between 143 and 0. A track is linked to the cluster with the
smallest dr2 among the present clusters with dr2 <= DR2_LINK, the lower
cluster index winning ties. A track with no such cluster is unlinked.

6.5 Track sums and PUPPI sums
-----------------------------

Every linked track, whether from the primary vertex or not, adds its PT to
the track sum of its cluster. A track sum is 14 bits and saturates at
16,383.

Every track from the primary vertex adds, to every present cluster with
dr2 <= DR2_PUPPI, the term

   min(PT, PUPPI_PT_CAP)^2 x RECIP[max(dr2, DR2_MIN)]

where RECIP[d] = floor(4096 / d) for d = 1 to 255 is a constant table, so
RECIP[1] = 4096, RECIP[2] = 2048, RECIP[3] = 1365 and RECIP[255] = 16. A
term is below 2^28. The PUPPI sum S of a cluster is 32 bits and saturates
at 2^32 - 1. With no valid vertex every PUPPI sum is zero.

6.6 Charged candidates
----------------------

Every track from the primary vertex is a charged candidate with weight one.
Its weighted pT is its PT, and it carries the track's ETA, PHI, Z0 and
CHARGE, its linked cluster index and the LINKED flag. A present track that
is not from the primary vertex is a pile-up track. It is dropped and
counted in PILEUP_COUNT (8.2). With no valid vertex there are no charged
candidates and every present track is a pile-up track.

6.7 Neutral candidates
----------------------

Every present cluster is finished as follows, with the crossing's bank:

* calibrated energy E = (ET x CALO_SCALE + 64) >> 7, where CALO_SCALE of
  128 is one, so E is below 2^14;
* neutral remainder R = E - track sum, which may be negative;
* alpha code A = 0 when S = 0, and otherwise A = 8 (e + 1) + f, where
  e = floor(log2 S) and f is the three bits of S just below its leading
  one, taken as zero where they fall below bit 0 (e < 3), so A is 0 to 263;
* weight W = WEIGHT[clamp(A - ALPHA_OFFSET, 0, 63)], 0 to 256, where 256 is
  one;
* weighted pT = (R x W + 128) >> 8, computed when R >= NEUTRAL_MIN.

The cluster yields a neutral candidate when R >= NEUTRAL_MIN and its
weighted pT is at least PUPPI_MIN. The candidate carries the weighted pT,
the cluster's eta_f and phi_f, W, the cluster index c and the candidate
index 48 + c.

6.8 Candidate order and event sums
----------------------------------

Candidates are ordered by weighted pT, highest first, and then by the lower
candidate index (12t + k for a charged candidate, 48 + c for a neutral one).
Indices are distinct, so the order is total. The 13 leading candidates are
reported. Every candidate, reported or not, adds its weighted pT to HT (20
bits, which cannot overflow) and counts in CHARGED_COUNT (0 to 48) or
NEUTRAL_COUNT (0 to 24). The number of candidates beyond 13 follows from
the two counts.

7 Output Frame
==============

7.1 Frame
---------

Every crossing that starts yields exactly one frame of 14 beats on
consecutive cycles with ``out_valid`` high, in crossing order: a header and
13 candidate beats, leading candidate first. At full rate the frames run
back to back and ``out_valid`` stays high. ``out_data`` is zero when
``out_valid`` is low.

7.2 Header beat
---------------

The header is laid out as in the following table.

=========  ===============  =========================================================
Bits       Field            Content
=========  ===============  =========================================================
[11:0]     BC               Bunch counter of the crossing
[12]       EMPTY            An unmasked input of either kind is bad (5.1)
[13]       ORBIT_START      Set for crossing 0 of an orbit
[14]       EPOCH            Configuration epoch of the crossing
[15]       VERTEX_VALID     The vertex is valid (6.3)
[19:16]    CALO_BAD_MASK    Calorimeter bad-input mask, bit 16 + p for input p
[23:20]    TRACK_BAD_MASK   Track bad-input mask, bit 20 + t for link t
[28:24]    VERTEX_BIN       Vertex bin i; z_PV = 32i + 16 - 512
[34:29]    CHARGED_COUNT    Number of charged candidates
[39:35]    NEUTRAL_COUNT    Number of neutral candidates
[59:40]    HT               Sum of the weighted pT of every candidate
[63:60]    reserved         Zero
=========  ===============  =========================================================

7.3 Candidate beats
-------------------

Candidate beat n (n = 0 to 12) carries the candidate of rank n, or zero
when there are n or fewer candidates. It is laid out as in the following
table.

=========  ===============  =========================================================
Bits       Field            Content
=========  ===============  =========================================================
[0]        VALID            Candidate present
[1]        NEUTRAL          Neutral candidate; clear for a charged one
[2]        LINKED           Charged: the track is linked. Neutral: set
[16:3]     PT               Weighted pT
[26:17]    ETA              eta_f of the track or cluster
[34:27]    PHI              phi_f of the track or cluster
[44:35]    Z0_WEIGHT        Charged: Z0, two's complement. Neutral: W in [43:35]
[45]       CHARGE           Charged: CHARGE. Neutral: zero
[50:46]    CLUSTER          Charged: linked cluster, zero when unlinked. Neutral: c
[57:51]    INDEX            Candidate index (6.8)
[63:58]    reserved         Zero
=========  ===============  =========================================================

An EMPTY frame has VERTEX_VALID clear, VERTEX_BIN, both counts and HT zero
and 13 zero candidate beats, with the bunch counter, flags and masks of the
header set as for any other frame.

8 Registers
===========

8.1 Access
----------

Registers are 32 bits wide at word-aligned byte addresses. ``apb_paddr``
bits [1:0] are ignored. An access has one wait state: the first access
cycle has ``apb_pready`` low and the second has it high. A write updates
the register at the end of the cycle in which ``apb_pready`` is high, with
byte lanes selected by ``apb_pstrb``. A read returns the value the register
had in the first access cycle. ``apb_pslverr`` is set with ``apb_pready``
for an address outside the map, for a write to a read-only register and for
a refused value (8.2), and such an access has no effect. The range check
takes the field as it would be after the byte strobes, and bits above the
field are ignored. A refused or unmapped read returns zero. ``apb_pprot`` is
ignored.

8.2 Register map
----------------

The registers are listed in the following table. RO is read-only, RW is
read-write, W1C is write 1 to clear, W1P is a write-1 pulse that reads as
zero, and RW-S is a shadowed read-write register (8.3). Registers indexed by
calorimeter input p exist for p = 0 to P - 1 only and those indexed by
track link t for t = 0 to T - 1 only; the others are outside the map. Mask
and sticky bits of absent inputs read as zero and ignore writes. Unused
bits of every register read as zero.

==============  =======================  ======  ==========  ==================================================
Offset          Name                     Access  Reset       Fields
==============  =======================  ======  ==========  ==================================================
0x000           ID                       RO      0x504A5046  Block identifier
0x004           VERSION                  RO      0x00010001  Major [31:16], minor [15:0]
0x008           SIZE                     RO      see fields  CALO [3:0] = P, TRACK [11:8] = T
0x010           CONTROL                  W1P/RW  0           RESYNC [0] W1P, COUNTER_CLEAR [1] W1P,
                                                             APPLY_HOLD [2] RW
0x014           ALIGN_DELAY              RW      0           DELAY [7:0], sampled when the timer locks
0x018           STATUS                   RO      0           LOCKED [0], DRAINING [1], MARKER_PENDING [2],
                                                             EPOCH [3]
0x020           CALO_MASK                RW-S    0           MASK [P-1:0], bit p masks calorimeter input p
0x024           TRACK_MASK               RW-S    0           MASK [T-1:0], bit t masks track link t
0x028           QUALITY_MIN              RW-S    0           [2:0]
0x02C           PT_MIN                   RW-S    0           [12:0]
0x030           VERTEX_PT_CAP            RW-S    0x1FFF      [12:0]
0x034           VERTEX_MIN               RW-S    1           [21:0], 0 refused
0x038           DZ_MAX                   RW-S    32          [9:0]
0x03C           DR2_LINK                 RW-S    64          [9:0], above 255 refused
0x040           CALO_SCALE               RW-S    128         [7:0]
0x044           NEUTRAL_MIN              RW-S    1           [13:0], 0 refused
0x048           DR2_PUPPI                RW-S    255         [9:0], above 255 refused
0x04C           DR2_MIN                  RW-S    1           [9:0], 0 and above 255 refused
0x050           PUPPI_PT_CAP             RW-S    255         [7:0]
0x054           ALPHA_OFFSET             RW-S    0           [8:0]
0x058           PUPPI_MIN                RW-S    1           [13:0]
0x060+4p        ETA_OFFSET[p]            RW-S    0           [6:0], above 114 refused
0x080           FRAMING_STICKY           W1C     0           Calorimeter [P-1:0], track [8+T-1:8]
0x084           CRC_STICKY               W1C     0           Track [8+T-1:8]
0x088           ALIGN_STICKY             W1C     0           Calorimeter [P-1:0], track [8+T-1:8]
0x08C           UPSTREAM_STICKY          W1C     0           Calorimeter [P-1:0]
0x0A0           CROSSING_COUNT           RO      0           Frames [31:0], saturating
0x0A4           EMPTY_COUNT              RO      0           EMPTY frames [31:0], saturating
0x0A8           ORBIT_ERROR_COUNT        RO      0           Orbit errors [15:0], saturating
0x0AC           NO_VERTEX_COUNT          RO      0           Frames not EMPTY without a valid vertex [31:0]
0x0B0           OVERFLOW_COUNT           RO      0           Frames not EMPTY with more than 13 candidates
                                                             [31:0]
0x0B4           PILEUP_COUNT             RO      0           Pile-up tracks of frames not EMPTY [31:0]
0x100+4p        CALO_FRAMING_COUNT[p]    RO      0           Framing errors of input p [15:0], saturating
0x110+4p        CALO_ALIGN_COUNT[p]      RO      0           Alignment errors of input p [15:0]
0x120+4p        CALO_UPSTREAM_COUNT[p]   RO      0           Upstream-empty frames of input p [15:0]
0x140+4t        TRACK_FRAMING_COUNT[t]   RO      0           Framing errors of link t [15:0]
0x150+4t        TRACK_CRC_COUNT[t]       RO      0           CRC errors of link t [15:0]
0x160+4t        TRACK_ALIGN_COUNT[t]     RO      0           Alignment errors of link t [15:0]
0x400+4i        WEIGHT[i]                RW-S    256         [8:0], above 256 refused, i = 0 to 63
==============  =======================  ======  ==========  ==================================================

Every counter saturates at its maximum. STATUS.EPOCH is the epoch of the
most recently started crossing, counting a crossing that starts in the
first access cycle of the read. STATUS.MARKER_PENDING is set from the cycle
after an accepted marker, or a marker that locks, to the cycle before its
crossing starts. The counters count as follows:

* the framing and CRC counters once per error (3.1, 3.3);
* the alignment and upstream-empty counters once per crossing, as in 5.2;
* CROSSING_COUNT, EMPTY_COUNT, NO_VERTEX_COUNT and OVERFLOW_COUNT once per
  frame, and PILEUP_COUNT by the number of pile-up tracks of the frame, in
  the cycle of the header beat;
* ORBIT_ERROR_COUNT once per orbit error (4.2).

Every event that increments a per-input counter also sets the input's bit
in the matching sticky register. COUNTER_CLEAR clears every counter and
none of the sticky flags.

8.3 Shadow registers and the configuration epoch
------------------------------------------------

Every crossing carries a one-bit configuration epoch, reported in its
header. Shadowed registers are written freely and take effect at an apply.
An apply is made in the start cycle s(0) of the crossing 0 that an accepted
or locking marker starts, unless CONTROL.APPLY_HOLD is set in that cycle.
The apply toggles the epoch, so crossing 0 and the orbit it starts carry
the new epoch, and loads the new epoch's bank from the shadows. The values
loaded are those of writes that completed before cycle s(0). The bank holds
every RW-S register of 8.2, the 64 weights included, and every unit uses
the bank of the crossing's epoch for that crossing, so a crossing never
sees a mix of two sets.

When APPLY_HOLD is set at s(0), the orbit starts as usual, but the epoch is
unchanged and no bank is loaded. Software sets APPLY_HOLD while it rewrites
a set of registers so that a marker never applies half of them. Reset loads
the shadows and both banks with the reset values of 8.2 and sets the epoch
to 0. A crossing lives less than 60 cycles and an orbit at least 8
crossings, so two banks are enough.

8.4 Meeting requests
--------------------

Events reach the sticky flags and the counters in fixed cycles. A framing
or CRC error is recorded in cycle c + 2 (3.1, 3.3). Alignment errors and
upstream-empty frames of crossing b are recorded in cycle s + 14. An orbit
error is recorded two cycles after its marker is at the pins, and a frame
is counted in the cycle of its header beat. A write 1 to clear acts in the
cycle in which its write completes, and COUNTER_CLEAR acts one cycle after
its write completes.

The outcome wherever two requests meet on one register or resource is
given in the following table.

================================================  ========================================================
Meeting                                           Outcome
================================================  ========================================================
Counter increment and COUNTER_CLEAR in one cycle  Clear wins; the counter reads zero afterwards
Sticky set and a write 1 to clear in one cycle    Set wins; the bit stays set
Read and increment in one cycle                   The read returns the value before the increment
Shadow write completing in cycle s(0)             Not included in that apply; used at the next one
Shadow write completing before s(0)               Included in the apply
Good flag set and read-side clear in one cycle    The flag is clear (3.4)
Header write and read-side clear in one cycle     The header's tag is valid (3.4)
Buffer write in the cycle after a drain           Lost (3.4)
RESYNC and a marker in one cycle                  The marker is dropped if its crossing would start
                                                  after the cycle of the resync write
Two markers pending                               The second is an orbit error
Access while ``rst_n`` is low                     ``apb_pready`` is low; the access does not complete
Access starting in the first cycle after reset    Completes as an access whose first access cycle is the
                                                  first cycle after the block leaves reset (10)
================================================  ========================================================

9 Latency
=========

The latency is counted from the cycle in which the last beat of the latest
unmasked input frame, of either kind, is at the pins to the cycle of the
frame's last beat. With the alignment delay at its minimum (4.4) that beat
is in cycle s + 10, the header is in cycle s + 39 + G and the last
candidate beat in s + 52 + G. The latency L = 42 + G depends on P only and
is the same for every crossing, as listed in the following table. A larger
alignment delay adds the same number of cycles to every crossing.

===============  ======  ======  ======  ======
Inputs P         1       2       3       4
===============  ======  ======  ======  ======
Groups G         2       3       5       6
Latency L        44      45      47      48
===============  ======  ======  ======  ======

The pipeline behind these figures is listed in the following table, in
cycles after s, for track k, jet j and cluster group g.

==========================================================  ==================
Stage                                                       Written in cycle
==========================================================  ==================
Track k read, cuts                                          s + 1 + k, s + 2 + k
Histogram of track k                                        s + 3 + k
Jet j read into the cluster stream                          s + 7 + j
Second check, verdict                                       s + 13
Cluster registers loaded                                    s + 14
Three-bin sums, compare tree, vertex                        s + 15 to s + 18
Replayed track k: distances, dr2, link, RECIP and product   s + 15 + k to s + 19 + k
From-vertex flag of track k                                 s + 19 + k
Gated sums and charged candidates of track k                s + 20 + k
Accumulate of track k                                       s + 21 + k
Charged list merged with the candidates of track k          s + 22 + k
Neutral group g: energy and alpha code, remainder and       s + 33 + g to s + 36 + g
weight, weighted pT, cut
Neutral list merged with group g                            s + 38 + g
Header beat, candidate beats (at the pins a cycle later)    s + 38 + G, s + 39 + G to s + 51 + G
==========================================================  ==================

10 Reset
========

``rst_n`` is asserted asynchronously and released inside the block through
a two-flop synchronizer, so the block leaves reset two rising edges after
``rst_n`` rises. While in reset, ``apb_pready``, ``apb_pslverr`` and
``out_valid`` are low, the inputs and the orbit marker are ignored, and no
frame is emitted. Reset clears all control state, unlocks the timer, clears
every tag valid bit, good flag, counter and sticky flag, and loads the
shadows and both banks with their reset values. After reset each cluster
receiver waits for a cycle with its ``calo_valid`` low (3.1) and each track
receiver hunts (3.3). Crossings in flight are lost. The buffer entries are
not reset. The block has one clock domain, so a reset always resets the
whole block.
