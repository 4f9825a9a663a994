# =============================================================================
# test_switch_charge.py : ring frames charged from the stated length
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

import switch_model as sm
from switch_tb import LOCAL_DA, MAX_LEN, Harness, field, make_frame, val

FRAME_LEN = 600


# -----------------------------------------------------------------------------
# Charge rule of the interface specification, written apart from the RTL
# -----------------------------------------------------------------------------
def stated_length(data, max_len=MAX_LEN):
    """Length the HSR tag states, or 0 where it states none or exceeds MAX_LEN - 4."""
    vlan = data[12:14] == b"\x81\x00"
    tag = 16 if vlan else 12
    size = int.from_bytes(data[tag + 2:tag + 4], "big") & 0xFFF
    if size < 6:
        return 0
    length = max(60, size + (18 if vlan else 14))
    return length if length <= max_len - 4 else 0


def charge(length_field, max_len=MAX_LEN):
    """Cells charged to a ring frame with a stated length, or still arriving without one."""
    return sm.cells_of(length_field if length_field else max_len - 4)


def too_long(data):
    """A length error: the frame ends longer than the length its tag states."""
    stated = stated_length(data)
    return bool(stated) and len(data) > stated


def hsr_frame(rng, length, size):
    data = bytearray(make_frame(rng, length, etype=0x892F))
    data[14:16] = (size & 0xFFF).to_bytes(2, "big")
    return bytes(data)


def size_for(variant, length):
    """LSDU size of an untagged frame: exact, one cell short, 3 bytes short, long, or none."""
    exact = length - 14
    short = 44 + 64 * (sm.cells_of(length) - 2) - 14
    return {"exact": exact, "short": short, "bytes": exact - 3, "large": exact + 400, "zero": 0}[variant]


# -----------------------------------------------------------------------------
# Observation
# -----------------------------------------------------------------------------
class ChargeMonitor:
    """Records the charge reports of each ring ingress, in order."""

    def __init__(self, dut):
        self.dut = dut
        self.cut_bits = [[], []]
        self.stray = 0
        cocotb.start_soon(self.run())

    @property
    def reports(self):
        return [len(bits) for bits in self.cut_bits]

    @property
    def cuts(self):
        return [sum(bits) for bits in self.cut_bits]

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if val(self.dut.rst):
                continue
            valid = val(self.dut.charge_valid)
            cut = val(self.dut.charge_cut)
            self.stray += bin(cut & ~valid & 3).count("1")
            for port in range(2):
                if valid >> port & 1:
                    self.cut_bits[port].append(cut >> port & 1)


def copies_of(h, egress, frame):
    """Frames seen at an egress that start like `frame` (random payloads tell them apart)."""
    return [r for r in h.rx[egress] if len(r["data"]) > 32 and frame.data.startswith(r["data"])]


def expect_whole(h, egress, frame, what):
    got = copies_of(h, egress, frame)
    if len(got) != 1:
        h.errors.append("%s: %d copies at egress %d, want 1" % (what, len(got), egress))
        return
    if got[0]["data"] != frame.data or got[0]["status"]:
        h.errors.append("%s: egress %d sent %d bytes with status %#x, want the whole frame good" % (
            what, egress, len(got[0]["data"]), got[0]["status"]))


def expect_bad(h, egress, frame, cells, what):
    """A copy of a length error is absent, or ends bad at the cells charged or at the end of
    the frame. It is never good."""
    got = copies_of(h, egress, frame)
    keep = sm.CELL_BYTES - sm.META_BYTES + sm.CELL_BYTES * (cells - 1)
    if len(got) > 1:
        h.errors.append("%s: %d copies at egress %d" % (what, len(got), egress))
    for copy in got:
        if not copy["status"] or copy["data"] not in (frame.data[:keep], frame.data):
            h.errors.append("%s: egress %d sent %d bytes with status %#x, want %d or %d bytes ending bad" % (
                what, egress, len(copy["data"]), copy["status"], min(keep, len(frame.data)), len(frame.data)))
    return len(got)


