# =============================================================================
# test_node_model.py : self-tests of the node reference model
# =============================================================================
import struct

import pytest

import node_model as nm
from node_model import (PORT_A, PORT_B, PORT_IL, PORT_HOST, REG, NodeModel, RingArrival,
                        StreamArrival)

OWN = bytes.fromhex("02AA00000001")
PEER = bytes.fromhex("02BB00000002")
OTHER = bytes.fromhex("02CC00000003")
GROUP = bytes.fromhex("01005E000001")
PTP_GROUP = bytes.fromhex("011B19000000")


# -----------------------------------------------------------------------------
# Frame builders
# -----------------------------------------------------------------------------
def hsr_frame(dst, src, seq, path=0, payload_len=46, etype=0x88B5, fill=0, vlan=None):
    body = struct.pack(">H", etype) + bytes((fill + i) & 0xFF for i in range(payload_len))
    lsdu = 4 + len(body)
    tag = struct.pack(">HHH", nm.ETYPE_HSR, (path << 12) | lsdu, seq)
    head = dst + src
    if vlan is not None:
        head += struct.pack(">HH", nm.ETYPE_VLAN, vlan)
    data = head + tag + body
    return data + nm.fcs_bytes(data)


def ptp_body(message_type=0, sequence_id=0x1234, size=54):
    body = bytearray(size)
    body[0] = message_type
    body[1] = 2
    body[2:4] = struct.pack(">H", size)
    body[30:32] = struct.pack(">H", sequence_id)
    return bytes(body)


def ptp_frame(src, seq, sequence_id, path=0):
    body = struct.pack(">H", nm.ETYPE_PTP) + ptp_body(0, sequence_id)
    tag = struct.pack(">HHH", nm.ETYPE_HSR, (path << 12) | (4 + len(body)), seq)
    data = PTP_GROUP + src + tag + body
    return data + nm.fcs_bytes(data)


def corrupt(frame, index=40):
    out = bytearray(frame)
    out[index] ^= 0xFF
    return bytes(out)


def ring(port, frame, start, ident=None):
    cycles = (len(frame) + 8 + 3) // 4
    return RingArrival(port=port, data=frame, start=start, end=start + cycles, ident=ident)


def model():
    node = NodeModel()
    node.write(REG["CTRL"], nm.CTRL_ALL)
    node.set_own_mac(OWN)
    return node


def on(expected, egress, required=True):
    return [e for e in expected if e.egress == egress and e.required == required]


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
def test_register_reset_values():
    node = NodeModel()
    assert node.read(REG["ID"]) == 0x544D4852
    assert node.read(REG["VERSION"]) == 0x00030000
    assert node.read(REG["MAX_LEN"]) == 1528
    assert node.read(REG["AGING"]) == 1908
    assert node.read(REG["SUPPRESS_AGE"]) == 0x400
    assert node.read(REG["PCP_MAP0"]) == 0x00FAC688
    assert node.read(REG["QUEUE0_7"]) == (2047 << 16) | 52
    assert node.read(REG["QUEUE3_0"]) == 2047 << 16
    assert node.read(REG["PHC_ADDEND_FRAC"]) == 0x33333333
    assert node.read(REG["STATUS"]) == 1
    assert node.read(REG["IRQ_STATUS"]) == 1


def test_register_masks_and_write_strobes():
    node = NodeModel()
    node.write(REG["OWN_MAC_HI"], 0xFFFFFFFF)
    assert node.read(REG["OWN_MAC_HI"]) == 0xFFFF
    node.write(REG["CTRL"], 0xFFFFFF4F)
    assert node.read(REG["CTRL"]) == 0x4F
    node.write(REG["OWN_MAC_LO"], 0x11223344, strb=0b0101)
    assert node.read(REG["OWN_MAC_LO"]) == 0x00220044
    node.write(REG["ID"], 0)
    assert node.read(REG["ID"]) == 0x544D4852
    node.write(REG["IRQ_STATUS"], 1)
    assert node.read(REG["IRQ_STATUS"]) == 0
    assert node.read(0x0FFC) == 0


def test_pcp_map_reset_is_identity():
    node = NodeModel()
    for pcp in range(8):
        h = nm.Header(da=GROUP, sa=PEER, vlan=True, pcp=pcp)
        assert node.frame_class(PORT_A, h) == pcp
    assert node.frame_class(PORT_A, nm.Header(da=GROUP, sa=PEER)) == 0


