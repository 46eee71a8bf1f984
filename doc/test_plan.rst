.. ============================================================================
.. test_plan.rst : features, tests and cover points of Pericona-JTP
.. ============================================================================

======================
Pericona-JTP Test Plan
======================

1 Verification Approach
=======================

Pericona-JTP is verified with cocotb tests that compare every output frame
and register read with a transaction-level reference model of the whole
crossing. The top-level tests run on both builds, and ``pjt_sort``,
``pjt_link`` and ``pjt_tag`` also have testbenches of their own. Every
simulation binds the checkers of ``rtl/checkers`` to the units, so each test
also runs their assertions.

The checkers also hold the cover points of this plan. A cover point is a
clocked cover property, or a covergroup bin where a range of values is the
point. Verilator counts them in the coverage run (``make coverage``), summed
over every build and instance that holds the checker. Each feature in
section 3 names the test that exercises it and the cover point that shows
it was reached. A test is given as module and test name.

2 Test Modules
==============

The test modules are listed in the following table.

======================  =======  ==============================================
Module                  Builds   Scope
======================  =======  ==============================================
test_top_corners        both     Clustering corner cases
test_top_links          both     Link faults, framing recovery, reset in traffic
test_top_timer          both     Orbit markers, alignment delay and resync
test_top_config         both     Shadow registers, apply hold, register access
test_top_review         both     Directed cases from the design review
test_top_registers      both     Access timing, meetings, decode, reset values
test_top_random         both     Long random runs with skewed links
test_top_random_faults  both     Long random run with sparse link faults
test_top_cover          both     Directed cases for the cover points
test_top_cover_timing   both     Resync in the lock wait, counter clear meetings
test_top_tag            tag      Veto, weight writes and edge patches
test_top_cover_tag      tag      Tagger schedule and edge patch scores
test_top_saturation     cluster  Orbit error counter at full scale
test_link               unit     Link receivers, crossing timer and verdict
test_sort               unit     Streaming sort at 9 and at 3 candidates
test_tag                unit     Tagger against the NumPy reference
======================  =======  ==============================================

3 Features
==========

3.1 Clustering
--------------

The clustering features are covered as in the following table. A seed's
window takes a sector across the phi wrap when that sector holds ET.

==========================================  ======================================  ==================
Feature                                     Test                                    Cover point
==========================================  ======================================  ==================
Seed at phi 0 whose window takes sector 17  test_top_corners.test_phi_wrap_jet      cov_phi_wrap_low
Seed at phi 17 whose window takes sector 0  test_top_corners.test_phi_wrap_jet      cov_phi_wrap_high
Seed beside a neighbour of equal ET         test_top_corners.test_equal_plateau     cov_plateau_seed
Ring with every region at full scale        test_top_corners.test_saturated_map     cov_saturated_ring
Jet with its veto flag set                  test_top_cover.test_veto_set_and_clear  cov_veto_set
Jet with its veto flag clear                test_top_cover.test_veto_set_and_clear  cov_veto_clear
==========================================  ======================================  ==================

3.2 Sort
--------

The sort features are covered as in the following table. Ties are read
from neighbours in the final top six.

========================================  ==========================================  =========================
Feature                                   Test                                        Cover point
========================================  ==========================================  =========================
Equal ET, lower eta first                 test_sort.equal_et                          cov_tie_eta
Equal ET and eta, lower phi first         test_sort.equal_et                          cov_tie_phi
Full running list beaten by a later ring  test_top_cover.test_top_six_replaced        cov_running_list_replaced
Crossing with one to five seeds           test_top_corners.test_fewer_than_six_seeds  cov_fewer_than_six_jets
Crossing with no seed                     test_top_cover.test_zero_seeds              cov_no_jets
========================================  ==========================================  =========================

3.3 Links and Verdict
---------------------

The link features and verdict cases are covered as in the following table.
A bad link is masked or unmasked by the link mask of the crossing's epoch.

=============================================  ===============================================  ===========================
Feature                                        Test                                             Cover point
=============================================  ===============================================  ===========================
CRC mismatch on a complete frame               test_top_corners.test_crc_failure_then_clean     cov_crc_error
One CRC failure, then clean frames             test_top_corners.test_crc_failure_then_clean     cov_crc_error_then_clean
Lost word in sync                              test_top_links.test_lost_word                    cov_lost_word
Lost word 0                                    test_top_review.test_slot_lost_word_0            cov_lost_word_first
Lost word 13                                   test_top_links.test_lost_word_13                 cov_lost_word_last
Incomplete frame                               test_top_links.test_lost_word                    cov_incomplete_frame
Alignment error                                test_top_links.test_wrong_bunch_counter          cov_align_error
Unmasked link zeroed by the ring 0 tag check   test_top_idle.test_idle_links_from_reset         cov_untagged_link_zeroed
Receiver hunting after two mismatches          test_top_links.test_link_slip                    cov_rx_hunt
Receiver in sync again after hunting           test_top_links.test_link_slip                    cov_rx_relock
Crossing with every link good                  test_top_random.test_random_clean                cov_verdict_clean
Masked bad link                                test_top_links.test_dead_link_masked             cov_masked_bad_link
Only masked links bad                          test_top_links.test_dead_link_masked             cov_bad_only_masked
Only unmasked links bad                        test_top_links.test_dead_link_unmasked           cov_bad_only_unmasked
Masked and unmasked bad links in one crossing  test_top_cover.test_verdict_masked_and_unmasked  cov_bad_masked_and_unmasked
=============================================  ===============================================  ===========================

