# =============================================================================
# test_modes_model.py : self-tests of the operating-mode rules
# =============================================================================
import struct

import pytest

import dup_model as dm
import fwd_model as fm
import node_model as nm
from node_model import (PORT_A, PORT_B, PORT_IL, PORT_HOST, REG, NodeModel, RingArrival,
                        StreamArrival)

OWN = bytes.fromhex("02AA00000001")
PEER = bytes.fromhex("02BB00000002")
OTHER = bytes.fromhex("02CC00000003")
SAN = bytes.fromhex("02DD00000004")
GROUP = bytes.fromhex("01005E000001")
PTP_GROUP = bytes.fromhex("011B19000000")
UNIT = nm.AGING_UNIT


# -----------------------------------------------------------------------------
# Frame builders
# -----------------------------------------------------------------------------
def plain(dst, src, length=60, fill=0, vlan=None):
    head = dst + src
    if vlan is not None:
        head += struct.pack(">HH", nm.ETYPE_VLAN, vlan)
    head += struct.pack(">H", 0x0800)
    return head + bytes((fill + i) & 0xFF for i in range(length - len(head)))


def prp(dst, src, seq, lan, length=100, fill=0, vlan=None):
    return nm.append_trailer(plain(dst, src, length - 6, fill, vlan), seq, lan)


def hsr(dst, src, seq, path=0, length=100, fill=0):
    return nm.insert_hsr(plain(dst, src, length - 6, fill), path, seq)


def wire(frame):
    return frame + nm.fcs_bytes(frame)


def bad(frame):
    out = bytearray(wire(frame))
    out[30] ^= 0xFF
    return bytes(out)


def ring(port, frame, start, ident=None):
    cycles = (len(frame) + 8 + 3) // 4
    return RingArrival(port=port, data=frame, start=start, end=start + cycles, ident=ident)


def stream(frame, end, port=PORT_IL):
    return StreamArrival(port=port, data=frame, end=end)


def ptp_lan(src, sequence_id):
    body = bytearray(54)
    body[0] = 0
    body[1] = 2
    body[30:32] = struct.pack(">H", sequence_id)
    return PTP_GROUP + src + struct.pack(">H", nm.ETYPE_PTP) + bytes(body)


def node_in(mode, prp_cfg=None, skew=None):
    node = NodeModel()
    node.set_own_mac(OWN)
    if prp_cfg is not None:
        node.write(REG["PRP_CFG"], prp_cfg)
    if skew is not None:
        node.write(REG["SKEW_TIME"], skew)
    node.write(REG["CTRL"], mode << 4)
    node.finish_init()
    node.write(REG["CTRL"], mode << 4 | nm.CTRL_ALL)
    return node


def on(expected, egress, required=True):
    return [e for e in expected if e.egress == egress and e.required == required]


# -----------------------------------------------------------------------------
# Trailer helpers
# -----------------------------------------------------------------------------
def test_trailer_append_pads_to_sixty_and_parses_back():
    short = plain(GROUP, PEER, 20)
    framed = nm.append_trailer(short, 0x1234, nm.LAN_B)
    assert len(framed) == 60 and framed[20:54] == bytes(34)
    trailer = nm.trailer_of(framed)
    assert (trailer.seq, trailer.lan, trailer.size) == (0x1234, nm.LAN_B, 46)
    assert nm.strip_trailer(framed) == short + bytes(34)


def test_trailer_size_counts_a_vlan_tag():
    framed = prp(GROUP, PEER, 9, nm.LAN_A, length=120, vlan=0x6005)
    assert nm.trailer_of(framed).size == 120 - 18


def test_trailer_wrong_suffix_or_size_is_no_trailer():
    framed = bytearray(prp(GROUP, PEER, 9, nm.LAN_A))
    assert nm.trailer_of(bytes(framed)) is not None
    framed[-1] ^= 1
    assert nm.trailer_of(bytes(framed)) is None
    framed = bytearray(prp(GROUP, PEER, 9, nm.LAN_A))
    framed[-3] ^= 1
    assert nm.trailer_of(bytes(framed)) is None
    assert nm.trailer_of(prp(GROUP, PEER, 9, nm.LAN_A) + bytes(4)) is None


def test_wildcard_clears_trailer_number():
    a = prp(GROUP, PEER, 5, nm.LAN_A)
    b = prp(GROUP, PEER, 77, nm.LAN_A)
    assert a != b and nm.wildcard_seq(a) == nm.wildcard_seq(b)
    assert nm.frame_seq(b) == 77


# -----------------------------------------------------------------------------
# Mode register
# -----------------------------------------------------------------------------
def test_mode_write_ignored_while_a_port_is_enabled():
    node = NodeModel()
    node.write(REG["CTRL"], nm.CTRL_RING_A)
    node.write(REG["CTRL"], 1 << 4 | nm.CTRL_RING_A)
    assert node.read(REG["CTRL"]) == nm.CTRL_RING_A
    assert node.read(REG["STATUS"]) == nm.STATUS_INIT_DONE | nm.STATUS_IGNORED
    assert node.read(REG["IRQ_STATUS"]) >> nm.IRQ_IGNORED_WRITE & 1
    # same mode with other enables is taken and clears bit 2
    node.write(REG["CTRL"], nm.CTRL_ALL)
    assert node.read(REG["CTRL"]) == nm.CTRL_ALL
    assert node.read(REG["STATUS"]) == nm.STATUS_INIT_DONE


