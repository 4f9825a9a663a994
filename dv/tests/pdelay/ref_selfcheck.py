# =============================================================================
# ref_selfcheck.py : hand-worked cases of the peer-delay reference
# =============================================================================
from pdelay_ref import Filter, PdelayModel, field_difference

CFG = {"avg_depth": 0, "min_delay": 0xFFF00000, "max_delay": 0x03E80000, "loss_limit": 3}
ME = (0x0011223344556677, 1)


def one_step(model, t1, t4, corr):
    seq = model.request_sent(CFG)
    model.report(seq & 0x7F, t1)
    model.received({"type": 3, "seq": seq, "requester": ME, "two_step": False,
                    "corr": corr, "raw": t4, "sec": 0, "ns": 0})


def test_field_difference_limit():
    assert field_difference(127, 0, 0, 5) == (127 * 10**9 - 5) << 16
    assert field_difference(128, 0, 0, 0) is None
    assert field_difference(0, 0, 128, 0) is None


def test_filter_rounds_down():
    f = Filter()
    f.enter(10, 2)
    f.enter(0, 2)  # 10 x 2^16 - 2.5 x 2^16
    assert f.state == 7.5 * 65536
    f.enter(-1, 3)
    assert f.state == int(7.5 * 65536) + ((-65536 - int(7.5 * 65536)) >> 3)
    assert f.register == (f.state >> 16)


def test_one_step_delay():
    model = PdelayModel(*ME)
    # 1,000 ns round trip, 600 ns turnaround: 200 ns link delay
    one_step(model, 5 << 16, 1005 << 16, 600 << 16)
    model.request_sent(CFG)
    assert model.delay.valid and model.link_delay == 200 << 16
    assert model.counts == {"lost": 0, "double": 0, "bound": 0, "restart": 0}


def test_odd_delay_rounds_down():
    model = PdelayModel(*ME)
    one_step(model, 0, 3, 0)  # (3 - 0) / 2 = 1.5 units
    model.request_sent(CFG)
    assert model.link_delay == 1
    model2 = PdelayModel(*ME)
    one_step(model2, 0, 3, 6)  # (3 - 6) / 2 = -1.5 units
    model2.request_sent(CFG)
    assert model2.link_delay == -2


def test_lost_and_restart():
    model = PdelayModel(*ME)
    for _ in range(4):
        model.request_sent(CFG)
    assert model.counts["lost"] == 3 and model.counts["restart"] == 1
