# =============================================================================
# bench_selfcheck.py : peer-delay bench checks without the simulator
# =============================================================================
"""Run with pytest. The model's frames go through tshark, and a hand-made run
goes through the bench's replay, once as the model has it and once with each
seeded fault, which must be reported."""

import os
import sys
from types import SimpleNamespace

import pytest

here = os.path.dirname(__file__)
sys.path[:0] = [here, os.path.join(here, "..", "..", "model"), os.path.join(here, "..", "..", "lib")]

import hsr_frames as hf  # noqa: E402
import node_model as nm  # noqa: E402
import pdelay_bench as pb  # noqa: E402
import pdelay_model as pm  # noqa: E402
from pdelay_model import UNIT, PdelayMessage, PortIdentity, Timestamp  # noqa: E402

OWN_MAC = bytes.fromhex("02AA00000001")
PEER = PortIdentity(0x0011_22FF_FE33_4400, 1)
OURS = PortIdentity(pb.CLOCK_ID, 1)


# -----------------------------------------------------------------------------
# Dissector
# -----------------------------------------------------------------------------
def sample_messages():
    base = dict(source=OURS, domain=5, sdo=1)
    return [
        PdelayMessage(message_type=pm.PDELAY_REQ, sequence_id=7, log_interval=0xFD, **base),
        PdelayMessage(message_type=pm.PDELAY_REQ, sequence_id=8, source=OURS, domain=0, sdo=0, log_interval=2),
        PdelayMessage(message_type=pm.PDELAY_RESP, sequence_id=0xFFFE, correction=-3 * UNIT - 5,
                      log_interval=0x7F, requesting=PEER, **base),
        PdelayMessage(message_type=pm.PDELAY_RESP, sequence_id=9, flags=pm.TWO_STEP_FLAG, log_interval=0x7F,
                      timestamp=Timestamp(0x0001_2345_6789, 999_999_999), requesting=PEER, **base),
        PdelayMessage(message_type=pm.PDELAY_RESP_FU, sequence_id=9, correction=0x1234 + 0xFFFF,
                      log_interval=0x7F, timestamp=Timestamp(1_000, 17), requesting=PEER, **base),
    ]


def test_model_frames_decode_as_meant(tmp_path):
    messages = sample_messages()
    frames = [pm.pdelay_frame(OWN_MAC, message) for message in messages]
    rows = hf.tshark_fields(frames, pb.PDELAY_FIELDS, str(tmp_path))
    errors = []
    for data, row, message in zip(frames, rows, messages):
        errors += pb.decoded_mismatches(data, row, message, OWN_MAC)
    assert not errors, errors


@pytest.mark.parametrize("field", ["sequence_id", "correction", "requesting", "timestamp"])
def test_dissector_check_can_fail(tmp_path, field):
    message = sample_messages()[2]
    wrong = PdelayMessage(**{name: getattr(message, name) for name in message.__dataclass_fields__})
    setattr(wrong, field, {"sequence_id": 10, "correction": UNIT << 1, "requesting": OURS,
                           "timestamp": Timestamp(5, 5)}[field])
    frame = pm.pdelay_frame(OWN_MAC, wrong)
    row = hf.tshark_fields([frame], pb.PDELAY_FIELDS, str(tmp_path))[0]
    assert pb.decoded_mismatches(frame, row, message, OWN_MAC)


# -----------------------------------------------------------------------------
# Replay through the bench
# -----------------------------------------------------------------------------
class Frame(SimpleNamespace):
    pass


def host_copy(record):
    return SimpleNamespace(ingress_port=0, kind=nm.KIND_PDELAY, timestamp=0, data=record.wire[:-4])


