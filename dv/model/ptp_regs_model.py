# =============================================================================
# ptp_regs_model.py : release-2 registers, capture FIFOs and PPS output
# =============================================================================
from collections import deque

import phc_model as pm
import regs_model as rm
from regs_model import RegsModel, strobe_mask, time_fields

# -----------------------------------------------------------------------------
# Map additions
# -----------------------------------------------------------------------------
RING_PORTS = 2
CAPTURE_INPUTS = 3
CAPTURE_DEPTH = 4
PD_COUNTERS = 6
VERSION_VALUE = rm.VERSION_VALUE
ID_VALUE = 0x544D4852

CLOCK_STATE = 0x0240
PPS_CTRL = 0x0244
PPS_WIDTH = 0x0248
IRQ_ENABLE = 0x0304

# offset -> (writable mask, reset)
RW = dict(rm.RW)
RW.update({
    0x0188: (0xFFFFFFFF, 0x00000000),  # ASYM_A
    0x0198: (0xFFFFFFFF, 0x00000000),  # ASYM_B
    0x0240: (0x00000003, 0x00000000),  # CLOCK_STATE
    0x0244: (0x00000001, 0x00000000),  # PPS_CTRL
    0x0248: (0x0FFFFFFF, 0x01DCD650),  # PPS_WIDTH
    0x0250: (0xFFFFFFFF, 0x00000000),  # CLOCK_ID_HI
    0x0254: (0xFFFFFFFF, 0x00000000),  # CLOCK_ID_LO
    0x0258: (0x00FF0FFF, 0x00000000),  # PTP_CFG
    0x0304: (0x00007FFF, 0x00000000),  # IRQ_ENABLE
    0x0400: (0x00000001, 0x00000000),  # TC_CTRL
    0x0404: (0x0000FFFF, 0x00001388),  # TC_AGE
})
for _p in range(RING_PORTS):
    _base = 0x0500 + 0x40 * _p
    RW[_base + 0x00] = (0x00000F07, 0x00000000)  # PD_CTRL
    RW[_base + 0x04] = (0xFFFFFFFF, 0x12A05F20)  # PD_INTERVAL
    RW[_base + 0x08] = (0xFFFFFFFF, 0x00EA6000)  # PD_MAX_DELAY
    RW[_base + 0x0C] = (0xFFFFFFFF, 0xFFFFF000)  # PD_MIN_DELAY
    RW[_base + 0x10] = (0x000000FF, 0x00000003)  # PD_LOSS_LIMIT


def evt_offset(channel, field):
    """Capture register of an input, field 0 INFO, 1 SEC_HI, 2 SEC_LO, 3 NS, 4 FRAC."""
    return 0x0260 + 0x20 * channel + 4 * field


def pd_status_offset(port, field):
    """Peer-delay read-only register, field 0 STATUS, 1 DELAY, 2 NRR."""
    return 0x0514 + 0x40 * port + 4 * field


def orphan_offset(egress):
    return 0x1608 + 0x10 * egress


def replace_offset(egress):
    return 0x1610 + 0x10 * egress


def evt_ovf_offset(channel):
    return 0x1640 + 8 * channel


def pd_counter_offset(port, index):
    return 0x1700 + 0x40 * port + 8 * index


PD_COUNTER_NAMES = ["PD_LOST", "PD_DOUBLE", "PD_BOUND", "PD_BUSY", "PD_RESTART", "PD_ANSWERED"]

IRQ_CAPTURE_READY = 1 << 5
IRQ_CAPTURE_OVERFLOW = 1 << 6
IRQ_PD_FAULT_A = 1 << 7
IRQ_PD_FAULT_B = 1 << 8
IRQ_ORPHAN = 1 << 9
IRQ_RING_BREAK = 1 << 10
IRQ_SOURCE = 1 << 11
IRQ_SERVO_STATE = 1 << 12
IRQ_IGNORED = 1 << 13
IRQ_NODE_FULL = 1 << 14
IRQ_BITS = 0x7FFF

# read-only registers of the new blocks, reset 0
PTP_RO = set()
for _i in range(CAPTURE_INPUTS):
    PTP_RO |= {evt_offset(_i, field) for field in range(5)}
for _p in range(RING_PORTS):
    PTP_RO |= {pd_status_offset(_p, field) for field in range(3)}


