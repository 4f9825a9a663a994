.. =============================================================================
.. supervision.rst : supervision unit and host multiplexer datasheet
.. =============================================================================

##########################
Supervision and node table
##########################

1. Design
=========

``tm_supervision`` sends the node's supervision frames, snoops the supervision
frames received on ring ports A and B, and keeps the 256-entry node table of
the interface specification, section 3.15. Its frames leave as redundant host
sends of the supervision class, on an AXI4-Stream master in the ``s_host``
format. They reach the switch through ``tm_host_mux``, a frame-boundary
multiplexer in front of the host ingress adapter. The unit decodes its own
registers (0900 to 0934) on the unit register bus of ``tm_host_regs``, which
counts the unit's event pulses in its 48-bit counters and owns ``IRQ_STATUS``.

The unit is split as listed below.

=================  ======================================================================
Module             Function
=================  ======================================================================
``tm_sup_regs``    registers, ``SUP_TIME`` unit counter, sweep timer
``tm_sup_rx``      snoop of one receive stream, two instances (A at index 0, B at 1)
``tm_sup_table``   node table RAM, arbiter, read-modify-write pipeline, initialization
                   sweep, sweep visits, read window, own-frame records
``tm_sup_tx``      interval timer, proxy walker, frame builder
``tm_sup_pulse``   spreads several counter events of one cycle over successive cycles
``tm_host_mux``    host and supervision frames into the host ingress
=================  ======================================================================

2. Ports
========

The ports of ``tm_supervision`` are listed below. ``reg_rd_hit`` and
``reg_rd_data`` are decoded from registers and the read address in the same
cycle. Every other output comes from a register, except the ``m_sup``
sideband and data, which are selected by the registered beat number.

=======================  =====  =====  ===============================================================
Port                     Dir    Width  Function
=======================  =====  =====  ===============================================================
``clk``, ``rst``         in     1      clock, synchronous active-high reset
``reg_wr_valid``         in     1      one-cycle write strobe
``reg_wr_addr``          in     16     write address, byte offset cleared
``reg_wr_data``          in     32     write data
``reg_wr_strb``          in     4      byte strobes
``reg_rd_valid``         in     1      read offered
``reg_rd_addr``          in     16     read address, byte offset cleared
``reg_rd_hit``           out    1      with ``reg_rd_valid``, the address is one of the 14 registers
                                       0900 to 0934
``reg_rd_data``          out    32     the addressed register, 0 for any other address
``cfg_mode``             in     3      ``CTRL`` mode field
``cfg_own_mac``          in     48     ``OWN_MAC``
``cfg_sup_class``        in     3      ``SPECIAL_CLASS`` bits 6:4
``cfg_il_enable``        in     1      ``CTRL`` bit 2, interlink enable
``sweep_start``          in     1      one-cycle pulse on a mode change
``init_done``            out    1      low during the initialization sweep
``rx_valid``             in     2      receive beat of A (bit 0) and B (bit 1), after the MAC
``rx_data``              in     64     beat data, A in bits 31:0
``rx_keep``              in     8      valid bytes of a last beat
``rx_sof``, ``rx_eof``   in     2      first and last beat
``rx_status``            in     10     end status with ``rx_eof``
``learn_valid``          in     1      learn offer, one cycle
``learn_mac``            in     48     source address of the interlink frame
``m_sup_tdata``          out    32     frame data, byte 0 in bits 7:0
``m_sup_tkeep``          out    4      always 0xF (frames of 28 and 36 bytes)
``m_sup_tlast``          out    1      last beat
``m_sup_tuser``          out    19     host sideband (interface specification, section 2.4)
``m_sup_tvalid``         out    1      beat offered, held until taken
``m_sup_tready``         in     1      beat taken
``ev_count``             out    6      one pulse per count of supervision counter k at bit k
``ev_ring_break``        out    1      ``IRQ_STATUS`` bit 10, with every ``RING_BREAK`` pulse
``ev_node_full``         out    1      ``IRQ_STATUS`` bit 14, with every ``NODE_FULL`` pulse
=======================  =====  =====  ===============================================================

The ports of ``tm_host_mux`` are listed below. Every output is a
multiplexer of the inputs chosen by two registers, so the multiplexer adds no
cycle to the host path. The host port's enable acts here and not in the host
ingress adapter, which the top keeps enabled, so the node sends its
supervision frames while its host port is disabled. A host frame whose first
beat was taken when the port is disabled ends whole, and one that was chosen
but not yet started is withdrawn.

