# =============================================================================
# test_switch_tc.py : residence tables and egress commit rules
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

import switch_model as sm
from switch_tb import Harness, make_frame, val

TC_NONE, TC_SYNC1, TC_SYNC2, TC_FOLLOW, TC_LOCAL = 0, 1, 2, 3, 4
SYNC, FOLLOW_UP = 0x0, 0x8
ENTRIES = 8
AGE_UNIT = 1 << 16


# -----------------------------------------------------------------------------
# Model of one egress table
# -----------------------------------------------------------------------------
class TcModel:
    """Residence table of one ring egress and the commit rules, from the
    interface specification, section 3.9. Frames are taken in the order the
    egress commits to them. The bench's table gives a new entry the lowest
    free index, which the RTL also does, so indices can be compared."""

    def __init__(self, age=0):
        self.age = age
        self.entries = {}
        self.order = 0
        self.orphans = 0
        self.replaces = 0

    @staticmethod
    def key(f):
        return (f["PTP_DOMAIN"], f["PTP_SEQ"], f["PTP_SRC"])

    @staticmethod
    def looked_at(frame):
        f = frame.fields
        return frame.ingress < 2 and f["PTP"] and f["HSR_IN"]

    def expire(self, now):
        for idx, entry in list(self.entries.items()):
            if not self.age or entry["state"] == "taken":
                continue
            lived = now - entry["made"]
            if lived > (self.age + 1) * AGE_UNIT:
                del self.entries[idx]
            elif lived > self.age * AGE_UNIT:
                raise AssertionError("stimulus: entry %d looked up inside its aging unit" % idx)

    def allocate(self, key):
        for idx, entry in self.entries.items():
            if entry["key"] == key and entry["state"] != "taken":
                return idx, False
        free = [i for i in range(ENTRIES) if i not in self.entries]
        if free:
            return free[0], False
        live = [i for i, e in self.entries.items() if e["state"] != "taken"] or list(self.entries)
        return min(live, key=lambda i: self.entries[i]["order"]), True

    def commit(self, frame, enabled, now=0, ends_bad=False):
        """(TC_OP, TC_IDX or None, orphan) of a frame the egress commits to."""
        self.expire(now)
        f = frame.fields
        if not enabled or not self.looked_at(frame):
            return TC_NONE, None, False
        if f["PTP_TYPE"] == SYNC and not f["TWO_STEP"]:
            return TC_SYNC1, None, False
        if f["PTP_TYPE"] == SYNC:
            idx, replaced = self.allocate(self.key(f))
            self.replaces += int(replaced)
            self.order += 1
            self.entries[idx] = {"key": self.key(f), "state": "bad" if ends_bad else "good",
                                 "order": self.order, "made": now}
            return TC_SYNC2, idx, False
        if f["PTP_TYPE"] == FOLLOW_UP:
            for idx, entry in self.entries.items():
                if entry["key"] == self.key(f) and entry["state"] == "good":
                    entry["state"] = "taken"
                    return TC_FOLLOW, idx, False
            self.orphans += 1
            return TC_NONE, None, True
        return TC_NONE, None, False

    def read(self, idx):
        if self.entries.get(idx, {}).get("state") == "taken":
            del self.entries[idx]


# -----------------------------------------------------------------------------
# Stimulus
# -----------------------------------------------------------------------------
def ptp(ptp_type, seq, two_step=0, domain=0, src=0x1D0F):
    return {"PTP_TYPE": ptp_type, "PTP_SEQ": seq, "TWO_STEP": two_step, "PTP_DOMAIN": domain, "PTP_SRC": src}


def ring_ptp(h, fields, length=90, ingress=sm.PORT_A, **kw):
    dest = 0b0010 if ingress == sm.PORT_A else 0b0001
    return h.queue(ingress, make_frame(h.rng, length), dest=dest, ptp=1, extra=fields, **kw)


async def start(dut, seed, age=0):
    h = Harness(dut, seed=seed)
    h.stream_valid_prob = [1.0, 1.0, 1.0, 1.0]
    h.ready_prob = [1.0, 1.0, 1.0, 1.0]
    h.tc_enable = 1
    h.tc_age = age
    await h.start()
    return h


