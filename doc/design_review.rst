.. =============================================================================
.. design_review.rst : faults found in the plan and their fixes
.. =============================================================================

######################
Design review results
######################

1. Method
=========

The plan was reviewed before any design work, independently of its writing and
against the requirements and the plan alone. The review worked concrete cases
through the plan step by step, recomputed its budgets, and reported only
faults that a failing case could show. A second reading of the plan added the
cases of section 3. Each fault is listed with its severity, the fix, and the
test or run that covers it. A test that is named but not yet passing is marked
as such, and the known-issues list of the README carries it.

2. First review
===============

The findings of the first review are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - 1
     - Back-to-back 64-byte frames through a busy egress. The commit at the
       last beat, the wait for a read slot and the read take 24 cycles a
       frame against 21 arriving, so the queue grows until tail drop.
     - high
     - Two prefetch registers per egress hold the first cell of the best
       strict head and of the DRR candidate.
     - ``switch.test_finding1_line_rate_busy_egress`` (passes)
   * - 2
     - A 65-byte frame with lane-0 Start and a 12-byte gap takes 22 cycles,
       a deficit-idle sender sends one every 21.25.
     - medium
     - Line rate is defined as the minimum-gap lane-0 pacing the block
       sends. A burst of 64 frames at deficit-idle pacing is absorbed.
     - ``top_targets.test_deficit_idle_burst`` (passes)
   * - 3
     - With VLAN and HSR tags the Follow_Up's correctionField precedes its
       sequenceId, so the key arrives after the edit point.
     - high
     - The parser captures messageType, domain and sequenceId by byte 56.
       The egress looks the Follow_Up up at commit, before its Start.
     - ``parser.test_tag_combinations`` (passes, with the sequenceId checked
       against tshark). The editor belongs to release 2
   * - 4
     - A Sync and its copy were both exempt from the verdict and reached the
       interlink twice.
     - high
     - Only the host copies are exempt. The interlink copy takes the
       ordinary verdict.
     - ``fwd.test_ptp_copies`` and ``top_forwarding.test_ptp_host_copies``
       (pass)
   * - 5
     - A fabric frame with a foreign source came back on both ports, was
       judged new, delivered and forwarded again.
     - high
     - MARK records every number the node sends into the ring, both paths
       set.
     - ``fwd.test_interlink_mark`` and
       ``top_forwarding.test_interlink_tagging_and_return`` (pass)
   * - 6
     - Pdelay frames sent ahead of the queues added 23 cycles each after the
       blocking frame, about 470 cycles against 434.
     - high
     - Local frames form a strict class directly below the top class.
     - ``switch.test_finding6_top_class_behind_lower`` (passes, local
       frames from a testbench stand-in), and
       ``top_targets.test_top_class_behind_saturation`` (passes, 413 cycles
       against 434)
   * - 7
     - A's copy failed and released its in-flight register before its UNDO,
       so B's copy was discarded and neither was delivered.
     - high
     - A number enters the table only when its frame ended good (COMMIT), so
       a failed copy leaves nothing to undo. The in-flight register answers
       until the COMMIT is visible.
     - ``dup_table.fate_races_lookup`` (passes), ``fwd.test_first_copy_corrupted``
       (passes), ``top_forwarding.test_early_copy_corrupted`` (passes)
   * - 8
     - Filling bank 0 first overflowed in 567 of 2,000 random populations of
       1,024 sources.
     - high
     - Two-choice hashing into the emptier set, and a 16-entry stash. Only a
       full stash evicts.
     - ``dup_table.many_sources_no_eviction`` and ``dup_table.churn_hot_sets``
       (pass)
   * - 9
     - A reset in mid-frame left the rest of an interlink frame to be taken
       as a new frame.
     - high
     - A start-of-frame bit on all four stream ports. Ingress resynchronizes
       on it.
     - ``axis.test_rx_reset_mid_frame`` and
       ``top_errors.test_reset_cuts_interlink_frame`` (pass)
   * - 10
     - At exactly 64 frames of skew, A's copy of s + 64 was served first and
       made B's late copy of s stale.
     - high
     - The skew bound is "no later than the early copy of s + 64", the older
       number is served first, and LOOKUP no longer moves the window.
     - ``dup_table.skew_63_64_early_corrupt`` and
       ``top_forwarding.test_skew_window`` (pass)
   * - 11
     - 64-byte interlink frames at full rate grow by the HSR tag, so ring
       queues overflow and about 9 % are dropped.
     - high
     - Interlink and host frames are admitted by backpressure, never
       dropped.
     - ``switch.test_finding11_interlink_full_rate`` (passes)
   * - 12
     - A PTP frame with a timestamp prefix cut through from the buffer ran
       out of data in its second cell.
     - high
     - The prefix counts as removed bytes, so such a frame starts that much
       later.
     - ``switch.test_finding12_ptp_prefix_cut_through`` (passes)

3. Second review
================

The cases below came from a second reading of the plan. The outcome column
says whether the case held for the plan and what was done.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - S1
     - A bit error makes sequence number 1001 read 17385. The LOOKUP slid
       the window before the FCS was known, so the intact copy and every
       later frame up to 17321 were stale.
     - high
     - LOOKUP never writes the table. A number enters it only by COMMIT,
       after the frame ended good.
     - ``dup_table.corrupt_sequence_ahead`` and
       ``top_errors.test_corrupt_sequence_keeps_window`` (pass)
   * - S2
     - A frame with a corrupted source address, stomped at every node,
       circulates for ever because no node owns the address and UNDO
       reopens forwarding.
     - high
     - An 8-entry suppression list of failed (port, source, number) stops
       the second pass. Delivery of the other copy is unaffected.
     - ``dup_table.suppression_list`` (passes)
   * - S3
     - A RedBox's frames return more than 64 numbers late, are stale, and
       stale frames are forwarded, so they circulate.
     - high
     - MARK sets a local flag on the entry. A stale frame of a local source
       is neither delivered nor forwarded.
     - ``dup_table.mark_returns_late`` (passes)
   * - S4
     - A class-0 interlink frame numbered at the decision is overtaken by 70
       class-7 frames and arrives 70 numbers behind, hence stale.
     - high
     - The number is taken when the first ring egress commits to the frame,
       and stored with it for the other egress.
     - ``top_forwarding.test_interlink_tagging_and_return`` checks rising
       numbers at the ring port that commits first. The other port may send
       in its own class order (known issue)
   * - S5
     - A deferred copy waits hundreds of cycles in its queue while the
       in-flight register it waits for is reused, so the outcome is lost.
     - high
     - Every fate is broadcast as a settlement. The switch records it in
       the held frame's own state.
     - ``switch.test_holds_settled_early_and_late`` (passes)
   * - S6
     - A PHC step during a peer-delay exchange or a Sync's residence puts the
       step into the link delay and the correctionField.
     - high
     - A free-running time counter with the same addend, never set or
       stepped, stamps residence and peer-delay times.
     - ``phc.steps`` (passes, with the free-running time checked every cycle
       across steps). Residence and peer delay belong to release 2

4. Review of the admission redesign
===================================

