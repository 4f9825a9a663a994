.. =============================================================================
.. servo.rst : servo and time-source monitor datasheet
.. =============================================================================

#################################
Servo and time-source monitor
#################################

1. Design
=========

``tm_servo`` disciplines PTP time to one grandmaster seen through ring port A,
through ring port B and through an external PPS, as the interface
specification, section 3.16, defines it. It snoops both receive streams after
the receive MAC, takes the ``pps_in`` captures of ``tm_phc``, votes the
samples of each round, runs the PI servo and the clock state machine, and
drives the addend and step ports of ``tm_phc``. Its registers occupy 0800 to
08FF of the map.

The unit is split by function as listed below.

===================  =======================================================================
Module               Function
===================  =======================================================================
``tm_servo_rx``      Sync and Follow_Up receiver of one ring port, pending two-step Sync
``tm_servo_sample``  correction sum, range checks, whole seconds and phase, PPS phase
``tm_servo_round``   round collection, round wait, PPS sample age
``tm_servo_vote``    relative values, pair agreement, whole-second tie-break, 2F+1 vote
``tm_servo_pi``      step decision and amount, PI update, round report
``tm_servo_mul``     serial signed shift-add multiplier
``tm_servo_add``     two-stage split adder for operands wider than 40 bits
``tm_servo_state``   clock state, round timer, holdover timer, addend to the PHC
``tm_servo_regs``    configuration and report registers
===================  =======================================================================

Samples flow in one direction with a valid and ready handshake between the
stages. Each receiver holds one finished sample record. The sample arithmetic
works on one record at a time, with A and B taking turns. The round collector
queues closed rounds for the vote, and the vote hands its result to the servo.
A stage that is busy holds the one before it, so no sample is reordered. The
servo needs about 285 cycles for a round, so rounds that close faster wait in
a queue of four. A burst of up to nine Syncs of new sequenceIds on one port,
faster than one per 285 cycles, is therefore voted in full. The nine places
are one round in the servo, one in the vote, four queued, the open round, one
sample in the arithmetic and one record in the receiver. A longer burst fills
every stage, and the receiver then replaces a held record that has not been
taken when a newer one finishes, so that sample is lost without a count.

All arithmetic is in 2^-16 ns. No carry chain is longer than about 40 bits in
one cycle. Wider sums go through ``tm_servo_add``, which adds the low half in
one cycle and the high half in the next. Every step against a whole or half
second works on the nanosecond part alone, because those constants have zero
fraction bits. Products come from one serial multiplier that adds the 20-bit
operand (a gain mantissa or whole seconds) once for each of the 47 bits of the
other operand (an offset or one second), so a product takes 48 cycles.

2. Ports
========

The ports of ``tm_servo`` are listed below. Every output to the PHC and every
event output is driven from registers. ``srv_step_valid`` is a register gated
by ``SERVO_CTRL`` bit 0, so a disable in the cycle of a step drops it.

