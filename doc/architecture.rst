.. =============================================================================
.. architecture.rst : microarchitecture of tm_hsr_engine
.. =============================================================================

###########################
Tourmaline-HSR architecture
###########################

1. Design
=========

``tm_hsr_engine`` is a single-clock design. Every port, register and RAM runs
on ``clk`` at 312.5 MHz with one synchronous reset. The PCS and its elastic
buffers are outside the block, so the only asynchronous inputs are the PPS
and event-capture pins, which enter through ``tm_sync_2ff``.

Frames move between units on one internal stream: 32 bits a beat, byte 0 in
the low byte, a byte mask on the last beat, start and end flags and an end
status (FCS error, runt, oversize, source error, truncated). The stream
carries neither preamble nor FCS. The receive MACs strip the FCS and the
transmit MACs regenerate it after every edit.

The units and their instances are listed below. Each unit has its own
document in this folder.

====================  =========  ==========================================================
Unit                  Instances  Function
====================  =========  ==========================================================
``tm_mac_rx``         2          XGMII decode in any lane, FCS check and strip, SFD timestamp
``tm_mac_tx``         2          lane-0 Start, 12-byte gap, FCS regenerate or stomp, timestamp
``tm_phc``            1          PTP time, free-running time, PPS output, event capture
``tm_parser``         3          header fields within 32 bytes, PTP sequenceId by byte 56, PRP
                                 trailer at the frame's end
``tm_dup_table``      1          duplicate verdicts for 1,024 sources, COMMIT and MARK
``tm_fwd``            1          per-frame decision, sequence counter, counter events
``tm_switch``         1          128 KiB cell buffer, queues, admission, four egresses
``tm_frame_edit``     4          HSR tag insert and strip, PRP trailer append and strip
``tm_tc_edit``        2          correctionField edits on ring egress, fixed 5-cycle delay
``tm_pdelay``         2          peer-delay responder and initiator, link delay and rate ratio
``tm_axis_rx``        2          interlink and host ingress adapters
``tm_axis_tx``        2          interlink and host egress adapters
``tm_servo``          1          Sync and Follow_Up receivers, 2F+1 vote, PI servo, clock state
``tm_supervision``    1          supervision frames, 256-entry node table, ring-break detection
``tm_host_regs``      1          AXI4-Lite registers, counters, interrupts, timestamp FIFO
====================  =========  ==========================================================

2. Frame path
=============

A ring frame enters ``tm_mac_rx``, which realigns it to lane 0 and stamps it.
The stream feeds the port's parser and the switch's head FIFO at the same
time. The parser has the header by frame byte 32 and hands it to ``tm_fwd``,
which asks the duplicate table for a verdict and issues one decision for the
frame: destinations, class, edits and PTP handling. Meanwhile the switch
writes the frame into 64-byte cells from the cells each ingress holds in
reserve, so the first cells never wait for the decision.

At the decision the switch admits the frame to each destination queue or
drops it there. A ring-to-ring frame whose egress is idle with empty queues
leaves through the bypass, which reads the head FIFO at a fixed distance
behind its write side. Otherwise it is read from the buffer, a cell only
after it has been written, which is also how delivery to the interlink cuts
through. Interlink and host frames are stored whole before they are sent,
because the HSR tag needs the frame's length and an AXI4-Stream source may
pause inside a frame.

3. Duplicate discard
====================

The table follows the architecture plan in its storage: two single-port
banks of 256 sets by 4 ways with a hash each, two-choice placement, and a
16-entry stash. Its operations were changed after the second review of the
plan:

* LOOKUP only reads. A frame's number is written into the table by COMMIT,
  when the frame's fate is known good, so a corrupted number never moves the
  window and a failed copy leaves nothing to undo.
* Each ring port holds an in-flight register from its LOOKUP until its COMMIT
  is visible. A LOOKUP that finds the other port's copy still pending is
  deferred, and the fate of every frame is broadcast as a settlement that the
  switch records in the held copy's own state.
* Failed frames go into a small suppression list that stops their second
  pass around the ring.
