# =============================================================================
# tm_pair.py : two engines joined by testbench rings and the fabric
# =============================================================================
import logging
from collections import Counter

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge

import node_model as nm
from tm_clock import start_clock
from tm_fabric import StreamPort
from tm_prp import ModeEnv
from tm_ring import CLOCK_STEPS, EgressFrame, RingNeighbour, cycle_of
from tm_scoreboard import Scoreboard
from cocotb.utils import get_sim_time

ENGINE_PORTS = (
    "rst", "xgmii_a_rxd", "xgmii_a_rxc", "xgmii_a_txd", "xgmii_a_txc", "xgmii_b_rxd", "xgmii_b_rxc",
    "xgmii_b_txd", "xgmii_b_txc", "s_il_tdata", "s_il_tkeep", "s_il_tlast", "s_il_tuser", "s_il_tvalid",
    "s_il_tready", "m_il_tdata", "m_il_tkeep", "m_il_tlast", "m_il_tuser", "m_il_tvalid", "m_il_tready",
    "s_host_tdata", "s_host_tkeep", "s_host_tlast", "s_host_tuser", "s_host_tvalid", "s_host_tready",
    "m_host_tdata", "m_host_tkeep", "m_host_tlast", "m_host_tuser", "m_host_tvalid", "m_host_tready",
    "s_axil_awaddr", "s_axil_awvalid", "s_axil_awready", "s_axil_wdata", "s_axil_wstrb", "s_axil_wvalid",
    "s_axil_wready", "s_axil_bresp", "s_axil_bvalid", "s_axil_bready", "s_axil_araddr", "s_axil_arvalid",
    "s_axil_arready", "s_axil_rdata", "s_axil_rresp", "s_axil_rvalid", "s_axil_rready", "irq", "pps_in",
    "pps_out", "event_in")

LEFT_MAC = bytes.fromhex("02AA00000001")
RIGHT_MAC = bytes.fromhex("02AA00000002")

# a frame seen this often on one link is circulating, and the link stops it there
LOOP_LIMIT = 3


def now():
    return cycle_of(get_sim_time())


def finish(log, errors, limit=12):
    for line in errors[:limit]:
        log.error(line)
    assert not errors, "%d errors, first: %s" % (len(errors), errors[0])


# -----------------------------------------------------------------------------
# Order of judgement
# -----------------------------------------------------------------------------
# arrival at the duplicate table, counted from the pins (interface, section 3.5)
RING_LOOKUP_DELAY   = 15    # ring header LOOKUP after the Start on XGMII
IL_LOOKUP_DELAY     = 5     # interlink LOOKUP after its tlast beat is taken
END_REPORT_DELAY    = 7     # parser's end report after the Start, plus floor((L - 5) / 4)
FATE_AFTER_END      = (4, 11)
FATE_AFTER_DECISION = (7, 8)
DECISION_DELAY      = 2     # decision after the verdict

# duplicate table datasheet: verdict after the grant (section 5), and the
# spread of settlements due together, two after the fate and one a cycle (section 6.3)
VERDICT_DELAY       = 4
SETTLE_SPREAD       = 7

# deferred verdicts a ring port, or interlink frames, may hold open at once
OPEN_DEFERRALS      = 4

# windows by the earlier request (interface, section 6.1), each also its longest wait for issue
RING_WINDOW         = 9
IL_WINDOW           = 85

# orders enumerated for one number before the plan gives up
ORDER_LIMIT         = 24


def ring_judged_first():
    """Fewest cycles from a ring copy's Start to the last beat of an interlink frame of the same
    number for which the ring copy is judged first, with neither request delayed."""
    return RING_LOOKUP_DELAY + RING_WINDOW - IL_LOOKUP_DELAY


def frame_key(data):
    """(source, number) of a frame without FCS, from its HSR tag or else its valid trailer."""
    h = nm.parse(data)
    if h is None:
        return None
    if h.hsr:
        return (h.sa, h.seq)
    trailer = nm.trailer_of(data)
    return (h.sa, trailer.seq) if trailer is not None else None


class Request:
    """A ring or interlink LOOKUP with the earliest and latest cycle it may reach the duplicate table."""

    def __init__(self, item, what, requester, key, pin, low):
        self.item = item
        self.what = what
        self.requester = requester
        self.key = key
        self.pin = pin
        self.epoch = 0
        self.floor = low
        self.held = low
        self.low = low
        self.high = low
        self.fate = None

    def window(self):
        return IL_WINDOW if self.requester == nm.PORT_IL else RING_WINDOW

    def describe(self):
        if self.low == self.high:
            return "%s at %d" % (nm.PORT_NAMES[self.requester], self.low)
        return "%s at %d..%d" % (nm.PORT_NAMES[self.requester], self.low, self.high)


def settled_before(first, second):
    """Whether first is judged before second wherever each arrives in its range. A reset between
    them empties the table, so they are then taken in time order."""
    if first.requester == second.requester or first.epoch != second.epoch:
        return first.pin < second.pin
    if second.low - first.high >= first.window():
        return True
    return first.requester == nm.PORT_A and second.requester == nm.PORT_B and second.low >= first.high


