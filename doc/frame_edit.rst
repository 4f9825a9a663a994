.. =============================================================================
.. frame_edit.rst : HSR tag and PRP trailer editor datasheet
.. =============================================================================

##############################
HSR tag and PRP trailer editor
##############################

1. Design
=========

``tm_frame_edit`` sits between an egress of the switch and its MAC or stream
adapter. It inserts and removes HSR tags and appends and removes PRP
redundancy control trailers, as the operating mode and the frame's
descriptor require. Four instances are used: ring A and ring B (``RING`` =
1), the interlink (``RING`` = 0, ``HOST`` = 0) and the host (``HOST`` = 1).

Three stages are placed in a row, each a module of its own:

=======================  ==============================================================
Module                   Function
=======================  ==============================================================
``tm_frame_edit_cut``    trailer removal, holds back the last two beats of a frame
``tm_frame_edit_tag``    HSR tag insertion and removal, hold and output registers
``tm_frame_edit_rct``    trailer append, with zero padding before the trailer
=======================  ==============================================================

``tm_frame_edit`` holds the edit rules of section 3 and applies them to the
descriptor of the frame each stage is starting. The mode is static while
traffic flows, so the three stages always agree. A frame that a stage does
not edit passes it without a register, so the latency of every frame that is
not stripped of a trailer is the two cycles of the tag stage, as before the
trailer edits existed. The descriptor and the two ingress timestamps leave
unchanged with the first beat.

The append stage drives the outputs from the tag stage's output registers
through the lane multiplexer that places padding and trailer bytes. The
outputs are therefore not registered in this stage, which keeps the ring to
interlink path of HSR-PRP RedBox mode without an added cycle.

2. Ports
========

The ports are listed below. The descriptor and the timestamps are valid on
the first beat of a frame, and the status on the last. The ``cfg_`` inputs
come from ``CTRL`` and ``PRP_CFG`` and are written only while the ports are
disabled.

====================  =====  ================  =================================================
Signal                Dir    Width             Function
====================  =====  ================  =================================================
``cfg_mode``          in     ``TM_MODE_W``     operating mode (``CTRL`` bits 6:4)
``cfg_prp_keep``      in     1                 keep the trailer of DANP frames (``PRP_CFG`` bit 0)
``cfg_netid``         in     3                 RedBox NetId (``PRP_CFG`` bits 6:4)
``cfg_redbox_lan``    in     1                 RedBox LAN, 0 for A, 1 for B (``PRP_CFG`` bit 1)
``s_valid``           in     1                 input beat present
``s_ready``           out    1                 input beat taken
``s_data``            in     32                frame data, byte 0 in bits 7:0
``s_keep``            in     4                 byte mask, contiguous from bit 0
``s_sof``             in     1                 first beat
``s_eof``             in     1                 last beat
``s_status``          in     5                 end status
``s_desc``            in     ``TM_DESC_W``     frame descriptor
``s_ts``              in     ``TM_TIME_W``     ingress PHC timestamp from the buffer prefix
``s_raw``             in     ``TM_RAW_W``      ingress raw timestamp from the buffer prefix
``m_*``               out                      the same set towards the MAC, with ``m_ready`` in
====================  =====  ================  =================================================

The parameters are listed below.

==========  =======  ========================================================
Parameter   Default  Function
==========  =======  ========================================================
``RING``    1        ring egress: tag insertion and the DANP trailer
``HOST``    0        host egress, with ``RING`` = 0: tag removal only
==========  =======  ========================================================

3. Edit rules
=============

The table gives the edits of each instance. ``TAG_NEW``, ``HSR_IN``, ``RCT``,
``SEQ`` and ``PATH`` are descriptor fields. A ring egress writes its own
port number (0 for A, 1 for B) into ``PATH``, and the ring instance takes the
port from there. Every frame that no row names passes unchanged.

==========  ======================  ==============================  ===============================================
Instance    Mode                    Frame                           Edit
==========  ======================  ==============================  ===============================================
ring        DANH, HSR-SAN RedBox,   ``TAG_NEW``                     HSR tag inserted with ``SEQ``, path 0 on A and
            HSR-PRP RedBox,                                         1 on B
            QuadBox
ring        HSR-PRP RedBox          ``TAG_NEW`` and ``RCT``         trailer removed, then HSR tag inserted with
                                                                    ``SEQ`` and path {``cfg_netid``,
                                                                    ``cfg_redbox_lan``}
