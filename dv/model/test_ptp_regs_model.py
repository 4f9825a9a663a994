# =============================================================================
# test_ptp_regs_model.py : self-tests of the release-2 register and PPS models
# =============================================================================
import pytest

import ptp_regs_model as pr
import regs_model as rm
from ptp_regs_model import NOMINAL_ADDEND, PpsModel, PtpRegsModel

NS = 10**9


def first_cycle_at(start, start_units, addend, target_units):
    """First cycle whose time, counted from start, is at or past target (all in 2^-32 ns)."""
    cycles = -(-(target_units - start_units) // addend)
    return start + cycles


# -----------------------------------------------------------------------------
# Registers
# -----------------------------------------------------------------------------
def test_reset_values_and_version():
    model = PtpRegsModel()
    assert model.read(0x0004) == 0x00030000
    assert model.read(0x0000) == 0x544D4852
    assert model.read(0x0248) == 0x01DCD650
    assert model.read(0x0404) == 0x00001388
    assert model.read(0x0504) == 0x12A05F20 and model.read(0x0544) == 0x12A05F20
    assert model.read(0x0508) == 0x00EA6000 and model.read(0x0548) == 0x00EA6000
    assert model.read(0x050C) == 0xFFFFF000 and model.read(0x054C) == 0xFFFFF000
    assert model.read(0x0510) == 3 and model.read(0x0550) == 3
    assert model.read(0x0230) == 3 and model.read(0x0234) == 0x33333333


def test_writable_masks():
    model = PtpRegsModel()
    for offset, mask in ((0x0240, 0x3), (0x0244, 0x1), (0x0248, 0x0FFFFFFF), (0x0258, 0x00FF0FFF),
                         (0x0304, 0x7FFF), (0x0400, 0x1), (0x0404, 0xFFFF), (0x0500, 0xF07),
                         (0x0540, 0xF07), (0x0188, 0xFFFFFFFF), (0x0198, 0xFFFFFFFF)):
        model.write(offset, 0xFFFFFFFF)
        assert model.read(offset) == mask, hex(offset)
        model.write(offset, 0)
        assert model.read(offset) == 0


def test_strobes_and_read_only():
    model = PtpRegsModel()
    model.write(0x0248, 0xAABBCCDD, strb=0b0010)
    assert model.read(0x0248) == 0x01DCCC50
    for offset in (0x0004, 0x0260, 0x0270, 0x0514, 0x0518, 0x1640, 0x1700, 0x1610):
        model.write(offset, 0xFFFFFFFF)
        assert model.read(offset) == (0x00030000 if offset == 4 else 0)


def test_new_counters_latch_high_half():
    model = PtpRegsModel()
    offsets = pr.ptp_counter_offsets()
    assert len(offsets) == 2 * 2 + 3 + 2 * 6 + 14 + 6
    assert len(set(offsets.values())) == len(offsets)
    for name, offset in offsets.items():
        model.count(offset, (5 << 32) | 7)
        assert model.read(offset) == 7
        model.count(offset, 1 << 32)
        assert model.read(offset + 4) == 5, name
        assert model.read(offset) == 7
        assert model.read(offset + 4) == 6


def test_release_three_reset_values():
    model = PtpRegsModel()
    expected = {0x002C: 0x10, 0x0030: 8, 0x0800: 0, 0x0828: 0x000F4240, 0x082C: 0x64, 0x0830: 0x3E8,
                0x0834: 0x3E8, 0x0838: 4, 0x083C: 3, 0x0840: 0x0004C4B4, 0x0844: 0x1BF08EB0,
                0x0848: 0x045D964B, 0x0850: 0x12A05F20, 0x0880: 3, 0x0884: 0x33333333, 0x0890: 0,
                0x0900: 0, 0x0904: 0x2540BE40, 0x0908: 0x00098968, 0x090C: 0x7530, 0x0910: 0x0BB8,
                0x0914: 0x00010000, 0x0918: 0, 0x091C: 0, 0x0934: 0, 0x1868: 0, 0x18A8: 0}
    for offset, value in expected.items():
        assert model.read(offset) == value, hex(offset)
    for offset in (0x1068, 0x1070, 0x11F0, 0x1868, 0x18A8):
        assert offset in model.defined_offsets()
    for offset in (0x0034, 0x080C, 0x0854, 0x0858, 0x0894, 0x0938, 0x1870, 0x18B0):
        assert offset not in model.defined_offsets()


def test_release_three_masks():
    model = PtpRegsModel()
    for offset, mask in ((0x002C, 0x73), (0x0030, 0xFFFF), (0x0800, 0xF), (0x0820, 0x3FFFFF),
                         (0x0828, 0x3FFFFFFF), (0x0838, 0xFF), (0x0900, 0xFF07), (0x0908, 0xFFFFFF),
                         (0x090C, 0x7FFF), (0x0910, 0x7FFF), (0x0914, 0xFFFFFF), (0x0918, 0xFF)):
        model.write(offset, 0xFFFFFFFF)
        assert model.read(offset) == mask, hex(offset)


def test_miss_limit_least_two():
    model = PtpRegsModel()
    for value, seen in ((0, 2), (1, 2), (2, 2), (3, 3), (0xFF, 0xFF), (0x101, 2)):
        model.write(pr.MISS_LIMIT, value)
        assert model.read(pr.MISS_LIMIT) == seen


def test_ctrl_mode_rule():
    model = PtpRegsModel()
    model.set_init_done(1)
    model.write(rm.IRQ_STATUS, 0x7FFF)
    model.write(rm.CTRL, 0x2F)
    assert model.read(rm.CTRL) == 0x2F and model.read(rm.STATUS) == 0b010
    model.set_init_done(1)
    assert model.read(rm.STATUS) == 0b001 and model.read(rm.IRQ_STATUS) == rm.IRQ_INIT
    model.write(rm.CTRL, 0x3F)
    assert model.read(rm.CTRL) == 0x2F and model.read(rm.STATUS) == 0b101
    assert model.read(rm.IRQ_STATUS) & rm.IRQ_IGNORED
    model.write(rm.CTRL, 0x20)
    assert model.read(rm.CTRL) == 0x20 and model.read(rm.STATUS) == 0b001
    for mode in (5, 6, 7):
        model.write(rm.CTRL, mode << 4)
        assert model.read(rm.CTRL) == 0x20 and model.read(rm.STATUS) == 0b101
    model.write(rm.CTRL, 0x1F, strb=0b0010)
    assert model.read(rm.CTRL) == 0x20 and model.read(rm.STATUS) == 0b001
    model.write(rm.CTRL, 0x40)
    assert model.read(rm.CTRL) == 0x40 and model.read(rm.STATUS) == 0b010 and model.mode() == 4


def test_clock_writes_while_servo_runs():
    model = PtpRegsModel()
    model.write(0x0240, 2)
    model.write(0x0230, 4)
    assert model.read(0x0240) == 2 and model.read(pr.SERVO_ADDEND_HI) == 4
    model.write(pr.SERVO_CTRL, 1)
    assert model.read(0x0240) == 0 and model.read(pr.SERVO_STATE) == 0
    for offset, value in ((0x0240, 1), (0x0230, 7), (0x0234, 5)):
        model.write(offset, value)
        assert model.read(rm.IRQ_STATUS) & pr.IRQ_IGNORED
        model.write(rm.IRQ_STATUS, pr.IRQ_IGNORED)
    assert model.read(0x0230) == 4 and model.read(0x0234) == 0x33333333
    model.write(rm.PHC_CMD, 0x5)
    assert model.phc_commands == [0x4] and model.read(rm.IRQ_STATUS) & pr.IRQ_IGNORED
    model.write(rm.PHC_CMD, 0x2)
    assert model.phc_commands == [0x4]
    model.servo_state = pr.SERVO_HOLDOVER
    assert model.read(0x0240) == 2
    model.write(pr.SERVO_CTRL, 0)
    assert model.read(pr.SERVO_STATE) == 0 and model.read(0x0240) == 2
    model.write(rm.PHC_CMD, 0x1)
    assert model.phc_commands == [0x4, 0x1]


def test_irq_new_bits_w1c():
    model = PtpRegsModel()
    model.write(0x0304, 0x7FFF)
    for bit in (6, 7, 8, 9, 10, 11, 12, 13, 14):
        model.irq_status |= 1 << bit
        assert model.irq()
        model.write(0x0300, 1 << bit)
        assert not model.read(0x0300) >> bit & 1
    model.irq_status |= 0x3C0
    model.write(0x0300, 1 << 7)
    assert model.read(0x0300) == 0x340


def test_capture_bit_is_a_level():
    model = PtpRegsModel()
    model.capture(1, 0x1234)
    assert model.read(0x0300) & pr.IRQ_CAPTURE_READY
    model.write(0x0300, pr.IRQ_CAPTURE_READY)
    assert model.read(0x0300) & pr.IRQ_CAPTURE_READY
    assert model.read(pr.evt_offset(1, 4)) == 0x1234
    assert model.read(0x0300) & pr.IRQ_CAPTURE_READY
    model.write(0x0300, pr.IRQ_CAPTURE_READY)
    assert not model.read(0x0300) & pr.IRQ_CAPTURE_READY


# -----------------------------------------------------------------------------
# Capture FIFOs
# -----------------------------------------------------------------------------
def test_capture_fifo_read_rule():
    model = PtpRegsModel()
    times = [((7 + n) << 48) | ((999_000_000 + n) << 16) | (0x100 + n) for n in range(6)]
    for time in times:
        model.capture(2, time)
    assert model.read(pr.evt_offset(2, 0)) == (1 << 31) | 4
    assert model.read(pr.evt_ovf_offset(2)) == 2
    assert model.read(0x0300) & pr.IRQ_CAPTURE_OVERFLOW
    assert model.read(pr.evt_offset(0, 0)) == 0

    # fields of one entry in any order, the FRAC read last pops
    for n in range(4):
        assert model.read(pr.evt_offset(2, 3)) == 999_000_000 + n
        assert model.read(pr.evt_offset(2, 2)) == 7 + n
        assert model.read(pr.evt_offset(2, 1)) == 0
        assert model.read(pr.evt_offset(2, 3)) == 999_000_000 + n
        assert model.read(pr.evt_offset(2, 4)) == 0x100 + n
    assert model.read(pr.evt_offset(2, 0)) == 0
    assert model.read(pr.evt_offset(2, 4)) == 0
    assert model.read(pr.evt_offset(2, 0)) == 0


def test_capture_inputs_independent():
    model = PtpRegsModel()
    model.capture(0, 1 << 16)
    model.capture(1, 2 << 16)
    model.capture(0, 3 << 16)
    assert model.read(pr.evt_offset(1, 3)) == 2
    assert model.read(pr.evt_offset(0, 4)) == 0
    assert model.read(pr.evt_offset(1, 0)) == (1 << 31) | 1
    assert model.read(pr.evt_offset(0, 3)) == 3


def test_header_names_cover_map():
    names = pr.header_names()
    offsets = [offset for _, offset in names]
    assert len(offsets) == len(set(offsets))
    model = PtpRegsModel()
    assert set(offsets) == set(model.defined_offsets()) | {rm.PHC_CMD}


# -----------------------------------------------------------------------------
# PPS output
# -----------------------------------------------------------------------------
def gate_open(cycle):
    return [("ctrl", 1), ("state", 1), ("width", 5)]


@pytest.mark.parametrize("first", [0, 1])
def test_first_edge_at_counted_second(first):
    set_cycle = 100
    events = {10: gate_open(10), set_cycle: [("set", 5, NS - 32)]}
    model = PpsModel(first=first)
    model.run(0, 200, events)
    start_units = (5 * NS + NS - 32) << 32
    if first:
        start_units += NOMINAL_ADDEND
    edge = first_cycle_at(set_cycle, start_units, NOMINAL_ADDEND, 6 * NS << 32)
    assert edge == 111 - first
    assert model.rising_edges() == [edge]
    assert [model.levels[c] for c in range(edge - 1, edge + 6)] == [0, 1, 1, 1, 1, 1, 0]


def test_trimmed_addend():
    addend = NOMINAL_ADDEND + 50 * NOMINAL_ADDEND // 10**6
    events = {0: [("addend", addend)] + gate_open(0), 20: [("set", 1, NS - 3000)]}
    model = PpsModel()
    model.run(0, 2000, events)
    edge = first_cycle_at(20, (1 * NS + NS - 3000) << 32, addend, 2 * NS << 32)
    assert model.rising_edges() == [edge]


def test_set_and_step_make_no_edge():
    # set across a second, then a step forward over a second
    events = {0: gate_open(0), 10: [("set", 3, NS - 10)], 20: [("set", 9, 5)],
              40: [("step", 2, NS - 20)]}
    model = PpsModel()
    model.run(0, 80, events)
    edges = model.rising_edges()
    assert 20 not in edges and 40 not in edges
    assert edges == [first_cycle_at(10, (4 * NS - 10) << 32, NOMINAL_ADDEND, 4 * NS << 32)]
    assert [model.time_at(c) >> 48 for c in (39, 40)] == [9, 12]


def test_step_back_then_counted_second():
    events = {0: gate_open(0), 10: [("set", 8, NS - 400)], 30: [("step", -1, 0)]}
    model = PpsModel()
    model.run(0, 400, events)
    seconds = [model.time_at(c) >> 48 for c in (29, 30)]
    assert seconds == [8, 7]
    edge = first_cycle_at(10, (9 * NS - 400) << 32, NOMINAL_ADDEND, 9 * NS << 32)
    assert model.rising_edges() == [edge]
    assert model.time_at(edge) >> 48 == 8


def test_second_in_set_cycle_makes_no_edge():
    # the time would count into the second in cycle 12 and the set lands there
    events = {0: gate_open(0), 10: [("set", 4, NS - 5)], 12: [("set", 5, 1)]}
    model = PpsModel()
    model.run(0, 40, events)
    assert model.rising_edges() == []


def test_restart_while_high():
    events = {0: [("ctrl", 1), ("state", 2), ("width", 20)], 5: [("set", 1, NS - 10)],
              12: [("set", 2, NS - 10)]}
    model = PpsModel()
    model.run(0, 60, events)
    high = [c for c in range(60) if model.levels[c]]
    assert high == list(range(9, 16 + 20))


def test_gate_and_width_zero():
    for gate in ([("ctrl", 0), ("state", 1), ("width", 5)], [("ctrl", 1), ("state", 0), ("width", 5)],
                 [("ctrl", 1), ("state", 3), ("width", 5)], [("ctrl", 1), ("state", 1), ("width", 0)]):
        model = PpsModel()
        model.run(0, 40, {0: gate, 5: [("set", 1, NS - 10)]})
        assert model.rising_edges() == []


def test_gate_closed_mid_pulse_completes():
    events = {0: gate_open(0) + [("width", 10)], 5: [("set", 1, NS - 10)], 12: [("ctrl", 0)]}
    model = PpsModel()
    model.run(0, 40, events)
    assert [c for c in range(40) if model.levels[c]] == list(range(9, 19))


def test_reset_ends_pulse():
    events = {0: gate_open(0) + [("width", 10)], 5: [("set", 1, NS - 10)], 12: [("reset", 1)],
              20: [("reset", 0)]}
    model = PpsModel()
    model.run(0, 40, events)
    assert [c for c in range(40) if model.levels[c]] == [9, 10, 11]


def test_time_held_at_zero_through_reset():
    events = {0: gate_open(0), 5: [("set", 1, NS - 10)], 12: [("reset", 1)], 60: [("reset", 0)]}
    model = PpsModel()
    model.run(0, 80, events)
    one = (NOMINAL_ADDEND >> 32) << 16 | (NOMINAL_ADDEND & 0xFFFFFFFF) >> 16
    assert model.time_at(11) >> 48 == 2
    assert [model.time_at(c) for c in range(12, 63)] == [0] * 51
    assert model.time_at(63) == one
    assert model.time_at(64) == 2 * one or model.time_at(64) == 2 * one + 1
    assert model.rising_edges() == [9]
    assert not any(model.levels[c] for c in range(12, 80))
