# =============================================================================
# test_top_pdelay.py : peer-delay responder and initiator at the top level
# =============================================================================
import os

import cocotb
from scapy.all import Raw, wrpcap

import hsr_frames as hf
import node_model as nm
import pdelay_model as pm
import tm_ptp
import tm_topframes as tf
from pdelay_bench import (ADDEND_FRAC, ADDEND_NS, DELAY_TOLERANCE_NS, PDELAY_FIELDS, PdelayBench,
                          decoded_mismatches, delay_ns, ns_fixed)
from tm_env import TopEnv, build_dir
from tm_ptp_peer import PeerClock
from tm_traffic import GROUP, source_mac

A = nm.PORT_A
B = nm.PORT_B
INTERVAL = 2000
LATENCY_LIMIT = 48 + 386
NRR_TOLERANCE = 4295  # 1 ppm

# cables as (partner to block, block to partner) in ns, asymmetries of opposite sign
CABLE = {A: (182.5, 141.3), B: (468.2, 531.7)}
ASYM_NS = {A: (182.5 - 141.3) / 2, B: (468.2 - 531.7) / 2}
PEER_CLOCK = {A: (1_000_123_456_789, 38_000), B: (5_000_000_000_017, -41_000)}


def expected_nrr(rate_ppb):
    """Partner's rate over the block's free-running rate, less one, in 2^-32."""
    ours = ((ADDEND_NS << 16) + (ADDEND_FRAC >> 16)) / (3.2 * pm.UNIT)
    return round(((1 + rate_ppb * 1e-9) / ours - 1) * pm.ONE)


def peer_clock(port):
    offset, rate = PEER_CLOCK[port]
    return PeerClock(offset, rate)


async def start(dut, seed):
    env = TopEnv(dut, seed=seed)
    await env.start()
    bench = PdelayBench(env)
    await bench.setup()
    return env, bench


async def wait_until(env, cycle):
    if cycle > env.now():
        await env.cycles(cycle - env.now())


