.. =============================================================================
.. fwd.rst : forwarding decision unit datasheet
.. =============================================================================

#########################
Forwarding decision unit
#########################

1. Design
=========

``tm_fwd`` makes one decision for every frame that enters the node and hands
it to the switch as a descriptor. It serves the five operating modes of
``cfg_mode`` (DANH, DANP, HSR-SAN RedBox, HSR-PRP RedBox and QuadBox) with the
units listed below. The mode is read live, because it changes only while
every port is disabled.

==================  =========  ==============================================================
Module              Instances  Function
==================  =========  ==============================================================
``tm_fwd_ring``     2          ring or LAN ports A and B: classification, lookup, decision, fate
``tm_fwd_il``       1          interlink frames: decision at the end, interlink LOOKUPs
``tm_fwd_host``     1          host frames, decided at their last beat
``tm_fwd_seq``      1          node sequence counter and MARK queue
``tm_fwd_settle``   1          settlement broadcast to the switch, kept behind held decisions
==================  =========  ==============================================================

The ports added for the operating modes are listed below. The others are
those of release 1.

===================  =====  ==================================================================
Port                 Dir    Function
===================  =====  ==================================================================
``cfg_netid``        in     NetId of HSR-PRP RedBox mode (``PRP_CFG`` bits 6:4)
``cfg_redbox_lan``   in     LAN of the RedBox, 0 A, 1 B (``PRP_CFG`` bit 1)
``end_rct``          in     trailer record of each parser (``TM_RCT_*``), with ``end_valid``
``lk_final``         out    1 when the LOOKUP is final at issue, held with ``lk_valid``
``host_beat``        in     a host beat taken by the switch
``host_beat_sof``    in     that beat is the first of its frame
``host_data``        in     data of that beat
``ev_no_trailer``    out    ``NO_TRAILER`` event per ingress port
===================  =====  ==================================================================

The descriptor bit ``RCT`` says that the frame ends with a valid trailer that
the editor is to strip. ``TAG_NEW`` asks the ring editor for the mode's
redundancy information, which is an HSR tag in the HSR modes and a trailer in
DANP.

2. Ring ports
=============

2.1 Frame slots
---------------

Each ring unit keeps the frames it has seen a header of in four slots. A slot
is written at ``hdr_valid`` with the classification of section 2.2 and every
descriptor field the header gives. The PTP sequenceId, the CRC of the
sourcePortIdentity (``PTP_SRC``) and the frame end are written into the newest
slot, because the parser reports them before the next header. Slots are
decided in order and freed in order. A frame with a header lookup is freed
only after its fate, and every other frame, a DANP frame with its LOOKUP
included, at its decision.

Every configuration field a ring frame uses is sampled once, in the cycle of
its header, so a register write while traffic flows affects a frame wholly
or not at all. ``MAX_LEN`` is the exception, because the receive MAC cuts
the frame at the value it took at the Start, before the header is seen.
Each ring MAC therefore passes that value on ``frame_max_len``, held from
the frame's first beat to the next frame's, and the slot keeps it from the
header on. It bounds the stated length and gives ``LEN`` of a frame with no
stated length (section 2.4).

2.2 Classification
------------------

A ring frame is classified by the first rule below that matches.

=====  ====================================================  ============  =======================
Rule   Condition                                             Kind          Event
=====  ====================================================  ============  =======================
1      ``SHORT``, or the frame ended before byte 32          drop          none
2      ``PDELAY`` without HSR tag, or PTP in DANP            host          none
3      no HSR tag, DANP                                      LAN           at the end (2.6)
4      no HSR tag, HSR modes                                 untagged      ``UNTAGGED``
5      ``SA`` equal to ``OWN_MAC``                           own           ``OWN``
6      otherwise                                             lookup        from the verdict
=====  ====================================================  ============  =======================

An untagged peer-delay frame is link-local, so it is never looked up and
never forwarded. An HSR-tagged frame to the peer-delay address takes rules 5
and 6 like any HSR frame. A host frame goes to the host only,
with every copy. An HSR-tagged frame on a LAN port in DANP follows rules 5
and 6 without forwarding.

