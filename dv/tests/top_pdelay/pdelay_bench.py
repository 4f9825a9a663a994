# =============================================================================
# pdelay_bench.py : peer-delay partners, register reads and model replay
# =============================================================================
import hsr_frames as hf
import node_model as nm
import pdelay_model as pm
from pdelay_model import UNIT, Event, FreeClock
from tm_ptp_peer import PdelayPeer, PeerClock

ADDEND_NS = 3
# the fraction's low 16 bits are zero, so free-running differences are whole multiples of a cycle
ADDEND_FRAC = 0x33330000
CLOCK_ID = 0x02AA00FFFE000001
PEER_CLOCK_ID = (0x0011_22FF_FE33_4400, 0x0011_22FF_FE33_4401)
PEER_MAC = (bytes.fromhex("02CC00000A01"), bytes.fromhex("02CC00000B01"))
PTP_CFG_VALUE = 0x00FD_0105
DELAY_TOLERANCE_NS = 3.2
IRQ_FAULTS = 1 << 7 | 1 << 8
# a frame still queued for the host when a reset empties the buffer is lost with it
HELD_AT_RESET = 4096


def ns_fixed(value_ns):
    """Latency and asymmetry registers, ns in 16.16."""
    return round(value_ns * UNIT) & pm.MASK32


def delay_fixed(value_ns):
    """Delay registers and bounds, in units of 2^-8 ns."""
    return round(value_ns * pm.BOUND_SCALE) & pm.MASK32