async def quiet_read_point(env, enabled, interval=INTERVAL, after=900):
    """Wait for a cycle well inside an interval of the initiators, away from every request."""
    count = max(1, -(-(env.now() - enabled - after) // interval))
    await wait_until(env, enabled + count * interval + after)


def stop_peer_requests(bench):
    for peer in bench.peers.values():
        peer.next_request = None


def assert_clean(bench, ports=(A, B)):
    errors = bench.check(ports)
    assert not errors, "%d errors against the model, first: %s" % (len(errors), errors[0])
    return bench.models


def assert_model_counts(bench, port, **wanted):
    model = bench.models[port]
    for name, count in wanted.items():
        index = pm.COUNTER_NAMES.index(name)
        assert model.counters[index] == count, \
            "stimulus gave the model %s = %d on ring %s, %d meant" % (name, model.counters[index], "AB"[port], count)


def assert_schedule(bench, port, enabled, interval=INTERVAL, slack=96):
    starts = bench.requests(port)
    assert starts, "no Pdelay_Req on ring %s" % "AB"[port]
    for n, start in enumerate(starts):
        due = enabled + (n + 1) * interval
        assert -16 <= start - due <= slack, \
            "Pdelay_Req %d on ring %s left at cycle %d, due %d" % (n, "AB"[port], start, due)


def assert_delay_near(value, cable_ns, what):
    seen = delay_ns(value)
    record_delay_error(what, seen - cable_ns)
    assert abs(seen - cable_ns) <= DELAY_TOLERANCE_NS, "%s %.3f ns, cable %.3f ns" % (what, seen, cable_ns)


DELAY_ERRORS = []


def record_delay_error(what, error_ns):
    """Keep every PD_DELAY error against the cable of this run in the build folder, worst
    first, for the README."""
    DELAY_ERRORS.append((abs(error_ns), what, error_ns))
    DELAY_ERRORS.sort(reverse=True)
    with open(os.path.join(build_dir(), "delay_accuracy.txt"), "w") as handle:
        for _, name, error in DELAY_ERRORS:
            handle.write("%s: %+.3f ns (limit %.1f ns)\n" % (name, error, DELAY_TOLERANCE_NS))


def assert_peer_measured(peer, cable_ns, minimum=3):
    taken = peer.measurements
    assert len(taken) >= minimum, "partner %s measured %d exchanges" % ("AB"[peer.port], len(taken))
    for item in taken:
        assert abs(item["delay_ns"] - cable_ns) <= DELAY_TOLERANCE_NS, \
            "partner %s measured %.3f ns from our answers, cable %.3f ns" % ("AB"[peer.port], item["delay_ns"],
                                                                          cable_ns)


async def fill_egress(env, due, ident):
    """Class 0 interlink frames that keep both ring egresses busy from before cycle due onwards.

    Interlink frames are stored whole before they leave, so they are offered early enough for
    the first to be on the wire when the partner's request ends."""
    await wait_until(env, due - 500)
    for n in range(4):
        env.il.send(tf.plain_frame(GROUP, bytes.fromhex("02EE000000E0"), 1514, ident + n))


async def program_asymmetry(env):
    for port in (A, B):
        await env.write(pm.latency_register(pm.ASYM, port), ns_fixed(ASYM_NS[port]))


# -----------------------------------------------------------------------------
# Normal operation
# -----------------------------------------------------------------------------
@cocotb.parametrize(case=[(0, True, False), (3, False, True), (6, True, True)])
@cocotb.test()
async def test_delay_and_ratio(dut, case):
    """Both ports against partners with their own clocks and asymmetric cables, one depth k a run."""
    depth, two_step_a, two_step_b = case
    env, bench = await start(dut, 40 + depth)
    await program_asymmetry(env)
    peers = {A: bench.peer(A, one_step=not two_step_a, clock=peer_clock(A), cable_ns=CABLE[A], interval=2300),
             B: bench.peer(B, one_step=not two_step_b, clock=peer_clock(B), cable_ns=CABLE[B], interval=2700)}
    for peer in peers.values():
        peer.start()
    enabled = {A: await bench.enable(A, one_step=two_step_a, depth=depth),
               B: await bench.enable(B, one_step=two_step_b, depth=depth)}
    await bench.clear_irq()
    await env.cycles(12 * INTERVAL)
    stop_peer_requests(bench)
    await quiet_read_point(env, enabled[B])
    seen = await bench.snapshot("end")
    assert_clean(bench)
    for port in (A, B):
        assert_schedule(bench, port, enabled[port])
        mean = peers[port].mean_cable_ns()
        assert seen[port]["PD_STATUS"] & pm.STATUS_DELAY_VALID, "ring %s delay not valid" % "AB"[port]
        assert_delay_near(seen[port]["PD_DELAY"], mean, "ring %s PD_DELAY" % "AB"[port])
        assert_peer_measured(peers[port], mean)
        if (two_step_a, two_step_b)[port]:
            assert seen[port]["PD_STATUS"] & pm.STATUS_RATIO_VALID, "ring %s ratio not valid" % "AB"[port]
            nrr = pm.signed(seen[port]["PD_NRR"], 32)
            wanted = expected_nrr(PEER_CLOCK[port][1])
            assert abs(nrr - wanted) <= NRR_TOLERANCE, \
                "ring %s PD_NRR %d, the clocks' rates give %d" % ("AB"[port], nrr, wanted)
    env.log.info("PD_DELAY A %.3f ns B %.3f ns, PD_NRR A %d B %d (k = %d)", delay_ns(seen[A]["PD_DELAY"]),
                 delay_ns(seen[B]["PD_DELAY"]), pm.signed(seen[A]["PD_NRR"], 32), pm.signed(seen[B]["PD_NRR"], 32),
                 depth)


@cocotb.test()
async def test_bounds_reject_samples(dut):
    """A delay above PD_MAX_DELAY counts in PD_BOUND, loads nothing and restarts nothing."""
    env, bench = await start(dut, 50)
    peer = bench.peer(A, clock=peer_clock(A), cable_ns=CABLE[A]).start()
    enabled = await bench.enable(A, bounds=(-16.0, 100.0))
    await bench.clear_irq()
    await env.cycles(6 * INTERVAL)
    await quiet_read_point(env, enabled)
    seen = await bench.snapshot("end", ports=(A,))
    assert_clean(bench, (A,))
    assert_model_counts(bench, A, PD_LOST=0, PD_RESTART=1)
    assert bench.models[A].counters[pm.BOUND] >= 4, "too few bounded samples in the model"
    assert not seen[A]["PD_STATUS"] & pm.STATUS_DELAY_VALID


@cocotb.test()
async def test_request_acceptance(dut):
    """Only good, untagged or VLAN-tagged version 2 requests are answered. The HSR-tagged request
    is an HSR frame: it is delivered to the interlink with its tag removed and not answered."""
    env, bench = await start(dut, 51)
    await bench.enable(A, initiator=False, one_step=True)
    ring = env.rings[A]
    mac = bytes.fromhex("02CC00000A02")

    def request(number, **options):
        message = tm_ptp.pdelay_req(number, clock_identity=0x0011_22FF_FE33_4499, correction=0x40000)
        return tm_ptp.ptp_frame(message, mac, dst=tm_ptp.PDELAY_GROUP, **options)

    old_version = bytearray(request(103))
    old_version[15] = 0x01
    frames = [(request(100), None), (request(101, vlan=0xA005), None), (request(102), tf.corrupt_payload),
              (bytes(old_version), None), (request(104, hsr=(0, 77)), None), (request(105), None)]
    for data, corrupt in frames:
        ring.send(data, corrupt=corrupt)
        await env.wait_sources()
        await env.cycles(600)
    await bench.snapshot("end", ports=(A,))
    assert_clean(bench, (A,))
    assert_model_counts(bench, A, PD_ANSWERED=3, PD_BUSY=0)
    env.il.collect()
    delivered = [frame for frame in env.il.received if bytes(frame.data) == bytes(request(104))]
    assert len(delivered) == 1, "the HSR-tagged request reached the interlink %d times" % len(delivered)


# -----------------------------------------------------------------------------
# Faults of the neighbour
# -----------------------------------------------------------------------------
async def fault_run(dut, seed, name, one_step=False, port=A, counts=None, before=3, after=3):
    env, bench = await start(dut, seed)
    peer = bench.peer(port, one_step=one_step, clock=peer_clock(port), cable_ns=CABLE[port]).start()
    enabled = await bench.enable(port, depth=2)
    await env.cycles(before * INTERVAL)
    await quiet_read_point(env, enabled)
    await bench.clear_irq()
    await bench.snapshot("before", ports=(port,))
    peer.fault(name)
    # a lost exchange counts only when the request after it is sent
    await env.cycles(2 * INTERVAL)
    await quiet_read_point(env, enabled)
    await bench.snapshot("fault", ports=(port,))
    await env.cycles(after * INTERVAL)
    await quiet_read_point(env, enabled)
    seen = await bench.snapshot("end", ports=(port,))
    assert_clean(bench, (port,))
    if counts:
        assert_model_counts(bench, port, **counts)
    assert bench.models[port].snapshots["fault"]["irq"], "fault raised no interrupt in the model"
    assert_delay_near(seen[port]["PD_DELAY"], peer.mean_cable_ns(), "PD_DELAY after the fault")
    return env, bench


@cocotb.test()
async def test_response_lost(dut):
    """A Pdelay_Resp that never comes loses its exchange."""
    await fault_run(dut, 60, "drop_response", counts={"PD_LOST": 1, "PD_DOUBLE": 0})


@cocotb.test()
async def test_follow_up_lost(dut):
    """A missing Pdelay_Resp_Follow_Up loses its exchange."""
    await fault_run(dut, 61, "drop_follow_up", counts={"PD_LOST": 1, "PD_DOUBLE": 0})


@cocotb.test()
async def test_double_answer(dut):
    """A second response discards the exchange and counts once in PD_DOUBLE."""
    await fault_run(dut, 62, "answer_twice", one_step=True, counts={"PD_LOST": 0, "PD_DOUBLE": 1})


@cocotb.test()
async def test_answer_for_another_port(dut):
    """An answer with another requestingPortIdentity is ignored, so the exchange is lost."""
    await fault_run(dut, 63, "foreign_identity", port=B, counts={"PD_LOST": 1, "PD_DOUBLE": 0})


@cocotb.test()
async def test_request_while_busy(dut):
    """A Pdelay_Req that ends while our answer is outstanding is dropped and counted in PD_BUSY."""
    env, bench = await start(dut, 64)
    peer = bench.peer(A, clock=peer_clock(A), cable_ns=CABLE[A], interval=2300).start()
    await bench.enable(A, initiator=False)
    await env.cycles(2 * 2300)
    await bench.clear_irq()
    peer.fault("request_while_busy")
    await env.cycles(2 * 2300)
    stop_peer_requests(bench)
    await env.cycles(500)
    await bench.snapshot("end", ports=(A,))
    assert_clean(bench, (A,))
    assert_model_counts(bench, A, PD_BUSY=1)
    assert bench.models[A].counters[pm.ANSWERED] >= 4


@cocotb.test()
async def test_loss_limit_restart(dut):
    """PD_LOSS_LIMIT lost exchanges in a row restart the filters, which reload from the next sample."""
    env, bench = await start(dut, 65)
    peer = bench.peer(A, clock=peer_clock(A), cable_ns=CABLE[A]).start()
    enabled = await bench.enable(A, depth=3, loss_limit=3)
    await env.cycles(3 * INTERVAL)
    await quiet_read_point(env, enabled)
    await bench.clear_irq()
    peer.respond = False
    await env.cycles(4 * INTERVAL)
    await quiet_read_point(env, enabled)
    seen = await bench.snapshot("silent", ports=(A,))
    peer.respond = True
    await env.cycles(3 * INTERVAL)
    await quiet_read_point(env, enabled)
    await bench.snapshot("end", ports=(A,))
    assert_clean(bench, (A,))
    model = bench.models[A]
    assert model.snapshots["silent"]["counters"][pm.RESTART] == 2, "the silence gave the model no restart"
    assert not seen[A]["PD_STATUS"] & pm.STATUS_DELAY_VALID


@cocotb.test()
async def test_neighbour_latency_change(dut):
    """The partner's PHY latency grows in mid-run and the filter follows it."""
    env, bench = await start(dut, 66)
    peer = bench.peer(B, clock=peer_clock(B), cable_ns=CABLE[B]).start()
    enabled = await bench.enable(B, depth=1)
    await env.cycles(4 * INTERVAL)
    await quiet_read_point(env, enabled)
    await bench.snapshot("before", ports=(B,))
    peer.set_phy(52.0, 31.0)
    await env.cycles(12 * INTERVAL)
    await quiet_read_point(env, enabled)
    seen = await bench.snapshot("end", ports=(B,))
    assert_clean(bench, (B,))
    assert_delay_near(seen[B]["PD_DELAY"], peer.mean_cable_ns(), "PD_DELAY after the latency change")


@cocotb.test()
async def test_neighbour_clock_set(dut):
    """Sets of the partner's clock between exchanges cost ratio samples only."""
    env, bench = await start(dut, 67)
    peer = bench.peer(A, clock=peer_clock(A), cable_ns=CABLE[A]).start()
    enabled = await bench.enable(A, depth=2)
    await env.cycles(4 * INTERVAL)
    await quiet_read_point(env, enabled)
    await bench.clear_irq()
    peer.clock.step(seconds=1000)
    await env.cycles(2 * INTERVAL)
    await quiet_read_point(env, enabled)
    peer.clock.step(seconds=-2, nanoseconds=123_456)
    await env.cycles(3 * INTERVAL)
    await quiet_read_point(env, enabled)
    seen = await bench.snapshot("end", ports=(A,))
    assert_clean(bench, (A,))
    assert_model_counts(bench, A, PD_BOUND=2, PD_LOST=0)
    assert seen[A]["PD_STATUS"] & pm.STATUS_RATIO_VALID
    assert_delay_near(seen[A]["PD_DELAY"], peer.mean_cable_ns(), "PD_DELAY")


@cocotb.parametrize(one_step=[False, True])
@cocotb.test()
async def test_step_during_turnaround(dut, one_step):
    """A PHC step between a request's arrival and our answer reaches neither t3 nor the turnaround."""
    env, bench = await start(dut, 68 + int(one_step))
    peer = bench.peer(A, clock=peer_clock(A), cable_ns=CABLE[A], interval=3000).start()
    await bench.enable(A, initiator=False, one_step=one_step)
    await env.cycles(2 * 3000 + 200)
    # lower-class frames fill ring A's egress, so the next answer waits behind them
    due = peer.next_request
    await fill_egress(env, due, 890000)
    await wait_until(env, due + 30)
    written = env.now()
    await env.write(nm.REG["PHC_SEC_LO"], 7)
    await env.write(nm.REG["PHC_NS"], 250_000)
    await env.write(nm.REG["PHC_CMD"], 2)
    step_cycle = env.writes[-1][0] + 4
    await bench.read_status("waiting", A)
    await env.cycles(2 * 3000)
    stop_peer_requests(bench)
    await env.cycles(600)
    env.collect()
    busy = [f for f in env.rings[A].received if f.start <= due + 24 and f.end is not None and f.end > step_cycle]
    assert busy, "ring A's egress was idle when the request ended, so the answer did not wait"
    assert_clean(bench, (A,))
    straddled = [a for a in bench.models[A].answers
                 if a.end < written and a.response_cycle is not None and a.response_cycle > step_cycle]
    assert straddled, "the step did not fall inside a turnaround"
    assert bench.models[A].snapshots["waiting"]["PD_STATUS"] & pm.STATUS_OUTSTANDING
    assert_peer_measured(peer, peer.mean_cable_ns())


@cocotb.test()
async def test_cable_change(dut):
    """A longer cable in mid-run moves PD_DELAY to the new delay."""
    env, bench = await start(dut, 70)
    peer = bench.peer(B, clock=peer_clock(B), cable_ns=CABLE[B]).start()
    enabled = await bench.enable(B, depth=1)
    await env.cycles(4 * INTERVAL)
    await quiet_read_point(env, enabled)
    peer.set_cable(298.4, 321.9)
    await env.cycles(12 * INTERVAL)
    await quiet_read_point(env, enabled)
    seen = await bench.snapshot("end", ports=(B,))
    assert_clean(bench, (B,))
    assert_delay_near(seen[B]["PD_DELAY"], peer.mean_cable_ns(), "PD_DELAY after the cable change")


@cocotb.test()
async def test_latency_write_restarts(dut):
    """Writes to PHY_RX_LAT_A and ASYM_B restart their port's filters and nothing else."""
    env, bench = await start(dut, 71)
    peers = {port: bench.peer(port, clock=peer_clock(port), cable_ns=CABLE[port]).start() for port in (A, B)}
    enabled = await bench.enable(A, depth=4)
    await bench.enable(B, depth=4)
    await env.cycles(4 * INTERVAL)
    await quiet_read_point(env, enabled)
    await bench.clear_irq()
    await env.write(pm.latency_register(pm.PHY_RX_LAT, A), ns_fixed(6.4))
    await env.write(pm.latency_register(pm.ASYM, B), ns_fixed(-3.5))
    seen = await bench.snapshot("written")
    await env.cycles(4 * INTERVAL)
    await quiet_read_point(env, enabled)
    final = await bench.snapshot("end")
    assert_clean(bench)
    for port in (A, B):
        assert not seen[port]["PD_STATUS"] & (pm.STATUS_DELAY_VALID | pm.STATUS_RATIO_VALID)
        assert bench.models[port].snapshots["written"]["counters"][pm.RESTART] == 2
    assert_delay_near(final[A]["PD_DELAY"], peers[A].mean_cable_ns() - 3.2, "PD_DELAY A with 6.4 ns receive latency")
    assert_delay_near(final[B]["PD_DELAY"], peers[B].mean_cable_ns(), "PD_DELAY B")


# -----------------------------------------------------------------------------
# Latency, reset and decoding
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_top_class_with_pdelay_due(dut):
    """A class 7 frame behind saturating 1,522-byte class 0 traffic with peer-delay frames due."""
    env, bench = await start(dut, 72)
    peer = bench.peer(B, one_step=False, clock=peer_clock(B), cable_ns=CABLE[B], interval=700).start()
    await bench.enable(B, depth=0, interval=500)
    for n in range(16):
        env.il.send(tf.plain_frame(GROUP, bytes.fromhex("02EE000000D1"), 1514, 887000 + n))
    source = source_mac(61)
    for n in range(40):
        env.rings[A].send(tf.hsr_frame(GROUP, source, n, 0, 1522, 884000 + n), ident=("bulk", n))
    await env.cycles(386 * 4)
    probes = []
    for n in range(6):
        probes.append(env.rings[A].send(tf.hsr_frame(GROUP, source, 40 + 4 * n, 0, 200, 885000 + n,
                                                     vlan=0xE000 | 7), ident=("top", n)))
        for k in range(3):
            env.rings[A].send(tf.hsr_frame(GROUP, source, 41 + 4 * n + k, 0, 1522, 886000 + 3 * n + k),
                              ident=("bulk", 100 + 3 * n + k))
    await env.wait_sources()
    await env.cycles(2000)
    env.collect()
    waits = []
    for record in probes:
        out = [f for f in env.rings[B].received if tf.ident_of(f.data) == tf.ident_of(record.wire)]
        assert out, "class 7 frame %s not forwarded" % (record.ident,)
        waits.append(out[0].start - record.start)
    ours = [message for _, message, _ in peer.seen]
    env.log.info("class 7 waits %s cycles with %d peer-delay frames on ring B", waits, len(ours))
    assert max(waits) <= LATENCY_LIMIT, "class 7 frame waited %d cycles" % max(waits)
    assert len(ours) >= 6, "only %d peer-delay frames left on ring B, so none was due" % len(ours)


@cocotb.test()
async def test_reset_mid_exchange(dut):
    """Reset with an answer outstanding ends it uncounted, and the first cycle after reset takes an access."""
    env, bench = await start(dut, 73)
    peer = bench.peer(A, clock=peer_clock(A), cable_ns=CABLE[A], interval=3000).start()
    await bench.enable(A, depth=2)
    await env.cycles(3 * 3000)
    due = peer.next_request
    await fill_egress(env, due, 891000)
    await wait_until(env, due + 40)
    await env.assert_reset()
    reset_at = env.resets[-1]
    offset = pm.register(pm.PD_INTERVAL, A)
    result = await env.first_cycle_access(offset, 777, offset)
    assert result["aw"] == 1 and result["ar"] == 1, "first-cycle access not taken at once: %s" % result
    assert result["bresp"] == 0 and result["rresp"] == 0
    assert result["rdata"] == 777, "read in the first cycle returned 0x%X" % result["rdata"]
    await env.wait_init(env.released)
    await env.configure()
    await bench.setup()
    env.collect()
    late = [f for f in env.rings[A].received if f.start > reset_at
            and pm.parse_pdelay(f.data) is not None]
    assert not late, "a peer-delay frame left after the reset: %s" % late[0].data.hex()
    seen = await bench.snapshot("after_reset", ports=(A,))
    assert seen[A]["counters"] == [0] * 6 and seen[A]["PD_STATUS"] == 0 and seen[A]["PD_DELAY"] == 0
    enabled = await bench.enable(A, depth=2)
    await env.cycles(4 * INTERVAL)
    stop_peer_requests(bench)
    await quiet_read_point(env, enabled)
    final = await bench.snapshot("end", ports=(A,))
    assert_clean(bench, (A,))
    cut = [a for a in bench.models[A].answers if a.end < reset_at and a.left is None]
    assert cut, "no answer was outstanding at the reset"
    assert_delay_near(final[A]["PD_DELAY"], peer.mean_cable_ns(), "PD_DELAY after reset")


@cocotb.test()
async def test_frames_decoded_by_tshark(dut):
    """Every peer-delay frame sent on A and B, written to pcap and read back by the dissector."""
    env, bench = await start(dut, 74)
    for port, one_step in ((A, False), (B, True)):
        bench.peer(port, clock=peer_clock(port), cable_ns=CABLE[port], interval=1900).start()
        await bench.enable(port, one_step=one_step)
    await env.cycles(6 * INTERVAL)
    stop_peer_requests(bench)
    await env.cycles(600)
    assert_clean(bench)
    frames = []
    wanted = []
    for port in (A, B):
        by_cycle = dict(bench.models[port].expected_frames)
        for frame in env.rings[port].received:
            if pm.parse_pdelay(frame.data) is not None and frame.start in by_cycle:
                frames.append(frame.data)
                wanted.append(by_cycle[frame.start])
    assert len(frames) >= 12, "only %d peer-delay frames captured" % len(frames)
    folder = os.path.join(build_dir(), "pcap")
    os.makedirs(folder, exist_ok=True)
    wrpcap(os.path.join(folder, "pdelay_egress.pcap"), [Raw(f) for f in frames], linktype=1)
    rows = hf.tshark_fields(frames, PDELAY_FIELDS, build_dir())
    errors = []
    for data, row, message in zip(frames, rows, wanted):
        errors += decoded_mismatches(data, row, message, env.own_mac)
    for text in errors[:20]:
        env.log.error(text)
    assert not errors, "%d fields decoded otherwise than the model sends them" % len(errors)
