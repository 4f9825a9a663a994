.. =============================================================================
.. interface.rst : ports, registers and visible behaviour of tm_hsr_engine
.. =============================================================================

######################################
Tourmaline-HSR interface specification
######################################

1. Overview
===========

``tm_hsr_engine`` is one HSR/PRP node with two ring ports (A and B, 32-bit
XGMII), an interlink to the switch fabric (an AXI4-Stream pair), a host stream
pair with a timestamp sideband, and an AXI4-Lite register slave. Everything
runs on one clock, ``clk`` (312.5 MHz, 3.2 ns), with one synchronous
active-high reset, ``rst``. What is seen at the ports and registers is
specified here fully enough to build a reference model from it. Release 1 is
an HSR DANH node. Release 2 adds the PPS output and event capture, the
peer-to-peer transparent clock and the peer-delay engine. Release 3 adds the
DANP, HSR-SAN RedBox, HSR-PRP RedBox and QuadBox modes with the PRP trailer,
supervision with the node table, and the servo with its time-source monitor
(sections 3.12 to 3.16).

2. Ports
========

2.1 Port list
-------------

The top-level ports are listed below. Directions are seen from the block.

=====================  =====  ======  ===================================================
Signal                 Dir    Width   Function
=====================  =====  ======  ===================================================
``clk``                in     1       312.5 MHz clock
``rst``                in     1       synchronous reset, active high
``xgmii_a_rxd``        in     32      ring A receive data, lane 0 in bits 7:0
``xgmii_a_rxc``        in     4       ring A receive control, one bit a lane
``xgmii_a_txd``        out    32      ring A transmit data
``xgmii_a_txc``        out    4       ring A transmit control
``xgmii_b_*``                         the same four signals for ring B
``s_il_tdata``         in     32      interlink frames from the fabric
``s_il_tkeep``         in     4       byte enables, contiguous from bit 0
``s_il_tlast``         in     1       last beat of a frame
``s_il_tuser``         in     2       bit 0 start of frame, bit 1 bad frame
``s_il_tvalid``        in     1
``s_il_tready``        out    1
``m_il_tdata``         out    32      interlink frames to the fabric
``m_il_tkeep``         out    4
``m_il_tlast``         out    1
``m_il_tuser``         out    2       bit 0 start of frame, bit 1 bad frame
``m_il_tvalid``        out    1
``m_il_tready``        in     1
``s_host_tdata``       in     32      frames sent by the host
``s_host_tkeep``       in     4
``s_host_tlast``       in     1
``s_host_tuser``       in     19      see section 2.4
``s_host_tvalid``      in     1
``s_host_tready``      out    1
``m_host_tdata``       out    32      frames delivered to the host
``m_host_tkeep``       out    4
``m_host_tlast``       out    1
``m_host_tuser``       out    104     see section 2.4
``m_host_tvalid``      out    1
``m_host_tready``      in     1
``s_axil_awaddr``      in     16      AXI4-Lite write address
``s_axil_awvalid``     in     1
``s_axil_awready``     out    1
``s_axil_wdata``       in     32
``s_axil_wstrb``       in     4
``s_axil_wvalid``      in     1
``s_axil_wready``      out    1
``s_axil_bresp``       out    2
``s_axil_bvalid``      out    1
``s_axil_bready``      in     1
``s_axil_araddr``      in     16
``s_axil_arvalid``     in     1
``s_axil_arready``     out    1
``s_axil_rdata``       out    32
``s_axil_rresp``       out    2
``s_axil_rvalid``      out    1
``s_axil_rready``      in     1
``irq``                out    1       level interrupt, section 4.9
``pps_in``             in     1       external PPS, asynchronous, captured (section 3.11)
``pps_out``            out    1       PPS output gated by the clock state (section 3.11)
``event_in``           in     2       event-capture inputs, asynchronous (section 3.11)
=====================  =====  ======  ===================================================

2.2 XGMII
---------

The ring ports carry 32-bit single-data-rate XGMII, four bytes a cycle. Lane
0 (bits 7:0, control bit 0) carries the earliest byte. Control characters
are Idle (0x07), Start (0xFB), Terminate (0xFD) and Error (0xFE).

On receive, Start and Terminate are accepted in any lane. A frame is the
Start, six preamble bytes of 0x55, the SFD (0xD5), at least one data byte and
the FCS, ended by Terminate. A frame whose preamble or SFD is wrong is
ignored and counted as a bad preamble.

On transmit, Start is always in lane 0 and frames are separated by at least
12 bytes (Terminate and Idles), counted from the last FCS byte to the Start.
No deficit idle count is used, so a frame of ``n`` bytes including FCS
occupies ``ceil((n + 8) / 4)`` cycles plus the gap and the lane-0 alignment.
Frames of fewer than 60 bytes before the FCS are padded with zeros. Idles are
sent while the port is disabled, during reset and during initialization,
except for the rest of a frame already leaving at a disable or mode write.

Line rate on a ring port is the rate of this minimum-gap, lane-0 pacing. An
upstream neighbour that uses deficit idle count can send up to 3 % faster
for lengths that are not a multiple of four. The block absorbs such a burst
of up to 64 frames per ring port without loss; sustained faster input is
outside the specification. Frames late in such a burst can leave through the
buffer rather than by cut-through.

2.3 AXI4-Stream
---------------

The four stream ports carry Ethernet frames without preamble and FCS. Byte 0
of a frame is in ``tdata[7:0]`` of its first beat. ``tkeep`` is all ones
except on the ``tlast`` beat, where it is contiguous from bit 0. A beat is
transferred when ``tvalid`` and ``tready`` are both high. ``tvalid`` may drop
inside a frame on every port.

``tuser`` bit 0 (start of frame) is high on the first beat of every frame
the block sends, and must be high on the first beat of every frame sent to
the block. ``tuser`` bit 1 (bad frame) is meaningful on the ``tlast`` beat
only.

The block's ingress rules for ``s_il`` and ``s_host`` are:

* After reset, beats are discarded until one carries the start-of-frame bit.
* A beat with the start-of-frame bit inside an open frame ends the open frame,
  which is dropped and counted as an error, and starts a new one.
* A frame whose ``tlast`` beat has the bad-frame bit is dropped and counted.
* A frame shorter than 14 bytes is dropped and counted.
* A frame longer than ``MAX_LEN`` - 4 bytes ends at the beat that passes that
  length and counts in ``OVERSIZE`` only, whatever the bad-frame bit of a
  later ``tlast`` beat. The rest of it is discarded. A frame whose ``tlast``
  beat itself passes the length and carries the bad-frame bit counts in
  ``FCS_ERROR`` instead.

The block sets the bad-frame bit on ``m_il`` when a frame it is delivering by
cut-through turns out bad after its first beat left (section 3.4). The fabric
must discard such a frame, and must discard an open frame when it sees a new
start-of-frame bit.

With ``tready`` held high, frames queued for ``m_il`` or ``m_host`` leave back
to back faster than the ring ports pace the same frames (section 2.2), in
every mode and for frames of 64 to 1,522 bytes on the ring. A stream port
that is never held off therefore keeps the ring line rate.

2.4 Host sideband
-----------------

The host stream ports carry extra fields on ``tuser``. They are valid on the
first beat of a frame. The bits of ``s_host_tuser`` are given below.

========  ==============  =============================================================
Bits      Field           Meaning
========  ==============  =============================================================
0         sof             start of frame
1         bad             bad frame (``tlast`` beat)
5:2       port_mask       egress ports for a raw frame: bit 0 A, bit 1 B, bit 2 interlink
8:6       class           egress class
9         redundant       1: send as an HSR frame (tag, sequence number, both ring ports)
10        ts_request      1: report the egress timestamp in the transmit timestamp FIFO
18:11     tag             8-bit frame tag returned with the timestamp
========  ==============  =============================================================

A raw frame (``redundant`` = 0) is sent unchanged to every port in
``port_mask``. Bit 3 of ``port_mask`` is ignored. A redundant frame gets an
HSR tag and a sequence number and goes to both ring ports, as an interlink
frame does (section 3.3). ``port_mask`` is ignored for it.

The bits of ``m_host_tuser`` are given below.

========  ==============  =============================================================
Bits      Field           Meaning
========  ==============  =============================================================
0         sof             start of frame
1         bad             always 0 (the host receives good frames only)
3:2       port            ingress port: 0 A, 1 B, 2 interlink
7:4       kind            0 other, 1 PTP, 2 peer delay, 3 supervision
103:8     timestamp       ingress SFD time: seconds (48), nanoseconds (32), 2^-16 ns (16)
========  ==============  =============================================================

3. Frame handling
=================

3.1 Frame format
----------------

The fields the block reads are located as follows. Offsets are in bytes from
the first byte of the destination address. A VLAN tag (EtherType 0x8100)
directly after the source address is recognized. The HSR tag (EtherType
0x892F) follows the source address or the VLAN tag. Its second and third
bytes hold the path identifier (upper four bits) and the LSDU size (lower
twelve bits), and its fourth and fifth bytes the sequence number. The LSDU
size counts the bytes from the path identifier to the end of the frame
without the FCS, with a frame shorter than 60 bytes counted as padded to 60.
Every field is encoded as tshark's HSR, PRP and PTP dissectors decode it.

=======================  =========================  =========================
Field                    Untagged                   VLAN tagged
=======================  =========================  =========================
HSR tag                  12 to 17                   16 to 21
encapsulated EtherType   18 to 19                   22 to 23
PTP messageType          20 (low nibble)            24 (low nibble)
PTP domainNumber         24                         28
PTP flagField            26 to 27                   30 to 31
PTP correctionField      28 to 35                   32 to 39
PTP sequenceId           50 to 51                   54 to 55
=======================  =========================  =========================

A frame is a PTP frame when its encapsulated EtherType (or its EtherType, if
untagged) is 0x88F7, a supervision frame when it is 0x88FB, and a peer-delay
frame when it has no HSR tag and its destination is 01-80-C2-00-00-0E. An
HSR-tagged frame to that address is an ordinary HSR frame. A multicast frame
has bit 0 of its first byte set.

The path identifier sent by the block is 0 on ring port A and 1 on ring port
B.

3.2 Ring ingress in DANH mode
-----------------------------

Every frame that ends on a ring port is classified in the order of the table
below. The first rule that matches applies.

=====================================================  ==================================================================
Frame received on ring port P (other port Q)           Action
=====================================================  ==================================================================
bad preamble or SFD                                    ignored, ``BAD_PREAMBLE`` counted
ended before byte 32 or with a runt length             dropped, ``RUNT`` or ``FCS_ERROR`` counted
no HSR tag, peer-delay destination                     delivered to the host (kind 2), never forwarded
no HSR tag, otherwise                                  dropped, ``UNTAGGED`` counted
source address equal to ``OWN_MAC``                    removed, ``OWN`` counted
HSR tagged                                             duplicate verdict (section 3.4), forwarding and delivery below
=====================================================  ==================================================================

An HSR-tagged frame is forwarded to port Q unless the duplicate table
suppresses it (section 3.4), the frame is a unicast addressed to ``OWN_MAC``
or to a registered host address, or port Q is disabled. It is delivered to the
interlink, with its HSR tag removed, when its verdict is new and it is a
multicast or is addressed to ``OWN_MAC`` or a registered host address.
Supervision frames are never delivered to the interlink.

HSR-tagged PTP and supervision frames, those to 01-80-C2-00-00-0E included,
are also delivered to the host, every copy from either ring port, with the HSR tag removed, the ingress port, the frame kind
and the ingress timestamp. These host copies are exempt from the duplicate
verdict. The interlink copy of a PTP frame takes the ordinary verdict.

3.3 Interlink and host ingress
------------------------------

Every good frame from the interlink gets an HSR tag and goes to both ring
ports (each if enabled). The tag is inserted after the source address, or
after the VLAN tag if the frame has one. The path identifier is that of the
egress port, the LSDU size is computed from the frame, and both copies carry
the same sequence number. The number is taken from the node's 16-bit sequence
counter (0 after reset) when the first ring egress commits to sending the
frame. Numbers therefore leave that ring port in increasing order even when
classes overtake one another. The other ring port sends the frame with the
same number in its own queue order. When the number is taken, the pair (source
address, number) is recorded in the duplicate table with both paths marked, so
copies that return around the ring are neither delivered nor forwarded again,
however late they come.

A redundant host frame is handled like an interlink frame. A raw host frame
is sent unchanged to the ports of its ``port_mask``.

