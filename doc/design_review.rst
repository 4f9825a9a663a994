.. =============================================================================
.. design_review.rst : faults found in the plan and their fixes
.. =============================================================================

######################
Design review results
######################

1. Method
=========

The plan was reviewed before any design work by reviewers who had no part in
it and were given only the requirements and the plan. They worked concrete
cases through it step by step and recomputed its budgets, and reported only
faults they could show with a failing case. A second reading of the plan
added the cases of section 3. Each fault is listed with its severity, the
fix, and the test or run that covers it. A test that is named but not yet
passing is marked as such, and the known-issues list of the README carries
it.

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
     - Back-to-back 64-byte frames through a busy egress: commit at the last
       beat, wait for a read slot and read, 24 cycles a frame against 21
       arriving, so the queue grows until tail drop.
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
     - ``parser.test_tag_combinations`` (passes: sequenceId checked against
       tshark). The editor belongs to release 2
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
     - ``phc.steps`` (passes: the free-running time is checked every cycle
       across steps). Residence and peer delay belong to release 2

4. Review of the admission redesign
===================================

The two-stage admission of the switch, the per-frame state in RAM, the charge
from the LSDU size and the host admission by class were reviewed in the same
way while they were built, against the requirements, the architecture and
the specification alone. The findings are listed below. Findings 2, 4, 6 and
10 changed the specification (sections 3.3, 3.7 and 3.8 of the interface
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
     - ``top_review.test_short_stream_frames_back_to_back`` (passes, no loss and no hang; a full decision FIFO is not visible at the ports)