# -----------------------------------------------------------------------------
# Release 3: servo and supervision blocks
# -----------------------------------------------------------------------------
SERVO_CTRL = 0x0800
SERVO_STATE = 0x0804
SERVO_STATUS = 0x0808
MISS_LIMIT = 0x083C
MISS_LIMIT_LEAST = 2
SERVO_ADDEND_HI = 0x0880
SERVO_ADDEND_LO = 0x0884
PHC_ADDEND_NS = 0x0230
PHC_ADDEND_FRAC = 0x0234
SERVO_SOURCES = 4
SERVO_COUNTERS = 14
SUP_COUNTERS = 6

SERVO_FREE_RUN = 0
SERVO_LOCKING = 1
SERVO_LOCKED = 2
SERVO_HOLDOVER = 3
SERVO_UNSYNCHRONIZED = 4
CLOCK_STATE_OF_SERVO = {SERVO_FREE_RUN: 0, SERVO_LOCKING: 0, SERVO_LOCKED: 1, SERVO_HOLDOVER: 2,
                        SERVO_UNSYNCHRONIZED: 3}

RW.update({
    0x0800: (0x0000000F, 0x00000000),  # SERVO_CTRL
    0x0810: (0xFFFFFFFF, 0x00000000),  # GM_ID_HI
    0x0814: (0xFFFFFFFF, 0x00000000),  # GM_ID_LO
    0x0818: (0x000000FF, 0x00000000),  # SERVO_DOMAIN
    0x0820: (0x003FFFFF, 0x00000000),  # KP
    0x0824: (0x003FFFFF, 0x00000000),  # KI
    0x0828: (0x3FFFFFFF, 0x000F4240),  # STEP_THRESHOLD
    0x082C: (0x3FFFFFFF, 0x00000064),  # LOCK_THRESHOLD
    0x0830: (0x3FFFFFFF, 0x000003E8),  # UNLOCK_THRESHOLD
    0x0834: (0x3FFFFFFF, 0x000003E8),  # VOTE_THRESHOLD
    0x0838: (0x000000FF, 0x00000004),  # LOCK_COUNT
    0x083C: (0x000000FF, 0x00000003),  # MISS_LIMIT
    0x0840: (0xFFFFFFFF, 0x0004C4B4),  # ROUND_WAIT
    0x0844: (0xFFFFFFFF, 0x1BF08EB0),  # ROUND_PERIOD
    0x0848: (0xFFFFFFFF, 0x045D964B),  # HOLDOVER_LIMIT
    0x084C: (0xFFFFFFFF, 0x00000000),  # PPS_DELAY
    0x0850: (0xFFFFFFFF, 0x12A05F20),  # PPS_AGE
    0x0900: (0x0000FF07, 0x00000000),  # SUP_CTRL
    0x0904: (0xFFFFFFFF, 0x2540BE40),  # SUP_INTERVAL
    0x0908: (0x00FFFFFF, 0x00098968),  # SUP_UNIT
    0x090C: (0x00007FFF, 0x00007530),  # SUP_FORGET
    0x0910: (0x00007FFF, 0x00000BB8),  # SUP_BREAK
    0x0914: (0x00FFFFFF, 0x00010000),  # SUP_SWEEP
    0x0918: (0x000000FF, 0x00000000),  # NODE_INDEX
})


def offset_register(source, high):
    """OFFSET_HI (high) or OFFSET_LO of source 0 A, 1 B, 2 PPS, 3 used."""
    return 0x0860 + 8 * source + (0 if high else 4)


def servo_counter_offset(index):
    return 0x1800 + 8 * index


def sup_counter_offset(index):
    return 0x1880 + 8 * index


SERVO_COUNTER_NAMES = ["SAMPLES_A", "SAMPLES_B", "SAMPLES_PPS", "FU_MISSING_A", "FU_MISSING_B", "FU_UNMATCHED_A",
                       "FU_UNMATCHED_B", "STEPS", "REJECT_A", "REJECT_B", "REJECT_PPS", "NO_MAJORITY",
                       "MISSED_ROUNDS", "SAMPLE_RANGE"]
SUP_COUNTER_NAMES = ["SUP_TX", "SUP_RX", "SUP_MALFORMED", "NODE_FULL", "RING_BREAK", "LEARN_DROP"]