Interlink and host frames are never dropped for lack of buffer space. The
block holds ``s_il_tready`` low at the first beat of an interlink frame
until every queue the frame may enter can take a frame of ``MAX_LEN`` bytes,
and every egress the frame may leave by holds no more than two frames of
``MAX_LEN`` bytes queued in all its classes. The cells are taken from the
shared pool only, and a queue whose limit is below one frame of ``MAX_LEN``
bytes is left out of the test. These cells add up over the egresses. The
pool must hold one frame of ``MAX_LEN`` bytes for each egress the frame may
leave by, which is two for an interlink frame with both ring ports enabled
and up to three for a host frame, because the frame is charged at each queue
it enters when it is decided (section 3.7). Host frames are held off by
their own class. Section 3.8 gives both rules. The reset reservations of
every build leave the pool room for a precharge of three frames of the reset
``MAX_LEN`` in every mode (section 4.5). Ring traffic is admitted against
the whole shared pool, so a ring egress that is saturated by forwarded
frames holds the interlink off instead of losing ring frames, and the
interlink gets the rest of the ring's capacity. Interlink and host frames
are stored completely before they are sent. A stream frame that is withdrawn
before its first beat is taken, by a port disable or a mode write, leaves no
request, grant or precharge behind, and the pool is whole again within 4
cycles of the withdrawal.

3.4 Duplicate discard
---------------------

The duplicate table keeps, for each of up to 1,024 sources, the newest
sequence number received intact (``top``) and, for each of the 64 numbers
from ``top`` - 63 to ``top``, whether an intact copy was received on port A
and on port B. A number enters the table only when its frame has ended with a
good FCS (and its interlink copy, if any, was admitted), so a corrupted
sequence number never moves the window.

Sequence numbers are compared modulo 2^16. A frame whose number is ahead of
``top`` by 1 to 32,767, or whose source is not in the table, is new. A frame
inside the window whose number has no copy recorded is new, one whose number
has a copy recorded is a duplicate, and one behind the window is stale. A
copy that arrives while the other port's copy of the same number is still
being received is held back until the first copy's fate is known. It is then
delivered if the first copy failed and discarded if it succeeded.

A frame is forwarded unless an intact copy of it was already received on the
same port, or a corrupted copy of it was received on the same port within the
suppression time (``SUPPRESS_AGE``), or it is stale (section 3.14).

With A/B skew of up to 64 frames per source (the late copy of number ``s``
arrives no later than the early copy of ``s`` + 64), each number from a source
reaches the interlink at most once, and exactly once if a copy of it is
intact on either path, while the source is not evicted. A source is evicted
only when both of its candidate sets (4 ways each) and the 16-entry stash are
full. No source is evicted while, in one of the two banks, no set index is
shared by more than 4 of the sources in the table. Every set of up to 1,024
sources whose addresses are equal outside two separate fields of at most 5
consecutive bits each, at any bit positions, meets this rule. The Duplicate
table datasheet, section 3, gives the set indexes and the figure measured for
random addresses. An entry that has not been refreshed for ``AGING`` units is
removed.

A frame on the interlink delivered by cut-through whose FCS turns out bad
carries the bad-frame bit on its last beat. A frame forwarded by cut-through
whose FCS turns out bad leaves with its FCS inverted.

3.5 Latency
-----------

With an idle egress, the first data of an HSR frame leaves no more than 48
cycles after its Start is on the ring input. The first data is the Start on
the other ring port, or the first beat (``tvalid``) on ``m_il``. A top-class
frame behind saturating lower-class traffic waits at most 48 + 386 cycles,
where 386 cycles is the time of a 1,522-byte frame with its preamble and gap.
Both limits include the transparent-clock delay D of section 3.9. Every frame
sent on a ring port takes that delay whatever its kind, so the latency of a
frame never depends on PTP traffic.

Each LOOKUP reaches the duplicate table (``lk_valid`` rises) in the cycle
listed below, counted from its frame at the ingress pins. The windows of
section 6.1 are counted from these arrivals. Where a row gives several cycles,
the request arrives at the latest of them and is held until the table takes
it.

================  ==========================================================================
Request           Arrival at the table
================  ==========================================================================
ring frame in     15 cycles after its Start on XGMII, the cycle of the fate of the port's
the HSR modes,    previous looked-up frame, and the cycle after the decision of the port's
at the header     previous frame
DANP LAN frame,   1 cycle after the parser reports its end, and 2 cycles after the verdict of
at the end        the port's previous LOOKUP
interlink frame,  5 cycles after its ``tlast`` beat is taken, and the cycle after the
at the end        previous interlink LOOKUP was taken
================  ==========================================================================

The parser reports a ring frame's end 3 cycles after its Terminate when the
Terminate is in the Start's lane or a lower one, and 4 cycles after it when
the Terminate is in a higher lane. For a frame of L bytes with FCS this is
``7 + floor((L - 5) / 4)`` cycles after its Start, whatever the lanes, so a
DANP LAN frame's LOOKUP arrives 4 or 5 cycles after its Terminate.

The fate of a ring frame comes 4 to 11 cycles after its end is reported or 7
or 8 cycles after its decision, whichever is later. The decision comes at the
earliest 2 cycles after the verdict. The next Start is at least 3 cycles after
a Terminate, so a header LOOKUP waits for the previous fate only behind a late
verdict. A header LOOKUP also waits while four deferred verdicts of its port
are open. The interlink figure holds while the switch takes the interlink
stream without a pause. Each cycle that the switch stalls the stream inside a
frame delays the request by one cycle.

3.6 Classes and scheduling
--------------------------

Each egress has eight queues (classes 0 to 7, 7 highest). The class of a
frame from the ring or the interlink is ``PCP_MAP`` of its ingress port
applied to its VLAN priority, or the port's default class if it is
untagged. PTP and supervision frames take the classes in ``SPECIAL_CLASS``.
A host frame takes the class of its sideband. The ``STRICT`` top classes of
an egress are served by strict priority. The rest share by deficit round
robin with the quanta in ``QUANTUM``. Frames of one ingress port and class
leave each egress in the order they arrived.

A queue accepts a ring frame while its occupancy stays within its
reservation, or within its limit while the shared pool has room. A ring frame
that does not fit is dropped at that queue (``TAIL_DROP`` of that egress and
class), and its other copies are unaffected.

3.7 Buffer charge and LSDU size
-------------------------------

A queue's occupancy counts the cells charged to the frames it holds. The
charge of a copy is fixed when the frame is admitted and is returned when the
copy leaves the queue or is discarded. An interlink or host frame is charged
its own cell count (section 4.5), because it is stored completely before it
is decided.

A ring frame's stated length is the LSDU size of its HSR tag plus 14 bytes,
or plus 18 bytes with a VLAN tag, and at least 60 bytes. An LSDU size below
6, which no HSR frame can have, states no length, and neither does a stated
length above ``MAX_LEN`` - 4 bytes, because such a frame is cut as oversize.
A ring frame is charged the cells of its stated length. A frame with no
stated length is charged its own cell count if it has ended when it is
admitted, and otherwise the cells of ``MAX_LEN`` - 4 bytes. The charge of a
frame with a stated length thus does not depend on when its decision comes.

The block forwards and delivers a frame whatever its LSDU size says, with
one exception. A ring frame that ends longer than its stated length is a
length error, whenever it is admitted. Its buffered copies never leave as
good frames: a copy already being sent is cut at its charge or at the end of
the frame and ends bad (a ring egress stomps its FCS, the interlink sets the
bad-frame bit on its last beat), a copy not yet started is discarded, and the
host copy is not sent. The frame counts as failed for the duplicate table,
like a frame with a bad FCS, and is counted once in ``LENGTH_ERROR`` of its
ingress port. Its cells are returned to the free list when the last copy has
left. A copy that took the cut-through bypass is not charged and leaves whole.
A frame shorter than its stated length is sent whole and keeps its charge
until each copy leaves. tshark marks the LSDU size of either kind as wrong.

3.8 Host frame admission
------------------------

A host frame's class is the class of its sideband. The block holds
``s_host_tready`` low at the first beat of a host frame until, at every
egress that the frame may leave by, the queue of that class can take a frame
of ``MAX_LEN`` bytes within its limit, and the egress holds no more than two
frames of ``MAX_LEN`` bytes queued in the classes served ahead of it or with
it. These are the strict classes above it and, when its own class is shared
by deficit round robin, every shared class. The cells are taken from the
shared pool only, never from a reservation, so ring frames of the top class
keep their reserved cells. A top-class host frame is therefore admitted while
a lower class of the same egress is backed up. Interlink frames, whose class
is known only later in the frame, are held off against every class of their
egresses (section 3.3).

A queue whose limit is below one frame of ``MAX_LEN`` bytes could never pass
these tests, so it is left out of them. A stream frame of that class is
charged to it past its limit, and ring frames of that class are tail-dropped
there until it drains.

3.9 Transparent clock
---------------------

The block is a peer-to-peer transparent clock between its ring ports. It
uses two times, both kept by the PHC and both advanced by the same addend.
PTP time is what the host sets and steps, what timestamps and ``pps_out``
follow, and what goes into message timestamp fields. Free-running time
counts nanoseconds modulo 2^48 with a 32-bit fraction, starts at 0 with PTP
time at reset, and is never set or stepped. Its stamps, like those of PTP
time, carry the upper 16 bits of the fraction, and differences of stamps are
taken modulo 2^64 in units of 2^-16 ns. Every difference below (residence, the one-step Pdelay turnaround,
t4 - t1) is taken in free-running time, so a set or step of PTP time never
enters a correction. A frame's free-running SFD time follows the timestamp
rule of section 4.7 with free-running time in place of PTP time.

A PTP frame received on one ring port and forwarded to the other is edited
while ``TC_CTRL`` bit 0 is set. Its delta is its free-running SFD time at the
egress minus its free-running SFD time at the ingress, plus the ingress
port's ``PD_DELAY`` (section 4.14) times 2^8 and plus the ingress port's
``ASYM`` register, in units of 2^-16 ns. ``PD_DELAY`` is added as it stands,
whether ``PD_STATUS`` bit 0 is set or not, so software watches that bit and
interrupt bit 7 or 8 for a link whose delay is not being measured. A Sync forwarded from A leaves B corrected
with A's link delay and asymmetry, and the other way round. ``PD_DELAY`` and
``ASYM`` are taken as they stand in the seventh cycle before the first byte of
the Sync's correctionField is on the egress pins. A write to ``ASYM``
therefore applies to every Sync whose correctionField starts on the pins in
the seventh cycle after the write's response or later, and an earlier Sync
takes the old value. A Follow_Up carries the delta formed for its Sync.

The messages are edited as the table below gives. Every other PTP message
type is forwarded unchanged.

=====================================  ==================================================================
Frame forwarded ring to ring           Edit
=====================================  ==================================================================
Sync, twoStepFlag clear (one-step)     correctionField raised by the delta as the frame streams out
Sync, twoStepFlag set (two-step)       sent unchanged, its delta kept in the residence table of its egress
Follow_Up matching a good entry        correctionField raised by the entry's delta, the entry is freed
Follow_Up with no good entry           dropped before its Start, counted in ``ORPHAN`` of its egress
=====================================  ==================================================================

The FCS is regenerated after the edit. A cut-through frame whose ingress
ends bad still leaves with a stomped FCS (section 3.4). The correctionField
is a signed 64-bit value. A sum above 2^63 - 1 is sent as
0x7FFF_FFFF_FFFF_FFFF, the value IEEE 1588 reserves for a correction too
large to represent, and a field that already holds that value is sent
unchanged. A sum below -2^63 is sent as 0x8000_0000_0000_0000.

Frames sent to the interlink or the host are never edited, and PTP frames
from the interlink or the host are never edited, looked up or dropped as
orphans, whatever their message type. A host that acts as a two-step master
thus has its Sync and Follow_Up sent unchanged.

Each ring egress keeps a residence table of 8 entries, keyed by
domainNumber, sequenceId and sourcePortIdentity. An entry is taken when the
egress commits to sending a two-step Sync, filled with the Sync's delta when
the Sync leaves, and marked good when the Sync ends with a good status or bad
when it ends stomped or cut. A forwarded Follow_Up is looked up when the
egress commits to it, before its Start, and this lookup sees the mark of a
Sync whose last beat is committed in the same cycle, so a Follow_Up sent at
the minimum gap behind its Sync finds its entry. A Follow_Up takes at most
one entry, and only one of its own key. A Sync whose key is already in the
table replaces that entry.

An entry is in use from its allocation until it is taken and its
Follow_Up has left, or until it is freed. When all 8 entries are in use, a
new two-step Sync replaces the oldest entry that is not taken and counts in
``REPLACE`` of its egress. An entry not taken within ``TC_AGE`` units of
2^16 cycles after it was made is freed silently, between ``TC_AGE`` and
``TC_AGE`` + 1 units after. ``TC_AGE`` = 0 disables aging. The reset value
of 5,000 units (1.05 s) covers a two-step master that sends its Follow_Up as
late as the power profile's one-second Sync interval allows. An egress
commits to one frame a cycle, so a lookup never meets an allocation in one
cycle. A lookup in the cycle in which its entry ages out takes the entry,
and an entry that ages out in the cycle of an allocation is not free for
that allocation.

