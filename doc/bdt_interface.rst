.. ============================================================================
.. bdt_interface.rst : ports, frames, registers and timing of the classifier
.. ============================================================================

=================================================
Pericona-JTP Trigger Classifier Interface
=================================================

1 Block Description
===================

The trigger classifier takes the output frames of several Pericona-JTP jet
processors, aligns them by bunch counter, merges their jets into one list in
global coordinates, computes a vector of 32 event features and evaluates an
ensemble of boosted decision trees on it. Every crossing it emits one
decision beat with the ensemble score and four threshold bits at a fixed
latency.

The block has one clock (``clk``, 560 MHz) and one active-low asynchronous
reset (``rst_n``). A crossing lasts 14 clocks, and the block accepts one
crossing every 14 clocks without a gap. The trigger path has no
backpressure. Configuration is over an APB4 port that shares the clock.

The top module is ``pjt_bdt_top``. Its parameters are listed in the
following table. The supported sizes are tested at (4, 4), (2, 1) and
(8, 8).

===============  =======  =======  ===============================================
Parameter        Default  Range    Meaning
===============  =======  =======  ===============================================
``NUM_INPUTS``   4        2 to 8   Number of jet processor inputs, P
``NUM_ENGINES``  4        1 to 8   Number of tree engines, E; the ensemble holds
                                   up to 14 x E trees
===============  =======  =======  ===============================================

The block is usable without the jet processor. It shares with it the frame
format of its inputs, the crossing timer and the APB access rules. The
jet processor's interface specification defines its output frame, which is
summarized in 3.1.

2 Ports and Timing Conventions
==============================

2.1 Port list
-------------

The ports of ``pjt_bdt_top`` are listed in the following table. All inputs
are sampled on the rising edge of ``clk``. All outputs are driven from
flops, except ``apb_pready``, which may also depend on internal state of
the same cycle.

=================  =====  ==========  ==================================================
Port               Dir    Width       Description
=================  =====  ==========  ==================================================
``clk``            in     1           Clock, 560 MHz
``rst_n``          in     1           Asynchronous reset, active low
``in_valid``       in     P           Beat valid, bit p for input p
``in_data``        in     P x 64      Input beats, bits [64p+63:64p] belong to input p
``orbit_marker``   in     1           Orbit marker, one cycle high per marker
``apb_psel``       in     1           APB4 select
``apb_penable``    in     1           APB4 enable
``apb_pwrite``     in     1           APB4 write
``apb_paddr``      in     16          APB4 byte address
``apb_pwdata``     in     32          APB4 write data
``apb_pstrb``      in     4           APB4 write byte strobes
``apb_pprot``      in     3           APB4 protection, accepted and ignored
``apb_prdata``     out    32          APB4 read data
``apb_pready``     out    1           APB4 ready
``apb_pslverr``    out    1           APB4 error
``out_valid``      out    1           Decision beat valid
``out_data``       out    64          Decision beat
=================  =====  ==========  ==================================================

2.2 Cycle numbering
-------------------

A value is *in cycle n* at an input when it is sampled by the rising edge
that ends cycle n, and at an output when it is driven by the edge that
starts cycle n. An internal register is *written in cycle n* when it takes
its new value at the edge that ends cycle n. Latencies are differences of
cycle numbers.

For crossing b, the cycle in which the crossing timer starts the crossing
is called s(b). While the timer runs, s(b + 1) = s(b) + 14.

3 Input Frames
==============

3.1 Beats
---------

Input p carries one jet processor output frame per crossing: a header beat
and six jet beats on consecutive cycles with ``in_valid[p]`` high. The
fields that the classifier uses are listed in the following table. Every
other bit is ignored.

======  =========  ============  ==================================================
Beat    Bits       Field         Use
======  =========  ============  ==================================================
0       [11:0]     BC            Bunch counter, selects the buffer slot and the tag
0       [12]       EMPTY         The processor emptied the frame (5.3)
0       [54:52]    JET_COUNT     Number of jet beats with VALID set
1..6    [0]        VALID         Jet present
1..6    [4:1]      ETA           Local eta ring, 0 to 13
1..6    [9:5]      PHI           Phi sector, 0 to 17
1..6    [22:10]    ET            Jet ET, unsigned
1..6    [23]       VETO          Activity veto flag
1..6    [31:24]    SCORE         Tagger score
======  =========  ============  ==================================================