def check_against_model(h, egress, model, plan, label, reads=None):
    """plan: (frame, enabled, commit time or None, ends bad) in commit order,
    a frame of None standing for the enable falling, which frees every entry.
    A Follow_Up's entry is read at once, or where the plan holds ("read",
    entry, None, None) when reads is "planned". Marks orphans in the frame
    model, then checks TC fields, events, reads and the rest through the
    harness."""
    want = {}
    for frame, enabled, now, bad in plan:
        if frame is None:
            model.entries.clear()
            continue
        if frame == "read":
            model.read(enabled)
            continue
        op, idx, orphan = model.commit(frame, enabled, now or 0, bad)
        want[frame.index] = (op, idx)
        if orphan:
            frame.orphaned = getattr(frame, "orphaned", 0) | 1 << egress
        if op == TC_FOLLOW and reads != "planned":
            model.read(idx)
    h.check(label)
    for rx in h.rx[egress]:
        frame = rx["frame"]
        if frame.index not in want:
            continue
        f = sm.unpack_desc(rx["desc"])
        op, idx = want[frame.index]
        assert f["TC_OP"] == op, "%s: frame %d TC_OP %d, model %d" % (label, frame.index, f["TC_OP"], op)
        if idx is not None:
            assert f["TC_IDX"] == idx, "%s: frame %d TC_IDX %d, model %d" % (label, frame.index, f["TC_IDX"],
                                                                            idx)
        assert f["LOCAL"] == 0, "%s: frame %d marked local" % (label, frame.index)
    assert h.orphans[egress] == model.orphans, "%s: %d orphans counted, model %d" % (
        label, h.orphans[egress], model.orphans)
    assert h.replaces[egress] == model.replaces, "%s: %d replacements counted, model %d" % (
        label, h.replaces[egress], model.replaces)
    assert h.orphans[1 - egress] == 0 and h.replaces[1 - egress] == 0, "%s: events on the other egress" % label


def start_of(h, egress, frame):
    for rx in h.rx[egress]:
        if rx["data"] == frame.data:
            return rx["start"]
    raise AssertionError("frame %d never left egress %d" % (frame.index, egress))


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_tc_sync_then_follow_at_minimum_gap(dut):
    """Two-step Syncs queued at egress B behind two long interlink frames,
    each with its Follow_Up right behind, and a one-step Sync. Each Follow_Up
    is committed at its Sync's last beat, so the mark and the lookup fall in
    one cycle, and it leaves at the minimum gap behind its Sync."""
    h = await start(dut, seed=71)
    frames = [h.queue(sm.PORT_IL, make_frame(h.rng, 1514), dest=0b0010, seq_new=False) for _ in range(2)]
    for n in range(3):
        frames.append(ring_ptp(h, ptp(SYNC, 100 + n, two_step=1), idle_before=500 if n == 0 else 0))
        frames.append(ring_ptp(h, ptp(FOLLOW_UP, 100 + n), length=76))
    frames.append(ring_ptp(h, ptp(SYNC, 200)))

    await h.run(20000)
    ring = [f for f in frames if f.ingress == sm.PORT_A]
    check_against_model(h, 1, TcModel(), [(f, True, None, False) for f in ring], "minimum gap")
    gaps = [start_of(h, 1, ring[2 * n + 1]) - next(rx["end"] for rx in h.rx[1] if rx["data"] == ring[2 * n].data)
            for n in range(3)]
    dut._log.info("minimum gap: Follow_Up first beats %s cycles after their Sync's last", gaps)
    assert all(gap == h.ring_gap[1] + 1 for gap in gaps), "Follow_Ups not at the minimum gap: %s" % gaps
    same_cycle = val(dut.g_eg[1].u_egress.u_tc.g_table.u_tc_table.u_chk.marked_takes)
    dut._log.info("minimum gap: %d Follow_Ups took an entry marked in the same cycle, %d reads", same_cycle,
                  h.tc_reads)
    assert same_cycle == 3, "Follow_Ups not looked up at their Sync's last beat"
    assert h.tc_reads == 3