def check_common(h, monitor, label):
    if monitor.stray:
        h.errors.append("%s: %d cut bits without a report" % (label, monitor.stray))
    free = val(h.dut.free_cells)
    if free != sm.NCELL:
        h.errors.append("%s: %d free cells after the traffic drained, want %d" % (label, free, sm.NCELL))
    for ring in range(2):
        if [f["data"] for f in h.local_rx[ring]] != h.local_sent[ring]:
            h.errors.append("%s: local frames at ring %d differ" % (label, ring))
    if h.underruns:
        h.errors.append("%s: %d underruns" % (label, h.underruns))


def finish(h):
    if h.errors:
        for line in h.errors[:25]:
            h.dut._log.error(line)
        raise AssertionError("%d errors, first: %s" % (len(h.errors), h.errors[0]))


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_charge_cut_and_bypass(dut):
    """Ring A frames to B, the interlink and the host with exact, short, long and no
    stated length, decided inside the frame. A frame one cell or 3 bytes longer than
    stated is a length error: its buffered ring copy and interlink copy end bad, its
    host copy is not sent, and its bypassed ring copy leaves whole. Every cell comes
    back."""
    h = Harness(dut, seed=61)
    monitor = ChargeMonitor(dut)
    await h.start()

    cases = []
    for variant in ("exact", "short", "bytes", "large", "zero"):
        for busy in (True, False):
            data = hsr_frame(h.rng, FRAME_LEN, size_for(variant, FRAME_LEN))
            frame = h.queue(sm.PORT_A, data, dest=0b1110, cls=0, dec_delay=15, idle_before=400)
            fields = frame.fields
            fields["LEN"] = stated_length(data)
            frame.desc = sm.pack_desc(**fields)
            if busy:
                # a local frame holds egress B at the admission, so its copy is buffered
                local = LOCAL_DA + bytes(h.rng.randrange(256) for _ in range(58))
                frame.local_after_sof = (sm.PORT_B, local, 6)
            cases.append((variant, busy, frame))

    await h.run(20000)

    bad_frames = 0
    stomped = bad_il = 0
    for variant, busy, frame in cases:
        cells = charge(frame.fields["LEN"])
        bad = too_long(frame.data)
        what = "%s length, egress B %s" % (variant, "busy" if busy else "idle")
        if frame.dropped:
            h.errors.append("%s: tail-dropped at %x" % (what, frame.dropped))
        if (variant in ("short", "bytes")) != bad:
            h.errors.append("%s: the stimulus %s a length error" % (what, "makes" if bad else "misses"))
        if not bad:
            for egress in (sm.PORT_B, sm.PORT_IL, sm.PORT_HOST):
                expect_whole(h, egress, frame, what)
            continue
        bad_frames += 1
        if busy:
            stomped += expect_bad(h, sm.PORT_B, frame, cells, what)
        else:
            expect_whole(h, sm.PORT_B, frame, what + ", bypass")
        bad_il += expect_bad(h, sm.PORT_IL, frame, cells, what)
        if copies_of(h, sm.PORT_HOST, frame):
            h.errors.append("%s: the host copy of a length error was sent" % what)

    if stomped == 0 or bad_il == 0:
        h.errors.append("no bad copy left egress B (%d) or the interlink (%d)" % (stomped, bad_il))
    want = [int(too_long(frame.data)) for _, _, frame in cases]
    if monitor.cut_bits != [want, []]:
        h.errors.append("charge reports %s, want %s" % (monitor.cut_bits, [want, []]))
    check_common(h, monitor, "charge")
    dut._log.info("%d length errors: %d stomped on B, %d bad on the interlink", bad_frames, stomped, bad_il)
    finish(h)