Jet beat k carries jet k of that processor. A jet beat with VALID clear is
an absent jet whatever its other bits hold. A jet with ETA above 13 or PHI
above 17, or two valid jets of one frame at the same ETA and PHI, are
outside the input format, and the features of such a crossing are not
specified. They never affect framing, the verdict or the timing of the
decision beat.

3.2 Framing
-----------

A frame is a run of exactly seven beats with ``in_valid[p]`` high followed
by a cycle with ``in_valid[p]`` low. The first beat of a run is its header.
After reset a receiver ignores the input until it has seen a cycle with
``in_valid[p]`` low, so a run cut by the reset is not taken as a frame and
is not counted.

A run is a framing error in the following cases. Each run is counted at
most once.

=====================================  ==========================================
Case                                   Cycle c in which the error is shown
=====================================  ==========================================
Run of 1 to 6 beats                    The cycle with ``in_valid[p]`` low ending it
Run of 8 or more beats                 The eighth beat
Seven beats whose VALID bits are not   The cycle with ``in_valid[p]`` low after
a prefix (all set before all clear)    the seventh beat
Seven beats whose number of set VALID  As above
bits differs from JET_COUNT
=====================================  ==========================================

A framing error is recorded in cycle c + 2 in FRAMING_COUNT and
FRAMING_STICKY of the input.

3.3 Elastic buffer
------------------

Each input has a buffer of four slots. A slot holds the six jets of a frame
(bits [31:0] of each jet beat), the header's EMPTY flag, a 12-bit tag with
a tag valid bit, and a good flag. The slot of a frame is its BC modulo 4.
The buffer is written as follows:

* The header writes the slot's tag from BC with the tag valid bit set,
  clears the good flag, stores EMPTY and clears the six jets of the slot.
* Jet beat k writes jet k of the slot.
* The cycle with ``in_valid[p]`` low after the seventh beat of a run sets
  the good flag, unless the run is a framing error.

A write made from a beat at the pins in cycle c is seen by a read in cycle
c + 2 and later. Beats of a run past the seventh write nothing.

The read side (4.3) clears the tag valid bit and the good flag of the slot
of every crossing that it checks, so a slot is never taken as good for two
crossings. A clear of the read side and a set of the good flag that meet in
one cycle leave the flag clear. A clear of the read side and a header write
that meet in one cycle leave the header's tag valid, because the earliest
header that the window of 4.4 allows is written in the cycle of the check. Reset clears every tag valid bit and good
flag. So does the end of a drain (4.4), in the cycle after the last drain
cycle, and a buffer write in that cycle is lost. The jets of a slot are not
reset, and a slot never written since reset is read as bad.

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
counter 0 with the orbit-start flag. Any other marker while locked, or while
a lock is pending, is an orbit error, recorded two cycles after the marker
in ORBIT_ERROR_COUNT and otherwise ignored. An orbit must be a multiple of 4
crossings long, because the buffer slot of a crossing is its bunch counter
modulo 4. Orbits of at least 24 crossings are supported at every alignment
delay, because an accepted marker's crossing then always starts before the
next marker.

4.3 Reading a crossing
----------------------

For crossing b the read side uses slot b mod 4 of every input. In cycle
s(b) it checks the slot's tag. Jet beat k (k = 1 to 6) of the slot is read
in cycle s(b) + k. In cycle s(b) + 7 it checks the tag and the good flag
again and then clears them (3.3). Input p is good for crossing b when all
of the following hold:

* in cycle s(b) the slot's tag is valid and equals b;
* in cycle s(b) + 7 the slot's tag is valid and equals b;
* in cycle s(b) + 7 the slot's good flag is set;
* the slot's EMPTY flag is clear.

The jets of input p are read as absent (all fields zero) for crossing b
when p is masked in the crossing's bank (8.3) or when the check in cycle
s(b) fails. No stale or unwritten jet reaches the arithmetic.

4.4 Arrival window
------------------

