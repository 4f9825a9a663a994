# =============================================================================
# tm_scoreboard.py : egress matching, pcap capture and tshark decode
# =============================================================================
import os
import subprocess
import xml.etree.ElementTree as ET

from scapy.all import PcapWriter, Raw

import node_model as nm

CLOCK_NS = 3.2

# last cycle a ring frame cut by a reset may still carry data, after the cycle rst was driven high
RESET_CUT_CYCLES = 2


def timestamp_units(value):
    """m_host_tuser timestamp as a count of 2^-16 ns."""
    frac = value & 0xFFFF
    ns = value >> 16 & 0xFFFFFFFF
    seconds = value >> 48
    return ((seconds * 1_000_000_000 + ns) << 16) + frac


class Match:

    def __init__(self, observed, expected):
        self.observed = observed
        self.expected = expected


def write_pcap(path, packets):
    """Ethernet capture of raw frames, the same file as wrpcap writes for the
    frames dissected. Dissecting every frame took longer than simulating it."""
    with PcapWriter(path, linktype=1) as writer:
        for packet in packets:
            if not writer.header_present:
                writer.write_header(packet)
            writer.write_packet(packet)


class Scoreboard:

    def __init__(self, log):
        self.log = log
        self.errors = []
        self.matches = {e: [] for e in range(4)}
        self.reset_cuts = {e: [] for e in range(4)}
        self.resets = []
        self.unmatched = []

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    # matching ------------------------------------------------------------------
    @staticmethod
    def _fits(observed, data, bad, prefix_ok):
        if observed.egress in (nm.PORT_A, nm.PORT_B, nm.PORT_IL) and bool(observed.bad) != bool(bad):
            if not (observed.truncated and prefix_ok):
                return False
        if observed.data == data:
            return True
        if prefix_ok and (observed.truncated or bad) and data.startswith(observed.data):
            return True
        return prefix_ok and observed.truncated and observed.data.startswith(data[:8])

    @staticmethod
    def _index(pool):
        """Items by exact data, and the few that may also match a prefix or another form."""
        exact = {}
        loose = []
        for item in pool:
            x = item["x"]
            exact.setdefault(x.data, []).append(item)
            for data, _ in x.alternatives:
                exact.setdefault(data, []).append(item)
            if x.prefix_ok:
                loose.append(item)
        return exact, loose

    def _candidates(self, observed, pool, index=None):
        exact, loose = index if index is not None else self._index(pool)
        out = []
        seen = set()
        for item in exact.get(observed.data, []) + loose:
            if item.get("used") or id(item) in seen:
                continue
            seen.add(id(item))
            x = item["x"]
            if x.deadline is not None and observed.start is not None and observed.start > x.deadline:
                continue
            # a copy the model expects after a reset cannot be a frame that started before it
            opened = self._opening_reset(x)
            if opened is not None and observed.start is not None and observed.start <= opened:
                continue
            forms = [(x.data, x.bad, x.prefix_ok)] + [(data, bad, False) for data, bad in x.alternatives]
            if any(self._fits(observed, data, bad, prefix_ok) for data, bad, prefix_ok in forms):
                out.append(item)
        # host copies of one frame from A and B are alike once untagged, so the reported port picks
        if observed.egress == nm.PORT_HOST:
            out.sort(key=lambda item: (item["x"].ingress != observed.ingress_port, not item["x"].required,
                                       item["x"].order))
        else:
            out.sort(key=lambda item: (not item["x"].required, item["x"].order))
        return out

    def _opening_reset(self, x):
        """Cycle of the last reset before the model expected x, or None."""
        closing = len(self.resets)
        if x.deadline is not None:
            closing = sum(1 for cycle in self.resets if cycle <= x.deadline) - 1
        return self.resets[closing - 1] if closing > 0 else None

    def cut_by_reset(self, o):
        """Cycle of the reset that cut an incomplete frame, or None."""
        if not o.truncated or o.start is None:
            return None
        for cycle in self.resets:
            if o.start > cycle:
                continue
            if o.egress in (nm.PORT_IL, nm.PORT_HOST) or o.end is None:
                return cycle
            if o.end <= cycle + RESET_CUT_CYCLES:
                return cycle
        return None

    def match(self, expected, observed_by_egress, resets=()):
        self.resets = sorted(resets)
        for egress in range(4):
            pool = [{"x": x} for x in expected if x.egress == egress]
            index = self._index(pool)
            for o in observed_by_egress.get(egress, []):
                # a frame cut by a reset is no frame of the model, so it is kept out of the matching
                cut = self.cut_by_reset(o)
                if cut is not None:
                    self.reset_cuts[egress].append(o)
                    self.log.info("%s frame from cycle %s cut by the reset of cycle %d after %d bytes, last at %s"
                                  % (nm.PORT_NAMES[egress], o.start, cut, len(o.data), o.end))
                    continue
                if egress in (nm.PORT_A, nm.PORT_B) and not o.truncated and not o.fcs_good and not o.stomped:
                    self.error("%s egress frame at cycle %s has a bad FCS that is not a stomp"
                               % (nm.PORT_NAMES[egress], o.start))
                if egress in (nm.PORT_IL, nm.PORT_HOST) and not o.sof:
                    self.error("%s frame without the start-of-frame bit on its first beat"
                               % nm.PORT_NAMES[egress])
                candidates = self._candidates(o, pool, index)
                if not candidates:
                    self.error("unexpected frame on %s at cycle %s: %d bytes%s%s %s"
                               % (nm.PORT_NAMES[egress], o.start, len(o.data),
                                  " bad" if o.bad else "", " truncated" if o.truncated else "",
                                  o.data[:24].hex()))
                    continue
                chosen = candidates[0]
                chosen["used"] = True
                self.matches[egress].append(Match(o, chosen["x"]))
            for item in pool:
                x = item["x"]
                if not item.get("used"):
                    self.unmatched.append(x)
                if x.required and not item.get("used"):
                    self.error("missing frame on %s: from %s, %d bytes, ident %s %s"
                               % (nm.PORT_NAMES[egress], nm.PORT_NAMES[x.ingress], len(x.data),
                                  x.ident, x.data[:24].hex()))
        self._check_order()
        return self.errors

    def _check_order(self):
        for egress, matches in self.matches.items():
            last = {}
            for m in matches:
                x = m.expected
                group = (x.ingress, x.klass)
                if group in last and x.order < last[group]:
                    self.error("order broken on %s for ingress %s class %d at cycle %s"
                               % (nm.PORT_NAMES[egress], nm.PORT_NAMES[x.ingress], x.klass, m.observed.start))
                last[group] = x.order

        # numbers rise on the ring port that committed to each local frame first
        first = {}
        for egress in (nm.PORT_A, nm.PORT_B):
            for m in self.matches[egress]:
                if m.expected.local >= 0 and m.observed.start is not None:
                    known = first.get(m.expected.local)
                    if known is None or m.observed.start < known[1]:
                        first[m.expected.local] = (egress, m.observed.start)

        # Reset is taken to clear the sequence counter to 0 with the other control state, so the
        # first local frame after each reset must carry number 0 and the rising check starts over.
        epochs = {}
        for local, (egress, start) in first.items():
            epoch = sum(1 for cycle in self.resets if cycle < start)
            epochs.setdefault(epoch, []).append((start, local))
        numbers = {}
        for egress in (nm.PORT_A, nm.PORT_B):
            for m in self.matches[egress]:
                if m.expected.local >= 0 and first.get(m.expected.local, (None,))[0] == egress:
                    seq = nm.frame_seq(m.observed.data)
                    if seq is None:
                        self.error("local frame on %s at cycle %s carries no HSR tag or PRP trailer"
                                   % (nm.PORT_NAMES[egress], m.observed.start))
                    else:
                        numbers[m.expected.local] = seq
        for epoch, frames in sorted(epochs.items()):
            frames.sort()
            opening = numbers.get(frames[0][1])
            if opening is not None and opening != 0:
                self.error("first local frame after reset %d carries number %d, not 0" % (epoch, opening))
            for egress in (nm.PORT_A, nm.PORT_B):
                last_seq = None
                for start, local in frames:
                    if first[local][0] != egress or local not in numbers:
                        continue
                    seq = numbers[local]
                    if last_seq is not None and not 1 <= nm.seq_ahead(seq, last_seq) <= 32767:
                        self.error("sequence numbers out of order on %s: %d after %d"
                                   % (nm.PORT_NAMES[egress], seq, last_seq))
                    last_seq = seq

    def matched(self, egress):
        return self.matches[egress]

    def tail_dropped(self, egress, klass):
        """Good ring frames the model sent to a queue that never left it."""
        return sum(1 for x in self.unmatched
                   if x.egress == egress and x.klass == klass and x.ingress in (nm.PORT_A, nm.PORT_B)
                   and not x.bad and x.deadline is None)

    # host sideband ---------------------------------------------------------------
    def check_host(self, predict=None):
        """Port, kind and ingress timestamp of every host copy of a ring frame.

        predict gives the (earliest, latest) timestamp of a copy in 2^-16 ns, or None where the
        PHC time is not modelled. Returns (timestamp less the earliest, expected) of every copy checked.
        """
        offsets = []
        for m in self.matches[nm.PORT_HOST]:
            o, x = m.observed, m.expected
            if x.local >= 0 or x.kind == nm.KIND_OTHER and x.sfd_cycle == 0:
                continue
            if o.ingress_port != x.ingress:
                self.error("host frame from %s reports ingress port %d"
                           % (nm.PORT_NAMES[x.ingress], o.ingress_port))
            if o.kind != x.kind:
                self.error("host frame from %s reports kind %d, expected %d"
                           % (nm.PORT_NAMES[x.ingress], o.kind, x.kind))
            if o.first_user & 2:
                self.error("host frame carries the bad-frame bit")
            if o.timestamp >> 16 & 0xFFFFFFFF >= 1_000_000_000:
                self.error("host frame from %s with SFD in cycle %d stamped with %d ns"
                           % (nm.PORT_NAMES[x.ingress], x.sfd_cycle, o.timestamp >> 16 & 0xFFFFFFFF))
            if predict is None:
                continue
            window = predict(x)
            if window is None:
                self.error("host frame from %s with SFD in cycle %d: no PHC time is modelled for that cycle"
                           % (nm.PORT_NAMES[x.ingress], x.sfd_cycle))
                continue
            stamp = timestamp_units(o.timestamp)
            low, high = window
            if not low <= stamp <= high:
                miss = stamp - low if stamp < low else stamp - high
                self.error("host frame from %s with SFD in cycle %d stamped %d units of 2^-16 ns from the "
                           "PHC time of that cycle (%d..%d)" % (nm.PORT_NAMES[x.ingress], x.sfd_cycle, miss,
                                                               low, high))
            offsets.append((stamp - low, x))
        return offsets

    # pcap and tshark -------------------------------------------------------------
    def write_pcaps(self, folder, name):
        paths = {}
        os.makedirs(folder, exist_ok=True)
        for egress, matches in self.matches.items():
            packets = []
            for m in matches:
                pkt = Raw(bytes(m.observed.data))
                pkt.time = (m.observed.start or 0) * CLOCK_NS * 1e-9
                packets.append(pkt)
            path = os.path.join(folder, "%s_%s.pcap" % (name, nm.PORT_NAMES[egress].lower()))
            write_pcap(path, packets)
            paths[egress] = path
        return paths

    def decode(self, paths):
        """Decode every egress capture with tshark and compare its fields with the model's."""
        checked = {"hsr": 0, "ptp": 0}
        for egress, path in paths.items():
            matches = self.matches[egress]
            if not matches:
                continue
            result = subprocess.run(["tshark", "-n", "-r", path, "-T", "pdml"], capture_output=True,
                                    text=True, timeout=120)
            if result.returncode != 0:
                self.error("tshark failed on %s: %s" % (path, result.stderr.strip()[:200]))
                continue
            packets = ET.fromstring(result.stdout).findall("packet")
            if len(packets) != len(matches):
                self.error("tshark decoded %d frames of %d in %s" % (len(packets), len(matches), path))
                continue
            for packet, m in zip(packets, matches):
                fields = {}
                for f in packet.iter("field"):
                    name = f.get("name")
                    if name and name not in fields:
                        fields[name] = f
                h = nm.parse(m.expected.data)
                if h.hsr:
                    checked["hsr"] += 1
                    self._decode_hsr(fields, h, m, egress)
                if h.ptp:
                    checked["ptp"] += 1
                    self._decode_ptp(fields, h, m, egress)
        return checked

    def _field(self, fields, name):
        f = fields.get(name)
        if f is None:
            return None
        value = f.get("show")
        try:
            return int(value, 0)
        except (TypeError, ValueError):
            return value

    def _decode_hsr(self, fields, h, m, egress):
        where = "%s frame at cycle %s" % (nm.PORT_NAMES[egress], m.observed.start)
        seq = self._field(fields, "hsr.sequence_nr")
        lsdu = self._field(fields, "hsr.lsdu_size")
        lane = self._field(fields, "hsr.laneid")
        if seq is None or lsdu is None:
            self.error("tshark finds no HSR tag in %s" % where)
            return
        if seq != h.seq or lsdu != h.lsdu or lane != (h.path & 1):
            self.error("tshark decodes %s as sequence %s, LSDU %s, lane %s; model %d, %d, %d"
                       % (where, seq, lsdu, lane, h.seq, h.lsdu, h.path & 1))
        # A stomped frame keeps the LSDU size it arrived with, so the dissector's length check does not
        # apply. A frame that arrived with a wrong LSDU size is forwarded with it and must be flagged.
        showname = fields["hsr.lsdu_size"].get("showname", "")
        data = m.observed.data
        truthful = h.lsdu == max(len(data), 60) - (h.hsr_offset + 2)
        if not m.observed.bad and truthful and "[correct]" not in showname:
            self.error("tshark flags the LSDU size of %s: %s" % (where, showname))
        if not m.observed.bad and not truthful and "[correct]" in showname:
            self.error("tshark takes the wrong LSDU size of %s as correct: %s" % (where, showname))
        if m.expected.local >= 0 and lane != egress:
            self.error("%s carries lane %s, expected the egress port's %d" % (where, lane, egress))

    def _decode_ptp(self, fields, h, m, egress):
        where = "%s frame at cycle %s" % (nm.PORT_NAMES[egress], m.observed.start)
        message = self._field(fields, "ptp.v2.messagetype")
        sequence = self._field(fields, "ptp.v2.sequenceid")
        domain = self._field(fields, "ptp.v2.domainnumber")
        if message is None or sequence is None:
            self.error("tshark finds no PTP message in %s" % where)
            return
        if message != h.ptp_type or sequence != h.ptp_seq or domain != h.ptp_domain:
            self.error("tshark decodes PTP in %s as type %s sequenceId %s domain %s; model %d %d %d"
                       % (where, message, sequence, domain, h.ptp_type, h.ptp_seq, h.ptp_domain))
