.. ============================================================================
.. interface.rst : ports, frames, registers and timing of Pericona-JTP
.. ============================================================================

=====================================
Pericona-JTP Interface Specification
=====================================

1 Block Description
===================

Pericona-JTP is a level-1 calorimeter jet trigger processor. Every bunch
crossing it receives a 14 by 18 region map (eta ring by phi sector) over 18
sector links, subtracts a per-ring pileup estimate, forms 3x3 window sums
with phi wrap, finds local-maximum seeds with an activity veto, and reports
the six leading jets in a seven-beat output frame at a fixed latency. The
tag build also scores the four leading jets with a small integer network.

The block has one clock (``clk``, 560 MHz) and one active-low asynchronous
reset (``rst_n``). A crossing lasts 14 clocks. The trigger path has no
backpressure and accepts one crossing every 14 clocks without a gap.
Configuration is over an APB4 port that shares the clock.

The top module is ``pjt_top``. Its parameter ``TAG_BUILD`` selects the
cluster build (0) or the tag build (1). Both builds have identical ports and
frames, and the cluster build reports scores of zero. The parameters
``NUM_RINGS`` (14) and ``NUM_SECTORS`` (18) exist for reduced formal
harnesses and are not changed in the product.

The algorithms follow the rule-based jet finder and the learned tagger
described in *Design and FPGA Implementation of WOMBAT: A Deep Neural
Network Level-1 Trigger System for Jet Substructure Identification and
Boosted H to bb Tagging at the CMS Experiment*, Chapter IV (sections "JEDI
Architecture" and "WOMBAT Apprentice Model Architecture"). This document
alone defines the behaviour of the block.

2 Ports and Timing Conventions
==============================

2.1 Port list
-------------

The ports of ``pjt_top`` are listed in the following table. All inputs are
sampled on the rising edge of ``clk`` and all outputs are driven from
flops, except ``apb_pready``, which may also depend on internal state of the
same cycle.

=================  =====  ==========  ==================================================
Port               Dir    Width       Description
=================  =====  ==========  ==================================================
``clk``            in     1           Clock, 560 MHz
``rst_n``          in     1           Asynchronous reset, active low
``link_valid``     in     18          Word valid, one bit per link (bit l is link l)
``link_data``      in     18 x 32     Link words, bits [32l+31:32l] belong to link l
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
starts cycle n. Latencies are differences of cycle numbers.

For crossing b, the cycle in which the block reads ring 0 of that crossing
from its elastic buffers is called s(b). Ring k is read in cycle s(b) + k,
and s(b + 1) = s(b) + 14 while the timer runs.

3 Link Frames
=============

3.1 Word layout
---------------

Link l carries phi sector l. A crossing is a frame of 14 consecutive words,
and word k carries the region at eta ring k of that sector. The fields of
the words are listed in the following table.

======  ===========  =========================================================
Word    Bits         Content
======  ===========  =========================================================
0..13   [7:0]        ECAL transverse energy of region (eta k, phi l), unsigned
0..13   [15:8]       HCAL transverse energy of region (eta k, phi l), unsigned
0       [27:16]      Bunch counter of the crossing
0       [31:28]      Reserved, covered by the CRC, ignored
1..12   [31:16]      Reserved, covered by the CRC, ignored
13      [31:16]      CRC-16 of the frame
======  ===========  =========================================================

The region ET is ECAL plus HCAL, a 9-bit value from 0 to 510.

3.2 CRC
-------

The CRC is CRC-16 with the CCITT polynomial 0x1021, initial value 0xFFFF,
no reflection of input or output and no final XOR. It covers words 0 to 12,
each taken as four bytes from bit 31 down to bit 0, followed by bits [15:0]
of word 13, taken as two bytes from bit 15 down. The 54 bytes are thus fed
most significant bit first. The result is carried in bits [31:16] of word
13.

Two check values are given. The ASCII string ``123456789`` gives 0x29B1. A
frame with bunch counter 0x123, word 0 low half 0x0201 and word k low half
((k + 1) << 8) | k for k = 1 to 13, all reserved bits zero, carries the CRC
0xABA7, so its word 13 is 0xABA70E0D.

3.3 Framing
-----------

Links run at full occupancy and show no idle word between frames, so each
receiver finds the frame boundary from the CRC. A receiver is either
hunting or in sync, and it starts hunting after reset.

While hunting, the next valid word is taken as candidate word 0. Each
following valid word is the next candidate word. A cycle with
``link_valid`` low abandons the candidate, and the next valid word starts a
new one. When candidate word 13 arrives, its CRC is checked. On a match the
receiver is in sync from the next cycle, and the word in that cycle is word
0 of the next frame. On a mismatch the word in the next cycle is skipped,
whatever its valid bit, and the valid word after it starts a new candidate,
so each failed attempt moves the phase by one word. A candidate frame is
never written to the elastic buffer. With ``link_valid`` held high, a
receiver is in sync at most 210 cycles (15 crossings) after it starts
hunting.

In sync, the word counter advances in every cycle and wraps from 13 to 0,
whatever ``link_valid`` is. A cycle with ``link_valid`` low is a lost word,
and its frame is incomplete. The phase is kept, so only that frame is lost.
At word 13 of a complete frame the CRC is checked. A mismatch is a CRC
error. Two consecutive complete frames with a CRC mismatch send the
receiver back to hunting, starting with the word after the second
mismatching word 13. An incomplete frame is not checked and neither adds
to nor clears the count of consecutive mismatches. A matching frame clears
it.

3.4 Elastic buffer
------------------

Each receiver writes its frames into four slots. A slot holds 14 region
words, a bunch-counter tag with its own valid bit, and a good flag. The
slot of a frame is chosen by a frame counter local to the receiver. The
counter is set when the receiver enters sync so that the first frame in sync
is written to slot (candidate bunch counter + 1) mod 4, and advances by one,
modulo 4, at every later frame start. The received bunch counter is used
only as the tag.

The buffer is written as follows, in sync only:

* At word 0, whatever its valid bit, the good flag of the slot is cleared.
  The tag is written from word 0 with its valid bit set when word 0 is
  valid, and its valid bit is cleared when word 0 is lost.
* Every word k writes region word k of the slot, with bits [15:0] of the
  word when it is valid and with zero when it is lost.
* A word 13 that completes a frame with no lost word and a matching CRC
  sets the good flag.

A write made from a word at the pins in cycle c is seen by a read in cycle
c + 2 and later. Tags, tag valid bits and good flags are cleared by reset,
so a slot never written since reset reads as bad. Every region word of a
slot with a valid tag has been written since the word 0 that wrote the tag.

4 Crossing Timer
================

4.1 Lock and crossing start
---------------------------

The timer is unlocked after reset. A marker is a cycle in which
``orbit_marker`` is high. The first marker seen while unlocked and not
draining (see 4.4) locks the timer. If that marker is in cycle m, crossing 0
starts with s(0) = m + 1 + D, where D is ALIGN_DELAY (0 to 63) sampled in
cycle m + 1. Crossing 0 has bunch counter 0 and the orbit-start flag. Every
following crossing starts 14 cycles after the previous one, with the bunch
counter incremented modulo 4096 and the orbit-start flag clear. STATUS.LOCKED
is set from cycle s(0).

4.2 Marker acceptance
---------------------

While locked, a marker in cycle m names the crossing that would start in
cycle m + 1 + D, with D as sampled at lock. The marker is accepted when all
of the following hold:

* cycle m + 1 + D is the start cycle of a crossing;
* the bunch counter that crossing would otherwise carry is a multiple of 4
  and at least 8, so the orbit it closes is a multiple of 4 crossings long
  and at least 8 crossings long;
* no earlier accepted marker is still pending, that is, waiting for its
  crossing to start;
* no resync is in progress.

An accepted marker makes its crossing bunch counter 0 with the orbit-start
flag. Any other marker while locked, or while a lock is pending, is an
orbit error. It is counted in ORBIT_ERROR_COUNT and otherwise ignored, so a
crossing is never cut short. Markers while draining are ignored and not
counted. The orbit length must be a multiple of 4 because the elastic
buffer slot of a crossing is its bunch counter modulo 4 (3,564 crossings is
such a length).

4.3 Link skew window
--------------------

A link is read correctly for crossing b when its word 0 of crossing b is at
the pins in a cycle from s(b) - 44 to s(b) - 2. The minimum alignment delay
for a given skew places the latest unmasked link at s(b) - 2. A link later
than the window is read with a stale tag, and a link earlier than the window
overwrites the slot before it is read. Both are alignment errors.

4.4 Resync and drain
--------------------

Writing 1 to CONTROL.RESYNC starts a resync. If the write completes in
cycle t, no crossing starts after cycle t. Crossings that started at or
before cycle t run to completion and emit their frames. A marker whose
crossing 0 would start after cycle t is dropped, with no apply and no
orbit error, and so is a marker in cycle t itself. A marker before cycle t
that is not accepted is still an orbit error. The timer is unlocked from
cycle t + 1 and draining from cycle t + 1 to cycle t + 80. Markers in those
cycles are ignored. The first marker from cycle t + 81 on locks the timer
again, as in 4.1. A resync while unlocked only starts the drain, and a
resync during a drain starts it again, with t the cycle of the later write.
The receivers are not affected by a resync.

5 Verdict and Errors
====================

5.1 Reading a crossing
----------------------

For crossing b, ring k of slot (b mod 4) of every link is read in cycle
s(b) + k. Link l is good for crossing b when all of the following hold:

* in cycle s(b) the slot's tag is valid and equals b;
* in cycle s(b) + 13 the slot's tag is valid and equals b;
* in cycle s(b) + 13 the slot's good flag is set.

The regions of link l are read as zero in every ring of crossing b when
the link is masked, or when the first of these conditions fails, that is,
when in cycle s(b) the slot's tag is invalid or differs from b. Otherwise
they are read from the slot, and the two conditions at cycle s(b) + 13 decide
only the verdict. The regions of a link that is good for the crossing are
therefore always read from its slot. The link mask is taken from the
configuration bank of the crossing's epoch (see 9.3).

5.2 Verdict
-----------

The bad-link mask of a crossing has bit l set when link l is not good for
it, masked or not. The crossing is empty when any link that is bad is not
masked. An empty crossing yields a frame whose six jet beats are all zero,
with the empty flag set and both masks in the header. A bad masked link
never empties the frame.

5.3 Error cases
---------------

The outcome of every error case is given in the following table. The
counters are described in 9.2. Counting and sticky flags do not depend on
the link mask.

=====================================  ===========================================================
Case                                   Outcome
=====================================  ===========================================================
CRC mismatch on a complete frame       CRC_ERROR_COUNT and CRC_STICKY of the link; the crossing
                                       read from that slot has the link bad (good flag clear);
                                       later crossings are unaffected
Lost word (``link_valid`` low in       INCOMPLETE_COUNT and INCOMPLETE_STICKY of the link; the
sync)                                  crossing read from that slot has the link bad; phase kept
Lost word 0                            As a lost word; the tag valid bit is cleared, so the read
                                       is also an alignment error
Two consecutive CRC mismatches         Receiver hunts (3.3); crossings read meanwhile find stale
                                       tags and are alignment errors
Wrong bunch counter in word 0,         Tag mismatch at the first or last ring read: ALIGN_ERROR_COUNT
late link, slot overwritten            and ALIGN_STICKY of the link, counted once per crossing;
during the read, slot never written    the link is bad for that crossing
Any error on a masked link             Counted as above and shown in the bad-link mask; the regions
                                       read as zero and the frame is not emptied
Marker off phase, closing an orbit     ORBIT_ERROR_COUNT; no other effect
that is not a multiple of 4 or
shorter than 8 crossings, or while
another marker is pending
Weight write in the hold window        Held with wait states until the window closes (9.4)
Resync                                 As 4.4
=====================================  ===========================================================

6 Clustering
============

6.1 Pileup subtraction
----------------------

For each ring, the regions whose raw ET is strictly below the seed threshold
are summed (sum) and counted (n). The ring mean is

   mean = (sum x R[n] + 2048) >> 12

where R[0] = 0 and R[n] = round(4096 / n) for n = 1 to 18, with halves
rounded up. The subtracted ET of a region is E = max(0, raw - mean). Masked
links contribute regions of zero ET.

The two channels are split ECAL first, so that they add up to E:

   ecal' = max(0, ecal - mean)
   hcal' = max(0, hcal - max(0, mean - ecal))

The seed threshold is taken from the bank of the crossing's epoch.

6.2 Window sums
---------------

For region (eta, phi), S is the sum of E over the 3x3 window eta - 1 to
eta + 1, phi - 1 to phi + 1, and T is the sum over the 5x5 window eta - 2
to eta + 2, phi - 2 to phi + 2. Phi wraps modulo 18. Rings outside 0 to 13
count as zero, including rings of the neighbouring crossings. S fits in 13
bits and T in 14 bits.

6.3 Seeds
---------

A region seeds a jet when E >= seed threshold and E is a local maximum
under the tie rule. E must be strictly greater than the four neighbours
(eta - 1, phi - 1), (eta - 1, phi), (eta - 1, phi + 1) and (eta, phi - 1),
and greater than or equal to the four neighbours (eta, phi + 1),
(eta + 1, phi - 1), (eta + 1, phi) and (eta + 1, phi + 1). Phi wraps and
neighbours beyond the eta edges are zero. The rule is antisymmetric for
every pair of neighbours, so two adjacent regions never both seed. Note that
a ring of equal values yields no seed, because of the wrap, and that a
region with E = 0 never seeds.

The jet of a seed has eta and phi of the seed and ET = S.

6.4 Activity veto
-----------------

The veto flag of a jet is set when

   64 x (T - S) > f x S

where f is VETO_FRACTION (0 to 255, in steps of 1/64) from the bank of the
crossing's epoch. The flag is reported in the jet beat and never removes a
jet.

6.5 Sorting
-----------

The jets of a crossing are ordered by ET, highest first, then by lower
eta, then by lower phi. The frame reports the first six. A crossing with
fewer than six seeds reports fewer jets.

7 Tagger (tag build)
====================

7.1 Patch
---------

Each of the four leading jets (jets 1 to 4 of the sorted list, where they
exist) is scored from a patch P[c][r][p] of the subtracted channels, with
channel c = 0 for ecal' and 1 for hcal', row r = 0 to 4 for eta - 2 to
eta + 2 and column p = 0 to 4 for phi - 2 to phi + 2. Phi wraps and rows
beyond the eta edges are zero. Activations are unsigned 8-bit values.

7.2 Network
-----------

Weights are signed 8-bit and biases signed 16-bit values. The layers are
defined as follows, with every sum exact.

* Convolution, for o = 0 to 3 and y, x = 0 to 2:
  A[o][y][x] = Bc[o] + sum over ky, kx = 0 to 2 and c = 0 to 1 of
  Wc[o][ky][kx][c] x P[c][y + ky][x + kx], and
  a1[o][y][x] = q(A[o][y][x], s_conv).
* Dense, for j = 0 to 3: D[j] = Bd[j] + sum over i = 0 to 35 of
  Wd[j][i] x a1_flat[i], where a1_flat[o x 9 + y x 3 + x] = a1[o][y][x],
  and a2[j] = q(D[j], s_dense).
* Output: Z = Bo + sum over j = 0 to 3 of Wo[j] x a2[j], and the score is
  q(Z, s_out).

The requantization is q(v, s) = min(255, max(0, (v + 2^(s - 1)) >> s)) for
s = 1 to 31, with an arithmetic shift, and q(v, 0) = min(255, max(0, v)). No
accumulator can exceed 24 bits. Jets that do not exist score zero, and jets
5 and 6 always score zero. The cluster build reports a score of zero for
every jet.

7.3 Parameter use
-----------------

A crossing of epoch e is scored with the weights, biases and shifts that
were in the shadow registers when the apply that started epoch e was made
(9.3). The weight write hold window of 9.4 keeps the weights unchanged
until the last layer has loaded them.

The MAC array issues 3,184 network multiply-accumulates for every crossing
(648 per jet for the convolution, 144 for the dense layer, 4 for the
output), whether the jets exist or not. MAC_OP_COUNT counts them.

8 Output Frame
==============

8.1 Beats
---------

A frame is seven beats on consecutive cycles with ``out_valid`` high: a
header, then jets 1 to 6 in sort order. ``out_valid`` is low between
frames, and ``out_data`` is zero when ``out_valid`` is low. The header beat
is laid out as in the following table.

=======  ============  ================================================
Bits     Field         Content
=======  ============  ================================================
[11:0]   BC            Bunch counter of the crossing
[12]     EMPTY         Set when an unmasked link is bad (5.2)
[13]     ORBIT_START   Set for crossing 0 of an orbit
[14]     TAG_BUILD     0 for the cluster build, 1 for the tag build
[15]     EPOCH         Configuration epoch of the crossing
[33:16]  BAD_MASK      Bad-link mask, bit 16 + l for link l
[51:34]  LINK_MASK     Link mask of the crossing's epoch, bit 34 + l
[54:52]  JET_COUNT     Number of valid jet beats, 0 when EMPTY
[63:55]  reserved      Zero
=======  ============  ================================================

A jet beat is laid out as in the following table. A jet slot with no jet,
and every jet slot of an empty frame, is all zero.

=======  ============  ================================================
Bits     Field         Content
=======  ============  ================================================
[0]      VALID         Set for a reported jet
[4:1]    ETA           Eta ring of the seed, 0 to 13
[9:5]    PHI           Phi sector of the seed, 0 to 17
[22:10]  ET            3x3 window sum S
[23]     VETO          Activity veto flag (6.4)
[31:24]  SCORE         Tagger score, jets 1 to 4 of the tag build only
[63:32]  reserved      Zero
=======  ============  ================================================

8.2 Latency
-----------

Every crossing that starts emits exactly one frame, and frames leave in
crossing order. The header of crossing b is in cycle s(b) + 28 and its last
beat in cycle s(b) + 34 in the cluster build. In the tag build they are in
cycles s(b) + 52 and s(b) + 58.

The latency is counted from the cycle in which the last word of the latest
unmasked link is at the pins to the cycle of the last output beat. With the
alignment delay at its minimum (4.3), that word is in cycle s(b) + 11, so
the latency is 23 cycles in the cluster build and 47 cycles in the tag
build. A larger alignment delay adds the same number of cycles to every
crossing.

9 Registers
===========

9.1 Access
----------

Registers are 32 bits wide at word-aligned byte addresses. ``apb_paddr``
bits [1:0] are ignored. Every access has exactly one wait state: the first
access cycle has ``apb_pready`` low and the second has it high, unless a
weight write is held (9.4). A write updates the register at the end of the
cycle in which ``apb_pready`` is high, with byte lanes selected by
``apb_pstrb``. A read returns the value the register had in the first
access cycle. ``apb_pslverr`` is set with ``apb_pready`` for an address
outside the map and for a write to a read-only register, and such a write
has no effect. A read of an address outside the map returns zero.
``apb_pprot`` is ignored.

9.2 Register map
----------------

The registers are listed in the following table. RO is read-only, RW is
read-write, W1C is write 1 to clear, W1P is a write-1 pulse that reads as
zero, and RW-S is a shadowed read-write register (9.3). Registers marked
tag, MAC_OP_COUNT included, read as zero and ignore writes without error in
the cluster build.

========  =====================  ======  ============  =====================================================
Offset    Name                   Access  Reset         Fields
========  =====================  ======  ============  =====================================================
0x000     ID                     RO      0x504A5450    Block identifier
0x004     VERSION                RO      0x00010001    Major [31:16], minor [15:0]
0x008     BUILD                  RO      see fields    TAG_BUILD [0], RINGS [15:8] = 14, SECTORS [23:16] = 18
0x010     CONTROL                W1P/RW  0             RESYNC [0] W1P, COUNTER_CLEAR [1] W1P, APPLY_HOLD [2] RW
0x014     ALIGN_DELAY            RW      0             DELAY [5:0], sampled when the timer locks
0x018     STATUS                 RO      0             LOCKED [0], DRAINING [1], MARKER_PENDING [2],
                                                       WEIGHT_HOLD [3], EPOCH [4]
0x020     LINK_MASK              RW-S    0             MASK [17:0], bit l masks link l
0x024     SEED_THRESHOLD         RW-S    16            THRESHOLD [8:0]
0x028     VETO_FRACTION          RW-S    64            FRACTION [7:0], in 1/64
0x02C     TAG_SHIFT              RW-S    0             CONV [4:0], DENSE [12:8], OUTPUT [20:16] (tag)
0x030     CRC_STICKY             W1C     0             Per link [17:0]
0x034     ALIGN_STICKY           W1C     0             Per link [17:0]
0x038     INCOMPLETE_STICKY      W1C     0             Per link [17:0]
0x040     CROSSING_COUNT         RO      0             Frames emitted [31:0], saturating
0x044     EMPTY_COUNT            RO      0             Empty frames emitted [31:0], saturating
0x048     ORBIT_ERROR_COUNT      RO      0             Orbit errors [15:0], saturating
0x04C     MAC_OP_COUNT           RO      0             Network multiply-accumulates [31:0], saturating (tag)
0x100+4l  CRC_ERROR_COUNT[l]     RO      0             CRC errors of link l [15:0], saturating
0x180+4l  ALIGN_ERROR_COUNT[l]   RO      0             Alignment errors of link l [15:0], saturating
0x200+4l  INCOMPLETE_COUNT[l]    RO      0             Incomplete frames of link l [15:0], saturating
0x300+4j  TAG_BIAS[j]            RW-S    0             BIAS [15:0], two's complement, j = 0 to 8 (tag)
0x400+i   TAG_WEIGHT bytes       RW-S    0             Weight i in byte i mod 4 of word i div 4,
                                                       i = 0 to 219 (tag)
========  =====================  ======  ============  =====================================================

The biases are Bc[0..3] at j = 0 to 3, Bd[0..3] at j = 4 to 7 and Bo at
j = 8. The weight index i runs over Wc[o][ky][kx][c] at
i = ((o x 3 + ky) x 3 + kx) x 2 + c (0 to 71), then Wd[j][k] at
i = 72 + j x 36 + k (72 to 215), then Wo[j] at i = 216 + j. Unused bits of
every register read as zero. The counters count as follows:

* CRC_ERROR_COUNT and INCOMPLETE_COUNT once per frame received in sync, as
  in 3.3;
* ALIGN_ERROR_COUNT once per crossing read with a tag mismatch (5.1);
* CROSSING_COUNT and EMPTY_COUNT once per frame emitted, when its header
  leaves;
* MAC_OP_COUNT by the number of network multiply-accumulates issued in each
  cycle.

COUNTER_CLEAR clears every counter and none of the sticky flags.

STATUS.EPOCH is the epoch of the most recently started crossing, counting a
crossing that starts in the first access cycle of the read.
STATUS.MARKER_PENDING is set from the cycle after an accepted marker, or a
marker that locks, to the cycle before its crossing starts.

9.3 Shadow registers and the configuration epoch
------------------------------------------------

Every crossing carries a one-bit configuration epoch, reported in its
header. Shadowed registers are written freely and take effect at an apply.
An apply is made in the start cycle s(0) of the crossing 0 that an accepted
or locking marker starts, unless CONTROL.APPLY_HOLD is set in that cycle.
The apply toggles the epoch, so crossing 0 and the orbit it starts carry
the new epoch, and loads the new epoch's bank from the shadows. The values
loaded are those of writes that completed before cycle s(0). The bank
holds LINK_MASK, SEED_THRESHOLD, VETO_FRACTION, TAG_SHIFT and TAG_BIAS.
The tag weights follow the same rule through the hold window of 9.4.

When APPLY_HOLD is set at s(0), the orbit starts as usual, but the epoch is
unchanged, no bank is loaded and no hold window opens. Software sets
APPLY_HOLD while it rewrites a set of registers so that a marker never
applies half of them. Reset loads both banks with the reset values of the
shadows and sets the epoch to 0.

9.4 Weight write hold window
----------------------------

In the tag build, an apply opens the hold window in cycle s(0). The window
closes when the output layer has loaded its weights for crossing 0, at most
48 cycles after s(0). A write to a TAG_WEIGHT address whose first access
cycle is in the window, or that would complete in it (s(0) included), is
held with ``apb_pready`` low until the window has closed, and then completes
as normal with one more cycle. It takes effect at the following apply.
STATUS.WEIGHT_HOLD is set while the window is open. A resync does not
shorten an open window: crossing 0 has already started and runs to
completion, so the window always closes and the port never locks up. Writes
to other registers, and all reads, are never held.

9.5 Meeting requests
--------------------

Events reach the sticky flags and the counters in fixed cycles. A CRC error
or an incomplete frame is recorded in cycle c + 2, where c is the cycle in
which word 13 of the frame is at the pins. An alignment error of crossing b
is recorded in cycle s(b) + 15. An orbit error is recorded two cycles after
its marker is at the pins, and a frame is counted in the cycle of its
header. A write 1 to clear acts in the cycle in which its write completes,
and COUNTER_CLEAR acts one cycle after its write completes. A clear and a
record that fall in the same cycle meet as the table below says.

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
Weight write in the hold window                   Held (9.4)
RESYNC and a marker in one cycle                  The marker is dropped if its crossing would start
                                                  after the cycle of the resync write
RESYNC written while a weight write is held       Not possible: the port is busy with the held write
Two markers pending                               The second is an orbit error
Access while ``rst_n`` is low                     ``apb_pready`` is low; the access does not complete
Access starting in the first cycle after reset    Completes as an access whose first access cycle is the
                                                  first cycle after the block leaves reset (10), unless
                                                  it is a held weight write (9.4)
================================================  ========================================================

10 Reset
========

``rst_n`` is asserted asynchronously and released inside the block through
a two-flop synchronizer, so the block leaves reset two rising edges after
``rst_n`` rises. While in reset, ``apb_pready``, ``apb_pslverr`` and
``out_valid`` are low, link inputs and the orbit marker are ignored, and no
frame is emitted. Reset clears all control state, unlocks the timer, sends
every receiver to hunting, clears every tag, good flag, counter and sticky
flag, and loads the shadows and both banks with their reset values.
Crossings in flight are lost, and a frame cut by reset is not completed. The
region storage is not reset. A slot that has not been written since reset has
an invalid tag, so its regions are read as zero (5.1) and its link is bad for
that crossing. An unmasked link in that state empties the frame. Links that
are idle from reset therefore yield empty frames, with their bits set in the
bad-link mask, until each is in sync and delivers whole frames. Storage
that has not been written since reset never reaches the clustering, because
a slot with a valid tag holds only words written since its word 0 (3.4),
and an untagged slot is read as zero. The block has one clock domain, so a
reset always resets the whole block.
