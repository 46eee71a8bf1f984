.. ============================================================================
.. design_review.rst : review findings and the tests that cover them
.. ============================================================================

====================
Design Review Record
====================

1 First Review of the Plan
==========================

The plan was reviewed against the requirements by working concrete cases
through it: operations meeting on one state, full stores, errors and resets
in mid-operation, and the budgets. The findings and their resolution are
listed in the following table. The last column names the test or run that
covers each finding, or says that none exists yet.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 26 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Tag build: the veto flags of a jet were read by position at beat
       time, after crossing N+2 had started to rewrite that half of the veto
       map, so frames carried the flags of another crossing.
     - serious
     - The six flags are read in the clock after the top six is final and
       held with the jet list, in both builds (interface 6.4).
     - ``test_top_tag.test_veto_on_consecutive_crossings`` (tag build),
       with the veto flag of every jet compared with the model in all
       top-level tests
   * - 2
     - Links run at full occupancy, so after a mid-traffic reset or a lost
       word a receiver that waits for an idle gap never finds word 0 again.
     - serious
     - CRC-based frame hunting with a one-word slip. A lost word keeps the
       phase (interface 3.3).
     - ``test_top_links.test_reset_mid_traffic``, ``test_lost_word`` and
       ``test_link_slip`` in both builds, and the link unit tests
       ``framing_from_reset``, ``link_slip`` and ``crc_errors``
   * - 3
     - An orbit of 101 crossings makes crossings 100 and 0 share buffer slot
       0, so the last frame of every orbit is empty.
     - serious
     - Orbits must be a multiple of 4 crossings. Other markers are orbit
       errors (interface 4.2).
     - ``test_top_timer.test_orbit_of_101``, and the random runs of
       ``test_top_random`` with orbits of a multiple of 4 crossings
   * - 4
     - A link masked from the next orbit and bad in the last crossing of the
       old orbit is read unmasked but judged with the new mask, so corrupted
       jets leave unflagged. Veto fraction, shifts and the header mask split
       the same way.
     - serious
     - Every crossing carries a configuration epoch. Small parameters have
       two banks, and weights load per layer at first use (interface 9.3).
     - ``test_top_config.test_shadow_writes_at_marker`` in both builds
       and ``test_top_tag.test_weight_update_across_marker``
   * - 5
     - Word 13 lost on a link leaves the stale good flag of the crossing
       four earlier in the slot, so stale data passes as good.
     - serious
     - Word 0 clears the good flag, and only a good word 13 of a complete
       frame sets it (interface 3.4).
     - ``test_top_links.test_lost_word_13`` and
       ``test_lost_words_7_to_13`` in both builds
   * - 6
     - A resync between an accepted marker and crossing 0 left a held weight
       write waiting for a load that never came, so the APB port hung.
     - serious
     - The apply is made at the start of crossing 0, a resync before it
       drops the marker, and a started crossing always completes its layer
       loads (interface 4.4, 9.3, 9.4).
     - ``test_top_review.test_held_write_resync_in_tagger`` and
       ``test_resync_in_crossing_0`` (tag build)
   * - 7
     - The final top six exists for one clock, and the tagger fetched jets 2
       to 4 later from a register holding the next crossing's ring 0.
     - minor
     - The output unit and the tagger capture the list on its valid pulse.
     - ``test_top_random`` and ``test_top_random_faults`` in the tag
       build, which compare every frame with the model
   * - 8
     - A three-entry output store overflows when the tag latency is near 49.
     - minor
     - The store holds four crossings, with an overflow assertion.
     - The store overflow assertion of the output checker, bound in every
       simulation
   * - 9
     - A marker in the middle of 60 weight writes applies half a weight set.
     - minor
     - The APPLY_HOLD control bit (interface 9.3).
     - ``test_top_tag.test_weight_update_across_marker``, with and
       without APPLY_HOLD
   * - 10
     - Alignment delay 0 would read crossing 0 in the marker's own cycle.
     - minor
     - The delay counts from the registered marker (interface 4.1).
     - ``test_top_timer.test_align_delay_minimum`` and
       ``test_align_delay_maximum``, and the link unit tests
       ``align_delay_minimum`` and ``align_delay_maximum``
   * - 11
     - The slot tags of a dead link are never written, so the verdict reads
       uninitialised storage.
     - minor
     - Tags, tag valid bits and good flags are reset flops outside the
       storage wrapper (interface 3.4).
     - ``test_top_links.test_dead_link_masked`` and
       ``test_dead_link_unmasked``, also run from a random start state
       (``make test`` target ``random-state-cluster-test_top_links``)
   * - 12
     - The map as one 8,064-bit array would become a one-port macro that
       cannot write a ring and read a patch in one clock.
     - minor
     - Each half is its own flop array.
     - ``make synth``: the tag build netlist contains no memory macro
   * - 13
     - The tag to cluster area ratio was estimated at 2.38 to 2.57 against a
       limit of 2.5.
     - risk
     - Synthesize the MAC array and the map as soon as they exist.
     - ``make synth``: ratio 2.35 against the limit of 2.50