3.4 Crossing Timer
------------------

The marker, orbit error, apply and resync cases are covered as in the
following table. Each orbit error reason is counted whenever it holds, so a
marker that breaks two rules hits two points.

=============================================  ===============================================  =================================
Feature                                        Test                                             Cover point
=============================================  ===============================================  =================================
Marker locking the timer                       test_top_timer.test_align_delay_minimum          cov_marker_lock
Lock pending for the alignment delay           test_top_timer.test_align_delay_maximum          cov_lock_pending
Marker accepted while locked                   test_top_timer.test_orbit_of_101                 cov_marker_accept
Accepted marker pending                        test_top_timer.test_resync_with_marker_pending   cov_accept_pending
Marker ignored during a drain                  test_top_cover.test_resync_while_unlocked        cov_marker_while_draining
Orbit error, marker off phase                  test_top_timer.test_marker_errors                cov_orbit_error_off_phase
Orbit error, orbit not a multiple of 4         test_top_timer.test_orbit_of_101                 cov_orbit_error_not_multiple_of_4
Orbit error, orbit under 8 crossings           test_link.short_orbits                           cov_orbit_error_short_orbit
Orbit error, marker while a lock is pending    test_top_cover.test_orbit_error_kinds            cov_orbit_error_lock_pending
Orbit error, marker while a marker is pending  test_top_cover.test_orbit_error_kinds            cov_orbit_error_accept_pending
Alignment delay 0, 1 to 31, 32 to 62 and 63    test_top_timer.test_align_delay_minimum          cg_align_delay
                                               test_top_timer.test_align_delay_above_minimum
                                               test_top_timer.test_resync_with_marker_pending
                                               test_top_timer.test_align_delay_maximum
Apply at an orbit start                        test_top_config.test_shadow_writes_at_marker     cov_apply
Apply held by APPLY_HOLD                       test_top_config.test_apply_hold                  cov_apply_held
Resync while unlocked                          test_top_cover.test_resync_while_unlocked        cov_resync_unlocked
Resync while a lock is pending                 test_top_cover_timing.test_resync_mid_lock_wait  cov_resync_lock_pending
Resync while locked                            test_top_timer.test_resync_then_relock           cov_resync_locked
Resync while an accepted marker is pending     test_top_timer.test_resync_with_marker_pending   cov_resync_accept_pending
Resync while a crossing is read                test_top_review.test_resync_in_crossing_0        cov_resync_mid_crossing
Resync during a drain                          test_top_cover.test_resync_while_draining        cov_resync_draining
Resync in the cycle of a marker                test_link.drain_edges                            cov_resync_meets_marker
=============================================  ===============================================  =================================

3.5 Register File
-----------------

The bus, weight write and counter cases are covered as in the following
table. Weight writes exist in the tag build only. A row whose cover point is
none is checked by its test alone.

=============================================  ====================================================  =================================
Feature                                        Test                                                  Cover point
=============================================  ====================================================  =================================
Access with its one wait state                 test_top_config.test_register_access                  cov_apb_wait_state
Access with extra wait states                  test_top_tag.test_weight_write_in_hold_window         cov_apb_extra_wait_states
PSLVERR for an address outside the map         test_top_registers.test_address_decode                cov_pslverr_unmapped
PSLVERR for a write to a read-only register    test_top_registers.test_address_decode                cov_pslverr_read_only_write
Weight write mid-orbit                         test_top_tag.test_weight_write_mid_orbit              cov_weight_write_mid_orbit
Weight write held with PREADY low              test_top_tag.test_weight_write_in_hold_window         cov_weight_write_held
Weight write cut short by an apply             test_top_tag.test_weight_update_across_marker         cov_weight_write_cut_by_apply
Held weight write completing after the window  test_top_tag.test_weight_write_in_hold_window         cov_weight_write_after_hold
Resync during a weight apply                   test_top_review.test_held_write_resync_in_tagger      cov_resync_in_weight_window
Error counter saturated                        test_top_saturation.test_orbit_error_count_saturates  cov_counter_saturated
COUNTER_CLEAR meeting a counter increment      test_top_cover_timing.test_counter_clear_at_header    cov_counter_clear_meets_increment
Sticky flag cleared                            test_top_cover.test_sticky_clear                      cov_sticky_clear
Sticky flag set in the cycle of its clear      test_top_cover.test_sticky_set_meets_clear            cov_sticky_set_meets_clear
One wait state on every register kind          test_top_registers.test_wait_states_every_kind        none
Reads with PWDATA changing in every cycle      test_top_registers.test_read_pwdata_changes           none
Byte strobes on every writable kind            test_top_registers.test_byte_strobes_every_kind       none
Clears and reads meeting each record kind      test_top_registers.test_counter_meetings              none
Access in reset and in the two cycles after    test_top_registers.test_access_around_reset           none
Hold window close and accesses in the window   test_top_registers.test_hold_window_edges             none
Shadow write completing in s(0) - 1 and s(0)   test_top_registers.test_shadow_write_apply_edges      none
Off-phase marker in the cycle of a RESYNC      test_top_registers.test_resync_meets_marker           none
=============================================  ====================================================  =================================