``TC_CTRL`` bit 0 is taken by each frame when its egress commits to it.
Clearing it frees every entry. A Follow_Up committed while it is set is
looked up even if its Sync was committed while it was clear, so the first
Follow_Up of each master after the transparent clock is enabled is dropped
as an orphan. This is deliberate: a Follow_Up without its residence would
give the slave a wrong time, while a lost Follow_Up only costs it one
sample. A Follow_Up committed while the bit is clear leaves unchanged.

The delay that every frame takes at a ring egress for the edit is D = 5
cycles, part of the latency limits of section 3.5.

The table key compares the 10-byte sourcePortIdentity through a 16-bit
CRC (polynomial 0x1021, initial value 0xFFFF, bytes in wire order) rather
than the whole field. Two masters in one domain whose identities have the
same CRC and whose Syncs carry the same sequenceId within the table's age can
take each other's entries.

3.10 Peer delay
---------------

Each ring port runs a peer-delay responder and initiator of its own. Both
take peer-delay frames received on their port with a good FCS and ignore
every other frame. A received peer-delay frame is one addressed to
01-80-C2-00-00-0E, with or without a VLAN tag, without an HSR tag, with
EtherType 0x88F7 and versionPTP 2. Every such frame is also delivered to the
host as section 3.2 gives, and none is forwarded. A tagged frame to that
address is forwarded and delivered as section 3.2 gives for HSR frames, and
the engines ignore it. A peer-delay message must
hold its full 54 bytes to be taken, and bytes after them (TLVs) are ignored.
domainNumber and majorSdoId are not checked by either side.

The frames the block sends are listed below. Each is sent on its own port
only, without VLAN or HSR tag, from ``OWN_MAC`` to 01-80-C2-00-00-0E, as
EtherType 0x88F7 with a 54-byte PTP message (68 bytes before the FCS). They
take the local-frame class of the egress, directly below the top class.
sourcePortIdentity is ``CLOCK_ID`` with portNumber 1 on ring A and 2 on ring
B. versionPTP is 2, minorVersionPTP 0, and the reserved fields are zero.

=========================  ==========================================================================
Frame                      Fields
=========================  ==========================================================================
Pdelay_Req                 messageType 2, domainNumber and majorSdoId from ``PTP_CFG``, flags 0,
                           correctionField 0, sequenceId from the port's own counter (0 after reset,
                           plus 1 for each request), controlField 5, logMessageInterval from
                           ``PTP_CFG``, originTimestamp 0
Pdelay_Resp, two-step      messageType 3, twoStepFlag set, domainNumber, majorSdoId and sequenceId of
                           the request, correctionField 0, controlField 5, logMessageInterval 0x7F,
                           requestReceiptTimestamp t2 (whole nanoseconds), requestingPortIdentity the
                           request's sourcePortIdentity
Pdelay_Resp_Follow_Up      messageType 0xA, flags 0, as the response above, correctionField the
                           request's correctionField plus the fraction of t3 below 1 ns,
                           responseOriginTimestamp t3 in whole nanoseconds
Pdelay_Resp, one-step      messageType 3, twoStepFlag clear, requestReceiptTimestamp 0,
                           correctionField the request's correctionField plus the turnaround, other
                           fields as the two-step response
=========================  ==========================================================================

t2 is the request's ingress timestamp in PTP time (section 4.7), cut to
whole nanoseconds. The turnaround is the response's free-running SFD time at
the egress minus the request's free-running SFD time at the ingress, in
2^-16 ns. In two-step form t3 is t2 plus the turnaround, so a step of PTP
time between the request and the response never reaches the neighbour's
measurement.

The responder is enabled by ``PD_CTRL`` bit 0 and answers in one-step form
when bit 2 is set, as the bit stands when the request ends. It answers every
Pdelay_Req. A request ends for the responder 3 cycles after its Terminate is
on the pins, or 4 cycles when the Terminate is in a higher lane than the
Start. One response is outstanding per port, from the cycle after its
request ends to 12 cycles before the Terminate of its answer's last frame is
on the pins, both included. A request that ends while one is outstanding is
dropped and counted in ``PD_BUSY``. Every request answered
counts in ``PD_ANSWERED`` when the request ends. A response that has not
left whole within 2^20 cycles (3.4 ms) of its request's end, because the
egress has not taken its frames or the egress timestamp of its Pdelay_Resp
has not come, is abandoned and counted in ``PD_BUSY``, so strict top-class
traffic, a disabled egress or a lost timestamp never blocks the responder
for good. Clearing ``PD_CTRL`` bit 0 abandons an outstanding response
without a count. A frame whose first beat the egress has taken is always
sent whole. The one-step edit of a Pdelay_Resp does not depend on
``TC_CTRL``.

The initiator is enabled by ``PD_CTRL`` bit 1. It sends a Pdelay_Req every
``PD_INTERVAL`` cycles, the first one ``PD_INTERVAL`` cycles after the bit
is set. t1 is the request's free-running SFD time at the egress and t4 the
response's free-running SFD time at the ingress. It accepts a Pdelay_Resp
and a Pdelay_Resp_Follow_Up whose requestingPortIdentity is its own
sourcePortIdentity and whose sequenceId is that of its latest request, and
ignores every other response. The exchange is complete with a one-step
response (twoStepFlag clear), or with a two-step response and its follow-up
in either order, once t1 is known. An exchange that is not complete when the
next request is sent is lost and counted in ``PD_LOST``. An exchange that
gets a second response or a second follow-up is discarded, counted once in
``PD_DOUBLE`` and not as lost, and yields no sample. Clearing ``PD_CTRL``
bit 1 stops the requests and ends the open exchange without a count.

A request that falls due while the arithmetic of the previous exchange is
still running leaves when it ends (section 6), which can only happen with
``PD_INTERVAL`` below 210 cycles. The initiator runs while its ring port is
disabled (``CTRL``), so its requests are not sent, their exchanges are lost
and counted, and the filters restart after ``PD_LOSS_LIMIT`` of them.

The arithmetic of an exchange is given below with all times in units of
2^-16 ns and every division by a power of two rounding toward minus
infinity. A timestamp field of seconds s and nanoseconds n stands for
(s x 10^9 + n) x 2^16. The difference of two such fields whose seconds
differ by more than 127 gives no sample and counts in ``PD_BOUND``.

* turnaround: the response's correctionField (one-step), or
  responseOriginTimestamp - requestReceiptTimestamp + the correctionFields of
  the response and the follow-up (two-step).
* rate ratio, two-step only: with t3 = responseOriginTimestamp + the
  follow-up's correctionField, and the t3 and t4 of the previous complete
  two-step exchange, q = floor((t3 - t3prev) x 2^32 / (t4 - t4prev)). A
  sample needs both differences above zero and abs(q - 2^32) at most
  858,993 (200 ppm), and counts in ``PD_BOUND`` otherwise. The first
  two-step exchange after a restart sets only t3prev and t4prev.
* ratio in use: r = 2^32 + ``PD_NRR`` while ``PD_STATUS`` bit 1 is set,
  otherwise 2^32. A one-step exchange therefore uses the last ratio and
  leaves the ratio alone.
* delay: d = (floor((t4 - t1) x r / 2^32) - turnaround) / 2. A sample needs
  ``PD_MIN_DELAY`` x 2^8 <= d <= ``PD_MAX_DELAY`` x 2^8, and counts in
  ``PD_BOUND`` otherwise. A ratio sample and a delay sample of one exchange
  are judged apart, and each that fails counts once. r is taken when the
  exchange completes, before the exchange's own ratio sample enters.
* limits: a round trip t4 - t1 of magnitude above 2^62, and a turnaround or a
  t3 - t3prev whose sums leave the signed 64-bit range, give no sample and
  count in ``PD_BOUND``.

The samples of an exchange enter the filters when the next request is sent,
so an exchange that turns out double has entered nothing. One that turns out
double after its arithmetic has started is still judged against the bounds,
counts each sample outside them in ``PD_BOUND`` and, in two-step form, sets
t3prev and t4prev. One that is double before it completes does neither. Each filter keeps
a state with 16 more fraction bits than its samples. The first sample
after a restart loads the state directly (state = sample x 2^16), and each
later one moves it by state = state + (sample x 2^16 - state) / 2^k, where k
is ``PD_CTRL`` bits 11:8. ``PD_DELAY`` is floor(delay state / 2^24), in
units of 2^-8 ns, and ``PD_NRR`` is floor(ratio state / 2^16) with the ratio
sample taken as q - 2^32. The valid bits of ``PD_STATUS`` rise with the first sample of each
filter.

A restart clears both valid bits, forgets t3prev and t4prev, discards the
exchange in progress and any sample not yet entered, and makes the next good
sample of each filter load directly. That sample comes from a request sent
after the restart. ``PD_DELAY`` and ``PD_NRR``
keep their values until then. A restart happens when the initiator is
enabled, on a write to the port's ``PHY_RX_LAT``, ``PHY_TX_LAT`` or ``ASYM``
register, and when ``PD_LOSS_LIMIT`` exchanges in a row (lost or discarded)
have failed. Each restart counts in ``PD_RESTART``, a register write also
while the initiator is disabled, and several causes in one cycle make one
restart. The initiator is enabled when ``PD_CTRL`` bit 1 goes from 0 to 1,
and a write that leaves it set is no restart. A restart while the arithmetic
of an exchange runs discards that exchange's samples. Reset restarts the
filters without a count. An out-of-bound sample does not count as a failed
exchange, because the filter follows a changed cable or neighbour by its
absolute bounds alone.

3.11 PPS output and event capture
---------------------------------

``pps_out`` rises in the first cycle whose PTP time, as timestamps take it
(section 4.7), shows a new second reached by counting. That is a cycle c
whose time has a seconds value above that of cycle c - 1 while neither a set
nor a step took effect between the two. It stays high for ``PPS_WIDTH`` cycles. A set
or a step never makes an edge, and a second reached in the cycle in which a
set or step takes effect makes none. A new second reached while the pulse is
high and the gate below is open restarts its width. A write to
``CLOCK_STATE``, ``PPS_CTRL`` or ``PPS_WIDTH`` applies to edges from the
fourth cycle after the write's response on.

A pulse starts only while ``PPS_CTRL`` bit 0 is set and ``CLOCK_STATE`` is 1
(locked) or 2 (holdover within its limit). A pulse in progress when either
changes completes its width, so no shortened pulse is made. ``PPS_WIDTH`` = 0
makes no pulse.

``event_in[0]``, ``event_in[1]`` and ``pps_in`` are captured alike. Each
rising edge puts the PTP time of the first rising edge of ``clk`` that
samples the input high into a FIFO of 4 entries for that input, so the
captured time is at most one clock period after the edge. An input must stay
high and low for at least two cycles each. An edge captured within four
cycles of a set or step may carry the time from before or after it. An edge
that finds its FIFO full, after a pop in the same cycle has been served, is
lost and counts in ``EVT_OVF`` of its input. Section 4.12 gives the
read rules.

3.12 Operating modes
--------------------

``CTRL`` bits 6:4 select the mode. The table lists the five modes and the
role of each port. Ring-to-ring forwarding, suppression, own-frame removal,
the transparent clock and peer delay work in every HSR mode exactly as in
DANH (sections 3.2 to 3.10).

======  ==================  ==========================  ==========================================
Code    Mode                Ports A and B               Interlink
======  ==================  ==========================  ==========================================
0       DANH                HSR ring                    the node's upper layers
1       DANP                PRP LAN A and LAN B         the node's upper layers
2       HSR-SAN RedBox      HSR ring                    a LAN of singly attached nodes (SANs)
3       HSR-PRP RedBox      HSR ring                    one PRP LAN (``PRP_CFG`` bit 1) of the
                                                        network ``PRP_CFG`` bits 6:4 (NetId, 1
                                                        to 7)
4       QuadBox             HSR ring                    the interlink of the QuadBox half on the
                                                        other ring
======  ==================  ==========================  ==========================================

Codes 5 to 7 are reserved. A write to ``CTRL`` is accepted only if its mode
field equals the current mode or every enable bit of ``CTRL`` is clear
before the write, and the new mode is not reserved. Any other write to
``CTRL`` is ignored as a whole, sets ``STATUS`` bit 2 and ``IRQ_STATUS`` bit
13. ``STATUS`` bit 2 clears at the next accepted ``CTRL`` write. An accepted
write that changes the mode clears ``STATUS`` bit 0 and sweeps the duplicate
table, the node table and the residence tables as after reset (section 5),
and every port is held as during initialization until ``STATUS`` bit 0 rises
again, no later than 4,096 cycles after the write, except that a frame
already leaving an egress is sent to its end, also when its consumer holds
``tready`` low into the sweep, and the sweep then lasts until that end. No entry learned in one
mode is seen in another.

