# =============================================================================
# fwd_bench.py : cycle loop around tm_fwd with parser, table and switch stand-ins
# =============================================================================

import random

import cocotb
from cocotb.triggers import Event, ReadOnly, RisingEdge

import fwd_model as fm
import mode_rules as mr
import tm_defs
import dup_standin
from dup_standin import DupStandIn
from tm_clock import start_clock

HDR_ZERO = dict.fromkeys(tm_defs.HDR_FIELDS, 0)
NPORT = 4
MAX_LEN = 1528
SEQ_BEATS = {(0, 0): 11, (1, 0): 12, (0, 1): 12, (1, 1): 13}
DESC_FIELDS = tm_defs.DESC_FIELDS + ["RCT"]
RING_GAP = 4
IL_GAP = 8
SWEEP_CYCLES = 256


def make_hdr(**fields):
    hdr = dict(HDR_ZERO)
    hdr.update(fields)
    return hdr


stated_length = mr.stated_length
length_error = mr.length_error


def cells(length):
    """Buffer cells of a frame of this many bytes: a 20-byte prefix, then 64-byte cells."""
    return 1 if length <= 44 else 1 + (length - 44 + 63) // 64


def rct_word(frame):
    """Trailer record of the parser: valid frames only, suffix and size matching."""
    if frame.rct is None:
        return 0
    return tm_defs.pack("TM_RCT", VALID=1, SUFFIX=1, LAN=frame.rct["lan"], SEQ=frame.rct["seq"], SIZE=0)


def host_bytes(frame):
    """Bytes of a host frame: addresses, an optional VLAN tag and the EtherType the bench gave it."""
    etype = fm.ETYPE_PTP if frame.host_ptp else 0x88B8
    head = bytes(6) + bytes(6)
    if frame.host_vlan:
        head += b"\x81\x00\x00\x5c"
    head += etype.to_bytes(2, "big")
    return (head + bytes(max(0, frame.length - len(head))))[:frame.length]


class Frame:
    """One frame as the parser reports it."""

    def __init__(self, port, hdr, length, status=0, ptp_seq=0):
        self.port = port
        self.hdr = hdr
        self.length = length
        self.status = status
        self.ptp_seq = ptp_seq
        self.ptp_src = 0
        self.hdr_cycle = None
        self.end_cycle = None
        self.ptp_cycle = None
        self.cfg = None
        self.verdict = None
        self.verdict_cycle = None
        self.decision = None
        self.decision_cycle = None
        self.adm_drop = 0
        self.fate = None
        self.side = None
        self.kind = None
        self.max_len = MAX_LEN
        self.cut = False
        self.verdict_at = None
        self.unbuffered = False
        self.rct = None  # {"seq", "lan"} of a valid trailer
        self.host_ptp = False
        self.host_vlan = False
        self.il_code = None
        self.il_gen = None
        self.il_settle = None
        self.il_ready = None
        self.mode = None
        self.final = None
        self.req_cycle = None


