# =============================================================================
# test_mode_sweep_model.py : self-tests of queued frames at a mode change
# =============================================================================
import node_model as nm
import switch_model as sm
from node_model import PORT_A, PORT_B, PORT_IL, PORT_HOST, REG, RingArrival, StreamArrival
from test_modes_model import GROUP, PEER, SAN, hsr, node_in, on, plain, wire

CTRL = REG["CTRL"]
OLD = nm.MODE_QUADBOX
NEW = nm.MODE_REDBOX_SAN

# disable, mode write, STATUS bit 0, enable
DISABLE = 2000
WRITE = 2010
DONE = 2600
ENABLE = 2700
WRITES = [(DISABLE, CTRL, OLD << 4, 0xF), (WRITE, CTRL, NEW << 4, 0xF),
          (ENABLE, CTRL, NEW << 4 | nm.CTRL_ALL, 0xF)]


def arrival(port, seq, start, ident, length=100):
    data = wire(hsr(GROUP, PEER, seq, port, length=length))
    cycles = (len(data) + 8 + 3) // 4
    return RingArrival(port=port, data=data, start=start, end=start + cycles, ident=ident)


def change(ring=(), streams=(), departures=None, offered=(), writes=WRITES, inits=(DONE,)):
    node = node_in(OLD)
    expected = node.run(ring=ring, streams=streams, writes=writes, inits=inits, departures=departures,
                        offered=offered)
    return node, expected


def idents(expected, egress):
    return sorted(str(x.ident) for x in expected if x.egress == egress and x.required)


def drops(node, egress, klass=0):
    value = node.drops[egress][klass]
    return value.low, value.high


# -----------------------------------------------------------------------------
# Copies queued at the write
# -----------------------------------------------------------------------------
def test_copy_waiting_for_its_egress_is_discarded_and_counted():
    frames = [arrival(PORT_A, 10 + n, 100 * n, "f%d" % n) for n in range(3)]
    # ring B took every copy, m_il only the first
    seen = {(PORT_B, PORT_A, "f%d" % n): (150 + 100 * n, 180 + 100 * n) for n in range(3)}
    seen[(PORT_IL, PORT_A, "f0")] = (140, 170)
    node, expected = change(ring=frames, departures=seen)
    assert idents(expected, PORT_B) == ["f0", "f1", "f2"]
    assert idents(expected, PORT_IL) == ["f0"]
    assert drops(node, PORT_IL) == (2, 2) and drops(node, PORT_B) == (0, 0)
    assert node.read(REG["IRQ_STATUS"]) >> nm.IRQ_TAIL_DROP & 1
    assert node.read(nm.drop_offset(PORT_IL, 0)) == 2


def test_discard_counts_in_the_class_of_the_copy():
    node = node_in(OLD)
    node.write(REG["PCP_MAP0"], (node.read(REG["PCP_MAP0"]) & ~(7 << 24)) | 5 << 24)
    frames = [arrival(PORT_A, 10, 0, "f0")]
    node.run(ring=frames, writes=WRITES, inits=(DONE,), departures={(PORT_B, PORT_A, "f0"): (40, 70)})
    assert drops(node, PORT_IL, 5) == (1, 1) and drops(node, PORT_IL, 0) == (0, 0)


def test_copy_starting_after_the_write_is_not_expected():
    frames = [arrival(PORT_A, 10, 0, "f0")]
    for start in (WRITE + 1, WRITE + 300, ENABLE + 50):
        seen = {(PORT_B, PORT_A, "f0"): (40, 70), (PORT_IL, PORT_A, "f0"): (start, start + 30)}
        node, expected = change(ring=frames, departures=seen)
        assert not on(expected, PORT_IL) and not on(expected, PORT_IL, required=False)
        assert drops(node, PORT_IL) == (1, 1)


def test_copy_leaving_at_the_write_is_sent_to_its_end():
    long_frame = arrival(PORT_A, 10, WRITE - 200, "long", length=1500)
    seen = {(PORT_B, PORT_A, "long"): (WRITE - 180, WRITE + 200), (PORT_IL, PORT_A, "long"): (WRITE - 170,
                                                                                               WRITE + 210)}
    node, expected = change(ring=[long_frame], departures=seen)
    assert idents(expected, PORT_B) == ["long"] and idents(expected, PORT_IL) == ["long"]
    assert all(drops(node, e) == (0, 0) for e in range(4))