@cocotb.test()
async def test_tc_follow_without_sync(dut):
    """A Follow_Up with no Sync, which takes the bypass, is dropped before
    its Start, counted once, and its cells return to the free list."""
    h = await start(dut, seed=72)
    frames = [ring_ptp(h, ptp(FOLLOW_UP, 7), length=76), h.queue(sm.PORT_A, make_frame(h.rng, 200), dest=0b0010)]
    await h.run(20000)
    check_against_model(h, 1, TcModel(), [(f, True, None, False) for f in frames], "orphan")
    assert val(dut.free_cells) == sm.NCELL


@cocotb.test()
async def test_tc_bad_sync_then_follow(dut):
    """A two-step Sync that ends bad marks its entry bad, and its Follow_Up
    is an orphan."""
    h = await start(dut, seed=73)
    sync = ring_ptp(h, ptp(SYNC, 9, two_step=1), status=1)
    follow = ring_ptp(h, ptp(FOLLOW_UP, 9), length=76)
    await h.run(20000)
    sent = any(rx["data"] == sync.data for rx in h.rx[1])
    plan = ([(sync, True, None, True)] if sent else []) + [(follow, True, None, False)]
    check_against_model(h, 1, TcModel(), plan, "bad sync")
    dut._log.info("bad sync: the Sync %s", "left stomped" if sent else "was discarded")


@cocotb.test()
async def test_tc_full_table_replacement(dut):
    """Nine two-step Syncs with no Follow_Up fill the eight entries and
    replace the oldest once. The first Sync's Follow_Up is then an orphan."""
    h = await start(dut, seed=74)
    frames = [ring_ptp(h, ptp(SYNC, 300 + n, two_step=1, src=0x1000 + n)) for n in range(9)]
    frames.append(ring_ptp(h, ptp(FOLLOW_UP, 300, src=0x1000), length=76))
    frames.append(ring_ptp(h, ptp(FOLLOW_UP, 308, src=0x1008), length=76))
    frames.append(ring_ptp(h, ptp(FOLLOW_UP, 301, src=0x1001), length=76))
    frames.append(ring_ptp(h, ptp(SYNC, 302, two_step=1, src=0x1002)))
    frames.append(ring_ptp(h, ptp(FOLLOW_UP, 302, src=0x1002), length=76))
    await h.run(30000)
    check_against_model(h, 1, TcModel(), [(f, True, None, False) for f in frames], "replacement")


@cocotb.test()
async def test_tc_aging(dut):
    """With an age of 1 unit (2^16 cycles), a Follow_Up 65,000 cycles behind
    its Sync finds its entry and one 131,500 cycles behind is an orphan."""
    h = await start(dut, seed=75, age=1)
    sync_a = ring_ptp(h, ptp(SYNC, 40, two_step=1))
    follow_a = ring_ptp(h, ptp(FOLLOW_UP, 40), length=76, idle_before=65000)
    sync_b = ring_ptp(h, ptp(SYNC, 41, two_step=1), idle_before=200)
    follow_b = ring_ptp(h, ptp(FOLLOW_UP, 41), length=76, idle_before=131500)
    await h.run(200000)
    model = TcModel(age=1)
    plan = []
    for frame in (sync_a, follow_a, sync_b):
        plan.append((frame, True, start_of(h, 1, frame), False))
    # the orphan never leaves: it is committed from the bypass within a few cycles of its Start
    plan.append((follow_b, True, follow_b.sof_cycle, False))
    check_against_model(h, 1, model, plan, "aging")


