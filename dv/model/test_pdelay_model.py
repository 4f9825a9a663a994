# =============================================================================
# test_pdelay_model.py : hand-checked cases of the peer-delay arithmetic
# =============================================================================
import pdelay_model as pm
from pdelay_model import ONE, UNIT, Event, PdelayMessage, PortIdentity, Timestamp

OWN_MAC = bytes.fromhex("02AA00000001")
CLOCK = 0x0011_22FF_FE33_4455
PEER = PortIdentity(0x00AA_BBFF_FECC_DDEE, 1)


# -----------------------------------------------------------------------------
# Arithmetic
# -----------------------------------------------------------------------------
def test_equal_rates_give_one():
    assert pm.rate_quotient(1000 * UNIT, 1000 * UNIT) == ONE


def test_quotient_rounds_down():
    # 1,000,001 / 1,000,000 of 2^32 is 4,294,971,590.3
    assert pm.rate_quotient(1_000_001, 1_000_000) == 4_294_971_590


def test_quotient_needs_positive_spans():
    assert pm.rate_quotient(0, 5) is None
    assert pm.rate_quotient(5, -1) is None
    assert pm.rate_quotient(None, 5) is None


def test_ratio_bound_edges():
    assert pm.ratio_in_bound(ONE + 858_993)
    assert pm.ratio_in_bound(ONE - 858_993)
    assert not pm.ratio_in_bound(ONE + 858_994)
    assert not pm.ratio_in_bound(ONE - 858_994)


def test_delay_at_unit_ratio():
    # 1,000 ns round trip less 800 ns turnaround is 100 ns each way
    assert pm.delay_sample(1000 * UNIT, ONE, 800 * UNIT) == 100 * UNIT


def test_delay_halving_rounds_toward_minus_infinity():
    assert pm.delay_sample(3, ONE, 0) == 1
    assert pm.delay_sample(0, ONE, 3) == -2


def test_delay_scaled_by_ratio():
    # ratio 1 + 2^-10: 1,024 units become 1,025 before the turnaround is taken off
    assert pm.delay_sample(1024, ONE + (ONE >> 10), 1) == 512
    # a product that is not whole is floored: 1,000 x (1 + 2^-10) = 1,000.98
    assert pm.delay_sample(1000, ONE + (ONE >> 10), 0) == 500


def test_seconds_limit():
    assert pm.field_difference(Timestamp(227, 5), Timestamp(100, 0)) == (127 * 10**9 + 5) * UNIT
    assert pm.field_difference(Timestamp(228, 0), Timestamp(100, 0)) is None
    assert pm.field_difference(Timestamp(100, 0), Timestamp(228, 0)) is None


def test_filter_loads_then_moves():
    state = pm.filter_step(0, 100, 2, True)
    assert state == 100 << 16
    state = pm.filter_step(state, 200, 2, False)
    assert state == (100 << 16) + (100 << 16) // 4
    assert pm.register_of(state, 16) == 125


def test_filter_negative_step_floors():
    state = pm.filter_step(0, 1, 3, True)
    state = pm.filter_step(state, 0, 3, False)
    # 65,536 - 8,192
    assert state == 57_344
    state = pm.filter_step(5, 0, 1, False)
    # 5 + floor(-5 / 2) = 5 - 3
    assert state == 2


def test_filter_register_is_signed_32():
    state = pm.filter_step(0, -16 * UNIT, 0, True)
    assert pm.register_of(state, pm.DELAY_SHIFT) == 0xFFFFF000
    assert pm.register_of(state, pm.RATIO_SHIFT) == 0xFFF00000


def test_delay_register_in_eighth_bits():
    # 100.5 ns plus 2^-16 ns loads as 25,728 units of 2^-8 ns, the extra bit below the register
    state = pm.filter_step(0, int(100.5 * UNIT) + 1, 3, True)
    assert pm.register_of(state, pm.DELAY_SHIFT) == 25_728


def test_timestamp_units_round_trip():
    stamp = Timestamp(3, 999_999_999)
    assert Timestamp.from_units(stamp.units() + 0xFFFF) == stamp


# -----------------------------------------------------------------------------
# Messages
# -----------------------------------------------------------------------------
def test_message_layout():
    message = PdelayMessage(message_type=pm.PDELAY_RESP, sequence_id=0x1234, source=PortIdentity(CLOCK, 2),
                            domain=7, sdo=1, flags=pm.TWO_STEP_FLAG, correction=-2,
                            log_interval=0x7F, timestamp=Timestamp(0x0001_0000_0002, 5), requesting=PEER)
    data = message.pack()
    assert len(data) == 54
    assert data[0] == 0x13 and data[1] == 0x02 and data[2:4] == b"\x00\x36"
    assert data[4] == 7 and data[6:8] == b"\x02\x00"
    assert data[8:16] == b"\xff" * 7 + b"\xfe"
    assert data[20:30] == bytes.fromhex("001122FFFE3344550002")
    assert data[30:34] == bytes.fromhex("12340 57F".replace(" ", ""))
    assert data[34:44] == bytes.fromhex("00010000000200000005")
    assert PdelayMessage.unpack(data) == message
    frame = pm.pdelay_frame(OWN_MAC, message)
    assert len(frame) == pm.FRAME_LENGTH
    assert pm.parse_pdelay(frame) == message