The two-stage admission of the switch, the per-frame state in RAM, the charge
from the LSDU size and the host admission by class were reviewed in the same
way while they were built, against the requirements, the architecture and
the specification alone. The findings are listed below. Findings A2, A4, A6
and A10 changed the specification (sections 3.3, 3.7 and 3.8 of the interface
specification). Each finding is covered by a test of the top-level suite
``top_review``, written from the specification without the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - A1
     - With a pick every other cycle, a ring decision that arrives after the
       worst lookup behind an interlink pick and a ring B decision is answered
       6 cycles later, so ring to interlink takes 49 cycles against 48.
     - high
     - Pick every cycle, with the decision in stage 2 counted as accepted
       by the next stage 1 and pool test.
     - ``top_review.test_ring_to_interlink_latency_colliding_decisions`` (passes, 41 cycles worst over 216 start phases)
   * - A2
     - A host precharge granted against a queue's reservation is counted in
       the pool only, so two later in-reserve top-class ring frames overdraw
       the cells that back other reservations.
     - high
     - Stream precharges come from the shared pool only.
     - ``top_review.test_host_top_class_waits_for_pool`` (passes)
   * - A3
     - A stream precharge granted in the cycle of a stage 2 ring admission
       compares against the same committed pool use, so the pool is
       overdrawn by the smaller of the two.
     - high
     - One pool-use register updated with every change of the cycle, and
       the precharge grant registered and ordered against stage 2.
     - ``top_review.test_stream_grant_races_ring_admission`` (passes, exactly one winner in 53 trials)
   * - A4
     - A host frame of a class whose limit is below one maximum frame could
       never pass the hold-off test, so the host port hangs.
     - high
     - Such a queue is left out of the stream tests and charged past its
       limit.
     - ``top_review.test_small_limit_class_streams_flow`` (passes)
   * - A5
     - The per-frame RAM has four writers (reference count at admission,
       release write-back, hold-flag set-up, settlement). A deferred hold-flag
       set-up that lands after its settlement leaves a held copy waiting for
       ever and its cells never freed.
     - high
     - None needed. The reference counts and hold states sit in two
       register files, and their write order was checked against this case
       and kept.
     - ``top_review.test_held_copy_settled_at_each_offset`` (passes)
   * - A6
     - Host top-class frames admitted on the reservation take the cells kept
       for ring top-class frames, which are then tail-dropped.
     - medium
     - As A2. The egress test counts the classes served ahead of or with the
       frame's class.
     - ``top_review.test_host_top_class_keeps_ring_reservation`` and ``top_charge`` host class case (pass)
   * - A7
     - Headroom kept in registers goes stale on a ``QUEUE`` write, so a frame
       is admitted past a lowered limit or against a withdrawn reservation.
     - medium
     - The headrooms and the pool use are reloaded on a ``QUEUE`` write,
       and the pick and grants are held for that cycle.
     - ``top_review.test_queue_writes_under_traffic`` (passes)
   * - A8
     - A ``MAX_LEN`` write inside a frame gives it a charge from one value and
       an oversize cut from the other.
     - medium
     - Each ingress takes ``MAX_LEN`` at a frame's first beat for its cut,
       stated length and charge, and the stream writers no longer cut at
       the live value.
     - ``top_review.test_max_len_writes_inside_frames`` and the ``MAX_LEN`` cases of the ``mac_rx``, ``axis`` and ``fwd`` suites (pass)
   * - A9
     - The bypass tested in stage 1 at hold depth 26 starts after the head
       FIFO has given up the hold, and a local frame may commit the egress
       while the go lands.
     - medium
     - Not changed. The bypass is decided on the live state in the cycle
       of the pick, as before the redesign.
     - ``top_review.test_bypass_meets_local_frame`` (passes)
   * - A10
     - A frame longer than its LSDU size was cut or sent whole depending on
       whether its decision came before its end.
     - medium
     - The charge follows the stated length whenever the decision comes, and
       the length error is judged at the frame's end.
     - ``top_review.test_short_lsdu_same_outcome_any_decision_time``, ``switch.test_charge_timing`` and ``fwd.test_length_error_timing`` (pass)
   * - A11
     - Back-to-back 60-byte stream frames bring 4.8 decisions per 21 cycles,
       not 4. A pick every other cycle still serves 10.5.
     - low
     - None needed.
     - ``top_review.test_short_stream_frames_back_to_back`` (passes with no
       loss and no hang). A full decision FIFO is not visible at the ports

5. Review of the release-2 plan
===============================

The plan of the second release (clock outputs, transparent clock and peer
delay) was read independently against the requirements and the built block.
Each of the five findings below changed the plan before the design began. The
status column of the test names whether the test passes on the release RTL,
and the README's known-issues list carries every test that does not.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - A two-step Follow_Up at the minimum gap behind its Sync is committed
       before the Sync's last beat leaves the pins, so an entry made valid
       only then is missed and the Follow_Up is dropped as an orphan. A
       node's own two-step master would lose every Follow_Up the same way.
     - high
     - The entry is allocated at the Sync's commit, filled by the editor,
       marked by the Sync's end status at its last scheduler beat and looked
       up with the same-cycle mark forwarded. The Follow_Up carries the entry
       index. Only forwarded Follow_Ups are looked up.
     - ``top_tc.test_follow_up_minimum_gap``, ``top_tc.test_bad_sync_then_follow_up``,
       ``top_tc.test_host_and_interlink_ptp_unchanged``,
       ``switch.test_tc_sync_then_follow_at_minimum_gap``, ``switch.test_tc_bad_sync_then_follow``
   * - R2
     - The plan wired each port's link delay to the editor of the same
       egress, so a Sync from A out of B got B's link delay. Equal cables in
       the testbench hid it.
     - high
     - The editor of egress B adds ring port A's link delay and asymmetry,
       and the other way round.
     - ``top_tc.test_correction_both_directions`` (asymmetries of opposite sign),
       ``top_tc.test_cables_of_different_length``
   * - R3
     - A filter rejecting samples far from its running average locks out for
       good after a neighbour's latency change or a first ratio sample taken
       across a clock set.
     - high
     - Absolute bounds only (delay range, ratio within 200 ppm), and a
       restart on enable, on latency or asymmetry writes and after
       consecutive losses.
     - ``top_pdelay.test_neighbour_latency_change``, ``test_neighbour_clock_set``,
       ``test_cable_change``, ``test_latency_write_restarts``, ``test_loss_limit_restart``
   * - R4
     - The editor's fixed delay adds to a top-class worst case that the
       plan's figures put at 433 of 434 cycles.
     - medium
     - The delay is stated (D = 5 cycles, interface specification, section
       3.9) and the worst case recomputed in the top-level datasheet. The scheduler
       already commits only to the top-class prefetch while that class holds
       a frame, so no further hold was needed.
     - ``top_thesis.test_top_class_sweep``, ``top_pdelay.test_top_class_with_pdelay_due``
   * - R5
     - One-step Pdelay answers carry no t3, so a ratio from (t3, t4) pairs
       would be 0, and a two-step responder sending t3 in PTP time lets a
       host step during the turnaround shift the neighbour's delay.
     - medium
     - A one-step answer updates only the delay, with the last ratio. The
       two-step responder sends t3 as t2 plus the free-running turnaround.
     - ``top_pdelay.test_delay_and_ratio`` (one-step and two-step partners),
       ``top_pdelay.test_step_during_turnaround``, ``pdelay.test_initiator_one_step``

The two low-severity collisions that the plan review left open are settled in
the interface specification, section 6. A residence-table take never meets an
allocation in one cycle, because an egress commits to one frame a cycle. A
Follow_Up committed after ``TC_CTRL`` was set, whose Sync was committed
before, is an orphan (``top_tc.test_tc_ctrl_between_sync_and_follow_up``).

