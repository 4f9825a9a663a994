# =============================================================================
# test_charge_model.py : self-tests of the buffer charge and admission models
# =============================================================================
import struct

import pytest

import node_model as nm
import regs_model as rm
import switch_model as sm
from node_model import PORT_A, PORT_B, PORT_HOST, PORT_IL, REG, NodeModel, RingArrival

OWN = bytes.fromhex("02AA00000001")
PEER = bytes.fromhex("02BB00000002")
GROUP = bytes.fromhex("01005E000001")
MAX_LEN = 1528
QUEUES = [[(0, 2047)] * 7 + [(52, 2047)] for _ in range(4)]


def frame(length, lsdu=None, seq=1, path=0, vlan=None, src=PEER):
    """HSR frame of length bytes without FCS, with the LSDU size given or the true one."""
    head = GROUP + src + (struct.pack(">HH", nm.ETYPE_VLAN, vlan) if vlan is not None else b"")
    offset = len(head)
    true = max(length, 60) - (offset + 2)
    tag = struct.pack(">HHH", nm.ETYPE_HSR, (path << 12) | (true if lsdu is None else lsdu), seq)
    body = struct.pack(">H", 0x88B5) + bytes((7 * i) & 0xFF for i in range(length - offset - 8))
    data = head + tag + body
    assert len(data) == length
    return data + nm.fcs_bytes(data)


def arrival(port, wire, start, ident=None, bypass=None):
    cycles = (len(wire) + 8 + 3) // 4
    return RingArrival(port=port, data=wire, start=start, end=start + cycles, ident=ident, bypass=bypass)


def node():
    model = NodeModel()
    model.write(REG["CTRL"], nm.CTRL_ALL)
    model.set_own_mac(OWN)
    return model


def on(expected, egress):
    return [e for e in expected if e.egress == egress]


# -----------------------------------------------------------------------------
# Charge arithmetic
# -----------------------------------------------------------------------------
def test_cells_and_capacity_agree():
    for cells in range(1, 30):
        capacity = sm.cell_capacity(cells)
        assert sm.cells_of(capacity) == cells
        assert sm.cells_of(capacity + 1) == cells + 1
    assert sm.cells_of(44) == 1 and sm.cells_of(45) == 2 and sm.cells_of(60) == 2


def test_stated_length():
    assert sm.stated_length(46, False, MAX_LEN) == 60
    assert sm.stated_length(10, False, MAX_LEN) == 60
    assert sm.stated_length(1000, False, MAX_LEN) == 1014
    assert sm.stated_length(1000, True, MAX_LEN) == 1018
    assert sm.stated_length(1510, False, MAX_LEN) == 1524
    assert sm.stated_length(1511, False, MAX_LEN) is None
    assert sm.stated_length(1507, True, MAX_LEN) is None
    assert sm.stated_length(5, False, MAX_LEN) is None
    assert sm.stated_length(0, True, MAX_LEN) is None


def test_ring_charge():
    maximum = sm.cells_of(MAX_LEN - 4)
    assert maximum == 25
    for ended in (False, True):
        assert sm.ring_charge(1000, 1000 - 14, False, MAX_LEN, ended) == sm.cells_of(1000)
        assert sm.ring_charge(1000, 1400 - 14, False, MAX_LEN, ended) == sm.cells_of(1400)
        assert sm.ring_charge(1000, 1000 - 14 - 64, False, MAX_LEN, ended) == sm.cells_of(1000) - 1
    assert sm.ring_charge(1000, 0, False, MAX_LEN, ended=False) == maximum
    assert sm.ring_charge(1000, 3000, False, MAX_LEN, ended=False) == maximum
    assert sm.ring_charge(1000, 0, False, MAX_LEN, ended=True) == sm.cells_of(1000)
    assert sm.ring_charge(1000, 0, False, 200, ended=False) == sm.cells_of(196)


def test_length_error_and_cut():
    assert sm.length_error(1000, 1000 - 14 - 64, False, MAX_LEN)
    assert sm.length_error(1000, 1000 - 14 - 1, False, MAX_LEN)
    assert not sm.length_error(1000, 1000 - 14, False, MAX_LEN)
    assert not sm.length_error(1000, 0, False, MAX_LEN)
    assert not sm.length_error(1000, 4000, False, MAX_LEN)
    assert not sm.length_error(59, 10, False, MAX_LEN)
    short = sm.cells_of(1000) - 1
    assert sm.cut_length(1000, short) == sm.cell_capacity(short) < 1000
    assert sm.cut_length(1000, sm.cells_of(1000)) == 1000