A frame queued at an egress was decided, numbered and edited for the old
mode, so a mode change discards it. From the accepted write until ``STATUS``
bit 0 rises again, every egress (both ring ports, the interlink and the host
port) takes each frame at the head of its queues off the queue without
sending it, returns its cells to the pool and counts it in ``TAIL_DROP`` of
that egress and class. This holds as well for a frame that a port was still
receiving when it was disabled and that is queued during the sweep, and for a
frame that an egress took off its queue but had not started on its pins when
the write was accepted. A ring frame has started once its Start is on the
XGMII pins, and a stream frame once its first beat has been offered with
``tvalid``. A ``CTRL`` write is accepted in the cycle before its response. A
frame already leaving an egress at the write is sent to its end, and
``STATUS`` bit 0 rises only after that end. After
``STATUS`` bit 0 rises every queue is empty and the free-cell count is back to
its value after reset.

A stream frame on ``s_il`` or ``s_host`` whose first beat was taken before an
accepted mode write is discarded and never sent. Once ``tready`` rises again
its remaining beats are taken and dropped up to its ``tlast``, or up to a beat
with the start-of-frame bit, which begins a new frame as section 2.3 gives.
The cut frame counts once in ``RX`` and ``BAD_PREAMBLE`` of its port, as a
frame cut by a new start.

The rules of the path from the ring (LAN) ports to the interlink are given
below. "Delivered once" means through the duplicate verdict of sections 3.4
and 3.14. A frame is addressed to the node when its destination is ``OWN_MAC``
or a registered host address.

==========================  =============================================================================
Mode                        Ring (LAN) to interlink
==========================  =============================================================================
DANH                        delivered once, HSR tag stripped, if a multicast or addressed to the node
DANP                        store and forward. A frame with a valid trailer is delivered once, trailer
                            stripped unless ``PRP_CFG`` bit 0 is set, if a multicast or addressed to the
                            node. A frame without one is delivered as it is, with no duplicate discard,
                            under the same address rule
HSR-SAN RedBox              delivered once, HSR tag stripped, if a multicast or not addressed to the node
HSR-PRP RedBox              as HSR-SAN RedBox, and a trailer is appended carrying the tag's sequence
                            number and the RedBox's LAN. A frame whose path field carries the RedBox's
                            own NetId (bits 3:1) is not delivered
QuadBox                     delivered once with its HSR tag, if a multicast or not addressed to the node
==========================  =============================================================================

Frames from the interlink take the rules below.

==========================  =============================================================================
Mode                        Interlink to ring (LAN)
==========================  =============================================================================
DANH, HSR-SAN RedBox        HSR tag inserted with the node's sequence number, both ring ports, MARK
DANP                        trailer appended with the node's sequence number and the LAN identifier of
                            the egress (0xA on A, 0xB on B), both LANs, MARK
HSR-PRP RedBox              a frame with a valid trailer: interlink LOOKUP (section 3.14); if new, the
                            trailer is stripped and an HSR tag inserted with the trailer's sequence
                            number and the path field {NetId, LanId}, both ring ports. The trailer's
                            sequence number is used whatever its LAN identifier. A frame without a valid
                            trailer: as HSR-SAN RedBox
QuadBox                     an HSR-tagged frame: interlink LOOKUP; if new, sent unchanged (tag, path field
                            and sequence number kept) to both ring ports. An untagged frame is dropped
                            and counted in ``UNTAGGED`` of the interlink
==========================  =============================================================================

A unicast addressed to the node is never forwarded to the other ring port.
In the RedBox and QuadBox modes it is delivered to the host (kind 0) and not
to the interlink. PTP, peer-delay and supervision frames go to the host as
section 3.2 gives in every mode, and supervision frames never go to the
interlink. In DANP, PTP frames are delivered to the host only, never to the
interlink, and never carry a trailer. In HSR-PRP RedBox mode a PTP frame
delivered to the interlink has its HSR tag stripped and gets no trailer,
because each PRP LAN is a PTP path of its own.

Redundant host frames and the supervision frames of section 3.15 take the
DANH interlink-to-ring path (tag inserted, node's sequence number, MARK) in
every HSR mode, QuadBox included, and the DANP path in DANP, except that a
redundant PTP frame in DANP gets no trailer. Raw host frames go by their port
mask unchanged in every mode. The path field of every tag the block inserts
is 0 on ring A and 1 on ring B, except for the trailer frames of HSR-PRP
RedBox mode above.

In DANP a LAN port never forwards to the other LAN, and frames without an
HSR tag are not counted as ``UNTAGGED``: the ring rules of section 3.2 apply
with "no HSR tag, otherwise" replaced by the DANP delivery rule above. The
DANP path from a LAN to the interlink waits for the frame's end, so it is
outside the latency limits of section 3.5, which hold for every ring-to-ring
and ring-to-interlink path of the HSR modes. Every interlink-to-ring path
stays store and forward.

3.13 PRP trailer
----------------

The redundancy control trailer is the last six bytes of a frame before its
FCS: sequence number (2 bytes), LAN identifier (upper 4 bits) with LSDU size
(lower 12 bits), and the suffix 0x88FB. The LSDU size is the frame's length
without FCS, including the trailer and any padding before it, less 14 bytes,
or less 18 bytes with a VLAN tag. The parsers of A, B and the interlink find
it at every frame's end. A trailer is valid when its suffix is 0x88FB and its
size matches. A frame with a wrong suffix or size is a frame without trailer.
A valid trailer whose LAN identifier is not that of its port (0xA on A, 0xB
on B) is counted in ``WRONG_LAN`` of that port, and the frame is otherwise
handled as any frame with a valid trailer. On the interlink in HSR-PRP RedBox
mode, ``WRONG_LAN`` counts trailers whose LAN identifier is not the RedBox's
LAN. Frames without a valid trailer received where a trailer is expected
(LAN ports in DANP, the interlink in HSR-PRP RedBox mode) count in
``NO_TRAILER`` of their port, PTP and peer-delay frames excepted.

An appended trailer follows the frame's last byte. A frame shorter than 54
bytes without FCS is first padded with zeros to 54 bytes, so that it reaches
60 bytes with its trailer. A stripped trailer leaves the rest of the frame,
padding included, unchanged.

3.14 Duplicate discard in every mode
------------------------------------

Section 3.4 holds, with the changes below, in every mode. In DANP the LAN
ports take the place of the ring ports and the sequence number is the
trailer's, or the HSR tag's for a tagged frame on a LAN port. A DANP frame is
looked up at its end, once it has ended good, and its outcome is final then.
A new number is recorded at once, without waiting for the frame's admission,
and a frame that ended bad takes no lookup. A copy judged new whose delivery
copy is then tail-dropped at admission is therefore not replaced by the other
LAN's copy, which is judged a duplicate. The number is lost, and it is
counted as the tail drop it is.

In DANP the lookup follows the frame's end, so the skew bound of section 3.4
is counted at the lookups' arrivals at the duplicate table (section 3.5). The
late copy of number ``s`` must arrive no later than the early copy of
``s`` + 64. When both arrive in the same cycle, the older number is judged
first (section 6). When the late copy arrives after the early copy of
``s`` + 64 by less than the DANP window of section 6.1, the order of the two
is free, so the late copy may be judged stale. When it arrives later still, it
is stale.

A frame whose number is behind the window is stale. It is neither delivered
nor forwarded, in every mode, and counts in ``STALE`` of its port. The
skew-time rule is the one exception. A number that is neither in the window
nor up to 32,767 ahead of ``top`` is new when the source's entry has not been
refreshed for more than ``SKEW_TIME`` units of 2^16 cycles. It then restarts
the window at that number (``top`` becomes the number, and only its bit is
recorded). Such a frame counts in ``WINDOW_RESTART`` of its port and is
handled as new. An entry counts as not refreshed for more than ``SKEW_TIME``
units between ``SKEW_TIME`` + 1 and ``SKEW_TIME`` + 2 units after the last
frame of the source that entered the table. ``SKEW_TIME`` = 0 disables the
rule. The register must stay below the time the source's counter takes to move
32,768 numbers (about 2.2 ms at the full frame rate) and above the A/B skew in
time.

In HSR-PRP RedBox mode (trailer frames) and in QuadBox mode (tagged frames),
a frame from the interlink is looked up by its source and sequence number
when it has ended good, before it is admitted. Its outcome is final at that
time. A frame held until a ring copy's fate does not stop the lookup of later
interlink frames, and up to four (``TM_IL_DEFER``) can be held at once. Their
outcomes become known in the order of the ring copies' fates. The verdicts
are given below.

===========================================  ====================================  ==========================
Entry state for the source and number        Interlink frame                       Entry afterwards
===========================================  ====================================  ==========================
not in the table, ahead, or restarted        sent to both ring ports               both paths recorded
in the window, no copy recorded, or only a   sent to both ring ports               both paths recorded
copy that failed
in the window, a copy recorded               dropped, ``DUPLICATE`` of the         unchanged
                                             interlink counted
in the window, a ring copy still being       held until that copy's fate is        as above once settled
received                                     final, then dropped if it succeeded
                                             and sent if it failed
held by an earlier interlink frame that      dropped, ``DUPLICATE`` of the         unchanged
waits for a ring copy's fate or is being     interlink counted
sent
stale                                        dropped, ``STALE`` of the interlink   unchanged
                                             counted
===========================================  ====================================  ==========================

A ring frame whose number has both paths recorded by an interlink frame is a
duplicate, so it is neither delivered to the interlink nor, once its port's
path is recorded, forwarded again. So is a ring frame whose number an
interlink frame holds, while it waits for a ring copy's fate or is being sent
and not yet recorded, and it is not forwarded. No frame therefore circulates
between two rings or between the ring and a PRP LAN.

3.15 Supervision and node table
-------------------------------

While ``SUP_CTRL`` bit 0 is set, the block sends its own supervision frame
every ``SUP_INTERVAL`` cycles, the first one ``SUP_INTERVAL`` cycles after
the bit is set, whether or not the host port is enabled. In the two RedBox modes with ``SUP_CTRL`` bit 2 set, it also
sends one proxy frame for each proxy entry of the node table. A walker
starts at entry 0 with each own frame and visits one entry every
``SUP_INTERVAL`` / 256 cycles (rounded down), so the proxy frames are spread
across the interval.

Each frame enters the switch as a redundant host frame of the supervision
class (``SPECIAL_CLASS`` bits 6:4) and takes the path of section 3.12: an HSR
tag and one sequence number for both ring ports in the HSR modes, a trailer
in DANP, and the MARK. It is multiplexed with ``s_host`` at frame boundaries,
the two taking turns when both are waiting, so a supervision frame waits at
most one host frame and a host frame at most one supervision frame. The frame
is built as below, before its tag or trailer, and padded to 60 bytes by the
transmit path.

=======  ======  ================================================================
Offset   Bytes   Field
=======  ======  ================================================================
0        6       destination 01-15-4E-00-01-XX, XX = ``SUP_CTRL`` bits 15:8
6        6       source ``OWN_MAC``
12       2       EtherType 0x88FB
14       2       SupPath 0 (bits 15:12) and SupVersion 1 (bits 11:0)
16       2       SupSequenceNumber: one counter for own and proxy frames, 0 after
                 reset, plus 1 for each frame sent
18       8       TLV type 23 (HSR modes) or 20 (DANP), length 6, the MAC announced:
                 ``OWN_MAC`` in the own frame, the proxy entry's MAC in a proxy frame
26       8       proxy frames only: TLV type 30, length 6, ``OWN_MAC``
26 (34)  2       TLV type 0, length 0
=======  ======  ================================================================

A received supervision frame is a frame on ring port A or B, ending good,
whose destination is 01-15-4E-00-01-xx (any xx), with an HSR tag or not, with
a VLAN tag or not, with EtherType 0x88FB and SupVersion 0 or 1. Its first TLV
must have type 20 or 23 and length 6, and the frame must hold it whole.
Otherwise it counts in ``SUP_MALFORMED`` and is not used. Supervision frames
are forwarded and delivered to the host whatever this unit does with them. A
frame whose first TLV carries ``OWN_MAC``, or whose second TLV has type 30,
length 6 and ``OWN_MAC`` (a proxy frame of this node), is the node's own
frame coming back and updates the own-frame record of its port. Every other frame updates the
node table entry of the MAC in its first TLV, for its port, while ``SUP_CTRL``
bit 1 is set. Each good supervision frame taken counts in ``SUP_RX``.

The node table holds 256 entries in 64 sets of 4 ways. The set of MAC m is
the exclusive or of its eight 6-bit groups, m[5:0] ^ m[11:6] ^ ... ^
m[47:42]. An entry holds the MAC, a kind (ring node, or proxy learned from
the interlink), a last-seen time for path A and for path B, and a one-path
flag. Times are counted in units of ``SUP_UNIT`` cycles by a 16-bit counter
that starts at 0 after reset (``SUP_TIME``).

The table is updated as below. A new entry takes the lowest free way of its
set. A new node whose set is full is not stored and counts in ``NODE_FULL``,
with ``IRQ_STATUS`` bit 14.

=====================================  ===============================================================
Event                                  Entry
=====================================  ===============================================================
supervision on port P, MAC known       last-seen of P set to now; a proxy entry becomes a ring node
supervision on port P, MAC new         new ring node, both last-seen times set to now
learn, MAC known as proxy              both last-seen times set to now
learn, MAC known as ring node          unchanged
learn, MAC new                         new proxy entry, both last-seen times set to now
=====================================  ===============================================================

Learning happens in the two RedBox modes only. The source of every interlink
frame, unless it is a multicast address or ``OWN_MAC``, is offered as a learn
when its header has been parsed. The table serves one read-modify-write at a
time, in the priority order supervision of A, supervision of B, learn, the
sweep, and host reads with the proxy walker. Each port keeps one supervision
update waiting, which is enough because a supervision frame lasts at least 21
cycles. A learn offer waits in one register until the table serves it, and an
offer of the MAC already waiting merges with it. The register is served within
9 cycles of the offer while supervision frames arrive at most at line rate,
which is sooner than the next interlink frame of 60 bytes or more (15 cycles)
can offer again. No learn is therefore dropped at line rate. An offer of
another MAC that finds the register still waiting is dropped and counts in
``LEARN_DROP``, because the next frame of that source offers it again. A
mode change and a disabled interlink (``CTRL`` bit 2 clear) empty the
register without a count, and no offer is taken while the interlink is
disabled, so no learn offered in the old mode reaches the table after the
sweep.

The sweep visits one set every ``SUP_SWEEP`` cycles, in set order, so every
set is visited within 64 x ``SUP_SWEEP`` cycles. Ages are now minus a
last-seen time, modulo 2^16. A ring node whose ages on both paths exceed
``SUP_FORGET``, or a proxy entry whose age exceeds it, is freed. A ring node
whose age on one path is at most ``SUP_BREAK`` - 2 while its age on the other
exceeds ``SUP_BREAK`` gets its one-path flag. The margin of two units keeps a
node that leaves the ring, whose two ages grow together, from being flagged. When the flag rises it counts in
``RING_BREAK`` and sets ``IRQ_STATUS`` bit 10. A ring node whose ages are both
at most ``SUP_BREAK`` has its flag cleared. ``SUP_FORGET`` and ``SUP_BREAK``
must be below 32,768 units, and the sweep must visit every set at least once
in 16,384 units, so that no age is read after its counter wrapped.

The own-frame records hold the time the node's own frame was last seen on A
and on B. At every sweep visit, while ``SUP_CTRL`` bit 0 is set, they are
judged like an entry: the own one-path flag (``SUP_STATUS`` bit 0) rises,
counts in ``RING_BREAK`` and sets ``IRQ_STATUS`` bit 10 when one record's age
is at most ``SUP_BREAK`` - 2 and the other's exceeds ``SUP_BREAK``, and clears
when both are at most ``SUP_BREAK``. A record never seen since reset or since the bit was
set counts as seen when the bit was set. A break anywhere in the ring is
therefore seen even with no other node on it. In DANP the two paths are the
two LANs.

The host reads an entry by writing its index (set x 4 + way) to
``NODE_INDEX``. The entry's fields are latched into ``NODE_INFO``,
``NODE_MAC_LO`` and ``NODE_SEEN`` within 64 cycles, when ``NODE_INFO`` bit 31
rises. ``NODE_COUNT`` gives the number of valid entries. Reset and a mode
change free every entry and clear both own-frame records.

3.16 Servo and time-source monitor
----------------------------------

The servo disciplines PTP time to one grandmaster, named by ``GM_ID`` (its
clockIdentity) and ``SERVO_DOMAIN``, seen through ring port A, through ring
port B, and to an external PPS on ``pps_in``. It runs while ``SERVO_CTRL``
bit 0 is set. Bits 1, 2 and 3 enable the sources A, B and PPS. All values
below are in units of 2^-16 ns unless stated, and every division by a power
of two rounds toward minus infinity.

3.16.1 Samples
~~~~~~~~~~~~~~

Each ring port has a receiver. It takes PTP frames received on its port that
end good, with or without VLAN and HSR tags, with versionPTP 2, the
domainNumber ``SERVO_DOMAIN`` and a sourcePortIdentity whose clockIdentity is
``GM_ID``, holding at least 44 bytes of PTP message. It ignores every other
frame. A frame is taken only if ``SERVO_CTRL`` bit 0 and its source bit were
set when its first beat reached the receiver, 5 cycles after its SFD was on
the pins for a Start in lane 0 and 4 cycles for the other lanes, and are
still set at its end. The receiver reads its port's receive stream in every mode, whatever
the rules of sections 3.2 and 3.12 do with the frame, so an untagged Sync on
an HSR ring port, which is dropped there and counted in ``UNTAGGED``, is still
a sample. A Sync (messageType 0) with twoStepFlag set becomes the port's pending
Sync, which holds its sequenceId, its correctionField cS and its ingress
timestamp t2 (section 4.7). A pending Sync that is replaced by a new Sync
counts in ``FU_MISSING`` of the port. A Follow_Up (messageType 8) whose
sequenceId is that of the pending Sync makes a sample and clears the pending
Sync. Any other Follow_Up counts in ``FU_UNMATCHED`` of the port and is
ignored. A Sync with twoStepFlag clear makes a sample at once (with cF = 0),
and replaces a pending Sync as above.

A sample is the offset of PTP time from the grandmaster,

    O = t2 - T - cS - cF - D - A,

where T is the Follow_Up's preciseOriginTimestamp (the Sync's
originTimestamp for a one-step Sync), cF the Follow_Up's correctionField, D
the port's ``PD_DELAY`` times 2^8 and A the port's ``ASYM`` register. These are
the signs with which the transparent clock of section 3.9 adds link delay and
asymmetry. The receiver forms C = cS + cF + D + A. A sample with C at or beyond
plus or minus 10^9 x 2^16 is not used and counts in ``SAMPLE_RANGE``. Otherwise
O is held as whole seconds s and a remainder f, 0 <= f < 10^9 x 2^16, with O =
s x 10^9 x 2^16 + f. A sample with s at or beyond plus or minus 2^31 is not used
and counts in ``SAMPLE_RANGE``. Each used sample counts in ``SAMPLES`` of its
source.