# -----------------------------------------------------------------------------
# Frame helpers
# -----------------------------------------------------------------------------
def test_insert_hsr_counts_padding_in_lsdu():
    short = GROUP + PEER + struct.pack(">H", 0x88B5) + bytes(4)
    tagged = nm.insert_hsr(short, 1, 7)
    h = nm.parse(tagged)
    assert h.hsr and h.path == 1 and h.seq == 7
    assert h.lsdu == 60 - 14
    long = GROUP + PEER + struct.pack(">HH", 0x8100, 0x6005) + struct.pack(">H", 0x88B5) + bytes(100)
    h = nm.parse(nm.insert_hsr(long, 0, 9))
    assert h.vlan and h.hsr_offset == 16 and h.lsdu == len(long) + 6 - 18
    assert nm.strip_hsr(nm.insert_hsr(long, 0, 9)) == long


def test_parse_ptp_fields():
    h = nm.parse(ptp_frame(PEER, 5, 0x4321)[:-4])
    assert h.ptp and h.ptp_seq == 0x4321 and h.seq == 5


# -----------------------------------------------------------------------------
# Ring ingress
# -----------------------------------------------------------------------------
def test_multicast_forwarded_both_ways_delivered_once():
    node = model()
    frame_a = hsr_frame(GROUP, PEER, 10, path=0)
    frame_b = hsr_frame(GROUP, PEER, 10, path=1)
    expected = node.run(ring=[ring(PORT_A, frame_a, 100), ring(PORT_B, frame_b, 300)])
    assert [e.data for e in on(expected, PORT_B)] == [frame_a[:-4]]
    assert [e.data for e in on(expected, PORT_A)] == [frame_b[:-4]]
    delivered = on(expected, PORT_IL)
    assert len(delivered) == 1 and delivered[0].data == nm.strip_hsr(frame_a[:-4])
    assert node.counters[PORT_A][nm.CNT_UNIQUE].low == 1
    assert node.counters[PORT_B][nm.CNT_DUPLICATE].low == 1


def test_unicast_rules():
    node = model()
    node.write(0x40, 0x00000009)
    node.write(0x44, 0x8000_02DD)
    host_mac = bytes.fromhex("02DD00000009")
    frames = [hsr_frame(OWN, PEER, 1), hsr_frame(OTHER, PEER, 2), hsr_frame(host_mac, PEER, 3)]
    expected = node.run(ring=[ring(PORT_A, f, 100 * i) for i, f in enumerate(frames)])
    assert [e.data for e in on(expected, PORT_B)] == [frames[1][:-4]]
    assert [e.data for e in on(expected, PORT_IL)] == [nm.strip_hsr(frames[0][:-4]),
                                                     nm.strip_hsr(frames[2][:-4])]


def test_untagged_and_own_and_runt():
    node = model()
    untagged = GROUP + PEER + struct.pack(">H", 0x88B5) + bytes(46)
    own = hsr_frame(GROUP, OWN, 4)
    runt = hsr_frame(GROUP, PEER, 5, payload_len=20)
    pdelay = nm.MAC_PDELAY + PEER + struct.pack(">H", nm.ETYPE_PTP) + ptp_body(2)
    arrivals = [ring(PORT_A, untagged + nm.fcs_bytes(untagged), 0), ring(PORT_A, own, 100),
                ring(PORT_A, runt, 200), ring(PORT_B, pdelay + nm.fcs_bytes(pdelay), 300)]
    expected = node.run(ring=arrivals)
    assert not on(expected, PORT_B) and not on(expected, PORT_IL) and not on(expected, PORT_A)
    host = on(expected, PORT_HOST)
    assert len(host) == 1 and host[0].kind == nm.KIND_PDELAY and host[0].ingress == PORT_B
    counts = node.counters[PORT_A]
    assert counts[nm.CNT_UNTAGGED].low == 1 and counts[nm.CNT_OWN].low == 1
    assert counts[nm.CNT_RUNT].low == 1 and counts[nm.CNT_RX].low == 3