==========================  =====  =====  ===============================================================
Port                        Dir    Width  Function
==========================  =====  =====  ===============================================================
``clk``, ``rst``            in     1      clock, synchronous active-high reset
``reg_wr_valid``            in     1      register write strobe, one cycle
``reg_wr_addr``             in     16     byte address, low two bits ignored
``reg_wr_data``             in     32     write data
``reg_wr_strb``             in     4      byte enables
``reg_rd_valid``            in     1      read offer
``reg_rd_addr``             in     16     read address
``reg_rd_hit``              out    1      address within 0800 to 08FF, same cycle
``reg_rd_data``             out    32     read data, same cycle, 0 for an undefined address
``rx_valid``                in     2      receive beat of ring A (bit 0) and ring B (bit 1)
``rx_data``                 in     64     32 bits per port, byte 0 of a frame in bits 7:0
``rx_keep``                 in     8      4 bits per port
``rx_sof``, ``rx_eof``      in     2      first and last beat of a frame
``rx_status``               in     10     5 bits per port, end status on the last beat
``rx_ts``                   in     192    SFD time in PTP time per port, valid on the first beat
``pd_delay``                in     64     ``PD_DELAY`` of each ring port, signed, 2^-8 ns
``asym``                    in     64     ``ASYM`` of each ring port, signed, 2^-16 ns
``cfg_nominal_addend``      in     40     ``PHC_ADDEND_NS`` and ``PHC_ADDEND_FRAC``
``pps_cap_valid``           in     1      a ``pps_in`` capture entering its FIFO
``pps_cap_time``            in     96     its PTP time, only nanoseconds and fraction are read
``srv_active``              out    1      ``SERVO_CTRL`` bit 0, one cycle later
``srv_addend``              out    40     addend while active
``srv_step_valid``          out    1      one-cycle step request
``srv_step_sec``            out    32     signed seconds of the step
``srv_step_ns``             out    32     nanoseconds of the step, below 10^9
``clock_state``             out    2      PPS gate code: LOCKED 1, HOLDOVER 2, UNSYNCHRONIZED 3, else 0
``state``                   out    3      ``SERVO_STATE``
``ev_count``                out    14     one-cycle pulse of servo counter k at bit k (interface specification, section 4.15)
``ev_reject``               out    1      a source rejected or a round without majority
``ev_state_change``         out    1      the state changed in the cycle before
==========================  =====  =====  ===============================================================

3. Receivers
============

Each receiver walks the header by beat. The EtherType in bytes 12 and 13 is
0x88F7, or 0x8100 followed by 0x88F7 or 0x892F, or 0x892F, and the HSR tag
is followed by 0x88F7. Without an HSR tag the PTP message starts in lane 2,
so its words are realigned from the upper half of one beat and the lower
half of the next, and every field is taken at a fixed word of the message.
versionPTP, the messageLength of at least 44, domainNumber and both halves
of clockIdentity are checked as their words pass. The frame is used in the
cycle after its last beat if it ended with a zero status and its eleventh
message word, the nanoseconds of the timestamp, arrived whole.

A two-step Sync is held as the pending Sync with its t2, correctionField and
sequenceId. A matching Follow_Up, or a one-step Sync at once, writes a
sample record. A receiver takes a frame only if the servo and its own source
are enabled at the frame's first beat and still are at its end, and a
disable clears its pending Sync and held record.

4. Samples
==========

