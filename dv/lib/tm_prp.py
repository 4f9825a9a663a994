# =============================================================================
# tm_prp.py : PRP trailer frames, mode changes and trailer decode
# =============================================================================
import subprocess

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge
from scapy.all import IP, UDP, Dot1Q, Ether, Raw

import node_model as nm
import tm_topframes as tf
from tm_env import TopEnv
from tm_traffic import FILL_SOURCE, GROUP, source_mac

# Frames carry IPv4, whose length field lets tshark tell the trailer from the payload.
IP_HEADER = 14 + 20 + 8
UDP_PORTS = (40000, 40001)

# With zero padding taken as padding, tshark hides the trailer of a frame shorter than 66 bytes.
TSHARK_PRP = ["-o", "eth.padding:Never"]
PRP_FIELDS = ("prp.trailer.prp_sequence_nr", "prp.trailer.prp_lan", "prp.trailer.prp_size")

_fill_numbers = [0]


# -----------------------------------------------------------------------------
# Frames
# -----------------------------------------------------------------------------
def ip_frame(dst, src, length, ident, vlan=None):
    """IPv4 and UDP frame of length bytes without FCS; vlan is a TCI."""
    header = IP_HEADER + (4 if vlan is not None else 0)
    payload = tf.filler(ident, max(0, length - header))
    ether = Ether(dst=tf.mac(dst), src=tf.mac(src))
    if vlan is not None:
        ether = ether / Dot1Q(prio=vlan >> 13, vlan=vlan & 0xFFF)
    pkt = ether / IP(src="10.0.0.1", dst="239.1.1.1", ttl=1) / UDP(sport=UDP_PORTS[0], dport=UDP_PORTS[1]) / Raw(payload)
    return bytes(pkt)


def prp_frame(dst, src, seq, lan, size, ident, vlan=None):
    """PRP frame of size bytes on the wire with FCS, returned without FCS."""
    return nm.append_trailer(ip_frame(dst, src, size - 4 - nm.TRAILER_BYTES, ident, vlan), seq, lan)


def hsr_ip_frame(dst, src, seq, path, size, ident):
    """HSR frame of size bytes on the wire with FCS carrying IPv4, returned without FCS."""
    return nm.insert_hsr(ip_frame(dst, src, size - 4 - 6, ident), path, seq)


def with_trailer_word(frame, seq=None, lan=None, size=None, suffix=None):
    """The same frame with fields of its last six bytes replaced."""
    old_seq, word, old_suffix = (int.from_bytes(frame[i:i + 2], "big") for i in (-6, -4, -2))
    seq = old_seq if seq is None else seq
    lan = word >> 12 if lan is None else lan
    size = word & 0xFFF if size is None else size
    suffix = old_suffix if suffix is None else suffix
    tail = bytes([seq >> 8 & 0xFF, seq & 0xFF, (lan & 0xF) << 4 | size >> 8 & 0xF, size & 0xFF,
                  suffix >> 8, suffix & 0xFF])
    return bytes(frame[:-6]) + tail


