.. =============================================================================
.. parser.rst : frame parser datasheet
.. =============================================================================

############
Frame parser
############

1. Design
=========

``tm_parser`` taps an ingress stream without stalling it and reports, for every
frame, its header, the PTP sequenceId and source identity where there are
ones, and its end with the PRP redundancy control trailer found there. Three
instances sit on ring port A, ring port B and the interlink. A beat counts
when ``s_valid`` and ``s_ready`` are both high, so the interlink instance sees
only the beats the stream adapter accepted. The ring instances have
``s_ready`` tied high.

The first eight beats (bytes 0 to 31) are kept in a head register, cleared at
the start of every frame, with bytes past the end of the frame read as zero.
The header is extracted from that register and the current beat in one
cycle. Later beats supply the sourcePortIdentity, which is reduced to a
CRC-16 as it passes, and the sequenceId, and the byte count of the frame is
kept up to its last beat. The last two beats are kept as well, because the
trailer's six bytes can span the last beat and the two before it.

2. Ports
========

The ports are listed below. All outputs are registered.

===============  =====  ===============  ======================================================
Signal           Dir    Width            Function
===============  =====  ===============  ======================================================
``s_valid``      in     1                beat present
``s_ready``      in     1                beat accepted by the stream's consumer
``s_data``       in     32               byte 0 of the frame in bits 7:0 of the first beat
``s_keep``       in     4                byte mask, contiguous from bit 0
``s_sof``        in     1                first beat of a frame
``s_eof``        in     1                last beat of a frame
``s_status``     in     5                end status, on the last beat
``hdr_valid``    out    1                one pulse per frame
``hdr``          out    ``TM_HDR_W``     header record, valid with ``hdr_valid``
``ptp_valid``    out    1                one pulse per PTP frame
``ptp_seq_id``   out    16               PTP sequenceId, valid with ``ptp_valid``
``ptp_src_crc``  out    16               CRC-16 of sourcePortIdentity, valid with ``ptp_valid``
``end_valid``    out    1                one pulse per frame
``end_status``   out    5                ``s_status`` of the last beat
``end_len``      out    ``TM_LEN_W``     frame length in bytes without FCS
``end_rct``      out    ``TM_RCT_W``     trailer record (section 5), valid with ``end_valid``
===============  =====  ===============  ======================================================

3. Pulse timing
===============

The pulses of one frame come in the order ``hdr_valid``, ``ptp_valid``,
``end_valid``. Each is registered on the clock edge that takes the beat it
depends on, as given below.

==============  ======================================================================
Pulse           Beat that produces it
==============  ======================================================================
``hdr_valid``   beat 7 (bytes 28 to 31), or the last beat of a shorter frame
``ptp_valid``   the beat that holds the sequenceId (table of section 4), or the last
                beat if the frame ends first, with a sequenceId and a CRC of 0
``end_valid``   the last beat, with ``end_status``, ``end_len`` and ``end_rct``
==============  ======================================================================

A frame of 32 bytes or less therefore has its header and end pulses in the
same cycle, and a PTP frame cut before its sequenceId has all three in one
cycle. On a ring port the header is registered one cycle after bytes 28 to 31
leave the receive MAC.

4. Header fields
================

Every field is read as tshark's HSR, PRP and PTP dissectors decode it. A VLAN
tag (0x8100) is recognized at byte 12 only, and an HSR tag (0x892F) at byte
12 or, behind a VLAN tag, at byte 16. The offsets of the fields depend on the
tags found, as listed below.

========================  ========  ============  ============  ================
Field                     Untagged  VLAN          HSR           VLAN and HSR
========================  ========  ============  ============  ================
path and LSDU size        none      none          14 to 15      18 to 19
HSR sequence number       none      none          16 to 17      20 to 21
EtherType reported        12 to 13  16 to 17      18 to 19      22 to 23
PTP messageType           14        18            20            24
PTP domainNumber          18        22            24            28
PTP twoStepFlag (bit 1)   20        24            26            30
PTP sourcePortIdentity    34 to 43  38 to 47      40 to 49      44 to 53
PTP sequenceId            44 to 45  48 to 49      50 to 51      54 to 55
========================  ========  ============  ============  ================

``ptp_src_crc`` is the CRC-16 of the ten sourcePortIdentity bytes in wire
order, with polynomial 0x1021, initial value 0xFFFF, the most significant bit
first and no final inversion (the CCITT-FALSE form). The residence tables of
the transparent clock use it as part of their key. The identity always ends
in or before the beat of the sequenceId, so both are reported together.