def test_disabled_ring_egress_sends_nothing_before_the_write():
    frames = [arrival(PORT_A, 10, 0, "f0")]
    late = DISABLE + nm.DISABLE_START + 5
    seen = {(PORT_B, PORT_A, "f0"): (late, late + 30), (PORT_IL, PORT_A, "f0"): (DISABLE + 5, DISABLE + 35)}
    node, expected = change(ring=frames, departures=seen)
    assert not on(expected, PORT_B) and drops(node, PORT_B) == (1, 1)
    # the interlink is not held by its enable, only by the sweep
    assert idents(expected, PORT_IL) == ["f0"] and drops(node, PORT_IL) == (0, 0)


def test_offered_first_beat_counts_as_leaving():
    frames = [arrival(PORT_A, 10 + n, 100 * n, "f%d" % n) for n in range(3)]
    seen = {(PORT_B, PORT_A, "f%d" % n): (150 + 100 * n, 180 + 100 * n) for n in range(3)}
    seen[(PORT_IL, PORT_A, "f0")] = (WRITE + 3, WRITE + 33)
    seen[(PORT_IL, PORT_A, "f1")] = (WRITE + 40, WRITE + 70)
    node, expected = change(ring=frames, departures=seen, offered=[(WRITE, PORT_IL)])
    assert idents(expected, PORT_IL) == ["f0"] and drops(node, PORT_IL) == (2, 2)
    node, expected = change(ring=frames, departures=seen)
    assert not on(expected, PORT_IL) and drops(node, PORT_IL) == (3, 3)


def test_interlink_frame_queued_for_the_rings_is_discarded():
    frame = hsr(GROUP, SAN, 70, 1)
    streams = [StreamArrival(port=PORT_IL, data=frame, end=500, ident="il")]
    seen = {(PORT_A, PORT_IL, "il"): (530, 560)}
    node, expected = change(streams=streams, departures=seen)
    assert [x.egress for x in expected if x.required] == [PORT_A]
    klass = node.frame_class(PORT_IL, nm.parse(frame))
    assert drops(node, PORT_B, klass) == (1, 1)


def test_host_copy_is_discarded_as_well():
    node, expected = change(ring=[arrival(PORT_A, 10, 0, "f0")], departures={})
    assert not expected
    assert drops(node, PORT_B) == (1, 1) and drops(node, PORT_IL) == (1, 1) and drops(node, PORT_HOST) == (0, 0)