2.3 Lookup and verdict
----------------------

In the HSR modes only one frame of a port holds a lookup at a time, from the
request until its fate. The request for the next lookup frame rises in the
cycle of the previous fate at the earliest, as the duplicate table requires.
When no frame is queued ahead, ``lk_valid`` rises in the cycle after
``hdr_valid``. The request carries ``SA`` and the HSR sequence number, has
``lk_final`` clear, and is held until ``lk_ready``. DANP frames are looked up
at their end instead (section 2.6).

2.4 Decision
------------

A frame is decided when it is the oldest undecided frame of its port, its
PTP sequenceId is known if it is a PTP frame, and, for a lookup frame, its
verdict has arrived. The decision is registered two cycles after the verdict.
Destinations are set as below, each only while its port is enabled. A frame
is addressed to the node when ``DA`` is ``OWN_MAC`` or a valid registered
host address.

==============  ====================================================================
Destination     Set for a lookup frame when
==============  ====================================================================
other ring      ``vd_forward`` is 1, the frame is not a unicast to the node and
                the mode is not DANP
interlink       the verdict is new or deferred, the address rule below holds, the
                frame is not a supervision frame and, in HSR-PRP RedBox mode, bits
                3:1 of its path field differ from ``cfg_netid``
host            the frame is PTP or supervision (every copy, whatever the verdict),
                or, in the RedBox and QuadBox modes, a unicast to the node with a
                new verdict
==============  ====================================================================

A delivered frame keeps ``HSR_IN`` and the tag's number in ``SEQ`` in every
HSR mode. The interlink editor strips the tag by ``HSR_IN`` except in
QuadBox mode, and appends the trailer with ``SEQ`` in HSR-PRP RedBox mode.

The address rule is "a multicast or addressed to the node" in DANH and DANP,
and "a multicast or not addressed to the node" in the RedBox and QuadBox
modes. ``vd_forward`` is 0 for a stale frame, so a stale frame is neither
delivered nor forwarded in any mode.

A deferred frame holds its delivery copy through ``HOLD``, which is set with
``HOLD_PORT`` and ``HOLD_GEN`` from the verdict. The delivery copy is the
interlink copy, or, for a unicast to a RedBox or QuadBox, the host copy. The
switch holds the host copy only of a frame that has no interlink copy, so a
PTP or supervision host copy beside a held interlink copy still goes out with
every copy.

An untagged peer-delay frame goes to the host only, and the other kinds have no
destination. ``META`` is set when the host is a destination or the frame is
PTP. ``CLASS`` is ``SPECIAL_CLASS`` for PTP and supervision frames, otherwise
``PCP_MAP`` of the port.

``LEN`` is the length that the HSR tag states, whether or not the frame has
ended by its decision, so the switch charges a frame the same cells whenever
it is decided. The stated length is formed at the header from the LSDU size
``S`` as listed below. A frame whose tag states no length has as ``LEN`` its
own length if it had ended before the cycle of the decision, and otherwise
its ``MAX_LEN`` - 4 bytes, the longest it can become. Admission charges
every non-zero ``LEN`` as it stands, so the charge never comes from a
``MAX_LEN`` written after the frame's Start. In the table, ``MAX_LEN`` is
the frame's own value.

=========================================================  ====================
Frame at the header                                        Stated length
=========================================================  ====================
no HSR tag                                                 none
``S`` below 6                                              none
``max(60, S + 14)`` untagged, ``max(60, S + 18)`` with a   that length
VLAN tag, at most ``MAX_LEN`` - 4
that length above ``MAX_LEN`` - 4                          none
=========================================================  ====================

A lookup frame whose end with a non-zero status arrived before the cycle of
its decision has not started on any egress, so it gets no destination. If that
status has the runt bit, the frame also raises none of the verdict events of
section 2.7, at its decision or at a settlement it waits for, because it is
counted as a runt only. A frame that ends bad after its decision keeps its
destinations and is stomped on the way out.

2.5 Fate
--------

