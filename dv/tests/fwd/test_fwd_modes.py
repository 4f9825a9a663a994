# =============================================================================
# test_fwd_modes.py : DANP, RedBox and QuadBox decisions against the mode rules
# =============================================================================

import itertools

import cocotb
from cocotb.triggers import RisingEdge

import fwd_model as fm
import mode_rules as mr
from fwd_bench import Frame, FwdBench, make_hdr
from test_fwd import GOOSE, HOST_ADDR, NODE, OTHER, PTP_MC, SOURCES, SUP_MC, STAT_FCS, STAT_RUNT, ring_hdr

NETID = 5
ANY_LENGTH = (60, 64, 100, 300, 1000, 1514)


def node_cfg():
    cfg = fm.Config(NODE)
    cfg.host_addr = [(True, HOST_ADDR), (False, 0), (False, 0), (False, 0)]
    return cfg


async def start(dut, seed, mode, **kw):
    bench = FwdBench(dut, seed=seed, **kw)
    bench.set_cfg(node_cfg())
    bench.set_mode(mode)
    await bench.start()
    return bench


def pick_da(rng):
    return rng.choice([GOOSE, GOOSE, NODE, HOST_ADDR, OTHER, OTHER])


def lan_frame(port, src, seq, da, length, status=0, lan=None, trailer=True, ptp=None, sup=False, pdelay=False):
    """A DANP LAN frame: no HSR tag, a trailer with the port's LAN unless told otherwise."""
    hdr = ring_hdr(src, 0, fm.MAC_PDELAY if pdelay else da, ptp=ptp, sup=sup, hsr=False)
    frame = Frame(port, hdr, length, status, 0)
    if trailer:
        frame.rct = {"seq": seq, "lan": mr.LAN_ID[port] if lan is None else lan}
    return frame


def il_frame(src, seq=0, da=GOOSE, length=100, status=0, hsr=False, path=0, rct=None, ptp=None, sup=False):
    hdr = ring_hdr(src, seq, da, ptp=ptp, sup=sup, hsr=hsr)
    hdr["PATH"] = path if hsr else 0
    frame = Frame(fm.PORT_IL, hdr, length, status, 0)
    frame.rct = rct
    return frame


def host_side(redundant, mask=0, klass=7, tag=0):
    return {"mask": mask, "class": klass, "redundant": int(redundant), "ts_request": 0, "tag": tag}


def host_frame(length=80, ptp=False, vlan=False):
    frame = Frame(fm.PORT_HOST, make_hdr(), length, 0)
    frame.host_ptp = ptp
    frame.host_vlan = vlan
    return frame


def hsr_pairs(bench, count, path_choice=(0,), corrupt=0.08, missing=0.05, skew=(0, 12)):
    """HSR frames on both ring ports, each number once per port, some corrupt or missing."""
    rng = bench.rng
    seqs = {s: rng.randrange(65536) for s in SOURCES}
    for _ in range(count):
        src = rng.choice(SOURCES)
        seqs[src] = (seqs[src] + 1) & 0xFFFF
        da = pick_da(rng)
        sup = rng.random() < 0.05
        hdr = ring_hdr(src, seqs[src], SUP_MC if sup else da, sup=sup)
        hdr["PATH"] = rng.choice(path_choice)
        length = rng.choice(ANY_LENGTH)
        for port in (0, 1):
            if rng.random() < missing:
                continue
            status = STAT_FCS if rng.random() < corrupt else 0
            frame = Frame(port, dict(hdr), length, status, 0)
            bench.send_ring(frame, gap=rng.randint(*skew) + 5)
    return seqs


# -----------------------------------------------------------------------------
# DANP
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_danp_lan_frames(dut):
    """DANP LAN frames with a trailer on both LANs, some with the wrong LAN
    identifier, some corrupt or missing, and frames without a trailer: each
    number reaches the interlink at most once, stripped of its trailer, and
    nothing is forwarded to the other LAN."""
    bench = await start(dut, 301, mr.Mode(mr.DANP))
    rng = bench.rng
    seqs = {s: rng.randrange(65536) for s in SOURCES}
    for _ in range(120):
        src = rng.choice(SOURCES)
        seqs[src] = (seqs[src] + 1) & 0xFFFF
        da = pick_da(rng)
        length = rng.choice(ANY_LENGTH)
        trailer = rng.random() < 0.85
        swapped = rng.random() < 0.1
        for port in (0, 1):
            if rng.random() < 0.05:
                continue
            status = rng.choice([STAT_FCS, STAT_RUNT]) if rng.random() < 0.08 else 0
            lan = mr.LAN_ID[1 - port] if swapped else None
            bench.send_ring(lan_frame(port, src, seqs[src], da, length, status, lan=lan, trailer=trailer),
                            gap=rng.randint(0, 30) + 5)
    await bench.drain(limit=6000)
    count = bench.deliveries()
    for key, value in count.items():
        bench.check(value <= 1, "%s delivered %d times" % (key, value))
    for port in (0, 1):
        for frame in bench.frames[port]:
            desc = frame.decision
            bench.check(not desc["DEST"] & 3, "DANP frame sent to a LAN port")
    bench.finish(dut._log)