# -----------------------------------------------------------------------------
# Both LAN copies of several sources with a chosen skew
# -----------------------------------------------------------------------------
class LanPairPlan:
    """Copies on LAN A and LAN B of each frame of several sources; the late LAN trails by a skew.

    corrupt holds (source, index) pairs whose early copy has a bad FCS. swap gives every
    copy the other LAN's identifier."""

    def __init__(self, sources, count, size, skews, early=nm.PORT_A, first_seq=0, dst=GROUP,
                 corrupt=(), ident_base=0, vlan=None, swap=False):
        self.early = early
        self.late = nm.PORT_B if early == nm.PORT_A else nm.PORT_A
        self.sources = [source_mac(i) for i in range(sources)] if isinstance(sources, int) else list(sources)
        self.count = count
        self.size = size
        self.skews = skews if isinstance(skews, (list, tuple)) else [skews] * len(self.sources)
        self.first_seq = first_seq
        self.dst = dst
        self.corrupt = set(corrupt)
        self.ident_base = ident_base
        self.vlan = vlan
        self.swap = swap
        self.early_list = []
        self.late_list = []
        self._build()

    def _size(self, position):
        return self.size(position) if callable(self.size) else self.size

    def _lan(self, port):
        lan = nm.LAN_A if port == nm.PORT_A else nm.LAN_B
        if self.swap:
            lan = nm.LAN_B if lan == nm.LAN_A else nm.LAN_A
        return lan

    def _frame(self, s, j, port):
        seq = (self.first_seq + j) % nm.SEQ_MOD
        ident = self.ident_base + s * 100000 + j
        size = self._size(j * len(self.sources) + s)
        return prp_frame(self.dst, self.sources[s], seq, self._lan(port), size, ident, self.vlan), ident

    def _build(self):
        n = len(self.sources)
        late_keys = {}
        for s in range(n):
            for j in range(self.count):
                frame, ident = self._frame(s, j, self.early)
                self.early_list.append((frame, ident, (s, j) in self.corrupt, (s, j)))
                frame, ident = self._frame(s, j, self.late)
                late_keys[(j + self.skews[s]) * n + s] = (frame, ident, False, (s, j))
        self.early_list.sort(key=lambda item: item[3][1] * n + item[3][0])
        for position in range(max(late_keys) + 1):
            if position in late_keys:
                self.late_list.append(late_keys[position])
            else:
                # single-copy filler keeps both inputs in step
                fill = _fill_numbers[0]
                _fill_numbers[0] = (fill + 1) % nm.SEQ_MOD
                frame = prp_frame(self.dst, FILL_SOURCE, fill, self._lan(self.late), self._size(position),
                                  700000 + fill)
                self.late_list.append((frame, 700000 + fill, False, None))

    def send(self, env):
        records = {nm.PORT_A: [], nm.PORT_B: []}
        for port, items in ((self.early, self.early_list), (self.late, self.late_list)):
            for frame, ident, bad, key in items:
                corrupt = tf.corrupt_payload if bad else None
                records[port].append((env.rings[port].send(frame, ident=ident, corrupt=corrupt), key))
        self.records = records
        return records

    def numbers(self):
        """Every (source, number) the plan sends on both LANs."""
        return {(bytes(self.sources[s]), (self.first_seq + j) % nm.SEQ_MOD)
                for s in range(len(self.sources)) for j in range(self.count)}

    def measured_skew(self):
        """Largest number of frames of one source by which a late copy trailed its early copy."""
        starts = {}
        for record, key in self.records[self.early]:
            if record.sent:
                starts.setdefault(key[0], []).append((key[1], record.start))
        worst = 0
        for record, key in self.records[self.late]:
            if key is None or not record.sent:
                continue
            s, j = key
            ahead = [jj for jj, start in starts.get(s, []) if start <= record.start]
            if ahead:
                worst = max(worst, max(ahead) - j)
        return worst


