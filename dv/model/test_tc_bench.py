# =============================================================================
# test_tc_bench.py : transparent-clock bench checks on made-up pin traces
# =============================================================================
import os
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "lib"))

import node_model as nm  # noqa: E402
import tc_model as tc  # noqa: E402
import tm_ptp as tp  # noqa: E402
from tm_tc_env import PinFrame, TcEnv, XgmiiWatch  # noqa: E402

SOURCE = bytes.fromhex("02C000000001")
RESIDENCE = 27
ASYM_A = 37.5


def bench(writes):
    env = TcEnv.__new__(TcEnv)
    env.watch = {(p, d): XgmiiWatch(p, d) for p in (nm.PORT_A, nm.PORT_B) for d in ("rx", "tx")}
    env.tc_errors = []
    env.tc_records = []
    env.tc_result = None
    env.pd_delay = [0, 0]
    env.addend = tc.ADDEND_RESET
    env.writes = writes
    env.responses = writes
    env.resets = []
    return env


def pin(env, port, direction, cycle, data):
    frame = PinFrame(port, direction, cycle, 3)
    frame.wire = bytearray(data + nm.fcs_bytes(data))
    frame.closed = True
    frame.end = cycle + len(data) // 4 + 2
    env.watch[(port, direction)].frames.append(frame)
    return frame


def traffic(edit=0, drop_sync=False):
    """A two-step Sync, its Follow_Up and a one-step Sync from A to B, edited as a correct top would."""
    writes = [(5, tc.TC_CTRL, 1), (6, tc.ASYM[nm.PORT_A], int(ASYM_A * 65536))]
    env = bench(writes)
    history = tc.RegisterHistory(writes)
    messages = [tp.sync(7, two_step=True), tp.follow_up(7, correction=1000), tp.sync(8, correction=-5)]
    expected = []
    sync_delta = None
    for number, message in enumerate(messages):
        data = tp.ptp_frame(message, SOURCE, hsr=(0, 40 + number))
        cycle = 100 + 40 * number
        pin(env, nm.PORT_A, "rx", cycle, data)
        expected.append(nm.Expected(egress=nm.PORT_B, data=data, ingress=nm.PORT_A, ident=number))
        delta = tc.residence_delta(history, nm.PORT_A, (cycle, 3), (cycle + RESIDENCE, 3))
        if number == 0:
            sync_delta = delta
            if drop_sync:
                continue
            out = data
        elif number == 1:
            if drop_sync:
                continue
            out = tp.PtpView(data).with_correction(message.correction + sync_delta + edit)
        else:
            out = tp.PtpView(data).with_correction(message.correction + delta + edit)
        pin(env, nm.PORT_B, "tx", cycle + RESIDENCE, out)
    return env, expected


def apply(env, expected):
    return env._apply_tc(expected, env._pairs())


def test_correct_edits_pass():
    env, expected = traffic()
    kept = apply(env, expected)
    assert env.tc_errors == []
    assert len(kept) == 3
    assert [r["action"] for r in env.tc_records] == ["keep", "edit", "edit"]


@pytest.mark.parametrize("edit, fails", [(int(3.0 * 65536), False), (int(3.4 * 65536), True), (-(1 << 20), True)])
def test_tolerance(edit, fails):
    env, expected = traffic(edit=edit)
    apply(env, expected)
    assert bool(env.tc_errors) == fails


def test_unedited_frames_fail():
    env, expected = traffic()
    for frame in env.watch[(nm.PORT_B, "tx")].frames:
        data = frame.data
        original = tp.PtpView(data)
        if original.message_type != tp.SYNC or not original.two_step:
            source = [f for f in env.watch[(nm.PORT_A, "rx")].frames if f.data[:28] == data[:28]]
            frame.wire = bytearray(source[0].wire)
    apply(env, expected)
    assert len(env.tc_errors) == 2


def test_follow_up_of_missing_sync_is_dropped():
    env, expected = traffic(drop_sync=True)
    kept = apply(env, expected)
    assert env.tc_errors == []
    assert [x.ident for x in kept] == [0, 2]
    assert env.tc_result.orphans == [0, 1]


def test_pin_watch_finds_sfd_lane():
    watch = XgmiiWatch(nm.PORT_A, "rx")
    data = bytes(range(1, 21))
    stream = bytes([0xFB] + [0x55] * 6 + [0xD5]) + data + bytes([0xFD])
    ctrl = [1] + [0] * 7 + [0] * len(data) + [1]
    stream = bytes([0x07, 0x07]) + stream
    ctrl = [1, 1] + ctrl
    while len(stream) % 4:
        stream += bytes([0x07])
        ctrl.append(1)
    for cycle in range(len(stream) // 4):
        word = int.from_bytes(stream[4 * cycle:4 * cycle + 4], "little")
        bits = sum(ctrl[4 * cycle + lane] << lane for lane in range(4))
        watch.take(cycle, word, bits)
    frame = watch.frames[0]
    assert (frame.cycle, frame.lane) == (2, 1)
    assert frame.start == 0 and bytes(frame.wire) == data and frame.closed
