# =============================================================================
# tm_ring.py : XGMII ring neighbours of the node
# =============================================================================
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.eth import XgmiiFrame, XgmiiSink, XgmiiSource
from cocotbext.eth.constants import XgmiiCtrl

import node_model as nm

CLOCK_STEPS = 3200
PREAMBLE = bytes([0x55] * 7 + [0xD5])
LANES = 4
IDLE_WORD = 0x07070707
# a Start may follow the last FCS byte by 12 bytes at the earliest, the Terminate included
LINE_GAP = 11


def cycle_of(steps):
    return int(steps) // CLOCK_STEPS


def sfd_place(start, lane):
    """Cycle and lane of the SFD of a frame whose Start is in `lane` of cycle `start`."""
    position = LANES * start + lane + len(PREAMBLE) - 1
    return position // LANES, position % LANES


# -----------------------------------------------------------------------------
# Source with a chosen Start lane
# -----------------------------------------------------------------------------
class LaneSource:
    """XGMII source whose frames may start in any lane. A frame in lane 0 leaves as the line
    pacing of the library source places it, so both sources give lane-0 frames the same cycles."""

    def __init__(self, data, ctrl, clock):
        self.data = data
        self.ctrl = ctrl
        self.clock = clock
        self.queue = deque()
        self.active = False
        self.enable_dic = False
        self.ifg = 15
        self.data.setimmediatevalue(IDLE_WORD)
        self.ctrl.setimmediatevalue(0xF)
        cocotb.start_soon(self._run())

    def send_nowait(self, frame, lane=0):
        self.queue.append((frame, lane))

    def empty(self):
        return not self.queue

    def count(self):
        return len(self.queue)

    def idle(self):
        return self.empty() and not self.active

    async def _run(self):
        lanes = deque()
        frame = None
        free_from = 0
        while True:
            await RisingEdge(self.clock)
            now = get_sim_time()
            base = LANES * cycle_of(now)

            # next frame, once the gap behind the last Terminate allows its Start in this cycle
            if frame is None and self.queue:
                candidate, lane = self.queue[0]
                start = max(free_from, base)
                start += (lane - start) % LANES
                if start < base + LANES:
                    self.queue.popleft()
                    frame = candidate
                    frame.start_lane = lane
                    frame.sim_time_start = now + CLOCK_STEPS // LANES * lane
                    body = bytes(frame.data)
                    lanes.extend([(XgmiiCtrl.IDLE, 1)] * lane + [(XgmiiCtrl.START, 1)]
                                 + [(b, 0) for b in body[1:]] + [(XgmiiCtrl.TERM, 1)])
                    self.active = True

            data = 0
            ctrl = 0
            for lane in range(LANES):
                if lanes:
                    value, control = lanes.popleft()
                    if frame is not None and not lanes:
                        frame.sim_time_end = now + CLOCK_STEPS // LANES * lane
                        free_from = base + lane + LINE_GAP
                        done, frame = frame, None
                        done.handle_tx_complete()
                else:
                    value, control = XgmiiCtrl.IDLE, 1
                data |= value << (8 * lane)
                ctrl |= control << lane
            self.data.value = data
            self.ctrl.value = ctrl
            if frame is None:
                self.active = False