def header_request(arrival):
    if len(arrival.data) < 32:
        return None
    h = nm.parse(arrival.data[:-4])
    if h is None or not h.hsr or h.pdelay:
        return None
    return Request(arrival, "header", arrival.port, (h.sa, h.seq), arrival.start + (1 if h.vlan else 0),
                   arrival.start + RING_LOOKUP_DELAY)


def ring_fate(request):
    """Earliest and latest fate of a looked-up ring frame."""
    reported = request.item.start + END_REPORT_DELAY + (len(request.item.data) - 5) // 4
    decided = (request.low + VERDICT_DELAY + DECISION_DELAY,
               request.high + RING_WINDOW + VERDICT_DELAY + DECISION_DELAY)
    return (max(reported + FATE_AFTER_END[0], decided[0] + FATE_AFTER_DECISION[0]),
            max(reported + FATE_AFTER_END[1], decided[1] + FATE_AFTER_DECISION[1]))


def may_defer(request, other):
    """Latest settlement of a deferral of request on the other requester's copy, or None when the
    copy is settled after it or has its fate before request's verdict in every case."""
    if request.epoch != other.epoch or settled_before(request, other):
        return None
    if other.fate[1] <= request.low + VERDICT_DELAY:
        return None
    return other.fate[1] + SETTLE_SPREAD


def held_until(settlements, raised):
    """Latest arrival of a request raised while the deferrals given may be open."""
    waiting = sorted(cycle for cycle in settlements if cycle > raised)
    if len(waiting) < OPEN_DEFERRALS:
        return raised
    return waiting[len(waiting) - OPEN_DEFERRALS]


def epoch_of(cycle, resets):
    return sum(1 for reset in resets if reset <= cycle)


def ring_requests(arrivals, resets=()):
    """Header LOOKUPs of both ring ports. Each waits for the fate of its port's previous one, which
    comes in a range, and while four deferred verdicts of its port are open."""
    ports = {nm.PORT_A: [], nm.PORT_B: []}
    for arrival in sorted(arrivals, key=lambda a: a.start):
        request = header_request(arrival)
        if request is not None and request.requester in ports:
            request.epoch = epoch_of(request.pin, resets)
            ports[request.requester].append(request)
    by_key = {}
    for items in ports.values():
        for request in items:
            by_key.setdefault(request.key, []).append(request)

    # the deferrals depend on the other port's fates, so the ranges are widened until they hold
    for _ in range(8):
        for items in ports.values():
            previous = None
            for request in items:
                request.low = request.high = request.floor
                if previous is not None and previous.epoch == request.epoch:
                    request.low = max(request.low, previous.fate[0])
                    request.high = max(request.high, previous.fate[1])
                request.high = max(request.high, request.held)
                request.fate = ring_fate(request)
                previous = request
        changed = False
        for items in ports.values():
            settlements = []
            epoch = None
            for request in items:
                if request.epoch != epoch:
                    settlements = []
                    epoch = request.epoch
                held = held_until(settlements, request.floor)
                if held > request.held:
                    request.held = held
                    changed = True
                for other in by_key[request.key]:
                    if other.requester != request.requester:
                        settled = may_defer(request, other)
                        if settled is not None:
                            settlements.append(settled)
        if not changed:
            break
    return ports[nm.PORT_A] + ports[nm.PORT_B]


def stream_requests(arrivals, ring, resets=()):
    """Interlink LOOKUPs. Each is raised 5 cycles after the last beat plus the stalls inside the
    frame, and waits for the previous one to be taken and while four interlink frames are held."""
    by_key = {}
    for request in ring:
        by_key.setdefault(request.key, []).append(request)
    out = []
    previous = None
    settlements = []
    for arrival in sorted((a for a in arrivals if a.port == nm.PORT_IL), key=lambda a: a.end):
        if arrival.bad or arrival.cut:
            continue
        key = frame_key(arrival.data)
        if key is None:
            continue
        # The pair's interlink sources never pause inside a frame, so every cycle without a beat
        # between the first and the last is a stall of the switch.
        first = getattr(arrival, "first", None)
        beats = (len(arrival.data) + 3) // 4
        if first is not None:
            stalls = (max(0, arrival.end - first + 1 - beats),) * 2
        else:
            stalls = (0, arrival.end - (previous.item.end if previous is not None else arrival.end))
        raised = arrival.end + IL_LOOKUP_DELAY
        request = Request(arrival, "stream", nm.PORT_IL, key, arrival.end, raised + stalls[0])
        request.epoch = epoch_of(arrival.end, resets)
        if previous is not None and previous.epoch != request.epoch:
            previous = None
            settlements = []
        request.high = held_until(settlements, raised + stalls[1])
        if previous is not None:
            request.low = max(request.low, previous.low + 1)
            request.high = max(request.high, previous.high + IL_WINDOW + 1)
        latest = [may_defer(request, other) for other in by_key.get(key, [])]
        latest = [cycle for cycle in latest if cycle is not None]
        if latest:
            settlements.append(max(latest))
        out.append(request)
        previous = request
    return out


