.. =============================================================================
.. pdelay.rst : peer-delay unit datasheet
.. =============================================================================

##########
Peer delay
##########

1. Design
=========

``tm_pdelay`` is the peer-delay responder and initiator of one ring port. It
snoops the port's receive stream behind ``tm_mac_rx``, sends its own frames
through the local-frame input of the port's egress and measures meanLinkDelay
and neighborRateRatio as the interface specification, section 3.10, defines
them. One instance is placed per ring port, with ``PORT_NUMBER`` 1 on ring A
and 2 on ring B.

The unit is split by function as listed below.

===================  =====================================================================
Module               Function
===================  =====================================================================
``tm_pdelay_rx``     field capture of Pdelay_Req, Pdelay_Resp and Pdelay_Resp_Follow_Up
``tm_pdelay_resp``   responder, one response outstanding, t3 and the one-step correction
``tm_pdelay_init``   request timer, exchange state, judgement of each exchange, events
``tm_pdelay_math``   serial arithmetic sequencer, bounds and both filters
``tm_pdelay_div``    non-restoring divider, 33-bit quotient
``tm_pdelay_mul``    serial signed multiplier, high word of the product
``tm_pdelay_tx``     frame builder and arbiter of the local stream
===================  =====================================================================

The receive capture counts beats from ``s_sof``. A VLAN tag moves the PTP
message by exactly one beat, so every field is taken at a fixed position
counted without the tag. Fields are only captured. A message is passed on,
with the stamps ``s_ts`` and ``s_raw`` of its first beat, in the cycle after
its last beat, and only when the frame ends with a zero status, its
destination, EtherType, versionPTP and messageType match, and all 54 bytes
of the message arrived.

The responder copies the request's fields when the request ends. In
one-step form it hands the builder a correctionField equal to the request's
correctionField minus the request's free-running ingress stamp and asks the
egress to add the free-running egress time (``m_loc_edit``), so the frame
leaves with the request's correctionField plus the turnaround. In two-step
form the Pdelay_Resp asks for an egress report, and the report's ``ts_raw``
gives the turnaround and from it t3 and the follow-up's correctionField.
``ev_answered`` pulses when a request is accepted.

A response that has not left whole 2^20 cycles after its request was
accepted is abandoned with an ``ev_busy`` pulse, and clearing
``cfg_resp_enable`` abandons it without one. A request that ends in the
cycle of the abandonment is accepted. The builder withdraws an abandoned
response whose first beat the egress has not taken and finishes one that
has started.

The initiator's timer starts when ``cfg_init_enable`` rises and marks a
request due every ``cfg_interval`` cycles. Responses and follow-ups are
matched by sequenceId and requestingPortIdentity. The arithmetic starts in
the cycle after the exchange is complete and takes its own copy of the
stamps. It judges both samples against their bounds, pulses ``ev_bound``
for each that fails and keeps the others, and it takes t3prev and t4prev
from a two-step exchange, even one that later turns out double. When
the builder takes the next request, the open exchange is judged: the samples
of a complete exchange enter the filters, and any other exchange counts as
lost or, when discarded as double, as a failure only. A request that falls
due while the arithmetic runs, or in the cycle the exchange completes, waits
for the arithmetic to end.

A restart (rising ``cfg_init_enable``, ``cfg_restart`` or the loss limit)
clears both valid bits, t3prev and t4prev, closes the open exchange, stops
its arithmetic and drops the kept samples. A ``cfg_restart`` pulse in the
cycle the builder takes a request discards the exchange before it and keeps
the new one. Clearing ``cfg_init_enable`` closes the open exchange and drops
its samples the same way without touching the filters. A filter step that
has begun is finished in either case, because its sample has entered.
Several causes in one cycle give one ``ev_restart`` pulse, and a
``cfg_restart`` pulse also restarts and counts while the initiator is
disabled.

The arithmetic unit has one 64-bit adder built as two 32-bit halves, the low
word in the first cycle and the high word with the kept carry in the second.
The divider and the multiplier have their own split adders in the same form.
No adder in the unit is wider than 33 bits. The word adder of the arithmetic
unit is a carry-select adder of two 16-bit halves, and neither the shift by
k nor the seconds limit follows it in the same cycle.

2. Ports
========

The ports of ``tm_pdelay`` are listed below. Every output is registered or
decoded from registers, except ``m_loc_valid`` and the event pulses
``ev_busy``, ``ev_answered``, ``ev_lost`` and ``ev_restart``, which also
depend on ``m_loc_ready``, the received request, ``cfg_resp_enable``,
``cfg_init_enable`` and ``cfg_restart``.