Input p is read correctly for crossing b when its header of crossing b is
at the pins in a cycle from s(b) - 50 to s(b) - 2. A later header fails the
tag check in cycle s(b). An earlier one is overwritten by the header of
crossing b + 4 before the check in cycle s(b) + 7. Both are alignment
errors. The window holds a skew of up to 48 cycles between the earliest and
the latest input. The minimum alignment delay for a given skew places the
latest unmasked header at s(b) - 2, and its last jet beat at s(b) + 4.

Two jet processors locked to the same marker emit frames a fixed number of
cycles after that marker, which depends on their build and their own
alignment delay. The window is a limit on the arrival of the inputs, so
processors of the cluster and tag builds (24 cycles apart) fit only while
the difference of their alignment delays keeps their headers within 48
cycles of each other.

4.5 Resync and drain
--------------------

Writing 1 to CONTROL.RESYNC starts a resync. If the write completes in
cycle t, no crossing starts after cycle t. Crossings that started at or
before cycle t run to completion and emit their decision beats. A marker
whose crossing 0 would start after cycle t is dropped with no apply and no
orbit error, and so is a marker in cycle t itself. A marker before cycle t
that is not accepted is still an orbit error. The timer is unlocked from
cycle t + 1 and draining from cycle t + 1 to cycle t + 80. Markers in those
cycles are ignored. Every tag valid bit and good flag is cleared in
cycle t + 81, and the first marker from cycle t + 81 on locks the timer
again, as in 4.1. A resync while unlocked only starts the drain, and a
resync during a drain starts it again, with t the cycle of the later write.

5 Verdict and Errors
====================

5.1 Verdict
-----------

The bad-input mask of crossing b has bit p set when input p is not good for
it (4.3), masked or not. The crossing is EMPTY when any input that is bad is
not masked. A bad masked input has absent jets and never empties the
crossing. The verdict is formed in cycle s(b) + 7.

5.2 Error recording
-------------------

An input that is not good for crossing b is recorded in cycle s(b) + 8 as
one of the following, whether it is masked or not:

* an alignment error, in ALIGN_COUNT and ALIGN_STICKY, when a tag check in
  cycle s(b) or s(b) + 7 fails;
* an upstream-empty frame, in UPSTREAM_COUNT and UPSTREAM_STICKY, when both
  tag checks pass, the good flag is set and EMPTY is set;
* nothing more, when both tag checks pass and the good flag is clear,
  because its frame was a framing error, already recorded (3.2).

5.3 Error cases
---------------

The outcome of every error case is given in the following table.

=====================================  ===========================================================
Case                                   Outcome
=====================================  ===========================================================
Framing error (3.2)                    Framing error recorded; the slot is not good, so the
                                       crossing read from it has the input bad
Missing frame, input silent, late      Alignment error; the input is bad for the crossing
or early header, wrong BC, slot
overwritten during the read, slot
never written
Header EMPTY from the processor        Upstream-empty recorded; the input is bad for the crossing
Bad unmasked input                     Decision beat EMPTY, bad-input mask set, score zero
Bad masked input                       Jets absent, error recorded, bad-input mask set, beat not
                                       EMPTY
Ensemble disabled in the crossing's    Decision beat DISABLED, score zero, no decision bits
epoch
Marker off phase, closing an orbit     ORBIT_ERROR_COUNT; no other effect
that is not a multiple of 4 or
shorter than 8 crossings, or while
another marker is pending
Tree table access or TREE_COUNT        PSLVERR, no effect; a read returns zero (8.5)
write while the table is not idle
TREE_COUNT above 14 x E, ETA_OFFSET    PSLVERR, no effect
above 114
Resync                                 As 4.5
Reset                                  As 10
=====================================  ===========================================================

6 Merge and Features
====================

6.1 Global jets and the sort key
--------------------------------

The jets of every input of a crossing are placed in global coordinates. The
global eta of a jet of input p is its ETA plus ETA_OFFSET[p] of the
crossing's bank, 7 bits wide (0 to 127). Phi is common to all inputs.

The jets of a crossing are ordered by ET, highest first, then by lower
global eta, then by lower phi, then by lower input index. Jets 1 to 4 are
the first four present jets in that order, taken over all six beats of all
inputs. The order does not depend on the order of the jets within a frame.
A jet that does not exist is absent and has every field zero.

6.2 Jet sums
------------