* MARK sets a local flag, and a stale frame of a local source is neither
  delivered nor forwarded.

The protocol and the lookup pipeline are model-checked in Murphi
(``make model``). The duplicate-table document gives the pipeline, the
operation table and what the models leave out.

4. Sequence numbers
===================

A frame from the interlink or a redundant host frame takes its HSR sequence
number when the first ring egress commits to it. The number is stored with
the frame so that the other ring egress sends the same one, and a MARK
records it in the duplicate table at that time. Numbers therefore leave each
ring port in order even when a higher class overtakes a queued frame.

5. Time
=======

``tm_phc`` keeps the PTP time (48-bit seconds, 32-bit nanoseconds, 32-bit
fraction) and a free-running time that uses the same addend but is never set
or stepped. The MACs stamp both at the SFD. The free-running time is for
residence and peer-delay measurements, so a host step cannot corrupt them.

6. Transparent clock and peer delay
===================================

Every frame sent on a ring port passes ``tm_tc_edit``, which delays it by
a fixed 5 cycles. The transmit MAC reports each frame's SFD time 3 cycles
after it takes the first beat, and the editor forms the 64-bit sum in two
registered stages before the first correctionField byte leaves. A one-step
Sync forwarded ring to ring gets its residence in free-running time plus the
ingress port's link delay and asymmetry. A two-step Sync leaves its delta in
an 8-entry residence table of its egress, inside the switch, and the
Follow_Up that the egress looks up at its commit carries the entry index to
the editor. A Follow_Up with no good entry is dropped before its Start.

Each ring port has a ``tm_pdelay`` engine that snoops the port's receive
stream and sends its Pdelay frames through the switch's local-frame input of
the port's egress, the strict class directly below the top class. Its
serial unit computes the rate ratio by a shift-subtract divider and the
link delay by a multi-cycle multiplier once per exchange, and both are
averaged by exponential filters. The link delay of port A feeds the editor
of egress B and the other way round. ``tm_ring_port`` groups the receive
MAC, the editor, the transmit MAC and the peer-delay engine of one ring port
at the top level.

The egress keeps a ring frame on the cut-through bypass behind a bypassed
frame of the same ingress when nothing else is queued, so back-to-back ring
frames of one ingress, PTP frames among them, leave at the bypass latency
and the latency of a frame does not depend on the PTP traffic around it.

7. Operating modes
==================

The mode register selects DANH, DANP, HSR-SAN RedBox, HSR-PRP RedBox or
QuadBox while every port is disabled, and an accepted change sweeps the
duplicate table, the node table and the residence tables as a reset does.
The modes share one decision pipeline. ``tm_fwd`` applies the rules of the
mode to each ingress frame, and the frame editors carry them out at each
egress, driven by the descriptor's tag, trailer and sequence fields and the
static mode. A DANP LAN frame is decided at its end because its duplicate
verdict needs the trailer, and the switch then keeps a whole frame in each
ring reserve. Trailer frames of HSR-PRP RedBox mode and tagged frames of
QuadBox mode from the interlink are looked up in the duplicate table in the
requester place they share with MARK, and are held in ``tm_fwd`` while a ring
copy of the same number is still arriving. Stale frames are neither delivered
nor forwarded in any mode, and a source quiet for longer than the skew time
restarts its window.

8. Supervision and servo
========================

``tm_supervision`` builds its frames from registers and sends them through
the host ingress, whose frame-boundary multiplexer takes turns between host
and supervision frames, so the existing redundant-send path gives them their
sequence number, tag or trailer and MARK. It snoops both receive streams,
keeps the node table in one single-port RAM of 64 rows of 4 ways, and serves
one read-modify-write at a time by fixed priority.

``tm_servo`` snoops both receive streams for the named grandmaster, forms
offsets in whole seconds and a remainder so that a cold start seconds away
still steps exactly, votes them with the ``pps_in`` phase in rounds, and runs
the PI servo on a serial multiplier. It owns the PHC's addend and step
through registered ports while it is enabled, and its clock state gates the
PPS output.

