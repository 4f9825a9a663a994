# =============================================================================
# test_mac_tx_edges.py : transmit MAC underrun at every beat position
# =============================================================================
import random
import zlib

import cocotb

from test_mac_tx import MIN_GAP, TS_DELAY, TxBench, decode, expected_wire, random_frame
from xgmii_util import ERROR


def crc_bytes(data, invert=False):
    value = zlib.crc32(data)
    if invert:
        value ^= 0xFFFFFFFF
    return value.to_bytes(4, "little")


def check_underrun_frame(bench, wire, frame):
    # data up to the missing beat, /E/ in lane 0, four FCS bytes, Terminate
    kept = 4 * frame.underrun_at
    body = wire["body"]
    assert len(body) == kept + 5, "underrun at beat %d: %d bytes on the wire" % (frame.underrun_at, len(body))
    assert body[:kept] == frame.data[:kept], "underrun at beat %d: data differs" % frame.underrun_at
    error_lane = wire["end"] - 5
    assert error_lane % 4 == 0, "underrun at beat %d: /E/ outside lane 0" % frame.underrun_at
    assert bench.lanes[error_lane][:2] == (ERROR, 1), "underrun at beat %d: no /E/" % frame.underrun_at

    # The /E/ lane stands for a data byte the spec leaves open, so every value
    # is tried. A stomped FCS must fail the check for all of them.
    fcs = body[-4:]
    prefix = body[:kept]
    fillers = [bytes([value]) for value in range(256)]
    assert not any(crc_bytes(prefix + b) == fcs for b in fillers), \
        "underrun at beat %d: the FCS is good" % frame.underrun_at
    assert any(crc_bytes(prefix + b, invert=True) == fcs for b in fillers), \
        "underrun at beat %d: the FCS is not an inverted FCS" % frame.underrun_at


@cocotb.test()
async def underrun_every_position(dut):
    """Underrun on the first, middle, pad boundary and last beats, each followed by a clean frame."""
    bench = TxBench(dut)
    await bench.start()
    dut.u_chk.allow_underrun.value = 1
    rng = random.Random(41)
    cases = [(200, 1), (200, 2), (200, 9), (200, 13), (200, 14), (200, 15), (200, 16), (200, 49),
             (30, 3), (30, 7), (59, 14), (60, 14), (61, 15), (64, 15), (1514, 300)]
    frames = []
    for length, beat in cases:
        frames.append(random_frame(rng, length, underrun_at=beat, tag=rng.randrange(1024)))
        frames.append(random_frame(rng, rng.choice([20, 64, 101]), tag=rng.randrange(1024)))
    bench.queue = list(frames)
    await bench.run(20000)
    dut.u_chk.allow_underrun.value = 0

    wire = decode(bench.lanes)
    assert len(wire) == len(frames), "%d frames on the wire, %d sent" % (len(wire), len(frames))
    for w, f in zip(wire, frames):
        if f.underrun_at is None:
            assert w["body"] == expected_wire(f) and not w["error"], "frame after an underrun differs"
        else:
            check_underrun_frame(bench, w, f)
        if w["gap"] is not None:
            assert w["gap"] >= MIN_GAP, "gap %d" % w["gap"]
    assert bench.ev_underrun == len(cases)
    assert bench.ev_frame == len(frames)
    assert len(bench.ts) == len(frames)
    assert [tag for _, _, _, tag in bench.ts] == [f.tag for f in frames]
    # the report keeps its fixed distance from the Start when the first beat itself is missing
    assert [cycle for cycle, _, _, _ in bench.ts] == [w["start"] + TS_DELAY for w in wire]
