.. =============================================================================
.. mac.rst : ring MAC datasheet
.. =============================================================================

#########
Ring MACs
#########

1. Design
=========

Each ring port has a receive MAC (``tm_mac_rx``) and a transmit MAC
(``tm_mac_tx``) on the 32-bit SDR XGMII of a 10GBASE-R PCS, lane 0 being
bits 7:0 and the first byte on the wire. Both run on ``clk`` with the
synchronous reset ``rst``.

The receive MAC finds the Start in any lane, checks the preamble and SFD,
realigns the frame so that frame byte 0 is in lane 0, checks and strips the
FCS and stamps the frame with its SFD time. It cannot be stalled. The
transmit MAC sends the Start in lane 0, the preamble and SFD, the padded
frame and a regenerated FCS, keeps the 12-byte minimum gap and reports the
egress SFD time of every frame.

Both MACs use the reflected CRC-32 of IEEE 802.3, one byte at a time in a
chain of four for each 32-bit word, so that a frame of any length is
handled in the word that holds its end.

2. Receive MAC
==============

2.1 Ports
---------

The ports of ``tm_mac_rx`` are listed below in their order.

====================  =====  ======  ========================================================
Port                  Dir    Width   Function
====================  =====  ======  ========================================================
``clk``, ``rst``      in     1       clock, synchronous active-high reset
``cfg_enable``        in     1       frames whose Start arrives while low are ignored whole
``cfg_max_len``       in     14      largest frame in bytes, FCS included (64 or more)
``cfg_rx_latency``    in     32      receive PHY latency, unsigned ns in 16.16
``time_bus``          in     96      PHC time of this cycle {sec 48, ns 32, 2^-16 ns 16}
``raw_bus``           in     64      free-running time of this cycle {ns 48, 2^-16 ns 16}
``xgmii_rxd``         in     32      receive data
``xgmii_rxc``         in     4       receive control, one bit a lane
``m_valid``           out    1       stream beat valid
``m_data``            out    32      frame bytes, byte 0 of the beat in bits 7:0
``m_keep``            out    4       1111 except on the last beat (0001, 0011, 0111 or 1111)
``m_sof``, ``m_eof``  out    1       first and last beat
``m_status``          out    5       end status on the last beat, zero on other beats
``m_ts``              out    96      SFD timestamp, valid with ``m_sof`` and held to the next
``m_raw``             out    64      free-running SFD timestamp, as ``m_ts``
``m_max_len``         out    14      ``cfg_max_len`` taken at the Start, valid with ``m_sof`` and held
                                     to the next
``ev_frame``          out    1       one pulse for every frame on the stream, with its last beat
``ev_fcs_err``        out    1       pulse with the last beat of a frame with FCS error
``ev_runt``           out    1       pulse for a runt frame (section 2.4)
``ev_oversize``       out    1       pulse with the last beat of an oversize frame
``ev_bad_preamble``   out    1       pulse for a frame ignored for its preamble or SFD
``ev_xgmii_err``      out    1       pulse for a frame with XGMII error (section 2.4)
====================  =====  ======  ========================================================

2.2 Operation
-------------

A frame begins with a Start character (0xFB with its control bit) in any
lane. The seven bytes after it must be six data bytes of 0x55 and the SFD,
0xD5. The frame bytes follow up to the first Terminate (0xFD with its control
bit), so the frame length L counts the bytes between SFD and Terminate,
including the FCS. The stream carries frame bytes 0 to L-5. The MAC has no
ready input and sends one beat in every cycle from ``m_sof`` to ``m_eof``.
The stream is realigned whatever the Start lane, so the Terminate may sit in
any lane too.

The first beat of a frame whose Start is on ``xgmii_rxd`` in cycle 0 is on
the stream in cycle 6, in every Start lane. The stream runs a fixed 4 bytes
a cycle behind the pins from there on. This is two cycles more than the four
cycles budgeted in the architecture (section 5). The first beat cannot leave
before the MAC has seen frame byte 8, which is on the pins in cycle 4,
because the beat is the last one when the Terminate falls at byte 5 to 8.
``xgmii_rxd``, ``xgmii_rxc`` and ``cfg_enable`` are registered before any
decoding, which adds one cycle, and the output is registered as well, so
cycle 6 is the earliest. The input register keeps the lane decode, the FCS
check and the end status off the pins, because the constraints leave an
input path only 60 % of the clock period.

