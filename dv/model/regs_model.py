# =============================================================================
# regs_model.py : model of the host register map
# =============================================================================
"""Register map of the interface specification, section 4, as seen from the
AXI4-Lite port: reset values, field masks, access types, the counter latch,
the interrupt status, the transmit timestamp FIFO and the capture FIFOs."""

from collections import deque

import switch_model as sm

# -----------------------------------------------------------------------------
# Map
# -----------------------------------------------------------------------------
PORTS = 4
CLASSES = 8
PORT_COUNTERS = 16
TS_DEPTH = 16
NCELL = sm.NCELL
RING_PORTS = 2
CAPTURE_INPUTS = 3
CAPTURE_DEPTH = 4
PD_COUNTERS = 6
VERSION_VALUE = 0x00030000

# read-write registers: offset -> (mask, reset)
RW = {
    0x000C: (0x0000007F, 0x00000000),  # CTRL
    0x0010: (0xFFFFFFFF, 0x00000000),  # OWN_MAC_LO
    0x0014: (0x0000FFFF, 0x00000000),  # OWN_MAC_HI
    0x0018: (0x00003FFF, 0x000005F8),  # MAX_LEN
    0x001C: (0x0000FFFF, 0x00000774),  # AGING
    0x0020: (0x0000FFFF, 0x00000400),  # SUPPRESS_AGE
    0x0024: (0x00000077, 0x00000077),  # SPECIAL_CLASS
    0x002C: (0x00000073, 0x00000010),  # PRP_CFG
    0x0030: (0x0000FFFF, 0x00000008),  # SKEW_TIME
    0x0180: (0xFFFFFFFF, 0x00000000),  # PHY_RX_LAT_A
    0x0184: (0xFFFFFFFF, 0x00000000),  # PHY_TX_LAT_A
    0x0190: (0xFFFFFFFF, 0x00000000),  # PHY_RX_LAT_B
    0x0194: (0xFFFFFFFF, 0x00000000),  # PHY_TX_LAT_B
    0x0188: (0xFFFFFFFF, 0x00000000),  # ASYM_A
    0x0198: (0xFFFFFFFF, 0x00000000),  # ASYM_B
    0x0204: (0x0000FFFF, 0x00000000),  # PHC_SEC_HI
    0x0208: (0xFFFFFFFF, 0x00000000),  # PHC_SEC_LO
    0x020C: (0xFFFFFFFF, 0x00000000),  # PHC_NS
    0x0230: (0x000000FF, 0x00000003),  # PHC_ADDEND_NS
    0x0234: (0xFFFFFFFF, 0x33333333),  # PHC_ADDEND_FRAC
    0x0240: (0x00000003, 0x00000000),  # CLOCK_STATE
    0x0244: (0x00000001, 0x00000000),  # PPS_CTRL
    0x0248: (0x0FFFFFFF, 0x01DCD650),  # PPS_WIDTH
    0x0250: (0xFFFFFFFF, 0x00000000),  # CLOCK_ID_HI
    0x0254: (0xFFFFFFFF, 0x00000000),  # CLOCK_ID_LO
    0x0258: (0x00FF0FFF, 0x00000000),  # PTP_CFG
    0x0304: (0x00007FFF, 0x00000000),  # IRQ_ENABLE
    0x0400: (0x00000001, 0x00000000),  # TC_CTRL
    0x0404: (0x0000FFFF, 0x00001388),  # TC_AGE
}
for _p in range(RING_PORTS):
    RW[0x0500 + 0x40 * _p] = (0x00000F07, 0x00000000)  # PD_CTRL
    RW[0x0504 + 0x40 * _p] = (0xFFFFFFFF, 0x12A05F20)  # PD_INTERVAL
    RW[0x0508 + 0x40 * _p] = (0xFFFFFFFF, 0x00EA6000)  # PD_MAX_DELAY
    RW[0x050C + 0x40 * _p] = (0xFFFFFFFF, 0xFFFFF000)  # PD_MIN_DELAY
    RW[0x0510 + 0x40 * _p] = (0x000000FF, 0x00000003)  # PD_LOSS_LIMIT
for _n in range(4):
    RW[0x0040 + 8 * _n] = (0xFFFFFFFF, 0)  # HOST_ADDR_LO
    RW[0x0044 + 8 * _n] = (0x8000FFFF, 0)  # HOST_ADDR_HI