The phase phi of a sample is its signed distance to the nearest whole second
W. When f < 5 x 10^8 x 2^16, phi = f and W = s. Otherwise phi = f - 10^9 x
2^16 and W = s + 1. In both cases O = W x 10^9 x 2^16 + phi.

The PPS source takes each ``pps_in`` capture (section 3.11) when it is
captured. With the captured time's nanoseconds n and fraction r, its sample is
phi_P = n x 2^16 + r when n < 5 x 10^8, otherwise n x 2^16 + r - 10^9 x 2^16,
minus ``PPS_DELAY`` x 2^16. It counts in ``SAMPLES`` of the PPS and replaces
the previous PPS sample. The PPS measures phase only. An edge lost to a full
capture FIFO gives no sample, so the host must keep that FIFO drained while
the PPS source is enabled.

3.16.2 Rounds and vote
~~~~~~~~~~~~~~~~~~~~~~

Samples are voted in rounds. The first ring sample opens a round with its
sequenceId. The round closes as soon as every enabled ring port has given a
sample of that sequenceId, or ``ROUND_WAIT`` cycles after it opened, whichever
comes first. A round with one ring source enabled therefore closes at its
sample. A ring sample with another sequenceId while a round is open closes the
open round first and then opens a new one. A ring source that is not enabled
gives no samples. While neither ring source is enabled, each PPS sample closes
a round of its own at once. The PPS takes part in a ring round if it is
enabled, its sample was captured no more than ``PPS_AGE`` cycles before the
round closes, and no step came after the capture.

Each source taking part gets a relative value against a reference whole
second W_ref, which is W of ring A if A takes part, else W of ring B, else 0.
The relative value is r = phi for the PPS and for the reference source, and r
= (W - W_ref) x 10^9 x 2^16 + phi for the other ring source, taken as 2^62 with
the sign of W - W_ref when W and W_ref differ by more than 1. Two sources agree
when their relative values differ by at most ``VOTE_THRESHOLD`` x 2^16. The
vote is 2F+1 with F = 1, by the rule for the number of sources taking part
given below.

===============  ==============================================================  ==========================
Sources          Rule                                                            Relative value used, m
===============  ==============================================================  ==========================
three            if exactly one pair agrees, the third source is rejected;       median; or floor of the
                 if no pair agrees, no majority                                  mean of the pair; or none
two              agree, or no majority                                           floor of the mean, or none
one              not voted                                                       its value
===============  ==============================================================  ==========================

A rejected source is flagged in ``SERVO_STATUS``, counts in ``REJECT`` of the
source and sets ``IRQ_STATUS`` bit 11. A round without majority flags every
source taking part, counts in ``NO_MAJORITY`` and sets ``IRQ_STATUS`` bit 11.
It uses no offset. A round that uses an offset uses O_used = W_ref x 10^9 x
2^16 + m. The whole seconds of an offset therefore always come from a ring
source, and with only the PPS taking part the servo keeps the seconds it has.

When A and B agree, the vote follows the table with W_ref from ring A. This
includes rounds in which W_A and W_B differ but the offsets meet across a half
second, and a grandmaster step seen alike on both rings, which still steps.

Ring A and ring B disagree on whole seconds when both take part, W_A differs
from W_B, and A and B do not agree by the relative values above (W_ref from
ring A). The PPS measures phase only, so it never settles such a round, and the
table above is not applied to all three sources. The round is decided instead
by the clock state at the time it is voted, which includes the outcome of every
earlier round.

- In LOCKED and HOLDOVER, when exactly one of W_A and W_B is 0 (its offset is
  within half a second of the local clock), that ring source becomes the
  reference and W_ref is 0. The other ring source is rejected as above. The
  reference source and the PPS, if it takes part, are then voted by the table
  for their number, so two sources agree or have no majority and one source is
  not voted. A round left without majority is handled as above, and the
  rejected source is among the sources it flags.
- In any other state, or when neither W_A nor W_B is 0, the round has no
  majority.

A round in which exactly one ring source takes part is decided by the rule
below, which depends on the source enables and on the clock state at the time
the round is voted.

- While both ring sources are enabled (``SERVO_CTRL`` bits 1 and 2) and the
  clock is LOCKED or HOLDOVER, a lone ring source whose W is not 0 is not
  used. It is rejected as above. The round goes on with the remaining sources
  by the table. If the PPS takes part it is the one source, not voted, so
  W_ref is 0, its phase is disciplined and the servo keeps its seconds.
  Otherwise no source is left, the round uses no offset, and like a round
  without majority it is counted as missed when the round timer runs out.
- With only one ring source enabled, or in any state other than LOCKED and
  HOLDOVER, or when its W is 0, the lone ring source's whole seconds stand.

During a break of one ring direction, a true grandmaster step seen through
the other direction alone is therefore not followed while the clock stays
LOCKED or HOLDOVER. Without the PPS those rounds count as missed, so the clock
goes to HOLDOVER and, after ``HOLDOVER_LIMIT``, to UNSYNCHRONIZED, where the
next offset steps. With the PPS the clock stays LOCKED on the phase of the PPS
with the old seconds, while ``REJECT`` of the ring source counts and
``IRQ_STATUS`` bit 11 tells the firmware.

3.16.3 Servo
~~~~~~~~~~~~

The nominal addend N is the 40-bit value of ``PHC_ADDEND_NS`` and
``PHC_ADDEND_FRAC`` (units of 2^-32 ns a cycle). The servo keeps a signed
integral I of 40 bits, 0 when the servo is enabled. Kp and Ki are each a
signed 16-bit mantissa M and a shift S (``KP``, ``KI``), and X * K stands for
floor(M x X / 2^S).

A round with an offset steps when W_ref is not -1, 0 or 1, or when the
magnitude of O_used exceeds ``STEP_THRESHOLD`` x 2^16. A step moves PTP time
by -O_used cut to whole nanoseconds. With n = floor(m / 2^16), the step is by
-W_ref seconds and -n nanoseconds, normalized to seconds and 0 to 10^9 - 1
nanoseconds, and is applied through the same port as a host step (section
4.7). A step keeps I and sets the addend to N + I. It drops both pending
Syncs, the open round, every closed round still queued for the vote and the
PPS sample, counts in ``STEPS`` and enters LOCKING. PTP time takes the step
about 30 cycles after the stepping round closes. Samples that arrive in that
gap count in ``SAMPLES`` and are then dropped with their rounds, which are
neither voted nor counted in ``ROUND_COUNT``.

Otherwise the offset o = O_used enters the PI servo:

    I = sat40(I - o * Ki),
    addend = clamp(N + I - o * Kp),

where sat40 saturates to -2^39 .. 2^39 - 1 and clamp to 0 .. 2^40 - 1. The
servo writes the new addend into the PHC within 200 cycles of the round's
close. ``SERVO_ADDEND`` shows the addend in use.

