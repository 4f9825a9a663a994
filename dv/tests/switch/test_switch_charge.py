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
    """Cells charged to a ring frame still arriving at its admission."""
    return sm.cells_of(length_field if length_field else max_len - 4)


def hsr_frame(rng, length, size):
    data = bytearray(make_frame(rng, length, etype=0x892F))
    data[14:16] = (size & 0xFFF).to_bytes(2, "big")
    return bytes(data)


def size_for(variant, length):
    """LSDU size of an untagged frame: exact, one cell short, long, or none."""
    exact = length - 14
    short = 44 + 64 * (sm.cells_of(length) - 2) - 14
    return {"exact": exact, "short": short, "large": exact + 400, "zero": 0}[variant]


# -----------------------------------------------------------------------------
# Observation
# -----------------------------------------------------------------------------
class ChargeMonitor:
    """Counts the charge reports of each ring ingress."""

    def __init__(self, dut):
        self.dut = dut
        self.reports = [0, 0]
        self.cuts = [0, 0]
        self.overs = [0, 0]
        self.stray = 0
        cocotb.start_soon(self.run())

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            if val(self.dut.rst):
                continue
            valid = val(self.dut.charge_valid)
            cut = val(self.dut.charge_cut)
            over = val(self.dut.charge_over)
            self.stray += bin((cut | over) & ~valid & 3).count("1")
            for port in range(2):
                self.reports[port] += valid >> port & 1
                self.cuts[port] += valid >> port & cut >> port & 1
                self.overs[port] += valid >> port & over >> port & 1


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


