# =============================================================================
# reads.py : pipelined register reads and FIFO read checks
# =============================================================================
import random
from collections import deque

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

NS = 10**9
M32 = 0xFFFFFFFF


class Read:
    """One read at the pins: its address handshake, data handshake and data."""

    def __init__(self, address, issued, done, data, resp):
        self.address = address
        self.issued = issued
        self.done = done
        self.data = data
        self.resp = resp

    def __repr__(self):
        return "read %04X issued %d, data %08X in %d" % (self.address, self.issued, self.data, self.done)


# -----------------------------------------------------------------------------
# Read log
# -----------------------------------------------------------------------------
class ReadLog:
    """Every AXI4-Lite read at the pins, paired in order, whatever master issued it."""

    def __init__(self, env):
        self.env = env
        self.pending = deque()
        self.reads = []
        self.most_open = 0
        cocotb.start_soon(self._run())

    async def _run(self):
        dut = self.env.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle = self.env.now()
            if int(dut.s_axil_arvalid.value) and int(dut.s_axil_arready.value):
                self.pending.append((cycle, int(dut.s_axil_araddr.value)))
                self.most_open = max(self.most_open, len(self.pending))
            if int(dut.s_axil_rvalid.value) and int(dut.s_axil_rready.value):
                if not self.pending:
                    raise AssertionError("read data in cycle %d with no read address taken" % cycle)
                issued, address = self.pending.popleft()
                self.reads.append(Read(address & 0xFFFC, issued, cycle, int(dut.s_axil_rdata.value),
                                       int(dut.s_axil_rresp.value)))

    def since(self, mark):
        return self.reads[mark:]

    def mark(self):
        return len(self.reads)


def stall_pattern(seed, busy, longest):
    """rready or arvalid held low in runs of 1 to longest cycles, a fraction busy of the time."""
    rng = random.Random(seed)
    mean = (longest + 1) / 2
    start = busy / (mean * (1 - busy) + busy)
    while True:
        if rng.random() < start:
            for _ in range(rng.randint(1, longest)):
                yield True
        yield False


class Reader:
    """Bursts of reads issued back to back, with address gaps and rready stalls at random."""

    def __init__(self, env, seed, gaps=0.25, stalls=0.3, longest=6):
        self.env = env
        self.seed = seed
        self.set_pace(gaps, stalls, longest)

    def set_pace(self, gaps, stalls, longest=6):
        read_if = self.env.axil.read_if
        for channel, busy, salt in ((read_if.ar_channel, gaps, 11), (read_if.r_channel, stalls, 23)):
            if busy:
                channel.set_pause_generator(stall_pattern(self.seed * 97 + salt, busy, longest))
            else:
                channel.clear_pause_generator()
                channel.pause = False

    async def burst(self, addresses):
        events = [self.env.axil.init_read(address, 4) for address in addresses]
        values = []
        for event in events:
            await event.wait()
            values.append(int.from_bytes(event.data.data, "little"))
        return values


# -----------------------------------------------------------------------------
# FIFO read check
# -----------------------------------------------------------------------------
class Entry:
    """A FIFO entry: its order, the cycles from which a read can and must see it, its fields."""

    def __init__(self, rank, first, last, fields, label):
        self.rank = rank
        self.first = first
        self.last = last
        self.fields = fields
        self.label = label


class FifoTrace:
    """The states a FIFO can be in, followed through the reads at the pins.

    A state is the set of entries popped. A read's data is selected between its address and
    data handshakes, so it may see an entry from the entry's first cycle and must see it from
    its last. count_fields map an address to the value for a number of entries, head_fields
    to the field of the head entry, which reads 0 while the FIFO is empty. A read of pop
    removes the head. Entries of equal rank may enter in either order.
    """

    LIMIT = 256

    def __init__(self, name, entries, count_fields, head_fields, pop):
        self.name = name
        self.entries = sorted(entries, key=lambda e: e.rank)
        self.count_fields = count_fields
        self.head_fields = head_fields
        self.pop = pop
        self.states = {frozenset()}
        self.errors = []
        self.reads = 0
        self.pops_seen = 0

    def _heads(self, popped):
        heads = []
        for index, entry in enumerate(self.entries):
            if index in popped:
                continue
            if heads and entry.rank != self.entries[heads[0]].rank:
                break
            heads.append(index)
        return heads

    def _seen(self, read):
        low = sum(1 for e in self.entries if e.last <= read.issued)
        high = sum(1 for e in self.entries if e.first <= read.done)
        return low, high

    def owns(self, address):
        return address in self.count_fields or address in self.head_fields

    def apply(self, read):
        if self.errors:
            return
        self.reads += 1
        low, high = self._seen(read)
        states = set()
        for popped in self.states:
            fewest = max(low - len(popped), 0)
            most = high - len(popped)
            if most < 0:
                continue
            if read.address in self.count_fields:
                encode = self.count_fields[read.address]
                if any(encode(count) == read.data for count in range(fewest, most + 1)):
                    states.add(popped)
                continue
            field = self.head_fields[read.address]
            empty = fewest == 0 and read.data == 0
            heads = [h for h in self._heads(popped) if self.entries[h].fields[field] == read.data] if most else []
            if read.address == self.pop:
                if empty:
                    states.add(popped)
                for head in heads:
                    states.add(popped | {head})
            elif empty or heads:
                states.add(popped)
        if not states:
            self.errors.append(self._explain(read, low, high))
            return
        if len(states) > self.LIMIT:
            self.errors.append("%s: %d states open at %r, stimulus too ambiguous" % (self.name, len(states), read))
            return
        self.states = states

    def _explain(self, read, low, high):
        options = []
        for popped in sorted(self.states, key=len)[:3]:
            heads = self._heads(popped)
            fields = ["%s %s" % (self.entries[h].label,
                                 ("%08X" % self.entries[h].fields[self.head_fields[read.address]])
                                 if read.address in self.head_fields else "") for h in heads]
            options.append("%d popped, %d to %d entries, head %s" % (
                len(popped), max(low - len(popped), 0), high - len(popped), ", ".join(fields) or "none"))
        return "%s: %r matches no state (%s)" % (self.name, read, "; ".join(options))

    def finish(self):
        """Every entry popped exactly once."""
        if self.errors:
            return self.errors
        whole = [s for s in self.states if len(s) == len(self.entries)]
        if not whole:
            most = max(len(s) for s in self.states)
            return ["%s: %d entries arrived, the reads popped at most %d" % (self.name, len(self.entries), most)]
        return []


def time_fields(units):
    """A time in 2^-16 ns as its (SEC_HI, SEC_LO, NS, FRAC) register values."""
    nanoseconds = units >> 16
    seconds = nanoseconds // NS
    return (seconds >> 32 & 0xFFFF, seconds & M32, nanoseconds % NS, units & 0xFFFF)


def ordered_merge(rng, streams):
    """Interleave several lists at random, each kept in its own order."""
    streams = [list(s) for s in streams if s]
    out = []
    while streams:
        stream = rng.choice(streams)
        out.append(stream.pop(0))
        if not stream:
            streams.remove(stream)
    return out