3.6 Tagger and Output
---------------------

The tagger and output store cases are covered as in the following table.
Jets 1 to 4 are the four leading jets, and a jet is absent when the
crossing has fewer seeds. The tagger points are reached in the tag build
only, and the output store point in either build. The store is at its
deepest when back-to-back crossings fill it as far as the build's latency
allows, three crossings in the tag build and two in the cluster build.

=========================================  =============================================  =====================
Feature                                    Test                                           Cover point
=========================================  =============================================  =====================
Leading jet at eta 0 with a padded patch   test_top_tag.test_eta_edge_padded_patch        cov_lead_jet_eta_low
Leading jet at eta 13 with a padded patch  test_top_tag.test_eta_edge_padded_patch        cov_lead_jet_eta_high
Tag schedule with jet 1 absent             test_top_cover_tag.test_absent_jets_schedule   cov_tag_jet1_absent
Tag schedule with jet 2 absent             test_top_cover_tag.test_absent_jets_schedule   cov_tag_jet2_absent
Tag schedule with jet 3 absent             test_top_cover_tag.test_absent_jets_schedule   cov_tag_jet3_absent
Tag schedule with jet 4 absent             test_top_cover_tag.test_absent_jets_schedule   cov_tag_jet4_absent
Crossing of a new epoch at the tagger      test_top_tag.test_weight_update_across_marker  cov_tag_new_epoch
Output store at its deepest for the build  test_top_random.test_random_clean              cov_out_store_deepest
=========================================  =============================================  =====================

4 Coverage Goals
================

The coverage run fails when fewer than 90 % of the lines or of the branches
of the RTL are hit, when any cover point of the checkers has a count of
zero, and when an exclusion no longer fits its source. Exclusions are listed
with a reason in ``dv/coverage_exclusions.txt``, and an exclusion by line
number carries a hash of the lines it excludes. The checkers themselves are
excluded from line and branch coverage, and their cover points are counted
apart. Every cover point of the checkers must appear in this plan, and every
cover point named here must exist in a checker.

The run writes its results, with the count of every cover point and the
feature of each one left unhit, to ``summary.md`` in its coverage folder.

5 Trigger Classifier
====================

The trigger classifier (``pjt_bdt_top``) is verified with cocotb tests that
plan every input beat, marker and APB access of a run to the cycle. Each
decision beat and APB response is compared with the transaction-level model
of the classifier, and most tests add checks of their own on beat fields,
latency and register values. The tree engines also have a testbench of their
own, which compares the engine sums with a Python reference. Every build
binds the checkers listed in ``rtl/checkers_bdt.f``, which include the
crossing timer checker of the jet processor.

5.1 Test Modules
----------------

The test modules are listed in the following table. The default size is
four inputs and four engines, the small size two inputs and one engine, and
the large size eight inputs and eight engines.

=====================  =====================  ===============================================
Module                 Sizes                  Scope
=====================  =====================  ===============================================
test_bdt_random        default, small, large  Random jets on skewed inputs, shadow writes
test_bdt_throughput    default                2,000 crossings back to back, full ensemble
test_bdt_errors        default, small, large  Framing, alignment, upstream-empty, orbit errors
test_bdt_jets          default, small, large  Sort ties across inputs, few jets
test_bdt_registers     default, small, large  Access rules, table rule, TREE_COUNT
test_bdt_reset         default, small         Reset in traffic, accesses around reset
test_bdt_random_state  default                Traffic from a random start state
test_bdt_ensemble      default, large         Trained ensemble, table read-back
test_bdt_config        default, small, large  Shadow registers, applies, enable switches
test_bdt_values        default, small, large  Thresholds, saturation, sparse crossings, ties
test_bdt_review        default, small, large  Directed cases at the edges of framing and timing
test_bdt_timer         default, small, large  Resync, alignment delay limits, orbit errors
test_bdt_cover         default, small, large  Directed cases for the cover points
test_engine            engine testbench       Tree engines at one, four and eight engines
=====================  =====================  ===============================================

5.2 Framing and Buffer
----------------------

The framing and buffer cases are covered as in the following table. A run
is a frame when it has seven beats and its VALID bits agree with JET_COUNT.

