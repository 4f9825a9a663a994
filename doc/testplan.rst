.. =============================================================================
.. testplan.rst : coverage measurement and cover points of the test plan
.. =============================================================================

##############################
Test plan and coverage figures
##############################

1. Design
=========

The cocotb suites run on the simulator in ``make test``. The simulator counts
no line or branch coverage, so ``make coverage`` runs the same suites again on
Verilator, built with line and branch coverage, the bound assertions and the
cover properties of ``dv/checkers``. A unit suite builds the checkers of its
unit, and every top-level suite builds ``tm_top_chk.f``, which holds the
checkers of the top and of every unit in it. Each suite starts from a random
two-state state as under ``make test`` (``-x-initial unique`` at build and
``+verilator+rand+reset+2`` with the run's seed), and is judged by
``dv/lib/check_results.py`` with the list of known issues. An assertion that
fires while a listed test runs belongs to that test's issue, and one that
fires in any other test fails the suite. A suite that fails,
crashes, writes no coverage data or runs no test fails the target.

Both targets run the suites through ``dv/lib/run_suites.py`` on ``JOBS``
workers. A suite whose tests took more than ``SHARD_SECONDS`` (300 s) in all,
by the times recorded in ``dv/lib/times_test.txt`` for the simulator and in
``dv/lib/times_coverage.txt`` for Verilator, is split into shards of whole
tests, each chosen by ``COCOTB_TEST_FILTER``. Where Verilator has no time
for a suite, that of the simulator is taken. The tests are dealt longest first to the
lightest shard, and the last shard runs every test that no other shard names,
so a test added since the times were recorded still runs once. The longest
jobs start first, except that a suite with no recorded time runs whole and
starts ahead of them all. The shards of a suite are merged into one results file,
log and coverage file and judged together by ``dv/lib/check_results.py``, so
every suite keeps one line in the summary. A shard that writes no results or
runs no test fails its suite, and so does a test that ran twice. Under
``make coverage`` each Verilator model, one per top, file lists and defines,
is built once at ``-O1`` ahead of the suites that share it. ``make ci`` runs
its steps side by side under ``make -j``, and each runner takes a slot of
make's jobserver for every worker past its first, so together they run at
most ``JOBS`` jobs. The mutants start when ``make test`` has finished, and
the closing count fails a suite that has no line or two in the summary.
``make suite-times`` records the times of the last runs. The present times
were recorded on a machine shared with other runs, so only their ratios to
each other and to ``SHARD_SECONDS`` matter.

The results of a suite go to ``build/coverage/run/test/<suite>``, with its
shards in folders below it. ``dv/lib/coverage_report.py`` then merges
the suites and writes ``build/coverage/summary.txt`` with the figures of every
unit, the cover points, every line and branch not hit and every exclusion.
``build/coverage/merged.dat`` serves ``verilator_coverage --annotate``.
``make cov-<suite>`` runs one suite the same way, for a look at its data.

2. Measured quantities
======================

2.1 Units
---------

A unit is the set of RTL files of one ``rtl/<unit>.f`` build. A file listed
in several builds belongs to the smallest of them, and the files of
``rtl/tm_common.f`` and ``rtl/include`` to ``tm_common``. The top unit keeps
only the files that no other build lists. Files under ``dv/`` are never
counted. A file of instances and continuous assignments only (``tm_common.v``,
``tm_fwd.v``, ``tm_pdelay.v``, ``tm_supervision.v``, ``tm_ring_port.v``) has no
line or branch point, and any other RTL file without coverage data fails the
target.

2.2 Lines and branches
----------------------

The same point seen in several hierarchies or builds (a unit in its own suite
and in the top) is counted once, as hit if any run hit it.

=========  ==================================================================
Figure     Definition
=========  ==================================================================
line       a source line inside a Verilator line or branch point, hit when a
           point through it was hit
branch     a Verilator branch point: each arm of an ``if``, each ``case``
           item and each arm of a ``?:`` operator
=========  ==================================================================

Continuous assignments carry no line point in Verilator, so the line figure
covers the procedural code, and the ``?:`` arms of continuous assignments
are counted as branches.

2.3 Threshold and exclusions
----------------------------

The target fails when the line or the branch figure of any unit, or of the
total, is below 90 %. Every exclusion is listed in
``dv/coverage_exclusions.txt`` with its reason, and a gap is closed with a
test, not an exclusion. An entry names a file and a piece of source text that
must match exactly one line, so an entry that no longer matches fails the
target instead of excluding another line. The table lists the exclusions.

=====================================  ==========================================================
Excluded                               Reason
=====================================  ==========================================================
``rtl/common/asap7/*.v``, whole files  simulation models of the ASAP7 RAM macros, which replace
                                       them in synthesis
=====================================  ==========================================================

3. Cover points
===============

Each cover point is a ``cover property`` in a bound checker
``dv/checkers/tm_cover_*.sv``, which the suites named below list in their
file lists, so that both simulators build them. The target fails when a point
of the table has no hit in the Verilator run of the suite that holds its test,
or when that test did not pass. The hit is counted over the whole suite run.
``make coverage-tests``, outside CI, runs each named test alone and fails
when it does not hit every point the table gives it.

The skew points are counted at the duplicate table. With a skew of 64
frames, the late copy of number ``s`` is looked up while ``top`` is
``s`` + 63, the oldest number of the window. With a skew of 65 it is looked
up after ``s`` + 64 has committed, one number behind the window. A bypass
refused because of a queued frame is a ring decision for the other ring while
that egress has a frame queued for the four cycles in which admission
answers. A held interlink copy counts as settled before its admission when
the settlement comes before the switch answers the ring decision that carries
it. Reset under traffic counts a reset while a frame is open on the port's
input or output.

The transparent-clock edits are counted at the editor's input, when the
first beat of a frame with that edit is taken, and the two-step edits by the
editor's fill and read of the residence table. A residence entry is taken
when a Follow_Up lookup hits it and counts again when the editor's read
frees it. The peer-delay responder is counted when the egress takes its
one-step Pdelay_Resp or the Pdelay_Resp_Follow_Up of a two-step answer, and
the initiator when a complete exchange starts its arithmetic. A filter
restart is a restart while either valid bit of ``PD_STATUS`` is set. The
fault points count the unit's event pulses of the ``PD_*`` counters. A gated
second is a second reached by counting while the PPS gate is closed, and a
gated pulse completes its width with the gate closed.

A mode point counts a decision of the forwarding unit for a frame of ring
port A or B (a LAN port in DANP), or for an interlink frame, while ``CTRL``
selects the mode. The trailer points look at a frame that ends good where a
trailer is expected, on the LAN ports in DANP and on the interlink in HSR-PRP
RedBox mode. They count a valid trailer with the port's own LAN identifier, a
wrong suffix, and the right suffix with a wrong size. A wrong LAN identifier
is counted by the unit's ``WRONG_LAN`` event.

The interlink points of the duplicate table count the verdict of an
interlink LOOKUP, its deferral and its settlement, which drops the frame when
the ring copy it waited for ended good and sends it when that copy failed. A
window restart by the skew-time rule is counted apart for ring and interlink
frames, and a sweep start while a ring LOOKUP waits counts as a sweep in
traffic. Two points count several interlink frames deferred at once and a
settlement that passes an older open deferral, and two more a final LOOKUP
of a ring port in DANP and one that records its number. The forwarding unit
has a point of its own with the name ``c_il_settle_out_of_order``, for the
same event in its deferral queue, so the name has a row for each unit.

The supervision points count a grant to each requester of the node table's
arbiter, both supervision updates waiting while a learn is offered, a learn
waiting in its register for the grant, an offer merged with the waiting learn
of its MAC, an offer of another MAC dropped while a learn waits, and a waiting
learn cleared by a disabled interlink and by a mode change. An entry
break is a sweep visit that raises the one-path flag of an entry, and an own
break the rise of the own flag. A forget is a sweep visit that frees an
entry, and a sweep restart a sweep that starts again while the table is still
being cleared. A proxy frame is counted at its last beat.

The vote points count the outcome of each round the vote decides. The
whole-second points count rounds in which A and B take part with different
whole seconds: a tie-break that keeps A or keeps B, one made in HOLDOVER, the
kept ring source agreeing with the PPS, split from it or alone, no majority
outside LOCKED and HOLDOVER or with neither W 0, and A and B in agreement.
The lone-ring points count a round in which one ring source takes part and
is rejected in LOCKED or HOLDOVER, once with the PPS left to carry the round
and once with no source left. The top-level tests below place whole-second
rounds against the model, and a jump of one second seen alike on both rings,
which still steps.

* ``top_servo.test_ring_a_second_off_while_locked`` (LOCKED)
* ``top_servo.test_rings_a_second_apart_while_locking`` (LOCKING)
* ``top_servo.test_holdover_second_off_on_return`` (HOLDOVER)
* ``top_servo.test_one_second_step_alike_on_both_rings`` (the jump)

A round in which one ring source takes part alone with whole seconds other
than 0, while both ring sources are enabled and the clock is LOCKED or
HOLDOVER, has no cover point either. The ring is rejected, and the PPS goes
on alone or the round uses no offset, so the round timer counts it as missed
when it runs out. The top-level tests below place it.

* ``top_servo.test_follow_up_loss_with_ring_b_off`` (ring B a second off,
  A's Follow_Up lost, with the PPS)
* ``top_servo.test_follow_up_loss_with_ring_b_off_without_pps`` (the same
  without the PPS)
* ``top_servo.test_grandmaster_step_on_one_ring`` (a jump of one second seen
  on A alone, through HOLDOVER and UNSYNCHRONIZED to a step)

The transition points follow the clock state table of the interface
specification, section 3.16.4, with the servo enabled, and the two missed
round transitions count only when a missed round causes them. A step in
LOCKING keeps the state and restarts the lock counter. A disable point counts
the servo disabled in one of the four states other than FREE_RUN. Two more
points count the servo disabled while the vote holds a closed round, and
enabled again before the servo has taken that round.

The withdrawal points count the cancel of a stream start request by the
stage it meets, for the interlink and the host apart. A request cancelled
before its pick could not have been granted in that cycle and has nothing
later under way, and one cancelled at its pick would have been granted in
that cycle. A cancel at the charge meets the pick being registered, and one
at the grant masks it. The return points count a grant given back after it
reached the ingress, and both streams giving back an amount in one cycle.
The adapter points count a dropped request or grant of a first beat by its
cause: the beat withdrawn by its source (at the host also by the multiplexer
of a disabled port), the port disabled, or a mode sweep. A stray grant,
which arrives with no first beat offered in the cycle before, is counted
apart, and so is a drop in the cycle in which the grant arrives, which the
adapter returns at once.

The table lists the cover points.

===================================  ===========================================================  ==================  ========================================================
Cover point                          Event                                                        Observed in         Test
===================================  ===========================================================  ==================  ========================================================
``c_both_copies_same_cycle``         LOOKUP of both copies of one frame in the same cycle         ``tm_dup_table``    ``dup_table.same_cycle_copies``
``c_window_wrap``                    lookup in a window across the wrap of the number             ``tm_dup_table``    ``dup_table.sequence_wrap``
``c_skew_64``                        late copy at the oldest number of the window                 ``tm_dup_table``    ``dup_table.skew_63_64_early_corrupt``
``c_skew_65``                        late copy one number behind the window                       ``tm_dup_table``    ``dup_table.skew_beyond_window``
``c_fcs_after_cut_through_a``        ring A frame leaves B and ends with an FCS error             ``tm_switch``       ``top_errors.test_fcs_error_after_cut_through``
``c_fcs_after_cut_through_b``        ring B frame leaves A and ends with an FCS error             ``tm_switch``       ``top_errors.test_fcs_error_after_cut_through``
``c_runt``                           runt counted on a ring port                                  ``tm_mac_rx``       ``mac_rx.runts_and_oversize``
``c_oversize``                       oversize frame counted on a ring port                        ``tm_mac_rx``       ``mac_rx.runts_and_oversize``
``c_bypass_taken``                   ring frame takes the bypass to the other ring                ``tm_switch``       ``switch.test_basic_paths``
``c_bypass_refused_queued_a``        ring A frame finds a frame queued at B                       ``tm_switch``       ``switch.test_interlink_held_by_saturated_rings``
``c_bypass_refused_queued_b``        ring B frame finds a frame queued at A                       ``tm_switch``       ``switch.test_interlink_held_by_saturated_rings``
``c_stash_use``                      entry written to the stash                                   ``tm_dup_table``    ``dup_table.churn_hot_sets``
``c_stash_evict``                    stash entry evicted                                          ``tm_dup_table``    ``dup_table.churn_hot_sets``
``c_suppress_hit``                   lookup matches the suppression list                          ``tm_dup_table``    ``dup_table.suppression_list``
``c_ring_reserve_used_up``           ring frame starts with the ingress reserve used up           ``tm_cell_writer``  ``switch.test_ring_reserve_used_up``
``c_tail_drop_class0``               tail drop in class 0 of a ring egress                        ``tm_switch``       ``top_cover.test_tail_drop_every_class``
``c_tail_drop_class1``               tail drop in class 1 of a ring egress                        ``tm_switch``       ``top_cover.test_tail_drop_every_class``
``c_tail_drop_class2``               tail drop in class 2 of a ring egress                        ``tm_switch``       ``top_cover.test_tail_drop_every_class``
``c_tail_drop_class3``               tail drop in class 3 of a ring egress                        ``tm_switch``       ``top_cover.test_tail_drop_every_class``
``c_tail_drop_class4``               tail drop in class 4 of a ring egress                        ``tm_switch``       ``top_cover.test_tail_drop_every_class``
``c_tail_drop_class5``               tail drop in class 5 of a ring egress                        ``tm_switch``       ``top_cover.test_tail_drop_every_class``
``c_tail_drop_class6``               tail drop in class 6 of a ring egress                        ``tm_switch``       ``top_cover.test_tail_drop_every_class``
``c_tail_drop_class7``               tail drop in class 7 of a ring egress                        ``tm_switch``       ``top_cover.test_tail_drop_every_class``
``c_drr_deficit_carried``            class turn begins with the deficit left from its last turn   ``tm_egress``       ``switch.test_drr_deficit_carried``
``c_interlink_held_off``             interlink first beat waits with ``tready`` low               ``tm_switch``       ``switch.test_interlink_held_by_saturated_rings``
``c_host_held_off``                  host first beat waits with ``tready`` low                    ``tm_switch``       ``switch.test_stream_past_small_class_limit``
``c_hold_settled_before_admission``  held interlink copy settled before the decision is answered  ``tm_switch``       ``switch.test_holds_settled_early_and_late``
``c_hold_settled_after_admission``   held interlink copy settled after the decision is answered   ``tm_switch``       ``switch.test_holds_settled_early_and_late``
``c_cancel_request_il``              interlink request cancelled before it could be picked        ``tm_switch``       ``switch.test_withdraw_both_streams``
``c_cancel_request_host``            host request cancelled before it could be picked             ``tm_switch``       ``switch.test_withdraw_both_streams``
``c_cancel_pick_il``                 interlink request cancelled in the cycle of its pick         ``tm_switch``       ``switch.test_withdraw_every_stage``
``c_cancel_pick_host``               host request cancelled in the cycle of its pick              ``tm_switch``       ``switch.test_withdraw_every_stage``
``c_cancel_charge_il``               interlink pick cancelled while it is registered              ``tm_switch``       ``switch.test_withdraw_every_stage``
``c_cancel_charge_host``             host pick cancelled while it is registered                   ``tm_switch``       ``switch.test_withdraw_every_stage``
``c_cancel_grant_il``                interlink grant masked by a cancel in its cycle              ``tm_switch``       ``switch.test_withdraw_every_stage``
``c_cancel_grant_host``              host grant masked by a cancel in its cycle                   ``tm_switch``       ``switch.test_withdraw_every_stage``
``c_return_grant_il``                interlink grant returned by its ingress                      ``tm_switch``       ``switch.test_withdraw_every_stage``
``c_return_grant_host``              host grant returned by its ingress                           ``tm_switch``       ``switch.test_withdraw_every_stage``
``c_return_both_streams``            both streams give back a granted amount in one cycle         ``tm_switch``       ``switch.test_withdraw_both_streams``
``c_rx_drop_withdrawn``              claim of a first beat dropped, the beat withdrawn            ``tm_axis_rx``      ``axis.test_rx_withdrawn_grant_returned``
``c_rx_drop_stray``                  stray grant dropped, no first beat offered                   ``tm_axis_rx``      ``axis.test_rx_withdrawn_grant_returned``
``c_rx_drop_disabled``               claim of a first beat dropped, the port disabled             ``tm_axis_rx``      ``axis.test_rx_withdrawn_grant_returned``
``c_rx_drop_sweep``                  claim of a first beat dropped at a mode sweep                ``tm_axis_rx``      ``axis.test_rx_withdrawn_grant_returned``
``c_rx_drop_grant_arriving``         claim dropped in the cycle its grant arrives                 ``tm_axis_rx``      ``axis.test_rx_withdrawn_grant_returned``
``c_aging``                          scrub removes an aged source                                 ``tm_dup_table``    ``dup_table.aging_with_live_traffic``
``c_reset_traffic_ring_a``           reset with a frame open on ring A                            ``tm_hsr_engine``   ``top_errors.test_reset_mid_traffic``
``c_reset_traffic_ring_b``           reset with a frame open on ring B                            ``tm_hsr_engine``   ``top_errors.test_reset_mid_traffic``
``c_reset_traffic_interlink``        reset with a frame open on the interlink                     ``tm_hsr_engine``   ``top_errors.test_reset_mid_traffic``
``c_reset_traffic_host``             reset with a frame open on the host port                     ``tm_hsr_engine``   ``top_errors.test_reset_mid_traffic``
``c_irq_init_raised``                ``IRQ_STATUS`` bit 0 set                                     ``tm_host_regs``    ``host_regs.test_interrupts``
``c_irq_init_cleared``               ``IRQ_STATUS`` bit 0 cleared                                 ``tm_host_regs``    ``host_regs.test_interrupts``
``c_irq_ts_ready_raised``            ``IRQ_STATUS`` bit 1 set                                     ``tm_host_regs``    ``host_regs.test_timestamp_bits_cleared``
``c_irq_ts_ready_cleared``           ``IRQ_STATUS`` bit 1 cleared                                 ``tm_host_regs``    ``host_regs.test_timestamp_bits_cleared``
``c_irq_ts_overflow_raised``         ``IRQ_STATUS`` bit 2 set                                     ``tm_host_regs``    ``host_regs.test_timestamp_bits_cleared``
``c_irq_ts_overflow_cleared``        ``IRQ_STATUS`` bit 2 cleared                                 ``tm_host_regs``    ``host_regs.test_timestamp_bits_cleared``
``c_irq_evict_raised``               ``IRQ_STATUS`` bit 3 set                                     ``tm_host_regs``    ``host_regs.test_interrupts``
``c_irq_evict_cleared``              ``IRQ_STATUS`` bit 3 cleared                                 ``tm_host_regs``    ``host_regs.test_interrupts``
``c_irq_tail_drop_raised``           ``IRQ_STATUS`` bit 4 set                                     ``tm_host_regs``    ``host_regs.test_interrupts``
``c_irq_tail_drop_cleared``          ``IRQ_STATUS`` bit 4 cleared                                 ``tm_host_regs``    ``host_regs.test_interrupts``
``c_irq_cap_ready_raised``           ``IRQ_STATUS`` bit 5 set                                     ``tm_host_regs``    ``host_regs.test_interrupt_bits_5_to_9``
``c_irq_cap_ready_cleared``          ``IRQ_STATUS`` bit 5 cleared                                 ``tm_host_regs``    ``host_regs.test_interrupt_bits_5_to_9``
``c_irq_cap_overflow_raised``        ``IRQ_STATUS`` bit 6 set                                     ``tm_host_regs``    ``host_regs.test_interrupt_bits_5_to_9``
``c_irq_cap_overflow_cleared``       ``IRQ_STATUS`` bit 6 cleared                                 ``tm_host_regs``    ``host_regs.test_interrupt_bits_5_to_9``
``c_irq_pd_fault_a_raised``          ``IRQ_STATUS`` bit 7 set                                     ``tm_host_regs``    ``host_regs.test_interrupt_bits_5_to_9``
``c_irq_pd_fault_a_cleared``         ``IRQ_STATUS`` bit 7 cleared                                 ``tm_host_regs``    ``host_regs.test_interrupt_bits_5_to_9``
``c_irq_pd_fault_b_raised``          ``IRQ_STATUS`` bit 8 set                                     ``tm_host_regs``    ``host_regs.test_interrupt_bits_5_to_9``
``c_irq_pd_fault_b_cleared``         ``IRQ_STATUS`` bit 8 cleared                                 ``tm_host_regs``    ``host_regs.test_interrupt_bits_5_to_9``
``c_irq_orphan_raised``              ``IRQ_STATUS`` bit 9 set                                     ``tm_host_regs``    ``host_regs.test_interrupt_bits_5_to_9``
``c_irq_orphan_cleared``             ``IRQ_STATUS`` bit 9 cleared                                 ``tm_host_regs``    ``host_regs.test_interrupt_bits_5_to_9``
``c_tc_one_step_sync``               one-step Sync enters the correctionField edit                ``tm_tc_edit``      ``tc_edit.test_one_step_sync``
``c_tc_two_step_fill``               two-step Sync fills its residence entry                      ``tm_tc_edit``      ``tc_edit.test_two_step_fill_and_follow``
``c_tc_follow_up_add``               Follow_Up reads its residence to add it                      ``tm_tc_edit``      ``tc_edit.test_two_step_fill_and_follow``
``c_tc_local_pdelay_resp``           local one-step Pdelay_Resp enters the edit                   ``tm_tc_edit``      ``tc_edit.test_local_pdelay_resp``
``c_tc_table_hit``                   Follow_Up lookup finds a good entry                          ``tm_tc_table``     ``switch.test_tc_sync_then_follow_at_minimum_gap``
``c_tc_table_hit_at_mark``           lookup hit on the mark of a Sync ending in the same cycle    ``tm_tc_table``     ``switch.test_tc_sync_then_follow_at_minimum_gap``
``c_tc_table_take``                  taken entry read and freed by its Follow_Up                  ``tm_tc_table``     ``switch.test_tc_taken_entry_kept_until_read``
``c_tc_table_replace``               two-step Sync replaces the oldest entry of a full table      ``tm_tc_table``     ``switch.test_tc_full_table_replacement``
``c_tc_table_aging``                 entry freed by aging                                         ``tm_tc_table``     ``switch.test_tc_aging``
``c_tc_orphan_drop``                 Follow_Up without a good entry dropped and counted           ``tm_egress_tc``    ``switch.test_tc_follow_without_sync``
``c_pd_resp_one_step``               responder sends a one-step Pdelay_Resp                       ``tm_pdelay``       ``pdelay.test_responder_one_step``
``c_pd_resp_two_step``               responder sends the follow-up of a two-step answer           ``tm_pdelay``       ``pdelay.test_responder_two_step``
``c_pd_init_one_step``               initiator completes an exchange with a one-step answer       ``tm_pdelay``       ``pdelay.test_initiator_one_step``
``c_pd_init_two_step``               initiator completes an exchange with a two-step answer       ``tm_pdelay``       ``pdelay.test_initiator_two_step_depths``
``c_pd_delay_filter_load``           first delay sample loads the delay filter                    ``tm_pdelay``       ``pdelay.test_initiator_two_step_depths``
``c_pd_ratio_filter_load``           first ratio sample loads the ratio filter                    ``tm_pdelay``       ``pdelay.test_initiator_two_step_depths``
``c_pd_filter_restart``              restart with a valid filter                                  ``tm_pdelay``       ``pdelay.test_initiator_restarts``
``c_pd_lost``                        exchange counted in ``PD_LOST``                              ``tm_pdelay``       ``pdelay.test_initiator_lost_double_foreign``
``c_pd_double``                      exchange counted in ``PD_DOUBLE``                            ``tm_pdelay``       ``pdelay.test_initiator_lost_double_foreign``
``c_pd_bound``                       sample counted in ``PD_BOUND``                               ``tm_pdelay``       ``pdelay.test_initiator_bounds``
``c_pd_busy``                        request or response counted in ``PD_BUSY``                   ``tm_pdelay``       ``pdelay.test_responder_busy_and_ignored``
``c_pd_restart``                     restart counted in ``PD_RESTART``                            ``tm_pdelay``       ``pdelay.test_initiator_restarts``
``c_pps_second_gated``               second reached with the PPS gate closed                      ``tm_phc``          ``phc.pps_widths_and_gate``
``c_pps_completes_gated``            pulse completes its width after the gate closed              ``tm_phc``          ``phc.pps_widths_and_gate``
``c_capture_overflow``               capture edge lost to a full FIFO                             ``tm_phc``          ``phc.capture_full_and_overflow``
``c_capture_both_events``            ``event_in[0]`` and ``event_in[1]`` captured in one cycle    ``tm_phc``          ``phc.capture_same_cycle_and_reset``
``c_stale_drop``                     LOOKUP of a number behind the window                         ``tm_dup_table``    ``top_modes.test_stale_and_skew_time``
``c_il_new``                         interlink LOOKUP answered new                                ``tm_dup_table``    ``top_modes.test_quadbox_interlink_verdicts``
``c_il_dup``                         interlink LOOKUP answered duplicate                          ``tm_dup_table``    ``top_modes.test_quadbox_interlink_verdicts``
``c_il_stale``                       interlink LOOKUP answered stale                              ``tm_dup_table``    ``top_modes.test_quadbox_interlink_verdicts``
``c_il_defer``                       interlink LOOKUP held behind a ring copy                     ``tm_dup_table``    ``top_modes.test_prp_redbox``
``c_il_settle_drop``                 held interlink frame dropped, its ring copy ended good       ``tm_dup_table``    ``top_modes.test_prp_redbox``
``c_il_settle_send``                 held interlink frame sent, its ring copy failed              ``tm_dup_table``    ``dup_table.interlink_deferred_then_sent``
``c_restart_ring``                   window restarted by a ring frame after the skew time         ``tm_dup_table``    ``top_modes.test_stale_and_skew_time``
``c_restart_il``                     window restarted by an interlink frame after the skew time   ``tm_dup_table``    ``dup_table.sparse_source_every_40000``
``c_sweep_mid_traffic``              sweep starts while a ring LOOKUP waits                       ``tm_dup_table``    ``dup_table.sweep_start_with_request_waiting``
``c_il_two_deferrals``               two or more interlink frames deferred at once                ``tm_dup_table``    ``dup_table.deferrals_settled_in_every_order``
``c_il_settle_out_of_order``         interlink frame settled while an older deferral is open      ``tm_dup_table``    ``dup_table.deferrals_settled_in_every_order``
``c_final_lookup``                   final LOOKUP of a ring port judged in stage 3                ``tm_dup_table``    ``dup_table.final_lookups_both_rings``
``c_final_new_write``                final LOOKUP of a ring port judged NEW and recorded          ``tm_dup_table``    ``dup_table.final_lookups_both_rings``
``c_mode_danh_ring``                 ring frame decided in DANH                                   ``tm_fwd``          ``top_smoke.test_ring_to_ring_and_interlink``
``c_mode_danh_interlink``            interlink frame decided in DANH                              ``tm_fwd``          ``top_smoke.test_interlink_to_rings``
``c_mode_danp_lan``                  LAN frame decided in DANP                                    ``tm_fwd``          ``top_danp.test_trailer_forms``
``c_mode_danp_interlink``            interlink frame decided in DANP                              ``tm_fwd``          ``top_danp.test_trailer_forms``
``c_mode_redbox_san_ring``           ring frame decided in HSR-SAN RedBox mode                    ``tm_fwd``          ``top_modes.test_san_redbox_ring``
``c_mode_redbox_san_interlink``      interlink frame decided in HSR-SAN RedBox mode               ``tm_fwd``          ``top_modes.test_san_redbox_ring``
``c_mode_redbox_prp_ring``           ring frame decided in HSR-PRP RedBox mode                    ``tm_fwd``          ``top_modes.test_prp_redbox``
``c_mode_redbox_prp_interlink``      interlink frame decided in HSR-PRP RedBox mode               ``tm_fwd``          ``top_modes.test_prp_redbox``
``c_mode_quadbox_ring``              ring frame decided in QuadBox mode                           ``tm_fwd``          ``top_modes.test_quadbox_interlink_verdicts``
``c_mode_quadbox_interlink``         interlink frame decided in QuadBox mode                      ``tm_fwd``          ``top_modes.test_quadbox_interlink_verdicts``
``c_trailer_valid``                  valid trailer with the port's own LAN identifier             ``tm_fwd``          ``top_danp.test_trailer_forms``
``c_trailer_wrong_lan``              valid trailer counted in ``WRONG_LAN``                       ``tm_fwd``          ``top_danp.test_swapped_lan_identifiers``
``c_trailer_wrong_suffix``           trailer expected, suffix not 0x88FB                          ``tm_fwd``          ``top_danp.test_trailer_forms``
``c_trailer_wrong_size``             trailer expected, suffix right, size wrong                   ``tm_fwd``          ``top_danp.test_trailer_size_off_by_one``
``c_il_defer_two``                   two or more interlink deferrals open at once                 ``tm_fwd_il``       ``fwd.test_interlink_deferrals_on_ring_copies``
``c_il_defer_four``                  four interlink deferrals open at once                        ``tm_fwd_il``       ``fwd.test_interlink_deferrals_every_order``
``c_il_settle_out_of_order``         interlink settlement that passes an older open deferral      ``tm_fwd_il``       ``fwd.test_interlink_deferrals_every_order``
``c_danp_lookup_at_end``             DANP LOOKUP issued in the cycle of its end report            ``tm_fwd_ring``     ``fwd.test_danp_line_rate_slow_table``
``c_sup_grant_a``                    node table serves a supervision update of A                  ``tm_supervision``  ``top_supervision.test_line_rate_updates``
``c_sup_grant_b``                    node table serves a supervision update of B                  ``tm_supervision``  ``top_supervision.test_line_rate_updates``
``c_sup_grant_learn``                node table serves a learn                                    ``tm_supervision``  ``top_supervision.test_line_rate_updates``
``c_sup_grant_host``                 node table serves a host read                                ``tm_supervision``  ``top_supervision.test_line_rate_updates``
``c_sup_grant_walk``                 node table serves the proxy walker                           ``tm_supervision``  ``top_supervision.test_proxy_frames_both_redbox_modes``
``c_sup_grant_sweep``                node table serves a sweep visit                              ``tm_supervision``  ``top_supervision.test_aging_and_return``
``c_sup_collision``                  updates of A and B waiting while a learn is offered          ``tm_supervision``  ``top_supervision.test_line_rate_updates``
``c_sup_learn_drop``                 learn of another MAC dropped while one waits                 ``tm_supervision``  ``supervision.test_learn_merge``
``c_sup_learn_wait``                 learn offer waiting for its grant                            ``tm_supervision``  ``supervision.test_learn_worst_case``
``c_sup_learn_merge``                learn offer merged with the waiting one of its MAC           ``tm_supervision``  ``supervision.test_learn_merge``
``c_sup_learn_clear_disable``        waiting learn cleared by a disabled interlink                ``tm_supervision``  ``supervision.test_learn_cleared``
``c_sup_learn_clear_sweep``          waiting learn cleared by a mode change                       ``tm_supervision``  ``supervision.test_learn_cleared``
``c_sup_table_full``                 new node of a full set counted in ``NODE_FULL``              ``tm_supervision``  ``top_supervision.test_table_full``
``c_sup_ring_break``                 ``RING_BREAK`` counted                                       ``tm_supervision``  ``top_supervision.test_ring_break_flags_affected_nodes``
``c_sup_entry_break``                one-path flag of an entry rises at a sweep visit             ``tm_supervision``  ``top_supervision.test_ring_break_flags_affected_nodes``
``c_sup_own_break``                  own one-path flag rises                                      ``tm_supervision``  ``top_supervision.test_ring_break_own_frames_only``
``c_sup_forget``                     sweep visit frees an entry                                   ``tm_supervision``  ``top_supervision.test_aging_and_return``
``c_sup_sweep_restart``              sweep starts again while the table is cleared                ``tm_supervision``  ``supervision.test_reset_mid_sweep``
``c_sup_proxy_frame``                proxy supervision frame sent                                 ``tm_supervision``  ``top_supervision.test_proxy_frames_both_redbox_modes``
``c_servo_vote_one``                 round voted with one source                                  ``tm_servo``        ``top_servo.test_pps_only``
``c_servo_vote_two_agree``           round voted with two sources that agree                      ``tm_servo``        ``top_servo.test_lock_cold_start_pps_and_one_ring``
``c_servo_vote_two_split``           round of two sources without majority                        ``tm_servo``        ``servo.vote_outcomes``
``c_servo_vote_three_median``        round of three sources, median used                          ``tm_servo``        ``top_servo.test_lock_cold_start_three_sources``
``c_servo_vote_three_reject``        round of three sources, one rejected                         ``tm_servo``        ``top_servo.test_grandmaster_loss``
``c_servo_vote_three_split``         round of three sources without majority                      ``tm_servo``        ``servo.vote_outcomes``
``c_servo_whole_keep_a``             A and B apart in whole seconds, A kept by the local clock    ``tm_servo``        ``servo.whole_second_locked``
``c_servo_whole_keep_b``             A and B apart in whole seconds, B kept by the local clock    ``tm_servo``        ``servo.whole_second_locked``
``c_servo_whole_holdover``           whole seconds settled by the local clock in HOLDOVER         ``tm_servo``        ``servo.whole_second_holdover``
``c_servo_whole_pps_agree``          kept ring source and the PPS agree                           ``tm_servo``        ``servo.whole_second_locked``
``c_servo_whole_pps_split``          kept ring source and the PPS without majority                ``tm_servo``        ``servo.whole_second_locked``
``c_servo_whole_alone``              kept ring source alone, not voted                            ``tm_servo``        ``servo.whole_second_locked``
``c_servo_whole_split_state``        seconds apart outside LOCKED and HOLDOVER, no majority       ``tm_servo``        ``servo.whole_second_no_majority``
``c_servo_whole_split_no_zero``      whole seconds apart with neither W 0, no majority            ``tm_servo``        ``servo.whole_second_no_majority``
``c_servo_whole_agree``              W of A and B differ, A and B agree                           ``tm_servo``        ``servo.whole_second_no_majority``
``c_servo_lone_pps``                 lone ring source rejected, the PPS alone used                ``tm_servo``        ``servo.lone_ring_locked``
``c_servo_lone_alone``               lone ring source rejected, no source left                    ``tm_servo``        ``servo.lone_ring_holdover``
``c_servo_free_run_to_locking``      FREE_RUN to LOCKING                                          ``tm_servo``        ``top_servo.test_lock_cold_start_three_sources``
``c_servo_locking_to_locked``        LOCKING to LOCKED                                            ``tm_servo``        ``top_servo.test_lock_cold_start_three_sources``
``c_servo_locked_to_locking``        LOCKED to LOCKING                                            ``tm_servo``        ``servo.state_transitions``
``c_servo_locking_step``             step in LOCKING, state kept                                  ``tm_servo``        ``servo.state_transitions``
``c_servo_locked_to_holdover``       LOCKED to HOLDOVER after missed rounds                       ``tm_servo``        ``top_servo.test_grandmaster_loss``
``c_servo_locking_to_free_run``      LOCKING to FREE_RUN after missed rounds                      ``tm_servo``        ``top_servo.test_locking_falls_back_to_free_run``
``c_servo_holdover_to_locked``       HOLDOVER to LOCKED                                           ``tm_servo``        ``servo.state_transitions``
``c_servo_holdover_to_locking``      HOLDOVER to LOCKING                                          ``tm_servo``        ``servo.state_transitions``
``c_servo_holdover_to_unsync``       HOLDOVER to UNSYNCHRONIZED                                   ``tm_servo``        ``top_servo.test_holdover_limit_stops_pps``
``c_servo_unsync_to_locking``        UNSYNCHRONIZED to LOCKING                                    ``tm_servo``        ``top_servo.test_grandmaster_loss``
``c_servo_disable_locking``          servo disabled in LOCKING                                    ``tm_servo``        ``servo.disable_while_locking``
``c_servo_disable_locked``           servo disabled in LOCKED                                     ``tm_servo``        ``servo.state_transitions``
``c_servo_disable_holdover``         servo disabled in HOLDOVER                                   ``tm_servo``        ``servo.state_transitions``
``c_servo_disable_unsync``           servo disabled in UNSYNCHRONIZED                             ``tm_servo``        ``servo.state_transitions``
``c_servo_disable_in_vote``          servo disabled while the vote holds a round                  ``tm_servo``        ``servo.disable_before_take``
``c_servo_enable_stale``             servo enabled again while the vote holds that round          ``tm_servo``        ``servo.disable_before_take``
===================================  ===========================================================  ==================  ========================================================

Some top-level tests check a rule against the model without a cover point
of their own. They are listed below with their stimulus and check.

===================================================  ==============================================================
Test                                                 Stimulus and check
===================================================  ==============================================================
``top_danp.test_line_rate_through_aging_walk``       DANP with 64-byte trailer frames on both LANs from 4 sources
                                                     of 120 frames with skews of 0 to 64 frames, 700 interlink
                                                     frames offered at full rate and host register reads without
                                                     pause, across the first SCRUB walk with ``AGING`` = 1. Each
                                                     number is delivered once, and trailers and counters are as the
                                                     model gives
``top_danp.test_line_rate_through_aging_walk_long``  the same with 3 sources of 320 frames at skew 64, every 29th
                                                     early copy corrupted, and 1,100 interlink frames
``top_danp.test_skew_counted_at_frame_ends``         DANP, each trial from a source of its own. Number s is a
                                                     1,522-byte frame with a bad FCS on LAN A, followed by s + 1 to
                                                     s + 64 as 64-byte frames at the minimum gap, an idle time and
                                                     four more. LAN B carries the same frames delayed so that its
                                                     copy of s ends from 65 cycles before to 22 cycles after A's
                                                     copy of s + 64, and once so that it starts with it. The model
                                                     orders the two LOOKUPs by their arrival at the table, 4 or 5
                                                     cycles after each Terminate. B's copy of s is delivered once
                                                     while its LOOKUP arrives no later than that of s + 64, and is
                                                     stale from 5 cycles after it. Between the two either outcome
                                                     is taken, and the counters must follow it. Every other number
                                                     is delivered once
``top_forwarding.test_flipped_sequence_bit``         DANH, a source of its own in each case sends 937 to 1000 on
                                                     both rings, then 1001 as a 128-byte frame whose ring A copy
                                                     has bit 14 (or bit 6) of its sequence number flipped and a bad
                                                     FCS, then 8 to 72 more minimum frames at line rate. Ring B's
                                                     intact copy of 1001 comes 64, 8 or 1 frames or 5 cycles
                                                     before, in the same cycle, or 5 cycles, 1, 8 or 64 frames
                                                     after. Every number reaches the interlink once, no good frame
                                                     is stale, and the corrupted copy leaves only stomped or with
                                                     the bad-frame bit and counts as an FCS error
``top_dup_meet.test_copies_meet_at_each_skew``       DANH, one run for each skew of -3 to 3 cycles, in which ring
                                                     B's copy of every frame starts that many cycles after ring A's
                                                     (asserted). The 64-byte frames repeat every 29 cycles, so that
                                                     the LOOKUPs meet in both phases of the issue cycle. Six
                                                     sources send 20 numbers each, from 0xFFF0 through the wrap,
                                                     from 0x7FF0 across 0x8000 and from random numbers, with one
                                                     copy or both corrupted in a fixed pattern. Two more sources
                                                     send equal numbers, one of them on each ring in a slot. Each
                                                     number reaches ``m_il`` once when a copy is intact and never
                                                     otherwise, each intact copy leaves the other ring once, and
                                                     frames and counters are as the model gives. Where ring B's
                                                     copy starts first either copy may be judged first (interface
                                                     specification, section 6.1). The other copy's form, ring A's
                                                     corrupted copy delivered with the bad-frame bit and one count
                                                     moved between ``UNIQUE`` and ``DUPLICATE`` of A and B are then
                                                     also taken, but the sums over both rings must hold
``top_dup_meet.test_same_source_numbers_meet``       DANH, one source with ring B one frame behind ring A from
                                                     0xFFF0 to 0x000F, so that A's LOOKUP of n + 1 meets B's of n
                                                     at skews of -3 to 3 cycles, with some copies corrupted. A
                                                     second source whose window stands at t sends t + 0x8000 on A
                                                     beside t + 0x7FFF on B, then t + 0x7FFF on A beside t + 0x8000
                                                     on B, then t on both rings, at each skew. t + 0x8000 is stale
                                                     on A and new on B, t + 0x7FFF is new on B and a duplicate on
                                                     A, and t is stale on both. Checks as above, and no stale copy
                                                     is forwarded
``top_dup_meet.test_many_sources_burst``             DANH, 32 sources send 6 numbers each from 0xFFFD in random
                                                     order at random skews of -3 to 3 cycles. A third of the ring B
                                                     copies are swapped with the next slot's, so that sources with
                                                     equal numbers meet, and 4 % of copies are corrupted. 24
                                                     interlink and 8 redundant host frames are numbered and
                                                     recorded with MARK meanwhile. Checks as above, every
                                                     injected frame leaves each ring once and never reaches
                                                     ``m_il``, and each of its copies sent back in at the other
                                                     ring port is dropped
``top_dup_meet.test_interlink_beside_pairs``         HSR-PRP RedBox (NetId 3, LAN B) with trailer frames, or
                                                     QuadBox with tagged frames, on the interlink every 170 cycles
                                                     from two sources of their own, two of them sent twice and one
                                                     behind its window, beside 16 ring sources in slots of 39
                                                     cycles at random skews of -3 to 3 cycles. In the middle ring
                                                     A's 1,520-byte copy of a number fails while an interlink frame
                                                     of that number waits for it (the model must hold it), so that
                                                     frame is sent and recorded, and ring B's later copy is neither
                                                     delivered nor forwarded. A redundant host frame 18 cycles
                                                     before to 18 cycles after each interlink frame adds a MARK.
                                                     Checks as above, with the injected frames sent back in
``top_dup_meet.test_danp_lans_meet_64_apart``        DANP with trailer frames. LAN B runs 64 frames of one source
                                                     behind LAN A from 0xFF90 through the wrap, so that B's LOOKUP
                                                     of s arrives with A's of s + 64 or up to 3 cycles before it.
                                                     The older number is judged first, so B's copy is a duplicate
                                                     and never stale. A second source sends both copies of a number
                                                     in one cycle, where A's copy is taken. Each number reaches
                                                     ``m_il`` once, no LAN frame is forwarded, and counters are as
                                                     the model gives
``top_dup_meet.test_failed_pair_number_new``         DANH. Both 1,520-byte copies of a number fail, by their FCS
                                                     or as length errors, with ring B's Start -40 to 360 cycles
                                                     from ring A's, so that the later copy is held for the earlier
                                                     one's fate. The next number follows, and then the failed
                                                     number again on both rings, which is new in the window and
                                                     reaches ``m_il`` once from ring A. Neither of these copies is
                                                     forwarded, because the failed copy of each ring port, the held
                                                     one included, is in the suppression list (``SUPPRESSED`` of
                                                     each ring reads 10). Checks as above
``top_dup_meet.test_interlink_on_failed_pairs``      HSR-PRP RedBox with trailer frames, or QuadBox with tagged
                                                     frames. 14 pairs of 1,520-byte ring copies at skews of -200 to
                                                     200 cycles, the later copy held, and an interlink frame of the
                                                     same number looked up while both copies are in flight, or once
                                                     the earlier one has failed and the held one is still arriving
                                                     (its LOOKUP time asserted against the windows of the interface
                                                     specification, section 6.1). The interlink frame is sent to
                                                     both rings when every copy fails, by FCS or length error, and
                                                     its copies sent back in are dropped. It is dropped when a copy
                                                     is good, never reaches a ring, and counts in ``DUPLICATE`` of
                                                     the interlink, while the good copy is delivered. Checks as
                                                     above
``top_modes.test_quadbox_flipped_sequence_bit``      the same in QuadBox mode, where the delivered frames keep
                                                     their tags
``top_supervision.test_learning_at_full_load``       HSR-SAN RedBox with 64-byte supervision frames back to back on
                                                     both ring ports from 64 ring nodes and 60-byte interlink
                                                     frames at full rate, from 192 new SANs chosen where the
                                                     model's table has room and then 96 of them twice each, with
                                                     host reads of the table window. The whole table reads as the
                                                     model gives and ``LEARN_DROP`` stays 0
``top_supervision.test_offer_across_mode_change``    HSR-SAN and HSR-PRP RedBox in turn, with 64-byte supervision
                                                     frames from 24 ring nodes on both ports. A 60-byte interlink
                                                     frame of a new SAN starts 4 to 34 cycles before the write that
                                                     disables every port, so that it ends before the write, after
                                                     it, or only after the sweep, and the mode write follows at
                                                     once. After the sweep ``NODE_COUNT`` reads 0 through a whole
                                                     proxy walk, the SAN's set reads free and no proxy frame is
                                                     sent, as the model gives
``top_supervision.test_offer_at_interlink_disable``  HSR-SAN RedBox with the same load and a write that disables
                                                     the interlink alone, the SAN frame ending from 36 cycles
                                                     before to 10 cycles after it. A SAN whose frame ended 32
                                                     cycles or more before the write is learned, a nearer one may
                                                     be cleared, and the table, ``NODE_COUNT`` and ``LEARN_DROP``
                                                     follow the model for the outcome read
``top_registers.test_prp_redbox_at_reset_netid``     HSR-PRP RedBox with ``PRP_CFG`` at its reset value. The reset
                                                     value is read as the model gives, 12 frames of a DANH node
                                                     reach the interlink with a LAN A trailer, and trailer frames
                                                     from the interlink enter the ring with NetId 1 in the path
                                                     field
``top_registers.test_reserve_over_full_pool``        DANH with ``m_il_tready`` low. Ring A sends 150 HSR frames
                                                     of 1,000 bytes to ``OWN_MAC``, which fill the shared pool,
                                                     and ``QUEUE`` of ring B class 0 is then written 0x07FF003C.
                                                     Ten more frames to ``OWN_MAC`` are all tail-dropped, ten
                                                     forwarded to ring B in class 0 are all sent within its
                                                     reservation, every frame is delivered or counted in
                                                     ``TAIL_DROP`` as the model gives once the interlink runs, and
                                                     ``BUF_FREE`` reads its empty value. The
                                                     ``top_ncell256`` test of the same name sends 30 frames
``top_registers.test_queue_writes_amber``            Both rings fill the pool behind a stopped interlink, then
                                                     every port sends random frames while 24 ``QUEUE`` writes set
                                                     random reservations and limits. Every stream frame is sent,
                                                     every ring copy is sent or counted in ``TAIL_DROP`` and the
                                                     buffer empties. The seeds ``basalt``, ``cobalt`` and
                                                     ``dolomite`` run the same test
``top_registers.test_max_len_raised_at_grant``       DANH with every reservation 0 and ``m_il_tready`` low. Ring
                                                     A fills the pool but for the precharge of an interlink frame
                                                     at a ``MAX_LEN`` of 128, and ``MAX_LEN`` is raised to 1,528
                                                     at each cycle from the offer of a 1,524-byte interlink frame's
                                                     first beat. Each frame is counted as oversize or sent whole to
                                                     both rings, none stalls inside itself, every ring frame
                                                     reaches the interlink once it runs and ``BUF_FREE`` reads its
                                                     empty value
``top_registers.test_max_len_raised_at_host_grant``  The same writes around a redundant host frame of 1,524 bytes
                                                     in class 7, counted in ``OVERSIZE`` of the host port or sent
                                                     whole to both rings
``top_load.test_ring_rate_to_interlink``             DANH, QuadBox and HSR-PRP RedBox (``PRP_CFG`` NetId 3, LAN B),
                                                     each with 600 numbers of 64, 65 and 127 bytes and 60 numbers
                                                     of 1,522 bytes from one source on ring A and, 5 cycles later,
                                                     on ring B, both at ring line rate (a Start every 21, 22, 37
                                                     and 386 cycles), with ``m_il_tready`` high and ``BUF_FREE``
                                                     read every 500 cycles. Each number is delivered once as the
                                                     model gives. Over the second half of the run the first beats
                                                     on ``m_il`` must span the ring period times their count within
                                                     4 cycles, the latency of the last number must be within 4
                                                     cycles of the first, and the peak buffer use of the last
                                                     quarter must not exceed that of the second quarter by more
                                                     than two frames. The figures go to ``rate_<mode>_<size>.txt``
                                                     in the suite's build folder
``top_mode_load.test_line_rate_with_skew``           HSR-SAN RedBox with 64-byte frames from 4 sources of 70 at
                                                     skews of 0 to 64 frames, 1,522-byte frames to a SAN from one
                                                     source of 68 at skew 64, and sizes of 64 to 1,522 bytes from
                                                     2 sources at skews 64 and 37, each size repeating with the
                                                     skew so that both ring inputs stay back to back at line rate
                                                     (asserted); HSR-PRP RedBox (NetId 3, LAN B) and QuadBox with
                                                     the 64-byte load. The interlink is offered SAN, LAN B trailer
                                                     or tagged frames at full rate throughout, and every injected
                                                     copy is then sent back in at the other ring port. Each number
                                                     reaches ``m_il`` once, every ring frame is forwarded once to
                                                     the other port, every interlink frame leaves A and B once, no
                                                     returning copy leaves the node, the model tail-drops nothing,
                                                     and frames and counters are as the model gives. The figures
                                                     go to ``load_<case>.txt`` in the suite's build folder
``top_mode_load.test_danp_delivery_delay``           DANP, idle egress: trailer frames of 64 to 1,522 bytes from
                                                     either LAN at each of 8 start phases, the other LAN's copy 40
                                                     cycles behind. Each number reaches ``m_il`` once without its
                                                     trailer, and its first beat comes after the LOOKUP arrival of
                                                     the earlier copy by section 3.5 of the interface
                                                     specification. The cycles from the frame's last beat on XGMII
                                                     to that first beat are reported in ``danp_delay.txt``, as this
                                                     store-and-forward path has no latency target
===================================================  ==============================================================

The ``top_reg_reads`` suite reads registers while their values change, with
several reads open at once and ``rready`` stalls, each read against the model.
Its tests are listed below.

============================================  =============================================================
Test                                          Stimulus and check
============================================  =============================================================
``test_capture_reads_while_edges_arrive``     142 to 162 edges on each capture input at random phases,
                                              some in one cycle on several inputs, while the ``EVT_*``
                                              fields of all three inputs are read back to back in random
                                              order with repeats, address gaps and ``rready`` stalls,
                                              ``EVT_FRAC`` last for each head. Each input is flooded twice
                                              with six edges while unread. Every read must match a FIFO
                                              state of the PHC model's capture times, an entry counting
                                              from its sampling edge and seen 8 cycles after it, and every
                                              kept edge is popped once. ``EVT_OVF`` and ``IRQ_STATUS`` bits
                                              5 and 6 follow the edges
``test_timestamp_reads_while_frames_leave``   220 host frames, raw to A, B or all ports and redundant, with
                                              and without a request, while ``TS_*`` is read back to back
                                              and ``TS_FRAC`` pops. Each read must match a FIFO state of
                                              the entries formed from the egress SFD cycles at the pins and
                                              the PHC model, an entry seen 16 cycles after its SFD, in SFD
                                              order, and every entry is popped once
``test_counter_reads_under_traffic``          ring pairs with corrupted copies, interlink frames with bad
                                              and runt ones and host frames, while port and drop counters,
                                              ``BUF_FREE``, ``STATUS`` and ``IRQ_STATUS`` are read back to
                                              back. A counter never falls and ends at the model's total.
                                              ``TX`` and ``RX`` lie between the frames ended 64 cycles
                                              before the read and those started by its data. The low-water
                                              mark of ``BUF_FREE`` never exceeds the count of the read
                                              before, and ``IRQ_STATUS`` bits are never lost
``test_back_to_back_reads_over_the_map``      every defined register, 61 holes and 40 random undefined
                                              addresses, six times in random order with random low address
                                              bits, address gaps and ``rready`` stalls of up to 20 cycles.
                                              Each read equals the register model, with counters at the
                                              node model's totals, timestamp and capture entries queued and
                                              popped by the reads, and the configuration written with
                                              random values. ``PHC_LATCH`` holds the time of one cycle of
                                              its write
============================================  =============================================================

The top-level tests below place a register write or a Start lane against the
cycle in which the node takes the value, each against the model.

==========================================================  ===========================================================
Test                                                        Stimulus and check
==========================================================  ===========================================================
``top_tc.test_one_step_sync_start_lanes``                   one-step Syncs from ring A and from ring B with their Start
                                                            in lanes 1 to 3, with and without a VLAN tag, to an idle
                                                            egress. The model takes each SFD's cycle and lane from the
                                                            pins, and every residence added must be within 3.2 ns of
                                                            the model's
``top_tc.test_asymmetry_write_at_the_correction_field``     ``ASYM_A`` written while one-step Syncs from A leave B
                                                            with their correctionField starting 6, 7 and 8 cycles
                                                            after the write's response. The first takes the old
                                                            value, the others the new
``top_tc.test_receive_latency_write_at_the_start``          ``PHY_RX_LAT_A`` written while one-step Syncs from A
                                                            have their Start 2 and 1 cycles before the write's
                                                            response, at it and after it. The first takes the old
                                                            value in its correction and host stamp, the others the
                                                            new
``top_tc.test_transmit_latency_write_at_the_start``         ``PHY_TX_LAT_B`` written while one-step Syncs from A
                                                            start on B 2 and 1 cycles before the write's response,
                                                            at it and after it. The first takes the old value in its
                                                            correction, the others the new
``top_phc.test_addend_write_against_timestamps``            ring Syncs on A and B with their SFD from the third to
                                                            the sixth cycle after the response of a
                                                            ``PHC_ADDEND_FRAC`` write. The host stamps follow the old addend up to the
                                                            fourth cycle and the new one after it
``top_registers.test_transmit_latency_write_at_the_start``  ``PHY_TX_LAT_A`` written while host frames with a
                                                            timestamp request start on ring A 2 and 1 cycles before
                                                            the write's response, at it and after it. The first
                                                            takes the old latency in its timestamp entry, the others
                                                            the new
==========================================================  ===========================================================

The ``top_node_table`` suite takes the node table and the ring-break interrupt
to their limits against the supervision model. Its tests are listed below.

==========================================================  ==============================================================
Test                                                        Stimulus and check
==========================================================  ==============================================================
``top_node_table.test_break_interrupt_once_until_healed``   DANH with four ring nodes, own frames looped and data frames
                                                            on both ports and the interlink. A cut toward B raises the
                                                            flags with bit 10 masked (``irq`` low), enabling the bit
                                                            raises ``irq``, one write of 1 clears it and it stays clear
                                                            while the break lasts. The cut moved toward A, and later the
                                                            ring healed and cut again, each raise it once more. Table,
                                                            ``SUP_STATUS``, counters and ``IRQ_STATUS`` follow the model,
                                                            and ``irq`` rises exactly three times
``top_node_table.test_margin_and_forget_edges``             HSR-SAN RedBox with ``SUP_UNIT`` 1,024 and two sweep rounds a
                                                            unit. One path of each node ends 0 to 4 units before the
                                                            other, both orders. Entries are read in the last unit of
                                                            ``SUP_FORGET`` and the next, for ring nodes and a proxy, and a
                                                            fifth node of a full set is refused twice a unit until aging
                                                            frees a way, which it then takes
``top_node_table.test_full_table_and_mode_change``          HSR-SAN RedBox, 128 ring nodes and 128 proxies fill the table
                                                            exactly and read back whole. New nodes and learns are refused
                                                            and counted (a learn also with ``SUP_CTRL`` bit 1 clear), bit
                                                            14 is raised, cleared and raised again, and known entries of
                                                            full sets are still refreshed or turned ring node. A mode
                                                            change while full, with frames sent while the ports are held,
                                                            frees every entry, keeps the counters and lets the refused
                                                            node in. A supervision frame from the interlink is learned as
                                                            its source
``top_node_table.test_learn_overflow_at_full_rate``         HSR-SAN RedBox, 64 ring nodes sending minimum frames on both
                                                            ports, a sweep visit every 16 cycles and host reads. 330 new
                                                            48-bit sources, with repeats and ring-node, multicast and own
                                                            sources among them, come in 60-byte interlink frames 21 cycles
                                                            apart, past the table's capacity. The whole table,
                                                            ``NODE_FULL`` and ``LEARN_DROP`` 0 follow the model
``top_node_table.test_short_frames_learn_accounting``       The same load with 160 new SANs in 16-byte interlink frames 10
                                                            cycles apart, no set ever full, then groups of four frames of
                                                            one SAN. An offer 9 or more cycles after the one before is
                                                            stored as the model gives, any other is stored or counted in
                                                            ``LEARN_DROP``, a group never counts, and with no drop the
                                                            whole table follows the model
``top_node_table.test_reads_while_sweep_runs``              DANH with 128 ring nodes, ``SUP_SWEEP`` 0 and minimum frames
                                                            on both ports. 150 reads, a third with ``NODE_INDEX`` written
                                                            twice before bit 31 rose and a third with index bits above 7
                                                            set, then reads asked for 0 to 30 cycles into three mode
                                                            changes. Each latches within 64 cycles the fields that the
                                                            model gives for the last index written
``top_node_table.test_walk_behind_output``                  HSR-SAN RedBox with 256 proxies and ``SUP_INTERVAL`` 2,048, so
                                                            each walk falls behind the ring rate. Both rings carry the
                                                            model's frames, numbered once each, every walk starts at entry
                                                            0 with its own frame and goes on without a gap, and ``SUP_TX``
                                                            and ``SUP_SEQ`` follow
``top_node_table.test_spoiled_copies_leave_a_path_stale``   DANH with ``MAX_LEN`` 128. Each node's copies on B are spoiled
                                                            one way (bad FCS, TLV length 7, type 30 first, destination
                                                            01-15-4E-00-02, runt, oversize). Each is flagged as if B were
                                                            cut, the malformed copies count in ``SUP_MALFORMED``, the bad
                                                            ones only in ring B's port counters, and good copies clear
                                                            every flag
``top_node_table.test_control_bits_during_break``           DANH with the own frames lost on B. The own flag is kept while
                                                            ``SUP_CTRL`` bit 0 is clear, cleared from the records set at
                                                            its rise and counted again. With bit 1 clear the entries age
                                                            together without a flag and are freed while their frames
                                                            arrive, then learned again
``top_node_table.test_own_frames_with_host_port_disabled``  DANH, own frames every 1,024 cycles with ``CTRL`` bit 3 set,
                                                            then clear. Both rings must carry the model's frames either
                                                            way
``top_node_table.test_own_record_margin``                   DANH, the own frames stop coming back on one port 2 or 3 units
                                                            before the other, each order. Only the gap of 3 raises the own
                                                            flag and counts, and a healed ring clears it
``top_node_table.test_break_time_below_margin``             DANH with a node heard on A alone and the own frames lost on
                                                            B. Both flags rise under ``SUP_BREAK`` 6 and are kept when it
                                                            drops to 1, and under 1 and 0, where no age can be at most
                                                            ``SUP_BREAK`` - 2, a healed and again broken ring raises
                                                            nothing
``top_node_table.test_counter_events_together``             DANH, 40 rounds of frames from 8 new nodes of a full set
                                                            ending together on A and B in every mix of good and malformed,
                                                            with own frames every 256 cycles. ``SUP_RX``,
                                                            ``SUP_MALFORMED``, ``NODE_FULL`` and ``SUP_TX`` count every
                                                            event as the model does
==========================================================  ==============================================================

The suite ``top_mode_faults`` runs faults of the release-3 modes against the
model, each with a stimulus that the other suites do not use. Its tests are
listed below.

=====================================================  ==============================================================
Test                                                   Stimulus and check
=====================================================  ==============================================================
``test_danp_trailer_edges``                            DANP, one frame or pair a case: LAN identifiers 0, 5 and F,
                                                       trailer sizes off by the VLAN tag, the 1,528-byte frame with
                                                       its trailer and one byte more, payload bytes that form a
                                                       trailer, a zero pad ending in the suffix, a pad after the
                                                       trailer, a runt with a trailer, numbers across the wrap, and
                                                       the longest interlink frame. Each case is delivered as the
                                                       trailer rules give and the counters follow the model
``test_interlink_lookup_edges``                        HSR-PRP RedBox and QuadBox, ``SKEW_TIME`` 0: interlink numbers
                                                       at ``top`` - 63 and - 64, 32,767 and 32,768 ahead, across the
                                                       wrap, of a failed ring copy, after a bad-frame copy, repeated
                                                       and VLAN tagged. The frames sent are those of the verdict
                                                       table, and injected copies looped back are removed
``test_second_interlink_frame_while_held``             QuadBox: a second interlink frame of a number held on a
                                                       1,522-byte ring A copy, then ring B's copy. Only the first can
                                                       be sent, only if the ring copy fails, and ring B's copy is
                                                       neither delivered nor forwarded
``test_silent_side_returns_with_old_numbers``          DANP and HSR-PRP RedBox: B silent while A sends 150 numbers
                                                       with five corrupted, then B's backlog. Copies behind the
                                                       window are stale, the corrupted numbers inside it are
                                                       delivered from B and the one at ``top`` - 64 is lost
``test_prp_redbox_netid_zero_and_lan_identifiers``     NetId 0 drops every DANH tag, trailers of LAN A, 0x5 and a
                                                       VLAN size off by 4 from the interlink, ``PRP_CFG`` moved to
                                                       NetId 2 and LAN A between frames, the longest interlink
                                                       frames, and PTP of another and of the own network
``test_interlink_held_off_under_ring_traffic``         HSR-SAN RedBox and QuadBox: ``m_il_tready`` low while ring A
                                                       fills a 12-cell interlink queue, then sends in step with
                                                       another source on ring B, two drops in a cycle, and the other
                                                       copies follow on the other ports. Each number whose delivered
                                                       copy was tail-dropped comes from its later copy, every number
                                                       once, every drop counted
``test_mode_writes_ignored_under_traffic``             DANP at line rate on both LANs and the interlink: ``CTRL``
                                                       writes of every other mode, a reserved one and another mode
                                                       with every enable clear are ignored and flagged, and the
                                                       traffic goes on as in DANP
``test_mode_change_with_frames_in_flight``             a 1,522-byte frame leaving ring B and the interlink by
                                                       cut-through when the ports are disabled and the mode set to
                                                       QuadBox: both copies leave whole, nothing starts in the sweep,
                                                       no tail drop is counted, ``BUF_FREE`` is back to its reset
                                                       value and the number is new in QuadBox
``test_danp_tagged_lan_frames``                        HSR-tagged frames on both LANs judged by the tag's number, and
                                                       a number with a trailer on A and a tag on B: each number
                                                       delivered once
``test_held_interlink_frame_ring_copy_fails``          HSR-PRP RedBox and QuadBox: a held interlink frame whose ring
                                                       copy fails with a good FCS (delivered copy tail-dropped,
                                                       length error, oversize) is sent to both rings once
``test_danp_own_frames_looped_back``                   DANP interlink and redundant host frames looped back into both
                                                       LANs are duplicates, and the longest interlink frame returns
                                                       oversize
``test_interlink_and_ring_copy_race``                  QuadBox: a ring copy's LOOKUP swept from 68 cycles before to
                                                       122 after the interlink frame's. Outside the windows of
                                                       section 6.1 of the interface specification the order is fixed,
                                                       and the number always goes exactly one way
``test_redbox_unicasts_known_and_unknown``             HSR-SAN RedBox with the node table on: unicasts to a ring
                                                       node, a learned SAN and an unknown address go the same ways,
                                                       and ``NODE_COUNT`` reads 2
``test_frames_behind_held_interlink_frame``            HSR-PRP RedBox and QuadBox: three interlink frames behind a
                                                       held one leave each ring port after it when its ring copy
                                                       fails, and still go when it succeeds
``test_trailer_edits_under_backpressure``              DANP and HSR-PRP RedBox: every length modulo 4, plain and VLAN
                                                       tagged, with ``m_il_tready`` low half of the cycles and
                                                       ``s_il`` gaps. Trailers are stripped and appended byte for
                                                       byte as the model gives
=====================================================  ==============================================================

The suite ``top_release3_gaps`` combines release-3 behaviours that the
other suites test one at a time. Its tests are listed below, each against the
servo, node or supervision model.

===================================================  =================================================================
Test                                                 Stimulus and check
===================================================  =================================================================
``test_ring_break_locked_without_pps``               HSR-SAN RedBox, LOCKED on rings A and B without the PPS. The
                                                     direction into B breaks (grandmaster, four nodes and the own
                                                     frames) in the tick in which A loses its Follow_Up: one missed
                                                     round, lone A rounds used, LOCKED kept without a rejection, the
                                                     own and node flags, ``RING_BREAK`` and bit 10 as the models give,
                                                     and the repair clears the flags
``test_servo_locked_under_skewed_line_rate``         QuadBox, LOCKED on A, B and the PPS, then both ring inputs back
                                                     to back with 64-byte frames of four sources at skews 0 to 64
                                                     through the wrap, the grandmaster's messages between them. Every
                                                     round takes A and B, no round is missed, each number reaches
                                                     ``m_il`` once
``test_full_table_ring_break``                       HSR-PRP RedBox with 256 ring nodes, four a set, and the direction
                                                     into B cut: all 256 entries and the own record flagged, 257 rises
                                                     in ``RING_BREAK``, every flag cleared by the repair
``test_danp_untagged_grandmaster``                   DANP with the grandmaster's messages untagged, VLAN tagged on LAN
                                                     B, and Follow_Ups lost on A, on B and on both: LOCKED kept, PTP
                                                     frames to the host only
``test_mixed_sizes_skew_and_wrap``                   HSR-PRP RedBox and QuadBox, 64 to 1,522 bytes back to back on
                                                     both ring inputs at skews 64 and 37 through the wrap, some early
                                                     copies corrupted, and 120 interlink frames through the wrap at
                                                     full rate: each number once on ``m_il``, each interlink frame
                                                     once on each ring, no returning copy sent again
``test_mode_change_under_traffic_restart``           QuadBox to HSR-PRP RedBox while both ring inputs run and copies
                                                     wait in the egress queues: the queued copies are discarded and
                                                     counted as the model's tail drops, no frame starts during the
                                                     sweep and ``BUF_FREE`` is back to its reset value, then QuadBox
                                                     again with the same numbers, each reaching ``m_il`` once
``test_queued_interlink_frames_held_through_sweep``  Eight ring frames waiting for ``m_il`` while ``m_il_tready`` is
                                                     low, then a change from QuadBox to HSR-PRP RedBox, from HSR-SAN
                                                     RedBox to QuadBox or from DANH to HSR-SAN RedBox with
                                                     ``m_il_tready`` raised: all but a frame already offered are
                                                     discarded and counted in ``TAIL_DROP`` of the interlink, none
                                                     starts later, and ``BUF_FREE`` is back to its reset value
``test_start_beat_in_the_rest_of_a_cut_frame``       DANH to HSR-SAN RedBox while a frame is open on ``s_il`` and on
                                                     ``s_host``, a start beat after its first 1,200 bytes. Its rest
                                                     comes after the sweep: the start beat begins a new frame that
                                                     leaves both ring ports once, and the cut frame counts once in
                                                     ``RX`` and ``BAD_PREAMBLE``
===================================================  =================================================================

The suites ``top_withdraw`` (default build) and ``top_withdraw_ncell256``
(256 cells) disable the host port while a host frame waits at its first
beat, with the write's response placed cycle by cycle around the cycle in
which that frame is taken. Every placement starts from reset. Three
1,000-byte raw host frames (``port_mask`` 0x7, class 2) are sent to a
stopped interlink whose class-2 queue is limited to 30 cells, so the second
frame waits until ``m_il_tready`` is released 200 cycles after the first
frame's last beat. A reference run with the host port left on gives the
cycle in which the waiting frame is taken. Each placement then writes
``CTRL`` with the host port off, so that the response lands at a chosen
offset from that cycle.

After each placement no host frame may start after the response, and
``BUF_FREE`` must return to its reset value. In DANH the interlink is stopped
again and ten 1,000-byte ring frames to ``OWN_MAC`` (16 cells each) are sent
on ring A. The shared pool of the interface specification, section 4.5, must
take floor(pool / 16) of them, which is 8 for a pool of 131 cells, and
``TAIL_DROP`` of the interlink, class 0, must count the rest. In DANP a
60-byte interlink frame is offered with the host port still off, and its
first beat must be taken within 100 cycles. The host port is then enabled
again, and the node model checks every frame and counter of the placement.
Each test writes a table of its placements to its build folder.

Their tests and placements (response cycle less take cycle) are listed
below.

=========================  ================================================  =========================================
Suite                      Test                                              Placements
=========================  ================================================  =========================================
``top_withdraw_ncell256``  ``test_host_disable_around_grant``                -12 to +3, DANH, pool 131 cells
``top_withdraw_ncell256``  ``test_danp_interlink_after_disable``             -6 to +1, DANP, pool 81 cells
``top_withdraw``           ``test_host_disable_around_grant_reserved_pool``  -10 and -6 to +1, DANH, class-7
                                                                             reservation of the host egress
                                                                             1,740 cells, pool 131 cells
=========================  ================================================  =========================================

``m_host`` has no sustained-rate test. It receives both copies of every PTP
and supervision frame, which at ring line rate come at twice the ring's frame
rate, more than its four bytes a cycle can carry for any frame above 40 bytes,
and the interface specification sets no rate for it.

4. Test list
============

4.1 Cocotb suites
-----------------

The table lists every cocotb test of every suite in ``dv/tests``, in the
order of the suite's files. The stimulus and check of each test of a unit
suite are given in the verification section of the unit's datasheet, with
the ``axis`` and ``top_smoke`` suites in the Top level and stream adapters
datasheet. Those of ``top_servo``, ``top_servo_faults`` and
``top_ptp_modes`` are given in the README of the suite, and those of
``top_node_table``, ``top_mode_faults``, ``top_release3_gaps``,
``top_withdraw`` and ``top_withdraw_ncell256`` in section 3. The other
top-level tests are named in section 3 where they place a cover point or a
rule of their own, and are described by their docstrings otherwise.

The ``ram`` suite builds ``tm_common`` with the RAM macros. Its tests make
random reads and writes over the whole depth of every RAM wrapper
(``random_access``), reads during writes and collisions of the two ports on
a few addresses at the row and column edges (``colliding_access``), and
check that the two-flop synchronizer shows its input two edges later and
zero through reset (``synchronizer``). The ``peer_loop`` suite contains no
RTL. It joins two link-partner models of the testbench by an XGMII
crossover, and checks that each measures its link to the other in every mix
of one-step and two-step answers and that dropped, doubled and
misaddressed answers each cost the initiator one measurement.

The ``top_ncell256`` and ``top_withdraw_ncell256`` suites build the top with
256 cells (``TM_NCELL=256`` and ``TM_CELL_W=8``) and export ``TM_NCELL``,
from which the switch and node models take the build's cell count and reset
reservations. The ring inputs of ``top_ring_bursts`` place each Start a
chosen number of bytes after the frame before, so they send deficit idle
count bursts with every Start in lane 0 and bursts with 12-byte gaps whose
Starts fall in any lane.

=========================  =====  ==============================================================================
Suite                      Tests  Names
=========================  =====  ==============================================================================
``axis``                   19     ``test_rx_first_cycle_after_reset``, ``test_rx_random_traffic``,
                                  ``test_rx_full_rate``, ``test_rx_oversize``,
                                  ``test_rx_max_len_writes_inside_frames``, ``test_rx_reset_mid_frame``,
                                  ``test_rx_disable``, ``test_rx_wait_for_init``,
                                  ``test_rx_sweep_inside_frame``, ``test_rx_withdrawn_grant_returned``,
                                  ``test_rx_no_request_while_owed``, ``test_tx_host_random``,
                                  ``test_tx_interlink_random``, ``test_tx_reset_mid_frame``,
                                  ``test_tx_host_sweep_positions``, ``test_tx_interlink_sweep_positions``,
                                  ``test_rx_max_len_at_waiting_frame``, ``test_rx_max_len_at_owed_frame``,
                                  ``test_rx_chained_start_bits``
``dup_smoke``              4      ``own_port_repeat_before_commit``, ``verdict_bound_older_first_with_marks``,
                                  ``own_port_repeat_after_failed_fate``, ``verdict_bound_fast_fates``
``dup_table``              44     ``many_sources_no_eviction``, ``grid_sources_line_rate``,
                                  ``field_layouts_no_eviction``, ``nibble_fields_no_eviction``,
                                  ``churn_hot_sets``, ``random_traffic``, ``same_cycle_copies``,
                                  ``skew_63_64_early_corrupt``, ``skew_beyond_window``, ``sequence_wrap``,
                                  ``corrupt_sequence_ahead``, ``suppression_list``, ``mark_returns_late``,
                                  ``fate_races_lookup``, ``reset_in_traffic``, ``aging_with_live_traffic``,
                                  ``churn_by_aging``, ``danp_final_line_rate``, ``danp_final_with_scrub``,
                                  ``stash_eviction_order``, ``scrub_walk_keeps_stash``,
                                  ``interlink_new_then_ring_copies``, ``interlink_duplicate_of_committed_copy``,
                                  ``interlink_deferred_then_dropped``, ``interlink_deferred_then_sent``,
                                  ``interlink_and_ring_stale``, ``interlink_waits_for_both_ring_copies``,
                                  ``ring_copy_behind_deferred_interlink``, ``stale_copy_never_waited_on``,
                                  ``sparse_source_every_40000``, ``skew_time_zero_disables_restart``,
                                  ``sweep_start_in_traffic``, ``sweep_start_with_request_waiting``,
                                  ``deferrals_settled_in_every_order``, ``same_number_twice_from_interlink``,
                                  ``ring_copies_against_held_frames``, ``generation_skips_open_deferral``,
                                  ``sweep_with_deferrals_open``, ``sweep_with_record_owed``,
                                  ``deferral_after_sweep_while_old_waits``, ``reset_with_deferrals_open``,
                                  ``final_lookups_both_rings``, ``final_lookups_around_sweep``,
                                  ``ring_copy_forwarded_after_dropping_fate``
``frame_edit``             10     ``test_ring_every_mode``, ``test_interlink_every_mode``,
                                  ``test_host_every_mode``, ``test_backpressure``, ``test_ring_no_underrun``,
                                  ``test_short_trailer_frames``, ``test_reset_mid_frame``,
                                  ``test_timestamps_follow_frames``, ``test_end_inside_tag``,
                                  ``test_stream_frame_rate``
``fwd``                    34     ``test_ring_traffic``, ``test_ptp_copies``, ``test_interlink_mark``,
                                  ``test_first_copy_corrupted``, ``test_runt_after_lookup``,
                                  ``test_same_cycle``, ``test_host_frames``, ``test_config_changes``,
                                  ``test_backpressure``, ``test_len_from_lsdu``,
                                  ``test_max_len_writes_inside_frames``, ``test_length_error_timing``,
                                  ``test_reset_mid_traffic``, ``test_interlink_supervision``,
                                  ``test_danp_lan_frames``, ``test_danp_local_frames``,
                                  ``test_danp_interlink_and_host``, ``test_redbox_san_ring``,
                                  ``test_redbox_prp_ring``, ``test_quadbox_ring``, ``test_peer_delay_address``,
                                  ``test_redbox_prp_interlink``, ``test_quadbox_interlink``,
                                  ``test_host_and_supervision_every_mode``, ``test_stale_every_mode``,
                                  ``test_danp_line_rate``, ``test_danp_line_rate_slow_table``,
                                  ``test_danp_lookups_behind_held_requests``, ``test_danp_tail_drop_final``,
                                  ``test_interlink_deferrals_every_order``,
                                  ``test_interlink_deferrals_on_ring_copies``,
                                  ``test_deferrals_across_sweep_and_reset``, ``test_reset_mid_modes``,
                                  ``test_random_every_mode``
``host_regs``              28     ``test_first_cycle_after_reset``, ``test_reset_values``,
                                  ``test_random_access``, ``test_write_and_read_together``, ``test_counters``,
                                  ``test_counters_while_counting``, ``test_counter_high_half``,
                                  ``test_interrupts``, ``test_timestamp_fifo``, ``test_phc_access``,
                                  ``test_config_outputs``, ``test_reset_mid_traffic``,
                                  ``test_event_wins_over_clear``, ``test_length_error_counter``,
                                  ``test_buf_free``, ``test_c_header``, ``test_timestamp_bits_cleared``,
                                  ``test_capture_reads``, ``test_capture_empty_reads_zero``,
                                  ``test_peer_delay_status``, ``test_peer_delay_restart``,
                                  ``test_interrupt_bits_5_to_9``, ``test_ctrl_rule_and_mode_sweep``,
                                  ``test_prp_cfg_and_skew_time``, ``test_clock_writes_while_servo_active``,
                                  ``test_release3_counters``, ``test_interrupt_bits_10_to_14``,
                                  ``test_unit_register_reads_and_writes``
``host_regs_ncell256``     3      ``test_reset_values_small_buffer``, ``test_buf_free_small_buffer``,
                                  ``test_c_header_small_buffer``
``mac_rx``                 8      ``lanes_and_sizes``, ``runts_and_oversize``, ``errors_mid_frame``,
                                  ``random_traffic``, ``max_len_writes_inside_frames``, ``timestamps``,
                                  ``reset_mid_frame``, ``cocotbext_source``
``mac_tx``                 10     ``lengths_and_gaps``, ``timestamp_second_carry``, ``stomp_and_status``,
                                  ``latency_and_backpressure``, ``underrun_defence``, ``reset_and_disable``,
                                  ``disable_start_hold``, ``sweep_ends_start_hold``, ``cocotbext_sink``,
                                  ``underrun_every_position``
``parser``                 5      ``test_tag_combinations``, ``test_short_frames``,
                                  ``test_random_backpressure``, ``test_reset_mid_frame``, ``test_trailers``
``pdelay``                 14     ``test_responder_two_step``, ``test_responder_one_step``,
                                  ``test_responder_busy_and_ignored``, ``test_initiator_two_step_depths``,
                                  ``test_initiator_one_step``, ``test_initiator_timing``,
                                  ``test_initiator_lost_double_foreign``, ``test_initiator_lost_after_sample``,
                                  ``test_initiator_bounds``, ``test_initiator_restarts``,
                                  ``test_reset_mid_exchange``, ``test_initiator_delay_bounds_exact``,
                                  ``test_arithmetic_latency``, ``test_responder_abandon``
``peer_loop``              2      ``test_partners_measure_the_loop``, ``test_partner_faults``
``phc``                    14     ``nominal_count``, ``addend_trims``, ``set_and_second_wrap``,
                                  ``set_exact_cycle``, ``steps``, ``reset_mid_run``, ``pps_counted_seconds``,
                                  ``pps_set_and_step``, ``pps_widths_and_gate``, ``pps_reset_mid_pulse``,
                                  ``capture_random_phase``, ``capture_full_and_overflow``,
                                  ``capture_same_cycle_and_reset``, ``servo_ports``
``ram``                    3      ``random_access``, ``colliding_access``, ``synchronizer``
``servo``                  24     ``receiver_tags_and_steps``, ``receiver_rejects``, ``sample_range``,
                                  ``vote_outcomes``, ``cold_start_whole_seconds``, ``whole_second_locked``,
                                  ``whole_second_holdover``, ``whole_second_no_majority``, ``lone_ring_locked``,
                                  ``lone_ring_holdover``, ``step_and_pi``, ``step_stamp_window``,
                                  ``burst_of_rounds``, ``state_transitions``, ``holdover_addend_clamps``,
                                  ``miss_limit_floor``, ``follow_up_loss_locked``, ``disable_mid_run``,
                                  ``disable_before_take``, ``disable_at_step_request``,
                                  ``reset_mid_round_and_holdover``, ``random_rounds``, ``register_access``,
                                  ``disable_while_locking``
``supervision``            23     ``test_registers_first_cycle``, ``test_reset_mid_sweep``,
                                  ``test_own_frames_every_mode``, ``test_proxy_frames``, ``test_node_learning``,
                                  ``test_set_full``, ``test_learn_rules``, ``test_learn_collision``,
                                  ``test_line_rate_with_learning``, ``test_learn_worst_case``,
                                  ``test_learn_merge``, ``test_learn_cleared``, ``test_aging_and_forget``,
                                  ``test_one_path_and_ring_break``, ``test_break_in_every_visit``,
                                  ``test_own_frame_records``, ``test_time_and_window``, ``test_host_mux_turns``,
                                  ``test_host_mux_turn_after_supervision``, ``test_host_mux_host_disabled``,
                                  ``test_host_mux_withdrawn``, ``test_short_settings``, ``test_proxy_walk_pace``
``switch``                 54     ``test_basic_paths``, ``test_random_all_ports``,
                                  ``test_init_then_first_cycle_frames``, ``test_latency_figures``,
                                  ``test_finding1_line_rate_busy_egress``,
                                  ``test_finding6_top_class_behind_lower``,
                                  ``test_finding11_interlink_full_rate``,
                                  ``test_finding12_ptp_prefix_cut_through``, ``test_strict_and_drr_shares``,
                                  ``test_tail_drop_and_top_reservation``, ``test_holds_settled_early_and_late``,
                                  ``test_reset_mid_traffic``, ``test_interlink_held_by_saturated_rings``,
                                  ``test_stream_past_small_class_limit``,
                                  ``test_stream_first_beat_held_outside``, ``test_ring_reserve_used_up``,
                                  ``test_host_class_beside_backed_up_class``,
                                  ``test_raw_host_frame_beside_backed_up_ring``,
                                  ``test_local_first_beat_withdrawn``, ``test_bypass_back_to_back_min_gap``,
                                  ``test_bypass_burst_faster_than_egress``, ``test_bypass_trains_from_reset``,
                                  ``test_charge_cut_and_bypass``, ``test_charge_admission``,
                                  ``test_charge_timing``, ``test_drr_deficit_carried``, ``test_stream_runts``,
                                  ``test_tc_sync_then_follow_at_minimum_gap``, ``test_tc_follow_without_sync``,
                                  ``test_tc_bad_sync_then_follow``, ``test_tc_full_table_replacement``,
                                  ``test_tc_aging``, ``test_tc_taken_entry_kept_until_read``,
                                  ``test_tc_enable_cleared_between``,
                                  ``test_tc_stream_follow_ups_not_looked_up``, ``test_tc_local_sideband``,
                                  ``test_tc_ptp_frames_not_delayed``, ``test_tc_follow_chained_on_bypass``,
                                  ``test_lan_decision_after_end``, ``test_lan_late_decision_with_bad_ends``,
                                  ``test_interlink_decisions_held``, ``test_lan_min_frames_line_rate``,
                                  ``test_host_copies_held``, ``test_stream_egress_queued_rate``,
                                  ``test_stream_egress_line_rate_duplicates``, ``test_mode_flush_every_egress``,
                                  ``test_mode_flush_idle``, ``test_disabled_ports_discard_queued_frames``,
                                  ``test_seq_grant_after_discard``, ``test_seq_head_cell_reused_at_ring_a``,
                                  ``test_withdraw_every_stage``, ``test_withdraw_both_streams``,
                                  ``test_withdraw_mix_offered_again``, ``test_withdraw_mix_busy_pool``
``switch_ncell256``        3      ``test_reset_values_admit_every_stream``,
                                  ``test_reset_values_longest_frames``, ``test_reset_values_store_ring``
``tc_edit``                8      ``test_one_step_sync``, ``test_two_step_fill_and_follow``,
                                  ``test_local_pdelay_resp``, ``test_saturation``,
                                  ``test_other_kinds_untouched``, ``test_back_to_back_mix``,
                                  ``test_stomped_frames``, ``test_disabled_mac``
``top_charge``             8      ``test_lsdu_one_cell_short``, ``test_lsdu_short_within_cells``,
                                  ``test_lsdu_too_large``, ``test_lsdu_zero``, ``test_buf_free_register``,
                                  ``test_host_top_class_past_backlog``,
                                  ``test_raw_host_frame_beside_backed_up_ring``,
                                  ``test_interlink_held_at_first_beat``
``top_cover``              1      ``test_tail_drop_every_class``
``top_danp``               10     ``test_line_rate_with_skew``, ``test_line_rate_through_aging_walk``,
                                  ``test_line_rate_through_aging_walk_long``,
                                  ``test_sparse_source_and_late_copy``, ``test_skew_counted_at_frame_ends``,
                                  ``test_swapped_lan_identifiers``, ``test_trailer_forms``,
                                  ``test_ptp_to_host_only``, ``test_random_mix``,
                                  ``test_trailer_size_off_by_one``
``top_dup_grid``           4      ``test_grid_sources_at_line_rate``, ``test_field_sources_once_each_port``,
                                  ``test_field_layouts``, ``test_random_field_layouts``
``top_dup_meet``           7      ``test_copies_meet_at_each_skew``, ``test_same_source_numbers_meet``,
                                  ``test_many_sources_burst``, ``test_interlink_beside_pairs``,
                                  ``test_danp_lans_meet_64_apart``, ``test_failed_pair_number_new``,
                                  ``test_interlink_on_failed_pairs``
``top_egress``             4      ``test_stream_egress_ready_patterns``, ``test_ring_egress_local_and_forwarded``,
                                  ``test_mode_write_behind_stalled_outputs``, ``test_peer_delay_address_backlog``
``top_errors``             9      ``test_fcs_error_after_cut_through``, ``test_corrupt_sequence_keeps_window``,
                                  ``test_ring_ingress_errors``, ``test_stream_ingress_errors``,
                                  ``test_stream_oversize_and_bad_frame_bit``, ``test_reset_mid_traffic``,
                                  ``test_reset_cuts_interlink_frame``, ``test_register_reset_and_access``,
                                  ``test_stream_chained_start_bits``
``top_forwarding``         10     ``test_ring_to_ring_and_interlink``, ``test_same_cycle_copies``,
                                  ``test_skew_window``, ``test_sequence_wrap_in_window``,
                                  ``test_early_copy_corrupted``, ``test_flipped_sequence_bit``,
                                  ``test_interlink_tagging_and_return``, ``test_host_raw_and_redundant``,
                                  ``test_numbers_rise_past_top_class``, ``test_ptp_host_copies``
``top_load``               2      ``test_sustained_line_rate``, ``test_ring_rate_to_interlink``
``top_mix``                2      ``test_random_mix``, ``test_random_soak``
``top_mode_faults``        15     ``test_danp_trailer_edges``, ``test_interlink_lookup_edges``,
                                  ``test_second_interlink_frame_while_held``,
                                  ``test_silent_side_returns_with_old_numbers``,
                                  ``test_prp_redbox_netid_zero_and_lan_identifiers``,
                                  ``test_interlink_held_off_under_ring_traffic``,
                                  ``test_mode_writes_ignored_under_traffic``,
                                  ``test_mode_change_with_frames_in_flight``, ``test_danp_tagged_lan_frames``,
                                  ``test_held_interlink_frame_ring_copy_fails``,
                                  ``test_danp_own_frames_looped_back``, ``test_interlink_and_ring_copy_race``,
                                  ``test_redbox_unicasts_known_and_unknown``,
                                  ``test_frames_behind_held_interlink_frame``,
                                  ``test_trailer_edits_under_backpressure``
``top_mode_load``          2      ``test_line_rate_with_skew``, ``test_danp_delivery_delay``
``top_modes``              13     ``test_mode_write_rule``, ``test_mode_change_with_traffic``,
                                  ``test_san_redbox_ring``, ``test_stale_and_skew_time``,
                                  ``test_reset_mid_traffic_danp``, ``test_redbox_cut_through_latency``,
                                  ``test_prp_redbox``, ``test_quadbox``,
                                  ``test_prp_redbox_sparse_interlink_source``, ``test_random_mix_in_mode``,
                                  ``test_sweep_holds_ports``, ``test_quadbox_interlink_verdicts``,
                                  ``test_quadbox_flipped_sequence_bit``
``top_ncell256``           3      ``test_stream_frames_at_reset_values``, ``test_buf_free``,
                                  ``test_reserve_over_full_pool``
``top_node_table``         13     ``test_break_interrupt_once_until_healed``, ``test_margin_and_forget_edges``,
                                  ``test_full_table_and_mode_change``, ``test_learn_overflow_at_full_rate``,
                                  ``test_short_frames_learn_accounting``, ``test_reads_while_sweep_runs``,
                                  ``test_walk_behind_output``, ``test_spoiled_copies_leave_a_path_stale``,
                                  ``test_control_bits_during_break``,
                                  ``test_own_frames_with_host_port_disabled``, ``test_own_record_margin``,
                                  ``test_break_time_below_margin``, ``test_counter_events_together``
``top_pdelay``             17     ``test_delay_and_ratio``, ``test_bounds_reject_samples``,
                                  ``test_request_acceptance``, ``test_response_lost``, ``test_follow_up_lost``,
                                  ``test_double_answer``, ``test_answer_for_another_port``,
                                  ``test_request_while_busy``, ``test_loss_limit_restart``,
                                  ``test_neighbour_latency_change``, ``test_neighbour_clock_set``,
                                  ``test_step_during_turnaround``, ``test_cable_change``,
                                  ``test_latency_write_restarts``, ``test_top_class_with_pdelay_due``,
                                  ``test_reset_mid_exchange``, ``test_frames_decoded_by_tshark``
``top_phc``                16     ``test_pps_nominal_widths``, ``test_pps_follows_timestamps``,
                                  ``test_pps_trimmed_addend``, ``test_addend_write_against_timestamps``,
                                  ``test_pps_across_step_and_set``, ``test_pps_gate``,
                                  ``test_pps_restart_while_high``, ``test_pps_random_operations``,
                                  ``test_capture_random_phases``, ``test_capture_overflow``,
                                  ``test_capture_irq_level``, ``test_capture_same_cycle``,
                                  ``test_capture_with_frac_reads``, ``test_capture_full_fifo_and_pop``,
                                  ``test_overflow_bit_against_clear``, ``test_reset_mid_pulse_with_events``
``top_port_rules``         11     ``test_pps_pulse_with_gate_open``,
                                  ``test_stalled_interlink_beat_across_mode_write``,
                                  ``test_cut_through_frame_across_mode_write``,
                                  ``test_tagged_frames_to_the_peer_delay_address``,
                                  ``test_disable_across_cut_through_end``,
                                  ``test_host_disable_with_frame_waiting``,
                                  ``test_mode_write_with_host_frame_waiting``,
                                  ``test_mode_write_during_interlink_frame``,
                                  ``test_interlink_disable_around_grant``,
                                  ``test_mode_write_around_grant``,
                                  ``test_host_disable_around_grant_with_supervision``
``top_ptp_modes``          6      ``test_transparent_clock_and_peer_delay``,
                                  ``test_mode_change_sweeps_residence_tables``,
                                  ``test_peer_delay_through_mode_changes``,
                                  ``test_interlink_peer_delay_frames``,
                                  ``test_servo_both_paths_and_follow_up_loss``,
                                  ``test_servo_through_mode_changes``
``top_quadbox_pair``       10     ``test_line_rate_both_ways``, ``test_long_transit_injection``,
                                  ``test_half_down``, ``test_cut_through_latency``, ``test_reset_each_half``,
                                  ``test_supervision_both_halves``, ``test_top_class_behind_saturation``,
                                  ``test_interlink_deferrals_at_line_rate``,
                                  ``test_interlink_held_out_of_order``,
                                  ``test_interlink_held_out_of_order_long_copy_bad``
``top_redbox_pair``        9      ``test_line_rate_both_ways``, ``test_long_transit_injection``,
                                  ``test_one_lan_down``, ``test_swapped_lan_identifiers``,
                                  ``test_shared_counter_sparse_source``, ``test_cut_through_latency``,
                                  ``test_reset_each_redbox``, ``test_supervision_both_redboxes``,
                                  ``test_top_class_behind_saturation``
``top_reg_reads``          4      ``test_capture_reads_while_edges_arrive``,
                                  ``test_timestamp_reads_while_frames_leave``,
                                  ``test_counter_reads_under_traffic``, ``test_back_to_back_reads_over_the_map``
``top_registers``          15     ``test_transmit_timestamps``, ``test_transmit_latency_write_at_the_start``,
                                  ``test_phc_set_and_step``, ``test_tail_drop_small_limit``,
                                  ``test_aging_forgets_source``, ``test_tail_drop_counted_by_class``,
                                  ``test_trailer_counters_danp``, ``test_prp_redbox_at_reset_netid``,
                                  ``test_reserve_over_full_pool``, ``test_queue_writes_amber``,
                                  ``test_queue_writes_basalt``, ``test_queue_writes_cobalt``,
                                  ``test_queue_writes_dolomite``, ``test_max_len_raised_at_grant``,
                                  ``test_max_len_raised_at_host_grant``
``top_regmap``             11     ``test_version_and_id``, ``test_reset_values``, ``test_writable_masks``,
                                  ``test_read_only_and_holes``, ``test_irq_capture_bits``,
                                  ``test_irq_peer_delay_restart_bits``, ``test_irq_orphan_bit``,
                                  ``test_ctrl_mode_rule``, ``test_miss_limit_reads_at_least_two``,
                                  ``test_clock_writes_while_servo_runs``, ``test_c_header``
``top_release3_gaps``      8      ``test_ring_break_locked_without_pps``,
                                  ``test_servo_locked_under_skewed_line_rate``, ``test_full_table_ring_break``,
                                  ``test_danp_untagged_grandmaster``, ``test_mixed_sizes_skew_and_wrap``,
                                  ``test_mode_change_under_traffic_restart``,
                                  ``test_queued_interlink_frames_held_through_sweep``,
                                  ``test_start_beat_in_the_rest_of_a_cut_frame``
``top_review``             12     ``test_small_limit_class_streams_flow``,
                                  ``test_host_top_class_keeps_ring_reservation``,
                                  ``test_host_top_class_passes_backed_up_class``,
                                  ``test_host_top_class_waits_for_pool``, ``test_queue_writes_under_traffic``,
                                  ``test_stream_grant_races_ring_admission``,
                                  ``test_ring_to_interlink_latency_colliding_decisions``,
                                  ``test_held_copy_settled_at_each_offset``, ``test_bypass_meets_local_frame``,
                                  ``test_max_len_writes_inside_frames``,
                                  ``test_short_lsdu_same_outcome_any_decision_time``,
                                  ``test_short_stream_frames_back_to_back``
``top_ring_bursts``        4      ``test_deficit_idle_burst_lane0``, ``test_exact_gap_burst``,
                                  ``test_random_lane_mix``, ``test_first_trains_after_reset``
``top_servo``              26     ``test_lock_cold_start_three_sources``,
                                  ``test_lock_cold_start_pps_and_one_ring``, ``test_lock_with_ring_b_disabled``,
                                  ``test_lock_from_rate_error_one_step``, ``test_ring_break``,
                                  ``test_grandmaster_loss``, ``test_holdover_limit_stops_pps``,
                                  ``test_follow_up_loss``, ``test_bad_sources``,
                                  ``test_ring_a_second_off_while_locked``,
                                  ``test_rings_a_second_apart_while_locking``,
                                  ``test_holdover_second_off_on_return``,
                                  ``test_one_second_step_alike_on_both_rings``,
                                  ``test_follow_up_loss_with_ring_b_off``,
                                  ``test_follow_up_loss_with_ring_b_off_without_pps``,
                                  ``test_grandmaster_step_on_one_ring``, ``test_grandmaster_step``,
                                  ``test_disable_and_host_writes``, ``test_reset_mid_round_and_in_holdover``,
                                  ``test_pps_only``, ``test_receiver_rules``,
                                  ``test_disable_just_after_a_close``, ``test_disable_while_step_due``,
                                  ``test_locking_falls_back_to_free_run``, ``test_pps_age_and_step``,
                                  ``test_sample_just_after_a_step``
``top_servo_faults``       25     ``test_ring_a_drifts_slowly``, ``test_two_sources_split``,
                                  ``test_two_sources_collude``, ``test_ring_a_flaps_every_round``,
                                  ``test_follow_up_loss_with_ring_b_silent``, ``test_lone_ring_b_off_in_phase``,
                                  ``test_grandmaster_returns_with_other_times``,
                                  ``test_pps_pulse_completes_across_holdover_limit``,
                                  ``test_servo_writes_mid_lock``, ``test_reset_in_holdover_during_a_pulse``,
                                  ``test_lone_ring_seconds_stand``, ``test_both_rings_wrong_seconds``,
                                  ``test_sync_just_after_a_step``, ``test_babbling_ring_a``,
                                  ``test_syncs_stamped_before_a_servo_step``,
                                  ``test_sync_stamped_just_after_a_servo_step``,
                                  ``test_rounds_queued_behind_a_servo_step``,
                                  ``test_burst_of_nine_one_step_syncs``, ``test_burst_of_ten_one_step_syncs``,
                                  ``test_untagged_syncs_on_ring_b``,
                                  ``test_sync_start_lanes_around_a_servo_step``,
                                  ``test_disable_while_step_due_in_free_run``,
                                  ``test_disable_while_step_due_in_locking``,
                                  ``test_disable_while_step_due_in_locked``, ``test_disable_after_a_servo_step``
``top_smoke``              8      ``test_registers_after_reset``, ``test_ring_to_ring_and_interlink``,
                                  ``test_interlink_to_rings``, ``test_pps_with_gate_open``,
                                  ``test_il_beat_held_in_sweep``, ``test_ring_frame_ends_in_sweep``,
                                  ``test_il_ready_at_mode_write``, ``test_host_grant_withdrawn``
``top_supervision``        21     ``test_frames_every_mode``, ``test_proxy_frames_both_redbox_modes``,
                                  ``test_table_full``, ``test_aging_and_return``, ``test_malformed_frames``,
                                  ``test_ring_break_flags_affected_nodes``, ``test_ring_break_own_frames_only``,
                                  ``test_line_rate_updates``, ``test_learning_at_full_load``,
                                  ``test_reset_mid_sweep``, ``test_mode_change_clears_table``,
                                  ``test_host_and_supervision_take_turns``, ``test_learn_rules``,
                                  ``test_danp_lan_down``, ``test_proxy_frame_returns_around_ring``,
                                  ``test_proxy_frames_of_this_node_keep_own_record``,
                                  ``test_departure_not_flagged``, ``test_random_epochs``,
                                  ``test_reset_while_frame_multiplexed``, ``test_offer_across_mode_change``,
                                  ``test_offer_at_interlink_disable``
``top_targets``            4      ``test_cut_through_latency``, ``test_top_class_behind_saturation``,
                                  ``test_line_rate_no_loss``, ``test_deficit_idle_burst``
``top_tc``                 18     ``test_correction_both_directions``, ``test_one_step_sync_start_lanes``,
                                  ``test_correction_under_load``, ``test_cut_through_across_second``,
                                  ``test_step_during_residence``, ``test_follow_up_minimum_gap``,
                                  ``test_bad_sync_then_follow_up``, ``test_follow_up_without_sync``,
                                  ``test_unfollowed_sync_ages_out``, ``test_full_table_replacement``,
                                  ``test_host_and_interlink_ptp_unchanged``,
                                  ``test_tc_ctrl_between_sync_and_follow_up``, ``test_correction_saturation``,
                                  ``test_reset_in_mid_traffic``, ``test_cables_of_different_length``,
                                  ``test_asymmetry_write_at_the_correction_field``,
                                  ``test_receive_latency_write_at_the_start``,
                                  ``test_transmit_latency_write_at_the_start``
``top_thesis``             2      ``test_sv_latency_independent_of_ptp``, ``test_top_class_sweep``
``top_withdraw``           1      ``test_host_disable_around_grant_reserved_pool``
``top_withdraw_ncell256``  2      ``test_host_disable_around_grant``, ``test_danp_interlink_after_disable``
total                      643
=========================  =====  ==============================================================================

4.2 Model self-tests
--------------------

``make test`` also runs the pytest self-tests of the models and benches,
under ``make test-models``. The table lists their files.

==========================================  ==========  ================================================
File                                        Functions   Checks
==========================================  ==========  ================================================
``dv/model/test_charge_model.py``           29          buffer charge and admission models
``dv/model/test_dup_model.py``              32          duplicate-table model
``dv/model/test_fwd_model.py``              11          request and interlink timing rules
``dv/model/test_mode_bench.py``             7           testbench sorting of frames around mode writes
``dv/model/test_mode_sweep_model.py``       22          queued frames at a mode change
``dv/model/test_modes_model.py``            51          operating-mode rules
``dv/model/test_node_model.py``             36          node reference model
``dv/model/test_pdelay_model.py``           29          hand-checked peer-delay arithmetic
``dv/model/test_phc_timeline.py``           7           PHC timeline against the cycle model
``dv/model/test_ptp_frames.py``             6           PTP frame builder against tshark
``dv/model/test_ptp_regs_model.py``         24          release-2 register and PPS models
``dv/model/test_servo_model.py``            98          hand-checked cases of the servo model
``dv/model/test_sup_model.py``              25          supervision model
``dv/model/test_switch_seq_model.py``       5           sequence-number check of the switch model
``dv/model/test_tc_bench.py``               5           transparent-clock bench on made-up pin traces
``dv/model/test_tc_model.py``               22          transparent-clock model
``dv/lib/test_check_results.py``            12          suite verdicts and known issues
``dv/lib/test_suite_lists.py``              4           checker list of every top-level suite
``dv/tests/dup_table/bench_selfcheck.py``   3           bench against a behavioural stand-in and its
                                                        faults
``dv/tests/top_phc/bench_selfcheck.py``     6           PHC bench against model-made pin traces
``dv/tests/top_pdelay/bench_selfcheck.py``  5           peer-delay bench without the simulator
``dv/tests/pdelay/ref_selfcheck.py``        9           hand-worked cases of the peer-delay reference
==========================================  ==========  ================================================

5. Results
==========

The figures below are those of the last full CI run, the coverage step of
``.ci/run`` on commit ``18df7c7`` (RTL of ``b789b31``), 55 suites with the
job budget shared with the other steps. Every suite passed under Verilator
except the two listed known issues, which failed as listed, and
``top_mix.test_random_soak``, which is skipped without ``TM_SOAK``. Every
unit and the total are above the 90 % threshold in lines and branches, which
the report checks. The only exclusions are the seven RAM models of section
2.3. All 179 cover points of section 3 were hit in the runs of their suites,
and every test named for them passed.

The table lists the figures per unit.

==================  ==========  ==========  ======  ===========  ===========  ======
Unit                Lines       Hit         %       Branches     Hit          %
==================  ==========  ==========  ======  ===========  ===========  ======
``tm_axis_rx``      100         98          98.0    54           53           98.1
``tm_axis_tx``      34          34          100.0   18           17           94.4
``tm_common``       33          33          100.0   16           16           100.0
``tm_dup_table``    544         544         100.0   248          245          98.8
``tm_frame_edit``   297         297         100.0   130          128          98.5
``tm_fwd``          437         437         100.0   256          255          99.6
``tm_host_regs``    421         421         100.0   178          178          100.0
``tm_hsr_engine``   15          14          93.3    6            6            100.0
``tm_mac_rx``       176         176         100.0   74           71           95.9
``tm_mac_tx``       185         184         99.5    52           51           98.1
``tm_parser``       161         161         100.0   88           87           98.9
``tm_pdelay``       478         477         99.8    270          270          100.0
``tm_phc``          134         134         100.0   58           58           100.0
``tm_servo``        829         826         99.6    334          330          98.8
``tm_supervision``  385         384         99.7    184          183          99.5
``tm_switch``       1360        1355        99.6    656          647          98.6
``tm_tc_edit``      143         143         100.0   54           54           100.0
total               5732        5718        99.8    2676         2649         99.0
==================  ==========  ==========  ======  ===========  ===========  ======

The lowest figures of a unit are the lines of ``tm_hsr_engine`` (14 of 15,
93.3 %) and the branches of ``tm_axis_tx`` (17 of 18, 94.4 %). The 41 lines
and branches not hit are listed in
``build/coverage/summary.txt``. They are arms that no testbench drives, for
example the saturation of the servo's PPS age, wait and missed-round counters
and the default arms of its state machines.

Each of the 42 tests that section 3 names for a release-3 point, from the
point ``c_stale_drop`` on, was also run alone on Verilator in an earlier run
on the release-3 RTL before the fixes of design review section 11, by ``dv/lib/cover_by_test.py`` on those rows of the table. Each passed
and hit every point the table gives it (84 rows, 1 to 4,340 hits each). The
tests named for the points of earlier releases were not run alone on this
RTL.
