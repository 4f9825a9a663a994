# =============================================================================
# switch_model.py : transaction model of the shared buffer and egresses
# =============================================================================
"""Expected egress traffic of tm_switch, written from doc/switch.rst and the
interface specification. The model works on whole frames: it says which
copies must leave which egress, with which bytes and descriptor fields, and
which copies may legally be absent."""

import os
from bisect import bisect_right
from collections import defaultdict

PORT_A, PORT_B, PORT_IL, PORT_HOST = 0, 1, 2, 3

# cell count of the build under test (Switch datasheet 2.1.1), set by a suite
# that builds a smaller buffer
BUILDS = (2048, 512, 256)
NCELL = int(os.environ.get("TM_NCELL", "2048"))
assert NCELL in BUILDS, "TM_NCELL %d is not a listed build" % NCELL
CELL_W = NCELL.bit_length() - 1

# cells the block keeps for itself (interface 4.5): the free-list sentinel,
# two spares per ingress writer and six per ring ingress
KEPT_CELLS = 1 + 4 * 2 + 2 * 6
POOL_CELLS = NCELL - KEPT_CELLS


def top_reserve(ncell=None):
    """Reset reservation of class 7 at every egress (interface 4.5): two
    frames of 26 cells, or one in the 256-cell build."""
    ncell = NCELL if ncell is None else ncell
    return 26 if ncell < 512 else 52


def reset_queues(ncell=None):
    """Reset (reservation, limit) of every queue, by egress and class."""
    return [[(0, 2047)] * 7 + [(top_reserve(ncell), 2047)] for _ in range(4)]
CELL_BYTES = 64
META_BYTES = 20

DESC_FIELDS = {
    "INGRESS": (0, 2),
    "CLASS": (2, 3),
    "DEST": (5, 4),
    "HSR_IN": (9, 1),
    "VLAN_IN": (10, 1),
    "TAG_NEW": (11, 1),
    "SEQ_NEW": (12, 1),
    "SEQ": (13, 16),
    "PTP": (29, 1),
    "SUP": (30, 1),
    "META": (31, 1),
    "HOLD": (32, 1),
    "HOLD_PORT": (33, 2),
    "HOLD_GEN": (35, 4),
    "HOST_TAG": (39, 8),
    "TS_REQ": (47, 1),
    "RAW": (48, 1),
    "PTP_TYPE": (49, 4),
    "PTP_DOMAIN": (53, 8),
    "TWO_STEP": (61, 1),
    "PTP_SEQ": (62, 16),
    "LEN": (78, 14),
    "PATH": (92, 4),
    "PTP_SRC": (96, 16),
    "RCT": (112, 1),
    "TC_OP": (113, 3),
    "TC_IDX": (116, 3),
    "LOCAL": (119, 1),
}


def pack_desc(**fields):
    value = 0
    for name, field_value in fields.items():
        lo, width = DESC_FIELDS[name]
        value |= (field_value & ((1 << width) - 1)) << lo
    return value


def unpack_desc(value):
    return {name: (value >> lo) & ((1 << width) - 1) for name, (lo, width) in DESC_FIELDS.items()}


def host_reach(frame):
    """Egresses a host frame may leave by, which its admission tests
    (interface 2.4 and 3.8): both ring ports for a redundant frame, otherwise
    bits 2:0 of its port mask. A raw frame's mask is its destination set
    unless the test gives one."""
    if frame.fields["TAG_NEW"]:
        return 0b011
    return getattr(frame, "port_mask", frame.fields["DEST"]) & 0b111


def cells_of(length):
    """Cells a frame of `length` bytes occupies: the first cell carries the
    timestamp prefix and 44 frame bytes, every further cell 64 bytes."""
    first = CELL_BYTES - META_BYTES
    if length <= first:
        return 1
    return 1 + (length - first + CELL_BYTES - 1) // CELL_BYTES


