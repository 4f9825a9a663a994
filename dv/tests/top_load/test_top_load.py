# =============================================================================
# test_top_load.py : sustained line rate on every port without loss
# =============================================================================
import os
import time

import cocotb

import node_model as nm
import switch_model as sm
import tm_topframes as tf
from tm_env import TopEnv, build_dir
from tm_traffic import PairPlan, source_mac

GROUP = "01:00:5e:00:00:01"
FABRIC = bytes.fromhex("02EE000000C1")

OTHER_NODE = "02:cc:00:00:00:c3"

# Size, sources, frames a source, skew of each source in frames, interlink frames offered, and the
# destination of the single-copy frames that fill the late input until its first copies arrive.
# Multicast fill is delivered as well, so the interlink takes up to twice the line rate while the
# skew builds up. That fits the buffer for minimum frames, but 128 maximum frames of fill would
# exceed it, so there the fill is addressed to another node and only forwarded.
CASES = {
    "minimum": (64, 4, 250, (0, 21, 45, 64), 1500, GROUP),
    "odd": (65, 4, 250, (64, 3, 33, 0), 1500, GROUP),
    "maximum": (1522, 2, 70, (8, 64), 150, OTHER_NODE),
}


def report(env, name, lines):
    with open(os.path.join(build_dir(), "%s.txt" % name), "w") as handle:
        handle.write("\n".join(lines) + "\n")
    for line in lines:
        env.log.info(line)


@cocotb.parametrize(case=list(CASES))
@cocotb.test()
async def test_sustained_line_rate(dut, case):
    """Both ring inputs back to back at line rate with skew up to 64 and the interlink always offered."""
    size, sources, count, skews, il_count, fill = CASES[case]
    began = time.time()
    env = TopEnv(dut, seed=70 + size)
    await env.start()
    plan = PairPlan([source_mac(120 + s) for s in range(sources)], count, size, list(skews),
                    early=nm.PORT_A if size != 65 else nm.PORT_B, first_seq=size * 17,
                    ident_base=size * 10000, fill_dst=fill)

    # restart the low-water mark, then offer everything at once
    await env.read_buf_free()
    plan.send(env)
    il_size = max(60, size - 10)
    for n in range(il_count):
        env.il.send(tf.plain_frame(GROUP, FABRIC, il_size, 1900000 + n))
    await env.wait_sources(limit=2_000_000)
    measured = plan.measured_skew()
    assert measured == max(skews), "stimulus skew %d, meant %d" % (measured, max(skews))

    slot = (size + 8 + 12 + 3) // 4
    for port in (nm.PORT_A, nm.PORT_B):
        starts = [r.start for r, _ in plan.records[port]]
        assert all(b - a == slot for a, b in zip(starts, starts[1:])), "ring input not at line rate"
    per_port = min(len(plan.records[nm.PORT_A]), len(plan.records[nm.PORT_B]))
    span = max(r.end for records in plan.records.values() for r, _ in records) - \
        min(r.start for records in plan.records.values() for r, _ in records)
    ring_end = max(r.end for records in plan.records.values() for r, _ in records)

    board = await env.check("load_%s" % case)
    il_during = sum(1 for f in env.il.accepted if f.end is not None and f.end <= ring_end)
    now, fewest = await env.read_buf_free()

    # every number of every source reaches the interlink exactly once
    sent = {(bytes(plan.sources[s]), (plan.first_seq + j) % nm.SEQ_MOD) for s in range(sources) for j in range(count)}
    delivered = {}
    for m in board.matched(nm.PORT_IL):
        if m.expected.ingress in (nm.PORT_A, nm.PORT_B) and not m.observed.bad:
            x = m.expected
            key = x.key[1:] if x.key and x.key[0] == "deliver" else None
            if key is not None:
                delivered[key] = delivered.get(key, 0) + 1
    lost = sorted(sent - set(delivered))
    doubled = sorted(k for k, n in delivered.items() if n > 1)
    drops = sum(env.model.drops[e][c].high for e in range(4) for c in range(8))
    peak = sm.NCELL - fewest
    lines = ["Sustained line rate, %s case: %d-byte frames, %d a ring port over %d cycles, skew up to %d, "
             "%d interlink frames of %d bytes offered" % (case, size, per_port, span, measured, il_count, il_size),
             "  %d of %d numbers delivered once, %d lost, %d twice, %d tail drops in the model, "
             "%d interlink frames accepted by the end of the ring traffic"
             % (len(sent) - len(lost), len(sent), len(lost), len(doubled), drops, il_during),
             "  peak buffer occupancy %d cells of %d (BUF_FREE low-water mark %d, %d free after the drain)"
             % (peak, sm.NCELL, fewest, now),
             "  wall time %.0f s" % (time.time() - began)]
    report(env, "load_%s" % case, lines)
    assert per_port >= (1000 if size < 100 else 100), "stimulus: %d frames a ring port" % per_port
    assert not lost, "numbers never delivered: %s" % lost[:5]
    assert not doubled, "numbers delivered twice: %s" % doubled[:5]
    assert drops == 0, "the model tail-drops %d copies at default queue limits" % drops
    assert now == env.model.read(nm.REG["BUF_FREE"]) & 0xFFF, "BUF_FREE reads %d free cells after the drain" % now