# -----------------------------------------------------------------------------
# Stream admission
# -----------------------------------------------------------------------------
def empty():
    return [[0] * 8 for _ in range(4)]


def test_host_top_class_admitted_while_class_0_backed_up():
    occupancy = empty()
    occupancy[PORT_B][0] = 3 * 25
    free = 2048 - 208 - 75
    assert not sm.stream_admissible(PORT_HOST, 0, [PORT_B], occupancy, QUEUES, free, MAX_LEN)
    assert sm.stream_admissible(PORT_HOST, 7, [PORT_B], occupancy, QUEUES, free, MAX_LEN)
    assert not sm.stream_admissible(PORT_HOST, 3, [PORT_B], occupancy, QUEUES, free, MAX_LEN)
    assert sm.stream_admissible(PORT_HOST, 3, [PORT_B], occupancy, QUEUES, free, MAX_LEN, strict=(1, 5, 1, 1))
    assert not sm.stream_admissible(PORT_IL, 7, [PORT_A, PORT_B], occupancy, QUEUES, free, MAX_LEN)
    assert sm.stream_admissible(PORT_IL, 0, [PORT_A], occupancy, QUEUES, free, MAX_LEN)


def test_served_with():
    assert sm.served_with(7, 1) == [7]
    assert sm.served_with(0, 1) == [7, 0, 1, 2, 3, 4, 5, 6]
    assert sm.served_with(5, 4) == [5, 6, 7]
    assert sm.served_with(2, 4) == [4, 5, 6, 7, 0, 1, 2, 3]
    assert sm.served_with(3, 0) == list(range(8))
    assert sm.served_with(0, 8) == list(range(8))


def test_stream_admission_from_pool_only():
    occupancy = empty()
    queues = [list(row) for row in QUEUES]
    queues[PORT_A][2] = (0, 30)
    assert sm.stream_admissible(PORT_HOST, 2, [PORT_A], occupancy, queues, 2048, MAX_LEN)
    occupancy[PORT_A][2] = 6
    assert not sm.stream_admissible(PORT_HOST, 2, [PORT_A], occupancy, queues, 2048, MAX_LEN)
    assert sm.stream_admissible(PORT_HOST, 2, [PORT_B], occupancy, queues, 2048, MAX_LEN)
    # the pool alone must hold the frame, whatever the reservation of class 7
    assert not sm.stream_admissible(PORT_HOST, 7, [PORT_A], empty(), queues, 24, MAX_LEN)
    assert sm.stream_admissible(PORT_HOST, 7, [PORT_A], empty(), queues, 25, MAX_LEN)
    occupancy = empty()
    occupancy[PORT_A][7] = 2 * 25 + 1
    assert not sm.stream_admissible(PORT_HOST, 7, [PORT_A], occupancy, queues, 2048, MAX_LEN)


def test_small_limit_queue_left_out():
    queues = [list(row) for row in QUEUES]
    queues[PORT_B][0] = (0, 4)
    occupancy = empty()
    occupancy[PORT_B][0] = 10
    assert sm.stream_admissible(PORT_HOST, 0, [PORT_B], occupancy, queues, 2048, MAX_LEN)
    assert sm.stream_admissible(PORT_IL, 0, [PORT_A, PORT_B], occupancy, queues, 2048, MAX_LEN)