class Frame:
    """One ingress frame and what the decision said about it."""

    def __init__(self, ingress, data, desc, status=0, ts=0, raw=0, settle_ok=None, index=0):
        self.ingress = ingress
        self.data = bytes(data)
        self.desc = desc
        self.status = status
        self.ts = ts
        self.raw = raw
        self.settle_ok = settle_ok
        self.index = index
        self.dropped = 0

    @property
    def fields(self):
        return unpack_desc(self.desc)


class SwitchModel:
    """Frames in, expected copies out. The tail-drop outcome of a ring copy
    is taken from adm_drop and checked for consistency elsewhere; every other
    outcome follows from the frame and its decision alone."""

    def __init__(self):
        self.frames = []

    def add(self, frame):
        frame.index = len(self.frames)
        self.frames.append(frame)

    def expected(self, egress):
        """List of (frame, required) for copies that may leave `egress`:
        required copies must appear, optional ones (cut-through frames that
        ended bad) may appear with a non-zero status or not at all."""
        result = []
        for frame in self.frames:
            f = frame.fields
            dest = f["DEST"] & ~(1 << frame.ingress)
            if not dest >> egress & 1 or frame.dropped >> egress & 1:
                continue
            if getattr(frame, "orphaned", 0) >> egress & 1:
                continue
            if getattr(frame, "flushed", 0) >> egress & 1:
                continue
            # the held copy: the interlink copy, or the host copy of a frame with none
            held = egress == PORT_IL or (egress == PORT_HOST and not dest >> PORT_IL & 1)
            if held and f["HOLD"]:
                if frame.settle_ok:
                    continue
                if frame.status:
                    continue
                result.append((frame, True))
                continue
            stream = frame.ingress >= PORT_IL
            if frame.status:
                if stream or egress == PORT_HOST:
                    continue
                result.append((frame, False))
                continue
            result.append((frame, True))
        return result

    def flush(self, egress, started):
        """A mode change at `egress` (interface specification, section 3.12).
        Every copy the egress still owes, apart from those in `started`, which
        were already leaving, is taken off its queue unsent. Returns the tail
        drops per class: one for each such copy that would have been sent. A
        copy that would never leave (ended bad, or a duplicate by its
        settlement) is discarded without a count."""
        drops = [0] * 8
        leaving = set(id(frame) for frame in started)
        for frame, required in self.expected(egress):
            if id(frame) in leaving:
                continue
            frame.flushed = getattr(frame, "flushed", 0) | (1 << egress)
            if required:
                drops[frame.fields["CLASS"]] += 1
        return drops

    def disable(self, egress, started):
        """A port disabled at `egress` (interface specification, section 4.3).
        The frame it is sending is finished, and every other copy it owes is
        discarded and counted as at a mode change. Returns the tail drops per
        class."""
        return self.flush(egress, started)

    @staticmethod
    def out_desc(frame, egress, seq=None):
        f = dict(frame.fields)
        if egress < 2:
            f["PATH"] = egress
            if f["SEQ_NEW"] and seq is not None:
                f["SEQ"] = seq
        return f