def expect_cut(h, egress, frame, cells, what):
    """A cut copy is absent or ends bad exactly at the cells charged; never good."""
    got = copies_of(h, egress, frame)
    keep = sm.CELL_BYTES - sm.META_BYTES + sm.CELL_BYTES * (cells - 1)
    if len(got) > 1:
        h.errors.append("%s: %d copies at egress %d" % (what, len(got), egress))
    for copy in got:
        if not copy["status"] or copy["data"] != frame.data[:keep]:
            h.errors.append("%s: egress %d sent %d bytes with status %#x, want %d bytes ending bad" % (
                what, egress, len(copy["data"]), copy["status"], keep))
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
    stated length. A frame one cell longer than its charge is cut: its buffered ring
    copy and interlink copy end bad at the charge, its host copy is not sent, and its
    bypassed ring copy leaves whole. Every cell comes back."""
    h = Harness(dut, seed=61)
    monitor = ChargeMonitor(dut)
    await h.start()

    cases = []
    for variant in ("exact", "short", "large", "zero"):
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

    cut_frames = 0
    stomped = bad_il = 0
    for variant, busy, frame in cases:
        cells = charge(frame.fields["LEN"])
        cut = sm.cells_of(len(frame.data)) > cells
        what = "%s length, egress B %s" % (variant, "busy" if busy else "idle")
        if frame.dropped:
            h.errors.append("%s: tail-dropped at %x" % (what, frame.dropped))
        if (variant == "short") != cut:
            h.errors.append("%s: the stimulus %s a cut" % (what, "makes" if cut else "misses"))
        if not cut:
            for egress in (sm.PORT_B, sm.PORT_IL, sm.PORT_HOST):
                expect_whole(h, egress, frame, what)
            continue
        cut_frames += 1
        if busy:
            stomped += expect_cut(h, sm.PORT_B, frame, cells, what)
        else:
            expect_whole(h, sm.PORT_B, frame, what + ", bypass")
        bad_il += expect_cut(h, sm.PORT_IL, frame, cells, what)
        if copies_of(h, sm.PORT_HOST, frame):
            h.errors.append("%s: the host copy of a cut frame was sent" % what)

    if stomped == 0 or bad_il == 0:
        h.errors.append("no cut copy left egress B (%d) or the interlink (%d) bad" % (stomped, bad_il))
    if monitor.reports != [len(cases), 0]:
        h.errors.append("charge reports %s, want %s" % (monitor.reports, [len(cases), 0]))
    if monitor.cuts != [cut_frames, 0] or monitor.overs != [cut_frames, 0]:
        h.errors.append("cuts %s and cuts at the charge %s reported, want %d" % (monitor.cuts, monitor.overs,
                                                                                cut_frames))
    check_common(h, monitor, "charge")
    dut._log.info("%d cut frames: %d stomped on B, %d bad on the interlink", cut_frames, stomped, bad_il)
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

    drops = cuts = 0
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
        elif sm.cells_of(len(frame.data)) > cells:
            cuts += 1
            expect_cut(h, sm.PORT_IL, frame, cells, what)
        else:
            expect_whole(h, sm.PORT_IL, frame, what)
    if h.tail_drops[sm.PORT_IL][1] != drops or drops != 5:
        h.errors.append("%d tail drops counted, %d expected, 5 in the stimulus" % (h.tail_drops[sm.PORT_IL][1],
                                                                                  drops))
    if cuts != 2 or monitor.cuts != [cuts, 0] or monitor.overs != [cuts, 0]:
        h.errors.append("cuts reported %s at the charge %s, expected %d, 2 in the stimulus" % (
            monitor.cuts, monitor.overs, cuts))
    check_common(h, monitor, "admission")
    finish(h)


@cocotb.test()
async def test_charge_late_decisions(dut):
    """300-byte frames stating 60 bytes, admitted from well inside the frame to after its
    end. A frame admitted with more cells than its charge is cut where it stands and
    leaves bad; one complete at its admission is charged its own cells and leaves whole.
    No copy is ever short and good, and the charge report agrees with what left."""
    h = Harness(dut, seed=63)
    monitor = ChargeMonitor(dut)
    await h.start()

    length = 300
    beats = (length + 3) // 4
    frames = []
    for delay in range(40, 110, 3):
        data = hsr_frame(h.rng, length, 6)
        frame = h.queue(sm.PORT_A, data, dest=0b1100, cls=0, dec_delay=delay, idle_before=150)
        fields = frame.fields
        fields["LEN"] = stated_length(data)
        frame.desc = sm.pack_desc(**fields)
        frames.append((delay, frame))

    await h.run(30000)

    cells = charge(60)
    keep = sm.CELL_BYTES - sm.META_BYTES + sm.CELL_BYTES * (cells - 1)
    cut_frames = 0
    for delay, frame in frames:
        what = "decision %d cycles after the first beat" % delay
        got = copies_of(h, sm.PORT_IL, frame)
        host = copies_of(h, sm.PORT_HOST, frame)
        whole = len(got) == 1 and got[0]["data"] == frame.data and not got[0]["status"]
        if len(got) > 1:
            h.errors.append("%s: %d interlink copies" % (what, len(got)))
        for copy in got:
            if copy["data"] != frame.data and not copy["status"]:
                h.errors.append("%s: %d of %d bytes sent as good" % (what, len(copy["data"]), length))
            if copy["status"] and len(copy["data"]) < keep:
                h.errors.append("%s: cut at %d bytes, inside its charge of %d" % (what, len(copy["data"]), keep))
        if whole != (len(host) == 1 and host[0]["data"] == frame.data and not host[0]["status"]):
            h.errors.append("%s: the host and interlink copies disagree" % what)
        if not whole:
            cut_frames += 1
        if delay + 10 < beats and whole:
            h.errors.append("%s: admitted inside the frame but left whole" % what)
        if delay > beats + 10 and not whole:
            h.errors.append("%s: complete at its admission but cut" % what)
    if monitor.cuts != [cut_frames, 0] or monitor.overs != [cut_frames, 0]:
        h.errors.append("cuts reported %s at the charge %s, %d frames left cut" % (monitor.cuts, monitor.overs,
                                                                                  cut_frames))
    if cut_frames == 0 or cut_frames == len(frames):
        h.errors.append("%d of %d frames cut: the sweep missed one side" % (cut_frames, len(frames)))
    check_common(h, monitor, "late decisions")
    dut._log.info("late decisions: %d of %d frames cut", cut_frames, len(frames))
    finish(h)