class FwdBench:
    def __init__(self, dut, seed, verdict_delay=(3, 10), ready_rate=0.8, drop_rate=0.0, mark_ready=0.8,
                 cut_rate=0.0, il_verdict_delay=(4, 4)):
        self.dut = dut
        self.seed = seed
        self.il_verdict_delay = il_verdict_delay
        self.rng = random.Random(seed)
        self.source_rng = random.Random(seed + 1)
        self.verdict_delay = verdict_delay
        self.ready_rate = ready_rate
        self.drop_rate = drop_rate
        self.mark_ready = mark_ready
        self.cut_rate = cut_rate
        self.max_len = MAX_LEN
        self.cfg = fm.Config()
        self.mode = mr.Mode()
        self.cycle = 0
        self.reset_all()

    # -------------------------------------------------------------------------
    # state
    # -------------------------------------------------------------------------
    def reset_all(self):
        self.cfg_due = {}
        self.max_len_due = {}
        self.frame_max_len = [self.max_len, self.max_len]
        self.table = DupStandIn(self.seed * 7 + self.cycle)
        self.pulses = {}
        self.frames = [[] for _ in range(NPORT)]
        self.hdr_order = [[] for _ in range(NPORT)]
        self.lookup_order = [[] for _ in range(2)]
        self.decisions = [[] for _ in range(NPORT)]
        self.verdicts_due = {}
        self.adm_due = [{} for _ in range(NPORT)]
        self.adm_last = [0] * NPORT
        self.charge_due = [{} for _ in range(2)]
        self.charge_last = [0, 0]
        self.length_errors = [0, 0]
        self.take_due = {}
        self.takes = []
        self.marks = []
        self.settles_in = []
        self.settles_out = []
        self.events = [dict.fromkeys(mr.EVENTS, 0) for _ in range(NPORT)]
        self.expected_events = [dict.fromkeys(mr.EVENTS, 0) for _ in range(NPORT)]
        self.host_beats = {}
        self.pending_defer = []
        self.fates = [[] for _ in range(2)]
        self.fate_order = [[] for _ in range(2)]
        self.lk_prev = [0, 0]
        self.req_since = [None] * 3
        self.last_take = [None] * 3
        self.last_verdict = [None] * 3
        self.verdict_last = [0] * 3
        self.sweep_until = 0
        self.requests_checked = 0
        self.errors = []
        self.next_free = [self.cycle + 2] * NPORT

    def check(self, condition, message):
        if not condition:
            self.errors.append("cycle %d: %s" % (self.cycle, message))

    # -------------------------------------------------------------------------
    # start and reset
    # -------------------------------------------------------------------------
    async def start(self):
        start_clock(self.dut.clk, 3.2, "ns")
        self.drive_idle()
        self.drive_cfg()
        self.dut.rst.value = 1
        for _ in range(3):
            await RisingEdge(self.dut.clk)
        self.dut.rst.value = 0
        cocotb.start_soon(self.loop())

    async def reset(self, cycles=3, after=None):
        """Reset in the middle of whatever is running; the bench forgets all frames.

        after() runs in the first cycle after reset, before that cycle is driven."""
        self.reset_left = cycles
        self.after_reset = after
        self.reset_done = Event()
        await self.reset_done.wait()

    def drive_idle(self):
        d = self.dut
        for name in ("hdr_valid", "hdr", "ptp_valid", "ptp_seq_id", "ptp_src_crc", "end_valid", "end_status", "end_len",
                     "end_rct", "host_beat", "host_beat_sof", "host_data", "host_start", "host_side", "host_end_valid", "host_end_status", "host_end_len",
                     "adm_valid", "adm_drop", "seq_take", "seq_take_src", "lk_ready", "vd_valid", "vd_code",
                     "vd_forward", "vd_gen", "vd_wait_port", "vd_wait_gen", "dt_settle_valid", "dt_settle_port",
                     "dt_settle_gen", "dt_settle_ok", "mk_ready", "charge_valid", "charge_cut"):
            getattr(d, name).value = 0
        self.reset_left = 0
        self.release = False

    def drive_cfg(self):
        d = self.dut
        c = self.cfg
        d.cfg_mode.value = self.mode.mode
        d.cfg_netid.value = self.mode.netid
        d.cfg_redbox_lan.value = self.mode.redbox_lan
        d.cfg_port_enable.value = c.port_enable
        d.cfg_own_mac.value = c.own_mac
        host = 0
        for n, (valid, addr) in enumerate(c.host_addr):
            host |= ((int(valid) << 48) | addr) << (49 * n)
        d.cfg_host_addr.value = host
        d.cfg_pcp_map.value = sum(m << (27 * n) for n, m in enumerate(c.pcp_map))
        d.cfg_ptp_class.value = c.ptp_class
        d.cfg_sup_class.value = c.sup_class
        self.drive_frame_max_len()

    def drive_frame_max_len(self):
        # the ring MACs hold the MAX_LEN they took at each frame's first beat
        d = self.dut
        d.frame_max_len.value = self.frame_max_len[0] | (self.frame_max_len[1] << 14)

    def set_cfg(self, cfg):
        self.cfg = cfg
        self.drive_cfg()

    def set_mode(self, mode):
        self.mode = mode
        self.drive_cfg()

    def schedule_cfg(self, cycle, cfg):
        """Registers change at the start of a given cycle, in step with the pulses."""
        self.cfg_due[cycle] = cfg

    def sweep(self):
        """Mode change: the table sweeps and takes no LOOKUP until its sweep has ended."""
        self.table.sweep()
        self.sweep_until = self.cycle + SWEEP_CYCLES

    def hold_ready(self, cycles):
        """The table takes no LOOKUP for a while, as its pipeline may require."""
        self.sweep_until = max(self.sweep_until, self.cycle + cycles)

    def verdict_due(self, port, delay):
        """Verdicts of one requester come in request order."""
        due = max(self.cycle + delay, self.verdict_last[port] + 1)
        while port in self.verdicts_due.get(due, {}):
            due += 1
        self.verdict_last[port] = due
        return due

    def schedule_max_len(self, cycle, value):
        """MAX_LEN changes at the start of a given cycle, in step with the pulses."""
        self.max_len_due[cycle] = value

    # -------------------------------------------------------------------------
    # traffic
    # -------------------------------------------------------------------------
    def pulse(self, cycle, port, kind, frame):
        self.pulses.setdefault(cycle, []).append((port, kind, frame))

    def send_ring(self, frame, start=None, gap=5):
        """Schedule the parser pulses of a ring frame from its first beat on."""
        port = frame.port
        first = max(self.next_free[port], self.cycle + 2) if start is None else start
        beats = (frame.length + 3) // 4
        frame.hdr_cycle = first + min(7, beats - 1)
        frame.end_cycle = first + beats - 1
        if frame.hdr["PTP"]:
            seq_beat = SEQ_BEATS[(frame.hdr["VLAN"], frame.hdr["HSR"])]
            frame.ptp_cycle = first + seq_beat if beats - 1 >= seq_beat else frame.end_cycle
            frame.ptp_src = self.source_rng.randrange(1 << 16)
            if beats - 1 < seq_beat:
                frame.ptp_seq = 0
                frame.ptp_src = 0
            self.pulse(frame.ptp_cycle, port, "ptp", frame)
        self.pulse(first, port, "first", frame)
        self.pulse(frame.hdr_cycle, port, "hdr", frame)
        self.pulse(frame.end_cycle, port, "end", frame)
        self.next_free[port] = frame.end_cycle + gap + 1
        self.frames[port].append(frame)
        return frame

    def send_il(self, frame, start=None, stretch=1.0):
        """Interlink frames may pause between beats, so pulses spread out."""
        first = max(self.next_free[fm.PORT_IL], self.cycle + 2) if start is None else start
        beats = (frame.length + 3) // 4
        span = int(beats * stretch)
        frame.hdr_cycle = first + min(int(7 * stretch), span - 1) if beats > 8 else first + span - 1
        frame.end_cycle = max(first + span - 1, frame.hdr_cycle)
        if frame.hdr["PTP"]:
            seq_beat = SEQ_BEATS[(frame.hdr["VLAN"], frame.hdr["HSR"])]
            frame.ptp_cycle = min(max(first + int(seq_beat * stretch), frame.hdr_cycle), frame.end_cycle)
            frame.ptp_src = self.source_rng.randrange(1 << 16)
            if beats - 1 < seq_beat:
                frame.ptp_seq = 0
                frame.ptp_src = 0
                frame.ptp_cycle = frame.end_cycle
            self.pulse(frame.ptp_cycle, fm.PORT_IL, "ptp", frame)
        self.pulse(frame.hdr_cycle, fm.PORT_IL, "hdr", frame)
        self.pulse(frame.end_cycle, fm.PORT_IL, "end", frame)
        self.next_free[fm.PORT_IL] = frame.end_cycle + 2
        self.frames[fm.PORT_IL].append(frame)
        return frame

    def send_host(self, frame, side, start=None):
        first = max(self.next_free[fm.PORT_HOST], self.cycle + 2) if start is None else start
        frame.side = side
        beats = (frame.length + 3) // 4
        frame.hdr_cycle = first
        frame.end_cycle = first + beats - 1
        # the beats reach the decision unit a cycle ahead of the start and end
        data = host_bytes(frame)
        for n in range(beats):
            self.host_beats[first - 1 + n] = (n == 0, int.from_bytes(data[4 * n:4 * n + 4].ljust(4, b"\0"), "little"))
        self.pulse(first, fm.PORT_HOST, "start", frame)
        self.pulse(frame.end_cycle, fm.PORT_HOST, "end", frame)
        self.next_free[fm.PORT_HOST] = frame.end_cycle + 2
        self.frames[fm.PORT_HOST].append(frame)
        return frame

    async def drain(self, limit=2000):
        """Run until every frame is decided and everything queued has gone out."""
        limit += max(0, max(self.next_free) - self.cycle)
        for _ in range(limit):
            await RisingEdge(self.dut.clk)
            busy = any(c >= self.cycle for c in self.pulses) or self.verdicts_due or self.take_due
            busy = busy or any(self.adm_due[p] for p in range(NPORT)) or self.table.settle_queue
            busy = busy or any(self.charge_due[p] for p in range(2))
            undecided = any(f.decision is None for p in range(NPORT) for f in self.frames[p])
            if not busy and not undecided:
                for _ in range(30):
                    await RisingEdge(self.dut.clk)
                return
        self.errors.append("traffic did not drain")

    # -------------------------------------------------------------------------
    # cycle loop
    # -------------------------------------------------------------------------
    async def loop(self):
        d = self.dut
        while True:
            await RisingEdge(d.clk)
            self.cycle += 1
            if self.reset_left:
                d.rst.value = 1
                self.reset_left -= 1
                # the table, the parsers and the switch are reset with the unit
                for name in ("hdr_valid", "ptp_valid", "end_valid", "host_beat", "host_start", "host_end_valid",
                             "adm_valid", "seq_take", "vd_valid", "dt_settle_valid", "charge_valid", "lk_ready"):
                    getattr(d, name).value = 0
                self.release = self.reset_left == 0
                continue
            if self.release:
                self.release = False
                d.rst.value = 0
                self.reset_all()
                if self.after_reset is not None:
                    self.after_reset()
                self.reset_done.set()
            self.drive_cycle()
            await ReadOnly()
            self.sample_cycle()

    def drive_cycle(self):
        d = self.dut
        rng = self.rng
        hdr_valid = ptp_valid = end_valid = 0
        hdr = ptp_seq = ptp_src = end_status = end_len = end_rct = 0
        host_start = host_end = 0
        if self.cycle in self.cfg_due:
            self.set_cfg(self.cfg_due.pop(self.cycle))
        if self.cycle in self.max_len_due:
            self.max_len = self.max_len_due.pop(self.cycle)
        for port, kind, frame in self.pulses.pop(self.cycle, []):
            if kind == "first":
                # the MAC takes MAX_LEN at the Start and holds it from the first beat
                frame.max_len = self.max_len
                self.frame_max_len[port] = self.max_len
                self.drive_frame_max_len()
                continue
            if port == fm.PORT_HOST:
                if kind == "start":
                    host_start = 1
                    s = frame.side
                    d.host_side.value = (
                        (s["mask"] << 2) | (s["class"] << 6) | (s["redundant"] << 9) | (s["ts_request"] << 10) | (s["tag"] << 11) | 1
                    )
                else:
                    host_end = 1
                    frame.cfg = self.cfg.copy()
                    d.host_end_status.value = frame.status
                    d.host_end_len.value = frame.length
                continue
            if kind == "hdr":
                hdr_valid |= 1 << port
                hdr |= tm_defs.pack("TM_HDR", **frame.hdr) << (tm_defs.DEFS["TM_HDR_W"] * port)
                if port < 2:
                    frame.cfg = self.cfg.copy()
                    at_header = frame.length if frame.end_cycle == frame.hdr_cycle else None
                    frame.kind = mr.ring_kind(self.mode, frame.hdr, at_header, frame.cfg)
                    frame.mode = self.mode
                self.hdr_order[port].append(frame)
            elif kind == "ptp":
                ptp_valid |= 1 << port
                ptp_seq |= frame.ptp_seq << (16 * port)
                ptp_src |= frame.ptp_src << (16 * port)
            else:
                end_valid |= 1 << port
                end_status |= frame.status << (5 * port)
                end_len |= frame.length << (14 * port)
                end_rct |= rct_word(frame) << (tm_defs.DEFS["TM_RCT_W"] * port)
                if port == fm.PORT_IL:
                    frame.cfg = self.cfg.copy()
                    frame.mode = self.mode
                else:
                    for name, value in mr.lan_end_events(self.mode, port, frame).items():
                        self.expected_events[port][name] += value
        d.hdr_valid.value = hdr_valid
        d.hdr.value = hdr
        d.ptp_valid.value = ptp_valid
        d.ptp_seq_id.value = ptp_seq
        d.ptp_src_crc.value = ptp_src
        d.end_valid.value = end_valid
        d.end_status.value = end_status
        d.end_len.value = end_len
        d.end_rct.value = end_rct
        d.host_start.value = host_start
        d.host_end_valid.value = host_end
        beat = self.host_beats.pop(self.cycle, None)
        d.host_beat.value = int(beat is not None)
        d.host_beat_sof.value = int(beat is not None and beat[0])
        d.host_data.value = beat[1] if beat is not None else 0

        # table: settlements first, so a deferred verdict can be resolved against them
        settle = 0
        queue = self.table.settle_queue
        if queue and queue[0][3] < self.cycle:
            port, gen, ok, _ = queue.pop(0)
            self.table.settled[(port, gen)] = ok
            self.settles_in.append((self.cycle, port, gen, ok))
            if port == 2:
                waiting = [f for f in self.frames[fm.PORT_IL]
                           if f.il_code == fm.VD_DEFER and f.il_settle is None and f.il_gen == gen]
                self.check(len(waiting) == 1, "interlink settlement of generation %d for %d frames" % (gen, len(waiting)))
                for frame in waiting:
                    frame.il_settle = ok
                    frame.il_ready = self.cycle
            d.dt_settle_port.value = port
            d.dt_settle_gen.value = gen
            d.dt_settle_ok.value = ok
            settle = 1
            for entry in list(self.pending_defer):
                if (entry[0], entry[1]) == (port, gen):
                    self.pending_defer.remove(entry)
                    # a runt that has ended by its settlement is not counted by its verdict
                    waiter = entry[3]
                    if waiter.status & fm.STAT_RUNT and waiter.end_cycle <= self.cycle:
                        continue
                    for name, value in fm.deferred_events(ok).items():
                        self.expected_events[entry[2]][name] += value
        d.dt_settle_valid.value = settle

        vd_valid = vd_code = vd_forward = vd_gen = vd_wait_port = vd_wait_gen = 0
        for port, (verdict, frame) in list(self.verdicts_due.get(self.cycle, {}).items()):
            verdict = self.table.resolve(verdict)
            frame.verdict = verdict
            frame.verdict_cycle = self.cycle
            self.last_verdict[port] = self.cycle
            if port == 2 and verdict["code"] != fm.VD_DEFER:
                frame.il_ready = self.cycle
            vd_valid |= 1 << port
            vd_code |= verdict["code"] << (2 * port)
            vd_forward |= verdict["forward"] << port
            vd_gen |= verdict["gen"] << (4 * port)
            vd_wait_port |= verdict["wait_port"] << (2 * port)
            vd_wait_gen |= verdict["wait_gen"] << (4 * port)
            if verdict["code"] == fm.VD_DEFER and port < 2:
                self.pending_defer.append((verdict["wait_port"], verdict["wait_gen"], port, frame))
        self.verdicts_due.pop(self.cycle, None)
        d.vd_valid.value = vd_valid
        d.vd_code.value = vd_code
        d.vd_forward.value = vd_forward
        d.vd_gen.value = vd_gen
        d.vd_wait_port.value = vd_wait_port
        d.vd_wait_gen.value = vd_wait_gen
        ready = sum(1 << p for p in range(2) if rng.random() < self.ready_rate)
        if self.table.il_open() < dup_standin.IL_DEFER and rng.random() < self.ready_rate:
            ready |= 4
        if self.cycle < self.sweep_until:
            ready = 0
        d.lk_ready.value = ready

        # switch: admission results and sequence takes
        adm_valid = adm_drop = 0
        for port in range(NPORT):
            frame = self.adm_due[port].pop(self.cycle, None)
            if frame is not None:
                adm_valid |= 1 << port
                adm_drop |= frame.adm_drop << (4 * port)
        d.adm_valid.value = adm_valid
        d.adm_drop.value = adm_drop
        charge_valid = charge_cut = 0
        for port in range(2):
            frame = self.charge_due[port].pop(self.cycle, None)
            if frame is not None:
                charge_valid |= 1 << port
                charge_cut |= int(frame.cut) << port
        d.charge_valid.value = charge_valid
        d.charge_cut.value = charge_cut
        take = self.take_due.pop(self.cycle, None)
        d.seq_take.value = int(take is not None)
        d.seq_take_src.value = take.hdr["SA"] if take is not None else 0
        self.take_now = take
        d.mk_ready.value = int(rng.random() < self.mark_ready)

    def sample_cycle(self):
        d = self.dut
        rng = self.rng
        if int(d.rst.value):
            return

        # fates before lookups: a fate may come in the cycle the next request rises
        fate_valid = int(d.fate_valid.value)
        fate_ok = int(d.fate_ok.value)
        for port in range(2):
            if (fate_valid >> port) & 1:
                ok = (fate_ok >> port) & 1
                frame = self.fate_order[port][len(self.fates[port])] if len(self.fates[port]) < len(self.fate_order[port]) else None
                self.check(frame is not None and frame.decision is not None, "port %d fate before its decision" % port)
                self.fates[port].append((self.cycle, ok))
                if frame is not None:
                    frame.fate = ok
                self.table.fate(port, bool(ok), self.cycle)
        if int(d.fate_valid.value) >> 2 & 1:
            self.check(False, "fate on the interlink requester")

        # lookups, the older number first when both are taken in one cycle
        lk_valid = int(d.lk_valid.value)
        lk_ready = int(d.lk_ready.value)
        lk_final = int(d.lk_final.value)
        self.check(lk_final >> 2 & 1, "interlink LOOKUP not marked final")
        taken = []
        for port in range(3):
            valid = (lk_valid >> port) & 1
            if valid and self.req_since[port] is None:
                self.req_since[port] = self.cycle
            if port < 2 and valid and not self.lk_prev[port] and not (lk_final >> port) & 1:
                reg = self.table.inflight[port]
                self.check(reg is None or reg.state != "pending", "port %d lookup before the previous fate" % port)
            if port < 2:
                self.lk_prev[port] = valid if not (valid and (lk_ready >> port) & 1) else 0
            if valid and (lk_ready >> port) & 1:
                arrival = self.req_since[port]
                self.req_since[port] = None
                if port == 2:
                    self.il_lookup(int(d.lk_src.value) >> 96, int(d.lk_seq.value) >> 32, arrival)
                    self.last_take[2] = self.cycle
                    continue
                src = (int(d.lk_src.value) >> (48 * port)) & ((1 << 48) - 1)
                seq = (int(d.lk_seq.value) >> (16 * port)) & 0xFFFF
                taken.append((port, src, seq, (lk_final >> port) & 1, arrival))
        if len(taken) == 2 and taken[0][1] == taken[1][1]:
            ahead = (taken[1][2] - taken[0][2]) & 0xFFFF
            if 1 <= ahead <= 32767:
                pass
            elif ahead != 0:
                taken.reverse()
        for port, src, seq, final, arrival in taken:
            index = len(self.lookup_order[port])
            candidates = [f for f in self.hdr_order[port] if mr.looked_up(f)]
            frame = candidates[index] if index < len(candidates) else None
            self.check(frame is not None, "port %d lookup without a frame" % port)
            if frame is None:
                continue
            want = frame.rct["seq"] if frame.kind == "prp" else frame.hdr["SEQ"]
            self.check((src, seq) == (frame.hdr["SA"], want), "port %d lookup key" % port)
            at_end = mr.final_at_end(frame.mode, frame)
            self.check(final == int(at_end), "port %d lookup final bit %d" % (port, final))
            frame.final = bool(final)
            frame.req_cycle = arrival
            self.check_arrival(port, frame, arrival)
            self.last_take[port] = self.cycle
            self.lookup_order[port].append(frame)
            if not final:
                self.fate_order[port].append(frame)
            verdict = self.table.lookup(port, src, seq, final=bool(final))
            delay = rng.randint(*self.verdict_delay)
            if frame.verdict_at is not None:
                delay = max(1, frame.verdict_at - self.cycle)
            due = self.verdict_due(port, delay)
            self.verdicts_due.setdefault(due, {})[port] = (verdict, frame)

        # decisions
        dec_valid = int(d.dec_valid.value)
        dec_desc = int(d.dec_desc.value)
        width = tm_defs.DEFS["TM_DESC_W"]
        for port in range(NPORT):
            if not (dec_valid >> port) & 1:
                continue
            desc = tm_defs.unpack("TM_DESC", (dec_desc >> (width * port)) & ((1 << width) - 1), DESC_FIELDS)
            index = len(self.decisions[port])
            if self.decisions[port]:
                gap = RING_GAP if port < 2 else IL_GAP if port == fm.PORT_IL else 1
                self.check(self.cycle - self.decisions[port][-1][0] >= gap, "port %d decisions %d cycles apart" % (
                    port, self.cycle - self.decisions[port][-1][0]))
            self.decisions[port].append((self.cycle, desc))
            order = self.hdr_order[port] if port < fm.PORT_HOST else self.frames[port]
            if index >= len(order):
                self.check(False, "port %d decision without a frame" % port)
                continue
            frame = order[index]
            frame.decision = desc
            frame.decision_cycle = self.cycle
            self.check_decision(port, frame, desc)
            if desc["DEST"]:
                if port < 2 and self.rng.random() < self.drop_rate:
                    frame.adm_drop = desc["DEST"] & self.rng.choice([1 << fm.PORT_IL, desc["DEST"], 1 << (1 - port)])
                due = max(self.adm_last[port] + 1, self.cycle + rng.randint(1, 3))
                self.adm_last[port] = due
                self.adm_due[port][due] = frame
            if port < 2:
                self.schedule_charge(port, frame, desc)
            if desc["SEQ_NEW"] and desc["DEST"] & 3:
                due = self.cycle + rng.randint(3, 40)
                while due in self.take_due:
                    due += 1
                self.take_due[due] = frame

        # sequence takes and marks
        if self.take_now is not None:
            self.takes.append((self.take_now.hdr["SA"], int(d.seq_next.value)))
        if int(d.mk_valid.value) and int(d.mk_ready.value):
            src, seq = int(d.mk_src.value), int(d.mk_seq.value)
            self.marks.append((src, seq))
            self.table.mark(src, seq)

        # settlements and events
        if int(d.settle_valid.value):
            self.settles_out.append((self.cycle, int(d.settle_port.value), int(d.settle_gen.value), int(d.settle_ok.value)))
        for name in mr.EVENTS:
            value = int(getattr(d, "ev_" + name.lower()).value)
            for port in range(NPORT):
                self.events[port][name] += (value >> port) & 1
        value = int(d.ev_length_error.value)
        self.check(value >> 2 == 0, "length error on a stream port")
        for port in range(2):
            self.length_errors[port] += (value >> port) & 1

    def schedule_charge(self, port, frame, desc):
        """Play the ring writer: one report per decision, in order, once the frame has ended.

        The buffered copies of a frame longer than its stated length end bad, so
        they are reported cut, and cut_rate adds cuts for other reasons (reserve
        used up). A frame marked unbuffered has all its copies bypassed or
        dropped, so nothing is reported cut even for a length error."""
        kept = desc["DEST"] & ~frame.adm_drop
        if kept and not frame.unbuffered:
            frame.cut = length_error(frame) or self.rng.random() < self.cut_rate
        due = max(self.cycle + self.rng.randint(3, 6), frame.end_cycle + self.rng.randint(1, 3),
                  self.charge_last[port] + 1)
        self.charge_last[port] = due
        self.charge_due[port][due] = frame

    # -------------------------------------------------------------------------
    # checks
    # -------------------------------------------------------------------------
    def check_decision(self, port, frame, desc):
        if port < 2:
            kind = frame.kind
            if mr.looked_up(frame) and frame.verdict is None:
                self.check(False, "port %d decision before its verdict" % port)
                return
            verdict = None
            if frame.verdict is not None:
                verdict = tuple(frame.verdict[k] for k in ("code", "forward", "wait_port", "wait_gen"))
            # LEN and the end status count once the end was seen before the decision
            ended = frame.end_cycle <= self.cycle - 2
            want, events = mr.ring_decision(self.mode, port, frame, verdict, frame.cfg,
                                            ended=frame.status if ended else None)
            for name, value in events.items():
                self.expected_events[port][name] += value
            stated = stated_length(frame.hdr, frame.max_len)
            want["LEN"] = stated if stated else frame.length if ended else max(frame.max_len - 4, 0)
            previous = self.decisions[port][-2][0] if len(self.decisions[port]) > 1 else -100
            if kind == "lookup":
                ptp_ready = frame.ptp_cycle if frame.hdr["PTP"] else 0
                latest = max(frame.verdict_cycle + 2, ptp_ready + 2, previous + RING_GAP)
                self.check(self.cycle <= latest, "port %d decision %d cycles after the verdict" % (port, self.cycle - frame.verdict_cycle))
            if mr.final_at_end(frame.mode, frame):
                self.check(ended, "port %d DANP frame decided before its end" % port)
                if frame.final:
                    latest = max(frame.verdict_cycle + 2, previous + RING_GAP)
                    self.check(self.cycle <= latest, "port %d DANP decision %d cycles after the verdict" % (
                        port, self.cycle - frame.verdict_cycle))
        elif port == fm.PORT_IL:
            want, events = mr.il_decision(frame.mode, frame, frame.cfg, frame.il_code, frame.il_settle)
            for name, value in events.items():
                self.expected_events[port][name] += value
            self.check(self.cycle >= frame.end_cycle + 1, "interlink decision before the end")
            previous = self.decisions[port][-2][0] if len(self.decisions[port]) > 1 else None
            if mr.il_plan(frame.mode, frame) != "plain":
                self.check(frame.il_ready is not None and self.cycle > frame.il_ready,
                           "interlink decision before its verdict or settlement")
            latest = fm.il_decision_cycle(frame.end_cycle, frame.il_ready, previous, IL_GAP)
            if latest is not None:
                self.check(self.cycle <= latest, "interlink decision at %d, due by %d" % (self.cycle, latest))
            if frame.mode.mode == mr.DANH:
                self.check(self.cycle == max(frame.end_cycle + 1, -100 if previous is None else previous + IL_GAP),
                           "interlink decision %d cycles after the end" % (self.cycle - frame.end_cycle))
        else:
            want = mr.host_decision(self.mode, frame, frame.cfg)
            self.check(self.cycle == frame.end_cycle + 1, "host decision not one cycle after the end")
        want.setdefault("DEST", 0)
        for name in DESC_FIELDS:
            self.check(desc[name] == want.get(name, 0), "port %d frame %s field %s: %#x, model %#x" % (
                port, frame.hdr.get("SEQ"), name, desc[name], want.get(name, 0)))

    def il_lookup(self, src, seq, arrival):
        """Play the interlink requester: key of the next frame that needs a verdict."""
        frames = [f for f in self.frames[fm.PORT_IL] if f.mode is not None and mr.il_plan(f.mode, f) != "plain"]
        index = sum(1 for f in frames if f.il_code is not None)
        frame = frames[index] if index < len(frames) else None
        self.check(frame is not None and frame.end_cycle < self.cycle, "interlink lookup without an ended frame")
        if frame is None:
            return
        frame.req_cycle = arrival
        self.check_arrival(fm.PORT_IL, frame, arrival)
        want = frame.rct["seq"] if mr.il_plan(frame.mode, frame) == "trailer" else frame.hdr["SEQ"]
        self.check((src, seq) == (frame.hdr["SA"], want), "interlink lookup key %x/%d, frame %x/%d" % (
            src, seq, frame.hdr["SA"], want))
        verdict = self.table.lookup(2, src, seq)
        frame.il_code = verdict["code"]
        frame.il_gen = verdict["gen"]
        due = self.verdict_due(2, self.rng.randint(*self.il_verdict_delay))
        self.verdicts_due.setdefault(due, {})[2] = (verdict, frame)

    def check_arrival(self, port, frame, arrival):
        """The cycle a LOOKUP reaches the table, by the rule of the interface specification, section 3.5."""
        previous_take = self.last_take[port]
        if port == fm.PORT_IL:
            want = fm.il_request_cycle(frame.end_cycle, previous_take)
        elif frame.final:
            want = fm.lan_request_cycle(frame.end_cycle, self.last_verdict[port], frame.end_cycle == frame.hdr_cycle)
        else:
            fate = self.fates[port][-1][0] if self.fates[port] else None
            decision = self.decisions[port][-1][0] if self.decisions[port] else None
            want = fm.header_request_cycle(frame.hdr_cycle, fate, decision)
            # four open deferred verdicts of the port also hold the request back
            if sum(1 for entry in self.pending_defer if entry[2] == port) >= 3:
                self.check(arrival >= want, "port %d request at %d before %d" % (port, arrival, want))
                return
        self.requests_checked += 1
        self.check(arrival == want, "port %d request at %d, expected %d" % (port, arrival, want))

    def final_checks(self):
        # every frame decided, every lookup fated
        for port in range(NPORT):
            self.check(len(self.decisions[port]) == len(self.frames[port]),
                       "port %d: %d decisions for %d frames" % (port, len(self.decisions[port]), len(self.frames[port])))
        for port in range(2):
            self.check(len(self.fates[port]) == len(self.fate_order[port]), "port %d: fates %d, lookups %d" % (
                port, len(self.fates[port]), len(self.fate_order[port])))
            for frame in self.fate_order[port]:
                if frame.fate is not None and frame.decision is not None:
                    want = mr.ring_fate(frame.mode, frame) and not frame.cut and \
                        not length_error(frame)
                    self.check(frame.fate == int(want), "port %d seq %d fate %d, model %d" % (port, frame.hdr["SEQ"], frame.fate, want))
        # settlements pass through in order, each after the decisions held on it
        self.check([s[1:] for s in self.settles_out] == [s[1:] for s in self.settles_in], "settlements changed on the way")
        for p in range(2):
            for frame in self.frames[p]:
                desc = frame.decision
                if not desc or not desc["HOLD"]:
                    continue
                key = (desc["HOLD_PORT"], desc["HOLD_GEN"])
                later = [c for c, port, gen, _ in self.settles_out if (port, gen) == key and c > frame.verdict_cycle]
                self.check(later and later[0] > frame.decision_cycle, "settlement %s not after its held decision" % (key,))
        # one MARK for every number taken, numbers consecutive
        self.check(self.marks == self.takes, "marks %s, takes %s" % (self.marks[:4], self.takes[:4]))
        numbers = [n for _, n in self.takes]
        self.check(numbers == [(numbers[0] + i) & 0xFFFF for i in range(len(numbers))] if numbers else True, "sequence numbers not consecutive")
        # counter events
        for port in range(NPORT):
            self.check(self.events[port] == self.expected_events[port], "port %d events %s, model %s" % (
                port, self.events[port], self.expected_events[port]))
        expected = [sum(length_error(f) for f in self.frames[p] if f.kind == "lookup") for p in range(2)]
        self.check(self.length_errors == expected, "length errors %s, expected %s" % (self.length_errors, expected))

    def deliveries(self):
        """Interlink deliveries per (source, number) from decisions, fates and settlements."""
        count = {}
        for port in range(2):
            for frame in self.frames[port]:
                desc = frame.decision
                if not desc:
                    continue
                port = mr.delivery_port(frame.mode, frame, desc)
                if port is None or frame.status or frame.cut or length_error(frame) or frame.adm_drop & (1 << port):
                    continue
                # a DANP frame without a trailer is delivered as it is, without duplicate discard
                if not mr.looked_up(frame):
                    continue
                key = (frame.hdr["SA"], frame.rct["seq"] if frame.kind == "prp" else frame.hdr["SEQ"])
                if desc["HOLD"]:
                    key_hold = (desc["HOLD_PORT"], desc["HOLD_GEN"])
                    outcome = [ok for c, p, g, ok in self.settles_out if (p, g) == key_hold and c > frame.verdict_cycle]
                    if not outcome or outcome[0] != 0:
                        continue
                count[key] = count.get(key, 0) + 1
        return count

    def finish(self, log):
        self.final_checks()
        for line in self.errors[:20]:
            log.error(line)
        assert not self.errors, "%d check failures, first: %s" % (len(self.errors), self.errors[0])
        decisions = sum(len(x) for x in self.decisions)
        log.info("%d decisions, %d lookups, %d settlements, %d marks checked against the model, %d length errors, "
                 "%d request arrivals", decisions, sum(len(x) for x in self.lookup_order), len(self.settles_out),
                 len(self.marks), sum(self.length_errors), self.requests_checked)
        return decisions