=======================  =====  =====  ===============================================================
Port                     Dir    Width  Function
=======================  =====  =====  ===============================================================
``clk``, ``rst``         in     1      clock, synchronous active-high reset
``cfg_host_enable``      in     1      ``CTRL`` bit 3: while clear, a host frame is not chosen or started
``s_host_t*``            in     ...    host frames: ``tdata`` 32, ``tkeep`` 4, ``tlast``, ``tuser`` 19,
                                       ``tvalid``, with ``s_host_tready`` out
``s_sup_t*``             in     ...    supervision frames, the same set, with ``s_sup_tready`` out
``m_t*``                 out    ...    to the host ingress adapter, the same set, with ``m_tready`` in
=======================  =====  =====  ===============================================================

3. Transmit
===========

While ``SUP_CTRL`` bit 0 is set, a counter of cycles fires every
``SUP_INTERVAL`` cycles and marks an own frame due. The comparison is made
against a copy of ``SUP_INTERVAL`` - 1 registered a cycle behind the
register, so a write takes effect one cycle later. Clearing the bit stops
the counter and drops a due frame that has not started. A frame that has
started is always sent whole.

In the RedBox modes with ``SUP_CTRL`` bits 0 and 2 set, the walker restarts
at entry 0 with every own frame and reads one entry every
floor(``SUP_INTERVAL`` / 256) cycles (at least one) through the table's
maintenance requester. A valid proxy entry marks a proxy frame due with its
MAC, and the walker does not read the next entry while that frame has not
started, so no proxy is skipped when the output stalls. A walk that falls
behind is cut short by the next own frame. A mode change stops the walk and
drops a due proxy frame, because the table it came from is being freed.

The own frame goes first when both are due. A frame takes its fields
(``OWN_MAC``, the destination byte, the TLV type of the mode, the class and
the sequence number) when it starts, so a register write never splits a
frame. The beats are listed below, byte 0 of each word in bits 7:0.

=====  ==========================================  ==========================================
Beat   Own frame (28 bytes)                        Proxy frame (36 bytes)
=====  ==========================================  ==========================================
0      01 15 4E 00                                 same
1      01, ``SUP_CTRL`` bits 15:8, ``OWN_MAC``     same
       bytes 0 and 1
2      ``OWN_MAC`` bytes 2 to 5                    same
3      88 FB, 00 01 (SupPath 0, SupVersion 1)      same
4      SupSequenceNumber, TLV type (23, or 20 in   same
       DANP), length 6
5      announced MAC bytes 0 to 3 (``OWN_MAC``)    announced MAC bytes 0 to 3 (proxy MAC)
6      announced MAC bytes 4 and 5, 00 00 (end)    proxy MAC bytes 4 and 5, 1E 06 (TLV 30)
7                                                  ``OWN_MAC`` bytes 0 to 3
8                                                  ``OWN_MAC`` bytes 4 and 5, 00 00 (end)
=====  ==========================================  ==========================================

``m_sup_tuser`` carries start of frame on beat 0 only, and on every beat
the class from ``cfg_sup_class``, redundant 1, port mask 0, no timestamp
request, tag 0 and bad 0. The transmit path pads the frame to 60 bytes and
inserts the HSR tag or appends the trailer. SupSequenceNumber counts every
frame sent, own and proxy, from 0 after reset. It steps when the last beat
is taken, together with the ``SUP_TX`` pulse, so ``SUP_SEQ`` reads the number
of the next frame.

4. Receive
==========

Each snoop follows the header of a frame from ``rx_sof``. The EtherType is
looked for at byte 12, at byte 16 behind a VLAN tag, and at byte 18 or 22
behind an HSR tag (with or without the VLAN tag). An EtherType of 0x88FB
makes the frame a supervision frame. The payload then starts at byte 14, 18,
20 or 24, and a payload that starts half a word off is realigned by keeping
the upper half of the previous beat. Three payload words are taken in the
beats after the EtherType: SupVersion, the first TLV's type, length and MAC
bytes 0 and 1, and MAC bytes 2 to 5. The third word must be whole, which
the keep of a last beat decides.