A present jet is counted when its ET is at least HT_THRESHOLD of the
crossing's bank. Over the counted jets of all inputs:

* HT is the sum of ET (19 bits);
* NJET is their number and NVETO the number of them with VETO set;
* X is the sum of ET x COS[phi] and Y the sum of ET x SIN[phi], signed, 31
  bits each.

COS and SIN are round(2047 cos a) and round(2047 sin a) of the sector centre
angle a = (phi + 0.5) x 20 degrees, as listed in the following table. These
values are normative.

====  =====  =====  ====  =====  =====  ====  =====  =====
phi   COS    SIN    phi   COS    SIN    phi   COS    SIN
====  =====  =====  ====  =====  =====  ====  =====  =====
0     2016   355    6     -1316  1568   12    -700   -1924
1     1773   1023   7     -1773  1023   13    0      -2047
2     1316   1568   8     -2016  355    14    700    -1924
3     700    1924   9     -2016  -355   15    1316   -1568
4     0      2047   10    -1773  -1024  16    1773   -1024
5     -700   1924   11    -1316  -1568  17    2016   -355
====  =====  =====  ====  =====  =====  ====  =====  =====

6.3 Feature vector
------------------

The feature vector has 32 unsigned 16-bit features, listed in the following
table. Every value above 65,535 is saturated to 65,535. A pair feature is
zero when either jet of the pair is absent.

=========  =====================================================================
Index      Feature
=========  =====================================================================
0 to 3     ET of jets 1 to 4
4 to 7     Global eta of jets 1 to 4
8 to 11    Phi of jets 1 to 4
12 to 15   SCORE of jets 1 to 4
16 to 19   VETO of jets 1 to 4
20         HT
21         MHT = max(\|X'\|, \|Y'\|) + ((3 x min(\|X'\|, \|Y'\|)) >> 3), with
           X' = (X + 1024) >> 11 and Y' = (Y + 1024) >> 11, arithmetic shifts
22         NJET
23         NVETO
24 to 26   Eta distance \|eta_a - eta_b\| of the pairs (1, 2), (1, 3), (2, 3)
27 to 29   Phi distance min(d, 18 - d), d = \|phi_a - phi_b\|, of the same pairs
30, 31     Mass feature of the pairs (1, 2) and (1, 3)
=========  =====================================================================

The mass feature of a pair is

   mass = (ET_a x ET_b x M[min(deta, 31)][dphi] + r) >> s

with deta and dphi the pair's eta and phi distances, s the MASS_SHIFT of
the crossing's bank (0 to 31), r = 2^(s - 1) for s > 0 and r = 0 for s = 0,
and the result saturated to 65,535. M is a constant table of 32 x 10
unsigned 16-bit entries,

   M[d][q] = min(65535, floor(128 x (cosh(0.35 d) - cos(20 q degrees)) + 0.5))

for d = 0 to 31 and q = 0 to 9, computed in double precision. The table in
the RTL is generated from this formula by a committed script.

7 Tree Ensemble
===============

7.1 Trees
---------

Every tree is a complete binary tree of depth 4 with 15 nodes and 16
leaves. Node j of level L (L = 0 to 3, j = 0 to 2^L - 1) holds a feature
index (5 bits) and a threshold (16 bits, unsigned). The walk starts at node
0 of level 0. At each level it compares the selected feature with the
threshold and appends bit 0 when the feature is at most the threshold and
bit 1 otherwise, so the node of the next level is j' = 2j + bit. The bit of
level 3 selects leaf l = 2j + bit. A leaf holds a signed 16-bit value. A
shallower tree is written with threshold 0xFFFF on the nodes below its
depth and equal leaves.

Tree t (0 to 14E - 1) is row t mod 14 of engine t div 14. The trees below
TREE_COUNT take part in the score, and every other tree adds zero.

7.2 Score and decision bits
---------------------------

The score of a crossing is

   score = BIAS + sum over t < TREE_COUNT of leaf(t)

with BIAS the signed 22-bit bias of the crossing's bank. It is a signed
24-bit value and cannot overflow. Decision bit k (k = 0 to 3) is set when
the score is at least THRESHOLD[k] of the crossing's bank, compared as
signed 24-bit values.

8 Registers
===========

8.1 Access
----------

