# =============================================================================
# test_top_targets.py : cut-through latency and line-rate loss targets
# =============================================================================

import cocotb

import node_model as nm
import tm_topframes as tf
from tm_env import TopEnv, report
from tm_traffic import GROUP, PairPlan, source_mac

LATENCY_LIMIT = 48
SIZES = (64, 65, 128, 256, 512, 1024, 1518, 1522)


async def wait_sent(env):
    await env.wait_sources()


# -----------------------------------------------------------------------------
# Latency
# -----------------------------------------------------------------------------
@cocotb.test()
async def test_cut_through_latency(dut):
    """Start on the ring input to Start on the other ring and to the first m_il beat, idle egress."""
    env = TopEnv(dut, seed=31)
    await env.start()
    rows = []
    seq = 0
    for size in SIZES:
        row = {"size": size}
        for ingress in (nm.PORT_A, nm.PORT_B):
            other = nm.PORT_B if ingress == nm.PORT_A else nm.PORT_A
            ring_seen = len(env.rings[other].received) + env.rings[other].sink.count()
            il_seen = len(env.il.received) + env.il.sink.count()
            record = env.rings[ingress].send(tf.hsr_frame(GROUP, source_mac(40 + ingress), seq, ingress, size,
                                                          800000 + seq), ident=("latency", seq))
            seq += 1
            await wait_sent(env)
            await env.cycles(120)
            env.collect()
            ring_out = env.rings[other].received[ring_seen:]
            il_out = env.il.received[il_seen:]
            row["ring_%d" % ingress] = ring_out[0].start - record.start if ring_out else None
            row["il_%d" % ingress] = il_out[0].start - record.start if il_out else None
        rows.append(row)

    def cell(value):
        return "%5s" % ("-" if value is None else value)

    lines = ["Cut-through latency in cycles of 3.2 ns, Start in to first data out, idle egress",
             "  bytes   A to B   B to A   A to IL   B to IL"]
    worst = 0
    missing = []
    for row in rows:
        values = [row["ring_0"], row["ring_1"], row["il_0"], row["il_1"]]
        lines.append("  %5d    %s    %s     %s     %s" % (row["size"], *[cell(v) for v in values]))
        for v in values:
            if v is None:
                missing.append(row["size"])
            else:
                worst = max(worst, v)
    lines.append("  worst %d cycles (%.1f ns), limit %d cycles (%.1f ns)"
                 % (worst, worst * 3.2, LATENCY_LIMIT, LATENCY_LIMIT * 3.2))
    report(env.log, "latency", lines)
    await env.check("cut_through_latency")
    assert not missing, "no output for sizes %s" % sorted(set(missing))
    assert worst <= LATENCY_LIMIT, "cut-through latency %d cycles exceeds %d" % (worst, LATENCY_LIMIT)


@cocotb.test()
async def test_top_class_behind_saturation(dut):
    """A class 7 frame behind saturating class 0 traffic waits at most 48 + 386 cycles."""
    env = TopEnv(dut, seed=34)
    await env.start()
    limit = LATENCY_LIMIT + 386
    for n in range(16):
        env.il.send(tf.plain_frame(GROUP, bytes.fromhex("02EE000000D0"), 1514, 880000 + n))
    source = source_mac(60)
    for n in range(12):
        env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, source, n, 0, 1522, 881000 + n), ident=("bulk", n))
    await env.cycles(386 * 6)
    probes = []
    for n in range(3):
        record = env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, source, 12 + n, 0, 200, 882000 + n, vlan=0xE000 | 7),
                                           ident=("top", n))
        probes.append(record)
        for k in range(3):
            env.rings[nm.PORT_A].send(tf.hsr_frame(GROUP, source, 15 + 3 * n + k, 0, 1522, 883000 + 3 * n + k),
                                      ident=("bulk", 100 + 3 * n + k))
    await wait_sent(env)
    board = await env.check("top_class_behind_saturation")
    waits = []
    for record in probes:
        out = [m.observed for m in board.matched(nm.PORT_B) if m.expected.ident == record.ident]
        assert out, "class 7 frame %s not forwarded" % (record.ident,)
        waits.append(out[0].start - record.start)
    report(env.log, "top_class_wait", ["Class 7 behind saturating class 0 on ring B: waits %s cycles, limit %d"
                                   % (waits, limit)])
    assert max(waits) <= limit, "class 7 frame waited %d cycles" % max(waits)


# -----------------------------------------------------------------------------
# Line rate
# -----------------------------------------------------------------------------
@cocotb.parametrize(case=[(64, 4, 70, (0, 21, 45, 64)), (65, 4, 70, (64, 3, 33, 0)), (1522, 2, 12, (0, 8))])
@cocotb.test()
async def test_line_rate_no_loss(dut, case):
    """Both ring inputs at line rate with skew up to 64 frames per source, and the interlink at full rate."""
    size, sources, count, skews = case
    env = TopEnv(dut, seed=32 + size)
    await env.start()
    plan = PairPlan(sources, count, size, list(skews), early=nm.PORT_A if size != 65 else nm.PORT_B,
                    first_seq=size * 10, ident_base=size * 1000)
    plan.send(env)
    il_size = max(60, size - 10)
    il_count = 600 if size < 100 else 30
    for n in range(il_count):
        env.il.send(tf.plain_frame(GROUP, bytes.fromhex("02EE000000C0"), il_size, 860000 + n))
    await wait_sent(env)
    measured = plan.measured_skew()
    assert measured == max(skews), "stimulus skew %d, meant %d" % (measured, max(skews))

    # the inputs ran back to back at the node's own pacing
    slot = (size + 8 + 12 + 3) // 4
    for port in (nm.PORT_A, nm.PORT_B):
        starts = [r.start for r, _ in plan.records[port]]
        assert all(b - a == slot for a, b in zip(starts, starts[1:])), "ring input not at line rate"
    board = await env.check("line_rate_%d" % size)
    delivered = len([m for m in board.matched(nm.PORT_IL) if not m.observed.bad])
    lines = ["Line rate %d bytes: %d frames a ring port, %d interlink frames offered, skew up to %d, "
             "%d delivered, no tail drop" % (size, len(plan.late_list), il_count, measured, delivered)]
    report(env.log, "line_rate_%d" % size, lines)


@cocotb.test()
async def test_deficit_idle_burst(dut):
    """A 64-frame burst per ring port at deficit-idle pacing is absorbed without loss."""
    env = TopEnv(dut, seed=33)
    await env.start()
    for ring in env.rings.values():
        ring.pace("dic")
    plan = PairPlan(1, 64, 65, 0, first_seq=7000, ident_base=870000)
    plan.send(env)
    await wait_sent(env)
    starts = [r.start for r, _ in plan.records[nm.PORT_A]]
    period = (starts[-1] - starts[0]) / (len(starts) - 1)
    assert period < 22, "burst was not faster than line rate: %.2f cycles a frame" % period
    board = await env.check("deficit_idle_burst")
    forwarded = {p: len(board.matched(p)) for p in (nm.PORT_A, nm.PORT_B)}
    report(env.log, "deficit_idle_burst",
           ["Deficit-idle burst: 64 frames of 65 bytes a port at %.2f cycles a frame, forwarded %d and %d, "
            "delivered %d" % (period, forwarded[nm.PORT_A], forwarded[nm.PORT_B], len(board.matched(nm.PORT_IL)))])
