# =============================================================================
# tm_fabric.py : switch fabric on the interlink and the host port
# =============================================================================
import random

from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamMonitor, AxiStreamSink, AxiStreamSource

import node_model as nm
from tm_ring import cycle_of

SOF = 1
BAD = 2


def host_sideband(port_mask=0, klass=0, redundant=False, ts_request=False, tag=0):
    return ((port_mask & 0xF) << 2 | (klass & 7) << 6 | int(redundant) << 9
            | int(ts_request) << 10 | (tag & 0xFF) << 11)


class StreamFrame:
    """One frame seen on an AXI4-Stream port, split on the start-of-frame bit."""

    def __init__(self, port, data, first_user, last_user, start, end, closed):
        self.port = port
        self.egress = port
        self.data = bytes(data)
        self.first_user = first_user
        self.last_user = last_user
        self.start = start
        self.end = end
        self.closed = closed
        self.sof = bool(first_user & SOF)
        self.bad = bool(last_user & BAD) if closed else True
        self.truncated = not closed
        self.stomped = False
        self.fcs_good = True

    # host sideband on the first beat
    @property
    def ingress_port(self):
        return self.first_user >> 2 & 3

    @property
    def kind(self):
        return self.first_user >> 4 & 0xF

    @property
    def timestamp(self):
        return self.first_user >> 8 & ((1 << 96) - 1)


def split_frames(port, frame):
    """Cut a sink frame wherever a beat carries the start-of-frame bit."""
    data = bytes(frame.tdata)
    users = list(frame.tuser) if isinstance(frame.tuser, list) else [frame.tuser or 0] * len(data)
    start = cycle_of(frame.sim_time_start) - 1
    end = cycle_of(frame.sim_time_end) - 1
    keeps = list(frame.tkeep) if frame.tkeep else [1] * len(data)
    pieces = []
    current = []
    beats = [(data[i:i + 4], users[i:i + 4], keeps[i:i + 4]) for i in range(0, len(data), 4)]
    for index, (chunk, user, keep) in enumerate(beats):
        if index > 0 and user and user[0] & SOF and current:
            pieces.append(current)
            current = []
        current.append((chunk, user, keep))
    if current:
        pieces.append(current)
    out = []
    for number, piece in enumerate(pieces):
        body = bytearray()
        for chunk, user, keep in piece:
            body += bytes(b for b, k in zip(chunk, keep) if k)
        closed = number == len(pieces) - 1
        out.append(StreamFrame(port, body, piece[0][1][0], piece[-1][1][-1],
                               start if number == 0 else None, end if closed else None, closed))
    return out


def random_pause(seed, busy):
    rng = random.Random(seed)
    while True:
        yield rng.random() < busy


class StreamPort:
    """AXI4-Stream pair of the node: frames into s_<name>, frames out of m_<name>."""

    def __init__(self, dut, name, port, clock, seed=1):
        self.port = port
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, "s_" + name), clock)
        self.monitor = AxiStreamMonitor(AxiStreamBus.from_prefix(dut, "s_" + name), clock)
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_" + name), clock)
        self.seed = seed
        self.sent = []
        self.accepted = []
        self.received = []

    def backpressure(self, busy):
        """Random tready low a fraction busy of the cycles; 0 holds it high."""
        if busy:
            self.sink.set_pause_generator(random_pause(self.seed * 31 + 7, busy))
        else:
            self.sink.clear_pause_generator()
            self.sink.pause = False

    def gaps(self, busy):
        """Random tvalid gaps inside frames on the input."""
        if busy:
            self.source.set_pause_generator(random_pause(self.seed * 17 + 3, busy))
        else:
            self.source.clear_pause_generator()
            self.source.pause = False

    def send(self, data, bad=False, sideband=0, sof=True, ident=None, meta=None, extra_sof=()):
        """Queue a frame; extra_sof lists byte offsets (multiples of 4) of beats that also carry SOF."""
        length = len(data)
        user = [0] * length
        for i in range(min(4, length)):
            user[i] = (SOF if sof else 0) | sideband
        for offset in extra_sof:
            for i in range(offset, min(offset + 4, length)):
                user[i] |= SOF
        # the source drives the tuser of each beat's last byte
        last_beat = (length - 1) // 4 * 4
        for i in range(last_beat, length):
            user[i] = (user[i] & ~BAD) | (BAD if bad else 0)
        frame = AxiStreamFrame(tdata=bytes(data), tuser=user)
        self.sent.append({"data": bytes(data), "bad": bad, "sideband": sideband, "ident": ident,
                          "meta": meta or {}})
        self.source.send_nowait(frame)
        return frame

    def idle(self):
        return self.source.empty() and not self.source.active

    def collect(self):
        while not self.sink.empty():
            self.received.extend(split_frames(self.port, self.sink.recv_nowait(compact=False)))
        while not self.monitor.empty():
            self.accepted.extend(split_frames(self.port, self.monitor.recv_nowait(compact=False)))
        return self.received

    def arrivals(self, windows=()):
        """Accepted input frames as the model takes them; frames that meet a reset window are left out."""
        out = []
        last_end = 0
        for frame in self.accepted:
            last_end = frame.end if frame.end is not None else last_end
            if not frame.sof:
                continue
            begin = frame.start if frame.start is not None else last_end
            finish = frame.end if frame.end is not None else last_end
            if any(finish >= low and begin <= high for low, high in windows):
                continue
            side = frame.first_user
            arrival = nm.StreamArrival(port=self.port, data=frame.data, end=frame.end or last_end,
                                       bad=frame.bad and frame.closed, cut=not frame.closed,
                                       ident=None, start=frame.start)
            if self.port == nm.PORT_HOST:
                arrival.raw_mask = side >> 2 & 0xF
                arrival.klass = side >> 6 & 7
                arrival.redundant = bool(side >> 9 & 1)
                arrival.ts_request = bool(side >> 10 & 1)
                arrival.tag = side >> 11 & 0xFF
            out.append(arrival)
        return out