def check_egress(model, egress, received, errors, label):
    """Match the frames seen at one egress against the model.

    received: list of dicts with keys data, status, desc, ts, raw.
    Checks bytes, status, descriptor fields, timestamps, order per ingress and
    class, and that every required copy arrived exactly once."""
    expected = model.expected(egress)
    by_key = defaultdict(list)
    for frame, required in expected:
        by_key[(frame.ingress, frame.data)].append([frame, required, False])
    last_index = {}
    seqs = []
    for rx in received:
        candidates = by_key.get((unpack_desc(rx["desc"])["INGRESS"], rx["data"]))
        match = None
        if candidates:
            for entry in candidates:
                if not entry[2]:
                    match = entry
                    break
        if match is None:
            hint = ""
            for frame, _ in expected:
                if len(frame.data) == len(rx["data"]) and frame.ingress == unpack_desc(rx["desc"])["INGRESS"]:
                    diff = [i for i in range(len(frame.data)) if frame.data[i] != rx["data"][i]]
                    hint = " (frame %d differs at %d bytes from offset %d)" % (frame.index, len(diff), diff[0] if diff else -1)
                    break
            errors.append("%s: unexpected frame of %d bytes (desc %x)%s" % (label, len(rx["data"]), rx["desc"], hint))
            continue
        match[2] = True
        frame, required = match[0], match[1]
        rx["frame"] = frame
        f = unpack_desc(rx["desc"])
        want = SwitchModel.out_desc(frame, egress)
        for name in ("INGRESS", "CLASS", "DEST", "HOLD", "LEN", "TAG_NEW", "SEQ_NEW", "META", "PTP"):
            if f[name] != want[name]:
                errors.append("%s: frame %d field %s %x, want %x" % (label, frame.index, name, f[name], want[name]))
        if egress < 2 and f["PATH"] != egress:
            errors.append("%s: frame %d path %d" % (label, frame.index, f["PATH"]))
        if want["SEQ_NEW"] and egress < 2:
            seqs.append((frame.index, f["SEQ"]))
        elif egress < 2 and f["SEQ"] != want["SEQ"]:
            errors.append("%s: frame %d seq changed" % (label, frame.index))
        if required and rx["status"] != 0:
            errors.append("%s: frame %d status %x, want 0" % (label, frame.index, rx["status"]))
        if not required and rx["status"] == 0:
            errors.append("%s: frame %d ended bad at ingress but left with status 0" % (label, frame.index))
        if frame.ingress < 2 and (rx["ts"] != frame.ts or rx["raw"] != frame.raw):
            errors.append("%s: frame %d timestamp %x/%x, want %x/%x" % (label, frame.index, rx["ts"], rx["raw"], frame.ts, frame.raw))
        key = (frame.ingress, frame.fields["CLASS"])
        if key in last_index and last_index[key] > frame.index:
            errors.append("%s: frame %d overtook frame %d of ingress %d class %d" % (label, frame.index, last_index[key], *key))
        last_index[key] = max(last_index.get(key, -1), frame.index)
    for entries in by_key.values():
        for frame, required, seen in entries:
            if required and not seen:
                errors.append("%s: frame %d (ingress %d, %d bytes) missing" % (label, frame.index, frame.ingress, len(frame.data)))
    return seqs


def check_sequence(copies, first, taken, errors, label, all_used=True):
    """Sequence numbers of the new-tag frames at the two ring egresses
    (interface specification, section 3.3, and the switch datasheet, section
    4.4). copies maps a frame index to its ring copies as (egress, start cycle,
    number). The counter stood at `first` and was taken `taken` times. Both
    copies of a frame carry one number, each number is drawn once and carried
    by one frame, and the numbers leave each ring egress in increasing order
    among the frames that egress committed first. With all_used, every drawn
    number left on some frame."""
    owner = {}
    led = {0: [], 1: []}
    for index, entries in sorted(copies.items()):
        numbers = sorted(set(seq for _, _, seq in entries))
        if len(numbers) != 1:
            errors.append("%s: frame %d left the rings with sequence numbers %s" % (label, index, numbers))
        drawn = (numbers[0] - first) & 0xFFFF
        if drawn >= taken:
            errors.append("%s: frame %d carries %d, which was never drawn" % (label, index, numbers[0]))
        for seq in numbers:
            if seq in owner:
                errors.append("%s: number %d carried by frames %d and %d" % (label, seq, owner[seq], index))
            owner.setdefault(seq, index)
        egress, start, _ = min(entries, key=lambda entry: (entry[1], entry[0]))
        led[egress].append((start, drawn, index))
    for egress, rows in led.items():
        rows.sort()
        for (_, before, earlier), (_, after, later) in zip(rows, rows[1:]):
            if after <= before:
                errors.append("%s: egress %d committed first to frame %d, numbered %d draws after the start, "
                              "ahead of frame %d with draw %d" % (label, egress, earlier, before, later, after))
    if all_used and len(owner) != taken:
        errors.append("%s: %d numbers drawn, %d carried" % (label, taken, len(owner)))


