.. =============================================================================
.. tc_edit.rst : transparent-clock editor datasheet
.. =============================================================================

#########################
Transparent-clock editor
#########################

1. Design
=========

``tm_tc_edit`` sits in each ring egress between ``tm_frame_edit`` and
``tm_mac_tx``. It raises the correctionField of forwarded one-step Syncs and
Follow_Ups and of the node's own one-step Pdelay_Resp, and it hands the
residence of a two-step Sync to the residence table of its egress. The MAC
behind it regenerates the FCS over the edited bytes, and it still stomps a
frame whose status is bad, so the editor leaves status and FCS alone.

Every frame passes through the same delay line of D = 5 register stages,
whatever its kind, so the latency of a frame never depends on PTP traffic.
The line moves as one. It stops only while the MAC has not yet taken a first
beat that waits in the last stage, and never inside a frame. The
correctionField is big-endian, so its most significant byte leaves first and
the whole sum, with its carry and its saturation decision, must be formed
before that byte enters the last stage. Section 3 derives D from this rule.

The edit of a frame needs three values. The field itself is copied as it
passes the first stage. The base is the part of the delta known from the
descriptor: the link delay plus the asymmetry minus the ingress stamp for a
Sync, the entry read from the table for a Follow_Up, and zero for a local
frame. It is formed in a short pipeline that runs every cycle and is ready
four cycles after the first beat is taken. The last value is the egress SFD
time, which the MAC reports a fixed 3 cycles after it takes the first beat.
The add of these three is split into two registered stages. The first stage
reduces them with a carry-save row and adds each 16-bit block of the result
for both carries in. The second stage resolves the four block carries,
applies the saturation rule and writes the field's first bytes into the last
stage. The later bytes of the field come from the held result. The report
reaches the first stage late in its cycle, which is why that stage adds no
more than 16 bits.

2. Ports
========

The ports are listed below. The descriptor and the ingress stamp are valid
with ``s_sof``, the status with ``s_eof``. ``s_ready`` is combinational from
``m_ready``, because the line stops as a whole.

======================  =====  ==================  ==========================================================
Signal                  Dir    Width               Function
======================  =====  ==================  ==========================================================
``clk``, ``rst``        in     1                   clock, synchronous active-high reset
``in_link_delay``       in     32                  ``PD_DELAY`` of the other ring port, signed, 2^-8 ns
``in_asym``             in     32                  ``ASYM`` of the other ring port, signed ns in 16.16
``s_valid``             in     1                   input beat present
``s_ready``             out    1                   input beat taken
``s_data``              in     32                  frame data, byte 0 in bits 7:0
``s_keep``              in     4                   byte mask, contiguous from bit 0
``s_sof``, ``s_eof``    in     1                   first and last beat
``s_status``            in     5                   end status
``s_desc``              in     ``TM_DESC_W``       frame descriptor with the egress fields ``TC_OP``, ``TC_IDX``
                                                   and ``LOCAL``
``s_raw``               in     64                  free-running ingress SFD time
``m_*``                 out                        ``valid``, ``data``, ``keep``, ``sof``, ``eof``, ``status``
                                                   and ``desc`` towards the MAC, with ``m_ready`` in
``mac_ts_valid``        in     1                   SFD report of the frame the MAC started
``mac_ts_raw``          in     64                  free-running egress SFD time of that frame
``tbl_fill_valid``      out    1                   write the residence of a two-step Sync
``tbl_fill_idx``        out    3                   its entry (``TC_IDX`` of the Sync)
``tbl_fill_delta``      out    64                  its residence, signed, in 2^-16 ns
``tbl_rd_valid``        out    1                   read and free the entry of a Follow_Up
``tbl_rd_idx``          out    3                   its entry (``TC_IDX`` of the Follow_Up)
``tbl_rd_delta``        in     64                  entry value, valid in the cycle after ``tbl_rd_valid``
======================  =====  ==================  ==========================================================

3. Timing
=========

Let T be the cycle in which the MAC takes a frame's first beat. Because
neither the MAC nor the line stops inside a frame, the MAC takes beat k in
cycle T + k, and the beat sits in the first stage of the line in cycle
T + k - (D - 1). The MAC report is on ``mac_ts_valid`` in cycle T + 3. Its
latency is part of the MAC's own specification (Ring MACs, section 3.4) and
must not change without a new derivation here.

The field starts in beat b and ends in beat e. The second add stage writes
beat b into the last stage in cycle T + b - 1, so the first add stage runs in
cycle T + b - 2. It reads the report from ``mac_ts_raw`` without a register
of its own, because the MAC holds the value up to its next report, and this
requires T + b - 2 >= T + 3, that is b >= 5.
The first add stage also reads the first stage of the line directly, so the
field is complete if beat e reaches it no later than that cycle:
T + e - D + 1 <= T + b - 2, that is D >= e - b + 3. The offset of the field
is 14 + 8 bytes, plus 4 with a VLAN tag and 6 with an HSR tag. A forwarded
frame keeps its HSR tag, a local frame has none. The four layouts are listed
below.

=============================  ======  ===========  ==========  ==================
Frame                          Bytes   First beat   Last beat   Smallest D
=============================  ======  ===========  ==========  ==================
local, untagged                22-29   5            7           5
local, VLAN tagged             26-33   6            8           5
forwarded, HSR tag             28-35   7            8           4
forwarded, VLAN and HSR tags   32-39   8            9           4
=============================  ======  ===========  ==========  ==================

The node's own one-step Pdelay_Resp therefore sets D = 5. Every layout has
b >= 5, so the report always comes in time. The base is ready four cycles
after the first beat enters the line, and the MAC cannot take that beat
earlier than D + 1 cycles after it entered, because it holds ``s_ready`` low
in the cycle a first beat is offered.