In the cycle after the last beat, a supervision frame that ended with a zero
status is judged. It is taken when its destination is 01-15-4E-00-01-xx,
SupVersion is 0 or 1, the TLV is of type 20 or 23 with length 6 and the TLV is
whole. Any other supervision frame counts in ``SUP_MALFORMED``. A frame that
ends with a nonzero status is ignored and counted by neither. A taken frame
whose MAC is ``OWN_MAC`` updates the own-frame record of its port, and any
other taken frame is passed to the node table while ``SUP_CTRL`` bit 1 is set.
``SUP_RX`` counts every taken frame, own frames included.

5. Node table
=============

5.1 Rows
--------

The table is 64 rows of a single-port RAM behind ``tm_ram_sp``, one set a
row, four ways of 83 bits each. The fields of a way are listed below.

=======  =======================================
Bits     Field
=======  =======================================
47:0     MAC
63:48    last seen on A, in ``SUP_TIME`` units
79:64    last seen on B
80       valid
81       proxy
82       one-path flag
=======  =======================================

A row is 332 bits. With ``TM_ASAP7_MACROS`` defined the wrapper maps 64 by
332 bits to two ``fakeram7_64x256`` macros side by side, of which 180 bits
are left unused. Dropping the low six MAC bits, which the set index gives
back, would still leave 308 bits and two macros, so the MAC is kept whole.
The set of a MAC is the exclusive or of its eight 6-bit groups, and a new
entry takes the lowest free way of its set.

5.2 Arbiter and operations
--------------------------

One read-modify-write is served at a time. The requesters in fixed priority
are listed below.

=========  =================================  ================================================
Priority   Requester                          Request held
=========  =================================  ================================================
1          supervision update of A            one waiting register of port A
2          supervision update of B            one waiting register of port B
3          learn                              one waiting register, an offer of its MAC merged
4          host read (``NODE_INDEX`` write)   until served
5          walker read                        until served
6          sweep visit                        until served, never while a visit is in flight
=========  =================================  ================================================

A learn is offered in the RedBox modes only, for a source that is neither a
multicast address nor ``OWN_MAC``, whatever ``SUP_CTRL`` bit 1 says. Every
offer is placed in the learn register and granted from there, so the MAC
reaches the set hash from a register. An offer is taken when the register is
empty, when the register is granted in the same cycle, or when it holds the
same MAC, in which case the two merge into one operation. An offer of another
MAC while the register waits is dropped and counts in ``LEARN_DROP``.

While ``cfg_il_enable`` is low the register is held empty and offers are
ignored without a count, so a learn still waiting when the host disables the
interlink is dropped. The disable drops nothing else. ``sweep_start`` empties
the register together with the other requests (section 5.7). A SAN whose
offer waited in HSR-SAN RedBox mode therefore never reaches the table as a
proxy after a change to HSR-PRP RedBox mode. A learn granted in the cycle the
interlink is disabled still completes.

Every operation takes the four phases below, and the next grant is made in
the write phase of the operation before it.

=======  ======================================================================
Cycle    Phase
=======  ======================================================================
g        grant: the requester's MAC or entry index is registered
g + 1    read: the row of the set is read
g + 2    judge: the four ways are compared with the MAC (hit and free ways), or
         their ages are judged (sweep), or the chosen way is latched (host read,
         walker)
g + 3    write: the new row is written, from the row still on the RAM output and
         the judged results. Host and walker reads do not write. Next grant
=======  ======================================================================

An operation therefore holds the table for 3 cycles. The next operation
reads its row in cycle g + 4, after the row of cycle g + 3 has been written,
so the arbiter keeps a write and a following read of the same set apart and
no forwarding is needed. A supervision frame that ends on the stream in
cycle e is judged in cycle e + 1, waits in its register from cycle e + 2
and is written by cycle e + 7 at the latest if it is not delayed by the
other port.

5.3 Throughput
--------------

The table serves one read-modify-write in 3 cycles (section 5.2). A good frame
on a ring port is at least 64 bytes with its FCS and takes 21 cycles at line
rate, and a 60-byte interlink frame takes 15 cycles on the stream. The worst
mix is minimum supervision frames on both ports, a learn of a new MAC from
every interlink frame, a sweep visit asked for every cycle and host and walker
reads waiting throughout. The keyed requesters then bring 2/21 + 1/15 = 0.162
operations a cycle against the 0.333 that the table serves, so the maintenance
requesters get at least half of the table.