for _p in range(PORTS):
    RW[0x0060 + 4 * _p] = (0x07FFFFFF, 0x00FAC688)  # PCP_MAP
    RW[0x0070 + 4 * _p] = (0x0000000F, 0x00000001)  # STRICT
    for _c in range(CLASSES):
        RW[0x0080 + 0x20 * _p + 4 * _c] = (0x0000FFFF, 0x000005F8)  # QUANTUM
        _reserve, _limit = sm.reset_queues()[_p][_c]
        RW[0x0100 + 0x20 * _p + 4 * _c] = (0x0FFF0FFF, _limit << 16 | _reserve)  # QUEUE

ID = 0x0000
VERSION = 0x0004
STATUS = 0x0008
CTRL = 0x000C
BUF_FREE = 0x0028
PRP_CFG = 0x002C
PHC_CMD = 0x0200
PHC_LATCH = (0x0220, 0x0224, 0x0228, 0x022C)
IRQ_STATUS = 0x0300
TS_COUNT = 0x0310
TS_INFO = 0x0314
TS_SEC_HI = 0x0318
TS_SEC_LO = 0x031C
TS_NS = 0x0320
TS_FRAC = 0x0324

IRQ_INIT = 1 << 0
IRQ_TS_READY = 1 << 1
IRQ_TS_OVERFLOW = 1 << 2
IRQ_EVICT = 1 << 3
IRQ_TAIL_DROP = 1 << 4
IRQ_CAP_READY = 1 << 5
IRQ_CAP_OVERFLOW = 1 << 6
IRQ_PD_FAULT = (1 << 7, 1 << 8)
IRQ_ORPHAN = 1 << 9
IRQ_RING_BREAK = 1 << 10
IRQ_SOURCE = 1 << 11
IRQ_SERVO_STATE = 1 << 12
IRQ_IGNORED = 1 << 13
IRQ_NODE_FULL = 1 << 14
IRQ_MASK = 0x7FFF

# STATUS bits and the CTRL mode field
STATUS_INIT_DONE = 1 << 0
STATUS_MODE_SWEEP = 1 << 1
STATUS_CTRL_IGNORED = 1 << 2
CTRL_ENABLES = 0x0F
CTRL_MODE_SHIFT = 4
CTRL_MODE_MASK = 0x70
MODES = 5

PHY_LAT_OFFSETS = ((0x0180, 0x0184, 0x0188), (0x0190, 0x0194, 0x0198))


def evt_offset(index, field):
    """Capture input index: field 0 INFO, 1 SEC_HI, 2 SEC_LO, 3 NS, 4 FRAC."""
    return 0x0260 + 0x20 * index + 4 * field


def pd_offset(port, field):
    """Ring port p: field 5 PD_STATUS, 6 PD_DELAY, 7 PD_NRR (0 to 4 read-write)."""
    return 0x0500 + 0x40 * port + 4 * field

MASK48 = (1 << 48) - 1

# counter names of section 4.8, in index order
PORT_COUNTER_NAMES = ["TX", "RX", "UNIQUE", "DUPLICATE", "WRONG_LAN", "FCS_ERROR", "RUNT", "OVERSIZE",
                      "STALE", "UNTAGGED", "OWN", "BAD_PREAMBLE", "SUPPRESSED", "LENGTH_ERROR", "NO_TRAILER",
                      "WINDOW_RESTART"]


def port_counter_offset(port, index):
    return 0x1000 + 0x80 * port + 8 * index


def drop_counter_offset(egress, cls):
    return 0x1400 + 0x40 * egress + 8 * cls


EVICT_OFFSET = 0x1600
ORPHAN_OFFSET = 0x1608

# peer-delay counters of section 4.14, in index order
PD_COUNTER_NAMES = ["PD_LOST", "PD_DOUBLE", "PD_BOUND", "PD_BUSY", "PD_RESTART", "PD_ANSWERED"]


def orphan_offset(egress):
    return 0x1608 + 0x10 * egress


def replace_offset(egress):
    return 0x1610 + 0x10 * egress


def evt_overflow_offset(index):
    return 0x1640 + 8 * index


def pd_counter_offset(port, index):
    return 0x1700 + 0x40 * port + 8 * index


def counter_offsets():
    """Low-half offsets of every counter, keyed by a readable name."""
    result = {}
    for port in range(PORTS):
        for index, name in enumerate(PORT_COUNTER_NAMES):
            result["%s_%d" % (name, port)] = port_counter_offset(port, index)
    for egress in range(PORTS):
        for cls in range(CLASSES):
            result["DROP_%d_%d" % (egress, cls)] = drop_counter_offset(egress, cls)
    result["EVICT"] = EVICT_OFFSET
    for egress in range(RING_PORTS):
        result["ORPHAN_%d" % egress] = orphan_offset(egress)
        result["REPLACE_%d" % egress] = replace_offset(egress)
    for index in range(CAPTURE_INPUTS):
        result["EVT_OVF_%d" % index] = evt_overflow_offset(index)
    for port in range(RING_PORTS):
        for index, name in enumerate(PD_COUNTER_NAMES):
            result["%s_%d" % (name, port)] = pd_counter_offset(port, index)
    return result