2 Second Review of the Plan
===========================

A second reading of the plan produced the cases in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 26 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - APPLY_HOLD set after one apply: the next accepted marker toggled the
       epoch without loading the bank, so the orbit ran with the parameters
       of two orbits earlier, and a weight write waited for a load that the
       hold suppressed, locking the APB port.
     - serious
     - APPLY_HOLD is sampled at the apply point. When it is set the epoch
       stays, nothing is loaded and no hold window opens (interface 9.3).
     - ``test_top_review.test_apply_hold_after_apply`` in both builds
   * - 15
     - A corrupted bunch counter in word 0, or a lost word 0, pointed the
       frame at the slot of an earlier, unread crossing, so a good crossing
       was destroyed or passed with another crossing's data.
     - serious
     - In sync the slot comes from a local frame counter, word 0 always
       clears that slot's good flag, and the received counter is only the
       tag (interface 3.4).
     - ``test_top_review.test_slot_wrong_bc_crc_recomputed``,
       ``test_slot_wrong_bc_crc_stale`` and ``test_slot_lost_word_0`` in
       both builds
   * - 16
     - A resync after crossing 0 had loaded new convolution weights let it
       finish with old dense and output weights, or released the write hold
       so that the shadows changed before the later loads.
     - serious
     - The apply happens only when crossing 0 starts. A resync before that
       drops the marker, and after it every layer load completes while the
       hold window stays closed to weight writes (interface 4.4, 9.4).
     - ``test_top_review.test_resync_in_crossing_0`` and
       ``test_resync_before_crossing_0``

3 Review of the Landed Block
============================

A review of the block as built, and the sign-off runs that followed it,
produced the cases in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 26 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - The test plan had no cover points, so line and branch figures were
       the only measure of what the tests reached, and ``make coverage``
       failed on nothing.
     - serious
     - Cover properties and covergroups for every feature of the test plan
       in the bound checkers. ``make coverage`` fails below 90 % of lines or
       branches, on an unhit point and on an exclusion that no longer fits
       its source.
     - ``make coverage`` with the points of ``doc/test_plan.rst``, and the
       new modules ``test_top_cover``, ``test_top_cover_tag``,
       ``test_top_cover_timing`` and ``test_top_saturation``
   * - 18
     - Mutants m24 and m25 were recorded as proved, but each proof joined
       its lemmas by a hand argument.
     - serious
     - m24 is proved by a miter of the whole tagger at full size. m25 is
       killed by the tagger test's check that the score output holds its
       value between valid pulses.
     - ``make mutants`` (``formal/equiv/m24.sby`` and ``test_tag``)
   * - 19
     - The proof that the streaming merge equals a full sort held only at
       2-bit ET and leaned on helper properties of this design.
     - serious
     - The proof is split into lemmas at full width: the ring network
       ranks its candidates, one merge step keeps the top six of its two
       sorted lists, the running list equals an insertion-built reference,
       and that reference is the top six of every candidate so far.
     - ``make formal`` (``formal/README.rst``)
   * - 20
     - Reads could pass the end of arrays in the register file, the RAM
       wrapper and the tag schedule, giving X in simulation and any value in
       a netlist.
     - minor
     - Every index is bounded by the array's size or guarded in the decode,
       and the elaboration check fails on that warning.
     - ``make elab``, ``test_top_registers`` and ``test-unit-tag``
   * - 21
     - The MAC busy figure came from the design's own count in the tagger's
       unit testbench over eight crossings.
     - minor
     - A testbench probe counts enabled MACs every clock in the tag build's
       2,000-crossing random run and checks 3,184 multiply-accumulates per
       crossing from the model's layer sizes.
     - ``test_top_random.test_random_clean`` (tag build)
   * - 22
     - The specification gave no cycle for the record of a link or orbit
       error, a frame count, or the action of COUNTER_CLEAR, so "set wins"
       and "clear wins" could not be checked at the pins.
     - minor
     - The cycles are given in interface 9.5, and the model follows them.
     - ``test_top_cover.test_sticky_set_meets_clear``,
       ``test_crc_sticky_meets_clear`` and
       ``test_top_cover_timing.test_counter_clear_at_header``,
       ``test_counter_clear_at_crc_record`` and
       ``test_counter_clear_at_alignment_record``
   * - 23
     - With unmasked links idle from reset, or with a word lost in the first
       frame that a slot takes after reset, storage that was never written
       is read and its unknown values run through the clustering units until
       the verdict empties the frame. The frames are correct, but the
       arithmetic assertions of the bound checkers fail in four-state
       simulation.
     - minor
     - The read side zeroes the regions of a link whose slot tag at the
       first ring is invalid or names another crossing, as it does for a
       masked link. The tag is compared in its capture cycle against both
       bunch counters the crossing can carry, so the select behind the read
       register stays one level deep. On the write side, every word in sync
       writes its region word, and a lost word writes zero, so a slot with a
       valid tag holds no word older than its word 0. Frames are unchanged,
       because such a link is bad for the crossing (interface 3.4, 5.1, 10).
     - ``test_top_idle`` in both builds and from the random start state
       (``test_lost_word_after_reset`` for the lost words), with the link
       checker's ``a_untagged_region_zero`` and ``a_tagged_region_passed``
       and the receiver checker's ``a_tagged_slot_written``
   * - 24
     - ``pjt_tag.sv`` was in no routed layout, because the tagger has no
       size parameter and its submodule layouts leave out its own logic.
     - minor
     - The tagger is also laid out whole.
     - ``make pnr`` (layout ``pjt_tag``)