The fate of a looked-up frame is given once its decision is out, its end has
arrived, its charge report has arrived and, if it has a delivery copy
(section 2.4), its admission result is in. ``fate_ok`` is 1 when the end
status is zero, the frame is not a length error, its buffered copies were not
cut and its delivery copy, if any, was not tail-dropped. Admission results
are matched to decisions in order.

A frame with a stated length whose ``end_len`` exceeds that length is a
length error, whatever the time of its decision. The unit judges this itself
at the end of the frame, because the switch can report only on buffered
copies, and a frame whose copies were all bypassed, dropped or never made
must fail as well.

The switch sends one charge report (``charge_valid``) for every decision of
a ring port, in decision order, once the frame has ended in its cell writer
and been admitted. ``charge_cut`` says that its buffered copies were cut or
end bad, because the frame is a length error or the ingress reserve ran out
before the decision. A length error or a cut frame fails like a frame with a
bad FCS, so the duplicate table undoes it and a held copy of the other port
is delivered. The cell writer registers the report after the frame's
admission result, so the fate of every looked-up frame follows its admission
result, not only that of a frame with an interlink destination.

2.6 DANP LAN frames
-------------------

A LAN frame without an HSR tag in DANP is decided at its end, with the trailer
record the parser gives with ``end_valid``. A frame that ends with a non-zero
status has no destination and takes no lookup. A good frame with a valid
trailer is looked up by its source and the trailer's sequence number, and is
then decided by the table of section 2.4 with ``RCT`` set and ``SEQ`` the
trailer's number, without forwarding. A good frame without a valid trailer
goes to the interlink under the address rule with no lookup, and a
supervision frame goes to the host in both cases. ``LEN`` is the frame's own
length. Because the decision follows the end, the switch must hold the whole
frame before it (``cfg_store_ring`` of the Switch datasheet).

An HSR-tagged frame on a LAN port (rules 5 and 6) is handled in the same way,
by its tag's number and without ``RCT``. It takes no lookup and gets no
destination when it ends bad or longer than its tag states, and only the
length error is then counted.

Every DANP lookup is final at issue. The request is raised in the cycle
after ``end_valid`` with ``lk_final`` set, because the frame's FCS result is
known then. No fate is sent for it, and the next frame's lookup does not wait
for one. The requests of a port leave in frame order, and the request
register is loaded again in the cycle its request is taken, so a request that
the table holds back delays the next one only until it is taken. Verdicts
return in request order and are kept in the frame's slot until its decision,
two cycles after the verdict. A frame slot is thus held from the header to
the decision only.

A final lookup records a new number at issue. A frame judged new whose
delivery copy is then tail-dropped at admission is therefore lost, because
the other LAN's copy of the number is judged a duplicate. It is counted by
the switch as the tail drop it is. A cut of the frame's buffered copies has
the same effect, which ``cfg_store_ring`` prevents for a single frame.

Decisions of one ring port leave at least 4 cycles apart, because the switch
registers only two decisions of a port ahead of its admission. Frames queued
behind a late verdict would otherwise leave in consecutive cycles. At line
rate in DANH no decision waits for this.

2.7 Counter events
------------------

Events are one-cycle pulses per ingress port, listed below.

=================  ==========================================================
Event              Pulsed
=================  ==========================================================
``UNIQUE``         at the decision of a new verdict, or at the settlement a
                   deferred ring verdict waits for when that settlement
                   failed
``DUPLICATE``      at the decision of a duplicate verdict, or at the
                   settlement of a deferred ring verdict when it succeeded
``STALE``          at the decision of a stale verdict
``SUPPRESSED``     at the decision of a lookup frame with ``vd_forward`` 0
``LENGTH_ERROR``   in the cycle after the end of a lookup frame that is a
                   length error (section 2.5), whatever its end status
``UNTAGGED``       at the decision of an untagged frame
``OWN``            at the decision of an own frame
``WRONG_LAN``      in the cycle after the good end of a DANP LAN frame whose
                   valid trailer has the other LAN's identifier (0xA on A,
                   0xB on B)
``NO_TRAILER``     in the cycle after the good end of a DANP LAN frame
                   without a valid trailer
=================  ==========================================================