The bounds on waiting are listed below. A request becomes visible in the
cycle after it arrives, and the worst case starts with an operation granted
in its arrival cycle.

============  ============================================  ==============================
Request       Worst case ahead of it                        Longest wait, arrival to grant
============  ============================================  ==============================
update of A   one operation in flight                       3 cycles
update of B   one operation in flight, one update of A      6 cycles
learn         one operation in flight, updates of A and B   9 cycles
sweep visit   one maintenance operation in flight, four     15 cycles
              keyed operations
============  ============================================  ==============================

A learn waits at most 9 cycles because neither port can bring a second update
within 21 cycles of its first, and maintenance ranks below the learn. The
next learn offer comes at least 15 cycles after the one before, so the learn
register is always empty or granted when it arrives, and one register is
enough. It needs no depth beyond one unless interlink frames shorter than
60 bytes come back to back, whose offers can then meet a learn still waiting
and be dropped and counted. Learn grants are therefore at least 15 - 9 + 1 =
7 cycles apart, and grants to A and to B at least 19 and 16 cycles apart, so
no five grants in a row (15 cycles) can all be keyed. A sweep visit follows
its tick within 15 cycles, and the sweep period of ``SUP_SWEEP`` is kept for
any setting of 15 cycles or more. The arbiter never idles while a request
waits.

``test_learn_worst_case`` runs the worst mix for 3,000 cycles: 143 minimum
frames on each port, 200 learns of new MACs every 15 cycles, a sweep visit
asked for every cycle and 77 host reads. Every MAC was stored with its kind,
``LEARN_DROP`` stayed 0, and the longest wait of the read window was 27
cycles. Before the learn register, the same run lost 105 of the 200 learns,
and ``test_line_rate_with_learning`` lost 8 of 32.

5.4 Update rules
----------------

The write phase applies the rules of the interface specification, section
3.15, to the ways. A supervision update that hits sets the port's last-seen
time to ``SUP_TIME`` and clears the proxy bit. A learn that hits a proxy entry
sets both times, and one that hits a ring node writes the row unchanged. A
miss allocates the lowest free way with both times set, as a ring node for an
update and a proxy for a learn, and increments ``NODE_COUNT``. A miss in a
full set writes nothing back changed and pulses ``NODE_FULL`` and
``ev_node_full``.

5.5 Sweep
---------

The sweep timer in ``tm_sup_regs`` ticks every ``SUP_SWEEP`` cycles (0 counts
as 1), and each tick asks for one visit of the next set in set order. A tick
that comes while the visit before is still waiting merges with it. The judge
phase computes both ages of each way, modulo 2^16, and the write phase frees a
way whose ages both exceed ``SUP_FORGET`` (a proxy entry has both times equal)
and updates the one-path flag of each ring node. The flag is set when exactly
one age is at most ``SUP_BREAK``, cleared when both are, and kept otherwise.
``NODE_COUNT`` falls by the number of ways freed.

The own-frame records are judged in the same judge phase while ``SUP_CTRL``
bit 0 is set, by the same rule, into ``SUP_STATUS`` bit 0. A rising edge of
``SUP_CTRL`` bit 0 sets both records to ``SUP_TIME``, and reset and
``sweep_start`` clear them to 0 together with the flag. Own frames update the
records whatever ``SUP_CTRL`` bit 1 says.

Up to five flags can rise in one visit (four ways and the own record). Each
rise is one ``RING_BREAK`` pulse with one ``ev_ring_break`` pulse, given one
a cycle from a 3-bit pending count. The write phases of two visits are at
least four cycles apart, because a visit is not granted while another is in
flight, and the own flag rises only once until it clears, so the count never
exceeds five.

5.6 Read window
---------------

A write of ``NODE_INDEX`` clears ``NODE_INFO`` bit 31 in the next cycle and
asks for a host read of set index[7:2]. The judge phase of that read latches
way index[1:0] into ``NODE_INFO``, ``NODE_MAC_LO`` and ``NODE_SEEN`` and sets
bit 31, unless ``NODE_INDEX`` was written again meanwhile, in which case
another read follows. A host read can wait behind a sweep visit and the keyed
operations of two windows of section 5.3, so it is latched within about 35
cycles of the write, inside the 64 cycles that the specification allows. The
longest wait measured with a sweep visit asked for every cycle was 5 cycles,
and 27 cycles with learns at the interlink rate as well. During the
initialization sweep every entry is being freed, so a read asked for then is
answered at once with a free entry (all fields 0), and a read cut off by
``sweep_start`` is answered the same way.

