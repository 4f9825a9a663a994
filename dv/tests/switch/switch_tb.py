# =============================================================================
# switch_tb.py : cycle harness for tm_switch
# =============================================================================
"""Drives the four ingress streams, plays the decision unit and the four
egress consumers, and checks the egress traffic against switch_model."""

import random
from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from scapy.layers.l2 import Ether

import switch_model as sm
from tm_defs import DEFS
from tm_clock import start_clock

CLK_NS = 3.2
NPORT = 4
DESC_W = DEFS["TM_DESC_W"]
TIME_W = 96
RAW_W = 64
RING_GAP = 6  # FCS, minimum IFG and preamble: 24 byte times
MAX_LEN = 1528
LOCAL_DA = bytes.fromhex("0180c200000e")

TC_SYNC2 = 2
TC_FOLLOW = 3

STAT_FCS = 1 << 0
STAT_XGMII = 1 << 3


def val(handle):
    value = handle.value
    if hasattr(value, "to_unsigned"):
        return value.to_unsigned()
    return int(value)


def field(value, index, width):
    return (value >> (index * width)) & ((1 << width) - 1)


def make_frame(rng, length, src=None, dst=None, etype=0x892F):
    src = src or "02:00:5e:%02x:%02x:%02x" % (rng.randrange(256), rng.randrange(256), rng.randrange(256))
    dst = dst or "01:0c:cd:01:00:%02x" % rng.randrange(256)
    head = bytes(Ether(dst=dst, src=src, type=etype))
    body = bytes(rng.randrange(256) for _ in range(max(0, length - len(head))))
    return (head + body)[:length]


def check_drr_shares(log, out, quanta):
    """Bytes of classes 0 and 1 at an egress while both are backed up, against the model's DRR shares."""
    done = min(max(i for i, r in enumerate(out) if r["frame"].fields["CLASS"] == c) for c in (0, 1))
    window = out[2:done]
    b0 = sum(len(r["data"]) for r in window if r["frame"].fields["CLASS"] == 0)
    b1 = sum(len(r["data"]) for r in window if r["frame"].fields["CLASS"] == 1)
    want = sm.drr_shares(quanta, (0, 1))
    log.info("shares: class 0 %d bytes, class 1 %d bytes, model %s", b0, b1, want)
    assert abs(b0 / (b0 + b1) - want[0]) < 0.1