=======================  =====  =====  ===============================================================
Port                     Dir    Width  Function
=======================  =====  =====  ===============================================================
``clk``, ``rst``         in     1      clock, synchronous active-high reset
``cfg_resp_enable``      in     1      ``PD_CTRL`` bit 0, responder enable
``cfg_init_enable``      in     1      ``PD_CTRL`` bit 1, initiator enable
``cfg_resp_one_step``    in     1      ``PD_CTRL`` bit 2, one-step responses
``cfg_avg_depth``        in     4      ``PD_CTRL`` bits 11:8, filter depth k
``cfg_interval``         in     32     ``PD_INTERVAL``, request interval in cycles
``cfg_max_delay``        in     32     ``PD_MAX_DELAY``, signed, 2^-8 ns
``cfg_min_delay``        in     32     ``PD_MIN_DELAY``, signed, 2^-8 ns
``cfg_loss_limit``       in     8      ``PD_LOSS_LIMIT``, 0 never restarts
``cfg_clock_id``         in     64     ``CLOCK_ID``
``cfg_domain``           in     8      ``PTP_CFG`` domainNumber
``cfg_sdo_id``           in     4      ``PTP_CFG`` majorSdoId
``cfg_log_interval``     in     8      ``PTP_CFG`` logMessageInterval of requests
``cfg_own_mac``          in     48     ``OWN_MAC``
``cfg_restart``          in     1      pulse on a write to the port's ``PHY_RX_LAT``, ``PHY_TX_LAT``
                                       or ``ASYM``
``s_valid``              in     1      receive beat (``tm_mac_rx`` output, which cannot be stalled)
``s_data``               in     32     beat data, frame byte 0 in bits 7:0
``s_keep``               in     4      valid bytes of the last beat
``s_sof``, ``s_eof``     in     1      first and last beat
``s_status``             in     5      end status with ``s_eof``
``s_ts``                 in     96     ingress PTP time with ``s_sof``
``s_raw``                in     64     ingress free-running time with ``s_sof``
``m_loc_valid``          out    1      local beat, held until taken, except the first beat of an
                                       abandoned response
``m_loc_ready``          in     1      beat taken
``m_loc_data``           out    32     beat data
``m_loc_keep``           out    4      always 0xF (68 bytes)
``m_loc_sof``            out    1      first beat
``m_loc_eof``            out    1      last beat
``m_loc_tag``            out    8      report tag, held for the frame
``m_loc_ts_req``         out    1      report the egress time (Pdelay_Req, two-step Pdelay_Resp)
``m_loc_edit``           out    1      add the free-running egress time to the correctionField
``ts_valid``             in     1      egress report of a local frame
``ts_tag``               in     8      its tag
``ts_time``              in     96     its PTP time, not used
``ts_raw``               in     64     its free-running time
``link_delay``           out    32     ``PD_DELAY``, signed, 2^-8 ns
``nrr``                  out    32     ``PD_NRR``
``delay_valid``          out    1      ``PD_STATUS`` bit 0
``nrr_valid``            out    1      ``PD_STATUS`` bit 1
``resp_pending``         out    1      ``PD_STATUS`` bit 2
``ev_lost``              out    1      ``PD_LOST`` count pulse
``ev_double``            out    1      ``PD_DOUBLE`` count pulse
``ev_bound``             out    1      ``PD_BOUND`` count pulse
``ev_busy``              out    1      ``PD_BUSY`` count pulse
``ev_restart``           out    1      ``PD_RESTART`` count pulse
``ev_answered``          out    1      ``PD_ANSWERED`` count pulse
=======================  =====  =====  ===============================================================

Each event output pulses for one cycle per count, so the counters of the
interface specification, section 4.14, take them directly.

3. Frames
=========

Every frame is 68 bytes (17 beats) before the FCS, which the MAC appends.
The builder latches the fields and ``CLOCK_ID`` and ``OWN_MAC`` when it
takes a frame, so a register write never splits one. Responder frames go
first when both sides wait. A response withdrawn before its first beat drops
``m_loc_valid`` without a beat having been taken, so an egress that has
already chosen the local input for its next frame waits for the next local
frame. The table below gives the sideband of each
frame.

==========================  ==================  ==============  ==============
Frame                       ``m_loc_tag``       ``ts_req``      ``edit``
==========================  ==================  ==============  ==============
Pdelay_Req                  sequenceId[6:0]     1               0
Pdelay_Resp, two-step       0x80 + seq[6:0]     1               0
Pdelay_Resp_Follow_Up       0x80 + seq[6:0]     0               0
Pdelay_Resp, one-step       0x80 + seq[6:0]     0               1
==========================  ==================  ==============  ==============