6. Review of the release-2 specification
========================================

The interface specification of the second release was reviewed in the same
way before its RTL was written, against the requirements and the plan alone.
The review worked concrete cases through the rules, recomputed the latency
budget with the editor delay, and checked the arithmetic of the peer-delay
engine at its edges. Findings P1 to P4 changed the specification. Findings
P6 to P8 were not fixed in this release and stand in the README's known-issues
list.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - P1
     - A residence entry aged in units of 1,024 cycles lived at most
       215 ms. A two-step master that sends its Follow_Up several
       milliseconds after its Sync lost every Follow_Up at every node with
       the reset value of 3.4 ms, so its slaves could never lock.
     - high
     - ``TC_AGE`` counts units of 2^16 cycles, with a reset value of
       5,000 units (1.05 s), which covers the one-second Sync interval.
     - ``top_tc.test_unfollowed_sync_ages_out``, ``switch.test_tc_aging``
   * - P2
     - After a latency write the exchange still in progress, measured with
       the old latency, loaded the restarted filter directly. With k = 8 its
       error of 50 ns took about 700 exchanges to fall below 3.2 ns.
     - medium
     - A restart discards the exchange in progress and every sample not yet
       entered, and the first sample comes from a request sent after it.
     - ``top_pdelay.test_latency_write_restarts``, ``pdelay.test_initiator_restarts``
   * - P3
     - The link delay in 16.16 ns could not exceed 32.8 us and the default
       maximum of 1,000 ns rejected every sample of a 300 m link, while the
       editor still added a delay of 0.
     - medium
     - ``PD_DELAY`` and its bounds are in 2^-8 ns (up to 8.4 ms) with a
       default maximum of 60 us. The specification states that the editor
       adds ``PD_DELAY`` whether it is valid or not.
     - ``top_pdelay.test_bounds_reject_samples``, ``top_pdelay.test_delay_and_ratio``
   * - P4
     - A response whose frames the egress never took (responder disabled
       in between, a disabled port, saturating strict traffic) kept the
       responder busy for good.
     - medium
     - A response not sent whole within 2^20 cycles of its request is
       abandoned and counted in ``PD_BUSY``. Clearing the responder enable
       abandons it without a count.
     - ``pdelay.test_responder_abandon`` (unit bench only, because
       2^20 cycles of the whole block would take several minutes)
   * - P5
     - With the editor delay the plan's budget figures gave 436 cycles for
       a top-class frame, and the commit hold that the plan proposed would
       insert idle cycles into a rate-matched egress.
     - medium
     - No hold. The worst case on the built scheduler, with D = 5, is in the
       top-level datasheet, and 386 cycles are stated to be a 1,522-byte
       frame.
     - ``top_thesis.test_top_class_sweep``, ``top_pdelay.test_top_class_with_pdelay_due``
   * - P6
     - A host two-step master sends one redundant Sync and one Follow_Up for
       both ring ports, whose egress times differ by the queueing at each
       port, so one direction gets a wrong preciseOriginTimestamp.
     - medium
     - Not fixed in this release (known issue). A redundant host frame
       sent only to the ring ports of its port mask would let the master
       send one pair per port.
     - none
   * - P7
     - Syncs from the interlink leave the ring ports without their
       residence in the node.
     - medium
     - Not fixed in this release (known issue). It needs an ingress stamp
       on the interlink and edits of interlink frames at the ring egress.
     - none
   * - P8
     - An HSR-tagged frame to the peer-delay address is forwarded around
       the ring and ignored by the peer-delay engine.
     - low
     - Not fixed in this release (known issue).
     - ``top_pdelay.test_request_acceptance`` checks that such a request is not answered

The review also listed ten places where the specification allowed two
readings (interrupt levels, a capture into a full FIFO with a pop, the
free-running fraction, the ratio an exchange uses, what counts as a replaced
entry, the edges of PPS and capture around a set, the one-step edit and
``TC_CTRL``, the filter restart at reset). Each is now settled in the
interface specification, sections 3.9 to 3.11, 4.9 and 6.

7. Review of the release-3 plan
===============================

The plan of the third release (operating modes with the PRP trailer,
supervision and the node table, the servo and the time-source monitor) was
read independently against the requirements and the release-2 block. The five
findings and the lesser sixth below changed the plan before the design began.
The table gives the test that covers each. The README's known-issues list
carries every test that does not pass on the release RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - An HSR-SAN RedBox with a SAN at line rate in a 16-node ring. The
       copy that returns to the RedBox about 135 of the SAN's frames later
       is stale there and at every node, and stale frames were forwarded,
       so it circulated for good. The same holds for QuadBox and HSR-PRP
       RedBox injections.
     - high
     - A stale frame is neither delivered nor forwarded in any mode, and is
       counted.
     - ``top_redbox_pair.test_long_transit_injection``,
       ``top_quadbox_pair.test_long_transit_injection``,
       ``top_modes.test_san_redbox_ring``, ``top_modes.test_prp_redbox``,
       ``top_modes.test_quadbox``, ``top_modes.test_stale_and_skew_time``,
       ``fwd.test_stale_every_mode``, ``dup_table`` stale cases, the
       duplicate-table Murphi models
   * - T2
     - A PRP source with one counter sends 1 Mfps to others and a GOOSE
       every 40 ms to this node, which sees jumps of 40,000 numbers. They
       read as behind the window, so every other GOOSE was lost. A
       RedBox's shared counter does the same to its SANs.
     - high
     - A number outside the window and not up to 32,767 ahead is new, and
       restarts the window, when the entry has not been refreshed for more
       than ``SKEW_TIME``. Otherwise it is stale.
     - ``top_danp.test_sparse_source_and_late_copy``,
       ``top_redbox_pair.test_shared_counter_sparse_source``,
       ``top_modes.test_stale_and_skew_time``, ``dup_table`` skew-time
       cases, the duplicate-table Murphi models
   * - T3
     - Cold start with the grandmaster 1.7 x 10^9 s ahead, one ring
       direction down and the PPS enabled. The PPS offset lies within
       0.5 s, so the two sources never agreed and the clock stayed in
       FREE_RUN. With three sources every cold start rejected the PPS.
     - high
     - The PPS votes on sub-second phase only. Ring offsets enter the vote
       relative to the whole second of a ring source, and the whole seconds
       of the offset used always come from a ring source.
     - ``top_servo.test_lock_cold_start_pps_and_one_ring``,
       ``top_servo.test_lock_cold_start_three_sources``
   * - T4
     - A remote DANP with swapped cables. Each copy carried the wrong LAN
       identifier, both skipped duplicate discard and every frame reached
       the interlink twice. In HSR-PRP RedBox mode both RedBoxes renumbered
       them.
     - medium
     - Wrong-LAN frames are counted and still discarded by source and
       sequence number. A RedBox keeps the trailer's sequence number
       whatever its LAN identifier. Only a bad suffix or size means no
       trailer.
     - ``top_danp.test_swapped_lan_identifiers``, ``top_modes.test_prp_redbox``,
       ``fwd.test_redbox_prp_interlink``,
       ``top_redbox_pair.test_swapped_lan_identifiers``
   * - T5
     - The grandmaster returned after the holdover limit. No transition
       left UNSYNCHRONIZED, so the PPS stayed off until firmware toggled the
       servo.
     - medium
     - UNSYNCHRONIZED goes to LOCKING on an offset, stepping first if it is
       beyond the step threshold.
     - ``top_servo.test_holdover_limit_stops_pps``, ``top_servo.test_grandmaster_loss``
   * - T6
     - In QuadBox mode untagged interlink frames are dropped, and
       supervision and host frames were to follow the interlink rule, so a
       QuadBox sent neither.
     - medium
     - Redundant host frames and supervision frames take the DANH path in
       every HSR mode and the DANP path in DANP.
     - ``top_supervision.test_frames_every_mode``,
       ``top_quadbox_pair.test_supervision_both_halves``,
       ``fwd.test_host_and_supervision_every_mode``

