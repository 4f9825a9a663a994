# =============================================================================
# test_pdelay.py : peer-delay responder and initiator against the reference
# =============================================================================
import os
import random

import cocotb
from cocotb.triggers import FallingEdge

from pdelay_bench import (CLOCK_ID, MASK64, OWN_MAC, PEER_CLOCK, PORT_NUMBER, PdelayBench,
                          decode, message_fields, ptp_frame)
from pdelay_ref import NS_PER_SEC, PdelayModel, signed

UNITS_PER_NS = 1 << 16
UNITS_PER_SEC = NS_PER_SEC << 16
ARITHMETIC_WAIT = 400
BUILD_DIR = os.environ.get("TM_BUILD_DIR")


def fields_of(units):
    """Whole-nanosecond timestamp field and the fraction left over."""
    return (units // UNITS_PER_SEC, (units % UNITS_PER_SEC) >> 16), units & 0xFFFF


def check_common(row, frame, msg_type, domain, sdo, seq, log_interval):
    assert row["eth.dst"] == 0x0180C200000E, "destination %x" % row["eth.dst"]
    assert row["eth.src"] == OWN_MAC
    assert row["eth.type"] == 0x88F7
    assert len(frame.data) == 68, "frame of %d bytes" % len(frame.data)
    assert row["messagetype"] == msg_type
    assert row["majorsdoid"] == sdo
    assert row["versionptp"] == 2 and row["minorversionptp"] == 0
    assert row["messagelength"] == 54
    assert row["domainnumber"] == domain
    assert row["minorsdoid"] == 0 and row["messagetypespecific"] == 0
    assert row["clockidentity"] == CLOCK_ID and row["sourceportid"] == PORT_NUMBER
    assert row["sequenceid"] == seq
    assert row["controlfield"] == 5
    assert (row["logmessageperiod"] & 0xFF) == (log_interval & 0xFF)


# -----------------------------------------------------------------------------
# Responder
# -----------------------------------------------------------------------------
async def answer_request(bench, seq, two_step, rng, vlan=None, domain=3, sdo=1):
    """One request in, its answer out and checked field by field."""
    req_corr = rng.randrange(-(1 << 40), 1 << 40)
    t2_units = rng.randrange(5 * UNITS_PER_SEC, 50 * UNITS_PER_SEC)
    t2_sec, t2_ns = t2_units // UNITS_PER_SEC, (t2_units % UNITS_PER_SEC) >> 16
    # put t2 just below a second boundary now and then, so t3 carries
    if rng.random() < 0.3:
        t2_ns = NS_PER_SEC - rng.randrange(1, 3000)
    req_raw = rng.getrandbits(64)
    requester = (rng.getrandbits(64), rng.randrange(1, 3))
    request = ptp_frame(2, seq, corr=req_corr, domain=domain, sdo=sdo, source=requester,
                        log_interval=rng.randrange(256), vlan=vlan)
    await bench.rx(request, stamp=(t2_sec, t2_ns, rng.getrandbits(16)), raw=req_raw)

    resp = await bench.next_frame()
    turnaround = rng.randrange(200 << 16, 40000 << 16)
    egress_raw = (req_raw + turnaround) & MASK64
    frames = [resp]
    if two_step:
        assert resp.ts_req and not resp.edit and resp.tag >> 7 == 1, "two-step response sideband"
        await bench.report(resp.tag, egress_raw)
        follow = await bench.next_frame()
        assert not follow.ts_req and not follow.edit
        frames.append(follow)
        wire = [resp.data, follow.data]
    else:
        assert resp.edit and not resp.ts_req, "one-step response sideband"
        # the egress editor adds the free-running egress time to the correction
        sent = int.from_bytes(resp.data[22:30], "big")
        edited = (sent + egress_raw) & MASK64
        wire = [resp.data[:22] + edited.to_bytes(8, "big") + resp.data[30:]]
    rows = decode(wire, BUILD_DIR)

    row = rows[0]
    check_common(row, resp, 3, domain, sdo, seq, 0x7F)
    assert row["pdrs.requestingportidentity"] == requester[0]
    assert row["pdrs.requestingsourceportid"] == requester[1]
    if two_step:
        assert row["flags"] == 0x0200
        assert row["correction"] == 0
        assert (row["pdrs.requestreceipttimestamp.seconds"],
                row["pdrs.requestreceipttimestamp.nanoseconds"]) == (t2_sec, t2_ns)
        t3_units = ((t2_sec * NS_PER_SEC + t2_ns) << 16) + turnaround
        (t3_sec, t3_ns), t3_frac = fields_of(t3_units)
        fu = rows[1]
        check_common(fu, follow, 0xA, domain, sdo, seq, 0x7F)
        assert fu["flags"] == 0
        assert fu["correction"] == req_corr + t3_frac, "follow-up correction"
        assert (fu["pdfu.responseorigintimestamp.seconds"],
                fu["pdfu.responseorigintimestamp.nanoseconds"]) == (t3_sec, t3_ns), "t3"
        assert fu["pdfu.requestingportidentity"] == requester[0]
        assert fu["pdfu.requestingsourceportid"] == requester[1]
        assert follow.data[58:68] == resp.data[58:68]
    else:
        assert row["flags"] == 0
        assert row["correction"] == req_corr + turnaround, "one-step turnaround"
        assert (row["pdrs.requestreceipttimestamp.seconds"],
                row["pdrs.requestreceipttimestamp.nanoseconds"]) == (0, 0)
    for frame in frames:
        assert frame.data[30:34] == bytes(4), "reserved bytes"


@cocotb.test()
async def test_responder_two_step(dut):
    """Two-step answers: every field, t2, t3 and its fraction, counts."""
    bench = PdelayBench(dut, seed=11)
    await bench.start()
    bench.apply_cfg(resp_enable=1)
    rng = random.Random(21)
    for n in range(12):
        await answer_request(bench, rng.getrandbits(16), True, rng, vlan=(5 if n % 3 == 0 else None),
                             domain=rng.randrange(256), sdo=rng.randrange(16))
        await bench.cycles(5)
        assert int(dut.resp_pending.value) == 0
    assert bench.counts["answered"] == 12 and bench.counts["busy"] == 0
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_responder_one_step(dut):
    """One-step answers: the correction after the egress edit is the turnaround."""
    bench = PdelayBench(dut, seed=12)
    await bench.start()
    bench.apply_cfg(resp_enable=1, resp_one_step=1)
    rng = random.Random(22)
    for n in range(12):
        await answer_request(bench, rng.getrandbits(16), False, rng, vlan=(7 if n % 4 == 1 else None),
                             domain=rng.randrange(256), sdo=rng.randrange(16))
        await bench.cycles(3)
    assert bench.counts["answered"] == 12 and bench.counts["busy"] == 0
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_responder_busy_and_ignored(dut):
    """A request while one is outstanding is dropped as busy; frames that are
    not good peer-delay requests are ignored."""
    bench = PdelayBench(dut, seed=13)
    await bench.start()
    bench.apply_cfg(resp_enable=1)
    rng = random.Random(23)

    request = ptp_frame(2, 100, source=(PEER_CLOCK, 1))
    bench.ready_prob = 0.0
    await bench.rx(request, stamp=(7, 5000, 0), raw=1000 << 16)
    await bench.cycles(4)
    assert int(dut.resp_pending.value) == 1
    assert bench.counts["answered"] == 1, "answered counts when the request ends"
    assert bench.frames.empty() and not bench._in_frame
    bench.ready_prob = 0.5
    await bench.rx(ptp_frame(2, 101), stamp=(7, 9000, 0), raw=2000 << 16)
    resp = await bench.next_frame()
    assert resp.seq == 100
    await bench.rx(ptp_frame(2, 102), stamp=(7, 9500, 0), raw=2500 << 16)
    await bench.report(resp.tag, 5000 << 16)
    follow = await bench.next_frame()
    assert follow.seq == 100 and follow.msg_type == 0xA
    await bench.cycles(5)
    assert bench.counts["busy"] == 2 and bench.counts["answered"] == 1
    assert int(dut.resp_pending.value) == 0

    # a report with a stale tag is not taken for a new response
    await bench.rx(ptp_frame(2, 300), stamp=(8, 0, 0), raw=0)
    resp = await bench.next_frame()
    await bench.report(resp.tag ^ 0x01, 123 << 16)
    await bench.no_frame(200)
    await bench.report(resp.tag, 777 << 16)
    follow = await bench.next_frame()
    assert int.from_bytes(follow.data[54:58], "big") == 777 and follow.seq == 300

    ignored = [
        (ptp_frame(2, 1), 0x01),                      # bad FCS
        (ptp_frame(2, 2), 0x10),                      # cut short
        (ptp_frame(2, 3, hsr=True), 0),               # HSR tag
        (ptp_frame(2, 4, da=0x011B19000000), 0),      # other address
        (ptp_frame(2, 5, version=1), 0),              # versionPTP 1
        (ptp_frame(2, 6, ether_type=0x0800), 0),      # other EtherType
        (ptp_frame(0, 7), 0),                         # Sync
        (ptp_frame(2, 8)[:60], 0),                    # message cut at 46 bytes
    ]
    for data, status in ignored:
        await bench.rx(data, stamp=(9, 0, 0), raw=rng.getrandbits(64), status=status)
        await bench.cycles(3)
    await bench.no_frame(100)
    assert bench.counts["answered"] == 2 and bench.counts["busy"] == 2

    # disabled: no answer and no count
    bench.apply_cfg(resp_enable=0)
    await bench.rx(ptp_frame(2, 9), stamp=(9, 0, 0), raw=5)
    await bench.no_frame(100)
    assert bench.counts["answered"] == 2 and bench.counts["busy"] == 2
    assert not bench.errors, bench.errors


# -----------------------------------------------------------------------------
# Initiator
# -----------------------------------------------------------------------------
class Peer:
    """The neighbour port: its own clock at a rate ratio to ours, a link delay
    and a turnaround. Stamps are made up in units of 2^-16 ns."""

    def __init__(self, rng, ratio_ppm=40.0, delay_ns=350.0, two_step=True):
        self.rng = rng
        self.ratio = 1.0 + ratio_ppm * 1e-6
        self.delay = int(delay_ns * UNITS_PER_NS)
        self.two_step = two_step
        self.offset = rng.randrange(1000, 100000) * UNITS_PER_SEC
        self.requester = (CLOCK_ID, PORT_NUMBER)
        self.seq_offset = 0
        self.second_shift = 0
        self.t3_seconds_extra = 0

    def peer_time(self, ours):
        return self.offset + int(ours * self.ratio)

    def answer(self, seq, t1):
        """Messages of one answer with the t4 of the response."""
        arrive = t1 + self.delay
        t2 = self.peer_time(arrive)
        turnaround = self.rng.randrange(2000, 60000) * UNITS_PER_NS + self.rng.getrandbits(16)
        t3 = t2 + turnaround + self.second_shift
        t4 = arrive + int(turnaround / self.ratio) + self.delay
        seq = (seq + self.seq_offset) & 0xFFFF
        if self.two_step:
            (t2_sec, t2_ns), _ = fields_of(t2)
            (t3_sec, t3_ns), t3_frac = fields_of(t3)
            resp_corr = self.rng.randrange(-300, 300) << 16
            resp = ptp_frame(3, seq, corr=resp_corr, two_step=True, stamp=(t2_sec, t2_ns),
                             requester=self.requester)
            fu = ptp_frame(0xA, seq, corr=t3_frac - resp_corr,
                           stamp=(t3_sec + self.t3_seconds_extra, t3_ns), requester=self.requester)
            return [(resp, t4), (fu, t4 + self.rng.randrange(1000, 5000) * UNITS_PER_NS)]
        resp = ptp_frame(3, seq, corr=turnaround, stamp=(0, 0), requester=self.requester)
        return [(resp, t4)]


class InitiatorRun:
    def __init__(self, bench, rng, interval=1500):
        self.bench = bench
        self.rng = rng
        self.model = PdelayModel(CLOCK_ID, PORT_NUMBER)
        self.interval = interval
        self.t1 = rng.getrandbits(64)
        self.checked = 0

    def cfg(self):
        return self.bench.cfg

    async def enable(self, **cfg):
        self.bench.apply_cfg(init_enable=1, interval=self.interval, **cfg)
        self.model.enable()

    async def exchange(self, peer, answer=True, extra=None, restart_in_arithmetic=False,
                       restart_after=False, disable_after=False):
        """One request out, its report, the peer's messages in. The registers
        are compared after the request (samples entered) and once the
        exchange's arithmetic has ended (nothing entered yet)."""
        bench = self.bench
        req = await bench.next_frame()
        assert req.msg_type == 2 and req.ts_req and not req.edit
        seq = self.model.request_sent(self.cfg())
        assert req.seq == seq, "sequenceId %d, expected %d" % (req.seq, seq)
        assert req.tag == (seq & 0x7F), "request tag"
        await bench.cycles(ARITHMETIC_WAIT)
        self.compare()
        self.t1 = (self.t1 + 125_000_000 * UNITS_PER_NS + self.rng.getrandbits(20)) & MASK64
        await bench.report(req.tag, self.t1, delay=2)
        self.model.report(req.tag & 0x7F, self.t1, self.cfg())
        messages = (peer.answer(seq, self.t1) if answer else []) + (extra or [])
        for data, raw in messages:
            await bench.rx(data, stamp=(1, 2, 3), raw=raw)
            fields = message_fields(data)
            fields["raw"] = raw & MASK64
            self.model.received(fields, self.cfg())
        if restart_in_arithmetic:
            for _ in range(20):
                if int(bench.dut.u_math.busy.value):
                    break
                await bench.cycles(1)
            assert int(bench.dut.u_math.busy.value) == 1, "arithmetic not running"
            await bench.pulse_restart()
            self.model.restart()
        if answer:
            await bench.cycles(ARITHMETIC_WAIT)
            self.compare()
        if restart_after:
            await bench.pulse_restart()
            self.model.restart()
        if disable_after:
            bench.apply_cfg(init_enable=0)
            self.model.disable()
        return req

    def summary(self):
        self.bench.dut._log.info("%d exchanges checked, reference counts %s", self.checked,
                                 self.model.counts)

    def compare(self):
        bench = self.bench
        got = bench.outputs()
        want = {
            "link_delay": self.model.link_delay & 0xFFFFFFFF,
            "nrr": self.model.nrr & 0xFFFFFFFF,
            "delay_valid": int(self.model.delay.valid),
            "nrr_valid": int(self.model.ratio.valid),
        }
        assert got == want, "registers %s, reference %s" % (got, want)
        for name in ("lost", "double", "bound", "restart"):
            assert bench.counts[name] == self.model.counts[name], \
                "%s count %d, reference %d" % (name, bench.counts[name], self.model.counts[name])
        assert not bench.errors, bench.errors
        self.checked += 1


@cocotb.test()
async def test_initiator_two_step_depths(dut):
    """Two-step neighbour: NRR and delay against the reference for several depths."""
    bench = PdelayBench(dut, seed=31)
    await bench.start()
    for depth, ppm in ((0, 40.0), (3, -75.0), (8, 120.0), (15, 5.0)):
        await bench.reset()
        bench.apply_cfg(init_enable=0, avg_depth=depth)
        bench.counts = {name: 0 for name in bench.counts}
        run = InitiatorRun(bench, random.Random(depth))
        peer = Peer(run.rng, ratio_ppm=ppm, delay_ns=run.rng.randrange(50, 900))
        await bench.cycles(2)
        await run.enable()
        for _ in range(10):
            await run.exchange(peer)
        await run.exchange(peer, answer=False)
        run.summary()
        assert run.model.ratio.valid and run.model.delay.valid
        dut._log.info("depth %d: delay %d, nrr %d", depth, run.model.link_delay, run.model.nrr)


@cocotb.test()
async def test_initiator_one_step(dut):
    """One-step neighbour after two-step ones: the delay uses the last ratio."""
    bench = PdelayBench(dut, seed=32)
    await bench.start()
    bench.apply_cfg(avg_depth=2)
    run = InitiatorRun(bench, random.Random(5))
    peer = Peer(run.rng, ratio_ppm=-60.0, delay_ns=420)
    await run.enable()
    for _ in range(4):
        await run.exchange(peer)
    peer.two_step = False
    for _ in range(6):
        await run.exchange(peer)
    await run.exchange(peer, answer=False)
    run.summary()
    assert run.model.ratio.valid and run.model.nrr != 0


@cocotb.test()
async def test_initiator_timing(dut):
    """First request one interval after the enable, then one every interval;
    the request's own fields."""
    bench = PdelayBench(dut, seed=33, ready_prob=1.0)
    await bench.start()
    bench.apply_cfg(domain=4, sdo_id=1, log_interval=0xFE)
    await bench.cycles(3)
    enabled = bench.cycle
    bench.apply_cfg(init_enable=1, interval=900)
    starts = []
    for _ in range(4):
        frame = await bench.next_frame()
        starts.append(frame.cycle - 16)
    first = starts[0] - enabled
    assert 900 <= first <= 904, "first request %d cycles after the enable" % first
    gaps = [b - a for a, b in zip(starts, starts[1:])]
    assert gaps == [900, 900, 900], gaps
    rows = decode([f.data for f in bench.all_frames], BUILD_DIR)
    for n, (row, frame) in enumerate(zip(rows, bench.all_frames)):
        check_common(row, frame, 2, 4, 1, n, 0xFE)
        assert row["flags"] == 0 and row["correction"] == 0
        assert frame.data[48:68] == bytes(20), "originTimestamp and reserved bytes"
    # the third lost exchange in a row reaches the loss limit of 3
    assert bench.counts["lost"] == 3 and bench.counts["restart"] == 2


@cocotb.test()
async def test_initiator_lost_double_foreign(dut):
    """Lost, double and foreign answers, counted as the reference counts them."""
    bench = PdelayBench(dut, seed=34)
    await bench.start()
    bench.apply_cfg(avg_depth=1, loss_limit=0)
    run = InitiatorRun(bench, random.Random(7))
    peer = Peer(run.rng, ratio_ppm=25.0, delay_ns=600)
    await run.enable()
    for _ in range(3):
        await run.exchange(peer)

    # lost: no answer
    await run.exchange(peer, answer=False)
    # double response and double follow-up
    req = await run.exchange(peer)
    for kind in ("resp", "fu"):
        msgs = peer.answer(run.model.next_seq, run.t1 + (1 << 36))
        dup = msgs[0] if kind == "resp" else msgs[1]
        await run.exchange(peer, extra=[dup])
    # foreign: other port number, other clock, other sequenceId
    for change in ("port", "clock", "seq"):
        if change == "port":
            peer.requester = (CLOCK_ID, 2)
        elif change == "clock":
            peer.requester = (CLOCK_ID ^ 1, PORT_NUMBER)
        else:
            peer.seq_offset = 1
        await run.exchange(peer)
        peer.requester = (CLOCK_ID, PORT_NUMBER)
        peer.seq_offset = 0
    for _ in range(3):
        await run.exchange(peer)
    await run.exchange(peer, answer=False)
    run.summary()
    assert run.model.counts["lost"] == 4 and run.model.counts["double"] == 2
    assert req is not None


@cocotb.test()
async def test_initiator_lost_after_sample(dut):
    """A lost answer after completed exchanges enters nothing at the next
    request, while the link delay moves between exchanges."""
    bench = PdelayBench(dut, seed=41)
    await bench.start()
    bench.apply_cfg(avg_depth=2, loss_limit=0)
    run = InitiatorRun(bench, random.Random(41))
    peer = Peer(run.rng, ratio_ppm=-30.0, delay_ns=400)
    await run.enable()
    for _ in range(6):
        for _ in range(2):
            peer.delay = run.rng.randrange(100, 900) * UNITS_PER_NS
            await run.exchange(peer)
        await run.exchange(peer, answer=False)
    await run.exchange(peer)
    run.summary()
    assert run.model.counts["lost"] == 6 and run.model.delay.valid


@cocotb.test()
async def test_initiator_bounds(dut):
    """Delay and ratio outside their bounds and the seconds-difference limit."""
    bench = PdelayBench(dut, seed=35)
    await bench.start()
    bench.apply_cfg(avg_depth=0, max_delay=500 << 8, min_delay=(-16 << 8) & 0xFFFFFFFF)
    run = InitiatorRun(bench, random.Random(9))
    peer = Peer(run.rng, ratio_ppm=30.0, delay_ns=300)
    await run.enable()
    for _ in range(3):
        await run.exchange(peer)
    peer.delay = 700 * UNITS_PER_NS  # above the largest delay
    await run.exchange(peer)
    await run.exchange(peer)
    peer.delay = -40 * UNITS_PER_NS  # below the smallest
    await run.exchange(peer)
    peer.delay = 200 * UNITS_PER_NS
    await run.exchange(peer)
    peer.ratio = 1.0 + 350e-6  # ratio out of bounds
    await run.exchange(peer)
    await run.exchange(peer)
    peer.ratio = 1.0 - 100e-6
    await run.exchange(peer)
    # the neighbour's clock steps by 200 s: one ratio sample past the limit
    peer.offset += 200 * UNITS_PER_SEC
    await run.exchange(peer)
    await run.exchange(peer)
    # t3 and t2 fields 128 s apart: the delay sample fails
    peer.t3_seconds_extra = 128
    await run.exchange(peer)
    peer.t3_seconds_extra = 0
    await run.exchange(peer)
    await run.exchange(peer, answer=False)
    run.summary()
    assert run.model.counts["bound"] >= 8, run.model.counts


@cocotb.test()
async def test_initiator_restarts(dut):
    """Restarts on enable, on the restart pulse after an exchange completed
    and while its arithmetic runs, after the loss limit, while disabled and
    together with the enable."""
    bench = PdelayBench(dut, seed=36)
    await bench.start()
    bench.apply_cfg(avg_depth=4, loss_limit=2)
    run = InitiatorRun(bench, random.Random(13))
    peer = Peer(run.rng, ratio_ppm=80.0, delay_ns=250)
    await run.enable()
    for _ in range(4):
        await run.exchange(peer)
    # complete exchange, restart before its samples enter: they are discarded
    await run.exchange(peer, restart_after=True)
    # unanswered exchange, restart before the next request: not lost
    await run.exchange(peer, answer=False, restart_after=True)
    for _ in range(3):
        await run.exchange(peer)
    # restart while the arithmetic of an exchange runs
    await run.exchange(peer, restart_in_arithmetic=True)
    assert int(dut.u_math.busy.value) == 0, "arithmetic not stopped by the restart"
    await run.exchange(peer)
    await run.exchange(peer, restart_in_arithmetic=True)
    for _ in range(3):
        await run.exchange(peer)
    # two lost exchanges in a row
    await run.exchange(peer, answer=False)
    await run.exchange(peer, answer=False)
    for _ in range(3):
        await run.exchange(peer)
    # a complete exchange, then the initiator disabled: no sample enters
    await run.exchange(peer, disable_after=True)
    await bench.cycles(3000)
    assert bench.frames.empty()
    run.compare()
    # a restart pulse counts while the initiator is disabled
    await bench.pulse_restart()
    run.model.restart()
    await bench.cycles(4)
    run.compare()
    # enable and restart pulse in one cycle make one restart
    await FallingEdge(dut.clk)
    bench.apply_cfg(init_enable=1, interval=run.interval)
    dut.cfg_restart.value = 1
    await FallingEdge(dut.clk)
    dut.cfg_restart.value = 0
    run.model.enable()
    for _ in range(3):
        await run.exchange(peer)
    await run.exchange(peer, answer=False)
    run.summary()
    assert run.model.counts["restart"] == 8 and run.model.counts["lost"] == 2, run.model.counts


@cocotb.test()
async def test_reset_mid_exchange(dut):
    """Reset ends the exchange and the outstanding response without a count."""
    bench = PdelayBench(dut, seed=37)
    await bench.start()
    bench.apply_cfg(resp_enable=1, avg_depth=0)
    run = InitiatorRun(bench, random.Random(17))
    peer = Peer(run.rng, ratio_ppm=10.0, delay_ns=100)
    await run.enable()
    for _ in range(3):
        await run.exchange(peer)
    await run.exchange(peer, answer=False)
    assert int(dut.delay_valid.value) == 1
    # a request to our responder, answered up to the report
    await bench.rx(ptp_frame(2, 55), stamp=(3, 4, 5), raw=77 << 16)
    resp = await bench.next_frame()
    assert resp.msg_type == 3 and int(dut.resp_pending.value) == 1
    counts = dict(bench.counts)

    bench.apply_cfg(init_enable=0, resp_enable=0)
    await bench.reset(3)
    await bench.report(resp.tag, 99 << 16)
    await bench.no_frame(200)
    got = bench.outputs()
    assert got == {"link_delay": 0, "nrr": 0, "delay_valid": 0, "nrr_valid": 0}, got
    assert int(dut.resp_pending.value) == 0
    assert bench.counts == counts, "events during reset: %s %s" % (bench.counts, counts)

    bench.apply_cfg(init_enable=1, resp_enable=1, interval=1500)
    req = await bench.next_frame()
    assert req.seq == 0, "sequenceId after reset %d" % req.seq
    assert not bench.errors, bench.errors


@cocotb.test()
async def test_initiator_delay_bounds_exact(dut):
    """One-step samples on either side of PD_MAX_DELAY x 2^8 and
    PD_MIN_DELAY x 2^8, with bounds that are not multiples of 1 ns."""
    bench = PdelayBench(dut, seed=40)
    await bench.start()
    high = (300 << 8) + 5
    low = -(2 << 8) - 3
    bench.apply_cfg(avg_depth=1, max_delay=high, min_delay=low & 0xFFFFFFFF)
    run = InitiatorRun(bench, random.Random(23))
    peer = Peer(run.rng, ratio_ppm=0.0, delay_ns=100, two_step=False)
    await run.enable()
    await run.exchange(peer)
    for delay in (high << 8, (high << 8) + 1, low << 8, (low << 8) - 1, (high << 8) - 1, 7):
        peer.delay = delay
        await run.exchange(peer)
    await run.exchange(peer, answer=False)
    run.summary()
    assert run.model.counts["bound"] == 2 and run.model.delay.valid, run.model.counts


@cocotb.test()
async def test_arithmetic_latency(dut):
    """Cycles from the arithmetic start to its end, one-step and two-step."""
    bench = PdelayBench(dut, seed=38)
    await bench.start()
    run = InitiatorRun(bench, random.Random(19))
    peer = Peer(run.rng, ratio_ppm=15.0, delay_ns=500)
    spans = []

    async def watch():
        start = None
        while True:
            await FallingEdge(dut.clk)
            busy = int(dut.u_math.busy.value)
            if busy and start is None:
                start = bench.cycle
            elif not busy and start is not None:
                spans.append(bench.cycle - start)
                start = None

    cocotb.start_soon(watch())
    await run.enable()
    for _ in range(4):
        await run.exchange(peer)
    peer.two_step = False
    for _ in range(2):
        await run.exchange(peer)
    await run.exchange(peer, answer=False)
    dut._log.info("arithmetic spans in cycles: %s", spans)
    # filter steps at each request are short; the exchanges' own spans follow,
    # two-step first without a ratio (no previous t3, t4), then with one
    steps = [span for span in spans if span < 20]
    spans = [span for span in spans if span >= 20]
    assert len(spans) == 6 and spans[0] < spans[1] <= spans[2] == spans[3], spans
    assert max(spans) <= 256 and max(steps) <= 12, (spans, steps)


async def wait_outstanding(bench, cycles):
    """Wait until just before and just after a response's time runs out."""
    dut = bench.dut
    await bench.quiet(cycles - 200)
    assert int(dut.resp_pending.value) == 1, "response abandoned early"
    await bench.cycles(400)
    assert int(dut.resp_pending.value) == 0, "response still outstanding"


@cocotb.test()
async def test_responder_abandon(dut):
    """Responses abandoned 2^20 cycles after their request, counted as busy:
    a two-step response whose report never comes and a response the egress
    never takes. Clearing the enable abandons without a count, except that a
    frame already started is sent whole."""
    bench = PdelayBench(dut, seed=39, ready_prob=1.0)
    await bench.start()
    bench.apply_cfg(resp_enable=1)
    wait = 1 << 20

    # report lost
    await bench.rx(ptp_frame(2, 40), stamp=(3, 0, 0), raw=10 << 16)
    resp = await bench.next_frame()
    assert resp.msg_type == 3
    await wait_outstanding(bench, wait - 40)
    await bench.report(resp.tag, 99 << 16)
    await bench.no_frame(100)
    assert bench.counts["answered"] == 1 and bench.counts["busy"] == 1

    # egress never takes the response: withdrawn before its first beat
    bench.ready_prob = 0.0
    await bench.rx(ptp_frame(2, 41), stamp=(3, 0, 0), raw=20 << 16)
    await bench.cycles(8)
    assert int(dut.m_loc_valid.value) == 1
    await wait_outstanding(bench, wait)
    assert int(dut.m_loc_valid.value) == 0, "abandoned response still offered"
    bench.ready_prob = 1.0
    await bench.no_frame(200)
    assert bench.counts["answered"] == 2 and bench.counts["busy"] == 2

    # enable cleared while the response waits for the egress
    bench.ready_prob = 0.0
    await bench.rx(ptp_frame(2, 42), stamp=(3, 0, 0), raw=30 << 16)
    await bench.cycles(50)
    assert int(dut.m_loc_valid.value) == 1 and int(dut.resp_pending.value) == 1
    bench.apply_cfg(resp_enable=0)
    await bench.cycles(2)
    assert int(dut.m_loc_valid.value) == 0 and int(dut.resp_pending.value) == 0
    bench.ready_prob = 1.0
    await bench.no_frame(200)
    assert bench.counts["answered"] == 3 and bench.counts["busy"] == 2

    # enable cleared after the first beat was taken: the frame leaves whole
    bench.apply_cfg(resp_enable=1, resp_one_step=1)
    await bench.rx(ptp_frame(2, 43), stamp=(3, 0, 0), raw=40 << 16)
    for _ in range(100):
        await bench.cycles(1)
        if bench._in_frame:
            break
    assert bench._in_frame, "response not started"
    bench.apply_cfg(resp_enable=0)
    frame = await bench.next_frame()
    assert frame.seq == 43 and len(frame.data) == 68 and frame.edit
    assert int(dut.resp_pending.value) == 0
    assert bench.counts["answered"] == 4 and bench.counts["busy"] == 2

    bench.apply_cfg(resp_enable=1, resp_one_step=0)
    await answer_request(bench, 44, True, random.Random(3))
    assert bench.counts["answered"] == 5 and bench.counts["busy"] == 2
    assert not bench.errors, bench.errors