The timing of a local frame whose first beat waited for the MAC is shown
below.

=========  ================================  ================================================
Cycle      Last stage and MAC                Editor
=========  ================================  ================================================
T          beat 0 taken, Start on the pins   beat 4 in the first stage
T + 1      beat 1 taken, SFD on the pins     
T + 3      beat 3 taken, report              first add stage, beat 7 read from the first stage
T + 4      beat 4 taken                      second add stage writes beat 5
T + 5      beat 5 taken, field bytes 22-23   held result for beats 6 and 7
=========  ================================  ================================================

The table read of a Follow_Up is issued in the cycle after its first beat is
taken at the input, and the fill of a two-step Sync in the cycle after its
second add stage, which for a Sync of 64 bytes or more is before its last
beat has entered the line.

4. Edits
========

4.1 Operations
--------------

The operation comes from ``TC_OP`` of the descriptor and is given below. All
values are in 2^-16 ns, and the delta of a Sync is formed modulo 2^64.

==========  ========================================================================  ============
``TC_OP``   Action                                                                    Saturation
==========  ========================================================================  ============
NONE        frame unchanged                                                           none
SYNC1       field + (egress SFD - ingress SFD + link delay + asymmetry)               yes
SYNC2       frame unchanged, entry ``TC_IDX`` filled with that delta                  none
FOLLOW      field + entry ``TC_IDX``, the read frees the entry                        yes
LOCAL       field + egress SFD, modulo 2^64                                           none
==========  ========================================================================  ============

Link delay and asymmetry are sign-extended and sampled every cycle, so a
change while a frame passes applies its old or its new value, never a
mixture. The editor of egress B receives port A's values and the other way
round.

4.2 Saturation
--------------

The field and the delta are signed. In the saturating edits a field of
0x7FFF_FFFF_FFFF_FFFF is sent unchanged. Otherwise a sum above 2^63 - 1 is sent as 0x7FFF_FFFF_FFFF_FFFF
and a sum below -2^63 as 0x8000_0000_0000_0000. Both are found from the signs
of field, delta and modulo sum, so no wider adder is needed.

4.3 Special cases
-----------------

A frame that ends before the last byte of its field is sent unchanged and
fills no entry, while a Follow_Up always reads and so frees its entry. Such a
frame is a runt, which every ring ingress ends with a bad status, so it
leaves stomped. A runt that holds its whole field may also leave unchanged
when the next frame's first beat enters the line before its add, because the
editor keeps the field and base of the newest frame only.

A frame that the MAC drops while ``cfg_enable`` is low has no report. The
editor then leaves it unchanged and fills no entry, rather than use the time
of the previous frame.

5. Reset
========

Reset empties the line, clears the frame record and the pending read, fill
and edit. The first beat offered in the first cycle after reset is taken.

6. Verification
===============

The suite ``tc_edit`` drives the editor followed by a real ``tm_mac_tx``, so
that every report comes from the MAC. Frames enter through the shared stream
driver of ``dv/lib/tm_stream.py``, which drives data, descriptor and ingress
stamp with random values wherever they carry no meaning, so the editor is
seen to take the descriptor and stamp from the first beat only. The
testbench drives the free-running time of every cycle, decodes the frames on the XGMII pins and computes each
expected correction in Python from the free-running time of the cycle in
which the SFD is on the pins, the lane-3 offset, the PHY latency and the
ingress stamp it drove, with the saturation rule written from section 4.2.
Every frame is checked byte for byte with a zlib FCS, inverted for a bad
status. The residence table is a Python model that stores each fill and
answers each read one cycle later with noise in every other cycle, and every
fill delta is compared with the model's own. Every test also checks that each
first beat reaches the MAC input exactly D cycles after it was taken and that
the MAC report of a local frame carries the local bit. The tests are listed
below.

==================================  ===========================================================
Test                                Content
==================================  ===========================================================
``test_one_step_sync``              24 one-step Syncs with and without VLAN, signed link delay
                                    and asymmetry, free-running time wrapping through 2^64
``test_two_step_fill_and_follow``   16 two-step Syncs, each followed at the minimum gap by its
                                    Follow_Up, every entry used and freed
``test_local_pdelay_resp``          16 local one-step Pdelay_Resp, field at bytes 22 to 29 and,
                                    with VLAN, 26 to 33
``test_saturation``                 positive and negative overflow of Sync and Follow_Up, a field
                                    at 0x7FFF_FFFF_FFFF_FFFF with a negative delta, a local
                                    modulo wrap
``test_other_kinds_untouched``      40 frames of every other kind and length with no edit
``test_back_to_back_mix``           120 frames of every kind at the minimum gap in random order,
                                    stomped frames among them
``test_stomped_frames``             edited frames with every status bit, runts cut inside and
                                    just after their field
``test_disabled_mac``               frames dropped by a disabled MAC fill nothing, traffic after
                                    it is edited
==================================  ===========================================================

Synthesis of the editor alone at the ASAP7 slow corner, with the constraints
of the other units, meets the 3.2 ns clock by all three measures. Its cells,
registers and slacks are listed in Synthesis, section 3. Its layout routed
every net, met setup and hold at both corners and was proved equal to its
RTL (Layout, section 4.1). In an earlier run the five copies of the
descriptor that ``m_desc`` needs took 595 of the unit's 1,595 registers.

The bound checker ``tm_tc_edit_chk`` asserts that a stalled output holds,
that the input is held only by the MAC, that the MAC never stalls the output
inside a frame, that no output gap appears inside a frame unless the source
left one, that each Follow_Up reads once in the cycle after its first beat,
and that a fill and a read never meet on one entry. The ``tm_mac_tx`` checker
runs in the same suite and fails on any source underrun.