Registers are 32 bits wide at word-aligned byte addresses. ``apb_paddr``
bits [1:0] are ignored. An access has one wait state: the first access cycle
has ``apb_pready`` low and the second has it high. A read of a mapped tree
table word has three wait states, whether it is refused or not, because the
table address is registered before the table is read. A read of an unmapped
address in the table range has one. A write updates the register at the end
of the cycle in which ``apb_pready`` is high, with byte lanes selected by
``apb_pstrb``. A tree table write updates its word at the same clock edge,
but ignores ``apb_pstrb`` and always writes the whole word. A read returns
the value the register had in the first access cycle. ``apb_pslverr`` is set
with ``apb_pready`` for an address outside the map, for a write to a
read-only register and for the refused accesses of 5.3, and such an access
has no effect. The range check takes the field as it would be after the byte
strobes, and bits above the field are ignored. A refused or unmapped read
returns zero. ``apb_pprot`` is ignored.

8.2 Register map
----------------

The registers are listed in the following table. RO is read-only, RW is
read-write, W1C is write 1 to clear, W1P is a write-1 pulse that reads as
zero, RW-S is a shadowed read-write register (8.3), and RW-T is written
under the table rule (8.5). Registers indexed by input p exist for p = 0 to
P - 1 only, and bits of input masks above P - 1 read as zero and ignore
writes. Unused bits of every register read as zero.

==============  =====================  ======  ==========  =====================================================
Offset          Name                   Access  Reset       Fields
==============  =====================  ======  ==========  =====================================================
0x0000          ID                     RO      0x504A4254  Block identifier
0x0004          VERSION                RO      0x00010002  Major [31:16], minor [15:0]
0x0008          SIZE                   RO      see fields  INPUTS [3:0] = P, ENGINES [11:8] = E,
                                                           TREES [23:16] = 14 x E
0x0010          CONTROL                W1P/RW  0           RESYNC [0] W1P, COUNTER_CLEAR [1] W1P, APPLY_HOLD [2] RW
0x0014          ALIGN_DELAY            RW      0           DELAY [7:0], sampled when the timer locks
0x0018          STATUS                 RO      0x8         LOCKED [0], DRAINING [1], MARKER_PENDING [2],
                                                           TABLE_IDLE [3], ENABLE [4], EPOCH [5]
0x001C          TREE_COUNT             RW-T    0           COUNT [6:0], 0 to 14 x E
0x0020          INPUT_MASK             RW-S    0           MASK [P-1:0], bit p masks input p
0x0024          HT_THRESHOLD           RW-S    0           THRESHOLD [12:0]
0x0028          MASS_SHIFT             RW-S    0           SHIFT [4:0]
0x002C          ENABLE                 RW-S    0           ENABLE [0], the ensemble enable
0x0030          BIAS                   RW-S    0           BIAS [21:0], two's complement
0x0040+4k       THRESHOLD[k]           RW-S    0           THRESHOLD [23:0], two's complement, k = 0 to 3
0x0060+4p       ETA_OFFSET[p]          RW-S    0           OFFSET [6:0], 0 to 114
0x0080          FRAMING_STICKY         W1C     0           Per input [P-1:0]
0x0084          ALIGN_STICKY           W1C     0           Per input [P-1:0]
0x0088          UPSTREAM_STICKY        W1C     0           Per input [P-1:0]
0x00A0          CROSSING_COUNT         RO      0           Decision beats [31:0], saturating
0x00A4          EMPTY_COUNT            RO      0           EMPTY decision beats [31:0], saturating
0x00A8          ORBIT_ERROR_COUNT      RO      0           Orbit errors [15:0], saturating
0x00B0+4k       DECISION_COUNT[k]      RO      0           Beats with decision bit k set [31:0], saturating
0x0100+4p       FRAMING_COUNT[p]       RO      0           Framing errors of input p [15:0], saturating
0x0120+4p       ALIGN_COUNT[p]         RO      0           Alignment errors of input p [15:0], saturating
0x0140+4p       UPSTREAM_COUNT[p]      RO      0           Upstream-empty frames of input p [15:0], saturating
0x4000-0x7FFF   TREE                   RW-T    none        Tree table (8.4)
==============  =====================  ======  ==========  =====================================================