5.7 Initialization
------------------

Reset and ``sweep_start`` write the 64 rows to zero, one a cycle, with
``init_done`` low, and clear ``NODE_COUNT``, the waiting updates and learn,
the pending sweep visit and the operation in flight. ``init_done`` rises 64
cycles after the reset or the pulse. ``sweep_start`` inside a sweep restarts
it at row 0. While ``init_done`` is low, and in the cycle of ``sweep_start``,
learns and supervision updates are ignored and not counted, because the top
holds the ports then. No grant is made in the cycle of ``sweep_start`` either,
so a request is never taken by an operation that the pulse cancels. The
registers answer from the first cycle after reset, and ``SUP_TIME`` counts
from 0 in that cycle.

6. Host multiplexer
===================

The multiplexer keeps a frame open from the first beat it offers, whether
taken or not, until the last beat is taken, and holds its choice of source
for that whole time, so the source never changes inside a frame. An offered
beat is withdrawn in one case only. When the host port is disabled while a
host frame is chosen and its first beat has not been taken, the choice is
dropped in the cycle the enable falls, ``s_host_tready`` stays low from then
on, and the next boundary is decided afresh. The frame is offered again once
the port is enabled. A ``started`` register records the first beat taken,
so the enable reaches ``s_host_tready`` through one gate. At a frame boundary it takes the source that
waits alone, or, when both wait, the one that did not send the last frame.
A supervision frame therefore waits for at most one host frame and a host
frame for at most one supervision frame. After reset the host goes first.
Data, keep, last, user and valid pass through a 2:1 multiplexer and ready is
steered back, with no register on the beat path.

7. Counter events
=================

``ev_count`` bit k pulses once for each count of supervision counter k of the
interface specification, section 4.16. A and B can end a frame in the same
cycle, so the ``SUP_RX`` and ``SUP_MALFORMED`` events of both ports are spread
over successive cycles by ``tm_sup_pulse``. ``SUP_TX``, ``NODE_FULL`` and
``LEARN_DROP`` come at most once a cycle and pulse one cycle after their
event.

8. Verification
===============

8.1 Unit bench
--------------