def time_fields(value):
    """Split a 96-bit time into (seconds, nanoseconds, 2^-16 ns)."""
    return value >> 48, (value >> 16) & 0xFFFFFFFF, value & 0xFFFF


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if strb & (1 << byte):
            mask |= 0xFF << (8 * byte)
    return mask


# -----------------------------------------------------------------------------
# Model
# -----------------------------------------------------------------------------
class RegsModel:
    def __init__(self):
        self.reset()

    def reset(self):
        self.regs = {offset: reset for offset, (_, reset) in RW.items()}
        self.counters = {offset: 0 for offset in counter_offsets().values()}
        self.latched = {offset: 0 for offset in self.counters}
        self.latch_time = 0
        self.irq_status = 0
        self.init_done = 0
        self.mode_sweep = 0
        self.ctrl_ignored = 0
        self.mode_changes = 0
        self.fifo = deque()
        self.phc_commands = []
        self.free_cells = 0
        self.fewest_free = 0
        self.captures = [deque() for _ in range(CAPTURE_INPUTS)]
        self.pd_status = [0] * RING_PORTS
        self.pd_delay = [0] * RING_PORTS
        self.pd_nrr = [0] * RING_PORTS
        self.pd_restarts = [0] * RING_PORTS

    # -- accesses ------------------------------------------------------------
    def write(self, address, data, strb=0xF):
        address &= 0xFFFC
        mask = strobe_mask(strb)
        for port in range(RING_PORTS):
            if address in PHY_LAT_OFFSETS[port]:
                self.pd_restarts[port] += 1
        if address == CTRL:
            self.write_ctrl(data, mask)
        elif address in RW:
            field_mask, _ = RW[address]
            old = self.regs[address]
            self.regs[address] = ((old & ~mask) | (data & mask)) & field_mask
        elif address == IRQ_STATUS:
            self.irq_status &= ~(data & mask & IRQ_MASK)
            if self.fifo:
                self.irq_status |= IRQ_TS_READY
            if any(self.captures):
                self.irq_status |= IRQ_CAP_READY
        elif address == PHC_CMD and strb & 1:
            self.phc_commands.append(data & 0x7)

    def write_ctrl(self, data, mask):
        """A mode change needs every enable clear before the write and a defined mode, or the write is ignored."""
        old = self.regs[CTRL]
        new = ((old & ~mask) | (data & mask)) & RW[CTRL][0]
        mode = (new & CTRL_MODE_MASK) >> CTRL_MODE_SHIFT
        changes = (new ^ old) & CTRL_MODE_MASK
        if mode >= MODES or (changes and old & CTRL_ENABLES):
            self.ctrl_ignored = 1
            self.irq_status |= IRQ_IGNORED
            return False
        self.ctrl_ignored = 0
        self.regs[CTRL] = new
        if changes:
            self.init_done = 0
            self.mode_sweep = 1
            self.mode_changes += 1
        return True

    def mode(self):
        return (self.regs[CTRL] & CTRL_MODE_MASK) >> CTRL_MODE_SHIFT

    def status(self):
        return (self.init_done | self.mode_sweep << 1 | self.ctrl_ignored << 2)

    def read(self, address):
        address &= 0xFFFC
        if address in RW:
            return self.regs[address]
        if address == ID:
            return 0x544D4852
        if address == VERSION:
            return VERSION_VALUE
        if address == STATUS:
            return self.status()
        if address == BUF_FREE:
            value = self.fewest_free << 16 | self.free_cells
            self.fewest_free = self.free_cells
            return value
        if address in PHC_LATCH:
            seconds, nanoseconds, fraction = time_fields(self.latch_time)
            return (seconds >> 32, seconds & 0xFFFFFFFF, nanoseconds, fraction)[PHC_LATCH.index(address)]
        if address == IRQ_STATUS:
            return self.irq_status
        if address == TS_COUNT:
            return len(self.fifo)
        if address in (TS_INFO, TS_SEC_HI, TS_SEC_LO, TS_NS, TS_FRAC):
            if not self.fifo:
                return 0
            port, tag, time = self.fifo[0]
            seconds, nanoseconds, fraction = time_fields(time)
            if address == TS_INFO:
                return (1 << 31) | (port << 8) | tag
            if address == TS_SEC_HI:
                return seconds >> 32
            if address == TS_SEC_LO:
                return seconds & 0xFFFFFFFF
            if address == TS_NS:
                return nanoseconds
            self.fifo.popleft()
            return fraction
        if 0x0260 <= address < 0x0260 + 0x20 * CAPTURE_INPUTS and (address - 0x0260) % 0x20 <= 0x10:
            index, field = (address - 0x0260) // 0x20, (address - 0x0260) % 0x20 // 4
            entries = self.captures[index]
            if field == 0:
                return (int(bool(entries)) << 31) | len(entries)
            if not entries:
                return 0
            seconds, nanoseconds, fraction = time_fields(entries[0])
            if field == 4:
                entries.popleft()
            return (0, seconds >> 32, seconds & 0xFFFFFFFF, nanoseconds, fraction)[field]
        for port in range(RING_PORTS):
            if address == pd_offset(port, 5):
                return self.pd_status[port]
            if address == pd_offset(port, 6):
                return self.pd_delay[port]
            if address == pd_offset(port, 7):
                return self.pd_nrr[port]
        if address in self.counters:
            value = self.counters[address]
            self.latched[address] = value >> 32
            return value & 0xFFFFFFFF
        if address - 4 in self.counters:
            return self.latched[address - 4] & 0xFFFF
        return 0

    # -- events --------------------------------------------------------------
    def count(self, offset, events=1):
        self.counters[offset] = (self.counters[offset] + events) & MASK48

    def set_init_done(self, value):
        if value and not self.init_done:
            self.irq_status |= IRQ_INIT
            self.free_cells = self.fewest_free = NCELL
            self.mode_sweep = 0
        self.init_done = value

    def take_cells(self, count):
        self.free_cells -= count
        self.fewest_free = min(self.fewest_free, self.free_cells)

    def return_cells(self, count):
        self.free_cells += count

    def evict(self):
        self.count(EVICT_OFFSET)
        self.irq_status |= IRQ_EVICT

    def tail_drop(self, egress, cls):
        self.count(drop_counter_offset(egress, cls))
        self.irq_status |= IRQ_TAIL_DROP

    def timestamp(self, port, request, tag, time):
        """A ring egress timestamp; only tagged requests enter the FIFO."""
        if not request:
            return
        if len(self.fifo) >= TS_DEPTH:
            self.irq_status |= IRQ_TS_OVERFLOW
            return
        self.fifo.append((port, tag, time))
        self.irq_status |= IRQ_TS_READY

    def latch(self, time):
        self.latch_time = time

    def capture(self, index, time):
        """An edge on capture input index; a full FIFO loses it."""
        if len(self.captures[index]) >= CAPTURE_DEPTH:
            self.capture_overflow(index)
            return
        self.captures[index].append(time)
        self.irq_status |= IRQ_CAP_READY

    def capture_overflow(self, index):
        self.count(evt_overflow_offset(index))
        self.irq_status |= IRQ_CAP_OVERFLOW

    def orphan(self, egress):
        self.count(orphan_offset(egress))
        self.irq_status |= IRQ_ORPHAN

    def replace(self, egress):
        self.count(replace_offset(egress))

    def pd_event(self, port, index):
        """Peer-delay counter index of ring port p; all but answered are faults."""
        self.count(pd_counter_offset(port, index))
        if PD_COUNTER_NAMES[index] != "PD_ANSWERED":
            self.irq_status |= IRQ_PD_FAULT[port]

    # -- configuration views -------------------------------------------------
    def own_mac(self):
        return (self.regs[0x0014] << 32) | self.regs[0x0010]

    def quantum(self, egress, cls):
        return self.regs[0x0080 + 0x20 * egress + 4 * cls]

    def queue(self, egress, cls):
        value = self.regs[0x0100 + 0x20 * egress + 4 * cls]
        return value & 0xFFF, value >> 16

    def host_addr(self, index):
        high = self.regs[0x0044 + 8 * index]
        return high >> 31, ((high & 0xFFFF) << 32) | self.regs[0x0040 + 8 * index]

    def defined_offsets(self):
        offsets = set(RW) | {ID, VERSION, STATUS, BUF_FREE, IRQ_STATUS, TS_COUNT, TS_INFO, TS_SEC_HI, TS_SEC_LO, TS_NS}
        offsets |= set(PHC_LATCH)
        offsets |= {evt_offset(index, field) for index in range(CAPTURE_INPUTS) for field in range(4)}
        offsets |= {pd_offset(port, field) for port in range(RING_PORTS) for field in (5, 6, 7)}
        for offset in self.counters:
            offsets |= {offset, offset + 4}
        return sorted(offsets)