class PdelayBench:

    def __init__(self, env):
        self.env = env
        self.clock = FreeClock(ADDEND_NS, ADDEND_FRAC)
        self.peers = {}
        self.reads = []
        self.models = None

    async def setup(self, clock_id=CLOCK_ID, ptp_cfg=PTP_CFG_VALUE):
        env = self.env
        await env.write(nm.REG["PHC_ADDEND_FRAC"], ADDEND_FRAC)
        await env.write(nm.REG["PHC_ADDEND_NS"], ADDEND_NS)
        await env.write(pm.CLOCK_ID_HI, clock_id >> 32)
        await env.write(pm.CLOCK_ID_LO, clock_id & pm.MASK32)
        await env.write(pm.PTP_CFG, ptp_cfg)

    def peer(self, port, **options):
        options.setdefault("clock", PeerClock())
        peer = PdelayPeer(self.env, port, PEER_CLOCK_ID[port], PEER_MAC[port], **options)
        self.peers[port] = peer
        return peer

    async def enable(self, port, responder=True, initiator=True, one_step=False, depth=0, interval=2000,
                     loss_limit=None, bounds=None):
        env = self.env
        await env.write(pm.register(pm.PD_INTERVAL, port), interval)
        if loss_limit is not None:
            await env.write(pm.register(pm.PD_LOSS_LIMIT, port), loss_limit)
        if bounds is not None:
            await env.write(pm.register(pm.PD_MIN_DELAY, port), delay_fixed(bounds[0]))
            await env.write(pm.register(pm.PD_MAX_DELAY, port), delay_fixed(bounds[1]))
        ctrl = (pm.CTRL_RESPONDER if responder else 0) | (pm.CTRL_INITIATOR if initiator else 0)
        ctrl |= (pm.CTRL_ONE_STEP if one_step else 0) | depth << 8
        await env.write(pm.register(pm.PD_CTRL, port), ctrl)
        return env.now()

    async def clear_irq(self):
        await self.env.write(pm.IRQ_STATUS, IRQ_FAULTS)

    # register reads -------------------------------------------------------------------
    async def read48(self, offset):
        low = await self.env.read(offset)
        high = await self.env.read(offset + 4)
        return (high & 0xFFFF) << 32 | low

    async def snapshot(self, tag, ports=(nm.PORT_A, nm.PORT_B)):
        env = self.env
        cycle = env.now()
        seen = {}
        for port in ports:
            seen[port] = {
                "PD_STATUS": await env.read(pm.register(pm.PD_STATUS, port)),
                "PD_DELAY": await env.read(pm.register(pm.PD_DELAY, port)),
                "PD_NRR": await env.read(pm.register(pm.PD_NRR, port)),
                "counters": [await self.read48(pm.counter_offset(port, k)) for k in range(6)],
            }
        irq = await env.read(pm.IRQ_STATUS)
        for port in ports:
            seen[port]["irq"] = bool(irq >> pm.IRQ_FAULT_BIT[port] & 1)
        self.reads.append((cycle, tag, seen))
        return seen

    async def read_status(self, tag, port):
        """PD_STATUS alone, for a read inside an exchange where counters may be moving."""
        cycle = self.env.now()
        value = await self.env.read(pm.register(pm.PD_STATUS, port))
        self.reads.append((cycle, tag, {port: {"PD_STATUS": value}}))
        return value

    # model replay ---------------------------------------------------------------------
    def latency_at(self, port, offset, cycle):
        register = pm.latency_register(offset, port)
        value, written_at = 0, -1
        for when, where, written, _ in self.env.writes:
            if where == register and when <= cycle:
                value, written_at = written, when
        if any(written_at < reset <= cycle for reset in self.env.resets):
            value = 0
        return pm.signed(value, 32)

    def host_times(self, port):
        times = {}
        for frame in self.env.host.received:
            if frame.ingress_port == port and frame.kind == nm.KIND_PDELAY:
                value = frame.timestamp
                units = ((value >> 48) * pm.NS_PER_SEC + (value >> 16 & pm.MASK32)) * UNIT + (value & 0xFFFF)
                times.setdefault(bytes(frame.data), []).append(units)
        return times

    def events(self, port):
        env = self.env
        ring = env.rings[port]
        ring.collect()
        env.host.collect()
        events = [Event(cycle, "write", offset=offset, value=value) for cycle, offset, value, _ in env.writes]
        events += [Event(cycle, "reset") for cycle in env.resets[1:]]
        host = self.host_times(port)
        for record in ring.sent:
            if not record.sent or not nm.fcs_ok(record.wire):
                continue
            data = bytes(record.wire[:-4])
            times = host.get(data, [])
            stamp = self.clock.rx(record.start + 1, self.latency_at(port, pm.PHY_RX_LAT, record.start))
            events.append(Event(record.end, "rx", data=data, stamp=stamp, end=record.end,
                                ptp_time=times.pop(0) if times else None))
        for frame in ring.received:
            if frame.bad or not frame.fcs_good:
                continue
            stamp = self.clock.tx(frame.start + 1, self.latency_at(port, pm.PHY_TX_LAT, frame.start))
            events.append(Event(frame.start, "tx", data=bytes(frame.data), stamp=stamp, end=frame.end))
        events += [Event(cycle, "snapshot", tag=tag) for cycle, tag, _ in self.reads]
        return events

    def replay(self, ports=(nm.PORT_A, nm.PORT_B)):
        self.models = {}
        for port in ports:
            model = pm.PortModel(port, self.env.own_mac)
            self.models[port] = model.run(self.events(port))
        return self.models

    def check(self, ports=(nm.PORT_A, nm.PORT_B)):
        """Frames sent by the block and every register read against the model."""
        models = self.replay(ports)
        errors = []
        for port in ports:
            errors += models[port].errors
            errors += models[port].schedule_errors(self.requests(port), self.env.now())
            errors += models[port].unanswered(self.env.now())
            for cycle, tag, seen in self.reads:
                if port not in seen:
                    continue
                wanted = models[port].snapshots[tag]
                got = seen[port]
                for name in ("PD_STATUS", "PD_DELAY", "PD_NRR", "irq"):
                    if name in got and got[name] != wanted[name]:
                        errors.append("ring %s %s at %s (cycle %d): read %s, model %s"
                                      % ("AB"[port], name, tag, cycle, fmt(got[name]), fmt(wanted[name])))
                        if name == "irq":
                            errors.append("ring %s faults in the model: %s" % ("AB"[port], models[port].faults[-4:]))
                for index, name in enumerate(pm.COUNTER_NAMES):
                    if "counters" in got and got["counters"][index] != wanted["counters"][index]:
                        errors.append("ring %s %s at %s: read %d, model %d"
                                      % ("AB"[port], name, tag, got["counters"][index], wanted["counters"][index]))
            errors += self.delivery_errors(port)
        for peer in self.peers.values():
            errors += ["partner %s: %s" % ("AB"[peer.port], text) for text in peer.errors]
        for text in errors[:40]:
            self.env.log.error(text)
        return errors

    def delivery_errors(self, port):
        """Every good peer-delay frame of the partner reaches the host, and never the interlink."""
        env = self.env
        host = self.host_times(port)
        windows = [(reset, self.port_enabled_after(reset, port)) for reset in env.resets]
        errors = []
        for record in env.rings[port].sent:
            if not record.sent or not nm.fcs_ok(record.wire) or pm.parse_pdelay(record.wire[:-4]) is None:
                continue
            if any(begin - 8 <= record.start <= end + 8 for begin, end in windows):
                continue
            if not host.get(bytes(record.wire[:-4])):
                if any(record.end <= reset <= record.end + HELD_AT_RESET for reset in env.resets[1:]):
                    continue
                errors.append("ring %s: peer-delay frame ending at cycle %d not delivered to the host"
                              % ("AB"[port], record.end))
            else:
                host[bytes(record.wire[:-4])].pop(0)
        # an HSR-tagged frame to the peer-delay address is an HSR frame and reaches the
        # interlink untagged, so only copies of the untagged frames sent count here
        env.il.collect()
        untagged = {bytes(record.wire[:-4]) for ring in env.rings.values() for record in ring.sent
                    if pm.parse_pdelay(record.wire[:-4]) is not None}
        errors += ["peer-delay frame on the interlink at cycle %d" % frame.start for frame in env.il.received
                   if bytes(frame.data) in untagged]
        return errors[:8]

    def port_enabled_after(self, reset, port):
        """Cycle of the first CTRL write after a reset that enables the ring port (reset leaves it
        disabled), or the end of time."""
        for cycle, offset, value, _ in self.env.writes:
            if cycle >= reset and offset == nm.REG["CTRL"] and value >> port & 1:
                return cycle
        return float("inf")

    def requests(self, port):
        """Start cycles of the block's Pdelay_Req frames on a port."""
        out = []
        for frame in self.env.rings[port].received:
            message = pm.parse_pdelay(frame.data)
            if message is not None and message.message_type == pm.PDELAY_REQ:
                out.append(frame.start)
        return out