``SUPPRESSED`` is not counted in DANP, where nothing is forwarded.

Up to four deferred verdicts per port wait for their settlements. A
settlement event is sent in a cycle without a decision event of the same
port, so no event is lost. A lookup is not requested while four are waiting.

3. Interlink and host frames
============================

3.1 Plain decisions
-------------------

Interlink and host frames are decided at their end, with the configuration
of the cycle after their last beat. A frame with a non-zero status, and an
interlink frame with ``SHORT``, has no destination. The fields of a frame
that takes no lookup are listed below.

=================  ====================================  ====================================
Field              Interlink frame                       Host frame
=================  ====================================  ====================================
destinations       rings A and B, none for an untagged   A and B when redundant, else the
                   frame in QuadBox mode                 enabled ports of ``port_mask``
``TAG_NEW``,       1, except 0 for PTP in DANP           1 when redundant, except 0 for PTP
``SEQ_NEW``                                              in DANP
``CLASS``          as for ring frames, ``PCP_MAP`` of    sideband class
                   the interlink
``META``           1 for PTP                             0
``RAW``            0                                     1 when not redundant
``HOST_TAG``,      0                                     from the sideband
``TS_REQ``
``LEN``            frame length                          frame length
=================  ====================================  ====================================

A host frame has no parsed header, so its ``VLAN_IN`` is 0 and the ring
editor finds a VLAN tag by itself. ``tm_fwd_host`` reads the EtherType from
the host beats as the switch takes them (beat 3, or beat 4 behind a VLAN
tag) to find a PTP frame. Redundant host frames, and the supervision frames
that enter as redundant host frames of the supervision class, thus take the
DANH path in every HSR mode and the DANP path in DANP.

3.2 Interlink LOOKUP
--------------------

In HSR-PRP RedBox mode a good interlink frame with a valid trailer, and in
QuadBox mode a good frame with an HSR tag, is looked up on requester 2 of the
duplicate table by its source and the trailer's or the tag's sequence number.
The outcome is given below.

==========  ====================================================================
Verdict     Decision
==========  ====================================================================
NEW         rings A and B, counted in ``UNIQUE`` of the interlink
DUP         no destination, counted in ``DUPLICATE``
STALE       no destination, counted in ``STALE``
DEFER       held in ``tm_fwd_il`` until the settlement named by the verdict, then
            no destination and ``DUPLICATE`` if it is good, rings A and B and
            ``UNIQUE`` if it failed
==========  ====================================================================

A trailer frame of HSR-PRP RedBox mode has ``TAG_NEW`` set, ``SEQ_NEW``
clear, ``SEQ`` the trailer's number, ``RCT`` set and ``PATH`` equal to
``{cfg_netid, cfg_redbox_lan}``, which the ring egress keeps. A QuadBox frame
has ``TAG_NEW`` and ``SEQ_NEW`` clear and keeps its tag. The interlink events
below are counted at the frame's end.

=================  ==========================================================
Event              Counted for a frame of the interlink
=================  ==========================================================
``WRONG_LAN``      good, HSR-PRP RedBox, valid trailer of the other LAN
``NO_TRAILER``     good, HSR-PRP RedBox, no valid trailer, not PTP or peer delay
``UNTAGGED``       QuadBox, no HSR tag, not ``SHORT``
=================  ==========================================================

The interlink unit keeps up to four ended frames in a queue. A frame that
takes no lookup and finds the queue empty is decided in the cycle after its
end, as in DANH. The switch grants at most four interlink frames that are not
yet decided, so the queue never overflows.

The frames of the queue are looked up in frame order, each as soon as the
one before it has been taken, whatever the verdicts of earlier frames. A
request rises two cycles after the frame's end when no earlier request is
held, and ``lk_final`` is always set. Verdicts return in request order. Each
queue entry keeps its own outcome, and a deferred entry keeps the settlement
key of its verdict, so up to four frames wait for settlements at once and
each is completed by its own settlement, in whatever order they come. A
settlement in the cycle of its DEFER is taken as well.

