# =============================================================================
# test_sup_model.py : self-tests of the supervision model
# =============================================================================
import os
import struct
import subprocess
import tempfile

import pytest

import sup_model as su
from sup_model import SupModel

OWN = 0x02AA00000001
NODE = 0x02CC00000005


def bits_set(mac):
    """Set index computed from the address written as a bit string."""
    text = format(mac, "048b")
    index = 0
    for group in range(8):
        index ^= int(text[group * 6:group * 6 + 6], 2)
    return index


# -----------------------------------------------------------------------------
# Addresses and frames
# -----------------------------------------------------------------------------
def test_set_hash():
    assert su.set_of(0x00000000003F) == 0x3F
    assert su.set_of(0xFFFFFFFFFFFF) == 0
    assert su.set_of(0x000000000040) == 1
    assert su.set_of(0x800000000000) == 0x20
    for mac in (OWN, NODE, 0x0123456789AB, 0xDEADBEEF0042):
        assert su.set_of(mac) == bits_set(mac)
    for target in (0, 17, 63):
        macs = {su.mac_in_set(target, serial) for serial in range(8)}
        assert len(macs) == 8 and {su.set_of(m) for m in macs} == {target}
        assert not any(su.is_multicast(m) for m in macs)


def test_own_frame_layout():
    frame = su.supervision_frame(OWN, 0x42, 0x1234, su.MODE_DANH)
    assert frame[:6] == bytes.fromhex("01154E000142")
    assert frame[6:12] == su.mac_bytes(OWN)
    assert struct.unpack("!HHH", frame[12:18]) == (0x88FB, 0x0001, 0x1234)
    assert frame[18:20] == bytes([23, 6]) and frame[20:26] == su.mac_bytes(OWN)
    assert frame[26:28] == bytes([0, 0]) and len(frame) == 28
    assert su.supervision_frame(OWN, 0, 0, su.MODE_DANP)[18] == 20
    for mode in (su.MODE_REDBOX_SAN, su.MODE_REDBOX_PRP, su.MODE_QUADBOX):
        assert su.supervision_frame(OWN, 0, 0, mode)[18] == 23


def test_proxy_frame_layout():
    frame = su.supervision_frame(OWN, 0, 7, su.MODE_REDBOX_SAN, announced=NODE)
    assert frame[18:26] == bytes([23, 6]) + su.mac_bytes(NODE)
    assert frame[26:34] == bytes([30, 6]) + su.mac_bytes(OWN)
    assert frame[34:36] == bytes([0, 0]) and len(frame) == 36


def test_ring_copies():
    frame = su.supervision_frame(OWN, 0, 3, su.MODE_DANH)
    for port in (su.PORT_A, su.PORT_B):
        copy = su.ring_copy(frame, su.MODE_DANH, port, 0x0102)
        assert len(copy) == 60
        assert struct.unpack("!HHH", copy[12:18]) == (0x892F, port << 12 | 46, 0x0102)
        assert copy[18:] == su.pad(frame[12:], 42)
    prp = su.supervision_frame(OWN, 0, 3, su.MODE_DANP)
    for port, lan in ((su.PORT_A, 0xA), (su.PORT_B, 0xB)):
        copy = su.ring_copy(prp, su.MODE_DANP, port, 0x0203)
        assert len(copy) == 60 and copy[:28] == prp and copy[28:54] == bytes(26)
        assert struct.unpack("!HHH", copy[54:]) == (0x0203, lan << 12 | 46, 0x88FB)


def tshark(frames, fields, options=()):
    from scapy.all import Raw, wrpcap
    handle, path = tempfile.mkstemp(suffix=".pcap")
    os.close(handle)
    try:
        wrpcap(path, [Raw(f) for f in frames], linktype=1)
        args = ["tshark", "-n", "-r", path, "-T", "fields", "-E", "separator=|", "-E", "occurrence=a",
                "-E", "aggregator=,"] + list(options)
        for name in fields:
            args += ["-e", name]
        out = subprocess.run(args, capture_output=True, text=True, check=True).stdout
    finally:
        os.unlink(path)
    return [dict(zip(fields, line.split("|"))) for line in out.splitlines()]


@pytest.mark.skipif(subprocess.run(["which", "tshark"], capture_output=True).returncode != 0,
                    reason="tshark not installed")