4 Review of the Classifier Plan
===============================

The trigger classifier's plan was reviewed against the requirements and the
jet processor's interface specification, by working cases in ordinary
operation, at limits, errors and mode changes, and against the budgets. The
findings and their resolution are listed in the following table. The
classifier's interface specification is ``bdt_interface.rst``, and its tests
are the modules ``test_bdt_*`` run by ``bdt.mk``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 26 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - C1
     - An input falls silent after BC 9. Its four slots keep tags 6 to 9
       with good flags, and in the next orbit crossings 6 to 9 are scored
       on jets an orbit old, neither EMPTY nor counted.
     - serious
     - The read side clears the tag valid bit and the good flag of every
       slot that it checks, and every flag is cleared at the end of a
       drain, before the timer can lock again (classifier interface 3.3,
       4.5).
     - ``test_bdt_review.test_silent_over_orbit`` (masked and unmasked) and
       ``test_bdt_errors.test_silent_input`` at every size
   * - C2
     - With eight processors tiling eta (offsets 0 to 98), a 6-bit offset
       stops at 63, so the upper inputs land on the rings of input 4 and the
       eta features and tie order are wrong on every crossing.
     - serious
     - Offsets are 7 bits wide, global eta reaches 127, and an offset
       above 114 is refused with PSLVERR (interface 6.1, 8.2).
     - ``test_bdt_review.test_tiled_offsets`` at (8, 8) with offsets 0 to
       98 and jets on the top rings, and
       ``test_bdt_config.test_eta_offset_limit``
   * - C3
     - An eighth valid beat clears the good flag too late for the check, so
       a long run is read as good and the crossing is not EMPTY.
     - minor
     - The good flag is set only by the low cycle after the seventh beat,
       and the check comes one cycle after the last read (interface 3.2,
       3.3, 4.3).
     - ``test_bdt_review.test_runs_on_latest_input`` (runs of 6, 8 and 14
       beats on the latest input at the minimum alignment delay) and
       ``test_bdt_errors.test_framing_errors``
   * - C4
     - Reset released in mid-frame: a jet beat is taken as a header, a
       made-up BC writes a slot, and a framing error is counted on a healthy
       input.
     - minor
     - After reset a receiver waits for a cycle with valid low before it
       accepts a header (interface 3.2).
     - ``test_bdt_review.test_reset_at_each_beat`` (reset at each of the
       seven beat positions, FRAMING_COUNT and FRAMING_STICKY checked) and
       ``test_bdt_reset.test_reset_mid_traffic``
   * - C5
     - If the feature unit's output register doubles as the level-0 copy,
       the last tree rows of every crossing compare against the next
       crossing's features.
     - risk
     - Every level has its own feature copy, loaded in the cycle before its
       level takes row 0 and held for 14 cycles, and the output register is
       separate. The feature checker asserts the hold.
     - ``test_bdt_review.test_last_rows_fast_features`` (56 trees whose
       last rows split on features that change every crossing), the random
       runs, and the engine testbench ``test_engine``
   * - C6
     - At eight inputs the six-level sort network does not fit two levels
       in a clock, and the one-clock top-four merge is a feedback loop of
       about 1.7 ns.
     - risk
     - One compare level per clock above four inputs, a merge built as a
       parallel compare of the held and incoming jets, and a latency that
       is constant for each size (interface 9.2).
     - ``make synth-bdt`` at (4, 4) and (8, 8): neither the network nor
       the merge loop is among the latest paths
   * - C7
     - Software sets the enable shadow and goes on writing the table.
       Writes up to the apply succeed and crossing 0 runs enabled on a
       part-new table.
     - risk
     - The table is idle only while the enable is clear in the shadow and
       in both banks, evaluated in the first access cycle (interface 8.5).
     - ``test_bdt_review.test_table_after_enable`` and
       ``test_bdt_config.test_table_access_edges`` (writes after the enable,
       before and in the cycle of the apply, PSLVERR and the table read
       back)
   * - C8
     - A cluster processor at alignment delay 0 and a tag processor at 63
       arrive 87 cycles apart against a 42-cycle window, so the early input
       is bad on every crossing.
     - risk
     - The specification states the arrival window of the inputs, s(b) - 50
       to s(b) - 2 for the header, not a limit on the processors' settings
       (interface 4.4).
     - ``test_bdt_review.test_window_limits`` (headers at both limits and
       one cycle past each), ``test_bdt_errors.test_alignment_errors`` and
       the system test ``test_system``