Decisions leave in frame order from the oldest entry, once its outcome is
known, at least 8 cycles apart, because the switch serves the stream ports
after the rings and holds two decisions of a port. The verdict events of a
looked-up frame (``UNIQUE``, ``DUPLICATE``, ``STALE``) are pulsed with its
decision, so a verdict and a settlement of two frames in one cycle are both
counted. A frame settled good counts ``DUPLICATE`` and one settled failed
``UNIQUE``.

A mode change does not clear the queue. Deferred frames keep their entries
through the duplicate table's sweep, which still settles them, and queued
frames are looked up once the table takes requests again. Each is decided
once, with the fields it had at its end. A reset empties the queue, and no
decision of a frame from before it follows.

4. Sequence numbers and MARK
============================

``seq_next`` is the counter register, 0 after reset. Every ``seq_take``
increments it and queues a MARK of ``seq_take_src`` with the number taken.
The queue holds four requests, which is enough because a take comes at most
once per interlink or host frame.

5. Settlements
==============

Every settlement of the duplicate table is passed to the switch in the order
it arrived, at least two cycles later. None leaves while a ring unit holds a
deferred verdict whose decision is not yet out, so the switch always sees a
held copy's decision before its outcome. The queue holds eight settlements.

6. Limits
=========

6.1 Verdict bound
-----------------

The slot count follows from the duplicate table's bound B on the time from
a request to its verdict, which the Duplicate-table datasheet, section 8,
gives for the ring requests in the HSR modes and in DANP. That bound counts
from the request's arrival, the cycle in which ``lk_valid`` rises (interface
specification, section 6.1). The request register of each ring unit drives
the table's ``lk_valid`` directly, so the bound also counts from the
forwarding unit's request and includes the wait for ``lk_ready``. The
interlink queue does not depend on B, because the switch grants at
most four undecided interlink frames (section 3.2).

In the HSR modes a frame holds its slot from its header to its fate. A
64-byte frame whose Start is in cycle 0 asks in cycle 15 and, with a verdict
in B cycles, is decided in cycle 17 + B and has its fate 7 or 8 cycles later.
It holds its slot up to 12 + B cycles (25 at the ring bound) against a frame
period of 21 cycles, so two slots hold any single late verdict. The lookups
of a port are serial, and each verdict longer than 11 cycles delays the
port's next request by the excess. A run of verdicts at the ring bound
therefore adds 2 cycles per frame, so a third slot is in use from about the
12th such frame, all four from about the 24th, and a header finds no free
slot at about the 35th. Verdicts take 4 or 5 cycles on an idle table.

In DANP a frame holds its slot from its header to its decision. A 64-byte
frame asks in cycle 22, one cycle after the parser reports its end, is
decided 2 cycles after its verdict and frees its slot a cycle later. It holds
the slot 11 + B cycles, 20 at the DANP bound, so its slot is free again
before the next frame's header. Requests do not wait for each other's
verdicts, so nothing adds up over frames, and four slots hold for any B up to
73 cycles.

6.2 Sizes
---------

The sizes that verification relies on are listed below. The checker asserts
each of them.

===========================  ======  ================================================
Resource                     Size    Reason it suffices
===========================  ======  ================================================
frame slots per ring port    4       section 6.1
deferred verdicts per port   4       lookups wait while four are open
interlink deferrals          4       the interlink queue holds four frames, and the
                                     table takes no interlink LOOKUP while four wait
admission results owed       8       results come within 4 cycles of a decision
charge reports owed          8       the cell writer holds 4 frames, and admission
                                     holds 2 decisions per port
MARK queue                   4       one take per tagged frame
settlement queue             8       a deferred decision waits a few cycles at most
interlink frame queue        4       the switch grants at most four undecided
                                     interlink frames
===========================  ======  ================================================

7. Verification
===============