def test_frames_decode_in_tshark():
    own = su.ring_copy(su.supervision_frame(OWN, 0, 9, su.MODE_DANH), su.MODE_DANH, 1, 77)
    proxy = su.ring_copy(su.supervision_frame(OWN, 0, 10, su.MODE_REDBOX_SAN, NODE), su.MODE_REDBOX_SAN, 0, 78)
    prp = su.ring_copy(su.supervision_frame(OWN, 0, 11, su.MODE_DANP), su.MODE_DANP, 1, 79)
    fields = ["hsr.path", "hsr.sequence_nr", "hsr_prp_supervision.version",
              "hsr_prp_supervision.supervision_seqno", "hsr_prp_supervision.tlv.type",
              "hsr_prp_supervision.source_mac_address", "hsr_prp_supervision.red_box_mac_address",
              "prp.trailer.prp_sequence_nr", "prp.trailer.prp_lan", "prp.trailer.prp_size", "_ws.malformed"]
    rows = tshark([own, proxy, prp], fields, options=("-o", "eth.padding:Never"))
    assert rows[0]["hsr.path"] == "1" and rows[0]["hsr.sequence_nr"] == "77"
    assert rows[0]["hsr_prp_supervision.supervision_seqno"] == "9"
    assert rows[0]["hsr_prp_supervision.tlv.type"] == "23,0"
    assert rows[0]["hsr_prp_supervision.source_mac_address"] == "02:aa:00:00:00:01"
    assert rows[1]["hsr_prp_supervision.tlv.type"] == "23,30,0"
    assert rows[1]["hsr_prp_supervision.source_mac_address"] == "02:cc:00:00:00:05"
    assert rows[1]["hsr_prp_supervision.red_box_mac_address"] == "02:aa:00:00:00:01"
    assert rows[2]["hsr_prp_supervision.tlv.type"] == "20,0"
    assert (rows[2]["prp.trailer.prp_sequence_nr"], rows[2]["prp.trailer.prp_lan"],
            rows[2]["prp.trailer.prp_size"]) == ("79", "11", "46")
    assert not any(row["_ws.malformed"] for row in rows)


# -----------------------------------------------------------------------------
# Receive rules
# -----------------------------------------------------------------------------
def node_frame(mac, version=1, tlv=23, length=6, dest=0, vlan=False, hsr=True):
    frame = bytearray(su.supervision_frame(mac, dest, 1, su.MODE_DANH))
    frame[15] = version
    frame[18] = tlv
    frame[19] = length
    frame = bytes(frame)
    if vlan:
        frame = frame[:12] + struct.pack("!HH", 0x8100, 5) + frame[12:]
    if hsr:
        cut = 16 if vlan else 12
        frame = frame[:cut] + struct.pack("!HHH", 0x892F, 46, 1) + frame[cut:]
    return su.pad(frame)


def test_parse_good_and_malformed():
    for vlan in (False, True):
        for hsr in (False, True):
            verdict = su.parse_supervision(node_frame(NODE, vlan=vlan, hsr=hsr))
            assert not verdict.malformed and verdict.mac == NODE
    assert not su.parse_supervision(node_frame(NODE, version=0)).malformed
    assert not su.parse_supervision(node_frame(NODE, tlv=20)).malformed
    assert not su.parse_supervision(node_frame(NODE, dest=0xFF)).malformed
    for bad in (dict(version=2), dict(tlv=21), dict(tlv=30), dict(length=4)):
        assert su.parse_supervision(node_frame(NODE, **bad)).malformed
    wrong_dest = bytearray(node_frame(NODE))
    wrong_dest[4] = 0x02
    assert su.parse_supervision(bytes(wrong_dest)).malformed
    other = bytes(12) + struct.pack("!H", 0x88B5) + bytes(46)
    assert su.parse_supervision(other) is None


def test_receive_counts_and_own_records():
    model = SupModel(OWN)
    model.set_ctrl(su.CTRL_TABLE, 0)
    assert model.receive(0, node_frame(NODE), 5, good=False) is None
    model.receive(0, node_frame(NODE, tlv=5), 5)
    model.receive(1, node_frame(OWN), 6)
    assert model.counters[su.SUP_MALFORMED] == 1 and model.counters[su.SUP_RX] == 1
    assert model.own_seen == [0, 6] and model.table.count() == 0
    model.receive(0, node_frame(NODE), 7)
    assert model.table.count() == 1


def test_returned_proxy_frame_is_own():
    model = table_model()
    model.learn(NODE, 2)
    proxy = su.ring_copy(su.supervision_frame(OWN, 0, 4, su.MODE_REDBOX_SAN, NODE), su.MODE_REDBOX_SAN, 1, 9)
    verdict = model.receive(0, proxy, 5)
    assert verdict.mac == NODE and verdict.redbox == OWN
    assert model.own_seen == [5, 0] and model.counters[su.SUP_RX] == 1
    assert model.table.entries[model.table.find(NODE)].proxy
    assert model.table.entries[model.table.find(NODE)].seen == [2, 2]

    # another RedBox's proxy frame, or a type 30 TLV of another length, is a node's frame
    other = su.supervision_frame(0x02BB00000002, 0, 4, su.MODE_REDBOX_SAN, NODE)
    model.receive(1, su.ring_copy(other, su.MODE_REDBOX_SAN, 1, 10), 6)
    entry = model.table.entries[model.table.find(NODE)]
    assert not entry.proxy and entry.seen == [2, 6] and model.own_seen == [5, 0]
    short = bytearray(su.supervision_frame(OWN, 0, 4, su.MODE_REDBOX_SAN, 0x02CC00000007))
    short[27] = 4
    model.receive(0, su.ring_copy(bytes(short), su.MODE_REDBOX_SAN, 0, 11), 7)
    assert model.table.find(0x02CC00000007) is not None and model.own_seen == [5, 0]