@cocotb.test()
async def test_charge_admission(dut):
    """The charge decides admission: an interlink class queue limited to 12 cells takes
    a 600-byte frame charged 10 or 11 cells and drops one charged as a maximum frame
    (no length, LSDU size below 6 or above MAX_LEN - 4) or charged 16 cells. Charges
    come back, so the last frame of the run still fits."""
    h = Harness(dut, seed=62)
    h.limit[sm.PORT_IL][1] = 12
    monitor = ChargeMonitor(dut)
    await h.start()

    exact = FRAME_LEN - 14
    sizes = [exact, 0, exact + 50, 5, 4095, MAX_LEN - 4 - 14, exact + 400, exact - 64, 6, exact]
    frames = []
    for size in sizes:
        data = hsr_frame(h.rng, FRAME_LEN, size)
        frame = h.queue(sm.PORT_A, data, dest=0b0100, cls=1, dec_delay=15, idle_before=400)
        fields = frame.fields
        fields["LEN"] = stated_length(data)
        frame.desc = sm.pack_desc(**fields)
        frames.append((size, frame))

    await h.run(20000)

    drops = bad = 0
    for size, frame in frames:
        cells = charge(frame.fields["LEN"])
        fits = cells <= 12
        what = "LSDU size %d, LEN %d, %d cells" % (size, frame.fields["LEN"], cells)
        if frame.dropped != (0 if fits else 1 << sm.PORT_IL):
            h.errors.append("%s: dropped at %x" % (what, frame.dropped))
        if not fits:
            drops += 1
            if copies_of(h, sm.PORT_IL, frame):
                h.errors.append("%s: sent after its drop" % what)
        elif too_long(frame.data):
            bad += 1
            expect_bad(h, sm.PORT_IL, frame, cells, what)
        else:
            expect_whole(h, sm.PORT_IL, frame, what)
    if h.tail_drops[sm.PORT_IL][1] != drops or drops != 5:
        h.errors.append("%d tail drops counted, %d expected, 5 in the stimulus" % (h.tail_drops[sm.PORT_IL][1],
                                                                                  drops))
    if bad != 2 or monitor.cuts != [bad, 0]:
        h.errors.append("cuts reported %s, expected %d, 2 in the stimulus" % (monitor.cuts, bad))
    check_common(h, monitor, "admission")
    finish(h)


# Relation of a 300-byte frame to its stated length, with its class. Each class
# has its own limits, so the admission results pin down the charge.
TIMING_LEN = 300
TIMING_VARIANTS = {
    "one cell longer": (0, 44 + 64 * (sm.cells_of(TIMING_LEN) - 2) - 14),
    "3 bytes longer": (1, TIMING_LEN - 14 - 3),
    "shorter": (2, TIMING_LEN - 14 + 40),
    "exact": (3, TIMING_LEN - 14),
    "LSDU size 0": (4, 0),
    "above MAX_LEN": (5, 4095),
}
# decision relative to the cycle of the last beat on the ring input
TIMING_OFFSETS = (-20, -3, -2, -1, 0, 1, 2, 3, 4, 6, 40)


def timing_case(variant, offset):
    """Expected charge, admission and copies of one frame, from the charge rule alone.

    The charge of a frame with a stated length is its cells. Without one it is the
    frame's own cells once ended and a maximum frame before, which for a decision
    within a few cycles of the end may be either."""
    cls, size = TIMING_VARIANTS[variant]
    stated = max(60, size + 14) if 6 <= size and max(60, size + 14) <= MAX_LEN - 4 else 0
    if stated:
        charges = {sm.cells_of(stated)}
    elif offset < -2:
        charges = {sm.cells_of(MAX_LEN - 4)}
    elif offset > 6:
        charges = {sm.cells_of(TIMING_LEN)}
    else:
        charges = {sm.cells_of(TIMING_LEN), sm.cells_of(MAX_LEN - 4)}
    return cls, size, stated, charges