# read-only registers of release 3 with their reset values
R3_RO = {0x0804: 0, 0x0808: 0, 0x0880: 0x00000003, 0x0884: 0x33333333, 0x0888: 0, 0x088C: 0, 0x0890: 0,
         0x091C: 0, 0x0920: 0, 0x0924: 0, 0x0928: 0, 0x092C: 0, 0x0930: 0, 0x0934: 0}
for _s in range(SERVO_SOURCES):
    R3_RO[offset_register(_s, True)] = 0
    R3_RO[offset_register(_s, False)] = 0

# registers a host write may not touch while the servo runs
SERVO_GUARDED = (0x0240, PHC_ADDEND_NS, PHC_ADDEND_FRAC)


def ptp_counter_offsets():
    result = {}
    for egress in range(RING_PORTS):
        result["ORPHAN_%d" % egress] = orphan_offset(egress)
        result["REPLACE_%d" % egress] = replace_offset(egress)
    for channel in range(CAPTURE_INPUTS):
        result["EVT_OVF_%d" % channel] = evt_ovf_offset(channel)
    for port in range(RING_PORTS):
        for index, name in enumerate(PD_COUNTER_NAMES):
            result["%s_%d" % (name, port)] = pd_counter_offset(port, index)
    for index, name in enumerate(SERVO_COUNTER_NAMES):
        result[name] = servo_counter_offset(index)
    for index, name in enumerate(SUP_COUNTER_NAMES):
        result[name] = sup_counter_offset(index)
    return result