The ``supervision`` suite runs ``tm_sup_bench``, which places
``tm_supervision`` behind ``tm_host_mux`` as the top will. The bench drives
both receive streams beat by beat at line rate (21 cycles a 64-byte frame),
learn offers, the register bus and a host source with random gaps, takes the
multiplexer's output with random ready, and counts every event pulse. Its
reference ``dv/tests/supervision/sup_ref.py`` is written from the interface
specification, section 3.15 (set hash, update rules, sweep judgement, frame
layout), and the time reference is the cycle count divided by ``SUP_UNIT``.
Events are placed well inside a time unit so that the reference and the table
agree on the time written. Table contents are compared way by way through the
read window. Sent frames are compared byte for byte with the reference and
decoded by tshark's HSR/PRP supervision dissector, plain and with an HSR tag
inserted or, in DANP, a PRP trailer appended (fields checked: destination,
source, path, version, sequence number, the TLV types in order, the announced
and RedBox MACs, the tag's sequence number or the trailer, no expert message).
The tests and their results in the simulator are listed below.

==========================================  ========================================================  ======
Test                                        Checks                                                    Result
==========================================  ========================================================  ======
``test_registers_first_cycle``              a read and a ``NODE_INDEX`` write in the first cycle      pass
                                            after reset, window answered during the sweep, reset
                                            values, field widths and byte strobes, undefined
                                            addresses
``test_reset_mid_sweep``                    reset inside the initial sweep with the same first-cycle  pass
                                            access, ``sweep_start`` over a filled table and again
                                            inside its sweep, ``sweep_start`` 0 to 3 cycles after a
                                            ``NODE_INDEX`` write: window answered, all free
``test_own_frames_every_mode``              own frames in all five modes: bytes, sideband, tshark,    pass
                                            first frame one interval after the enable, exact
                                            interval, ``SUP_TX``, ``SUP_SEQ``, with backpressure
``test_proxy_frames``                       both RedBox modes: own frame, then one proxy frame per    pass
                                            proxy entry in entry order every interval, a proxy
                                            turned ring node not announced, tshark, backpressure
``test_proxy_walk_pace``                    HSR-SAN RedBox with five proxies early, in the middle     pass
                                            and at the end of the table, over two walks: the proxy
                                            frame of entry i leaves i walker steps of
                                            floor(``SUP_INTERVAL`` / 256) cycles after the own
                                            frame, within 48 cycles, and the own frames are one
                                            interval apart
``test_node_learning``                      80 frames on A and B with every tag layout, both TLV      pass
                                            types and both versions. Frames ended bad ignored, six
                                            malformed kinds counted (another destination among
                                            them), own frames counted and kept out, another
                                            EtherType ignored, table disabled
``test_set_full``                           fifth node of a set from an update and from a learn,      pass
                                            ``NODE_FULL`` and its interrupt pulse twice, a known
                                            node of a full set still updated
``test_learn_rules``                        learn of new, proxy and ring MACs, a proxy turned ring    pass
                                            by a supervision frame, multicast, own and DANH learns
                                            ignored, learns with the table enable clear
``test_learn_collision``                    frames ending together on A and B with a learn at each    pass
                                            offset from 4 cycles before to 11 after: every update
                                            and every learn stored, none dropped
``test_line_rate_with_learning``            16 minimum frames on each port at line rate, a learn      pass
                                            every 15 cycles: every update and learn stored, none
                                            dropped
``test_learn_worst_case``                   143 minimum frames on each port, 200 learns of new MACs   pass
                                            every 15 cycles, a sweep visit every cycle, host reads:
                                            table equal to the reference, ``LEARN_DROP`` 0
``test_learn_merge``                        a learn waiting behind A and B, the same MAC offered      pass
                                            again (one grant) and another MAC (dropped, counted,
                                            learned when offered again)
``test_learn_cleared``                      HSR-SAN RedBox with a learn waiting behind A and B: the   pass
                                            interlink disabled (learn cleared, both updates stored,
                                            an offer while disabled ignored, no count, the SAN
                                            learned when offered again), then a change to HSR-PRP
                                            RedBox (learn cleared, table empty after the sweep)
``test_aging_and_forget``                   ring and proxy entries present up to the forget time,     pass
                                            freed within two sweep rounds after it, a later node
                                            kept
``test_one_path_and_ring_break``            four nodes of one set losing B raise four flags in one    pass
                                            visit, with four ``RING_BREAK`` and interrupt pulses.
                                            Flags cleared without a count, a later break counted
                                            again
``test_break_in_every_visit``               64 nodes in 16 full sets lose B together with a visit     pass
                                            asked for every cycle: 64 counts and interrupt pulses
``test_own_frame_records``                  never-seen records at the enable, break on each side,     pass
                                            clear, own frames kept out of the table, records cleared
                                            by ``sweep_start``
``test_time_and_window``                    ``SUP_TIME`` at five points, read window within 64        pass
                                            cycles with a sweep visit every cycle (longest wait 5)
``test_host_mux_turns``                     30 host frames with random gaps, supervision frames       pass
                                            every 90 cycles and then always due, random ready: host
                                            frames unchanged and in order, supervision numbers in
                                            order
``test_host_mux_turn_after_supervision``    a host frame offered with the next supervision frame,     pass
                                            one cycle after the last one ended, goes first
``test_host_mux_host_disabled``             host port disabled before a frame is offered (no beat     pass
                                            taken, supervision frames sent), enabled again (the
                                            frame passes), disabled inside a frame (that frame ends
                                            whole, the next one waits until the port is enabled)
``test_host_mux_withdrawn``                 a host frame chosen while the ingress holds its first     pass
                                            beat, the port disabled in three phases: no
                                            ``s_host_tready`` from the disable on, supervision
                                            frames pass, the frame taken whole after the enable
``test_short_settings``                     zero ``SUP_UNIT`` and ``SUP_SWEEP``, a ``SUP_INTERVAL``   pass
                                            of 200 with a proxy in set 0 announced after every own
                                            frame, own frames back to back at an interval of 0, a
                                            150-byte received frame taken
==========================================  ========================================================  ======

The test of the window across a mode change found a grant made in the cycle
of ``sweep_start``, which the pulse cancelled after the read request had been
cleared, so ``NODE_INFO`` bit 31 never rose. No grant is made in that cycle
now. The same suite passes on Verilator (``make cov-supervision``), where it
reached 377 of 378 lines and 183 of 184 branches of the unit's RTL. The line
and branch missed are the unreachable default of the payload word case of
``tm_sup_rx``.

8.2 Checkers and cover points
-----------------------------

The bound checker ``dv/checkers/tm_supervision_chk.sv`` asserts the rules
below.

* No row written holds a MAC in two valid ways.
* The RAM is not touched between a row's read and its write, grants are at
  least 3 cycles apart and each reads its row.
* The priority is A, B, learn, then maintenance, and the arbiter never idles
  while a request waits.
* A waiting update of A or B is never replaced before it is served.
* A waiting learn is never lost or changed before its grant, an offer is
  taken whenever the register is empty, granted or holds its MAC, a drop is
  counted only for an offer of another MAC while one waits, and a learn
  waits at most 8 cycles in the register while updates of A and B come at
  most at line rate.
* ``sweep_start`` and a disabled interlink leave the learn register empty in
  the next cycle, with no ``LEARN_DROP`` counted.
* No more than five ring-break pulses ever wait.
* The sweep visits sets in order and every set within 64 sweep periods plus
  32 cycles a visit.
* ``m_sup`` keeps the AXI4-Stream rules (beat held until taken, no gap inside
  a frame, start of frame on exactly the first beat) and its fixed sideband.
* The multiplexer makes only one source ready, never changes source inside a
  frame, hands the turn to the other source when both wait at a boundary,
  and lets neither source wait for two frames of the other.
* The multiplexer never chooses a disabled host port at a frame boundary
  while a supervision frame waits (``ap_host_disabled``), and grants nothing
  while the host port is disabled and no supervision frame waits
  (``ap_host_disabled_alone``).
* A disabled host port takes no first beat (``ap_host_disabled_ready``), and
  an offered first beat stays offered by its source unless it is a host beat
  and the host port is disabled (``ap_offer_kept``).

The cover module ``dv/checkers/tm_cover_supervision.sv`` has a point for each
of the six requesters served, the collision of A, B and a learn, a learn
waiting, a learn merged, a learn dropped, a waiting learn cleared by a
disabled interlink and by ``sweep_start``, a full set, a ring break, an
entry break, an own-record break, a way forgotten, a sweep restarted inside
a sweep and a proxy frame sent. All nineteen were hit in the Verilator run.

Thirteen one-line faults were put into copies of the RTL and the suite was run
against each. Every one was caught, as listed below. Before the turn rule
and the directed multiplexer test were added, the multiplexer fault passed
the suite, and before the work-conserving rule the priority fault did.

================================================  ==================================================
Fault                                             Caught by
================================================  ==================================================
hits never seen, every update allocates           ``ap_mac_one_way``, 7 tests
grant also in the judge phase                     ``ap_grant_apart``, 6 tests
SupVersion 2 accepted                             ``test_node_learning``
TLV 30 sent as 31                                 ``test_proxy_frames``, ``test_short_settings``
own-record rise not counted                       ``test_own_frame_records``
multiplexer always hands the turn to the host     ``ap_turns``
a way freed when either age exceeds the forget    ``test_aging_and_forget``
``NODE_SEEN`` halves swapped                      ``test_node_learning``, ``test_learn_rules``
update of B held back by a learn                  ``ap_work_conserving``
VLAN-tagged supervision frames not found          ``test_node_learning``
initialization sweep stopped at row 31            12 tests
learn offers of the waiting MAC not merged        ``ap_learn_drop_cause``, ``test_learn_merge``
a waiting learn replaced by every new offer       ``ap_learn_held``, ``test_learn_merge``
================================================  ==================================================

A table that kept the learn register and took offers while the interlink was
disabled was caught by ``ap_learn_cleared`` and ``test_learn_cleared``.

8.3 Synthesis and layout
------------------------

The unit is synthesized with its node table on two ``fakeram7_64x256``
macros (``make synth-tm_supervision``) and meets the 3.2 ns clock by all
three measures. Its cells, registers and slacks are listed in Synthesis,
section 3. Its layout (``make pnr-tm_supervision``) routed every net, met
setup and hold at both corners and was proved equal to its RTL, with the
figures of Layout, section 4.1.

The register read is answered in the cycle of its address under the port
delays of the constraints. The read word is therefore chosen by address bits
5:2 alone, beside the region compare.