@cocotb.test()
async def test_danp_local_frames(dut):
    """DANP PTP, peer-delay and supervision frames: PTP and peer delay to the
    host only with every copy and no NO_TRAILER count, supervision to the host
    only, looked up when it has a trailer."""
    bench = await start(dut, 302, mr.Mode(mr.DANP))
    rng = bench.rng
    for n in range(40):
        port = n % 2
        pick = rng.random()
        src = rng.choice(SOURCES)
        if pick < 0.4:
            frame = lan_frame(port, src, n, PTP_MC, 90, trailer=rng.random() < 0.3,
                              ptp=(rng.choice([0, 8]), 0, rng.random() < 0.5))
            frame.ptp_seq = rng.randrange(65536)
        elif pick < 0.6:
            frame = lan_frame(port, src, n, fm.MAC_PDELAY, 68, trailer=False, ptp=(2, 0, False), pdelay=True)
        else:
            frame = lan_frame(port, src, n // 2, SUP_MC, 70, trailer=rng.random() < 0.7, sup=True)
        bench.send_ring(frame, gap=rng.randint(5, 20))
    await bench.drain()
    bench.finish(dut._log)


@cocotb.test()
async def test_danp_interlink_and_host(dut):
    """DANP interlink frames and redundant host frames get a trailer and the
    node's number on both LANs, except PTP frames, and raw host frames go by
    their mask."""
    bench = await start(dut, 303, mr.Mode(mr.DANP))
    rng = bench.rng
    for n in range(30):
        ptp = (0, 0, False) if rng.random() < 0.3 else None
        bench.send_il(il_frame(rng.choice(SOURCES), da=PTP_MC if ptp else GOOSE, length=rng.choice(ANY_LENGTH),
                               ptp=ptp, status=STAT_FCS if rng.random() < 0.05 else 0), stretch=1.3)
        redundant = rng.random() < 0.7
        bench.send_host(host_frame(rng.choice([60, 90, 300]), ptp=rng.random() < 0.4, vlan=rng.random() < 0.3),
                        host_side(redundant, mask=rng.randrange(1, 8), klass=rng.randrange(8)))
    await bench.drain()
    bench.finish(dut._log)


# -----------------------------------------------------------------------------
# RedBox and QuadBox ring ports
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_redbox_san_ring(dut):
    """HSR-SAN RedBox ring frames: multicast and unicast not for the node go
    to the interlink once, a unicast for the node goes to the host when new and
    is not forwarded."""
    bench = await start(dut, 311, mr.Mode(mr.REDBOX_SAN), drop_rate=0.05)
    hsr_pairs(bench, 120)
    await bench.drain(limit=6000)
    count = bench.deliveries()
    for key, value in count.items():
        bench.check(value <= 1, "%s delivered %d times" % (key, value))
    held = [f for p in (0, 1) for f in bench.frames[p]
            if f.decision and f.decision["HOLD"] and f.decision["DEST"] & 0b1100 == 0b1000]
    dut._log.info("%d unicasts to the node held for the host", len(held))
    bench.check(len(held) >= 3, "only %d held host copies" % len(held))
    bench.finish(dut._log)


@cocotb.test()
async def test_redbox_prp_ring(dut):
    """HSR-PRP RedBox ring frames whose path field carries the RedBox's own
    NetId are not delivered; the others are, with the tag's number in SEQ."""
    bench = await start(dut, 312, mr.Mode(mr.REDBOX_PRP, netid=NETID, redbox_lan=1))
    hsr_pairs(bench, 100, path_choice=(0, 1, NETID << 1, (NETID << 1) | 1, 6))
    await bench.drain(limit=6000)
    bench.finish(dut._log)


@cocotb.test()
async def test_quadbox_ring(dut):
    """QuadBox ring frames are delivered once with their tag."""
    bench = await start(dut, 313, mr.Mode(mr.QUADBOX))
    hsr_pairs(bench, 100)
    await bench.drain(limit=6000)
    bench.finish(dut._log)


# -----------------------------------------------------------------------------
# Frames to the peer-delay address
# -----------------------------------------------------------------------------
@cocotb.parametrize(mode=[mr.DANH, mr.DANP, mr.REDBOX_SAN, mr.REDBOX_PRP, mr.QUADBOX])
@cocotb.test()
async def test_peer_delay_address(dut, mode):
    """In every mode, HSR-tagged data frames and Pdelay_Req frames to 01-80-C2-00-00-0E on both ring
    ports are HSR frames like any other: forwarded to the other ring port in the HSR modes, delivered
    once to the interlink, the PTP ones also copied to the host. Untagged frames to that address go to
    the host only."""
    bench = await start(dut, 320 + mode, mr.Mode(mode, netid=NETID))
    rng = bench.rng
    numbers = []
    for n in range(12):
        src = SOURCES[n % 3]
        seq = 5 + n
        ptp = (2, 0, False) if n % 2 else None
        hdr = ring_hdr(src, seq, fm.MAC_PDELAY, ptp=ptp, size=70 - 14)
        hdr["ETYPE"] = fm.ETYPE_PTP if ptp else 0x88B5
        # DANP keeps PTP frames off the interlink
        if not (ptp and mode == mr.DANP):
            numbers.append((src, seq))
        for port in (0, 1):
            bench.send_ring(Frame(port, dict(hdr, PATH=port), 70, 0, seq), gap=rng.randint(5, 12))
        plain = ring_hdr(src, 0, fm.MAC_PDELAY, ptp=(2, 0, False) if n % 3 else None, hsr=False)
        bench.send_ring(Frame(n % 2, plain, 68, 0, n), gap=rng.randint(5, 12))
    await bench.drain(limit=6000)

    count = bench.deliveries()
    for key in numbers:
        bench.check(count.get(key, 0) == 1, "mode %d: %s delivered %d times" % (mode, key, count.get(key, 0)))
    for port in (0, 1):
        for frame in bench.frames[port]:
            hdr = frame.hdr
            dest = frame.decision["DEST"] if frame.decision else 0
            host = bool(dest & (1 << fm.PORT_HOST))
            if not hdr["HSR"]:
                bench.check(dest == 1 << fm.PORT_HOST, "mode %d: untagged peer-delay frame to %#x" % (mode, dest))
                continue
            if mode == mr.DANP:
                bench.check(not dest & 3, "mode %d: LAN frame forwarded" % mode)
            bench.check(host == bool(hdr["PTP"]), "mode %d: tagged frame %d host copy %d" % (
                mode, hdr["SEQ"], host))
    if mode != mr.DANP:
        for key in numbers:
            forwarded = [f for p in (0, 1) for f in bench.frames[p]
                         if (f.hdr["SA"], f.hdr["SEQ"]) == key and f.hdr["HSR"] and f.decision
                         and f.decision["DEST"] & (1 << (1 - p))]
            bench.check(len(forwarded) >= 1, "mode %d: %s never forwarded" % (mode, key))
    bench.finish(dut._log)


# -----------------------------------------------------------------------------
# Interlink LOOKUP
# -----------------------------------------------------------------------------
async def interlink_against_ring(dut, seed, mode, make_il):
    """Numbers sent both on the ring and from the interlink, at every offset of
    the interlink frame's end against the ring copy, so that each verdict of the
    interlink LOOKUP occurs: new, duplicate, deferred (the ring copy ending
    good or bad) and stale."""
    bench = await start(dut, seed, mode)
    rng = bench.rng
    src = SOURCES[0]
    base = rng.randrange(65536)
    for n in range(60):
        seq = (base + n) & 0xFFFF
        ring_first = rng.random() < 0.6
        ring_len = rng.choice([64, 300, 1000])
        while bench.cycle < max(bench.next_free[p] for p in (0, 1, fm.PORT_IL)):
            await RisingEdge(dut.clk)
        cycle = bench.cycle + 10
        if ring_first:
            hdr = ring_hdr(src, seq, GOOSE)
            ring = Frame(rng.randrange(2), hdr, ring_len, STAT_FCS if rng.random() < 0.3 else 0, 0)
            bench.send_ring(ring, start=max(cycle, bench.next_free[ring.port]))
            il_start = ring.hdr_cycle + rng.randint(-20, ring_len // 4 + 10)
        else:
            il_start = cycle
        il_start = max(il_start, bench.next_free[fm.PORT_IL], bench.cycle + 2)
        bench.send_il(make_il(src, seq, rng), start=il_start)
        if rng.random() < 0.15:
            # a stale number well behind the window
            bench.send_il(make_il(src, (seq - 200) & 0xFFFF, rng))
        if not ring_first and rng.random() < 0.5:
            # the interlink frame's copy coming back on the ring later
            bench.send_ring(Frame(rng.randrange(2), ring_hdr(src, seq, GOOSE), 64, 0, 0))
        for _ in range(rng.randint(0, 60)):
            await RisingEdge(dut.clk)
    await bench.drain(limit=8000)
    codes = {}
    for frame in bench.frames[fm.PORT_IL]:
        codes[frame.il_code] = codes.get(frame.il_code, 0) + 1
    dut._log.info("interlink verdicts: %s", codes)
    bench.check(all(codes.get(c, 0) for c in (fm.VD_NEW, fm.VD_DUP, fm.VD_DEFER, fm.VD_STALE)),
                "not every interlink verdict occurred: %s" % codes)
    bench.finish(dut._log)


@cocotb.test()
async def test_redbox_prp_interlink(dut):
    """HSR-PRP RedBox interlink frames with a trailer take the interlink
    LOOKUP by the trailer's number, right or wrong LAN identifier; frames
    without one take the node's number and count NO_TRAILER."""

    def make_il(src, seq, rng):
        pick = rng.random()
        # frames without a trailer take the node's numbers, so they come from
        # another source than the numbers under test
        if pick < 0.1:
            return il_frame(SOURCES[1], length=rng.choice([60, 200]))
        if pick < 0.15:
            return il_frame(SOURCES[1], da=PTP_MC, ptp=(0, 0, False), length=90)
        lan = 0xB if rng.random() < 0.8 else 0xA
        return il_frame(src, length=rng.choice([60, 200, 700]), rct={"seq": seq, "lan": lan})

    await interlink_against_ring(dut, 321, mr.Mode(mr.REDBOX_PRP, netid=NETID, redbox_lan=1), make_il)


@cocotb.test()
async def test_quadbox_interlink(dut):
    """QuadBox interlink frames with an HSR tag take the interlink LOOKUP by
    the tag's number and leave unchanged; untagged ones are dropped and counted."""

    def make_il(src, seq, rng):
        if rng.random() < 0.1:
            return il_frame(src, length=100)
        return il_frame(src, seq=seq, hsr=True, path=rng.randrange(2), length=rng.choice([60, 200, 700]))

    await interlink_against_ring(dut, 322, mr.Mode(mr.QUADBOX), make_il)


# -----------------------------------------------------------------------------
# Every mode
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_host_and_supervision_every_mode(dut):
    """Redundant host frames and supervision frames (redundant host frames of
    the supervision class) take the DANH path in every HSR mode, QuadBox
    included, and the DANP path in DANP; raw frames go by their mask."""
    bench = await start(dut, 331, mr.Mode(mr.DANH))
    rng = bench.rng
    for mode in (mr.DANH, mr.REDBOX_SAN, mr.REDBOX_PRP, mr.QUADBOX, mr.DANP):
        bench.set_mode(mr.Mode(mode, netid=NETID))
        for _ in range(12):
            redundant = rng.random() < 0.8
            klass = bench.cfg.sup_class if rng.random() < 0.4 else rng.randrange(8)
            bench.send_host(host_frame(rng.choice([60, 90, 200]), ptp=rng.random() < 0.3, vlan=rng.random() < 0.3),
                            host_side(redundant, mask=rng.randrange(1, 8), klass=klass))
        await bench.drain()
    bench.finish(dut._log)


@cocotb.test()
async def test_stale_every_mode(dut):
    """A number far behind its source's window is neither delivered nor
    forwarded in every HSR mode, and counts STALE."""
    bench = await start(dut, 332, mr.Mode(mr.DANH))
    rng = bench.rng
    for mode in (mr.DANH, mr.REDBOX_SAN, mr.REDBOX_PRP, mr.QUADBOX):
        bench.set_mode(mr.Mode(mode, netid=NETID))
        src = rng.choice(SOURCES)
        top = rng.randrange(65536)
        for seq in [top, (top + 1) & 0xFFFF, (top - 100) & 0xFFFF, (top - 64) & 0xFFFF, (top + 2) & 0xFFFF]:
            bench.send_ring(Frame(rng.randrange(2), ring_hdr(src, seq, GOOSE), 80, 0, 0))
            await bench.drain()
    stale = [f for p in (0, 1) for f in bench.frames[p] if f.verdict and f.verdict["code"] == fm.VD_STALE]
    bench.check(len(stale) >= 8, "only %d stale frames" % len(stale))
    for frame in stale:
        bench.check(frame.decision["DEST"] & 7 == 0, "stale frame delivered or forwarded")
    bench.finish(dut._log)


@cocotb.test()
async def test_danp_line_rate(dut):
    """DANP: 64-byte trailer frames back to back on both LANs at the minimum
    gap, with the table's verdicts 4 to 12 cycles after the request. The four
    frame slots must hold."""
    bench = await start(dut, 304, mr.Mode(mr.DANP), verdict_delay=(4, 12), ready_rate=0.9)
    await danp_line_rate(bench, dut, 150)


async def danp_line_rate(bench, dut, count):
    rng = bench.rng
    seqs = {s: rng.randrange(65536) for s in SOURCES}
    for _ in range(count):
        src = rng.choice(SOURCES)
        seqs[src] = (seqs[src] + 1) & 0xFFFF
        for port in (0, 1):
            bench.send_ring(lan_frame(port, src, seqs[src], GOOSE, 60), gap=5)
    await bench.drain(limit=6000)
    delivered = bench.deliveries()
    for key, value in delivered.items():
        bench.check(value == 1, "%s delivered %d times" % (key, value))
    bench.check(len(delivered) == count, "%d numbers delivered of %d" % (len(delivered), count))
    return bench.finish(dut._log)


@cocotb.test()
async def test_danp_line_rate_slow_table(dut):
    """DANP: the line-rate traffic of test_danp_line_rate with every verdict 12
    to 17 cycles after the request. Every LOOKUP is final at the frame's end,
    so no frame waits for a fate and a slot is free at every header."""
    bench = await start(dut, 305, mr.Mode(mr.DANP), verdict_delay=(12, 17), ready_rate=1.0)
    await danp_line_rate(bench, dut, 300)
    delays = [f.verdict_cycle - f.req_cycle for p in (0, 1) for f in bench.lookup_order[p]]
    dut._log.info("verdicts %d to %d cycles after the request", min(delays), max(delays))
    assert min(delays) >= 12 and max(delays) <= 17, "verdict delays %d to %d" % (min(delays), max(delays))
    assert all(f.final for p in (0, 1) for f in bench.lookup_order[p]), "DANP lookup not final"


@cocotb.test()
async def test_danp_lookups_behind_held_requests(dut):
    """DANP: 64-byte LAN frames at line rate while the table now and then
    takes no LOOKUP for 4 to 10 cycles, within its verdict bound. Each request
    arrives in the cycle after its frame's end report and is held until taken,
    and the slots hold."""
    bench = await start(dut, 307, mr.Mode(mr.DANP), verdict_delay=(4, 8), ready_rate=1.0)
    rng = bench.rng
    seqs = {s: rng.randrange(65536) for s in SOURCES}
    for n in range(200):
        src = rng.choice(SOURCES)
        seqs[src] = (seqs[src] + 1) & 0xFFFF
        for port in (0, 1):
            bench.send_ring(lan_frame(port, src, seqs[src], GOOSE, 60), gap=5)
    while bench.cycle < max(bench.next_free):
        if rng.random() < 0.05:
            bench.hold_ready(rng.randint(4, 10))
        await RisingEdge(dut.clk)
    await bench.drain(limit=6000)
    delivered = bench.deliveries()
    bench.check(len(delivered) == 200 and all(v == 1 for v in delivered.values()), "numbers not delivered once")
    bench.finish(dut._log)


@cocotb.test()
async def test_danp_tail_drop_final(dut):
    """DANP: a LAN frame judged new by its final LOOKUP whose interlink copy is
    tail-dropped at admission is not replaced by the other LAN's copy, which
    is a duplicate. The number is lost, as the tail drop it is."""
    bench = await start(dut, 306, mr.Mode(mr.DANP), drop_rate=0.4, ready_rate=1.0)
    rng = bench.rng
    seqs = {s: rng.randrange(65536) for s in SOURCES}
    for _ in range(80):
        src = rng.choice(SOURCES)
        seqs[src] = (seqs[src] + 1) & 0xFFFF
        for port in (0, 1):
            bench.send_ring(lan_frame(port, src, seqs[src], GOOSE, rng.choice([60, 200])),
                            gap=rng.randint(5, 30))
    await bench.drain(limit=6000)
    delivered = bench.deliveries()
    lost = 0
    for port in (0, 1):
        for frame in bench.frames[port]:
            dropped = frame.decision and frame.decision["DEST"] & frame.adm_drop & (1 << fm.PORT_IL)
            if frame.verdict and frame.verdict["code"] == fm.VD_NEW and dropped:
                key = (frame.hdr["SA"], frame.rct["seq"])
                bench.check(delivered.get(key, 0) == 0, "%s delivered after its new copy was dropped" % (key,))
                lost += 1
    dut._log.info("%d numbers lost to a tail drop of the copy judged new", lost)
    bench.check(lost >= 5, "only %d tail drops of a new copy" % lost)
    bench.finish(dut._log)


# -----------------------------------------------------------------------------
# Several interlink deferrals
# -----------------------------------------------------------------------------
async def wait_for(bench, dut, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await RisingEdge(dut.clk)
    bench.check(False, "%s not reached in %d cycles" % (what, limit))


def il_undecided(bench):
    return sum(1 for f in bench.frames[fm.PORT_IL] if f.decision is None)


async def open_deferrals(bench, dut, src, first, count):
    """count tagged interlink frames at the minimum spacing, every one deferred."""
    group = [bench.send_il(il_frame(src, seq=(first + n) & 0xFFFF, hsr=True, length=60)) for n in range(count)]
    await wait_for(bench, dut, lambda: all(f.verdict is not None for f in group), 400, "deferrals")
    for frame in group:
        bench.check(frame.il_code == fm.VD_DEFER, "interlink frame not deferred")
    return group


@cocotb.test()
async def test_interlink_deferrals_every_order(dut):
    """QuadBox: tagged interlink frames at the minimum spacing, each deferred
    by the table, two, three and four open at once and settled in every order,
    good or failed. Then a stream with about half of the frames deferred and
    each settled 0 to 80 cycles after its DEFER. Decisions leave in frame
    order, 8 cycles apart, once per frame, with the outcome of the frame's
    own settlement."""
    bench = await start(dut, 361, mr.Mode(mr.QUADBOX), il_verdict_delay=(4, 9))
    rng = bench.rng
    bench.table.force_defer = 1.0
    src = SOURCES[4]
    seq = rng.randrange(65536)
    orders = 0
    for count in (2, 3, 4):
        for order in itertools.permutations(range(count)):
            group = await open_deferrals(bench, dut, src, seq, count)
            seq = (seq + count) & 0xFFFF
            for index in order:
                for _ in range(rng.randint(0, 3)):
                    await RisingEdge(dut.clk)
                bench.table.forced_settle(group[index].il_gen, rng.random() < 0.5, bench.cycle)
            await wait_for(bench, dut, lambda: il_undecided(bench) == 0, 400, "decisions")
            orders += 1

    # a stream: no more than four frames undecided, as the switch grants them
    bench.table.force_defer = 0.5
    due = {}
    for _ in range(120):
        while il_undecided(bench) >= 4:
            await settle_due(bench, due)
        bench.send_il(il_frame(src, seq=seq, hsr=True, length=rng.choice([60, 60, 200])))
        seq = (seq + 1) & 0xFFFF
        await settle_due(bench, due)
    for _ in range(3000):
        if not bench.table.il_defers and il_undecided(bench) == 0:
            break
        await settle_due(bench, due)
    await bench.drain()
    dut._log.info("%d settlement orders, %d interlink frames", orders, len(bench.frames[fm.PORT_IL]))
    bench.finish(dut._log)


async def settle_due(bench, due):
    """One cycle of the stream: each forced deferral settles 0 to 80 cycles after its DEFER."""
    for frame in bench.frames[fm.PORT_IL]:
        if frame.il_code == fm.VD_DEFER and frame.verdict is not None and frame.il_settle is None \
                and id(frame) not in due:
            due[id(frame)] = (frame.verdict_cycle + bench.rng.randint(0, 80), frame)
    for key, (cycle, frame) in list(due.items()):
        if cycle <= bench.cycle and any(d["gen"] == frame.il_gen for d in bench.table.il_defers):
            bench.table.forced_settle(frame.il_gen, bench.rng.random() < 0.5, bench.cycle)
            del due[key]
    await RisingEdge(bench.dut.clk)


@cocotb.test()
async def test_interlink_deferrals_on_ring_copies(dut):
    """QuadBox: long ring frames of two numbers pending on A and B, and
    interlink frames of both numbers at the minimum spacing behind them, so
    two deferrals are open at once. The ring copies end good or bad and in
    either order, so the settlements come in frame order or reversed."""
    bench = await start(dut, 362, mr.Mode(mr.QUADBOX), ready_rate=1.0)
    rng = bench.rng
    src = SOURCES[5]
    seq = rng.randrange(65536)
    for _ in range(40):
        while bench.cycle < max(bench.next_free):
            await RisingEdge(dut.clk)
        start_cycle = bench.cycle + 4
        pair = []
        for port in (0, 1):
            frame = Frame(port, ring_hdr(src, (seq + port) & 0xFFFF, GOOSE), rng.choice([400, 700, 1000]),
                          STAT_FCS if rng.random() < 0.3 else 0, 0)
            bench.send_ring(frame, start=start_cycle + rng.randint(0, 4))
            pair.append(frame)
        for n in range(2):
            bench.send_il(il_frame(src, seq=(seq + n) & 0xFFFF, hsr=True, length=60), start=None if n else
                          start_cycle + 12)
        seq = (seq + 2) & 0xFFFF
        await bench.drain(limit=3000)
    deferred = [f for f in bench.frames[fm.PORT_IL] if f.il_code == fm.VD_DEFER]
    reversed_pairs = sum(1 for a, b in zip(deferred[::2], deferred[1::2]) if b.il_ready < a.il_ready)
    dut._log.info("%d deferred interlink frames, %d pairs settled in reverse order", len(deferred), reversed_pairs)
    bench.check(len(deferred) >= 60, "only %d deferrals" % len(deferred))
    bench.check(reversed_pairs >= 5, "only %d pairs settled in reverse order" % reversed_pairs)
    bench.finish(dut._log)


@cocotb.test()
async def test_deferrals_across_sweep_and_reset(dut):
    """QuadBox with four interlink deferrals open: the ports are disabled and
    the mode changed to HSR-PRP RedBox, the table sweeps while they are open,
    two are settled during the sweep and two after it, and trailer frames
    follow. Then four are open again in QuadBox and a reset comes. Every frame
    is decided exactly once, and nothing from before the reset afterwards."""
    bench = await start(dut, 363, mr.Mode(mr.QUADBOX), il_verdict_delay=(4, 9))
    rng = bench.rng
    src = SOURCES[4]
    seq = rng.randrange(65536)
    bench.table.force_defer = 1.0
    group = await open_deferrals(bench, dut, src, seq, 4)
    seq = (seq + 4) & 0xFFFF

    # mode change with the deferrals open
    cfg = node_cfg()
    cfg.port_enable = 0
    bench.set_cfg(cfg)
    bench.set_mode(mr.Mode(mr.REDBOX_PRP, netid=NETID, redbox_lan=1))
    bench.sweep()
    order = [2, 0, 3, 1]
    for index in order[:2]:
        for _ in range(rng.randint(20, 80)):
            await RisingEdge(dut.clk)
        bench.table.forced_settle(group[index].il_gen, rng.random() < 0.5, bench.cycle)
    while bench.cycle < bench.sweep_until:
        await RisingEdge(dut.clk)
    bench.set_cfg(node_cfg())
    bench.table.force_defer = 0.5
    for index in order[2:]:
        bench.table.forced_settle(group[index].il_gen, rng.random() < 0.5, bench.cycle)
        await RisingEdge(dut.clk)
    for n in range(12):
        bench.send_il(il_frame(src, length=rng.choice([60, 200]), rct={"seq": (seq + n) & 0xFFFF, "lan": 0xB}))
    seq = (seq + 12) & 0xFFFF
    due = {}
    for _ in range(3000):
        if not bench.table.il_defers and il_undecided(bench) == 0:
            break
        await settle_due(bench, due)
    await bench.drain()
    for frame in group:
        bench.check(frame.decision is not None, "deferred frame not decided across the sweep")

    # reset with four deferrals open
    bench.set_mode(mr.Mode(mr.QUADBOX))
    bench.table.force_defer = 1.0
    await open_deferrals(bench, dut, src, seq, 4)
    seq = (seq + 4) & 0xFFFF
    await bench.reset()
    bench.table.force_defer = 0.0
    for n in range(6):
        bench.send_il(il_frame(src, seq=(seq + n) & 0xFFFF, hsr=True, length=60))
        bench.send_ring(Frame(n % 2, ring_hdr(SOURCES[3], (seq + n) & 0xFFFF, GOOSE), 100, 0, 0))
    await bench.drain()
    bench.finish(dut._log)


@cocotb.test()
async def test_reset_mid_modes(dut):
    """QuadBox and DANP: reset while ring lookups, interlink lookups and
    deferrals are open, then a tagged interlink frame and a LAN frame in the
    first cycle after it."""
    bench = await start(dut, 341, mr.Mode(mr.QUADBOX))
    rng = bench.rng
    for mode in (mr.Mode(mr.QUADBOX), mr.Mode(mr.DANP)):
        bench.set_mode(mode)
        src = SOURCES[2]
        base = rng.randrange(65536)
        for n in range(12):
            seq = (base + n) & 0xFFFF
            if mode.mode == mr.QUADBOX:
                bench.send_ring(Frame(n % 2, ring_hdr(src, seq, GOOSE), 600, 0, 0))
                bench.send_il(il_frame(src, seq=seq, hsr=True, length=64), start=bench.next_free[n % 2] - 40)
            else:
                for port in (0, 1):
                    bench.send_ring(lan_frame(port, src, seq, GOOSE, rng.choice([64, 600])))
        for _ in range(rng.randint(200, 400)):
            await RisingEdge(dut.clk)

        def first_cycle():
            if mode.mode == mr.QUADBOX:
                bench.send_il(il_frame(SOURCES[3], seq=7, hsr=True, length=14), start=bench.cycle)
            else:
                bench.send_ring(lan_frame(0, SOURCES[3], 7, GOOSE, 32), start=bench.cycle - 7)

        await bench.reset(after=first_cycle)
        for n in range(6):
            seq = (base + 100 + n) & 0xFFFF
            bench.send_ring(lan_frame(n % 2, src, seq, GOOSE, 100) if mode.mode == mr.DANP else
                            Frame(n % 2, ring_hdr(src, seq, GOOSE), 100, 0, 0))
        await bench.drain()
        first = bench.frames[fm.PORT_IL if mode.mode == mr.QUADBOX else 0][0]
        bench.check(first.decision is not None, "first frame after reset not decided")
    bench.finish(dut._log)


@cocotb.test()
async def test_random_every_mode(dut):
    """Every mode with all four ingresses at once: ring or LAN pairs with
    corrupt and missing copies, interlink frames of every form for the mode,
    their numbers shared with the rings, and host frames, under slow lookups
    and tail drops."""
    bench = await start(dut, 351, mr.Mode(mr.DANH), verdict_delay=(3, 14), ready_rate=0.7, drop_rate=0.05)
    rng = bench.rng
    for mode in (mr.DANH, mr.REDBOX_SAN, mr.REDBOX_PRP, mr.QUADBOX, mr.DANP):
        bench.set_mode(mr.Mode(mode, netid=NETID, redbox_lan=rng.randrange(2)))
        seqs = {s: rng.randrange(65536) for s in SOURCES}
        for _ in range(60):
            src = rng.choice(SOURCES[:4])
            seqs[src] = (seqs[src] + 1) & 0xFFFF
            seq = seqs[src]
            da = pick_da(rng)
            length = rng.choice(ANY_LENGTH)
            for port in (0, 1):
                if rng.random() < 0.05:
                    continue
                status = STAT_FCS if rng.random() < 0.08 else 0
                if mode == mr.DANP:
                    frame = lan_frame(port, src, seq, da, length, status, trailer=rng.random() < 0.9)
                else:
                    hdr = ring_hdr(src, seq, da)
                    hdr["PATH"] = rng.choice([port, NETID << 1 | port])
                    frame = Frame(port, hdr, length, status, 0)
                bench.send_ring(frame, gap=rng.randint(5, 25))
            if rng.random() < 0.4:
                # the same number from the interlink, in the form the mode looks up
                il_seq = seq if rng.random() < 0.7 else (seq + 1000) & 0xFFFF
                form = rng.random()
                if mode == mr.QUADBOX and form < 0.85:
                    frame = il_frame(src, seq=il_seq, hsr=True, path=rng.randrange(2), length=rng.choice([60, 300]))
                elif mode == mr.REDBOX_PRP and form < 0.85:
                    frame = il_frame(src, length=rng.choice([60, 300]),
                                     rct={"seq": il_seq, "lan": rng.choice([0xA, 0xB])})
                else:
                    frame = il_frame(SOURCES[5], length=rng.choice([60, 300]))
                bench.send_il(frame, stretch=rng.choice([1.0, 1.5]))
            if rng.random() < 0.2:
                bench.send_host(host_frame(rng.choice([60, 120]), ptp=rng.random() < 0.3),
                                host_side(rng.random() < 0.7, mask=rng.randrange(1, 8), klass=rng.randrange(8)))
        await bench.drain(limit=12000)
        count = bench.deliveries()
        for key, value in count.items():
            bench.check(value <= 1, "mode %d: %s delivered %d times" % (mode, key, value))
    bench.finish(dut._log)
