.. =============================================================================
.. top.rst : top level and stream adapters datasheet
.. =============================================================================

##################################
Top level and stream adapters
##################################

1. Design
=========

``tm_hsr_engine`` connects the units of the architecture, section 3, with no
logic of its own beyond enables and tie-offs. Its ports are those of the
interface specification, section 2.1. The frame path is drawn below.

.. code-block:: text

   xgmii_a_rx --> tm_mac_rx A --+--> tm_parser A --+
   xgmii_b_rx --> tm_mac_rx B --+--> tm_parser B --+--> tm_fwd <--> tm_dup_table
   s_il ------> tm_axis_rx IL --+--> tm_parser IL -+       |
   s_host ----> tm_axis_rx H ---+-- sideband, end ---------+
                                |                          | decisions, settlements
   tm_pdelay A, B <-- rx        v                          v
        | local frames    +-----------------------------------------+
        +---------------->| tm_switch: buffer, queues, 4 schedulers,|
                          | residence table per ring egress         |
                          +-----------------------------------------+
                             |A          |B          |IL         |host
                       tm_frame_edit  tm_frame_edit  tm_frame_edit  tm_frame_edit
                             |           |           |           |
                        tm_tc_edit A tm_tc_edit B     |           |
                             |           |           |           |
                        tm_mac_tx A  tm_mac_tx B  tm_axis_tx IL  tm_axis_tx H
                             |           |           |           |
                        xgmii_a_tx   xgmii_b_tx     m_il       m_host

   tm_phc --> time_bus, raw_bus --> MACs, editors, peer delay, tm_host_regs
   tm_phc --> pps_out; event_in, pps_in --> tm_phc capture
   tm_host_regs <--> s_axil; configuration to every unit; events from every unit

The receive MAC, editor, transmit MAC and peer-delay engine of each ring port
sit in ``tm_ring_port``, which the top places twice.

2. Connections
==============

The table lists the connections that carry a rule of their own.

====================================  ==============================================================
Connection                            Rule
====================================  ==============================================================
``init_done``                         ``tm_dup_table``, ``tm_supervision`` and ``tm_switch`` done,
                                      and 3 cycles past the sweep start of a mode change. After a
                                      mode change ``tm_switch`` holds its done low until its queues
                                      are empty and the buffer has drained (Switch datasheet,
                                      section 4.7)
ring receive and transmit enable      ``CTRL`` bit of the port and ``init_done``
stream ingress enable                 ``CTRL`` bit of the port; the adapter also waits for ``init_done``,
                                      and takes the mode-change pulse as ``sweep_start``
parser inputs                         ring parsers tap the MAC streams with ready tied high, the
                                      interlink parser taps the interlink adapter's output handshake
host ingress to ``tm_fwd``            sideband at the first beat and end report from the host adapter
host class and reach to the switch    ``m_class`` and ``m_reach`` of the host adapter, valid with its
                                      waiting or first beat
stream start handshake                ``start_wait``, ``start_grant``, ``start_cancel`` and
                                      ``start_return`` of the interlink adapter on bit 0 of the
                                      switch's start signals, of the host adapter on bit 1
duplicate-table requester 2           tied off, because the interlink LOOKUP serves release 3 modes
switch local-frame inputs             the peer-delay engine of each ring port, with its tag, timestamp
                                      request and edit flag
ring MAC timestamp reports            reports with the local bit go to the port's peer-delay engine, the
                                      others to the host timestamp FIFO
editor link delay and asymmetry       the editor of egress B takes ``PD_DELAY`` and ``ASYM`` of ring A,
                                      and the other way round
ring MAC timestamp tag                descriptor bits ``LOCAL``, ``TS_REQ`` and ``HOST_TAG``
``pps_out``                           from ``tm_phc``; ``event_in`` and ``pps_in`` enter its capture inputs
counter events                        port p, counter k at bit 14p + k of ``ev_port``, with the
                                      length errors of ``tm_fwd`` at k = 13
switch charge reports to ``tm_fwd``   ``charge_valid`` and ``charge_cut`` of ring ingress A in bit 0
                                      and B in bit 1