The servo takes one round in about 285 cycles. Rounds that close faster wait
in a queue of four, and the 200-cycle bound then counts from the cycle the
vote takes the round. A port can bring at most nine Syncs of new sequenceIds
faster than one per 285 cycles. A tenth in such a burst replaces the ninth
sample while the ninth has not been taken, and the ninth is then lost without
a count.

A Sync stamped after PTP time has taken the step is a good sample like any
other. A Sync whose SFD was stamped before PTP time took the step but that
ends after it carries the time from before the step and would make a second
step, so it is dropped without a count. A Sync with its Start in lanes 1 to
3 stamped in the first cycle of the stepped time is dropped in the same way.
A Follow_Up is never dropped this way, so one whose Sync was dropped counts in
``FU_UNMATCHED``.

A sample counts in ``SAMPLES``, and is then dropped with its round, only if
it reached the round stage before the step was requested. It reaches that
stage 16 cycles after the Terminate of its one-step Sync or Follow_Up was on
the pins, and the request comes 4 cycles before PTP time takes the step. The
sample comes one cycle later when the Terminate is in a higher lane than the
Start, one cycle later for each second that must be added to or taken from
t2 - T - C, seconds fields left out, to bring it into 0 to 1 s, and up to 15
cycles later while the sample of the other ring port is being formed, or
later still while four closed rounds wait for the vote. A sample that comes
later is dropped without a count.

3.16.4 Clock state
~~~~~~~~~~~~~~~~~~

The state machine moves on offsets, missed rounds and the holdover timer as
below. The lock counter counts consecutive offsets of magnitude at most
``LOCK_THRESHOLD`` x 2^16 in LOCKING, and is cleared on entry to LOCKING.
``LOCK_COUNT`` = 0 acts as 1.

=================  ============================  ==================================================
From               To                            When
=================  ============================  ==================================================
FREE_RUN           LOCKING                       servo enabled and a round with an offset (stepping
                                                 if beyond the step threshold)
LOCKING            LOCKED                        the lock counter reaches ``LOCK_COUNT``
LOCKED             LOCKING                       an offset of magnitude above ``UNLOCK_THRESHOLD``
                                                 x 2^16, or a step
LOCKING            LOCKING                       a step (the lock counter restarts)
LOCKED             HOLDOVER                      ``MISS_LIMIT`` consecutive missed rounds
LOCKING            FREE_RUN                      ``MISS_LIMIT`` consecutive missed rounds
HOLDOVER           LOCKED                        an offset of magnitude at most ``LOCK_THRESHOLD``
                                                 x 2^16
HOLDOVER           LOCKING                       any other offset, or a step
HOLDOVER           UNSYNCHRONIZED                ``HOLDOVER_LIMIT`` x 256 cycles in HOLDOVER
UNSYNCHRONIZED     LOCKING                       a round with an offset (stepping if beyond the
                                                 step threshold)
any                FREE_RUN                      ``SERVO_CTRL`` bit 0 cleared
=================  ============================  ==================================================

A round timer counts cycles from the servo's enable and from each round that
used an offset or was counted as missed. When it reaches ``ROUND_PERIOD``, a
round is counted as missed (``MISSED_ROUNDS``) and the timer restarts. A round
that uses an offset clears the missed count and restarts the timer. A round
without majority does neither, so it is counted as missed when the timer runs
out. ``MISS_LIMIT`` values below 2 are taken and read back as 2, so one missed
round, such as one lost Follow_Up on both ports, never leaves LOCKED.

In HOLDOVER and UNSYNCHRONIZED the addend is N + I, with I as it stood after
the last offset used. In FREE_RUN with the servo enabled the addend is N and
I is 0. A step, a Follow_Up lost on one port, or a round closed by its wait
with one sample never changes the state by itself.

``SERVO_STATE`` shows the state and every change sets ``IRQ_STATUS`` bit 12.
While the servo is enabled, ``CLOCK_STATE`` bits 1:0 follow it (LOCKED 1,
HOLDOVER 2, UNSYNCHRONIZED 3, the others 0) and gate ``pps_out`` as section
3.11 gives, and host writes of ``CLOCK_STATE``, ``PHC_ADDEND_NS``,
``PHC_ADDEND_FRAC`` and of the set and step commands of ``PHC_CMD`` are
ignored and set ``IRQ_STATUS`` bit 13. ``PHC_CMD`` bit 2 (latch) still works.
While the servo is disabled, the PHC uses the host's addend and the host
writes ``CLOCK_STATE`` as in release 2.

With the holdover addend N + I held from the last offset used, the phase
drift over a holdover of t seconds is the grandmaster's frequency error
against N + I times t. The scenarios of the test plan state the bound they
check against the model.

4. Registers
============

4.1 Access
----------

Registers are 32 bits wide at byte addresses that are multiples of 4. The
two low address bits are ignored. Writes honour ``wstrb``. A read of an undefined address returns 0 with ``OKAY``. A
write to a read-only or undefined address is ignored with ``OKAY``. Reserved
bits read as 0. The slave accepts a transfer in the first cycle after reset
ends. A write and a read in the same cycle are both served, the write
first, so the read returns the written value.
Cycles counted from a write's response are counted from the first cycle in
which ``bvalid`` is high for that write.

4.2 Map
-------

The register map is given below. Offsets are in hexadecimal, and the reset
value applies to the whole register.

===========  ====================  ====  ===========  ==================================================
Offset       Name                  Type  Reset        Fields
===========  ====================  ====  ===========  ==================================================
0000         ``ID``                RO    544D4852     "TMHR"
0004         ``VERSION``           RO    00030000     release 3.0
0008         ``STATUS``            RO    0            0 initialization done, 1 mode sweep running,
                                                      2 last ``CTRL`` write ignored
000C         ``CTRL``              RW    0            0 ring A enable, 1 ring B enable, 2 interlink enable,
                                                      3 host enable, 6:4 mode (section 3.12)
0010         ``OWN_MAC_LO``        RW    0            own MAC address bits 31:0
0014         ``OWN_MAC_HI``        RW    0            15:0 own MAC address bits 47:32
0018         ``MAX_LEN``           RW    000005F8     13:0 maximum frame length in bytes with FCS (1,528)
001C         ``AGING``             RW    00000774     15:0 entry forget time in units of 2^16 cycles
0020         ``SUPPRESS_AGE``      RW    00000400     15:0 suppression time in units of 1,024 cycles
0024         ``SPECIAL_CLASS``     RW    00000077     2:0 PTP class, 6:4 supervision class
0028         ``BUF_FREE``          RO    see 4.5      11:0 free cells now, 27:16 fewest free cells since the
                                                      last read of this register
002C         ``PRP_CFG``           RW    00000010     0 trailer keep (DANP delivery), 1 RedBox LAN (0 A,
                                                      1 B), 6:4 NetId of HSR-PRP RedBox mode
0030         ``SKEW_TIME``         RW    00000008     15:0 skew time in units of 2^16 cycles (section 3.14)
0040+8n      ``HOST_ADDR_LO``      RW    0            registered address n (0 to 3), bits 31:0
0044+8n      ``HOST_ADDR_HI``      RW    0            15:0 bits 47:32, 31 valid
0060+4p      ``PCP_MAP``           RW    00FAC688     ingress port p: 3c+2:3c class of PCP c, 26:24 default
0070+4e      ``STRICT``            RW    1            egress e: 3:0 number of strict classes (0 to 8)
0080+20e+4c  ``QUANTUM``           RW    000005F8     egress e, class c: 15:0 DRR quantum in bytes
0100+20e+4c  ``QUEUE``             RW    see 4.5      egress e, class c: 11:0 reservation, 27:16 limit (cells)
0180         ``PHY_RX_LAT_A``      RW    0            ring A receive PHY latency, ns in 16.16
0184         ``PHY_TX_LAT_A``      RW    0            ring A transmit PHY latency, ns in 16.16
0188         ``ASYM_A``            RW    0            ring A asymmetry, signed ns in 16.16 (section 3.9)
0190         ``PHY_RX_LAT_B``      RW    0            ring B, as for A
0194         ``PHY_TX_LAT_B``      RW    0
0198         ``ASYM_B``            RW    0
0200         ``PHC_CMD``           WO    0            0 set, 1 step, 2 latch (write 1)
0204         ``PHC_SEC_HI``        RW    0            15:0 seconds 47:32 for set
0208         ``PHC_SEC_LO``        RW    0            seconds 31:0 for set, signed seconds for step
020C         ``PHC_NS``            RW    0            nanoseconds for set and step (below 10^9)
0220         ``PHC_LATCH_SEC_HI``  RO    0            15:0 latched seconds 47:32
0224         ``PHC_LATCH_SEC_LO``  RO    0            latched seconds 31:0
0228         ``PHC_LATCH_NS``      RO    0            latched nanoseconds
022C         ``PHC_LATCH_FRAC``    RO    0            15:0 latched 2^-16 ns
0230         ``PHC_ADDEND_NS``     RW    3            7:0 nanoseconds added each cycle
0234         ``PHC_ADDEND_FRAC``   RW    33333333     fraction added each cycle, 2^-32 ns
0240         ``CLOCK_STATE``       RW    0            1:0 clock state (section 4.11)
0244         ``PPS_CTRL``          RW    0            0 PPS output enable
0248         ``PPS_WIDTH``         RW    01DCD650     27:0 PPS pulse width in cycles (100 ms)
0250         ``CLOCK_ID_HI``       RW    0            clockIdentity bits 63:32
0254         ``CLOCK_ID_LO``       RW    0            clockIdentity bits 31:0
0258         ``PTP_CFG``           RW    0            7:0 domainNumber, 11:8 majorSdoId, 23:16
                                                      logMessageInterval (signed) of Pdelay_Req
0260+20i     ``EVT_INFO``          RO    0            input i: 2:0 entries (0 to 4), 31 head entry valid
0264+20i     ``EVT_SEC_HI``        RO    0            input i head entry: 15:0 seconds 47:32
0268+20i     ``EVT_SEC_LO``        RO    0            input i head entry: seconds 31:0
026C+20i     ``EVT_NS``            RO    0            input i head entry: nanoseconds
0270+20i     ``EVT_FRAC``          RO    0            input i head entry: 15:0 2^-16 ns; a read pops it
0300         ``IRQ_STATUS``        W1C   0            see 4.9
0304         ``IRQ_ENABLE``        RW    0            same bits as ``IRQ_STATUS``
0310         ``TS_COUNT``          RO    0            4:0 entries in the transmit timestamp FIFO
0314         ``TS_INFO``           RO    0            7:0 tag, 9:8 egress port, 31 valid (head entry)
0318         ``TS_SEC_HI``         RO    0            15:0 head entry seconds 47:32
031C         ``TS_SEC_LO``         RO    0            head entry seconds 31:0
0320         ``TS_NS``             RO    0            head entry nanoseconds
0324         ``TS_FRAC``           RO    0            15:0 head entry 2^-16 ns; a read pops the entry
0400         ``TC_CTRL``           RW    0            0 transparent clock enable
0404         ``TC_AGE``            RW    00001388     15:0 residence entry age in units of 2^16 cycles
0800         ``SERVO_CTRL``        RW    0            0 servo enable, 1 source A, 2 source B, 3 source PPS
0804         ``SERVO_STATE``       RO    0            2:0 state: 0 FREE_RUN, 1 LOCKING, 2 LOCKED,
                                                      3 HOLDOVER, 4 UNSYNCHRONIZED
0808         ``SERVO_STATUS``      RO    0            last round: 2:0 sources taking part (0 A, 1 B,
                                                      2 PPS), 6:4 sources flagged, 8 no majority,
                                                      9 not voted (one source), 10 stepped
0810         ``GM_ID_HI``          RW    0            grandmaster clockIdentity bits 63:32
0814         ``GM_ID_LO``          RW    0            grandmaster clockIdentity bits 31:0
0818         ``SERVO_DOMAIN``      RW    0            7:0 domainNumber of the grandmaster
0820         ``KP``                RW    0            15:0 mantissa (signed), 21:16 shift
0824         ``KI``                RW    0            15:0 mantissa (signed), 21:16 shift
0828         ``STEP_THRESHOLD``    RW    000F4240     29:0 ns (1 ms)
082C         ``LOCK_THRESHOLD``    RW    00000064     29:0 ns (100 ns)
0830         ``UNLOCK_THRESHOLD``  RW    000003E8     29:0 ns (1 us)
0834         ``VOTE_THRESHOLD``    RW    000003E8     29:0 ns (1 us)
0838         ``LOCK_COUNT``        RW    00000004     7:0 offsets within the lock threshold in a row
083C         ``MISS_LIMIT``        RW    00000003     7:0 missed rounds before holdover (at least 2)
0840         ``ROUND_WAIT``        RW    0004C4B4     round wait in cycles (1 ms)
0844         ``ROUND_PERIOD``      RW    1BF08EB0     missed-round period in cycles (1.5 s)
0848         ``HOLDOVER_LIMIT``    RW    045D964B     holdover limit in units of 256 cycles (60 s)
084C         ``PPS_DELAY``         RW    0            signed ns subtracted from the PPS phase
0850         ``PPS_AGE``           RW    12A05F20     oldest PPS sample a round takes, cycles (1 s)
0860+8s      ``OFFSET_HI``         RO    0            source s (0 A, 1 B, 2 PPS, 3 used) in the last
0864+8s      ``OFFSET_LO``         RO    0            round: signed 64-bit offset, saturated
0880         ``SERVO_ADDEND_HI``   RO    3            7:0 addend in use, ns
0884         ``SERVO_ADDEND_LO``   RO    33333333     addend in use, 2^-32 ns
0888         ``INTEGRAL_HI``       RO    0            integral I bits 39:32, sign-extended
088C         ``INTEGRAL_LO``       RO    0            integral I bits 31:0
0890         ``ROUND_COUNT``       RO    0            rounds voted since reset
0900         ``SUP_CTRL``          RW    0            0 transmit enable, 1 node table enable, 2 proxy
                                                      frames enable, 15:8 destination byte XX