Writing the release-3 specification settled the points below, which the
plan left open. Each is stated in the interface specification.

* ``CLOCK_STATE`` stays host-written while the servo is disabled, so the
  release-2 use of the PPS gate by host firmware still works, and follows
  the servo while it is enabled.
* The skew time counts in the duplicate table's aging unit of 2^16 cycles,
  and 0 disables the restart.
* A sample is held as whole seconds and a remainder, so a ring offset of
  up to 2^31 seconds steps the clock exactly while the vote and the PI
  servo work on 64-bit values.
* A PTP frame delivered to the interlink in HSR-PRP RedBox mode gets no
  trailer, because each PRP LAN is a PTP path of its own.

8. Amendments after the release-3 RTL
=====================================

A reading of the release-3 RTL and its known issues found five places where
the block did less than the requirements ask, and one reset value that left
a RedBox unusable. The plan was amended for each. The failing case, the fix
and the test of each are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - U1
     - Ring A's path exactly one second ahead, ring B and the PPS right, the
       clock LOCKED. Ring A's whole seconds were the reference, so B was
       rejected, the PPS agreed with A in phase and the clock stepped one
       second to follow the bad source.
     - high
     - When A and B take part and disagree on whole seconds, the PPS never
       settles it. In LOCKED and HOLDOVER the ring source within half a
       second of the local clock is used and the other rejected. In every
       other state the round has no majority. A step seen alike on both
       rings still steps.
     - ``top_servo.test_ring_a_second_off_while_locked``,
       ``test_rings_a_second_apart_while_locking``,
       ``test_holdover_second_off_on_return``,
       ``test_one_second_step_alike_on_both_rings``, and the ``servo``
       whole-second cases and cover points
   * - U2
     - QuadBox pair with crossing traffic, every interlink frame meeting the
       other QuadBox's ring copy of its number in flight. One deferred
       interlink frame stopped the LOOKUP of every later one until the ring
       copy ended, and the interlink took 97.9 % of the offered 64-byte rate.
     - high
     - Up to four interlink frames wait on settlements at once, settled in any
       order, with decisions in frame order. The table keeps a deferral
       register for each and records frames settled to be sent in
       settlement order.
     - ``top_quadbox_pair.test_interlink_held_out_of_order`` and its run
       with the long copy bad, ``fwd.test_interlink_deferrals_every_order``,
       ``dup_table.deferrals_settled_in_every_order``, the duplicate-table
       Murphi models (Duplicate-table datasheet, section 10).
       ``top_quadbox_pair.test_interlink_deferrals_at_line_rate`` fails at
       92.8 % of the offered 64-byte rate while the forwarded copies fill
       both ring egresses (README known issues)
   * - U3
     - DANP at the 64-byte frame rate with verdicts 12 to 17 cycles after the
       request. A LAN frame's LOOKUP waited for its own end and for the
       previous frame's fate, the four frame slots filled, and a header that
       met full slots was lost.
     - high
     - A LAN frame's LOOKUP is issued at its end with its FCS result and is
       final at issue (``lk_final``). A slot is held from header to decision
       only, and the next LOOKUP of the port follows the verdict.
     - ``fwd.test_danp_line_rate_slow_table``,
       ``fwd.test_danp_lookups_behind_held_requests``,
       ``top_danp.test_line_rate_through_aging_walk`` and its long run,
       ``dup_table.danp_final_line_rate``
   * - U4
     - Minimum-size supervision frames on both ports with interlink learning
       at full rate. A learn offer that met the node table busy was
       dropped, 300 of 560 in the measured case.
     - medium
     - A learn offer waits in a register until granted, and an offer of the
       same MAC merges with it.
     - ``top_supervision.test_learning_at_full_load``,
       ``supervision.test_learn_worst_case``, ``test_learn_merge``
   * - U5
     - Two copies of one number arriving on two requesters a few cycles
       apart. The specification fixed no order, so the RedBox pair model
       judged them in one order and the block in the other.
     - medium
     - The interface specification states when each request reaches the
       table (section 3.5) and the window within which two requesters'
       copies may be judged in either order (section 6.1, 9 cycles after a
       ring request, 5 in DANP, 85 after an interlink request). A checker
       asserts the window.
     - ``top_redbox_pair.test_swapped_lan_identifiers``,
       ``test_top_class_behind_saturation``, the duplicate-table checker
   * - U6
     - An HSR-PRP RedBox left at reset values. ``PRP_CFG`` reset with NetId
       0, the NetId of every DANH tag, so no ring frame reached its LAN.
     - low
     - ``PRP_CFG`` resets with NetId 1.
     - ``top_registers.test_prp_redbox_at_reset_netid``,
       ``top_regmap.test_reset_values``, ``test_c_header``

The work on these amendments found the faults below, which were fixed with
them.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - U7
     - Ring A loses its issue phase to its own COMMIT, ring B's LOOKUP, two
       COMMITs of ring B, a MARK and B's held-back older number, with fates
       one cycle after their verdicts. The verdict came 17 cycles after the
       request against the table's bound of 14.
     - high
     - A ring LOOKUP that has waited 6 cycles is issued first. The ring
       verdict bound is 13 cycles, 9 in DANP.
     - ``dup_smoke.verdict_bound_fast_fates``, the checker's window
       assertion
   * - U8
     - Both copies of every number at ring line rate into the interlink. The
       held copy was discarded only at the next commit, so the frame after
       it was prefetched late and ``m_il`` sent one 64-byte frame every 24
       cycles against 21 arriving. The backlog grew until tail drop.
     - high
     - The interlink and host egresses discard a settled duplicate or a bad
       frame while the current frame streams.
     - ``top_load.test_ring_rate_to_interlink`` (DANH, QuadBox and HSR-PRP
       RedBox, 64 to 1,522 bytes), ``switch.test_stream_egress_line_rate_duplicates``,
       ``frame_edit.test_stream_frame_rate``
   * - U9
     - ``SERVO_CTRL`` bit 0 cleared in the cycles after a round closed and
       before the servo took its result. The result waited in the vote and
       was used at the next enable, where it could step the clock.
     - medium
     - The servo takes and drops results while disabled, and the vote marks
       a round it held across a disable.
     - ``servo`` disable cases, collision table of the interface
       specification, section 6
   * - U10
     - An interlink LOOKUP issued before a sweep restart that deferred after
       it was recorded into the swept table.
     - medium
     - A deferral open at a sweep is settled and never recorded.
     - ``dup_table`` sweep cases 0 to 6 cycles after the deciding fate

9. Review of the amendments
===========================