The path identifier is the upper four bits of the path and size word (tshark's
``hsr.path``, which is the network identifier above the lane identifier). The
LSDU size is the lower twelve bits and is reported as received. ``hdr``
carries the fields below. Fields of a tag that is absent, and PTP fields of a
frame that is not PTP, are 0.

===============  =============================================================
Field            Content
===============  =============================================================
``DA``, ``SA``   addresses, byte 0 in bits 47:40
``VLAN``         VLAN tag present, with ``PCP`` and ``VID``
``HSR``          HSR tag present, with ``PATH``, ``SIZE`` and ``SEQ``
``ETYPE``        EtherType behind the tags
``PTP``          ``ETYPE`` is 0x88F7, with ``PTP_TYPE``, ``PTP_DOMAIN``, ``TWO_STEP``
``SUP``          ``ETYPE`` is 0x88FB
``PDELAY``       ``DA`` is 01-80-C2-00-00-0E
``SHORT``        the frame ended before byte 14, or inside a VLAN or HSR tag it has
===============  =============================================================

5. Redundancy control trailer
=============================

The trailer is read from the last six bytes of every frame, whatever its
tags: sequence number, LAN identifier in the upper four bits and LSDU size
in the lower twelve, and the suffix. With ``L`` the frame length without FCS
and ``H`` equal to 18 when bytes 12 and 13 hold 0x8100 and 14 otherwise, the
trailer is valid when its suffix is 0x88FB and its size equals ``L - H``.
This is the size that tshark's PRP dissector marks correct, for padded and
unpadded frames, VLAN-tagged or not. Padding before the trailer is counted
like any other byte, and a trailer followed by padding is not at the end, so
the frame has none. A frame shorter than ``H + 6`` bytes cannot hold a
trailer after its header, and its record is all zero. The LAN identifier is
reported and never checked here. tshark shows no trailer with a LAN
identifier other than 0xA or 0xB.

The record is registered at the last beat, in the same cycle as the other
end outputs, so it adds no latency to the end pulse. Its fields are listed
below.

==========  ===============================================================
Field       Content
==========  ===============================================================
``VALID``   suffix 0x88FB and size ``L - H``
``SUFFIX``  suffix 0x88FB, size not checked
``LAN``     upper four bits of bytes ``L - 4``
``SEQ``     bytes ``L - 6`` and ``L - 5``, most significant byte first
``SIZE``    lower twelve bits of bytes ``L - 4`` and ``L - 3``
==========  ===============================================================

6. Reset and errors
===================

Reset clears the frame state and the pulse outputs. Beats that arrive without
a start of frame outside an open frame are ignored, so the remainder of a
frame cut by reset produces no pulse. A start of frame inside an open frame
restarts the parser, and the open frame gets no end pulse. The stream
adapters never produce that case, and the checker flags it. The length
saturates at 16,383 bytes.

7. Verification
===============

The suite ``parser`` builds frames with scapy, decodes them with tshark and
compares every field tshark reports with the parser's output, and checks the
cycle of each pulse. The expected source CRC is Python's own CRC-16
(``binascii.crc_hqx`` from 0xFFFF) of the identity bytes, which the tests
set to distinct and random values. The trailer record of every frame in every
test is compared with the rule of section 5 computed in Python, and in
``test_trailers`` also with tshark's decode of the same frame (run with
``eth.padding:Never``, so that zeros before a trailer are not taken for
padding). The cases are listed below.

==============================  ===============================================================
Test                            Content
==============================  ===============================================================
``test_tag_combinations``       none, VLAN, HSR and both, with IPv4, Sync, Follow_Up, Announce,
                                supervision and peer-delay frames, 1,514 and odd lengths
``test_short_frames``           lengths 1 to 60 cut inside every tag, with error statuses
``test_random_backpressure``    120 random frames with input gaps and a stalling ready
``test_reset_mid_frame``        reset inside a frame and a frame in the first cycle after it
``test_trailers``               474 frames: trailers ending in every lane, VLAN and not, LAN
                                A, B and others, wrong suffix, size off by 1 to 64 or by the
                                other tag form, short frames padded to 54 bytes before the
                                trailer, a trailer followed by padding, frames too short to
                                hold one, with input gaps and a stalling ready
==============================  ===============================================================

An untagged frame of 20 bytes holds a trailer directly behind its
EtherType. tshark shows none there (it finds an empty 802.3 payload), so that
case is checked against the rule only.
