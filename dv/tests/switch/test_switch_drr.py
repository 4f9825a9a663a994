# =============================================================================
# test_switch_drr.py : tm_switch deficit carried from one round to the next
# =============================================================================

import cocotb

import switch_model as sm
from switch_tb import Harness, make_frame


@cocotb.test()
async def test_drr_deficit_carried(dut):
    """Quanta of 1,500 and 500 bytes with 1,000-byte frames: each class overdraws
    its deficit and carries the rest, and the bytes still split 3:1."""
    h = Harness(dut, seed=19)
    h.ready_prob = [1.0, 1.0, 1.0, 1.0]
    h.quanta = [1500, 500] + [1528] * 6
    h.strict = [1, 1, 1, 1]
    await h.start()
    for _ in range(32):
        h.queue(sm.PORT_A, make_frame(h.rng, 1000), dest=0b0100, cls=0)
        h.queue(sm.PORT_B, make_frame(h.rng, 1000), dest=0b0100, cls=1)
    await h.run(40000)
    h.check("deficit carried")
    out = h.rx[2]
    done = min(max(i for i, r in enumerate(out) if r["frame"].fields["CLASS"] == c) for c in (0, 1))
    window = out[2:done]
    b0 = sum(len(r["data"]) for r in window if r["frame"].fields["CLASS"] == 0)
    b1 = sum(len(r["data"]) for r in window if r["frame"].fields["CLASS"] == 1)
    want = sm.drr_shares(h.quanta, (0, 1))
    dut._log.info("shares: class 0 %d bytes, class 1 %d bytes, model %s", b0, b1, want)
    assert abs(b0 / (b0 + b1) - want[0]) < 0.1
