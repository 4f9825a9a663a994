# =============================================================================
# test_switch.py : tm_switch unit tests
# =============================================================================

import cocotb

import switch_model as sm
from switch_tb import Harness, make_frame


@cocotb.test()
async def test_basic_paths(dut):
    h = Harness(dut, seed=1)
    await h.start()
    for length in (60, 64, 100, 200):
        h.queue(sm.PORT_A, make_frame(h.rng, length), dest=0b0110)
    await h.run(3000)
    h.check("basic")


def random_traffic(h, count, lengths=(60, 1514), ports=(0, 1, 2, 3), holds=True, classes=8, bad=0.0):
    rng = h.rng
    for _ in range(count):
        p = rng.choice(ports)
        length = rng.randint(*lengths)
        cls = rng.randrange(classes)
        if p < 2:
            other = 1 - p
            dest = (1 << other) * rng.choice((0, 1, 1, 1)) | (1 << sm.PORT_IL) * rng.choice((0, 1)) \
                | (1 << sm.PORT_HOST) * rng.choice((0, 0, 0, 1))
            hold = holds and bool(dest >> sm.PORT_IL & 1) and rng.random() < 0.3
            status = sm_bad(rng, bad)
            h.queue(p, make_frame(rng, length), dest=dest, cls=cls, hold=hold, settle_ok=rng.randrange(2),
                    settle_delay=rng.randint(0, 60), status=status, known_len=rng.random() < 0.8,
                    meta=int(dest >> 3 & 1))
        else:
            if p == sm.PORT_IL:
                dest = 0b0011
            else:
                dest = rng.choice((0b0011, 0b0001, 0b0010, 0b0100, 0b0111))
            status = 8 if rng.random() < bad else 0
            h.queue(p, make_frame(rng, length), dest=dest, cls=cls, status=status,
                    seq_new=(p == sm.PORT_IL or dest == 0b0011))


def sm_bad(rng, bad):
    return rng.choice((1, 2, 8, 16)) if rng.random() < bad else 0


@cocotb.test()
async def test_random_all_ports(dut):
    h = Harness(dut, seed=7)
    await h.start()
    random_traffic(h, 120, bad=0.1)
    await h.run(60000)
    h.check("random")