5 Review of the Correlator Plan
===============================

The particle-flow correlator's plan was reviewed against the requirements
and the interface specifications of the jet processor and the classifier,
by working cases in ordinary operation, at limits, errors and mode changes,
and against the budgets. The findings and their resolution are listed in the
following table, with one finding (F8) that came up later, when the model's
hand-worked vertex cases were written. The correlator's interface
specification is ``pf_interface.rst``, and its top-level tests are the
modules ``test_pf_*`` run by ``pf.mk``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 26 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - The cluster registers take crossing b + 1 before the last accumulate
       of crossing b, which was to move position, ET and sums into the
       finish register. Crossing b's neutral candidates get b + 1's ET and
       position.
     - serious
     - The finish register takes presence, position and ET from the
       cluster registers in their last clock holding b, and the sums at the
       last accumulate, by two enables. Every staged copy carries its bunch
       counter, and the link checker asserts that the fields and sums of a
       finish entry carry the same one (interface 9).
     - ``test_pf_review.test_f1_moving_clusters`` at the default and large
       sizes, with the bound checker of the link unit on
   * - F2
     - One running top-13 register serves 12 charged groups and C / 4
       neutral groups a crossing, more than 14 group clocks. The next
       crossing's first charged group clears the list while the neutral
       groups still arrive.
     - serious
     - Two running registers in a chain: the charged register during the
       replay, then a neutral register that takes the charged list and sums
       and merges the neutral groups (interface 9).
     - ``test_pf_review.test_f2_full_rate`` at P = 1, 2 and 4 with 12
       tracks on every link, and ``test_pf_throughput``
   * - F3
     - A primary-vertex track and a pile-up track replay in the same clock.
       Their terms were summed before the from-vertex gate, so both or
       neither were dropped.
     - risk
     - The from-vertex flag has its own stage and gates each track's terms
       and charged candidate before the sum of the T terms (interface 9).
     - ``test_pf_review.test_f3_same_clock_pair``, and the link unit's own
       testbench ``test_link``
   * - F4
     - With the jet beats read earlier than the track stream, the latency
       differs by one clock between a calorimeter input latest and a track
       link latest.
     - minor
     - The jet reads are placed so that both kinds have their last beat at
       the pins in s + 10 at the late edge and are checked in one cycle,
       s + 13 (interface 4.4).
     - ``test_pf_latency`` and ``test_pf_review.test_f4_calo_latest`` and
       ``test_f4_track_latest``
   * - F5
     - Clearing every flag when the timer locks drops frames already in,
       so crossing 0 of an early input comes out EMPTY.
     - minor
     - Tags and flags clear at reset and in the cycle after a drain ends,
       as in the classifier (interface 3.4).
     - ``test_pf_review.test_f5_early_after_reset`` and
       ``test_f5_early_after_resync``
   * - F6
     - A 10-bit z_PV and a beyond-13 count do not fit the 64-bit header.
     - minor
     - The header carries the 5-bit vertex bin, and the number beyond 13
       follows from the two counts and is kept in OVERFLOW_COUNT
       (interface 7.2).
     - Every header compared with the model in every top-level test
   * - F7
     - A PUPPI_PT_CAP of 300 squares to 90,000, which the 16-bit operand
       truncates.
     - minor
     - PUPPI_PT_CAP is an 8-bit field (interface 8.2).
     - ``test_pf_review.test_f7_puppi_cap``
   * - F8
     - A peak that fills one z0 bin gives three equal three-bin sums, and
       with the lower bin winning the vertex sits one bin low. At the
       default DZ_MAX of 32 the upper half of the peak's own tracks become
       pile-up.
     - serious
     - Equal three-bin sums go to the larger centre bin, and only then to
       the lower bin (interface 6.3).
     - ``test_vertex.test_single_bin_vertex_sits_on_its_bin`` and
       ``test_lower_bin_wins_tie`` of the model, the vertex checker's
       reference, and every top-level test