# -----------------------------------------------------------------------------
# Queue book
# -----------------------------------------------------------------------------
def test_book_decides_only_when_timing_agrees():
    queues = [list(row) for row in QUEUES]
    queues[PORT_B][0] = (0, 4)
    book = sm.QueueBook()
    book.add(PORT_B, 0, (2, 2), (100, 110), (500, 520), PORT_A)
    assert book.decide(PORT_B, 0, (2, 2), (120, 130), PORT_A, queues) == "admit"
    book.add(PORT_B, 0, (2, 2), (120, 130), (600, 620), PORT_A)
    assert book.decide(PORT_B, 0, (2, 2), (140, 150), PORT_A, queues) == "drop"
    assert book.decide(PORT_B, 0, (2, 2), (700, 720), PORT_A, queues) == "admit"
    assert book.decide(PORT_B, 0, (3, 3), (590, 610), PORT_A, queues) == "either"
    assert book.decide(PORT_B, 0, (2, 2), (590, 610), PORT_A, queues) == "admit"
    assert book.decide(PORT_B, 0, (2, 2), (140, 150), PORT_IL, queues) == "drop"
    assert book.decide(PORT_B, 1, (2, 2), (140, 150), PORT_A, queues) == "admit"


def test_book_reservation_and_shared_pool():
    queues = [[(0, 2047)] * 8 for _ in range(4)]
    queues[PORT_A][1] = (sm.POOL_CELLS - 48, 2047)
    book = sm.QueueBook()
    book.add(PORT_B, 0, (40, 40), (0, 10), (1000, 1000), PORT_A)
    assert book.decide(PORT_B, 0, (9, 9), (20, 30), PORT_A, queues) == "drop"
    assert book.decide(PORT_B, 0, (8, 8), (20, 30), PORT_A, queues) == "admit"
    assert book.decide(PORT_A, 1, (25, 25), (20, 30), PORT_B, queues) == "admit"


# -----------------------------------------------------------------------------
# BUF_FREE
# -----------------------------------------------------------------------------
def test_buf_free_low_water_restarts_on_read():
    regs = rm.RegsModel()
    assert regs.read(rm.BUF_FREE) == 0
    regs.set_init_done(1)
    assert regs.read(rm.BUF_FREE) == 2048 << 16 | 2048
    regs.take_cells(30)
    regs.take_cells(5)
    regs.return_cells(30)
    assert regs.read(rm.BUF_FREE) == (2048 - 35) << 16 | (2048 - 5)
    assert regs.read(rm.BUF_FREE) == (2048 - 5) << 16 | (2048 - 5)
    regs.return_cells(5)
    assert regs.read(rm.BUF_FREE) == (2048 - 5) << 16 | 2048
    assert rm.BUF_FREE in regs.defined_offsets()
    assert rm.port_counter_offset(3, 13) == 0x1000 + 0x180 + 0x68


def test_node_registers_for_charge():
    model = NodeModel()
    assert model.read(REG["BUF_FREE"]) == 2048 << 16 | 2048
    model.reset()
    assert model.read(REG["BUF_FREE"]) == 0
    assert nm.COUNTER_NAMES[nm.CNT_LENGTH_ERROR] == "LENGTH_ERROR" and nm.NCOUNT == 16


# -----------------------------------------------------------------------------
# LSDU size at the node
# -----------------------------------------------------------------------------
def test_lsdu_one_cell_short_fails_and_is_never_sent_good():
    model = node()
    length = 1000
    short = frame(length, lsdu=length - 14 - 64)
    copy = frame(length, path=1)
    expected = model.run(ring=[arrival(PORT_A, short, 0, "short", bypass=False),
                               arrival(PORT_B, copy, 600, "copy")])
    capacity = sm.cell_capacity(sm.cells_of(length) - 1)
    forward = on(expected, PORT_B)
    assert [(e.bad, e.required, e.data, e.alternatives) for e in forward] == [(True, False, short[:capacity], [])]
    delivered = on(expected, PORT_IL)
    assert [(e.ident, e.bad, e.required) for e in delivered] == [("short", True, False), ("copy", False, True)]
    assert delivered[0].data == nm.strip_hsr(short[:capacity])
    assert model.counters[PORT_A][nm.CNT_LENGTH_ERROR].low == 1
    assert model.counters[PORT_B][nm.CNT_LENGTH_ERROR].high == 0
    # the later copy is forwarded, because the cut one was not recorded as received intact
    assert [e.ident for e in on(expected, PORT_A)] == ["copy"]


def test_lsdu_short_forward_may_take_bypass():
    model = node()
    length = 800
    short = frame(length, lsdu=length - 14 - 64)
    expected = model.run(ring=[arrival(PORT_A, short, 0, "short")])
    forward = on(expected, PORT_B)
    capacity = sm.cell_capacity(sm.cells_of(length) - 1)
    assert len(forward) == 1 and forward[0].bad and forward[0].data == short[:capacity]
    assert forward[0].alternatives == [(short[:-4], False)]


