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

    def __init__(self, dut, port, clock, lane_starts=False):
        name = "a" if port == nm.PORT_A else "b"
        self.port = port
        self.lane_starts = lane_starts
        source = LaneSource if lane_starts else XgmiiSource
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

    def send(self, data, ident=None, corrupt=None, preamble=PREAMBLE, wire=None, lane=0):
        """Queue a frame (without FCS); corrupt is a function applied to the wire bytes. A Start
        in a lane other than 0 needs the lane-start source."""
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

        self.sent.append(record)
        frame = XgmiiFrame(bytearray(preamble) + bytearray(wire), tx_complete=done)
        if self.lane_starts:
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
