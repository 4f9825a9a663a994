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
cover properties of ``dv/checkers``. Each suite starts from a random two-state
state as under ``make test`` (``-x-initial unique`` at build and
``+verilator+rand+reset+2`` with the run's seed), and is judged by
``dv/lib/check_results.py`` with the list of known issues. A suite that fails,
crashes, writes no coverage data or runs no test fails the target.

``dv/lib/verilator_sim.sh`` builds one Verilator model per top, file lists and
defines, and every suite with the same three shares it. Its results go to
``build/coverage/run/test/<suite>``. ``dv/lib/coverage_report.py`` then merges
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
traffic.

The supervision points count a grant to each requester of the node table's
arbiter, both supervision updates waiting while a learn is offered, and a
learn that was dropped. An entry break is a sweep visit that raises the
one-path flag of an entry, and an own break the rise of the own flag. A
forget is a sweep visit that frees an entry, and a sweep restart a sweep that
starts again while the table is still being cleared. A proxy frame is
counted at its last beat.

The vote points count the outcome of each round the vote decides. The
transition points follow the clock state table of the interface
specification, section 3.16.4, with the servo enabled, and the two missed
round transitions count only when a missed round causes them. A step in
LOCKING keeps the state and restarts the lock counter. A disable point counts
the servo disabled in one of the four states other than FREE_RUN.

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
``c_sup_grant_a``                    node table serves a supervision update of A                  ``tm_supervision``  ``top_supervision.test_line_rate_updates``
``c_sup_grant_b``                    node table serves a supervision update of B                  ``tm_supervision``  ``top_supervision.test_line_rate_updates``
``c_sup_grant_learn``                node table serves a learn                                    ``tm_supervision``  ``top_supervision.test_line_rate_updates``
``c_sup_grant_host``                 node table serves a host read                                ``tm_supervision``  ``top_supervision.test_line_rate_updates``
``c_sup_grant_walk``                 node table serves the proxy walker                           ``tm_supervision``  ``top_supervision.test_proxy_frames_both_redbox_modes``
``c_sup_grant_sweep``                node table serves a sweep visit                              ``tm_supervision``  ``top_supervision.test_aging_and_return``
``c_sup_collision``                  updates of A and B waiting while a learn is offered          ``tm_supervision``  ``top_supervision.test_line_rate_updates``
``c_sup_learn_drop``                 learn dropped and counted in ``LEARN_DROP``                  ``tm_supervision``  ``top_supervision.test_line_rate_updates``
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
===================================  ===========================================================  ==================  ========================================================

4. Results
==========

The figures below come from the ``make coverage`` run of ``.ci/run`` on a
clean clone of the release-3 RTL on the 8-core machine, 38 suites with eight
at a time. Every suite passed under Verilator except the three listed known
issues. Every unit is above the 90 % threshold in lines and branches, and
all 138 cover points of section 3 were hit in the runs of their suites.
Each top-level test named in section 3 for a release-3 point, and each unit
test of the servo and supervision suites named there, was also run alone on
Verilator and hit its points; the duplicate-table tests
``sparse_source_every_40000``, ``sweep_start_in_traffic`` and
``sweep_start_with_request_waiting`` were not run alone.

The table lists the figures per unit.

==================  ==========  ==========  ======  ===========  ===========  ======
Unit                Lines       Hit         %       Branches     Hit          %
==================  ==========  ==========  ======  ===========  ===========  ======
``tm_axis_rx``      88          88          100.0   50           50           100.0
``tm_axis_tx``      22          22          100.0   12           11           91.7
``tm_common``       33          33          100.0   16           16           100.0
``tm_dup_table``    467         467         100.0   182          180          98.9
``tm_frame_edit``   297         297         100.0   130          128          98.5
``tm_fwd``          389         389         100.0   236          235          99.6
``tm_host_regs``    409         409         100.0   180          180          100.0
``tm_hsr_engine``   4           4           100.0   2            2            100.0
``tm_mac_rx``       176         176         100.0   74           71           95.9
``tm_mac_tx``       179         178         99.4    50           49           98.0
``tm_parser``       161         161         100.0   88           87           98.9
``tm_pdelay``       478         477         99.8    270          270          100.0
``tm_phc``          129         129         100.0   48           48           100.0
``tm_servo``        801         798         99.6    316          312          98.7
``tm_supervision``  367         366         99.7    180          179          99.4
``tm_switch``       1312        1307        99.6    626          618          98.7
``tm_tc_edit``      143         143         100.0   54           54           100.0
total               5455        5444        99.8    2514         2490         99.0
==================  ==========  ==========  ======  ===========  ===========  ======

The lines and branches not hit are listed in ``build/coverage/summary.txt``.
They are arms that no testbench drives, for example the saturation of the
servo's PPS age counter and of its missed-round count.