# -----------------------------------------------------------------------------
# Testbench with mode changes
# -----------------------------------------------------------------------------
class ModeEnv(TopEnv):
    """Top testbench that changes the operating mode; each sweep is taken as an initialization."""

    def __init__(self, dut, seed=1):
        super().__init__(dut, seed)
        self.sweeps = []
        self.changes = []
        self.stream_starts = None

    def watch_stream_starts(self):
        """Record the cycle of every start-of-frame beat taken on s_il and s_host. Call it before
        the first frame is sent."""
        self.stream_starts = {nm.PORT_IL: [], nm.PORT_HOST: []}
        cocotb.start_soon(self._record_stream_starts())

    async def _record_stream_starts(self):
        dut = self.dut
        pins = [(port, getattr(dut, name + "_tvalid"), getattr(dut, name + "_tready"), getattr(dut, name + "_tuser"))
                for port, name in ((nm.PORT_IL, "s_il"), (nm.PORT_HOST, "s_host"))]
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            for port, valid, ready, user in pins:
                if int(valid.value) and int(ready.value) and int(user.value) & 1:
                    self.stream_starts[port].append(self.now())

    async def release_reset(self):
        self.mode = nm.MODE_DANH
        return await super().release_reset()

    async def set_mode(self, mode, ctrl=nm.CTRL_ALL, prp_cfg=None, skew_time=None):
        """Disable every port, write the mode, wait for its sweep, then enable the ports."""
        old = getattr(self, "mode", nm.MODE_DANH)
        written = await self.write_mode(mode, prp_cfg, skew_time)
        done = written
        if mode != old:
            done = await self.wait_sweep(written)
        self.mode = mode
        await self.write("CTRL", mode << 4 | ctrl)
        return written, done

    async def write_mode(self, mode, prp_cfg, skew_time):
        """Every port off in the current mode, PRP_CFG and SKEW_TIME where given, then the mode
        alone. Returns the cycle after the mode write."""
        await self.write("CTRL", getattr(self, "mode", nm.MODE_DANH) << 4)
        if prp_cfg is not None:
            await self.write("PRP_CFG", prp_cfg)
        if skew_time is not None:
            await self.write("SKEW_TIME", skew_time)
        await self.write("CTRL", mode << 4)
        return self.now()

    async def wait_sweep(self, written):
        status = await self.read("STATUS")
        while not status & nm.STATUS_INIT_DONE:
            if self.now() - written > nm.INIT_CYCLES_MAX + 64:
                raise AssertionError("STATUS bit 0 still low %d cycles after the mode write"
                                     % (self.now() - written))
            await self.cycles(16)
            status = await self.read("STATUS")
        done = self.now()
        if done - written > nm.INIT_CYCLES_MAX + 40:
            raise AssertionError("the mode sweep took %d cycles" % (done - written))
        self.inits.append(done)
        self.sweeps.append((written, done))
        return done

    async def change_mode(self, mode, prp_cfg=None, skew_time=None, ctrl=nm.CTRL_ALL, after_write=None):
        """Every port off, the new mode, the sweep watched by STATUS reads, the free-cell count read
        once STATUS bit 0 is up, then the ports on again. Returns (written, sweeping, done), sweeping
        being the issue cycle of the last read that still showed the sweep."""
        written = await self.write_mode(mode, prp_cfg, skew_time)

        # a stream egress whose first beat waits on tready at the write is already leaving
        offered = []
        for port, name in ((nm.PORT_IL, "m_il"), (nm.PORT_HOST, "m_host")):
            sink = self.il.sink if port == nm.PORT_IL else self.host.sink
            if int(getattr(self.dut, name + "_tvalid").value) and not sink.active:
                offered.append(port)
                self.offered.append((written, port))
        if after_write is not None:
            after_write()

        sweeping = written
        while True:
            issued = self.now()
            if await self.read("STATUS") & nm.STATUS_INIT_DONE:
                break
            sweeping = issued
            if self.now() - written > nm.INIT_CYCLES_MAX + 64:
                raise AssertionError("STATUS bit 0 still low %d cycles after the mode write" % (self.now() - written))
            await self.cycles(16)
        done = self.now()
        buf_free = await self.read("BUF_FREE")
        self.inits.append(done)
        self.sweeps.append((written, done))
        self.mode = mode
        self.changes.append({"written": written, "sweeping": sweeping, "done": done, "offered": offered,
                             "buf_free": buf_free})
        await self.write("CTRL", mode << 4 | ctrl)
        return written, sweeping, done

    def sweep_faults(self):
        """Frames starting on an egress while a sweep surely ran, apart from a first beat already
        offered at the write, and a free-cell count other than after reset once STATUS bit 0 rose."""
        faults = []
        observed = self.observed()
        reset_free = nm.NodeModel().read(nm.REG["BUF_FREE"]) & 0xFFF
        for change in self.changes:
            written, sweeping = change["written"], change["sweeping"]
            for port, frames in observed.items():
                starts = sorted(f.start for f in frames if f.start is not None and written < f.start <= sweeping)
                if port in change["offered"]:
                    starts = starts[1:]
                if starts:
                    faults.append("%d frames start on %s after the mode write at cycle %d while STATUS bit 0 still "
                                  "read low (until cycle %d), at %s" % (len(starts), nm.PORT_NAMES[port], written,
                                                                       sweeping, starts[:6]))
            if change["buf_free"] & 0xFFF != reset_free:
                faults.append("BUF_FREE reads %d free cells when STATUS bit 0 has risen after the mode write at "
                              "cycle %d, %d after reset" % (change["buf_free"] & 0xFFF, written, reset_free))
        return faults

    def stream_arrivals(self):
        after_reset = [i for i in self.inits if not any(low < i <= high for low, high in self.sweeps)]
        resets = list(zip(self.resets, after_reset))
        changes = nm.mode_writes(self.writes, self.resets)
        windows = resets + list(self.sweeps) + [(cycle, cycle) for cycle in changes]
        if self.stream_starts is not None:
            for stream in (self.il, self.host):
                self.date_pieces(stream, self.stream_starts[stream.port])
        arrivals = self.il.arrivals(windows) + self.host.arrivals(windows)
        for stream in (self.il, self.host):
            arrivals += self.cut_at_writes(stream, changes, resets)
        return arrivals

    @staticmethod
    def date_pieces(stream, starts):
        """Give every piece of a frame split on a start-of-frame beat its own start, and a piece cut
        by the next start beat that beat's cycle as its end. starts holds the cycle of every start
        beat taken, in order."""
        pieces = [frame for frame in stream.accepted if frame.sof]
        if len(pieces) > len(starts):
            raise AssertionError("%s: %d frames with a start beat were taken, %d start beats recorded"
                                 % (nm.PORT_NAMES[stream.port], len(pieces), len(starts)))
        for piece, cycle in zip(pieces, starts):
            if piece.start is None:
                piece.start = cycle
            elif piece.start != cycle:
                raise AssertionError("%s: the monitor took a start beat at cycle %d, the recorder at %d"
                                     % (nm.PORT_NAMES[stream.port], piece.start, cycle))
        for piece, cycle in zip(pieces, starts[1:]):
            if not piece.closed:
                piece.end = cycle

    @staticmethod
    def cut_at_writes(stream, changes, resets):
        """Frames whose first beat was taken before a mode write and whose tlast, or the start beat
        that ends them in the dropped rest, after it.

        A piece that a start beat cuts has an end only once date_pieces() has run. Without it such
        a piece is left to the rules of arrivals() as cut by a new start."""
        out = []
        for frame in stream.accepted:
            if not frame.sof or frame.start is None or frame.end is None:
                continue
            if any(frame.end >= low and frame.start <= high for low, high in resets):
                continue
            written = [w for w in changes if frame.start < w <= frame.end]
            if not written:
                continue
            head = min(len(frame.data), nm.STREAM_BEAT * (written[0] - frame.start + 1))
            out.append(nm.StreamArrival(port=stream.port, data=frame.data, end=frame.end, cut=True,
                                        written=written[0], head=head))
        return out