@cocotb.test()
async def test_tc_taken_entry_kept_until_read(dut):
    """A taken entry stays in use until the editor reads it, however long
    that takes. With an age of 1 unit and the read of the first Follow_Up
    held back for 140,000 cycles, a Sync 135,000 cycles later must take the
    next entry, not the one the first Follow_Up holds."""
    h = await start(dut, seed=80, age=1)
    h.tc_read_delay = 140000
    sync_a = ring_ptp(h, ptp(SYNC, 80, two_step=1))
    follow_a = ring_ptp(h, ptp(FOLLOW_UP, 80), length=76, idle_before=500)
    await h.run(3000)
    h.tc_read_delay = 8
    sync_b = ring_ptp(h, ptp(SYNC, 81, two_step=1), idle_before=135000)
    follow_b = ring_ptp(h, ptp(FOLLOW_UP, 81), length=76, idle_before=500)
    await h.run(142000)
    # the run ends once traffic drains, so wait out the held read
    for _ in range(10000):
        if not h.tc_due and not getattr(h, "tc_check", []):
            break
        await h.step()
    assert start_of(h, 1, sync_b) < follow_a.sof_cycle + 140000, "the held read came before the second Sync"
    plan = [(sync_a, True, start_of(h, 1, sync_a), False), (follow_a, True, start_of(h, 1, follow_a), False),
            (sync_b, True, start_of(h, 1, sync_b), False), (follow_b, True, start_of(h, 1, follow_b), False),
            ("read", 1, None, None), ("read", 0, None, None)]
    check_against_model(h, 1, TcModel(age=1), plan, "taken kept", reads="planned")
    assert h.tc_reads == 2


@cocotb.test()
async def test_tc_enable_cleared_between(dut):
    """Clearing the enable between a Sync and its Follow_Up frees the entry,
    so the Follow_Up is an orphan. A Sync committed with the enable low is
    not edited and takes no entry."""
    h = await start(dut, seed=76)
    sync = ring_ptp(h, ptp(SYNC, 50, two_step=1))
    await h.run(3000)
    h.tc_enable = 0
    dut.cfg_tc_enable.value = 0
    off_sync = ring_ptp(h, ptp(SYNC, 51, two_step=1))
    off_follow = ring_ptp(h, ptp(FOLLOW_UP, 51), length=76)
    await h.run(3000)
    h.tc_enable = 1
    dut.cfg_tc_enable.value = 1
    follow = ring_ptp(h, ptp(FOLLOW_UP, 50), length=76)
    await h.run(3000)
    plan = [(sync, True, None, False), (None, False, None, False), (off_sync, False, None, False),
            (off_follow, False, None, False), (follow, True, None, False)]
    check_against_model(h, 1, TcModel(), plan, "enable cleared")


@cocotb.test()
async def test_tc_stream_follow_ups_not_looked_up(dut):
    """Follow_Ups and two-step Syncs from the interlink and the host are sent
    unchanged and never looked up or dropped."""
    h = await start(dut, seed=77)
    frames = []
    for ingress in (sm.PORT_IL, sm.PORT_HOST):
        for n in range(2):
            frames.append(h.queue(ingress, make_frame(h.rng, 90), dest=0b0011, ptp=1,
                                  extra=ptp(SYNC, 60 + n, two_step=1)))
            frames.append(h.queue(ingress, make_frame(h.rng, 76), dest=0b0011, ptp=1, extra=ptp(FOLLOW_UP, 70 + n)))
    await h.run(20000)
    for egress in (0, 1):
        check_against_model(h, egress, TcModel(), [(f, True, None, False) for f in frames],
                            "stream egress %d" % egress)
    assert h.tc_reads == 0


@cocotb.test()
async def test_tc_local_sideband(dut):
    """Local frames carry LOCAL, their tag, timestamp request and edit on the
    egress descriptor."""
    h = await start(dut, seed=78)
    sent = []
    for ring in (0, 1):
        for n, (req, edit) in enumerate(((1, 1), (1, 0), (0, 0))):
            data = bytes.fromhex("0180c200000e") + bytes([ring, n]) + make_frame(h.rng, 60)[8:]
            tag = 0x40 + 8 * ring + n
            h.queue_local_side(ring, data, tag=tag, ts_req=req, edit=edit)
            sent.append((ring, data, tag, req, edit))
    await h.run(5000)
    for ring, data, tag, req, edit in sent:
        got = [rx for rx in h.local_rx[ring] if rx["data"] == data]
        assert len(got) == 1, "local frame on ring %d left %d times" % (ring, len(got))
        f = sm.unpack_desc(got[0]["desc"])
        assert (f["LOCAL"], f["HOST_TAG"], f["TS_REQ"], f["TC_OP"], f["PATH"]) == \
            (1, tag, req, TC_LOCAL if edit else TC_NONE, ring), "local frame fields %s" % f
    await RisingEdge(dut.clk)