def test_same_cycle_copies_judged_once():
    node = model()
    a = hsr_frame(GROUP, PEER, 7, path=0)
    b = hsr_frame(GROUP, PEER, 7, path=1)
    expected = node.run(ring=[ring(PORT_B, b, 50), ring(PORT_A, a, 50)])
    assert len(on(expected, PORT_IL)) == 1
    assert node.counters[PORT_A][nm.CNT_UNIQUE].low == 1
    assert node.counters[PORT_B][nm.CNT_DUPLICATE].low == 1


@pytest.mark.parametrize("early", [PORT_A, PORT_B])
@pytest.mark.parametrize("skew", [63, 64])
def test_skew_inside_window(early, skew):
    node = model()
    late = PORT_B if early == PORT_A else PORT_A
    arrivals = []
    count = 80
    for n in range(count):
        arrivals.append(ring(early, hsr_frame(GROUP, PEER, n, path=early), 21 * n))
        arrivals.append(ring(late, hsr_frame(GROUP, PEER, n, path=late), 21 * (n + skew)))
    expected = node.run(ring=arrivals)
    assert len(on(expected, PORT_IL)) == count
    assert node.counters[late][nm.CNT_STALE].high == 0
    assert node.counters[late][nm.CNT_DUPLICATE].low == count


def test_skew_beyond_window_is_stale():
    node = model()
    arrivals = []
    for n in range(70):
        arrivals.append(ring(PORT_A, hsr_frame(GROUP, PEER, n), 21 * n))
    arrivals.append(ring(PORT_B, hsr_frame(GROUP, PEER, 0, path=1), 21 * 65))
    node.run(ring=arrivals)
    assert node.counters[PORT_B][nm.CNT_STALE].low == 1


def test_sequence_wraps_inside_window():
    node = model()
    numbers = [(65530 + i) % 65536 for i in range(12)]
    arrivals = []
    for i, n in enumerate(numbers):
        arrivals.append(ring(PORT_A, hsr_frame(GROUP, PEER, n), 21 * i))
        arrivals.append(ring(PORT_B, hsr_frame(GROUP, PEER, n, path=1), 21 * (i + 5)))
    expected = node.run(ring=arrivals)
    assert len(on(expected, PORT_IL)) == 12
    assert node.counters[PORT_B][nm.CNT_DUPLICATE].low == 12


def test_early_copy_corrupted_other_delivered():
    node = model()
    a = corrupt(hsr_frame(GROUP, PEER, 3, payload_len=1000))
    b = hsr_frame(GROUP, PEER, 3, path=1, payload_len=1000)
    expected = node.run(ring=[ring(PORT_A, a, 0), ring(PORT_B, b, 40)])
    good = on(expected, PORT_IL)
    assert len(good) == 1 and good[0].ingress == PORT_B
    optional = on(expected, PORT_IL, required=False)
    assert len(optional) == 1 and optional[0].bad
    stomp = on(expected, PORT_B, required=False)
    assert len(stomp) == 1 and stomp[0].bad
    assert node.counters[PORT_A][nm.CNT_FCS_ERROR].low == 1
    assert node.counters[PORT_B][nm.CNT_UNIQUE].low == 1


def test_held_copy_discarded_when_first_intact():
    node = model()
    a = hsr_frame(GROUP, PEER, 3, payload_len=1000)
    b = hsr_frame(GROUP, PEER, 3, path=1, payload_len=1000)
    expected = node.run(ring=[ring(PORT_A, a, 0), ring(PORT_B, b, 40)])
    assert len(on(expected, PORT_IL)) == 1 and on(expected, PORT_IL)[0].ingress == PORT_A
    assert node.counters[PORT_B][nm.CNT_DUPLICATE].low == 1


def test_both_copies_corrupted_nothing_delivered():
    node = model()
    a = corrupt(hsr_frame(GROUP, PEER, 3, payload_len=500))
    b = corrupt(hsr_frame(GROUP, PEER, 3, path=1, payload_len=500))
    expected = node.run(ring=[ring(PORT_A, a, 0), ring(PORT_B, b, 40)])
    assert not on(expected, PORT_IL)


