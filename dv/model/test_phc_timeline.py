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


def test_addend_from_the_fourth_cycle():
    timeline = pm.PhcTimeline()
    timeline.reset(RESET)
    trimmed = pm.NOMINAL_ADDEND + 12345678
    timeline.write(600, pm.PHC_ADDEND_FRAC, trimmed & pm.M32)

    # an addend presented to the unit in cycle c first counts between the bus values of c + 3 and c + 4
    shown = run_unit({600 + pm.ADDEND_DELAY - pm.BUS_DELAY: [("addend", trimmed)]})
    for cycle in range(RESET, STOP):
        low, high = timeline.window(cycle)
        assert low == high and low >> 16 == shown[cycle], cycle
    assert timeline.window(605)[0] - timeline.window(604)[0] == trimmed
    assert timeline.window(604)[0] - timeline.window(603)[0] == pm.NOMINAL_ADDEND

    # one cycle early or late is told apart
    for delay in (pm.ADDEND_DELAY - 1, pm.ADDEND_DELAY + 1):
        other = run_unit({600 + delay - pm.BUS_DELAY: [("addend", trimmed)]})
        assert any(timeline.window(c)[0] >> 16 != other[c] for c in range(RESET, STOP)), delay


def test_addend_registers_apply_separately():
    timeline = pm.PhcTimeline()
    timeline.reset(RESET)
    timeline.write(600, pm.PHC_ADDEND_NS, 4)
    timeline.write(640, pm.PHC_ADDEND_FRAC, 0x80000000)
    high_only = 4 << 32 | pm.NOMINAL_ADDEND & pm.M32
    both = 4 << 32 | 0x80000000
    shown = run_unit({601: [("addend", high_only)], 641: [("addend", both)]})
    for cycle in range(RESET, STOP):
        assert timeline.window(cycle)[0] >> 16 == shown[cycle], cycle
    assert timeline.window(606)[0] - timeline.window(605)[0] == high_only
    assert timeline.window(646)[0] - timeline.window(645)[0] == both


def test_servo_leaves_time_unmodelled():
    timeline = pm.PhcTimeline()
    timeline.reset(RESET)
    timeline.write(700, pm.SERVO_CTRL, 1)
    assert timeline.window(699) is not None
    assert timeline.window(701) is None
    timeline.reset(2000)
    assert timeline.window(2010) is not None


def test_latency_from_the_start_before_the_response():
    timeline = pm.PhcTimeline()
    timeline.reset(RESET)
    timeline.write(800, pm.PHY_RX_LAT[1], 0x58000)
    assert timeline.latency(pm.PHY_RX_LAT[1], 798) == 0
    assert timeline.latency(pm.PHY_RX_LAT[1], 799) == 0x58000
    assert timeline.latency(pm.PHY_RX_LAT[1], 800) == 0x58000
    assert timeline.latency(pm.PHY_RX_LAT[0], 900) == 0

    # Start in lane 0 of cycle s puts the SFD in lane 3 of cycle s + 1
    for start, latency in ((798, 0), (799, 0x58000), (800, 0x58000)):
        time = timeline.window(start + 1)[0] >> 16
        assert timeline.stamp(start + 1, 3, 1) == (time + pm.LANE_OFFSET[3] - latency,) * 2, start


def test_transmit_latency_and_reset():
    timeline = pm.PhcTimeline()
    timeline.reset(RESET)
    timeline.write(500, pm.PHY_TX_LAT[0], 0x40000)
    time = timeline.window(500)[0] >> 16
    assert timeline.stamp(500, 3, 0, transmit=True)[0] == time + pm.LANE_OFFSET[3] + 0x40000
    time = timeline.window(499)[0] >> 16
    assert timeline.stamp(499, 3, 0, transmit=True)[0] == time + pm.LANE_OFFSET[3]
    timeline.reset(1000)
    assert timeline.latency(pm.PHY_TX_LAT[0], 1200) == 0