class OrderPlan:
    """Requests of one engine grouped by number, with every order of judgement their ranges allow.

    Order 0 of each number is the default: by earliest arrival, ring A first in a tie."""

    def __init__(self, requests):
        groups = {}
        for request in requests:
            groups.setdefault(request.key, []).append(request)
        self.groups = {}
        self.orders = {}
        for key, items in groups.items():
            if len(items) < 2:
                continue
            items.sort(key=lambda r: (r.low, r.requester, r.pin))
            self.groups[key] = items
            self.orders[key] = self._orders(key, items)
        self.open = [key for key, orders in self.orders.items() if len(orders) > 1]
        self.most = max([len(self.orders[key]) for key in self.open] + [1])

    @classmethod
    def from_arrivals(cls, ring, streams, resets=()):
        requests = ring_requests(ring, resets)
        return cls(requests + stream_requests(streams, requests, resets))

    @classmethod
    def from_events(cls, events):
        ring = [item for _, _, item, what in events if what == "header"]
        streams = [item for _, _, item, what in events if what == "stream"]
        resets = [time for time, _, _, what in events if what == "reset"]
        return cls.from_arrivals(ring, streams, resets)

    def _orders(self, key, items):
        count = len(items)
        before = [[settled_before(items[a], items[b]) for b in range(count)] for a in range(count)]
        orders = []

        def extend(order, left):
            if not left:
                orders.append(tuple(order))
                if len(orders) > ORDER_LIMIT:
                    raise AssertionError("source %s number %d has more than %d orders of judgement (%s)"
                                         % (key[0].hex(), key[1], ORDER_LIMIT, self.describe(key)))
                return
            for index in left:
                if not any(before[other][index] for other in left if other != index):
                    extend(order + [index], [other for other in left if other != index])

        extend([], list(range(count)))
        return orders

    def first_judged(self, key):
        """Requesters that some order of judgement takes first for a number, or None for a lone request."""
        if key not in self.orders:
            return None
        return {self.groups[key][order[0]].requester for order in self.orders[key]}

    def describe(self, key):
        return ", ".join(request.describe() for request in self.groups[key])


class PairModel(nm.NodeModel):
    """Node model of one engine of the pair, judging the requests of each number in the order chosen
    for it, and keeping the counter events of each number apart."""

    def __init__(self, choice=None):
        self.choice = choice or {}
        self.contributions = {}
        self.judging = None
        super().__init__()

    def _schedule(self, events):
        events = super()._schedule(events)
        plan = OrderPlan.from_events(events)
        position = {(id(e[2]), e[3]): n for n, e in enumerate(events)}
        moved = list(events)
        for key, items in plan.groups.items():
            order = plan.orders[key][self.choice.get(key, 0)]
            last = None
            for index in order:
                request = items[index]
                n = position[(id(request.item), request.what)]
                time, rank, item, what = moved[n]
                # a request judged after another is taken just behind it
                if last is not None and (time, rank) <= last:
                    time, rank = last[0], last[1] + 0.1
                    moved[n] = (time, rank, item, what)
                    # A header judged after its frame has ended takes the end along, because the
                    # model settles a copy at its end.
                    end = position.get((id(item), "end"))
                    if what == "header" and end is not None and moved[end][:2] <= (time, rank):
                        moved[end] = (time, rank + 0.05, item, "end")
                last = (time, rank)
        return sorted(moved, key=lambda e: (e[0], e[1]))

    # Frames of one ingress and class leave in the order they arrived (interface, section 3.6), so
    # an interlink frame sent once its ring copy has failed keeps the place of its own end.
    def _interlink_lookup(self, held):
        self.order += 1
        held["place"] = self.order
        return super()._interlink_lookup(held)

    def _inject(self, held):
        count = len(self.expected)
        super()._inject(held)
        for item in self.expected[count:]:
            item.order = held["place"]

    # counter events by number ---------------------------------------------------
    def _ring_header(self, arrival):
        self.judging = frame_key(arrival.data[:-4]) if len(arrival.data) >= 18 else None
        try:
            return super()._ring_header(arrival)
        finally:
            self.judging = None

    def _ring_end(self, arrival, record):
        self.judging = frame_key(arrival.data[:-4]) if len(arrival.data) >= 18 else None
        try:
            return super()._ring_end(arrival, record)
        finally:
            self.judging = None

    def _stream_frame(self, arrival):
        self.judging = frame_key(arrival.data) if arrival.port == nm.PORT_IL else None
        try:
            return super()._stream_frame(arrival)
        finally:
            self.judging = None

    def _count(self, port, index, low=1, high=None):
        super()._count(port, index, low, high)
        if self.judging is not None:
            cell = self.contributions.setdefault(self.judging, {}).setdefault((port, index), [0, 0])
            cell[0] += low
            cell[1] += low if high is None else high


def crossings(matches):
    """Good deliveries of ring copies plus the injection of the interlink copy, among matched frames."""
    delivered = sum(1 for m in matches if m.observed.egress in (nm.PORT_IL, nm.PORT_HOST) and not m.observed.bad
                    and m.expected.ingress in (nm.PORT_A, nm.PORT_B) and m.expected.kind == nm.KIND_OTHER)
    injected = any(m.observed.egress in (nm.PORT_A, nm.PORT_B) and m.expected.ingress == nm.PORT_IL
                   for m in matches)
    return delivered + int(injected)


def by_key(frames, data_of):
    out = {}
    for frame in frames:
        key = frame_key(data_of(frame))
        if key is not None:
            out.setdefault(key, []).append(frame)
    return out