def hand_run(interval=2000, cable_ns=150):
    """One port: the initiator enabled at cycle 100, four one-step exchanges answered at once."""
    bench = pb.PdelayBench.__new__(pb.PdelayBench)
    bench.clock = pm.FreeClock(pb.ADDEND_NS, pb.ADDEND_FRAC)
    bench.peers = {}
    bench.reads = []
    bench.models = None
    received = []
    sent = []
    writes = [(9, nm.REG["CTRL"], nm.CTRL_ALL, 0xF), (10, pm.CLOCK_ID_HI, pb.CLOCK_ID >> 32, 0xF), (12, pm.CLOCK_ID_LO, pb.CLOCK_ID & pm.MASK32, 0xF),
              (14, pm.PTP_CFG, pb.PTP_CFG_VALUE, 0xF), (16, pm.register(pm.PD_INTERVAL, 0), interval, 0xF),
              (100, pm.register(pm.PD_CTRL, 0), pm.CTRL_INITIATOR | 2 << 8, 0xF)]
    for n in range(4):
        start = 100 + (n + 1) * interval + 5
        request = PdelayMessage(message_type=pm.PDELAY_REQ, sequence_id=n, source=OURS, domain=5, sdo=1,
                                log_interval=0xFD)
        received.append(Frame(start=start, end=start + 19, bad=False, fcs_good=True,
                              data=pm.pdelay_frame(OWN_MAC, request)))
        # the answer comes 80 cycles later with a turnaround that leaves exactly the cable each way
        back = start + 80
        round_trip = bench.clock.tx(back + 1, 0) - bench.clock.tx(start + 1, 0)
        answer = PdelayMessage(message_type=pm.PDELAY_RESP, sequence_id=n, source=PEER, log_interval=0x7F,
                               correction=round_trip - 2 * cable_ns * UNIT, requesting=OURS)
        data = pm.pdelay_frame(bytes.fromhex("02CC00000A01"), answer)
        wire = data + nm.fcs_bytes(data)
        sent.append(Frame(start=back, end=back + 19, sent=True, wire=wire))
    ring = SimpleNamespace(received=received, sent=sent, collect=lambda: received)
    host = SimpleNamespace(received=[host_copy(record) for record in sent], collect=lambda: [])
    interlink = SimpleNamespace(received=[], collect=lambda: [])
    log = SimpleNamespace(error=lambda *args: None)
    bench.env = SimpleNamespace(writes=writes, resets=[0], inits=[8], rings={0: ring}, host=host, il=interlink,
                                own_mac=OWN_MAC, log=log,
                                now=lambda: 100 + 4 * interval + 900)
    return bench


def read_as_model(bench, tag, cycle, **faults):
    model = pm.PortModel(0, OWN_MAC).run([event for event in bench.events(0) if event.cycle <= cycle])
    seen = {"PD_STATUS": model.status(), "PD_DELAY": model.delay_register(), "PD_NRR": model.nrr_register(),
            "counters": list(model.counters), "irq": model.irq}
    seen.update(faults)
    bench.reads.append((cycle, tag, {0: seen}))


def test_hand_run_is_clean():
    bench = hand_run()
    read_as_model(bench, "end", bench.env.now())
    assert not bench.check((0,))
    model = bench.models[0]
    assert model.status() & pm.STATUS_DELAY_VALID
    assert pb.delay_ns(model.delay_register()) == 150


@pytest.mark.parametrize("fault", ["delay", "counter", "late_request", "missing_request", "wrong_field",
                                   "not_delivered"])
def test_bench_reports_seeded_faults(fault):
    bench = hand_run()
    ring = bench.env.rings[0]
    if fault == "delay":
        read_as_model(bench, "end", bench.env.now(), PD_DELAY=150 * 256 + 1)
    else:
        read_as_model(bench, "end", bench.env.now())
    if fault == "counter":
        bench.reads[-1][2][0]["counters"][pm.LOST] += 1
    elif fault == "late_request":
        ring.received[2].start += 200
    elif fault == "missing_request":
        del ring.received[3]
    elif fault == "wrong_field":
        data = bytearray(ring.received[1].data)
        data[14 + 33] = 0
        ring.received[1].data = bytes(data)
    elif fault == "not_delivered":
        bench.env.host.received.pop(1)
    assert bench.check((0,)), "fault %s went unreported" % fault


def test_frame_queued_for_the_host_at_a_reset_may_be_lost():
    bench = hand_run()
    read_as_model(bench, "end", bench.env.now())
    bench.env.host.received.pop(3)
    # the last answer ends 19 cycles before a reset that leaves the port enabled
    reset = bench.env.rings[0].sent[3].end + 19
    bench.env.resets.append(reset)
    bench.env.writes.append((reset + 2100, nm.REG["CTRL"], nm.CTRL_ALL, 0xF))
    assert not bench.delivery_errors(0)
    bench.env.resets[-1] = reset + pb.HELD_AT_RESET + 1
    assert bench.delivery_errors(0)