A report is taken only while its side waits for one and only with the tag
it expects, so only reports of frames with ``m_loc_ts_req`` set need to be
routed to the unit, although others do no harm. The byte layout is the one
of IEEE 1588-2019, section 13. The fields set by the unit are listed below,
with offsets from the start of the frame.

=======  =====  ==========================================================
Offset   Bytes  Content
=======  =====  ==========================================================
0        6      01-80-C2-00-00-0E
6        6      ``OWN_MAC``
12       2      0x88F7
14       1      majorSdoId and messageType
15       1      versionPTP 2, minorVersionPTP 0
16       2      messageLength 54
18       1      domainNumber
20       2      flags, 0x0200 for a two-step Pdelay_Resp, else 0
22       8      correctionField
34       10     ``CLOCK_ID`` and ``PORT_NUMBER``
44       2      sequenceId
46       1      controlField 5
47       1      logMessageInterval (0x7F in responses)
48       10     origin, requestReceipt or responseOrigin timestamp
58       10     requestingPortIdentity (0 in Pdelay_Req)
=======  =====  ==========================================================

4. Arithmetic
=============

The sequencer runs once per complete exchange, from the cycle after it
completes, and again for a few cycles when the next request enters its
samples. Each 64-bit sum takes two cycles, and the shift of a filter
difference by k takes a third cycle of its own. The seconds difference is
held to -127 to 127 in the first cycle of its multiplication, from the
registered difference. The steps are listed below.

==================================  =======================================  ========
Step                                Operation                                Cycles
==================================  =======================================  ========
turnaround (two-step)               seconds difference, times 10^9 by        26
                                    shift-and-add over its 8 bits, plus the
                                    nanoseconds and both corrections
t3 - t3prev, t4 - t4prev            as above, then one 64-bit difference     28
ratio judgement                     seconds limit, signs, t3prev and t4prev  1
division                            34 non-restoring steps of a 64-bit add   68 to 70
                                    or subtract
t4 - t1 and its judgement           64-bit difference, magnitude up to 2^62  3
multiplication by ``PD_NRR``        32 steps, one multiplier bit each        64 to 66
delay and its bounds                two sums, halving, bound compare         5
ratio filter, at the next request   difference, shift by k, sum              5
delay filter, at the next request   difference, shift by k, sum              5
==================================  =======================================  ========

The divider first checks that t3 - t3prev is less than twice t4 - t4prev,
because a larger ratio would need a 34th quotient bit and is far outside the
bound in any case. Its later steps are non-restoring. Each sum becomes the
remainder, its sign gives the quotient bit and chooses whether the next step
adds or subtracts the divisor, and the quotient equals that of a restoring
divider. No select across the remainder then follows the high-word carry.
The multiplier forms floor((t4 - t1) x ``PD_NRR`` / 2^32), and the delay
adds t4 - t1 to it, which equals floor((t4 - t1) x r / 2^32). The filters
change only when a request enters samples and the arithmetic of the next
exchange cannot start before that has ended, so r is the ratio standing when
the exchange completed, without its own sample.

The delay sample d, in 2^-16 ns, is held to 40 bits. It is compared with
the bounds, in 2^-8 ns, through floor(d / 2^8), and at the upper bound
itself the low eight bits of d must be zero. The delay filter state holds
56 bits, of which ``PD_DELAY`` is bits 55:24, and the ratio filter state
48 bits, of which ``PD_NRR`` is bits 47:16. A first sample after a restart
is loaded in the cycle the request enters it.

The measured span from the start of the arithmetic to its end, counted by
the unit testbench, is listed below. A request that falls due during the
span waits for its end.

======================================================  ==========
Span                                                    Cycles
======================================================  ==========
one-step exchange                                       74
two-step exchange, first after a restart (no ratio)     129
two-step exchange with a ratio sample                   198
entry of one sample into a running filter               6
entry of both samples into running filters              11
======================================================  ==========

A restart or a cleared ``cfg_init_enable`` during an exchange's span stops
it, the divider and the multiplier at once. A response waits at most 2^20
cycles, and the t3 carry into the seconds assumes a turnaround below one
second, which this wait guarantees.

5. Registers served
===================

The unit holds the state behind the peer-delay registers of the interface
specification, section 4.14. ``tm_host_regs`` reads them as listed below.

