# =============================================================================
# tm_review.py : buffer, timing and hold-off helpers for top-level tests
# =============================================================================
from cocotb.triggers import RisingEdge

import node_model as nm
import tm_topframes as tf

NCELL = 2048
# interface 4.5: the free-list sentinel, two spares per writer, six per ring ingress
KEPT_CELLS = 21
CELL_BYTES = 64
PREFIX_BYTES = 20
MAX_FRAME = 1524
BUF_FREE = 0x0028
CNT_LENGTH_ERROR = 13
REG_MAX_LEN = 0x0018


def cells(length):
    """Cells of a stored frame of length bytes without FCS."""
    first = CELL_BYTES - PREFIX_BYTES
    return 1 if length <= first else 1 + (length - first + CELL_BYTES - 1) // CELL_BYTES


def queue_offset(egress, klass):
    return 0x0100 + 0x20 * egress + 4 * klass


def queue_word(reserve, limit):
    return (limit & 0xFFF) << 16 | (reserve & 0xFFF)


async def set_queue(env, egress, klass, reserve, limit):
    await env.write(queue_offset(egress, klass), queue_word(reserve, limit))


def reset_reserve(klass):
    return 52 if klass == 7 else 0


def total_reserve(overrides):
    """Reserved cells of all 32 queues, overrides maps (egress, class) to a reservation."""
    total = 0
    for egress in range(4):
        for klass in range(8):
            total += overrides.get((egress, klass), reset_reserve(klass))
    return total


# -----------------------------------------------------------------------------
# Free cells
# -----------------------------------------------------------------------------
async def buf_free(env):
    """(free cells now, fewest free since the last read)."""
    value = await env.read(BUF_FREE)
    return value & 0xFFF, value >> 16 & 0xFFF


async def settle_free(env, limit=4000):
    """Wait until the buffer is empty again; returns the last (free, low-water) read."""
    started = env.now()
    reading = (None, None)
    while env.now() - started < limit:
        reading = await buf_free(env)
        if reading[0] == NCELL:
            break
        await env.cycles(64)
    return reading


async def check_empty(env, traffic_since_read=True):
    """Spec 4.5: 2,048 free cells once traffic has ended, and a read restarts the low-water mark."""
    free, low = await settle_free(env)
    assert free == NCELL, "BUF_FREE reads %s free cells after the traffic ended, not %d" % (free, NCELL)
    if traffic_since_read:
        assert low < NCELL, "BUF_FREE low-water mark reads %d after traffic, no frame held a cell" % low
    again = await buf_free(env)
    assert again == (NCELL, NCELL), "BUF_FREE reads %d, low-water %d right after a read of an empty buffer" % again


# -----------------------------------------------------------------------------
# Interlink egress stall
# -----------------------------------------------------------------------------
def stall_interlink(env):
    env.il.sink.clear_pause_generator()
    env.il.sink.pause = True


def release_interlink(env):
    env.il.sink.clear_pause_generator()
    env.il.sink.pause = False


# -----------------------------------------------------------------------------
# Cycle-exact stimulus
# -----------------------------------------------------------------------------
class Scheduler:
    """Queues frames on the ring inputs and stream inputs at chosen cycles.

    The bus models start a frame a fixed number of cycles after it is queued on an idle input,
    so each port's delay is measured once and taken off the wanted cycle.
    """

    def __init__(self, env):
        self.env = env
        self.delay = {}
        self.pending = []
        self.task = None

    async def calibrate(self, port, frame, ident, sideband=0):
        env = self.env
        await env.wait_sources()
        await env.cycles(40)
        queued = env.now()
        record = self._queue(port, frame, ident, sideband)
        await env.wait_sources()
        env.collect()
        if port in (nm.PORT_A, nm.PORT_B):
            start = record.start
        else:
            stream = env.il if port == nm.PORT_IL else env.host
            start = stream.accepted[-1].start
        self.delay[port] = start - queued
        return self.delay[port]

    def _queue(self, port, frame, ident, sideband=0, corrupt=None):
        env = self.env
        if port in (nm.PORT_A, nm.PORT_B):
            return env.rings[port].send(frame, ident=ident, corrupt=corrupt)
        stream = env.il if port == nm.PORT_IL else env.host
        return stream.send(frame, sideband=sideband, ident=ident)

    def at(self, cycle, port, frame, ident=None, sideband=0, corrupt=None):
        """Start a frame at cycle (ring Start, or the first stream beat offered)."""
        entry = {"cycle": cycle - self.delay[port], "port": port, "frame": frame, "ident": ident,
                 "sideband": sideband, "corrupt": corrupt, "record": None, "wanted": cycle}
        self.pending.append(entry)
        return entry

    async def run(self):
        env = self.env
        order = sorted(self.pending, key=lambda e: e["cycle"])
        self.pending = []
        if order and order[0]["cycle"] <= env.now():
            raise AssertionError("stimulus scheduled in the past: cycle %d at %d" % (order[0]["cycle"], env.now()))
        for entry in order:
            while env.now() < entry["cycle"]:
                await RisingEdge(env.dut.clk)
            entry["record"] = self._queue(entry["port"], entry["frame"], entry["ident"], entry["sideband"],
                                          entry["corrupt"])
        return order


# -----------------------------------------------------------------------------
# Expectations
# -----------------------------------------------------------------------------
def ident_of(data):
    return tf.ident_of(data)


def mark_failed(expected, idents):
    """Copies of the listed ring frames may be missing, cut or bad, but never good (spec 3.7)."""
    marked = []
    for x in expected:
        if x.ingress in (nm.PORT_A, nm.PORT_B) and tf.ident_of(x.data) in idents:
            x.required = False
            x.bad = True
            x.prefix_ok = True
            marked.append(x)
    return marked


def widen(model, port, index, low_less=0, high_more=0):
    """Let a model counter range take low_less fewer or high_more more events."""
    counter = model.counters[port][index]
    counter.low = max(0, counter.low - low_less)
    counter.high += high_more


def admit_all(env):
    """The model run without observed departures, in which every ring copy is admitted."""
    observed = env.observed()
    commits = env._commits(observed)
    env.model = nm.NodeModel()
    expected = env.model.run(ring=env.ring_arrivals(), streams=env.stream_arrivals(), commits=commits,
                             writes=env.writes, resets=env.resets, inits=env.inits)
    return expected, observed


async def check_with(env, name, adjust=None, tail_drop=(), book=True, tshark=True):
    """TopEnv.check with adjust(model, expected) applied to the model's expectations.

    book=False admits every ring copy in the model, for stimulus whose tail drops the specification
    leaves to timing; the queues in tail_drop then make those copies optional and count the missing.
    """
    original = env.run_model

    def run():
        expected, observed = original() if book else admit_all(env)
        if adjust is not None:
            adjust(env.model, expected)
        return expected, observed

    env.run_model = run
    try:
        return await env.check(name, tail_drop=tail_drop, tshark=tshark)
    finally:
        env.run_model = original


async def wait_taken(env, limit):
    """wait_sources, naming the inputs still holding frames when it times out."""
    started = env.now()
    while not env.sources_idle():
        if env.now() - started > limit:
            env.collect()
            busy = []
            for name, stream in (("s_il", env.il), ("s_host", env.host)):
                if not stream.idle():
                    busy.append("%s (%d of %d frames taken)" % (name, len(stream.accepted), len(stream.sent)))
            for port, ring in env.rings.items():
                if not ring.idle():
                    busy.append("ring %s input" % nm.PORT_NAMES[port])
            raise AssertionError("inputs still busy %d cycles on: %s" % (limit, ", ".join(busy)))
        await env.cycles(32)
