# =============================================================================
# tm_stream.py : internal stream driver and monitor for cocotb tests
# =============================================================================
"""Driver and monitor of the block's internal frame stream (valid, ready,
data, keep, sof, eof, status), used by unit tests of the stream adapters."""

import random

from cocotb.triggers import ReadOnly, RisingEdge


def keep_bytes(keep):
    count = 0
    while count < 4 and keep & (1 << count):
        count += 1
    return count


class StreamFrame:
    def __init__(self, data, status=0, extra=None):
        self.data = bytes(data)
        self.status = status
        self.extra = extra or {}

    def __repr__(self):
        return "StreamFrame(len=%d, status=%#x)" % (len(self.data), self.status)


class StreamMonitor:
    """Collects frames from an internal stream. ready is driven at random
    with the given probability of being high."""

    def __init__(self, dut, prefix, ready_prob=1.0, seed=1):
        self.dut = dut
        self.prefix = prefix
        self.ready_prob = ready_prob
        self.rng = random.Random(seed)
        self.frames = []
        self.errors = []
        self._partial = None
        self.beats = 0

    def sig(self, name):
        return getattr(self.dut, "%s_%s" % (self.prefix, name))

    def clear_partial(self):
        self._partial = None

    async def run(self):
        ready = self.sig("ready")
        while True:
            await RisingEdge(self.dut.clk)
            ready.value = 1 if self.rng.random() < self.ready_prob else 0
            await ReadOnly()
            if int(self.dut.rst.value):
                self._partial = None
                continue
            if not (int(self.sig("valid").value) and int(ready.value)):
                continue
            self.beats += 1
            data = int(self.sig("data").value)
            keep = int(self.sig("keep").value)
            sof = int(self.sig("sof").value)
            eof = int(self.sig("eof").value)
            if sof:
                if self._partial is not None:
                    self.errors.append("start inside an open frame")
                self._partial = bytearray()
            elif self._partial is None:
                self.errors.append("beat outside a frame")
                continue
            count = keep_bytes(keep) if eof else 4
            self._partial += data.to_bytes(4, "little")[:count]
            if eof:
                self.frames.append(StreamFrame(self._partial, int(self.sig("status").value)))
                self._partial = None


class StreamDriver:
    """Drives frames onto an internal stream with random gaps inside frames.
    Each frame's extra dict gives signals held on its first beat. The signals
    named in noise get random values wherever they carry no meaning (between
    frames, and for sideband signals after the first beat) instead of 0."""

    def __init__(self, dut, prefix, gap_prob=0.0, seed=1, noise=()):
        self.dut = dut
        self.prefix = prefix
        self.gap_prob = gap_prob
        self.rng = random.Random(seed)
        self.noise = tuple(noise)
        self.noise_rng = random.Random(seed + 1)

    def sig(self, name):
        return getattr(self.dut, "%s_%s" % (self.prefix, name))

    def random_value(self, name):
        return self.noise_rng.getrandbits(len(self.sig(name)))

    def idle(self):
        self.sig("valid").value = 0
        self.sig("sof").value = 0
        self.sig("eof").value = 0
        for name in self.noise:
            self.sig(name).value = self.random_value(name)

    async def send(self, frame):
        data = frame.data
        beats = [data[i:i + 4] for i in range(0, len(data), 4)]
        for index, chunk in enumerate(beats):
            while self.rng.random() < self.gap_prob:
                self.idle()
                await RisingEdge(self.dut.clk)
            last = index == len(beats) - 1
            self.sig("valid").value = 1
            self.sig("data").value = int.from_bytes(chunk.ljust(4, b"\0"), "little")
            self.sig("keep").value = (1 << len(chunk)) - 1
            self.sig("sof").value = int(index == 0)
            self.sig("eof").value = int(last)
            self.sig("status").value = frame.status if last else 0
            for name, value in frame.extra.items():
                if index == 0:
                    self.sig(name).value = value
                else:
                    self.sig(name).value = self.random_value(name) if name in self.noise else 0
            while True:
                await ReadOnly()
                accepted = int(self.sig("ready").value) and not int(self.dut.rst.value)
                await RisingEdge(self.dut.clk)
                if accepted:
                    break
        self.idle()
