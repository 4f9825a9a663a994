# =============================================================================
# tm_ptp_peer.py : peer-delay link partner on one ring port
# =============================================================================
"""The partner sends on the port's XGMII input and watches the port's output.
Every time it keeps is an integer in units of 2^-16 ns of its own clock."""

from types import SimpleNamespace

import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

import pdelay_model as pm
import tm_ptp
from pdelay_model import ONE, UNIT, PortIdentity, Timestamp
from tm_ring import CLOCK_STEPS

PS_PER_NS = 1000
LANE_PS = 800
SFD_LANE = 3
PPB = 10**9


def sfd_ps(start_cycle, lane=0):
    """Pin time of the SFD of a frame whose Start is on the pins in `lane` of start_cycle."""
    position = 4 * start_cycle + lane + SFD_LANE
    return position // 4 * CLOCK_STEPS + position % 4 * LANE_PS + CLOCK_STEPS


# -----------------------------------------------------------------------------
# Clock of the partner
# -----------------------------------------------------------------------------
class PeerClock:
    """offset_ns at simulation time zero, running rate_ppb fast (negative: slow)."""

    def __init__(self, offset_ns=0, rate_ppb=0):
        self.offset = offset_ns * UNIT
        self.rate_ppb = rate_ppb

    def at(self, ps):
        return self.offset + (ps * (PPB + self.rate_ppb) * UNIT) // (PPB * PS_PER_NS)

    def step(self, seconds=0, nanoseconds=0):
        self.offset += (seconds * pm.NS_PER_SEC + nanoseconds) * UNIT


def split(units):
    """Timestamp field in whole nanoseconds and the fraction left over."""
    return Timestamp.from_units(units), units & 0xFFFF