The amended plan was read independently against the requirements, with only
the requirements and the plan at hand. The findings are listed below with the
outcome of each.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - W1
     - Ring B one second off, the clock LOCKED, A's Follow_Up lost. The round
       closed with B alone, whose seconds stood, so the clock stepped a
       second and then fell to FREE_RUN on rounds without majority. One lost
       Follow_Up cost the lock.
     - high
     - While both ring sources are enabled, a lone ring source whose whole
       seconds are not 0 is rejected in LOCKED and HOLDOVER. The PPS alone
       carries the round, or it counts as missed at the round timer. A true
       step seen through one direction is followed only after
       UNSYNCHRONIZED (README known issues).
     - ``top_servo.test_follow_up_loss_with_ring_b_off``, its run without
       the PPS, ``test_grandmaster_step_on_one_ring``
   * - W2
     - A copy with a corrupted HSR sequence number and a bad FCS moves the
       window at its header LOOKUP, and the intact copy of the other ring
       is judged stale.
     - none
     - Not a fault of the block. A ring LOOKUP writes nothing, and only the
       COMMIT of a good fate records a number (Duplicate-table datasheet,
       section 4).
     - ``top_forwarding.test_flipped_sequence_bit``,
       ``top_modes.test_quadbox_flipped_sequence_bit``
   * - W3
     - Two interlink deferrals on different ports, the first on a long ring
       frame. A deferral not at the head of the queue could lose its
       outcome when the ring port's register is reused.
     - none
     - Not a fault of the block. The table settles each deferral by its own
       generation on the settlement bus, and the forwarding unit latches it
       into its queue entry whatever the entry's place.
     - ``dup_table.deferrals_settled_in_every_order``,
       ``fwd.test_interlink_deferrals_every_order``, the Murphi models
   * - W4
     - DANP with the interlink egress congested. A copy judged new at its
       final LOOKUP is tail-dropped, and the other LAN's copy is already a
       duplicate, so the number is lost.
     - medium
     - Accepted and stated in the interface specification, section 3.14.
       The loss needs a
       tail drop at the interlink egress, which line rate with the fabric
       taking frames never causes. Counted as the tail drop.
     - ``fwd.test_danp_tail_drop_final``
   * - W5
     - DANP with a 1,522-byte frame followed by 64-byte frames. Skew counted
       at frame starts stays within 64 frames while the late copy of ``s``
       ends after the early copy of ``s`` + 64 and is stale.
     - medium
     - The DANP skew bound is counted at the lookups' arrivals (interface
       specification, section 3.14).
     - ``top_danp.test_skew_counted_at_frame_ends``
   * - W6
     - A learn offer waiting at a mode change is granted after the sweep, so
       the SAN is announced as a proxy in the new mode.
     - low
     - The sweep start and a disabled interlink clear the learn register.
     - ``top_supervision.test_offer_across_mode_change``,
       ``test_offer_at_interlink_disable``, ``supervision.test_learn_cleared``

10. Faults found by the release-3 top-level suites
==================================================

Five suites were written from the interface specification and the top's
ports alone, without reading the RTL, and run against the models:
``top_servo_faults``, ``top_mode_faults``, ``top_node_table``,
``top_ptp_modes`` and ``top_mode_load``. Synthesis of every unit at the
final RTL found one more fault. Each fault and weakness is listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - V1
     - DANH with ``SUP_CTRL`` bit 0 set and ``CTRL`` bit 3 clear. The
       supervision frames share the host ingress, whose adapter held its
       ready low while the host port was disabled, so no own frame was sent
       and the node's own one-path check went blind. A frame left stuck
       there was sent after the port was enabled again.
     - high
     - The host enable acts in the host multiplexer at frame boundaries,
       and the host ingress adapter stays enabled.
     - ``top_node_table.test_own_frames_with_host_port_disabled``,
       ``supervision.test_host_mux_host_disabled``, checker assertions
       ``ap_host_disabled`` and ``ap_host_disabled_alone``
   * - V2
     - A two-step Sync forwarded in HSR-SAN RedBox mode, the mode changed to
       QuadBox, then its Follow_Up. The residence entries outlived the
       mode change, so the Follow_Up left corrected by the old Sync's
       residence instead of being dropped as an orphan.
     - medium
     - The mode change's sweep pulse, registered in the switch, frees every
       entry of both ring egresses' residence tables.
     - ``top_ptp_modes.test_mode_change_sweeps_residence_tables``
   * - V3
     - ``tm_phc`` synthesized alone missed 312.5 MHz by 9 ps, from
       ``srv_active`` through the step operand select and the 33-bit adder.
     - low
     - The addend less one and two seconds is formed from the register
       alone and each owner's sums are chosen at the end. Proved equal to
       the earlier RTL.
     - ``make synth-tm_phc``, ``top_phc``, ``phc``
   * - V4
     - Ring B's two-step Sync with its SFD 60 cycles after the close of a
       round in which ring A stepped the clock. It is stamped after the
       step but ends inside the servo's quiet time, so it is dropped and
       that round of B is missed.
     - low
     - Fixed. The quiet time is replaced by a window of 8 cycles after the
       step request, which drops only a Sync stamped before PTP time took
       the step (interface section 3.16.3), and of 4 cycles for a PPS
       capture.
     - ``top_servo_faults.test_sync_just_after_a_step``,
       ``servo.step_stamp_window``
   * - V5
     - Six one-step Syncs of the grandmaster on ring A, 30 cycles apart,
       each with a new sequenceId. The receiver replaces a held record when
       rounds close less than about 250 cycles apart, so one sample is lost.
     - low
     - Fixed for bursts. Closed rounds wait in a queue of four, so up to
       nine Syncs of new sequenceIds on one port are taken whatever their
       spacing. A longer burst still loses samples (README known issues).
     - ``top_servo_faults.test_babbling_ring_a``, ``servo.burst_of_rounds``
   * - V6
     - One ring direction broken, the other a second off, the PPS right.
       Leaving HOLDOVER through LOCKING, the lone-ring rule no longer
       applies, so the wrong second steps the clock.
     - medium
     - Open. The rule of the interface specification, section 3.16, is
       kept as the amendment set it (README known issues).
     - ``top_servo_faults`` README
   * - V7
     - A Sync delivered to the interlink in a RedBox or QuadBox mode. It is
       never edited, so with design review P7 a Sync crossing a RedBox or a
       QuadBox pair carries no residence of either node.
     - medium
     - Open. The interlink carries no egress timestamp in this release
       (README known issues).
     - README known issues, row of the Syncs to the interlink

11. Faults found after the release-3 closure
============================================