2.3 Status and events
---------------------

The status bits on the last beat are listed below. A frame with a zero
status is good.

===  ============  ===========================================================================
Bit  Name          Set when
===  ============  ===========================================================================
0    FCS           the CRC over all L bytes does not give the residue 0xDEBB20E3
1    runt          L is below 64 (the FCS is judged as well)
2    oversize      the frame has more than ``cfg_max_len`` bytes (the FCS is not judged)
3    XGMII         a control character other than the end is among frame bytes 0 to
                   ``cfg_max_len`` - 1, or the frame is truncated
4    truncated     a new Start arrived inside the frame
===  ============  ===========================================================================

Every counter event is a one-cycle pulse. ``ev_frame``, ``ev_fcs_err``,
``ev_oversize`` and the frames counted by ``ev_runt`` and ``ev_xgmii_err``
that reach the stream pulse together with the last beat. The frames that
never reach the stream pulse ``ev_runt``, ``ev_xgmii_err`` or
``ev_bad_preamble`` as given in section 2.4.

2.4 Special cases
-----------------

``cfg_max_len`` is sampled in the cycle of the Start, and the frame is
handled wholly with that value, so a write inside a frame applies from the
next frame on. The value is passed on ``m_max_len`` for the forwarding
decision. An oversize frame is ended on the stream after ``cfg_max_len`` - 4
bytes, with the oversize status, and the rest of the wire frame is discarded
up to the next Start.

A Start inside an open frame ends it. The frame ends at the first
Terminate or Start after its SFD, and the Start opens the next frame in the
same cycle. When the old frame has put beats on the stream, its last beat is
the one due in the cycle the new Start is on the pins, with keep 1111 and
the XGMII and truncated bits. If the old Start was in cycle 0 and the new
one is in cycle a, that beat carries frame bytes 4(a-4) to 4(a-4)+3. A new
Start in the cycle of the oversize end or later only opens the next frame.

Frames that end before their first beat are dropped:

* a Terminate within 4 bytes after the SFD (no data byte) counts as a runt
  (``ev_runt``),
* a Start after the SFD and within 3 cycles of the old Start counts as an
  XGMII error (``ev_xgmii_err``),
* a preamble or SFD byte that is not as expected, a control character
  among them included, counts on ``ev_bad_preamble``.

When one word holds several Starts, the highest lane opens the frame and
the lower ones are ignored. ``cfg_enable`` is sampled in the cycle of the
Start. Reset returns the MAC to waiting for a Start, clears the stream
outputs, and drops the open frame without an end on the stream.

2.5 Timestamp
-------------

``m_ts`` is the ``time_bus`` value of the cycle in which the SFD is on
``xgmii_rxd``, plus the SFD lane offset of the table below, minus
``cfg_rx_latency``. The nanoseconds are corrected by one second up or down
so that they stay below 10^9. ``m_raw`` is ``raw_bus`` corrected the same
way, modulo 2^64. The SFD is in the cycle after the Start when the Start is
in lane 0, and in the second cycle after it otherwise.

The lane offsets, 0.8 ns a lane rounded to the nearest 2^-16 ns, are given
below.

=====================  ============  ================
SFD lane (Start lane)  Offset, ns    Offset, 2^-16 ns
=====================  ============  ================
0 (1)                  0             0
1 (2)                  0.8           52,429
2 (3)                  1.6           104,858
3 (0)                  2.4           157,286
=====================  ============  ================

``cfg_rx_latency`` is sampled in the cycle after the Start.

3. Transmit MAC
===============

3.1 Ports
---------

The ports of ``tm_mac_tx`` are listed below in their order.