def test_stale_copy_not_recorded_when_window_moves_past_it():
    node = model()
    top = 0x1230
    arrivals = [ring(port, hsr_frame(GROUP, PEER, top, path=port), 0) for port in (PORT_A, PORT_B)]
    # t + 0x8000 on A is stale beside t + 0x7FFF on B, whose COMMIT lands before A's frame ends
    arrivals.append(ring(PORT_A, hsr_frame(GROUP, PEER, top + 0x8000), 100))
    arrivals.append(ring(PORT_B, hsr_frame(GROUP, PEER, top + 0x7FFF, path=1), 97))
    arrivals.append(ring(PORT_B, hsr_frame(GROUP, PEER, top + 0x8000, path=1), 130))
    expected = node.run(ring=arrivals)
    assert node.counters[PORT_A][nm.CNT_STALE].low == 1
    assert [x.ingress for x in on(expected, PORT_IL)] == [PORT_A, PORT_B, PORT_B]
    assert node.counters[PORT_B][nm.CNT_UNIQUE].low == 2


def test_corrupted_sequence_number_does_not_move_window():
    node = model()
    good = [hsr_frame(GROUP, PEER, n) for n in (100, 101)]
    broken = bytearray(hsr_frame(GROUP, PEER, 100))
    broken[16:18] = struct.pack(">H", 5000)
    arrivals = [ring(PORT_A, good[0], 0), ring(PORT_A, bytes(broken), 30), ring(PORT_A, good[1], 60)]
    expected = node.run(ring=arrivals)
    assert len(on(expected, PORT_IL)) == 2
    assert node.counters[PORT_A][nm.CNT_STALE].high == 0


# -----------------------------------------------------------------------------
# Interlink and host ingress
# -----------------------------------------------------------------------------
def test_interlink_tagged_marked_and_returning_copies_dropped():
    node = model()
    frames = [GROUP + src + struct.pack(">H", 0x88B5) + bytes(60) for src in (OWN, OTHER)]
    streams = [StreamArrival(port=PORT_IL, data=f, end=10 * i) for i, f in enumerate(frames)]
    node.run(streams=streams, commits=[(100, 0), (120, 1)])
    tagged = [e for e in node.expected if e.egress == PORT_A]
    assert [nm.parse(e.data).seq for e in tagged] == [0, 1]
    for e in node.expected:
        h = nm.parse(e.data)
        assert h.path == e.egress and h.lsdu == len(e.data) - 14

    sent = [e for e in node.expected if e.egress in (PORT_A, PORT_B)]
    back = []
    for i, e in enumerate(sent):
        data = e.data + nm.fcs_bytes(e.data)
        back.append(ring(PORT_B if e.egress == PORT_A else PORT_A, data, 1000 + 50 * i))
    node.expected = []
    expected = node.run(ring=back)
    assert not [e for e in expected if e.required]
    assert node.counters[PORT_A][nm.CNT_OWN].low == 1
    assert node.counters[PORT_A][nm.CNT_DUPLICATE].low == 1
    assert node.counters[PORT_A][nm.CNT_SUPPRESSED].low == 1


def test_host_raw_and_redundant():
    node = model()
    frame = OTHER + OWN + struct.pack(">H", 0x88B5) + bytes(30)
    raw = StreamArrival(port=PORT_HOST, data=frame, end=5, redundant=False, raw_mask=0b101)
    red = StreamArrival(port=PORT_HOST, data=frame, end=9, redundant=True, klass=3)
    expected = node.run(streams=[raw, red], commits=[(50, 0)])
    assert {e.egress for e in expected if e.local < 0} == {PORT_A, PORT_IL}
    assert [e for e in expected if e.egress == PORT_A and e.local < 0][0].data == nm.pad60(frame)
    tagged = [e for e in expected if e.local == 0]
    assert len(tagged) == 2 and all(e.klass == 3 for e in tagged)


def test_stream_frame_across_own_disable():
    """A host port disabled after a frame's first beat takes that frame to its end; a frame whose
    first beat comes after the disable is not taken."""
    frame = OTHER + OWN + struct.pack(">H", 0x88B5) + bytes(200)
    writes = [(100, REG["CTRL"], nm.CTRL_ALL & ~nm.CTRL_HOST, 0xF)]
    inside = StreamArrival(port=PORT_HOST, data=frame, end=140, redundant=False, raw_mask=0b100, start=90)
    after = StreamArrival(port=PORT_HOST, data=frame, end=200, redundant=False, raw_mask=0b100, start=150)
    node = model()
    expected = node.run(streams=[inside], writes=writes)
    assert len(on(expected, PORT_IL)) == 1
    assert node.counters[PORT_HOST][nm.CNT_RX].low == 1
    node = model()
    assert not node.run(streams=[after], writes=writes)