async def count_drop_cycles(dut, counts):
    """Cycles egress B spends dropping an orphan: [from the buffer, from the bypass]."""
    egress = dut.g_eg[1].u_egress
    while True:
        await RisingEdge(dut.clk)
        src = val(egress.src_reg)
        if src == 4:
            counts[0] += 1
        elif src == 5:
            counts[1] += 1


@cocotb.test()
async def test_tc_ptp_frames_not_delayed(dut):
    """Syncs and Follow_Ups take the path and latency of any other ring frame.
    With egress B idle, a plain frame, two-step and one-step Syncs, a
    Follow_Up that hits and an orphan all take the bypass, at each of eight
    start phases. With egress B busy with an interlink frame, 600-byte
    frames of each kind start cut-through at the minimum gap behind it while
    still arriving, and the orphan among them is dropped from the buffer."""
    h = await start(dut, seed=79)
    drops = [0, 0]
    cocotb.start_soon(count_drop_cycles(dut, drops))
    idle = []
    for phase in range(8):
        seq = 500 + phase
        kinds = [("plain", h.queue(sm.PORT_A, make_frame(h.rng, 90), dest=0b0010, idle_before=150 + phase)),
                 ("sync2", ring_ptp(h, ptp(SYNC, seq, two_step=1), idle_before=150)),
                 ("follow", ring_ptp(h, ptp(FOLLOW_UP, seq), length=76, idle_before=150)),
                 ("sync1", ring_ptp(h, ptp(SYNC, seq), idle_before=150)),
                 ("orphan", ring_ptp(h, ptp(FOLLOW_UP, seq + 100), length=76, idle_before=150))]
        idle.extend(kinds)
    await h.run(12000)

    busy = []
    for kind, fields in (("plain", None), ("sync2", ptp(SYNC, 600, two_step=1)), ("follow", ptp(FOLLOW_UP, 600)),
                         ("orphan", ptp(FOLLOW_UP, 700))):
        h.queue(sm.PORT_IL, make_frame(h.rng, 200), dest=0b0010, seq_new=False)
        if fields is None:
            frame = h.queue(sm.PORT_A, make_frame(h.rng, 600), dest=0b0010, idle_before=50)
        else:
            frame = ring_ptp(h, fields, length=600, idle_before=50)
        busy.append((kind, frame))
        await h.run(1500)

    frames = [f for _, f in idle] + [f for _, f in busy]
    check_against_model(h, 1, TcModel(), [(f, True, None, False) for f in frames], "not delayed")

    delays = {}
    for kind, frame in idle:
        if kind != "orphan":
            delays.setdefault(kind, []).append(start_of(h, 1, frame) - frame.dec_at)
    dut._log.info("not delayed: decision to first beat at an idle egress %s", delays)
    assert all(set(d) <= set(delays["plain"]) for d in delays.values()), \
        "PTP frames delayed at an idle egress: %s" % delays
    assert max(delays["plain"]) <= 3, "not by the bypass: %s" % delays

    gaps = {}
    for kind, frame in busy:
        if kind == "orphan":
            continue
        start_b = start_of(h, 1, frame)
        ahead = max(rx["end"] for rx in h.rx[1] if rx["start"] < start_b)
        gaps[kind] = (start_b - ahead, start_b < frame.eof_cycle)
    dut._log.info("not delayed: gap behind the interlink frame and cut-through at a busy egress %s", gaps)
    assert all(gap == (h.ring_gap[1] + 1, True) for gap in gaps.values()), \
        "PTP frames delayed at a busy egress: %s" % gaps
    dut._log.info("not delayed: %d cycles dropping from the buffer, %d from the bypass", drops[0], drops[1])
    assert drops[0] > 0 and drops[1] > 0, "an orphan path was not taken: %s" % drops
    assert h.orphans[1] == 9
    assert val(dut.free_cells) == sm.NCELL