STATUS.EPOCH is the epoch of the most recently started crossing, counting
a crossing that starts in the first access cycle of the read, and
STATUS.ENABLE is the ensemble enable of that epoch's bank as it stands after
an apply of that cycle. STATUS.MARKER_PENDING is set from the cycle after an
accepted marker, or a marker that locks, to the cycle before its crossing
starts. STATUS.LOCKED is set from s(0). STATUS.TABLE_IDLE is the table rule of
8.5. The counters count as follows:

* FRAMING_COUNT once per framing error (3.2);
* ALIGN_COUNT and UPSTREAM_COUNT once per crossing, as in 5.2;
* CROSSING_COUNT, EMPTY_COUNT and DECISION_COUNT once per decision beat, in
  the cycle of the beat;
* ORBIT_ERROR_COUNT once per orbit error (4.2).

COUNTER_CLEAR clears every counter and none of the sticky flags.

8.3 Shadow registers and the configuration epoch
------------------------------------------------

Every crossing carries a one-bit configuration epoch, reported in its
decision beat. Shadowed registers are written freely and take effect at an
apply. An apply is made in the start cycle s(0) of the crossing 0 that an
accepted or locking marker starts, unless CONTROL.APPLY_HOLD is set in that
cycle. The apply toggles the epoch, so crossing 0 and the orbit it starts
carry the new epoch, and loads the new epoch's bank from the shadows. The
values loaded are those of writes that completed before cycle s(0). The bank
holds INPUT_MASK, every ETA_OFFSET, HT_THRESHOLD, MASS_SHIFT, ENABLE, BIAS
and every THRESHOLD. Every unit uses the bank of the crossing's epoch.

When APPLY_HOLD is set at s(0), the orbit starts as usual, but the epoch is
unchanged and no bank is loaded. Software sets APPLY_HOLD while it rewrites
a set of registers so that a marker never applies half of them. Reset loads
both banks with the reset values of the shadows and sets the epoch to 0.

8.4 Tree table
--------------

The tree table holds the nodes and leaves of every tree, one 32-bit word
each. Tree t is at byte address

   0x4000 + 0x800 x (t div 14) + 0x80 x (t mod 14)

and its words are listed in the following table. Every other address from
0x4000 to 0x7FFF, including the trees of engines at or past E, is outside
the map.

=========  =======================  ===============================================
Word       Content                  Fields
=========  =======================  ===============================================
0          Node 0 of level 0        THRESHOLD [15:0], FEATURE [20:16]
1 to 2     Nodes 0 to 1 of level 1  As above; word 2^L - 1 + j holds node j of level L
3 to 6     Nodes of level 2         As above
7 to 14    Nodes of level 3         As above
15         None                     Outside the map
16 to 31   Leaves 0 to 15           VALUE [15:0], two's complement
=========  =======================  ===============================================

A read returns the fields with every other bit zero. The tree table is not
reset. A reset in the completion cycle of a table write leaves that word
with its old value or the new one, or undefined where the reset meets the
clock edge, and every other word keeps its value. Software writes every
tree below TREE_COUNT before it sets the enable.

8.5 Table rule
--------------

The tree table and TREE_COUNT can be written, and the tree table read, only
while the table is idle. The table is idle when ENABLE is clear in the
shadow and in both banks. An orbit is at least 8 crossings long, so no
crossing of an enabled epoch is then in the feature or tree stages. Idle is
evaluated in the first access cycle, before any apply in that cycle takes
effect. A tree table access or TREE_COUNT write that finds the table not
idle ends with ``apb_pslverr`` and has no effect, and a refused read
returns zero. TREE_COUNT can be read at any time.

To change the ensemble, software clears ENABLE, waits until
STATUS.TABLE_IDLE is set (two accepted markers with APPLY_HOLD clear),
writes the table and TREE_COUNT, and sets ENABLE, which takes effect at the
next apply. Because the shadow counts, a table write after ENABLE has been
set again is refused, and an apply never enables a half-written table.

8.6 Meeting requests
--------------------

