# =============================================================================
# test_switch_modes.py : late ring decisions and held interlink decisions
# =============================================================================

import cocotb

import switch_model as sm
from switch_tb import Harness, make_frame

LENGTHS = (60, 64, 200, 600, 1000, 1514, 1518)


def beats(length):
    return (length + 3) // 4


@cocotb.test()
async def test_lan_decision_after_end(dut):
    """DANP: LAN frames of every length at the minimum gap on A and B, each
    decided 2 to 40 cycles after its last beat, reach the interlink whole."""
    h = Harness(dut, seed=41)
    h.store_ring = 1
    h.dec_gap = [4, 4, 8, 8]
    await h.start()
    rng = h.rng
    for i in range(60):
        p = i % 2
        length = rng.choice(LENGTHS)
        dest = (1 << sm.PORT_IL) | ((1 << sm.PORT_HOST) if rng.random() < 0.1 else 0)
        h.queue(p, make_frame(rng, length), dest=dest, cls=rng.randrange(8), meta=int(dest >> 3 & 1),
                dec_delay=beats(length) + rng.randint(2, 40), hold=rng.random() < 0.2,
                settle_ok=rng.randrange(2), settle_delay=rng.randint(1, 30))
    await h.run(60000)
    h.check("late decisions")


@cocotb.test()
async def test_lan_late_decision_with_bad_ends(dut):
    """DANP: frames that end bad, and frames the decision drops, among late
    decisions; every cell returns."""
    h = Harness(dut, seed=42)
    h.store_ring = 1
    h.dec_gap = [4, 4, 8, 8]
    await h.start()
    rng = h.rng
    for i in range(40):
        p = rng.randrange(2)
        length = rng.choice(LENGTHS)
        status = rng.choice((0, 0, 0, 1, 16))
        dest = rng.choice((0, 1 << sm.PORT_IL, 1 << sm.PORT_IL))
        h.queue(p, make_frame(rng, length), dest=dest if status == 0 else 0, status=status,
                dec_delay=beats(length) + rng.randint(2, 30))
    await h.run(40000)
    h.check("late decisions, bad ends")


@cocotb.test()
async def test_interlink_decisions_held(dut):
    """Interlink frames whose decisions wait up to 600 cycles after their end
    (a lookup deferred on a ring copy), some dropped as duplicates, with ring
    traffic beside them: order kept, nothing lost, every cell returned. The
    decisions that queue up behind a held one leave 8 cycles apart, as the
    decision unit sends them."""
    h = Harness(dut, seed=43)
    h.dec_gap = [4, 4, 8, 8]
    await h.start()
    rng = h.rng
    for i in range(50):
        length = rng.choice((60, 64, 128, 600, 1514))
        dest = 0b0011 if rng.random() < 0.8 else 0
        frame = h.queue(sm.PORT_IL, make_frame(rng, length), dest=dest, cls=rng.randrange(8),
                        seq_new=bool(dest) and rng.random() < 0.5)
        frame.stream_dec_delay = rng.choice((2, 5, 20, 100, 600))
        if i % 3 == 0:
            h.queue(i % 2, make_frame(rng, rng.choice(LENGTHS)), dest=0b0100 | (1 << (1 - i % 2)))
    await h.run(80000)
    h.check("held interlink decisions")


@cocotb.test()
async def test_lan_min_frames_line_rate(dut):
    """DANP: 60-byte frames at the minimum gap on A and B, each decided 20 to
    45 cycles after its last beat, as a LAN lookup at the end takes: the
    writer records and reserves keep up and nothing is lost."""
    h = Harness(dut, seed=44)
    h.store_ring = 1
    h.dec_gap = [4, 4, 8, 8]
    await h.start()
    rng = h.rng
    for i in range(200):
        h.queue(i % 2, make_frame(rng, 60), dest=1 << sm.PORT_IL, dec_delay=beats(60) + rng.randint(20, 45))
    await h.run(40000)
    h.check("line rate, late decisions")


@cocotb.test()
async def test_host_copies_held(dut):
    """A unicast to a RedBox: ring frames whose only buffered copy goes to the
    host and is held, settled before, during and long after they reach the
    head of the host queue, beside held interlink copies and PTP frames whose
    host copy is not held."""
    h = Harness(dut, seed=45)
    h.ready_prob = [1.0, 1.0, 0.5, 0.3]
    await h.start()
    rng = h.rng
    for i in range(40):
        p = i % 2
        pick = rng.random()
        length = rng.choice((60, 300, 1000, 1518))
        if pick < 0.5:
            dest = 1 << sm.PORT_HOST
        elif pick < 0.75:
            dest = (1 << sm.PORT_IL) | (1 << sm.PORT_HOST)
        else:
            dest = (1 << sm.PORT_IL) | (1 << (1 - p))
        h.queue(p, make_frame(rng, length), dest=dest, meta=int(dest >> 3 & 1), hold=rng.random() < 0.7,
                settle_ok=rng.randrange(2), settle_delay=rng.choice((0, 5, 40, 400)),
                status=rng.choice((0, 0, 0, 1)))
    await h.run(60000)
    h.check("held host copies")
