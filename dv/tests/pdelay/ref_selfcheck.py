# =============================================================================
# ref_selfcheck.py : hand-worked cases of the peer-delay reference
# =============================================================================
from pdelay_ref import Filter, PdelayModel, checked_sum, field_difference

CFG = {"avg_depth": 0, "min_delay": 0xFFFFF000, "max_delay": 0x00EA6000, "loss_limit": 3}
ME = (0x0011223344556677, 1)
NS = 1 << 16


def one_step(model, t1, t4, corr, cfg=CFG):
    seq = model.request_sent(cfg)
    model.report(seq & 0x7F, t1, cfg)
    model.received({"type": 3, "seq": seq, "requester": ME, "two_step": False,
                    "corr": corr, "raw": t4, "sec": 0, "ns": 0}, cfg)


def two_step(model, t1, t4, t2, t3, cfg=CFG):
    """Two-step answer with whole-nanosecond t2 and t3 fields (in ns)."""
    seq = model.request_sent(cfg)
    model.report(seq & 0x7F, t1, cfg)
    model.received({"type": 3, "seq": seq, "requester": ME, "two_step": True, "corr": 0,
                    "raw": t4, "sec": t2 // 10**9, "ns": t2 % 10**9}, cfg)
    model.received({"type": 0xA, "seq": seq, "requester": ME, "two_step": False, "corr": 0,
                    "raw": 0, "sec": t3 // 10**9, "ns": t3 % 10**9}, cfg)


def test_field_difference_limit():
    assert field_difference(127, 0, 0, 5) == (127 * 10**9 - 5) << 16
    assert field_difference(128, 0, 0, 0) is None
    assert field_difference(0, 0, 128, 0) is None


def test_partial_sums():
    assert checked_sum(1 << 62, 1 << 62, -(1 << 62)) is None
    assert checked_sum(1 << 62, -(1 << 62), 1 << 62) == 1 << 62


def test_filter_rounds_down():
    f = Filter(16)
    f.enter(10, 2)
    f.enter(0, 2)  # 10 x 2^16 - 2.5 x 2^16
    assert f.state == 7.5 * 65536
    f.enter(-1, 3)
    assert f.state == int(7.5 * 65536) + ((-65536 - int(7.5 * 65536)) >> 3)
    assert f.register == (f.state >> 16)


def test_one_step_delay_units():
    model = PdelayModel(*ME)
    # 1,000 ns round trip, 600 ns turnaround: 200 ns, read in 2^-8 ns
    one_step(model, 5 * NS, 1005 * NS, 600 * NS)
    assert not model.delay.valid, "sample entered before the next request"
    model.request_sent(CFG)
    assert model.delay.valid and model.link_delay == 200 << 8
    assert model.counts == {"lost": 0, "double": 0, "bound": 0, "restart": 0}


def test_odd_delay_rounds_down():
    model = PdelayModel(*ME)
    one_step(model, 0, 3 << 8, 0)  # 1.5 x 2^8 units: 1.5 in 2^-8 ns
    model.request_sent(CFG)
    assert model.link_delay == 1
    model2 = PdelayModel(*ME)
    one_step(model2, 0, 3, 6)  # -1.5 units of 2^-16 ns, floor to -2 units
    model2.request_sent(CFG)
    assert model2.delay.state == -2 << 16 and model2.link_delay == -1


def test_bounds_scaled():
    cfg = dict(CFG, max_delay=100, min_delay=(-3) & 0xFFFFFFFF)
    for d, good in ((100 << 8, True), ((100 << 8) + 1, False), (-3 << 8, True), ((-3 << 8) - 1, False)):
        model = PdelayModel(*ME)
        one_step(model, 0, 2 * d, 0, cfg)
        model.request_sent(cfg)
        assert model.delay.valid == good and model.counts["bound"] == (not good), d


def test_ratio_taken_at_completion():
    """The ratio sample of an exchange enters after its own delay is worked out."""
    model = PdelayModel(*ME)
    t = 10**9
    two_step(model, 0, 2000 * NS, t, t + 1000)
    two_step(model, 10**6 * NS, (10**6 + 2000) * NS, 2 * t, 2 * t + 1000)
    # second exchange: t3 moved 10^9 ns while t4 moved 10^6 ns, far out of bound
    assert model.counts["bound"] == 1
    model = PdelayModel(*ME)
    rate = 1.0001
    exchanges = []
    for n in range(3):
        t1 = n * 10**9 * NS
        t4 = t1 + 2000 * NS
        two_step(model, t1, t4, int(n * 10**9 * rate), int(n * 10**9 * rate) + 1000)
        exchanges.append(model.exchange)
    first_ratio = exchanges[1]
    assert first_ratio.ratio is not None and abs(first_ratio.ratio - 429497) < 2
    # its own delay used r = 1, the ratio not being valid when it completed
    assert first_ratio.delay == ((2000 - 1000) * NS) >> 1
    # the next exchange used it, 2000 ns x (1 + 100 ppm) - 1000 ns
    assert exchanges[2].delay == ((((2000 * NS) * ((1 << 32) + first_ratio.ratio)) >> 32) - 1000 * NS) >> 1
    model.request_sent(CFG)
    assert model.delay.valid and model.ratio.valid


def test_restart_discards_computed_sample():
    model = PdelayModel(*ME)
    one_step(model, 0, 1000 * NS, 0)
    one_step(model, 0, 3000 * NS, 0)
    assert model.link_delay == 500 << 8
    model.restart()
    model.request_sent(CFG)
    assert not model.delay.valid and model.link_delay == 500 << 8
    assert model.counts["lost"] == 0 and model.counts["restart"] == 1


def test_lost_and_restart():
    model = PdelayModel(*ME)
    for _ in range(4):
        model.request_sent(CFG)
    assert model.counts["lost"] == 3 and model.counts["restart"] == 1