def test_host_frame_open_at_disable_is_sent():
    node = model()
    frame = OTHER + OWN + struct.pack(">H", 0x88B5) + bytes(986)
    writes = [(100, REG["CTRL"], nm.CTRL_ALL & ~nm.CTRL_HOST, 0xF)]
    open_frame = StreamArrival(port=PORT_HOST, data=frame, start=90, end=340, redundant=False, raw_mask=0b111)
    later = StreamArrival(port=PORT_HOST, data=frame, start=120, end=370, redundant=False, raw_mask=0b111)
    expected = node.run(streams=[open_frame, later], writes=writes)
    assert sorted(e.egress for e in expected) == [PORT_A, PORT_B, PORT_IL]
    assert node.counter_range(PORT_HOST, nm.CNT_RX).low == 1


def test_stream_errors_counted():
    node = model()
    arrivals = [StreamArrival(port=PORT_IL, data=bytes(60), end=1, bad=True),
                StreamArrival(port=PORT_IL, data=bytes(10), end=2),
                StreamArrival(port=PORT_IL, data=bytes(1600), end=3),
                StreamArrival(port=PORT_IL, data=bytes(30), end=4, cut=True)]
    expected = node.run(streams=arrivals)
    assert not expected
    counts = node.counters[PORT_IL]
    assert counts[nm.CNT_FCS_ERROR].low == 1 and counts[nm.CNT_RUNT].low == 1
    assert counts[nm.CNT_OVERSIZE].low == 1 and counts[nm.CNT_BAD_PREAMBLE].low == 1


def stream_frame(length):
    head = GROUP + PEER + struct.pack(">H", 0x88B5)
    return head + bytes(i & 0xFF for i in range(length - len(head)))


def passing_beat_end(limit):
    return limit // nm.STREAM_BEAT * nm.STREAM_BEAT + nm.STREAM_BEAT


STREAM_LENGTH_CASES = [
    # length from the limit, bad-frame bit, cut by a start beat, outcome
    (lambda limit: limit,                           False, False, "good"),
    (lambda limit: limit,                           True,  False, "fcs"),
    (lambda limit: limit + 1,                       False, False, "oversize"),
    (lambda limit: limit + 1,                       True,  False, "fcs"),
    (lambda limit: passing_beat_end(limit),         False, False, "oversize"),
    (lambda limit: passing_beat_end(limit),         True,  False, "fcs"),
    (lambda limit: passing_beat_end(limit) + 1,     False, False, "oversize"),
    (lambda limit: passing_beat_end(limit) + 1,     True,  False, "oversize"),
    (lambda limit: limit + 40,                      True,  False, "oversize"),
    (lambda limit: limit + 40,                      False, True,  "oversize"),
]


@pytest.mark.parametrize("port", [PORT_IL, PORT_HOST])
@pytest.mark.parametrize("max_len", [1528, 102, 100])
@pytest.mark.parametrize("case", range(len(STREAM_LENGTH_CASES)))
def test_stream_oversize_and_bad_frame_bit(port, max_len, case):
    length_of, bad, cut, outcome = STREAM_LENGTH_CASES[case]
    node = model()
    node.write(REG["MAX_LEN"], max_len)
    length = length_of(max_len - 4)
    arrival = StreamArrival(port=port, data=stream_frame(length), end=5, bad=bad, cut=cut,
                            redundant=port != PORT_HOST, raw_mask=0b100)
    expected = node.run(streams=[arrival], commits=[(50, 0)])

    counts = node.counters[port]
    wanted = {nm.CNT_RX: 1, nm.CNT_FCS_ERROR: int(outcome == "fcs"), nm.CNT_OVERSIZE: int(outcome == "oversize"),
              nm.CNT_RUNT: 0, nm.CNT_BAD_PREAMBLE: 0}
    for index, value in wanted.items():
        assert (counts[index].low, counts[index].high) == (value, value), nm.COUNTER_NAMES[index]
    if outcome == "good":
        assert expected and all(e.required for e in expected)
        assert {e.egress for e in expected} == ({PORT_IL} if port == PORT_HOST else {PORT_A, PORT_B})
    else:
        assert not expected


