# =============================================================================
# test_fwd.py : DANH decisions against the transaction-level model
# =============================================================================

import cocotb
from cocotb.triggers import RisingEdge

import fwd_model as fm
from fwd_bench import Frame, FwdBench, cells, length_error, make_hdr

NODE = 0x02005E100001
HOST_ADDR = 0x02005E1000AA
OTHER = 0x02005E1000BB
GOOSE = 0x010CCD010001
PTP_MC = 0x011B19000000
SUP_MC = 0x01154E000100
SOURCES = [0x02AB00000000 + n for n in range(1, 7)]
STAT_FCS = 1
STAT_RUNT = 2


def ring_hdr(src, seq, da=GOOSE, vlan=None, ptp=None, sup=False, hsr=True, size=0):
    """vlan is a PCP, ptp is (type, domain, two_step), size the LSDU size of the tag."""
    hdr = make_hdr(DA=da, SA=src, HSR=int(hsr), SEQ=seq if hsr else 0, PATH=0 if hsr else 0, ETYPE=0x88B8,
                   SIZE=size if hsr else 0)
    if vlan is not None:
        hdr.update(VLAN=1, PCP=vlan, VID=92)
    if ptp is not None:
        hdr.update(ETYPE=fm.ETYPE_PTP, PTP=1, PTP_TYPE=ptp[0], PTP_DOMAIN=ptp[1], TWO_STEP=int(ptp[2]))
    if sup:
        hdr.update(ETYPE=fm.ETYPE_SUP, SUP=1)
    if da == fm.MAC_PDELAY:
        hdr["PDELAY"] = 1
    return hdr


def copy_on(port, hdr, length, status=0, ptp_seq=0):
    hdr = dict(hdr)
    hdr["PATH"] = port if hdr["HSR"] else 0
    return Frame(port, hdr, length, status, ptp_seq)


def logical_frames(rng, count, sources=SOURCES):
    seq = {s: rng.randrange(65536) for s in sources}
    out = []
    for _ in range(count):
        src = rng.choice(sources)
        seq[src] = (seq[src] + 1) & 0xFFFF
        pick = rng.random()
        vlan = rng.choice([None, None, rng.randrange(8)])
        ptp = None
        sup = False
        if pick < 0.45:
            da = GOOSE
        elif pick < 0.55:
            da = NODE
        elif pick < 0.6:
            da = HOST_ADDR
        elif pick < 0.7:
            da = OTHER
        elif pick < 0.85:
            da = PTP_MC
            ptp = (rng.choice([0, 8, 11]), rng.randrange(4), rng.random() < 0.5)
        else:
            da = SUP_MC
            sup = True
        length = rng.choice([60, 64, rng.randrange(60, 200), rng.randrange(60, 200), rng.randrange(200, 1518)])
        # mostly the true LSDU size, sometimes one that states a longer or a shorter frame
        size = max(length, 60) - (18 if vlan is not None else 14)
        wrong = rng.random()
        if wrong < 0.03:
            size = max(0, size - rng.choice([3, 64]))
        elif wrong < 0.06:
            size += 40
        out.append((ring_hdr(src, seq[src], da, vlan, ptp, sup, size=size), length, rng.randrange(65536)))
    return out


def local_frame(rng, port, cfg):
    pick = rng.random()
    if pick < 0.3:
        hdr = ring_hdr(rng.choice(SOURCES), 0, GOOSE, hsr=False)
    elif pick < 0.55:
        hdr = ring_hdr(rng.choice(SOURCES), 0, fm.MAC_PDELAY, ptp=(2, 0, False), hsr=False)
    elif pick < 0.8:
        # an own frame that outgrows its LSDU size is removed, never counted as a length error
        hdr = ring_hdr(cfg.own_mac, rng.randrange(65536), GOOSE, size=rng.choice([0, 46]))
    else:
        hdr = ring_hdr(rng.choice(SOURCES), rng.randrange(65536), GOOSE)
        return copy_on(port, hdr, rng.randrange(14, 32), rng.choice([0, 2]))
    return copy_on(port, hdr, rng.randrange(60, 120), 0, rng.randrange(65536))


