# =============================================================================
# test_phc_timeline.py : PHC timeline against the cycle model
# =============================================================================
import phc_model as pm

RESET = 100
STOP = 3000


def bus_units(shown):
    value = shown[0]
    seconds, nanoseconds, fraction = value >> 48, value >> 16 & 0xFFFFFFFF, value & 0xFFFF
    return ((seconds * pm.NS_PER_SEC + nanoseconds) << 16) | fraction


def run_unit(commands):
    """time_bus of the unit from its first cycle after reset, commands keyed by the cycle presented."""
    unit = pm.PhcModel()
    addend = pm.NOMINAL_ADDEND
    shown = {}
    for cycle in range(RESET, STOP):
        set_req = step_req = None
        for kind, value in commands.get(cycle, ()):
            if kind == "set":
                set_req = value
            elif kind == "step":
                step_req = value
            else:
                addend = value
        shown[cycle] = bus_units(unit.cycle(addend, set_req, step_req))
    return shown


def test_count_from_reset():
    timeline = pm.PhcTimeline()
    timeline.reset(RESET)
    shown = run_unit({})
    for cycle in range(RESET, STOP):
        low, high = timeline.window(cycle)
        assert low == high
        assert low >> 16 == shown[cycle], cycle


def test_set_and_step_from_the_response():
    timeline = pm.PhcTimeline()
    timeline.reset(RESET)
    timeline.write(400, pm.PHC_SEC_HI, 0x1)
    timeline.write(410, pm.PHC_SEC_LO, 0x23456789)
    timeline.write(420, pm.PHC_NS, 999_999_000)
    timeline.write(500, pm.PHC_CMD, 1)
    timeline.write(900, pm.PHC_SEC_LO, (-3) & 0xFFFFFFFF)
    timeline.write(910, pm.PHC_NS, 999_999_500)
    timeline.write(1000, pm.PHC_CMD, 2)
    shown = run_unit({500: [("set", (0x1_2345_6789, 999_999_000))], 1000: [("step", (-3, 999_999_500))]})
    assert shown[504] >> 16 == (0x1_2345_6789 * pm.NS_PER_SEC + 999_999_000)
    for cycle in range(RESET, STOP):
        low, high = timeline.window(cycle)
        assert low == high and low >> 16 == shown[cycle], cycle


def test_addend_inside_its_window():
    timeline = pm.PhcTimeline()
    timeline.reset(RESET)
    trimmed = pm.NOMINAL_ADDEND + 12345678
    timeline.write(600, pm.PHC_ADDEND_FRAC, trimmed & pm.M32)
    # an addend presented to the unit in cycle c first counts between the bus values of c + 3 and c + 4
    for delay in range(pm.ADDEND_WINDOW + 1):
        shown = run_unit({600 + delay - pm.BUS_DELAY: [("addend", trimmed)]})
        for cycle in range(RESET, STOP):
            low, high = timeline.window(cycle)
            assert low >> 16 <= shown[cycle] <= high >> 16, (delay, cycle)


def test_servo_leaves_time_unmodelled():
    timeline = pm.PhcTimeline()
    timeline.reset(RESET)
    timeline.write(700, pm.SERVO_CTRL, 1)
    assert timeline.window(699) is not None
    assert timeline.window(701) is None
    timeline.reset(2000)
    assert timeline.window(2010) is not None


def test_latency_near_a_write():
    timeline = pm.PhcTimeline()
    timeline.reset(RESET)
    timeline.write(800, pm.PHY_RX_LAT[1], 0x58000)
    assert timeline.latencies(pm.PHY_RX_LAT[1], 790) == [0]
    assert timeline.latencies(pm.PHY_RX_LAT[1], 802) == [0, 0x58000]
    assert timeline.latencies(pm.PHY_RX_LAT[1], 810) == [0x58000]
    low, high = timeline.stamp(810, 3, 1)
    assert low == high == (timeline.window(810)[0] >> 16) + pm.LANE_OFFSET[3] - 0x58000