# -----------------------------------------------------------------------------
# Port model
# -----------------------------------------------------------------------------
def peer_answer(model, sequence_id, correction=0, two_step=False, t2=None, t3=None, fu_correction=0):
    requesting = PortIdentity(CLOCK, model.port + 1)
    response = PdelayMessage(message_type=pm.PDELAY_RESP, sequence_id=sequence_id, source=PEER,
                             correction=0 if two_step else correction,
                             flags=pm.TWO_STEP_FLAG if two_step else 0, requesting=requesting,
                             timestamp=t2 if two_step else Timestamp())
    frames = [pm.pdelay_frame(bytes(6), response)]
    if two_step:
        follow_up = PdelayMessage(message_type=pm.PDELAY_RESP_FU, sequence_id=sequence_id, source=PEER,
                                  correction=fu_correction, requesting=requesting, timestamp=t3)
        frames.append(pm.pdelay_frame(bytes(6), follow_up))
    return frames


def our_request(model, sequence_id):
    message = PdelayMessage(message_type=pm.PDELAY_REQ, sequence_id=sequence_id,
                            source=PortIdentity(CLOCK, model.port + 1))
    return pm.pdelay_frame(OWN_MAC, message)


def setup_port(port=0, k=0):
    model = pm.PortModel(port, OWN_MAC)
    events = [Event(1, "write", offset=pm.CLOCK_ID_HI, value=CLOCK >> 32),
              Event(2, "write", offset=pm.CLOCK_ID_LO, value=CLOCK & 0xFFFFFFFF),
              Event(3, "write", offset=pm.register(pm.PD_CTRL, port), value=pm.CTRL_INITIATOR | k << 8)]
    return model, events


def test_one_step_exchanges_fill_the_delay_filter():
    model, events = setup_port(k=1)
    interval = 10_000
    for n in range(3):
        cycle = 100 + interval * n
        events.append(Event(cycle, "tx", data=our_request(model, n), stamp=cycle * 100))
        # 1,000 ns round trip, turnaround 800 ns then 700 ns, so samples 100 ns then 150 ns
        turnaround = (800 if n == 0 else 700) * UNIT
        events.append(Event(cycle + 50, "rx", data=peer_answer(model, n, turnaround)[0],
                            stamp=cycle * 100 + 1000 * UNIT))
    events.append(Event(100 + interval * 3, "tx", data=our_request(model, 3), stamp=0))
    model.run(events)
    assert not model.errors, model.errors
    assert model.status() & pm.STATUS_DELAY_VALID
    assert not model.status() & pm.STATUS_RATIO_VALID
    # 100, then 100 + 50 / 2, then 125 + 25 / 2
    assert model.delay_register() == int(137.5 * 256)
    assert model.counters == [0, 0, 0, 0, 1, 0]


def test_two_step_ratio_and_rate_corrected_delay():
    model, events = setup_port(k=0)
    t2 = [Timestamp(10, 0), Timestamp(10, 1_000_100)]
    # the neighbour's clock runs 100 ppm fast: 1,000,100 ns of its time in our 1,000,000 ns
    t3 = [Timestamp(10, 500), Timestamp(10, 1_000_100 + 500)]
    t1 = [0, 1_000_000 * UNIT]
    for n in range(2):
        events.append(Event(100 + 10_000 * n, "tx", data=our_request(model, n), stamp=t1[n]))
        frames = peer_answer(model, n, two_step=True, t2=t2[n], t3=t3[n])
        events.append(Event(150 + 10_000 * n, "rx", data=frames[0], stamp=t1[n] + 1000 * UNIT))
        events.append(Event(160 + 10_000 * n, "rx", data=frames[1], stamp=0))
    events.append(Event(100 + 20_000, "tx", data=our_request(model, 2), stamp=0))
    model.run(events)
    q = (1_000_100 * UNIT << 32) // (1_000_000 * UNIT)
    assert model.nrr_register() == q - ONE
    assert model.status() & pm.STATUS_RATIO_VALID
    # the second delay is taken with the unit ratio, because the first ratio enters with it
    assert model.delay_register() == 250 * 256