``MAX_LEN`` to ``tm_fwd``             ``m_max_len`` of each ring MAC to ``frame_max_len``, the value
                                      taken at the frame's Start, which bounds the length its HSR
                                      tag may state
``BUF_FREE``                          ``free_cells`` of ``tm_switch`` to ``buf_free`` of
                                      ``tm_host_regs``
switch queue flush                    ``flush`` of ``tm_switch`` high from the mode-change write
                                      until ``init_done`` rises. The switch forms the flush of each
                                      egress from ``flush`` and the port's bit of
                                      ``cfg_port_enable``, so a disabled port discards the frames
                                      queued for it without holding ``init_done`` (Switch
                                      datasheet, section 4.7)
host egress timestamp                 from the switch through the host editor, which passes it
                                      with the first beat of its frame
stream egress sweep                   each egress adapter takes the mode-change pulse as
                                      ``sweep_start``, and ``init_done``
``TAIL_DROP`` events                  the switch's drops of each egress and class, joined with those
                                      of the port's transmit MAC or egress adapter. A counter takes
                                      one event a cycle, and up to three are owed to later cycles
====================================  ==============================================================

3. Stream ingress adapter
=========================

``tm_axis_rx`` turns ``s_il`` or ``s_host`` into the internal stream. It holds
the newest beat of an open frame back by one beat, so that a start-of-frame
bit inside the frame can still end the open frame on a beat that carries
data. Its output is a two-entry queue, and ``tready`` is a register that is
high only while the queue has room, the port is enabled or inside a frame,
and ``init_done`` is high. ``init_done`` falls in the cycle after a mode
sweep starts, so the register is cleared by ``sweep_start`` itself and
``tready`` is low in every cycle without ``init_done``, the cycle of the mode
write's response included. ``tready`` is also forced low in every cycle that
``rst`` is high.

