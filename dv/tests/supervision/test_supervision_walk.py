# =============================================================================
# test_supervision_walk.py : proxy walker pace over the node table
# =============================================================================
import cocotb

import sup_ref as ref
from sup_bench import OWN_MAC, SUP_BREAK, SUP_CTRL, SUP_FORGET, SUP_INTERVAL, SUP_SWEEP, Bench

CTRL_TX = 1
CTRL_TABLE = 2
CTRL_PROXY = 4
DEST_BYTE = 0x5A

STEP = 40
INTERVAL = 256 * STEP

# the entry's read and the own frame's start each wait a few cycles
SLACK = 48


def mac_in_set(target, salt):
    mac = ref.mac_in_set(target, salt & ~(1 << 34))
    assert mac != OWN_MAC
    return mac


def walker_index(model, mac):
    """Entry index set x 4 + way, the order in which the walker reads the table."""
    for index, row in enumerate(model.sets):
        for way, entry in enumerate(row):
            if entry is not None and entry.mac == mac:
                return index * ref.WAYS + way
    raise AssertionError("%012x not in the model" % mac)


@cocotb.test()
async def test_proxy_walk_pace(dut):
    """RedBox SAN mode: the walker reads one entry every floor(SUP_INTERVAL / 256)
    cycles from the own frame on, so the proxy of entry i leaves about i such
    steps after the own frame, with two whole walks and their own frames one
    interval apart."""
    mode = ref.MODE_REDBOX_SAN
    bench = Bench(dut, seed=31, ready_prob=1.0)
    await bench.start(reset=False)
    await bench.restart(mode, unit=4000)
    await bench.init_done()
    await bench.write(SUP_FORGET, 0x7FFF)
    await bench.write(SUP_BREAK, 0x7FFF)
    await bench.write(SUP_SWEEP, 0xFFFFFF)
    await bench.write(SUP_CTRL, CTRL_TABLE)

    # proxies early, in the middle and at the end of the table
    model = ref.NodeTable()
    for salt, target in enumerate((3, 17, 17, 40, 60)):
        mac = mac_in_set(target, 0x1234567 * (salt + 1))
        await bench.learn(mac)
        await bench.cycles(16)
        model.learn(mac, bench.now())
    await bench.compare_table(model)
    proxies = model.proxies()
    assert len(proxies) == 5

    # two walks, stopped before the third own frame
    await bench.write(SUP_INTERVAL, INTERVAL)
    await bench.write(SUP_CTRL, CTRL_TABLE | CTRL_TX | CTRL_PROXY | (DEST_BYTE << 8))
    await bench.cycles(3 * INTERVAL - 200)
    await bench.write(SUP_CTRL, CTRL_TABLE | (DEST_BYTE << 8))
    await bench.cycles(300)

    sent = bench.sup_frames()
    walk = 1 + len(proxies)
    assert len(sent) == 2 * walk, "%d frames sent, %d expected" % (len(sent), 2 * walk)
    for seq, frame in enumerate(sent):
        place = seq % walk
        announced, redbox = (OWN_MAC, None) if place == 0 else (proxies[place - 1], OWN_MAC)
        want = ref.sup_frame(OWN_MAC, DEST_BYTE, seq, ref.tlv_for_mode(mode), announced, redbox)
        assert frame["data"] == want, "frame %d bytes\n%s\n%s" % (seq, frame["data"].hex(), want.hex())

    # pace of each walk from its own frame
    for first in (0, walk):
        own_end = sent[first]["cycle"]
        for place, mac in enumerate(proxies, 1):
            index = walker_index(model, mac)
            offset = sent[first + place]["cycle"] - own_end
            assert abs(offset - index * STEP) <= SLACK, \
                "proxy of entry %d left %d cycles after its own frame, expected %d" % (index, offset, index * STEP)
    spacing = sent[walk]["cycle"] - sent[0]["cycle"]
    assert abs(spacing - INTERVAL) <= 2, "own frames %d cycles apart, interval %d" % (spacing, INTERVAL)
    assert bench.counts["sup_tx"] == len(sent)
    assert not bench.errors, bench.errors