@pytest.mark.parametrize("length", [120, 700])
def test_lsdu_short_within_its_cells_cut_at_the_end(length):
    model = node()
    short = frame(length, lsdu=length - 14 - 3)
    expected = model.run(ring=[arrival(PORT_A, short, 0, "short", bypass=False)])
    assert [(e.egress, e.bad, e.data) for e in expected] == [(PORT_B, True, short[:-4]),
                                                            (PORT_IL, True, nm.strip_hsr(short[:-4]))]
    assert model.counters[PORT_A][nm.CNT_LENGTH_ERROR].low == 1


def test_lsdu_short_unicast_counted_once():
    model = node()
    unicast = bytearray(frame(900, lsdu=900 - 14 - 64))
    unicast[0] = 0x02
    unicast = bytes(unicast[:-4]) + nm.fcs_bytes(bytes(unicast[:-4]))
    expected = model.run(ring=[arrival(PORT_A, unicast, 0, "unicast")])
    assert [e.required for e in expected] == [False]
    assert model.counters[PORT_A][nm.CNT_LENGTH_ERROR].low == 1


@pytest.mark.parametrize("lsdu", [0, 5, 1400, 4000])
def test_lsdu_large_or_zero_sent_whole(lsdu):
    model = node()
    wire = frame(700, lsdu=lsdu)
    expected = model.run(ring=[arrival(PORT_A, wire, 0, "big")])
    assert [(e.egress, e.bad, e.data, e.required) for e in expected] == [
        (PORT_B, False, wire[:-4], True), (PORT_IL, False, nm.strip_hsr(wire[:-4]), True)]
    assert model.counters[PORT_A][nm.CNT_LENGTH_ERROR].high == 0


def test_zero_lsdu_charged_as_maximum_frame():
    """A queue of 24 cells takes the true frame but not the one charged 25 cells."""
    model = node()
    model.write(0x100 + 0x20 * PORT_IL, 24 << 16)
    model.write(0x100 + 0x20 * PORT_B, 24 << 16)
    true = frame(700, seq=1)
    zero = frame(700, lsdu=0, seq=2)
    arrivals = [arrival(PORT_A, true, 0, "true", bypass=False), arrival(PORT_A, zero, 2000, "zero", bypass=False)]
    departures = {(PORT_B, PORT_A, "true"): (100, 300), (PORT_IL, PORT_A, "true"): (100, 300)}
    expected = model.run(ring=arrivals, departures=departures)
    assert [(e.egress, e.ident) for e in expected] == [(PORT_B, "true"), (PORT_IL, "true")]
    assert model.drops[PORT_B][0].low == 1 and model.drops[PORT_IL][0].low == 1


def test_zero_lsdu_on_a_short_frame_may_be_charged_its_own_cells():
    model = node()
    model.write(0x100 + 0x20 * PORT_IL, 24 << 16)
    zero = frame(100, lsdu=0)
    with pytest.raises(nm.AdmissionMargin):
        model.run(ring=[arrival(PORT_A, zero, 0, "zero")], departures={})


def test_dropped_interlink_copy_fails_the_frame():
    model = node()
    model.write(0x100 + 0x20 * PORT_IL, 24 << 16)
    zero = frame(700, lsdu=0, seq=2)
    again = frame(700, lsdu=0, seq=2, path=1)
    expected = model.run(ring=[arrival(PORT_A, zero, 0, "zero"), arrival(PORT_B, again, 1000, "again")],
                         departures={})
    assert ("again" in [e.ident for e in expected if e.egress == PORT_A])
    assert model.counters[PORT_B][nm.CNT_DUPLICATE].high == 0


def test_tail_drop_small_limit_fit():
    """Back-to-back minimum frames into a class queue of 4 cells that is not served meanwhile."""
    model = node()
    model.write(0x100 + 0x20 * PORT_B, 4 << 16)
    arrivals = [arrival(PORT_A, frame(60, seq=n), 21 * n, ("burst", n)) for n in range(30)]
    departures = {(PORT_B, PORT_A, ("burst", n)): (5000 + 30 * n, 5020 + 30 * n) for n in range(2)}
    departures.update({(PORT_IL, PORT_A, ("burst", n)): (30 + 21 * n, 50 + 21 * n) for n in range(30)})
    expected = model.run(ring=arrivals, departures=departures)
    assert [e.ident for e in on(expected, PORT_B)] == [("burst", 0), ("burst", 1)]
    assert model.drops[PORT_B][0].low == model.drops[PORT_B][0].high == 28
    assert len(on(expected, PORT_IL)) == 30


