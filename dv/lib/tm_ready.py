# =============================================================================
# tm_ready.py : stream output sinks with tready patterns
# =============================================================================
import random

import cocotb
from cocotb.triggers import ReadWrite, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamFrame

from tm_ring import cycle_of


# -----------------------------------------------------------------------------
# Patterns
# -----------------------------------------------------------------------------
class Pattern:
    """tready of one output, chosen each cycle from the beat then offered."""

    name = "always"

    def __init__(self, seed):
        self.rng = random.Random(seed)

    def ready(self, offered, last):
        return True


class RandomReady(Pattern):
    name = "random"

    def __init__(self, seed, high=0.5):
        super().__init__(seed)
        self.high = high

    def ready(self, offered, last):
        return self.rng.random() < self.high


class AlternateReady(Pattern):
    name = "alternate"

    def __init__(self, seed):
        super().__init__(seed)
        self.phase = False

    def ready(self, offered, last):
        self.phase = not self.phase
        return self.phase


class StallReady(Pattern):
    """Short bursts of ready between long stalls."""

    name = "stalls"

    def __init__(self, seed, high=(8, 160), low=(120, 1400)):
        super().__init__(seed)
        self.high = high
        self.low = low
        self.state = False
        self.left = 0

    def ready(self, offered, last):
        if self.left == 0:
            self.state = not self.state
            self.left = self.rng.randint(*(self.high if self.state else self.low))
        self.left -= 1
        return self.state


class LastBeatReady(Pattern):
    """Ready held low while a last beat is offered, for 1 to 6 cycles, and raised in a cycle
    in which that beat is still offered, so every frame ends in the cycle ready rises. Other
    beats see ready low one cycle in eight."""

    name = "at_last"

    def __init__(self, seed):
        super().__init__(seed)
        self.wait = None

    def ready(self, offered, last):
        if offered and last:
            if self.wait is None:
                self.wait = self.rng.randint(1, 6)
            if self.wait > 0:
                self.wait -= 1
                return False
            self.wait = None
            return True
        self.wait = None
        return self.rng.random() >= 0.125


PATTERNS = {cls.name: cls for cls in (Pattern, RandomReady, AlternateReady, StallReady, LastBeatReady)}


# -----------------------------------------------------------------------------
# Sink
# -----------------------------------------------------------------------------
class PatternSink:
    """Takes over m_<name> from the library sink of a StreamPort. It drives tready from a pattern,
    or low while held, and keeps every beat taken with its cycle. The frames it returns are those
    the library sink gives, so the bench's frame splitting and matching apply unchanged."""

    def __init__(self, dut, name, clock, pattern):
        self.dut = dut
        self.clock = clock
        self.pattern = pattern
        self.held = False
        self.signals = {s: getattr(dut, "m_%s_%s" % (name, s))
                        for s in ("tdata", "tkeep", "tlast", "tuser", "tvalid", "tready")}
        self.frames = []
        self.frame = None
        self.active = False
        self.beats = []
        # index in beats of the first and last beat of every frame taken
        self.spans = []
        # cycles and counts of the tready pattern as seen at the pins
        self.cycles = 0
        self.ready_cycles = 0
        self.last_waits = 0
        self.last_at_rise = 0

    @classmethod
    def take_over(cls, port, dut, name, clock, pattern):
        """Stop the library sink of a StreamPort and put a pattern sink in its place."""
        library = port.sink
        if library._run_cr is not None:
            library._run_cr.kill()
            library._run_cr = None
        sink = cls(dut, name, clock, pattern)
        port.sink = sink
        cocotb.start_soon(sink._run())
        return sink

    # the part of the library sink's interface the bench uses
    def count(self):
        return len(self.frames)

    def empty(self):
        return not self.frames

    def recv_nowait(self, compact=False):
        return self.frames.pop(0)

    async def _run(self):
        s = self.signals
        s["tready"].value = 0
        was_ready = False
        last_waiting = False
        while True:
            await RisingEdge(self.clock)
            now = get_sim_time()
            try:
                valid = int(s["tvalid"].value)
                ready = int(s["tready"].value)
                last = int(s["tlast"].value)
            except ValueError:
                valid = ready = last = 0
            if not int(self.dut.rst.value):
                self.cycles += 1
                self.ready_cycles += ready
            if valid and ready:
                self._take(now, last)
                if last and last_waiting and not was_ready:
                    self.last_at_rise += 1
            if valid and last and not ready:
                if not last_waiting:
                    self.last_waits += 1
                last_waiting = True
            elif not valid or ready:
                last_waiting = False
            was_ready = bool(ready)

            # tready for the cycle just begun, from the beat it offers
            await ReadWrite()
            try:
                offered = int(s["tvalid"].value)
                ending = int(s["tlast"].value)
            except ValueError:
                offered = ending = 0
            go = not self.held and self.pattern.ready(bool(offered), bool(offered and ending))
            s["tready"].value = int(go)

    def _take(self, now, last):
        s = self.signals
        if self.frame is None:
            self.frame = AxiStreamFrame(bytearray(), [], [], [], [])
            self.frame.sim_time_start = now
            self.frame.first_beat = len(self.beats)
            self.active = True
        data = int(s["tdata"].value)
        keep = int(s["tkeep"].value)
        user = int(s["tuser"].value)
        for lane in range(4):
            self.frame.tdata.append(data >> (8 * lane) & 0xFF)
            self.frame.tkeep.append(keep >> lane & 1)
            self.frame.tuser.append(user)
        self.beats.append(cycle_of(now) - 1)
        if last:
            self.frame.sim_time_end = now
            self.spans.append((self.frame.first_beat, len(self.beats) - 1))
            self.frames.append(self.frame)
            self.frame = None
            self.active = False