0904         ``SUP_INTERVAL``      RW    2540BE40     supervision interval in cycles (2 s)
0908         ``SUP_UNIT``          RW    00098968     23:0 cycles per time unit (2 ms)
090C         ``SUP_FORGET``        RW    00007530     14:0 forget time in units (60 s)
0910         ``SUP_BREAK``         RW    00000BB8     14:0 break time in units (6 s)
0914         ``SUP_SWEEP``         RW    00010000     23:0 cycles between two set visits
0918         ``NODE_INDEX``        RW    0            7:0 entry to read (set x 4 + way)
091C         ``NODE_INFO``         RO    0            15:0 MAC bits 47:32, 16 valid, 17 proxy, 18 one
                                                      path, 31 fields latched
0920         ``NODE_MAC_LO``       RO    0            MAC bits 31:0
0924         ``NODE_SEEN``         RO    0            15:0 last-seen A, 31:16 last-seen B, in units
0928         ``NODE_COUNT``        RO    0            8:0 valid entries
092C         ``SUP_STATUS``        RO    0            0 own one-path flag
0930         ``SUP_TIME``          RO    0            15:0 time in units
0934         ``SUP_SEQ``           RO    0            15:0 next SupSequenceNumber
0500+40p     ``PD_CTRL``           RW    0            ring port p: 0 responder enable, 1 initiator enable,
                                                      2 responder one-step, 11:8 averaging depth k
0504+40p     ``PD_INTERVAL``       RW    12A05F20     request interval in cycles (1 s)
0508+40p     ``PD_MAX_DELAY``      RW    00EA6000     largest delay sample, signed, 2^-8 ns (60 us)
050C+40p     ``PD_MIN_DELAY``      RW    FFFFF000     smallest delay sample, signed, 2^-8 ns (-16 ns)
0510+40p     ``PD_LOSS_LIMIT``     RW    00000003     7:0 failed exchanges in a row before a restart,
                                                      0 never
0514+40p     ``PD_STATUS``         RO    0            0 delay valid, 1 ratio valid, 2 response
                                                      outstanding
0518+40p     ``PD_DELAY``          RO    0            averaged meanLinkDelay, signed, 2^-8 ns
051C+40p     ``PD_NRR``            RO    0            averaged neighborRateRatio - 1, signed, 2^-32
1000+80p+8k  ``CNT_LO``            RO    0            port p counter k, bits 31:0 (section 4.8)
1004+80p+8k  ``CNT_HI``            RO    0            15:0 bits 47:32, latched by the ``CNT_LO`` read
1400+40e+8c  ``DROP_LO``           RO    0            tail drops at egress e, class c, bits 31:0
1404+40e+8c  ``DROP_HI``           RO    0            15:0 bits 47:32
1600         ``EVICT_LO``          RO    0            duplicate-table evictions
1604         ``EVICT_HI``          RO    0
1608+10e     ``ORPHAN_LO``         RO    0            ring egress e: orphan Follow_Up messages dropped
160C+10e     ``ORPHAN_HI``         RO    0
1610+10e     ``REPLACE_LO``        RO    0            ring egress e: residence entries replaced while in use
1614+10e     ``REPLACE_HI``        RO    0
1640+8i      ``EVT_OVF_LO``        RO    0            capture input i: edges lost to a full FIFO
1644+8i      ``EVT_OVF_HI``        RO    0
1700+40p+8k  ``PD_CNT_LO``         RO    0            ring port p, peer-delay counter k (section 4.14)
1704+40p+8k  ``PD_CNT_HI``         RO    0
1800+8k      ``SERVO_CNT_LO``      RO    0            servo counter k (section 4.15)
1804+8k      ``SERVO_CNT_HI``      RO    0
1880+8k      ``SUP_CNT_LO``        RO    0            supervision counter k (section 4.16)
1884+8k      ``SUP_CNT_HI``        RO    0
===========  ====================  ====  ===========  ==================================================

Ports and egresses are numbered 0 ring A, 1 ring B, 2 interlink, 3 host.
Capture inputs are numbered 0 ``event_in[0]``, 1 ``event_in[1]``, 2
``pps_in``. Every counter of the map is a 48-bit counter read as section 4.8
gives.

4.3 Control
-----------

``CTRL`` enables each port. A disabled ring port ignores its input at frame
boundaries, sends idles and is never chosen as a destination. A disabled
interlink or host port holds its ``tready`` low and is never chosen as a
destination. A change takes effect at the next frame boundary of each port.
A disabled port finishes the frame it is sending, which includes a frame
already taken off its queue when the change takes effect. On a ring port
such a frame can start up to 63 cycles after the write, or until a mode write
is accepted, whichever is first. A frame it has not started by then is
dropped and counted as below. Every frame queued
for it after that is taken off its queue unsent, its cells are returned to the pool
and it counts in ``TAIL_DROP`` of that egress and class, as at a mode change
(section 3.12), so a disabled port holds no buffer cells.
The mode field is changed only while every port is disabled (section 3.12).

Registers that steer forwarding (``OWN_MAC``, ``HOST_ADDR``, ``PCP_MAP``,
``SPECIAL_CLASS``, ``QUEUE``, ``QUANTUM``, ``STRICT``, ``MAX_LEN``) can be
written while traffic flows. A frame in flight is handled wholly with either
the old or the new value of each field, never a mixture.

4.4 Maximum length and aging
----------------------------

A ring frame longer than ``MAX_LEN`` bytes with its FCS is cut there, dropped
and counted as oversize, and if it was cut through it leaves with a stomped
FCS. Interlink and host frames longer than ``MAX_LEN`` - 4 bytes are dropped
and counted as oversize.

An entry of the duplicate table is removed between ``AGING`` and
``AGING`` + 2 units (of 2^16 cycles) after its last refresh. ``AGING`` = 0
disables aging. The reset value, 1,908 units, is 400.1 ms.

4.5 Queues
----------

A queue's reservation is the number of cells (64 bytes each) kept for it
alone, and its limit the most it may hold. The buffer has 2,048 cells, or 512
or 256 cells in the smaller builds (Switch datasheet, section 2.1.1). In
every build the block keeps 21 cells for itself: one that always stays in the
free list, two spare cells for each of the four ingress writers, and six for
each ring ingress to store the start of a frame before its decision. In DANP
each ring ingress keeps a frame of ``MAX_LEN`` - 4 bytes more, because a LAN
frame is stored whole before its decision. The shared pool holds the other
cells less the sum of the reservations.

The reset value of ``QUEUE`` is a reservation of 0 and a limit of 2,047 cells
for classes 0 to 6. Class 7 has a limit of 2,047 and a reservation that
follows the build, so that the pool left at reset holds three frames of the
reset ``MAX_LEN`` (25 cells each) in every mode. The table below gives the
reset reservation of class 7, the shared pool at the reset values and the
``BUF_FREE`` value of an empty buffer for each build.

==========  =====================  ===========  ============  ================
Cells       Class 7 reservation    Pool         Pool in DANP  ``BUF_FREE``,
                                                              empty buffer
==========  =====================  ===========  ============  ================
2,048       52 (``00000034``)      1,819        1,769         08000800
512         52 (``00000034``)      283          233           02000200
256         26 (``0000001A``)      131          81            01000100
==========  =====================  ===========  ============  ================

A stream frame waits for its precharge (section 3.3), so reservations written
later must leave the pool room for it. A pool smaller than the precharge holds
off every interlink or host frame that needs it.

Every frame is stored with a 20-byte timestamp prefix, because its first cell
is written before the decision, so a frame of L bytes without FCS occupies
1 + ceil((L - 44) / 64) cells (one cell for L up to 44).

``BUF_FREE`` shows the cells that no frame holds, which is the cell count of
the build when the buffer is empty and initialization is done, and the fewest
there have been since the register was last read. Both fields are 12 bits wide
in every build and hold the count unsigned, with zeros above it. A read
returns both and restarts the low-water mark from the current count, so the
buffer's peak occupancy over an interval is the cell count minus the
low-water mark read at its end. Before initialization is done both fields
read 0.

4.6 Class map
-------------

The reset value of ``PCP_MAP`` maps PCP c to class c and untagged frames to
class 0.

4.7 PHC
-------

Writing ``PHC_CMD`` bit 0 sets the clock to ``PHC_SEC_HI``, ``PHC_SEC_LO``
and ``PHC_NS`` with a zero fraction. Writing bit 1 steps it by ``PHC_SEC_LO``
seconds (signed) plus ``PHC_NS`` nanoseconds. Writing bit 2 latches the whole
time into the ``PHC_LATCH`` registers at once. The new time is seen by
timestamps taken from the fourth cycle after the write's response on. The
clock advances by ``PHC_ADDEND_NS`` + ``PHC_ADDEND_FRAC`` x 2^-32 ns each
cycle. A write to either addend register takes effect from the same fourth
cycle after its response. The time of that cycle is the last one reached
with the old addend, and every later cycle adds the new one. The two
registers take effect separately, each with its own write.

A timestamp is the PHC time of the cycle in which the SFD is on the XGMII
pins, plus 0.8 ns for each lane the SFD sits above lane 0, minus the port's
receive PHY latency on receive and plus its transmit PHY latency on transmit.
A write to ``PHY_RX_LAT`` or ``PHY_TX_LAT`` applies to every frame whose
Start is on the port's XGMII pins in the cycle before the write's response
or later, and an earlier frame takes the old value.

4.8 Counters
------------

Counters are 48 bits wide and never wrap before 2^48. A read of ``CNT_LO``
latches bits 47:32 of the same counter into the value that the next read of
``CNT_HI`` returns, so the pair is consistent while the counter increments.
Every event is counted, even when several ports count into one counter in the
same cycle. The counters of each port p are listed below.

===  ==================  =========================================================
k    Name                Counts, for port p
===  ==================  =========================================================
0    ``TX``              frames sent on p (stomped frames included)
1    ``RX``              frames received on p (every frame that ended, any status), on the
                         host port also the supervision frames the node sends (section 3.15)
2    ``UNIQUE``          HSR frames received on p and judged new
3    ``DUPLICATE``       HSR frames received on p and judged duplicates
4    ``WRONG_LAN``       PRP trailers with the wrong LAN identifier (section 3.13)
5    ``FCS_ERROR``       frames received on p with a bad FCS (ring), or the bad-frame bit (streams)
6    ``RUNT``            frames received on p shorter than 64 bytes (ring) or 14 bytes (streams)
7    ``OVERSIZE``        frames received on p longer than ``MAX_LEN``
8    ``STALE``           frames received on p behind the window, neither delivered nor forwarded
9    ``UNTAGGED``        frames without an HSR tag dropped at ring port p
10   ``OWN``             own frames removed at ring port p
11   ``BAD_PREAMBLE``    ring frames with a bad preamble or SFD, or stream frames cut by a new start
                         or by a mode write (section 3.12)
12   ``SUPPRESSED``      HSR frames received on p not forwarded because a copy was seen before
                         or because they are stale
13   ``LENGTH_ERROR``    HSR frames received on p that outgrew the length of their LSDU size
                         (section 3.7)
14   ``NO_TRAILER``      frames received on p without a valid trailer where one is expected
                         (section 3.13)
15   ``WINDOW_RESTART``  frames received on p that restarted their source's window (section
                         3.14)
===  ==================  =========================================================

A held copy (section 3.4) is counted as unique or duplicate when it is
settled.

4.9 Interrupts
--------------

``irq`` is high while any bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``. A status bit is set by its event and cleared by writing 1 to
it. An event in the same cycle as the clearing write leaves the bit set.

Bits 1 and 5 are levels: each is set while its FIFO (for bit 5, any of the
three capture FIFOs) holds an entry, so writing 1 clears it only once the
FIFO is empty. Once set, the bit stays set after the FIFO empties until a 1
is written to it.