@cocotb.test()
async def test_charge_timing(dut):
    """300-byte ring frames one cell or 3 bytes longer than stated, shorter, exact, and
    with no stated length (LSDU size 0 or above MAX_LEN - 4), decided from 20 cycles
    before their last beat to 40 after it. Each class has an interlink limit equal to the
    expected charge and a ring B limit one cell below it, so the copy to B is dropped and
    the interlink copy admitted exactly when the charge is as expected. The charge, the
    interlink and host copies and the charge report follow the rule whatever the time of
    the decision."""
    h = Harness(dut, seed=64)
    for variant, (cls, size) in TIMING_VARIANTS.items():
        _, _, stated, _ = timing_case(variant, 0)
        cells = sm.cells_of(stated) if stated else sm.cells_of(TIMING_LEN)
        h.limit[sm.PORT_IL][cls] = cells
        h.limit[sm.PORT_B][cls] = cells - 1
    monitor = ChargeMonitor(dut)
    await h.start()

    beats = (TIMING_LEN + 3) // 4
    cases = []
    for variant, (cls, size) in TIMING_VARIANTS.items():
        for offset in TIMING_OFFSETS:
            data = hsr_frame(h.rng, TIMING_LEN, size)
            frame = h.queue(sm.PORT_A, data, dest=0b1110, cls=cls, dec_delay=beats - 1 + offset, idle_before=150)
            fields = frame.fields
            # LEN as the decision unit gives it: stated, else the length once it has seen the end
            fields["LEN"] = stated_length(data) or (TIMING_LEN if offset >= 2 else 0)
            frame.desc = sm.pack_desc(**fields)
            cases.append((variant, offset, frame))

    await h.run(40000)

    sides = set()
    for variant, offset, frame in cases:
        cls, size, stated, charges = timing_case(variant, offset)
        bad = bool(stated) and TIMING_LEN > stated
        what = "%s, decision %+d cycles from the last beat" % (variant, offset)
        delta = frame.dec_at - frame.eof_cycle
        sides.add((delta > 0) - (delta < 0))
        if delta != offset:
            h.errors.append("%s: decision %+d cycles from the last beat" % (what, delta))

        # admission: B takes a charge of at most its limit, the interlink likewise
        limit_b = h.limit[sm.PORT_B][cls]
        limit_il = h.limit[sm.PORT_IL][cls]
        allowed = set()
        for cells in charges:
            allowed.add(((cells > limit_b) << sm.PORT_B) | ((cells > limit_il) << sm.PORT_IL))
        if frame.dropped not in allowed:
            h.errors.append("%s: dropped at %x, want one of %s (charge %s)" % (
                what, frame.dropped, sorted(allowed), sorted(charges)))

        if copies_of(h, sm.PORT_B, frame) and frame.dropped & (1 << sm.PORT_B):
            h.errors.append("%s: ring B copy sent after its drop" % what)
        if frame.dropped & (1 << sm.PORT_IL):
            if copies_of(h, sm.PORT_IL, frame):
                h.errors.append("%s: interlink copy sent after its drop" % what)
        elif bad:
            expect_bad(h, sm.PORT_IL, frame, min(charges), what)
        else:
            expect_whole(h, sm.PORT_IL, frame, what)
        if bad:
            if copies_of(h, sm.PORT_HOST, frame):
                h.errors.append("%s: the host copy of a length error was sent" % what)
        else:
            expect_whole(h, sm.PORT_HOST, frame, what)

    want = [int(bool(timing_case(v, o)[2]) and TIMING_LEN > timing_case(v, o)[2]) for v, o, _ in cases]
    if monitor.cut_bits[0] != want or monitor.cut_bits[1]:
        h.errors.append("charge reports %s, want %s" % (monitor.cut_bits, [want, []]))
    if sides != {-1, 0, 1}:
        h.errors.append("decisions only on sides %s of the last beat" % sorted(sides))
    check_common(h, monitor, "timing")
    finish(h)