=========================================  =======================================  =======================
Feature                                    Test                                     Cover point
=========================================  =======================================  =======================
Frame of seven beats                       test_bdt_random.test_random_skewed       cov_good_frame
Frames one idle cycle apart                test_bdt_cover.test_register_meetings    cov_back_to_back_frames
Run of 1 to 6 beats                        test_bdt_errors.test_framing_errors      cov_short_run
Run of 8 or more beats                     test_bdt_errors.test_framing_errors      cov_overrun
VALID bits not a prefix or not JET_COUNT   test_bdt_errors.test_framing_errors      cov_bad_valid_bits
Framing error recorded                     test_bdt_errors.test_framing_errors      cov_framing_error
Run cut by reset not counted               test_bdt_review.test_reset_at_each_beat  none
Header write meeting the read-side clear   test_bdt_review.test_window_limits       cov_header_meets_clear
Good flag set meeting the read-side clear  test_bdt_review.test_window_limits       cov_good_meets_clear
Slots cleared at the end of a drain        test_bdt_timer.test_resync_drain_relock  cov_flush
Header lost in the cycle after a drain     test_bdt_timer.test_resync_drain_relock  cov_flush_drops_header
=========================================  =======================================  =======================

5.3 Crossing Timer
------------------

The lock, marker, resync and apply cases are covered as in the following
table. The timer is the one of the jet processor, and its cover points are
counted here over the classifier runs only.

=============================================  ========================================  =================================
Feature                                        Test                                      Cover point
=============================================  ========================================  =================================
Marker locking the timer                       test_bdt_timer.test_alignment_delay_zero  cov_marker_lock
Lock pending for the alignment delay           test_bdt_timer.test_alignment_delay_max   cov_lock_pending
Alignment delay 0, 1 to 31, 32 to 62 and 63    test_bdt_timer.test_alignment_delay_zero  cg_align_delay
                                               test_bdt_random.test_random_masked_input
                                               test_bdt_random.test_random_skewed
                                               test_bdt_cover.test_resync_in_each_state
Alignment delay 255                            test_bdt_timer.test_alignment_delay_max   none
Crossing 0 with the orbit-start flag           test_bdt_timer.test_orbit_errors_phase    cov_orbit_start
Marker accepted while locked                   test_bdt_timer.test_long_random_run       cov_marker_accept
Accepted marker pending                        test_bdt_timer.test_orbit_error_pending   cov_accept_pending
Marker ignored during a drain                  test_bdt_timer.test_resync_drain_relock   cov_marker_while_draining
Orbit error, marker off phase                  test_bdt_timer.test_orbit_errors_phase    cov_orbit_error_off_phase
Orbit error, orbit not a multiple of 4         test_bdt_errors.test_orbit_errors         cov_orbit_error_not_multiple_of_4
Orbit error, orbit under 8 crossings           test_bdt_timer.test_orbit_errors_phase    cov_orbit_error_short_orbit
Orbit error, marker while a lock is pending    test_bdt_timer.test_orbit_errors_phase    cov_orbit_error_lock_pending
Orbit error, marker while a marker is pending  test_bdt_timer.test_orbit_error_pending   cov_orbit_error_accept_pending
Resync while unlocked                          test_bdt_cover.test_resync_in_each_state  cov_resync_unlocked
Resync while a lock is pending                 test_bdt_cover.test_resync_in_each_state  cov_resync_lock_pending
Resync while locked                            test_bdt_cover.test_resync_in_each_state  cov_resync_locked
Resync while an accepted marker is pending     test_bdt_timer.test_resync_drain_relock   cov_resync_accept_pending
Resync while a crossing is read                test_bdt_cover.test_resync_in_each_state  cov_resync_mid_crossing
Resync during a drain                          test_bdt_cover.test_resync_in_each_state  cov_resync_draining
Resync in the cycle of a marker                test_bdt_timer.test_resync_drain_relock   cov_resync_meets_marker
Apply at an orbit start                        test_bdt_config.test_shadow_apply_edges   cov_apply
Apply held by APPLY_HOLD                       test_bdt_config.test_shadow_apply_edges   cov_apply_held
=============================================  ========================================  =================================

5.4 Read Side and Verdict
-------------------------

The slot checks, the verdict and the error records are covered as in the
following table. Points kept per input count when any input reaches them.

========================================  ========================================  ====================
Feature                                   Test                                      Cover point
========================================  ========================================  ====================
Crossing with every input good            test_bdt_random.test_random_skewed        cov_all_good
Bad unmasked input, crossing EMPTY        test_bdt_errors.test_silent_input         cov_empty
Unmasked input read as absent             test_bdt_errors.test_silent_input         cov_zeroed_unmasked
Input good again after a bad crossing     test_bdt_errors.test_silent_input         cov_good_after_bad
Only masked inputs bad                    test_bdt_errors.test_masked_input_errors  cov_bad_only_masked
Alignment error recorded                  test_bdt_errors.test_alignment_errors     cov_align_error
Header after s(b) - 2                     test_bdt_review.test_window_limits        cov_late_header
Slot overwritten before the second check  test_bdt_review.test_window_limits        cov_overwritten_slot
Headers at s(b) - 50 and s(b) - 2         test_bdt_review.test_window_limits        none
Upstream-empty frame recorded             test_bdt_errors.test_upstream_empty       cov_upstream_empty
Input bad from a framing error            test_bdt_errors.test_framing_errors       cov_framing_bad
========================================  ========================================  ====================