# -----------------------------------------------------------------------------
# tshark decode of trailers
# -----------------------------------------------------------------------------
def decode_trailers(board, paths):
    """Every egress frame that the model gives a trailer is decoded by tshark with its sequence
    number, LAN identifier and size, and every frame without one is read as such. Returns the
    counts of trailers and of frames without."""
    checked = {"trailer": 0, "none": 0}
    for egress, path in paths.items():
        matches = board.matched(egress)
        if not matches:
            continue
        args = ["tshark", "-n", "-r", path] + TSHARK_PRP + ["-T", "fields", "-E", "separator=|"]
        for name in PRP_FIELDS:
            args += ["-e", name]
        result = subprocess.run(args, capture_output=True, text=True, timeout=120)
        if result.returncode != 0:
            board.error("tshark failed on %s: %s" % (path, result.stderr.strip()[:200]))
            continue
        rows = [line.split("|") for line in result.stdout.splitlines()]
        if len(rows) != len(matches):
            board.error("tshark decoded %d frames of %d in %s" % (len(rows), len(matches), path))
            continue
        for row, m in zip(rows, matches):
            where = "%s frame at cycle %s" % (nm.PORT_NAMES[egress], m.observed.start)
            trailer = nm.trailer_of(m.expected.data)
            values = [int(v, 0) if v else None for v in row]
            if trailer is None:
                checked["none"] += 1
                if any(v is not None for v in values):
                    board.error("tshark finds a trailer %s in %s, which the model sends without" % (values, where))
                continue
            checked["trailer"] += 1
            if values != [trailer.seq, trailer.lan, trailer.size]:
                board.error("tshark decodes the trailer of %s as %s; model sequence %d, LAN %X, size %d"
                            % (where, values, trailer.seq, trailer.lan, trailer.size))
    return checked