def fmt(value):
    if isinstance(value, bool):
        return str(value)
    return "0x%08X" % value


def delay_ns(register_value):
    return pm.signed(register_value, 32) / pm.BOUND_SCALE


# -----------------------------------------------------------------------------
# Dissector fields
# -----------------------------------------------------------------------------
PDELAY_FIELDS = [
    "ptp.v2.majorsdoid", "ptp.v2.messagetype", "ptp.v2.minorversionptp", "ptp.v2.versionptp",
    "ptp.v2.messagelength", "ptp.v2.domainnumber", "ptp.v2.minorsdoid", "ptp.v2.flags",
    "ptp.v2.correction.ns", "ptp.v2.correction.subns", "ptp.v2.clockidentity", "ptp.v2.sourceportid",
    "ptp.v2.sequenceid", "ptp.v2.controlfield", "ptp.v2.logmessageperiod",
    "ptp.v2.pdrq.origintimestamp.seconds", "ptp.v2.pdrq.origintimestamp.nanoseconds",
    "ptp.v2.pdrs.requestreceipttimestamp.seconds", "ptp.v2.pdrs.requestreceipttimestamp.nanoseconds",
    "ptp.v2.pdrs.requestingportidentity", "ptp.v2.pdrs.requestingsourceportid",
    "ptp.v2.pdfu.responseorigintimestamp.seconds", "ptp.v2.pdfu.responseorigintimestamp.nanoseconds",
    "ptp.v2.pdfu.requestingportidentity", "ptp.v2.pdfu.requestingsourceportid",
    "eth.dst", "eth.src", "eth.type",
]


def decoded_mismatches(data, row, message, own_mac):
    def number(name):
        return hf.tshark_int(row.get(name))

    expect = {
        "ptp.v2.majorsdoid": message.sdo, "ptp.v2.messagetype": message.message_type,
        "ptp.v2.minorversionptp": 0, "ptp.v2.versionptp": 2, "ptp.v2.messagelength": 54,
        "ptp.v2.domainnumber": message.domain, "ptp.v2.minorsdoid": 0, "ptp.v2.flags": message.flags,
        "ptp.v2.correction.ns": message.correction >> 16, "ptp.v2.clockidentity": message.source.clock,
        "ptp.v2.sourceportid": message.source.port, "ptp.v2.sequenceid": message.sequence_id,
        "ptp.v2.controlfield": 5, "ptp.v2.logmessageperiod": pm.signed(message.log_interval, 8),
        "eth.type": pm.ETYPE_PTP,
    }
    prefix = {pm.PDELAY_REQ: "ptp.v2.pdrq.origintimestamp", pm.PDELAY_RESP: "ptp.v2.pdrs.requestreceipttimestamp",
              pm.PDELAY_RESP_FU: "ptp.v2.pdfu.responseorigintimestamp"}[message.message_type]
    if message.message_type == pm.PDELAY_REQ and message.sdo == 1:
        # the dissector reads an 802.1AS Pdelay_Req body as reserved, so its bytes are checked here
        expect[prefix + ".seconds"] = None
        expect[prefix + ".nanoseconds"] = None
        body = bytes(data[14 + 34:14 + 54])
        if body != bytes(20):
            out_of_band = ["type 0x2 seq %d: reserved body %s" % (message.sequence_id, body.hex())]
        else:
            out_of_band = []
    else:
        expect[prefix + ".seconds"] = message.timestamp.seconds
        expect[prefix + ".nanoseconds"] = message.timestamp.nanoseconds
        out_of_band = []
    if message.message_type != pm.PDELAY_REQ:
        tag = "pdrs" if message.message_type == pm.PDELAY_RESP else "pdfu"
        expect["ptp.v2.%s.requestingportidentity" % tag] = message.requesting.clock
        expect["ptp.v2.%s.requestingsourceportid" % tag] = message.requesting.port
    out = out_of_band
    for name, value in expect.items():
        got = number(name)
        if got != value:
            out.append("type 0x%X seq %d: %s decoded %r, expected %r" % (message.message_type, message.sequence_id,
                                                                        name, row.get(name), value))
    addresses = (hf.mac_int(row.get("eth.dst") or "0"), hf.mac_int(row.get("eth.src") or "0"))
    if addresses != (nm.mac_int(pm.PDELAY_MAC), nm.mac_int(own_mac)):
        out.append("addresses decoded %s from %s" % (row.get("eth.dst"), row.get("eth.src")))
    return out