def drr_shares(quanta, backlogged):
    """Long-run byte shares of the backlogged DRR classes."""
    total = sum(quanta[c] for c in backlogged)
    return {c: quanta[c] / total for c in backlogged}


# -----------------------------------------------------------------------------
# Buffer charge
# -----------------------------------------------------------------------------
MIN_LSDU = 6
MIN_FRAME = 60


def cell_capacity(cells):
    """Frame bytes that fit in `cells` cells behind the timestamp prefix."""
    return CELL_BYTES - META_BYTES + CELL_BYTES * (cells - 1)


def stated_length(lsdu, vlan, max_len):
    """Frame length without FCS that an HSR tag states, or None when it states none.

    An LSDU size below 6 states no length, and neither does one above MAX_LEN - 4."""
    if lsdu < MIN_LSDU:
        return None
    stated = max(MIN_FRAME, lsdu + (18 if vlan else 14))
    return stated if stated <= max_len - 4 else None


def ring_charge(length, lsdu, vlan, max_len, ended):
    """Cells charged to each buffered copy of a ring frame of `length` bytes without FCS.

    max_len is the MAX_LEN register (with FCS). A frame with a stated length is
    charged its cells whenever it is decided. One without is charged its own cells
    if it has ended at admission, and a maximum frame otherwise."""
    stated = stated_length(lsdu, vlan, max_len)
    if stated is not None:
        return cells_of(stated)
    return cells_of(length) if ended else cells_of(max_len - 4)


def length_error(length, lsdu, vlan, max_len):
    """A ring frame that ends longer than its stated length."""
    stated = stated_length(lsdu, vlan, max_len)
    return stated is not None and length > stated


def cut_length(length, charge):
    """Bytes of a copy being sent when its frame turns out a length error: cut at
    its charge, or at the end of the frame when the frame still fits it."""
    return min(length, cell_capacity(charge))


# -----------------------------------------------------------------------------
# Stream admission
# -----------------------------------------------------------------------------
def max_frame_cells(max_len):
    return cells_of(max_len - 4)


def served_with(klass, strict):
    """Classes served ahead of or with `klass` when the top `strict` classes are strict."""
    first_strict = 8 - strict
    if klass >= first_strict:
        return list(range(klass, 8))
    return list(range(first_strict, 8)) + list(range(first_strict))


def stream_admissible(port, klass, egresses, occupancy, queues, pool_free, max_len, strict=(1, 1, 1, 1)):
    """Whether s_il or s_host may take the first beat of a frame now.

    occupancy[e][c] holds the cells charged to queue (e, c), queues[e][c] its
    (reservation, limit), pool_free the free cells of the shared pool and
    strict[e] the STRICT register of egress e. An interlink frame is checked
    against every class of each egress, a host frame against its own class and
    the classes served ahead of it or with it. A queue whose limit is below one
    maximum frame is left out."""
    frame = max_frame_cells(max_len)
    if pool_free < frame:
        return False
    for egress in egresses:
        classes = range(8) if port == PORT_IL else [klass]
        for c in classes:
            limit = queues[egress][c][1]
            if limit < frame:
                continue
            if occupancy[egress][c] + frame > limit:
                return False
        ahead = range(8) if port == PORT_IL else served_with(klass, strict[egress])
        if sum(occupancy[egress][c] for c in ahead) > 2 * frame:
            return False
    return True


# -----------------------------------------------------------------------------
# Queue book
# -----------------------------------------------------------------------------
NEVER = float("inf")


class QueueEntry:

    def __init__(self, egress, klass, charge, admit, depart, ingress, order):
        self.egress = egress
        self.klass = klass
        self.charge = charge
        self.admit = admit
        self.depart = depart
        self.ingress = ingress
        self.order = order