def send_pairs(bench, frames, corrupt=0.1, missing=0.05, locals_rate=0.1, skew_gap=(0, 12)):
    rng = bench.rng
    for hdr, length, ptp_seq in frames:
        for port in (0, 1):
            if rng.random() < locals_rate:
                bench.send_ring(local_frame(rng, port, bench.cfg), gap=rng.randint(5, 8))
            if rng.random() < missing:
                continue
            status = STAT_FCS if rng.random() < corrupt else 0
            bench.send_ring(copy_on(port, hdr, length, status, ptp_seq), gap=rng.randint(*skew_gap) + 5)


def check_once(bench, frames, exactly=True):
    count = bench.deliveries()
    for key, value in count.items():
        bench.check(value <= 1, "%s delivered %d times" % (key, value))
    if not exactly:
        return
    for port in (0, 1):
        for frame in bench.frames[port]:
            hdr = frame.hdr
            if frame.kind != "lookup" or hdr["SUP"]:
                continue
            if not (fm.multicast(hdr["DA"]) or frame.cfg.to_node(hdr["DA"])):
                continue
            key = (hdr["SA"], hdr["SEQ"])
            intact = [f for p in (0, 1) for f in bench.frames[p]
                      if (f.hdr["SA"], f.hdr["SEQ"]) == key and f.status == 0 and not f.cut and f.kind == "lookup"
                      and not length_error(f)]
            if intact:
                bench.check(count.get(key, 0) == 1, "%s intact on a path but delivered %d times" % (key, count.get(key, 0)))


def node_cfg():
    cfg = fm.Config(NODE)
    cfg.host_addr = [(True, HOST_ADDR), (False, 0), (False, 0), (False, 0)]
    cfg.pcp_map = [0x00FAC688, 0x05FAC688, 0x03000000, 0x00FAC688]
    cfg.ptp_class = 6
    cfg.sup_class = 5
    return cfg


@cocotb.test()
async def test_ring_traffic(dut):
    """Random HSR traffic on both rings, corrupted copies, local frames, exactly-once delivery."""
    bench = FwdBench(dut, seed=101)
    bench.set_cfg(node_cfg())
    await bench.start()
    frames = logical_frames(bench.rng, 160)
    send_pairs(bench, frames)
    await bench.drain()
    check_once(bench, frames)
    bench.finish(dut._log)


@cocotb.test()
async def test_ptp_copies(dut):
    """PTP frames on both rings: the host gets both, the interlink at most once."""
    bench = FwdBench(dut, seed=102)
    bench.set_cfg(node_cfg())
    await bench.start()
    rng = bench.rng
    frames = []
    for n in range(40):
        ptp = (rng.choice([0, 8, 1]), rng.randrange(3), rng.random() < 0.5)
        frames.append((ring_hdr(SOURCES[n % 2], 100 + n, PTP_MC, rng.choice([None, 7]), ptp), rng.choice([64, 90]), 5000 + n))
    # alternate equal start, A ahead and B ahead
    for n, (hdr, length, seq) in enumerate(frames):
        start = max(bench.next_free[0], bench.next_free[1])
        offset = [0, 3, -3][n % 3]
        bench.send_ring(copy_on(0, hdr, length, 0, seq), start=start + max(0, offset))
        bench.send_ring(copy_on(1, hdr, length, 0, seq), start=start + max(0, -offset))
    await bench.drain()
    for port in (0, 1):
        for frame in bench.frames[port]:
            bench.check(frame.decision["DEST"] & (1 << fm.PORT_HOST), "PTP copy on port %d not sent to the host" % port)
            bench.check(frame.decision["META"] == 1, "PTP copy without timestamp prefix")
    check_once(bench, frames)
    bench.finish(dut._log)


