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
test_top_registers      both     Counter clear, address decode, reset values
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
table. Weight writes exist in the tag build only.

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
