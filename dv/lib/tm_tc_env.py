# =============================================================================
# tm_tc_env.py : transparent-clock testbench on the top level
# =============================================================================
import os
import subprocess

import cocotb
from cocotb.triggers import RisingEdge
from scapy.all import Raw, wrpcap

import node_model as nm
import tc_model as tc
import tm_ptp as tp
from tm_env import TopEnv, build_dir

START = 0xFB
SFD = 0xD5
PREAMBLE_BYTES = 7
IDLE_WORD = 0x07070707


class PinFrame:
    """A frame as the XGMII pins carry it: the cycle and lane of its SFD and the bytes after it."""

    def __init__(self, port, direction, cycle, lane):
        self.port = port
        self.direction = direction
        self.cycle = cycle
        self.lane = lane
        self.wire = bytearray()
        self.closed = False
        self.error = False
        self.used = False
        self.end = None

    @property
    def sfd(self):
        return (self.cycle, self.lane)

    @property
    def start(self):
        return (4 * self.cycle + self.lane - 7) // 4

    @property
    def data(self):
        return bytes(self.wire[:-4])

    @property
    def fcs_good(self):
        return len(self.wire) > 4 and nm.fcs_bytes(self.data) == bytes(self.wire[-4:])

    @property
    def good(self):
        return self.closed and not self.error and self.fcs_good


class XgmiiWatch:
    """Follows one XGMII direction byte by byte and records the SFD of every frame."""

    def __init__(self, port, direction):
        self.port = port
        self.direction = direction
        self.frames = []
        self.state = "idle"
        self.count = 0
        self.current = None

    def take(self, cycle, data, ctrl):
        for lane in range(4):
            byte = data >> (8 * lane) & 0xFF
            control = ctrl >> lane & 1
            if self.state == "idle":
                if control and byte == START:
                    self.state = "preamble"
                    self.count = 1
            elif self.state == "preamble":
                if control:
                    self.state = "idle"
                elif self.count < PREAMBLE_BYTES:
                    self.count += 1
                elif byte == SFD:
                    self.current = PinFrame(self.port, self.direction, cycle, lane)
                    self.frames.append(self.current)
                    self.state = "data"
                else:
                    self.state = "idle"
            elif self.state == "data":
                if control:
                    self.current.end = cycle
                    self.current.closed = byte == 0xFD
                    self.current.error = byte != 0xFD
                    self.state = "idle"
                    if control and byte == START:
                        self.state = "preamble"
                        self.count = 1
                else:
                    self.current.wire.append(byte)


def masked(data):
    """Frame bytes with the correctionField cleared, to pair an edited frame with its original."""
    view = tp.PtpView(data)
    if not view.is_ptp:
        return bytes(data)
    return view.with_correction(0)


