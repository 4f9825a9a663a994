# =============================================================================
# test_switch_rate.py : frame rate of the stream egresses
# =============================================================================

import cocotb

import switch_model as sm
from switch_tb import Harness, make_frame

WIRE_SIZES = (64, 65, 127, 1522)


def ring_slot(wire):
    """Cycles of a ring port frame of `wire` bytes with FCS: preamble, lane-0
    Start and the 12-byte minimum gap (interface specification, section 2.2)."""
    return (wire + 8 + 12 + 3) // 4


def queue_pairs(h, egress, stored, count, held):
    """Frames from ring A to one stream egress, each followed by ring B's copy
    of the same number held and settled as a duplicate when `held` is set."""
    for _ in range(count):
        h.queue(sm.PORT_A, make_frame(h.rng, stored), dest=1 << egress, seq_new=False)
        if held:
            h.queue(sm.PORT_B, make_frame(h.rng, stored), dest=1 << egress, seq_new=False, hold=True,
                    settle_ok=1, settle_delay=5)


@cocotb.test()
async def test_stream_egress_queued_rate(dut):
    """Frames queued back to back at the interlink and host egresses, alone and
    with a discarded duplicate behind each: a frame of n beats leaves every
    n + 2 cycles on average and never slower than the ring pacing of its size."""
    rows = []
    for egress in (sm.PORT_IL, sm.PORT_HOST):
        for held in (False, True):
            for wire in WIRE_SIZES:
                stored = wire - 4
                beats = (stored + 3) // 4
                count = 24 if wire < 1000 else 6
                h = Harness(dut, seed=300 + wire + 10 * egress + held)
                h.ready_prob = [1.0, 1.0, 0.0, 0.0]
                await h.start()
                queue_pairs(h, egress, stored, count, held)
                for _ in range(2 * count * (beats + 8) + 200):
                    await h.step()
                h.ready_prob[egress] = 1.0
                await h.run(60000)
                h.check("queued rate")
                starts = [r["start"] for r in h.rx[egress]]
                assert len(starts) == count
                periods = [b - a for a, b in zip(starts, starts[1:])]
                mean = sum(periods) / len(periods)
                rows.append("egress %d, %s, %4d bytes: %3d beats, period %d to %d, mean %.2f cycles, ring %d"
                            % (egress, "duplicates" if held else "alone", wire, beats, min(periods), max(periods),
                               mean, ring_slot(wire)))
                dut._log.info(rows[-1])
                assert mean <= beats + 2, rows[-1]
                assert max(periods) < ring_slot(wire), rows[-1]


@cocotb.test()
async def test_stream_egress_line_rate_duplicates(dut):
    """Both copies of every number at ring line rate, the second held and then
    discarded at the interlink and host egresses: the ring to stream latency
    stays bounded instead of growing frame by frame."""
    for egress in (sm.PORT_IL, sm.PORT_HOST):
        for wire in WIRE_SIZES:
            stored = wire - 4
            count = 60 if wire < 1000 else 10
            h = Harness(dut, seed=400 + wire + egress)
            h.ready_prob = [1.0, 1.0, 1.0, 1.0]
            await h.start()
            for _ in range(count):
                h.queue(sm.PORT_A, make_frame(h.rng, stored), dest=1 << egress, seq_new=False)
                h.queue(sm.PORT_B, make_frame(h.rng, stored), dest=1 << egress, seq_new=False, hold=True,
                        settle_ok=1, settle_delay=(stored + 3) // 4 - 10)
            await h.run(count * ring_slot(wire) * 2 + 4000)
            h.check("line rate with duplicates")
            rx = h.rx[egress]
            assert len(rx) == count
            latency = [r["start"] - r["frame"].sof_cycle for r in rx]
            inputs = [r["frame"].sof_cycle for r in rx]
            assert all(b - a == ring_slot(wire) for a, b in zip(inputs, inputs[1:])), "ring input not at line rate"
            dut._log.info("egress %d, %4d bytes at line rate: latency %d to %d cycles over %d frames",
                          egress, wire, min(latency), max(latency), count)
            # one frame time of the slot schedule's phases, never a frame's growth per frame
            assert max(latency[count // 2:]) <= max(latency[:count // 2]), "latency grows: %s" % latency
            assert max(latency) - min(latency) <= 8, "latency spread %s" % latency