A first beat outside a frame is taken only with a start grant from the
switch. While the source offers a start-of-frame beat and the adapter holds
no grant, ``tready`` stays low and the adapter raises ``start_wait`` (with the
beat's class on ``m_class`` for the host). The switch answers on
``start_grant`` once it has precharged the frame (Switch datasheet, section
3.2), and ``tready`` rises in the next cycle. The frame then streams in at one
beat a cycle, because the switch stalls an open frame only for its own short
waits. A beat without a start bit outside a frame is taken one cycle after
it is offered. A start bit inside an open frame or an oversize discard is
taken at once, as before, and the grant that the switch then gives that frame
is used up without opening the next one. Such a frame can wait inside, after
its first beat, for its precharge. Start bits can follow one another before
the first of these grants comes, so the adapter counts the grants owed, and
each grant goes to the oldest frame that owes one. Every such frame keeps its
first beat in the adapter (the held beat or the two-entry output queue) until
its grant, so at most three grants are owed. No ``start_wait`` is raised
while any of them is still to come.

A request or grant is dropped at the next edge once its first beat can no
longer be taken: the source lowers ``tvalid`` (the host multiplexer does so
at a host-port disable), the port is disabled, ``init_done`` is low, or a
mode sweep starts. The adapter then gives a one-cycle pulse on
``start_cancel``, and on ``start_return`` as well when a grant had reached
it, also in the cycle of the withdrawal. A grant that reaches the adapter
with no first beat waiting is dropped the same way. The switch stops the
request and gives the precharge back (Switch datasheet, section 3.2). The
first beat offered again asks afresh.

A ``MAX_LEN`` write drops a request or grant in the same way. The adapter
keeps ``cfg_max_len`` of the previous cycle, and a change drops every request
or grant whose first beat is not taken in that cycle. ``start_wait`` is then
low for one cycle, with the cancel, and rises again for the new value. The
switch sizes a precharge from ``cfg_max_len`` one or two cycles before its
pick, and its pick comes at least one cycle after ``start_wait`` rises. A
first beat taken with a grant therefore has the value of its precharge, both
taken from the same ``cfg_max_len`` net. A frame whose grant is owed already
has its limit. When ``MAX_LEN`` moves before that grant arrives, the limit
is lowered to the new one if that is smaller, so the frame never passes a
precharge sized with either value. Such a frame holds at most three beats
before its grant, so it ends within its first cell even when it is already
past the lowered limit.

The ingress rules map to the end status and counters as given below.
Exactly one reason is counted for a bad frame.

=========================================  ===================  ===================
Case                                       End status bits      Counter
=========================================  ===================  ===================
good frame                                 none                 ``RX``
bad-frame bit on the last beat             XGMII error          ``FCS_ERROR``
longer than ``MAX_LEN`` - 4 bytes          oversize             ``OVERSIZE``
shorter than 14 bytes                      runt                 ``RUNT``
start bit inside an open frame             XGMII error, trunc.  ``BAD_PREAMBLE``
=========================================  ===================  ===================

``RX`` counts every frame that ends, whatever its status. Where several cases
apply to the beat that ends a frame, the first row of the table wins, in the
order bad-frame bit, oversize, runt. An oversize frame ends at the beat that
passes ``MAX_LEN`` - 4 bytes, so the bad-frame bit of a later ``tlast`` beat
is never seen, and the rest of it is discarded up to ``tlast``. ``MAX_LEN`` is registered
at the adapter input and taken with each frame's first beat, so a frame is
handled wholly with the value that stood in the cycle before its first beat
was taken. A write inside a frame applies from the next frame on. The
switch does not cut a stream frame against ``MAX_LEN`` again, so a frame
the adapter passes whole is stored whole. Beats without a start bit outside a frame are
discarded without a count. A frame that is already cut, as oversize or at a
mode write (interface specification, section 3.12), is not counted again when
a new start ends its discard. A port disabled inside a frame keeps taking that
frame to its end.

4. Stream egress adapter
========================

``tm_axis_tx`` drives ``m_il`` or ``m_host`` from the edited egress stream
through a two-entry queue, so both ``tready`` and ``tvalid`` come from
registers. ``tvalid`` is also forced low while ``rst`` is high. The first beat
of every frame carries the start-of-frame bit, and the last beat carries the
bad-frame bit when the frame's end status is not zero. The host instance adds
the ingress port, the kind and the ingress timestamp on the first beat. The
kind is chosen in the order below.

====================================================  ====
Descriptor                                            Kind
====================================================  ====
ingress A or B and no HSR tag (peer-delay frame)      2
``PTP``                                               1
``SUP``                                               3
otherwise                                             0
====================================================  ====

The egress of the switch commits to a frame several cycles before its first
beat reaches the adapter, so a frame committed just before a mode write can
still arrive after it. From the cycle after ``sweep_start`` until
``init_done`` is high again, a first beat at the head of the queue that was
not offered in the cycle before is taken off the queue without being offered,
and so is every further beat of its frame. A beat offered and not yet taken
stays offered. A frame discarded in this way that ends without an error
status gives a one-cycle pulse on the bit of its class in ``ev_drop``, which
the top counts in ``TAIL_DROP`` of the egress. A frame that ends bad is
discarded without a count, as in the switch (Switch datasheet, section 4.7).

5. Common cells
===============

The ``tm_common`` build holds the cells that the units share: the
single-port RAM wrapper ``tm_ram_sp``, the one-read one-write RAM wrapper
``tm_ram_1r1w`` and the two-flop synchronizer ``tm_sync_2ff``, each placed at
the shapes the block uses. With ``TM_ASAP7_MACROS`` defined, a wrapper builds
its larger arrays from the ASAP7 RAM and register-file macros, and otherwise
from a register array. Both forms have the port timing given below.

=================  ===========================================================================
Cell               Port timing
=================  ===========================================================================
``tm_ram_sp``      ``rdata`` holds the word at ``addr`` from the cycle after a cycle with ``en``
                   high until the next such cycle. A cycle with ``en`` and ``we`` high writes
                   ``wdata`` and returns the old word of ``addr``, so a write is also a read of
                   the same address, read first.
``tm_ram_1r1w``    ``rd_data`` holds the word at ``rd_addr`` from the cycle after a cycle with
                   ``rd_en`` high until the next such cycle. A read of the address written in
                   the same cycle returns the old word.
``tm_sync_2ff``    ``q`` shows ``d`` two clock edges after the edge that samples it. Both flops
                   are cleared at every edge with ``rst`` high, so ``q`` is 0 through reset and
                   shows ``d`` from the second edge with ``rst`` low.
=================  ===========================================================================

The ``ram`` suite checks these rules on the build with the macros (Test
plan and coverage figures, section 4.1).

6. Latency budget
=================

The budget of the architecture, section 5, is repeated below for the frame
path through the top level, with an idle egress. The measured column gives
the cycle in which each step was seen on the internal signals for one 64-byte
HSR frame from ring A, counted from the cycle of its Start on
``xgmii_a_rxd``, in release 1.0 before the transparent-clock editor was
added. The receive MAC takes two cycles more than its budget, one
of them for the register at its XGMII inputs (Ring MACs, section 2.2). The
duplicate table returned its verdict 5 cycles after the request, well inside
its 14-cycle bound, which is where most of the margin comes from.

========================================  ==========  ==========  ========
Step                                      Ring, cyc.  IL, cyc.    Measured
========================================  ==========  ==========  ========
frame bytes 0 to 3 leave ``tm_mac_rx``    4           4           6
parser has bytes 0 to 31                  13          13          14
verdict returned                          27          27          20
decision registered                       29          29          22
first cell written, read slot and data                38
Start out of ``tm_mac_tx`` / first beat   34          44          28 / 35
========================================  ==========  ==========  ========

The end-to-end latency is measured by ``test_cut_through_latency`` of
``top_targets`` for both ring ports and the sizes 64, 65, 128, 256, 512,
1,024, 1,518 and 1,522 bytes. Every size and direction gave the same figure,
listed below against the limit of the interface specification, section 3.5.

===========================================  ==========  =========
Path, idle egress, 64 to 1,522 bytes         Measured    Limit
===========================================  ==========  =========
ring to ring, Start in to Start out          32 cycles   48 cycles
ring to interlink, Start in to first beat    34 cycles   48 cycles
===========================================  ==========  =========

The latency depends on the cycle of the Start against the duplicate table's
two-cycle issue phase and the switch's 8-cycle slot schedule. In release
1.0, before the editor delay, a 64-byte frame from ring A sent once at each
of 16 successive start phases on the simulator took 27 or 28 cycles to ring
B and 32 to 39 cycles to the interlink.
``test_ring_to_interlink_latency_colliding_decisions`` of ``top_review``
sends ring A frames to the interlink at every phase of the slot schedule,
with decisions of ring B and the interlink landing beside theirs.

A ring frame that arrives while the frame ahead of it from the same ring
port is still leaving on the bypass stays on the bypass (Switch datasheet,
section 4.3), so the latency of a frame does not depend on the frame before
it. In ``top_thesis``, sampled-values frames of 141 bytes every 100 cycles on
ring A, with one-step or two-step PTP traffic at 0, 96 and 128 messages a
second scaled, took 32 cycles from ring A to ring B at every load, and
the Syncs and Follow_Ups between them took 33 cycles.

The stream adapters add one cycle of input register and the held beat on
ingress, and one queue stage on egress, to the interlink paths. A stream
frame from an idle source waits 5 cycles at its first beat for the start
grant.

A top-class frame behind saturating lower-class traffic must start on the
other ring port within 48 + 386 = 434 cycles of its Start (interface
specification, section 3.5). The worst case is a top-class frame that
becomes visible in its class queue one cycle after the egress committed to a
maximum frame of the deficit round robin. From the cycle in which the
top class is not empty, the scheduler commits only to the strict prefetch
register, and so holds its commit at a frame's last beat until the top-class
frame's prefetch has landed (Switch datasheet, section 4.2). No further lower
frame can pass it, and only the time before it is queued counts. The steps
below use the budget figures of the table above and the delay D = 5 that
every frame takes in the ring editor of the transparent clock (interface
specification, section 3.9).

==========================================================  ==========  ==========
Step                                                        Cycles      At cycle
==========================================================  ==========  ==========
Start on the ring input                                     0           0
decision registered                                         29          29
queued, with a precharge grant holding the pick             5           34
maximum lower frame committed one cycle earlier                         33
that frame, with preamble and gap, to its last beat         386         419
first beat of the top-class frame to the editor             1           420
editor delay D                                              5           425
editor output to the Start out of ``tm_mac_tx``             2           427
==========================================================  ==========  ==========

The worst case is therefore 427 cycles against the limit of 434, and 422
cycles without the editor. The prefetch of the top-class frame lands 10
cycles after it is queued (load, at most 7 cycles to the egress read slot, 2
to load the cell), which is far inside the 386 cycles of the blocking frame.
Without the hold at the commit, a frame queued in those 10 cycles could
still be passed by a lower frame, and the worst case would be 440 cycles. The
same steps with the decision time of 22 cycles measured in release 1.0 give
420 cycles, against the 418 cycles measured by ``top_targets``.

7. Constraints
==============

``syn/constraints.sdc`` defines the 312.5 MHz clock (3,200 ps) and gives
every input and output 40 % of the period for the neighbour's logic and 20 %
for skew and flop overheads, a maximum delay of 60 % of the period, with a
minimum delay of zero. ``rst`` and the asynchronous timing inputs are timed
as data inputs.

8. Verification
===============

The suite ``axis`` runs both adapters in a testbench top against the model
``dv/model/axis_model.py``. The checkers ``tm_axis_rx_chk``,
``tm_axis_tx_chk``, ``tm_host_regs_chk`` and ``tm_hsr_engine_chk`` hold the
handshake, framing and reset assertions. The 19 tests are listed below.

=========================================  ===========================================================
Test                                       Content
=========================================  ===========================================================
``test_rx_first_cycle_after_reset``        a frame offered from the first cycle after reset is taken
                                           whole
``test_rx_random_traffic``                 300 random segments of good, bad, runt, cut and stray
                                           frames with gaps and backpressure
``test_rx_full_rate``                      back-to-back frames with no gaps and no backpressure
``test_rx_oversize``                       a short ``MAX_LEN`` cuts long frames and discards their
                                           tails
``test_rx_max_len_writes_inside_frames``   ``MAX_LEN`` moved between 1,528 and 100 at random cycles
                                           inside 300 frames of 60 to 200 bytes, the model taking the
                                           limit afresh at each first beat
``test_rx_reset_mid_frame``                reset inside a frame, whose tail is discarded, and the
                                           next frame taken
``test_rx_disable``                        a disabled port holds ``tready`` low between frames, not
                                           inside one
``test_rx_wait_for_init``                  ``tready`` stays low until initialization is done
``test_rx_sweep_inside_frame``             a mode sweep 60 to 75 cycles into a 1,400-byte frame at full
                                           rate: ``tready`` low from the first cycle without
                                           ``init_done``, the next frame taken whole
``test_rx_withdrawn_grant_returned``       a waiting first beat withdrawn by its source, a port
                                           disable or a mode sweep, with its grant before, in or after
                                           the withdrawal: each delivered grant returned with the
                                           cancel, and the beat offered again taken only after a new
                                           grant
``test_rx_no_request_while_owed``          no ``start_wait`` while the grant of a start bit taken
                                           inside an open frame is still to come
``test_rx_max_len_at_waiting_frame``       ``MAX_LEN`` raised to 1,528 or lowered to 100 in each cycle
                                           around the request, grant and first beat of a 200-byte
                                           frame, with the grant 3 or 5 cycles after the request: a
                                           frame taken with a grant has the value its precharge was
                                           sized with, and every grant is used or returned
``test_rx_max_len_at_owed_frame``          the same writes around the start bit and the grant of a
                                           200-byte frame that owes its grant: the frame is cut at the
                                           smallest value from the cycle before its first beat to the
                                           cycle before its grant
``test_rx_chained_start_bits``             chains of 3 or 4 frames of 1 to 3 beats, each cut by the
                                           next start bit, then a 64-byte frame, with the grant 3, 5
                                           or 9 cycles after the request: every frame passes with a
                                           grant of its own and no grant is returned after a first
                                           beat used it
``test_tx_host_random``                    host egress with its sideband on the first beat, gaps and
                                           backpressure
``test_tx_interlink_random``               interlink egress with the start and bad bits, at full
                                           rate and with backpressure
``test_tx_reset_mid_frame``                ``tvalid`` falls in reset and the next frame starts with
                                           the start bit
``test_rx_withdrawn_grant_returned``       a waiting first beat withdrawn by its source, a disable or
                                           a mode sweep around its grant: every grant used or returned
``test_rx_no_request_while_owed``          a start bit inside an open frame owes its grant, and the
                                           next first beat asks only after it arrives
``test_tx_host_sweep_positions``           host egress, a mode sweep at every cycle over several frame
                                           starts, each trial run again without it: frames offered by
                                           the write sent whole, the rest discarded and counted by
                                           class, nothing started before ``init_done``
``test_tx_interlink_sweep_positions``      as above for the interlink egress
=========================================  ===========================================================

The checker ``tm_hsr_engine_chk`` holds these rules at the pins. ``s_il_tready``
and ``s_host_tready`` are low from the first edge of reset and in every cycle
without ``init_done``, and the stream outputs offer nothing from the first
edge of reset. Without ``init_done`` a stream output may only go on with a
frame whose first beat was taken or offered before, a beat offered stays
offered until it is taken. A ring transmit sends Idles outside a frame while
its port is disabled or ``init_done`` is low, except that one frame taken off
its queue before a disable may start within 63 cycles of it. ``pps_out``
rises only in the cycle after one with the PPS gate open (``PPS_CTRL`` bit 0
set and the clock state 1 or 2).

The same checker matches the start grants that the switch holds for the
stream ingresses against the ingress adapters. A grant held by the switch
belongs to a first beat that its adapter still claims (waiting for the grant
or holding it) or has taken and not yet passed to the switch. The only
exception is the cycle of a return, because the switch clears the grant at
the edge after it. An adapter never holds a grant that the switch does not.

Every top-level suite builds the checker list ``dv/checkers/tm_top_chk.f``,
which holds this checker and the checker of every unit instantiated in the
top, so the unit assertions also hold at the top level. The 8 tests of
``top_smoke`` are listed below.

=====================================  ===============================================================
Test                                   Content
=====================================  ===============================================================
``test_registers_after_reset``         the register port answers from the first cycle after reset
                                       and initialization completes
``test_ring_to_ring_and_interlink``    an HSR multicast frame from ring A goes on to ring B and,
                                       untagged, to the interlink
``test_interlink_to_rings``            an interlink frame leaves both ring ports with an HSR tag
                                       and one sequence number
``test_pps_with_gate_open``            ``PPS_CTRL`` 1 and ``CLOCK_STATE`` 1 from the host, the servo
                                       disabled, PTP time set 500 ns before a second: one pulse of
                                       ``PPS_WIDTH`` (40) cycles
``test_il_beat_held_in_sweep``         ``m_il`` stalled with three ring frames queued and the first
                                       beat offered, ``CTRL`` 0 and 0x40 written: that frame sent
                                       whole in the sweep, no other started before ``init_done``
``test_ring_frame_ends_in_sweep``      a 1,500-byte frame leaving ring B by cut-through across
                                       ``CTRL`` 0 and 0x40: sent whole with a good FCS, no Start
                                       before ``init_done``
``test_il_ready_at_mode_write``        a 1,400-byte interlink frame at full rate with ``CTRL`` 0 and
                                       a new mode written 60 to 75 cycles into it: no ``tready``
                                       without ``init_done``
``test_host_grant_withdrawn``          four 1,000-byte raw host frames to a stalled interlink (class
                                       2, limit 30 cells), the host port disabled while the third
                                       waits, then a mode change: no host beat taken after the
                                       disable, every frame taken sent or counted in ``TAIL_DROP``,
                                       host ``RX`` equal to the frames taken
=====================================  ===============================================================

The top-level suites ``top_forwarding``, ``top_errors`` and ``top_targets``
are written from the interface specification against the model
``dv/model/node_model.py``. Their tests that still fail are listed in
``dv/known_issues.txt`` with the cause of each. Every top-level test is named
in the Test plan and coverage figures, section 4.1.