# -----------------------------------------------------------------------------
# Source with a chosen gap before each Start
# -----------------------------------------------------------------------------
class GapSource:
    """XGMII source that places each Start a given number of bytes (Terminate and Idles) after the
    last FCS byte of the frame before, so the lane of the Start follows from the gap. A frame
    without a gap starts in its own lane at least LINE_GAP + 1 bytes after that FCS byte."""

    def __init__(self, data, ctrl, clock):
        self.data = data
        self.ctrl = ctrl
        self.clock = clock
        self.queue = deque()
        self.active = False
        self.data.setimmediatevalue(IDLE_WORD)
        self.ctrl.setimmediatevalue(0xF)
        cocotb.start_soon(self._run())

    def send_nowait(self, frame, lane=0, gap=None):
        assert gap is None or gap >= LANES, "a gap of %s bytes leaves no room for the Terminate" % gap
        self.queue.append((frame, lane, gap))

    def empty(self):
        return not self.queue

    def count(self):
        return len(self.queue)

    def idle(self):
        return self.empty() and not self.active

    def _start_position(self, base, last_fcs, lane, gap):
        if last_fcs is None:
            return base + lane
        if gap is None:
            start = max(last_fcs + LINE_GAP + 2, base)
            return start + (lane - start) % LANES
        start = last_fcs + gap + 1
        # a frame queued after its place went by keeps the lane its gap gives
        if start < base:
            start += (base - start + LANES - 1) // LANES * LANES
        return start

    async def _run(self):
        lanes = deque()
        frame = None
        last_fcs = None
        while True:
            await RisingEdge(self.clock)
            now = get_sim_time()
            base = LANES * cycle_of(now)

            # next frame, once its Start falls in this cycle
            if frame is None and self.queue:
                candidate, lane, gap = self.queue[0]
                start = self._start_position(base, last_fcs, lane, gap)
                if start < base + LANES:
                    self.queue.popleft()
                    frame = candidate
                    frame.start_lane = start - base
                    frame.sim_time_start = now + CLOCK_STEPS // LANES * frame.start_lane
                    body = bytes(frame.data)
                    lanes.extend([(XgmiiCtrl.IDLE, 1)] * frame.start_lane + [(XgmiiCtrl.START, 1)]
                                 + [(b, 0) for b in body[1:]] + [(XgmiiCtrl.TERM, 1)])
                    self.active = True

            data = 0
            ctrl = 0
            for lane in range(LANES):
                if lanes:
                    value, control = lanes.popleft()
                    if frame is not None and not lanes:
                        frame.sim_time_end = now + CLOCK_STEPS // LANES * lane
                        last_fcs = base + lane - 1
                        done, frame = frame, None
                        done.handle_tx_complete()
                else:
                    value, control = XgmiiCtrl.IDLE, 1
                data |= value << (8 * lane)
                ctrl |= control << lane
            self.data.value = data
            self.ctrl.value = ctrl
            if frame is None:
                self.active = False


def deficit_idle_gaps(sizes, lane=0):
    """Gaps in bytes before each frame after the first, as a deficit idle count sender places them:
    every Start in lane 0, a gap of 12 bytes shrunk to 9 or stretched to 15, the deficit never
    above 3, so the gaps average 12. sizes count each frame's bytes with FCS."""
    gaps = []
    deficit = 0
    start = lane
    for size in sizes[:-1]:
        last_fcs = start + len(PREAMBLE) + size - 1
        nominal = last_fcs + LINE_GAP + 2
        shrink = nominal % LANES
        if shrink == 0:
            start = nominal
        elif deficit + shrink < LANES:
            start = nominal - shrink
            deficit += shrink
        else:
            start = nominal - shrink + LANES
            deficit -= LANES - shrink
        gaps.append(start - last_fcs - 1)
    return gaps


def input_gaps(records):
    """Bytes between the last FCS byte of each sent frame and the next Start, from the send records."""
    out = []
    for before, after in zip(records, records[1:]):
        last_fcs = LANES * before.start + before.lane + len(PREAMBLE) + len(before.wire) - 1
        out.append(LANES * after.start + after.lane - last_fcs - 1)
    return out


class SentFrame:

    def __init__(self, port, wire, ident, preamble_ok, lane=0):
        self.port = port
        self.wire = wire
        self.ident = ident
        self.preamble_ok = preamble_ok
        self.lane = lane
        self.xgmii = None

    @property
    def start(self):
        return cycle_of(self.xgmii.sim_time_start)

    @property
    def end(self):
        return cycle_of(self.xgmii.sim_time_end)

    @property
    def sfd(self):
        return sfd_place(self.start, self.lane)

    @property
    def sent(self):
        return self.xgmii is not None and self.xgmii.sim_time_end is not None

    def arrival(self):
        return nm.RingArrival(port=self.port, data=self.wire, start=self.start, end=self.end,
                              preamble_ok=self.preamble_ok, ident=self.ident, lane=self.lane)