5.5 Merge and Features
----------------------

The merge and feature cases are covered as in the following table. Jets 1
to 4 are the leading jets of the crossing over all inputs.

=======================================  =========================================  ====================
Feature                                  Test                                       Cover point
=======================================  =========================================  ====================
Running top four beaten by a later beat  test_bdt_throughput.test_throughput        cov_full_list_beaten
Jets 1 and 2 at equal ET                 test_bdt_jets.test_ties_across_inputs      cov_equal_et
Ties at one ET and global position       test_bdt_values.test_ties_at_one_position  none
One to three jets                        test_bdt_jets.test_few_jets                cov_fewer_than_four
No jet                                   test_bdt_values.test_few_and_no_jets       cov_no_jets
ETA_OFFSET of 114 and global eta 127     test_bdt_values.test_eta_ring_limits       none
Jets 1 and 2 across the phi wrap         test_bdt_random.test_random_skewed         cov_phi_wrap
HT saturated                             test_bdt_values.test_saturated_features    cov_ht_saturated
MHT saturated                            test_bdt_values.test_saturated_features    cov_mht_saturated
Mass feature saturated                   test_bdt_values.test_saturated_features    cov_mass_saturated
MASS_SHIFT of 0 and 31                   test_bdt_random.test_mass_shift_ends       none
Jets with PHI above 17                   test_bdt_cover.test_phi_outside_format     none
=======================================  =========================================  ====================

5.6 Tree Ensemble and Score
---------------------------

The engine and score cases are covered as in the following table. An
engine row is live when its tree is below TREE_COUNT.

=========================================  ============================================  ======================
Feature                                    Test                                          Cover point
=========================================  ============================================  ======================
Tree table write                           test_bdt_registers.test_register_readback     cov_table_write
Tree table read                            test_bdt_ensemble.test_table_read_back        cov_table_read
Table write while disabled crossings walk  test_bdt_registers.test_table_idle_rule       cov_write_during_walk
Crossings back to back in the engines      test_bdt_throughput.test_throughput           cov_back_to_back
Engine with its last rows not live         test_bdt_registers.test_tree_count_one        cov_partial_engine
Engine with no live row                    test_bdt_registers.test_tree_count_one        cov_engine_off
Engine with every row live                 test_bdt_registers.test_tree_count_full       cov_engine_full
Negative engine sum                        test_engine.extreme_leaves                    cov_negative_sum
Score equal to a threshold                 test_bdt_values.test_score_at_thresholds      cov_score_at_threshold
Decision bit set                           test_bdt_values.test_score_at_thresholds      cov_decision_set
Decision bit clear                         test_bdt_values.test_score_at_thresholds      cov_decision_clear
Negative score                             test_bdt_values.test_score_at_thresholds      cov_negative_score
Ensemble disabled in the epoch             test_bdt_config.test_enable_switch_in_flight  cov_disabled
Crossings of both epochs scored            test_bdt_config.test_enable_switch_in_flight  cov_both_epochs
Two crossings in the score store           test_bdt_throughput.test_throughput           cov_two_in_flight
Trained ensemble against its reference     test_bdt_ensemble.test_trained_ensemble       none
=========================================  ============================================  ======================

5.7 Registers
-------------

The bus, table rule and counter cases are covered as in the following
table.

===========================================  ==================================================  =================================
Feature                                      Test                                                Cover point
===========================================  ==================================================  =================================
Register reset values and read-back          test_bdt_registers.test_register_readback           none
PSLVERR for a write to a read-only register  test_bdt_registers.test_refused_accesses            cov_pslverr_read_only_write
Tree table access refused while not idle     test_bdt_registers.test_table_idle_rule             cov_table_refused
Table read three cycles after a write        test_bdt_config.test_table_access_edges             cov_table_read_after_write
Table read waiting in an apply cycle         test_bdt_cover.test_register_meetings               cov_table_access_at_apply
Shadow write in and before the apply cycle   test_bdt_config.test_shadow_apply_edges             none
COUNTER_CLEAR meeting a counter increment    test_bdt_cover.test_register_meetings               cov_counter_clear_meets_increment
Sticky flag set in the cycle of its clear    test_bdt_cover.test_register_meetings               cov_sticky_set_meets_clear
Wait states of every kind and table reads    test_bdt_registers.test_wait_states_every_kind      none
Reads and table reads with changing PWDATA   test_bdt_registers.test_read_pwdata_changes         none
Byte strobes on every writable kind          test_bdt_registers.test_byte_strobes_every_kind     none
Clears and reads meeting each record kind    test_bdt_registers.test_counter_meetings            none
Access in the first two cycles after reset   test_bdt_registers.test_access_after_reset_edges    none
Access in reset and right after it           test_bdt_reset.test_access_during_reset             none
                                             test_bdt_reset.test_access_first_cycle_after_reset
