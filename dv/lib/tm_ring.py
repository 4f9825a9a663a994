# =============================================================================
# tm_ring.py : XGMII ring neighbours of the node
# =============================================================================
from cocotbext.eth import XgmiiFrame, XgmiiSink, XgmiiSource
from cocotbext.eth.constants import XgmiiCtrl

import node_model as nm

CLOCK_STEPS = 3200
PREAMBLE = bytes([0x55] * 7 + [0xD5])


def cycle_of(steps):
    return int(steps) // CLOCK_STEPS


class SentFrame:

    def __init__(self, port, wire, ident, preamble_ok):
        self.port = port
        self.wire = wire
        self.ident = ident
        self.preamble_ok = preamble_ok
        self.xgmii = None

    @property
    def start(self):
        return cycle_of(self.xgmii.sim_time_start)

    @property
    def end(self):
        return cycle_of(self.xgmii.sim_time_end)

    @property
    def sent(self):
        return self.xgmii is not None and self.xgmii.sim_time_end is not None

    def arrival(self):
        return nm.RingArrival(port=self.port, data=self.wire, start=self.start, end=self.end,
                              preamble_ok=self.preamble_ok, ident=self.ident)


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

    def __init__(self, dut, port, clock):
        name = "a" if port == nm.PORT_A else "b"
        self.port = port
        self.source = XgmiiSource(getattr(dut, "xgmii_%s_rxd" % name), getattr(dut, "xgmii_%s_rxc" % name),
                                  clock)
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
        elif mode == "dic":
            self.source.enable_dic = True
            self.source.ifg = 12
        else:
            raise ValueError(mode)

    def send(self, data, ident=None, corrupt=None, preamble=PREAMBLE, wire=None):
        """Queue a frame (without FCS); corrupt is a function applied to the wire bytes."""
        if wire is None:
            wire = bytes(data) + nm.fcs_bytes(bytes(data))
        if corrupt is not None:
            wire = corrupt(wire)
        record = SentFrame(self.port, wire, ident, preamble == PREAMBLE)

        # the source queues a copy, so the timestamps come back through the callback
        def done(frame, record=record):
            record.xgmii = frame

        self.sent.append(record)
        self.source.send_nowait(XgmiiFrame(bytearray(preamble) + bytearray(wire), tx_complete=done))
        return record

    def collect(self):
        while not self.sink.empty():
            self.received.append(EgressFrame(self.port, self.sink.recv_nowait(compact=False)))
        return self.received

    def idle(self):
        return self.source.empty() and not self.source.active

    def arrivals(self):
        return [f.arrival() for f in self.sent if f.sent]