@cocotb.test()
async def test_interlink_mark(dut):
    """Interlink frames with foreign sources are marked and their returning copies stop."""
    bench = FwdBench(dut, seed=103)
    bench.set_cfg(node_cfg())
    await bench.start()
    rng = bench.rng
    foreign = [0x02CD00000000 + n for n in range(1, 4)]
    il_frames = []
    for n in range(30):
        hdr = make_hdr(DA=GOOSE, SA=rng.choice(foreign), ETYPE=0x88B8)
        if n % 5 == 1:
            hdr.update(VLAN=1, PCP=rng.randrange(8))
        if n % 7 == 2:
            hdr.update(ETYPE=fm.ETYPE_PTP, PTP=1, PTP_TYPE=0, PTP_DOMAIN=0, TWO_STEP=1)
        status = 8 if n % 11 == 3 else 0
        length = rng.choice([14, 60, 100, 300]) if n % 13 != 4 else 12
        if length < 14:
            hdr["SHORT"] = 1
        il_frames.append(bench.send_il(Frame(fm.PORT_IL, hdr, length, status, rng.randrange(65536)), stretch=rng.choice([1.0, 1.5, 2.0])))
    await bench.drain()
    assert bench.takes, "no sequence number was taken"
    # the tagged copies come back around the ring on both ports
    returning = []
    for src, number in bench.takes:
        returning.append((ring_hdr(src, number, GOOSE), 100, 0))
    send_pairs(bench, returning, corrupt=0.0, missing=0.0, locals_rate=0.0)
    await bench.drain()
    for port in (0, 1):
        for frame in bench.frames[port]:
            if frame.kind != "lookup":
                continue
            bench.check(frame.decision["DEST"] & ((1 << fm.PORT_IL) | (1 << (1 - port))) == 0,
                        "returning copy %#x/%d delivered or forwarded" % (frame.hdr["SA"], frame.hdr["SEQ"]))
    bench.finish(dut._log)