A second set of top-level and unit tests was written from the
specification, an audit replaced expected values taken from the block with
values from the models, and the Murphi pipeline model was read against the
Duplicate-table datasheet. The faults they found are listed below.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - V8
     - A ring copy looked up in the cycle of the good fate that drops a
       deferred interlink frame of the same number. The slot of the
       dropped frame still held the number until its settlement, so the
       copy was judged DUP with forward 0 and was not forwarded.
     - medium
     - Fixed. A per-slot flag, set one cycle after the fate, ends the
       hold for every LOOKUP issued in the fate's cycle or later. The
       Murphi pipeline reference had the same rule and was corrected.
     - ``dup_table.ring_copy_forwarded_after_dropping_fate``,
       ``make model``
   * - V9
     - A mode change with frames queued at an egress. Frames waiting for
       the interlink left during the sweep, edited for the new mode, and
       ring copies queued before the disable never left and held their
       cells.
     - high
     - Fixed. From the mode write until ``STATUS`` bit 0 rises every egress
       discards its queued frames and counts them as tail drops, and
       ``STATUS`` bit 0 waits until the buffer has drained (interface
       section 3.12).
     - ``top_release3_gaps.test_queued_interlink_frames_held_through_sweep``,
       ``switch.test_mode_flush_every_egress``
   * - V10
     - The same mode change at line rate. A ring egress that ended its frame
       between the disable and the mode write took the next queued copy off
       unsent without counting it, and a frame that ends after the mode
       write leaves its duplicate-table entry behind, so the other ring's
       copy of that number is judged a duplicate in the new mode.
     - low
     - The first is fixed by the flush of a disabled port (V13). The second
       is open (README known issues).
     - ``top_release3_gaps.test_mode_change_under_traffic_restart``
   * - V11
     - The report adder of the servo, synthesized in the full top, missed
       312.5 MHz by 117 ps. The slot select fanned out through weak cells
       to every bit of the phase operand ahead of a ripple adder.
     - low
     - Fixed. The phase operand is registered, which it may be because
       the multiply before the add takes more than 30 cycles.
     - ``make synth-tm_hsr_engine``, ``servo``, ``top_servo``
   * - V12
     - A class-3 interlink frame and a class-7 redundant host frame ready
       together for idle rings. The egress asked for the interlink frame's
       number before it committed, the host frame became the candidate
       while the number was drawn, and both ring ports sent the higher
       number first, so numbers fell at the first ring port.
     - medium
     - Fixed. An egress keeps its candidate from the number request to its
       commit. A top-class frame queued in those few cycles waits for
       them, inside the latency bound.
     - ``top_forwarding.test_numbers_rise_past_top_class``,
       ``top_targets``
   * - V13
     - A disabled interlink or host port with frames queued for it. The
       stream egresses had no enable, so the frames stayed queued and held
       their cells until the fabric took them, and a disabled ring port
       drained its frames without counting them.
     - medium
     - Fixed. A disabled port finishes its frame and discards the frames
       queued for it, counted as tail drops (interface section 4.3).
     - ``switch.test_disabled_ports_discard_queued_frames``
   * - V14
     - A new-tag frame at an idle ring egress asks for its sequence number,
       and the port is disabled before the grant. The late grant was kept
       with the discarded frame's head cell, so a later new-tag frame that
       reused that cell left that port with the stale number while the
       other port drew a fresh one. Found by a reading of the RTL.
     - high
     - Fixed. A grant that finds the candidate's lock gone is left unused,
       and a checker assertion holds a drawn number only for the locked
       candidate.
     - ``switch.test_seq_head_cell_reused_at_ring_a`` (fails on the RTL
       before the fix), ``switch.test_seq_grant_after_discard``, assertion
       ``a_seq_number_locked``

12. Faults found by verification at the ports
=============================================

The block was verified again at its ports against the interface
specification and the datasheets. The faults below were found there, in the
integration of their fixes, or by building every bound checker into the
top-level suites. Each test named was run on the RTL before its fix and
failed there.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - W1
     - 64 ring frames of 300 to 1,521 bytes at deficit idle count pacing,
       or at 12-byte gaps with the Start in any lane. The bypass chain
       drained at the transmit MAC's slower lane-0 pacing, the head FIFO
       filled, and one inner word a frame was dropped while the frame left
       ring B and the interlink as good.
     - high
     - Fixed. A frame joins a chain only while the bypass read lags the
       write by fewer than 22 words. A word that finds only the last FIFO
       word free is dropped with the rest of the frame's inner words, and
       the frame ends bad.
     - ``top_ring_bursts.test_deficit_idle_burst_lane0``,
       ``test_exact_gap_burst``, ``test_random_lane_mix``,
       ``switch.test_bypass_burst_faster_than_egress``
   * - W2
     - 256 sources 02-00-00-00-0x-0y at line rate, or 1,024 sources made of
       two 5-bit address fields. The byte-wise XOR folds put them into a
       few sets, so up to 1,373 sources were evicted and their later copies
       delivered twice.
     - high
     - Fixed. Each bank's set index is a linear hash of the address from a
       generated table with proved rank on runs and fields of bits, the
       two banks independent (interface section 3.4).
     - ``top_dup_grid`` (4 tests), ``dup_table.grid_sources_line_rate``,
       ``field_layouts_no_eviction``, ``nibble_fields_no_eviction``
   * - W3
     - The 256-cell build at reset values. Four class-7 reservations of 52
       cells left a pool of 27 cells, which can never hold the precharge of
       two maximum frames, so interlink and redundant host frames were never
       admitted.
     - high
     - Fixed. The class-7 reset reservation follows the build (26 cells at
       256). The precharge is stated to add up over the egresses a frame may
       leave by (interface sections 3.3 and 4.5).
     - ``top_ncell256.test_stream_frames_at_reset_values``,
       ``switch_ncell256`` (3 tests)
   * - W4
     - Top-level checker assertions stricter than the specification: no
       PPS pulse ever, no stream output and no ring transmit before
       initialization even for a frame already leaving at a mode write.
     - medium
     - Fixed in the checker. A pulse is allowed while the gate is open, a
       frame already leaving completes, and nothing new starts.
     - ``top_smoke.test_pps_with_gate_open``,
       ``test_il_beat_held_in_sweep``, ``test_ring_frame_ends_in_sweep``,
       ``top_port_rules.test_pps_pulse_with_gate_open``
   * - W5
     - HSR-tagged frames to 01-80-C2-00-00-0E on either ring. The ring
       forwarding took every frame to that address to the host before it
       looked at the tag.
     - medium
     - Fixed. Only an untagged frame to that address goes to the host as a
       peer-delay frame (interface sections 3.1 and 3.10).
     - ``top_port_rules.test_tagged_frames_to_the_peer_delay_address``,
       ``fwd.test_peer_delay_address``
   * - W6
     - Trains started on both rings in one cycle right after reset. The
       last-gap flag of the egress reset to long, so the first chain was
       refused and frames from B took up to 51 cycles.
     - medium
     - Fixed. No gap seen since reset counts as a short one.
     - ``top_ring_bursts.test_first_trains_after_reset``,
       ``switch.test_bypass_trains_from_reset``
   * - W7
     - Ring B disabled across the end of a cut-through frame with host
       frames queued behind it. The egress committed to a frame before the
       registered flush took effect, and the transmit MAC swallowed it
       without a count.
     - high
     - Fixed. A frame taken off its queue before the disable still starts,
       up to 63 cycles later (interface section 4.3). A frame the MAC drops
       counts as a tail drop.
     - ``top_port_rules.test_disable_across_cut_through_end``,
       ``mac_tx.disable_start_hold``
   * - W8
     - A host frame waiting at its first beat when the host port is
       disabled or the mode written. The grant was held, so the frame was
       taken while disabled or inside the sweep.
     - high
     - Fixed. A grant whose first beat was not taken is withdrawn at the
       disable. The switch's late admission grant was then kept for the
       next host frame, which X1 of section 13 mends.
     - ``top_port_rules.test_host_disable_with_frame_waiting``,
       ``test_mode_write_with_host_frame_waiting``,
       ``supervision.test_host_mux_withdrawn``,
       ``top_smoke.test_host_grant_withdrawn``
   * - W9
     - An interlink frame streaming in at a mode write. ``tready`` came
       from the previous cycle's initialization flag and took one beat in
       the write's response cycle.
     - medium
     - Fixed. The registered ready is cleared by the mode-change pulse.
     - ``top_port_rules.test_mode_write_during_interlink_frame``,
       ``axis.test_rx_sweep_inside_frame``,
       ``top_smoke.test_il_ready_at_mode_write``
   * - W10
     - ``BUF_FREE`` in the 256-cell and 512-cell builds. Its two fields were
       joined without widening them to 12 bits.
     - low
     - Fixed.
     - ``top_ncell256.test_buf_free``,
       ``host_regs_ncell256.test_buf_free_small_buffer``
   * - W11
     - A stepping round with ``SERVO_CTRL`` cleared just before the step.
       The step was dropped but counted in ``STEPS``.
     - low
     - Fixed. The step request, its flush and its count are gated alike.
     - ``top_servo_faults.test_disable_while_step_due_in_free_run``,
       ``_in_locking``, ``_in_locked``, ``servo.disable_at_step_request``
   * - W12
     - A suite that left no results file while one of its tests was a
       known issue was reported as known, its assertion lines dropped.
     - medium
     - Fixed. Such a suite fails unless every test is listed, and
       assertion lines always fail it.
     - ``dv/lib/test_check_results.py`` (model self-tests)
   * - W13
     - The port constraints gave each neighbour 40 % of the period but left
       the block 60 %, with no driving cell or load, and paths ran from
       ``rst`` and handshake inputs straight to outputs.
     - medium
     - Fixed. The top's ports keep 40 % with a driving cell, slew and
       load, and the port-to-port paths are registered (Synthesis).
     - ``make synth-tm_hsr_engine``, ``make pnr-large-tm_hsr_engine``
   * - W14
     - With the fixes of W7 and W9 merged, a frame committed to ring B just
       before ``CTRL`` 0 started after the following mode write, the sweep
       ended while a frame was still leaving on ``m_il`` (``BUF_FREE`` 16
       cells short when ``STATUS`` bit 0 rose), and a stream frame open at
       the write completed in the new mode with a number of the old.
     - high
     - Fixed. The transmit hold ends at the mode-change pulse, the sweep
       waits until every egress is idle, and a stream frame open at the
       write ends cut, counted in ``RX`` and ``BAD_PREAMBLE`` (interface
       section 3.12).
     - ``top_smoke.test_il_beat_held_in_sweep``,
       ``mac_tx.sweep_ends_start_hold``,
       ``top_port_rules.test_mode_write_with_host_frame_waiting``,
       ``test_mode_write_during_interlink_frame``
   * - W15
     - Only three top-level suites built the bound checkers. With all of
       them built into every top-level suite, nine assertions fired, each
       a checker rule narrower than the documents.
     - medium
     - Fixed in the checkers. No assertion showed a fault of the block.
     - every ``top_*`` suite with ``dv/checkers/tm_top_chk.f``
   * - W16
     - The full-size top after W2 missed 312.5 MHz by 5 ps from ring B's
       sequence register through the arbiter's compare and the new hash to
       the RAM address.
     - low
     - Fixed. Each requester's source is hashed before the grant.
     - ``make synth-tm_hsr_engine``