class TcEnv(TopEnv):
    """Top-level bench with the XGMII pins watched and forwarded PTP frames checked against the model."""

    def __init__(self, dut, seed=1):
        super().__init__(dut, seed)
        self.watch = {}
        self.tc_errors = []
        self.tc_result = None
        self.tc_records = []
        self.pd_delay = [0, 0]
        self.addend = tc.ADDEND_RESET
        self.own_pdelay = False

    async def start(self, configure=True):
        for port in (nm.PORT_A, nm.PORT_B):
            for direction in ("rx", "tx"):
                self.watch[(port, direction)] = XgmiiWatch(port, direction)
        cocotb.start_soon(self._watch_pins())
        await super().start(configure)

    async def _watch_pins(self):
        dut = self.dut
        pins = [(self.watch[(p, d)], getattr(dut, "xgmii_%s_%sd" % (n, d)), getattr(dut, "xgmii_%s_%sc" % (n, d)))
                for p, n in ((nm.PORT_A, "a"), (nm.PORT_B, "b")) for d in ("rx", "tx")]
        while True:
            await RisingEdge(dut.clk)
            # values read at the edge are those of the cycle before it, as the bus monitors count
            cycle = self.now() - 1
            for watch, data, ctrl in pins:
                try:
                    d = int(data.value)
                    c = int(ctrl.value)
                except ValueError:
                    continue
                # an all-control word may still hold a Start in lane 3
                if c == 0xF and d == IDLE_WORD and watch.state == "idle":
                    continue
                watch.take(cycle, d, c)

    # registers of the release ------------------------------------------------------
    async def enable_tc(self, age=None):
        if age is not None:
            await self.write(tc.TC_AGE, age)
        await self.write(tc.TC_CTRL, 1)

    async def read_wide(self, offset):
        lo = await self.read(offset)
        hi = await self.read(offset + 4)
        return (hi & 0xFFFF) << 32 | lo

    # pairing of pin frames ---------------------------------------------------------
    def _pairs(self):
        """Every PTP frame sent on a ring output, with the ring input frame it was forwarded from."""
        pairs = []
        for egress in (nm.PORT_A, nm.PORT_B):
            ingress = 1 - egress
            pool = {}
            for frame in self.watch[(ingress, "rx")].frames:
                if len(frame.wire) > 4:
                    pool.setdefault(masked(frame.data), []).append(frame)
            for out in self.watch[(egress, "tx")].frames:
                if len(out.wire) <= 4 or not tp.PtpView(out.data).is_ptp:
                    continue
                candidates = [f for f in pool.get(masked(out.data), []) if not f.used and f.cycle < out.cycle]
                if candidates:
                    candidates[0].used = True
                    pairs.append((candidates[0], out))
                else:
                    pairs.append((None, out))
        for frame in self.watch[(0, "rx")].frames + self.watch[(1, "rx")].frames:
            frame.used = False
        return pairs

    def _normalize(self, pairs):
        """Give each edited ring egress frame its input correctionField back, so the scoreboard sees
        the forwarding alone. The corrections themselves are checked against the transparent-clock model."""
        originals = {}
        for source, out in pairs:
            if source is not None:
                originals.setdefault(out.data, []).append(source.data)
        for egress in (nm.PORT_A, nm.PORT_B):
            for frame in self.rings[egress].received:
                choices = originals.get(frame.data)
                if choices:
                    frame.edited_from = frame.data
                    frame.data = choices.pop(0)

    # model run ---------------------------------------------------------------------
    def run_model(self):
        self.collect()
        pairs = self._pairs()
        self._normalize(pairs)
        expected, observed = super().run_model()
        if self.own_pdelay:
            expected += self._own_pdelay(observed)
        return self._apply_tc(expected, pairs), observed

    def _own_pdelay(self, observed):
        """The block's own peer-delay frames, which the node model does not send, taken as they came."""
        out = []
        for egress in (nm.PORT_A, nm.PORT_B):
            for number, frame in enumerate(observed[egress]):
                if frame.data[:6] == tp.PDELAY_GROUP and not frame.bad:
                    out.append(nm.Expected(egress=egress, data=frame.data, ingress=egress, klass=6,
                                           order=number, ident=("own_pdelay", egress, number)))
        return out

    def _apply_tc(self, expected, pairs):
        history = tc.RegisterHistory(self.writes, self.resets, self.responses)
        by_source = {}
        for source, out in pairs:
            if source is not None:
                by_source[(out.port, id(source))] = out
        ingress_frames = {p: list(self.watch[(p, "rx")].frames) for p in (nm.PORT_A, nm.PORT_B)}
        frames = []
        items = {}
        for egress in (nm.PORT_A, nm.PORT_B):
            ingress = 1 - egress
            wanted = [x for x in expected if x.egress == egress and x.ingress == ingress
                      and tp.PtpView(x.data).is_ptp]
            used = set()
            rows = []
            for x in wanted:
                source = None
                for frame in ingress_frames[ingress]:
                    if id(frame) not in used and frame.data == x.data:
                        source = frame
                        used.add(id(frame))
                        break
                if source is None:
                    self.tc_errors.append("no ring input frame for forwarded PTP frame %s" % (x.ident,))
                    continue
                rows.append((source.cycle, x, source))
            rows.sort(key=lambda r: r[0])
            for _, x, source in rows:
                view = tp.PtpView(x.data)
                out = by_source.get((egress, id(source)))
                if out is not None:
                    commit = (source.cycle, out.cycle)
                    field = tc.byte_cycle(out.sfd, tp.PtpView(out.data).offset + tc.CORRECTION_OFFSET)
                    delta = tc.residence_delta(history, ingress, source.sfd, out.sfd, self.addend,
                                               self.pd_delay[ingress], field)
                    good = out.good
                else:
                    commit = (source.cycle, source.cycle + nm.ADMIT_LATEST + 434 + len(source.wire) // 4)
                    delta = None
                    good = None
                    if view.message_type == tp.SYNC:
                        continue
                frame = tc.TcFrame(egress, view.message_type, view.two_step, view.key, view.correction,
                                   commit, delta, good, ident=x.ident, leaves=None if out is None else out.end)
                frame.out = out
                frame.expected = x
                frames.append(frame)
                items[id(frame)] = x
        try:
            self.tc_result = tc.TcModel(history).run(frames)
        except tc.TcMargin as margin:
            self.tc_errors.append("stimulus falls in a window the specification leaves open: %s" % margin)
            return expected
        drop = set()
        for outcome in self.tc_result.outcomes:
            frame = outcome.frame
            out = frame.out
            where = "%s to %s %s seq %d (%s)" % (nm.PORT_NAMES[1 - frame.egress], nm.PORT_NAMES[frame.egress],
                                                 tp.MESSAGE_NAMES.get(frame.message_type, frame.message_type),
                                                 frame.key[1], frame.ident)
            if outcome.action == "drop":
                drop.add(id(frame.expected))
                continue
            if out is None:
                continue
            seen = tp.PtpView(out.data).correction
            record = {"where": where, "in": frame.correction, "out": seen, "want": outcome.correction,
                      "action": outcome.action, "delta": frame.delta, "ingress": frame.commit[0],
                      "egress": out.cycle, "good": out.good, "wire": out.data}
            self.tc_records.append(record)
            if not out.good:
                continue
            want = outcome.correction
            exact = outcome.action == "keep" or want in (tc.CORRECTION_MAX, tc.CORRECTION_MIN)
            if exact and seen != want:
                self.tc_errors.append("%s: correctionField %d, expected %d (%s)" % (where, seen, want,
                                                                                    outcome.action))
            elif not exact and abs(seen - want) > tc.TOLERANCE:
                self.tc_errors.append("%s: correctionField %d, expected %d within %d, off by %.2f ns"
                                      % (where, seen, want, tc.TOLERANCE, (seen - want) / 65536))
        return [x for x in expected if id(x) not in drop]

    # dissector check ---------------------------------------------------------------
    def decode_edits(self, name):
        """Write every checked egress PTP frame to a pcap and compare the dissector's fields."""
        records = [r for r in self.tc_records if r["good"]]
        if not records:
            return 0
        folder = os.path.join(build_dir(), "pcap")
        os.makedirs(folder, exist_ok=True)
        path = os.path.join(folder, "%s_ptp_edits.pcap" % name)
        wrpcap(path, [Raw(r["wire"] + nm.fcs_bytes(r["wire"])) for r in records], linktype=1)
        fields = ["ptp.v2.messagetype", "ptp.v2.sequenceid", "ptp.v2.domainnumber", "ptp.v2.correction.ns",
                  "ptp.v2.correction.subns", "ptp.v2.clockidentity", "ptp.v2.sourceportid"]
        args = ["tshark", "-n", "-r", path, "-T", "fields", "-E", "separator=|", "-E", "occurrence=f"]
        for f in fields:
            args += ["-e", f]
        result = subprocess.run(args, capture_output=True, text=True, timeout=120)
        lines = result.stdout.splitlines()
        if result.returncode != 0 or len(lines) != len(records):
            self.tc_errors.append("tshark decoded %d of %d egress PTP frames: %s"
                                  % (len(lines), len(records), result.stderr.strip()[:200]))
            return 0
        for line, record in zip(lines, records):
            values = dict(zip(fields, line.split("|")))
            view = tp.PtpView(record["wire"])
            try:
                ns = int(values["ptp.v2.correction.ns"])
                sub = float(values["ptp.v2.correction.subns"] or 0)
                seq = int(values["ptp.v2.sequenceid"])
                domain = int(values["ptp.v2.domainnumber"])
            except ValueError:
                self.tc_errors.append("tshark gives no PTP fields for %s" % record["where"])
                continue
            decoded = (ns << 16) + round(sub * 65536)
            if seq != view.sequence_id or domain != view.domain:
                self.tc_errors.append("tshark reads %s as sequenceId %d domain %d" % (record["where"], seq, domain))
            want = record["want"]
            if want is None:
                continue
            exact = record["action"] == "keep" or want in (tc.CORRECTION_MAX, tc.CORRECTION_MIN)
            if (exact and decoded != want) or abs(decoded - want) > tc.TOLERANCE:
                self.tc_errors.append("tshark reads the correction of %s as %d ns + %.4f, model %.4f ns"
                                      % (record["where"], ns, sub, want / 65536))
        return len(records)

    # accuracy figure -------------------------------------------------------------------
    def record_accuracy(self, name):
        """Append the worst correction error of the edited frames of this check to a file of
        the build folder, so the suite leaves the figure the README quotes."""
        errors = [abs(r["out"] - r["want"]) / 65536 for r in self.tc_records
                  if r["good"] and r["action"] == "edit"]
        if not errors:
            return
        path = os.path.join(build_dir(), "tc_accuracy.txt")
        lines = []
        if os.path.exists(path):
            with open(path) as handle:
                lines = [line for line in handle if line.split(" ", 1)[0] != name]
        lines.append("%s %d edited frames, worst error %.3f ns (limit %.1f ns)\n"
                     % (name, len(errors), max(errors), tc.TOLERANCE / 65536))
        with open(path, "w") as handle:
            handle.writelines(lines)

    # the whole check ---------------------------------------------------------------
    async def check_tc(self, name, counters=True, tshark=True, timestamps=True, tail_drop=()):
        failure = None
        try:
            board = await self.check(name, counters=counters, tshark=tshark, timestamps=timestamps,
                                     tail_drop=tail_drop)
        except AssertionError as error:
            failure = error
            board = self.scoreboard
        decoded = self.decode_edits(name)
        edits = sum(1 for r in self.tc_records if r["action"] == "edit")
        self.log.info("transparent clock: %d PTP frames checked at ring egress, %d edited, %d dissected",
                      len(self.tc_records), edits, decoded)
        self.record_accuracy(name)
        if self.tc_result is not None:
            for egress in (nm.PORT_A, nm.PORT_B):
                orphan = await self.read_wide(tc.ORPHAN[egress])
                replace = await self.read_wide(tc.REPLACE[egress])
                if orphan != self.tc_result.orphans[egress]:
                    self.tc_errors.append("ORPHAN of %s reads %d, model %d"
                                          % (nm.PORT_NAMES[egress], orphan, self.tc_result.orphans[egress]))
                if replace != self.tc_result.replaced[egress]:
                    self.tc_errors.append("REPLACE of %s reads %d, model %d"
                                          % (nm.PORT_NAMES[egress], replace, self.tc_result.replaced[egress]))
        for text in self.tc_errors[:10]:
            self.log.error(text)
        problems = []
        if self.tc_errors:
            problems.append("%d transparent-clock errors, first: %s" % (len(self.tc_errors), self.tc_errors[0]))
        if failure is not None:
            problems.append(str(failure))
        if problems:
            raise AssertionError("; ".join(problems))
        return board