@cocotb.test()
async def test_first_copy_corrupted(dut):
    """A's copy fails, B's copy arrives before, at and after A's end, short and long frames."""
    bench = FwdBench(dut, seed=104, verdict_delay=(3, 12))
    bench.set_cfg(node_cfg())
    await bench.start()
    frames = []
    seq = 2000
    for length in (60, 1518):
        beats = (length + 3) // 4
        for offset in (-beats // 2, -2, 0, 1, beats - 4, beats, beats + 3, beats + 20):
            for both_bad in (False, True):
                seq += 1
                hdr = ring_hdr(SOURCES[0], seq, GOOSE)
                start = max(bench.next_free) + 30
                start_a, start_b = (start, start + offset) if offset >= 0 else (start - offset, start)
                bench.send_ring(copy_on(0, hdr, length, STAT_FCS), start=start_a)
                bench.send_ring(copy_on(1, hdr, length, STAT_FCS if both_bad else 0), start=start_b)
                frames.append((hdr, length, 0))
                bench.next_free[0] = bench.next_free[1] = max(bench.next_free) + 10
    await bench.drain(limit=20000)
    check_once(bench, frames)
    count = bench.deliveries()
    for hdr, _, _ in frames:
        key = (hdr["SA"], hdr["SEQ"])
        good = any(f.status == 0 for p in (0, 1) for f in bench.frames[p] if (f.hdr["SA"], f.hdr["SEQ"]) == key)
        bench.check(count.get(key, 0) == int(good), "%s delivered %d times" % (key, count.get(key, 0)))
    held = sum(1 for p in (0, 1) for f in bench.frames[p] if f.decision and f.decision["HOLD"])
    dut._log.info("%d held copies", held)
    bench.check(held > 0, "no copy was held")
    bench.finish(dut._log)


@cocotb.test()
async def test_runt_after_lookup(dut):
    """Runts long enough to be looked up: never sent on, never counted by their verdict."""
    bench = FwdBench(dut, seed=110, verdict_delay=(3, 12))
    bench.set_cfg(node_cfg())
    await bench.start()
    rng = bench.rng
    frames = []
    seq = 3000
    for n in range(40):
        seq += 1
        hdr = ring_hdr(SOURCES[n % 3], seq, GOOSE if n % 4 else NODE)
        runt_port = n % 2
        start = max(bench.next_free) + 20
        case = n % 4
        if case == 0:
            # runt alone
            bench.send_ring(copy_on(runt_port, hdr, rng.randint(32, 59), STAT_RUNT), start=start)
        elif case == 1:
            # the runt waits on a long intact copy of the other port, which is delivered
            bench.send_ring(copy_on(1 - runt_port, hdr, 1200, 0), start=start)
            bench.send_ring(copy_on(runt_port, hdr, rng.randint(32, 59), STAT_RUNT), start=start + 30)
        elif case == 2:
            # an intact copy after the runt is new and delivered
            bench.send_ring(copy_on(runt_port, hdr, rng.randint(32, 59), STAT_RUNT), start=start)
            bench.send_ring(copy_on(1 - runt_port, hdr, 64, 0), start=start + 40)
        else:
            # a runt that ended bad in the FCS too, then an intact copy on the same port
            bench.send_ring(copy_on(runt_port, hdr, rng.randint(32, 59), STAT_RUNT | STAT_FCS), start=start)
            bench.send_ring(copy_on(runt_port, hdr, 100, 0), start=start + 40)
        frames.append((hdr, 64, 0))
        bench.next_free[0] = bench.next_free[1] = max(bench.next_free) + 10
    await bench.drain(limit=40000)
    check_once(bench, frames)
    for port in (0, 1):
        for frame in bench.frames[port]:
            if frame.status & STAT_RUNT and frame.decision is not None:
                ended = frame.end_cycle <= frame.decision_cycle - 2
                bench.check(not ended or frame.decision["DEST"] == 0,
                            "runt %d on port %d sent to %#x" % (frame.hdr["SEQ"], port, frame.decision["DEST"]))
    held = sum(1 for p in (0, 1) for f in bench.frames[p] if f.verdict and f.verdict["code"] == fm.VD_DEFER)
    bench.check(held > 0, "no runt waited on the other copy")
    bench.finish(dut._log)


@cocotb.test()
async def test_same_cycle(dut):
    """Both copies end their headers in one cycle, also with A and B one number apart."""
    bench = FwdBench(dut, seed=105, verdict_delay=(3, 8), ready_rate=1.0)
    bench.set_cfg(node_cfg())
    await bench.start()
    rng = bench.rng
    frames = []
    seq = 65500  # the numbers wrap during the test
    for n in range(60):
        seq = (seq + 1) & 0xFFFF
        hdr_a = ring_hdr(SOURCES[1], seq, GOOSE)
        if n % 3 == 2:
            # B carries the next number of the same source in the same cycle
            hdr_b = ring_hdr(SOURCES[1], (seq + 1) & 0xFFFF, GOOSE)
            seq = (seq + 1) & 0xFFFF
        else:
            hdr_b = hdr_a
        start = max(bench.next_free)
        bad = rng.random() < 0.2
        bench.send_ring(copy_on(0, hdr_a, 64, STAT_FCS if bad else 0), start=start)
        bench.send_ring(copy_on(1, hdr_b, 64, 0), start=start)
        frames.append((hdr_a, 64, 0))
        if hdr_b is not hdr_a:
            frames.append((hdr_b, 64, 0))
    await bench.drain()
    check_once(bench, frames)
    bench.finish(dut._log)


@cocotb.test()
async def test_host_frames(dut):
    """Raw and redundant host frames with every mask, some ports disabled, bad frames."""
    bench = FwdBench(dut, seed=106)
    cfg = node_cfg()
    cfg.port_enable = 0b1011
    bench.set_cfg(cfg)
    await bench.start()
    rng = bench.rng
    for n in range(48):
        side = {"mask": n % 16, "class": rng.randrange(8), "redundant": int(n % 3 == 0), "ts_request": rng.randrange(2), "tag": rng.randrange(256)}
        hdr = make_hdr(SA=rng.choice(SOURCES))
        status = 8 if n % 10 == 9 else 0
        bench.send_host(Frame(fm.PORT_HOST, hdr, rng.choice([1, 14, 60, 200]), status), side)
    # the enables change halfway
    cfg = cfg.copy()
    cfg.port_enable = 0b1110
    bench.schedule_cfg((bench.next_free[fm.PORT_HOST] + bench.cycle) // 2, cfg)
    await bench.drain()
    bench.finish(dut._log)


@cocotb.test()
async def test_config_changes(dut):
    """Forwarding registers rewritten while traffic flows; each frame uses one value of each."""
    bench = FwdBench(dut, seed=107)
    bench.set_cfg(node_cfg())
    await bench.start()
    rng = bench.rng
    frames = logical_frames(rng, 120)
    send_pairs(bench, frames, corrupt=0.05)
    il = []
    for n in range(20):
        hdr = make_hdr(DA=GOOSE, SA=SOURCES[n % 3], VLAN=1, PCP=n % 8, ETYPE=0x0800)
        il.append(bench.send_il(Frame(fm.PORT_IL, hdr, 80)))
    cycle = bench.cycle
    cfg = bench.cfg
    for _ in range(60):
        cycle += rng.randint(20, 120)
        cfg = cfg.copy()
        change = rng.randrange(5)
        if change == 0:
            cfg.own_mac = rng.choice([NODE, SOURCES[0], SOURCES[2]])
        elif change == 1:
            cfg.host_addr = [(rng.random() < 0.5, rng.choice([HOST_ADDR, GOOSE, OTHER]))] + cfg.host_addr[1:]
        elif change == 2:
            cfg.pcp_map = [rng.randrange(1 << 27) for _ in range(4)]
        elif change == 3:
            cfg.ptp_class, cfg.sup_class = rng.randrange(8), rng.randrange(8)
        else:
            cfg.port_enable = rng.choice([0xF, 0xB, 0xD, 0xE, 0x7])
        bench.schedule_cfg(cycle, cfg)
    await bench.drain()
    check_once(bench, frames, exactly=False)
    bench.finish(dut._log)


@cocotb.test()
async def test_backpressure(dut):
    """Slow lookups, late verdicts, tail-dropped interlink copies and a slow MARK queue."""
    bench = FwdBench(dut, seed=108, verdict_delay=(6, 12), ready_rate=0.3, drop_rate=0.25, mark_ready=0.3,
                     cut_rate=0.1)
    bench.set_cfg(node_cfg())
    await bench.start()
    frames = logical_frames(bench.rng, 100)
    send_pairs(bench, frames, corrupt=0.1)
    for n in range(15):
        bench.send_il(Frame(fm.PORT_IL, make_hdr(DA=GOOSE, SA=SOURCES[n % 4]), 64))
    await bench.drain(limit=20000)
    check_once(bench, frames, exactly=False)
    bench.finish(dut._log)


@cocotb.test()
async def test_len_from_lsdu(dut):
    """LEN of ring decisions from the LSDU size, and the fate and count of frames longer than stated."""
    bench = FwdBench(dut, seed=111, verdict_delay=(3, 6))
    bench.set_cfg(node_cfg())
    await bench.start()
    seq = 4000
    for max_len in (1528, 700):
        bench.max_len = max_len
        bench.drive_cfg()
        for vlan in (None, 3):
            extra = 18 if vlan is not None else 14
            for length in (100, 300, 1000, 1518):
                exact = length - extra
                # the most the LSDU size can state with one cell fewer than the frame needs
                short = 44 + 64 * (cells(length) - 2) - extra
                sizes = [exact, short, short + 1, exact - 1, exact + 300, 0, 5, 6, max_len - 4 - extra,
                         max_len - 3 - extra, 4095]
                for size in sizes:
                    seq += 1
                    port = seq % 2
                    hdr = ring_hdr(SOURCES[seq % 3], seq, GOOSE, vlan=vlan, size=size)
                    bench.send_ring(copy_on(port, hdr, length), gap=20)
        await bench.drain(limit=20000)
    frames = [f for p in (0, 1) for f in bench.frames[p]]
    long = [f for f in frames if length_error(f)]
    for frame in long:
        bench.check(frame.fate == 0, "seq %d of %d bytes with LSDU size %d not failed" % (
            frame.hdr["SEQ"], frame.length, frame.hdr["SIZE"]))
    stated = [f for f in frames if f.decision and f.decision["LEN"] not in (0, f.length)]
    bench.check(len(long) >= 20 and len(stated) > len(long), "too few stated lengths: %d, %d too long" % (
        len(stated), len(long)))
    bench.check(sum(bench.length_errors) == len(long), "%d length errors for %d long frames" % (
        sum(bench.length_errors), len(long)))
    bench.finish(dut._log)


@cocotb.test()
async def test_max_len_writes_inside_frames(dut):
    """MAX_LEN moved between 1,528 and 700 at random offsets inside back-to-back ring frames.

    Each frame must be judged with the value its MAC took at the first beat: the
    stated length against it, and LEN of a frame with no stated length that is
    still arriving at its decision is that value less 4. Late verdicts put many
    decisions after the next frame's first beat has brought another value."""
    bench = FwdBench(dut, seed=171, verdict_delay=(3, 40))
    bench.set_cfg(node_cfg())
    await bench.start()
    values = (1528, 700)
    start = bench.cycle + 20
    cycle = start
    writes = 0
    while cycle < start + 40000:
        cycle += bench.rng.randint(5, 160)
        bench.schedule_max_len(cycle, values[writes % 2 == 0])
        writes += 1
    seq = 7000
    while bench.next_free[0] < start + 39000 or bench.next_free[1] < start + 39000:
        seq += 1
        port = bench.rng.randrange(2)
        length = bench.rng.choice([64, 200, 600, 690])
        # stated exactly, stated above 696 (a frame shorter than stated), or not at all
        size = bench.rng.choice([length - 14, 750 - 14, 0])
        hdr = ring_hdr(SOURCES[seq % 6], seq, GOOSE, size=size)
        bench.send_ring(copy_on(port, hdr, length), start=max(bench.next_free[port], start),
                        gap=bench.rng.choice([8, 20, 40]))
    await bench.drain(limit=60000)
    frames = [f for p in (0, 1) for f in bench.frames[p]]
    small = [f for f in frames if f.max_len == 700]
    both = [f for f in frames if f.decision and f.hdr["SIZE"] == 736]
    stated = [f for f in both if f.decision["LEN"] == 750]
    arriving = [f for f in frames if f.decision and f.decision["LEN"] == 696]
    bench.check(len(small) > 50 and len(frames) - len(small) > 50, "values not both used: %d of %d frames at 700" % (
        len(small), len(frames)))
    bench.check(len(stated) > 10 and len(both) - len(stated) > 10, "stated length 750 judged both ways too rarely")
    bench.check(len(arriving) > 10, "too few decisions inside frames with no stated length at 700")
    # no frame here is longer than stated, and a LEN from MAX_LEN is no stated length
    bench.check(bench.length_errors == [0, 0], "length errors %s" % bench.length_errors)
    bench.check(all(f.fate == 1 for f in frames if f.kind == "lookup" and f.fate is not None),
                "a frame failed its fate")
    bench.finish(dut._log)


def lsdu_for(variant, length):
    """LSDU size of an untagged frame of this length, for each relation to its stated length."""
    exact = length - 14
    return {
        "cell": 44 + 64 * (cells(length) - 2) - 14,  # one cell fewer than the frame needs
        "bytes": exact - 3,                            # three bytes short, same cells
        "shorter": exact + 40,
        "exact": exact,
        "zero": 0,
        "above": 4095,
    }[variant]


@cocotb.test()
async def test_length_error_timing(dut):
    """A frame one cell or three bytes longer than stated, one shorter, and one with no stated
    length (LSDU size 0 or above MAX_LEN - 4), decided from 30 cycles before its end to 30
    after. LEN, fate and LENGTH_ERROR follow the length alone. A long frame fails even when
    the switch reports no cut, because all its copies were bypassed or dropped."""
    bench = FwdBench(dut, seed=112, ready_rate=1.0)
    bench.set_cfg(node_cfg())
    await bench.start()
    length = 300
    assert cells(length - 3) == cells(length) and cells(lsdu_for("cell", length) + 14) == cells(length) - 1
    seq = 7000
    cases = []
    for variant in ("cell", "bytes", "shorter", "exact", "zero", "above"):
        for offset in (-30, -3, -2, -1, 0, 1, 2, 3, 30):
            for unbuffered in (False, True):
                seq += 1
                port = seq % 2
                hdr = ring_hdr(SOURCES[seq % 5], seq, GOOSE, size=lsdu_for(variant, length))
                frame = copy_on(port, hdr, length)
                frame.unbuffered = unbuffered
                bench.send_ring(frame, start=max(bench.next_free) + 40)
                # the decision is registered two cycles after the verdict
                frame.verdict_at = frame.end_cycle + offset - 2
                cases.append((variant, offset, frame))
    await bench.drain(limit=20000)

    errors = 0
    timing = set()
    for variant, offset, frame in cases:
        what = "%s, decision %+d cycles from the end" % (variant, offset)
        long = variant in ("cell", "bytes")
        errors += long
        if frame.decision is None or frame.fate is None:
            bench.check(False, "%s: not decided or no fate" % what)
            continue
        delta = frame.decision_cycle - frame.end_cycle
        timing.add((delta > 0) - (delta < 0))
        stated = {"zero": 0, "above": 0}.get(variant, lsdu_for(variant, length) + 14)
        want_len = stated if stated else (length if frame.end_cycle <= frame.decision_cycle - 2 else
                                          frame.max_len - 4)
        bench.check(frame.decision["LEN"] == want_len, "%s: LEN %d, want %d" % (what, frame.decision["LEN"], want_len))
        bench.check(frame.fate == int(not long), "%s: fate %d" % (what, frame.fate))
        bench.check(frame.decision["DEST"] & (1 << fm.PORT_IL), "%s: no interlink copy" % what)
    bench.check(timing == {-1, 0, 1}, "decisions only on sides %s of the end" % sorted(timing))
    bench.check(bench.length_errors[0] + bench.length_errors[1] == errors, "length errors %s, want %d" % (
        bench.length_errors, errors))
    bench.finish(dut._log)


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset while frames and lookups are in flight, then a header in the first cycle after it."""
    bench = FwdBench(dut, seed=109)
    bench.set_cfg(node_cfg())
    await bench.start()
    send_pairs(bench, logical_frames(bench.rng, 30))
    for _ in range(300):
        await RisingEdge(dut.clk)
    frames = logical_frames(bench.rng, 20)

    def first_cycle():
        # a ring header and an interlink header in the first cycle after reset
        hdr, _, seq = frames[0]
        bench.send_ring(copy_on(0, hdr, 32, 0, seq), start=bench.cycle - 7)
        bench.send_il(Frame(fm.PORT_IL, make_hdr(DA=GOOSE, SA=SOURCES[0]), 14), start=bench.cycle - 3)

    await bench.reset(after=first_cycle)
    send_pairs(bench, frames[1:])
    await bench.drain()
    first = bench.frames[0][0]
    bench.check(first.decision is not None and first.hdr_cycle == bench.frames[fm.PORT_IL][0].hdr_cycle, "first frames after reset")
    bench.finish(dut._log)