The sample arithmetic forms C = cS + cF + ``PD_DELAY`` x 2^8 + ``ASYM`` and
t2 - T - C as whole seconds (t2 seconds minus T seconds) and a remainder (the
nanosecond difference with t2's fraction, minus C). The remainder is brought
into 0 to 10^9 x 2^16 by adding or subtracting one second per cycle, at most
six times, with the seconds following. Out-of-range samples pulse ``ev_count``
bit 13 and go no further. The phase and the whole second W of the interface
specification, section 3.16.1, are then passed to the round collector. A ring
sample reaches the round collector 14 cycles after the last beat of its frame
reaches the servo, one cycle more for each normalization step, and counts in
``SAMPLES`` in the cycle it is handed over. A step request before that cycle
drops it without a count, as the interface specification, section 3.16.3,
gives.

A PPS capture becomes a phase in three cycles. The captured nanoseconds
select whether one second is subtracted, and ``PPS_DELAY`` is subtracted on
the nanosecond part. ``tm_phc`` passes each ``pps_in`` capture as it enters
the capture FIFO. An edge lost to a full FIFO is no capture and gives no PPS
sample, so the host must keep reading ``EVT_FRAC`` of ``pps_in`` while the
PPS source is enabled.

5. Rounds and vote
==================

The round collector opens a round with the first ring sample and closes it
once every enabled ring port has given its sample of that sequenceId, when a
sample of another sequenceId arrives (which then opens the next round), or
``ROUND_WAIT`` cycles after it opened. With only one ring source enabled a
round therefore closes in the cycle after it opens. A second sample of the
same sequenceId from one port is ignored, and the round keeps the first. The
PPS sample takes part when it is no older than ``PPS_AGE`` cycles at the
close. The collector takes a ring sample only while its queue of closed
rounds has room, so a sample that closes a round never waits inside the
collector. The queue hands its oldest round to the vote whenever the vote is
idle, and a round that closes with the queue empty reaches the vote in the
next cycle. A round held in the queue in any cycle with the servo disabled is
marked as the vote marks it (section 6), and a step empties the queue.

The vote forms the relative values, the three pair differences and their floor
means. Two sources agree when the threshold minus their difference and the
threshold plus their difference are both non-negative. A ring port more than
one second from the reference is placed at plus or minus 2^48 rather than
2^62. Both are farther than any ``VOTE_THRESHOLD`` from every other value, so
every outcome is the one of the interface specification, section 3.16.2. The
median of three is chosen from the signs of the pair differences. A vote takes
9 cycles.

Before its decision the vote waits until the servo has reported the round
before, and it then takes the clock state from the PPS gate code, which
``tm_servo_state`` drives from a register. The state it reads therefore holds
the outcome of every earlier round, as section 3.16.2 of the specification
requires. Only a round that closes within about 285 cycles of the one before
waits.

When A and B both take part, their whole seconds differ and their pair does
not agree, the table of the specification is not applied to the three sources.
In LOCKED or HOLDOVER with exactly one of W_A and W_B equal to 0, the other
ring source is taken out and counted as rejected, the reference whole second
becomes 0, and the relative values and pair stages run once more with the kept
ring source at its own phase. That pass adds 7 cycles, after which the kept
source and the PPS are voted as two sources, or the kept source alone is not
voted. In every other case the round has no majority.

A round in which only one ring source takes part is judged with the same
reading of the state. In LOCKED or HOLDOVER, with both ring sources enabled
in ``SERVO_CTRL``, a lone ring source whose W is not 0 is taken out and
counted as rejected, and the reference whole second becomes 0. The PPS, if
it takes part, is then the one source and is not voted. Otherwise no source
is left and the round uses no offset, so the round timer counts it as missed.
No second pass is needed, because the PPS value does not depend on the
reference.

The outcomes of the vote are listed below, with the code that the checker
and the cover points read.

====  ===================  ==========================================================
Code  Outcome              Sources
====  ===================  ==========================================================
0     one                  one source, the kept ring source alone after a tie-break,
                           or the PPS alone or no source after a lone ring source is
                           taken out
1     two agree            two sources, or the kept ring source and the PPS, agree
2     two split            the same two without majority
3     three median         two or three pairs agree
4     three reject         exactly one pair agrees
5     three split          no pair agrees
6     whole split          A and B apart in whole seconds with no tie-break
====  ===================  ==========================================================

6. Servo and clock state
========================

The servo takes the vote's result, forms O_used, its magnitude and the three
threshold comparisons, and either steps or runs the PI update. A step takes
about 20 cycles from the round's close to ``srv_step_valid``. A PI round takes
two products and about 125 cycles from the round's close until the new addend
is on ``srv_addend``, inside the 200 cycles of the interface specification,
section 3.16.3. Gain terms beyond plus or minus 2^42 are clamped before they
meet the integral and the nominal addend. The result is the same because those
sums saturate at 2^39 and 2^40. After the addend, the report multiplies the
whole seconds of A, B and the offset used by one second, adds their phases and
saturates them to 64 bits. All report registers (``SERVO_STATUS``, ``OFFSET``,
``INTEGRAL``, ``ROUND_COUNT``) change in one cycle, about 285 cycles after the
round's close (180 after a step).

A step flushes every stage once, in the cycle of ``srv_step_valid``.
``tm_phc`` shows the step on its time bus 4 cycles later. The receive MAC
stamps a frame with the time bus of the cycle its SFD is on the pins and
hands its first beat to the servo 5 cycles later for a Start in lane 0 and
4 cycles later for the other lanes. A receiver therefore drops a Sync whose
first beat comes up to 8 cycles after the step request, or that is in
progress at it, without a count, as interface specification section 3.16.3
requires. A Sync with its Start in lanes 1 to 3 and its SFD in the first
cycle of the stepped time falls in the same window and is dropped as well.
A Follow_Up is taken as usual and counts as unmatched, because the step
cleared the pending Sync. A ``pps_in`` capture reaches the servo in the
cycle after the one whose time it holds, so one up to 4 cycles after the
request is dropped without a count. These windows assume that
``srv_step_valid``, the time bus, the receive streams and the captures pass
between the servo, ``tm_phc`` and the MACs without further registers, as
they do in the top.

The state machine follows the interface specification, section 3.16.4. The
round timer restarts in the cycle the servo reports a used offset or a step. A
``MISS_LIMIT`` below 2 is stored as 2, so it also reads back as 2. The
holdover timer counts cycles in HOLDOVER in units of 256. The addend to the
PHC is the nominal addend in FREE_RUN, the last PI or step addend in LOCKING
and LOCKED, and N + I clamped to 40 bits in HOLDOVER and UNSYNCHRONIZED. Each
is registered once more before ``srv_addend``.

When ``SERVO_CTRL`` bit 0 is cleared, the state is FREE_RUN in the next cycle,
the receivers, the sample arithmetic and the round collector drop their work,
and the integral is cleared. A round that closed before the disable is still
voted and reported in full, but its step, integral and addend are not applied
and its step is not counted in ``STEPS``. The servo takes the vote's result
while it is disabled too, so no result waits in the vote for the next enable,
and the vote marks a round that it held in any cycle with the servo disabled.
Nothing of a marked round is applied, even when the servo is enabled again
before it takes the round. The report shows the integral of the round's own PI
update, made from the integral as it stood when the servo took the round,
which is 0 once the disable has cleared it.

The outcomes that the interface specification, section 3.16, leaves to the
design are listed below.

===================================================  ======================================================
Case                                                 Outcome
===================================================  ======================================================
a missed round and a used offset in the same cycle   the offset wins, the missed round is not counted
round closed by samples while the servo is busy      queued, voted once the servo has reported the
                                                     round before, then held until the servo takes it
disable after a round's close and before its step    the round is reported (status bit 10 set), the step
                                                     is dropped and not counted
disable after a round's close and before the servo   the round is voted and reported, none of it is
takes it, enabled again at any time                  applied before or after the enable
sample between a stepping round's close and the      counted in ``SAMPLES``, then dropped with the open
step (about 20 cycles)                               round
rounds queued behind a stepping round                dropped with the open round
PPS capture up to 4 cycles after a step request      dropped, not counted
reset                                                every state and register to its reset value
===================================================  ======================================================

7. Verification
===============

The ``servo`` suite drives the receive streams with Sync and Follow_Up frames
built byte by byte, the PPS captures and the register bus, and compares the
unit with a reference of the interface specification, section 3.16, written in
the bench (``dv/tests/servo/servo_ref.py``). The comparison covers every
register of the report, the state and the PPS gate code, the addend, the step
requests, the state transitions and every counter event. The reference works
on whole integers with Python's floor division and floor shifts, and the bench
keeps every timed rule far from its boundary so that the unit's pipeline delay
never decides an outcome. The step window is the exception, because it is
timed from ``srv_step_valid`` as the bench sees it on the port, so its test
places frames and captures on both sides of each boundary. The 24 tests are
listed below, and all of them pass.

==================================  ==================================================================
Test                                Cases
==================================  ==================================================================
``receiver_tags_and_steps``         one-step and two-step, with and without VLAN and HSR tags, on
                                    both ports, link delay and asymmetry, phases at and next to half
                                    a second, corrections of most of a second both ways, one
                                    sequenceId twice on a port (the first is kept)
``receiver_rejects``                bad end status, domain, identity, versionPTP, messageLength, a
                                    cut message, other message types, missing and unmatched
                                    Follow_Ups, a disabled source
``sample_range``                    correction sums at plus and minus one second, whole seconds
                                    beyond 2^31
``vote_outcomes``                   median, rejection of each source, no majority of three and of
                                    two, two agreeing, one source, the PPS alone, a ring port one and
                                    two seconds away, odd pairs for the floor of the mean
``step_stamp_window``               Syncs with a first beat up to 8 cycles after the step request
                                    or in progress at it, and PPS captures up to 4 cycles after
                                    it, dropped without a count and used one cycle later. A
                                    Follow_Up after the step meets no pending Sync
``burst_of_rounds``                 nine one-step Syncs on A back to back in LOCKED, each with a
                                    new sequenceId, close rounds faster than the servo takes
                                    them: nine samples and nine rounds, voted and used in order
``cold_start_whole_seconds``        a grandmaster 1.7 x 10^9 s behind with one ring port and the
                                    PPS, and seconds ahead with all three: no rejection, a step
``whole_second_locked``             LOCKED with A a second ahead, voted while the servo still works
                                    on the round that locked, A a second and five seconds ahead, B
                                    a second behind and ahead, the kept ring against a PPS 4 us
                                    away, and without the PPS: the other ring rejected, no step
``whole_second_holdover``           HOLDOVER with A a second ahead, then B a second behind without
                                    the PPS: the kept ring relocks, no step
``whole_second_no_majority``        A and B a second apart in FREE_RUN and LOCKING, and in LOCKED
                                    with neither W 0, the PPS agreeing with one of them: no majority;
                                    a grandmaster step of 3 s on both rings steps once; W 0 and 1
                                    meeting across the half second agree
``lone_ring_locked``                B a second behind and left out by the tie-break, then A's
                                    Follow_Up lost in four rounds with the PPS and in one without:
                                    B rejected, no step, LOCKED kept; A alone a second ahead
                                    rejected, A alone at W 0 used, and the lone ring's seconds
                                    stepping with only A enabled and in LOCKING
``lone_ring_holdover``              A's Follow_Up lost in every round, B a second behind, no PPS:
                                    B rejected in LOCKED and HOLDOVER, the rounds counted as
                                    missed, and B's seconds stepping once UNSYNCHRONIZED
``step_and_pi``                     steps with nanosecond borrow and carry, PI rounds, integral
                                    saturation both ways, addend clamp, shifts of 40 and 63, a vote
                                    threshold beyond a second
``state_transitions``               every row of the state table, with its interrupt event, and
                                    ``LOCK_COUNT`` 0
``holdover_addend_clamps``          N + I in HOLDOVER clamped at 0 and at 2^40 - 1, with the
                                    integral saturated each way
``miss_limit_floor``                ``MISS_LIMIT`` 0 and 1 read as 2, a Follow_Up lost on both
                                    ports costs one missed round and keeps LOCKED, the second leaves
``follow_up_loss_locked``           a Follow_Up lost once, every other round on A, and once on both,
                                    with the PPS: LOCKED throughout
``disable_mid_run``                 disable between a stepping round's close and its step, and 100
                                    cycles after a PI round's close: reported, no step, FREE_RUN
``disable_before_take``             disable in each cycle from a stepping round's close to the
                                    servo taking it, enabled again after the round or in the next
                                    cycle: reported, no step, FREE_RUN until the next round
``disable_at_step_request``         disable in each cycle from 8 to 31 after a stepping round's
                                    close, from FREE_RUN and from LOCKED: ``STEPS`` equal to the
                                    steps made, FREE_RUN, the round counted either way
``reset_mid_round_and_holdover``    reset between a Sync and its Follow_Up and in HOLDOVER, a
                                    register read and a write in the first cycle after reset
``random_rounds``                   150 rounds with random sources, tags, forms, lost Follow_Ups,
                                    outliers, steps, missed rounds, source enables and gaps inside
                                    frames, checked after every round
``register_access``                 reset values, read-back with byte lanes, ``MISS_LIMIT`` floor,
                                    undefined and read-only addresses, no answer outside the region
``disable_while_locking``           disable in LOCKING before the lock count, enabled again
==================================  ==================================================================

The bound checker ``tm_servo_chk`` asserts the rules below.

* The PPS gate code is LOCKED or HOLDOVER only in those states.
* A first missed round in LOCKED keeps LOCKED, and LOCKED goes to HOLDOVER
  only on a second missed round.
* LOCKED is left only by an unlocking offset, a step, missed rounds or a
  disable.
* ``srv_step_valid`` is a one-cycle pulse while active.
* Every state change is followed by ``ev_state_change``.
* A ring sample is held until taken.
* With A and B apart in whole seconds, the vote decides only while the servo
  is idle. A tie-break is made only when the state in the cycle before was
  LOCKED or HOLDOVER and exactly one of W_A and W_B is 0. It takes out the
  other ring source with a reference of 0 and flags and counts it. A round
  without a tie-break uses no offset and flags every source.
* With one ring source, the source is rejected and counted, with a reference
  of 0 and the PPS alone carrying the offset, exactly when the state in the
  cycle before was LOCKED or HOLDOVER, both ring sources were enabled and its
  W is not 0. Otherwise its seconds are the reference.
* A round held by the vote in a cycle with the servo disabled, or taken while
  the servo is disabled, applies no offset and no step.

The checker also covers every vote outcome and every state transition.
``tm_cover_servo`` has a point for each outcome of the whole-second rule (A
kept, B kept, a tie-break in HOLDOVER, the kept ring and the PPS agreeing and
split, the kept ring alone, no majority outside LOCKED and HOLDOVER and with
neither W 0, and W differing with A and B in agreement). Two more points count
a lone ring source rejected with the PPS and without it, and two a round held
by the vote while the servo is disabled and while it is enabled again before
taking the round.

Run on Verilator (``make cov-servo``), the suite covers 823 of the unit's
826 lines and 325 of its 332 branches, and hits every cover point of the
whole-second rule, of the lone ring source and of a disable while the vote
holds a round. The lines and branches not taken are the default arms of
the vote, sample and servo sequencers, the negative clamp of a gain term, the
saturation of the 32-bit PPS age and round wait counters and of the missed
round count, and a ``ROUND_PERIOD`` of 0.

Four faults put into the RTL by hand (the carry of the floor mean, the
two-step flag bit, the gain shift, the half-second boundary) were each
caught by the suite, and a fault that lagged the gate code by a cycle was
caught by the checker. A vote that decided without waiting for the servo was
caught by ``whole_second_locked``, and a tie-break that kept the wrong ring
source by the same test and by the checker. A vote that used a lone ring
source whatever its seconds was caught by both lone-ring tests and by the
checker. A servo that took the vote's result only while enabled was caught by
``disable_before_take``, and one that ignored the vote's mark by the same
test and by the checker.

Synthesis of the unit alone at the ASAP7 slow corner
(``make synth-tm_servo``) meets the 3.2 ns clock with 27,806 cells and 8,282
registers. The results are listed below. They are estimates before
placement, not sign-off results. No path of the vote, its tie-break, its
lone ring check, the round queue or the receivers' step window is among the
30 worst register paths.

===========================  =======  ====================================================
Measure                      Slack    Worst path
===========================  =======  ====================================================
netlist                      115 ps   ``reg_rd_addr`` through the read mux to ``reg_rd_data``
register to register         436 ps   report slot select into the low half of its split adder
layout estimate              3.8 ps   ``reg_rd_addr`` through the read mux to ``reg_rd_data``
===========================  =======  ====================================================

The read path is combinational from port to port, as the unit register bus
requires, and takes the 40 % input and 40 % output budgets of the port
constraints. In the top both ends are registers of ``tm_host_regs``. The
read word is chosen by address bits 7:2 while the region compare runs beside
it, and an address whose two low bits are not zero is not answered, because
the host clears them.

The read mux and the report slot select are the same logic as before the
lone ring rule and the disable mark, which add three registers elsewhere,
and the round queue, which adds about 660 registers and no adder. Before the
lone ring rule the same three paths had 102 ps, 500 ps and 1 ps, with it
113 ps, 467 ps and 6 ps, and before the round queue 76 ps, 316 ps and
0.2 ps. The layout estimate of
the read path has stayed within a few picoseconds of 0 in every run while its
netlist slack moved by tens of picoseconds, so it shows where synthesis
stopped sizing that path rather than a margin of its logic.