Table write completing just before reset     test_bdt_reset.test_reset_after_table_write         none
Reset in a table write's completion cycle    pjt_bdt_gate_table_reset_tb (gate level)            none
===========================================  ==================================================  =================================

5.8 Decision Beat
-----------------

The decision beat cases are covered as in the following table. The
latency is measured against the figure of section 9.2 of the interface
specification in every module that keeps an input at the minimum delay.

=====================================  ============================================  =================
Feature                                Test                                          Cover point
=====================================  ============================================  =================
EMPTY beat                             test_bdt_errors.test_silent_input             cov_beat_empty
DISABLED beat                          test_bdt_config.test_enable_switch_in_flight  cov_beat_disabled
Beat with decision bits set            test_bdt_random.test_random_skewed            cov_beat_decision
Three crossings pending at the output  test_bdt_throughput.test_throughput           cov_three_pending
Fixed latency at full rate             test_bdt_throughput.test_throughput           none
Reset with crossings in flight         test_bdt_reset.test_reset_mid_traffic         none
=====================================  ============================================  =================

5.9 Coverage Goals
------------------

The classifier is gated apart from the jet processor in the same coverage
run. The run builds the classifier at the default size and the engine
testbench at four engines, and runs every module of section 5.1 that is
listed at the default size, and the engine test. The gate fails when fewer
than 90 % of the lines or of the branches of the classifier files
(``rtl/pjt_bdt_*.sv``) are hit, when a cover point of a checker in
``rtl/checkers_bdt.f`` has a count of zero over the classifier runs, when
such a point is missing from sections 5.2 to 5.8, and when a point named
there exists in none of those checkers. Files that both designs use, such
as the crossing timer, are counted once under the jet processor. A row whose
cover point is none is checked by its test alone.

The small and large sizes are left out of the coverage run. Between them
they add a single branch to the default size, the arm of the merge output
that only a build of five to eight inputs takes, and that arm is excluded
with its reason.

6 Particle-Flow Correlator
==========================

The particle-flow correlator (``pjt_pf_top``) is verified with cocotb tests
that plan every input frame, marker and APB access of a run to the cycle.
Each output frame and APB response is compared with the transaction-level
model of the correlator, and the tests add checks of their own on header
fields, latency and register values. The link unit also has a testbench of
its own, which compares the link, PUPPI and track sums with a Python
reference. Every build binds the checkers listed in ``rtl/checkers_pf.f``,
which include the crossing timer checker of the jet processor and the
cluster receiver checker of the classifier. Their cover points are counted
here over the correlator runs only.

6.1 Coverage Runs
-----------------

The modules that run in the coverage run are listed in the following table.
The default size is two calorimeter inputs and two track links.

====================  ================  =================================================
Module                Build             Scope
====================  ================  =================================================
test_pf_review        default           Directed cases from the design review
test_pf_errors        default           Framing, CRC, alignment and upstream-empty errors
test_pf_registers     default           Access rules, shadows, epoch and clears
test_pf_orbit         default           Orbit errors, resync and the drain
test_pf_windows       default           Header windows and silent inputs
test_pf_cover         default           Directed cases for the cover points
test_pf_saturation    default           ORBIT_ERROR_COUNT held past its 16-bit limit
test_link             link testbench    Link unit at four inputs and four links
====================  ================  =================================================

6.2 Crossing Timer
------------------

The lock, marker, resync and apply cases are covered as in the following
table. The four tests named for cg_align_delay reach its four bins in the
order given.

=============================================  ================================================  =================================
Feature                                        Test                                              Cover point
=============================================  ================================================  =================================
Marker locking the timer                       test_pf_review.test_f1_moving_clusters            cov_marker_lock
Lock pending for the alignment delay           test_pf_review.test_f1_moving_clusters            cov_lock_pending
Alignment delay 0, 1 to 31, 32 to 62 and 63    test_pf_review.test_f5_early_after_reset          cg_align_delay
                                               test_pf_errors.test_track_errors
                                               test_pf_registers.test_shadow_apply_and_hold
                                               test_pf_cover.test_resync_before_and_during_lock