def test_reserved_mode_ignored():
    node = NodeModel()
    for code in (5, 6, 7):
        node.write(REG["CTRL"], code << 4)
        assert node.read(REG["CTRL"]) == 0 and node.read(REG["STATUS"]) & nm.STATUS_IGNORED


def test_mode_change_sweeps_and_holds_ports():
    node = NodeModel()
    node.write(REG["CTRL"], nm.CTRL_ALL)
    node.table.record(PEER, 4, (PORT_A,))
    node.write(REG["CTRL"], 0)
    assert node.read(REG["STATUS"]) == nm.STATUS_INIT_DONE
    node.write(REG["CTRL"], 1 << 4 | nm.CTRL_ALL)
    assert node.read(REG["STATUS"]) == nm.STATUS_SWEEP and not node.table.entries
    expected = node.run(ring=[ring(PORT_A, wire(prp(GROUP, PEER, 1, nm.LAN_A)), 100)])
    assert not expected and node.counters[PORT_A][nm.CNT_RX].high == 0
    node.finish_init()
    assert node.read(REG["STATUS"]) == nm.STATUS_INIT_DONE


def test_entry_of_one_mode_not_seen_in_the_next():
    writes = [(0, REG["CTRL"], nm.CTRL_ALL, 0xF), (5000, REG["CTRL"], 0, 0xF),
              (5100, REG["CTRL"], 1 << 4 | nm.CTRL_ALL, 0xF)]
    node = NodeModel()
    node.set_own_mac(OWN)
    arrivals = [ring(PORT_A, wire(hsr(GROUP, PEER, 7)), 100),
                ring(PORT_A, wire(prp(GROUP, PEER, 7, nm.LAN_A)), 9000)]
    expected = node.run(ring=arrivals, writes=writes, inits=[8000])
    assert len(on(expected, PORT_IL)) == 2


# -----------------------------------------------------------------------------
# DANP
# -----------------------------------------------------------------------------
def test_danp_delivers_once_and_strips_trailer():
    node = node_in(nm.MODE_DANP)
    a = prp(GROUP, PEER, 3, nm.LAN_A)
    b = prp(GROUP, PEER, 3, nm.LAN_B)
    expected = node.run(ring=[ring(PORT_A, wire(a), 0), ring(PORT_B, wire(b), 40)])
    delivered = on(expected, PORT_IL)
    assert [e.data for e in delivered] == [nm.strip_trailer(a)]
    assert not on(expected, PORT_A) and not on(expected, PORT_B)
    assert node.counters[PORT_A][nm.CNT_UNIQUE].low == 1
    assert node.counters[PORT_B][nm.CNT_DUPLICATE].low == 1


def test_danp_trailer_kept_by_register():
    node = node_in(nm.MODE_DANP, prp_cfg=1)
    a = prp(GROUP, PEER, 3, nm.LAN_A)
    expected = node.run(ring=[ring(PORT_A, wire(a), 0)])
    assert [e.data for e in on(expected, PORT_IL)] == [a]


def test_danp_same_end_cycle_takes_a_first():
    node = node_in(nm.MODE_DANP, prp_cfg=1)
    a = prp(GROUP, PEER, 3, nm.LAN_A)
    b = prp(GROUP, PEER, 3, nm.LAN_B)
    expected = node.run(ring=[ring(PORT_B, wire(b), 0), ring(PORT_A, wire(a), 0)])
    assert [e.data for e in on(expected, PORT_IL)] == [a]


def test_danp_wrong_lan_counted_and_still_once():
    node = node_in(nm.MODE_DANP)
    arrivals = []
    for n in range(5):
        arrivals.append(ring(PORT_A, wire(prp(GROUP, PEER, n, nm.LAN_B)), 100 * n))
        arrivals.append(ring(PORT_B, wire(prp(GROUP, PEER, n, nm.LAN_A)), 100 * n + 50))
    expected = node.run(ring=arrivals)
    assert len(on(expected, PORT_IL)) == 5
    assert node.counters[PORT_A][nm.CNT_WRONG_LAN].low == 5
    assert node.counters[PORT_B][nm.CNT_WRONG_LAN].low == 5
    assert node.counters[PORT_B][nm.CNT_DUPLICATE].low == 5


def test_danp_frame_without_trailer_delivered_as_is_every_copy():
    node = node_in(nm.MODE_DANP)
    frame = plain(GROUP, PEER, 80)
    broken = bytearray(prp(GROUP, PEER, 1, nm.LAN_A))
    broken[-3] += 1
    unaddressed = plain(OTHER, PEER, 80)
    arrivals = [ring(PORT_A, wire(frame), 0), ring(PORT_B, wire(frame), 10),
                ring(PORT_A, wire(bytes(broken)), 100), ring(PORT_A, wire(unaddressed), 200)]
    expected = node.run(ring=arrivals)
    assert [e.data for e in on(expected, PORT_IL)] == [frame, frame, bytes(broken)]
    assert node.counters[PORT_A][nm.CNT_NO_TRAILER].low == 3
    assert node.counters[PORT_A][nm.CNT_UNTAGGED].high == 0


def test_danp_ptp_to_host_only_without_trailer_count():
    node = node_in(nm.MODE_DANP)
    frame = ptp_lan(PEER, 0x55)
    expected = node.run(ring=[ring(PORT_A, wire(frame), 0), ring(PORT_B, wire(frame), 5)])
    host = on(expected, PORT_HOST)
    assert sorted(e.ingress for e in host) == [PORT_A, PORT_B] and all(e.kind == nm.KIND_PTP for e in host)
    assert not on(expected, PORT_IL)
    assert node.counters[PORT_A][nm.CNT_NO_TRAILER].high == 0