=================  ==============================================================
Register           Source
=================  ==============================================================
``PD_STATUS``      {``resp_pending``, ``nrr_valid``, ``delay_valid``}
``PD_DELAY``       ``link_delay``, bits 55:24 of the delay filter state
``PD_NRR``         ``nrr``, bits 47:16 of the ratio filter state
``PD_CNT`` 0 to 5  ``ev_lost``, ``ev_double``, ``ev_bound``, ``ev_busy``,
                   ``ev_restart``, ``ev_answered``
=================  ==============================================================

6. Verification
===============

The ``pdelay`` suite drives frames built byte by byte into the snoop port,
with random gaps between beats and chosen stamps, takes the local frames as an
egress would (ready at random before a frame, then every cycle) and answers
the timestamp requests as the MAC does. Every sent frame is written to a pcap
and decoded by tshark, and the fields are checked as the dissector reads them.
One-step responses are decoded after the bench adds the egress time as the
egress editor does. The initiator results are compared with the integer
reference ``dv/tests/pdelay/pdelay_ref.py``, written from the interface
specification, section 3.10, twice per exchange: after the request that enters
the samples of the exchange before it, and after the exchange's own arithmetic
has ended, before anything of it has entered. The comparison covers
``PD_DELAY``, ``PD_NRR``, both valid bits and the lost, double, bound and
restart counts. The long waits of the abandonment test run with the per-cycle
monitor asleep and the event pulses counted by their edges. The tests and
their results in the simulator are listed below.

========================================  ==========================================================  ======
Test                                      Checks                                                      Result
========================================  ==========================================================  ======
``test_responder_two_step``               12 requests, with VLAN and random domain and majorSdoId:    pass
                                          every field, t2, t3 with its seconds carry, follow-up
                                          correction
``test_responder_one_step``               12 requests: every field, correction plus turnaround        pass
``test_responder_busy_and_ignored``       answered counted at the request's end, busy requests,       pass
                                          report with a foreign tag, bad FCS, cut short, HSR tag,
                                          other address, versionPTP 1, other EtherType, Sync, short
                                          message, responder disabled
``test_responder_abandon``                abandoned and counted busy 2^20 cycles after the request    pass
                                          for a lost report and for an egress that never takes the
                                          response, which is withdrawn; enable cleared before the
                                          first beat (withdrawn, no count) and after it (sent whole)
``test_initiator_two_step_depths``        11 exchanges each at k = 0, 3, 8 and 15 with four rate      pass
                                          ratios
``test_initiator_one_step``               one-step neighbour after two-step ones, last ratio kept     pass
``test_initiator_timing``                 first request one interval after the enable, exact          pass
                                          interval, request fields, loss limit
``test_initiator_lost_double_foreign``    lost, double response, double follow-up, foreign port,      pass
                                          foreign clock, foreign sequenceId
``test_initiator_lost_after_sample``      a lost response after two completed exchanges, six times,   pass
                                          with the link delay moved between exchanges: the next
                                          request enters nothing, six losses counted, delay valid
``test_initiator_bounds``                 delay above and below its bounds, ratio out of bound,       pass
                                          200 s step of the neighbour, 128 s turnaround field
``test_initiator_restarts``               restart pulse after an exchange completed and during its    pass
                                          arithmetic, loss limit, disable after a complete exchange,
                                          restart pulse while disabled, enable and pulse in one
                                          cycle
``test_reset_mid_exchange``               reset with a response and an exchange open                  pass
``test_initiator_delay_bounds_exact``     one-step delays at, and one unit of 2^-16 ns past, both     pass
                                          bounds, which are not whole nanoseconds
``test_arithmetic_latency``               spans of section 4                                          pass
========================================  ==========================================================  ======

The reference has its own hand-worked cases in
``dv/tests/pdelay/ref_selfcheck.py``. The bound checker
``dv/checkers/tm_pdelay_chk.sv`` asserts that the local stream never gaps or
restarts inside a frame, holds a beat until it is taken unless it is the
first beat of an abandoned response, and keeps its sideband steady, that
busy is counted only with a response outstanding and a request accepted only
with none or in the cycle of an abandonment, that an abandonment frees the
responder and comes no earlier than 2^20 cycles, that the arithmetic starts
only when idle, and the start, busy, done and cancel protocol of the
divider and the multiplier. A comparison at the upper delay bound through
floor(d / 2^8) alone was seen to fail ``test_initiator_delay_bounds_exact``.

Synthesis of ``tm_pdelay`` at the ASAP7 slow corner meets the 3.2 ns clock
by all three measures. Its cells, registers and slacks are listed in
Synthesis, section 3, and its worst paths in section 4 of that document. Its
layout routed every net, met setup and hold at both corners and was proved
equal to its RTL (Layout, section 4.1).
