.. =============================================================================
.. frame_edit.rst : HSR tag editor datasheet
.. =============================================================================

###############
HSR tag editor
###############

1. Design
=========

``tm_frame_edit`` sits between an egress of the switch and its MAC or stream
adapter. The ring instances (``RING`` = 1, ports A and B) insert an HSR tag
into frames whose descriptor has ``TAG_NEW`` set. The interlink and host
instances (``RING`` = 0) remove the tag of frames whose descriptor has
``HSR_IN`` set. Every other frame passes unchanged.

The editor has two register stages: a hold register for the input beat and
the output register. Inserting or removing six bytes shifts the rest of the
frame by two lanes, so from the tag on each output beat joins the upper two
bytes of the previous input beat with the lower two of the current one. A
frame whose last input beat holds three or four bytes after the shift needs
one more output beat, which is sent while the next frame waits in the hold
register. The descriptor and the two ingress timestamps go out unchanged with
the first beat, so they stay with their frame however many frames the editor
and the stage after it hold.

2. Ports
========

The ports are listed below. The descriptor and the timestamps are valid on
the first beat of a frame, and the status on the last.

==============  =====  ===============  =============================================
Signal          Dir    Width            Function
==============  =====  ===============  =============================================
``s_valid``     in     1                input beat present
``s_ready``     out    1                input beat taken
``s_data``      in     32               frame data, byte 0 in bits 7:0
``s_keep``      in     4                byte mask, contiguous from bit 0
``s_sof``       in     1                first beat
``s_eof``       in     1                last beat
``s_status``    in     5                end status
``s_desc``      in     ``TM_DESC_W``    frame descriptor
``s_ts``        in     ``TM_TIME_W``    ingress PHC timestamp from the buffer prefix
``s_raw``       in     ``TM_RAW_W``     ingress raw timestamp from the buffer prefix
``m_*``         out                     the same set towards the MAC, with ``m_ready`` in
==============  =====  ===============  =============================================

3. Tag insertion
================

The tag is placed after the source address, or after the VLAN tag when bytes
12 and 13 of the frame hold 0x8100. The editor reads that EtherType itself,
because host frames reach it without a parsed header. The six bytes are
listed below.

=====  =================================================================
Byte   Content
=====  =================================================================
0, 1   0x89, 0x2F
2, 3   ``PATH`` in the upper four bits, the LSDU size in the lower twelve
4, 5   ``SEQ``, most significant byte first
=====  =================================================================

The LSDU size counts the bytes from the path field to the end of the frame
as the ring MAC sends it, which is padded to 60 bytes. With ``LEN`` the
length before insertion, it is ``max(LEN + 6, 60) - 14``, or 4 less for a
VLAN-tagged frame. tshark marks this value correct. Note that it differs
from a count that leaves out the padding for frames of fewer than 54 bytes.

Insertion stalls only the input. Once the first output beat has been taken,
the output stays valid in every cycle in which the hold register has data,
so a MAC fed by the ring instance never underruns while the switch keeps up.
A beat reaches the output two cycles after it is taken at the input.

4. Tag removal
==============

The tag is removed at byte 12, or at byte 16 when the descriptor has
``VLAN_IN`` set. The output has a two-beat gap where the tag was, which the
stream ports allow. A frame that ends inside its tag is closed with the
truncated bit (bit 4) added to its status. The forwarding unit never sends
such a frame to these egresses, because ring frames shorter than 32 bytes
have no destination.

5. Reset
========

Reset empties both stages and clears the frame state. The first beat offered
in the first cycle after reset is taken.

6. Verification
===============

The suite ``frame_edit`` runs one instance of each kind side by side.
Expected frames come from byte slicing of scapy frames, and every tagged
output is padded as the MAC pads it and decoded by tshark, which must find the
tag with the path, sequence number and LSDU size it expects. Every frame is
driven with random timestamps, which must leave with it. The cases are listed
below.

===================================  ==========================================================
Test                                 Content
===================================  ==========================================================
``test_insert_every_length``         lengths 14 to 80 and 1,514 to 1,518, VLAN and not, full
                                     rate, no output gap
``test_insert_backpressure``         150 frames, input gaps and a random output ready
``test_insert_no_underrun``          input never starved, random output ready, no gap in a
                                     frame
``test_strip``                       200 frames, HSR and not, VLAN and not, gaps and
                                     backpressure
``test_reset_mid_frame``             reset inside a frame on both instances, then a frame in
                                     the first cycle after it
``test_timestamps_follow_frames``    short frames back to back on both instances with a slow
                                     output, each leaving with its own timestamps
===================================  ==========================================================