# -----------------------------------------------------------------------------
# Names of the C header
# -----------------------------------------------------------------------------
def header_names():
    """(expression, offset) of every register of the release-2 map, in the header's naming."""
    names = [("TM_REG_%s" % name, offset) for name, offset in (
        ("ID", 0x0000), ("VERSION", 0x0004), ("STATUS", 0x0008), ("CTRL", 0x000C),
        ("OWN_MAC_LO", 0x0010), ("OWN_MAC_HI", 0x0014), ("MAX_LEN", 0x0018), ("AGING", 0x001C),
        ("SUPPRESS_AGE", 0x0020), ("SPECIAL_CLASS", 0x0024), ("BUF_FREE", 0x0028),
        ("PHY_RX_LAT_A", 0x0180), ("PHY_TX_LAT_A", 0x0184), ("ASYM_A", 0x0188),
        ("PHY_RX_LAT_B", 0x0190), ("PHY_TX_LAT_B", 0x0194), ("ASYM_B", 0x0198),
        ("PHC_CMD", 0x0200), ("PHC_SEC_HI", 0x0204), ("PHC_SEC_LO", 0x0208), ("PHC_NS", 0x020C),
        ("PHC_LATCH_SEC_HI", 0x0220), ("PHC_LATCH_SEC_LO", 0x0224), ("PHC_LATCH_NS", 0x0228),
        ("PHC_LATCH_FRAC", 0x022C), ("PHC_ADDEND_NS", 0x0230), ("PHC_ADDEND_FRAC", 0x0234),
        ("CLOCK_STATE", 0x0240), ("PPS_CTRL", 0x0244), ("PPS_WIDTH", 0x0248),
        ("CLOCK_ID_HI", 0x0250), ("CLOCK_ID_LO", 0x0254), ("PTP_CFG", 0x0258),
        ("IRQ_STATUS", 0x0300), ("IRQ_ENABLE", 0x0304), ("TS_COUNT", 0x0310), ("TS_INFO", 0x0314),
        ("TS_SEC_HI", 0x0318), ("TS_SEC_LO", 0x031C), ("TS_NS", 0x0320), ("TS_FRAC", 0x0324),
        ("TC_CTRL", 0x0400), ("TC_AGE", 0x0404), ("EVICT_LO", 0x1600), ("EVICT_HI", 0x1604),
        ("PRP_CFG", 0x002C), ("SKEW_TIME", 0x0030),
        ("SERVO_CTRL", 0x0800), ("SERVO_STATE", 0x0804), ("SERVO_STATUS", 0x0808), ("GM_ID_HI", 0x0810),
        ("GM_ID_LO", 0x0814), ("SERVO_DOMAIN", 0x0818), ("KP", 0x0820), ("KI", 0x0824),
        ("STEP_THRESHOLD", 0x0828), ("LOCK_THRESHOLD", 0x082C), ("UNLOCK_THRESHOLD", 0x0830),
        ("VOTE_THRESHOLD", 0x0834), ("LOCK_COUNT", 0x0838), ("MISS_LIMIT", 0x083C), ("ROUND_WAIT", 0x0840),
        ("ROUND_PERIOD", 0x0844), ("HOLDOVER_LIMIT", 0x0848), ("PPS_DELAY", 0x084C), ("PPS_AGE", 0x0850),
        ("SERVO_ADDEND_HI", 0x0880), ("SERVO_ADDEND_LO", 0x0884), ("INTEGRAL_HI", 0x0888),
        ("INTEGRAL_LO", 0x088C), ("ROUND_COUNT", 0x0890),
        ("SUP_CTRL", 0x0900), ("SUP_INTERVAL", 0x0904), ("SUP_UNIT", 0x0908), ("SUP_FORGET", 0x090C),
        ("SUP_BREAK", 0x0910), ("SUP_SWEEP", 0x0914), ("NODE_INDEX", 0x0918), ("NODE_INFO", 0x091C),
        ("NODE_MAC_LO", 0x0920), ("NODE_SEEN", 0x0924), ("NODE_COUNT", 0x0928), ("SUP_STATUS", 0x092C),
        ("SUP_TIME", 0x0930), ("SUP_SEQ", 0x0934))]
    for n in range(4):
        names.append(("TM_REG_HOST_ADDR_LO(%d)" % n, 0x0040 + 8 * n))
        names.append(("TM_REG_HOST_ADDR_HI(%d)" % n, 0x0044 + 8 * n))
        names.append(("TM_REG_PCP_MAP(%d)" % n, 0x0060 + 4 * n))
        names.append(("TM_REG_STRICT(%d)" % n, 0x0070 + 4 * n))
        for cls in range(rm.CLASSES):
            names.append(("TM_REG_QUANTUM(%d, %d)" % (n, cls), 0x0080 + 0x20 * n + 4 * cls))
            names.append(("TM_REG_QUEUE(%d, %d)" % (n, cls), 0x0100 + 0x20 * n + 4 * cls))
            names.append(("TM_REG_DROP_LO(%d, %d)" % (n, cls), rm.drop_counter_offset(n, cls)))
            names.append(("TM_REG_DROP_HI(%d, %d)" % (n, cls), rm.drop_counter_offset(n, cls) + 4))
        for index in range(rm.PORT_COUNTERS):
            names.append(("TM_REG_CNT_LO(%d, %d)" % (n, index), rm.port_counter_offset(n, index)))
            names.append(("TM_REG_CNT_HI(%d, %d)" % (n, index), rm.port_counter_offset(n, index) + 4))
    for channel in range(CAPTURE_INPUTS):
        for field, name in enumerate(("INFO", "SEC_HI", "SEC_LO", "NS", "FRAC")):
            names.append(("TM_REG_EVT_%s(%d)" % (name, channel), evt_offset(channel, field)))
        names.append(("TM_REG_EVT_OVF_LO(%d)" % channel, evt_ovf_offset(channel)))
        names.append(("TM_REG_EVT_OVF_HI(%d)" % channel, evt_ovf_offset(channel) + 4))
    for port in range(RING_PORTS):
        base = 0x0500 + 0x40 * port
        for step, name in enumerate(("CTRL", "INTERVAL", "MAX_DELAY", "MIN_DELAY", "LOSS_LIMIT",
                                     "STATUS", "DELAY", "NRR")):
            names.append(("TM_REG_PD_%s(%d)" % (name, port), base + 4 * step))
        for index in range(PD_COUNTERS):
            names.append(("TM_REG_PD_CNT_LO(%d, %d)" % (port, index), pd_counter_offset(port, index)))
            names.append(("TM_REG_PD_CNT_HI(%d, %d)" % (port, index), pd_counter_offset(port, index) + 4))
        names.append(("TM_REG_ORPHAN_LO(%d)" % port, orphan_offset(port)))
        names.append(("TM_REG_ORPHAN_HI(%d)" % port, orphan_offset(port) + 4))
        names.append(("TM_REG_REPLACE_LO(%d)" % port, replace_offset(port)))
        names.append(("TM_REG_REPLACE_HI(%d)" % port, replace_offset(port) + 4))
    for source in range(SERVO_SOURCES):
        names.append(("TM_REG_OFFSET_HI(%d)" % source, offset_register(source, True)))
        names.append(("TM_REG_OFFSET_LO(%d)" % source, offset_register(source, False)))
    for index in range(SERVO_COUNTERS):
        names.append(("TM_REG_SERVO_CNT_LO(%d)" % index, servo_counter_offset(index)))
        names.append(("TM_REG_SERVO_CNT_HI(%d)" % index, servo_counter_offset(index) + 4))
    for index in range(SUP_COUNTERS):
        names.append(("TM_REG_SUP_CNT_LO(%d)" % index, sup_counter_offset(index)))
        names.append(("TM_REG_SUP_CNT_HI(%d)" % index, sup_counter_offset(index) + 4))
    return names