Events reach the sticky flags and the counters in fixed cycles. A framing
error is recorded in cycle c + 2 (3.2). Alignment errors and upstream-empty
frames of crossing b are recorded in cycle s(b) + 8. An orbit error is
recorded two cycles after its marker is at the pins, and a decision beat is
counted in its own cycle. A write 1 to clear acts in the cycle in which its
write completes, and COUNTER_CLEAR acts one cycle after its write
completes.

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
Tree table access whose first access cycle is     Idle is taken from the banks before the apply; the
s(0) of an apply                                  outcome is as for any other cycle (8.5)
Tree table write after ENABLE is written 1        Refused (8.5)
Good flag set and read-side clear in one cycle    The flag is clear (3.3)
Header write and read-side clear in one cycle     The header's tag is valid (3.3)
Buffer write in the cycle after a drain           Lost (3.3)
RESYNC and a marker in one cycle                  The marker is dropped if its crossing would start
                                                  after the cycle of the resync write
Two markers pending                               The second is an orbit error
Access while ``rst_n`` is low                     ``apb_pready`` is low; the access does not complete
Access starting in the first cycle after reset    Completes as an access whose first access cycle is the
                                                  first cycle after the block leaves reset (10)
================================================  ========================================================

9 Decision Beat and Latency
===========================

9.1 Beat
--------

Every crossing that starts yields exactly one beat with ``out_valid`` high,
in crossing order. ``out_data`` is zero when ``out_valid`` is low. The beat
is laid out as in the following table.

=======  ============  ================================================
Bits     Field         Content
=======  ============  ================================================
[11:0]   BC            Bunch counter of the crossing
[12]     EMPTY         An unmasked input is bad (5.1)
[13]     DISABLED      ENABLE is clear in the crossing's bank
[14]     ORBIT_START   Set for crossing 0 of an orbit
[15]     EPOCH         Configuration epoch of the crossing
[23:16]  BAD_MASK      Bad-input mask, bit 16 + p for input p
[31:24]  INPUT_MASK    Input mask of the crossing's bank, bit 24 + p
[35:32]  DECISION      Decision bits 0 to 3, zero when EMPTY or DISABLED
[59:36]  SCORE         Score, two's complement, zero when EMPTY or DISABLED
[63:60]  reserved      Zero
=======  ============  ================================================

9.2 Latency
-----------

The latency is counted from the cycle in which the last jet beat of the
latest unmasked input is at the pins to the cycle of the decision beat.
With the alignment delay at its minimum (4.4) that beat is in cycle
s(b) + 4, and the decision beat of crossing b is in cycle s(b) + 4 + L. L
depends on the size and is the same for every crossing, as listed in the
following table. A larger alignment delay adds the same number of cycles
to every crossing.

=============  ========  ========  ========  ========
Inputs P       E = 1     E = 2, 3  E = 4..7  E = 8
=============  ========  ========  ========  ========
2 to 4         39        40        41        42
5 to 8         41        42        43        44
=============  ========  ========  ========  ========

The pipeline behind these figures is listed in the following table, in
cycles after s(b), for P = 4 and E = 4.

==========================================================  ==========
Stage                                                       Cycle
==========================================================  ==========
Tag check                                                   s(b)
Jet beats read, one per cycle                               s(b) + 1 to s(b) + 6
Second check, verdict                                       s(b) + 7
Jets 1 to 4 and the jet sums final (s(b) + 15 for P > 4)    s(b) + 13
Feature vector                                              s(b) + 17
Engine sums of the 14 rows                                  s(b) + 40
Score with the bias (one more cycle per level of the        s(b) + 43
engine sum tree, ceil(log2(E + 1)))
Decision bits                                               s(b) + 44
Decision beat                                               s(b) + 45
==========================================================  ==========

10 Reset
========

``rst_n`` is asserted asynchronously and released inside the block through
a two-flop synchronizer, so the block leaves reset two rising edges after
``rst_n`` rises. While in reset, ``apb_pready``, ``apb_pslverr`` and
``out_valid`` are low, the inputs and the orbit marker are ignored, and no
beat is emitted. Reset clears all control state, unlocks the timer, clears
every tag valid bit, good flag, counter and sticky flag, and loads the
shadows and both banks with their reset values. After reset each receiver
waits for a cycle with its ``in_valid`` low (3.2). Crossings in flight are
lost. The buffer jets and the tree table are not reset. The block has one
clock domain, so a reset always resets the whole block.