====================  =====  ======  ========================================================
Port                  Dir    Width   Function
====================  =====  ======  ========================================================
``clk``, ``rst``      in     1       clock, synchronous active-high reset
``cfg_enable``        in     1       frames start while high and for 63 cycles after it falls
``cfg_tx_latency``    in     32      transmit PHY latency, unsigned ns in 16.16
``time_bus``          in     96      PHC time of this cycle
``raw_bus``           in     64      free-running time of this cycle
``s_valid``           in     1       stream beat valid
``s_ready``           out    1       beat taken when high with ``s_valid``
``s_data``            in     32      frame bytes
``s_keep``            in     4       1111 except on the last beat
``s_sof``, ``s_eof``  in     1       first and last beat
``s_status``          in     5       end status on the last beat, non-zero stomps the FCS
``s_tag``             in     10      {local, timestamp request, tag}, taken with the first beat
``xgmii_txd``         out    32      transmit data, registered
``xgmii_txc``         out    4       transmit control, registered
``ts_valid``          out    1       one pulse for every frame sent
``ts_time``           out    96      egress SFD timestamp
``ts_raw``            out    64      free-running egress SFD timestamp
``ts_tag``            out    10      ``s_tag`` of the frame
``ev_frame``          out    1       one pulse for every frame sent, with its Terminate
``ev_underrun``       out    1       pulse when the source failed to deliver a beat
====================  =====  ======  ========================================================

3.2 Operation
-------------

A frame leaves as a Start in lane 0, six bytes of 0x55, the SFD, the frame
bytes padded with zeros to 60, the FCS over the bytes sent, a Terminate and
idles (0x07 with all control bits). Idles are sent when there is nothing to
send and in reset. When ``s_status`` on the last beat is non-zero, the FCS is
sent inverted, which kills a cut-through frame whose ingress failed.

The gap from the byte after the FCS to the next Start is at least 12 bytes,
Terminate included, with no deficit idle count. A frame that is ready when
the gap ends leaves at the first lane-0 position that keeps it, so the gap
is 12 to 15 bytes. The resulting pacing is listed below.

=========================  =============================  ==============
Frame on the wire (bytes)  Gap after it (bytes)           Cycles a frame
=========================  =============================  ==============
64                         12                             21
65                         15                             22
L                          12 + (4 - L mod 4) mod 4       (L + 8 + gap) / 4
=========================  =============================  ==============

3.3 Handshake
-------------

When the MAC is idle and its gap has elapsed, a first beat offered in cycle
t (``s_valid`` and ``s_sof``) puts the Start on ``xgmii_txd`` in cycle t+1.
The MAC holds ``s_ready`` low in cycle t, takes the first beat in cycle t+1
and then one beat in every cycle up to the last. The source must keep
``s_valid`` high in every one of these cycles (an assertion of the bound
checker).

If the source fails to deliver a beat anyway, the MAC sends an /E/ in lane
0 of the next word, a stomped FCS and the Terminate, pulses ``ev_underrun``,
and discards the rest of that frame up to its last beat. A beat offered
without ``s_sof`` while the MAC is idle is taken and discarded.

A frame starts while ``cfg_enable`` is high and in the 63 cycles after it
falls. The switch commits to a frame before its first beat reaches the MAC,
and a frame committed before its port was disabled must be sent, because
nothing else counts it. A frame whose first beat is offered later than that
is taken and discarded whole, with no timestamp. A frame already started is
always sent to its end. Reset drops the frame being sent and the transmit data return to
idles in the cycle after the reset edge. The gap counts as elapsed after
reset.

3.4 Timestamp
-------------

``ts_time`` is the ``time_bus`` value of the cycle in which the SFD word is
on ``xgmii_txd``, plus 2.4 ns (157,286 in 2^-16 ns, lane 3), plus
``cfg_tx_latency``, corrected into the next second when the nanoseconds reach
10^9. ``ts_raw`` is corrected the same way, modulo 2^64. ``cfg_tx_latency``
is sampled in the cycle of the SFD.