class EgressFrame:
    """One frame seen on a ring output, FCS checked and split off."""

    def __init__(self, port, xgmii):
        self.port = port
        self.start = cycle_of(xgmii.sim_time_start) - 1
        self.end = cycle_of(xgmii.sim_time_end) - 1 if xgmii.sim_time_end is not None else None
        raw = bytes(xgmii.data)
        ctrl = xgmii.ctrl if xgmii.ctrl is not None else [0] * len(raw)
        self.truncated = bool(ctrl) and ctrl[-1] == 1
        self.error_char = XgmiiCtrl.ERROR in [b for b, c in zip(raw, ctrl) if c]
        body = raw[:-1] if self.truncated else raw
        self.preamble_ok = body[:8] == PREAMBLE
        frame = body[8:]
        self.wire = frame
        self.data = frame[:-4] if len(frame) >= 4 else frame
        self.fcs = frame[-4:] if len(frame) >= 4 else b""
        self.fcs_good = nm.fcs_bytes(self.data) == self.fcs
        self.stomped = nm.stomped_fcs(self.data) == self.fcs
        self.bad = self.stomped or self.truncated
        self.egress = port


class RingNeighbour:
    """Sends frames into one ring input and collects what the node sends back out."""

    def __init__(self, dut, port, clock, lane_starts=False, gaps=False):
        name = "a" if port == nm.PORT_A else "b"
        self.port = port
        self.lane_starts = lane_starts or gaps
        self.gaps = gaps
        source = GapSource if gaps else LaneSource if lane_starts else XgmiiSource
        self.source = source(getattr(dut, "xgmii_%s_rxd" % name), getattr(dut, "xgmii_%s_rxc" % name), clock)
        self.sink = XgmiiSink(getattr(dut, "xgmii_%s_txd" % name), getattr(dut, "xgmii_%s_txc" % name),
                              clock)
        self.pace("line")
        self.sent = []
        self.received = []

    def pace(self, mode):
        # cocotbext-eth starts a frame once at most 3 gap bytes remain, so an ifg
        # of 15 gives exactly the node's own 12-byte minimum gap with lane-0 Start.
        if mode == "line":
            self.source.enable_dic = False
            self.source.ifg = 15
        elif mode == "dic" and not self.lane_starts:
            self.source.enable_dic = True
            self.source.ifg = 12
        else:
            raise ValueError("pacing %s is not offered by this ring input" % mode)

    def send(self, data, ident=None, corrupt=None, preamble=PREAMBLE, wire=None, lane=0, gap=None):
        """Queue a frame (without FCS); corrupt is a function applied to the wire bytes. A Start
        in a lane other than 0 needs the lane-start source, and a gap the gap source."""
        if gap is not None and not self.gaps:
            raise ValueError("a chosen gap needs a bench built with gap starts")
        if lane and not self.lane_starts:
            raise ValueError("a Start in lane %d needs a bench built with lane starts" % lane)
        if wire is None:
            wire = bytes(data) + nm.fcs_bytes(bytes(data))
        if corrupt is not None:
            wire = corrupt(wire)
        record = SentFrame(self.port, wire, ident, preamble == PREAMBLE, lane)

        # the source queues a copy, so the timestamps come back through the callback
        def done(frame, record=record):
            record.xgmii = frame
            record.lane = getattr(frame, "start_lane", record.lane)

        self.sent.append(record)
        frame = XgmiiFrame(bytearray(preamble) + bytearray(wire), tx_complete=done)
        if self.gaps:
            self.source.send_nowait(frame, lane, gap)
        elif self.lane_starts:
            self.source.send_nowait(frame, lane)
        else:
            self.source.send_nowait(frame)
        return record

    def collect(self):
        while not self.sink.empty():
            self.received.append(EgressFrame(self.port, self.sink.recv_nowait(compact=False)))
        return self.received

    def idle(self):
        return self.source.empty() and not self.source.active

    def arrivals(self):
        return [f.arrival() for f in self.sent if f.sent]