def test_ring_ptp_copy_never_seen_may_be_an_orphan_drop():
    body = bytearray(54)
    body[0] = 0x08
    body[1] = 2
    ptp = bytes.fromhex("011B19000000") + PEER + bytes.fromhex("88F7") + bytes(body)
    data = wire(nm.insert_hsr(ptp, 0, 10))
    frame = RingArrival(port=PORT_A, data=data, start=0, end=(len(data) + 11) // 4, ident="follow")
    node, expected = change(ring=[frame], departures={})
    forward = [x for x in expected if x.egress == PORT_B]
    assert len(forward) == 1 and not forward[0].required
    klass = forward[0].klass
    assert drops(node, PORT_B, klass) == (0, 1)
    assert not [x for x in expected if x.egress == PORT_HOST]
    assert drops(node, PORT_HOST, klass) == (1, 1)


# -----------------------------------------------------------------------------
# Frames arriving across the disable
# -----------------------------------------------------------------------------
def test_frame_still_arriving_is_queued_in_the_sweep_and_discarded():
    long_frame = arrival(PORT_A, 10, DISABLE - 300, "long", length=1500)
    assert long_frame.end > WRITE
    node, expected = change(ring=[long_frame], departures={})
    assert not expected
    assert drops(node, PORT_B) == (1, 1) and drops(node, PORT_IL) == (1, 1)
    assert node.counters[PORT_A][nm.CNT_RX].low == 1


def test_frame_starting_at_the_disable_may_be_taken_or_ignored():
    frames = [arrival(PORT_A, 10, DISABLE - nm.ENABLE_MARGIN, "edge"), arrival(PORT_A, 11, DISABLE + 1, "after")]
    node, expected = change(ring=frames, departures={})
    assert not [x for x in expected if x.required]
    rx = node.counters[PORT_A][nm.CNT_RX]
    assert (rx.low, rx.high) == (0, 1)
    assert drops(node, PORT_B) == (0, 1) and drops(node, PORT_IL) == (0, 1)


def test_frame_before_the_margin_is_surely_taken():
    frames = [arrival(PORT_A, 10, DISABLE - nm.ENABLE_MARGIN - 1, "early")]
    node, _ = change(ring=frames, departures={})
    rx = node.counters[PORT_A][nm.CNT_RX]
    assert (rx.low, rx.high) == (1, 1) and drops(node, PORT_B) == (1, 1)


def test_frame_starting_at_the_enable_may_be_taken_in_the_new_mode():
    frames = [arrival(PORT_A, 10, ENABLE - 4, "edge"), arrival(PORT_A, 11, ENABLE + 60, "after")]
    node, expected = change(ring=frames)
    assert idents(expected, PORT_B) == ["after"] and idents(expected, PORT_IL) == ["after"]
    assert [str(x.ident) for x in expected if not x.required] == ["edge", "edge"]
    rx = node.counters[PORT_A][nm.CNT_RX]
    assert (rx.low, rx.high) == (1, 2)
    # HSR-SAN RedBox strips the tag of a delivered frame
    assert not nm.parse(on(expected, PORT_IL)[0].data).hsr


# -----------------------------------------------------------------------------
# Stream frames open at the write
# -----------------------------------------------------------------------------
def counts(node, port, index):
    value = node.counters[port][index]
    return value.low, value.high


def cut(port, data, head, **fields):
    return StreamArrival(port=port, data=data, end=DONE + 400, cut=True, written=WRITE, head=head, **fields)


def test_interlink_frame_open_at_the_write_is_counted_and_never_sent():
    before = StreamArrival(port=PORT_IL, data=hsr(GROUP, SAN, 70, 1), end=WRITE - 200, ident="before")
    open_frame = cut(PORT_IL, hsr(GROUP, SAN, 71, 1, length=1400), 240, ident="open")
    after = StreamArrival(port=PORT_IL, data=plain(GROUP, SAN, 200), end=ENABLE + 300, ident="after")
    node, expected = change(streams=[before, open_frame, after], departures={})
    assert not [x for x in expected if x.ident in ("before", "open")]
    assert {x.egress for x in expected if x.ingress == PORT_IL} == {PORT_A, PORT_B}
    assert counts(node, PORT_IL, nm.CNT_RX) == (3, 3)
    assert counts(node, PORT_IL, nm.CNT_BAD_PREAMBLE) == (1, 1)
    klass = node.frame_class(PORT_IL, nm.parse(before.data))
    assert drops(node, PORT_A, klass) == (1, 1) and drops(node, PORT_B, klass) == (1, 1)


def test_host_frame_open_at_the_write_is_counted_and_never_sent():
    frames = [cut(PORT_HOST, plain(GROUP, SAN, 300), 120, redundant=False, raw_mask=0b111, klass=2),
              cut(PORT_HOST, plain(GROUP, SAN, 300), 120, klass=3)]
    node, expected = change(streams=frames, departures={})
    assert not expected
    assert counts(node, PORT_HOST, nm.CNT_RX) == (2, 2)
    assert counts(node, PORT_HOST, nm.CNT_BAD_PREAMBLE) == (2, 2)
    assert all(drops(node, egress, klass) == (0, 0) for egress in range(4) for klass in range(8))


def test_bad_frame_bit_in_the_dropped_rest_is_not_counted():
    node, _ = change(streams=[cut(PORT_IL, hsr(GROUP, SAN, 70, 1, length=600), 80, bad=True)])
    assert counts(node, PORT_IL, nm.CNT_BAD_PREAMBLE) == (1, 1)
    assert counts(node, PORT_IL, nm.CNT_FCS_ERROR) == (0, 0)


def test_open_frame_past_the_limit_may_have_ended_as_oversize():
    writes = [(0, REG["MAX_LEN"], 204, 0xF)] + WRITES
    frame = hsr(GROUP, SAN, 70, 1, length=400)
    node, _ = change(streams=[cut(PORT_IL, frame, 200)], writes=writes)
    assert counts(node, PORT_IL, nm.CNT_BAD_PREAMBLE) == (1, 1)
    assert counts(node, PORT_IL, nm.CNT_OVERSIZE) == (0, 0)
    node, _ = change(streams=[cut(PORT_IL, frame, 204)], writes=writes)
    assert counts(node, PORT_IL, nm.CNT_BAD_PREAMBLE) == (0, 1)
    assert counts(node, PORT_IL, nm.CNT_OVERSIZE) == (0, 1)
    assert counts(node, PORT_IL, nm.CNT_RX) == (1, 1)


def test_mode_writes_are_the_accepted_mode_changes():
    writes = [(10, CTRL, OLD << 4 | nm.CTRL_ALL, 0xF)] + WRITES
    writes += [(3000, CTRL, NEW << 4, 0xF), (3100, CTRL, NEW << 4 | nm.CTRL_ALL, 0xF),
               (3200, CTRL, OLD << 4 | nm.CTRL_ALL, 0xF), (3300, CTRL, OLD << 4, 0x2),
               (3400, CTRL, NEW << 4, 0xF), (3500, CTRL, OLD << 4, 0xF), (3600, CTRL, nm.MODE_DANH << 4, 0xF)]
    assert nm.mode_writes(writes) == [10, WRITE, 3500, 3600]
    assert nm.mode_writes(writes, resets=[3150]) == [10, WRITE, 3200, 3600]


# -----------------------------------------------------------------------------
# After the sweep
# -----------------------------------------------------------------------------
def test_buffer_empty_and_queues_free_when_status_bit_0_rises():
    frames = [arrival(PORT_A, 10 + n, DISABLE - 400 + 40 * n, "f%d" % n, length=600) for n in range(5)]
    node, _ = change(ring=frames, departures={})
    assert node.read(REG["BUF_FREE"]) == nm.NodeModel().read(REG["BUF_FREE"]) == sm.NCELL << 16 | sm.NCELL
    assert node.book.entries and all(e.depart[1] <= DONE for e in node.book.entries)


def test_new_mode_traffic_unaffected_and_next_sweep_judges_only_its_own():
    frames = [arrival(PORT_A, 10, 0, "f0"), arrival(PORT_A, 11, 3000, "f1")]
    writes = WRITES + [(4000, CTRL, NEW << 4, 0xF), (4010, CTRL, OLD << 4, 0xF)]
    seen = {(PORT_B, PORT_A, "f0"): (40, 70), (PORT_B, PORT_A, "f1"): (3040, 3070),
            (PORT_IL, PORT_A, "f1"): (3045, 3075)}
    node, expected = change(ring=frames, departures=seen, writes=writes, inits=(DONE, 4500))
    assert idents(expected, PORT_B) == ["f0", "f1"] and idents(expected, PORT_IL) == ["f1"]
    assert drops(node, PORT_IL) == (1, 1)


def test_without_departures_a_copy_decided_before_the_write_leaves():
    frames = [arrival(PORT_A, 10, 0, "f0"), arrival(PORT_A, 11, DISABLE - 300, "long", length=1500)]
    node, expected = change(ring=frames)
    assert idents(expected, PORT_B) == ["f0", "long"] and idents(expected, PORT_IL) == ["f0", "long"]
    assert all(drops(node, e) == (0, 0) for e in range(4))


# -----------------------------------------------------------------------------
# A ring port disabled without a mode change
# -----------------------------------------------------------------------------
def test_disabled_ring_port_discards_its_queue():
    frames = [arrival(PORT_A, 10 + n, 100 * n, "f%d" % n) for n in range(3)]
    seen = {(PORT_IL, PORT_A, "f%d" % n): (140 + 100 * n, 170 + 100 * n) for n in range(3)}
    seen[(PORT_B, PORT_A, "f0")] = (150, 180)
    writes = [(300, CTRL, OLD << 4 | nm.CTRL_ALL & ~(1 << PORT_B), 0xF)]
    node, expected = change(ring=frames, departures=seen, writes=writes, inits=())
    assert idents(expected, PORT_B) == ["f0"] and drops(node, PORT_B) == (2, 2)
    assert idents(expected, PORT_IL) == ["f0", "f1", "f2"] and drops(node, PORT_IL) == (0, 0)