# -----------------------------------------------------------------------------
# Peer-delay host copies
# -----------------------------------------------------------------------------
SHARED_CELLS = sm.POOL_CELLS - 4 * 52


def pdelay(length, pcp=2, fill=0):
    """Untagged VLAN frame of length bytes without FCS to the peer-delay address."""
    head = nm.MAC_PDELAY + PEER + struct.pack(">HH", nm.ETYPE_VLAN, pcp << 13 | 7)
    body = struct.pack(">H", 0x88B5) + bytes((fill + 3 * i) & 0xFF for i in range(length - len(head) - 2))
    data = head + body
    return data + nm.fcs_bytes(data)


def host_limit(model, klass, cells):
    model.write(0x100 + 0x20 * PORT_HOST + 4 * klass, cells << 16)


def test_pdelay_copy_decided_before_its_end_charged_a_maximum_frame():
    model = node()
    host_limit(model, 2, 24)
    wire = pdelay(500)
    expected = model.run(ring=[arrival(PORT_A, wire, 0, "long")], departures={})
    assert on(expected, PORT_HOST) == []
    assert (model.drops[PORT_HOST][2].low, model.drops[PORT_HOST][2].high) == (1, 1)
    assert model.read(REG["IRQ_STATUS"]) >> nm.IRQ_TAIL_DROP & 1

    model = node()
    host_limit(model, 2, 25)
    expected = model.run(ring=[arrival(PORT_A, wire, 0, "long")], departures={})
    assert [(e.ident, e.kind, e.required, e.data) for e in on(expected, PORT_HOST)] == [
        ("long", nm.KIND_PDELAY, True, wire[:-4])]
    assert model.drops[PORT_HOST][2].high == 0


def test_pdelay_copy_that_may_have_ended_is_optional():
    model = node()
    host_limit(model, 5, 24)
    wire = pdelay(64, pcp=5)
    expected = model.run(ring=[arrival(PORT_B, wire, 0, "short")], departures={})
    assert [(e.ident, e.required) for e in on(expected, PORT_HOST)] == [("short", False)]
    assert (model.drops[PORT_HOST][5].low, model.drops[PORT_HOST][5].high) == (0, 1)