def test_table_disabled_ignores_nodes():
    model = SupModel(OWN)
    model.receive(0, node_frame(NODE), 3)
    assert model.table.count() == 0 and model.counters[su.SUP_RX] == 1


# -----------------------------------------------------------------------------
# Node table
# -----------------------------------------------------------------------------
def table_model(mode=su.MODE_REDBOX_SAN):
    model = SupModel(OWN, mode)
    model.set_ctrl(su.CTRL_TABLE, 0)
    return model


def test_new_node_lowest_free_way_and_full_set():
    model = table_model()
    macs = [su.mac_in_set(9, serial) for serial in range(5)]
    for number, mac in enumerate(macs[:4]):
        model.receive(number % 2, node_frame(mac), 10 + number)
    assert [model.table.entries[36 + way].mac for way in range(4)] == macs[:4]
    assert model.table.entries[37].seen == [11, 11]
    model.table.entries[38] = None
    model.receive(0, node_frame(macs[4]), 20)
    assert model.table.entries[38].mac == macs[4]
    model.receive(0, node_frame(su.mac_in_set(9, 99)), 21)
    assert model.counters[su.NODE_FULL] == 1 and model.irq == su.IRQ_NODE_FULL
    model.learn(su.mac_in_set(9, 98), 22)
    assert model.counters[su.NODE_FULL] == 2 and model.table.count() == 4


def test_supervision_updates_one_path_only():
    model = table_model()
    model.receive(0, node_frame(NODE), 100)
    model.receive(1, node_frame(NODE), 130)
    index = model.table.find(NODE)
    assert model.table.entries[index].seen == [100, 130]
    assert model.node_fields(index) == (su.INFO_LATCHED | su.INFO_VALID | 0x02CC, 0x00000005, 130 << 16 | 100)


def test_learn_rules():
    model = table_model()
    assert model.learn(NODE, 10) is not None
    index = model.table.find(NODE)
    assert model.table.entries[index].proxy and model.table.entries[index].seen == [10, 10]
    model.learn(NODE, 15)
    assert model.table.entries[index].seen == [15, 15]
    model.receive(1, node_frame(NODE), 20)
    entry = model.table.entries[index]
    assert not entry.proxy and entry.seen == [15, 20]
    model.learn(NODE, 30)
    assert entry.seen == [15, 20] and not entry.proxy
    assert model.learn(0x01005E000001, 31) is None and model.learn(OWN, 31) is None
    assert model.table.count() == 1
    model.learn(0x02DD00000001, 32, served=False)
    assert model.counters[su.LEARN_DROP] == 1 and model.table.count() == 1


@pytest.mark.parametrize("mode", [su.MODE_DANH, su.MODE_DANP, su.MODE_QUADBOX])
def test_no_learning_outside_redbox(mode):
    model = table_model(mode)
    assert model.learn(NODE, 1) is None and model.table.count() == 0
    model.learn(NODE, 1, served=False)
    assert model.counters[su.LEARN_DROP] == 0


# -----------------------------------------------------------------------------
# Sweep
# -----------------------------------------------------------------------------
def test_forget_needs_both_paths():
    model = table_model()
    model.set_times(forget=20, brk=5)
    model.receive(0, node_frame(NODE), 0)
    model.receive(1, node_frame(NODE), 10)
    model.sweep(21)
    assert model.table.count() == 1
    model.sweep(30)
    assert model.table.count() == 1
    model.sweep(31)
    assert model.table.count() == 0


def test_proxy_forgotten():
    model = table_model()
    model.set_times(forget=20, brk=5)
    model.learn(NODE, 100)
    model.sweep(120)
    assert model.table.count() == 1
    model.sweep(121)
    assert model.table.count() == 0
    assert model.counters[su.RING_BREAK] == 0


def test_break_flag_rises_once_and_clears():
    model = table_model()
    model.set_times(forget=100, brk=5)
    model.receive(0, node_frame(NODE), 0)
    model.receive(0, node_frame(NODE), 6)
    model.sweep(6)
    index = model.table.find(NODE)
    assert model.table.entries[index].one_path
    assert model.counters[su.RING_BREAK] == 1 and model.irq == su.IRQ_RING_BREAK
    model.sweep(6)
    assert model.counters[su.RING_BREAK] == 1
    model.receive(1, node_frame(NODE), 7)
    model.sweep(8)
    assert not model.table.entries[index].one_path
    model.sweep(20)
    assert not model.table.entries[index].one_path and model.counters[su.RING_BREAK] == 1