# -----------------------------------------------------------------------------
# Partner
# -----------------------------------------------------------------------------
class PdelayPeer:

    def __init__(self, env, port, clock_id, mac, one_step=False, clock=None, cable_ns=(100.0, 100.0),
                 phy_ns=(0.0, 0.0), interval=0, turnaround=40, request_correction=0x1234, domain=0, sdo=0):
        self.env = env
        self.port = port
        self.ring = env.rings[port]
        self.clk = env.dut.clk
        self.identity = PortIdentity(clock_id, 1)
        self.mac = bytes(mac)
        self.one_step = one_step
        self.clock = clock if clock is not None else PeerClock()
        # to_us is the partner-to-block direction, from_us the other
        self.cable_to_us_ps, self.cable_from_us_ps = [round(v * PS_PER_NS) for v in cable_ns]
        self.phy_tx_ps, self.phy_rx_ps = [round(v * PS_PER_NS) for v in phy_ns]
        self.interval = interval
        self.turnaround = turnaround
        self.request_correction = request_correction
        self.domain = domain
        self.sdo = sdo
        self.respond = True
        self.faults = {}
        self.errors = []
        self.sent = []
        self.seen = []
        self.requests_seen = []
        self.measurements = []
        self.sequence = 0
        self.latest = None
        self.previous = None
        self.ratio = ONE
        self.next_request = None
        self.pending = []
        self.quiet = 0
        self.position = 0
        self.task = None

    # control ---------------------------------------------------------------------------
    def start(self):
        self.position = len(self.ring.received)
        if self.interval:
            self.next_request = self.env.now() + self.interval
        self.task = cocotb.start_soon(self.run())
        return self

    def stop(self):
        if self.task is not None:
            self.task.cancel()
            self.task = None

    def fault(self, name, count=1):
        """drop_response, drop_follow_up, answer_twice, foreign_identity or request_while_busy."""
        self.faults[name] = self.faults.get(name, 0) + count

    def take_fault(self, name):
        if self.faults.get(name, 0) > 0:
            self.faults[name] -= 1
            return True
        return False

    def set_cable(self, to_us_ns, from_us_ns):
        self.cable_to_us_ps = round(to_us_ns * PS_PER_NS)
        self.cable_from_us_ps = round(from_us_ns * PS_PER_NS)

    def set_phy(self, tx_ns, rx_ns):
        self.phy_tx_ps = round(tx_ns * PS_PER_NS)
        self.phy_rx_ps = round(rx_ns * PS_PER_NS)

    def mean_cable_ns(self):
        return (self.cable_to_us_ps + self.cable_from_us_ps + self.phy_tx_ps + self.phy_rx_ps) / 2 / PS_PER_NS

    # stamps of the partner -------------------------------------------------------------
    def rx_stamp(self, start_cycle):
        return self.clock.at(sfd_ps(start_cycle) + self.cable_from_us_ps + self.phy_rx_ps)

    def tx_stamp(self, start_cycle):
        return self.clock.at(sfd_ps(start_cycle) - self.cable_to_us_ps - self.phy_tx_ps)

    # main loop -------------------------------------------------------------------------
    async def run(self):
        while True:
            await RisingEdge(self.clk)
            now = self.env.now()
            self.quiet = self.quiet + 1 if self.ring.idle() else 0
            self.ring.collect()
            while self.position < len(self.ring.received):
                frame = self.ring.received[self.position]
                self.position += 1
                self.receive(frame)
            ready = [item for item in self.pending if item[0] <= now]
            if ready and (not ready[0][2] or self.quiet >= 8):
                item = ready[0]
                self.pending.remove(item)
                item[1]()
                if item[2]:
                    continue
            if self.next_request is not None and now >= self.next_request:
                self.next_request += self.interval
                self.send_request()
                if self.take_fault("request_while_busy"):
                    self.send_request()

    def transmit(self, message, done=None):
        data = tm_ptp.ptp_frame(message, self.mac, dst=tm_ptp.PDELAY_GROUP)
        record = self.ring.send(data, ident=("peer", self.port, message.message_type, message.sequence_id))
        record.message = message
        self.sent.append(record)
        if done is not None:
            cocotb.start_soon(self.after_sent(record, done))
        self.quiet = 0
        return record

    async def after_sent(self, record, done):
        while not record.sent:
            await RisingEdge(self.clk)
        done(record)

    # frames of the block ---------------------------------------------------------------
    def receive(self, frame):
        if frame.bad or not frame.fcs_good:
            return
        message = pm.parse_pdelay(frame.data)
        if message is None:
            return
        stamp = self.rx_stamp(frame.start)
        self.seen.append((frame, message, stamp))
        if message.message_type == pm.PDELAY_REQ:
            self.requests_seen.append((frame, message, stamp))
            if self.respond:
                self.answer(message, stamp)
        elif message.message_type in (pm.PDELAY_RESP, pm.PDELAY_RESP_FU):
            self.response(frame, message, stamp)

    # responder -------------------------------------------------------------------------
    def answer_fields(self, request):
        requesting = (request.source.clock, request.source.port)
        if self.take_fault("foreign_identity"):
            requesting = (requesting[0], requesting[1] ^ 0x10)
        return dict(requesting=requesting, domain=request.domain, major_sdo=request.sdo,
                    clock_identity=self.identity.clock, port_number=self.identity.port)

    def answer(self, request, t2):
        fields = self.answer_fields(request)
        twice = self.take_fault("answer_twice")
        drop_response = self.take_fault("drop_response")
        drop_follow_up = self.take_fault("drop_follow_up")
        due = self.env.now() + self.turnaround
        for copy in range(2 if twice else 1):
            if self.one_step:
                self.pending.append((due + copy, lambda f=fields, r=request, t=t2, d=drop_response and not copy:
                                     cocotb.start_soon(self.send_one_step(f, r, t, d)), True))
            else:
                self.pending.append((due + copy, lambda f=fields, r=request, t=t2, d=drop_response and not copy,
                                     u=drop_follow_up and not copy: self.send_two_step(f, r, t, d, u), False))

    async def send_one_step(self, fields, request, t2, drop):
        # queued between edges, the frame starts at the next rising edge, so its stamp is known here
        await FallingEdge(self.clk)
        planned = self.env.now() + 1
        t3 = self.tx_stamp(planned)
        message = tm_ptp.pdelay_resp(request.sequence_id, two_step=False,
                                     correction=request.correction + t3 - t2, **fields)
        if drop:
            return

        def check(record, planned=planned):
            if record.start != planned:
                self.errors.append("one-step response planned for cycle %d left at %d" % (planned, record.start))

        self.transmit(message, check)

    def send_two_step(self, fields, request, t2, drop_response, drop_follow_up):
        t2_field, t2_fraction = split(t2)
        response = tm_ptp.pdelay_resp(request.sequence_id, two_step=True, correction=-t2_fraction,
                                      timestamp=(t2_field.seconds, t2_field.nanoseconds), **fields)

        def follow(record):
            t3_field, t3_fraction = split(self.tx_stamp(record.start))
            if not drop_follow_up:
                self.transmit(tm_ptp.pdelay_resp_follow_up(
                    request.sequence_id, correction=request.correction + t3_fraction,
                    timestamp=(t3_field.seconds, t3_field.nanoseconds), **fields))

        if drop_response:
            # the follow-up still goes, stamped as if the response had left now
            follow(SimpleNamespace(start=self.env.now()))
            return
        self.transmit(response, follow)

    # initiator -------------------------------------------------------------------------
    def send_request(self):
        message = tm_ptp.pdelay_req(self.sequence & 0xFFFF, domain=self.domain, major_sdo=self.sdo,
                                    correction=self.request_correction, clock_identity=self.identity.clock,
                                    port_number=self.identity.port, control=pm.CONTROL_FIELD)
        exchange = {"sequence_id": self.sequence & 0xFFFF, "t1": None, "response": None, "t4": None,
                    "follow_up": None, "cycle": self.env.now()}
        self.sequence += 1
        self.latest = exchange

        def stamped(record, exchange=exchange):
            exchange["t1"] = self.tx_stamp(record.start)
            self.finish(exchange)

        self.transmit(message, stamped)

    def response(self, frame, message, stamp):
        exchange = self.latest
        if (exchange is None or message.sequence_id != exchange["sequence_id"]
                or message.requesting != self.identity):
            return
        if message.message_type == pm.PDELAY_RESP:
            if exchange["response"] is None:
                exchange["response"] = message
                exchange["t4"] = stamp
        elif exchange["follow_up"] is None:
            exchange["follow_up"] = message
        self.finish(exchange)

    def finish(self, exchange):
        """meanLinkDelay of IEEE 1588-2019, section 11.4, from the block's answers."""
        response = exchange["response"]
        if exchange.get("done") or exchange["t1"] is None or response is None:
            return
        if response.two_step:
            follow_up = exchange["follow_up"]
            if follow_up is None:
                return
            t3 = follow_up.timestamp.units() + follow_up.correction
            turnaround = (t3 - response.timestamp.units() + response.correction
                          - self.request_correction)
            if self.previous is not None and exchange["t4"] > self.previous[1]:
                ratio = ((t3 - self.previous[0]) << 32) // (exchange["t4"] - self.previous[1])
                # a set or step of the block's clock between exchanges gives no ratio
                if pm.ratio_in_bound(ratio):
                    self.ratio = ratio
            self.previous = (t3, exchange["t4"])
        else:
            turnaround = response.correction - self.request_correction
        exchange["done"] = True
        round_trip = ((exchange["t4"] - exchange["t1"]) * self.ratio) >> 32
        delay = (round_trip - turnaround) / 2 / UNIT
        self.measurements.append({"sequence_id": exchange["sequence_id"], "delay_ns": delay,
                                  "turnaround": turnaround, "cycle": self.env.now()})


