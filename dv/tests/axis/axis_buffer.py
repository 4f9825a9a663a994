# =============================================================================
# axis_buffer.py : buffer side of the stream start handshake
# =============================================================================

import random

from cocotb.triggers import FallingEdge

from tm_stream import StreamFrame, StreamMonitor, keep_bytes

SHORTEST_DELAY = 3


class Grant:
    def __init__(self, cycle, owed):
        self.cycle = cycle
        self.owed = owed
        self.used = False
        self.returned = 0


class StartBuffer(StreamMonitor):
    """Takes the adapter's output like the switch ingress and answers its
    start requests with grants (interface specification, section 3.3).

    A request is start_wait, or a first beat on the output while no grant is
    held (a start bit taken inside an open frame owes its grant). It is
    granted after a random delay of at least three cycles, because the pick
    comes a cycle after the request and the grant two cycles after the pick.
    A cancel drops a grant not yet delivered, no grant is made while one is
    held, and the held grant ends when its first beat is taken or returned.

    The bench reads the adapter's registered outputs and drives grant and
    ready in the middle of each cycle."""

    def __init__(self, dut, ready_prob=1.0, seed=1, longest=40):
        super().__init__(dut, "rx", ready_prob, seed)
        self.delay_rng = random.Random(seed + 7)
        self.longest = longest
        self.cycle = 0
        self.grants = []
        self.requests = 0
        self.cancels = 0
        self.returns = 0
        self.ended_by_reset = 0
        self.problems = []
        self.held = None
        self.pending = None
        self.last = {"wait": 0, "owed": 0, "withdrawn": 0, "max_len": None}

    def delay(self):
        roll = self.delay_rng.random()
        if self.longest <= SHORTEST_DELAY or roll < 0.4:
            return SHORTEST_DELAY
        if roll < 0.8:
            return self.delay_rng.randint(SHORTEST_DELAY + 1, min(8, self.longest))
        return self.delay_rng.randint(SHORTEST_DELAY + 1, self.longest)

    def problem(self, text):
        self.problems.append("cycle %d: %s" % (self.cycle, text))

    def reset(self):
        if self.last["wait"] or self.last["owed"]:
            self.ended_by_reset += 1
        if self.held is not None:
            self.held.used = True
        self.held = None
        self.pending = None
        self._partial = None
        self.last.update(wait=0, owed=0, withdrawn=0)

    def withdrawn(self):
        """The adapter's first beat, if any, can no longer be taken."""
        dut = self.dut
        max_len = int(dut.cfg_max_len.value)
        moved = self.last["max_len"] is not None and max_len != self.last["max_len"]
        self.last["max_len"] = max_len
        return int(not int(dut.rx_axis_tvalid.value) or not int(dut.cfg_enable.value)
                   or not int(dut.init_done.value) or int(dut.sweep_start.value) or moved)

    async def run(self):
        dut = self.dut
        ready = self.sig("ready")
        dut.rx_start_grant.value = 0
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            draw = self.rng.random() < self.ready_prob
            if int(dut.rst.value):
                self.reset()
                dut.rx_start_grant.value = 0
                ready.value = int(draw)
                continue
            self.step(draw)

    def step(self, draw):
        dut = self.dut
        wait = int(dut.rx_start_wait.value)
        cancel = int(dut.rx_start_cancel.value)
        back = int(dut.rx_start_return.value)
        valid = int(self.sig("valid").value)
        sof = int(self.sig("sof").value)
        owed = int(valid and sof and self.held is None)

        # requests
        self.requests += int(wait and not self.last["wait"]) + int(owed and not self.last["owed"])
        if wait and owed:
            self.problem("start_wait raised while a first beat on the output owes its grant")

        # withdrawals
        if cancel:
            self.cancels += 1
            self.pending = None
        if back:
            self.returns += 1
            if not cancel:
                self.problem("return without a cancel")
            if self.held is None:
                self.problem("return while no grant is held")
            else:
                if self.held.owed:
                    self.problem("owed grant of cycle %d returned" % self.held.cycle)
                elif not self.last["withdrawn"]:
                    self.problem("grant of cycle %d returned with its first beat still offered" % self.held.cycle)
                self.held.returned += 1
        held = self.held if not back else None

        # grants
        grant = None
        if self.pending == self.cycle:
            self.pending = None
            if not (wait or owed):
                self.problem("grant delivered to no request")
            grant = Grant(self.cycle, bool(owed))
            self.grants.append(grant)
        elif (wait or owed) and self.held is None and self.pending is None and not cancel:
            self.pending = self.cycle + self.delay()
        dut.rx_start_grant.value = int(grant is not None)

        # output beat, a first beat only with a held grant
        take = int(draw and (not (valid and sof) or held is not None))
        self.sig("ready").value = take
        if valid and take:
            self.take_beat()
            if sof:
                held.used = True
                held = None

        self.held = grant if grant is not None else held
        self.last.update(wait=wait, owed=owed, withdrawn=self.withdrawn())

    def take_beat(self):
        self.beats += 1
        data = int(self.sig("data").value)
        keep = int(self.sig("keep").value)
        eof = int(self.sig("eof").value)
        if int(self.sig("sof").value):
            if self._partial is not None:
                self.errors.append("start inside an open frame")
            self._partial = bytearray()
        elif self._partial is None:
            self.errors.append("beat outside a frame")
            return
        count = keep_bytes(keep) if eof else 4
        self._partial += data.to_bytes(4, "little")[:count]
        if eof:
            self.frames.append(StreamFrame(self._partial, int(self.sig("status").value)))
            self._partial = None

    def check(self):
        """Problems of the start handshake, with the balance at the end."""
        problems = list(self.problems)
        for grant in self.grants:
            if grant.used + grant.returned != 1:
                problems.append("grant of cycle %d used %d times, returned %d times" %
                                (grant.cycle, grant.used, grant.returned))
        if self.held is not None or self.pending is not None or self.last["wait"]:
            problems.append("request or grant still open at the end")
        balance = len(self.grants) + self.cancels - self.returns + self.ended_by_reset
        if self.requests != balance:
            problems.append("%d requests, %d grants, %d cancels, %d returns, %d ended by reset" %
                            (self.requests, len(self.grants), self.cancels, self.returns, self.ended_by_reset))
        return problems