def test_break_flag_needs_margin():
    model = table_model()
    model.set_times(forget=100, brk=5)
    model.receive(0, node_frame(NODE), 0)
    model.receive(1, node_frame(NODE), 1)
    for now in range(2, 30):
        model.sweep(now)
    index = model.table.find(NODE)
    assert not model.table.entries[index].one_path and model.counters[su.RING_BREAK] == 0
    model.receive(0, node_frame(NODE), 30)
    model.receive(1, node_frame(NODE), 32)
    for now in range(32, 37):
        model.sweep(now)
    assert not model.table.entries[index].one_path
    model.receive(1, node_frame(NODE), 37)
    model.sweep(37)
    assert model.table.entries[index].one_path and model.counters[su.RING_BREAK] == 1
    for now in range(39, 200):
        model.sweep(now)
    assert model.table.count() == 0 and model.counters[su.RING_BREAK] == 1 and model.irq == su.IRQ_RING_BREAK


def test_own_departure_not_flagged():
    model = SupModel(OWN)
    model.set_times(forget=100, brk=5)
    model.set_ctrl(su.CTRL_TRANSMIT, 0)
    model.receive(0, node_frame(OWN), 10)
    model.receive(1, node_frame(OWN), 11)
    for now in range(11, 40):
        model.sweep(now)
    assert model.status() == 0 and model.counters[su.RING_BREAK] == 0


def test_both_paths_stale_keeps_flag():
    model = table_model()
    model.set_times(forget=100, brk=5)
    model.receive(0, node_frame(NODE), 0)
    model.receive(0, node_frame(NODE), 6)
    model.sweep(6)
    model.sweep(40)
    assert model.table.entries[model.table.find(NODE)].one_path


def test_ages_wrap_modulo():
    model = table_model()
    model.set_times(forget=20, brk=5)
    model.receive(0, node_frame(NODE), 0xFFFE)
    model.receive(1, node_frame(NODE), 0xFFFF)
    model.sweep(3)
    entry = model.table.entries[model.table.find(NODE)]
    assert entry is not None and not entry.one_path


def test_own_records():
    model = SupModel(OWN)
    model.set_times(forget=100, brk=5)
    model.sweep(50)
    assert model.counters[su.RING_BREAK] == 0
    model.set_ctrl(su.CTRL_TRANSMIT, 100)
    model.receive(0, node_frame(OWN), 103)
    model.sweep(105)
    assert model.status() == 0
    model.sweep(106)
    assert model.status() == 1 and model.counters[su.RING_BREAK] == 1
    model.receive(1, node_frame(OWN), 107)
    model.sweep(107)
    assert model.status() == 0


def test_own_records_not_judged_while_disabled():
    model = SupModel(OWN)
    model.set_times(brk=5)
    model.set_ctrl(su.CTRL_TRANSMIT, 0)
    model.receive(0, node_frame(OWN), 4)
    model.set_ctrl(0, 4)
    model.sweep(9)
    model.sweep(20)
    assert model.status() == 0 and model.counters[su.RING_BREAK] == 0


def test_reset_and_mode_change_clear():
    model = table_model()
    model.receive(0, node_frame(NODE), 1)
    model.next_frame()
    model.change_mode(su.MODE_QUADBOX)
    assert model.table.count() == 0 and model.sup_seq == 1
    model.receive(0, node_frame(NODE), 1)
    model.reset()
    assert model.table.count() == 0 and model.sup_seq == 0 and model.counters == [0] * 6


# -----------------------------------------------------------------------------
# Frames sent
# -----------------------------------------------------------------------------
def test_one_counter_for_own_and_proxy():
    model = SupModel(OWN, su.MODE_REDBOX_SAN)
    model.set_ctrl(su.CTRL_TRANSMIT | su.CTRL_PROXY | 0x3400, 0)
    frames = [model.next_frame(), model.next_frame(NODE), model.next_frame()]
    assert [struct.unpack("!H", f[16:18])[0] for f in frames] == [0, 1, 2]
    assert all(f[5] == 0x34 for f in frames)
    assert model.counters[su.SUP_TX] == 3 and model.proxy_frames_enabled()
    model.sup_seq = 0xFFFF
    model.next_frame()
    assert model.sup_seq == 0


def test_schedule_walks_proxies():
    due = su.schedule(1000, 2560, 1000 + 2 * 2560 + 50, lambda cycle: {3, 200} if cycle < 6000 else {3})
    assert due == [(3560, None), (3590, 3), (5560, 200), (6120, None), (6150, 3)]
    assert su.schedule(0, 2560, 2559, lambda cycle: {0}) == []
