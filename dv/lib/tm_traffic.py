# =============================================================================
# tm_traffic.py : HSR traffic patterns from ring neighbours
# =============================================================================
import random

import node_model as nm
import tm_topframes as tf

GROUP = "01:00:5e:00:00:01"
FILL_SOURCE = bytes.fromhex("02F0000000FF")
_fill_numbers = [0]


def source_mac(index):
    return bytes.fromhex("02B0000000%02X" % (index & 0xFF)) if index < 256 else \
        bytes([0x02, 0xB1, 0, 0, index >> 8 & 0xFF, index & 0xFF])


class PairPlan:
    """Both copies of each frame of several sources, with a chosen skew per source."""

    def __init__(self, sources, count, size, skews, early=nm.PORT_A, first_seq=0, dst=GROUP,
                 corrupt=(), ident_base=0, vlan=None):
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
        self.early_list = []
        self.late_list = []
        self._build()

    def _size(self, position):
        return self.size(position) if callable(self.size) else self.size

    def _frame(self, s, j, path):
        seq = (self.first_seq + j) % nm.SEQ_MOD
        ident = self.ident_base + s * 100000 + j
        size = self._size(j * len(self.sources) + s)
        return tf.hsr_frame(self.dst, self.sources[s], seq, path, size, ident, vlan=self.vlan), ident

    def _build(self):
        n = len(self.sources)
        late_keys = {}
        for s in range(n):
            for j in range(self.count):
                frame, ident = self._frame(s, j, self.early)
                bad = (s, j) in self.corrupt
                self.early_list.append((frame, ident, bad, (s, j)))
                frame, ident = self._frame(s, j, self.late)
                late_keys[(j + self.skews[s]) * n + s] = (frame, ident, False, (s, j))
        self.early_list.sort(key=lambda item: item[3][1] * n + item[3][0])
        for position in range(max(late_keys) + 1):
            if position in late_keys:
                self.late_list.append(late_keys[position])
            else:
                # single-copy filler keeps both inputs in step, numbered on from earlier plans
                fill = _fill_numbers[0]
                _fill_numbers[0] = (fill + 1) % nm.SEQ_MOD
                size = self._size(position)
                frame = tf.hsr_frame(GROUP, FILL_SOURCE, fill, self.late, size, 900000 + fill)
                self.late_list.append((frame, 900000 + fill, False, None))

    def send(self, env):
        records = {nm.PORT_A: [], nm.PORT_B: []}
        for port, items in ((self.early, self.early_list), (self.late, self.late_list)):
            for frame, ident, bad, key in items:
                corrupt = tf.corrupt_payload if bad else None
                records[port].append((env.rings[port].send(frame, ident=ident, corrupt=corrupt), key))
        self.records = records
        return records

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


def random_skews(count, limit, seed):
    rng = random.Random(seed)
    return [rng.randint(0, limit) for _ in range(count)]