def test_danp_tagged_ptp_reaches_the_host_untagged():
    """An HSR-tagged PTP frame on a LAN port goes to the host with its tag removed, as on a ring port."""
    node = node_in(nm.MODE_DANP)
    copies = [nm.insert_hsr(ptp_lan(PEER, 0x56), path, 900) for path in (0, 1)]
    expected = node.run(ring=[ring(PORT_A, wire(copies[0]), 0), ring(PORT_B, wire(copies[1]), 5)])
    host = on(expected, PORT_HOST)
    assert [e.data for e in host] == [ptp_lan(PEER, 0x56)] * 2
    assert not on(expected, PORT_IL) and not on(expected, PORT_A) and not on(expected, PORT_B)


def test_danp_corrupted_copy_and_skew_of_64():
    node = node_in(nm.MODE_DANP)
    arrivals = []
    count = 80
    for n in range(count):
        early = wire(prp(GROUP, PEER, n, nm.LAN_A))
        arrivals.append(ring(PORT_A, bad(prp(GROUP, PEER, n, nm.LAN_A)) if n == 10 else early, 30 * n))
        arrivals.append(ring(PORT_B, wire(prp(GROUP, PEER, n, nm.LAN_B)), 30 * (n + 64)))
    expected = node.run(ring=arrivals)
    delivered = on(expected, PORT_IL)
    assert len(delivered) == count
    assert [e.ingress for e in delivered].count(PORT_B) == 1
    assert node.counters[PORT_B][nm.CNT_STALE].high == 0