13. Faults found after the port-level repairs
=============================================

The repairs of section 12 were checked again at the ports of the top in the
default and the 256-cell builds, with each withdrawal swept cycle by cycle
around the start grant, and the bound checkers were read against the
registers that the host may write while traffic flows (interface
specification, section 4.3). The faults below were found there or in the
integration of their fixes. Unless a row says otherwise, each test named was
run on the RTL, checker or bench before its fix and failed there.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - X1
     - A stream frame waiting at its first beat is withdrawn by a host
       disable, an interlink disable or a mode write. A grant already in
       the switch's registered request stages still arrived, and its
       precharge stayed charged to the shared pool until the port's next
       frame (75 cells for a raw host frame to three egresses). In DANP at
       256 cells the rest of the 81-cell pool was below an interlink
       frame's precharge, so ``s_il_tready`` never rose again.
     - high
     - Fixed. The ingress adapter cancels the request of a withdrawn first
       beat and returns a grant that has reached it. The switch masks a
       pick, charge or grant that meets the cancel and takes the returned
       amount off the precharge, so the pool is whole within 4 cycles of
       the withdrawal (interface section 3.3). No grant is kept for a later
       frame.
     - ``top_withdraw_ncell256.test_host_disable_around_grant``,
       ``test_danp_interlink_after_disable``,
       ``top_withdraw.test_host_disable_around_grant_reserved_pool``,
       ``top_port_rules.test_interlink_disable_around_grant``,
       ``test_mode_write_around_grant``,
       ``test_host_disable_around_grant_with_supervision``,
       ``switch.test_withdraw_every_stage``,
       ``test_withdraw_both_streams``,
       ``axis.test_rx_withdrawn_grant_returned``,
       ``test_rx_no_request_while_owed``, and, written after the fix,
       ``switch.test_withdraw_mix_offered_again``,
       ``test_withdraw_mix_busy_pool``
   * - X2
     - Ring A fills the shared pool behind a stopped interlink, then
       ``QUEUE`` of ring B, class 0, is written with a reservation of 60
       cells. The switch checker bounded the committed cells by the pool in
       every cycle, and a reservation raised above its queue's occupancy
       adds to them at once, so ``a_pool_not_overdrawn`` stopped a legal
       write although the block admitted nothing beyond the pool.
     - medium
     - Fixed in the checker. The committed cells are checked against the
       pool at each ring admission (``a_pool_admit_within``) and each
       precharge grant (``a_pool_precharge_within``), with the pool worked
       out by the checker for the build and for DANP.
     - ``top_registers.test_reserve_over_full_pool``,
       ``test_queue_writes_amber``, ``test_queue_writes_basalt``,
       ``test_queue_writes_cobalt``, ``test_queue_writes_dolomite``,
       ``top_ncell256.test_reserve_over_full_pool``
   * - X3
     - ``MAX_LEN`` lowered while a top-class frame stored under the larger
       value is queued or leaving. The egress checker took the bound of
       ``a_top_class_starts`` from the current value, so a legal write
       could stop it.
     - low
     - Fixed in the checker. The bound uses the largest ``MAX_LEN``
       written since reset.
     - None. Found by reading the checker, and no test places the write.
   * - X4
     - W15 of section 12 did not hold for ``top_dup_grid``,
       ``top_ring_bursts`` and ``top_ncell256``. Their file lists did not
       include ``dv/checkers/tm_top_chk.f``, so no bound checker ran in
       those suites.
     - medium
     - Fixed. The three suites build every bound checker, and no assertion
       fires in them. A model self-test fails when a top-level suite does
       not list ``tm_top_chk.f`` or when that list misses a checker that
       holds a ``bind``.
     - ``dv/lib/test_suite_lists.py``:
       ``test_every_top_suite_builds_the_checkers``,
       ``test_checker_list_names_every_bound_checker``,
       ``test_suite_without_checkers_is_found``,
       ``test_unreadable_config_fails``; suites ``top_dup_grid``,
       ``top_ring_bursts`` and ``top_ncell256``
   * - X5
     - ``CTRL`` 0x20 disables every port, the host egress takes its next
       queued frame off the queue in the following cycle, and the mode is
       written before that frame reaches the pins. The stream egress
       adapters had no sweep input, so the frame started on ``m_host``
       (or ``m_il``) after the accepted mode write, against interface
       section 3.12.
     - medium
     - Fixed. From the cycle after the mode-change pulse until
       initialization is done, each stream egress adapter takes a first
       beat that was not offered before off its queue unsent, with the
       rest of its frame, and a frame so dropped that ends good counts as
       a tail drop of its class.
     - ``axis.test_tx_host_sweep_positions``,
       ``test_tx_interlink_sweep_positions``,
       ``top_port_rules.test_mode_write_around_grant``, proofs
       ``axis_tx_il`` and ``axis_tx_host``
   * - X6
     - ``MAX_LEN`` raised between a stream frame's start grant and its
       first beat. The precharge was sized under the old value and the
       frame's length limit taken from the new one, so a frame longer than
       its precharge was let in and stalled inside itself behind a stopped
       egress once the spare cells ran out.
     - medium
     - Fixed. A ``MAX_LEN`` write withdraws the request or grant of a
       waiting first beat as in X1, and the frame asks again under the new
       value. A frame whose grant is owed has its length limit lowered to a
       smaller new value (top-level datasheet, section 3).
     - ``top_registers.test_max_len_raised_at_grant``,
       ``test_max_len_raised_at_host_grant``,
       ``axis.test_rx_max_len_at_waiting_frame``,
       ``test_rx_max_len_at_owed_frame``
   * - X7
     - Chained start bits on ``s_il`` or ``s_host``: a start bit inside a
       frame that itself still owes its grant. The adapter counted one
       owed grant, so the second grant was taken as stray and returned
       while the switch wrote the last frame with it, and that frame's
       precharge was given back.
     - high
     - Fixed. The adapter counts the grants owed, up to three, and each
       grant pays the oldest frame that owes one.
     - ``axis.test_rx_chained_start_bits``,
       ``top_errors.test_stream_chained_start_bits``, proof ``axis_rx``
   * - X8
     - The full-size top with the withdrawal logic of X1 missed 312.5 MHz
       by 137 ps from ``s_host_tvalid`` to the host adapter's held beat,
       through the selects of a frame cut at a sweep.
     - low
     - Fixed. The held beat is loaded only when a beat is taken and a cut
       is a flag beside it, ``tvalid`` reaches the drop of a withdrawn
       beat through one gate, and the length sums are formed for each
       byte count ahead of ``tlast``. Proved equivalent to the adapter
       before the change.
     - ``make synth-tm_hsr_engine``, ``make synth-tm_axis_rx``, ``axis``
   * - X9
     - The ingress tests of the ``axis`` bench held the start grant high
       in every cycle, which no buffer does, so the adapter dropped and
       returned a stray grant in almost every idle cycle and those tests
       never checked the start handshake.
     - low
     - Fixed in the bench. A model of the buffer grants each request 3 to
       40 cycles later, takes a first beat only with a held grant, and
       checks that every grant is used or returned once (top-level
       datasheet, section 8). An extra grant or a cancel that keeps its
       grant, planted in the model, fails the tests.
     - ``axis.test_rx_first_cycle_after_reset``,
       ``test_rx_random_traffic``, ``test_rx_full_rate``,
       ``test_rx_oversize``, ``test_rx_max_len_writes_inside_frames``,
       ``test_rx_reset_mid_frame``, ``test_rx_disable``,
       ``test_rx_wait_for_init``, ``test_rx_sweep_inside_frame``