def test_lost_exchanges_restart_at_the_limit():
    model, events = setup_port()
    for n in range(4):
        events.append(Event(100 + 1000 * n, "tx", data=our_request(model, n), stamp=0))
    model.run(events)
    # three lost in a row restart once, on top of the enable's own restart
    assert model.counters[pm.LOST] == 3
    assert model.counters[pm.RESTART] == 2
    assert model.irq


def test_delay_bound_in_eighth_bits():
    model, events = setup_port()
    events.append(Event(4, "write", offset=pm.PD_MAX_DELAY, value=100 * 256))
    for n in range(3):
        events.append(Event(100 + 1000 * n, "tx", data=our_request(model, n), stamp=1000 * n * UNIT))
        # 200.5 ns round trip without turnaround: 100.25 ns, above the 100 ns bound
        turnaround = 0 if n == 0 else int(0.5 * UNIT)
        events.append(Event(150 + 1000 * n, "rx", data=peer_answer(model, n, turnaround)[0],
                            stamp=1000 * n * UNIT + int(200.5 * UNIT)))
    model.run(events)
    # the first sample is out and the second, exactly 100 ns, enters with the third request
    assert model.counters[pm.BOUND] == 1
    assert model.delay_register() == 100 * 256


def test_restart_discards_the_open_exchange():
    model, events = setup_port()
    events.append(Event(100, "tx", data=our_request(model, 0), stamp=0))
    events.append(Event(150, "rx", data=peer_answer(model, 0, 800 * UNIT)[0], stamp=1000 * UNIT))
    events.append(Event(500, "write", offset=pm.latency_register(pm.ASYM, 0), value=1))
    events.append(Event(1100, "tx", data=our_request(model, 1), stamp=0))
    model.run(events)
    assert model.counters[pm.RESTART] == 2
    assert model.counters[pm.LOST] == 0
    assert not model.status() & pm.STATUS_DELAY_VALID


def test_double_response_counts_once():
    model, events = setup_port()
    events.append(Event(100, "tx", data=our_request(model, 0), stamp=0))
    for offset in (10, 20, 30):
        events.append(Event(100 + offset, "rx", data=peer_answer(model, 0, 100)[0], stamp=300 * UNIT))
    events.append(Event(1100, "tx", data=our_request(model, 1), stamp=0))
    model.run(events)
    assert model.counters[pm.DOUBLE] == 1
    assert model.counters[pm.LOST] == 0
    assert not model.status() & pm.STATUS_DELAY_VALID


def test_foreign_identity_is_ignored():
    model, events = setup_port()
    events.append(Event(100, "tx", data=our_request(model, 0), stamp=0))
    frame = bytearray(peer_answer(model, 0, 100)[0])
    frame[14 + 44] ^= 1
    events.append(Event(150, "rx", data=bytes(frame), stamp=300 * UNIT))
    events.append(Event(1100, "tx", data=our_request(model, 1), stamp=0))
    model.run(events)
    assert model.counters[pm.LOST] == 1


def test_responder_answers_and_flags_busy():
    model = pm.PortModel(1, OWN_MAC)
    events = [Event(1, "write", offset=pm.register(pm.PD_CTRL, 1), value=pm.CTRL_RESPONDER | pm.CTRL_ONE_STEP)]
    request = PdelayMessage(message_type=pm.PDELAY_REQ, sequence_id=9, source=PEER, correction=3 * UNIT)
    events.append(Event(100, "rx", data=pm.pdelay_frame(bytes(6), request), stamp=1000, end=120))
    events.append(Event(110, "rx", data=pm.pdelay_frame(bytes(6), request), stamp=2000, end=130))
    answer = PdelayMessage(message_type=pm.PDELAY_RESP, sequence_id=9, source=PortIdentity(0, 2),
                           correction=3 * UNIT + 5000 - 1000, control=5, log_interval=0x7F, requesting=PEER)
    events.append(Event(200, "tx", data=pm.pdelay_frame(OWN_MAC, answer), stamp=5000, end=220))
    model.run(events)
    assert not model.errors, model.errors
    assert model.counters[pm.ANSWERED] == 1
    assert model.counters[pm.BUSY] == 1
    assert model.status() == 0


def test_restart_causes_in_one_cycle_count_once():
    model, events = setup_port()
    for n in range(2):
        events.append(Event(100 + 1000 * n, "tx", data=our_request(model, n), stamp=0))
    # the third lost exchange reaches the limit in the cycle of a latency write
    events.append(Event(2100, "write", offset=pm.latency_register(pm.PHY_RX_LAT, 0), value=1))
    events.append(Event(2100, "tx", data=our_request(model, 2), stamp=0))
    model.run(events)
    assert model.counters[pm.RESTART] == 2


def test_latency_write_restarts_with_the_initiator_disabled():
    model = pm.PortModel(0, OWN_MAC)
    model.run([Event(5, "write", offset=pm.latency_register(pm.PHY_TX_LAT, 0), value=7)])
    assert model.counters[pm.RESTART] == 1