# -----------------------------------------------------------------------------
# One engine of the pair
# -----------------------------------------------------------------------------
class EngineView:
    """The ports of one engine of tb_pair under the names of tm_hsr_engine."""

    def __init__(self, dut, side):
        object.__setattr__(self, "_dut", dut)
        object.__setattr__(self, "_side", side)
        object.__setattr__(self, "_name", "%s_%s" % (dut._name, side))
        object.__setattr__(self, "_log", logging.getLogger("cocotb.%s_%s" % (dut._name, side)))

    def __getattr__(self, name):
        if name == "clk":
            return self._dut.clk
        if name in ENGINE_PORTS:
            return getattr(self._dut, "%s_%s" % (self._side, name))
        raise AttributeError(name)

    def __dir__(self):
        return ["clk"] + list(ENGINE_PORTS)


class EngineEnv(ModeEnv):
    """Testbench of one engine; the pair owns the clock and the link partners."""

    model_class = PairModel

    def __init__(self, dut, side, seed):
        super().__init__(EngineView(dut, side), seed)
        self.side = side

    def open_ports(self):
        dut = self.dut
        clock = dut.clk
        self.quiet_models()
        self.watch_phc()
        self.rings = {nm.PORT_A: RingNeighbour(dut, nm.PORT_A, clock),
                      nm.PORT_B: RingNeighbour(dut, nm.PORT_B, clock)}
        self.il = StreamPort(dut, "il", nm.PORT_IL, clock, self.seed)
        self.host = StreamPort(dut, "host", nm.PORT_HOST, clock, self.seed + 1)
        from cocotbext.axi import AxiLiteBus, AxiLiteMaster
        self.axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), clock)

    async def reset_alone(self, mode, prp_cfg=None):
        """Reset for 8 cycles with a register access in the first cycle after, then the mode again."""
        errors = []
        quiet = Event()
        guard_errors = []
        await self.assert_reset(8)
        guard = cocotb.start_soon(self.guard_quiet(quiet, guard_errors))
        access = await self.first_cycle_access(nm.REG["IRQ_ENABLE"], 1 << nm.IRQ_INIT_DONE, nm.REG["CTRL"])
        if access["aw"] != 1 or access["w"] != 1 or access["ar"] != 1:
            errors.append("%s: access not taken in the first cycle after reset: %s" % (self.side, access))
        if access["rdata"] != 0:
            errors.append("%s: CTRL read 0x%x in the first cycle after reset" % (self.side, access["rdata"] or 0))
        done = await self.watch_irq()
        quiet.set()
        await guard
        self.inits.append(done)
        errors += ["%s: %s" % (self.side, e) for e in guard_errors[:4]]
        self.mode = nm.MODE_DANH
        await self.configure(ctrl=0)
        await self.set_mode(mode, prp_cfg=prp_cfg)
        return errors

    # model with the order of judgement -----------------------------------------------
    def stream_arrivals(self):
        """Stream frames with the cycle of each interlink frame's first beat, and an identifier by
        position, so that an interlink frame judged after later ones keeps its queue bookings."""
        arrivals = super().stream_arrivals()
        firsts = {}
        for frame in self.il.accepted:
            if frame.sof and frame.start is not None and frame.end is not None:
                firsts[(frame.end, frame.data)] = frame.start
        number = 0
        for arrival in arrivals:
            if arrival.port != nm.PORT_IL:
                continue
            arrival.first = firsts.get((arrival.end, arrival.data))
            if arrival.ident is None:
                arrival.ident = ("stream", nm.PORT_IL, number)
            number += 1
        return arrivals

    def run_model(self):
        """Runs the model once per order of judgement. Each number with requests within the window
        takes the first order whose frames are those the engine sent, and the model runs again with
        those orders."""
        observed = self.observed()
        ring = self.ring_arrivals()
        streams = self.stream_arrivals()
        plan = OrderPlan.from_arrivals(ring, streams, self.resets)
        commits = self._commits(observed)
        departures = self._departures(observed, commits)
        inputs = dict(ring=ring, streams=streams, commits=commits, writes=self.writes, resets=self.resets,
                      inits=self.inits, departures=departures)
        runs = []
        for index in range(plan.most if plan.open else 0):
            model = PairModel({key: index for key in plan.open if index < len(plan.orders[key])})
            # Other orders move many requests at once, and a run whose admissions then fall on a
            # margin gives no order of its own, so it is left out.
            try:
                expected = model.run(**inputs)
            except nm.AdmissionMargin as margin:
                if not index:
                    raise
                self.log.info("%s: orders %d of the numbers within the window left out: %s"
                              % (self.side, index, margin))
                runs.append(None)
                continue
            runs.append((model, by_key([x for x in expected if x.local < 0], lambda x: x.data)))
        seen = {}
        for egress, frames in observed.items():
            for key, items in by_key(frames, lambda o: o.data).items():
                seen.setdefault(key, {})[egress] = items
        choice = {}
        fits = {}
        for key in plan.open:
            fits[key] = [i for i in range(len(plan.orders[key]))
                         if runs[i] is not None and self._fits(runs[i][1].get(key, []), seen.get(key, {}))]
            choice[key] = fits[key][0] if fits[key] else 0
            if not fits[key]:
                self.log.error("%s: no order of judgement of %s number %d (%s) gives the frames sent"
                               % (self.side, key[0].hex(), key[1], plan.describe(key)))
        self.model = PairModel(choice)
        expected = self.model.run(**inputs)

        # counters of the other orders that also give the frames sent
        self.order_plan = plan
        self.counter_choices = []
        for key in plan.open:
            chosen = self.model.contributions.get(key, {})
            options = []
            for index in fits[key]:
                if index == choice[key]:
                    continue
                other = runs[index][0].contributions.get(key, {})
                delta = {}
                for cell in set(chosen) | set(other):
                    low = other.get(cell, [0, 0])[0] - chosen.get(cell, [0, 0])[0]
                    high = other.get(cell, [0, 0])[1] - chosen.get(cell, [0, 0])[1]
                    if low or high:
                        delta[cell] = (low, high)
                if delta:
                    options.append(delta)
            if options:
                self.counter_choices.append(options)
        if plan.open:
            turned = sum(1 for key in plan.open if choice[key])
            self.log.info("%s: %d numbers with requests within the window, %d judged other than earlier arrival "
                          "first, %d whose orders send alike frames" % (self.side, len(plan.open), turned,
                                                                        len(self.counter_choices)))
        return expected, observed

    def _fits(self, items, observed):
        quiet = logging.getLogger("tm.order")
        quiet.setLevel(logging.CRITICAL + 1)
        board = Scoreboard(quiet)
        board.match(items, observed, resets=self.resets[1:])
        return not board.errors

    async def check(self, name, **kwargs):
        board = await super().check(name, **kwargs)
        matches = by_key([m for egress in range(4) for m in board.matched(egress)], lambda m: m.observed.data)

        # a reset empties the table, so a number may cross again after it
        errors = []
        for key in self.order_plan.open:
            epochs = {}
            for m in matches.get(key, []):
                cycle = m.observed.start if m.observed.start is not None else m.observed.end or 0
                epochs.setdefault(epoch_of(cycle, self.resets), []).append(m)
            for items in epochs.values():
                count = crossings(items)
                if count > 1:
                    errors.append("%s number %d, requests within the window, was delivered or injected %d times"
                                  % (key[0].hex(), key[1], count))
        if errors:
            raise AssertionError("%d order errors, first: %s" % (len(errors), errors[0]))
        return board

    async def check_counters(self, board, observed, tail_drop=()):
        """Counters against the model; a number whose orders of judgement send the same frames may
        count as in any of them, and the totals must then agree with one choice per number."""
        if not self.counter_choices:
            return await super().check_counters(board, observed, tail_drop)
        cells = sorted({cell for options in self.counter_choices for delta in options for cell in delta})
        saved = {}
        for port, index in cells:
            wanted = self.model.counters[port][index]
            saved[(port, index)] = wanted
            low = sum(min([0] + [d.get((port, index), (0, 0))[0] for d in options])
                      for options in self.counter_choices)
            high = sum(max([0] + [d.get((port, index), (0, 0))[1] for d in options])
                       for options in self.counter_choices)
            self.model.counters[port][index] = nm.CounterRange(wanted.low + low, wanted.high + high)
        try:
            await super().check_counters(board, observed, tail_drop)
        finally:
            for (port, index), wanted in saved.items():
                self.model.counters[port][index] = wanted
        values = {}
        for port, index in cells:
            values[(port, index)] = await self.read_counter(port, index)

        agree = counters_agree(cells, saved, values, self.counter_choices)
        if agree is None:
            board.error("too many counter totals to check the orders of judgement")
        elif not agree:
            board.error("counters %s read %s, which no order of judgement of the %d numbers within the window "
                        "gives" % (", ".join("%s %s" % (nm.PORT_NAMES[p], nm.COUNTER_NAMES[i]) for p, i in cells),
                                   [values[cell] for cell in cells], len(self.counter_choices)))