14. Timing repairs of units synthesized alone
=============================================

Every unit is also synthesized alone at the slow corner and medium effort,
with the unit port budgets of 40 % of the period on each side (Synthesis,
section 2). Three units missed 312.5 MHz there on paths from their ports,
although the full-size top met. Each was repaired by restructuring the logic
between the late port and its endpoint. No register was added or removed, and
no port, latency or behaviour changed. The old and new RTL of each repair were
proved equal by an equivalence check run outside the repository, and the
review worked the cases of each change by hand and found no difference. The
slacks given are those of the netlist at the unit budget, and every suite
named passed on the repaired RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - Y1
     - ``tm_host_regs`` alone missed by 61.7 ps from the capture FIFO fill
       (``cap_count[6]``) to the read data register. The fill reached it
       through the default branch of the clock register case and then that
       of the slave's own read case, which synthesis built as one
       multiplexer per case item, about 45 levels deep.
     - low
     - Fixed. Each case gives only a hit flag and a value for its own
       registers. The capture and peer-delay values are selected after
       the clock register case, and the sub-block and unit-bus data after
       the slave's own case, in the same priority as before. The unit
       meets with 371.8 ps, on a register-to-register path.
     - ``make synth-tm_host_regs``, ``host_regs``,
       ``host_regs_ncell256``, ``top_registers``, ``top_regmap``,
       ``top_phc``, ``top_smoke``, ``top_cover``, proof ``host_regs``,
       and the flattened old and new unit proved equal at every register
       and output
   * - Y2
     - ``tm_switch`` alone missed by 164.8 ps from an egress ready
       (``m_eg_ready``) to the class queue heads. The ready reached the
       dequeue through the frame end and the commit point, and again
       through the residence table's mark in the same cycle, whose answer
       decides whether a prefetched Follow_Up is an orphan.
     - low
     - Fixed. Each egress forms its dequeue, discard, orphan drop and
       starts once for a cycle in which a last beat leaves and once for a
       cycle in which none does, and the last beat's ready selects between
       the two at the end. The residence table gives its prefetch answer
       without the mark and for the marked entry alone. This met with
       38.1 ps, but left the top's estimate at 2.3 ps on a queue's arrival
       through the register select ``sel_pf`` to the first-beat load, so
       the start, discard and orphan terms are now also formed for each
       prefetch register and ``sel_pf`` selects last. The unit meets with
       93.6 ps.
     - ``make synth-tm_switch``, ``switch``, ``switch_ncell256``,
       ``top_smoke``, ``top_forwarding``, ``top_load``, ``top_mix``,
       ``top_charge``, ``top_tc``, ``top_port_rules``, ``top_withdraw``,
       ``top_targets``, ``top_mode_load``, ``top_quadbox_pair`` (its known
       issue aside), proofs ``egress``, ``egress_local`` and ``tc_table``,
       the proof of mutant M46 renewed, and the old and new egress with its
       sub-blocks proved equal for each of the four egresses
   * - Y3
     - ``tm_dup_table`` alone missed by 35.4 ps from a ring sequence number
       (``lk_seq[12]``) to ``lk_ready[0]``, input to output. The grants are
       given in the cycle of the request, and the same-source and
       older-number compares of the two ring requests ran through the
       whole round robin before reaching them.
     - low
     - Fixed. The round robin runs on the requests alone, and a ring port
       held for the other's older number passes its win on, from A to B
       and from B to the interlink side or else to A. The older number is
       found from the top bits and a compare of the low 15 bits. Each
       in-flight register loads its own requester's source and number. The
       unit meets with 35.4 ps.
     - ``make synth-tm_dup_table``, ``dup_table``, ``dup_smoke``, ``fwd``,
       ``top_dup_grid``, ``top_forwarding``, ``top_danp``, ``top_smoke``,
       ``top_review``, proofs ``dup_lookup`` and ``dup_table``, the old
       and new arbiter proved equal at its ports from reset, and the old
       in-flight registers behind the table's select proved equal to the
       new ones

The full-size top with all three repairs meets at medium effort with 67.9 ps
of netlist slack and 12 ps in the layout estimate (Synthesis, section 4),
where runs with one repair at a time had given estimates of 1 ps to 11 ps on
paths the repairs did not touch. The margins of Y2 and Y3 depend on the
exact source text, and variants of the same logic moved them by tens to
hundreds of picoseconds. The output gate of Y3 for ``lk_ready[2]`` also
drives the table's own issue select.