Marker accepted while locked                   test_pf_review.test_f2_full_rate                  cov_marker_accept
Accepted marker pending                        test_pf_review.test_f2_full_rate                  cov_accept_pending
Marker ignored during a drain                  test_pf_orbit.test_resync_in_flight               cov_marker_while_draining
Orbit error, marker off phase                  test_pf_orbit.test_orbit_errors                   cov_orbit_error_off_phase
Orbit error, orbit not a multiple of 4         test_pf_orbit.test_orbit_errors                   cov_orbit_error_not_multiple_of_4
Orbit error, orbit under 8 crossings           test_pf_orbit.test_orbit_errors                   cov_orbit_error_short_orbit
Orbit error, marker while a lock is pending    test_pf_orbit.test_two_markers_pending            cov_orbit_error_lock_pending
Orbit error, marker while a marker is pending  test_pf_orbit.test_two_markers_pending            cov_orbit_error_accept_pending
Resync while unlocked                          test_pf_cover.test_resync_before_and_during_lock  cov_resync_unlocked
Resync while a lock is pending                 test_pf_cover.test_resync_before_and_during_lock  cov_resync_lock_pending
Resync while locked                            test_pf_review.test_f5_early_after_resync         cov_resync_locked
Resync while an accepted marker is pending     test_pf_orbit.test_resync_during_drain            cov_resync_accept_pending
Resync while a crossing is read                test_pf_orbit.test_resync_in_flight               cov_resync_mid_crossing
Resync during a drain                          test_pf_orbit.test_resync_during_drain            cov_resync_draining
Resync in the cycle of a marker                test_pf_orbit.test_resync_in_flight               cov_resync_meets_marker
Apply at an orbit start                        test_pf_review.test_f1_moving_clusters            cov_apply
Apply held by APPLY_HOLD                       test_pf_registers.test_shadow_apply_and_hold      cov_apply_held
=============================================  ================================================  =================================

6.3 Receivers
-------------

The framing and buffer cases of both kinds of receiver are covered as in
the following table. A point that both receiver checkers hold is reached
when either of them reaches it.

=============================================  ================================================  =======================
Feature                                        Test                                              Cover point
=============================================  ================================================  =======================
Good cluster or track frame                    test_pf_review.test_f2_full_rate                  cov_good_frame
Cluster frames one idle cycle apart, or track  test_pf_windows.test_window_edges_minimum_delay   cov_back_to_back_frames
frames back to back
Cluster run of 1 to 6 beats                    test_pf_errors.test_calo_errors                   cov_short_run
Cluster run of 8 or more beats                 test_pf_errors.test_calo_errors                   cov_overrun
Cluster VALID bits wrong                       test_pf_errors.test_calo_errors                   cov_bad_valid_bits
Track CRC mismatch                             test_pf_errors.test_track_errors                  cov_crc_error
Track valid dropped in a frame                 test_pf_errors.test_track_errors                  cov_valid_dropped
Track beat of the wrong type in a frame        test_pf_errors.test_track_errors                  cov_wrong_type
Track framing error while idle                 test_pf_errors.test_track_errors                  cov_idle_error_no_close
Header write meeting the read-side clear       test_pf_windows.test_window_edges_minimum_delay   cov_header_meets_clear
Good flag set meeting the read-side clear      test_pf_windows.test_window_edges_minimum_delay   cov_good_meets_clear
Track header meeting the close of its slot     test_pf_cover.test_header_meets_close             cov_header_meets_close
Track slot still open at the read-side clear   test_pf_windows.test_window_edges_minimum_delay   cov_open_at_clear
Header dropped by the flush after a drain      test_pf_cover.test_resync_before_and_during_lock  cov_flush_drops_header
=============================================  ================================================  =======================

6.4 Read Side and Verdict
-------------------------

The slot checks, the verdict and the error records are covered as in the
following table. Points kept per input count when any input reaches them.

===========================================  =================================================  ============================
Feature                                      Test                                               Cover point
===========================================  =================================================  ============================
Crossing with every input good               test_pf_review.test_f2_full_rate                   cov_all_good
Bad unmasked input, crossing EMPTY           test_pf_errors.test_track_errors                   cov_empty
Only masked inputs bad                       test_pf_errors.test_masked_input_errors            cov_bad_only_masked
Unmasked calorimeter input read as absent    test_pf_errors.test_calo_errors                    cov_calo_zeroed_unmasked
Unmasked track link read as absent           test_pf_errors.test_silent_track_link              cov_track_zeroed_unmasked
Cluster header after the first check         test_pf_windows.test_window_edges_minimum_delay    cov_calo_late_header
Cluster header written after the check       test_pf_windows.test_window_edges_minimum_delay    cov_calo_written_after_check
Track header after the first check           test_pf_cover.test_track_header_after_first_check  cov_track_late_header
Track slot open at the second check          test_pf_windows.test_window_edges_minimum_delay    cov_track_open_at_check
Track link bad without an alignment error    test_pf_errors.test_track_errors                   cov_track_crc_bad
Upstream-empty frame recorded                test_pf_errors.test_calo_errors                    cov_upstream_empty
Cluster framing error recorded               test_pf_errors.test_calo_errors                    cov_calo_framing_error
Track framing error recorded                 test_pf_errors.test_track_errors                   cov_track_framing_error
Track CRC error recorded                     test_pf_errors.test_track_errors                   cov_track_crc_error
Slots cleared at the end of a drain          test_pf_review.test_f5_early_after_resync          cov_flush
===========================================  =================================================  ============================

6.5 Vertex, Link and PUPPI
--------------------------

The vertex, link and PUPPI cases are covered as in the following table. A
point that both the vertex and the link checker hold is reached when either
of them reaches it. Every entry of the reciprocal table is read in a PUPPI
term by test_pf_cover.test_every_dr2_min, which steps DR2_MIN from 1 to
255.

