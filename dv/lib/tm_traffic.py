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
                 corrupt=(), ident_base=0, vlan=None, mangle=None, fill_dst=GROUP):
        self.early = early
        self.late = nm.PORT_B if early == nm.PORT_A else nm.PORT_A
        self.sources = [source_mac(i) for i in range(sources)] if isinstance(sources, int) else list(sources)
        self.count = count
        self.size = size
        self.skews = skews if isinstance(skews, (list, tuple)) else [skews] * len(self.sources)
        self.first_seq = first_seq
        self.dst = dst
        self.corrupt = set(corrupt)
        self.mangle = dict(mangle or {})
        self.fill_dst = fill_dst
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
                if (s, j) in self.mangle:
                    frame = self.mangle[(s, j)](frame)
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
                frame = tf.hsr_frame(self.fill_dst, FILL_SOURCE, fill, self.late, size, 900000 + fill)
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


def periodic_sizes(sources, skews, seed):
    """Frame size by slot position, repeating every skew frames of a source so that the early and
    the late input carry the same size in every slot and stay in step."""
    rng = random.Random(seed)
    tables = [[rng.choice(MIX_SIZES) for _ in range(skew or 1)] for skew in skews]

    def size(position):
        s, j = position % sources, position // sources
        return tables[s][j % len(tables[s])]
    return size


# -----------------------------------------------------------------------------
# Random mix
# -----------------------------------------------------------------------------
MIX_SIZES = (64, 65, 66, 67, 128, 333, 700, 1000, 1522)
MIX_FABRIC = bytes.fromhex("02EE000000F0")
MIX_OTHER = bytes.fromhex("02CC000000F3")


def _lsdu_fault(rng, size):
    """A wrong LSDU size for an early copy: larger, none, a few bytes or whole cells short."""
    kinds = ["large", "short", "short"] + (["zero"] if size >= 400 else [])
    choice = rng.choice(kinds)
    if choice == "large":
        return lambda frame: tf.with_lsdu(frame, tf.true_lsdu(frame) + rng.randint(1, 1500))
    if choice == "zero":
        return lambda frame: tf.with_lsdu(frame, rng.randint(0, 5))
    short = rng.choice((rng.randint(1, 63), 64 * rng.randint(1, (size - 4 - 60) // 64)))
    return lambda frame: tf.with_lsdu(frame, tf.true_lsdu(frame) - short)


def random_round(env, rng, number, ident_base):
    """Queue one round of mixed traffic on every port; returns the ring plan.

    The round uses identifiers from ident_base up to ident_base + 500,000."""
    from tm_fabric import host_sideband

    size = rng.choice(MIX_SIZES) if rng.random() < 0.7 else rng.randint(64, 1522)
    count = rng.randint(5, 30)
    sources = rng.randint(1, 4)
    skews = [rng.randint(0, 64) for _ in range(sources)]
    corrupt = {(rng.randrange(sources), rng.randrange(count)) for _ in range(rng.randint(0, 3))}
    mangle = {}
    if size >= 200:
        for _ in range(rng.randint(1, 3)):
            s, j = rng.randrange(sources), rng.randrange(count)
            if skews[s] >= 1 and (s, j) not in corrupt:
                mangle[(s, j)] = _lsdu_fault(rng, size)
    vlan = None if rng.random() < 0.5 else rng.randrange(8) << 13 | rng.randint(1, 4094)
    dst = rng.choice((GROUP, GROUP, GROUP, MIX_OTHER, env.own_mac))

    # Delivered fill adds to the interlink load while the skew builds up, so above a few cells a
    # frame it goes to another node, to keep the interlink queue clear of its limit.
    fill_dst = GROUP if size <= 172 else MIX_OTHER
    plan = PairPlan([source_mac(100 + number * 4 + s) for s in range(sources)], count, size, skews,
                    early=rng.choice((nm.PORT_A, nm.PORT_B)), first_seq=rng.randrange(nm.SEQ_MOD),
                    corrupt=corrupt, ident_base=ident_base, vlan=vlan, dst=dst, mangle=mangle,
                    fill_dst=fill_dst)
    plan.send(env)

    # PTP copies for the host from both ring ports
    for n in range(rng.randint(0, 2)):
        source = source_mac(100 + number * 4)
        seq = (plan.first_seq + count + 10 + n) % nm.SEQ_MOD
        for port in (nm.PORT_A, nm.PORT_B):
            frame = tf.hsr_ptp_frame(source, seq, port, rng.randrange(nm.SEQ_MOD), ident=number * 10 + n)
            env.rings[port].send(frame, ident=("ptp", number, n, port))

    # interlink: good frames with and without VLAN, bad-frame bit and runts
    for n in range(rng.randint(0, 20)):
        ident = ident_base + 50000 + n
        length = rng.randint(14, 1514)
        roll = rng.random()
        if roll < 0.1:
            env.il.send(tf.plain_frame(GROUP, MIX_FABRIC, max(length, 20), ident), bad=True)
        elif roll < 0.15:
            env.il.send(tf.plain_frame(GROUP, MIX_FABRIC, 20, ident)[:rng.randint(1, 13)])
        elif roll < 0.4:
            env.il.send(tf.plain_frame(GROUP, MIX_FABRIC, max(length, 18), ident, vlan=rng.randrange(8) << 13 | 7))
        else:
            env.il.send(tf.plain_frame(GROUP, MIX_FABRIC, length, ident))

    # host: raw frames to a random set of ports and redundant frames, every class
    for n in range(rng.randint(0, 8)):
        ident = ident_base + 60000 + n
        klass = rng.randrange(8)
        if rng.random() < 0.5:
            side = host_sideband(port_mask=rng.randint(1, 7), klass=klass)
            frame = tf.plain_frame(MIX_OTHER, env.own_mac, rng.randint(14, 1514), ident)
        else:
            side = host_sideband(redundant=True, klass=klass)
            frame = tf.plain_frame(GROUP, env.own_mac, rng.randint(14, 1514), ident)
        env.host.send(frame, sideband=side, bad=rng.random() < 0.05)
    return plan