# -----------------------------------------------------------------------------
# PTP
# -----------------------------------------------------------------------------
def test_ptp_reaches_host_twice_and_interlink_once():
    node = model()
    a = ptp_frame(PEER, 40, 0x77, path=0)
    b = ptp_frame(PEER, 40, 0x77, path=1)
    expected = node.run(ring=[ring(PORT_A, a, 10), ring(PORT_B, b, 12)])
    host = on(expected, PORT_HOST)
    assert sorted(e.ingress for e in host) == [PORT_A, PORT_B]
    assert all(e.kind == nm.KIND_PTP and e.klass == 7 for e in host)
    assert host[0].data == nm.strip_hsr(a[:-4])
    assert len(on(expected, PORT_IL)) == 1


def test_host_copy_sfd_follows_the_start_lane():
    # seven bytes after the Start: lane 0 gives lane 3 of the next cycle, lanes 1 to 3 the cycle after
    places = {0: (11, 3), 1: (12, 0), 2: (12, 1), 3: (12, 2)}
    for lane, place in places.items():
        node = model()
        arrival = RingArrival(port=PORT_A, data=ptp_frame(PEER, 40 + lane, 0x77), start=10, end=30, lane=lane)
        host = on(node.run(ring=[arrival]), PORT_HOST)
        assert [(e.sfd_cycle, e.sfd_lane) for e in host] == [place]


def test_untagged_ptp_on_a_ring_is_dropped_and_counted():
    node = model()
    body = struct.pack(">H", nm.ETYPE_PTP) + ptp_body(0, 0x77)
    data = PTP_GROUP + PEER + body
    expected = node.run(ring=[ring(PORT_B, data + nm.fcs_bytes(data), 10)])
    assert expected == []
    assert node.counters[PORT_B][nm.CNT_UNTAGGED].low == 1


# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
def test_reset_clears_table_and_demotes_open_expectations():
    node = model()
    first = hsr_frame(GROUP, PEER, 1)
    again = hsr_frame(GROUP, PEER, 1, path=1)
    writes = [(1000, REG["CTRL"], nm.CTRL_ALL, 0xF)]
    expected = node.run(ring=[ring(PORT_A, first, 0), ring(PORT_B, again, 2000)],
                        resets=[500], inits=[900], writes=writes)
    before = [e for e in expected if e.deadline is not None]
    assert before and not any(e.required for e in before)
    assert len([e for e in on(expected, PORT_IL) if e.deadline is None]) == 1
    assert node.read(REG["OWN_MAC_LO"]) == 0


# -----------------------------------------------------------------------------
# Aging
# -----------------------------------------------------------------------------
def test_aged_source_is_new_again():
    node = model()
    writes = [(0, REG["CTRL"], nm.CTRL_ALL, 0xF), (0, REG["AGING"], 1, 0xF)]
    first = hsr_frame(GROUP, PEER, 7)
    later = 3 * nm.AGING_UNIT + 100
    expected = node.run(ring=[ring(PORT_A, first, 10), ring(PORT_A, first, later)], writes=writes)
    assert len(on(expected, PORT_IL)) == 2
    assert len(on(expected, PORT_B)) == 2


def test_source_inside_aging_is_still_known():
    node = model()
    writes = [(0, REG["CTRL"], nm.CTRL_ALL, 0xF), (0, REG["AGING"], 1, 0xF)]
    first = hsr_frame(GROUP, PEER, 7)
    expected = node.run(ring=[ring(PORT_A, first, 10), ring(PORT_A, first, nm.AGING_UNIT - 100)],
                        writes=writes)
    assert len(on(expected, PORT_IL)) == 1
    assert len(on(expected, PORT_B)) == 1


def test_lookup_in_aging_margin_is_refused():
    node = model()
    writes = [(0, REG["CTRL"], nm.CTRL_ALL, 0xF), (0, REG["AGING"], 1, 0xF)]
    first = hsr_frame(GROUP, PEER, 7)
    with pytest.raises(nm.AgingMargin):
        node.run(ring=[ring(PORT_A, first, 10), ring(PORT_A, first, 2 * nm.AGING_UNIT)], writes=writes)


# -----------------------------------------------------------------------------
# Scoreboard against model-made egress
# -----------------------------------------------------------------------------
def _scoreboard():
    import logging
    import os
    import sys
    sys.path.insert(0, os.path.join(os.path.dirname(__file__), "..", "lib"))
    import tm_scoreboard
    return tm_scoreboard.Scoreboard(logging.getLogger("scoreboard-selftest"))