class QueueBook:
    """Charges held by each egress queue, with the uncertainty of the cycle of
    each admission and departure, so that a tail-drop decision is made only
    where every timing inside those windows gives the same answer.

    charge and the windows are (low, high) pairs. Admissions of one ingress
    port are taken in arrival order."""

    def __init__(self, total=POOL_CELLS):
        self.total = total
        self.order = 0
        self.clear()

    def clear(self):
        self.entries = []
        self._departures = []
        self._by_departure = []

    def resort(self):
        """Order the entries by latest departure again, after departures were changed in place."""
        self._by_departure = sorted(self.entries, key=lambda e: e.depart[1])
        self._departures = [e.depart[1] for e in self._by_departure]

    def live(self, low):
        """Entries that may still be queued after cycle low. An entry is present in a window only
        while it has not surely left, so the test runs over these instead of every entry."""
        return self._by_departure[bisect_right(self._departures, low):]

    def present(self, entry, window, ingress, surely):
        low, high = window
        earlier_same_port = entry.ingress == ingress and entry.ingress in (PORT_A, PORT_B)
        if surely:
            admitted = earlier_same_port or entry.admit[1] < low
            return admitted and entry.depart[0] > high
        admitted = earlier_same_port or entry.admit[0] <= high
        return admitted and entry.depart[1] > low

    def occupancy(self, egress, klass, window, ingress, surely):
        index = 0 if surely else 1
        return sum(e.charge[index] for e in self.live(window[0])
                   if e.egress == egress and e.klass == klass and self.present(e, window, ingress, surely))

    def shared_used(self, queues, window, ingress, surely):
        index = 0 if surely else 1
        held = {}
        for e in self.live(window[0]):
            if e.egress in range(4) and e.klass in range(8) and self.present(e, window, ingress, surely):
                held[e.egress, e.klass] = held.get((e.egress, e.klass), 0) + e.charge[index]
        return sum(max(0, value - queues[egress][klass][0]) for (egress, klass), value in held.items())

    @staticmethod
    def fits(held, charge, reservation, limit, shared_room):
        if held + charge <= reservation:
            return True
        return held + charge <= limit and shared_room >= held + charge - max(reservation, held)

    def decide(self, egress, klass, charge, window, ingress, queues):
        """'admit', 'drop' or 'either' for a ring copy; charge and window are (low, high)."""
        reservation, limit = queues[egress][klass]
        shared = self.total - sum(queues[e][c][0] for e in range(4) for c in range(8))
        outcomes = set()
        for surely, amount in ((True, charge[0]), (False, charge[1])):
            held = self.occupancy(egress, klass, window, ingress, surely)
            room = shared - self.shared_used(queues, window, ingress, surely)
            outcomes.add(self.fits(held, amount, reservation, limit, room))
        if outcomes == {True}:
            return "admit"
        if outcomes == {False}:
            return "drop"
        return "either"

    def describe(self, egress, klass, window, ingress, queues):
        """Occupancy of one queue and of the shared pool at a decision, at least and at most."""
        held = [self.occupancy(egress, klass, window, ingress, surely) for surely in (True, False)]
        pool = [self.shared_used(queues, window, ingress, surely) for surely in (True, False)]
        busy = []
        for e in range(4):
            for c in range(8):
                low, high = (self.occupancy(e, c, window, ingress, surely) for surely in (True, False))
                if high:
                    busy.append("%d/%d %d..%d" % (e, c, low, high))
        return "queue %d..%d cells of limit %d, shared pool %d..%d cells used (egress/class: %s)" % (
            held[0], held[1], queues[egress][klass][1], pool[0], pool[1], ", ".join(busy))

    def add(self, egress, klass, charge, admit, depart, ingress):
        self.order += 1
        entry = QueueEntry(egress, klass, charge, admit, depart, ingress, self.order)
        self.entries.append(entry)
        place = bisect_right(self._departures, depart[1])
        self._departures.insert(place, depart[1])
        self._by_departure.insert(place, entry)
        return entry