===========================================  ========================================  ====================================
Feature                                      Test                                      Cover point
===========================================  ========================================  ====================================
Vertex bins tied, or a track tied between    test_pf_review.test_f2_full_rate          cov_tie
two clusters
Crossing without a vertex                    test_pf_review.test_f4_calo_latest        cov_invalid
Vertex found or frame sent back to back      test_pf_review.test_f2_full_rate          cov_back_to_back
Link across phi 0                            test_pf_review.test_f2_full_rate          cov_link_across_phi_zero
Vertex and pile-up track on one cluster      test_pf_review.test_f3_same_clock_pair    cov_vertex_and_pileup_on_one_cluster
PUPPI sum saturated                          test_pf_review.test_f7_puppi_cap          cov_puppi_sum_saturated
Linked track sum saturated                   test_link.saturated_sums                  cov_track_sum_saturated
Alpha below the weight table                 test_pf_review.test_f1_moving_clusters    cov_alpha_clamped_low
Alpha above the weight table                 test_pf_review.test_f7_puppi_cap          cov_alpha_clamped_high
Negative neutral remainder                   test_pf_review.test_f3_same_clock_pair    cov_negative_remainder
Neutral candidate dropped at weight 0        test_pf_review.test_f7_puppi_cap          cov_zero_weight_dropped
Four neutral candidates kept in one group    test_pf_review.test_f2_full_rate          cov_four_kept
===========================================  ========================================  ====================================

6.6 Sort and Output
-------------------

The sort and output frame cases are covered as in the following table.

==========================================  =======================================  =======================
Feature                                     Test                                     Cover point
==========================================  =======================================  =======================
More than 13 candidates                     test_pf_review.test_f2_full_rate         cov_more_than_13
Charged step with every new entry ahead     test_pf_review.test_f2_full_rate         cov_charged_all_above
Neutral step with every new entry ahead     test_pf_review.test_f1_moving_clusters   cov_neutral_all_above
Candidates 1 and 2 at equal pT              test_pf_review.test_f7_puppi_cap         cov_equal_pt
EMPTY frame                                 test_pf_errors.test_track_errors         cov_empty_frame
Frame with 13 candidates                    test_pf_review.test_f2_full_rate         cov_thirteen_candidates
Overflow recorded                           test_pf_review.test_f2_full_rate         cov_overflow
No vertex recorded                          test_pf_review.test_f4_calo_latest       cov_no_vertex
Frame with the orbit-start flag             test_pf_review.test_f1_moving_clusters   cov_orbit_start
Two crossings pending at the output         test_pf_review.test_f2_full_rate         cov_two_pending
==========================================  =======================================  =======================

6.7 Registers
-------------

The bus and counter cases are covered as in the following table. A row
whose cover point is none is checked by its test alone.

===========================================  ===================================================  =================================
Feature                                      Test                                                 Cover point
===========================================  ===================================================  =================================
Write to an address outside the map          test_pf_registers.test_reset_values_and_map          cov_unmapped_write
Read of an address outside the map           test_pf_registers.test_reset_values_and_map          cov_unmapped_read
Write to a read-only register                test_pf_registers.test_refused_writes_and_strobes    cov_read_only_write
Write of a refused value, for each rule      test_pf_registers.test_refused_writes_and_strobes    cov_value_refused
COUNTER_CLEAR meeting a counter increment    test_pf_registers.test_clears_meeting_events         cov_counter_clear_meets_increment
Sticky flag set in the cycle of its clear    test_pf_registers.test_clears_meeting_events         cov_sticky_set_meets_clear
Shadow write completing in an apply cycle    test_pf_registers.test_shadow_apply_and_hold         cov_write_at_apply
Orbit error at full-scale ORBIT_ERROR_COUNT  test_pf_saturation.test_orbit_error_count_saturates  cov_counter_saturated
One wait state on every register kind        test_pf_registers.test_wait_states_every_kind        none
Reads with PWDATA changing in every cycle    test_pf_registers.test_read_pwdata_changes           none
W1C and CONTROL byte strobes                 test_pf_registers.test_strobes_sticky_and_control    none
Clears and reads meeting each record kind    test_pf_registers.test_counter_meetings              none
Access in the first two cycles after reset   test_pf_registers.test_access_after_reset_edges      none
===========================================  ===================================================  =================================

6.8 Coverage Goals
------------------

The correlator is gated apart from the other designs in the same coverage
run. The run builds the correlator at the default size and the link unit
testbench at four inputs and four links, and runs the modules of section
6.1. The gate fails when fewer than 90 % of the lines or of the branches of
the correlator files (``rtl/pjt_pf_*.sv``) are hit, when a cover point of a
checker in ``rtl/checkers_pf.f`` has a count of zero over the correlator
runs, when such a point is missing from sections 6.2 to 6.7, and when a
point named there exists in none of those checkers. Files that the
correlator shares with the other designs are counted under them.