Every frame the MAC starts is reported once with ``ts_valid``, an underrun
frame included. The report comes exactly 3 cycles after the cycle in which
the MAC takes the frame's first beat, which is also the cycle in which the
Start is on ``xgmii_txd``. The SFD follows one cycle later, so the report
is 2 cycles behind the SFD. This latency is fixed because the
transparent-clock editor in front of the MAC plans its correction add
around it (Transparent-clock editor, section 3). The second rollover is
therefore formed beside the sum instead of in a stage of its own. The offset
less one second is kept in a register, and the seconds plus one are taken
with the SFD, so the rollover only selects. ``ts_time``, ``ts_raw`` and
``ts_tag`` hold their values from one report to the next, which the editor
relies on when its add falls after the report cycle.

The tag is passed through unchanged. The local bit marks frames of the
peer-delay engine, whose reports go to that engine rather than to the
transmit timestamp FIFO.

4. Verification
===============

The suites below run on the simulator from a random two-state initial state
with the bound checkers of ``dv/checkers``. Expected frames come from a
reference model of section 2 (receive) and from zlib's CRC-32 and the rules
of section 3 (transmit). Timestamps are checked exactly against the model.

The 8 tests of ``mac_rx`` and the 8 of ``mac_tx`` are listed below. The
``mac_tx`` tests that check timestamps (``lengths_and_gaps``,
``timestamp_second_carry`` and ``latency_and_backpressure``) also check that
each report comes 3 cycles after its frame's first beat is taken.

=========================================  ============================================================
Test                                       Content
=========================================  ============================================================
``mac_rx.lanes_and_sizes``                 every Start lane with 64 to 1,522 bytes (every Terminate
                                           lane) at the minimum gap
``mac_rx.runts_and_oversize``              runts, frames too short to reach the stream and every
                                           length around ``cfg_max_len``
``mac_rx.errors_mid_frame``                /E/ and other control characters in frames, bad FCS, bad
                                           preamble and SFD, Start inside a frame
``mac_rx.random_traffic``                  random lanes, sizes, gaps and faults with the enable
                                           toggled at random
``mac_rx.max_len_writes_inside_frames``    ``cfg_max_len`` moved across a frame's length from 2
                                           cycles before its Start to its end
``mac_rx.timestamps``                      second rollover during a frame, PHY latency above the
                                           nanoseconds, every SFD lane
``mac_rx.reset_mid_frame``                 reset inside a frame, then a Start in the first cycle
                                           after it
``mac_rx.cocotbext_source``                back-to-back frames from the cocotbext-eth XGMII source,
                                           checked against their scapy payloads
``mac_tx.lengths_and_gaps``                every length modulo 4, padding below 60 bytes,
                                           back-to-back frames at the minimum pacing, timestamps
``mac_tx.timestamp_second_carry``          an egress latency that carries every frame's timestamp
                                           into the next second
``mac_tx.stomp_and_status``                a non-zero status on the last beat sends the inverted FCS,
                                           padded frames included
``mac_tx.latency_and_backpressure``        Start 1 cycle after a frame is offered to an idle MAC,
                                           source gaps and ready low in the gap
``mac_tx.underrun_defence``                an underrunning source gets /E/, a stomped FCS and
                                           ``ev_underrun``, and the next frame is clean
``mac_tx.reset_and_disable``               reset inside a frame, a frame in the first cycle after it,
                                           frames dropped once the enable has been low for the hold
``mac_tx.disable_start_hold``              frames offered 0, 20 and 62 cycles after the enable falls
                                           are sent, 63 and 93 cycles after are dropped, a frame
                                           behind one leaving at the fall is sent
``mac_tx.cocotbext_sink``                  frames decoded with a good FCS by the cocotbext-eth XGMII
                                           sink
``mac_tx.underrun_every_position``         underrun at the first, a middle, the pad boundary and the
                                           last beat, each followed by a clean frame
=========================================  ============================================================

The figures measured by these tests are the receive latency of 6 cycles, the
transmit Start 1 cycle after an offered frame, ``ts_valid`` 3 cycles after
the first beat is taken and a 21-cycle period for back-to-back 64-byte
frames.

Synthesis at the ASAP7 slow corner, with 40 % of the period given to the
logic outside every port, meets the 3.2 ns clock for both MACs alone and in
the top. The figures are listed in Synthesis, section 3. Both MACs were laid
out and proved equal to their RTL (Layout, section 4.2), and those layouts
stand as final (Layout, section 4.1).