def counters_agree(cells, ranges, values, choices, limit=200000):
    """Whether one order per number brings every counter into its range. choices holds, for each
    number, the counter changes of its other orders; None when the totals are too many to try."""
    zero = tuple((0, 0) for _ in cells)
    reachable = {zero}
    for options in choices:
        steps = [zero] + [tuple(d.get(cell, (0, 0)) for cell in cells) for d in options]
        reachable = {tuple((a[0] + b[0], a[1] + b[1]) for a, b in zip(total, step))
                     for total in reachable for step in steps}
        if len(reachable) > limit:
            return None
    return any(all(ranges[cell].low + shift[0] <= values[cell] <= ranges[cell].high + shift[1]
                   for cell, shift in zip(cells, total)) for total in reachable)


class PairEnv:
    """Two engines on one clock, each with its own reset."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.log = dut._log
        self.left = EngineEnv(dut, "left", seed)
        self.right = EngineEnv(dut, "right", seed + 7)
        self.engines = (self.left, self.right)
        self.rings = []
        self.fabrics = []

    def now(self):
        return now()

    async def cycles(self, count):
        await ClockCycles(self.dut.clk, count)

    async def start(self):
        dut = self.dut
        start_clock(dut.clk, CLOCK_STEPS, "step")
        for env in self.engines:
            env.dut.rst.value = 1
            env.dut.pps_in.value = 0
            env.dut.event_in.value = 0
        await self.cycles(4)
        for env in self.engines:
            env.open_ports()
            for name in ENGINE_PORTS:
                logging.getLogger("cocotb.%s.%s_%s" % (dut._name, env.side, name)).setLevel(logging.WARNING)
            for name in ("s_il", "m_il", "s_host", "m_host", "s_axil"):
                logging.getLogger("cocotb.%s.%s_%s" % (dut._name, env.side, name)).setLevel(logging.WARNING)
            env.resets.append(self.now())
        await self.cycles(8)
        for env in self.engines:
            env.mode = nm.MODE_DANH
            env.dut.rst.value = 0
        await RisingEdge(dut.clk)
        released = self.now()
        for env in self.engines:
            await env.wait_init(released)
        await self.left.configure(ctrl=0, own_mac=LEFT_MAC)
        await self.right.configure(ctrl=0, own_mac=RIGHT_MAC)

    async def set_modes(self, mode, prp_left=None, prp_right=None, skew_time=None, ctrl=nm.CTRL_ALL):
        await self.left.set_mode(mode, ctrl=ctrl, prp_cfg=prp_left, skew_time=skew_time)
        await self.right.set_mode(mode, ctrl=ctrl, prp_cfg=prp_right, skew_time=skew_time)

    # drain ------------------------------------------------------------------------
    def busy(self):
        # an open sink frame is not waited for: a reset can cut a frame short and leave it open for good
        if any(not env.sources_idle() for env in self.engines):
            return True
        return any(link.pending for ring in self.rings for link in ring.links) or any(
            f.pending() for f in self.fabrics)

    def moved(self):
        return (sum(env.egress_count() for env in self.engines)
                + sum(link.carried for ring in self.rings for link in ring.links))

    async def drain(self, quiet=800, limit=80000):
        started = self.now()
        last = self.moved()
        still = 0
        while still < quiet:
            await self.cycles(32)
            count = self.moved()
            if count != last or self.busy():
                still = 0
                last = count
            else:
                still += 32
            if self.now() - started > limit:
                raise AssertionError("the pair did not drain within %d cycles" % limit)


# -----------------------------------------------------------------------------
# Testbench ring
# -----------------------------------------------------------------------------
class RingNode:
    """Testbench HSR node: removes its own frames, forwards every other tagged frame and keeps a copy."""

    def __init__(self, mac, name):
        self.mac = bytes(mac)
        self.name = name
        self.copies = Counter()
        self.frames = {}
        self.own_back = Counter()
        self.sent = []
        self.links = []
        self.seq = 0

    def receive(self, data, direction):
        h = nm.parse(data)
        if h is None or not h.hsr:
            return False
        if h.sa == self.mac:
            self.own_back[(h.seq, direction)] += 1
            return False
        self.copies[(h.sa, h.seq, direction)] += 1
        self.frames.setdefault((h.sa, h.seq), bytes(data))
        return True

    def send(self, build, seq=None, directions=(0, 1)):
        """Send one frame both ways, or the ways given; build(seq, path) gives it without FCS."""
        seq = self.seq if seq is None else seq
        self.seq = (seq + 1) % nm.SEQ_MOD
        for link, index in self.links:
            if link.direction in directions:
                link.inject(build(seq, link.path), index)
        self.sent.append(seq)
        return seq

    def copies_of(self, source, seq):
        return tuple(self.copies[(source, seq, d)] for d in (0, 1))


class TwinHalf(RingNode):
    """The other QuadBox's half on a testbench ring: sends interlink frames into the ring unchanged,
    at the times the test chooses, and removes every copy of those numbers that comes back."""

    def __init__(self, mac, name):
        super().__init__(mac, name)
        self.injected = set()
        self.removed = Counter()

    def receive(self, data, direction):
        h = nm.parse(data)
        if h is not None and h.hsr and (h.sa, h.seq) in self.injected:
            self.removed[(h.sa, h.seq, direction)] += 1
            return False
        return super().receive(data, direction)

    def inject(self, data, direction, corrupt=False):
        h = nm.parse(data)
        self.injected.add((h.sa, h.seq))
        for link, index in self.links:
            if link.direction == direction:
                link.inject(data, index, corrupt)


class RingLink:
    """One direction of a ring segment: the ring port of one engine to the ring input of the next."""

    def __init__(self, name, upstream, downstream, nodes, delay, direction):
        self.name = name
        self.upstream = upstream
        self.downstream = downstream
        self.nodes = list(nodes)
        self.delay = delay
        self.direction = direction
        # the path field a node puts on its frames, as it would leave a port of that side
        self.path = 0 if direction == 0 else 1
        self.passes = Counter()
        self.loops = []
        self.carried = 0
        self.pending = 0
        self.count = 0
        self.up = True
        for index, node in enumerate(self.nodes):
            node.links.append((self, index + 1))

    def _pass(self, data, first):
        for node in self.nodes[first:]:
            if not node.receive(data, self.direction):
                return False
        h = nm.parse(data)
        if h is not None and h.hsr:
            key = (h.sa, h.seq)
            self.passes[key] += 1
            if self.passes[key] >= LOOP_LIMIT:
                self.loops.append(key)
                return False
        return True

    def _send(self, wire):
        self.count += 1
        self.downstream.send(None, ident=(self.name, self.count), wire=wire)

    def inject(self, data, index, corrupt=False):
        """Send a frame on from the node at index. A corrupted frame gets one FCS bit flipped and is
        taken as damaged on the last segment, so the nodes on the way do not see it."""
        fcs = bytearray(nm.fcs_bytes(bytes(data)))
        if corrupt:
            fcs[0] ^= 1
            self._send(bytes(data) + bytes(fcs))
        elif self._pass(data, index):
            self._send(bytes(data) + bytes(fcs))

    async def run(self, clock):
        sink = self.upstream.sink
        while True:
            xgmii = await sink.recv(compact=False)
            frame = EgressFrame(self.upstream.port, xgmii)
            self.upstream.received.append(frame)
            self.pending += 1
            release = (frame.end if frame.end is not None else now()) + self.delay
            if release > now():
                await ClockCycles(clock, release - now())
            self.pending -= 1
            self.carried += 1
            if not self.up or frame.truncated or not frame.preamble_ok or frame.error_char:
                continue
            if self._pass(frame.data, 0):
                self._send(frame.wire)


class TestRing:
    """Engines in ring order; segment i joins ring port B of engine i to ring port A of engine i + 1."""

    def __init__(self, name, engines, segments, delays):
        self.name = name
        self.engines = list(engines)
        self.links = []
        count = len(self.engines)
        for i in range(count):
            here = self.engines[i]
            there = self.engines[(i + 1) % count]
            nodes = segments[i]
            self.links.append(RingLink("%s%d+" % (name, i), here.rings[nm.PORT_B], there.rings[nm.PORT_A], nodes,
                                       delays[i], 0))
            self.links.append(RingLink("%s%d-" % (name, i), there.rings[nm.PORT_A], here.rings[nm.PORT_B],
                                       list(reversed(nodes)), delays[i], 1))

    def start(self, clock):
        for link in self.links:
            cocotb.start_soon(link.run(clock))

    def loops(self):
        return [(link.name, key) for link in self.links for key in link.loops]

    def most_passes(self):
        """Largest number of times one frame passed one link, and where."""
        worst = (0, None, None)
        for link in self.links:
            for key, count in link.passes.items():
                if count > worst[0]:
                    worst = (count, link.name, key)
        return worst


# -----------------------------------------------------------------------------
# Fabric between the interlinks
# -----------------------------------------------------------------------------
class Crossover:
    """Interlink to interlink: every good frame leaving one engine enters the other."""

    def __init__(self, here, there):
        self.here = here
        self.there = there
        self.index = 0
        self.forwarded = []
        self.dropped = []
        self.up = True

    def pending(self):
        return not self.there.il.idle()

    async def run(self, clock):
        while True:
            await ClockCycles(clock, 8)
            frames = self.here.il.collect()
            while self.index < len(frames):
                frame = frames[self.index]
                self.index += 1
                # a piece cut by a reset is followed by the next frame's start and is dropped
                if not frame.closed or frame.bad or not frame.sof or not self.up:
                    self.dropped.append(frame)
                    continue
                self.forwarded.append(frame.data)
                self.there.il.send(frame.data)


class HeldCrossover:
    """Interlink to interlink, each good frame held until the test releases it."""

    def __init__(self, here, there):
        self.here = here
        self.there = there
        self.index = 0
        self.waiting = []
        self.forwarded = []
        self.dropped = []
        self.up = True

    def pending(self):
        return not self.there.il.idle()

    def collect(self):
        frames = self.here.il.collect()
        while self.index < len(frames):
            frame = frames[self.index]
            self.index += 1
            if not frame.closed or frame.bad or not frame.sof:
                self.dropped.append(frame)
            else:
                self.waiting.append(frame.data)
        return len(self.waiting)

    def release(self):
        data = self.waiting.pop(0)
        self.forwarded.append(data)
        self.there.il.send(data)
        return data


# -----------------------------------------------------------------------------
# Testbench DANP on the PRP side of two HSR-PRP RedBoxes
# -----------------------------------------------------------------------------
class DanpStation:
    """Sends each frame on both LANs with one number and a trailer; discards duplicates by the trailer."""

    def __init__(self, lan_a, lan_b, mac):
        self.lans = {nm.LAN_A: lan_a, nm.LAN_B: lan_b}
        self.mac = bytes(mac)
        self.sent = {}

    def send(self, lan, frame, key):
        self.lans[lan].il.send(frame)
        self.sent.setdefault(key, []).append(lan)

    def received(self, lan):
        """Frames delivered on one LAN as (source, trailer sequence, trailer LAN, frame)."""
        out = []
        for frame in self.lans[lan].il.collect():
            if not frame.closed or frame.bad:
                continue
            h = nm.parse(frame.data)
            trailer = nm.trailer_of(frame.data)
            out.append((h.sa if h else None, trailer.seq if trailer else None,
                        trailer.lan if trailer else None, frame.data))
        return out


# -----------------------------------------------------------------------------
# Own supervision frames on the ring, against the frame rule and tshark
# -----------------------------------------------------------------------------
SUP_FIELDS = ("hsr.path", "hsr.sequence_nr", "hsr_prp_supervision.path", "hsr_prp_supervision.version",
              "hsr_prp_supervision.supervision_seqno", "hsr_prp_supervision.tlv.type",
              "hsr_prp_supervision.tlv.length", "hsr_prp_supervision.source_mac_address", "_ws.malformed")


# Own frames committed to different ring ports this close together may have taken their numbers in
# either order, since only the order on one port is fixed.
COMMIT_CLOSE = 8


def expected_numbers(env, supervision):
    """Numbers the node's sequence counter gives each own supervision frame, as a range.

    supervision holds the (first ring port, first Start) of each frame. The counter starts at 0 with
    every reset and numbers the model's local frames and the supervision frames in the order the first
    ring egress commits to them.
    """
    commits = env._commits(env.observed())
    items = [(cycle, None, ("local", local)) for cycle, local in commits]
    items += [(start, port, ("sup", k)) for k, (port, start) in enumerate(supervision)]
    ranges = []
    for k, (port, start) in enumerate(supervision):
        epoch = max([r for r in env.resets if r < start], default=None)
        others = [(cycle, where) for cycle, where, name in items
                  if name != ("sup", k) and (epoch is None or cycle > epoch)]
        surely = sum(1 for cycle, where in others
                     if cycle < start - COMMIT_CLOSE or (cycle < start and where == port))
        maybe = sum(1 for cycle, where in others
                    if abs(cycle - start) <= COMMIT_CLOSE and not (cycle < start and where == port))
        ranges.append((surely, surely + maybe))
    return ranges


def check_supervision(env, dest_byte, folder):
    """Every own supervision frame an engine sent on its ring ports: bytes as built from the frame rule,
    the number the node's sequence counter gives it on both ports, and the fields as tshark decodes them.
    Returns (errors, frames)."""
    import hsr_frames as hf
    import sup_model as su

    errors = []
    sent = {nm.PORT_A: [], nm.PORT_B: []}
    for port in sent:
        for frame in env.rings[port].received:
            h = nm.parse(frame.data)
            if h is not None and h.sup and h.sa == env.own_mac and not frame.bad:
                sent[port].append(frame)
    if len(sent[nm.PORT_A]) != len(sent[nm.PORT_B]):
        errors.append("%s: %d own supervision frames on A, %d on B" % (env.side, len(sent[nm.PORT_A]),
                                                                       len(sent[nm.PORT_B])))
    pairs = min(len(sent[nm.PORT_A]), len(sent[nm.PORT_B]))
    firsts = []
    for k in range(pairs):
        a, b = sent[nm.PORT_A][k], sent[nm.PORT_B][k]
        firsts.append((nm.PORT_A, a.start) if a.start <= b.start else (nm.PORT_B, b.start))
    numbers = expected_numbers(env, firsts)
    frames = []
    for port, items in sent.items():
        for k, frame in enumerate(items):
            data = frame.data
            h = nm.parse(data)
            low, high = numbers[k] if k < pairs else (None, None)
            if low is None or not low <= h.seq <= high:
                errors.append("%s: supervision frame %d on %s carries number %d, the sequence counter gives %s"
                              % (env.side, k, nm.PORT_NAMES[port], h.seq,
                                 "none" if low is None else "%d to %d" % (low, high)))
            number = low if low is not None and low == high else h.seq
            wanted = su.ring_copy(su.supervision_frame(su.mac_int(env.own_mac), dest_byte, k, su.MODE_DANH),
                                  su.MODE_DANH, port, number)
            if data != wanted:
                errors.append("%s: supervision frame %d on %s is %s, the rule gives %s"
                              % (env.side, k, nm.PORT_NAMES[port], data.hex(), wanted.hex()))
            frames.append((port, k, h.seq, data))
    for k in range(pairs):
        if nm.parse(sent[nm.PORT_A][k].data).seq != nm.parse(sent[nm.PORT_B][k].data).seq:
            errors.append("%s: supervision frame %d carries different numbers on A and B" % (env.side, k))
    if not frames:
        return errors + ["%s: no own supervision frame on the ring" % env.side], 0
    rows = hf.tshark_fields([f[3] for f in frames], SUP_FIELDS, folder)
    for (port, k, seq, _), row in zip(frames, rows):
        values = {name: row.get(name, "") for name in SUP_FIELDS}
        seen = (hf.tshark_int(values["hsr.path"]), hf.tshark_int(values["hsr.sequence_nr"]),
                hf.tshark_int(values["hsr_prp_supervision.supervision_seqno"]),
                hf.tshark_int(values["hsr_prp_supervision.tlv.type"]),
                hf.tshark_int(values["hsr_prp_supervision.tlv.length"]),
                values["hsr_prp_supervision.source_mac_address"].replace(":", "").lower())
        wanted = (port, seq, k, su.TLV_HSR, su.TLV_MAC_LENGTH, env.own_mac.hex())
        if seen != wanted or values["_ws.malformed"]:
            errors.append("%s: tshark decodes supervision frame %d on %s as %s, expected %s"
                          % (env.side, k, nm.PORT_NAMES[port], seen, wanted))
    return errors, len(frames)


# -----------------------------------------------------------------------------
# Latency of marked frames through one engine
# -----------------------------------------------------------------------------
def ring_latencies(env, ingress, egress, idents):
    """Start in on a ring input to Start out on a ring output, for frames carrying the identifiers given."""
    import tm_topframes as tf

    starts = {}
    for record in env.rings[ingress].sent:
        if record.sent:
            ident = tf.ident_of(record.wire)
            if ident in idents:
                starts.setdefault(ident, record.start)
    out = {}
    for frame in env.rings[egress].received:
        ident = tf.ident_of(frame.data)
        if ident in starts and ident not in out:
            out[ident] = frame.start - starts[ident]
    return starts, out