def test_pdelay_copies_fill_the_shared_pool():
    """Host copies that never leave take 25 cells each until the shared pool is out."""
    model = node()
    count = SHARED_CELLS // 25 + 6
    arrivals = [arrival(PORT_A, pdelay(500, pcp=n % 7, fill=n), 200 * n, ("pd", n)) for n in range(count)]
    departures = {(PORT_HOST, PORT_A, ("pd", n)): (10 ** 6, 10 ** 6 + 200) for n in range(count)}
    expected = model.run(ring=arrivals, departures=departures)
    kept = [e.ident for e in on(expected, PORT_HOST)]
    assert kept == [("pd", n) for n in range(SHARED_CELLS // 25)]
    assert sum(model.drops[PORT_HOST][k].low for k in range(8)) == 6
    assert sum(model.drops[PORT_HOST][k].high for k in range(8)) == 6
    # the class 7 copies have their own reservation of 52 cells
    model = node()
    departures = {(PORT_HOST, PORT_A, ("pd", n)): (10 ** 6, 10 ** 6 + 200) for n in range(count)}
    arrivals = [arrival(PORT_A, pdelay(500, pcp=7, fill=n), 200 * n, ("pd", n)) for n in range(count)]
    expected = model.run(ring=arrivals, departures=departures)
    assert len(on(expected, PORT_HOST)) == (SHARED_CELLS + 52) // 25


def test_pdelay_backlog_tail_drops_ring_copies():
    """A host backlog of peer-delay copies leaves 19 shared cells, too few for a later HSR frame's
    copies of 23 cells."""
    model = node()
    count = SHARED_CELLS // 25
    arrivals = [arrival(PORT_A, pdelay(500, pcp=3, fill=n), 200 * n, ("pd", n)) for n in range(count)]
    departures = {(PORT_HOST, PORT_A, ("pd", n)): (10 ** 6, 10 ** 6 + 200) for n in range(count)}
    arrivals.append(arrival(PORT_A, frame(1400, seq=9), 200 * count, "late", bypass=False))
    expected = model.run(ring=arrivals, departures=departures)
    assert len(on(expected, PORT_HOST)) == count
    assert on(expected, PORT_B) == [] and on(expected, PORT_IL) == []
    assert model.drops[PORT_B][0].low == 1 and model.drops[PORT_IL][0].low == 1

    # the same frame once the copies have left is admitted
    model = node()
    departures = {(PORT_HOST, PORT_A, ("pd", n)): (300 * n, 300 * n + 130) for n in range(count)}
    arrivals[-1] = arrival(PORT_A, frame(1400, seq=9), 300 * count, "late", bypass=False)
    expected = model.run(ring=arrivals, departures=departures)
    assert [e.ident for e in expected if e.egress in (PORT_B, PORT_IL)] == ["late", "late"]


def test_failed_pdelay_copy_held_until_discarded():
    bad = bytearray(pdelay(500))
    bad[100] ^= 0xFF
    first = arrival(PORT_A, bytes(bad), 0, "bad")
    soon = arrival(PORT_A, pdelay(500, fill=1), first.end + 20, "next")
    late = arrival(PORT_A, pdelay(500, fill=1), first.end + nm.DISCARD_CYCLES + 20, "next")
    held = {(PORT_HOST, PORT_A, "next"): (10 ** 6, 10 ** 6 + 200)}
    outcomes = []
    for second in (soon, late):
        model = node()
        host_limit(model, 2, 49)
        expected = model.run(ring=[first, second], departures=held)
        drops = model.drops[PORT_HOST][2]
        outcomes.append(([(e.ident, e.required) for e in on(expected, PORT_HOST)], (drops.low, drops.high)))
        assert model.counters[PORT_A][nm.CNT_FCS_ERROR].low == 1
    # the failed copy is discarded at some time up to its margin, so a copy right behind it may or may
    # not fit, and one after the margin surely does
    assert outcomes == [([("next", False)], (0, 1)), ([("next", True)], (0, 0))]


def test_pdelay_copies_without_ident_booked_apart():
    model = node()
    host_limit(model, 2, 50)
    arrivals = [arrival(PORT_A, pdelay(500, fill=n), 200 * n) for n in range(3)]
    departures = {(PORT_HOST, PORT_A, ("pdelay", PORT_A, 0)): (150, 280)}
    expected = model.run(ring=arrivals, departures=departures)
    host = on(expected, PORT_HOST)
    assert [e.book for e in host] == [(PORT_HOST, PORT_A, ("pdelay", PORT_A, 0)),
                                      (PORT_HOST, PORT_A, ("pdelay", PORT_A, 200)),
                                      (PORT_HOST, PORT_A, ("pdelay", PORT_A, 400))]
    assert [e.required for e in host] == [True, True, True]


def test_pdelay_copies_all_admitted_without_departures():
    model = node()
    host_limit(model, 2, 24)
    expected = model.run(ring=[arrival(PORT_A, pdelay(500, fill=n), 200 * n, n) for n in range(4)])
    assert [e.ident for e in on(expected, PORT_HOST)] == [0, 1, 2, 3]
    assert model.drops[PORT_HOST][2].high == 0


def test_pdelay_copy_discarded_at_a_mode_write():
    model = node()
    wire = pdelay(500)
    departures = {(PORT_HOST, PORT_A, "queued"): (5000, 5130)}
    writes = [(1000, REG["CTRL"], 0, 0xF), (1010, REG["CTRL"], nm.MODE_QUADBOX << 4, 0xF)]
    expected = model.run(ring=[arrival(PORT_A, wire, 0, "queued")], writes=writes, inits=[2000],
                         departures=departures)
    assert on(expected, PORT_HOST) == []
    assert (model.drops[PORT_HOST][2].low, model.drops[PORT_HOST][2].high) == (1, 1)