def test_abandonment_runs_from_the_request_end():
    model = pm.PortModel(0, OWN_MAC)
    events = [Event(1, "write", offset=pm.register(pm.PD_CTRL, 0), value=pm.CTRL_RESPONDER)]
    request = PdelayMessage(message_type=pm.PDELAY_REQ, sequence_id=4, source=PEER)
    events.append(Event(100, "rx", data=pm.pdelay_frame(bytes(6), request), stamp=1000, end=100))
    response = PdelayMessage(message_type=pm.PDELAY_RESP, sequence_id=4, source=PortIdentity(0, 1),
                             flags=pm.TWO_STEP_FLAG, control=5, log_interval=0x7F, requesting=PEER)
    # the response leaves at once and its follow-up never does
    events.append(Event(200, "tx", data=pm.pdelay_frame(OWN_MAC, response), stamp=5000, end=220))
    events.append(Event(100 + pm.ABANDON_CYCLES + 1, "snapshot", tag="late"))
    model.run(events)
    assert model.counters[pm.BUSY] == 1
    assert model.snapshots["late"]["PD_STATUS"] == 0


def test_sums_outside_64_bits_are_out_of_bound():
    assert pm.checked_sum(1 << 62, 1 << 62) is None
    assert pm.checked_sum(-(1 << 63), -1) is None
    assert pm.checked_sum((1 << 63) - 2, 1, -5) == (1 << 63) - 6
    model, events = setup_port()
    events.append(Event(100, "tx", data=our_request(model, 0), stamp=0))
    frames = peer_answer(model, 0, two_step=True, t2=Timestamp(10, 0), t3=Timestamp(10, 500),
                         fu_correction=(1 << 63) - 1)
    events.append(Event(150, "rx", data=frames[0], stamp=1000 * UNIT))
    events.append(Event(160, "rx", data=frames[1], stamp=0))
    model.run(events)
    assert model.counters[pm.BOUND] == 1


def test_round_trip_above_two_to_the_62_is_out_of_bound():
    model, events = setup_port()
    events.append(Event(100, "tx", data=our_request(model, 0), stamp=0))
    events.append(Event(150, "rx", data=peer_answer(model, 0, 0)[0], stamp=(1 << 62) + 1))
    model.run(events)
    assert model.counters[pm.BOUND] == 1



def setup_enabled_port(interval=1000):
    """Ring A enabled in CTRL, then its initiator every `interval` cycles from cycle 3."""
    model = pm.PortModel(0, OWN_MAC)
    events = [Event(0, "write", offset=pm.CTRL, value=0x0F),
              Event(1, "write", offset=pm.CLOCK_ID_HI, value=CLOCK >> 32),
              Event(1, "write", offset=pm.CLOCK_ID_LO, value=CLOCK & 0xFFFFFFFF),
              Event(2, "write", offset=pm.register(pm.PD_INTERVAL, 0), value=interval),
              Event(3, "write", offset=pm.register(pm.PD_CTRL, 0), value=pm.CTRL_INITIATOR)]
    return model, events


def test_requests_due_while_the_port_is_disabled_are_lost():
    """Requests that fall due with the ring port off in CTRL are not sent, but each ends the open
    exchange and takes a sequenceId."""
    model, events = setup_enabled_port()
    events.append(Event(1003, "tx", data=our_request(model, 0), stamp=0))
    events.append(Event(1050, "rx", data=peer_answer(model, 0, 800 * UNIT)[0], stamp=1000 * UNIT))
    # off from before the second request to after the third, the mode changed on the way
    events.append(Event(1500, "write", offset=pm.CTRL, value=0x00))
    events.append(Event(1510, "write", offset=pm.CTRL, value=0x20))
    events.append(Event(3500, "write", offset=pm.CTRL, value=0x2F))
    events.append(Event(4003, "tx", data=our_request(model, 3), stamp=0))
    model.run(events)
    assert not model.errors, model.errors
    assert model.unsent == [2003, 3003]
    # the first exchange enters at the second request, the next two are lost
    assert model.delay_valid and model.counters[pm.LOST] == 2
    assert model.schedule_errors([1003, 4003], 4100) == []


def test_loss_limit_reached_while_the_port_is_disabled():
    model, events = setup_enabled_port()
    events.append(Event(500, "write", offset=pm.CTRL, value=0x00))
    events.append(Event(4500, "write", offset=pm.CTRL, value=0x0F))
    events.append(Event(5003, "tx", data=our_request(model, 4), stamp=0))
    model.run(events)
    assert not model.errors, model.errors
    assert model.unsent == [1003, 2003, 3003, 4003]
    # lost at 2003, 3003 and 4003, the limit of 3 restarts, and lost again at 5003
    assert model.counters[pm.LOST] == 4 and model.counters[pm.RESTART] == 2