ring        DANP                    ``TAG_NEW``                     trailer appended with ``SEQ``, LAN 0xA on A
                                                                    and 0xB on B
interlink   all but QuadBox         ``HSR_IN``                      HSR tag removed
interlink   HSR-PRP RedBox          ``HSR_IN``                      trailer appended behind the removal, with
                                                                    ``SEQ`` and the LAN of ``cfg_redbox_lan``
interlink   DANP                    ``RCT``, ``cfg_prp_keep`` = 0   trailer removed
host        every mode              ``HSR_IN``                      HSR tag removed
==========  ======================  ==============================  ===============================================

The decision unit puts the HSR tag's sequence number in ``SEQ`` for the
trailer of HSR-PRP RedBox mode, and the trailer's sequence number for the tag
of a trailer frame.

4. Trailer removal
==================

A stripped frame's first two beats are held, and from then on every input
beat sends out the older held beat, so the six trailer bytes are always among
the two held beats and the current one when the last beat arrives. A last
beat of one byte takes three bytes of the older beat with it, a last beat of
two bytes leaves the older beat whole, and a last beat of three or four
bytes needs one more output beat, for which the input waits a cycle. The rest
of the frame, padding included, leaves unchanged. A frame of at most six
bytes with ``RCT`` set leaves as its first byte with the truncated bit (bit 4)
added to its status. The decision never sets ``RCT`` on such a frame, because
the parser finds no trailer in a frame shorter than 20 bytes.

Removal delays the frame's first output beat by two input beats, and after
that the output keeps pace with the input, so a ring MAC behind the editor
never underruns once the frame has started.

5. Tag insertion
================

The tag is placed after the source address, or after the VLAN tag when bytes
12 and 13 of the frame hold 0x8100. The editor reads that EtherType itself,
because host frames reach it without a parsed header. The six bytes are
listed below.

=====  =================================================================
Byte   Content
=====  =================================================================
0, 1   0x89, 0x2F
2, 3   path in the upper four bits, the LSDU size in the lower twelve
4, 5   ``SEQ``, most significant byte first
=====  =================================================================

The LSDU size counts the bytes from the path field to the end of the frame
as the ring MAC sends it, which is padded to 60 bytes. With ``L`` the length
before insertion (``LEN``, or ``LEN`` - 6 when the trailer was removed), it
is ``max(L + 6, 60) - 14``, or 4 less for a VLAN-tagged frame. tshark marks
this value correct. Note that it differs from a count that leaves out the
padding for frames of fewer than 54 bytes.

Insertion stalls only the input. Once the first output beat has been taken,
the output stays valid in every cycle in which the tag stage holds data, so a
MAC fed by the ring instance never underruns while the switch keeps up. A
beat reaches the output two cycles after it is taken at the input.

6. Tag removal
==============

The tag is removed at byte 12, or at byte 16 when the descriptor has
``VLAN_IN`` set. The output has a two-beat gap where the tag was, which the
stream ports allow. A frame that ends inside its tag is closed with the
truncated bit added to its status. The forwarding unit never sends such a
frame to these egresses, because ring frames shorter than 32 bytes have no
destination.

7. Trailer append
=================

The trailer follows the frame's last byte, after zero padding that brings a
frame shorter than 54 bytes to 54, so every trailer frame has at least 60
bytes. The ring MAC pads only frames shorter than 60 bytes, so the trailer
stays the last six bytes on the wire. The trailer bytes are listed below.

=====  =================================================================
Byte   Content
=====  =================================================================
0, 1   ``SEQ``, most significant byte first
2, 3   LAN identifier in the upper four bits, the LSDU size in the lower
       twelve
4, 5   0x88, 0xFB
=====  =================================================================

The LSDU size is the length of the frame that leaves, padding and trailer
included, less 14, or less 18 when bytes 12 and 13 of that frame hold 0x8100.
This is the size the parser checks and tshark marks correct. The last frame
beat takes the first padding or trailer bytes in its free lanes, and one to
eleven further beats follow, during which the input waits. Nothing is held
back before the last byte, so the cut-through path from the ring to the
interlink in HSR-PRP RedBox mode keeps its latency.

8. Removed bytes and the egress start
=====================================

An egress that removes bytes must start late enough that it never runs out
of data inside a frame. The switch covers the cases that exist today without
a count of removed bytes. A ring egress starts a ring frame only when it is
complete or two cells are written (the two-cell rule also covers the
metadata prefix), and a stream frame only when it is complete. The interlink
removes the HSR tag of cut-through ring frames, and its AXI4-Stream output
may pause inside a frame.