The suite ``fwd`` drives the ports of ``tm_fwd`` directly. The testbench plays
the three parsers, a duplicate table that computes its verdicts, commits,
marks, suppression and settlements from the table's behaviour contract, and
the switch (admission results with optional tail drops, charge reports,
sequence takes). The charge reports follow the switch's rule, by which the
buffered copies of a frame longer than its stated length are reported cut. The
testbench can add cuts for other reasons at a given rate, and can mark a frame
as having no buffered copy, so that nothing is reported cut for it. Each
decision, fate, MARK, settlement and counter event is compared with the
transaction-level model ``dv/model/fwd_model.py``. The stated length, the
``LEN`` of each ring decision and the length errors, which that model does not
cover, are computed by the testbench from the rule of the interface
specification, section 3.7. The testbench also counts interlink deliveries per
source and number from the decisions, fates and settlements, and checks that
no number is delivered twice and, where the test allows it, that every number
intact on a path is delivered once. The cases are listed below.

============================================  ===============================================================
Test                                          Content
============================================  ===============================================================
``test_ring_traffic``                         random traffic on both rings with corrupt and missing copies,
                                              untagged, own, peer-delay and short frames
``test_ptp_copies``                           PTP copies on both rings: host gets both, interlink one
``test_interlink_mark``                       interlink frames with foreign sources, then their copies
                                              returning on both rings are neither delivered nor forwarded
``test_first_copy_corrupted``                 A's copy bad, B's before, at and after A's end, 60 and 1,518
                                              bytes, and both copies bad
``test_runt_after_lookup``                    runts of 32 to 59 bytes alone, waiting on a long copy of the
                                              other port, and followed by an intact copy
``test_same_cycle``                           both headers in one cycle, equal and adjacent numbers, with
                                              the sequence number wrapping
``test_host_frames``                          raw and redundant host frames, every mask, enables changed
``test_config_changes``                       forwarding registers rewritten while traffic flows
``test_backpressure``                         slow lookups, late verdicts, tail drops, slow MARK queue, cuts
                                              that are not at the charge
``test_len_from_lsdu``                        ``LEN`` from LSDU sizes exact, one byte and one cell short,
                                              long, 0, 5, 6, at and above ``MAX_LEN`` - 4, with and without
                                              VLAN tag and ``MAX_LEN`` of 1,528 and 700, and the fate and
                                              ``LENGTH_ERROR`` of each frame longer than stated
``test_length_error_timing``                  frames one cell and 3 bytes longer than stated, shorter,
                                              exact, LSDU size 0 and above ``MAX_LEN`` - 4, decided from 30
                                              cycles before their end to 30 after, with and without
                                              buffered copies: ``LEN``, fate and ``LENGTH_ERROR``
``test_max_len_writes_inside_frames``         ``MAX_LEN`` moved between 1,528 and 700 at random cycles under
                                              back-to-back ring frames with stated lengths below, between and
                                              without the two values: ``LEN`` and fate from the value at
                                              each frame's first beat
``test_reset_mid_traffic``                    reset in mid-traffic, headers in the first cycle after it
``test_danp_lan_frames``                      DANP trailer frames on both LANs with skew, wrong LAN
                                              identifiers, corrupt, missing and trailerless copies
``test_danp_local_frames``                    DANP PTP, peer-delay and supervision frames with and without
                                              a trailer
``test_danp_interlink_and_host``              DANP interlink and host frames, PTP among them, every mask
``test_redbox_san_ring``                      HSR-SAN RedBox ring traffic, every address kind
``test_redbox_prp_ring``                      HSR-PRP RedBox ring traffic with path fields of the own and
                                              other NetIds
``test_quadbox_ring``                         QuadBox ring traffic
``test_peer_delay_address``                   in each of the five modes, HSR-tagged data and Pdelay_Req
                                              frames to 01-80-C2-00-00-0E on both ports forwarded in the
                                              HSR modes, delivered once, PTP ones copied to the host, and
                                              untagged ones to the host only
``test_redbox_prp_interlink``                 trailer frames (both LAN identifiers), trailerless and PTP
                                              frames against ring copies at every offset: NEW, DUP, STALE
                                              and DEFER with the ring copy good and bad all occur
``test_quadbox_interlink``                    the same for tagged and untagged QuadBox frames
``test_host_and_supervision_every_mode``      redundant, raw and supervision-class host frames in every
                                              mode, PTP and VLAN among them