===  ======================================================================
Bit  Event
===  ======================================================================
0    initialization done (rising edge of ``STATUS`` bit 0)
1    transmit timestamp FIFO not empty
2    transmit timestamp FIFO overflow (the new entry is lost)
3    duplicate-table eviction
4    a frame counted in ``TAIL_DROP`` at any egress, a discard at a mode change
     included
5    a capture FIFO not empty (a level, like bit 1)
6    capture FIFO overflow (an edge lost)
7    peer-delay fault on ring A: an exchange lost, double or out of bound, a
     request dropped as busy, or a restart
8    peer-delay fault on ring B, as bit 7
9    orphan Follow_Up dropped at either ring egress
10   ring break: a one-path flag raised (section 3.15)
11   a time source rejected, or a round without majority (section 3.16)
12   servo state change
13   a write ignored: ``CTRL`` while a port is enabled, or a clock write while
     the servo runs
14   node table set full
===  ======================================================================

4.10 Transmit timestamps
------------------------

A host frame with ``ts_request`` set puts an entry in the transmit timestamp
FIFO when it leaves a ring port: its tag, the egress port and the egress SFD
time. A redundant frame leaves on both ring ports and produces two entries.
The FIFO holds 16 entries. ``TS_INFO`` and the ``TS_*`` registers show the
head entry, and a read of ``TS_FRAC`` removes it.

4.11 Clock state and PPS
------------------------

``CLOCK_STATE`` holds the state of the clock for the PPS gate of section
3.11: 0 unsynchronized, 1 locked, 2 holdover within its limit, 3 holdover
past its limit. The host writes it while the servo is disabled, and it
follows the servo while the servo is enabled (section 3.16.4). ``PPS_CTRL`` bit 0
enables the output, and ``PPS_WIDTH`` gives the pulse width in cycles.

4.12 Event capture
------------------

Each capture input has a FIFO of 4 entries. ``EVT_INFO`` shows the number of
entries and whether the head entry is valid, and the other ``EVT_*``
registers of the input show the head entry. The head entry changes only when
a read of its ``EVT_FRAC`` removes it, so the fields of one capture are read
whole in any order, and reads of the three inputs can be interleaved freely.
A read of ``EVT_FRAC`` on an empty FIFO returns 0 and removes nothing. A
capture and a read of ``EVT_FRAC`` in one cycle are both served.

4.13 Transparent clock
----------------------

``TC_CTRL`` bit 0 enables the edits and the residence tables of section
3.9, and ``TC_AGE`` sets the age of an unused residence entry. The counters
``ORPHAN`` and ``REPLACE`` of each ring egress count dropped Follow_Up
messages and entries replaced before their Follow_Up came.

4.14 Peer delay
---------------

Each ring port p has the registers at 0500 + 40p and the counters at
1700 + 40p + 8k of the map. The counters are listed below.

===  ================  =========================================================
k    Name              Counts, for ring port p
===  ================  =========================================================
0    ``PD_LOST``       exchanges not complete when the next request was sent
1    ``PD_DOUBLE``     exchanges discarded for a second response or follow-up
2    ``PD_BOUND``      samples outside their bounds, each filter apart
3    ``PD_BUSY``       requests dropped while a response was outstanding
4    ``PD_RESTART``    filter restarts
5    ``PD_ANSWERED``   requests answered
===  ================  =========================================================

``PD_DELAY`` is the value the transparent clock adds for frames received on
the port (section 3.9). It is 0 after reset and holds its last value across
a restart, so the host can tell a fresh value by ``PD_STATUS`` bit 0.

4.15 Servo
----------

``SERVO_CTRL``, the grandmaster identity, the gains, thresholds and times
configure section 3.16. A write takes effect at the next round. The
``OFFSET`` registers of source s hold the sample that took part in the last
round closed, and those of s = 3 the offset used (the step's offset in a
stepping round). Sources that did not take part keep their last value. They
and ``SERVO_STATUS``, ``INTEGRAL`` and ``ROUND_COUNT`` change together when a
round closes, so a read between rounds sees one round. A ring offset beyond
the 64-bit range reads as 0x7FFF_FFFF_FFFF_FFFF or 0x8000_0000_0000_0000. The
servo counters at 1800 + 8k are listed below.

===  ==================  =========================================================
k    Name                Counts
===  ==================  =========================================================
0    ``SAMPLES_A``       samples of ring A used
1    ``SAMPLES_B``       samples of ring B used
2    ``SAMPLES_PPS``     PPS samples
3    ``FU_MISSING_A``    pending two-step Syncs of ring A replaced without Follow_Up
4    ``FU_MISSING_B``    the same for ring B
5    ``FU_UNMATCHED_A``  Follow_Ups of ring A without their Sync
6    ``FU_UNMATCHED_B``  the same for ring B
7    ``STEPS``           steps of PTP time made by the servo
8    ``REJECT_A``        rounds that rejected ring A
9    ``REJECT_B``        rounds that rejected ring B
10   ``REJECT_PPS``      rounds that rejected the PPS
11   ``NO_MAJORITY``     rounds without majority
12   ``MISSED_ROUNDS``   rounds counted as missed
13   ``SAMPLE_RANGE``    ring samples out of range
===  ==================  =========================================================

4.16 Supervision
----------------

``SUP_CTRL`` and the times configure section 3.15. The supervision counters
at 1880 + 8k are listed below.

===  =================  =========================================================
k    Name               Counts
===  =================  =========================================================
0    ``SUP_TX``         supervision frames sent, own and proxy
1    ``SUP_RX``         good supervision frames taken on A and B
2    ``SUP_MALFORMED``  supervision frames ignored as malformed
3    ``NODE_FULL``      new nodes not stored because their set was full
4    ``RING_BREAK``     one-path flags raised, entries and own frames
5    ``LEARN_DROP``     learns dropped while another learn waited
===  =================  =========================================================

4.17 Modes and trailer
----------------------

``CTRL`` bits 6:4, ``PRP_CFG`` and ``SKEW_TIME`` configure sections 3.12 to
3.14. ``PRP_CFG`` and ``SKEW_TIME`` follow the rule of section 4.3 for
registers written while traffic flows. ``PRP_CFG`` resets with NetId 1,
because every tag a DANH node sends carries NetId 0 and an HSR-PRP RedBox
with NetId 0 would deliver no ring frame to its LAN. ``STATUS`` bit 1 is set
while the sweep after a mode change runs, and bit 2 while the last ``CTRL``
write was ignored. Bit 1 clears in the cycle after bit 0 rises, so a read
in the cycle bit 0 rises sees both set.

5. Reset and initialization
===========================

Reset clears every register to its reset value and every control state and
pointer in the block. From the first clock edge at which ``rst`` is high
until initialization is done, no port accepts a transfer: ``s_il_tready``
and ``s_host_tready`` are low, ``m_il_tvalid`` and ``m_host_tvalid`` are low,
XGMII transmit sends Idles, and ring input is ignored. These outputs are
registers, so in the first cycle of a reset they still hold their values
from before it. The AXI4-Lite slave is the exception. Its ready outputs are
high from that edge, while AXI4 holds the master's valid outputs low, and it
accepts a transfer in the first cycle after ``rst`` falls.

After reset the block sweeps the duplicate table and the node table invalid
and builds the free list of the buffer. ``STATUS`` bit 0 rises when this is done, no later than
4,096 cycles after reset. Until then every ring ingress ignores frames at
frame boundaries.

A reset in mid-traffic ends every frame in progress. It also empties the
residence tables and the capture FIFOs, ends every peer-delay exchange and
outstanding response without a count, ends a PPS pulse in progress, and
restarts both peer-delay filters. It disables the servo (FREE_RUN), drops
its samples, and stops supervision until ``SUP_CTRL`` is written. A frame cut
short on
``m_il`` or ``m_host`` is followed by a frame whose first beat carries the
start-of-frame bit, by which the fabric recognizes the cut. A frame cut short
on XGMII transmit ends without a Terminate, which the neighbour sees as an
error. After reset, the AXI4-Stream inputs discard beats until a
start-of-frame bit.

The block has one clock domain, so there is no reset of a part of it.

6. Ordering and collisions
==========================

Where requests can meet on one resource the outcome is listed below.

==================================================  ==============================================================
Case                                                Outcome
==================================================  ==============================================================
copies of one source and number from two            judged in the order of section 6.1. Either way exactly one
requesters                                          copy is delivered or injected if one is intact
ring A and ring B lookups of one source waiting     the older number is judged first, and A first for the same
together                                            number, so B's copy is held and discarded if A's is intact
counter events from several ports in one cycle      all counted
counter read while it increments                    returns the value before or after the increment. The latched
                                                    high half matches the low half read
register write while a frame is in flight           the frame uses either the old or the new value of each field
PHC set or step during a timestamp                  the timestamp is taken with the old or the new time, according
                                                    to the cycle rule of section 4.7
PHC set or step while a frame is inside the node    its residence uses the free-running time, so the
                                                    step does not affect it
``IRQ_STATUS`` event and clearing write together    the bit stays set
reset while the fabric keeps sending                ``s_il_tready`` stays low until initialization is done, then
                                                    beats are discarded up to the next start-of-frame bit
timestamp FIFO full                                 the new entry is dropped and bit 2 of ``IRQ_STATUS`` set
Follow_Up lookup in the cycle its Sync is marked    the lookup sees the mark
Follow_Up lookup in the cycle its entry ages out    the Follow_Up takes the entry
two-step Sync with a key already in the table       the new Sync replaces the entry, ``REPLACE`` not counted
residence table full at a two-step Sync             the oldest entry is replaced and ``REPLACE`` counted
``TC_CTRL`` changed between a Sync and its          each frame follows the bit as it stood at its commit, so a
Follow_Up                                           Follow_Up committed after it was set and its Sync before is an
                                                    orphan
Pdelay_Req while a response is outstanding          dropped, ``PD_BUSY`` counted
second response or follow-up for one request        the exchange yields no sample, ``PD_DOUBLE`` counted once
PHC set or step during a peer-delay turnaround      the turnaround and t3 use free-running time, so it has no effect
latency or asymmetry write during an exchange       the filters restart and the exchange is discarded
restart while an exchange's arithmetic runs         the exchange's samples are discarded
Pdelay_Req due while the arithmetic runs            sent when the arithmetic ends
capture and ``EVT_FRAC`` read in one cycle          both served, the pop first, so a full FIFO takes the capture
capture input edge while its FIFO is full           the edge is lost, ``EVT_OVF`` counted, ``IRQ_STATUS`` bit 6 set
set or step in the cycle a second is reached        no PPS edge that second
``CTRL`` write changing the mode while a port       ignored as a whole, ``STATUS`` bit 2 and ``IRQ_STATUS`` bit 13
is enabled                                          set
supervision frame and host frame both waiting       they take turns at frame boundaries
supervision updates of A and B and a learn in one   A, then B, then the learn are served. The learn waits in its
cycle                                               register and is not dropped
learn offer of the MAC of the learn waiting         merged with it, one update of the entry
learn offer of another MAC while a learn waits      dropped, ``LEARN_DROP`` counted
learn waiting at a mode change or when the          cleared without a count. The interlink disable drops nothing
interlink is disabled                               else
``NODE_INDEX`` write during a sweep visit           the read is served after the visit, within 64 cycles
PPS capture in the cycle a round closes             order free: the capture may or may not take part
host clock write while the servo is enabled         ignored, ``IRQ_STATUS`` bit 13 set
``SERVO_CTRL`` bit 0 cleared while a step is due    the step is dropped, the state is FREE_RUN
``SERVO_CTRL`` bit 0 cleared after a round closed   the round is reported, and its offset, step and state
and before the servo used it, then set again        change are not applied, before or after bit 0 is set again
==================================================  ==============================================================

6.1 Order of judgement at the duplicate table
---------------------------------------------

A request arrives at the duplicate table in the cycle its ``lk_valid`` rises,
or in the cycle the table's initialization or a sweep ends (``init_done``) if
it was raised before or was waiting when the sweep started. An interlink
request raised while four interlink frames (``TM_IL_DEFER``) wait for their
settlements arrives in the cycle the first of them is settled. The table
takes an interlink request only while it holds fewer than four interlink
frames, and it holds a frame settled to be sent until it has recorded the
frame's number. A request may therefore still wait for those record writes
after its arrival, and the interlink window below includes that wait.

Two copies of one source and number from different requesters are judged in
the order of their arrival when the later one arrives at least the window
below after the earlier one. When they arrive nearer together, either may be
judged first. A copy on ring A is always judged before a copy of the same
number on ring B that arrives in the same cycle or later. The windows are
listed below.

==================================  ===================  ===================
Earlier request                     HSR modes            DANP
==================================  ===================  ===================
ring A or ring B                    9 cycles             5 cycles
interlink                           85 cycles            no interlink LOOKUP
==================================  ===================  ===================

Each window is the longest wait from arrival to issue, which the
Duplicate-table datasheet derives in its section 6.1.