class _Seen:
    def __init__(self, x, start):
        self.egress = x.egress
        self.data = x.data
        self.start = start
        self.end = start + 10
        self.bad = x.bad
        self.stomped = x.bad and x.egress in (PORT_A, PORT_B)
        self.truncated = False
        self.fcs_good = not x.bad
        self.sof = True
        self.first_user = 1 | x.ingress << 2 | x.kind << 4
        self.ingress_port = x.ingress
        self.kind = x.kind
        self.timestamp = 0


def _egress_of(expected):
    observed = {p: [] for p in range(4)}
    for n, x in enumerate(sorted(expected, key=lambda e: e.order)):
        if x.required:
            observed[x.egress].append(_Seen(x, 1000 + 30 * n))
    return observed


def _traffic():
    node = model()
    arrivals = []
    for n in range(20):
        arrivals.append(ring(PORT_A, hsr_frame(GROUP, PEER, n), 21 * n))
        arrivals.append(ring(PORT_B, hsr_frame(GROUP, PEER, n, path=1), 21 * (n + 3)))
    frame = GROUP + OTHER + struct.pack(">H", 0x88B5) + bytes(50)
    streams = [StreamArrival(port=PORT_IL, data=frame, end=600)]
    return node.run(ring=arrivals, streams=streams, commits=[(700, 0)])


def test_scoreboard_accepts_model_egress(tmp_path):
    expected = _traffic()
    board = _scoreboard()
    assert board.match(expected, _egress_of(expected)) == []
    decoded = board.decode(board.write_pcaps(str(tmp_path), "selftest"))
    assert board.errors == []
    assert decoded["hsr"] == 20 + 20 + 2


def test_scoreboard_flags_missing_and_doubled_delivery():
    expected = _traffic()
    observed = _egress_of(expected)
    observed[PORT_IL].append(observed[PORT_IL][3])
    observed[PORT_B].pop(5)
    errors = _scoreboard().match(expected, observed)
    assert any(e.startswith("unexpected frame on IL") for e in errors)
    assert any(e.startswith("missing frame on B") for e in errors)


def test_scoreboard_flags_reordering_and_bad_fcs():
    expected = _traffic()
    observed = _egress_of(expected)
    observed[PORT_B][2], observed[PORT_B][3] = observed[PORT_B][3], observed[PORT_B][2]
    observed[PORT_A][0].fcs_good = False
    errors = _scoreboard().match(expected, observed)
    assert any(e.startswith("order broken on B") for e in errors)
    assert any("bad FCS" in e for e in errors)


def test_corrupted_copy_suppresses_forwarding_within_suppress_age():
    node = model()
    limit = 0x400 * 1024
    arrivals = [ring(PORT_A, corrupt(hsr_frame(GROUP, PEER, 9, payload_len=200)), 0),
                ring(PORT_A, hsr_frame(GROUP, PEER, 9, payload_len=200), 500),
                ring(PORT_A, corrupt(hsr_frame(GROUP, PEER, 10, payload_len=200)), 1000),
                ring(PORT_A, hsr_frame(GROUP, PEER, 10, payload_len=200), limit + 2000)]
    expected = node.run(ring=arrivals)
    forwarded = on(expected, PORT_B)
    assert [nm.parse(e.data).seq for e in forwarded] == [10]
    assert node.counters[PORT_A][nm.CNT_SUPPRESSED].low == 1


# -----------------------------------------------------------------------------
# Buffer builds
# -----------------------------------------------------------------------------
@pytest.mark.parametrize("ncell, reserve, pool", [(2048, 52, 1819), (512, 52, 283), (256, 26, 131)])
def test_reset_pool_of_each_build(ncell, reserve, pool):
    assert nm.sm.top_reserve(ncell) == reserve
    queues = nm.sm.reset_queues(ncell)
    assert ncell - nm.sm.KEPT_CELLS - sum(r for row in queues for r, _ in row) == pool
    assert all(limit == 2047 for row in queues for _, limit in row)


def test_reset_queue_registers_follow_the_build():
    model = NodeModel()
    for egress, row in enumerate(nm.sm.reset_queues()):
        for klass, (reserve, limit) in enumerate(row):
            assert model.read(REG["QUEUE%d_%d" % (egress, klass)]) == limit << 16 | reserve
    assert model.read(REG["BUF_FREE"]) == nm.sm.NCELL << 16 | nm.sm.NCELL