def terminated(port, frame, start):
    data = wire(frame)
    return RingArrival(port=port, data=data, start=start, end=start + (8 + len(data)) // 4)


def late_copy_of_zero(newer_length, length, after, older_first=None):
    """A's copy of 0 bad and A's 64 of newer_length bytes, then B's copy of 0 of length bytes whose
    Terminate comes after cycles after that of A's 64; older_first None keeps the order of ends.
    Returns the ports delivered from and the model."""
    node = node_in(nm.MODE_DANP)
    newer = terminated(PORT_A, prp(GROUP, PEER, 64, nm.LAN_A, newer_length - 4), 200)
    start = newer.end + after - (8 + length) // 4
    late = terminated(PORT_B, prp(GROUP, PEER, 0, nm.LAN_B, length - 4), start)
    if older_first is not None:
        node.danp_choice = {nm.danp_key(late): older_first}
    early = RingArrival(port=PORT_A, data=bad(prp(GROUP, PEER, 0, nm.LAN_A)), start=0, end=27)
    expected = node.run(ring=[early, newer, late])
    return sorted(e.ingress for e in on(expected, PORT_IL)), node


def outcome_of(ports, node):
    counts = (node.counters[PORT_B][nm.CNT_UNIQUE].low, node.counters[PORT_B][nm.CNT_STALE].low)
    if ports == [PORT_A, PORT_B] and counts == (1, 0):
        return "delivered"
    if ports == [PORT_A] and counts == (0, 1):
        return "stale"
    return (ports, counts)


def test_danp_lookup_arrivals_lag_terminate_by_lane():
    assert nm.danp_lookup_arrival(terminated(PORT_A, prp(GROUP, PEER, 1, nm.LAN_A, 60), 0)) == 22
    long_frame = terminated(PORT_B, prp(GROUP, PEER, 1, nm.LAN_B, 1518), 0)
    assert long_frame.end == 382 and nm.danp_lookup_arrival(long_frame) == 387


@pytest.mark.parametrize("after, older_first, stale", [(-1, False, False), (0, False, True), (3, False, True),
                                                       (4, True, True)])
def test_danp_late_copy_of_a_number_64_behind(after, older_first, stale):
    # B's 102 bytes reach the table 5 cycles after the Terminate, A's 64 bytes 4 cycles after it
    assert outcome_of(*late_copy_of_zero(64, 102, after, older_first=True)) == ("stale" if after >= 4 else
                                                                                 "delivered")
    assert outcome_of(*late_copy_of_zero(64, 102, after, older_first=older_first)) == (
        "stale" if stale else "delivered")


def test_danp_lookup_order_overrides_the_order_of_ends():
    # B's 104 bytes reach the table 4 cycles after the Terminate, A's 102 bytes 5 cycles after it,
    # so one cycle late on the line the two meet at the table and the older number goes first
    assert outcome_of(*late_copy_of_zero(102, 104, 1)) == "stale"
    for older_first in (True, False):
        assert outcome_of(*late_copy_of_zero(102, 104, 1, older_first=older_first)) == "delivered"
    assert outcome_of(*late_copy_of_zero(102, 104, 2, older_first=False)) == "stale"


def test_danp_interlink_gets_trailers_with_node_numbers():
    node = node_in(nm.MODE_DANP)
    frames = [plain(GROUP, OTHER, 30), plain(GROUP, OTHER, 200)]
    expected = node.run(streams=[stream(f, 10 * i) for i, f in enumerate(frames)],
                        commits=[(100, 0), (150, 1)])
    for egress, lan in ((PORT_A, nm.LAN_A), (PORT_B, nm.LAN_B)):
        out = [e.data for e in on(expected, egress)]
        assert out == [nm.append_trailer(frames[0], 0, lan), nm.append_trailer(frames[1], 1, lan)]
        assert len(out[0]) == 60
    # copies from the other node's LANs with the node's own numbers come back as duplicates
    back = [ring(PORT_A, wire(nm.append_trailer(frames[0], 0, nm.LAN_A)), 1000)]
    node.expected = []
    assert not on(node.run(ring=back), PORT_IL)


# -----------------------------------------------------------------------------
# Stale and skew-time rules
# -----------------------------------------------------------------------------
def test_danh_stale_frame_neither_delivered_nor_forwarded():
    node = node_in(nm.MODE_DANH)
    arrivals = [ring(PORT_A, wire(hsr(GROUP, PEER, n)), 40 * n) for n in range(70)]
    arrivals.append(ring(PORT_B, wire(hsr(GROUP, PEER, 0, path=1)), 40 * 71))
    expected = node.run(ring=arrivals)
    assert len(on(expected, PORT_IL)) == 70
    assert not [e for e in on(expected, PORT_A) if e.ingress == PORT_B]
    assert node.counters[PORT_B][nm.CNT_STALE].low == 1


@pytest.mark.parametrize("mode", [nm.MODE_DANH, nm.MODE_DANP, nm.MODE_REDBOX_SAN])
def test_sparse_source_restarts_the_window(mode):
    node = node_in(mode, skew=1)
    numbers = [(40000 * i) % 65536 for i in range(5)]
    gap = 3 * UNIT + 100
    arrivals = []
    for i, n in enumerate(numbers):
        frame = prp(GROUP, PEER, n, nm.LAN_A) if mode == nm.MODE_DANP else hsr(GROUP, PEER, n)
        arrivals.append(ring(PORT_A, wire(frame), gap * i))
    expected = node.run(ring=arrivals)
    assert len(on(expected, PORT_IL)) == 5
    # 40,000 ahead counts as behind, so every frame after the first restarts its window
    restarts = sum(1 for i in range(1, 5) if nm.seq_ahead(numbers[i], numbers[i - 1]) > 32767)
    assert restarts > 0
    assert node.counters[PORT_A][nm.CNT_WINDOW_RESTART].low == restarts
    assert node.counters[PORT_A][nm.CNT_STALE].high == 0


def test_late_copy_behind_window_within_skew_time_is_stale():
    node = node_in(nm.MODE_DANP, skew=1)
    arrivals = [ring(PORT_A, wire(prp(GROUP, PEER, n, nm.LAN_A)), 30 * n) for n in range(100)]
    arrivals.append(ring(PORT_B, wire(prp(GROUP, PEER, 3, nm.LAN_B)), 30 * 100 + UNIT))
    expected = node.run(ring=arrivals)
    assert len(on(expected, PORT_IL)) == 100
    assert node.counters[PORT_B][nm.CNT_STALE].low == 1


def test_skew_time_zero_disables_restart():
    node = node_in(nm.MODE_DANH, skew=0)
    arrivals = [ring(PORT_A, wire(hsr(GROUP, PEER, 0)), 0),
                ring(PORT_A, wire(hsr(GROUP, PEER, 40000)), 10 * UNIT)]
    expected = node.run(ring=arrivals)
    assert len(on(expected, PORT_IL)) == 1 and node.counters[PORT_A][nm.CNT_STALE].low == 1


def test_skew_margin_is_refused():
    node = node_in(nm.MODE_DANH, skew=1)
    arrivals = [ring(PORT_A, wire(hsr(GROUP, PEER, 0)), 0),
                ring(PORT_A, wire(hsr(GROUP, PEER, 40000)), 2 * UNIT + UNIT // 2)]
    with pytest.raises(nm.SkewMargin):
        node.run(ring=arrivals)


# -----------------------------------------------------------------------------
# HSR-SAN RedBox
# -----------------------------------------------------------------------------
def test_san_redbox_delivery_rules():
    node = node_in(nm.MODE_REDBOX_SAN)
    frames = [hsr(GROUP, PEER, 1), hsr(SAN, PEER, 2), hsr(OWN, PEER, 3)]
    expected = node.run(ring=[ring(PORT_A, wire(f), 100 * i) for i, f in enumerate(frames)])
    assert [e.data for e in on(expected, PORT_IL)] == [nm.strip_hsr(frames[0]), nm.strip_hsr(frames[1])]
    assert [e.data for e in on(expected, PORT_B)] == [frames[0], frames[1]]
    host = on(expected, PORT_HOST)
    assert [e.data for e in host] == [nm.strip_hsr(frames[2])] and host[0].kind == nm.KIND_OTHER


def test_san_redbox_interlink_tagged_with_node_numbers():
    node = node_in(nm.MODE_REDBOX_SAN)
    frame = plain(GROUP, SAN, 90)
    expected = node.run(streams=[stream(frame, 10)], commits=[(100, 0)])
    assert [e.data for e in on(expected, PORT_A)] == [nm.insert_hsr(frame, 0, 0)]
    assert [e.data for e in on(expected, PORT_B)] == [nm.insert_hsr(frame, 1, 0)]


# -----------------------------------------------------------------------------
# HSR-PRP RedBox
# -----------------------------------------------------------------------------
NETID = 3
PRP_CFG_B = NETID << 4 | 1 << 1


def test_prp_redbox_ring_to_interlink_appends_trailer_and_filters_netid():
    node = node_in(nm.MODE_REDBOX_PRP, prp_cfg=PRP_CFG_B)
    mine = hsr(GROUP, PEER, 9, path=fm.prp_path_field(NETID, False))
    other = hsr(GROUP, PEER, 10, path=fm.prp_path_field(2, True))
    ring_node = hsr(GROUP, OTHER, 11, path=1)
    arrivals = [ring(PORT_A, wire(f), 100 * i) for i, f in enumerate((mine, other, ring_node))]
    expected = node.run(ring=arrivals)
    delivered = [e.data for e in on(expected, PORT_IL)]
    assert delivered == [nm.append_trailer(nm.strip_hsr(other), 10, nm.LAN_B),
                         nm.append_trailer(nm.strip_hsr(ring_node), 11, nm.LAN_B)]
    assert len(on(expected, PORT_B)) == 3


def test_prp_redbox_trailer_frame_from_interlink():
    node = node_in(nm.MODE_REDBOX_PRP, prp_cfg=PRP_CFG_B)
    frame = prp(GROUP, SAN, 500, nm.LAN_B, length=40)
    expected = node.run(streams=[stream(frame, 10), stream(frame, 50)])
    path = fm.prp_path_field(NETID, True)
    tagged = nm.pad60(nm.insert_hsr(nm.strip_trailer(frame), path, 500))
    assert [e.data for e in on(expected, PORT_A)] == [tagged]
    assert [e.data for e in on(expected, PORT_B)] == [tagged]
    assert node.counters[PORT_IL][nm.CNT_DUPLICATE].low == 1
    # the copy coming back around the ring is not delivered again
    node.expected = []
    back = node.run(ring=[ring(PORT_B, wire(tagged), 400)])
    assert not back


def test_prp_redbox_interlink_wrong_lan_and_no_trailer():
    node = node_in(nm.MODE_REDBOX_PRP, prp_cfg=PRP_CFG_B)
    wrong = prp(GROUP, SAN, 7, nm.LAN_A)
    none = plain(GROUP, SAN, 70)
    expected = node.run(streams=[stream(wrong, 10), stream(none, 30)], commits=[(100, 0)])
    assert node.counters[PORT_IL][nm.CNT_WRONG_LAN].low == 1
    assert node.counters[PORT_IL][nm.CNT_NO_TRAILER].low == 1
    on_a = on(expected, PORT_A)
    assert nm.parse(on_a[0].data).seq == 7 and on_a[0].alternatives
    assert on_a[1].data == nm.insert_hsr(none, 0, 0)


def test_prp_redbox_at_reset_delivers_danh_frames():
    node = node_in(nm.MODE_REDBOX_PRP)
    assert node.read(REG["PRP_CFG"]) == 0x10 and node.netid == 1
    frame = hsr(GROUP, PEER, 12)
    copies = [ring(port, wire(nm.insert_hsr(nm.strip_hsr(frame), port, 12)), 100 * port) for port in (PORT_A, PORT_B)]
    trailer_frame = prp(GROUP, SAN, 600, nm.LAN_A)
    expected = node.run(ring=copies, streams=[stream(trailer_frame, 400)])
    assert [e.data for e in on(expected, PORT_IL)] == [nm.append_trailer(nm.strip_hsr(frame), 12, nm.LAN_A)]
    injected = nm.pad60(nm.insert_hsr(nm.strip_trailer(trailer_frame), fm.prp_path_field(1, False), 600))
    assert [e.data for e in on(expected, PORT_A) if e.ingress == PORT_IL] == [injected]


def test_prp_redbox_ring_copy_pending_holds_interlink_frame():
    node = node_in(nm.MODE_REDBOX_PRP, prp_cfg=PRP_CFG_B)
    ring_frame = hsr(GROUP, SAN, 40, path=fm.prp_path_field(2, False), length=1500)
    il_frame = prp(GROUP, SAN, 40, nm.LAN_B)
    arrival = ring(PORT_A, wire(ring_frame), 0)
    expected = node.run(ring=[arrival], streams=[stream(il_frame, 100)])
    assert not [e for e in expected if e.ingress == PORT_IL]
    assert node.counters[PORT_IL][nm.CNT_DUPLICATE].low == 1

    node = node_in(nm.MODE_REDBOX_PRP, prp_cfg=PRP_CFG_B)
    arrival = ring(PORT_A, bad(ring_frame), 0)
    expected = node.run(ring=[arrival], streams=[stream(il_frame, 100)])
    assert len([e for e in expected if e.ingress == PORT_IL]) == 2


# -----------------------------------------------------------------------------
# QuadBox
# -----------------------------------------------------------------------------
def test_quadbox_keeps_tag_both_ways():
    node = node_in(nm.MODE_QUADBOX)
    frame = hsr(GROUP, PEER, 77, path=1)
    expected = node.run(ring=[ring(PORT_A, wire(frame), 0)])
    assert [e.data for e in on(expected, PORT_IL)] == [frame]
    node = node_in(nm.MODE_QUADBOX)
    untagged = plain(GROUP, PEER, 80)
    expected = node.run(streams=[stream(frame, 10), stream(frame, 40), stream(untagged, 80)])
    assert [e.data for e in on(expected, PORT_A)] == [frame] and [e.data for e in on(expected, PORT_B)] == [frame]
    assert node.counters[PORT_IL][nm.CNT_DUPLICATE].low == 1
    assert node.counters[PORT_IL][nm.CNT_UNTAGGED].low == 1


def test_quadbox_stale_interlink_frame_dropped():
    node = node_in(nm.MODE_QUADBOX, skew=0)
    arrivals = [ring(PORT_A, wire(hsr(GROUP, PEER, n)), 40 * n) for n in range(80)]
    expected = node.run(ring=arrivals, streams=[stream(hsr(GROUP, PEER, 2), 40 * 81)])
    assert not [e for e in expected if e.ingress == PORT_IL]
    assert node.counters[PORT_IL][nm.CNT_STALE].low == 1


def test_quadbox_injected_frame_returning_late_does_not_circulate():
    node = node_in(nm.MODE_QUADBOX, skew=0)
    first = hsr(GROUP, SAN, 0)
    streams = [stream(hsr(GROUP, SAN, n), 30 * n) for n in range(100)]
    expected = node.run(streams=streams, ring=[ring(PORT_A, wire(first), 30 * 101)])
    assert len(on(expected, PORT_B)) == 100
    assert node.counters[PORT_A][nm.CNT_STALE].low == 1


def test_redundant_host_frame_paths():
    for mode, form in ((nm.MODE_QUADBOX, "hsr"), (nm.MODE_DANP, "prp")):
        node = node_in(mode)
        frame = plain(GROUP, OWN, 70)
        expected = node.run(streams=[StreamArrival(port=PORT_HOST, data=frame, end=5, redundant=True)],
                            commits=[(50, 0)])
        out = on(expected, PORT_A)[0].data
        assert out == (nm.insert_hsr(frame, 0, 0) if form == "hsr" else nm.append_trailer(frame, 0, nm.LAN_A))


# -----------------------------------------------------------------------------
# Rule functions and the duplicate-table model
# -----------------------------------------------------------------------------
def test_rule_tables():
    assert fm.ring_delivery(fm.MODE_DANH, False, True) == "interlink"
    assert fm.ring_delivery(fm.MODE_DANH, False, False) is None
    assert fm.ring_delivery(fm.MODE_REDBOX_SAN, False, False) == "interlink"
    assert fm.ring_delivery(fm.MODE_REDBOX_SAN, False, True) == "host"
    assert fm.ring_delivery(fm.MODE_REDBOX_PRP, True, False, netid_match=True) is None
    assert fm.interlink_rule(fm.MODE_QUADBOX, False, False) == "untagged"
    assert fm.interlink_rule(fm.MODE_REDBOX_PRP, False, True) == "trailer"
    assert fm.interlink_rule(fm.MODE_REDBOX_PRP, False, False) == "hsr"
    assert fm.interlink_verdict("pending") == ("hold", None)
    assert fm.interlink_verdict("stale") == ("drop", "STALE")
    assert fm.ctrl_write_accepted(0x0F, 0x0F) and not fm.ctrl_write_accepted(0x01, 0x11)
    assert fm.ctrl_write_accepted(0x00, 0x4F) and not fm.ctrl_write_accepted(0x00, 0x50)


def test_dup_model_stale_never_forwarded_and_skew_restart():
    model = dm.DupModel(skew_time=1)
    src = 0x02BB00000002
    model.mark(src, 1000, 0)
    assert model.lookup(dm.PORT_A, src, 900, 10).key() == (dm.STALE, False, None, None)
    model.fate(dm.PORT_A, True, 11)
    model.drain_commits(12)
    late = 3 * dm.COARSE_CYCLES
    assert model.lookup(dm.PORT_A, src, 900, late).key() == (dm.NEW, True, None, None)
    model.fate(dm.PORT_A, True, late + 1)
    model.drain_commits(late + 2)
    assert model.restarts == [dm.PORT_A]
    assert model.table.find(src).top == 900


def test_dup_model_interlink_lookup():
    model = dm.DupModel()
    src = 0x02DD00000004
    assert model.lookup(dm.PORT_IL, src, 5, 0).code == dm.NEW
    assert model.lookup(dm.PORT_A, src, 5, 10).key() == (dm.DUP, False, None, None)
    assert model.lookup(dm.PORT_IL, src, 5, 20).code == dm.DUP

    model.lookup(dm.PORT_B, src, 6, 30)
    deferred = model.lookup(dm.PORT_IL, src, 6, 31)
    assert deferred.code == dm.DEFER and deferred.wait_port == dm.PORT_IL
    assert model.lookup(dm.PORT_A, src, 6, 32).key() == (dm.DUP, False, None, None)
    model.fate(dm.PORT_B, False, 40)
    assert model.settlements == [(dm.PORT_IL, deferred.gen, False)]
    assert model.table.find(src).rx == [0b11, 0b11]


def test_restart_counted_once_for_a_pair():
    node = node_in(nm.MODE_DANH, skew=1)
    later = 3 * UNIT + 500
    arrivals = [ring(PORT_A, wire(hsr(GROUP, PEER, 0)), 0),
                ring(PORT_A, wire(hsr(GROUP, PEER, 40000)), later),
                ring(PORT_B, wire(hsr(GROUP, PEER, 40000, path=1)), later)]
    expected = node.run(ring=arrivals)
    assert len(on(expected, PORT_IL)) == 2
    assert node.counters[PORT_A][nm.CNT_WINDOW_RESTART].low == 1
    assert node.counters[PORT_B][nm.CNT_WINDOW_RESTART].high == 0
    assert node.counters[PORT_B][nm.CNT_DUPLICATE].low == 1


def test_redbox_unicast_to_node_held_copy_delivered_when_first_fails():
    node = node_in(nm.MODE_REDBOX_SAN)
    a = hsr(OWN, PEER, 210, 0, length=1518)
    b = hsr(OWN, PEER, 210, 1, length=1518)
    expected = node.run(ring=[ring(PORT_A, bad(a), 0), ring(PORT_B, wire(b), 60)])
    host = on(expected, PORT_HOST)
    assert len(host) == 1 and host[0].ingress == PORT_B and host[0].data == nm.strip_hsr(b)
    assert not on(expected, PORT_IL) and not on(expected, PORT_A)


def test_prp_redbox_ptp_to_interlink_without_trailer():
    node = node_in(nm.MODE_REDBOX_PRP, prp_cfg=PRP_CFG_B)
    body = struct.pack(">H", nm.ETYPE_PTP) + bytes(54)
    frame = nm.insert_hsr(PTP_GROUP + PEER + body, 0, 12)
    expected = node.run(ring=[ring(PORT_A, wire(frame), 0)])
    assert [e.data for e in on(expected, PORT_IL)] == [nm.strip_hsr(frame)]
    assert len(on(expected, PORT_HOST)) == 1


@pytest.mark.parametrize("ring_ok", [True, False])
def test_quadbox_second_interlink_frame_while_one_is_held(ring_ok):
    node = node_in(nm.MODE_QUADBOX)
    ring_frame = hsr(GROUP, SAN, 40, path=0, length=1500)
    arrival = ring(PORT_A, wire(ring_frame) if ring_ok else bad(ring_frame), 0)
    il_frame = hsr(GROUP, SAN, 40, path=1)
    expected = node.run(ring=[arrival], streams=[stream(il_frame, 100), stream(il_frame, 200)])
    injected = [e for e in expected if e.ingress == PORT_IL]
    assert len(injected) == (0 if ring_ok else 2)
    assert node.counters[PORT_IL][nm.CNT_DUPLICATE].low == (2 if ring_ok else 1)


def test_quadbox_ring_copy_of_a_number_held_by_the_interlink_is_a_duplicate():
    node = node_in(nm.MODE_QUADBOX)
    first = hsr(GROUP, SAN, 41, path=0, length=1500)
    second = hsr(GROUP, SAN, 41, path=1, length=1500)
    expected = node.run(ring=[ring(PORT_A, bad(first), 0), ring(PORT_B, wire(second), 250)],
                        streams=[stream(hsr(GROUP, SAN, 41, path=1), 100)])
    assert not on(expected, PORT_IL) and not [e for e in expected if e.ingress == PORT_B]
    assert len([e for e in expected if e.ingress == PORT_IL]) == 2
    assert node.counters[PORT_B][nm.CNT_DUPLICATE].low == 1
    assert node.counters[PORT_B][nm.CNT_UNIQUE].high == 0


def test_frame_judged_before_a_mode_change_commits_nothing_after_it():
    node = node_in(nm.MODE_REDBOX_SAN)
    long_a = ring(PORT_A, wire(hsr(GROUP, PEER, 500, 0, length=1500)), 0)
    ctrl = REG["CTRL"]
    writes = [(150, ctrl, nm.MODE_REDBOX_SAN << 4, 0xF), (160, ctrl, nm.MODE_QUADBOX << 4, 0xF),
              (2000, ctrl, nm.MODE_QUADBOX << 4 | nm.CTRL_ALL, 0xF)]
    copy_b = ring(PORT_B, wire(hsr(GROUP, PEER, 500, 1)), 3000)
    expected = node.run(ring=[long_a, copy_b], writes=writes, inits=[1900])
    assert len(on(expected, PORT_IL)) == 2 and len(on(expected, PORT_B)) == 1 and len(on(expected, PORT_A)) == 1
    assert node.counters[PORT_B][nm.CNT_UNIQUE].low == 1


def test_danp_tagged_lan_frame_judged_by_its_tag():
    node = node_in(nm.MODE_DANP)
    a = hsr(GROUP, PEER, 90, 0)
    b = hsr(GROUP, PEER, 90, 1)
    c = prp(GROUP, PEER, 91, nm.LAN_A)
    d = hsr(GROUP, PEER, 91, 1)
    expected = node.run(ring=[ring(PORT_A, wire(a), 0), ring(PORT_B, wire(b), 10),
                              ring(PORT_A, wire(c), 100), ring(PORT_B, wire(d), 110)])
    assert [e.data for e in on(expected, PORT_IL)] == [a, nm.strip_trailer(c)]
    assert node.counters[PORT_B][nm.CNT_DUPLICATE].low == 2
    assert [e.alternatives for e in on(expected, PORT_IL)] == [[(nm.strip_hsr(a), False)], []]
    assert node.counters[PORT_A][nm.CNT_NO_TRAILER].high == 1 and node.counters[PORT_B][nm.CNT_NO_TRAILER].high == 2
    assert node.counters[PORT_B][nm.CNT_NO_TRAILER].low == 0


def test_held_interlink_frame_keeps_its_place_among_later_ones():
    node = node_in(nm.MODE_QUADBOX)
    held = hsr(GROUP, SAN, 50, path=1)
    later = [hsr(GROUP, SAN, 51 + n, path=1) for n in range(2)]
    expected = node.run(ring=[ring(PORT_A, bad(hsr(GROUP, SAN, 50, path=0, length=1500)), 0)],
                        streams=[stream(held, 100), stream(later[0], 150), stream(later[1], 200)])
    sent = sorted(on(expected, PORT_A), key=lambda e: e.order)
    assert [e.data for e in sent] == [held] + later


# -----------------------------------------------------------------------------
# Interlink frames held on failing ring copies
# -----------------------------------------------------------------------------
def held_pair(mode, a_ok, b_ok, b_start, il_end, seq=60):
    """Ring copies of one 1,500-byte frame, B's arriving b_start cycles after A's, and an
    interlink frame of the same number ending at il_end."""
    node = node_in(mode, prp_cfg=PRP_CFG_B)
    copies = [hsr(GROUP, SAN, seq, path=fm.prp_path_field(2, port == PORT_B), length=1500) for port in (PORT_A, PORT_B)]
    if mode == nm.MODE_QUADBOX:
        il_frame = hsr(GROUP, SAN, seq, path=1, length=120)
    else:
        il_frame = prp(GROUP, SAN, seq, nm.LAN_B, length=120)
    arrivals = [ring(PORT_A, wire(copies[0]) if a_ok else bad(copies[0]), 0),
                ring(PORT_B, wire(copies[1]) if b_ok else bad(copies[1]), b_start)]
    expected = node.run(ring=arrivals, streams=[stream(il_frame, il_end)])
    injected = [e for e in expected if e.ingress == PORT_IL]
    delivered = [e.ingress for e in on(expected, PORT_IL)]
    return node, injected, delivered


@pytest.mark.parametrize("mode", [nm.MODE_REDBOX_PRP, nm.MODE_QUADBOX])
@pytest.mark.parametrize("a_ok, b_ok", [(False, False), (False, True), (True, False), (True, True)])
def test_interlink_frame_waits_for_both_ring_copies(mode, a_ok, b_ok):
    # B's copy is held behind A's and still pending when the interlink frame is looked up
    node, injected, delivered = held_pair(mode, a_ok, b_ok, 60, 200)
    assert node.interlink_holds == 1
    sent = not a_ok and not b_ok
    assert sorted(e.egress for e in injected) == ([PORT_A, PORT_B] if sent else [])
    assert delivered == ([PORT_A] if a_ok else [PORT_B] if b_ok else [])
    assert node.counters[PORT_IL][nm.CNT_DUPLICATE].low == node.counters[PORT_IL][nm.CNT_DUPLICATE].high == int(not sent)
    assert node.counters[PORT_B][nm.CNT_UNIQUE].high == int(not a_ok)


@pytest.mark.parametrize("mode", [nm.MODE_REDBOX_PRP, nm.MODE_QUADBOX])
@pytest.mark.parametrize("b_ok", [False, True])
def test_interlink_frame_waits_for_the_held_copy_after_the_first_failed(mode, b_ok):
    # A's copy has failed before the lookup, and B's copy, held behind it, is still arriving
    node, injected, delivered = held_pair(mode, False, b_ok, 200, 450)
    assert node.interlink_holds == 1
    assert sorted(e.egress for e in injected) == ([] if b_ok else [PORT_A, PORT_B])
    assert delivered == ([PORT_B] if b_ok else [])
    assert node.counters[PORT_IL][nm.CNT_DUPLICATE].high == int(b_ok)


def test_interlink_frame_sent_on_failed_copies_takes_the_number():
    node = node_in(nm.MODE_QUADBOX)
    copies = [hsr(GROUP, SAN, 61, path=port, length=1500) for port in (PORT_A, PORT_B)]
    il_frame = hsr(GROUP, SAN, 61, path=1, length=120)
    later = hsr(GROUP, SAN, 61, path=0, length=200)
    expected = node.run(ring=[ring(PORT_A, bad(copies[0]), 0), ring(PORT_B, bad(copies[1]), 60),
                              ring(PORT_A, wire(later), 900)],
                        streams=[stream(il_frame, 200), stream(il_frame, 300)])
    # the second interlink frame is a duplicate of the held one, and the later ring copy of the sent one
    assert len([e for e in expected if e.ingress == PORT_IL]) == 2
    assert not on(expected, PORT_IL)
    assert node.counters[PORT_IL][nm.CNT_DUPLICATE].low == 1
    assert node.counters[PORT_A][nm.CNT_DUPLICATE].low == 1


@pytest.mark.parametrize("b_start", [1, 40, 300])
def test_failed_held_copy_enters_the_suppression_list(b_start):
    # both copies of a number fail, B's held behind A's, and the number is still new afterwards
    node = node_in(nm.MODE_DANH)
    copies = [hsr(GROUP, PEER, 70, path=port, length=1500) for port in (PORT_A, PORT_B)]
    again = [hsr(GROUP, PEER, 70, path=port, length=200, fill=9) for port in (PORT_A, PORT_B)]
    arrivals = [ring(PORT_A, bad(copies[0]), 0), ring(PORT_B, bad(copies[1]), b_start),
                ring(PORT_B, wire(again[1]), 1000), ring(PORT_A, wire(again[0]), 1200)]
    expected = node.run(ring=arrivals)
    assert [(e.ingress, e.data) for e in on(expected, PORT_IL)] == [(PORT_B, nm.strip_hsr(again[1]))]
    # neither later copy is forwarded, its own port having seen a failed copy within SUPPRESS_AGE
    assert not on(expected, PORT_A) and not on(expected, PORT_B)
    assert node.counters[PORT_B][nm.CNT_SUPPRESSED].low == 1
    assert node.counters[PORT_A][nm.CNT_SUPPRESSED].low == 1
    assert node.counters[PORT_A][nm.CNT_DUPLICATE].low == 1