# -----------------------------------------------------------------------------
# Register model
# -----------------------------------------------------------------------------
class PtpRegsModel(RegsModel):
    def reset(self):
        super().reset()
        self.regs = {offset: reset for offset, (_, reset) in RW.items()}
        for offset in ptp_counter_offsets().values():
            self.counters[offset] = 0
            self.latched[offset] = 0
        self.captures = [deque() for _ in range(CAPTURE_INPUTS)]
        self.servo_state = SERVO_FREE_RUN
        self.r3 = dict(R3_RO)

    # -- accesses ------------------------------------------------------------
    def servo_enabled(self):
        return bool(self.regs[SERVO_CTRL] & 1)

    def write(self, address, data, strb=0xF):
        address &= 0xFFFC
        mask = strobe_mask(strb)
        if self.servo_enabled() and address in SERVO_GUARDED:
            self.irq_status |= IRQ_IGNORED
            return
        if self.servo_enabled() and address == rm.PHC_CMD and strb & 1 and data & 0x3:
            self.irq_status |= IRQ_IGNORED
            data &= ~0x3
            if not data & 0x4:
                return
        if address == SERVO_CTRL and not data & mask & 1:
            self.servo_state = SERVO_FREE_RUN
        if address == rm.CTRL:
            super().write(address, data, strb)
        elif address in RW:
            field_mask, _ = RW[address]
            old = self.regs[address]
            self.regs[address] = ((old & ~mask) | (data & mask)) & field_mask
            if address == MISS_LIMIT:
                self.regs[address] = max(self.regs[address], MISS_LIMIT_LEAST)
        elif address == rm.IRQ_STATUS:
            self.irq_status &= ~(data & mask & IRQ_BITS)
            self._levels()
        else:
            super().write(address, data, strb)

    def _levels(self):
        if self.fifo:
            self.irq_status |= rm.IRQ_TS_READY
        if any(self.captures):
            self.irq_status |= IRQ_CAPTURE_READY

    def read(self, address):
        address &= 0xFFFC
        if address == CLOCK_STATE and self.servo_enabled():
            return CLOCK_STATE_OF_SERVO[self.servo_state]
        if address in RW:
            return self.regs[address]
        if address == rm.VERSION:
            return VERSION_VALUE
        if address == SERVO_STATE:
            return self.servo_state
        if address in (SERVO_ADDEND_HI, SERVO_ADDEND_LO) and self.servo_state == SERVO_FREE_RUN:
            # the addend in use is the nominal one until the servo takes an offset
            return self.regs[PHC_ADDEND_NS if address == SERVO_ADDEND_HI else PHC_ADDEND_FRAC]
        if address in self.r3:
            return self.r3[address]
        if address in PTP_RO:
            return self._read_ptp(address)
        return super().read(address)

    def _read_ptp(self, address):
        if not 0x0260 <= address < 0x0260 + 0x20 * CAPTURE_INPUTS:
            return 0
        channel, field = (address - 0x0260) // 0x20, (address - 0x0260) % 0x20 // 4
        fifo = self.captures[channel]
        if field == 0:
            return len(fifo) | (int(bool(fifo)) << 31)
        if not fifo:
            return 0
        seconds, nanoseconds, fraction = time_fields(fifo[0])
        if field == 4:
            fifo.popleft()
        return (seconds >> 32, seconds & 0xFFFFFFFF, nanoseconds, fraction)[field - 1]

    def irq(self):
        return bool(self.irq_status & self.regs[IRQ_ENABLE])

    # -- events --------------------------------------------------------------
    def capture(self, channel, time):
        """A rising edge of capture input channel with its 96-bit PTP time."""
        if len(self.captures[channel]) >= CAPTURE_DEPTH:
            self.count(evt_ovf_offset(channel))
            self.irq_status |= IRQ_CAPTURE_OVERFLOW
            return False
        self.captures[channel].append(time & ((1 << 96) - 1))
        self.irq_status |= IRQ_CAPTURE_READY
        return True

    def defined_offsets(self):
        offsets = set(RW) | {rm.ID, rm.VERSION, rm.STATUS, rm.BUF_FREE, rm.IRQ_STATUS, rm.TS_COUNT,
                             rm.TS_INFO, rm.TS_SEC_HI, rm.TS_SEC_LO, rm.TS_NS, rm.TS_FRAC}
        offsets |= set(rm.PHC_LATCH) | PTP_RO | set(R3_RO)
        for offset in self.counters:
            offsets |= {offset, offset + 4}
        return sorted(offsets)