Trailer removal adds nothing that needs a change in the switch or the
decision. It happens only on two paths, and both are store and forward:

- the ring egress of HSR-PRP RedBox mode removes the trailer of interlink
  frames, which are stored completely before they are decided and start only
  when complete,
- the interlink egress of DANP removes the trailer of LAN frames, whose
  decision waits for the frame's end because it needs the trailer, and whose
  output port may pause anyway.

9. Reset
========

Reset empties every stage and clears the frame state. The first beat offered
in the first cycle after reset is taken.

10. Verification
================

The suite ``frame_edit`` runs a ring, an interlink and a host instance side
by side on one mode, and changes the mode between runs. Expected frames are
built from the rules of section 3 by byte slicing of scapy frames, never from
the design. Every tagged output is padded as the ring MAC pads it and decoded
by tshark, which must find the expected path and sequence number and mark the
LSDU size correct. Every output trailer is decoded by tshark (with
``eth.padding:Never``), which must find it last, with the expected sequence
number and LAN and a size it marks correct, and every ring trailer frame must
have at least 60 bytes. Test frames are 802.3 frames up to 200 bytes and IPv4
beyond, so that tshark can tell the trailer from the payload. Every frame
carries random timestamps, which must leave with it. The cases are listed
below.

=====================================  ==========================================================
Test                                   Content
=====================================  ==========================================================
``test_ring_every_mode``               ring A and B in the five modes, lengths 14 to 80, 127 to
                                       130 and 1,514 to 1,518, VLAN and not, trailer frames and
                                       not, full rate, no output gap
``test_interlink_every_mode``          the five modes, trailer kept and removed, RedBox LAN A
                                       and B, HSR, trailer and plain frames of the same lengths
``test_host_every_mode``               tag removal only, in the five modes
``test_backpressure``                  60 frames per instance and mode, 14 to 1,518 bytes, input
                                       gaps and a random output ready on all three instances
``test_ring_no_underrun``              input never starved, random output ready, no gap inside a
                                       frame in any mode
``test_short_trailer_frames``          trailers appended to frames of 14 to 60 bytes, removed
                                       from frames of 20 to 69 bytes, frames of 1 to 8 bytes
                                       with ``RCT`` set
``test_reset_mid_frame``               reset inside a frame losing its trailer on the ring, an
                                       HSR frame on the interlink and the host, and during
                                       trailer beats, then a frame in the first cycle after it
``test_timestamps_follow_frames``      short frames back to back with a slow output, every stage
                                       busy, each leaving with its own timestamps
``test_end_inside_tag``                HSR frames ending inside their tag, VLAN and not, on the
                                       interlink and host instances: truncated bit, addresses kept
``test_stream_frame_rate``             interlink and host instances fed back to back in every mode,
                                       frame periods of the table below
=====================================  ==========================================================

The periods below were measured by ``test_stream_frame_rate`` with the input
never starved and the output always ready, for ring frames of 64, 65, 127 and
1,522 bytes as the buffer holds them (HSR-tagged, or with a trailer in DANP).
The test requires every period to be at most ``n`` + 2 cycles for a frame of
``n`` output beats and below the ring slot of the interface specification,
section 2.2.

================================  ==========  ==============================  ===========================
Mode                              Instance    Edit                            Period (cycles)
================================  ==========  ==============================  ===========================
DANH, HSR-SAN RedBox              interlink   tag removed                     ``n`` + 2 (16 for 64 bytes)
HSR-PRP RedBox                    interlink   tag removed, trailer appended   ``n`` + 2 (17 for 64 bytes)
QuadBox                           interlink   none                            ``n``
DANP, ``PRP_CFG`` bit 0 clear     interlink   trailer removed                 ``n`` + 2 (16 for 64 bytes)
DANP, ``PRP_CFG`` bit 0 set       interlink   none                            ``n``
every mode but DANP               host        tag removed                     ``n`` + 2 (16 for 64 bytes)
DANP                              host        none                            ``n``
================================  ==========  ==============================  ===========================

The bound checker asserts the output handshake, the byte mask, the framing,
a bound on the frames inside the editor, trailer beats that always follow
their frame, and for the ring instance an output that never pauses inside a
frame while the tag stage holds data.