``test_interlink_supervision``                supervision frames from the interlink in DANH, with and without
                                              a VLAN tag, take ``CLASS`` ``SPECIAL_CLASS``
``test_stale_every_mode``                     numbers behind the window in every HSR mode
``test_danp_line_rate``                       64-byte trailer frames at the minimum gap on both LANs
``test_danp_line_rate_slow_table``            the same with every verdict 12 to 17 cycles after the request
``test_danp_lookups_behind_held_requests``    64-byte LAN frames at line rate while the table takes no
                                              LOOKUP for 4 to 10 cycles now and then
``test_danp_tail_drop_final``                 LAN frames judged new whose interlink copy is tail-dropped:
                                              the number is not delivered by the other LAN's copy
``test_interlink_deferrals_every_order``      two, three and four interlink frames deferred at once and
                                              settled in every order, then a stream with half of them
                                              deferred and settled 0 to 80 cycles after the DEFER
``test_interlink_deferrals_on_ring_copies``   interlink frames of two numbers whose ring copies are
                                              pending on A and B, the copies good or bad, ending in
                                              either order
``test_deferrals_across_sweep_and_reset``     four interlink deferrals open across a mode change and the
                                              table's sweep, then four open at a reset
``test_reset_mid_modes``                      reset with ring and interlink lookups and deferrals open in
                                              QuadBox and DANP, frames in the first cycle after it
``test_random_every_mode``                    every mode with all four ingresses at once, numbers shared
                                              between rings and interlink, slow lookups and tail drops
============================================  ===============================================================

The mode rules come from ``mode_rules.py`` in the suite, which applies the
interface specification, sections 3.12 to 3.14, and uses the DANH model for
the DANH decisions. The duplicate-table stand-in also plays the contract of
the lookups that are final at issue. A DANP LOOKUP records a new number at
once, holds no pending register and is given no fate. An interlink LOOKUP is
answered 4 to 9 cycles after it is taken (4 in the older tests), and up to
four interlink frames are deferred at once, ``lk_ready[2]`` being low only
while four are open. Each deferred frame is settled by the first good fate of
the ring copies it waits for, or by the last failed one, in whatever order
these come. The directed interlink tests also let the stand-in defer frames
without a ring copy and settle them in an order the test chooses. Ring
verdicts come in request order, 3 to 17 cycles after the request as each
test sets.

The testbench checks the cycle in which each LOOKUP reaches the table against
the rule of the interface specification, section 3.5, as the model states it.
A header LOOKUP comes in the cycle after the header, not before the previous
fate and not before the cycle after the previous decision. A DANP LOOKUP comes
in the cycle after the end report, and an interlink LOOKUP two cycles after
it. None comes before the cycle after the port's previous request was taken.
The check is skipped for a header LOOKUP of a port with three or more deferred
verdicts open, where the fourth may hold it back.

The figures of the interface specification, section 3.5, at the pins were
measured once in a top-level simulation of HSR frames on ring A in DANH,
trailer frames in DANP and tagged interlink frames in QuadBox, with the Start
in each lane and frames of 66 to 69 bytes. The relation of end report and fate
to the pins, given in the same section, was measured there too, on about 90
frames with both rings loaded, and is not checked by a test.

The suite passed in full on the simulator (``make test-fwd``, 38 tests). Its
33 tests other than ``test_peer_delay_address`` passed on Verilator (``make
cov-fwd``), where they cover 437 of 437 lines and 255 of 256 branches of ``tm_fwd`` and hits every cover point of
``tm_fwd_il`` and ``tm_fwd_ring`` in the test plan. ``make lint-tm_fwd`` and
``make elab-tm_fwd`` pass.

The model and the RTL come from one reading of the specification, so a rule
read the same wrong way in both would not be found here. The top-level tests
and the duplicate table's own testbench are the independent checks. The
lookups final at issue and the several interlink deferrals were tested here
against the stand-in only. The duplicate table records a final ring LOOKUP
that is NEW (Duplicate-table datasheet, section 6.2), and the top-level suite
of DANP, which runs this unit against that table, passed in full
(``make test-top_danp``, 14 tests).