# -----------------------------------------------------------------------------
# PTP time and PPS output, cycle by cycle
# -----------------------------------------------------------------------------
GATE_STATES = (1, 2)
NOMINAL_ADDEND = (3 << 32) | 0x33333333


def time_units(value):
    """96-bit time as a count of 2^-16 ns."""
    seconds, nanoseconds, fraction = time_fields(value)
    return ((seconds * pm.NS_PER_SEC + nanoseconds) << 16) | fraction


class PpsModel:
    """PTP time of every cycle and the pps_out level it makes.

    Events are keyed by the cycle in which they take effect: ("set", sec, ns), ("step", sec, ns),
    ("addend", value), ("ctrl", value), ("state", value), ("width", value), ("reset", 1 or 0).
    The time holds at zero through reset and counts again from the third cycle after the
    ("reset", 0) event, the first cycle with rst low being the one before that event.
    A set or step keyed to cycle c changes the time of cycle c.  With first = 1 the set cycle
    already shows one increment beyond the set value.
    """

    def __init__(self, first=0):
        self.first = first

    def run(self, start, stop, events):
        phc = pm.PhcModel()
        addend = NOMINAL_ADDEND
        regs = {"ctrl": 0, "state": 0, "width": RW[PPS_WIDTH][1]}
        in_reset = False
        held_until = start
        remaining = 0
        previous_seconds = None
        times = {}
        levels = {}
        for cycle in range(start, stop):
            jumped = False
            if cycle > held_until and not in_reset:
                phc.cycle(addend)
            for event in events.get(cycle, ()):
                kind = event[0]
                if kind == "set":
                    phc.sec, phc.ns, phc.frac = event[1] % pm.SEC_MOD, event[2], 0
                    if self.first:
                        phc.cycle(addend)
                    jumped = True
                elif kind == "step":
                    # the increment of this cycle is already in, so only the jump remains
                    step = pm.PhcModel()
                    step.sec, step.ns, step.frac = phc.sec, phc.ns, phc.frac
                    step.cycle(0, step_req=(event[1], event[2]))
                    phc.sec, phc.ns, phc.frac = step.sec, step.ns, step.frac
                    jumped = True
                elif kind == "addend":
                    addend = event[1]
                elif kind == "reset":
                    in_reset = bool(event[1])
                    if not in_reset:
                        # the clock restarts at zero, which the bus shows for two more cycles
                        held_until = cycle + 2
                    else:
                        phc.reset()
                        addend = NOMINAL_ADDEND
                        regs = {"ctrl": 0, "state": 0, "width": RW[PPS_WIDTH][1]}
                        remaining = 0
                        previous_seconds = None
                        jumped = True
                else:
                    regs[kind] = event[1]
            seconds = phc.sec
            times[cycle] = phc.time_value()
            if in_reset:
                levels[cycle] = 0
                continue
            counted = (previous_seconds is not None and not jumped and seconds != previous_seconds)
            previous_seconds = seconds
            gate = regs["ctrl"] & 1 and regs["state"] in GATE_STATES
            if counted and gate and regs["width"]:
                remaining = regs["width"]
            levels[cycle] = int(remaining > 0)
            if remaining:
                remaining -= 1
        self.times = times
        self.levels = levels
        return levels

    def rising_edges(self):
        ordered = sorted(self.levels)
        return [c for c in ordered if self.levels[c] and not self.levels.get(c - 1, 0)]

    def time_at(self, cycle):
        return self.times[cycle]
