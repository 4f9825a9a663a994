# =============================================================================
# test_mode_bench.py : stream frames across mode writes in the testbench
# =============================================================================
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "lib"))

import node_model as nm  # noqa: E402
from tm_fabric import SOF, StreamFrame, StreamPort  # noqa: E402
from tm_prp import ModeEnv  # noqa: E402

from test_modes_model import GROUP, SAN, plain  # noqa: E402

CTRL = nm.REG["CTRL"]
RESET = 10
INIT = 300
WRITE = 1000
DONE = 1600
MODE_WRITES = [(WRITE - 20, CTRL, 0, 0xF), (WRITE, CTRL, nm.MODE_DANP << 4, 0xF),
               (DONE + 10, CTRL, nm.MODE_DANP << 4 | nm.CTRL_ALL, 0xF)]


def stream(port, frames):
    bench = StreamPort.__new__(StreamPort)
    bench.port = port
    bench.accepted = frames
    return bench


def frame(port, length, start, end, marker, sof=True, closed=True):
    data = bytes([marker]) * length
    return StreamFrame(port, data, SOF if sof else 0, 0, start, end, closed)


def bench(il=(), host=(), writes=(), sweeps=((WRITE, DONE),), starts=None):
    env = ModeEnv.__new__(ModeEnv)
    env.stream_starts = starts
    env.resets = [RESET]
    env.inits = [INIT] + [done for _, done in sweeps]
    env.sweeps = list(sweeps)
    env.writes = MODE_WRITES + list(writes)
    env.il = stream(nm.PORT_IL, list(il))
    env.host = stream(nm.PORT_HOST, list(host))
    return env.stream_arrivals()


def by_marker(arrivals):
    return {arrival.data[0]: arrival for arrival in arrivals}


# -----------------------------------------------------------------------------
# Frames across one mode write
# -----------------------------------------------------------------------------
def test_frame_open_at_the_write_is_cut_there():
    il = [frame(nm.PORT_IL, 200, 500, 550, 1), frame(nm.PORT_IL, 1400, 940, 1950, 2),
          frame(nm.PORT_IL, 200, 2000, 2050, 3)]
    host = [frame(nm.PORT_HOST, 400, 990, 1700, 4)]
    arrivals = by_marker(bench(il, host))
    assert sorted(arrivals) == [1, 2, 3, 4]
    assert [arrivals[m].written for m in (1, 3)] == [None, None]
    assert not arrivals[1].cut and not arrivals[3].cut
    assert arrivals[2].cut and arrivals[2].written == WRITE and arrivals[2].end == 1950
    assert arrivals[2].head == nm.STREAM_BEAT * (WRITE - 940 + 1)
    assert arrivals[4].port == nm.PORT_HOST and arrivals[4].written == WRITE and arrivals[4].head == 44


def test_frame_ending_before_the_write_is_whole():
    arrivals = bench([frame(nm.PORT_IL, 1400, 640, WRITE - 1, 1)])
    assert len(arrivals) == 1 and arrivals[0].written is None and not arrivals[0].cut


def test_frame_across_a_reset_is_left_out():
    arrivals = bench([frame(nm.PORT_IL, 200, 0, 40, 1), frame(nm.PORT_IL, 1400, 5, 1200, 2)])
    assert not arrivals


def test_write_that_keeps_the_mode_cuts_nothing():
    writes = [(2990, CTRL, nm.MODE_DANP << 4, 0xF)]
    arrivals = bench([frame(nm.PORT_IL, 400, 2950, 3100, 1)], writes=writes)
    assert len(arrivals) == 1 and arrivals[0].written is None


def test_start_beat_in_the_rest_leaves_the_pieces_to_the_monitor_split():
    il = [frame(nm.PORT_IL, 100, 400, 440, 1),
          frame(nm.PORT_IL, 300, 950, None, 2, closed=False), frame(nm.PORT_IL, 200, None, 1900, 3)]
    arrivals = by_marker(bench(il))
    assert sorted(arrivals) == [1, 2, 3]
    assert arrivals[2].cut and arrivals[2].written is None
    assert not arrivals[3].cut and arrivals[3].end == 1900


# -----------------------------------------------------------------------------
# Start beat in the dropped rest
# -----------------------------------------------------------------------------
IL_STARTS = [400, 950, 1850]
HOST_STARTS = [990, 1660]


def split_at_a_start(port, first, second, start, end):
    return [StreamFrame(port, first, SOF, 0, start, None, False), StreamFrame(port, second, SOF, 0, None, end, True)]


def test_start_beat_in_the_rest_begins_a_new_frame():
    il = [frame(nm.PORT_IL, 100, 400, 440, 1),
          frame(nm.PORT_IL, 300, 950, None, 2, closed=False), frame(nm.PORT_IL, 200, None, 1900, 3)]
    host = [frame(nm.PORT_HOST, 400, 990, None, 4, closed=False), frame(nm.PORT_HOST, 120, None, 1700, 5)]
    arrivals = by_marker(bench(il, host, starts={nm.PORT_IL: IL_STARTS, nm.PORT_HOST: HOST_STARTS}))
    assert sorted(arrivals) == [1, 2, 3, 4, 5]
    assert arrivals[2].cut and arrivals[2].written == WRITE and arrivals[2].head == nm.STREAM_BEAT * (WRITE - 950 + 1)
    assert arrivals[4].cut and arrivals[4].written == WRITE and arrivals[4].head == nm.STREAM_BEAT * (WRITE - 990 + 1)
    assert not arrivals[3].cut and arrivals[3].written is None and arrivals[3].end == 1900
    assert not arrivals[5].cut and arrivals[5].written is None and arrivals[5].end == 1700


def test_start_beat_in_the_rest_counts_the_cut_frame_once():
    cut_frame, new_frame = plain(GROUP, SAN, 300, fill=2), plain(GROUP, SAN, 200, fill=3)
    il = [frame(nm.PORT_IL, 100, 400, 440, 1)] + split_at_a_start(nm.PORT_IL, cut_frame, new_frame, 950, 1900)
    host = split_at_a_start(nm.PORT_HOST, plain(GROUP, SAN, 400, fill=4), plain(GROUP, SAN, 120, fill=5), 990, 1700)
    enable = [(INIT + 10, CTRL, nm.CTRL_ALL, 0xF)]
    arrivals = bench(il, host, writes=enable, starts={nm.PORT_IL: IL_STARTS, nm.PORT_HOST: HOST_STARTS})
    node = nm.NodeModel()
    expected = node.run(streams=arrivals, writes=sorted(enable + MODE_WRITES), resets=[RESET], inits=[INIT, DONE])
    sent = {x.egress for x in expected if x.ingress == nm.PORT_IL and x.required and new_frame[14:] in x.data}
    assert sent == {nm.PORT_A, nm.PORT_B}
    assert not [x for x in expected if cut_frame[14:] in x.data]
    for port, rx in ((nm.PORT_IL, 3), (nm.PORT_HOST, 2)):
        for index, count in ((nm.CNT_RX, rx), (nm.CNT_BAD_PREAMBLE, 1)):
            value = node.counters[port][index]
            assert (value.low, value.high) == (count, count)