6 Review of the Shared Register Modules
=======================================

The move of the three register files onto one APB port, one saturating
counter and one error log, and of the two input units onto one crossing
timer, was reviewed against the three interface specifications by working
cases through the shared modules cycle by cycle. The review had the
specifications and the plan of the shared modules only. Its findings and
their resolution are listed in the following table.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 26 22

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - S1
     - A tree table write completes with ``apb_pready`` in cycle c + 1, but
       the table request leaves from a flop in c + 2. A reset asserted in
       c + 2 clears that flop, so the completed write is lost although the
       table is not reset.
     - minor
     - The table address and data are registered in the first access
       cycle, and the write goes out in the completion cycle with the write
       decode of the port's registered word as its enable (classifier
       interface 8.1). The address and data have no reset, so a reset in
       the completion cycle can only drop the write (8.4).
     - ``test_bdt_reset.test_reset_after_table_write``, and
       ``make gate-reset-table-bdt`` on the routed register file
   * - S2
     - In the cluster build a TAG_WEIGHT write around an apply would be
       held or cut, and with no tagger to end the hold window every later
       weight write would wait forever.
     - risk
     - The weight write decode, and with it the hold and the cut, is gated
       by TAG_BUILD, as in release 1.0.
     - ``test_top_registers.test_hold_window_edges`` in the cluster build
   * - S3
     - STATUS.WEIGHT_HOLD taken from the window flop alone reads zero in the
       apply cycle, where a weight write is already held.
     - risk
     - STATUS.WEIGHT_HOLD is the same apply-or-window term that holds the
       write.
     - ``test_top_registers.test_hold_window_edges``, which reads STATUS in
       every cycle of the window
   * - S4
     - A counter that saturates by incrementing unless all ones wraps when
       its step is above one (MAC_OP_COUNT, PILEUP_COUNT), for example from
       0xFFFFFFFE with a step of 3.
     - risk
     - The shared counter clamps on the carry out of the sum.
     - ``counter.sby`` tasks ``count32_mac`` and ``count32_pileup``
   * - S5
     - A PREADY that passes through the cancel gate of the port is no longer
       a flop output in the correlator, whose outputs all come from flops.
     - risk
     - The correlator ties the cancel to zero, so PREADY is the port's
       ready flop.
     - ``make synth-pf``, where ``apb_pready`` is driven by that flop
   * - S6
     - The classifier's error table refused every TREE_COUNT access while
       the table is not idle, while the table rule lets TREE_COUNT be read
       at any time.
     - minor
     - The error table and the table rule refuse only a TREE_COUNT write
       (classifier interface 5.3 and 8.5), as the block already did.
     - ``test_bdt_registers.test_table_idle_rule``