class Harness:
    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.cycle = 0
        self.errors = []
        self.model = sm.SwitchModel()
        self.ring_gap = [RING_GAP, RING_GAP]
        self.stream_valid_prob = [1.0, 1.0, 0.8, 0.8]
        self.ready_prob = [1.0, 1.0, 0.8, 0.8]
        self.dec_delay = 25
        self.stream_dec_delay = 2
        self.dec_gap = [0] * NPORT
        self.dec_last = [-100] * NPORT
        self.store_ring = 0
        self.start_wait = [False] * NPORT
        self.in_reset = False
        self.reset_state()
        self.quanta = [MAX_LEN] * 8
        self.strict = [1] * 4
        self.reserve = [[reserve for reserve, _ in row] for row in sm.reset_queues()]
        self.limit = [[limit for _, limit in row] for row in sm.reset_queues()]
        self.max_len = MAX_LEN
        self.tc_enable = 0
        self.tc_age = 0
        self.tc_read_delay = 8

    def reset_state(self):
        self.pending = [deque() for _ in range(NPORT)]
        self.sending = [None] * NPORT
        self.idle_left = [0] * NPORT
        self.decisions = [deque() for _ in range(NPORT)]
        self.await_adm = [deque() for _ in range(NPORT)]
        self.settles = []
        self.seq_next = self.rng.randrange(1 << 16)
        self.seq_taken = 0
        self.rx = [[] for _ in range(NPORT)]
        self.rx_cur = [None] * NPORT
        self.ring_wait = [0, 0]
        self.local_q = [deque(), deque()]
        self.local_due = []
        self.local_cur = [None, None]
        self.local_side = {}
        self.local_rx = [[], []]
        self.local_sent = [[], []]
        self.local_hold = {}
        self.local_deadline = [None, None]
        self.local_withdrawn = [[], []]
        self.tail_drops = [[0] * 8 for _ in range(NPORT)]
        self.underruns = 0
        self.dec_cycle = {}
        self.first_out = {}
        self.gen = [0, 0]
        self.busy_cycles = [0] * NPORT
        self.start_token = [False] * NPORT
        self.start_held = [0] * NPORT
        self.orphans = [0, 0]
        self.replaces = [0, 0]
        self.tc_due = []
        self.tc_delta = [{}, {}]
        self.tc_reads = 0

    # ------------------------------------------------------------------
    # configuration
    # ------------------------------------------------------------------
    def apply_config(self):
        dut = self.dut
        dut.cfg_port_enable.value = 0xF
        dut.cfg_max_len.value = self.max_len
        dut.cfg_store_ring.value = self.store_ring
        dut.cfg_strict.value = sum(self.strict[e] << (4 * e) for e in range(4))
        dut.cfg_quantum.value = sum(self.quanta[c] << (16 * (e * 8 + c)) for e in range(4) for c in range(8))
        dut.cfg_reserve.value = sum(self.reserve[e][c] << (12 * (e * 8 + c)) for e in range(4) for c in range(8))
        dut.cfg_limit.value = sum(self.limit[e][c] << (12 * (e * 8 + c)) for e in range(4) for c in range(8))
        dut.cfg_tc_enable.value = self.tc_enable
        dut.tc_flush.value = 0
        dut.flush.value = 0
        dut.cfg_tc_age.value = self.tc_age

    async def start(self, wait_init=True):
        dut = self.dut
        start_clock(dut.clk, CLK_NS, "ns")
        self.apply_config()
        self.drive_idle()
        dut.rst.value = 1
        for _ in range(4):
            await RisingEdge(dut.clk)
        dut.rst.value = 0
        self.init_cycles = 0
        if wait_init:
            await self.wait_init()

    async def wait_init(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.init_cycles += 1
            if val(self.dut.init_done):
                return
            if self.init_cycles > 5000:
                raise AssertionError("init_done never rose")

    def drive_idle(self):
        dut = self.dut
        for name in ("s_in_valid", "s_in_sof", "s_in_eof", "dec_valid", "settle_valid", "s_loc_valid",
                     "s_loc_sof", "s_loc_eof", "s_loc_tag", "s_loc_ts_req", "s_loc_edit", "tc_fill_valid",
                     "tc_fill_idx", "tc_fill_delta", "tc_rd_valid", "tc_rd_idx"):
            getattr(dut, name).value = 0
        dut.s_in_data.value = 0
        dut.s_in_keep.value = 0
        dut.s_in_status.value = 0
        dut.s_in_ts.value = 0
        dut.s_in_raw.value = 0
        dut.s_host_class.value = 0
        dut.s_host_reach.value = 0
        dut.s_start_wait.value = 0
        dut.s_start_cancel.value = 0
        dut.s_start_return.value = 0
        dut.dec_desc.value = 0
        dut.settle_port.value = 0
        dut.settle_gen.value = 0
        dut.settle_ok.value = 0
        dut.seq_next.value = 0
        dut.s_loc_data.value = 0
        dut.s_loc_keep.value = 0
        dut.m_eg_ready.value = 0

    # ------------------------------------------------------------------
    # traffic
    # ------------------------------------------------------------------
    def queue(self, ingress, data, status=0, cls=0, dest=None, hold=False, settle_ok=0, settle_delay=10,
              seq_new=None, meta=0, ptp=0, known_len=True, dec_delay=None, idle_before=0, extra=None):
        """Queue one frame and the decision that goes with it."""
        if dest is None:
            dest = 0b0110 if ingress == sm.PORT_A else 0b0101 if ingress == sm.PORT_B else 0b0011
        if seq_new is None:
            seq_new = ingress >= sm.PORT_IL and bool(dest & 0b11)
        ts = self.rng.getrandbits(TIME_W) if ingress < 2 else 0
        raw = self.rng.getrandbits(RAW_W) if ingress < 2 else 0
        hold_gen = 0
        hold_port = 1 - ingress if ingress < 2 else 0
        if hold:
            hold_gen = self.gen[hold_port]
            self.gen[hold_port] = (self.gen[hold_port] + 1) % 16
        desc = sm.pack_desc(INGRESS=ingress, CLASS=cls, DEST=dest, SEQ_NEW=int(seq_new), TAG_NEW=int(seq_new),
                            HSR_IN=int(ingress < 2), META=meta, PTP=ptp, HOLD=int(hold), HOLD_PORT=hold_port,
                            HOLD_GEN=hold_gen, LEN=len(data) if known_len else 0,
                            SEQ=self.rng.randrange(1 << 16) if ingress < 2 else 0)
        if extra:
            desc |= sm.pack_desc(**extra)
        frame = sm.Frame(ingress, data, desc, status=status, ts=ts, raw=raw, settle_ok=settle_ok if hold else None)
        frame.settle_delay = settle_delay
        frame.dec_delay = self.dec_delay if dec_delay is None else dec_delay
        frame.idle_before = idle_before
        self.model.add(frame)
        self.pending[ingress].append(frame)
        return frame

    def queue_local(self, ring, data):
        self.local_q[ring].append(bytes(data))

    def offer_local(self, ring, data, cycle, hold):
        """A local frame whose first beat is withdrawn after `hold` cycles
        unless the egress takes it by then."""
        self.local_hold[bytes(data)] = hold
        self.local_due.append((cycle, ring, bytes(data)))

    def queue_local_side(self, ring, data, tag=0, ts_req=0, edit=0):
        """A local frame with its sideband (tag, timestamp request, edit)."""
        self.local_side[bytes(data)] = (tag, ts_req, edit)
        self.queue_local(ring, data)

    # ------------------------------------------------------------------
    # one clock cycle
    # ------------------------------------------------------------------
    async def step(self):
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1

        # sample what the edge took
        in_valid = val(dut.s_in_valid)
        in_ready = val(dut.s_in_ready)
        in_sof = val(dut.s_in_sof)
        eg_valid = val(dut.m_eg_valid)
        eg_ready = val(dut.m_eg_ready)
        eg_sof = val(dut.m_eg_sof)
        adm_valid = val(dut.adm_valid)
        loc_valid = val(dut.s_loc_valid)
        loc_ready = val(dut.s_loc_ready)

        orphan = val(dut.ev_orphan)
        replace = val(dut.ev_replace)
        for r in range(2):
            self.orphans[r] += orphan >> r & 1
            self.replaces[r] += replace >> r & 1
        self.check_tc_read()

        if val(dut.seq_take):
            self.seq_next = (self.seq_next + 1) & 0xFFFF
            self.seq_taken += 1

        # start grants to a stream source that holds its first beat
        grants = val(dut.s_start_grant)
        waits = val(dut.s_start_wait)
        for p in (sm.PORT_IL, sm.PORT_HOST):
            if not self.start_wait[p]:
                continue
            self.start_held[p] += waits >> (p - 2) & 1
            if grants >> (p - 2) & 1:
                if self.start_token[p]:
                    self.errors.append("start grant on port %d with a grant unused" % p)
                self.start_token[p] = True

        if adm_valid:
            drops = val(dut.adm_drop)
            for p in range(NPORT):
                if adm_valid >> p & 1:
                    if not self.await_adm[p]:
                        self.errors.append("adm_valid on port %d with no decision outstanding" % p)
                        continue
                    frame = self.await_adm[p].popleft()
                    frame.dropped = field(drops, p, 4)
        ev = val(dut.ev_tail_drop)
        if ev:
            for e in range(NPORT):
                for c in range(8):
                    if ev >> (e * 8 + c) & 1:
                        self.tail_drops[e][c] += 1

        # ingress beats taken
        for p in range(NPORT):
            cur = self.sending[p]
            if cur is None or not (in_valid >> p & 1):
                continue
            if p >= 2 and not (in_ready >> p & 1):
                continue
            frame, beat = cur
            if beat == 0 and self.start_wait[p]:
                if not self.start_token[p]:
                    self.errors.append("first beat on port %d taken without a start grant" % p)
                self.start_token[p] = False
            if beat == 0:
                frame.sof_cycle = self.cycle
                trigger = getattr(frame, "local_after_sof", None)
                if trigger is not None:
                    ring, data, offset = trigger
                    self.local_due.append((self.cycle + offset, ring, data))
            beat += 1
            if beat * 4 >= len(frame.data):
                frame.eof_cycle = self.cycle
                self.sending[p] = None
                self.idle_left[p] = self.ring_gap[p] if p < 2 else 0
                if p >= 2:
                    delay = getattr(frame, "stream_dec_delay", None)
                    self.schedule_decision(frame, self.cycle + (self.stream_dec_delay if delay is None else delay))
            else:
                self.sending[p] = (frame, beat)
        for p in range(2):
            cur = self.sending[p]
            if cur and cur[1] == 0:
                pass

        # egress beats taken; a frame cut by reset is dropped by the receiver
        for e in range(NPORT if not self.in_reset else 0):
            if eg_valid >> e & 1:
                self.busy_cycles[e] += 1
            if eg_valid >> e & 1 and eg_sof >> e & 1 and self.rx_cur[e] is None:
                desc = field(val(dut.m_eg_desc), e, DESC_W)
                key = (e, sm.unpack_desc(desc)["INGRESS"])
                self.first_out.setdefault((e, self.cycle), desc)
            if not (eg_valid >> e & 1 and eg_ready >> e & 1):
                if e < 2 and self.rx_cur[e] is not None and eg_ready >> e & 1 and not self.in_reset:
                    self.underruns += 1
                    self.errors.append("underrun at egress %d cycle %d" % (e, self.cycle))
                continue
            data = field(val(dut.m_eg_data), e, 32)
            keep = field(val(dut.m_eg_keep), e, 4)
            sof = eg_sof >> e & 1
            eof = val(dut.m_eg_eof) >> e & 1
            if sof:
                if self.rx_cur[e] is not None:
                    self.errors.append("egress %d: sof inside a frame" % e)
                self.rx_cur[e] = {
                    "data": bytearray(),
                    "desc": field(val(dut.m_eg_desc), e, DESC_W),
                    "ts": field(val(dut.m_eg_ts), e, TIME_W),
                    "raw": field(val(dut.m_eg_raw), e, RAW_W),
                    "start": self.cycle,
                }
                if e < 2:
                    self.edit_request(e, self.rx_cur[e]["desc"])
            cur = self.rx_cur[e]
            if cur is None:
                self.errors.append("egress %d: beat without sof" % e)
                continue
            nbytes = {1: 1, 3: 2, 7: 3, 15: 4}.get(keep, 4) if eof else 4
            if eof and keep not in (1, 3, 7, 15):
                self.errors.append("egress %d: keep %x" % (e, keep))
            cur["data"] += data.to_bytes(4, "little")[:nbytes]
            if eof:
                cur["data"] = bytes(cur["data"])
                cur["status"] = field(val(dut.m_eg_status), e, 5)
                cur["end"] = self.cycle
                if e < 2 and cur["data"][:6] == LOCAL_DA:
                    self.local_rx[e].append(cur)
                else:
                    self.rx[e].append(cur)
                self.rx_cur[e] = None
                if e < 2:
                    self.ring_wait[e] = self.ring_gap[e]

        # local frames taken
        for r in range(2):
            cur = self.local_cur[r]
            if cur is not None and loc_valid >> r & 1 and loc_ready >> r & 1:
                data, beat = cur
                beat += 1
                self.local_deadline[r] = None
                if beat * 4 >= len(data):
                    self.local_sent[r].append(data)
                    self.local_cur[r] = None
                else:
                    self.local_cur[r] = (data, beat)

        self.drive()

    # ------------------------------------------------------------------
    # the egress editor's side of the residence tables
    # ------------------------------------------------------------------
    def edit_request(self, e, desc):
        """A two-step Sync fills its entry 8 cycles after its first beat and a
        Follow_Up reads and frees its own tc_read_delay cycles after its."""
        f = sm.unpack_desc(desc)
        if f["TC_OP"] == TC_SYNC2:
            self.tc_due.append((self.cycle + 8, "fill", e, f["TC_IDX"], self.rng.getrandbits(64)))
        elif f["TC_OP"] == TC_FOLLOW:
            self.tc_due.append((self.cycle + self.tc_read_delay, "read", e, f["TC_IDX"], None))

    def drive_tc(self):
        fill_valid = fill_idx = fill_delta = rd_valid = rd_idx = 0
        for due in [d for d in self.tc_due if d[0] <= self.cycle]:
            self.tc_due.remove(due)
            _, kind, e, idx, delta = due
            if kind == "fill":
                fill_valid |= 1 << e
                fill_idx |= idx << (3 * e)
                fill_delta |= delta << (64 * e)
                self.tc_delta[e][idx] = delta
            else:
                rd_valid |= 1 << e
                rd_idx |= idx << (3 * e)
                self.tc_check = getattr(self, "tc_check", [])
                self.tc_check.append((self.cycle + 2, e, idx, self.tc_delta[e].get(idx)))
        self.dut.tc_fill_valid.value = fill_valid
        self.dut.tc_fill_idx.value = fill_idx
        self.dut.tc_fill_delta.value = fill_delta
        self.dut.tc_rd_valid.value = rd_valid
        self.dut.tc_rd_idx.value = rd_idx

    def check_tc_read(self):
        for check in [c for c in getattr(self, "tc_check", []) if c[0] == self.cycle]:
            self.tc_check.remove(check)
            _, e, idx, want = check
            got = field(val(self.dut.tc_rd_delta), e, 64)
            self.tc_reads += 1
            if want is None:
                self.errors.append("egress %d: Follow_Up read entry %d, which no Sync filled" % (e, idx))
            elif got != want:
                self.errors.append("egress %d: entry %d read %x, filled %x" % (e, idx, got, want))

    def schedule_decision(self, frame, due):
        self.decisions[frame.ingress].append((due, frame))

    # ------------------------------------------------------------------
    # inputs for the next edge
    # ------------------------------------------------------------------
    def drive(self):
        dut = self.dut
        rng = self.rng
        valid = sof = eof = 0
        data = keep = status = 0
        ts = raw = 0
        host_class = 0
        host_reach = 0
        start_wait = 0
        for p in range(NPORT):
            if self.sending[p] is None:
                if self.idle_left[p] > 0:
                    self.idle_left[p] -= 1
                    continue
                if not self.pending[p]:
                    continue
                frame = self.pending[p][0]
                if frame.idle_before > 0:
                    frame.idle_before -= 1
                    continue
                self.pending[p].popleft()
                self.sending[p] = (frame, 0)
                if p < 2:
                    self.schedule_decision(frame, self.cycle + frame.dec_delay)
            frame, beat = self.sending[p]
            if beat == 0 and self.start_wait[p] and not self.start_token[p]:
                # first beat held back until the switch grants the frame
                start_wait |= 1 << (p - 2)
                if p == sm.PORT_HOST:
                    host_class = frame.fields["CLASS"]
                    host_reach = sm.host_reach(frame)
                continue
            if p >= 2 and beat > 0 and rng.random() > self.stream_valid_prob[p]:
                continue
            if p >= 2 and beat == 0 and rng.random() > self.stream_valid_prob[p]:
                continue
            chunk = frame.data[beat * 4:beat * 4 + 4]
            last = (beat + 1) * 4 >= len(frame.data)
            valid |= 1 << p
            data |= int.from_bytes(chunk.ljust(4, b"\0"), "little") << (32 * p)
            keep |= ((1 << len(chunk)) - 1) << (4 * p)
            if beat == 0:
                sof |= 1 << p
                if p == sm.PORT_HOST:
                    host_class = frame.fields["CLASS"]
                    host_reach = sm.host_reach(frame)
                if p < 2:
                    ts |= frame.ts << (TIME_W * p)
                    raw |= frame.raw << (RAW_W * p)
            if last:
                eof |= 1 << p
                status |= frame.status << (5 * p)
        dut.s_in_valid.value = valid
        dut.s_in_sof.value = sof
        dut.s_in_eof.value = eof
        dut.s_in_data.value = data
        dut.s_in_keep.value = keep
        dut.s_in_status.value = status
        dut.s_in_ts.value = ts
        dut.s_in_raw.value = raw
        dut.s_host_class.value = host_class
        dut.s_host_reach.value = host_reach
        dut.s_start_wait.value = start_wait

        # decisions, in frame order per port
        dec_valid = 0
        dec_desc = 0
        for p in range(NPORT):
            # the decision unit spaces the decisions of a port by dec_gap cycles
            if self.decisions[p] and self.decisions[p][0][0] <= self.cycle and \
                    self.cycle >= self.dec_last[p] + self.dec_gap[p]:
                _, frame = self.decisions[p].popleft()
                self.dec_last[p] = self.cycle
                dec_valid |= 1 << p
                dec_desc |= frame.desc << (DESC_W * p)
                self.dec_cycle[frame.index] = self.cycle + 1
                frame.dec_at = self.cycle + 1
                if frame.fields["DEST"] & ~(1 << p) & 0xF:
                    self.await_adm[p].append(frame)
                if frame.fields["HOLD"]:
                    self.settles.append((self.cycle + frame.settle_delay, frame))
        dut.dec_valid.value = dec_valid
        dut.dec_desc.value = dec_desc

        # settlements, one a cycle
        dut.settle_valid.value = 0
        if self.settles:
            self.settles.sort(key=lambda item: item[0])
            if self.settles[0][0] <= self.cycle:
                _, frame = self.settles.pop(0)
                f = frame.fields
                dut.settle_valid.value = 1
                dut.settle_port.value = f["HOLD_PORT"]
                dut.settle_gen.value = f["HOLD_GEN"]
                dut.settle_ok.value = frame.settle_ok
        dut.seq_next.value = self.seq_next

        # egress consumers
        ready = 0
        for e in range(NPORT):
            if e < 2:
                if self.ring_wait[e] > 0:
                    self.ring_wait[e] -= 1
                else:
                    ready |= 1 << e
            elif rng.random() < self.ready_prob[e]:
                ready |= 1 << e
        dut.m_eg_ready.value = ready

        # local frames: once started, a beat every cycle
        lvalid = lsof = leof = ldata = lkeep = 0
        ltag = lreq = ledit = 0
        for due in list(self.local_due):
            if due[0] <= self.cycle:
                self.local_due.remove(due)
                self.local_q[due[1]].append(due[2])
        for r in range(2):
            cur = self.local_cur[r]
            if cur is not None and cur[1] == 0 and self.local_deadline[r] is not None \
                    and self.cycle >= self.local_deadline[r]:
                self.local_withdrawn[r].append(cur[0])
                self.local_cur[r] = None
                self.local_deadline[r] = None
                continue
            if self.local_cur[r] is None and self.local_q[r]:
                self.local_cur[r] = (self.local_q[r].popleft(), 0)
                hold = self.local_hold.get(self.local_cur[r][0])
                self.local_deadline[r] = None if hold is None else self.cycle + hold
            if self.local_cur[r] is None:
                continue
            data, beat = self.local_cur[r]
            chunk = data[beat * 4:beat * 4 + 4]
            lvalid |= 1 << r
            ldata |= int.from_bytes(chunk.ljust(4, b"\0"), "little") << (32 * r)
            lkeep |= ((1 << len(chunk)) - 1) << (4 * r)
            if beat == 0:
                lsof |= 1 << r
                tag, req, edit = self.local_side.get(data, (0, 0, 0))
                ltag |= tag << (8 * r)
                lreq |= req << r
                ledit |= edit << r
            if (beat + 1) * 4 >= len(data):
                leof |= 1 << r
        dut.s_loc_valid.value = lvalid
        dut.s_loc_sof.value = lsof
        dut.s_loc_eof.value = leof
        dut.s_loc_data.value = ldata
        dut.s_loc_keep.value = lkeep
        self.drive_tc()
        dut.s_loc_tag.value = ltag
        dut.s_loc_ts_req.value = lreq
        dut.s_loc_edit.value = ledit

    # ------------------------------------------------------------------
    # running and checking
    # ------------------------------------------------------------------
    def busy(self):
        return (any(self.pending) or any(s is not None for s in self.sending) or any(self.decisions)
                or self.settles or any(r is not None for r in self.rx_cur) or any(self.local_q)
                or any(c is not None for c in self.local_cur) or self.local_due)

    async def run(self, max_cycles, drain=400):
        quiet = 0
        for _ in range(max_cycles):
            await self.step()
            if self.busy():
                quiet = 0
            else:
                quiet += 1
                if quiet >= drain:
                    return
        self.errors.append("traffic did not drain in %d cycles" % max_cycles)

    def check(self, label="", expect_no_drops=True, conservation=True):
        seqs = {}
        for e in range(NPORT):
            got = sm.check_egress(self.model, e, self.rx[e], self.errors, "%s egress %d" % (label, e))
            for index, seq in got:
                seqs.setdefault(index, []).append(seq)
        for index, values in seqs.items():
            if len(set(values)) != 1:
                self.errors.append("%s: frame %d left the rings with sequence numbers %s" % (label, index, values))
        for frame in self.model.frames:
            dropped = frame.dropped
            if expect_no_drops and dropped:
                self.errors.append("%s: frame %d tail-dropped at %x" % (label, frame.index, dropped))
        total_drops = sum(bin(f.dropped).count("1") for f in self.model.frames)
        counted = sum(sum(row) for row in self.tail_drops)
        if total_drops != counted:
            self.errors.append("%s: adm_drop reports %d drops, ev_tail_drop %d" % (label, total_drops, counted))
        for r in range(2):
            if [f["data"] for f in self.local_rx[r]] != self.local_sent[r]:
                self.errors.append("%s: local frames at ring %d differ" % (label, r))
        if conservation:
            free = val(self.dut.free_cells)
            if free != sm.NCELL:
                self.errors.append("%s: %d free cells after the traffic drained, want %d" % (label, free, sm.NCELL))
        if self.underruns:
            self.errors.append("%s: %d underruns" % (label, self.underruns))
        if self.errors:
            for line in self.errors[:25]:
                self.dut._log.error(line)
            raise AssertionError("%d errors, first: %s" % (len(self.errors), self.errors[0]))
